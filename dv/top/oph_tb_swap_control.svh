// Swap control tests

  // -------------------------------------------------------------------------
  // Swap control helpers

  localparam int BANK_REGISTER_STRIDE = 'h400;
  localparam int DECISION_REGISTERS = 2 * NUM_REGIONS + NUM_REGIONS * NUM_CLASSES;
  localparam int SWAP_SETTLE_CYCLES = 8;
  localparam int FLIP_WAIT_LIMIT = 40000;

  // Bank and uncorrectable flag of every record that left, by sequence number
  int record_bank[longint];
  int record_parity[longint];
  int control_record_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      control_record_beat = 0;
    end else if (rec_tvalid && rec_tready) begin
      if (control_record_beat == 0) begin
        record_bank[longint'(rec_tdata[31:0])]   = int'(rec_tdata[87]);
        record_parity[longint'(rec_tdata[31:0])] = int'(rec_tdata[93]);
      end
      control_record_beat = rec_tlast ? 0 : control_record_beat + 1;
    end
  end

  function automatic logic [31:0] swap_causes();
    return field("IRQ.SWAP_DONE") | field("IRQ.SWAP_ERR");
  endfunction

  function automatic logic [31:0] load_causes();
    return field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR");
  endfunction

  // Decision register k of a bank: class enables, codes, then thresholds by region and class
  function automatic logic [CSR_ADDR_W-1:0] decision_address(input int bank, input int k);
    logic [CSR_ADDR_W-1:0] address;
    int t;
    if (k < NUM_REGIONS) begin
      address = reg_address("CLASS_EN", k);
    end else if (k < 2 * NUM_REGIONS) begin
      address = reg_address("CODE", k - NUM_REGIONS);
    end else begin
      t = k - 2 * NUM_REGIONS;
      address = reg_address("THRESH", t / NUM_CLASSES, t % NUM_CLASSES);
    end
    return address + CSR_ADDR_W'(BANK_REGISTER_STRIDE * bank);
  endfunction

  // Thresholds read back sign-extended
  function automatic logic [31:0] decision_readback(input int k, input logic [31:0] value);
    if (k >= 2 * NUM_REGIONS && value[SCORE_W-1]) return value | ~field("THRESH.VALUE");
    return value;
  endfunction

  task automatic decision_values(input int config_index,
                                 output logic [31:0] value[DECISION_REGISTERS]);
    int file;
    int count;
    string path;
    longint thresh;
    path = $sformatf("%s/config_%0d.txt", directory, config_index);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    count = 0;
    for (int k = 0; k < 2 * NUM_REGIONS; k++) count += $fscanf(file, "%h", value[k]);
    for (int k = 2 * NUM_REGIONS; k < DECISION_REGISTERS; k++) begin
      count += $fscanf(file, "%d", thresh);
      value[k] = 32'(thresh) & field("THRESH.VALUE");
    end
    $fclose(file);
    if (count != DECISION_REGISTERS) $fatal(1, "tb: %s is short", path);
  endtask

  // Write a configuration into the decision registers of a bank
  task automatic decision_write(input int config_index, input int bank);
    logic [31:0] value[DECISION_REGISTERS];
    logic [1:0] response;
    longint unused_cycle;
    decision_values(config_index, value);
    for (int k = 0; k < DECISION_REGISTERS; k++) begin
      u_host.write(decision_address(bank, k), value[k], 4'hF, response, unused_cycle);
      if (response !== RESP_OKAY) begin
        fail($sformatf("write of decision register %0d of bank %0d answered %0d", k, bank, response
             ));
      end
    end
    $display("tb: configuration %0d written to bank %0d", config_index, bank);
  endtask

  // Each write launched alone, returning the longest AWVALID-to-BVALID time and the last BVALID
  task automatic decision_write_timed(input int config_index, input int bank, output int longest,
                                      output longint last_cycle);
    logic [31:0] value[DECISION_REGISTERS];
    logic [1:0] response;
    longint when;
    longint launch;
    decision_values(config_index, value);
    longest = 0;
    last_cycle = -1;
    for (int k = 0; k < DECISION_REGISTERS; k++) begin
      launch = cycle + 3;
      u_host.write(decision_address(bank, k), value[k], 4'hF, response, when, launch);
      if (response !== RESP_OKAY) begin
        fail($sformatf("write of decision register %0d of bank %0d answered %0d", k, bank, response
             ));
      end
      if (int'(when - launch) > longest) longest = int'(when - launch);
      last_cycle = when;
    end
    $display("tb: configuration %0d written to bank %0d, slowest write %0d cycles, last at %0d",
             config_index, bank, longest, last_cycle);
  endtask

  task automatic decision_expect(input int config_index, input int bank);
    logic [31:0] value[DECISION_REGISTERS];
    logic [31:0] data;
    logic [1:0] response;
    longint unused_cycle;
    int wrong;
    decision_values(config_index, value);
    wrong = 0;
    for (int k = 0; k < DECISION_REGISTERS; k++) begin
      u_host.read(decision_address(bank, k), data, response, unused_cycle);
      if (response !== RESP_OKAY || data !== decision_readback(k, value[k])) wrong++;
    end
    if (wrong != 0) begin
      fail($sformatf("%0d decision registers of bank %0d differ from configuration %0d", wrong,
                     bank, config_index));
    end
  endtask

  // Reset values of both banks' decision registers
  task automatic decision_reset_expect(input string what);
    logic [31:0] data;
    logic [1:0] response;
    longint unused_cycle;
    int wrong;
    wrong = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int k = 0; k < DECISION_REGISTERS; k++) begin
        u_host.read(decision_address(bank, k), data, response, unused_cycle);
        if (response !== RESP_OKAY || data !== ((k < NUM_REGIONS) ? 32'hFF : 32'h0)) wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%s: %0d decision registers not at reset values", what, wrong));
  endtask

  // Whole STATUS word from the active bank, the valid banks, LOAD_BUSY and INGEST_CLOSED
  task automatic status_expect(input string what, input int active, input logic [1:0] valid,
                               input bit busy = 0, input bit closed = 0);
    logic [31:0] data;
    logic [31:0] want;
    want = (32'(valid) << 4) | (valid[active] ? field("STATUS.MODEL_VALID") : 32'h0)
        | (active != 0 ? field("STATUS.ACTIVE_BANK") : 32'h0)
        | (busy ? field("STATUS.LOAD_BUSY") : 32'h0)
        | (closed ? field("STATUS.INGEST_CLOSED") : 32'h0);
    reg_read("STATUS", data);
    if (data !== want) begin
      fail($sformatf("%s: STATUS 0x%08h, expected 0x%08h", what, data, want));
    end
  endtask

  // Whole SWAP_STATUS word, and SWAP_SEQ and SWAP_LAST_SEQ when given
  task automatic swap_expect(input string what, input bit armed, input bit done, input bit refused,
                             input longint swap_seq = -1, input longint last_seq = -1);
    logic [31:0] data;
    logic [31:0] want;
    want = (armed ? field("SWAP_STATUS.ARMED") : 32'h0) | (done ? field("SWAP_STATUS.DONE") : 32'h0)
        | (refused ? field("SWAP_STATUS.REFUSED") : 32'h0);
    reg_read("SWAP_STATUS", data);
    if (data !== want) fail($sformatf("%s: SWAP_STATUS 0x%08h, expected 0x%08h", what, data, want));
    if (swap_seq >= 0) begin
      reg_read("SWAP_SEQ", data);
      if (data !== 32'(swap_seq)) begin
        fail($sformatf("%s: SWAP_SEQ %0d, expected %0d", what, data, swap_seq));
      end
    end
    if (last_seq >= 0) begin
      reg_read("SWAP_LAST_SEQ", data);
      if (data !== 32'(last_seq)) begin
        fail($sformatf("%s: SWAP_LAST_SEQ %0d, expected %0d", what, data, last_seq));
      end
    end
  endtask

  // Every swap and bank register at its reset value
  task automatic swap_reset_expect(input string what);
    status_expect(what, 0, 2'b00);
    reg_expect("SCRUB_STATUS", 0);
    reg_expect("ECC_INJECT_STATUS", INJECT_IDLE);
    reg_expect("UE_STATUS", 0);
    reg_expect("CE_STATUS", 0);
    swap_expect(what, 0, 0, 0, 0, 0);
    reg_expect("NEXT_SEQ", 0);
    reg_expect("SWAP_CTRL", 0);
    reg_expect("LOAD_CTRL", 0);
    reg_expect("LOAD_STATUS", 0);
    reg_expect("IRQ_STATUS", 0, -1, -1, swap_causes());
    decision_reset_expect(what);
  endtask

  task automatic swap_irq_on();
    reg_write("IRQ_STATUS", swap_causes());
    enable_irq(load_causes() | swap_causes());
  endtask

  // Clear DONE, REFUSED and the swap causes, and see o_irq fall
  task automatic swap_flags_clear();
    reg_write("SWAP_STATUS", field("SWAP_STATUS.DONE") | field("SWAP_STATUS.REFUSED"));
    reg_write("IRQ_STATUS", swap_causes());
    wait_cycles(3);
    if (irq !== 1'b0) fail($sformatf("o_irq still high after the swap causes were cleared"));
    irq_rise = -1;
  endtask

  // Write a swap register, BVALID at a planned cycle when launch is given
  task automatic swap_write(input string name, input logic [31:0] data, output longint bvalid_cycle,
                            input longint launch = -1);
    irq_rise = -1;
    reg_write(name, data, -1, -1, launch);
    bvalid_cycle = last_bvalid;
  endtask

  // A refused request shows from the third cycle after its BVALID, so o_irq rises in the fourth
  task automatic refused_check(input string what, input longint bvalid_cycle, input bit armed,
                               input longint swap_seq);
    while (cycle < bvalid_cycle + SWAP_SETTLE_CYCLES) @(posedge clk);
    if (irq_rise != bvalid_cycle + 4) begin
      fail($sformatf(
           "%s: o_irq rose at cycle %0d, expected %0d (BVALID at %0d)",
           what,
           irq_rise,
           bvalid_cycle + 4,
           bvalid_cycle
           ));
    end
    swap_expect(what, armed, 0, 1, swap_seq);
    reg_expect("IRQ_STATUS", field("IRQ.SWAP_ERR"), -1, -1, swap_causes());
    swap_flags_clear();
    $display("tb: %s: refused, BVALID at %0d", what, bvalid_cycle);
  endtask

  // An accepted request raises no cause
  task automatic quiet_check(input string what, input longint bvalid_cycle, input bit armed,
                             input longint swap_seq = -1);
    while (cycle < bvalid_cycle + SWAP_SETTLE_CYCLES) @(posedge clk);
    if (irq_rise >= 0) fail($sformatf("%s: o_irq rose at cycle %0d", what, irq_rise));
    swap_expect(what, armed, 0, 0, swap_seq);
    reg_expect("IRQ_STATUS", 0, -1, -1, swap_causes());
    $display("tb: %s: no swap cause, BVALID at %0d", what, bvalid_cycle);
  endtask

  task automatic swap_arm_quiet(input string what, input longint swap_seq);
    longint bvalid_cycle;
    reg_write("SWAP_SEQ", 32'(swap_seq));
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    quiet_check(what, bvalid_cycle, 1, swap_seq);
  endtask

  // A swap shows from the second cycle after the deciding beat of its first event, so o_irq
  // rises in the third
  task automatic done_check(input string what, input longint eighth, input longint swap_seq,
                            input int active, input logic [1:0] valid);
    while (cycle < eighth + SWAP_SETTLE_CYCLES) @(posedge clk);
    if (irq_rise != eighth + 3) begin
      fail($sformatf(
           "%s: o_irq rose at cycle %0d, expected %0d (deciding beat at %0d)",
           what,
           irq_rise,
           eighth + 3,
           eighth
           ));
    end
    swap_expect(what, 0, 1, 0, -1, swap_seq);
    status_expect(what, active, valid);
    reg_expect("IRQ_STATUS", field("IRQ.SWAP_DONE"), -1, -1, swap_causes());
    swap_flags_clear();
    swap_expect({what, ", DONE cleared"}, 0, 0, 0, -1, swap_seq);
    $display("tb: %s: swap at seq %0d to bank %0d, deciding beat at %0d", what, swap_seq, active,
             eighth);
  endtask

  // Bank of the records of a run of sequence numbers
  task automatic record_banks_expect(input string what, input longint first_seq,
                                     input longint count, input int bank);
    int wrong;
    int missing;
    wrong   = 0;
    missing = 0;
    for (longint seq = first_seq; seq < first_seq + count; seq++) begin
      if (!record_bank.exists(seq)) missing++;
      else if (record_bank[seq] != bank) wrong++;
    end
    if (wrong != 0 || missing != 0) begin
      fail($sformatf(
           "%s: of the records of seq %0d to %0d, %0d missing and %0d not of bank %0d",
           what,
           first_seq,
           first_seq + count - 1,
           missing,
           wrong,
           bank
           ));
    end
  endtask

  // Eighth beat of an event with no gap inside it
  function automatic longint eighth_of(input int index);
    longint first;
    first = u_sb.first_cycle_of(index);
    return (first < 0) ? -1 : first + BEATS_PER_EVENT - 1;
  endfunction

  // Play one single-event segment from a planned cycle, with a register write whose BVALID is
  // planned at an offset from the event's eighth beat
  task automatic planned_event_write(input int segment, input string name, input logic [31:0] data,
                                     input int offset, input int latency, output longint eighth,
                                     output longint bvalid_cycle);
    longint planned;
    wait_cycles(10);
    planned = cycle + 20 + latency + 8;
    eighth = planned + BEATS_PER_EVENT - 1;
    irq_rise = -1;
    fork
      u_stream.play_segment(segment, planned);
      reg_write(name, data, -1, -1, eighth + offset - latency);
    join
    bvalid_cycle = last_bvalid;
    if (bvalid_cycle != eighth + offset || u_sb.first_cycle_of(segment_first(segment)) != planned)
    begin
      fail($sformatf(
           "%s BVALID at %0d and first beat at %0d, planned %0d and %0d",
           name,
           bvalid_cycle,
           u_sb.first_cycle_of(
             segment_first(segment)
           ),
           eighth + offset,
           planned
           ));
    end
  endtask

  // Background load start; a misaligned address is given by offset
  task automatic shadow_start(input int image, output longint bvalid_cycle, input int offset = 0,
                              input logic [31:0] control = 32'h0);
    longint base;
    base = mf($sformatf("image_%0d_base", image));
    u_dram.set_window(base, mf($sformatf("image_%0d_beats", image)) * 16);
    reg_write("LOAD_ADDR_LO", 32'(base + offset));
    reg_write("LOAD_ADDR_HI", 32'((base + offset) >> 32));
    reg_write("LOAD_CTRL", (control != 0) ? control : field("LOAD_CTRL.SHADOW"));
    bvalid_cycle = last_bvalid;
    loads++;
    $display("tb: LOAD_CTRL 0x%0h for image %0d written, BVALID at cycle %0d",
             (control != 0) ? control : field("LOAD_CTRL.SHADOW"), image, bvalid_cycle);
  endtask

  // Wait for the end of a background load and check the registers it leaves
  task automatic shadow_wait(input int image, input int error_code, input int active,
                             input logic [1:0] valid_after, output longint irq_cycle);
    logic [31:0] data;
    logic [31:0] want;
    logic [31:0] cycles;
    longint waited;
    int target;
    target = 1 - active;
    waited = 0;
    while (irq !== 1'b1 && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    irq_cycle = cycle;
    if (waited >= LOAD_TIMEOUT) begin
      fail($sformatf("background load of image %0d did not end within %0d cycles", image,
                     LOAD_TIMEOUT));
      return;
    end
    if (!u_dram.idle() || dram_arvalid) begin
      fail($sformatf("background load of image %0d ended with DRAM reads outstanding", image));
    end
    reg_read("IRQ_STATUS", data);
    want = (error_code == 0) ? field("IRQ.LOAD_DONE") : field("IRQ.LOAD_ERR");
    if ((data & load_causes()) != want) begin
      fail($sformatf("background load of image %0d: IRQ_STATUS 0x%08h", image, data));
    end
    reg_write("IRQ_STATUS", load_causes());
    reg_read("LOAD_STATUS", data);
    if (field_get(
        data, "LOAD_STATUS.ERR_CODE"
      ) != 32'(error_code) || field_get(
        data, "LOAD_STATUS.DONE"
      ) != 32'(error_code == 0) || field_get(
        data, "LOAD_STATUS.ERROR"
      ) != 32'(error_code != 0)) begin
      fail($sformatf(
           "background load of image %0d: LOAD_STATUS 0x%08h, expected error code %0d",
           image,
           data,
           error_code
           ));
    end

    // Skip BANK after a header error or a misaligned start, which write no bank
    if (error_code == 0 || (error_code >= 3 && error_code <= 6)) begin
      if (field_get(data, "LOAD_STATUS.BANK") != 32'(target)) begin
        fail($sformatf("background load of image %0d: LOAD_STATUS.BANK %0d, expected %0d", image,
                       field_get(data, "LOAD_STATUS.BANK"), target));
      end
    end
    status_expect($sformatf("after the background load of image %0d", image), active, valid_after);
    if (error_code == 0) reg_expect("LOAD_CRC", 32'(mf($sformatf("image_%0d_crc", image))));
    reg_read("LOAD_STATUS", data);
    reg_read("LOAD_CYCLES", cycles);
    $display("tb: background load of image %0d ended with code %0d at cycle %0d, LOAD_STATUS 0x%08h, LOAD_CYCLES %0d", image, error_code, irq_cycle, data, cycles);
  endtask

  // Bank 0 from a direct load, bank 1 from a background load, each with its configuration
  task automatic swap_setup();
    longint unused_cycle;
    bringup();
    program_config(0);
    load(0);
    decision_write(1, 1);
    decision_expect(1, 1);
    shadow_start(1, unused_cycle);
    shadow_wait(1, 0, 0, 2'b11, unused_cycle);
    swap_irq_on();
  endtask

  // -------------------------------------------------------------------------
  // Model RAM of one bank

  // Flip one bit of a model word of one bank in both engines
  task automatic bank_flip_both(input int bank, input int lane, input int memory, input int address,
                                input int bit_index);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      backdoor_flip_bank(e, bank, lane, memory, address, bit_index);
    end
  endtask

  // Wait until half the image has arrived, well after node level 0 and before the readback
  task automatic wait_nodes_written(input int beats_before);
    longint waited;
    int target;
    bit in_time;
    target = beats_before + int'(mf("image_beats")) / 2;
    waited = 0;
    while (u_dram.beats_returned < target && waited < FLIP_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    in_time = (waited < FLIP_WAIT_LIMIT) && u_dram.beats_returned < beats_before
        + int'(mf("image_beats"));
    if (!in_time) fail("the load did not reach the middle of its image while it was watched");
  endtask

  // -------------------------------------------------------------------------
  // Tests

  // A swap armed for sequence number 0 after reset, with bank 0 never loaded
  task automatic test_swap_after_reset();
    longint unused_cycle;
    int first;
    bringup();
    swap_reset_expect("after reset");
    decision_write(1, 1);
    decision_expect(1, 1);

    // Load bank 1 while events are rejected
    fork
      begin
        shadow_start(1, unused_cycle);
        status_expect("background load running, no bank valid", 0, 2'b00, 1, 0);
        shadow_wait(1, 0, 0, 2'b10, unused_cycle);
      end
      play(0);
    join
    wait_idle();
    reg_expect("COUNTER", segment_events(0), COUNTER_REJECTED);
    reg_expect("COUNTER", 0, COUNTER_ACCEPTED);
    reg_expect("NEXT_SEQ", 0);

    // Arm for NEXT_SEQ, which is 0
    swap_irq_on();
    u_sb.set_variant_seq(1, 0);
    swap_arm_quiet("arm for sequence number 0", 0);
    status_expect("armed, bank 0 never loaded", 0, 2'b10);
    u_sb.closure_close(CLOSURE_MODEL, cycle, cycle);
    first = segment_first(1);
    play(1);
    wait_idle();
    if (u_sb.outcome_of(first) != OUTCOME_ACCEPTED || u_sb.seq_of(first) != 0) begin
      fail($sformatf("first event after the arm was %s with seq %0d", outcome_name(
                     u_sb.outcome_of(first)), u_sb.seq_of(first)));
    end
    done_check("first event after the arm", eighth_of(first), 0, 1, 2'b10);
    record_banks_expect("events after the arm", 0, segment_events(1), 1);
    reg_expect("COUNTER", segment_events(0), COUNTER_REJECTED);
    reg_expect("COUNTER", segment_events(1), COUNTER_ACCEPTED);
    reg_expect("NEXT_SEQ", segment_events(1));
    $display("tb: %0d events rejected before the arm, %0d accepted with bank 1 after it",
             segment_events(0), segment_events(1));
    final_checks();
  endtask

  // SWAP_SEQ and SWAP_CTRL requests that are taken or refused
  task automatic test_swap_registers();
    int first;
    longint next;
    longint swap_seq;
    longint bvalid_cycle;
    logic [31:0] value;
    swap_setup();
    play(0);
    wait_idle();
    read_next_seq(next);
    if (next != segment_events(0)) fail($sformatf("NEXT_SEQ %0d after %0d events", next,
                                                  segment_events(0)));

    // Write SWAP_SEQ while disarmed
    reg_write("SWAP_SEQ", 32'hDEAD_BEEF);
    reg_expect("SWAP_SEQ", 32'hDEAD_BEEF);
    reg_expect("SWAP_CTRL", 0);

    // Arm one behind NEXT_SEQ
    reg_write("SWAP_SEQ", 32'(next - 1));
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    refused_check("arm with SWAP_SEQ one behind", bvalid_cycle, 0, next - 1);

    // Arm 2^31 ahead, which is behind as a signed difference, and 2^31 - 1 ahead
    value = 32'(next) + 32'h8000_0000;
    reg_write("SWAP_SEQ", value);
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    refused_check("arm with SWAP_SEQ 2^31 ahead", bvalid_cycle, 0, longint'(value));
    value = 32'(next) + 32'h7FFF_FFFF;
    swap_arm_quiet("arm with SWAP_SEQ 2^31 - 1 ahead", longint'(value));
    swap_write("SWAP_CTRL", field("SWAP_CTRL.CANCEL"), bvalid_cycle);
    quiet_check("cancel of an armed swap", bvalid_cycle, 0, longint'(value));

    // Arm five ahead, then try SWAP_SEQ, a re-arm and both bits
    swap_seq = next + 5;
    u_sb.set_variant_seq(1, swap_seq);
    swap_arm_quiet("arm five events ahead", swap_seq);
    swap_write("SWAP_SEQ", 32'(next + 2), bvalid_cycle);
    refused_check("SWAP_SEQ write while armed", bvalid_cycle, 1, swap_seq);
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    refused_check("re-arm while armed", bvalid_cycle, 1, swap_seq);
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM") | field("SWAP_CTRL.CANCEL"), bvalid_cycle);
    refused_check("ARM and CANCEL together while armed", bvalid_cycle, 1, swap_seq);
    reg_write("SWAP_STATUS", 32'hFFFF_FFFF);
    swap_expect("W1C write of every SWAP_STATUS bit while armed", 1, 0, 0, swap_seq);
    status_expect("armed", 0, 2'b11);

    // Play the events before SWAP_SEQ, then the swap
    play(1);
    wait_idle();
    swap_expect("after the events before SWAP_SEQ", 1, 0, 0, swap_seq, 0);
    status_expect("after the events before SWAP_SEQ", 0, 2'b11);
    if (irq_rise >= 0) fail("o_irq rose before the event with SWAP_SEQ");
    play(2);
    wait_idle();
    done_check("swap at the checked SWAP_SEQ", eighth_of(segment_first(2)), swap_seq, 1, 2'b11);
    record_banks_expect("events before SWAP_SEQ", next, swap_seq - next, 0);
    record_banks_expect("events from SWAP_SEQ", swap_seq, segment_events(2), 1);

    // Send both bits, then a cancel, with nothing armed
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM") | field("SWAP_CTRL.CANCEL"), bvalid_cycle);
    refused_check("ARM and CANCEL together, disarmed", bvalid_cycle, 0, swap_seq);
    swap_write("SWAP_CTRL", field("SWAP_CTRL.CANCEL"), bvalid_cycle);
    quiet_check("cancel with nothing armed", bvalid_cycle, 0, swap_seq);
    reg_expect("SWAP_LAST_SEQ", 32'(swap_seq));

    // Cancel an armed swap
    read_next_seq(next);
    swap_arm_quiet("arm three events ahead", next + 3);
    swap_write("SWAP_CTRL", field("SWAP_CTRL.CANCEL"), bvalid_cycle);
    quiet_check("cancel before the event with SWAP_SEQ", bvalid_cycle, 0, next + 3);
    play(3);
    wait_idle();
    if (irq_rise >= 0) fail("o_irq rose after a cancelled swap");
    swap_expect("after a cancelled swap", 0, 0, 0, next + 3, swap_seq);
    status_expect("after a cancelled swap", 1, 2'b11);
    record_banks_expect("events after a cancelled swap", next, segment_events(3), 1);

    // Arm for the next event, then send events that get no sequence number
    read_next_seq(next);
    u_sb.set_variant_seq(0, next);
    swap_arm_quiet("arm for NEXT_SEQ", next);
    hold(1);
    play(4);
    wait_idle();
    hold(0);
    swap_expect("armed after events rejected under HOLD", 1, 0, 0, next, swap_seq);
    reg_expect("NEXT_SEQ", 32'(next));
    first = segment_first(5) + int'(mf("malformed_units"));
    play(5);
    wait_idle();
    if (u_sb.seq_of(first) != next) begin
      fail($sformatf("first good event after the malformed ones has seq %0d, expected %0d",
                     u_sb.seq_of(first), next));
    end
    done_check("swap back at NEXT_SEQ after events without a sequence number", eighth_of(first),
               next, 0, 2'b11);
    record_banks_expect("events after the swap back", next, segment_events(5) - int'(mf(
                        "malformed_units")), 0);
    play(6);
    final_checks();
  endtask

  // Arm and cancel with BVALID around the deciding beat of the event with SWAP_SEQ
  task automatic test_swap_races();
    int latency;
    int active;
    int segment;
    int offset;
    bit swapped;
    longint next;
    longint last_seq;
    longint eighth;
    longint bvalid_cycle;
    int offsets;
    int first_offset;
    swap_setup();
    offsets = int'(mf("sweep_offsets"));
    first_offset = int'(mf("sweep_first_offset"));
    measure_write_latency(latency);
    active   = 0;
    last_seq = 0;

    // Sweep an arm across the deciding beat
    for (int i = 0; i < offsets; i++) begin
      offset  = first_offset + i;
      segment = i;
      swapped = (offset <= -1);
      read_next_seq(next);
      reg_write("SWAP_SEQ", 32'(next));
      if (swapped) u_sb.set_variant_seq(1 - active, next);
      planned_event_write(segment, "SWAP_CTRL", field("SWAP_CTRL.ARM"), offset, latency, eighth,
                          bvalid_cycle);
      wait_idle();
      if (swapped) begin
        active   = 1 - active;
        last_seq = next;
        done_check($sformatf("arm %0d cycles from the deciding beat", offset), eighth, next, active,
                   2'b11);
      end else begin
        refused_check($sformatf("arm %0d cycles from the deciding beat", offset), bvalid_cycle, 0,
                      next);
        status_expect("after a refused arm", active, 2'b11);
        reg_expect("SWAP_LAST_SEQ", 32'(last_seq));
      end
      record_banks_expect($sformatf("event of the arm at offset %0d", offset), next, 1, active);
      $display("tb: arm BVALID %0d cycles from the deciding beat of seq %0d: %s", offset, next,
               swapped ? "swapped" : "refused");
    end

    // Sweep a cancel across the deciding beat
    for (int i = 0; i < offsets; i++) begin
      offset  = first_offset + i;
      segment = offsets + i;
      swapped = (offset >= 0);
      read_next_seq(next);
      if (swapped) u_sb.set_variant_seq(1 - active, next);
      swap_arm_quiet("arm before a cancel", next);
      planned_event_write(segment, "SWAP_CTRL", field("SWAP_CTRL.CANCEL"), offset, latency, eighth,
                          bvalid_cycle);
      wait_idle();
      if (swapped) begin
        active   = 1 - active;
        last_seq = next;
        done_check($sformatf("cancel %0d cycles from the deciding beat", offset), eighth, next,
                   active, 2'b11);
      end else begin
        quiet_check($sformatf("cancel %0d cycles from the deciding beat", offset), bvalid_cycle, 0,
                    next);
        status_expect("after a cancel", active, 2'b11);
        reg_expect("SWAP_LAST_SEQ", 32'(last_seq));
      end
      record_banks_expect($sformatf("event of the cancel at offset %0d", offset), next, 1, active);
      $display("tb: cancel BVALID %0d cycles from the deciding beat of seq %0d: %s", offset, next,
               swapped ? "swapped" : "cancelled");
    end

    // Sweep a SWAP_SEQ write across the deciding beat
    for (int i = 0; i < offsets; i++) begin
      bit refused;
      longint rise;
      offset  = first_offset + i;
      segment = 2 * offsets + i;
      refused = (offset <= -1);
      read_next_seq(next);
      u_sb.set_variant_seq(1 - active, next);
      swap_arm_quiet("arm before a SWAP_SEQ write", next);
      planned_event_write(segment, "SWAP_SEQ", 32'(next + 50), offset, latency, eighth,
                          bvalid_cycle);
      wait_idle();
      active   = 1 - active;
      last_seq = next;
      if (refused) begin
        rise = (bvalid_cycle + 4 < eighth + 3) ? bvalid_cycle + 4 : eighth + 3;
        if (irq_rise != rise) begin
          fail($sformatf("SWAP_SEQ write %0d cycles from the deciding beat: o_irq rose at %0d, expected %0d", offset, irq_rise, rise));
        end
        swap_expect($sformatf("SWAP_SEQ write %0d cycles from the deciding beat", offset), 0, 1, 1,
                    next, next);
        status_expect("after a refused SWAP_SEQ write", active, 2'b11);
        reg_expect("IRQ_STATUS", swap_causes(), -1, -1, swap_causes());
        swap_flags_clear();
      end else begin
        done_check($sformatf("SWAP_SEQ write %0d cycles from the deciding beat", offset), eighth,
                   next, active, 2'b11);
        reg_expect("SWAP_SEQ", 32'(next + 50));
      end
      record_banks_expect($sformatf("event of the SWAP_SEQ write at offset %0d", offset), next, 1,
                          active);
      $display("tb: SWAP_SEQ write BVALID %0d cycles from the deciding beat of seq %0d: %s", offset,
               next, refused ? "refused" : "taken");
    end
    play(3 * offsets);
    final_checks();
  endtask

  // Background loads failing with every error code under traffic on bank 0
  task automatic test_swap_load_errors();
    int images[9];
    int codes[9];
    int offsets[9];
    logic [1:0] valid_after[9];
    longint unused_cycle;
    longint next;
    longint bvalid_cycle;
    int beats_before;
    int bursts;
    bit busy_at_end;
    bringup();
    program_config(0);
    load(0);
    decision_write(1, 1);
    swap_irq_on();

    // List the loads: good, header, geometry, read, CRC, readback, ECC, good, misaligned
    images = '{
        1,
        int'(mf("image_bad_magic")),
        int'(mf("image_bad_lanes")),
        1,
        int'(mf("image_bad_crc")),
        1,
        1,
        1,
        1
    };
    codes = '{0, 1, 2, 3, 4, 5, 6, 0, 7};
    offsets = '{0, 0, 0, 0, 0, 0, 0, 0, 16};
    valid_after = '{2'b11, 2'b01, 2'b01, 2'b01, 2'b01, 2'b01, 2'b01, 2'b11, 2'b11};
    for (int k = 0; k < 9; k++) begin
      bursts = u_dram.bursts;
      beats_before = u_dram.beats_returned;
      if (codes[k] == 3) begin
        u_dram.error_address = mf("image_1_base") + 256 * mf("read_error_burst");
        u_dram.error_beat = int'(mf("read_error_beat"));
      end
      fork
        play(k);
        begin
          shadow_start(images[k], unused_cycle, offsets[k]);
          if (codes[k] != 7) begin
            status_expect($sformatf("background load %0d running", k), 0, 2'b01, 1, 0);
          end

          // Corrupt a written word before readback: another code word with a zero syndrome (data
          // bit 0 and the check bits of its column), or one check bit
          if (codes[k] == 5 || codes[k] == 6) begin
            wait_nodes_written(beats_before);
            if (codes[k] == 5) begin
              logic [CHECK_BITS-1:0] column;
              column = bit_syndrome(0, 0);
              bank_flip_both(1, 0, 0, 0, 0);
              for (int j = 0; j < CHECK_BITS; j++) begin
                if (column[j]) bank_flip_both(1, 0, 0, 0, NODE_DATA_BITS + j);
              end
            end else begin
              bank_flip_both(1, 0, 0, 0, NODE_WORD_BITS - 1);
            end
            $display("tb: word 0 of node level 0 lane 0 in bank 1 corrupted at cycle %0d", cycle);
          end
          shadow_wait(images[k], codes[k], 0, valid_after[k], unused_cycle);
          busy_at_end = u_stream.busy();
        end
      join
      u_dram.error_address = -1;
      wait_idle();
      if (codes[k] != 7 && !busy_at_end) begin
        fail($sformatf("background load %0d ended after its traffic", k));
      end
      if (codes[k] == 7) begin
        if (u_dram.bursts != bursts) fail("misaligned background start issued reads");
        reg_expect("LOAD_CYCLES", 1);
        reg_expect("LOAD_CRC", 0);
      end
      reg_expect("COUNTER", 0, COUNTER_REJECTED);
      reg_expect("COUNTER", 0, COUNTER_UNCORRECTABLE);
      reg_expect("COUNTER", 0, COUNTER_CORRECTED);
      reg_expect("UE_STATUS", 0);
      reg_expect("CE_STATUS", 0);
      reg_expect("IRQ_STATUS", 0, -1, -1, field("IRQ.ECC_UE") | field("IRQ.ECC_CE"));
      bank_ue_expect($sformatf("after background load %0d", k), 2'b00);

      // Arm, which needs a valid inactive bank
      read_next_seq(next);
      if (valid_after[k][1]) begin
        swap_arm_quiet($sformatf("arm after background load %0d", k), next + 1000);
        swap_write("SWAP_CTRL", field("SWAP_CTRL.CANCEL"), bvalid_cycle);
        quiet_check("cancel", bvalid_cycle, 0);
      end else begin
        reg_write("SWAP_SEQ", 32'(next + 1000));
        swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
        refused_check($sformatf("arm with bank 1 invalid after load %0d", k), bvalid_cycle, 0,
                      next + 1000);
      end
      $display("tb: background load %0d (code %0d) done, bank 0 decided throughout", k, codes[k]);
    end

    // Swap to bank 1 after the misaligned start
    read_next_seq(next);
    u_sb.set_variant_seq(1, next);
    swap_arm_quiet("arm after the misaligned start", next);
    play(9);
    wait_idle();
    done_check("swap to bank 1 after the failed loads", eighth_of(segment_first(9)), next, 1,
               2'b11);
    record_banks_expect("events after the swap", next, segment_events(9), 1);
    final_checks();
  endtask

  // Load starts and arms that are refused or ignored
  task automatic test_swap_refused();
    logic [31:0] kinds[4];
    int misaligned[4];
    logic [31:0] done_bank0;
    longint started;
    longint unused_cycle;
    longint next;
    longint swap_seq;
    longint bvalid_cycle;
    int bursts;
    bringup();
    program_config(0);
    load(0);
    decision_write(1, 1);
    swap_irq_on();
    done_bank0 = field("LOAD_STATUS.DONE");

    // Arm with bank 1 never loaded
    read_next_seq(next);
    reg_write("SWAP_SEQ", 32'(next));
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    refused_check("arm with bank 1 never loaded", bvalid_cycle, 0, next);

    // Write START and SHADOW together under traffic
    fork
      play(0);
      begin
        bursts = u_dram.bursts;
        wait_cycles(50);
        shadow_start(1, started, 0, field("LOAD_CTRL.START") | field("LOAD_CTRL.SHADOW"));
        reg_expect("LOAD_STATUS", done_bank0 | field("LOAD_STATUS.START_IGNORED"));
        reg_expect("IRQ_STATUS", 0, -1, -1, load_causes());
        status_expect("after START and SHADOW together", 0, 2'b01);
        wait_cycles(500);
        if (u_dram.bursts != bursts) fail("START and SHADOW together issued reads");
        reg_write("LOAD_STATUS", field("LOAD_STATUS.START_IGNORED"));
        reg_expect("LOAD_STATUS", done_bank0);
      end
    join
    wait_idle();

    // Arm while a background load runs
    fork
      play(1);
      begin
        shadow_start(1, started);
        read_next_seq(next);
        reg_write("SWAP_SEQ", 32'(next + 1000));
        reg_expect("SWAP_SEQ", 32'(next + 1000));
        swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
        refused_check("arm during a background load", bvalid_cycle, 0, next + 1000);
        shadow_wait(1, 0, 0, 2'b11, unused_cycle);
      end
    join
    wait_idle();
    swap_expect("after the background load", 0, 0, 0);

    // Arm while a direct load runs, with bank 1 valid
    load_start(0, started);
    read_next_seq(next);
    reg_write("SWAP_SEQ", 32'(next));
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    refused_check("arm during a direct load", bvalid_cycle, 0, next);
    load_wait(0, 0, unused_cycle);
    status_expect("after the direct load", 0, 2'b11);
    reg_expect("LOAD_STATUS", done_bank0);

    // Start loads of every kind while armed
    read_next_seq(next);
    swap_seq = next + 100000;
    swap_arm_quiet("arm far ahead", swap_seq);
    kinds = '{
        field("LOAD_CTRL.START"),
        field("LOAD_CTRL.SHADOW"),
        field("LOAD_CTRL.START") | field("LOAD_CTRL.SHADOW"),
        field("LOAD_CTRL.SHADOW")
    };
    misaligned = '{0, 0, 0, 16};
    fork
      play(2);
      begin
        for (int k = 0; k < 4; k++) begin
          bursts = u_dram.bursts;
          irq_rise = -1;
          shadow_start(1, started, misaligned[k], kinds[k]);
          bvalid_cycle = started;
          reg_expect("LOAD_STATUS", done_bank0 | field("LOAD_STATUS.START_IGNORED"));
          reg_expect("IRQ_STATUS", 0, -1, -1, load_causes());
          status_expect($sformatf("LOAD_CTRL 0x%0h while armed", kinds[k]), 0, 2'b11);
          quiet_check($sformatf("LOAD_CTRL 0x%0h while armed", kinds[k]), bvalid_cycle, 1,
                      swap_seq);
          wait_cycles(400);
          if (u_dram.bursts != bursts) begin
            fail($sformatf("LOAD_CTRL 0x%0h while armed issued reads", kinds[k]));
          end
          reg_write("LOAD_STATUS", field("LOAD_STATUS.START_IGNORED"));
          reg_expect("LOAD_STATUS", done_bank0);
        end
      end
    join
    wait_idle();
    status_expect("after the ignored starts", 0, 2'b11);

    // Cancel, and see a start taken again
    swap_write("SWAP_CTRL", field("SWAP_CTRL.CANCEL"), bvalid_cycle);
    quiet_check("cancel", bvalid_cycle, 0, swap_seq);
    shadow_start(1, started);
    shadow_wait(1, 0, 0, 2'b11, unused_cycle);
    play(3);
    final_checks();
  endtask

  // UE planted in one bank's model word, read by one event of that bank
  task automatic bank_parity_case(input int bank, input int event_index, input int lane,
                                  input int memory, input int address, input int count);
    longint seq;
    int waited;
    planted_case($sformatf("bank %0d", bank), event_index, bank, lane, memory, address,
                 word_bits(memory) - 1, word_bits(memory) - 2, count);
    seq = u_sb.seq_of(event_index);
    waited = 0;
    while (!record_bank.exists(seq) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (!record_bank.exists(seq) || record_bank[seq] != bank || record_parity[seq] != 1) begin
      fail($sformatf("record of seq %0d does not carry bank %0d and the error flag", seq, bank));
    end
  endtask

  task automatic test_swap_parity();
    longint next;
    swap_setup();
    enable_irq(load_causes() | swap_causes() | field("IRQ.ECC_UE") | field("IRQ.ECC_CE"));
    u_sb.expect_parity(int'(mf("bank0_event")));
    u_sb.expect_parity(int'(mf("bank1_event")));

    // Plant a UE in bank 0
    fork
      play(0);
      bank_parity_case(0, int'(mf("bank0_event")), int'(mf("bank0_lane")), int'(mf(
                       "bank0_memory")), int'(mf("bank0_address")), 1);
    join
    wait_idle();
    bank_ue_expect("after the bank 0 UE", 2'b01);
    reg_write("UE_STATUS", LOG_VALID);
    reg_write("IRQ_STATUS", field("IRQ.ECC_UE"));
    reg_expect("UE_STATUS", 0);

    // Plant a UE in bank 1 after a swap
    read_next_seq(next);
    u_sb.set_variant_seq(1, next);
    swap_arm_quiet("arm for the bank 1 events", next);
    fork
      play(1);
      bank_parity_case(1, int'(mf("bank1_event")), int'(mf("bank1_lane")), int'(mf(
                       "bank1_memory")), int'(mf("bank1_address")), 2);
    join
    wait_idle();
    reg_write("IRQ_STATUS", field("IRQ.ECC_UE") | field("IRQ.ECC_CE"));
    done_check("swap to bank 1", eighth_of(segment_first(1)), next, 1, 2'b11);
    record_banks_expect("bank 1 events", next, segment_events(1), 1);
    bank_ue_expect("after the bank 1 UE", 2'b11);
    log_expect("after the UEs", "CE", 0, 0);

    // Single-bit errors in bank 1
    single_bit_cases("ce", 1);
    final_checks();
  endtask

  // Reset during a background load and during an armed swap
  task automatic test_swap_reset();
    longint unused_cycle;
    longint next;
    longint bvalid_cycle;
    int bursts;
    bringup();
    program_config(0);
    load(0);
    decision_write(1, 1);
    compare_generator_totals = 0;

    // Reset during a background load under traffic
    fork
      play(0);
      begin
        wait_index(segment_first(0) + 20);
        shadow_start(1, unused_cycle);
        status_expect("background load running", 0, 2'b01, 1, 0);
        wait_cycles(int'(mf("reset_after_cycles")));
        $display("tb: reset during a background load at cycle %0d, %0d bursts issued", cycle,
                 u_dram.bursts);
        u_stream.abort_request = 1;
      end
    join
    reset_with_transfers(1);
    bursts = u_dram.bursts;
    record_bank.delete();
    record_parity.delete();
    wait_idle();
    wait_cycles(500);
    if (u_dram.bursts != bursts) fail("reads issued after reset without a start");
    swap_reset_expect("after a reset during a background load");
    reg_expect("COUNTER", segment_events(1), COUNTER_REJECTED);
    reg_expect("COUNTER", 0, COUNTER_ACCEPTED);

    // Arm with no bank valid
    swap_irq_on();
    swap_write("SWAP_CTRL", field("SWAP_CTRL.ARM"), bvalid_cycle);
    refused_check("arm after reset", bvalid_cycle, 0, 0);

    // Swap to bank 1, arm a swap back, and reset under traffic
    program_config(0);
    load(0);
    decision_write(1, 1);
    shadow_start(1, unused_cycle);
    shadow_wait(1, 0, 0, 2'b11, unused_cycle);
    u_sb.set_variant_seq(1, 0);
    swap_arm_quiet("arm for the first event", 0);
    fork
      play(2);
      begin
        wait_index(segment_first(2) + 60);
        status_expect("after the swap to bank 1", 1, 2'b11);
        swap_expect("after the swap to bank 1", 0, 1, 0, 0, 0);
        swap_flags_clear();
        read_next_seq(next);
        swap_arm_quiet("arm a swap back far ahead", next + 100000);
        wait_index(segment_first(2) + 100);
        wait_cycles($urandom_range(7));
        $display("tb: reset with a swap armed at cycle %0d", cycle);
        u_stream.abort_request = 1;
      end
    join
    reset_with_transfers(3);
    record_bank.delete();
    record_parity.delete();
    wait_idle();
    swap_reset_expect("after a reset during an armed swap");
    reg_expect("COUNTER", segment_events(3), COUNTER_REJECTED);
    reg_expect("COUNTER", 0, COUNTER_ACCEPTED);

    // Load bank 0 and start again from sequence number 0
    u_sb.set_variant_seq(0, 0);
    program_config(0);
    load(0);
    play(4);
    wait_idle();
    record_banks_expect("events after the last reset", 0, segment_events(4), 0);
    final_checks();
  endtask

  // Decision register writes to a bank with no event of it in flight
  task automatic test_swap_write_at_once();
    longint unused_cycle;
    longint next;
    longint swap_seq;
    int latency;
    int longest;
    int swap_index;
    bringup();
    program_config(0);
    load(0);
    shadow_start(1, unused_cycle);
    shadow_wait(1, 0, 0, 2'b11, unused_cycle);
    swap_irq_on();
    measure_write_latency(latency);

    // Write bank 1, never active, under full-rate traffic
    fork
      play(0);
      begin
        wait_index(segment_first(0) + 20);
        decision_write_timed(1, 1, longest, unused_cycle);
        if (longest != latency) begin
          fail($sformatf("write to idle bank 1 under traffic took %0d cycles, expected %0d",
                         longest, latency));
        end
        if (!u_stream.busy()) fail("traffic ended before the bank 1 writes did");
      end
    join
    wait_idle();
    decision_expect(1, 1);

    // Rewrite bank 1 while a swap to it is armed
    read_next_seq(next);
    swap_seq = next + 100;
    swap_index = segment_first(1) + 100;
    u_sb.set_variant_seq(int'(mf("variant_b2")), swap_seq);
    swap_arm_quiet("arm a hundred events ahead", swap_seq);
    fork
      play(1);
      begin
        wait_index(segment_first(1) + 5);
        decision_write_timed(int'(mf("config_b2")), 1, longest, unused_cycle);
        if (longest != latency) begin
          fail($sformatf("write to the armed bank took %0d cycles, expected %0d", longest, latency
               ));
        end
        if (u_sb.first_cycle_of(swap_index) >= 0) begin
          fail("the event with SWAP_SEQ started before the writes to its bank ended");
        end
      end
    join
    wait_idle();
    done_check("swap to the rewritten bank 1", eighth_of(swap_index), swap_seq, 1, 2'b11);
    decision_expect(int'(mf("config_b2")), 1);
    record_banks_expect("events before the swap", next, 100, 0);
    record_banks_expect("events after the swap", swap_seq, segment_events(1) - 100, 1);

    // Write bank 0 once its events have left, and swap back
    decision_write_timed(int'(mf("config_a2")), 0, longest, unused_cycle);
    if (longest != latency) begin
      fail($sformatf("write to bank 0 after its events left took %0d cycles, expected %0d",
                     longest, latency));
    end
    decision_expect(int'(mf("config_a2")), 0);
    read_next_seq(next);
    u_sb.set_variant_seq(int'(mf("variant_a2")), next);
    swap_arm_quiet("arm the swap back", next);
    play(2);
    wait_idle();
    done_check("swap back to the rewritten bank 0", eighth_of(segment_first(2)), next, 0, 2'b11);
    final_checks();
  endtask
