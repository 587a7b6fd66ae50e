Ophiuroid-BDT unit interfaces
=============================

``oph_top`` holds twelve units. The ingest frames events and hands each
accepted one to one of two identical engines in strict alternation. Beside it,
the pair unit holds the second channel's records and writes the matched
record's features into the staging buffer of the event's engine. Each engine
walks all trees of its model copy, sums the leaves per class and, in the
cycles that the walk leaves free, scrubs its copy for bit errors. The merge
rejoins the engines in event order, the decide unit forms the decision, and
the limit unit applies the token buckets and drives the trigger port. The
record unit queues a record of every decision and the histogram unit bins its
scores. The in-flight unit counts the events of each model bank. The loader
writes both model copies from DRAM, and the register unit holds
configuration, counters, error logs and the interrupt.

::

   feature stream -> oph_ingest -+-> oph_engine 0 -+-> oph_merge -> oph_decide -> oph_limit -+-> trigger port
                          |      +-> oph_engine 1 -+      ^                                  +-> oph_rec -> record stream
                          |              ^ staging        |                                  +-> oph_hist
   ch2 stream   -> oph_pair -------------+                |
                          +---------- metadata -----------+
   DRAM read  -> oph_load -> load bus of both engines
   AXI4-Lite  -> oph_csr  -> decision registers, limit maps, buckets, second channel, counters, logs,
                             scrub and injection, o_irq

Every unit uses the types and constants of ``oph_pkg``. Ports below are named
as in the RTL, and a pulse is high for one cycle.

Package
-------

Every node and leaf word is stored with six check bits of the Hsiao SECDED
code that the specification's Error correction and scrub section defines. The
package holds the code and the types that carry its results.

.. list-table::
   :header-rows: 1

   * - Name
     - What it gives
   * - ``ECC_COLUMN``
     - The check matrix, one 6-bit column per data bit 0 to 22. Leaf words use
       columns 0 to 15.
   * - ``ecc_encode(data)``
     - Check bits of a 23-bit ``ecc_data_t``, with unused upper bits at 0
   * - ``ecc_syndrome(data, check)``
     - Stored check bits XOR ``ecc_encode(data)``
   * - ``ecc_flip_mask(syndrome, width)``
     - A mask of the data bit that the syndrome corrects, among the first
       ``width`` columns
   * - ``ecc_classify(syndrome, width)``
     - ``ECC_CLEAN``, ``ECC_CORRECTED`` (a data column or one check bit) or
       ``ECC_UNCORRECTABLE``
   * - ``node_encode(data)``
     - A ``node_word_t`` (29 bits) from a ``node_data_t`` (23 bits)
   * - ``leaf_encode(value)``
     - A ``leaf_word_t`` (22 bits) from a 16-bit leaf value, which the code
       takes zero-extended
   * - ``memory_words(memory)``
     - Words of node level k (16 x 2^k) or of the leaf memory (2,048)

``ecc_report_t`` is a walk report and ``scrub_report_t`` a scrub report, both
in the layout of the logs. ``slot_report_t`` is one lane's report for one tree
slot. ``scrub_command_t`` and ``inject_command_t`` are the scrubber's commands
to the lanes, ``inject_request_t`` an injection request from the registers,
``lane_scrub_result_t`` a lane's check of one scrub read and
``scrub_finding_t`` the findings of one bank reduced over the lanes.

The scrub constants are these.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``SCRUB_POSITIONS``
     - 2,048
     - Positions of a sweep, one per leaf word
   * - ``SCRUB_INTERVAL_W``
     - 16
     - Width of the idle interval between two positions of a bank
   * - ``SCRUB_SWEEPS_W``
     - 16
     - Width of each bank's count of completed sweeps
   * - ``WRITEBACK_DEPTH``
     - 2
     - Write-back queue entries per lane and bank, for node words and for
       leaf words
   * - ``SCRUB_LANE_LATENCY``
     - 4
     - Cycles from a scrub or injection command at a lane's inputs to its
       finding at the lane's outputs
   * - ``SCRUB_RESULT_LATENCY``
     - 8
     - Cycles from a command leaving the scrubber to its finding at the
       scrubber, ``DIST_STAGES + SCRUB_LANE_LATENCY + COLLECT_STAGES``
   * - ``SCRUB_BUSY_LATENCY``
     - 8
     - The same for the write-back busy flag that shows the command's queue
       entry or flush

Timing along the main path
--------------------------

When the eighth beat of an accepted event happens in cycle n:

.. list-table::
   :header-rows: 1

   * - Cycle
     - What happens
     - Constant
   * - n + 1
     - ``oph_ingest`` raises ``o_start`` of the target engine and ``o_meta_valid``.
       The eighth beat's staging write is also in this cycle.
     - ``INGEST_STAGES`` = 1
   * - n + 1 + 65
     - The engine raises ``o_result_valid``.
     - ``ENGINE_STAGES`` = 65
   * - n + 67
     - ``oph_merge`` raises ``o_event_valid``.
     - ``MERGE_STAGES`` = 1
   * - n + 73
     - ``oph_decide`` raises ``o_decision_valid``. ``oph_limit`` reads the
       decision's bucket in this cycle.
     - ``DECIDE_STAGES`` = 6
   * - n + 74
     - ``oph_limit`` raises ``o_trigger_valid``, which is ``o_trig_valid``.
     - ``LIMIT_STAGES`` = 1

``ENGINE_STAGES`` is ``ISSUE_STAGES + DIST_STAGES + 15 + 7 x LEVEL_STAGES +
LEAF_STAGES + REDUCE_STAGES``, that is 1 + 2 + 15 + 7 x 5 + 5 + 7. The 15
cycles are the issue of slots 1 to 15. ``LATENCY`` (``L``) is the sum of the
five constants in the table, 74 cycles, and ``oph_top`` stops elaboration when
it passes ``LATENCY_LIMIT`` (80). ``COLLECT_STAGES`` (2) is not part of ``L``,
because the sums do not pass through the collection trees. It sets when the
error reports and scrub findings come back from the lanes.

oph_ingest
----------

.. code-block:: systemverilog

   module oph_ingest (
     input  logic                         i_clk,
     input  logic                         i_rst_n,
     input  logic                         i_feat_tvalid,
     output logic                         o_feat_tready,
     input  logic [AXIS_DATA_W-1:0]       i_feat_tdata,
     input  logic [FEAT_USER_W-1:0]       i_feat_tuser,
     input  logic                         i_feat_tlast,
     input  logic [NUM_BANKS-1:0]         i_bank_valid,     // from oph_load
     input  engine_banks_t                i_copy_valid,     // COPY_VALID, from oph_load
     input  engine_banks_t                i_engine_bank_ue, // BANK_UE per engine, from oph_csr
     input  logic                         i_fence_write,    // from oph_csr
     input  engine_mask_t                 i_fence_value,    // FENCE_CTRL.FENCE
     input  logic                         i_fence_auto,     // FENCE_CTRL.AUTO
     input  engine_mask_t                 i_walk_ue_valid,  // walk UE reports of the engines
     input  logic [NUM_ENGINES-1:0]       i_walk_ue_bank,
     input  engine_banks_t                i_scrub_ue,       // scrub UE reads of the engines
     input  logic                         i_hold,           // CTRL.HOLD
     input  logic                         i_load_request,   // from oph_load
     input  logic                         i_load_busy,      // from oph_load
     input  logic                         i_swap_seq_write, // from oph_csr
     input  seq_t                         i_swap_seq_data,  // from oph_csr
     input  logic                         i_swap_arm,       // from oph_csr
     input  logic                         i_swap_cancel,    // from oph_csr
     input  logic                         i_ch2_enable,     // CH2_CTRL.ENABLE
     input  logic [BEAT_W-1:0]            i_ch2_beat,       // CH2_CTRL.BEAT
     input  logic                         i_pair_matched,   // from oph_pair
     output logic                         o_pair_start,     // to oph_pair
     output logic                         o_pair_engine,
     output coord_t                       o_pair_coord,
     output logic                         o_closed,         // registered, to oph_load
     output logic [NUM_ENGINES-1:0]       o_stage_we,
     output logic [BEAT_W-1:0]            o_stage_beat,
     output logic [AXIS_DATA_W-1:0]       o_stage_data,
     output logic [FEATURES_PER_BEAT-1:0] o_stage_invalid,
     output logic [START_COPIES-1:0][NUM_ENGINES-1:0] o_start,
     output region_t                      o_start_region,
     output seq_t                         o_start_seq,
     output bank_t                        o_start_bank,
     output logic                         o_meta_valid,
     output event_meta_t                  o_meta,
     output bank_t                        o_active_bank,
     output logic                         o_swap_armed,
     output logic                         o_swap_may_come,  // to oph_csr
     output seq_t                         o_swap_seq,
     output seq_t                         o_next_seq,
     output logic                         o_swap_done,
     output seq_t                         o_swap_done_seq,
     output logic                         o_swap_refused,
     output logic                         o_count_accepted,
     output logic                         o_count_overrun,
     output logic                         o_count_rejected,
     output logic                         o_count_framing,
     output engine_mask_t                 o_fenced,         // FENCED
     output logic                         o_fence_refused,
     output logic                         o_fence_auto_done,
     output logic                         o_fence_auto_engine
   );

A beat in cycle n is written to the target engine's staging buffer by
``o_stage_we`` in cycle n + 1. Overrun events are not written.
``o_stage_beat``, ``o_stage_data`` and ``o_stage_invalid`` follow the stream
in every cycle and mean something only with ``o_stage_we``. In the same way
``o_start_region``, ``o_start_seq``, ``o_start_bank`` and ``o_meta`` are
valid only in the cycle of ``o_start`` and ``o_meta_valid``.

The ingest is closed in every cycle in which ``i_hold`` or ``i_load_request``
is high. ``o_closed`` is a register that is 1 from the cycle after
``i_load_request`` was first seen high until ``i_load_request`` falls, and it
means that no event can be accepted any more. ``i_hold`` does not raise
``o_closed``.

Banks. At an event's deciding beat the ingest works out the bank the event
would use. It is the bank other than ``o_active_bank`` when a swap is armed
and ``o_next_seq`` equals SWAP_SEQ, and ``o_active_bank`` otherwise. An arm or
cancel checked in that same cycle already counts. The event is rejected when
``i_bank_valid`` of that bank is 0 in that cycle. An accepted event carries
its bank in ``o_start_bank`` and ``o_meta.bank``, and the swapping event
carries the new bank.

