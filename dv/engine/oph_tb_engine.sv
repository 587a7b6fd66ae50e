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
  localparam int RELEASE_LIMIT = 32;
  localparam int INJECT_LIMIT = 200;
  localparam int SWEEP_LIMIT = SCRUB_POSITIONS + 64;
  localparam int WRITEBACK_TIME = 32;
  localparam int SCRUB_SETTLE = 64;
  localparam int FLIP_MARGIN = 4;
  localparam int FLIP_HOLD = ENGINE_STAGES + 2;
  localparam int LEVEL_READ_CYCLE = 2;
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
  logic o_ue_valid;
  ecc_report_t o_ue;
  logic o_ce_valid;
  ecc_report_t o_ce;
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
  logic o_readback_ecc_err;
  logic i_scrub_enable;
  logic [SCRUB_INTERVAL_W-1:0] i_scrub_interval;
  logic [NUM_BANKS-1:0] i_bank_valid;
  logic [NUM_BANKS-1:0] i_load_claim;
  logic [NUM_BANKS-1:0] o_scrub_released;
  logic i_inject_start;
  inject_request_t i_inject_request;
  logic i_inject_cancel;
  logic o_inject_done;
  logic o_inject_refused;
  logic o_inject_aborted;
  logic o_scrub_report_valid;
  scrub_report_t o_scrub_report;
  logic [NUM_BANKS-1:0] o_scrub_count_ce;
  logic [NUM_BANKS-1:0] o_scrub_count_ue;
  model_addr_t [NUM_BANKS-1:0] o_scrub_position;
  logic [NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] o_scrub_sweeps;

  oph_engine #(
    .NUM_LANES(NUM_LANES),
    .ENGINE_ID(ENGINE_ID)
  ) u_dut (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_stage_we          (i_stage_we),
    .i_stage_beat        (i_stage_beat),
    .i_stage_data        (i_stage_data),
    .i_stage_invalid     (i_stage_invalid),
    .i_ch2_we            (1'b0),
    .i_ch2_beat          ('0),
    .i_ch2_features      ('0),
    .i_start             ({START_COPIES{i_start}}),
    .i_start_region      (i_start_region),
    .i_start_seq         (i_start_seq),
    .i_start_bank        (i_start_bank),
    .o_result_valid      (o_result_valid),
    .o_result            (o_result),
    .o_ue_valid          (o_ue_valid),
    .o_ue                (o_ue),
    .o_ce_valid          (o_ce_valid),
    .o_ce                (o_ce),
    .i_load_bank         (i_load_bank),
    .i_load_clear        (i_load_clear),
    .i_load_we           (i_load_we),
    .i_load_section      (i_load_section),
    .i_load_level        (i_load_level),
    .i_load_addr         (i_load_addr),
    .i_load_data         (i_load_data),
    .i_readback_start    (i_readback_start),
    .o_readback_done     (o_readback_done),
    .o_readback_mismatch (o_readback_mismatch),
    .o_readback_ecc_err  (o_readback_ecc_err),
    .i_scrub_enable      (i_scrub_enable),
    .i_scrub_interval    (i_scrub_interval),
    .i_bank_valid        (i_bank_valid),
    .i_load_claim        (i_load_claim),
    .o_scrub_released    (o_scrub_released),
    .i_inject_start      (i_inject_start),
    .i_inject_request    (i_inject_request),
    .i_inject_cancel     (i_inject_cancel),
    .o_inject_done       (o_inject_done),
    .o_inject_refused    (o_inject_refused),
    .o_inject_aborted    (o_inject_aborted),
    .o_scrub_report_valid(o_scrub_report_valid),
    .o_scrub_report      (o_scrub_report),
    .o_scrub_count_ce    (o_scrub_count_ce),
    .o_scrub_count_ue    (o_scrub_count_ue),
    .o_scrub_position    (o_scrub_position),
    .o_scrub_sweeps      (o_scrub_sweeps)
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
    logic uncorrectable;
    logic corrected;
    logic check_scores;
    bank_t bank;
    region_t region;
    seq_t seq;
    scores_t scores;
    logic [31:0] index;
  } expect_t;

  expect_t expect_queue[$];
  longint start_queue[$];
  ecc_report_t ue_expected[$];
  ecc_report_t ue_seen[$];
  ecc_report_t ce_expected[$];
  ecc_report_t ce_seen[$];
  scrub_report_t scrub_seen[$];
  int scrub_ce_count[NUM_BANKS];
  int scrub_ue_count[NUM_BANKS];

  // Event plan of one stream
  typedef struct packed {
    event_t data;
    bank_t bank;
    logic [31:0] start;
    logic uncorrectable;
    logic corrected;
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

  // A planted error: one or two stored bits of one word
  typedef struct packed {
    logic [31:0] lane;
    logic [31:0] memory;
    logic [31:0] address;
    logic [31:0] first_bit;
    logic [31:0] second_bit;
  } word_ref_t;

  localparam logic [31:0] NO_BIT = '1;

  // A node-word injection with its outcome from the reference model
  typedef struct packed {
    word_ref_t word;
    logic [NODE_BITS-1:0] data;
    logic [NODE_W-1:0] stored;
    logic [NODE_W-1:0] injected;
    logic [CHECK_BITS-1:0] syndrome;
    logic uncorrectable;
    logic [NODE_W-1:0] repaired;
  } reference_t;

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
  bit readback_ecc_seen;

  // Report a failed check
  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $error("[cycle %0d] %s", cycle, message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("[cycle %0d] further errors are counted but not printed", cycle);
    end
  endfunction

  function automatic string report_text(input ecc_report_t report);
    return $sformatf(
      "engine %0d bank %0d lane %0d memory %0d address %0d syndrome 0x%02h seq 0x%08h",
      report.engine,
      report.bank,
      report.lane,
      report.memory,
      report.address,
      report.syndrome,
      report.seq
    );
  endfunction

  function automatic string scrub_text(input scrub_report_t report);
    return $sformatf(
      "engine %0d bank %0d lane %0d memory %0d address %0d syndrome 0x%02h %s",
      report.engine,
      report.bank,
      report.lane,
      report.memory,
      report.address,
      report.syndrome,
      report.uncorrectable ? "UE" : "CE"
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
          backdoor_word = NODE_W
            '(u_dut.gen_lane[lane].u_leaf.gen_bank[bank].u_ram.backdoor_read(backdoor_address));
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

  // Result, report and readback monitor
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
    if (o_result.uncorrectable !== expected.uncorrectable) begin
      fail($sformatf(
           "event %0d seq 0x%08h: uncorrectable flag %b, expected %b",
           expected.index,
           expected.seq,
           o_result.uncorrectable,
           expected.uncorrectable
           ));
    end
    if (o_result.corrected !== expected.corrected) begin
      fail($sformatf(
           "event %0d seq 0x%08h: corrected flag %b, expected %b",
           expected.index,
           expected.seq,
           o_result.corrected,
           expected.corrected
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
      if ($isunknown(
          {
            o_result_valid,
            o_ue_valid,
            o_ce_valid,
            o_readback_done,
            o_scrub_released,
            o_inject_done,
            o_inject_refused,
            o_inject_aborted,
            o_scrub_report_valid,
            o_scrub_count_ce,
            o_scrub_count_ue
          }
        )) begin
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
      if (o_ue_valid === 1'b1) begin
        ue_seen.push_back(o_ue);
      end
      if (o_ce_valid === 1'b1) begin
        ce_seen.push_back(o_ce);
      end
      if (o_scrub_report_valid === 1'b1) begin
        scrub_seen.push_back(o_scrub_report);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        scrub_ce_count[bank] += int'(o_scrub_count_ce[bank] === 1'b1);
        scrub_ue_count[bank] += int'(o_scrub_count_ue[bank] === 1'b1);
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
        readback_ecc_seen = o_readback_ecc_err;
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

  // The scrub stays off and the banks unclaimed unless a test says otherwise
  task automatic idle_scrub_inputs();
    i_scrub_enable = 1'b0;
    i_scrub_interval = '0;
    i_load_claim = '0;
    i_inject_start = 1'b0;
    i_inject_request = '0;
    i_inject_cancel = 1'b0;
  endtask

  task automatic idle_inputs();
    idle_event_inputs();
    idle_load_inputs();
    idle_scrub_inputs();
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

  // Claim a bank for a load as the loader does, and wait until the scrubber lets it go
  task automatic claim_bank(input int bank);
    int waited;
    @(negedge i_clk);
    i_load_claim[bank] = 1'b1;
    i_bank_valid[bank] = 1'b0;
    waited = 0;
    while (o_scrub_released[bank] !== 1'b1 && waited < 2 * RELEASE_LIMIT) begin
      @(negedge i_clk);
      waited++;
    end
    $display("[cycle %0d] bank %0d claimed, released by the scrubber after %0d cycles", cycle,
             bank, waited);
    if (waited > RELEASE_LIMIT) begin
      fail($sformatf(
           "bank %0d released %0d cycles after the claim, limit %0d", bank, waited, RELEASE_LIMIT));
    end
  endtask

  // End a load, with its bank valid or not
  task automatic finish_load(input int bank, input bit valid);
    @(negedge i_clk);
    i_load_claim[bank] = 1'b0;
    i_bank_valid[bank] = valid;
  endtask

  // Lane fields of the load bus: data in the low bits, junk in the bits that carry none
  function automatic logic [IMAGE_NODE_W-1:0] node_field(input node_data_t node);
    return {1'($urandom), node};
  endfunction

  function automatic logic [IMAGE_NODE_W-1:0] leaf_field(input logic signed [LEAF_W-1:0] value);
    return {8'($urandom), value};
  endfunction

  task automatic load_model(input int bank, input string label, input int gap_percent);
    logic [LOAD_W-1:0] data;
    int field;
    int writes;
    longint first_cycle;
    oph_tb_engine_model source;
    source = models[bank];
    $display("[cycle %0d] load %s into bank %0d: %0d lanes, write gaps %0d%%", cycle, label, bank,
             NUM_LANES, gap_percent);
    if (i_load_claim[bank] !== 1'b1) claim_bank(bank);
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
        data = LOAD_W'({$urandom, $urandom, $urandom, $urandom});
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          data[IMAGE_NODE_W*lane+:IMAGE_NODE_W] =
            node_field(source.node_table[lane][level][address]);
        end
        load_write(SECTION_NODE, level, address, data, gap_percent);
        writes++;
      end
    end

    // Write the leaf vectors
    for (int address = 0; address < LEAF_WORDS; address++) begin
      data = LOAD_W'({$urandom, $urandom, $urandom, $urandom});
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        data[IMAGE_NODE_W*lane+:IMAGE_NODE_W] = leaf_field(source.leaf_table[lane][address]);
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
                          input int expect_ecc);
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
      "[cycle %0d] readback %s of bank %0d: done after %0d cycles, mismatch %b, ECC error %b",
      cycle, label, bank, waited + 1, readback_mismatch_seen, readback_ecc_seen);
    if (expect_mismatch >= 0 && readback_mismatch_seen != expect_mismatch[0]) begin
      fail($sformatf(
           "readback %s: o_readback_mismatch %b, expected %0d",
           label,
           readback_mismatch_seen,
           expect_mismatch
           ));
    end
    if (expect_ecc >= 0 && readback_ecc_seen != expect_ecc[0]) begin
      fail($sformatf(
           "readback %s: o_readback_ecc_err %b, expected %0d", label, readback_ecc_seen, expect_ecc
           ));
    end
    readbacks_checked++;
    repeat (2) @(negedge i_clk);
  endtask

  task automatic load_and_verify(input int bank, input string label, input int gap_percent);
    load_model(bank, label, gap_percent);
    readback(bank, label, 0, 0);
    finish_load(bank, 1'b1);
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
    entry.uncorrectable = 1'b0;
    entry.corrected = 1'b0;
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
      flip.cycle = plan[index].start + ((pass == 0) ? 0 : FLIP_HOLD);
      position   = 0;
      while (position < flip_queue.size() && flip_queue[position].cycle <= flip.cycle) position++;
      flip_queue.insert(position, flip);
    end
  endtask

  // Cycle after i_start in which the read of a memory and slot reaches the lanes
  function automatic int read_cycle(input int memory, input int slot);
    return LEVEL_READ_CYCLE + LEVEL_STAGES * ((memory == MEMORY_LEAF) ? DEPTH : memory) + slot;
  endfunction

  // Tell whether no other event of the bank reads a word of that bank while the target's flip
  // holds it. Judge each event by the cycle of its own read of that level and slot, because a
  // neighbour at full rate reads a deep level long before or after the flip.
  function automatic bit word_private_in(input int index, input int bank, input int lane,
                                         input int memory, input int address);
    int slot;
    longint flip_first;
    longint flip_last;
    longint read_first;
    longint read_last;
    slot = (memory == MEMORY_LEAF) ? address / LEAVES_PER_TREE : address >> memory;
    flip_first = longint'(plan[index].start) - FLIP_MARGIN;
    flip_last = longint'(plan[index].start) + FLIP_HOLD + FLIP_MARGIN;
    for (int other = 0; other < plan.size(); other++) begin
      if (other == index || int'(plan[other].bank) != bank) continue;
      read_first = longint'(plan[other].start) + read_cycle(memory, slot);
      read_last = read_first + LEVEL_STAGES;
      if (read_last < flip_first || read_first > flip_last) continue;
      if (models[bank].reads_word(plan[other].data, lane, memory, address)) return 1'b0;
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

  function automatic logic [CHECK_BITS-1:0] planted_syndrome(input word_ref_t word);
    logic [CHECK_BITS-1:0] syndrome;
    syndrome = bit_syndrome(int'(word.memory), int'(word.first_bit));
    if (word.second_bit != NO_BIT) begin
      syndrome ^= bit_syndrome(int'(word.memory), int'(word.second_bit));
    end
    return syndrome;
  endfunction

  // Expected walk reports and flags of one event from its planted words. A lane reports its first
  // UE along the walk, otherwise its first CE. The lowest lane with a UE sends the UE report of the
  // slot, and the lowest lane with a CE and no UE sends its CE report.
  task automatic expect_reports(input int index, input word_ref_t words[$]);
    ecc_report_t report;
    int status;
    int lane_report[MAX_LANES];
    bit lane_ue[MAX_LANES];
    bit lane_ce[MAX_LANES];
    int reported;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_report[lane] = -1;
        lane_ue[lane] = 1'b0;
        lane_ce[lane] = 1'b0;
      end
      for (int memory = 0; memory <= MEMORY_LEAF; memory++) begin
        foreach (words[word]) begin
          if (int'(words[word].memory) != memory || read_address(
              index, words[word].lane, slot, memory
            ) != int'(words[word].address)) begin
            continue;
          end
          status = classify(memory, planted_syndrome(words[word]));
          if (status == ECC_STATUS_UE) begin
            plan[index].uncorrectable = 1'b1;
            if (!lane_ue[words[word].lane]) lane_report[words[word].lane] = word;
            lane_ue[words[word].lane] = 1'b1;
          end else if (status == ECC_STATUS_CE) begin
            plan[index].corrected = 1'b1;
            if (lane_report[words[word].lane] < 0) lane_report[words[word].lane] = word;
            lane_ce[words[word].lane] = 1'b1;
          end
        end
      end
      for (int kind = 0; kind < 2; kind++) begin
        reported = -1;
        for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
          if ((kind == 0) ? lane_ue[lane] : (lane_ce[lane] && !lane_ue[lane])) begin
            reported = lane;
          end
        end
        if (reported >= 0) begin
          report.engine = ENGINE_ID;
          report.bank = plan[index].bank;
          report.lane = lane_index_t'(reported);
          report.memory = memory_t'(words[lane_report[reported]].memory);
          report.address = model_addr_t'(words[lane_report[reported]].address);
          report.syndrome = planted_syndrome(words[lane_report[reported]]);
          report.seq = plan[index].data.seq;
          if (kind == 0) ue_expected.push_back(report);
          else ce_expected.push_back(report);
          $display("  expect %s report: %s", (kind == 0) ? "UE" : "CE", report_text(report));
        end
      end
    end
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
        expected.uncorrectable = plan[index].uncorrectable;
        expected.corrected = plan[index].corrected;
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

  // Compare walk reports as multisets
  task automatic compare_reports(input string label, input string kind,
                                 ref ecc_report_t expected[$], ref ecc_report_t seen[$]);
    int found;
    ecc_report_t leftover[$];
    leftover = seen;
    foreach (expected[index]) begin
      found = -1;
      foreach (leftover[candidate]) begin
        if (leftover[candidate] === expected[index]) begin
          found = candidate;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("stream %s: %s report missing: %s", label, kind, report_text(expected[index])
             ));
      end else begin
        leftover.delete(found);
      end
    end
    foreach (leftover[index]) begin
      fail($sformatf(
           "stream %s: unexpected %s report: %s", label, kind, report_text(leftover[index])));
    end
    if (expected.size() > 0 || seen.size() > 0) begin
      $display("stream %s: %0d %s reports seen, %0d expected", label, seen.size(), kind,
               expected.size());
    end
    expected.delete();
    seen.delete();
  endtask

  task automatic check_reports(input string label);
    compare_reports(label, "UE", ue_expected, ue_seen);
    compare_reports(label, "CE", ce_expected, ce_seen);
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

  // Bits of a planted error: one for a CE and two for a UE, with a data bit or check bits only
  function automatic word_ref_t make_error(input int lane, input int memory, input int address,
                                           input bit uncorrectable, input bit data_bit);
    word_ref_t word;
    int data_width;
    data_width = data_bits(memory);
    word.lane = lane;
    word.memory = memory;
    word.address = address;
    word.second_bit = NO_BIT;
    if (data_bit) begin
      word.first_bit = random_range(0, data_width - 1);
    end else begin
      word.first_bit = random_range(data_width, word_bits(memory) - 1);
    end
    if (uncorrectable) begin
      do begin
        if (data_bit) begin
          word.second_bit = random_range(0, word_bits(memory) - 1);
        end else begin
          word.second_bit = random_range(data_width, word_bits(memory) - 1);
        end
      end while (word.second_bit == word.first_bit);
    end
    return word;
  endfunction

  // Flip the planted words of one event at its start, and work out its reports and flags
  task automatic plant_words(input int index, input word_ref_t words[$], input string label);
    foreach (words[word]) begin
      $display(
        "ecc %s: event %0d seq 0x%08h, lane %0d memory %0d address %0d, bits %0d %0d, syndrome 0x%02h",
        label, index, plan[index].data.seq, words[word].lane, words[word].memory,
        words[word].address, int'(words[word].first_bit),
        (words[word].second_bit == NO_BIT) ? -1 : int'(words[word].second_bit), planted_syndrome(
        words[word]));
      schedule_flip(index, int'(plan[index].bank), words[word].lane, words[word].memory,
                    words[word].address, words[word].first_bit);
      if (words[word].second_bit != NO_BIT) begin
        schedule_flip(index, int'(plan[index].bank), words[word].lane, words[word].memory,
                      words[word].address, words[word].second_bit);
      end

      // A UE leaves its data as stored, so the scores change once a data bit of it flips
      if (classify(
          words[word].memory, planted_syndrome(words[word])
        ) == ECC_STATUS_UE && (words[word].first_bit < data_bits(
          words[word].memory
        ) || words[word].second_bit < data_bits(
          words[word].memory
        ))) begin
        plan[index].check_scores = 1'b0;
      end
    end
    expect_reports(index, words);
  endtask

  // Plant one error in a word that the event alone reads
  task automatic plant_single(input int index, input int lane, input int memory,
                              input bit uncorrectable, input bit data_bit, input string label);
    int slot;
    word_ref_t words[$];
    slot = private_slot(index, lane, memory);
    if (slot < 0) begin
      fail($sformatf(
           "ecc %s: no word of lane %0d memory %0d private to event %0d", label, lane, memory, index
           ));
      return;
    end
    words.push_back(
      make_error(lane, memory, read_address(index, lane, slot, memory), uncorrectable, data_bit));
    plant_words(index, words, label);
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

  // Find a node level of one slot whose word is private to the event, -1 when there is none
  function automatic int private_level(input int index, input int lane, input int slot,
                                       input int exclude_level);
    for (int level = DEPTH - 1; level >= 2; level--) begin
      if (level != exclude_level && word_private(
          index, lane, level, read_address(index, lane, slot, level)
        )) begin
        return level;
      end
    end
    return -1;
  endfunction

  // Find a slot other than exclude_slot with private words for a node and the leaf of the last
  // lane and a node of lane 0 at another level
  function automatic int private_triple(input int index, input int exclude_slot,
                                        output int high_level, output int low_level);
    int lane_high;
    int first;
    int slot;
    lane_high = NUM_LANES - 1;
    first = random_range(0, NUM_SLOTS - 1);
    for (int step = 0; step < NUM_SLOTS; step++) begin
      slot = (first + step) % NUM_SLOTS;
      if (slot == exclude_slot || !word_private(
          index, lane_high, MEMORY_LEAF, read_address(index, lane_high, slot, MEMORY_LEAF)
        )) begin
        continue;
      end
      high_level = private_level(index, lane_high, slot, -1);
      if (high_level < 0) continue;
      low_level = private_level(index, 0, slot, (lane_high == 0) ? high_level : -1);
      if (low_level >= 0) return slot;
    end
    high_level = -1;
    low_level  = -1;
    return -1;
  endfunction

  task automatic test_ecc(input int count);
    int index;
    int slot;
    int other_slot;
    int level;
    int other_level;
    int low_level;
    int lane_high;
    int address;
    int gap;
    word_ref_t words[$];
    slot_tag_t tag;
    int alone[$];
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_and_verify(test_bank, "ecc model", 0);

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

    // One bit of a node or leaf word is a CE and leaves the decision exact
    plant_single(10, random_range(0, lane_high), random_range(4, DEPTH - 1), 1'b0, 1'b1,
                 "node data bit");
    plant_single(15, random_range(0, lane_high), MEMORY_LEAF, 1'b0, 1'b1, "leaf data bit");
    plant_single(20, random_range(0, lane_high), random_range(4, DEPTH - 1), 1'b0, 1'b0,
                 "node check bit");
    plant_single(25, random_range(0, lane_high), MEMORY_LEAF, 1'b0, 1'b0, "leaf check bit");

    // Two bits are a UE
    plant_single(30, random_range(0, lane_high), random_range(4, DEPTH - 1), 1'b1, 1'b1,
                 "node two bits");
    plant_single(35, random_range(0, lane_high), MEMORY_LEAF, 1'b1, 1'b1, "leaf two bits");
    plant_single(40, random_range(0, lane_high), random_range(3, DEPTH - 1), 1'b1, 1'b0,
                 "node two check bits");

    // Several words: the lowest lane reports, a lane reports its first UE along the walk before
    // any CE, and a lane with a UE stays out of the CE report
    index = 50;
    slot = private_pair(index, lane_high, 0, -1, level);
    other_slot = private_triple(index, slot, other_level, low_level);
    if (slot < 0 || other_slot < 0) begin
      fail($sformatf("ecc: no private words for the several errors of event %0d", index));
    end else begin
      words.delete();
      words.push_back(make_error(
                      lane_high, level, read_address(index, lane_high, slot, level), 1'b0, 1'b1));
      words.push_back(make_error(
                      0, MEMORY_LEAF, read_address(index, 0, slot, MEMORY_LEAF), 1'b0, 1'b0));
      words.push_back(
        make_error(
        lane_high, other_level, read_address(index, lane_high, other_slot, other_level), 1'b0, 1'b1
        ));
      words.push_back(
        make_error(
        lane_high, MEMORY_LEAF, read_address(index, lane_high, other_slot, MEMORY_LEAF), 1'b1, 1'b0
        ));
      words.push_back(make_error(
                      0, low_level, read_address(index, 0, other_slot, low_level), 1'b0, 1'b0));
      plant_words(index, words, "several words");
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
          words.push_back(make_error(0, memory, address, 1'b0, 1'b1));
        end
      end
    end
    if (words.size() == 0) begin
      fail($sformatf("ecc: no private word in a slot outside event %0d", index));
    end else begin
      plant_words(index, words, "slot outside the region");
    end

    // Low levels on events alone in the pipeline
    plant_single(alone[0], random_range(0, lane_high), random_range(1, 3), 1'b0, 1'b0,
                 "low level check bit");
    plant_single(alone[1], random_range(0, lane_high), 0, 1'b1, 1'b1, "level 0 two bits");

    run_stream("ecc", -1);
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
          if (word !== node_stored(models[bank].node_table[lane][level][address])) mismatches++;
        end
      end
      for (int address = 0; address < LEAF_WORDS; address++) begin
        backdoor_read(bank, lane, MEMORY_LEAF, address, word);
        if (word !== NODE_W'(leaf_stored(models[bank].leaf_table[lane][address]))) mismatches++;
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

  // Flip one stored data bit and the check bits of its column, which keeps the syndrome at zero
  task automatic flip_codeword(input int bank, input int lane, input int memory, input int address,
                               input int data_bit);
    logic [CHECK_BITS-1:0] column;
    column = bit_syndrome(memory, data_bit);
    flip_now(bank, lane, memory, address, data_bit);
    for (int check = 0; check < CHECK_BITS; check++) begin
      if (column[check]) flip_now(bank, lane, memory, address, data_bits(memory) + check);
    end
  endtask

  // Plant an error in one word, read back, restore it and read back again
  task automatic readback_error(input int lane, input int memory, input int address,
                                input int first_bit, input int second_bit, input string label);
    $display("readback %s: lane %0d memory %0d address %0d, bits %0d %0d", label, lane, memory,
             address, first_bit, second_bit);
    for (int pass = 0; pass < 2; pass++) begin
      flip_now(test_bank, lane, memory, address, first_bit);
      if (second_bit >= 0) flip_now(test_bank, lane, memory, address, second_bit);
      if (pass == 0) readback(test_bank, label, 1, 1);
      else readback(test_bank, {label, ", restored"}, 0, 0);
    end
  endtask

  task automatic test_readback(input int count);
    int lane;
    int level;
    int address;
    int first_bit;
    start_sequence_numbers();
    model.make_random_model(85, 50, 4);
    load_model(test_bank, "readback model", 20);
    readback(test_bank, "readback model", 0, 0);
    backdoor_compare(test_bank);

    // Two bits and one bit of a node word and of a leaf word
    level = random_range(2, DEPTH - 1);
    first_bit = random_range(0, NODE_BITS - 1);
    readback_error(random_range(0, NUM_LANES - 1), level, random_range(0, level_words(level) - 1),
                   first_bit, (first_bit + random_range(1, NODE_W - 1)) % NODE_W, "node two bits");
    first_bit = random_range(0, LEAF_WORD_W - 1);
    readback_error(random_range(0, NUM_LANES - 1), MEMORY_LEAF, random_range(0, LEAF_WORDS - 1),
                   first_bit, (first_bit + random_range(1, LEAF_WORD_W - 1)) % LEAF_WORD_W,
                   "leaf two bits");
    level = random_range(0, DEPTH - 1);
    readback_error(random_range(0, NUM_LANES - 1), level, random_range(0, level_words(level) - 1),
                   random_range(0, NODE_W - 1), -1, "node one bit");
    readback_error(random_range(0, NUM_LANES - 1), MEMORY_LEAF, random_range(0, LEAF_WORDS - 1),
                   random_range(0, LEAF_WORD_W - 1), -1, "leaf one bit");

    // A word changed into another codeword is found by the signatures alone
    for (int memory = DEPTH - 1; memory <= MEMORY_LEAF; memory++) begin
      lane = random_range(0, NUM_LANES - 1);
      address = random_range(0, (memory == MEMORY_LEAF) ? LEAF_WORDS - 1 : level_words(memory) - 1);
      first_bit = random_range(0, data_bits(memory) - 1);
      $display("readback: lane %0d memory %0d address %0d, codeword of data bit %0d", lane, memory,
               address, first_bit);
      flip_codeword(test_bank, lane, memory, address, first_bit);
      readback(test_bank, "another codeword", 1, 0);
      flip_codeword(test_bank, lane, memory, address, first_bit);
      readback(test_bank, "another codeword, restored", 0, 0);
    end
    finish_load(test_bank, 1'b1);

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

  // Load one bank beside traffic, then plant an error in it at a word that events of the other
  // bank read, and read it back with the error and without
  task automatic readback_ecc_beside_traffic(input int bank, input string label);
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
    bit_index = random_range(0, word_bits(memory) - 1);
    $display("%s: bank %0d lane %0d memory %0d address %0d bit %0d, read in bank %0d by event %0d",
             label, bank, lane, memory, address, bit_index, 1 - bank, index);
    readback_last = 0;
    fork
      run_stream(label, -1);
      begin
        repeat (NUM_SLOTS + 5) @(negedge i_clk);
        load_model(bank, label, 0);
        flip_now(bank, lane, memory, address, bit_index);
        readback(bank, {label, ", planted"}, 1, 1);
        flip_now(bank, lane, memory, address, bit_index);
        readback(bank, {label, ", restored"}, 0, 0);
        finish_load(bank, 1'b1);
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
        $display("ecc %s: event %0d seq 0x%08h bank %0d, flip in bank %0d", label, index,
                 plan[index].data.seq, plan[index].bank, other);
        $display("ecc %s: lane %0d memory %0d address %0d, expect no report", label, lane, memory,
                 address);
        schedule_flip(index, other, lane, memory, address, random_range(0, word_bits(memory) - 1));
        return;
      end
    end
    fail($sformatf("ecc %s: no word of bank %0d private around event %0d", label, other, index));
  endtask

  // Find the first planned event of a bank from an index on
  function automatic int event_of_bank(input int first, input int bank);
    for (int index = first; index < plan.size(); index++) begin
      if (int'(plan[index].bank) == bank) return index;
    end
    return -1;
  endfunction

  task automatic bank_ecc(input int count);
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
        plant_single(index, random_range(0, lane_high), random_range(2, DEPTH - 1), 1'b0, 1'b1, {
                     name, " node data bit"});
      end
      index = event_of_bank(20 + 30 * bank, bank);
      if (index >= 0) begin
        plant_single(index, random_range(0, lane_high), MEMORY_LEAF, 1'b1, 1'b0, {
                     name, " leaf two check bits"});
      end
      index = event_of_bank(30 + 30 * bank, bank);
      if (index >= 0) begin
        inject_other_bank(index, random_range(0, lane_high), random_range(3, MEMORY_LEAF), {
                          name, " word of the other bank"});
      end
      if (index < 0) fail($sformatf("bank ecc: too few events of bank %0d", bank));
    end
    run_stream("errors in both banks", -1);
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

    // A readback ECC error of one bank stays out of the other bank's events
    readback_ecc_beside_traffic(random_range(0, NUM_BANKS - 1), "readback ecc");

    // Errors seen by events of both banks
    bank_ecc(100);
  endtask

  // Scrub

  // Sweep position of a word: leaf address, or the node words counted level by level
  function automatic int sweep_position(input int memory, input int address);
    return (memory == MEMORY_LEAF) ? address : NUM_SLOTS * ((1 << memory) - 1) + address;
  endfunction

  function automatic bit position_used(input int position, input int used[$]);
    foreach (used[index]) begin
      if (used[index] == position) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pick a random word of a memory and a random lane at a sweep position that no other pick uses
  function automatic word_ref_t scrub_error(input int memory, input bit uncorrectable,
                                            ref int used[$]);
    int address;
    int position;
    do begin
      address = random_range(0, (memory == MEMORY_LEAF) ? LEAF_WORDS - 1 : level_words(memory) - 1);
      position = sweep_position(memory, address);
    end while (position_used(
      position, used
    ));
    used.push_back(position);
    return make_error(random_range(0, NUM_LANES - 1), memory, address, uncorrectable, chance(50));
  endfunction

  function automatic logic [NODE_W-1:0] flip_mask(input word_ref_t word);
    logic [NODE_W-1:0] mask;
    mask = NODE_W'(1) << word.first_bit;
    if (word.second_bit != NO_BIT) mask |= NODE_W'(1) << word.second_bit;
    return mask;
  endfunction

  // Stored word of the model, without errors
  function automatic logic [NODE_W-1:0] model_word(input int bank, input word_ref_t word);
    if (word.memory == MEMORY_LEAF) begin
      return NODE_W'(leaf_stored(models[bank].leaf_table[word.lane][word.address]));
    end
    return node_stored(models[bank].node_table[word.lane][word.memory][word.address]);
  endfunction

  function automatic scrub_report_t scrub_expected(input int bank, input word_ref_t word);
    scrub_report_t report;
    report.engine = ENGINE_ID;
    report.bank = bank_t'(bank);
    report.lane = lane_index_t'(word.lane);
    report.memory = memory_t'(word.memory);
    report.address = model_addr_t'(word.address);
    report.syndrome = planted_syndrome(word);
    report.uncorrectable = classify(word.memory, report.syndrome) == ECC_STATUS_UE;
    return report;
  endfunction

  // Plant an error with the engine's injection command
  task automatic inject(input int bank, input word_ref_t word);
    int waited;
    inject_request_t request;
    logic [NODE_W-1:0] stored;
    request.bank = bank_t'(bank);
    request.lane = lane_index_t'(word.lane);
    request.memory = memory_t'(word.memory);
    request.address = model_addr_t'(word.address);
    request.flip = flip_mask(word);
    $display("[cycle %0d] inject: bank %0d lane %0d memory %0d address %0d, flip 0x%08h", cycle,
             bank, word.lane, word.memory, word.address, request.flip);
    @(negedge i_clk);
    i_inject_start   = 1'b1;
    i_inject_request = request;
    @(negedge i_clk);
    i_inject_start = 1'b0;
    waited = 1;
    while (o_inject_done !== 1'b1 && o_inject_refused !== 1'b1 && o_inject_aborted !== 1'b1
           && waited < INJECT_LIMIT) begin
      @(negedge i_clk);
      waited++;
    end
    if (o_inject_done !== 1'b1) begin
      fail($sformatf(
           "inject: not done within %0d cycles (refused %b, aborted %b)",
           waited,
           o_inject_refused,
           o_inject_aborted
           ));
      return;
    end
    $display("[cycle %0d] inject: done after %0d cycles", cycle, waited);

    // Give the write command time to pass the distribution tree
    repeat (SCRUB_SETTLE) @(negedge i_clk);
    backdoor_read(bank, word.lane, word.memory, word.address, stored);
    if (stored !== (model_word(bank, word) ^ flip_mask(word))) begin
      fail($sformatf(
           "inject: stored word 0x%08h, expected 0x%08h",
           stored,
           model_word(
             bank, word
           ) ^ flip_mask(
             word
           )
           ));
    end
  endtask

  // Run the scrub until the bank has finished one more sweep, then stop it and let it settle
  task automatic sweep_once(input int bank, input int writebacks, input string label);
    int sweeps;
    int waited;
    int limit;
    sweeps = int'(o_scrub_sweeps[bank]);
    limit  = SWEEP_LIMIT + WRITEBACK_TIME * writebacks;
    @(negedge i_clk);
    i_scrub_enable = 1'b1;
    waited = 0;
    while (int'(o_scrub_sweeps[bank]) == sweeps && waited < 2 * limit) begin
      @(negedge i_clk);
      waited++;
    end
    i_scrub_enable = 1'b0;
    $display("[cycle %0d] sweep %s: bank %0d swept in %0d cycles, limit %0d", cycle, label, bank,
             waited, limit);
    if (waited > limit) begin
      fail($sformatf("sweep %s: bank %0d took %0d cycles, limit %0d", label, bank, waited, limit));
    end
    if (o_scrub_position[bank] !== '0) begin
      fail($sformatf(
           "sweep %s: bank %0d at position %0d after its sweep", label, bank, o_scrub_position[bank]
           ));
    end
    repeat (SCRUB_SETTLE) @(negedge i_clk);
  endtask

  // Start an injection into a bank that full-rate events keep busy, and cancel it
  task automatic inject_cancel(input int bank);
    word_ref_t word;
    inject_request_t request;
    logic [NODE_W-1:0] stored_before;
    logic [NODE_W-1:0] stored_after;
    int done_seen;
    int aborted_seen;
    word = make_error(random_range(0, NUM_LANES - 1), random_range(0, DEPTH - 1), 0, 1'b0, 1'b1);
    word.address = random_range(0, level_words(word.memory) - 1);
    backdoor_read(bank, word.lane, word.memory, word.address, stored_before);
    request = '{
      bank: bank_t'(bank),
      lane: lane_index_t'(word.lane),
      memory: memory_t'(word.memory),
      address: model_addr_t'(word.address),
      flip: flip_mask(word)
    };
    plan_clear();
    plan_bank_stream(40, bank, 100);
    plan_schedule(1'b0, 0);
    done_seen = 0;
    aborted_seen = 0;
    fork
      run_stream("injection under full-rate events", -1);
      begin
        repeat (3 * NUM_SLOTS) @(negedge i_clk);
        $display("[cycle %0d] inject: bank %0d lane %0d memory %0d address %0d under traffic",
                 cycle, bank, word.lane, word.memory, word.address);
        i_inject_start   = 1'b1;
        i_inject_request = request;
        @(negedge i_clk);
        i_inject_start = 1'b0;
        repeat (INJECT_LIMIT) begin
          @(negedge i_clk);
          done_seen += int'(o_inject_done === 1'b1);
        end
        i_inject_cancel = 1'b1;
        @(negedge i_clk);
        i_inject_cancel = 1'b0;
        aborted_seen += int'(o_inject_aborted === 1'b1);
        repeat (4) begin
          @(negedge i_clk);
          aborted_seen += int'(o_inject_aborted === 1'b1);
        end
        $display("[cycle %0d] inject: cancelled, %0d done and %0d aborted pulses", cycle,
                 done_seen, aborted_seen);
      end
    join
    repeat (SCRUB_SETTLE) @(negedge i_clk);
    backdoor_read(bank, word.lane, word.memory, word.address, stored_after);
    if (done_seen != 0 || aborted_seen != 1) begin
      fail($sformatf(
           "inject under traffic: %0d done and %0d aborted pulses, expected 0 and 1",
           done_seen,
           aborted_seen
           ));
    end
    if (stored_after !== stored_before) begin
      fail($sformatf(
           "inject under traffic: word changed from 0x%08h to 0x%08h after the cancel",
           stored_before,
           stored_after
           ));
    end
  endtask

  // Read the node-word injections that the reference model drew for this run
  task automatic read_references(ref reference_t references[$]);
    string path;
    string directory;
    int file;
    int count;
    int fields;
    int lane;
    int memory;
    int address;
    int first_bit;
    int second_bit;
    int uncorrectable;
    logic [NODE_BITS-1:0] data;
    logic [NODE_W-1:0] stored;
    logic [NODE_W-1:0] injected;
    logic [CHECK_BITS-1:0] syndrome;
    logic [NODE_W-1:0] repaired;
    reference_t entry;
    references.delete();
    if (!$value$plusargs("DIR=%s", directory)) directory = ".";
    path = {directory, "/scrub_inject.txt"};
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("scrub: cannot open %s, written by dv/engine/gen.py", path));
      return;
    end
    if ($fscanf(file, "%d", count) != 1 || count <= 0) begin
      fail($sformatf("scrub: %s has no injection count", path));
      $fclose(file);
      return;
    end
    for (int index = 0; index < count; index++) begin
      fields = $fscanf(
        file,
        "%d %d %d %d %d %h %h %h %h %d %h",
        lane,
        memory,
        address,
        first_bit,
        second_bit,
        data,
        stored,
        injected,
        syndrome,
        uncorrectable,
        repaired
      );
      if (fields != 11 || lane >= NUM_LANES || memory >= DEPTH
          || address >= level_words(memory)) begin
        fail($sformatf("scrub: line %0d of %s is not a node injection of this build", index + 2,
                       path));
        break;
      end
      entry.word.lane = lane;
      entry.word.memory = memory;
      entry.word.address = address;
      entry.word.first_bit = first_bit;
      entry.word.second_bit = (second_bit < 0) ? NO_BIT : second_bit;
      entry.data = data;
      entry.stored = stored;
      entry.injected = injected;
      entry.syndrome = syndrome;
      entry.uncorrectable = uncorrectable[0];
      entry.repaired = repaired;
      references.push_back(entry);
    end
    $fclose(file);
    $display("scrub: %0d node-word injections read from %s", references.size(), path);
  endtask

  function automatic scrub_report_t reference_report(input int bank, input reference_t entry);
    scrub_report_t report;
    report.engine = ENGINE_ID;
    report.bank = bank_t'(bank);
    report.lane = lane_index_t'(entry.word.lane);
    report.memory = memory_t'(entry.word.memory);
    report.address = model_addr_t'(entry.word.address);
    report.syndrome = entry.syndrome;
    report.uncorrectable = entry.uncorrectable;
    return report;
  endfunction

  // Compare the scrub reports and counts with the expected findings
  task automatic check_scrub(input int bank, input scrub_report_t expected[$],
                             input string label);
    int found;
    int corrected;
    int uncorrectable;
    scrub_report_t report;
    scrub_report_t leftover[$];
    leftover = scrub_seen;
    corrected = 0;
    uncorrectable = 0;
    foreach (expected[index]) begin
      report = expected[index];
      if (report.uncorrectable) uncorrectable++;
      else corrected++;
      found = -1;
      foreach (leftover[candidate]) begin
        if (leftover[candidate] === report) begin
          found = candidate;
          break;
        end
      end
      if (found < 0) fail($sformatf("scrub %s: report missing: %s", label, scrub_text(report)));
      else leftover.delete(found);
    end
    foreach (leftover[index]) begin
      fail($sformatf("scrub %s: unexpected report: %s", label, scrub_text(leftover[index])));
    end
    $display("scrub %s: %0d reports, counts CE %0d %0d, UE %0d %0d", label, scrub_seen.size(),
             scrub_ce_count[0], scrub_ce_count[1], scrub_ue_count[0], scrub_ue_count[1]);
    for (int other = 0; other < NUM_BANKS; other++) begin
      if (scrub_ce_count[other] != ((other == bank) ? corrected : 0)
          || scrub_ue_count[other] != ((other == bank) ? uncorrectable : 0)) begin
        fail($sformatf(
             "scrub %s: bank %0d counted %0d CE and %0d UE, expected %0d and %0d",
             label,
             other,
             scrub_ce_count[other],
             scrub_ue_count[other],
             (other == bank) ? corrected : 0,
             (other == bank) ? uncorrectable : 0
             ));
      end
    end
    scrub_seen.delete();
    scrub_ce_count = '{default: 0};
    scrub_ue_count = '{default: 0};
  endtask

  // Compare planted words with the model through the backdoor, repaired or still in error
  task automatic check_words(input int bank, input word_ref_t words[$], input string label);
    logic [NODE_W-1:0] stored;
    logic [NODE_W-1:0] expected;
    foreach (words[word]) begin
      expected = model_word(bank, words[word]);
      if (classify(words[word].memory, planted_syndrome(words[word])) == ECC_STATUS_UE) begin
        expected ^= flip_mask(words[word]);
      end
      backdoor_read(bank, words[word].lane, words[word].memory, words[word].address, stored);
      $display("scrub %s: lane %0d memory %0d address %0d holds 0x%08h, expected 0x%08h", label,
               words[word].lane, words[word].memory, words[word].address, stored, expected);
      if (stored !== expected) begin
        fail($sformatf(
             "scrub %s: lane %0d memory %0d address %0d holds 0x%08h, expected 0x%08h",
             label,
             words[word].lane,
             words[word].memory,
             words[word].address,
             stored,
             expected
             ));
      end
    end
  endtask

  // Compare injected words with the reference model's word after the sweep
  task automatic check_references(input int bank, input reference_t references[$],
                                  input string label);
    logic [NODE_W-1:0] stored;
    foreach (references[index]) begin
      backdoor_read(bank, references[index].word.lane, references[index].word.memory,
                    references[index].word.address, stored);
      $display("scrub %s: injected lane %0d memory %0d address %0d holds 0x%08h, reference 0x%08h",
               label, references[index].word.lane, references[index].word.memory,
               references[index].word.address, stored, references[index].repaired);
      if (stored !== references[index].repaired) begin
        fail($sformatf(
             "scrub %s: injected lane %0d memory %0d address %0d holds 0x%08h, reference 0x%08h",
             label,
             references[index].word.lane,
             references[index].word.memory,
             references[index].word.address,
             stored,
             references[index].repaired
             ));
      end
    end
  endtask

  // Plant CEs and a UE in one bank, sweep it while events of the other bank run, and find the
  // CEs repaired and the UE left
  task automatic test_scrub();
    int bank;
    int used[$];
    word_ref_t planted[$];
    word_ref_t errors_left[$];
    word_ref_t word;
    reference_t references[$];
    reference_t references_left[$];
    scrub_report_t expected[$];
    logic [NODE_W-1:0] stored;
    int writebacks;
    watchdog_limit = cycle + 300_000;
    start_sequence_numbers();
    bank = 1 - test_bank;
    models[0].make_random_model(85, 50, 4);
    models[1].make_random_model(85, 50, 4);

    // Put the reference model's node words into the swept bank before it is loaded
    read_references(references);
    foreach (references[index]) begin
      models[bank].node_table[references[index].word.lane][references[index].word.memory]
          [references[index].word.address] = node_data_t'(references[index].data);
      if (node_stored(node_data_t'(references[index].data)) !== references[index].stored) begin
        fail($sformatf("scrub: check bits of node data 0x%06h are 0x%02h, reference word 0x%08h",
                       references[index].data, check_of(references[index].data),
                       references[index].stored));
      end
    end
    load_and_verify(0, "first model", 0);
    load_and_verify(1, "second model", 0);

    // Plant CEs in the leaf, a flop level and a macro level, and a UE anywhere. The first
    // positions stay clear, which a sweep may start before the scrub stops.
    used = '{0, 1, 2, 3};
    foreach (references[index]) begin
      used.push_back(sweep_position(references[index].word.memory,
                                    references[index].word.address));
    end
    for (int index = 0; index < 4; index++) begin
      case (index)
        0: word = scrub_error(MEMORY_LEAF, 1'b0, used);
        1: word = scrub_error(random_range(0, 1), 1'b0, used);
        2: word = scrub_error(random_range(2, DEPTH - 1), 1'b0, used);
        default: word = scrub_error(random_range(0, MEMORY_LEAF), 1'b1, used);
      endcase
      $display("scrub: plant %s at lane %0d memory %0d address %0d, bits %0d %0d",
               (index == 3) ? "UE" : "CE", word.lane, word.memory, word.address,
               int'(word.first_bit), (word.second_bit == NO_BIT) ? -1 : int'(word.second_bit));
      flip_now(bank, word.lane, word.memory, word.address, word.first_bit);
      if (word.second_bit != NO_BIT) begin
        flip_now(bank, word.lane, word.memory, word.address, word.second_bit);
      end
      planted.push_back(word);
    end
    word = scrub_error(random_range(0, MEMORY_LEAF), 1'b0, used);
    inject(bank, word);
    planted.push_back(word);
    writebacks = 4;

    // Inject the node words of the reference model, level 0 and a RAM level in each lane
    foreach (references[index]) begin
      inject(bank, references[index].word);
      backdoor_read(bank, references[index].word.lane, references[index].word.memory,
                    references[index].word.address, stored);
      if (stored !== references[index].injected) begin
        fail($sformatf("inject: lane %0d memory %0d address %0d holds 0x%08h, reference 0x%08h",
                       references[index].word.lane, references[index].word.memory,
                       references[index].word.address, stored, references[index].injected));
      end
      if (!references[index].uncorrectable) writebacks++;
    end

    // Sweep while events of the other bank run
    plan_clear();
    plan_bank_stream(120, test_bank, 50);
    plan_schedule(1'b1, 10);
    scrub_seen.delete();
    scrub_ce_count = '{default: 0};
    scrub_ue_count = '{default: 0};
    fork
      run_stream("beside the sweep", -1);
      sweep_once(bank, writebacks, "with planted errors");
    join
    expected.delete();
    foreach (planted[index]) expected.push_back(scrub_expected(bank, planted[index]));
    foreach (references[index]) expected.push_back(reference_report(bank, references[index]));
    check_scrub(bank, expected, "first sweep");
    check_words(bank, planted, "after the first sweep");
    check_references(bank, references, "after the first sweep");

    // The next sweep finds the UE alone
    errors_left.delete();
    foreach (planted[index]) begin
      if (classify(planted[index].memory, planted_syndrome(planted[index])) == ECC_STATUS_UE) begin
        errors_left.push_back(planted[index]);
      end
    end
    foreach (references[index]) begin
      if (references[index].uncorrectable) references_left.push_back(references[index]);
    end
    sweep_once(bank, 0, "with the UE left");
    expected.delete();
    foreach (errors_left[index]) expected.push_back(scrub_expected(bank, errors_left[index]));
    foreach (references_left[index]) begin
      expected.push_back(reference_report(bank, references_left[index]));
    end
    check_scrub(bank, expected, "second sweep");

    // Mend the UE, then decide events of both banks with both banks swept
    foreach (errors_left[index]) begin
      flip_now(bank, errors_left[index].lane, errors_left[index].memory, errors_left[index].address,
               errors_left[index].first_bit);
      flip_now(bank, errors_left[index].lane, errors_left[index].memory, errors_left[index].address,
               errors_left[index].second_bit);
    end
    foreach (references_left[index]) begin
      flip_now(bank, references_left[index].word.lane, references_left[index].word.memory,
               references_left[index].word.address, references_left[index].word.first_bit);
      flip_now(bank, references_left[index].word.lane, references_left[index].word.memory,
               references_left[index].word.address, references_left[index].word.second_bit);
    end
    errors_left.delete();
    expected.delete();
    plan_clear();
    plan_bank_stream(200, -1, 60);
    plan_schedule(1'b1, 10);
    @(negedge i_clk);
    i_scrub_enable = 1'b1;
    run_stream("both banks swept", -1);
    i_scrub_enable = 1'b0;
    repeat (SCRUB_SETTLE) @(negedge i_clk);
    check_scrub(bank, expected, "clean banks");
    backdoor_compare(0);
    backdoor_compare(1);

    // An injection that the walk keeps waiting ends with its cancel and writes nothing
    inject_cancel(test_bank);
    backdoor_compare(test_bank);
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
    scrub_ce_count = '{default: 0};
    scrub_ue_count = '{default: 0};
    i_rst_n = 1'b0;
    i_bank_valid = '0;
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
      "ecc": test_ecc(80);
      "scrub": test_scrub();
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
