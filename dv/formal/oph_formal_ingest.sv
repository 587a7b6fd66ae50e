// Ingest proof wrapper

module oph_formal_ingest
  import oph_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_feat_tvalid,
  input  logic          [AXIS_DATA_W-1:0] i_feat_tdata,
  input  logic          [FEAT_USER_W-1:0] i_feat_tuser,
  input  logic                            i_feat_tlast,
  input  logic          [  NUM_BANKS-1:0] i_bank_valid,
  input  engine_banks_t                   i_copy_valid,
  input  engine_banks_t                   i_engine_bank_ue,
  input  logic                            i_fence_write,
  input  engine_mask_t                    i_fence_value,
  input  logic                            i_fence_auto,
  input  engine_mask_t                    i_walk_ue_valid,
  input  logic          [NUM_ENGINES-1:0] i_walk_ue_bank,
  input  engine_banks_t                   i_scrub_ue,
  input  logic                            i_hold,
  input  logic                            i_load_request,
  input  logic                            i_load_busy,
  input  logic                            i_swap_seq_write,
  input  seq_t                            i_swap_seq_data,
  input  logic                            i_swap_arm,
  input  logic                            i_swap_cancel,
  input  logic                            i_ch2_enable,
  input  logic          [     BEAT_W-1:0] i_ch2_beat,
  input  logic                            i_pair_matched,
  output logic                            o_feat_tready,
  output seq_t                            o_next_seq,
  output engine_mask_t                    o_fenced
);

  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  localparam int GAP_W = $clog2(HALF_RATE_GAP + 1);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(HALF_RATE_GAP);
  localparam int ENGINE_SINCE_W = $clog2(NUM_SLOTS + 1);
  localparam logic [ENGINE_SINCE_W-1:0] ENGINE_SINCE_FULL = ENGINE_SINCE_W'(NUM_SLOTS);
  localparam logic [ENGINE_SINCE_W-1:0] STAGE_REST = ENGINE_SINCE_W'(EVENT_SLOT_CYCLES + 1);
  localparam int PACKET_W = $clog2(BEATS_PER_EVENT + 1);
  localparam logic [PACKET_W-1:0] PACKET_FULL = PACKET_W'(BEATS_PER_EVENT);
  localparam logic [PACKET_W-1:0] PACKET_LAST = PACKET_W'(BEATS_PER_EVENT - 1);

  logic closed;
  logic [NUM_ENGINES-1:0] stage_we;
  logic [BEAT_W-1:0] stage_beat;
  logic [AXIS_DATA_W-1:0] stage_data;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid;
  logic [START_COPIES-1:0][NUM_ENGINES-1:0] start_copies;
  logic [NUM_ENGINES-1:0] start;
  region_t start_region;
  seq_t start_seq;
  bank_t start_bank;
  logic meta_valid;
  event_meta_t meta;
  bank_t active_bank;
  logic swap_armed;
  logic swap_may_come;
  seq_t swap_seq;
  seq_t next_seq;
  logic swap_done;
  seq_t swap_done_seq;
  logic swap_refused;
  logic count_accepted;
  logic count_overrun;
  logic count_rejected;
  logic count_framing;
  engine_mask_t fenced;
  logic fence_refused;
  logic fence_auto_done;
  logic fence_auto_engine;
  logic pair_start;
  logic pair_engine;
  coord_t pair_coord;

  oph_ingest u_ingest (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_feat_tvalid      (i_feat_tvalid),
    .o_feat_tready      (o_feat_tready),
    .i_feat_tdata       (i_feat_tdata),
    .i_feat_tuser       (i_feat_tuser),
    .i_feat_tlast       (i_feat_tlast),
    .i_bank_valid       (i_bank_valid),
    .i_copy_valid       (i_copy_valid),
    .i_engine_bank_ue   (i_engine_bank_ue),
    .i_fence_write      (i_fence_write),
    .i_fence_value      (i_fence_value),
    .i_fence_auto       (i_fence_auto),
    .i_walk_ue_valid    (i_walk_ue_valid),
    .i_walk_ue_bank     (i_walk_ue_bank),
    .i_scrub_ue         (i_scrub_ue),
    .i_hold             (i_hold),
    .i_load_request     (i_load_request),
    .i_load_busy        (i_load_busy),
    .i_swap_seq_write   (i_swap_seq_write),
    .i_swap_seq_data    (i_swap_seq_data),
    .i_swap_arm         (i_swap_arm),
    .i_swap_cancel      (i_swap_cancel),
    .i_ch2_enable       (i_ch2_enable),
    .i_ch2_beat         (i_ch2_beat),
    .i_pair_matched     (i_pair_matched),
    .o_pair_start       (pair_start),
    .o_pair_engine      (pair_engine),
    .o_pair_coord       (pair_coord),
    .o_closed           (closed),
    .o_stage_we         (stage_we),
    .o_stage_beat       (stage_beat),
    .o_stage_data       (stage_data),
    .o_stage_invalid    (stage_invalid),
    .o_start            (start_copies),
    .o_start_region     (start_region),
    .o_start_seq        (start_seq),
    .o_start_bank       (start_bank),
    .o_meta_valid       (meta_valid),
    .o_meta             (meta),
    .o_active_bank      (active_bank),
    .o_swap_armed       (swap_armed),
    .o_swap_may_come    (swap_may_come),
    .o_swap_seq         (swap_seq),
    .o_next_seq         (next_seq),
    .o_swap_done        (swap_done),
    .o_swap_done_seq    (swap_done_seq),
    .o_swap_refused     (swap_refused),
    .o_count_accepted   (count_accepted),
    .o_count_overrun    (count_overrun),
    .o_count_rejected   (count_rejected),
    .o_count_framing    (count_framing),
    .o_fenced           (fenced),
    .o_fence_refused    (fence_refused),
    .o_fence_auto_done  (fence_auto_done),
    .o_fence_auto_engine(fence_auto_engine)
  );

  assign start = start_copies[0];
  assign o_next_seq = next_seq;
  assign o_fenced = fenced;

  // Packets as delimited by TLAST
  logic beat;
  logic first_beat;
  logic in_packet_r;
  logic first_r;
  logic last_r;

  assign beat = i_feat_tvalid && o_feat_tready;
  assign first_beat = beat && !in_packet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      first_r <= 1'b0;
      last_r <= 1'b0;
    end else begin
      if (beat) begin
        in_packet_r <= !i_feat_tlast;
      end
      first_r <= first_beat;
      last_r  <= beat && i_feat_tlast;
    end
  end

  // Outcomes owed to packets whose first beat has been seen
  logic [3:0] outcomes;
  logic outcome;
  logic [1:0] owed_r;
  logic [1:0] owed_nxt;

  assign outcomes = {count_accepted, count_overrun, count_rejected, count_framing};
  assign outcome  = |outcomes;
  assign owed_nxt = owed_r + 2'(first_r) - 2'(outcome);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_nxt;
    end
  end

  // Closed at any cycle of the packet up to its decision
  logic blocked_now;
  logic blocked_r;

  assign blocked_now = first_beat ? (i_hold || i_load_request) :
      (blocked_r || i_hold || i_load_request);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= 1'b1;
    end else begin
      blocked_r <= blocked_now;
    end
  end

  // Fence requests as the specification checks them, one cycle after the pulse
  logic request_fence_r;
  engine_mask_t request_value_r;
  engine_mask_t request_walk_r;
  logic [NUM_ENGINES-1:0] request_walk_bank_r;
  engine_banks_t request_scrub_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_fence_r <= 1'b0;
      request_walk_r  <= '0;
      request_scrub_r <= '0;
    end else begin
      request_fence_r <= i_fence_write;
      request_walk_r  <= i_walk_ue_valid;
      request_scrub_r <= i_scrub_ue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fence_write) begin
      request_value_r <= i_fence_value;
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (i_walk_ue_valid[engine]) begin
        request_walk_bank_r[engine] <= i_walk_ue_bank[engine];
      end
    end
  end

  // Swap requests as the specification checks them, one cycle after the pulse
  logic request_write_r;
  seq_t request_data_r;
  logic request_arm_r;
  logic request_cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_write_r  <= 1'b0;
      request_arm_r    <= 1'b0;
      request_cancel_r <= 1'b0;
    end else begin
      request_write_r  <= i_swap_seq_write;
      request_arm_r    <= i_swap_arm;
      request_cancel_r <= i_swap_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_swap_seq_write) begin
      request_data_r <= i_swap_seq_data;
    end
  end

  // Reference state of the banks, the swap and the fence
  bank_t ref_active_r;
  logic ref_armed_r;
  seq_t ref_swap_seq_r;
  seq_t ref_seq_r;
  engine_mask_t ref_fenced_r;
  logic ref_event_engine_r;
  logic [GAP_W-1:0] since_last_r;

  // Reference fence decisions of this cycle, engine 0's automatic request first, then
  // engine 1's, then the software request, each against the state the ones before left
  logic ref_cancel_taken;
  logic [NUM_BANKS-1:0] ref_next_banks;
  engine_mask_t ref_auto;
  engine_mask_t ref_may_return;
  logic ref_grant0;
  logic ref_refuse0;
  engine_mask_t ref_after0;
  logic ref_grant1;
  logic ref_refuse1;
  engine_mask_t ref_after1;
  logic ref_software_change;
  logic ref_software_grant;
  logic ref_software_refuse;
  engine_mask_t ref_fenced_nxt;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ref_next_banks[bank] = (ref_active_r == bank_t'(bank)) ||
          (ref_armed_r && !ref_cancel_taken && (ref_active_r != bank_t'(bank)));
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      ref_auto[engine] = i_fence_auto &&
          ((request_walk_r[engine] && ref_next_banks[request_walk_bank_r[engine]]) ||
           ((request_scrub_r[engine] & ref_next_banks) != '0));
      ref_may_return[engine] = 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (i_bank_valid[bank] &&
            (!i_copy_valid[engine][bank] || i_engine_bank_ue[engine][bank])) begin
          ref_may_return[engine] = 1'b0;
        end
      end
    end
  end

  assign ref_grant0 = ref_auto[0] && ref_fenced_r == 2'b00;
  assign ref_refuse0 = ref_auto[0] && ref_fenced_r == 2'b10;
  assign ref_after0 = ref_grant0 ? 2'b01 : ref_fenced_r;
  assign ref_grant1 = ref_auto[1] && ref_after0 == 2'b00;
  assign ref_refuse1 = ref_auto[1] && ref_after0 == 2'b01;
  assign ref_after1 = ref_grant1 ? 2'b10 : ref_after0;
  assign ref_software_change = request_fence_r && request_value_r != ref_after1;
  assign ref_software_grant = ref_software_change && request_value_r != 2'b11 &&
      (ref_after1 == 2'b00 || (request_value_r == 2'b00 && ref_may_return[ref_after1[1]]));
  assign ref_software_refuse = ref_software_change && !ref_software_grant;
  assign ref_fenced_nxt = ref_software_grant ? request_value_r : ref_after1;

  // Engine of the last accepted event, a start in this cycle included, one-hot
  logic [NUM_ENGINES-1:0] last_start_r;
  logic [NUM_ENGINES-1:0] last_engine;
  logic ref_in_service;
  logic ref_pointer;
  logic ref_first_engine;
  logic ref_engine_now;

  assign last_engine = (start != '0) ? start : last_start_r;
  assign ref_in_service = (ref_fenced_r == 2'b01) ? 1'b1 : 1'b0;
  assign ref_pointer = (last_engine == 2'b01) ? 1'b1 : 1'b0;
  assign ref_first_engine = (ref_fenced_r != '0) ? ref_in_service : ref_pointer;
  assign ref_engine_now = first_beat ? ref_first_engine : ref_event_engine_r;

  // Beats of the packet, the spacing of first beats and the gap after a last beat
  logic [SINCE_W-1:0] since_first_r;
  logic packet_overrun_r;
  logic [PACKET_W-1:0] packet_beats_r;
  logic packet_overrun;
  logic [PACKET_W-1:0] beat_place;
  logic deciding;
  logic ref_overrun;

  assign ref_overrun = first_beat && ((since_first_r < SINCE_FULL) ||
                                      (ref_fenced_r != '0 && since_last_r < GAP_FULL));
  assign packet_overrun = first_beat ? ref_overrun : packet_overrun_r;
  assign beat_place = first_beat ? '0 : packet_beats_r;
  assign deciding = beat && !packet_overrun && (beat_place < PACKET_FULL) &&
      (i_feat_tlast || beat_place == PACKET_LAST);

  // Second channel setting of the event, taken at its first beat, and the two beats it takes
  logic ref_ch2_event_r;
  logic [BEAT_W-1:0] ref_ch2_beat_r;
  logic ref_ch2_now;
  logic [BEAT_W-1:0] ref_ch2_beat_now;
  logic ref_masked;
  logic [BEATS_PER_EVENT-1:0] ref_ch2_mask;

  assign ref_ch2_now = first_beat ? i_ch2_enable : ref_ch2_event_r;
  assign ref_ch2_beat_now = first_beat ? i_ch2_beat : ref_ch2_beat_r;
  assign ref_masked = ref_ch2_now && (beat_place == PACKET_W'(ref_ch2_beat_now) ||
                                      beat_place == PACKET_W'(ref_ch2_beat_now) + 1'b1);

  // Beat mask of the event as the unit keeps it, for the strengthening assertions
  assign ref_ch2_mask = ref_ch2_event_r ?
      BEATS_PER_EVENT'(BEATS_PER_EVENT'(2'b11) << ref_ch2_beat_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_ch2_event_r <= 1'b0;
      ref_ch2_beat_r  <= '0;
    end else if (first_beat && !ref_overrun) begin
      ref_ch2_event_r <= i_ch2_enable;
      ref_ch2_beat_r  <= i_ch2_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_first_r <= SINCE_FULL;
      since_last_r <= GAP_FULL;
      packet_overrun_r <= 1'b0;
      packet_beats_r <= '0;
    end else begin
      if (first_beat) begin
        since_first_r <= SINCE_W'(1);
      end else if (since_first_r < SINCE_FULL) begin
        since_first_r <= since_first_r + 1'b1;
      end
      if (beat && i_feat_tlast && !packet_overrun) begin
        since_last_r <= GAP_W'(1);
      end else if (since_last_r < GAP_FULL) begin
        since_last_r <= since_last_r + 1'b1;
      end
      if (beat) begin
        packet_overrun_r <= packet_overrun;
        packet_beats_r   <= (beat_place >= PACKET_FULL) ? PACKET_FULL : beat_place + 1'b1;
      end
    end
  end

  // Reference decisions of this cycle
  seq_t ref_distance;
  logic ref_behind;
  logic [NUM_BANKS-1:0] ref_bank_ue;
  logic ref_arm_taken;
  logic ref_armed_now;
  seq_t ref_swap_seq_now;
  logic ref_swap_due;
  bank_t ref_bank;
  logic ref_rejected;
  logic ref_accept;
  logic ref_framing;
  logic ref_swap;
  logic ref_refused;
  logic quiet_armed;
  bank_t quiet_active;
  logic ref_may_come;
  logic ref_beat_write;
  logic ref_stage_write;

  // An arm looks at BANK_UE of the engines in service only
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ref_bank_ue[bank] = (!ref_fenced_r[0] && i_engine_bank_ue[0][bank]) ||
          (!ref_fenced_r[1] && i_engine_bank_ue[1][bank]);
    end
  end

  assign ref_distance = ref_swap_seq_r - ref_seq_r;
  assign ref_behind = $signed(ref_distance) < 0;
  assign ref_arm_taken = request_arm_r && !request_cancel_r && !ref_armed_r &&
      i_bank_valid[!ref_active_r] && !ref_bank_ue[!ref_active_r] && !i_load_busy && !ref_behind;
  assign ref_cancel_taken = request_cancel_r && !request_arm_r && ref_armed_r;
  assign ref_armed_now = ref_arm_taken || (ref_armed_r && !ref_cancel_taken);
  assign ref_swap_seq_now = (request_write_r && !ref_armed_r) ? request_data_r : ref_swap_seq_r;
  assign ref_swap_due = ref_armed_now && (ref_seq_r == ref_swap_seq_r);
  assign ref_bank = ref_swap_due ? !ref_active_r : ref_active_r;

  // Acceptance checks the copy of the event's own engine
  assign ref_rejected = deciding && (blocked_now || !i_copy_valid[ref_engine_now][ref_bank]);
  assign ref_accept = deciding && !ref_rejected && i_feat_tlast && (beat_place == PACKET_LAST);
  assign ref_framing = deciding && !ref_rejected && !ref_accept;
  assign ref_swap = ref_accept && ref_swap_due;
  assign ref_refused = (request_arm_r && !ref_arm_taken) || (request_write_r && ref_armed_r);
  assign ref_beat_write = beat && !packet_overrun && (beat_place < PACKET_FULL);
  assign ref_stage_write = ref_beat_write && !ref_masked;

  // A swap that the next accepted event can take holds decision register writes: armed or
  // an arm under check, with SWAP_SEQ as the register block reads it equal to NEXT_SEQ
  assign ref_may_come = (ref_armed_r || request_arm_r) && (ref_swap_seq_now == ref_seq_r);

  // The swap state as it would be without this cycle's request
  assign quiet_armed = ref_armed_r && !(ref_accept && ref_seq_r == ref_swap_seq_r);
  assign quiet_active = (ref_armed_r && ref_accept && ref_seq_r == ref_swap_seq_r) ?
      !ref_active_r : ref_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_active_r <= '0;
      ref_armed_r <= 1'b0;
      ref_swap_seq_r <= '0;
      ref_seq_r <= '0;
      ref_fenced_r <= '0;
      ref_event_engine_r <= 1'b0;
    end else begin
      ref_active_r <= ref_swap ? !ref_active_r : ref_active_r;
      ref_armed_r <= ref_armed_now && !ref_swap;
      ref_swap_seq_r <= ref_swap_seq_now;
      ref_seq_r <= ref_seq_r + seq_t'(ref_accept);
      ref_fenced_r <= ref_fenced_nxt;
      if (first_beat && !ref_overrun) begin
        ref_event_engine_r <= ref_first_engine;
      end
    end
  end

  // Reference results, one cycle later as the unit reports them
  logic [3:0] ref_outcomes_r;
  bank_t ref_bank_r;
  logic ref_swap_r;
  logic ref_refused_r;
  logic ref_armed_now_r;
  seq_t ref_swap_seq_now_r;
  logic quiet_armed_r;
  bank_t quiet_active_r;
  seq_t quiet_swap_seq_r;
  bank_t active_bank_r;
  logic ref_fence_refused_r;
  logic ref_auto_done_r;
  logic ref_auto_engine_r;
  logic ref_stage_write_r;
  logic ref_stage_engine_r;
  seq_t ref_last_seq_r;
  logic ref_pair_start_r;
  logic ref_pair_engine_r;
  coord_t ref_pair_coord_r;
  logic ref_matched_r;
  logic stage_ch2_r;
  logic [BEAT_W-1:0] stage_ch2_beat_r;
  logic [PACKET_W-1:0] stage_place_r;
  engine_mask_t fenced_before_r;
  logic [NUM_ENGINES-1:0] last_engine_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_outcomes_r <= '0;
      ref_swap_r <= 1'b0;
      ref_refused_r <= 1'b0;
      ref_armed_now_r <= 1'b0;
      active_bank_r <= '0;
      ref_fence_refused_r <= 1'b0;
      ref_auto_done_r <= 1'b0;
      ref_auto_engine_r <= 1'b0;
      ref_stage_write_r <= 1'b0;
      ref_last_seq_r <= '0;
      ref_pair_start_r <= 1'b0;
      stage_ch2_r <= 1'b0;
      fenced_before_r <= '0;
      last_engine_before_r <= NUM_ENGINES'(2);
    end else begin
      ref_outcomes_r <= {ref_accept, ref_overrun, ref_rejected, ref_framing};
      ref_swap_r <= ref_swap;
      ref_refused_r <= ref_refused;
      ref_armed_now_r <= ref_armed_now;
      active_bank_r <= active_bank;
      ref_fence_refused_r <= ref_refuse0 || ref_refuse1 || ref_software_refuse;
      ref_auto_done_r <= ref_grant0 || ref_grant1;
      if (ref_grant0 || ref_grant1) begin
        ref_auto_engine_r <= ref_grant1;
      end
      ref_stage_write_r <= ref_stage_write;
      ref_pair_start_r <= first_beat && !ref_overrun && i_ch2_enable;
      stage_ch2_r <= ref_ch2_now;
      if (ref_swap) begin
        ref_last_seq_r <= ref_swap_seq_r;
      end
      fenced_before_r <= fenced;
      last_engine_before_r <= last_engine;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_bank_r <= ref_bank;
    ref_swap_seq_now_r <= ref_swap_seq_now;
    quiet_armed_r <= quiet_armed;
    quiet_active_r <= quiet_active;
    quiet_swap_seq_r <= ref_swap_seq_r;
    ref_stage_engine_r <= ref_engine_now;
    ref_pair_engine_r <= ref_first_engine;
    ref_pair_coord_r <= i_feat_tuser[USER_COORD_LSB+:COORD_W];
    ref_matched_r <= ref_ch2_now && i_pair_matched;
    stage_ch2_beat_r <= ref_ch2_beat_now;
    stage_place_r <= beat_place;
  end

  // Starts: last engine, spacing per block and per engine, and sequence numbers
  logic [SINCE_W-1:0] since_start_r;
  logic [NUM_ENGINES-1:0][ENGINE_SINCE_W-1:0] since_engine_r;
  seq_t start_count_r;
  logic start_any;
  logic first_write;

  assign start_any = |start;
  assign first_write = (stage_we != '0) && (stage_beat == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_start_r  <= NUM_ENGINES'(2);
      since_start_r <= SINCE_FULL;
      start_count_r <= '0;
    end else begin
      if (start_any) begin
        last_start_r  <= start;
        since_start_r <= SINCE_W'(1);
        start_count_r <= start_count_r + 1'b1;
      end else if (since_start_r < SINCE_FULL) begin
        since_start_r <= since_start_r + 1'b1;
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_since_engine
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        since_engine_r[engine] <= ENGINE_SINCE_FULL;
      end else if (start[engine]) begin
        since_engine_r[engine] <= ENGINE_SINCE_W'(1);
      end else if (since_engine_r[engine] < ENGINE_SINCE_FULL) begin
        since_engine_r[engine] <= since_engine_r[engine] + 1'b1;
      end
    end
  end

  // Helpers for the spacing invariants: the least count an engine can show while a packet
  // of it is under way, and the count of the engine that started less recently
  logic [ENGINE_SINCE_W-1:0] packet_least;
  logic [ENGINE_SINCE_W-1:0] least_other;
  logic [ENGINE_SINCE_W-1:0] packet_since;
  logic [ENGINE_SINCE_W-1:0] last_since;
  logic [ENGINE_SINCE_W-1:0] other_since;

  assign packet_least = (packet_beats_r >= PACKET_W'(NUM_SLOTS - EVENT_SLOT_CYCLES)) ?
      ENGINE_SINCE_FULL : ENGINE_SINCE_W'(EVENT_SLOT_CYCLES) + ENGINE_SINCE_W'(packet_beats_r);
  assign packet_since = since_engine_r[ref_event_engine_r];
  assign last_since = since_engine_r[last_start_r[1]];
  assign other_since = since_engine_r[!last_start_r[1]];
  assign least_other = (last_since >= ENGINE_SINCE_W'(NUM_SLOTS - EVENT_SLOT_CYCLES)) ?
      ENGINE_SINCE_FULL : last_since + ENGINE_SINCE_W'(EVENT_SLOT_CYCLES);

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // The register block sends one swap request per write
  request_one_m :
  assume property (@(posedge i_clk) !(i_swap_seq_write && (i_swap_arm || i_swap_cancel)));

  // Exactly one outcome per packet, by the cycle after its last beat
  outcome_owed_p :
  assert property (@(posedge i_clk) !i_rst_n || !outcome || (owed_r + 2'(first_r) == 2'd1));

  outcome_one_p :
  assert property (@(posedge i_clk) !i_rst_n || (outcomes & (outcomes - 1'b1)) == '0);

  outcome_by_last_p :
  assert property (@(posedge i_clk) !i_rst_n || !last_r || owed_nxt == '0);

  // Each outcome is the one the specification gives, half rate and copy validity included
  outcome_ref_p :
  assert property (@(posedge i_clk) !i_rst_n || outcomes == ref_outcomes_r);

  // Starts go to one engine at a time, with every copy alike
  start_onehot_p :
  assert property (@(posedge i_clk) !i_rst_n || (start & (start - 1'b1)) == '0);

  start_copies_p :
  assert property (@(posedge i_clk) !i_rst_n || start_copies == {START_COPIES{start}});

  // At most one start per event slot
  start_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || since_start_r == SINCE_FULL);

  // No start for a packet that saw the ingest closed
  start_open_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || (!blocked_r && !closed));

  // A start follows a last beat, goes to its event's engine and numbers events without gaps
  start_seq_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any ||
                   (last_r && meta_valid && count_accepted && start_seq == start_count_r &&
                    meta.seq == start_count_r && start[meta.engine] &&
                    meta.engine == ref_event_engine_r));

  // Every accepted event carries the bank that it would use at its deciding beat
  start_bank_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any ||
                   (start_bank == ref_bank_r && meta.bank == ref_bank_r));

  // The bank state and the sequence numbers follow the specification
  swap_state_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (active_bank == ref_active_r && swap_armed == ref_armed_r &&
                    swap_seq == ref_swap_seq_now && next_seq == ref_seq_r));

  // The swap happens exactly at the accepted event with the armed SWAP_SEQ
  swap_exact_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (swap_done == (start_any && ref_armed_now_r && meta.seq == ref_swap_seq_now_r) &&
                    swap_done == ref_swap_r && (active_bank != active_bank_r) == swap_done &&
                    (!swap_done || (swap_done_seq == meta.seq && start_bank == active_bank))));

  // The sequence number of the last swap holds from its swap to the next
  last_seq_p :
  assert property (@(posedge i_clk) !i_rst_n || swap_done_seq == ref_last_seq_r);

  // A refused request changes nothing but the refusal
  refused_p :
  assert property (@(posedge i_clk) !i_rst_n || swap_refused == ref_refused_r);

  // The write-hold flag follows the specification
  may_come_p :
  assert property (@(posedge i_clk) !i_rst_n || swap_may_come == ref_may_come);

  refused_quiet_p :
  assert property (@(posedge i_clk) !i_rst_n || !ref_refused_r ||
                   (swap_armed == quiet_armed_r && active_bank == quiet_active_r &&
                    (request_write_r || swap_seq == quiet_swap_seq_r)));

  // FENCED, refusals and automatic fences follow the arbiter of the specification
  fence_ref_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (fenced == ref_fenced_r && fence_refused == ref_fence_refused_r &&
                    fence_auto_done == ref_auto_done_r &&
                    (!fence_auto_done || fence_auto_engine == ref_auto_engine_r)));

  // Never both engines fenced
  fence_one_p :
  assert property (@(posedge i_clk) !i_rst_n || fenced != '1);

  // Every staging write goes to the engine that the specification picks for its event
  stage_ref_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   stage_we == (ref_stage_write_r ? (NUM_ENGINES'(1) << ref_stage_engine_r) : '0));

  // No event starts on an engine whose fence has taken effect
  fence_first_p :
  assert property (@(posedge i_clk) !i_rst_n || !first_write || (stage_we & fenced_before_r) == '0);

  // With both engines in service an event goes to the engine that did not take the last
  // accepted event
  pointer_p :
  assert property (@(posedge i_clk) !i_rst_n || !first_write || fenced_before_r != '0 ||
                   stage_we == ~last_engine_before_r);

  // Every staging write carries the place of its beat in the event
  stage_beat_p :
  assert property (@(posedge i_clk) !i_rst_n || stage_we == '0 ||
                   PACKET_W'(stage_beat) == stage_place_r);

  // While the second channel is enabled for an event, its beats BEAT and BEAT + 1 are never
  // written from the stream, with both taken at the first beat
  ch2_mask_p :
  assert property (@(posedge i_clk) !i_rst_n || stage_we == '0 || !stage_ch2_r ||
                   (PACKET_W'(stage_beat) != PACKET_W'(stage_ch2_beat_r) &&
                    PACKET_W'(stage_beat) != PACKET_W'(stage_ch2_beat_r) + 1'b1));

  // A match starts exactly in the cycle after a first beat that is not an overrun while the
  // second channel is enabled, with the event's engine and coordinate
  pair_start_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (pair_start == ref_pair_start_r &&
                    (!pair_start ||
                     (pair_engine == ref_pair_engine_r && pair_coord == ref_pair_coord_r))));

  // An accepted event is matched when its match ran and the pair unit reports a record in
  // the acceptance cycle
  matched_p :
  assert property (@(posedge i_clk) !i_rst_n || !meta_valid || meta.matched == ref_matched_r);

  // The starts of one engine are 16 cycles apart, and its staging rests for 8 cycles after
  // each start
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_check
    engine_spacing_p :
    assert property (@(posedge i_clk) !i_rst_n || !start[engine] ||
                     since_engine_r[engine] == ENGINE_SINCE_FULL);

    engine_rest_p :
    assert property (@(posedge i_clk) !i_rst_n || !stage_we[engine] || start[engine] ||
                     since_engine_r[engine] >= STAGE_REST);
  end

  // Strengthen the induction
  packet_match_p :
  assert property (@(posedge i_clk) !i_rst_n || in_packet_r == u_ingest.active_r);

  owed_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   owed_nxt == 2'(u_ingest.active_r && !u_ingest.discard_r));

  blocked_match_p :
  assert property (@(posedge i_clk) !i_rst_n || !u_ingest.active_r || u_ingest.discard_r ||
                   blocked_r == u_ingest.reject_r);

  beats_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (since_first_r <= SINCE_FULL && packet_beats_r <= PACKET_FULL &&
                    since_first_r == u_ingest.since_first_r &&
                    (!in_packet_r ||
                     (packet_beats_r != '0 &&
                      u_ingest.discard_r == (packet_overrun_r || packet_beats_r == PACKET_FULL) &&
                      (u_ingest.discard_r ||
                       PACKET_W'(u_ingest.beat_index_r) == packet_beats_r)))));

  gap_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (since_last_r <= GAP_FULL && since_last_r == u_ingest.since_last_r &&
                    (!in_packet_r || u_ingest.skipped_r == packet_overrun_r)));

  since_range_p :
  assert property (@(posedge i_clk) !i_rst_n || since_start_r <= SINCE_FULL);

  since_match_p :
  assert property (@(posedge i_clk) !i_rst_n || !u_ingest.active_r || u_ingest.discard_r ||
                   since_start_r >= SINCE_W'(u_ingest.beat_index_r));

  engine_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (last_engine == (u_ingest.target_r ? 2'b01 : 2'b10) &&
                    (last_start_r == 2'b01 || last_start_r == 2'b10) &&
                    u_ingest.event_engine_r == ref_event_engine_r &&
                    u_ingest.seq_r == start_count_r + seq_t'(start_any)));

  start_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (meta_valid == start_any && count_accepted == start_any));

  fence_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_ingest.fence_write_r == request_fence_r &&
                    u_ingest.walk_ue_r == request_walk_r &&
                    u_ingest.scrub_ue_r == request_scrub_r &&
                    (!request_fence_r || u_ingest.fence_value_r == request_value_r) &&
                    (!request_walk_r[0] || u_ingest.walk_ue_bank_r[0] == request_walk_bank_r[0]) &&
                    (!request_walk_r[1] || u_ingest.walk_ue_bank_r[1] == request_walk_bank_r[1])));

  // An engine's count stays behind the gap count, a packet under way keeps its engine's
  // count ahead by its beats, and the engine that started less recently did so 8 cycles
  // or more before the other
  spacing_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((32'(since_engine_r[0]) + 1 >= 32'(since_last_r)) &&
                    (32'(since_engine_r[1]) + 1 >= 32'(since_last_r)) &&
                    since_engine_r[0] <= ENGINE_SINCE_FULL &&
                    since_engine_r[1] <= ENGINE_SINCE_FULL && other_since >= least_other &&
                    32'(since_start_r) == ((last_since >= ENGINE_SINCE_W'(EVENT_SLOT_CYCLES)) ?
                                           EVENT_SLOT_CYCLES : 32'(last_since)) &&
                    (!start_any || since_engine_r[!start[1]] >= ENGINE_SINCE_W'(EVENT_SLOT_CYCLES)) &&
                    (!in_packet_r || packet_overrun_r || packet_beats_r == PACKET_FULL ||
                     packet_since >= packet_least)));

  ch2_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_ingest.ch2_event_r == ref_ch2_event_r &&
                    u_ingest.ch2_mask_r == ref_ch2_mask));

  swap_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_ingest.swap_seq_r == ref_swap_seq_r &&
                    u_ingest.seq_write_r == request_write_r && u_ingest.arm_r == request_arm_r &&
                    u_ingest.cancel_r == request_cancel_r &&
                    (!request_write_r || u_ingest.seq_data_r == request_data_r)));

  sequence_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_ingest.seq_match_r == (u_ingest.seq_r == u_ingest.swap_seq_r) &&
                    u_ingest.seq_behind_r == ($signed(
      u_ingest.swap_seq_r - u_ingest.seq_r
  ) < 0) && (start_any || u_ingest.seq_inc_r == u_ingest.seq_r + 1'b1)));

  // Reachability of the checked events
  start_c :
  cover property (@(posedge i_clk) i_rst_n && start_any && start_count_r == seq_t'(1));

  overrun_c :
  cover property (@(posedge i_clk) i_rst_n && count_overrun);

  framing_c :
  cover property (@(posedge i_clk) i_rst_n && count_framing);

  rejected_c :
  cover property (@(posedge i_clk) i_rst_n && count_rejected);

  swap_c :
  cover property (@(posedge i_clk) i_rst_n && swap_done && swap_done_seq == seq_t'(1));

  swap_next_c :
  cover property (@(posedge i_clk) i_rst_n && ref_arm_taken && ref_swap);

  refused_c :
  cover property (@(posedge i_clk) i_rst_n && swap_refused && swap_armed);

  bank_ue_refused_c :
  cover property (@(posedge i_clk) i_rst_n && request_arm_r && !request_cancel_r &&
                  !ref_armed_r && i_bank_valid[!ref_active_r] && ref_bank_ue[!ref_active_r] &&
                  !i_load_busy && !ref_behind);

  may_come_held_c :
  cover property (@(posedge i_clk) i_rst_n && swap_may_come && request_arm_r && !ref_arm_taken);

  software_fence_c :
  cover property (@(posedge i_clk) i_rst_n && ref_software_grant && request_value_r != '0);

  unfence_c :
  cover property (@(posedge i_clk) i_rst_n && ref_software_grant && request_value_r == '0);

  auto_fence_c :
  cover property (@(posedge i_clk) i_rst_n && fence_auto_done && fence_auto_engine);

  both_auto_c :
  cover property (@(posedge i_clk) i_rst_n && ref_grant0 && ref_refuse1);

  unfence_refused_c :
  cover property (@(posedge i_clk) i_rst_n && ref_software_refuse && request_value_r == '0);

  half_rate_overrun_c :
  cover property (@(posedge i_clk) i_rst_n && ref_overrun && since_first_r == SINCE_FULL);

  half_rate_start_c :
  cover property (@(posedge i_clk) i_rst_n && start[1] && last_start_r == 2'b10 &&
                  fenced == 2'b01);

  pair_start_c :
  cover property (@(posedge i_clk) i_rst_n && pair_start && pair_engine && ref_ch2_beat_r == '0);

  masked_last_c :
  cover property (@(posedge i_clk) i_rst_n && start_any && stage_we == '0 && stage_ch2_r);

  ch2_changed_c :
  cover property (@(posedge i_clk) i_rst_n && ref_beat_write && ref_masked && !i_ch2_enable &&
                  i_ch2_beat != ref_ch2_beat_r);

  matched_c :
  cover property (@(posedge i_clk) i_rst_n && meta_valid && meta.matched);

  copy_rejected_c :
  cover property (@(posedge i_clk) i_rst_n && deciding && !blocked_now &&
                  i_bank_valid[ref_bank] && !i_copy_valid[ref_engine_now][ref_bank]);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Exactly one outcome per packet, by the cycle after its last beat
  outcome_owed_p :
  assert property (outcome |-> owed_r + 2'(first_r) == 2'd1)
  else $error("oph_formal_ingest: outcome with no packet owed one");

  outcome_one_p :
  assert property ($onehot0(outcomes))
  else $error("oph_formal_ingest: two outcomes at once");

  outcome_by_last_p :
  assert property (i_rst_n && (beat && i_feat_tlast) |=> owed_nxt == '0)
  else $error("oph_formal_ingest: packet ended without an outcome");

  // Each outcome is the one the specification gives, half rate and copy validity included
  outcome_ref_p :
  assert property (i_rst_n |=> outcomes == $past(
      {ref_accept, ref_overrun, ref_rejected, ref_framing}
  ))
  else $error("oph_formal_ingest: outcomes %b, expected %b", outcomes, ref_outcomes_r);

  // Starts go to one engine at a time, with every copy alike
  start_onehot_p :
  assert property (|start |-> $onehot(start) && start_copies == {START_COPIES{start}})
  else $error("oph_formal_ingest: start copies %b", start_copies);

  // At most one start per event slot
  start_spacing_p :
  assert property (i_rst_n && |start |=> !(|start) [* (EVENT_SLOT_CYCLES - 1)])
  else $error("oph_formal_ingest: two starts within an event slot");

  // No start for a packet that saw the ingest closed
  start_open_p :
  assert property (|start |-> !blocked_r && !closed)
  else $error("oph_formal_ingest: start while closed");

  // A start follows a last beat, goes to its event's engine and numbers events without gaps
  start_seq_p :
  assert property (|start |-> $past(
      beat && i_feat_tlast
  ) && meta_valid && start_seq == start_count_r && meta.seq == start_count_r &&
                   start[meta.engine] && meta.engine == ref_event_engine_r)
  else $error("oph_formal_ingest: start sequence %0d, expected %0d", start_seq, start_count_r);

  // Every accepted event carries the bank that it would use at its deciding beat
  start_bank_p :
  assert property (i_rst_n && ref_accept |=> start_bank == $past(
      ref_bank
  ) && meta.bank == $past(
      ref_bank
  ))
  else $error("oph_formal_ingest: start with bank %0d, expected %0d", start_bank, ref_bank_r);

  // The bank state and the sequence numbers follow the specification
  swap_state_p :
  assert property (active_bank == ref_active_r && swap_armed == ref_armed_r &&
                   swap_seq == ref_swap_seq_now && next_seq == ref_seq_r)
  else
    $error(
        "oph_formal_ingest: bank %0d armed %0d SWAP_SEQ %0d next %0d, expected %0d %0d %0d %0d",
        active_bank,
        swap_armed,
        swap_seq,
        next_seq,
        ref_active_r,
        ref_armed_r,
        ref_swap_seq_now,
        ref_seq_r
    );

  // The swap happens exactly at the accepted event with the armed SWAP_SEQ
  swap_exact_p :
  assert property (i_rst_n && ref_accept && ref_armed_now && ref_seq_r == ref_swap_seq_r |=>
                   swap_done && swap_done_seq == $past(
      ref_swap_seq_r
  ) && active_bank != $past(
      active_bank
  ) && start_bank == active_bank)
  else $error("oph_formal_ingest: no swap at SWAP_SEQ %0d", $past(ref_swap_seq_r));

  last_seq_p :
  assert property (swap_done_seq == ref_last_seq_r)
  else $error("oph_formal_ingest: last swap at sequence %0d, expected %0d", swap_done_seq,
              ref_last_seq_r);

  swap_only_p :
  assert property (swap_done || $changed(active_bank) |-> $past(ref_swap))
  else $error("oph_formal_ingest: swap or bank change at sequence %0d", swap_done_seq);

  // The write-hold flag follows the specification
  may_come_p :
  assert property (swap_may_come == ref_may_come)
  else $error("oph_formal_ingest: write-hold flag %0d, expected %0d", swap_may_come, ref_may_come);

  // A refused request changes nothing but the refusal
  refused_p :
  assert property (i_rst_n |=> swap_refused == $past(ref_refused))
  else $error("oph_formal_ingest: refusal %0d, expected %0d", swap_refused, ref_refused_r);

  refused_quiet_p :
  assert property (i_rst_n && ref_refused |=> swap_armed == $past(
      quiet_armed
  ) && active_bank == $past(
      quiet_active
  ) && (request_write_r || swap_seq == $past(
      ref_swap_seq_r
  )))
  else $error("oph_formal_ingest: refused request changed the swap state");

  // FENCED, refusals and automatic fences follow the arbiter of the specification
  fence_ref_p :
  assert property (i_rst_n |=> fenced == $past(
      ref_fenced_nxt
  ) && fence_refused == $past(
      ref_refuse0 || ref_refuse1 || ref_software_refuse
  ) && fence_auto_done == $past(
      ref_grant0 || ref_grant1
  ) && (!fence_auto_done || fence_auto_engine == $past(
      ref_grant1
  )))
  else
    $error(
        "oph_formal_ingest: FENCED %b refused %0d automatic %0d, expected %b %0d %0d",
        fenced,
        fence_refused,
        fence_auto_done,
        ref_fenced_r,
        ref_fence_refused_r,
        ref_auto_done_r
    );

  // Never both engines fenced
  fence_one_p :
  assert property (fenced != '1)
  else $error("oph_formal_ingest: both engines fenced");

  // Every staging write goes to the engine that the specification picks for its event
  stage_ref_p :
  assert property (i_rst_n |=> stage_we == ($past(
      ref_stage_write
  ) ? (NUM_ENGINES'(1) << $past(
      ref_engine_now
  )) : '0))
  else $error("oph_formal_ingest: staging write %b, expected engine %0d", stage_we,
              ref_stage_engine_r);

  // No event starts on an engine whose fence has taken effect
  fence_first_p :
  assert property (first_write |-> (stage_we & fenced_before_r) == '0)
  else $error("oph_formal_ingest: event started on fenced engine, write %b", stage_we);

  // With both engines in service an event goes to the engine that did not take the last
  // accepted event
  pointer_p :
  assert property (first_write && fenced_before_r == '0 |-> stage_we == ~last_engine_before_r)
  else $error("oph_formal_ingest: event sent to engine %b after engine %b", stage_we,
              last_engine_before_r);

  // Every staging write carries the place of its beat in the event
  stage_beat_p :
  assert property (i_rst_n && ref_stage_write |=> PACKET_W'(stage_beat) == $past(beat_place))
  else $error("oph_formal_ingest: staging write of beat %0d, expected %0d", stage_beat,
              stage_place_r);

  // While the second channel is enabled for an event, its beats BEAT and BEAT + 1 are never
  // written from the stream, with both taken at the first beat
  ch2_mask_p :
  assert property (i_rst_n && ref_beat_write && ref_ch2_now |=> stage_we == '0 ||
                   (PACKET_W'(stage_beat) != PACKET_W'($past(ref_ch2_beat_now)) &&
                    PACKET_W'(stage_beat) != PACKET_W'($past(ref_ch2_beat_now)) + 1'b1))
  else $error("oph_formal_ingest: beat %0d written, second channel beat %0d", stage_beat,
              stage_ch2_beat_r);

  // A match starts exactly in the cycle after a first beat that is not an overrun while the
  // second channel is enabled, with the event's engine and coordinate
  pair_start_p :
  assert property (i_rst_n |=> pair_start == $past(first_beat && !ref_overrun && i_ch2_enable))
  else $error("oph_formal_ingest: match start %0d, expected %0d", pair_start, ref_pair_start_r);

  pair_event_p :
  assert property (i_rst_n && first_beat && !ref_overrun && i_ch2_enable |=>
                   pair_engine == $past(
      ref_first_engine
  ) && pair_coord == $past(
      i_feat_tuser[USER_COORD_LSB+:COORD_W]
  ))
  else $error("oph_formal_ingest: match start with engine %0d, expected %0d", pair_engine,
              ref_pair_engine_r);

  // An accepted event is matched when its match ran and the pair unit reports a record in
  // the acceptance cycle
  matched_p :
  assert property (i_rst_n && ref_accept |=> meta_valid && meta.matched == $past(
      ref_ch2_now && i_pair_matched
  ))
  else $error("oph_formal_ingest: MATCHED %0d, expected %0d", meta.matched, ref_matched_r);

  // The starts of one engine are 16 cycles apart, and its staging rests for 8 cycles after
  // each start
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_check
    engine_spacing_p :
    assert property (i_rst_n && start[engine] |=> !start[engine] [* (NUM_SLOTS - 1)])
    else $error("oph_formal_ingest: two starts of engine %0d within %0d cycles", engine,
                NUM_SLOTS);

    engine_rest_p :
    assert property (i_rst_n && start[engine] |=> !stage_we[engine] [* EVENT_SLOT_CYCLES])
    else $error("oph_formal_ingest: staging write to engine %0d under its last event", engine);
  end
`endif

endmodule