Swap requests. ``i_swap_seq_write``, ``i_swap_arm`` and ``i_swap_cancel``
pulse in the cycle n in which the write's ``BVALID`` rises, at most one of
them in a cycle. The ingest registers the pulses and checks each request in
cycle n + 1 by the rules of the specification's Swap section, with
``i_bank_valid``, ``i_bank_ue`` and ``i_load_busy`` as they are in that cycle.
An arm is refused when ``i_bank_ue`` of the other bank is 1. An arm and a
cancel that pulse together are refused.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning and timing
   * - ``o_active_bank``
     - ACTIVE_BANK. It changes in cycle m + 1 when the swapping event's
       deciding beat is in cycle m.
   * - ``o_swap_armed``
     - The armed flag. It rises in n + 2 for an arm checked in n + 1, and
       falls in n + 2 for a cancel checked in n + 1 or in m + 1 after a swap.
   * - ``o_swap_may_come``
     - 1 in a cycle in which the swap is armed or an arm is being checked, and
       SWAP_SEQ equals NEXT_SEQ, so that the next accepted event can swap. An
       arm counts in its check cycle whether or not it is refused.
   * - ``o_swap_seq``
     - SWAP_SEQ. A write that is not refused shows already in cycle n + 1,
       the cycle of its check.
   * - ``o_next_seq``
     - NEXT_SEQ. In cycle n + 1 it counts the events accepted up to cycle n.
   * - ``o_swap_done``, ``o_swap_done_seq``
     - Pulse in cycle m + 1, with the swapping event's sequence number, which
       is SWAP_SEQ.
   * - ``o_swap_refused``
     - Pulse in cycle n + 2 for a refused request that pulsed in cycle n.

Engines. The ingest picks an event's engine at its first beat and latches it,
so staging writes, the acceptance check, ``o_start`` and ``o_meta.engine`` all
use the same engine. It is the engine in service when ``o_fenced`` has a bit
set, and otherwise the engine that did not take the last accepted event. The
acceptance check reads ``i_copy_valid`` of that engine for the bank the event
would use. ``o_start`` carries ``START_COPIES`` registered copies of the start
of each engine, copy first, so that each copy steers one slice of the engine's
issue select and no copy drives more than 32 loads. A gap counter holds the
cycles since the last beat of the last event that was not an overrun, and a
first beat with ``o_fenced`` nonzero and the counter below ``HALF_RATE_GAP``
(9) is an overrun. Reset leaves the counter saturated.

Fences. ``i_fence_write`` pulses with ``i_fence_value`` in the cycle n in which
a ``FENCE_CTRL`` write with byte 0 has its ``BVALID``, like the swap requests.
``i_walk_ue_valid`` and ``i_walk_ue_bank`` are the engines' walk UE reports,
and ``i_scrub_ue`` the engines' scrub reads with a UE, the same signals the
register block counts, in cycle r. The ingest registers both and checks them
in cycle n + 1 or r + 1 in one arbiter: engine 0's automatic request, then
engine 1's, then the software request, each against the state the ones before
left. An automatic request needs ``i_fence_auto`` and a bank equal to the
active bank or to the bank of a swap armed in the check cycle (an arm being
checked in that cycle does not count yet, and a cancel checked in it has
already disarmed the swap). ``o_fenced`` changes in the cycle
after the check. ``o_fence_refused`` pulses in that cycle when any request of
the check cycle was refused, and ``o_fence_auto_done`` pulses, with
``o_fence_auto_engine``, when an automatic fence was granted.

Second channel. ``i_ch2_enable`` and ``i_ch2_beat`` are ``CH2_CTRL.ENABLE``
and ``CH2_CTRL.BEAT``, with a new value from the cycle in which the write's
``BVALID`` rises. At every first beat in cycle F that is not an overrun the
ingest samples both for the event. When ``ENABLE`` is 1, ``o_pair_start`` is
high in cycle F + 1 with the event's engine on ``o_pair_engine`` and its
coordinate on ``o_pair_coord``, and the event's beats ``BEAT`` and ``BEAT`` + 1
are not written into staging, neither data nor flags, because ``oph_pair``
writes the second channel's features there. The beat mask is taken at the
first beat, so a later ``CH2_CTRL`` write changes nothing for the event. When
the eighth beat is masked, the start goes without a staging write. At
acceptance ``o_meta.matched`` is ``i_pair_matched`` if the event's match ran,
and 0 otherwise.

oph_pair
--------

.. code-block:: systemverilog

   module oph_pair #(
     parameter int NUM_ENTRIES = CH2_ENTRIES
   ) (
     input  logic                   i_clk,
     input  logic                   i_rst_n,
     input  logic                   i_ch2_tvalid,
     output logic                   o_ch2_tready,
     input  logic [AXIS_DATA_W-1:0] i_ch2_tdata,
     input  logic [FEAT_USER_W-1:0] i_ch2_tuser,
     input  logic                   i_ch2_tlast,
     input  logic                   i_enable,           // CH2_CTRL.ENABLE
     input  logic [BEAT_W-1:0]      i_beat,             // CH2_CTRL.BEAT
     input  ch2_tolerance_t         i_tol_x,            // CH2_TOL_X
     input  ch2_tolerance_t         i_tol_y,            // CH2_TOL_Y
     input  ch2_age_t               i_age,              // CH2_AGE
     input  logic                   i_match_start,      // from oph_ingest
     input  logic                   i_match_engine,
     input  coord_t                 i_match_coord,
     input  logic                   i_outcome_accepted, // the ingest's counter pulses
     input  logic                   i_outcome_rejected,
     input  logic                   i_outcome_framing,
     output logic                   o_matched,          // to oph_ingest
     output logic [NUM_ENGINES-1:0] o_stage_we,         // to the engines' feature buffers
     output logic [BEAT_W-1:0]      o_stage_beat,
     output ch2_features_t          o_stage_features,
     output ch2_count_t             o_entries,          // CH2_STATUS.ENTRIES
     output logic                   o_count_matched,
     output logic                   o_count_missed,
     output ch2_count_t             o_count_expired,
     output logic                   o_count_discarded,
     output logic                   o_count_dropped,
     output logic                   o_count_framing
   );

The unit holds the ch2 records of the specification's Second sensor channel
section in ``NUM_ENTRIES`` entries, matches each event whose match
``oph_ingest`` starts, and writes the chosen record's 16 features into the
event's staging buffer. ``NUM_ENTRIES`` is 32 in the block and smaller in the
proof. ``o_ch2_tready`` is a register, low in every cycle after a reset edge
and high otherwise.

Records. A first beat takes the lowest free entry, unless ``i_enable`` is 0
or every entry is held (dropped) or it carries ``TLAST`` (framing error, which
holds no entry of the array but counts in ``o_entries``). An entry that a
record leaves in cycle n is free for a first beat in n + 1. Each entry keeps
its record's coordinate, a flag for the last beat, a reservation flag and a
16-bit count of the cycles since the last beat, all in flops. The coordinate
is registered with the stream and loaded into the entry's slice register
(``oph_slice_reg``) in the next cycle. A triangular matrix of flops holds the
arrival order of every pair of entries, and a newly placed entry becomes the
youngest. Each beat's 128 data bits and 8 flags go to a RAM of their own
(``u_low`` and ``u_high``, ``NUM_ENTRIES`` words of 136 bits each) in the
cycle after the beat. Nothing searches the RAMs.

Expiry. A complete record that is not reserved expires in a cycle in which its
count is at least ``i_age`` or ``i_enable`` is 0, both as they are in that
cycle. In F + 1 to F + 3 of a match no record expires, and a record that
falls due then is kept pending and expires in F + 4 unless the match reserved
it. ``i_enable`` at 0 in any cycle after a first beat, up to the last beat,
drops the arriving record, and the rest of it is discarded through ``TLAST``.

.. list-table:: Match pipeline, first beat in cycle F
   :header-rows: 1

   * - Cycle
     - What happens
   * - F + 1
     - ``i_match_start``. The unit forms the window bounds from
       ``i_match_coord`` and the tolerances of cycle F, which it registers in
       every cycle, and takes ``i_match_engine`` and the ``BEAT`` of cycle F.
   * - F + 2
     - Every entry that holds a complete record, not reserved, is compared
       with the bounds, one magnitude compare per bound.
   * - F + 3
     - The oldest candidate is reserved, through one level of the order
       matrix.
   * - F + 4
     - Both RAMs read the reserved entry. ``o_matched`` is valid from this
       cycle until the next ``i_match_start``.
   * - F + 5
     - The staging word is formed: features 0 to 7 from the record's first
       beat and 8 to 15 from its second, or all flags 1 and all data 0 when no
       record was found.
   * - F + 6
     - ``o_stage_we`` is high for the event's engine, with ``o_stage_beat``
       and ``o_stage_features``, which hold through F + 7. The feature buffer
       loads the word at the end of F + 7.

Outcomes. ``i_outcome_accepted``, ``i_outcome_rejected`` and
``i_outcome_framing`` pulse in cycle D + 1 for an event whose deciding beat is
in cycle D. A pulse from the cycle of ``i_match_start`` up to the first pulse
after it is the match's outcome, and the unit ignores the others. Matches must
start at least 8 cycles apart, each after the outcome of the one before. The
reserved record ends in max(F + 4, D + 1).

.. list-table:: Counter pulses and status
   :header-rows: 1

   * - Output
     - Timing
   * - ``o_count_matched``, ``o_count_discarded``
     - Cycle n + 1 for a reserved record that ends in cycle n with an accepted
       event, or with a rejected or framing-error one
   * - ``o_count_expired``
     - Cycle n + 1, the number of records that expired in cycle n
   * - ``o_count_dropped``, ``o_count_framing``
     - Cycle n + 1 for a record dropped or with a framing error in cycle n
   * - ``o_count_missed``
     - The cycle of ``i_outcome_accepted`` for a match that found no record,
       formed from that input
   * - ``o_entries``
     - The records that held an entry in the cycle before, a register

Fan-out. The window bounds have one registered copy per 8 entries, the
candidates and the select stage one copy per half of the entries, and the
found flag one copy per 32 bits of the staging word. The bounds, candidates
and staging word are taken in every cycle, so no enable spreads over them.
``i_enable`` and ``i_age`` reach every entry's expiry check from the register
block's flops, because their value in the cycle itself decides.

oph_engine
----------

