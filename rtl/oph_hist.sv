// Score histograms

module oph_hist
  import oph_pkg::*;
  import oph_csr_pkg::*;
#(
  parameter int COUNT_W = HIST_COUNT_W
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_decision_valid,
  input  decision_t                           i_decision,
  input  logic        [      NUM_CLASSES-1:0] i_class_en,
  input  logic                                i_write_pending,
  input  logic                                i_write,
  input  logic        [  HIST_REG_ADDR_W-1:0] i_write_address,
  input  csr_data_t                           i_write_data,
  input  csr_strb_t                           i_write_strobe,
  output logic                                o_write_hold,
  input  logic                                i_read,
  input  logic        [  HIST_REG_ADDR_W-1:0] i_read_address,
  output logic                                o_read_valid,
  output csr_data_t                           o_read_data
);

  assign o_write_hold = 1'b0;
  assign o_read_valid = 1'b0;
  assign o_read_data = '0;

endmodule
