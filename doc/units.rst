Ophiuroid-BDT unit interfaces
=============================

``oph_top`` joins ten units. The ingest frames events and hands each accepted
one to one of two identical engines in strict alternation. Each engine walks
all trees of its model copy and sums the leaves per class. The merge rejoins
the engines in event order, the decide unit forms the trigger, and the record
unit queues a record of every decision. The loader writes both model copies
from DRAM, and the register unit holds configuration, counters and the
interrupt.

::

   feature stream -> oph_ingest -+-> oph_engine 0 -+-> oph_merge -> oph_decide -+-> trigger port
                          |      +-> oph_engine 1 -+      ^                     +-> oph_rec -> record stream
                          +---------- metadata ----------+
   DRAM read  -> oph_load -> load bus of both engines
   AXI4-Lite  -> oph_csr  -> decision registers, counters, parity log, o_irq

Every unit uses the types and constants of ``oph_pkg``. Ports below are named
as in the RTL, and a pulse is high for one cycle.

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
   * - n + 1 + 64
     - The engine raises ``o_result_valid``.
     - ``ENGINE_STAGES`` = 64
   * - n + 66
     - ``oph_merge`` raises ``o_event_valid``.
     - ``MERGE_STAGES`` = 1
   * - n + 72
     - ``oph_decide`` raises ``o_decision_valid``, which is ``o_trig_valid``.
     - ``DECIDE_STAGES`` = 6

``ENGINE_STAGES`` is ``ISSUE_STAGES + 15 + 7 x LEVEL_STAGES + LEAF_STAGES +
REDUCE_STAGES``. A unit that needs another stage to meet timing changes its
constant in ``oph_pkg``, and ``LATENCY`` (``L``) follows, up to the limit of 80.

oph_ingest
----------

.. code-block:: systemverilog

   module oph_ingest (
     input  logic                   i_clk,
     input  logic                   i_rst_n,
     input  logic                   i_feat_tvalid,
     output logic                   o_feat_tready,
     input  logic [AXIS_DATA_W-1:0] i_feat_tdata,
     input  logic [FEAT_USER_W-1:0] i_feat_tuser,
     input  logic                   i_feat_tlast,
     input  logic [NUM_BANKS-1:0]   i_bank_valid,     // from oph_load
     input  logic                   i_hold,           // CTRL.HOLD
     input  logic                   i_load_request,   // from oph_load
     input  logic                   i_load_busy,      // from oph_load
     input  logic                   i_swap_seq_write, // from oph_csr
     input  seq_t                   i_swap_seq_data,  // from oph_csr
     input  logic                   i_swap_arm,       // from oph_csr
     input  logic                   i_swap_cancel,    // from oph_csr
     output logic                   o_closed,         // registered, to oph_load
     output logic [NUM_ENGINES-1:0] o_stage_we,
     output logic [BEAT_W-1:0]      o_stage_beat,
     output logic [AXIS_DATA_W-1:0] o_stage_data,
     output logic [FEATURES_PER_BEAT-1:0] o_stage_invalid,
     output logic [NUM_ENGINES-1:0] o_start,
     output region_t                o_start_region,
     output seq_t                   o_start_seq,
     output bank_t                  o_start_bank,
     output logic                   o_meta_valid,
     output event_meta_t            o_meta,
     output bank_t                  o_active_bank,
     output logic                   o_swap_armed,
     output seq_t                   o_swap_seq,
     output seq_t                   o_next_seq,
     output logic                   o_swap_done,
     output seq_t                   o_swap_done_seq,
     output logic                   o_swap_refused,
     output logic                   o_count_accepted,
     output logic                   o_count_overrun,
     output logic                   o_count_rejected,
     output logic                   o_count_framing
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
``i_bank_valid`` and ``i_load_busy`` as they are in that cycle. An arm and a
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

oph_engine
----------

.. code-block:: systemverilog

   module oph_engine #(
     parameter int NUM_LANES = NUM_LANES_FULL,
     parameter bit ENGINE_ID = 1'b0
   ) (
     input  logic                   i_clk,
     input  logic                   i_rst_n,
     input  logic                   i_stage_we,
     input  logic [BEAT_W-1:0]      i_stage_beat,
     input  logic [AXIS_DATA_W-1:0] i_stage_data,
     input  logic [FEATURES_PER_BEAT-1:0] i_stage_invalid,
     input  logic                   i_start,
     input  region_t                i_start_region,
     input  seq_t                   i_start_seq,
     input  bank_t                  i_start_bank,
     output logic                   o_result_valid,
     output engine_result_t         o_result,
     output logic                   o_perr_valid,
     output parity_report_t         o_perr,
     input  bank_t                  i_load_bank,
     input  logic                   i_load_clear,
     input  logic                   i_load_we,
     input  load_section_e          i_load_section,
     input  logic [LEVEL_W-1:0]     i_load_level,
     input  model_addr_t            i_load_addr,
     input  logic [load_data_width(NUM_LANES)-1:0] i_load_data,
     input  logic                   i_readback_start,
     output logic                   o_readback_done,
     output logic                   o_readback_mismatch,
     output logic                   o_readback_parity_err
   );

