// Leaf miter against a faulty copy

// Compare a register of both copies, equal at power-up and whenever the condition holds
`define OPH_MITER_SAME(name, path, condition) \
  name``_same_m : assume property (@(posedge i_clk) !start || (u_gold.path == u_gate.path)); \
  name``_same_p : assert property (@(posedge i_clk) !(condition) || (u_gold.path == u_gate.path));

module oph_miter_leaf
  import oph_pkg::*;
(
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_read_next,
  input bank_t                       i_read_bank,
  input model_addr_t                 i_walk_addr,
  input logic                        i_walk_error,
  input memory_t                     i_walk_error_memory,
  input region_t                     i_region,
  input logic                        i_accumulate,
  input logic                        i_first_next,
  input logic                        i_result_load,
  input bank_t                       i_load_bank,
  input logic                        i_leaf_write,
  input logic                        i_leaf_read,
  input model_addr_t                 i_leaf_addr,
  input leaf_word_t                  i_leaf_data,
  input logic                        i_tag_write,
  input slot_tag_t   [NUM_SLOTS-1:0] i_tag_data,
  input logic                        i_tag_read,
  input logic                        i_clear_write,
  input logic                        i_clear_read
);

  // Outputs of both copies
  lane_sums_t gold_sums;
  logic gold_parity_error;
  logic gold_slot_error;
  memory_t gold_slot_error_memory;
  model_addr_t gold_slot_error_address;
  logic gold_readback_mismatch;
  logic gold_readback_parity_err;
  lane_sums_t gate_sums;
  logic gate_parity_error;
  logic gate_slot_error;
  memory_t gate_slot_error_memory;
  model_addr_t gate_slot_error_address;
  logic gate_readback_mismatch;
  logic gate_readback_parity_err;

  // Clear tracking
  logic start;
  logic [1:0] since_reset;
  logic write_cleared;
  logic read_cleared;
  logic compare;

  oph_leaf_gold u_gold (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_read_next          (i_read_next),
    .i_read_bank          (i_read_bank),
    .i_walk_addr          (i_walk_addr),
    .i_walk_error         (i_walk_error),
    .i_walk_error_memory  (i_walk_error_memory),
    .i_region             (i_region),
    .i_accumulate         (i_accumulate),
    .i_first_next         (i_first_next),
    .i_result_load        (i_result_load),
    .o_sums               (gold_sums),
    .o_parity_error       (gold_parity_error),
    .o_slot_error         (gold_slot_error),
    .o_slot_error_memory  (gold_slot_error_memory),
    .o_slot_error_address (gold_slot_error_address),
    .i_load_bank          (i_load_bank),
    .i_leaf_write         (i_leaf_write),
    .i_leaf_read          (i_leaf_read),
    .i_leaf_addr          (i_leaf_addr),
    .i_leaf_data          (i_leaf_data),
    .i_tag_write          (i_tag_write),
    .i_tag_data           (i_tag_data),
    .i_tag_read           (i_tag_read),
    .i_clear_write        (i_clear_write),
    .i_clear_read         (i_clear_read),
    .o_readback_mismatch  (gold_readback_mismatch),
    .o_readback_parity_err(gold_readback_parity_err)
  );

  oph_leaf_gate u_gate (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_read_next          (i_read_next),
    .i_read_bank          (i_read_bank),
    .i_walk_addr          (i_walk_addr),
    .i_walk_error         (i_walk_error),
    .i_walk_error_memory  (i_walk_error_memory),
    .i_region             (i_region),
    .i_accumulate         (i_accumulate),
    .i_first_next         (i_first_next),
    .i_result_load        (i_result_load),
    .o_sums               (gate_sums),
    .o_parity_error       (gate_parity_error),
    .o_slot_error         (gate_slot_error),
    .o_slot_error_memory  (gate_slot_error_memory),
    .o_slot_error_address (gate_slot_error_address),
    .i_load_bank          (i_load_bank),
    .i_leaf_write         (i_leaf_write),
    .i_leaf_read          (i_leaf_read),
    .i_leaf_addr          (i_leaf_addr),
    .i_leaf_data          (i_leaf_data),
    .i_tag_write          (i_tag_write),
    .i_tag_data           (i_tag_data),
    .i_tag_read           (i_tag_read),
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
  // Sums and slot reports in every cycle
  sums_p :
  assert property (@(posedge i_clk) gold_sums == gate_sums);

  parity_error_p :
  assert property (@(posedge i_clk) gold_parity_error == gate_parity_error);

  slot_error_p :
  assert property (@(posedge i_clk) gold_slot_error == gate_slot_error);

  slot_error_memory_p :
  assert property (@(posedge i_clk) gold_slot_error_memory == gate_slot_error_memory);

  slot_error_address_p :
  assert property (@(posedge i_clk) gold_slot_error_address == gate_slot_error_address);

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

  // Slot tags
  `OPH_MITER_SAME(tag, u_tags.flat, 1'b1)

  // Load and readback pipeline
  `OPH_MITER_SAME(write_data, write_data_r, 1'b1)
  `OPH_MITER_SAME(readback_word, readback_word_r, 1'b1)
  `OPH_MITER_SAME(write, write_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback, readback_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_data_valid, readback_data_valid_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_word_valid, readback_word_valid_r, since_reset >= 2'd2)

  // Signatures and results after their clears
  `OPH_MITER_SAME(write_signature, u_write_signature.signature_r, write_cleared)
  `OPH_MITER_SAME(read_signature, u_read_signature.signature_r, read_cleared)
  `OPH_MITER_SAME(tag_write_signature, u_tag_write_signature.signature_r, write_cleared)
  `OPH_MITER_SAME(tag_read_signature, u_tag_read_signature.signature_r, read_cleared)
  `OPH_MITER_SAME(readback_parity, readback_parity_r, read_cleared)
  `OPH_MITER_SAME(mismatch, mismatch_r, compare)

  // Port and read stages
  `OPH_MITER_SAME(addr0, addr0_r, 1'b1)
  `OPH_MITER_SAME(bank0, bank0_r, 1'b1)
  `OPH_MITER_SAME(error0, error0_r, 1'b1)
  `OPH_MITER_SAME(error_memory0, error_memory0_r, 1'b1)
  `OPH_MITER_SAME(addr1, addr1_r, 1'b1)
  `OPH_MITER_SAME(bank1, bank1_r, 1'b1)
  `OPH_MITER_SAME(error1, error1_r, 1'b1)
  `OPH_MITER_SAME(error_memory1, error_memory1_r, 1'b1)

  // Gate and accumulate stages
  `OPH_MITER_SAME(leaf2, leaf2_r, 1'b1)
  `OPH_MITER_SAME(tag2, tag2_r, 1'b1)
  `OPH_MITER_SAME(addr2, addr2_r, 1'b1)
  `OPH_MITER_SAME(error2, error2_r, 1'b1)
  `OPH_MITER_SAME(error_memory2, error_memory2_r, 1'b1)
  `OPH_MITER_SAME(addr3, addr3_r, 1'b1)
  `OPH_MITER_SAME(gated3, gated3_r, 1'b1)
  `OPH_MITER_SAME(class_hit3, class_hit3_r, 1'b1)
  `OPH_MITER_SAME(error3, error3_r, 1'b1)
  `OPH_MITER_SAME(error_memory3, error_memory3_r, 1'b1)
  `OPH_MITER_SAME(first3, first3_r, 1'b1)
  `OPH_MITER_SAME(low, low_r, 1'b1)
  `OPH_MITER_SAME(high, high_r, 1'b1)
  `OPH_MITER_SAME(carry, carry_r, 1'b1)
  `OPH_MITER_SAME(parity, parity_r, 1'b1)

  // Report and result
  `OPH_MITER_SAME(slot_error, slot_error_r, 1'b1)
  `OPH_MITER_SAME(slot_error_memory, slot_error_memory_r, 1'b1)
  `OPH_MITER_SAME(slot_error_address, slot_error_address_r, 1'b1)
  `OPH_MITER_SAME(result, result_r, 1'b1)
  `OPH_MITER_SAME(result_parity, result_parity_r, 1'b1)

  // Ports of each bank's RAM, which both copies read as the same cut RAM
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    `OPH_MITER_SAME(ram_enable, gen_bank[b].ram_enable_r, 1'b1)
    `OPH_MITER_SAME(ram_write, gen_bank[b].ram_write_r, 1'b1)
    `OPH_MITER_SAME(ram_addr, gen_bank[b].ram_addr_r, 1'b1)

    read_data_m :
    assume property (@(posedge i_clk) u_gold.read_data[b] == u_gate.read_data[b]);
  end
`endif

endmodule

bind oph_leaf_gold oph_miter_tags u_tags (.i_tags(tag_r));
bind oph_leaf_gate oph_miter_tags u_tags (.i_tags(tag_r));

`undef OPH_MITER_SAME
