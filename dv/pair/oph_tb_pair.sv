// Second channel unit testbench

module oph_tb_pair
  import oph_pkg::*;
#(
  // The test runner sets it for every bench, and this bench does not use it
  parameter int NUM_LANES = NUM_LANES_REDUCED
);

  localparam int MAX_CYCLES = 40000;
  localparam int ENTRIES = CH2_ENTRIES;
  localparam int FORMAL_ENTRIES = 4;
  localparam int FORMAL_CYCLES = 30000;
  localparam int RESET_CYCLES = 4;
  localparam int AXIS_TOP = (1 << CH2_AXIS_W) - 1;
  localparam int STAGE_AFTER_FIRST = 6;

  typedef enum int {
    END_OPEN,
    END_MATCHED,
    END_DISCARDED,
    END_EXPIRED,
    END_DROPPED,
    END_FRAMING,
    END_LOST
  } end_e;

  typedef enum int {
    OUTCOME_ACCEPTED,
    OUTCOME_REJECTED,
    OUTCOME_FRAMING
  } outcome_e;

  typedef enum int {
    FIELD_ENABLE,
    FIELD_BEAT,
    FIELD_TOL_X,
    FIELD_TOL_Y,
    FIELD_AGE
  } field_e;

  // Inputs of one cycle
  typedef struct packed {
    logic rst_n;
    logic valid;
    logic last;
    logic [AXIS_DATA_W-1:0] data;
    logic [FEAT_USER_W-1:0] user;
    logic enable;
    logic [BEAT_W-1:0] beat;
    ch2_tolerance_t tol_x;
    ch2_tolerance_t tol_y;
    ch2_age_t age;
    logic start;
    logic engine;
    coord_t coord;
    logic accepted;
    logic rejected;
    logic framing;
  } stim_t;

  // Outputs expected in one cycle
  typedef struct packed {
    logic ready;
    ch2_count_t entries;
    logic matched;
    logic missed;
    ch2_count_t expired;
    logic discarded;
    logic dropped;
    logic framing;
    logic [NUM_ENGINES-1:0] stage_we;
    logic [BEAT_W-1:0] stage_beat;
    ch2_features_t features;
    logic features_known;
    logic found;
    logic found_known;
  } expect_t;

  typedef struct {
    int cycle;
    field_e field;
    int value;
  } write_t;

  typedef struct {
    int first;
    int decide;
    outcome_e outcome;
    int x;
    int y;
    bit engine;
    int intended;
  } event_t;

  // A record as the specification follows it
  typedef struct {
    int first;
    int last;
    int ended;
    end_e how;
    bit entry;
    bit selected;
    bit pending;
    logic [CH2_AXIS_W-1:0] x;
    logic [CH2_AXIS_W-1:0] y;
    logic [AXIS_DATA_W-1:0] data[CH2_BEATS];
    logic [FEATURES_PER_BEAT-1:0] invalid[CH2_BEATS];
  } record_t;

  logic clk;
  logic rst_n;
  string test_name;
  int seed;
  int errors;
  int cycles;
  int checked;

  stim_t stim[MAX_CYCLES];
  expect_t expected[MAX_CYCLES];
  write_t writes[$];
  event_t events[$];
  int resets[$];
  int stream_next;
  record_t records[$];
  int event_selected[$];
  int event_found[$];

  // Scenario tallies of the model, which each test checks for the cases it is meant to reach
  int tally_multi_candidates;
  int tally_pending_expired;
  int tally_full_drops;
  int tally_placed_after_full;
  int tally_arrival_drops;
  int tally_match_enable_clear;
  int tally_framing_first;
  int tally_framing_second;
  int tally_late_candidates;
  int tally_outcome_before_select;
  int tally_missed;
  int tally_due_at_compare;
  int last_full_drop;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Unit under test
  stim_t drive;
  logic tready;
  logic matched;
  logic [NUM_ENGINES-1:0] stage_we;
  logic [BEAT_W-1:0] stage_beat;
  ch2_features_t stage_features;
  ch2_count_t entries;
  logic count_matched;
  logic count_missed;
  ch2_count_t count_expired;
  logic count_discarded;
  logic count_dropped;
  logic count_framing;

  assign rst_n = drive.rst_n;

  oph_pair u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_ch2_tvalid      (drive.valid),
    .o_ch2_tready      (tready),
    .i_ch2_tdata       (drive.data),
    .i_ch2_tuser       (drive.user),
    .i_ch2_tlast       (drive.last),
    .i_enable          ({CH2_SETTING_COPIES{drive.enable}}),
    .i_beat            (drive.beat),
    .i_tol_x           (drive.tol_x),
    .i_tol_y           (drive.tol_y),
    .i_age             ({CH2_SETTING_COPIES{drive.age}}),
    .i_match_start     (drive.start),
    .i_match_engine    (drive.engine),
    .i_match_coord     (drive.coord),
    .i_outcome_accepted(drive.accepted),
    .i_outcome_rejected(drive.rejected),
    .i_outcome_framing (drive.framing),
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

  // Proof wrapper at four entries, held in reset outside its test
  logic formal_rst_n;
  logic formal_valid;
  logic [AXIS_DATA_W-1:0] formal_data;
  logic [FEAT_USER_W-1:0] formal_user;
  logic formal_last;
  logic formal_enable;
  logic [BEAT_W-1:0] formal_beat;
  ch2_tolerance_t formal_tol_x;
  ch2_tolerance_t formal_tol_y;
  ch2_age_t formal_age;
  logic formal_start;
  logic formal_engine;
  coord_t formal_coord;
  logic formal_accepted;
  logic formal_rejected;
  logic formal_framing;
  logic formal_start_allowed;
  logic formal_accept_allowed;

  oph_formal_pair #(
    .NUM_ENTRIES(FORMAL_ENTRIES)
  ) u_formal (
    .i_clk             (clk),
    .i_rst_n           (formal_rst_n),
    .i_ch2_tvalid      (formal_valid),
    .i_ch2_tdata       (formal_data),
    .i_ch2_tuser       (formal_user),
    .i_ch2_tlast       (formal_last),
    .i_enable          (formal_enable),
    .i_beat            (formal_beat),
    .i_tol_x           (formal_tol_x),
    .i_tol_y           (formal_tol_y),
    .i_age             (formal_age),
    .i_match_start     (formal_start),
    .i_match_engine    (formal_engine),
    .i_match_coord     (formal_coord),
    .i_outcome_accepted(formal_accepted),
    .i_outcome_rejected(formal_rejected),
    .i_outcome_framing (formal_framing),
    .o_start_allowed   (formal_start_allowed),
    .o_accept_allowed  (formal_accept_allowed)
  );

  // Random helpers
  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int clamp_axis(input int value);
    return (value < 0) ? 0 : (value > AXIS_TOP) ? AXIS_TOP : value;
  endfunction

  function automatic int scatter(input int center, input int spread);
    return clamp_axis(center + pick(-spread, spread));
  endfunction

  function automatic int distance(input int a, input int b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Stimulus builders
  task automatic write_reg(input int at, input field_e field, input int value);
    write_t write;
    write.cycle = at;
    write.field = field;
    write.value = value;
    writes.push_back(write);
  endtask

  task automatic add_event(input int first, input int decide, input outcome_e outcome, input int x,
                           input int y, input int intended = -1);
    event_t event_item;
    event_item.first = first;
    event_item.decide = decide;
    event_item.outcome = outcome;
    event_item.x = x;
    event_item.y = y;
    event_item.engine = 1'($urandom_range(1));
    event_item.intended = intended;
    events.push_back(event_item);
  endtask

  task automatic add_reset(input int at, input int length);
    for (int c = at; c < at + length; c++) begin
      resets.push_back(c);
    end
  endtask

  // Put one beat on the ch2 stream
  task automatic put_beat(input int at, input bit last, input int x, input int y);
    if (at < stream_next || at >= MAX_CYCLES) begin
      $fatal(1, "oph_tb_pair: beat at cycle %0d overlaps the stream, free from %0d", at,
             stream_next);
    end
    stim[at].valid = 1'b1;
    stim[at].last  = last;
    for (int w = 0; w < AXIS_DATA_W / 32; w++) begin
      stim[at].data[32*w+:32] = $urandom;
    end
    stim[at].user = '0;
    stim[at].user[USER_INVALID_LSB+:FEATURES_PER_BEAT] = chance(30) ? 8'($urandom) : '0;
    stim[at].user[USER_REGION_LSB+:REGION_W] = REGION_W'($urandom);
    stim[at].user[USER_COORD_LSB+:COORD_W] = {CH2_AXIS_W'(y), CH2_AXIS_W'(x)};
    stream_next = at + 1;
  endtask

  // Put a record: two beats gap cycles apart, or one beat, or more beats with TLAST late
  task automatic put_record(input int at, input int x, input int y, input int gap = 0,
                            input int beats = 2, input int tail_gap = 0);
    put_beat(at, beats == 1, x, y);
    for (int b = 1; b < beats; b++) begin
      put_beat(stream_next + ((b == 1) ? gap : tail_gap), b == beats - 1, x ^ b, y ^ b);
    end
  endtask

  // Resolve registers, resets and events into the per-cycle inputs
  task automatic build();
    stim_t state;
    state = '0;
    state.age = CH2_AGE_RESET;
    for (int c = 0; c < cycles; c++) begin
      stim[c].rst_n = (c >= RESET_CYCLES);
    end
    foreach (resets[i]) begin
      stim[resets[i]].rst_n = 1'b0;
    end
    for (int c = 0; c < cycles; c++) begin
      if (c > 0 && !stim[c-1].rst_n) begin
        state.enable = 1'b0;
        state.beat = '0;
        state.tol_x = '0;
        state.tol_y = '0;
        state.age = CH2_AGE_RESET;
      end
      foreach (writes[i]) begin
        if (writes[i].cycle == c) begin
          case (writes[i].field)
            FIELD_ENABLE: state.enable = writes[i].value[0];
            FIELD_BEAT:
            state.beat = (writes[i].value > CH2_LAST_BEAT_INDEX) ?
                BEAT_W'(CH2_LAST_BEAT_INDEX) : BEAT_W'(writes[i].value);
            FIELD_TOL_X: state.tol_x = ch2_tolerance_t'(writes[i].value);
            FIELD_TOL_Y: state.tol_y = ch2_tolerance_t'(writes[i].value);
            default: state.age = ch2_age_t'(writes[i].value);
          endcase
        end
      end
      stim[c].enable = state.enable;
      stim[c].beat = state.beat;
      stim[c].tol_x = state.tol_x;
      stim[c].tol_y = state.tol_y;
      stim[c].age = state.age;
    end
    foreach (events[i]) begin
      int first;
      int decide;
      first  = events[i].first;
      decide = events[i].decide;
      if (decide < first || decide + 2 >= cycles || first < RESET_CYCLES + 1) begin
        $fatal(1, "oph_tb_pair: event %0d at %0d to %0d outside the run", i, first, decide);
      end
      for (int c = first - 1; c <= decide + 1; c++) begin
        if (!stim[c].rst_n) begin
          $fatal(1, "oph_tb_pair: event %0d meets a reset in cycle %0d", i, c);
        end
      end
      if (events[i].outcome == OUTCOME_ACCEPTED && decide < first + BEATS_PER_EVENT - 1) begin
        $fatal(1, "oph_tb_pair: event %0d accepted before its eighth beat", i);
      end
      if (i > 0 && (first < events[i-1].first + EVENT_SLOT_CYCLES
                    || first <= events[i-1].decide)) begin
        $fatal(1, "oph_tb_pair: event %0d at %0d too close to the one before", i, first);
      end
      stim[first+1].start  = stim[first].enable;
      stim[first+1].engine = events[i].engine;
      stim[first+1].coord  = {CH2_AXIS_W'(events[i].y), CH2_AXIS_W'(events[i].x)};
      case (events[i].outcome)
        OUTCOME_ACCEPTED: stim[decide+1].accepted = 1'b1;
        OUTCOME_REJECTED: stim[decide+1].rejected = 1'b1;
        default: stim[decide+1].framing = 1'b1;
      endcase
    end
  endtask

  // Return whether a record lies in_window the window of a match
  function automatic bit window_holds(input record_t record, input int x, input int y,
                                      input int tol_x, input int tol_y);
    return distance(int'(record.x), x) <= tol_x && distance(int'(record.y), y) <= tol_y;
  endfunction

  // End a record
  task automatic finish_record(input int index, input int at, input end_e how);
    records[index].ended = at;
    records[index].how = how;
    records[index].pending = 1'b0;
  endtask

  // Follow the specification cycle by cycle and fill the expected outputs
  task automatic run_model();
    int arriving;
    bit discarding;
    bit ready;
    bit live;
    bit open;
    int first;
    int decide;
    bit accepted;
    int selected;
    bit found;
    int window_x;
    int window_y;
    int tol_x;
    int tol_y;
    int stage_beat_value;
    bit stage_engine;
    int event_index;

    arriving = -1;
    discarding = 1'b0;
    ready = 1'b0;
    last_full_drop = -10;
    live = 1'b0;
    open = 1'b0;
    first = 0;
    decide = -1;
    accepted = 1'b0;
    selected = -1;
    found = 1'b0;
    event_index = -1;
    expected[0] = '0;

    for (int c = 0; c < cycles - 1; c++) begin
      stim_t in;
      expect_t next;
      bit beat;
      bit blocked;
      int holding;
      in = stim[c];
      next = '0;
      next.ready = in.rst_n;

      // Match start, in F + 1
      if (in.start) begin
        live = 1'b1;
        open = 1'b1;
        first = c - 1;
        decide = -1;
        selected = -1;
        found = 1'b0;
        window_x = int'(in.coord[0+:CH2_AXIS_W]);
        window_y = int'(in.coord[CH2_AXIS_W+:CH2_AXIS_W]);
        tol_x = int'(stim[c-1].tol_x);
        tol_y = int'(stim[c-1].tol_y);
        stage_beat_value = int'(stim[c-1].beat);
        stage_engine = in.engine;
        event_index = -1;
        foreach (events[i]) begin
          if (events[i].first == first) begin
            event_index = i;
          end
        end
        for (int k = 1; k <= 7; k++) begin
          if (!stim[first+k].enable) begin
            tally_match_enable_clear++;
            break;
          end
        end
      end

      // Outcome of the open match, in D + 1
      if ((in.accepted || in.rejected || in.framing) && live && open) begin
        open = 1'b0;
        decide = c - 1;
        accepted = in.accepted;
        if (c <= first + 3) begin
          tally_outcome_before_select++;
        end
        if (in.accepted && !found) begin
          expected[c].missed = 1'b1;
          tally_missed++;
        end
      end

      // Compare in F + 2 and take the oldest candidate
      if (live && c == first + 2) begin
        int candidates;
        candidates = 0;
        foreach (records[i]) begin
          bit near;
          near = window_holds(records[i], window_x, window_y, tol_x, tol_y);
          if (records[i].entry && records[i].ended < 0 && !records[i].selected
              && records[i].last >= 0 && records[i].last <= first + 1 && near) begin
            candidates++;
            if (selected < 0 || records[i].first < records[selected].first) begin
              selected = i;
            end
            if (records[i].last >= first) begin
              tally_late_candidates++;
            end
          end
        end
        if (candidates >= 3) begin
          tally_multi_candidates++;
        end
        found = (selected >= 0);
        if (found) begin
          records[selected].selected = 1'b1;
        end
        if (event_index >= 0) begin
          event_selected[event_index] = selected;
          event_found[event_index] = int'(found);
        end
      end

      // Expire, or hold the records that fall due from F + 1 to F + 3
      blocked = live && c >= first + 1 && c <= first + 3;
      foreach (records[i]) begin
        if (records[i].entry && records[i].ended < 0 && records[i].last >= 0
            && records[i].last < c && !records[i].selected) begin
          bit due;
          due = (c - records[i].last - 1 >= int'(in.age)) || !in.enable;
          if (blocked) begin
            if (due) begin
              records[i].pending = 1'b1;
              if (c == first + 2) begin
                tally_due_at_compare++;
              end
            end
          end else if (due || records[i].pending) begin
            if (records[i].pending) begin
              tally_pending_expired++;
            end
            finish_record(i, c, END_EXPIRED);
          end
        end
      end

      // End the selected record in max(F + 4, D + 1)
      if (live && selected >= 0 && records[selected].ended < 0 && c >= first + 4
          && decide >= 0) begin
        finish_record(selected, c, accepted ? END_MATCHED : END_DISCARDED);
      end

      // Stream
      beat = in.valid && ready;
      if (arriving >= 0) begin
        if (!in.enable) begin
          finish_record(arriving, c, END_DROPPED);
          tally_arrival_drops++;
          discarding = !(beat && in.last);
          arriving   = -1;
        end else if (beat) begin
          if (in.last) begin
            records[arriving].last = c;
            records[arriving].data[1] = in.data;
            records[arriving].invalid[1] = in.user[USER_INVALID_LSB+:FEATURES_PER_BEAT];
          end else begin
            finish_record(arriving, c, END_FRAMING);
            tally_framing_second++;
            discarding = 1'b1;
          end
          arriving = -1;
        end
      end else if (discarding) begin
        if (beat && in.last) begin
          discarding = 1'b0;
        end
      end else if (beat) begin
        record_t record;
        holding = 0;
        foreach (records[i]) begin
          if (records[i].entry && (records[i].ended < 0 || records[i].ended >= c)) begin
            holding++;
          end
        end
        record.first = c;
        record.last = -1;
        record.ended = -1;
        record.how = END_OPEN;
        record.selected = 1'b0;
        record.pending = 1'b0;
        record.x = in.user[USER_COORD_LSB+:CH2_AXIS_W];
        record.y = in.user[USER_COORD_LSB+CH2_AXIS_W+:CH2_AXIS_W];
        record.data[0] = in.data;
        record.invalid[0] = in.user[USER_INVALID_LSB+:FEATURES_PER_BEAT];
        record.data[1] = '0;
        record.invalid[1] = '0;
        record.entry = in.enable && (holding < ENTRIES);
        records.push_back(record);
        if (!record.entry) begin
          if (in.enable) begin
            tally_full_drops++;
            last_full_drop = c;
          end
          finish_record(records.size() - 1, c, END_DROPPED);
          discarding = !in.last;
        end else if (in.last) begin
          finish_record(records.size() - 1, c, END_FRAMING);
          tally_framing_first++;
        end else begin
          arriving = records.size() - 1;
          if (last_full_drop == c - 1) begin
            tally_placed_after_full++;
          end
        end
      end

      // Counts and entries seen in the next cycle
      foreach (records[i]) begin
        if (records[i].ended == c) begin
          case (records[i].how)
            END_MATCHED: next.matched = 1'b1;
            END_DISCARDED: next.discarded = 1'b1;
            END_EXPIRED: next.expired++;
            END_DROPPED: next.dropped = 1'b1;
            END_FRAMING: next.framing = 1'b1;
            default: ;
          endcase
        end
        if (records[i].entry && records[i].first <= c
            && (records[i].ended < 0 || records[i].ended >= c)) begin
          next.entries++;
        end
      end

      // Found flag from F + 4, staging write in F + 6 and its word held through F + 7
      if (live && c + 1 >= first + 4) begin
        next.found_known = 1'b1;
        next.found = found;
      end
      if (live && (c + 1 == first + STAGE_AFTER_FIRST || c + 1 == first + STAGE_AFTER_FIRST + 1))
      begin
        next.features_known = 1'b1;
        next.stage_beat = BEAT_W'(stage_beat_value);
        if (found) begin
          next.features.data = {records[selected].data[1], records[selected].data[0]};
          next.features.invalid = {records[selected].invalid[1], records[selected].invalid[0]};
        end else begin
          next.features.data = '0;
          next.features.invalid = '1;
        end
        if (c + 1 == first + STAGE_AFTER_FIRST) begin
          next.stage_we = NUM_ENGINES'(1) << stage_engine;
        end
      end

      // Reset empties the buffer and loses what is in flight
      if (!in.rst_n) begin
        foreach (records[i]) begin
          if (records[i].ended < 0 || records[i].ended == c) begin
            finish_record(i, c, END_LOST);
            records[i].entry = 1'b0;
          end
        end
        arriving = -1;
        discarding = 1'b0;
        live = 1'b0;
        open = 1'b0;
        next = '0;
      end

      ready = in.rst_n;
      next.missed = expected[c+1].missed;
      expected[c+1] = next;
    end
  endtask

  // Check one cycle of outputs, the counts in the order matched, missed, discarded, dropped
  // and framing
  task automatic check_cycle(input int c);
    expect_t want;
    want = expected[c];
    checked++;
    if (tready !== want.ready) begin
      errors++;
      $error("oph_tb_pair: cycle %0d TREADY %b, expected %b", c, tready, want.ready);
    end
    if (entries !== want.entries) begin
      errors++;
      $error("oph_tb_pair: cycle %0d ENTRIES %0d, expected %0d", c, entries, want.entries);
    end
    if ({count_matched, count_missed, count_discarded, count_dropped, count_framing} !==
        {want.matched, want.missed, want.discarded, want.dropped, want.framing}
        || count_expired !== want.expired) begin
      errors++;
      $error("oph_tb_pair: cycle %0d counts %b%b%b%b%b expired %0d, expected %b%b%b%b%b %0d", c,
             count_matched, count_missed, count_discarded, count_dropped, count_framing,
             count_expired, want.matched, want.missed, want.discarded, want.dropped, want.framing,
             want.expired);
    end
    if (stage_we !== want.stage_we) begin
      errors++;
      $error("oph_tb_pair: cycle %0d staging write %b, expected %b", c, stage_we, want.stage_we);
    end
    if (want.features_known && (stage_beat !== want.stage_beat
                                || stage_features !== want.features)) begin
      errors++;
      $error("oph_tb_pair: cycle %0d staging beat %0d word %h, expected beat %0d word %h", c,
             stage_beat, stage_features, want.stage_beat, want.features);
    end
    if (want.found_known && matched !== want.found) begin
      errors++;
      $error("oph_tb_pair: cycle %0d MATCHED %b, expected %b", c, matched, want.found);
    end
  endtask

  // Run the stimulus through the unit and compare every cycle
  task automatic run_unit();
    build();
    run_model();
    $display("oph_tb_pair: %s, %0d cycles, %0d records, %0d events", test_name, cycles,
             records.size(), events.size());
    drive = stim[0];
    for (int c = 0; c < cycles; c++) begin
      drive = stim[c];
      @(negedge clk);
      if (c > 0) begin
        check_cycle(c);
      end
      @(posedge clk);
      #1;
      if (c % 5000 == 4999) begin
        $display("oph_tb_pair: cycle %0d, %0d errors", c + 1, errors);
      end
    end
  endtask

  // Settings written once the reset is over
  task automatic setup(input int tol_x, input int tol_y, input int age);
    write_reg(RESET_CYCLES + 1, FIELD_ENABLE, 1);
    write_reg(RESET_CYCLES + 1, FIELD_TOL_X, tol_x);
    write_reg(RESET_CYCLES + 1, FIELD_TOL_Y, tol_y);
    write_reg(RESET_CYCLES + 1, FIELD_AGE, age);
    write_reg(RESET_CYCLES + 1, FIELD_BEAT, pick(0, CH2_LAST_BEAT_INDEX));
    stream_next = RESET_CYCLES + 2;
  endtask

  // Require a scenario tally to reach a count
  task automatic require(input string name, input int value, input int least);
    $display("oph_tb_pair: %s %0d", name, value);
    if (value < least) begin
      errors++;
      $error("oph_tb_pair: %s reached %0d, the test needs %0d", name, value, least);
    end
  endtask

  // Check the model's match outcome of every event that states its intent
  task automatic check_intent();
    foreach (events[i]) begin
      if (events[i].intended >= 0 && event_found[i] != events[i].intended) begin
        errors++;
        $error("oph_tb_pair: event %0d at %0d found %0d, the test intends %0d", i, events[i].first,
               event_found[i], events[i].intended);
      end
    end
  endtask

  // Oldest of several candidates, also where an older record sits in a higher entry
  task automatic test_oldest();
    int at;
    int center;
    setup(1000, 1000, 300);
    center = 5000;
    for (int i = 0; i < 5; i++) begin
      put_record(10 + 2 * i, center + 100 * i, center - 50 * i);
    end
    put_record(22, center + 5000, center);
    add_event(30, 37, OUTCOME_ACCEPTED, center, center, 1);
    add_event(40, 47, OUTCOME_ACCEPTED, center, center, 1);
    add_event(50, 50, OUTCOME_REJECTED, center, center, 1);
    put_record(60, center + 10, center + 10);
    put_record(62, center - 10, center - 10);
    add_event(70, 77, OUTCOME_ACCEPTED, center, center, 1);
    add_event(80, 87, OUTCOME_ACCEPTED, center, center, 1);
    add_event(90, 97, OUTCOME_ACCEPTED, center, center, 1);
    add_event(100, 107, OUTCOME_ACCEPTED, center, center, 1);
    add_event(110, 117, OUTCOME_ACCEPTED, center, center, 0);

    // Rounds of records in random order of entry, several in_window each window
    at = 130;
    for (int round = 0; round < 60; round++) begin
      int x;
      int y;
      x = pick(2000, AXIS_TOP - 2000);
      y = pick(2000, AXIS_TOP - 2000);
      stream_next = at;
      for (int i = 0; i < pick(3, 8); i++) begin
        put_record(stream_next + pick(0, 3), scatter(x, 1000), scatter(y, 1000), pick(0, 2));
      end
      at = stream_next + pick(0, 4);
      for (int e = 0; e < pick(1, 4); e++) begin
        add_event(at, at + pick(7, 12), chance(80) ? OUTCOME_ACCEPTED : OUTCOME_REJECTED, x, y);
        at = events[events.size()-1].decide + pick(1, 6);
        at = (at < events[events.size()-1].first + 8) ? events[events.size()-1].first + 8 : at;
      end
      at = at + pick(0, 20);
    end
    cycles = at + 200;
    run_unit();
    check_intent();
    require("compares with three or more candidates", tally_multi_candidates, 40);
  endtask

  // Every window edge: a distance equal to the tolerance and one past it, on both sides of
  // both axes, at 0, at 2^24 - 1 and between, with bounds below 0 and above the top
  task automatic test_window();
    int at;
    int tolerances[6] = '{0, 1, 7, 1000, 'h7FFFFF, AXIS_TOP};
    int centers[5] = '{0, 3, 5000, AXIS_TOP - 3, AXIS_TOP};
    setup(0, 0, 20);
    at = 20;
    foreach (tolerances[t]) begin
      for (int axis = 0; axis < 2; axis++) begin
        foreach (centers[p]) begin
          for (int side = -1; side <= 1; side += 2) begin
            for (int past = 0; past < 2; past++) begin
              int offset;
              int position;
              int rx;
              int ry;
              int other;
              offset   = tolerances[t] + past;
              position = centers[p] + side * offset;
              if (position < 0 || position > AXIS_TOP) begin
                // Place the record at the far end instead, a wrap distance inside the tolerance
                position = (side < 0) ? AXIS_TOP : 0;
              end
              other = pick(0, AXIS_TOP);
              rx = (axis == 0) ? position : other;
              ry = (axis == 0) ? other : position;
              write_reg(at - 4, axis == 0 ? FIELD_TOL_X : FIELD_TOL_Y, tolerances[t]);
              write_reg(at - 4, axis == 0 ? FIELD_TOL_Y : FIELD_TOL_X, 0);
              stream_next = at;
              put_record(at, rx, ry);
              add_event(at + 4, at + 11, OUTCOME_ACCEPTED, axis == 0 ? centers[p] : other,
                        axis == 0 ? other : centers[p], int'(distance(position, centers[p]
                        ) <= tolerances[t]));
              at = at + 40;
            end
          end
        end
      end
    end
    cycles = at + 100;
    run_unit();
    check_intent();
    require("missed events", tally_missed, 60);
  endtask

  // Records whose last beat comes from F - 3 to F + 3
  task automatic test_last_beat();
    int at;
    setup(50, 50, 'hFFFF);
    at = 20;
    for (int round = 0; round < 12; round++) begin
      for (int lead = -3; lead <= 3; lead++) begin
        int gap;
        int x;
        gap = round % 4;
        x = pick(100, AXIS_TOP - 100);
        stream_next = at + lead - 1 - gap;
        put_record(at + lead - 1 - gap, x, x, gap);
        add_event(at, at + pick(7, 9), OUTCOME_ACCEPTED, x + 3, x - 3, int'(lead <= 1));
        at = at + 40;
      end
    end
    cycles = at + 100;
    run_unit();
    check_intent();
    require("candidates whose last beat is in F or F + 1", tally_late_candidates, 24);
  endtask

  // Expiry from F - 2 to F + 5 around a match, with AGE written in the held cycles, and a
  // full buffer whose freed entry takes a record in the cycle after the expiry
  task automatic test_expiry();
    int at;
    int age;
    int oldest_last;
    age = 30;
    setup(20, 20, age);
    at = 60;
    for (int round = 0; round < 4; round++) begin
      for (int due = -2; due <= 5; due++) begin
        int last;
        int x;
        bit in_window;
        in_window = (round % 2 == 0);
        x = pick(1000, AXIS_TOP - 1000);
        // Due in cycle last + 1 + AGE, which is F + due
        last = at + due - 1 - age;
        stream_next = last - 1;
        put_record(last - 1, in_window ? x : x + 500, x);
        if (round >= 2 && due >= 1 && due <= 3) begin
          write_reg(at + 2, FIELD_AGE, age + 40);
          write_reg(at + 6, FIELD_AGE, age);
        end
        add_event(at, at + 7, OUTCOME_ACCEPTED, x, x, int'(in_window && due >= 1));
        at = at + 80;
      end
    end

    // Fill the buffer and let its oldest record fall due in F + 2 and expire in F + 4, when a
    // first beat is dropped, so that the next first beat takes the freed entry
    write_reg(at, FIELD_AGE, 'hFFFF);
    stream_next = at + 10;
    put_record(stream_next + 1, 100, 100);
    oldest_last = stream_next - 1;
    for (int i = 1; i < ENTRIES; i++) begin
      put_record(stream_next + 1, 100 + 200 * i, 100);
    end
    at = stream_next + 20;
    write_reg(at - 2, FIELD_AGE, at + 1 - oldest_last);
    add_event(at, at + 7, OUTCOME_ACCEPTED, 50000, 50000, 0);
    stream_next = at + 4;
    put_record(at + 4, 7000, 7000, 0, 1);
    put_record(at + 5, 7100, 7100);
    write_reg(at + 5, FIELD_AGE, 'hFFFF);
    put_record(at + 8, 7200, 7200, 0, 1);
    at = at + 40;
    write_reg(at, FIELD_ENABLE, 0);
    write_reg(at + 2, FIELD_ENABLE, 1);
    cycles = at + 100;
    run_unit();
    check_intent();
    require("records expired in F + 4 after falling due", tally_pending_expired, 5);
    require("records falling due in the compare cycle", tally_due_at_compare, 2);
    require("first beats dropped with every entry held", tally_full_drops, 2);
    require("records placed in the cycle after a drop for a full buffer", tally_placed_after_full,
            1);
  endtask

  // ENABLE cleared in every cycle of an arriving record and of a match
  task automatic test_enable();
    int at;
    setup(30, 30, 'hFFFF);
    at = 20;
    for (int gap = 0; gap < 3; gap++) begin
      for (int offset = -1; offset <= gap + 2; offset++) begin
        for (int length = 1; length <= 2; length++) begin
          stream_next = at;
          put_record(at, 500, 500, gap);
          write_reg(at + offset, FIELD_ENABLE, 0);
          write_reg(at + offset + length, FIELD_ENABLE, 1);
          at = at + 20;
        end
      end
    end
    for (int offset = -1; offset <= 12; offset++) begin
      for (int variant = 0; variant < 3; variant++) begin
        int x;
        int decide;
        x = pick(1000, AXIS_TOP - 1000);
        stream_next = at - 12;
        put_record(at - 12, x, x);
        put_record(at - 9, x + 5, x + 5);
        put_record(at - 6, x + 500, x);
        decide = (variant == 2) ? at + 2 : at + 7 + variant;
        write_reg(at + offset, FIELD_ENABLE, 0);
        write_reg(at + offset + 1, FIELD_ENABLE, 1);
        add_event(at, decide, variant == 2 ? OUTCOME_FRAMING : OUTCOME_ACCEPTED, x, x);
        at = at + 40;
      end
    end
    cycles = at + 100;
    run_unit();
    require("arriving records dropped by ENABLE", tally_arrival_drops, 12);
    require("matches with ENABLE cleared from F + 1 to F + 7", tally_match_enable_clear, 20);
  endtask

  // A full buffer: drops, frees and a record into the freed entry one cycle after an end
  task automatic test_full();
    int at;
    setup(0, 0, 'hFFFF);
    stream_next = 20;
    for (int i = 0; i < ENTRIES + 4; i++) begin
      put_record(stream_next + pick(0, 1), 1000 + 10 * i, 2000 + 10 * i, pick(0, 1));
    end
    put_record(stream_next, 9, 9, 0, 1);
    at = stream_next + 10;
    for (int i = 0; i < 8; i++) begin
      // Record i ends in D + 1, and first beats arrive in D + 1 and D + 2
      add_event(at, at + 7, OUTCOME_ACCEPTED, 1000 + 10 * i, 2000 + 10 * i, 1);
      stream_next = at + 8;
      put_record(at + 8, 3, 3, 0, 1);
      put_record(at + 9, 4000 + i, 4000 + i);
      at = at + 20;
    end
    write_reg(at, FIELD_ENABLE, 0);
    write_reg(at + 1, FIELD_ENABLE, 1);
    cycles = at + 60;
    run_unit();
    check_intent();
    require("first beats dropped with every entry held", tally_full_drops, 12);
    require("records placed in the cycle after a drop for a full buffer", tally_placed_after_full,
            8);
  endtask

  // Framing errors: TLAST on the first beat, none on the second, with gaps, when full and
  // while ENABLE is 0
  task automatic test_framing();
    int at;
    setup(100, 100, 200);
    stream_next = 20;
    for (int round = 0; round < 40; round++) begin
      int beats;
      beats = (round % 3 == 0) ? 1 : pick(3, 5);
      put_record(stream_next + pick(0, 2), 5000, 5000, pick(0, 2), beats, pick(0, 2));
      put_record(stream_next + pick(0, 2), 5000, 5000, pick(0, 2));
    end
    at = stream_next + 5;
    write_reg(at, FIELD_ENABLE, 0);
    stream_next = at;
    put_record(at, 1, 1, 0, 1);
    put_record(at + 1, 1, 1, 0, 3);
    write_reg(at + 6, FIELD_ENABLE, 1);
    write_reg(at + 6, FIELD_AGE, 'hFFFF);
    stream_next = at + 8;
    for (int i = 0; i < ENTRIES; i++) begin
      put_record(stream_next, 10 + i, 10, 0);
    end
    put_record(stream_next, 2, 2, 0, 1);
    put_record(stream_next, 2, 2, 0, 3);
    add_event(stream_next + 4, stream_next + 11, OUTCOME_ACCEPTED, 5000, 5000);
    cycles = stream_next + 60;
    run_unit();
    require("records with TLAST on the first beat", tally_framing_first, 13);
    require("records without TLAST on the second beat", tally_framing_second, 20);
    require("first beats dropped with every entry held", tally_full_drops, 2);
  endtask

  // Outcomes before and after the select, rejected and framing events, missed events, and an
  // event next to the window of a framing-error event
  task automatic test_outcomes();
    int at;
    setup(4, 4, 'hFFFF);
    at = 20;
    for (int lag = 0; lag <= 9; lag++) begin
      for (int kind = 0; kind < 3; kind++) begin
        outcome_e outcome;
        outcome = (kind == 0) ? OUTCOME_ACCEPTED : (kind == 1) ? OUTCOME_REJECTED : OUTCOME_FRAMING;
        if (outcome == OUTCOME_ACCEPTED && lag < BEATS_PER_EVENT - 1) begin
          continue;
        end
        stream_next = at - 8;
        put_record(at - 8, 100, 100);
        add_event(at, at + lag, outcome, 100 + (lag % 5), 100, 1);
        at = at + 30;
      end
    end
    for (int i = 0; i < 6; i++) begin
      add_event(at, at + 7 + i, OUTCOME_ACCEPTED, 9000, 9000, 0);
      at = at + 30;
    end
    stream_next = at - 10;
    put_record(at - 10, 100, 100);
    put_record(at - 8, 103, 100);
    add_event(at, at + 3, OUTCOME_FRAMING, 100, 100, 1);
    add_event(at + 8, at + 15, OUTCOME_ACCEPTED, 103, 100, 1);
    at = at + 40;
    cycles = at + 60;
    run_unit();
    check_intent();
    require("outcomes before the select", tally_outcome_before_select, 6);
    require("missed events", tally_missed, 6);
  endtask

  // Random records, events, register writes and resets
  task automatic test_random();
    int at;
    int next_event;
    int center_x;
    int center_y;
    setup(pick(1500, 3000), pick(1500, 3000), pick(100, 400));
    center_x = pick(0, AXIS_TOP);
    center_y = pick(0, AXIS_TOP);
    at = 20;
    next_event = 40;
    stream_next = 20;
    while (at < MAX_CYCLES - 2000) begin
      int roll;
      roll = pick(0, 99);
      if (roll < 3 && events.size() > 0 && at > events[events.size()-1].decide + 10) begin
        int length;
        length = pick(1, 3);
        add_reset(at, length);
        write_reg(at + length + 1, FIELD_ENABLE, int'(chance(90)));
        write_reg(at + length + 1, FIELD_TOL_X, pick(0, 3000));
        write_reg(at + length + 1, FIELD_TOL_Y, pick(0, 3000));
        write_reg(at + length + 1, FIELD_AGE, pick(5, 400));
        stream_next = at + length + 2;
        at = at + length + 4;
        next_event = at + 2;
      end else if (roll < 12) begin
        write_reg(at, field_e'(pick(0, 4)), chance(50) ? pick(0, 3000) : pick(0, 400));
        if (chance(50)) begin
          write_reg(at + pick(1, 20), FIELD_ENABLE, 1);
        end
      end
      if (stream_next <= at + 3 && chance(70)) begin
        int beats;
        int start;
        int gap;
        beats = chance(90) ? 2 : pick(1, 4);
        start = (stream_next > at) ? stream_next : at + pick(0, 3);
        gap   = chance(70) ? 0 : pick(1, 5);
        put_record(start, scatter(center_x, 3000), scatter(center_y, 3000), gap, beats, pick(0, 2));
      end
      if (at >= next_event) begin
        int decide;
        outcome_e outcome;
        outcome = chance(75) ? OUTCOME_ACCEPTED : chance(50) ? OUTCOME_REJECTED : OUTCOME_FRAMING;
        decide  = (outcome == OUTCOME_ACCEPTED) ? at + pick(7, 15) : at + pick(0, 12);
        add_event(at, decide, outcome, scatter(center_x, 3000), scatter(center_y, 3000));
        next_event = decide + pick(1, 12);
        if (next_event < at + EVENT_SLOT_CYCLES) begin
          next_event = at + EVENT_SLOT_CYCLES;
        end
        if (chance(2)) begin
          center_x = pick(0, AXIS_TOP);
          center_y = pick(0, AXIS_TOP);
        end
      end
      at = at + pick(1, 4);
      if (stream_next > at + 20) begin
        at = stream_next - 20;
      end
    end
    cycles = at + 100;
    run_unit();
    require("compares with three or more candidates", tally_multi_candidates, 5);
  endtask

  // Proof wrapper under random stimulus, its assertions checked in every cycle
  task automatic test_formal();
    int outcome;
    formal_rst_n = 1'b0;
    for (int c = 0; c < FORMAL_CYCLES; c++) begin
      @(posedge clk);
      #1;
      formal_rst_n = (c >= RESET_CYCLES);
      if (c % 7000 == 6999) begin
        formal_rst_n = 1'b0;
      end
      formal_valid = chance(60);
      formal_last  = chance(70);
      for (int w = 0; w < AXIS_DATA_W / 32; w++) begin
        formal_data[32*w+:32] = $urandom;
      end
      formal_user = FEAT_USER_W'({$urandom, $urandom});
      formal_user[USER_COORD_LSB+:COORD_W] = {CH2_AXIS_W'(pick(0, 40)), CH2_AXIS_W'(pick(0, 40))};
      if (chance(5)) begin
        formal_enable = chance(85);
      end
      formal_beat  = BEAT_W'(pick(0, CH2_LAST_BEAT_INDEX));
      formal_tol_x = ch2_tolerance_t'(pick(0, 20));
      formal_tol_y = ch2_tolerance_t'(pick(0, 20));
      if (chance(5)) begin
        formal_age = ch2_age_t'(pick(0, 60));
      end
      formal_engine = 1'($urandom_range(1));
      formal_coord = {CH2_AXIS_W'(pick(0, 40)), CH2_AXIS_W'(pick(0, 40))};
      formal_start = formal_start_allowed && chance(30);
      outcome = $urandom_range(9);
      formal_accepted = (outcome == 0) && formal_accept_allowed && !formal_start;
      formal_rejected = (outcome == 1);
      formal_framing = (outcome == 2);
      if (c % 5000 == 4999) begin
        $display("oph_tb_pair: formal wrapper cycle %0d", c + 1);
      end
    end
    formal_rst_n = 1'b0;
  endtask

  // Test selection
  initial begin
    errors = 0;
    checked = 0;
    cycles = 0;
    stream_next = 0;
    drive = '0;
    drive.rst_n = 1'b0;
    formal_rst_n = 1'b0;
    formal_valid = 1'b0;
    formal_data = '0;
    formal_user = '0;
    formal_last = 1'b0;
    formal_enable = 1'b1;
    formal_beat = '0;
    formal_tol_x = '0;
    formal_tol_y = '0;
    formal_age = ch2_age_t'(20);
    formal_start = 1'b0;
    formal_engine = 1'b0;
    formal_coord = '0;
    formal_accepted = 1'b0;
    formal_rejected = 1'b0;
    formal_framing = 1'b0;
    for (int c = 0; c < MAX_CYCLES; c++) begin
      stim[c] = '0;
      expected[c] = '0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "pair_unit_random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int i = 0; i < 4096; i++) begin
      event_selected.push_back(-1);
      event_found.push_back(-1);
    end
    $display("oph_tb_pair: test %s, seed %0d, %0d lanes in the build", test_name, seed, NUM_LANES);

    case (test_name)
      "pair_unit_oldest": test_oldest();
      "pair_unit_window": test_window();
      "pair_unit_last_beat": test_last_beat();
      "pair_unit_expiry": test_expiry();
      "pair_unit_enable": test_enable();
      "pair_unit_full": test_full();
      "pair_unit_framing": test_framing();
      "pair_unit_outcomes": test_outcomes();
      "pair_unit_random": test_random();
      "formal_pair": test_formal();
      default: begin
        errors++;
        $error("oph_tb_pair: unknown test %s", test_name);
      end
    endcase

    repeat (4) @(posedge clk);
    $display("oph_tb_pair: %0d cycles checked, %0d errors", checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
