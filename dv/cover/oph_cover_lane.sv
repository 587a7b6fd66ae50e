// Node compare cover points

module oph_cover_lane
  import oph_pkg::*;
(
  input logic                                     i_clk,
  input logic                                     i_rst_n,
  input logic        [DEPTH-1:0]                  i_read_next,
  input feature_t    [DEPTH-1:0]                  i_feature,
  input logic signed [DEPTH-1:0][THRESHOLD_W-1:0] i_threshold
);

  // A level compares three cycles after its read request
  localparam int COMPARE_DELAY = 3;

  logic [DEPTH-1:0] read_r[COMPARE_DELAY];
  logic [DEPTH-1:0] equal;

  // Follow each level read to its compare stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < COMPARE_DELAY; i++) read_r[i] <= '0;
    end else begin
      read_r[0] <= i_read_next;
      for (int i = 1; i < COMPARE_DELAY; i++) read_r[i] <= read_r[i-1];
    end
  end

  // Flag a valid feature equal to the node threshold
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      equal[k] = read_r[COMPARE_DELAY-1][k] && !i_feature[k].invalid &&
        i_feature[k].value == i_threshold[k];
    end
  end

  c_feature_equal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |equal);

endmodule

bind oph_lane oph_cover_lane u_cover (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_read_next(i_read_next),
  .i_feature(i_feature),
  .i_threshold({
    gen_level[6].threshold3_r,
    gen_level[5].threshold3_r,
    gen_level[4].threshold3_r,
    gen_level[3].threshold3_r,
    gen_level[2].threshold3_r,
    gen_level[1].threshold3_r,
    gen_level[0].threshold3_r
  })
);
