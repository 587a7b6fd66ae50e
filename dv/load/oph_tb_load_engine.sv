// Engine load bus model

module oph_tb_load_engine
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL,
  parameter int ENGINE_ID = 0,
  parameter int MAX_RELEASE_LAG = 16
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  logic                                           i_load_clear,
  input  logic                                           i_load_we,
  input  load_section_e                                  i_load_section,
  input  logic          [                   LEVEL_W-1:0] i_load_level,
  input  model_addr_t                                    i_load_addr,
  input  logic          [load_data_width(NUM_LANES)-1:0] i_load_data,
  input  bank_t                                          i_load_bank,
  input  logic                                           i_readback_start,
  input  int                                             i_readback_delay,
  input  logic                                           i_mismatch,
  input  logic                                           i_ecc,
  input  logic          [                 NUM_BANKS-1:0] i_load_claim,
  input  int                                             i_release_delay,
  input  int                                             i_release_lag,
  output logic                                           o_readback_done,
  output logic                                           o_readback_mismatch,
  output logic                                           o_readback_ecc_err,
  output logic          [                 NUM_BANKS-1:0] o_scrub_released,
  output logic          [                 NUM_BANKS-1:0] o_granted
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

  // Scrubber release model
  // The claim reaches the model i_release_lag cycles late, as through a
  // pipeline, and the release follows i_release_delay cycles after that.
  logic [MAX_RELEASE_LAG-1:0] claim_line    [NUM_BANKS];
  logic [  NUM_BANKS-1:0] claim_seen;
  int                     hold_count      [NUM_BANKS];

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

  // Check that only the data bits of each lane field are set
  function automatic void check_fields(input load_section_e section,
                                       input logic [DATA_W-1:0] data);
    int data_w;
    data_w = (section == SECTION_NODE) ? NODE_DATA_W : LEAF_W;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ((data[lane*IMAGE_NODE_W+:IMAGE_NODE_W] >> data_w) != '0) begin
        $error("engine %0d: lane %0d field 0x%06h has bits above the %0d data bits", ENGINE_ID,
               lane, data[lane*IMAGE_NODE_W+:IMAGE_NODE_W], data_w);
      end
    end
    if ((data >> (NUM_LANES * IMAGE_NODE_W)) != '0) begin
      $error("engine %0d: load data set above the lane fields", ENGINE_ID);
    end
  endfunction

  // Release each claimed bank after the lag and the delay
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        claim_line[bank] <= '0;
        hold_count[bank] <= 0;
      end
      o_scrub_released <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        claim_line[bank] <= {claim_line[bank][MAX_RELEASE_LAG-2:0], i_load_claim[bank]};
        if (!claim_seen[bank]) begin
          hold_count[bank] <= 0;
          o_scrub_released[bank] <= 1'b0;
        end else if (hold_count[bank] < i_release_delay) begin
          hold_count[bank] <= hold_count[bank] + 1;
        end else begin
          o_scrub_released[bank] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_claim_seen
    assign claim_seen[bank] = (i_release_lag == 0) ? i_load_claim[bank] :
        claim_line[bank][i_release_lag-1];
  end

  // A release is granted when it rose after the claim in force did. One still
  // high from an earlier claim must fall and rise again.
  logic [NUM_BANKS-1:0] claim_r;
  logic [NUM_BANKS-1:0] stale_r;
  logic [NUM_BANKS-1:0] stale;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= '0;
      stale_r <= '0;
    end else begin
      claim_r <= i_load_claim;
      stale_r <= stale & o_scrub_released;
    end
  end

  assign stale = stale_r | (i_load_claim & ~claim_r & o_scrub_released);
  assign o_granted = i_load_claim & o_scrub_released & ~stale;

  always @(posedge i_clk) begin
    int address;
    int level;
    logic done;
    done = 1'b0;
    if (!i_rst_n) begin
      cleared = 0;
      readback_started = 0;
      countdown = 0;
      clears = 0;
      readbacks = 0;
      forget();
    end else begin
      // Nothing reaches a bank that the scrubber has not let go for this load
      if ((i_load_clear || i_load_we || i_readback_start) && !o_granted[i_load_bank]) begin
        $error("engine %0d: load bus on bank %0d before its release (claim %b, released %b)",
               ENGINE_ID, i_load_bank, i_load_claim, o_scrub_released);
      end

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
            check_fields(SECTION_NODE, i_load_data);
            if (level >= DEPTH || address >= (NUM_SLOTS << level)) begin
              $error("engine %0d: node level %0d address %0d", ENGINE_ID, level, address);
            end else begin
              node_data[node_index(level, address)] = i_load_data;
              node_count[node_index(level, address)]++;
            end
          end
          default: begin
            check_fields(SECTION_LEAF, i_load_data);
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
          done = 1'b1;
          cleared = 0;
        end
      end
    end

    // Drive the answer once per edge, flags only with it
    o_readback_done <= done;
    o_readback_mismatch <= done && i_mismatch;
    o_readback_ecc_err <= done && i_ecc;
  end

endmodule
