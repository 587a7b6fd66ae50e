  // Engine fencing tests

  // Script steps of gen_fence.py
  localparam int FENCE_STEP_PLAY = 1;
  localparam int FENCE_STEP_FENCE = 2;
  localparam int FENCE_STEP_LOAD = 3;
  localparam int FENCE_STEP_CHECK = 4;
  localparam int FENCE_STEP_MARK = 5;
  localparam int FENCE_STEP_INJECT = 6;
  localparam int FENCE_STEP_ARM = 7;
  localparam int FENCE_STEP_SCRUB = 8;
  localparam int FENCE_STEP_CONFIG = 9;
  localparam int FENCE_STEP_EARLY_END = 10;
  localparam int FENCE_STEP_SCRUB_WATCH = 11;
  localparam int FENCE_STEP_STROBE = 12;

  // Registers of the planned reads of gen_fence.py
  localparam int FENCE_REG_FENCE_STATUS = 0;
  localparam int FENCE_REG_FENCE_CTRL = 1;
  localparam int FENCE_REG_IRQ_STATUS = 2;
  localparam int FENCE_REG_HIST_CTRL = 3;
  localparam int FENCE_REG_HIST_STATUS = 4;
  localparam int FENCE_REG_HIST_EVENTS = 5;

  localparam int FENCE_RESULT_NONE = 0;
  localparam int FENCE_RESULT_GRANTED = 1;
  localparam int FENCE_RESULT_REFUSED = 2;

  localparam int FENCE_SETTLE_CYCLES = 8;
  localparam int FENCE_PLAN_AHEAD = 30;
  localparam int FENCE_DRAIN_CYCLES = 20;
  localparam int FENCE_SCRUB_POLL = 512;
  localparam int FENCE_SCRUB_TIMEOUT = 60000;
  localparam int FENCE_SCRUB_SWEEPS = 2;

  int fence_write_latency = 0;
  int fence_read_latency = 0;
  int fence_loads = 0;
  longint fence_longest_load = 0;

  function automatic longint step_arg(input int step, input string name);
    return mf($sformatf("step_%0d_%s", step, name));
  endfunction

  function automatic logic [31:0] fence_causes();
    return field("IRQ.FENCE") | field("IRQ.FENCE_ERR");
  endfunction

  // Read latency of the register port, from ARVALID to RVALID
  task automatic measure_read_latency(output int latency);
    logic [31:0] data;
    logic [ 1:0] response;
    longint when;
    longint launch;
    latency = -1;
    for (int i = 0; i < 3; i++) begin
      launch = cycle + 3;
      u_host.read(reg_address("ID"), data, response, when, launch);
      if (latency >= 0 && int'(when - launch) != latency) fail("register read latency varies");
      latency = int'(when - launch);
      wait_cycles(4);
    end
    $display("tb: register read RVALID %0d cycles after ARVALID", latency);
  endtask

  // Wait until every trigger of the segment has left; an event left open stays open
  task automatic fence_drain(input bit whole);
    longint waited;
    if (whole) begin
      wait_decided();
    end else begin
      waited = 0;
      while (waited < IDLE_TIMEOUT && (u_stream.busy() || u_sb.pending.size() != 0
                                       || u_sb.in_flight.num() != 0 || !u_trig.idle())) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= IDLE_TIMEOUT) fail("events before the open event did not drain");
    end
    wait_cycles(FENCE_DRAIN_CYCLES);
  endtask

  // -------------------------------------------------------------------------
  // Steps

  // One segment from a planned first beat, with FENCE_CTRL writes and FENCE_STATUS reads at
  // planned cycles, and a reset when the script asks for one
  task automatic fence_play(input int step);
    int segment;
    int writes;
    int reads;
    longint irq_at;
    longint reset_at;
    longint planned;
    segment = int'(step_arg(step, "segment"));
    writes = int'(step_arg(step, "writes"));
    reads = int'(step_arg(step, "reads"));
    irq_at = step_arg(step, "irq_at");
    reset_at = step_arg(step, "reset_at");
    enable_irq(load_causes() | fence_causes());
    wait_cycles(2);
    if (irq !== 1'b0) fail($sformatf("step %0d: o_irq high before segment %0d", step, segment));
    irq_rise = -1;
    planned = cycle + FENCE_PLAN_AHEAD + fence_write_latency + fence_read_latency;
    $display("tb: step %0d: segment %0d, %0d events from cycle %0d, %0d writes, %0d reads%s",
             step, segment, segment_events(segment), planned, writes, reads,
             (reset_at >= 0) ? ", reset" : "");
    fork
      u_stream.play_segment(segment, planned);
      begin
        for (int j = 0; j < writes; j++) begin
          longint at;
          logic [31:0] value;
          at = planned + step_arg(step, $sformatf("write_%0d_at", j));
          value = 32'(step_arg(step, $sformatf("write_%0d_value", j)));
          reg_write("FENCE_CTRL", value, -1, -1, at - fence_write_latency);
          if (last_bvalid != at) begin
            fail($sformatf("step %0d: FENCE_CTRL write %0d BVALID at cycle %0d, planned %0d", step,
                           j, last_bvalid, at));
          end
        end
      end
      begin
        for (int j = 0; j < reads; j++) begin
          longint at;
          longint when;
          logic [31:0] data;
          logic [31:0] mask;
          logic [31:0] value;
          logic [1:0] response;
          string name;
          bit named;
          at = planned + step_arg(step, $sformatf("read_%0d_at", j));
          mask = 32'(step_arg(step, $sformatf("read_%0d_mask", j)));
          value = 32'(step_arg(step, $sformatf("read_%0d_value", j)));
          // A read with its register named is planned by its address handshake
          named = manifest.exists($sformatf("step_%0d_read_%0d_reg", step, j));
          name = named ? fence_register_name(int'(step_arg(step, $sformatf("read_%0d_reg", j))))
                       : "FENCE_STATUS";
          if (named) begin
            u_host.read(reg_address(name), data, response, when, at);
            if (hist_ar_cycle != at) begin
              fail($sformatf("step %0d: %s read %0d address handshake at cycle %0d, planned %0d",
                             step, name, j, hist_ar_cycle, at));
            end
          end else begin
            u_host.read(reg_address(name), data, response, when, at - fence_read_latency);
            if (when != at) begin
              fail($sformatf("step %0d: %s read %0d RVALID at cycle %0d, planned %0d", step, name,
                             j, when, at));
            end
          end
          if (response !== RESP_OKAY || (data & mask) !== (value & mask)) begin
            fail($sformatf(
                 "step %0d: %s read at cycle %0d is 0x%08h, expected 0x%08h (mask 0x%08h)",
                 step, name, when, data, value, mask));
          end else begin
            $display("tb: step %0d: %s at cycle %0d is 0x%08h", step, name, when, data);
          end
        end
      end
      if (reset_at >= 0) begin
        while (cycle < planned + reset_at) @(posedge clk);
        $display("tb: step %0d: reset during the segment at cycle %0d", step, cycle);
        reset_with_transfers(int'(step_arg(step, "reset_segment")));
      end
    join
    fence_drain(step_arg(step, "wait") != 0);

    // The first refused request or granted automatic fence raises o_irq 3 cycles after its check
    if (reset_at < 0) begin
      logic [31:0] fenced;
      reg_read("FENCE_CTRL", fenced);
      if (field_get(fenced, "FENCE_CTRL.FENCE") != 32'(step_arg(step, "fenced_after"))) begin
        fail($sformatf("step %0d: FENCED is %0d after segment %0d, the model gives %0d", step,
                       field_get(fenced, "FENCE_CTRL.FENCE"), segment, step_arg(
                       step, "fenced_after")));
      end
      if (irq_at >= 0 && irq_rise != planned + irq_at) begin
        fail($sformatf("step %0d: o_irq rose at cycle %0d, expected %0d", step, irq_rise,
                       planned + irq_at));
      end
      if (irq_at < 0 && irq_rise >= 0) begin
        fail($sformatf("step %0d: o_irq rose at cycle %0d with no fence cause expected", step,
                       irq_rise));
      end
    end
    enable_irq(load_causes());
  endtask

  // One FENCE_CTRL write between segments and the FENCE_CTRL it leaves
  task automatic fence_request(input int step);
    logic [31:0] value;
    logic [31:0] data;
    int result;
    value  = 32'(step_arg(step, "value"));
    result = int'(step_arg(step, "result"));
    reg_write("FENCE_CTRL", value);
    wait_cycles(FENCE_SETTLE_CYCLES);
    reg_expect("FENCE_CTRL", 32'(step_arg(step, "after")));
    reg_read("FENCE_STATUS", data);
    if (result == FENCE_RESULT_REFUSED && field_get(data, "FENCE_STATUS.REFUSED") != 1) begin
      fail($sformatf("step %0d: FENCE_CTRL 0x%03h not refused, FENCE_STATUS 0x%08h", step, value,
                     data));
    end
    $display("tb: step %0d: FENCE_CTRL 0x%03h %s, FENCE_STATUS 0x%08h", step, value,
             (result == FENCE_RESULT_REFUSED) ? "refused" : (result == FENCE_RESULT_GRANTED)
             ? "granted" : (result == FENCE_RESULT_NONE) ? "requests nothing" : "of unknown outcome",
             data);
  endtask

  // Word planted in one engine's copy of a bank while the load writes it
  task automatic fence_plant_fault(input int step);
    int engines;
    int bank;
    int lane;
    int address;
    int count;
    engines = int'(step_arg(step, "fault"));
    bank = int'(step_arg(step, "bank"));
    lane = int'(step_arg(step, "fault_lane"));
    address = int'(step_arg(step, "fault_address"));
    count = int'(step_arg(step, "fault_count"));
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!engines[e]) continue;
      for (int k = 0; k < count; k++) begin
        backdoor_flip_bank(e, bank, lane, 0, address, int'(step_arg(step, $sformatf(
                           "fault_bit_%0d", k))));
      end
      $display("tb: step %0d: readback fault planted in engine %0d bank %0d at cycle %0d", step, e,
               bank, cycle);
    end
  endtask

  // A load, a readback fault in one engine's copy when the script plants one, and its result
  task automatic fence_load(input int step);
    int image;
    bit background;
    int code;
    int bank;
    int beats_before;
    longint started;
    longint ended;
    longint waited;
    logic [31:0] data;
    logic [31:0] fenced;
    image = int'(step_arg(step, "image"));
    background = step_arg(step, "background") != 0;
    code = int'(step_arg(step, "code"));
    bank = int'(step_arg(step, "bank"));
    reg_read("FENCE_CTRL", fenced);
    beats_before = u_dram.beats_returned;
    if (background) begin
      background_load_start(image, started);
    end else begin
      load_start(image, started);
    end
    if (step_arg(step, "fault") != 0 || step_arg(step, "during") >= 0) begin
      wait_nodes_written(beats_before);
      fence_plant_fault(step);
    end

    // A fence or unfence while the load runs, well before its readback ends
    if (step_arg(step, "during") >= 0) begin
      reg_write("FENCE_CTRL", 32'(step_arg(step, "during")));
      $display("tb: step %0d: FENCE_CTRL 0x%03h written during the load at cycle %0d", step,
               step_arg(step, "during"), last_bvalid);
    end
    waited = 0;
    while (irq !== 1'b1 && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    ended = cycle;
    if (waited >= LOAD_TIMEOUT) begin
      fail($sformatf("step %0d: load of image %0d did not end within %0d cycles", step, image,
                     LOAD_TIMEOUT));
      return;
    end
    if (code == 0 && !background) u_sb.note_load_end(ended);
    if (!u_dram.idle() || dram_arvalid) begin
      fail($sformatf("step %0d: load ended with DRAM reads outstanding", step));
    end
    reg_read("IRQ_STATUS", data);
    if ((data & load_causes()) != ((code == 0) ? field("IRQ.LOAD_DONE") : field("IRQ.LOAD_ERR")))
    begin
      fail($sformatf("step %0d: load ended with IRQ_STATUS 0x%08h, expected code %0d", step, data,
                     code));
    end
    reg_write("IRQ_STATUS", load_causes());
    reg_read("LOAD_STATUS", data);
    if (field_get(
        data, "LOAD_STATUS.ERR_CODE"
      ) != 32'(code) || field_get(
        data, "LOAD_STATUS.DONE"
      ) != 32'(code == 0) || field_get(
        data, "LOAD_STATUS.ERROR"
      ) != 32'(code != 0) || field_get(
        data, "LOAD_STATUS.BANK"
      ) != 32'(bank) || field_get(
        data, "LOAD_STATUS.RB_FAIL"
      ) != 32'(step_arg(
        step, "rb_fail"
      ))) begin
      fail($sformatf(
           "step %0d: LOAD_STATUS 0x%08h, expected code %0d bank %0d RB_FAIL %0d", step, data, code,
           bank, step_arg(step, "rb_fail")));
    end
    if (code == 0) reg_expect("LOAD_CRC", 32'(mf($sformatf("image_%0d_crc", image))));

    // The load time target holds in every fence state
    reg_read("LOAD_CYCLES", data);
    if (data > LOAD_TIME_LIMIT || ended - 2 - started > LOAD_TIME_LIMIT) begin
      fail($sformatf("step %0d: load took %0d cycles (LOAD_CYCLES %0d), more than %0d", step,
                     ended - 2 - started, data, LOAD_TIME_LIMIT));
    end
    if (ended - started > fence_longest_load) fence_longest_load = ended - started;
    fence_loads++;
    $display(
        "tb: step %0d: %s load of image %0d into bank %0d with FENCE_CTRL 0x%03h ended with code %0d, LOAD_STATUS 0x%08h, %0d cycles to o_irq at %0d lanes, DRAM latency %0d",
        step, background ? "background" : "direct", image, bank, fenced, code, data,
        ended - started, NUM_LANES, u_dram.latency);
  endtask

  // Fence, copy, cause, status and swap registers against the model, then clear the flags
  task automatic fence_check(input int step);
    logic [31:0] data;
    logic [31:0] causes;
    reg_expect("FENCE_CTRL", 32'(step_arg(step, "fence_ctrl")));
    reg_expect("FENCE_STATUS", 32'(step_arg(step, "fence_status")));
    reg_expect("COPY_STATUS", 32'(step_arg(step, "copy_status")));
    reg_expect("STATUS", 32'(step_arg(step, "status")));
    reg_expect("SCRUB_STATUS", 32'(step_arg(step, "bank_ue")));
    reg_read("IRQ_STATUS", causes);
    if ((causes & fence_causes()) !== 32'(step_arg(step, "causes"))) begin
      fail($sformatf("step %0d: IRQ_STATUS 0x%08h, expected fence causes 0x%08h", step, causes,
                     step_arg(step, "causes")));
    end
    reg_read("SWAP_STATUS", data);
    if (field_get(data, "SWAP_STATUS.ARMED") != 32'(step_arg(step, "armed"))) begin
      fail($sformatf("step %0d: SWAP_STATUS 0x%08h, expected ARMED %0d", step, data, step_arg(
                     step, "armed")));
    end
    reg_write("FENCE_STATUS", field("FENCE_STATUS.REFUSED") | field("FENCE_STATUS.AUTO_FENCED"));
    reg_write("IRQ_STATUS", fence_causes() | swap_causes());
    reg_write("SWAP_STATUS", field("SWAP_STATUS.DONE") | field("SWAP_STATUS.REFUSED"));
    reg_expect("FENCE_STATUS", 0, -1, -1,
               field("FENCE_STATUS.REFUSED") | field("FENCE_STATUS.AUTO_FENCED"));
    reg_expect("IRQ_STATUS", 0, -1, -1, fence_causes());
    $display("tb: step %0d: FENCE_CTRL 0x%03h FENCE_STATUS 0x%04h COPY_STATUS 0x%03h causes 0x%03h",
             step, step_arg(step, "fence_ctrl"), step_arg(step, "fence_status"), step_arg(
             step, "copy_status"), causes & fence_causes());
  endtask

  task automatic fence_mark(input int step, input bit by_injection);
    int engine;
    int bank;
    int lane;
    int memory;
    int address;
    int first;
    int second;
    engine = int'(step_arg(step, "engine"));
    bank = int'(step_arg(step, "bank"));
    lane = int'(step_arg(step, "lane"));
    memory = int'(step_arg(step, "memory"));
    address = int'(step_arg(step, "address"));
    first = int'(step_arg(step, "first"));
    second = int'(step_arg(step, "second"));
    if (by_injection) begin
      inject($sformatf("step %0d", step), engine, bank, lane, memory, address, first, second,
             int'(step_arg(step, "state")));
    end else begin
      backdoor_flip_bank(engine, bank, lane, memory, address, first);
      if (second >= 0) backdoor_flip_bank(engine, bank, lane, memory, address, second);
      $display("tb: step %0d: bits %0d and %0d flipped at %s", step, first, second, where_text(
               where_value(engine, bank, lane, memory, address)));
    end
  endtask

  task automatic fence_arm(input int step);
    longint seq;
    longint bvalid_cycle;
    logic [31:0] data;
    bit armed;
    seq = step_arg(step, "seq");
    armed = step_arg(step, "result") != 0;
    reg_write("SWAP_SEQ", 32'(seq));
    reg_write("SWAP_CTRL", field("SWAP_CTRL.ARM"));
    bvalid_cycle = last_bvalid;
    while (cycle < bvalid_cycle + SWAP_SETTLE_CYCLES) @(posedge clk);
    reg_read("SWAP_STATUS", data);
    if (field_get(data, "SWAP_STATUS.ARMED") != 32'(armed)
        || field_get(data, "SWAP_STATUS.REFUSED") != 32'(!armed)) begin
      fail($sformatf("step %0d: arm for seq %0d left SWAP_STATUS 0x%08h, expected %s", step, seq,
                     data, armed ? "armed" : "refused"));
    end
    if (!armed) begin
      reg_write("SWAP_STATUS", field("SWAP_STATUS.REFUSED"));
      reg_write("IRQ_STATUS", swap_causes());
    end
    $display("tb: step %0d: arm for seq %0d %s", step, seq, armed ? "taken" : "refused");
  endtask

  // Scrub every valid copy at least twice over, then stop the scrub
  task automatic fence_scrub(input int step);
    int copies;
    int start[NUM_ENGINES][NUM_BANKS];
    int now;
    longint waited;
    bit done;
    logic [31:0] data;
    copies = int'(step_arg(step, "copies"));
    scrub_quiet = 0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      reg_read("SCRUB_SWEEPS", data, e);
      start[e][0] = int'(data[15:0]);
      start[e][1] = int'(data[31:16]);
    end
    reg_write("SCRUB_CTRL", field("SCRUB_CTRL.ENABLE"));
    waited = 0;
    do begin
      wait_cycles(FENCE_SCRUB_POLL);
      waited += FENCE_SCRUB_POLL;
      done = 1;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        reg_read("SCRUB_SWEEPS", data, e);
        for (int b = 0; b < NUM_BANKS; b++) begin
          now = (b != 0) ? int'(data[31:16]) : int'(data[15:0]);
          if (copies[2*e+b] && ((now - start[e][b]) & 'hFFFF) < FENCE_SCRUB_SWEEPS) done = 0;
        end
      end
    end while (!done && waited < FENCE_SCRUB_TIMEOUT);
    reg_write("SCRUB_CTRL", 0);
    wait_cycles(64);
    if (!done) fail($sformatf("step %0d: the scrub did not sweep copies 0x%0h twice", step, copies));
    $display("tb: step %0d: copies 0x%0h scrubbed in %0d cycles", step, copies, waited);
  endtask

  // A load that ends before its readback, and the LOAD_STATUS it leaves: RB_FAIL reads 0
  task automatic fence_early_end(input int step);
    int image;
    bit background;
    int offset;
    int code;
    int bank;
    longint started;
    longint waited;
    logic [31:0] data;
    logic [31:0] status_before;
    image = int'(step_arg(step, "image"));
    background = step_arg(step, "background") != 0;
    offset = int'(step_arg(step, "offset"));
    code = int'(step_arg(step, "code"));
    bank = int'(step_arg(step, "bank"));
    reg_read("STATUS", status_before);

    // Start the load, with the address moved off its 256-byte alignment when offset is set
    if (background) begin
      shadow_start(image, started, offset);
    end else begin
      load_start(image, started, -1, offset, offset == 0);
    end

    // Wait for LOAD_ERR
    waited = 0;
    while (irq !== 1'b1 && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= LOAD_TIMEOUT) begin
      fail($sformatf("step %0d: load of image %0d did not end within %0d cycles", step, image,
                     LOAD_TIMEOUT));
      return;
    end
    if (!u_dram.idle() || dram_arvalid) begin
      fail($sformatf("step %0d: load ended with DRAM reads outstanding", step));
    end
    reg_read("IRQ_STATUS", data);
    if ((data & load_causes()) != field("IRQ.LOAD_ERR")) begin
      fail($sformatf("step %0d: load ended with IRQ_STATUS 0x%08h, expected LOAD_ERR alone", step,
                     data));
    end
    reg_write("IRQ_STATUS", load_causes());

    // Check the code, the bank and RB_FAIL
    reg_read("LOAD_STATUS", data);
    if (field_get(data, "LOAD_STATUS.ERR_CODE") != 32'(code)
        || field_get(data, "LOAD_STATUS.DONE") != 0 || field_get(data, "LOAD_STATUS.ERROR") != 1
        || field_get(data, "LOAD_STATUS.BANK") != 32'(bank)
        || field_get(data, "LOAD_STATUS.RB_FAIL") != 0) begin
      fail($sformatf(
           "step %0d: %s load of image %0d offset %0d left LOAD_STATUS 0x%08h, expected code %0d bank %0d RB_FAIL 0",
           step, background ? "background" : "direct", image, offset, data, code, bank));
    end

    // Check a misaligned start leaves every bank as it was
    if (offset != 0) begin
      reg_expect("LOAD_CYCLES", 1);
      reg_expect("LOAD_CRC", 0);
      reg_expect("STATUS", status_before);
    end
    $display("tb: step %0d: %s load of image %0d at offset %0d ended with code %0d, LOAD_STATUS 0x%08h",
             step, background ? "background" : "direct", image, offset, code, data);
  endtask

  // Sweep positions and counts of every copy
  task automatic fence_scrub_snapshot(output logic [31:0] position[NUM_ENGINES],
                                      output logic [31:0] sweeps[NUM_ENGINES]);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      reg_read("SCRUB_POSITION", position[e], e);
      reg_read("SCRUB_SWEEPS", sweeps[e], e);
    end
  endtask

  // A scrub run, with the copies the script names frozen, and its counters, log and cause
  task automatic fence_scrub_watch(input int step);
    int frozen;
    bit quiet;
    bit log_ue;
    longint found_ce;
    longint found_ue;
    logic [31:0] position_before[NUM_ENGINES];
    logic [31:0] sweeps_before[NUM_ENGINES];
    logic [31:0] position_after[NUM_ENGINES];
    logic [31:0] sweeps_after[NUM_ENGINES];
    logic [31:0] log_status;
    logic [31:0] causes;
    frozen = int'(step_arg(step, "frozen"));
    quiet = step_arg(step, "quiet") != 0;
    log_ue = step_arg(step, "log_ue") != 0;

    // Clear the scrub counters, the scrub log and the ECC causes
    reg_write("COUNT_CLEAR", (32'h1 << COUNTER_SCRUB_CE) | (32'h1 << COUNTER_SCRUB_UE));
    reg_write("SCRUB_LOG_STATUS", field("SCRUB_LOG_STATUS.VALID"));
    reg_write("IRQ_STATUS", field("IRQ.ECC_UE") | field("IRQ.ECC_CE"));
    fence_scrub_snapshot(position_before, sweeps_before);
    fence_scrub(step);
    fence_scrub_snapshot(position_after, sweeps_after);

    // Frozen copies keep their position and sweep count
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [15:0] moved_position;
        logic [15:0] moved_sweeps;
        if (!frozen[2*e+b]) continue;
        moved_position = 16'(position_after[e] >> (16 * b)) ^ 16'(position_before[e] >> (16 * b));
        moved_sweeps = 16'(sweeps_after[e] >> (16 * b)) ^ 16'(sweeps_before[e] >> (16 * b));
        if (moved_position != 0 || moved_sweeps != 0) begin
          fail($sformatf(
               "step %0d: engine %0d bank %0d has no valid copy but its scrub moved: position 0x%03h to 0x%03h, sweeps %0d to %0d",
               step, e, b, 16'(position_before[e] >> (16 * b)) & 16'h7FF,
               16'(position_after[e] >> (16 * b)) & 16'h7FF, 16'(sweeps_before[e] >> (16 * b)),
               16'(sweeps_after[e] >> (16 * b))));
        end
      end
    end

    // Findings of the run
    counter_read(COUNTER_SCRUB_CE, found_ce);
    counter_read(COUNTER_SCRUB_UE, found_ue);
    reg_read("SCRUB_LOG_STATUS", log_status);
    reg_read("IRQ_STATUS", causes);
    if (quiet) begin
      if (found_ce != 0 || found_ue != 0 || log_status != 0 || (causes & field("IRQ.ECC_UE")) != 0)
      begin
        fail($sformatf(
             "step %0d: scrub of the valid copies found SCRUB_CE %0d SCRUB_UE %0d, SCRUB_LOG_STATUS 0x%08h, IRQ_STATUS 0x%08h; expected none",
             step, found_ce, found_ue, log_status, causes));
      end
    end
    if (log_ue) begin
      if (found_ue == 0 || field_get(log_status, "SCRUB_LOG_STATUS.VALID") != 1
          || field_get(log_status, "SCRUB_LOG_STATUS.UE") != 1
          || (causes & field("IRQ.ECC_UE")) == 0) begin
        fail($sformatf(
             "step %0d: scrub UE expected: SCRUB_UE %0d, SCRUB_LOG_STATUS 0x%08h, IRQ_STATUS 0x%08h",
             step, found_ue, log_status, causes));
      end
    end
    reg_write("SCRUB_LOG_STATUS", field("SCRUB_LOG_STATUS.VALID"));
    reg_write("IRQ_STATUS", field("IRQ.ECC_UE") | field("IRQ.ECC_CE"));
    $display("tb: step %0d: frozen copies 0x%0h, SCRUB_CE %0d SCRUB_UE %0d, scrub log 0x%08h",
             step, frozen, found_ce, found_ue, log_status);
  endtask

  function automatic string fence_register_name(input int code);
    case (code)
      FENCE_REG_FENCE_STATUS: return "FENCE_STATUS";
      FENCE_REG_FENCE_CTRL: return "FENCE_CTRL";
      FENCE_REG_IRQ_STATUS: return "IRQ_STATUS";
      FENCE_REG_HIST_CTRL: return "HIST_CTRL";
      FENCE_REG_HIST_STATUS: return "HIST_STATUS";
      FENCE_REG_HIST_EVENTS: return "HIST_EVENTS";
      default: $fatal(1, "tb: unknown register code %0d", code);
    endcase
    return "";
  endfunction

  // One write with byte strobes and its BVALID planned in cycle n, and reads whose address
  // handshake is planned at offsets from n. Each read returns the value of the cycle after
  // its handshake, as the interface specification gives.
  task automatic fence_strobe(input int step);
    string name;
    logic [31:0] value;
    logic [3:0] strobe;
    int reads;
    longint planned;
    longint bvalid_cycle;
    logic [1:0] write_response;
    name = fence_register_name(int'(step_arg(step, "register")));
    value = 32'(step_arg(step, "value"));
    strobe = 4'(step_arg(step, "strobe"));
    reads = int'(step_arg(step, "reads"));
    enable_irq(load_causes());
    planned = cycle + FENCE_PLAN_AHEAD + fence_write_latency + fence_read_latency;
    fork
      begin
        u_host.write(reg_address(name), value, strobe, write_response, bvalid_cycle,
                     planned - fence_write_latency);
        if (bvalid_cycle != planned || write_response !== RESP_OKAY) begin
          fail($sformatf("step %0d: %s write BVALID at cycle %0d response %0d, planned %0d", step,
                         name, bvalid_cycle, write_response, planned));
        end
      end
      begin
        for (int j = 0; j < reads; j++) begin
          string read_name;
          longint at;
          longint when;
          logic [31:0] data;
          logic [31:0] mask;
          logic [31:0] expect_value;
          logic [1:0] response;
          read_name = fence_register_name(int'(step_arg(step, $sformatf("read_%0d_reg", j))));
          at = planned + step_arg(step, $sformatf("read_%0d_at", j));
          mask = 32'(step_arg(step, $sformatf("read_%0d_mask", j)));
          expect_value = 32'(step_arg(step, $sformatf("read_%0d_value", j)));
          u_host.read(reg_address(read_name), data, response, when, at);
          if (hist_ar_cycle != at) begin
            fail($sformatf("step %0d: %s read address handshake at cycle %0d, planned %0d", step,
                           read_name, hist_ar_cycle, at));
          end
          if (response !== RESP_OKAY || (data & mask) !== (expect_value & mask)) begin
            fail($sformatf(
                 "step %0d: %s 0x%08h written with WSTRB 0b%04b, BVALID in cycle n = %0d: %s read with address handshake in n + %0d is 0x%08h, expected 0x%08h (mask 0x%08h)",
                 step, name, value, strobe, planned, read_name, at - planned, data, expect_value,
                 mask));
          end else begin
            $display("tb: step %0d: %s 0x%08h WSTRB 0b%04b, %s at n + %0d is 0x%08h", step, name,
                     value, strobe, read_name, at - planned, data);
          end
        end
      end
    join
    while (cycle < planned + step_arg(step, "settle")) @(posedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Script

  task automatic test_fence_script();
    int steps;
    bringup();
    compare_generator_totals = 0;
    measure_write_latency(fence_write_latency);
    measure_read_latency(fence_read_latency);
    steps = int'(mf("steps"));
    for (int step = 0; step < steps; step++) begin
      case (int'(step_arg(step, "kind")))
        FENCE_STEP_PLAY: fence_play(step);
        FENCE_STEP_FENCE: fence_request(step);
        FENCE_STEP_LOAD: fence_load(step);
        FENCE_STEP_CHECK: fence_check(step);
        FENCE_STEP_MARK: fence_mark(step, 0);
        FENCE_STEP_INJECT: fence_mark(step, 1);
        FENCE_STEP_ARM: fence_arm(step);
        FENCE_STEP_SCRUB: fence_scrub(step);
        FENCE_STEP_CONFIG:
        program_bank_config(int'(step_arg(step, "config")), int'(step_arg(step, "bank")));
        FENCE_STEP_EARLY_END: fence_early_end(step);
        FENCE_STEP_SCRUB_WATCH: fence_scrub_watch(step);
        FENCE_STEP_STROBE: fence_strobe(step);
        default: $fatal(1, "tb: step %0d has the unknown kind %0d", step, step_arg(step, "kind"));
      endcase
    end
    fence_final_counts();
    final_checks();
  endtask

  // Event counters since the last reset against the model's totals
  task automatic fence_final_counts();
    longint value;
    string names[4] = '{"accepted", "overrun", "rejected", "framing"};
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      counter_read(i, value);
      if (value != mf({"fence_total_", names[i]})) begin
        fail($sformatf("%s counter %0d, the model gives %0d", names[i], value, mf(
                       {"fence_total_", names[i]})));
      end
    end
    $display("tb: model totals accepted %0d overrun %0d rejected %0d framing %0d, %0d loads, longest %0d cycles",
             mf("fence_total_accepted"), mf("fence_total_overrun"), mf("fence_total_rejected"), mf(
             "fence_total_framing"), fence_loads, fence_longest_load);
  endtask

  task automatic run_fence_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "fence_full_rate", "fence_offsets", "fence_load", "fence_limits", "fence_same_cycle",
          "fence_rb_fail", "fence_scrub_copy", "reg_strobes":
      test_fence_script();
      default: found = 1'b0;
    endcase
  endtask