.. code-block:: systemverilog

   module oph_engine #(
     parameter int NUM_LANES = NUM_LANES_FULL,
     parameter bit ENGINE_ID = 1'b0
   ) (
     input  logic                                     i_clk,
     input  logic                                     i_rst_n,
     input  logic                                     i_stage_we,
     input  logic [BEAT_W-1:0]                        i_stage_beat,
     input  logic [AXIS_DATA_W-1:0]                   i_stage_data,
     input  logic [FEATURES_PER_BEAT-1:0]             i_stage_invalid,
     input  logic                                     i_ch2_we,         // from oph_pair
     input  logic [BEAT_W-1:0]                        i_ch2_beat,
     input  ch2_features_t                            i_ch2_features,
     input  logic [START_COPIES-1:0]                  i_start,          // registered copies
     input  region_t                                  i_start_region,
     input  seq_t                                     i_start_seq,
     input  bank_t                                    i_start_bank,
     output logic                                     o_result_valid,
     output engine_result_t                           o_result,
     output logic                                     o_ue_valid,
     output ecc_report_t                              o_ue,
     output logic                                     o_ce_valid,
     output ecc_report_t                              o_ce,
     input  bank_t                                    i_load_bank,
     input  logic                                     i_load_clear,
     input  logic                                     i_load_we,
     input  load_section_e                            i_load_section,
     input  logic [LEVEL_W-1:0]                       i_load_level,
     input  model_addr_t                              i_load_addr,
     input  logic [load_data_width(NUM_LANES)-1:0]    i_load_data,
     input  logic                                     i_readback_start,
     output logic                                     o_readback_done,
     output logic                                     o_readback_mismatch,
     output logic                                     o_readback_ecc_err,
     input  logic                                     i_scrub_enable,
     input  logic [SCRUB_INTERVAL_W-1:0]              i_scrub_interval,
     input  logic [NUM_BANKS-1:0]                     i_bank_valid,
     input  logic [NUM_BANKS-1:0]                     i_load_claim,
     output logic [NUM_BANKS-1:0]                     o_scrub_released,
     input  logic                                     i_inject_start,
     input  inject_request_t                          i_inject_request,
     input  logic                                     i_inject_cancel,
     output logic                                     o_inject_done,
     output logic                                     o_inject_refused,
     output logic                                     o_inject_aborted,
     output logic                                     o_scrub_report_valid,
     output scrub_report_t                            o_scrub_report,
     output logic [NUM_BANKS-1:0]                     o_scrub_count_ce,
     output logic [NUM_BANKS-1:0]                     o_scrub_count_ue,
     output model_addr_t [NUM_BANKS-1:0]              o_scrub_position,
     output logic [NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] o_scrub_sweeps
   );

Events. ``i_start`` (every copy alike) comes at least 16 cycles after the previous one, and the
staging buffer of the event is complete in the cycle after ``i_start``.
``o_result_valid`` pulses exactly ``ENGINE_STAGES`` cycles after ``i_start``,
with the eight saturated scores (bias added), the event's bank, region and
sequence number, and its UE and CE flags. A flag is 1 when any node or leaf
read of the event, in any lane and slot, was uncorrectable or corrected.
``o_result`` is zero in every other cycle and after reset. The
staging buffer is written again for the engine's next event no earlier than 8
cycles after ``i_start``.

Banks. The engine holds two banks of the model. Every node-level RAM and the
leaf RAM of each lane, the slot tag table and the bias table exist once per
bank, each bank's RAMs as RAM instances of their own. The feature buffer, the
control pipeline, the distribution and collection trees, the adder trees, the
scrubber and the readback signatures serve both banks. An event is computed
entirely with the bank that ``i_start_bank`` names in its start cycle, so
events of both banks can be in the engine at once. A RAM's port takes one
command a cycle, in this order: a walk read of an event of its bank, a load or
readback command when ``i_load_bank`` names its bank, a scrub read, an
injection read or write, and a queued write-back. The scrubber sends reads
and writes only to RAMs that the walk leaves free in that cycle, and none to a
bank under load.

The feature buffer (``u_fbuf``) keeps a copy of the event's 64 features for
each node level. The level copies are replicated once per group of 8 lanes,
and each lane selects its features from its own group's copies.

Second channel. ``i_ch2_we`` writes the 16 features and flags of
``i_ch2_features`` into staging groups ``i_ch2_beat`` (features 0 to 7) and
``i_ch2_beat`` + 1 (features 8 to 15) in one cycle. The groups load at the end
of the cycle after ``i_ch2_we``, straight from the port, so
``i_ch2_features`` must hold through that cycle. Each group steers its data
from the stream or from either half of the word under registered copies of
the choice, one per 10 bits. A second-channel write never meets a stream write
to the same group, because the ingest masks those two beats, and it never
falls in the three cycles that the level 0 copy of the engine's previous event
takes from the staging buffer. ``oph_pair`` writes at F + 6, which loads at
the end of F + 7, before the event's own level 0 copy at its eighth beat plus
3 (F + 10 or later), and at least 13 cycles after the level 0 copy of the
engine's previous event at full and half rate. Assertions in ``oph_fbuf``
check all three.

Timing. With ``i_start`` in cycle t, slot s enters the control pipeline in
cycle t + 1 + s, and its walk commands reach the lanes ``DIST_STAGES``
cycles after they enter the walk tree.

.. list-table::
   :header-rows: 1

   * - Cycle
     - What happens
   * - t + 2 + 5k + s
     - The level k read of slot s (k from 0 to 6) is at the lanes' inputs.
   * - t + 37 + s
     - The leaf read of slot s is at the lanes' inputs.
   * - t + 42 + s
     - Each lane's ``o_slot_report`` holds its report of slot s.
   * - t + 45 + s
     - ``o_ue_valid`` and ``o_ce_valid`` carry the reports of slot s.
   * - t + 58
     - The lanes' sums after slot 15 enter ``oph_reduce``.
   * - t + 65
     - ``o_result_valid``

UE and CE reports. Each lane reports at most one error per slot, its first UE
along the walk (level 0 to 6, then the leaf) or otherwise its first CE.
``o_ue_valid`` pulses for a slot in which any lane reports a UE, and
``o_ue`` then names the lowest such lane. ``o_ce_valid`` pulses for a slot in
which any lane's report is a CE, and ``o_ce`` names the lowest such lane. Both can pulse for one slot, and then name different lanes. A report
carries this engine, the event's bank and sequence number, the lane, the
memory (node level 0 to 6, or 7 for the leaf RAM), the address read in that
memory and the syndrome.

Distribution and collection. Apart from the clock and reset, every net from an
engine to all its lanes passes through two register stages (``DIST_STAGES``)
at every lane count from 1 to 32. The walk, load, scrub and injection
commands each have their own tree (``oph_distribute``). Every lane has a
last-stage register of its own, and the register above feeds the last-stage
registers of up to 32 lanes, so the depth does not change with the lane count.
Each lane's own 23-bit node or leaf field goes through a pipeline of its own
with the same two stages. The tag write travels on the load tree with its lane
number, and each lane compares the number with its own index. Load, readback,
scrub and injection commands therefore reach the lanes 2 cycles after they
enter the engine or, for the scrubber's commands, their trees.

Fan-out. No register drives more than 32 loads (``MAX_LOADS``), counted
through the buffers and inverters that synthesis adds. A tree register drives
one lane, or up to 32 registers of the stage below, and a lane takes at most
32 loads on any bit of its inputs. Inside a lane the wide consumers take
registered copies of their enable, each copy loading a slice of the word: the
leaf's accumulate, first-slot and result strobes (sent a cycle early for that
reason), the load bank of the write data, readback and tag table, and the
walk's bank select. The same rule holds for the feature buffer's copy loads,
staging writes and feature selects, the reduce unit's bias selects, the
decision pipeline (configuration select and argmax), the loader's vector
assembly and the register block's read and write strobes. A decoded enable
that steers a wide word is registered as one-hot copies, decoded a cycle
early where its inputs allow, so that no gate drives more than 64 pins.
``make synth`` reports the registers that drive the most loads in
``fanout.rpt``.

Results come back through ``COLLECT_STAGES`` (2) registered stages, which
combine at most 4 lanes in the first stage and at most 8 registers in the
second. The lanes' sums and event error flags do not use these trees. They go
to ``oph_reduce``, whose own trees take ``REDUCE_STAGES``.

.. list-table::
   :header-rows: 1

   * - Tree
     - Instance
     - Carries
   * - Walk
     - ``u_walk_tree``
     - Read strobes and banks of the seven levels and the leaf, the issued
       slot, the region, and the accumulate, first-slot and result strobes
   * - Load
     - ``u_load_tree``
     - Load and readback commands with bank, level, address and slot tags,
       and the tag write with its lane
   * - Lane write data
     - ``u_write_tree``
     - Each lane's node or leaf field, one pipeline per lane
   * - Scrub
     - ``u_scrub_tree``
     - The scrubber's sweep commands of both banks
   * - Injection
     - ``u_inject_tree``
     - The scrubber's injection command
   * - Flags (``oph_any``)
     - ``u_collect.u_flags_tree``
     - OR of write-back busy, scrub CE and scrub UE of each bank, readback
       mismatch and readback ECC error
   * - UE, CE (``oph_lowest``)
     - ``u_collect.u_ue_tree``, ``u_collect.u_ce_tree``
     - Lowest lane with a UE report and with a CE report
   * - Scrub finding (``oph_lowest``)
     - ``u_collect.gen_finding[b].u_finding_tree``
     - Lowest lane with a scrub finding in bank b, with its first word's
       syndrome

The engine holds two sub-modules besides its lanes, the feature buffer, the
reduce unit and the scrubber. ``oph_readback`` (``u_readback``) sequences the
readback of a load (node levels by address, the tags, the leaves and the bias
beats), keeps the two bias signatures and registers the readback result.
``oph_collect`` (``u_collect``) holds the reduction trees of the table above
and the UE and CE report registers.

Load bus. Writes go to the bank that ``i_load_bank`` names, at most one per
cycle. They come only while no event of that bank is in flight, no readback
runs, and ``i_load_claim`` and ``o_scrub_released`` of that bank are both 1.
Events of the other bank can start and run meanwhile, and the other bank is
scrubbed. ``i_load_bank`` is stable from ``i_load_clear`` to
``o_readback_done``, and no event of that bank starts in that time. The lanes
also need it a cycle before the first write or readback command, which the
load unit meets by setting it two cycles before ``i_load_clear``. The load
bus carries data only, and every lane computes the check bits of its word
at its write-data register. ``i_load_data`` carries:

