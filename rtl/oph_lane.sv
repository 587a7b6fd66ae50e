// Tree walk lane

module oph_lane
  import oph_pkg::*;
#(
  parameter lane_index_t LANE_INDEX = '0
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic               [      DEPTH-1:0] i_read_next,
  input  bank_t              [      DEPTH-1:0] i_read_bank,
  input  slot_t                                i_issue_slot,
  output feature_index_t     [      DEPTH-1:0] o_index,
  input  feature_t           [      DEPTH-1:0] i_feature,
  output model_addr_t                          o_leaf_addr,
  output logic                                 o_walk_ue,
  output logic                                 o_walk_ce,
  output memory_t                              o_walk_memory,
  output ecc_check_t                           o_walk_syndrome,
  input  bank_t                                i_load_bank,
  input  logic                                 i_node_write,
  input  logic                                 i_node_read,
  input  logic               [    LEVEL_W-1:0] i_node_level,
  input  logic               [NODE_ADDR_W-1:0] i_node_addr,
  input  node_data_t                           i_node_data,
  input  logic                                 i_clear_write,
  input  logic                                 i_clear_read,
  output logic                                 o_readback_mismatch,
  output logic                                 o_readback_ecc_err,
  input  scrub_command_t     [  NUM_BANKS-1:0] i_scrub,
  input  inject_command_t                      i_inject,
  output lane_scrub_result_t [  NUM_BANKS-1:0] o_scrub_node,
  output logic               [  NUM_BANKS-1:0] o_writeback_busy
);

  localparam int SIGNATURE_W = 32;
  // Copies of the walk's bank select per level, each steering a slice of the word
  localparam int SELECT_COPIES = 4;
  localparam int SELECT_SLICE = (NODE_W + SELECT_COPIES - 1) / SELECT_COPIES;
  // Copies of the write bank select, each steering a slice of the word
  localparam int WORD_SLICE = 10;
  // Copies of the readback select over every level and bank
  // Each bit of a copy steers half of the RAMs in every bit of its slice, so the slice is
  // kept at four bits.
  localparam int READBACK_WAYS = DEPTH * NUM_BANKS;
  localparam int READBACK_SELECT_W = $clog2(READBACK_WAYS);
  localparam int READBACK_SLICE = 4;

  // Corrected node word waiting for a free cycle of its RAM
  typedef struct packed {
    logic [LEVEL_W-1:0] level;
    logic [NODE_ADDR_W-1:0] address;
    node_word_t word;
  } writeback_entry_t;

  // Load bank copies
  bank_t command_bank_r;
  bank_t [NUM_BANKS-1:0] data_bank_r;
  bank_t readback_bank_r;

  // Load write data and readback pipeline
  node_word_t load_word;
  logic load_command;
  node_word_t [NUM_BANKS-1:0] write_data_nxt;
  node_word_t [NUM_BANKS-1:0] write_data_r;
  logic write_r;
  node_word_t written_word;
  logic readback_r;
  logic [LEVEL_W-1:0] readback_level_r;
  logic [READBACK_SELECT_W-1:0] readback_select;
  logic readback_data_valid_r;
  node_word_t readback_word;
  logic readback_word_valid_r;
  node_word_t readback_word_r;
  ecc_check_t readback_syndrome;
  node_word_t [DEPTH-1:0][NUM_BANKS-1:0] read_data;
  logic readback_ecc_r;
  logic mismatch_r;
  logic [SIGNATURE_W-1:0] write_signature;
  logic [SIGNATURE_W-1:0] read_signature;

  // Injection
  logic inject_match;
  logic [NUM_BANKS-1:0] inject_read_bank;
  logic [NUM_BANKS-1:0] inject_write_bank;
  logic [NUM_BANKS-1:0] load_write_bank;
  node_word_t inject_word_r;

  // Scrub reads and write-back queues
  logic [NUM_BANKS-1:0] inject2_r;
  node_word_t [NUM_BANKS-1:0] scrub_word2_r;
  logic [NUM_BANKS-1:0] writeback_ready;
  writeback_entry_t [NUM_BANKS-1:0] writeback_head;
  logic [NUM_BANKS-1:0][DEPTH-1:0] writeback_grant;

  // Copy the load bank, which holds still while load commands are in flight
  always_ff @(posedge i_clk) begin
    command_bank_r <= i_load_bank;
    data_bank_r <= {NUM_BANKS{i_load_bank}};
    readback_bank_r <= i_load_bank;
  end

  // Encode the load word at the write-data register
  assign load_word = node_encode(i_node_data);
  assign load_command = i_node_write || i_node_read;

  // Match an injection to a node memory of this lane
  assign inject_match = (i_inject.read || i_inject.write) && (i_inject.lane == LANE_INDEX)
      && (i_inject.memory != memory_t'(MEMORY_LEAF));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_command
    assign load_write_bank[b]   = i_node_write && (data_bank_r[b] == bank_t'(b));
    assign inject_read_bank[b]  = inject_match && i_inject.read && (i_inject.bank == bank_t'(b));
    assign inject_write_bank[b] = inject_match && i_inject.write && (i_inject.bank == bank_t'(b));
  end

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
    readback_level_r <= i_node_level;
  end

  // Fill each bank's write word from the load, the injection or the queue head
  // A bank has one write word for all its levels, so a write-back waits while a load or an
  // injection writes any level of that bank. The flop levels register their own copy.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (load_write_bank[b]) begin
        write_data_nxt[b] = load_word;
      end else if (inject_write_bank[b]) begin
        write_data_nxt[b] = inject_word_r;
      end else begin
        write_data_nxt[b] = writeback_head[b].word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    write_data_r <= write_data_nxt;
  end

  // Hold the flip mask from the injection read, then the flipped word
  // The register takes the mask with the read command and adds the stored word when it
  // arrives, so that the mask needs no register of its own.
  always_ff @(posedge i_clk) begin
    if (|inject_read_bank) begin
      inject_word_r <= node_word_t'(i_inject.flip);
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (inject2_r[b]) begin
          inject_word_r <= inject_word_r ^ scrub_word2_r[b];
        end
      end
    end
  end

  // Levels
  for (genvar k = 0; k < DEPTH; k++) begin : gen_level
    localparam int ADDR_W = SLOT_W + k;
    localparam int WORDS = NUM_SLOTS << k;
    localparam memory_t MEMORY = memory_t'(k);

    // Address source and the report from the levels above
    logic load_select;
    logic [ADDR_W-1:0] walk_addr;
    logic above_ue;
    logic above_ce;
    ecc_check_t above_syndrome;

    // Port and read stages
    logic [ADDR_W-1:0] addr0_r;
    bank_t bank0_r;
    logic [ADDR_W-1:0] addr1_r;

    // Bank select and syndrome
    node_word_t selected;
    ecc_check_t syndrome;
    /* verilator lint_off UNUSEDSIGNAL */
    // Threshold and default-left are corrected a cycle later, from the registered syndrome.
    node_data_t select_flip;
    /* verilator lint_on UNUSEDSIGNAL */

    // Select stages
    logic [ADDR_W-1:0] addr2_r;
    feature_index_t feature2_r;
    logic signed [THRESHOLD_W-1:0] threshold2_r;
    logic default_left2_r;
    ecc_check_t syndrome2_r;
    /* verilator lint_off UNUSEDSIGNAL */
    // The feature index is corrected a cycle earlier.
    node_data_t flip;
    /* verilator lint_on UNUSEDSIGNAL */
    ecc_status_e status;
    logic take_above;
    logic [ADDR_W-1:0] addr3_r;
    logic signed [THRESHOLD_W-1:0] threshold3_r;
    logic default_left3_r;
    logic ue3_r;
    logic ce3_r;
    ecc_check_t syndrome3_r;

    // Compare stage
    logic [ADDR_W-1:0] addr4_r;
    logic signed [THRESHOLD_W-1:0] threshold4_r;
    logic default_left4_r;
    logic ue4_r;
    logic ce4_r;
    ecc_check_t syndrome4_r;
    feature_t feature;
    logic go_left;
    logic [ADDR_W:0] next_addr;

    // Take the slot from issue at level 0, and the path and report from the level above
    // otherwise. No report enters level 0, so it has no carry registers.
    if (k == 0) begin : gen_source
      assign walk_addr = i_issue_slot;
      assign above_ue = 1'b0;
      assign above_ce = 1'b0;
      assign above_syndrome = '0;
    end else begin : gen_source
      logic above_ue0_r;
      logic above_ce0_r;
      ecc_check_t above_syndrome0_r;
      logic above_ue1_r;
      logic above_ce1_r;
      ecc_check_t above_syndrome1_r;
      logic above_ue2_r;
      logic above_ce2_r;
      ecc_check_t above_syndrome2_r;

      assign walk_addr = gen_level[k-1].next_addr;

      // Carry the report beside the RAM read and bank select
      always_ff @(posedge i_clk) begin
        above_ue0_r <= gen_level[k-1].ue4_r;
        above_ce0_r <= gen_level[k-1].ce4_r;
        above_syndrome0_r <= gen_level[k-1].syndrome4_r;
        above_ue1_r <= above_ue0_r;
        above_ce1_r <= above_ce0_r;
        above_syndrome1_r <= above_syndrome0_r;
        above_ue2_r <= above_ue1_r;
        above_ce2_r <= above_ce1_r;
        above_syndrome2_r <= above_syndrome1_r;
      end

      assign above_ue = above_ue2_r;
      assign above_ce = above_ce2_r;
      assign above_syndrome = above_syndrome2_r;
    end

    // Reported memory, kept only as wide as the levels it can name
    // A report leaving level k names a level from 0 to k, so level 0 holds no memory register
    // and level 1 carries none from above.
    if (k > 0) begin : gen_memory
      localparam int REPORT_W = $clog2(k + 1);

      logic [REPORT_W-1:0] above_memory;
      logic [REPORT_W-1:0] memory3_r;
      logic [REPORT_W-1:0] memory4_r;

      if (k == 1) begin : gen_above
        assign above_memory = '0;
      end else begin : gen_above
        localparam int ABOVE_W = $clog2(k);

        logic [ABOVE_W-1:0] memory0_r;
        logic [ABOVE_W-1:0] memory1_r;
        logic [ABOVE_W-1:0] memory2_r;

        always_ff @(posedge i_clk) begin
          memory0_r <= gen_level[k-1].gen_memory.memory4_r;
          memory1_r <= memory0_r;
          memory2_r <= memory1_r;
        end

        assign above_memory = REPORT_W'(memory2_r);
      end

      always_ff @(posedge i_clk) begin
        memory3_r <= take_above ? above_memory : REPORT_W'(k);
        memory4_r <= memory3_r;
      end
    end

    assign load_select = load_command && (i_node_level == LEVEL_W'(k));

    // One RAM per bank, each with its own port register
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
      logic walk_here;
      logic load_here;
      logic sweep_here;
      logic inject_here;
      logic command_here;
      logic write_nxt;
      logic [ADDR_W-1:0] addr_nxt;
      logic ram_enable_r;
      logic ram_write_r;
      logic [ADDR_W-1:0] ram_addr_r;
      node_word_t ram_write_data;

      // Find the commands for this RAM
      assign walk_here = i_read_next[k] && (i_read_bank[k] == bank_t'(b));
      assign load_here = load_select && (command_bank_r == bank_t'(b));
      assign sweep_here = i_scrub[b].node_read && (i_scrub[b].node_level == LEVEL_W'(k));
      assign inject_here = inject_match && (i_inject.bank == bank_t'(b))
          && (i_inject.memory == MEMORY);
      assign command_here = walk_here || load_here || sweep_here || inject_here;

      // Give the queue head a cycle that no command takes
      assign writeback_grant[b][k] = writeback_ready[b]
          && (writeback_head[b].level == LEVEL_W'(k)) && !command_here;

      // Pick the port command, walk first, then load, scrub, injection and write-back
      always_comb begin
        if (walk_here) begin
          write_nxt = 1'b0;
          addr_nxt  = walk_addr;
        end else if (load_here) begin
          write_nxt = load_write_bank[b];
          addr_nxt  = ADDR_W'(i_node_addr);
        end else if (sweep_here) begin
          write_nxt = 1'b0;
          addr_nxt  = ADDR_W'(i_scrub[b].node_address);
        end else if (inject_here) begin
          write_nxt = inject_write_bank[b];
          addr_nxt  = ADDR_W'(i_inject.address);
        end else begin
          write_nxt = writeback_grant[b][k];
          addr_nxt  = ADDR_W'(writeback_head[b].address);
        end
      end

      // Register the port
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ram_enable_r <= 1'b0;
          ram_write_r  <= 1'b0;
        end else begin
          ram_enable_r <= command_here || writeback_grant[b][k];
          ram_write_r  <= write_nxt;
        end
      end

      always_ff @(posedge i_clk) begin
        ram_addr_r <= addr_nxt;
      end

      // Give a level in flops a write word of its own, because each bit of it fills every word
      if (WORDS * NODE_W <= MODEL_RAM_FLOP_LIMIT) begin : gen_write_data
        node_word_t level_data_r;

        always_ff @(posedge i_clk) begin
          level_data_r <= write_data_nxt[b];
        end

        assign ram_write_data = level_data_r;
      end else begin : gen_write_data
        assign ram_write_data = write_data_r[b];
      end

      oph_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(NODE_W)
      ) u_ram (
        .i_clk       (i_clk),
        .i_enable    (ram_enable_r),
        .i_write     (ram_write_r),
        .i_address   (ram_addr_r),
        .i_write_data(ram_write_data),
        .o_read_data (read_data[k][b])
      );
    end

    // Carry the walk beside the RAM read
    always_ff @(posedge i_clk) begin
      addr0_r <= walk_addr;
      bank0_r <= i_read_bank[k];

      addr1_r <= addr0_r;
    end

    // Select the walk's bank and form the syndrome beside it
    oph_slice_mux #(
      .WIDTH(NODE_W),
      .SLICE(SELECT_SLICE),
      .WAYS (NUM_BANKS)
    ) u_bank_select (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_select_load (1'b1),
      .i_select_early(bank0_r),
      .i_data        (read_data[k]),
      .o_data        (selected)
    );

    assign syndrome = ecc_syndrome(ecc_data_t'(selected.data), selected.check);
    assign select_flip = node_data_t'(ecc_flip_mask(syndrome, NODE_DATA_W));

    // Correct the feature index before it leaves for the select
    always_ff @(posedge i_clk) begin
      addr2_r <= addr1_r;
      feature2_r <= selected.data.feature ^ select_flip.feature;
      threshold2_r <= selected.data.threshold;
      default_left2_r <= selected.data.default_left;
      syndrome2_r <= syndrome;
    end

    assign o_index[k] = feature2_r;

    // Correct threshold and default-left, and keep the first UE, else the first CE
    assign flip = node_data_t'(ecc_flip_mask(syndrome2_r, NODE_DATA_W));
    assign status = ecc_classify(syndrome2_r, NODE_DATA_W);
    assign take_above = above_ue || (above_ce && (status != ECC_UNCORRECTABLE));

    always_ff @(posedge i_clk) begin
      addr3_r <= addr2_r;
      threshold3_r <= threshold2_r ^ flip.threshold;
      default_left3_r <= default_left2_r ^ flip.default_left;
      ue3_r <= above_ue || (status == ECC_UNCORRECTABLE);
      ce3_r <= above_ce || (status == ECC_CORRECTED);
      syndrome3_r <= take_above ? above_syndrome : syndrome2_r;

      addr4_r <= addr3_r;
      threshold4_r <= threshold3_r;
      default_left4_r <= default_left3_r;
      ue4_r <= ue3_r;
      ce4_r <= ce3_r;
      syndrome4_r <= syndrome3_r;
    end

    // Compare and append the path bit, 0 for left
    assign feature   = i_feature[k];
    assign go_left   = feature.invalid ? default_left4_r : (feature.value < threshold4_r);
    assign next_addr = {addr4_r, !go_left};
  end

  // Leaf address and the walk's report
  assign o_leaf_addr = gen_level[DEPTH-1].next_addr;
  assign o_walk_ue = gen_level[DEPTH-1].ue4_r;
  assign o_walk_ce = gen_level[DEPTH-1].ce4_r;
  assign o_walk_memory = memory_t'(gen_level[DEPTH-1].gen_memory.memory4_r);
  assign o_walk_syndrome = gen_level[DEPTH-1].syndrome4_r;

  // Scrub reads, one node read per bank at a time
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_scrub
    logic sweep_read;
    logic flush;
    logic sweep0_r;
    logic inject0_r;
    logic [LEVEL_W-1:0] level0_r;
    logic [NODE_ADDR_W-1:0] address0_r;
    logic sweep1_r;
    logic inject1_r;
    logic [LEVEL_W-1:0] level1_r;
    logic [NODE_ADDR_W-1:0] address1_r;
    node_word_t word;
    logic sweep2_r;
    logic [LEVEL_W-1:0] level2_r;
    logic [NODE_ADDR_W-1:0] address2_r;
    ecc_check_t syndrome2_r;
    ecc_status_e status;
    node_data_t flip;
    node_data_t corrected;
    writeback_entry_t entry_new;
    logic push;
    logic pop;
    ecc_status_e status3_r;
    ecc_check_t syndrome3_r;
    logic queue_empty;
    logic queue_full;
    logic queued;

    assign sweep_read = i_scrub[b].node_read;
    assign flush = i_scrub[b].flush;

    // Follow the sweep read or injection read through the RAM
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sweep0_r <= 1'b0;
        inject0_r <= 1'b0;
        sweep1_r <= 1'b0;
        inject1_r <= 1'b0;
        sweep2_r <= 1'b0;
        inject2_r[b] <= 1'b0;
      end else begin
        sweep0_r <= sweep_read;
        inject0_r <= inject_read_bank[b];
        sweep1_r <= sweep0_r;
        inject1_r <= inject0_r;
        sweep2_r <= sweep1_r;
        inject2_r[b] <= inject1_r;
      end
    end

    always_ff @(posedge i_clk) begin
      level0_r   <= sweep_read ? i_scrub[b].node_level : LEVEL_W'(i_inject.memory);
      address0_r <= i_scrub[b].node_address;
      level1_r   <= level0_r;
      address1_r <= address0_r;
      level2_r   <= level1_r;
      address2_r <= address1_r;
    end

    // Take the word from the read level and form its syndrome
    always_comb begin
      word = read_data[0][b];
      for (int k = 1; k < DEPTH; k++) begin
        if (level1_r == LEVEL_W'(k)) begin
          word = read_data[k][b];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      scrub_word2_r[b] <= word;
      syndrome2_r <= ecc_syndrome(ecc_data_t'(word.data), word.check);
    end

    // Classify the word and correct it for the write-back
    assign status = ecc_classify(syndrome2_r, NODE_DATA_W);
    assign flip = node_data_t'(ecc_flip_mask(syndrome2_r, NODE_DATA_W));
    assign corrected = scrub_word2_r[b].data ^ flip;
    assign entry_new = '{level: level2_r, address: address2_r, word: node_encode(corrected)};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        status3_r <= ECC_CLEAN;
      end else begin
        status3_r <= sweep2_r ? status : ECC_CLEAN;
      end
    end

    always_ff @(posedge i_clk) begin
      syndrome3_r <= sweep2_r ? syndrome2_r : '0;
    end

    assign o_scrub_node[b] = '{
            node_status: status3_r,
            node_syndrome: syndrome3_r,
            leaf_status: ECC_CLEAN,
            leaf_syndrome: '0
        };

    // Queue a corrected word unless the queue is full, and drop everything on a flush
    assign push = sweep2_r && (status == ECC_CORRECTED) && !queue_full;
    assign pop = |writeback_grant[b];

    oph_fifo #(
      .DEPTH(WRITEBACK_DEPTH),
      .WIDTH($bits(writeback_entry_t))
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_push (push),
      .i_data (entry_new),
      .i_pop  (pop),
      .o_data (writeback_head[b]),
      .o_empty(queue_empty),
      .o_full (queue_full)
    );

    assign queued = !queue_empty;
    assign writeback_ready[b] = queued && !flush && !load_write_bank[b] && !inject_write_bank[b];
    assign o_writeback_busy[b] = queued;
  end

  // Capture the word read back, from the RAM of the read's level and bank
  // The word is taken only under its valid bit, so the select holds between readbacks.
  assign readback_select = READBACK_SELECT_W'({readback_level_r, readback_bank_r});

  oph_slice_mux #(
    .WIDTH(NODE_W),
    .SLICE(READBACK_SLICE),
    .WAYS (READBACK_WAYS)
  ) u_readback_select (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_select_load (readback_r),
    .i_select_early(readback_select),
    .i_data        (read_data),
    .o_data        (readback_word)
  );

  always_ff @(posedge i_clk) begin
    readback_word_r <= readback_word;
  end

  // Take the written word from its bank, one copy of the bank per slice
  oph_slice_mux #(
    .WIDTH(NODE_W),
    .SLICE(WORD_SLICE),
    .WAYS (NUM_BANKS)
  ) u_write_select (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_select_load (1'b1),
    .i_select_early(i_load_bank),
    .i_data        (write_data_r),
    .o_data        (written_word)
  );

  // Signatures of the stored words written and read back
  oph_signature #(
    .WIDTH(NODE_W)
  ) u_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_write),
    .i_update   (write_r),
    .i_data     (written_word),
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
  assign readback_syndrome = ecc_syndrome(ecc_data_t'(readback_word_r.data), readback_word_r.check);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_read) begin
      readback_ecc_r <= 1'b0;
    end else if (readback_word_valid_r && (readback_syndrome != '0)) begin
      readback_ecc_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    mismatch_r <= write_signature != read_signature;
  end

  assign o_readback_mismatch = mismatch_r;
  assign o_readback_ecc_err  = readback_ecc_r;

  // Checks
`ifndef SYNTHESIS
  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles.
  logic [2:0] after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[1:0], 1'b1} : '0;
  end

  for (genvar k = 0; k < DEPTH; k++) begin : gen_level_check
    walk_or_load_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && i_read_next[k] && gen_level[k].load_select |-> i_read_bank[k] != i_load_bank)
    else $error("oph_lane: level %0d load command on the bank that the walk reads", k);

    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_check
      logic scrub_here;
      logic walk_or_load;
      logic ram_write;
      logic [NODE_ADDR_W-1:0] ram_address;
      node_word_t ram_write_data;

      assign scrub_here = gen_level[k].gen_bank[b].sweep_here
          || gen_level[k].gen_bank[b].inject_here;
      assign walk_or_load = gen_level[k].gen_bank[b].walk_here
          || gen_level[k].gen_bank[b].load_here;
      assign ram_write = gen_level[k].gen_bank[b].ram_enable_r
          && gen_level[k].gen_bank[b].ram_write_r;
      assign ram_address = NODE_ADDR_W'(gen_level[k].gen_bank[b].ram_addr_r);
      assign ram_write_data = gen_level[k].gen_bank[b].ram_write_data;

      // Scrub and injection commands keep off the RAMs that the walk and the loader use
      scrub_free_ram_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          i_rst_n && scrub_here |-> !walk_or_load)
      else $error("oph_lane: scrub on level %0d bank %0d beside the walk or a load", k, b);

      // A write-back writes the queue head's word to the queue head's address
      writeback_write_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          i_rst_n && writeback_grant[b][k] |=> ram_write)
      else $error("oph_lane: write-back to level %0d bank %0d not written", k, b);

      writeback_address_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          i_rst_n && writeback_grant[b][k] |=> ram_address == $past(
          writeback_head[b].address
      ))
      else $error("oph_lane: write-back to level %0d bank %0d off its address", k, b);

      writeback_word_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          i_rst_n && writeback_grant[b][k] |=> ram_write_data == $past(
          writeback_head[b].word
      ))
      else $error("oph_lane: write-back to level %0d bank %0d off its word", k, b);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_scrub_check
    logic push;
    logic flush;
    logic full;
    logic queued;
    writeback_entry_t pushed;
    node_word_t read_word;
    node_data_t corrected;
    logic flush_r;

    assign push = gen_scrub[b].push;
    assign flush = gen_scrub[b].flush;
    assign full = gen_scrub[b].queue_full;
    assign queued = gen_scrub[b].queued;
    assign pushed = gen_scrub[b].entry_new;
    assign read_word = scrub_word2_r[b];
    assign corrected = gen_scrub[b].corrected;

    // Keep the flush for the next cycle's check
    // In Verilator 5.052, $past and |=> of a signal declared in a generate loop take the value
    // of the loop's first pass, so the check reads a register instead.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flush_r <= 1'b0;
      end else begin
        flush_r <= flush;
      end
    end

    // The queue takes only the corrected word of a sweep read, at the address read
    push_after_read_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && after_reset_r[2] && push |-> $past(i_scrub[b].node_read, 3))
    else $error("oph_lane: bank %0d queued a word that no sweep read gave", b);

    push_level_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && after_reset_r[2] && push |-> pushed.level == $past(i_scrub[b].node_level, 3))
    else $error("oph_lane: bank %0d queued a word for a level it did not read", b);

    push_address_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && after_reset_r[2] && push |-> pushed.address == $past(i_scrub[b].node_address, 3))
    else $error("oph_lane: bank %0d queued a word for an address it did not read", b);

    push_word_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && push |-> (pushed.word == node_encode(
        corrected
    )) && ($countones(
        pushed.word ^ read_word
    ) == 1))
    else $error("oph_lane: bank %0d queued a word that is no single-bit repair", b);

    push_not_full_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                     i_rst_n && push |-> !full)
    else $error("oph_lane: bank %0d write-back queue pushed while full", b);

    flush_empties_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                     i_rst_n && flush_r |-> !queued)
    else $error("oph_lane: bank %0d write-back queue kept an entry over a flush", b);

    one_grant_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                     $onehot0(writeback_grant[b]))
    else $error("oph_lane: bank %0d granted two write-backs in one cycle", b);

    // The bank's read pipeline carries one read, so an injection read stands alone
    inject_alone_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && inject_read_bank[b] |-> !i_scrub[b].node_read)
    else $error("oph_lane: injection read beside a sweep read of bank %0d", b);

    one_write_source_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        !(load_write_bank[b] && inject_write_bank[b]))
    else $error("oph_lane: load and injection write bank %0d in one cycle", b);

    sweep_level_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && i_scrub[b].node_read |-> i_scrub[b].node_level < LEVEL_W'(DEPTH))
    else $error("oph_lane: sweep read of node level %0d", i_scrub[b].node_level);
  end

  inject_command_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   !(i_inject.read && i_inject.write))
  else $error("oph_lane: injection read and write in one cycle");

  one_command_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   !(i_node_write && i_node_read))
  else $error("oph_lane: node write and read in one cycle");

  readback_level_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_node_read |-> i_node_level < LEVEL_W'(DEPTH))
  else $error("oph_lane: node read of level %0d", i_node_level);

  // The load bank is set a cycle before every node write or read, so that its copies are current
  load_bank_steady_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && after_reset_r[0] && (i_node_write || i_node_read)
      |-> i_load_bank == $past(i_load_bank))
  else $error("oph_lane: load bank changed under a load command");
`endif

endmodule