Events. ``i_start`` comes at least 16 cycles after the previous one, and the
staging buffer of the event is complete in the cycle after ``i_start``.
``o_result_valid`` pulses exactly ``ENGINE_STAGES`` cycles after ``i_start``,
with the eight saturated scores (bias added), the event's bank, region and
sequence number and its parity error flag. The staging buffer is written
again for the engine's next event no earlier than 8 cycles after ``i_start``.

Banks. The engine holds two banks of the model. Every node-level RAM and the
leaf RAM of each lane, the slot tag table and the bias table exist once per
bank, each bank's RAMs as RAM instances of their own. The feature buffer, the
control pipeline, the adder trees and the readback signatures serve both
banks. An event is computed entirely with the bank that ``i_start_bank``
names in its start cycle, so events of both banks can be in the engine at
once. Each RAM is read by the walk when an event of its bank reads it, and by
the loader when ``i_load_bank`` names its bank. Every RAM read takes two
cycles, the read itself and a register after the bank select, so a node
level takes five cycles (read, bank select, two feature select stages and
the compare) and the leaf five (read, bank select, gate, accumulate and the
result).

Parity reports. ``o_perr_valid`` pulses once for every tree slot of an event
in which any lane saw a parity error on a node or leaf read. ``o_perr`` then
names this engine, the event's bank, the lowest lane with an error in that
slot, that lane's lowest memory with an error (node level 0 to 6, or 7 for
the leaf RAM), the address read in that memory, and the event's sequence
number.

Load bus. Writes go to the bank that ``i_load_bank`` names, at most one per
cycle, and come only while no event of that bank is in flight and no
readback runs. Events of the other bank can start and run meanwhile.
``i_load_bank`` is stable from ``i_load_clear`` to ``o_readback_done``, and
no event of that bank starts in that time. ``i_load_data`` carries:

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
     - lane ``l`` at bits ``24l+23:24l``, a ``node_word_t`` with parity set
   * - ``SECTION_LEAF``
     - leaf address
     - lane ``l`` at bits ``24l+16:24l``, a ``leaf_word_t`` with parity set

``i_load_clear`` pulses once at the start of a load, before any write. A
pulse of ``i_readback_start`` after the last write makes the engine read back
every node word, leaf word, slot tag and bias of the bank that
``i_load_bank`` names, in the order they were written, and pulse
``o_readback_done`` within 2,100 cycles. The readback has ports of its own on
that bank's RAMs, so it runs at full rate beside events of the other bank.
``o_readback_mismatch`` is then 1 when a signature of what was read back
differs from that of what was written in any lane or table, and
``o_readback_parity_err`` is 1 when a word read back had a parity error. A
readback parity error goes only to ``o_readback_parity_err``, never to an
event's flag or to ``o_perr``.