.. list-table::
   :header-rows: 1

   * - ``i_load_section``
     - ``i_load_addr``
     - ``i_load_data``
   * - ``SECTION_BIAS``
     - bias beat 0 to 7
     - bits 127:0, the image beat
   * - ``SECTION_TAG``
     - lane
     - bits 127:0, the image beat
   * - ``SECTION_NODE``
     - node address at ``i_load_level``
     - lane ``l`` at bits ``24l+22:24l``, a ``node_data_t``
   * - ``SECTION_LEAF``
     - leaf address
     - lane ``l`` at bits ``24l+15:24l``, the leaf value

Bit ``24l+23`` of every lane field is unused, and so are the bits of a leaf
field above its value.

``i_load_clear`` pulses once at the start of a load, before any write. A
pulse of ``i_readback_start`` after the last write makes the engine read back
every node word, leaf word, slot tag and bias beat of the bank that
``i_load_bank`` names, each kind in the order it was written, and pulse
``o_readback_done`` 2,063 cycles after ``i_readback_start``, whatever the
lane count. The leaf words set this time: one cycle for the tags, 2,048 leaf
reads, and a drain through the trees and the lanes' signatures. Each bank has
RAMs of its own, so the readback runs at full rate beside events of the other
bank. ``o_readback_mismatch`` is then 1 when a signature of what was read back
differs from that of what was written in any lane or table, and
``o_readback_ecc_err`` is 1 when a word read back had a nonzero syndrome. Both
hold until the next readback ends. A readback ECC error goes only to
``o_readback_ecc_err``, never to an event's flags or to the reports.

Scrub and injection. The engine passes ``i_scrub_enable``,
``i_scrub_interval``, ``i_bank_valid``, ``i_load_claim`` and the injection
inputs to its scrubber (``u_scrub``, see ``oph_scrub``), and drives
``o_scrub_released``, the injection results and the scrub report, counts,
positions and sweeps from it. The scrubber also sees which RAMs the walk
commands entering the walk tree will read, and the collected findings and
write-back busy flags.

oph_lane
--------

.. code-block:: systemverilog

   module oph_lane #(
     parameter lane_index_t LANE_INDEX = '0
   ) (
     input  logic                               i_clk,
     input  logic                               i_rst_n,
     input  logic [DEPTH-1:0]                   i_read_next,
     input  bank_t [DEPTH-1:0]                  i_read_bank,
     input  slot_t                              i_issue_slot,
     output feature_index_t [DEPTH-1:0]         o_index,
     input  feature_t [DEPTH-1:0]               i_feature,
     output model_addr_t                        o_leaf_addr,
     output logic                               o_walk_ue,
     output logic                               o_walk_ce,
     output memory_t                            o_walk_memory,
     output ecc_check_t                         o_walk_syndrome,
     input  bank_t                              i_load_bank,
     input  logic                               i_node_write,
     input  logic                               i_node_read,
     input  logic [LEVEL_W-1:0]                 i_node_level,
     input  logic [NODE_ADDR_W-1:0]             i_node_addr,
     input  node_data_t                         i_node_data,
     input  logic                               i_clear_write,
     input  logic                               i_clear_read,
     output logic                               o_readback_mismatch,
     output logic                               o_readback_ecc_err,
     input  scrub_command_t [NUM_BANKS-1:0]     i_scrub,
     input  inject_command_t                    i_inject,
     output lane_scrub_result_t [NUM_BANKS-1:0] o_scrub_node,
     output logic [NUM_BANKS-1:0]               o_writeback_busy
   );

The lane holds the seven node levels of both banks, each level and bank in a
RAM of its own with its own port register. It walks one slot a cycle. The
level 0 address is ``i_issue_slot``, and the address at level k + 1 is the
level k address with the path bit appended (0 for left). The walk uses the
corrected word. Along the walk the lane keeps its first UE, or otherwise its
first CE, with the memory and syndrome, and hands it to ``oph_leaf`` on
``o_walk_ue``, ``o_walk_ce``, ``o_walk_memory`` and ``o_walk_syndrome``
beside ``o_leaf_addr``.

When ``i_read_next[k]`` is high in cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Level k
   * - t + 1
     - The port register of the RAM of bank ``i_read_bank[k]`` holds the read.
   * - t + 2
     - RAM data. The walk's bank is selected, the syndrome formed and the
       feature index corrected.
   * - t + 3
     - ``o_index[k]`` holds the corrected feature index. Threshold and
       default-left are corrected, and the word is classified.
   * - t + 5
     - ``i_feature[k]`` is compared with the threshold. The path bit forms
       the level k + 1 address, which is that level's read in this cycle
       (``o_leaf_addr`` after level 6).

Load and readback. A write with ``i_node_write`` in cycle t sets the port
register and the bank's write-data register, with the check bits from
``node_encode``, in cycle t + 1. A read with ``i_node_read`` goes to the
readback signature. ``i_clear_write`` and ``i_clear_read`` clear the write and
read signatures, and ``o_readback_mismatch`` compares them.
``o_readback_ecc_err`` is set by a word read back with a nonzero syndrome
and cleared by ``i_clear_read``. The lane steers its write data, readback
select and signature inputs from registered copies of ``i_load_bank``, so
``i_load_bank`` must hold its value from the cycle before any write or read.
The clears do not use it.

Sweep reads. A sweep read in ``i_scrub[b]`` in cycle t puts the word's status
and syndrome on ``o_scrub_node[b]`` in cycle t + 4 (``SCRUB_LANE_LATENCY``),
with the leaf fields clean. A corrected word, with new check bits, goes into
the bank's write-back queue of ``WRITEBACK_DEPTH`` (2) node words, unless the
queue (an ``oph_fifo`` with its flush) is full, and ``o_writeback_busy[b]``
shows it from t + 4. The queue head
is written in a cycle in which no other command takes its RAM and no load or
injection writes that bank, because each bank has one write-data register
for all its levels. ``i_scrub[b].flush`` empties the queue.

Injection. ``i_inject`` names the lane, bank, memory, address and flip mask.
The lane acts on it for a node memory and its own ``LANE_INDEX``. One
injection register per lane takes the flip mask with the read command and
XORs in the word when it arrives from the RAM. The write command, at least
``SCRUB_LANE_LATENCY`` cycles later, writes that word without new check bits.

The lane passes ``o_scrub_node`` and its node ``o_writeback_busy`` to
``oph_leaf``, which adds its own part.

oph_leaf
--------

.. code-block:: systemverilog

   module oph_leaf #(
     parameter lane_index_t LANE_INDEX = '0
   ) (
     input  logic                               i_clk,
     input  logic                               i_rst_n,
     input  logic                               i_read_next,
     input  bank_t                              i_read_bank,
     input  model_addr_t                        i_walk_addr,
     input  logic                               i_walk_ue,
     input  logic                               i_walk_ce,
     input  memory_t                            i_walk_memory,
     input  ecc_check_t                         i_walk_syndrome,
     input  region_t                            i_region,
     input  logic                               i_accumulate_next,
     input  logic                               i_first_next,
     input  logic                               i_result_next,
     output lane_sums_t                         o_sums,
     output logic                               o_uncorrectable,
     output logic                               o_corrected,
     output slot_report_t                       o_slot_report,
     input  bank_t                              i_load_bank,
     input  logic                               i_leaf_write,
     input  logic                               i_leaf_read,
     input  model_addr_t                        i_leaf_addr,
     input  logic signed [LEAF_W-1:0]           i_leaf_data,
     input  logic                               i_tag_write,
     input  slot_tag_t [NUM_SLOTS-1:0]          i_tag_data,
     input  logic                               i_tag_read,
     input  logic                               i_clear_write,
     input  logic                               i_clear_read,
     output logic                               o_readback_mismatch,
     output logic                               o_readback_ecc_err,
     input  scrub_command_t [NUM_BANKS-1:0]     i_scrub,
     input  inject_command_t                    i_inject,
     input  lane_scrub_result_t [NUM_BANKS-1:0] i_scrub_node,
     input  logic [NUM_BANKS-1:0]               i_node_writeback_busy,
     output lane_scrub_result_t [NUM_BANKS-1:0] o_scrub_result,
     output logic [NUM_BANKS-1:0]               o_writeback_busy
   );

The leaf unit holds the leaf RAM and slot tag table of each bank and the
lane's eight class sums. The lane's walk report arrives beside
``i_walk_addr``. When ``i_read_next`` is high in cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Leaf
   * - t + 1
     - The port register of the RAM of bank ``i_read_bank`` holds the read.
   * - t + 2
     - RAM data. The walk's bank is selected and the syndrome formed. The
       slot's tag is looked up.
   * - t + 3
     - The corrected leaf value is gated by the tag's enable and by its model
       equal to ``i_region``. The walk report and the leaf's own status merge.
   * - t + 4
     - The value is added to its class, flagged by ``i_accumulate_next`` in
       t + 3. The first slot of an event, flagged by ``i_first_next`` in
       t + 3, restarts every class.
   * - t + 5
     - ``o_slot_report`` holds the slot's report.

``i_result_next`` in t + 4 of the last slot loads ``o_sums``,
``o_uncorrectable`` and ``o_corrected`` in t + 5, and they hold from t + 6
until the next event's result. The three strobes come a cycle early so that
the leaf can register a copy of each for every class and half sum. The report address is the address within the reported memory,
which for node level k is the leaf address shifted right by 7 - k.

Load and readback. A write with ``i_leaf_write`` in cycle t sets the port
register and the bank's write-data register, with the check bits from
``leaf_encode``, in cycle t + 1. ``i_tag_write`` writes the whole tag table
of ``i_load_bank``. As in the lane, ``i_load_bank`` must hold its value from
the cycle before any write or read. The readback signatures cover the leaf words and the tag
table, and ``o_readback_ecc_err`` works as in the lane.

Scrub and injection. A sweep read in ``i_scrub[b]`` in cycle t puts the leaf
word's status and syndrome on ``o_scrub_result[b]`` in cycle t + 4, ORed with
the lane's node part from ``i_scrub_node[b]``, so that ``o_scrub_result`` is
the lane's whole scrub result for the engine. The leaf write-back queue and
the injection register work as in the lane, for leaf words and the leaf memory
(7). ``o_writeback_busy[b]`` is 1 while either the lane's node queue
(``i_node_writeback_busy[b]``) or the leaf queue of bank b holds a word.

oph_scrub
---------

