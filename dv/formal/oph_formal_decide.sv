// Decide proof wrapper

module oph_formal_decide
  import oph_pkg::*;
(
  input logic                                                            i_clk,
  input logic                                                            i_rst_n,
  input logic                                                            i_event_valid,
  input merged_event_t                                                   i_event,
  input logic          [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_class_en,
  input score_t        [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_thresh,
  input code_t         [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_code,
  input limit_maps_t                                                     i_limit_map
);

  logic decision_valid;
  decision_t decision;
  logic [NUM_CLASSES-1:0] class_en_out;
  logic idle;

  oph_decide u_decide (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_event_valid   (i_event_valid),
    .i_event         (i_event),
    .i_class_en      (i_class_en),
    .i_thresh        (i_thresh),
    .i_code          (i_code),
    .i_limit_map     (i_limit_map),
    .o_decision_valid(decision_valid),
    .o_decision      (decision),
    .o_class_en      (class_en_out),
    .o_idle          (idle)
  );

  // Delay each event by DECIDE_STAGES as the reference for the trigger
  logic [DECIDE_STAGES-1:0] valid_line_r;
  event_meta_t [DECIDE_STAGES-1:0] meta_line_r;
  logic [DECIDE_STAGES-1:0][1:0] error_line_r;
  scores_t [DECIDE_STAGES-1:0] scores_line_r;
  logic [DECIDE_STAGES-1:0][NUM_CLASSES-1:0] class_en_line_r;
  limit_target_t [DECIDE_STAGES-1:0][NUM_CLASSES-1:0] map_line_r;
  event_meta_t meta_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_line_r <= '0;
    end else begin
      valid_line_r <= {valid_line_r[DECIDE_STAGES-2:0], i_event_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_line_r[0]   <= i_event.meta;
    error_line_r[0] <= {i_event.corrected, i_event.uncorrectable};
    scores_line_r[0] <= i_event.scores;
    class_en_line_r[0] <= i_class_en[i_event.meta.bank][i_event.meta.region];
    map_line_r[0] <= i_limit_map[i_event.meta.bank][i_event.meta.region];
    for (int stage = 1; stage < DECIDE_STAGES; stage++) begin
      meta_line_r[stage]   <= meta_line_r[stage-1];
      error_line_r[stage] <= error_line_r[stage-1];
      scores_line_r[stage] <= scores_line_r[stage-1];
      class_en_line_r[stage] <= class_en_line_r[stage-1];
      map_line_r[stage] <= map_line_r[stage-1];
    end
  end

  assign meta_due = meta_line_r[DECIDE_STAGES-1];

  // Expected decision fields
  typedef struct packed {
    logic   pass;
    code_t  code;
    score_t score;
    class_t class_index;
  } verdict_t;

  // Scan the classes in order and keep the first highest enabled score
  function automatic verdict_t expected(
      input scores_t scores, input logic [NUM_CLASSES-1:0] class_en,
      input score_t [NUM_CLASSES-1:0] thresh, input code_t [NUM_CLASSES-1:0] code);
    verdict_t verdict;
    logic found;
    found   = 1'b0;
    verdict = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (class_en[class_index] && (!found || $signed(
              scores[class_index]
          ) > $signed(
              verdict.score
          ))) begin
        found = 1'b1;
        verdict.class_index = CLASS_W'(class_index);
        verdict.score = scores[class_index];
      end
    end
    if (found) begin
      verdict.pass = $signed(verdict.score) >= $signed(thresh[verdict.class_index]);
      verdict.code = verdict.pass ? code[verdict.class_index] : '0;
    end
    return verdict;
  endfunction

  // Work out each event's decision from its own bank's registers as they stand at its entry
  verdict_t verdict_now;
  verdict_t [DECIDE_STAGES-1:0] verdict_line_r;
  verdict_t verdict_due;

  assign verdict_now = expected(
      i_event.scores,
      i_class_en[i_event.meta.bank][i_event.meta.region],
      i_thresh[i_event.meta.bank][i_event.meta.region],
      i_code[i_event.meta.bank][i_event.meta.region]
  );

  always_ff @(posedge i_clk) begin
    verdict_line_r[0] <= verdict_now;
    for (int stage = 1; stage < DECIDE_STAGES; stage++) begin
      verdict_line_r[stage] <= verdict_line_r[stage-1];
    end
  end

  assign verdict_due = verdict_line_r[DECIDE_STAGES-1];

  // Name the bucket of the winning class, or none when no class is enabled
  function automatic limit_target_t expected_target(
      input logic [NUM_CLASSES-1:0] class_en, input limit_target_t [NUM_CLASSES-1:0] map,
      input class_t class_index);
    limit_target_t target;
    target = map[class_index];
    if (class_en == '0) begin
      target.none = 1'b1;
    end
    return target;
  endfunction

  limit_target_t target_now;
  limit_target_t target_due;
  logic no_class_now;

  assign no_class_now = i_class_en[i_event.meta.bank][i_event.meta.region] == '0;

  assign target_now = expected_target(
      i_class_en[i_event.meta.bank][i_event.meta.region],
      i_limit_map[i_event.meta.bank][i_event.meta.region],
      verdict_now.class_index
  );
  assign target_due = expected_target(
      class_en_line_r[DECIDE_STAGES-1], map_line_r[DECIDE_STAGES-1], verdict_due.class_index
  );

  // Keep the last decision to check that the trigger port holds between decisions
  decision_t decision_past_r;
  logic running_r;

  always_ff @(posedge i_clk) begin
    decision_past_r <= decision;
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  initial running_r = 1'b0;

  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Every event gives exactly one decision, DECIDE_STAGES later
  latency_p :
  assert property (@(posedge i_clk) !i_rst_n || decision_valid == valid_line_r[DECIDE_STAGES-1]);

  // The decision carries its own event's fields
  payload_p :
  assert property (@(posedge i_clk) !i_rst_n || !decision_valid ||
                   (decision.seq == meta_due.seq && decision.coord == meta_due.coord &&
                    decision.region == meta_due.region && decision.bank == meta_due.bank &&
                    {decision.corrected, decision.uncorrectable} == error_line_r[DECIDE_STAGES-1] &&
                    decision.scores == scores_line_r[DECIDE_STAGES-1]));

  // The decision uses the registers of its event's bank, sampled in one cycle
  verdict_p :
  assert property (@(posedge i_clk) !i_rst_n || !decision_valid ||
                   (decision.pass == verdict_due.pass && decision.code == verdict_due.code &&
                    decision.score == verdict_due.score &&
                    decision.class_index == verdict_due.class_index));

  // The bucket is the map entry of the winning class in the event's own bank and region,
  // taken in the cycle the event entered. Without an enabled class only NONE is promised.
  target_p :
  assert property (@(posedge i_clk) !i_rst_n || !decision_valid ||
                   (decision.target.none == target_due.none &&
                    (class_en_line_r[DECIDE_STAGES-1] == '0 ||
                     decision.target.bucket == target_due.bucket)));

  // The matched bit is the event's own
  matched_p :
  assert property (@(posedge i_clk) !i_rst_n || !decision_valid ||
                   decision.matched == meta_due.matched);

  // The class enables beside the decision are those its verdict used
  class_en_p :
  assert property (@(posedge i_clk) !i_rst_n || !decision_valid ||
                   class_en_out == class_en_line_r[DECIDE_STAGES-1]);

  idle_p :
  assert property (@(posedge i_clk) !i_rst_n || idle == (valid_line_r == '0));

  // The decision changes only with a new decision
  hold_p :
  assert property (@(posedge i_clk) !i_rst_n || !running_r || decision_valid ||
                   decision == decision_past_r);

  // Reachability of the checked events
  decision_c :
  cover property (@(posedge i_clk) i_rst_n && decision_valid && valid_line_r[0]);

  target_c :
  cover property (@(posedge i_clk) i_rst_n && decision_valid && !decision.target.none &&
                  decision.target.bucket != BUCKET_W'(decision.class_index) && decision.matched);

  no_class_c :
  cover property (@(posedge i_clk) i_rst_n && decision_valid && class_en_out == '0 &&
                  !map_line_r[DECIDE_STAGES-1][0].none);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Every event gives exactly one decision, DECIDE_STAGES later
  latency_p :
  assert property (i_rst_n && i_event_valid |-> ##DECIDE_STAGES decision_valid)
  else $error("oph_formal_decide: no decision %0d cycles after an event", DECIDE_STAGES);

  no_extra_p :
  assert property (decision_valid |-> $past(i_event_valid, DECIDE_STAGES))
  else $error("oph_formal_decide: decision without an event");

  // The decision carries its own event's fields
  payload_p :
  assert property (i_rst_n && i_event_valid |-> ##DECIDE_STAGES decision.seq == $past(
      i_event.meta.seq, DECIDE_STAGES
  ) && decision.coord == $past(
      i_event.meta.coord, DECIDE_STAGES
  ) && decision.region == $past(
      i_event.meta.region, DECIDE_STAGES
  ) && decision.bank == $past(
      i_event.meta.bank, DECIDE_STAGES
  ) && decision.scores == $past(
      i_event.scores, DECIDE_STAGES
  ))
  else $error("oph_formal_decide: decision fields differ from its event");

  // The decision uses the registers of its event's bank, sampled in one cycle
  verdict_p :
  assert property (i_rst_n && i_event_valid |-> ##DECIDE_STAGES {
      decision.pass, decision.code, decision.score, decision.class_index} == $past(
      verdict_now, DECIDE_STAGES
  ))
  else
    $error(
        "oph_formal_decide: class %0d score %0d pass %0d code %0d, expected %p",
        decision.class_index,
        decision.score,
        decision.pass,
        decision.code,
        verdict_due
    );

  // The bucket is the map entry of the winning class in the event's own bank and region,
  // taken in the cycle the event entered. Without an enabled class only NONE is promised.
  target_p :
  assert property (i_rst_n && i_event_valid |-> ##DECIDE_STAGES decision.target.none == $past(
      target_now.none, DECIDE_STAGES
  ) && ($past(
      no_class_now, DECIDE_STAGES
  ) || decision.target.bucket == $past(
      target_now.bucket, DECIDE_STAGES
  )))
  else
    $error(
        "oph_formal_decide: bucket %0d none %0d, expected %0d none %0d", decision.target.bucket,
        decision.target.none, target_due.bucket, target_due.none
    );

  // The matched bit is the event's own
  matched_p :
  assert property (i_rst_n && i_event_valid |-> ##DECIDE_STAGES decision.matched == $past(
      i_event.meta.matched, DECIDE_STAGES
  ))
  else $error("oph_formal_decide: matched bit differs from its event");

  idle_p :
  assert property (idle == (valid_line_r == '0))
  else $error("oph_formal_decide: idle flag wrong");

  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

  // The decision changes only with a new decision
  hold_p :
  assert property (running_r && !decision_valid |-> decision === decision_past_r)
  else $error("oph_formal_decide: decision changed between decisions");
`endif

endmodule
