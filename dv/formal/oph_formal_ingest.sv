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
  input  logic                   i_model_valid,
  input  logic                   i_hold,
  input  logic                   i_load_request,
  output logic                   o_feat_tready
);

  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);

  logic closed;
  logic [NUM_ENGINES-1:0] stage_we;
  logic [BEAT_W-1:0] stage_beat;
  logic [AXIS_DATA_W-1:0] stage_data;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid;
  logic [NUM_ENGINES-1:0] start;
  region_t start_region;
  seq_t start_seq;
  logic meta_valid;
  event_meta_t meta;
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
    .i_model_valid   (i_model_valid),
    .i_hold          (i_hold),
    .i_load_request  (i_load_request),
    .o_closed        (closed),
    .o_stage_we      (stage_we),
    .o_stage_beat    (stage_beat),
    .o_stage_data    (stage_data),
    .o_stage_invalid (stage_invalid),
    .o_start         (start),
    .o_start_region  (start_region),
    .o_start_seq     (start_seq),
    .o_meta_valid    (meta_valid),
    .o_meta          (meta),
    .o_count_accepted(count_accepted),
    .o_count_overrun (count_overrun),
    .o_count_rejected(count_rejected),
    .o_count_framing (count_framing)
  );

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

  // Closed or model missing at any cycle of the packet up to its decision
  logic blocked_now;
  logic blocked_r;

  assign blocked_now = first_beat ? (i_hold || i_load_request || !i_model_valid) :
      (blocked_r || i_hold || i_load_request);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= 1'b1;
    end else begin
      blocked_r <= blocked_now;
    end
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

  // Exactly one outcome per packet, by the cycle after its last beat
  outcome_owed_p :
  assert property (@(posedge i_clk) !i_rst_n || !outcome || (owed_r + 2'(first_r) == 2'd1));

  outcome_one_p :
  assert property (@(posedge i_clk) !i_rst_n || (outcomes & (outcomes - 1'b1)) == '0);

  outcome_by_last_p :
  assert property (@(posedge i_clk) !i_rst_n || !last_r || owed_nxt == '0);

  // Starts go to one engine at a time and alternate
  start_onehot_p :
  assert property (@(posedge i_clk) !i_rst_n || (start & (start - 1'b1)) == '0);

  start_alternate_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || start != last_start_r);

  // At most one start per event slot
  start_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || since_start_r == SINCE_FULL);

  // No start for a packet that saw the ingest closed or no model
  start_open_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any || (!blocked_r && !closed));

  // A start follows a last beat and numbers events without gaps
  start_seq_p :
  assert property (@(posedge i_clk) !i_rst_n || !start_any ||
                   (last_r && meta_valid && count_accepted && start_seq == start_count_r &&
                    meta.seq == start_count_r && start[meta.engine]));

  // Strengthen the induction
  packet_match_p :
  assert property (@(posedge i_clk) !i_rst_n || in_packet_r == u_ingest.active_r);

  owed_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   owed_nxt == 2'(u_ingest.active_r && !u_ingest.discard_r));

  blocked_match_p :
  assert property (@(posedge i_clk) !i_rst_n || !u_ingest.active_r || u_ingest.discard_r ||
                   blocked_r == u_ingest.reject_r);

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

  // Reachability of the checked events
  start_c :
  cover property (@(posedge i_clk) i_rst_n && start_any && start_count_r == seq_t'(1));

  overrun_c :
  cover property (@(posedge i_clk) i_rst_n && count_overrun);

  framing_c :
  cover property (@(posedge i_clk) i_rst_n && count_framing);

  rejected_c :
  cover property (@(posedge i_clk) i_rst_n && count_rejected);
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

  // Starts go to one engine at a time and alternate
  start_alternate_p :
  assert property (|start |-> $onehot(start) && start != last_start_r)
  else $error("oph_formal_ingest: start %b after %b", start, last_start_r);

  // At most one start per event slot
  start_spacing_p :
  assert property (i_rst_n && |start |=> !(|start) [* (EVENT_SLOT_CYCLES - 1)])
  else $error("oph_formal_ingest: two starts within an event slot");

  // No start for a packet that saw the ingest closed or no model
  start_open_p :
  assert property (|start |-> !blocked_r && !closed)
  else $error("oph_formal_ingest: start while closed");

  // A start follows a last beat and numbers events without gaps
  start_seq_p :
  assert property (|start |-> $past(
      beat && i_feat_tlast
  ) && meta_valid && start_seq == start_count_r && meta.seq == start_count_r)
  else $error("oph_formal_ingest: start sequence %0d, expected %0d", start_seq, start_count_r);
`endif

endmodule
