// Counter limit cover points

module oph_cover_counter #(
  parameter int WIDTH = 32,
  parameter bit SATURATE = 1'b0
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_increment,
  input logic             i_clear,
  input logic [WIDTH-1:0] i_count
);

  logic at_limit;

  assign at_limit = i_increment && !i_clear && (&i_count);

  c_counter_saturate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) SATURATE && at_limit);

  c_counter_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !SATURATE && at_limit);

endmodule

bind oph_csr_counter oph_cover_counter #(
  .WIDTH   (WIDTH),
  .SATURATE(SATURATE)
) u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_increment(i_increment),
  .i_clear    (i_clear),
  .i_count    (o_count)
);
