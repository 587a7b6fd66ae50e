// Counter table

module oph_csr_counters
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_write,
  input  csr_addr_t                      i_write_address,
  /* verilator lint_off UNUSEDSIGNAL */
  // COUNT_CLEAR has a bit per counter in its low bytes, and the counter
  // table reads by block and word index.
  input  csr_data_t                      i_write_data,
  input  csr_strb_t                      i_write_strobe,
  input  csr_slices_t                    i_read,
  input  csr_addr_t                      i_read_address,
  /* verilator lint_on UNUSEDSIGNAL */
  output csr_data_t                      o_read_data,
  input  count_step_t [NUM_COUNTERS-1:0] i_steps
);

  localparam int INDEX_W = $clog2(NUM_COUNTERS);

  logic [NUM_COUNTERS-1:0] count_clear;
  logic [COUNTER_W-1:0] count_value[NUM_COUNTERS];
  logic [INDEX_W-1:0] read_index;
  logic read_select;
  csr_data_t read_value;
  csr_data_t read_data_r;

  // Clear the counters named by a COUNT_CLEAR write
  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count_clear[i] = i_write && (i_write_address == OFFSET_COUNT_CLEAR) &&
          i_write_strobe[field_byte(i)] && i_write_data[i];
    end
  end

  // Every counter takes the widest step, so that the counters share one hierarchy path
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : gen_counter
    oph_csr_counter #(
      .WIDTH   (COUNTER_W),
      .STEP_W  (COUNT_STEP_W),
      .SATURATE(COUNTER_SATURATES[i])
    ) u_counter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_increment(i_steps[i]),
      .i_clear    (count_clear[i]),
      .o_count    (count_value[i])
    );
  end

  // Select the read value
  assign read_index = i_read_address[WORD_LSB+:INDEX_W];
  assign read_select = (i_read_address[BLOCK_LSB+:BLOCK_W] == BLOCK_COUNT) &&
      (i_read_address[WORD_LSB+:BLOCK_WORD_W] < block_word_t'(NUM_COUNTERS));

  always_comb begin
    read_value = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_value |= (read_select && read_index == INDEX_W'(i)) ? count_value[i] : '0;
    end
  end

  // Register the read value, a slice per read enable copy
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_read_slice
    always_ff @(posedge i_clk) begin
      if (i_read[s]) begin
        read_data_r[s*SLICE_W+:SLICE_W] <= read_value[s*SLICE_W+:SLICE_W];
      end
    end
  end

  assign o_read_data = read_data_r;

  // Assertions
`ifndef SYNTHESIS
  clear_decode_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      count_clear != '0 |-> i_write && i_write_address == OFFSET_COUNT_CLEAR)
  else $error("oph_csr_counters: counter cleared without a COUNT_CLEAR write");

  // Only the scrub counters and CH2_EXPIRED take more than one count a cycle
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : gen_step_check
    if (i != COUNT_SCRUB_CE && i != COUNT_SCRUB_UE && i != COUNT_CH2_EXPIRED) begin : gen_single
      single_step_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                       i_steps[i] <= count_step_t'(1))
      else $error("oph_csr_counters: counter %0d stepped by %0d", i, i_steps[i]);
    end
  end

  scrub_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_steps[COUNT_SCRUB_CE] <= count_step_t'(SCRUB_SOURCES) &&
      i_steps[COUNT_SCRUB_UE] <= count_step_t'(SCRUB_SOURCES))
  else $error("oph_csr_counters: scrub step over one per engine and bank");

  expired_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_steps[COUNT_CH2_EXPIRED] <= count_step_t'(CH2_ENTRIES))
  else $error("oph_csr_counters: CH2_EXPIRED step over the record buffer");
`endif

endmodule
