// Event counter with clear

module oph_csr_counter #(
  parameter int WIDTH = 32,
  parameter bit SATURATE = 1'b0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_increment,
  input  logic             i_clear,
  output logic [WIDTH-1:0] o_count
);

  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic at_limit;

  assign at_limit = SATURATE && (&count_r);

  // Count, keeping an increment that meets a clear
  always_comb begin
    count_nxt = count_r;
    if (i_clear) begin
      count_nxt = WIDTH'(i_increment);
    end else if (i_increment && !at_limit) begin
      count_nxt = count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  // Assertions
`ifndef SYNTHESIS
  a_clear_keeps_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_clear |=> o_count == WIDTH'($past(
    i_increment
  )))
  else $error("oph_csr_counter: clear lost a same-cycle increment");

  if (SATURATE) begin : gen_saturate_check
    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && (&o_count) && !i_clear |=> &o_count)
    else $error("oph_csr_counter: saturated counter moved");
  end
`endif

endmodule