.. code-block:: systemverilog

   module oph_scrub #(
     parameter int NUM_LANES = NUM_LANES_FULL,
     parameter int ENGINE_ID = 0,
     parameter int POSITIONS = SCRUB_POSITIONS,
     parameter int NODE_POSITIONS = NODE_WORDS_TOTAL,
     parameter int RESULT_LATENCY = SCRUB_RESULT_LATENCY,
     parameter int BUSY_LATENCY = SCRUB_BUSY_LATENCY
   ) (
     input  logic                                     i_clk,
     input  logic                                     i_rst_n,
     input  logic                                     i_enable,
     input  logic [SCRUB_INTERVAL_W-1:0]              i_interval,
     input  logic [NUM_BANKS-1:0]                     i_bank_valid,
     input  logic [NUM_BANKS-1:0]                     i_load_claim,
     output logic [NUM_BANKS-1:0]                     o_released,
     input  memory_mask_t [NUM_BANKS-1:0]             i_walk_busy,
     output scrub_command_t [NUM_BANKS-1:0]           o_command,
     output inject_command_t                          o_inject,
     input  scrub_finding_t [NUM_BANKS-1:0]           i_finding,
     input  logic [NUM_BANKS-1:0]                     i_writeback_busy,
     input  logic                                     i_inject_start,
     input  inject_request_t                          i_inject_request,
     input  logic                                     i_inject_cancel,
     output logic                                     o_inject_done,
     output logic                                     o_inject_refused,
     output logic                                     o_inject_aborted,
     output logic                                     o_report_valid,
     output scrub_report_t                            o_report,
     output logic [NUM_BANKS-1:0]                     o_count_ce,
     output logic [NUM_BANKS-1:0]                     o_count_ue,
     output model_addr_t [NUM_BANKS-1:0]              o_position,
     output logic [NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] o_sweeps
   );

Each engine has one scrubber, which sweeps both banks of its model copy, hands
a bank over to a load and carries out error injection. ``o_command`` and
``o_inject`` leave in the cycle they are issued and enter the engine's scrub
and injection trees beside the walk commands of that cycle.
``i_walk_busy[b]`` has a bit for each memory of bank b that those walk
commands read, so a scrub command never meets a walk read at a RAM.

Sweep. Each bank has a position, ``o_position[b]``, from 0 to 2,047. Position
i issues a leaf read of leaf address i and, below ``NODE_POSITIONS`` (2,032),
a node read of node word i counted level by level. The two reads go out
together or in different cycles, each in a cycle in which ``i_walk_busy``
leaves its memory free. A bank issues reads only while ``i_enable`` and
``i_bank_valid[b]`` are 1, ``i_load_claim[b]`` and ``i_writeback_busy[b]``
are 0, no injection into the bank is pending, and the bank's idle interval has
passed. Once both reads of a position are issued the bank waits
``i_interval`` cycles, and after position 2,047 it returns to 0 and
``o_sweeps[b]`` counts up.

Findings. ``i_finding[b]`` comes back ``RESULT_LATENCY`` (8) cycles after its
read command left, and a history of the reads issued names the word of each
finding. ``o_count_ce[b]`` and ``o_count_ue[b]`` pulse in the next cycle for a
read of bank b with a CE or UE in any lane. ``o_report_valid`` pulses in the
same cycle with ``o_report``, the finding of the lowest bank that has one. It
names the lowest lane with a finding and that lane's node word before its
leaf word, with the memory, address, syndrome and whether that word was
uncorrectable.

Hand-over to a load. From the cycle in which ``i_load_claim[b]`` rises the
bank issues no sweep read or injection command, its position returns to 0,
and the findings of its reads still in flight are dropped. Once the bank's
last command is 8 cycles old (the larger of ``RESULT_LATENCY`` and
``BUSY_LATENCY``), the scrubber sends a flush, which empties the bank's
write-back queues in every lane. ``BUSY_LATENCY + 1`` cycles after the flush
it raises ``o_released[b]``, which stays high while the claim does and falls
with it. The release comes 9 cycles after the claim rises when the bank has
had no command for 8 cycles, and at most 16 cycles after it when a command
left in the cycle before the claim.

Injection. ``i_inject_start`` with ``i_inject_request`` is taken while no
injection is pending, when the bank is valid and not claimed, the lane is
below ``NUM_LANES`` and the address exists in the memory. Otherwise
``o_inject_refused`` pulses in the next cycle. A start while an injection is
pending is ignored, with no pulse. The scrubber then issues the
read when the target memory is free of the walk, the bank has no write-back
queued and its last command is at least 8 cycles old. It issues the
write when the memory is free again and at least ``SCRUB_LANE_LATENCY`` cycles
after the read, and pulses ``o_inject_done`` in the next cycle.
``i_inject_cancel``, a claim of the bank or the bank becoming invalid ends a
pending injection, with ``o_inject_aborted`` in the next cycle, and no write is
issued in the cycle of the abort.

oph_merge
---------

.. code-block:: systemverilog

   module oph_merge (
     input  logic                   i_clk,
     input  logic                   i_rst_n,
     input  logic                   i_meta_valid,
     input  event_meta_t            i_meta,
     input  logic [NUM_ENGINES-1:0] i_result_valid,
     input  engine_result_t         i_result [NUM_ENGINES],
     output logic                   o_event_valid,
     output merged_event_t          o_event,
     output logic                   o_idle
   );

The metadata queue (``META_QUEUE_DEPTH`` entries, ``u_meta_queue``) lives
here. ``o_idle`` is 1 when the queue is empty and no result is in the merge
stage. The merged event takes its bank, like its region and sequence number,
from the queue, and an assertion checks that the engine result carries the
same bank. The UE and CE flags and the scores come from the engine result.
Each engine holds its result at zero while it returns none, so the merge ORs
the two results rather than selecting one with the valid bits, and an
assertion checks the zero.

oph_decide
----------

.. code-block:: systemverilog

   module oph_decide (
     input  logic                                                     i_clk,
     input  logic                                                     i_rst_n,
     input  logic                                                     i_event_valid,
     input  merged_event_t                                            i_event,
     input  logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0]   i_class_en,
     input  score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_thresh,
     input  code_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0]  i_code,
     input  limit_maps_t                                              i_limit_map,
     output logic                                                     o_decision_valid,
     output decision_t                                                o_decision,
     output logic [NUM_CLASSES-1:0]                                   o_class_en,
     output logic                                                     o_idle
   );

``o_decision_valid`` and ``o_decision`` are registers and go to the trigger
limits (``oph_limit``), which drive the trigger port one cycle later.
``o_idle`` is 1 when no event is in the decide pipeline. In the cycle of
``i_event_valid`` the unit samples the enables, thresholds, codes and limit
maps of every bank and region together, and the next cycle selects those of
the event's bank and region through four registered one-hot copies of the
bank and region, each steering two classes. ``o_decision.target`` is the
``LIMIT_MAP`` entry of the winning class, and names no bucket (``none`` set)
when no class is enabled. ``o_decision.limited`` is 0, and
``o_decision.matched`` is the ingest's ``i_event.meta.matched``.
``o_decision.bank`` carries the bank on to the record, and
``o_decision.uncorrectable`` becomes ``o_trig_parity_err``. ``o_class_en`` is
the ``CLASS_EN`` that the decision used, valid with ``o_decision_valid``, for
the histograms. The decision register holds between decisions.

oph_limit
---------

.. code-block:: systemverilog

   module oph_limit (
     input  logic                            i_clk,
     input  logic                            i_rst_n,
     input  logic                            i_decision_valid, // from oph_decide
     input  decision_t                       i_decision,
     input  logic [NUM_CLASSES-1:0]          i_class_en,
     input  bucket_mask_t                    i_enable,         // from oph_csr
     input  limit_period_t [NUM_BUCKETS-1:0] i_period,
     input  bucket_mask_t                    i_period_write,
     input  limit_burst_t [NUM_BUCKETS-1:0]  i_burst,
     output limit_burst_t [NUM_BUCKETS-1:0]  o_level,
     output bucket_mask_t                    o_count_limited,
     output logic                            o_trigger_valid,  // trigger port, oph_rec, oph_hist
     output decision_t                       o_trigger,
     output logic [NUM_CLASSES-1:0]          o_class_en,
     output logic                            o_idle
   );

The unit holds the eight token buckets of the specification's Trigger limits
section and registers every decision once (``LIMIT_STAGES`` = 1). A decision
at its input in cycle T - 1 leaves on ``o_trigger_valid`` and ``o_trigger`` in
cycle T, so T - 1 is the decision's read cycle in the specification's terms.
When the decision passes and ``i_decision.target`` names an enabled bucket,
the decision takes a token if that bucket's level is 1 or more and is limited
otherwise. A limited trigger has ``pass`` 0, ``code`` 0 and ``limited`` 1, and
every other field of ``o_trigger`` is the input's. ``o_class_en`` is
``i_class_en`` one cycle later. ``o_count_limited`` has one bit per bucket,
high in cycle T of a decision that the bucket limited. ``o_level`` is the
level of each bucket, which the register block reads as ``LIMIT_LEVEL``.
``o_idle`` is 1 when no trigger is in the output register. The unit takes a
decision in every cycle, although decisions come at least 8 cycles apart.

.. list-table:: Settings from the register block
   :header-rows: 1

   * - Port
     - Register
     - Timing
   * - ``i_enable``
     - ``LIMIT_CTRL.ENABLE``
     - New value from cycle w, in which the write's ``BVALID`` rises
   * - ``i_period``
     - ``LIMIT_PERIOD``
     - New value from cycle w. It changes only in a cycle of
       ``i_period_write``.
   * - ``i_period_write``
     - ``LIMIT_PERIOD``
     - A one-cycle pulse per bucket in cycle w of every write, also of an
       unchanged value
   * - ``i_burst``
     - ``LIMIT_BURST``
     - New value from cycle w

The unit keeps registered copies of the three settings, so that the enable
and burst in effect in cycle t are the inputs of cycle t - 1, as the
specification counts them, and a period write can compare the old period with
the new one. Each bucket has a 32-bit count of the cycles up to and including
the one in which its next token is due, and a registered flag that is set in
that cycle and is worked out a cycle early from the count and the periods. A
due token reloads the count with the period. A period write loads the smaller
of the cycles still to run and the new period, comparing the count with the
new period directly so that one 32-bit compare stands before the count's
select, and a new period of 0 stops the count. An enable loads the new
period.

The 16-bit level moves by at most one in a cycle. A token is added only while
the level is below the burst in effect, and a single compare of the old level
with the burst of the next cycle clamps the new level. A take selects the
registered "level is nonzero" flag of the decision's bucket, so the path from
the decision register to the level's select is short.

The pass, code and limited bits of the trigger register load with
``i_decision_valid``. The rest of the decision loads in every cycle without an
enable, because ``oph_decide`` holds its decision register between decisions,
and so no enable has to drive more than 300 flops. ``o_trigger`` therefore
holds between triggers as long as ``i_decision`` does. Assertions at the end
of the unit check one trigger per decision, the level against the burst, the
limited flag against the bucket state, and the fields that limiting keeps.

