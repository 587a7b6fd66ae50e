// Register map of the register block

package oph_csr_pkg;

  import oph_pkg::*;

  typedef logic [CSR_ADDR_W-1:0] csr_addr_t;
  typedef logic [CSR_DATA_W-1:0] csr_data_t;
  typedef logic [CSR_DATA_W/8-1:0] csr_strb_t;

  // Words, 16-byte rows and blocks of 128 bytes within the window
  // A register is a whole word, so address bits 1:0 are ignored.
  localparam int WORD_LSB = 2;
  localparam int ROW_LSB = 4;
  localparam int BLOCK_W = 5;
  localparam int BLOCK_LSB = 7;
  localparam int ROW_W = BLOCK_LSB - ROW_LSB;
  localparam int BLOCK_WORD_W = BLOCK_LSB - WORD_LSB;
  typedef logic [CSR_ADDR_W-1:WORD_LSB] csr_word_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BLOCK_WORD_W-1:0] block_word_t;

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
  localparam csr_addr_t OFFSET_LIMIT_MAP = 12'h160;
  localparam csr_addr_t OFFSET_THRESH = 12'h200;

  // Scrub, injection and the corrected and scrub logs, in a block of their own
  // The block sits clear of bank 1's THRESH at 0x600 to 0x67C.
  localparam csr_addr_t OFFSET_ECC = 12'h700;
  localparam csr_addr_t OFFSET_SCRUB_CTRL = OFFSET_ECC + 12'h000;
  localparam csr_addr_t OFFSET_SCRUB_STATUS = OFFSET_ECC + 12'h004;
  localparam csr_addr_t OFFSET_SCRUB_POSITION = OFFSET_ECC + 12'h008;
  localparam csr_addr_t OFFSET_SCRUB_SWEEPS = OFFSET_ECC + 12'h010;
  localparam csr_addr_t OFFSET_ECC_INJECT_WHERE = OFFSET_ECC + 12'h020;
  localparam csr_addr_t OFFSET_ECC_INJECT_BITS = OFFSET_ECC + 12'h024;
  localparam csr_addr_t OFFSET_ECC_INJECT_CTRL = OFFSET_ECC + 12'h028;
  localparam csr_addr_t OFFSET_ECC_INJECT_STATUS = OFFSET_ECC + 12'h02C;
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
  localparam hist_word_t HIST_WORD_STATUS = 
      hist_word_t'((OFFSET_HIST_STATUS - OFFSET_HIST) >> WORD_LSB);
  localparam hist_word_t HIST_WORD_EVENTS = 
      hist_word_t'((OFFSET_HIST_EVENTS - OFFSET_HIST) >> WORD_LSB);
  localparam hist_word_t HIST_WORD_BIN = hist_word_t'((OFFSET_HIST_BIN - OFFSET_HIST) >> WORD_LSB);

  // Trigger limits, one word per bucket in each array
  localparam csr_addr_t OFFSET_LIMIT = 12'hA00;
  localparam csr_addr_t OFFSET_LIMIT_CTRL = OFFSET_LIMIT + 12'h000;
  localparam csr_addr_t OFFSET_LIMIT_PERIOD = OFFSET_LIMIT + 12'h020;
  localparam csr_addr_t OFFSET_LIMIT_BURST = OFFSET_LIMIT + 12'h040;
  localparam csr_addr_t OFFSET_LIMIT_LEVEL = OFFSET_LIMIT + 12'h060;

  // Second sensor channel
  localparam csr_addr_t OFFSET_CH2 = 12'hB00;
  localparam csr_addr_t OFFSET_CH2_CTRL = OFFSET_CH2 + 12'h000;
  localparam csr_addr_t OFFSET_CH2_TOL_X = OFFSET_CH2 + 12'h004;
  localparam csr_addr_t OFFSET_CH2_TOL_Y = OFFSET_CH2 + 12'h008;
  localparam csr_addr_t OFFSET_CH2_AGE = OFFSET_CH2 + 12'h00C;
  localparam csr_addr_t OFFSET_CH2_STATUS = OFFSET_CH2 + 12'h010;

  // Decision registers of bank b sit b x BANK_OFFSET above those of bank 0
  localparam csr_addr_t BANK_OFFSET = 12'h400;
  localparam int BANK_BIT = 10;

  // Blocks of 128 bytes within the window
  localparam block_t BLOCK_MISC = OFFSET_ID[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_COUNT = OFFSET_COUNT[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_DECISION = OFFSET_CLASS_EN[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_THRESH = OFFSET_THRESH[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_ECC = OFFSET_ECC[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_FENCE = OFFSET_FENCE_CTRL[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_LIMIT = OFFSET_LIMIT[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_CH2 = OFFSET_CH2[BLOCK_LSB+:BLOCK_W];
  localparam csr_addr_t OFFSET_CLASS_EN_1 = OFFSET_CLASS_EN + BANK_OFFSET;
  localparam csr_addr_t OFFSET_THRESH_1 = OFFSET_THRESH + BANK_OFFSET;
  localparam block_t BLOCK_DECISION_1 = OFFSET_CLASS_EN_1[BLOCK_LSB+:BLOCK_W];
  localparam block_t BLOCK_THRESH_1 = OFFSET_THRESH_1[BLOCK_LSB+:BLOCK_W];
  localparam row_t ROW_CLASS_EN = OFFSET_CLASS_EN[ROW_LSB+:ROW_W];
  localparam row_t ROW_CODE = OFFSET_CODE[ROW_LSB+:ROW_W];
  localparam row_t ROW_LIMIT_MAP = OFFSET_LIMIT_MAP[ROW_LSB+:ROW_W];

  // Fixed values
  localparam int ADDR_HI_W = AXI_ADDR_W - CSR_DATA_W;

  // Counter table
  localparam int COUNTER_W = 32;
  localparam int NUM_COUNTERS = 24;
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
  localparam int COUNT_LIMIT = 10;
  localparam int COUNT_CH2_MATCHED = COUNT_LIMIT + NUM_BUCKETS;
  localparam int COUNT_CH2_MISSED = COUNT_CH2_MATCHED + 1;
  localparam int COUNT_CH2_EXPIRED = COUNT_CH2_MATCHED + 2;
  localparam int COUNT_CH2_DISCARDED = COUNT_CH2_MATCHED + 3;
  localparam int COUNT_CH2_DROPPED = COUNT_CH2_MATCHED + 4;
  localparam int COUNT_CH2_FRAMING = COUNT_CH2_MATCHED + 5;

  // Every counter saturates but ACCEPTED, REC_SENT and CH2_MATCHED, which wrap
  localparam logic [NUM_COUNTERS-1:0] COUNTER_SATURATES =
      ~((NUM_COUNTERS'(1) << COUNT_ACCEPTED) | (NUM_COUNTERS'(1) << COUNT_REC_SENT) |
        (NUM_COUNTERS'(1) << COUNT_CH2_MATCHED));

  // Counter steps: one count a cycle, up to one per engine and bank for the scrub counters, and
  // up to a whole record buffer for CH2_EXPIRED
  localparam int SCRUB_SOURCES = NUM_ENGINES * NUM_BANKS;
  localparam int SCRUB_STEP_W = $clog2(SCRUB_SOURCES + 1);
  localparam int COUNT_STEP_W = $bits(ch2_count_t);
  typedef logic [COUNT_STEP_W-1:0] count_step_t;

  // Field positions, and the widths of fields over one bit
  localparam int VERSION_MINOR = 0;
  localparam int VERSION_MINOR_W = 16;
  localparam int VERSION_MAJOR = 16;
  localparam int VERSION_MAJOR_W = 16;
  localparam csr_data_t VERSION_VALUE = (csr_data_t'(VERSION_MAJOR_W'(1)) << VERSION_MAJOR) |
      (csr_data_t'(VERSION_MINOR_W'(6)) << VERSION_MINOR);
  localparam int GEOMETRY_LANES = 0;
  localparam int GEOMETRY_LANES_W = 8;
  localparam int GEOMETRY_SLOTS = 8;
  localparam int GEOMETRY_SLOTS_W = 8;
  localparam int GEOMETRY_DEPTH = 16;
  localparam int GEOMETRY_DEPTH_W = 8;
  localparam int GEOMETRY_CLASSES = 24;
  localparam int GEOMETRY_CLASSES_W = 4;
  localparam int GEOMETRY_REGIONS = 28;
  localparam int GEOMETRY_REGIONS_W = 4;
  localparam int LATENCY_L = 0;
  localparam int LATENCY_L_W = 8;
  localparam int CTRL_HOLD = 0;
  localparam int STATUS_MODEL_VALID = 0;
  localparam int STATUS_LOAD_BUSY = 1;
  localparam int STATUS_INGEST_CLOSED = 2;
  localparam int STATUS_ACTIVE_BANK = 3;
  localparam int STATUS_BANK_VALID = 4;
  localparam int STATUS_BANK_VALID_W = NUM_BANKS;
  localparam int LOAD_ADDR_HI_ADDRESS = 0;
  localparam int LOAD_ADDR_HI_ADDRESS_W = ADDR_HI_W;
  localparam int LOAD_CTRL_START = 0;
  localparam int LOAD_CTRL_SHADOW = 1;
  localparam int LOAD_STATUS_ERR_CODE = 0;
  localparam int LOAD_STATUS_ERR_CODE_W = $bits(load_error_e);
  localparam int LOAD_STATUS_DONE = 8;
  localparam int LOAD_STATUS_ERROR = 9;
  localparam int LOAD_STATUS_BANK = 12;
  localparam int LOAD_STATUS_START_IGNORED = 16;
  localparam int LOAD_STATUS_RB_FAIL = 20;
  localparam int LOAD_STATUS_RB_FAIL_W = NUM_ENGINES;
  localparam int IRQ_CAUSES = 0;
  localparam int IRQ_CAUSES_W = NUM_IRQ;
  localparam int LOG_STATUS_VALID = 0;
  localparam int LOG_STATUS_OVERFLOW = 1;
  localparam int LOG_STATUS_UE = 2;
  localparam int LOG_STATUS_SYNDROME = 8;
  localparam int LOG_STATUS_SYNDROME_W = ECC_CHECK_W;
  localparam int SWAP_CTRL_ARM = 0;
  localparam int SWAP_CTRL_CANCEL = 1;
  localparam int SWAP_STATUS_ARMED = 0;
  localparam int SWAP_STATUS_DONE = 1;
  localparam int SWAP_STATUS_REFUSED = 2;
  localparam int CLASS_EN_ENABLE = 0;
  localparam int CLASS_EN_ENABLE_W = NUM_CLASSES;
  localparam int THRESH_VALUE = 0;
  localparam int THRESH_VALUE_W = SCORE_W;
  localparam int SCRUB_CTRL_ENABLE = 0;
  localparam int SCRUB_CTRL_INTERVAL = 16;
  localparam int SCRUB_CTRL_INTERVAL_W = SCRUB_INTERVAL_W;
  localparam int SCRUB_STATUS_BANK_UE = 0;
  localparam int SCRUB_STATUS_BANK_UE_W = NUM_BANKS;
  localparam int ECC_INJECT_BITS_FIRST = 0;
  localparam int ECC_INJECT_BITS_SECOND = 8;
  localparam int ECC_INJECT_BITS_TWO = 16;
  localparam int ECC_INJECT_CTRL_GO = 0;
  localparam int ECC_INJECT_CTRL_CANCEL = 1;
  localparam int ECC_INJECT_STATUS_STATE = 0;
  localparam int FENCE_CTRL_FENCE = 0;
  localparam int FENCE_CTRL_FENCE_W = NUM_ENGINES;
  localparam int FENCE_CTRL_AUTO = 8;
  localparam int FENCE_STATUS_FENCED = 0;
  localparam int FENCE_STATUS_FENCED_W = NUM_ENGINES;
  localparam int FENCE_STATUS_BUSY = 2;
  localparam int FENCE_STATUS_BUSY_W = NUM_ENGINES;
  localparam int FENCE_STATUS_HALF_RATE = 4;
  localparam int FENCE_STATUS_REFUSED = 8;
  localparam int FENCE_STATUS_AUTO_FENCED = 9;
  localparam int FENCE_STATUS_AUTO_ENGINE = 12;
  localparam int COPY_STATUS_COPY_VALID = 0;
  localparam int COPY_STATUS_COPY_VALID_W = NUM_ENGINES * NUM_BANKS;
  localparam int COPY_STATUS_BANK_UE = 8;
  localparam int COPY_STATUS_BANK_UE_W = NUM_ENGINES * NUM_BANKS;

  // Fields of the WHERE registers
  localparam int WHERE_ENGINE = 0;
  localparam int WHERE_BANK = 1;
  localparam int WHERE_LANE = 8;
  localparam int WHERE_LANE_W = LANE_W;
  localparam int WHERE_MEMORY = 16;
  localparam int WHERE_MEMORY_W = MEMORY_W;
  localparam int WHERE_ADDRESS = 20;
  localparam int WHERE_ADDRESS_W = LEAF_ADDR_W;

  // Per-bank fields of SCRUB_POSITION and SCRUB_SWEEPS, bank b at b x SCRUB_BANK_FIELD
  localparam int SCRUB_BANK_FIELD = 16;
  localparam int SCRUB_POSITION_W = LEAF_ADDR_W;

  // Class c of CODE and LIMIT_MAP at c x the field's width
  localparam int CODE_FIELD_W = CODE_W;
  localparam int LIMIT_MAP_FIELD_W = $bits(limit_target_t);
  localparam int LIMIT_MAP_BUCKET = 0;
  localparam int LIMIT_MAP_BUCKET_W = BUCKET_W;
  localparam int LIMIT_MAP_NONE = BUCKET_W;
  localparam csr_data_t LIMIT_MAP_RESET = csr_data_t'(limit_map_reset());

  // Trigger limit and second channel fields
  localparam int LIMIT_CTRL_ENABLE = 0;
  localparam int LIMIT_CTRL_ENABLE_W = NUM_BUCKETS;
  localparam int LIMIT_PERIOD_VALUE = 0;
  localparam int LIMIT_PERIOD_VALUE_W = LIMIT_PERIOD_W;
  localparam int LIMIT_BURST_VALUE = 0;
  localparam int LIMIT_BURST_VALUE_W = LIMIT_BURST_W;
  localparam int LIMIT_LEVEL_VALUE = 0;
  localparam int LIMIT_LEVEL_VALUE_W = LIMIT_BURST_W;
  localparam int CH2_CTRL_ENABLE = 0;
  localparam int CH2_CTRL_BEAT = 8;
  localparam int CH2_CTRL_BEAT_W = BEAT_W;
  localparam int CH2_TOL_VALUE = 0;
  localparam int CH2_TOL_VALUE_W = CH2_AXIS_W;
  localparam int CH2_AGE_VALUE = 0;
  localparam int CH2_AGE_VALUE_W = CH2_AGE_W;
  localparam int CH2_STATUS_ENTRIES = 0;
  localparam int CH2_STATUS_ENTRIES_W = $bits(ch2_count_t);

  // Highest BEAT, the first of the last two beats of an event
  localparam logic [BEAT_W-1:0] CH2_BEAT_LAST = BEAT_W'(CH2_LAST_BEAT_INDEX);

  // Bit positions of a stored word named by ECC_INJECT_BITS
  localparam int BIT_POSITION_W = 5;
  typedef logic [BIT_POSITION_W-1:0] bit_position_t;

  localparam int ECC_INJECT_BITS_FIRST_W = BIT_POSITION_W;
  localparam int ECC_INJECT_BITS_SECOND_W = BIT_POSITION_W;

  // Injection states of ECC_INJECT_STATUS
  typedef enum logic [2:0] {
    INJECT_IDLE    = 3'd0,
    INJECT_PENDING = 3'd1,
    INJECT_DONE    = 3'd2,
    INJECT_REFUSED = 3'd3,
    INJECT_ABORTED = 3'd4
  } inject_state_e;

  localparam int ECC_INJECT_STATUS_STATE_W = $bits(inject_state_e);

  // Register groups, each served by its own copies of the bus controls
  localparam int NUM_GROUPS = 7;
  localparam int GROUP_CONTROL = 0;
  localparam int GROUP_DECISION = 1;
  localparam int GROUP_COUNTERS = 2;
  localparam int GROUP_LOGS = 3;
  localparam int GROUP_SCRUB = 4;
  localparam int GROUP_LIMIT = 5;
  localparam int GROUP_CH2 = 6;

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

  // Count the engines and banks that report in one cycle
  function automatic logic [SCRUB_STEP_W-1:0] count_ones(input engine_banks_t pulses);
    logic [SCRUB_STEP_W-1:0] total;
    total = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        total += SCRUB_STEP_W'(pulses[engine][bank]);
      end
    end
    return total;
  endfunction

  // Byte strobe that enables a field at a bit position
  function automatic int field_byte(input int position);
    return position / 8;
  endfunction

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

  // Match one of a number of consecutive words from a base offset
  function automatic logic is_array_word(input csr_addr_t address, input csr_addr_t base,
                                         input int words);
    logic match;
    match = 1'b0;
    for (int index = 0; index < words; index++) begin
      match |= (address == base + csr_addr_t'(4 * index));
    end
    return match;
  endfunction

  // Match one word per engine from a base offset
  function automatic logic is_engine_word(input csr_addr_t address, input csr_addr_t base);
    return is_array_word(address, base, NUM_ENGINES);
  endfunction

  // Decode the scrub and error-correction block
  function automatic logic is_ecc(input csr_addr_t address);
    case (address)
      OFFSET_SCRUB_CTRL, OFFSET_SCRUB_STATUS, OFFSET_ECC_INJECT_WHERE, OFFSET_ECC_INJECT_BITS,
          OFFSET_ECC_INJECT_CTRL, OFFSET_ECC_INJECT_STATUS, OFFSET_CE_STATUS, OFFSET_CE_WHERE,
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

  // Decode the trigger limit block: the enables, and a word per bucket in each array
  function automatic logic is_limit(input csr_addr_t address);
    return (address == OFFSET_LIMIT_CTRL) ||
      is_array_word(address, OFFSET_LIMIT_PERIOD, NUM_BUCKETS) ||
      is_array_word(address, OFFSET_LIMIT_BURST, NUM_BUCKETS) ||
      is_array_word(address, OFFSET_LIMIT_LEVEL, NUM_BUCKETS);
  endfunction

  // Decode the second channel block
  function automatic logic is_ch2(input csr_addr_t address);
    case (address)
      OFFSET_CH2_CTRL, OFFSET_CH2_TOL_X, OFFSET_CH2_TOL_Y, OFFSET_CH2_AGE, OFFSET_CH2_STATUS:
      is_ch2 = 1'b1;
      default: is_ch2 = 1'b0;
    endcase
  endfunction

  // Decode the histogram window by word: its settings, status and count, and the bins of a page
  function automatic logic is_hist(input csr_word_t word_address);
    hist_word_t word;
    word = word_address[WORD_LSB+:HIST_REG_ADDR_W];
    return (word_address[CSR_ADDR_W-1:HIST_WINDOW_LSB] ==
            OFFSET_HIST[CSR_ADDR_W-1:HIST_WINDOW_LSB]) &&
        ((word < hist_word_t'(HIST_SETTINGS_WORDS)) || (word >= HIST_WORD_BIN));
  endfunction

  // Decode the writable histogram registers, the ones the unit takes writes for
  function automatic logic is_hist_writable(input csr_word_t word_address);
    hist_word_t word;
    word = word_address[WORD_LSB+:HIST_REG_ADDR_W];
    return is_hist(
      word_address
    ) && (word < hist_word_t'(HIST_SETTINGS_WORDS)) && (word != HIST_WORD_STATUS) &&
      (word != HIST_WORD_EVENTS);
  endfunction

  // Decode the decision registers of either bank, by 16-byte row
  function automatic logic is_decision(input logic [CSR_ADDR_W-1:ROW_LSB] row_address);
    block_t block;
    row_t   row;
    block = row_address[BLOCK_LSB+:BLOCK_W];
    row   = row_address[ROW_LSB+:ROW_W];
    case (block)
      BLOCK_DECISION, BLOCK_DECISION_1:
      is_decision = (row == ROW_CLASS_EN) || (row == ROW_CODE) || (row == ROW_LIMIT_MAP);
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
      BLOCK_COUNT: is_mapped = address[WORD_LSB+:BLOCK_WORD_W] < block_word_t'(NUM_COUNTERS);
      BLOCK_ECC: is_mapped = is_ecc(address);
      BLOCK_FENCE: is_mapped = is_fence(address);
      BLOCK_LIMIT: is_mapped = is_limit(address);
      BLOCK_CH2: is_mapped = is_ch2(address);
      default:
      is_mapped = is_hist(address[CSR_ADDR_W-1:WORD_LSB]) ||
        is_decision(address[CSR_ADDR_W-1:ROW_LSB]);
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
    word[WHERE_LANE+:WHERE_LANE_W] = lane;
    word[WHERE_MEMORY+:WHERE_MEMORY_W] = memory;
    word[WHERE_ADDRESS+:WHERE_ADDRESS_W] = address;
    return word;
  endfunction

endpackage
