// Register block proof wrapper

module oph_formal_csr
  import oph_pkg::*;
#(
  type engine_banks_t = logic [NUM_ENGINES-1:0][NUM_BANKS-1:0],
  type positions_t = model_addr_t[NUM_ENGINES-1:0][NUM_BANKS-1:0],
  type sweeps_t = logic [NUM_ENGINES-1:0][NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0],

  // Property groups, all on in simulation. Each proof turns one on and leaves the others out.
  parameter bit PROVE_BUS = 1'b1,
  parameter bit PROVE_CONTROL = 1'b1,
  parameter bit PROVE_DECISION = 1'b1,
  parameter bit PROVE_COUNTERS = 1'b1,
  parameter bit PROVE_LOGS = 1'b1,
  parameter bit PROVE_SCRUB = 1'b1,
  parameter bit PROVE_LIMIT = 1'b1
) (
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_csr_awvalid,
  input logic          [ CSR_ADDR_W-1:0] i_csr_awaddr,
  input logic                            i_csr_wvalid,
  input logic          [ CSR_DATA_W-1:0] i_csr_wdata,
  input logic          [            3:0] i_csr_wstrb,
  input logic                            i_csr_bready,
  input logic                            i_csr_arvalid,
  input logic          [ CSR_ADDR_W-1:0] i_csr_araddr,
  input logic                            i_csr_rready,
  input logic          [  NUM_BANKS-1:0] i_bank_valid,
  input bank_t                           i_active_bank,
  input logic          [  NUM_BANKS-1:0] i_bank_busy,
  input bank_t                           i_load_bank,
  input logic          [  NUM_BANKS-1:0] i_load_claim,
  input logic                            i_swap_armed,
  input seq_t                            i_swap_seq,
  input seq_t                            i_next_seq,
  input logic                            i_swap_may_come,
  input logic                            i_swap_done,
  input seq_t                            i_swap_done_seq,
  input logic                            i_swap_refused,
  input logic                            i_load_busy,
  input logic                            i_ingest_closed,
  input logic                            i_load_done,
  input logic                            i_load_error,
  input load_error_e                     i_load_error_code,
  input logic          [           31:0] i_load_crc,
  input logic          [           31:0] i_load_cycles,
  input logic                            i_load_start_ignored,
  input logic                            i_count_accepted,
  input logic                            i_count_overrun,
  input logic                            i_count_rejected,
  input logic                            i_count_framing,
  input logic                            i_count_rec_sent,
  input logic                            i_count_rec_dropped,
  input logic                            i_count_uncorrectable,
  input logic                            i_count_corrected,
  input logic          [NUM_ENGINES-1:0] i_ue_valid,
  input ecc_report_t                     i_ue                 [NUM_ENGINES],
  input logic          [NUM_ENGINES-1:0] i_ce_valid,
  input ecc_report_t                     i_ce                 [NUM_ENGINES],
  input logic          [NUM_ENGINES-1:0] i_scrub_report_valid,
  input scrub_report_t                   i_scrub_report       [NUM_ENGINES],
  input engine_banks_t                   i_scrub_count_ce,
  input engine_banks_t                   i_scrub_count_ue,
  input positions_t                      i_scrub_position,
  input sweeps_t                         i_scrub_sweeps,
  input logic          [NUM_ENGINES-1:0] i_inject_done,
  input logic          [NUM_ENGINES-1:0] i_inject_refused,
  input logic          [NUM_ENGINES-1:0] i_inject_aborted,
  input logic          [NUM_ENGINES-1:0] i_fenced,
  input logic          [NUM_ENGINES-1:0] i_engine_busy,
  input logic                            i_fence_refused,
  input logic                            i_fence_auto_done,
  input logic                            i_fence_auto_engine,
  input engine_banks_t                   i_copy_valid,
  input logic          [NUM_ENGINES-1:0] i_readback_failed,
  input logic                            i_hist_write_hold,
  input logic                            i_hist_answer,
  input logic          [ CSR_DATA_W-1:0] i_hist_read_data,

  // Trigger limit and second channel inputs, free in the proof and idle where a bench leaves
  // them open
  input  bucket_mask_t                   i_count_limited = '0,
  input  limit_burst_t [NUM_BUCKETS-1:0] i_limit_level = '0,
  input  ch2_count_t                     i_ch2_entries = '0,
  input  logic                           i_count_ch2_matched = 1'b0,
  input  logic                           i_count_ch2_missed = 1'b0,
  input  ch2_count_t                     i_count_ch2_expired = '0,
  input  logic                           i_count_ch2_discarded = 1'b0,
  input  logic                           i_count_ch2_dropped = 1'b0,
  input  logic                           i_count_ch2_framing = 1'b0,
  output logic                           o_csr_awready,
  output logic                           o_csr_wready,
  output logic                           o_csr_bvalid,
  output logic                           o_csr_arready,
  output logic                           o_csr_rvalid,
  output logic                           o_inject_pending
);

  localparam int READ_STEPS = 3;
  localparam int LANES = NUM_LANES_REDUCED;

  typedef logic [CSR_ADDR_W-1:0] address_t;
  typedef logic [CSR_DATA_W-1:0] word_t;

  // Offsets and fields of the register map
  localparam address_t OFFSET_ID = 12'h000;
  localparam address_t OFFSET_VERSION = 12'h004;
  localparam address_t OFFSET_LOAD_CTRL = 12'h028;
  localparam address_t OFFSET_LOAD_STATUS = 12'h02C;
  localparam address_t OFFSET_IRQ_STATUS = 12'h040;
  localparam address_t OFFSET_IRQ_ENABLE = 12'h044;
  localparam address_t OFFSET_UE_STATUS = 12'h050;
  localparam address_t OFFSET_UE_WHERE = 12'h054;
  localparam address_t OFFSET_UE_SEQ = 12'h058;
  localparam address_t OFFSET_COUNT_CLEAR = 12'h060;
  localparam address_t OFFSET_SWAP_SEQ = 12'h070;
  localparam address_t OFFSET_SWAP_CTRL = 12'h074;
  localparam address_t OFFSET_COUNT = 12'h080;
  localparam address_t OFFSET_ECC = 12'h700;
  localparam address_t OFFSET_SCRUB_CTRL = OFFSET_ECC + 12'h00;
  localparam address_t OFFSET_SCRUB_STATUS = OFFSET_ECC + 12'h04;
  localparam address_t OFFSET_SCRUB_POSITION = OFFSET_ECC + 12'h08;
  localparam address_t OFFSET_SCRUB_SWEEPS = OFFSET_ECC + 12'h10;
  localparam address_t OFFSET_INJECT_WHERE = OFFSET_ECC + 12'h20;
  localparam address_t OFFSET_INJECT_BITS = OFFSET_ECC + 12'h24;
  localparam address_t OFFSET_INJECT_CTRL = OFFSET_ECC + 12'h28;
  localparam address_t OFFSET_INJECT_STATUS = OFFSET_ECC + 12'h2C;
  localparam address_t OFFSET_CE_STATUS = OFFSET_ECC + 12'h40;
  localparam address_t OFFSET_CE_WHERE = OFFSET_ECC + 12'h44;
  localparam address_t OFFSET_CE_SEQ = OFFSET_ECC + 12'h48;
  localparam address_t OFFSET_SCRUB_LOG_STATUS = OFFSET_ECC + 12'h50;
  localparam address_t OFFSET_SCRUB_LOG_WHERE = OFFSET_ECC + 12'h54;
  localparam address_t OFFSET_FENCE_CTRL = 12'h7C0;
  localparam address_t OFFSET_FENCE_STATUS = 12'h7C4;
  localparam address_t OFFSET_COPY_STATUS = 12'h7C8;
  localparam address_t OFFSET_HIST = 12'h800;
  localparam address_t OFFSET_LIMIT_MAP = 12'h160;
  localparam address_t OFFSET_LIMIT_CTRL = 12'hA00;
  localparam address_t OFFSET_LIMIT_PERIOD = 12'hA20;
  localparam address_t OFFSET_LIMIT_BURST = 12'hA40;
  localparam address_t OFFSET_LIMIT_LEVEL = 12'hA60;
  localparam address_t OFFSET_CH2_CTRL = 12'hB00;
  localparam address_t OFFSET_CH2_TOL_X = 12'hB04;
  localparam address_t OFFSET_CH2_TOL_Y = 12'hB08;
  localparam address_t OFFSET_CH2_AGE = 12'hB0C;
  localparam address_t OFFSET_CH2_STATUS = 12'hB10;
  localparam int BANK_BIT = 10;
  localparam int LOAD_CTRL_START = 0;
  localparam int LOAD_CTRL_SHADOW = 1;
  localparam int SWAP_CTRL_ARM = 0;
  localparam int SWAP_CTRL_CANCEL = 1;
  localparam int FENCE_AUTO = 8;
  localparam int FENCE_REFUSED = 8;
  localparam int FENCE_AUTO_FENCED = 9;
  localparam word_t ID_VALUE = 32'h4F50_4842;
  localparam word_t VERSION_VALUE = 32'h0001_0006;
  localparam word_t LIMIT_MAP_RESET = 32'h7654_3210;
  localparam word_t CH2_AGE_RESET_VALUE = 32'h0000_FFFF;

  // Interrupt causes, with FENCE and FENCE_ERR above those of release 1.2, and LIMIT and CH2
  // above those
  localparam int CAUSES = 14;
  localparam int CAUSE_SWAP_ERR = 8;

  // Writable bits of the scrub control and injection registers
  localparam word_t SCRUB_CTRL_MASK = 32'hFFFF_0001;
  localparam word_t WHERE_MASK = 32'h7FF7_1F03;
  localparam word_t BITS_MASK = 32'h0001_1F1F;

  // Injection states
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_PENDING = 3'd1;
  localparam logic [2:0] STATE_DONE = 3'd2;
  localparam logic [2:0] STATE_REFUSED = 3'd3;
  localparam logic [2:0] STATE_ABORTED = 3'd4;

  // Words of the stored model, and the memory depths
  localparam int NODE_WORD_BITS = 29;
  localparam int LEAF_WORD_BITS = 22;
  localparam int LEAF_MEMORY = 7;
  localparam int LEAF_DEPTH = 2048;

  // Cycles from a write's BVALID to START_IGNORED and to SWAP_STATUS.REFUSED
  localparam int IGNORED_DELAY = 2;
  localparam int REFUSED_DELAY = 3;

  // Counter table
  localparam int COUNTERS = 24;
  localparam int STEP_W = 6;
  // ACCEPTED, REC_SENT and CH2_MATCHED wrap, the others saturate
  localparam logic [COUNTERS-1:0] COUNTER_WRAPS = 24'h04_0011;

  // Writable bits of the trigger limit and second channel registers
  localparam word_t LIMIT_CTRL_MASK = 32'h0000_00FF;
  localparam word_t LIMIT_BURST_MASK = 32'h0000_FFFF;
  localparam word_t CH2_CTRL_MASK = 32'h0000_0701;
  localparam word_t CH2_TOL_MASK = 32'h00FF_FFFF;
  localparam word_t CH2_AGE_MASK = 32'h0000_FFFF;
  localparam int CH2_BEAT = 8;
  localparam logic [2:0] CH2_BEAT_LAST = 3'd6;

  typedef logic [NUM_REGIONS-1:0][NUM_CLASSES-1:0] class_en_t;
  typedef score_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] thresh_t;
  typedef code_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] code_set_t;

  logic [1:0] bresp;
  logic [CSR_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic hold;
  logic load_start;
  logic load_shadow;
  logic [AXI_ADDR_W-1:0] load_addr;
  logic swap_seq_write;
  seq_t swap_seq_data;
  logic swap_arm;
  logic swap_cancel;
  logic scrub_enable;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic [NUM_ENGINES-1:0] inject_start;
  inject_request_t inject_request;
  logic inject_cancel;
  engine_banks_t engine_bank_ue;
  logic fence_write;
  logic [NUM_ENGINES-1:0] fence_value;
  logic fence_auto;
  logic hist_write_pending;
  logic hist_write;
  logic [HIST_REG_ADDR_W-1:0] hist_write_address;
  word_t hist_write_data;
  logic [3:0] hist_write_strobe;
  logic hist_read;
  logic [HIST_REG_ADDR_W-1:0] hist_read_address;
  logic hist_read_valid;
  class_en_t [NUM_BANKS-1:0] class_en;
  thresh_t [NUM_BANKS-1:0] thresh;
  code_set_t [NUM_BANKS-1:0] code;
  limit_maps_t limit_map;
  bucket_mask_t limit_enable;
  limit_period_t [NUM_BUCKETS-1:0] limit_period;
  bucket_mask_t limit_period_write;
  limit_burst_t [NUM_BUCKETS-1:0] limit_burst;
  logic [CH2_SETTING_COPIES-1:0] ch2_enable;
  logic [BEAT_W-1:0] ch2_beat;
  ch2_tolerance_t ch2_tol_x;
  ch2_tolerance_t ch2_tol_y;
  ch2_age_t [CH2_SETTING_COPIES-1:0] ch2_age;
  logic irq;

  oph_csr #(
    .NUM_LANES(LANES)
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
    .o_csr_bresp          (bresp),
    .i_csr_arvalid        (i_csr_arvalid),
    .o_csr_arready        (o_csr_arready),
    .i_csr_araddr         (i_csr_araddr),
    .o_csr_rvalid         (o_csr_rvalid),
    .i_csr_rready         (i_csr_rready),
    .o_csr_rdata          (rdata),
    .o_csr_rresp          (rresp),
    .o_hold               (hold),
    .o_load_start         (load_start),
    .o_load_shadow        (load_shadow),
    .o_load_addr          (load_addr),
    .o_swap_seq_write     (swap_seq_write),
    .o_swap_seq_data      (swap_seq_data),
    .o_swap_arm           (swap_arm),
    .o_swap_cancel        (swap_cancel),
    .i_bank_valid         (i_bank_valid),
    .i_active_bank        (i_active_bank),
    .i_bank_busy          (i_bank_busy),
    .i_load_bank          (i_load_bank),
    .i_load_claim         (i_load_claim),
    .i_swap_armed         (i_swap_armed),
    .i_swap_seq           (i_swap_seq),
    .i_next_seq           (i_next_seq),
    .i_swap_may_come      (i_swap_may_come),
    .i_swap_done          (i_swap_done),
    .i_swap_done_seq      (i_swap_done_seq),
    .i_swap_refused       (i_swap_refused),
    .i_load_busy          (i_load_busy),
    .i_ingest_closed      (i_ingest_closed),
    .i_load_done          (i_load_done),
    .i_load_error         (i_load_error),
    .i_load_error_code    (i_load_error_code),
    .i_load_crc           (i_load_crc),
    .i_load_cycles        (i_load_cycles),
    .i_load_start_ignored (i_load_start_ignored),
    .i_count_accepted     (i_count_accepted),
    .i_count_overrun      (i_count_overrun),
    .i_count_rejected     (i_count_rejected),
    .i_count_framing      (i_count_framing),
    .i_count_rec_sent     (i_count_rec_sent),
    .i_count_rec_dropped  (i_count_rec_dropped),
    .i_count_uncorrectable(i_count_uncorrectable),
    .i_count_corrected    (i_count_corrected),
    .i_ue_valid           (i_ue_valid),
    .i_ue                 (i_ue),
    .i_ce_valid           (i_ce_valid),
    .i_ce                 (i_ce),
    .i_scrub_report_valid (i_scrub_report_valid),
    .i_scrub_report       (i_scrub_report),
    .i_scrub_count_ce     (i_scrub_count_ce),
    .i_scrub_count_ue     (i_scrub_count_ue),
    .i_scrub_position     (i_scrub_position),
    .i_scrub_sweeps       (i_scrub_sweeps),
    .o_scrub_enable       (scrub_enable),
    .o_scrub_interval     (scrub_interval),
    .o_inject_start       (inject_start),
    .o_inject_request     (inject_request),
    .o_inject_cancel      (inject_cancel),
    .i_inject_done        (i_inject_done),
    .i_inject_refused     (i_inject_refused),
    .i_inject_aborted     (i_inject_aborted),
    .o_engine_bank_ue     (engine_bank_ue),
    .o_fence_write        (fence_write),
    .o_fence_value        (fence_value),
    .o_fence_auto         (fence_auto),
    .i_fenced             (i_fenced),
    .i_engine_busy        (i_engine_busy),
    .i_fence_refused      (i_fence_refused),
    .i_fence_auto_done    (i_fence_auto_done),
    .i_fence_auto_engine  (i_fence_auto_engine),
    .i_copy_valid         (i_copy_valid),
    .i_readback_failed    (i_readback_failed),
    .o_hist_write_pending (hist_write_pending),
    .o_hist_write         (hist_write),
    .o_hist_write_address (hist_write_address),
    .o_hist_write_data    (hist_write_data),
    .o_hist_write_strobe  (hist_write_strobe),
    .i_hist_write_hold    (i_hist_write_hold),
    .o_hist_read          (hist_read),
    .o_hist_read_address  (hist_read_address),
    .i_hist_read_valid    (hist_read_valid),
    .i_hist_read_data     (i_hist_read_data),
    .o_irq                (irq),
    .o_class_en           (class_en),
    .o_thresh             (thresh),
    .o_code               (code),
    .o_limit_map          (limit_map),
    .o_limit_enable       (limit_enable),
    .o_limit_period       (limit_period),
    .o_limit_period_write (limit_period_write),
    .o_limit_burst        (limit_burst),
    .i_limit_level        (i_limit_level),
    .i_count_limited      (i_count_limited),
    .o_ch2_enable         (ch2_enable),
    .o_ch2_beat           (ch2_beat),
    .o_ch2_tol_x          (ch2_tol_x),
    .o_ch2_tol_y          (ch2_tol_y),
    .o_ch2_age            (ch2_age),
    .i_ch2_entries        (i_ch2_entries),
    .i_count_ch2_matched  (i_count_ch2_matched),
    .i_count_ch2_missed   (i_count_ch2_missed),
    .i_count_ch2_expired  (i_count_ch2_expired),
    .i_count_ch2_discarded(i_count_ch2_discarded),
    .i_count_ch2_dropped  (i_count_ch2_dropped),
    .i_count_ch2_framing  (i_count_ch2_framing)
  );

  // Decision registers of either bank, from the register map
  function automatic logic is_decision(input address_t address);
    address_t offset;
    offset = address & ~(CSR_ADDR_W'(1) << BANK_BIT);
    return (offset >= 12'h100 && offset < 12'h110) || (offset >= 12'h140 && offset < 12'h150) ||
        (offset >= 12'h160 && offset < 12'h170) || (offset >= 12'h200 && offset < 12'h280);
  endfunction

  // Trigger limit registers: the enables, then a word per bucket in each array
  function automatic logic is_limit(input address_t address);
    return address == OFFSET_LIMIT_CTRL || (address >= OFFSET_LIMIT_PERIOD && address < 12'hA80);
  endfunction

  // Second channel registers
  function automatic logic is_ch2(input address_t address);
    return address >= OFFSET_CH2_CTRL && address <= OFFSET_CH2_STATUS;
  endfunction

  // The histogram window: settings, status and count, then the 64 bins of a page
  function automatic logic is_hist(input address_t address);
    return (address >= 12'h800 && address < 12'h830) || (address >= 12'h900 && address < 12'hA00);
  endfunction

  // The histogram registers that take writes: HIST_CTRL, HIST_PAGE, HIST_BASE and HIST_SHIFT
  function automatic logic is_hist_writable(input address_t address);
    return is_hist(address) && address < 12'h830 && address != 12'h804 && address != 12'h808;
  endfunction

  // Every register of the map, address bits 1:0 ignored
  function automatic logic is_mapped(input address_t address);
    address_t word;
    word = address & ~address_t'(3);
    case (word)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02C,
          12'h030, 12'h034, 12'h040, 12'h044, 12'h050, 12'h054, 12'h058, 12'h060, 12'h068,
          12'h070, 12'h074, 12'h078, 12'h07C:
      return 1'b1;
      12'h700, 12'h704, 12'h708, 12'h70C, 12'h710, 12'h714, 12'h720, 12'h724, 12'h728, 12'h72C,
          12'h740, 12'h744, 12'h748, 12'h750, 12'h754, 12'h7C0, 12'h7C4, 12'h7C8:
      return 1'b1;
      default:
      return (word >= 12'h080 && word < 12'h0E0) || is_decision(
          word
      ) || is_hist(
          word
      ) || is_limit(
          word
      ) || is_ch2(
          word
      );
    endcase
  endfunction

  // Registers read by each group, the rest of the map reading 0 from it
  function automatic logic owned_by_control(input address_t address);
    case (address)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h02C, 12'h030,
          12'h034, 12'h068, 12'h070, 12'h078, 12'h07C, 12'h7C0, 12'h7C4, 12'h7C8:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic owned_by_logs(input address_t address);
    case (address)
      12'h040, 12'h044, 12'h050, 12'h054, 12'h058, 12'h704, 12'h740, 12'h744, 12'h748, 12'h750,
          12'h754:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic owned_by_scrub(input address_t address);
    case (address)
      12'h700, 12'h708, 12'h70C, 12'h710, 12'h714, 12'h720, 12'h724, 12'h72C: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic owned_by_counters(input address_t address);
    return address >= 12'h080 && address < 12'h0E0;
  endfunction

  function automatic logic owned_by_limit(input address_t address);
    return is_limit(address);
  endfunction

  function automatic logic owned_by_ch2(input address_t address);
    return is_ch2(address);
  endfunction

  // Expand byte strobes to a bit mask
  function automatic word_t strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Location fields in the layout of the WHERE registers
  function automatic word_t where_word(input logic engine, input bank_t bank,
                                       input lane_index_t lane, input memory_t memory,
                                       input model_addr_t address);
    return {1'b0, address, 1'b0, memory, 3'b000, lane, 6'b00_0000, bank, engine};
  endfunction

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = i_csr_awvalid && o_csr_awready;
  assign w_fire  = i_csr_wvalid && o_csr_wready;
  assign b_fire  = o_csr_bvalid && i_csr_bready;
  assign ar_fire = i_csr_arvalid && o_csr_arready;
  assign r_fire  = o_csr_rvalid && i_csr_rready;

  // Requests without a response
  logic [1:0] writes_open_r;
  logic [1:0] data_open_r;
  logic [1:0] reads_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open_r <= '0;
      data_open_r   <= '0;
      reads_open_r  <= '0;
    end else begin
      writes_open_r <= writes_open_r + 2'(aw_fire) - 2'(b_fire);
      data_open_r   <= data_open_r + 2'(w_fire) - 2'(b_fire);
      reads_open_r  <= reads_open_r + 2'(ar_fire) - 2'(r_fire);
    end
  end

  // The last write address, data and read address taken
  // A write buffer takes nothing from its commit until BVALID has risen, so
  // these hold the committed write through the cycle of its response.
  logic [CSR_ADDR_W-1:2] write_word_r;
  word_t write_data_r;
  logic [3:0] write_strb_r;
  logic [CSR_ADDR_W-1:2] read_word_r;

  always_ff @(posedge i_clk) begin
    if (aw_fire) write_word_r <= i_csr_awaddr[CSR_ADDR_W-1:2];
    if (w_fire) begin
      write_data_r <= i_csr_wdata;
      write_strb_r <= i_csr_wstrb;
    end
    if (ar_fire) read_word_r <= i_csr_araddr[CSR_ADDR_W-1:2];
  end

  // The write being committed or answered, decoded
  address_t write_address;
  address_t read_address;
  word_t write_mask;
  word_t write_bits;
  logic write_decision;
  bank_t write_bank;
  logic write_held;
  logic write_hist;
  logic write_waiting;
  logic commit;
  logic b_rise;
  logic load_both;
  logic swap_both;
  logic [7:0] commands;

  assign write_address = {write_word_r, 2'b00};
  assign read_address = {read_word_r, 2'b00};
  assign write_mask = strobe_mask(write_strb_r);
  assign write_bits = write_data_r & write_mask;
  assign write_decision = is_decision(write_address);
  assign write_bank = write_address[BANK_BIT];
  assign write_hist = is_hist_writable(write_address);
  assign write_waiting = writes_open_r != '0 && data_open_r != '0 && !o_csr_bvalid;
  assign write_held = (write_decision && i_bank_busy[write_bank] &&
                       ((write_bank != i_active_bank) || i_swap_may_come)) ||
      (write_hist && i_hist_write_hold);
  assign load_both = (write_address == OFFSET_LOAD_CTRL) && write_bits[LOAD_CTRL_START] &&
      write_bits[LOAD_CTRL_SHADOW];
  assign swap_both = (write_address == OFFSET_SWAP_CTRL) && write_bits[SWAP_CTRL_ARM] &&
      write_bits[SWAP_CTRL_CANCEL];
  assign commands = {
    load_start,
    swap_seq_write,
    swap_arm,
    swap_cancel,
    |inject_start,
    inject_cancel,
    fence_write,
    |limit_period_write
  };

  // The block's commit, tied below to the rise of BVALID that follows it
  assign commit = u_csr.write;

  // Histogram unit: answers each read request once, when the bench says so
  // The answer may come in the cycle of the request, and any number of cycles later.
  logic hist_open;
  logic hist_waiting_r;

  assign hist_open = hist_read || hist_waiting_r;
  assign hist_read_valid = hist_open && i_hist_answer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_waiting_r <= 1'b0;
    end else begin
      hist_waiting_r <= hist_open && !hist_read_valid;
    end
  end

  // Response state a cycle back
  logic reset_r;
  logic b_stalled_r;
  logic r_stalled_r;
  logic bvalid_r;
  logic commit_r;
  logic [1:0] bresp_r;
  logic [CSR_DATA_W-1:0] rdata_r;
  logic [1:0] rresp_r;
  logic [READ_STEPS-1:0] read_line_r;
  logic write_ready_r;
  logic held_r;
  logic hist_hold_r;
  logic [7:0] commands_r;
  bank_t active_bank_r;
  logic [NUM_BANKS-1:0] bank_busy_r;
  logic swap_may_come_r;
  class_en_t [NUM_BANKS-1:0] class_en_r;
  thresh_t [NUM_BANKS-1:0] thresh_r;
  code_set_t [NUM_BANKS-1:0] code_r;
  limit_maps_t limit_map_r;
  logic [IGNORED_DELAY-1:0] load_both_line_r;
  logic [REFUSED_DELAY-1:0] swap_both_line_r;
  logic hist_answer_r;
  logic read_hist_r;
  logic hist_answered_r;
  word_t read_data_ref_r;

  always_ff @(posedge i_clk) begin
    reset_r <= !i_rst_n;
    bresp_r <= bresp;
    rdata_r <= rdata;
    rresp_r <= rresp;
    active_bank_r <= i_active_bank;
    bank_busy_r <= i_bank_busy;
    swap_may_come_r <= i_swap_may_come;
    class_en_r <= class_en;
    thresh_r <= thresh;
    code_r <= code;
    limit_map_r <= limit_map;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_stalled_r      <= 1'b0;
      r_stalled_r      <= 1'b0;
      bvalid_r         <= 1'b0;
      commit_r         <= 1'b0;
      read_line_r      <= '0;
      write_ready_r    <= 1'b0;
      held_r           <= 1'b0;
      hist_hold_r      <= 1'b0;
      commands_r       <= '0;
      load_both_line_r <= '0;
      swap_both_line_r <= '0;
      hist_answer_r    <= 1'b0;
      read_hist_r      <= 1'b0;
      hist_answered_r  <= 1'b0;
    end else begin
      b_stalled_r      <= o_csr_bvalid && !i_csr_bready;
      r_stalled_r      <= o_csr_rvalid && !i_csr_rready;
      bvalid_r         <= o_csr_bvalid;
      commit_r         <= commit;
      read_line_r      <= {read_line_r[READ_STEPS-2:0], ar_fire};
      write_ready_r    <= write_waiting && !write_held;
      held_r           <= write_waiting && write_held;
      hist_hold_r      <= write_waiting && write_hist && i_hist_write_hold;
      commands_r       <= commands;
      load_both_line_r <= {load_both_line_r[IGNORED_DELAY-2:0], b_rise && load_both};
      swap_both_line_r <= {swap_both_line_r[REFUSED_DELAY-2:0], b_rise && swap_both};
      hist_answer_r    <= hist_read_valid;
      if (ar_fire) begin
        read_hist_r <= is_hist(i_csr_araddr & ~address_t'(3));
      end
      if (ar_fire) begin
        hist_answered_r <= 1'b0;
      end else if (hist_read_valid) begin
        hist_answered_r <= 1'b1;
      end
    end
  end

  assign b_rise = o_csr_bvalid && !bvalid_r;

  // The data a read must return: the groups' merge in the read's third cycle, or the
  // histogram unit's answer
  always_ff @(posedge i_clk) begin
    if (read_line_r[1] && !read_hist_r) begin
      read_data_ref_r <= is_mapped(read_address) ? u_csr.read_data : '0;
    end else if (hist_read_valid) begin
      read_data_ref_r <= i_hist_read_data;
    end
  end

  // Decision registers of a bank with events in flight change only while it is
  // active with no swap that could make it inactive as the write takes effect
  logic [NUM_BANKS-1:0] bank_open_r;
  logic [NUM_BANKS-1:0] bank_kept;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank_kept
    assign bank_open_r[bank] = !bank_busy_r[bank] ||
        (active_bank_r == bank_t'(bank) && !swap_may_come_r);
    assign bank_kept[bank] = bank_open_r[bank] ||
        (class_en[bank] == class_en_r[bank] && thresh[bank] == thresh_r[bank] &&
         code[bank] == code_r[bank] && limit_map[bank] == limit_map_r[bank]);
  end

  // Writes of this cycle's commit, by register
  function automatic logic commit_to(input address_t address);
    return commit && (write_word_r == address[CSR_ADDR_W-1:2]);
  endfunction

  // Counters of the counter table, with the cycle of a COUNT_CLEAR write taking effect
  // The scrub counters add one per engine and bank that reports in a cycle.
  function automatic logic [STEP_W-1:0] ones(input logic [NUM_ENGINES*NUM_BANKS-1:0] pulses);
    logic [STEP_W-1:0] total;
    total = '0;
    for (int index = 0; index < NUM_ENGINES * NUM_BANKS; index++) begin
      total = total + STEP_W'(pulses[index]);
    end
    return total;
  endfunction

  logic [COUNTERS-1:0][STEP_W-1:0] increments;
  logic [COUNTERS-1:0][CSR_DATA_W-1:0] count_values;

  assign increments = {
    STEP_W'(i_count_ch2_framing),
    STEP_W'(i_count_ch2_dropped),
    STEP_W'(i_count_ch2_discarded),
    STEP_W'(i_count_ch2_expired),
    STEP_W'(i_count_ch2_missed),
    STEP_W'(i_count_ch2_matched),
    STEP_W'(i_count_limited[7]),
    STEP_W'(i_count_limited[6]),
    STEP_W'(i_count_limited[5]),
    STEP_W'(i_count_limited[4]),
    STEP_W'(i_count_limited[3]),
    STEP_W'(i_count_limited[2]),
    STEP_W'(i_count_limited[1]),
    STEP_W'(i_count_limited[0]),
    ones(i_scrub_count_ue),
    ones(i_scrub_count_ce),
    STEP_W'(i_count_corrected),
    STEP_W'(i_count_uncorrectable),
    STEP_W'(i_count_rec_dropped),
    STEP_W'(i_count_rec_sent),
    STEP_W'(i_count_framing),
    STEP_W'(i_count_rejected),
    STEP_W'(i_count_overrun),
    STEP_W'(i_count_accepted)
  };

  for (genvar i = 0; i < COUNTERS; i++) begin : gen_count_value
    assign count_values[i] = u_csr.u_counters.gen_counter[i].u_counter.o_count;
  end

  logic [COUNTERS-1:0][STEP_W-1:0] increments_r;
  logic [COUNTERS-1:0][CSR_DATA_W-1:0] count_values_r;

  always_ff @(posedge i_clk) begin
    increments_r   <= increments;
    count_values_r <= count_values;
  end

  // A write takes effect in the first cycle of its response
  logic [COUNTERS-1:0] count_clear;

  assign count_clear = (b_rise && write_word_r == OFFSET_COUNT_CLEAR[CSR_ADDR_W-1:2]) ?
      write_bits[COUNTERS-1:0] : '0;

  // Bank error flags of each engine, from its walk's UE reports and its scrub UE counts
  engine_banks_t walk_ue_banks;
  logic [NUM_BANKS-1:0] scrub_ue_banks;
  engine_banks_t ref_bank_ue_r;
  logic [NUM_BANKS-1:0] ref_bank_ue_any;
  logic [NUM_BANKS-1:0] ref_bank_ue_service;

  always_comb begin
    walk_ue_banks = '0;
    scrub_ue_banks = '0;
    ref_bank_ue_any = '0;
    ref_bank_ue_service = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (i_ue_valid[engine] && i_ue[engine].bank == bank_t'(bank)) begin
          walk_ue_banks[engine][bank] = 1'b1;
        end
        if (i_scrub_count_ue[engine][bank]) begin
          scrub_ue_banks[bank] = 1'b1;
        end
      end
      ref_bank_ue_any = ref_bank_ue_any | ref_bank_ue_r[engine];
      if (!i_fenced[engine]) begin
        ref_bank_ue_service = ref_bank_ue_service | ref_bank_ue_r[engine];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_bank_ue_r <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        ref_bank_ue_r[engine] <= (ref_bank_ue_r[engine] | walk_ue_banks[engine] |
                                  i_scrub_count_ue[engine]) & ~i_load_claim;
      end
    end
  end

  // Scrub reports that reach the scrub log: no UE of a bank marked in either engine
  logic [NUM_ENGINES-1:0] scrub_logged;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      scrub_logged[engine] = i_scrub_report_valid[engine] &&
          !(i_scrub_report[engine].uncorrectable && ref_bank_ue_any[i_scrub_report[engine].bank]);
    end
  end

  // Reference logs: the first report while empty or cleared now, engine 0 first
  logic ue_clear;
  logic ce_clear;
  logic scrub_clear;
  logic ref_ue_valid_r;
  logic ref_ue_overflow_r;
  ecc_report_t ref_ue_r;
  logic ref_ce_valid_r;
  logic ref_ce_overflow_r;
  ecc_report_t ref_ce_r;
  logic ref_scrub_valid_r;
  logic ref_scrub_overflow_r;
  scrub_report_t ref_scrub_r;

  assign ue_clear = commit_to(OFFSET_UE_STATUS) && write_bits[0];
  assign ce_clear = commit_to(OFFSET_CE_STATUS) && write_bits[0];
  assign scrub_clear = commit_to(OFFSET_SCRUB_LOG_STATUS) && write_bits[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_ue_valid_r <= 1'b0;
      ref_ue_overflow_r <= 1'b0;
      ref_ue_r <= '0;
      ref_ce_valid_r <= 1'b0;
      ref_ce_overflow_r <= 1'b0;
      ref_ce_r <= '0;
      ref_scrub_valid_r <= 1'b0;
      ref_scrub_overflow_r <= 1'b0;
      ref_scrub_r <= '0;
    end else begin
      ref_ue_valid_r <= (ref_ue_valid_r && !ue_clear) || (i_ue_valid != '0);
      ref_ue_overflow_r <= (ref_ue_overflow_r && !ue_clear) || (i_ue_valid == '1) ||
          ((i_ue_valid != '0) && ref_ue_valid_r && !ue_clear);
      if ((i_ue_valid != '0) && (!ref_ue_valid_r || ue_clear)) begin
        ref_ue_r <= i_ue_valid[0] ? i_ue[0] : i_ue[1];
      end
      ref_ce_valid_r <= (ref_ce_valid_r && !ce_clear) || (i_ce_valid != '0);
      ref_ce_overflow_r <= (ref_ce_overflow_r && !ce_clear) || (i_ce_valid == '1) ||
          ((i_ce_valid != '0) && ref_ce_valid_r && !ce_clear);
      if ((i_ce_valid != '0) && (!ref_ce_valid_r || ce_clear)) begin
        ref_ce_r <= i_ce_valid[0] ? i_ce[0] : i_ce[1];
      end
      ref_scrub_valid_r <= (ref_scrub_valid_r && !scrub_clear) || (scrub_logged != '0);
      ref_scrub_overflow_r <= (ref_scrub_overflow_r && !scrub_clear) || (scrub_logged == '1) ||
          ((scrub_logged != '0) && ref_scrub_valid_r && !scrub_clear);
      if ((scrub_logged != '0) && (!ref_scrub_valid_r || scrub_clear)) begin
        ref_scrub_r <= scrub_logged[0] ? i_scrub_report[0] : i_scrub_report[1];
      end
    end
  end

  // Reference interrupt causes
  logic [CAUSES-1:0] irq_set;
  logic [CAUSES-1:0] irq_clear;
  logic [CAUSES-1:0] ref_irq_status_r;
  logic [CAUSES-1:0] ref_irq_enable_r;
  logic ref_irq_r;

  assign irq_set = {
    i_count_ch2_dropped || i_count_ch2_framing,
    i_count_limited != '0,
    i_fence_refused,
    i_fence_auto_done,
    i_ce_valid != '0,
    i_swap_refused || swap_both_line_r[REFUSED_DELAY-2],
    i_swap_done,
    i_count_rejected,
    i_count_framing,
    i_count_overrun,
    i_count_rec_dropped,
    (i_ue_valid != '0) || ((scrub_ue_banks & ~ref_bank_ue_any) != '0),
    i_load_error,
    i_load_done
  };
  assign irq_clear = commit_to(OFFSET_IRQ_STATUS) ? write_bits[CAUSES-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_irq_status_r <= '0;
      ref_irq_enable_r <= '0;
      ref_irq_r <= 1'b0;
    end else begin
      ref_irq_status_r <= (ref_irq_status_r & ~irq_clear) | irq_set;
      if (commit_to(OFFSET_IRQ_ENABLE)) begin
        ref_irq_enable_r <= (ref_irq_enable_r & ~write_mask[CAUSES-1:0]) | write_bits[CAUSES-1:0];
      end
      ref_irq_r <= (ref_irq_status_r & ref_irq_enable_r) != '0;
    end
  end

  // Reference fence control and status, and the end of each load
  // REFUSED and AUTO_FENCED are set by their pulses and cleared by writing 1, a set
  // winning over a clear in the same cycle.
  logic ref_fence_auto_r;
  logic ref_refused_r;
  logic ref_auto_fenced_r;
  logic ref_auto_engine_r;
  logic refused_in_r;
  logic auto_done_in_r;
  logic [3:0] ref_load_code_r;
  logic ref_load_done_r;
  logic ref_load_error_r;
  logic [NUM_ENGINES-1:0] ref_rb_fail_r;
  logic ref_start_ignored_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_fence_auto_r <= 1'b0;
      ref_refused_r <= 1'b0;
      ref_auto_fenced_r <= 1'b0;
      ref_auto_engine_r <= 1'b0;
      refused_in_r <= 1'b0;
      auto_done_in_r <= 1'b0;
      ref_load_code_r <= '0;
      ref_load_done_r <= 1'b0;
      ref_load_error_r <= 1'b0;
      ref_rb_fail_r <= '0;
      ref_start_ignored_r <= 1'b0;
    end else begin
      if (commit_to(OFFSET_FENCE_CTRL) && write_strb_r[1]) begin
        ref_fence_auto_r <= write_data_r[FENCE_AUTO];
      end
      ref_refused_r <= i_fence_refused || (ref_refused_r && !(commit_to(
          OFFSET_FENCE_STATUS
      ) && write_bits[FENCE_REFUSED]));
      ref_auto_fenced_r <= i_fence_auto_done || (ref_auto_fenced_r && !(commit_to(
          OFFSET_FENCE_STATUS
      ) && write_bits[FENCE_AUTO_FENCED]));
      if (i_fence_auto_done) begin
        ref_auto_engine_r <= i_fence_auto_engine;
      end
      refused_in_r   <= i_fence_refused;
      auto_done_in_r <= i_fence_auto_done;
      if (i_load_done || i_load_error) begin
        ref_load_code_r <= 4'(i_load_error_code);
        ref_load_done_r <= i_load_done;
        ref_load_error_r <= i_load_error;
        ref_rb_fail_r <= i_readback_failed;
      end
      ref_start_ignored_r <= i_load_start_ignored || load_both_line_r[IGNORED_DELAY-2] ||
          (ref_start_ignored_r && !(commit_to(
          OFFSET_LOAD_STATUS
      ) && write_bits[16]));
    end
  end

  // Reference scrub control and injection registers
  word_t ref_scrub_ctrl_r;
  word_t ref_where_r;
  word_t ref_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_scrub_ctrl_r <= '0;
      ref_where_r <= '0;
      ref_bits_r <= '0;
    end else begin
      if (commit_to(OFFSET_SCRUB_CTRL)) begin
        ref_scrub_ctrl_r <= ((ref_scrub_ctrl_r & ~write_mask) | write_bits) & SCRUB_CTRL_MASK;
      end
      if (commit_to(OFFSET_INJECT_WHERE)) begin
        ref_where_r <= ((ref_where_r & ~write_mask) | write_bits) & WHERE_MASK;
      end
      if (commit_to(OFFSET_INJECT_BITS)) begin
        ref_bits_r <= ((ref_bits_r & ~write_mask) | write_bits) & BITS_MASK;
      end
    end
  end

  // Reference trigger limit, second channel and limit map registers, in their read layout
  logic [NUM_BUCKETS-1:0] ref_limit_enable_r;
  word_t [NUM_BUCKETS-1:0] ref_period_r;
  word_t [NUM_BUCKETS-1:0] ref_burst_r;
  logic [NUM_BUCKETS-1:0] ref_period_write_r;
  word_t ref_ch2_ctrl_r;
  word_t ref_tol_x_r;
  word_t ref_tol_y_r;
  word_t ref_age_r;
  word_t [NUM_BANKS-1:0][NUM_REGIONS-1:0] ref_limit_map_r;
  word_t limit_ctrl_merged;
  word_t ch2_ctrl_merged;
  word_t ch2_ctrl_next;

  assign limit_ctrl_merged = ((word_t'(ref_limit_enable_r) & ~write_mask) | write_bits) &
      LIMIT_CTRL_MASK;
  assign ch2_ctrl_merged = ((ref_ch2_ctrl_r & ~write_mask) | write_bits) & CH2_CTRL_MASK;

  // A BEAT of 7 is stored as 6
  always_comb begin
    ch2_ctrl_next = ch2_ctrl_merged;
    if (ch2_ctrl_merged[CH2_BEAT+:3] > CH2_BEAT_LAST) begin
      ch2_ctrl_next[CH2_BEAT+:3] = CH2_BEAT_LAST;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_limit_enable_r <= '0;
      ref_period_r <= '0;
      ref_burst_r <= '0;
      ref_period_write_r <= '0;
      ref_ch2_ctrl_r <= '0;
      ref_tol_x_r <= '0;
      ref_tol_y_r <= '0;
      ref_age_r <= CH2_AGE_RESET_VALUE;
      ref_limit_map_r <= {NUM_BANKS * NUM_REGIONS{LIMIT_MAP_RESET}};
    end else begin
      if (commit_to(OFFSET_LIMIT_CTRL)) begin
        ref_limit_enable_r <= limit_ctrl_merged[NUM_BUCKETS-1:0];
      end
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        ref_period_write_r[b] <= commit_to(
            OFFSET_LIMIT_PERIOD + address_t'(4 * b)
        ) && write_strb_r != '0;
        if (commit_to(OFFSET_LIMIT_PERIOD + address_t'(4 * b))) begin
          ref_period_r[b] <= (ref_period_r[b] & ~write_mask) | write_bits;
        end
        if (commit_to(OFFSET_LIMIT_BURST + address_t'(4 * b))) begin
          ref_burst_r[b] <= ((ref_burst_r[b] & ~write_mask) | write_bits) & LIMIT_BURST_MASK;
        end
      end
      if (commit_to(OFFSET_CH2_CTRL)) begin
        ref_ch2_ctrl_r <= ch2_ctrl_next;
      end
      if (commit_to(OFFSET_CH2_TOL_X)) begin
        ref_tol_x_r <= ((ref_tol_x_r & ~write_mask) | write_bits) & CH2_TOL_MASK;
      end
      if (commit_to(OFFSET_CH2_TOL_Y)) begin
        ref_tol_y_r <= ((ref_tol_y_r & ~write_mask) | write_bits) & CH2_TOL_MASK;
      end
      if (commit_to(OFFSET_CH2_AGE)) begin
        ref_age_r <= ((ref_age_r & ~write_mask) | write_bits) & CH2_AGE_MASK;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int r = 0; r < NUM_REGIONS; r++) begin
          if (commit_to(OFFSET_LIMIT_MAP + address_t'(b * 12'h400 + 4 * r))) begin
            ref_limit_map_r[b][r] <= (ref_limit_map_r[b][r] & ~write_mask) | write_bits;
          end
        end
      end
    end
  end

  // Reference injection request and its checks
  logic where_engine;
  bank_t where_bank;
  lane_index_t where_lane;
  memory_t where_memory;
  model_addr_t where_address;
  logic [4:0] first_bit;
  logic [4:0] second_bit;
  logic two_bits;
  int word_bits;
  int memory_depth;
  logic request_ok;
  logic [NODE_WORD_BITS-1:0] flip;
  inject_request_t ref_request;

  assign where_engine = ref_where_r[0];
  assign where_bank = ref_where_r[1];
  assign where_lane = ref_where_r[12:8];
  assign where_memory = ref_where_r[18:16];
  assign where_address = ref_where_r[30:20];
  assign first_bit = ref_bits_r[4:0];
  assign second_bit = ref_bits_r[12:8];
  assign two_bits = ref_bits_r[16];
  assign word_bits = (int'(where_memory) == LEAF_MEMORY) ? LEAF_WORD_BITS : NODE_WORD_BITS;
  assign memory_depth = (int'(where_memory) == LEAF_MEMORY) ? LEAF_DEPTH : (16 << where_memory);
  assign request_ok = (int'(where_lane) < LANES) && (int'(where_address) < memory_depth) &&
      (int'(first_bit) < word_bits) &&
      (!two_bits || (int'(second_bit) < word_bits && second_bit != first_bit));
  assign flip = (NODE_WORD_BITS'(1) << first_bit) |
      (two_bits ? (NODE_WORD_BITS'(1) << second_bit) : '0);
  assign ref_request = '{
          bank: where_bank,
          lane: where_lane,
          memory: where_memory,
          address: where_address,
          flip: flip
      };

  // Reference injection state
  logic go;
  logic cancel;
  logic [NUM_ENGINES*3-1:0] engine_pulses;
  logic [2:0] ref_state_r;
  logic [NUM_ENGINES-1:0] ref_start_r;
  inject_request_t ref_request_r;
  logic ref_cancel_r;

  assign go = commit_to(OFFSET_INJECT_CTRL) && write_bits[0] && !write_bits[1];
  assign cancel = commit_to(OFFSET_INJECT_CTRL) && write_bits[1];
  assign engine_pulses = {i_inject_done, i_inject_refused, i_inject_aborted};
  assign o_inject_pending = (ref_state_r == STATE_PENDING);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_state_r  <= STATE_IDLE;
      ref_start_r  <= '0;
      ref_cancel_r <= 1'b0;
    end else begin
      ref_start_r <= '0;
      if (i_inject_done != '0) begin
        ref_state_r <= STATE_DONE;
      end else if (i_inject_refused != '0) begin
        ref_state_r <= STATE_REFUSED;
      end else if (i_inject_aborted != '0) begin
        ref_state_r <= STATE_ABORTED;
      end else if (go && ref_state_r != STATE_PENDING) begin
        ref_state_r <= request_ok ? STATE_PENDING : STATE_REFUSED;
        if (request_ok) begin
          ref_start_r <= NUM_ENGINES'(1) << where_engine;
        end
      end
      ref_cancel_r <= cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      ref_request_r <= ref_request;
    end
  end

  // Expected read value of the registers modelled here, taken as the block takes it
  logic read_known;
  word_t read_expected;
  logic read_known_r;
  logic read_mapped_r;
  word_t read_expected_r;
  logic [6:0] read_owner_r;
  logic read_group_r;

  always_comb begin
    read_known = 1'b1;
    read_expected = '0;
    case (read_address)
      OFFSET_ID: read_expected = ID_VALUE;
      OFFSET_VERSION: read_expected = VERSION_VALUE;
      OFFSET_LOAD_STATUS:
      read_expected = {
        10'd0,
        ref_rb_fail_r,
        3'd0,
        ref_start_ignored_r,
        3'd0,
        i_load_bank,
        2'd0,
        ref_load_error_r,
        ref_load_done_r,
        4'd0,
        ref_load_code_r
      };
      OFFSET_FENCE_CTRL: read_expected = {23'd0, ref_fence_auto_r, 6'd0, i_fenced};
      OFFSET_FENCE_STATUS:
      read_expected = {
        19'd0,
        ref_auto_engine_r,
        2'd0,
        ref_auto_fenced_r,
        ref_refused_r,
        3'd0,
        i_fenced != '0,
        i_engine_busy,
        i_fenced
      };
      OFFSET_COPY_STATUS: read_expected = {20'd0, ref_bank_ue_r, 4'd0, i_copy_valid};
      OFFSET_IRQ_STATUS: read_expected = word_t'(ref_irq_status_r);
      OFFSET_IRQ_ENABLE: read_expected = word_t'(ref_irq_enable_r);
      OFFSET_UE_STATUS:
      read_expected = {
        18'd0, ref_ue_valid_r ? ref_ue_r.syndrome : 6'd0, 6'd0, ref_ue_overflow_r, ref_ue_valid_r
      };
      OFFSET_UE_WHERE:
      read_expected = where_word(ref_ue_r.engine, ref_ue_r.bank, ref_ue_r.lane, ref_ue_r.memory,
                                 ref_ue_r.address);
      OFFSET_UE_SEQ: read_expected = ref_ue_r.seq;
      OFFSET_CE_STATUS:
      read_expected = {
        18'd0, ref_ce_valid_r ? ref_ce_r.syndrome : 6'd0, 6'd0, ref_ce_overflow_r, ref_ce_valid_r
      };
      OFFSET_CE_WHERE:
      read_expected = where_word(ref_ce_r.engine, ref_ce_r.bank, ref_ce_r.lane, ref_ce_r.memory,
                                 ref_ce_r.address);
      OFFSET_CE_SEQ: read_expected = ref_ce_r.seq;
      OFFSET_SCRUB_CTRL: read_expected = ref_scrub_ctrl_r;
      OFFSET_SCRUB_STATUS: read_expected = word_t'(ref_bank_ue_service);
      OFFSET_SCRUB_POSITION:
      read_expected = {5'd0, i_scrub_position[0][1], 5'd0, i_scrub_position[0][0]};
      OFFSET_SCRUB_POSITION + 12'h4:
      read_expected = {5'd0, i_scrub_position[1][1], 5'd0, i_scrub_position[1][0]};
      OFFSET_SCRUB_SWEEPS: read_expected = {i_scrub_sweeps[0][1], i_scrub_sweeps[0][0]};
      OFFSET_SCRUB_SWEEPS + 12'h4: read_expected = {i_scrub_sweeps[1][1], i_scrub_sweeps[1][0]};
      OFFSET_INJECT_WHERE: read_expected = ref_where_r;
      OFFSET_INJECT_BITS: read_expected = ref_bits_r;
      OFFSET_INJECT_STATUS: read_expected = word_t'(ref_state_r);
      OFFSET_SCRUB_LOG_STATUS:
      read_expected = {
        18'd0,
        ref_scrub_valid_r ? ref_scrub_r.syndrome : 6'd0,
        5'd0,
        ref_scrub_valid_r && ref_scrub_r.uncorrectable,
        ref_scrub_overflow_r,
        ref_scrub_valid_r
      };
      OFFSET_SCRUB_LOG_WHERE:
      read_expected = where_word(
        ref_scrub_r.engine,
        ref_scrub_r.bank,
        ref_scrub_r.lane,
        ref_scrub_r.memory,
        ref_scrub_r.address
      );
      OFFSET_LIMIT_MAP, OFFSET_LIMIT_MAP + 12'h4, OFFSET_LIMIT_MAP + 12'h8,
          OFFSET_LIMIT_MAP + 12'hC:
      read_expected = ref_limit_map_r[0][read_address[3:2]];
      OFFSET_LIMIT_MAP + 12'h400, OFFSET_LIMIT_MAP + 12'h404, OFFSET_LIMIT_MAP + 12'h408,
          OFFSET_LIMIT_MAP + 12'h40C:
      read_expected = ref_limit_map_r[1][read_address[3:2]];
      OFFSET_LIMIT_CTRL: read_expected = word_t'(ref_limit_enable_r);
      OFFSET_CH2_CTRL: read_expected = word_t'(ref_ch2_ctrl_r);
      OFFSET_CH2_TOL_X: read_expected = ref_tol_x_r;
      OFFSET_CH2_TOL_Y: read_expected = ref_tol_y_r;
      OFFSET_CH2_AGE: read_expected = ref_age_r;
      OFFSET_CH2_STATUS: read_expected = word_t'(i_ch2_entries);
      default: begin
        read_known = owned_by_counters(read_address) || owned_by_limit(read_address);
        if (owned_by_counters(read_address)) begin
          read_expected = count_values[read_address[6:2]];
        end else if (read_address >= OFFSET_LIMIT_LEVEL) begin
          read_expected = word_t'(i_limit_level[read_address[4:2]]);
        end else if (read_address >= OFFSET_LIMIT_BURST) begin
          read_expected = ref_burst_r[read_address[4:2]];
        end else begin
          read_expected = ref_period_r[read_address[4:2]];
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (read_line_r[0]) begin
      read_known_r <= read_known;
      read_mapped_r <= is_mapped(read_address);
      read_group_r <= is_mapped(read_address) && !is_hist(read_address);
      read_expected_r <= read_expected;
      read_owner_r <= {
        owned_by_ch2(read_address),
        owned_by_limit(read_address),
        is_decision(read_address),
        owned_by_scrub(read_address),
        owned_by_logs(read_address),
        owned_by_counters(read_address),
        owned_by_control(read_address)
      };
    end
  end

  // Reachable states of the injection engines
  logic engine_pulse_legal;

  assign engine_pulse_legal = engine_pulses == '0 ||
      (ref_state_r == STATE_PENDING && (engine_pulses & (engine_pulses - 1'b1)) == '0);

  // Read phases: the fixed pipeline, or for the histogram window the wait for the answer
  logic read_phases;

  assign read_phases = read_hist_r ?
      (u_csr.u_bus.read_busy_r == (read_line_r[0] || read_line_r[1] || hist_open ||
                                   u_csr.u_bus.hist_load_r[0] || u_csr.u_bus.rvalid_r) &&
       u_csr.u_bus.hist_wait_r == hist_open &&
       u_csr.u_bus.hist_load_r[0] == hist_answer_r &&
       (!u_csr.u_bus.rvalid_r || !(read_line_r[0] || read_line_r[1] || hist_open ||
                                   u_csr.u_bus.hist_load_r[0]))) :
      (2'(read_line_r[0]) + 2'(read_line_r[1]) + 2'(u_csr.u_bus.rvalid_r) ==
       2'(u_csr.u_bus.read_busy_r) && !hist_open && !u_csr.u_bus.hist_load_r[0]);

  // Core: the bus buffers against the captured requests, which every proof needs for its
  // induction
  commit_p :
  assert property (@(posedge i_clk) !i_rst_n || b_rise == commit_r)
  else $error("oph_formal_csr: BVALID rise %0d without a commit a cycle before", b_rise);

  write_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (writes_open_r == 2'(u_csr.u_bus.aw_full_r) + 2'(u_csr.u_bus.bvalid_r) &&
                    data_open_r == 2'(u_csr.u_bus.w_full_r) + 2'(u_csr.u_bus.bvalid_r) &&
                    (!u_csr.u_bus.aw_full_r ||
                     (u_csr.u_bus.aw_decision_r == write_decision &&
                      u_csr.u_bus.aw_bank_r == write_bank &&
                      u_csr.u_bus.aw_hist_r == write_hist))))
  else $error("oph_formal_csr: open writes differ from the write buffers");

  write_held_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (((!u_csr.u_bus.aw_full_r && !b_rise) ||
                     u_csr.u_bus.aw_word_r == write_word_r) &&
                    ((!u_csr.u_bus.w_full_r && !b_rise) ||
                     (u_csr.u_bus.w_data == write_data_r &&
                      u_csr.u_bus.w_strb == write_strb_r))))
  else $error("oph_formal_csr: buffered write differs from the captured one");

  read_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (reads_open_r == 2'(u_csr.u_bus.read_busy_r) &&
                    u_csr.u_bus.read_step1_r == read_line_r[0] &&
                    u_csr.u_bus.read_step2_r == read_line_r[1] &&
                    (!u_csr.u_bus.read_busy_r ||
                     (u_csr.u_bus.read_word_r == read_word_r &&
                      u_csr.u_bus.read_hist_r == read_hist_r &&
                      read_hist_r == is_hist(
      read_address
  ) && (read_line_r[0] || read_mapped_r == is_mapped(
      read_address
  ))))))
  else $error("oph_formal_csr: open read differs from the read pipeline");

  read_phase_p :
  assert property (@(posedge i_clk) !i_rst_n || read_phases)
  else $error("oph_formal_csr: read pipeline out of its phases");

  // Bank error flags per engine, which the logs and COPY_STATUS read
  bank_ue_p :
  assert property (@(posedge i_clk) !i_rst_n || engine_bank_ue == ref_bank_ue_r)
  else $error("oph_formal_csr: BANK_UE %b, expected %b", engine_bank_ue, ref_bank_ue_r);

  // Bus: handshakes, responses and their timing, and the histogram window
  if (PROVE_BUS) begin : gen_bus
    // Every response carries the status of the map
    write_resp_p :
    assert property (@(posedge i_clk) !i_rst_n || !b_rise || bresp == (is_mapped(
        write_address
    ) ? 2'b00 : 2'b10))
    else $error("oph_formal_csr: BRESP %b for address 0x%03h", bresp, write_address);

    read_resp_p :
    assert property (@(posedge i_clk) !i_rst_n || !o_csr_rvalid ||
                     (rresp == (read_mapped_r ? 2'b00 : 2'b10) && (read_mapped_r || rdata == '0)))
    else
      $error(
          "oph_formal_csr: RRESP %b or RDATA 0x%08h for address 0x%03h", rresp, rdata, read_address
      );

    // Each read returns the groups' merge of its third cycle, or the histogram unit's answer
    read_data_p :
    assert property (@(posedge i_clk) !i_rst_n || !o_csr_rvalid || rdata == read_data_ref_r)
    else
      $error(
          "oph_formal_csr: read 0x%08h from 0x%03h, expected 0x%08h",
          rdata,
          read_address,
          read_data_ref_r
      );

    // Every response answers a request, and no request waits on a second one
    b_request_p :
    assert property (@(posedge i_clk) !i_rst_n || !o_csr_bvalid ||
                     (writes_open_r != '0 && data_open_r != '0))
    else $error("oph_formal_csr: write response without a request");

    write_open_p :
    assert property (@(posedge i_clk) !i_rst_n || (writes_open_r <= 2'd2 && data_open_r <= 2'd2))
    else $error("oph_formal_csr: %0d addresses and %0d data open", writes_open_r, data_open_r);

    r_request_p :
    assert property (@(posedge i_clk) !i_rst_n || !o_csr_rvalid || reads_open_r == 2'd1)
    else $error("oph_formal_csr: read response with %0d reads open", reads_open_r);

    read_open_p :
    assert property (@(posedge i_clk) !i_rst_n || reads_open_r <= 2'd1)
    else $error("oph_formal_csr: %0d reads open", reads_open_r);

    // Responses hold until taken
    b_held_p :
    assert property (@(posedge i_clk) !i_rst_n || !b_stalled_r ||
                     (o_csr_bvalid && bresp == bresp_r))
    else $error("oph_formal_csr: BVALID or BRESP moved before BREADY");

    r_held_p :
    assert property (@(posedge i_clk) !i_rst_n || !r_stalled_r ||
                     (o_csr_rvalid && rdata == rdata_r && rresp == rresp_r))
    else $error("oph_formal_csr: RVALID, RDATA or RRESP moved before RREADY");

    // A read outside the histogram window answers READ_STEPS cycles after its address and no
    // earlier, as before the window
    read_latency_p :
    assert property (@(posedge i_clk) !i_rst_n || read_hist_r ||
                     (o_csr_rvalid == (u_csr.u_bus.read_busy_r && !read_line_r[0] &&
                                       !read_line_r[1])))
    else $error("oph_formal_csr: read outside the window not answered in cycle %0d", READ_STEPS);

    // A complete write that is not held answers in the next cycle
    write_latency_p :
    assert property (@(posedge i_clk) !i_rst_n || !write_ready_r || o_csr_bvalid)
    else $error("oph_formal_csr: complete write not answered");

    // Writes commit only without a hold
    write_unheld_p :
    assert property (@(posedge i_clk) !i_rst_n || !commit || !write_held)
    else $error("oph_formal_csr: held write committed");

    // Histogram writes: pending while complete in the buffers, sent in the commit cycle
    // without the unit's hold, and never for the read-only registers
    hist_pending_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (hist_write_pending == (write_waiting && write_hist) &&
                      hist_write == (commit && write_hist) &&
                      (!hist_write_pending ||
                       (hist_write_address == write_word_r[2+:HIST_REG_ADDR_W] &&
                        hist_write_data == write_data_r && hist_write_strobe == write_strb_r))))
    else $error("oph_formal_csr: histogram write request differs from the buffered write");

    hist_hold_p :
    assert property (@(posedge i_clk) !i_rst_n || !hist_write || !i_hist_write_hold)
    else $error("oph_formal_csr: histogram write sent under the unit's hold");

    hist_held_response_p :
    assert property (@(posedge i_clk) !i_rst_n || !b_rise || !write_hist || !hist_hold_r)
    else $error("oph_formal_csr: histogram write answered after a held cycle");

    // Histogram reads: one request in the cycle after the address, one response two
    // cycles after the unit's answer, and none before it
    hist_request_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (hist_read == (read_line_r[0] && read_hist_r) &&
                      (!hist_read || hist_read_address == read_word_r[2+:HIST_REG_ADDR_W])))
    else $error("oph_formal_csr: histogram read request differs from the read");

    hist_response_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_hist_r ||
                     o_csr_rvalid == (u_csr.u_bus.read_busy_r && hist_answered_r &&
                                      !hist_answer_r))
    else $error("oph_formal_csr: histogram read answered before the unit or not after it");

    // No transfer is accepted or offered in the cycle after a reset cycle
    reset_quiet_bus_p :
    assert property (@(posedge i_clk) !i_rst_n || !reset_r ||
                     !(o_csr_awready || o_csr_wready || o_csr_arready || o_csr_bvalid ||
                       o_csr_rvalid || hist_write || hist_read || hist_write_pending))
    else $error("oph_formal_csr: port active after a reset cycle");

    // Strengthen the induction
    hist_copies_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (((!u_csr.u_bus.aw_full_r && !b_rise) ||
                       u_csr.u_bus.hist_write_word_r == write_word_r[2+:HIST_REG_ADDR_W]) &&
                      ((!u_csr.u_bus.w_full_r && !b_rise) ||
                       (u_csr.u_bus.hist_write_data == write_data_r &&
                        u_csr.u_bus.hist_write_strobe == write_strb_r)) &&
                      (!u_csr.u_bus.read_busy_r ||
                       ((read_line_r[0] ||
                         (u_csr.u_bus.read_hit_r == read_mapped_r &&
                          u_csr.u_bus.rdata_hit_r == {8{read_mapped_r && !read_hist_r}})) &&
                        u_csr.u_bus.hist_read_word_r == read_word_r[2+:HIST_REG_ADDR_W])) &&
                      (!u_csr.u_bus.rvalid_r ||
                       rresp == (u_csr.u_bus.read_hit_r ? 2'b00 : 2'b10))))
    else $error("oph_formal_csr: histogram copies differ from the captured requests");

    read_data_held_p :
    assert property (@(posedge i_clk) !i_rst_n || !u_csr.u_bus.rvalid_r ||
                     u_csr.u_bus.rdata == read_data_ref_r)
    else $error("oph_formal_csr: held read data differs from the captured read");

    // Reachability
    read_c :
    cover property (@(posedge i_clk) i_rst_n && r_fire && !reset_r);

    write_c :
    cover property (@(posedge i_clk) i_rst_n && b_fire && writes_open_r == 2'd2);

    hist_write_held_c :
    cover property (@(posedge i_clk) i_rst_n && hist_hold_r && hist_write);

    hist_read_wait_c :
    cover property (@(posedge i_clk) i_rst_n && r_fire && read_hist_r && read_data_ref_r[31] &&
                    rdata[31]);

    hist_read_at_once_c :
    cover property (@(posedge i_clk) i_rst_n && hist_read && hist_read_valid);

    read_write_c :
    cover property (@(posedge i_clk) i_rst_n && hist_open && b_rise && write_hist);
  end

  // Control, load, swap and fence registers
  if (PROVE_CONTROL) begin : gen_control
    // Requests go with a write response, one at a time and never in consecutive cycles
    command_p :
    assert property (@(posedge i_clk) !i_rst_n || commands == '0 ||
                     (b_rise && commands_r == '0 && (commands & (commands - 7'd1)) == '0))
    else $error("oph_formal_csr: request %b outside its write response", commands);

    reset_quiet_p :
    assert property (@(posedge i_clk) !i_rst_n || !reset_r || (commands == '0 && !fence_auto))
    else $error("oph_formal_csr: request after a reset cycle");

    // LOAD_CTRL and SWAP_CTRL with both bits start nothing and are refused
    load_both_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     ((!(b_rise && load_both) || !load_start) &&
                      (!load_both_line_r[IGNORED_DELAY-1] || u_csr.u_control.start_ignored_r)))
    else $error("oph_formal_csr: LOAD_CTRL with both bits not ignored");

    swap_both_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     ((!(b_rise && swap_both) || (!swap_arm && !swap_cancel)) &&
                      (!swap_both_line_r[REFUSED_DELAY-1] ||
                       (u_csr.u_control.swap_refused_r &&
                        u_csr.u_logs.irq_status_r[CAUSE_SWAP_ERR]))))
    else $error("oph_formal_csr: SWAP_CTRL with both bits not refused");

    // Each request matches the write it answers
    request_match_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     ((!load_start ||
                       (write_address == OFFSET_LOAD_CTRL && load_shadow ==
                        write_bits[LOAD_CTRL_SHADOW] && load_shadow != write_bits[LOAD_CTRL_START]))
                      && (!swap_seq_write || write_address == OFFSET_SWAP_SEQ) &&
                      (!swap_arm || (write_address == OFFSET_SWAP_CTRL &&
                                     write_bits[SWAP_CTRL_ARM] && !write_bits[SWAP_CTRL_CANCEL])) &&
                      (!swap_cancel || (write_address == OFFSET_SWAP_CTRL &&
                                        !write_bits[SWAP_CTRL_ARM] &&
                                        write_bits[SWAP_CTRL_CANCEL]))))
    else $error("oph_formal_csr: request %b differs from the write it answers", commands);

    // A fence request goes with every FENCE_CTRL write whose byte 0 is enabled, and only
    // with one, and carries its FENCE field. AUTO follows byte 1.
    fence_request_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (fence_write == (b_rise && write_address == OFFSET_FENCE_CTRL &&
                                      write_strb_r[0]) &&
                      (!fence_write || fence_value == write_data_r[NUM_ENGINES-1:0]) &&
                      fence_auto == ref_fence_auto_r))
    else
      $error(
          "oph_formal_csr: fence request %0d or AUTO %0d differs from the writes",
          fence_write,
          fence_auto
      );

    // REFUSED and AUTO_FENCED are sticky, cleared by writing 1, and a set wins
    fence_status_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_csr.u_control.fence_refused_r == ref_refused_r &&
                      u_csr.u_control.auto_fenced_r == ref_auto_fenced_r &&
                      u_csr.u_control.auto_engine_r == ref_auto_engine_r))
    else $error("oph_formal_csr: FENCE_STATUS differs from its pulses and clears");

    load_status_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_csr.u_control.load_code_r == ref_load_code_r &&
                      u_csr.u_control.load_done_r == ref_load_done_r &&
                      u_csr.u_control.load_error_r == ref_load_error_r &&
                      u_csr.u_control.rb_fail_r == ref_rb_fail_r &&
                      u_csr.u_control.start_ignored_r == ref_start_ignored_r))
    else $error("oph_formal_csr: LOAD_STATUS differs from the load ends and its clears");

    fence_set_wins_p :
    assert property (@(posedge i_clk) !i_rst_n || reset_r ||
                     ((!refused_in_r || u_csr.u_control.fence_refused_r) &&
                      (!auto_done_in_r || u_csr.u_control.auto_fenced_r)))
    else $error("oph_formal_csr: a fence outcome lost to the clear of its cycle");

    // Reads of the control group
    control_read_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_line_r[1] || !read_group_r ||
                     (read_owner_r[0] ? (!read_known_r || u_csr.read_control == read_expected_r) :
                      u_csr.read_control == '0))
    else
      $error(
          "oph_formal_csr: control group read 0x%08h from 0x%03h, expected 0x%08h",
          u_csr.read_control,
          read_address,
          read_expected_r
      );

    command_c :
    cover property (@(posedge i_clk) i_rst_n && fence_write && fence_value == 2'b10);

    fence_auto_only_c :
    cover property (@(posedge i_clk) i_rst_n && b_rise && write_address == OFFSET_FENCE_CTRL &&
                    !write_strb_r[0] && write_strb_r[1] && write_data_r[FENCE_AUTO]);

    refused_clear_c :
    cover property (@(posedge i_clk) i_rst_n && i_fence_refused && ref_refused_r && commit_to(
        OFFSET_FENCE_STATUS
    ) && write_bits[FENCE_REFUSED]);
  end

  // Decision registers and their write hold
  if (PROVE_DECISION) begin : gen_decision
    // A held write never completes while its bank is inactive and busy, or may
    // become so as the write takes effect
    write_hold_p :
    assert property (@(posedge i_clk) !i_rst_n || !b_rise || !write_decision ||
                     bank_open_r[write_bank])
    else $error("oph_formal_csr: write to bank %0d answered with its events in flight", write_bank);

    bank_kept_p :
    assert property (@(posedge i_clk) !i_rst_n || reset_r || bank_kept == '1)
    else $error("oph_formal_csr: decision registers of a busy inactive bank changed");

    decision_read_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_line_r[1] || !read_group_r ||
                     (read_owner_r[4] ? (!read_known_r || u_csr.read_decision == read_expected_r) :
                      u_csr.read_decision == '0))
    else
      $error(
          "oph_formal_csr: decision group read 0x%08h from 0x%03h",
          u_csr.read_decision,
          read_address
      );

    // The limit maps follow their writes, byte by byte, from their reset value
    limit_map_p :
    assert property (@(posedge i_clk) !i_rst_n || limit_map == ref_limit_map_r)
    else $error("oph_formal_csr: limit maps differ from their writes");

    held_c :
    cover property (@(posedge i_clk) i_rst_n && held_r && write_waiting && !write_held);

    limit_map_held_c :
    cover property (@(posedge i_clk) i_rst_n && commit && held_r &&
                    (write_address & ~(address_t'(1) << BANK_BIT)) == OFFSET_LIMIT_MAP + 12'h4);
  end

  // Trigger limit and second channel registers
  if (PROVE_LIMIT) begin : gen_limit
    logic [NUM_BUCKETS-1:0][LIMIT_PERIOD_W-1:0] period_kept_r;

    always_ff @(posedge i_clk) begin
      period_kept_r <= limit_period;
    end

    // Settings show the written bytes from the cycle in which BVALID rises
    limit_registers_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (limit_enable == ref_limit_enable_r && limit_period == ref_period_r &&
                      limit_period_write == ref_period_write_r))
    else $error("oph_formal_csr: trigger limit settings differ from their writes");

    burst_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (limit_burst[0] == ref_burst_r[0][15:0] &&
                      limit_burst[1] == ref_burst_r[1][15:0] &&
                      limit_burst[2] == ref_burst_r[2][15:0] &&
                      limit_burst[3] == ref_burst_r[3][15:0] &&
                      limit_burst[4] == ref_burst_r[4][15:0] &&
                      limit_burst[5] == ref_burst_r[5][15:0] &&
                      limit_burst[6] == ref_burst_r[6][15:0] &&
                      limit_burst[7] == ref_burst_r[7][15:0]))
    else $error("oph_formal_csr: LIMIT_BURST differs from its writes");

    ch2_registers_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (ch2_enable == {CH2_SETTING_COPIES{ref_ch2_ctrl_r[0]}} &&
                      ch2_beat == ref_ch2_ctrl_r[CH2_BEAT+:3] &&
                      ch2_tol_x == ref_tol_x_r[23:0] && ch2_tol_y == ref_tol_y_r[23:0] &&
                      ch2_age == {CH2_SETTING_COPIES{ref_age_r[15:0]}}))
    else $error("oph_formal_csr: second channel settings differ from their writes");

    // Strengthen the induction: reference registers hold their writable bits only
    limit_range_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     ((ref_ch2_ctrl_r & ~CH2_CTRL_MASK) == '0 &&
                      ref_ch2_ctrl_r[CH2_BEAT+:3] <= CH2_BEAT_LAST &&
                      (ref_tol_x_r & ~CH2_TOL_MASK) == '0 && (ref_tol_y_r & ~CH2_TOL_MASK) == '0 &&
                      (ref_age_r & ~CH2_AGE_MASK) == '0 &&
                      (ref_burst_r[0] & ~LIMIT_BURST_MASK) == '0 &&
                      (ref_burst_r[1] & ~LIMIT_BURST_MASK) == '0 &&
                      (ref_burst_r[2] & ~LIMIT_BURST_MASK) == '0 &&
                      (ref_burst_r[3] & ~LIMIT_BURST_MASK) == '0 &&
                      (ref_burst_r[4] & ~LIMIT_BURST_MASK) == '0 &&
                      (ref_burst_r[5] & ~LIMIT_BURST_MASK) == '0 &&
                      (ref_burst_r[6] & ~LIMIT_BURST_MASK) == '0 &&
                      (ref_burst_r[7] & ~LIMIT_BURST_MASK) == '0))
    else $error("oph_formal_csr: reference register out of range");

    limit_read_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_line_r[1] || !read_group_r ||
                     (read_owner_r[5] ? (!read_known_r || u_csr.read_limit == read_expected_r) :
                      u_csr.read_limit == '0))
    else
      $error(
          "oph_formal_csr: limit group read 0x%08h from 0x%03h, expected 0x%08h",
          u_csr.read_limit,
          read_address,
          read_expected_r
      );

    ch2_read_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_line_r[1] || !read_group_r ||
                     (read_owner_r[6] ? (!read_known_r || u_csr.read_ch2 == read_expected_r) :
                      u_csr.read_ch2 == '0))
    else
      $error(
          "oph_formal_csr: second channel group read 0x%08h from 0x%03h, expected 0x%08h",
          u_csr.read_ch2,
          read_address,
          read_expected_r
      );

    period_rewrite_c :
    cover property (@(posedge i_clk) i_rst_n && limit_period_write[5] &&
                    limit_period[5] == period_kept_r[5] && limit_period[5] != '0);

    period_byte_c :
    cover property (@(posedge i_clk) i_rst_n && limit_period_write[2] && write_strb_r == 4'b0100);

    beat_clamp_c :
    cover property (@(posedge i_clk) i_rst_n && commit_to(
        OFFSET_CH2_CTRL
    ) && write_strb_r[1] && write_data_r[CH2_BEAT+:3] == 3'd7);

    level_read_c :
    cover property (@(posedge i_clk) i_rst_n && read_line_r[1] && read_owner_r[5] &&
                    read_expected_r[15] && read_address == OFFSET_LIMIT_LEVEL + 12'h1C);
  end

  // Counter table
  if (PROVE_COUNTERS) begin : gen_counters
    counters_read_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_line_r[1] || !read_group_r ||
                     (read_owner_r[1] ? u_csr.read_counters == read_expected_r :
                      u_csr.read_counters == '0))
    else
      $error(
          "oph_formal_csr: counter read 0x%08h from 0x%03h, expected 0x%08h",
          u_csr.read_counters,
          read_address,
          read_expected_r
      );

    scrub_count_c :
    cover property (@(posedge i_clk) i_rst_n && increments[8] == STEP_W'(4));
  end

  // Logs, bank error flags and interrupt
  if (PROVE_LOGS) begin : gen_logs
    // The logs keep the first report and count the others as overflow
    logs_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_csr.u_logs.ue_valid_r == ref_ue_valid_r &&
                      u_csr.u_logs.ue_overflow_r == ref_ue_overflow_r &&
                      u_csr.u_logs.ue_report_r == ref_ue_r &&
                      u_csr.u_logs.ce_valid_r == ref_ce_valid_r &&
                      u_csr.u_logs.ce_overflow_r == ref_ce_overflow_r &&
                      u_csr.u_logs.ce_report_r == ref_ce_r &&
                      u_csr.u_logs.scrub_valid_r == ref_scrub_valid_r &&
                      u_csr.u_logs.scrub_overflow_r == ref_scrub_overflow_r &&
                      u_csr.u_logs.scrub_report_r == ref_scrub_r))
    else $error("oph_formal_csr: a log differs from its first report");

    // Interrupt causes
    irq_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_csr.u_logs.irq_status_r == ref_irq_status_r &&
                      u_csr.u_logs.irq_enable_r == ref_irq_enable_r && irq == ref_irq_r))
    else
      $error(
          "oph_formal_csr: interrupt status %b, expected %b",
          u_csr.u_logs.irq_status_r,
          ref_irq_status_r
      );

    logs_read_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_line_r[1] || !read_group_r ||
                     (read_owner_r[2] ? (!read_known_r || u_csr.read_logs == read_expected_r) :
                      u_csr.read_logs == '0))
    else
      $error(
          "oph_formal_csr: log group read 0x%08h from 0x%03h, expected 0x%08h",
          u_csr.read_logs,
          read_address,
          read_expected_r
      );

    read_log_c :
    cover property (@(posedge i_clk) i_rst_n && read_line_r[1] && read_known_r &&
                    read_expected_r[0] && read_address == OFFSET_UE_STATUS);

    log_clear_capture_c :
    cover property (@(posedge i_clk) i_rst_n && ue_clear && ref_ue_valid_r && i_ue_valid != '0);

    log_both_c :
    cover property (@(posedge i_clk) i_rst_n && scrub_logged == '1 && !ref_scrub_valid_r);

    scrub_filtered_c :
    cover property (@(posedge i_clk) i_rst_n && i_scrub_report_valid[0] &&
                    scrub_logged == '0 && !ref_scrub_valid_r);

    bank_ue_claim_c :
    cover property (@(posedge i_clk) i_rst_n && ref_bank_ue_r[1][1] && i_load_claim[1] &&
                    walk_ue_banks[1][1]);

    bank_ue_fenced_c :
    cover property (@(posedge i_clk) i_rst_n && read_line_r[1] &&
                    read_address == OFFSET_SCRUB_STATUS && ref_bank_ue_any[0] &&
                    !read_expected_r[0]);
  end

  // Scrub control and injection
  if (PROVE_SCRUB) begin : gen_scrub
    scrub_ctrl_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (scrub_enable == ref_scrub_ctrl_r[0] &&
                      scrub_interval == ref_scrub_ctrl_r[31:16]))
    else $error("oph_formal_csr: scrub enable or interval differs from SCRUB_CTRL");

    inject_registers_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (u_csr.u_scrub.where_engine_r == where_engine &&
                      u_csr.u_scrub.where_bank_r == where_bank &&
                      u_csr.u_scrub.where_lane_r == where_lane &&
                      u_csr.u_scrub.where_memory_r == where_memory &&
                      u_csr.u_scrub.where_address_r == where_address &&
                      u_csr.u_scrub.first_r == first_bit && u_csr.u_scrub.second_r == second_bit &&
                      u_csr.u_scrub.two_r == two_bits))
    else $error("oph_formal_csr: ECC_INJECT_WHERE or ECC_INJECT_BITS differs");

    inject_state_p :
    assert property (@(posedge i_clk) !i_rst_n || u_csr.u_scrub.state_r == ref_state_r)
    else
      $error(
          "oph_formal_csr: injection state %0d, expected %0d", u_csr.u_scrub.state_r, ref_state_r
      );

    inject_request_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     (inject_start == ref_start_r && inject_cancel == ref_cancel_r &&
                      (ref_start_r == '0 || inject_request == ref_request_r)))
    else
      $error(
          "oph_formal_csr: injection start %b cancel %0d, expected %b %0d",
          inject_start,
          inject_cancel,
          ref_start_r,
          ref_cancel_r
      );

    // Strengthen the induction: reference registers hold their writable bits only
    reference_range_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     ((ref_scrub_ctrl_r & ~SCRUB_CTRL_MASK) == '0 &&
                      (ref_where_r & ~WHERE_MASK) == '0 && (ref_bits_r & ~BITS_MASK) == '0 &&
                      ref_state_r <= STATE_ABORTED))
    else $error("oph_formal_csr: reference register out of range");

    scrub_read_p :
    assert property (@(posedge i_clk) !i_rst_n || !read_line_r[1] || !read_group_r ||
                     (read_owner_r[3] ? (!read_known_r || u_csr.read_scrub == read_expected_r) :
                      u_csr.read_scrub == '0))
    else
      $error(
          "oph_formal_csr: scrub group read 0x%08h from 0x%03h, expected 0x%08h",
          u_csr.read_scrub,
          read_address,
          read_expected_r
      );

    inject_start_c :
    cover property (@(posedge i_clk) i_rst_n && inject_start[1] && inject_request.flip[28] &&
                    inject_request.flip[0]);

    inject_refused_c :
    cover property (@(posedge i_clk) i_rst_n && go && !request_ok && where_lane == 5'd1);

    inject_ignored_c :
    cover property (@(posedge i_clk) i_rst_n && go && ref_state_r == STATE_PENDING);

    inject_done_c :
    cover property (@(posedge i_clk) i_rst_n && i_inject_done[0] && cancel);
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // A load ends either done or in error
  load_end_m :
  assume property (@(posedge i_clk) !(i_load_done && i_load_error));

  // An engine ends a pending injection one way
  inject_pulse_m :
  assume property (@(posedge i_clk) !i_rst_n || engine_pulse_legal);

  // Counters step by their increment, stop or wrap at the limit, and a clear keeps an
  // increment of its cycle
  if (PROVE_COUNTERS) begin : gen_count_formal
    for (genvar i = 0; i < COUNTERS; i++) begin : gen_counter
      logic [CSR_DATA_W:0] sum;

      assign sum = {1'b0, count_values_r[i]} + (CSR_DATA_W + 1)'(increments_r[i]);

      count_step_p :
      assert property (@(posedge i_clk) !i_rst_n || reset_r || count_clear[i] ||
                       count_values[i] == ((sum[CSR_DATA_W] && !COUNTER_WRAPS[i]) ?
                                           '1 : sum[CSR_DATA_W-1:0]));

      count_clear_p :
      assert property (@(posedge i_clk) !i_rst_n || reset_r || !count_clear[i] ||
                       count_values[i] == CSR_DATA_W'(increments_r[i]));

      count_clear_increment_c :
      cover property (@(posedge i_clk) i_rst_n && !reset_r && count_clear[i] &&
                      increments_r[i] != '0);
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A load ends either done or in error
  load_end_m :
  assume property (!(i_load_done && i_load_error));

  // The bench ends an injection only while one is pending, one way
  inject_pulse_m :
  assert property (engine_pulse_legal)
  else $error("oph_formal_csr: injection result %b with state %0d", engine_pulses, ref_state_r);

  // Each read returns the value of its register, through the whole block
  read_value_p :
  assert property (o_csr_rvalid && read_known_r && read_mapped_r && !read_hist_r |->
                   rdata == read_expected_r)
  else
    $error(
        "oph_formal_csr: read 0x%08h from 0x%03h, expected 0x%08h",
        rdata,
        read_address,
        read_expected_r
    );

  // Responses hold until taken
  b_held_a :
  assert property (i_rst_n && (o_csr_bvalid && !i_csr_bready) |=> o_csr_bvalid && $stable(bresp))
  else $error("oph_formal_csr: BVALID or BRESP moved before BREADY");

  r_held_a :
  assert property (i_rst_n && (o_csr_rvalid && !i_csr_rready) |=> o_csr_rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("oph_formal_csr: RVALID, RDATA or RRESP moved before RREADY");

  // A read outside the histogram window answers READ_STEPS cycles after its address
  read_latency_a :
  assert property (i_rst_n && ar_fire && !is_hist(
      i_csr_araddr & ~address_t'(3)
  ) |-> ##READ_STEPS o_csr_rvalid)
  else $error("oph_formal_csr: read not answered %0d cycles after its address", READ_STEPS);

  // A histogram read answers two cycles after the unit
  hist_answer_a :
  assert property (i_rst_n && hist_read_valid |-> ##2 o_csr_rvalid && $rose(o_csr_rvalid))
  else $error("oph_formal_csr: histogram read not answered two cycles after the unit");

  // LOAD_CTRL and SWAP_CTRL with both bits start nothing and are refused
  load_both_a :
  assert property (b_rise && load_both |-> !load_start ##IGNORED_DELAY
                   u_csr.u_control.start_ignored_r)
  else $error("oph_formal_csr: LOAD_CTRL with both bits not ignored");

  swap_both_a :
  assert property (b_rise && swap_both |-> !swap_arm && !swap_cancel ##REFUSED_DELAY
                   u_csr.u_control.swap_refused_r && u_csr.u_logs.irq_status_r[CAUSE_SWAP_ERR])
  else $error("oph_formal_csr: SWAP_CTRL with both bits not refused");

  // Move each counter near its limit now and then, because random traffic never takes it there.
  // A deposit waits for an edge that left the counter alone, so that the counter's own assertions
  // hold, and the checks here skip the edge that follows it.
  logic [CSR_DATA_W-1:0] deposit_value[COUNTERS];
  logic deposited[COUNTERS] = '{default: 1'b0};
  int limits_seen = 0;
  int limit_clears_seen = 0;
  int multi_limits_seen = 0;

  for (genvar i = 0; i < COUNTERS; i++) begin : gen_count_deposit
    logic touched_r;

    always @(posedge i_clk) begin
      touched_r <= u_csr.u_counters.gen_counter[i].u_counter.i_increment != '0 ||
          u_csr.u_counters.gen_counter[i].u_counter.i_clear;
    end

    always @(negedge i_clk) begin
      deposited[i] = 1'b0;
      if (i_rst_n && !touched_r && !(&count_values[i]) && $urandom_range(299) == 0) begin
        deposited[i] = 1'b1;
        deposit_value[i] = '1 - CSR_DATA_W'($urandom_range(3));
        force u_csr.u_counters.gen_counter[i].u_counter.count_r = deposit_value[i];
        #1;
        release u_csr.u_counters.gen_counter[i].u_counter.count_r;
      end
    end
  end

  // Counters step by their increment, stop or wrap at the limit, and a clear keeps an
  // increment of its cycle
  for (genvar i = 0; i < COUNTERS; i++) begin : gen_count_simulation
    logic [CSR_DATA_W:0] sum;

    assign sum = {1'b0, count_values_r[i]} + (CSR_DATA_W + 1)'(increments_r[i]);

    count_step_p :
    assert property (!reset_r && !deposited[i] && !count_clear[i] |->
                     count_values[i] == ((sum[CSR_DATA_W] && !COUNTER_WRAPS[i]) ?
                                         '1 : sum[CSR_DATA_W-1:0]))
    else
      $error(
          "oph_formal_csr: counter %0d reads 0x%08h after 0x%08h and %0d",
          i,
          $sampled(
              count_values[i]
          ),
          $sampled(
              count_values_r[i]
          ),
          $sampled(
              increments_r[i]
          )
      );

    count_clear_p :
    assert property (!reset_r && !deposited[i] && count_clear[i] |->
                     count_values[i] == CSR_DATA_W'(increments_r[i]))
    else
      $error(
          "oph_formal_csr: counter %0d reads 0x%08h after a clear", i, $sampled(count_values[i])
      );
  end

  // Count the increments at the limit for the testbench's minimum
  always @(posedge i_clk) begin
    if (i_rst_n && !reset_r) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (!deposited[i] && increments_r[i] != '0 &&
            ({1'b0, count_values_r[i]} + (CSR_DATA_W + 1)'(increments_r[i])) >> CSR_DATA_W != 0)
        begin
          limits_seen++;
          if (increments_r[i] > STEP_W'(1)) multi_limits_seen++;
          if (count_clear[i]) limit_clears_seen++;
        end
      end
    end
  end
`endif

endmodule