oph_merge
---------

.. code-block:: systemverilog

   module oph_merge (
     input  logic           i_clk,
     input  logic           i_rst_n,
     input  logic           i_meta_valid,
     input  event_meta_t    i_meta,
     input  logic [NUM_ENGINES-1:0] i_result_valid,
     input  engine_result_t i_result [NUM_ENGINES],
     output logic           o_event_valid,
     output merged_event_t  o_event,
     output logic           o_idle
   );

The metadata queue (``META_QUEUE_DEPTH`` entries) lives here. ``o_idle`` is 1
when the queue is empty and no result is in the merge stage. The merged event
takes its bank, like its region and sequence number, from the queue, and an
assertion checks that the engine result carries the same bank.

oph_decide
----------

.. code-block:: systemverilog

   module oph_decide (
     input  logic          i_clk,
     input  logic          i_rst_n,
     input  logic          i_event_valid,
     input  merged_event_t i_event,
     input  logic   [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_class_en,
     input  score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_thresh,
     input  code_t  [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_code,
     output logic          o_decision_valid,
     output decision_t     o_decision,
     output logic          o_idle
   );

``o_decision_valid`` and ``o_decision`` are registers and drive the trigger
port directly. ``o_idle`` is 1 when no event is in the decide pipeline. In the
cycle of ``i_event_valid`` the unit samples the enables, thresholds and codes
of the event's bank and region together, and ``o_decision.bank`` carries the
bank on to the record.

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

Beat 0 of a record carries the decision's bank in bit 87.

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
     output logic [NUM_BANKS-1:0] o_bank_busy    // to oph_load and oph_csr
   );

The unit counts the events of each bank in flight, in ``INFLIGHT_W`` bits.
A count rises with the metadata push and falls with the trigger.
``o_bank_busy[b]`` is 1 from the push of an event of bank ``b`` up to and
including its trigger cycle, which is the span in which the specification
calls an event in flight. Because the count shows a push only from the next
cycle, ``o_bank_busy`` adds the push of the current cycle to a registered
nonzero flag. With one push per event slot and ``L - 1`` cycles from push to
trigger, at most 9 events of a bank are in flight, far below the limit of 31.
Assertions flag a push that would wrap a count and a trigger that finds it at
0.

oph_load
--------

.. code-block:: systemverilog

   module oph_load #(
     parameter int NUM_LANES = NUM_LANES_FULL
   ) (
     input  logic                  i_clk,
     input  logic                  i_rst_n,
     input  logic                  i_start,
     input  logic                  i_start_shadow,   // with i_start
     input  logic [AXI_ADDR_W-1:0] i_start_addr,
     output logic                  o_load_request,   // direct loads only
     input  logic                  i_ingest_closed,
     input  logic                  i_pipe_idle,
     input  bank_t                 i_active_bank,    // from oph_ingest
     input  logic                  i_swap_armed,     // from oph_ingest
     input  logic [NUM_BANKS-1:0]  i_bank_busy,      // from oph_inflight
     output logic [NUM_BANKS-1:0]  o_bank_valid,
     output bank_t                 o_load_bank,
     output logic                  o_busy,
     output logic                  o_done,
     output logic                  o_error,
     output load_error_e           o_error_code,
     output logic [31:0]           o_crc,
     output logic [31:0]           o_cycles,
     output logic                  o_start_ignored,
     output logic                  o_dram_arvalid,
     input  logic                  i_dram_arready,
     output logic [AXI_ID_W-1:0]   o_dram_arid,
     output logic [AXI_ADDR_W-1:0] o_dram_araddr,
     output logic [7:0]            o_dram_arlen,
     output logic [2:0]            o_dram_arsize,
     output logic [1:0]            o_dram_arburst,
     input  logic                  i_dram_rvalid,
     output logic                  o_dram_rready,
     input  logic [AXI_ID_W-1:0]   i_dram_rid,
     input  logic [AXI_DATA_W-1:0] i_dram_rdata,
     input  logic [1:0]            i_dram_rresp,
     input  logic                  i_dram_rlast,
     output logic                  o_load_clear,
     output logic                  o_load_we,
     output load_section_e         o_load_section,
     output logic [LEVEL_W-1:0]    o_load_level,
     output model_addr_t           o_load_addr,
     output logic [load_data_width(NUM_LANES)-1:0] o_load_data,
     output logic                  o_readback_start,
     input  logic [NUM_ENGINES-1:0] i_readback_done,
     input  logic [NUM_ENGINES-1:0] i_readback_mismatch,
     input  logic [NUM_ENGINES-1:0] i_readback_parity_err
   );

