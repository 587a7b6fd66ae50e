// Second channel proof wrapper

module oph_formal_pair
  import oph_pkg::*;
#(
  parameter int NUM_ENTRIES = 4
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_ch2_tvalid,
  input  logic           [AXIS_DATA_W-1:0] i_ch2_tdata,
  input  logic           [FEAT_USER_W-1:0] i_ch2_tuser,
  input  logic                             i_ch2_tlast,
  input  logic                             i_enable,
  input  logic           [     BEAT_W-1:0] i_beat,
  input  ch2_tolerance_t                   i_tol_x,
  input  ch2_tolerance_t                   i_tol_y,
  input  ch2_age_t                         i_age,
  input  logic                             i_match_start,
  input  logic                             i_match_engine,
  input  coord_t                           i_match_coord,
  input  logic                             i_outcome_accepted,
  input  logic                             i_outcome_rejected,
  input  logic                             i_outcome_framing,
  output logic                             o_start_allowed,
  output logic                             o_accept_allowed
);

  localparam int SINCE_W = 4;
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  localparam logic [SINCE_W-1:0] ACCEPT_SINCE = SINCE_W'(BEATS_PER_EVENT - 1);
  localparam int TALLY_W = 8;
  localparam int MATCH_DEPTH = 4;

  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;
  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [CH2_AXIS_W-1:0] axis_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The outputs that no property reads
  logic ch2_tready;
  logic matched;
  logic [NUM_ENGINES-1:0] stage_we;
  logic [BEAT_W-1:0] stage_beat;
  ch2_features_t stage_features;
  ch2_count_t entries;
  logic count_missed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic count_matched;
  ch2_count_t count_expired;
  logic count_discarded;
  logic count_dropped;
  logic count_framing;

  oph_pair #(
    .NUM_ENTRIES(NUM_ENTRIES)
  ) u_pair (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_ch2_tvalid      (i_ch2_tvalid),
    .o_ch2_tready      (ch2_tready),
    .i_ch2_tdata       (i_ch2_tdata),
    .i_ch2_tuser       (i_ch2_tuser),
    .i_ch2_tlast       (i_ch2_tlast),
    .i_enable          ({CH2_SETTING_COPIES{i_enable}}),
    .i_beat            (i_beat),
    .i_tol_x           (i_tol_x),
    .i_tol_y           (i_tol_y),
    .i_age             ({CH2_SETTING_COPIES{i_age}}),
    .i_match_start     (i_match_start),
    .i_match_engine    (i_match_engine),
    .i_match_coord     (i_match_coord),
    .i_outcome_accepted(i_outcome_accepted),
    .i_outcome_rejected(i_outcome_rejected),
    .i_outcome_framing (i_outcome_framing),
    .o_matched         (matched),
    .o_stage_we        (stage_we),
    .o_stage_beat      (stage_beat),
    .o_stage_features  (stage_features),
    .o_entries         (entries),
    .o_count_matched   (count_matched),
    .o_count_missed    (count_missed),
    .o_count_expired   (count_expired),
    .o_count_discarded (count_discarded),
    .o_count_dropped   (count_dropped),
    .o_count_framing   (count_framing)
  );

  // Entry state of the unit
  entry_mask_t held;
  entry_mask_t complete;
  entry_mask_t reserved;
  entry_mask_t placed;
  entry_mask_t ended;
  entry_mask_t expire;
  entry_mask_t finish;
  entry_mask_t arrival_ended;
  entry_mask_t select;
  logic record_first;
  logic [MATCH_DEPTH:1] match_stages;

  assign held = u_pair.held_r;
  assign complete = u_pair.complete_r;
  assign reserved = u_pair.reserved_r;
  assign placed = u_pair.first_take ? u_pair.free_lowest : '0;
  assign ended = u_pair.ended;
  assign expire = u_pair.expire;
  assign finish = u_pair.finish;
  assign arrival_ended = u_pair.arrival_ended;
  assign select = u_pair.select;
  assign record_first = u_pair.first_beat;
  assign match_stages = u_pair.match_r;

  // Events of the ingest: a match runs from its start to its outcome, the next starts an event
  // slot later and after that outcome, and an acceptance comes at the eighth beat or later.
  // A start follows a first beat, which comes after a cycle out of reset.
  logic open_r;
  logic running_r;
  logic [SINCE_W-1:0] since_start_r;
  logic outcome_pulse;
  logic [2:0] outcomes;

  assign outcomes = {i_outcome_accepted, i_outcome_rejected, i_outcome_framing};
  assign outcome_pulse = (outcomes != '0);

  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      since_start_r <= SINCE_FULL;
    end else begin
      open_r <= (open_r || i_match_start) && !outcome_pulse;
      if (i_match_start) begin
        since_start_r <= SINCE_W'(1);
      end else if (since_start_r < SINCE_FULL) begin
        since_start_r <= since_start_r + 1'b1;
      end
    end
  end

  assign o_start_allowed  = running_r && !open_r && since_start_r == SINCE_FULL;
  assign o_accept_allowed = !open_r || (since_start_r >= ACCEPT_SINCE);

  // Outcome of the open match, seen from the inputs
  logic outcome_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_seen_r <= 1'b0;
    end else if (i_match_start) begin
      outcome_seen_r <= outcome_pulse;
    end else if (open_r && outcome_pulse) begin
      outcome_seen_r <= 1'b1;
    end
  end

  // Window of the match, taken from the start and the tolerances of the cycle before
  ch2_tolerance_t tol_x_r;
  ch2_tolerance_t tol_y_r;
  logic signed [CH2_AXIS_W+1:0] event_x_r;
  logic signed [CH2_AXIS_W+1:0] event_y_r;
  logic signed [CH2_AXIS_W+1:0] width_x_r;
  logic signed [CH2_AXIS_W+1:0] width_y_r;
  entry_mask_t matchable;
  entry_mask_t matchable_r;

  always_ff @(posedge i_clk) begin
    tol_x_r <= i_tol_x;
    tol_y_r <= i_tol_y;
    if (i_match_start) begin
      event_x_r <= {2'b00, i_match_coord[0+:CH2_AXIS_W]};
      event_y_r <= {2'b00, i_match_coord[CH2_AXIS_W+:CH2_AXIS_W]};
      width_x_r <= {2'b00, tol_x_r};
      width_y_r <= {2'b00, tol_y_r};
    end
  end

  // Return whether a record axis lies within the tolerance of the event's
  function automatic logic near(input axis_t value, input logic signed [CH2_AXIS_W+1:0] center,
                                input logic signed [CH2_AXIS_W+1:0] width);
    logic signed [CH2_AXIS_W+1:0] distance;
    distance = $signed({2'b00, value}) - center;
    return (distance <= width) && (-distance <= width);
  endfunction

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : gen_matchable
    logic near_x;
    logic near_y;

    assign near_x = near(u_pair.entry_x[i], event_x_r, width_x_r);
    assign near_y = near(u_pair.entry_y[i], event_y_r, width_y_r);
    assign matchable[i] = held[i] && complete[i] && !reserved[i] && near_x && near_y;
  end

  always_ff @(posedge i_clk) begin
    matchable_r <= matchable;
  end

  // Shadow of the entries: placed when free, ended while alive
  entry_mask_t alive_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= '0;
    end else begin
      alive_r <= (alive_r & ~ended) | placed;
    end
  end

  // Tallies of the records seen and of the ends counted
  tally_t seen_r;
  tally_t counted_r;
  tally_t counted_now;
  tally_t held_count;

  always_comb begin
    held_count = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      held_count = held_count + tally_t'(held[i]);
    end
  end

  assign counted_now = tally_t'(count_matched) + tally_t'(count_discarded)
      + tally_t'(count_expired) + tally_t'(count_dropped) + tally_t'(count_framing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      counted_r <= '0;
    end else begin
      seen_r <= seen_r + tally_t'(record_first);
      counted_r <= counted_r + counted_now;
    end
  end

  // Bounds of the unit against the window of the match
  logic window_match;

  assign window_match = (u_pair.window_x_r[0].low == 25'(event_x_r - width_x_r))
      && (u_pair.window_x_r[0].high == 25'(event_x_r + width_x_r))
      && (u_pair.window_y_r[0].low == 25'(event_y_r - width_y_r))
      && (u_pair.window_y_r[0].high == 25'(event_y_r + width_y_r));

  // Properties
  logic once;
  logic reserved_kept;
  logic reserved_one;
  logic match_matchable;
  logic counters_add;

  assign once = ((placed & alive_r) == '0) && ((ended & ~alive_r) == '0)
      && ((expire & finish) == '0) && ((expire & arrival_ended) == '0)
      && ((finish & arrival_ended) == '0);
  assign reserved_kept = ((reserved & (expire | arrival_ended)) == '0)
      && (finish == '0 || outcome_seen_r || (open_r && outcome_pulse));
  assign reserved_one = ((reserved & (reserved - 1'b1)) == '0);
  assign match_matchable = !match_stages[2] || ((select & ~matchable_r) == '0);
  assign counters_add = (seen_r == counted_r + counted_now + held_count);

  // Invariants that carry the induction
  logic alive_match;
  logic arrival_match;
  logic event_match;
  logic stage_match;

  assign alive_match = (alive_r == held) && ((complete & ~held) == '0)
      && ((reserved & ~(held & complete)) == '0)
      && (u_pair.pending_r == '0 || match_stages[1] || match_stages[2] || match_stages[3]);
  assign arrival_match = (u_pair.second_open ? (u_pair.arriving_r != '0
                          && (u_pair.arriving_r & (u_pair.arriving_r - 1'b1)) == '0
                          && (u_pair.arriving_r & ~(held & ~complete)) == '0)
                          : (u_pair.arriving_r == '0))
      && (u_pair.state_r != 2'b11)
      && (count_expired <= ch2_count_t'(NUM_ENTRIES));
  assign event_match = (u_pair.open_r == open_r)
      && (u_pair.outcome_known_r == outcome_seen_r)
      && (match_stages[1] == (since_start_r == SINCE_W'(1)))
      && (match_stages[2] == (since_start_r == SINCE_W'(2)))
      && (match_stages[3] == (since_start_r == SINCE_W'(3)))
      && (match_stages[4] == (since_start_r == SINCE_W'(4)))
      && (since_start_r != '0) && (since_start_r <= SINCE_FULL)
      && (reserved == '0 || since_start_r == SINCE_W'(3)
          || (since_start_r > SINCE_W'(3) && !outcome_seen_r))
      && (u_pair.outcome_known_r || !u_pair.outcome_accepted_r)
      && (!outcome_seen_r || !open_r)
      && (open_r || outcome_seen_r || (since_start_r == SINCE_FULL && reserved == '0));
  assign stage_match = (u_pair.candidate_r[0] == u_pair.candidate_r[1])
      && (u_pair.select_stage_r == {2{match_stages[2]}})
      && (!match_stages[2] || reserved == '0)
      && (!match_stages[1] || window_match)
      && (!match_stages[2] || u_pair.candidate_r[0] == matchable_r);

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // The ingest's events
  start_spacing_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_match_start || o_start_allowed);

  accept_spacing_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_outcome_accepted
                   || (o_accept_allowed && !i_match_start));

  one_outcome_m :
  assume property (@(posedge i_clk) !i_rst_n || (outcomes & (outcomes - 1'b1)) == '0);

  beat_range_m :
  assume property (@(posedge i_clk) i_beat <= BEAT_W'(CH2_LAST_BEAT_INDEX));

  // Every record retired exactly once
  once_p :
  assert property (@(posedge i_clk) !i_rst_n || once);

  // A reserved record is never retired before its outcome, and at most one is reserved
  reserved_kept_p :
  assert property (@(posedge i_clk) !i_rst_n || reserved_kept);

  reserved_one_p :
  assert property (@(posedge i_clk) !i_rst_n || reserved_one);

  // A match selects only a record that was matchable in its compare cycle
  match_matchable_p :
  assert property (@(posedge i_clk) !i_rst_n || match_matchable);

  // The counters add up to the records seen
  counters_add_p :
  assert property (@(posedge i_clk) !i_rst_n || counters_add);

  // Strengthen the induction
  alive_match_p :
  assert property (@(posedge i_clk) !i_rst_n || alive_match);

  arrival_match_p :
  assert property (@(posedge i_clk) !i_rst_n || arrival_match);

  event_match_p :
  assert property (@(posedge i_clk) !i_rst_n || event_match);

  stage_match_p :
  assert property (@(posedge i_clk) !i_rst_n || stage_match);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The ingest's events
  start_spacing_m :
  assume property (i_match_start |-> o_start_allowed);

  accept_spacing_m :
  assume property (i_outcome_accepted |-> o_accept_allowed && !i_match_start);

  one_outcome_m :
  assume property ($onehot0(outcomes));

  beat_range_m :
  assume property (i_beat <= BEAT_W'(CH2_LAST_BEAT_INDEX));

  // Every record retired exactly once
  once_p :
  assert property (once)
  else $error("oph_formal_pair: entry placed while held or ended twice, %b %b", placed, ended);

  // A reserved record is never retired before its outcome, and at most one is reserved
  reserved_kept_p :
  assert property (reserved_kept)
  else $error("oph_formal_pair: reserved entry %b retired before its outcome", reserved);

  reserved_one_p :
  assert property (reserved_one)
  else $error("oph_formal_pair: entries %b reserved", reserved);

  // A match selects only a record that was matchable in its compare cycle
  match_matchable_p :
  assert property (match_matchable)
  else $error("oph_formal_pair: selected %b, matchable %b", select, matchable_r);

  // The counters add up to the records seen
  counters_add_p :
  assert property (counters_add)
  else $error("oph_formal_pair: %0d seen, %0d counted, %0d held", seen_r, counted_r, held_count);

  // Strengthen the induction
  alive_match_p :
  assert property (alive_match)
  else $error("oph_formal_pair: entry shadow differs from the held entries");

  arrival_match_p :
  assert property (arrival_match)
  else $error("oph_formal_pair: arriving record differs from the framing state");

  event_match_p :
  assert property (event_match)
  else $error("oph_formal_pair: match pipeline differs from the events");

  stage_match_p :
  assert property (stage_match)
  else $error("oph_formal_pair: candidate or select stage copies differ");
`endif

endmodule
