// Proof wrappers under random stimulus

module oph_tb_formal
  import oph_pkg::*;
#(
  // The test runner sets it for every bench, and the wrappers do not use it
  parameter int NUM_LANES = NUM_LANES_REDUCED
);

  localparam int CYCLES = 60000;

  // A load at 2 lanes takes about 5,000 cycles, so the bank run is longer
  localparam int BANKS_CYCLES = 240000;
  localparam int FIFO_WIDTH = 4;
  localparam int IMAGE_BEATS = image_beats(NUM_LANES_REDUCED);

  // Faults that a model image can carry
  typedef enum int {
    FAULT_NONE,
    FAULT_HEADER,
    FAULT_CRC,
    FAULT_READ,
    FAULT_READBACK
  } image_fault_e;

  logic clk;
  logic rst_n;
  string test_name;
  int seed;
  int cycle;
  int run_cycles;
  int errors;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Units held in reset unless under test
  logic run_fifo;
  logic run_merge;
  logic run_ingest;
  logic run_decide;
  logic run_rec;
  logic run_csr;
  logic run_load;
  logic run_inflight;
  logic run_banks;
  logic run_writeback;
  logic run_hist;

  // Random helpers
  function automatic logic chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // FIFO, at the two proof depths
  logic fifo3_flush;
  logic fifo3_push;
  logic fifo3_pop;
  logic fifo3_watch;
  logic [FIFO_WIDTH-1:0] fifo3_data;
  logic fifo3_empty;
  logic fifo3_full;
  logic fifo4_flush;
  logic fifo4_push;
  logic fifo4_pop;
  logic fifo4_watch;
  logic [FIFO_WIDTH-1:0] fifo4_data;
  logic fifo4_empty;
  logic fifo4_full;

  oph_formal_fifo #(
    .DEPTH(3),
    .WIDTH(FIFO_WIDTH)
  ) u_fifo3 (
    .i_clk  (clk),
    .i_rst_n(rst_n && run_fifo),
    .i_flush(fifo3_flush),
    .i_push (fifo3_push),
    .i_data (fifo3_data),
    .i_pop  (fifo3_pop),
    .i_watch(fifo3_watch),
    .o_empty(fifo3_empty),
    .o_full (fifo3_full)
  );

  oph_formal_fifo #(
    .DEPTH(4),
    .WIDTH(FIFO_WIDTH)
  ) u_fifo4 (
    .i_clk  (clk),
    .i_rst_n(rst_n && run_fifo),
    .i_flush(fifo4_flush),
    .i_push (fifo4_push),
    .i_data (fifo4_data),
    .i_pop  (fifo4_pop),
    .i_watch(fifo4_watch),
    .o_empty(fifo4_empty),
    .o_full (fifo4_full)
  );

  // Merge
  logic merge_meta_valid;
  event_meta_t merge_meta;
  logic [NUM_ENGINES-1:0] merge_result_valid;
  engine_result_t merge_result[NUM_ENGINES];
  logic merge_due;
  logic merge_engine;
  seq_t merge_result_seq;
  logic merge_push_allowed;
  seq_t merge_push_seq;
  region_t merge_regions[$];
  bank_t merge_banks[$];

  oph_formal_merge u_merge (
    .i_clk          (clk),
    .i_rst_n        (rst_n && run_merge),
    .i_meta_valid   (merge_meta_valid),
    .i_meta         (merge_meta),
    .i_result_valid (merge_result_valid),
    .i_result       (merge_result),
    .o_result_due   (merge_due),
    .o_result_engine(merge_engine),
    .o_result_seq   (merge_result_seq),
    .o_push_allowed (merge_push_allowed),
    .o_push_seq     (merge_push_seq)
  );

  // Ingest
  logic ingest_tvalid;
  logic [AXIS_DATA_W-1:0] ingest_tdata;
  logic [FEAT_USER_W-1:0] ingest_tuser;
  logic ingest_tlast;
  logic [NUM_BANKS-1:0] ingest_bank_valid;
  engine_banks_t ingest_copy_valid;
  engine_banks_t ingest_engine_bank_ue;
  logic ingest_fence_write;
  engine_mask_t ingest_fence_value;
  logic ingest_fence_auto;
  engine_mask_t ingest_walk_ue_valid;
  logic [NUM_ENGINES-1:0] ingest_walk_ue_bank;
  engine_banks_t ingest_scrub_ue;
  engine_mask_t ingest_fenced;
  int ingest_fence_wait;
  int ingest_stream_percent;
  logic ingest_hold;
  logic ingest_load_request;
  logic ingest_load_busy;
  logic ingest_swap_seq_write;
  seq_t ingest_swap_seq_data;
  logic ingest_swap_arm;
  logic ingest_swap_cancel;
  logic ingest_ch2_enable;
  logic [BEAT_W-1:0] ingest_ch2_beat;
  logic ingest_pair_matched;
  logic ingest_tready;
  seq_t ingest_next_seq;
  int ingest_beats_left;
  int ingest_request_wait;
  int ingest_request_kind;

  oph_formal_ingest u_ingest (
    .i_clk           (clk),
    .i_rst_n         (rst_n && run_ingest),
    .i_feat_tvalid   (ingest_tvalid),
    .i_feat_tdata    (ingest_tdata),
    .i_feat_tuser    (ingest_tuser),
    .i_feat_tlast    (ingest_tlast),
    .i_bank_valid    (ingest_bank_valid),
    .i_copy_valid    (ingest_copy_valid),
    .i_engine_bank_ue(ingest_engine_bank_ue),
    .i_fence_write   (ingest_fence_write),
    .i_fence_value   (ingest_fence_value),
    .i_fence_auto    (ingest_fence_auto),
    .i_walk_ue_valid (ingest_walk_ue_valid),
    .i_walk_ue_bank  (ingest_walk_ue_bank),
    .i_scrub_ue      (ingest_scrub_ue),
    .i_hold          (ingest_hold),
    .i_load_request  (ingest_load_request),
    .i_load_busy     (ingest_load_busy),
    .i_swap_seq_write(ingest_swap_seq_write),
    .i_swap_seq_data (ingest_swap_seq_data),
    .i_swap_arm      (ingest_swap_arm),
    .i_swap_cancel   (ingest_swap_cancel),
    .i_ch2_enable    (ingest_ch2_enable),
    .i_ch2_beat      (ingest_ch2_beat),
    .i_pair_matched  (ingest_pair_matched),
    .o_feat_tready   (ingest_tready),
    .o_next_seq      (ingest_next_seq),
    .o_fenced        (ingest_fenced)
  );

  // Events in flight per bank
  logic inflight_accept;
  bank_t inflight_accept_bank;
  logic inflight_accept_engine;
  logic inflight_allowed;
  logic [NUM_BANKS-1:0] inflight_busy;
  engine_mask_t inflight_engine_busy;
  engine_mask_t inflight_engine_busy_r;
  int inflight_percent;
  int inflight_bank_percent;
  logic [NUM_BANKS-1:0] inflight_busy_r;

  oph_formal_inflight u_inflight (
    .i_clk           (clk),
    .i_rst_n         (rst_n && run_inflight),
    .i_accept        (inflight_accept),
    .i_accept_bank   (inflight_accept_bank),
    .i_accept_engine (inflight_accept_engine),
    .o_accept_allowed(inflight_allowed),
    .o_bank_busy     (inflight_busy),
    .o_engine_busy   (inflight_engine_busy)
  );

  // Decide
  logic decide_event_valid;
  merged_event_t decide_event;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] decide_class_en;
  score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] decide_thresh;
  code_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] decide_code;
  limit_maps_t decide_limit_map;

  oph_formal_decide u_decide (
    .i_clk        (clk),
    .i_rst_n      (rst_n && run_decide),
    .i_event_valid(decide_event_valid),
    .i_event      (decide_event),
    .i_class_en   (decide_class_en),
    .i_thresh     (decide_thresh),
    .i_code       (decide_code),
    .i_limit_map  (decide_limit_map)
  );

  // Record FIFO
  logic rec_decision_valid;
  decision_t rec_decision;
  logic rec_tready;
  logic rec_tvalid;
  logic rec_allowed;
  int rec_ready_percent;
  int rec_decision_percent;

  oph_formal_rec u_rec (
    .i_clk             (clk),
    .i_rst_n           (rst_n && run_rec),
    .i_decision_valid  (rec_decision_valid),
    .i_decision        (rec_decision),
    .i_rec_tready      (rec_tready),
    .o_rec_tvalid      (rec_tvalid),
    .o_decision_allowed(rec_allowed)
  );

  // Register block
  logic csr_awvalid;
  logic [CSR_ADDR_W-1:0] csr_awaddr;
  logic csr_wvalid;
  logic [CSR_DATA_W-1:0] csr_wdata;
  logic [3:0] csr_wstrb;
  logic csr_bready;
  logic csr_arvalid;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic csr_rready;
  logic [NUM_BANKS-1:0] csr_bank_valid;
  bank_t csr_active_bank;
  logic [NUM_BANKS-1:0] csr_bank_busy;
  bank_t csr_load_bank;
  logic csr_swap_armed;
  seq_t csr_swap_seq;
  seq_t csr_next_seq;
  logic csr_swap_done;
  seq_t csr_swap_done_seq;
  logic csr_swap_refused;
  logic csr_load_busy;
  logic csr_ingest_closed;
  logic csr_load_done;
  logic csr_load_error;
  load_error_e csr_load_error_code;
  logic [31:0] csr_load_crc;
  logic [31:0] csr_load_cycles;
  logic csr_load_start_ignored;
  logic [NUM_BANKS-1:0] csr_load_claim;
  logic csr_swap_may_come;
  logic [7:0] csr_counts;
  logic [NUM_ENGINES-1:0] csr_ue_valid;
  ecc_report_t csr_ue[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] csr_ce_valid;
  ecc_report_t csr_ce[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] csr_scrub_report_valid;
  scrub_report_t csr_scrub_report[NUM_ENGINES];
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] csr_scrub_count_ce;
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] csr_scrub_count_ue;
  model_addr_t [NUM_ENGINES-1:0][NUM_BANKS-1:0] csr_scrub_position;
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] csr_scrub_sweeps;
  logic [NUM_ENGINES-1:0] csr_inject_done;
  logic [NUM_ENGINES-1:0] csr_inject_refused;
  logic [NUM_ENGINES-1:0] csr_inject_aborted;
  logic csr_inject_pending;
  engine_mask_t csr_fenced;
  engine_mask_t csr_engine_busy;
  logic csr_fence_refused;
  logic csr_refused_clear_due;
  logic csr_refusal_turn;
  logic csr_fence_auto_done;
  logic csr_fence_auto_engine;
  engine_banks_t csr_copy_valid;
  engine_mask_t csr_readback_failed;
  logic csr_hist_write_hold;
  logic csr_hist_answer;
  logic [CSR_DATA_W-1:0] csr_hist_read_data;
  logic csr_awready;
  logic csr_wready;
  logic csr_bvalid;
  logic csr_arready;
  logic csr_rvalid;

  oph_formal_csr u_csr (
    .i_clk               (clk),
    .i_rst_n             (rst_n && run_csr),
    .i_csr_awvalid       (csr_awvalid),
    .i_csr_awaddr        (csr_awaddr),
    .i_csr_wvalid        (csr_wvalid),
    .i_csr_wdata         (csr_wdata),
    .i_csr_wstrb         (csr_wstrb),
    .i_csr_bready        (csr_bready),
    .i_csr_arvalid       (csr_arvalid),
    .i_csr_araddr        (csr_araddr),
    .i_csr_rready        (csr_rready),
    .i_bank_valid        (csr_bank_valid),
    .i_active_bank       (csr_active_bank),
    .i_bank_busy         (csr_bank_busy),
    .i_load_bank         (csr_load_bank),
    .i_load_claim        (csr_load_claim),
    .i_swap_armed        (csr_swap_armed),
    .i_swap_seq          (csr_swap_seq),
    .i_next_seq          (csr_next_seq),
    .i_swap_may_come     (csr_swap_may_come),
    .i_swap_done         (csr_swap_done),
    .i_swap_done_seq     (csr_swap_done_seq),
    .i_swap_refused      (csr_swap_refused),
    .i_load_busy         (csr_load_busy),
    .i_ingest_closed     (csr_ingest_closed),
    .i_load_done         (csr_load_done),
    .i_load_error        (csr_load_error),
    .i_load_error_code   (csr_load_error_code),
    .i_load_crc          (csr_load_crc),
    .i_load_cycles       (csr_load_cycles),
    .i_load_start_ignored(csr_load_start_ignored),
    .i_count_accepted    (csr_counts[0]),
    .i_count_overrun     (csr_counts[1]),
    .i_count_rejected    (csr_counts[2]),
    .i_count_framing     (csr_counts[3]),
    .i_count_rec_sent    (csr_counts[4]),
    .i_count_rec_dropped (csr_counts[5]),
    .i_count_uncorrectable(csr_counts[6]),
    .i_count_corrected   (csr_counts[7]),
    .i_ue_valid          (csr_ue_valid),
    .i_ue                (csr_ue),
    .i_ce_valid          (csr_ce_valid),
    .i_ce                (csr_ce),
    .i_scrub_report_valid(csr_scrub_report_valid),
    .i_scrub_report      (csr_scrub_report),
    .i_scrub_count_ce    (csr_scrub_count_ce),
    .i_scrub_count_ue    (csr_scrub_count_ue),
    .i_scrub_position    (csr_scrub_position),
    .i_scrub_sweeps      (csr_scrub_sweeps),
    .i_inject_done       (csr_inject_done),
    .i_inject_refused    (csr_inject_refused),
    .i_inject_aborted    (csr_inject_aborted),
    .i_fenced            (csr_fenced),
    .i_engine_busy       (csr_engine_busy),
    .i_fence_refused     (csr_fence_refused),
    .i_fence_auto_done   (csr_fence_auto_done),
    .i_fence_auto_engine (csr_fence_auto_engine),
    .i_copy_valid        (csr_copy_valid),
    .i_readback_failed   (csr_readback_failed),
    .i_hist_write_hold   (csr_hist_write_hold),
    .i_hist_answer       (csr_hist_answer),
    .i_hist_read_data    (csr_hist_read_data),
    .o_csr_awready       (csr_awready),
    .o_csr_wready        (csr_wready),
    .o_csr_bvalid        (csr_bvalid),
    .o_csr_arready       (csr_arready),
    .o_csr_rvalid        (csr_rvalid),
    .o_inject_pending    (csr_inject_pending)
  );

  // Loader with a DRAM that answers every burst in order
  logic load_start;
  logic load_start_shadow;
  logic [AXI_ADDR_W-1:0] load_start_addr;
  logic load_pipe_idle;
  bank_t load_active_bank;
  logic load_swap_armed;
  logic [NUM_BANKS-1:0] load_bank_busy;
  logic load_arready;
  logic load_rvalid;
  logic [AXI_DATA_W-1:0] load_rdata;
  logic [1:0] load_rresp;
  logic load_rlast;
  logic [NUM_ENGINES-1:0] load_readback_done;
  logic [NUM_ENGINES-1:0] load_readback_mismatch;
  logic [NUM_ENGINES-1:0] load_readback_ecc_err;
  logic [NUM_BANKS-1:0] load_release_go;
  engine_mask_t load_fenced;
  logic load_closed;
  logic load_burst_open;
  logic load_burst_last;
  logic load_rready;
  int load_beat;
  int load_readback_wait;
  image_header_t load_header;

  oph_formal_load #(
    .NUM_LANES(NUM_LANES_REDUCED)
  ) u_load (
    .i_clk                (clk),
    .i_rst_n              (rst_n && run_load),
    .i_start              (load_start),
    .i_start_shadow       (load_start_shadow),
    .i_start_addr         (load_start_addr),
    .i_pipe_idle          (load_pipe_idle),
    .i_active_bank        (load_active_bank),
    .i_swap_armed         (load_swap_armed),
    .i_bank_busy          (load_bank_busy),
    .i_dram_arready       (load_arready),
    .i_dram_rvalid        (load_rvalid),
    .i_dram_rdata         (load_rdata),
    .i_dram_rresp         (load_rresp),
    .i_dram_rlast         (load_rlast),
    .i_readback_done      (load_readback_done),
    .i_readback_mismatch  (load_readback_mismatch),
    .i_readback_ecc_err   (load_readback_ecc_err),
    .i_release_go         (load_release_go),
    .i_fenced             (load_fenced),
    .o_ingest_closed      (load_closed),
    .o_burst_open         (load_burst_open),
    .o_burst_last         (load_burst_last),
    .o_dram_rready        (load_rready)
  );

  // Ingest, events in flight and loader together, with a pipeline of fixed latency
  logic banks_tvalid;
  logic [AXIS_DATA_W-1:0] banks_tdata;
  logic [FEAT_USER_W-1:0] banks_tuser;
  logic banks_tlast;
  logic banks_hold;
  logic banks_swap_seq_write;
  seq_t banks_swap_seq_data;
  logic banks_swap_arm;
  logic banks_swap_cancel;
  engine_banks_t banks_engine_bank_ue;
  logic banks_fence_write;
  engine_mask_t banks_fence_value;
  logic banks_fence_auto;
  engine_mask_t banks_walk_ue_valid;
  logic [NUM_ENGINES-1:0] banks_walk_ue_bank;
  engine_banks_t banks_scrub_ue;
  int banks_fence_wait;
  logic banks_start;
  logic banks_start_shadow;
  logic [AXI_ADDR_W-1:0] banks_start_addr;
  logic banks_arready;
  logic banks_rvalid;
  logic [AXI_DATA_W-1:0] banks_rdata;
  logic [1:0] banks_rresp;
  logic banks_rlast;
  logic [NUM_ENGINES-1:0] banks_readback_done;
  logic [NUM_ENGINES-1:0] banks_readback_mismatch;
  logic [NUM_ENGINES-1:0] banks_readback_ecc_err;
  logic [NUM_BANKS-1:0] banks_release_go;
  logic banks_tready;
  seq_t banks_next_seq;
  logic banks_burst_open;
  logic banks_burst_last;
  logic banks_rready;
  logic banks_readback_open;
  logic banks_beat_fire;
  logic banks_taken;
  logic banks_cleared;
  int banks_beats_left;
  int banks_request_wait;
  int banks_request_kind;
  int banks_fault_pick;
  int banks_start_wait;
  int banks_arm_wait;
  int banks_image_beat;
  int banks_readback_wait;
  logic [31:0] banks_crc;
  logic [AXI_DATA_W-1:0] banks_beat_data;
  image_fault_e banks_fault;
  image_header_t banks_header;
  logic banks_swap_ready;
  logic banks_waited;
  logic banks_drained;

  oph_formal_banks #(
    .NUM_LANES(NUM_LANES_REDUCED)
  ) u_banks (
    .i_clk                (clk),
    .i_rst_n              (rst_n && run_banks),
    .i_feat_tvalid        (banks_tvalid),
    .i_feat_tdata         (banks_tdata),
    .i_feat_tuser         (banks_tuser),
    .i_feat_tlast         (banks_tlast),
    .i_hold               (banks_hold),
    .i_swap_seq_write     (banks_swap_seq_write),
    .i_swap_seq_data      (banks_swap_seq_data),
    .i_swap_arm           (banks_swap_arm),
    .i_swap_cancel        (banks_swap_cancel),
    .i_engine_bank_ue     (banks_engine_bank_ue),
    .i_fence_write        (banks_fence_write),
    .i_fence_value        (banks_fence_value),
    .i_fence_auto         (banks_fence_auto),
    .i_walk_ue_valid      (banks_walk_ue_valid),
    .i_walk_ue_bank       (banks_walk_ue_bank),
    .i_scrub_ue           (banks_scrub_ue),
    .i_start              (banks_start),
    .i_start_shadow       (banks_start_shadow),
    .i_start_addr         (banks_start_addr),
    .i_dram_arready       (banks_arready),
    .i_dram_rvalid        (banks_rvalid),
    .i_dram_rdata         (banks_rdata),
    .i_dram_rresp         (banks_rresp),
    .i_dram_rlast         (banks_rlast),
    .i_readback_done      (banks_readback_done),
    .i_readback_mismatch  (banks_readback_mismatch),
    .i_readback_ecc_err   (banks_readback_ecc_err),
    .i_release_go         (banks_release_go),
    .o_feat_tready        (banks_tready),
    .o_next_seq           (banks_next_seq),
    .o_burst_open         (banks_burst_open),
    .o_burst_last         (banks_burst_last),
    .o_dram_rready        (banks_rready),
    .o_readback_open      (banks_readback_open)
  );

  // Fold one image beat into a CRC-32, byte 0 first
  function automatic logic [31:0] crc32_beat(input logic [31:0] crc,
                                             input logic [AXI_DATA_W-1:0] beat);
    logic [31:0] value;
    value = crc;
    for (int index = 0; index < AXI_DATA_W / 8; index++) begin
      value = value ^ 32'(beat[index*8+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
      end
    end
    return value;
  endfunction

  // Pick a register address, mostly mapped, some in the decision registers of bank 1
  function automatic logic [CSR_ADDR_W-1:0] csr_address();
    if (chance(15)) begin
      return chance(30) ? CSR_ADDR_W'(12'h7C0 + 4 * $urandom_range(2)) :
          CSR_ADDR_W'($urandom_range(12'h9FF, 12'h800));
    end
    if (chance(20)) begin
      return CSR_ADDR_W'($urandom());
    end
    if (chance(25)) begin
      return CSR_ADDR_W'($urandom_range(12'h67F, 12'h500));
    end
    if (chance(30)) begin
      return chance(30) ? 12'h728 : CSR_ADDR_W'($urandom_range(12'h75F, 12'h700));
    end
    return CSR_ADDR_W'($urandom_range(12'h27F));
  endfunction

  // Pick a word that, written to ECC_INJECT_WHERE or ECC_INJECT_BITS, often names a word that
  // exists: a low lane, a low address and low bit positions
  function automatic logic [CSR_DATA_W-1:0] csr_location();
    return {1'b0, 11'($urandom_range(15)), 1'b0, 3'($urandom()), 3'b000, 5'($urandom_range(1)),
            6'b00_0000, 2'($urandom())};
  endfunction

  // Drive every input after the falling edge
  always @(negedge clk) begin
    // FIFO, within its push and pop rules, with a rare flush drawn only in the FIFO test so
    // that the other units keep their random streams
    fifo3_flush = run_fifo && chance(1);
    fifo3_push = chance(50) && !fifo3_full;
    fifo3_pop = chance(45) && !fifo3_empty;
    fifo3_data = FIFO_WIDTH'($urandom());
    fifo3_watch = chance(25);
    fifo4_flush = run_fifo && chance(1);
    fifo4_push = chance(55) && !fifo4_full;
    fifo4_pop = chance(45) && !fifo4_empty;
    fifo4_data = FIFO_WIDTH'($urandom());
    fifo4_watch = chance(25);

    // Merge: metadata from the ingest and results from the engines
    merge_meta_valid = merge_push_allowed && chance(70);
    merge_meta.seq = merge_push_seq;
    merge_meta.engine = merge_push_seq[0];
    merge_meta.region = region_t'($urandom());
    merge_meta.bank = bank_t'($urandom());
    merge_meta.coord = coord_t'({$urandom(), $urandom()});
    merge_meta.matched = chance(50);
    merge_result_valid = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        merge_result[engine].scores[class_index] = score_t'($urandom());
      end
      merge_result[engine].corrected = chance(5);
      merge_result[engine].uncorrectable = chance(5);
      merge_result[engine].seq = seq_t'($urandom());
      merge_result[engine].region = region_t'($urandom());
      merge_result[engine].bank = bank_t'($urandom());
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (!merge_due || engine != int'(merge_engine)) begin
        merge_result[engine] = '0;
      end
    end
    if (merge_due) begin
      merge_result_valid[merge_engine] = 1'b1;
      merge_result[merge_engine].seq = merge_result_seq;
      merge_result[merge_engine].region = merge_regions.pop_front();
      merge_result[merge_engine].bank = merge_banks.pop_front();
    end
    if (merge_meta_valid) begin
      merge_regions.push_back(merge_meta.region);
      merge_banks.push_back(merge_meta.bank);
    end

    // Ingest: mostly whole events, some short, long or early ones, in phases of unbroken
    // and of paused traffic
    if (ingest_tvalid && ingest_tready) begin
      ingest_beats_left = ingest_beats_left - 1;
    end
    if (chance(1)) begin
      ingest_stream_percent = chance(50) ? 100 : $urandom_range(40, 95);
    end
    ingest_tvalid = chance(ingest_stream_percent);
    if (ingest_beats_left <= 0) begin
      ingest_beats_left = chance(80) ? BEATS_PER_EVENT : $urandom_range(1, 11);
    end
    ingest_tlast = (ingest_beats_left == 1) || chance(1);
    ingest_tdata = {4{$urandom()}};
    ingest_tuser = FEAT_USER_W'({$urandom(), $urandom()});
    ingest_hold  = chance(2);
    if (chance(1)) begin
      ingest_load_request = !ingest_load_request;
    end
    if (chance(2)) begin
      ingest_bank_valid = chance(60) ? '1 : NUM_BANKS'($urandom());
    end
    if (chance(2)) begin
      ingest_copy_valid = chance(70) ? {NUM_ENGINES{ingest_bank_valid}} :
          ((NUM_ENGINES * NUM_BANKS)'($urandom()) & {NUM_ENGINES{ingest_bank_valid}});
    end
    if (chance(2)) begin
      ingest_engine_bank_ue = chance(70) ? '0 : (NUM_ENGINES * NUM_BANKS)'($urandom());
    end

    // Ingest: fence and unfence requests at least two cycles apart, mostly of one engine, and
    // walk and scrub UE reports that the automatic fence can take
    ingest_fence_write = 1'b0;
    ingest_fence_value = engine_mask_t'($urandom());
    if (ingest_fence_wait > 0) begin
      ingest_fence_wait = ingest_fence_wait - 1;
    end else if (chance(3)) begin
      ingest_fence_wait = 1;
      ingest_fence_write = 1'b1;
      if (chance(80)) begin
        ingest_fence_value = (ingest_fenced != '0) ? '0 : engine_mask_t'(1 << $urandom_range(1));
      end
    end
    if (chance(1)) begin
      ingest_fence_auto = chance(60);
    end
    ingest_walk_ue_valid = engine_mask_t'($urandom()) & {NUM_ENGINES{chance(2)}};
    ingest_walk_ue_bank = NUM_ENGINES'($urandom());
    ingest_scrub_ue = (NUM_ENGINES * NUM_BANKS)'($urandom()) & {(NUM_ENGINES * NUM_BANKS){chance(1)}};
    if (chance(2)) begin
      ingest_load_busy = !ingest_load_busy && chance(30);
    end

    // Ingest: swap requests at least two cycles apart, as the register block sends them,
    // mostly for sequence numbers just ahead of the next event
    ingest_swap_seq_write = 1'b0;
    ingest_swap_arm = 1'b0;
    ingest_swap_cancel = 1'b0;
    ingest_swap_seq_data = seq_t'($urandom());
    if (ingest_request_wait > 0) begin
      ingest_request_wait = ingest_request_wait - 1;
    end else if (chance(8)) begin
      ingest_request_wait = 1;
      ingest_request_kind = $urandom_range(9);
      case (ingest_request_kind)
        0, 1, 2, 3: begin
          ingest_swap_seq_write = 1'b1;
          ingest_swap_seq_data  = ingest_next_seq + seq_t'($urandom_range(3)) - seq_t'(chance(20));
        end
        4, 5, 6: ingest_swap_arm = 1'b1;
        7: ingest_swap_cancel = 1'b1;
        8: begin
          ingest_swap_arm = 1'b1;
          ingest_swap_cancel = 1'b1;
        end
        default: ingest_request_wait = 0;
      endcase
    end

    // Ingest: second channel setting changed now and then, also within events, with BEAT in
    // its register range
    if (chance(3)) begin
      ingest_ch2_enable = chance(70);
    end
    if (chance(3)) begin
      ingest_ch2_beat = BEAT_W'($urandom_range(CH2_LAST_BEAT_INDEX));
    end
    ingest_pair_matched = chance(50);

    // In flight: pushes an event slot apart, at any rate, to one bank or both
    if (chance(1)) begin
      inflight_percent = $urandom_range(5, 100);
      inflight_bank_percent = chance(50) ? 50 : (chance(50) ? 0 : 100);
    end
    inflight_accept = inflight_allowed && chance(inflight_percent);
    inflight_accept_bank = chance(inflight_bank_percent) ? bank_t'(1) : bank_t'(0);
    inflight_accept_engine = chance(inflight_bank_percent) ? 1'b0 : 1'b1;

    // Decide: events at any rate and changing thresholds
    decide_event_valid = chance(40);
    decide_event.corrected = chance(5);
    decide_event.uncorrectable = chance(5);
    decide_event.meta = event_meta_t'({$urandom(), $urandom(), $urandom()});
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      decide_event.scores[class_index] = score_t'($urandom());
    end
    if (chance(2)) begin
      decide_class_en = {$urandom(), $urandom()};
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int region = 0; region < NUM_REGIONS; region++) begin
          for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
            decide_thresh[bank][region][class_index] = score_t'($urandom());
            decide_code[bank][region][class_index]   = code_t'($urandom());
          end
        end
      end
    end
    if (chance(2)) begin
      decide_limit_map = limit_maps_t'({$urandom(), $urandom(), $urandom(), $urandom(),
                                        $urandom(), $urandom(), $urandom(), $urandom()});
    end

    // Record FIFO: decisions an event slot apart, a sink that stalls in phases
    if (chance(1)) begin
      rec_ready_percent = chance(50) ? 2 : 95;
      rec_decision_percent = $urandom_range(30, 100);
    end
    rec_decision_valid = rec_allowed && chance(rec_decision_percent);
    rec_decision = decision_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    rec_tready = chance(rec_ready_percent);

    // Register block: a master that holds requests until taken
    if (!csr_awvalid || csr_awready) begin
      csr_awvalid = chance(40);
      csr_awaddr  = csr_address();
    end
    if (!csr_wvalid || csr_wready) begin
      csr_wvalid = chance(40);
      csr_wdata  = chance(50) ? csr_location() : $urandom();
      csr_wstrb  = chance(25) ? 4'hF : 4'($urandom());
    end
    if (!csr_arvalid || csr_arready) begin
      csr_arvalid = chance(40);
      csr_araddr  = csr_address();
    end
    csr_bready = chance(60);
    csr_rready = chance(60);
    csr_bank_valid = NUM_BANKS'($urandom()) | NUM_BANKS'(chance(80));
    if (chance(1)) begin
      csr_active_bank = !csr_active_bank;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (chance(5)) begin
        csr_bank_busy[bank] = !csr_bank_busy[bank];
      end
    end
    csr_load_bank = bank_t'($urandom());
    csr_swap_armed = chance(10);
    csr_swap_seq = $urandom();
    csr_next_seq = $urandom();
    csr_swap_done = chance(2);
    csr_swap_done_seq = $urandom();
    csr_swap_refused = chance(2);
    csr_load_busy = chance(10);
    csr_ingest_closed = chance(10);
    csr_load_done = chance(2);
    csr_load_error = !csr_load_done && chance(2);
    csr_load_error_code = load_error_e'($urandom_range(7));
    csr_load_crc = $urandom();
    csr_load_cycles = $urandom();
    csr_load_start_ignored = chance(2);
    csr_counts = 8'($urandom());
    if (chance(2)) begin
      csr_load_claim = NUM_BANKS'($urandom()) & {NUM_BANKS{chance(30)}};
    end
    csr_swap_may_come = chance(20);

    // Fence state, engine results and histogram answers
    if (chance(2)) begin
      csr_fenced = chance(50) ? '0 : engine_mask_t'(1 << $urandom_range(1));
    end
    csr_engine_busy = engine_mask_t'($urandom());
    csr_fence_refused = chance(2);

    // Refuse a fence at every other clear of REFUSED, in the cycle the clear commits
    // At 2 percent alone a refusal meets such a clear about once a run. The turn takes no
    // random draw, so every other input keeps its random stream.
    csr_refused_clear_due = u_csr.write_waiting && !u_csr.write_held &&
        u_csr.write_address == oph_csr_pkg::OFFSET_FENCE_STATUS &&
        u_csr.write_bits[oph_csr_pkg::FENCE_STATUS_REFUSED];
    if (csr_refused_clear_due) begin
      csr_fence_refused = csr_fence_refused || csr_refusal_turn;
      csr_refusal_turn = !csr_refusal_turn;
    end
    csr_fence_auto_done = chance(2);
    csr_fence_auto_engine = 1'($urandom());
    if (chance(2)) begin
      csr_copy_valid = (NUM_ENGINES * NUM_BANKS)'($urandom());
    end
    if (chance(2)) begin
      csr_readback_failed = engine_mask_t'($urandom());
    end
    csr_hist_write_hold = chance(30);
    csr_hist_answer = chance(40);
    csr_hist_read_data = $urandom();

    // Error reports and scrub results, a scrub UE report with the count of its bank
    csr_ue_valid = NUM_ENGINES'($urandom()) & {NUM_ENGINES{chance(5)}};
    csr_ce_valid = NUM_ENGINES'($urandom()) & {NUM_ENGINES{chance(5)}};
    csr_scrub_report_valid = NUM_ENGINES'($urandom()) & {NUM_ENGINES{chance(5)}};
    csr_scrub_count_ce = (NUM_ENGINES * NUM_BANKS)'($urandom()) &
        {(NUM_ENGINES * NUM_BANKS){chance(30)}};
    csr_scrub_count_ue = (NUM_ENGINES * NUM_BANKS)'($urandom()) &
        {(NUM_ENGINES * NUM_BANKS){chance(10)}};
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      csr_ue[engine] = ecc_report_t'({$urandom(), $urandom()});
      csr_ue[engine].engine = engine[0];
      csr_ce[engine] = ecc_report_t'({$urandom(), $urandom()});
      csr_ce[engine].engine = engine[0];
      csr_scrub_report[engine] = scrub_report_t'({$urandom(), $urandom()});
      csr_scrub_report[engine].engine = engine[0];
      if (csr_scrub_report_valid[engine] && csr_scrub_report[engine].uncorrectable) begin
        csr_scrub_count_ue[engine][csr_scrub_report[engine].bank] = 1'b1;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        csr_scrub_position[engine][bank] = model_addr_t'($urandom());
        csr_scrub_sweeps[engine][bank] = SCRUB_SWEEPS_W'($urandom());
      end
    end

    // Injection results, one at a time and only while one is pending
    csr_inject_done = '0;
    csr_inject_refused = '0;
    csr_inject_aborted = '0;
    if (csr_inject_pending && chance(10)) begin
      case ($urandom_range(2))
        0: csr_inject_done[$urandom_range(NUM_ENGINES - 1)] = 1'b1;
        1: csr_inject_refused[$urandom_range(NUM_ENGINES - 1)] = 1'b1;
        default: csr_inject_aborted[$urandom_range(NUM_ENGINES - 1)] = 1'b1;
      endcase
    end

    // Loader: starts, a pipeline that drains, DRAM bursts and readback
    // Count image beats from the clear that opens each fetch
    if (u_load.load_clear) begin
      load_beat = 0;
    end else if (load_rvalid && load_rready) begin
      load_beat = load_beat + 1;
    end
    load_start = chance(1);
    load_start_shadow = chance(50);
    if (chance(1)) begin
      load_active_bank = !load_active_bank;
    end
    if (chance(2)) begin
      load_swap_armed = !load_swap_armed;
    end
    if (chance(1)) begin
      load_fenced = chance(50) ? '0 : engine_mask_t'(1 << $urandom_range(1));
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (chance(5)) begin
        load_bank_busy[bank] = !load_bank_busy[bank];
      end
      if (u_load.bank_quiet_r && u_load.target_r == bank_t'(bank)) begin
        load_bank_busy[bank] = 1'b0;
      end
    end
    load_start_addr = AXI_ADDR_W'({$urandom(), $urandom()});
    if (!chance(10)) begin
      load_start_addr[LOAD_ALIGN_BITS-1:0] = '0;
    end
    load_pipe_idle = u_load.drained_r || chance(20);
    load_arready = chance(70);
    load_rvalid = load_burst_open && chance(80);
    load_rlast = load_burst_last;
    load_rresp = chance(1) && chance(5) ? 2'b10 : 2'b00;
    load_header = '0;
    load_header.magic = IMAGE_MAGIC;
    load_header.version = IMAGE_VERSION;
    load_header.lanes = 8'(NUM_LANES_REDUCED);
    load_header.slots = 8'(NUM_SLOTS);
    load_header.depth = 8'(DEPTH);
    load_header.classes = 8'(NUM_CLASSES);
    load_header.regions = 8'(NUM_REGIONS);
    load_header.beats = 32'(image_beats(NUM_LANES_REDUCED));
    load_rdata = (load_beat == 0 && !chance(10)) ?
        AXI_DATA_W'(load_header) : {$urandom(), $urandom(), $urandom(), $urandom()};
    if (u_load.readback_start) begin
      load_readback_wait = $urandom_range(5, 40);
    end else if (load_readback_wait > 0) begin
      load_readback_wait = load_readback_wait - 1;
    end
    load_readback_done = {NUM_ENGINES{load_readback_wait == 1}};
    load_readback_mismatch = NUM_ENGINES'($urandom());
    load_readback_ecc_err = NUM_ENGINES'($urandom());
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      load_release_go[bank] = chance(20);
    end
  end

  // Bank ownership: traffic, loads that mostly succeed, and swaps followed by a
  // background load of the old bank while its events are still in flight
  always @(negedge clk) begin
    if (run_banks) begin
      // Stream: mostly whole events
      if (banks_beat_fire) begin
        banks_beats_left = banks_beats_left - 1;
      end
      if (banks_beats_left <= 0) begin
        banks_beats_left = chance(95) ? BEATS_PER_EVENT : $urandom_range(1, 11);
      end
      banks_tvalid = chance(90);
      banks_tlast = (banks_beats_left == 1);
      banks_tdata = {4{$urandom()}};
      banks_tuser = FEAT_USER_W'({$urandom(), $urandom()});
      banks_hold = chance(1);

      // Fence requests, mostly of one engine, and rare walk and scrub UE reports
      banks_fence_write = 1'b0;
      banks_fence_value = engine_mask_t'($urandom());
      if (banks_fence_wait > 0) begin
        banks_fence_wait = banks_fence_wait - 1;
      end else if (chance(1)) begin
        banks_fence_wait = 1;
        banks_fence_write = 1'b1;
        if (chance(80)) begin
          banks_fence_value = (u_banks.fenced != '0) ? '0 : engine_mask_t'(1 << $urandom_range(1));
        end
      end
      if (chance(1)) begin
        banks_fence_auto = chance(50);
      end
      if (chance(1)) begin
        banks_engine_bank_ue = chance(80) ? '0 : (NUM_ENGINES * NUM_BANKS)'($urandom());
      end
      banks_walk_ue_valid = engine_mask_t'($urandom()) & {NUM_ENGINES{chance(1)}};
      banks_walk_ue_bank = NUM_ENGINES'($urandom());
      banks_scrub_ue = (NUM_ENGINES * NUM_BANKS)'($urandom()) &
          {(NUM_ENGINES * NUM_BANKS){chance(1) && chance(20)}};

      // Requests at least two cycles apart and one at a time, as the register block sends them
      banks_swap_seq_write = 1'b0;
      banks_swap_arm = 1'b0;
      banks_swap_cancel = 1'b0;
      banks_swap_seq_data = seq_t'($urandom());
      banks_start = 1'b0;
      banks_start_shadow = chance(50);
      banks_start_addr = AXI_ADDR_W'({$urandom(), $urandom()});
      banks_start_addr[LOAD_ALIGN_BITS-1:0] = chance(3) ? LOAD_ALIGN_BITS'($urandom()) : '0;
      if (banks_start_wait > 0) begin
        banks_start_wait = banks_start_wait - 1;
      end
      if (banks_arm_wait > 0) begin
        banks_arm_wait = banks_arm_wait - 1;
      end
      if (u_banks.swap_done && chance(80)) begin
        banks_start_wait = $urandom_range(1, 40);
      end
      if (banks_request_wait > 0) begin
        banks_request_wait = banks_request_wait - 1;
      end else if (banks_start_wait == 1) begin
        // Load the old bank in the background right after the swap
        banks_start = 1'b1;
        banks_start_shadow = 1'b1;
        banks_request_wait = 1;
      end else if (banks_arm_wait == 1) begin
        banks_swap_arm = 1'b1;
        banks_request_wait = 1;
      end else if (chance(1)) begin
        banks_request_wait = 1;
        banks_request_kind = $urandom_range(99);
        if (banks_request_kind < 30) begin
          // A load, mostly in the background once a bank is valid
          if ((!u_banks.load_busy && !u_banks.swap_armed) || chance(5)) begin
            banks_start = 1'b1;
            banks_start_shadow = (u_banks.bank_valid != '0) ? chance(65) : chance(30);
          end
        end else if (banks_request_kind < 70) begin
          // A swap to the loaded inactive bank a few events ahead
          banks_swap_ready = !u_banks.swap_armed && !u_banks.load_busy &&
              u_banks.bank_valid[!u_banks.active_bank];
          if (banks_swap_ready || chance(10)) begin
            banks_swap_seq_write = 1'b1;
            banks_swap_seq_data = banks_next_seq + seq_t'($urandom_range(20));
            banks_arm_wait = $urandom_range(2, 10);
          end
        end else if (banks_request_kind < 80) begin
          banks_swap_cancel = 1'b1;
        end else if (banks_request_kind < 90) begin
          banks_swap_arm = 1'b1;
        end else begin
          banks_swap_seq_write = 1'b1;
          banks_swap_seq_data  = banks_next_seq + seq_t'($urandom_range(3)) - seq_t'(chance(20));
        end
      end

      // DRAM: an image with a correct header and CRC unless this load carries a fault
      if (banks_cleared) begin
        banks_image_beat = 0;
        banks_crc = '1;
        banks_fault_pick = $urandom_range(99);
        if (banks_fault_pick < 85) banks_fault = FAULT_NONE;
        else if (banks_fault_pick < 89) banks_fault = FAULT_HEADER;
        else if (banks_fault_pick < 93) banks_fault = FAULT_CRC;
        else if (banks_fault_pick < 96) banks_fault = FAULT_READ;
        else banks_fault = FAULT_READBACK;
      end else if (banks_taken) begin
        if (banks_image_beat < IMAGE_BEATS - 1) begin
          banks_crc = crc32_beat(banks_crc, banks_beat_data);
        end
        banks_image_beat = banks_image_beat + 1;
      end
      banks_header = '0;
      banks_header.magic = IMAGE_MAGIC ^ 32'(banks_fault == FAULT_HEADER);
      banks_header.version = IMAGE_VERSION;
      banks_header.lanes = 8'(NUM_LANES_REDUCED);
      banks_header.slots = 8'(NUM_SLOTS);
      banks_header.depth = 8'(DEPTH);
      banks_header.classes = 8'(NUM_CLASSES);
      banks_header.regions = 8'(NUM_REGIONS);
      banks_header.beats = 32'(IMAGE_BEATS);
      if (banks_image_beat == 0) begin
        banks_beat_data = AXI_DATA_W'(banks_header);
      end else if (banks_image_beat == IMAGE_BEATS - 1) begin
        banks_beat_data = {
          $urandom(), $urandom(), $urandom(), ~banks_crc ^ 32'(banks_fault == FAULT_CRC)
        };
      end else begin
        banks_beat_data = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      banks_rdata   = banks_beat_data;
      banks_arready = chance(70);
      banks_rvalid  = banks_burst_open && chance(90);
      banks_rlast   = banks_burst_last;
      banks_rresp   = (banks_fault == FAULT_READ && chance(1)) ? 2'b10 : 2'b00;

      // Engines: a readback of 5 to 60 cycles, failing only for a readback fault
      if (u_banks.readback_start) begin
        banks_readback_wait = $urandom_range(5, 60);
      end else if (banks_readback_wait > 0) begin
        banks_readback_wait = banks_readback_wait - 1;
      end
      banks_readback_done = {NUM_ENGINES{banks_readback_wait == 1 && banks_readback_open}};
      banks_readback_mismatch = (banks_fault == FAULT_READBACK) ?
        NUM_ENGINES'($urandom_range(1, 3)) : '0;
      banks_readback_ecc_err = (banks_fault == FAULT_READBACK) ? NUM_ENGINES'($urandom()) : '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        banks_release_go[bank] = chance(20);
      end
    end
  end

  // Sample the handshakes that the bank stimulus follows
  always @(posedge clk) begin
    banks_beat_fire <= banks_tvalid && banks_tready;
    banks_taken <= banks_rvalid && banks_rready;
    banks_cleared <= u_banks.load_clear;
  end

  // Histograms
  logic hist_decision_valid;
  decision_t hist_decision;
  logic [NUM_CLASSES-1:0] hist_class_en;
  logic hist_write_pending;
  logic hist_write_try;
  logic hist_write;
  logic hist_committed;
  logic [HIST_REG_ADDR_W-1:0] hist_write_address;
  logic [CSR_DATA_W-1:0] hist_write_data;
  logic [CSR_DATA_W/8-1:0] hist_write_strobe;
  logic hist_write_hold;
  logic hist_read;
  logic [HIST_REG_ADDR_W-1:0] hist_read_address;
  logic hist_read_valid;
  logic [CSR_DATA_W-1:0] hist_read_data;
  class_t hist_watch_class;
  logic [HIST_WORD_ADDR_W-1:0] hist_watch_address;
  logic hist_allowed;
  logic hist_read_allowed;
  int hist_decision_percent;

  // The bus commits a pending write in a cycle that the unit does not hold it
  assign hist_write = hist_write_pending && hist_write_try && !hist_write_hold;

  always @(posedge clk) begin
    hist_committed <= hist_write;
  end

  oph_formal_hist #(
    .COUNT_W(4)
  ) u_hist (
    .i_clk             (clk),
    .i_rst_n           (rst_n && run_hist),
    .i_decision_valid  (hist_decision_valid),
    .i_decision        (hist_decision),
    .i_class_en        (hist_class_en),
    .i_write_pending   (hist_write_pending),
    .i_write           (hist_write),
    .i_write_address   (hist_write_address),
    .i_write_data      (hist_write_data),
    .i_write_strobe    (hist_write_strobe),
    .i_read            (hist_read),
    .i_read_address    (hist_read_address),
    .i_watch_class     (hist_watch_class),
    .i_watch_address   (hist_watch_address),
    .o_write_hold      (hist_write_hold),
    .o_read_valid      (hist_read_valid),
    .o_read_data       (hist_read_data),
    .o_decision_allowed(hist_allowed),
    .o_read_allowed    (hist_read_allowed)
  );

  always @(negedge clk) begin
    if (run_hist) begin
        // Histograms: decisions an event slot apart with few distinct scores, settings writes
        // that clear, disable and change the mode, held until committed, and one read at a time
        if (chance(1)) begin
          hist_decision_percent = $urandom_range(10, 100);
        end
        hist_decision_valid = hist_allowed && chance(hist_decision_percent);
        hist_decision = decision_t'({
          $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
          $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
        });
        hist_decision.uncorrectable = chance(5);
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          hist_decision.scores[class_index] = score_t'($urandom_range(7) * 1000) - score_t'(3000);
        end
        hist_decision.score = hist_decision.scores[hist_decision.class_index];
        hist_class_en = chance(90) ? NUM_CLASSES'($urandom()) : '0;
        if (hist_committed) begin
          hist_write_pending = 1'b0;
        end
        if (!hist_write_pending && chance(5)) begin
          hist_write_pending = 1'b1;
          hist_write_strobe = chance(80) ? 4'hF : 4'($urandom());
          case ($urandom_range(5))
            0, 1, 2: begin
              hist_write_address = HIST_REG_ADDR_W'(HIST_REG_CTRL);
              hist_write_data = '0;
              hist_write_data[HIST_CTRL_ENABLE] = chance(85);
              hist_write_data[HIST_CTRL_MODE] = chance(50);
              hist_write_data[HIST_CTRL_BANKS+:NUM_BANKS] = NUM_BANKS'($urandom());
              hist_write_data[HIST_CTRL_CLEAR] = chance(10);
            end
            3: begin
              hist_write_address = HIST_REG_ADDR_W'(HIST_REG_PAGE);
              hist_write_data = $urandom();
            end
            4: begin
              hist_write_address = HIST_REG_ADDR_W'(HIST_REG_BASE + $urandom_range(NUM_REGIONS - 1));
              hist_write_data = $urandom();
            end
            default: begin
              hist_write_address = HIST_REG_ADDR_W'(HIST_REG_SHIFT + $urandom_range(NUM_REGIONS - 1));
              hist_write_data = $urandom_range(31);
            end
          endcase
        end
        hist_write_try = chance(40);
        hist_read = hist_read_allowed && chance(20);
        hist_read_address = chance(50) ? HIST_REG_ADDR_W'(HIST_REG_BIN + $urandom_range(HIST_BINS - 1)) :
            HIST_REG_ADDR_W'($urandom_range(HIST_REG_SHIFT + NUM_REGIONS));
        hist_watch_class = class_t'($urandom());
        hist_watch_address = HIST_WORD_ADDR_W'($urandom());
    end
  end

  // Lane write-back: a lane and its leaf, filled by loads, under walk reads, sweep reads,
  // injections that plant CEs and UEs, flushes and loads of a claimed bank
  localparam int WB_PLANTED = 12;
  localparam int WB_WARM_UP = 4 * LEVEL_STAGES * (DEPTH + 1);

  logic [DEPTH-1:0] wb_read_next;
  logic [DEPTH-1:0] wb_walk_history[LEVEL_STAGES];
  bank_t [DEPTH-1:0] wb_read_bank;
  slot_t wb_issue_slot;
  feature_t [DEPTH-1:0] wb_feature;
  logic wb_leaf_read_next;
  bank_t wb_leaf_read_bank;
  bank_t wb_load_bank;
  logic wb_node_write;
  logic wb_node_read;
  logic [LEVEL_W-1:0] wb_node_level;
  logic [NODE_ADDR_W-1:0] wb_node_addr;
  node_data_t wb_node_data;
  logic wb_leaf_write;
  logic wb_leaf_read;
  model_addr_t wb_leaf_addr;
  logic signed [LEAF_W-1:0] wb_leaf_data;
  scrub_command_t [NUM_BANKS-1:0] wb_scrub;
  inject_command_t wb_inject;
  logic [NUM_BANKS-1:0] wb_writeback_busy;

  oph_formal_writeback u_writeback (
    .i_clk           (clk),
    .i_rst_n         (rst_n && run_writeback),
    .i_read_next     (wb_read_next),
    .i_read_bank     (wb_read_bank),
    .i_issue_slot    (wb_issue_slot),
    .i_feature       (wb_feature),
    .i_leaf_read_next(wb_leaf_read_next),
    .i_leaf_read_bank(wb_leaf_read_bank),
    .i_load_bank     (wb_load_bank),
    .i_node_write    (wb_node_write),
    .i_node_read     (wb_node_read),
    .i_node_level    (wb_node_level),
    .i_node_addr     (wb_node_addr),
    .i_node_data     (wb_node_data),
    .i_leaf_write    (wb_leaf_write),
    .i_leaf_read     (wb_leaf_read),
    .i_leaf_addr     (wb_leaf_addr),
    .i_leaf_data     (wb_leaf_data),
    .i_scrub         (wb_scrub),
    .i_inject        (wb_inject),
    .o_writeback_busy(wb_writeback_busy)
  );

  int wb_fill;
  int wb_walk_percent;
  bank_t wb_walk_bank;
  logic wb_claimed;
  logic wb_claim_fresh;
  bank_t wb_claim_bank;
  int wb_claim_left;
  int wb_inject_step;
  logic wb_inject_busy;
  int wb_inject_wait;
  inject_command_t wb_inject_target;
  int wb_planted_count;
  bank_t wb_planted_bank[WB_PLANTED];
  memory_t wb_planted_memory[WB_PLANTED];
  model_addr_t wb_planted_address[WB_PLANTED];
  logic [DEPTH-1:0][NUM_BANKS-1:0] wb_node_walked;
  logic [NUM_BANKS-1:0] wb_leaf_walked;
  memory_t wb_memory;
  model_addr_t wb_address;
  int wb_pick;

  // Pick a word that exists in a memory
  function automatic model_addr_t wb_word(input memory_t memory);
    return model_addr_t'($urandom_range(memory_words(memory) - 1));
  endfunction

  // Tell whether the walk reads a memory of a bank in this cycle
  function automatic logic wb_walked(input memory_t memory, input bank_t bank);
    return (memory == memory_t'(MEMORY_LEAF)) ? wb_leaf_walked[bank] :
        wb_node_walked[memory][bank];
  endfunction

  always @(negedge clk) begin
    if (run_writeback) begin
      // Quiet commands unless set below
      wb_read_next = '0;
      wb_leaf_read_next = 1'b0;
      wb_node_write = 1'b0;
      wb_node_read = 1'b0;
      wb_leaf_write = 1'b0;
      wb_leaf_read = 1'b0;
      wb_scrub = '0;
      wb_inject = '0;
      wb_issue_slot = slot_t'($urandom());
      for (int k = 0; k < DEPTH; k++) begin
        wb_feature[k] = feature_t'($urandom());
        wb_feature[k].invalid = chance(5);
      end
      wb_node_data = node_data_t'($urandom());
      wb_leaf_data = LEAF_W'($urandom());

      if (!rst_n) begin
        // A reset drops the injection and the claim with the lane's state
        wb_inject_step = 0;
        wb_claimed = 1'b0;
      end else if (wb_fill < NUM_BANKS * LEAF_WORDS &&
                   wb_load_bank !== bank_t'(wb_fill / LEAF_WORDS)) begin
        // Set each bank a cycle ahead of its first write
        wb_load_bank = bank_t'(wb_fill / LEAF_WORDS);
      end else if (wb_fill < NUM_BANKS * LEAF_WORDS) begin
        // Fill both banks first, one leaf word and one node word per cycle
        wb_leaf_write = 1'b1;
        wb_leaf_addr = model_addr_t'(wb_fill % LEAF_WORDS);
        if (wb_fill % LEAF_WORDS < NODE_WORDS_TOTAL) begin
          wb_node_write = 1'b1;
          wb_node_level = '0;
          wb_node_addr = NODE_ADDR_W'(wb_fill % LEAF_WORDS);
          for (int k = 1; k < DEPTH; k++) begin
            if (wb_fill % LEAF_WORDS >= NUM_SLOTS * ((1 << k) - 1)) begin
              wb_node_level = LEVEL_W'(k);
              wb_node_addr = NODE_ADDR_W'(wb_fill % LEAF_WORDS - NUM_SLOTS * ((1 << k) - 1));
            end
          end
        end
        wb_fill++;
      end else if (wb_fill < NUM_BANKS * LEAF_WORDS + WB_WARM_UP) begin
        // Read every memory of both banks, a level at a time, so that no walk address comes from
        // a word that was never read
        wb_pick = wb_fill - NUM_BANKS * LEAF_WORDS;
        for (int k = 0; k < DEPTH; k++) begin
          wb_read_next[k] = (wb_pick >= 2 * LEVEL_STAGES * k);
        end
        wb_read_bank = {DEPTH{bank_t'(wb_pick % NUM_BANKS)}};
        wb_leaf_read_next = (wb_pick >= 2 * LEVEL_STAGES * DEPTH);
        wb_leaf_read_bank = bank_t'(wb_pick % NUM_BANKS);
        wb_fill++;
      end else begin
        // Claim a bank for a while, flush it and load it, as a load start does, with the bank
        // set a cycle ahead of the first command
        wb_claim_fresh = 1'b0;
        if (wb_claimed) begin
          wb_claim_left--;
          wb_claimed = (wb_claim_left > 0);
        end else if (chance(1) && chance(25)) begin
          wb_claim_bank = bank_t'($urandom());
          if (!(wb_inject_step != 0 && wb_inject_target.bank == wb_claim_bank)) begin
            wb_claimed = 1'b1;
            wb_claim_fresh = 1'b1;
            wb_claim_left = $urandom_range(20, 200);
            wb_scrub[wb_claim_bank].flush = 1'b1;
          end
        end
        if (wb_claimed) begin
          wb_load_bank = wb_claim_bank;
        end
        if (wb_claimed && !wb_claim_fresh) begin
          if (chance(50)) begin
            wb_leaf_write = 1'b1;
          end else if (chance(10)) begin
            wb_leaf_read = 1'b1;
          end
          wb_leaf_addr = wb_word(memory_t'(MEMORY_LEAF));
          if (chance(50)) begin
            wb_node_write = 1'b1;
          end else if (chance(10)) begin
            wb_node_read = 1'b1;
          end
          wb_node_level = LEVEL_W'($urandom_range(DEPTH - 1));
          wb_node_addr = NODE_ADDR_W'(wb_word(memory_t'(wb_node_level)));
        end

        // Walk in phases of load, never on the claimed bank
        if (chance(1)) begin
          wb_pick = $urandom_range(3);
          wb_walk_percent = (wb_pick == 0) ? 0 : (wb_pick == 1) ? 30 : (wb_pick == 2) ? 70 : 100;
        end
        if (chance(2)) begin
          wb_walk_bank = !wb_walk_bank;
        end
        for (int k = 0; k < DEPTH; k++) begin
          wb_read_bank[k] = chance(90) ? wb_walk_bank : !wb_walk_bank;
          wb_read_next[k] = chance(wb_walk_percent) &&
              !(wb_claimed && wb_read_bank[k] == wb_claim_bank);
        end
        // Walk a level only behind a walk of the level above, as the engine does, because the
        // walk address comes from that read and a RAM output is unknown after an idle cycle
        for (int k = 1; k < DEPTH; k++) begin
          wb_read_next[k] = wb_read_next[k] && wb_walk_history[LEVEL_STAGES-1][k-1];
        end
        wb_leaf_read_bank = chance(90) ? wb_walk_bank : !wb_walk_bank;
        wb_leaf_read_next = chance(wb_walk_percent) &&
            !(wb_claimed && wb_leaf_read_bank == wb_claim_bank) &&
            wb_walk_history[LEVEL_STAGES-1][DEPTH-1];
        for (int b = 0; b < NUM_BANKS; b++) begin
          for (int k = 0; k < DEPTH; k++) begin
            wb_node_walked[k][b] = wb_read_next[k] && wb_read_bank[k] == bank_t'(b);
          end
          wb_leaf_walked[b] = wb_leaf_read_next && wb_leaf_read_bank == bank_t'(b);
        end

        // Inject one word at a time: one bit plants a CE and two plant a UE
        wb_inject_busy = wb_inject_step != 0;
        case (wb_inject_step)
          0: begin
            if (chance(5)) begin
              wb_inject_target = '0;
              wb_inject_target.bank = bank_t'($urandom());
              wb_inject_target.lane = chance(95) ? lane_index_t'(0) : lane_index_t'(1);
              wb_inject_target.memory = chance(30) ? memory_t'(MEMORY_LEAF) :
                  memory_t'($urandom_range(MEMORY_LEAF));
              wb_inject_target.address = wb_word(wb_inject_target.memory);
              wb_pick = (wb_inject_target.memory == memory_t'(MEMORY_LEAF)) ? LEAF_WORD_W : NODE_W;
              wb_inject_target.flip[$urandom_range(wb_pick - 1)] = 1'b1;
              if (chance(20)) begin
                wb_inject_target.flip[$urandom_range(wb_pick - 1)] = 1'b1;
              end
              if (!(wb_claimed && wb_claim_bank == wb_inject_target.bank)) begin
                wb_inject_step = 1;
                wb_inject_busy = 1'b1;
              end
            end
          end
          1: begin
            if (chance(2)) begin
              wb_inject_step = 0;
            end else if (!wb_walked(wb_inject_target.memory, wb_inject_target.bank)) begin
              wb_inject = wb_inject_target;
              wb_inject.read = 1'b1;
              wb_inject_step = 2;
              wb_inject_wait = 0;
            end
          end
          default: begin
            wb_inject_wait++;
            if (wb_inject_wait >= SCRUB_LANE_LATENCY &&
                !wb_walked(wb_inject_target.memory, wb_inject_target.bank)) begin
              wb_inject = wb_inject_target;
              wb_inject.write = 1'b1;
              wb_inject_step = 0;
              if (wb_inject_target.lane == '0) begin
                wb_pick = wb_planted_count % WB_PLANTED;
                wb_planted_bank[wb_pick] = wb_inject_target.bank;
                wb_planted_memory[wb_pick] = wb_inject_target.memory;
                wb_planted_address[wb_pick] = wb_inject_target.address;
                wb_planted_count++;
              end
            end
          end
        endcase

        // Sweep free memories of each bank, often at a planted word, and flush at times
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!(wb_claimed && wb_claim_bank == bank_t'(b)) &&
              !(wb_inject_busy && wb_inject_target.bank == bank_t'(b))) begin
            for (int part = 0; part < 2; part++) begin
              wb_memory = (part == 0) ? memory_t'(MEMORY_LEAF) :
                  memory_t'($urandom_range(DEPTH - 1));
              wb_address = wb_word(wb_memory);
              if (wb_planted_count > 0 && chance(80)) begin
                wb_pick = $urandom_range(
                    ((wb_planted_count < WB_PLANTED) ? wb_planted_count : WB_PLANTED) - 1);
                if (wb_planted_bank[wb_pick] == bank_t'(b)) begin
                  wb_memory  = wb_planted_memory[wb_pick];
                  wb_address = wb_planted_address[wb_pick];
                end
              end
              if (chance(70) && !wb_walked(wb_memory, bank_t'(b))) begin
                if (wb_memory == memory_t'(MEMORY_LEAF)) begin
                  wb_scrub[b].leaf_read = 1'b1;
                  wb_scrub[b].leaf_address = wb_address;
                end else if (!wb_scrub[b].node_read) begin
                  wb_scrub[b].node_read = 1'b1;
                  wb_scrub[b].node_level = LEVEL_W'(wb_memory);
                  wb_scrub[b].node_address = NODE_ADDR_W'(wb_address);
                end
              end
            end
            if (chance(1) && chance(50)) begin
              wb_scrub[b].flush = 1'b1;
            end
          end
        end
      end

      // Shift the walk history, cleared in reset
      for (int i = LEVEL_STAGES - 1; i > 0; i--) begin
        wb_walk_history[i] = rst_n ? wb_walk_history[i-1] : '0;
      end
      wb_walk_history[0] = rst_n ? wb_read_next : '0;
    end
  end

  // Clear the result queues with the merge
  always @(posedge clk) begin
    if (!(rst_n && run_merge)) begin
      merge_regions.delete();
      merge_banks.delete();
    end
  end

  // Count the events that the checks need to have seen
  int seen_fifo;
  int seen_merge;
  int seen_start;
  int seen_overrun;
  int seen_rejected;
  int seen_framing;
  int seen_swap;
  int seen_refused;
  int seen_fence;
  int seen_unfence;
  int seen_auto_fence[NUM_ENGINES];
  int seen_fence_refused;
  int seen_half_rate_overrun;
  int seen_half_rate_start;
  int seen_copy_rejected;
  int seen_engines_busy;
  int seen_engine_idle;
  int seen_both_busy;
  int seen_bank_idle;
  int seen_pair_start;
  int seen_ch2_masked;
  int seen_ch2_last_masked;
  int seen_ch2_changed;
  int seen_ingest_matched;
  int seen_decision;
  int seen_decide_bucket;
  int seen_decide_none;
  int seen_decide_matched;
  int seen_sent;
  int seen_dropped;
  int seen_read;
  int seen_write;
  int seen_model_write;
  int seen_background_write;
  int seen_held_write;
  int seen_fence_request;
  int seen_refused_clear;
  int seen_hist_read;
  int seen_csr_hist_held;
  int seen_inject_start;
  int seen_scrub_filtered;
  int seen_load_end;
  int seen_banks_start;
  int seen_banks_swap;
  int seen_banks_done;
  int seen_banks_error;
  int seen_banks_background_done;
  int seen_banks_waited;
  int seen_banks_drained;
  int seen_banks_shared_write;
  int seen_banks_shared_readback;
  int seen_wb_walk;
  int seen_wb_node_writeback;
  int seen_wb_leaf_writeback;
  int seen_wb_full;
  int seen_wb_flush_drop;
  int seen_wb_walk_held;
  int seen_wb_ue;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_fifo += int'(u_fifo3.watch_leave) + int'(u_fifo4.watch_leave);
      seen_merge += int'(u_merge.event_valid);
      seen_start += int'(|u_ingest.start);
      seen_overrun += int'(u_ingest.count_overrun);
      seen_rejected += int'(u_ingest.count_rejected);
      seen_framing += int'(u_ingest.count_framing);
      seen_swap += int'(u_ingest.swap_done);
      seen_refused += int'(u_ingest.swap_refused);
      seen_fence += int'(u_ingest.ref_software_grant && u_ingest.request_value_r != '0);
      seen_unfence += int'(u_ingest.ref_software_grant && u_ingest.request_value_r == '0);
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        seen_auto_fence[engine] += int'(u_ingest.fence_auto_done &&
                                        u_ingest.fence_auto_engine == 1'(engine));
      end
      seen_fence_refused += int'(u_ingest.fence_refused);
      seen_half_rate_overrun += int'(u_ingest.ref_overrun &&
                                     u_ingest.since_first_r == u_ingest.SINCE_FULL);
      seen_half_rate_start += int'(u_ingest.start_any && u_ingest.fenced != '0 &&
                                   u_ingest.start == u_ingest.last_start_r);
      seen_copy_rejected += int'(u_ingest.ref_rejected && !u_ingest.blocked_now);
      seen_pair_start += int'(u_ingest.pair_start);
      seen_ch2_masked += int'(u_ingest.ref_beat_write && u_ingest.ref_masked);
      seen_ch2_last_masked += int'(u_ingest.start_any && u_ingest.stage_we == '0);
      seen_ch2_changed += int'(u_ingest.ref_beat_write && !u_ingest.first_beat &&
                               (u_ingest.ref_ch2_event_r != ingest_ch2_enable ||
                                u_ingest.ref_ch2_beat_r != ingest_ch2_beat));
      seen_ingest_matched += int'(u_ingest.meta_valid && u_ingest.meta.matched);
      seen_engines_busy += int'(inflight_engine_busy == '1);
      seen_engine_idle += $countones(inflight_engine_busy_r & ~inflight_engine_busy);
      seen_both_busy += int'(inflight_busy == '1);
      seen_bank_idle += $countones(inflight_busy_r & ~inflight_busy);
      seen_decision += int'(u_decide.decision_valid);
      seen_decide_bucket += int'(u_decide.decision_valid && !u_decide.decision.target.none);
      seen_decide_none += int'(u_decide.decision_valid && u_decide.decision.target.none &&
                               u_decide.class_en_out != '0);
      seen_decide_matched += int'(u_decide.decision_valid && u_decide.decision.matched);
      seen_sent += int'(u_rec.count_sent);
      seen_dropped += int'(u_rec.count_dropped);
      seen_read += int'(csr_rvalid && csr_rready);
      seen_write += int'(csr_bvalid && csr_bready);
      seen_model_write += int'(u_load.load_we);
      seen_background_write += int'(u_load.load_we && u_load.shadow_r);
      seen_held_write += int'(u_csr.held_r && u_csr.write_waiting && !u_csr.write_held);
      seen_fence_request += int'(u_csr.fence_write);
      seen_refused_clear += int'(csr_fence_refused && u_csr.commit &&
                                 u_csr.write_address == oph_csr_pkg::OFFSET_FENCE_STATUS &&
                                 u_csr.write_bits[oph_csr_pkg::FENCE_STATUS_REFUSED]);
      seen_hist_read += int'(csr_rvalid && csr_rready && u_csr.read_hist_r);
      seen_csr_hist_held += int'(u_csr.hist_hold_r && u_csr.hist_write);
      seen_inject_start += int'(u_csr.inject_start != '0);
      seen_scrub_filtered += $countones(csr_scrub_report_valid & ~u_csr.scrub_logged);
      seen_load_end += int'((u_load.done || u_load.error) && u_load.busy_r);
      seen_banks_start += int'(u_banks.start_any);
      seen_banks_swap += int'(u_banks.swap_done);
      seen_banks_done += int'(u_banks.done);
      seen_banks_error += int'(u_banks.error);
      seen_banks_background_done += int'(u_banks.done && u_banks.shadow);
      seen_banks_shared_write += int'(u_banks.load_we && u_banks.bank_busy[!u_banks.load_bank]);
      seen_banks_shared_readback +=
          int'(u_banks.readback_open_r && u_banks.bank_busy[!u_banks.load_bank]);
      if (u_banks.waiting) begin
        banks_waited = 1'b1;
      end
      if (u_banks.draining) begin
        banks_drained = 1'b1;
      end
      if (u_banks.load_clear && banks_waited) begin
        seen_banks_waited++;
      end
      if (u_banks.load_clear && banks_drained) begin
        seen_banks_drained++;
      end
    end
    if (!rst_n || u_banks.load_clear) begin
      banks_waited  = 1'b0;
      banks_drained = 1'b0;
    end
  end

  always @(posedge clk) begin
    inflight_busy_r <= inflight_busy;
    inflight_engine_busy_r <= inflight_engine_busy;
  end

  always @(posedge clk) begin
    if (rst_n && run_writeback) begin
      seen_wb_walk += $countones(u_writeback.node_walk_r) + $countones(u_writeback.leaf_walk_r);
      seen_wb_node_writeback += $countones(u_writeback.node_writeback_any);
      seen_wb_leaf_writeback += $countones(u_writeback.leaf_writeback);
      for (int b = 0; b < NUM_BANKS; b++) begin
        seen_wb_full += int'(u_writeback.node_take[b] && !u_writeback.node_room[b]) +
            int'(u_writeback.leaf_take[b] && !u_writeback.leaf_room[b]);
        seen_wb_flush_drop += int'(wb_scrub[b].flush &&
                                   (u_writeback.node_pending[b] != '0 ||
                                    u_writeback.leaf_pending[b] != '0));
        seen_wb_walk_held += int'(u_writeback.leaf_walk[b] && u_writeback.leaf_pending[b] != '0) +
            int'(u_writeback.node_pending[b] != '0 &&
                 u_writeback.node_walk[u_writeback.node_head[b].level][b]);
        seen_wb_ue += int'(u_writeback.scrub_result[b].node_status == ECC_UNCORRECTABLE) +
            int'(u_writeback.scrub_result[b].leaf_status == ECC_UNCORRECTABLE);
      end
    end
  end

  // Require a minimum of each checked event
  // Histogram events seen
  int seen_hist_binned;
  int seen_hist_refused;
  int seen_hist_clear;
  int seen_hist_held;
  int seen_hist_held_commit;
  int seen_hist_sweep;
  int seen_hist_bin_read;

  always @(posedge clk) begin
    if (rst_n && run_hist) begin
      seen_hist_binned += int'(u_hist.pending_r[HIST_UPDATE_CYCLES] && u_hist.ram_writes != '0);
      seen_hist_refused += int'(u_hist.u_hist.refuse);
      seen_hist_clear += int'(u_hist.write_clear);
      seen_hist_held += int'(hist_write_hold);
      seen_hist_held_commit += int'(u_hist.write_ctrl && u_hist.write_stops && u_hist.hold_r != '0);
      seen_hist_sweep += int'(u_hist.sweep_end_r && u_hist.watch_written_r);
      seen_hist_bin_read += int'(hist_read_valid && u_hist.host_read_done_r);
    end
  end

  task automatic expect_seen(input string what, input int count, input int minimum);
    $display("formal: %s seen %0d times", what, count);
    if (count < minimum) begin
      $error("formal: %s seen %0d times, at least %0d needed", what, count, minimum);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "formal_fifo";
    void'($urandom(seed));
    run_fifo = (test_name == "formal_fifo");
    run_merge = (test_name == "formal_merge");
    run_ingest = (test_name == "formal_ingest");
    run_decide = (test_name == "formal_decide");
    run_rec = (test_name == "formal_rec");
    run_csr = (test_name == "formal_csr");
    run_load = (test_name == "formal_load");
    run_inflight = (test_name == "formal_inflight");
    run_banks = (test_name == "formal_banks");
    run_writeback = (test_name == "formal_writeback");
    run_hist = (test_name == "formal_hist");
    if (!(run_fifo || run_merge || run_ingest || run_decide || run_rec || run_csr ||
          run_load || run_inflight || run_banks || run_writeback || run_hist)) begin
      $fatal(1, "unknown test %s", test_name);
    end
    run_cycles = run_banks ? BANKS_CYCLES : CYCLES;
    $display("formal: test %s, seed %0d, %0d cycles", test_name, seed, run_cycles);

    // Idle inputs for the first edges
    ingest_beats_left = 0;
    ingest_load_request = 1'b0;
    ingest_bank_valid = '1;
    ingest_copy_valid = '1;
    ingest_engine_bank_ue = '0;
    ingest_fence_wait = 0;
    ingest_fence_auto = 1'b0;
    ingest_stream_percent = 90;
    ingest_load_busy = 1'b0;
    ingest_request_wait = 0;
    ingest_ch2_enable = 1'b0;
    ingest_ch2_beat = '0;
    ingest_pair_matched = 1'b0;
    inflight_percent = 50;
    inflight_bank_percent = 50;
    rec_ready_percent = 95;
    rec_decision_percent = 100;
    hist_decision_percent = 30;
    hist_decision_valid = 1'b0;
    hist_decision = '0;
    hist_class_en = '0;
    hist_write_pending = 1'b0;
    hist_write_try = 1'b0;
    hist_write_address = '0;
    hist_write_data = '0;
    hist_write_strobe = '0;
    hist_read = 1'b0;
    hist_read_address = '0;
    hist_watch_class = '0;
    hist_watch_address = '0;
    csr_awvalid = 1'b0;
    csr_wvalid = 1'b0;
    csr_arvalid = 1'b0;
    load_beat = 0;
    load_readback_wait = 0;
    load_active_bank = 1'b0;
    load_swap_armed = 1'b0;
    load_fenced = '0;
    csr_fenced = '0;
    csr_refusal_turn = 1'b1;
    csr_copy_valid = '1;
    csr_readback_failed = '0;
    banks_fence_wait = 0;
    banks_fence_auto = 1'b0;
    banks_engine_bank_ue = '0;
    load_bank_busy = '0;
    csr_active_bank = 1'b0;
    csr_bank_busy = '0;
    csr_load_claim = '0;
    decide_class_en = '1;
    decide_thresh = '0;
    decide_code = '0;
    decide_limit_map = {(NUM_BANKS * NUM_REGIONS) {limit_map_reset()}};
    banks_beats_left = 0;
    banks_request_wait = 0;
    banks_start_wait = 0;
    banks_arm_wait = 0;
    banks_image_beat = 0;
    banks_readback_wait = 0;
    banks_crc = '1;
    banks_fault = FAULT_NONE;
    banks_waited = 1'b0;
    banks_drained = 1'b0;
    wb_fill = 0;
    wb_walk_percent = 50;
    wb_walk_bank = 1'b0;
    wb_claimed = 1'b0;
    wb_claim_bank = 1'b0;
    wb_claim_left = 0;
    wb_inject_step = 0;
    wb_inject_wait = 0;
    wb_inject_target = '0;
    wb_planted_count = 0;
    wb_read_next = '0;
    wb_read_bank = '0;
    wb_issue_slot = '0;
    wb_feature = '0;
    wb_leaf_read_next = 1'b0;
    wb_leaf_read_bank = 1'b0;
    wb_load_bank = 1'b0;
    wb_node_write = 1'b0;
    wb_node_read = 1'b0;
    wb_node_level = '0;
    wb_node_addr = '0;
    wb_node_data = '0;
    wb_leaf_write = 1'b0;
    wb_leaf_read = 1'b0;
    wb_leaf_addr = '0;
    wb_leaf_data = '0;
    wb_scrub = '0;
    wb_inject = '0;

    // Reset, run, reset again in mid-traffic and run on
    // Reset moves on the falling edge, so that the units and the assertions'
    // disable conditions see the same value at every rising edge.
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      if (cycle == run_cycles / 2) begin
        $display("formal: reset in mid-traffic at cycle %0d", cycle);
        rst_n = 1'b0;
      end else if (cycle == run_cycles / 2 + 3) begin
        rst_n = 1'b1;
      end
      if (cycle % 5000 == 0) begin
        $display("formal: cycle %0d", cycle);
      end
    end

    // Check that the properties were exercised
    if (run_fifo) expect_seen("watched FIFO entry leaving", seen_fifo, 100);
    if (run_merge) expect_seen("merged event", seen_merge, 1000);
    if (run_ingest) begin
      expect_seen("start", seen_start, 300);
      expect_seen("overrun", seen_overrun, 10);
      expect_seen("rejected event", seen_rejected, 10);
      expect_seen("framing error", seen_framing, 10);
      expect_seen("swap", seen_swap, 10);
      expect_seen("refused swap request", seen_refused, 10);
      expect_seen("software fence", seen_fence, 20);
      expect_seen("unfence", seen_unfence, 20);
      expect_seen("automatic fence of engine 0", seen_auto_fence[0], 5);
      expect_seen("automatic fence of engine 1", seen_auto_fence[1], 5);
      expect_seen("refused fence request", seen_fence_refused, 20);
      expect_seen("half-rate overrun", seen_half_rate_overrun, 20);
      expect_seen("two starts in a row on one engine", seen_half_rate_start, 50);
      expect_seen("event rejected for its engine's copy", seen_copy_rejected, 10);
      expect_seen("match start", seen_pair_start, 300);
      expect_seen("beat left to the second channel", seen_ch2_masked, 300);
      expect_seen("start without an eighth staging write", seen_ch2_last_masked, 20);
      expect_seen("beat after a CH2_CTRL change within its event", seen_ch2_changed, 50);
      expect_seen("matched event", seen_ingest_matched, 100);
    end
    if (run_decide) begin
      expect_seen("decision", seen_decision, 1000);
      expect_seen("decision mapped to a bucket", seen_decide_bucket, 300);
      expect_seen("decision of a class mapped to no bucket", seen_decide_none, 300);
      expect_seen("matched decision", seen_decide_matched, 300);
    end
    if (run_inflight) begin
      expect_seen("cycle with both banks busy", seen_both_busy, 100);
      expect_seen("bank going idle", seen_bank_idle, 50);
      expect_seen("cycle with both engines busy", seen_engines_busy, 100);
      expect_seen("engine going idle", seen_engine_idle, 50);
    end
    if (run_rec) begin
      expect_seen("record sent", seen_sent, 300);
      expect_seen("record dropped", seen_dropped, 10);
    end
    if (run_csr) begin
      expect_seen("read response", seen_read, 300);
      expect_seen("write response", seen_write, 300);
      expect_seen("held write answered", seen_held_write, 10);
      expect_seen("fence request", seen_fence_request, 20);
      expect_seen("refused fence in the cycle of its clear", seen_refused_clear, 5);
      expect_seen("histogram read answered", seen_hist_read, 50);
      expect_seen("histogram write answered after a hold", seen_csr_hist_held, 20);
      expect_seen("counter increment at the limit", u_csr.limits_seen, 1000);
      expect_seen("counter clear with an increment at the limit", u_csr.limit_clears_seen, 5);
      expect_seen("counter passing its limit by more than one", u_csr.multi_limits_seen, 5);
      expect_seen("injection started", seen_inject_start, 20);
      expect_seen("scrub UE of a marked bank left out of the log", seen_scrub_filtered, 20);
    end

    if (run_banks) begin
      expect_seen("event started", seen_banks_start, 5000);
      expect_seen("swap", seen_banks_swap, 10);
      expect_seen("load done", seen_banks_done, 20);
      expect_seen("background load done", seen_banks_background_done, 15);
      expect_seen("load error", seen_banks_error, 3);
      expect_seen("background load that waited for its bank", seen_banks_waited, 5);
      expect_seen("direct load that drained events", seen_banks_drained, 3);
      expect_seen("write with the other bank's events in flight", seen_banks_shared_write, 50000);
      expect_seen("readback with the other bank's events in flight", seen_banks_shared_readback,
                  300);
    end

    if (run_writeback) begin
      expect_seen("walk read", seen_wb_walk, 20000);
      expect_seen("node write-back", seen_wb_node_writeback, 200);
      expect_seen("leaf write-back", seen_wb_leaf_writeback, 200);
      expect_seen("CE with a full queue", seen_wb_full, 20);
      expect_seen("flush with queued write-backs", seen_wb_flush_drop, 10);
      expect_seen("write-back held by a walk read", seen_wb_walk_held, 50);
      expect_seen("UE found by a sweep read", seen_wb_ue, 50);
    end

    if (run_load) begin
      expect_seen("model write", seen_model_write, 1000);
      expect_seen("background model write", seen_background_write, 300);
      expect_seen("load end", seen_load_end, 2);
    end

    if (run_hist) begin
      expect_seen("binned event written", seen_hist_binned, 300);
      expect_seen("event refused at a full bin or count", seen_hist_refused, 10);
      expect_seen("clear committed", seen_hist_clear, 50);
      expect_seen("cycle with a held write", seen_hist_held, 50);
      expect_seen("disable or clear committed after a hold", seen_hist_held_commit, 5);
      expect_seen("sweep ended with the watched word written", seen_hist_sweep, 30);
      expect_seen("bin read answered from a memory", seen_hist_bin_read, 1000);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
