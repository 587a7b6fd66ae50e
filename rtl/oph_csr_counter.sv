// Event counter with clear

module oph_csr_counter #(
  parameter int WIDTH = 32,
  parameter int STEP_W = 1,
  parameter bit SATURATE = 1'b0
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic [STEP_W-1:0] i_increment,
  input  logic              i_clear,
  output logic [ WIDTH-1:0] o_count
);

  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic [  WIDTH:0] sum;

  if (STEP_W > WIDTH) begin : gen_step_check
    $error("oph_csr_counter: step of %0d bits is wider than the count", STEP_W);
  end

  // Add the step, stopping at all ones when the counter saturates
  assign sum = {1'b0, count_r} + (WIDTH + 1)'(i_increment);

  // Count, keeping an increment that meets a clear
  always_comb begin
    count_nxt = sum[WIDTH-1:0];
    if (i_clear) begin
      count_nxt = WIDTH'(i_increment);
    end else if (SATURATE && sum[WIDTH]) begin
      count_nxt = '1;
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
  logic [WIDTH:0] expected;

  assign expected = {1'b0, count_r} + (WIDTH + 1)'(i_increment);

  clear_keeps_increment_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_clear |=> o_count == WIDTH'($past(
      i_increment
  )))
  else $error("oph_csr_counter: clear lost a same-cycle increment");

  // Check steps only, because the testbenches deposit values after an idle edge
  step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_increment != '0 && !i_clear && !(SATURATE && expected[WIDTH]) |=>
      o_count == $past(
      expected[WIDTH-1:0]
  ))
  else $error("oph_csr_counter: count did not add its increment");

  if (SATURATE) begin : gen_saturate_check
    saturate_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && !i_clear && expected[WIDTH] |=> &o_count)
    else $error("oph_csr_counter: saturated counter passed its limit");
  end
`endif

endmodule
