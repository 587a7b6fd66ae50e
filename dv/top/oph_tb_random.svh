  // Random fencing and histogram tests

  // Script steps of gen_random.py beyond those of gen_fence.py
  localparam int MIX_STEP_PLAY = 20;
  localparam int MIX_STEP_HIST_WRITE = 21;
  localparam int MIX_STEP_HIST_CHECK = 22;

  localparam int MIX_HOLD_CYCLES = 8;
  localparam int MIX_IRQ_UNCHECKED = -2;

  int mix_loads = 0;
  longint mix_longest_load = 0;
  longint mix_clear_until = -1;

  // A background load started in a segment: its end, its result and the load time target
  task automatic mix_load_end(input int step, input longint started);
    int image;
    int bank;
    longint waited;
    longint ended;
    logic [31:0] data;
    logic [31:0] load_cycles;
    image = int'(step_arg(step, "load_image"));
    bank = int'(step_arg(step, "load_bank"));
    if (started < 0) begin
      fail($sformatf("step %0d: the background load was not started", step));
      return;
    end
    waited = 0;
    while (irq !== 1'b1 && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= LOAD_TIMEOUT) begin
      fail($sformatf("step %0d: background load of image %0d did not end", step, image));
      return;
    end

    // o_irq rises in cycle E + 2 with the cause enabled
    wait_cycles(1);
    ended = irq_rise - 2;
    if (!u_dram.idle() || dram_arvalid) begin
      fail($sformatf("step %0d: background load ended with DRAM reads outstanding", step));
    end
    reg_read("IRQ_STATUS", data);
    if ((data & load_causes()) != field("IRQ.LOAD_DONE")) begin
      fail($sformatf("step %0d: background load ended with IRQ_STATUS 0x%08h", step, data));
    end
    reg_write("IRQ_STATUS", load_causes());
    reg_read("LOAD_STATUS", data);
    if (field_get(
        data, "LOAD_STATUS.ERR_CODE"
      ) != 0 || field_get(
        data, "LOAD_STATUS.DONE"
      ) != 1 || field_get(
        data, "LOAD_STATUS.BANK"
      ) != 32'(bank) || field_get(
        data, "LOAD_STATUS.RB_FAIL"
      ) != 0) begin
      fail($sformatf("step %0d: LOAD_STATUS 0x%08h after a background load of bank %0d", step,
                     data, bank));
    end
    reg_expect("LOAD_CRC", 32'(mf($sformatf("image_%0d_crc", image))));
    reg_read("LOAD_CYCLES", load_cycles);
    if (ended - started > LOAD_TIME_LIMIT || load_cycles > LOAD_TIME_LIMIT) begin
      fail($sformatf(
           "step %0d: background load under traffic ended %0d cycles after its start (LOAD_CYCLES %0d), more than %0d",
           step, ended - started, load_cycles, LOAD_TIME_LIMIT));
    end
    if (ended - started > mix_longest_load) mix_longest_load = ended - started;
    mix_loads++;
    $display(
        "tb: step %0d: background load of image %0d into bank %0d under traffic, start %0d, end %0d, %0d cycles, LOAD_CYCLES %0d, %0d lanes",
        step, image, bank, started, ended, ended - started, load_cycles, NUM_LANES);
  endtask

  // One segment from a planned first beat with register writes of any kind at planned cycles,
  // FENCE_STATUS reads, and a background load when the script starts one
  task automatic mix_play(input int step);
    int segment;
    int writes;
    int reads;
    int load_image;
    longint irq_at;
    longint planned;
    longint load_started;
    logic [31:0] fenced;
    segment = int'(step_arg(step, "segment"));
    writes = int'(step_arg(step, "writes"));
    reads = int'(step_arg(step, "reads"));
    irq_at = step_arg(step, "irq_at");
    load_image = int'(step_arg(step, "load_image"));

    // A histogram clear of the last segment sweeps on for up to 264 cycles
    while (cycle < mix_clear_until) @(posedge clk);
    if (load_image >= 0) begin
      load_address(load_image);
      enable_irq(load_causes());
    end else begin
      enable_irq(fence_causes());
    end
    wait_cycles(2);
    if (irq !== 1'b0) fail($sformatf("step %0d: o_irq high before segment %0d", step, segment));
    irq_rise = -1;
    load_started = -1;
    planned = cycle + FENCE_PLAN_AHEAD + fence_write_latency + fence_read_latency;
    $display("tb: step %0d: segment %0d, %0d events from cycle %0d, %0d writes, %0d reads%s", step,
             segment, segment_events(segment), planned, writes, reads,
             (load_image >= 0) ? ", background load" : "");
    fork
      u_stream.play_segment(segment, planned);
      begin
        for (int j = 0; j < writes; j++) begin
          longint at;
          longint bvalid_cycle;
          logic [CSR_ADDR_W-1:0] address;
          logic [31:0] value;
          logic [1:0] response;
          bit held;
          at = planned + step_arg(step, $sformatf("write_%0d_at", j));
          address = CSR_ADDR_W'(step_arg(step, $sformatf("write_%0d_address", j)));
          value = 32'(step_arg(step, $sformatf("write_%0d_value", j)));
          held = step_arg(step, $sformatf("write_%0d_held", j)) != 0;
          u_host.write(address, value, 4'hF, response, bvalid_cycle, at - fence_write_latency);
          last_bvalid = bvalid_cycle;
          if (response !== RESP_OKAY) begin
            fail($sformatf("step %0d: write %0d to 0x%03h answered %0d", step, j, address,
                           response));
          end
          if (bvalid_cycle < at || bvalid_cycle > at + (held ? MIX_HOLD_CYCLES : 0)) begin
            fail($sformatf("step %0d: write %0d of 0x%08h to 0x%03h BVALID at cycle %0d, planned %0d%s",
                           step, j, value, address, bvalid_cycle, at,
                           held ? ", at most 8 cycles later" : ""));
          end
          if (address == reg_address("LOAD_CTRL")) load_started = bvalid_cycle;
          if (address == reg_address("HIST_CTRL") && (value & HIST_CLEAR) != 0) begin
            mix_clear_until = bvalid_cycle + HIST_SWEEP_CYCLES + MIX_HOLD_CYCLES;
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
          at = planned + step_arg(step, $sformatf("read_%0d_at", j));
          mask = 32'(step_arg(step, $sformatf("read_%0d_mask", j)));
          value = 32'(step_arg(step, $sformatf("read_%0d_value", j)));
          u_host.read(reg_address("FENCE_STATUS"), data, response, when, at - fence_read_latency);
          if (when != at) begin
            fail($sformatf("step %0d: FENCE_STATUS read %0d RVALID at cycle %0d, planned %0d", step,
                           j, when, at));
          end
          if (response !== RESP_OKAY || (data & mask) !== (value & mask)) begin
            fail($sformatf(
                 "step %0d: FENCE_STATUS read at cycle %0d is 0x%08h, expected 0x%08h (mask 0x%08h)",
                 step, when, data, value, mask));
          end
        end
      end
    join
    fence_drain(1);

    reg_read("FENCE_CTRL", fenced);
    if (field_get(fenced, "FENCE_CTRL.FENCE") != 32'(step_arg(step, "fenced_after"))) begin
      fail($sformatf("step %0d: FENCED is %0d after segment %0d, the model gives %0d", step,
                     field_get(fenced, "FENCE_CTRL.FENCE"), segment, step_arg(
                     step, "fenced_after")));
    end
    if (load_image >= 0) begin
      if (irq_at != MIX_IRQ_UNCHECKED) fail($sformatf("step %0d: script gives an o_irq check", step));
      mix_load_end(step, load_started);
    end else begin
      // The first refused request or granted automatic fence raises o_irq 3 cycles after its check
      if (irq_at >= 0 && irq_rise != planned + irq_at) begin
        fail($sformatf("step %0d: o_irq rose at cycle %0d, expected %0d", step, irq_rise,
                       planned + irq_at));
      end
      if (irq_at == -1 && irq_rise >= 0) begin
        fail($sformatf("step %0d: o_irq rose at cycle %0d with no fence cause expected", step,
                       irq_rise));
      end
    end
    enable_irq(load_causes());
  endtask

  // A histogram register write between segments; a clear is waited for
  task automatic mix_hist_write(input int step);
    logic [CSR_ADDR_W-1:0] address;
    logic [31:0] value;
    logic [1:0] response;
    address = CSR_ADDR_W'(step_arg(step, "address"));
    value = 32'(step_arg(step, "data"));
    u_host.write(address, value, 4'hF, response, last_bvalid);
    if (response !== RESP_OKAY) begin
      fail($sformatf("step %0d: write of 0x%08h to 0x%03h answered %0d", step, value, address,
                     response));
    end
    if (step_arg(step, "clear") != 0) hist_clear_wait($sformatf("step %0d", step), last_bvalid);
    $display("tb: step %0d: 0x%08h written to 0x%03h", step, value, address);
  endtask

  // Every bin, HIST_EVENTS and HIST_STATUS against the model
  task automatic mix_hist_check(input int step);
    reg_expect("HIST_CTRL", 32'(step_arg(step, "ctrl")));
    hist_compare($sformatf("step %0d", step), $sformatf("mix_%0d", step_arg(step, "check")));
  endtask

  // -------------------------------------------------------------------------
  // Script

  task automatic test_mix_script();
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
        MIX_STEP_PLAY: mix_play(step);
        MIX_STEP_HIST_WRITE: mix_hist_write(step);
        MIX_STEP_HIST_CHECK: mix_hist_check(step);
        default: $fatal(1, "tb: step %0d has the unknown kind %0d", step, step_arg(step, "kind"));
      endcase
    end
    fence_final_counts();
    $display("tb: %0d background loads under traffic, longest %0d cycles, limit %0d", mix_loads,
             mix_longest_load, LOAD_TIME_LIMIT);
    if (manifest.exists("mix_bg_loads") && mix_loads != int'(mf("mix_bg_loads"))) begin
      fail($sformatf("%0d background loads under traffic ended, the script has %0d", mix_loads,
                     mf("mix_bg_loads")));
    end
    final_checks();
  endtask

  task automatic run_random_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "fence_random", "fence_load_32": test_mix_script();
      default: found = 1'b0;
    endcase
  endtask
