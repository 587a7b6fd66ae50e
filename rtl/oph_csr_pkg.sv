// Register map of the register block

package oph_csr_pkg;

  import oph_pkg::*;

  typedef logic [CSR_ADDR_W-1:0] csr_addr_t;
  typedef logic [CSR_DATA_W-1:0] csr_data_t;
  typedef logic [CSR_DATA_W/8-1:0] csr_strb_t;

  // Scrub results of every engine and bank
  typedef model_addr_t [NUM_ENGINES-1:0][NUM_BANKS-1:0] scrub_positions_t;
  typedef logic [NUM_ENGINES-1:0][NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] scrub_sweeps_t;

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
  localparam csr_addr_t OFFSET_UE_STATUS = 12'h050;
  localparam csr_addr_t OFFSET_UE_WHERE = 12'h054;
  localparam csr_addr_t OFFSET_UE_SEQ = 12'h058;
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

  // Scrub, injection and the corrected and scrub logs, in a block of their own
  // The block sits clear of bank 1's THRESH at 0x600 to 0x67C.
  localparam csr_addr_t OFFSET_ECC = 12'h700;
  localparam csr_addr_t OFFSET_SCRUB_CTRL = OFFSET_ECC + 12'h000;
  localparam csr_addr_t OFFSET_SCRUB_STATUS = OFFSET_ECC + 12'h004;
  localparam csr_addr_t OFFSET_SCRUB_POSITION = OFFSET_ECC + 12'h008;
  localparam csr_addr_t OFFSET_SCRUB_SWEEPS = OFFSET_ECC + 12'h010;
  localparam csr_addr_t OFFSET_INJECT_WHERE = OFFSET_ECC + 12'h020;
  localparam csr_addr_t OFFSET_INJECT_BITS = OFFSET_ECC + 12'h024;
  localparam csr_addr_t OFFSET_INJECT_CTRL = OFFSET_ECC + 12'h028;
  localparam csr_addr_t OFFSET_INJECT_STATUS = OFFSET_ECC + 12'h02C;
  localparam csr_addr_t OFFSET_CE_STATUS = OFFSET_ECC + 12'h040;
  localparam csr_addr_t OFFSET_CE_WHERE = OFFSET_ECC + 12'h044;
  localparam csr_addr_t OFFSET_CE_SEQ = OFFSET_ECC + 12'h048;
  localparam csr_addr_t OFFSET_SCRUB_LOG_STATUS = OFFSET_ECC + 12'h050;
  localparam csr_addr_t OFFSET_SCRUB_LOG_WHERE = OFFSET_ECC + 12'h054;

  // Engine fencing
  localparam csr_addr_t OFFSET_FENCE_CTRL = 12'h7C0;
  localparam csr_addr_t OFFSET_FENCE_STATUS = 12'h7C4;
  localparam csr_addr_t OFFSET_COPY_STATUS = 12'h7C8;

  // Histogram window, served by the histogram unit by word address within the window
  // The settings, status and count take the first words and the bins of a page the last 64.
  localparam csr_addr_t OFFSET_HIST = 12'h800;
  localparam csr_addr_t OFFSET_HIST_STATUS = OFFSET_HIST + 12'h004;
  localparam csr_addr_t OFFSET_HIST_EVENTS = OFFSET_HIST + 12'h008;
  localparam csr_addr_t OFFSET_HIST_BIN = OFFSET_HIST + 12'h100;
  localparam int HIST_WINDOW_LSB = 9;
  localparam int HIST_SETTINGS_WORDS = 12;
  typedef logic [HIST_REG_ADDR_W-1:0] hist_word_t;
  localparam hist_word_t HIST_WORD_STATUS = hist_word_t'((OFFSET_HIST_STATUS - OFFSET_HIST) >> 2);
  localparam hist_word_t HIST_WORD_EVENTS = hist_word_t'((OFFSET_HIST_EVENTS - OFFSET_HIST) >> 2);
  localparam hist_word_t HIST_WORD_BIN = hist_word_t'((OFFSET_HIST_BIN - OFFSET_HIST) >> 2);

  // Decision registers of bank b sit b x BANK_OFFSET above those of bank 0
  localparam csr_addr_t BANK_OFFSET = 12'h400;
  localparam int BANK_BIT = 10;

  // Register blocks of 128 bytes, by address bits 11:7
  localparam int BLOCK_W = 5;
  localparam int BLOCK_LSB = 7;
  typedef logic [BLOCK_W-1:0] block_t;
  localparam block_t BLOCK_MISC = OFFSET_ID[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_COUNT = OFFSET_COUNT[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_DECISION = OFFSET_CLASS_EN[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_THRESH = OFFSET_THRESH[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_ECC = OFFSET_ECC[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_FENCE = OFFSET_FENCE_CTRL[BLOCK_LSB+:BLOCK_W];
  localparam csr_addr_t OFFSET_CLASS_EN_1 = OFFSET_CLASS_EN + BANK_OFFSET;
  localparam csr_addr_t OFFSET_THRESH_1 = OFFSET_THRESH + BANK_OFFSET;
  localparam block_t BLOCK_DECISION_1 = OFFSET_CLASS_EN_1[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_THRESH_1 = OFFSET_THRESH_1[BLOCK_LSB+:BLOCK_W];

  // Fixed values
  localparam csr_data_t VERSION_VALUE = 32'h0001_0004;
  localparam int ADDR_HI_W = AXI_ADDR_W - CSR_DATA_W;

  // Counter table
  localparam int COUNTER_W = 32;
  localparam int NUM_COUNTERS = 10;
  localparam int COUNT_ACCEPTED = 0;
  localparam int COUNT_OVERRUN = 1;
  localparam int COUNT_REJECTED = 2;
  localparam int COUNT_FRAMING = 3;
  localparam int COUNT_REC_SENT = 4;
  localparam int COUNT_REC_DROPPED = 5;
  localparam int COUNT_UNCORRECTABLE = 6;
  localparam int COUNT_CORRECTED = 7;
  localparam int COUNT_SCRUB_CE = 8;
  localparam int COUNT_SCRUB_UE = 9;
  localparam int NUM_EVENT_COUNTERS = COUNT_SCRUB_CE;
  localparam logic [NUM_COUNTERS-1:0] COUNTER_SATURATES = 10'b11_1110_1110;

  // Scrub counters take one count per engine and bank in a cycle
  localparam int SCRUB_SOURCES = NUM_ENGINES * NUM_BANKS;
  localparam int SCRUB_STEP_W = $clog2(SCRUB_SOURCES + 1);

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
  localparam int LOAD_STATUS_RB_FAIL = 20;
  localparam int LOG_STATUS_VALID = 0;
  localparam int LOG_STATUS_OVERFLOW = 1;
  localparam int LOG_STATUS_UE = 2;
  localparam int LOG_STATUS_SYNDROME = 8;
  localparam int SWAP_CTRL_ARM = 0;
  localparam int SWAP_CTRL_CANCEL = 1;
  localparam int SWAP_STATUS_ARMED = 0;
  localparam int SWAP_STATUS_DONE = 1;
  localparam int SWAP_STATUS_REFUSED = 2;
  localparam int SCRUB_CTRL_ENABLE = 0;
  localparam int SCRUB_CTRL_INTERVAL = 16;
  localparam int SCRUB_STATUS_BANK_UE = 0;
  localparam int SCRUB_BANK_FIELD = 16;
  localparam int INJECT_BITS_FIRST = 0;
  localparam int INJECT_BITS_SECOND = 8;
  localparam int INJECT_BITS_TWO = 16;
  localparam int INJECT_CTRL_GO = 0;
  localparam int INJECT_CTRL_CANCEL = 1;
  localparam int FENCE_CTRL_FENCE = 0;
  localparam int FENCE_CTRL_AUTO = 8;
  localparam int FENCE_STATUS_FENCED = 0;
  localparam int FENCE_STATUS_BUSY = 2;
  localparam int FENCE_STATUS_HALF_RATE = 4;
  localparam int FENCE_STATUS_REFUSED = 8;
  localparam int FENCE_STATUS_AUTO_FENCED = 9;
  localparam int FENCE_STATUS_AUTO_ENGINE = 12;
  localparam int COPY_STATUS_COPY_VALID = 0;
  localparam int COPY_STATUS_BANK_UE = 8;

  // Fields of the WHERE registers
  localparam int WHERE_ENGINE = 0;
  localparam int WHERE_BANK = 1;
  localparam int WHERE_LANE = 8;
  localparam int WHERE_MEMORY = 16;
  localparam int WHERE_ADDRESS = 20;

  // Bit positions of a stored word named by ECC_INJECT_BITS
  localparam int BIT_POSITION_W = 5;
  typedef logic [BIT_POSITION_W-1:0] bit_position_t;

  // Injection states of ECC_INJECT_STATUS
  typedef enum logic [2:0] {
    INJECT_IDLE    = 3'd0,
    INJECT_PENDING = 3'd1,
    INJECT_DONE    = 3'd2,
    INJECT_REFUSED = 3'd3,
    INJECT_ABORTED = 3'd4
  } inject_state_e;

  // Register groups, each served by its own copies of the bus controls
  localparam int NUM_GROUPS = 5;
  localparam int GROUP_CONTROL = 0;
  localparam int GROUP_DECISION = 1;
  localparam int GROUP_COUNTERS = 2;
  localparam int GROUP_LOGS = 3;
  localparam int GROUP_SCRUB = 4;

  // Read data slices, each registered under its own copy of the read enable
  localparam int NUM_SLICES = 8;
  localparam int SLICE_W = CSR_DATA_W / NUM_SLICES;
  typedef logic [NUM_SLICES-1:0] csr_slices_t;

  typedef csr_slices_t [NUM_GROUPS-1:0] group_slices_t;
  typedef csr_addr_t [NUM_GROUPS-1:0] group_addresses_t;
  typedef csr_strb_t [NUM_GROUPS-1:0] group_strobes_t;
  typedef csr_strb_t [NUM_BANKS-1:0][NUM_REGIONS-1:0] thresh_strobes_t;
  typedef csr_data_t [NUM_BANKS-1:0][NUM_REGIONS-1:0] thresh_data_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Decode the miscellaneous block
  function automatic logic is_misc(input csr_addr_t address);
    case (address)
      OFFSET_ID, OFFSET_VERSION, OFFSET_GEOMETRY, OFFSET_LATENCY, OFFSET_CTRL, OFFSET_STATUS,
          OFFSET_LOAD_ADDR_LO, OFFSET_LOAD_ADDR_HI, OFFSET_LOAD_CTRL, OFFSET_LOAD_STATUS,
          OFFSET_LOAD_CRC, OFFSET_LOAD_CYCLES, OFFSET_IRQ_STATUS, OFFSET_IRQ_ENABLE,
          OFFSET_UE_STATUS, OFFSET_UE_WHERE, OFFSET_UE_SEQ, OFFSET_COUNT_CLEAR,
          OFFSET_NEXT_SEQ, OFFSET_SWAP_SEQ, OFFSET_SWAP_CTRL, OFFSET_SWAP_STATUS,
          OFFSET_SWAP_LAST_SEQ:
      is_misc = 1'b1;
      default: is_misc = 1'b0;
    endcase
  endfunction

  // Match one word per engine from a base offset
  function automatic logic is_engine_word(input csr_addr_t address, input csr_addr_t base);
    logic match;
    match = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      match |= (address == base + csr_addr_t'(4 * engine));
    end
    return match;
  endfunction

  // Decode the scrub and error-correction block
  function automatic logic is_ecc(input csr_addr_t address);
    case (address)
      OFFSET_SCRUB_CTRL, OFFSET_SCRUB_STATUS, OFFSET_INJECT_WHERE, OFFSET_INJECT_BITS,
          OFFSET_INJECT_CTRL, OFFSET_INJECT_STATUS, OFFSET_CE_STATUS, OFFSET_CE_WHERE,
          OFFSET_CE_SEQ, OFFSET_SCRUB_LOG_STATUS, OFFSET_SCRUB_LOG_WHERE:
      is_ecc = 1'b1;
      default:
      is_ecc = is_engine_word(address, OFFSET_SCRUB_POSITION) ||
          is_engine_word(address, OFFSET_SCRUB_SWEEPS);
    endcase
  endfunction

  // Decode the fencing registers
  function automatic logic is_fence(input csr_addr_t address);
    return (address == OFFSET_FENCE_CTRL) || (address == OFFSET_FENCE_STATUS) ||
        (address == OFFSET_COPY_STATUS);
  endfunction

  // Decode the histogram window by word: its settings, status and count, and the bins of a page
  function automatic logic is_hist(input logic [CSR_ADDR_W-1:2] word_address);
    hist_word_t word;
    word = word_address[2+:HIST_REG_ADDR_W];
    return (word_address[CSR_ADDR_W-1:HIST_WINDOW_LSB] ==
            OFFSET_HIST[CSR_ADDR_W-1:HIST_WINDOW_LSB]) &&
        ((word < hist_word_t'(HIST_SETTINGS_WORDS)) || (word >= HIST_WORD_BIN));
  endfunction

  // Decode the writable histogram registers, the ones the unit takes writes for
  function automatic logic is_hist_writable(input logic [CSR_ADDR_W-1:2] word_address);
    hist_word_t word;
    word = word_address[2+:HIST_REG_ADDR_W];
    return is_hist(
        word_address
    ) && (word < hist_word_t'(HIST_SETTINGS_WORDS)) && (word != HIST_WORD_STATUS) &&
        (word != HIST_WORD_EVENTS);
  endfunction

  // Decode the decision registers of either bank, by 16-byte row
  function automatic logic is_decision(input logic [CSR_ADDR_W-1:4] row);
    block_t block;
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
    block_t block;
    block = address[BLOCK_LSB+:BLOCK_W];
    case (block)
      BLOCK_MISC: is_mapped = is_misc(address);
      BLOCK_COUNT: is_mapped = address[6:2] < 5'(unsigned'(NUM_COUNTERS));
      BLOCK_ECC: is_mapped = is_ecc(address);
      BLOCK_FENCE: is_mapped = is_fence(address);
      default: is_mapped = is_hist(address[CSR_ADDR_W-1:2]) || is_decision(address[CSR_ADDR_W-1:4]);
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

  // Pack a memory location in the layout of the WHERE registers
  function automatic csr_data_t where_word(input logic engine, input bank_t bank,
                                           input lane_index_t lane, input memory_t memory,
                                           input model_addr_t address);
    csr_data_t word;
    word = '0;
    word[WHERE_ENGINE] = engine;
    word[WHERE_BANK] = bank;
    word[WHERE_LANE+:LANE_W] = lane;
    word[WHERE_MEMORY+:MEMORY_W] = memory;
    word[WHERE_ADDRESS+:LEAF_ADDR_W] = address;
    return word;
  endfunction

endpackage
