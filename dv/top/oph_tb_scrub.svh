// Scrub tests

  // -------------------------------------------------------------------------
  // Scrub registers, fields and limits

  localparam int SCRUB_COUNT_REJECTED = 2;
  localparam int SCRUB_COUNT_OVERRUN = 1;
  localparam int SCRUB_COUNT_UNCORRECTABLE = 6;
  localparam int SCRUB_COUNT_CORRECTED = 7;
  localparam int SCRUB_COUNT_CE = 8;
  localparam int SCRUB_COUNT_UE = 9;

  localparam int SCRUB_CAUSE_ECC_UE = 2;
  localparam int SCRUB_CAUSE_SWAP_ERR = 8;
  localparam int SCRUB_CAUSE_ECC_CE = 9;

  localparam int SCRUB_STATE_IDLE = 0;
  localparam int SCRUB_STATE_PENDING = 1;
  localparam int SCRUB_STATE_DONE = 2;
  localparam int SCRUB_STATE_REFUSED = 3;
  localparam int SCRUB_STATE_ABORTED = 4;

  localparam int SCRUB_LEAF = 7;
  localparam int SCRUB_NODE_DATA_BITS = 23;
  localparam int SCRUB_LEAF_DATA_BITS = 16;
  localparam int SCRUB_NODE_WORD_BITS = 29;
  localparam int SCRUB_LEAF_WORD_BITS = 22;
  localparam int SCRUB_NODE_POSITIONS = 2032;
  localparam int SCRUB_ALL_POSITIONS = 2048;

  // Sweep of an idle bank with INTERVAL 0 and no CE, and the cost of one write-back
  localparam int SCRUB_SWEEP_BOUND = 2048;
  localparam int SCRUB_WRITEBACK_COST = 32;
  localparam int SCRUB_INJECT_SETTLE = 16;
  localparam int SCRUB_RELEASE_BOUND = 32;

  // The monitor records a write at the edge of its cycle and the host a BVALID one edge early,
  // so a write in the BVALID cycle shows one cycle after it
  localparam int SCRUB_CLAIM_SLACK = 1;

  // Check bit j covers the data bits set in row j, leaf words use bits 15:0
  localparam logic [SCRUB_NODE_DATA_BITS-1:0] SCRUB_ROW[6] = '{
    23'h7003FF, 23'h70FC0F, 23'h771C71, 23'h3B6592, 23'h5DAAA4, 23'h6ED348
  };

  typedef logic [SCRUB_NODE_WORD_BITS-1:0] scrub_word_t;

  // One stored word of a model memory
  typedef struct {
    int engine;
    int bank;
    int lane;
    int memory;
    int address;
  } scrub_site_t;

  // -------------------------------------------------------------------------
  // Code, image and position arithmetic

  function automatic int scrub_data_bits(input int memory);
    return (memory == SCRUB_LEAF) ? SCRUB_LEAF_DATA_BITS : SCRUB_NODE_DATA_BITS;
  endfunction

  function automatic int scrub_word_bits(input int memory);
    return (memory == SCRUB_LEAF) ? SCRUB_LEAF_WORD_BITS : SCRUB_NODE_WORD_BITS;
  endfunction

  function automatic logic [5:0] scrub_check(input logic [SCRUB_NODE_DATA_BITS-1:0] data,
                                             input int memory);
    logic [5:0] check;
    logic [SCRUB_NODE_DATA_BITS-1:0] used;
    used = (memory == SCRUB_LEAF) ? (data & 23'hFFFF) : data;
    for (int j = 0; j < 6; j++) check[j] = ^(used & SCRUB_ROW[j]);
    return check;
  endfunction

  // Stored word with its check bits above the data
  function automatic scrub_word_t scrub_encode(input logic [SCRUB_NODE_DATA_BITS-1:0] data,
                                               input int memory);
    scrub_word_t word;
    word = '0;
    if (memory == SCRUB_LEAF) begin
      word[15:0]  = data[15:0];
      word[21:16] = scrub_check(data, memory);
    end else begin
      word[22:0]  = data;
      word[28:23] = scrub_check(data, memory);
    end
    return word;
  endfunction

  // Syndrome of one inverted stored bit
  function automatic logic [5:0] scrub_bit_syndrome(input int memory, input int bit_index);
    logic [5:0] column;
    if (bit_index >= scrub_data_bits(memory)) return 6'(1) << (bit_index - scrub_data_bits(memory));
    for (int j = 0; j < 6; j++) column[j] = SCRUB_ROW[j][bit_index];
    return column;
  endfunction

  function automatic logic [5:0] scrub_syndrome(input int memory, input int first_bit,
                                                input int second_bit);
    logic [5:0] syndrome;
    syndrome = scrub_bit_syndrome(memory, first_bit);
    if (second_bit >= 0) syndrome ^= scrub_bit_syndrome(memory, second_bit);
    return syndrome;
  endfunction

  function automatic scrub_word_t scrub_flip_mask(input int first_bit, input int second_bit);
    scrub_word_t mask;
    mask = '0;
    mask[first_bit] = 1'b1;
    if (second_bit >= 0) mask[second_bit] = 1'b1;
    return mask;
  endfunction

  function automatic int scrub_node_vector_beats();
    return (24 * NUM_LANES + 127) / 128;
  endfunction

  function automatic int scrub_leaf_vector_beats();
    return (16 * NUM_LANES + 127) / 128;
  endfunction

  // Data of one word as the image in DRAM holds it
  function automatic logic [SCRUB_NODE_DATA_BITS-1:0] scrub_image_data(input int image,
                                                                       input int lane,
                                                                       input int memory,
                                                                       input int address);
    int first;
    int beat;
    int offset;
    int vector;
    logic [255:0] pair;
    first = u_dram.beat_index(mf($sformatf("image_%0d_base", image))) + 1 + 8 + NUM_LANES;
    if (memory == SCRUB_LEAF) begin
      beat = first + SCRUB_NODE_POSITIONS * scrub_node_vector_beats()
          + address * scrub_leaf_vector_beats() + (16 * lane) / 128;
      offset = (16 * lane) % 128;
      return SCRUB_NODE_DATA_BITS'(u_dram.mem[beat][offset+:16]);
    end
    vector = 16 * ((1 << memory) - 1) + address;
    beat = first + vector * scrub_node_vector_beats() + (24 * lane) / 128;
    offset = (24 * lane) % 128;
    pair = {u_dram.mem[beat+1], u_dram.mem[beat]};
    return pair[offset+:SCRUB_NODE_DATA_BITS];
  endfunction

  function automatic scrub_word_t scrub_image_word(input int image, input scrub_site_t site);
    return scrub_encode(scrub_image_data(image, site.lane, site.memory, site.address), site.memory);
  endfunction

  // Sweep position that reads a word
  function automatic int scrub_position_of(input scrub_site_t site);
    if (site.memory == SCRUB_LEAF) return site.address;
    return 16 * ((1 << site.memory) - 1) + site.address;
  endfunction

  // Node word read at a position below 2,032
  function automatic scrub_site_t scrub_node_at(input int engine, input int bank, input int lane,
                                                input int position);
    scrub_site_t site;
    site.engine = engine;
    site.bank = bank;
    site.lane = lane;
    site.memory = 0;
    while (position >= 16 * ((1 << (site.memory + 1)) - 1)) site.memory++;
    site.address = position - 16 * ((1 << site.memory) - 1);
    return site;
  endfunction

  function automatic scrub_site_t scrub_site(input int engine, input int bank, input int lane,
                                             input int memory, input int address);
    scrub_site_t site;
    site.engine = engine;
    site.bank = bank;
    site.lane = lane % NUM_LANES;
    site.memory = memory;
    site.address = address;
    return site;
  endfunction

  function automatic string scrub_site_name(input scrub_site_t site);
    return $sformatf("engine %0d bank %0d lane %0d memory %0d address %0d", site.engine, site.bank,
                     site.lane, site.memory, site.address);
  endfunction

  // Log and injection register layout
  function automatic logic [31:0] scrub_where(input scrub_site_t site);
    return 32'(site.engine) | (32'(site.bank) << 1) | (32'(site.lane) << 8)
        | (32'(site.memory) << 16) | (32'(site.address) << 20);
  endfunction

  function automatic logic [31:0] scrub_bits_value(input int first_bit, input int second_bit);
    if (second_bit < 0) return 32'(first_bit);
    return 32'(first_bit) | (32'(second_bit) << 8) | 32'h1_0000;
  endfunction

  // -------------------------------------------------------------------------
  // Model RAM backdoor read

  int scrub_peek_engine = 0;
  int scrub_peek_bank = 0;
  int scrub_peek_lane = 0;
  int scrub_peek_memory = 0;
  int scrub_peek_address = 0;
  scrub_word_t scrub_peek_word;
  bit scrub_peek_ack = 0;
  scrub_word_t scrub_peek_leaf_word;
  bit scrub_peek_leaf_ack = 0;
  int scrub_peek_request = 0;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_scrub_peek_engine
    for (genvar l = 0; l < NUM_LANES; l++) begin : gen_scrub_peek_lane
      for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_scrub_peek_bank
        for (genvar k = 0; k < DEPTH; k++) begin : gen_scrub_peek_level
          always begin
            @(scrub_peek_request);
            if (scrub_peek_engine == e && scrub_peek_bank == b && scrub_peek_lane == l
                && scrub_peek_memory == k) begin
              scrub_peek_word = scrub_word_t'(
                  u_dut.gen_engine[e].u_engine.gen_lane[l].u_lane.gen_level[k].gen_bank[b].u_ram
                  .backdoor_read(
                  scrub_peek_address));
              scrub_peek_ack = 1'b1;
            end
          end
        end
        always begin
          @(scrub_peek_request);
          if (scrub_peek_engine == e && scrub_peek_bank == b && scrub_peek_lane == l
              && scrub_peek_memory == SCRUB_LEAF) begin
            scrub_peek_leaf_word = scrub_word_t'(
                u_dut.gen_engine[e].u_engine.gen_lane[l].u_leaf.gen_bank[b].u_ram.backdoor_read(
                scrub_peek_address));
            scrub_peek_leaf_ack = 1'b1;
          end
        end
      end
    end
  end

  task automatic scrub_peek(input scrub_site_t site, output scrub_word_t word);
    scrub_peek_engine = site.engine;
    scrub_peek_bank = site.bank;
    scrub_peek_lane = site.lane;
    scrub_peek_memory = site.memory;
    scrub_peek_address = site.address;
    scrub_peek_ack = 1'b0;
    scrub_peek_leaf_ack = 1'b0;
    scrub_peek_request++;
    if (site.memory == SCRUB_LEAF) begin
      wait (scrub_peek_leaf_ack == 1'b1);
      word = scrub_peek_leaf_word;
    end else begin
      wait (scrub_peek_ack == 1'b1);
      word = scrub_peek_word;
    end
    word &= (scrub_word_t'(1) << scrub_word_bits(site.memory)) - 1;
  endtask

  // Stored word against the encoded word of an image
  task automatic scrub_expect_image(input string what, input scrub_site_t site, input int image);
    scrub_word_t word;
    scrub_word_t want;
    scrub_peek(site, word);
    want = scrub_image_word(image, site);
    if (word !== want) begin
      fail($sformatf("%s: %s stores 0x%08h, image %0d encodes 0x%08h", what, scrub_site_name(site),
                     word, image, want));
    end
  endtask

  // -------------------------------------------------------------------------
  // Register access by offset

  task automatic scrub_write(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] data,
                             input longint launch = -1);
    logic [1:0] response;
    u_host.write(address, data, 4'hF, response, last_bvalid, launch);
    if (response !== RESP_OKAY) begin
      fail($sformatf("write of 0x%03h answered %0d", address, response));
    end
  endtask

  task automatic scrub_read(input logic [CSR_ADDR_W-1:0] address, output logic [31:0] data);
    logic [1:0] response;
    u_host.read(address, data, response, last_rvalid);
    if (response !== RESP_OKAY) fail($sformatf("read of 0x%03h answered %0d", address, response));
  endtask

  task automatic scrub_counter(input int index, output longint value);
    logic [31:0] data;
    scrub_read(reg_address("COUNTER", index), data);
    value = longint'(data);
  endtask

  task automatic scrub_counter_expect(input string what, input int index, input longint value);
    longint seen;
    scrub_counter(index, seen);
    if (seen != value) fail($sformatf("%s: counter %0d reads %0d, expected %0d", what, index, seen,
                                      value));
  endtask

  task automatic scrub_enable(input int interval, input longint launch = -1);
    scrub_write(reg_address("SCRUB_CTRL"), (32'(interval) << 16) | 32'h1, launch);
  endtask

  // Disable and let a read in flight finish
  task automatic scrub_disable();
    scrub_write(reg_address("SCRUB_CTRL"), 32'h0);
    wait_cycles(64);
  endtask

  task automatic scrub_position(input int engine, input int bank, output int position);
    logic [31:0] data;
    scrub_read(reg_address("SCRUB_POSITION", engine), data);
    position = (bank != 0) ? int'(data[26:16]) : int'(data[10:0]);
  endtask

  task automatic scrub_sweeps(input int engine, input int bank, output int sweeps);
    logic [31:0] data;
    scrub_read(reg_address("SCRUB_SWEEPS", engine), data);
    sweeps = (bank != 0) ? int'(data[31:16]) : int'(data[15:0]);
  endtask

  task automatic scrub_bank_ue(output logic [1:0] bank_ue);
    logic [31:0] data;
    scrub_read(reg_address("SCRUB_STATUS"), data);
    bank_ue = data[1:0];
  endtask

  task automatic scrub_cause(input int cause, output bit value);
    logic [31:0] data;
    scrub_read(reg_address("IRQ_STATUS"), data);
    value = data[cause];
  endtask

  task automatic scrub_cause_clear(input int cause);
    scrub_write(reg_address("IRQ_STATUS"), 32'h1 << cause);
  endtask

  // Scrub log against one finding; a negative syndrome skips the finding's fields
  task automatic scrub_log_expect(input string what, input bit valid, input bit overflow,
                                  input bit ue, input int syndrome, input scrub_site_t site);
    logic [31:0] status;
    logic [31:0] where;
    scrub_read(reg_address("SCRUB_LOG_STATUS"), status);
    scrub_read(reg_address("SCRUB_LOG_WHERE"), where);
    $display("tb: %s: SCRUB_LOG_STATUS 0x%08h SCRUB_LOG_WHERE 0x%08h", what, status, where);
    if (status[0] !== valid || status[1] !== overflow) begin
      fail($sformatf("%s: SCRUB_LOG_STATUS 0x%08h, expected VALID %0d OVERFLOW %0d", what, status,
                     valid, overflow));
    end
    if (valid && syndrome >= 0) begin
      if (status[2] !== ue || status[13:8] !== 6'(syndrome)) begin
        fail($sformatf("%s: SCRUB_LOG_STATUS 0x%08h, expected UE %0d syndrome 0x%02h", what,
                       status, ue, syndrome));
      end
      if (where !== scrub_where(site)) begin
        fail($sformatf("%s: SCRUB_LOG_WHERE 0x%08h, expected 0x%08h (%s)", what, where,
                       scrub_where(site), scrub_site_name(site)));
      end
    end
  endtask

  task automatic scrub_log_clear();
    logic [31:0] status;
    scrub_write(reg_address("SCRUB_LOG_STATUS"), 32'h1);
    scrub_read(reg_address("SCRUB_LOG_STATUS"), status);
    if (status !== 0) fail($sformatf("SCRUB_LOG_STATUS 0x%08h after its clear", status));
  endtask

  // Walk logs and counters untouched by the scrubber
  task automatic scrub_walk_quiet(input string what);
    logic [31:0] data;
    longint value;
    bit cause;
    scrub_read(reg_address("CE_STATUS"), data);
    if (data !== 0) fail($sformatf("%s: CE_STATUS 0x%08h, the walk read no CE", what, data));
    scrub_read(reg_address("UE_STATUS"), data);
    if (data !== 0) fail($sformatf("%s: UE_STATUS 0x%08h, the walk read no UE", what, data));
    scrub_counter(SCRUB_COUNT_CORRECTED, value);
    if (value != 0) fail($sformatf("%s: CORRECTED reads %0d", what, value));
    scrub_counter(SCRUB_COUNT_UNCORRECTABLE, value);
    if (value != 0) fail($sformatf("%s: UNCORRECTABLE reads %0d", what, value));
    scrub_cause(SCRUB_CAUSE_ECC_CE, cause);
    if (cause) fail($sformatf("%s: ECC_CE cause set by the scrubber", what));
  endtask

  // -------------------------------------------------------------------------
  // Injection

  task automatic scrub_inject_state(output int state);
    logic [31:0] data;
    scrub_read(reg_address("ECC_INJECT_STATUS"), data);
    state = int'(data[2:0]);
  endtask

  task automatic scrub_inject_go(input scrub_site_t site, input int first_bit,
                                 input int second_bit, input longint launch = -1);
    scrub_write(reg_address("ECC_INJECT_WHERE"), scrub_where(site));
    scrub_write(reg_address("ECC_INJECT_BITS"), scrub_bits_value(first_bit, second_bit));
    scrub_write(reg_address("ECC_INJECT_CTRL"), 32'h1, launch);
  endtask

  // Poll until the injection leaves PENDING
  task automatic scrub_inject_wait(input string what, input longint limit, output int state,
                                   output longint seen);
    longint started;
    started = cycle;
    do begin
      scrub_inject_state(state);
    end while (state == SCRUB_STATE_PENDING && cycle < started + limit);
    seen = last_rvalid;
    if (state == SCRUB_STATE_PENDING) begin
      fail($sformatf("%s: injection still PENDING after %0d cycles", what, limit));
    end
  endtask

  // Plant an error with ECC_INJECT and check the stored word; returns the word before it.
  // The word is watched from the GO on, because the sweep may repair a CE within the 16 cycles
  // that DONE allows for the write.
  task automatic scrub_plant(input string what, input scrub_site_t site, input int image,
                             input int first_bit, input int second_bit, output scrub_word_t clean,
                             output longint done_cycle);
    scrub_word_t word;
    scrub_word_t flipped;
    int state;
    bit watching;
    bit seen_flipped;
    scrub_peek(site, clean);
    if (clean !== scrub_image_word(image, site)) begin
      fail($sformatf("%s: %s stores 0x%08h before the injection, image %0d encodes 0x%08h", what,
                     scrub_site_name(site), clean, image, scrub_image_word(image, site)));
    end
    flipped = clean ^ scrub_flip_mask(first_bit, second_bit);
    watching = 1;
    seen_flipped = 0;
    fork
      while (watching) begin
        @(negedge clk);
        scrub_peek(site, word);
        if (word === flipped) seen_flipped = 1;
      end
      begin
        scrub_inject_go(site, first_bit, second_bit);
        scrub_inject_wait(what, 40000, state, done_cycle);
        while (cycle < done_cycle + SCRUB_INJECT_SETTLE) @(posedge clk);
        @(negedge clk);
        @(negedge clk);
        watching = 0;
      end
    join
    $display("tb: %s: injection into %s ended in STATE %0d at cycle %0d, word 0x%08h to 0x%08h",
             what, scrub_site_name(site), state, done_cycle, clean, flipped);
    if (state != SCRUB_STATE_DONE) begin
      fail($sformatf("%s: injection into %s ended in STATE %0d", what, scrub_site_name(site),
                     state));
    end else if (!seen_flipped) begin
      fail($sformatf("%s: %s never stored 0x%08h by 16 cycles after DONE", what,
                     scrub_site_name(site), flipped));
    end
  endtask

  // Poll the stored word every cycle until it equals a value; seen is -1 on time-out
  task automatic scrub_wait_word(input scrub_site_t site, input scrub_word_t want,
                                 input longint limit, output longint seen);
    scrub_word_t word;
    longint started;
    started = cycle;
    seen = -1;
    while (cycle <= started + limit) begin
      @(negedge clk);
      scrub_peek(site, word);
      if (word === want) begin
        seen = cycle;
        return;
      end
    end
  endtask

  // Repair of a planted CE within one sweep plus its write-back, counted once in SCRUB_CE
  task automatic scrub_expect_repair(input string what, input scrub_site_t site,
                                     input scrub_word_t clean, input longint done_cycle,
                                     input int first_bit, inout longint scrub_ce);
    longint seen;
    longint limit;
    longint value;
    limit = SCRUB_INJECT_SETTLE + SCRUB_SWEEP_BOUND + SCRUB_WRITEBACK_COST;
    scrub_wait_word(site, clean, done_cycle + limit - cycle, seen);
    if (seen < 0) begin
      fail($sformatf("%s: CE at %s not repaired within %0d cycles of DONE (cycle %0d)", what,
                     scrub_site_name(site), limit, done_cycle));
      return;
    end
    $display("tb: %s: CE at %s repaired at cycle %0d, %0d cycles after DONE read", what,
             scrub_site_name(site), seen, seen - done_cycle);
    scrub_ce++;
    scrub_counter(SCRUB_COUNT_CE, value);
    if (value != scrub_ce) fail($sformatf("%s: SCRUB_CE reads %0d, expected %0d", what, value,
                                          scrub_ce));
    scrub_log_expect(what, 1'b1, 1'b0, 1'b0, int'(scrub_syndrome(site.memory, first_bit, -1)),
                     site);
    scrub_log_clear();
  endtask

  // Wait until the sweep count of a bank has moved on by a number of sweeps in both engines
  task automatic scrub_wait_sweeps(input string what, input int bank, input int count,
                                   input longint limit);
    int start[NUM_ENGINES];
    int now;
    longint started;
    bit done;
    started = cycle;
    for (int e = 0; e < NUM_ENGINES; e++) scrub_sweeps(e, bank, start[e]);
    do begin
      wait_cycles(32);
      done = 1;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        scrub_sweeps(e, bank, now);
        if (((now - start[e]) & 32'hFFFF) < count) done = 0;
      end
    end while (!done && cycle < started + limit);
    if (!done) fail($sformatf("%s: bank %0d did not complete %0d sweeps in %0d cycles", what, bank,
                              count, limit));
  endtask

  // -------------------------------------------------------------------------
  // Traffic

  // End a gap-free segment after the last beat of an event
  task automatic scrub_stop_stream();
    if (!u_stream.busy()) return;
    do @(negedge clk); while (u_stream.current_beat != BEATS_PER_EVENT - 1 && u_stream.busy());
    u_stream.abort_request = 1;
    while (u_stream.busy()) @(posedge clk);
    u_stream.abort_request = 0;
    $display("tb: stream stopped after event %0d at cycle %0d", u_stream.current_index, cycle);
  endtask

  // No event lost among those sent
  task automatic scrub_check_no_loss();
    longint value;
    longint sent;
    scrub_counter(SCRUB_COUNT_REJECTED, value);
    if (value != 0 || u_sb.total_rejected != 0) fail($sformatf("%0d events rejected", value));
    scrub_counter(SCRUB_COUNT_OVERRUN, value);
    if (value != 0 || u_sb.total_overrun != 0) fail($sformatf("%0d events overrun", value));
    sent = longint'(u_sb.first_cycle_by_index.num());
    if (u_sb.total_accepted != sent) begin
      fail($sformatf("%0d of %0d events sent were accepted", u_sb.total_accepted, sent));
    end
    $display("tb: %0d events sent and accepted", sent);
  endtask

  task automatic scrub_require_traffic(input string what);
    if (!u_stream.busy()) fail($sformatf("%s: the traffic ended before this step", what));
  endtask

  // Bring-up with bank 0 loaded directly and bank 1 in the background, both idle
  task automatic scrub_two_banks(input int bank1_image);
    longint started;
    longint ended;
    int state;
    bringup();
    program_config(0);
    load(0);
    background_load_start(bank1_image, started);
    background_load_wait(bank1_image, 0, ended, 1);
    compare_generator_totals = 0;
    scrub_quiet = 0;

    // Check that no injection has run since reset
    scrub_inject_state(state);
    if (state != SCRUB_STATE_IDLE) fail($sformatf("ECC_INJECT_STATUS STATE %0d after reset", state));
  endtask

  // -------------------------------------------------------------------------
  // CE repair and UE report in the inactive bank under full-rate traffic

  task automatic test_scrub_repair();
    scrub_site_t plants[5];
    int bits[5];
    scrub_site_t ue_site;
    scrub_word_t clean;
    scrub_word_t word;
    longint done_cycle;
    longint scrub_ce;
    longint value;
    logic [1:0] bank_ue;
    bit cause;
    int image;
    int under_traffic;
    image = int'(mf("variant_1_image"));
    scrub_two_banks(image);
    u_host.max_delay = 0;

    // Data bits of a node and a leaf, check bits of both, and a default-left bit
    plants[0] = scrub_site(0, 1, 0, 0, 3);
    bits[0] = 5;
    plants[1] = scrub_site(1, 1, 1, 6, 1000);
    bits[1] = 23 + 2;
    plants[2] = scrub_site(0, 1, 1, SCRUB_LEAF, 1500);
    bits[2] = 15;
    plants[3] = scrub_site(1, 1, 0, SCRUB_LEAF, 7);
    bits[3] = 16 + 4;
    plants[4] = scrub_site(0, 1, 0, 3, 77);
    bits[4] = 22;
    ue_site = scrub_site(1, 1, 1, 5, 300);
    scrub_ce = 0;
    under_traffic = 0;

    scrub_enable(0);
    fork
      play(0);
      begin
        wait_index(int'(mf("start_event")));

        // Every CE repaired within a sweep and counted once
        for (int i = 0; i < 5; i++) begin
          if (u_stream.busy()) under_traffic++;
          scrub_plant($sformatf("CE %0d", i), plants[i], image, bits[i], -1, clean, done_cycle);
          scrub_expect_repair($sformatf("CE %0d", i), plants[i], clean, done_cycle, bits[i],
                              scrub_ce);
          scrub_expect_image($sformatf("CE %0d after repair", i), plants[i], image);
        end

        // A further sweep finds nothing
        scrub_wait_sweeps("second sweep", 1, 2, 4 * SCRUB_SWEEP_BOUND);
        scrub_counter_expect("after a second sweep", SCRUB_COUNT_CE, scrub_ce);
        scrub_log_expect("after a second sweep", 1'b0, 1'b0, 1'b0, -1, ue_site);

        // UE reported once and never written
        if (u_stream.busy()) under_traffic++;
        scrub_plant("UE", ue_site, image, 2, 9, clean, done_cycle);
        scrub_wait_sweeps("UE sweep", 1, 2, 4 * SCRUB_SWEEP_BOUND);
        scrub_log_expect("UE", 1'b1, 1'b0, 1'b1, int'(scrub_syndrome(ue_site.memory, 2, 9)),
                         ue_site);
        scrub_counter(SCRUB_COUNT_UE, value);
        if (value < 1) fail("SCRUB_UE did not count the UE");
        scrub_bank_ue(bank_ue);
        if (bank_ue !== 2'b10) fail($sformatf("BANK_UE reads %b after a bank 1 UE", bank_ue));
        scrub_cause(SCRUB_CAUSE_ECC_UE, cause);
        if (!cause) fail("ECC_UE cause not set by the scrub UE");
        scrub_cause_clear(SCRUB_CAUSE_ECC_UE);
        scrub_wait_sweeps("UE sweeps after the report", 1, 2, 4 * SCRUB_SWEEP_BOUND);
        scrub_cause(SCRUB_CAUSE_ECC_UE, cause);
        if (cause) fail("ECC_UE cause set again by the same UE");
        scrub_log_expect("UE after more sweeps", 1'b1, 1'b0, 1'b1,
                         int'(scrub_syndrome(ue_site.memory, 2, 9)), ue_site);
        scrub_peek(ue_site, word);
        if (word !== (clean ^ scrub_flip_mask(2, 9))) begin
          fail($sformatf("UE word 0x%08h was written, expected 0x%08h left as it is", word,
                         clean ^ scrub_flip_mask(2, 9)));
        end
        scrub_counter_expect("after the UE", SCRUB_COUNT_CE, scrub_ce);
        scrub_walk_quiet("after the scrub findings");
        $display("tb: %0d of 6 plants made under traffic", under_traffic);
        if (under_traffic < 6) fail("the traffic ended before every plant was made");
        scrub_stop_stream();
      end
    join
    final_checks();
    scrub_check_no_loss();
  endtask

  // -------------------------------------------------------------------------
  // Swap scenario at full rate with CEs in both banks

  // Plant a CE in the active bank, which stays PENDING under unbroken traffic
  task automatic scrub_plant_pending(input string what, input scrub_site_t site, input int image,
                                     input int bit_index, output scrub_word_t clean);
    int state;
    scrub_peek(site, clean);
    if (clean !== scrub_image_word(image, site)) begin
      fail($sformatf("%s: %s stores 0x%08h, image %0d encodes 0x%08h", what, scrub_site_name(site),
                     clean, image, scrub_image_word(image, site)));
    end
    scrub_inject_go(site, bit_index, -1);
    for (int i = 0; i < 4; i++) begin
      wait_cycles(100);
      scrub_require_traffic(what);
      scrub_inject_state(state);
      if (state != SCRUB_STATE_PENDING) begin
        fail($sformatf("%s: injection into the active bank under full-rate traffic in STATE %0d",
                       what, state));
      end
    end
  endtask

  // After the swap, the pending injection writes and the sweep repairs the word
  task automatic scrub_finish_pending(input string what, input scrub_site_t site,
                                      input scrub_word_t clean, input int bit_index,
                                      inout longint scrub_ce);
    int state;
    longint done_cycle;
    scrub_inject_wait(what, 4000, state, done_cycle);
    if (state != SCRUB_STATE_DONE) begin
      fail($sformatf("%s: injection ended in STATE %0d after the swap", what, state));
      return;
    end
    scrub_expect_repair(what, site, clean, done_cycle, bit_index, scrub_ce);
  endtask

  longint scrub_swap_seq[$];
  int scrub_swap_bank[$];

  task automatic scrub_swap_to(input int bank, input int variant, input int ahead);
    longint next_seq;
    longint unused_cycle;
    read_next_seq(next_seq);
    next_seq += ahead;
    u_sb.set_variant_seq(variant, next_seq);
    swap_arm(next_seq, unused_cycle);
    swap_wait(next_seq, bank, unused_cycle);
    scrub_swap_seq.push_back(next_seq);
    scrub_swap_bank.push_back(bank);
  endtask

  task automatic test_scrub_full_rate();
    longint started;
    longint ended;
    longint done_cycle;
    longint scrub_ce;
    scrub_word_t clean;
    scrub_site_t site;
    int image[NUM_BANKS];
    int variant[NUM_BANKS];
    bringup();
    program_config(0);
    load(0);
    scrub_quiet = 0;
    compare_generator_totals = 0;
    variant[0] = 0;
    variant[1] = 1;
    image[0] = int'(mf("variant_0_image"));
    image[1] = int'(mf("variant_1_image"));
    u_host.max_delay = 0;
    scrub_ce = 0;
    scrub_enable(0);
    fork
      play(0);
      begin
        wait_index(int'(mf("start_event")));

        // Background load of bank 1 and its recipe, with the scrub on
        background_load_start(image[1], started);
        background_load_wait(image[1], 0, ended, 1);
        if (ended - started > LOAD_TIME_LIMIT) begin
          fail($sformatf("background load with the scrub on took %0d cycles", ended - started));
        end
        program_bank_config(int'(mf("variant_1_config")), 1);
        scrub_enable(0);

        // CE in the inactive bank, repaired before the bank is used
        site = scrub_site(0, 1, 3, 4, 100);
        scrub_plant("bank 1 CE before the swap", site, image[1], 11, -1, clean, done_cycle);
        scrub_expect_repair("bank 1 CE before the swap", site, clean, done_cycle, 11, scrub_ce);

        // CE in the active bank waits for the swap
        site = scrub_site(1, 0, 0, 0, 5);
        scrub_plant_pending("bank 0 CE while active", site, image[0], 7, clean);
        scrub_require_traffic("swap to bank 1");
        scrub_swap_to(1, variant[1], 80);
        scrub_finish_pending("bank 0 CE while active", site, clean, 7, scrub_ce);

        // Bank 0 now inactive, and a CE in the active bank 1
        site = scrub_site(0, 0, 5, SCRUB_LEAF, 1234);
        scrub_plant("bank 0 CE after the swap", site, image[0], 17, -1, clean, done_cycle);
        scrub_expect_repair("bank 0 CE after the swap", site, clean, done_cycle, 17, scrub_ce);
        site = scrub_site(0, 1, 1, 0, 2);
        scrub_plant_pending("bank 1 CE while active", site, image[1], 0, clean);
        scrub_require_traffic("swap back to bank 0");
        scrub_swap_to(0, variant[0], 80);
        scrub_finish_pending("bank 1 CE while active", site, clean, 0, scrub_ce);
        scrub_stop_stream();
      end
    join
    final_checks();
    scrub_check_no_loss();
    for (int k = 0; k < scrub_swap_seq.size(); k++) begin
      check_swap_point(scrub_swap_seq[k], scrub_swap_bank[k]);
    end
    if (scrub_swap_seq.size() != 2) fail("not both swaps happened");
    scrub_counter_expect("end of run", SCRUB_COUNT_CE, scrub_ce);
    scrub_counter_expect("end of run", SCRUB_COUNT_UE, 0);
    scrub_walk_quiet("end of run");
    $display("tb: %0d CEs repaired, %0d events in bank 0 and %0d in bank 1", scrub_ce,
             u_sb.accepted_in_bank(0), u_sb.accepted_in_bank(1));
  endtask

  // -------------------------------------------------------------------------
  // Loads started around a scrub write-back or an injection write

  // Word changes seen by the monitor
  longint scrub_change_cycle[$];
  scrub_word_t scrub_change_word[$];
  bit scrub_monitor_on = 0;

  task automatic scrub_monitor(input scrub_site_t site);
    scrub_word_t word;
    scrub_word_t last;
    scrub_change_cycle.delete();
    scrub_change_word.delete();
    scrub_peek(site, last);
    scrub_change_cycle.push_back(cycle);
    scrub_change_word.push_back(last);
    while (scrub_monitor_on) begin
      @(negedge clk);
      scrub_peek(site, word);
      if (word !== last) begin
        scrub_change_cycle.push_back(cycle);
        scrub_change_word.push_back(word);
        last = word;
      end
    end
  endtask

  // Record the first read beat from a cycle on. The loader writes the bank only with data that
  // has arrived, so this beat bounds its first write from below.
  longint scrub_beat_from = 0;
  longint scrub_first_beat = -1;

  always @(posedge clk) begin
    if (dram_rvalid && dram_rready && cycle >= scrub_beat_from
        && scrub_first_beat < scrub_beat_from) begin
      scrub_first_beat <= cycle;
    end
  end

  // Whether a scrub or injection write may land around a load start
  localparam int SCRUB_WRITE_NONE = 0;
  localparam int SCRUB_WRITE_ALLOWED = 1;
  localparam int SCRUB_WRITE_REQUIRED = 2;

  // Check the word changes around a load start. The word that a scrub or injection write carries
  // lands at most once, by the release and before the first read beat of the load, and the new
  // image is the last change.
  task automatic scrub_check_changes(input string what, input longint start_bvalid,
                                     input scrub_word_t fresh, input scrub_word_t carried,
                                     input int rule);
    longint at;
    longint carried_at;
    longint fresh_at;
    longint release_limit;
    carried_at = -1;
    fresh_at = -1;
    release_limit = start_bvalid + SCRUB_RELEASE_BOUND + SCRUB_CLAIM_SLACK;
    if (scrub_first_beat <= start_bvalid) begin
      fail($sformatf("%s: no read beat of the load seen after its start at cycle %0d", what,
                     start_bvalid));
    end
    for (int i = 1; i < scrub_change_cycle.size(); i++) begin
      at = scrub_change_cycle[i];
      if (fresh_at >= 0) begin
        fail($sformatf("%s: word changed to 0x%08h at cycle %0d, %0d cycles after the new image",
                       what, scrub_change_word[i], at, at - fresh_at));
      end else if (scrub_change_word[i] === fresh) begin
        fresh_at = at;
        if (at <= scrub_first_beat) begin
          fail($sformatf("%s: new image stored at cycle %0d, before the first read beat at %0d",
                         what, at, scrub_first_beat));
        end
      end else if (scrub_change_word[i] === carried && carried_at < 0) begin
        carried_at = at;
        if (rule == SCRUB_WRITE_NONE) begin
          fail($sformatf("%s: 0x%08h stored at cycle %0d, %0d cycles from the load start, with no write due",
                         what, carried, at, at - start_bvalid));
        end else if (at > release_limit) begin
          fail($sformatf("%s: 0x%08h stored at cycle %0d, %0d cycles after the load start, past the release bound",
                         what, carried, at, at - start_bvalid));
        end else if (at > scrub_first_beat) begin
          fail($sformatf("%s: 0x%08h stored at cycle %0d, after the first read beat at %0d", what,
                         carried, at, scrub_first_beat));
        end
      end else begin
        fail($sformatf("%s: word changed to 0x%08h at cycle %0d, %0d cycles from the load start, expected 0x%08h or the new image 0x%08h",
                       what, scrub_change_word[i], at, at - start_bvalid, carried, fresh));
      end
    end
    $display("tb: %s: start %0d, first read beat +%0d, write %s, new image +%0d", what,
             start_bvalid, scrub_first_beat - start_bvalid,
             (carried_at < 0) ? "none" : $sformatf("at %0d", carried_at - start_bvalid),
             fresh_at - start_bvalid);
    if (rule == SCRUB_WRITE_REQUIRED && carried_at < 0) begin
      fail($sformatf("%s: 0x%08h never stored", what, carried));
    end
    if (fresh_at < 0) begin
      fail($sformatf("%s: new image 0x%08h never stored, word ends as 0x%08h", what, fresh,
                     scrub_change_word[scrub_change_word.size()-1]));
    end
  endtask

  // Both engines hold the claimed bank at position 0
  task automatic scrub_expect_claimed(input string what, input int bank);
    int position;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      scrub_position(e, bank, position);
      if (position != 0) begin
        fail($sformatf("%s: engine %0d bank %0d at position %0d after the load start", what, e,
                       bank, position));
      end
    end
  endtask

  // Both engines sweep the bank again after its load
  task automatic scrub_expect_resumed(input string what, input int bank);
    int position;
    wait_cycles(100);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      scrub_position(e, bank, position);
      if (position == 0) begin
        fail($sformatf("%s: engine %0d bank %0d still at position 0 after the load", what, e,
                       bank));
      end
    end
  endtask

  // A node word of engine 0 near a position whose value differs between two images
  function automatic scrub_site_t scrub_differing_node(input int bank, input int lane,
                                                       input int from, input int image_a,
                                                       input int image_b);
    scrub_site_t site;
    for (int k = 0; k < SCRUB_NODE_POSITIONS; k++) begin
      site = scrub_node_at(0, bank, lane, (from + k) % SCRUB_NODE_POSITIONS);
      if (scrub_image_word(image_a, site) !== scrub_image_word(image_b, site)) return site;
    end
    $fatal(1, "tb: images %0d and %0d hold the same node words", image_a, image_b);
    return site;
  endfunction

  // Start a load of either kind with its BVALID at a planned cycle
  task automatic scrub_race_load(input bit background, input longint planned, input int latency,
                                 output longint started);
    scrub_beat_from = cycle;
    if (background) begin
      reg_write("LOAD_CTRL", field("LOAD_CTRL.SHADOW"), -1, -1, planned - latency);
      loads++;
    end else begin
      reg_write("LOAD_CTRL", field("LOAD_CTRL.START"), -1, -1, planned - latency);
      u_sb.note_load_start(last_bvalid);
      loads++;
    end
    started = last_bvalid;
    if (started != planned) begin
      fail($sformatf("load start BVALID at cycle %0d, planned %0d", started, planned));
    end
  endtask

  task automatic scrub_race_wait(input bit background, input int image);
    longint ended;
    if (background) background_load_wait(image, 0, ended, 1);
    else load_wait(image, 0, ended);
  endtask

  // One kind of load swept over offsets around the write-back of a planted CE
  task automatic scrub_load_race(input bit background, input int first_offset,
                                 input int offsets, input int latency, inout int image,
                                 input int other);
    scrub_site_t site;
    scrub_site_t planted[$];
    scrub_word_t clean;
    longint enabled;
    longint repaired;
    longint started;
    longint counted;
    longint now;
    int delta;
    int bank;
    int position;
    string kind;
    string what;
    bank = background ? 1 : 0;
    kind = background ? "background" : "direct";
    delta = -1;
    for (int i = -1; i < offsets; i++) begin
      int offset;
      offset = first_offset + i;
      what = $sformatf("%s load at offset %0d", kind, offset);

      // Freeze the sweep, plant a CE 64 positions ahead, then enable the scrub at a planned cycle
      scrub_disable();
      scrub_position(0, bank, position);
      while (position + 64 >= SCRUB_NODE_POSITIONS - 32) begin
        scrub_enable(0);
        wait_cycles(250);
        scrub_disable();
        scrub_position(0, bank, position);
      end
      site = scrub_differing_node(bank, 0, position + 64, image, other);
      scrub_peek(site, clean);
      if (clean !== scrub_image_word(image, site)) begin
        fail($sformatf("%s load race: %s stores 0x%08h, image %0d encodes 0x%08h", kind,
                       scrub_site_name(site), clean, image, scrub_image_word(image, site)));
      end
      backdoor_flip_bank(0, bank, 0, site.memory, site.address, 3);
      if (i >= 0) load_address(other);
      scrub_log_clear();
      wait_cycles(4);
      enabled = cycle + 20 + latency;
      scrub_enable(0, enabled - latency);
      if (last_bvalid != enabled) begin
        fail($sformatf("SCRUB_CTRL BVALID at cycle %0d, planned %0d", last_bvalid, enabled));
      end

      // Time the write-back from the enable in the first pass
      if (i < 0) begin
        scrub_wait_word(site, clean, 2 * SCRUB_SWEEP_BOUND, repaired);
        if (repaired < 0) begin
          fail($sformatf("%s load race: planted CE not repaired", kind));
          return;
        end
        delta = int'(repaired - enabled);
        $display("tb: %s load race: CE %0d positions ahead repaired %0d cycles after the enable",
                 kind, 64, delta);
        continue;
      end

      // Start the load at the offset and watch the word every cycle
      planted.push_back(site);
      scrub_monitor_on = 1;
      scrub_counter(SCRUB_COUNT_CE, counted);
      fork
        scrub_monitor(site);
        begin
          scrub_race_load(background, enabled + delta + offset, latency, started);
          scrub_expect_claimed(what, bank);
          scrub_race_wait(background, other);
          scrub_monitor_on = 0;
        end
      join
      scrub_counter(SCRUB_COUNT_CE, now);
      $display("tb: %s load started %0d cycles from the write-back: %0d word changes, SCRUB_CE +%0d",
               kind, offset, scrub_change_cycle.size() - 1, now - counted);

      // Check that a counted CE is reported and written back by the release. The finding of a read
      // still in flight at the start is neither counted nor reported, but that read can still
      // queue its write-back before the release.
      if (now - counted > 1) begin
        fail($sformatf("%s: SCRUB_CE +%0d for one planted CE", what, now - counted));
      end
      scrub_log_expect(what, now - counted == 1, 1'b0, 1'b0,
                       int'(scrub_syndrome(site.memory, 3, -1)), site);
      scrub_check_changes(what, started, scrub_image_word(other, site), clean,
                          (now - counted == 1) ? SCRUB_WRITE_REQUIRED : SCRUB_WRITE_ALLOWED);
      scrub_expect_resumed(what, bank);
      for (int p = 0; p < planted.size(); p++) begin
        scrub_expect_image(what, planted[p], other);
      end
      begin
        int swap;
        swap  = image;
        image = other;
        other = swap;
      end
    end
  endtask

  // Injections into the target bank with the load start before and after the GO
  task automatic scrub_inject_race(input bit background, input int latency, inout int image,
                                   input int other);
    scrub_site_t site;
    scrub_word_t clean;
    longint go_cycle;
    longint started;
    int bank;
    int state;
    int offsets[5];
    string kind;
    string what;
    bank = background ? 1 : 0;
    kind = background ? "background" : "direct";
    offsets = '{-(latency + 2), latency + 1, latency + 2, latency + 4, latency + 8};
    foreach (offsets[i]) begin
      what = $sformatf("%s load %0d cycles from an injection GO", kind, offsets[i]);
      scrub_disable();
      site = scrub_differing_node(bank, NUM_LANES - 1, 700 + 97 * i, image, other);
      clean = scrub_image_word(image, site);
      load_address(other);
      scrub_write(reg_address("ECC_INJECT_WHERE"), scrub_where(site));
      scrub_write(reg_address("ECC_INJECT_BITS"), scrub_bits_value(4, -1));
      wait_cycles(4);
      go_cycle = cycle + 20 + 2 * latency + 4;
      scrub_monitor_on = 1;
      fork
        scrub_monitor(site);
        begin
          if (offsets[i] < 0) begin
            scrub_race_load(background, go_cycle + offsets[i], latency, started);
            scrub_write(reg_address("ECC_INJECT_CTRL"), 32'h1, go_cycle - latency);
            if (last_bvalid != go_cycle) begin
              fail($sformatf("GO BVALID at cycle %0d, planned %0d", last_bvalid, go_cycle));
            end
          end else begin
            scrub_write(reg_address("ECC_INJECT_CTRL"), 32'h1, go_cycle - latency);
            if (last_bvalid != go_cycle) begin
              fail($sformatf("GO BVALID at cycle %0d, planned %0d", last_bvalid, go_cycle));
            end
            scrub_race_load(background, go_cycle + offsets[i], latency, started);
            scrub_expect_claimed(what, bank);
          end
          scrub_race_wait(background, other);
          scrub_monitor_on = 0;
        end
      join
      scrub_inject_state(state);
      $display("tb: %s: STATE %0d, %0d word changes", what, state,
               scrub_change_cycle.size() - 1);
      if (scrub_change_word[0] !== clean) begin
        fail($sformatf("%s: %s stores 0x%08h before the GO, image %0d encodes 0x%08h", what,
                       scrub_site_name(site), scrub_change_word[0], image, clean));
      end
      if (offsets[i] < 0 && state != SCRUB_STATE_REFUSED) begin
        fail($sformatf("%s: GO with a load of its bank running ended in STATE %0d", kind, state));
      end
      if (offsets[i] > 0 && state != SCRUB_STATE_DONE && state != SCRUB_STATE_ABORTED) begin
        fail($sformatf("%s: injection GO %0d cycles before a load start ended in STATE %0d", kind,
                       offsets[i], state));
      end

      // Check that a DONE injection lands before the load's first write and any other writes nothing
      scrub_check_changes(what, started, scrub_image_word(other, site),
                          clean ^ scrub_flip_mask(4, -1),
                          (state == SCRUB_STATE_DONE) ? SCRUB_WRITE_REQUIRED : SCRUB_WRITE_NONE);
      begin
        int swap;
        swap  = image;
        image = other;
        other = swap;
      end
    end
  endtask

  // A pending injection into the active bank under unbroken traffic, aborted by a direct load
  // that starts as the traffic stops, while the last events still hold the memory
  task automatic scrub_pending_abort(input int image, input int latency);
    scrub_site_t site;
    scrub_word_t flipped;
    longint started;
    longint ended;
    int state;
    site = scrub_site(1, 0, 0, 6, 1000);
    scrub_enable(0);
    flipped = scrub_image_word(image, site) ^ scrub_flip_mask(2, -1);
    fork
      play(0);
      begin
        wait_index(segment_first(0) + 60);
        scrub_inject_go(site, 2, -1);
        wait_cycles(200);
        scrub_inject_state(state);
        if (state != SCRUB_STATE_PENDING) begin
          fail($sformatf("injection into the active bank under traffic in STATE %0d", state));
        end
        load_address(image);
        scrub_stop_stream();
        scrub_monitor_on = 1;
        fork
          scrub_monitor(site);
          begin
            scrub_race_load(0, cycle + 1 + latency, latency, started);
            load_wait(image, 0, ended);
            scrub_monitor_on = 0;
          end
        join
        scrub_inject_state(state);
        $display("tb: pending injection met a direct load %0d cycles after the last beat: STATE %0d",
                 started - u_sb.first_cycle_of(u_stream.current_index) - BEATS_PER_EVENT + 1,
                 state);
        if (state != SCRUB_STATE_ABORTED) begin
          fail($sformatf("pending injection ended in STATE %0d after a load of its bank", state));
        end
        foreach (scrub_change_word[i]) begin
          if (scrub_change_word[i] === flipped) begin
            fail($sformatf("aborted injection wrote its word at cycle %0d",
                           scrub_change_cycle[i]));
          end
        end
        scrub_expect_image("word of an aborted injection", site, image);
      end
    join
  endtask

  task automatic test_scrub_load_race();
    int latency;
    int bank0_image;
    int bank1_image;
    int image_a;
    int image_b;
    image_a = int'(mf("variant_0_image"));
    image_b = int'(mf("variant_1_image"));
    scrub_two_banks(image_b);
    max_cycles = cycle + 60 * (2 * longint'(mf("image_beats")) + 5000);
    measure_write_latency(latency);
    bank0_image = image_a;
    bank1_image = image_b;
    scrub_load_race(0, -6, 13, latency, bank0_image, image_b);
    scrub_inject_race(0, latency, bank0_image, (bank0_image == image_a) ? image_b : image_a);
    scrub_load_race(1, -6, 13, latency, bank1_image, image_a);
    scrub_inject_race(1, latency, bank1_image, (bank1_image == image_a) ? image_b : image_a);

    // Bank 0 back to the image its recipe belongs to, then the traffic case
    if (bank0_image != image_a) begin
      load_address(image_a);
      load(image_a);
      bank0_image = image_a;
    end
    scrub_pending_abort(image_a, latency);
    scrub_walk_quiet("end of the load races");
    final_checks();
    scrub_check_no_loss();
  endtask

  // -------------------------------------------------------------------------
  // Sweep rate

  // Cycles at which the sweep count of every engine and bank was seen to change
  longint scrub_sweep_seen[NUM_ENGINES*NUM_BANKS][$];

  // Poll SCRUB_SWEEPS until each engine and bank shows a number of changes; returns the longest
  // gap between two reads of one register
  task automatic scrub_watch_sweeps(input int changes, input longint limit, output int gap);
    logic [31:0] data;
    int last[NUM_ENGINES*NUM_BANKS];
    longint read_at[NUM_ENGINES];
    longint started;
    bit done;
    started = cycle;
    gap = 0;
    for (int k = 0; k < NUM_ENGINES * NUM_BANKS; k++) scrub_sweep_seen[k].delete();
    for (int e = 0; e < NUM_ENGINES; e++) begin
      scrub_read(reg_address("SCRUB_SWEEPS", e), data);
      last[2*e] = int'(data[15:0]);
      last[2*e+1] = int'(data[31:16]);
      read_at[e] = last_rvalid;
    end
    do begin
      done = 1;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        scrub_read(reg_address("SCRUB_SWEEPS", e), data);
        if (int'(last_rvalid - read_at[e]) > gap) gap = int'(last_rvalid - read_at[e]);
        read_at[e] = last_rvalid;
        for (int b = 0; b < NUM_BANKS; b++) begin
          int now;
          now = (b != 0) ? int'(data[31:16]) : int'(data[15:0]);
          if (now != last[2*e+b]) begin
            if (((now - last[2*e+b]) & 32'hFFFF) != 1) begin
              fail($sformatf("sweep count of engine %0d bank %0d moved from %0d to %0d between reads",
                             e, b, last[2*e+b], now));
            end
            scrub_sweep_seen[2*e+b].push_back(last_rvalid);
            last[2*e+b] = now;
          end
          if (scrub_sweep_seen[2*e+b].size() < changes) done = 0;
        end
      end
    end while (!done && cycle < started + limit);
    if (!done) fail($sformatf("sweep counts did not change %0d times within %0d cycles", changes,
                              limit));
  endtask

  // Sweep periods of every engine and bank against a window, widened by the polling gap
  task automatic scrub_check_periods(input string what, input int first_change, input longint low,
                                     input longint high, input int gap,
                                     input int only_engine = -1, input int only_bank = -1);
    longint period;
    longint span;
    int sweeps;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ((only_engine >= 0 && e != only_engine) || (only_bank >= 0 && b != only_bank)) continue;
        sweeps = 0;
        for (int k = first_change; k + 1 < scrub_sweep_seen[2*e+b].size(); k++) begin
          period = scrub_sweep_seen[2*e+b][k+1] - scrub_sweep_seen[2*e+b][k];
          sweeps++;
          $display("tb: %s: engine %0d bank %0d sweep of %0d cycles (reads %0d cycles apart)",
                   what, e, b, period, gap);
          if (period > high + gap || period < low - gap) begin
            fail($sformatf("%s: engine %0d bank %0d swept in %0d cycles, expected %0d to %0d",
                           what, e, b, period, low, high));
          end
        end

        // Several sweeps of an exact length, timed as one span to shrink the polling error
        if (low == high && sweeps > 1) begin
          span = scrub_sweep_seen[2*e+b][first_change+sweeps] - scrub_sweep_seen[2*e+b][first_change];
          if (span > sweeps * high + gap || span < sweeps * high - gap) begin
            fail($sformatf("%s: engine %0d bank %0d swept %0d times in %0d cycles, expected %0d",
                           what, e, b, sweeps, span, sweeps * high));
          end
        end
      end
    end
  endtask

  task automatic test_scrub_sweep_rate();
    scrub_site_t plants[4];
    int bits[4];
    int gap;
    int interval;
    int start_at[NUM_ENGINES][NUM_BANKS];
    int end_at[NUM_ENGINES][NUM_BANKS];
    int sweeps_before[NUM_ENGINES][NUM_BANKS];
    int sweeps_after[NUM_ENGINES][NUM_BANKS];
    int image;
    longint scrub_ce;
    longint started;
    longint ended;
    image = int'(mf("variant_1_image"));
    scrub_two_banks(image);
    u_host.max_delay = 0;

    // Idle banks, no CE
    scrub_enable(0);
    scrub_watch_sweeps(6, 8 * SCRUB_SWEEP_BOUND, gap);
    scrub_check_periods("idle", 0, SCRUB_SWEEP_BOUND, SCRUB_SWEEP_BOUND, gap);

    // Four CEs in one sweep of bank 1 in engine 0, planted just after a sweep began
    plants[0] = scrub_site(0, 1, 0, 5, 80);
    bits[0] = 1;
    plants[1] = scrub_site(0, 1, 1, SCRUB_LEAF, 700);
    bits[1] = 9;
    plants[2] = scrub_site(0, 1, 0, 6, 500);
    bits[2] = 23 + 5;
    plants[3] = scrub_site(0, 1, 0, SCRUB_LEAF, 1500);
    bits[3] = 16;
    scrub_counter(SCRUB_COUNT_CE, scrub_ce);
    begin
      int sweeps_start;
      int sweeps_now;
      longint previous;
      longint began;
      longint period;
      int poll;
      scrub_sweeps(0, 1, sweeps_start);
      poll = 0;
      previous = last_rvalid;
      do begin
        scrub_sweeps(0, 1, sweeps_now);
        if (int'(last_rvalid - previous) > poll) poll = int'(last_rvalid - previous);
        previous = last_rvalid;
      end while (sweeps_now == sweeps_start);
      began = last_rvalid;
      for (int i = 0; i < 4; i++) begin
        backdoor_flip_bank(plants[i].engine, plants[i].bank, plants[i].lane, plants[i].memory,
                           plants[i].address, bits[i]);
      end
      scrub_watch_sweeps(1, 2 * SCRUB_SWEEP_BOUND, gap);
      if (poll > gap) gap = poll;
      period = scrub_sweep_seen[1][0] - began;
      $display("tb: sweep of engine 0 bank 1 with four CEs took %0d cycles (reads %0d apart)",
               period, gap);
      if (period > SCRUB_SWEEP_BOUND + 4 * SCRUB_WRITEBACK_COST + gap) begin
        fail($sformatf("sweep with four CEs took %0d cycles, bound %0d", period,
                       SCRUB_SWEEP_BOUND + 4 * SCRUB_WRITEBACK_COST));
      end
    end
    for (int i = 0; i < 4; i++) scrub_expect_image("CE in a timed sweep", plants[i], image);
    scrub_counter_expect("four CEs in one sweep", SCRUB_COUNT_CE, scrub_ce + 4);
    scrub_log_clear();

    // INTERVAL adds idle cycles between the reads of a bank
    interval = 2;
    scrub_enable(interval);
    scrub_watch_sweeps(4, 6 * (interval + 1) * SCRUB_SWEEP_BOUND, gap);
    scrub_check_periods($sformatf("INTERVAL %0d", interval), 0,
                        longint'(SCRUB_ALL_POSITIONS - 1) * (interval + 1) + 1,
                        longint'(SCRUB_ALL_POSITIONS - 1) * (interval + 1) + 1, gap);
    scrub_enable(0);

    // Under unbroken traffic the active bank stands still and the inactive bank goes on
    fork
      play(0);
      begin
        wait_index(int'(mf("start_event")) + 20);
        for (int e = 0; e < NUM_ENGINES; e++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            scrub_position(e, b, start_at[e][b]);
            scrub_sweeps(e, b, sweeps_before[e][b]);
          end
        end
        wait_cycles(SCRUB_SWEEP_BOUND + 1000);
        scrub_require_traffic("active bank standstill");
        for (int e = 0; e < NUM_ENGINES; e++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            scrub_position(e, b, end_at[e][b]);
            scrub_sweeps(e, b, sweeps_after[e][b]);
          end
          $display("tb: engine %0d under traffic: bank 0 at %0d then %0d, bank 1 sweeps %0d then %0d",
                   e, start_at[e][0], end_at[e][0], sweeps_before[e][1], sweeps_after[e][1]);
          if (end_at[e][0] != start_at[e][0] || sweeps_after[e][0] != sweeps_before[e][0]) begin
            fail($sformatf("active bank of engine %0d moved from %0d to %0d under full-rate traffic",
                           e, start_at[e][0], end_at[e][0]));
          end
          if (sweeps_after[e][1] == sweeps_before[e][1]) begin
            fail($sformatf("inactive bank of engine %0d completed no sweep in %0d cycles", e,
                           SCRUB_SWEEP_BOUND + 1000));
          end
        end

        // A background load holds bank 1 at position 0, and its sweep resumes once valid
        background_load_start(image, started);
        wait_cycles(SCRUB_RELEASE_BOUND + 8);
        for (int e = 0; e < NUM_ENGINES; e++) begin
          scrub_position(e, 1, start_at[e][1]);
          scrub_sweeps(e, 1, sweeps_before[e][1]);
        end
        wait_cycles(2000);
        for (int e = 0; e < NUM_ENGINES; e++) begin
          scrub_position(e, 1, end_at[e][1]);
          scrub_sweeps(e, 1, sweeps_after[e][1]);
          if (start_at[e][1] != 0 || end_at[e][1] != 0 || sweeps_after[e][1] != sweeps_before[e][1])
          begin
            fail($sformatf(
                 "engine %0d bank 1 during its load: position %0d then %0d, sweeps %0d then %0d",
                 e, start_at[e][1], end_at[e][1], sweeps_before[e][1], sweeps_after[e][1]));
          end
        end
        background_load_wait(image, 0, ended, 1);
        for (int e = 0; e < NUM_ENGINES; e++) scrub_sweeps(e, 1, sweeps_before[e][1]);
        wait_cycles(SCRUB_SWEEP_BOUND + 64);
        for (int e = 0; e < NUM_ENGINES; e++) begin
          scrub_sweeps(e, 1, sweeps_after[e][1]);
          scrub_position(e, 0, end_at[e][0]);
          $display("tb: engine %0d after the load: bank 1 sweeps %0d then %0d, bank 0 at %0d", e,
                   sweeps_before[e][1], sweeps_after[e][1], end_at[e][0]);
          if (sweeps_after[e][1] == sweeps_before[e][1]) begin
            fail($sformatf("engine %0d bank 1 did not sweep within %0d cycles of its load", e,
                           SCRUB_SWEEP_BOUND + 64));
          end
          if (u_stream.busy() && end_at[e][0] != start_at[e][0]) begin
            fail($sformatf("active bank of engine %0d moved to %0d during the background load", e,
                           end_at[e][0]));
          end
        end
        scrub_stop_stream();
      end
    join
    final_checks();
    scrub_check_no_loss();
    scrub_walk_quiet("end of the sweep rate test");
  endtask

  // -------------------------------------------------------------------------
  // UE bookkeeping over several sweeps, and the arm it blocks

  task automatic test_scrub_ue_bookkeeping();
    scrub_site_t site;
    scrub_word_t clean;
    scrub_word_t word;
    longint done_cycle;
    longint started;
    longint ended;
    longint next_seq;
    longint value;
    longint linear_start;
    longint linear_end;
    longint reads;
    logic [31:0] data;
    logic [1:0] bank_ue;
    int image;
    int position;
    int sweeps;
    int target;
    bit cause;
    image = int'(mf("variant_1_image"));
    scrub_two_banks(image);
    u_host.max_delay = 0;
    scrub_enable(0);
    wait_cycles(200);

    // UE half a sweep away from the sweep of engine 1 bank 1
    scrub_position(1, 1, position);
    scrub_sweeps(1, 1, sweeps);
    target = (position + SCRUB_ALL_POSITIONS / 2) % SCRUB_ALL_POSITIONS;
    site = scrub_site(1, 1, 1, SCRUB_LEAF, target);
    linear_start = longint'(sweeps) * SCRUB_ALL_POSITIONS + position;
    scrub_plant("UE", site, image, 3, 12, clean, done_cycle);

    // First finding: one log entry, the cause and BANK_UE
    scrub_wait_sweeps("first UE finding", 1, 2, 3 * SCRUB_SWEEP_BOUND);
    scrub_log_expect("first UE finding", 1'b1, 1'b0, 1'b1,
                     int'(scrub_syndrome(site.memory, 3, 12)), site);
    scrub_cause(SCRUB_CAUSE_ECC_UE, cause);
    if (!cause) fail("ECC_UE cause not set by the first scrub UE");
    scrub_cause_clear(SCRUB_CAUSE_ECC_UE);
    scrub_bank_ue(bank_ue);
    if (bank_ue !== 2'b10) fail($sformatf("BANK_UE reads %b, expected 10", bank_ue));

    // Several sweeps, then the sweep frozen half a sweep from the UE
    scrub_wait_sweeps("more UE sweeps", 1, 4, 6 * SCRUB_SWEEP_BOUND);
    started = cycle;
    do scrub_position(1, 1, position);
    while ((((position - target + SCRUB_ALL_POSITIONS) % SCRUB_ALL_POSITIONS) < 900
            || ((position - target + SCRUB_ALL_POSITIONS) % SCRUB_ALL_POSITIONS) > 1100)
           && cycle < started + 2 * SCRUB_SWEEP_BOUND);
    scrub_disable();
    scrub_position(1, 1, position);
    scrub_sweeps(1, 1, sweeps);
    linear_end = longint'(sweeps) * SCRUB_ALL_POSITIONS + position;
    // Reads of the UE position among the positions completed in between
    reads = (linear_end + 4 * SCRUB_ALL_POSITIONS - 1 - target) / SCRUB_ALL_POSITIONS
        - (linear_start + 4 * SCRUB_ALL_POSITIONS - 1 - target) / SCRUB_ALL_POSITIONS;
    scrub_counter(SCRUB_COUNT_UE, value);
    $display("tb: UE at position %0d read by %0d sweeps, SCRUB_UE %0d", target, reads, value);
    if (value != reads) fail($sformatf("SCRUB_UE reads %0d after %0d sweeps over the UE", value,
                                       reads));
    scrub_log_expect("UE after several sweeps", 1'b1, 1'b0, 1'b1,
                     int'(scrub_syndrome(site.memory, 3, 12)), site);
    scrub_cause(SCRUB_CAUSE_ECC_UE, cause);
    if (cause) fail("ECC_UE cause set again by a later sweep");
    scrub_peek(site, word);
    if (word !== (clean ^ scrub_flip_mask(3, 12))) begin
      fail($sformatf("UE word reads 0x%08h, expected 0x%08h left as it is", word,
                     clean ^ scrub_flip_mask(3, 12)));
    end
    scrub_counter_expect("UE bookkeeping", SCRUB_COUNT_CE, 0);

    // An arm to the bank with BANK_UE set is refused
    read_next_seq(next_seq);
    reg_write("SWAP_SEQ", 32'(next_seq + 1000));
    reg_write("SWAP_CTRL", field("SWAP_CTRL.ARM"));
    wait_cycles(4);
    reg_read("SWAP_STATUS", data);
    if (field_get(data, "SWAP_STATUS.REFUSED") != 1 || field_get(data, "SWAP_STATUS.ARMED") != 0)
    begin
      fail($sformatf("arm to a bank with BANK_UE set: SWAP_STATUS 0x%08h", data));
    end
    scrub_cause(SCRUB_CAUSE_SWAP_ERR, cause);
    if (!cause) fail("SWAP_ERR cause not set by the refused arm");
    reg_write("SWAP_STATUS", field("SWAP_STATUS.REFUSED"));
    scrub_cause_clear(SCRUB_CAUSE_SWAP_ERR);

    // A load of the bank clears BANK_UE at its start
    scrub_enable(0);
    background_load_start(image, started);
    scrub_bank_ue(bank_ue);
    if (bank_ue !== 2'b00) fail($sformatf("BANK_UE reads %b right after the load start", bank_ue));
    background_load_wait(image, 0, ended, 1);
    scrub_bank_ue(bank_ue);
    if (bank_ue !== 2'b00) fail($sformatf("BANK_UE reads %b after the reload", bank_ue));
    scrub_expect_image("UE word after the reload", site, image);

    // The arm is taken now, then cancelled
    read_next_seq(next_seq);
    reg_write("SWAP_SEQ", 32'(next_seq + 1000));
    reg_write("SWAP_CTRL", field("SWAP_CTRL.ARM"));
    wait_cycles(4);
    reg_read("SWAP_STATUS", data);
    if (field_get(data, "SWAP_STATUS.ARMED") != 1 || field_get(data, "SWAP_STATUS.REFUSED") != 0)
    begin
      fail($sformatf("arm after the reload: SWAP_STATUS 0x%08h", data));
    end
    reg_write("SWAP_CTRL", field("SWAP_CTRL.CANCEL"));
    wait_cycles(4);
    reg_expect("SWAP_STATUS", 0, -1, -1, field("SWAP_STATUS.ARMED"));

    // Clean sweeps after the reload count nothing more
    scrub_counter(SCRUB_COUNT_UE, value);
    scrub_wait_sweeps("sweeps after the reload", 1, 2, 4 * SCRUB_SWEEP_BOUND);
    scrub_counter_expect("sweeps after the reload", SCRUB_COUNT_UE, value);
    scrub_log_expect("after the reload", 1'b1, 1'b0, 1'b1,
                     int'(scrub_syndrome(site.memory, 3, 12)), site);

    // Events of bank 0 carry no error
    fork
      play(0);
      begin
        wait_index(200);
        scrub_stop_stream();
      end
    join
    final_checks();
    scrub_check_no_loss();
    scrub_walk_quiet("end of the UE bookkeeping test");
  endtask

  // -------------------------------------------------------------------------
  // Walk CEs and scrub CEs at the same time, each to its own log and counter

  localparam int SCRUB_WALK_BIT = 6;

  task automatic test_scrub_walk_meet();
    scrub_site_t site;
    scrub_site_t first_plant;
    scrub_word_t clean;
    longint flip_cycle;
    longint done_cycle;
    longint value;
    longint definite;
    longint maybe;
    longint first_maybe_seq;
    longint first_definite_seq;
    longint scrub_ce;
    logic [31:0] status;
    logic [31:0] where;
    logic [31:0] logged_seq;
    int image;
    int first_index;
    int last_index;
    bit cause;
    image = int'(mf("variant_1_image"));
    scrub_two_banks(image);
    u_host.max_delay = 0;
    scrub_ce = 0;
    first_index = segment_first(0);
    last_index = first_index + segment_events(0) - 1;
    definite = 0;
    maybe = 0;
    fork
      play(0);
      begin
        wait_index(first_index + 60);

        // Every root word of lane 0 in the active bank of both engines
        @(negedge clk);
        flip_cycle = cycle;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          for (int s = 0; s < NUM_SLOTS; s++) backdoor_flip_bank(e, 0, 0, 0, s, SCRUB_WALK_BIT);
        end

        // Events decided after the flip read the CEs, those in flight may or may not
        for (int i = first_index; i <= last_index; i++) begin
          longint first;
          first = u_sb.first_cycle_of(i);
          if (first < 0 || first + BEATS_PER_EVENT - 1 > flip_cycle) begin
            u_sb.expect_corrected(i);
          end else if (first + BEATS_PER_EVENT - 1 + LATENCY + 1 >= flip_cycle) begin
            u_sb.maybe_corrected(i);
          end
        end
        $display("tb: walk CEs planted in 16 root words of both engines at cycle %0d", flip_cycle);
        wait_cycles(200);
        scrub_enable(0);

        // Scrub CEs in the inactive bank while the walk reports a CE in every slot
        for (int i = 0; i < 3; i++) begin
          site = scrub_site(i % NUM_ENGINES, 1, i, (i == 1) ? SCRUB_LEAF : 2 + i, 40 + 13 * i);
          if (i == 0) first_plant = site;
          scrub_require_traffic("scrub CE under walk CEs");
          scrub_plant($sformatf("scrub CE %0d", i), site, image, 10 + i, -1, clean, done_cycle);
          scrub_wait_word(site, clean, SCRUB_INJECT_SETTLE + SCRUB_SWEEP_BOUND +
                          SCRUB_WRITEBACK_COST + done_cycle - cycle, value);
          if (value < 0) fail($sformatf("scrub CE %0d not repaired under walk CEs", i));
          scrub_ce++;
          scrub_counter_expect($sformatf("scrub CE %0d under walk CEs", i), SCRUB_COUNT_CE,
                               scrub_ce);
        end
        scrub_require_traffic("logs under walk CEs");

        // Scrub log: first scrub CE, then overflow, and no walk report
        scrub_log_expect("scrub log under walk CEs", 1'b1, 1'b1, 1'b0,
                         int'(scrub_syndrome(first_plant.memory, 10, -1)), first_plant);

        // Corrected log: walk reports of bank 0 only
        scrub_read(reg_address("CE_STATUS"), status);
        scrub_read(reg_address("CE_WHERE"), where);
        scrub_read(reg_address("CE_SEQ"), logged_seq);
        $display("tb: CE_STATUS 0x%08h CE_WHERE 0x%08h CE_SEQ %0d", status, where, logged_seq);
        if (status[1:0] !== 2'b11 || status[13:8] !== scrub_bit_syndrome(0, SCRUB_WALK_BIT)) begin
          fail($sformatf("CE_STATUS 0x%08h, expected VALID, OVERFLOW and syndrome 0x%02h", status,
                         scrub_bit_syndrome(0, SCRUB_WALK_BIT)));
        end
        if (where[1] !== 1'b0 || where[12:8] !== 0 || where[18:16] !== 0 || where[30:20] >= 16
            || where[0] !== logged_seq[0]) begin
          fail($sformatf("CE_WHERE 0x%08h is not a root word of lane 0 in bank 0 of engine %0d",
                         where, logged_seq[0]));
        end
        scrub_cause(SCRUB_CAUSE_ECC_CE, cause);
        if (!cause) fail("ECC_CE cause not set by the walk CEs");
        scrub_cause(SCRUB_CAUSE_ECC_UE, cause);
        if (cause) fail("ECC_UE cause set with CEs only");
        scrub_counter_expect("under walk CEs", SCRUB_COUNT_UE, 0);
        scrub_stop_stream();
      end
    join
    wait_decided();

    // First event to read the CEs named by the corrected log
    first_maybe_seq = -1;
    first_definite_seq = -1;
    for (int i = first_index; i <= u_stream.current_index; i++) begin
      longint eighth;
      eighth = u_sb.first_cycle_of(i) + BEATS_PER_EVENT - 1;
      if (eighth > flip_cycle) begin
        definite++;
        if (first_definite_seq < 0) first_definite_seq = u_sb.seq_of(i);
      end else if (eighth + LATENCY + 1 >= flip_cycle) begin
        maybe++;
        if (first_maybe_seq < 0) first_maybe_seq = u_sb.seq_of(i);
      end
    end
    if (first_maybe_seq < 0) first_maybe_seq = first_definite_seq;
    scrub_counter(SCRUB_COUNT_CORRECTED, value);
    $display("tb: CORRECTED %0d, %0d events after the flip and %0d in flight at it", value,
             definite, maybe);
    if (longint'(logged_seq) < first_maybe_seq || longint'(logged_seq) > first_definite_seq) begin
      fail($sformatf("CE_SEQ %0d, expected the first event to read the CEs, seq %0d to %0d",
                     logged_seq, first_maybe_seq, first_definite_seq));
    end

    // With the traffic gone, the sweep of bank 0 repairs the 32 root words
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        site = scrub_site(e, 0, 0, 0, s);
        scrub_wait_word(site, scrub_image_word(0, site),
                        2 * SCRUB_SWEEP_BOUND + 2 * NUM_SLOTS * SCRUB_WRITEBACK_COST, value);
        if (value < 0) fail($sformatf("walk CE at %s not repaired once idle",
                                      scrub_site_name(site)));
      end
    end
    // Adjacent CEs of one lane can overflow its write-back queue, and those are found again
    scrub_counter(SCRUB_COUNT_CE, value);
    $display("tb: SCRUB_CE %0d once the root words are repaired", value);
    if (value < scrub_ce + NUM_ENGINES * NUM_SLOTS) begin
      fail($sformatf("SCRUB_CE reads %0d after repairing %0d root words, expected at least %0d",
                     value, NUM_ENGINES * NUM_SLOTS, scrub_ce + NUM_ENGINES * NUM_SLOTS));
    end
    scrub_wait_sweeps("sweeps after the idle repair", 0, 2, 4 * SCRUB_SWEEP_BOUND);
    scrub_counter_expect("sweeps after the idle repair", SCRUB_COUNT_CE, value);
    final_checks();
    scrub_check_no_loss();
  endtask

  // -------------------------------------------------------------------------
  // Dispatch

  task automatic run_scrub_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "scrub_repair": test_scrub_repair();
      "scrub_full_rate": test_scrub_full_rate();
      "scrub_load_race": test_scrub_load_race();
      "scrub_sweep_rate": test_scrub_sweep_rate();
      "scrub_ue_bookkeeping": test_scrub_ue_bookkeeping();
      "scrub_walk_meet": test_scrub_walk_meet();
      default: found = 1'b0;
    endcase
  endtask
