// Lane miter against a faulty copy

// Compare a register of both copies, equal at power-up and whenever the condition holds
`define OPH_MITER_SAME(name, path, condition) \
  name``_same_m : assume property (@(posedge i_clk) !start || (u_gold.path == u_gate.path)); \
  name``_same_p : assert property (@(posedge i_clk) !(condition) || (u_gold.path == u_gate.path));

module oph_miter_lane
  import oph_pkg::*;
(
  input logic                              i_clk,
  input logic                              i_rst_n,
  input logic            [      DEPTH-1:0] i_read_next,
  input bank_t           [      DEPTH-1:0] i_read_bank,
  input slot_t                             i_issue_slot,
  input feature_t        [      DEPTH-1:0] i_feature,
  input bank_t                             i_load_bank,
  input logic                              i_node_write,
  input logic                              i_node_read,
  input logic            [    LEVEL_W-1:0] i_node_level,
  input logic            [NODE_ADDR_W-1:0] i_node_addr,
  input node_data_t                        i_node_data,
  input logic                              i_clear_write,
  input logic                              i_clear_read,
  input scrub_command_t  [  NUM_BANKS-1:0] i_scrub,
  input inject_command_t                   i_inject
);

  // Copies of a write-back queue's read pointer, one per 16 bits of an entry
  localparam int QUEUE_SELECTS = (LEVEL_W + NODE_ADDR_W + $bits(node_word_t) + 15) / 16;

  // Outputs of both copies
  feature_index_t [DEPTH-1:0] gold_index;
  model_addr_t gold_leaf_addr;
  logic gold_walk_ue;
  logic gold_walk_ce;
  memory_t gold_walk_memory;
  ecc_check_t gold_walk_syndrome;
  logic gold_readback_mismatch;
  logic gold_readback_ecc_err;
  lane_scrub_result_t [NUM_BANKS-1:0] gold_scrub_node;
  logic [NUM_BANKS-1:0] gold_writeback_busy;
  feature_index_t [DEPTH-1:0] gate_index;
  model_addr_t gate_leaf_addr;
  logic gate_walk_ue;
  logic gate_walk_ce;
  memory_t gate_walk_memory;
  ecc_check_t gate_walk_syndrome;
  logic gate_readback_mismatch;
  logic gate_readback_ecc_err;
  lane_scrub_result_t [NUM_BANKS-1:0] gate_scrub_node;
  logic [NUM_BANKS-1:0] gate_writeback_busy;

  // Clear tracking
  logic start;
  logic [1:0] since_reset;
  logic write_cleared;
  logic read_cleared;
  logic compare;

  oph_lane_gold u_gold (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_read_next        (i_read_next),
    .i_read_bank        (i_read_bank),
    .i_issue_slot       (i_issue_slot),
    .o_index            (gold_index),
    .i_feature          (i_feature),
    .o_leaf_addr        (gold_leaf_addr),
    .o_walk_ue          (gold_walk_ue),
    .o_walk_ce          (gold_walk_ce),
    .o_walk_memory      (gold_walk_memory),
    .o_walk_syndrome    (gold_walk_syndrome),
    .i_load_bank        (i_load_bank),
    .i_node_write       (i_node_write),
    .i_node_read        (i_node_read),
    .i_node_level       (i_node_level),
    .i_node_addr        (i_node_addr),
    .i_node_data        (i_node_data),
    .i_clear_write      (i_clear_write),
    .i_clear_read       (i_clear_read),
    .o_readback_mismatch(gold_readback_mismatch),
    .o_readback_ecc_err (gold_readback_ecc_err),
    .i_scrub            (i_scrub),
    .i_inject           (i_inject),
    .o_scrub_node       (gold_scrub_node),
    .o_writeback_busy   (gold_writeback_busy)
  );

  oph_lane_gate u_gate (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_read_next        (i_read_next),
    .i_read_bank        (i_read_bank),
    .i_issue_slot       (i_issue_slot),
    .o_index            (gate_index),
    .i_feature          (i_feature),
    .o_leaf_addr        (gate_leaf_addr),
    .o_walk_ue          (gate_walk_ue),
    .o_walk_ce          (gate_walk_ce),
    .o_walk_memory      (gate_walk_memory),
    .o_walk_syndrome    (gate_walk_syndrome),
    .i_load_bank        (i_load_bank),
    .i_node_write       (i_node_write),
    .i_node_read        (i_node_read),
    .i_node_level       (i_node_level),
    .i_node_addr        (i_node_addr),
    .i_node_data        (i_node_data),
    .i_clear_write      (i_clear_write),
    .i_clear_read       (i_clear_read),
    .o_readback_mismatch(gate_readback_mismatch),
    .o_readback_ecc_err (gate_readback_ecc_err),
    .i_scrub            (i_scrub),
    .i_inject           (i_inject),
    .o_scrub_node       (gate_scrub_node),
    .o_writeback_busy   (gate_writeback_busy)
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

  walk_ue_p :
  assert property (@(posedge i_clk) gold_walk_ue == gate_walk_ue);

  walk_ce_p :
  assert property (@(posedge i_clk) gold_walk_ce == gate_walk_ce);

  walk_memory_p :
  assert property (@(posedge i_clk) gold_walk_memory == gate_walk_memory);

  walk_syndrome_p :
  assert property (@(posedge i_clk) gold_walk_syndrome == gate_walk_syndrome);

  // Scrub outputs in every cycle
  scrub_node_p :
  assert property (@(posedge i_clk) gold_scrub_node == gate_scrub_node);

  writeback_busy_p :
  assert property (@(posedge i_clk) gold_writeback_busy == gate_writeback_busy);

  // Readback outputs once both clears have reached them
  readback_mismatch_p :
  assert property (@(posedge i_clk) !compare || (gold_readback_mismatch == gate_readback_mismatch));

  readback_ecc_err_p :
  assert property (@(posedge i_clk) !compare || (gold_readback_ecc_err == gate_readback_ecc_err));

  // Reach a compared readback with both results set
  readback_compared_c :
  cover property (@(posedge i_clk)
      !start && compare && gold_readback_mismatch && gold_readback_ecc_err);

  // Load and readback pipeline
  `OPH_MITER_SAME(write_bank, u_write_select.select_r, 1'b1)
  `OPH_MITER_SAME(readback_level, readback_level_r, 1'b1)
  `OPH_MITER_SAME(readback_select, u_readback_select.select_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(command_bank, command_bank_r, 1'b1)
  `OPH_MITER_SAME(data_bank, data_bank_r, 1'b1)
  `OPH_MITER_SAME(readback_bank, readback_bank_r, 1'b1)
  `OPH_MITER_SAME(readback_word, readback_word_r, 1'b1)
  `OPH_MITER_SAME(write, write_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback, readback_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_data_valid, readback_data_valid_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_word_valid, readback_word_valid_r, since_reset >= 2'd2)
  `OPH_MITER_SAME(inject_word, inject_word_r, 1'b1)
  `OPH_MITER_SAME(inject2, inject2_r, 1'b1)

  // Signatures and results after their clears
  `OPH_MITER_SAME(write_signature, u_write_signature.signature_r, write_cleared)
  `OPH_MITER_SAME(read_signature, u_read_signature.signature_r, read_cleared)
  `OPH_MITER_SAME(readback_ecc, readback_ecc_r, read_cleared)
  `OPH_MITER_SAME(mismatch, mismatch_r, compare)

  // Walk through every level
  for (genvar k = 0; k < DEPTH; k++) begin : gen_level
    `OPH_MITER_SAME(addr0, gen_level[k].addr0_r, 1'b1)
    `OPH_MITER_SAME(bank0, gen_level[k].bank0_r, 1'b1)
    `OPH_MITER_SAME(addr1, gen_level[k].addr1_r, 1'b1)
    `OPH_MITER_SAME(bank1, gen_level[k].u_bank_select.select_r, 1'b1)
    `OPH_MITER_SAME(addr2, gen_level[k].addr2_r, 1'b1)
    `OPH_MITER_SAME(feature2, gen_level[k].feature2_r, 1'b1)
    `OPH_MITER_SAME(threshold2, gen_level[k].threshold2_r, 1'b1)
    `OPH_MITER_SAME(default_left2, gen_level[k].default_left2_r, 1'b1)
    `OPH_MITER_SAME(syndrome2, gen_level[k].syndrome2_r, 1'b1)
    `OPH_MITER_SAME(addr3, gen_level[k].addr3_r, 1'b1)
    `OPH_MITER_SAME(threshold3, gen_level[k].threshold3_r, 1'b1)
    `OPH_MITER_SAME(default_left3, gen_level[k].default_left3_r, 1'b1)
    `OPH_MITER_SAME(ue3, gen_level[k].ue3_r, 1'b1)
    `OPH_MITER_SAME(ce3, gen_level[k].ce3_r, 1'b1)
    `OPH_MITER_SAME(syndrome3, gen_level[k].syndrome3_r, 1'b1)
    `OPH_MITER_SAME(addr4, gen_level[k].addr4_r, 1'b1)
    `OPH_MITER_SAME(threshold4, gen_level[k].threshold4_r, 1'b1)
    `OPH_MITER_SAME(default_left4, gen_level[k].default_left4_r, 1'b1)
    `OPH_MITER_SAME(ue4, gen_level[k].ue4_r, 1'b1)
    `OPH_MITER_SAME(ce4, gen_level[k].ce4_r, 1'b1)
    `OPH_MITER_SAME(syndrome4, gen_level[k].syndrome4_r, 1'b1)

    // Report carried from the level above, and the reported memory
    if (k > 0) begin : gen_above
      `OPH_MITER_SAME(above_ue0, gen_level[k].gen_source.above_ue0_r, 1'b1)
      `OPH_MITER_SAME(above_ce0, gen_level[k].gen_source.above_ce0_r, 1'b1)
      `OPH_MITER_SAME(above_syndrome0, gen_level[k].gen_source.above_syndrome0_r, 1'b1)
      `OPH_MITER_SAME(above_ue1, gen_level[k].gen_source.above_ue1_r, 1'b1)
      `OPH_MITER_SAME(above_ce1, gen_level[k].gen_source.above_ce1_r, 1'b1)
      `OPH_MITER_SAME(above_syndrome1, gen_level[k].gen_source.above_syndrome1_r, 1'b1)
      `OPH_MITER_SAME(above_ue2, gen_level[k].gen_source.above_ue2_r, 1'b1)
      `OPH_MITER_SAME(above_ce2, gen_level[k].gen_source.above_ce2_r, 1'b1)
      `OPH_MITER_SAME(above_syndrome2, gen_level[k].gen_source.above_syndrome2_r, 1'b1)
      `OPH_MITER_SAME(memory3, gen_level[k].gen_memory.memory3_r, 1'b1)
      `OPH_MITER_SAME(memory4, gen_level[k].gen_memory.memory4_r, 1'b1)
    end

    if (k > 1) begin : gen_above_memory
      `OPH_MITER_SAME(memory0, gen_level[k].gen_memory.gen_above.memory0_r, 1'b1)
      `OPH_MITER_SAME(memory1, gen_level[k].gen_memory.gen_above.memory1_r, 1'b1)
      `OPH_MITER_SAME(memory2, gen_level[k].gen_memory.gen_above.memory2_r, 1'b1)
    end

    // Ports of each bank's RAM, which both copies read as the same cut RAM
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
      `OPH_MITER_SAME(ram_enable, gen_level[k].gen_bank[b].ram_enable_r, 1'b1)
      `OPH_MITER_SAME(ram_write, gen_level[k].gen_bank[b].ram_write_r, 1'b1)
      `OPH_MITER_SAME(ram_addr, gen_level[k].gen_bank[b].ram_addr_r, 1'b1)
      `OPH_MITER_SAME(ram_write_data, gen_level[k].gen_bank[b].ram_write_data, 1'b1)

      read_data_m :
      assume property (@(posedge i_clk) u_gold.read_data[k][b] == u_gate.read_data[k][b]);
    end
  end

  // Write words, scrub reads and write-back queues of each bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_scrub
    `OPH_MITER_SAME(write_data, write_data_r[b], 1'b1)
    `OPH_MITER_SAME(scrub_word2, scrub_word2_r[b], 1'b1)
    `OPH_MITER_SAME(sweep0, gen_scrub[b].sweep0_r, 1'b1)
    `OPH_MITER_SAME(inject0, gen_scrub[b].inject0_r, 1'b1)
    `OPH_MITER_SAME(level0, gen_scrub[b].level0_r, 1'b1)
    `OPH_MITER_SAME(address0, gen_scrub[b].address0_r, 1'b1)
    `OPH_MITER_SAME(sweep1, gen_scrub[b].sweep1_r, 1'b1)
    `OPH_MITER_SAME(inject1, gen_scrub[b].inject1_r, 1'b1)
    `OPH_MITER_SAME(level1, gen_scrub[b].level1_r, 1'b1)
    `OPH_MITER_SAME(address1, gen_scrub[b].address1_r, 1'b1)
    `OPH_MITER_SAME(sweep2, gen_scrub[b].sweep2_r, 1'b1)
    `OPH_MITER_SAME(level2, gen_scrub[b].level2_r, 1'b1)
    `OPH_MITER_SAME(address2, gen_scrub[b].address2_r, 1'b1)
    `OPH_MITER_SAME(syndrome2, gen_scrub[b].syndrome2_r, 1'b1)
    `OPH_MITER_SAME(status3, gen_scrub[b].status3_r, 1'b1)
    `OPH_MITER_SAME(syndrome3, gen_scrub[b].syndrome3_r, 1'b1)
    `OPH_MITER_SAME(count, gen_scrub[b].u_queue.count_r, 1'b1)
    `OPH_MITER_SAME(write_pointer, gen_scrub[b].u_queue.write_addr_r, 1'b1)
    `OPH_MITER_SAME(read_pointer, gen_scrub[b].u_queue.read_addr_r, 1'b1)
    `OPH_MITER_SAME(read_select, gen_scrub[b].u_queue.gen_head.u_head.select_r, 1'b1)

    // Tie the head select copies to the read pointer, which the queue's head word needs in
    // the induction
    queue_select_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     u_gold.gen_scrub[b].u_queue.gen_head.u_head.select_r ==
                     {QUEUE_SELECTS{u_gold.gen_scrub[b].u_queue.read_addr_r}});

    `OPH_MITER_SAME(entry, gen_scrub[b].u_queue.u_formal_view.flat, 1'b1)
  end
`endif

endmodule

`undef OPH_MITER_SAME
