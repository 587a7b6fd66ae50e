  // Random power-up state

  localparam int START_RESET_CYCLES = 8;
  // The histogram sweep after reset takes 256 cycles, so the idle window runs well past it
  localparam int START_IDLE_CYCLES = 600;

  // Check that no output valid or o_irq rises while every input is idle
  task automatic start_idle_window(input int cycles);
    int raised;
    longint first_raised;
    raised = 0;
    first_raised = -1;
    repeat (cycles) begin
      @(posedge clk);
      if (trig_valid !== 1'b0 || rec_tvalid !== 1'b0 || dram_arvalid !== 1'b0
          || csr_bvalid !== 1'b0 || csr_rvalid !== 1'b0 || irq !== 1'b0) begin
        if (raised == 0) first_raised = cycle;
        raised++;
      end
    end
    if (raised != 0) begin
      fail($sformatf("random start: a valid or o_irq high in %0d of %0d idle cycles, first %0d",
                     raised, cycles, first_raised));
    end
    if (u_trig.triggers != 0 || u_sb.records != 0 || u_dram.bursts != 0) begin
      fail($sformatf("random start: %0d triggers, %0d records and %0d DRAM bursts with idle inputs",
                     u_trig.triggers, u_sb.records, u_dram.bursts));
    end
    $display("tb: random start: %0d idle cycles to cycle %0d, %0d with an output raised", cycles,
             cycle, raised);
  endtask

  // Reset from a random start, idle, registers, then the smoke traffic against the model
  task automatic test_reset_random_start(input int reset_cycles);
    logic [31:0] data;
    longint first;
    longint ar_cycle;
    longint rvalid_cycle;

    // Hold reset from power-up, then leave every input idle past the histogram sweep
    $display("tb: random start: reset for %0d cycles from power-up", reset_cycles);
    apply_reset(reset_cycles);
    start_idle_window(START_IDLE_CYCLES);

    // Read every register with the load causes enabled, which keeps o_irq low
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    csr_sweep("after a random start");
    if (irq !== 1'b0) fail("random start: o_irq high with no load run");

    // Read HIST_STATUS in the first cycle after a second reset
    apply_reset(reset_cycles);
    first = cycle + 1;
    hist_read_at(reg_address("HIST_STATUS"), first, data, ar_cycle, rvalid_cycle);
    if (ar_cycle != first) begin
      fail($sformatf("random start: read address taken at %0d, not %0d", ar_cycle, first));
    end
    if (data !== HIST_CLEARING) begin
      fail($sformatf("random start: HIST_STATUS 0x%08h in the first cycle after reset", data));
    end
    $display("tb: random start: HIST_STATUS read in the first cycle after reset, cycle %0d", first);

    // Bring up as usual, then check every decision against the model
    bringup();
    smoke_traffic();
  endtask
