// Leaf miter against a faulty copy

// Compare a register of both copies, equal at power-up and whenever the condition holds
`define OPH_MITER_SAME(name, path, condition) \
  name``_same_m : assume property (@(posedge i_clk) !start || (u_gold.path == u_gate.path)); \
  name``_same_p : assert property (@(posedge i_clk) !(condition) || (u_gold.path == u_gate.path));

module oph_miter_leaf
  import oph_pkg::*;
(
  input logic                               i_clk,
  input logic                               i_rst_n,
  input logic                               i_read_next,
  input bank_t                              i_read_bank,
  input model_addr_t                        i_walk_addr,
  input logic                               i_walk_ue,
  input logic                               i_walk_ce,
  input memory_t                            i_walk_memory,
  input ecc_check_t                         i_walk_syndrome,
  input region_t                            i_region,
  input logic                               i_accumulate_next,
  input logic                               i_first_next,
  input logic                               i_result_next,
  input bank_t                              i_load_bank,
  input logic                               i_leaf_write,
  input logic                               i_leaf_read,
  input model_addr_t                        i_leaf_addr,
  input logic signed        [   LEAF_W-1:0] i_leaf_data,
  input logic                               i_tag_write,
  input slot_tag_t          [NUM_SLOTS-1:0] i_tag_data,
  input logic                               i_tag_read,
  input logic                               i_clear_write,
  input logic                               i_clear_read,
  input scrub_command_t     [NUM_BANKS-1:0] i_scrub,
  input inject_command_t                    i_inject,
  input lane_scrub_result_t [NUM_BANKS-1:0] i_scrub_node,
  input logic               [NUM_BANKS-1:0] i_node_writeback_busy
);

  // Copies of a write-back queue's read pointer, one per 16 bits of an entry
  localparam int QUEUE_SELECTS = ($bits(model_addr_t) + $bits(leaf_word_t) + 15) / 16;

  // Outputs of both copies
  lane_sums_t gold_sums;
  logic gold_uncorrectable;
  logic gold_corrected;
  slot_report_t gold_slot_report;
  logic gold_readback_mismatch;
  logic gold_readback_ecc_err;
  lane_scrub_result_t [NUM_BANKS-1:0] gold_scrub_result;
  logic [NUM_BANKS-1:0] gold_writeback_busy;
  lane_sums_t gate_sums;
  logic gate_uncorrectable;
  logic gate_corrected;
  slot_report_t gate_slot_report;
  logic gate_readback_mismatch;
  logic gate_readback_ecc_err;
  lane_scrub_result_t [NUM_BANKS-1:0] gate_scrub_result;
  logic [NUM_BANKS-1:0] gate_writeback_busy;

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
    .i_walk_ue            (i_walk_ue),
    .i_walk_ce            (i_walk_ce),
    .i_walk_memory        (i_walk_memory),
    .i_walk_syndrome      (i_walk_syndrome),
    .i_region             (i_region),
    .i_accumulate_next    (i_accumulate_next),
    .i_first_next         (i_first_next),
    .i_result_next        (i_result_next),
    .o_sums               (gold_sums),
    .o_uncorrectable      (gold_uncorrectable),
    .o_corrected          (gold_corrected),
    .o_slot_report        (gold_slot_report),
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
    .o_readback_ecc_err   (gold_readback_ecc_err),
    .i_scrub              (i_scrub),
    .i_inject             (i_inject),
    .i_scrub_node         (i_scrub_node),
    .i_node_writeback_busy(i_node_writeback_busy),
    .o_scrub_result       (gold_scrub_result),
    .o_writeback_busy     (gold_writeback_busy)
  );

  oph_leaf_gate u_gate (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_read_next          (i_read_next),
    .i_read_bank          (i_read_bank),
    .i_walk_addr          (i_walk_addr),
    .i_walk_ue            (i_walk_ue),
    .i_walk_ce            (i_walk_ce),
    .i_walk_memory        (i_walk_memory),
    .i_walk_syndrome      (i_walk_syndrome),
    .i_region             (i_region),
    .i_accumulate_next    (i_accumulate_next),
    .i_first_next         (i_first_next),
    .i_result_next        (i_result_next),
    .o_sums               (gate_sums),
    .o_uncorrectable      (gate_uncorrectable),
    .o_corrected          (gate_corrected),
    .o_slot_report        (gate_slot_report),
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
    .o_readback_ecc_err   (gate_readback_ecc_err),
    .i_scrub              (i_scrub),
    .i_inject             (i_inject),
    .i_scrub_node         (i_scrub_node),
    .i_node_writeback_busy(i_node_writeback_busy),
    .o_scrub_result       (gate_scrub_result),
    .o_writeback_busy     (gate_writeback_busy)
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
  // Sums, flags and slot reports in every cycle
  sums_p :
  assert property (@(posedge i_clk) gold_sums == gate_sums);

  uncorrectable_p :
  assert property (@(posedge i_clk) gold_uncorrectable == gate_uncorrectable);

  corrected_p :
  assert property (@(posedge i_clk) gold_corrected == gate_corrected);

  slot_report_p :
  assert property (@(posedge i_clk) gold_slot_report == gate_slot_report);

  // Scrub outputs in every cycle
  scrub_result_p :
  assert property (@(posedge i_clk) gold_scrub_result == gate_scrub_result);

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

  // Slot tags
  `OPH_MITER_SAME(tag, u_tags.flat, 1'b1)

  // Load and readback pipeline
  `OPH_MITER_SAME(write_data, write_data_r, 1'b1)
  `OPH_MITER_SAME(write_bank, u_write_select.select_r, 1'b1)
  `OPH_MITER_SAME(readback_word, readback_word_r, 1'b1)
  `OPH_MITER_SAME(write, write_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback, readback_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_data_valid, readback_data_valid_r, since_reset >= 2'd1)
  `OPH_MITER_SAME(readback_word_valid, readback_word_valid_r, since_reset >= 2'd2)
  `OPH_MITER_SAME(inject_word, inject_word_r, 1'b1)
  `OPH_MITER_SAME(inject2, inject2_r, 1'b1)
  `OPH_MITER_SAME(scrub_word2, scrub_word2_r, 1'b1)

  // Signatures and results after their clears
  `OPH_MITER_SAME(write_signature, u_write_signature.signature_r, write_cleared)
  `OPH_MITER_SAME(read_signature, u_read_signature.signature_r, read_cleared)
  `OPH_MITER_SAME(tag_write_signature, u_tag_write_signature.signature_r, write_cleared)
  `OPH_MITER_SAME(tag_read_signature, u_tag_read_signature.signature_r, read_cleared)
  `OPH_MITER_SAME(readback_ecc, readback_ecc_r, read_cleared)
  `OPH_MITER_SAME(mismatch, mismatch_r, compare)

  // Port and read stages
  `OPH_MITER_SAME(addr0, addr0_r, 1'b1)
  `OPH_MITER_SAME(bank0, bank0_r, 1'b1)
  `OPH_MITER_SAME(walk_ue0, walk_ue0_r, 1'b1)
  `OPH_MITER_SAME(walk_ce0, walk_ce0_r, 1'b1)
  `OPH_MITER_SAME(walk_memory0, walk_memory0_r, 1'b1)
  `OPH_MITER_SAME(walk_syndrome0, walk_syndrome0_r, 1'b1)
  `OPH_MITER_SAME(addr1, addr1_r, 1'b1)
  `OPH_MITER_SAME(bank1, u_bank_select.select_r, 1'b1)
  `OPH_MITER_SAME(walk_ue1, walk_ue1_r, 1'b1)
  `OPH_MITER_SAME(walk_ce1, walk_ce1_r, 1'b1)
  `OPH_MITER_SAME(walk_memory1, walk_memory1_r, 1'b1)
  `OPH_MITER_SAME(walk_syndrome1, walk_syndrome1_r, 1'b1)

  // Gate and accumulate stages
  `OPH_MITER_SAME(value2, value2_r, 1'b1)
  `OPH_MITER_SAME(syndrome2, syndrome2_r, 1'b1)
  `OPH_MITER_SAME(tag2, tag2_r, 1'b1)
  `OPH_MITER_SAME(addr2, addr2_r, 1'b1)
  `OPH_MITER_SAME(walk_ue2, walk_ue2_r, 1'b1)
  `OPH_MITER_SAME(walk_ce2, walk_ce2_r, 1'b1)
  `OPH_MITER_SAME(walk_memory2, walk_memory2_r, 1'b1)
  `OPH_MITER_SAME(walk_syndrome2, walk_syndrome2_r, 1'b1)
  `OPH_MITER_SAME(addr3, addr3_r, 1'b1)
  `OPH_MITER_SAME(gated3, gated3_r, 1'b1)
  `OPH_MITER_SAME(class_hit3, class_hit3_r, 1'b1)
  `OPH_MITER_SAME(ue3, ue3_r, 1'b1)
  `OPH_MITER_SAME(ce3, ce3_r, 1'b1)
  `OPH_MITER_SAME(memory3, memory3_r, 1'b1)
  `OPH_MITER_SAME(syndrome3, syndrome3_r, 1'b1)
  `OPH_MITER_SAME(first3, first3_r, 1'b1)
  `OPH_MITER_SAME(accumulate, accumulate_r, 1'b1)
  `OPH_MITER_SAME(flag_accumulate, flag_accumulate_r, 1'b1)
  `OPH_MITER_SAME(result_flags_load, u_result_flags.load_r, 1'b1)
  `OPH_MITER_SAME(command_bank, command_bank_r, 1'b1)
  `OPH_MITER_SAME(data_bank, data_bank_r, 1'b1)
  `OPH_MITER_SAME(readback_bank, u_readback_select.select_r, 1'b1)
  `OPH_MITER_SAME(tag_bank, u_tag_select.select_r, 1'b1)
  `OPH_MITER_SAME(tag_walk_bank, tag_walk_bank_r, 1'b1)
  `OPH_MITER_SAME(low, low_r, 1'b1)
  `OPH_MITER_SAME(high, high_r, 1'b1)
  `OPH_MITER_SAME(carry, carry_r, 1'b1)
  `OPH_MITER_SAME(uncorrectable, uncorrectable_r, 1'b1)
  `OPH_MITER_SAME(corrected, corrected_r, 1'b1)

  // Report and result
  `OPH_MITER_SAME(slot_report, slot_report_r, 1'b1)
  `OPH_MITER_SAME(result, result_r, 1'b1)
  `OPH_MITER_SAME(result_flags, result_flags_r, 1'b1)

  // Result load copies of each class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_result
    `OPH_MITER_SAME(result_load, gen_result[c].u_result.load_r, 1'b1)
  end

  // Ports, scrub reads and write-back queues of each bank, which both copies read as the
  // same cut RAM
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    `OPH_MITER_SAME(ram_enable, gen_bank[b].ram_enable_r, 1'b1)
    `OPH_MITER_SAME(ram_write, gen_bank[b].ram_write_r, 1'b1)
    `OPH_MITER_SAME(ram_addr, gen_bank[b].ram_addr_r, 1'b1)
    `OPH_MITER_SAME(sweep0, gen_bank[b].sweep0_r, 1'b1)
    `OPH_MITER_SAME(inject0, gen_bank[b].inject0_r, 1'b1)
    `OPH_MITER_SAME(address0, gen_bank[b].address0_r, 1'b1)
    `OPH_MITER_SAME(sweep1, gen_bank[b].sweep1_r, 1'b1)
    `OPH_MITER_SAME(inject1, gen_bank[b].inject1_r, 1'b1)
    `OPH_MITER_SAME(address1, gen_bank[b].address1_r, 1'b1)
    `OPH_MITER_SAME(sweep2, gen_bank[b].sweep2_r, 1'b1)
    `OPH_MITER_SAME(address2, gen_bank[b].address2_r, 1'b1)
    `OPH_MITER_SAME(scrub_syndrome2, gen_bank[b].scrub_syndrome2_r, 1'b1)
    `OPH_MITER_SAME(scrub_status3, gen_bank[b].scrub_status3_r, 1'b1)
    `OPH_MITER_SAME(scrub_syndrome3, gen_bank[b].scrub_syndrome3_r, 1'b1)
    `OPH_MITER_SAME(count, gen_bank[b].u_queue.count_r, 1'b1)
    `OPH_MITER_SAME(write_pointer, gen_bank[b].u_queue.write_addr_r, 1'b1)
    `OPH_MITER_SAME(read_pointer, gen_bank[b].u_queue.read_addr_r, 1'b1)
    `OPH_MITER_SAME(read_select, gen_bank[b].u_queue.gen_head.u_head.select_r, 1'b1)

    // Tie the head select copies to the read pointer, which the queue's head word needs in
    // the induction
    queue_select_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     u_gold.gen_bank[b].u_queue.gen_head.u_head.select_r ==
                     {QUEUE_SELECTS{u_gold.gen_bank[b].u_queue.read_addr_r}});

    `OPH_MITER_SAME(entry, gen_bank[b].u_queue.u_formal_view.flat, 1'b1)

    read_data_m :
    assume property (@(posedge i_clk) u_gold.read_data[b] == u_gate.read_data[b]);
  end
`endif

endmodule

bind oph_leaf_gold oph_miter_tags u_tags (.i_tags(tag_r));
bind oph_leaf_gate oph_miter_tags u_tags (.i_tags(tag_r));

`undef OPH_MITER_SAME
