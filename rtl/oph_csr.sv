// Control and status registers

module oph_csr
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_csr_awvalid,
  output logic                             o_csr_awready,
  /* verilator lint_off UNUSEDSIGNAL */
  // Address bits 1:0 are ignored, as every register is a whole word.
  input  logic           [ CSR_ADDR_W-1:0] i_csr_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                             i_csr_wvalid,
  output logic                             o_csr_wready,
  input  logic           [ CSR_DATA_W-1:0] i_csr_wdata,
  input  logic           [            3:0] i_csr_wstrb,
  output logic                             o_csr_bvalid,
  input  logic                             i_csr_bready,
  output logic           [            1:0] o_csr_bresp,
  input  logic                             i_csr_arvalid,
  output logic                             o_csr_arready,
  /* verilator lint_off UNUSEDSIGNAL */
  // Address bits 1:0 are ignored, as every register is a whole word.
  input  logic           [ CSR_ADDR_W-1:0] i_csr_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                             o_csr_rvalid,
  input  logic                             i_csr_rready,
  output logic           [ CSR_DATA_W-1:0] o_csr_rdata,
  output logic           [            1:0] o_csr_rresp,
  output logic                             o_hold,
  output logic                             o_load_start,
  output logic                             o_load_shadow,
  output logic           [ AXI_ADDR_W-1:0] o_load_addr,
  output logic                             o_swap_seq_write,
  output seq_t                             o_swap_seq_data,
  output logic                             o_swap_arm,
  output logic                             o_swap_cancel,
  input  logic           [  NUM_BANKS-1:0] i_bank_valid,
  input  bank_t                            i_active_bank,
  input  logic           [  NUM_BANKS-1:0] i_bank_busy,
  input  bank_t                            i_load_bank,
  input  logic                             i_swap_armed,
  input  seq_t                             i_swap_seq,
  input  seq_t                             i_next_seq,
  input  logic                             i_swap_done,
  input  seq_t                             i_swap_done_seq,
  input  logic                             i_swap_refused,
  input  logic                             i_load_busy,
  input  logic                             i_ingest_closed,
  input  logic                             i_load_done,
  input  logic                             i_load_error,
  input  load_error_e                      i_load_error_code,
  input  logic           [           31:0] i_load_crc,
  input  logic           [           31:0] i_load_cycles,
  input  logic                             i_load_start_ignored,
  input  logic                             i_count_accepted,
  input  logic                             i_count_overrun,
  input  logic                             i_count_rejected,
  input  logic                             i_count_framing,
  input  logic                             i_count_rec_sent,
  input  logic                             i_count_rec_dropped,
  input  logic                             i_count_parity,
  input  logic           [NUM_ENGINES-1:0] i_perr_valid,
  input  parity_report_t                   i_perr              [NUM_ENGINES],
  output logic                             o_irq,

  // Decision registers of both banks
  output logic   [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_class_en,
  output score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_thresh,
  output code_t  [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_code
);

  typedef logic [CSR_ADDR_W-1:0] csr_addr_t;
  typedef logic [CSR_DATA_W-1:0] csr_data_t;
  typedef logic [CSR_DATA_W/8-1:0] csr_strb_t;

  // Register offsets
  localparam csr_addr_t OFFSET_ID = 12'h000;
  localparam csr_addr_t OFFSET_VERSION = 12'h004;
  localparam csr_addr_t OFFSET_GEOMETRY = 12'h008;
  localparam csr_addr_t OFFSET_LATENCY = 12'h00C;
  localparam csr_addr_t OFFSET_CTRL = 12'h010;
  localparam csr_addr_t OFFSET_STATUS = 12'h014;
  localparam csr_addr_t OFFSET_LOAD_ADDR_LO = 12'h020;
  localparam csr_addr_t OFFSET_LOAD_ADDR_HI = 12'h024;
  localparam csr_addr_t OFFSET_LOAD_CTRL = 12'h028;
  localparam csr_addr_t OFFSET_LOAD_STATUS = 12'h02C;
  localparam csr_addr_t OFFSET_LOAD_CRC = 12'h030;
  localparam csr_addr_t OFFSET_LOAD_CYCLES = 12'h034;
  localparam csr_addr_t OFFSET_IRQ_STATUS = 12'h040;
  localparam csr_addr_t OFFSET_IRQ_ENABLE = 12'h044;
  localparam csr_addr_t OFFSET_PERR_STATUS = 12'h050;
  localparam csr_addr_t OFFSET_PERR_WHERE = 12'h054;
  localparam csr_addr_t OFFSET_PERR_SEQ = 12'h058;
  localparam csr_addr_t OFFSET_COUNT_CLEAR = 12'h060;
  localparam csr_addr_t OFFSET_NEXT_SEQ = 12'h068;
  localparam csr_addr_t OFFSET_SWAP_SEQ = 12'h070;
  localparam csr_addr_t OFFSET_SWAP_CTRL = 12'h074;
  localparam csr_addr_t OFFSET_SWAP_STATUS = 12'h078;
  localparam csr_addr_t OFFSET_SWAP_LAST_SEQ = 12'h07C;
  localparam csr_addr_t OFFSET_COUNT = 12'h080;
  localparam csr_addr_t OFFSET_CLASS_EN = 12'h100;
  localparam csr_addr_t OFFSET_CODE = 12'h140;
  localparam csr_addr_t OFFSET_THRESH = 12'h200;

  // Decision registers of bank b sit b x BANK_OFFSET above those of bank 0
  localparam csr_addr_t BANK_OFFSET = 12'h400;
  localparam int BANK_BIT = 10;

  // Register blocks of 128 bytes, by address bits 11:7
  localparam int BLOCK_W = 5;
  localparam int BLOCK_LSB = 7;
  localparam logic [BLOCK_W-1:0] BLOCK_MISC = OFFSET_ID[BLOCK_LSB+:BLOCK_W];
  localparam logic [BLOCK_W-1:0] BLOCK_COUNT = OFFSET_COUNT[BLOCK_LSB+:BLOCK_W];
  localparam logic [BLOCK_W-1:0] BLOCK_DECISION = OFFSET_CLASS_EN[BLOCK_LSB+:BLOCK_W];
  localparam logic [BLOCK_W-1:0] BLOCK_THRESH = OFFSET_THRESH[BLOCK_LSB+:BLOCK_W];
  localparam csr_addr_t OFFSET_CLASS_EN_1 = OFFSET_CLASS_EN + BANK_OFFSET;
  localparam csr_addr_t OFFSET_THRESH_1 = OFFSET_THRESH + BANK_OFFSET;
  localparam logic [BLOCK_W-1:0] BLOCK_DECISION_1 = OFFSET_CLASS_EN_1[BLOCK_LSB+:BLOCK_W];
  localparam logic [BLOCK_W-1:0] BLOCK_THRESH_1 = OFFSET_THRESH_1[BLOCK_LSB+:BLOCK_W];

  // Fixed values
  localparam csr_data_t VERSION_VALUE = 32'h0001_0001;
  localparam int COUNTER_W = 32;
  localparam int NUM_COUNTERS = 7;
  localparam int COUNTER_INDEX_W = 3;
  localparam int ADDR_HI_W = AXI_ADDR_W - CSR_DATA_W;

  // Field positions
  localparam int STATUS_MODEL_VALID = 0;
  localparam int STATUS_LOAD_BUSY = 1;
  localparam int STATUS_INGEST_CLOSED = 2;
  localparam int STATUS_ACTIVE_BANK = 3;
  localparam int STATUS_BANK_VALID = 4;
  localparam int LOAD_CTRL_START = 0;
  localparam int LOAD_CTRL_SHADOW = 1;
  localparam int LOAD_STATUS_DONE = 8;
  localparam int LOAD_STATUS_ERROR = 9;
  localparam int LOAD_STATUS_BANK = 12;
  localparam int LOAD_STATUS_START_IGNORED = 16;
  localparam int PERR_STATUS_VALID = 0;
  localparam int PERR_STATUS_OVERFLOW = 1;
  localparam int SWAP_CTRL_ARM = 0;
  localparam int SWAP_CTRL_CANCEL = 1;
  localparam int SWAP_STATUS_ARMED = 0;
  localparam int SWAP_STATUS_DONE = 1;
  localparam int SWAP_STATUS_REFUSED = 2;

  // Cycles from the BVALID of a SWAP_CTRL write with both bits to its refusal
  // pulse, the same as for a refusal by the ingest
  localparam int SWAP_REFUSE_DELAY = 3;

  // Saturating counters, one bit per counter index
  localparam logic [NUM_COUNTERS-1:0] COUNTER_SATURATES = 7'b110_1110;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    READ_MISC     = 2'd0,
    READ_COUNT    = 2'd1,
    READ_DECISION = 2'd2,
    READ_THRESH   = 2'd3
  } read_group_e;

  // Decode the miscellaneous block
  function automatic logic is_misc(input csr_addr_t address);
    case (address)
      OFFSET_ID, OFFSET_VERSION, OFFSET_GEOMETRY, OFFSET_LATENCY, OFFSET_CTRL, OFFSET_STATUS,
          OFFSET_LOAD_ADDR_LO, OFFSET_LOAD_ADDR_HI, OFFSET_LOAD_CTRL, OFFSET_LOAD_STATUS,
          OFFSET_LOAD_CRC, OFFSET_LOAD_CYCLES, OFFSET_IRQ_STATUS, OFFSET_IRQ_ENABLE,
          OFFSET_PERR_STATUS, OFFSET_PERR_WHERE, OFFSET_PERR_SEQ, OFFSET_COUNT_CLEAR,
          OFFSET_NEXT_SEQ, OFFSET_SWAP_SEQ, OFFSET_SWAP_CTRL, OFFSET_SWAP_STATUS,
          OFFSET_SWAP_LAST_SEQ:
      is_misc = 1'b1;
      default: is_misc = 1'b0;
    endcase
  endfunction

  // Decode the decision registers of either bank, by 16-byte row
  function automatic logic is_decision(input logic [CSR_ADDR_W-1:4] row);
    logic [BLOCK_W-1:0] block;
    block = row[BLOCK_LSB+:BLOCK_W];
    case (block)
      BLOCK_DECISION, BLOCK_DECISION_1:
      is_decision = (row[6:4] == OFFSET_CLASS_EN[6:4]) || (row[6:4] == OFFSET_CODE[6:4]);
      BLOCK_THRESH, BLOCK_THRESH_1: is_decision = 1'b1;
      default: is_decision = 1'b0;
    endcase
  endfunction

  // Decode the register map
  function automatic logic is_mapped(input csr_addr_t address);
    logic [BLOCK_W-1:0] block;
    block = address[BLOCK_LSB+:BLOCK_W];
    case (block)
      BLOCK_MISC: is_mapped = is_misc(address);
      BLOCK_COUNT: is_mapped = address[6:2] < 5'(unsigned'(NUM_COUNTERS));
      default: is_mapped = is_decision(address[CSR_ADDR_W-1:4]);
    endcase
  endfunction

  // Expand byte strobes to a bit mask
  function automatic csr_data_t strobe_mask(input csr_strb_t strobe);
    csr_data_t mask;
    for (int byte_index = 0; byte_index < CSR_DATA_W / 8; byte_index++) begin
      mask[byte_index*8+:8] = {8{strobe[byte_index]}};
    end
    return mask;
  endfunction

  // Merge written bytes into a register
  function automatic csr_data_t merge_bytes(input csr_data_t old_value, input csr_data_t data,
                                            input csr_strb_t strobe);
    csr_data_t mask;
    mask = strobe_mask(strobe);
    return (data & mask) | (old_value & ~mask);
  endfunction

  // Bus state
  logic active_r;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic aw_full_r;
  logic [CSR_ADDR_W-1:2] aw_word_r;
  csr_addr_t aw_address;
  logic aw_decision_r;
  bank_t aw_bank_r;
  logic arm_checked_r;
  logic swap_may_come;
  logic w_full_r;
  csr_data_t w_data_r;
  csr_strb_t w_strb_r;
  csr_data_t w_bits;
  logic write_held;
  logic commit;
  logic write_hit;
  logic bvalid_r;
  logic [1:0] bresp_r;

  logic read_busy_r;
  logic read_step1_r;
  logic read_step2_r;
  logic [CSR_ADDR_W-1:2] read_word_r;
  csr_addr_t read_address;
  logic read_hit_r;
  read_group_e read_group;
  read_group_e read_group_r;
  csr_data_t read_misc;
  csr_data_t read_misc_r;
  csr_data_t read_count;
  csr_data_t read_count_r;
  csr_data_t read_decision;
  csr_data_t read_decision_r;
  csr_data_t read_thresh;
  csr_data_t read_thresh_r;
  csr_data_t read_value;
  logic rvalid_r;
  csr_data_t rdata_r;
  logic [1:0] rresp_r;

  // Write selects
  logic select_ctrl;
  logic select_addr_lo;
  logic select_addr_hi;
  logic select_load_ctrl;
  logic select_load_status;
  logic select_irq_status;
  logic select_irq_enable;
  logic select_perr_status;
  logic select_count_clear;
  logic select_swap_seq;
  logic select_swap_ctrl;
  logic select_swap_status;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0] select_class_en;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0] select_code;
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] select_thresh;

  // Control and load registers
  logic hold_r;
  logic load_start_r;
  logic load_shadow_r;
  logic [1:0] load_both_r;
  csr_data_t load_addr_lo_r;
  logic [ADDR_HI_W-1:0] load_addr_hi_r;
  logic load_done_r;
  logic load_error_r;
  load_error_e load_code_r;
  logic [31:0] load_crc_r;
  logic [31:0] load_cycles_r;
  logic start_ignored_r;
  logic start_ignored_clear;

  // Swap requests and status
  logic swap_seq_write_r;
  logic swap_arm_r;
  logic swap_cancel_r;
  logic [SWAP_REFUSE_DELAY-1:0] swap_both_r;
  logic swap_refused;
  bank_t active_bank_r;
  logic swap_armed_r;
  logic swap_done_r;
  logic swap_refused_r;
  seq_t swap_last_seq_r;
  logic swap_done_clear;
  logic swap_refused_clear;

  // Interrupt
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic irq_pending;
  logic irq_r;

  // Decision registers of both banks
  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] class_en_r;
  code_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] code_r;
  score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] thresh_r;

  // Parity log
  logic perr_valid_r;
  logic perr_overflow_r;
  parity_report_t perr_report_r;
  logic perr_clear;
  logic perr_any;
  logic perr_open;
  logic perr_capture;
  parity_report_t perr_first;
  csr_data_t perr_where;

  // Counters
  logic [NUM_COUNTERS-1:0] count_increment;
  logic [NUM_COUNTERS-1:0] count_clear;
  logic [COUNTER_W-1:0] count_value[NUM_COUNTERS];

  // Open the ports one cycle after reset
  // Deriving the readies from a register keeps them low in every cycle that
  // follows an edge with reset asserted, and high in the first cycle after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_csr_awready = active_r && !aw_full_r;
  assign o_csr_wready = active_r && !w_full_r;
  assign o_csr_arready = active_r && !read_busy_r;

  assign aw_fire = i_csr_awvalid && o_csr_awready;
  assign w_fire = i_csr_wvalid && o_csr_wready;
  assign ar_fire = i_csr_arvalid && o_csr_arready;
  assign b_fire = bvalid_r && i_csr_bready;
  assign r_fire = rvalid_r && i_csr_rready;

  // Hold a decision register write while its bank is inactive with events in flight
  // The buffers stay full meanwhile, so no other write is taken, and reads go on.
  // A write takes effect a cycle after its commit, and a swap accepted in the
  // commit cycle leaves the active bank inactive by then. The active bank is
  // therefore held too while a swap can come: armed or an arm checked now, with
  // SWAP_SEQ equal to NEXT_SEQ.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_checked_r <= 1'b0;
    end else begin
      arm_checked_r <= swap_arm_r;
    end
  end

  assign swap_may_come = (i_swap_armed || arm_checked_r) && (i_swap_seq == i_next_seq);
  assign write_held = aw_decision_r && i_bank_busy[aw_bank_r] &&
      ((aw_bank_r != i_active_bank) || swap_may_come);

  // Write address and data buffers
  // The write commits from these registers once both are full and the
  // previous response has been taken, so BVALID rises with the new value.
  // A commit needs BVALID low, so two rises of BVALID are always at least
  // two cycles apart, which the ingest's swap checks rely on.
  assign commit = aw_full_r && w_full_r && !bvalid_r && !write_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_full_r <= 1'b1;
      end else if (commit) begin
        aw_full_r <= 1'b0;
      end

      if (w_fire) begin
        w_full_r <= 1'b1;
      end else if (commit) begin
        w_full_r <= 1'b0;
      end

      if (commit) begin
        bvalid_r <= 1'b1;
        bresp_r  <= write_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (b_fire) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_word_r     <= i_csr_awaddr[CSR_ADDR_W-1:2];
      aw_decision_r <= is_decision(i_csr_awaddr[CSR_ADDR_W-1:4]);
      aw_bank_r     <= i_csr_awaddr[BANK_BIT];
    end
    if (w_fire) begin
      w_data_r <= i_csr_wdata;
      w_strb_r <= i_csr_wstrb;
    end
  end

  assign aw_address = {aw_word_r, 2'b00};
  assign w_bits = w_data_r & strobe_mask(w_strb_r);

  // Decode the write address
  assign write_hit = is_mapped(aw_address);
  assign select_ctrl = commit && (aw_address == OFFSET_CTRL);
  assign select_addr_lo = commit && (aw_address == OFFSET_LOAD_ADDR_LO);
  assign select_addr_hi = commit && (aw_address == OFFSET_LOAD_ADDR_HI);
  assign select_load_ctrl = commit && (aw_address == OFFSET_LOAD_CTRL);
  assign select_load_status = commit && (aw_address == OFFSET_LOAD_STATUS);
  assign select_irq_status = commit && (aw_address == OFFSET_IRQ_STATUS);
  assign select_irq_enable = commit && (aw_address == OFFSET_IRQ_ENABLE);
  assign select_perr_status = commit && (aw_address == OFFSET_PERR_STATUS);
  assign select_count_clear = commit && (aw_address == OFFSET_COUNT_CLEAR);
  assign select_swap_seq = commit && (aw_address == OFFSET_SWAP_SEQ);
  assign select_swap_ctrl = commit && (aw_address == OFFSET_SWAP_CTRL);
  assign select_swap_status = commit && (aw_address == OFFSET_SWAP_STATUS);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_select
    localparam csr_addr_t BASE = csr_addr_t'(b) * BANK_OFFSET;
    for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region_select
      assign select_class_en[b][r] =
          commit && (aw_address == BASE + OFFSET_CLASS_EN + csr_addr_t'(4 * r));
      assign select_code[b][r] = commit && (aw_address == BASE + OFFSET_CODE + csr_addr_t'(4 * r));
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class_select
        assign select_thresh[b][r][c] =
            commit && (aw_address == BASE + OFFSET_THRESH + csr_addr_t'(32 * r + 4 * c));
      end
    end
  end

  // Control, load start and load address
  // A LOAD_CTRL write with both START and SHADOW starts nothing. It sets
  // START_IGNORED in the same cycle as a start that the loader ignores.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      load_start_r <= 1'b0;
      load_shadow_r <= 1'b0;
      load_both_r <= '0;
      load_addr_lo_r <= '0;
      load_addr_hi_r <= '0;
    end else begin
      if (select_ctrl && w_strb_r[0]) begin
        hold_r <= w_data_r[0];
      end
      load_start_r <= select_load_ctrl && (w_bits[LOAD_CTRL_START] != w_bits[LOAD_CTRL_SHADOW]);
      load_shadow_r <= select_load_ctrl && !w_bits[LOAD_CTRL_START] && w_bits[LOAD_CTRL_SHADOW];
      load_both_r <= {
        load_both_r[0], select_load_ctrl && w_bits[LOAD_CTRL_START] && w_bits[LOAD_CTRL_SHADOW]
      };
      if (select_addr_lo) begin
        load_addr_lo_r <= merge_bytes(load_addr_lo_r, w_data_r, w_strb_r);
      end
      if (select_addr_hi && w_strb_r[0]) begin
        load_addr_hi_r <= w_data_r[ADDR_HI_W-1:0];
      end
    end
  end

  // Capture the end of each load
  assign start_ignored_clear = select_load_status && w_bits[LOAD_STATUS_START_IGNORED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_done_r <= 1'b0;
      load_error_r <= 1'b0;
      load_code_r <= LOAD_OK;
      load_crc_r <= '0;
      load_cycles_r <= '0;
      start_ignored_r <= 1'b0;
    end else begin
      if (i_load_done || i_load_error) begin
        load_done_r <= i_load_done;
        load_error_r <= i_load_error;
        load_code_r <= i_load_error_code;
        load_crc_r <= i_load_crc;
        load_cycles_r <= i_load_cycles;
      end
      start_ignored_r <= i_load_start_ignored || load_both_r[1] ||
          (start_ignored_r && !start_ignored_clear);
    end
  end

  // Pass swap requests to the ingest in the cycle their BVALID rises
  // SWAP_SEQ bytes without a strobe keep the ingest's current value. The
  // write data stays in its buffer through that cycle, as a new write can
  // only be taken once BVALID is high.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_seq_write_r <= 1'b0;
      swap_arm_r <= 1'b0;
      swap_cancel_r <= 1'b0;
      swap_both_r <= '0;
    end else begin
      swap_seq_write_r <= select_swap_seq && (w_strb_r != '0);
      swap_arm_r <= select_swap_ctrl && w_bits[SWAP_CTRL_ARM] && !w_bits[SWAP_CTRL_CANCEL];
      swap_cancel_r <= select_swap_ctrl && !w_bits[SWAP_CTRL_ARM] && w_bits[SWAP_CTRL_CANCEL];
      swap_both_r <= {
        swap_both_r[SWAP_REFUSE_DELAY-2:0],
        select_swap_ctrl && w_bits[SWAP_CTRL_ARM] && w_bits[SWAP_CTRL_CANCEL]
      };
    end
  end

  assign o_swap_seq_data = merge_bytes(i_swap_seq, w_data_r, w_strb_r);

  // Show the swap state
  // ACTIVE_BANK and ARMED are taken a cycle late, so that they show a swap
  // in the same cycle as DONE, SWAP_LAST_SEQ and the SWAP_DONE cause.
  assign swap_refused = i_swap_refused || swap_both_r[SWAP_REFUSE_DELAY-1];
  assign swap_done_clear = select_swap_status && w_bits[SWAP_STATUS_DONE];
  assign swap_refused_clear = select_swap_status && w_bits[SWAP_STATUS_REFUSED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_bank_r <= '0;
      swap_armed_r <= 1'b0;
      swap_done_r <= 1'b0;
      swap_refused_r <= 1'b0;
      swap_last_seq_r <= '0;
    end else begin
      active_bank_r <= i_active_bank;
      swap_armed_r <= i_swap_armed;
      swap_done_r <= i_swap_done || (swap_done_r && !swap_done_clear);
      swap_refused_r <= swap_refused || (swap_refused_r && !swap_refused_clear);
      if (i_swap_done) begin
        swap_last_seq_r <= i_swap_done_seq;
      end
    end
  end

  // Decision registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_en_r <= '1;
      code_r <= '0;
      thresh_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int r = 0; r < NUM_REGIONS; r++) begin
          if (select_class_en[b][r] && w_strb_r[0]) begin
            class_en_r[b][r] <= w_data_r[NUM_CLASSES-1:0];
          end
          if (select_code[b][r]) begin
            code_r[b][r] <= merge_bytes(code_r[b][r], w_data_r, w_strb_r);
          end
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (select_thresh[b][r][c]) begin
              thresh_r[b][r][c] <=
                SCORE_W'(merge_bytes(CSR_DATA_W'(thresh_r[b][r][c]), w_data_r, w_strb_r));
            end
          end
        end
      end
    end
  end

  // Interrupt status, a set wins over a clear
  assign irq_set[IRQ_LOAD_DONE] = i_load_done;
  assign irq_set[IRQ_LOAD_ERR] = i_load_error;
  assign irq_set[IRQ_PARITY] = |i_perr_valid;
  assign irq_set[IRQ_REC_DROP] = i_count_rec_dropped;
  assign irq_set[IRQ_OVERRUN] = i_count_overrun;
  assign irq_set[IRQ_FRAMING] = i_count_framing;
  assign irq_set[IRQ_REJECT] = i_count_rejected;
  assign irq_set[IRQ_SWAP_DONE] = i_swap_done;
  assign irq_set[IRQ_SWAP_ERR] = swap_refused;
  assign irq_pending = |(irq_status_r & irq_enable_r);
  assign irq_clear = select_irq_status ? w_bits[NUM_IRQ-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (select_irq_enable) begin
        irq_enable_r <= NUM_IRQ'(merge_bytes(CSR_DATA_W'(irq_enable_r), w_data_r, w_strb_r));
      end
      irq_r <= irq_pending;
    end
  end

  // Capture the first parity report
  // A report in the cycle of the clear finds the log open, so it is kept.
  assign perr_clear = select_perr_status && w_bits[PERR_STATUS_VALID];
  assign perr_any = |i_perr_valid;
  assign perr_open = !perr_valid_r || perr_clear;
  assign perr_capture = perr_any && perr_open;
  assign perr_first = i_perr_valid[0] ? i_perr[0] : i_perr[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perr_valid_r <= 1'b0;
      perr_overflow_r <= 1'b0;
      perr_report_r <= '0;
    end else begin
      perr_valid_r <= perr_capture || (perr_valid_r && !perr_clear);
      perr_overflow_r <= (perr_overflow_r && !perr_clear) || (perr_any && !perr_open) ||
          (&i_perr_valid);
      if (perr_capture) begin
        perr_report_r <= perr_first;
      end
    end
  end

  // Count events
  assign count_increment = {
    i_count_parity,
    i_count_rec_dropped,
    i_count_rec_sent,
    i_count_framing,
    i_count_rejected,
    i_count_overrun,
    i_count_accepted
  };
  assign count_clear = (select_count_clear && w_strb_r[0]) ? w_data_r[NUM_COUNTERS-1:0] : '0;

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : gen_counter
    oph_csr_counter #(
      .WIDTH   (COUNTER_W),
      .SATURATE(COUNTER_SATURATES[i])
    ) u_counter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_increment(count_increment[i]),
      .i_clear    (count_clear[i]),
      .o_count    (count_value[i])
    );
  end

  // Read step 1, take the address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_busy_r <= 1'b0;
      read_step1_r <= 1'b0;
      read_step2_r <= 1'b0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
    end else begin
      if (ar_fire) begin
        read_busy_r <= 1'b1;
      end else if (r_fire) begin
        read_busy_r <= 1'b0;
      end
      read_step1_r <= ar_fire;
      read_step2_r <= read_step1_r;
      if (read_step2_r) begin
        rvalid_r <= 1'b1;
        rresp_r  <= read_hit_r ? RESP_OKAY : RESP_SLVERR;
      end else if (r_fire) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      read_word_r <= i_csr_araddr[CSR_ADDR_W-1:2];
    end
  end

  // Read step 2, select within each register group
  assign read_address = {read_word_r, 2'b00};

  assign perr_where = {
    1'b0,
    perr_report_r.address,
    1'b0,
    perr_report_r.memory,
    3'b000,
    perr_report_r.lane,
    6'b00_0000,
    perr_report_r.bank,
    perr_report_r.engine
  };

  always_comb begin
    read_misc = '0;
    case (read_address)
      OFFSET_ID: read_misc = IMAGE_MAGIC;
      OFFSET_VERSION: read_misc = VERSION_VALUE;
      OFFSET_GEOMETRY: begin
        read_misc[7:0]   = 8'(NUM_LANES);
        read_misc[15:8]  = 8'(NUM_SLOTS);
        read_misc[23:16] = 8'(DEPTH);
        read_misc[27:24] = 4'(NUM_CLASSES);
        read_misc[31:28] = 4'(NUM_REGIONS);
      end
      OFFSET_LATENCY: read_misc[7:0] = 8'(LATENCY);
      OFFSET_CTRL: read_misc[0] = hold_r;
      OFFSET_STATUS: begin
        read_misc[STATUS_MODEL_VALID] = i_bank_valid[active_bank_r];
        read_misc[STATUS_LOAD_BUSY] = i_load_busy;
        read_misc[STATUS_INGEST_CLOSED] = i_ingest_closed;
        read_misc[STATUS_ACTIVE_BANK] = active_bank_r;
        read_misc[STATUS_BANK_VALID+:NUM_BANKS] = i_bank_valid;
      end
      OFFSET_LOAD_ADDR_LO: read_misc = load_addr_lo_r;
      OFFSET_LOAD_ADDR_HI: read_misc[ADDR_HI_W-1:0] = load_addr_hi_r;
      OFFSET_LOAD_STATUS: begin
        read_misc[3:0] = load_code_r;
        read_misc[LOAD_STATUS_DONE] = load_done_r;
        read_misc[LOAD_STATUS_ERROR] = load_error_r;
        read_misc[LOAD_STATUS_BANK] = i_load_bank;
        read_misc[LOAD_STATUS_START_IGNORED] = start_ignored_r;
      end
      OFFSET_LOAD_CRC: read_misc = load_crc_r;
      OFFSET_LOAD_CYCLES: read_misc = load_cycles_r;
      OFFSET_IRQ_STATUS: read_misc[NUM_IRQ-1:0] = irq_status_r;
      OFFSET_IRQ_ENABLE: read_misc[NUM_IRQ-1:0] = irq_enable_r;
      OFFSET_PERR_STATUS: begin
        read_misc[PERR_STATUS_VALID] = perr_valid_r;
        read_misc[PERR_STATUS_OVERFLOW] = perr_overflow_r;
      end
      OFFSET_PERR_WHERE: read_misc = perr_where;
      OFFSET_PERR_SEQ: read_misc = perr_report_r.seq;
      OFFSET_NEXT_SEQ: read_misc = i_next_seq;
      OFFSET_SWAP_SEQ: read_misc = i_swap_seq;
      OFFSET_SWAP_STATUS: begin
        read_misc[SWAP_STATUS_ARMED] = swap_armed_r;
        read_misc[SWAP_STATUS_DONE] = swap_done_r;
        read_misc[SWAP_STATUS_REFUSED] = swap_refused_r;
      end
      OFFSET_SWAP_LAST_SEQ: read_misc = swap_last_seq_r;
      default: read_misc = '0;
    endcase
  end

  always_comb begin
    logic [COUNTER_INDEX_W-1:0] counter_index;
    bank_t bank;
    logic [REGION_W-1:0] region;
    logic [CLASS_W-1:0] class_index;

    counter_index = read_address[2+:COUNTER_INDEX_W];
    read_count = '0;
    if (counter_index < COUNTER_INDEX_W'(unsigned'(NUM_COUNTERS))) begin
      read_count = count_value[counter_index];
    end

    bank   = read_address[BANK_BIT];
    region = read_address[2+:REGION_W];
    if (read_address[6:4] == OFFSET_CODE[6:4]) begin
      read_decision = code_r[bank][region];
    end else begin
      read_decision = CSR_DATA_W'(class_en_r[bank][region]);
    end

    {region, class_index} = read_address[2+:REGION_W+CLASS_W];
    read_thresh = CSR_DATA_W'(thresh_r[bank][region][class_index]);
  end

  always_comb begin
    case (read_address[BLOCK_LSB+:BLOCK_W])
      BLOCK_COUNT: read_group = READ_COUNT;
      BLOCK_DECISION, BLOCK_DECISION_1: read_group = READ_DECISION;
      BLOCK_THRESH, BLOCK_THRESH_1: read_group = READ_THRESH;
      default: read_group = READ_MISC;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (read_step1_r) begin
      read_hit_r <= is_mapped(read_address);
      read_group_r <= read_group;
      read_misc_r <= read_misc;
      read_count_r <= read_count;
      read_decision_r <= read_decision;
      read_thresh_r <= read_thresh;
    end
  end

  // Read step 3, pick the group and hold the response
  always_comb begin
    case (read_group_r)
      READ_COUNT: read_value = read_count_r;
      READ_DECISION: read_value = read_decision_r;
      READ_THRESH: read_value = read_thresh_r;
      default: read_value = read_misc_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (read_step2_r) begin
      rdata_r <= read_hit_r ? read_value : '0;
    end
  end

  // Outputs
  assign o_csr_bvalid = bvalid_r;
  assign o_csr_bresp = bresp_r;
  assign o_csr_rvalid = rvalid_r;
  assign o_csr_rdata = rdata_r;
  assign o_csr_rresp = rresp_r;
  assign o_hold = hold_r;
  assign o_load_start = load_start_r;
  assign o_load_shadow = load_shadow_r;
  assign o_load_addr = {load_addr_hi_r, load_addr_lo_r};
  assign o_swap_seq_write = swap_seq_write_r;
  assign o_swap_arm = swap_arm_r;
  assign o_swap_cancel = swap_cancel_r;
  assign o_class_en = class_en_r;
  assign o_thresh = thresh_r;
  assign o_code = code_r;
  assign o_irq = irq_r;

  // Assertions
`ifndef SYNTHESIS
  logic [1:0] writes_open_r;
  logic [1:0] data_open_r;
  logic [3:0] commands;

  // Count requests without a response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open_r <= '0;
      data_open_r   <= '0;
    end else begin
      writes_open_r <= writes_open_r + 2'(aw_fire) - 2'(b_fire);
      data_open_r   <= data_open_r + 2'(w_fire) - 2'(b_fire);
    end
  end

  assign commands = {o_load_start, o_swap_seq_write, o_swap_arm, o_swap_cancel};

  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
    o_csr_bresp
  ))
  else $error("oph_csr: write response dropped or changed while stalled");

  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_csr_rvalid && !i_csr_rready |=>
      o_csr_rvalid && $stable(
    o_csr_rdata
  ) && $stable(
    o_csr_rresp
  ))
  else $error("oph_csr: read response dropped or changed while stalled");

  a_one_write_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csr_bvalid |-> writes_open_r != '0 && data_open_r != '0)
  else $error("oph_csr: write response without a request");

  a_writes_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writes_open_r <= 2'd2 && data_open_r <= 2'd2)
  else $error("oph_csr: more than two writes open");

  a_one_read_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csr_rvalid |-> read_busy_r && !read_step1_r && !read_step2_r)
  else $error("oph_csr: read response without a request");

  a_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_fire |-> !read_busy_r && !o_csr_rvalid)
  else $error("oph_csr: read accepted while one is open");

  a_response_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_csr_bvalid) |-> $past(commit))
  else $error("oph_csr: write response without a commit");

  // Two rises of BVALID are at least two cycles apart
  a_bvalid_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && commit |=> !commit)
  else $error("oph_csr: write responses closer than two cycles");

  // Requests to the loader and the ingest go with their write response, one at a time
  a_command_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commands != '0 |-> $rose(
    o_csr_bvalid
  ) && $onehot(
    commands
  ))
  else $error("oph_csr: request outside its write response");

  a_shadow_with_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_shadow |-> o_load_start)
  else $error("oph_csr: shadow flag without a load start");

  a_write_data_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && commit |=> $stable(
    w_data_r
  ) && $stable(
    w_strb_r
  ))
  else $error("oph_csr: write data replaced in the cycle of its response");

  // A held write never completes while its bank is inactive and busy, or may
  // become so in the cycle the write takes effect
  a_write_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && aw_decision_r |->
      !i_bank_busy[aw_bank_r] || (aw_bank_r == i_active_bank && !swap_may_come))
  else $error("oph_csr: decision register written under events of its bank");

  a_irq_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_irq == $past(irq_pending))
  else $error("oph_csr: interrupt does not follow its causes");

  a_perr_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_perr_valid[0] || i_perr[0].engine == 1'b0) &&
      (!i_perr_valid[1] || i_perr[1].engine == 1'b1))
  else $error("oph_csr: parity report names the wrong engine");

  a_load_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_done && i_load_error))
  else $error("oph_csr: load done and error together");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=>
      !o_csr_awready && !o_csr_wready && !o_csr_arready && !o_csr_bvalid && !o_csr_rvalid &&
      !o_irq && (commands == '0))
  else $error("oph_csr: port active after reset");
`endif

endmodule
