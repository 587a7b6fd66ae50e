// Engine load bus model

module oph_tb_load_engine
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL,
  parameter int ENGINE_ID = 0
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  logic                                           i_load_clear,
  input  logic                                           i_load_we,
  input  load_section_e                                  i_load_section,
  input  logic          [                   LEVEL_W-1:0] i_load_level,
  input  model_addr_t                                    i_load_addr,
  input  logic          [load_data_width(NUM_LANES)-1:0] i_load_data,
  input  logic                                           i_readback_start,
  input  int                                             i_readback_delay,
  input  logic                                           i_mismatch,
  input  logic                                           i_parity,
  output logic                                           o_readback_done,
  output logic                                           o_readback_mismatch,
  output logic                                           o_readback_parity_err
);

  localparam int DATA_W = load_data_width(NUM_LANES);

  logic [AXI_DATA_W-1:0] bias_data        [      BIAS_BEATS];
  int                    bias_count       [      BIAS_BEATS];
  logic [AXI_DATA_W-1:0] tag_data         [       NUM_LANES];
  int                    tag_count        [       NUM_LANES];
  logic [    DATA_W-1:0] node_data        [NODE_WORDS_TOTAL];
  int                    node_count       [NODE_WORDS_TOTAL];
  logic [    DATA_W-1:0] leaf_data        [      LEAF_WORDS];
  int                    leaf_count       [      LEAF_WORDS];
  int                    writes;
  int                    clears;
  int                    readbacks;
  bit                    cleared;
  bit                    readback_started;
  int                    countdown;

  // Index of a node vector in image order
  function automatic int node_index(input int level, input int address);
    return NUM_SLOTS * ((1 << level) - 1) + address;
  endfunction

  // Forget the writes of the previous load
  task automatic forget();
    for (int i = 0; i < BIAS_BEATS; i++) bias_count[i] = 0;
    for (int i = 0; i < NUM_LANES; i++) tag_count[i] = 0;
    for (int i = 0; i < NODE_WORDS_TOTAL; i++) node_count[i] = 0;
    for (int i = 0; i < LEAF_WORDS; i++) leaf_count[i] = 0;
    writes = 0;
  endtask

  always @(posedge i_clk) begin
    int address;
    int level;
    if (!i_rst_n) begin
      o_readback_done <= 1'b0;
      o_readback_mismatch <= 1'b0;
      o_readback_parity_err <= 1'b0;
      cleared = 0;
      readback_started = 0;
      countdown = 0;
      clears = 0;
      readbacks = 0;
      forget();
    end else begin
      o_readback_done <= 1'b0;
      o_readback_mismatch <= 1'b0;
      o_readback_parity_err <= 1'b0;

      // Start a load
      if (i_load_clear) begin
        if (i_load_we) $error("engine %0d: write in the load clear cycle", ENGINE_ID);
        forget();
        cleared = 1;
        readback_started = 0;
        clears++;
      end

      // Record a write
      if (i_load_we) begin
        if (!cleared) $error("engine %0d: write without a load clear", ENGINE_ID);
        if (readback_started) $error("engine %0d: write after the readback start", ENGINE_ID);
        writes++;
        address = int'(i_load_addr);
        level   = int'(i_load_level);
        case (i_load_section)
          SECTION_BIAS: begin
            if (address >= BIAS_BEATS) begin
              $error("engine %0d: bias address %0d", ENGINE_ID, address);
            end else begin
              bias_data[address] = i_load_data[AXI_DATA_W-1:0];
              bias_count[address]++;
            end
          end
          SECTION_TAG: begin
            if (address >= NUM_LANES) begin
              $error("engine %0d: tag address %0d", ENGINE_ID, address);
            end else begin
              tag_data[address] = i_load_data[AXI_DATA_W-1:0];
              tag_count[address]++;
            end
          end
          SECTION_NODE: begin
            if (level >= DEPTH || address >= (NUM_SLOTS << level)) begin
              $error("engine %0d: node level %0d address %0d", ENGINE_ID, level, address);
            end else begin
              node_data[node_index(level, address)] = i_load_data;
              node_count[node_index(level, address)]++;
            end
          end
          default: begin
            leaf_data[address] = i_load_data;
            leaf_count[address]++;
          end
        endcase
      end

      // Answer a readback after the chosen delay
      if (i_readback_start) begin
        if (readback_started) $error("engine %0d: second readback start", ENGINE_ID);
        if (!cleared) $error("engine %0d: readback start without a load", ENGINE_ID);
        readback_started = 1;
        readbacks++;
        countdown = i_readback_delay;
      end else if (countdown > 0) begin
        countdown--;
        if (countdown == 0) begin
          o_readback_done <= 1'b1;
          o_readback_mismatch <= i_mismatch;
          o_readback_parity_err <= i_parity;
          cleared = 0;
        end
      end
    end
  end

endmodule
