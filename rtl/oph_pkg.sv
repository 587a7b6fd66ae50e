// Ophiuroid-BDT package

package oph_pkg;

  // Block sizes
  localparam int NUM_ENGINES = 2;
  localparam int NUM_LANES_FULL = 32;
  // The reduced count sizes the layout run and the short tests, not the RTL
  /* verilator lint_off UNUSEDPARAM */
  localparam int NUM_LANES_REDUCED = 2;
  /* verilator lint_on UNUSEDPARAM */
  localparam int MAX_LANES = 32;
  localparam int LANE_W = 5;
  localparam int NUM_FEATURES = 64;
  localparam int FEATURE_W = 16;
  localparam int FEATURE_INDEX_W = 6;
  localparam int BEATS_PER_EVENT = 8;
  localparam int BEAT_W = 3;
  localparam int FEATURES_PER_BEAT = 8;
  localparam int EVENT_SLOT_CYCLES = 8;
  localparam int NUM_SLOTS = 16;
  localparam int SLOT_W = 4;
  localparam int DEPTH = 7;
  localparam int LEVEL_W = 3;
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_W = 3;
  localparam int NUM_REGIONS = 4;
  localparam int REGION_W = 2;
  localparam int CODE_W = 4;
  localparam int SEQ_W = 32;
  localparam int COORD_W = 48;

  // Model banks
  localparam int NUM_BANKS = 2;
  localparam int INFLIGHT_W = 5;

  // Engine fencing: fewest cycles from a last beat to the next first beat at half rate, and
  // the registered copies of each engine's start, one per slice of its issue select
  localparam int HALF_RATE_GAP = 9;
  localparam int START_COPIES = 5;

  // Arithmetic widths
  localparam int THRESHOLD_W = 16;
  localparam int LEAF_W = 16;
  localparam int LANE_SUM_W = 24;
  localparam int SCORE_W = 25;
  localparam int SCORE_SUM_W = 30;
  localparam int SCORE_MAX = (1 << (SCORE_W - 1)) - 1;
  localparam int SCORE_MIN = -(1 << (SCORE_W - 1));

  // Error-correcting code, six check bits on every model word
  localparam int ECC_CHECK_W = 6;
  localparam int ECC_DATA_MAX_W = 23;
  localparam int NODE_DATA_W = 23;

  // Memory geometry
  localparam int NODE_W = NODE_DATA_W + ECC_CHECK_W;
  localparam int LEAF_WORD_W = LEAF_W + ECC_CHECK_W;
  localparam int IMAGE_NODE_W = 24;
  localparam int NODE_ADDR_W = SLOT_W + DEPTH - 1;
  localparam int LEAF_ADDR_W = SLOT_W + DEPTH;
  localparam int LEAF_WORDS = NUM_SLOTS << DEPTH;
  localparam int NODE_WORDS_TOTAL = NUM_SLOTS * ((1 << DEPTH) - 1);
  localparam int MEMORY_W = 3;
  localparam int MEMORY_LEAF = 7;
  localparam int MODEL_RAM_FLOP_LIMIT = 1024;
  localparam int NUM_MEMORIES = DEPTH + 1;

  // Scrub
  localparam int SCRUB_POSITIONS = LEAF_WORDS;
  localparam int SCRUB_INTERVAL_W = 16;
  localparam int SCRUB_SWEEPS_W = 16;
  localparam int WRITEBACK_DEPTH = 2;
  // Cycles from a scrub or injection command at a lane's inputs to its finding at the lane's outputs
  localparam int SCRUB_LANE_LATENCY = 4;

  // Feature stream
  localparam int AXIS_DATA_W = 128;
  localparam int FEAT_USER_W = 58;
  localparam int USER_INVALID_LSB = 0;
  localparam int USER_REGION_LSB = 8;
  localparam int USER_COORD_LSB = 10;

  // DRAM read master
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int AXI_BURST_BEATS = 16;
  localparam int AXI_MAX_OUTSTANDING = 32;
  localparam int LOAD_ALIGN_BITS = 8;

  // Register interface
  localparam int CSR_ADDR_W = 12;
  localparam int CSR_DATA_W = 32;

  // Record stream and FIFO
  localparam int RECORD_BEATS = 3;
  localparam int RECORD_FIFO_BEATS = 128;
  // Record capacity is stated for software and the testbench
  /* verilator lint_off UNUSEDPARAM */
  localparam int RECORD_FIFO_RECORDS = RECORD_FIFO_BEATS / RECORD_BEATS;
  /* verilator lint_on UNUSEDPARAM */

  // Score histograms: per region and class, 64 bins of 32-bit counts, one memory per class
  localparam int HIST_BINS = 64;
  localparam int HIST_BIN_W = 6;
  localparam int HIST_COUNT_W = 32;
  localparam int HIST_SHIFT_W = 5;
  localparam int HIST_SHIFT_MAX = 24;
  localparam int HIST_WORDS = NUM_REGIONS * HIST_BINS;
  localparam int HIST_WORD_ADDR_W = REGION_W + HIST_BIN_W;
  localparam int HIST_CLEAR_CYCLES = HIST_WORDS;
  // Word address within the histogram register window at 0x800 to 0x9FC
  localparam int HIST_REG_ADDR_W = 7;
  localparam int HIST_REG_CTRL = 0;
  localparam int HIST_REG_STATUS = 1;
  localparam int HIST_REG_EVENTS = 2;
  localparam int HIST_REG_PAGE = 3;
  localparam int HIST_REG_BASE = 4;
  localparam int HIST_REG_SHIFT = 8;
  localparam int HIST_REG_BIN = 64;
  // HIST_CTRL fields and the reset value of BANKS
  localparam int HIST_CTRL_ENABLE = 0;
  localparam int HIST_CTRL_MODE = 1;
  localparam int HIST_CTRL_BANKS = 4;
  localparam int HIST_CTRL_CLEAR = 8;
  localparam logic [NUM_BANKS-1:0] HIST_BANKS_RESET = '1;
  // Cycles from an event's trigger to the last write of its updates
  localparam int HIST_UPDATE_CYCLES = 7;

  // Trigger limits: eight token buckets, each mapped from a class by the decision registers
  localparam int NUM_BUCKETS = 8;
  localparam int BUCKET_W = 3;
  localparam int LIMIT_PERIOD_W = 32;
  localparam int LIMIT_BURST_W = 16;

  // Second sensor channel: two-beat records of 16 features, held in a buffer of 32 entries
  localparam int CH2_ENTRIES = 32;
  localparam int CH2_ENTRY_W = 5;
  localparam int CH2_BEATS = 2;
  localparam int CH2_FEATURES = CH2_BEATS * FEATURES_PER_BEAT;
  localparam int CH2_AXIS_W = 24;
  localparam int CH2_AGE_W = 16;
  localparam logic [CH2_AGE_W-1:0] CH2_AGE_RESET = '1;
  localparam int CH2_LAST_BEAT_INDEX = BEATS_PER_EVENT - CH2_BEATS;
  // Copies of ENABLE and CH2_AGE, each serving the expiry compares of eight entries
  localparam int CH2_SETTING_COPIES = 4;

  // Metadata queue
  localparam int META_QUEUE_DEPTH = 16;

  // Stage counts, in cycles
  localparam int INGEST_STAGES = 1;
  localparam int ISSUE_STAGES = 1;
  // Register levels of the trees from an engine to its lanes and back, the same at every
  // lane count: four lanes per last register and eight registers per register above
  localparam int DIST_STAGES = 2;
  localparam int COLLECT_STAGES = 2;
  localparam int LEVEL_STAGES = 5;
  localparam int LEAF_STAGES = 5;
  localparam int REDUCE_STAGES = 7;
  localparam int MERGE_STAGES = 1;
  localparam int DECIDE_STAGES = 6;
  localparam int LIMIT_STAGES = 1;
  localparam int ENGINE_STAGES = ISSUE_STAGES + DIST_STAGES + (NUM_SLOTS - 1)
      + DEPTH * LEVEL_STAGES + LEAF_STAGES + REDUCE_STAGES;
  localparam int LATENCY = INGEST_STAGES + ENGINE_STAGES + MERGE_STAGES + DECIDE_STAGES
      + LIMIT_STAGES;
  localparam int LATENCY_LIMIT = 80;
  // Cycles from a scrub command leaving the scrubber to its finding at the scrubber's input
  localparam int SCRUB_RESULT_LATENCY = DIST_STAGES + SCRUB_LANE_LATENCY + COLLECT_STAGES;
  // Cycles from a scrub command leaving the scrubber to the write-back flag at the scrubber's
  // input that shows the queue entry or the flush of that command
  localparam int SCRUB_BUSY_LATENCY = DIST_STAGES + SCRUB_LANE_LATENCY + COLLECT_STAGES;

  // Model image
  localparam logic [31:0] IMAGE_MAGIC = 32'h4F50_4842;
  localparam logic [7:0] IMAGE_VERSION = 8'd1;
  localparam int BIAS_FIELD_W = 32;
  localparam int BIAS_BEATS = NUM_REGIONS * NUM_CLASSES * BIAS_FIELD_W / AXI_DATA_W;

  function automatic int node_vector_beats(input int lanes);
    return (lanes * IMAGE_NODE_W + AXI_DATA_W - 1) / AXI_DATA_W;
  endfunction

  function automatic int leaf_vector_beats(input int lanes);
    return (lanes * LEAF_W + AXI_DATA_W - 1) / AXI_DATA_W;
  endfunction

  function automatic int image_beats(input int lanes);
    return 1 + BIAS_BEATS + lanes + NODE_WORDS_TOTAL * node_vector_beats(lanes) +
      LEAF_WORDS * leaf_vector_beats(lanes) + 1;
  endfunction

  function automatic int load_data_width(input int lanes);
    return (lanes * IMAGE_NODE_W > AXI_DATA_W) ? lanes * IMAGE_NODE_W : AXI_DATA_W;
  endfunction

  function automatic int image_bursts(input int lanes);
    return (image_beats(lanes) + AXI_BURST_BEATS - 1) / AXI_BURST_BEATS;
  endfunction

  // Lanes below one register of a registered tree, height 1 being the registers next to the
  // lanes. Heights past the root of the tree hold one register each.
  function automatic int tree_span(input int height, input int lanes, input int lane_width,
                                   input int width);
    int below;
    below = lane_width;
    for (int h = 1; h < height; h++) begin
      if (below < lanes) begin
        below = below * width;
      end
    end
    return below;
  endfunction

  function automatic int tree_nodes(input int height, input int lanes, input int lane_width,
                                    input int width);
    return (lanes + tree_span(height, lanes, lane_width, width) - 1) /
      tree_span(height, lanes, lane_width, width);
  endfunction

  // Header fields of beat 0
  typedef struct packed {
    logic [15:0] reserved;
    logic [31:0] beats;
    logic [7:0]  regions;
    logic [7:0]  classes;
    logic [7:0]  depth;
    logic [7:0]  slots;
    logic [7:0]  lanes;
    logic [7:0]  version;
    logic [31:0] magic;
  } image_header_t;

  // Basic types
  typedef logic signed [FEATURE_W-1:0] feature_value_t;
  typedef logic [FEATURE_INDEX_W-1:0] feature_index_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [REGION_W-1:0] region_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [COORD_W-1:0] coord_t;
  typedef logic bank_t;
  typedef logic [NUM_ENGINES-1:0] engine_mask_t;
  typedef logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] engine_banks_t;
  typedef logic [LANE_W-1:0] lane_index_t;
  typedef logic [MEMORY_W-1:0] memory_t;
  typedef logic [LEAF_ADDR_W-1:0] model_addr_t;
  typedef logic signed [LANE_SUM_W-1:0] lane_sum_t;
  typedef logic signed [SCORE_W-1:0] score_t;
  typedef lane_sum_t [NUM_CLASSES-1:0] lane_sums_t;
  typedef score_t [NUM_CLASSES-1:0] scores_t;
  typedef logic [NUM_BUCKETS-1:0] bucket_mask_t;
  typedef logic [LIMIT_PERIOD_W-1:0] limit_period_t;
  typedef logic [LIMIT_BURST_W-1:0] limit_burst_t;
  typedef logic [CH2_AXIS_W-1:0] ch2_tolerance_t;
  typedef logic [CH2_AGE_W-1:0] ch2_age_t;
  typedef logic [CH2_ENTRY_W:0] ch2_count_t;

  // Bucket of a class, one LIMIT_MAP field
  typedef struct packed {
    logic none;
    logic [BUCKET_W-1:0] bucket;
  } limit_target_t;

  typedef limit_target_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] limit_maps_t;

  // Reset map, class c to bucket c in every region
  function automatic limit_target_t [NUM_CLASSES-1:0] limit_map_reset();
    limit_target_t [NUM_CLASSES-1:0] map;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      map[c].none   = 1'b0;
      map[c].bucket = BUCKET_W'(c);
    end
    return map;
  endfunction

  // Second-channel features of one record, written to two beats of a staging buffer
  typedef struct packed {
    logic [CH2_FEATURES-1:0] invalid;
    logic [CH2_BEATS*AXIS_DATA_W-1:0] data;
  } ch2_features_t;

  typedef struct packed {
    logic invalid;
    feature_value_t value;
  } feature_t;

  typedef logic [ECC_CHECK_W-1:0] ecc_check_t;
  typedef logic [ECC_DATA_MAX_W-1:0] ecc_data_t;

  typedef enum logic [1:0] {
    ECC_CLEAN = 2'd0,
    ECC_CORRECTED = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } ecc_status_e;

  typedef struct packed {
    logic default_left;
    feature_index_t feature;
    logic signed [THRESHOLD_W-1:0] threshold;
  } node_data_t;

  typedef struct packed {
    ecc_check_t check;
    node_data_t data;
  } node_word_t;

  typedef struct packed {
    ecc_check_t check;
    logic signed [LEAF_W-1:0] value;
  } leaf_word_t;

  // One bit per model memory of a lane, node levels 0 to 6 and the leaf
  typedef logic [NUM_MEMORIES-1:0] memory_mask_t;

  typedef struct packed {
    class_t class_index;
    region_t model;
    logic enable;
  } slot_tag_t;

  // Event metadata from ingest to merge
  typedef struct packed {
    logic matched;
    logic engine;
    bank_t bank;
    region_t region;
    coord_t coord;
    seq_t seq;
  } event_meta_t;

  // Engine result at the merge
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    bank_t bank;
    region_t region;
    seq_t seq;
    scores_t scores;
  } engine_result_t;

  // Merged event into decide
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    event_meta_t meta;
    scores_t scores;
  } merged_event_t;

  // Decision, also the record payload
  // Decide fills the bucket of the winning class, and the limiter the limited flag.
  typedef struct packed {
    limit_target_t target;
    logic limited;
    logic matched;
    logic corrected;
    logic uncorrectable;
    bank_t bank;
    logic pass;
    code_t code;
    score_t score;
    class_t class_index;
    region_t region;
    coord_t coord;
    seq_t seq;
    scores_t scores;
  } decision_t;

  // Walk error report for the uncorrectable and corrected logs
  typedef struct packed {
    logic engine;
    bank_t bank;
    lane_index_t lane;
    memory_t memory;
    model_addr_t address;
    ecc_check_t syndrome;
    seq_t seq;
  } ecc_report_t;

  // A lane's walk report for one tree slot: its first UE, otherwise its first CE
  typedef struct packed {
    logic uncorrectable;
    logic corrected;
    memory_t memory;
    model_addr_t address;
    ecc_check_t syndrome;
  } slot_report_t;

  // Scrub sweep command to the lanes for one bank
  typedef struct packed {
    logic node_read;
    logic [LEVEL_W-1:0] node_level;
    logic [NODE_ADDR_W-1:0] node_address;
    logic leaf_read;
    model_addr_t leaf_address;
    logic flush;
  } scrub_command_t;

  // Injection command to one lane
  typedef struct packed {
    logic read;
    logic write;
    lane_index_t lane;
    bank_t bank;
    memory_t memory;
    model_addr_t address;
    logic [NODE_W-1:0] flip;
  } inject_command_t;

  // Injection request from the registers to one engine
  typedef struct packed {
    bank_t bank;
    lane_index_t lane;
    memory_t memory;
    model_addr_t address;
    logic [NODE_W-1:0] flip;
  } inject_request_t;

  // A lane's check of the words of one scrub read
  typedef struct packed {
    ecc_status_e node_status;
    ecc_check_t node_syndrome;
    ecc_status_e leaf_status;
    ecc_check_t leaf_syndrome;
  } lane_scrub_result_t;

  // Scrub results of one bank, reduced over the lanes of an engine
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    lane_index_t lane;
    logic leaf;
    logic first_uncorrectable;
    ecc_check_t syndrome;
  } scrub_finding_t;

  // Scrub report for the scrub log
  typedef struct packed {
    logic engine;
    bank_t bank;
    lane_index_t lane;
    memory_t memory;
    model_addr_t address;
    ecc_check_t syndrome;
    logic uncorrectable;
  } scrub_report_t;

  // Loader write sections
  typedef enum logic [1:0] {
    SECTION_BIAS = 2'd0,
    SECTION_TAG  = 2'd1,
    SECTION_NODE = 2'd2,
    SECTION_LEAF = 2'd3
  } load_section_e;

  // Load error codes
  typedef enum logic [3:0] {
    LOAD_OK = 4'd0,
    LOAD_ERR_HEADER = 4'd1,
    LOAD_ERR_GEOMETRY = 4'd2,
    LOAD_ERR_READ = 4'd3,
    LOAD_ERR_CRC = 4'd4,
    LOAD_ERR_READBACK = 4'd5,
    LOAD_ERR_ECC = 4'd6,
    LOAD_ERR_MISALIGNED = 4'd7
  } load_error_e;

  // Interrupt causes
  localparam int IRQ_LOAD_DONE = 0;
  localparam int IRQ_LOAD_ERR = 1;
  localparam int IRQ_ECC_UE = 2;
  localparam int IRQ_REC_DROP = 3;
  localparam int IRQ_OVERRUN = 4;
  localparam int IRQ_FRAMING = 5;
  localparam int IRQ_REJECT = 6;
  localparam int IRQ_SWAP_DONE = 7;
  localparam int IRQ_SWAP_ERR = 8;
  localparam int IRQ_ECC_CE = 9;
  localparam int IRQ_FENCE = 10;
  localparam int IRQ_FENCE_ERR = 11;
  localparam int IRQ_LIMIT = 12;
  localparam int IRQ_CH2 = 13;
  localparam int NUM_IRQ = 14;

  // Hsiao check matrix, one odd-weight column per data bit. Leaf words use columns 0 to 15.
  // Bit j of a column is set when check bit j covers that data bit.
  localparam ecc_check_t [ECC_DATA_MAX_W-1:0] ECC_COLUMN = {
    6'h37, 6'h2F, 6'h1F,
    6'h38, 6'h34, 6'h2C, 6'h1C,
    6'h32, 6'h2A, 6'h1A, 6'h26, 6'h16, 6'h0E,
    6'h31, 6'h29, 6'h19, 6'h25, 6'h15, 6'h0D, 6'h23, 6'h13, 6'h0B, 6'h07
  };

  // Data bits covered by each check bit
  function automatic ecc_data_t [ECC_CHECK_W-1:0] ecc_rows();
    ecc_data_t [ECC_CHECK_W-1:0] rows;
    for (int j = 0; j < ECC_CHECK_W; j++) begin
      for (int i = 0; i < ECC_DATA_MAX_W; i++) begin
        rows[j][i] = ECC_COLUMN[i][j];
      end
    end
    return rows;
  endfunction

  localparam ecc_data_t [ECC_CHECK_W-1:0] ECC_ROW = ecc_rows();

  // Check bits of a data word, bits above the word's width held at 0
  function automatic ecc_check_t ecc_encode(input ecc_data_t data);
    ecc_check_t check;
    for (int j = 0; j < ECC_CHECK_W; j++) begin
      check[j] = ^(data & ECC_ROW[j]);
    end
    return check;
  endfunction

  function automatic ecc_check_t ecc_syndrome(input ecc_data_t data, input ecc_check_t check);
    return check ^ ecc_encode(data);
  endfunction

  // Data bits that a syndrome corrects, among the first data_width columns
  function automatic ecc_data_t ecc_flip_mask(input ecc_check_t syndrome, input int data_width);
    ecc_data_t mask;
    for (int i = 0; i < ECC_DATA_MAX_W; i++) begin
      mask[i] = (i < data_width) && (syndrome == ECC_COLUMN[i]);
    end
    return mask;
  endfunction

  // A one-hot syndrome names a check bit, and a data column names a data bit
  function automatic ecc_status_e ecc_classify(input ecc_check_t syndrome, input int data_width);
    if (syndrome == '0) begin
      return ECC_CLEAN;
    end
    if (((syndrome & (syndrome - 1'b1)) == '0) || (|ecc_flip_mask(syndrome, data_width))) begin
      return ECC_CORRECTED;
    end
    return ECC_UNCORRECTABLE;
  endfunction

  function automatic node_word_t node_encode(input node_data_t data);
    node_word_t word;
    word.data  = data;
    word.check = ecc_encode(ecc_data_t'(data));
    return word;
  endfunction

  function automatic leaf_word_t leaf_encode(input logic signed [LEAF_W-1:0] value);
    leaf_word_t word;
    word.value = value;
    word.check = ecc_encode({{(ECC_DATA_MAX_W - LEAF_W) {1'b0}}, value});
    return word;
  endfunction

  // Words of a memory, the seven node levels then the leaf
  function automatic int memory_words(input memory_t memory);
    return (memory == memory_t'(MEMORY_LEAF)) ? LEAF_WORDS : (NUM_SLOTS << memory);
  endfunction

endpackage
