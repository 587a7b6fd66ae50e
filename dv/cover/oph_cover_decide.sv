// Decision cover points

module oph_cover_decide
  import oph_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_decision_valid,
  input logic i_pass,
  input logic i_parity_error
);

  c_trigger_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && i_pass);

  c_trigger_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && !i_pass);

  c_parity_flagged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && i_parity_error);

endmodule

bind oph_decide oph_cover_decide u_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_decision_valid(o_decision_valid),
  .i_pass          (o_decision.pass),
  .i_parity_error  (o_decision.parity_error)
);
