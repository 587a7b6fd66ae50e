// Counter limit cover points

module oph_cover_counter #(
  parameter int WIDTH = 32,
  parameter int STEP_W = 1,
  parameter bit SATURATE = 1'b0
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [STEP_W-1:0] i_increment,
  input logic              i_clear,
  input logic [ WIDTH-1:0] i_count
);

  logic [WIDTH:0] sum;
  logic at_limit;

  // An increment that passes the limit
  assign sum = {1'b0, i_count} + (WIDTH + 1)'(i_increment);
  assign at_limit = !i_clear && sum[WIDTH];

  c_counter_saturate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) SATURATE && at_limit);

  c_counter_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !SATURATE && at_limit);

endmodule

bind oph_csr_counter oph_cover_counter #(
  .WIDTH   (WIDTH),
  .STEP_W  (STEP_W),
  .SATURATE(SATURATE)
) u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_increment(i_increment),
  .i_clear    (i_clear),
  .i_count    (o_count)
);
