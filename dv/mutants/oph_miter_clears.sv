// Readback clears seen by a miter

module oph_miter_clears (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_clear_write,
  input  logic       i_clear_read,
  output logic       o_start,
  output logic [1:0] o_since_reset,
  output logic       o_write_cleared,
  output logic       o_read_cleared,
  output logic       o_compare
);

  // A reset value passes through the readback flags within two cycles, so no clear may come
  // earlier
  localparam int SETTLE = 2;
  localparam int SINCE_W = 2;

  logic start_r = 1'b1;
  logic [SINCE_W-1:0] since_reset_r;
  logic write_cleared_r;
  logic read_cleared_r;
  logic compare_r;

  // Mark the first cycle
  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // Count the cycles since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r < SINCE_W'(SETTLE)) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // Note each clear, and compare the readback outputs a cycle after both, once the signatures
  // have passed through the output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_cleared_r <= 1'b0;
      read_cleared_r <= 1'b0;
      compare_r <= 1'b0;
    end else begin
      write_cleared_r <= write_cleared_r || i_clear_write;
      read_cleared_r <= read_cleared_r || i_clear_read;
      compare_r <= write_cleared_r && read_cleared_r;
    end
  end

  assign o_start = start_r;
  assign o_since_reset = since_reset_r;
  assign o_write_cleared = write_cleared_r;
  assign o_read_cleared = read_cleared_r;
  assign o_compare = compare_r;

`ifdef FORMAL
  // Start in reset
  reset_first_m :
  assume property (@(posedge i_clk) !start_r || !i_rst_n);

  // Hold both clears off for two cycles after reset, as the engine's reset clear registers do
  clear_after_settle_m :
  assume property (@(posedge i_clk)
      !i_rst_n || (since_reset_r == SINCE_W'(SETTLE)) || !(i_clear_write || i_clear_read));

  // Strengthen the induction
  cleared_settled_p :
  assert property (@(posedge i_clk)
      start_r || !(write_cleared_r || read_cleared_r) || (since_reset_r == SINCE_W'(SETTLE)));

  compare_cleared_p :
  assert property (@(posedge i_clk) start_r || !compare_r || (write_cleared_r && read_cleared_r));
`endif

endmodule
