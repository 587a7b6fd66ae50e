// Ophiuroid-BDT top level

module oph_top
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_feat_tvalid,
  output logic                      o_feat_tready,
  input  logic    [AXIS_DATA_W-1:0] i_feat_tdata,
  input  logic    [FEAT_USER_W-1:0] i_feat_tuser,
  input  logic                      i_feat_tlast,
  output logic                      o_trig_valid,
  output seq_t                      o_trig_seq,
  output coord_t                    o_trig_coord,
  output region_t                   o_trig_region,
  output class_t                    o_trig_class,
  output score_t                    o_trig_score,
  output code_t                     o_trig_code,
  output logic                      o_trig_pass,
  output logic                      o_trig_parity_err,
  output logic                      o_trig_limited,
  input  logic                      i_ch2_tvalid,
  output logic                      o_ch2_tready,
  input  logic    [AXIS_DATA_W-1:0] i_ch2_tdata,
  input  logic    [FEAT_USER_W-1:0] i_ch2_tuser,
  input  logic                      i_ch2_tlast,
  output logic                      o_rec_tvalid,
  input  logic                      i_rec_tready,
  output logic    [AXIS_DATA_W-1:0] o_rec_tdata,
  output logic                      o_rec_tlast,
  output logic                      o_dram_arvalid,
  input  logic                      i_dram_arready,
  output logic    [   AXI_ID_W-1:0] o_dram_arid,
  output logic    [ AXI_ADDR_W-1:0] o_dram_araddr,
  output logic    [            7:0] o_dram_arlen,
  output logic    [            2:0] o_dram_arsize,
  output logic    [            1:0] o_dram_arburst,
  input  logic                      i_dram_rvalid,
  output logic                      o_dram_rready,
  input  logic    [   AXI_ID_W-1:0] i_dram_rid,
  input  logic    [ AXI_DATA_W-1:0] i_dram_rdata,
  input  logic    [            1:0] i_dram_rresp,
  input  logic                      i_dram_rlast,
  input  logic                      i_csr_awvalid,
  output logic                      o_csr_awready,
  input  logic    [ CSR_ADDR_W-1:0] i_csr_awaddr,
  input  logic                      i_csr_wvalid,
  output logic                      o_csr_wready,
  input  logic    [ CSR_DATA_W-1:0] i_csr_wdata,
  input  logic    [            3:0] i_csr_wstrb,
  output logic                      o_csr_bvalid,
  input  logic                      i_csr_bready,
  output logic    [            1:0] o_csr_bresp,
  input  logic                      i_csr_arvalid,
  output logic                      o_csr_arready,
  input  logic    [ CSR_ADDR_W-1:0] i_csr_araddr,
  output logic                      o_csr_rvalid,
  input  logic                      i_csr_rready,
  output logic    [ CSR_DATA_W-1:0] o_csr_rdata,
  output logic    [            1:0] o_csr_rresp,
  output logic                      o_irq
);

  localparam int LOAD_DATA_W = load_data_width(NUM_LANES);

  // Ingest to engines and merge
  logic ingest_closed;
  logic [NUM_ENGINES-1:0] stage_we;
  logic [BEAT_W-1:0] stage_beat;
  logic [AXIS_DATA_W-1:0] stage_data;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid;
  logic [START_COPIES-1:0][NUM_ENGINES-1:0] start;
  logic [NUM_ENGINES-1:0][START_COPIES-1:0] engine_start;
  region_t start_region;
  seq_t start_seq;
  bank_t start_bank;
  logic meta_valid;
  event_meta_t meta;

  // Second channel
  logic pair_start;
  logic pair_engine;
  coord_t pair_coord;
  logic pair_matched;
  logic [NUM_ENGINES-1:0] ch2_stage_we;
  logic [BEAT_W-1:0] ch2_stage_beat;
  ch2_features_t ch2_stage_features;
  logic [CH2_SETTING_COPIES-1:0] ch2_enable;
  logic [BEAT_W-1:0] ch2_beat;
  ch2_tolerance_t ch2_tol_x;
  ch2_tolerance_t ch2_tol_y;
  ch2_age_t [CH2_SETTING_COPIES-1:0] ch2_age;
  ch2_count_t ch2_entries;
  logic count_ch2_matched;
  logic count_ch2_missed;
  ch2_count_t count_ch2_expired;
  logic count_ch2_discarded;
  logic count_ch2_dropped;
  logic count_ch2_framing;

  // Banks and swap
  bank_t active_bank;
  logic [NUM_BANKS-1:0] bank_valid;
  logic [NUM_BANKS-1:0] bank_busy;
  logic swap_armed;
  seq_t swap_seq;
  seq_t next_seq;
  logic swap_done;
  seq_t swap_done_seq;
  logic swap_refused;
  logic swap_may_come;
  logic csr_swap_seq_write;
  seq_t csr_swap_seq_data;
  logic csr_swap_arm;
  logic csr_swap_cancel;

  // Engine results and error reports
  logic [NUM_ENGINES-1:0] result_valid;
  engine_result_t result[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] ue_valid;
  ecc_report_t ue_report[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] ce_valid;
  ecc_report_t ce_report[NUM_ENGINES];

  // Scrub and injection
  logic scrub_enable;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic [NUM_BANKS-1:0] load_claim;
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] scrub_released;
  logic [NUM_BANKS-1:0] scrub_released_all;
  logic [NUM_ENGINES-1:0] inject_start;
  inject_request_t inject_request;
  logic inject_cancel;
  logic [NUM_ENGINES-1:0] inject_done;
  logic [NUM_ENGINES-1:0] inject_refused;
  logic [NUM_ENGINES-1:0] inject_aborted;
  logic [NUM_ENGINES-1:0] scrub_report_valid;
  scrub_report_t scrub_report[NUM_ENGINES];
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] scrub_count_ce;
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] scrub_count_ue;
  model_addr_t [NUM_ENGINES-1:0][NUM_BANKS-1:0] scrub_position;
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] scrub_sweeps;

  // Fencing
  engine_banks_t copy_valid;
  engine_banks_t engine_bank_ue;
  engine_mask_t fenced;
  engine_mask_t engine_busy;
  engine_mask_t readback_failed;
  logic fence_refused;
  logic fence_auto_done;
  logic fence_auto_engine;
  logic csr_fence_write;
  engine_mask_t csr_fence_value;
  logic csr_fence_auto;
  logic [NUM_ENGINES-1:0] walk_ue_bank;

  // Histogram registers
  logic hist_write_pending;
  logic hist_write;
  logic [HIST_REG_ADDR_W-1:0] hist_write_address;
  logic [CSR_DATA_W-1:0] hist_write_data;
  logic [CSR_DATA_W/8-1:0] hist_write_strobe;
  logic hist_write_hold;
  logic hist_read;
  logic [HIST_REG_ADDR_W-1:0] hist_read_address;
  logic hist_read_valid;
  logic [CSR_DATA_W-1:0] hist_read_data;
  logic [NUM_CLASSES-1:0] decision_class_en;

  // Merge to decide
  logic event_valid;
  merged_event_t merged_event;
  logic merge_idle;

  // Decide to the limiter, and the limiter to the trigger port and records
  logic decision_valid;
  decision_t decision;
  logic decide_idle;
  logic trigger_valid;
  decision_t trigger;
  logic limit_idle;
  logic [NUM_CLASSES-1:0] trigger_class_en;

  // Trigger limits
  limit_maps_t limit_map;
  bucket_mask_t limit_enable;
  limit_period_t [NUM_BUCKETS-1:0] limit_period;
  bucket_mask_t limit_period_write;
  limit_burst_t [NUM_BUCKETS-1:0] limit_burst;
  limit_burst_t [NUM_BUCKETS-1:0] limit_level;
  bucket_mask_t count_limited;

  // Model load bus
  logic load_request;
  logic load_busy;
  bank_t load_bank;
  logic load_done;
  logic load_error;
  load_error_e load_error_code;
  logic [31:0] load_crc;
  logic [31:0] load_cycles;
  logic load_start_ignored;
  logic load_clear;
  logic load_we;
  load_section_e load_section;
  logic [LEVEL_W-1:0] load_level;
  model_addr_t load_addr;
  logic [LOAD_DATA_W-1:0] load_data;
  logic readback_start;
  logic [NUM_ENGINES-1:0] readback_done;
  logic [NUM_ENGINES-1:0] readback_mismatch;
  logic [NUM_ENGINES-1:0] readback_ecc_err;

  // Registers
  logic hold;
  logic csr_load_start;
  logic csr_load_shadow;
  logic [AXI_ADDR_W-1:0] csr_load_addr;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] class_en;
  score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] thresh;
  code_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] code;

  // Event counters
  logic count_accepted;
  logic count_overrun;
  logic count_rejected;
  logic count_framing;
  logic count_rec_sent;
  logic count_rec_dropped;
  logic count_uncorrectable;
  logic count_corrected;

  // Ingest
  oph_ingest u_ingest (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_feat_tvalid      (i_feat_tvalid),
    .o_feat_tready      (o_feat_tready),
    .i_feat_tdata       (i_feat_tdata),
    .i_feat_tuser       (i_feat_tuser),
    .i_feat_tlast       (i_feat_tlast),
    .i_bank_valid       (bank_valid),
    .i_hold             (hold),
    .i_load_request     (load_request),
    .i_load_busy        (load_busy),
    .i_swap_seq_write   (csr_swap_seq_write),
    .i_swap_seq_data    (csr_swap_seq_data),
    .i_swap_arm         (csr_swap_arm),
    .i_swap_cancel      (csr_swap_cancel),
    .i_copy_valid       (copy_valid),
    .i_engine_bank_ue   (engine_bank_ue),
    .i_fence_write      (csr_fence_write),
    .i_fence_value      (csr_fence_value),
    .i_fence_auto       (csr_fence_auto),
    .i_walk_ue_valid    (ue_valid),
    .i_walk_ue_bank     (walk_ue_bank),
    .i_scrub_ue         (scrub_count_ue),
    .i_ch2_enable       (ch2_enable[0]),
    .i_ch2_beat         (ch2_beat),
    .i_pair_matched     (pair_matched),
    .o_pair_start       (pair_start),
    .o_pair_engine      (pair_engine),
    .o_pair_coord       (pair_coord),
    .o_closed           (ingest_closed),
    .o_stage_we         (stage_we),
    .o_stage_beat       (stage_beat),
    .o_stage_data       (stage_data),
    .o_stage_invalid    (stage_invalid),
    .o_start            (start),
    .o_start_region     (start_region),
    .o_start_seq        (start_seq),
    .o_start_bank       (start_bank),
    .o_meta_valid       (meta_valid),
    .o_meta             (meta),
    .o_active_bank      (active_bank),
    .o_swap_armed       (swap_armed),
    .o_swap_seq         (swap_seq),
    .o_next_seq         (next_seq),
    .o_swap_done        (swap_done),
    .o_swap_done_seq    (swap_done_seq),
    .o_swap_refused     (swap_refused),
    .o_swap_may_come    (swap_may_come),
    .o_count_accepted   (count_accepted),
    .o_count_overrun    (count_overrun),
    .o_count_rejected   (count_rejected),
    .o_count_framing    (count_framing),
    .o_fenced           (fenced),
    .o_fence_refused    (fence_refused),
    .o_fence_auto_done  (fence_auto_done),
    .o_fence_auto_engine(fence_auto_engine)
  );

  // Second channel record buffer and match
  oph_pair u_pair (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_ch2_tvalid       (i_ch2_tvalid),
    .o_ch2_tready       (o_ch2_tready),
    .i_ch2_tdata        (i_ch2_tdata),
    .i_ch2_tuser        (i_ch2_tuser),
    .i_ch2_tlast        (i_ch2_tlast),
    .i_enable           (ch2_enable),
    .i_beat             (ch2_beat),
    .i_tol_x            (ch2_tol_x),
    .i_tol_y            (ch2_tol_y),
    .i_age              (ch2_age),
    .i_match_start      (pair_start),
    .i_match_engine     (pair_engine),
    .i_match_coord      (pair_coord),
    .i_outcome_accepted (count_accepted),
    .i_outcome_rejected (count_rejected),
    .i_outcome_framing  (count_framing),
    .o_matched          (pair_matched),
    .o_stage_we         (ch2_stage_we),
    .o_stage_beat       (ch2_stage_beat),
    .o_stage_features   (ch2_stage_features),
    .o_entries          (ch2_entries),
    .o_count_matched    (count_ch2_matched),
    .o_count_missed     (count_ch2_missed),
    .o_count_expired    (count_ch2_expired),
    .o_count_discarded  (count_ch2_discarded),
    .o_count_dropped    (count_ch2_dropped),
    .o_count_framing    (count_ch2_framing)
  );

  // Gather each engine's start copies
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_start
    for (genvar c = 0; c < START_COPIES; c++) begin : gen_copy
      assign engine_start[e][c] = start[c][e];
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_walk_ue_bank
    assign walk_ue_bank[e] = ue_report[e].bank;
  end

  // Events in flight per bank
  oph_inflight u_inflight (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_accept       (meta_valid),
    .i_accept_bank  (meta.bank),
    .i_retire       (trigger_valid),
    .i_retire_bank  (trigger.bank),
    .o_bank_busy    (bank_busy),
    .i_accept_engine(meta.engine),
    .i_result_valid (event_valid),
    .i_result_engine(merged_event.meta.engine),
    .o_engine_busy  (engine_busy)
  );

  // Engines
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine
    oph_engine #(
      .NUM_LANES(NUM_LANES),
      .ENGINE_ID(1'(e))
    ) u_engine (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_stage_we           (stage_we[e]),
      .i_stage_beat         (stage_beat),
      .i_stage_data         (stage_data),
      .i_stage_invalid      (stage_invalid),
      .i_ch2_we             (ch2_stage_we[e]),
      .i_ch2_beat           (ch2_stage_beat),
      .i_ch2_features       (ch2_stage_features),
      .i_start              (engine_start[e]),
      .i_start_region       (start_region),
      .i_start_seq          (start_seq),
      .i_start_bank         (start_bank),
      .o_result_valid       (result_valid[e]),
      .o_result             (result[e]),
      .o_ue_valid           (ue_valid[e]),
      .o_ue                 (ue_report[e]),
      .o_ce_valid           (ce_valid[e]),
      .o_ce                 (ce_report[e]),
      .i_load_bank          (load_bank),
      .i_load_clear         (load_clear),
      .i_load_we            (load_we),
      .i_load_section       (load_section),
      .i_load_level         (load_level),
      .i_load_addr          (load_addr),
      .i_load_data          (load_data),
      .i_readback_start     (readback_start),
      .o_readback_done      (readback_done[e]),
      .o_readback_mismatch  (readback_mismatch[e]),
      .o_readback_ecc_err   (readback_ecc_err[e]),
      .i_scrub_enable       (scrub_enable),
      .i_scrub_interval     (scrub_interval),
      .i_bank_valid         (copy_valid[e]),
      .i_load_claim         (load_claim),
      .o_scrub_released     (scrub_released[e]),
      .i_inject_start       (inject_start[e]),
      .i_inject_request     (inject_request),
      .i_inject_cancel      (inject_cancel),
      .o_inject_done        (inject_done[e]),
      .o_inject_refused     (inject_refused[e]),
      .o_inject_aborted     (inject_aborted[e]),
      .o_scrub_report_valid (scrub_report_valid[e]),
      .o_scrub_report       (scrub_report[e]),
      .o_scrub_count_ce     (scrub_count_ce[e]),
      .o_scrub_count_ue     (scrub_count_ue[e]),
      .o_scrub_position     (scrub_position[e]),
      .o_scrub_sweeps       (scrub_sweeps[e])
    );
  end

  // A bank is released for a load once both scrubbers have let it go
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_released
    always_comb begin
      scrub_released_all[b] = 1'b1;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        scrub_released_all[b] &= scrub_released[e][b];
      end
    end
  end

  // Merge
  oph_merge u_merge (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_meta_valid  (meta_valid),
    .i_meta        (meta),
    .i_result_valid(result_valid),
    .i_result      (result),
    .o_event_valid (event_valid),
    .o_event       (merged_event),
    .o_idle        (merge_idle)
  );

  // Decide
  oph_decide u_decide (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_event_valid   (event_valid),
    .i_event         (merged_event),
    .i_class_en      (class_en),
    .i_thresh        (thresh),
    .i_code          (code),
    .i_limit_map     (limit_map),
    .o_decision_valid(decision_valid),
    .o_decision      (decision),
    .o_class_en      (decision_class_en),
    .o_idle          (decide_idle)
  );

  // Trigger limits
  oph_limit u_limit (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_decision_valid(decision_valid),
    .i_decision      (decision),
    .i_class_en      (decision_class_en),
    .i_enable        (limit_enable),
    .i_period        (limit_period),
    .i_period_write  (limit_period_write),
    .i_burst         (limit_burst),
    .o_level         (limit_level),
    .o_count_limited (count_limited),
    .o_trigger_valid (trigger_valid),
    .o_trigger       (trigger),
    .o_class_en      (trigger_class_en),
    .o_idle          (limit_idle)
  );

  // Trigger port
  assign o_trig_valid = trigger_valid;
  assign o_trig_seq = trigger.seq;
  assign o_trig_coord = trigger.coord;
  assign o_trig_region = trigger.region;
  assign o_trig_class = trigger.class_index;
  assign o_trig_score = trigger.score;
  assign o_trig_code = trigger.code;
  assign o_trig_pass = trigger.pass;
  assign o_trig_parity_err = trigger.uncorrectable;
  assign o_trig_limited = trigger.limited;

  assign count_uncorrectable = trigger_valid && trigger.uncorrectable;
  assign count_corrected = trigger_valid && trigger.corrected;

  // Record stream
  oph_rec u_rec (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_decision_valid(trigger_valid),
    .i_decision      (trigger),
    .o_rec_tvalid    (o_rec_tvalid),
    .i_rec_tready    (i_rec_tready),
    .o_rec_tdata     (o_rec_tdata),
    .o_rec_tlast     (o_rec_tlast),
    .o_count_sent    (count_rec_sent),
    .o_count_dropped (count_rec_dropped)
  );

  // Score histograms
  oph_hist u_hist (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_decision_valid(trigger_valid),
    .i_decision      (trigger),
    .i_class_en      (trigger_class_en),
    .i_write_pending (hist_write_pending),
    .i_write         (hist_write),
    .i_write_address (hist_write_address),
    .i_write_data    (hist_write_data),
    .i_write_strobe  (hist_write_strobe),
    .o_write_hold    (hist_write_hold),
    .i_read          (hist_read),
    .i_read_address  (hist_read_address),
    .o_read_valid    (hist_read_valid),
    .o_read_data     (hist_read_data)
  );

  // Model loader
  oph_load #(
    .NUM_LANES(NUM_LANES)
  ) u_load (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_start              (csr_load_start),
    .i_start_shadow       (csr_load_shadow),
    .i_start_addr         (csr_load_addr),
    .o_load_request       (load_request),
    .i_ingest_closed      (ingest_closed),
    .i_pipe_idle          (merge_idle && decide_idle && limit_idle),
    .i_active_bank        (active_bank),
    .i_swap_armed         (swap_armed),
    .i_bank_busy          (bank_busy),
    .o_bank_valid         (bank_valid),
    .o_load_bank          (load_bank),
    .o_busy               (load_busy),
    .o_done               (load_done),
    .o_error              (load_error),
    .o_error_code         (load_error_code),
    .o_crc                (load_crc),
    .o_cycles             (load_cycles),
    .o_start_ignored      (load_start_ignored),
    .o_load_claim         (load_claim),
    .i_scrub_released     (scrub_released_all),
    .o_dram_arvalid       (o_dram_arvalid),
    .i_dram_arready       (i_dram_arready),
    .o_dram_arid          (o_dram_arid),
    .o_dram_araddr        (o_dram_araddr),
    .o_dram_arlen         (o_dram_arlen),
    .o_dram_arsize        (o_dram_arsize),
    .o_dram_arburst       (o_dram_arburst),
    .i_dram_rvalid        (i_dram_rvalid),
    .o_dram_rready        (o_dram_rready),
    .i_dram_rid           (i_dram_rid),
    .i_dram_rdata         (i_dram_rdata),
    .i_dram_rresp         (i_dram_rresp),
    .i_dram_rlast         (i_dram_rlast),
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
    .i_readback_ecc_err   (readback_ecc_err)
  );

  // Registers and interrupt
  oph_csr #(
    .NUM_LANES(NUM_LANES)
  ) u_csr (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_csr_awvalid        (i_csr_awvalid),
    .o_csr_awready        (o_csr_awready),
    .i_csr_awaddr         (i_csr_awaddr),
    .i_csr_wvalid         (i_csr_wvalid),
    .o_csr_wready         (o_csr_wready),
    .i_csr_wdata          (i_csr_wdata),
    .i_csr_wstrb          (i_csr_wstrb),
    .o_csr_bvalid         (o_csr_bvalid),
    .i_csr_bready         (i_csr_bready),
    .o_csr_bresp          (o_csr_bresp),
    .i_csr_arvalid        (i_csr_arvalid),
    .o_csr_arready        (o_csr_arready),
    .i_csr_araddr         (i_csr_araddr),
    .o_csr_rvalid         (o_csr_rvalid),
    .i_csr_rready         (i_csr_rready),
    .o_csr_rdata          (o_csr_rdata),
    .o_csr_rresp          (o_csr_rresp),
    .o_hold               (hold),
    .o_load_start         (csr_load_start),
    .o_load_shadow        (csr_load_shadow),
    .o_load_addr          (csr_load_addr),
    .o_swap_seq_write     (csr_swap_seq_write),
    .o_swap_seq_data      (csr_swap_seq_data),
    .o_swap_arm           (csr_swap_arm),
    .o_swap_cancel        (csr_swap_cancel),
    .i_bank_valid         (bank_valid),
    .i_active_bank        (active_bank),
    .i_bank_busy          (bank_busy),
    .i_load_bank          (load_bank),
    .i_swap_armed         (swap_armed),
    .i_swap_seq           (swap_seq),
    .i_next_seq           (next_seq),
    .i_swap_done          (swap_done),
    .i_swap_done_seq      (swap_done_seq),
    .i_swap_refused       (swap_refused),
    .i_swap_may_come      (swap_may_come),
    .i_load_busy          (load_busy),
    .i_ingest_closed      (hold || load_request),
    .i_load_done          (load_done),
    .i_load_error         (load_error),
    .i_load_error_code    (load_error_code),
    .i_load_crc           (load_crc),
    .i_load_cycles        (load_cycles),
    .i_load_start_ignored (load_start_ignored),
    .i_count_accepted     (count_accepted),
    .i_count_overrun      (count_overrun),
    .i_count_rejected     (count_rejected),
    .i_count_framing      (count_framing),
    .i_count_rec_sent     (count_rec_sent),
    .i_count_rec_dropped  (count_rec_dropped),
    .i_count_uncorrectable(count_uncorrectable),
    .i_count_corrected    (count_corrected),
    .i_ue_valid           (ue_valid),
    .i_ue                 (ue_report),
    .i_ce_valid           (ce_valid),
    .i_ce                 (ce_report),
    .i_scrub_report_valid (scrub_report_valid),
    .i_scrub_report       (scrub_report),
    .i_scrub_count_ce     (scrub_count_ce),
    .i_scrub_count_ue     (scrub_count_ue),
    .i_scrub_position     (scrub_position),
    .i_scrub_sweeps       (scrub_sweeps),
    .o_scrub_enable       (scrub_enable),
    .o_scrub_interval     (scrub_interval),
    .o_inject_start       (inject_start),
    .o_inject_request     (inject_request),
    .o_inject_cancel      (inject_cancel),
    .i_inject_done        (inject_done),
    .i_inject_refused     (inject_refused),
    .i_inject_aborted     (inject_aborted),
    .i_load_claim         (load_claim),
    .o_engine_bank_ue     (engine_bank_ue),
    .o_fence_write        (csr_fence_write),
    .o_fence_value        (csr_fence_value),
    .o_fence_auto         (csr_fence_auto),
    .i_fenced             (fenced),
    .i_engine_busy        (engine_busy),
    .i_fence_refused      (fence_refused),
    .i_fence_auto_done    (fence_auto_done),
    .i_fence_auto_engine  (fence_auto_engine),
    .i_copy_valid         (copy_valid),
    .i_readback_failed    (readback_failed),
    .o_hist_write_pending (hist_write_pending),
    .o_hist_write         (hist_write),
    .o_hist_write_address (hist_write_address),
    .o_hist_write_data    (hist_write_data),
    .o_hist_write_strobe  (hist_write_strobe),
    .i_hist_write_hold    (hist_write_hold),
    .o_hist_read          (hist_read),
    .o_hist_read_address  (hist_read_address),
    .i_hist_read_valid    (hist_read_valid),
    .i_hist_read_data     (hist_read_data),
    .o_class_en           (class_en),
    .o_thresh             (thresh),
    .o_code               (code),
    .o_limit_map          (limit_map),
    .o_limit_enable       (limit_enable),
    .o_limit_period       (limit_period),
    .o_limit_period_write (limit_period_write),
    .o_limit_burst        (limit_burst),
    .i_limit_level        (limit_level),
    .i_count_limited      (count_limited),
    .o_ch2_enable         (ch2_enable),
    .o_ch2_beat           (ch2_beat),
    .o_ch2_tol_x          (ch2_tol_x),
    .o_ch2_tol_y          (ch2_tol_y),
    .o_ch2_age            (ch2_age),
    .i_ch2_entries        (ch2_entries),
    .i_count_ch2_matched  (count_ch2_matched),
    .i_count_ch2_missed   (count_ch2_missed),
    .i_count_ch2_expired  (count_ch2_expired),
    .i_count_ch2_discarded(count_ch2_discarded),
    .i_count_ch2_dropped  (count_ch2_dropped),
    .i_count_ch2_framing  (count_ch2_framing),
    .o_irq                (o_irq)
  );

  if (LATENCY > LATENCY_LIMIT) begin : gen_latency_check
    $error("oph_top: latency %0d cycles is past the limit of %0d", LATENCY, LATENCY_LIMIT);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  localparam int TRIGGER_DELAY = LATENCY - INGEST_STAGES;

  logic any_start;
  logic readback_open_r;
  logic [TRIGGER_DELAY-1:0] after_reset_r;

  assign any_start = |start[0];

  // Track the readback of a load, from its start to its result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_open_r <= 1'b0;
    end else if (readback_start) begin
      readback_open_r <= 1'b1;
    end else if (|readback_done) begin
      readback_open_r <= 1'b0;
    end
  end

  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles.
  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[TRIGGER_DELAY-2:0], 1'b1} : '0;
  end

  // The backward checks look a whole engine or block latency back. They cost a shift
  // register each in simulation only. The forward checks name the sampled reset in their
  // antecedent, because a disable takes the reset's current value and would miss an
  // attempt that starts on the edge where a one-cycle reset ends. For the same reason a
  // backward check waits until reset was high in every cycle that it looks back on.
  /* verilator lint_off TICKCOUNT */

  // Every engine start returns its result ENGINE_STAGES later
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : gen_engine_check
    result_made_a :
    assert property (i_rst_n && start[0][e] |-> ##ENGINE_STAGES result_valid[e])
    else $error("oph_top: engine %0d result missing after its start", e);

    result_source_a :
    assert property (after_reset_r[ENGINE_STAGES-1] && result_valid[e] |-> $past(
      start[0][e], ENGINE_STAGES
    ))
    else $error("oph_top: engine %0d result without a start", e);
  end

  // Every accepted event leaves the trigger port at the fixed latency
  trigger_made_a :
  assert property (i_rst_n && any_start |-> ##TRIGGER_DELAY o_trig_valid)
  else $error("oph_top: trigger missing %0d cycles after the eighth beat", LATENCY);

  trigger_source_a :
  assert property (after_reset_r[TRIGGER_DELAY-1] && o_trig_valid |-> $past(
    any_start, TRIGGER_DELAY
  ))
  else $error("oph_top: trigger without an accepted event");

  // An event keeps the bank it was accepted with up to its trigger
  trigger_bank_a :
  assert property (after_reset_r[TRIGGER_DELAY-1] && o_trig_valid |-> trigger.bank == $past(
    meta.bank, TRIGGER_DELAY
  ))
  else $error("oph_top: trigger bank %0d differs from the bank at acceptance", trigger.bank);

  /* verilator lint_on TICKCOUNT */

  // Every engine start carries the bank of its metadata, and that bank is valid
  start_bank_a :
  assert property (any_start |-> meta_valid && start_bank == meta.bank && bank_valid[meta.bank])
  else $error("oph_top: start bank %0d differs from its metadata or is not valid", start_bank);

  // The recipe of a bank never changes while the bank is inactive with events in flight
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_recipe_check
    recipe_kept_a :
    assert property (after_reset_r[0] && $changed(
      {class_en[bank], thresh[bank], code[bank], limit_map[bank]}
    ) |-> active_bank == bank_t'(bank) || !bank_busy[bank])
    else $error("oph_top: decision registers of bank %0d changed under its events", bank);
  end

  // No model write or readback touches a bank with an event in flight
  load_bank_idle_a :
  assert property (load_clear || load_we || readback_start || readback_open_r |->
                   !bank_busy[load_bank])
  else $error("oph_top: model bank %0d written or read back with an event in flight", load_bank);

  // No model write reaches a bank that the scrubbers still hold
  load_released_a :
  assert property (load_clear || load_we |-> load_claim[load_bank] && scrub_released_all[load_bank])
  else $error("oph_top: model bank %0d written before both scrubbers released it", load_bank);

  // Nothing starts once the loader sees the ingest closed
  closed_start_a :
  assert property (ingest_closed |-> !any_start)
  else $error("oph_top: engine started while the ingest is closed");
`endif

endmodule
