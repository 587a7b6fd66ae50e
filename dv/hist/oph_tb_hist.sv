// Histogram unit testbench

module oph_tb_hist
  import oph_pkg::*;
  import oph_csr_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_REDUCED
);

  timeunit 1ps; timeprecision 1ps;

  localparam int CLOCK_HIGH_PS = 870;
  localparam int CLOCK_LOW_PS = 869;
  localparam int NARROW_COUNT_W = 6;
  localparam int NUM_UNITS = 2;
  localparam int ALTERNATIVES = 9;
  localparam int MAX_HOLD = ALTERNATIVES - 1;
  localparam int READ_MAX = 16;
  localparam int RACE_LATE = 2000;
  localparam int UPDATE_SETTLE = 8;
  localparam int INITIAL_RESET_CYCLES = 4;
  localparam int MAX_REPORTS = 30;
  localparam int DRIVE_SKEW_PS = 1;
  localparam longint DEFAULT_MAX_CYCLES = 3_000_000;

  // Word addresses in the histogram window
  localparam int WORD_CTRL = 0;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_CLEAR = 32'h100;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always begin
    #(CLOCK_LOW_PS);
    clk = 1'b1;
    #(CLOCK_HIGH_PS);
    clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Unit ports, shared by both builds
  logic decision_valid;
  decision_t decision;
  logic [NUM_CLASSES-1:0] class_en;
  logic write_pending;
  logic write_commit;
  logic [HIST_REG_ADDR_W-1:0] write_address;
  csr_data_t write_data;
  csr_strb_t write_strobe;
  logic read_request;
  logic [HIST_REG_ADDR_W-1:0] read_address;
  logic [NUM_UNITS-1:0] write_hold;
  logic [NUM_UNITS-1:0] read_valid;
  csr_data_t read_data[NUM_UNITS];

  // The register bus commits a write in a cycle in which no unit holds it
  assign write_commit = write_pending && write_hold == '0;

  oph_hist #(
    .COUNT_W(HIST_COUNT_W)
  ) u_wide (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_decision_valid(decision_valid),
    .i_decision      (decision),
    .i_class_en      (class_en),
    .i_write_pending (write_pending),
    .i_write         (write_commit),
    .i_write_address (write_address),
    .i_write_data    (write_data),
    .i_write_strobe  (write_strobe),
    .o_write_hold    (write_hold[0]),
    .i_read          (read_request),
    .i_read_address  (read_address),
    .o_read_valid    (read_valid[0]),
    .o_read_data     (read_data[0])
  );

  oph_hist #(
    .COUNT_W(NARROW_COUNT_W)
  ) u_narrow (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_decision_valid(decision_valid),
    .i_decision      (decision),
    .i_class_en      (class_en),
    .i_write_pending (write_pending),
    .i_write         (write_commit),
    .i_write_address (write_address),
    .i_write_data    (write_data),
    .i_write_strobe  (write_strobe),
    .o_write_hold    (write_hold[1]),
    .i_read          (read_request),
    .i_read_address  (read_address),
    .o_read_valid    (read_valid[1]),
    .o_read_data     (read_data[1])
  );

  // -------------------------------------------------------------------------
  // Errors

  int errors = 0;
  int reports = 0;
  string unit_name[NUM_UNITS] = '{"wide", "narrow"};

  function automatic void fail(input string message);
    errors++;
    if (reports < MAX_REPORTS) $error("tb: %s", message);
    else if (reports == MAX_REPORTS) $error("tb: further errors not shown");
    reports++;
  endfunction

  // -------------------------------------------------------------------------
  // Steps written by gen.py

  class Step;
    byte kind;
    int anchor;
    longint offset;
    int line;

    // Event
    decision_t decision;
    logic [NUM_CLASSES-1:0] class_en;

    // Write
    int word;
    logic [31:0] data;
    logic [3:0] strobe;
    bit pivot;
    int index;

    // Exact read: one value per commit delay of the pivot write, per unit
    int pivot_write;
    longint deadline;
    int count;
    longint values[NUM_UNITS][ALTERNATIVES];

    // Race read: count before the window and the trigger cycles that add to it, per unit
    longint base[NUM_UNITS];
    longint adds[NUM_UNITS][$];

    // Read meeting the pivot write: the value before it and the value after it, per unit
    int mark;
    longint value_before[NUM_UNITS];
    longint value_after[NUM_UNITS];

    // Phase end
    longint gap;
    int reset_cycles;
  endclass

  Step phase_events[$][$];
  Step phase_writes[$][$];
  Step phase_reads[$][$];
  Step phase_end[$];
  int writes_total = 0;

  // Offsets from the write's BVALID that reads of each mark must cover
  string cover_name[int];
  longint cover_low[int];
  longint cover_high[int];

  task automatic load_steps(input string path);
    int file;
    int line;
    string kind;
    Step events_q[$];
    Step writes_q[$];
    Step reads_q[$];
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    line = 0;
    while ($fscanf(file, "%s", kind) == 1) begin
      Step step;
      int got;
      line++;
      step = new();
      step.kind = kind.getc(0);
      step.line = line;
      case (kind)
        "E": begin
          longint score;
          longint scores[NUM_CLASSES];
          int region;
          int bank;
          int winner;
          int enables;
          int ue;
          longint seq;
          longint coord;
          int pass;
          int code;
          int corrected;
          got = $fscanf(file, "%d %d %d %d %d %d", step.anchor, step.offset, region, bank, winner,
                        score);
          for (int c = 0; c < NUM_CLASSES; c++) got += $fscanf(file, "%d", scores[c]);
          got += $fscanf(file, "%d %d %d %d %d %d %d", enables, ue, seq, coord, pass, code,
                         corrected);
          if (got != 6 + NUM_CLASSES + 7) $fatal(1, "tb: step line %0d is short", line);
          step.decision = '0;
          step.decision.region = region_t'(region);
          step.decision.bank = bank_t'(bank);
          step.decision.class_index = class_t'(winner);
          step.decision.score = score_t'(score);
          for (int c = 0; c < NUM_CLASSES; c++) step.decision.scores[c] = score_t'(scores[c]);
          step.decision.uncorrectable = 1'(ue);
          step.decision.seq = seq_t'(seq);
          step.decision.coord = coord_t'(coord);
          step.decision.pass = 1'(pass);
          step.decision.code = code_t'(code);
          step.decision.corrected = 1'(corrected);
          step.class_en = NUM_CLASSES'(enables);
          events_q.push_back(step);
        end
        "W": begin
          int pivot;
          got = $fscanf(file, "%d %d %d %d %d %d", step.anchor, step.offset, step.word, step.data,
                        step.strobe, pivot);
          if (got != 6) $fatal(1, "tb: step line %0d is short", line);
          step.pivot = 1'(pivot);
          step.index = writes_total++;
          writes_q.push_back(step);
        end
        "R": begin
          got = $fscanf(file, "%d %d %d %d %d %d", step.anchor, step.offset, step.word,
                        step.pivot_write, step.deadline, step.count);
          if (got != 6 || step.count < 1 || step.count > ALTERNATIVES) begin
            $fatal(1, "tb: step line %0d is malformed", line);
          end
          for (int u = 0; u < NUM_UNITS; u++) begin
            for (int k = 0; k < step.count; k++) got += $fscanf(file, "%d", step.values[u][k]);
          end
          if (got != 6 + NUM_UNITS * step.count) $fatal(1, "tb: step line %0d is short", line);
          reads_q.push_back(step);
        end
        "Q": begin
          got = $fscanf(file, "%d %d %d", step.anchor, step.offset, step.word);
          for (int u = 0; u < NUM_UNITS; u++) begin
            int adds;
            got += $fscanf(file, "%d %d", step.base[u], adds);
            for (int k = 0; k < adds; k++) begin
              longint when;
              got += $fscanf(file, "%d", when);
              step.adds[u].push_back(when);
            end
          end
          if (got < 3 + 2 * NUM_UNITS) $fatal(1, "tb: step line %0d is short", line);
          reads_q.push_back(step);
        end
        "Z": begin
          got = $fscanf(file, "%d %d %d %d %d", step.anchor, step.offset, step.word,
                        step.pivot_write, step.mark);
          for (int u = 0; u < NUM_UNITS; u++) begin
            got += $fscanf(file, "%d %d", step.value_before[u], step.value_after[u]);
          end
          if (got != 5 + 2 * NUM_UNITS) $fatal(1, "tb: step line %0d is short", line);
          reads_q.push_back(step);
        end
        "V": begin
          int mark;
          string name;
          longint low;
          longint high;
          got = $fscanf(file, "%d %s %d %d", mark, name, low, high);
          if (got != 4 || mark < 1) $fatal(1, "tb: step line %0d is malformed", line);
          cover_name[mark] = name;
          cover_low[mark]  = low;
          cover_high[mark] = high;
        end
        "P", "X": begin
          step.reset_cycles = 0;
          got = $fscanf(file, "%d", step.gap);
          if (kind == "X") got += $fscanf(file, "%d", step.reset_cycles);
          if (got != ((kind == "X") ? 2 : 1)) $fatal(1, "tb: step line %0d is short", line);
          phase_events.push_back(events_q);
          phase_writes.push_back(writes_q);
          phase_reads.push_back(reads_q);
          phase_end.push_back(step);
          events_q.delete();
          writes_q.delete();
          reads_q.delete();
        end
        default: $fatal(1, "tb: step line %0d has kind %s", line, kind);
      endcase
    end
    $fclose(file);
    if (events_q.size() + writes_q.size() + reads_q.size() != 0) begin
      $fatal(1, "tb: %s does not end with a phase end", path);
    end
    $display("tb: %0d steps in %0d phases, %0d writes", line, phase_end.size(), writes_total);
  endtask

  // -------------------------------------------------------------------------
  // Timing of the current phase

  longint phase_start = 0;
  int phase_number = 0;
  longint commit_cycle[int];
  longint offered_cycle[int];

  // Wait for the edge that starts cycle c; returns 0 when that edge has passed
  task automatic to_cycle(input longint c, output bit on_time);
    while (cycle < c - 1) @(posedge clk);
    on_time = (cycle == c - 1);
  endtask

  task automatic anchor_cycle(input Step step, output longint value);
    if (step.anchor < 0) begin
      value = phase_start;
    end else begin
      while (!commit_cycle.exists(step.anchor)) @(posedge clk);
      value = commit_cycle[step.anchor] + 1;
    end
    value += step.offset;
  endtask

  function automatic string where(input Step step);
    return $sformatf("phase %0d step line %0d", phase_number, step.line);
  endfunction

  // -------------------------------------------------------------------------
  // Players

  int events_driven = 0;
  int writes_done = 0;
  int reads_done = 0;
  int values_checked = 0;
  int held_writes = 0;
  longint longest_hold = 0;
  int delay_seen[longint];

  task automatic junk_decision();
    decision_valid <= 1'b0;
    decision <= decision_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                             $urandom, $urandom, $urandom});
    class_en <= NUM_CLASSES'($urandom);
  endtask

  // Event for the next cycle, set by the players at an edge
  bit event_due = 0;
  decision_t event_decision;
  logic [NUM_CLASSES-1:0] event_class_en;

  // Drive the decision inputs once per cycle, a skew after each edge
  // The players of two phases can end one event and start the next in the same time step, so
  // they only set the next event and this one process assigns the inputs.
  always @(posedge clk) begin
    #(DRIVE_SKEW_PS);
    if (event_due) begin
      decision_valid <= 1'b1;
      decision <= event_decision;
      class_en <= event_class_en;
      event_due = 0;
    end else begin
      junk_decision();
    end
  end

  task automatic play_events(input Step steps[$]);
    foreach (steps[k]) begin
      longint when;
      bit on_time;
      anchor_cycle(steps[k], when);
      to_cycle(when, on_time);
      if (!on_time) begin
        fail($sformatf("%s: event planned for cycle %0d is late", where(steps[k]), when));
        continue;
      end
      event_decision = steps[k].decision;
      event_class_en = steps[k].class_en;
      event_due = 1;
      @(posedge clk);
      events_driven++;
    end
  endtask

  task automatic junk_write();
    write_pending <= 1'b0;
    write_address <= HIST_REG_ADDR_W'($urandom);
    write_data <= $urandom;
    write_strobe <= csr_strb_t'($urandom);
  endtask

  // A write that sets CLEAR or clears ENABLE of HIST_CTRL may wait; no other may
  function automatic bit may_wait(input Step step);
    bit clear;
    bit disable_request;
    if (step.word != WORD_CTRL) return 0;
    clear = step.strobe[1] && (step.data & CTRL_CLEAR) != 0;
    disable_request = step.strobe[0] && (step.data & CTRL_ENABLE) == 0;
    return clear || disable_request;
  endfunction

  task automatic play_writes(input Step steps[$]);
    foreach (steps[k]) begin
      longint when;
      longint waited;
      bit on_time;
      Step step;
      step = steps[k];
      anchor_cycle(step, when);
      to_cycle(when, on_time);
      if (!on_time) begin
        fail($sformatf("%s: write planned for cycle %0d is late", where(step), when));
        when = cycle + 1;
      end
      offered_cycle[step.index] = when;
      write_pending <= 1'b1;
      write_address <= HIST_REG_ADDR_W'(step.word);
      write_data <= step.data;
      write_strobe <= step.strobe;

      // Commit in the first cycle that no unit holds it
      waited = 0;
      forever begin
        @(posedge clk);
        if ($isunknown(write_hold)) begin
          fail($sformatf("%s: o_write_hold unknown at cycle %0d", where(step), cycle));
        end
        if (write_hold != '0 && !may_wait(step)) begin
          fail($sformatf("%s: write of word %0d data 0x%08h held at cycle %0d, it may not wait",
                         where(step), step.word, step.data, cycle));
        end
        if (write_commit === 1'b1) break;
        waited++;
        if (waited > 4 * MAX_HOLD) begin
          fail($sformatf("%s: write held past cycle %0d", where(step), cycle));
          break;
        end
      end
      commit_cycle[step.index] = cycle;
      if (cycle > when) begin
        held_writes++;
        if (cycle - when > longest_hold) longest_hold = cycle - when;
      end
      if (step.pivot) delay_seen[cycle-when]++;
      if (cycle - when > MAX_HOLD) begin
        fail($sformatf("%s: write held %0d cycles, more than %0d", where(step), cycle - when,
                       MAX_HOLD));
      end
      junk_write();

      // BVALID is high in the next cycle, and the bus takes no write then
      @(posedge clk);
      writes_done++;
    end
  endtask

  task automatic junk_read();
    read_request <= 1'b0;
  endtask

  // Outstanding read seen by the monitor
  logic reset_sampled = 1'b0;
  bit read_open = 0;
  longint read_issue = -1;
  longint valid_cycle[NUM_UNITS];
  csr_data_t valid_data[NUM_UNITS];
  bit valid_seen[NUM_UNITS];

  task automatic play_reads(input Step steps[$]);
    foreach (steps[k]) begin
      longint when;
      longint planned;
      longint waited;
      bit on_time;
      Step step;
      step = steps[k];
      anchor_cycle(step, planned);
      to_cycle(planned, on_time);
      when = cycle + 1;
      if (step.kind == "R" && when > planned + step.deadline) begin
        fail($sformatf("%s: read planned for cycle %0d issued at %0d, past its deadline",
                       where(step), planned, when));
      end
      if (step.kind == "Z" && when != planned) begin
        fail($sformatf("%s: read planned for cycle %0d issued at %0d, not at its offset",
                       where(step), planned, when));
      end
      if (step.kind == "Q" && when > planned + RACE_LATE) begin
        fail($sformatf("%s: race read planned for cycle %0d issued at %0d", where(step), planned,
                       when));
      end
      for (int u = 0; u < NUM_UNITS; u++) valid_seen[u] = 0;
      read_request <= 1'b1;
      read_address <= HIST_REG_ADDR_W'(step.word);
      read_issue = when;
      read_open  = 1;
      @(posedge clk);

      // Drive a junk address from the cycle after the handshake
      // The address is assigned here and at the next issue, never twice in one time step,
      // because Verilator applies two nonblocking assignments that one process makes in one
      // time step in the order of the source rather than the order in which they ran.
      read_request <= 1'b0;
      read_address <= HIST_REG_ADDR_W'($urandom);

      // Wait for both answers, looking 1 ps after each edge so that the monitor has run
      waited = 0;
      do begin
        @(posedge clk);
        #1;
        waited++;
      end while (!(valid_seen[0] && valid_seen[1]) && waited <= READ_MAX);

      // Leave the cycle after RVALID idle
      @(posedge clk);
      #1;
      read_open = 0;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (!valid_seen[u]) begin
          fail($sformatf("%s: %s unit gave no read data within %0d cycles of the read at %0d",
                         where(step), unit_name[u], READ_MAX, when));
        end else begin
          check_read(step, u, when);
        end
      end
      reads_done++;
    end
  endtask

  task automatic check_read(input Step step, input int u, input longint issue);
    longint got;
    longint low;
    longint high;
    int alternative;
    got = longint'(valid_data[u]);
    if ($isunknown(valid_data[u])) begin
      fail($sformatf("%s: %s unit read data of word %0d unknown", where(step), unit_name[u],
                     step.word));
      return;
    end
    values_checked++;
    if (step.kind == "R") begin
      alternative = 0;
      if (step.pivot_write >= 0) begin
        if (!commit_cycle.exists(step.pivot_write)) begin
          fail($sformatf("%s: pivot write %0d has not committed", where(step), step.pivot_write));
          return;
        end
        alternative = int'(commit_cycle[step.pivot_write] - offered_cycle[step.pivot_write]);
        if (alternative >= step.count) return;
      end
      if (got != step.values[u][alternative]) begin
        fail($sformatf(
             "%s: %s unit word %0d reads %0d (0x%08h), expected %0d (held write delay %0d)",
             where(step), unit_name[u], step.word, got, valid_data[u], step.values[u][alternative],
             alternative));
      end
    end else if (step.kind == "Z") begin
      check_meeting_read(step, u, issue, got);
    end else begin
      // The count before the window, every update triggered at least 9 cycles before the
      // issue, and at most every update triggered before the data
      low  = step.base[u];
      high = step.base[u];
      for (int k = 0; k < step.adds[u].size(); k++) begin
        longint trigger;
        trigger = phase_start + step.adds[u][k];
        if (trigger + UPDATE_SETTLE <= issue - 1) low++;
        if (trigger <= valid_cycle[u] - 1) high++;
      end
      if (got < low || got > high) begin
        fail($sformatf(
             "%s: %s unit word %0d read at cycle %0d with data at %0d reads %0d, expected %0d to %0d",
             where(step), unit_name[u], step.word, issue, valid_cycle[u], got, low, high));
      end
    end
  endtask

  // Target reads of the pivot writes, counted by offset once every write has committed
  int meeting_mark[$];
  int meeting_write[$];
  longint meeting_issue[$];
  byte meeting_answer[$];

  // A read returns the bin's value in some cycle from its handshake a to its RVALID cycle r,
  // and a bin reads 0 in every cycle of a sweep, which starts in the BVALID cycle n of the
  // clear. A read with a at or after n therefore returns the value after the write, one with
  // r before n the value before it, and any other either of the two. A disable leaves the
  // bins as they are, so there both values are the count.
  task automatic check_meeting_read(input Step step, input int u, input longint issue,
                                    input longint got);
    longint bvalid;
    longint answer;
    bit committed;
    bit may_before;
    bit may_after;
    bit accepted;
    string expected;
    string write_kind;
    string later;
    answer = valid_cycle[u];
    write_kind = cover_name.exists(step.mark) ? cover_name[step.mark] : "write";

    // A write not yet committed raises BVALID after the current cycle
    committed = commit_cycle.exists(step.pivot_write);
    bvalid = committed ? commit_cycle[step.pivot_write] + 1 : cycle + 1;
    later = "";
    if (!committed) later = " or later";
    may_before = issue < bvalid;
    may_after = issue >= bvalid || answer >= bvalid;
    if (may_before && may_after) begin
      expected = $sformatf("%0d or %0d", step.value_before[u], step.value_after[u]);
    end else if (may_before) begin
      expected = $sformatf("%0d", step.value_before[u]);
    end else begin
      expected = $sformatf("%0d", step.value_after[u]);
    end
    accepted = (may_before && got == step.value_before[u])
        || (may_after && got == step.value_after[u]);
    if (!accepted) begin
      fail($sformatf({"%s: %s unit word %0d read at cycle %0d with data at %0d, %s BVALID at ",
                      "%0d%s: reads %0d, expected %s"}, where(step), unit_name[u], step.word,
                     issue, answer, write_kind, bvalid, later, got, expected));
    end

    // Keep the target reads for the count by offset
    if (step.mark > 0 && u == 0) begin
      meeting_mark.push_back(step.mark);
      meeting_write.push_back(step.pivot_write);
      meeting_issue.push_back(issue);
      if (got == step.value_before[u]) meeting_answer.push_back("b");
      else if (got == step.value_after[u]) meeting_answer.push_back("a");
      else meeting_answer.push_back("x");
    end
  endtask

  task automatic report_meeting_reads();
    int meeting_reads[string];
    int meeting_before[string];
    int meeting_after[string];
    foreach (meeting_mark[k]) begin
      string key;
      if (!commit_cycle.exists(meeting_write[k])) begin
        fail($sformatf("write %0d of a read that meets it never committed", meeting_write[k]));
        continue;
      end
      key = $sformatf("%0d %0d", meeting_mark[k],
                      meeting_issue[k] - commit_cycle[meeting_write[k]] - 1);
      if (!meeting_reads.exists(key)) begin
        meeting_reads[key]  = 0;
        meeting_before[key] = 0;
        meeting_after[key]  = 0;
      end
      meeting_reads[key]++;
      if (meeting_answer[k] == "b") meeting_before[key]++;
      if (meeting_answer[k] == "a") meeting_after[key]++;
    end
    foreach (cover_low[mark]) begin
      for (longint offset = cover_low[mark]; offset <= cover_high[mark]; offset++) begin
        string key;
        key = $sformatf("%0d %0d", mark, offset);
        if (!meeting_reads.exists(key)) begin
          fail($sformatf("no read at %0d cycles from the BVALID of a %s", offset,
                         cover_name[mark]));
        end else begin
          $display("tb:   %s, bin read at BVALID%s%0d: %0d reads, %0d before, %0d after",
                   cover_name[mark], offset < 0 ? "-" : "+", offset < 0 ? -offset : offset,
                   meeting_reads[key], meeting_before[key], meeting_after[key]);
        end
      end
    end
  endtask

  // Read data, one answer per read and none without one
  always @(posedge clk) begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!rst_n) begin
        valid_seen[u] <= 0;
      end else if (read_valid[u] === 1'b1) begin
        if (!read_open || valid_seen[u]) begin
          fail($sformatf("%s unit raised o_read_valid at cycle %0d with no read outstanding",
                         unit_name[u], cycle));
        end else begin
          valid_seen[u]  = 1;
          valid_cycle[u] = cycle;
          valid_data[u]  = read_data[u];
        end
      end else if (read_valid[u] !== 1'b0 && reset_sampled) begin
        fail($sformatf("%s unit o_read_valid unknown at cycle %0d", unit_name[u], cycle));
      end
    end
  end

  // Outputs in the cycles after a reset edge
  always @(posedge clk) begin
    if (reset_sampled === 1'b0 && cycle > 0) begin
      if (read_valid !== '0) begin
        fail($sformatf("o_read_valid high in a cycle after a reset edge, cycle %0d", cycle));
      end
    end
    reset_sampled <= rst_n;
  end

  // -------------------------------------------------------------------------
  // Main

  string test_name;
  string directory;
  int seed = 1;
  longint max_cycles = DEFAULT_MAX_CYCLES;

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;

    // The cycle after the release still follows a reset edge; the next is the first after reset
    @(posedge clk);
    phase_start = cycle + 1;
    $display("tb: reset released, first cycle after it %0d", phase_start);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hist_unit_rate";
    if (!$value$plusargs("DIR=%s", directory)) begin
      directory = {"build/test/hist/", test_name, "_1"};
    end
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($urandom(seed));
    $display("tb: test %s seed %0d inputs %s, count widths %0d and %0d", test_name, seed,
             directory, HIST_COUNT_W, NARROW_COUNT_W);
    load_steps({directory, "/steps.txt"});
    junk_decision();
    junk_write();
    junk_read();
    read_address <= '0;
    @(posedge clk);
    apply_reset(INITIAL_RESET_CYCLES);

    for (int p = 0; p < phase_end.size(); p++) begin
      phase_number = p;
      fork
        play_events(phase_events[p]);
        play_writes(phase_writes[p]);
        play_reads(phase_reads[p]);
      join
      repeat (int'(phase_end[p].gap)) @(posedge clk);
      if (phase_end[p].reset_cycles > 0) begin
        $display("tb: phase %0d ends in a %0d-cycle reset at cycle %0d", p,
                 phase_end[p].reset_cycles, cycle);
        apply_reset(phase_end[p].reset_cycles);
      end else begin
        phase_start = cycle + 1;
      end
      if (p % 20 == 19) begin
        $display("tb: phase %0d done at cycle %0d, %0d events, %0d writes, %0d reads", p, cycle,
                 events_driven, writes_done, reads_done);
      end
    end

    $display("tb: %0d events, %0d writes, %0d reads, %0d values checked, %0d cycles",
             events_driven, writes_done, reads_done, values_checked, cycle);
    $display("tb: %0d writes held, the longest %0d cycles", held_writes, longest_hold);
    foreach (delay_seen[d]) begin
      $display("tb:   writes that may wait committed %0d cycles after the offer: %0d", d,
               delay_seen[d]);
    end
    report_meeting_reads();
    if (values_checked == 0) fail("no read value was checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb: test %s failed", test_name);
    end
    $finish;
  end

  // Watchdog
  initial begin
    @(posedge clk);
    while (cycle < max_cycles) @(posedge clk);
    $fatal(1, "tb: watchdog expired at cycle %0d in test %s", cycle, test_name);
  end

endmodule