oph_hist
--------

.. code-block:: systemverilog

   module oph_hist #(
     parameter int COUNT_W = HIST_COUNT_W
   ) (
     input  logic                       i_clk,
     input  logic                       i_rst_n,
     input  logic                       i_decision_valid, // trigger register of oph_limit
     input  decision_t                  i_decision,
     input  logic [NUM_CLASSES-1:0]     i_class_en,
     input  logic                       i_write_pending,  // from oph_csr
     input  logic                       i_write,
     input  logic [HIST_REG_ADDR_W-1:0] i_write_address,
     input  csr_data_t                  i_write_data,
     input  csr_strb_t                  i_write_strobe,
     output logic                       o_write_hold,
     input  logic                       i_read,
     input  logic [HIST_REG_ADDR_W-1:0] i_read_address,
     output logic                       o_read_valid,
     output csr_data_t                  o_read_data
   );

The unit holds the histogram settings and status registers and eight memories
of 256 x 32 bits, one per class, addressed by region and bin, each one
``fakeram7_256x32`` through ``oph_ram_sp``. An event whose trigger is in cycle
t is judged in cycle t with the settings of that cycle. One ``oph_hist_bin``
per class forms the bin in three registered stages (subtract, shift, range
check), the memories are read in t + 4, the counts are registered in t + 5,
the all-or-nothing saturation check and the increment run in t + 6, and every
memory that the event touches is written in t + 7. Each memory is used only in
t + 4 and t + 7 by an event, and events are at least 8 cycles apart, so no
update needs forwarding. ``COUNT_W`` sets the width of the counts and of
``HIST_EVENTS``, which a unit bench makes small to reach saturation.

Register port. Word addresses are the byte address minus 0x800, divided by
4. ``i_write_pending`` is high with the address, data and strobe while the
register block holds a write to a writable histogram register.
``o_write_hold`` is combinational: it is high when that write clears
``ENABLE`` or sets ``CLEAR`` and an update is still to be written or an event
that would be binned is at the input. ``i_write`` pulses in the cycle the
register block commits, the cycle before ``BVALID``, and the registers take
the value at the end of it. A commit of ``CLEAR`` starts the 256-cycle sweep
in the ``BVALID`` cycle. ``i_read`` pulses once per read. Settings and status
are answered with ``o_read_valid`` one cycle later, and a bin in 4 or 5
cycles, after a free cycle of its memory. A bin read during the sweep is
answered 0 without a memory read.

oph_rec
-------

.. code-block:: systemverilog

   module oph_rec (
     input  logic                   i_clk,
     input  logic                   i_rst_n,
     input  logic                   i_decision_valid,
     input  decision_t              i_decision,
     output logic                   o_rec_tvalid,
     input  logic                   i_rec_tready,
     output logic [AXIS_DATA_W-1:0] o_rec_tdata,
     output logic                   o_rec_tlast,
     output logic                   o_count_sent,
     output logic                   o_count_dropped
   );

Beat 0 of a record carries the decision's bank in bit 87, its UE flag in bit
93 and its CE flag in bit 94.

oph_inflight
------------

.. code-block:: systemverilog

   module oph_inflight (
     input  logic                 i_clk,
     input  logic                 i_rst_n,
     input  logic                 i_accept,       // o_meta_valid of oph_ingest
     input  bank_t                i_accept_bank,  // o_meta.bank
     input  logic                 i_retire,       // o_decision_valid of oph_decide
     input  bank_t                i_retire_bank,  // o_decision.bank
     output logic [NUM_BANKS-1:0] o_bank_busy,    // to oph_load and oph_csr
     input  logic                 i_accept_engine, // o_meta.engine
     input  logic                 i_result_valid, // o_event_valid of oph_merge
     input  logic                 i_result_engine, // o_event.meta.engine
     output engine_mask_t         o_engine_busy   // FENCE_STATUS.BUSY
   );

The unit counts the events of each bank in flight, in ``INFLIGHT_W`` bits.
A count rises with the metadata push and falls with the trigger.
``o_bank_busy[b]`` is 1 from the push of an event of bank ``b`` up to and
including its trigger cycle, which is the span in which the specification
calls an event in flight. Because the count shows a push only from the next
cycle, ``o_bank_busy`` adds the push of the current cycle to a registered
nonzero flag. With one push per event slot of 8 cycles and ``L - 1`` (72)
cycles from push to trigger, at most 10 events of a bank are in flight, far
below the limit of 31. Assertions flag a push that would wrap a count and a
trigger that finds it at 0. A second pair of counts, one per engine, rises
with the push and falls with the merge's output event of that engine, and
``o_engine_busy`` is their nonzero flags, with the push of the current cycle
added.

oph_load
--------

.. code-block:: systemverilog

   module oph_load #(
     parameter int NUM_LANES = NUM_LANES_FULL
   ) (
     input  logic                                  i_clk,
     input  logic                                  i_rst_n,
     input  logic                                  i_start,
     input  logic                                  i_start_shadow,   // with i_start
     input  logic [AXI_ADDR_W-1:0]                 i_start_addr,
     output logic                                  o_load_request,   // direct loads only
     input  logic                                  i_ingest_closed,
     input  logic                                  i_pipe_idle,
     input  bank_t                                 i_active_bank,    // from oph_ingest
     input  logic                                  i_swap_armed,     // from oph_ingest
     input  logic [NUM_BANKS-1:0]                  i_bank_busy,      // from oph_inflight
     output logic [NUM_BANKS-1:0]                  o_bank_valid,
     output bank_t                                 o_load_bank,
     output logic                                  o_busy,
     output logic                                  o_done,
     output logic                                  o_error,
     output load_error_e                           o_error_code,
     output logic [31:0]                           o_crc,
     output logic [31:0]                           o_cycles,
     output logic                                  o_start_ignored,
     output logic                                  o_dram_arvalid,
     input  logic                                  i_dram_arready,
     output logic [AXI_ID_W-1:0]                   o_dram_arid,
     output logic [AXI_ADDR_W-1:0]                 o_dram_araddr,
     output logic [7:0]                            o_dram_arlen,
     output logic [2:0]                            o_dram_arsize,
     output logic [1:0]                            o_dram_arburst,
     input  logic                                  i_dram_rvalid,
     output logic                                  o_dram_rready,
     input  logic [AXI_ID_W-1:0]                   i_dram_rid,
     input  logic [AXI_DATA_W-1:0]                 i_dram_rdata,
     input  logic [1:0]                            i_dram_rresp,
     input  logic                                  i_dram_rlast,
     output logic                                  o_load_clear,
     output logic                                  o_load_we,
     output load_section_e                         o_load_section,
     output logic [LEVEL_W-1:0]                    o_load_level,
     output model_addr_t                           o_load_addr,
     output logic [load_data_width(NUM_LANES)-1:0] o_load_data,
     output logic                                  o_readback_start,
     input  engine_mask_t                          i_fenced,          // from oph_ingest
     output engine_banks_t                         o_copy_valid,      // COPY_VALID
     output engine_mask_t                          o_readback_failed, // LOAD_STATUS.RB_FAIL
     input  logic [NUM_ENGINES-1:0]                i_readback_done,
     input  logic [NUM_ENGINES-1:0]                i_readback_mismatch,
     input  logic [NUM_ENGINES-1:0]                i_readback_ecc_err,
     output logic [NUM_BANKS-1:0]                  o_load_claim,      // to both engines and oph_csr
     input  logic [NUM_BANKS-1:0]                  i_scrub_released   // AND of both engines
   );

``i_start`` pulses in the cycle the start write takes effect, with
``i_start_shadow`` at 1 for a background load. The loader takes the target
bank at the start: ``i_active_bank`` for a direct load and the other bank for
a background load. ``o_load_bank`` holds it from the next cycle until the next
start, so it is stable from two cycles before ``o_load_clear`` to the readback
result.
``o_busy`` is high from the start cycle until the load ends.

``o_load_claim`` has the bit of the target bank set from the cycle after an
accepted start up to the cycle before ``o_done`` or ``o_error``. A misaligned
start claims nothing. The loader sends nothing to the engines, not even the
clear, before ``i_scrub_released`` of its bank is 1. It takes the release only
after it has seen it at 0 during the current load, so a release left from an
earlier load of the same bank is not used.

A direct load raises ``o_load_request`` from the start cycle until the load
ends, which closes the ingest. It waits for ``i_ingest_closed`` and then for
``i_pipe_idle`` together with the release, drops ``o_bank_valid`` of its bank
and pulses ``o_load_clear``. A background load leaves ``o_load_request`` low.
It drops ``o_bank_valid`` of its bank from the cycle after the start, waits
until ``i_bank_busy`` of that bank is 0 and the bank is released, and pulses
``o_load_clear`` in the next cycle. Both kinds then fetch, write and read back
the image in the same way, and a load without error raises ``o_bank_valid`` of
its bank in the cycle of ``o_done``.

The loader sends data only. ``o_load_data`` carries lane l's 23 node data
bits at ``[24l +: 23]`` and its 16-bit leaf value at ``[24l +: 16]``, with the
bits above them at 0, and the lanes compute the check bits.

``o_done`` or ``o_error`` pulses once when a load ends, together with the
final ``o_error_code``, ``o_crc`` and ``o_cycles``, which hold until the next
load ends. After a readback it follows the engines' ``o_readback_done`` by one
cycle, 2,064 cycles after ``o_readback_start``. ``i_readback_ecc_err`` of
an engine in service (its ``i_fenced`` bit 0 in cycle E) ends the load with
``LOAD_ERR_ECC``, which takes precedence over a mismatch
(``LOAD_ERR_READBACK``). A misaligned start pulses ``o_error`` in the next cycle and also
moves ``o_load_bank`` to the bank it named, which ``LOAD_STATUS.BANK`` then
shows. ``o_start_ignored`` pulses in the cycle after a start that comes while
a load is busy or ``i_swap_armed`` is 1. Both engines take the same load bus,
and their readback results arrive in the same cycle.

Copies. The loader registers each engine's mismatch and ECC results when the
readback ends. In the end cycle E the engines whose ``i_fenced`` bit is 0
decide ``o_done``, ``o_error`` and ``o_error_code``, through a few gates from
``i_fenced``, which must therefore come straight from the ingest's register.
``o_copy_valid`` of the bank falls for both engines with ``o_bank_valid`` and
rises in cycle E for every engine whose readback was clean, when the load
succeeds. ``o_readback_failed`` is valid with ``o_done`` or ``o_error`` and
holds until the next end. It is 0 after a load that ended before its
readback.

