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
  } trigger_t;

  // Decision logged for the record check
  typedef struct {
    trigger_t trigger;
    longint scores[NUM_CLASSES];
    int bank;
    int index;
  } logged_t;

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
