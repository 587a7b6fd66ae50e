// Leaf read and class accumulators

module oph_leaf
  import oph_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_read_next,
  input  bank_t                       i_read_bank,
  input  model_addr_t                 i_walk_addr,
  input  logic                        i_walk_error,
  input  memory_t                     i_walk_error_memory,
  input  region_t                     i_region,
  input  logic                        i_accumulate,
  input  logic                        i_first_next,
  input  logic                        i_result_load,
  output lane_sums_t                  o_sums,
  output logic                        o_parity_error,
  output logic                        o_slot_error,
  output memory_t                     o_slot_error_memory,
  output model_addr_t                 o_slot_error_address,
  input  bank_t                       i_load_bank,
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
  localparam int LOW_W = LANE_SUM_W / 2;
  localparam int HIGH_W = LANE_SUM_W - LOW_W;

  // Slot tags, one table per bank
  slot_tag_t [NUM_SLOTS-1:0] tag_r[NUM_BANKS];

  // RAM ports
  logic load_select;
  leaf_word_t write_data_r;
  logic write_r;
  leaf_word_t read_data[NUM_BANKS];

  // Port and read stages
  model_addr_t addr0_r;
  bank_t bank0_r;
  logic error0_r;
  memory_t error_memory0_r;
  model_addr_t addr1_r;
  bank_t bank1_r;
  logic error1_r;
  memory_t error_memory1_r;

  // Gate stage
  leaf_word_t leaf2_r;
  slot_tag_t tag2_r;
  model_addr_t addr2_r;
  logic error2_r;
  memory_t error_memory2_r;
  logic contributes;
  logic parity_error;

  // Accumulate stage
  model_addr_t addr3_r;
  logic signed [LEAF_W-1:0] gated3_r;
  logic [NUM_CLASSES-1:0] class_hit3_r;
  logic error3_r;
  memory_t error_memory3_r;
  lane_sums_t addend;
  logic [NUM_CLASSES-1:0] first3_r;
  logic [NUM_CLASSES-1:0][LOW_W-1:0] low_r;
  logic [NUM_CLASSES-1:0][HIGH_W-1:0] high_r;
  logic [NUM_CLASSES-1:0] carry_r;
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

  // Write the slot tags of the loaded bank
  always_ff @(posedge i_clk) begin
    if (i_tag_write) begin
      tag_r[i_load_bank] <= i_tag_data;
    end
  end

  // Register the load bus before the RAMs
  assign load_select = i_leaf_write || i_leaf_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      readback_r <= 1'b0;
      readback_data_valid_r <= 1'b0;
      readback_word_valid_r <= 1'b0;
    end else begin
      write_r <= i_leaf_write;
      readback_r <= i_leaf_read;
      readback_data_valid_r <= readback_r;
      readback_word_valid_r <= readback_data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    write_data_r <= i_leaf_data;
  end

  // One RAM per bank, each with its own port register
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    logic load_here;
    logic walk_here;
    logic ram_enable_r;
    logic ram_write_r;
    model_addr_t ram_addr_r;

    // Register the port, load commands first
    assign load_here = load_select && (i_load_bank == bank_t'(b));
    assign walk_here = i_read_next && (i_read_bank == bank_t'(b));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_enable_r <= 1'b0;
        ram_write_r  <= 1'b0;
      end else begin
        ram_enable_r <= load_here || walk_here;
        ram_write_r  <= load_here && i_leaf_write;
      end
    end

    always_ff @(posedge i_clk) begin
      ram_addr_r <= load_here ? i_leaf_addr : i_walk_addr;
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
      .o_read_data (read_data[b])
    );
  end

  // Carry the walk beside the RAM read
  always_ff @(posedge i_clk) begin
    addr0_r <= i_walk_addr;
    bank0_r <= i_read_bank;
    error0_r <= i_walk_error;
    error_memory0_r <= i_walk_error_memory;

    addr1_r <= addr0_r;
    bank1_r <= bank0_r;
    error1_r <= error0_r;
    error_memory1_r <= error_memory0_r;
  end

  // Register the walk's bank straight after the macro output, and look up the slot's tag
  always_ff @(posedge i_clk) begin
    leaf2_r <= read_data[bank1_r];
    tag2_r <= tag_r[bank1_r][addr1_r[LEAF_ADDR_W-1-:SLOT_W]];
    addr2_r <= addr1_r;
    error2_r <= error1_r;
    error_memory2_r <= error_memory1_r;
  end

  // Gate the leaf by enable and region, and check its parity
  assign contributes  = tag2_r.enable && (tag2_r.model == i_region);
  assign parity_error = ^leaf2_r;

  always_ff @(posedge i_clk) begin
    addr3_r <= addr2_r;
    gated3_r <= contributes ? leaf2_r.value : '0;
    class_hit3_r <= NUM_CLASSES'(1) << tag2_r.class_index;
    error3_r <= error2_r || parity_error;
    error_memory3_r <= error2_r ? error_memory2_r : memory_t'(MEMORY_LEAF);
  end

  // Copy the first-slot flag once per class, a cycle ahead, so that no single register drives
  // every accumulator bit of the lane group in front of the carry chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first3_r <= '0;
    end else begin
      first3_r <= {NUM_CLASSES{i_first_next}};
    end
  end

  // Add the leaf to its class, and start all classes over on the first slot
  // Every class has an adder of its own, so that no class select sits in the carry path
  // between the accumulators and back. A class that the slot misses adds zero. Each sum is
  // held as two halves with the carry between them registered, so that the loop holds a
  // 12-bit carry chain. The sum is {high, low} plus the carry at bit 12, and the result
  // stage adds the last carry.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class
    logic [LOW_W:0] low_total;
    logic [HIGH_W-1:0] high_total;

    assign addend[c]  = class_hit3_r[c] ? LANE_SUM_W'(gated3_r) : '0;
    assign low_total  = {1'b0, low_r[c]} + {1'b0, addend[c][LOW_W-1:0]};
    assign high_total = high_r[c] + addend[c][LANE_SUM_W-1:LOW_W] + HIGH_W'(carry_r[c]);

    always_ff @(posedge i_clk) begin
      if (i_accumulate) begin
        if (first3_r[c]) begin
          low_r[c]   <= addend[c][LOW_W-1:0];
          high_r[c]  <= addend[c][LANE_SUM_W-1:LOW_W];
          carry_r[c] <= 1'b0;
        end else begin
          low_r[c]   <= low_total[LOW_W-1:0];
          high_r[c]  <= high_total;
          carry_r[c] <= low_total[LOW_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accumulate) begin
      parity_r <= error3_r || (parity_r && !first3_r[0]);
    end
  end

  // Report the slot's first error with the address inside its memory. The leaf address holds
  // every path bit, so the node read at level k sits at the leaf address shifted right by 7 - k.
  always_ff @(posedge i_clk) begin
    slot_error_r <= error3_r;
    slot_error_memory_r <= error_memory3_r;
    slot_error_address_r <= addr3_r >> (LEVEL_W'(DEPTH) - error_memory3_r);
  end

  assign o_slot_error = slot_error_r;
  assign o_slot_error_memory = slot_error_memory_r;
  assign o_slot_error_address = slot_error_address_r;

  // Hold the event's sums after its last slot, with the last carry added
  always_ff @(posedge i_clk) begin
    if (i_result_load) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        result_r[c] <= {high_r[c] + HIGH_W'(carry_r[c]), low_r[c]};
      end
      result_parity_r <= parity_r;
    end
  end

  assign o_sums = result_r;
  assign o_parity_error = result_parity_r;

  // Capture the word read back from the loaded bank
  always_ff @(posedge i_clk) begin
    readback_word_r <= read_data[i_load_bank];
  end

  // Signatures of the leaves and the tags
  oph_signature #(
    .WIDTH(LEAF_WORD_W)
  ) u_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_write),
    .i_update   (write_r),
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
    .i_data     (tag_r[i_load_bank]),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_read_next && load_select |-> i_read_bank != i_load_bank)
  else $error("oph_leaf: load command on the bank that the walk reads");

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_leaf_write && i_leaf_read))
  else $error("oph_leaf: leaf write and read in one cycle");

  a_first_accumulates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_first_next |=> i_accumulate)
  else $error("oph_leaf: first slot flag without an accumulate");

  a_result_after_accumulate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_result_load |-> $past(
    i_accumulate
  ))
  else $error("oph_leaf: result load without a last slot before it");
`endif

endmodule
