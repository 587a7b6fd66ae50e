  // Score histogram tests

  localparam int HIST_BINS_PER_PAGE = 64;
  localparam int HIST_PAGES = NUM_REGIONS * NUM_CLASSES;
  localparam int HIST_SWEEP_CYCLES = 256;
  localparam int HIST_MAX_HOLD = 8;
  localparam int HIST_UPDATE_SETTLE = 8;
  localparam int HIST_CLEAR_TIMEOUT = 2000;
  localparam int HIST_MAX_REPORTS = 12;
  localparam int HIST_RACE_READS = 150;
  localparam logic [CSR_ADDR_W-1:0] HIST_UNMAPPED[4] = '{12'h830, 12'h8FC, 12'h83C, 12'hA04};

  // Fields of the register map, checked against the header
  localparam logic [31:0] HIST_ENABLE = 32'h1;
  localparam logic [31:0] HIST_MODE_ALL = 32'h2;
  localparam int HIST_BANKS_LSB = 4;
  localparam logic [31:0] HIST_CLEAR = 32'h100;
  localparam logic [31:0] HIST_CLEARING = 32'h1;
  localparam logic [31:0] HIST_SATURATED = 32'h2;
  localparam int HIST_PAGE_REGION_LSB = 8;
  localparam logic [31:0] HIST_BASE_MASK = 32'h01FF_FFFF;

  // Triggers of the current window, in order, and passing triggers without a UE
  bit hist_logging = 0;
  longint hist_trig_cycle[$];
  int hist_trig_region[$];
  int hist_trig_class[$];
  longint hist_pass[NUM_REGIONS][NUM_CLASSES];
  longint hist_ar_cycle = -1;

  // Expected and read bins, HIST_EVENTS and SATURATED
  longint hist_want[NUM_REGIONS][NUM_CLASSES][HIST_BINS_PER_PAGE];
  longint hist_got[NUM_REGIONS][NUM_CLASSES][HIST_BINS_PER_PAGE];
  longint hist_want_events;
  bit hist_want_saturated;

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_trig_cycle.delete();
      hist_trig_region.delete();
      hist_trig_class.delete();
    end else begin
      if (trig_valid === 1'b1 && hist_logging) begin
        hist_trig_cycle.push_back(cycle);
        hist_trig_region.push_back(int'(trig_region));
        hist_trig_class.push_back(int'(trig_class));
        if (trig_pass === 1'b1 && trig_parity_err === 1'b0) hist_pass[trig_region][trig_class]++;
      end
      if (csr_arvalid === 1'b1 && csr_arready === 1'b1) hist_ar_cycle = cycle;
    end
  end

  task automatic hist_window_open();
    hist_trig_cycle.delete();
    hist_trig_region.delete();
    hist_trig_class.delete();
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int c = 0; c < NUM_CLASSES; c++) hist_pass[r][c] = 0;
    end
    hist_logging = 1;
  endtask

  // -------------------------------------------------------------------------
  // Registers

  function automatic logic [CSR_ADDR_W-1:0] hist_bin_address(input int index);
    return reg_address("HIST_BIN", index);
  endfunction

  function automatic logic [31:0] hist_page_value(input int region, input int class_index);
    return (32'(region) << HIST_PAGE_REGION_LSB) | 32'(class_index);
  endfunction

  task automatic hist_check_map();
    int wrong;
    wrong = 0;
    if (reg_address("HIST_CTRL") != 12'h800) wrong++;
    if (reg_address("HIST_STATUS") != 12'h804) wrong++;
    if (reg_address("HIST_EVENTS") != 12'h808) wrong++;
    if (reg_address("HIST_PAGE") != 12'h80C) wrong++;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (reg_address("HIST_BASE", r) != CSR_ADDR_W'(12'h810 + 4 * r)) wrong++;
      if (reg_address("HIST_SHIFT", r) != CSR_ADDR_W'(12'h820 + 4 * r)) wrong++;
    end
    for (int i = 0; i < HIST_BINS_PER_PAGE; i++) begin
      if (hist_bin_address(i) != CSR_ADDR_W'(12'h900 + 4 * i)) wrong++;
    end
    if (field("HIST_CTRL.ENABLE") != HIST_ENABLE) wrong++;
    if (field("HIST_CTRL.MODE") != HIST_MODE_ALL) wrong++;
    if (field("HIST_CTRL.BANKS") != 32'h3 << HIST_BANKS_LSB) wrong++;
    if (field("HIST_CTRL.CLEAR") != HIST_CLEAR) wrong++;
    if (field("HIST_STATUS.CLEARING") != HIST_CLEARING) wrong++;
    if (field("HIST_STATUS.SATURATED") != HIST_SATURATED) wrong++;
    if (field("HIST_PAGE.CLASS") != 32'h7) wrong++;
    if (field("HIST_PAGE.REGION") != 32'h300) wrong++;
    if (wrong != 0) fail($sformatf("%0d histogram offsets or fields of the header differ", wrong));
    else $display("tb: histogram registers of the header match the register map");

    // The score histograms came with version 1.4
    reg_expect("VERSION", SPEC_VERSION);
  endtask

  // HIST_CTRL of a window of the manifest
  function automatic logic [31:0] hist_ctrl(input int window, input bit enable, input bit clear);
    logic [31:0] value;
    value = (enable ? HIST_ENABLE : 0) | (clear ? HIST_CLEAR : 0);
    if (mf($sformatf("hist_%0d_mode", window)) != 0) value |= HIST_MODE_ALL;
    value |= 32'(mf($sformatf("hist_%0d_banks", window))) << HIST_BANKS_LSB;
    return value;
  endfunction

  // Read one register by address with the read launched at a cycle; returns its data
  task automatic hist_read_at(input logic [CSR_ADDR_W-1:0] address, input longint launch,
                              output logic [31:0] data, output longint ar_cycle,
                              output longint rvalid_cycle);
    logic [1:0] response;
    u_host.read(address, data, response, rvalid_cycle, launch);
    ar_cycle = hist_ar_cycle;
    if (response !== RESP_OKAY) begin
      fail($sformatf("read of 0x%03h answered %0d", address, response));
    end
  endtask

  // Poll HIST_STATUS until a clear whose BVALID was in cycle n ends, and check its length
  task automatic hist_clear_wait(input string what, input longint n);
    logic [31:0] data;
    longint ar_cycle;
    longint rvalid_cycle;
    longint waited;
    int reads;
    bit bin_checked;
    waited = 0;
    reads = 0;
    bin_checked = 0;
    do begin
      hist_read_at(reg_address("HIST_STATUS"), -1, data, ar_cycle, rvalid_cycle);
      reads++;
      if ((data & HIST_CLEARING) == 0 && rvalid_cycle <= n + HIST_SWEEP_CYCLES - 1) begin
        fail($sformatf("%s: CLEARING read 0 at cycle %0d, the sweep from %0d lasts to %0d", what,
                       rvalid_cycle, n, n + HIST_SWEEP_CYCLES - 1));
      end
      if ((data & HIST_CLEARING) != 0 && ar_cycle >= n + HIST_SWEEP_CYCLES) begin
        fail($sformatf("%s: CLEARING still 1 in cycle %0d, the sweep from %0d ended at %0d", what,
                       ar_cycle, n, n + HIST_SWEEP_CYCLES - 1));
      end
      if ((data & HIST_SATURATED) != 0) fail($sformatf("%s: SATURATED set after a clear", what));

      // A bin read while the sweep runs returns 0
      if (!bin_checked && (data & HIST_CLEARING) != 0) begin
        hist_read_at(hist_bin_address(reads % HIST_BINS_PER_PAGE), -1, data, ar_cycle,
                     rvalid_cycle);
        if (rvalid_cycle <= n + HIST_SWEEP_CYCLES - 1 && data != 0) begin
          fail($sformatf("%s: bin read during the sweep returned %0d", what, data));
        end
        bin_checked = 1;
        data = HIST_CLEARING;
      end
      if ((data & HIST_CLEARING) != 0) wait_cycles(16);
      waited = cycle - n;
    end while ((data & HIST_CLEARING) != 0 && waited < HIST_CLEAR_TIMEOUT);
    if ((data & HIST_CLEARING) != 0) fail($sformatf("%s: the clear did not end", what));
    if (reads < 2) fail($sformatf("%s: CLEARING was never seen during the sweep", what));
  endtask

  // Bases and shifts of a window, then clear and enable
  task automatic hist_program(input string what, input int window);
    longint n;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_write("HIST_BASE", 32'(mf($sformatf("hist_%0d_base_%0d", window, r))) & HIST_BASE_MASK,
                r);
      reg_write("HIST_SHIFT", 32'(mf($sformatf("hist_%0d_shift_%0d", window, r))), r);
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_expect("HIST_BASE", 32'(mf($sformatf("hist_%0d_base_%0d", window, r))), r);
      reg_expect("HIST_SHIFT", 32'(mf($sformatf("hist_%0d_shift_%0d", window, r))), r);
    end
    reg_write("HIST_CTRL", hist_ctrl(window, 1, 1));
    n = last_bvalid;
    hist_clear_wait(what, n);
    reg_expect("HIST_CTRL", hist_ctrl(window, 1, 0));
    reg_expect("HIST_EVENTS", 0);
    $display("tb: %s: histograms of window %0d cleared from cycle %0d and enabled", what, window,
             n);
  endtask

  // Clear ENABLE and keep the other fields; returns the BVALID cycle
  task automatic hist_disable(output longint n);
    logic [31:0] data;
    reg_read("HIST_CTRL", data);
    reg_write("HIST_CTRL", data & ~HIST_ENABLE);
    n = last_bvalid;
  endtask

  // -------------------------------------------------------------------------
  // Whole histograms

  task automatic hist_load_expected(input string name);
    int file;
    int count;
    int saturated;
    string path;
    path = $sformatf("%s/hist_%s.txt", directory, name);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    count = 0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < HIST_BINS_PER_PAGE; i++) count += $fscanf(file, "%d", hist_want[r][c][i]);
      end
    end
    count += $fscanf(file, "%d %d", hist_want_events, saturated);
    $fclose(file);
    if (count != HIST_PAGES * HIST_BINS_PER_PAGE + 2) $fatal(1, "tb: %s is short", path);
    hist_want_saturated = saturated != 0;
  endtask

  task automatic hist_read_page(input int region, input int class_index);
    logic [31:0] data;
    reg_write("HIST_PAGE", hist_page_value(region, class_index));
    for (int i = 0; i < HIST_BINS_PER_PAGE; i++) begin
      reg_read("HIST_BIN", data, i);
      hist_got[region][class_index][i] = longint'(data);
    end
  endtask

  // Read every page and compare bins, HIST_EVENTS and SATURATED with the model
  task automatic hist_compare(input string what, input string name);
    logic [31:0] data;
    int wrong;
    longint total;
    hist_load_expected(name);
    wrong = 0;
    total = 0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        hist_read_page(r, c);
        for (int i = 0; i < HIST_BINS_PER_PAGE; i++) begin
          total += hist_want[r][c][i];
          if (hist_got[r][c][i] != hist_want[r][c][i]) begin
            if (wrong < HIST_MAX_REPORTS) begin
              fail($sformatf("%s: region %0d class %0d bin %0d reads %0d, the model has %0d", what,
                             r, c, i, hist_got[r][c][i], hist_want[r][c][i]));
            end
            wrong++;
          end
        end
      end
    end
    if (wrong > 0) fail($sformatf("%s: %0d of %0d bins differ from the model", what, wrong,
                                  HIST_PAGES * HIST_BINS_PER_PAGE));
    reg_read("HIST_EVENTS", data);
    if (longint'(data) != hist_want_events) begin
      fail($sformatf("%s: HIST_EVENTS %0d, the model has %0d", what, data, hist_want_events));
    end
    reg_read("HIST_STATUS", data);
    if (((data & HIST_SATURATED) != 0) != hist_want_saturated || (data & HIST_CLEARING) != 0) begin
      fail($sformatf("%s: HIST_STATUS 0x%08h, the model has SATURATED %0d", what, data,
                     hist_want_saturated));
    end
    $display("tb: %s: 32 pages read, %0d counts in %0d events, %0d bins differ", what, total,
             hist_want_events, wrong);
  endtask

  // Tail at each THRESH[r][c] against the passing triggers of the window
  task automatic hist_check_tails(input string what);
    int checked;
    int nonzero;
    checked = 0;
    nonzero = 0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        longint tail;
        int first;
        first = int'(mf($sformatf("hist_thresh_bin_%0d_%0d", r, c)));
        tail  = 0;
        for (int i = first; i < HIST_BINS_PER_PAGE; i++) tail += hist_got[r][c][i];
        if (tail != hist_pass[r][c]) begin
          fail($sformatf("%s: region %0d class %0d tail from bin %0d is %0d, %0d triggers passed",
                         what, r, c, first, tail, hist_pass[r][c]));
        end
        if (hist_pass[r][c] != mf($sformatf("hist_pass_%0d_%0d", r, c))) begin
          fail($sformatf("%s: region %0d class %0d has %0d passing triggers, the model %0d", what,
                         r, c, hist_pass[r][c], mf($sformatf("hist_pass_%0d_%0d", r, c))));
        end
        checked++;
        if (tail != 0) nonzero++;
      end
    end
    $display("tb: %s: %0d tails at THRESH equal the passing triggers, %0d of them nonzero", what,
             checked, nonzero);
    if (nonzero < HIST_PAGES / 2) fail($sformatf("%s: only %0d tails are nonzero", what, nonzero));
  endtask

  // -------------------------------------------------------------------------
  // Full rate with interleaved regions

  task automatic test_hist_full_rate();
    longint n;
    bringup();
    hist_check_map();
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    for (int window = 0; window < 2; window++) begin
      string what;
      what = (window == 0) ? "WINNER window" : "ALL window";
      hist_program(what, window);
      hist_window_open();
      play(window);
      wait_decided();
      hist_logging = 0;
      hist_disable(n);
      $display("tb: %s: %0d triggers, histograms disabled at cycle %0d", what,
               hist_trig_cycle.size(), n);
      hist_compare(what, $sformatf("%0d", window));
      if (window == 0) hist_check_tails(what);
    end
    final_checks();
    if (u_sb.total_accepted != longint'(mf("events"))) begin
      fail($sformatf("%0d of %0d events accepted", u_sb.total_accepted, mf("events")));
    end
  endtask

  // -------------------------------------------------------------------------
  // Swaps and a background load under traffic, one bank then both

  task automatic test_hist_swap();
    longint n;
    longint started;
    longint ended;
    longint unused_cycle;
    longint next_seq;
    longint swap_seq[2];
    swap_seq[0] = mf("hist_swap_seq_0");
    swap_seq[1] = mf("hist_swap_seq_1");
    bringup();
    hist_check_map();
    program_config(0);
    load(0);
    u_host.max_delay = 0;

    // Bank 1 alone: its events after the swap are binned, bank 0's before it are not
    hist_program("bank 1 window", 0);
    hist_window_open();
    fork
      play(0);
      begin
        wait_index(int'(mf("start_event")));
        background_load_start(int'(mf("variant_1_image")), started);
        background_load_wait(int'(mf("variant_1_image")), 0, ended, 1);
        program_bank_config(int'(mf("variant_1_config")), 1);
        read_next_seq(next_seq);
        if (next_seq + 20 > swap_seq[0]) begin
          fail($sformatf("NEXT_SEQ %0d leaves no time to arm the swap at %0d", next_seq,
                         swap_seq[0]));
        end
        u_sb.set_variant_seq(1, swap_seq[0]);
        swap_arm(swap_seq[0], unused_cycle);
        swap_wait(swap_seq[0], 1, unused_cycle);
      end
    join
    wait_decided();
    hist_disable(n);
    hist_compare("bank 1 window", "0");

    // Both banks in ALL mode, with a swap back to bank 0 and long record sink stalls
    hist_program("both banks window", 1);
    u_sb.set_variant_seq(0, swap_seq[1]);
    swap_arm(swap_seq[1], unused_cycle);
    u_sink.set_mode(2);
    fork
      play(1);
      swap_wait(swap_seq[1], 0, unused_cycle);
    join
    wait_decided();
    u_sink.set_mode(0);
    hist_disable(n);
    hist_compare("both banks window", "1");
    final_checks();
    check_no_loss();
    check_swap_point(swap_seq[0], 1);
    check_swap_point(swap_seq[1], 0);
    $display("tb: %0d records dropped while the sink stalled", u_sb.drops);
    if (u_sb.drops == 0) fail("no record was dropped, so the stalls did not reach the histograms");
  endtask

  // -------------------------------------------------------------------------
  // Control: registers, clear and disable races, settings while counting, errors, reads, reset

  task automatic hist_register_fields();
    logic [31:0] data;
    logic [1:0] response;
    longint when;

    // Reset values, reserved bits, the shift limit and sign extension
    reg_expect("HIST_CTRL", 32'h30);
    reg_expect("HIST_STATUS", 0);
    reg_expect("HIST_EVENTS", 0);
    reg_expect("HIST_PAGE", 0);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_expect("HIST_BASE", 0, r);
      reg_expect("HIST_SHIFT", 0, r);
    end
    reg_write("HIST_CTRL", 32'hFFFF_FEFE);
    reg_expect("HIST_CTRL", 32'h32);
    reg_write("HIST_CTRL", 32'h30);
    reg_write("HIST_PAGE", 32'hFFFF_FFFF);
    reg_expect("HIST_PAGE", 32'h307);
    reg_write("HIST_BASE", 32'h0100_0000, 1);
    reg_expect("HIST_BASE", 32'hFF00_0000, 1);
    reg_write("HIST_BASE", 32'h00AB_CDEF, 2);
    u_host.write(reg_address("HIST_BASE", 2), 32'hFF12_3456, 4'b1010, response, when);
    reg_expect("HIST_BASE", 32'hFFAB_34EF, 2);
    reg_write("HIST_SHIFT", 31, 0);
    reg_expect("HIST_SHIFT", 24, 0);
    reg_write("HIST_SHIFT", 32'hFFFF_FFF5, 1);
    reg_expect("HIST_SHIFT", 21, 1);
    reg_write("HIST_SHIFT", 25, 3);
    reg_expect("HIST_SHIFT", 24, 3);
    u_host.write(reg_address("HIST_SHIFT", 3), 32'h0000_0714, 4'b0010, response, when);
    reg_expect("HIST_SHIFT", 24, 3);

    // Address bits 1:0 are ignored
    u_host.write(reg_address("HIST_PAGE") + 2, 32'h0000_0205, 4'hF, response, when);
    u_host.read(reg_address("HIST_PAGE") + 3, data, response, when);
    if (data !== 32'h205 || response !== RESP_OKAY) begin
      fail($sformatf("HIST_PAGE through an unaligned address reads 0x%08h response %0d", data,
                     response));
    end

    // Read-only registers ignore writes, addresses outside the table answer SLVERR
    reg_write("HIST_STATUS", 32'hFFFF_FFFF);
    reg_write("HIST_EVENTS", 32'hFFFF_FFFF);
    reg_write("HIST_BIN", 32'hFFFF_FFFF, 7);
    reg_expect("HIST_STATUS", 0);
    reg_expect("HIST_EVENTS", 0);
    foreach (HIST_UNMAPPED[k]) begin
      u_host.read(HIST_UNMAPPED[k], data, response, when);
      if (response !== RESP_SLVERR || data !== 0) begin
        fail($sformatf("read of 0x%03h gave 0x%08h response %0d", HIST_UNMAPPED[k], data,
                       response));
      end
    end
    u_host.write(12'h834, 32'hFFFF_FFFF, 4'hF, response, when);
    if (response !== RESP_SLVERR) fail("write of 0x834 was not answered with SLVERR");
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_write("HIST_BASE", 0, r);
      reg_write("HIST_SHIFT", 0, r);
    end
    reg_write("HIST_PAGE", 0);
    $display("tb: histogram register fields checked");
  endtask

  // CLEAR and disable with BVALID planned at every offset from a binned event's trigger
  task automatic hist_offsets(input int latency);
    int offsets;
    int first_offset;
    int segment;
    int region;
    int class_index;
    int bin;
    logic [CSR_ADDR_W-1:0] ctrl_address;
    offsets = int'(mf("hist_offsets"));
    first_offset = int'(mf("hist_first_offset"));
    segment = int'(mf("hist_race_segment"));
    region = int'(mf("hist_race_region"));
    class_index = int'(mf("hist_race_class"));
    bin = int'(mf("hist_race_bin"));
    ctrl_address = reg_address("HIST_CTRL");
    for (int kind = 0; kind < 2; kind++) begin
      for (int i = 0; i < offsets; i++) begin
        string what;
        int offset;
        longint start;
        longint trigger;
        longint planned;
        longint n;
        longint t;
        longint ar_cycle;
        longint rvalid_cycle;
        logic [31:0] data;
        logic [1:0] response;
        offset = first_offset + i;
        what = $sformatf("%s at offset %0d", (kind == 0) ? "disable" : "clear", offset);
        hist_program(what, 0);
        reg_write("HIST_PAGE", hist_page_value(region, class_index));

        // The primer, then the same event with the write aimed at its trigger
        hist_window_open();
        play(segment);
        wait_decided();
        start = cycle + 30 + latency;
        trigger = start + BEATS_PER_EVENT - 1 + SPEC_LATENCY;
        planned = trigger + offset;
        fork
          u_stream.play_segment(segment + 1, start);
          u_host.write(ctrl_address, hist_ctrl(0, kind == 1, kind == 1), 4'hF, response, n,
                       planned - latency);
        join
        if (response !== RESP_OKAY) fail($sformatf("%s: HIST_CTRL write answered %0d", what,
                                                   response));
        if (n < planned || n > planned + HIST_MAX_HOLD) begin
          fail($sformatf("%s: BVALID at cycle %0d, planned %0d, at most %0d later", what, n,
                         planned, HIST_MAX_HOLD));
        end

        // Right after BVALID
        if (kind == 0) begin
          longint seen_bin;
          longint seen_events;
          hist_read_at(hist_bin_address(bin), n + 1, data, ar_cycle, rvalid_cycle);
          seen_bin = longint'(data);
          hist_read_at(reg_address("HIST_EVENTS"), -1, data, ar_cycle, rvalid_cycle);
          seen_events = longint'(data);
          wait_decided();
          hist_logging = 0;
          if (hist_trig_cycle.size() != 2) begin
            fail($sformatf("%s: %0d triggers seen, expected 2", what, hist_trig_cycle.size()));
            segment += 2;
            continue;
          end
          t = hist_trig_cycle[1];
          if (t != trigger) fail($sformatf("%s: trigger at cycle %0d, planned %0d", what, t,
                                           trigger));
          begin
            longint want;
            want = (t < n) ? 2 : 1;
            $display("tb: %s: trigger %0d, BVALID %0d (%0d held), bin reads %0d, expected %0d",
                     what, t, n, n - planned, seen_bin, want);
            if (seen_bin != want || seen_events != want) begin
              fail($sformatf(
                   "%s: right after the disable at %0d the bin reads %0d and HIST_EVENTS %0d, the event triggered at %0d makes %0d",
                   what, n, seen_bin, seen_events, t, want));
            end
            wait_cycles(20);
            reg_expect("HIST_BIN", 32'(want), bin);
            reg_expect("HIST_EVENTS", 32'(want));
          end
        end else begin
          hist_read_at(reg_address("HIST_EVENTS"), n + 1, data, ar_cycle, rvalid_cycle);
          if (data != 0) fail($sformatf("%s: HIST_EVENTS %0d right after the clear", what, data));
          hist_read_at(hist_bin_address(bin), -1, data, ar_cycle, rvalid_cycle);
          if (data != 0) fail($sformatf("%s: the bin reads %0d during the sweep", what, data));
          hist_clear_wait(what, n);
          wait_decided();
          hist_logging = 0;
          reg_expect("HIST_BIN", 0, bin);
          reg_expect("HIST_EVENTS", 0);
          $display("tb: %s: trigger %0d, BVALID %0d (%0d held), bins zero after the sweep", what,
                   hist_trig_cycle.size() > 1 ? hist_trig_cycle[1] : -1, n, n - planned);
        end
        segment += 2;
      end
    end
  endtask

  // Settings written while counting, each with BVALID planned at an event's trigger
  task automatic hist_switches(input int latency);
    int segment;
    int switches;
    longint start;
    longint n;
    segment = int'(mf("hist_switch_segment"));
    switches = int'(mf("hist_switches"));
    hist_program("settings while counting", 0);
    hist_window_open();
    start = cycle + 60;
    fork
      u_stream.play_segment(segment, start);
      for (int j = 0; j < switches; j++) begin
        longint planned;
        logic [1:0] response;
        longint bvalid_cycle;
        planned = start + EVENT_SLOT_CYCLES * mf($sformatf("hist_switch_%0d_event", j))
            + BEATS_PER_EVENT - 1 + SPEC_LATENCY + mf($sformatf("hist_switch_%0d_offset", j));
        u_host.write(CSR_ADDR_W'(mf($sformatf("hist_switch_%0d_address", j))),
                     32'(mf($sformatf("hist_switch_%0d_data", j))), 4'hF, response, bvalid_cycle,
                     planned - latency);
        if (bvalid_cycle != planned || response !== RESP_OKAY) begin
          fail($sformatf("settings write %0d to 0x%03h: BVALID at %0d response %0d, planned %0d",
                         j, mf($sformatf("hist_switch_%0d_address", j)), bvalid_cycle, response,
                         planned));
        end
      end
    join
    wait_decided();
    hist_logging = 0;
    for (int k = 0; k < hist_trig_cycle.size(); k++) begin
      if (hist_trig_cycle[k] != start + EVENT_SLOT_CYCLES * k + BEATS_PER_EVENT - 1 + SPEC_LATENCY)
      begin
        fail($sformatf("settings while counting: trigger %0d at cycle %0d, planned %0d", k,
                       hist_trig_cycle[k], start + EVENT_SLOT_CYCLES * k + BEATS_PER_EVENT - 1
                       + SPEC_LATENCY));
        break;
      end
    end
    hist_disable(n);
    hist_compare("settings while counting", "switch");
  endtask

  // Reads of one bin and of HIST_EVENTS at every offset around their updates
  task automatic hist_read_races();
    int segment;
    int file;
    int adds[$];
    int binned[$];
    int wrong;
    int seen_between;
    longint start;
    longint first_trigger;
    segment = int'(mf("hist_read_segment"));
    file = $fopen({directory, "/hist_reads.txt"}, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s/hist_reads.txt", directory);
    while (1) begin
      int add;
      int bin;
      if ($fscanf(file, "%d %d", add, bin) != 2) break;
      adds.push_back(add);
      binned.push_back(bin);
    end
    $fclose(file);
    hist_program("read races", 1);
    reg_write("HIST_PAGE", hist_page_value(int'(mf("hist_read_region")), int'(mf(
              "hist_read_class"))));
    hist_window_open();
    start = cycle + 40;
    first_trigger = start + BEATS_PER_EVENT - 1 + SPEC_LATENCY;
    wrong = 0;
    seen_between = 0;
    fork
      u_stream.play_segment(segment, start);
      for (int k = 0; k < HIST_RACE_READS; k++) begin
        logic [CSR_ADDR_W-1:0] address;
        logic [31:0] data;
        longint ar_cycle;
        longint rvalid_cycle;
        longint low;
        longint high;
        bit of_events;
        of_events = (k % 3 == 2);
        address = of_events ? reg_address("HIST_EVENTS") : hist_bin_address(HIST_BINS_PER_PAGE - 1);
        hist_read_at(address, first_trigger + 16 + 11 * k, data, ar_cycle, rvalid_cycle);

        // Updates triggered 8 or more cycles before the address handshake are in, and none
        // triggered at or after RVALID
        low  = 0;
        high = 0;
        for (int e = 0; e < hist_trig_cycle.size(); e++) begin
          if (of_events ? binned[e] == 0 : adds[e] == 0) continue;
          if (hist_trig_cycle[e] + HIST_UPDATE_SETTLE <= ar_cycle) low++;
          if (hist_trig_cycle[e] <= rvalid_cycle - 1) high++;
        end
        if (longint'(data) < low || longint'(data) > high) begin
          if (wrong < HIST_MAX_REPORTS) begin
            fail($sformatf("read race %0d of %s: address at %0d, data at %0d, read %0d, expected %0d to %0d",
                           k, of_events ? "HIST_EVENTS" : "the bin", ar_cycle, rvalid_cycle, data,
                           low, high));
          end
          wrong++;
        end
        if (low != high) seen_between++;
      end
    join
    wait_decided();
    hist_logging = 0;
    if (hist_trig_cycle.size() != adds.size()) begin
      fail($sformatf("read races: %0d triggers for %0d events", hist_trig_cycle.size(),
                     adds.size()));
    end
    $display("tb: read races: %0d reads, %0d overlapped an update, %0d out of bounds",
             HIST_RACE_READS, seen_between, wrong);
    if (seen_between == 0) fail("read races: no read overlapped an update");
  endtask

  // Events with a UE and with no class enabled, then reads without side effects
  task automatic hist_errors();
    logic [31:0] data;
    logic [31:0] again;
    logic [1:0] response;
    longint when;
    longint n;
    int page_region;
    int page_class;
    int index;
    inject_word("histogram UE", "hist_ue");
    hist_program("errors", 2);
    play(int'(mf("hist_ue_segment")));
    wait_decided();
    hist_disable(n);

    // One nonzero bin read twice and through each byte address of its word
    hist_load_expected("ue");
    page_region = -1;
    for (int r = 0; r < NUM_REGIONS && page_region < 0; r++) begin
      for (int c = 0; c < NUM_CLASSES && page_region < 0; c++) begin
        for (int i = 0; i < HIST_BINS_PER_PAGE && page_region < 0; i++) begin
          if (hist_want[r][c][i] > 1) begin
            page_region = r;
            page_class = c;
            index = i;
          end
        end
      end
    end
    if (page_region < 0) begin
      fail("errors: the model has no bin above 1");
    end else begin
      reg_write("HIST_PAGE", hist_page_value(page_region, page_class));
      reg_read("HIST_BIN", data, index);
      reg_read("HIST_BIN", again, index);
      if (data != hist_want[page_region][page_class][index] || again != data) begin
        fail($sformatf("errors: bin %0d of region %0d class %0d read %0d then %0d, the model has %0d",
                       index, page_region, page_class, data, again,
                       hist_want[page_region][page_class][index]));
      end
      for (int b = 1; b < 4; b++) begin
        u_host.read(hist_bin_address(index) + CSR_ADDR_W'(b), again, response, when);
        if (again != data || response !== RESP_OKAY) begin
          fail($sformatf("errors: bin %0d read at byte %0d gave %0d response %0d, %0d before",
                         index, b, again, response, data));
        end
      end
      $display("tb: errors: bin %0d of region %0d class %0d read 5 times as %0d", index,
               page_region, page_class, data);
    end
    hist_compare("errors", "ue");

    // The same bits again restore the word
    inject_word("histogram UE repaired", "hist_ue");
  endtask

  // Reset with traffic running, then reads from the first cycle after it
  task automatic hist_reset_case();
    longint first;
    logic [31:0] data;
    longint ar_cycle;
    longint rvalid_cycle;
    int segment;
    segment = int'(mf("hist_reset_segment"));
    hist_program("reset", 0);
    reg_write("HIST_PAGE", 32'h105);
    fork
      play(segment);
      begin
        wait_index(segment_first(segment) + int'(mf("hist_reset_event")));
        wait_cycles($urandom_range(7));
        reg_read("HIST_EVENTS", data);
        if (data == 0) fail("reset: nothing binned before the reset");
        apply_reset(4);
        first = cycle + 1;
        hist_read_at(reg_address("HIST_STATUS"), first, data, ar_cycle, rvalid_cycle);
        if (ar_cycle != first) fail($sformatf("reset: read address taken at %0d, not %0d",
                                              ar_cycle, first));
        if (data !== HIST_CLEARING) begin
          fail($sformatf("reset: HIST_STATUS 0x%08h in the first cycle after reset", data));
        end
        hist_read_at(hist_bin_address(3), -1, data, ar_cycle, rvalid_cycle);
        if (data != 0) fail($sformatf("reset: bin read during the sweep gave %0d", data));
        reg_expect("HIST_CTRL", 32'h30);
        reg_expect("HIST_EVENTS", 0);
        reg_expect("HIST_PAGE", 0);
        hist_read_at(reg_address("HIST_STATUS"), first + 240, data, ar_cycle, rvalid_cycle);
        if (rvalid_cycle <= first + 250 && data !== HIST_CLEARING) begin
          fail($sformatf("reset: HIST_STATUS 0x%08h at cycle %0d of the sweep", data,
                         rvalid_cycle - first));
        end
        hist_read_at(reg_address("HIST_STATUS"), first + 262, data, ar_cycle, rvalid_cycle);
        if (data !== 0) fail($sformatf("reset: HIST_STATUS 0x%08h after the sweep", data));
      end
    join
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_expect("HIST_BASE", 0, r);
      reg_expect("HIST_SHIFT", 0, r);
    end
    hist_compare("after reset", "zero");
  endtask

  task automatic test_hist_control();
    int latency;
    bringup();
    hist_check_map();
    hist_register_fields();
    program_config(0);
    load(0);
    measure_write_latency(latency);
    hist_offsets(latency);
    hist_switches(latency);
    hist_read_races();
    hist_errors();
    hist_reset_case();
    compare_generator_totals = 0;
    final_checks();
  endtask

  // -------------------------------------------------------------------------
  // CLASS_EN written around decisions while the histograms count

  // Sequence number, pass and UE flag of every trigger of the race
  bit hist_race_logging = 0;
  longint hist_race_seq[$];
  longint hist_race_cycle[$];
  bit hist_race_pass[$];
  bit hist_race_ue[$];

  always @(posedge clk) begin
    if (rst_n && trig_valid === 1'b1 && hist_race_logging) begin
      hist_race_seq.push_back(longint'(trig_seq));
      hist_race_cycle.push_back(cycle);
      hist_race_pass.push_back(trig_pass === 1'b1);
      hist_race_ue.push_back(trig_parity_err === 1'b1);
    end
  end

  task automatic test_hist_class_en_race();
    int latency;
    int writes;
    int events;
    int file;
    int event_bins[$];
    int wrong;
    longint n;
    longint binned;
    longint idle;
    longint total;
    longint written[$];
    int late;
    logic [31:0] data;
    string path;
    bringup();
    hist_check_map();
    program_config(0);
    load(0);
    measure_write_latency(latency);
    u_host.max_delay = 0;
    writes = int'(mf("race_writes"));
    events = int'(mf("race_events"));

    // Bin of each event's class 0 score, from the model
    path = {directory, "/hist_class_en_bins.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    while (1) begin
      int index;
      if ($fscanf(file, "%d", index) != 1) break;
      event_bins.push_back(index);
    end
    $fclose(file);
    if (event_bins.size() != events) $fatal(1, "tb: %s has %0d bins for %0d events", path, event_bins.size(),
                                      events);

    for (int window = 0; window < 2; window++) begin
      string what;
      what = (window == 0) ? "CLASS_EN race, WINNER window" : "CLASS_EN race, ALL window";
      hist_program(what, window);
      hist_race_seq.delete();
      hist_race_cycle.delete();
      written.delete();
      hist_race_pass.delete();
      hist_race_ue.delete();
      hist_race_logging = 1;

      // Toggle CLASS_EN[0] between class 0 alone and no class, BVALID at every slot phase
      fork
        play(window);
        begin
          wait_cycles(100);
          for (int k = 0; k < writes; k++) begin
            int old_variant;
            int new_variant;
            longint planned;
            old_variant = k % 2;
            new_variant = 1 - old_variant;
            planned = ((cycle + 100) & ~longint'(7)) + k % EVENT_SLOT_CYCLES;
            u_sb.set_variant(new_variant, planned + EVENT_SLOT_CYCLES - LATENCY);
            u_sb.config_switch(planned, old_variant, new_variant);
            reg_write("CLASS_EN", (new_variant == 0) ? 32'h01 : 32'h00, 0, -1, planned - latency);
            if (last_bvalid != planned) begin
              fail($sformatf("%s: CLASS_EN write BVALID at cycle %0d, planned %0d", what,
                             last_bvalid, planned));
            end
            written.push_back(last_bvalid);
            wait_cycles(100);
          end
        end
      join
      wait_decided();
      hist_race_logging = 0;
      hist_disable(n);

      // Expected: one count in the event's bin for every decision made with class 0 enabled
      for (int r = 0; r < NUM_REGIONS; r++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int i = 0; i < HIST_BINS_PER_PAGE; i++) hist_want[r][c][i] = 0;
        end
      end
      binned = 0;
      idle = 0;
      late = 0;
      for (int k = 0; k < hist_race_seq.size(); k++) begin
        // Count triggers at or after a write's BVALID that still used the value before it
        for (int w = 0; w < written.size(); w++) begin
          if (hist_race_cycle[k] >= written[w] && hist_race_cycle[k] < written[w] + EVENT_SLOT_CYCLES
              && hist_race_pass[k] == (w % 2 == 0)) begin
            late++;
          end
        end
        if (hist_race_seq[k] >= events) begin
          fail($sformatf("%s: trigger with sequence number %0d beyond the %0d events", what,
                         hist_race_seq[k], events));
          continue;
        end
        if (hist_race_pass[k] && !hist_race_ue[k]) begin
          hist_want[0][0][event_bins[hist_race_seq[k]]]++;
          binned++;
        end else begin
          idle++;
        end
      end

      // Compare every page and HIST_EVENTS
      wrong = 0;
      total = 0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          hist_read_page(r, c);
          for (int i = 0; i < HIST_BINS_PER_PAGE; i++) begin
            total += hist_got[r][c][i];
            if (hist_got[r][c][i] != hist_want[r][c][i]) begin
              if (wrong < HIST_MAX_REPORTS) begin
                fail($sformatf("%s: region %0d class %0d bin %0d reads %0d, expected %0d", what, r,
                               c, i, hist_got[r][c][i], hist_want[r][c][i]));
              end
              wrong++;
            end
          end
        end
      end
      reg_read("HIST_EVENTS", data);
      if (longint'(data) != binned) begin
        fail($sformatf("%s: HIST_EVENTS %0d, %0d decisions had class 0 enabled", what, data,
                       binned));
      end
      $display("tb: %s: %0d triggers, %0d decided with class 0 enabled, %0d with none, %0d counts read, %0d bins differ",
               what, hist_race_seq.size(), binned, idle, total, wrong);
      $display("tb: %s: %0d triggers at or after a CLASS_EN write's BVALID were decided with the value before it",
               what, late);
      if (binned == 0 || idle == 0) fail($sformatf("%s: the writes did not split the events", what));
      if (late == 0) fail($sformatf("%s: no trigger fell between a decision and its write", what));
    end
    final_checks();
    $display("tb: %0d decisions within 8 cycles of a CLASS_EN write, %0d enabled, %0d disabled",
             u_sb.switch_window, u_sb.accepted_with(0), u_sb.accepted_with(1));
    if (u_sb.switch_window == 0) fail("CLASS_EN writes did not race any decision");
  endtask

  task automatic run_hist_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hist_full_rate": test_hist_full_rate();
      "hist_swap": test_hist_swap();
      "hist_control": test_hist_control();
      "hist_class_en_race": test_hist_class_en_race();
      "hist_reset_short": test_hist_reset_short();
      default: found = 1'b0;
    endcase
  endtask
