// Merge proof wrapper

module oph_formal_merge
  import oph_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_meta_valid,
  input  event_meta_t                      i_meta,
  input  logic           [NUM_ENGINES-1:0] i_result_valid,
  input  engine_result_t                   i_result       [NUM_ENGINES],
  output logic                             o_result_due,
  output logic                             o_result_engine,
  output seq_t                             o_result_seq,
  output logic                             o_push_allowed,
  output seq_t                             o_push_seq
);

  localparam int COUNT_W = $clog2(META_QUEUE_DEPTH + 1);
  localparam int QUEUE_ADDR_W = $clog2(META_QUEUE_DEPTH);
  localparam int META_W = $bits(event_meta_t);
  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  // Engine fencing, one event slot between any two results and two between one engine's
  localparam int RESULT_GAP = EVENT_SLOT_CYCLES;
  localparam int ENGINE_RESULT_GAP = NUM_ENGINES * EVENT_SLOT_CYCLES;
  localparam int RECENT_W = ENGINE_RESULT_GAP - 1;
  localparam int TIMELINE_W = ENGINE_STAGES + RECENT_W;

  logic event_valid;
  merged_event_t merged;
  logic idle;

  oph_merge u_merge (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_meta_valid  (i_meta_valid),
    .i_meta        (i_meta),
    .i_result_valid(i_result_valid),
    .i_result      (i_result),
    .o_event_valid (event_valid),
    .o_event       (merged),
    .o_idle        (idle)
  );

  // Space metadata pushes an event slot apart, as the ingest does
  logic [SINCE_W-1:0] since_push_r;
  seq_t push_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_push_r <= SINCE_FULL;
      push_seq_r   <= '0;
    end else begin
      if (i_meta_valid) begin
        since_push_r <= SINCE_W'(1);
        push_seq_r   <= push_seq_r + 1'b1;
      end else if (since_push_r < SINCE_FULL) begin
        since_push_r <= since_push_r + 1'b1;
      end
    end
  end

  assign o_push_allowed = (since_push_r == SINCE_FULL);
  assign o_push_seq = push_seq_r;

  // Return each result ENGINE_STAGES cycles after its start, in start order
  logic [ENGINE_STAGES:0] flight_r;
  logic [ENGINE_STAGES:0] flight_bank_r;
  seq_t result_seq_r;
  logic result_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      result_seq_r <= '0;
    end else begin
      flight_r <= {flight_r[ENGINE_STAGES-1:0], i_meta_valid};
      if (o_result_due) begin
        result_seq_r <= result_seq_r + 1'b1;
      end
    end
  end

  // Carry each event's bank beside its flight
  always_ff @(posedge i_clk) begin
    flight_bank_r <= {flight_bank_r[ENGINE_STAGES-1:0], i_meta.bank};
  end

  assign o_result_due = flight_r[ENGINE_STAGES-1];
  assign o_result_engine = result_seq_r[0];
  assign o_result_seq = result_seq_r;
  assign result_any = |i_result_valid;

  // Remember each result for its merged event
  logic result_any_r;
  seq_t merged_seq_r;
  engine_result_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_any_r <= 1'b0;
      merged_seq_r <= '0;
    end else begin
      result_any_r <= result_any;
      if (event_valid) begin
        merged_seq_r <= merged_seq_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_any) begin
      result_r <= i_result_valid[1] ? i_result[1] : i_result[0];
    end
  end

  // Count events in flight
  function automatic logic [COUNT_W-1:0] in_flight(input logic [ENGINE_STAGES:0] flight);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int stage = 0; stage < ENGINE_STAGES; stage++) begin
      total = total + COUNT_W'(flight[stage]);
    end
    return total;
  endfunction

  // Check that no two flights are closer than an event slot
  function automatic logic flights_spaced(input logic [ENGINE_STAGES:0] flight);
    logic spaced;
    spaced = 1'b1;
    for (int stage = 0; stage <= ENGINE_STAGES; stage++) begin
      for (int gap = 1; gap < EVENT_SLOT_CYCLES; gap++) begin
        if (stage + gap <= ENGINE_STAGES && flight[stage] && flight[stage+gap]) begin
          spaced = 1'b0;
        end
      end
    end
    return spaced;
  endfunction

  // Check the recent flights against the push spacing counter
  function automatic logic flights_since(input logic [ENGINE_STAGES:0] flight,
                                         input logic [SINCE_W-1:0] since);
    logic agree;
    agree = 1'b1;
    for (int stage = 0; stage < EVENT_SLOT_CYCLES - 1; stage++) begin
      if (32'(since) < EVENT_SLOT_CYCLES && stage == 32'(since) - 1) begin
        agree = agree && flight[stage];
      end else if (32'(since) == EVENT_SLOT_CYCLES || stage < 32'(since) - 1) begin
        agree = agree && !flight[stage];
      end
    end
    return agree;
  endfunction

  // Check every queued entry against the sequence expected at its place
  function automatic logic queue_ordered(input logic [META_QUEUE_DEPTH*META_W-1:0] storage,
                                         input logic [QUEUE_ADDR_W-1:0] read_addr,
                                         input logic [COUNT_W-1:0] count, input seq_t first);
    logic ordered;
    event_meta_t entry;
    logic [QUEUE_ADDR_W-1:0] place;
    ordered = 1'b1;
    for (int slot = 0; slot < META_QUEUE_DEPTH; slot++) begin
      entry = event_meta_t'(storage[slot*META_W+:META_W]);
      place = QUEUE_ADDR_W'(slot) - read_addr;
      if (COUNT_W'(place) < count) begin
        ordered = ordered && entry.seq == first + seq_t'(place) &&
            entry.engine == (first[0] ^ place[0]);
      end
    end
    return ordered;
  endfunction

  // Check every queued bank against the bank of its flight, oldest first
  function automatic logic queue_banks(
      input logic [META_QUEUE_DEPTH*META_W-1:0] storage, input logic [QUEUE_ADDR_W-1:0] read_addr,
      input logic [ENGINE_STAGES:0] flight, input logic [ENGINE_STAGES:0] flight_bank);
    logic agree;
    logic [META_QUEUE_DEPTH-1:0] banks;
    event_meta_t entry;
    logic [QUEUE_ADDR_W-1:0] slot;
    for (int index = 0; index < META_QUEUE_DEPTH; index++) begin
      entry = event_meta_t'(storage[index*META_W+:META_W]);
      banks[index] = entry.bank;
    end
    agree = 1'b1;
    slot  = read_addr;
    for (int stage = ENGINE_STAGES - 1; stage >= 0; stage--) begin
      if (flight[stage]) begin
        agree = agree && banks[slot] == flight_bank[stage];
        slot  = slot + 1'b1;
      end
    end
    return agree;
  endfunction

  // Keep each engine's results of the last RECENT_W cycles, newest in bit 0
  logic [NUM_ENGINES-1:0][RECENT_W-1:0] recent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        recent_r[e] <= {recent_r[e][RECENT_W-2:0], i_result_valid[e]};
      end
    end
  end

  // Check past results against the flights, by age along one timeline
  // Stage s of the flights sits at place s, and the result of j + 1 cycles ago at place
  // ENGINE_STAGES + j. Results and flights are an event slot apart, and past results take
  // the engines in turn, the newest the one before the next result's.
  function automatic logic recent_agrees(input logic [NUM_ENGINES-1:0][RECENT_W-1:0] recent,
                                         input logic [ENGINE_STAGES:0] flight,
                                         input logic next_engine);
    logic agree;
    logic [TIMELINE_W-1:0] timeline;
    logic engine;
    agree = 1'b1;
    for (int place = 0; place < TIMELINE_W; place++) begin
      if (place < ENGINE_STAGES) begin
        timeline[place] = flight[place];
      end else begin
        timeline[place] = recent[0][place-ENGINE_STAGES] || recent[1][place-ENGINE_STAGES];
      end
    end
    agree = agree && (timeline[ENGINE_STAGES] == flight[ENGINE_STAGES]);
    for (int place = 0; place < TIMELINE_W; place++) begin
      for (int gap = 1; gap < RESULT_GAP; gap++) begin
        if (place + gap < TIMELINE_W && timeline[place] && timeline[place+gap]) begin
          agree = 1'b0;
        end
      end
    end
    engine = !next_engine;
    for (int age = 0; age < RECENT_W; age++) begin
      if (recent[0][age] || recent[1][age]) begin
        agree  = agree && recent[engine][age] && !recent[!engine][age];
        engine = !engine;
      end
    end
    return agree;
  endfunction

  // Remember the merged event of the cycle before
  logic running_r;
  merged_event_t merged_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    merged_last_r <= merged;
  end

  logic [COUNT_W-1:0] flight_count;
  logic queue_ordered_now;
  logic queue_banks_now;
  logic recent_agrees_now;

  assign flight_count = in_flight(flight_r);
  assign queue_ordered_now = queue_ordered(
      u_merge.u_meta_queue.u_formal_view.flat,
      u_merge.u_meta_queue.read_addr_r,
      u_merge.u_meta_queue.count_r,
      result_seq_r
  );
  assign recent_agrees_now = recent_agrees(recent_r, flight_r, result_seq_r[0]);
  assign queue_banks_now = queue_banks(
      u_merge.u_meta_queue.u_formal_view.flat,
      u_merge.u_meta_queue.read_addr_r,
      flight_r,
      flight_bank_r
  );

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Ingest: spaced pushes with consecutive sequence numbers and alternating engines
  push_spacing_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_meta_valid || o_push_allowed);

  push_seq_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_meta_valid ||
                   (i_meta.seq == push_seq_r && i_meta.engine == push_seq_r[0]));

  // Engines: one result per start, ENGINE_STAGES later, carrying its sequence number
  result_time_m :
  assume property (@(posedge i_clk) !i_rst_n || i_result_valid ==
                   (o_result_due ? (NUM_ENGINES'(1) << o_result_engine) : '0));

  result_seq_m :
  assume property (@(posedge i_clk) !i_rst_n || !o_result_due ||
                   i_result[o_result_engine].seq == result_seq_r);

  // Engines: a result is zero while its valid is low
  result_idle_m :
  assume property (@(posedge i_clk) !i_rst_n || ((i_result_valid[0] || i_result[0] == '0)
                   && (i_result_valid[1] || i_result[1] == '0)));

  // Engines: a result carries the bank of its start
  result_bank_m :
  assume property (@(posedge i_clk) !i_rst_n || !o_result_due ||
                   i_result[o_result_engine].bank == flight_bank_r[ENGINE_STAGES-1]);

  // Queue never overflows
  no_overflow_p :
  assert property (@(posedge i_clk) !i_rst_n || !(i_meta_valid && u_merge.queue_full));

  // Every result finds its event at the head
  result_queued_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any || !u_merge.queue_empty);

  // One merged event per result, MERGE_STAGES later
  one_event_p :
  assert property (@(posedge i_clk) !i_rst_n || event_valid == result_any_r);

  // Merged events leave in event order with their own scores
  order_p :
  assert property (@(posedge i_clk) !i_rst_n || !event_valid ||
                   (merged.meta.seq == merged_seq_r && merged.meta.engine == merged_seq_r[0] &&
                    merged.scores == result_r.scores &&
                    merged.corrected == result_r.corrected &&
                    merged.uncorrectable == result_r.uncorrectable));

  // Every pushed event leaves ENGINE_STAGES + MERGE_STAGES later
  progress_p :
  assert property (@(posedge i_clk) !i_rst_n || event_valid == flight_r[ENGINE_STAGES]);

  // An event keeps the bank of its push, which its engine result also carries
  bank_p :
  assert property (@(posedge i_clk) !i_rst_n || !event_valid ||
                   merged.meta.bank == flight_bank_r[ENGINE_STAGES]);

  result_bank_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any || u_merge.queue_empty ||
                   u_merge.head.bank == u_merge.result.bank);

  // Engine fencing: one engine's results two event slots apart, and the two engines' results
  // one event slot apart
  engine_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!i_result_valid[0] || recent_r[0] == '0) &&
                    (!i_result_valid[1] || recent_r[1] == '0)));

  engine_fence_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!i_result_valid[0] || recent_r[1][RESULT_GAP-2:0] == '0) &&
                    (!i_result_valid[1] || recent_r[0][RESULT_GAP-2:0] == '0)));

  // The merged event holds between results
  event_held_p :
  assert property (@(posedge i_clk) !i_rst_n || !running_r || event_valid ||
                   merged == merged_last_r);

  // Strengthen the induction
  recent_match_p :
  assert property (@(posedge i_clk) !i_rst_n || recent_agrees_now);

  count_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_merge.u_meta_queue.count_r == flight_count);

  seq_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (push_seq_r == result_seq_r + seq_t'(flight_count) &&
                    result_seq_r == merged_seq_r + seq_t'(event_valid)));

  flight_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n || (flights_spaced(
      flight_r
  ) && flights_since(
      flight_r, since_push_r
  )));

  queue_pointers_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   u_merge.u_meta_queue.write_addr_r == QUEUE_ADDR_W'(
                   32'(u_merge.u_meta_queue.read_addr_r) + 32'(u_merge.u_meta_queue.count_r)));

  queue_order_p :
  assert property (@(posedge i_clk) !i_rst_n || queue_ordered_now);

  queue_bank_p :
  assert property (@(posedge i_clk) !i_rst_n || queue_banks_now);

  stage_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_merge.event_valid_r == result_any_r);

  // Reachability of the checked events
  merged_c :
  cover property (@(posedge i_clk) i_rst_n && event_valid && merged_seq_r == seq_t'(1));
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Ingest: spaced pushes with consecutive sequence numbers and alternating engines
  push_spacing_m :
  assume property (i_rst_n && i_meta_valid |=> !i_meta_valid [* (EVENT_SLOT_CYCLES - 1)]);

  push_seq_m :
  assume property (i_meta_valid |-> i_meta.seq == push_seq_r && i_meta.engine == push_seq_r[0]);

  // Engines: one result per start, ENGINE_STAGES later, carrying its sequence number
  result_time_m :
  assume property (i_rst_n && i_meta_valid |-> ##ENGINE_STAGES i_result_valid[$past(
      i_meta.engine, ENGINE_STAGES
  )]);

  result_only_m :
  assume property (|i_result_valid |-> o_result_due && $onehot(i_result_valid));

  // Engines: a result is zero while its valid is low
  result_idle_m :
  assume property ((i_result_valid[0] || i_result[0] == '0)
                   && (i_result_valid[1] || i_result[1] == '0));

  // Engines: a result carries the bank of its start
  result_bank_m :
  assume property (i_rst_n && i_meta_valid |-> ##ENGINE_STAGES i_result[$past(
      i_meta.engine, ENGINE_STAGES
  )].bank == $past(
      i_meta.bank, ENGINE_STAGES
  ));

  // Queue never overflows
  no_overflow_p :
  assert property (i_meta_valid |-> !u_merge.queue_full)
  else $error("oph_formal_merge: push into a full metadata queue");

  result_queued_p :
  assert property (|i_result_valid |-> !u_merge.queue_empty)
  else $error("oph_formal_merge: result with no queued event");

  // One merged event per result, MERGE_STAGES later
  one_event_p :
  assert property (i_rst_n && |i_result_valid |-> ##MERGE_STAGES event_valid)
  else $error("oph_formal_merge: result not merged");

  no_extra_event_p :
  assert property (event_valid |-> $past(|i_result_valid, MERGE_STAGES))
  else $error("oph_formal_merge: merged event without a result");

  // Merged events leave in event order with their own scores
  order_p :
  assert property (i_rst_n && |i_result_valid |=> merged.meta.seq == merged_seq_r &&
                   merged.meta.seq == $past(
      result_seq_r
  ) && merged.scores == result_r.scores)
  else $error("oph_formal_merge: merged sequence %0d, expected %0d", merged.meta.seq, merged_seq_r);

  // Every pushed event leaves ENGINE_STAGES + MERGE_STAGES later
  progress_p :
  assert property (i_rst_n && i_meta_valid |-> ##(ENGINE_STAGES + MERGE_STAGES) event_valid &&
                   merged.meta.seq == $past(
      i_meta.seq, ENGINE_STAGES + MERGE_STAGES
  ))
  else
    $error(
        "oph_formal_merge: event not merged %0d cycles after its push", ENGINE_STAGES + MERGE_STAGES
    );

  queue_order_p :
  assert property (queue_ordered_now)
  else $error("oph_formal_merge: queued sequence numbers out of order");

  // An event keeps the bank of its push, which its engine result also carries
  bank_p :
  assert property (i_rst_n && i_meta_valid |-> ##(ENGINE_STAGES + MERGE_STAGES) event_valid &&
                   merged.meta.bank == $past(
      i_meta.bank, ENGINE_STAGES + MERGE_STAGES
  ))
  else $error("oph_formal_merge: merged bank %0d differs from its push", merged.meta.bank);

  queue_bank_p :
  assert property (queue_banks_now)
  else $error("oph_formal_merge: queued bank differs from its push");
`endif

endmodule
