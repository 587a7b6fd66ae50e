// Error correction tests

  // -------------------------------------------------------------------------
  // Common steps

  localparam int SCRUB_SWEEP_WAIT = 3 * (2048 + 64);

  // Bank 0 from a direct load of image 0, bank 1 from a background load of image 1, each with its
  // configuration, and the scrub off
  task automatic ecc_setup();
    longint unused_cycle;
    bringup();
    program_config(0);
    load(0);
    decision_write(1, 1);
    shadow_start(1, unused_cycle);
    shadow_wait(1, 0, 0, 2'b11, unused_cycle);
    reg_expect("SCRUB_CTRL", 0);
  endtask

  // Swap with no traffic: the first event of the segment takes the new bank
  task automatic swap_at_segment(input int segment, input int new_bank);
    longint next;
    longint seen;
    read_next_seq(next);
    u_sb.set_variant_seq(new_bank, next);
    swap_arm_quiet($sformatf("arm to bank %0d", new_bank), next);
    play(segment);
    wait_idle();
    swap_wait(next, new_bank, seen);
    if (seen < 0) fail($sformatf("no swap to bank %0d at seq %0d", new_bank, next));
  endtask

  // An arm refused because of BANK_UE, with the swap causes left disabled
  task automatic arm_refused(input string what, input longint swap_seq);
    longint bvalid_cycle;
    logic [31:0] data;
    reg_write("SWAP_SEQ", 32'(swap_seq));
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    while (cycle < bvalid_cycle + SWAP_SETTLE_CYCLES) @(posedge clk);
    swap_expect(what, 0, 0, 1, swap_seq);
    reg_read("IRQ_STATUS", data);
    if ((data & field("IRQ.SWAP_ERR")) == 0) fail($sformatf("%s: SWAP_ERR not set", what));
    reg_write("SWAP_STATUS", field("SWAP_STATUS.REFUSED"));
    reg_write("IRQ_STATUS", swap_causes());
    $display("tb: %s: refused", what);
  endtask

  task automatic counters_now(output longint corrected, output longint uncorrectable);
    counter_read(COUNTER_CORRECTED, corrected);
    counter_read(COUNTER_UNCORRECTABLE, uncorrectable);
  endtask

  // Poll the injection state until it leaves PENDING
  task automatic inject_wait(input string what, input int expect_state);
    int state;
    longint waited;
    waited = 0;
    inject_state(state);
    while (state == INJECT_PENDING && waited < INJECT_TIMEOUT) begin
      wait_cycles(16);
      waited += 16;
      inject_state(state);
    end
    if (state != expect_state) begin
      fail($sformatf("%s: injection %s, expected %s", what, inject_state_name(state),
                     inject_state_name(expect_state)));
    end
    if (state == INJECT_DONE) wait_cycles(INJECT_SETTLE_CYCLES);
  endtask

  task automatic inject_state_expect(input string what, input int expect_state);
    int state;
    inject_state(state);
    if (state != expect_state) begin
      fail($sformatf("%s: injection state %s, expected %s", what, inject_state_name(state),
                     inject_state_name(expect_state)));
    end
  endtask

  // Location of a planted word of the manifest in one engine
  function automatic logic [31:0] word_where(input string prefix, input int engine);
    return where_value(engine, int'(mf({prefix, "_bank"})), int'(mf({prefix, "_lane"})), int'(mf(
                       {prefix, "_memory"})), int'(mf({prefix, "_address"})));
  endfunction

  function automatic logic [CHECK_BITS-1:0] word_syndrome(input string prefix);
    return flip_syndrome(int'(mf({prefix, "_memory"})), int'(mf({prefix, "_first"})), int'(mf(
                         {prefix, "_second"})));
  endfunction

  // -------------------------------------------------------------------------
  // A CE planted by injection in every memory kind of both banks, then UEs

  // One planted word read by the events of one segment, restored afterwards
  task automatic walk_case(input string prefix, input bit ue, input int engines);
    string what;
    int segment;
    int readers;
    int first_reader;
    longint corrected;
    longint uncorrectable;
    longint seq;
    what = $sformatf("%s (bank %0d memory %0d bit %0d)", prefix, mf({prefix, "_bank"}), mf(
                     {prefix, "_memory"}), mf({prefix, "_first"}));
    segment = int'(mf({prefix, "_segment"}));
    readers = int'(mf({prefix, "_readers"}));
    first_reader = int'(mf({prefix, "_first_reader"}));
    ecc_clear();
    counters_now(corrected, uncorrectable);
    inject_word(what, prefix, engines);
    play(segment);
    wait_idle();
    seq = u_sb.seq_of(first_reader);
    log_expect(what, ue ? "UE" : "CE", 1, readers > 1, word_where(prefix, int'(seq % 2)),
               word_syndrome(prefix), seq);
    log_expect(what, ue ? "CE" : "UE", 0, 0);
    cause_expect(what, ue, !ue);
    counter_delta_expect({what, ", CORRECTED"}, COUNTER_CORRECTED, corrected, ue ? 0 : readers);
    counter_delta_expect({what, ", UNCORRECTABLE"}, COUNTER_UNCORRECTABLE, uncorrectable,
                         ue ? readers : 0);
    inject_word({what, ", restored"}, prefix, engines);
    $display("tb: %s read by %0d events, first seq %0d", what, readers, seq);
  endtask

  task automatic test_ecc_walk();
    int cases;
    bit swapped;
    ecc_setup();
    play(int'(mf("walk_warmup_segment")));
    wait_idle();
    cases = int'(mf("walk_cases"));
    swapped = 0;
    for (int c = 0; c < cases; c++) begin
      string prefix;
      prefix = $sformatf("case_%0d", c);
      if (mf({prefix, "_bank"}) == 1 && !swapped) begin
        swap_at_segment(int'(mf("walk_swap_segment")), 1);
        swapped = 1;
      end
      walk_case(prefix, 0, -2);
    end
    if (!swapped) fail("no case of bank 1");

    // A CE in the inactive bank is read by no event
    ecc_clear();
    inject_word("inactive bank 0", "walk_idle");
    play(int'(mf("walk_idle_segment")));
    wait_idle();
    log_expect("CE in the inactive bank", "CE", 0, 0);
    cause_expect("CE in the inactive bank", 0, 0);
    inject_word("inactive bank 0, restored", "walk_idle");

    // UEs of two data bits in both engines, decided with the data as stored
    bank_ue_expect("before the UEs", 2'b00);
    walk_case("walk_ue_node", 1, -1);
    bank_ue_expect("after the node UE", 2'b10);
    walk_case("walk_ue_leaf", 1, -1);
    bank_ue_expect("after the leaf UE", 2'b10);
    play(int'(mf("walk_tail_segment")));
    wait_idle();
    bank_ue_expect("after the UE words were restored", 2'b10);
    status_expect("after the UEs", 1, 2'b11);
    seq_is_index("every event", 0, int'(mf("events")));
    final_checks();
  endtask

  // -------------------------------------------------------------------------
  // Injections refused, held, ignored, cancelled, aborted, raced by a swap and cut by reset

  task automatic inject_refusals();
    int last_lane;
    last_lane = NUM_LANES - 1;
    inject("bank 1 not valid", 0, 1, 0, 0, 0, 0, -1, INJECT_REFUSED);
    if (NUM_LANES < 32) begin
      inject("lane count", 0, 0, NUM_LANES, 0, 0, 0, -1, INJECT_REFUSED);
      inject("lane 31", 1, 0, 31, MEMORY_LEAF, 0, 0, -1, INJECT_REFUSED);
    end else begin
      $display("tb: every lane number is valid at 32 lanes, no lane refusal to try");
    end
    inject("level 0 address 16", 0, 0, 0, 0, 16, 0, -1, INJECT_REFUSED);
    inject("level 3 address 128", 1, 0, last_lane, 3, 128, 0, -1, INJECT_REFUSED);
    inject("level 6 address 1024", 0, 0, 0, 6, 1024, 0, -1, INJECT_REFUSED);
    inject("node bit 29", 0, 0, 0, 2, 1, NODE_WORD_BITS, -1, INJECT_REFUSED);
    inject("node bit 31", 1, 0, 0, 2, 1, 31, -1, INJECT_REFUSED);
    inject("leaf bit 22", 0, 0, 0, MEMORY_LEAF, 9, LEAF_WORD_BITS, -1, INJECT_REFUSED);
    inject("node second bit 29", 0, 0, 0, 4, 1, 3, NODE_WORD_BITS, INJECT_REFUSED);
    inject("leaf second bit 22", 0, 0, 0, MEMORY_LEAF, 1, 3, LEAF_WORD_BITS, INJECT_REFUSED);
    inject("second bit equal to the first", 1, 0, 0, 1, 3, 7, 7, INJECT_REFUSED);
    reg_write("ECC_INJECT_CTRL", field("ECC_INJECT_CTRL.CANCEL"));
    wait_cycles(INJECT_SHOW_CYCLES);
    inject_state_expect("cancel with nothing pending", INJECT_REFUSED);

    // The last address and bit of each kind are taken, and restored
    inject("level 0 address 15 bit 28", 0, 0, last_lane, 0, 15, NODE_WORD_BITS - 1);
    inject("level 0 address 15 bit 28, restored", 0, 0, last_lane, 0, 15, NODE_WORD_BITS - 1);
    inject("level 6 address 1023 bit 0", 1, 0, 0, 6, 1023, 0);
    inject("level 6 address 1023 bit 0, restored", 1, 0, 0, 6, 1023, 0);
    inject("leaf address 2047 bits 21 and 0", 0, 0, 0, MEMORY_LEAF, 2047, LEAF_WORD_BITS - 1, 0);
    inject("leaf address 2047 bits 21 and 0, restored", 0, 0, 0, MEMORY_LEAF, 2047,
           LEAF_WORD_BITS - 1, 0);
  endtask

  task automatic test_ecc_inject_limits();
    longint started;
    longint ended;
    longint unused_cycle;
    longint next;
    longint eighth;
    longint swap_event;
    longint go_cycle;
    int latency;
    int state;
    int first;
    int segment;
    int race_engine;
    logic [31:0] data;
    logic [1:0] write_response;
    logic [1:0] read_response;
    longint bvalid_cycle;
    longint rvalid_cycle;
    bringup();
    program_config(0);
    load(0);
    decision_write(1, 1);
    measure_write_latency(latency);
    inject_refusals();

    // A background load of bank 1: its bank is refused, bank 0 is taken
    shadow_start(1, started);
    inject("bank 1 under load", 0, 1, 0, 0, 0, 0, -1, INJECT_REFUSED);
    inject("bank 0 during a load of bank 1", 1, 0, NUM_LANES - 1, 2, 5, 3);
    inject("bank 0 during a load of bank 1, restored", 1, 0, NUM_LANES - 1, 2, 5, 3);
    shadow_wait(1, 0, 0, 2'b11, unused_cycle);
    play(int'(mf("limit_open_segment")));
    wait_idle();

    // Held by full-rate traffic, then GO and CANCEL together
    segment = int'(mf("limit_cancel_segment"));
    first = int'(mf("limit_cancel_first"));
    fork
      play(segment);
      begin
        wait_index(first + 50);
        inject_request(0, 0, 0, 0, 0, 2, -1, 0, state);
        if (state != INJECT_PENDING) begin
          fail($sformatf("injection under full-rate traffic is %s", inject_state_name(state)));
        end
        wait_cycles(1000);
        inject_state_expect("1000 cycles under full-rate traffic", INJECT_PENDING);
        wait_cycles(1500);
        inject_state_expect("2500 cycles under full-rate traffic", INJECT_PENDING);
        if (!u_stream.busy()) fail("the traffic ended before the cancel");
        reg_write("ECC_INJECT_CTRL", field("ECC_INJECT_CTRL.GO") | field("ECC_INJECT_CTRL.CANCEL"));
        wait_cycles(INJECT_SHOW_CYCLES);
        inject_state_expect("GO and CANCEL together", INJECT_ABORTED);
        $display("tb: held injection cancelled at cycle %0d", last_bvalid);
      end
    join
    wait_idle();
    wait_cycles(2000);
    inject_state_expect("long after the cancel", INJECT_ABORTED);
    play(int'(mf("limit_after_cancel_segment")));
    wait_idle();
    log_expect("after the cancelled injection", "CE", 0, 0);

    // Held by full-rate traffic, GO again while pending, written in the gap after the traffic
    segment = int'(mf("limit_pending_segment"));
    first = int'(mf("limit_pending_first"));
    fork
      play(segment);
      begin
        wait_index(first + 50);
        inject_request(int'(mf("limit_held_engine")), 0, int'(mf("limit_held_lane")), int'(mf(
                       "limit_held_memory")), int'(mf("limit_held_address")), int'(mf(
                       "limit_held_first")), -1, 0, state);
        if (state != INJECT_PENDING) begin
          fail($sformatf("injection under full-rate traffic is %s", inject_state_name(state)));
        end
        wait_cycles(200);
        reg_write("ECC_INJECT_CTRL", field("ECC_INJECT_CTRL.GO"));
        wait_cycles(INJECT_SHOW_CYCLES);
        inject_state_expect("GO while pending", INJECT_PENDING);
        wait_cycles(500);
        inject_state_expect("700 cycles under full-rate traffic", INJECT_PENDING);
        if (!u_stream.busy()) fail("the traffic ended before the second GO was checked");
      end
    join
    inject_wait("held injection after the traffic", INJECT_DONE);
    wait_idle();
    log_expect("after the held injection's traffic", "CE", 0, 0);
    first = int'(mf("limit_after_pending_first"));
    play(int'(mf("limit_after_pending_segment")));
    wait_idle();
    log_expect("held injection", "CE", 1, 1, word_where("limit_held", int'(mf("limit_held_engine"))),
               word_syndrome("limit_held"), u_sb.seq_of(first_of_engine(first, int'(mf(
               "limit_held_engine")))));
    inject_word("held injection, restored", "limit_held");
    ecc_clear();

    // An injection into bank 1 with its GO at the deciding beat of a swap to bank 1
    segment = int'(mf("limit_swap_segment"));
    first = int'(mf("limit_swap_first"));
    swap_event = mf("limit_swap_event");
    race_engine = int'(mf("limit_race_engine"));
    fork
      play(segment);
      begin
        wait_index(first + 20);
        read_next_seq(next);
        if (next > swap_event - 40) fail($sformatf("NEXT_SEQ %0d is too close to %0d", next,
                                                   swap_event));
        u_sb.set_variant_seq(1, swap_event);
        swap_arm(swap_event, unused_cycle);
        predict_eighth(int'(swap_event), 12, eighth);
        inject_request(race_engine, 1, int'(mf("limit_race_lane")), int'(mf("limit_race_memory")),
                       int'(mf("limit_race_address")), int'(mf("limit_race_first")), -1, 0, state,
                       eighth - latency);
        go_cycle = last_bvalid;
        $display("tb: injection GO at cycle %0d, deciding beat of the swap at %0d: %s", go_cycle,
                 eighth, inject_state_name(state));
        if (go_cycle != eighth) fail("the GO did not meet the deciding beat");
        if (state != INJECT_PENDING && state != INJECT_DONE) begin
          fail($sformatf("injection raced by a swap is %s", inject_state_name(state)));
        end
      end
    join
    swap_wait(swap_event, 1, unused_cycle);
    inject_wait("injection raced by a swap", INJECT_DONE);
    race_order_check(swap_event, first + segment_events(segment) - 1, race_engine);
    ecc_clear();
    play(int'(mf("limit_after_swap_segment")));
    wait_idle();
    first = int'(mf("limit_after_swap_first"));
    log_expect("injection raced by a swap", "CE", 1, 1, word_where("limit_race", race_engine),
               word_syndrome("limit_race"), u_sb.seq_of(first_of_engine(first, race_engine)));
    inject_word("injection raced by a swap, restored", "limit_race");
    ecc_clear();

    // Held in bank 1, now active, and aborted by a direct load of bank 1
    segment = int'(mf("limit_abort_segment"));
    first = int'(mf("limit_abort_first"));
    fork
      play(segment);
      begin
        wait_index(first + 50);
        inject_request(1, 1, 0, 0, 1, 0, -1, 0, state);
        if (state != INJECT_PENDING) begin
          fail($sformatf("injection into active bank 1 under traffic is %s", inject_state_name(
                         state)));
        end
        load_start(1, started);
        u_sb.set_variant(1, started);
        wait_cycles(INJECT_SHOW_CYCLES);
        inject_state_expect("after a load start of its bank", INJECT_ABORTED);
        load_wait(1, 0, ended);
        $display("tb: load of the aborted injection's bank took %0d cycles", ended - started);
      end
    join
    wait_idle();
    play(int'(mf("limit_after_abort_segment")));
    wait_idle();
    inject_state_expect("after the load", INJECT_ABORTED);
    log_expect("after the aborted injection", "CE", 0, 0);

    // Held in bank 1 and cut by reset, with register accesses in the first cycle after it
    segment = int'(mf("limit_reset_segment"));
    first = int'(mf("limit_reset_first"));
    compare_generator_totals = 0;
    fork
      play(segment);
      begin
        wait_index(first + 50);
        inject_request(0, 1, 0, 0, 2, 1, -1, 0, state);
        if (state != INJECT_PENDING) begin
          fail($sformatf("injection before reset is %s", inject_state_name(state)));
        end
        u_stream.abort_request = 1;
      end
    join
    apply_reset(4);
    fork
      u_host.write(reg_address("ECC_INJECT_WHERE"), where_value(1, 1, 1, 3, 5), 4'hF,
                   write_response, bvalid_cycle, cycle + 1);
      u_host.read(reg_address("ECC_INJECT_STATUS"), data, read_response, rvalid_cycle, cycle + 1);
    join
    if (write_response !== RESP_OKAY || read_response !== RESP_OKAY || data !== INJECT_IDLE) begin
      fail($sformatf("injection registers in the first cycle after reset: write %0d, read %0d %0d",
                     write_response, read_response, data));
    end
    $display("tb: injection registers written and read from the first cycle after reset, BVALID at %0d and RVALID at %0d",
             bvalid_cycle, rvalid_cycle);
    reg_expect("ECC_INJECT_WHERE", where_value(1, 1, 1, 3, 5));
    reg_expect("ECC_INJECT_BITS", 0);
    reg_expect("ECC_INJECT_STATUS", INJECT_IDLE);
    reg_expect("UE_STATUS", 0);
    reg_expect("CE_STATUS", 0);
    reg_expect("SCRUB_STATUS", 0);
    reg_expect("SCRUB_CTRL", 0);
    reg_expect("STATUS", 0);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    program_config(0);
    load_start(0, started);
    u_sb.set_variant(0, started);
    load_wait(0, 0, ended);
    play(int'(mf("limit_after_reset_segment")));
    wait_idle();
    log_expect("after reset", "CE", 0, 0);
    final_checks();
  endtask

  // First event index of a run that goes to an engine, when index equals sequence number
  function automatic int first_of_engine(input int first, input int engine);
    return (first % 2 == engine) ? first : first + 1;
  endfunction

  // Events of the raced engine from the swap on read the word before or after its write: once a
  // record shows the CE, every later one of that engine does
  task automatic race_order_check(input longint swap_seq, input longint last_index,
                                  input int engine);
    bit seen;
    int earlier;
    int later;
    int flags;
    seen = 0;
    earlier = 0;
    later = 0;
    for (longint seq = swap_seq; seq <= last_index; seq++) begin
      if (seq % 2 != engine) continue;
      flags = u_sb.record_flags(seq);
      if (flags < 0) continue;
      if ((flags & FLAG_CORRECTED) != 0) begin
        seen = 1;
        later++;
      end else begin
        earlier++;
        if (seen) fail($sformatf("seq %0d read the raced word as before its write, after a CE", seq));
      end
    end
    $display("tb: after the swap, %0d events read the raced word before its write and %0d after",
             earlier, later);
  endtask

  // -------------------------------------------------------------------------
  // UE bookkeeping of the walk

  task automatic single_ue_case(input string name);
    int words;
    int target;
    longint seq;
    longint corrected;
    longint uncorrectable;
    logic [31:0] where;
    words = int'(mf({name, "_words"}));
    target = int'(mf({name, "_event"}));
    ecc_clear();
    counters_now(corrected, uncorrectable);
    for (int k = 0; k < words; k++) inject_word(name, $sformatf("%s_%0d", name, k));
    play(int'(mf({name, "_segment"})));
    wait_idle();
    seq = u_sb.seq_of(target);
    counter_delta_expect({name, ", UNCORRECTABLE"}, COUNTER_UNCORRECTABLE, uncorrectable, 1);
    cause_expect(name, 1, 0);
    case (name)
      "ue_lanes": begin
        // Lane 0's UE at level 5 wins over lane 1's at level 3 in the same slot
        log_expect(name, "UE", 1, 0, word_where("ue_lanes_0", int'(seq % 2)), word_syndrome(
                   "ue_lanes_0"), seq);
        log_expect(name, "CE", 0, 0);
        counter_delta_expect({name, ", CORRECTED"}, COUNTER_CORRECTED, corrected, 0);
      end
      "ue_hides_ce": begin
        // The lane reports its UE, the CE still marks the event
        log_expect(name, "UE", 1, 0, word_where("ue_hides_ce_1", int'(seq % 2)), word_syndrome(
                   "ue_hides_ce_1"), seq);
        log_expect(name, "CE", 0, 0);
        counter_delta_expect({name, ", CORRECTED"}, COUNTER_CORRECTED, corrected, 1);
      end
      default: begin
        // Two slots: two reports, either captured, and one decision counted
        reg_read("UE_WHERE", where);
        if (where !== word_where("ue_slots_0", int'(seq % 2))
            && where !== word_where("ue_slots_1", int'(seq % 2))) begin
          fail($sformatf("%s: UE_WHERE %s names neither word", name, where_text(where)));
        end
        log_expect(name, "UE", 1, 1, where, word_syndrome("ue_slots_0"), seq);
        counter_delta_expect({name, ", CORRECTED"}, COUNTER_CORRECTED, corrected, 0);
      end
    endcase
    for (int k = 0; k < words; k++) inject_word({name, ", restored"}, $sformatf("%s_%0d", name, k));
  endtask

  task automatic test_ecc_ue_bookkeeping();
    longint unused_cycle;
    longint next;
    longint swap_seq;
    longint seq;
    longint started;
    longint ended;
    longint corrected;
    longint uncorrectable;
    longint records;
    logic [31:0] status;
    int last;
    int first;
    ecc_setup();
    swap_at_segment(int'(mf("ue_swap_segment")), 1);

    // A UE read by the last bank 1 event, reported after the swap back to bank 0
    inject_word("UE for the last bank 1 event", "ue_last", -1);
    last = int'(mf("ue_last_event"));
    read_next_seq(next);
    swap_seq = next + segment_events(int'(mf("ue_last_segment")));
    u_sb.set_variant_seq(0, swap_seq);
    swap_arm_quiet("arm back to bank 0 after the UE event", swap_seq);
    // Play both segments back to back, so that the swapping event follows the last bank 1
    // event at once
    play(int'(mf("ue_last_segment")));
    play(int'(mf("ue_back_segment")));
    wait_idle();
    swap_wait(swap_seq, 0, unused_cycle);
    first = segment_first(int'(mf("ue_back_segment")));
    if (u_sb.first_cycle_of(first) - u_sb.first_cycle_of(last) != EVENT_SLOT_CYCLES) begin
      fail("the swapping event did not follow the last bank 1 event at once");
    end
    seq = u_sb.seq_of(last);
    log_expect("UE of the last bank 1 event", "UE", 1, 0, word_where("ue_last", int'(seq % 2)),
               word_syndrome("ue_last"), seq);
    bank_ue_expect("UE of the last bank 1 event", 2'b10);
    cause_expect("UE of the last bank 1 event", 1, 0);
    reg_expect("COUNTER", 1, COUNTER_UNCORRECTABLE);

    // An arm to bank 1 is refused until bank 1 is loaded again
    read_next_seq(next);
    arm_refused("arm to bank 1 with BANK_UE set", next + 100);
    inject_word("UE for the last bank 1 event, restored", "ue_last", -1);
    bank_ue_expect("after the word was restored", 2'b10);
    arm_refused("arm to bank 1 with the word restored", next + 100);
    shadow_start(1, started);
    bank_ue_expect("right after the background load start", 2'b00);
    shadow_wait(1, 0, 0, 2'b11, unused_cycle);
    swap_arm_quiet("arm to the reloaded bank 1", next + 100);
    swap_write("SWAP_CTRL", field("SWAP_CTRL.CANCEL"), unused_cycle);
    quiet_check("cancel", unused_cycle, 0);
    ecc_clear();
    play(int'(mf("ue_quiet_segment")));
    wait_idle();

    // Single events of bank 0
    single_ue_case("ue_lanes");
    bank_ue_expect("after the first bank 0 UE", 2'b01);
    single_ue_case("ue_hides_ce");
    single_ue_case("ue_slots");
    ecc_clear();

    // Every decision counted while records are dropped
    inject_word("CE of the dropped records", "ue_drop_ce", -1);
    inject_word("UE of the dropped records", "ue_drop_ue", -1);
    counters_now(corrected, uncorrectable);
    records = u_sb.records;
    first = segment_first(int'(mf("ue_drop_segment")));
    u_sink.set_mode(3);
    play(int'(mf("ue_drop_segment")));
    wait_decided();
    wait_cycles(100);
    u_sink.set_mode(0);
    wait_idle();
    u_sb.settle_drops();
    if (u_sb.records - records != mf("fifo_records")) begin
      fail($sformatf("%0d records kept with the sink stalled, expected %0d", u_sb.records - records,
                     mf("fifo_records")));
    end
    counter_delta_expect("dropped records, CORRECTED", COUNTER_CORRECTED, corrected, segment_events(
                         int'(mf("ue_drop_segment"))));
    counter_delta_expect("dropped records, UNCORRECTABLE", COUNTER_UNCORRECTABLE, uncorrectable,
                         segment_events(int'(mf("ue_drop_segment"))));
    seq = u_sb.seq_of(first);
    log_expect("dropped records", "CE", 1, 1, word_where("ue_drop_ce", int'(seq % 2)),
               word_syndrome("ue_drop_ce"), seq);
    log_expect("dropped records", "UE", 1, 1, word_where("ue_drop_ue", int'(seq % 2)),
               word_syndrome("ue_drop_ue"), seq);
    inject_word("CE of the dropped records, restored", "ue_drop_ce", -1);
    inject_word("UE of the dropped records, restored", "ue_drop_ue", -1);
    ecc_clear();

    // A direct load of bank 0 clears its BANK_UE at the start
    load_start(0, started);
    u_sb.set_variant(0, started);
    bank_ue_expect("right after the direct load start", 2'b00);
    load_wait(0, 0, ended);
    $display("tb: direct load of bank 0 took %0d cycles", ended - started);

    // A walk UE with the scrub running, after the scrub has found it
    scrub_quiet = 0;
    reg_write("SCRUB_CTRL", field("SCRUB_CTRL.ENABLE"));
    inject_word("UE under the scrub", "ue_scrub", -1);
    wait_cycles(SCRUB_SWEEP_WAIT);
    log_expect("scrub past the UE, no event yet", "UE", 0, 0);
    reg_read("SCRUB_STATUS", status);
    $display("tb: SCRUB_STATUS 0x%08h after a sweep over the UE", status);
    counters_now(corrected, uncorrectable);
    play(int'(mf("ue_scrub_segment")));
    wait_idle();
    seq = u_sb.seq_of(int'(mf("ue_scrub_first_reader")));
    log_expect("walk UE with the scrub running", "UE", 1, mf("ue_scrub_readers") > 1, word_where(
               "ue_scrub", int'(seq % 2)), word_syndrome("ue_scrub"), seq);
    counter_delta_expect("walk UE with the scrub running", COUNTER_UNCORRECTABLE, uncorrectable,
                         mf("ue_scrub_readers"));
    reg_write("SCRUB_CTRL", 0);
    inject_word("UE under the scrub, restored", "ue_scrub", -1);
    ecc_clear();
    play(int'(mf("ue_tail_segment")));
    final_checks();
  endtask

  // -------------------------------------------------------------------------
  // Log clears and counter clears against walk reports, and both engines in one cycle

  // A clear of the CE log or of the ECC_CE cause at an offset from the report
  task automatic ce_clear_sweep(input bit cause, input int first_segment, input int latency,
                                input int cause_delay);
    int offsets;
    int first_offset;
    longint planned;
    longint target;
    longint seq;
    logic [31:0] status;
    logic [31:0] data;
    offsets = int'(mf("race_offsets"));
    first_offset = int'(mf("race_first_offset"));
    for (int i = 0; i < offsets; i++) begin
      int offset;
      int segment;
      int index;
      offset = first_offset + i;
      if (!cause) begin
        // Primer: CEs in two slots leave VALID and OVERFLOW set
        u_stream.play_segment(first_segment + 2 * i);
        wait_decided();
        reg_read("CE_STATUS", status);
        if ((status & (LOG_VALID | LOG_OVERFLOW)) != (LOG_VALID | LOG_OVERFLOW)) begin
          fail($sformatf("primer left CE_STATUS 0x%08h, expected VALID and OVERFLOW", status));
        end
        segment = first_segment + 2 * i + 1;
      end else begin
        reg_write("IRQ_STATUS", field("IRQ.ECC_CE"));
        segment = first_segment + i;
      end
      index = segment_first(segment);
      wait_cycles(10);
      planned = cycle + 20 + latency;
      target  = planned + 7 + cause_delay + offset;
      fork
        u_stream.play_segment(segment, planned);
        reg_write(cause ? "IRQ_STATUS" : "CE_STATUS", cause ? field("IRQ.ECC_CE") : LOG_VALID, -1,
                  -1, target - latency);
      join
      if (last_bvalid != target) begin
        fail($sformatf("clear BVALID at cycle %0d, planned %0d", last_bvalid, target));
      end
      wait_decided();
      seq = u_sb.seq_of(index);
      if (cause) begin
        reg_read("IRQ_STATUS", data);
        $display("tb: ECC_CE cause cleared %0d cycles from the report: IRQ_STATUS 0x%08h", offset,
                 data);
        if (((data & field("IRQ.ECC_CE")) != 0) != (offset <= 0)) begin
          fail($sformatf("ECC_CE cause cleared %0d cycles from the report reads %0d", offset,
                         (data & field("IRQ.ECC_CE")) != 0));
        end
      end else if (offset <= 0) begin
        log_expect($sformatf("CE log cleared %0d cycles from the report", offset), "CE", 1, 0,
                   word_where("race_word", int'(seq % 2)), word_syndrome("race_word"), seq);
      end else begin
        log_expect($sformatf("CE log cleared %0d cycles after the report", offset), "CE", 0, 0);
      end
      log_clear("CE");
    end
  endtask

  // Saturation of a counter and clears around its increment. Every event of the count segments
  // has a CE and a UE.
  task automatic ecc_counter_limit(input int index, input int latency, inout int segment);
    longint planned;
    longint landed_accepted;
    longint landed;
    longint clear_delay;
    longint target;
    logic [31:0] data;

    // Time the increment at the register block against ACCEPTED's
    wait_cycles(10);
    planned = cycle + 20;
    count_pulse[COUNTER_ACCEPTED] = -1;
    count_pulse[index] = -1;
    u_stream.play_segment(segment, planned);
    segment++;
    wait_decided();
    wait_cycles(40);
    landed_accepted = count_pulse[COUNTER_ACCEPTED] - (planned + 7);
    landed = count_pulse[index] - (planned + 7);
    if (count_pulse[index] < 0) fail($sformatf("%s never incremented", counter_name(index)));
    clear_delay = landed + 2 - landed_accepted;
    $display("tb: %s increment reaches the register block %0d cycles after the eighth beat",
             counter_name(index), landed);

    // Up to the limit and past it
    counter_deposit(index, 32'hFFFF_FFFE);
    reg_expect("COUNTER", 32'hFFFF_FFFE, index);
    for (int step = 1; step <= 3; step++) begin
      u_stream.play_segment(segment);
      segment++;
      wait_decided();
      wait_cycles(40);
      reg_read("COUNTER", data, index);
      $display("tb: %s after %0d increments from 0xFFFFFFFE: 0x%08h", counter_name(index), step,
               data);
      if (data !== 32'hFFFF_FFFF) begin
        fail($sformatf("%s after %0d increments from 0xFFFFFFFE reads 0x%08h", counter_name(index),
                       step, data));
      end
    end

    // Clear at the limit, one cycle before, in and after the increment's cycle
    for (int offset = -1; offset <= 1; offset++) begin
      counter_deposit(index, 32'hFFFF_FFFF);
      wait_cycles(10);
      planned = cycle + 20 + latency;
      target  = planned + 7 + clear_delay + offset;
      fork
        u_stream.play_segment(segment, planned);
        reg_write("COUNT_CLEAR", 32'h1 << index, -1, -1, target - latency);
      join
      segment++;
      wait_decided();
      wait_cycles(40);
      if (last_bvalid != target) begin
        fail($sformatf("COUNT_CLEAR BVALID at cycle %0d, planned %0d", last_bvalid, target));
      end
      reg_read("COUNTER", data, index);
      $display("tb: %s at the limit cleared %0d cycles from its increment: 0x%08h", counter_name(
               index), offset, data);
      if (data !== ((offset <= 0) ? 32'd1 : 32'd0)) begin
        fail($sformatf("%s cleared %0d cycles from an increment at the limit reads 0x%08h",
                       counter_name(index), offset, data));
      end
    end
  endtask

  task automatic test_ecc_log_races();
    int latency;
    int cause_delay;
    int offsets;
    int segment;
    int last_count;
    int target;
    int meetings;
    longint planned;
    longint seq;
    bringup();
    program_config(0);
    load(0);
    measure_write_latency(latency);
    offsets = int'(mf("race_offsets"));
    inject_word("primer word 0", "race_primer_0", -1);
    inject_word("primer word 1", "race_primer_1", -1);
    inject_word("race word", "race_word", -1);

    // Time the CE report by o_irq, which rises one cycle after the ECC_CE cause is set
    reg_write("IRQ_STATUS", ALL_CAUSES);
    enable_irq(field("IRQ.ECC_CE"));
    wait_cycles(10);
    planned  = cycle + 20;
    irq_rise = -1;
    u_stream.play_segment(0, planned);
    wait_decided();
    wait_cycles(10);
    cause_delay = int'(irq_rise - 1 - (planned + 7));
    $display("tb: ECC_CE cause set %0d cycles after the eighth beat, o_irq at cycle %0d",
             cause_delay, irq_rise);
    if (irq_rise < 0) begin
      fail("o_irq not raised by the race event's CE");
      cause_delay = 0;
    end
    seq = u_sb.seq_of(segment_first(0));
    log_expect("calibration", "CE", 1, 0, word_where("race_word", int'(seq % 2)), word_syndrome(
               "race_word"), seq);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    ecc_clear();

    // CE log clears, then ECC_CE cause clears, around the report
    ce_clear_sweep(0, 1, latency, cause_delay);
    ce_clear_sweep(1, 1 + 2 * offsets, latency, cause_delay);
    inject_word("primer word 0, restored", "race_primer_0", -1);
    inject_word("primer word 1, restored", "race_primer_1", -1);
    inject_word("race word, restored", "race_word", -1);
    ecc_clear();

    // CEs of both engines in one cycle
    for (int e = 0; e < NUM_ENGINES; e++) inject_word("pair word", $sformatf("race_pair_%0d", e));
    target = int'(mf("race_pair_event"));
    meetings = ce_meetings;
    play(int'(mf("race_pair_segment")));
    wait_idle();
    meetings = ce_meetings - meetings;
    seq = u_sb.seq_of(target);
    $display("tb: CEs of events %0d and %0d (seq %0d), %0d cycles with both engines reporting",
             target, target + 1, seq, meetings);
    if (seq % 2 != 0) fail($sformatf("event %0d has the odd seq %0d", target, seq));
    if (meetings == 0) fail("the two engines' CE reports did not meet in one cycle");
    log_expect("CEs of both engines in one cycle", "CE", 1, 1, word_where("race_pair_0", 0),
               word_syndrome("race_pair_0"), seq);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      inject_word("pair word, restored", $sformatf("race_pair_%0d", e));
    end
    ecc_clear();

    // CORRECTED and UNCORRECTABLE at their limits
    inject_word("count CE", "race_count_ce", -1);
    inject_word("count UE", "race_count_ue", -1);
    segment = int'(mf("race_count_segment"));
    last_count = segment + int'(mf("race_count_events"));
    ecc_counter_limit(COUNTER_CORRECTED, latency, segment);
    ecc_counter_limit(COUNTER_UNCORRECTABLE, latency, segment);
    if (segment > last_count) fail("the count segments ran out");
    while (segment < last_count) begin
      u_stream.skip_segment(segment);
      segment++;
    end
    inject_word("count CE, restored", "race_count_ce", -1);
    inject_word("count UE, restored", "race_count_ue", -1);
    ecc_clear();

    // Ordinary traffic from cleared counters
    wait_idle();
    u_sb.settle_drops();
    reg_write("COUNT_CLEAR", ALL_COUNTERS);
    u_sb.zero_totals();
    compare_generator_totals = 0;
    play(int'(mf("race_tail_segment")));
    final_checks();
  endtask

  // -------------------------------------------------------------------------
  // A background load under full-rate traffic with a CE injected into the active bank

  // Sweep positions of the active bank at which the traffic may freeze its sweep, far enough
  // past the level-0 words (positions 0 to 15) that the gaps of the test cannot bring the sweep
  // round to the injected word before the events have read it
  localparam int HOLD_POSITION_LOW = 128;
  localparam int HOLD_POSITION_HIGH = 800;
  localparam int HOLD_GAP_LIMIT = 600;

  task automatic test_load_bank_hold();
    longint started;
    longint ended;
    longint corrected;
    longint uncorrectable;
    longint waited;
    longint seq;
    longint value;
    logic [31:0] data;
    logic [31:0] cycles;
    int engine;
    int first;
    int readers;
    int position;
    int frozen;
    int state;
    int segment;
    scrub_site_t site;
    bringup();
    program_config(0);
    load(0);
    decision_write(1, 1);
    engine = int'(mf("hold_word_engine"));
    readers = int'(mf("hold_word_readers"));
    site = '{engine, 0, int'(mf("hold_word_lane")), 0, int'(mf("hold_word_address"))};
    u_host.max_delay = 0;

    // Enable the scrub and wait for the active bank's sweep to pass the level-0 words
    scrub_quiet = 0;
    reg_write("SCRUB_CTRL", field("SCRUB_CTRL.ENABLE"));
    waited = 0;
    do begin
      wait_cycles(8);
      waited += 8;
      scrub_position(engine, 0, position);
    end while ((position < HOLD_POSITION_LOW || position > HOLD_POSITION_HIGH)
               && waited < 4 * SCRUB_SWEEP_BOUND);
    if (waited >= 4 * SCRUB_SWEEP_BOUND) fail("the sweep of bank 0 did not move with no traffic");
    $display("tb: bank 0 sweep of engine %0d at position %0d before the traffic", engine,
             position);

    // Start a background load under full-rate traffic, then inject a CE into the active bank
    segment = int'(mf("hold_before_segment"));
    first = segment_first(segment);
    fork
      play(segment);
      begin
        wait_index(first + 30);
        scrub_position(engine, 0, frozen);
        $display("tb: bank 0 sweep of engine %0d stands at position %0d under traffic", engine,
                 frozen);
        if (frozen < 16 || frozen > SCRUB_NODE_POSITIONS - HOLD_GAP_LIMIT) begin
          fail($sformatf("bank 0 sweep froze at position %0d, outside the planned range", frozen));
        end
        wait_index(first + int'(mf("hold_load_event")));
        shadow_start(1, started);
        reg_read("STATUS", data);
        if (field_get(data, "STATUS.LOAD_BUSY") != 1 || field_get(data, "STATUS.INGEST_CLOSED") != 0
            || field_get(data, "STATUS.BANK_VALID") != 1) begin
          fail($sformatf("right after the background load start STATUS is 0x%08h", data));
        end
        wait_index(first + int'(mf("hold_inject_event")));
        scrub_position(engine, 0, position);
        if (position != frozen) begin
          fail($sformatf("bank 0 sweep moved from %0d to %0d under full-rate traffic", frozen,
                         position));
        end
        inject_request(engine, 0, site.lane, 0, site.address, int'(mf("hold_word_first")), -1, 0,
                       state);
        $display("tb: CE injection into %s during the load: %s", scrub_site_name(site),
                 inject_state_name(state));
        if (state != INJECT_PENDING) begin
          fail($sformatf("injection under full-rate traffic is %s", inject_state_name(state)));
        end
        wait_index(first + segment_events(segment) - 20);
        inject_state_expect("injection at the end of the full-rate traffic", INJECT_PENDING);
        scrub_require_traffic("injection held");
      end
    join

    // Let the injection write in the gap after the traffic, while the load still runs
    inject_wait("injection in the gap after the traffic", INJECT_DONE);
    $display("tb: injection DONE at cycle %0d, the traffic ended at cycle %0d", last_rvalid,
             u_sb.first_cycle_of(first + segment_events(segment) - 1) + BEATS_PER_EVENT - 1);
    reg_read("STATUS", data);
    if (field_get(data, "STATUS.LOAD_BUSY") != 1) begin
      fail($sformatf("the load ended before the injection was written, STATUS 0x%08h", data));
    end
    scrub_position(engine, 0, position);
    $display("tb: bank 0 sweep of engine %0d at position %0d after the gap", engine, position);
    if (position < frozen) fail("the sweep came round to the level-0 words in the gap");
    counters_now(corrected, uncorrectable);

    // Read the CE with full-rate traffic through the end of the load
    segment = int'(mf("hold_during_segment"));
    fork
      play(segment);
      begin
        shadow_wait(1, 0, 0, 2'b11, ended);
        reg_read("LOAD_CYCLES", cycles);
        $display("tb: background load under full-rate traffic took %0d cycles to o_irq", ended
                 - started);
        if (cycles > LOAD_TIME_LIMIT) begin
          fail($sformatf("LOAD_CYCLES %0d exceeds %0d", cycles, LOAD_TIME_LIMIT));
        end
        if (cycles == 0 || cycles > ended - started) begin
          fail($sformatf("LOAD_CYCLES %0d against %0d cycles from BVALID to o_irq", cycles, ended
                         - started));
        end
        scrub_require_traffic("end of the background load");
      end
    join
    wait_idle();

    // Check the walk reports of the CE
    first = int'(mf("hold_word_first_reader"));
    seq = u_sb.seq_of(first);
    if (seq != first) fail($sformatf("event %0d carries seq %0d", first, seq));
    log_expect("CE read during the load", "CE", 1, readers > 1, word_where("hold_word", engine),
               word_syndrome("hold_word"), seq);
    log_expect("CE read during the load", "UE", 0, 0);
    cause_expect("CE read during the load", 0, 1);
    counter_delta_expect("CE read during the load, CORRECTED", COUNTER_CORRECTED, corrected,
                         readers);
    counter_delta_expect("CE read during the load, UNCORRECTABLE", COUNTER_UNCORRECTABLE,
                         uncorrectable, 0);
    bank_ue_expect("CE read during the load", 2'b00);
    reg_read("LOAD_STATUS", data);
    if (field_get(data, "LOAD_STATUS.BANK") != 1 || field_get(data, "LOAD_STATUS.DONE") != 1) begin
      fail($sformatf("after the traffic LOAD_STATUS is 0x%08h", data));
    end
    ecc_clear();

    // Let the idle sweep find the CE once and write it back
    scrub_wait_sweeps("repair of the injected CE", 0, 2, 3 * SCRUB_SWEEP_BOUND
                      + SCRUB_WRITEBACK_COST);
    scrub_counter(COUNTER_SCRUB_CE, value);
    if (value != 1) fail($sformatf("SCRUB_CE reads %0d after two sweeps, expected 1", value));
    scrub_counter_expect("repair of the injected CE", COUNTER_SCRUB_UE, 0);
    scrub_log_expect("repair of the injected CE", 1'b1, 1'b0, 1'b0, int'(word_syndrome(
                     "hold_word")), site);
    log_expect("scrub finding", "CE", 0, 0);
    cause_expect("scrub finding", 0, 0);
    bank_ue_expect("scrub finding", 2'b00);

    // Check that events after the repair read the word clean
    counters_now(corrected, uncorrectable);
    play(int'(mf("hold_after_segment")));
    wait_idle();
    counter_delta_expect("after the repair, CORRECTED", COUNTER_CORRECTED, corrected, 0);
    log_expect("after the repair", "CE", 0, 0);
    status_expect("after the test", 0, 2'b11);
    final_checks();
    check_no_loss();
    if (u_sb.accepted_in_bank(1) != 0) fail("an event was decided in the loaded bank");
    $display("tb: %0d events in bank 0, %0d of them with the injected CE", u_sb.accepted_in_bank(
             0), readers);
  endtask

  // -------------------------------------------------------------------------
  // Dispatch

  task automatic run_ecc_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ecc_walk", "ecc_walk_5": test_ecc_walk();
      "ecc_inject_limits": test_ecc_inject_limits();
      "ecc_ue_bookkeeping": test_ecc_ue_bookkeeping();
      "ecc_log_races": test_ecc_log_races();
      "load_bank_hold": test_load_bank_hold();
      default: found = 1'b0;
    endcase
  endtask
