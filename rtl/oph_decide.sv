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
  input  limit_maps_t                                                     i_limit_map,
  output logic                                                            o_decision_valid,
  output decision_t                                                       o_decision,
  output logic          [NUM_CLASSES-1:0]                                 o_class_en,
  output logic                                                            o_idle
);

  // Threshold compares, configuration select, three argmax levels and the trigger register
  localparam int PIPE_STAGES = 6;
  localparam int HALF_CLASSES = NUM_CLASSES / 2;
  localparam int QUARTER_CLASSES = NUM_CLASSES / 4;

  // One configuration per bank and region. The bank and region arrive with the event, so
  // stage 1 compares the scores with the thresholds of every configuration instead of
  // selecting one through a wide decode, and registers the decode as one-hot copies. Stage 2
  // then selects the enable, pass bit, code and bucket of CLASSES_PER_COPY classes under each
  // copy, ten loads per class.
  localparam int NUM_CONFIGS = NUM_BANKS * NUM_REGIONS;
  localparam int CONFIG_COPIES = 4;
  localparam int CLASSES_PER_COPY = NUM_CLASSES / CONFIG_COPIES;

  // Class candidate in the argmax tree
  // The tree steers only the score. Each level registers which side won, and the winner's
  // index, pass bit and code are taken after the last level from these bits, so that every
  // select of the tree stays within 64 loads. An index carried through the tree would add a
  // register and a select to every node.
  typedef struct packed {
    logic   enable;
    score_t score;
  } candidate_t;

  // Event fields carried beside the tree
  typedef struct packed {
    logic    matched;
    logic    corrected;
    logic    uncorrectable;
    bank_t   bank;
    region_t region;
    coord_t  coord;
    seq_t    seq;
    scores_t scores;
  } payload_t;

  // Take the upper candidate on a higher score, the lower one on a tie
  function automatic logic upper_wins(input candidate_t lower, input candidate_t upper);
    return upper.enable && (!lower.enable || $signed(upper.score) > $signed(lower.score));
  endfunction

  // Steer the winner, whose enable is set when either candidate's is
  function automatic candidate_t pick(input candidate_t lower, input candidate_t upper,
                                      input logic upper_won);
    candidate_t winner;
    winner = upper_won ? upper : lower;
    winner.enable = lower.enable || upper.enable;
    return winner;
  endfunction

  // Decision register groups, each loaded by its own copy of the stage 5 valid bit, and
  // stage 4 copies that drive up to GROUPS_PER_COPY of them
  localparam int DECISION_W = $bits(decision_t);
  localparam int GROUP_W = 8;
  localparam int DECISION_GROUPS = (DECISION_W + GROUP_W - 1) / GROUP_W;
  localparam int GROUPS_PER_COPY = 16;
  localparam int STAGE4_COPIES = (DECISION_GROUPS + GROUPS_PER_COPY - 1) / GROUPS_PER_COPY;
  localparam int PART_W = GROUPS_PER_COPY * GROUP_W;

  // Bucket field of a class
  localparam int TARGET_W = $bits(limit_target_t);

  // Stage 1, threshold compares of every configuration
  logic [NUM_CONFIGS-1:0] config_hit;
  logic s1_valid_r;
  payload_t s1_payload_r;
  logic [CONFIG_COPIES-1:0][NUM_CONFIGS-1:0] s1_config_r;
  logic [NUM_CONFIGS-1:0][NUM_CLASSES-1:0] s1_enable_r;
  logic [NUM_CONFIGS-1:0][NUM_CLASSES-1:0] s1_pass_r;
  code_t [NUM_CONFIGS-1:0][NUM_CLASSES-1:0] s1_code_r;
  limit_target_t [NUM_CONFIGS-1:0][NUM_CLASSES-1:0] s1_target_r;

  // Stage 2, configuration of the event's bank and region
  logic [NUM_CLASSES-1:0] enable_select;
  logic [NUM_CLASSES-1:0] pass_select;
  code_t [NUM_CLASSES-1:0] code_select;
  limit_target_t [NUM_CLASSES-1:0] target_select;
  logic s2_valid_r;
  payload_t s2_payload_r;
  candidate_t [NUM_CLASSES-1:0] s2_candidate_r;
  logic [NUM_CLASSES-1:0] s2_pass_r;
  code_t [NUM_CLASSES-1:0] s2_code_r;
  limit_target_t [NUM_CLASSES-1:0] s2_target_r;

  // Stages 3 to 5, argmax levels and the side that won at each level
  logic [HALF_CLASSES-1:0] s3_upper;
  logic s3_valid_r;
  payload_t s3_payload_r;
  logic [NUM_CLASSES-1:0] s3_class_en_r;
  logic [NUM_CLASSES-1:0] s3_pass_r;
  code_t [NUM_CLASSES-1:0] s3_code_r;
  limit_target_t [NUM_CLASSES-1:0] s3_target_r;
  candidate_t [HALF_CLASSES-1:0] s3_candidate_r;
  logic [HALF_CLASSES-1:0] s3_level1_r;
  logic [QUARTER_CLASSES-1:0] s4_upper;
  logic s4_valid_r;
  logic [STAGE4_COPIES-1:0] s4_load_r;
  payload_t s4_payload_r;
  logic [NUM_CLASSES-1:0] s4_class_en_r;
  logic [NUM_CLASSES-1:0] s4_pass_r;
  code_t [NUM_CLASSES-1:0] s4_code_r;
  limit_target_t [NUM_CLASSES-1:0] s4_target_r;
  candidate_t [QUARTER_CLASSES-1:0] s4_candidate_r;
  logic [HALF_CLASSES-1:0] s4_level1_r;
  logic [QUARTER_CLASSES-1:0] s4_level2_r;
  logic s5_upper;
  logic s5_valid_r;
  payload_t s5_payload_r;
  logic [NUM_CLASSES-1:0] s5_class_en_r;
  logic [NUM_CLASSES-1:0] s5_pass_r;
  code_t [NUM_CLASSES-1:0] s5_code_r;
  limit_target_t [NUM_CLASSES-1:0] s5_target_r;
  candidate_t s5_winner_r;
  logic [HALF_CLASSES-1:0] s5_level1_r;
  logic [QUARTER_CLASSES-1:0] s5_level2_r;
  logic s5_level3_r;
  class_t winner_index;
  logic winner_pass;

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

  if (CLASSES_PER_COPY * CONFIG_COPIES != NUM_CLASSES) begin : gen_copy_check
    $error("oph_decide: %0d configuration copies do not split the classes", CONFIG_COPIES);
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

  // Decode the event's bank and region into a one-hot configuration
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_hit
    for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region_hit
      assign config_hit[b*NUM_REGIONS+r] = (i_event.meta.bank == bank_t'(b))
          && (i_event.meta.region == region_t'(r));
    end
  end

  // Compare the scores with the thresholds of every configuration, sampled in one cycle
  // Stages 1 to 5 load in every cycle and are read only under their valid bits. Only the
  // decision register holds, so that the trigger port keeps the last decision.
  always_ff @(posedge i_clk) begin
    s1_payload_r.matched <= i_event.meta.matched;
    s1_payload_r.corrected <= i_event.corrected;
    s1_payload_r.uncorrectable <= i_event.uncorrectable;
    s1_payload_r.bank <= i_event.meta.bank;
    s1_payload_r.region <= i_event.meta.region;
    s1_payload_r.coord <= i_event.meta.coord;
    s1_payload_r.seq <= i_event.meta.seq;
    s1_payload_r.scores <= i_event.scores;
    s1_config_r <= {CONFIG_COPIES{config_hit}};
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        s1_enable_r[b*NUM_REGIONS+r] <= i_class_en[b][r];
        s1_code_r[b*NUM_REGIONS+r]   <= i_code[b][r];
        s1_target_r[b*NUM_REGIONS+r] <= i_limit_map[b][r];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          s1_pass_r[b*NUM_REGIONS+r][c] <= $signed(i_event.scores[c]) >= $signed(i_thresh[b][r][c]);
        end
      end
    end
  end

  // Select the event's configuration, each class under its own copy of the one-hot
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      enable_select[c] = 1'b0;
      pass_select[c]   = 1'b0;
      code_select[c]   = '0;
      target_select[c] = '0;
      for (int k = 0; k < NUM_CONFIGS; k++) begin
        enable_select[c] |= s1_config_r[c/CLASSES_PER_COPY][k] && s1_enable_r[k][c];
        pass_select[c] |= s1_config_r[c/CLASSES_PER_COPY][k] && s1_pass_r[k][c];
        code_select[c] |= {CODE_W{s1_config_r[c/CLASSES_PER_COPY][k]}} & s1_code_r[k][c];
        target_select[c] |= {TARGET_W{s1_config_r[c/CLASSES_PER_COPY][k]}} & s1_target_r[k][c];
      end
    end
  end

  // Form a candidate per class
  // A class that is not enabled names no bucket, so that a decision without an enabled class,
  // whose winner index points at such a class, names none without a select of its own.
  always_ff @(posedge i_clk) begin
    s2_payload_r <= s1_payload_r;
    s2_pass_r <= pass_select;
    s2_code_r <= code_select;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s2_candidate_r[c].enable <= enable_select[c];
      s2_candidate_r[c].score <= s1_payload_r.scores[c];
      s2_target_r[c].none <= target_select[c].none || !enable_select[c];
      s2_target_r[c].bucket <= target_select[c].bucket;
    end
  end

  // Argmax, one compare level per stage
  always_comb begin
    for (int i = 0; i < HALF_CLASSES; i++) begin
      s3_upper[i] = upper_wins(s2_candidate_r[2*i], s2_candidate_r[2*i+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_payload_r <= s2_payload_r;
    s3_pass_r <= s2_pass_r;
    s3_code_r <= s2_code_r;
    s3_target_r <= s2_target_r;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s3_class_en_r[c] <= s2_candidate_r[c].enable;
    end
    for (int i = 0; i < HALF_CLASSES; i++) begin
      s3_candidate_r[i] <= pick(s2_candidate_r[2*i], s2_candidate_r[2*i+1], s3_upper[i]);
      s3_level1_r[i] <= s3_upper[i];
    end
  end

  always_comb begin
    for (int i = 0; i < QUARTER_CLASSES; i++) begin
      s4_upper[i] = upper_wins(s3_candidate_r[2*i], s3_candidate_r[2*i+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    s4_payload_r  <= s3_payload_r;
    s4_class_en_r <= s3_class_en_r;
    s4_pass_r     <= s3_pass_r;
    s4_code_r     <= s3_code_r;
    s4_target_r   <= s3_target_r;
    s4_level1_r   <= s3_level1_r;
    for (int i = 0; i < QUARTER_CLASSES; i++) begin
      s4_candidate_r[i] <= pick(s3_candidate_r[2*i], s3_candidate_r[2*i+1], s4_upper[i]);
      s4_level2_r[i] <= s4_upper[i];
    end
  end

  assign s5_upper = upper_wins(s4_candidate_r[0], s4_candidate_r[1]);

  always_ff @(posedge i_clk) begin
    s5_payload_r  <= s4_payload_r;
    s5_class_en_r <= s4_class_en_r;
    s5_pass_r     <= s4_pass_r;
    s5_code_r     <= s4_code_r;
    s5_target_r   <= s4_target_r;
    s5_winner_r   <= pick(s4_candidate_r[0], s4_candidate_r[1], s5_upper);
    s5_level1_r   <= s4_level1_r;
    s5_level2_r   <= s4_level2_r;
    s5_level3_r   <= s5_upper;
  end

  // Follow the winning side down from the last level to the class
  assign winner_index = {
    s5_level3_r, s5_level2_r[s5_level3_r], s5_level1_r[{s5_level3_r, s5_level2_r[s5_level3_r]}]
  };

  assign winner_pass = s5_pass_r[winner_index];

  // Form the decision, class 0, score 0 and no bucket when no class is enabled
  always_comb begin
    decision_nxt.target = s5_target_r[winner_index];
    decision_nxt.limited = 1'b0;
    decision_nxt.matched = s5_payload_r.matched;
    decision_nxt.corrected = s5_payload_r.corrected;
    decision_nxt.uncorrectable = s5_payload_r.uncorrectable;
    decision_nxt.bank = s5_payload_r.bank;
    decision_nxt.pass = s5_winner_r.enable && winner_pass;
    decision_nxt.code = (s5_winner_r.enable && winner_pass) ? s5_code_r[winner_index] : '0;
    decision_nxt.score = s5_winner_r.enable ? s5_winner_r.score : '0;
    decision_nxt.class_index = s5_winner_r.enable ? winner_index : '0;
    decision_nxt.region = s5_payload_r.region;
    decision_nxt.coord = s5_payload_r.coord;
    decision_nxt.seq = s5_payload_r.seq;
    decision_nxt.scores = s5_payload_r.scores;
  end

  assign decision_bits = decision_nxt;

  // Carry the sampled class enables beside the decision for the histograms
  // The register loads in every cycle and is read only with the decision's valid bit.
  always_ff @(posedge i_clk) begin
    class_en_r <= s5_class_en_r;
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
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles.
  logic [DECIDE_STAGES-1:0] after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[DECIDE_STAGES-2:0], 1'b1} : '0;
  end

  // One decision per merged event, exactly DECIDE_STAGES later
  decision_made_a :
  assert property (i_rst_n && i_event_valid |-> ##DECIDE_STAGES o_decision_valid)
  else $error("oph_decide: merged event without its decision");

  decision_source_a :
  assert property (i_rst_n && after_reset_r[DECIDE_STAGES-1] && o_decision_valid
                   |-> $past(i_event_valid, DECIDE_STAGES))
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

  // The configuration copies agree and name exactly one bank and region
  config_copies_a :
  assert property (s1_valid_r |-> s1_config_r == {CONFIG_COPIES{s1_config_r[0]}})
  else $error("oph_decide: configuration copies disagree");

  config_onehot_a :
  assert property (s1_valid_r |-> $onehot(s1_config_r[0]))
  else $error("oph_decide: configuration select is not one-hot");

  // Every copy of the load enable follows stage 4
  decision_load_a :
  assert property (s4_load_r == {STAGE4_COPIES{s4_valid_r}})
  else $error("oph_decide: decision load copies differ from the stage 4 valid bit");

  // No bucket without an enabled class, and no decision leaves decide limited
  target_none_a :
  assert property (o_decision_valid && o_class_en == '0 |-> o_decision.target.none)
  else $error("oph_decide: bucket named for a decision without an enabled class");

  not_limited_a :
  assert property (o_decision_valid |-> !o_decision.limited)
  else $error("oph_decide: decision limited before the limiter");

  // The trigger port holds between decisions
  decision_held_a :
  assert property (i_rst_n && !s5_valid_r |=> $stable(o_decision))
  else $error("oph_decide: decision changed without a valid stage 5");
`endif

endmodule
