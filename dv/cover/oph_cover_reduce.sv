// Score saturation cover points

module oph_cover_reduce
  import oph_pkg::*;
(
  input logic                          i_clk,
  input logic                          i_rst_n,
  input logic                          i_total_valid,
  input logic signed [SCORE_SUM_W-1:0] i_total      [NUM_CLASSES]
);

  logic [NUM_CLASSES-1:0] above;
  logic [NUM_CLASSES-1:0] below;

  // Compare each class total with the rails
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      above[c] = i_total[c] > SCORE_SUM_W'(SCORE_MAX);
      below[c] = i_total[c] < SCORE_SUM_W'(SCORE_MIN);
    end
  end

  c_clamp_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_total_valid && |above);

  c_clamp_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_total_valid && |below);

endmodule

bind oph_reduce oph_cover_reduce u_cover (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_total_valid(valid_r[STAGES-1]),
  .i_total      (total_r)
);
