// Class decision

module oph_decide
  import oph_pkg::*;
(
  input  logic                                                            i_clk,
  input  logic                                                            i_rst_n,
  input  logic                                                            i_event_valid,
  input  merged_event_t                                                   i_event,
  input  logic          [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_class_en,
  input  score_t        [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_thresh,
  input  code_t         [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_code,
  output logic                                                            o_decision_valid,
  output decision_t                                                       o_decision,
  output logic          [NUM_CLASSES-1:0]                                 o_class_en,
  output logic                                                            o_idle
);

  // Configuration, threshold, three argmax levels and the trigger register
  localparam int PIPE_STAGES = 6;
  localparam int HALF_CLASSES = NUM_CLASSES / 2;
  localparam int QUARTER_CLASSES = NUM_CLASSES / 4;

  // Class candidate in the argmax tree
  typedef struct packed {
    logic   enable;
    logic   pass;
    code_t  code;
    class_t index;
    score_t score;
  } candidate_t;

  // Event fields carried beside the tree
  typedef struct packed {
    logic [NUM_CLASSES-1:0] class_en;
    logic    corrected;
    logic    uncorrectable;
    bank_t   bank;
    region_t region;
    coord_t  coord;
    seq_t    seq;
    scores_t scores;
  } payload_t;

  // Pick the higher score, the lower index on a tie
  function automatic candidate_t pick(input candidate_t lower, input candidate_t upper);
    if (upper.enable && (!lower.enable || $signed(upper.score) > $signed(lower.score))) begin
      return upper;
    end
    return lower;
  endfunction

  // Decision register groups, each loaded by its own copy of the stage 5 valid bit, and
  // stage 4 copies that drive up to GROUPS_PER_COPY of them
  localparam int DECISION_W = $bits(decision_t);
  localparam int GROUP_W = 8;
  localparam int DECISION_GROUPS = (DECISION_W + GROUP_W - 1) / GROUP_W;
  localparam int GROUPS_PER_COPY = 16;
  localparam int STAGE4_COPIES = (DECISION_GROUPS + GROUPS_PER_COPY - 1) / GROUPS_PER_COPY;
  localparam int PART_W = GROUPS_PER_COPY * GROUP_W;

  // Stage 1, configuration of the event's bank and region
  logic s1_valid_r;
  payload_t s1_payload_r;
  logic [NUM_CLASSES-1:0] s1_class_en_r;
  score_t [NUM_CLASSES-1:0] s1_thresh_r;
  code_t [NUM_CLASSES-1:0] s1_code_r;

  // Stage 2, per-class threshold compare
  logic s2_valid_r;
  payload_t s2_payload_r;
  candidate_t [NUM_CLASSES-1:0] s2_candidate_r;

  // Stages 3 to 5, argmax levels
  logic s3_valid_r;
  payload_t s3_payload_r;
  candidate_t [HALF_CLASSES-1:0] s3_candidate_r;
  logic s4_valid_r;
  logic [STAGE4_COPIES-1:0] s4_load_r;
  payload_t s4_payload_r;
  candidate_t [QUARTER_CLASSES-1:0] s4_candidate_r;
  logic s5_valid_r;
  payload_t s5_payload_r;
  candidate_t s5_winner_r;

  // Stage 6, trigger register
  logic decision_valid_r;
  decision_t decision_nxt;
  logic [DECISION_W-1:0] decision_bits;
  logic [DECISION_W-1:0] decision_r;
  logic [NUM_CLASSES-1:0] class_en_r;

  // Stage count that this unit implements
  if (DECIDE_STAGES != PIPE_STAGES) begin : gen_stage_check
    $error("oph_decide implements DECIDE_STAGES = 6");
  end

  if (NUM_CLASSES != 8) begin : gen_class_check
    $error("oph_decide argmax tree is built for eight classes");
  end

  // Advance valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s4_load_r <= '0;
      decision_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_event_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s4_load_r <= {STAGE4_COPIES{s3_valid_r}};
      decision_valid_r <= s5_valid_r;
    end
  end

  // Sample the enables, thresholds and codes of the bank and region in one cycle
  // Stages 1 to 5 load in every cycle and are read only under their valid bits. Only the
  // decision register holds, so that the trigger port keeps the last decision.
  always_ff @(posedge i_clk) begin
    s1_payload_r.corrected <= i_event.corrected;
    s1_payload_r.uncorrectable <= i_event.uncorrectable;
    s1_payload_r.bank <= i_event.meta.bank;
    s1_payload_r.region <= i_event.meta.region;
    s1_payload_r.coord <= i_event.meta.coord;
    s1_payload_r.seq <= i_event.meta.seq;
    s1_payload_r.scores <= i_event.scores;
    s1_payload_r.class_en <= i_class_en[i_event.meta.bank][i_event.meta.region];
    s1_class_en_r <= i_class_en[i_event.meta.bank][i_event.meta.region];
    s1_thresh_r <= i_thresh[i_event.meta.bank][i_event.meta.region];
    s1_code_r <= i_code[i_event.meta.bank][i_event.meta.region];
  end

  // Compare every class with its threshold
  always_ff @(posedge i_clk) begin
    s2_payload_r <= s1_payload_r;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s2_candidate_r[c].enable <= s1_class_en_r[c];
      s2_candidate_r[c].pass   <= $signed(s1_payload_r.scores[c]) >= $signed(s1_thresh_r[c]);
      s2_candidate_r[c].code   <= s1_code_r[c];
      s2_candidate_r[c].index  <= CLASS_W'(c);
      s2_candidate_r[c].score  <= s1_payload_r.scores[c];
    end
  end

  // Argmax, one compare level per stage
  always_ff @(posedge i_clk) begin
    s3_payload_r <= s2_payload_r;
    for (int i = 0; i < HALF_CLASSES; i++) begin
      s3_candidate_r[i] <= pick(s2_candidate_r[2*i], s2_candidate_r[2*i+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    s4_payload_r <= s3_payload_r;
    for (int i = 0; i < QUARTER_CLASSES; i++) begin
      s4_candidate_r[i] <= pick(s3_candidate_r[2*i], s3_candidate_r[2*i+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    s5_payload_r <= s4_payload_r;
    s5_winner_r  <= pick(s4_candidate_r[0], s4_candidate_r[1]);
  end

  // Form the decision, class 0 and score 0 when no class is enabled
  always_comb begin
    decision_nxt.corrected = s5_payload_r.corrected;
    decision_nxt.uncorrectable = s5_payload_r.uncorrectable;
    decision_nxt.bank = s5_payload_r.bank;
    decision_nxt.pass = s5_winner_r.enable && s5_winner_r.pass;
    decision_nxt.code = (s5_winner_r.enable && s5_winner_r.pass) ? s5_winner_r.code : '0;
    decision_nxt.score = s5_winner_r.enable ? s5_winner_r.score : '0;
    decision_nxt.class_index = s5_winner_r.enable ? s5_winner_r.index : '0;
    decision_nxt.region = s5_payload_r.region;
    decision_nxt.coord = s5_payload_r.coord;
    decision_nxt.seq = s5_payload_r.seq;
    decision_nxt.scores = s5_payload_r.scores;
  end

  assign decision_bits = decision_nxt;

  // Carry the sampled class enables beside the decision for the histograms
  // The register loads in every cycle and is read only with the decision's valid bit.
  always_ff @(posedge i_clk) begin
    class_en_r <= s5_payload_r.class_en;
  end

  // Load each group of the decision under its own valid copy, a part per stage 4 copy
  for (genvar c = 0; c < STAGE4_COPIES; c++) begin : gen_decision_part
    localparam int LSB = c * PART_W;
    localparam int WIDTH = (DECISION_W - LSB < PART_W) ? DECISION_W - LSB : PART_W;

    oph_slice_reg #(
      .WIDTH(WIDTH),
      .SLICE(GROUP_W)
    ) u_decision (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_early(s4_load_r[c]),
      .i_data      (decision_bits[LSB+:WIDTH]),
      .o_data      (decision_r[LSB+:WIDTH])
    );
  end

  assign o_decision_valid = decision_valid_r;
  assign o_decision = decision_t'(decision_r);
  assign o_class_en = class_en_r;
  assign o_idle = !(s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r || s5_valid_r
                    || decision_valid_r);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // One decision per merged event, exactly DECIDE_STAGES later
  decision_made_a :
  assert property (i_rst_n && i_event_valid |-> ##DECIDE_STAGES o_decision_valid)
  else $error("oph_decide: merged event without its decision");

  decision_source_a :
  assert property (o_decision_valid |-> $past(i_event_valid, DECIDE_STAGES))
  else $error("oph_decide: decision without a merged event");

  score_t winner_class_score;

  assign winner_class_score = o_decision.scores[o_decision.class_index];

  // Winner is one of the event's scores, or class 0 with score 0
  winner_score_a :
  assert property (o_decision_valid |-> o_decision.score == winner_class_score
                   || (o_decision.score == '0 && o_decision.class_index == '0))
  else $error("oph_decide: winning score is not the winning class score");

  // Code only with a pass
  code_pass_a :
  assert property (o_decision_valid && !o_decision.pass |-> o_decision.code == '0)
  else $error("oph_decide: trigger code without a pass");

  idle_a :
  assert property (o_idle |-> !o_decision_valid)
  else $error("oph_decide: idle with a decision leaving");

  // Every copy of the load enable follows stage 5
  decision_load_a :
  assert property (s4_load_r == {STAGE4_COPIES{s4_valid_r}})
  else $error("oph_decide: decision load copies differ from the stage 4 valid bit");

  for (genvar c = 0; c < STAGE4_COPIES; c++) begin : gen_part_check
    part_load_a :
    assert property (gen_decision_part[c].u_decision.load_r[0] == s5_valid_r)
    else $error("oph_decide: decision part %0d loads apart from the stage 5 valid bit", c);
  end

  // The trigger port holds between decisions
  decision_held_a :
  assert property (i_rst_n && !s5_valid_r |=> $stable(o_decision))
  else $error("oph_decide: decision changed without a valid stage 5");
`endif

endmodule
