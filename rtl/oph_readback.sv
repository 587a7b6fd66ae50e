// Model readback sequencer

module oph_readback
  import oph_pkg::*;
#(
  localparam int BIAS_FIELDS_PER_BEAT = AXI_DATA_W / BIAS_FIELD_W,
  localparam int BIAS_BEAT_W = $clog2(BIAS_BEATS),
  localparam int BIAS_READ_W = BIAS_FIELDS_PER_BEAT * SCORE_W
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_start,
  input  logic                   i_load_clear,
  input  logic                   i_bias_write,
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 31:25 of every bias field are ignored by the image format.
  input  logic [ AXI_DATA_W-1:0] i_bias_data,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [BIAS_READ_W-1:0] i_bias_read_data,
  input  logic                   i_lanes_mismatch,
  input  logic                   i_lanes_ecc_err,
  output logic                   o_busy,
  output logic                   o_node_read,
  output logic                   o_node_select,
  output logic [    LEVEL_W-1:0] o_node_level,
  output logic [NODE_ADDR_W-1:0] o_node_addr,
  output logic                   o_tag_read,
  output logic                   o_leaf_read,
  output model_addr_t            o_leaf_addr,
  output logic [BIAS_BEAT_W-1:0] o_bias_read_beat,
  output logic                   o_done,
  output logic                   o_mismatch,
  output logic                   o_ecc_err
);

  localparam int SIGNATURE_W = 32;

  // Drain length
  // The drain covers the load tree, the lanes' read, signature and compare registers, and
  // the reduction tree, with a few cycles in hand.
  localparam int LANE_READBACK_STAGES = 6;
  localparam int READBACK_DRAIN = DIST_STAGES + LANE_READBACK_STAGES + COLLECT_STAGES + 2;
  localparam int DRAIN_W = $clog2(READBACK_DRAIN + 1);
  localparam model_addr_t LAST_LEAF = model_addr_t'(LEAF_WORDS - 1);
  localparam logic [BIAS_BEAT_W-1:0] LAST_BIAS_BEAT = BIAS_BEAT_W'(BIAS_BEATS - 1);
  localparam logic [LEVEL_W-1:0] LAST_LEVEL = LEVEL_W'(DEPTH - 1);

  // Sequencer
  logic readback_busy_r;
  logic node_active_r;
  logic node_select_r;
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

  // Bias signatures and result
  logic [BIAS_READ_W-1:0] bias_write_data;
  logic [SIGNATURE_W-1:0] bias_write_signature;
  logic [SIGNATURE_W-1:0] bias_read_signature;
  logic readback_done_r;
  logic readback_mismatch_r;
  logic readback_ecc_r;

  // Sequence the readback: nodes by level and address, tags then leaves, bias beats. A copy of
  // the node strobe selects the node level and address on the load bus, to keep each of the
  // two registers within 32 loads.
  assign sequencing = node_active_r || tag_pending_r || leaf_active_r || bias_active_r;
  assign node_level_done = readback_node_addr_r
      == NODE_ADDR_W'((NUM_SLOTS << readback_level_r) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_busy_r <= 1'b0;
      node_active_r <= 1'b0;
      node_select_r <= 1'b0;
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
      if (i_start) begin
        readback_busy_r <= 1'b1;
        node_active_r <= 1'b1;
        node_select_r <= 1'b1;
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
            node_select_r <= readback_level_r != LAST_LEVEL;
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

        // Wait for the last words to reach the signatures and come back through the trees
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

  assign o_busy = readback_busy_r;
  assign o_node_read = node_active_r;
  assign o_node_select = node_select_r;
  assign o_node_level = readback_level_r;
  assign o_node_addr = readback_node_addr_r;
  assign o_tag_read = tag_pending_r;
  assign o_leaf_read = leaf_active_r;
  assign o_leaf_addr = readback_leaf_addr_r;
  assign o_bias_read_beat = readback_bias_beat_r;

  // Sign the bias table on its write and on the beat read back
  for (genvar f = 0; f < BIAS_FIELDS_PER_BEAT; f++) begin : gen_bias_field
    assign bias_write_data[f*SCORE_W+:SCORE_W] = i_bias_data[f*BIAS_FIELD_W+:SCORE_W];
  end

  oph_signature #(
    .WIDTH(BIAS_READ_W)
  ) u_bias_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_load_clear),
    .i_update   (i_bias_write),
    .i_data     (bias_write_data),
    .o_signature(bias_write_signature)
  );

  oph_signature #(
    .WIDTH(BIAS_READ_W)
  ) u_bias_read_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_start),
    .i_update   (bias_active_r),
    .i_data     (i_bias_read_data),
    .o_signature(bias_read_signature)
  );

  // Take the readback result once the drain has passed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_mismatch_r <= 1'b0;
      readback_ecc_r <= 1'b0;
    end else if (readback_busy_r && !sequencing && (drain_r == '0)) begin
      readback_mismatch_r <= i_lanes_mismatch || (bias_write_signature != bias_read_signature);
      readback_ecc_r <= i_lanes_ecc_err;
    end
  end

  assign o_done = readback_done_r;
  assign o_mismatch = readback_mismatch_r;
  assign o_ecc_err = readback_ecc_r;

  // Checks
`ifndef SYNTHESIS
  int readback_cycles;

  // Count the cycles of each readback
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_cycles <= 0;
    end else begin
      readback_cycles <= i_start ? 1 : (readback_busy_r ? readback_cycles + 1 : 0);
    end
  end

  // Bound the readback
  readback_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n |-> readback_cycles < 2100)
  else $error("oph_readback: readback still running after 2100 cycles");

  node_select_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   o_node_select == o_node_read)
  else $error("oph_readback: node select copy differs from the node strobe");

  readback_done_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && o_done |=> !o_done)
  else $error("oph_readback: readback done held for two cycles");
`endif

endmodule
