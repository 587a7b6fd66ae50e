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
  payload_t s4_payload_r;
  candidate_t [QUARTER_CLASSES-1:0] s4_candidate_r;
  logic s5_valid_r;
  payload_t s5_payload_r;
  candidate_t s5_winner_r;

  // Stage 6, trigger register
  logic decision_valid_r;
  decision_t decision_r;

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
      decision_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_event_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      decision_valid_r <= s5_valid_r;
    end
  end

  // Sample the enables, thresholds and codes of the bank and region in one cycle
  always_ff @(posedge i_clk) begin
    if (i_event_valid) begin
      s1_payload_r.corrected <= i_event.corrected;
      s1_payload_r.uncorrectable <= i_event.uncorrectable;
      s1_payload_r.bank <= i_event.meta.bank;
      s1_payload_r.region <= i_event.meta.region;
      s1_payload_r.coord <= i_event.meta.coord;
      s1_payload_r.seq <= i_event.meta.seq;
      s1_payload_r.scores <= i_event.scores;
      s1_class_en_r <= i_class_en[i_event.meta.bank][i_event.meta.region];
      s1_thresh_r <= i_thresh[i_event.meta.bank][i_event.meta.region];
      s1_code_r <= i_code[i_event.meta.bank][i_event.meta.region];
    end
  end

  // Compare every class with its threshold
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_payload_r <= s1_payload_r;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        s2_candidate_r[c].enable <= s1_class_en_r[c];
        s2_candidate_r[c].pass   <= $signed(s1_payload_r.scores[c]) >= $signed(s1_thresh_r[c]);
        s2_candidate_r[c].code   <= s1_code_r[c];
        s2_candidate_r[c].index  <= CLASS_W'(c);
        s2_candidate_r[c].score  <= s1_payload_r.scores[c];
      end
    end
  end

  // Argmax, one compare level per stage
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_payload_r <= s2_payload_r;
      for (int i = 0; i < HALF_CLASSES; i++) begin
        s3_candidate_r[i] <= pick(s2_candidate_r[2*i], s2_candidate_r[2*i+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_payload_r <= s3_payload_r;
      for (int i = 0; i < QUARTER_CLASSES; i++) begin
        s4_candidate_r[i] <= pick(s3_candidate_r[2*i], s3_candidate_r[2*i+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_payload_r <= s4_payload_r;
      s5_winner_r  <= pick(s4_candidate_r[0], s4_candidate_r[1]);
    end
  end

  // Form the decision, class 0 and score 0 when no class is enabled
  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      decision_r.corrected <= s5_payload_r.corrected;
      decision_r.uncorrectable <= s5_payload_r.uncorrectable;
      decision_r.bank <= s5_payload_r.bank;
      decision_r.pass <= s5_winner_r.enable && s5_winner_r.pass;
      decision_r.code <= (s5_winner_r.enable && s5_winner_r.pass) ? s5_winner_r.code : '0;
      decision_r.score <= s5_winner_r.enable ? s5_winner_r.score : '0;
      decision_r.class_index <= s5_winner_r.enable ? s5_winner_r.index : '0;
      decision_r.region <= s5_payload_r.region;
      decision_r.coord <= s5_payload_r.coord;
      decision_r.seq <= s5_payload_r.seq;
      decision_r.scores <= s5_payload_r.scores;
    end
  end

  assign o_decision_valid = decision_valid_r;
  assign o_decision = decision_r;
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
`endif

endmodule
