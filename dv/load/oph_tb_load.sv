// Loader unit testbench

module oph_tb_load
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
);

  localparam int DATA_W = load_data_width(NUM_LANES);
  localparam int NODE_PARTS = node_vector_beats(NUM_LANES);
  localparam int LEAF_PARTS = leaf_vector_beats(NUM_LANES);
  localparam int BURSTS = image_bursts(NUM_LANES);
  localparam int PADDED_BEATS = BURSTS * AXI_BURST_BEATS;
  localparam int DRAM_LATENCY = 300;
  localparam int LOAD_CYCLES_LIMIT = 24000;
  localparam int END_WAIT_CYCLES = 60000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DRAIN_CYCLES = LATENCY + EVENT_SLOT_CYCLES;
  localparam int MAX_PRINTS = 10;
  localparam int RELEASE_DELAY_MAX = 30;

  // Beats ahead of the node vectors
  localparam int TAG_FIRST_BEAT = 1 + BIAS_BEATS;
  localparam int NODE_FIRST_BEAT = TAG_FIRST_BEAT + NUM_LANES;
  localparam int LEAF_FIRST_BEAT = NODE_FIRST_BEAT + NODE_WORDS_TOTAL * NODE_PARTS;

  // Entries of params.hex
  localparam int PARAM_CRC = 0;
  localparam int PARAM_BEATS = 1;
  localparam int PARAM_BASE_LO = 2;
  localparam int PARAM_BASE_HI = 3;
  localparam int PARAM_ERROR_BURST = 4;
  localparam int PARAM_READBACK_DELAY = 5;
  localparam int PARAM_MISMATCH = 6;
  localparam int PARAM_ECC = 7;
  localparam int PARAM_CORRUPT_BEAT = 8;
  localparam int PARAM_COUNT = 9;

  // Register offsets and fields, as in the register map
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] REG_LOAD_ADDR_LO = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] REG_LOAD_ADDR_HI = 12'h024;
  localparam logic [CSR_ADDR_W-1:0] REG_LOAD_CTRL = 12'h028;
  localparam logic [CSR_ADDR_W-1:0] REG_LOAD_STATUS = 12'h02C;
  localparam logic [CSR_DATA_W-1:0] STATUS_MODEL_VALID = 32'h0000_0001;
  localparam logic [CSR_DATA_W-1:0] STATUS_LOAD_BUSY = 32'h0000_0002;
  localparam logic [CSR_DATA_W-1:0] STATUS_INGEST_CLOSED = 32'h0000_0004;
  localparam logic [CSR_DATA_W-1:0] STATUS_ACTIVE_BANK = 32'h0000_0008;
  localparam int STATUS_BANK_VALID_SHIFT = 4;
  localparam logic [CSR_DATA_W-1:0] LOAD_CTRL_START = 32'h0000_0001;
  localparam logic [CSR_DATA_W-1:0] LOAD_CTRL_SHADOW = 32'h0000_0002;
  localparam logic [CSR_DATA_W-1:0] LOAD_STATUS_DONE = 32'h0000_0100;
  localparam logic [CSR_DATA_W-1:0] LOAD_STATUS_ERROR = 32'h0000_0200;
  localparam logic [CSR_DATA_W-1:0] LOAD_STATUS_BANK = 32'h0000_1000;
  localparam logic [CSR_DATA_W-1:0] LOAD_STATUS_START_IGNORED = 32'h0001_0000;

  // Clock and reset
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Loader ports
  logic                             start;
  logic                             start_shadow;
  logic           [ AXI_ADDR_W-1:0] start_addr;
  logic                             dut_start;
  logic                             dut_shadow;
  logic           [ AXI_ADDR_W-1:0] dut_addr;
  logic                             load_request;
  logic                             ingest_closed;
  logic                             pipe_idle;
  bank_t                            active_bank;
  logic                             swap_armed;
  logic           [  NUM_BANKS-1:0] bank_busy;
  logic           [  NUM_BANKS-1:0] bank_valid;
  bank_t                            load_bank;
  logic                             busy;
  logic                             done;
  logic                             error;
  load_error_e                      error_code;
  logic           [           31:0] crc;
  logic           [           31:0] cycles;
  logic                             start_ignored;
  logic                             arvalid;
  logic                             arready;
  logic           [   AXI_ID_W-1:0] arid;
  logic           [ AXI_ADDR_W-1:0] araddr;
  logic           [            7:0] arlen;
  logic           [            2:0] arsize;
  logic           [            1:0] arburst;
  logic                             rvalid;
  logic                             rready;
  logic           [   AXI_ID_W-1:0] rid;
  logic           [ AXI_DATA_W-1:0] rdata;
  logic           [            1:0] rresp;
  logic                             rlast;
  logic                             load_clear;
  logic                             load_we;
  load_section_e                    load_section;
  logic           [    LEVEL_W-1:0] load_level;
  model_addr_t                      load_addr;
  logic           [     DATA_W-1:0] load_data;
  logic                             readback_start;
  logic           [NUM_ENGINES-1:0] readback_done;
  logic           [NUM_ENGINES-1:0] readback_mismatch;
  logic           [NUM_ENGINES-1:0] readback_ecc_err;
  logic           [  NUM_BANKS-1:0] load_claim;
  logic           [  NUM_BANKS-1:0] scrub_released;
  logic           [  NUM_BANKS-1:0] engine_released     [NUM_ENGINES];
  logic           [  NUM_BANKS-1:0] engine_granted      [NUM_ENGINES];
  logic           [  NUM_BANKS-1:0] granted;
  engine_mask_t                     fenced;
  engine_banks_t                    copy_valid;
  engine_mask_t                     readback_failed;

  // Register block ports
  logic                             csr_awvalid;
  logic                             csr_awready;
  logic           [ CSR_ADDR_W-1:0] csr_awaddr;
  logic                             csr_wvalid;
  logic                             csr_wready;
  logic           [ CSR_DATA_W-1:0] csr_wdata;
  logic           [            3:0] csr_wstrb;
  logic                             csr_bvalid;
  logic           [            1:0] csr_bresp;
  logic                             csr_arvalid;
  logic                             csr_arready;
  logic           [ CSR_ADDR_W-1:0] csr_araddr;
  logic                             csr_rvalid;
  logic           [ CSR_DATA_W-1:0] csr_rdata;
  logic           [            1:0] csr_rresp;
  logic                             csr_load_start;
  logic                             csr_load_shadow;
  logic           [ AXI_ADDR_W-1:0] csr_load_addr;
  ecc_report_t                      csr_ue              [     NUM_ENGINES];
  ecc_report_t                      csr_ce              [     NUM_ENGINES];
  scrub_report_t                    csr_scrub_report    [     NUM_ENGINES];

  // Testbench controls
  logic           [ AXI_ADDR_W-1:0] base;
  int                               error_burst;
  int                               ar_stall_percent;
  int                               r_gap_percent;
  int                               readback_delay;
  logic           [NUM_ENGINES-1:0] mismatch_flags;
  logic           [NUM_ENGINES-1:0] ecc_flags;
  int                               release_delay       [NUM_ENGINES];
  int                               release_lag;
  bit                               restart_at_end;
  bit                               restart_shadow;
  int                               closed_delay;
  int                               idle_hold;
  bit                               idle_force_low;
  longint                           busy_until          [       NUM_BANKS];
  longint                           tick;
  bit                               busy_always         [       NUM_BANKS];
  int                               outstanding;
  int                               max_outstanding;
  int                               bursts_issued;

  // Expected values
  logic           [           31:0] params              [     PARAM_COUNT];
  logic           [ AXI_DATA_W-1:0] exp_bias            [      BIAS_BEATS];
  logic           [ AXI_DATA_W-1:0] exp_tag             [       NUM_LANES];
  logic           [     DATA_W-1:0] exp_node            [NODE_WORDS_TOTAL];
  logic           [     DATA_W-1:0] exp_leaf            [      LEAF_WORDS];

  string                            test;
  string                            dir;
  int                               seed;
  int                               failures;

  // Starts come from the testbench, from LOAD_CTRL writes or at the end of a load
  logic restart;

  assign restart    = restart_at_end && (done || error);
  assign dut_start  = start || csr_load_start || restart;
  assign dut_shadow = start ? start_shadow : restart ? restart_shadow : csr_load_shadow;
  assign dut_addr   = (start || restart) ? start_addr : csr_load_addr;

  oph_load #(
    .NUM_LANES(NUM_LANES)
  ) u_dut (
    .i_clk                (clk),
    .i_rst_n              (rst_n),
    .i_start              (dut_start),
    .i_start_shadow       (dut_shadow),
    .i_start_addr         (dut_addr),
    .o_load_request       (load_request),
    .i_ingest_closed      (ingest_closed),
    .i_pipe_idle          (pipe_idle),
    .i_active_bank        (active_bank),
    .i_swap_armed         (swap_armed),
    .i_bank_busy          (bank_busy),
    .o_bank_valid         (bank_valid),
    .o_load_bank          (load_bank),
    .o_busy               (busy),
    .o_done               (done),
    .o_error              (error),
    .o_error_code         (error_code),
    .o_crc                (crc),
    .o_cycles             (cycles),
    .o_start_ignored      (start_ignored),
    .o_dram_arvalid       (arvalid),
    .i_dram_arready       (arready),
    .o_dram_arid          (arid),
    .o_dram_araddr        (araddr),
    .o_dram_arlen         (arlen),
    .o_dram_arsize        (arsize),
    .o_dram_arburst       (arburst),
    .i_dram_rvalid        (rvalid),
    .o_dram_rready        (rready),
    .i_dram_rid           (rid),
    .i_dram_rdata         (rdata),
    .i_dram_rresp         (rresp),
    .i_dram_rlast         (rlast),
    .o_load_clear         (load_clear),
    .o_load_we            (load_we),
    .o_load_section       (load_section),
    .o_load_level         (load_level),
    .o_load_addr          (load_addr),
    .o_load_data          (load_data),
    .o_readback_start     (readback_start),
    .i_fenced             (fenced),
    .o_copy_valid         (copy_valid),
    .o_readback_failed    (readback_failed),
    .i_readback_done      (readback_done),
    .i_readback_mismatch  (readback_mismatch),
    .i_readback_ecc_err   (readback_ecc_err),
    .o_load_claim         (load_claim),
    .i_scrub_released     (scrub_released)
  );

  // Register block outputs left unread
  logic                                                     unused_hold;
  logic                                                     unused_swap_seq_write;
  seq_t                                                     unused_swap_seq_data;
  logic                                                     unused_swap_arm;
  logic                                                     unused_swap_cancel;
  logic                                                     unused_irq;
  logic   [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] unused_class_en;
  score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] unused_thresh;
  code_t  [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] unused_code;
  logic                                                     unused_scrub_enable;
  logic   [                             SCRUB_INTERVAL_W-1:0] unused_scrub_interval;
  logic   [                                  NUM_ENGINES-1:0] unused_inject_start;
  inject_request_t                                          unused_inject_request;
  logic                                                     unused_inject_cancel;
  engine_banks_t                                            unused_engine_bank_ue;
  logic                                                     unused_fence_write;
  engine_mask_t                                             unused_fence_value;
  logic                                                     unused_fence_auto;
  logic                                                     unused_hist_write_pending;
  logic                                                     unused_hist_write;
  logic   [                              HIST_REG_ADDR_W-1:0] unused_hist_write_address;
  logic   [                                   CSR_DATA_W-1:0] unused_hist_write_data;
  logic   [                                 CSR_DATA_W/8-1:0] unused_hist_write_strobe;
  logic                                                     unused_hist_read;
  logic   [                              HIST_REG_ADDR_W-1:0] unused_hist_read_address;

  // Trigger limit and second channel settings, not used by the loader tests
  limit_maps_t unused_limit_map;
  bucket_mask_t unused_limit_enable;
  limit_period_t [NUM_BUCKETS-1:0] unused_limit_period;
  bucket_mask_t unused_limit_period_write;
  limit_burst_t [NUM_BUCKETS-1:0] unused_limit_burst;
  logic [CH2_SETTING_COPIES-1:0] unused_ch2_enable;
  logic [BEAT_W-1:0] unused_ch2_beat;
  ch2_tolerance_t unused_ch2_tol_x;
  ch2_tolerance_t unused_ch2_tol_y;
  ch2_age_t [CH2_SETTING_COPIES-1:0] unused_ch2_age;

  // Register block, for the LOAD_CTRL decode and the load status
  oph_csr #(
    .NUM_LANES(NUM_LANES)
  ) u_csr (
    .i_clk               (clk),
    .i_rst_n             (rst_n),
    .i_csr_awvalid       (csr_awvalid),
    .o_csr_awready       (csr_awready),
    .i_csr_awaddr        (csr_awaddr),
    .i_csr_wvalid        (csr_wvalid),
    .o_csr_wready        (csr_wready),
    .i_csr_wdata         (csr_wdata),
    .i_csr_wstrb         (csr_wstrb),
    .o_csr_bvalid        (csr_bvalid),
    .i_csr_bready        (1'b1),
    .o_csr_bresp         (csr_bresp),
    .i_csr_arvalid       (csr_arvalid),
    .o_csr_arready       (csr_arready),
    .i_csr_araddr        (csr_araddr),
    .o_csr_rvalid        (csr_rvalid),
    .i_csr_rready        (1'b1),
    .o_csr_rdata         (csr_rdata),
    .o_csr_rresp         (csr_rresp),
    .o_hold              (unused_hold),
    .o_load_start        (csr_load_start),
    .o_load_shadow       (csr_load_shadow),
    .o_load_addr         (csr_load_addr),
    .o_swap_seq_write    (unused_swap_seq_write),
    .o_swap_seq_data     (unused_swap_seq_data),
    .o_swap_arm          (unused_swap_arm),
    .o_swap_cancel       (unused_swap_cancel),
    .i_bank_valid        (bank_valid),
    .i_active_bank       (active_bank),
    .i_bank_busy         (bank_busy),
    .i_load_bank         (load_bank),
    .i_swap_armed        (swap_armed),
    .i_swap_seq          ('0),
    .i_next_seq          ('0),
    .i_swap_may_come     (1'b0),
    .i_swap_done         (1'b0),
    .i_swap_done_seq     ('0),
    .i_swap_refused      (1'b0),
    .i_load_busy         (busy),
    .i_ingest_closed     (load_request),
    .i_load_done         (done),
    .i_load_error        (error),
    .i_load_error_code   (error_code),
    .i_load_crc          (crc),
    .i_load_cycles       (cycles),
    .i_load_start_ignored(start_ignored),
    .i_count_accepted    (1'b0),
    .i_count_overrun     (1'b0),
    .i_count_rejected    (1'b0),
    .i_count_framing     (1'b0),
    .i_count_rec_sent    (1'b0),
    .i_count_rec_dropped (1'b0),
    .i_count_uncorrectable(1'b0),
    .i_count_corrected   (1'b0),
    .i_ue_valid          ('0),
    .i_ue                (csr_ue),
    .i_ce_valid          ('0),
    .i_ce                (csr_ce),
    .i_scrub_report_valid('0),
    .i_scrub_report      (csr_scrub_report),
    .i_scrub_count_ce    ('0),
    .i_scrub_count_ue    ('0),
    .i_scrub_position    ('0),
    .i_scrub_sweeps      ('0),
    .o_scrub_enable      (unused_scrub_enable),
    .o_scrub_interval    (unused_scrub_interval),
    .o_inject_start      (unused_inject_start),
    .o_inject_request    (unused_inject_request),
    .o_inject_cancel     (unused_inject_cancel),
    .i_inject_done       ('0),
    .i_inject_refused    ('0),
    .i_inject_aborted    ('0),
    .i_load_claim        (load_claim),
    .o_engine_bank_ue    (unused_engine_bank_ue),
    .o_fence_write       (unused_fence_write),
    .o_fence_value       (unused_fence_value),
    .o_fence_auto        (unused_fence_auto),
    .i_fenced            (fenced),
    .i_engine_busy       ('0),
    .i_fence_refused     (1'b0),
    .i_fence_auto_done   (1'b0),
    .i_fence_auto_engine (1'b0),
    .i_copy_valid        (copy_valid),
    .i_readback_failed   (readback_failed),
    .o_hist_write_pending(unused_hist_write_pending),
    .o_hist_write        (unused_hist_write),
    .o_hist_write_address(unused_hist_write_address),
    .o_hist_write_data   (unused_hist_write_data),
    .o_hist_write_strobe (unused_hist_write_strobe),
    .i_hist_write_hold   (1'b0),
    .o_hist_read         (unused_hist_read),
    .o_hist_read_address (unused_hist_read_address),
    .i_hist_read_valid   (1'b0),
    .i_hist_read_data    ('0),
    .o_irq               (unused_irq),
    .o_class_en          (unused_class_en),
    .o_thresh            (unused_thresh),
    .o_code              (unused_code),
    .o_limit_map         (unused_limit_map),
    .o_limit_enable      (unused_limit_enable),
    .o_limit_period      (unused_limit_period),
    .o_limit_period_write(unused_limit_period_write),
    .o_limit_burst       (unused_limit_burst),
    .i_limit_level       ('0),
    .i_count_limited     ('0),
    .o_ch2_enable        (unused_ch2_enable),
    .o_ch2_beat          (unused_ch2_beat),
    .o_ch2_tol_x         (unused_ch2_tol_x),
    .o_ch2_tol_y         (unused_ch2_tol_y),
    .o_ch2_age           (unused_ch2_age),
    .i_ch2_entries       ('0),
    .i_count_ch2_matched (1'b0),
    .i_count_ch2_missed  (1'b0),
    .i_count_ch2_expired ('0),
    .i_count_ch2_discarded(1'b0),
    .i_count_ch2_dropped (1'b0),
    .i_count_ch2_framing (1'b0)
  );

  oph_tb_load_dram #(
    .READ_LATENCY(DRAM_LATENCY),
    .MEMORY_BEATS(PADDED_BEATS)
  ) u_dram (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_base            (base),
    .i_error_burst     (error_burst),
    .i_ar_stall_percent(ar_stall_percent),
    .i_r_gap_percent   (r_gap_percent),
    .i_arvalid         (arvalid),
    .o_arready         (arready),
    .i_arid            (arid),
    .i_araddr          (araddr),
    .i_arlen           (arlen),
    .i_arsize          (arsize),
    .i_arburst         (arburst),
    .o_rvalid          (rvalid),
    .i_rready          (rready),
    .o_rid             (rid),
    .o_rdata           (rdata),
    .o_rresp           (rresp),
    .o_rlast           (rlast),
    .o_outstanding     (outstanding),
    .o_max_outstanding (max_outstanding),
    .o_bursts          (bursts_issued)
  );

  oph_tb_load_engine #(
    .NUM_LANES(NUM_LANES),
    .ENGINE_ID(0)
  ) u_engine0 (
    .i_clk                (clk),
    .i_rst_n              (rst_n),
    .i_load_clear         (load_clear),
    .i_load_we            (load_we),
    .i_load_section       (load_section),
    .i_load_level         (load_level),
    .i_load_addr          (load_addr),
    .i_load_data          (load_data),
    .i_load_bank          (load_bank),
    .i_readback_start     (readback_start),
    .i_readback_delay     (readback_delay),
    .i_mismatch           (mismatch_flags[0]),
    .i_ecc                (ecc_flags[0]),
    .i_load_claim         (load_claim),
    .i_release_delay      (release_delay[0]),
    .i_release_lag        (release_lag),
    .o_readback_done      (readback_done[0]),
    .o_readback_mismatch  (readback_mismatch[0]),
    .o_readback_ecc_err   (readback_ecc_err[0]),
    .o_scrub_released     (engine_released[0]),
    .o_granted            (engine_granted[0])
  );

  oph_tb_load_engine #(
    .NUM_LANES(NUM_LANES),
    .ENGINE_ID(1)
  ) u_engine1 (
    .i_clk                (clk),
    .i_rst_n              (rst_n),
    .i_load_clear         (load_clear),
    .i_load_we            (load_we),
    .i_load_section       (load_section),
    .i_load_level         (load_level),
    .i_load_addr          (load_addr),
    .i_load_data          (load_data),
    .i_load_bank          (load_bank),
    .i_readback_start     (readback_start),
    .i_readback_delay     (readback_delay),
    .i_mismatch           (mismatch_flags[1]),
    .i_ecc                (ecc_flags[1]),
    .i_load_claim         (load_claim),
    .i_release_delay      (release_delay[1]),
    .i_release_lag        (release_lag),
    .o_readback_done      (readback_done[1]),
    .o_readback_mismatch  (readback_mismatch[1]),
    .o_readback_ecc_err   (readback_ecc_err[1]),
    .o_scrub_released     (engine_released[1]),
    .o_granted            (engine_granted[1])
  );

  // Release a bank once both scrubbers have let it go, as the top does
  assign scrub_released = engine_released[0] & engine_released[1];
  assign granted = engine_granted[0] & engine_granted[1];

  // Report a failed check
  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  // Close the ingest a chosen number of cycles after the request
  int closed_run;

  always @(posedge clk) begin
    if (!rst_n || !load_request) begin
      closed_run <= 0;
    end else if (closed_run < closed_delay) begin
      closed_run <= closed_run + 1;
    end
  end

  assign ingest_closed = load_request && (closed_run >= closed_delay);

  // Hold the pipeline busy for a while after the ingest closes
  int idle_count;
  bit closed_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_count <= 0;
      closed_before <= 1'b0;
    end else begin
      closed_before <= ingest_closed;
      if (ingest_closed && !closed_before) begin
        idle_count <= idle_hold;
      end else if (idle_count > 0) begin
        idle_count <= idle_count - 1;
      end
    end
  end

  assign pipe_idle = (idle_count == 0) && !idle_force_low && !(ingest_closed && !closed_before
      && idle_hold > 0);

  // Model events in flight per bank
  always @(posedge clk) begin
    tick <= tick + 1;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank_busy
    assign bank_busy[bank] = busy_always[bank] || (tick < busy_until[bank]);
  end

  // Drive FENCED at fence_level, and at fence_next from the cycle whose tick is fence_tick
  engine_mask_t fence_level;
  longint       fence_tick;
  engine_mask_t fence_next;

  always @(posedge clk) begin
    fenced <= (fence_tick >= 0 && tick + 1 >= fence_tick) ? fence_next : fence_level;
  end

  // Monitor state, sampled at every rising edge
  int                 cycle;
  bit                 in_load;
  bit                 in_shadow;
  bank_t              target;
  bit                 expect_ignored;
  bit                 expect_refused;
  bank_t              refused_bank;
  int                 start_cycle;
  int                 end_cycle;
  int                 ends;
  int                 starts_seen;
  int                 ignored_starts;
  bit                 last_done;
  load_error_e        last_code;
  logic        [31:0] last_crc;
  logic        [31:0] last_cycles;
  bank_t              last_bank;
  bit                 exp_valid        [NUM_BANKS];
  bit                 clear_pending;
  bank_t              clear_bank;
  bit                 clear_seen;
  int                 clear_cycle;
  int                 closed_cycle;
  int                 idle_cycle;
  int                 bank_idle_cycle;
  int                 grant_cycle;
  bit                 stale_seen;
  int                 ready_cycle;
  int                 readback_starts;
  int                 readback_total;
  bit                 read_error_seen;
  int                 read_error_cycle;
  bit                 arvalid_before;
  bit                 request_seen;
  bit                 exp_copy         [NUM_ENGINES][NUM_BANKS];
  bit                 readback_seen;
  engine_mask_t       seen_mismatch;
  engine_mask_t       seen_ecc;
  longint             readback_tick;
  longint             end_tick;
  engine_mask_t       last_failed;
  engine_mask_t       last_fenced;
  engine_mask_t       held_failed;
  engine_mask_t       exp_failed;
  load_error_e        exp_code;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      in_load = 0;
      in_shadow = 0;
      expect_ignored = 0;
      expect_refused = 0;
      ends = 0;
      starts_seen = 0;
      ignored_starts = 0;
      readback_total = 0;
      clear_pending = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) exp_valid[bank] = 0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) exp_copy[engine][bank] = 0;
      end
      readback_seen = 0;
      held_failed = '0;
      arvalid_before = 0;
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

      // A background start drops its bank from the next cycle
      if (clear_pending) begin
        exp_valid[clear_bank] = 0;
        for (int engine = 0; engine < NUM_ENGINES; engine++) exp_copy[engine][clear_bank] = 0;
      end
      clear_pending = 0;

      // Check the pulses owed by the previous cycle
      if (start_ignored != expect_ignored) begin
        fail($sformatf(
             "cycle %0d: o_start_ignored %0b, expected %0b", cycle, start_ignored, expect_ignored));
      end
      if (start_ignored) ignored_starts++;
      expect_ignored = 0;

      // Check the end of a load
      if (done || error) begin
        if (done && error) fail($sformatf("cycle %0d: o_done and o_error together", cycle));
        if (!in_load && !expect_refused) fail($sformatf("cycle %0d: end without a load", cycle));
        if (expect_refused) begin
          if (!error || error_code != LOAD_ERR_MISALIGNED) begin
            fail($sformatf("cycle %0d: misaligned start ended with code %0d", cycle, error_code));
          end
          if (cycles != 32'd1) fail($sformatf("misaligned start took %0d cycles", cycles));
          if (load_bank != refused_bank) begin
            fail($sformatf(
                 "cycle %0d: misaligned start named bank %0d, expected %0d",
                 cycle,
                 load_bank,
                 refused_bank
                 ));
          end
        end else begin
          if (cycles != 32'(cycle - start_cycle)) begin
            fail($sformatf("cycle %0d: o_cycles %0d, started at %0d", cycle, cycles, start_cycle));
          end
          if (load_bank != target) begin
            fail($sformatf(
                 "cycle %0d: load of bank %0d ended naming bank %0d", cycle, target, load_bank));
          end
        end
        if (arvalid || outstanding != 0) begin
          fail($sformatf("cycle %0d: load ended with %0d bursts outstanding", cycle, outstanding));
        end
        // Judge the readback of each engine against FENCED of this end cycle
        exp_failed = (!expect_refused && readback_seen) ? (seen_mismatch | seen_ecc) : '0;
        if (readback_failed != exp_failed) begin
          fail($sformatf("cycle %0d: o_readback_failed %b, expected %b", cycle, readback_failed,
                         exp_failed));
        end
        if (!expect_refused && readback_seen) begin
          if ((seen_ecc & ~fenced) != '0) exp_code = LOAD_ERR_ECC;
          else if ((seen_mismatch & ~fenced) != '0) exp_code = LOAD_ERR_READBACK;
          else exp_code = LOAD_OK;
          if (error_code != exp_code || done != (exp_code == LOAD_OK)) begin
            fail($sformatf(
                 "cycle %0d: load ended %s with code %0d, expected code %0d (fenced %b, mismatch %b, ECC %b)",
                 cycle, done ? "done" : "in error", error_code, exp_code, fenced, seen_mismatch,
                 seen_ecc));
          end
        end
        if (done) begin
          exp_valid[target] = 1;
          for (int engine = 0; engine < NUM_ENGINES; engine++) begin
            exp_copy[engine][target] = !exp_failed[engine];
          end
        end
        readback_seen = 0;
        last_failed = readback_failed;
        last_fenced = fenced;
        held_failed = readback_failed;
        end_tick = tick;
        ends++;
        end_cycle = cycle;
        last_done = done;
        last_code = error_code;
        last_crc = crc;
        last_cycles = cycles;
        last_bank = load_bank;
        in_load = 0;
      end else if (expect_refused) begin
        fail($sformatf("cycle %0d: no error after a misaligned start", cycle));
      end
      expect_refused = 0;

      // Check the claim, held from the cycle after the start to the end
      if (load_claim != (in_load ? NUM_BANKS'(1) << target : '0)) begin
        fail($sformatf("cycle %0d: o_load_claim %b, expected %b", cycle, load_claim,
                       in_load ? NUM_BANKS'(1) << target : '0));
      end

      // Classify a start
      if (dut_start) begin
        starts_seen++;
        if (in_load || swap_armed) begin
          expect_ignored = 1;
          if (!in_load && busy) fail($sformatf("cycle %0d: start taken while armed", cycle));
        end else if (dut_addr[LOAD_ALIGN_BITS-1:0] != '0) begin
          expect_refused = 1;
          refused_bank   = dut_shadow ? !active_bank : active_bank;
          if (load_request) fail($sformatf("cycle %0d: misaligned start closed the ingest", cycle));
        end else begin
          in_load = 1;
          in_shadow = dut_shadow;
          target = dut_shadow ? !active_bank : active_bank;
          start_cycle = cycle;
          clear_seen = 0;
          closed_cycle = -1;
          idle_cycle = -1;
          bank_idle_cycle = -1;
          grant_cycle = -1;
          readback_starts = 0;
          read_error_seen = 0;
          request_seen = 0;
          if (in_shadow) begin
            clear_pending = 1;
            clear_bank = target;
          end
        end
      end

      // Check busy and the ingest request
      if (busy != in_load)
        fail($sformatf("cycle %0d: o_busy %0b, expected %0b", cycle, busy, in_load));
      if (load_request != (in_load && !in_shadow)) begin
        fail($sformatf(
             "cycle %0d: o_load_request %0b in a %s load",
             cycle,
             load_request,
             !in_load ? "finished" : in_shadow ? "background" : "direct"
             ));
      end
      if (load_request) request_seen = 1;

      // Track the drain of a direct load
      if (in_load && ingest_closed && closed_cycle < 0 && cycle > start_cycle) closed_cycle = cycle;
      if (in_load && pipe_idle && closed_cycle >= 0 && cycle > closed_cycle && idle_cycle < 0) begin
        idle_cycle = cycle;
      end

      // Track the events of the target bank of a background load
      if (in_load && in_shadow && cycle > start_cycle && bank_idle_cycle < 0 && !bank_busy[target])
      begin
        bank_idle_cycle = cycle;
      end

      // Track the release of the target bank by both scrubbers
      if (in_load && grant_cycle < 0 && granted[target]) grant_cycle = cycle;
      if (in_load && load_claim[target] && scrub_released[target] && !granted[target]) begin
        stale_seen = 1;
      end

      // The clear follows the later of the drain and the release
      if (load_clear) begin
        if (!in_load) fail($sformatf("cycle %0d: load clear outside a load", cycle));
        if (clear_seen) fail($sformatf("cycle %0d: second load clear", cycle));
        if (in_shadow) begin
          ready_cycle = (bank_idle_cycle > grant_cycle) ? bank_idle_cycle : grant_cycle;
          if (bank_idle_cycle < 0 || grant_cycle < 0 || cycle != ready_cycle + 1) begin
            fail($sformatf(
                 "cycle %0d: load clear, started at %0d, bank %0d idle at %0d, released at %0d",
                 cycle,
                 start_cycle,
                 target,
                 bank_idle_cycle,
                 grant_cycle
                 ));
          end
        end else begin
          ready_cycle = (idle_cycle > grant_cycle) ? idle_cycle : grant_cycle;
          if (idle_cycle < 0 || grant_cycle < 0 || cycle != ready_cycle + 1) begin
            fail($sformatf(
                 "cycle %0d: load clear, closed at %0d, idle at %0d, released at %0d",
                 cycle,
                 closed_cycle,
                 idle_cycle,
                 grant_cycle
                 ));
          end
        end
        if (bank_busy[target]) fail($sformatf("cycle %0d: load clear with bank busy", cycle));
        clear_seen = 1;
        clear_cycle = cycle;
        exp_valid[target] = 0;
        for (int engine = 0; engine < NUM_ENGINES; engine++) exp_copy[engine][target] = 0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_valid[bank] != exp_valid[bank]) begin
          fail($sformatf(
               "cycle %0d: o_bank_valid[%0d] %0b, expected %0b",
               cycle,
               bank,
               bank_valid[bank],
               exp_valid[bank]
               ));
        end
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          if (copy_valid[engine][bank] != exp_copy[engine][bank]) begin
            fail($sformatf("cycle %0d: o_copy_valid[%0d][%0d] %0b, expected %0b", cycle, engine,
                           bank, copy_valid[engine][bank], exp_copy[engine][bank]));
          end
        end
      end

      // RB_FAIL holds from one end to the next
      if (!(done || error) && readback_failed != held_failed) begin
        fail($sformatf("cycle %0d: o_readback_failed moved to %b between ends", cycle,
                       readback_failed));
      end

      // Check the bank of the load bus
      if ((load_clear || load_we || readback_start) && load_bank != target) begin
        fail($sformatf("cycle %0d: load bus on bank %0d, expected %0d", cycle, load_bank, target));
      end
      if ((load_we || readback_start) && bank_busy[target]) begin
        fail($sformatf("cycle %0d: bank %0d written with events in flight", cycle, target));
      end
      if ((load_clear || load_we || readback_start) && !granted[target]) begin
        fail($sformatf("cycle %0d: bank %0d written before its release", cycle, target));
      end

      // Check the read address channel
      if (arvalid && !clear_seen) fail($sformatf("cycle %0d: read before the drain", cycle));
      if (arvalid && !arvalid_before && read_error_seen && cycle > read_error_cycle + 1) begin
        fail($sformatf(
             "cycle %0d: read request after the read error at %0d", cycle, read_error_cycle));
      end
      arvalid_before = arvalid && !arready;
      if (rvalid && rready && rresp != 2'b00 && !read_error_seen) begin
        read_error_seen  = 1;
        read_error_cycle = cycle;
      end

      // Check the readback handshake
      if (readback_start) begin
        if (!in_load || !clear_seen) fail($sformatf("cycle %0d: stray readback start", cycle));
        readback_starts++;
        readback_total++;
        readback_tick = tick;
      end

      // Keep what each engine's readback reported
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (readback_done[engine]) begin
          seen_mismatch[engine] = readback_mismatch[engine];
          seen_ecc[engine] = readback_ecc_err[engine];
        end
      end
      if (readback_done != '0) readback_seen = 1;
      if (readback_done != '0 && readback_starts == 0) begin
        fail($sformatf("cycle %0d: readback done without a start", cycle));
      end
    end
  end

  // Drive a start pulse
  task automatic pulse_start(input logic [AXI_ADDR_W-1:0] address, input bit shadow = 0);
    @(posedge clk);
    start <= 1'b1;
    start_shadow <= shadow;
    start_addr <= address;
    @(posedge clk);
    start <= 1'b0;
    start_shadow <= 1'b0;
  endtask

  // Wait for the end of the current load
  task automatic wait_end(input int ends_before);
    int waited;
    waited = 0;
    while (ends == ends_before) begin
      @(posedge clk);
      waited++;
      if (waited > END_WAIT_CYCLES) $fatal(1, "no end of load after %0d cycles", waited);
    end
  endtask

  // Check how a load ended
  task automatic check_end(input logic [AXI_ADDR_W-1:0] address, input bit shadow,
                           input load_error_e expected, input bit check_crc);
    $display("[%0d] %s load of bank %0d at 0x%010h ended: %s code %0d, CRC 0x%08h, %0d cycles",
             cycle, shadow ? "background" : "direct", last_bank, address,
             last_done ? "done" : "error", last_code, last_crc, last_cycles);
    if (last_code != expected) fail($sformatf("error code %0d, expected %0d", last_code, expected));
    if (last_done != (expected == LOAD_OK)) fail("wrong end pulse");
    if (check_crc && last_crc != params[PARAM_CRC]) begin
      fail($sformatf("CRC 0x%08h, expected 0x%08h", last_crc, params[PARAM_CRC]));
    end
  endtask

  // Run one load and check how it ended
  task automatic run_load(input logic [AXI_ADDR_W-1:0] address, input load_error_e expected,
                          input bit check_crc, input bit shadow = 0);
    int ends_before;
    ends_before = ends;
    u_dram.clear_stats();
    pulse_start(address, shadow);
    wait_end(ends_before);
    check_end(address, shadow, expected, check_crc);
    if (ends != ends_before + 1) fail($sformatf("%0d ends for one load", ends - ends_before));
  endtask

  // Write a register and wait for its response
  task automatic csr_write(input logic [CSR_ADDR_W-1:0] address, input logic [CSR_DATA_W-1:0] data,
                           input logic [3:0] strobe = 4'hF);
    bit address_done;
    bit data_done;
    address_done = 0;
    data_done = 0;
    @(posedge clk);
    csr_awvalid <= 1'b1;
    csr_awaddr  <= address;
    csr_wvalid  <= 1'b1;
    csr_wdata   <= data;
    csr_wstrb   <= strobe;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (csr_awvalid && csr_awready) begin
        address_done = 1;
        csr_awvalid <= 1'b0;
      end
      if (csr_wvalid && csr_wready) begin
        data_done = 1;
        csr_wvalid <= 1'b0;
      end
    end
    while (!csr_bvalid) @(posedge clk);
    if (csr_bresp != 2'b00) fail($sformatf("write of 0x%03h answered %0d", address, csr_bresp));
  endtask

  // Read a register
  task automatic csr_read(input logic [CSR_ADDR_W-1:0] address, output logic [CSR_DATA_W-1:0] data);
    @(posedge clk);
    csr_arvalid <= 1'b1;
    csr_araddr  <= address;
    do @(posedge clk); while (!csr_arready);
    csr_arvalid <= 1'b0;
    while (!csr_rvalid) @(posedge clk);
    data = csr_rdata;
    if (csr_rresp != 2'b00) fail($sformatf("read of 0x%03h answered %0d", address, csr_rresp));
  endtask

  // Read a register and compare the bits under a mask
  task automatic csr_expect(input string name, input logic [CSR_ADDR_W-1:0] address,
                            input logic [CSR_DATA_W-1:0] mask,
                            input logic [CSR_DATA_W-1:0] expected);
    logic [CSR_DATA_W-1:0] value;
    csr_read(address, value);
    if ((value & mask) != expected) begin
      fail($sformatf(
           "%s 0x%08h under mask 0x%08h, expected 0x%08h", name, value & mask, mask, expected));
    end
  endtask

  // Last image beat of each load bus write
  function automatic int bias_beat(input int index);
    return 1 + index;
  endfunction

  function automatic int tag_beat(input int lane);
    return TAG_FIRST_BEAT + lane;
  endfunction

  function automatic int node_beat(input int vector);
    return NODE_FIRST_BEAT + vector * NODE_PARTS + NODE_PARTS - 1;
  endfunction

  function automatic int leaf_beat(input int vector);
    return LEAF_FIRST_BEAT + vector * LEAF_PARTS + LEAF_PARTS - 1;
  endfunction

  // Check one entry of both engines: written once with the expected data when
  // its last beat came before the first bad beat, not written otherwise
  function automatic void check_entry(
    input string name, input int index, input int last_beat, input int first_bad_beat,
    input int count0, input int count1, input logic [DATA_W-1:0] data0,
    input logic [DATA_W-1:0] data1, input logic [DATA_W-1:0] expected, inout int prints);
    bit owed;
    owed = last_beat < first_bad_beat;
    if (count0 != (owed ? 1 : 0) || count1 != count0) begin
      if (prints++ < MAX_PRINTS) begin
        fail($sformatf(
             "%s %0d: written %0d and %0d times, expected %0d",
             name,
             index,
             count0,
             count1,
             owed ? 1 : 0
             ));
      end else failures++;
    end else if (owed && (data0 !== expected || data1 !== expected)) begin
      if (prints++ < MAX_PRINTS) begin
        fail($sformatf("%s %0d: wrote 0x%0h, expected 0x%0h", name, index, data0, expected));
      end else failures++;
    end
  endfunction

  // Check every load bus write against the image
  task automatic check_writes(input int first_bad_beat);
    int prints;
    prints = 0;
    for (int i = 0; i < BIAS_BEATS; i++) begin
      check_entry("bias", i, bias_beat(i), first_bad_beat, u_engine0.bias_count[i],
                  u_engine1.bias_count[i], DATA_W'(u_engine0.bias_data[i]),
                  DATA_W'(u_engine1.bias_data[i]), DATA_W'(exp_bias[i]), prints);
    end
    for (int i = 0; i < NUM_LANES; i++) begin
      check_entry("tag", i, tag_beat(i), first_bad_beat, u_engine0.tag_count[i],
                  u_engine1.tag_count[i], DATA_W'(u_engine0.tag_data[i]),
                  DATA_W'(u_engine1.tag_data[i]), DATA_W'(exp_tag[i]), prints);
    end
    for (int i = 0; i < NODE_WORDS_TOTAL; i++) begin
      check_entry("node vector", i, node_beat(i), first_bad_beat, u_engine0.node_count[i],
                  u_engine1.node_count[i], u_engine0.node_data[i], u_engine1.node_data[i],
                  exp_node[i], prints);
    end
    for (int i = 0; i < LEAF_WORDS; i++) begin
      check_entry("leaf vector", i, leaf_beat(i), first_bad_beat, u_engine0.leaf_count[i],
                  u_engine1.leaf_count[i], u_engine0.leaf_data[i], u_engine1.leaf_data[i],
                  exp_leaf[i], prints);
    end
    $display("[%0d] checked %0d load bus writes, %0d mismatches", cycle, u_engine0.writes, prints);
  endtask

  // Wait a few cycles
  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Swap the active bank as the ingest does: armed for a while, then the new
  // bank with the old one's events still in flight
  task automatic swap_banks(input int old_events_cycles);
    bank_t old_bank;
    old_bank = active_bank;
    @(posedge clk);
    swap_armed <= 1'b1;
    idle_cycles($urandom_range(2, 20));
    swap_armed <= 1'b0;
    active_bank <= !old_bank;
    busy_always[old_bank] <= 1'b0;
    busy_always[!old_bank] <= 1'b1;
    busy_until[old_bank] <= tick + longint'(old_events_cycles) + 1;
    $display("[%0d] swap to bank %0d, bank %0d busy for %0d cycles", cycle, !old_bank, old_bank,
             old_events_cycles);
  endtask

  // Tests
  task automatic test_good();
    int load_time;
    ar_stall_percent = (NUM_LANES == NUM_LANES_FULL) ? 0 : 20;
    r_gap_percent = (NUM_LANES == NUM_LANES_FULL) ? 0 : 20;
    idle_hold = DRAIN_CYCLES;
    run_load(base, LOAD_OK, 1);
    check_writes(PADDED_BEATS);
    load_time = end_cycle - start_cycle;
    $display("[%0d] load time %0d cycles at DRAM latency %0d, %0d bursts, %0d outstanding at most",
             cycle, load_time, DRAM_LATENCY, bursts_issued, max_outstanding);
    if (bursts_issued != BURSTS) fail($sformatf("%0d bursts, expected %0d", bursts_issued, BURSTS));
    if (NUM_LANES == NUM_LANES_FULL) begin
      if (load_time > LOAD_CYCLES_LIMIT) begin
        fail($sformatf("load time %0d cycles exceeds %0d", load_time, LOAD_CYCLES_LIMIT));
      end
      if (max_outstanding != AXI_MAX_OUTSTANDING) begin
        fail($sformatf(
             "%0d bursts outstanding at most, expected %0d", max_outstanding, AXI_MAX_OUTSTANDING));
      end
    end
    if (u_engine0.readbacks != 1) fail("readback not started once");
  endtask

  task automatic test_bad_header(input load_error_e expected);
    run_load(base, expected, 1);
    if (u_engine0.writes != 0) fail($sformatf("%0d writes from a bad header", u_engine0.writes));
    if (readback_starts != 0) fail("readback after a bad header");
    $display("[%0d] %0d bursts read before the header error", cycle, bursts_issued);
  endtask

  task automatic test_read_error();
    ar_stall_percent = 10;
    r_gap_percent = 10;
    run_load(base, LOAD_ERR_READ, 1);
    check_writes(error_burst * AXI_BURST_BEATS);
    if (readback_starts != 0) fail("readback after a read error");
    if (bursts_issued >= BURSTS) fail("every burst was read despite the error");
    $display("[%0d] read error on burst %0d, %0d bursts read", cycle, error_burst, bursts_issued);
  endtask

  task automatic test_crc_error();
    $display("[%0d] image changed in beat %0d", cycle, params[PARAM_CORRUPT_BEAT]);
    run_load(base, LOAD_ERR_CRC, 1);
    check_writes(PADDED_BEATS);
    if (readback_starts != 0) fail("readback after a CRC error");
  endtask

  task automatic test_readback(input load_error_e expected);
    run_load(base, expected, 1);
    check_writes(PADDED_BEATS);
    if (readback_starts != 1) fail("readback not started once");
  endtask

  task automatic test_misaligned();
    logic [AXI_ADDR_W-1:0] address;

    // Refuse with no model loaded
    address = base | AXI_ADDR_W'($urandom_range(255, 1));
    run_load(address, LOAD_ERR_MISALIGNED, 0);
    if (bursts_issued != 0) fail("read after a misaligned start");
    if (bank_valid != '0) fail("bank valid after a misaligned start");

    // Load, then refuse with the model kept, as a direct and a background start
    run_load(base, LOAD_OK, 1);
    check_writes(PADDED_BEATS);
    idle_cycles(5);
    for (int shadow = 0; shadow < 2; shadow++) begin
      address = base | AXI_ADDR_W'($urandom_range(255, 1));
      run_load(address, LOAD_ERR_MISALIGNED, 0, shadow[0]);
      idle_cycles(20);
      if (bursts_issued != 0) fail("read after a misaligned start");
      if (bank_valid != 2'b01) fail("misaligned start changed the valid banks");
      if (load_request) fail("misaligned start left the ingest closed");
      if (last_crc != 32'h0) fail("misaligned start reported a CRC");
    end
  endtask

  task automatic test_start_busy();
    int ends_before;
    int ignored_before;
    ends_before = ends;
    ignored_before = ignored_starts;
    idle_hold = 30;
    u_dram.clear_stats();

    // Start during the drain, the fetch and the readback
    pulse_start(base);
    pulse_start(base, 1);
    while (!clear_seen) @(posedge clk);
    idle_cycles(DRAM_LATENCY + 100);
    pulse_start(base | AXI_ADDR_W'(8'h40));
    while (readback_starts == 0) @(posedge clk);
    idle_cycles(10);
    pulse_start(base, 1);
    wait_end(ends_before);
    idle_cycles(2);
    $display("[%0d] load ended: code %0d, %0d starts ignored", cycle, last_code,
             ignored_starts - ignored_before);
    if (ignored_starts - ignored_before != 3) fail("expected 3 starts ignored");
    if (!last_done) fail("load did not complete");
    if (last_crc != params[PARAM_CRC]) fail("wrong CRC");
    check_writes(PADDED_BEATS);
    if (ends != ends_before + 1) fail("ignored start ended a load");
  endtask

  task automatic test_drain();
    int ends_before;

    // Load a model first
    idle_hold = 0;
    run_load(base, LOAD_OK, 1);

    // Idle pipeline, late close, then busy for a while after it
    closed_delay = 40;
    idle_hold = 60;
    run_load(base, LOAD_OK, 1);
    $display("[%0d] closed at +%0d, idle at +%0d, cleared at +%0d", cycle,
             closed_cycle - start_cycle, idle_cycle - start_cycle, clear_cycle - start_cycle);
    if (idle_cycle - start_cycle < 40 + 60) fail("drain ended before the pipeline was idle");
    check_writes(PADDED_BEATS);

    // Busy pipeline before the start, close at once
    closed_delay = 1;
    idle_hold = 0;
    idle_force_low = 1;
    ends_before = ends;
    pulse_start(base);
    idle_cycles(100);
    if (clear_seen) fail("load cleared while the pipeline was busy");
    if (!bank_valid[0]) fail("model dropped before the drain ended");
    idle_force_low = 0;
    wait_end(ends_before);
    $display("[%0d] closed at +%0d, idle at +%0d, cleared at +%0d", cycle,
             closed_cycle - start_cycle, idle_cycle - start_cycle, clear_cycle - start_cycle);
    if (!last_done) fail("load after a busy drain did not complete");
    check_writes(PADDED_BEATS);
  endtask

  // Background loads beside events of the active bank at full rate
  task automatic test_shadow();
    int load_time;
    ar_stall_percent = (NUM_LANES == NUM_LANES_FULL) ? 0 : 20;
    r_gap_percent = (NUM_LANES == NUM_LANES_FULL) ? 0 : 20;
    busy_always[0] <= 1;

    // Fill bank 1 while bank 0 decides
    run_load(base, LOAD_OK, 1, 1);
    check_writes(PADDED_BEATS);
    load_time = end_cycle - start_cycle;
    $display("[%0d] background load time %0d cycles at DRAM latency %0d, %0d outstanding at most",
             cycle, load_time, DRAM_LATENCY, max_outstanding);
    if (request_seen) fail("background load closed the ingest");
    if (bank_valid != 2'b10) fail($sformatf("valid banks %b, expected 10", bank_valid));
    if (NUM_LANES == NUM_LANES_FULL) begin
      if (load_time > LOAD_CYCLES_LIMIT) begin
        fail($sformatf("load time %0d cycles exceeds %0d", load_time, LOAD_CYCLES_LIMIT));
      end
      if (max_outstanding != AXI_MAX_OUTSTANDING) begin
        fail($sformatf(
             "%0d bursts outstanding at most, expected %0d", max_outstanding, AXI_MAX_OUTSTANDING));
      end
      return;
    end

    // Fill bank 0 directly, then refill it in the background after a swap to bank 1
    busy_always[0] <= 0;
    idle_hold = DRAIN_CYCLES;
    run_load(base, LOAD_OK, 1);
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));
    busy_always[0] <= 1;
    swap_banks(DRAIN_CYCLES);
    run_load(base, LOAD_OK, 1, 1);
    check_writes(PADDED_BEATS);
    if (last_bank != 1'b0) fail("background load after the swap did not write bank 0");

    // A direct load now rewrites bank 1 in place and keeps bank 0
    busy_always[1] <= 0;
    run_load(base, LOAD_OK, 1);
    check_writes(PADDED_BEATS);
    if (last_bank != 1'b1) fail("direct load after the swap did not write bank 1");
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));
  endtask

  // Background loads started while events of the target bank are in flight
  task automatic test_shadow_wait();
    int ends_before;
    int old_events;
    idle_hold = DRAIN_CYCLES;
    run_load(base, LOAD_OK, 1);
    busy_always[0] <= 1;
    run_load(base, LOAD_OK, 1, 1);
    for (int round = 0; round < 6; round++) begin
      old_events  = (round == 0) ? DRAIN_CYCLES : int'($urandom_range(1, DRAIN_CYCLES));
      ends_before = ends;
      u_dram.clear_stats();
      swap_banks(old_events);
      idle_cycles($urandom_range(0, 3));
      pulse_start(base, 1);
      wait_end(ends_before);
      check_end(base, 1, LOAD_OK, 1);
      check_writes(PADDED_BEATS);
      $display("[%0d] old bank idle at +%0d, cleared at +%0d", cycle,
               bank_idle_cycle - start_cycle, clear_cycle - start_cycle);
      if (last_bank != !active_bank) fail("background load wrote the active bank");
      if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));
    end
  endtask

  // Starts refused while a swap is armed or a load of either kind runs
  task automatic test_start_armed();
    int ends_before;
    int ignored_before;
    idle_hold = DRAIN_CYCLES;
    run_load(base, LOAD_OK, 1);
    ignored_before = ignored_starts;

    // Armed: aligned and misaligned starts of both kinds are ignored
    swap_armed <= 1'b1;
    ends_before = ends;
    pulse_start(base);
    pulse_start(base, 1);
    pulse_start(base | AXI_ADDR_W'(8'h10));
    pulse_start(base | AXI_ADDR_W'(8'h10), 1);
    idle_cycles(10);
    if (ends != ends_before) fail("start while armed ended a load");
    if (ignored_starts - ignored_before != 4) fail("expected 4 starts ignored while armed");

    // A start in the first cycle after the disarm is taken
    @(posedge clk);
    swap_armed <= 1'b0;
    start <= 1'b1;
    start_shadow <= 1'b1;
    start_addr <= base;
    @(posedge clk);
    start <= 1'b0;
    start_shadow <= 1'b0;

    // Background load running: starts of both kinds are ignored
    while (!clear_seen) @(posedge clk);
    pulse_start(base);
    idle_cycles(DRAM_LATENCY);
    pulse_start(base, 1);
    wait_end(ends_before);
    check_end(base, 1, LOAD_OK, 1);
    if (ignored_starts - ignored_before != 6)
      fail("expected 2 starts ignored in a background load");

    // Direct load running: a background start is ignored
    ends_before = ends;
    pulse_start(base);
    idle_cycles(3);
    pulse_start(base, 1);
    wait_end(ends_before);
    check_end(base, 0, LOAD_OK, 1);
    idle_cycles(2);
    $display("[%0d] %0d starts ignored", cycle, ignored_starts - ignored_before);
    if (ignored_starts - ignored_before != 7) fail("expected 7 starts ignored in all");
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));
  endtask

  // Background loads that fail leave the active bank alone
  task automatic test_shadow_error();
    idle_hold = DRAIN_CYCLES;
    run_load(base, LOAD_OK, 1);
    busy_always[0] <= 1;
    mismatch_flags = params[PARAM_MISMATCH][NUM_ENGINES-1:0] | NUM_ENGINES'(1);
    run_load(base, LOAD_ERR_READBACK, 1, 1);
    if (bank_valid != 2'b01) fail($sformatf("valid banks %b, expected 01", bank_valid));
    ecc_flags = NUM_ENGINES'(2);
    run_load(base, LOAD_ERR_ECC, 1, 1);
    if (bank_valid != 2'b01) fail($sformatf("valid banks %b, expected 01", bank_valid));
    mismatch_flags = '0;
    ecc_flags      = '0;
    run_load(base, LOAD_OK, 1, 1);
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));

    // Reloading a valid bank drops it for the whole load
    run_load(base, LOAD_OK, 1, 1);
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));
  endtask

  // LOAD_CTRL decoded by the register block
  task automatic test_ctrl_bits();
    int ends_before;
    int starts_before;
    logic [CSR_DATA_W-1:0] bank_field;
    idle_hold = DRAIN_CYCLES;
    csr_write(REG_LOAD_ADDR_LO, base[31:0]);
    csr_write(REG_LOAD_ADDR_HI, CSR_DATA_W'(base[AXI_ADDR_W-1:32]));

    // Both bits start nothing and set START_IGNORED
    starts_before = starts_seen;
    csr_write(REG_LOAD_CTRL, LOAD_CTRL_START | LOAD_CTRL_SHADOW);
    idle_cycles(4);
    if (starts_seen != starts_before) fail("LOAD_CTRL with both bits started a load");
    csr_expect("LOAD_STATUS", REG_LOAD_STATUS,
               LOAD_STATUS_START_IGNORED | LOAD_STATUS_DONE | LOAD_STATUS_ERROR,
               LOAD_STATUS_START_IGNORED);
    csr_expect("STATUS", REG_STATUS, STATUS_LOAD_BUSY | STATUS_INGEST_CLOSED, '0);
    csr_write(REG_LOAD_STATUS, LOAD_STATUS_START_IGNORED);
    csr_expect("LOAD_STATUS", REG_LOAD_STATUS, LOAD_STATUS_START_IGNORED, '0);

    // A start without the strobe of byte 0 starts nothing
    csr_write(REG_LOAD_CTRL, LOAD_CTRL_START, 4'b1110);
    idle_cycles(4);
    if (starts_seen != starts_before) fail("LOAD_CTRL without its strobe started a load");

    // START loads the active bank, SHADOW the other one
    for (int round = 0; round < 3; round++) begin
      bit shadow;
      shadow = (round != 0);
      if (round == 2) begin
        busy_always[0] <= 1;
        swap_banks(DRAIN_CYCLES);
        idle_cycles(2);
      end
      ends_before = ends;
      csr_write(REG_LOAD_CTRL, shadow ? LOAD_CTRL_SHADOW : LOAD_CTRL_START);
      idle_cycles(4);
      if (starts_seen != starts_before + round + 1) fail("LOAD_CTRL write started no load");
      csr_expect("STATUS", REG_STATUS, STATUS_LOAD_BUSY | STATUS_INGEST_CLOSED | STATUS_ACTIVE_BANK,
                 STATUS_LOAD_BUSY | (shadow ? '0 : STATUS_INGEST_CLOSED) |
                 (active_bank ? STATUS_ACTIVE_BANK : '0));
      csr_expect("LOAD_STATUS", REG_LOAD_STATUS, LOAD_STATUS_BANK,
                 (shadow != active_bank) ? LOAD_STATUS_BANK : '0);
      wait_end(ends_before);
      check_end(base, shadow, LOAD_OK, 1);
      idle_cycles(2);
      bank_field = last_bank ? LOAD_STATUS_BANK : '0;
      csr_expect("LOAD_STATUS", REG_LOAD_STATUS,
                 LOAD_STATUS_DONE | LOAD_STATUS_ERROR | LOAD_STATUS_BANK | 32'hF,
                 LOAD_STATUS_DONE | bank_field);
      csr_expect("STATUS", REG_STATUS,
                 STATUS_MODEL_VALID | STATUS_LOAD_BUSY | (32'h3 << STATUS_BANK_VALID_SHIFT),
                 STATUS_MODEL_VALID | (CSR_DATA_W'(bank_valid) << STATUS_BANK_VALID_SHIFT));
    end
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));

    // Armed: a start write is ignored
    swap_armed <= 1'b1;
    ends_before = ends;
    csr_write(REG_LOAD_CTRL, LOAD_CTRL_SHADOW);
    idle_cycles(4);
    swap_armed <= 1'b0;
    if (ends != ends_before || busy) fail("start while armed began a load");
    csr_expect("LOAD_STATUS", REG_LOAD_STATUS, LOAD_STATUS_START_IGNORED,
               LOAD_STATUS_START_IGNORED);
  endtask

  // Releases that come long after the drain hold the clear and the first write
  task automatic test_release_late();
    int delays[3][NUM_ENGINES];
    delays = '{'{400, 380}, '{150, 260}, '{500, 20}};
    idle_hold = 0;
    for (int round = 0; round < 3; round++) begin
      bit shadow;
      shadow = (round != 0);
      if (round == 1) busy_always[0] <= 1;
      release_delay = delays[round];
      run_load(base, LOAD_OK, 1, shadow);
      check_writes(PADDED_BEATS);
      $display("[%0d] %s load: released at +%0d, cleared at +%0d, %0d cycles", cycle,
               shadow ? "background" : "direct", grant_cycle - start_cycle,
               clear_cycle - start_cycle, end_cycle - start_cycle);
      // The model releases its delay plus one cycle after the first claim cycle
      if (grant_cycle - start_cycle != 2 + ((delays[round][0] > delays[round][1]) ?
                                             delays[round][0] : delays[round][1])) begin
        fail("release did not wait for the slower scrubber");
      end
      if (clear_cycle != grant_cycle + 1) fail("load clear did not follow the release");
    end
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));
  endtask

  // A load started in the end cycle of a load of the same bank must not take a
  // release that is still high from the first claim
  task automatic test_release_lag();
    int ends_before;
    release_lag = 6;
    release_delay = '{10, 12};
    closed_delay = 1;
    idle_hold = 0;
    for (int round = 0; round < 2; round++) begin
      bit shadow;
      shadow = (round == 1);
      if (shadow) busy_always[0] <= 1;
      ends_before = ends;
      stale_seen = 0;
      restart_shadow = shadow;
      restart_at_end = 1;
      pulse_start(base, shadow);
      wait_end(ends_before);
      @(negedge clk);
      restart_at_end = 0;
      check_end(base, shadow, LOAD_OK, 1);
      if (!in_load) fail("no load started in the end cycle");
      wait_end(ends_before + 1);
      check_end(base, shadow, LOAD_OK, 1);
      check_writes(PADDED_BEATS);
      $display("[%0d] second %s load: released at +%0d, cleared at +%0d, stale release %0s",
               cycle, shadow ? "background" : "direct", grant_cycle - start_cycle,
               clear_cycle - start_cycle, stale_seen ? "seen" : "not seen");
      if (!stale_seen) fail("the second load saw no stale release");
    end
    if (bank_valid != 2'b11) fail($sformatf("valid banks %b, expected 11", bank_valid));
  endtask

  // Fence a set of engines from the next cycle on
  task automatic fence_now(input engine_mask_t value);
    @(posedge clk);
    fence_level = value;
    fence_tick = -1;
    repeat (2) @(posedge clk);
  endtask

  // Plant a readback fault in a set of engines, as a mismatch or as an ECC error
  task automatic plant_fault(input engine_mask_t engines, input bit use_ecc);
    mismatch_flags = use_ecc ? '0 : engines;
    ecc_flags = use_ecc ? engines : '0;
  endtask

  // Compare the valid banks, both engines' copies and RB_FAIL of the last end
  task automatic expect_copies(input string step, input logic [NUM_BANKS-1:0] banks,
                               input logic [NUM_BANKS-1:0] copies0,
                               input logic [NUM_BANKS-1:0] copies1, input engine_mask_t failed);
    $display("[%0d] %s: banks %b, copies %b %b, RB_FAIL %b, fenced %b at the end", cycle, step,
             bank_valid, copy_valid[0], copy_valid[1], last_failed, last_fenced);
    if (bank_valid != banks) fail($sformatf("%s: valid banks %b, expected %b", step, bank_valid, banks));
    if (copy_valid[0] != copies0 || copy_valid[1] != copies1) begin
      fail($sformatf("%s: copies %b %b, expected %b %b", step, copy_valid[0], copy_valid[1],
                     copies0, copies1));
    end
    if (last_failed != failed) fail($sformatf("%s: RB_FAIL %b, expected %b", step, last_failed, failed));
  endtask

  // A readback fault in one engine with both in service fails the load and names the engine
  task automatic test_readback_service();
    idle_hold = DRAIN_CYCLES;
    for (int round = 0; round < 4; round++) begin
      int engine;
      bit use_ecc;
      engine = round % 2;
      use_ecc = (round >= 2);
      plant_fault('0, 0);
      run_load(base, LOAD_OK, 1);
      expect_copies("clean load", 2'b01, 2'b01, 2'b01, 2'b00);
      plant_fault(NUM_ENGINES'(1) << engine, use_ecc);
      run_load(base, use_ecc ? LOAD_ERR_ECC : LOAD_ERR_READBACK, 1);
      check_writes(PADDED_BEATS);
      expect_copies($sformatf("%s in engine %0d", use_ecc ? "ECC error" : "mismatch", engine),
                    2'b00, 2'b00, 2'b00, NUM_ENGINES'(1) << engine);
    end

    // Both engines: the ECC error of one wins over the mismatch of the other
    mismatch_flags = 2'b01;
    ecc_flags = 2'b10;
    run_load(base, LOAD_ERR_ECC, 1);
    expect_copies("mismatch in engine 0, ECC error in engine 1", 2'b00, 2'b00, 2'b00, 2'b11);

    // A clean load clears RB_FAIL
    plant_fault('0, 0);
    run_load(base, LOAD_OK, 1);
    expect_copies("clean load", 2'b01, 2'b01, 2'b01, 2'b00);
  endtask

  // With the faulty engine fenced the load succeeds on the other one
  task automatic test_readback_fenced();
    idle_hold = DRAIN_CYCLES;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_mask_t mine;
      engine_mask_t other;
      bit use_ecc;
      mine = NUM_ENGINES'(1) << engine;
      other = ~mine;
      use_ecc = bit'($urandom_range(1));
      fence_now(mine);

      // Fault in the fenced engine only
      plant_fault(mine, use_ecc);
      run_load(base, LOAD_OK, 1);
      check_writes(PADDED_BEATS);
      expect_copies($sformatf("engine %0d fenced and faulty", engine), 2'b01,
                    (engine == 0) ? 2'b00 : 2'b01, (engine == 0) ? 2'b01 : 2'b00, mine);

      // Faults in both engines, and in the engine in service alone
      plant_fault(mine | other, use_ecc);
      run_load(base, use_ecc ? LOAD_ERR_ECC : LOAD_ERR_READBACK, 1);
      expect_copies($sformatf("engine %0d fenced, both faulty", engine), 2'b00, 2'b00, 2'b00,
                    2'b11);
      plant_fault(other, !use_ecc);
      run_load(base, !use_ecc ? LOAD_ERR_ECC : LOAD_ERR_READBACK, 1);
      expect_copies($sformatf("engine %0d fenced, the other faulty", engine), 2'b00, 2'b00,
                    2'b00, other);

      // A clean load while fenced repairs the fenced engine's copy
      plant_fault('0, 0);
      run_load(base, LOAD_OK, 1);
      expect_copies($sformatf("engine %0d fenced, clean", engine), 2'b01, 2'b01, 2'b01, 2'b00);
      fence_now('0);
    end
  endtask

  // FENCED in the end cycle decides, whatever it was before or becomes after
  task automatic test_fence_edge();
    longint span;
    int round;
    idle_hold = int'($urandom_range(DRAIN_CYCLES));

    // Measure from the readback start to the end with a clean load
    run_load(base, LOAD_OK, 1);
    span = end_tick - readback_tick;
    $display("[%0d] %0d cycles from the readback start to the end", cycle, span);

    round = 0;
    for (int offset = -3; offset <= 3; offset++) begin
      for (int direction = 0; direction < 2; direction++) begin
        int engine;
        bit use_ecc;
        bit shadow;
        int ends_before;
        int readbacks_before;
        bit rise;
        engine_mask_t mine;
        engine_mask_t fence_before;
        engine_mask_t fence_after;
        engine_mask_t at_end;
        load_error_e expected;
        logic [NUM_BANKS-1:0] banks;
        logic [NUM_BANKS-1:0] good;
        logic [NUM_BANKS-1:0] bad;
        engine = round % 2;
        shadow = bit'((round / 2) % 2);
        rise = (direction == 1);
        use_ecc = bit'($urandom_range(1));
        round++;
        mine = NUM_ENGINES'(1) << engine;
        fence_before = rise ? '0 : mine;
        fence_after = rise ? mine : '0;
        at_end = (offset <= 0) ? fence_after : fence_before;

        // Start with bank 0 valid in both engines and bank 1 invalid
        plant_fault('0, 0);
        fence_now('0);
        run_load(base, LOAD_OK, 1);
        if (bank_valid[1]) begin
          plant_fault(2'b11, 0);
          run_load(base, LOAD_ERR_READBACK, 1, 1);
        end
        fence_now(fence_before);

        // Load with the fault planted and move FENCED around the end
        plant_fault(mine, use_ecc);
        ends_before = ends;
        readbacks_before = readback_total;
        u_dram.clear_stats();
        pulse_start(base, shadow);
        while (readback_total == readbacks_before) @(posedge clk);
        fence_next = fence_after;
        fence_tick = readback_tick + span + longint'(offset);
        wait_end(ends_before);
        idle_cycles(5);
        fence_level = fence_after;
        fence_tick = -1;
        expected = at_end[engine] ? LOAD_OK : (use_ecc ? LOAD_ERR_ECC : LOAD_ERR_READBACK);
        $display("[%0d] engine %0d %s at end %0d, FENCED %b in the end cycle", cycle, engine,
                 rise ? "fenced" : "unfenced", offset, last_fenced);
        check_end(base, shadow, expected, 1);
        if (last_fenced != at_end) begin
          fail($sformatf("FENCED %b in the end cycle, expected %b", last_fenced, at_end));
        end
        good = shadow ? 2'b11 : 2'b01;
        bad = 2'b01;
        banks = (expected == LOAD_OK) ? good : (shadow ? 2'b01 : 2'b00);
        if (expected != LOAD_OK) begin
          expect_copies("load failed", banks, banks, banks, mine);
        end else if (engine == 0) begin
          expect_copies("load done", banks, shadow ? bad : 2'b00, good, mine);
        end else begin
          expect_copies("load done", banks, good, shadow ? bad : 2'b00, mine);
        end
      end
    end
    plant_fault('0, 0);
    fence_now('0);
  endtask

  // Background loads with one engine fenced
  task automatic test_fence_shadow();
    int engine;
    engine_mask_t mine;
    engine_mask_t other;
    bit use_ecc;
    idle_hold = DRAIN_CYCLES;
    engine = int'($urandom_range(1));
    mine = NUM_ENGINES'(1) << engine;
    other = ~mine;
    use_ecc = bit'($urandom_range(1));

    // Bank 0 valid in both engines, then engine 'engine' fenced under events of bank 0
    run_load(base, LOAD_OK, 1);
    busy_always[0] <= 1;
    fence_now(mine);
    $display("[%0d] engine %0d fenced, bank 0 active and busy", cycle, engine);

    // The fenced engine's fault leaves only its copy of bank 1 invalid
    plant_fault(mine, use_ecc);
    run_load(base, LOAD_OK, 1, 1);
    check_writes(PADDED_BEATS);
    if (last_bank != 1'b1) fail("background load did not write bank 1");
    if (engine == 0) expect_copies("fenced engine faulty", 2'b11, 2'b01, 2'b11, mine);
    else expect_copies("fenced engine faulty", 2'b11, 2'b11, 2'b01, mine);

    // A fault of the engine in service fails the load, bank 0 untouched
    plant_fault(other, use_ecc);
    run_load(base, use_ecc ? LOAD_ERR_ECC : LOAD_ERR_READBACK, 1, 1);
    expect_copies("engine in service faulty", 2'b01, 2'b01, 2'b01, other);

    // A clean background load repairs the fenced engine's copy
    plant_fault('0, 0);
    run_load(base, LOAD_OK, 1, 1);
    expect_copies("clean", 2'b11, 2'b11, 2'b11, 2'b00);

    // After a swap to bank 1, refill bank 0 with the fenced engine faulty
    swap_banks(DRAIN_CYCLES);
    plant_fault(mine, !use_ecc);
    run_load(base, LOAD_OK, 1, 1);
    if (last_bank != 1'b0) fail("background load after the swap did not write bank 0");
    if (engine == 0) expect_copies("after the swap", 2'b11, 2'b10, 2'b11, mine);
    else expect_copies("after the swap", 2'b11, 2'b11, 2'b10, mine);

    // Unfenced, the same fault fails the load
    fence_now('0);
    run_load(base, !use_ecc ? LOAD_ERR_ECC : LOAD_ERR_READBACK, 1, 1);
    expect_copies("unfenced, faulty", 2'b10, 2'b10, 2'b10, mine);
    plant_fault('0, 0);
    run_load(base, LOAD_OK, 1, 1);
    expect_copies("unfenced, clean", 2'b11, 2'b11, 2'b11, 2'b00);
  endtask

  // Drop the bench prefix and a lane count suffix from a test name
  function automatic string base_name(input string full);
    string name;
    int last;
    name = full;
    if (name.len() > 5 && name.substr(0, 4) == "load_") name = name.substr(5, name.len() - 1);
    last = name.len() - 1;
    while (last > 0 && name[last] >= "0" && name[last] <= "9") last--;
    if (last > 0 && last < name.len() - 1 && name[last] == "_") name = name.substr(0, last - 1);
    return name;
  endfunction

  // Main sequence
  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", test)) test = "good";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DIR=%s", dir)) dir = ".";
    name = base_name(test);
    void'($urandom(seed));
    $display("oph_tb_load: test %s, seed %0d, %0d lanes, inputs in %s", name, seed, NUM_LANES, dir);
    failures = 0;

    // Read the test inputs
    $readmemh({dir, "/params.hex"}, params);
    $readmemh({dir, "/exp_bias.hex"}, exp_bias);
    $readmemh({dir, "/exp_tag.hex"}, exp_tag);
    $readmemh({dir, "/exp_node.hex"}, exp_node);
    $readmemh({dir, "/exp_leaf.hex"}, exp_leaf);
    u_dram.load_image({dir, "/image.hex"});
    if (params[PARAM_BEATS] != 32'(PADDED_BEATS)) begin
      $fatal(1, "image has %0d beats, expected %0d", params[PARAM_BEATS], PADDED_BEATS);
    end

    // Set the defaults
    base = {params[PARAM_BASE_HI][AXI_ADDR_W-33:0], params[PARAM_BASE_LO]};
    error_burst = -1;
    ar_stall_percent = 0;
    r_gap_percent = 0;
    readback_delay = int'(params[PARAM_READBACK_DELAY]);
    mismatch_flags = '0;
    ecc_flags = '0;
    fence_level = '0;
    fence_tick = -1;
    fence_next = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      release_delay[engine] = int'($urandom_range(RELEASE_DELAY_MAX));
    end
    release_lag = 0;
    restart_at_end = 0;
    restart_shadow = 0;
    closed_delay = 1;
    idle_hold = int'($urandom_range(DRAIN_CYCLES));
    idle_force_low = 0;
    tick = 0;
    start = 1'b0;
    start_shadow = 1'b0;
    start_addr = '0;
    active_bank = 1'b0;
    swap_armed = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      busy_until[bank]  = 0;
      busy_always[bank] = 0;
    end
    csr_awvalid = 1'b0;
    csr_awaddr  = '0;
    csr_wvalid  = 1'b0;
    csr_wdata   = '0;
    csr_wstrb   = '0;
    csr_arvalid = 1'b0;
    csr_araddr  = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      csr_ue[engine] = '0;
      csr_ue[engine].engine = engine[0];
      csr_ce[engine] = '0;
      csr_ce[engine].engine = engine[0];
      csr_scrub_report[engine] = '0;
      csr_scrub_report[engine].engine = engine[0];
    end

    // Reset
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    idle_cycles(3);

    case (name)
      "good": test_good();
      "bad_magic": test_bad_header(LOAD_ERR_HEADER);
      "bad_geometry": test_bad_header(LOAD_ERR_GEOMETRY);
      "read_error": begin
        error_burst = int'(params[PARAM_ERROR_BURST]);
        test_read_error();
      end
      "crc_error": test_crc_error();
      "readback_mismatch": begin
        mismatch_flags = params[PARAM_MISMATCH][NUM_ENGINES-1:0];
        test_readback(LOAD_ERR_READBACK);
      end
      "readback_ecc", "readback_parity": begin
        ecc_flags = params[PARAM_ECC][NUM_ENGINES-1:0];
        test_readback(LOAD_ERR_ECC);
        mismatch_flags = '1;
        test_readback(LOAD_ERR_ECC);
        ecc_flags = '0;
        test_readback(LOAD_ERR_READBACK);
      end
      "misaligned": test_misaligned();
      "start_busy": test_start_busy();
      "drain": test_drain();
      "shadow": test_shadow();
      "shadow_wait": test_shadow_wait();
      "start_armed": test_start_armed();
      "shadow_error": test_shadow_error();
      "ctrl_bits": test_ctrl_bits();
      "release_late": test_release_late();
      "release_lag": test_release_lag();
      "readback_service": test_readback_service();
      "readback_fenced": test_readback_fenced();
      "fence_edge": test_fence_edge();
      "fence_shadow": test_fence_shadow();
      default: $fatal(1, "unknown test %s", name);
    endcase

    idle_cycles(10);
    if (failures == 0) begin
      $display("[%0d] TEST PASSED", cycle);
    end else begin
      $display("[%0d] TEST FAILED, %0d checks failed", cycle, failures);
    end
    $finish;
  end

endmodule
