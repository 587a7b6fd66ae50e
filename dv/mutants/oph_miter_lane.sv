// Lane miter against a faulty copy

// Compare a register of both copies, equal at power-up and whenever the condition holds
`define OPH_MITER_SAME(name, path, condition) \
  name``_same_m : assume property (@(posedge i_clk) !start || (u_gold.path == u_gate.path)); \
  name``_same_p : assert property (@(posedge i_clk) !(condition) || (u_gold.path == u_gate.path));

module oph_miter_lane
  import oph_pkg::*;
(
  input logic                         i_clk,
  input logic                         i_rst_n,
  input logic       [      DEPTH-1:0] i_read_next,
  input bank_t      [      DEPTH-1:0] i_read_bank,
  input slot_t                        i_issue_slot,
  input feature_t   [      DEPTH-1:0] i_feature,
  input bank_t                        i_load_bank,
  input logic                         i_node_write,
  input logic                         i_node_read,
  input logic       [    LEVEL_W-1:0] i_node_level,
  input logic       [NODE_ADDR_W-1:0] i_node_addr,
  input node_word_t                   i_node_data,
  input logic                         i_clear_write,
  input logic                         i_clear_read
);

  // Outputs of both copies
  feature_index_t [DEPTH-1:0] gold_index;
  model_addr_t gold_leaf_addr;
  logic gold_error;
  memory_t gold_error_memory;
  logic gold_readback_mismatch;
  logic gold_readback_parity_err;
  feature_index_t [DEPTH-1:0] gate_index;
  model_addr_t gate_leaf_addr;
  logic gate_error;
  memory_t gate_error_memory;
  logic gate_readback_mismatch;
  logic gate_readback_parity_err;

  // Clear tracking
  logic start;
  logic [1:0] since_reset;
  logic write_cleared;
  logic read_cleared;
  logic compare;

  oph_lane_gold u_gold (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_read_next          (i_read_next),
    .i_read_bank          (i_read_bank),
    .i_issue_slot         (i_issue_slot),
    .o_index              (gold_index),
    .i_feature            (i_feature),
    .o_leaf_addr          (gold_leaf_addr),
    .o_error              (gold_error),
    .o_error_memory       (gold_error_memory),
    .i_load_bank          (i_load_bank),
    .i_node_write         (i_node_write),
    .i_node_read          (i_node_read),
    .i_node_level         (i_node_level),
    .i_node_addr          (i_node_addr),
    .i_node_data          (i_node_data),
    .i_clear_write        (i_clear_write),
    .i_clear_read         (i_clear_read),
    .o_readback_mismatch  (gold_readback_mismatch),
    .o_readback_parity_err(gold_readback_parity_err)
  );

  oph_lane_gate u_gate (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_read_next          (i_read_next),
    .i_read_bank          (i_read_bank),
    .i_issue_slot         (i_issue_slot),
    .o_index              (gate_index),
    .i_feature            (i_feature),
    .o_leaf_addr          (gate_leaf_addr),
    .o_error              (gate_error),
    .o_error_memory       (gate_error_memory),
    .i_load_bank          (i_load_bank),
    .i_node_write         (i_node_write),
    .i_node_read          (i_node_read),
    .i_node_level         (i_node_level),
    .i_node_addr          (i_node_addr),
    .i_node_data          (i_node_data),
    .i_clear_write        (i_clear_write),
    .i_clear_read         (i_clear_read),
    .o_readback_mismatch  (gate_readback_mismatch),
    .o_readback_parity_err(gate_readback_parity_err)
  );

  oph_miter_clears u_clears (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear_write  (i_clear_write),
    .i_clear_read   (i_clear_read),
    .o_start        (start),
    .o_since_reset  (since_reset),
    .o_write_cleared(write_cleared),
    .o_read_cleared (read_cleared),
    .o_compare      (compare)
  );

`ifdef FORMAL
  // Walk outputs in every cycle
  index_p :
  assert property (@(posedge i_clk) gold_index == gate_index);

  leaf_addr_p :
  assert property (@(posedge i_clk) gold_leaf_addr == gate_leaf_addr);

  error_p :
  assert property (@(posedge i_clk) gold_error == gate_error);

  error_memory_p :
  assert property (@(posedge i_clk) gold_error_memory == gate_error_memory);

  // Readback outputs once both clears have reached them
  readback_mismatch_p :
  assert property (@(posedge i_clk) !compare || (gold_readback_mismatch == gate_readback_mismatch));

  readback_parity_err_p :
  assert property (@(posedge i_clk)
      !compare || (gold_readback_parity_err == gate_readback_parity_err));

  // Reach a compared readback with both results set
  readback_compared_c :
  cover property (@(posedge i_clk)
      !start && compare && gold_readback_mismatch && gold_readback_parity_err);

  // Load and readback pipeline
  `OPH_MITER_SAME(write_data, write_data_r, 1'b1)
  `OPH_MITER_SAME(readback_level, readback_level_r, 1'b1)
  `OPH_MITER_SAME(readback_data_level, readback_data_level_r, 1'b1)
  `OPH_MITER_SAME(readback_word, readback_word_r, 1'b1)
  `OPH_MITER_SAME(write, write_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback, readback_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_data_valid, readback_data_valid_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_word_valid, readback_word_valid_r, since_reset >= 2'd2)

  // Signatures and results after their clears
  `OPH_MITER_SAME(write_signature, u_write_signature.signature_r, write_cleared)
  `OPH_MITER_SAME(read_signature, u_read_signature.signature_r, read_cleared)
  `OPH_MITER_SAME(readback_parity, readback_parity_r, read_cleared)
  `OPH_MITER_SAME(mismatch, mismatch_r, compare)

  // Walk through every level
  for (genvar k = 0; k < DEPTH; k++) begin : gen_level
    `OPH_MITER_SAME(addr0, gen_level[k].addr0_r, 1'b1)
    `OPH_MITER_SAME(bank0, gen_level[k].bank0_r, 1'b1)
    `OPH_MITER_SAME(error0, gen_level[k].error0_r, 1'b1)
    `OPH_MITER_SAME(error_memory0, gen_level[k].error_memory0_r, 1'b1)
    `OPH_MITER_SAME(addr1, gen_level[k].addr1_r, 1'b1)
    `OPH_MITER_SAME(bank1, gen_level[k].bank1_r, 1'b1)
    `OPH_MITER_SAME(error1, gen_level[k].error1_r, 1'b1)
    `OPH_MITER_SAME(error_memory1, gen_level[k].error_memory1_r, 1'b1)
    `OPH_MITER_SAME(node2, gen_level[k].node2_r, 1'b1)
    `OPH_MITER_SAME(addr2, gen_level[k].addr2_r, 1'b1)
    `OPH_MITER_SAME(error2, gen_level[k].error2_r, 1'b1)
    `OPH_MITER_SAME(error_memory2, gen_level[k].error_memory2_r, 1'b1)
    `OPH_MITER_SAME(addr3, gen_level[k].addr3_r, 1'b1)
    `OPH_MITER_SAME(threshold3, gen_level[k].threshold3_r, 1'b1)
    `OPH_MITER_SAME(default_left3, gen_level[k].default_left3_r, 1'b1)
    `OPH_MITER_SAME(error3, gen_level[k].error3_r, 1'b1)
    `OPH_MITER_SAME(error_memory3, gen_level[k].error_memory3_r, 1'b1)
    `OPH_MITER_SAME(addr4, gen_level[k].addr4_r, 1'b1)
    `OPH_MITER_SAME(threshold4, gen_level[k].threshold4_r, 1'b1)
    `OPH_MITER_SAME(default_left4, gen_level[k].default_left4_r, 1'b1)
    `OPH_MITER_SAME(error4, gen_level[k].error4_r, 1'b1)
    `OPH_MITER_SAME(error_memory4, gen_level[k].error_memory4_r, 1'b1)

    // Ports of each bank's RAM, which both copies read as the same cut RAM
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
      `OPH_MITER_SAME(ram_enable, gen_level[k].gen_bank[b].ram_enable_r, 1'b1)
      `OPH_MITER_SAME(ram_write, gen_level[k].gen_bank[b].ram_write_r, 1'b1)
      `OPH_MITER_SAME(ram_addr, gen_level[k].gen_bank[b].ram_addr_r, 1'b1)

      read_data_m :
      assume property (@(posedge i_clk) u_gold.read_data[k][b] == u_gate.read_data[k][b]);
    end
  end
`endif

endmodule

`undef OPH_MITER_SAME
