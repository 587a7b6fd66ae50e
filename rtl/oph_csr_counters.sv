// Counter table

module oph_csr_counters
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_write,
  input  csr_addr_t                              i_write_address,
  /* verilator lint_off UNUSEDSIGNAL */
  // COUNT_CLEAR has a bit per counter in its low bytes, and the counter
  // table reads by block and word index.
  input  csr_data_t                              i_write_data,
  input  csr_strb_t                              i_write_strobe,
  input  csr_slices_t                            i_read,
  input  csr_addr_t                              i_read_address,
  /* verilator lint_on UNUSEDSIGNAL */
  output csr_data_t                              o_read_data,
  input  logic          [NUM_EVENT_COUNTERS-1:0] i_events,
  input  engine_banks_t                          i_scrub_ce,
  input  engine_banks_t                          i_scrub_ue
);

  localparam int INDEX_W = $clog2(NUM_COUNTERS);

  logic [SCRUB_STEP_W-1:0] scrub_ce_step;
  logic [SCRUB_STEP_W-1:0] scrub_ue_step;
  logic [SCRUB_STEP_W-1:0] count_step[NUM_COUNTERS];
  logic [NUM_COUNTERS-1:0] count_clear;
  logic [COUNTER_W-1:0] count_value[NUM_COUNTERS];
  logic [INDEX_W-1:0] read_index;
  logic read_select;
  csr_data_t read_value;
  csr_data_t read_data_r;

  // Count the scrub reads of one cycle with a finding
  function automatic logic [SCRUB_STEP_W-1:0] ones(input engine_banks_t pulses);
    logic [SCRUB_STEP_W-1:0] total;
    total = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        total += SCRUB_STEP_W'(pulses[engine][bank]);
      end
    end
    return total;
  endfunction

  assign scrub_ce_step = ones(i_scrub_ce);
  assign scrub_ue_step = ones(i_scrub_ue);

  // Clear the counters named by a COUNT_CLEAR write
  always_comb begin
    count_clear = '0;
    if (i_write && (i_write_address == OFFSET_COUNT_CLEAR)) begin
      if (i_write_strobe[0]) begin
        count_clear[7:0] = i_write_data[7:0];
      end
      if (i_write_strobe[1]) begin
        count_clear[NUM_COUNTERS-1:8] = i_write_data[NUM_COUNTERS-1:8];
      end
    end
  end

  // Event counters take one count a cycle, the scrub counters one per engine and bank
  // Every counter takes the wider step, so that the counters share one hierarchy path.
  always_comb begin
    for (int i = 0; i < NUM_EVENT_COUNTERS; i++) begin
      count_step[i] = SCRUB_STEP_W'(i_events[i]);
    end
    count_step[COUNT_SCRUB_CE] = scrub_ce_step;
    count_step[COUNT_SCRUB_UE] = scrub_ue_step;
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : gen_counter
    oph_csr_counter #(
      .WIDTH   (COUNTER_W),
      .STEP_W  (SCRUB_STEP_W),
      .SATURATE(COUNTER_SATURATES[i])
    ) u_counter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_increment(count_step[i]),
      .i_clear    (count_clear[i]),
      .o_count    (count_value[i])
    );
  end

  // Select the read value
  assign read_index = i_read_address[2+:INDEX_W];
  assign read_select = (i_read_address[BLOCK_LSB+:BLOCK_W] == BLOCK_COUNT) &&
      (i_read_address[6:2] < 5'(unsigned'(NUM_COUNTERS)));

  always_comb begin
    read_value = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (read_select && read_index == INDEX_W'(i)) begin
        read_value = count_value[i];
      end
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_clear != '0 |-> i_write && i_write_address == OFFSET_COUNT_CLEAR)
  else $error("oph_csr_counters: counter cleared without a COUNT_CLEAR write");

  scrub_steps_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_ce_step == SCRUB_STEP_W'($countones(
      i_scrub_ce
  )) && scrub_ue_step == SCRUB_STEP_W'($countones(
      i_scrub_ue
  )))
  else $error("oph_csr_counters: scrub step differs from its pulses");
`endif

endmodule
