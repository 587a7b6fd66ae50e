// Feature buffer and per-level copies

module oph_fbuf
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
) (
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,
  input  logic                                              i_stage_we,
  input  logic           [           BEAT_W-1:0]            i_stage_beat,
  input  logic           [      AXIS_DATA_W-1:0]            i_stage_data,
  input  logic           [FEATURES_PER_BEAT-1:0]            i_stage_invalid,
  input  logic           [            DEPTH-1:0]            i_copy_load,
  input  feature_index_t [        NUM_LANES-1:0][DEPTH-1:0] i_index,
  output feature_t       [        NUM_LANES-1:0][DEPTH-1:0] o_feature
);

  // A select group is one staging beat, so beat b fills group b
  localparam int GROUP_SIZE = FEATURES_PER_BEAT;
  localparam int NUM_GROUPS = NUM_FEATURES / GROUP_SIZE;
  localparam int GROUP_W = FEATURE_INDEX_W - BEAT_W;

  // Each set of level copies serves the selects of up to eight lanes
  localparam int LANES_PER_COPY = 8;
  localparam int NUM_COPIES = (NUM_LANES + LANES_PER_COPY - 1) / LANES_PER_COPY;

  // Copy load enables. An enabled register bit takes two loads of its enable, and three where
  // synthesis merges the enable into a wider cell, so one enable register loads ENABLE_BITS
  // bits of a group's entries. A branch register feeds the enables of whole groups, at most
  // 32 of them.
  localparam int MAX_LOADS = 32;
  localparam int ENABLE_BITS = 10;
  localparam int ENTRY_W = $bits(feature_t);
  localparam int GROUP_BITS = GROUP_SIZE * ENTRY_W;
  localparam int ENABLES_PER_GROUP = (GROUP_BITS + ENABLE_BITS - 1) / ENABLE_BITS;
  localparam int GROUPS_PER_BRANCH = MAX_LOADS / ENABLES_PER_GROUP;
  localparam int NUM_BRANCHES = (NUM_GROUPS + GROUPS_PER_BRANCH - 1) / GROUPS_PER_BRANCH;

  if (3 * ENABLE_BITS > MAX_LOADS || ENABLES_PER_GROUP > MAX_LOADS) begin : gen_enable_check
    $error("oph_fbuf: a copy load enable drives more than %0d loads", MAX_LOADS);
  end

  // Staging port register
  logic stage_we_r;
  logic [BEAT_W-1:0] stage_beat_r;
  logic [AXIS_DATA_W-1:0] stage_data_r;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid_r;

  // Staging buffer
  feature_t staging_r[NUM_FEATURES];

  // Register the staging port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_we_r <= 1'b0;
    end else begin
      stage_we_r <= i_stage_we;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_beat_r <= i_stage_beat;
    stage_data_r <= i_stage_data;
    stage_invalid_r <= i_stage_invalid;
  end

  // Write one beat into its group of the staging buffer
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (stage_we_r && (stage_beat_r == BEAT_W'(g))) begin
        for (int j = 0; j < GROUP_SIZE; j++) begin
          staging_r[g*GROUP_SIZE+j] <= {stage_invalid_r[j], stage_data_r[j*FEATURE_W+:FEATURE_W]};
        end
      end
    end
  end

  // Fan each load enable out to the branches of every copy set, then to the enables of every
  // slice of ENABLE_BITS bits of each group. A copy therefore loads at the end of the second
  // cycle after its i_copy_load.
  for (genvar c = 0; c < NUM_COPIES; c++) begin : gen_set
    logic [NUM_BRANCHES-1:0] branch_load_r[DEPTH];

    for (genvar k = 0; k < DEPTH; k++) begin : gen_copy_control
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          branch_load_r[k] <= '0;
        end else begin
          branch_load_r[k] <= {NUM_BRANCHES{i_copy_load[k]}};
        end
      end
    end

    // Load each copy from the one above it, level 0 from staging
    for (genvar k = 0; k < DEPTH; k++) begin : gen_copy
      feature_t [NUM_GROUPS-1:0][GROUP_SIZE-1:0] source;
      feature_t [NUM_GROUPS-1:0][GROUP_SIZE-1:0] copy_r;

      if (k == 0) begin : gen_source
        for (genvar f = 0; f < NUM_FEATURES; f++) begin : gen_entry
          assign source[f/GROUP_SIZE][f%GROUP_SIZE] = staging_r[f];
        end
      end else begin : gen_source
        assign source = gen_copy[k-1].copy_r;
      end

      for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group
        oph_slice_reg #(
          .WIDTH(GROUP_BITS),
          .SLICE(ENABLE_BITS)
        ) u_copy (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_load_early(branch_load_r[k][g/GROUPS_PER_BRANCH]),
          .i_data      (source[g]),
          .o_data      (copy_r[g])
        );
      end
    end
  end

  // Select one feature per lane and level in two registered stages
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    localparam int SET = l / LANES_PER_COPY;

    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      feature_t candidate_r[NUM_GROUPS];
      logic [GROUP_W-1:0] group_r;
      feature_t feature_r;

      // Pick one of eight within every group
      for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group
        always_ff @(posedge i_clk) begin
          candidate_r[g] <= gen_set[SET].gen_copy[k].copy_r[g][i_index[l][k][BEAT_W-1:0]];
        end
      end

      always_ff @(posedge i_clk) begin
        group_r <= i_index[l][k][FEATURE_INDEX_W-1:BEAT_W];
      end

      // Pick the group
      always_ff @(posedge i_clk) begin
        feature_r <= candidate_r[group_r];
      end

      assign o_feature[l][k] = feature_r;
    end
  end

  // Checks
`ifndef SYNTHESIS
  for (genvar k = 0; k < DEPTH; k++) begin : gen_copy_check
    // Every copy holds its event for 16 cycles
    a_copy_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_copy_load[k] |=> !i_copy_load[k] [* NUM_SLOTS - 1])
    else $error("oph_fbuf: level %0d copy reloaded within %0d cycles", k, NUM_SLOTS);

    // Each copy follows the one above it by one level
    if (k > 0) begin : gen_chain
      a_copy_chain :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && i_copy_load[k-1] |-> ##LEVEL_STAGES i_copy_load[k])
      else $error("oph_fbuf: level %0d copy did not follow level %0d", k, k - 1);
    end
  end

  // The staging buffer is stable while level 0 copies it
  a_stage_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && gen_set[0].branch_load_r[0][0] |=> !stage_we_r)
  else $error("oph_fbuf: staging written while the level 0 copy loads");

  // Every branch of every set loads its copies in the same cycle
  for (genvar c = 0; c < NUM_COPIES; c++) begin : gen_set_check
    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      a_sets_together :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          gen_set[c].branch_load_r[k] == {NUM_BRANCHES{gen_set[0].branch_load_r[k][0]}})
      else $error("oph_fbuf: level %0d copy enables of set %0d load apart", k, c);
    end
  end
`endif

endmodule
