// Tree engine

module oph_engine
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL,
  parameter bit ENGINE_ID = 1'b0
) (
  input  logic                                                                 i_clk,
  input  logic                                                                 i_rst_n,
  input  logic                                                                 i_stage_we,
  input  logic            [                    BEAT_W-1:0]                     i_stage_beat,
  input  logic            [               AXIS_DATA_W-1:0]                     i_stage_data,
  input  logic            [         FEATURES_PER_BEAT-1:0]                     i_stage_invalid,
  input  logic                                                                 i_ch2_we,
  input  logic            [                    BEAT_W-1:0]                     i_ch2_beat,
  input  ch2_features_t                                                        i_ch2_features,
  input  logic            [              START_COPIES-1:0]                     i_start,
  input  region_t                                                              i_start_region,
  input  seq_t                                                                 i_start_seq,
  input  bank_t                                                                i_start_bank,
  output logic                                                                 o_result_valid,
  output engine_result_t                                                       o_result,
  output logic                                                                 o_ue_valid,
  output ecc_report_t                                                          o_ue,
  output logic                                                                 o_ce_valid,
  output ecc_report_t                                                          o_ce,
  input  bank_t                                                                i_load_bank,
  input  logic                                                                 i_load_clear,
  input  logic                                                                 i_load_we,
  input  load_section_e                                                        i_load_section,
  input  logic            [                   LEVEL_W-1:0]                     i_load_level,
  input  model_addr_t                                                          i_load_addr,
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 23 of every lane field carries no data, and neither do the bits past the last field.
  input  logic            [load_data_width(NUM_LANES)-1:0]                     i_load_data,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                                                 i_readback_start,
  output logic                                                                 o_readback_done,
  output logic                                                                 o_readback_mismatch,
  output logic                                                                 o_readback_ecc_err,
  input  logic                                                                 i_scrub_enable,
  input  logic            [          SCRUB_INTERVAL_W-1:0]                     i_scrub_interval,
  input  logic            [                 NUM_BANKS-1:0]                     i_bank_valid,
  input  logic            [                 NUM_BANKS-1:0]                     i_load_claim,
  output logic            [                 NUM_BANKS-1:0]                     o_scrub_released,
  input  logic                                                                 i_inject_start,
  input  inject_request_t                                                      i_inject_request,
  input  logic                                                                 i_inject_cancel,
  output logic                                                                 o_inject_done,
  output logic                                                                 o_inject_refused,
  output logic                                                                 o_inject_aborted,
  output logic                                                                 o_scrub_report_valid,
  output scrub_report_t                                                        o_scrub_report,
  output logic            [                 NUM_BANKS-1:0]                     o_scrub_count_ce,
  output logic            [                 NUM_BANKS-1:0]                     o_scrub_count_ue,
  output model_addr_t     [                 NUM_BANKS-1:0]                     o_scrub_position,
  output logic            [                 NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] o_scrub_sweeps
);

  // Walk timing. A tree input fed from control stage p reaches the lanes DIST_STAGES cycles
  // later, in walk cycle p + 1, when control stage p + DIST_STAGES holds the slot. Walk cycle
  // 0 is the level 0 read at the lanes' inputs. A lane output of walk cycle w is therefore seen
  // beside control stage w + WALK_SHIFT. Every RAM read takes two cycles, the read and the
  // register after the bank select, before its word is used.
  localparam int WALK_SHIFT = DIST_STAGES - 1;
  localparam int READ_STAGES = 2;
  localparam int LEAF_READ = DEPTH * LEVEL_STAGES;
  localparam int SUMS_READY = LEAF_READ + LEAF_STAGES + 1;
  localparam int LEAF_GATE = SUMS_READY - 4;
  localparam int LEAF_ACCUMULATE = SUMS_READY - 3;
  localparam int LEAF_RESULT = SUMS_READY - 2;
  localparam int SLOT_REPORT = SUMS_READY - 1;
  localparam int SUMS_STAGE = SUMS_READY + WALK_SHIFT;
  localparam int REPORT_STAGE = SLOT_REPORT + WALK_SHIFT + COLLECT_STAGES;
  localparam int CONTROL_STAGES = ((SUMS_STAGE > REPORT_STAGE) ? SUMS_STAGE : REPORT_STAGE) + 1;

  // Bias table
  localparam int BIAS_FIELDS_PER_BEAT = AXI_DATA_W / BIAS_FIELD_W;
  localparam int BIAS_BEAT_W = $clog2(BIAS_BEATS);
  localparam int BIAS_READ_W = BIAS_FIELDS_PER_BEAT * SCORE_W;
  localparam slot_t LAST_SLOT = slot_t'(NUM_SLOTS - 1);

  // Tree shapes. Every tree register drives at most MAX_LOADS loads, counted through buffers
  // and inverters. A lane takes up to MAX_LOADS loads on some bits of its inputs, so every lane
  // has a last-stage register of its own, and the register above feeds the last-stage registers
  // of up to 32 lanes. The lane write data has a pipeline per lane.
  localparam int MAX_LOADS = 32;
  localparam int LANE_INPUT_LOADS = 32;
  localparam int WALK_LEAF_FANOUT = MAX_LOADS / LANE_INPUT_LOADS;
  localparam int WALK_FANOUT = 32;
  localparam int LOAD_LEAF_FANOUT = MAX_LOADS / LANE_INPUT_LOADS;
  localparam int LOAD_FANOUT = 32;
  localparam int SCRUB_LEAF_FANOUT = MAX_LOADS / LANE_INPUT_LOADS;
  localparam int SCRUB_FANOUT = 32;
  localparam int INJECT_LEAF_FANOUT = MAX_LOADS / LANE_INPUT_LOADS;
  localparam int INJECT_FANOUT = 32;

  if (WALK_LEAF_FANOUT * LANE_INPUT_LOADS > MAX_LOADS || WALK_FANOUT > MAX_LOADS
      || LOAD_LEAF_FANOUT * LANE_INPUT_LOADS > MAX_LOADS || LOAD_FANOUT > MAX_LOADS
      || SCRUB_LEAF_FANOUT * LANE_INPUT_LOADS > MAX_LOADS || SCRUB_FANOUT > MAX_LOADS
      || INJECT_LEAF_FANOUT * LANE_INPUT_LOADS > MAX_LOADS || INJECT_FANOUT > MAX_LOADS)
  begin : gen_fanout_check
    $error("oph_engine: a distribution tree register drives more than %0d loads", MAX_LOADS);
  end

  if (LEVEL_STAGES != 5 || LEAF_STAGES != 5) begin : gen_stage_check
    $error("oph_engine: built for 5 level and 5 leaf stages");
  end

  if (ISSUE_STAGES != 1 || DIST_STAGES < 1) begin : gen_issue_check
    $error("oph_engine: built for one issue stage and at least one distribution stage");
  end

  typedef struct packed {
    slot_t slot;
    logic first;
    logic last;
    bank_t bank;
    region_t region;
    seq_t seq;
  } control_t;

  // Slices of the issued slot, one per start copy
  localparam int ISSUE_W = $bits(control_t);
  localparam int ISSUE_SLICE_W = (ISSUE_W + START_COPIES - 1) / START_COPIES;

  if (START_COPIES < 1 || ISSUE_SLICE_W * (START_COPIES - 1) >= ISSUE_W) begin : gen_copy_check
    $error("oph_engine: %0d start copies leave a slice of the issue select empty", START_COPIES);
  end

  // Walk command to every lane
  typedef struct packed {
    logic [DEPTH-1:0] read_next;
    bank_t [DEPTH-1:0] read_bank;
    slot_t issue_slot;
    logic leaf_read_next;
    bank_t leaf_read_bank;
    region_t region;
    logic accumulate_next;
    logic first_next;
    logic result_next;
  } walk_command_t;

  localparam walk_command_t WALK_RESET = '{
    read_next: '1,
    leaf_read_next: 1'b1,
    accumulate_next: 1'b1,
    first_next: 1'b1,
    result_next: 1'b1,
    default: '0
  };

  // Load and readback command to every lane
  typedef struct packed {
    bank_t bank;
    logic node_write;
    logic node_read;
    logic [LEVEL_W-1:0] node_level;
    logic [NODE_ADDR_W-1:0] node_addr;
    logic leaf_write;
    logic leaf_read;
    model_addr_t leaf_addr;
    logic tag_write;
    lane_index_t tag_lane;
    slot_tag_t [NUM_SLOTS-1:0] tag_data;
    logic tag_read;
    logic clear_write;
    logic clear_read;
  } load_command_t;

  localparam load_command_t LOAD_RESET = '{
    node_write: 1'b1,
    node_read: 1'b1,
    leaf_write: 1'b1,
    leaf_read: 1'b1,
    tag_write: 1'b1,
    tag_read: 1'b1,
    clear_write: 1'b1,
    clear_read: 1'b1,
    default: '0
  };

  localparam scrub_command_t SCRUB_RESET_ONE = '{
    node_read: 1'b1,
    leaf_read: 1'b1,
    flush: 1'b1,
    default: '0
  };
  localparam scrub_command_t [NUM_BANKS-1:0] SCRUB_RESET = {NUM_BANKS{SCRUB_RESET_ONE}};

  localparam inject_command_t INJECT_RESET = '{read: 1'b1, write: 1'b1, default: '0};

  // Control pipeline
  logic [CONTROL_STAGES-1:0] control_valid_r;
  control_t control_r[CONTROL_STAGES];
  logic issue_valid_nxt;
  control_t issue_nxt;
  control_t start_control;
  control_t next_control;
  logic issue_continue;
  logic [DEPTH-1:0] copy_load;

  // Distribution tree inputs and lane ends
  walk_command_t walk_command;
  walk_command_t [NUM_LANES-1:0] lane_walk;
  memory_mask_t [NUM_BANKS-1:0] walk_busy;
  load_command_t load_command;
  load_command_t [NUM_LANES-1:0] lane_load;
  node_data_t [NUM_LANES-1:0] lane_write_in;
  node_data_t [NUM_LANES-1:0] lane_write;
  scrub_command_t [NUM_BANKS-1:0] scrub_command;
  scrub_command_t [NUM_LANES-1:0][NUM_BANKS-1:0] lane_scrub;
  inject_command_t inject_command;
  inject_command_t [NUM_LANES-1:0] lane_inject;

  // Bias table writes
  logic bias_write_r;
  bank_t bias_bank_r;
  logic [BIAS_BEAT_W-1:0] bias_beat_r;
  logic [AXI_DATA_W-1:0] bias_data_r;

  // Readback commands
  logic readback_busy;
  logic readback_node_read;
  logic readback_node_select;
  logic [LEVEL_W-1:0] readback_level;
  logic [NODE_ADDR_W-1:0] readback_node_addr;
  logic readback_tag_read;
  logic readback_leaf_read;
  model_addr_t readback_leaf_addr;
  logic [BIAS_BEAT_W-1:0] readback_bias_beat;
  logic [BIAS_READ_W-1:0] bias_read_data;

  // Lane results
  feature_index_t [NUM_LANES-1:0][DEPTH-1:0] lane_index;
  feature_t [NUM_LANES-1:0][DEPTH-1:0] lane_feature;
  lane_sums_t [NUM_LANES-1:0] lane_sums;
  logic [NUM_LANES-1:0] lane_uncorrectable;
  logic [NUM_LANES-1:0] lane_corrected;
  slot_report_t [NUM_LANES-1:0] lane_slot_report;
  logic [NUM_LANES-1:0] node_mismatch;
  logic [NUM_LANES-1:0] node_ecc_err;
  logic [NUM_LANES-1:0] leaf_mismatch;
  logic [NUM_LANES-1:0] leaf_ecc_err;
  lane_scrub_result_t [NUM_LANES-1:0][NUM_BANKS-1:0] lane_scrub_result;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] lane_writeback_busy;

  // Collected lane outputs
  logic [NUM_BANKS-1:0] writeback_busy;
  scrub_finding_t [NUM_BANKS-1:0] scrub_finding;
  logic lanes_mismatch;
  logic lanes_ecc_err;

  // Issue slots 0 to 15 on consecutive cycles after a start
  assign issue_continue = control_valid_r[0] && (control_r[0].slot != LAST_SLOT);

  always_comb begin
    start_control = '{
      slot: '0,
      first: 1'b1,
      last: 1'b0,
      bank: i_start_bank,
      region: i_start_region,
      seq: i_start_seq
    };
    next_control = control_r[0];
    next_control.first = 1'b0;
    next_control.last = 1'b0;
    if (issue_continue) begin
      next_control.slot = control_r[0].slot + 1'b1;
      next_control.last = (control_r[0].slot + 1'b1) == LAST_SLOT;
    end
  end

  // Select each slice of the issued slot with its own copy of the start, the valid bit with
  // the last, so that no copy drives more than MAX_LOADS loads
  for (genvar c = 0; c < START_COPIES; c++) begin : gen_issue_slice
    localparam int LSB = c * ISSUE_SLICE_W;
    localparam int WIDTH = (ISSUE_W - LSB < ISSUE_SLICE_W) ? ISSUE_W - LSB : ISSUE_SLICE_W;

    assign issue_nxt[LSB+:WIDTH] = i_start[c] ? start_control[LSB+:WIDTH] :
        next_control[LSB+:WIDTH];
  end

  assign issue_valid_nxt = i_start[START_COPIES-1] || issue_continue;

  // Carry every slot down the control pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      control_valid_r <= '0;
    end else begin
      control_valid_r <= {control_valid_r[CONTROL_STAGES-2:0], issue_valid_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    control_r[0] <= issue_nxt;
    for (int p = 1; p < CONTROL_STAGES; p++) begin
      control_r[p] <= control_r[p-1];
    end
  end

  // Take each walk command from the control stage one cycle ahead of its walk cycle. The leaf
  // registers the accumulate, first-slot and result strobes once more before it uses them.
  always_comb begin
    walk_command.read_next[0] = issue_valid_nxt;
    walk_command.read_bank[0] = issue_nxt.bank;
    walk_command.issue_slot   = issue_nxt.slot;
    for (int k = 1; k < DEPTH; k++) begin
      walk_command.read_next[k] = control_valid_r[LEVEL_STAGES*k-1];
      walk_command.read_bank[k] = control_r[LEVEL_STAGES*k-1].bank;
    end
    walk_command.leaf_read_next = control_valid_r[LEAF_READ-1];
    walk_command.leaf_read_bank = control_r[LEAF_READ-1].bank;
    walk_command.region = control_r[LEAF_GATE].region;
    walk_command.accumulate_next = control_valid_r[LEAF_ACCUMULATE-1];
    walk_command.first_next = control_valid_r[LEAF_GATE] && control_r[LEAF_GATE].first;
    walk_command.result_next = control_valid_r[LEAF_RESULT-1] && control_r[LEAF_RESULT-1].last;
  end

  // Tell the scrubber which RAMs these walk commands will read
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 0; k < DEPTH; k++) begin
        walk_busy[b][k] = walk_command.read_next[k] && (walk_command.read_bank[k] == bank_t'(b));
      end
      walk_busy[b][MEMORY_LEAF] = walk_command.leaf_read_next
          && (walk_command.leaf_read_bank == bank_t'(b));
    end
  end

  oph_distribute #(
    .WIDTH      ($bits(walk_command_t)),
    .NUM_OUTPUTS(NUM_LANES),
    .LEAF_FANOUT(WALK_LEAF_FANOUT),
    .FANOUT     (WALK_FANOUT),
    .STAGES     (DIST_STAGES),
    .RESET_MASK (WALK_RESET)
  ) u_walk_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_data (walk_command),
    .o_data (lane_walk)
  );

  // Load each level copy two cycles before slot 0 selects from it
  for (genvar k = 0; k < DEPTH; k++) begin : gen_copy_load
    localparam int STAGE = LEVEL_STAGES * k + READ_STAGES - 2 + WALK_SHIFT;

    assign copy_load[k] = control_valid_r[STAGE] && control_r[STAGE].first;
  end

  // Feature buffer
  oph_fbuf #(
    .NUM_LANES(NUM_LANES)
  ) u_fbuf (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stage_we     (i_stage_we),
    .i_stage_beat   (i_stage_beat),
    .i_stage_data   (i_stage_data),
    .i_stage_invalid(i_stage_invalid),
    .i_ch2_we       (i_ch2_we),
    .i_ch2_beat     (i_ch2_beat),
    .i_ch2_features (i_ch2_features),
    .i_copy_load    (copy_load),
    .i_index        (lane_index),
    .o_feature      (lane_feature)
  );

  // Readback sequencer
  oph_readback u_readback (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start         (i_readback_start),
    .i_load_clear    (i_load_clear),
    .i_bias_write    (bias_write_r),
    .i_bias_data     (bias_data_r),
    .i_bias_read_data(bias_read_data),
    .i_lanes_mismatch(lanes_mismatch),
    .i_lanes_ecc_err (lanes_ecc_err),
    .o_busy          (readback_busy),
    .o_node_read     (readback_node_read),
    .o_node_select   (readback_node_select),
    .o_node_level    (readback_level),
    .o_node_addr     (readback_node_addr),
    .o_tag_read      (readback_tag_read),
    .o_leaf_read     (readback_leaf_read),
    .o_leaf_addr     (readback_leaf_addr),
    .o_bias_read_beat(readback_bias_beat),
    .o_done          (o_readback_done),
    .o_mismatch      (o_readback_mismatch),
    .o_ecc_err       (o_readback_ecc_err)
  );

  // Merge the readback commands into the load bus
  always_comb begin
    load_command.bank = i_load_bank;
    load_command.node_write = i_load_we && (i_load_section == SECTION_NODE);
    load_command.node_read = readback_node_read;
    load_command.node_level = readback_node_select ? readback_level : i_load_level;
    load_command.node_addr = readback_node_select ? readback_node_addr : NODE_ADDR_W'(i_load_addr);
    load_command.leaf_write = i_load_we && (i_load_section == SECTION_LEAF);
    load_command.leaf_read = readback_leaf_read;
    load_command.leaf_addr = readback_leaf_read ? readback_leaf_addr : i_load_addr;
    load_command.tag_write = i_load_we && (i_load_section == SECTION_TAG);
    load_command.tag_lane = i_load_addr[LANE_W-1:0];
    load_command.tag_read = readback_tag_read;
    load_command.clear_write = i_load_clear;
    load_command.clear_read = i_readback_start;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      load_command.tag_data[s] = i_load_data[8*s+:$bits(slot_tag_t)];
    end
  end

  oph_distribute #(
    .WIDTH      ($bits(load_command_t)),
    .NUM_OUTPUTS(NUM_LANES),
    .LEAF_FANOUT(LOAD_LEAF_FANOUT),
    .FANOUT     (LOAD_FANOUT),
    .STAGES     (DIST_STAGES),
    .RESET_MASK (LOAD_RESET)
  ) u_load_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_data (load_command),
    .o_data (lane_load)
  );

  // Give each lane its own field through a pipeline of the same depth
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_write
    assign lane_write_in[l] = i_load_data[IMAGE_NODE_W*l+:NODE_DATA_W];
  end

  oph_distribute #(
    .WIDTH      ($bits(node_data_t)),
    .NUM_OUTPUTS(NUM_LANES),
    .STAGES     (DIST_STAGES),
    .SLICED     (1'b1)
  ) u_write_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_data (lane_write_in),
    .o_data (lane_write)
  );

  // Register the bias writes for the reduce unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_write_r <= 1'b0;
    end else begin
      bias_write_r <= i_load_we && (i_load_section == SECTION_BIAS);
    end
  end

  always_ff @(posedge i_clk) begin
    bias_data_r <= i_load_data[AXI_DATA_W-1:0];
    bias_bank_r <= i_load_bank;
    bias_beat_r <= BIAS_BEAT_W'(i_load_addr);
  end

  // Scrubber
  oph_scrub #(
    .NUM_LANES     (NUM_LANES),
    .ENGINE_ID     (int'(ENGINE_ID)),
    .RESULT_LATENCY(SCRUB_RESULT_LATENCY),
    .BUSY_LATENCY  (SCRUB_BUSY_LATENCY)
  ) u_scrub (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_enable        (i_scrub_enable),
    .i_interval      (i_scrub_interval),
    .i_bank_valid    (i_bank_valid),
    .i_load_claim    (i_load_claim),
    .o_released      (o_scrub_released),
    .i_walk_busy     (walk_busy),
    .o_command       (scrub_command),
    .o_inject        (inject_command),
    .i_finding       (scrub_finding),
    .i_writeback_busy(writeback_busy),
    .i_inject_start  (i_inject_start),
    .i_inject_request(i_inject_request),
    .i_inject_cancel (i_inject_cancel),
    .o_inject_done   (o_inject_done),
    .o_inject_refused(o_inject_refused),
    .o_inject_aborted(o_inject_aborted),
    .o_report_valid  (o_scrub_report_valid),
    .o_report        (o_scrub_report),
    .o_count_ce      (o_scrub_count_ce),
    .o_count_ue      (o_scrub_count_ue),
    .o_position      (o_scrub_position),
    .o_sweeps        (o_scrub_sweeps)
  );

  // Scrub and injection commands enter their trees beside the walk commands
  oph_distribute #(
    .WIDTH      ($bits(SCRUB_RESET)),
    .NUM_OUTPUTS(NUM_LANES),
    .LEAF_FANOUT(SCRUB_LEAF_FANOUT),
    .FANOUT     (SCRUB_FANOUT),
    .STAGES     (DIST_STAGES),
    .RESET_MASK (SCRUB_RESET)
  ) u_scrub_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_data (scrub_command),
    .o_data (lane_scrub)
  );

  oph_distribute #(
    .WIDTH      ($bits(inject_command_t)),
    .NUM_OUTPUTS(NUM_LANES),
    .LEAF_FANOUT(INJECT_LEAF_FANOUT),
    .FANOUT     (INJECT_FANOUT),
    .STAGES     (DIST_STAGES),
    .RESET_MASK (INJECT_RESET)
  ) u_inject_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_data (inject_command),
    .o_data (lane_inject)
  );

  // Lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    walk_command_t walk;
    load_command_t load;
    scrub_command_t [NUM_BANKS-1:0] scrub;
    model_addr_t leaf_addr;
    logic walk_ue;
    logic walk_ce;
    memory_t walk_memory;
    ecc_check_t walk_syndrome;
    lane_scrub_result_t [NUM_BANKS-1:0] node_scrub;
    logic [NUM_BANKS-1:0] node_writeback_busy;
    logic tag_write;

    assign walk  = lane_walk[l];
    assign load  = lane_load[l];
    assign scrub = lane_scrub[l];

    // Pick the tag write of this lane from the broadcast load command
    assign tag_write = load.tag_write && (load.tag_lane == lane_index_t'(l));

    oph_lane #(
      .LANE_INDEX(lane_index_t'(l))
    ) u_lane (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_read_next        (walk.read_next),
      .i_read_bank        (walk.read_bank),
      .i_issue_slot       (walk.issue_slot),
      .o_index            (lane_index[l]),
      .i_feature          (lane_feature[l]),
      .o_leaf_addr        (leaf_addr),
      .o_walk_ue          (walk_ue),
      .o_walk_ce          (walk_ce),
      .o_walk_memory      (walk_memory),
      .o_walk_syndrome    (walk_syndrome),
      .i_load_bank        (load.bank),
      .i_node_write       (load.node_write),
      .i_node_read        (load.node_read),
      .i_node_level       (load.node_level),
      .i_node_addr        (load.node_addr),
      .i_node_data        (lane_write[l]),
      .i_clear_write      (load.clear_write),
      .i_clear_read       (load.clear_read),
      .o_readback_mismatch(node_mismatch[l]),
      .o_readback_ecc_err (node_ecc_err[l]),
      .i_scrub            (scrub),
      .i_inject           (lane_inject[l]),
      .o_scrub_node       (node_scrub),
      .o_writeback_busy   (node_writeback_busy)
    );

    oph_leaf #(
      .LANE_INDEX(lane_index_t'(l))
    ) u_leaf (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_read_next          (walk.leaf_read_next),
      .i_read_bank          (walk.leaf_read_bank),
      .i_walk_addr          (leaf_addr),
      .i_walk_ue            (walk_ue),
      .i_walk_ce            (walk_ce),
      .i_walk_memory        (walk_memory),
      .i_walk_syndrome      (walk_syndrome),
      .i_region             (walk.region),
      .i_accumulate_next    (walk.accumulate_next),
      .i_first_next         (walk.first_next),
      .i_result_next        (walk.result_next),
      .o_sums               (lane_sums[l]),
      .o_uncorrectable      (lane_uncorrectable[l]),
      .o_corrected          (lane_corrected[l]),
      .o_slot_report        (lane_slot_report[l]),
      .i_load_bank          (load.bank),
      .i_leaf_write         (load.leaf_write),
      .i_leaf_read          (load.leaf_read),
      .i_leaf_addr          (load.leaf_addr),
      .i_leaf_data          (lane_write[l][LEAF_W-1:0]),
      .i_tag_write          (tag_write),
      .i_tag_data           (load.tag_data),
      .i_tag_read           (load.tag_read),
      .i_clear_write        (load.clear_write),
      .i_clear_read         (load.clear_read),
      .o_readback_mismatch  (leaf_mismatch[l]),
      .o_readback_ecc_err   (leaf_ecc_err[l]),
      .i_scrub              (scrub),
      .i_inject             (lane_inject[l]),
      .i_scrub_node         (node_scrub),
      .i_node_writeback_busy(node_writeback_busy),
      .o_scrub_result       (lane_scrub_result[l]),
      .o_writeback_busy     (lane_writeback_busy[l])
    );
  end

  // Reduce
  oph_reduce #(
    .NUM_LANES(NUM_LANES)
  ) u_reduce (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (control_valid_r[SUMS_STAGE] && control_r[SUMS_STAGE].last),
    .i_bank          (control_r[SUMS_STAGE].bank),
    .i_region        (control_r[SUMS_STAGE].region),
    .i_seq           (control_r[SUMS_STAGE].seq),
    .i_sums          (lane_sums),
    .i_uncorrectable (lane_uncorrectable),
    .i_corrected     (lane_corrected),
    .i_load_bank     (bias_bank_r),
    .i_bias_write    (bias_write_r),
    .i_bias_beat     (bias_beat_r),
    .i_bias_data     (bias_data_r),
    .i_bias_read_beat(readback_bias_beat),
    .o_bias_read_data(bias_read_data),
    .o_valid         (o_result_valid),
    .o_result        (o_result)
  );

  // Collect the lanes' flags, walk reports and scrub findings
  oph_collect #(
    .NUM_LANES(NUM_LANES),
    .ENGINE_ID(ENGINE_ID)
  ) u_collect (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_slot_report      (lane_slot_report),
    .i_report_slot      (control_valid_r[REPORT_STAGE]),
    .i_report_bank      (control_r[REPORT_STAGE].bank),
    .i_report_seq       (control_r[REPORT_STAGE].seq),
    .i_node_mismatch    (node_mismatch),
    .i_node_ecc_err     (node_ecc_err),
    .i_leaf_mismatch    (leaf_mismatch),
    .i_leaf_ecc_err     (leaf_ecc_err),
    .i_scrub_result     (lane_scrub_result),
    .i_writeback_busy   (lane_writeback_busy),
    .o_ue_valid         (o_ue_valid),
    .o_ue               (o_ue),
    .o_ce_valid         (o_ce_valid),
    .o_ce               (o_ce),
    .o_readback_mismatch(lanes_mismatch),
    .o_readback_ecc_err (lanes_ecc_err),
    .o_writeback_busy   (writeback_busy),
    .o_scrub_finding    (scrub_finding)
  );

  // Checks
  // The disable tests the sampled reset as well as the current one, because disable iff alone
  // would keep an attempt that starts on the edge where reset ends.
