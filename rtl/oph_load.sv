// Model loader

module oph_load
  import oph_pkg::*;
#(
    parameter int NUM_LANES = NUM_LANES_FULL
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_start,
    input  logic                                           i_start_shadow,
    input  logic          [                AXI_ADDR_W-1:0] i_start_addr,
    output logic                                           o_load_request,
    input  logic                                           i_ingest_closed,
    input  logic                                           i_pipe_idle,
    input  bank_t                                          i_active_bank,
    input  logic                                           i_swap_armed,
    input  logic          [                 NUM_BANKS-1:0] i_bank_busy,
    output logic          [                 NUM_BANKS-1:0] o_bank_valid,
    output bank_t                                          o_load_bank,
    output logic                                           o_busy,
    output logic                                           o_done,
    output logic                                           o_error,
    output load_error_e                                    o_error_code,
    output logic          [                          31:0] o_crc,
    output logic          [                          31:0] o_cycles,
    output logic                                           o_start_ignored,
    output logic                                           o_dram_arvalid,
    input  logic                                           i_dram_arready,
    output logic          [                  AXI_ID_W-1:0] o_dram_arid,
    output logic          [                AXI_ADDR_W-1:0] o_dram_araddr,
    output logic          [                           7:0] o_dram_arlen,
    output logic          [                           2:0] o_dram_arsize,
    output logic          [                           1:0] o_dram_arburst,
    input  logic                                           i_dram_rvalid,
    output logic                                           o_dram_rready,
    input  logic          [                  AXI_ID_W-1:0] i_dram_rid,
    input  logic          [                AXI_DATA_W-1:0] i_dram_rdata,
    input  logic          [                           1:0] i_dram_rresp,
    input  logic                                           i_dram_rlast,
    output logic                                           o_load_clear,
    output logic                                           o_load_we,
    output load_section_e                                  o_load_section,
    output logic          [                   LEVEL_W-1:0] o_load_level,
    output model_addr_t                                    o_load_addr,
    output logic          [load_data_width(NUM_LANES)-1:0] o_load_data,
    output logic                                           o_readback_start,
    input  engine_mask_t                                   i_fenced,
    output engine_banks_t                                  o_copy_valid,
    output engine_mask_t                                   o_readback_failed,
    input  logic          [               NUM_ENGINES-1:0] i_readback_done,
    input  logic          [               NUM_ENGINES-1:0] i_readback_mismatch,
    input  logic          [               NUM_ENGINES-1:0] i_readback_ecc_err,
    output logic          [                 NUM_BANKS-1:0] o_load_claim,
    input  logic          [                 NUM_BANKS-1:0] i_scrub_released
);

  // Read master
  localparam int IMAGE_BURSTS = image_bursts(NUM_LANES);
  localparam int BURST_COUNT_W = $clog2(IMAGE_BURSTS + 1);
  localparam int OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int BURST_BEAT_W = $clog2(AXI_BURST_BEATS);
  localparam int BURST_ADDR_W = AXI_ADDR_W - LOAD_ALIGN_BITS;
  localparam logic [7:0] BURST_LEN = 8'(AXI_BURST_BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int CYCLE_W = 32;
  localparam int CRC_W = 32;

  // The proof bench compares the state register with these encodings
  typedef enum logic [2:0] {
    STATE_IDLE        = 3'd0,
    STATE_WAIT_CLOSED = 3'd1,
    STATE_WAIT_IDLE   = 3'd2,
    STATE_FETCH       = 3'd3,
    STATE_READBACK    = 3'd4,
    STATE_WAIT_BANK   = 3'd5
  } state_e;

  // Control
  state_e                            state_r;
  state_e                            state_nxt;
  logic                              busy_r;
  logic                              fetch_r;
  logic                              start_free;
  logic                              start_accept;
  logic                              start_refuse;
  logic                              start_ignore;
  bank_t                             start_bank;
  logic                              shadow_r;
  bank_t                             load_bank_r;
  logic          [    NUM_BANKS-1:0] bank_valid_r;
  logic          [    NUM_BANKS-1:0] claim_r;
  logic                              release_armed_r;
  logic                              released;
  logic                              drain_done;
  logic                              bank_wait_done;
  logic                              fetch_end;
  logic                              readback_end;
  logic                              load_end;
  logic                              load_clear_r;
  logic                              readback_start_r;
  logic                              refuse_r;
  load_error_e                       error_code_r;

  // Load end and the engines in service
  logic                              end_r;
  logic                              fetch_failed_r;
  engine_mask_t                      mismatch_r;
  engine_mask_t                      ecc_err_r;
  engine_mask_t                      in_service;
  logic                              service_mismatch;
  logic                              service_ecc_err;
  load_error_e                       end_code;
  logic                              success;
  logic          [    NUM_BANKS-1:0] bank_set;
  logic          [    NUM_BANKS-1:0] bank_clear;
  engine_banks_t                     copy_valid_r;
  engine_banks_t                     copy_set;
  logic          [        CRC_W-1:0] crc_out_r;
  logic          [      CYCLE_W-1:0] cycles_out_r;
  logic          [      CYCLE_W-1:0] cycles_r;
  logic                              start_ignored_r;

  // Read address
  logic                              ar_valid_r;
  logic          [ BURST_ADDR_W-1:0] ar_burst_r;
  logic          [ BURST_ADDR_W-1:0] next_burst_r;
  logic          [BURST_COUNT_W-1:0] requests_r;
  logic          [OUTSTANDING_W-1:0] outstanding_r;
  logic          [OUTSTANDING_W-1:0] outstanding_nxt;
  logic                              requests_done;
  logic                              present_new;
  logic                              burst_done;

  // Read data intake
  logic                              beat_valid_r;
  logic          [   AXI_DATA_W-1:0] beat_data_r;
  logic          [              1:0] beat_resp_r;
  logic                              beat_last_r;
  logic          [ BURST_BEAT_W-1:0] burst_beat_r;

  // Image parser
  logic                              beat_take;
  logic                              beat_error;
  logic                              error_seen;
  load_error_e                       fetch_code;
  logic          [        CRC_W-1:0] crc_value;
  logic                              crc_done;
  logic                              write_pending;

  // Classify the start
  // An armed swap blocks every start, so ACTIVE_BANK cannot move under a load.
  assign start_free = i_start && !busy_r && !i_swap_armed;
  assign start_accept = start_free && (i_start_addr[LOAD_ALIGN_BITS-1:0] == '0);
  assign start_refuse = start_free && (i_start_addr[LOAD_ALIGN_BITS-1:0] != '0);
  assign start_ignore = i_start && (busy_r || i_swap_armed);
  assign start_bank = i_start_shadow ? !i_active_bank : i_active_bank;

  // Close the ingest for a direct load only
  assign o_load_request = (start_accept && !i_start_shadow) || (busy_r && !shadow_r);
  assign o_busy = start_accept || busy_r;

  // Sequence the load
  // The clear and every write wait for the scrubber to let go of the bank, so
  // that no scrub write-back can land on a word of the new image.
  assign released = release_armed_r && i_scrub_released[load_bank_r];
  assign drain_done = (state_r == STATE_WAIT_IDLE) && i_pipe_idle && released;
  assign bank_wait_done = (state_r == STATE_WAIT_BANK) && !i_bank_busy[load_bank_r] && released;
  assign fetch_end = (state_r == STATE_FETCH) && (outstanding_r == '0)
      && (error_seen || (requests_done && crc_done));
  assign readback_end = (state_r == STATE_READBACK) && (|i_readback_done);
  assign load_end = (fetch_end && error_seen) || readback_end;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_IDLE: begin
        if (start_accept) begin
          state_nxt = i_start_shadow ? STATE_WAIT_BANK : STATE_WAIT_CLOSED;
        end
      end
      STATE_WAIT_BANK: begin
        if (bank_wait_done) begin
          state_nxt = STATE_FETCH;
        end
      end
      STATE_WAIT_CLOSED: begin
        if (i_ingest_closed) begin
          state_nxt = STATE_WAIT_IDLE;
        end
      end
      STATE_WAIT_IDLE: begin
        if (drain_done) begin
          state_nxt = STATE_FETCH;
        end
      end
      STATE_FETCH: begin
        if (fetch_end) begin
          state_nxt = error_seen ? STATE_IDLE : STATE_READBACK;
        end
      end
      STATE_READBACK: begin
        if (readback_end) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      busy_r  <= 1'b0;
      fetch_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      busy_r  <= state_nxt != STATE_IDLE;
      fetch_r <= state_nxt == STATE_FETCH;
    end
  end

  // Take the target bank and kind at every start that is not ignored
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r    <= 1'b0;
      load_bank_r <= '0;
    end else if (start_accept || start_refuse) begin
      shadow_r    <= i_start_shadow;
      load_bank_r <= start_bank;
    end
  end

  // Claim the target bank from the cycle after the start to the end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= '0;
    end else if (start_accept) begin
      claim_r <= NUM_BANKS'(1) << start_bank;
    end else if (load_end) begin
      claim_r <= '0;
    end
  end

  // Take a release only once it has been seen low under this claim. A load that
  // starts in the end cycle of a load of the same bank would otherwise take a
  // release that is late to fall after the previous claim.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      release_armed_r <= 1'b0;
    end else if (busy_r && !i_scrub_released[load_bank_r]) begin
      release_armed_r <= 1'b1;
    end
  end

  // Drive the command pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_clear_r     <= 1'b0;
      readback_start_r <= 1'b0;
      refuse_r         <= 1'b0;
      start_ignored_r  <= 1'b0;
    end else begin
      load_clear_r     <= drain_done || bank_wait_done;
      readback_start_r <= fetch_end && !error_seen;
      refuse_r         <= start_refuse;
      start_ignored_r  <= start_ignore;
    end
  end

  // Register the end and each engine's readback result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r          <= 1'b0;
      fetch_failed_r <= 1'b0;
    end else begin
      end_r          <= load_end;
      fetch_failed_r <= load_end && (state_r == STATE_FETCH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r <= '0;
      ecc_err_r  <= '0;
    end else if (load_end || start_refuse) begin
      mismatch_r <= readback_end ? i_readback_mismatch : '0;
      ecc_err_r  <= readback_end ? i_readback_ecc_err : '0;
    end
  end

  // Decide the outcome in the end cycle
  // FENCED of the end cycle itself picks the engines whose readback counts, so
  // the outcome, the end pulses and the valid bits follow i_fenced through
  // logic in that cycle. An ECC error is seen at its word, while a mismatch is
  // only known once the whole signature is in, so the ECC error is reported first.
  assign in_service = ~i_fenced;
  assign service_mismatch = |(mismatch_r & in_service);
  assign service_ecc_err = |(ecc_err_r & in_service);

  always_comb begin
    if (fetch_failed_r) begin
      end_code = fetch_code;
    end else if (service_ecc_err) begin
      end_code = LOAD_ERR_ECC;
    end else if (service_mismatch) begin
      end_code = LOAD_ERR_READBACK;
    end else begin
      end_code = LOAD_OK;
    end
  end

  assign success = end_r && !fetch_failed_r && !service_mismatch && !service_ecc_err;

  // Track the valid banks and copies
  // A background load drops its bank at the start, a direct load once the
  // pipeline has drained, and each copy goes with its bank. A start in the end
  // cycle of a load of the same bank wins over the end.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_clear[bank] = (start_accept && i_start_shadow && (start_bank == bank_t'(bank)))
          || (drain_done && (load_bank_r == bank_t'(bank)));
      bank_set[bank] = success && (load_bank_r == bank_t'(bank));
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        copy_set[engine][bank] = bank_set[bank] && !mismatch_r[engine] && !ecc_err_r[engine];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r <= '0;
      copy_valid_r <= '0;
    end else begin
      bank_valid_r <= (bank_valid_r | bank_set) & ~bank_clear;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        copy_valid_r[engine] <= (copy_valid_r[engine] | copy_set[engine]) & ~bank_clear;
      end
    end
  end

  // Hold the results of the last load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_code_r <= LOAD_OK;
    end else if (start_refuse) begin
      error_code_r <= LOAD_ERR_MISALIGNED;
    end else if (end_r) begin
      error_code_r <= end_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_out_r    <= '0;
      cycles_out_r <= '0;
    end else if (start_refuse) begin
      crc_out_r    <= '0;
      cycles_out_r <= CYCLE_W'(1);
    end else if (load_end) begin
      crc_out_r    <= crc_value;
      cycles_out_r <= cycles_r;
    end
  end

  // Count load cycles. The count already includes the cycle in which the end
  // pulse is driven, so it is taken as it stands at the end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= '0;
    end else if (start_accept) begin
      cycles_r <= CYCLE_W'(2);
    end else if (busy_r) begin
      cycles_r <= cycles_r + CYCLE_W'(1);
    end
  end

  // Issue read bursts
  assign requests_done = requests_r == BURST_COUNT_W'(IMAGE_BURSTS);
  assign present_new = fetch_r && !error_seen && !beat_error && !requests_done
      && (outstanding_r < OUTSTANDING_W'(AXI_MAX_OUTSTANDING))
      && (!ar_valid_r || i_dram_arready);
  assign burst_done = beat_valid_r && (burst_beat_r == BURST_BEAT_W'(AXI_BURST_BEATS - 1));

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (present_new && !burst_done) begin
      outstanding_nxt = outstanding_r + OUTSTANDING_W'(1);
    end else if (!present_new && burst_done) begin
      outstanding_nxt = outstanding_r - OUTSTANDING_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r    <= 1'b0;
      requests_r    <= '0;
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
      if (present_new) begin
        ar_valid_r <= 1'b1;
        requests_r <= requests_r + BURST_COUNT_W'(1);
      end else begin
        if (i_dram_arready) begin
          ar_valid_r <= 1'b0;
        end
        if (start_accept) begin
          requests_r <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) begin
      next_burst_r <= i_start_addr[AXI_ADDR_W-1:LOAD_ALIGN_BITS];
    end else if (present_new) begin
      next_burst_r <= next_burst_r + BURST_ADDR_W'(1);
    end
    if (present_new) begin
      ar_burst_r <= next_burst_r;
    end
  end

  assign o_dram_arvalid = ar_valid_r;
  assign o_dram_arid = '0;
  assign o_dram_araddr = {ar_burst_r, {LOAD_ALIGN_BITS{1'b0}}};
  assign o_dram_arlen = BURST_LEN;
  assign o_dram_arsize = BURST_SIZE;
  assign o_dram_arburst = BURST_INCR;
  assign o_dram_rready = fetch_r;

  // Register the read data
  assign beat_take = i_dram_rvalid && o_dram_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= beat_take;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_data_r <= i_dram_rdata;
    beat_resp_r <= i_dram_rresp;
    beat_last_r <= i_dram_rlast;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      burst_beat_r <= '0;
    end else if (beat_valid_r) begin
      burst_beat_r <= burst_beat_r + BURST_BEAT_W'(1);
    end
  end

  // Parse, check and write the image
  oph_load_image #(
      .NUM_LANES(NUM_LANES)
  ) u_image (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start_accept),
      .i_beat_take    (beat_take),
      .i_beat_valid   (beat_valid_r),
      .i_beat_data    (beat_data_r),
      .i_beat_resp    (beat_resp_r),
      .o_beat_error   (beat_error),
      .o_error_seen   (error_seen),
      .o_fetch_code   (fetch_code),
      .o_crc          (crc_value),
      .o_crc_done     (crc_done),
      .o_write_pending(write_pending),
      .o_load_we      (o_load_we),
      .o_load_section (o_load_section),
      .o_load_level   (o_load_level),
      .o_load_addr    (o_load_addr),
      .o_load_data    (o_load_data)
  );

  // Drive the outputs
  assign o_bank_valid = bank_valid_r | bank_set;
  assign o_load_bank = load_bank_r;
  assign o_done = success;
  assign o_error = (end_r && !success) || refuse_r;
  assign o_error_code = end_r ? end_code : error_code_r;
  assign o_readback_failed = mismatch_r | ecc_err_r;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_copy_valid
    assign o_copy_valid[engine] = copy_valid_r[engine] | copy_set[engine];
  end

  assign o_crc = crc_out_r;
  assign o_cycles = cycles_out_r;
  assign o_start_ignored = start_ignored_r;
  assign o_load_clear = load_clear_r;
  assign o_readback_start = readback_start_r;
  assign o_load_claim = claim_r;

`ifndef SYNTHESIS
  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles.
  logic [1:0] after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[0], 1'b1} : '0;
  end

  // Read master
  outstanding_limit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    outstanding_r <= OUTSTANDING_W'(AXI_MAX_OUTSTANDING));
  outstanding_underflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   burst_done |-> outstanding_r != '0);
  no_request_after_error_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   error_seen |-> !present_new);
  request_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    requests_r <= BURST_COUNT_W'(IMAGE_BURSTS));
  ar_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    i_rst_n && o_dram_arvalid && !i_dram_arready |=> o_dram_arvalid && $stable(
      o_dram_araddr
  ));
  rready_outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   (outstanding_r != '0) |-> o_dram_rready);
  beat_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   beat_valid_r |-> outstanding_r != '0);
  rlast_position_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    beat_valid_r |-> beat_last_r == (burst_beat_r == BURST_BEAT_W'(AXI_BURST_BEATS - 1)));
  rid_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    i_dram_rvalid && o_dram_rready |-> i_dram_rid == '0);

  // Load bus
  write_after_drain_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   o_load_we |-> fetch_r);
  readback_after_writes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    o_readback_start |-> !o_load_we && !write_pending);
  no_write_in_readback_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    state_r == STATE_READBACK |-> !o_load_we);
  readback_together_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    (state_r == STATE_READBACK) && (|i_readback_done) |-> &i_readback_done);

  // Banks and starts
  armed_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_swap_armed |-> !start_accept);
  load_bank_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && busy_r |=> $stable(
      o_load_bank
  ));
  background_open_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   busy_r && shadow_r |-> !o_load_request);
  written_bank_invalid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    state_r inside {STATE_WAIT_BANK, STATE_FETCH, STATE_READBACK} |-> !bank_valid_r[load_bank_r]);
  write_bank_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    busy_r && shadow_r && (o_load_clear || o_load_we || o_readback_start) |->
      !i_bank_busy[load_bank_r]);

  // Scrubber hand-over
  claim_matches_load_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    o_load_claim == (busy_r ? NUM_BANKS'(1) << load_bank_r : '0));
  write_after_release_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    o_load_clear || o_load_we || o_readback_start |->
      o_load_claim[load_bank_r] && i_scrub_released[load_bank_r]);
  release_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    i_rst_n && released && busy_r |=> !busy_r || i_scrub_released[load_bank_r]);

  // The load bank settles at least two cycles before each command and holds through it
  load_bank_settled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    i_rst_n && after_reset_r[1] && (o_load_clear || o_load_we || o_readback_start) |->
      o_load_bank == $past(o_load_bank) && o_load_bank == $past(o_load_bank, 2));
  clear_before_fetch_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   $rose(fetch_r) |-> o_load_clear);


  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank_check
    bank_raised_at_end_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $rose(
        o_bank_valid[bank]
    ) |-> o_done && (o_load_bank == bank_t'(bank)));
  end

  // Copies
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_copy_check
    copy_in_bank_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      (o_copy_valid[engine] & ~o_bank_valid) == '0);
    copy_under_load_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      state_r inside {STATE_WAIT_BANK, STATE_FETCH, STATE_READBACK} |->
        !o_copy_valid[engine][load_bank_r]);
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
      copy_raised_clean_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        $rose(o_copy_valid[engine][bank]) |->
          o_done && !o_readback_failed[engine] && (o_load_bank == bank_t'(bank)));
    end
  end

  service_clean_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    o_done |-> (o_readback_failed & ~i_fenced) == '0);
  readback_failed_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    i_rst_n && !(o_done || o_error) |=> o_done || o_error || $stable(o_readback_failed));
  readback_failed_without_readback_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    end_r && fetch_failed_r || refuse_r |-> o_readback_failed == '0);

  // Load end
  one_end_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   !(o_done && o_error));
  end_of_load_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    i_rst_n && after_reset_r[0] && (o_done || o_error) |-> $past(busy_r || start_refuse));
  end_idle_bus_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    o_done || o_error |-> !o_dram_arvalid && (outstanding_r == '0));
  busy_ends_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
    i_rst_n && busy_r && (state_nxt == STATE_IDLE) |=> o_done || o_error);
`endif

endmodule
