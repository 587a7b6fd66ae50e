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
  input  logic                                              i_ch2_we,
  input  logic           [           BEAT_W-1:0]            i_ch2_beat,
  input  ch2_features_t                                     i_ch2_features,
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
  localparam int SLICES_PER_GROUP = ENABLES_PER_GROUP;
  localparam int NUM_BRANCHES = (NUM_GROUPS + GROUPS_PER_BRANCH - 1) / GROUPS_PER_BRANCH;

  // Select copies. A copy of the entry one-hot steers SELECT_BITS bits of every group, and the
  // group one-hot steers the whole entry once. Synthesis can fold the group select into the
  // cells of the entry select and then take a copy twice for one bit, so a copy steers three
  // bits of each group (24 pins) rather than four.
  localparam int SELECT_BITS = 3;
  localparam int SELECT_COPIES = (ENTRY_W + SELECT_BITS - 1) / SELECT_BITS;

  if (3 * ENABLE_BITS > MAX_LOADS || ENABLES_PER_GROUP > MAX_LOADS) begin : gen_enable_check
    $error("oph_fbuf: a copy load enable drives more than %0d loads", MAX_LOADS);
  end

  if (SELECT_BITS * NUM_GROUPS > MAX_LOADS || ENTRY_W > MAX_LOADS) begin : gen_select_check
    $error("oph_fbuf: a select copy drives more than %0d loads", MAX_LOADS);
  end

  // Staging port register and buffer
  logic [AXIS_DATA_W-1:0] stage_data_r;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid_r;
  feature_t [GROUP_SIZE-1:0] stage_word;
  feature_t [CH2_BEATS-1:0][GROUP_SIZE-1:0] ch2_word;
  feature_t [NUM_GROUPS-1:0][GROUP_SIZE-1:0] staging;
  logic [NUM_GROUPS-1:0] stage_write;
  logic [NUM_GROUPS-1:0][CH2_BEATS-1:0] ch2_write;

  // Copy loads, one cycle behind the port
  logic [DEPTH-1:0] copy_load_r;

  // Register the staging data
  always_ff @(posedge i_clk) begin
    stage_data_r <= i_stage_data;
    stage_invalid_r <= i_stage_invalid;
  end

  for (genvar j = 0; j < GROUP_SIZE; j++) begin : gen_stage_entry
    assign stage_word[j] = {stage_invalid_r[j], stage_data_r[j*FEATURE_W+:FEATURE_W]};
  end

  // Split the second channel's features into its two beats
  // The port holds them from the write through the next cycle, in which the groups load, so
  // they are not registered here.
  for (genvar k = 0; k < CH2_BEATS; k++) begin : gen_ch2_beat
    for (genvar j = 0; j < GROUP_SIZE; j++) begin : gen_entry
      localparam int FEATURE = k * GROUP_SIZE + j;

      assign ch2_word[k][j] = {
        i_ch2_features.invalid[FEATURE], i_ch2_features.data[FEATURE*FEATURE_W+:FEATURE_W]
      };
    end
  end

  // Write one beat into its group of the staging buffer
  // The beat is decoded from the port a cycle ahead, and each group registers its own write
  // enable in copies, so that no decoded net drives the whole group. The second channel
  // writes its two beats into groups BEAT and BEAT + 1 in one cycle, and each group steers
  // its data from the stream or from either beat of the second channel under slice copies
  // of the choice.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_stage
    logic [SLICES_PER_GROUP-1:0][CH2_BEATS-1:0] ch2_pick_r;
    logic [GROUP_BITS-1:0] stage_bits;
    logic [CH2_BEATS-1:0][GROUP_BITS-1:0] ch2_bits;
    logic [GROUP_BITS-1:0] group_word;

    assign stage_bits = stage_word;
    assign ch2_bits = ch2_word;

    assign stage_write[g] = i_stage_we && (i_stage_beat == BEAT_W'(g));

    for (genvar k = 0; k < CH2_BEATS; k++) begin : gen_ch2_write
      if (g >= k && g - k <= CH2_LAST_BEAT_INDEX) begin : gen_reach
        assign ch2_write[g][k] = i_ch2_we && (i_ch2_beat == BEAT_W'(g - k));
      end else begin : gen_reach
        assign ch2_write[g][k] = 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      ch2_pick_r <= {SLICES_PER_GROUP{ch2_write[g]}};
    end

    for (genvar s = 0; s < SLICES_PER_GROUP; s++) begin : gen_slice
      localparam int LSB = s * ENABLE_BITS;
      localparam int SLICE_W = (GROUP_BITS - LSB < ENABLE_BITS) ? GROUP_BITS - LSB : ENABLE_BITS;

      always_comb begin
        group_word[LSB+:SLICE_W] = stage_bits[LSB+:SLICE_W];
        for (int k = 0; k < CH2_BEATS; k++) begin
          if (ch2_pick_r[s][k]) begin
            group_word[LSB+:SLICE_W] = ch2_bits[k][LSB+:SLICE_W];
          end
        end
      end
    end

    oph_slice_reg #(
      .WIDTH(GROUP_BITS),
      .SLICE(ENABLE_BITS)
    ) u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_early(stage_write[g] || (ch2_write[g] != '0)),
      .i_data      (group_word),
      .o_data      (staging[g])
    );
  end

  // Delay each copy load by a cycle
  // The select reads the copies a cycle after the index arrives, so every copy loads a cycle
  // later than the port asks. Level 0 still takes the same staging data, because the staging
  // buffer is not written in the cycle after a level 0 load (stage_stable_a).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_load_r <= '0;
    end else begin
      copy_load_r <= i_copy_load;
    end
  end

  // Fan each load enable out to the branches of every copy set, then to the enables of every
  // slice of ENABLE_BITS bits of each group. A copy therefore loads at the end of the third
  // cycle after its i_copy_load.
  for (genvar c = 0; c < NUM_COPIES; c++) begin : gen_set
    logic [NUM_BRANCHES-1:0] branch_load_r[DEPTH];

    for (genvar k = 0; k < DEPTH; k++) begin : gen_copy_control
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          branch_load_r[k] <= '0;
        end else begin
          branch_load_r[k] <= {NUM_BRANCHES{copy_load_r[k]}};
        end
      end
    end

    // Load each copy from the one above it, level 0 from staging
    for (genvar k = 0; k < DEPTH; k++) begin : gen_copy
      feature_t [NUM_GROUPS-1:0][GROUP_SIZE-1:0] source;
      feature_t [NUM_GROUPS-1:0][GROUP_SIZE-1:0] copy_r;

      if (k == 0) begin : gen_source
        assign source = staging;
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
  // The first stage decodes the index into one-hot selects in copies, and the second steers
  // the copy under them.
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    localparam int SET = l / LANES_PER_COPY;

    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      logic [GROUP_SIZE-1:0] entry_hit;
      logic [NUM_GROUPS-1:0] group_hit;
      logic [SELECT_COPIES-1:0][GROUP_SIZE-1:0] entry_select_r;
      logic [NUM_GROUPS-1:0] group_select_r;
      logic [GROUP_SIZE-1:0][ENTRY_W-1:0] entry_mask;
      logic [NUM_GROUPS-1:0][ENTRY_W-1:0] group_word;
      logic [ENTRY_W-1:0] feature_nxt;
      feature_t feature_r;

      // Decode the index
      for (genvar j = 0; j < GROUP_SIZE; j++) begin : gen_entry_hit
        assign entry_hit[j] = i_index[l][k][BEAT_W-1:0] == BEAT_W'(j);
      end

      for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group_hit
        assign group_hit[g] = i_index[l][k][FEATURE_INDEX_W-1:BEAT_W] == GROUP_W'(g);
      end

      always_ff @(posedge i_clk) begin
        entry_select_r <= {SELECT_COPIES{entry_hit}};
        group_select_r <= group_hit;
      end

      // Spread each entry's select over the bits that its copies steer
      for (genvar j = 0; j < GROUP_SIZE; j++) begin : gen_entry_mask
        for (genvar b = 0; b < ENTRY_W; b++) begin : gen_bit
          assign entry_mask[j][b] = entry_select_r[b/SELECT_BITS][j];
        end
      end

      // Pick the entry within every group
      always_comb begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          group_word[g] = '0;
          for (int j = 0; j < GROUP_SIZE; j++) begin
            group_word[g] |= entry_mask[j] & gen_set[SET].gen_copy[k].copy_r[g][j];
          end
        end
      end

      // Pick the group
      always_comb begin
        feature_nxt = '0;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          feature_nxt |= {ENTRY_W{group_select_r[g]}} & group_word[g];
        end
      end

      always_ff @(posedge i_clk) begin
        feature_r <= feature_nxt;
      end

      assign o_feature[l][k] = feature_r;
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic [NUM_GROUPS-1:0] ch2_groups;
  logic [NUM_GROUPS-1:0] stage_loading;
  logic ch2_loading;
  logic ch2_adjacent;

  // Follow the loads of the staging groups, a cycle after their writes
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ch2_groups[g] = (ch2_write[g] != '0);
    end
  end

  assign ch2_adjacent = ($countones(ch2_groups) == 2) && ((ch2_groups & stage_write) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_loading <= '0;
      ch2_loading   <= 1'b0;
    end else begin
      stage_loading <= stage_write | ch2_groups;
      ch2_loading   <= i_ch2_we;
    end
  end

  // The second channel writes two adjacent groups, never one that the stream writes then
  ch2_groups_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_ch2_we |-> i_ch2_beat <= BEAT_W'(CH2_LAST_BEAT_INDEX) && ch2_adjacent)
  else $error("oph_fbuf: second channel write at beat %0d meets the stream", i_ch2_beat);

  // Its features hold through the load
  ch2_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_ch2_we |=> $stable(i_ch2_features))
  else $error("oph_fbuf: second channel features changed before the staging load");

  // The second channel's write never meets a level 0 copy of the engine's last event
  ch2_copy_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_copy_load[0] |-> !ch2_loading ##1 !ch2_loading ##1 !ch2_loading)
  else $error("oph_fbuf: second channel staging write meets a level 0 copy");

  for (genvar k = 0; k < DEPTH; k++) begin : gen_copy_check
    // Every copy holds its event for 16 cycles
    copy_spacing_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && i_copy_load[k] |=> !i_copy_load[k] [* NUM_SLOTS - 1])
    else $error("oph_fbuf: level %0d copy reloaded within %0d cycles", k, NUM_SLOTS);

    // Each copy follows the one above it by one level
    if (k > 0) begin : gen_chain
      copy_chain_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          i_rst_n && i_copy_load[k-1] |-> ##LEVEL_STAGES i_copy_load[k])
      else $error("oph_fbuf: level %0d copy did not follow level %0d", k, k - 1);
    end
  end

  // The staging buffer holds from the level 0 load request until the delayed load has taken it
  stage_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_copy_load[0] |-> stage_loading == '0 ##1 stage_loading == '0
      ##1 stage_loading == '0)
  else $error("oph_fbuf: staging written while the level 0 copy loads");

  // Every branch of every set loads its copies in the same cycle
  for (genvar c = 0; c < NUM_COPIES; c++) begin : gen_set_check
    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      sets_together_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          gen_set[c].branch_load_r[k] == {NUM_BRANCHES{gen_set[0].branch_load_r[k][0]}})
      else $error("oph_fbuf: level %0d copy enables of set %0d load apart", k, c);
    end
  end

  // Each select takes the entry that its index names
  // The reference registers the indexed entry beside the select, because in Verilator 5.052
  // $past of a signal declared in a generate loop takes the value of the loop's first pass.
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_check
    localparam int SET = l / LANES_PER_COPY;

    for (genvar k = 0; k < DEPTH; k++) begin : gen_level
      feature_index_t index_r;
      logic known_r;
      feature_t expected_r;

      always_ff @(posedge i_clk) begin
        index_r <= i_index[l][k];
        expected_r <= gen_set[SET].gen_copy[k].copy_r[index_r[FEATURE_INDEX_W-1:BEAT_W]][
            index_r[BEAT_W-1:0]];
      end

      // Skip the first cycle after reset, in which the reference may still hold power-up values
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          known_r <= 1'b0;
        end else begin
          known_r <= !$isunknown(index_r);
        end
      end

      select_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          i_rst_n && known_r |-> gen_lane[l].gen_level[k].feature_r === expected_r)
      else $error("oph_fbuf: lane %0d level %0d selected a feature its index does not name", l, k);

      select_copies_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          gen_lane[l].gen_level[k].entry_select_r
          === {SELECT_COPIES{gen_lane[l].gen_level[k].entry_select_r[0]}})
      else $error("oph_fbuf: lane %0d level %0d entry select copies differ", l, k);
    end
  end
`endif

endmodule
