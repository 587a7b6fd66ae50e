  // One-cycle reset tests

  localparam int SHORT_PLAN_AHEAD = 24;
  localparam int SHORT_FIRST_CYCLE = 2;
  localparam int SHORT_CASES = 2;
  localparam int SHORT_WRITE_GUARD = 40;
  localparam int SHORT_ACCESS_GUARD = 40;
  localparam int SHORT_POST_AHEAD = 4;
  localparam int SHORT_SWAP_AHEAD = 40;
  localparam int FEATURES_LEAD = 60;
  localparam int SHORT_SHADOW_AHEAD = 80;

  // Edges that sampled i_rst_n low, and triggers outside reset
  int short_low_edges = 0;
  longint short_low_edge = -1;
  longint short_trig_cycle[$];

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      short_low_edges++;
      short_low_edge = cycle;
    end else if (trig_valid === 1'b1) begin
      short_trig_cycle.push_back(cycle);
    end
  end

  // Triggers seen in cycles from low up to but not including high
  function automatic int short_triggers(input longint low, input longint high);
    int count;
    count = 0;
    foreach (short_trig_cycle[k]) begin
      if (short_trig_cycle[k] >= low && short_trig_cycle[k] < high) count++;
    end
    return count;
  endfunction

  // Drive i_rst_n low for the edge of cycle at alone; returns at that edge
  task automatic short_reset(input string what, input longint at);
    @(posedge clk);
    while (cycle < at - 1) @(posedge clk);
    if (cycle != at - 1) begin
      fail($sformatf("%s: reset planned for cycle %0d, the bench got there at %0d", what, at,
                     cycle + 1));
    end
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    $display("tb: %s: i_rst_n low for the edge of cycle %0d alone", what, at);
  endtask

  // HIST_STATUS read in the first cycle after the reset, then the reset edges counted
  task automatic short_first_cycle(input string what, input longint at, input int edges_before);
    logic [31:0] data;
    longint ar_cycle;
    longint rvalid_cycle;
    hist_read_at(reg_address("HIST_STATUS"), at + SHORT_FIRST_CYCLE, data, ar_cycle,
                 rvalid_cycle);
    if (ar_cycle != at + SHORT_FIRST_CYCLE) begin
      fail($sformatf("%s: HIST_STATUS address taken in cycle %0d, the first after reset is %0d",
                     what, ar_cycle, at + SHORT_FIRST_CYCLE));
    end
    if (data !== HIST_CLEARING) begin
      fail($sformatf("%s: HIST_STATUS 0x%08h in the first cycle after reset, expected CLEARING",
                     what, data));
    end
    if (short_low_edges != edges_before + 1 || short_low_edge != at) begin
      fail($sformatf("%s: %0d edges sampled i_rst_n low, the last in cycle %0d, planned one in %0d",
                     what, short_low_edges - edges_before, short_low_edge, at));
    end
  endtask

  // Every register that the tests touch at its reset value, then the load causes enabled
  task automatic short_reset_values(input string what);
    reg_expect("CTRL", 0);
    reg_expect("STATUS", 0);
    reg_expect("LOAD_STATUS", 0);
    reg_expect("IRQ_STATUS", 0);
    reg_expect("IRQ_ENABLE", 0);
    reg_expect("UE_STATUS", 0);
    reg_expect("CE_STATUS", 0);
    reg_expect("SCRUB_LOG_STATUS", 0);
    reg_expect("SCRUB_CTRL", 0);
    reg_expect("SCRUB_STATUS", 0);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      reg_expect("SCRUB_POSITION", 0, e);
      reg_expect("SCRUB_SWEEPS", 0, e);
    end
    reg_expect("ECC_INJECT_STATUS", INJECT_IDLE);
    for (int i = 0; i < COUNTERS; i++) reg_expect("COUNTER", 0, i);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_expect("CLASS_EN", 32'hFF, r);
      reg_expect("CODE", 0, r);
      reg_expect("THRESH", 0, r, r);
      bank_reg_expect("CLASS_EN", 1, 32'hFF, r);
      bank_reg_expect("CODE", 1, 0, r);
    end
    reg_expect("NEXT_SEQ", 0);
    reg_expect("SWAP_SEQ", 0);
    reg_expect("SWAP_STATUS", 0);
    reg_expect("SWAP_LAST_SEQ", 0);
    reg_expect("FENCE_CTRL", 0);
    reg_expect("FENCE_STATUS", 0);
    reg_expect("COPY_STATUS", 0);
    reg_expect("HIST_CTRL", HIST_CTRL_RESET);
    reg_expect("HIST_EVENTS", 0);
    reg_expect("HIST_PAGE", 0);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      reg_expect("HIST_BASE", 0, r);
      reg_expect("HIST_SHIFT", 0, r);
    end
    limit_reset_expect(what);
    ch2_reset_values(what);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
    $display("tb: %s: registers at their reset values", what);
  endtask

  // -------------------------------------------------------------------------
  // Histogram updates across a one-cycle reset

  // Four events from a planned first beat, i_rst_n low for one cycle at an offset from the
  // first event's eighth beat, and what the reset leaves
  task automatic short_hist_run(input string what, input int segment, input logic [31:0] ctrl,
                                input longint offset);
    longint first;
    longint eighth;
    longint at;
    int edges;
    int want;
    reg_write("HIST_CTRL", ctrl);
    hist_clear_wait(what, last_bvalid);
    first = cycle + SHORT_PLAN_AHEAD;
    eighth = first + BEATS_PER_EVENT - 1;
    at = eighth + offset;
    edges = short_low_edges;
    fork
      u_stream.play_segment(segment, first);
      begin
        short_reset(what, at);
        short_first_cycle(what, at, edges);
      end
    join
    if (u_sb.first_cycle_of(segment_first(segment)) != first) begin
      fail($sformatf("%s: first beat in cycle %0d, planned %0d", what,
                     u_sb.first_cycle_of(segment_first(segment)), first));
    end

    // Triggers of the events whose trigger came before the reset edge, at L
    want = 0;
    for (int k = 0; k < segment_events(segment); k++) begin
      longint trigger;
      trigger = eighth + longint'(EVENT_SLOT_CYCLES * k) + SPEC_LATENCY;
      if (trigger >= at) continue;
      want++;
      if (short_triggers(trigger, trigger + 1) != 1) begin
        fail($sformatf("%s: no trigger of event %0d in cycle %0d", what, k, trigger));
      end
    end
    if (short_triggers(first, at) != want) begin
      fail($sformatf("%s: %0d triggers before the reset, expected %0d", what,
                     short_triggers(first, at), want));
    end
    if (short_triggers(at, cycle + 1) != 0) begin
      fail($sformatf("%s: %0d triggers after the reset", what, short_triggers(at, cycle + 1)));
    end
    $display("tb: %s: reset in cycle %0d, %0d cycles after the first eighth beat, %0d triggers before it",
             what, at, offset, want);
  endtask

  // What the reset leaves that the next run relies on
  task automatic short_hist_after(input string what);
    reg_expect("STATUS", 0);
    reg_expect("HIST_CTRL", HIST_CTRL_RESET);
    reg_expect("HIST_EVENTS", 0);
    reg_expect("COUNTER", 0, COUNTER_ACCEPTED);
    enable_irq(field("IRQ.LOAD_DONE") | field("IRQ.LOAD_ERR"));
  endtask

  // Load, clear and enable, traffic, then every bin against the model
  task automatic short_hist_check(input string what, input int window, input int segment);
    longint n;
    load(0);
    hist_program(what, window);
    play(segment);
    wait_decided();
    hist_disable(n);
    hist_compare(what, $sformatf("%0d", window));
  endtask

  task automatic test_hist_reset_short();
    bringup();
    hist_check_map();
    compare_generator_totals = 0;

    // The first cases, with HIST_CTRL 0x131 and 0x133
    for (int k = 0; k < SHORT_CASES; k++) begin
      string what;
      logic [31:0] ctrl;
      ctrl = 32'(mf($sformatf("short_case_%0d_ctrl", k)));
      what = $sformatf("HIST_CTRL 0x%03h, reset %0d cycles after the first trigger", ctrl,
                       mf("short_case_offset") - SPEC_LATENCY);
      load(0);
      short_hist_run(what, int'(mf($sformatf("short_case_%0d_segment", k))), ctrl,
                     mf("short_case_offset"));
      short_reset_values(what);
      short_hist_check(what, k, int'(mf($sformatf("short_check_%0d_segment", k))));
    end

    // A reset at every offset through the first event's walk and histogram update
    for (int k = 0; k < mf("short_runs"); k++) begin
      string what;
      string prefix;
      logic [31:0] ctrl;
      longint offset;
      prefix = $sformatf("short_run_%0d_", k);
      ctrl = 32'(mf({prefix, "ctrl"}));
      offset = mf({prefix, "offset"});
      what = $sformatf("HIST_CTRL 0x%03h, offset %0d", ctrl, offset);
      load(0);
      short_hist_run(what, int'(mf({prefix, "segment"})), ctrl, offset);
      short_hist_after(what);
    end
    short_hist_check("after the offsets", 2, int'(mf("short_loop_check_segment")));
    final_checks();
  endtask

  // -------------------------------------------------------------------------
  // Every feature running across one-cycle resets

  typedef struct {
    int round_index;
    longint at;
    logic [CSR_ADDR_W-1:0] address;
    logic [31:0] data;
  } features_write_t;

  features_write_t features_plan[$];
  int features_write_latency = 0;
  bit features_armed = 0;
  int features_writes_made = 0;
  int features_arms = 0;

  function automatic longint features_arg(input int round_index, input string name);
    return mf($sformatf("features_%0d_%s", round_index, name));
  endfunction

  // An access that starts now ends well before the reset edge, or there is none
  function automatic bit features_in_time(input longint reset_edge, input longint at,
                                          input int guard);
    return reset_edge < 0 || at + guard < reset_edge;
  endfunction

  task automatic features_load_plan();
    int file;
    string path;
    path = {directory, "/reset_writes.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb: cannot open %s", path);
    while (1) begin
      features_write_t w;
      longint address;
      longint data;
      if ($fscanf(file, "%d %d %d %d", w.round_index, w.at, address, data) != 4) break;
      w.address = CSR_ADDR_W'(address);
      w.data = 32'(data);
      features_plan.push_back(w);
    end
    $fclose(file);
    $display("tb: %0d planned writes in %0d rounds", features_plan.size(), mf("features_rounds"));
  endtask

  // Setup, fence and unfence writes of a round at their planned BVALID cycles
  task automatic features_writes(input int round_index, input longint anchor,
                                 input longint reset_edge);
    foreach (features_plan[i]) begin
      features_write_t w;
      logic [1:0] response;
      longint bvalid;
      w = features_plan[i];
      if (w.round_index != round_index) continue;
      if (!features_in_time(reset_edge, anchor + w.at, SHORT_WRITE_GUARD)) break;
      while (cycle < anchor + w.at - features_write_latency - SHORT_POST_AHEAD) @(posedge clk);
      u_host.write(w.address, w.data, 4'hF, response, bvalid,
                   anchor + w.at - features_write_latency);
      features_writes_made++;
      if (response !== RESP_OKAY || bvalid != anchor + w.at) begin
        fail($sformatf("round %0d: write of 0x%08h to 0x%03h: BVALID in cycle %0d response %0d, planned %0d",
                       round_index, w.data, w.address, bvalid - anchor, response, w.at));
      end
    end
  endtask

  // Background load of bank 1 under traffic, its end, and the arm of the swap, each step only
  // while it ends before the reset
  task automatic features_shadow(input int round_index, input longint anchor,
                                 input longint reset_edge);
    longint at;
    longint swap_seq;
    longint next_seq;
    longint waited;
    logic [31:0] data;
    int image;
    at = anchor + features_arg(round_index, "bg_at");
    swap_seq = features_arg(round_index, "swap_seq");
    image = int'(mf("features_image_b"));
    if (!features_in_time(reset_edge, at, SHORT_WRITE_GUARD)) return;
    while (cycle < at - SHORT_SHADOW_AHEAD) @(posedge clk);
    load_address(image);
    reg_write("LOAD_CTRL", field("LOAD_CTRL.SHADOW"), -1, -1, at - features_write_latency);
    if (last_bvalid != at) begin
      fail($sformatf("round %0d: background load start BVALID in cycle %0d, planned %0d",
                     round_index, last_bvalid - anchor, at - anchor));
    end

    // The end, unless the reset comes first
    waited = 0;
    while (irq !== 1'b1 && features_in_time(reset_edge, cycle, SHORT_ACCESS_GUARD)
           && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (irq !== 1'b1) begin
      if (reset_edge < 0) fail($sformatf("round %0d: background load did not end", round_index));
      else $display("tb: round %0d: background load cut by the reset", round_index);
      return;
    end
    $display("tb: round %0d: background load ended in cycle %0d, %0d cycles after its start",
             round_index, cycle - anchor, cycle - at);
    if (!features_in_time(reset_edge, cycle, 2 * SHORT_ACCESS_GUARD)) return;
    reg_read("IRQ_STATUS", data);
    if ((data & load_causes()) != field("IRQ.LOAD_DONE")) begin
      fail($sformatf("round %0d: background load ended with IRQ_STATUS 0x%08h", round_index,
                     data));
    end
    reg_write("IRQ_STATUS", load_causes());
    if (!features_in_time(reset_edge, cycle, SHORT_ACCESS_GUARD)) return;
    reg_read("LOAD_STATUS", data);
    if (field_get(data, "LOAD_STATUS.DONE") != 1 || field_get(data, "LOAD_STATUS.BANK") != 1
        || field_get(data, "LOAD_STATUS.ERR_CODE") != 0) begin
      fail($sformatf("round %0d: LOAD_STATUS 0x%08h after the background load of bank 1",
                     round_index, data));
    end

    // Arm the swap for its planned sequence number
    if (!features_in_time(reset_edge, cycle, 2 * SHORT_ACCESS_GUARD)) return;
    read_next_seq(next_seq);
    if (next_seq + SHORT_SWAP_AHEAD > swap_seq) begin
      fail($sformatf("round %0d: NEXT_SEQ %0d leaves no time to arm the swap at %0d", round_index,
                     next_seq, swap_seq));
    end
    reg_write("SWAP_SEQ", 32'(swap_seq));
    if (!features_in_time(reset_edge, cycle, SHORT_ACCESS_GUARD)) return;
    reg_write("SWAP_CTRL", field("SWAP_CTRL.ARM"));
    features_armed = 1;
    features_arms++;
    $display("tb: round %0d: swap armed for seq %0d in cycle %0d, NEXT_SEQ %0d", round_index,
             swap_seq, last_bvalid - anchor, next_seq);
    while (cycle < last_bvalid + 4) @(posedge clk);
    if (!features_in_time(reset_edge, cycle, SHORT_ACCESS_GUARD)) return;
    reg_read("SWAP_STATUS", data);
    if (field_get(data, "SWAP_STATUS.ARMED") != 1 || field_get(data, "SWAP_STATUS.REFUSED") != 0)
    begin
      fail($sformatf("round %0d: SWAP_STATUS 0x%08h after the arm", round_index, data));
    end
  endtask

  // Record sink stalls in the round's windows, up to the reset
  task automatic features_sink(input int round_index, input longint anchor,
                               input longint reset_edge);
    for (int k = 0; k < features_arg(round_index, "sink_windows"); k++) begin
      longint from;
      longint to;
      from = anchor + features_arg(round_index, $sformatf("sink_%0d_from", k));
      to = anchor + features_arg(round_index, $sformatf("sink_%0d_to", k));
      if (reset_edge >= 0 && from >= reset_edge) break;
      while (cycle < from) @(posedge clk);
      u_sink.set_mode(int'(features_arg(round_index, $sformatf("sink_%0d_mode", k))));
      while (cycle < to && (reset_edge < 0 || cycle < reset_edge)) @(posedge clk);
      u_sink.set_mode(0);
    end
  endtask

  task automatic features_reset(input string what, input longint at);
    int edges;
    edges = short_low_edges;
    short_reset(what, at);
    short_first_cycle(what, at, edges);
  endtask

  // Checks of the last round, which ends without a reset
  task automatic features_last_checks(input int round_index, input longint anchor);
    longint n;
    longint swap_seq;
    int index;
    bit moved;
    logic [31:0] data;
    swap_seq = features_arg(round_index, "swap_seq");
    index = segment_first(int'(features_arg(round_index, "segment"))) + int'(swap_seq);
    if (u_sb.seq_of(index) != swap_seq || u_sb.bank_of(index) != 1
        || u_sb.bank_of(index - 1) != 0) begin
      fail($sformatf("swap at seq %0d: event %0d has seq %0d in bank %0d after bank %0d",
                     swap_seq, index, u_sb.seq_of(index), u_sb.bank_of(index),
                     u_sb.bank_of(index - 1)));
    end
    reg_read("SWAP_STATUS", data);
    if (field_get(data, "SWAP_STATUS.DONE") != 1 || field_get(data, "SWAP_STATUS.ARMED") != 0)
    begin
      fail($sformatf("SWAP_STATUS 0x%08h after the swap at seq %0d", data, swap_seq));
    end
    reg_expect("SWAP_LAST_SEQ", 32'(swap_seq));
    reg_read("STATUS", data);
    if (field_get(data, "STATUS.ACTIVE_BANK") != 1 || field_get(data, "STATUS.BANK_VALID") != 3)
    begin
      fail($sformatf("STATUS 0x%08h after the swap", data));
    end
    reg_expect("FENCE_CTRL", 0);
    reg_expect("FENCE_STATUS", 0, -1, -1, field("FENCE_STATUS.REFUSED"));

    // Histograms, bucket counts and the second channel's counters against the model
    hist_disable(n);
    reg_expect("HIST_CTRL", 32'(mf("features_hist_ctrl")) & ~HIST_ENABLE);
    hist_compare("last round", "features");
    for (int b = 0; b < LIMIT_BUCKETS; b++) begin
      reg_expect("COUNTER", 32'(mf($sformatf("features_limit_count_%0d", b))),
                 LIMIT_COUNTER_FIRST + b);
    end
    for (int i = 0; i < CH2_COUNTERS; i++) begin
      reg_expect("COUNTER", 32'(mf({"features_ch2_", ch2_counter_name(i)})), CH2_COUNTER_FIRST + i);
    end
    $display("tb: last round: %0d limited decisions, %0d ch2 records matched, %0d missed",
             mf("features_limited"), mf("features_ch2_matched"), mf("features_ch2_missed"));

    // The scrub has been reading
    moved = 0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      reg_read("SCRUB_POSITION", data, e);
      moved |= (data != 0);
      reg_read("SCRUB_SWEEPS", data, e);
      moved |= (data != 0);
    end
    if (!moved) fail("the scrub made no read in the last round");
  endtask

  task automatic features_round(input int round_index);
    string what;
    longint anchor;
    longint reset_edge;
    longint reset_at;
    int decided;
    what = $sformatf("round %0d", round_index);
    reset_at = features_arg(round_index, "reset_at");
    decided = int'(features_arg(round_index, "decided"));

    // Bank 0's recipe and image, bank 1's recipe
    u_sink.set_mode(0);
    program_config(int'(mf("features_config_a")));
    program_bank_config(int'(mf("features_config_b")), 1);
    load(int'(mf("features_image_a")));
    features_armed = 0;
    anchor = cycle + FEATURES_LEAD;
    reset_edge = (reset_at >= 0) ? anchor + reset_at : -1;
    $display("tb: %s from cycle %0d, %0d events, %s", what, anchor,
             segment_events(int'(features_arg(round_index, "segment"))),
             (reset_at >= 0) ? $sformatf("one-cycle reset in cycle %0d", reset_at)
                             : "no reset");
    fork
      u_stream.play_segment(int'(features_arg(round_index, "segment")),
                            anchor + features_arg(round_index, "first_beat"));
      u_ch2_stream.play_segment(round_index, anchor + features_arg(round_index, "rec_first"));
      features_writes(round_index, anchor, reset_edge);
      features_shadow(round_index, anchor, reset_edge);
      features_sink(round_index, anchor, reset_edge);
      if (reset_edge >= 0) features_reset(what, reset_edge);
    join
    u_sink.set_mode(0);

    if (reset_edge >= 0) begin
      // The swap was armed when the reset comes after the event that takes it
      if (reset_at > features_arg(round_index, "swap_decide") && !features_armed) begin
        fail($sformatf("%s: the swap was not armed before the reset", what));
      end
      if (short_triggers(anchor, reset_edge) != decided) begin
        fail($sformatf("%s: %0d triggers before the reset, the model has %0d", what,
                       short_triggers(anchor, reset_edge), decided));
      end
      $display("tb: %s: %0d triggers before the reset, swap %0s", what, decided,
               features_armed ? "armed" : "not armed");
      short_reset_values(what);
    end else begin
      wait_decided();
      if (short_triggers(anchor, cycle + 1) != decided) begin
        fail($sformatf("%s: %0d triggers, the model has %0d", what,
                       short_triggers(anchor, cycle + 1), decided));
      end
      features_last_checks(round_index, anchor);
    end
  endtask

  task automatic test_reset_short_features();
    bringup();
    compare_generator_totals = 0;
    measure_write_latency(features_write_latency);
    features_load_plan();
    u_sb.load_expected_file({directory, "/reset_expect.txt"}, 0);
    u_ch2_stream.open_file({directory, "/reset_ch2.txt"});
    for (int r = 0; r < mf("features_rounds"); r++) features_round(r);
    $display("tb: %0d planned writes made, %0d swaps armed", features_writes_made, features_arms);
    final_checks();
  endtask
