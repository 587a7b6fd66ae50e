// Top-level scoreboard

module oph_tb_scoreboard
  import oph_pkg::*;
  import oph_tb_top_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  longint                     i_cycle,
  input  logic                       i_feat_tvalid,
  input  logic                       i_feat_tready,
  input  logic     [FEAT_USER_W-1:0] i_feat_tuser,
  input  logic                       i_feat_tlast,
  input  int                         i_event_index,
  input  int                         i_event_outcome,
  output logic                       o_accept_valid,
  output longint                     o_accept_cycle,
  output logic                       o_accept_maybe,
  output int                         o_accept_tag,
  input  logic                       i_match_valid,
  input  int                         i_match_tag,
  input  int                         i_match_latency,
  input  trigger_t                   i_match_trig,
  input  logic                       i_drop_valid,
  input  int                         i_drop_tag,
  input  logic                       i_rec_tvalid,
  input  logic                       i_rec_tready,
  input  logic     [AXIS_DATA_W-1:0] i_rec_tdata,
  input  logic                       i_rec_tlast
);

  localparam int KIND_ACCEPT = 0;
  localparam int KIND_FRAMING = 1;
  localparam int MAX_REPORTS = 20;

  // Expected decisions, variant-major
  expected_t expected[];
  int num_events = 0;
  int num_variants = 0;

  // Framing state at the port
  bit in_event = 0;
  bit have_previous = 0;
  longint previous_first = 0;
  longint event_first = 0;
  int event_beats = 0;
  bit event_decided = 0;
  int event_index = 0;
  int event_static = OUTCOME_DYNAMIC;
  region_t event_region;
  coord_t event_coord;

  // Events waiting for their outcome decision
  typedef struct {
    int kind;
    int index;
    int static_outcome;
    longint first;
    longint last;
    longint decide_at;
    region_t region;
    coord_t coord;
  } pending_t;
  pending_t pending[$];

  // Ingest closures, closed from begin until a reopen between end_low and end_high
  longint closure_begin[$];
  longint closure_end_low[$];
  longint closure_end_high[$];
  int closure_kind[$];

  // Variant timeline, by eighth-beat cycle or by sequence number, in the order registered
  longint variant_cycle[$];
  int variant_value[$];
  int variant_kind[$];

  // Accepted events in flight
  typedef struct {
    int index;
    int variant;
    bit maybe;
    longint eighth;
    region_t region;
    coord_t coord;
  } accepted_t;
  accepted_t in_flight[int];
  int next_tag = 0;

  // Decision register write during traffic
  longint switch_cycle = -1;
  int switch_old = 0;
  int switch_new = 0;
  int switch_window = 0;

  // Error flags expected by event index: uncorrectable, corrected, and corrected or not
  bit parity_expected[int];
  bit corrected_expected[int];
  bit corrected_maybe[int];
  bit errors_planted = 0;

  // Error flags of the model's error plan, variant-major, and the sequence number it assumed
  bit have_model_flags = 0;
  int model_reports = 0;
  byte model_flags[];
  longint model_seq[];

  // Flags the generator worked out itself, compared with the model's
  int generator_flags[int];

  // Flags of every record that left, by sequence number
  bit record_corrected[longint];
  bit record_uncorrectable[longint];

  // Decisions waiting for their record
  logged_t decision_log[$];
  logic [AXIS_DATA_W-1:0] record_beat[RECORD_BEATS];
  int record_count = 0;

  // Results
  int outcome_by_index[int];
  longint first_cycle_by_index[int];
  longint seq_by_index[int];
  int variant_by_index[int];
  longint seq_next = 0;
  longint total_accepted = 0;
  longint total_overrun = 0;
  longint total_rejected = 0;
  longint total_framing = 0;
  longint total_ambiguous = 0;
  longint total_parity = 0;
  longint total_corrected = 0;
  longint total_corrected_maybe = 0;
  longint records = 0;
  longint drops = 0;
  longint matched_per_variant[int];
  longint accepted_per_bank[NUM_BANKS];
  longint last_trigger_per_bank[NUM_BANKS];
  int bank_by_index[int];
  int errors = 0;
  int reports = 0;
  bit verbose = 0;

  // Engines alternate by sequence number unless the model gives each event its engine
  bit engines_alternate = 1;

  // Outcomes of the generator's static events come from the model's ingest, which knows the
  // fence state; the scoreboard then checks only that they agree with the release-1 rules
  bit model_outcomes = 0;

  initial begin
    o_accept_valid = 1'b0;
    o_accept_cycle = 0;
    o_accept_maybe = 1'b0;
    o_accept_tag   = 0;
    variant_cycle.push_back(-1);
    variant_value.push_back(0);
    variant_kind.push_back(SWITCH_BY_CYCLE);
    for (int b = 0; b < NUM_BANKS; b++) begin
      accepted_per_bank[b] = 0;
      last_trigger_per_bank[b] = -1;
    end
    closure_begin.push_back(-1);
    closure_end_low.push_back(CYCLE_NEVER);
    closure_end_high.push_back(CYCLE_NEVER);
    closure_kind.push_back(CLOSURE_MODEL);
  end

  function automatic void fail(input string message);
    errors++;
    if (reports < MAX_REPORTS) $error("scoreboard: %s", message);
    else if (reports == MAX_REPORTS) $error("scoreboard: further mismatches not shown");
    reports++;
  endfunction

  // Expected decisions from gen.py
  task automatic load_expected(input string directory, input int variants, input int events);
    string path;
    num_events = events;
    num_variants = variants;
    expected = new[variants * events];
    for (int v = 0; v < variants; v++) begin
      path = $sformatf("%s/expect_%0d.txt", directory, v);
      load_expected_file(path, v);
    end
    $display("scoreboard: %0d expected decisions of %0d variants from %s", events, variants,
             directory);
    load_model_flags(directory);
  endtask

  // One variant's lines: class, score, code, pass, bank, the eight scores, then LIMITED and
  // MATCHED, which lines without them take as 0
  task automatic load_expected_file(input string path, input int variant);
    int file;
    int count;
    string line;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "scoreboard: cannot open %s", path);
    for (int i = 0; i < num_events; i++) begin
      expected_t entry;
      line = "";
      if ($fgets(line, file) == 0) $fatal(1, "scoreboard: %s ends at line %0d", path, i + 1);
      entry.limited = 0;
      entry.matched = 0;
      count = $sscanf(line, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", entry.class_index,
                      entry.score, entry.code, entry.pass, entry.bank, entry.scores[0],
                      entry.scores[1], entry.scores[2], entry.scores[3], entry.scores[4],
                      entry.scores[5], entry.scores[6], entry.scores[7], entry.limited,
                      entry.matched);
      if (count != 5 + NUM_CLASSES && count != 7 + NUM_CLASSES) begin
        $fatal(1, "scoreboard: %s line %0d has %0d fields", path, i + 1, count);
      end
      expected[variant*num_events+i] = entry;
    end
    $fclose(file);
  endtask

  // Per event of each variant: sequence number, engine, UE, CE and the report counts
  task automatic load_model_flags(input string directory);
    int file;
    string path;
    model_flags = new[num_variants * num_events];
    model_seq = new[num_variants * num_events];
    for (int v = 0; v < num_variants; v++) begin
      path = $sformatf("%s/ecc_%0d.txt", directory, v);
      file = $fopen(path, "r");
      if (file == 0) begin
        if (have_model_flags) $fatal(1, "scoreboard: %s is missing", path);
        continue;
      end
      have_model_flags = 1;
      for (int i = 0; i < num_events; i++) begin
        longint seq;
        int engine;
        int ue;
        int ce;
        int ue_reports;
        int ce_reports;
        if ($fscanf(file, "%d %d %d %d %d %d", seq, engine, ue, ce, ue_reports, ce_reports) != 6)
        begin
          $fatal(1, "scoreboard: %s line %0d is short", path, i + 1);
        end
        if (engines_alternate && seq >= 0 && engine != int'(seq % 2)) begin
          $fatal(1, "scoreboard: %s line %0d gives engine %0d to seq %0d", path, i + 1, engine, seq);
        end
        model_reports += ue_reports + ce_reports;
        model_seq[v*num_events+i] = seq;
        model_flags[v*num_events+i] = byte'((ue != 0 ? FLAG_UNCORRECTABLE : 0)
                                            | (ce != 0 ? FLAG_CORRECTED : 0));
        if (ue != 0 || ce != 0) errors_planted = 1;
      end
      $fclose(file);
    end
    if (have_model_flags) begin
      $display("scoreboard: error flags from the model's error plan, %0d walk reports in all variants",
               model_reports);
    end
  endtask

  // Closure and variant notes from the tests
  function automatic void closure_open(input int kind, input longint cycle);
    for (int i = 0; i < closure_kind.size(); i++) begin
      if (closure_kind[i] == kind && closure_end_low[i] == CYCLE_NEVER) return;
    end
    closure_begin.push_back(cycle);
    closure_end_low.push_back(CYCLE_NEVER);
    closure_end_high.push_back(CYCLE_NEVER);
    closure_kind.push_back(kind);
  endfunction

  function automatic void closure_close(input int kind, input longint low, input longint high);
    for (int i = 0; i < closure_kind.size(); i++) begin
      if (closure_kind[i] == kind && closure_end_low[i] == CYCLE_NEVER) begin
        closure_end_low[i]  = low;
        closure_end_high[i] = high;
      end
    end
  endfunction

  function automatic void note_load_start(input longint bvalid_cycle);
    closure_open(CLOSURE_MODEL, bvalid_cycle);
  endfunction

  function automatic void note_load_end(input longint irq_cycle);
    closure_close(CLOSURE_MODEL, irq_cycle - REOPEN_BEFORE, irq_cycle + REOPEN_AFTER);
  endfunction

  function automatic void note_hold(input bit hold, input longint bvalid_cycle);
    if (hold) closure_open(CLOSURE_HOLD, bvalid_cycle);
    else closure_close(CLOSURE_HOLD, bvalid_cycle, bvalid_cycle);
  endfunction

  function automatic void set_variant(input int variant, input longint cycle);
    variant_cycle.push_back(cycle);
    variant_value.push_back(variant);
    variant_kind.push_back(SWITCH_BY_CYCLE);
  endfunction

  // Events with sequence number seq and later use the variant. The sequence numbers of one
  // test are taken not to wrap.
  function automatic void set_variant_seq(input int variant, input longint seq);
    variant_cycle.push_back(seq);
    variant_value.push_back(variant);
    variant_kind.push_back(SWITCH_BY_SEQ);
  endfunction

  function automatic void config_switch(input longint bvalid_cycle, input int old_variant,
                                        input int new_variant);
    switch_cycle = bvalid_cycle;
    switch_old   = old_variant;
    switch_new   = new_variant;
  endfunction

  function automatic void expect_parity(input int index);
    parity_expected[index] = 1;
    errors_planted = 1;
  endfunction

  function automatic void expect_corrected(input int index);
    corrected_expected[index] = 1;
    corrected_maybe.delete(index);
    errors_planted = 1;
  endfunction

  // The event may read a word before or after its error was planted
  function automatic void maybe_corrected(input int index);
    if (!corrected_expected.exists(index)) corrected_maybe[index] = 1;
    errors_planted = 1;
  endfunction

  function automatic void clear_expected_errors(input int index);
    parity_expected.delete(index);
    corrected_expected.delete(index);
    corrected_maybe.delete(index);
  endfunction

  // Flags of the record with a sequence number: -1 when no record left
  function automatic int record_flags(input longint seq);
    if (!record_corrected.exists(seq)) return -1;
    return (record_corrected[seq] ? FLAG_CORRECTED : 0)
        | (record_uncorrectable[seq] ? FLAG_UNCORRECTABLE : 0);
  endfunction

  // Variant of an event by its eighth beat and its sequence number; seq -1 skips the entries
  // by sequence number
  function automatic int variant_for(input longint cycle, input longint seq);
    int value;
    value = variant_value[0];
    for (int i = 0; i < variant_cycle.size(); i++) begin
      if (variant_kind[i] == SWITCH_BY_CYCLE ? variant_cycle[i] <= cycle
          : seq >= 0 && seq >= variant_cycle[i]) begin
        value = variant_value[i];
      end
    end
    return value;
  endfunction

  function automatic int variant_at(input longint cycle);
    return variant_for(cycle, -1);
  endfunction

  // 0 open, 1 closed, 2 either
  function automatic int closure_state(input longint first, input longint last);
    int state;
    state = 0;
    for (int i = 0; i < closure_begin.size(); i++) begin
      if (last < closure_begin[i]) continue;
      if (first < closure_end_low[i]) return 1;
      if (first < closure_end_high[i]) state = 2;
    end
    return state;
  endfunction

  function automatic bit idle();
    return !in_event && pending.size() == 0 && in_flight.num() == 0;
  endfunction

  function automatic int outcome_of(input int index);
    return outcome_by_index.exists(index) ? outcome_by_index[index] : -1;
  endfunction

  function automatic longint seq_of(input int index);
    return seq_by_index.exists(index) ? seq_by_index[index] : -1;
  endfunction

  function automatic longint first_cycle_of(input int index);
    return first_cycle_by_index.exists(index) ? first_cycle_by_index[index] : -1;
  endfunction

  function automatic longint accepted_with(input int variant);
    return matched_per_variant.exists(variant) ? matched_per_variant[variant] : 0;
  endfunction

  function automatic int bank_of(input int index);
    return bank_by_index.exists(index) ? bank_by_index[index] : -1;
  endfunction

  function automatic longint accepted_in_bank(input int bank);
    return accepted_per_bank[bank];
  endfunction

  function automatic longint last_trigger_in_bank(input int bank);
    return last_trigger_per_bank[bank];
  endfunction

  // Start the totals again after the counters were cleared with no traffic
  function automatic void zero_totals();
    total_accepted = 0;
    total_overrun = 0;
    total_rejected = 0;
    total_framing = 0;
    total_ambiguous = 0;
    total_parity = 0;
    total_corrected = 0;
    total_corrected_maybe = 0;
    records = 0;
    drops = 0;
  endfunction

  // Remaining logged decisions count as dropped once the record stream has drained
  function automatic void settle_drops();
    drops += longint'(decision_log.size());
    decision_log.delete();
  endfunction

  function automatic void record_outcome(input int index, input int outcome,
                                         input int static_outcome);
    outcome_by_index[index] = outcome;
    case (outcome)
      OUTCOME_ACCEPTED: total_accepted++;
      OUTCOME_OVERRUN: total_overrun++;
      OUTCOME_REJECTED: total_rejected++;
      OUTCOME_FRAMING: total_framing++;
      default: ;
    endcase
    if (static_outcome != OUTCOME_DYNAMIC && static_outcome != outcome) begin
      fail($sformatf(
           "event %0d is %s, the stream generator expected %s",
           index,
           outcome_name(
             outcome
           ),
           outcome_name(
             static_outcome
           )
           ));
    end
  endfunction

  function automatic bit definite(input int outcome);
    return outcome == OUTCOME_ACCEPTED || outcome == OUTCOME_OVERRUN
        || outcome == OUTCOME_REJECTED || outcome == OUTCOME_FRAMING;
  endfunction

  // Decide one pending event
  task automatic decide(input pending_t entry);
    int state;
    state = closure_state(entry.first, entry.last);

    // Take the model's outcome, which must fit the event's framing
    if (model_outcomes && definite(entry.static_outcome)) begin
      if (entry.static_outcome == OUTCOME_OVERRUN
          || (entry.kind == KIND_FRAMING && entry.static_outcome == OUTCOME_ACCEPTED)
          || (entry.kind == KIND_ACCEPT && entry.static_outcome == OUTCOME_FRAMING)) begin
        fail($sformatf("event %0d framed as %s at the port, the model gives %s", entry.index,
                       entry.kind == KIND_FRAMING ? "a framing error" : "whole",
                       outcome_name(entry.static_outcome)));
      end
      state = (entry.static_outcome == OUTCOME_ACCEPTED) ? 0 : 1;
      if (entry.static_outcome == OUTCOME_FRAMING) begin
        record_outcome(entry.index, OUTCOME_FRAMING, entry.static_outcome);
        return;
      end
    end
    if (entry.kind == KIND_FRAMING) begin
      if (state == 1) record_outcome(entry.index, OUTCOME_REJECTED, entry.static_outcome);
      else if (state == 0) record_outcome(entry.index, OUTCOME_FRAMING, entry.static_outcome);
      else begin
        outcome_by_index[entry.index] = OUTCOME_MAYBE;
        total_ambiguous++;
      end
    end else if (state == 1) begin
      record_outcome(entry.index, OUTCOME_REJECTED, entry.static_outcome);
    end else begin
      accepted_t accepted;
      accepted.index = entry.index;
      accepted.variant = variant_at(entry.last);
      accepted.maybe = (state == 2);
      accepted.eighth = entry.last;
      accepted.region = entry.region;
      accepted.coord = entry.coord;
      in_flight[next_tag] = accepted;
      o_accept_valid <= 1'b1;
      o_accept_cycle <= entry.last;
      o_accept_maybe <= accepted.maybe;
      o_accept_tag   <= next_tag;
      next_tag++;
      if (state == 2) outcome_by_index[entry.index] = OUTCOME_MAYBE;
      else if (entry.static_outcome != OUTCOME_DYNAMIC
               && entry.static_outcome != OUTCOME_ACCEPTED) begin
        fail($sformatf(
             "event %0d is accepted, the stream generator expected %s",
             entry.index,
             outcome_name(
               entry.static_outcome
             )
             ));
      end
    end
  endtask

  // Model flags of an event, checked against the generator's own and against the sequence
  // number the model took for it
  function automatic int model_flags_of(input int variant, input int index, input seq_t seq);
    int flags;
    int own;
    if (!have_model_flags || index >= num_events || variant >= num_variants) return 0;
    flags = int'(model_flags[variant*num_events+index]);
    if (flags != 0 && model_seq[variant*num_events+index] != longint'(seq)) begin
      fail($sformatf("the model took event %0d as seq %0d for its errors, it has seq %0d", index,
                     model_seq[variant*num_events+index], seq));
    end
    // The fencing scripts leave the flags to the model alone
    if (!model_outcomes && (generator_flags.exists(index) || flags != 0)) begin
      own = generator_flags.exists(index) ? generator_flags[index] : 0;
      if ((own & FLAG_MAYBE_CORRECTED) == 0
          && (own & (FLAG_CORRECTED | FLAG_UNCORRECTABLE)) != flags) begin
        fail($sformatf("event %0d: the model gives flags %0d, the generator %0d", index, flags,
                       own));
      end
    end
    return flags;
  endfunction

  // Compare one trigger with the reference model
  function automatic bit decision_matches(input trigger_t trig, input expected_t want);
    return trig.class_index === class_t'(want.class_index) && trig.score === score_t'(want.score)
        && trig.code === code_t'(want.code) && trig.pass === want.pass[0]
        && trig.limited === want.limited[0];
  endfunction

  task automatic check_trigger(input int tag, input trigger_t trig, input int latency);
    accepted_t accepted;
    expected_t want;
    logged_t logged;
    bit parity;
    bit corrected;
    bit corrected_maybe_now;
    int flags;
    longint trigger_cycle;
    accepted = in_flight[tag];
    in_flight.delete(tag);
    outcome_by_index[accepted.index] = OUTCOME_ACCEPTED;
    total_accepted++;
    accepted.variant = variant_for(accepted.eighth, seq_next);

    // A decision register written while the event was in flight
    trigger_cycle = accepted.eighth + longint'(latency);
    if (switch_cycle >= 0 && accepted.variant == switch_old && trigger_cycle >= switch_cycle) begin
      if (trigger_cycle >= switch_cycle + longint'(EVENT_SLOT_CYCLES)) begin
        accepted.variant = switch_new;
      end else begin
        switch_window++;
        if (!decision_matches(trig, expected[switch_old*num_events+accepted.index])) begin
          accepted.variant = switch_new;
        end
      end
    end
    if (accepted.index >= num_events || accepted.variant >= num_variants) begin
      fail($sformatf(
           "event %0d variant %0d has no expected decision", accepted.index, accepted.variant));
      return;
    end
    want = expected[accepted.variant*num_events+accepted.index];
    flags = model_flags_of(accepted.variant, accepted.index, trig.seq);
    parity = parity_expected.exists(accepted.index) || (flags & FLAG_UNCORRECTABLE) != 0;
    corrected = corrected_expected.exists(accepted.index) || (flags & FLAG_CORRECTED) != 0;
    corrected_maybe_now = corrected_maybe.exists(accepted.index) && !corrected;
    seq_by_index[accepted.index] = longint'(trig.seq);
    variant_by_index[accepted.index] = accepted.variant;
    bank_by_index[accepted.index] = want.bank;
    accepted_per_bank[want.bank]++;
    last_trigger_per_bank[want.bank] = trigger_cycle;
    if (matched_per_variant.exists(accepted.variant)) matched_per_variant[accepted.variant]++;
    else matched_per_variant[accepted.variant] = 1;
    if (verbose) begin
      $display("scoreboard: event %0d seq %0d class %0d score %0d pass %0d", accepted.index,
               trig.seq, trig.class_index, trig.score, trig.pass);
    end
    if (trig.seq !== seq_t'(seq_next)
        || trig.coord !== accepted.coord
        || trig.region !== accepted.region
        || trig.class_index !== class_t'(want.class_index)
        || trig.score !== score_t'(want.score)
        || trig.code !== code_t'(want.code)
        || trig.pass !== want.pass[0]
        || trig.parity_error !== parity
        || trig.limited !== want.limited[0]) begin
      fail($sformatf(
           "event %0d (variant %0d) trigger at cycle %0d seq %0d coord %0h region %0d class %0d score %0d code %0d pass %0d parity %0d limited %0d, expected seq %0d coord %0h region %0d class %0d score %0d code %0d pass %0d parity %0d limited %0d",
           accepted.index,
           accepted.variant,
           trigger_cycle,
           trig.seq,
           trig.coord,
           trig.region,
           trig.class_index,
           $signed(
             trig.score
           ),
           trig.code,
           trig.pass,
           trig.parity_error,
           trig.limited,
           seq_t'(seq_next),
           accepted.coord,
           accepted.region,
           want.class_index,
           want.score,
           want.code,
           want.pass,
           parity,
           want.limited
           ));
    end
    if (trig.parity_error === 1'b1) total_parity++;
    if (corrected) total_corrected++;
    else if (corrected_maybe_now) total_corrected_maybe++;

    // Log the expected record
    logged.trigger = trig;
    logged.trigger.seq = seq_t'(seq_next);
    logged.trigger.coord = accepted.coord;
    logged.trigger.region = accepted.region;
    logged.trigger.class_index = class_t'(want.class_index);
    logged.trigger.score = score_t'(want.score);
    logged.trigger.code = code_t'(want.code);
    logged.trigger.pass = want.pass[0];
    logged.trigger.parity_error = parity;
    logged.trigger.limited = want.limited[0];
    logged.matched = want.matched[0];
    logged.scores = want.scores;
    logged.bank = want.bank;
    logged.index = accepted.index;
    logged.corrected = corrected;
    logged.corrected_maybe = corrected_maybe_now;
    decision_log.push_back(logged);
    seq_next = (seq_next + 1) & 64'hFFFF_FFFF;
  endtask

  // Compare one record with the decision log
  task automatic check_record();
    logic [AXIS_DATA_W-1:0] beat0;
    seq_t seq;
    logged_t want;
    logic [AXIS_DATA_W-1:0] expected_beat[RECORD_BEATS];
    beat0 = record_beat[0];
    seq   = beat0[31:0];
    records++;
    while (decision_log.size() > 0 && decision_log[0].trigger.seq !== seq) begin
      void'(decision_log.pop_front());
      drops++;
    end
    if (decision_log.size() == 0) begin
      fail($sformatf("record seq %0d matches no decision", seq));
      return;
    end
    want = decision_log.pop_front();
    expected_beat[0] = '0;
    expected_beat[0][31:0] = want.trigger.seq;
    expected_beat[0][79:32] = want.trigger.coord;
    expected_beat[0][81:80] = want.trigger.region;
    expected_beat[0][83] = want.matched;
    expected_beat[0][86:84] = want.trigger.class_index;
    expected_beat[0][87] = want.bank[0];
    expected_beat[0][91:88] = want.trigger.code;
    expected_beat[0][92] = want.trigger.pass;
    expected_beat[0][93] = want.trigger.parity_error;
    expected_beat[0][94] = want.corrected_maybe ? record_beat[0][94] : want.corrected;
    expected_beat[0][95] = want.trigger.limited;
    record_corrected[longint'(seq)] = record_beat[0][94];
    record_uncorrectable[longint'(seq)] = record_beat[0][93];
    expected_beat[0][127:96] = 32'(signed'(want.trigger.score));
    for (int b = 1; b < RECORD_BEATS; b++) begin
      expected_beat[b] = '0;
      for (int c = 0; c < 4; c++) begin
        expected_beat[b][32*c+:32] = 32'(want.scores[4*(b-1)+c]);
      end
    end
    for (int b = 0; b < RECORD_BEATS; b++) begin
      if (record_beat[b] !== expected_beat[b]) begin
        fail($sformatf(
             "record of event %0d (bank %0d) seq %0d ending in cycle %0d: beat %0d is %h, expected %h (corrected %0d%s)",
             want.index,
             want.bank,
             seq,
             i_cycle,
             b,
             record_beat[b],
             expected_beat[b],
             want.corrected,
             want.corrected_maybe ? " or not" : ""
             ));
      end
    end
  endtask

  always @(posedge i_clk) begin
    o_accept_valid <= 1'b0;
    if (!i_rst_n) begin
      // Reset loses everything in flight and drops the model
      in_event = 0;
      have_previous = 0;
      pending.delete();
      in_flight.delete();
      decision_log.delete();
      record_count = 0;
      seq_next = 0;
      total_accepted = 0;
      total_overrun = 0;
      total_rejected = 0;
      total_framing = 0;
      total_ambiguous = 0;
      total_parity = 0;
      total_corrected = 0;
      total_corrected_maybe = 0;
      records = 0;
      drops = 0;
      record_corrected.delete();
      record_uncorrectable.delete();
      closure_begin.delete();
      closure_end_low.delete();
      closure_end_high.delete();
      closure_kind.delete();
      closure_begin.push_back(-1);
      closure_end_low.push_back(CYCLE_NEVER);
      closure_end_high.push_back(CYCLE_NEVER);
      closure_kind.push_back(CLOSURE_MODEL);
    end else begin
      // Frame the feature stream
      if (i_feat_tvalid && i_feat_tready) begin
        if (!in_event) begin
          in_event = 1;
          event_first = i_cycle;
          event_beats = 0;
          event_decided = 0;
          event_index = i_event_index;
          event_static = i_event_outcome;
          event_region = i_feat_tuser[USER_REGION_LSB+:REGION_W];
          event_coord = i_feat_tuser[USER_COORD_LSB+:COORD_W];
          first_cycle_by_index[event_index] = i_cycle;
          if (i_event_outcome == OUTCOME_CONTINUED) begin
            fail($sformatf(
                 "event line %0d starts an event, the generator continued one", i_event_index));
          end
          if (have_previous && i_cycle - previous_first < longint'(EVENT_SLOT_CYCLES)) begin
            record_outcome(event_index, OUTCOME_OVERRUN, event_static);
            event_decided = 1;
          end else if (model_outcomes && event_static == OUTCOME_OVERRUN) begin
            // Overrun by the half-rate rule, which needs the fence state
            record_outcome(event_index, OUTCOME_OVERRUN, event_static);
            event_decided = 1;
          end
          have_previous  = 1;
          previous_first = i_cycle;
        end
        event_beats++;
        if (!event_decided && ((i_feat_tlast && event_beats < BEATS_PER_EVENT)
                               || event_beats == BEATS_PER_EVENT)) begin
          pending_t entry;
          entry.kind = (i_feat_tlast && event_beats == BEATS_PER_EVENT) ? KIND_ACCEPT
                                                                        : KIND_FRAMING;
          entry.index = event_index;
          entry.static_outcome = event_static;
          entry.first = event_first;
          entry.last = i_cycle;
          entry.decide_at = i_cycle + DECIDE_DELAY;
          entry.region = event_region;
          entry.coord = event_coord;
          pending.push_back(entry);
          event_decided = 1;
        end
        if (i_feat_tlast) in_event = 0;
      end

      // Decide events whose closure notes have arrived
      if (pending.size() > 0 && pending[0].decide_at <= i_cycle) begin
        decide(pending.pop_front());
      end

      // Triggers matched by the trigger monitor
      if (i_drop_valid) begin
        if (in_flight.exists(i_drop_tag)) begin
          accepted_t accepted;
          accepted = in_flight[i_drop_tag];
          in_flight.delete(i_drop_tag);
          if (accepted.maybe) begin
            outcome_by_index[accepted.index] = OUTCOME_REJECTED;
            total_rejected++;
          end
        end
      end
      if (i_match_valid) begin
        if (in_flight.exists(i_match_tag))
          check_trigger(i_match_tag, i_match_trig, i_match_latency);
        else fail($sformatf("trigger for unknown event tag %0d", i_match_tag));
      end

      // Records
      if (i_rec_tvalid && i_rec_tready) begin
        record_beat[record_count] = i_rec_tdata;
        record_count++;
        if (i_rec_tlast || record_count == RECORD_BEATS) begin
          if (record_count == RECORD_BEATS && i_rec_tlast) check_record();
          else fail($sformatf("record of %0d beats at cycle %0d", record_count, i_cycle));
          record_count = 0;
        end
      end
    end
  end

endmodule
