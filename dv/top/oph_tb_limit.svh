  // Trigger limit tests

  // Trigger field of the limiter, beside the testbench's assigns of the other fields
  assign trig.limited = trig_limited;

  // Register map of the specification
  localparam logic [CSR_ADDR_W-1:0] LIMIT_CTRL_ADDRESS = 12'hA00;
  localparam logic [CSR_ADDR_W-1:0] LIMIT_PERIOD_ADDRESS = 12'hA20;
  localparam logic [CSR_ADDR_W-1:0] LIMIT_BURST_ADDRESS = 12'hA40;
  localparam logic [CSR_ADDR_W-1:0] LIMIT_LEVEL_ADDRESS = 12'hA60;
  localparam logic [CSR_ADDR_W-1:0] LIMIT_MAP_ADDRESS = 12'h160;
  localparam logic [CSR_ADDR_W-1:0] LIMIT_BANK_STRIDE = 12'h400;
  localparam logic [CSR_ADDR_W-1:0] LIMIT_IRQ_STATUS_ADDRESS = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] LIMIT_COUNTER_ADDRESS = 12'h0A8;
  localparam int LIMIT_BUCKETS = 8;
  localparam int LIMIT_COUNTER_FIRST = 10;
  localparam int LIMIT_CAUSE = 12;
  localparam logic [31:0] LIMIT_MAP_RESET = 32'h7654_3210;
  localparam logic [31:0] LIMIT_BURST_MASK = 32'h0000_FFFF;
  localparam int LIMIT_MAX_REPORTS = 16;
  localparam int LIMIT_POST_AHEAD = 4;

  // Timeline kinds of the generator
  localparam int LIMIT_LINE_LEVEL = 0;
  localparam int LIMIT_LINE_COUNT = 1;
  localparam int LIMIT_LINE_CAUSE = 2;
  localparam int LIMIT_LINE_CTRL = 3;

  // Planned writes and reads, cycles from the anchor of their epoch
  typedef struct {
    int epoch;
    longint cycle;
    longint bvalid;
    logic [CSR_ADDR_W-1:0] address;
    logic [31:0] data;
  } limit_write_t;

  typedef struct {
    int epoch;
    longint cycle;
    logic [CSR_ADDR_W-1:0] address;
  } limit_read_t;

  limit_write_t limit_plan_writes[$];
  limit_read_t limit_plan_reads[$];

  // The model's values by cycle from the anchor, as the cycles where they change
  longint limit_line_cycle[string][$];
  longint limit_line_value[string][$];

  // Planned epoch, first beat and trigger of every event; trigger -1 for none
  int limit_event_epoch[int];
  longint limit_event_first[int];
  longint limit_event_trigger[int];

  int limit_write_latency = 0;
  int limit_wrong = 0;
  int limit_reads_checked = 0;
  int limit_writes_done = 0;

  // Triggers seen, with their limited flag
  longint limit_trig_cycle[$];
  longint limit_limited_seen = 0;

  always @(posedge clk) begin
    if (rst_n && trig_valid === 1'b1) begin
      limit_trig_cycle.push_back(cycle);
      if (trig_limited === 1'b1) limit_limited_seen++;
    end
  end

  function automatic void limit_fail(input string message);
    if (limit_wrong < LIMIT_MAX_REPORTS) fail(message);
    else if (limit_wrong == LIMIT_MAX_REPORTS) fail("further limit mismatches not shown");
    else errors++;
    limit_wrong++;
  endfunction

  // -------------------------------------------------------------------------
  // Plan files

  function automatic string limit_key(input int kind, input int epoch, input int index);
    return $sformatf("%0d_%0d_%0d", kind, epoch, index);
  endfunction

  task automatic limit_load_plan();
    int file;
    string path;
    path = {directory, "/limit_writes.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    while (1) begin
      limit_write_t w;
      longint address;
      longint data;
      if ($fscanf(file, "%d %d %d %d %d", w.epoch, w.cycle, w.bvalid, address, data) != 5) break;
      w.address = CSR_ADDR_W'(address);
      w.data = 32'(data);
      limit_plan_writes.push_back(w);
    end
    $fclose(file);

    path = {directory, "/limit_reads.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    while (1) begin
      limit_read_t r;
      longint address;
      if ($fscanf(file, "%d %d %d", r.epoch, r.cycle, address) != 3) break;
      r.address = CSR_ADDR_W'(address);
      limit_plan_reads.push_back(r);
    end
    $fclose(file);

    path = {directory, "/limit_timelines.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    while (1) begin
      int kind;
      int epoch;
      int index;
      longint at;
      longint value;
      string key;
      if ($fscanf(file, "%d %d %d %d %d", kind, epoch, index, at, value) != 5) break;
      key = limit_key(kind, epoch, index);
      limit_line_cycle[key].push_back(at);
      limit_line_value[key].push_back(value);
    end
    $fclose(file);

    path = {directory, "/limit_events.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    while (1) begin
      int index;
      int epoch;
      longint first;
      longint trigger;
      if ($fscanf(file, "%d %d %d %d", index, epoch, first, trigger) != 4) break;
      limit_event_epoch[index] = epoch;
      limit_event_first[index] = first;
      limit_event_trigger[index] = trigger;
    end
    $fclose(file);

    // The model's decisions, limits applied, replace the generator's plain ones
    u_sb.load_expected_file({directory, "/limit_expect.txt"}, 0);
    $display("tb: limit plan: %0d epochs, %0d planned writes, %0d planned reads, %0d timelines",
             mf("limit_epochs"), limit_plan_writes.size(), limit_plan_reads.size(),
             limit_line_cycle.num());
  endtask

  // Value of a timeline in a cycle from the anchor of its epoch
  function automatic longint limit_line_at(input int kind, input int epoch, input int index,
                                           input longint at, output bit found);
    string key;
    longint value;
    key = limit_key(kind, epoch, index);
    found = 0;
    value = 0;
    if (!limit_line_cycle.exists(key)) return 0;
    if (at > mf($sformatf("limit_epoch_%0d_end", epoch))) return 0;
    for (int k = 0; k < limit_line_cycle[key].size(); k++) begin
      if (limit_line_cycle[key][k] > at) break;
      value = limit_line_value[key][k];
      found = 1;
    end
    return value;
  endfunction

  // -------------------------------------------------------------------------
  // Registers

  function automatic logic [CSR_ADDR_W-1:0] limit_period_address(input int bucket);
    return LIMIT_PERIOD_ADDRESS + CSR_ADDR_W'(4 * bucket);
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] limit_burst_address(input int bucket);
    return LIMIT_BURST_ADDRESS + CSR_ADDR_W'(4 * bucket);
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] limit_level_address(input int bucket);
    return LIMIT_LEVEL_ADDRESS + CSR_ADDR_W'(4 * bucket);
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] limit_count_address(input int bucket);
    return LIMIT_COUNTER_ADDRESS + CSR_ADDR_W'(4 * bucket);
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] limit_map_address(input int bank, input int region);
    return LIMIT_MAP_ADDRESS + LIMIT_BANK_STRIDE * CSR_ADDR_W'(bank) + CSR_ADDR_W'(4 * region);
  endfunction

  task automatic limit_write(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] data);
    logic [1:0] response;
    u_host.write(address, data, 4'hF, response, last_bvalid);
    if (response !== RESP_OKAY) fail($sformatf("write of 0x%03h answered %0d", address, response));
  endtask

  task automatic limit_expect(input string what, input logic [CSR_ADDR_W-1:0] address,
                              input logic [31:0] value, input logic [31:0] mask = '1);
    logic [31:0] data;
    logic [1:0] response;
    u_host.read(address, data, response, last_rvalid);
    if (response !== RESP_OKAY || (data & mask) !== (value & mask)) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h response %0d, expected 0x%08h (mask 0x%08h)", what,
                     address, data, response, value, mask));
    end
  endtask

  // Header offsets against the register map of the specification
  task automatic limit_check_map();
    int wrong;
    wrong = 0;
    if (reg_address("LIMIT_CTRL") != LIMIT_CTRL_ADDRESS) wrong++;
    for (int b = 0; b < LIMIT_BUCKETS; b++) begin
      if (reg_address("LIMIT_PERIOD", b) != limit_period_address(b)) wrong++;
      if (reg_address("LIMIT_BURST", b) != limit_burst_address(b)) wrong++;
      if (reg_address("LIMIT_LEVEL", b) != limit_level_address(b)) wrong++;
      if (reg_address("COUNTER", LIMIT_COUNTER_FIRST + b) != limit_count_address(b)) wrong++;
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (reg_address("LIMIT_MAP", r) != limit_map_address(0, r)) wrong++;
      if (bank_reg_address("LIMIT_MAP", 1, r) != limit_map_address(1, r)) wrong++;
    end
    if (field("IRQ.LIMIT") != 32'(1) << LIMIT_CAUSE) wrong++;
    if (wrong != 0) fail($sformatf("%0d trigger limit offsets of the header differ", wrong));
    else $display("tb: trigger limit registers of the header match the register map");
  endtask

  // Every LIMIT_* register, the counts and both banks' maps at their reset values
  task automatic limit_reset_expect(input string what, input int skip_burst = -1);
    limit_expect(what, LIMIT_CTRL_ADDRESS, 0);
    for (int b = 0; b < LIMIT_BUCKETS; b++) begin
      limit_expect(what, limit_period_address(b), 0);
      if (b != skip_burst) limit_expect(what, limit_burst_address(b), 0);
      limit_expect(what, limit_level_address(b), 0);
      limit_expect(what, limit_count_address(b), 0);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        limit_expect(what, limit_map_address(bank, r), LIMIT_MAP_RESET);
      end
    end
    limit_expect(what, LIMIT_IRQ_STATUS_ADDRESS, 0, 32'(1) << LIMIT_CAUSE);
  endtask

  // Reserved bits and a read-only LEVEL
  task automatic limit_register_fields();
    limit_write(limit_burst_address(4), 32'hFFFF_FFFF);
    limit_expect("reserved bits", limit_burst_address(4), LIMIT_BURST_MASK);
    limit_write(limit_period_address(4), 32'hFFFF_FFFF);
    limit_expect("a 32-bit period", limit_period_address(4), 32'hFFFF_FFFF);
    limit_write(LIMIT_CTRL_ADDRESS, 32'hFFFF_FF00);
    limit_expect("reserved bits", LIMIT_CTRL_ADDRESS, 0);
    limit_write(limit_level_address(4), 32'h0000_1234);
    limit_expect("a read-only LEVEL", limit_level_address(4), 0);
    limit_write(limit_map_address(1, 2), 32'h8888_8888);
    limit_expect("bank 1 map", limit_map_address(1, 2), 32'h8888_8888);
    limit_expect("bank 0 map", limit_map_address(0, 2), LIMIT_MAP_RESET);
    limit_write(limit_map_address(1, 2), LIMIT_MAP_RESET);
    limit_write(limit_burst_address(4), 0);
    limit_write(limit_period_address(4), 0);
    limit_reset_expect("after the field checks");
    $display("tb: trigger limit register fields checked");
  endtask

  // -------------------------------------------------------------------------
  // Planned traffic, writes and reads of one epoch

  task automatic limit_check_read(input int epoch, input longint anchor,
                                  input logic [CSR_ADDR_W-1:0] address, input logic [31:0] data,
                                  input longint ar_cycle);
    longint at;
    longint want;
    logic [31:0] mask;
    bit found;
    string name;
    int level_word;
    int count_word;
    at = ar_cycle + 1 - anchor;
    mask = '1;
    level_word = (int'(address) - int'(LIMIT_LEVEL_ADDRESS)) / 4;
    count_word = (int'(address) - int'(LIMIT_COUNTER_ADDRESS)) / 4;
    if (address >= LIMIT_LEVEL_ADDRESS && level_word < LIMIT_BUCKETS) begin
      name = $sformatf("LIMIT_LEVEL[%0d]", level_word);
      want = limit_line_at(LIMIT_LINE_LEVEL, epoch, level_word, at, found);
    end else if (address >= LIMIT_COUNTER_ADDRESS && count_word < LIMIT_BUCKETS) begin
      name = $sformatf("LIMIT_COUNT[%0d]", count_word);
      want = limit_line_at(LIMIT_LINE_COUNT, epoch, count_word, at, found);
    end else if (address == LIMIT_IRQ_STATUS_ADDRESS) begin
      name = "IRQ_STATUS.LIMIT";
      want = limit_line_at(LIMIT_LINE_CAUSE, epoch, 0, at, found) << LIMIT_CAUSE;
      mask = 32'(1) << LIMIT_CAUSE;
    end else if (address == LIMIT_CTRL_ADDRESS) begin
      name = "LIMIT_CTRL";
      want = limit_line_at(LIMIT_LINE_CTRL, epoch, 0, at, found);
    end else begin
      fail($sformatf("planned read of 0x%03h, which no timeline gives", address));
      return;
    end
    if (!found) begin
      fail($sformatf("%s read at cycle %0d of epoch %0d, outside the model's timeline", name, at,
                     epoch));
      return;
    end
    limit_reads_checked++;
    if ((data & mask) !== (32'(want) & mask)) begin
      limit_fail($sformatf("epoch %0d: %s reads %0d in cycle %0d (address handshake at %0d), the model has %0d",
                           epoch, name, data & mask, at, ar_cycle - anchor, 32'(want) & mask));
    end
  endtask

  task automatic limit_issue_writes(input int epoch, input longint anchor);
    foreach (limit_plan_writes[i]) begin
      limit_write_t w;
      logic [1:0] response;
      longint bvalid;
      w = limit_plan_writes[i];
      if (w.epoch != epoch) continue;

      // Post each request just ahead of its launch, so that the channel stays free for the
      // requests the testbench makes at run time between the planned ones
      while (cycle < anchor + w.cycle - limit_write_latency - LIMIT_POST_AHEAD) @(posedge clk);
      u_host.write(w.address, w.data, 4'hF, response, bvalid,
                   anchor + w.cycle - limit_write_latency);
      limit_writes_done++;
      if (response !== RESP_OKAY || bvalid != anchor + w.bvalid) begin
        limit_fail($sformatf("epoch %0d: write of 0x%08h to 0x%03h: BVALID in cycle %0d response %0d, planned %0d",
                             epoch, w.data, w.address, bvalid - anchor, response, w.bvalid));
      end
    end
  endtask

  task automatic limit_issue_reads(input int epoch, input longint anchor);
    foreach (limit_plan_reads[i]) begin
      logic [31:0] data;
      longint ar_cycle;
      longint rvalid_cycle;
      if (limit_plan_reads[i].epoch != epoch) continue;
      while (cycle < anchor + limit_plan_reads[i].cycle - LIMIT_POST_AHEAD) @(posedge clk);
      hist_read_at(limit_plan_reads[i].address, anchor + limit_plan_reads[i].cycle, data, ar_cycle,
                   rvalid_cycle);
      limit_check_read(epoch, anchor, limit_plan_reads[i].address, data, ar_cycle);
    end
  endtask

  task automatic limit_sink_windows(input int epoch, input longint anchor);
    string prefix;
    prefix = $sformatf("limit_epoch_%0d", epoch);
    for (int k = 0; k < mf({prefix, "_sink_windows"}); k++) begin
      while (cycle < anchor + mf($sformatf("%s_sink_%0d_from", prefix, k))) @(posedge clk);
      u_sink.set_mode(int'(mf($sformatf("%s_sink_%0d_mode", prefix, k))));
      while (cycle < anchor + mf($sformatf("%s_sink_%0d_to", prefix, k))) @(posedge clk);
      u_sink.set_mode(0);
    end
  endtask

  function automatic longint limit_action(input int epoch, input string name);
    string key;
    key = $sformatf("limit_epoch_%0d_%s", epoch, name);
    return manifest.exists(key) ? manifest[key] : -1;
  endfunction

  // Background load, bank 1's recipe and map and the arm, in the windows the plan leaves
  task automatic limit_shadow_action(input int epoch, input longint anchor);
    longint started;
    longint ended;
    longint next_seq;
    longint unused_cycle;
    longint swap_seq;
    int image;
    int bank;
    if (limit_action(epoch, "shadow_at") < 0) return;
    image = int'(limit_action(epoch, "shadow_image"));
    bank = int'(limit_action(epoch, "shadow_bank"));
    swap_seq = limit_action(epoch, "swap_seq");
    while (cycle < anchor + limit_action(epoch, "shadow_at") - 20) @(posedge clk);
    background_load_start(image, started);
    if (started > anchor + limit_action(epoch, "shadow_at") + 150) begin
      fail($sformatf("background load start at cycle %0d, after its window", started - anchor));
    end
    background_load_wait(image, 0, ended, bank);
    if (ended < anchor + limit_action(epoch, "tail_from")) begin
      fail($sformatf("background load ended in cycle %0d, before its window from %0d",
                     ended - anchor, limit_action(epoch, "tail_from")));
    end
    program_bank_config(int'(limit_action(epoch, "shadow_config")), bank);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      limit_write(limit_map_address(bank, r), 32'(limit_action(epoch, $sformatf("shadow_map_%0d", r))));
      limit_expect("bank 1 map", limit_map_address(bank, r),
                   32'(limit_action(epoch, $sformatf("shadow_map_%0d", r))));
    end
    read_next_seq(next_seq);
    if (next_seq + 4 > swap_seq) begin
      fail($sformatf("NEXT_SEQ %0d leaves no time to arm the swap at %0d", next_seq, swap_seq));
    end
    swap_arm(swap_seq, unused_cycle);
    if (cycle > anchor + limit_action(epoch, "shadow_done_by")) begin
      fail($sformatf("load, recipe and arm ended in cycle %0d, after the window to %0d",
                     cycle - anchor, limit_action(epoch, "shadow_done_by")));
    end
    $display("tb: epoch %0d: bank %0d loaded under traffic, swap armed for seq %0d, cycle %0d",
             epoch, bank, swap_seq, cycle - anchor);
  endtask

  // An arm at a planned cycle in a window free of planned writes
  task automatic limit_arm_action(input int epoch, input longint anchor);
    longint unused_cycle;
    if (limit_action(epoch, "arm_at") < 0) return;
    while (cycle < anchor + limit_action(epoch, "arm_at")) @(posedge clk);
    swap_arm(limit_action(epoch, "arm_seq"), unused_cycle);
    if (cycle > anchor + limit_action(epoch, "arm_by")) begin
      fail($sformatf("arm ended in cycle %0d, after the window to %0d", cycle - anchor,
                     limit_action(epoch, "arm_by")));
    end
  endtask

  // Reset between two triggers, then a write, a read and a first beat in the first cycle after
  // it
  task automatic limit_reset_action(input int epoch, input longint anchor);
    logic [31:0] data;
    logic [1:0] write_response;
    logic [1:0] read_response;
    longint bvalid_cycle;
    longint rvalid_cycle;
    longint first;
    int bucket;
    if (limit_action(epoch, "reset_at") < 0) return;
    bucket = int'(mf("limit_reset_bucket"));
    while (cycle < anchor + limit_action(epoch, "reset_at") - 1) @(posedge clk);
    $display("tb: epoch %0d: reset in cycle %0d with limited traffic running", epoch,
             cycle - anchor);
    apply_reset(4);
    first = cycle + 1;
    fork
      u_stream.play_segment(int'(mf("limit_reset_segment")), first);
      u_host.write(limit_burst_address(bucket), 32'(mf("limit_reset_burst")), 4'hF, write_response,
                   bvalid_cycle, first);
      u_host.read(LIMIT_CTRL_ADDRESS, data, read_response, rvalid_cycle, first);
    join
    if (write_response !== RESP_OKAY || read_response !== RESP_OKAY || data !== 0) begin
      fail($sformatf("LIMIT_BURST write and LIMIT_CTRL read in the first cycle after reset: write %0d, read %0d 0x%08h",
                     write_response, read_response, data));
    end
    if (u_sb.first_cycle_of(int'(mf("limit_reset_index"))) != first) begin
      fail("feature beat in the first cycle after reset was not taken");
    end
    $display("tb: LIMIT_BURST[%0d] written, LIMIT_CTRL read and a first beat in the first cycle after reset, cycle %0d",
             bucket, first);
  endtask

  // Triggers of the epoch at their planned cycles, first beats at theirs
  task automatic limit_check_epoch(input int epoch, input longint anchor);
    longint planned[$];
    longint seen[$];
    int wrong;
    foreach (limit_event_epoch[index]) begin
      if (limit_event_epoch[index] != epoch || limit_event_trigger[index] < 0) continue;
      planned.push_back(anchor + limit_event_trigger[index]);
      if (u_sb.first_cycle_of(index) != anchor + limit_event_first[index]) begin
        limit_fail($sformatf("event %0d: first beat in cycle %0d of epoch %0d, planned %0d", index,
                             u_sb.first_cycle_of(index) - anchor, epoch,
                             limit_event_first[index]));
      end
    end
    planned.sort();
    foreach (limit_trig_cycle[k]) begin
      if (limit_trig_cycle[k] >= anchor
          && limit_trig_cycle[k] <= anchor + mf($sformatf("limit_epoch_%0d_end", epoch))) begin
        seen.push_back(limit_trig_cycle[k]);
      end
    end
    wrong = 0;
    if (seen.size() != planned.size()) begin
      limit_fail($sformatf("epoch %0d: %0d triggers, %0d planned", epoch, seen.size(),
                           planned.size()));
    end
    for (int k = 0; k < seen.size() && k < planned.size(); k++) begin
      if (seen[k] != planned[k]) begin
        if (wrong == 0) begin
          limit_fail($sformatf("epoch %0d: trigger %0d in cycle %0d, planned %0d", epoch, k,
                               seen[k] - anchor, planned[k] - anchor));
        end
        wrong++;
      end
    end
    $display("tb: epoch %0d: %0d triggers at their planned cycles, %0d not", epoch,
             seen.size() - wrong, wrong);
  endtask

  task automatic limit_epoch(input int epoch);
    longint anchor;
    longint segment;
    string prefix;
    prefix = $sformatf("limit_epoch_%0d", epoch);
    segment = mf({prefix, "_segment"});
    anchor = cycle + mf({prefix, "_lead"});
    $display("tb: limit epoch %0d from cycle %0d, %0d events", epoch, anchor,
             mf({prefix, "_events"}));
    fork
      if (segment >= 0) u_stream.play_segment(int'(segment), anchor + mf({prefix, "_first_beat"}));
      limit_issue_writes(epoch, anchor);
      limit_issue_reads(epoch, anchor);
      limit_sink_windows(epoch, anchor);
      limit_shadow_action(epoch, anchor);
      limit_arm_action(epoch, anchor);
      limit_reset_action(epoch, anchor);
    join
    wait_decided();
    limit_check_epoch(epoch, anchor);
  endtask

  // -------------------------------------------------------------------------
  // Cause and interrupt at the end, then the counts

  task automatic limit_irq_check(input bit cause);
    logic [31:0] data;
    reg_read("IRQ_STATUS", data);
    if (data[LIMIT_CAUSE] !== cause) begin
      fail($sformatf("IRQ_STATUS 0x%08h, the model has the LIMIT cause %0d", data, cause));
    end
    if (!cause) return;
    reg_write("IRQ_ENABLE", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR") | field("IRQ.LIMIT"));
    wait_cycles(3);
    if (irq !== 1'b1) fail("o_irq low with the LIMIT cause pending and enabled");
    reg_write("IRQ_STATUS", field("IRQ.LIMIT"));
    wait_cycles(3);
    if (irq !== 1'b0) fail("o_irq high after the LIMIT cause was cleared");
    reg_write("IRQ_ENABLE", field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    $display("tb: LIMIT cause set, o_irq follows its enable and clear");
  endtask

  task automatic limit_final();
    bit found;
    int last;
    longint end_cycle;
    longint total;
    last = int'(mf("limit_epochs")) - 1;
    end_cycle = mf($sformatf("limit_epoch_%0d_end", last));
    limit_irq_check(limit_line_at(LIMIT_LINE_CAUSE, last, 0, end_cycle, found) != 0);
    total = 0;
    for (int b = 0; b < LIMIT_BUCKETS; b++) begin
      longint want;
      want = limit_line_at(LIMIT_LINE_COUNT, last, b, end_cycle, found);
      reg_expect("COUNTER", 32'(want), LIMIT_COUNTER_FIRST + b);
      total += want;
    end
    $display("tb: %0d limited triggers seen, the model has %0d, %0d planned writes, %0d reads checked against the model",
             limit_limited_seen, mf("limit_limited"), limit_writes_done, limit_reads_checked);
    if (limit_limited_seen != mf("limit_limited")) begin
      fail($sformatf("%0d limited triggers, the model has %0d", limit_limited_seen,
                     mf("limit_limited")));
    end
    if (mf("limit_limited") == 0) fail("the plan limits no decision");
    compare_generator_totals = 0;
    final_checks();
  endtask

  task automatic limit_start();
    bringup();
    limit_check_map();
    limit_load_plan();
    measure_write_latency(limit_write_latency);
  endtask

  // -------------------------------------------------------------------------
  // Tests

  task automatic test_limit_full_rate();
    limit_start();
    limit_reset_expect("after reset");
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    limit_epoch(0);
    limit_final();
    check_no_loss();
    check_swap_point(mf("limit_swap_seq"), 1);
    $display("tb: %0d events in bank 0 and %0d in bank 1, %0d records dropped under stalls",
             u_sb.accepted_in_bank(0), u_sb.accepted_in_bank(1), u_sb.drops);
    if (u_sb.drops == 0) fail("no record was dropped, so the stalls did not reach the records");
  endtask

  task automatic test_limit_writes();
    longint started;
    longint ended;
    longint unused_cycle;
    longint next_seq;
    limit_start();
    limit_register_fields();
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    limit_epoch(0);

    // Bank 1 in the background with no traffic, its recipe and map, and the swap armed
    background_load_start(int'(mf("limit_bank1_image")), started);
    background_load_wait(int'(mf("limit_bank1_image")), 0, ended, 1);
    program_bank_config(int'(mf("limit_bank1_config")), 1);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      limit_write(limit_map_address(1, r), 32'(mf($sformatf("limit_bank1_map_%0d", r))));
    end
    read_next_seq(next_seq);
    if (next_seq + 60 != mf("limit_epoch_1_first_swap_seq")) begin
      fail($sformatf("NEXT_SEQ %0d, the plan swaps 60 events later at %0d", next_seq,
                     mf("limit_epoch_1_first_swap_seq")));
    end
    swap_arm(mf("limit_epoch_1_first_swap_seq"), unused_cycle);
    limit_epoch(1);
    check_swap_point(mf("limit_epoch_1_first_swap_seq"), 1);
    check_swap_point(mf("limit_epoch_1_arm_seq"), 0);
    limit_final();
  endtask

  task automatic test_limit_reset();
    int bucket;
    bucket = int'(mf("limit_reset_bucket"));
    limit_start();
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    limit_epoch(0);

    // Reset values, the map at identity, the first cycle's BURST write, no bank valid
    limit_reset_expect("after reset", bucket);
    limit_expect("LIMIT_BURST written after reset", limit_burst_address(bucket),
                 32'(mf("limit_reset_burst")));
    reg_expect("STATUS", 0);
    reg_expect("COUNTER", 1, COUNTER_REJECTED);
    reg_expect("COUNTER", 0, COUNTER_ACCEPTED);

    // Limits from reset after a load
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    program_config(0);
    load(0);
    limit_epoch(1);
    limit_final();
  endtask

  // -------------------------------------------------------------------------
  // LIMIT_COUNT of every bucket at its limit

  localparam logic [31:0] LIMIT_COUNT_MAX = 32'hFFFF_FFFF;

  // LIMIT_COUNT after increments from a value, saturating at its limit
  function automatic logic [31:0] limit_count_after(input logic [31:0] value, input int steps);
    longint sum;
    sum = longint'(value) + longint'(steps);
    return (sum > longint'(LIMIT_COUNT_MAX)) ? LIMIT_COUNT_MAX : 32'(sum);
  endfunction

  function automatic int limit_counter_segment(input int bucket, input int case_index);
    return int'(mf("limit_counters_segment")) + bucket * int'(mf("limit_counters_cases"))
        + case_index;
  endfunction

  // Play one limited decision of a bucket with its first beat at a cycle, optionally with a
  // LIMIT_COUNT read whose address handshake is at a cycle; returns the trigger cycle and the
  // read data
  task automatic limit_counter_case(input int bucket, input int case_index, input longint first,
                                    input longint read_at, output longint trigger,
                                    output logic [31:0] data);
    int segment;
    int seen;
    longint ar_cycle;
    longint rvalid_cycle;
    segment = limit_counter_segment(bucket, case_index);
    trigger = first + BEATS_PER_EVENT - 1 + SPEC_LATENCY;
    data = 'x;
    seen = limit_trig_cycle.size();
    fork
      u_stream.play_segment(segment, first);
      if (read_at >= 0) begin
        hist_read_at(limit_count_address(bucket), read_at, data, ar_cycle, rvalid_cycle);
        if (ar_cycle != read_at) begin
          fail($sformatf("LIMIT_COUNT[%0d] read handshake in cycle %0d, planned %0d", bucket,
                         ar_cycle, read_at));
        end
      end
    join
    wait_decided();
    wait_cycles(4);
    if (u_sb.first_cycle_of(segment_first(segment)) != first) begin
      fail($sformatf("bucket %0d case %0d: first beat in cycle %0d, planned %0d", bucket,
                     case_index, u_sb.first_cycle_of(segment_first(segment)), first));
    end
    if (limit_trig_cycle.size() != seen + 1 || limit_trig_cycle[$] != trigger) begin
      fail($sformatf("bucket %0d case %0d: %0d triggers, the last in cycle %0d, planned one in %0d",
                     bucket, case_index, limit_trig_cycle.size() - seen, limit_trig_cycle[$],
                     trigger));
    end
  endtask

  task automatic limit_counter_expect(input string what, input int bucket,
                                      input logic [31:0] value);
    logic [31:0] data;
    reg_read("COUNTER", data, LIMIT_COUNTER_FIRST + bucket);
    $display("tb: LIMIT_COUNT[%0d] %s: 0x%08h", bucket, what, data);
    if (data !== value) begin
      fail($sformatf("LIMIT_COUNT[%0d] %s reads 0x%08h, expected 0x%08h", bucket, what, data,
                     value));
    end
  endtask

  // Every LIMIT_COUNT but one's reads 0
  task automatic limit_counters_others(input string what, input int bucket);
    logic [31:0] data;
    int wrong;
    wrong = 0;
    for (int b = 0; b < LIMIT_BUCKETS; b++) begin
      if (b == bucket) continue;
      reg_read("COUNTER", data, LIMIT_COUNTER_FIRST + b);
      if (data !== 0) begin
        fail($sformatf("LIMIT_COUNT[%0d] %s of bucket %0d reads 0x%08h, expected 0", b, what,
                       bucket, data));
        wrong++;
      end
    end
    $display("tb: the other LIMIT_COUNT %s of bucket %0d: %0d not 0", what, bucket, wrong);
  endtask

  task automatic test_limit_counters();
    int latency;
    int index;
    int case_index;
    longint first;
    longint trigger;
    longint target;
    logic [31:0] data;
    logic [31:0] expected;
    limit_start();
    program_config(0);
    load(0);
    u_host.max_delay = 0;
    latency = limit_write_latency;

    // Burst and period 0 after reset: every bucket empty once enabled
    limit_write(LIMIT_CTRL_ADDRESS, 32'h0000_00FF);
    for (int b = 0; b < LIMIT_BUCKETS; b++) limit_expect("enabled", limit_level_address(b), 0);

    for (int bucket = 0; bucket < LIMIT_BUCKETS; bucket++) begin
      index = LIMIT_COUNTER_FIRST + bucket;
      limit_write(limit_map_address(0, bucket % NUM_REGIONS),
                  32'(mf($sformatf("limit_counters_map_%0d", bucket))));

      // Shown from the cycle after the trigger: a read of cycle T sees the old count, one of
      // cycle T + 1 the new
      case_index = 0;
      wait_cycles(10);
      first = cycle + 20;
      limit_counter_case(bucket, case_index, first, first + BEATS_PER_EVENT - 2 + SPEC_LATENCY,
                         trigger, data);
      if (data !== 0) begin
        fail($sformatf("LIMIT_COUNT[%0d] read in the trigger cycle %0d: 0x%08h, expected 0",
                       bucket, trigger, data));
      end
      limit_counter_expect("after one limited decision", bucket, 1);
      case_index++;
      wait_cycles(10);
      first = cycle + 20;
      limit_counter_case(bucket, case_index, first, first + BEATS_PER_EVENT - 1 + SPEC_LATENCY,
                         trigger, data);
      if (data !== 2) begin
        fail($sformatf("LIMIT_COUNT[%0d] read in the cycle after the trigger %0d: 0x%08h, expected 2",
                       bucket, trigger, data));
      end
      case_index++;

      // Up to the limit and past it
      counter_deposit(index, LIMIT_COUNT_MAX - 1);
      limit_counter_expect("deposited", bucket, LIMIT_COUNT_MAX - 1);
      for (int step = 1; step <= 3; step++) begin
        wait_cycles(10);
        limit_counter_case(bucket, case_index, cycle + 20, -1, trigger, data);
        case_index++;
        limit_counter_expect($sformatf("after %0d limited decisions from 0xFFFFFFFE", step),
                             bucket, limit_count_after(LIMIT_COUNT_MAX - 1, step));
      end
      limit_counters_others("beside the limit", bucket);

      // Clear at the limit
      counter_deposit(index, LIMIT_COUNT_MAX);
      reg_write("COUNT_CLEAR", 32'h1 << index);
      limit_counter_expect("cleared at the limit", bucket, 0);

      // Clear at the limit one cycle before, in and after the first cycle that shows an
      // increment. The increment survives a clear up to and including that cycle.
      for (int offset = -1; offset <= 1; offset++) begin
        counter_deposit(index, LIMIT_COUNT_MAX);
        wait_cycles(10);
        first = cycle + 20 + latency;
        trigger = first + BEATS_PER_EVENT - 1 + SPEC_LATENCY;
        target = trigger + 1 + offset;
        fork
          limit_counter_case(bucket, case_index, first, -1, trigger, data);
          reg_write("COUNT_CLEAR", 32'h1 << index, -1, -1, target - latency);
        join
        case_index++;
        if (last_bvalid != target) begin
          fail($sformatf("COUNT_CLEAR BVALID at cycle %0d, planned %0d", last_bvalid, target));
        end
        expected = (offset <= 0) ? 32'd1 : 32'd0;
        limit_counter_expect($sformatf("cleared %0d cycles from the first cycle of an increment",
                                       offset), bucket, expected);
      end
      limit_counters_others("after the clears", bucket);
      if (case_index != mf("limit_counters_cases")) begin
        fail($sformatf("bucket %0d played %0d cases, the plan has %0d", bucket, case_index,
                       mf("limit_counters_cases")));
      end
      $display("tb: LIMIT_COUNT[%0d] saturates at 0x%08h and clears around an increment", bucket,
               LIMIT_COUNT_MAX);
    end

    // Nothing left in the buckets, the cause set by the limited decisions
    for (int b = 0; b < LIMIT_BUCKETS; b++) limit_expect("at the end", limit_level_address(b), 0);
    limit_irq_check(1);
    $display("tb: %0d limited triggers seen, the model has %0d", limit_limited_seen,
             mf("limit_limited"));
    if (limit_limited_seen != mf("limit_limited")) begin
      fail($sformatf("%0d limited triggers, the model has %0d", limit_limited_seen,
                     mf("limit_limited")));
    end
    compare_generator_totals = 0;
    final_checks();
  endtask

  task automatic run_limit_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "limit_full_rate": test_limit_full_rate();
      "limit_writes": test_limit_writes();
      "limit_reset": test_limit_reset();
      "limit_counters": test_limit_counters();
      default: found = 1'b0;
    endcase
  endtask
