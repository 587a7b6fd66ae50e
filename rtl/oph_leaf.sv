// Leaf read and class accumulators

module oph_leaf
  import oph_pkg::*;
#(
  parameter lane_index_t LANE_INDEX = '0
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_read_next,
  input  bank_t                              i_read_bank,
  input  model_addr_t                        i_walk_addr,
  input  logic                               i_walk_ue,
  input  logic                               i_walk_ce,
  input  memory_t                            i_walk_memory,
  input  ecc_check_t                         i_walk_syndrome,
  input  region_t                            i_region,
  input  logic                               i_accumulate_next,
  input  logic                               i_first_next,
  input  logic                               i_result_next,
  output lane_sums_t                         o_sums,
  output logic                               o_uncorrectable,
  output logic                               o_corrected,
  output slot_report_t                       o_slot_report,
  input  bank_t                              i_load_bank,
  input  logic                               i_leaf_write,
  input  logic                               i_leaf_read,
  input  model_addr_t                        i_leaf_addr,
  input  logic signed        [   LEAF_W-1:0] i_leaf_data,
  input  logic                               i_tag_write,
  input  slot_tag_t          [NUM_SLOTS-1:0] i_tag_data,
  input  logic                               i_tag_read,
  input  logic                               i_clear_write,
  input  logic                               i_clear_read,
  output logic                               o_readback_mismatch,
  output logic                               o_readback_ecc_err,
  input  scrub_command_t     [NUM_BANKS-1:0] i_scrub,
  input  inject_command_t                    i_inject,
  input  lane_scrub_result_t [NUM_BANKS-1:0] i_scrub_node,
  input  logic               [NUM_BANKS-1:0] i_node_writeback_busy,
  output lane_scrub_result_t [NUM_BANKS-1:0] o_scrub_result,
  output logic               [NUM_BANKS-1:0] o_writeback_busy
);

  localparam int SIGNATURE_W = 32;
  localparam int TAG_TABLE_W = NUM_SLOTS * $bits(slot_tag_t);
  localparam int LOW_W = LANE_SUM_W / 2;
  localparam int HIGH_W = LANE_SUM_W - LOW_W;
  // Copies of the walk's bank select, each steering a slice of the word
  localparam int SELECT_COPIES = 3;
  localparam int SELECT_SLICE = (LEAF_WORD_W + SELECT_COPIES - 1) / SELECT_COPIES;
  // Copies of the load bank, each steering a slice of a word or of the tag table
  localparam int WORD_SLICE = 8;
  localparam int TAG_SLICE = 12;
  // Copies of the result strobe per class, each loading a slice of the sum
  localparam int RESULT_SLICE = LOW_W;
  localparam int FLAGS_W = 2;

  // Corrected leaf word waiting for a free cycle of its RAM
  typedef struct packed {
    model_addr_t address;
    leaf_word_t  word;
  } writeback_entry_t;

  // Slot tags, one table per bank
  slot_tag_t [NUM_SLOTS-1:0] tag_r[NUM_BANKS];
  logic [NUM_BANKS-1:0][TAG_TABLE_W-1:0] tag_bits;
  logic [TAG_TABLE_W-1:0] tag_read_data;

  // Load bank copies
  bank_t command_bank_r;
  bank_t [NUM_BANKS-1:0] data_bank_r;

  // RAM ports
  logic load_select;
  leaf_word_t load_word;
  leaf_word_t [NUM_BANKS-1:0] write_data_r;
  logic write_r;
  leaf_word_t written_word;
  leaf_word_t [NUM_BANKS-1:0] read_data;

  // Injection
  logic inject_match;
  logic [NUM_BANKS-1:0] inject_read_bank;
  logic [NUM_BANKS-1:0] inject_write_bank;
  logic [NUM_BANKS-1:0] load_write_bank;
  leaf_word_t inject_word_r;

  // Scrub reads and write-back queues
  logic [NUM_BANKS-1:0] inject2_r;
  leaf_word_t [NUM_BANKS-1:0] scrub_word2_r;
  writeback_entry_t [NUM_BANKS-1:0] writeback_head;

  // Port and read stages
  model_addr_t addr0_r;
  bank_t bank0_r;
  logic walk_ue0_r;
  logic walk_ce0_r;
  memory_t walk_memory0_r;
  ecc_check_t walk_syndrome0_r;
  model_addr_t addr1_r;
  bank_t tag_walk_bank_r;
  logic walk_ue1_r;
  logic walk_ce1_r;
  memory_t walk_memory1_r;
  ecc_check_t walk_syndrome1_r;

  // Gate stage
  leaf_word_t selected;
  logic signed [LEAF_W-1:0] value2_r;
  ecc_check_t syndrome2_r;
  slot_tag_t tag2_r;
  model_addr_t addr2_r;
  logic walk_ue2_r;
  logic walk_ce2_r;
  memory_t walk_memory2_r;
  ecc_check_t walk_syndrome2_r;
  logic contributes;
  logic signed [LEAF_W-1:0] value;
  ecc_status_e status;
  logic take_walk;

  // Accumulate stage
  model_addr_t addr3_r;
  logic signed [LEAF_W-1:0] gated3_r;
  logic [NUM_CLASSES-1:0] class_hit3_r;
  logic ue3_r;
  logic ce3_r;
  memory_t memory3_r;
  ecc_check_t syndrome3_r;
  lane_sums_t addend;
  logic [NUM_CLASSES-1:0] first3_r;
  logic [NUM_CLASSES-1:0][1:0] accumulate_r;
  logic flag_accumulate_r;
  logic [NUM_CLASSES-1:0][LOW_W-1:0] low_r;
  logic [NUM_CLASSES-1:0][HIGH_W-1:0] high_r;
  logic [NUM_CLASSES-1:0] carry_r;
  logic uncorrectable_r;
  logic corrected_r;

  // Report and result
  slot_report_t slot_report_r;
  lane_sums_t result_sum;
  lane_sums_t result_r;
  logic [FLAGS_W-1:0] flags;
  logic [FLAGS_W-1:0] result_flags_r;

  // Readback
  logic readback_r;
  logic readback_data_valid_r;
  logic readback_word_valid_r;
  leaf_word_t readback_word;
  leaf_word_t readback_word_r;
  ecc_check_t readback_syndrome;
  logic readback_ecc_r;
  logic mismatch_r;
  logic [SIGNATURE_W-1:0] write_signature;
  logic [SIGNATURE_W-1:0] read_signature;
  logic [SIGNATURE_W-1:0] tag_write_signature;
  logic [SIGNATURE_W-1:0] tag_read_signature;

  // Copy the load bank, which holds still while load commands are in flight
  always_ff @(posedge i_clk) begin
    command_bank_r <= i_load_bank;
    data_bank_r <= {NUM_BANKS{i_load_bank}};
  end

  // Write the slot tags of the loaded bank
  always_ff @(posedge i_clk) begin
    if (i_tag_write) begin
      tag_r[command_bank_r] <= i_tag_data;
    end
  end

  // Read the loaded bank's tags for their signature, one copy of the bank per slice
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_tag_bits
    assign tag_bits[b] = tag_r[b];
  end

  oph_slice_mux #(
    .WIDTH(TAG_TABLE_W),
    .SLICE(TAG_SLICE),
    .WAYS (NUM_BANKS)
  ) u_tag_select (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_select_load (1'b1),
    .i_select_early(i_load_bank),
    .i_data        (tag_bits),
    .o_data        (tag_read_data)
  );

  // Encode the load word at the write-data register
  assign load_select = i_leaf_write || i_leaf_read;
  assign load_word = leaf_encode(i_leaf_data);

  // Match an injection to the leaf memory of this lane
  assign inject_match = (i_inject.read || i_inject.write) && (i_inject.lane == LANE_INDEX)
      && (i_inject.memory == memory_t'(MEMORY_LEAF));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_command
    assign load_write_bank[b]   = i_leaf_write && (data_bank_r[b] == bank_t'(b));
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
      write_r <= i_leaf_write;
      readback_r <= i_leaf_read;
      readback_data_valid_r <= readback_r;
      readback_word_valid_r <= readback_data_valid_r;
    end
  end

  // Fill each bank's write word from the load, the injection or the queue head
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (load_write_bank[b]) begin
        write_data_r[b] <= load_word;
      end else if (inject_write_bank[b]) begin
        write_data_r[b] <= inject_word_r;
      end else begin
        write_data_r[b] <= writeback_head[b].word;
      end
    end
  end

  // Hold the flip mask from the injection read, then the flipped word
  // The register takes the mask with the read command and adds the stored word when it
  // arrives, so that the mask needs no register of its own.
  always_ff @(posedge i_clk) begin
    if (|inject_read_bank) begin
      inject_word_r <= i_inject.flip[LEAF_WORD_W-1:0];
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (inject2_r[b]) begin
          inject_word_r <= inject_word_r ^ scrub_word2_r[b];
        end
      end
    end
  end

  // One RAM per bank, each with its own port register, scrub read and write-back queue
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    logic walk_here;
    logic load_here;
    logic sweep_here;
    logic inject_here;
    logic command_here;
    logic writeback_grant;
    logic write_nxt;
    model_addr_t addr_nxt;
    logic ram_enable_r;
    logic ram_write_r;
    model_addr_t ram_addr_r;
    logic flush;
    logic sweep0_r;
    logic inject0_r;
    model_addr_t address0_r;
    logic sweep1_r;
    logic inject1_r;
    model_addr_t address1_r;
    logic sweep2_r;
    model_addr_t address2_r;
    ecc_check_t scrub_syndrome2_r;
    ecc_status_e scrub_status;
    logic signed [LEAF_W-1:0] corrected;
    writeback_entry_t entry_new;
    logic push;
    ecc_status_e scrub_status3_r;
    ecc_check_t scrub_syndrome3_r;
    logic queue_empty;
    logic queue_full;
    logic queued;

    // Find the commands for this RAM
    assign walk_here = i_read_next && (i_read_bank == bank_t'(b));
    assign load_here = load_select && (command_bank_r == bank_t'(b));
    assign sweep_here = i_scrub[b].leaf_read;
    assign inject_here = inject_match && (i_inject.bank == bank_t'(b));
    assign command_here = walk_here || load_here || sweep_here || inject_here;
    assign flush = i_scrub[b].flush;

    // Give the queue head a cycle that no command takes
    // The bank's write-data register also serves loads and injections, so a write-back waits
    // while either writes this bank.
    assign writeback_grant = queued && !command_here && !flush && !load_write_bank[b]
        && !inject_write_bank[b];

    // Pick the port command, walk first, then load, scrub, injection and write-back
    always_comb begin
      if (walk_here) begin
        write_nxt = 1'b0;
        addr_nxt  = i_walk_addr;
      end else if (load_here) begin
        write_nxt = load_write_bank[b];
        addr_nxt  = i_leaf_addr;
      end else if (sweep_here) begin
        write_nxt = 1'b0;
        addr_nxt  = i_scrub[b].leaf_address;
      end else if (inject_here) begin
        write_nxt = inject_write_bank[b];
        addr_nxt  = i_inject.address;
      end else begin
        write_nxt = writeback_grant;
        addr_nxt  = writeback_head[b].address;
      end
    end

    // Register the port
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_enable_r <= 1'b0;
        ram_write_r  <= 1'b0;
      end else begin
        ram_enable_r <= command_here || writeback_grant;
        ram_write_r  <= write_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      ram_addr_r <= addr_nxt;
    end

    oph_ram_sp #(
      .WORDS(LEAF_WORDS),
      .WIDTH(LEAF_WORD_W)
    ) u_ram (
      .i_clk       (i_clk),
      .i_enable    (ram_enable_r),
      .i_write     (ram_write_r),
      .i_address   (ram_addr_r),
      .i_write_data(write_data_r[b]),
      .o_read_data (read_data[b])
    );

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
        sweep0_r <= sweep_here;
        inject0_r <= inject_read_bank[b];
        sweep1_r <= sweep0_r;
        inject1_r <= inject0_r;
        sweep2_r <= sweep1_r;
        inject2_r[b] <= inject1_r;
      end
    end

    always_ff @(posedge i_clk) begin
      address0_r <= i_scrub[b].leaf_address;
      address1_r <= address0_r;
      address2_r <= address1_r;
      scrub_word2_r[b] <= read_data[b];
      scrub_syndrome2_r <= leaf_syndrome(read_data[b]);
    end

    // Classify the word and correct it for the write-back
    assign scrub_status = ecc_classify(scrub_syndrome2_r, LEAF_W);
    assign corrected = scrub_word2_r[b].value ^ leaf_flip(scrub_syndrome2_r);
    assign entry_new = '{address: address2_r, word: leaf_encode(corrected)};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        scrub_status3_r <= ECC_CLEAN;
      end else begin
        scrub_status3_r <= sweep2_r ? scrub_status : ECC_CLEAN;
      end
    end

    always_ff @(posedge i_clk) begin
      scrub_syndrome3_r <= sweep2_r ? scrub_syndrome2_r : '0;
    end

    // Add the leaf part to the lane's node part
    assign o_scrub_result[b] = i_scrub_node[b] | lane_scrub_result_t'{
            node_status: ECC_CLEAN,
            node_syndrome: '0,
            leaf_status: scrub_status3_r,
            leaf_syndrome: scrub_syndrome3_r
        };

    // Queue a corrected word unless the queue is full, and drop everything on a flush
    assign push = sweep2_r && (scrub_status == ECC_CORRECTED) && !queue_full;

    oph_fifo #(
      .DEPTH(WRITEBACK_DEPTH),
      .WIDTH($bits(writeback_entry_t))
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_push (push),
      .i_data (entry_new),
      .i_pop  (writeback_grant),
      .o_data (writeback_head[b]),
      .o_empty(queue_empty),
      .o_full (queue_full)
    );

    assign queued = !queue_empty;
    assign o_writeback_busy[b] = i_node_writeback_busy[b] || queued;
  end

  // Carry the walk and its report beside the RAM read
  always_ff @(posedge i_clk) begin
    addr0_r <= i_walk_addr;
    bank0_r <= i_read_bank;
    walk_ue0_r <= i_walk_ue;
    walk_ce0_r <= i_walk_ce;
    walk_memory0_r <= i_walk_memory;
    walk_syndrome0_r <= i_walk_syndrome;

    addr1_r <= addr0_r;
    tag_walk_bank_r <= bank0_r;
    walk_ue1_r <= walk_ue0_r;
    walk_ce1_r <= walk_ce0_r;
    walk_memory1_r <= walk_memory0_r;
    walk_syndrome1_r <= walk_syndrome0_r;
  end

  // Select the walk's bank with the syndrome beside it, and look up the slot's tag
  oph_slice_mux #(
    .WIDTH(LEAF_WORD_W),
    .SLICE(SELECT_SLICE),
    .WAYS (NUM_BANKS)
  ) u_bank_select (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_select_load (1'b1),
    .i_select_early(bank0_r),
    .i_data        (read_data),
    .o_data        (selected)
  );

  always_ff @(posedge i_clk) begin
    value2_r <= selected.value;
    syndrome2_r <= leaf_syndrome(selected);
    tag2_r <= tag_r[tag_walk_bank_r][addr1_r[LEAF_ADDR_W-1-:SLOT_W]];
    addr2_r <= addr1_r;
    walk_ue2_r <= walk_ue1_r;
    walk_ce2_r <= walk_ce1_r;
    walk_memory2_r <= walk_memory1_r;
    walk_syndrome2_r <= walk_syndrome1_r;
  end

  // Correct the leaf, gate it by enable and region, and keep the first UE, else the first CE
  assign contributes = tag2_r.enable && (tag2_r.model == i_region);
  assign value = value2_r ^ leaf_flip(syndrome2_r);
  assign status = ecc_classify(syndrome2_r, LEAF_W);
  assign take_walk = walk_ue2_r || (walk_ce2_r && (status != ECC_UNCORRECTABLE));

  always_ff @(posedge i_clk) begin
    addr3_r <= addr2_r;
    gated3_r <= contributes ? value : '0;
    class_hit3_r <= NUM_CLASSES'(1) << tag2_r.class_index;
    ue3_r <= walk_ue2_r || (status == ECC_UNCORRECTABLE);
    ce3_r <= walk_ce2_r || (status == ECC_CORRECTED);
    memory3_r <= take_walk ? walk_memory2_r : memory_t'(MEMORY_LEAF);
    syndrome3_r <= take_walk ? walk_syndrome2_r : syndrome2_r;
  end

  // Copy the first-slot strobe once per class, the accumulate strobe twice per class and once
  // for the error flags, and the result strobe twice per class, a cycle ahead, so that no
  // single register drives every accumulator or result bit of the lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first3_r <= '0;
      accumulate_r <= '0;
      flag_accumulate_r <= 1'b0;
    end else begin
      first3_r <= {NUM_CLASSES{i_first_next}};
      accumulate_r <= {(NUM_CLASSES * 2) {i_accumulate_next}};
      flag_accumulate_r <= i_accumulate_next;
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
    assign result_sum[c] = {high_r[c] + HIGH_W'(carry_r[c]), low_r[c]};

    always_ff @(posedge i_clk) begin
      if (accumulate_r[c][0]) begin
        if (first3_r[c]) begin
          low_r[c]   <= addend[c][LOW_W-1:0];
          carry_r[c] <= 1'b0;
        end else begin
          low_r[c]   <= low_total[LOW_W-1:0];
          carry_r[c] <= low_total[LOW_W];
        end
      end
      if (accumulate_r[c][1]) begin
        if (first3_r[c]) begin
          high_r[c] <= addend[c][LANE_SUM_W-1:LOW_W];
        end else begin
          high_r[c] <= high_total;
        end
      end
    end
  end

  // Collect the event's error flags over its slots
  always_ff @(posedge i_clk) begin
    if (flag_accumulate_r) begin
      uncorrectable_r <= ue3_r || (uncorrectable_r && !first3_r[0]);
      corrected_r <= ce3_r || (corrected_r && !first3_r[0]);
    end
  end

  // Report the slot's first UE, else its first CE, with the address inside its memory. The
  // leaf address holds every path bit, so the node read at level k sits at the leaf address
  // shifted right by 7 - k.
  always_ff @(posedge i_clk) begin
    slot_report_r.uncorrectable <= ue3_r;
    slot_report_r.corrected <= ce3_r;
    slot_report_r.memory <= memory3_r;
    slot_report_r.address <= addr3_r >> (LEVEL_W'(DEPTH) - memory3_r);
    slot_report_r.syndrome <= syndrome3_r;
  end

  assign o_slot_report = slot_report_r;

  // Hold the event's sums after its last slot, with the last carry added
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_result
    oph_slice_reg #(
      .WIDTH(LANE_SUM_W),
      .SLICE(RESULT_SLICE)
    ) u_result (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_early(i_result_next),
      .i_data      (result_sum[c]),
      .o_data      (result_r[c])
    );
  end

  assign flags = {uncorrectable_r, corrected_r};

  oph_slice_reg #(
    .WIDTH(FLAGS_W),
    .SLICE(FLAGS_W)
  ) u_result_flags (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_early(i_result_next),
    .i_data      (flags),
    .o_data      (result_flags_r)
  );

  assign o_sums = result_r;
  assign o_uncorrectable = result_flags_r[1];
  assign o_corrected = result_flags_r[0];

  // Capture the word read back from the loaded bank, and the word written to it
  oph_slice_mux #(
    .WIDTH(LEAF_WORD_W),
    .SLICE(WORD_SLICE),
    .WAYS (NUM_BANKS)
  ) u_readback_select (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_select_load (1'b1),
    .i_select_early(i_load_bank),
    .i_data        (read_data),
    .o_data        (readback_word)
  );

  oph_slice_mux #(
    .WIDTH(LEAF_WORD_W),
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

  always_ff @(posedge i_clk) begin
    readback_word_r <= readback_word;
  end

  // Signatures of the stored leaf words and the tags
  oph_signature #(
    .WIDTH(LEAF_WORD_W)
  ) u_write_signature (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear_write),
    .i_update   (write_r),
    .i_data     (written_word),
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
    .i_data     (tag_read_data),
    .o_signature(tag_read_signature)
  );

  // Collect readback results
  assign readback_syndrome = leaf_syndrome(readback_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_read) begin
      readback_ecc_r <= 1'b0;
    end else if (readback_word_valid_r && (readback_syndrome != '0)) begin
      readback_ecc_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    mismatch_r <= (write_signature != read_signature)
        || (tag_write_signature != tag_read_signature);
  end

  assign o_readback_mismatch = mismatch_r;
  assign o_readback_ecc_err  = readback_ecc_r;

  // Leaf code
  // The value goes to the code zero-extended, because a sign-extended value would reach the
  // data columns above bit 15, which a leaf word does not use.
  function automatic ecc_check_t leaf_syndrome(input leaf_word_t word);
    return ecc_syndrome({{(ECC_DATA_MAX_W - LEAF_W) {1'b0}}, word.value}, word.check);
  endfunction

  function automatic logic [LEAF_W-1:0] leaf_flip(input ecc_check_t syndrome);
    return LEAF_W'(ecc_flip_mask(syndrome, LEAF_W));
  endfunction

  // Checks
`ifndef SYNTHESIS
  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles.
  logic [2:0] after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[1:0], 1'b1} : '0;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_check
    logic scrub_here;
    logic walk_or_load;
    logic grant;
    logic ram_write;
    logic push;
    logic flush;
    logic full;
    logic queued;
    writeback_entry_t pushed;
    leaf_word_t read_word;
    logic signed [LEAF_W-1:0] corrected;
    logic grant_r;
    logic flush_r;
    writeback_entry_t head_r;

    assign scrub_here = gen_bank[b].sweep_here || gen_bank[b].inject_here;
    assign walk_or_load = gen_bank[b].walk_here || gen_bank[b].load_here;
    assign grant = gen_bank[b].writeback_grant;
    assign ram_write = gen_bank[b].ram_enable_r && gen_bank[b].ram_write_r;
    assign push = gen_bank[b].push;
    assign flush = gen_bank[b].flush;
    assign full = gen_bank[b].queue_full;
    assign queued = gen_bank[b].queued;
    assign pushed = gen_bank[b].entry_new;
    assign read_word = scrub_word2_r[b];
    assign corrected = gen_bank[b].corrected;

    // Keep the grant, the flush and the queue head for the next cycle's checks
    // In Verilator 5.052, $past and |=> of a signal declared in a generate loop take the value
    // of the loop's first pass, so these checks read registers instead.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        grant_r <= 1'b0;
        flush_r <= 1'b0;
      end else begin
        grant_r <= grant;
        flush_r <= flush;
      end
    end

    always_ff @(posedge i_clk) begin
      head_r <= writeback_head[b];
    end

    // Scrub and injection commands keep off the RAM that the walk and the loader use
    scrub_free_ram_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && scrub_here |-> !walk_or_load)
    else $error("oph_leaf: scrub on bank %0d beside the walk or a load", b);

    // A write-back writes the queue head's word to the queue head's address
    writeback_write_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                     i_rst_n && grant_r |-> ram_write)
    else $error("oph_leaf: write-back to bank %0d not written", b);

    writeback_address_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && grant_r |-> gen_bank[b].ram_addr_r == head_r.address)
    else $error("oph_leaf: write-back to bank %0d off its address", b);

    writeback_word_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && grant_r |-> write_data_r[b] == head_r.word)
    else $error("oph_leaf: write-back to bank %0d off its word", b);

    // The queue takes only the corrected word of a sweep read, at the address read
    push_after_read_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && after_reset_r[2] && push |-> $past(i_scrub[b].leaf_read, 3))
    else $error("oph_leaf: bank %0d queued a word that no sweep read gave", b);

    push_address_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && after_reset_r[2] && push |-> pushed.address == $past(i_scrub[b].leaf_address, 3))
    else $error("oph_leaf: bank %0d queued a word for an address it did not read", b);

    push_word_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && push |-> (pushed.word == leaf_encode(
        corrected
    )) && ($countones(
        pushed.word ^ read_word
    ) == 1))
    else $error("oph_leaf: bank %0d queued a word that is no single-bit repair", b);

    push_not_full_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                     i_rst_n && push |-> !full)
    else $error("oph_leaf: bank %0d write-back queue pushed while full", b);

    flush_empties_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                     i_rst_n && flush_r |-> !queued)
    else $error("oph_leaf: bank %0d write-back queue kept an entry over a flush", b);

    // The bank's read pipeline carries one read, so an injection read stands alone
    inject_alone_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && inject_read_bank[b] |-> !i_scrub[b].leaf_read)
    else $error("oph_leaf: injection read beside a sweep read of bank %0d", b);

    one_write_source_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        !(load_write_bank[b] && inject_write_bank[b]))
    else $error("oph_leaf: load and injection write bank %0d in one cycle", b);
  end

  walk_or_load_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_read_next && load_select |-> i_read_bank != i_load_bank)
  else $error("oph_leaf: load command on the bank that the walk reads");

  one_command_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   !(i_leaf_write && i_leaf_read))
  else $error("oph_leaf: leaf write and read in one cycle");

  first_accumulates_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && i_first_next |-> i_accumulate_next)
  else $error("oph_leaf: first slot flag without an accumulate");

  result_after_accumulate_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && after_reset_r[0] && i_result_next |-> $past(i_accumulate_next))
  else $error("oph_leaf: result load without a last slot before it");

  // The load bank is set a cycle before every leaf or tag write or read, so that its copies
  // are current
  load_bank_steady_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && after_reset_r[0] && (i_leaf_write || i_leaf_read || i_tag_write || i_tag_read)
      |-> i_load_bank == $past(i_load_bank))
  else $error("oph_leaf: load bank changed under a load command");
`endif

endmodule
