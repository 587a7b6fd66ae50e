// Engine unit testbench

module oph_tb_engine
  import oph_pkg::*;
  import oph_tb_engine_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_REDUCED,
  parameter bit ENGINE_ID = 1'b1
);

  localparam int LOAD_W = load_data_width(NUM_LANES);
  localparam int READBACK_LIMIT = 2100;
  localparam int FLIP_MARGIN = 4;
  localparam int DRAIN_LIMIT = ENGINE_STAGES + 32;
  localparam int ERROR_PRINT_LIMIT = 40;
  localparam int PROGRESS_EVENTS = 200;

  // DUT ports
  logic i_clk;
  logic i_rst_n;
  logic i_stage_we;
  logic [BEAT_W-1:0] i_stage_beat;
  logic [AXIS_DATA_W-1:0] i_stage_data;
  logic [FEATURES_PER_BEAT-1:0] i_stage_invalid;
  logic i_start;
  region_t i_start_region;
  seq_t i_start_seq;
  bank_t i_start_bank;
  logic o_result_valid;
  engine_result_t o_result;
  logic o_perr_valid;
  parity_report_t o_perr;
  bank_t i_load_bank;
  logic i_load_clear;
  logic i_load_we;
  load_section_e i_load_section;
  logic [LEVEL_W-1:0] i_load_level;
  model_addr_t i_load_addr;
  logic [LOAD_W-1:0] i_load_data;
  logic i_readback_start;
  logic o_readback_done;
  logic o_readback_mismatch;
  logic o_readback_parity_err;

  oph_engine #(
    .NUM_LANES(NUM_LANES),
    .ENGINE_ID(ENGINE_ID)
  ) u_dut (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_stage_we           (i_stage_we),
    .i_stage_beat         (i_stage_beat),
    .i_stage_data         (i_stage_data),
    .i_stage_invalid      (i_stage_invalid),
    .i_start              (i_start),
    .i_start_region       (i_start_region),
    .i_start_seq          (i_start_seq),
    .i_start_bank         (i_start_bank),
    .o_result_valid       (o_result_valid),
    .o_result             (o_result),
    .o_perr_valid         (o_perr_valid),
    .o_perr               (o_perr),
    .i_load_bank          (i_load_bank),
    .i_load_clear         (i_load_clear),
    .i_load_we            (i_load_we),
    .i_load_section       (i_load_section),
    .i_load_level         (i_load_level),
    .i_load_addr          (i_load_addr),
    .i_load_data          (i_load_data),
    .i_readback_start     (i_readback_start),
    .o_readback_done      (o_readback_done),
    .o_readback_mismatch  (o_readback_mismatch),
    .o_readback_parity_err(o_readback_parity_err)
  );

  // Clock
  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  // Test state
  int unsigned seed;
  string test_name;
  int errors;
  int results_checked;
  int events_started;
  int readbacks_checked;
  int events_lost;
  longint cycle;
  longint watchdog_limit;
  int test_bank;

  // Expected results in start order
  typedef struct packed {
    logic parity;
    logic check_scores;
    bank_t bank;
    region_t region;
    seq_t seq;
    scores_t scores;
    logic [31:0] index;
  } expect_t;

  expect_t expect_queue[$];
  longint start_queue[$];
  parity_report_t perr_expected[$];
  parity_report_t perr_seen[$];

  // Event plan of one stream
  typedef struct packed {
    event_t data;
    bank_t bank;
    logic [31:0] start;
    logic parity;
    logic check_scores;
  } plan_t;

  typedef struct packed {
    logic [BEAT_W-1:0] beat;
    logic [AXIS_DATA_W-1:0] data;
    logic [FEATURES_PER_BEAT-1:0] invalid;
  } stage_write_t;

  typedef struct packed {
    logic [31:0] cycle;
    bank_t bank;
    logic [31:0] lane;
    logic [31:0] memory;
    logic [31:0] address;
    logic [31:0] bit_index;
  } flip_t;

  typedef struct packed {
    logic [31:0] lane;
    logic [31:0] memory;
    logic [31:0] address;
  } word_ref_t;

  // One model per bank; the version 1.0 tests work through model, the bank under test
  oph_tb_engine_model models[NUM_BANKS];
  oph_tb_engine_model model;
  plan_t plan[$];
  stage_write_t write_at[int];
  int start_at[int];
  flip_t flip_queue[$];

  // Stream and readback observation
  longint last_start_cycle;
  bit readback_active;
  longint readback_start_cycle;
  int readback_done_count;
  bit readback_mismatch_seen;
  bit readback_parity_seen;

  // Report a failed check
  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $error("[cycle %0d] %s", cycle, message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("[cycle %0d] further errors are counted but not printed", cycle);
    end
  endfunction

  function automatic string report_text(input parity_report_t report);
    return $sformatf(
      "engine %0d bank %0d lane %0d memory %0d address %0d seq 0x%08h",
      report.engine,
      report.bank,
      report.lane,
      report.memory,
      report.address,
      report.seq
    );
  endfunction

  // Backdoor access to the model RAMs
  int backdoor_bank;
  int backdoor_lane;
  int backdoor_memory;
  int backdoor_address;
  int backdoor_bit;
  logic [NODE_W-1:0] backdoor_word;
  bit backdoor_ack;
  event backdoor_flip_request;
  event backdoor_read_request;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_backdoor
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
      for (genvar level = 0; level < DEPTH; level++) begin : gen_level
        always @(backdoor_flip_request) begin
          if (backdoor_bank == bank && backdoor_lane == lane && backdoor_memory == level) begin
            u_dut.gen_lane[lane].u_lane.gen_level[level].gen_bank[bank].u_ram.backdoor_flip(
              backdoor_address, backdoor_bit);
            backdoor_ack = 1'b1;
          end
        end

        always @(backdoor_read_request) begin
          if (backdoor_bank == bank && backdoor_lane == lane && backdoor_memory == level) begin
            backdoor_word =
              u_dut.gen_lane[lane].u_lane.gen_level[level].gen_bank[bank].u_ram.backdoor_read(
              backdoor_address);
            backdoor_ack = 1'b1;
          end
        end
      end

      always @(backdoor_flip_request) begin
        if (backdoor_bank == bank && backdoor_lane == lane && backdoor_memory == MEMORY_LEAF) begin
          u_dut.gen_lane[lane].u_leaf.gen_bank[bank].u_ram.backdoor_flip(backdoor_address,
                                                                         backdoor_bit);
          backdoor_ack = 1'b1;
        end
      end

      always @(backdoor_read_request) begin
        if (backdoor_bank == bank && backdoor_lane == lane && backdoor_memory == MEMORY_LEAF) begin
          backdoor_word = NODE_W'(
              u_dut.gen_lane[lane].u_leaf.gen_bank[bank].u_ram.backdoor_read(backdoor_address));
          backdoor_ack = 1'b1;
        end
      end
    end
  end

  task automatic backdoor_flip(input int bank, input int lane, input int memory, input int address,
                               input int bit_index);
    backdoor_bank = bank;
    backdoor_lane = lane;
    backdoor_memory = memory;
    backdoor_address = address;
    backdoor_bit = bit_index;
    backdoor_ack = 1'b0;
    ->backdoor_flip_request;
    wait (backdoor_ack == 1'b1);
  endtask

  task automatic backdoor_read(input int bank, input int lane, input int memory, input int address,
                               output logic [NODE_W-1:0] word);
    backdoor_bank = bank;
    backdoor_lane = lane;
    backdoor_memory = memory;
    backdoor_address = address;
    backdoor_ack = 1'b0;
    ->backdoor_read_request;
    wait (backdoor_ack == 1'b1);
    word = backdoor_word;
  endtask

  // Result, parity and readback monitor
  function automatic void check_result();
    string   message;
    expect_t expected;
    longint  started;
    if (expect_queue.size() == 0 || start_queue.size() == 0) begin
      fail("o_result_valid with no event outstanding");
      return;
    end
    expected = expect_queue.pop_front();
    started  = start_queue.pop_front();
    if (cycle - started != ENGINE_STAGES) begin
      fail($sformatf(
           "event %0d: result %0d cycles after i_start, expected %0d",
           expected.index,
           cycle - started,
           ENGINE_STAGES
           ));
    end
    if (o_result.bank !== expected.bank) begin
      fail($sformatf(
           "event %0d: bank %0d, expected %0d", expected.index, o_result.bank, expected.bank));
    end
    if (o_result.region !== expected.region) begin
      fail($sformatf(
           "event %0d: region %0d, expected %0d", expected.index, o_result.region, expected.region
           ));
    end
    if (o_result.seq !== expected.seq) begin
      fail($sformatf(
           "event %0d: seq 0x%08h, expected 0x%08h", expected.index, o_result.seq, expected.seq));
    end
    if (o_result.parity_error !== expected.parity) begin
      fail($sformatf(
           "event %0d seq 0x%08h: parity flag %b, expected %b",
           expected.index,
           expected.seq,
           o_result.parity_error,
           expected.parity
           ));
    end
    if (expected.check_scores && o_result.scores !== expected.scores) begin
      message = $sformatf(
        "event %0d seq 0x%08h bank %0d region %0d",
        expected.index,
        expected.seq,
        expected.bank,
        expected.region
      );
      fail({
           message,
           ": scores",
           scores_text(o_result.scores),
           ", expected",
           scores_text(expected.scores)
           });
    end
    results_checked++;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      events_lost += start_queue.size();
      start_queue.delete();
      expect_queue.delete();
    end else begin
      if ($isunknown({o_result_valid, o_perr_valid, o_readback_done})) begin
        fail("engine control output unknown after reset");
      end
      if (i_start) begin
        start_queue.push_back(cycle);
      end
      if (o_result_valid === 1'b1) begin
        check_result();
      end
      if (start_queue.size() > 0 && cycle - start_queue[0] > ENGINE_STAGES) begin
        fail($sformatf(
             "no o_result_valid %0d cycles after i_start (event %0d)",
             ENGINE_STAGES,
             expect_queue.size() > 0 ? expect_queue[0].index : -1
             ));
        void'(start_queue.pop_front());
        if (expect_queue.size() > 0) void'(expect_queue.pop_front());
      end
      if (o_perr_valid === 1'b1) begin
        perr_seen.push_back(o_perr);
      end
      if (o_readback_done === 1'b1) begin
        if (!readback_active) begin
          fail("o_readback_done with no readback started");
        end else if (cycle - readback_start_cycle > READBACK_LIMIT) begin
          fail($sformatf(
               "o_readback_done %0d cycles after i_readback_start, limit %0d",
               cycle - readback_start_cycle,
               READBACK_LIMIT
               ));
        end
        readback_active = 1'b0;
        readback_mismatch_seen = o_readback_mismatch;
        readback_parity_seen = o_readback_parity_err;
        readback_done_count++;
      end
      if (i_readback_start) begin
        readback_active = 1'b1;
        readback_start_cycle = cycle;
      end
    end
    cycle++;
  end

  // Cycle watchdog
  initial begin
    forever begin
      @(posedge i_clk);
      if (cycle > watchdog_limit) begin
        $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
      end
    end
  end

  // Drive every input to its idle value
  // The load bank keeps its value, because a load may still run beside the events.
  task automatic idle_event_inputs();
    i_stage_we = 1'b0;
    i_stage_beat = '0;
    i_stage_data = '0;
    i_stage_invalid = '0;
    i_start = 1'b0;
    i_start_region = '0;
    i_start_seq = '0;
    i_start_bank = '0;
  endtask

  task automatic idle_load_inputs();
    i_load_clear = 1'b0;
    i_load_we = 1'b0;
    i_load_section = SECTION_BIAS;
    i_load_level = '0;
    i_load_addr = '0;
    i_load_data = '0;
    i_readback_start = 1'b0;
  endtask

  task automatic idle_inputs();
    idle_event_inputs();
    idle_load_inputs();
  endtask

  task automatic apply_reset();
    @(negedge i_clk);
    idle_inputs();
    i_rst_n = 1'b0;
    repeat (8) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (4) @(negedge i_clk);
  endtask

  // Load bus
  task automatic load_write(input load_section_e section, input int level, input int address,
                            input logic [LOAD_W-1:0] data, input int gap_percent);
    while (gap_percent > 0) begin
      if (!chance(gap_percent)) break;
      i_load_we   = 1'b0;
      i_load_data = LOAD_W'({$urandom, $urandom, $urandom, $urandom});
      @(negedge i_clk);
    end
    i_load_we = 1'b1;
    i_load_section = section;
    i_load_level = LEVEL_W'(level);
    i_load_addr = model_addr_t'(address);
    i_load_data = data;
    @(negedge i_clk);
  endtask

  task automatic load_model(input int bank, input string label, input int gap_percent);
    logic [LOAD_W-1:0] data;
    int field;
    int writes;
    longint first_cycle;
    oph_tb_engine_model source;
    source = models[bank];
    $display("[cycle %0d] load %s into bank %0d: %0d lanes, write gaps %0d%%", cycle, label, bank,
             NUM_LANES, gap_percent);
    first_cycle = cycle;
    writes = 0;
    i_load_bank = bank_t'(bank);
    i_load_clear = 1'b1;
    @(negedge i_clk);
    i_load_clear = 1'b0;
    @(negedge i_clk);

    // Write the bias beats
    for (int beat = 0; beat < BIAS_BEATS; beat++) begin
      data = '0;
      for (int position = 0; position < 4; position++) begin
        field = 4 * beat + position;
        data[32*position+:32] = source.bias_table[field/NUM_CLASSES][field%NUM_CLASSES];
      end
      load_write(SECTION_BIAS, 0, beat, data, gap_percent);
      writes++;
    end

    // Write the slot tags
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      data = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        data[8*slot+:8] = source.tag_table[lane][slot];
      end
      load_write(SECTION_TAG, 0, lane, data, gap_percent);
      writes++;
    end

    // Write the node vectors
    for (int level = 0; level < DEPTH; level++) begin
      for (int address = 0; address < level_words(level); address++) begin
        data = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          data[NODE_W*lane+:NODE_W] = node_with_parity(source.node_table[lane][level][address]);
        end
        load_write(SECTION_NODE, level, address, data, gap_percent);
        writes++;
      end
    end

    // Write the leaf vectors
    for (int address = 0; address < LEAF_WORDS; address++) begin
      data = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        data[NODE_W*lane+:LEAF_WORD_W] = leaf_with_parity(source.leaf_table[lane][address]);
      end
      load_write(SECTION_LEAF, 0, address, data, gap_percent);
      writes++;
    end

    i_load_we = 1'b0;
    i_load_data = '0;
    i_load_addr = '0;
    i_load_level = '0;
    @(negedge i_clk);
    $display("[cycle %0d] load %s into bank %0d: %0d writes in %0d cycles", cycle, label, bank,
             writes, cycle - first_cycle);
  endtask

  // Readback with expected flags (0 or 1, -1 for either)
  task automatic readback(input int bank, input string label, input int expect_mismatch,
                          input int expect_parity);
    int done_before;
    int waited;
    done_before = readback_done_count;
    @(negedge i_clk);
    i_load_bank = bank_t'(bank);
    i_readback_start = 1'b1;
    @(negedge i_clk);
    i_readback_start = 1'b0;
    waited = 0;
    while (readback_done_count == done_before && waited < READBACK_LIMIT + 8) begin
      @(negedge i_clk);
      waited++;
    end
    if (readback_done_count == done_before) begin
      fail($sformatf("readback %s: no o_readback_done within %0d cycles", label, READBACK_LIMIT));
      readback_active = 1'b0;
      return;
    end
    $display(
      "[cycle %0d] readback %s of bank %0d: done after %0d cycles, mismatch %b, parity error %b",
      cycle, label, bank, waited + 1, readback_mismatch_seen, readback_parity_seen);
    if (expect_mismatch >= 0 && readback_mismatch_seen != expect_mismatch[0]) begin
      fail($sformatf(
           "readback %s: o_readback_mismatch %b, expected %0d",
           label,
           readback_mismatch_seen,
           expect_mismatch
           ));
    end
    if (expect_parity >= 0 && readback_parity_seen != expect_parity[0]) begin
      fail($sformatf(
           "readback %s: o_readback_parity_err %b, expected %0d",
           label,
           readback_parity_seen,
           expect_parity
           ));
    end
    readbacks_checked++;
    repeat (2) @(negedge i_clk);
  endtask

  task automatic load_and_verify(input int bank, input string label, input int gap_percent);
    load_model(bank, label, gap_percent);
    readback(bank, label, 0, 0);
  endtask

  seq_t next_seq;

  task automatic start_sequence_numbers();
    next_seq = chance(50) ? seq_t'($urandom) : seq_t'(32'hFFFF_FF00 + $urandom_range(255, 0));
    $display("sequence numbers start at 0x%08h", next_seq);
  endtask

  task automatic plan_clear();
    plan.delete();
    write_at.delete();
    start_at.delete();
    flip_queue.delete();
  endtask

  // Events go to the bank under test unless a bank is given
  task automatic plan_add(input event_t event_data, input int gap, input int bank = -1);
    plan_t entry;
    entry.data = event_data;
    entry.bank = bank_t'((bank < 0) ? test_bank : bank);
    entry.data.seq = next_seq;
    next_seq = next_seq + 2;
    entry.start = (plan.size() == 0) ? 32'(gap) : plan[$].start + 32'(gap);
    entry.parity = 1'b0;
    entry.check_scores = 1'b1;
    plan.push_back(entry);
  endtask

  function automatic stage_write_t beat_of(input event_t event_data, input int beat);
    stage_write_t write;
    write.beat = BEAT_W'(beat);
    for (int position = 0; position < FEATURES_PER_BEAT; position++) begin
      write.data[FEATURE_W*position+:FEATURE_W] = event_data.value[FEATURES_PER_BEAT*beat+position];
      write.invalid[position] = event_data.invalid[FEATURES_PER_BEAT*beat+position];
    end
    return write;
  endfunction

  // Place the staging writes of every planned event
  task automatic plan_schedule(input bit spread, input int garbage_percent);
    int window_low;
    int window_high;
    int needed;
    int garbage;
    int available;
    int picked[$];
    stage_write_t write;
    for (int index = 0; index < plan.size(); index++) begin
      window_low  = (index == 0) ? 0 : int'(plan[index-1].start) + EVENT_SLOT_CYCLES;
      window_high = int'(plan[index].start) - 1;
      available   = window_high - window_low + 1;
      if (available < BEATS_PER_EVENT - 1) begin
        $fatal(1, "plan: event %0d has %0d cycles for its staging writes", index, available);
      end
      garbage = 0;
      if (chance(garbage_percent) && available >= BEATS_PER_EVENT) begin
        garbage = random_range(
          1, (available - BEATS_PER_EVENT + 1 > 4) ? 4 : available - BEATS_PER_EVENT + 1);
      end
      needed = BEATS_PER_EVENT - 1 + garbage;
      picked.delete();
      if (!spread) begin
        for (int offset = needed; offset > 0; offset--) begin
          picked.push_back(window_high - offset + 1);
        end
      end else begin
        for (int position = window_low; position <= window_high && needed > 0; position++) begin
          if (random_range(0, window_high - position) < needed) begin
            picked.push_back(position);
            needed--;
          end
        end
      end
      for (int write_index = 0; write_index < picked.size(); write_index++) begin
        if (write_index < garbage) begin
          write.beat = BEAT_W'($urandom);
          write.data = {$urandom, $urandom, $urandom, $urandom};
          write.invalid = FEATURES_PER_BEAT'($urandom);
        end else begin
          write = beat_of(plan[index].data, write_index - garbage);
        end
        write_at[picked[write_index]] = write;
      end
      write_at[int'(plan[index].start)] = beat_of(plan[index].data, BEATS_PER_EVENT - 1);
      start_at[int'(plan[index].start)] = index;
    end
  endtask

  task automatic plan_fixed_gap(input int count, input int gap, input int invalid_percent);
    for (int index = 0; index < count; index++) begin
      plan_add(model.random_event(random_range(0, NUM_REGIONS - 1), invalid_percent, 30, 4, 20),
               (index == 0) ? 16 : gap);
    end
  endtask

  // Flip scheduling: flip at the event's start, restore once its result is out
  task automatic schedule_flip(input int index, input int bank, input int lane, input int memory,
                               input int address, input int bit_index);
    flip_t flip;
    int position;
    flip.bank = bank_t'(bank);
    flip.lane = lane;
    flip.memory = memory;
    flip.address = address;
    flip.bit_index = bit_index;
    for (int pass = 0; pass < 2; pass++) begin
      flip.cycle = plan[index].start + ((pass == 0) ? 0 : ENGINE_STAGES + 2);
      position   = 0;
      while (position < flip_queue.size() && flip_queue[position].cycle <= flip.cycle) position++;
      flip_queue.insert(position, flip);
    end
  endtask

  // Tell whether no other event of the bank near the target reads a word of that bank
  function automatic bit word_private_in(input int index, input int bank, input int lane,
                                         input int memory, input int address);
    longint distance;
    for (int other = 0; other < plan.size(); other++) begin
      distance = longint'(plan[other].start) - longint'(plan[index].start);
      if (distance < 0) distance = -distance;
      if (other != index && int'(plan[other].bank) == bank
          && distance <= ENGINE_STAGES + FLIP_MARGIN
          && models[bank].reads_word(
          plan[other].data, lane, memory, address
        )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit word_private(input int index, input int lane, input int memory,
                                      input int address);
    return word_private_in(index, int'(plan[index].bank), lane, memory, address);
  endfunction

  function automatic int read_address(input int index, input int lane, input int slot,
                                      input int memory);
    return models[plan[index].bank].read_address(plan[index].data, lane, slot, memory);
  endfunction

  // Find a slot whose word the target alone reads, -1 when there is none
  function automatic int private_slot(input int index, input int lane, input int memory);
    int first;
    int slot;
    first = random_range(0, NUM_SLOTS - 1);
    for (int step = 0; step < NUM_SLOTS; step++) begin
      slot = (first + step) % NUM_SLOTS;
      if (word_private(index, lane, memory, read_address(index, lane, slot, memory))) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // Expected parity reports of one event from its flipped words
  task automatic expect_reports(input int index, input word_ref_t words[$]);
    parity_report_t report;
    int best;
    int slot;
    for (slot = 0; slot < NUM_SLOTS; slot++) begin
      best = -1;
      for (int word = 0; word < words.size(); word++) begin
        if (read_address(
            index, words[word].lane, slot, words[word].memory
          ) == int'(words[word].address)) begin
          if (best < 0 || words[word].lane < words[best].lane ||
              (words[word].lane == words[best].lane && words[word].memory < words[best].memory))
            best = word;
        end
      end
      if (best >= 0) begin
        report.engine = ENGINE_ID;
        report.bank = plan[index].bank;
        report.lane = lane_index_t'(words[best].lane);
        report.memory = memory_t'(words[best].memory);
        report.address = model_addr_t'(words[best].address);
        report.seq = plan[index].data.seq;
        perr_expected.push_back(report);
        $display("  expect report: %s", report_text(report));
      end
    end
    plan[index].parity = 1'b1;
  endtask

  // Drive the planned stream cycle by cycle and wait for its results
  task automatic run_stream(input string label, input int stop_step);
    int last_cycle;
    int index;
    int waited;
    expect_t expected;
    flip_t flip;
    longint first_cycle;
    last_cycle = 0;
    if (plan.size() > 0) last_cycle = int'(plan[$].start);
    if (flip_queue.size() > 0 && int'(flip_queue[$].cycle) > last_cycle) begin
      last_cycle = int'(flip_queue[$].cycle);
    end
    first_cycle = cycle;
    $display("[cycle %0d] stream %s: %0d events over %0d cycles, %0d backdoor flips", cycle, label,
             plan.size(), last_cycle + 1, flip_queue.size());
    for (int step = 0; step <= last_cycle; step++) begin
      if (stop_step >= 0 && step > stop_step) begin
        $display("[cycle %0d] stream %s: stopped after %0d events", cycle, label, events_started);
        return;
      end
      @(negedge i_clk);
      if (write_at.exists(step)) begin
        i_stage_we = 1'b1;
        i_stage_beat = write_at[step].beat;
        i_stage_data = write_at[step].data;
        i_stage_invalid = write_at[step].invalid;
      end else begin
        i_stage_we = 1'b0;
        i_stage_beat = BEAT_W'($urandom);
        i_stage_data = {$urandom, $urandom, $urandom, $urandom};
        i_stage_invalid = FEATURES_PER_BEAT'($urandom);
      end
      if (start_at.exists(step)) begin
        index = start_at[step];
        i_start = 1'b1;
        i_start_region = plan[index].data.region;
        i_start_seq = plan[index].data.seq;
        i_start_bank = plan[index].bank;
        last_start_cycle = cycle;
        expected.parity = plan[index].parity;
        expected.check_scores = plan[index].check_scores;
        expected.bank = plan[index].bank;
        expected.region = plan[index].data.region;
        expected.seq = plan[index].data.seq;
        expected.scores = models[plan[index].bank].expected_scores(plan[index].data);
        expected.index = 32'(index);
        expect_queue.push_back(expected);
        events_started++;
        if ((index + 1) % PROGRESS_EVENTS == 0) begin
          $display("[cycle %0d] stream %s: %0d of %0d events started, %0d results checked", cycle,
                   label, index + 1, plan.size(), results_checked);
        end
      end else begin
        i_start = 1'b0;
        i_start_region = region_t'($urandom);
        i_start_seq = seq_t'($urandom);
        i_start_bank = bank_t'($urandom);
      end
      while (flip_queue.size() > 0 && int'(flip_queue[0].cycle) == step) begin
        flip = flip_queue.pop_front();
        backdoor_flip(int'(flip.bank), flip.lane, flip.memory, flip.address, flip.bit_index);
      end
    end
    @(negedge i_clk);
    idle_event_inputs();

    // Wait for the last results
    waited = 0;
    while ((expect_queue.size() > 0 || start_queue.size() > 0) && waited < DRAIN_LIMIT) begin
      @(negedge i_clk);
      waited++;
    end
    if (expect_queue.size() > 0) begin
      fail($sformatf("stream %s: %0d results missing at the end", label, expect_queue.size()));
      expect_queue.delete();
      start_queue.delete();
    end
    repeat (16) @(negedge i_clk);
    check_reports(label);
    $display("[cycle %0d] stream %s: done in %0d cycles, %0d results checked so far", cycle, label,
             cycle - first_cycle, results_checked);
  endtask

  // Compare parity reports as multisets
  task automatic check_reports(input string label);
    int found;
    parity_report_t leftover[$];
    leftover = perr_seen;
    for (int expected = 0; expected < perr_expected.size(); expected++) begin
      found = -1;
      for (int seen = 0; seen < leftover.size(); seen++) begin
        if (leftover[seen] === perr_expected[expected]) begin
          found = seen;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "stream %s: parity report missing: %s", label, report_text(perr_expected[expected])));
      end else begin
        leftover.delete(found);
      end
    end
    foreach (leftover[seen]) begin
      fail($sformatf("stream %s: unexpected parity report: %s", label, report_text(leftover[seen])
           ));
    end
    if (perr_expected.size() > 0) begin
      $display("stream %s: %0d parity reports seen, %0d expected", label, perr_seen.size(),
               perr_expected.size());
    end
    perr_seen.delete();
    perr_expected.delete();
  endtask

  // Tests

  task automatic test_random(input int count);
    int gap;
    watchdog_limit = cycle + 100_000 + 64 * longint'(count);
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "random model", 10);
    plan_clear();
    for (int index = 0; index < count; index++) begin
      gap = chance(70) ? 16 : random_range(17, 48);
      plan_add(model.random_event(random_range(0, NUM_REGIONS - 1), 8, 30, 4, 20), gap);
    end
    plan_schedule(1'b1, 10);
    run_stream("random", -1);
  endtask

  task automatic test_threshold_equal(input int count);
    longint equal_count;
    longint decisions;
    start_sequence_numbers();
    model.make_random_model(85, 100, 2);
    load_and_verify(test_bank, "pooled thresholds", 0);
    plan_clear();
    equal_count = 0;
    for (int index = 0; index < count; index++) begin
      plan_add(model.random_event(index % NUM_REGIONS, 2, 100, 2, 5), 16);
      equal_count += model.equal_decisions(plan[$].data);
    end
    decisions = longint'(count) * NUM_LANES * NUM_SLOTS * DEPTH;
    $display("node decisions on an equal feature: %0d of %0d", equal_count, decisions);
    if (equal_count * 4 < decisions) begin
      fail("too few node decisions on a feature equal to its threshold");
    end
    plan_schedule(1'b0, 0);
    run_stream("threshold_equal", -1);
  endtask

  task automatic test_all_invalid(input int count);
    event_t event_data;
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "random model", 0);
    plan_clear();
    for (int index = 0; index < count; index++) begin
      event_data = model.random_event(random_range(0, NUM_REGIONS - 1), 0, 0, 4, 0);
      event_data.invalid = '1;
      plan_add(event_data, chance(80) ? 16 : random_range(17, 40));
    end
    plan_schedule(1'b1, 0);
    run_stream("all_invalid", -1);
  endtask

  task automatic saturate_phase(input string label, input int count);
    load_and_verify(test_bank, label, 0);
    plan_clear();
    for (int index = 0; index < count; index++) begin
      plan_add(model.random_event(index % NUM_REGIONS, 8, 30, 4, 20), 16);
    end
    plan_schedule(1'b0, 0);
    run_stream(label, -1);
  endtask

  task automatic test_saturate(input int count);
    longint maximum;
    longint minimum;
    longint positive;
    longint negative;
    int trees;
    string sign;
    string bias;
    maximum = longint'(SCORE_MAX);
    minimum = longint'(SCORE_MIN);
    start_sequence_numbers();

    // Spread classes, sign by class, rails and edges in region 0
    model.make_full_scale_model(0, 0, 3);
    trees = 2 * NUM_LANES;
    positive = longint'(trees) * 32767;
    negative = -longint'(trees) * 32768;
    model.set_bias(0, 0, maximum);
    model.set_bias(0, 1, minimum);
    model.set_bias(0, 2, maximum - positive);
    model.set_bias(0, 3, minimum - negative);
    model.set_bias(0, 4, maximum - positive + 1);
    model.set_bias(0, 5, minimum - negative - 1);
    model.set_bias(0, 6, minimum);
    model.set_bias(0, 7, maximum);
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      model.set_bias(1, class_index, maximum);
      model.set_bias(2, class_index, minimum);
      model.set_bias(3, class_index, (class_index % 2 == 0) ? maximum : minimum);
    end
    saturate_phase("full scale by class", count);

    // Either sign per leaf against both rails
    model.make_full_scale_model(0, 0, 2);
    for (int region = 0; region < NUM_REGIONS; region++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        model.set_bias(region, class_index, (class_index < 4) ? maximum : minimum);
      end
    end
    saturate_phase("full scale mixed", count);

    // One class, two regions one step either side of the upper rail
    model.make_full_scale_model(1, 1, 0);
    trees = 8 * NUM_LANES;
    positive = longint'(trees) * 32767;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        model.set_bias(region, class_index, (class_index % 2 == 0) ? maximum : minimum);
      end
    end
    model.set_bias(0, 0, maximum - positive);
    model.set_bias(1, 0, maximum - positive + 1);
    saturate_phase("upper rail edge", count);

    // The same at the lower rail
    model.make_full_scale_model(1, 1, 1);
    negative = -longint'(trees) * 32768;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        model.set_bias(region, class_index, (class_index % 2 == 0) ? minimum : maximum);
      end
    end
    model.set_bias(0, 0, minimum - negative);
    model.set_bias(1, 0, minimum - negative - 1);
    saturate_phase("lower rail edge", count);

    // Every tree in one class without bias, then with the bias at the rail
    for (int variant = 0; variant < 4; variant++) begin
      model.make_full_scale_model(1, 0, variant % 2);
      for (int region = 0; region < NUM_REGIONS; region++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          model.set_bias(region, class_index, 0);
        end
      end
      if (variant >= 2) begin
        model.set_bias(0, 0, (variant % 2 == 0) ? maximum : minimum);
      end
      sign = (variant % 2 == 0) ? "positive" : "negative";
      bias = (variant >= 2) ? "at the rail" : "zero";
      saturate_phase($sformatf("one class %s, bias %s", sign, bias), count);
    end
  endtask

  task automatic test_regions(input int count);
    int contributing[NUM_REGIONS];
    slot_tag_t tag;
    start_sequence_numbers();
    model.make_random_model(70, 50, 4);

    // Leave no enabled slot in region 3
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        tag = model.tag_of(lane, slot);
        if (tag.model == 2'd3) model.tag_table[lane][slot][0] = 1'b0;
        tag = model.tag_of(lane, slot);
        if (tag.enable) contributing[tag.model]++;
      end
    end
    for (int region = 0; region < NUM_REGIONS; region++) begin
      $display("region %0d: %0d enabled slots", region, contributing[region]);
    end
    load_and_verify(test_bank, "regions model", 0);
    plan_clear();
    for (int index = 0; index < count; index++) begin
      plan_add(model.random_event(
               chance(50) ? index % NUM_REGIONS : random_range(0, NUM_REGIONS - 1), 8, 30, 4, 20),
               chance(80) ? 16 : random_range(17, 40));
    end
    plan_schedule(1'b1, 0);
    run_stream("regions", -1);
  endtask

  task automatic test_back_to_back(input int count);
    int region;
    int previous;
    int differing;
    scores_t current;
    scores_t previous_scores;
    longint pairs_all_differ;
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);

    // Keep the first slot out of most events
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      case (lane % 3)
        0: model.tag_table[lane][0][0] = 1'b0;
        1: model.tag_table[lane][0] = tag_byte(1'b1, 1, random_range(0, NUM_CLASSES - 1), 2'b00);
        default: model.tag_table[lane][0] = tag_byte(chance(50), random_range(1, 3), 0, 2'b11);
      endcase
    end
    load_and_verify(test_bank, "back to back model", 0);
    plan_clear();
    previous = -1;
    pairs_all_differ = 0;
    for (int index = 0; index < count; index++) begin
      region = random_range(0, NUM_REGIONS - 1);
      if (region == previous && chance(75)) region = (region + 1) % NUM_REGIONS;
      plan_add(model.random_event(region, 8, 30, 4, 20), 16);
      current = model.expected_scores(plan[$].data);
      if (index > 0) begin
        differing = 0;
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (current[class_index] != previous_scores[class_index]) differing++;
        end
        if (differing == NUM_CLASSES) pairs_all_differ++;
      end
      previous_scores = current;
      previous = region;
    end
    $display("consecutive events differing in every class: %0d of %0d", pairs_all_differ,
             count - 1);
    if (pairs_all_differ * 2 < count - 1) fail("too few consecutive events with differing sums");
    plan_schedule(1'b0, 0);
    run_stream("back_to_back", -1);
  endtask

  task automatic test_sparse(input int count);
    int gap;
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "sparse model", 30);
    plan_clear();
    for (int index = 0; index < count; index++) begin
      gap = chance(20) ? 16 : random_range(17, chance(10) ? 400 : 60);
      plan_add(model.random_event(random_range(0, NUM_REGIONS - 1), 8, 30, 4, 20), gap);
    end
    plan_schedule(1'b1, 40);
    run_stream("sparse", -1);
  endtask

  // Flip one word read by one event and check its flag and report
  task automatic inject_single(input int index, input int lane, input int memory,
                               input bit data_bit, input string label);
    int slot;
    int address;
    int bit_index;
    word_ref_t words[$];
    slot = private_slot(index, lane, memory);
    if (slot < 0) begin
      fail(
        $sformatf(
        "parity %s: no word of lane %0d memory %0d private to event %0d", label, lane, memory, index
        ));
      return;
    end
    address = read_address(index, lane, slot, memory);
    if (memory == MEMORY_LEAF) begin
      bit_index = data_bit ? random_range(0, LEAF_W - 1) : LEAF_PARITY_BIT;
    end else begin
      bit_index = data_bit ? random_range(0, NODE_W - 2) : NODE_PARITY_BIT;
    end
    $display("parity %s: event %0d seq 0x%08h, lane %0d memory %0d slot %0d address %0d bit %0d",
             label, index, plan[index].data.seq, lane, memory, slot, address, bit_index);
    schedule_flip(index, int'(plan[index].bank), lane, memory, address, bit_index);
    words.push_back('{lane: lane, memory: memory, address: address});
    expect_reports(index, words);

    // Leave scores unchecked once a data bit changes the walk or the leaf
    if (data_bit) plan[index].check_scores = 1'b0;
  endtask

  // Find a slot where a node word and a leaf word are both private to the event
  function automatic int private_pair(input int index, input int node_lane, input int leaf_lane,
                                      input int exclude_slot, output int level);
    int first;
    int slot;
    first = random_range(0, NUM_SLOTS - 1);
    for (int step = 0; step < NUM_SLOTS; step++) begin
      slot = (first + step) % NUM_SLOTS;
      if (slot == exclude_slot || !word_private(
          index, leaf_lane, MEMORY_LEAF, read_address(index, leaf_lane, slot, MEMORY_LEAF)
        )) begin
        continue;
      end
      for (level = 3; level < DEPTH; level++) begin
        if (word_private(
            index, node_lane, level, read_address(index, node_lane, slot, level)
          )) begin
          return slot;
        end
      end
    end
    level = -1;
    return -1;
  endfunction

  task automatic flip_words(input int index, input word_ref_t words[$], input string label);
    foreach (words[word]) begin
      $display("parity %s: event %0d seq 0x%08h, lane %0d memory %0d address %0d", label, index,
               plan[index].data.seq, words[word].lane, words[word].memory, words[word].address);
      schedule_flip(index, int'(plan[index].bank), words[word].lane, words[word].memory,
                    words[word].address,
                    (words[word].memory == MEMORY_LEAF) ? LEAF_PARITY_BIT : NODE_PARITY_BIT);
    end
    expect_reports(index, words);
  endtask

  task automatic test_parity(input int count);
    int index;
    int slot;
    int other_slot;
    int level;
    int other_level;
    int lane_high;
    int address;
    int gap;
    word_ref_t words[$];
    slot_tag_t tag;
    int alone[$];
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "parity model", 0);

    // Plan a full-rate stream with two events alone in the pipeline
    alone = '{count - 12, count - 5};
    plan_clear();
    for (index = 0; index < count; index++) begin
      gap = 16;
      foreach (alone[position]) begin
        if (index == alone[position] || index == alone[position] + 1) begin
          gap = ENGINE_STAGES + 2 * FLIP_MARGIN + 2;
        end
      end
      plan_add(model.random_event(random_range(0, NUM_REGIONS - 1), 8, 30, 4, 20), gap);
    end
    plan_schedule(1'b0, 0);
    lane_high = NUM_LANES - 1;

    // Parity bits of a node and a leaf mid-stream
    inject_single(10, random_range(0, lane_high), random_range(4, DEPTH - 1), 1'b0,
                  "node parity bit");
    inject_single(20, random_range(0, lane_high), MEMORY_LEAF, 1'b0, "leaf parity bit");

    // Data bits of a node and a leaf mid-stream
    inject_single(30, random_range(0, lane_high), random_range(4, DEPTH - 1), 1'b1,
                  "node data bit");
    inject_single(40, random_range(0, lane_high), MEMORY_LEAF, 1'b1, "leaf data bit");

    // Lowest lane wins in one slot, lowest memory in another
    index = 50;
    slot = private_pair(index, lane_high, 0, -1, level);
    other_slot = private_pair(index, lane_high, lane_high, slot, other_level);
    if (slot < 0 || other_slot < 0) begin
      fail($sformatf("parity: no private words for the multiple flip of event %0d", index));
    end else begin
      words.delete();
      words.push_back('{lane: lane_high, memory: level,
                      address: read_address(index, lane_high, slot, level)});
      words.push_back('{lane: 0, memory: MEMORY_LEAF,
                      address: read_address(index, 0, slot, MEMORY_LEAF)});
      words.push_back('{lane: lane_high, memory: MEMORY_LEAF,
                      address: read_address(index, lane_high, other_slot, MEMORY_LEAF)});
      words.push_back('{lane: lane_high, memory: other_level,
                      address: read_address(index, lane_high, other_slot, other_level)});
      flip_words(index, words, "several words");
    end

    // A slot that adds nothing to the event
    index = 60;
    words.delete();
    for (int candidate = 0; candidate < NUM_SLOTS && words.size() == 0; candidate++) begin
      tag = model.tag_of(0, candidate);
      if (tag.enable && tag.model == plan[index].data.region) continue;
      for (int memory = DEPTH - 1; memory <= MEMORY_LEAF && words.size() == 0; memory++) begin
        address = read_address(index, 0, candidate, memory);
        if (word_private(index, 0, memory, address)) begin
          words.push_back('{lane: 0, memory: memory, address: address});
        end
      end
    end
    if (words.size() == 0) begin
      fail($sformatf("parity: no private word in a slot outside event %0d", index));
    end else begin
      flip_words(index, words, "slot outside the region");
    end

    // Low levels on events alone in the pipeline
    inject_single(alone[0], random_range(0, lane_high), random_range(1, 3), 1'b0,
                  "low level parity bit");
    inject_single(alone[1], random_range(0, lane_high), 0, 1'b0, "level 0 parity bit");

    run_stream("parity", -1);
  endtask

  // Compare every model RAM word with the table through the backdoor
  task automatic backdoor_compare(input int bank);
    logic [NODE_W-1:0] word;
    int mismatches;
    mismatches = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int level = 0; level < DEPTH; level++) begin
        for (int address = 0; address < level_words(level); address++) begin
          backdoor_read(bank, lane, level, address, word);
          if (word !== node_with_parity(models[bank].node_table[lane][level][address]))
            mismatches++;
        end
      end
      for (int address = 0; address < LEAF_WORDS; address++) begin
        backdoor_read(bank, lane, MEMORY_LEAF, address, word);
        if (word[LEAF_WORD_W-1:0] !== leaf_with_parity(models[bank].leaf_table[lane][address]))
          mismatches++;
      end

      // Let time pass once per lane, because Verilator limits the backdoor calls of one time step
      @(negedge i_clk);
    end
    $display("backdoor compare: %0d words of bank %0d differ from its model", mismatches, bank);
    if (mismatches > 0) fail("model RAM contents differ from the image at the specified addresses");
  endtask

  task automatic flip_now(input int bank, input int lane, input int memory, input int address,
                          input int bit_index);
    @(negedge i_clk);
    backdoor_flip(bank, lane, memory, address, bit_index);
  endtask

  task automatic test_readback(input int count);
    int lane;
    int level;
    int address;
    int first_bit;
    int second_bit;
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "readback model", 20);
    backdoor_compare(test_bank);

    // Two bits of a node word keep parity
    lane = random_range(0, NUM_LANES - 1);
    level = random_range(2, DEPTH - 1);
    address = random_range(0, level_words(level) - 1);
    first_bit = random_range(0, THRESHOLD_W - 1);
    second_bit = random_range(THRESHOLD_W, NODE_W - 2);
    $display("readback: lane %0d level %0d address %0d, bits %0d and %0d", lane, level, address,
             first_bit, second_bit);
    flip_now(test_bank, lane, level, address, first_bit);
    flip_now(test_bank, lane, level, address, second_bit);
    readback(test_bank, "node two bits", 1, 0);
    flip_now(test_bank, lane, level, address, first_bit);
    flip_now(test_bank, lane, level, address, second_bit);
    readback(test_bank, "node restored", 0, 0);

    // Two bits of a leaf word
    lane = random_range(0, NUM_LANES - 1);
    address = random_range(0, LEAF_WORDS - 1);
    first_bit = random_range(0, 7);
    second_bit = random_range(8, LEAF_W - 1);
    $display("readback: lane %0d leaf address %0d, bits %0d and %0d", lane, address, first_bit,
             second_bit);
    flip_now(test_bank, lane, MEMORY_LEAF, address, first_bit);
    flip_now(test_bank, lane, MEMORY_LEAF, address, second_bit);
    readback(test_bank, "leaf two bits", 1, 0);
    flip_now(test_bank, lane, MEMORY_LEAF, address, first_bit);
    flip_now(test_bank, lane, MEMORY_LEAF, address, second_bit);
    readback(test_bank, "leaf restored", 0, 0);

    // One bit of a node word
    lane = random_range(0, NUM_LANES - 1);
    level = random_range(0, DEPTH - 1);
    address = random_range(0, level_words(level) - 1);
    first_bit = random_range(0, NODE_W - 1);
    $display("readback: lane %0d level %0d address %0d, bit %0d", lane, level, address, first_bit);
    flip_now(test_bank, lane, level, address, first_bit);
    readback(test_bank, "node one bit", -1, 1);
    flip_now(test_bank, lane, level, address, first_bit);
    readback(test_bank, "node one bit restored", 0, 0);

    // One bit of a leaf word
    lane = random_range(0, NUM_LANES - 1);
    address = random_range(0, LEAF_WORDS - 1);
    first_bit = random_range(0, LEAF_WORD_W - 1);
    $display("readback: lane %0d leaf address %0d, bit %0d", lane, address, first_bit);
    flip_now(test_bank, lane, MEMORY_LEAF, address, first_bit);
    readback(test_bank, "leaf one bit", -1, 1);
    flip_now(test_bank, lane, MEMORY_LEAF, address, first_bit);
    readback(test_bank, "leaf one bit restored", 0, 0);

    // Events still see the loaded model
    plan_clear();
    plan_fixed_gap(count, 16, 8);
    plan_schedule(1'b0, 0);
    run_stream("after readback", -1);

    // A second model replaces the first
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "second model", 0);
    backdoor_compare(test_bank);
    plan_clear();
    plan_fixed_gap(count, 16, 8);
    plan_schedule(1'b0, 0);
    run_stream("second model", -1);
  endtask

  // Reset with results in flight, then a load from the first cycle after it
  task automatic test_reset(input int count);
    int stop_step;
    int lost_before;
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "reset model", 0);
    plan_clear();
    plan_fixed_gap(count, 16, 8);
    plan_schedule(1'b0, 0);
    stop_step = int'(plan[count/2].start) + random_range(0, ENGINE_STAGES);
    run_stream("before reset", stop_step);

    // Assert reset with events in the pipeline
    lost_before = events_lost;
    @(negedge i_clk);
    idle_inputs();
    i_rst_n = 1'b0;
    repeat (random_range(1, 4)) @(negedge i_clk);
    $display("[cycle %0d] reset: %0d events in flight dropped", cycle, events_lost - lost_before);
    if (events_lost == lost_before) fail("reset: no event was in flight at reset");

    // Release reset and clear in the same cycle
    i_rst_n = 1'b1;
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "after reset", 0);
    plan_clear();
    plan_fixed_gap(count, 16, 8);
    plan_schedule(1'b0, 0);
    run_stream("after reset", -1);
  endtask

  // Model banks

  // Plan events of one bank, or of either bank at random when bank is -1
  task automatic plan_bank_stream(input int count, input int bank, input int full_rate_percent);
    int event_bank;
    int gap;
    for (int index = 0; index < count; index++) begin
      event_bank = (bank < 0) ? random_range(0, NUM_BANKS - 1) : bank;
      gap = (index == 0 || chance(full_rate_percent)) ? NUM_SLOTS : random_range(17, 40);
      plan_add(models[event_bank].random_event(random_range(0, NUM_REGIONS - 1), 8, 30, 4, 20), gap,
               event_bank);
    end
  endtask

  // Count planned events that the two banks' models score differently
  function automatic int bank_differences();
    int count;
    scores_t bank_0_scores;
    scores_t bank_1_scores;
    count = 0;
    foreach (plan[index]) begin
      bank_0_scores = models[0].expected_scores(plan[index].data);
      bank_1_scores = models[1].expected_scores(plan[index].data);
      if (bank_0_scores != bank_1_scores) count++;
    end
    return count;
  endfunction

  function automatic int load_cycles();
    return BIAS_BEATS + NUM_LANES + NODE_WORDS_TOTAL + LEAF_WORDS + 4;
  endfunction

  // Load and read back one bank while events of the other start at full rate
  task automatic load_beside_traffic(input int bank, input string label);
    int count;
    longint load_first;
    longint load_last;
    int started_before;
    int started;
    count = (load_cycles() + READBACK_LIMIT) / NUM_SLOTS + 16;
    plan_clear();
    plan_bank_stream(count, 1 - bank, 100);
    plan_schedule(1'b0, 0);
    started_before = events_started;
    load_first = 0;
    load_last = 0;
    fork
      run_stream(label, -1);
      begin
        repeat (2 * NUM_SLOTS + 3) @(negedge i_clk);
        load_first = cycle;
        load_and_verify(bank, label, 0);
        load_last = cycle;
      end
    join
    $display("[cycle %0d] %s: bank %0d loaded and read back in cycles %0d to %0d", cycle, label,
             bank, load_first, load_last);
    $display("[cycle %0d] %s: last event of bank %0d started in cycle %0d", cycle, label, 1 - bank,
             last_start_cycle);
    if (last_start_cycle < load_last) begin
      fail($sformatf("%s: events of bank %0d stopped before the load ended", label, 1 - bank));
    end
    started = events_started - started_before;
    if (started != count) begin
      fail($sformatf("%s: %0d of %0d events started", label, started, count));
    end
  endtask

  // Load one bank beside traffic, then plant a parity error in it at a word that events of the
  // other bank read, and read it back with the error and without
  task automatic readback_parity_beside_traffic(input int bank, input string label);
    int count;
    int index;
    int lane;
    int memory;
    int slot;
    int address;
    int bit_index;
    longint readback_last;
    count = (load_cycles() + 2 * READBACK_LIMIT + 64) / NUM_SLOTS + 16;
    plan_clear();
    plan_bank_stream(count, 1 - bank, 100);
    plan_schedule(1'b0, 0);
    index = random_range(2, 10);
    lane = random_range(0, NUM_LANES - 1);
    memory = random_range(0, MEMORY_LEAF);
    slot = random_range(0, NUM_SLOTS - 1);
    address = read_address(index, lane, slot, memory);
    bit_index = (memory == MEMORY_LEAF) ? LEAF_PARITY_BIT : NODE_PARITY_BIT;
    $display("%s: bank %0d lane %0d memory %0d address %0d bit %0d, read in bank %0d by event %0d",
             label, bank, lane, memory, address, bit_index, 1 - bank, index);
    readback_last = 0;
    fork
      run_stream(label, -1);
      begin
        repeat (NUM_SLOTS + 5) @(negedge i_clk);
        load_model(bank, label, 0);
        flip_now(bank, lane, memory, address, bit_index);
        readback(bank, {label, ", planted"}, -1, 1);
        flip_now(bank, lane, memory, address, bit_index);
        readback(bank, {label, ", restored"}, 0, 0);
        readback_last = cycle;
      end
    join
    if (last_start_cycle < readback_last) begin
      fail($sformatf("%s: events of bank %0d stopped before the readbacks ended", label, 1 - bank));
    end
  endtask

  // Flip the word that an event reads in the other bank, which the event must not see
  task automatic inject_other_bank(input int index, input int lane, input int memory,
                                   input string label);
    int other;
    int first;
    int slot;
    int address;
    other = 1 - int'(plan[index].bank);
    first = random_range(0, NUM_SLOTS - 1);
    for (int step = 0; step < NUM_SLOTS; step++) begin
      slot = (first + step) % NUM_SLOTS;
      address = read_address(index, lane, slot, memory);
      if (word_private_in(index, other, lane, memory, address)) begin
        $display("parity %s: event %0d seq 0x%08h bank %0d, flip in bank %0d", label, index,
                 plan[index].data.seq, plan[index].bank, other);
        $display("parity %s: lane %0d memory %0d address %0d, expect no report", label, lane,
                 memory, address);
        schedule_flip(index, other, lane, memory, address,
                      (memory == MEMORY_LEAF) ? LEAF_PARITY_BIT : NODE_PARITY_BIT);
        return;
      end
    end
    fail($sformatf("parity %s: no word of bank %0d private around event %0d", label, other, index));
  endtask

  // Find the first planned event of a bank from an index on
  function automatic int event_of_bank(input int first, input int bank);
    for (int index = first; index < plan.size(); index++) begin
      if (int'(plan[index].bank) == bank) return index;
    end
    return -1;
  endfunction

  task automatic bank_parity(input int count);
    int index;
    int lane_high;
    string name;
    plan_clear();
    plan_bank_stream(count, -1, 100);
    plan_schedule(1'b0, 0);
    lane_high = NUM_LANES - 1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      name  = $sformatf("bank %0d", bank);
      index = event_of_bank(10 + 30 * bank, bank);
      if (index >= 0) begin
        inject_single(index, random_range(0, lane_high), random_range(2, DEPTH - 1), 1'b0, {
                      name, " node parity bit"});
      end
      index = event_of_bank(20 + 30 * bank, bank);
      if (index >= 0) begin
        inject_single(index, random_range(0, lane_high), MEMORY_LEAF, 1'b0, {
                      name, " leaf parity bit"});
      end
      index = event_of_bank(30 + 30 * bank, bank);
      if (index >= 0) begin
        inject_other_bank(index, random_range(0, lane_high), random_range(3, MEMORY_LEAF), {
                          name, " word of the other bank"});
      end
      if (index < 0) fail($sformatf("bank parity: too few events of bank %0d", bank));
    end
    run_stream("parity in both banks", -1);
  endtask

  task automatic test_banks(input int count);
    int bank;
    int differ;
    watchdog_limit = cycle + 200_000 + 64 * longint'(count);
    start_sequence_numbers();

    // Two models, one per bank
    models[0].make_random_model(85, 50, 4);
    models[1].make_random_model(85, 50, 4);
    load_and_verify(0, "first model", 10);
    load_and_verify(1, "second model", 10);
    backdoor_compare(0);
    backdoor_compare(1);

    // Events of either bank
    plan_clear();
    plan_bank_stream(count, -1, 80);
    differ = bank_differences();
    $display("events scored differently by the two models: %0d of %0d", differ, count);
    if (differ * 2 < count) fail("too few events that the two models score differently");
    plan_schedule(1'b1, 10);
    run_stream("either bank", -1);

    // Replace one bank's model while the other decides at full rate
    bank = random_range(0, NUM_BANKS - 1);
    models[bank].make_random_model(85, 50, 4);
    load_beside_traffic(bank, "load beside traffic");
    backdoor_compare(bank);
    plan_clear();
    plan_bank_stream(count / 2, -1, 100);
    plan_schedule(1'b0, 0);
    run_stream("either bank after the load", -1);

    // A readback parity error of one bank stays out of the other bank's events
    readback_parity_beside_traffic(random_range(0, NUM_BANKS - 1), "readback parity");

    // Parity errors of events in both banks
    bank_parity(100);
  endtask

  // Test selection and summary
  initial begin
    int count;
    string name;
    errors = 0;
    results_checked = 0;
    events_started = 0;
    readbacks_checked = 0;
    events_lost = 0;
    readback_done_count = 0;
    readback_active = 1'b0;
    cycle = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      models[bank] = new(NUM_LANES);
    end
    last_start_cycle = 0;
    watchdog_limit = 400_000;
    i_rst_n = 1'b0;
    idle_inputs();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "random";

    // Take the bench prefix and a lane count suffix off the registered name
    test_name = name;
    if (test_name.len() > 7 && test_name.substr(0, 6) == "engine_") begin
      test_name = test_name.substr(7, test_name.len() - 1);
    end
    while (test_name.len() > 1 && test_name[test_name.len()-1] inside {["0" : "9"]}) begin
      test_name = test_name.substr(0, test_name.len() - 2);
    end
    void'($urandom(seed));
    test_bank = int'($urandom_range(NUM_BANKS - 1, 0));
    model = models[test_bank];
    i_load_bank = bank_t'(test_bank);
    $display("oph_tb_engine: test %s, seed %0d, %0d lanes, ENGINE_STAGES %0d, bank %0d", test_name,
             seed, NUM_LANES, ENGINE_STAGES, test_bank);
    apply_reset();

    case (test_name)
      "random": begin
        count = 2000;
        void'($value$plusargs("EVENTS=%d", count));
        test_random(count);
      end
      "threshold_equal": test_threshold_equal(400);
      "all_invalid": test_all_invalid(200);
      "saturate": test_saturate(48);
      "regions": test_regions(600);
      "back_to_back": test_back_to_back(600);
      "sparse": test_sparse(400);
      "parity": test_parity(80);
      "readback": test_readback(40);
      "reset": test_reset(60);
      "banks": test_banks((NUM_LANES > 8) ? 300 : 600);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Summary
    repeat (8) @(negedge i_clk);
    $display("oph_tb_engine: %0d events started, %0d results checked, %0d lost in reset",
             events_started, results_checked, events_lost);
    $display("oph_tb_engine: %0d readbacks checked, %0d errors", readbacks_checked, errors);
    if (results_checked + events_lost != events_started) begin
      fail($sformatf(
           "%0d events started, %0d results checked and %0d lost in reset",
           events_started,
           results_checked,
           events_lost
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  // Pulse rules of the engine outputs
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !o_result_valid)
  else fail("o_result_valid high in two consecutive cycles");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_readback_done |=> !o_readback_done)
  else fail("o_readback_done high in two consecutive cycles");

endmodule
