// Top-level testbench types

package oph_tb_top_pkg;

  import oph_pkg::*;

  // Event outcomes, as gen.py writes them
  localparam int OUTCOME_ACCEPTED = 0;
  localparam int OUTCOME_OVERRUN = 1;
  localparam int OUTCOME_REJECTED = 2;
  localparam int OUTCOME_FRAMING = 3;
  localparam int OUTCOME_CONTINUED = 4;
  localparam int OUTCOME_MAYBE = 5;
  localparam int OUTCOME_DYNAMIC = 9;

  // Kinds of variant change: by eighth-beat cycle or by sequence number
  localparam int SWITCH_BY_CYCLE = 0;
  localparam int SWITCH_BY_SEQ = 1;

  // Closure kinds of the ingest
  localparam int CLOSURE_MODEL = 0;
  localparam int CLOSURE_HOLD = 1;

  localparam longint CYCLE_NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  // Reopen window around the load-end interrupt, in cycles
  localparam longint REOPEN_BEFORE = 8;
  localparam longint REOPEN_AFTER = 3;

  // Outcome decision delay after the deciding beat
  localparam longint DECIDE_DELAY = 16;

  // Cycles a definite trigger may be late before it counts as missing
  localparam longint LATE_LIMIT = 16;

  // Expected decision of one event under one variant
  typedef struct {
    int class_index;
    longint score;
    int code;
    int pass;
    int bank;
    longint scores[NUM_CLASSES];
    int limited;
    int matched;
  } expected_t;

  // Trigger port sample
  typedef struct packed {
    seq_t seq;
    coord_t coord;
    region_t region;
    class_t class_index;
    score_t score;
    code_t code;
    logic pass;
    logic parity_error;
    logic limited;
  } trigger_t;

  // Decision logged for the record check
  typedef struct {
    trigger_t trigger;
    longint scores[NUM_CLASSES];
    int bank;
    int index;
    bit corrected;
    bit corrected_maybe;
    bit matched;
  } logged_t;

  // Event flags of the generator's manifest
  localparam int FLAG_CORRECTED = 1;
  localparam int FLAG_UNCORRECTABLE = 2;
  localparam int FLAG_MAYBE_CORRECTED = 4;

  // Stored model words of the interface specification
  localparam int NODE_DATA_BITS = 23;
  localparam int LEAF_DATA_BITS = 16;
  localparam int CHECK_BITS = 6;
  localparam int NODE_WORD_BITS = NODE_DATA_BITS + CHECK_BITS;
  localparam int LEAF_WORD_BITS = LEAF_DATA_BITS + CHECK_BITS;
  localparam int LEAF_MEMORY = 7;

  // Data bits covered by each check bit, node columns; a leaf word uses bits 15:0
  localparam logic [NODE_DATA_BITS-1:0] CHECK_ROW[CHECK_BITS] = '{
      23'b111_0000_0000_0011_1111_1111,
      23'b111_0000_1111_1100_0000_1111,
      23'b111_0111_0001_1100_0111_0001,
      23'b011_1011_0110_0101_1001_0010,
      23'b101_1101_1010_1010_1010_0100,
      23'b110_1110_1101_0011_0100_1000
  };

  function automatic int word_bits(input int memory);
    return (memory == LEAF_MEMORY) ? LEAF_WORD_BITS : NODE_WORD_BITS;
  endfunction

  function automatic int data_bits(input int memory);
    return (memory == LEAF_MEMORY) ? LEAF_DATA_BITS : NODE_DATA_BITS;
  endfunction

  // Syndrome of one stored bit inverted: its data column, or its own check bit
  function automatic logic [CHECK_BITS-1:0] bit_syndrome(input int memory, input int position);
    logic [CHECK_BITS-1:0] value;
    value = '0;
    if (position >= data_bits(memory)) begin
      value[position-data_bits(memory)] = 1'b1;
    end else begin
      for (int j = 0; j < CHECK_BITS; j++) value[j] = CHECK_ROW[j][position];
    end
    return value;
  endfunction

  // Syndrome of one or two stored bits inverted; second -1 for one
  function automatic logic [CHECK_BITS-1:0] flip_syndrome(input int memory, input int first,
                                                          input int second = -1);
    logic [CHECK_BITS-1:0] value;
    value = bit_syndrome(memory, first);
    if (second >= 0) value ^= bit_syndrome(memory, second);
    return value;
  endfunction

  // Injection states
  localparam int INJECT_IDLE = 0;
  localparam int INJECT_PENDING = 1;
  localparam int INJECT_DONE = 2;
  localparam int INJECT_REFUSED = 3;
  localparam int INJECT_ABORTED = 4;

  function automatic string inject_state_name(input int state);
    case (state)
      INJECT_IDLE: return "IDLE";
      INJECT_PENDING: return "PENDING";
      INJECT_DONE: return "DONE";
      INJECT_REFUSED: return "REFUSED";
      INJECT_ABORTED: return "ABORTED";
      default: return "undefined";
    endcase
  endfunction

  function automatic string outcome_name(input int outcome);
    case (outcome)
      OUTCOME_ACCEPTED: return "accepted";
      OUTCOME_OVERRUN: return "overrun";
      OUTCOME_REJECTED: return "rejected";
      OUTCOME_FRAMING: return "framing";
      OUTCOME_CONTINUED: return "continued";
      OUTCOME_MAYBE: return "maybe";
      default: return "dynamic";
    endcase
  endfunction

endpackage
