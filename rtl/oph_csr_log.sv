// Error log, first report kept

module oph_csr_log #(
  parameter int WIDTH   = 1,
  parameter int SOURCES = 2
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [SOURCES-1:0]            i_valid,
  input  logic [SOURCES-1:0][WIDTH-1:0] i_report,
  input  logic                          i_clear,
  output logic                          o_valid,
  output logic                          o_overflow,
  output logic [  WIDTH-1:0]            o_report
);

  logic valid_r;
  logic overflow_r;
  logic [WIDTH-1:0] report_r;
  logic any;
  logic several;
  logic open;
  logic capture;
  logic [WIDTH-1:0] first;

  // Take the lowest source that reports
  always_comb begin
    first = i_report[0];
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (i_valid[source]) begin
        first = i_report[source];
      end
    end
  end

  // Capture the first report
  // A report in the cycle of the clear finds the log open, so it is kept.
  assign any = |i_valid;
  assign several = (i_valid & (i_valid - 1'b1)) != '0;
  assign open = !valid_r || i_clear;
  assign capture = any && open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      overflow_r <= 1'b0;
      report_r <= '0;
    end else begin
      valid_r <= capture || (valid_r && !i_clear);
      overflow_r <= (overflow_r && !i_clear) || (any && !open) || several;
      if (capture) begin
        report_r <= first;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_overflow = overflow_r;
  assign o_report = report_r;

  // Assertions
`ifndef SYNTHESIS
  // An overflow always follows a capture that is still held
  overflow_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   o_overflow |-> o_valid)
  else $error("oph_csr_log: overflow without a captured report");

  capture_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && capture |=> o_valid && o_report == $past(
      first
  ))
  else $error("oph_csr_log: open log missed a report");

  kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && !capture |=> $stable(
      o_report
  ))
  else $error("oph_csr_log: captured report changed without a capture");

  lowest_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_valid[0] |-> first == i_report[0])
  else $error("oph_csr_log: source 0 not taken first");
`endif

endmodule