`ifndef SYNTHESIS
  int events_in_flight[NUM_BANKS];
  logic [ENGINE_STAGES-1:0] start_history_r;
  bank_t [ENGINE_STAGES-1:0] start_bank_history_r;
  bank_t result_bank;
  logic clear_seen_r;
  bank_t clear_bank_r;
  logic load_bank_active;
  logic load_bank_walked;
  logic load_bank_scrubbed;

  // Count events per bank from the start to the result
  assign result_bank = start_bank_history_r[ENGINE_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_in_flight <= '{default: 0};
      start_history_r <= '0;
      clear_seen_r <= 1'b0;
    end else begin
      start_history_r <= {start_history_r[ENGINE_STAGES-2:0], i_start[0]};
      for (int b = 0; b < NUM_BANKS; b++) begin
        events_in_flight[b] <= events_in_flight[b]
            + int'(i_start[0] && (i_start_bank == bank_t'(b)))
            - int'(o_result_valid && (result_bank == bank_t'(b)));
      end
      if (i_load_clear) begin
        clear_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    start_bank_history_r <= {start_bank_history_r[ENGINE_STAGES-2:0], i_start_bank};
    if (i_load_clear) begin
      clear_bank_r <= i_load_bank;
    end
  end

  // The loader's bank is busy while it is written or read back
  assign load_bank_active = i_load_we || i_readback_start || readback_busy;
  assign load_bank_walked = (events_in_flight[i_load_bank] != 0)
      || (i_start[0] && (i_start_bank == i_load_bank));
  assign load_bank_scrubbed = scrub_command[i_load_bank].node_read
      || scrub_command[i_load_bank].leaf_read
      || ((inject_command.read || inject_command.write) && (inject_command.bank == i_load_bank));

  start_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_start == {START_COPIES{i_start[0]}})
  else $error("oph_engine: start copies differ");

  start_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_start[0] |=> !i_start[0] [* NUM_SLOTS - 1])
  else $error("oph_engine: start within %0d cycles of the previous one", NUM_SLOTS);

  no_issue_overlap_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_start[0] |-> !control_valid_r[0] || (control_r[0].slot == LAST_SLOT))
  else $error("oph_engine: start while slots of the previous event are still to issue");

  result_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_start[0] |-> ##ENGINE_STAGES o_result_valid)
  else $error("oph_engine: result missing %0d cycles after the start", ENGINE_STAGES);

  result_has_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && o_result_valid |-> start_history_r[ENGINE_STAGES-1])
  else $error("oph_engine: result without a start %0d cycles before", ENGINE_STAGES);

  result_bank_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && o_result_valid |-> o_result.bank == result_bank)
  else $error("oph_engine: result of bank %0d, started with bank %0d", o_result.bank, result_bank);

  last_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && control_valid_r[SUMS_STAGE] && control_r[SUMS_STAGE].last
      |-> control_r[SUMS_STAGE].slot == LAST_SLOT)
  else $error("oph_engine: last flag on slot %0d", control_r[SUMS_STAGE].slot);

  load_bank_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (load_bank_active || i_load_clear) |-> !load_bank_walked)
  else
    $error(
      "oph_engine: bank %0d written or read back while an event of it is in flight", i_load_bank
    );

  load_bank_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && clear_seen_r && load_bank_active |-> i_load_bank == clear_bank_r)
  else
    $error(
      "oph_engine: load bank changed from %0d to %0d after the clear", clear_bank_r, i_load_bank
    );

  load_after_release_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (i_load_clear || i_load_we || i_readback_start)
      |-> i_load_claim[i_load_bank] && o_scrub_released[i_load_bank])
  else $error("oph_engine: load command to bank %0d before the scrubber released it", i_load_bank);

  no_scrub_in_load_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (load_bank_active || i_load_clear) |-> !load_bank_scrubbed)
  else $error("oph_engine: scrub or injection command to bank %0d under load", i_load_bank);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_check
    scrub_node_free_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && scrub_command[b].node_read |-> !walk_busy[b][scrub_command[b].node_level])
    else $error("oph_engine: scrub node read of bank %0d on a level that the walk reads", b);

    scrub_leaf_free_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && scrub_command[b].leaf_read |-> !walk_busy[b][MEMORY_LEAF])
    else $error("oph_engine: scrub leaf read of bank %0d while the walk reads the leaf", b);
  end

  inject_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (inject_command.read || inject_command.write)
      |-> !walk_busy[inject_command.bank][inject_command.memory])
  else $error("oph_engine: injection command on a RAM that the walk reads");

  write_outside_readback_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_load_we |-> !readback_busy)
  else $error("oph_engine: load write while readback runs");

  readback_after_writes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_readback_start |-> !i_load_we && !readback_busy)
  else $error("oph_engine: readback start with a write or readback in progress");

  clear_before_writes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && i_load_clear |-> !i_load_we)
  else $error("oph_engine: load clear together with a write");
`endif

endmodule
