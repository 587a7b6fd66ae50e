  // Second channel tests

  localparam int CH2_PLAN_AHEAD = 40;
  localparam int CH2_SETUP_LOAD = 1;
  localparam int CH2_STREAM_MAIN = 0;
  localparam int CH2_COUNTER_FIRST = 18;
  localparam int CH2_COUNTERS = 6;
  localparam int CH2_IRQ_BIT = 13;
  localparam logic [31:0] CH2_ENTRIES_MASK = 32'h3F;

  // Offsets of the register map
  localparam logic [CSR_ADDR_W-1:0] CH2_CTRL_OFFSET = 12'hB00;
  localparam logic [CSR_ADDR_W-1:0] CH2_TOL_X_OFFSET = 12'hB04;
  localparam logic [CSR_ADDR_W-1:0] CH2_TOL_Y_OFFSET = 12'hB08;
  localparam logic [CSR_ADDR_W-1:0] CH2_AGE_OFFSET = 12'hB0C;
  localparam logic [CSR_ADDR_W-1:0] CH2_STATUS_OFFSET = 12'hB10;

  int ch2_write_latency = 0;
  longint ch2_piece_base[int];
  longint ch2_first_after_reset = -1;
  longint ch2_first_cycle[int];
  int ch2_resets = 0;

  // First beat of every ch2 line
  always @(posedge clk) begin
    if (rst_n && ch2_tvalid === 1'b1 && ch2_tready === 1'b1 && ch2_beat == 0) begin
      ch2_first_cycle[ch2_index] = cycle;
    end
  end

  // o_ch2_tready after reset, as o_feat_tready
  always @(posedge clk) begin
    if (reset_seen && reset_sampled && ch2_tready !== 1'b1) begin
      fail($sformatf("o_ch2_tready is low outside reset at cycle %0d", cycle));
    end
    if (reset_seen && !reset_sampled && ch2_tready !== 1'b0) begin
      fail($sformatf("o_ch2_tready is high in the cycle after a reset edge, cycle %0d", cycle));
    end
  end

  function automatic string ch2_counter_name(input int i);
    case (i)
      0: return "matched";
      1: return "missed";
      2: return "expired";
      3: return "discarded";
      4: return "dropped";
      default: return "framing";
    endcase
  endfunction

  // Register offsets of the map, checked against the header when it names them
  function automatic logic [CSR_ADDR_W-1:0] ch2_address(input string name,
                                                        input logic [CSR_ADDR_W-1:0] offset);
    int value;
    value = oph_reg(name);
    if (value >= 0 && CSR_ADDR_W'(value) != offset) begin
      $fatal(1, "tb: the header puts %s at 0x%03h, the register map at 0x%03h", name, value, offset);
    end
    return offset;
  endfunction

  function automatic longint ch2_arg(input int piece, input string name);
    return mf($sformatf("ch2_piece_%0d_%s", piece, name));
  endfunction

  // Read one register by address; the value is returned whatever the response
  task automatic ch2_read(input logic [CSR_ADDR_W-1:0] address, output logic [31:0] data);
    logic [1:0] response;
    longint when;
    u_host.read(address, data, response, when);
    if (response !== RESP_OKAY) fail($sformatf("read of 0x%03h answered %0d", address, response));
  endtask

  task automatic ch2_expect(input string what, input logic [CSR_ADDR_W-1:0] address,
                            input logic [31:0] value, input logic [31:0] mask = '1);
    logic [31:0] data;
    ch2_read(address, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, the model gives 0x%08h (mask 0x%08h)", what,
                     address, data, value, mask));
    end
  endtask

  // A write whose BVALID is planned for a cycle, or up to slack cycles later
  task automatic ch2_write_at(input string what, input logic [CSR_ADDR_W-1:0] address,
                              input logic [31:0] data, input logic [3:0] strobe, input longint at,
                              input int slack);
    logic [1:0] response;
    u_host.write(address, data, strobe, response, last_bvalid, at - ch2_write_latency);
    if (response !== RESP_OKAY) begin
      fail($sformatf("%s: write of 0x%03h answered %0d", what, address, response));
    end
    if (last_bvalid < at || last_bvalid > at + slack) begin
      fail($sformatf("%s: write of 0x%03h BVALID at cycle %0d, planned %0d", what, address,
                     last_bvalid, at));
    end
  endtask

  // A read whose address handshake is planned for a cycle
  task automatic ch2_read_at(input string what, input logic [CSR_ADDR_W-1:0] address,
                             input longint at, input logic [31:0] mask, input logic [31:0] value);
    logic [31:0] data;
    logic [ 1:0] response;
    longint when;
    u_host.read(address, data, response, when, at);
    if (hist_ar_cycle != at) begin
      fail($sformatf("%s: read of 0x%03h handshake at cycle %0d, planned %0d", what, address,
                     hist_ar_cycle, at));
    end
    if (response !== RESP_OKAY || (data & mask) !== (value & mask)) begin
      fail($sformatf("%s: read of 0x%03h at cycle %0d gave 0x%08h response %0d, the model gives 0x%08h",
                     what, address, at, data, response, value));
    end
  endtask

  // Reset with both streams stopped; returns in the cycle before the first after reset
  task automatic ch2_reset();
    u_stream.abort_request = 1;
    u_ch2_stream.abort_request = 1;
    rst_n <= 1'b0;
    wait_cycles(int'(mf("ch2_reset_cycles")));
    rst_n <= 1'b1;
    @(posedge clk);
    u_stream.abort_request = 0;
    u_ch2_stream.abort_request = 0;
    ch2_first_after_reset = cycle + 1;
    ch2_resets++;
    $display("tb: reset under both streams released, first cycle %0d", ch2_first_after_reset);
  endtask

  // Registers and counters as reset leaves them
  task automatic ch2_reset_values(input string what);
    ch2_expect(what, ch2_address("CH2_CTRL", CH2_CTRL_OFFSET), 0);
    ch2_expect(what, ch2_address("CH2_TOL_X", CH2_TOL_X_OFFSET), 0);
    ch2_expect(what, ch2_address("CH2_TOL_Y", CH2_TOL_Y_OFFSET), 0);
    ch2_expect(what, ch2_address("CH2_AGE", CH2_AGE_OFFSET), 32'(CH2_AGE_RESET));
    ch2_expect(what, ch2_address("CH2_STATUS", CH2_STATUS_OFFSET), 0);
    for (int i = 0; i < CH2_COUNTERS; i++) begin
      ch2_expect(what, reg_address("COUNTER", CH2_COUNTER_FIRST + i), 0);
    end
  endtask

  // Counters, entries, the cause and the registers at the end of a piece
  task automatic ch2_check_piece(input int piece);
    string what;
    logic [31:0] data;
    what = $sformatf("piece %0d", piece);
    for (int i = 0; i < CH2_COUNTERS; i++) begin
      ch2_read(reg_address("COUNTER", CH2_COUNTER_FIRST + i), data);
      if (longint'(data) != ch2_arg(piece, {"count_", ch2_counter_name(i)})) begin
        fail($sformatf("%s: CH2 %s counter reads %0d, the model gives %0d", what,
                       ch2_counter_name(i), data, ch2_arg(piece, {"count_", ch2_counter_name(i)})));
      end
    end
    ch2_expect(what, CH2_STATUS_OFFSET, 0, CH2_ENTRIES_MASK);
    ch2_read(reg_address("IRQ_STATUS"), data);
    if (longint'(data[CH2_IRQ_BIT]) != ch2_arg(piece, "cause")) begin
      fail($sformatf("%s: the CH2 cause is %0d, the model gives %0d", what, data[CH2_IRQ_BIT],
                     ch2_arg(piece, "cause")));
    end
    ch2_expect(what, CH2_CTRL_OFFSET, 32'(ch2_arg(piece, "reg_ctrl")));
    ch2_expect(what, CH2_TOL_X_OFFSET, 32'(ch2_arg(piece, "reg_tol_x")));
    ch2_expect(what, CH2_TOL_Y_OFFSET, 32'(ch2_arg(piece, "reg_tol_y")));
    ch2_expect(what, CH2_AGE_OFFSET, 32'(ch2_arg(piece, "reg_age")));
    $display("tb: %s checked: matched %0d missed %0d expired %0d discarded %0d dropped %0d framing %0d",
             what, ch2_arg(piece, "count_matched"), ch2_arg(piece, "count_missed"),
             ch2_arg(piece, "count_expired"), ch2_arg(piece, "count_discarded"),
             ch2_arg(piece, "count_dropped"), ch2_arg(piece, "count_framing"));
  endtask

  // One piece: both streams, writes and reads from planned cycles, and a reset when planned
  task automatic ch2_piece(input int piece);
    longint base;
    longint reset_at;
    string what;
    what = $sformatf("piece %0d", piece);
    if (ch2_arg(piece, "setup") == CH2_SETUP_LOAD) begin
      enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
      program_config(0);
      load(0);
    end

    // Deposit the counter values the piece starts from
    for (int j = 0; j < ch2_arg(piece, "deposits"); j++) begin
      int index;
      logic [31:0] value;
      index = int'(ch2_arg(piece, $sformatf("deposit_%0d_index", j)));
      value = 32'(ch2_arg(piece, $sformatf("deposit_%0d_value", j)));
      counter_deposit(index, value);
      ch2_expect($sformatf("%s deposit", what), reg_address("COUNTER", index), value);
      $display("tb: %s: counter %0d deposited at 0x%08h", what, index, value);
    end
    if (ch2_arg(piece, "first_cycle") != 0) begin
      base = ch2_first_after_reset;
      if (cycle >= base) fail($sformatf("%s: the first cycle after reset has passed", what));
    end else begin
      base = cycle + CH2_PLAN_AHEAD;
    end
    ch2_piece_base[piece] = base;
    reset_at = ch2_arg(piece, "reset_at");
    $display("tb: %s from cycle %0d, %0d writes, %0d reads%s", what, base, ch2_arg(piece,
             "writes"), ch2_arg(piece, "reads"), (reset_at >= 0) ? ", reset" : "");
    fork
      if (ch2_arg(piece, "main") != 0) u_stream.play_segment(piece, base + ch2_arg(piece, "main_at"));
      // Later ch2 segments of a piece follow the one before at once
      for (int k = 0; k < ch2_arg(piece, "rec_segments"); k++) begin
        u_ch2_stream.play_segment(int'(ch2_arg(piece, $sformatf("rec_segment_%0d", k))),
                                  (k == 0) ? base + ch2_arg(piece, "rec_at") : -1);
      end
      begin
        for (int j = 0; j < ch2_arg(piece, "writes"); j++) begin
          string name;
          longint at;
          longint bvalid;
          longint irq_cycle;
          name = $sformatf("ch2_piece_%0d_write_%0d_", piece, j);
          at = base + mf({name, "at"});
          if (mf({name, "load"}) != 0) begin
            load_start(0, bvalid, at - ch2_write_latency);
            if (bvalid != at) begin
              fail($sformatf("%s: LOAD_CTRL BVALID at cycle %0d, planned %0d", what, bvalid, at));
            end
            load_wait(0, 0, irq_cycle);
          end else begin
            ch2_write_at(what, CSR_ADDR_W'(mf({name, "address"})), 32'(mf({name, "data"})),
                         4'(mf({name, "strobe"})), at, int'(mf({name, "slack"})));
          end
        end
      end
      begin
        for (int j = 0; j < ch2_arg(piece, "reads"); j++) begin
          string name;
          name = $sformatf("ch2_piece_%0d_read_%0d_", piece, j);
          ch2_read_at(what, CSR_ADDR_W'(mf({name, "address"})), base + mf({name, "at"}),
                      32'(mf({name, "mask"})), 32'(mf({name, "value"})));
        end
      end
      if (reset_at >= 0) begin
        while (cycle < base + reset_at - 1) @(posedge clk);
        ch2_reset();
      end
    join
    if (reset_at < 0) begin
      while (cycle < base + ch2_arg(piece, "length")) @(posedge clk);
      wait_decided();
      ch2_check_piece(piece);
    end
  endtask

  // Every unit's first beat came in its planned cycle
  task automatic ch2_check_units();
    int file;
    int stream;
    int index;
    int piece;
    longint at;
    longint seen;
    int late;
    int checked;
    file = $fopen({directory, "/ch2_units.txt"}, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s/ch2_units.txt", directory);
    late = 0;
    checked = 0;
    while ($fscanf(file, "%d %d %d %d", stream, index, piece, at) == 4) begin
      if (at < 0) continue;
      if (stream == CH2_STREAM_MAIN) seen = u_sb.first_cycle_of(index);
      else seen = ch2_first_cycle.exists(index) ? ch2_first_cycle[index] : -1;
      checked++;
      if (seen != ch2_piece_base[piece] + at) begin
        if (late < 10) begin
          fail($sformatf("%s %0d of piece %0d began at cycle %0d, planned %0d",
                         (stream == CH2_STREAM_MAIN) ? "event" : "ch2 record", index, piece, seen,
                         ch2_piece_base[piece] + at));
        end
        late++;
      end
    end
    $fclose(file);
    if (late > 0) fail($sformatf("%0d units off their planned cycles", late));
    $display("tb: %0d units began in their planned cycles", checked - late);
  endtask

  // The record ends counted add up to the ch2 records that started since the last reset
  task automatic ch2_check_ends();
    logic [31:0] data;
    longint ends;
    longint seen;
    longint since;
    ends = 0;
    for (int i = 0; i < CH2_COUNTERS; i++) begin
      if (ch2_counter_name(i) == "missed") continue;
      ch2_read(reg_address("COUNTER", CH2_COUNTER_FIRST + i), data);
      ends += longint'(data);
    end
    since = (ch2_resets > 0) ? ch2_first_after_reset : 0;
    seen = 0;
    foreach (ch2_first_cycle[i]) if (ch2_first_cycle[i] >= since) seen++;
    if (ends != seen) fail($sformatf("%0d ch2 records counted at their end, %0d seen", ends, seen));
    else $display("tb: %0d ch2 records seen, each counted at its end", seen);
  endtask

  // The CH2 cause raises o_irq when enabled, and clears
  task automatic ch2_check_irq();
    logic [31:0] data;
    logic [31:0] causes;
    reg_read("IRQ_STATUS", data);
    reg_read("IRQ_ENABLE", causes);
    if (!data[CH2_IRQ_BIT]) return;
    enable_irq(causes | (32'h1 << CH2_IRQ_BIT));
    wait_cycles(3);
    if (irq !== 1'b1) fail("o_irq low with the CH2 cause set and enabled");
    reg_write("IRQ_STATUS", 32'h1 << CH2_IRQ_BIT);
    reg_read("IRQ_STATUS", data);
    if (data[CH2_IRQ_BIT]) fail("the CH2 cause stays set after its clear");
    enable_irq(causes);
    wait_cycles(3);
    if (irq !== 1'b0) fail("o_irq high after the CH2 cause was cleared");
  endtask

  task automatic ch2_start();
    bringup();
    program_config(0);
    load(0);
    measure_write_latency(ch2_write_latency);
    if (ch2_write_latency != mf("ch2_write_latency")) begin
      $fatal(1, "tb: write latency %0d, the plan takes %0d", ch2_write_latency,
             mf("ch2_write_latency"));
    end
    ch2_reset_values("after bring-up");

    // Every outcome and the engine of every event come from the model
    u_sb.model_outcomes = 1;
    u_ch2_stream.open_file({directory, "/ch2.txt"});
  endtask

  task automatic test_ch2();
    ch2_start();
    for (int p = 0; p < mf("ch2_pieces"); p++) begin
      ch2_piece(p);
      if (ch2_arg(p, "reset_at") >= 0) compare_generator_totals = 0;
    end
    ch2_check_units();
    ch2_check_ends();
    ch2_check_irq();
    if (manifest.exists("ch2_expect_all_matched")) begin
      if (u_sb.total_accepted != longint'(mf("events"))) begin
        fail($sformatf("%0d of %0d events accepted", u_sb.total_accepted, mf("events")));
      end
    end
    final_checks();
  endtask

  // CH2 counters deposited near their limit before each piece, then taken past it and
  // cleared by the piece's own traffic and writes. The record ends no longer add up to the
  // records seen, so only the planned values are checked.
  task automatic test_ch2_counters();
    ch2_start();
    for (int p = 0; p < mf("ch2_pieces"); p++) begin
      if (p == 0 && ch2_arg(p, "deposits") == 0) $fatal(1, "tb: the plan deposits no counter");
      ch2_piece(p);
    end
    ch2_check_units();
    ch2_check_irq();
    final_checks();
  endtask

  task automatic run_ch2_test(input string name, output bit found);
    found = 1;
    case (name)
      "ch2_full_rate", "ch2_edges", "ch2_bound", "ch2_window", "ch2_outcomes", "ch2_ctrl",
      "ch2_back_to_back", "ch2_reset":
        test_ch2();
      "ch2_counters": test_ch2_counters();
      default: found = 0;
    endcase
  endtask