``i_start`` pulses in the cycle the start write takes effect, with
``i_start_shadow`` at 1 for a background load. The loader takes the target
bank at the start: ``i_active_bank`` for a direct load and the other bank for
a background load. ``o_load_bank`` holds it from the next cycle until the next
start, so it is stable from ``o_load_clear`` to the readback result.
``o_busy`` is high from the start cycle until the load ends.

A direct load raises ``o_load_request`` from the start cycle until the load
ends, which closes the ingest. It waits for ``i_ingest_closed`` and then for
``i_pipe_idle``, drops ``o_bank_valid`` of its bank and pulses
``o_load_clear``. A background load leaves ``o_load_request`` low. It drops
``o_bank_valid`` of its bank from the cycle after the start, waits until
``i_bank_busy`` of that bank is 0 and pulses ``o_load_clear`` in the next
cycle. Both kinds then fetch, write and read back the image in the same way,
and a load without error raises ``o_bank_valid`` of its bank in the cycle of
``o_done``.

``o_done`` or ``o_error`` pulses once when a load ends, together with the
final ``o_error_code``, ``o_crc`` and ``o_cycles``, which hold until the next
load ends. A misaligned start pulses ``o_error`` in the next cycle and also
moves ``o_load_bank`` to the bank it named, which ``LOAD_STATUS.BANK`` then
shows. ``o_start_ignored`` pulses in the cycle after a start that comes while
a load is busy or ``i_swap_armed`` is 1. Both engines take the same load bus,
and their readback results arrive in the same cycle.

oph_csr
-------

