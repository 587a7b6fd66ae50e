// Feature stream ingest

module oph_ingest
  import oph_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_feat_tvalid,
  output logic                                o_feat_tready,
  input  logic        [      AXIS_DATA_W-1:0] i_feat_tdata,
  input  logic        [      FEAT_USER_W-1:0] i_feat_tuser,
  input  logic                                i_feat_tlast,
  input  logic                                i_model_valid,
  input  logic                                i_hold,
  input  logic                                i_load_request,
  output logic                                o_closed,
  output logic        [      NUM_ENGINES-1:0] o_stage_we,
  output logic        [           BEAT_W-1:0] o_stage_beat,
  output logic        [      AXIS_DATA_W-1:0] o_stage_data,
  output logic        [FEATURES_PER_BEAT-1:0] o_stage_invalid,
  output logic        [      NUM_ENGINES-1:0] o_start,
  output region_t                             o_start_region,
  output seq_t                                o_start_seq,
  output logic                                o_meta_valid,
  output event_meta_t                         o_meta,
  output logic                                o_count_accepted,
  output logic                                o_count_overrun,
  output logic                                o_count_rejected,
  output logic                                o_count_framing
);

  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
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
  logic [BEAT_W-1:0] beat_index_r;
  logic [BEAT_W-1:0] beat_index_nxt;
  logic [SINCE_W-1:0] since_first_r;
  logic [SINCE_W-1:0] since_first_nxt;
  region_t region_r;
  coord_t coord_r;

  // Acceptance state
  logic target_r;
  seq_t seq_r;

  // Outcomes of this cycle
  logic first_beat;
  logic overrun;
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
  logic [NUM_ENGINES-1:0] start_r;
  region_t start_region_r;
  seq_t start_seq_r;
  logic meta_valid_r;
  event_meta_t meta_r;
  logic count_accepted_r;
  logic count_overrun_r;
  logic count_rejected_r;
  logic count_framing_r;

  // Stage counts that this unit implements
  if (INGEST_STAGES != 1) begin : gen_stage_check
    $error("oph_ingest implements INGEST_STAGES = 1");
  end

  assign beat = i_feat_tvalid && ready_r;
  assign closed_now = i_hold || i_load_request;
  assign first_beat = beat && !active_r;
  assign overrun = first_beat && (since_first_r < SINCE_FULL);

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
      reject_nxt = !i_model_valid || closed_now;
      active_nxt = !i_feat_tlast;
      if (overrun) begin
        discard_nxt = !i_feat_tlast;
      end else begin
        discard_nxt = 1'b0;
        stage_write = 1'b1;
        stage_beat  = '0;
        // A one-beat event ends here
        if (i_feat_tlast) begin
          rejected = reject_nxt;
          framing  = !reject_nxt;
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
        stage_write = 1'b1;
        if (beat_index_r == LAST_BEAT) begin
          rejected = reject_nxt;
          framing = !reject_nxt && !i_feat_tlast;
          accept = !reject_nxt && i_feat_tlast;
          active_nxt = !i_feat_tlast;
          discard_nxt = !i_feat_tlast;
        end else if (i_feat_tlast) begin
          rejected = reject_nxt;
          framing = !reject_nxt;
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

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      active_r <= 1'b0;
      discard_r <= 1'b0;
      reject_r <= 1'b0;
      beat_index_r <= '0;
      since_first_r <= SINCE_FULL;
      target_r <= 1'b0;
      seq_r <= '0;
      closed_r <= 1'b0;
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
      closed_r <= i_load_request;
      stage_we_r <= stage_write ? (NUM_ENGINES'(1) << target_r) : '0;
      start_r <= accept ? (NUM_ENGINES'(1) << target_r) : '0;
      meta_valid_r <= accept;
      count_accepted_r <= accept;
      count_overrun_r <= overrun;
      count_rejected_r <= rejected;
      count_framing_r <= framing;
      if (accept) begin
        target_r <= !target_r;
        seq_r <= seq_r + 1'b1;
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

  // Stage the beat for the target engine
  always_ff @(posedge i_clk) begin
    if (stage_write) begin
      stage_beat_r <= stage_beat;
      stage_data_r <= i_feat_tdata;
      stage_invalid_r <= i_feat_tuser[USER_INVALID_LSB+:FEATURES_PER_BEAT];
    end
  end

  // Hand the accepted event to its engine and the metadata queue
  always_ff @(posedge i_clk) begin
    if (accept) begin
      start_region_r <= region_r;
      start_seq_r <= seq_r;
      meta_r.engine <= target_r;
      meta_r.region <= region_r;
      meta_r.coord <= coord_r;
      meta_r.seq <= seq_r;
    end
  end

  assign o_feat_tready = ready_r;
  assign o_closed = closed_r;
  assign o_stage_we = stage_we_r;
  assign o_stage_beat = stage_beat_r;
  assign o_stage_data = stage_data_r;
  assign o_stage_invalid = stage_invalid_r;
  assign o_start = start_r;
  assign o_start_region = start_region_r;
  assign o_start_seq = start_seq_r;
  assign o_meta_valid = meta_valid_r;
  assign o_meta = meta_r;
  assign o_count_accepted = count_accepted_r;
  assign o_count_overrun = count_overrun_r;
  assign o_count_rejected = count_rejected_r;
  assign o_count_framing = count_framing_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic after_reset_r;
  logic [3:0] outcomes;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n;
  end

  assign outcomes = {o_count_accepted, o_count_overrun, o_count_rejected, o_count_framing};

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

  // Starts are one-hot, an event slot apart and match the queue push
  start_onehot_a :
  assert property ($onehot0(o_start))
  else $error("oph_ingest: start to both engines");

  start_spacing_a :
  assert property (i_rst_n && |o_start |=> !(|o_start) [* (EVENT_SLOT_CYCLES - 1)])
  else $error("oph_ingest: two starts within an event slot");

  start_meta_a :
  assert property (o_meta_valid == (|o_start) && o_count_accepted == (|o_start))
  else $error("oph_ingest: start, metadata push and accepted count differ");

  // Starts alternate between engines
  start_engine_a :
  assert property (|o_start |-> !o_start[target_r] && o_meta.engine != target_r)
  else $error("oph_ingest: start to the engine not due");

  alternation_a :
  assert property (after_reset_r && $changed(target_r) |-> |o_start)
  else $error("oph_ingest: alternation moved without a start");

  // The eighth beat's staging write goes with its start
  start_stage_a :
  assert property (|o_start |-> o_stage_we == o_start && o_stage_beat == LAST_BEAT)
  else $error("oph_ingest: start without the eighth staging write");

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
`endif

endmodule
