// Tree engine

module oph_engine
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL,
  parameter bit ENGINE_ID = 1'b0
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  input  logic                                            i_stage_we,
  input  logic           [                    BEAT_W-1:0] i_stage_beat,
  input  logic           [               AXIS_DATA_W-1:0] i_stage_data,
  input  logic           [         FEATURES_PER_BEAT-1:0] i_stage_invalid,
  input  logic                                            i_start,
  input  region_t                                         i_start_region,
  input  seq_t                                            i_start_seq,
  input  bank_t                                           i_start_bank,
  output logic                                            o_result_valid,
  output engine_result_t                                  o_result,
  output logic                                            o_perr_valid,
  output parity_report_t                                  o_perr,
  input  bank_t                                           i_load_bank,
  input  logic                                            i_load_clear,
  input  logic                                            i_load_we,
  input  load_section_e                                   i_load_section,
  input  logic           [                   LEVEL_W-1:0] i_load_level,
  input  model_addr_t                                     i_load_addr,
  input  logic           [load_data_width(NUM_LANES)-1:0] i_load_data,
  input  logic                                            i_readback_start,
  output logic                                            o_readback_done,
  output logic                                            o_readback_mismatch,
  output logic                                            o_readback_parity_err
);

  localparam int LOAD_DATA_W = load_data_width(NUM_LANES);
  localparam int SIGNATURE_W = 32;

  // Lanes share replicated control per group to bound fanout
  localparam int LANE_GROUP_SIZE = 4;
  localparam int NUM_LANE_GROUPS = (NUM_LANES + LANE_GROUP_SIZE - 1) / LANE_GROUP_SIZE;

  // Parity reports pick the lowest lane in groups of eight, then the lowest group
  localparam int REPORT_GROUP_SIZE = 8;
  localparam int NUM_REPORT_GROUPS = (NUM_LANES + REPORT_GROUP_SIZE - 1) / REPORT_GROUP_SIZE;

  // Control stage p holds a slot in the cycle before the slot is p cycles past its issue. A
  // register fed from stage p therefore acts in the cycle p after issue. Every RAM read takes
  // two cycles, the read and the register after the bank select, before its word is used.
  localparam int READ_STAGES = 2;
  localparam int LEAF_READ = DEPTH * LEVEL_STAGES;
  localparam int LEAF_GATE = LEAF_READ + READ_STAGES;
  localparam int LEAF_ACCUMULATE = LEAF_GATE + 1;
  localparam int LEAF_RESULT = LEAF_GATE + 2;
  localparam int SUMS_READY = LEAF_READ + LEAF_STAGES + 1;
  localparam int CONTROL_STAGES = SUMS_READY + 1;

  // Readback
  localparam int BIAS_FIELDS_PER_BEAT = AXI_DATA_W / BIAS_FIELD_W;
  localparam int BIAS_BEAT_W = $clog2(BIAS_BEATS);
  localparam int BIAS_READ_W = BIAS_FIELDS_PER_BEAT * SCORE_W;
  localparam int READBACK_DRAIN = 8;
  localparam int DRAIN_W = $clog2(READBACK_DRAIN + 1);
  localparam slot_t LAST_SLOT = slot_t'(NUM_SLOTS - 1);
  localparam model_addr_t LAST_LEAF = model_addr_t'(LEAF_WORDS - 1);
  localparam logic [BIAS_BEAT_W-1:0] LAST_BIAS_BEAT = BIAS_BEAT_W'(BIAS_BEATS - 1);
  localparam logic [LEVEL_W-1:0] LAST_LEVEL = LEVEL_W'(DEPTH - 1);

  if (ISSUE_STAGES != 2 || LEVEL_STAGES != 5 || LEAF_STAGES != 5) begin : gen_stage_check
    $error("oph_engine: built for 2 issue, 5 level and 5 leaf stages");
  end

  typedef struct packed {
    slot_t slot;
    logic first;
    logic last;
    bank_t bank;
    region_t region;
    seq_t seq;
  } control_t;

  // Control pipeline
  logic [CONTROL_STAGES-1:0] control_valid_r;
  control_t control_r[CONTROL_STAGES];
  logic issue_valid_nxt;
  control_t issue_nxt;

  // Walk control per lane group
  logic [DEPTH-1:0] read_next_r[NUM_LANE_GROUPS];
  bank_t [DEPTH-1:0] read_bank_r[NUM_LANE_GROUPS];
  slot_t issue_slot_r[NUM_LANE_GROUPS];
  logic leaf_read_next_r[NUM_LANE_GROUPS];
  bank_t leaf_read_bank_r[NUM_LANE_GROUPS];
  region_t region_r[NUM_LANE_GROUPS];
  logic accumulate_r[NUM_LANE_GROUPS];
  logic first_r[NUM_LANE_GROUPS];
  logic result_load_r[NUM_LANE_GROUPS];
  logic [DEPTH-1:0] copy_load;

  // Load and readback commands per lane group
  bank_t load_bank_r[NUM_LANE_GROUPS];
  logic node_write_r[NUM_LANE_GROUPS];
  logic node_read_r[NUM_LANE_GROUPS];
  logic [LEVEL_W-1:0] node_level_r[NUM_LANE_GROUPS];
  logic [NODE_ADDR_W-1:0] node_addr_r[NUM_LANE_GROUPS];
  logic leaf_write_r[NUM_LANE_GROUPS];
  logic leaf_read_r[NUM_LANE_GROUPS];
  model_addr_t leaf_addr_r[NUM_LANE_GROUPS];
  logic tag_read_r[NUM_LANE_GROUPS];
  logic clear_write_r[NUM_LANE_GROUPS];
  logic clear_read_r[NUM_LANE_GROUPS];
  logic [NUM_LANES-1:0] tag_write_r;
  logic [LOAD_DATA_W-1:0] load_data_r;
  logic bias_write_r;
  bank_t bias_bank_r;
  logic [BIAS_BEAT_W-1:0] bias_beat_r;
  slot_tag_t [NUM_SLOTS-1:0] tag_data;
  logic [BIAS_READ_W-1:0] bias_write_data;

  // Readback sequencer
  logic readback_busy_r;
  logic node_active_r;
  logic [LEVEL_W-1:0] readback_level_r;
  logic [NODE_ADDR_W-1:0] readback_node_addr_r;
  logic tag_pending_r;
  logic leaf_active_r;
  model_addr_t readback_leaf_addr_r;
  logic bias_active_r;
  logic [BIAS_BEAT_W-1:0] readback_bias_beat_r;
  logic [DRAIN_W-1:0] drain_r;
  logic sequencing;
  logic node_level_done;
  logic [BIAS_READ_W-1:0] bias_read_data;
  logic [SIGNATURE_W-1:0] bias_write_signature;
  logic [SIGNATURE_W-1:0] bias_read_signature;
  logic lane_mismatch_r;
  logic lane_parity_r;
  logic readback_done_r;
  logic readback_mismatch_r;
  logic readback_parity_r;

  // Lane connections
  feature_index_t [NUM_LANES-1:0][DEPTH-1:0] lane_index;
  feature_t [NUM_LANES-1:0][DEPTH-1:0] lane_feature;
  lane_sums_t [NUM_LANES-1:0] lane_sums;
  logic [NUM_LANES-1:0] lane_parity_error;
  logic [NUM_LANES-1:0] slot_error;
  memory_t slot_error_memory[NUM_LANES];
  model_addr_t slot_error_address[NUM_LANES];
  logic [NUM_LANES-1:0] lane_readback_mismatch;
  logic [NUM_LANES-1:0] lane_readback_parity;

  // Parity report stages
  logic report_any_r[NUM_REPORT_GROUPS];
  lane_index_t report_lane_r[NUM_REPORT_GROUPS];
  memory_t report_memory_r[NUM_REPORT_GROUPS];
  model_addr_t report_address_r[NUM_REPORT_GROUPS];
  logic perr_valid_r;
  parity_report_t perr_r;

  // Issue slots 0 to 15 on consecutive cycles after a start
  always_comb begin
    issue_valid_nxt = 1'b0;
    issue_nxt = control_r[0];
    issue_nxt.first = 1'b0;
    issue_nxt.last = 1'b0;
    if (i_start) begin
      issue_valid_nxt = 1'b1;
      issue_nxt.slot = '0;
      issue_nxt.first = 1'b1;
      issue_nxt.bank = i_start_bank;
      issue_nxt.region = i_start_region;
      issue_nxt.seq = i_start_seq;
    end else if (control_valid_r[0] && (control_r[0].slot != LAST_SLOT)) begin
      issue_valid_nxt = 1'b1;
      issue_nxt.slot  = control_r[0].slot + 1'b1;
      issue_nxt.last  = (control_r[0].slot + 1'b1) == LAST_SLOT;
    end
  end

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

  // Drive each lane group from its own copy of the walk control
  for (genvar g = 0; g < NUM_LANE_GROUPS; g++) begin : gen_group_control
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_next_r[g] <= '0;
        leaf_read_next_r[g] <= 1'b0;
        accumulate_r[g] <= 1'b0;
        first_r[g] <= 1'b0;
        result_load_r[g] <= 1'b0;
      end else begin
        read_next_r[g][0] <= issue_valid_nxt;
        for (int k = 1; k < DEPTH; k++) begin
          read_next_r[g][k] <= control_valid_r[LEVEL_STAGES*k-1];
        end
        leaf_read_next_r[g] <= control_valid_r[LEAF_READ-1];
        accumulate_r[g] <= control_valid_r[LEAF_ACCUMULATE];
        first_r[g] <= control_valid_r[LEAF_GATE] && control_r[LEAF_GATE].first;
        result_load_r[g] <= control_valid_r[LEAF_RESULT] && control_r[LEAF_RESULT].last;
      end
    end

    always_ff @(posedge i_clk) begin
      issue_slot_r[g]   <= issue_nxt.slot;
      read_bank_r[g][0] <= issue_nxt.bank;
      for (int k = 1; k < DEPTH; k++) begin
        read_bank_r[g][k] <= control_r[LEVEL_STAGES*k-1].bank;
      end
      leaf_read_bank_r[g] <= control_r[LEAF_READ-1].bank;
      region_r[g] <= control_r[LEAF_GATE].region;
    end
  end

  // Load each level copy in the cycle before slot 0 selects from it
  for (genvar k = 0; k < DEPTH; k++) begin : gen_copy_load
    localparam int STAGE = LEVEL_STAGES * k + READ_STAGES - 1;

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
    .i_copy_load    (copy_load),
    .i_index        (lane_index),
    .o_feature      (lane_feature)
  );

  // Register the load bus once per lane group, readback commands merged in
  assign node_level_done = readback_node_addr_r
      == NODE_ADDR_W'((NUM_SLOTS << readback_level_r) - 1);

  for (genvar g = 0; g < NUM_LANE_GROUPS; g++) begin : gen_group_command
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        node_write_r[g] <= 1'b0;
        node_read_r[g] <= 1'b0;
        leaf_write_r[g] <= 1'b0;
        leaf_read_r[g] <= 1'b0;
        tag_read_r[g] <= 1'b0;
        clear_write_r[g] <= 1'b0;
        clear_read_r[g] <= 1'b0;
      end else begin
        node_write_r[g] <= i_load_we && (i_load_section == SECTION_NODE);
        node_read_r[g] <= node_active_r;
        leaf_write_r[g] <= i_load_we && (i_load_section == SECTION_LEAF);
        leaf_read_r[g] <= leaf_active_r;
        tag_read_r[g] <= tag_pending_r;
        clear_write_r[g] <= i_load_clear;
        clear_read_r[g] <= i_readback_start;
      end
    end

    always_ff @(posedge i_clk) begin
      load_bank_r[g]  <= i_load_bank;
      node_level_r[g] <= node_active_r ? readback_level_r : i_load_level;
      node_addr_r[g]  <= node_active_r ? readback_node_addr_r : NODE_ADDR_W'(i_load_addr);
      leaf_addr_r[g]  <= leaf_active_r ? readback_leaf_addr_r : i_load_addr;
    end
  end

  // Decode tag and bias writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_write_r  <= '0;
      bias_write_r <= 1'b0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        tag_write_r[l] <= i_load_we && (i_load_section == SECTION_TAG)
            && (i_load_addr[LANE_W-1:0] == LANE_W'(l));
      end
      bias_write_r <= i_load_we && (i_load_section == SECTION_BIAS);
    end
  end

  always_ff @(posedge i_clk) begin
    load_data_r <= i_load_data;
    bias_bank_r <= i_load_bank;
    bias_beat_r <= BIAS_BEAT_W'(i_load_addr);
  end

  // Unpack the tag beat, byte s for slot s
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_tag_field
    assign tag_data[s] = load_data_r[8*s+:$bits(slot_tag_t)];
  end

  // Lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    localparam int G = l / LANE_GROUP_SIZE;

    model_addr_t leaf_addr;
    logic walk_error;
    memory_t walk_error_memory;
    logic node_mismatch;
    logic node_parity;
    logic leaf_mismatch;
    logic leaf_parity;

    oph_lane u_lane (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_read_next          (read_next_r[G]),
      .i_read_bank          (read_bank_r[G]),
      .i_issue_slot         (issue_slot_r[G]),
      .o_index              (lane_index[l]),
      .i_feature            (lane_feature[l]),
      .o_leaf_addr          (leaf_addr),
      .o_error              (walk_error),
      .o_error_memory       (walk_error_memory),
      .i_load_bank          (load_bank_r[G]),
      .i_node_write         (node_write_r[G]),
      .i_node_read          (node_read_r[G]),
      .i_node_level         (node_level_r[G]),
      .i_node_addr          (node_addr_r[G]),
      .i_node_data          (load_data_r[NODE_W*l+:NODE_W]),
      .i_clear_write        (clear_write_r[G]),
      .i_clear_read         (clear_read_r[G]),
      .o_readback_mismatch  (node_mismatch),
      .o_readback_parity_err(node_parity)
    );

    oph_leaf u_leaf (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_read_next          (leaf_read_next_r[G]),
      .i_read_bank          (leaf_read_bank_r[G]),
      .i_walk_addr          (leaf_addr),
      .i_walk_error         (walk_error),
      .i_walk_error_memory  (walk_error_memory),
      .i_region             (region_r[G]),
      .i_accumulate         (accumulate_r[G]),
      .i_first_next         (first_r[G]),
      .i_result_load        (result_load_r[G]),
      .o_sums               (lane_sums[l]),
      .o_parity_error       (lane_parity_error[l]),
      .o_slot_error         (slot_error[l]),
      .o_slot_error_memory  (slot_error_memory[l]),
      .o_slot_error_address (slot_error_address[l]),
      .i_load_bank          (load_bank_r[G]),
      .i_leaf_write         (leaf_write_r[G]),
      .i_leaf_read          (leaf_read_r[G]),
      .i_leaf_addr          (leaf_addr_r[G]),
      .i_leaf_data          (load_data_r[NODE_W*l+:LEAF_WORD_W]),
      .i_tag_write          (tag_write_r[l]),
      .i_tag_data           (tag_data),
      .i_tag_read           (tag_read_r[G]),
      .i_clear_write        (clear_write_r[G]),
      .i_clear_read         (clear_read_r[G]),
      .o_readback_mismatch  (leaf_mismatch),
      .o_readback_parity_err(leaf_parity)
    );

    assign lane_readback_mismatch[l] = node_mismatch || leaf_mismatch;
    assign lane_readback_parity[l]   = node_parity || leaf_parity;
  end

  // Reduce
  oph_reduce #(
    .NUM_LANES(NUM_LANES)
  ) u_reduce (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (control_valid_r[SUMS_READY] && control_r[SUMS_READY].last),
    .i_bank          (control_r[SUMS_READY].bank),
    .i_region        (control_r[SUMS_READY].region),
    .i_seq           (control_r[SUMS_READY].seq),
    .i_sums          (lane_sums),
    .i_parity_error  (lane_parity_error),
    .i_load_bank     (bias_bank_r),
    .i_bias_write    (bias_write_r),
    .i_bias_beat     (bias_beat_r),
    .i_bias_data     (load_data_r[AXI_DATA_W-1:0]),
    .i_bias_read_beat(readback_bias_beat_r),
    .o_bias_read_data(bias_read_data),
    .o_valid         (o_result_valid),
    .o_result        (o_result)
  );

  // Find the lowest lane with an error in each report group
  for (genvar q = 0; q < NUM_REPORT_GROUPS; q++) begin : gen_report_group
    localparam int FIRST = q * REPORT_GROUP_SIZE;
    localparam int LAST = (FIRST + REPORT_GROUP_SIZE < NUM_LANES)
        ? FIRST + REPORT_GROUP_SIZE - 1 : NUM_LANES - 1;

    always_ff @(posedge i_clk) begin
      report_any_r[q] <= |slot_error[LAST:FIRST];
      report_lane_r[q] <= lane_index_t'(FIRST);
      report_memory_r[q] <= slot_error_memory[FIRST];
      report_address_r[q] <= slot_error_address[FIRST];
      for (int l = LAST; l >= FIRST; l--) begin
        if (slot_error[l]) begin
          report_lane_r[q] <= lane_index_t'(l);
          report_memory_r[q] <= slot_error_memory[l];
          report_address_r[q] <= slot_error_address[l];
        end
      end
    end
  end

  // Report the lowest group for a valid slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perr_valid_r <= 1'b0;
    end else begin
      perr_valid_r <= 1'b0;
      for (int q = 0; q < NUM_REPORT_GROUPS; q++) begin
        if (report_any_r[q]) begin
          perr_valid_r <= control_valid_r[SUMS_READY];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    perr_r.engine <= ENGINE_ID;
    perr_r.bank <= control_r[SUMS_READY].bank;
    perr_r.seq <= control_r[SUMS_READY].seq;
    perr_r.lane <= report_lane_r[0];
    perr_r.memory <= report_memory_r[0];
    perr_r.address <= report_address_r[0];
    for (int q = NUM_REPORT_GROUPS - 1; q >= 0; q--) begin
      if (report_any_r[q]) begin
        perr_r.lane <= report_lane_r[q];
        perr_r.memory <= report_memory_r[q];
        perr_r.address <= report_address_r[q];
      end
    end
  end

  assign o_perr_valid = perr_valid_r;
  assign o_perr = perr_r;

  // Sequence the readback: nodes by level and address, tags then leaves, bias beats
  assign sequencing = node_active_r || tag_pending_r || leaf_active_r || bias_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_busy_r <= 1'b0;
      node_active_r <= 1'b0;
      tag_pending_r <= 1'b0;
      leaf_active_r <= 1'b0;
      bias_active_r <= 1'b0;
      readback_level_r <= '0;
      readback_node_addr_r <= '0;
      readback_leaf_addr_r <= '0;
      readback_bias_beat_r <= '0;
      drain_r <= '0;
      readback_done_r <= 1'b0;
    end else begin
      readback_done_r <= 1'b0;
      if (i_readback_start) begin
        readback_busy_r <= 1'b1;
        node_active_r <= 1'b1;
        tag_pending_r <= 1'b1;
        bias_active_r <= 1'b1;
        readback_level_r <= '0;
        readback_node_addr_r <= '0;
        readback_leaf_addr_r <= '0;
        readback_bias_beat_r <= '0;
        drain_r <= DRAIN_W'(READBACK_DRAIN);
      end else begin
        if (node_active_r) begin
          if (node_level_done) begin
            readback_node_addr_r <= '0;
            readback_level_r <= readback_level_r + 1'b1;
            node_active_r <= readback_level_r != LAST_LEVEL;
          end else begin
            readback_node_addr_r <= readback_node_addr_r + 1'b1;
          end
        end

        if (tag_pending_r) begin
          tag_pending_r <= 1'b0;
          leaf_active_r <= 1'b1;
        end else if (leaf_active_r) begin
          readback_leaf_addr_r <= readback_leaf_addr_r + 1'b1;
          leaf_active_r <= readback_leaf_addr_r != LAST_LEAF;
        end

        if (bias_active_r) begin
          readback_bias_beat_r <= readback_bias_beat_r + 1'b1;
          bias_active_r <= readback_bias_beat_r != LAST_BIAS_BEAT;
        end

        // Wait for the last words to reach the signatures
        if (readback_busy_r && !sequencing) begin
          if (drain_r == '0) begin
            readback_busy_r <= 1'b0;
            readback_done_r <= 1'b1;
          end else begin
            drain_r <= drain_r - 1'b1;
          end
        end
      end
    end
  end

  // Bias signatures, on the table write and on the beat read back
  for (genvar f = 0; f < BIAS_FIELDS_PER_BEAT; f++) begin : gen_bias_field
    assign bias_write_data[f*SCORE_W+:SCORE_W] = load_data_r[f*BIAS_FIELD_W+:SCORE_W];
  end

  oph_signature #(
    .WIDTH(BIAS_READ_W)
  ) u_bias_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_load_clear),
    .i_update   (bias_write_r),
    .i_data     (bias_write_data),
    .o_signature(bias_write_signature)
  );

  oph_signature #(
    .WIDTH(BIAS_READ_W)
  ) u_bias_read_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_readback_start),
    .i_update   (bias_active_r),
    .i_data     (bias_read_data),
    .o_signature(bias_read_signature)
  );

  // Collect the lanes' readback results
  always_ff @(posedge i_clk) begin
    lane_mismatch_r <= |lane_readback_mismatch;
    lane_parity_r   <= |lane_readback_parity;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_mismatch_r <= 1'b0;
      readback_parity_r   <= 1'b0;
    end else if (readback_busy_r && !sequencing && (drain_r == '0)) begin
      readback_mismatch_r <= lane_mismatch_r || (bias_write_signature != bias_read_signature);
      readback_parity_r   <= lane_parity_r;
    end
  end

  assign o_readback_done = readback_done_r;
  assign o_readback_mismatch = readback_mismatch_r;
  assign o_readback_parity_err = readback_parity_r;

  // Checks
  // Antecedents also test the sampled reset, because disable iff sees the current value and would
  // keep an attempt that starts on the edge where reset ends.
`ifndef SYNTHESIS
  int events_in_flight[NUM_BANKS];
  int readback_cycles;
  logic [ENGINE_STAGES-1:0] start_history_r;
  bank_t [ENGINE_STAGES-1:0] start_bank_history_r;
  bank_t result_bank;
  logic clear_seen_r;
  bank_t clear_bank_r;
  logic load_bank_active;
  logic load_bank_walked;

  // Count events per bank from the start to the result
  assign result_bank = start_bank_history_r[ENGINE_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_in_flight <= '{default: 0};
      readback_cycles <= 0;
      start_history_r <= '0;
      clear_seen_r <= 1'b0;
    end else begin
      start_history_r <= {start_history_r[ENGINE_STAGES-2:0], i_start};
      for (int b = 0; b < NUM_BANKS; b++) begin
        events_in_flight[b] <= events_in_flight[b]
            + int'(i_start && (i_start_bank == bank_t'(b)))
            - int'(o_result_valid && (result_bank == bank_t'(b)));
      end
      readback_cycles <= i_readback_start ? 1 : (readback_busy_r ? readback_cycles + 1 : 0);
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
  assign load_bank_active = i_load_we || i_readback_start || readback_busy_r;
  assign load_bank_walked = (events_in_flight[i_load_bank] != 0)
      || (i_start && (i_start_bank == i_load_bank));

  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_start |=> !i_start [* NUM_SLOTS - 1])
  else $error("oph_engine: start within %0d cycles of the previous one", NUM_SLOTS);

  a_no_issue_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_start |-> !control_valid_r[0] || (control_r[0].slot == LAST_SLOT))
  else $error("oph_engine: start while slots of the previous event are still to issue");

  a_result_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_start |-> ##ENGINE_STAGES o_result_valid)
  else $error("oph_engine: result missing %0d cycles after the start", ENGINE_STAGES);

  a_result_has_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_result_valid |-> start_history_r[ENGINE_STAGES-1])
  else $error("oph_engine: result without a start %0d cycles before", ENGINE_STAGES);

  a_result_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_result_valid |-> o_result.bank == result_bank)
  else $error("oph_engine: result of bank %0d, started with bank %0d", o_result.bank, result_bank);

  a_last_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && control_valid_r[SUMS_READY] && control_r[SUMS_READY].last
      |-> control_r[SUMS_READY].slot == LAST_SLOT)
  else $error("oph_engine: last flag on slot %0d", control_r[SUMS_READY].slot);

  a_load_bank_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && load_bank_active |-> !load_bank_walked)
  else
    $error(
      "oph_engine: bank %0d written or read back while an event of it is in flight", i_load_bank
    );

  a_load_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && clear_seen_r && load_bank_active |-> i_load_bank == clear_bank_r)
  else
    $error(
      "oph_engine: load bank changed from %0d to %0d after the clear", clear_bank_r, i_load_bank
    );

  a_write_outside_readback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_load_we |-> !readback_busy_r)
  else $error("oph_engine: load write while readback runs");

  a_readback_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_readback_start |-> !i_load_we && !readback_busy_r)
  else $error("oph_engine: readback start with a write or readback in progress");

  a_clear_before_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_load_clear |-> !i_load_we)
  else $error("oph_engine: load clear together with a write");

  a_readback_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) readback_cycles < 2100)
  else $error("oph_engine: readback still running after 2100 cycles");

  a_readback_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_readback_done |=> !o_readback_done)
  else $error("oph_engine: readback done held for two cycles");
`endif

endmodule
