// Decision cover points

module oph_cover_decide
  import oph_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_decision_valid,
  input logic i_pass,
  input logic i_uncorrectable,
  input logic i_corrected
);

  c_trigger_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && i_pass);

  c_trigger_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && !i_pass);

  c_uncorrectable_flagged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && i_uncorrectable);

  c_corrected_flagged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && i_corrected);

  c_both_flagged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decision_valid && i_corrected && i_uncorrectable);

endmodule

bind oph_decide oph_cover_decide u_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_decision_valid(o_decision_valid),
  .i_pass          (o_decision.pass),
  .i_uncorrectable (o_decision.uncorrectable),
  .i_corrected     (o_decision.corrected)
);