.. code-block:: systemverilog

   module oph_csr #(
     parameter int NUM_LANES = NUM_LANES_FULL
   ) (
     input  logic                  i_clk,
     input  logic                  i_rst_n,
     input  logic                  i_csr_awvalid,
     output logic                  o_csr_awready,
     input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
     input  logic                  i_csr_wvalid,
     output logic                  o_csr_wready,
     input  logic [CSR_DATA_W-1:0] i_csr_wdata,
     input  logic [3:0]            i_csr_wstrb,
     output logic                  o_csr_bvalid,
     input  logic                  i_csr_bready,
     output logic [1:0]            o_csr_bresp,
     input  logic                  i_csr_arvalid,
     output logic                  o_csr_arready,
     input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
     output logic                  o_csr_rvalid,
     input  logic                  i_csr_rready,
     output logic [CSR_DATA_W-1:0] o_csr_rdata,
     output logic [1:0]            o_csr_rresp,
     output logic                  o_hold,
     output logic                  o_load_start,
     output logic                  o_load_shadow,     // with o_load_start
     output logic [AXI_ADDR_W-1:0] o_load_addr,
     output logic                  o_swap_seq_write,  // to oph_ingest
     output seq_t                  o_swap_seq_data,   // with o_swap_seq_write
     output logic                  o_swap_arm,        // to oph_ingest
     output logic                  o_swap_cancel,     // to oph_ingest
     input  logic [NUM_BANKS-1:0]  i_bank_valid,      // from oph_load
     input  bank_t                 i_active_bank,     // from oph_ingest
     input  logic [NUM_BANKS-1:0]  i_bank_busy,       // from oph_inflight
     input  bank_t                 i_load_bank,       // from oph_load
     input  logic                  i_swap_armed,      // from oph_ingest
     input  seq_t                  i_swap_seq,        // from oph_ingest
     input  seq_t                  i_next_seq,        // from oph_ingest
     input  logic                  i_swap_done,       // from oph_ingest
     input  seq_t                  i_swap_done_seq,   // with i_swap_done
     input  logic                  i_swap_refused,    // from oph_ingest
     input  logic                  i_load_busy,
     input  logic                  i_ingest_closed,
     input  logic                  i_load_done,
     input  logic                  i_load_error,
     input  load_error_e           i_load_error_code,
     input  logic [31:0]           i_load_crc,
     input  logic [31:0]           i_load_cycles,
     input  logic                  i_load_start_ignored,
     input  logic                  i_count_accepted,
     input  logic                  i_count_overrun,
     input  logic                  i_count_rejected,
     input  logic                  i_count_framing,
     input  logic                  i_count_rec_sent,
     input  logic                  i_count_rec_dropped,
     input  logic                  i_count_parity,
     input  logic [NUM_ENGINES-1:0] i_perr_valid,
     input  parity_report_t        i_perr [NUM_ENGINES],
     output logic                  o_irq,
     output logic   [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_class_en,
     output score_t [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_thresh,
     output code_t  [NUM_BANKS-1:0][NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_code
   );

``o_hold``, ``o_load_start`` and the decision registers change in the cycle in
which the write's ``BVALID`` rises. ``o_load_shadow`` is 1 with
``o_load_start`` for a ``LOAD_CTRL.SHADOW`` write. ``o_swap_seq_write``,
``o_swap_arm`` and ``o_swap_cancel`` pulse in the same cycle for ``SWAP_SEQ``
and ``SWAP_CTRL`` writes, and the ingest checks them in the next cycle.
``o_swap_seq_data`` carries the written bytes over the current
``i_swap_seq``, and a ``SWAP_SEQ`` write without any byte strobe raises no
pulse. A commit needs ``BVALID`` low, so two rises of ``BVALID`` are
at least two cycles apart and these pulses never come in consecutive cycles.
``i_count_parity`` pulses for a decision with its parity flag set.

A write to a decision register of bank b commits only in a cycle in which
``i_bank_busy[b]`` is 0, or b equals ``i_active_bank`` and no swap can be
accepted in that cycle. Until then it waits in the address and data buffers,
no other write is taken and reads go on. A commit takes effect in the next
cycle, and a swap accepted in the commit cycle would make b inactive in it.
A swap can be accepted in a cycle when ``i_swap_armed`` is 1 or an arm is
being checked, and ``i_swap_seq`` equals ``i_next_seq``, so a write to the active bank waits in that window until the swap has
happened and the bank's events have left, or until they have left without a
swap.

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

RAM wrappers
------------

``oph_ram_sp`` (one port) and ``oph_ram_1r1w`` (one read and one write port)
hold every RAM. Reads take one cycle. An array of more than
``FLOP_LIMIT_BITS`` bits is tiled from the ASAP7 macros named in the
architecture, and a smaller one is built from flops. Both wrappers give the
testbench ``backdoor_read(address)`` and ``backdoor_flip(address, bit)``
outside synthesis, whatever the mapping.

Instance names
--------------

The testbench reaches the model RAMs by these paths, for engine ``e``, bank
``b``, lane ``l`` and node level ``k``:

.. list-table::
   :header-rows: 1

   * - RAM
     - Path below ``oph_top``
   * - Node level ``k``
     - ``gen_engine[e].u_engine.gen_lane[l].u_lane.gen_level[k].gen_bank[b].u_ram``
   * - Leaf
     - ``gen_engine[e].u_engine.gen_lane[l].u_leaf.gen_bank[b].u_ram``
   * - Record FIFO
     - ``u_rec.u_ram``

A node RAM word is a ``node_word_t`` and a leaf RAM word a ``leaf_word_t``, at
the addresses of the image.
