// Scrubber unit testbench

module oph_tb_scrub
  import oph_pkg::*;
#(
    parameter int NUM_LANES = NUM_LANES_REDUCED
);

  // Engine around the scrubber
  localparam int ENGINE_ID = 1;
  localparam int RESULT_LATENCY = SCRUB_RESULT_LATENCY;
  localparam int BUSY_LATENCY = SCRUB_BUSY_LATENCY;
  localparam int FANOUT_STAGES = DIST_STAGES;
  localparam int GATHER_STAGES = RESULT_LATENCY - FANOUT_STAGES - SCRUB_LANE_LATENCY;
  localparam int BUSY_STAGES = BUSY_LATENCY - FANOUT_STAGES - SCRUB_LANE_LATENCY;
  localparam int DRAIN = (RESULT_LATENCY > BUSY_LATENCY) ? RESULT_LATENCY : BUSY_LATENCY;

  // Walk model and run limits
  localparam int EVENT_RING_W = 7;
  localparam int SWEEP_LIMIT = 400000;
  localparam int MAX_PRINTS = 20;
  localparam memory_t LEAF_MEMORY = memory_t'(MEMORY_LEAF);
  localparam model_addr_t LEVEL6_LAST = model_addr_t'((NUM_SLOTS << 6) - 1);

  typedef logic [NODE_W-1:0] flip_t;

  typedef enum int {
    WALK_IDLE,
    WALK_FULL,
    WALK_EVENTS,
    WALK_RANDOM
  } walk_mode_e;

  // Clock and reset
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Scrubber ports
  logic                                                       enable;
  logic            [SCRUB_INTERVAL_W-1:0]                     interval;
  logic            [       NUM_BANKS-1:0]                     bank_valid;
  logic            [       NUM_BANKS-1:0]                     load_claim;
  logic            [       NUM_BANKS-1:0]                     released;
  memory_mask_t    [       NUM_BANKS-1:0]                     walk_busy;
  scrub_command_t  [       NUM_BANKS-1:0]                     command;
  inject_command_t                                            inject;
  scrub_finding_t  [       NUM_BANKS-1:0]                     finding;
  scrub_report_t   [       NUM_BANKS-1:0]                     named;
  logic            [       NUM_BANKS-1:0]                     writeback_busy;
  logic                                                       inject_start;
  inject_request_t                                            inject_request;
  logic                                                       inject_cancel;
  logic                                                       inject_done;
  logic                                                       inject_refused;
  logic                                                       inject_aborted;
  logic                                                       report_valid;
  scrub_report_t                                              report;
  logic            [       NUM_BANKS-1:0]                     count_ce;
  logic            [       NUM_BANKS-1:0]                     count_ue;
  model_addr_t     [       NUM_BANKS-1:0]                     position;
  logic            [       NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] sweeps;

  // The proof wrapper carries the scrubber and checks its properties in every test
  oph_formal_scrub #(
      .NUM_LANES     (NUM_LANES),
      .ENGINE_ID     (ENGINE_ID),
      .RESULT_LATENCY(RESULT_LATENCY),
      .BUSY_LATENCY  (BUSY_LATENCY)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_interval      (interval),
      .i_bank_valid    (bank_valid),
      .i_load_claim    (load_claim),
      .o_released      (released),
      .i_walk_busy     (walk_busy),
      .o_command       (command),
      .o_inject        (inject),
      .i_finding       (finding),
      .i_writeback_busy(writeback_busy),
      .i_inject_start  (inject_start),
      .i_inject_request(inject_request),
      .i_inject_cancel (inject_cancel),
      .o_inject_done   (inject_done),
      .o_inject_refused(inject_refused),
      .o_inject_aborted(inject_aborted),
      .o_report_valid  (report_valid),
      .o_report        (report),
      .o_count_ce      (count_ce),
      .o_count_ue      (count_ue),
      .o_position      (position),
      .o_sweeps        (sweeps)
  );

  oph_tb_scrub_lanes #(
      .NUM_LANES    (NUM_LANES),
      .ENGINE_ID    (ENGINE_ID),
      .FANOUT_STAGES(FANOUT_STAGES),
      .GATHER_STAGES(GATHER_STAGES),
      .BUSY_STAGES  (BUSY_STAGES)
  ) u_lanes (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_command       (command),
      .i_inject        (inject),
      .i_walk_busy     (walk_busy),
      .o_finding       (finding),
      .o_named         (named),
      .o_writeback_busy(writeback_busy)
  );

  // Test state
  string test;
  int seed;
  int failures;
  int prints;
  longint cycle;

  function automatic void fail(input string message);
    failures++;
    if (prints < MAX_PRINTS) begin
      prints++;
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Node index of a sweep position, placed level by level
  function automatic bit node_place(input int index, output int level, output int address);
    int base;
    base = 0;
    level = 0;
    address = 0;
    for (int depth = 0; depth < DEPTH; depth++) begin
      if (index < base + (NUM_SLOTS << depth)) begin
        level   = depth;
        address = index - base;
        return 1;
      end
      base += NUM_SLOTS << depth;
    end
    return 0;
  endfunction

  function automatic int node_index(input int level, input int address);
    return NUM_SLOTS * ((1 << level) - 1) + address;
  endfunction

  // Walk model: an event holds the RAM of level k for NUM_SLOTS cycles from k * LEVEL_STAGES
  walk_mode_e walk_mode[NUM_BANKS];
  int walk_percent[NUM_BANKS];
  memory_mask_t [NUM_BANKS-1:0] walk_generated;
  memory_mask_t [NUM_BANKS-1:0] walk_force;
  bit event_start[NUM_BANKS][1 << EVENT_RING_W];

  assign walk_busy = walk_generated | walk_force;

  function automatic logic [EVENT_RING_W-1:0] event_slot(input longint at);
    return at[EVENT_RING_W-1:0];
  endfunction

  always @(posedge clk) begin
    longint next;
    next = cycle + 1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      memory_mask_t mask;
      mask = '0;
      event_start[bank][event_slot(next)] = (walk_mode[bank] == WALK_EVENTS) &&
          (next % EVENT_SLOT_CYCLES == 0) && chance(walk_percent[bank]);
      case (walk_mode[bank])
        WALK_FULL: mask = '1;
        WALK_EVENTS: begin
          for (int memory = 0; memory < NUM_MEMORIES; memory++) begin
            for (int slot = 0; slot < NUM_SLOTS; slot++) begin
              longint start;
              start = next - memory * LEVEL_STAGES - slot;
              if (start >= 0 && event_start[bank][event_slot(start)]) mask[memory] = 1'b1;
            end
          end
        end
        WALK_RANDOM: begin
          for (int memory = 0; memory < NUM_MEMORIES; memory++) begin
            mask[memory] = chance(walk_percent[bank]);
          end
        end
        default:   mask = '0;
      endcase
      walk_generated[bank] <= mask;
    end
  end

  // Scoreboard state
  model_addr_t position_expected[NUM_BANKS];
  int sweeps_expected[NUM_BANKS];
  bit leaf_seen[NUM_BANKS];
  bit node_seen[NUM_BANKS];
  byte leaf_reads[NUM_BANKS][SCRUB_POSITIONS];
  byte node_reads[NUM_BANKS][NODE_WORDS_TOTAL];
  longint last_command[NUM_BANKS];
  longint last_sweep_read[NUM_BANKS];
  longint last_claim[NUM_BANKS];
  bit claim_before[NUM_BANKS];
  longint claim_start[NUM_BANKS];
  longint flush_expected[NUM_BANKS];
  longint release_expected[NUM_BANKS];
  longint sweep_start[NUM_BANKS];
  longint sweep_cycles[NUM_BANKS][$];
  longint step_cycles[NUM_BANKS][$];
  longint last_step[NUM_BANKS];
  bit record_steps;
  logic [NUM_BANKS-1:0] count_ce_expected;
  logic [NUM_BANKS-1:0] count_ue_expected;
  bit report_valid_expected;
  scrub_report_t report_expected;

  // Statistics
  int sweep_reads;
  int reports_seen;
  int ce_counted;
  int ue_counted;
  int findings_discarded;
  int both_found;
  int flushes;
  int releases;
  int inject_reads;
  int inject_writes;
  int dones;
  int refusals;
  int aborts;
  longint last_inject_read;
  longint last_inject_write;
  longint last_inject_start;

  task automatic reset_scoreboard();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      position_expected[bank] = '0;
      sweeps_expected[bank] = 0;
      leaf_seen[bank] = 0;
      node_seen[bank] = 0;
      for (int index = 0; index < SCRUB_POSITIONS; index++) leaf_reads[bank][index] = 0;
      for (int index = 0; index < NODE_WORDS_TOTAL; index++) node_reads[bank][index] = 0;
      last_command[bank] = -1000;
      last_sweep_read[bank] = -1000;
      last_claim[bank] = -1000;
      claim_before[bank] = 0;
      flush_expected[bank] = -1;
      release_expected[bank] = -1;
      sweep_start[bank] = -1;
      last_step[bank] = -1;
    end
    count_ce_expected = '0;
    count_ue_expected = '0;
    report_valid_expected = 0;
    report_expected = '0;
  endtask

  // Check one sweep read part against the bank's expected position
  task automatic check_read(input int bank);
    scrub_command_t part;
    int level;
    int address;
    bit has_node;
    part = command[bank];
    has_node = node_place(int'(position_expected[bank]), level, address);
    if (position_expected[bank] == '0 && !leaf_seen[bank] && !node_seen[bank]) begin
      sweep_start[bank] = cycle;
    end
    if (!enable || !bank_valid[bank] || load_claim[bank] || writeback_busy[bank]) begin
      fail($sformatf(
           "bank %0d read while held: enable %0b valid %0b claim %0b busy %0b",
           bank,
           enable,
           bank_valid[bank],
           load_claim[bank],
           writeback_busy[bank]
           ));
    end
    if (part.leaf_read) begin
      sweep_reads++;
      if (walk_busy[bank][MEMORY_LEAF]) fail($sformatf("bank %0d leaf read on a busy RAM", bank));
      if (part.leaf_address != position_expected[bank] || leaf_seen[bank]) begin
        fail($sformatf(
             "bank %0d leaf read of %0d, expected position %0d (leaf read before %0b)",
             bank,
             part.leaf_address,
             position_expected[bank],
             leaf_seen[bank]
             ));
      end
      leaf_seen[bank] = 1;
      leaf_reads[bank][part.leaf_address]++;
    end
    if (part.node_read) begin
      sweep_reads++;
      if (walk_busy[bank][part.node_level]) begin
        fail($sformatf("bank %0d node read of level %0d on a busy RAM", bank, part.node_level));
      end
      if (!has_node || int'(part.node_level) != level || int'(part.node_address) != address ||
          node_seen[bank]) begin
        fail($sformatf(
             "bank %0d node read of level %0d address %0d at position %0d",
             bank,
             part.node_level,
             part.node_address,
             position_expected[bank]
             ));
      end else begin
        node_reads[bank][node_index(level, address)]++;
      end
      node_seen[bank] = 1;
    end
  endtask

  // Step the expected position once both parts of it have gone out
  task automatic step_position(input int bank);
    bit has_node;
    has_node = int'(position_expected[bank]) < NODE_WORDS_TOTAL;
    if (!leaf_seen[bank] || (has_node && !node_seen[bank])) return;
    leaf_seen[bank] = 0;
    node_seen[bank] = 0;
    if (record_steps && last_step[bank] >= 0) step_cycles[bank].push_back(cycle - last_step[bank]);
    last_step[bank] = cycle;
    if (int'(position_expected[bank]) != SCRUB_POSITIONS - 1) begin
      position_expected[bank]++;
      return;
    end

    // Every word of the bank read exactly once in the sweep
    for (int index = 0; index < SCRUB_POSITIONS; index++) begin
      if (leaf_reads[bank][index] != 1) begin
        fail($sformatf(
             "bank %0d leaf %0d read %0d times in a sweep", bank, index, leaf_reads[bank][index]));
      end
      leaf_reads[bank][index] = 0;
    end
    for (int index = 0; index < NODE_WORDS_TOTAL; index++) begin
      if (node_reads[bank][index] != 1) begin
        fail(
            $sformatf(
            "bank %0d node word %0d read %0d times in a sweep", bank, index, node_reads[bank][index]
            ));
      end
      node_reads[bank][index] = 0;
    end
    sweep_cycles[bank].push_back(cycle - sweep_start[bank] + 1);
    position_expected[bank] = '0;
    sweeps_expected[bank]++;
  endtask

  task automatic restart_sweep(input int bank);
    position_expected[bank] = '0;
    leaf_seen[bank] = 0;
    node_seen[bank] = 0;
    last_step[bank] = -1;
    for (int index = 0; index < SCRUB_POSITIONS; index++) leaf_reads[bank][index] = 0;
    for (int index = 0; index < NODE_WORDS_TOTAL; index++) node_reads[bank][index] = 0;
  endtask

  // Monitor, on the values of the cycle that ends at each edge
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_scoreboard();
    end else begin
      // Reports and counts of the findings of the cycle before
      if (count_ce != count_ce_expected || count_ue != count_ue_expected) begin
        fail($sformatf(
             "counts CE %b UE %b, expected %b %b",
             count_ce,
             count_ue,
             count_ce_expected,
             count_ue_expected
             ));
      end
      if (report_valid != report_valid_expected) begin
        fail($sformatf("report valid %0b, expected %0b", report_valid, report_valid_expected));
      end else if (report_valid && report != report_expected) begin
        fail($sformatf("report %p, expected %p", report, report_expected));
      end
      reports_seen += int'(report_valid);
      ce_counted += $countones(count_ce);
      ue_counted += $countones(count_ue);

      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        // Position and sweep count
        if (position[bank] != position_expected[bank]) begin
          fail($sformatf(
               "bank %0d position %0d, expected %0d", bank, position[bank], position_expected[bank]
               ));
        end
        if (int'(sweeps[bank]) != sweeps_expected[bank] % (1 << SCRUB_SWEEPS_W)) begin
          fail($sformatf(
               "bank %0d sweeps %0d, expected %0d", bank, sweeps[bank], sweeps_expected[bank]));
        end

        // Claim and hand-over: flush once the last command's results are back, release after
        // the flush has passed the busy latency
        if (load_claim[bank] && !claim_before[bank]) begin
          claim_start[bank] = cycle;
          flush_expected[bank] = (last_command[bank] + DRAIN > cycle) ?
              last_command[bank] + DRAIN : cycle;
          release_expected[bank] = flush_expected[bank] + BUSY_LATENCY + 1;
        end
        if (load_claim[bank]) last_claim[bank] = cycle;
        if (command[bank].flush != (load_claim[bank] && cycle == flush_expected[bank])) begin
          fail($sformatf(
               "bank %0d flush %0b, claim from %0d, expected at %0d",
               bank,
               command[bank].flush,
               claim_start[bank],
               flush_expected[bank]
               ));
        end
        if (released[bank] != (load_claim[bank] && cycle >= release_expected[bank])) begin
          fail($sformatf(
               "bank %0d released %0b, claim from %0d, expected from %0d",
               bank,
               released[bank],
               claim_start[bank],
               release_expected[bank]
               ));
        end
        if (load_claim[bank] && cycle == release_expected[bank]) begin
          releases++;
          if (u_lanes.queued(bank) != 0) begin
            fail($sformatf(
                 "bank %0d released with %0d write-backs queued", bank, u_lanes.queued(bank)));
          end
        end
        flushes += int'(command[bank].flush);

        // Sweep reads
        if (command[bank].leaf_read || command[bank].node_read) begin
          check_read(bank);
          last_command[bank] = cycle;
          last_sweep_read[bank] = cycle;
        end
        if ((inject.read || inject.write) && int'(inject.bank) == bank) last_command[bank] = cycle;
        if (load_claim[bank]) begin
          restart_sweep(bank);
        end else begin
          step_position(bank);
        end
        claim_before[bank] = load_claim[bank];
      end

      // Findings of this cycle, reported in the next unless a claim has killed their read
      count_ce_expected = '0;
      count_ue_expected = '0;
      report_valid_expected = 0;
      for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
        if (!finding[bank].corrected && !finding[bank].uncorrectable) continue;
        if (last_claim[bank] > cycle - RESULT_LATENCY) begin
          findings_discarded++;
          continue;
        end
        count_ce_expected[bank] = finding[bank].corrected;
        count_ue_expected[bank] = finding[bank].uncorrectable;
        both_found += int'(report_valid_expected);
        report_valid_expected = 1;
        report_expected = named[bank];
      end

      // Injection commands and status
      if (inject_start) last_inject_start = cycle;
      if (inject.read) begin
        inject_reads++;
        last_inject_read = cycle;
      end
      if (inject.write) begin
        inject_writes++;
        last_inject_write = cycle;
      end
      dones += int'(inject_done);
      refusals += int'(inject_refused);
      aborts += int'(inject_aborted);
    end
    cycle++;
  end

  // Stimulus helpers
  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_walk(input int bank, input walk_mode_e mode, input int percent = 0);
    walk_mode[bank] = mode;
    walk_percent[bank] = percent;
  endtask

  task automatic wait_sweeps(input int bank, input int count);
    int target;
    longint deadline;
    target   = sweeps_expected[bank] + count;
    deadline = cycle + longint'(count) * SWEEP_LIMIT;
    while (sweeps_expected[bank] < target && cycle < deadline) @(posedge clk);
    if (sweeps_expected[bank] < target) begin
      fail($sformatf("bank %0d: %0d sweeps not done by cycle %0d", bank, count, deadline));
    end
  endtask

  task automatic wait_both_sweeps(input int count);
    int target[NUM_BANKS];
    longint deadline;
    bit done;
    for (int bank = 0; bank < NUM_BANKS; bank++) target[bank] = sweeps_expected[bank] + count;
    deadline = cycle + longint'(count) * SWEEP_LIMIT;
    do begin
      @(posedge clk);
      done = 1;
      for (int bank = 0; bank < NUM_BANKS; bank++) done &= (sweeps_expected[bank] >= target[bank]);
    end while (!done && cycle < deadline);
    if (!done) fail($sformatf("%0d sweeps of both banks not done by cycle %0d", count, deadline));
  endtask

  task automatic wait_position(input int bank, input int target);
    longint deadline;
    deadline = cycle + SWEEP_LIMIT;
    while (int'(position_expected[bank]) != target && cycle < deadline) @(posedge clk);
    if (int'(position_expected[bank]) != target) begin
      fail($sformatf("bank %0d never reached position %0d", bank, target));
    end
  endtask

  function automatic void print_sweeps(input string label);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      string times;
      times = "";
      for (int index = 0; index < sweep_cycles[bank].size(); index++) begin
        times = {times, $sformatf(" %0d", sweep_cycles[bank][index])};
      end
      $display("[%0d] %s: bank %0d sweeps in cycles:%s", cycle, label, bank, times);
    end
  endfunction

  function automatic void clear_sweep_times();
    for (int bank = 0; bank < NUM_BANKS; bank++) sweep_cycles[bank].delete();
  endfunction

  task automatic claim(input int bank);
    @(posedge clk);
    load_claim[bank] <= 1'b1;
  endtask

  task automatic wait_released(input int bank);
    longint deadline;
    deadline = cycle + 1000;
    while (!released[bank] && cycle < deadline) @(posedge clk);
    if (!released[bank]) fail($sformatf("bank %0d not released", bank));
  endtask

  // End a load: the bank goes invalid after the release and valid again at the end
  task automatic finish_load(input int bank, input int load_cycles);
    @(posedge clk);
    bank_valid[bank] <= 1'b0;
    idle_cycles(load_cycles);
    bank_valid[bank] <= 1'b1;
    load_claim[bank] <= 1'b0;
  endtask

  function automatic inject_request_t make_request(input int bank, input int lane, input int memory,
                                                   input int address, input flip_t flip);
    inject_request_t request;
    request.bank = bank_t'(bank);
    request.lane = lane_index_t'(lane);
    request.memory = memory_t'(memory);
    request.address = model_addr_t'(address);
    request.flip = flip;
    return request;
  endfunction

  task automatic start_injection(input inject_request_t request);
    @(posedge clk);
    inject_start   <= 1'b1;
    inject_request <= request;
    @(posedge clk);
    inject_start <= 1'b0;
  endtask

  // Wait for the status of the injection started last; 0 done, 1 refused, 2 aborted, 3 none
  task automatic wait_status(input int limit, output int status);
    int done_before;
    int refused_before;
    int aborted_before;
    longint deadline;
    done_before = dones;
    refused_before = refusals;
    aborted_before = aborts;
    deadline = cycle + limit;
    status = 3;
    while (cycle < deadline && status == 3) begin
      @(posedge clk);
      if (dones != done_before) status = 0;
      else if (refusals != refused_before) status = 1;
      else if (aborts != aborted_before) status = 2;
    end
  endtask

  task automatic expect_status(input string label, input int limit, input int expected);
    int status;
    wait_status(limit, status);
    if (status != expected)
      fail($sformatf("%s: injection status %0d, expected %0d", label, status, expected));
    else $display("[%0d] %s: status %0d as expected", cycle, label, status);
  endtask

  task automatic cancel_injection();
    @(posedge clk);
    inject_cancel <= 1'b1;
    @(posedge clk);
    inject_cancel <= 1'b0;
  endtask

  function automatic flip_t bit_flip(input int first, input int second = -1);
    flip_t flip;
    flip = '0;
    flip[first] = 1'b1;
    if (second >= 0) flip[second] = 1'b1;
    return flip;
  endfunction

  // Tests
  task automatic test_idle();
    enable <= 1'b1;
    wait_both_sweeps(2);
    print_sweeps("idle walk");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index < sweep_cycles[bank].size(); index++) begin
        if (sweep_cycles[bank][index] != SCRUB_POSITIONS) begin
          fail($sformatf(
               "bank %0d idle sweep took %0d cycles, expected %0d",
               bank,
               sweep_cycles[bank][index],
               SCRUB_POSITIONS
               ));
        end
      end
    end
    $display(
        "[%0d] an idle bank sweeps in %0d cycles, its last report %0d cycles after its first read",
        cycle, SCRUB_POSITIONS, SCRUB_POSITIONS + RESULT_LATENCY);
    if (reports_seen != 0) fail($sformatf("%0d reports with no damaged word", reports_seen));
  endtask

  task automatic test_walk();
    model_addr_t held_position;
    enable <= 1'b1;

    // Full-rate traffic on bank 0 holds its sweep and leaves bank 1 at full speed
    set_walk(0, WALK_FULL);
    idle_cycles(2);
    held_position = position[0];
    clear_sweep_times();
    wait_sweeps(1, 3);
    print_sweeps("bank 0 full");
    if (position[0] != held_position) fail("bank 0 moved under full-rate traffic");
    for (int index = 0; index < sweep_cycles[1].size(); index++) begin
      if (index > 0 && sweep_cycles[1][index] != SCRUB_POSITIONS) begin
        fail($sformatf("bank 1 sweep took %0d cycles beside a full bank 0", sweep_cycles[1][index]
             ));
      end
    end

    // Events at every slot on bank 1, bank 0 free again
    set_walk(0, WALK_IDLE);
    set_walk(1, WALK_EVENTS, 100);
    idle_cycles(100);
    held_position = position[1];
    clear_sweep_times();
    wait_sweeps(0, 2);
    print_sweeps("bank 1 events at full rate");
    if (position[1] != held_position) begin
      fail($sformatf(
           "bank 1 moved from %0d to %0d under full-rate events", held_position, position[1]));
    end

    // Traffic with gaps on both banks
    set_walk(0, WALK_EVENTS, 50);
    set_walk(1, WALK_EVENTS, 25);
    clear_sweep_times();
    wait_both_sweeps(2);
    print_sweeps("events with gaps");

    // RAMs busy at random
    set_walk(0, WALK_RANDOM, 30);
    set_walk(1, WALK_RANDOM, 60);
    clear_sweep_times();
    wait_both_sweeps(2);
    print_sweeps("random walk");
    set_walk(0, WALK_IDLE);
    set_walk(1, WALK_IDLE);
    idle_cycles(50);
  endtask

  task automatic test_findings();
    int last_lane;
    int repaired_later;
    last_lane = NUM_LANES - 1;

    // Two lanes with a CE at position 5: the lowest lane's leaf is reported
    u_lanes.plant(0, 0, LEAF_MEMORY, 5, bit_flip(3));
    u_lanes.plant(last_lane, 0, 0, 5, bit_flip(20));
    // UE at the end of level 6, and a check-bit CE in a leaf-only position
    u_lanes.plant(last_lane, 0, 6, 1000, bit_flip(0, 1));
    u_lanes.plant(0, 0, LEAF_MEMORY, 2040, bit_flip(LEAF_W + 2));
    // Node CE in bank 1
    u_lanes.plant(0, 1, 3, 100, bit_flip(9));
    // Both banks report at position 2, in one cycle
    u_lanes.plant(0, 0, LEAF_MEMORY, 2, bit_flip(11));
    u_lanes.plant(0, 1, 0, 2, bit_flip(4, 17));
    // CE in the node and UE in the leaf of one lane: the node is named, both are counted
    u_lanes.plant(0, 0, 2, 3, bit_flip(22));
    u_lanes.plant(0, 0, LEAF_MEMORY, 51, bit_flip(1, 2));
    // A run of CEs that fills the write-back queue
    for (int address = 1000; address < 1008; address++) begin
      u_lanes.plant(0, 1, LEAF_MEMORY, model_addr_t'(address), bit_flip(address % LEAF_WORD_W));
    end

    enable <= 1'b1;
    clear_sweep_times();
    wait_both_sweeps(1);
    print_sweeps("planted findings");
    // Let the write-backs of the last positions find their free cycles
    idle_cycles(4 * BUSY_LATENCY);
    $display(
        "[%0d] first sweep: %0d reports, %0d CE and %0d UE counts, %0d write-backs, %0d dropped",
        cycle, reports_seen, ce_counted, ue_counted, u_lanes.writebacks, u_lanes.dropped);
    if (u_lanes.status_at(
            0, 0, LEAF_MEMORY, 5
        ) != ECC_CLEAN || u_lanes.status_at(
            last_lane, 0, 0, 5
        ) != ECC_CLEAN || u_lanes.status_at(
            0, 0, LEAF_MEMORY, 2040
        ) != ECC_CLEAN || u_lanes.status_at(
            0, 1, 3, 100
        ) != ECC_CLEAN || u_lanes.status_at(
            0, 0, LEAF_MEMORY, 2
        ) != ECC_CLEAN || u_lanes.status_at(
            0, 0, 2, 3
        ) != ECC_CLEAN) begin
      fail("an isolated CE was not repaired in one sweep");
    end
    if (u_lanes.status_at(
            last_lane, 0, 6, 1000
        ) != ECC_UNCORRECTABLE || u_lanes.status_at(
            0, 1, 0, 2
        ) != ECC_UNCORRECTABLE || u_lanes.status_at(
            0, 0, LEAF_MEMORY, 51
        ) != ECC_UNCORRECTABLE) begin
      fail("a UE changed");
    end
    if (u_lanes.dropped == 0) fail("the run of CEs never found its queue full");
    if (both_found == 0) fail("the banks never reported in one cycle");

    // Later sweeps under random walk traffic repair the dropped ones
    set_walk(0, WALK_RANDOM, 40);
    set_walk(1, WALK_RANDOM, 40);
    clear_sweep_times();
    repaired_later = 0;
    for (int pass = 0; pass < 4; pass++) begin
      wait_both_sweeps(1);
      repaired_later = 0;
      for (int address = 1000; address < 1008; address++) begin
        repaired_later +=
            int'(u_lanes.status_at(0, 1, LEAF_MEMORY, model_addr_t'(address)) == ECC_CLEAN);
      end
      $display("[%0d] sweep %0d: %0d of 8 run CEs repaired", cycle, pass + 2, repaired_later);
    end
    print_sweeps("findings under random walk");
    if (repaired_later != 8) fail("the run of CEs was not repaired in five sweeps");
    if (u_lanes.flips.size() != 3) begin
      fail($sformatf("%0d damaged words left, expected the 3 UEs", u_lanes.flips.size()));
    end
    set_walk(0, WALK_IDLE);
    set_walk(1, WALK_IDLE);
    idle_cycles(50);
  endtask

  task automatic test_interval();
    int spacing;
    enable <= 1'b1;
    for (int pass = 0; pass < 3; pass++) begin
      spacing = (pass == 1) ? 1 : 4;
      interval <= SCRUB_INTERVAL_W'(spacing - 1);
      idle_cycles(8);
      for (int bank = 0; bank < NUM_BANKS; bank++) step_cycles[bank].delete();
      record_steps = 1;
      clear_sweep_times();
      wait_both_sweeps(2);
      record_steps = 0;
      print_sweeps($sformatf("interval %0d", spacing - 1));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int index = 0; index < step_cycles[bank].size(); index++) begin
          if (step_cycles[bank][index] != spacing) begin
            fail($sformatf(
                 "bank %0d step after %0d cycles at interval %0d",
                 bank,
                 step_cycles[bank][index],
                 spacing - 1
                 ));
            break;
          end
        end
        if (sweep_cycles[bank][1] != (SCRUB_POSITIONS - 1) * spacing + 1) begin
          fail($sformatf(
               "bank %0d sweep of %0d cycles at interval %0d",
               bank,
               sweep_cycles[bank][1],
               spacing - 1
               ));
        end
      end
    end

    // Interval under random traffic
    interval <= SCRUB_INTERVAL_W'(2);
    set_walk(0, WALK_RANDOM, 50);
    set_walk(1, WALK_EVENTS, 40);
    clear_sweep_times();
    wait_both_sweeps(1);
    print_sweeps("interval 2 with traffic");
    interval <= '0;
    set_walk(0, WALK_IDLE);
    set_walk(1, WALK_IDLE);
  endtask

  task automatic test_claim();
    int flushed_before;
    int discarded_before;
    int damaged;
    enable <= 1'b1;
    // CEs in four queues of bank 0, at most two in each
    u_lanes.plant(0, 0, LEAF_MEMORY, 700, bit_flip(5));
    u_lanes.plant(0, 0, LEAF_MEMORY, 701, bit_flip(5));
    u_lanes.plant(NUM_LANES - 1, 0, LEAF_MEMORY, 702, bit_flip(6));
    u_lanes.plant(NUM_LANES - 1, 0, LEAF_MEMORY, 703, bit_flip(6));
    u_lanes.plant(0, 0, 5, 704 - 496, bit_flip(8));
    u_lanes.plant(NUM_LANES - 1, 0, 5, 705 - 496, bit_flip(9));

    // Claim bank 0 with findings and write-backs in flight; bank 1 keeps its pace
    wait_position(0, 703);
    discarded_before = findings_discarded;
    clear_sweep_times();
    claim(0);
    wait_released(0);
    $display("[%0d] bank 0 claimed at %0d, released at %0d, %0d findings discarded", cycle,
             claim_start[0], release_expected[0], findings_discarded - discarded_before);
    if (findings_discarded == discarded_before) fail("no finding was in flight at the claim");
    finish_load(0, 3000);
    print_sweeps("bank 0 under load");
    for (int index = 0; index < sweep_cycles[1].size(); index++) begin
      if (sweep_cycles[1][index] != SCRUB_POSITIONS) fail("bank 1 slowed by the load of bank 0");
    end
    wait_sweeps(0, 1);
    damaged = u_lanes.flips.size();
    if (damaged != 0)
      fail($sformatf("%0d CEs left after the sweep that followed the load", damaged));

    // A claim that ends before its release
    wait_position(1, 100);
    claim(1);
    idle_cycles(4);
    load_claim[1] <= 1'b0;
    idle_cycles(30);

    // With the scrub off the flush goes with the claim, and the release one busy latency later
    enable <= 1'b0;
    idle_cycles(DRAIN + 2);
    claim(1);
    wait_released(1);
    if (release_expected[1] != claim_start[1] + BUSY_LATENCY + 1) begin
      fail($sformatf(
           "release %0d cycles after the claim with the scrub off",
           release_expected[1] - claim_start[1]
           ));
    end
    finish_load(1, 200);
    enable <= 1'b1;

    // Both banks claimed in one cycle, with write-backs queued behind a busy leaf RAM
    for (int address = 1500; address < 1504; address++) begin
      u_lanes.plant(0, 0, LEAF_MEMORY, model_addr_t'(address), bit_flip(6));
      u_lanes.plant(NUM_LANES - 1, 1, LEAF_MEMORY, model_addr_t'(address), bit_flip(7));
    end
    wait_position(0, 1502);
    flushed_before = u_lanes.flushed;
    @(posedge clk);
    load_claim <= '1;
    walk_force[0][MEMORY_LEAF] <= 1'b1;
    walk_force[1][MEMORY_LEAF] <= 1'b1;
    wait_released(0);
    wait_released(1);
    $display("[%0d] both banks released, %0d queued write-backs dropped by the flushes", cycle,
             u_lanes.flushed - flushed_before);
    if (u_lanes.flushed == flushed_before) fail("no write-back was queued at the flush");
    @(posedge clk);
    walk_force <= '0;
    bank_valid <= '0;
    idle_cycles(500);
    bank_valid <= '1;
    load_claim <= '0;
    wait_both_sweeps(2);
    damaged = 0;
    for (int address = 1500; address < 1504; address++) begin
      damaged += int'(u_lanes.status_at(0, 0, LEAF_MEMORY, model_addr_t'(address)) != ECC_CLEAN);
      damaged += int'(u_lanes.status_at(
          NUM_LANES - 1, 1, LEAF_MEMORY, model_addr_t'(address)
      ) != ECC_CLEAN);
    end
    if (damaged != 0) fail($sformatf("%0d CEs left two sweeps after the claim", damaged));
    $display("[%0d] claims: %0d flushes, %0d releases, %0d findings discarded", cycle, flushes,
             releases, findings_discarded);
  endtask

  task automatic test_inject();
    int last_lane;
    int writes_before;
    int reads_before;
    int refusals_before;
    int dones_before;
    flip_t flips_before;
    last_lane = NUM_LANES - 1;

    // Refused: invalid bank, claimed bank, no such lane, no such address
    bank_valid[1] <= 1'b0;
    start_injection(make_request(1, 0, MEMORY_LEAF, 10, bit_flip(0)));
    expect_status("invalid bank", 4, 1);
    bank_valid[1] <= 1'b1;
    claim(0);
    start_injection(make_request(0, 0, MEMORY_LEAF, 10, bit_flip(0)));
    expect_status("claimed bank", 4, 1);
    wait_released(0);
    load_claim[0] <= 1'b0;
    if (NUM_LANES < MAX_LANES) begin
      start_injection(make_request(0, NUM_LANES, MEMORY_LEAF, 10, bit_flip(0)));
      expect_status("no such lane", 4, 1);
    end
    start_injection(make_request(0, 0, 0, NUM_SLOTS, bit_flip(0)));
    expect_status("beyond level 0", 4, 1);
    start_injection(make_request(0, 0, 6, int'(LEVEL6_LAST), bit_flip(0)));
    expect_status("last word of level 6", 40, 0);
    if (inject_reads != 1 || inject_writes != 1) fail("a refused injection issued a command");

    // Done with the scrub off: a CE, a UE and a check-bit CE, read at once and written after
    // the lane latency
    idle_cycles(DRAIN);
    start_injection(make_request(0, last_lane, MEMORY_LEAF, 100, bit_flip(7)));
    expect_status("leaf CE", 40, 0);
    if (last_inject_read != last_inject_start + 1 ||
        last_inject_write != last_inject_read + SCRUB_LANE_LATENCY) begin
      fail($sformatf(
           "idle injection read %0d and write %0d cycles after the start",
           last_inject_read - last_inject_start,
           last_inject_write - last_inject_start
           ));
    end
    start_injection(make_request(0, 0, 3, 5, bit_flip(2, 9)));
    expect_status("node UE", 40, 0);
    start_injection(make_request(1, 0, 5, 300, bit_flip(NODE_DATA_W + 1)));
    expect_status("node check bit", 40, 0);
    idle_cycles(10);
    if (u_lanes.flips_at(
            last_lane, 0, LEAF_MEMORY, 100
        ) != bit_flip(
            7
        ) || u_lanes.flips_at(
            0, 0, 3, 5
        ) != bit_flip(
            2, 9
        ) || u_lanes.flips_at(
            0, 1, 5, 300
        ) != bit_flip(
            NODE_DATA_W + 1
        ) || u_lanes.flips_at(
            0, 0, 6, LEVEL6_LAST
        ) != bit_flip(
            0
        )) begin
      fail("an injection left other flips than requested");
    end

    // Pending for ever on a RAM the walk keeps busy, while the bank's sweep waits and the
    // other bank sweeps
    enable <= 1'b1;
    walk_force[0][2] <= 1'b1;
    reads_before = inject_reads;
    start_injection(make_request(0, 0, 2, 7, bit_flip(1)));
    idle_cycles(20);
    begin
      model_addr_t held_position;
      int other_sweeps;
      held_position = position[0];
      other_sweeps  = sweeps_expected[1];
      idle_cycles(3 * SCRUB_POSITIONS);
      if (position[0] != held_position) fail("bank 0 swept with an injection pending");
      if (sweeps_expected[1] < other_sweeps + 2) fail("bank 1 held by an injection of bank 0");
    end
    refusals_before = refusals;
    start_injection(make_request(1, 0, MEMORY_LEAF, 4, bit_flip(1)));
    idle_cycles(3);
    if (inject_reads != reads_before) fail("pending injection read its busy RAM");
    if (refusals != refusals_before) fail("a start while pending was refused instead of ignored");
    cancel_injection();
    expect_status("cancel", 3, 2);
    walk_force[0][2] <= 1'b0;
    writes_before = inject_writes;
    idle_cycles(300);
    if (inject_reads != reads_before || inject_writes != writes_before) begin
      fail("cancelled injection issued a command");
    end
    if (u_lanes.flips_at(0, 0, 2, 7) != '0) fail("cancelled injection changed its word");

    // Aborted by a claim between its read and its write
    reads_before  = inject_reads;
    writes_before = inject_writes;
    start_injection(make_request(1, 0, MEMORY_LEAF, 9, bit_flip(4)));
    while (inject_reads == reads_before) @(posedge clk);
    walk_force[1][MEMORY_LEAF] <= 1'b1;
    idle_cycles(20);
    claim(1);
    expect_status("claim after the read", 3, 2);
    walk_force[1][MEMORY_LEAF] <= 1'b0;
    wait_released(1);
    finish_load(1, 100);
    idle_cycles(100);
    if (inject_writes != writes_before) fail("aborted injection wrote");
    if (u_lanes.flips_at(0, 1, LEAF_MEMORY, 9) != '0) fail("aborted injection changed its word");

    // Cancel in the cycle its RAM comes free
    reads_before  = inject_reads;
    writes_before = inject_writes;
    start_injection(make_request(1, 0, 4, 20, bit_flip(3)));
    while (inject_reads == reads_before) @(posedge clk);
    @(posedge clk);
    walk_force[1][4] <= 1'b1;
    idle_cycles(20);
    walk_force[1][4] <= 1'b0;
    inject_cancel <= 1'b1;
    @(posedge clk);
    inject_cancel <= 1'b0;
    expect_status("cancel as the RAM frees", 3, 2);
    idle_cycles(50);
    if (inject_writes != writes_before) fail("injection wrote in its cancel cycle");

    // Beside a sweep with write-backs queued: the read waits for the bank's reads and queues
    for (int address = 1; address < 12; address++) begin
      u_lanes.plant(0, 0, LEAF_MEMORY, position_expected[0] + model_addr_t'(20 + address), bit_flip(
                    2));
    end
    idle_cycles(25);
    flips_before = u_lanes.flips_at(last_lane, 0, 1, 3);
    reads_before = inject_reads;
    start_injection(make_request(0, last_lane, 1, 3, bit_flip(5)));
    while (inject_reads == reads_before) @(posedge clk);
    $display("[%0d] injection read %0d cycles after the bank's last sweep read", cycle,
             last_inject_read - last_sweep_read[0]);
    if (last_inject_read - last_sweep_read[0] < DRAIN)
      fail("injection read too soon after the sweep");
    expect_status("beside the sweep", 100, 0);
    idle_cycles(FANOUT_STAGES + 2);
    if (u_lanes.flips_at(last_lane, 0, 1, 3) != (flips_before ^ bit_flip(5))) begin
      fail("injection beside the sweep left the wrong word");
    end

    // The target RAM goes busy between the read and the write, as after a swap
    reads_before = inject_reads;
    start_injection(make_request(1, last_lane, 0, 15, bit_flip(28)));
    while (inject_reads == reads_before) @(posedge clk);
    walk_force[1][0] <= 1'b1;
    dones_before = dones;
    idle_cycles(200);
    if (dones != dones_before) fail("injection wrote to a busy RAM");
    walk_force[1][0] <= 1'b0;
    expect_status("after the swap", 20, 0);

    // The bank goes invalid while the injection waits
    walk_force[0][MEMORY_LEAF] <= 1'b1;
    start_injection(make_request(0, 0, MEMORY_LEAF, 77, bit_flip(0)));
    idle_cycles(10);
    bank_valid[0] <= 1'b0;
    expect_status("bank invalid", 3, 2);
    bank_valid[0] <= 1'b1;
    walk_force[0][MEMORY_LEAF] <= 1'b0;

    // The sweep finds the planted words and repairs the CEs
    clear_sweep_times();
    wait_both_sweeps(2);
    if (u_lanes.status_at(
            last_lane, 0, LEAF_MEMORY, 100
        ) != ECC_CLEAN || u_lanes.status_at(
            0, 1, 5, 300
        ) != ECC_CLEAN) begin
      fail("injected CE not repaired by the sweep");
    end
    if (u_lanes.status_at(0, 0, 3, 5) != ECC_UNCORRECTABLE) fail("injected UE changed");
    $display("[%0d] injections: %0d done, %0d refused, %0d aborted, %0d reports", cycle, dones,
             refusals, aborts, reports_seen);
    if (dones != 6 || refusals != ((NUM_LANES < MAX_LANES) ? 4 : 3) || aborts != 4) begin
      fail("injection status counts");
    end
  endtask

  // Everything at random; the scoreboard, the lane model and the properties check it
  task automatic test_random(input int run_cycles, input int claim_rate, input int inject_rate);
    int claim_left[NUM_BANKS];
    bit pending;
    int resets;
    for (int bank = 0; bank < NUM_BANKS; bank++) claim_left[bank] = 0;
    resets = 0;
    enable <= 1'b1;
    repeat (run_cycles) begin
      @(posedge clk);
      inject_start  <= 1'b0;
      inject_cancel <= 1'b0;

      // New traffic, enable and interval now and then
      if (chance(1) && chance(20)) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          case ($urandom_range(
              3
          ))
            0: set_walk(bank, WALK_IDLE);
            1: set_walk(bank, WALK_EVENTS, $urandom_range(100));
            2: set_walk(bank, WALK_RANDOM, $urandom_range(80));
            default: set_walk(bank, WALK_FULL);
          endcase
        end
        enable   <= chance(85);
        interval <= chance(70) ? '0 : SCRUB_INTERVAL_W'($urandom_range(3));
      end

      // Damage words
      if (chance(3)) begin
        int memory;
        int address;
        memory  = $urandom_range(NUM_MEMORIES - 1);
        address = $urandom_range(memory_words(memory_t'(memory)) - 1);
        u_lanes.plant($urandom_range(NUM_LANES - 1), $urandom_range(NUM_BANKS - 1),
                      memory_t'(memory), model_addr_t'(address), chance(80) ? bit_flip(
                      $urandom_range(NODE_W - 1)) : bit_flip(
                      $urandom_range(10), 11 + $urandom_range(10)));
      end

      // Loads
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (claim_left[bank] > 0) begin
          claim_left[bank]--;
          if (released[bank] && chance(5)) bank_valid[bank] <= 1'b0;
          if (claim_left[bank] == 0) begin
            load_claim[bank] <= 1'b0;
            bank_valid[bank] <= chance(95);
          end
        end else if (!load_claim[bank] && $urandom_range(9999) < claim_rate) begin
          load_claim[bank] <= 1'b1;
          claim_left[bank] = chance(20) ? $urandom_range(1, 8) : $urandom_range(20, 600);
        end else if (!bank_valid[bank] && chance(1)) begin
          bank_valid[bank] <= 1'b1;
        end
      end

      // Injections and cancels
      if ($urandom_range(9999) < inject_rate) begin
        inject_start <= 1'b1;
        inject_request <= make_request(
            $urandom_range(
                NUM_BANKS - 1
            ),
            $urandom_range(
                chance(95) ? NUM_LANES - 1 : MAX_LANES - 1
            ),
            $urandom_range(
                NUM_MEMORIES - 1
            ),
            $urandom_range(
                chance(90) ? 15 : SCRUB_POSITIONS - 1
            ),
            chance(
                50
            ) ? bit_flip(
                $urandom_range(NODE_W - 1)
            ) : bit_flip(
                $urandom_range(10), 11 + $urandom_range(10))
        );
      end
      pending = (u_dut.live_r != 1'b0);
      if (pending && chance(1) && chance(30)) inject_cancel <= 1'b1;

      // One reset in mid-traffic
      if (resets == 0 && cycle > run_cycles / 2) begin
        resets++;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        load_claim <= '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) claim_left[bank] = 0;
        $display("[%0d] reset in mid-traffic", cycle);
      end

      if (cycle % 50000 == 0) begin
        $display("[%0d] %0d sweeps, %0d reports, %0d releases, %0d injections done", cycle,
                 sweeps_expected[0] + sweeps_expected[1], reports_seen, releases, dones);
      end
    end
    inject_start <= 1'b0;
    inject_cancel <= 1'b0;
    load_claim <= '0;
    $display("[%0d] random: %0d sweep reads, %0d reports, %0d CE and %0d UE counts", cycle,
             sweep_reads, reports_seen, ce_counted, ue_counted);
    $display("[%0d] random: %0d flushes, %0d releases, %0d findings discarded", cycle, flushes,
             releases, findings_discarded);
    $display("[%0d] random: %0d write-backs, %0d dropped with their queue full", cycle,
             u_lanes.writebacks, u_lanes.dropped);
    $display("[%0d] random: injections %0d done, %0d refused, %0d aborted", cycle, dones, refusals,
             aborts);
    if (reports_seen < 20 || releases < 5 || dones < 3 || aborts < 2 || refusals < 2 ||
        findings_discarded < 1) begin
      fail("random run reached too few of the checked events");
    end
  endtask

  // Drop the bench prefix and a lane count suffix from a test name
  function automatic string base_name(input string full);
    string name;
    int last;
    name = full;
    if (name.len() > 6 && name.substr(0, 5) == "scrub_") name = name.substr(6, name.len() - 1);
    last = name.len() - 1;
    while (last > 0 && name[last] >= "0" && name[last] <= "9") last--;
    if (last > 0 && last < name.len() - 1 && name[last] == "_") name = name.substr(0, last - 1);
    return name;
  endfunction

  // Main sequence
  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", test)) test = "idle";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    name = base_name(test);
    void'($urandom(seed));
    $display("oph_tb_scrub: test %s, seed %0d, %0d lanes, result latency %0d, busy latency %0d",
             name, seed, NUM_LANES, RESULT_LATENCY, BUSY_LATENCY);
    failures = 0;
    prints = 0;
    cycle = 0;
    record_steps = 0;
    sweep_reads = 0;
    reports_seen = 0;
    ce_counted = 0;
    ue_counted = 0;
    findings_discarded = 0;
    both_found = 0;
    flushes = 0;
    releases = 0;
    inject_reads = 0;
    inject_writes = 0;
    dones = 0;
    refusals = 0;
    aborts = 0;
    last_inject_read = -1;
    last_inject_write = -1;
    last_inject_start = -1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      set_walk(bank, WALK_IDLE);
    end
    walk_force = '0;
    walk_generated = '0;

    // Reset, with both banks valid and the scrub off
    rst_n = 1'b0;
    enable = 1'b0;
    interval = '0;
    bank_valid = '1;
    load_claim = '0;
    inject_start = 1'b0;
    inject_request = '0;
    inject_cancel = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    idle_cycles(3);

    case (name)
      "idle": test_idle();
      "walk": test_walk();
      "findings": test_findings();
      "interval": test_interval();
      "claim": test_claim();
      "inject": test_inject();
      "random": test_random(300000, 3, 20);
      "formal_scrub": test_random(150000, 10, 60);
      default: $fatal(1, "unknown test %s", name);
    endcase

    idle_cycles(DRAIN + 5);
    if (u_lanes.faults != 0) fail($sformatf("%0d faults in the lane model", u_lanes.faults));
    if (failures == 0) begin
      $display("[%0d] TEST PASSED", cycle);
    end else begin
      $display("[%0d] TEST FAILED, %0d checks failed", cycle, failures);
    end
    $finish;
  end

endmodule
