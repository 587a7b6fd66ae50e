// Engine result merge

module oph_merge
  import oph_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_meta_valid,
  input  event_meta_t                      i_meta,
  input  logic           [NUM_ENGINES-1:0] i_result_valid,
  input  engine_result_t                   i_result      [NUM_ENGINES],
  output logic                             o_event_valid,
  output merged_event_t                    o_event,
  output logic                             o_idle
);

  localparam int META_W = $bits(event_meta_t);
  localparam int EVENT_W = $bits(merged_event_t);
  // Slices of the merged event, each steered by its own copy of the result valid bit
  localparam int EVENT_SLICE = 16;
  localparam int EVENT_WAYS = 2;
  localparam int WAY_HELD = 0;
  localparam int WAY_TAKEN = 1;
  // Engine fencing, one event slot between any two results and two between one engine's
  localparam int RESULT_GAP = EVENT_SLOT_CYCLES;
  localparam int ENGINE_RESULT_GAP = NUM_ENGINES * EVENT_SLOT_CYCLES;

  // Metadata queue
  logic queue_empty;
  logic queue_full;
  logic [META_W-1:0] head_bits;
  event_meta_t head;

  // Result select
  logic result_any;
  logic result_engine;
  engine_result_t result;

  // Merge stage
  logic event_valid_r;
  merged_event_t event_nxt;
  merged_event_t taken_r;
  merged_event_t held_r;
  logic [EVENT_WAYS-1:0][EVENT_W-1:0] event_ways;
  merged_event_t event_out;

  // Stage counts that this unit implements
  if (MERGE_STAGES != 1) begin : gen_stage_check
    $error("oph_merge implements MERGE_STAGES = 1");
  end

  if (NUM_ENGINES != 2) begin : gen_engine_check
    $error("oph_merge joins exactly two engines");
  end

  // Results are at least an event slot apart, so at most one engine reports at a time
  // An engine holds its result at zero while its valid is low, so an OR joins the two and no
  // valid bit steers the whole result.
  assign result_any = |i_result_valid;
  assign result_engine = i_result_valid[1];
  assign result = i_result[0] | i_result[1];

  oph_fifo #(
    .DEPTH(META_QUEUE_DEPTH),
    .WIDTH(META_W)
  ) u_meta_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(1'b0),
    .i_push (i_meta_valid),
    .i_data (i_meta),
    .i_pop  (result_any),
    .o_data (head_bits),
    .o_empty(queue_empty),
    .o_full (queue_full)
  );

  assign head = event_meta_t'(head_bits);

  // Join the result with the head of the queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= result_any;
    end
  end

  // Take the join in every cycle, and hold the last merged event beside it
  // Neither register has an enable. Registered copies of the result valid bit pick the
  // taken join in the cycle after a result and the held event otherwise, so that the valid
  // bits of the engines drive no wide enable. The copies take no reset, so that a result in
  // reset still replaces the merged event, as it would in a plain enabled register.
  assign event_nxt.corrected = result.corrected;
  assign event_nxt.uncorrectable = result.uncorrectable;
  assign event_nxt.meta = head;
  assign event_nxt.scores = result.scores;

  always_ff @(posedge i_clk) begin
    taken_r <= event_nxt;
    held_r  <= event_out;
  end

  assign event_ways[WAY_HELD]  = held_r;
  assign event_ways[WAY_TAKEN] = taken_r;

  oph_slice_mux #(
    .WIDTH(EVENT_W),
    .SLICE(EVENT_SLICE),
    .WAYS (EVENT_WAYS)
  ) u_event_select (
    .i_clk         (i_clk),
    .i_rst_n       (1'b1),
    .i_select_load (1'b1),
    .i_select_early(result_any),
    .i_data        (event_ways),
    .o_data        (event_out)
  );

  assign o_event_valid = event_valid_r;
  assign o_event = event_out;
  assign o_idle = queue_empty && !event_valid_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  // Queue never overflows
  queue_overflow_a :
  assert property (i_meta_valid |-> !queue_full)
  else $error("oph_merge: metadata queue overflow");

  // Results arrive one at a time, an event slot apart
  result_onehot_a :
  assert property ($onehot0(i_result_valid))
  else $error("oph_merge: results from both engines in one cycle");

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_idle_check
    result_idle_a :
    assert property (!i_result_valid[e] |-> i_result[e] == '0)
    else $error("oph_merge: engine %0d result not zero while not valid", e);
  end

  result_spacing_a :
  assert property (i_rst_n && result_any |=> !result_any [* (RESULT_GAP - 1)])
  else $error("oph_merge: two results within an event slot");

  // Engine fencing
  engine0_spacing_a :
  assert property (i_rst_n && i_result_valid[0] |=> !i_result_valid[0] [* (ENGINE_RESULT_GAP - 1)])
  else $error("oph_merge: engine 0 results closer than %0d cycles", ENGINE_RESULT_GAP);

  engine1_spacing_a :
  assert property (i_rst_n && i_result_valid[1] |=> !i_result_valid[1] [* (ENGINE_RESULT_GAP - 1)])
  else $error("oph_merge: engine 1 results closer than %0d cycles", ENGINE_RESULT_GAP);

  engine0_fence_a :
  assert property (i_rst_n && i_result_valid[0] |=> !i_result_valid[1] [* (RESULT_GAP - 1)])
  else $error("oph_merge: engine 1 result within %0d cycles of engine 0", RESULT_GAP);

  engine1_fence_a :
  assert property (i_rst_n && i_result_valid[1] |=> !i_result_valid[0] [* (RESULT_GAP - 1)])
  else $error("oph_merge: engine 0 result within %0d cycles of engine 1", RESULT_GAP);

  // A merged event is the join taken in the cycle of its result
  event_taken_a :
  assert property (event_valid_r |-> event_out === taken_r)
  else $error("oph_merge: merged event is not the join of its result");

  // Every result matches the oldest queued event
  result_queued_a :
  assert property (result_any |-> !queue_empty)
  else $error("oph_merge: result with an empty metadata queue");

  result_engine_a :
  assert property (result_any && !queue_empty |-> head.engine == result_engine)
  else $error("oph_merge: result from engine %0d, head expects %0d", result_engine, head.engine);

  result_seq_a :
  assert property (result_any && !queue_empty |-> head.seq == result.seq)
  else $error("oph_merge: result sequence %0d, head sequence %0d", result.seq, head.seq);

  result_region_a :
  assert property (result_any && !queue_empty |-> head.region == result.region)
  else $error("oph_merge: result region %0d, head region %0d", result.region, head.region);

  result_bank_a :
  assert property (result_any && !queue_empty |-> head.bank == result.bank)
  else $error("oph_merge: result bank %0d, head bank %0d", result.bank, head.bank);

  // One merged event per result
  merged_a :
  assert property (i_rst_n && result_any |-> ##MERGE_STAGES o_event_valid)
  else $error("oph_merge: result not merged");

  idle_a :
  assert property (o_idle |-> !o_event_valid)
  else $error("oph_merge: idle with an event in the merge stage");

  // The merged event holds between results
  event_held_a :
  assert property (!result_any |=> o_event === $past(o_event))
  else $error("oph_merge: merged event changed without a result");
`endif
`ifdef FORMAL
  event_taken_p :
  assert property (@(posedge i_clk) !i_rst_n || !event_valid_r || event_out == taken_r);
`endif

endmodule
