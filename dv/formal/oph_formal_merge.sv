// Merge proof wrapper

module oph_formal_merge
  import oph_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  // A bench that drives no fence keeps both engines in service
  input  engine_mask_t                     i_fenced = '0,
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
  localparam int QUEUE_SELECTS = (META_W + 15) / 16;
  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  // Engine fencing, one event slot between any two results and two between one engine's
  localparam int RESULT_GAP = EVENT_SLOT_CYCLES;
  localparam int ENGINE_RESULT_GAP = NUM_ENGINES * EVENT_SLOT_CYCLES;
  localparam int ENGINE_SINCE_W = $clog2(ENGINE_RESULT_GAP + 1);
  localparam logic [ENGINE_SINCE_W-1:0] ENGINE_SINCE_FULL = ENGINE_SINCE_W'(ENGINE_RESULT_GAP);
  localparam int RECENT_W = ENGINE_RESULT_GAP - 1;
  localparam int TIMELINE_W = ENGINE_STAGES + RECENT_W;
  // Cycles since the last merged event, held one past the half-rate spacing
  localparam int EVENT_SINCE_W = $clog2(ENGINE_RESULT_GAP + 2);
  localparam logic [EVENT_SINCE_W-1:0] EVENT_SINCE_FULL = EVENT_SINCE_W'(ENGINE_RESULT_GAP + 1);
  localparam engine_mask_t BOTH_IN_SERVICE = '0;
  localparam engine_mask_t ENGINE0_FENCED = NUM_ENGINES'(1);
  localparam engine_mask_t ENGINE1_FENCED = NUM_ENGINES'(2);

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

  // Choose the engine of the next push as the ingest does
  // With one bit of FENCED set, bit 0 names the engine in service. Otherwise the push goes
  // to the engine that did not take the last one, engine 0 first after reset. The fence is
  // sampled at the push, which covers every state it can have at the event's first beat.
  logic last_engine_r;
  logic push_engine;
  engine_mask_t fence_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_engine_r <= 1'b1;
      fence_last_r  <= BOTH_IN_SERVICE;
    end else begin
      if (i_meta_valid) begin
        last_engine_r <= i_meta.engine;
      end
      fence_last_r <= i_fenced;
    end
  end

  assign push_engine = (i_fenced != BOTH_IN_SERVICE) ? i_fenced[0] : !last_engine_r;

  // Space metadata pushes an event slot apart, and two slots apart on one engine
  logic [SINCE_W-1:0] since_push_r;
  logic [NUM_ENGINES-1:0][ENGINE_SINCE_W-1:0] since_engine_r;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_engine_r <= {NUM_ENGINES{ENGINE_SINCE_FULL}};
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (i_meta_valid && i_meta.engine == 1'(e)) begin
          since_engine_r[e] <= ENGINE_SINCE_W'(1);
        end else if (since_engine_r[e] < ENGINE_SINCE_FULL) begin
          since_engine_r[e] <= since_engine_r[e] + 1'b1;
        end
      end
    end
  end

  assign o_push_allowed = (since_push_r == SINCE_FULL) &&
      (since_engine_r[push_engine] == ENGINE_SINCE_FULL);
  assign o_push_seq = push_seq_r;

  // Return each result ENGINE_STAGES cycles after its start, in start order
  logic [ENGINE_STAGES:0] flight_r;
  logic [ENGINE_STAGES:0] flight_engine_r;
  logic [ENGINE_STAGES:0] flight_bank_r;
  logic [ENGINE_STAGES:0][REGION_W-1:0] flight_region_r;
  logic [ENGINE_STAGES:0] flight_matched_r;
  engine_mask_t [ENGINE_STAGES:0] flight_fenced_r;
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

  // Carry each event's engine, bank, region, matched bit and fence state beside its flight
  always_ff @(posedge i_clk) begin
    flight_engine_r <= {flight_engine_r[ENGINE_STAGES-1:0], i_meta.engine};
    flight_bank_r   <= {flight_bank_r[ENGINE_STAGES-1:0], i_meta.bank};
    flight_region_r <= {flight_region_r[ENGINE_STAGES-1:0], i_meta.region};
    flight_matched_r <= {flight_matched_r[ENGINE_STAGES-1:0], i_meta.matched};
    flight_fenced_r <= {flight_fenced_r[ENGINE_STAGES-1:0], i_fenced};
  end

  assign o_result_due = flight_r[ENGINE_STAGES-1];
  assign o_result_engine = flight_engine_r[ENGINE_STAGES-1];
  assign o_result_seq = result_seq_r;
  assign result_any = |i_result_valid;

  // Remember each result for its merged event
  logic result_any_r;
  seq_t merged_seq_r;
  engine_result_t result_r;
  logic result_engine_r;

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
      result_engine_r <= i_result_valid[1];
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

  // Check that no two flights are closer than an event slot, nor two of one engine closer
  // than two
  function automatic logic flights_spaced(input logic [ENGINE_STAGES:0] flight,
                                          input logic [ENGINE_STAGES:0] flight_engine);
    logic spaced;
    spaced = 1'b1;
    for (int stage = 0; stage <= ENGINE_STAGES; stage++) begin
      for (int gap = 1; gap < ENGINE_RESULT_GAP; gap++) begin
        if (stage + gap <= ENGINE_STAGES && flight[stage] && flight[stage+gap] &&
            (gap < RESULT_GAP || flight_engine[stage] == flight_engine[stage+gap])) begin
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

  // Check one engine's recent flights against its spacing counter
  function automatic logic engine_flights_since(
      input logic [ENGINE_STAGES:0] flight, input logic [ENGINE_STAGES:0] flight_engine,
      input logic engine, input logic [ENGINE_SINCE_W-1:0] since);
    logic agree;
    logic mine;
    agree = 1'b1;
    for (int stage = 0; stage < ENGINE_RESULT_GAP - 1; stage++) begin
      mine = flight[stage] && flight_engine[stage] == engine;
      if (32'(since) < ENGINE_RESULT_GAP && stage == 32'(since) - 1) begin
        agree = agree && mine;
      end else if (32'(since) == ENGINE_RESULT_GAP || stage < 32'(since) - 1) begin
        agree = agree && !mine;
      end
    end
    return agree;
  endfunction

  // Check the flights against their spacing and against every spacing counter
  function automatic logic flights_agree(
      input logic [ENGINE_STAGES:0] flight, input logic [ENGINE_STAGES:0] flight_engine,
      input logic [SINCE_W-1:0] since,
      input logic [NUM_ENGINES-1:0][ENGINE_SINCE_W-1:0] since_engine);
    logic agree;
    agree = flights_spaced(flight, flight_engine) && flights_since(flight, since);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      agree = agree && engine_flights_since(flight, flight_engine, 1'(e), since_engine[e]);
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
        ordered = ordered && entry.seq == first + seq_t'(place);
      end
    end
    return ordered;
  endfunction

  // Check every queued engine, bank, region and matched bit against those of its flight,
  // oldest first
  function automatic logic queue_tags(
      input logic [META_QUEUE_DEPTH*META_W-1:0] storage, input logic [QUEUE_ADDR_W-1:0] read_addr,
      input logic [ENGINE_STAGES:0] flight, input logic [ENGINE_STAGES:0] flight_engine,
      input logic [ENGINE_STAGES:0] flight_bank,
      input logic [ENGINE_STAGES:0][REGION_W-1:0] flight_region,
      input logic [ENGINE_STAGES:0] flight_matched);
    logic agree;
    event_meta_t [META_QUEUE_DEPTH-1:0] entries;
    logic [QUEUE_ADDR_W-1:0] slot;
    for (int index = 0; index < META_QUEUE_DEPTH; index++) begin
      entries[index] = event_meta_t'(storage[index*META_W+:META_W]);
    end
    agree = 1'b1;
    slot  = read_addr;
    for (int stage = ENGINE_STAGES - 1; stage >= 0; stage--) begin
      if (flight[stage]) begin
        agree = agree && entries[slot].engine == flight_engine[stage] &&
            entries[slot].bank == flight_bank[stage] &&
            entries[slot].region == flight_region[stage] &&
            entries[slot].matched == flight_matched[stage];
        slot = slot + 1'b1;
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
  // ENGINE_STAGES + j. Any two places with an event are an event slot apart, and two of one
  // engine two slots apart. The newest past result is the flight that left last.
  function automatic logic recent_agrees(input logic [NUM_ENGINES-1:0][RECENT_W-1:0] recent,
                                         input logic [ENGINE_STAGES:0] flight,
                                         input logic [ENGINE_STAGES:0] flight_engine);
    logic agree;
    logic [TIMELINE_W-1:0] timeline;
    logic [TIMELINE_W-1:0] timeline_engine;
    agree = 1'b1;
    for (int place = 0; place < TIMELINE_W; place++) begin
      if (place < ENGINE_STAGES) begin
        timeline[place] = flight[place];
        timeline_engine[place] = flight_engine[place];
      end else begin
        timeline[place] = recent[0][place-ENGINE_STAGES] || recent[1][place-ENGINE_STAGES];
        timeline_engine[place] = recent[1][place-ENGINE_STAGES];
        agree = agree && !(recent[0][place-ENGINE_STAGES] && recent[1][place-ENGINE_STAGES]);
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      agree = agree && (recent[e][0] ==
                        (flight[ENGINE_STAGES] && flight_engine[ENGINE_STAGES] == 1'(e)));
    end
    for (int place = 0; place < TIMELINE_W; place++) begin
      for (int gap = 1; gap < ENGINE_RESULT_GAP; gap++) begin
        if (place + gap < TIMELINE_W && timeline[place] && timeline[place+gap] &&
            (gap < RESULT_GAP || timeline_engine[place] == timeline_engine[place+gap])) begin
          agree = 1'b0;
        end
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

  // Track the last merged event's engine and fence state for the cover points
  logic [EVENT_SINCE_W-1:0] since_event_r;
  logic event_engine_last_r;
  engine_mask_t event_fenced_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_event_r <= EVENT_SINCE_FULL;
    end else if (event_valid) begin
      since_event_r <= EVENT_SINCE_W'(1);
    end else if (since_event_r < EVENT_SINCE_FULL) begin
      since_event_r <= since_event_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_valid) begin
      event_engine_last_r <= merged.meta.engine;
      event_fenced_last_r <= flight_fenced_r[ENGINE_STAGES];
    end
  end

  logic [COUNT_W-1:0] flight_count;
  logic queue_ordered_now;
  logic queue_tags_now;
  logic recent_agrees_now;
  logic flights_agree_now;

  assign flight_count = in_flight(flight_r);
  assign queue_ordered_now = queue_ordered(
      u_merge.u_meta_queue.u_formal_view.flat,
      u_merge.u_meta_queue.read_addr_r,
      u_merge.u_meta_queue.count_r,
      result_seq_r
  );
  assign recent_agrees_now = recent_agrees(recent_r, flight_r, flight_engine_r);
  assign queue_tags_now = queue_tags(
      u_merge.u_meta_queue.u_formal_view.flat,
      u_merge.u_meta_queue.read_addr_r,
      flight_r,
      flight_engine_r,
      flight_bank_r,
      flight_region_r,
      flight_matched_r
  );
  assign flights_agree_now = flights_agree(flight_r, flight_engine_r, since_push_r, since_engine_r);

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Fence: never both engines, and a fence or unfence goes through both in service
  fence_one_m :
  assume property (@(posedge i_clk) i_fenced != '1);

  fence_change_m :
  assume property (@(posedge i_clk) !i_rst_n || i_fenced == fence_last_r ||
                   i_fenced == BOTH_IN_SERVICE || fence_last_r == BOTH_IN_SERVICE);

  // Ingest: spaced pushes with consecutive sequence numbers on the engine of the choice
  push_spacing_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_meta_valid || o_push_allowed);

  push_seq_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_meta_valid ||
                   (i_meta.seq == push_seq_r && i_meta.engine == push_engine));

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

  // Engines: a result carries the bank and region of its start
  result_bank_m :
  assume property (@(posedge i_clk) !i_rst_n || !o_result_due ||
                   (i_result[o_result_engine].bank == flight_bank_r[ENGINE_STAGES-1] &&
                    i_result[o_result_engine].region == flight_region_r[ENGINE_STAGES-1]));

  // Queue never overflows
  no_overflow_p :
  assert property (@(posedge i_clk) !i_rst_n || !(i_meta_valid && u_merge.queue_full));

  // Every result finds its event at the head
  result_queued_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any || !u_merge.queue_empty);

  // The head names the engine, sequence number, region and bank of the result that meets it
  result_engine_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any || u_merge.queue_empty ||
                   u_merge.head.engine == u_merge.result_engine);

  result_seq_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any || u_merge.queue_empty ||
                   u_merge.head.seq == u_merge.result.seq);

  result_region_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any || u_merge.queue_empty ||
                   u_merge.head.region == u_merge.result.region);

  result_bank_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any || u_merge.queue_empty ||
                   u_merge.head.bank == u_merge.result.bank);

  // One merged event per result, MERGE_STAGES later
  one_event_p :
  assert property (@(posedge i_clk) !i_rst_n || event_valid == result_any_r);

  idle_p :
  assert property (@(posedge i_clk) !i_rst_n || !idle || !event_valid);

  // Merged events leave in event order with their own engine and scores
  order_p :
  assert property (@(posedge i_clk) !i_rst_n || !event_valid ||
                   (merged.meta.seq == merged_seq_r && merged.meta.engine == result_engine_r &&
                    merged.scores == result_r.scores &&
                    merged.corrected == result_r.corrected &&
                    merged.uncorrectable == result_r.uncorrectable));

  // Every pushed event leaves ENGINE_STAGES + MERGE_STAGES later
  progress_p :
  assert property (@(posedge i_clk) !i_rst_n || event_valid == flight_r[ENGINE_STAGES]);

  // An event keeps the engine, bank, region and matched bit of its push, and its result
  // carries the same bank and region
  bank_p :
  assert property (@(posedge i_clk) !i_rst_n || !event_valid ||
                   (merged.meta.engine == flight_engine_r[ENGINE_STAGES] &&
                    merged.meta.bank == flight_bank_r[ENGINE_STAGES] &&
                    merged.meta.region == flight_region_r[ENGINE_STAGES] &&
                    merged.meta.matched == flight_matched_r[ENGINE_STAGES]));

  // Engine fencing: results one at a time and an event slot apart, one engine's results two
  // event slots apart, and the two engines' results one event slot apart
  result_onehot_p :
  assert property (@(posedge i_clk) !i_rst_n || !(i_result_valid[0] && i_result_valid[1]));

  result_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n || !result_any ||
                   (recent_r[0][RESULT_GAP-2:0] | recent_r[1][RESULT_GAP-2:0]) == '0);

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
  assert property (@(posedge i_clk) !i_rst_n || flights_agree_now);

  queue_pointers_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   u_merge.u_meta_queue.write_addr_r == QUEUE_ADDR_W'(
                   32'(u_merge.u_meta_queue.read_addr_r) + 32'(u_merge.u_meta_queue.count_r)));

  // Tie the queue's head select copies to its read pointer, one per 16 bits of an entry
  if (QUEUE_SELECTS > 1) begin : gen_queue_select
    queue_select_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     u_merge.u_meta_queue.gen_head.u_head.select_r ==
                     {QUEUE_SELECTS{u_merge.u_meta_queue.read_addr_r}});
  end

  queue_order_p :
  assert property (@(posedge i_clk) !i_rst_n || queue_ordered_now);

  queue_tag_p :
  assert property (@(posedge i_clk) !i_rst_n || queue_tags_now);

  stage_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_merge.event_valid_r == result_any_r);

  // Reachability of the checked events
  merged_c :
  cover property (@(posedge i_clk) i_rst_n && event_valid && merged_seq_r == seq_t'(1));

  // Two events in a row on engine 1 with engine 0 fenced, at one event per 16 cycles
  fenced_run_c :
  cover property (@(posedge i_clk) i_rst_n && event_valid && merged.meta.engine &&
                  event_engine_last_r && flight_fenced_r[ENGINE_STAGES] == ENGINE0_FENCED &&
                  event_fenced_last_r == ENGINE0_FENCED &&
                  32'(since_event_r) == ENGINE_RESULT_GAP);

  // A fence between two events, the second on the engine of the first
  fence_change_c :
  cover property (@(posedge i_clk) i_rst_n && event_valid && merged_seq_r != '0 &&
                  !merged.meta.engine &&
                  !event_engine_last_r && event_fenced_last_r == BOTH_IN_SERVICE &&
                  flight_fenced_r[ENGINE_STAGES] == ENGINE1_FENCED);

  // An unfence between two events, the second an event slot after the first
  unfence_change_c :
  cover property (@(posedge i_clk) i_rst_n && event_valid && !merged.meta.engine &&
                  event_engine_last_r && event_fenced_last_r == ENGINE0_FENCED &&
                  flight_fenced_r[ENGINE_STAGES] == BOTH_IN_SERVICE &&
                  32'(since_event_r) == RESULT_GAP);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Fence: never both engines, and a fence or unfence goes through both in service
  fence_one_m :
  assume property (i_fenced != '1);

  fence_change_m :
  assume property (i_fenced == fence_last_r || i_fenced == BOTH_IN_SERVICE ||
                   fence_last_r == BOTH_IN_SERVICE);

  // Ingest: spaced pushes with consecutive sequence numbers on the engine of the choice
  push_spacing_m :
  assume property (i_rst_n && i_meta_valid |=> !i_meta_valid [* (EVENT_SLOT_CYCLES - 1)]);

  push_engine_spacing_m :
  assume property (i_meta_valid |-> o_push_allowed);

  push_seq_m :
  assume property (i_meta_valid |-> i_meta.seq == push_seq_r && i_meta.engine == push_engine);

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

  // Merged events leave in event order with their own engine and scores
  order_p :
  assert property (i_rst_n && |i_result_valid |=> merged.meta.seq == merged_seq_r &&
                   merged.meta.seq == $past(
      result_seq_r
  ) && merged.meta.engine == $past(
      i_result_valid[1]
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

  // An event keeps the engine, bank, region and matched bit of its push
  bank_p :
  assert property (i_rst_n && i_meta_valid |-> ##(ENGINE_STAGES + MERGE_STAGES) event_valid &&
                   merged.meta.engine == $past(
      i_meta.engine, ENGINE_STAGES + MERGE_STAGES
  ) && merged.meta.bank == $past(
      i_meta.bank, ENGINE_STAGES + MERGE_STAGES
  ) && merged.meta.region == $past(
      i_meta.region, ENGINE_STAGES + MERGE_STAGES
  ) && merged.meta.matched == $past(
      i_meta.matched, ENGINE_STAGES + MERGE_STAGES
  ))
  else
    $error("oph_formal_merge: merged bank %0d, matched %0d differ from its push", merged.meta.bank,
           merged.meta.matched);

  queue_tag_p :
  assert property (queue_tags_now)
  else
    $error("oph_formal_merge: queued engine, bank, region or matched bit differs from its push");

  // Flights keep the spacing of the fenced and unfenced ingest
  flight_spacing_p :
  assert property (flights_agree_now && recent_agrees_now)
  else $error("oph_formal_merge: flights closer than the engine spacing");
`endif

endmodule
