// Ingest proof wrapper

module oph_formal_ingest
  import oph_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_feat_tvalid,
  input  logic [AXIS_DATA_W-1:0] i_feat_tdata,
  input  logic [FEAT_USER_W-1:0] i_feat_tuser,
  input  logic                   i_feat_tlast,
  input  logic [  NUM_BANKS-1:0] i_bank_valid,
  input  logic [  NUM_BANKS-1:0] i_bank_ue,
  input  logic                   i_hold,
  input  logic                   i_load_request,
  input  logic                   i_load_busy,
  input  logic                   i_swap_seq_write,
  input  seq_t                   i_swap_seq_data,
  input  logic                   i_swap_arm,
  input  logic                   i_swap_cancel,
  output logic                   o_feat_tready,
  output seq_t                   o_next_seq
);

  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  localparam int PACKET_W = $clog2(BEATS_PER_EVENT + 1);
  localparam logic [PACKET_W-1:0] PACKET_FULL = PACKET_W'(BEATS_PER_EVENT);
  localparam logic [PACKET_W-1:0] PACKET_LAST = PACKET_W'(BEATS_PER_EVENT - 1);

  logic closed;
  logic [NUM_ENGINES-1:0] stage_we;
  logic [BEAT_W-1:0] stage_beat;
  logic [AXIS_DATA_W-1:0] stage_data;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid;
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

  oph_ingest u_ingest (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_feat_tvalid   (i_feat_tvalid),
    .o_feat_tready   (o_feat_tready),
    .i_feat_tdata    (i_feat_tdata),
    .i_feat_tuser    (i_feat_tuser),
    .i_feat_tlast    (i_feat_tlast),
    .i_bank_valid    (i_bank_valid),
    .i_bank_ue       (i_bank_ue),
    .i_hold          (i_hold),
    .i_load_request  (i_load_request),
    .i_load_busy     (i_load_busy),
    .i_swap_seq_write(i_swap_seq_write),
    .i_swap_seq_data (i_swap_seq_data),
    .i_swap_arm      (i_swap_arm),
    .i_swap_cancel   (i_swap_cancel),
    .o_closed        (closed),
    .o_stage_we      (stage_we),
    .o_stage_beat    (stage_beat),
    .o_stage_data    (stage_data),
    .o_stage_invalid (stage_invalid),
    .o_start         (start),
    .o_start_region  (start_region),
    .o_start_seq     (start_seq),
    .o_start_bank    (start_bank),
    .o_meta_valid    (meta_valid),
    .o_meta          (meta),
    .o_active_bank   (active_bank),
    .o_swap_armed    (swap_armed),
    .o_swap_may_come (swap_may_come),
    .o_swap_seq      (swap_seq),
    .o_next_seq      (next_seq),
    .o_swap_done     (swap_done),
    .o_swap_done_seq (swap_done_seq),
    .o_swap_refused  (swap_refused),
    .o_count_accepted(count_accepted),
    .o_count_overrun (count_overrun),
    .o_count_rejected(count_rejected),
    .o_count_framing (count_framing)
  );

  assign o_next_seq = next_seq;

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

  // Beats of the packet and the spacing of first beats
  logic [SINCE_W-1:0] since_first_r;
  logic packet_overrun_r;
  logic [PACKET_W-1:0] packet_beats_r;
  logic packet_overrun;
  logic [PACKET_W-1:0] beat_place;
  logic deciding;

  assign packet_overrun = first_beat ? (since_first_r < SINCE_FULL) : packet_overrun_r;
  assign beat_place = first_beat ? '0 : packet_beats_r;
  assign deciding = beat && !packet_overrun && (beat_place < PACKET_FULL) &&
      (i_feat_tlast || beat_place == PACKET_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_first_r <= SINCE_FULL;
      packet_overrun_r <= 1'b0;
      packet_beats_r <= '0;
    end else begin
      if (first_beat) begin
        since_first_r <= SINCE_W'(1);
      end else if (since_first_r < SINCE_FULL) begin
        since_first_r <= since_first_r + 1'b1;
      end
      if (beat) begin
        packet_overrun_r <= packet_overrun;
        packet_beats_r   <= (beat_place >= PACKET_FULL) ? PACKET_FULL : beat_place + 1'b1;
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

  // Reference state of the banks and the swap
  bank_t ref_active_r;
  logic  ref_armed_r;
  seq_t  ref_swap_seq_r;
  seq_t  ref_seq_r;

  // Reference decisions of this cycle
  seq_t  ref_distance;
  logic  ref_behind;
  logic  ref_arm_taken;
  logic  ref_cancel_taken;
  logic  ref_armed_now;
  seq_t  ref_swap_seq_now;
  logic  ref_swap_due;
  bank_t ref_bank;
  logic  ref_overrun;
  logic  ref_rejected;
  logic  ref_accept;
  logic  ref_framing;
  logic  ref_swap;
  logic  ref_refused;
  logic  quiet_armed;
  bank_t quiet_active;
  logic  ref_may_come;

  assign ref_distance = ref_swap_seq_r - ref_seq_r;
  assign ref_behind = $signed(ref_distance) < 0;
  assign ref_arm_taken = request_arm_r && !request_cancel_r && !ref_armed_r &&
      i_bank_valid[!ref_active_r] && !i_bank_ue[!ref_active_r] && !i_load_busy && !ref_behind;
  assign ref_cancel_taken = request_cancel_r && !request_arm_r && ref_armed_r;
  assign ref_armed_now = ref_arm_taken || (ref_armed_r && !ref_cancel_taken);
  assign ref_swap_seq_now = (request_write_r && !ref_armed_r) ? request_data_r : ref_swap_seq_r;
  assign ref_swap_due = ref_armed_now && (ref_seq_r == ref_swap_seq_r);
  assign ref_bank = ref_swap_due ? !ref_active_r : ref_active_r;

  assign ref_overrun = first_beat && (since_first_r < SINCE_FULL);
  assign ref_rejected = deciding && (blocked_now || !i_bank_valid[ref_bank]);
  assign ref_accept = deciding && !ref_rejected && i_feat_tlast && (beat_place == PACKET_LAST);
  assign ref_framing = deciding && !ref_rejected && !ref_accept;
  assign ref_swap = ref_accept && ref_swap_due;
  assign ref_refused = (request_arm_r && !ref_arm_taken) || (request_write_r && ref_armed_r);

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
    end else begin
      ref_active_r <= ref_swap ? !ref_active_r : ref_active_r;
      ref_armed_r <= ref_armed_now && !ref_swap;
      ref_swap_seq_r <= ref_swap_seq_now;
      ref_seq_r <= ref_seq_r + seq_t'(ref_accept);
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_outcomes_r <= '0;
      ref_swap_r <= 1'b0;
      ref_refused_r <= 1'b0;
      ref_armed_now_r <= 1'b0;
      active_bank_r <= '0;
    end else begin
      ref_outcomes_r <= {ref_accept, ref_overrun, ref_rejected, ref_framing};
      ref_swap_r <= ref_swap;
      ref_refused_r <= ref_refused;
      ref_armed_now_r <= ref_armed_now;
      active_bank_r <= active_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_bank_r <= ref_bank;
    ref_swap_seq_now_r <= ref_swap_seq_now;
    quiet_armed_r <= quiet_armed;
    quiet_active_r <= quiet_active;
    quiet_swap_seq_r <= ref_swap_seq_r;
  end

  // Starts: last engine, spacing and sequence numbers
  logic [NUM_ENGINES-1:0] last_start_r;
  logic [SINCE_W-1:0] since_start_r;
  seq_t start_count_r;
  logic start_any;

  assign start_any = |start;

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

  // Each outcome is the one the specification gives, bank validity included
  outcome_ref_p :
  assert property (@(posedge i_clk) !i_rst_n || outcomes == ref_outcomes_r);

  // Starts go to one engine at a time and alternate
  start_onehot_p :
  assert property (@(posedge i_clk) !i_rst_n || (start & (start - 1'b1)) == '0);

  start_alternate_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || start != last_start_r);

  // At most one start per event slot
  start_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || since_start_r == SINCE_FULL);

  // No start for a packet that saw the ingest closed
  start_open_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || (!blocked_r && !closed));

  // A start follows a last beat and numbers events without gaps
  start_seq_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any ||
                   (last_r && meta_valid && count_accepted && start_seq == start_count_r &&
                    meta.seq == start_count_r && start[meta.engine]));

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

  since_range_p :
  assert property (@(posedge i_clk) !i_rst_n || since_start_r <= SINCE_FULL);

  since_match_p :
  assert property (@(posedge i_clk) !i_rst_n || !u_ingest.active_r || u_ingest.discard_r ||
                   since_start_r >= SINCE_W'(u_ingest.beat_index_r));

  engine_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (last_start_r == (NUM_ENGINES'(1) << (u_ingest.target_r ^ !start_any)) &&
                    u_ingest.seq_r == start_count_r + seq_t'(start_any)));

  start_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (meta_valid == start_any && count_accepted == start_any));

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
                  !ref_armed_r && i_bank_valid[!ref_active_r] && i_bank_ue[!ref_active_r] &&
                  !i_load_busy && !ref_behind);

  may_come_held_c :
  cover property (@(posedge i_clk) i_rst_n && swap_may_come && request_arm_r && !ref_arm_taken);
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

  // Each outcome is the one the specification gives, bank validity included
  outcome_ref_p :
  assert property (i_rst_n |=> outcomes == $past(
      {ref_accept, ref_overrun, ref_rejected, ref_framing}
  ))
  else $error("oph_formal_ingest: outcomes %b, expected %b", outcomes, ref_outcomes_r);

  // Starts go to one engine at a time and alternate
  start_alternate_p :
  assert property (|start |-> $onehot(start) && start != last_start_r)
  else $error("oph_formal_ingest: start %b after %b", start, last_start_r);

  // At most one start per event slot
  start_spacing_p :
  assert property (i_rst_n && |start |=> !(|start) [* (EVENT_SLOT_CYCLES - 1)])
  else $error("oph_formal_ingest: two starts within an event slot");

  // No start for a packet that saw the ingest closed
  start_open_p :
  assert property (|start |-> !blocked_r && !closed)
  else $error("oph_formal_ingest: start while closed");

  // A start follows a last beat and numbers events without gaps
  start_seq_p :
  assert property (|start |-> $past(
      beat && i_feat_tlast
  ) && meta_valid && start_seq == start_count_r && meta.seq == start_count_r)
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
`endif

endmodule