``oph_load_image`` (``u_image``) parses the image beats that the loader's
read-data registers pass on. It checks the header and the CRC against the
trailer, keeps the first fetch error, walks the sections, assembles the node
and leaf vectors and drives the load bus from ``o_load_we`` to
``o_load_data``. ``oph_load`` keeps the start, the load sequence, the bank
claim, the AXI read master and the outcome with the valid banks and copies.

oph_csr
-------

.. code-block:: systemverilog

   module oph_csr #(
     parameter int NUM_LANES = NUM_LANES_FULL
   ) (
     input  logic                                                     i_clk,
     input  logic                                                     i_rst_n,
     input  logic                                                     i_csr_awvalid,
     output logic                                                     o_csr_awready,
     input  logic [CSR_ADDR_W-1:0]                                    i_csr_awaddr,
     input  logic                                                     i_csr_wvalid,
     output logic                                                     o_csr_wready,
     input  logic [CSR_DATA_W-1:0]                                    i_csr_wdata,
     input  logic [3:0]                                               i_csr_wstrb,
     output logic                                                     o_csr_bvalid,
     input  logic                                                     i_csr_bready,
     output logic [1:0]                                               o_csr_bresp,
     input  logic                                                     i_csr_arvalid,
     output logic                                                     o_csr_arready,
     input  logic [CSR_ADDR_W-1:0]                                    i_csr_araddr,
     output logic                                                     o_csr_rvalid,
     input  logic                                                     i_csr_rready,
     output logic [CSR_DATA_W-1:0]                                    o_csr_rdata,
     output logic [1:0]                                               o_csr_rresp,
     output logic                                                     o_hold,
     output logic                                                     o_load_start,
     output logic                                                     o_load_shadow,
     output logic [AXI_ADDR_W-1:0]                                    o_load_addr,
     output logic                                                     o_swap_seq_write,
     output seq_t                                                     o_swap_seq_data,
     output logic                                                     o_swap_arm,
     output logic                                                     o_swap_cancel,
     input  logic [NUM_BANKS-1:0]                                     i_bank_valid,
     input  bank_t                                                    i_active_bank,
     input  logic [NUM_BANKS-1:0]                                     i_bank_busy,
     input  bank_t                                                    i_load_bank,
     input  logic [NUM_BANKS-1:0]                                     i_load_claim,
     input  logic                                                     i_swap_armed,
     input  seq_t                                                     i_swap_seq,
     input  seq_t                                                     i_next_seq,
     input  logic                                                     i_swap_may_come,
     input  logic                                                     i_swap_done,
     input  seq_t                                                     i_swap_done_seq,
     input  logic                                                     i_swap_refused,
     input  logic                                                     i_load_busy,
     input  logic                                                     i_ingest_closed,
     input  logic                                                     i_load_done,
     input  logic                                                     i_load_error,
     input  load_error_e                                              i_load_error_code,
     input  logic [31:0]                                              i_load_crc,
     input  logic [31:0]                                              i_load_cycles,
     input  logic                                                     i_load_start_ignored,
     input  logic                                                     i_count_accepted,
     input  logic                                                     i_count_overrun,
     input  logic                                                     i_count_rejected,
     input  logic                                                     i_count_framing,
     input  logic                                                     i_count_rec_sent,
     input  logic                                                     i_count_rec_dropped,
     input  logic                                                     i_count_uncorrectable,
     input  logic                                                     i_count_corrected,
     input  logic [NUM_ENGINES-1:0]                                   i_ue_valid,
     input  ecc_report_t                                              i_ue [NUM_ENGINES],
     input  logic [NUM_ENGINES-1:0]                                   i_ce_valid,
     input  ecc_report_t                                              i_ce [NUM_ENGINES],
     input  logic [NUM_ENGINES-1:0]                                   i_scrub_report_valid,
     input  scrub_report_t                                            i_scrub_report [NUM_ENGINES],
     input  engine_banks_t                                            i_scrub_count_ce,
     input  engine_banks_t                                            i_scrub_count_ue,
     input  scrub_positions_t                                         i_scrub_position,
     input  scrub_sweeps_t                                            i_scrub_sweeps,
     output logic                                                     o_scrub_enable,
     output logic [SCRUB_INTERVAL_W-1:0]                              o_scrub_interval,
     output logic [NUM_ENGINES-1:0]                                   o_inject_start,
     output inject_request_t                                          o_inject_request,
     output logic                                                     o_inject_cancel,
     input  logic [NUM_ENGINES-1:0]                                   i_inject_done,
     input  logic [NUM_ENGINES-1:0]                                   i_inject_refused,
     input  logic [NUM_ENGINES-1:0]                                   i_inject_aborted,
     output engine_banks_t                                            o_engine_bank_ue,
     output logic                                                     o_fence_write,
     output engine_mask_t                                             o_fence_value,
     output logic                                                     o_fence_auto,
     input  engine_mask_t                                             i_fenced,
     input  engine_mask_t                                             i_engine_busy,
     input  logic                                                     i_fence_refused,
     input  logic                                                     i_fence_auto_done,
     input  logic                                                     i_fence_auto_engine,
     input  engine_banks_t                                            i_copy_valid,
     input  engine_mask_t                                             i_readback_failed,
     output logic                                                     o_hist_write_pending,
     output logic                                                     o_hist_write,
     output logic [HIST_REG_ADDR_W-1:0]                               o_hist_write_address,
     output csr_data_t                                                o_hist_write_data,
     output csr_strb_t                                                o_hist_write_strobe,
     input  logic                                                     i_hist_write_hold,
     output logic                                                     o_hist_read,
     output logic [HIST_REG_ADDR_W-1:0]                               o_hist_read_address,
     input  logic                                                     i_hist_read_valid,
     input  csr_data_t                                                i_hist_read_data,
     output logic                                                     o_irq,
     output logic [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0]   o_class_en,
     output score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_thresh,
     output code_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0]  o_code,
     output limit_maps_t                                              o_limit_map,
     output bucket_mask_t                                             o_limit_enable,
     output limit_period_t [NUM_BUCKETS-1:0]                          o_limit_period,
     output bucket_mask_t                                             o_limit_period_write,
     output limit_burst_t [NUM_BUCKETS-1:0]                           o_limit_burst,
     input  limit_burst_t [NUM_BUCKETS-1:0]                           i_limit_level,
     input  bucket_mask_t                                             i_count_limited,
     output logic                                                     o_ch2_enable,
     output logic [BEAT_W-1:0]                                        o_ch2_beat,
     output ch2_tolerance_t                                           o_ch2_tol_x,
     output ch2_tolerance_t                                           o_ch2_tol_y,
     output ch2_age_t                                                 o_ch2_age,
     input  ch2_count_t                                               i_ch2_entries,
     input  logic                                                     i_count_ch2_matched,
     input  logic                                                     i_count_ch2_missed,
     input  ch2_count_t                                               i_count_ch2_expired,
     input  logic                                                     i_count_ch2_discarded,
     input  logic                                                     i_count_ch2_dropped,
     input  logic                                                     i_count_ch2_framing
   );

``oph_csr`` only wires the bus slave and seven register groups together,
forms the counters' steps and ORs the groups' read data, because each group
reads 0 outside its own registers. The register offsets, the position and
width of every field, the address decode by blocks of 128 bytes and the types
``engine_banks_t``, ``scrub_positions_t`` and ``scrub_sweeps_t`` are in the
package ``oph_csr_pkg``. The RTL names a field as the package does
(``GEOMETRY_LANES`` and ``GEOMETRY_LANES_W``, for example), and
``sw/oph_regs.h`` gives the same field as ``OPH_GEOMETRY_LANES_MASK`` and
``OPH_GEOMETRY_LANES_SHIFT``.

``oph_csr_bus`` (``u_bus``) is the AXI4-Lite slave. It buffers one write
address and one write data, and commits the write when both are full,
``BVALID`` is low and the decision group does not hold it. Every group sees
the committed write in the commit cycle, and ``BVALID`` rises in the next. A
read takes the address, lets every group register its value, and raises
``RVALID`` three cycles after the address handshake. Unmapped addresses answer
``SLVERR``. The slave gives each register group registered copies of the read
enable (one per 4-bit slice of the read data), the read address and the write
strobes, and the threshold registers of each bank and region their own copies
of the write data and strobes, so that a bus register drives at most 32
loads. A byte merge takes up to three gate pins per bit of a strobe, so the
control group merges ``LOAD_ADDR_LO`` under a strobe copy of its own. The limit
maps have a copy of the data and strobes of their own, and the trigger limit
and second channel groups share one copy of the data.

``oph_csr_control`` (``u_control``) holds the identification, control,
status, load and swap registers. It drives ``o_hold``, the load start and the
swap requests, and handles ``LOAD_CTRL`` and ``SWAP_CTRL`` writes with both
bits set.

``oph_csr_decision`` (``u_decision``) holds the enables, codes, limit maps and
thresholds of both banks, and holds a write to a bank with events in flight as
described below.

``oph_csr_counters`` (``u_counters``) holds the 24 counters, each an
``oph_csr_counter`` (``gen_counter[i].u_counter``) in the order of the
register map, and clears them by ``COUNT_CLEAR``. A clear keeps an increment
of the same cycle. Every counter takes a step of up to 6 bits: the scrub
counters add up to one count per engine and bank in a cycle, ``CH2_EXPIRED``
adds ``i_count_ch2_expired`` (up to 32), and the others add one. A count input
that is high in cycle n shows in its counter from cycle n + 1.

``oph_csr_logs`` (``u_logs``) holds the UE, CE and scrub logs, each an
``oph_csr_log`` that keeps its first report and flags an overflow, taking
engine 0 first. It also holds ``BANK_UE`` per engine and bank
(``o_engine_bank_ue``) and the interrupt status, enable and ``o_irq``. The
``LIMIT`` cause is set by any bit of ``i_count_limited``, and the ``CH2`` cause
by ``i_count_ch2_dropped`` or ``i_count_ch2_framing``, both in the next cycle.

``oph_csr_limit`` (``u_limit``) holds ``LIMIT_CTRL``, ``LIMIT_PERIOD`` and
``LIMIT_BURST``, and reads ``LIMIT_LEVEL`` from ``i_limit_level``.
``oph_csr_ch2`` (``u_ch2``) holds ``CH2_CTRL``, ``CH2_TOL_X``, ``CH2_TOL_Y`` and
``CH2_AGE``, stores a ``BEAT`` of 7 as 6, and reads ``CH2_STATUS`` from
``i_ch2_entries``.

