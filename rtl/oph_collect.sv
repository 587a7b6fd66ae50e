// Lane flag, walk report and scrub finding collection

module oph_collect
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL,
  parameter bit ENGINE_ID = 1'b0
) (
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,
  input  slot_report_t       [NUM_LANES-1:0]                i_slot_report,
  input  logic                                              i_report_slot,
  input  bank_t                                             i_report_bank,
  input  seq_t                                              i_report_seq,
  input  logic               [NUM_LANES-1:0]                i_node_mismatch,
  input  logic               [NUM_LANES-1:0]                i_node_ecc_err,
  input  logic               [NUM_LANES-1:0]                i_leaf_mismatch,
  input  logic               [NUM_LANES-1:0]                i_leaf_ecc_err,
  input  lane_scrub_result_t [NUM_LANES-1:0][NUM_BANKS-1:0] i_scrub_result,
  input  logic               [NUM_LANES-1:0][NUM_BANKS-1:0] i_writeback_busy,
  output logic                                              o_ue_valid,
  output ecc_report_t                                       o_ue,
  output logic                                              o_ce_valid,
  output ecc_report_t                                       o_ce,
  output logic                                              o_readback_mismatch,
  output logic                                              o_readback_ecc_err,
  output logic               [NUM_BANKS-1:0]                o_writeback_busy,
  output scrub_finding_t     [NUM_BANKS-1:0]                o_scrub_finding
);

  // Tree shapes. Four lanes per first-stage register and eight registers per root reach 32
  // lanes in two stages. A first-stage register of the widest tree drives about 25 loads in
  // the root's lowest-lane select.
  localparam int LEAF_FANIN = 4;
  localparam int FANIN = 8;

  // A scrub finding of one lane, node word before leaf word
  typedef struct packed {
    logic leaf;
    logic uncorrectable;
    ecc_check_t syndrome;
  } lane_finding_t;

  // Walk report payload
  typedef struct packed {
    memory_t memory;
    model_addr_t address;
    ecc_check_t syndrome;
  } report_data_t;

  // Walk report without the engine number, which is added at the output
  typedef struct packed {
    bank_t bank;
    lane_index_t lane;
    memory_t memory;
    model_addr_t address;
    ecc_check_t syndrome;
    seq_t seq;
  } report_body_t;

  if ($bits(report_body_t) + 1 != $bits(ecc_report_t)) begin : gen_report_check
    $error("oph_collect: the report body misses a field of ecc_report_t");
  end

  // Flags ORed over the lanes
  typedef struct packed {
    logic [NUM_BANKS-1:0] writeback_busy;
    logic [NUM_BANKS-1:0] scrub_corrected;
    logic [NUM_BANKS-1:0] scrub_uncorrectable;
    logic readback_mismatch;
    logic readback_ecc_err;
  } lane_flags_t;

  // Lane inputs
  logic [NUM_LANES-1:0] report_ue;
  logic [NUM_LANES-1:0] report_ce;
  report_data_t [NUM_LANES-1:0] report_data;
  lane_flags_t [NUM_LANES-1:0] lane_flags;
  logic [NUM_BANKS-1:0][NUM_LANES-1:0] lane_found;
  lane_finding_t [NUM_BANKS-1:0][NUM_LANES-1:0] lane_finding;

  // Reduction tree outputs
  lane_flags_t any_flags;
  logic [NUM_BANKS-1:0] finding_any;
  lane_index_t [NUM_BANKS-1:0] finding_lane;
  lane_finding_t [NUM_BANKS-1:0] finding_data;
  logic ue_any;
  lane_index_t ue_lane;
  report_data_t ue_data;
  logic ce_any;
  lane_index_t ce_lane;
  report_data_t ce_data;

  // Walk reports
  logic ue_valid_r;
  report_body_t ue_r;
  logic ce_valid_r;
  report_body_t ce_r;

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    slot_report_t slot_report;

    // Split the slot report into the UE and CE candidates
    assign slot_report = i_slot_report[l];
    assign report_ue[l] = slot_report.uncorrectable;
    assign report_ce[l] = slot_report.corrected && !slot_report.uncorrectable;
    assign report_data[l] = '{
        memory: slot_report.memory,
        address: slot_report.address,
        syndrome: slot_report.syndrome
      };

    // Take the node word's finding before the leaf word's
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
      lane_scrub_result_t result;
      logic node_found;

      assign result = i_scrub_result[l][b];
      assign node_found = result.node_status != ECC_CLEAN;
      assign lane_found[b][l] = node_found || (result.leaf_status != ECC_CLEAN);
      assign lane_finding[b][l] = node_found ?
        '{
          leaf: 1'b0,
          uncorrectable: result.node_status == ECC_UNCORRECTABLE,
          syndrome: result.node_syndrome
        } :
        '{
          leaf: 1'b1,
          uncorrectable: result.leaf_status == ECC_UNCORRECTABLE,
          syndrome: result.leaf_syndrome
        };
      assign lane_flags[l].scrub_corrected[b] = (result.node_status == ECC_CORRECTED)
          || (result.leaf_status == ECC_CORRECTED);
      assign lane_flags[l].scrub_uncorrectable[b] = (result.node_status == ECC_UNCORRECTABLE)
          || (result.leaf_status == ECC_UNCORRECTABLE);
    end

    assign lane_flags[l].writeback_busy = i_writeback_busy[l];
    assign lane_flags[l].readback_mismatch = i_node_mismatch[l] || i_leaf_mismatch[l];
    assign lane_flags[l].readback_ecc_err = i_node_ecc_err[l] || i_leaf_ecc_err[l];
  end

  // Collect the lanes' flags, walk reports and scrub findings
  oph_any #(
    .WIDTH     ($bits(lane_flags_t)),
    .NUM_INPUTS(NUM_LANES),
    .LEAF_FANIN(LEAF_FANIN),
    .FANIN     (FANIN),
    .STAGES    (COLLECT_STAGES)
  ) u_flags_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flags(lane_flags),
    .o_flags(any_flags)
  );

  oph_lowest #(
    .WIDTH     ($bits(report_data_t)),
    .NUM_INPUTS(NUM_LANES),
    .LEAF_FANIN(LEAF_FANIN),
    .FANIN     (FANIN),
    .STAGES    (COLLECT_STAGES),
    .INDEX_W   (LANE_W)
  ) u_ue_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(report_ue),
    .i_data (report_data),
    .o_valid(ue_any),
    .o_index(ue_lane),
    .o_data (ue_data)
  );

  oph_lowest #(
    .WIDTH     ($bits(report_data_t)),
    .NUM_INPUTS(NUM_LANES),
    .LEAF_FANIN(LEAF_FANIN),
    .FANIN     (FANIN),
    .STAGES    (COLLECT_STAGES),
    .INDEX_W   (LANE_W)
  ) u_ce_tree (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(report_ce),
    .i_data (report_data),
    .o_valid(ce_any),
    .o_index(ce_lane),
    .o_data (ce_data)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_finding
    oph_lowest #(
      .WIDTH     ($bits(lane_finding_t)),
      .NUM_INPUTS(NUM_LANES),
      .LEAF_FANIN(LEAF_FANIN),
      .FANIN     (FANIN),
      .STAGES    (COLLECT_STAGES),
      .INDEX_W   (LANE_W)
    ) u_finding_tree (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lane_found[b]),
      .i_data (lane_finding[b]),
      .o_valid(finding_any[b]),
      .o_index(finding_lane[b]),
      .o_data (finding_data[b])
    );

    assign o_scrub_finding[b] = '{
        corrected: any_flags.scrub_corrected[b],
        uncorrectable: any_flags.scrub_uncorrectable[b],
        lane: finding_lane[b],
        leaf: finding_data[b].leaf,
        first_uncorrectable: finding_data[b].uncorrectable,
        syndrome: finding_data[b].syndrome
      };
  end

  assign o_writeback_busy = any_flags.writeback_busy;
  assign o_readback_mismatch = any_flags.readback_mismatch;
  assign o_readback_ecc_err = any_flags.readback_ecc_err;

  // Report the lowest lanes of a valid slot with its event's bank and sequence number
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ue_valid_r <= 1'b0;
      ce_valid_r <= 1'b0;
    end else begin
      ue_valid_r <= ue_any && i_report_slot;
      ce_valid_r <= ce_any && i_report_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    ue_r <= '{
      bank: i_report_bank,
      lane: ue_lane,
      memory: ue_data.memory,
      address: ue_data.address,
      syndrome: ue_data.syndrome,
      seq: i_report_seq
    };
    ce_r <= '{
      bank: i_report_bank,
      lane: ce_lane,
      memory: ce_data.memory,
      address: ce_data.address,
      syndrome: ce_data.syndrome,
      seq: i_report_seq
    };
  end

  assign o_ue_valid = ue_valid_r;
  assign o_ue = '{
      engine: ENGINE_ID,
      bank: ue_r.bank,
      lane: ue_r.lane,
      memory: ue_r.memory,
      address: ue_r.address,
      syndrome: ue_r.syndrome,
      seq: ue_r.seq
    };
  assign o_ce_valid = ce_valid_r;
  assign o_ce = '{
      engine: ENGINE_ID,
      bank: ce_r.bank,
      lane: ce_r.lane,
      memory: ce_r.memory,
      address: ce_r.address,
      syndrome: ce_r.syndrome,
      seq: ce_r.seq
    };

  // Checks
  // The disable tests the sampled reset as well as the current one, because disable iff alone
  // would keep an attempt that starts on the edge where reset ends.
`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_finding_check
    finding_flags_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        finding_any[b] == (o_scrub_finding[b].corrected || o_scrub_finding[b].uncorrectable))
    else $error("oph_collect: scrub finding of bank %0d without its CE or UE flag", b);
  end

  report_in_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && $past(i_rst_n) && (o_ue_valid || o_ce_valid) |-> $past(i_report_slot))
  else $error("oph_collect: walk report outside a tree slot");

  report_lanes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && o_ue_valid && o_ce_valid |-> o_ue.lane != o_ce.lane)
  else $error("oph_collect: UE and CE reports of one slot name the same lane %0d", o_ue.lane);

  report_lane_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (o_ue_valid || o_ce_valid)
      |-> (!o_ue_valid || int'(o_ue.lane) < NUM_LANES) && (!o_ce_valid || int'(o_ce.lane) < NUM_LANES))
  else $error("oph_collect: walk report names a lane past %0d", NUM_LANES - 1);
`endif

endmodule
