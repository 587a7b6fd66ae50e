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

  // Arithmetic widths
  localparam int THRESHOLD_W = 16;
  localparam int LEAF_W = 16;
  localparam int LANE_SUM_W = 24;
  localparam int SCORE_W = 25;
  localparam int SCORE_SUM_W = 30;
  localparam int SCORE_MAX = (1 << (SCORE_W - 1)) - 1;
  localparam int SCORE_MIN = -(1 << (SCORE_W - 1));

  // Memory geometry
  localparam int NODE_W = 24;
  localparam int LEAF_WORD_W = 17;
  localparam int NODE_ADDR_W = SLOT_W + DEPTH - 1;
  localparam int LEAF_ADDR_W = SLOT_W + DEPTH;
  localparam int LEAF_WORDS = NUM_SLOTS << DEPTH;
  localparam int NODE_WORDS_TOTAL = NUM_SLOTS * ((1 << DEPTH) - 1);
  localparam int MEMORY_W = 3;
  localparam int MEMORY_LEAF = 7;
  localparam int MODEL_RAM_FLOP_LIMIT = 1024;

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

  // Metadata queue
  localparam int META_QUEUE_DEPTH = 16;

  // Stage counts, in cycles
  localparam int INGEST_STAGES = 1;
  localparam int ISSUE_STAGES = 2;
  localparam int LEVEL_STAGES = 5;
  localparam int LEAF_STAGES = 5;
  localparam int REDUCE_STAGES = 7;
  localparam int MERGE_STAGES = 1;
  localparam int DECIDE_STAGES = 6;
  localparam int ENGINE_STAGES = ISSUE_STAGES + (NUM_SLOTS - 1) + DEPTH * LEVEL_STAGES
      + LEAF_STAGES + REDUCE_STAGES;
  localparam int LATENCY = INGEST_STAGES + ENGINE_STAGES + MERGE_STAGES + DECIDE_STAGES;
  localparam int LATENCY_LIMIT = 80;

  // Model image
  localparam logic [31:0] IMAGE_MAGIC = 32'h4F50_4842;
  localparam logic [7:0] IMAGE_VERSION = 8'd1;
  localparam int BIAS_FIELD_W = 32;
  localparam int BIAS_BEATS = NUM_REGIONS * NUM_CLASSES * BIAS_FIELD_W / AXI_DATA_W;

  function automatic int node_vector_beats(input int lanes);
    return (lanes * NODE_W + AXI_DATA_W - 1) / AXI_DATA_W;
  endfunction

  function automatic int leaf_vector_beats(input int lanes);
    return (lanes * LEAF_W + AXI_DATA_W - 1) / AXI_DATA_W;
  endfunction

  function automatic int image_beats(input int lanes);
    return 1 + BIAS_BEATS + lanes + NODE_WORDS_TOTAL * node_vector_beats(lanes) +
      LEAF_WORDS * leaf_vector_beats(lanes) + 1;
  endfunction

  function automatic int load_data_width(input int lanes);
    return (lanes * NODE_W > AXI_DATA_W) ? lanes * NODE_W : AXI_DATA_W;
  endfunction

  function automatic int image_bursts(input int lanes);
    return (image_beats(lanes) + AXI_BURST_BEATS - 1) / AXI_BURST_BEATS;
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
  typedef logic [LANE_W-1:0] lane_index_t;
  typedef logic [MEMORY_W-1:0] memory_t;
  typedef logic [LEAF_ADDR_W-1:0] model_addr_t;
  typedef logic signed [LANE_SUM_W-1:0] lane_sum_t;
  typedef logic signed [SCORE_W-1:0] score_t;
  typedef lane_sum_t [NUM_CLASSES-1:0] lane_sums_t;
  typedef score_t [NUM_CLASSES-1:0] scores_t;

  typedef struct packed {
    logic invalid;
    feature_value_t value;
  } feature_t;

  typedef struct packed {
    logic parity;
    logic default_left;
    feature_index_t feature;
    logic signed [THRESHOLD_W-1:0] threshold;
  } node_word_t;

  typedef struct packed {
    logic parity;
    logic signed [LEAF_W-1:0] value;
  } leaf_word_t;

  typedef struct packed {
    class_t class_index;
    region_t model;
    logic enable;
  } slot_tag_t;

  // Event metadata from ingest to merge
  typedef struct packed {
    logic engine;
    bank_t bank;
    region_t region;
    coord_t coord;
    seq_t seq;
  } event_meta_t;

  // Engine result at the merge
  typedef struct packed {
    logic parity_error;
    bank_t bank;
    region_t region;
    seq_t seq;
    scores_t scores;
  } engine_result_t;

  // Merged event into decide
  typedef struct packed {
    logic parity_error;
    event_meta_t meta;
    scores_t scores;
  } merged_event_t;

  // Decision, also the record payload
  typedef struct packed {
    logic parity_error;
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

  // Parity error report for the log
  typedef struct packed {
    logic engine;
    bank_t bank;
    lane_index_t lane;
    memory_t memory;
    model_addr_t address;
    seq_t seq;
  } parity_report_t;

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
    LOAD_ERR_PARITY = 4'd6,
    LOAD_ERR_MISALIGNED = 4'd7
  } load_error_e;

  // Interrupt causes
  localparam int IRQ_LOAD_DONE = 0;
  localparam int IRQ_LOAD_ERR = 1;
  localparam int IRQ_PARITY = 2;
  localparam int IRQ_REC_DROP = 3;
  localparam int IRQ_OVERRUN = 4;
  localparam int IRQ_FRAMING = 5;
  localparam int IRQ_REJECT = 6;
  localparam int IRQ_SWAP_DONE = 7;
  localparam int IRQ_SWAP_ERR = 8;
  localparam int NUM_IRQ = 9;

  // Parity helpers
  function automatic node_word_t node_with_parity(input node_word_t word);
    node_word_t result;
    result = word;
    result.parity = ^word[NODE_W-2:0];
    return result;
  endfunction

  function automatic leaf_word_t leaf_with_parity(input logic signed [LEAF_W-1:0] value);
    leaf_word_t result;
    result.value  = value;
    result.parity = ^value;
    return result;
  endfunction

endpackage
