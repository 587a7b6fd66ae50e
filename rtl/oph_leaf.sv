// Leaf read and class accumulators

module oph_leaf
  import oph_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_read_next,
  input  model_addr_t                 i_walk_addr,
  input  logic                        i_walk_error,
  input  memory_t                     i_walk_error_memory,
  input  region_t                     i_region,
  input  logic                        i_accumulate,
  input  logic                        i_first,
  input  logic                        i_result_load,
  output lane_sums_t                  o_sums,
  output logic                        o_parity_error,
  output logic                        o_slot_error,
  output memory_t                     o_slot_error_memory,
  output model_addr_t                 o_slot_error_address,
  input  logic                        i_leaf_write,
  input  logic                        i_leaf_read,
  input  model_addr_t                 i_leaf_addr,
  input  leaf_word_t                  i_leaf_data,
  input  logic                        i_tag_write,
  input  slot_tag_t   [NUM_SLOTS-1:0] i_tag_data,
  input  logic                        i_tag_read,
  input  logic                        i_clear_write,
  input  logic                        i_clear_read,
  output logic                        o_readback_mismatch,
  output logic                        o_readback_parity_err
);

  localparam int SIGNATURE_W = 32;
  localparam int TAG_TABLE_W = NUM_SLOTS * $bits(slot_tag_t);

  // Slot tags
  slot_tag_t [NUM_SLOTS-1:0] tag_r;

  // RAM port and read stage
  logic load_select;
  logic ram_enable_r;
  logic ram_write_r;
  model_addr_t ram_addr_r;
  leaf_word_t write_data_r;
  logic error_r;
  memory_t error_memory_r;
  leaf_word_t read_data;

  // Gate stage
  model_addr_t addr1_r;
  logic error1_r;
  memory_t error_memory1_r;
  slot_tag_t tag1_r;
  logic contributes;
  logic parity_error;

  // Accumulate stage
  model_addr_t addr2_r;
  logic signed [LEAF_W-1:0] gated2_r;
  logic [NUM_CLASSES-1:0] class_hit2_r;
  logic error2_r;
  memory_t error_memory2_r;
  lane_sums_t addend;
  lane_sums_t total;
  lane_sums_t sum_r;
  logic parity_r;

  // Report and result
  logic slot_error_r;
  memory_t slot_error_memory_r;
  model_addr_t slot_error_address_r;
  lane_sums_t result_r;
  logic result_parity_r;

  // Readback
  logic readback_r;
  logic readback_data_valid_r;
  logic readback_word_valid_r;
  leaf_word_t readback_word_r;
  logic readback_parity_r;
  logic mismatch_r;
  logic [SIGNATURE_W-1:0] write_signature;
  logic [SIGNATURE_W-1:0] read_signature;
  logic [SIGNATURE_W-1:0] tag_write_signature;
  logic [SIGNATURE_W-1:0] tag_read_signature;

  // Write the slot tags
  always_ff @(posedge i_clk) begin
    if (i_tag_write) begin
      tag_r <= i_tag_data;
    end
  end

  // Register the RAM port, load commands first
  assign load_select = i_leaf_write || i_leaf_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_enable_r <= 1'b0;
      ram_write_r <= 1'b0;
      readback_r <= 1'b0;
      readback_data_valid_r <= 1'b0;
      readback_word_valid_r <= 1'b0;
    end else begin
      ram_enable_r <= load_select || i_read_next;
      ram_write_r <= i_leaf_write;
      readback_r <= i_leaf_read;
      readback_data_valid_r <= readback_r;
      readback_word_valid_r <= readback_data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_addr_r <= load_select ? i_leaf_addr : i_walk_addr;
    write_data_r <= i_leaf_data;
    error_r <= i_walk_error;
    error_memory_r <= i_walk_error_memory;
  end

  oph_ram_sp #(
    .WORDS(LEAF_WORDS),
    .WIDTH(LEAF_WORD_W)
  ) u_ram (
    .i_clk       (i_clk),
    .i_enable    (ram_enable_r),
    .i_write     (ram_write_r),
    .i_address   (ram_addr_r),
    .i_write_data(write_data_r),
    .o_read_data (read_data)
  );

  // Look up the slot's tag beside the RAM read
  always_ff @(posedge i_clk) begin
    addr1_r <= ram_addr_r;
    error1_r <= error_r;
    error_memory1_r <= error_memory_r;
    tag1_r <= tag_r[ram_addr_r[LEAF_ADDR_W-1-:SLOT_W]];
  end

  // Gate the leaf by enable and region, and check its parity
  assign contributes  = tag1_r.enable && (tag1_r.model == i_region);
  assign parity_error = ^read_data;

  always_ff @(posedge i_clk) begin
    addr2_r <= addr1_r;
    gated2_r <= contributes ? read_data.value : '0;
    class_hit2_r <= NUM_CLASSES'(1) << tag1_r.class_index;
    error2_r <= error1_r || parity_error;
    error_memory2_r <= error1_r ? error_memory1_r : memory_t'(MEMORY_LEAF);
  end

  // Add the leaf to its class, and start all classes over on the first slot
  // Every class has an adder of its own, so that no class select sits in the carry path
  // between the accumulators and back. A class that the slot misses adds zero.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class
    assign addend[c] = class_hit2_r[c] ? LANE_SUM_W'(gated2_r) : '0;
    assign total[c]  = sum_r[c] + addend[c];
  end

  always_ff @(posedge i_clk) begin
    if (i_accumulate) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sum_r[c] <= i_first ? addend[c] : total[c];
      end
      parity_r <= error2_r || (parity_r && !i_first);
    end
  end

  // Report the slot's first error with the address inside its memory. The leaf address holds
  // every path bit, so the node read at level k sits at the leaf address shifted right by 7 - k.
  always_ff @(posedge i_clk) begin
    slot_error_r <= error2_r;
    slot_error_memory_r <= error_memory2_r;
    slot_error_address_r <= addr2_r >> (LEVEL_W'(DEPTH) - error_memory2_r);
  end

  assign o_slot_error = slot_error_r;
  assign o_slot_error_memory = slot_error_memory_r;
  assign o_slot_error_address = slot_error_address_r;

  // Hold the event's sums after its last slot
  always_ff @(posedge i_clk) begin
    if (i_result_load) begin
      result_r <= sum_r;
      result_parity_r <= parity_r;
    end
  end

  assign o_sums = result_r;
  assign o_parity_error = result_parity_r;

  // Capture the word read back
  always_ff @(posedge i_clk) begin
    readback_word_r <= read_data;
  end

  // Signatures of the leaves and the tags
  oph_signature #(
    .WIDTH(LEAF_WORD_W)
  ) u_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_write),
    .i_update   (ram_write_r),
    .i_data     (write_data_r),
    .o_signature(write_signature)
  );

  oph_signature #(
    .WIDTH(LEAF_WORD_W)
  ) u_read_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_read),
    .i_update   (readback_word_valid_r),
    .i_data     (readback_word_r),
    .o_signature(read_signature)
  );

  oph_signature #(
    .WIDTH(TAG_TABLE_W)
  ) u_tag_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_write),
    .i_update   (i_tag_write),
    .i_data     (i_tag_data),
    .o_signature(tag_write_signature)
  );

  oph_signature #(
    .WIDTH(TAG_TABLE_W)
  ) u_tag_read_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_read),
    .i_update   (i_tag_read),
    .i_data     (tag_r),
    .o_signature(tag_read_signature)
  );

  // Collect readback results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_read) begin
      readback_parity_r <= 1'b0;
    end else if (readback_word_valid_r && (^readback_word_r)) begin
      readback_parity_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    mismatch_r <= (write_signature != read_signature)
        || (tag_write_signature != tag_read_signature);
  end

  assign o_readback_mismatch   = mismatch_r;
  assign o_readback_parity_err = readback_parity_r;

  // Checks
`ifndef SYNTHESIS
  a_walk_or_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_read_next |-> !load_select)
  else $error("oph_leaf: load command during a walk read");

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_leaf_write && i_leaf_read))
  else $error("oph_leaf: leaf write and read in one cycle");

  a_first_accumulates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_first |-> i_accumulate)
  else $error("oph_leaf: first slot flag without an accumulate");

  a_result_after_accumulate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_result_load |-> $past(
    i_accumulate
  ))
  else $error("oph_leaf: result load without a last slot before it");
`endif

endmodule
