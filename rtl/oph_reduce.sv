// Lane adder trees, bias and saturation

module oph_reduce
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL,
  localparam int BIAS_FIELDS_PER_BEAT = AXI_DATA_W / BIAS_FIELD_W,
  localparam int BIAS_BEAT_W = $clog2(BIAS_BEATS),
  localparam int BIAS_READ_W = BIAS_FIELDS_PER_BEAT * SCORE_W
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_valid,
  input  bank_t                            i_bank,
  input  region_t                          i_region,
  input  seq_t                             i_seq,
  input  lane_sums_t     [  NUM_LANES-1:0] i_sums,
  input  logic           [  NUM_LANES-1:0] i_uncorrectable,
  input  logic           [  NUM_LANES-1:0] i_corrected,
  input  bank_t                            i_load_bank,
  input  logic                             i_bias_write,
  input  logic           [BIAS_BEAT_W-1:0] i_bias_beat,
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 31:25 of every bias field are ignored by the image format.
  input  logic           [ AXI_DATA_W-1:0] i_bias_data,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic           [BIAS_BEAT_W-1:0] i_bias_read_beat,
  output logic           [BIAS_READ_W-1:0] o_bias_read_data,
  output logic                             o_valid,
  output engine_result_t                   o_result
);

  // Trees always take five levels so that the latency does not depend on NUM_LANES
  localparam int TREE_LEVELS = $clog2(MAX_LANES);
  localparam int STAGES = TREE_LEVELS + 2;

  // Register loads. The bias of a class is picked in slices of BIAS_SLICE_W bits, each by its
  // own copy of the bank and region, because a select bit takes up to eight loads per bias
  // bit. The result register is cleared in slices of RESULT_SLICE_W bits while no result is
  // due, each by its own copy of the valid bit.
  localparam int BIAS_SLICE_W = 3;
  localparam int BIAS_SLICES = (SCORE_W + BIAS_SLICE_W - 1) / BIAS_SLICE_W;
  localparam int RESULT_W = $bits(engine_result_t);
  localparam int RESULT_SLICE_W = 16;
  localparam int RESULT_SLICES = (RESULT_W + RESULT_SLICE_W - 1) / RESULT_SLICE_W;

  if (STAGES != REDUCE_STAGES) begin : gen_stage_check
    $error("oph_reduce: %0d stages built, REDUCE_STAGES is %0d", STAGES, REDUCE_STAGES);
  end

  if (TREE_LEVELS < 4) begin : gen_depth_check
    $error("oph_reduce: the bank and region copies need four tree levels");
  end

  // Bias table per bank, entry 8r + c
  score_t bias_r[NUM_BANKS][NUM_REGIONS*NUM_CLASSES];

  // Error flags of a lane or a tree node
  typedef struct packed {
    logic uncorrectable;
    logic corrected;
  } flags_t;

  // Event beside the trees, stage s holds the event s cycles after the input
  logic [STAGES:1] valid_r;
  bank_t bank_r[1:STAGES-1];
  region_t region_r[1:STAGES-1];
  seq_t seq_r[1:STAGES-1];
  flags_t lane_flags[NUM_LANES];
  flags_t flags_r;

  // Bias and sum stages
  bank_t class_bank_r[NUM_CLASSES];
  region_t class_region_r[NUM_CLASSES];
  bank_t [BIAS_SLICES-1:0] slice_bank_r[NUM_CLASSES];
  region_t [BIAS_SLICES-1:0] slice_region_r[NUM_CLASSES];
  score_t bias_select_r[NUM_CLASSES];
  logic signed [SCORE_SUM_W-1:0] total_r[NUM_CLASSES];

  // Result stage
  scores_t score;
  engine_result_t result;
  logic [RESULT_SLICES-1:0] result_valid_r;
  logic [RESULT_W-1:0] result_r;

  // Write four bias fields per beat into the loaded bank
  always_ff @(posedge i_clk) begin
    if (i_bias_write) begin
      for (int f = 0; f < BIAS_FIELDS_PER_BEAT; f++) begin
        bias_r[i_load_bank][BIAS_FIELDS_PER_BEAT*i_bias_beat+f] <=
            i_bias_data[f*BIAS_FIELD_W+:SCORE_W];
      end
    end
  end

  // Read back the loaded bank
  for (genvar f = 0; f < BIAS_FIELDS_PER_BEAT; f++) begin : gen_bias_read
    assign o_bias_read_data[f*SCORE_W+:SCORE_W] =
        bias_r[i_load_bank][BIAS_FIELDS_PER_BEAT*i_bias_read_beat+f];
  end

  // Carry the event down the stages, with copies of the valid bit for the result register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      result_valid_r <= '0;
    end else begin
      valid_r[1] <= i_valid;
      for (int s = 2; s <= STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
      result_valid_r <= {RESULT_SLICES{valid_r[STAGES-2]}};
    end
  end

  always_ff @(posedge i_clk) begin
    bank_r[1] <= i_bank;
    region_r[1] <= i_region;
    seq_r[1] <= i_seq;
    for (int s = 2; s < STAGES; s++) begin
      bank_r[s] <= bank_r[s-1];
      region_r[s] <= region_r[s-1];
      seq_r[s] <= seq_r[s-1];
    end
  end

  // OR the lanes' error flags in pairs, one level per stage beside the adders
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_flags
    assign lane_flags[l] = '{uncorrectable: i_uncorrectable[l], corrected: i_corrected[l]};
  end

  for (genvar t = 1; t <= TREE_LEVELS; t++) begin : gen_flag_tree
    localparam int NODES = MAX_LANES >> t;
    flags_t node_r[NODES];

    for (genvar n = 0; n < NODES; n++) begin : gen_node
      if (t == 1) begin : gen_or
        flags_t left;
        flags_t right;

        assign left  = (2 * n < NUM_LANES) ? lane_flags[(2*n<NUM_LANES)?2*n : 0] : '0;
        assign right = (2 * n + 1 < NUM_LANES) ? lane_flags[(2*n+1<NUM_LANES)?2*n+1 : 0] : '0;

        always_ff @(posedge i_clk) begin
          node_r[n] <= left | right;
        end
      end else begin : gen_or
        always_ff @(posedge i_clk) begin
          node_r[n] <= gen_flag_tree[t-1].node_r[2*n] | gen_flag_tree[t-1].node_r[2*n+1];
        end
      end
    end
  end

  // Hold the root's flags beside the bias stage, STAGES - 1
  always_ff @(posedge i_clk) begin
    flags_r <= gen_flag_tree[TREE_LEVELS].node_r[0];
  end

  // One adder level per stage, every class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class
    for (genvar t = 1; t <= TREE_LEVELS; t++) begin : gen_tree
      localparam int NODES = MAX_LANES >> t;
      localparam int SUM_W = LANE_SUM_W + t;
      logic signed [SUM_W-1:0] sum_r[NODES];

      for (genvar n = 0; n < NODES; n++) begin : gen_node
        if (t == 1) begin : gen_add
          // Pad missing lanes with zero
          lane_sum_t left;
          lane_sum_t right;

          assign left  = (2 * n < NUM_LANES) ? i_sums[(2*n<NUM_LANES)?2*n : 0][c] : '0;
          assign right = (2 * n + 1 < NUM_LANES) ? i_sums[(2*n+1<NUM_LANES)?2*n+1 : 0][c] : '0;

          always_ff @(posedge i_clk) begin
            sum_r[n] <= SUM_W'(left) + SUM_W'(right);
          end
        end else begin : gen_add
          always_ff @(posedge i_clk) begin
            sum_r[n] <= SUM_W'(gen_tree[t-1].sum_r[2*n]) + SUM_W'(gen_tree[t-1].sum_r[2*n+1]);
          end
        end
      end
    end

    // Copy the event's bank and region once per class, then once per bias slice, and pick the
    // bias during the last tree level
    always_ff @(posedge i_clk) begin
      class_bank_r[c]   <= bank_r[TREE_LEVELS-3];
      class_region_r[c] <= region_r[TREE_LEVELS-3];
      slice_bank_r[c]   <= {BIAS_SLICES{class_bank_r[c]}};
      slice_region_r[c] <= {BIAS_SLICES{class_region_r[c]}};
    end

    for (genvar i = 0; i < BIAS_SLICES; i++) begin : gen_bias_slice
      localparam int LSB = i * BIAS_SLICE_W;
      localparam int BITS = (LSB + BIAS_SLICE_W <= SCORE_W) ? BIAS_SLICE_W : SCORE_W - LSB;

      always_ff @(posedge i_clk) begin
        bias_select_r[c][LSB+:BITS] <=
            bias_r[slice_bank_r[c][i]][NUM_CLASSES*slice_region_r[c][i]+c][LSB+:BITS];
      end
    end

    // Add the bias wide enough that it cannot wrap
    always_ff @(posedge i_clk) begin
      total_r[c] <= SCORE_SUM_W'(gen_tree[TREE_LEVELS].sum_r[0]) + SCORE_SUM_W'(bias_select_r[c]);
    end

    // Saturate to the score range
    always_comb begin
      if (total_r[c] > SCORE_SUM_W'(SCORE_MAX)) begin
        score[c] = score_t'(SCORE_MAX);
      end else if (total_r[c] < SCORE_SUM_W'(SCORE_MIN)) begin
        score[c] = score_t'(SCORE_MIN);
      end else begin
        score[c] = score_t'(total_r[c]);
      end
    end
  end

  // Register the result, cleared in reset and while none is due, so that the results of both
  // engines can be ORed together
  assign result = '{
      uncorrectable: flags_r.uncorrectable,
      corrected: flags_r.corrected,
      bank: bank_r[STAGES-1],
      region: region_r[STAGES-1],
      seq: seq_r[STAGES-1],
      scores: score
    };

  for (genvar i = 0; i < RESULT_SLICES; i++) begin : gen_result_slice
    localparam int LSB = i * RESULT_SLICE_W;
    localparam int BITS = (LSB + RESULT_SLICE_W <= RESULT_W) ? RESULT_SLICE_W : RESULT_W - LSB;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        result_r[LSB+:BITS] <= '0;
      end else begin
        result_r[LSB+:BITS] <= result[LSB+:BITS] & {BITS{result_valid_r[i]}};
      end
    end
  end

  // Result
  assign o_valid  = valid_r[STAGES];
  assign o_result = result_r;

  // Checks
`ifndef SYNTHESIS
  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles.
  logic [STAGES-1:0] after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[STAGES-2:0], 1'b1} : '0;
  end

  latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && i_valid |-> ##REDUCE_STAGES o_valid)
  else $error("oph_reduce: result missing %0d cycles after its sums", REDUCE_STAGES);

  flags_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && after_reset_r[STAGES-1] && o_valid
      |-> o_result.uncorrectable == $past(|i_uncorrectable, STAGES)
      && o_result.corrected == $past(|i_corrected, STAGES))
  else $error("oph_reduce: error flags differ from the lanes' flags %0d cycles before", STAGES);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_copy_check
    class_copy_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && valid_r[TREE_LEVELS-2] |-> class_bank_r[c] == bank_r[TREE_LEVELS-2]
        && class_region_r[c] == region_r[TREE_LEVELS-2])
    else $error("oph_reduce: bank or region copy of class %0d differs from the event's", c);

    slice_copy_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && valid_r[TREE_LEVELS-1]
        |-> slice_bank_r[c] == {BIAS_SLICES{bank_r[TREE_LEVELS-1]}}
        && slice_region_r[c] == {BIAS_SLICES{region_r[TREE_LEVELS-1]}})
    else $error("oph_reduce: bank or region slice copy of class %0d differs from the event's", c);
  end

  result_cleared_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && !o_valid |-> o_result == '0)
  else $error("oph_reduce: result not cleared while none is due");

  result_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      result_valid_r == {RESULT_SLICES{valid_r[STAGES-1]}})
  else $error("oph_reduce: result valid copies differ from the valid bit");

  logic [STAGES:0] load_bank_in_trees;

  always_comb begin
    load_bank_in_trees[0] = i_valid && (i_bank == i_load_bank);
    for (int s = 1; s < STAGES; s++) begin
      load_bank_in_trees[s] = valid_r[s] && (bank_r[s] == i_load_bank);
    end
    load_bank_in_trees[STAGES] = valid_r[STAGES] && (o_result.bank == i_load_bank);
  end

  no_bias_write_in_flight_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_bias_write |-> !(|load_bank_in_trees))
  else
    $error(
      "oph_reduce: bias of bank %0d written while an event of it is in the trees", i_load_bank
    );

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class_check
    c_saturate_high :
    cover property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        valid_r[STAGES-1] && total_r[c] > SCORE_SUM_W'(SCORE_MAX));

    c_saturate_low :
    cover property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        valid_r[STAGES-1] && total_r[c] < SCORE_SUM_W'(SCORE_MIN));
  end
`endif

endmodule