``oph_csr_scrub`` (``u_scrub``) holds the scrub control, position and sweep
registers and the injection registers. It checks a ``GO``, sends
``o_inject_start`` to the named engine and ``o_inject_cancel`` to both, and
keeps the injection state from the engines' results.

``o_hold``, ``o_load_start`` and the decision registers change in the cycle in
which the write's ``BVALID`` rises. ``o_load_shadow`` is 1 with
``o_load_start`` for a ``LOAD_CTRL.SHADOW`` write. ``o_swap_seq_write``,
``o_swap_arm`` and ``o_swap_cancel`` pulse in the same cycle for ``SWAP_SEQ``
and ``SWAP_CTRL`` writes, and the ingest checks them in the next cycle.
``o_swap_seq_data`` carries the written bytes over the current
``i_swap_seq``, and a ``SWAP_SEQ`` write without any byte strobe raises no
pulse. ``o_inject_start`` and ``o_inject_cancel`` pulse in the cycle of their
write's ``BVALID`` too. A commit needs ``BVALID`` low, so two rises of
``BVALID`` are at least two cycles apart and these pulses never come in
consecutive cycles. ``i_count_uncorrectable`` and ``i_count_corrected`` pulse
for a decision with its UE or CE flag set.

The trigger limit and second channel settings (``o_limit_map``,
``o_limit_enable``, ``o_limit_period``, ``o_limit_burst`` and every ``o_ch2_*``
output) change in the cycle in which the write's ``BVALID`` rises, with the
written bytes over the old value. ``o_limit_period_write[b]`` pulses in that
cycle for every ``LIMIT_PERIOD[b]`` write with a byte strobe, also when the
value stays the same, because the limiter restarts the bucket's count on it.
``o_limit_map`` holds, for each bank, region and class, the 4-bit field of
``LIMIT_MAP`` as a ``limit_target_t``, ``NONE`` in bit 3 and the bucket in bits
2 to 0. The limit maps are decision registers, so their writes wait like
those of ``THRESH``.

A write to a decision register of bank b commits only in a cycle in which
``i_bank_busy[b]`` is 0, or b equals ``i_active_bank`` and
``i_swap_may_come`` is 0. Until then it waits in the address and data buffers,
no other write is taken and reads go on. A commit takes effect in the next
cycle, and a swap accepted in the commit cycle would make b inactive in it.
``i_swap_may_come`` covers every cycle in which a swap can be accepted, so a
write to the active bank waits in that window until the swap has happened and
the bank's events have left, or until they have left without a swap.

The register block handles a write with both bits set itself. A
``LOAD_CTRL`` write with ``START`` and ``SHADOW`` raises no ``o_load_start``
and sets ``START_IGNORED`` two cycles after its ``BVALID``, as a start that
the loader ignores does. A ``SWAP_CTRL`` write with ``ARM`` and ``CANCEL``
raises neither pulse and sets ``SWAP_STATUS.REFUSED`` and the ``SWAP_ERR``
cause three cycles after its ``BVALID``, in step with ``i_swap_refused``,
which the ingest raises two cycles after the ``BVALID`` of a write it refuses.

``STATUS.ACTIVE_BANK`` and ``SWAP_STATUS.ARMED`` are copies of
``i_active_bank`` and ``i_swap_armed`` taken one cycle late, so that a swap
shows in them in the same cycle as in ``SWAP_STATUS.DONE``,
``SWAP_LAST_SEQ`` and the ``SWAP_DONE`` cause, which ``i_swap_done`` and
``i_swap_done_seq`` set. ``STATUS.MODEL_VALID`` is ``i_bank_valid`` of that
copy. ``BANK_VALID``, ``LOAD_BUSY``, ``NEXT_SEQ``, ``SWAP_SEQ`` and
``LOAD_STATUS.BANK`` (``i_load_bank``, the target of the last load started)
are read as the inputs stand.

``o_engine_bank_ue[e][b]`` is set one cycle after a walk UE report of engine
e for bank b or a scrub UE count of engine e in bank b, and is 0 in every
cycle after one in which ``i_load_claim[b]`` is 1. A scrub UE report of a bank
whose bit is set in either engine is counted, but neither logged nor raises
the ``ECC_UE`` cause. ``SCRUB_STATUS.BANK_UE`` is the OR over the engines
whose ``i_fenced`` bit is 0.

Fencing. ``o_fence_write`` pulses with ``o_fence_value`` in the ``BVALID``
cycle of a ``FENCE_CTRL`` write with byte 0 enabled, like ``o_swap_arm``, and
``o_fence_auto`` is the ``AUTO`` register. ``FENCE_CTRL.FENCE``,
``FENCE_STATUS.FENCED``, ``BUSY`` and ``HALF_RATE`` read ``i_fenced`` and
``i_engine_busy`` as they stand. ``REFUSED``, ``AUTO_FENCED`` and
``AUTO_ENGINE`` are registered from the ingest's pulses, as are the ``FENCE``
and ``FENCE_ERR`` causes, so they show three cycles after the request's
``BVALID`` (n + 3), or after the report of an automatic request (r + 3). ``COPY_STATUS`` reads ``i_copy_valid`` and the per-engine
``BANK_UE``, and ``LOAD_STATUS.RB_FAIL`` is captured from
``i_readback_failed`` with the other end-of-load fields.

Histogram window. Addresses 0x800 to 0x9FC go to ``oph_hist``. The bus
decodes the valid ones itself, answers the others with ``SLVERR`` and answers
writes to the read-only ones with ``OKAY`` without forwarding them. A write
to a writable histogram register raises ``o_hist_write_pending`` with its
word address, data and strobe, and commits in the first cycle in which
``i_hist_write_hold`` is low, with ``o_hist_write`` in that cycle and
``BVALID`` in the next. A read pulses ``o_hist_read`` in the cycle after its
address handshake and waits for ``i_hist_read_valid``. ``RVALID`` rises two
cycles after it. Every other register keeps its read latency of three
cycles after the address handshake.

RAM wrappers
------------

``oph_ram_sp`` (one port) and ``oph_ram_1r1w`` (one read and one write port)
hold every RAM. Reads take one cycle, and the read data are valid only in the
cycle after the read: the macros' simulation models give unknown data after a
cycle without a read, as the platform's own models do, so a unit that needs a
word longer keeps it in flops. The record FIFO holds its output beat while the
sink stalls, and the record buffer of the second channel takes its staging
word in its read's data cycle. An array of up to ``FLOP_LIMIT_BITS``
bits is built from flops (``oph_ram_flops``), and a larger one is tiled from
ASAP7 macros. ``oph_ram_sp`` takes the first of ``fakeram7_256x32`` and
``fakeram7_2048x39`` that holds a word and the whole array in at most four
rows. ``oph_ram_1r1w`` places up to four ``fakeregfile_32x46`` side by side
for an array of up to 32 words, and up to four ``fakeregfile_128x64`` for a
deeper one.

The model RAMs use ``MODEL_RAM_FLOP_LIMIT`` (1,024 bits). Node words are 29
bits (``node_word_t``) and leaf words 22 bits (``leaf_word_t``).

.. list-table::
   :header-rows: 1

   * - Memory
     - Words
     - Each bank's RAM
   * - Node levels 0 and 1
     - 16 and 32
     - Flops
   * - Node levels 2, 3 and 4
     - 64, 128 and 256
     - One ``fakeram7_256x32`` each
   * - Node level 5
     - 512
     - Two ``fakeram7_256x32``
   * - Node level 6
     - 1,024
     - Four ``fakeram7_256x32``
   * - Leaf
     - 2,048
     - One ``fakeram7_2048x39``

A lane therefore holds 10 macros per bank and 20 in all. The record FIFO
(128 words of 128 bits) uses two ``fakeregfile_128x64``, and each of the
second channel's two record RAMs (32 words of 136 bits) three
``fakeregfile_32x46``.

Both wrappers give the testbench ``backdoor_read(address)``,
``backdoor_write(address, data)`` and ``backdoor_flip(address, bit)`` outside
synthesis, whatever the mapping.

Slice registers
---------------

A wide register that one enable loads, or a wide word that one select
steers, would put hundreds of loads on that net at full size. Two small
modules spread such a net over registered copies, one per slice of the word,
so that no register drives more than 32 loads.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports and behaviour
   * - ``oph_slice_reg``
     - ``WIDTH``, ``SLICE``
     - ``i_load_early`` arrives one cycle before the load. Each slice of
       ``SLICE`` bits has its own reset copy of it, and loads ``i_data``
       into ``o_data`` in the next cycle. The data is not reset.
   * - ``oph_slice_mux``
     - ``WIDTH``, ``SLICE``, ``WAYS``
     - ``i_select_early`` and ``i_select_load`` arrive one cycle early. Each
       slice has its own copy of the select, loaded when ``i_select_load`` is
       1, and takes its bits of ``o_data`` from way ``i_data[select]``. An
       unused select code reads the last way.

Decide's trigger register, the leaf's results, the feature buffer's level
copies and staging groups, the second channel's entry coordinates, the record unit's scores and the register bus's
read data and write buffer use ``oph_slice_reg``. The bank selects of the lane and leaf, the readback select
of the lane, the RAM wrapper's row select, the FIFO's head select, the record
unit's beat select and the merge's result select use ``oph_slice_mux``.

Instance names
--------------

These paths lead from ``oph_top`` to the instances that the testbench
reaches, the model RAMs and the counters, and to each engine's scrubber. They
are given for engine ``e``, bank ``b``, lane ``l``, node level ``k`` and
counter ``i``:

.. list-table::
   :header-rows: 1

   * - Instance
     - Path below ``oph_top``
   * - Node level ``k``
     - ``gen_engine[e].u_engine.gen_lane[l].u_lane.gen_level[k].gen_bank[b].u_ram``
   * - Leaf
     - ``gen_engine[e].u_engine.gen_lane[l].u_leaf.gen_bank[b].u_ram``
   * - Scrubber
     - ``gen_engine[e].u_engine.u_scrub``
   * - Record FIFO
     - ``u_rec.u_ram``
   * - Counter ``i``
     - ``u_csr.u_counters.gen_counter[i].u_counter``, with the count in
       ``count_r``

Below ``oph_engine`` the lane paths start at ``gen_lane[l]``. A node RAM word
is a ``node_word_t`` and a leaf RAM word a ``leaf_word_t``, at the addresses
of the image, so bits 0 to 22 of a node word and 0 to 15 of a leaf word are
data and the bits above them check bits. Counter ``i`` is the register at
``0x080 + 4i``.
