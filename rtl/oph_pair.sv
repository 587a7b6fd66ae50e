// Second channel record buffer and match

module oph_pair
  import oph_pkg::*;
#(
  parameter int NUM_ENTRIES = CH2_ENTRIES
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_ch2_tvalid,
  output logic                                    o_ch2_tready,
  input  logic           [       AXIS_DATA_W-1:0] i_ch2_tdata,
  /* verilator lint_off UNUSEDSIGNAL */
  // The region bits of a record are ignored.
  input  logic           [       FEAT_USER_W-1:0] i_ch2_tuser,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                    i_ch2_tlast,
  input  logic           [CH2_SETTING_COPIES-1:0] i_enable,
  input  logic           [            BEAT_W-1:0] i_beat,
  input  ch2_tolerance_t                          i_tol_x,
  input  ch2_tolerance_t                          i_tol_y,
  input  ch2_age_t       [CH2_SETTING_COPIES-1:0] i_age,
  input  logic                                    i_match_start,
  input  logic                                    i_match_engine,
  input  coord_t                                  i_match_coord,
  input  logic                                    i_outcome_accepted,
  input  logic                                    i_outcome_rejected,
  input  logic                                    i_outcome_framing,
  output logic                                    o_matched,
  output logic           [       NUM_ENGINES-1:0] o_stage_we,
  output logic           [            BEAT_W-1:0] o_stage_beat,
  output ch2_features_t                           o_stage_features,
  output ch2_count_t                              o_entries,
  output logic                                    o_count_matched,
  output logic                                    o_count_missed,
  output ch2_count_t                              o_count_expired,
  output logic                                    o_count_discarded,
  output logic                                    o_count_dropped,
  output logic                                    o_count_framing
);

  localparam int ENTRY_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam int BOUND_W = CH2_AXIS_W + 1;
  localparam int WORD_W = AXIS_DATA_W + FEATURES_PER_BEAT;
  localparam int FEATURES_W = $bits(ch2_features_t);

  // Register copies. Each copy of the window bounds feeds the compares of eight entries, each
  // copy of the candidates and of the select stage the oldest select of half the entries,
  // each copy of the found flag 32 bits of the staging word, each copy of its load flag 16
  // bits, because synthesis may take an enable at two pins of a bit, and each load enable
  // copy of a coordinate ten bits.
  localparam int MAX_LOADS = 32;
  localparam int ENTRIES_PER_BOUND = 8;
  localparam int BOUND_COPIES = (NUM_ENTRIES + ENTRIES_PER_BOUND - 1) / ENTRIES_PER_BOUND;
  localparam int CANDIDATE_COPIES = 2;
  localparam int ENTRIES_PER_CANDIDATE = (NUM_ENTRIES + CANDIDATE_COPIES - 1) / CANDIDATE_COPIES;
  localparam int FOUND_COPIES = (FEATURES_W + MAX_LOADS - 1) / MAX_LOADS;
  localparam int WORD_LOAD_BITS = MAX_LOADS / 2;
  localparam int WORD_LOAD_COPIES = (FEATURES_W + WORD_LOAD_BITS - 1) / WORD_LOAD_BITS;
  localparam int COORD_SLICE = 10;
  localparam int ENTRIES_PER_SETTING = (NUM_ENTRIES + CH2_SETTING_COPIES - 1) / CH2_SETTING_COPIES;

  // Match pipeline: bounds in F + 1, compare in F + 2, select in F + 3, read in F + 4, staging
  // word in F + 5 and its write in F + 6
  localparam int MATCH_STAGES = 4;

  if (NUM_ENTRIES < 2 || NUM_ENTRIES > CH2_ENTRIES) begin : gen_entries_check
    $error("oph_pair: NUM_ENTRIES must be 2 to %0d, got %0d", CH2_ENTRIES, NUM_ENTRIES);
  end

  if (NUM_ENGINES != 2 || CH2_BEATS != 2) begin : gen_shape_check
    $error("oph_pair: built for two engines and two-beat records");
  end

  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;
  typedef logic [ENTRY_W-1:0] entry_index_t;
  typedef logic [CH2_AXIS_W-1:0] axis_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic [WORD_W-1:0] word_t;

  // Window of one axis, bit 24 of the low bound set when it is below 0 and of the high bound
  // when it is above the largest coordinate
  typedef struct packed {
    bound_t low;
    bound_t high;
  } window_t;

  typedef enum logic [1:0] {
    RECORD_IDLE,
    RECORD_SECOND,
    RECORD_DISCARD
  } record_state_e;

  // Return the lowest set bit of a mask
  function automatic entry_mask_t lowest_one(input entry_mask_t mask);
    entry_mask_t below;
    below = mask << 1;
    for (int step = 1; step < NUM_ENTRIES; step = step * 2) begin
      below = below | (below << step);
    end
    return mask & ~below;
  endfunction

  // Return the index of a one-hot mask
  function automatic entry_index_t index_of(input entry_mask_t onehot);
    entry_index_t index;
    index = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (onehot[i]) begin
        index = index | entry_index_t'(i);
      end
    end
    return index;
  endfunction

  // Count the set bits of a mask in a tree of adds
  function automatic ch2_count_t count_ones(input entry_mask_t mask);
    ch2_count_t [NUM_ENTRIES-1:0] sums;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      sums[i] = ch2_count_t'(mask[i]);
    end
    for (int step = 1; step < NUM_ENTRIES; step = step * 2) begin
      for (int i = 0; i + step < NUM_ENTRIES; i = i + 2 * step) begin
        sums[i] = sums[i] + sums[i+step];
      end
    end
    return sums[0];
  endfunction

  // Return whether a coordinate lies within a window
  function automatic logic in_window(input axis_t value, input window_t window);
    logic above_low;
    logic below_high;
    above_low  = window.low[CH2_AXIS_W] || (value >= window.low[CH2_AXIS_W-1:0]);
    below_high = window.high[CH2_AXIS_W] || (value <= window.high[CH2_AXIS_W-1:0]);
    return above_low && below_high;
  endfunction

  // Stream handshake and record framing
  logic ready_r;
  logic beat;
  record_state_e state_r;
  record_state_e state_nxt;
  logic full;
  logic first_beat;
  logic first_drop;
  logic first_framing;
  logic first_take;
  logic second_open;
  logic second_drop;
  logic second_beat;
  logic second_framing;
  logic second_last;
  logic arrival_end;

  // Entry state
  entry_mask_t held_r;
  entry_mask_t held_nxt;
  entry_mask_t complete_r;
  entry_mask_t complete_nxt;
  entry_mask_t reserved_r;
  entry_mask_t reserved_nxt;
  entry_mask_t arriving_r;
  entry_mask_t arriving_nxt;
  entry_index_t arriving_index_r;
  entry_mask_t placed_r;
  entry_mask_t free_lowest;
  entry_index_t free_index;
  ch2_age_t [NUM_ENTRIES-1:0] age_r;
  axis_t [NUM_ENTRIES-1:0] entry_x;
  axis_t [NUM_ENTRIES-1:0] entry_y;
  logic [NUM_ENTRIES-1:0] older[NUM_ENTRIES];

  // Ends of this cycle
  entry_mask_t waiting;
  entry_mask_t aged;
  entry_mask_t disabled;
  entry_mask_t due;
  entry_mask_t pending_r;
  entry_mask_t pending_nxt;
  entry_mask_t expire;
  entry_mask_t finish;
  entry_mask_t arrival_ended;
  entry_mask_t ended;
  logic expiry_held;

  // Settings of the cycle before, the values of a match's first-beat cycle
  ch2_tolerance_t tol_x_r;
  ch2_tolerance_t tol_y_r;
  logic [BEAT_W-1:0] beat_r;

  // Match pipeline
  logic [MATCH_STAGES:1] match_r;
  window_t window_x;
  window_t window_y;
  window_t [BOUND_COPIES-1:0] window_x_r;
  window_t [BOUND_COPIES-1:0] window_y_r;
  logic event_engine_r;
  logic [BEAT_W-1:0] event_beat_r;
  entry_mask_t candidate;
  entry_mask_t [CANDIDATE_COPIES-1:0] candidate_r;
  entry_mask_t select;
  logic [CANDIDATE_COPIES-1:0] select_stage_r;
  logic found_r;
  logic [FOUND_COPIES-1:0] found_copy_r;
  logic [WORD_LOAD_COPIES-1:0] word_load_r;
  entry_index_t read_index;
  logic read;
  word_t read_low;
  word_t read_high;
  logic [FEATURES_W-1:0] features_nxt;
  ch2_features_t features_r;
  logic [NUM_ENGINES-1:0] stage_we_r;

  // Outcome of the matching event
  logic outcome_pulse;
  logic outcome_now;
  logic accepted_now;
  logic open_r;
  logic outcome_known_r;
  logic outcome_accepted_r;
  logic finishing;

  // Stream words, taken in every cycle and used by the writes of the cycle after
  logic [AXIS_DATA_W-1:0] in_data_r;
  logic [FEATURES_PER_BEAT-1:0] in_invalid_r;
  coord_t in_coord_r;
  logic low_write_r;
  entry_index_t low_address_r;
  logic high_write_r;
  entry_index_t high_address_r;

  // Counter pulses and status
  ch2_count_t entries_r;
  logic count_matched_r;
  logic count_discarded_r;
  ch2_count_t count_expired_r;
  logic count_dropped_r;
  logic count_framing_r;

  // Frame the records
  // A first beat is checked for ENABLE and a free entry, then for TLAST. ENABLE low in any
  // cycle from the first beat on drops the record that is arriving.
  assign beat = i_ch2_tvalid && ready_r;
  assign full = &held_r;
  assign first_beat = beat && (state_r == RECORD_IDLE);
  assign first_drop = first_beat && (!i_enable[0] || full);
  assign first_framing = first_beat && !first_drop && i_ch2_tlast;
  assign first_take = first_beat && !first_drop && !i_ch2_tlast;
  assign second_open = (state_r == RECORD_SECOND);
  assign second_drop = second_open && !i_enable[0];
  assign second_beat = second_open && i_enable[0] && beat;
  assign second_framing = second_beat && !i_ch2_tlast;
  assign second_last = second_beat && i_ch2_tlast;
  assign arrival_end = second_drop || second_framing;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      RECORD_IDLE: begin
        if (first_take) begin
          state_nxt = RECORD_SECOND;
        end else if (first_beat && !i_ch2_tlast) begin
          state_nxt = RECORD_DISCARD;
        end
      end
      RECORD_SECOND: begin
        if (second_drop || second_beat) begin
          state_nxt = (beat && i_ch2_tlast) ? RECORD_IDLE : RECORD_DISCARD;
        end
      end
      default: begin
        if (beat && i_ch2_tlast) begin
          state_nxt = RECORD_IDLE;
        end
      end
    endcase
  end

  // Place a record in the lowest free entry
  assign free_lowest = lowest_one(~held_r);
  assign free_index = index_of(free_lowest);

  // Expire the waiting records that are due
  // No record expires in the cycle of a match start and the two after it, so that the
  // compare and the select see a fixed set. A record that falls due then is kept pending and
  // expires in the cycle after, unless the match reserved it.
  assign waiting = held_r & complete_r & ~reserved_r;
  assign expiry_held = i_match_start || match_r[1] || match_r[2];

  // Compare each entry with its own copy of CH2_AGE and ENABLE
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : gen_aged
    assign aged[i] = (age_r[i] >= i_age[i/ENTRIES_PER_SETTING]);
    assign disabled[i] = !i_enable[i/ENTRIES_PER_SETTING];
  end

  assign due = waiting & (aged | disabled);
  assign expire = expiry_held ? '0 : (due | (pending_r & waiting));
  assign pending_nxt = expiry_held ? (pending_r | due) : '0;

  // Retire the reserved record at its event's outcome, from F + 4 on
  assign outcome_pulse = i_outcome_accepted || i_outcome_rejected || i_outcome_framing;
  assign outcome_now = (i_match_start || open_r) && outcome_pulse;
  assign accepted_now = outcome_now ? i_outcome_accepted : outcome_accepted_r;
  assign finishing = (reserved_r != '0) && (outcome_known_r || outcome_now);
  assign finish = finishing ? reserved_r : '0;

  // Collect the ends of this cycle
  assign arrival_ended = arrival_end ? arriving_r : '0;
  assign ended = expire | finish | arrival_ended;

  // Next entry state
  assign held_nxt = (held_r & ~ended) | (first_take ? free_lowest : '0);
  assign complete_nxt = (complete_r & ~ended) | (second_last ? arriving_r : '0);
  assign arriving_nxt = first_take ? free_lowest : ((second_drop || second_beat) ? '0 : arriving_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      state_r <= RECORD_IDLE;
      held_r <= '0;
      complete_r <= '0;
      reserved_r <= '0;
      arriving_r <= '0;
      pending_r <= '0;
      placed_r <= '0;
    end else begin
      ready_r <= 1'b1;
      state_r <= state_nxt;
      held_r <= held_nxt;
      complete_r <= complete_nxt;
      reserved_r <= reserved_nxt;
      arriving_r <= arriving_nxt;
      pending_r <= pending_nxt;
      placed_r <= first_take ? free_lowest : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arriving_index_r <= '0;
    end else if (first_take) begin
      arriving_index_r <= free_index;
    end
  end

  // Count each complete record's cycles since its last beat, 0 in the cycle after it
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : gen_age
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !complete_r[i]) begin
        age_r[i] <= '0;
      end else if (age_r[i] != '1) begin
        age_r[i] <= age_r[i] + 1'b1;
      end
    end
  end

  // Keep each entry's coordinate
  // The first beat's coordinate is registered with the stream and loaded a cycle later under
  // copies of the entry's placement.
  always_ff @(posedge i_clk) begin
    in_data_r <= i_ch2_tdata;
    in_invalid_r <= i_ch2_tuser[USER_INVALID_LSB+:FEATURES_PER_BEAT];
    in_coord_r <= i_ch2_tuser[USER_COORD_LSB+:COORD_W];
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : gen_coord
    oph_slice_reg #(
      .WIDTH(COORD_W),
      .SLICE(COORD_SLICE)
    ) u_coord (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_early(first_take && free_lowest[i]),
      .i_data      (in_coord_r),
      .o_data      ({entry_y[i], entry_x[i]})
    );
  end

  // Keep the arrival order of every pair of entries
  // A placed entry becomes younger than every other, which settles each pair that is held
  // at the later placement of the two. older[i][j] is 1 when entry j came before entry i.
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : gen_order_row
    assign older[i][i] = 1'b0;

    for (genvar j = i + 1; j < NUM_ENTRIES; j++) begin : gen_order
      logic first_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          first_r <= 1'b0;
        end else if (placed_r[j]) begin
          first_r <= 1'b1;
        end else if (placed_r[i]) begin
          first_r <= 1'b0;
        end
      end

      assign older[j][i] = first_r;
      assign older[i][j] = !first_r;
    end
  end

  // Take the settings of each cycle for a match starting in the next
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tol_x_r <= '0;
      tol_y_r <= '0;
      beat_r  <= '0;
    end else begin
      tol_x_r <= i_tol_x;
      tol_y_r <= i_tol_y;
      beat_r  <= i_beat;
    end
  end

  // F + 1: window bounds from the event's coordinate
  assign window_x.low  = {1'b0, i_match_coord[0+:CH2_AXIS_W]} - {1'b0, tol_x_r};
  assign window_x.high = {1'b0, i_match_coord[0+:CH2_AXIS_W]} + {1'b0, tol_x_r};
  assign window_y.low  = {1'b0, i_match_coord[CH2_AXIS_W+:CH2_AXIS_W]} - {1'b0, tol_y_r};
  assign window_y.high = {1'b0, i_match_coord[CH2_AXIS_W+:CH2_AXIS_W]} + {1'b0, tol_y_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r <= {match_r[MATCH_STAGES-1:1], i_match_start};
    end
  end

  // The bounds are taken in every cycle, because only the compare in F + 2 reads them, and
  // an enable would put the start on hundreds of flops.
  always_ff @(posedge i_clk) begin
    window_x_r <= {BOUND_COPIES{window_x}};
    window_y_r <= {BOUND_COPIES{window_y}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_engine_r <= 1'b0;
      event_beat_r   <= '0;
    end else if (i_match_start) begin
      event_engine_r <= i_match_engine;
      event_beat_r   <= beat_r;
    end
  end

  // F + 2: compare every waiting record with the window
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : gen_compare
    localparam int COPY = i / ENTRIES_PER_BOUND;

    assign candidate[i] = waiting[i] && in_window(
      entry_x[i], window_x_r[COPY]
    ) && in_window(
      entry_y[i], window_y_r[COPY]
    );
  end

  // The candidates are taken in every cycle and used only in F + 3.
  always_ff @(posedge i_clk) begin
    candidate_r <= {CANDIDATE_COPIES{candidate}};
  end

  // F + 3: keep the candidate that no older candidate precedes
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : gen_select
    localparam int COPY = i / ENTRIES_PER_CANDIDATE;

    assign select[i] = candidate_r[COPY][i] && ((candidate_r[COPY] & older[i]) == '0);
    assign reserved_nxt[i] = select_stage_r[COPY] ? select[i] : (reserved_r[i] && !finishing);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_stage_r <= '0;
      found_r <= 1'b0;
    end else begin
      select_stage_r <= {CANDIDATE_COPIES{match_r[1]}};
      if (match_r[2]) begin
        found_r <= (candidate_r[0] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    found_copy_r <= {FOUND_COPIES{found_r}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_load_r <= '0;
    end else begin
      word_load_r <= {WORD_LOAD_COPIES{match_r[MATCH_STAGES-1]}};
    end
  end

  // F + 4: read the reserved record's two beats
  assign read_index = index_of(reserved_r);
  assign read = match_r[3] && found_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_write_r  <= 1'b0;
      high_write_r <= 1'b0;
    end else begin
      low_write_r  <= first_take;
      high_write_r <= second_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_take) begin
      low_address_r <= free_index;
    end
    if (second_beat) begin
      high_address_r <= arriving_index_r;
    end
  end

  oph_ram_1r1w #(
    .WORDS(NUM_ENTRIES),
    .WIDTH(WORD_W)
  ) u_low (
    .i_clk          (i_clk),
    .i_read_enable  (read),
    .i_read_address (read_index),
    .o_read_data    (read_low),
    .i_write_enable (low_write_r),
    .i_write_address(low_address_r),
    .i_write_data   ({in_invalid_r, in_data_r})
  );

  oph_ram_1r1w #(
    .WORDS(NUM_ENTRIES),
    .WIDTH(WORD_W)
  ) u_high (
    .i_clk          (i_clk),
    .i_read_enable  (read),
    .i_read_address (read_index),
    .o_read_data    (read_high),
    .i_write_enable (high_write_r),
    .i_write_address(high_address_r),
    .i_write_data   ({in_invalid_r, in_data_r})
  );

  // F + 5: form the staging word, all invalid and zero when no record was found
  // The word is taken only in F + 5, under copies of its load flag, and holds until the next
  // match, so nothing relies on the register file keeping its output after the read cycle.
  always_comb begin
    features_nxt = {
      read_high[AXIS_DATA_W+:FEATURES_PER_BEAT],
      read_low[AXIS_DATA_W+:FEATURES_PER_BEAT],
      read_high[AXIS_DATA_W-1:0],
      read_low[AXIS_DATA_W-1:0]
    };
    for (int b = 0; b < FEATURES_W; b++) begin
      if (b >= CH2_BEATS * AXIS_DATA_W) begin
        features_nxt[b] = features_nxt[b] || !found_copy_r[b/MAX_LOADS];
      end else begin
        features_nxt[b] = features_nxt[b] && found_copy_r[b/MAX_LOADS];
      end
    end
  end

  for (genvar b = 0; b < FEATURES_W; b++) begin : gen_word
    always_ff @(posedge i_clk) begin
      if (word_load_r[b/WORD_LOAD_BITS]) begin
        features_r[b] <= features_nxt[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_we_r <= '0;
    end else begin
      stage_we_r <= match_r[MATCH_STAGES] ? (NUM_ENGINES'(1) << event_engine_r) : '0;
    end
  end

  // Follow the matching event to its outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      outcome_known_r <= 1'b0;
      outcome_accepted_r <= 1'b0;
    end else begin
      open_r <= (i_match_start || open_r) && !outcome_pulse;
      if (outcome_now) begin
        outcome_known_r <= 1'b1;
        outcome_accepted_r <= i_outcome_accepted;
      end else if (i_match_start) begin
        outcome_known_r <= 1'b0;
        outcome_accepted_r <= 1'b0;
      end
    end
  end

  // Count each end in the cycle after it, and the entries held in the cycle before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r <= '0;
      count_matched_r <= 1'b0;
      count_discarded_r <= 1'b0;
      count_expired_r <= '0;
      count_dropped_r <= 1'b0;
      count_framing_r <= 1'b0;
    end else begin
      entries_r <= count_ones(held_r) + ch2_count_t'(first_take || first_framing);
      count_matched_r <= finishing && accepted_now;
      count_discarded_r <= finishing && !accepted_now;
      count_expired_r <= count_ones(expire);
      count_dropped_r <= first_drop || second_drop;
      count_framing_r <= first_framing || second_framing;
    end
  end

  assign o_ch2_tready = ready_r;
  assign o_matched = found_r;
  assign o_stage_we = stage_we_r;
  assign o_stage_beat = event_beat_r;
  assign o_stage_features = features_r;
  assign o_entries = entries_r;
  assign o_count_matched = count_matched_r;
  assign o_count_missed = open_r && i_outcome_accepted && !found_r;
  assign o_count_expired = count_expired_r;
  assign o_count_discarded = count_discarded_r;
  assign o_count_dropped = count_dropped_r;
  assign o_count_framing = count_framing_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  localparam int TALLY_W = 32;

  typedef logic [TALLY_W-1:0] tally_t;

  logic [2:0] outcomes;
  tally_t seen_r;
  tally_t counted_r;
  tally_t counted_now;
  tally_t holding_r;
  tally_t held_count;
  logic outcome_seen_r;
  logic found_before_r;
  logic arriving_one;
  entry_mask_t waiting_r;
  logic [4:0] after_reset_r;

  assign outcomes = {i_outcome_accepted, i_outcome_rejected, i_outcome_framing};
  assign counted_now = tally_t'(o_count_matched) + tally_t'(o_count_discarded)
      + tally_t'(o_count_expired) + tally_t'(o_count_dropped) + tally_t'(o_count_framing);

  // Tally the records seen, the ends counted and the records placed and not yet ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      counted_r <= '0;
      holding_r <= '0;
      outcome_seen_r <= 1'b0;
    end else begin
      seen_r <= seen_r + tally_t'(first_beat);
      counted_r <= counted_r + counted_now;
      holding_r <= holding_r + tally_t'(first_take) - tally_t'(count_ones(ended));
      outcome_seen_r <= (outcome_seen_r && !i_match_start) || outcome_now;
    end
  end

  always_ff @(posedge i_clk) begin
    waiting_r <= waiting;
    found_before_r <= found_r;
  end

  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles.
  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[3:0], 1'b1} : '0;
  end

  assign held_count   = tally_t'(count_ones(held_r));
  assign arriving_one = $onehot(arriving_r);

  // Ready follows reset by one cycle
  ready_high_a :
  assert property (disable iff (1'b0) i_rst_n |=> o_ch2_tready)
  else $error("oph_pair: TREADY low after a cycle outside reset");

  ready_low_a :
  assert property (disable iff (1'b0) !i_rst_n |=> !o_ch2_tready)
  else $error("oph_pair: TREADY high after a reset cycle");

  // Every record ends once: the ends of a cycle are apart and each takes a held entry
  ends_apart_a :
  assert property ((expire & finish) == '0 && (expire & arrival_ended) == '0
                   && (finish & arrival_ended) == '0)
  else $error("oph_pair: two ends of one entry in a cycle");

  end_held_a :
  assert property ((ended & ~held_r) == '0)
  else $error("oph_pair: end of entries %b that hold no record", ended & ~held_r);

  place_free_a :
  assert property (first_take |-> $onehot(free_lowest) && (free_lowest & held_r) == '0)
  else $error("oph_pair: record placed in an entry that is held");

  arriving_held_a :
  assert property (second_open |-> arriving_one && (arriving_r & ~held_r) == '0
                   && (arriving_r & complete_r) == '0)
  else $error("oph_pair: arriving record without its own held entry");

  // A reserved record is one, complete, and never expires or drops before its outcome
  reserved_one_a :
  assert property ($onehot0(reserved_r))
  else $error("oph_pair: %0d records reserved", $countones(reserved_r));

  reserved_held_a :
  assert property ((reserved_r & ~(held_r & complete_r)) == '0)
  else $error("oph_pair: reserved entry holds no complete record");

  reserved_kept_a :
  assert property ((reserved_r & (expire | arrival_ended)) == '0)
  else $error("oph_pair: reserved record retired other than by its outcome");

  finish_outcome_a :
  assert property (finish != '0 |-> outcome_seen_r || outcome_now)
  else $error("oph_pair: reserved record retired before its event's outcome");

  // A match takes only a record that was complete and waiting in its compare cycle
  select_waiting_a :
  assert property (after_reset_r[0] && match_r[2] |-> (select & ~waiting_r) == '0 && $onehot0(
    select
  ))
  else $error("oph_pair: match selected entry %b that was not waiting at the compare", select);

  select_oldest_a :
  assert property (match_r[2] && select != '0 |-> (candidate_r[0] & older[index_of(select)]) == '0)
  else $error("oph_pair: match selected a candidate with an older one beside it");

  // No expiry from F + 1 to F + 3
  expiry_held_a :
  assert property (expiry_held |-> expire == '0)
  else $error("oph_pair: record expired while a match compares");

  // Matches start apart, each after the last one's record has ended
  start_apart_a :
  assert property (i_match_start |-> !open_r && reserved_r == '0 && match_r == '0
                   && beat_r <= BEAT_W'(CH2_LAST_BEAT_INDEX))
  else $error("oph_pair: match start while the last match is open");

  select_free_a :
  assert property (match_r[2] |-> reserved_r == '0)
  else $error("oph_pair: selection while a record is reserved");

  // Copies agree, the candidates also while unknown before the first match
  copies_a :
  assert property (select_stage_r == {CANDIDATE_COPIES{match_r[2]}}
                   && candidate_r === {CANDIDATE_COPIES{candidate_r[0]}}
                   && found_copy_r === {FOUND_COPIES{found_before_r}}
                   && word_load_r == {WORD_LOAD_COPIES{match_r[MATCH_STAGES]}})
  else $error("oph_pair: register copies differ");

  one_outcome_a :
  assert property ($onehot0(outcomes))
  else $error("oph_pair: two outcomes in one cycle");

  // The staging write follows its start by five cycles and its word holds a cycle longer
  stage_write_a :
  assert property (i_rst_n && i_match_start |-> ##5 $onehot(o_stage_we))
  else $error("oph_pair: no staging write five cycles after a match start");

  stage_only_a :
  assert property (after_reset_r[4] && o_stage_we != '0 |-> $past(i_match_start, 5))
  else $error("oph_pair: staging write without a match start");

  stage_held_a :
  assert property (i_rst_n && o_stage_we != '0 |=> $stable(
    o_stage_features
  ) && $stable(
    o_stage_beat
  ))
  else $error("oph_pair: staging word changed under its write");

  // Entries held equal the records placed and not yet ended
  holding_a :
  assert property (held_count == holding_r)
  else $error("oph_pair: %0d entries held, %0d placed and not ended", held_count, holding_r);

  // The counted ends and the held entries add up to the records seen
  counters_add_a :
  assert property (seen_r == counted_r + counted_now + held_count)
  else $error("oph_pair: %0d records seen, %0d counted, %0d held", seen_r, counted_r, held_count);

  // A missed event is an accepted one whose match found nothing
  missed_a :
  assert property (o_count_missed |-> !o_matched && open_r)
  else $error("oph_pair: missed count without an open match");

  found_reserved_a :
  assert property (match_r[3] |-> found_r == (reserved_r != '0))
  else $error("oph_pair: found flag differs from the reservation");
`endif

endmodule
