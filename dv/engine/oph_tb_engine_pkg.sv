// Engine testbench model

package oph_tb_engine_pkg;

  import oph_pkg::*;

  localparam int LEVEL_WORDS_MAX = NUM_SLOTS << (DEPTH - 1);
  localparam int LEAVES_PER_TREE = 1 << DEPTH;
  localparam int POOL_ENTRIES = 4;
  localparam int CHECK_BITS = 6;
  localparam int NODE_BITS = 23;
  localparam int LEAF_BITS = 16;
  localparam int ECC_STATUS_CLEAN = 0;
  localparam int ECC_STATUS_CE = 1;
  localparam int ECC_STATUS_UE = 2;

  // Data bits covered by each check bit, as the specification's table lists them for node words.
  // A leaf word takes the bits below 16 of the same rows.
  localparam logic [NODE_BITS-1:0] CHECK_ROWS[CHECK_BITS] = '{
    23'b111_0000_0000_0011_1111_1111,
    23'b111_0000_1111_1100_0000_1111,
    23'b111_0111_0001_1100_0111_0001,
    23'b011_1011_0110_0101_1001_0010,
    23'b101_1101_1010_1010_1010_0100,
    23'b110_1110_1101_0011_0100_1000
  };
  localparam logic signed [LEAF_W-1:0] LEAF_FULL_POSITIVE = 16'sh7FFF;
  localparam logic signed [LEAF_W-1:0] LEAF_FULL_NEGATIVE = 16'sh8000;

  // Event as the staging port sees it
  typedef struct packed {
    logic [NUM_FEATURES-1:0][FEATURE_W-1:0] value;
    logic [NUM_FEATURES-1:0] invalid;
    region_t region;
    seq_t seq;
  } event_t;

  // Words read by one tree walk
  typedef struct packed {
    logic [DEPTH-1:0][NODE_ADDR_W-1:0] node_address;
    logic [LEAF_ADDR_W-1:0] leaf_address;
    logic [DEPTH-1:0] equal;
  } walk_t;

  // Random helpers
  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  function automatic logic signed [FEATURE_W-1:0] random_value();
    case ($urandom_range(
      9, 0
    ))
      0: return LEAF_FULL_POSITIVE;
      1: return LEAF_FULL_NEGATIVE;
      2: return 16'sd0;
      3: return -16'sd1;
      default: return FEATURE_W'($urandom);
    endcase
  endfunction

  function automatic longint random_bias();
    case ($urandom_range(
      9, 0
    ))
      0: return longint'(SCORE_MAX);
      1: return longint'(SCORE_MIN);
      2, 3, 4, 5: return longint'(random_range(-4096, 4096));
      default: return longint'($signed(SCORE_W'($urandom)));
    endcase
  endfunction

  // Image fields, with junk in the ignored bits
  function automatic logic [BIAS_FIELD_W-1:0] bias_field(input longint value,
                                                         input logic [6:0] junk);
    logic [BIAS_FIELD_W-1:0] field;
    field = BIAS_FIELD_W'(value);
    field[BIAS_FIELD_W-1:SCORE_W] = junk;
    return field;
  endfunction

  function automatic logic [7:0] tag_byte(input bit enable, input int model, input int class_index,
                                          input logic [1:0] junk);
    return {junk, 3'(class_index), 2'(model), enable};
  endfunction

  function automatic node_data_t make_node(input int feature, input int threshold,
                                           input bit default_left);
    node_data_t node;
    node.default_left = default_left;
    node.feature = feature_index_t'(feature);
    node.threshold = THRESHOLD_W'(threshold);
    return node;
  endfunction

  // Check bits of a data word, from the rows of the specification
  function automatic logic [CHECK_BITS-1:0] check_of(input logic [NODE_BITS-1:0] data);
    logic [CHECK_BITS-1:0] check;
    for (int row = 0; row < CHECK_BITS; row++) begin
      check[row] = ^(data & CHECK_ROWS[row]);
    end
    return check;
  endfunction

  // Stored words, check bits above the data
  function automatic logic [NODE_W-1:0] node_stored(input node_data_t node);
    return {check_of(NODE_BITS'(node)), NODE_BITS'(node)};
  endfunction

  function automatic logic [LEAF_WORD_W-1:0] leaf_stored(input logic signed [LEAF_W-1:0] value);
    logic [LEAF_BITS-1:0] data;
    data = value;
    return {check_of(NODE_BITS'(data)), data};
  endfunction

  function automatic int data_bits(input int memory);
    return (memory == MEMORY_LEAF) ? LEAF_BITS : NODE_BITS;
  endfunction

  function automatic int word_bits(input int memory);
    return data_bits(memory) + CHECK_BITS;
  endfunction

  // Syndrome of flipping one stored bit: the column of a data bit, or the check bit itself
  function automatic logic [CHECK_BITS-1:0] bit_syndrome(input int memory, input int bit_index);
    logic [CHECK_BITS-1:0] column;
    if (bit_index >= data_bits(memory)) begin
      return CHECK_BITS'(1) << (bit_index - data_bits(memory));
    end
    for (int row = 0; row < CHECK_BITS; row++) begin
      column[row] = CHECK_ROWS[row][bit_index];
    end
    return column;
  endfunction

  // Decode rule of the specification
  function automatic int classify(input int memory, input logic [CHECK_BITS-1:0] syndrome);
    if (syndrome == '0) return ECC_STATUS_CLEAN;
    if ($countones(syndrome) == 1) return ECC_STATUS_CE;
    for (int bit_index = 0; bit_index < data_bits(memory); bit_index++) begin
      if (syndrome == bit_syndrome(memory, bit_index)) return ECC_STATUS_CE;
    end
    return ECC_STATUS_UE;
  endfunction

  function automatic int level_words(input int level);
    return NUM_SLOTS << level;
  endfunction

  function automatic score_t saturate(input longint sum);
    if (sum > longint'(SCORE_MAX)) return score_t'(SCORE_MAX);
    if (sum < longint'(SCORE_MIN)) return score_t'(SCORE_MIN);
    return score_t'(sum);
  endfunction

  function automatic string scores_text(input scores_t scores);
    string text;
    text = "";
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      text = {text, $sformatf(" %0d", scores[class_index])};
    end
    return text;
  endfunction

  // Model image contents and the decision arithmetic, held apart from the design
  class oph_tb_engine_model;
    int lanes;
    node_data_t node_table[MAX_LANES][DEPTH][LEVEL_WORDS_MAX];
    logic signed [LEAF_W-1:0] leaf_table[MAX_LANES][LEAF_WORDS];
    logic [7:0] tag_table[MAX_LANES][NUM_SLOTS];
    logic [BIAS_FIELD_W-1:0] bias_table[NUM_REGIONS][NUM_CLASSES];
    logic signed [FEATURE_W-1:0] feature_pool[NUM_FEATURES][POOL_ENTRIES];

    function new(input int lane_count);
      lanes = lane_count;
    endfunction

    function slot_tag_t tag_of(input int lane, input int slot);
      return slot_tag_t'(tag_table[lane][slot][5:0]);
    endfunction

    function void set_bias(input int region, input int class_index, input longint value);
      bias_table[region][class_index] = bias_field(value, 7'($urandom));
    endfunction

    // Walk one tree by the decision rule
    function walk_t walk(input int lane, input int slot, input event_t event_data);
      walk_t result;
      int path;
      int address;
      node_data_t node;
      logic signed [FEATURE_W-1:0] feature;
      logic signed [THRESHOLD_W-1:0] threshold;
      bit right;
      path   = 0;
      result = '0;
      for (int level = 0; level < DEPTH; level++) begin
        address = (slot << level) + path;
        result.node_address[level] = NODE_ADDR_W'(address);
        node = node_table[lane][level][address];
        feature = event_data.value[node.feature];
        threshold = node.threshold;
        if (event_data.invalid[node.feature]) begin
          right = !node.default_left;
        end else begin
          right = !(feature < threshold);
          result.equal[level] = (feature == threshold);
        end
        path = 2 * path + int'(right);
      end
      result.leaf_address = LEAF_ADDR_W'(slot * LEAVES_PER_TREE + path);
      return result;
    endfunction

    function int read_address(input event_t event_data, input int lane, input int slot,
                              input int memory);
      walk_t path;
      path = walk(lane, slot, event_data);
      if (memory == MEMORY_LEAF) return int'(path.leaf_address);
      return int'(path.node_address[memory]);
    endfunction

    // Tell whether an event reads a word of one lane memory
    function bit reads_word(input event_t event_data, input int lane, input int memory,
                            input int address);
      int slot;
      slot = (memory == MEMORY_LEAF) ? address / LEAVES_PER_TREE : address >> memory;
      return read_address(event_data, lane, slot, memory) == address;
    endfunction

    // Exact sum of each class, saturated once after the bias
    function scores_t expected_scores(input event_t event_data);
      longint sums[NUM_CLASSES];
      scores_t scores;
      slot_tag_t tag;
      walk_t path;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        sums[class_index] =
          longint'($signed(bias_table[event_data.region][class_index][SCORE_W-1:0]));
      end
      for (int lane = 0; lane < lanes; lane++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          tag = tag_of(lane, slot);
          if (tag.enable && tag.model == event_data.region) begin
            path = walk(lane, slot, event_data);
            sums[tag.class_index] += longint'(leaf_table[lane][path.leaf_address]);
          end
        end
      end
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        scores[class_index] = saturate(sums[class_index]);
      end
      return scores;
    endfunction

    // Count node decisions taken on a feature equal to the threshold
    function int equal_decisions(input event_t event_data);
      int count;
      walk_t path;
      count = 0;
      for (int lane = 0; lane < lanes; lane++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          path = walk(lane, slot, event_data);
          count += $countones(path.equal);
        end
      end
      return count;
    endfunction

    // Random trees; thresholds come from the feature pools by pool_percent
    function void make_random_model(input int enable_percent, input int pool_percent,
                                    input int pool_entries);
      int feature;
      int threshold;
      for (int feature_index = 0; feature_index < NUM_FEATURES; feature_index++) begin
        for (int entry = 0; entry < POOL_ENTRIES; entry++) begin
          feature_pool[feature_index][entry] = random_value();
        end
      end
      for (int lane = 0; lane < lanes; lane++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          tag_table[lane][slot] = tag_byte(
            chance(
              enable_percent
            ),
            random_range(
              0, NUM_REGIONS - 1
            ),
            random_range(
              0, NUM_CLASSES - 1
            ),
            2'($urandom)
          );
          for (int level = 0; level < DEPTH; level++) begin
            for (int path = 0; path < (1 << level); path++) begin
              feature = random_range(0, NUM_FEATURES - 1);
              if (chance(pool_percent)) begin
                threshold = int'(feature_pool[feature][random_range(0, pool_entries-1)]);
              end else begin
                threshold = int'(random_value());
              end
              node_table[lane][level][(slot<<level)+path] =
                make_node(feature, threshold, 1'($urandom));
            end
          end
          for (int leaf = 0; leaf < LEAVES_PER_TREE; leaf++) begin
            leaf_table[lane][slot*LEAVES_PER_TREE+leaf] = LEAF_W'($urandom);
          end
        end
      end
      for (int region = 0; region < NUM_REGIONS; region++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          set_bias(region, class_index, random_bias());
        end
      end
    endfunction

    // Every tree enabled with full-scale leaves
    // class_mode 0 spreads classes by slot, 1 puts every tree in class 0.
    // model_mode 0 puts every tree in model 0, 1 alternates models 0 and 1.
    // leaf_mode 0 is positive, 1 negative, 2 either per leaf, 3 the sign by class.
    function void make_full_scale_model(input int class_mode, input int model_mode,
                                        input int leaf_mode);
      int class_index;
      int model;
      logic signed [LEAF_W-1:0] value;
      make_random_model(100, 50, POOL_ENTRIES);
      for (int lane = 0; lane < lanes; lane++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          class_index = (class_mode == 0) ? slot % NUM_CLASSES : 0;
          model = (model_mode == 0) ? 0 : slot % 2;
          tag_table[lane][slot] = tag_byte(1'b1, model, class_index, 2'($urandom));
          for (int leaf = 0; leaf < LEAVES_PER_TREE; leaf++) begin
            case (leaf_mode)
              0: value = LEAF_FULL_POSITIVE;
              1: value = LEAF_FULL_NEGATIVE;
              2: value = chance(50) ? LEAF_FULL_POSITIVE : LEAF_FULL_NEGATIVE;
              default: value = (class_index % 2 == 0) ? LEAF_FULL_POSITIVE : LEAF_FULL_NEGATIVE;
            endcase
            leaf_table[lane][slot*LEAVES_PER_TREE+leaf] = value;
          end
        end
      end
    endfunction

    // Random event; pooled features hit thresholds, near_percent of them by one off
    function event_t random_event(input int region, input int invalid_percent,
                                  input int pool_percent, input int pool_entries,
                                  input int near_percent);
      event_t event_data;
      logic signed [FEATURE_W-1:0] value;
      event_data = '0;
      event_data.region = region_t'(region);
      for (int feature = 0; feature < NUM_FEATURES; feature++) begin
        if (chance(pool_percent)) begin
          value = feature_pool[feature][random_range(0, pool_entries-1)];
          if (chance(near_percent)) begin
            value = chance(50) ? value + 16'sd1 : value - 16'sd1;
          end
        end else begin
          value = random_value();
        end
        event_data.value[feature]   = value;
        event_data.invalid[feature] = chance(invalid_percent);
      end
      return event_data;
    endfunction
  endclass

endpackage
