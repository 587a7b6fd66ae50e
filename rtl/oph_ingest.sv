// Feature stream ingest

module oph_ingest
  import oph_pkg::*;
(
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,
  input  logic                                                   i_feat_tvalid,
  output logic                                                   o_feat_tready,
  input  logic          [      AXIS_DATA_W-1:0]                  i_feat_tdata,
  input  logic          [      FEAT_USER_W-1:0]                  i_feat_tuser,
  input  logic                                                   i_feat_tlast,
  input  logic          [        NUM_BANKS-1:0]                  i_bank_valid,
  input  engine_banks_t                                          i_copy_valid,
  input  engine_banks_t                                          i_engine_bank_ue,
  input  logic                                                   i_fence_write,
  input  engine_mask_t                                           i_fence_value,
  input  logic                                                   i_fence_auto,
  input  engine_mask_t                                           i_walk_ue_valid,
  input  logic          [      NUM_ENGINES-1:0]                  i_walk_ue_bank,
  input  engine_banks_t                                          i_scrub_ue,
  input  logic                                                   i_hold,
  input  logic                                                   i_load_request,
  input  logic                                                   i_load_busy,
  input  logic                                                   i_swap_seq_write,
  input  seq_t                                                   i_swap_seq_data,
  input  logic                                                   i_swap_arm,
  input  logic                                                   i_swap_cancel,
  input  logic                                                   i_ch2_enable,
  input  logic          [           BEAT_W-1:0]                  i_ch2_beat,
  input  logic                                                   i_pair_matched,
  output logic                                                   o_pair_start,
  output logic                                                   o_pair_engine,
  output coord_t                                                 o_pair_coord,
  output logic                                                   o_closed,
  output logic          [      NUM_ENGINES-1:0]                  o_stage_we,
  output logic          [           BEAT_W-1:0]                  o_stage_beat,
  output logic          [      AXIS_DATA_W-1:0]                  o_stage_data,
  output logic          [FEATURES_PER_BEAT-1:0]                  o_stage_invalid,
  output logic          [     START_COPIES-1:0][NUM_ENGINES-1:0] o_start,
  output region_t                                                o_start_region,
  output seq_t                                                   o_start_seq,
  output bank_t                                                  o_start_bank,
  output logic                                                   o_meta_valid,
  output event_meta_t                                            o_meta,
  output bank_t                                                  o_active_bank,
  output logic                                                   o_swap_armed,
  output logic                                                   o_swap_may_come,
  output seq_t                                                   o_swap_seq,
  output seq_t                                                   o_next_seq,
  output logic                                                   o_swap_done,
  output seq_t                                                   o_swap_done_seq,
  output logic                                                   o_swap_refused,
  output logic                                                   o_count_accepted,
  output logic                                                   o_count_overrun,
  output logic                                                   o_count_rejected,
  output logic                                                   o_count_framing,
  output engine_mask_t                                           o_fenced,
  output logic                                                   o_fence_refused,
  output logic                                                   o_fence_auto_done,
  output logic                                                   o_fence_auto_engine
);

  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  localparam int GAP_W = $clog2(HALF_RATE_GAP + 1);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(HALF_RATE_GAP);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_EVENT - 1);

  // Stream handshake
  logic ready_r;
  logic beat;
  logic closed_now;

  // Event framing state
  logic active_r;
  logic active_nxt;
  logic discard_r;
  logic discard_nxt;
  logic reject_r;
  logic reject_nxt;
  logic skipped_r;
  logic [BEAT_W-1:0] beat_index_r;
  logic [BEAT_W-1:0] beat_index_nxt;
  logic [SINCE_W-1:0] since_first_r;
  logic [SINCE_W-1:0] since_first_nxt;
  logic [GAP_W-1:0] since_last_r;
  logic [GAP_W-1:0] since_last_nxt;
  region_t region_r;
  coord_t coord_r;

  // Second channel setting of the event, taken at its first beat
  logic [BEATS_PER_EVENT-1:0] ch2_first_mask;
  logic [BEATS_PER_EVENT-1:0] ch2_mask_r;
  logic ch2_event_r;
  logic stage_masked;

  // Engine choice and acceptance state
  logic target_r;
  logic event_engine_r;
  logic first_engine;
  logic engine_now;
  seq_t seq_r;
  seq_t seq_nxt;
  seq_t seq_inc_r;

  // Fence state and requests, checked in the cycle after their pulse
  engine_mask_t fenced_r;
  engine_mask_t fenced_nxt;
  logic half_rate;
  logic fence_write_r;
  engine_mask_t fence_value_r;
  engine_mask_t walk_ue_r;
  logic [NUM_ENGINES-1:0] walk_ue_bank_r;
  engine_banks_t scrub_ue_r;

  // Fence decisions of this cycle
  logic [NUM_BANKS-1:0] next_banks;
  engine_mask_t auto_request;
  engine_mask_t may_return;
  engine_mask_t auto_granted;
  engine_mask_t auto_state;
  engine_mask_t returning;
  logic auto_refused;
  logic software_refused;
  logic fence_refused_r;
  logic fence_auto_done_r;
  logic fence_auto_engine_r;

  // Swap requests, checked in the cycle after their pulse
  logic seq_write_r;
  seq_t seq_data_r;
  logic arm_r;
  logic cancel_r;

  // Bank and swap state
  bank_t active_bank_r;
  bank_t active_bank_nxt;
  bank_t other_bank;
  logic armed_r;
  logic armed_nxt;
  seq_t swap_seq_r;
  seq_t swap_seq_nxt;
  logic seq_match_r;
  logic seq_match_nxt;
  logic seq_behind_r;
  logic seq_behind_nxt;
  logic match_kept;
  logic match_advanced;
  logic behind_kept;
  logic behind_advanced;
  logic [NUM_BANKS-1:0] bank_ue_in_service;

  // Swap decisions of this cycle
  logic seq_write_ok;
  logic arm_ok;
  logic cancel_ok;
  logic refused;
  logic armed_now;
  logic swap_due;
  bank_t event_bank;
  logic bank_ready;
  logic swap;
  logic swap_may_come;

  // Outcomes of this cycle
  logic first_beat;
  logic overrun;
  logic last_counted;
  logic accept;
  logic rejected;
  logic framing;
  logic stage_write;
  logic [BEAT_W-1:0] stage_beat;

  // Registered outputs
  logic closed_r;
  logic [NUM_ENGINES-1:0] stage_we_r;
  logic [BEAT_W-1:0] stage_beat_r;
  logic [AXIS_DATA_W-1:0] stage_data_r;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid_r;
  logic [START_COPIES-1:0][NUM_ENGINES-1:0] start_r;
  logic meta_valid_r;
  event_meta_t meta_r;
  logic swap_done_r;
  seq_t swap_done_seq_r;
  logic refused_r;
  logic count_accepted_r;
  logic count_overrun_r;
  logic count_rejected_r;
  logic count_framing_r;
  logic pair_start_r;

  // Stage counts that this unit implements
  if (INGEST_STAGES != 1) begin : gen_stage_check
    $error("oph_ingest implements INGEST_STAGES = 1");
  end

  if (NUM_BANKS != 2) begin : gen_bank_check
    $error("oph_ingest swaps between exactly two banks");
  end

  if (NUM_ENGINES != 2) begin : gen_engine_count_check
    $error("oph_ingest fences one of exactly two engines");
  end

  // Return the sign of a - b, taken as a signed difference
  function automatic logic seq_behind(input seq_t a, input seq_t b);
    seq_t difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  assign beat = i_feat_tvalid && ready_r;
  assign closed_now = i_hold || i_load_request;
  assign first_beat = beat && !active_r;

  // Overrun: the release-1.0 spacing of first beats, then the half-rate gap after a last beat
  assign half_rate = |fenced_r;
  assign overrun = first_beat &&
      ((since_first_r < SINCE_FULL) || (half_rate && (since_last_r < GAP_FULL)));

  // Pick the engine at the first beat, the one in service while the other is fenced
  // With one bit of FENCED set, bit 0 names the engine in service. The engine of a beat
  // is taken from the framing state, not from TVALID, to keep the stream input off the
  // copy select.
  assign first_engine = half_rate ? fenced_r[0] : target_r;
  assign engine_now = active_r ? event_engine_r : first_engine;

  // Check the swap requests against the state of this cycle
  always_comb begin
    bank_ue_in_service = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (!fenced_r[engine]) begin
        bank_ue_in_service |= i_engine_bank_ue[engine];
      end
    end
  end

  assign other_bank = !active_bank_r;
  assign seq_write_ok = seq_write_r && !armed_r;
  assign arm_ok = arm_r && !cancel_r && !armed_r && i_bank_valid[other_bank] &&
      !bank_ue_in_service[other_bank] && !i_load_busy && !seq_behind_r;
  assign cancel_ok = cancel_r && !arm_r;
  assign refused = (arm_r && !arm_ok) || (seq_write_r && armed_r);

  // Pick the bank that an event deciding in this cycle would use
  // An arm or cancel checked in this cycle already applies to that event.
  assign armed_now = arm_ok || (armed_r && !cancel_ok);
  assign swap_due = armed_now && seq_match_r;
  assign event_bank = swap_due ? other_bank : active_bank_r;
  assign bank_ready = i_copy_valid[engine_now][event_bank];

  // Flag a swap that the next accepted event can take, for the register block's write hold
  // An arm counts from the cycle it is checked, refused or not. While armed or
  // checking an arm no SWAP_SEQ write is taken, so the registered compare is exact.
  assign swap_may_come = (armed_r || arm_r) && seq_match_r;

  // Mark the two beats whose features the second channel replaces
  // The first beat checks the register itself, later beats the mask taken with it.
  assign ch2_first_mask = i_ch2_enable ? (BEATS_PER_EVENT'({CH2_BEATS{1'b1}}) << i_ch2_beat) : '0;
  assign stage_masked = first_beat ? ch2_first_mask[0] : ch2_mask_r[beat_index_r];

  // Frame events and decide outcomes
  always_comb begin
    active_nxt = active_r;
    discard_nxt = discard_r;
    reject_nxt = reject_r;
    beat_index_nxt = beat_index_r;
    accept = 1'b0;
    rejected = 1'b0;
    framing = 1'b0;
    stage_write = 1'b0;
    stage_beat = beat_index_r;

    if (first_beat) begin
      beat_index_nxt = BEAT_W'(1);
      reject_nxt = closed_now;
      active_nxt = !i_feat_tlast;
      if (overrun) begin
        discard_nxt = !i_feat_tlast;
      end else begin
        discard_nxt = 1'b0;
        stage_write = !stage_masked;
        stage_beat  = '0;
        // A one-beat event ends here
        if (i_feat_tlast) begin
          rejected = reject_nxt || !bank_ready;
          framing  = !rejected;
        end
      end
    end else if (active_r && discard_r) begin
      if (beat && i_feat_tlast) begin
        active_nxt  = 1'b0;
        discard_nxt = 1'b0;
      end
    end else if (active_r) begin
      // Closed in any cycle up to the deciding beat rejects the event
      reject_nxt = reject_r || closed_now;
      if (beat) begin
        stage_write = !stage_masked;
        if (beat_index_r == LAST_BEAT) begin
          rejected = reject_nxt || !bank_ready;
          framing = !rejected && !i_feat_tlast;
          accept = !rejected && i_feat_tlast;
          active_nxt = !i_feat_tlast;
          discard_nxt = !i_feat_tlast;
        end else if (i_feat_tlast) begin
          rejected = reject_nxt || !bank_ready;
          framing = !rejected;
          active_nxt = 1'b0;
        end else begin
          beat_index_nxt = beat_index_r + 1'b1;
        end
      end
    end
  end

  // Count cycles since the last first beat
  always_comb begin
    since_first_nxt = since_first_r;
    if (first_beat) begin
      since_first_nxt = SINCE_W'(1);
    end else if (since_first_r < SINCE_FULL) begin
      since_first_nxt = since_first_r + 1'b1;
    end
  end

  // Count cycles since the TLAST beat of the last event that was not an overrun
  assign last_counted = beat && i_feat_tlast && (first_beat ? !overrun : !skipped_r);

  always_comb begin
    since_last_nxt = since_last_r;
    if (last_counted) begin
      since_last_nxt = GAP_W'(1);
    end else if (since_last_r < GAP_FULL) begin
      since_last_nxt = since_last_r + 1'b1;
    end
  end

  // Swap and advance on an acceptance
  // The stream input reaches only the selects below. The increment comes from
  // a register, and the SWAP_SEQ compare and the behind check for the next
  // cycle are formed from registers for both the kept and the advanced
  // sequence number.
  assign swap = accept && swap_due;
  assign active_bank_nxt = swap ? other_bank : active_bank_r;
  assign armed_nxt = armed_now && !swap;
  assign swap_seq_nxt = seq_write_ok ? seq_data_r : swap_seq_r;
  assign seq_nxt = accept ? seq_inc_r : seq_r;
  assign match_kept = (seq_r == swap_seq_nxt);
  assign match_advanced = (seq_inc_r == swap_seq_nxt);
  assign behind_kept = seq_behind(swap_seq_nxt, seq_r);
  assign behind_advanced = seq_behind(swap_seq_nxt, seq_inc_r);
  assign seq_match_nxt = accept ? match_advanced : match_kept;
  assign seq_behind_nxt = accept ? behind_advanced : behind_kept;

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      active_r <= 1'b0;
      discard_r <= 1'b0;
      reject_r <= 1'b0;
      skipped_r <= 1'b0;
      beat_index_r <= '0;
      since_first_r <= SINCE_FULL;
      since_last_r <= GAP_FULL;
      target_r <= 1'b0;
      event_engine_r <= 1'b0;
      seq_r <= '0;
      closed_r <= 1'b0;
      pair_start_r <= 1'b0;
      ch2_event_r <= 1'b0;
      ch2_mask_r <= '0;
      stage_we_r <= '0;
      start_r <= '0;
      meta_valid_r <= 1'b0;
      count_accepted_r <= 1'b0;
      count_overrun_r <= 1'b0;
      count_rejected_r <= 1'b0;
      count_framing_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      active_r <= active_nxt;
      discard_r <= discard_nxt;
      reject_r <= reject_nxt;
      beat_index_r <= beat_index_nxt;
      since_first_r <= since_first_nxt;
      since_last_r <= since_last_nxt;
      seq_r <= seq_nxt;
      closed_r <= i_load_request;
      pair_start_r <= first_beat && !overrun && i_ch2_enable;
      stage_we_r <= stage_write ? (NUM_ENGINES'(1) << engine_now) : '0;
      start_r <= accept ? {START_COPIES{NUM_ENGINES'(1) << event_engine_r}} : '0;
      meta_valid_r <= accept;
      count_accepted_r <= accept;
      count_overrun_r <= overrun;
      count_rejected_r <= rejected;
      count_framing_r <= framing;
      if (first_beat) begin
        skipped_r <= overrun;
      end
      if (first_beat && !overrun) begin
        event_engine_r <= first_engine;
        ch2_event_r <= i_ch2_enable;
        ch2_mask_r <= ch2_first_mask;
      end
      // Only acceptances move the alternation, to the engine that did not take the event
      if (accept) begin
        target_r <= !event_engine_r;
      end
    end
  end

  // Precompute the next increment
  // After an acceptance the copy is one cycle stale, which is harmless because
  // the next acceptance is an event slot away.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_inc_r <= seq_t'(1);
    end else begin
      seq_inc_r <= seq_r + 1'b1;
    end
  end

  // Register the swap requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_write_r <= 1'b0;
      arm_r <= 1'b0;
      cancel_r <= 1'b0;
    end else begin
      seq_write_r <= i_swap_seq_write;
      arm_r <= i_swap_arm;
      cancel_r <= i_swap_cancel;
    end
  end

  // Take the data in every cycle, because it is used only in the cycle after a write and a
  // write enable here would load 32 bits from one register
  always_ff @(posedge i_clk) begin
    seq_data_r <= i_swap_seq_data;
  end

  // Bank and swap state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_bank_r <= '0;
      armed_r <= 1'b0;
      swap_seq_r <= '0;
      seq_match_r <= 1'b1;
      seq_behind_r <= 1'b0;
      swap_done_r <= 1'b0;
      refused_r <= 1'b0;
    end else begin
      active_bank_r <= active_bank_nxt;
      armed_r <= armed_nxt;
      swap_seq_r <= swap_seq_nxt;
      seq_match_r <= seq_match_nxt;
      seq_behind_r <= seq_behind_nxt;
      swap_done_r <= swap;
      refused_r <= refused;
    end
  end

  // Keep the sequence number of the last swap
  // It changes on the edge that raises o_swap_done and holds until the next swap, so the
  // register block copies it in every cycle and needs no enable from the flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_done_seq_r <= '0;
    end else if (swap) begin
      swap_done_seq_r <= seq_r;
    end
  end

  // Register the fence requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_write_r <= 1'b0;
      walk_ue_r <= '0;
      scrub_ue_r <= '0;
    end else begin
      fence_write_r <= i_fence_write;
      walk_ue_r <= i_walk_ue_valid;
      scrub_ue_r <= i_scrub_ue;
    end
  end

  always_ff @(posedge i_clk) begin
    fence_value_r  <= i_fence_value;
    walk_ue_bank_r <= i_walk_ue_bank;
  end

  // Banks that the next events use: the active bank, and a swap's bank unless cancelled now
  assign next_banks = (armed_r && !cancel_ok) ? '1 : (NUM_BANKS'(1) << active_bank_r);

  // Form the automatic requests and the engines that may return to service
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      auto_request[engine] = i_fence_auto &&
          ((walk_ue_r[engine] && next_banks[walk_ue_bank_r[engine]]) ||
           (|(scrub_ue_r[engine] & next_banks)));
      may_return[engine] = &(~i_bank_valid |
                             (i_copy_valid[engine] & ~i_engine_bank_ue[engine]));
    end
  end

  // Arbitrate engine 0's automatic request, then engine 1's, then the software request
  // Each request sees the state the ones before it left, so a fence granted in this cycle
  // already counts as fenced.
  always_comb begin
    auto_state = fenced_r;
    auto_granted = '0;
    auto_refused = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (auto_request[engine] && !auto_state[engine]) begin
        if (|auto_state) begin
          auto_refused = 1'b1;
        end else begin
          auto_state[engine] = 1'b1;
          auto_granted[engine] = 1'b1;
        end
      end
    end
  end

  assign returning = auto_state & ~fence_value_r;
  assign software_refused = fence_write_r && (fence_value_r != auto_state) &&
      ((fence_value_r == '1) || ((fence_value_r ^ auto_state) == '1) ||
       (|(returning & ~may_return)));
  assign fenced_nxt = (fence_write_r && !software_refused) ? fence_value_r : auto_state;

  // Fence state and outcomes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fenced_r <= '0;
      fence_refused_r <= 1'b0;
      fence_auto_done_r <= 1'b0;
      fence_auto_engine_r <= 1'b0;
    end else begin
      fenced_r <= fenced_nxt;
      fence_refused_r <= auto_refused || software_refused;
      fence_auto_done_r <= |auto_granted;
      if (|auto_granted) begin
        fence_auto_engine_r <= auto_granted[1];
      end
    end
  end

  // Capture the first beat's region and coordinate
  always_ff @(posedge i_clk) begin
    if (first_beat && !overrun) begin
      region_r <= i_feat_tuser[USER_REGION_LSB+:REGION_W];
      coord_r  <= i_feat_tuser[USER_COORD_LSB+:COORD_W];
    end
  end

  // Stage every beat, and let o_stage_we pick those that are written
  always_ff @(posedge i_clk) begin
    stage_beat_r <= stage_beat;
    stage_data_r <= i_feat_tdata;
    stage_invalid_r <= i_feat_tuser[USER_INVALID_LSB+:FEATURES_PER_BEAT];
  end

  // Hand the accepted event to its engine and the metadata queue
  // The fields are captured in every cycle. They are read only with o_start
  // and o_meta_valid, in the cycle after the acceptance, and leaving out the
  // enable keeps the stream input off these flops.
  always_ff @(posedge i_clk) begin
    meta_r.matched <= ch2_event_r && i_pair_matched;
    meta_r.engine <= event_engine_r;
    meta_r.bank <= event_bank;
    meta_r.region <= region_r;
    meta_r.coord <= coord_r;
    meta_r.seq <= seq_r;
  end

  assign o_feat_tready = ready_r;
  assign o_closed = closed_r;
  assign o_stage_we = stage_we_r;
  assign o_stage_beat = stage_beat_r;
  assign o_stage_data = stage_data_r;
  assign o_stage_invalid = stage_invalid_r;
  assign o_start = start_r;
  assign o_pair_start = pair_start_r;
  assign o_pair_engine = event_engine_r;
  assign o_pair_coord = coord_r;
  assign o_start_region = meta_r.region;
  assign o_start_seq = meta_r.seq;
  assign o_start_bank = meta_r.bank;
  assign o_meta_valid = meta_valid_r;
  assign o_meta = meta_r;
  assign o_active_bank = active_bank_r;
  assign o_swap_armed = armed_r;
  assign o_swap_may_come = swap_may_come;
  assign o_swap_seq = swap_seq_nxt;
  assign o_next_seq = seq_r;
  assign o_swap_done = swap_done_r;
  assign o_swap_done_seq = swap_done_seq_r;
  assign o_swap_refused = refused_r;
  assign o_count_accepted = count_accepted_r;
  assign o_count_overrun = count_overrun_r;
  assign o_count_rejected = count_rejected_r;
  assign o_count_framing = count_framing_r;
  assign o_fenced = fenced_r;
  assign o_fence_refused = fence_refused_r;
  assign o_fence_auto_done = fence_auto_done_r;
  assign o_fence_auto_engine = fence_auto_engine_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  logic after_reset_r;
  logic [3:0] outcomes;
  logic [NUM_ENGINES-1:0] start;
  logic last_accepted_r;
  logic last_masked_r;
  logic first_engine_r;
  coord_t first_coord_r;

  always_ff @(posedge i_clk) begin
    after_reset_r  <= i_rst_n;
    last_masked_r  <= ch2_mask_r[LAST_BEAT];
    first_engine_r <= first_engine;
    first_coord_r  <= i_feat_tuser[USER_COORD_LSB+:COORD_W];
  end

  assign outcomes = {o_count_accepted, o_count_overrun, o_count_rejected, o_count_framing};
  assign start = o_start[0];

  // Track the engine of the last accepted event, engine 1 before the first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_accepted_r <= 1'b1;
    end else if (accept) begin
      last_accepted_r <= event_engine_r;
    end
  end

  // Ready follows reset by one cycle
  ready_high_a :
  assert property (disable iff (1'b0) i_rst_n |=> o_feat_tready)
  else $error("oph_ingest: TREADY low after a cycle outside reset");

  ready_low_a :
  assert property (disable iff (1'b0) !i_rst_n |=> !o_feat_tready)
  else $error("oph_ingest: TREADY high after a reset cycle");

  // One outcome per cycle
  one_outcome_a :
  assert property ($onehot0(outcomes))
  else $error("oph_ingest: two outcomes in one cycle");

  // Starts are one-hot, an event slot apart, copied alike and match the queue push
  start_onehot_a :
  assert property ($onehot0(start))
  else $error("oph_ingest: start to both engines");

  start_copies_a :
  assert property (o_start == {START_COPIES{start}})
  else $error("oph_ingest: start copies differ");

  start_spacing_a :
  assert property (i_rst_n && |start |=> !(|start) [* (EVENT_SLOT_CYCLES - 1)])
  else $error("oph_ingest: two starts within an event slot");

  start_meta_a :
  assert property (o_meta_valid == (|start) && o_count_accepted == (|start))
  else $error("oph_ingest: start, metadata push and accepted count differ");

  // A start goes to the engine of its event, and the alternation points away from it
  start_engine_a :
  assert property (|start |-> start[o_meta.engine] && target_r != o_meta.engine)
  else $error("oph_ingest: start to engine %b, metadata names %0d", start, o_meta.engine);

  alternation_a :
  assert property (after_reset_r && $changed(target_r) |-> |start)
  else $error("oph_ingest: alternation moved without a start");

  // The eighth beat's staging write goes with its start, unless the second channel has it
  start_stage_a :
  assert property (after_reset_r && |start |-> o_stage_beat == LAST_BEAT
                   && o_stage_we == (last_masked_r ? '0 : start))
  else $error("oph_ingest: start without the eighth staging write");

  // The second channel's beats of an event are never written from the stream
  ch2_masked_a :
  assert property (stage_write |-> !stage_masked)
  else $error("oph_ingest: beat %0d written over the second channel's features", stage_beat);

  ch2_mask_a :
  assert property (i_rst_n && first_beat && !overrun |=>
                   $countones(ch2_mask_r) == (ch2_event_r ? 2 : 0))
  else $error("oph_ingest: second channel mask %b", ch2_mask_r);

  // A match starts in the cycle after every first beat that is no overrun while ENABLE is 1
  pair_start_a :
  assert property (i_rst_n |=> o_pair_start == $past(first_beat && !overrun && i_ch2_enable))
  else $error("oph_ingest: match start does not follow the first beat");

  pair_event_a :
  assert property (after_reset_r && o_pair_start |-> o_pair_engine == first_engine_r
                   && o_pair_coord == first_coord_r)
  else $error("oph_ingest: match start with another engine or coordinate");

  // MATCHED goes only with an event whose match ran
  matched_a :
  assert property (after_reset_r && o_meta_valid && o_meta.matched |-> $past(ch2_event_r))
  else $error("oph_ingest: MATCHED set on an event without a match");

  stage_onehot_a :
  assert property ($onehot0(o_stage_we))
  else $error("oph_ingest: staging write to both engines");

  // Closed flag follows the load request and blocks acceptance
  closed_rise_a :
  assert property (i_rst_n && i_load_request |=> o_closed)
  else $error("oph_ingest: closed flag missing after a load request");

  closed_fall_a :
  assert property (i_rst_n && !i_load_request |=> !o_closed)
  else $error("oph_ingest: closed flag without a load request");

  closed_accept_a :
  assert property (o_closed || closed_now |-> !accept)
  else $error("oph_ingest: event accepted while closed");

  // The registered increment, compare and behind check are exact when used
  seq_inc_a :
  assert property (accept |-> seq_inc_r == seq_r + 1'b1)
  else $error("oph_ingest: stale sequence increment at an acceptance");

  seq_match_a :
  assert property (seq_match_r == (seq_r == swap_seq_r))
  else $error("oph_ingest: SWAP_SEQ compare differs from the registers");

  seq_behind_a :
  assert property (seq_behind_r == seq_behind(swap_seq_r, seq_r))
  else $error("oph_ingest: behind check differs from the registers");

  // One swap request per cycle, apart from an arm and a cancel written together
  request_one_a :
  assert property (!(i_swap_seq_write && (i_swap_arm || i_swap_cancel)))
  else $error("oph_ingest: SWAP_SEQ write together with an arm or cancel");

  // Every accepted event uses a copy of its bank that its own engine verified
  accept_bank_a :
  assert property (accept |-> i_copy_valid[event_engine_r][event_bank])
  else $error("oph_ingest: event accepted on engine %0d with its copy of bank %0d not valid",
              event_engine_r, event_bank);

  // A swap flips the bank, disarms and reports the SWAP_SEQ it matched
  swap_a :
  assert property (i_rst_n && swap |=> o_swap_done && o_active_bank != $past(
      active_bank_r
  ) && !o_swap_armed && o_swap_done_seq == $past(
      swap_seq_r
  ) && o_start_bank == o_active_bank)
  else $error("oph_ingest: swap not carried out");

  swap_seq_kept_a :
  assert property (i_rst_n && !swap |=> $stable(o_swap_done_seq))
  else $error("oph_ingest: sequence number of the last swap changed without a swap");

  bank_change_a :
  assert property (after_reset_r && $changed(active_bank_r) |-> o_swap_done)
  else $error("oph_ingest: active bank changed without a swap");

  // The write-hold flag is the armed or checked swap with SWAP_SEQ equal to NEXT_SEQ
  swap_may_come_a :
  assert property (o_swap_may_come == ((armed_r || arm_r) && (o_swap_seq == o_next_seq)))
  else $error("oph_ingest: swap flag differs from SWAP_SEQ and NEXT_SEQ");

  // An arm to a bank with an uncorrectable error in an engine in service is refused
  arm_bank_ue_a :
  assert property (arm_r && bank_ue_in_service[other_bank] |-> refused)
  else $error("oph_ingest: arm taken to bank %0d with an uncorrectable error", other_bank);

  // A refused request leaves the swap state alone
  refused_a :
  assert property (i_rst_n && refused && !swap |=> $stable(
      armed_r
  ) && $stable(
      swap_seq_r
  ) && $stable(
      active_bank_r
  ))
  else $error("oph_ingest: refused swap request changed the swap state");

  // Never both engines fenced
  fence_one_a :
  assert property (o_fenced != '1)
  else $error("oph_ingest: both engines fenced");

  // FENCED changes only through a request checked in the cycle before
  fence_change_a :
  assert property (after_reset_r && $changed(fenced_r) |-> $past(
      fence_write_r || (|auto_granted)
  ))
  else $error("oph_ingest: FENCED changed to %b with no request", fenced_r);

  // A refused request leaves FENCED alone, and no engine returns that may not
  fence_refused_a :
  assert property (i_rst_n && software_refused && auto_granted == '0 |=> $stable(fenced_r))
  else $error("oph_ingest: refused fence request changed FENCED");

  fence_return_a :
  assert property (i_rst_n && fence_write_r |=>
                   (($past(fenced_r) & ~fenced_r & ~$past(may_return)) == '0))
  else $error("oph_ingest: engine returned to service with a copy not loaded and checked");

  // No event starts on a fenced engine, and with both in service the alternation decides
  first_fenced_a :
  assert property (first_beat && !overrun |-> !fenced_r[first_engine])
  else $error("oph_ingest: event started on fenced engine %0d", first_engine);

  first_pointer_a :
  assert property (first_beat && !overrun && !half_rate |-> first_engine != last_accepted_r)
  else $error("oph_ingest: event sent to engine %0d, which took the last accepted event",
              first_engine);

  // Each engine's starts are 16 cycles apart, and its staging rests for 8 cycles after one
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_check
    engine_spacing_a :
    assert property (i_rst_n && start[engine] |=> !start[engine] [* (NUM_SLOTS - 1)])
    else $error("oph_ingest: two starts of engine %0d within %0d cycles", engine, NUM_SLOTS);

    engine_staging_a :
    assert property (i_rst_n && start[engine] |=> !o_stage_we[engine] [* EVENT_SLOT_CYCLES])
    else $error("oph_ingest: staging write to engine %0d under its last event", engine);
  end
`endif

endmodule
