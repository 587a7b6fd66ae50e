// Decide proof wrapper

module oph_formal_decide
  import oph_pkg::*;
(
  input logic                                             i_clk,
  input logic                                             i_rst_n,
  input logic                                             i_event_valid,
  input merged_event_t                                    i_event,
  input logic          [NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_class_en,
  input score_t        [NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_thresh,
  input code_t         [NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_code
);

  logic decision_valid;
  decision_t decision;
  logic idle;

  oph_decide u_decide (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_event_valid   (i_event_valid),
    .i_event         (i_event),
    .i_class_en      (i_class_en),
    .i_thresh        (i_thresh),
    .i_code          (i_code),
    .o_decision_valid(decision_valid),
    .o_decision      (decision),
    .o_idle          (idle)
  );

  // Delay each event by DECIDE_STAGES as the reference for the trigger
  logic [DECIDE_STAGES-1:0] valid_line_r;
  event_meta_t [DECIDE_STAGES-1:0] meta_line_r;
  logic [DECIDE_STAGES-1:0] parity_line_r;
  scores_t [DECIDE_STAGES-1:0] scores_line_r;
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
    parity_line_r[0] <= i_event.parity_error;
    scores_line_r[0] <= i_event.scores;
    for (int stage = 1; stage < DECIDE_STAGES; stage++) begin
      meta_line_r[stage]   <= meta_line_r[stage-1];
      parity_line_r[stage] <= parity_line_r[stage-1];
      scores_line_r[stage] <= scores_line_r[stage-1];
    end
  end

  assign meta_due = meta_line_r[DECIDE_STAGES-1];

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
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
                    decision.region == meta_due.region &&
                    decision.parity_error == parity_line_r[DECIDE_STAGES-1] &&
                    decision.scores == scores_line_r[DECIDE_STAGES-1]));

  idle_p :
  assert property (@(posedge i_clk) !i_rst_n || idle == (valid_line_r == '0));

  // Reachability of the checked events
  decision_c :
  cover property (@(posedge i_clk) i_rst_n && decision_valid && valid_line_r[0]);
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
  ) && decision.scores == $past(
      i_event.scores, DECIDE_STAGES
  ))
  else $error("oph_formal_decide: decision fields differ from its event");

  idle_p :
  assert property (idle == (valid_line_r == '0))
  else $error("oph_formal_decide: idle flag wrong");
`endif

endmodule
