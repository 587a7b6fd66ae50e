// Tree walk lane

module oph_lane
  import oph_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic           [      DEPTH-1:0] i_read_next,
  input  bank_t          [      DEPTH-1:0] i_read_bank,
  input  slot_t                            i_issue_slot,
  output feature_index_t [      DEPTH-1:0] o_index,
  input  feature_t       [      DEPTH-1:0] i_feature,
  output model_addr_t                      o_leaf_addr,
  output logic                             o_error,
  output memory_t                          o_error_memory,
  input  bank_t                            i_load_bank,
  input  logic                             i_node_write,
  input  logic                             i_node_read,
  input  logic           [    LEVEL_W-1:0] i_node_level,
  input  logic           [NODE_ADDR_W-1:0] i_node_addr,
  input  node_word_t                       i_node_data,
  input  logic                             i_clear_write,
  input  logic                             i_clear_read,
  output logic                             o_readback_mismatch,
  output logic                             o_readback_parity_err
);

  localparam int SIGNATURE_W = 32;

  // Load write data and readback pipeline
  node_word_t write_data_r;
  logic write_r;
  logic readback_r;
  logic [LEVEL_W-1:0] readback_level_r;
  logic readback_data_valid_r;
  logic [LEVEL_W-1:0] readback_data_level_r;
  logic readback_word_valid_r;
  node_word_t readback_word_r;
  node_word_t read_data[DEPTH][NUM_BANKS];
  logic readback_parity_r;
  logic mismatch_r;
  logic [SIGNATURE_W-1:0] write_signature;
  logic [SIGNATURE_W-1:0] read_signature;

  // Register the load bus before the RAMs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      readback_r <= 1'b0;
      readback_data_valid_r <= 1'b0;
      readback_word_valid_r <= 1'b0;
    end else begin
      write_r <= i_node_write;
      readback_r <= i_node_read;
      readback_data_valid_r <= readback_r;
      readback_word_valid_r <= readback_data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    write_data_r <= i_node_data;
    readback_level_r <= i_node_level;
    readback_data_level_r <= readback_level_r;
  end

  // Levels
  for (genvar k = 0; k < DEPTH; k++) begin : gen_level
    localparam int ADDR_W = SLOT_W + k;
    localparam int WORDS = NUM_SLOTS << k;
    localparam memory_t MEMORY = memory_t'(k);

    // Address source
    logic load_select;
    logic [ADDR_W-1:0] walk_addr;
    logic walk_error;
    memory_t walk_error_memory;

    // Port stage
    logic [ADDR_W-1:0] addr0_r;
    bank_t bank0_r;
    logic error0_r;
    memory_t error_memory0_r;

    // Read stage and bank select
    logic [ADDR_W-1:0] addr1_r;
    bank_t bank1_r;
    logic error1_r;
    memory_t error_memory1_r;
    node_word_t selected;

    // Select stages
    node_word_t node2_r;
    logic [ADDR_W-1:0] addr2_r;
    logic error2_r;
    memory_t error_memory2_r;
    logic parity_error;
    logic [ADDR_W-1:0] addr3_r;
    logic signed [THRESHOLD_W-1:0] threshold3_r;
    logic default_left3_r;
    logic error3_r;
    memory_t error_memory3_r;

    // Compare stage
    logic [ADDR_W-1:0] addr4_r;
    logic signed [THRESHOLD_W-1:0] threshold4_r;
    logic default_left4_r;
    logic error4_r;
    memory_t error_memory4_r;
    feature_t feature;
    logic go_left;
    logic [ADDR_W:0] next_addr;

    // Take the slot from issue at level 0 and the path from the level above otherwise
    if (k == 0) begin : gen_source
      assign walk_addr = i_issue_slot;
      assign walk_error = 1'b0;
      assign walk_error_memory = '0;
    end else begin : gen_source
      assign walk_addr = gen_level[k-1].next_addr;
      assign walk_error = gen_level[k-1].error4_r;
      assign walk_error_memory = gen_level[k-1].error_memory4_r;
    end

    assign load_select = (i_node_write || i_node_read) && (i_node_level == LEVEL_W'(k));

    // One RAM per bank, each with its own port register
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
      logic load_here;
      logic walk_here;
      logic ram_enable_r;
      logic ram_write_r;
      logic [ADDR_W-1:0] ram_addr_r;

      // Register the port, load commands first
      assign load_here = load_select && (i_load_bank == bank_t'(b));
      assign walk_here = i_read_next[k] && (i_read_bank[k] == bank_t'(b));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ram_enable_r <= 1'b0;
          ram_write_r  <= 1'b0;
        end else begin
          ram_enable_r <= load_here || walk_here;
          ram_write_r  <= load_here && i_node_write;
        end
      end

      always_ff @(posedge i_clk) begin
        ram_addr_r <= load_here ? ADDR_W'(i_node_addr) : walk_addr;
      end

      oph_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(NODE_W)
      ) u_ram (
        .i_clk       (i_clk),
        .i_enable    (ram_enable_r),
        .i_write     (ram_write_r),
        .i_address   (ram_addr_r),
        .i_write_data(write_data_r),
        .o_read_data (read_data[k][b])
      );
    end

    // Carry the walk beside the RAM read
    always_ff @(posedge i_clk) begin
      addr0_r <= walk_addr;
      bank0_r <= i_read_bank[k];
      error0_r <= walk_error;
      error_memory0_r <= walk_error_memory;

      addr1_r <= addr0_r;
      bank1_r <= bank0_r;
      error1_r <= error0_r;
      error_memory1_r <= error_memory0_r;
    end

    // Register the walk's bank straight after the macro output
    assign selected = read_data[k][bank1_r];

    always_ff @(posedge i_clk) begin
      node2_r <= selected;
      addr2_r <= addr1_r;
      error2_r <= error1_r;
      error_memory2_r <= error_memory1_r;
    end

    // Hand the feature index to the select
    assign o_index[k]   = node2_r.feature;
    assign parity_error = ^node2_r;

    // Carry the node and the first parity error beside the select
    always_ff @(posedge i_clk) begin
      addr3_r <= addr2_r;
      threshold3_r <= node2_r.threshold;
      default_left3_r <= node2_r.default_left;
      error3_r <= error2_r || parity_error;
      error_memory3_r <= error2_r ? error_memory2_r : MEMORY;

      addr4_r <= addr3_r;
      threshold4_r <= threshold3_r;
      default_left4_r <= default_left3_r;
      error4_r <= error3_r;
      error_memory4_r <= error_memory3_r;
    end

    // Compare and append the path bit, 0 for left
    assign feature   = i_feature[k];
    assign go_left   = feature.invalid ? default_left4_r : (feature.value < threshold4_r);
    assign next_addr = {addr4_r, !go_left};
  end

  // Leaf address
  assign o_leaf_addr = gen_level[DEPTH-1].next_addr;
  assign o_error = gen_level[DEPTH-1].error4_r;
  assign o_error_memory = gen_level[DEPTH-1].error_memory4_r;

  // Capture the word read back from the loaded bank
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (readback_data_level_r == LEVEL_W'(k)) begin
        readback_word_r <= read_data[k][i_load_bank];
      end
    end
  end

  // Signatures of the words written and read back
  oph_signature #(
    .WIDTH(NODE_W)
  ) u_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_write),
    .i_update   (write_r),
    .i_data     (write_data_r),
    .o_signature(write_signature)
  );

  oph_signature #(
    .WIDTH(NODE_W)
  ) u_read_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_read),
    .i_update   (readback_word_valid_r),
    .i_data     (readback_word_r),
    .o_signature(read_signature)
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
    mismatch_r <= write_signature != read_signature;
  end

  assign o_readback_mismatch   = mismatch_r;
  assign o_readback_parity_err = readback_parity_r;

  // Checks
`ifndef SYNTHESIS
  for (genvar k = 0; k < DEPTH; k++) begin : gen_level_check
    a_walk_or_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_read_next[k] && gen_level[k].load_select |-> i_read_bank[k] != i_load_bank)
    else $error("oph_lane: level %0d load command on the bank that the walk reads", k);
  end

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_node_write && i_node_read))
  else $error("oph_lane: node write and read in one cycle");

  a_readback_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_node_read |-> i_node_level < LEVEL_W'(DEPTH))
  else $error("oph_lane: node read of level %0d", i_node_level);
`endif

endmodule
