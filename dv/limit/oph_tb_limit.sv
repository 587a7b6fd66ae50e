// Trigger limit unit testbench

module oph_tb_limit
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_REDUCED
);

  timeunit 1ps; timeprecision 1ps;

  localparam int CLOCK_HIGH_PS = 870;
  localparam int CLOCK_LOW_PS = 869;
  localparam longint CLOCK_PERIOD_PS = CLOCK_HIGH_PS + CLOCK_LOW_PS;
  localparam longint IDLE_LONG = 65536;
  localparam longint IDLE_SHORT = 256;
  localparam int INITIAL_RESET_CYCLES = 4;
  localparam int MAX_REPORTS = 30;
  localparam longint NO_TOKEN = -1;
  localparam longint BURST_MAX = (64'd1 << LIMIT_BURST_W) - 1;
  localparam longint PERIOD_MAX = (64'd1 << LIMIT_PERIOD_W) - 1;
  localparam longint LONG_PERIOD = (64'd1 << 24) + 5;
  localparam longint DEFAULT_MAX_CYCLES = 20_000_000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always begin
    #(CLOCK_LOW_PS);
    clk = 1'b1;
    #(CLOCK_HIGH_PS);
    clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Unit inputs, set just after an edge for the cycle that follows it
  logic decision_valid = 1'b0;
  decision_t decision = '0;
  logic [NUM_CLASSES-1:0] class_en = '0;
  bucket_mask_t enable = '0;
  limit_period_t [NUM_BUCKETS-1:0] period = '0;
  bucket_mask_t period_write = '0;
  limit_burst_t [NUM_BUCKETS-1:0] burst = '0;

  // Unit outputs
  limit_burst_t [NUM_BUCKETS-1:0] level;
  bucket_mask_t count_limited;
  logic trigger_valid;
  decision_t trigger;
  logic [NUM_CLASSES-1:0] trigger_class_en;
  logic idle;

  oph_limit u_limit (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_decision_valid(decision_valid),
    .i_decision      (decision),
    .i_class_en      (class_en),
    .i_enable        (enable),
    .i_period        (period),
    .i_period_write  (period_write),
    .i_burst         (burst),
    .o_level         (level),
    .o_count_limited (count_limited),
    .o_trigger_valid (trigger_valid),
    .o_trigger       (trigger),
    .o_class_en      (trigger_class_en),
    .o_idle          (idle)
  );

  // The proof wrapper checks its properties on the same stimulus in every test
  limit_burst_t [NUM_BUCKETS-1:0] formal_level;
  bucket_mask_t formal_count_limited;
  logic formal_trigger_valid;
  decision_t formal_trigger;

  oph_formal_limit u_formal (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_decision_valid(decision_valid),
    .i_decision      (decision),
    .i_class_en      (class_en),
    .i_enable        (enable),
    .i_period        (period),
    .i_period_write  (period_write),
    .i_burst         (burst),
    .o_level         (formal_level),
    .o_count_limited (formal_count_limited),
    .o_trigger_valid (formal_trigger_valid),
    .o_trigger       (formal_trigger)
  );

  // -------------------------------------------------------------------------
  // Errors

  int errors = 0;
  int reports = 0;

  function automatic void fail(input string message);
    errors++;
    if (reports < MAX_REPORTS) $error("tb: cycle %0d: %s", cycle, message);
    else if (reports == MAX_REPORTS) $error("tb: further errors not shown");
    reports++;
  endfunction

  // -------------------------------------------------------------------------
  // Bucket model of the specification
  // A bucket holds the enable and burst in effect, its tokens, the period register of the
  // cycle before and the cycle in which its next token is due.

  bit m_enabled[NUM_BUCKETS];
  longint m_level[NUM_BUCKETS];
  longint m_burst[NUM_BUCKETS];
  longint m_period[NUM_BUCKETS];
  longint m_due[NUM_BUCKETS];

  // Expected outputs of the cycle after the step
  bit x_trigger_valid;
  decision_t x_trigger;
  logic [NUM_CLASSES-1:0] x_class_en;
  bucket_mask_t x_count_limited;

  // Events seen, for the tests' own checks
  longint stat_decisions = 0;
  longint stat_limited = 0;
  longint stat_taken = 0;
  longint stat_tokens = 0;
  longint stat_clamps = 0;
  longint stat_take_add = 0;
  longint stat_rewrites = 0;
  longint stat_checked = 0;
  longint limited_per_bucket[NUM_BUCKETS];
  longint token_cycles[NUM_BUCKETS][$];

  function automatic void model_reset();
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      m_enabled[b] = 1'b0;
      m_level[b]   = 0;
      m_burst[b]   = 0;
      m_period[b]  = 0;
      m_due[b]     = NO_TOKEN;
    end
    x_trigger_valid = 1'b0;
    x_count_limited = '0;
  endfunction

  // Advance the model over cycle t with the inputs of that cycle
  function automatic void model_step(input longint t);
    bit limited;
    limited = 1'b0;
    x_count_limited = '0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      bit due;
      bit add;
      bit reads;
      bit take;
      longint level_next;
      longint due_next;
      longint new_period;
      longint new_burst;

      new_period = longint'(period[b]);
      new_burst = longint'(burst[b]);
      due = m_enabled[b] && (m_due[b] == t);
      add = due && (m_level[b] < m_burst[b]);
      reads = decision_valid && decision.pass && !decision.target.none
          && (int'(decision.target.bucket) == b) && m_enabled[b];
      take = reads && (m_level[b] >= 1);
      if (reads && m_level[b] == 0) begin
        limited = 1'b1;
        x_count_limited[b] = 1'b1;
        limited_per_bucket[b]++;
      end
      if (due) begin
        stat_tokens++;
        token_cycles[b].push_back(t);
      end
      if (take) stat_taken++;
      if (take && add) stat_take_add++;

      // Tokens: add below the burst in effect, take, clamp to the burst of the next cycle
      level_next = m_level[b] + (add ? 1 : 0) - (take ? 1 : 0);
      if (level_next > new_burst) begin
        level_next = new_burst;
        stat_clamps++;
      end

      // Next token: one period after a due token, a rewrite keeps the nearer
      due_next = m_due[b];
      if (due) due_next = t + m_period[b];
      if (!m_enabled[b] && enable[b]) begin
        level_next = new_burst;
        due_next   = (new_period != 0) ? t + new_period : NO_TOKEN;
      end else if (m_enabled[b] && enable[b] && period_write[b]) begin
        stat_rewrites++;
        if (new_period == 0) begin
          due_next = NO_TOKEN;
        end else if (due_next == NO_TOKEN || due_next - t > new_period) begin
          due_next = t + new_period;
        end
      end
      if (!enable[b]) begin
        level_next = 0;
        due_next   = NO_TOKEN;
      end

      m_enabled[b] = enable[b];
      m_level[b]   = level_next;
      m_due[b]     = due_next;
      m_burst[b]   = new_burst;
      m_period[b]  = new_period;
    end

    x_trigger_valid = decision_valid;
    x_trigger = decision;
    x_class_en = class_en;
    if (decision_valid) begin
      stat_decisions++;
      if (limited) stat_limited++;
      x_trigger.limited = limited;
      if (limited) begin
        x_trigger.pass = 1'b0;
        x_trigger.code = '0;
      end
    end
  endfunction

  // Compare the unit's outputs of cycle t with the model, then step the model over t
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      model_reset();
    end else begin
      stat_checked++;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        if (level[b] !== limit_burst_t'(m_level[b]) || m_level[b] > m_burst[b]) begin
          fail($sformatf("bucket %0d level %0d, expected %0d", b, level[b], m_level[b]));
        end
      end
      if (trigger_valid !== x_trigger_valid) begin
        fail($sformatf("trigger valid %b, expected %b", trigger_valid, x_trigger_valid));
      end else if (x_trigger_valid) begin
        if (trigger !== x_trigger) begin
          fail($sformatf("trigger %0h limited %b pass %b code %0d, expected %b %b %0d or a field",
                         trigger.seq, trigger.limited, trigger.pass, trigger.code,
                         x_trigger.limited, x_trigger.pass, x_trigger.code));
        end
        if (trigger_class_en !== x_class_en) begin
          fail($sformatf("class enables %b, expected %b", trigger_class_en, x_class_en));
        end
      end
      if (formal_level !== level || formal_count_limited !== count_limited
          || formal_trigger_valid !== trigger_valid
          || (trigger_valid && formal_trigger !== trigger)) begin
        fail("the proof wrapper's unit differs from the unit under test");
      end
      if (count_limited !== x_count_limited) begin
        fail($sformatf("limited count pulses %b, expected %b", count_limited, x_count_limited));
      end
      if (idle !== !x_trigger_valid) begin
        fail($sformatf("idle %b with trigger valid %b", idle, x_trigger_valid));
      end
      model_step(cycle);
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // Each call sets inputs of the cycle being driven, which next_cycle ends. The driver runs
  // a picosecond after the edge, once the model has stepped, so the model shows the bucket
  // state at the start of the driven cycle, and it assigns the inputs at once.

  longint next_seq = 0;

  task automatic next_cycle();
    @(posedge clk);
    #1;
    decision_valid = 1'b0;
    period_write   = '0;
  endtask

  // End the driven cycle, then let the rest pass in a few delays with nothing driven. The
  // driver then does not wake in each idle cycle, which matters over the 2^24 cycles of a
  // long period, and the checkers still sample every edge. The delays are constants, so that
  // the coverage model needs no zero-delay scheduling.
  task automatic wait_cycles(input longint count);
    longint target;
    longint remaining;
    if (count <= 0) return;
    target = cycle + count;
    next_cycle();
    remaining = count - 1;
    while (remaining >= IDLE_LONG) begin
      #(IDLE_LONG * CLOCK_PERIOD_PS);
      remaining -= IDLE_LONG;
    end
    while (remaining >= IDLE_SHORT) begin
      #(IDLE_SHORT * CLOCK_PERIOD_PS);
      remaining -= IDLE_SHORT;
    end
    while (remaining > 0) begin
      #(CLOCK_PERIOD_PS);
      remaining--;
    end
    if (cycle != target) fail($sformatf("idle cycles ended in cycle %0d, not %0d", cycle, target));
  endtask

  // Run to the start of cycle t
  task automatic wait_until(input longint t);
    if (cycle > t) fail($sformatf("stimulus wanted cycle %0d, already at %0d", t, cycle));
    wait_cycles(t - cycle);
  endtask

  function automatic decision_t random_decision(input int bucket, input bit pass, input bit none);
    logic [$bits(decision_t)-1:0] bits;
    decision_t made;
    for (int i = 0; i < $bits(decision_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    made = decision_t'(bits);
    made.seq = seq_t'(next_seq);
    made.pass = pass;
    made.code = pass ? code_t'($urandom_range(15)) : '0;
    made.limited = 1'b0;
    made.target.none = none;
    made.target.bucket = BUCKET_W'(bucket);
    return made;
  endfunction

  task automatic send_decision(input int bucket, input bit pass = 1'b1, input bit none = 1'b0);
    decision_valid = 1'b1;
    decision = random_decision(bucket, pass, none);
    class_en = NUM_CLASSES'($urandom());
    next_seq++;
  endtask

  task automatic write_enable(input int bucket, input bit value);
    bucket_mask_t mask;
    mask = enable;
    mask[bucket] = value;
    enable = mask;
  endtask

  task automatic write_period(input int bucket, input longint value);
    period[bucket] = limit_period_t'(value);
    period_write[bucket] = 1'b1;
  endtask

  task automatic write_burst(input int bucket, input longint value);
    burst[bucket] = limit_burst_t'(value);
  endtask

  // Reset the unit with the register block, whose limit registers reset to 0
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    decision_valid = 1'b0;
    enable = '0;
    period = '0;
    period_write = '0;
    burst = '0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    next_cycle();
    $display("tb: reset released, first cycle after it %0d", cycle);
  endtask

  // Set a bucket up from disabled: burst, period, then the enable, one write a cycle
  longint enable_cycle[NUM_BUCKETS];

  task automatic setup_bucket(input int bucket, input longint burst_value,
                              input longint period_value);
    write_enable(bucket, 1'b0);
    next_cycle();
    write_burst(bucket, burst_value);
    next_cycle();
    write_period(bucket, period_value);
    next_cycle();
    write_enable(bucket, 1'b1);
    enable_cycle[bucket] = cycle;
    next_cycle();
  endtask

  // Set a bucket up empty with room for 1000 tokens
  task automatic setup_empty(input int bucket, input longint period_value);
    setup_bucket(bucket, 0, period_value);
    write_burst(bucket, 1000);
    next_cycle();
  endtask

  // Take tokens with one decision a cycle until the level is down to the target
  task automatic drain_to(input int bucket, input longint target);
    while (m_level[bucket] > target) begin
      send_decision(bucket);
      next_cycle();
    end
  endtask

  // Explicit checks from the specification, in the cycle being driven
  function automatic void expect_level(input int bucket, input longint value, input string what);
    if (level[bucket] !== limit_burst_t'(value)) begin
      fail($sformatf("%s: bucket %0d level %0d, the specification gives %0d", what, bucket,
                     level[bucket], value));
    end
  endfunction

  function automatic void expect_limited(input bit value, input string what);
    if (trigger_valid !== 1'b1 || trigger.limited !== value) begin
      fail($sformatf("%s: trigger valid %b limited %b, the specification gives limited %b", what,
                     trigger_valid, trigger.limited, value));
    end
  endfunction

  // Token cycles of a bucket from a cycle on
  function automatic void expect_tokens(input int bucket, input longint start_cycle,
                                        input longint end_cycle, input longint expected[$],
                                        input string what);
    longint seen[$];
    for (int i = 0; i < token_cycles[bucket].size(); i++) begin
      if (token_cycles[bucket][i] >= start_cycle && token_cycles[bucket][i] < end_cycle) begin
        seen.push_back(token_cycles[bucket][i]);
      end
    end
    if (seen != expected) begin
      fail($sformatf("%s: bucket %0d tokens at %p, the specification gives %p", what, bucket,
                     seen, expected));
    end
  endfunction

  // -------------------------------------------------------------------------
  // Random traffic

  typedef struct {
    longint cycles;
    int decision_percent;
    int min_gap;
    int write_percent;
    int long_period_percent;
  } traffic_t;

  function automatic longint random_period(input int long_percent);
    int pick;
    pick = $urandom_range(99);
    if (pick < 6) return 0;
    if (pick < 14) return 1;
    if (pick < 18) return 2;
    if (pick < 60) return $urandom_range(40, 3);
    if (pick < 100 - long_percent) return $urandom_range(400, 41);
    return longint'($urandom()) | (64'd1 << 24);
  endfunction

  function automatic longint random_burst();
    int pick;
    pick = $urandom_range(99);
    if (pick < 12) return 0;
    if (pick < 80) return $urandom_range(6, 1);
    if (pick < 95) return $urandom_range(40, 7);
    return BURST_MAX - $urandom_range(2);
  endfunction

  task automatic run_traffic(input traffic_t traffic);
    longint last_decision;
    last_decision = cycle - traffic.min_gap;
    for (longint i = 0; i < traffic.cycles; i++) begin
      bit spaced;
      spaced = (cycle - last_decision >= traffic.min_gap);
      if (spaced && $urandom_range(99) < traffic.decision_percent) begin
        int bucket;
        bucket = $urandom_range(NUM_BUCKETS - 1);
        send_decision(bucket, $urandom_range(99) < 85, $urandom_range(99) < 8);
        last_decision = cycle;
      end

      // One register write a cycle at most, as the register block makes them
      if ($urandom_range(999) < 10 * traffic.write_percent) begin
        int bucket;
        int kind;
        bucket = $urandom_range(NUM_BUCKETS - 1);
        kind = $urandom_range(9);
        if (kind < 2) write_enable(bucket, $urandom_range(99) < 75);
        else if (kind < 6) write_period(bucket, random_period(traffic.long_period_percent));
        else write_burst(bucket, random_burst());
      end
      next_cycle();
      if (i % 50000 == 49999) begin
        $display("tb: cycle %0d, %0d decisions, %0d limited, %0d tokens", cycle, stat_decisions,
                 stat_limited, stat_tokens);
      end
    end
  endtask

  task automatic test_random(input longint cycles, input int min_gap, input int write_percent);
    traffic_t traffic;
    traffic.cycles = cycles / 4;
    traffic.decision_percent = 30;
    traffic.min_gap = min_gap;
    traffic.write_percent = write_percent;
    traffic.long_period_percent = 2;
    for (int phase = 0; phase < 4; phase++) begin
      run_traffic(traffic);
      if (phase == 1) apply_reset(1 + $urandom_range(3));
    end
  endtask

  // -------------------------------------------------------------------------
  // Long period and counter ends

  task automatic test_long_period();
    longint enabled_at;
    longint due;
    longint expected[$];

    // Drain a bucket, then meet its first token after a period above 2^24
    $display("tb: bucket 3 with a period of %0d cycles", LONG_PERIOD);
    setup_bucket(3, 2, LONG_PERIOD);
    enabled_at = enable_cycle[3];
    drain_to(3, 0);
    send_decision(3);
    next_cycle();
    expect_limited(1'b1, "empty bucket");
    due = enabled_at + LONG_PERIOD;
    wait_until(due - 3);
    send_decision(3);
    next_cycle();
    wait_until(due);
    expect_level(3, 0, "cycle of the first token");
    send_decision(3);
    next_cycle();
    expect_limited(1'b1, "decision meeting the token");
    expect_level(3, 1, "cycle after the first token");
    send_decision(3);
    next_cycle();
    expect_limited(1'b0, "decision after the token");
    expect_level(3, 0, "token taken");
    expected = {due};
    expect_tokens(3, enabled_at, due + 1, expected, "first token of the long period");
    $display("tb: first token of bucket 3 at cycle %0d", due);

    // Rewrites that meet a near token with a far period, and a far token with a near period
    setup_bucket(5, 40, PERIOD_MAX);
    drain_to(5, 0);
    for (int bit_index = 4; bit_index < LIMIT_PERIOD_W; bit_index++) begin
      longint near;
      longint far;
      near = 16;
      far = (64'd1 << bit_index) | $urandom_range(7);
      write_period(5, 0);
      next_cycle();
      write_period(5, near);
      due = cycle + near;
      next_cycle();
      wait_cycles(5);
      write_period(5, far);
      next_cycle();
      wait_until(due + 1);
      expected = {due};
      expect_tokens(5, due - near, due + 1, expected,
                    $sformatf("near token under period %0h", far));
      wait_cycles(3);
      write_period(5, 9);
      due = cycle + 9;
      next_cycle();
      wait_until(due + 1);
      expected = {due};
      expect_tokens(5, due - 9, due + 1, expected, $sformatf("near period under token %0h", far));
      drain_to(5, 0);
    end
    write_period(5, PERIOD_MAX);
    next_cycle();
    wait_cycles(1000);
  endtask

  // -------------------------------------------------------------------------
  // Burst writes around a token add and a take

  task automatic burst_case(input int offset, input int delta, input int take_at, input bit full);
    longint due;
    longint write_at;
    longint written;
    setup_bucket(2, 10, 12);
    drain_to(2, full ? 10 : 4);
    due = m_due[2];
    write_at = due + offset;
    wait_until(write_at < due ? write_at : due);
    while (cycle <= due + 4) begin
      if (cycle == write_at) begin
        written = m_level[2] + delta;
        if (written < 0) written = 0;
        if (written > BURST_MAX) written = BURST_MAX;
        write_burst(2, written);
      end
      if ((take_at == 1 && cycle == due) || (take_at == 2 && cycle == write_at)) send_decision(2);
      next_cycle();
    end
    wait_cycles(30);
  endtask

  task automatic test_burst_offsets();
    longint due;

    // The case of the review: level 4, burst 10, burst 4 written in the cycle of a token
    setup_bucket(2, 10, 12);
    drain_to(2, 4);
    due = m_due[2];
    wait_until(due);
    write_burst(2, 4);
    next_cycle();
    expect_level(2, 4, "burst 4 written with the token");
    for (int i = 0; i < 40; i++) begin
      if (level[2] > 4) fail($sformatf("level %0d above the burst of 4", level[2]));
      next_cycle();
    end

    // Every offset from three before to three after the token, burst below, at and above the
    // level, with no take, a take with the token, a take with the write, and a full bucket
    for (int offset = -3; offset <= 3; offset++) begin
      for (int delta = -2; delta <= 2; delta++) begin
        for (int take_at = 0; take_at < 3; take_at++) begin
          burst_case(offset, delta, take_at, 1'b0);
        end
        burst_case(offset, delta, 0, 1'b1);
      end
      $display("tb: burst writes at offset %0d done at cycle %0d, %0d clamps", offset, cycle,
               stat_clamps);
    end

    // Burst 0 and the largest burst around a token
    for (int offset = -1; offset <= 1; offset++) begin
      burst_case(offset, -100000, 1, 1'b0);
      burst_case(offset, 100000, 2, 1'b0);
    end
  endtask

  // -------------------------------------------------------------------------
  // Period rewrites

  task automatic test_period_rewrite();
    longint enabled_at;
    longint expected[$];
    longint from;
    int rewrites;

    // Rewrite the same period every half period: tokens keep every period
    setup_empty(1, 200);
    enabled_at = enable_cycle[1];
    from = cycle;
    rewrites = 0;
    while (cycle < enabled_at + 3000) begin
      if ((cycle - enabled_at) % 100 == 37) begin
        write_period(1, 200);
        rewrites++;
      end
      if ((cycle - enabled_at) % 50 == 7) send_decision(1);
      next_cycle();
    end
    expected = {};
    for (longint t = enabled_at + 200; t < enabled_at + 3000; t += 200) expected.push_back(t);
    expect_tokens(1, from, enabled_at + 3000, expected, "same period rewritten");
    $display("tb: %0d rewrites of the same period, %0d tokens", rewrites, expected.size());

    // Rewrite a larger period every 100 cycles: the scheduled token stays, then the new period
    setup_empty(1, 200);
    enabled_at = enable_cycle[1];
    from = cycle;
    while (cycle < enabled_at + 3000) begin
      if ((cycle - enabled_at) % 100 == 37) write_period(1, 300);
      next_cycle();
    end
    expected = {};
    for (longint t = enabled_at + 200; t < enabled_at + 3000; t += 300) expected.push_back(t);
    expect_tokens(1, from, enabled_at + 3000, expected, "larger period rewritten");

    // Rewrite a smaller period: the token comes one new period after the write
    setup_empty(1, 200);
    enabled_at = enable_cycle[1];
    from = cycle;
    wait_until(enabled_at + 50);
    write_period(1, 30);
    next_cycle();
    wait_until(enabled_at + 200);
    expected = {enabled_at + 80, enabled_at + 110, enabled_at + 140, enabled_at + 170};
    expect_tokens(1, from, enabled_at + 200, expected, "smaller period");

    // Rewrites one cycle before, in and after the cycle of a token, of equal, larger and
    // smaller periods
    for (int offset = -2; offset <= 2; offset++) begin
      for (int change = -1; change <= 1; change++) begin
        longint due;
        setup_empty(1, 20);
        enabled_at = enable_cycle[1];
        due = enabled_at + 20;
        wait_until(due + offset);
        write_period(1, 20 + change * 7);
        next_cycle();
        wait_cycles(70);
      end
    end

    // From period 0, to period 0, and 0 to 0
    setup_empty(1, 0);
    enabled_at = enable_cycle[1];
    wait_cycles(40);
    write_period(1, 0);
    next_cycle();
    wait_cycles(10);
    write_period(1, 25);
    from = cycle;
    next_cycle();
    wait_cycles(60);
    expected = {from + 25, from + 50};
    expect_tokens(1, enabled_at, from + 60, expected, "period 0 to 25");
    write_period(1, 0);
    from = cycle;
    next_cycle();
    wait_cycles(200);
    expected = {};
    expect_tokens(1, from, cycle, expected, "period 25 to 0");
  endtask

  // -------------------------------------------------------------------------
  // Enables, disables and edge values

  task automatic test_edges();
    longint passed;

    // Enable written in the cycle of a decision: the decision sees the bucket disabled
    write_enable(4, 1'b0);
    next_cycle();
    write_burst(4, 2);
    next_cycle();
    write_period(4, 0);
    next_cycle();
    send_decision(4);
    next_cycle();
    expect_limited(1'b0, "decision before the enable");
    write_enable(4, 1'b1);
    send_decision(4);
    next_cycle();
    expect_limited(1'b0, "decision with the enable");
    expect_level(4, 2, "cycle after the enable");
    send_decision(4);
    next_cycle();
    expect_limited(1'b0, "decision after the enable");
    expect_level(4, 1, "token taken after the enable");
    drain_to(4, 0);

    // Disable written in the cycle of a decision: the decision still sees the empty bucket
    write_enable(4, 1'b0);
    send_decision(4);
    next_cycle();
    expect_limited(1'b1, "decision with the disable");
    send_decision(4);
    next_cycle();
    expect_limited(1'b0, "decision after the disable");

    // Disable meeting a take
    setup_bucket(4, 1, 5);
    write_enable(4, 1'b0);
    send_decision(4);
    next_cycle();
    expect_limited(1'b0, "take with the disable");
    expect_level(4, 0, "cycle after the disable");

    // Period 0: exactly the burst passes per enable
    setup_bucket(6, 3, 0);
    passed = 0;
    for (int i = 0; i < 200; i++) begin
      if (i % 9 == 0) send_decision(6);
      next_cycle();
      if (trigger_valid && trigger.pass) passed++;
    end
    if (passed != 3) fail($sformatf("period 0 passed %0d decisions, not the burst of 3", passed));

    // Burst 0: every passing decision limited, level 0
    setup_bucket(7, 0, 5);
    for (int i = 0; i < 100; i++) begin
      if (i % 8 == 0) send_decision(7);
      next_cycle();
      if (trigger_valid && !trigger.limited) fail("decision passed a bucket of burst 0");
      expect_level(7, 0, "burst 0");
    end

    // Period 1: once below the burst, a take and an add in every cycle leave the level alone
    setup_bucket(0, 2, 1);
    for (int i = 0; i < 100; i++) begin
      send_decision(0);
      next_cycle();
      if (trigger_valid && trigger.limited) fail("decision limited with a token every cycle");
      if (i > 0) expect_level(0, 1, "period 1, burst 2");
    end
    setup_bucket(0, 0, 1);
    for (int i = 0; i < 20; i++) begin
      send_decision(0);
      next_cycle();
    end

    // Full bucket: tokens due at the burst add nothing
    setup_bucket(0, 3, 2);
    for (int i = 0; i < 100; i++) begin
      next_cycle();
      expect_level(0, 3, "full bucket");
    end

    // Decisions that never take: no pass, no bucket, a disabled bucket
    drain_to(0, 0);
    write_enable(7, 1'b0);
    next_cycle();
    for (int i = 0; i < 16; i++) begin
      send_decision(0, 1'b0, 1'b0);
      next_cycle();
      send_decision(0, 1'b1, 1'b1);
      next_cycle();
      send_decision(7, 1'b1, 1'b0);
      next_cycle();
    end

    // A limited decision of every bucket
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      setup_bucket(b, 0, 0);
      send_decision(b);
      next_cycle();
      expect_limited(1'b1, $sformatf("bucket %0d of burst 0", b));
      if (count_limited !== bucket_mask_t'(1 << b)) begin
        fail($sformatf("bucket %0d limited, count pulses %b", b, count_limited));
      end
    end

    // Reset with every bucket enabled and traffic on
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      write_burst(b, 2);
      next_cycle();
      write_period(b, 3 + b);
      next_cycle();
      write_enable(b, 1'b1);
      next_cycle();
    end
    send_decision(3);
    next_cycle();
    apply_reset(1);
    for (int b = 0; b < NUM_BUCKETS; b++) expect_level(b, 0, "after reset");
    test_random(4000, 8, 5);
  endtask

  // -------------------------------------------------------------------------
  // Main

  string test_name;
  int seed = 1;
  longint max_cycles = DEFAULT_MAX_CYCLES;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "limit_unit_random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($urandom(seed));
    $display("tb: test %s seed %0d, lanes %0d of the build", test_name, seed, NUM_LANES);
    model_reset();
    @(posedge clk);
    #1;
    apply_reset(INITIAL_RESET_CYCLES);

    case (test_name)
      "limit_unit_random": test_random(400000, 8, 3);
      "limit_unit_long_period": test_long_period();
      "limit_unit_burst_offsets": test_burst_offsets();
      "limit_unit_period_rewrite": test_period_rewrite();
      "limit_unit_edges": test_edges();
      "formal_limit": test_random(60000, 1, 20);
      default: $fatal(1, "tb: unknown test %s", test_name);
    endcase
    wait_cycles(4);

    $display("tb: %0d cycles checked, %0d decisions, %0d limited, %0d taken, %0d tokens",
             stat_checked, stat_decisions, stat_limited, stat_taken, stat_tokens);
    $display("tb: %0d takes met a token add, %0d clamps, %0d period rewrites", stat_take_add,
             stat_clamps, stat_rewrites);
    foreach (limited_per_bucket[b]) begin
      $display("tb:   bucket %0d limited %0d decisions", b, limited_per_bucket[b]);
    end
    if (stat_decisions == 0 || stat_limited == 0 || stat_taken == 0) begin
      fail("the test limited or took no decision");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb: test %s failed", test_name);
    end
    $finish;
  end

  // Watchdog, asleep in long delays up to about the last cycle
  initial begin
    @(posedge clk);
    while (cycle + IDLE_LONG < max_cycles) #(IDLE_LONG * CLOCK_PERIOD_PS);
    while (cycle < max_cycles) @(posedge clk);
    $fatal(1, "tb: watchdog expired at cycle %0d in test %s", cycle, test_name);
  end

endmodule
