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
   * - n + 1 + 56
     - The engine raises ``o_result_valid``.
     - ``ENGINE_STAGES`` = 56
   * - n + 58
     - ``oph_merge`` raises ``o_event_valid``.
     - ``MERGE_STAGES`` = 1
   * - n + 64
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
     input  logic                   i_model_valid,   // from oph_load
     input  logic                   i_hold,          // CTRL.HOLD
     input  logic                   i_load_request,  // from oph_load
     output logic                   o_closed,        // registered, to oph_load
     output logic [NUM_ENGINES-1:0] o_stage_we,
     output logic [BEAT_W-1:0]      o_stage_beat,
     output logic [AXIS_DATA_W-1:0] o_stage_data,
     output logic [FEATURES_PER_BEAT-1:0] o_stage_invalid,
     output logic [NUM_ENGINES-1:0] o_start,
     output region_t                o_start_region,
     output seq_t                   o_start_seq,
     output logic                   o_meta_valid,
     output event_meta_t            o_meta,
     output logic                   o_count_accepted,
     output logic                   o_count_overrun,
     output logic                   o_count_rejected,
     output logic                   o_count_framing
   );

A beat in cycle n is written to the target engine's staging buffer by
``o_stage_we`` in cycle n + 1. Overrun events are not written. The ingest is
closed in every cycle in which ``i_hold`` or ``i_load_request`` is high.
``o_closed`` is a register that is 1 from the cycle after ``i_load_request``
was first seen high until ``i_load_request`` falls, and it means that no event
can be accepted any more. ``i_hold`` does not raise ``o_closed``.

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
     output logic                   o_result_valid,
     output engine_result_t         o_result,
     output logic                   o_perr_valid,
     output parity_report_t         o_perr,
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
with the eight saturated scores (bias added), the event's region and sequence
number and its parity error flag. The staging buffer is written again for
the engine's next event no earlier than 8 cycles after ``i_start``.

Parity reports. ``o_perr_valid`` pulses once for every tree slot of an event
in which any lane saw a parity error on a node or leaf read. ``o_perr`` then
names this engine, the lowest lane with an error in that slot, that lane's
lowest memory with an error (node level 0 to 6, or 7 for the leaf RAM), the
address read in that memory, and the event's sequence number.

Load bus. Writes come only while the engine is idle, at most one per cycle.
``i_load_data`` carries:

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
every node word, leaf word, slot tag and bias in the order they were written,
and pulse ``o_readback_done`` within 2,100 cycles. ``o_readback_mismatch`` is
then 1 when a signature of what was read back differs from that of what was
written in any lane or table, and ``o_readback_parity_err`` is 1 when a word
read back had a parity error.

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
when the queue is empty and no result is in the merge stage.

oph_decide
----------

.. code-block:: systemverilog

   module oph_decide (
     input  logic          i_clk,
     input  logic          i_rst_n,
     input  logic          i_event_valid,
     input  merged_event_t i_event,
     input  logic [NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_class_en,
     input  score_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_thresh,
     input  code_t  [NUM_REGIONS-1:0][NUM_CLASSES-1:0] i_code,
     output logic          o_decision_valid,
     output decision_t     o_decision,
     output logic          o_idle
   );

``o_decision_valid`` and ``o_decision`` are registers and drive the trigger
port directly. ``o_idle`` is 1 when no event is in the decide pipeline.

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

oph_load
--------

.. code-block:: systemverilog

   module oph_load #(
     parameter int NUM_LANES = NUM_LANES_FULL
   ) (
     input  logic                  i_clk,
     input  logic                  i_rst_n,
     input  logic                  i_start,
     input  logic [AXI_ADDR_W-1:0] i_start_addr,
     output logic                  o_load_request,
     input  logic                  i_ingest_closed,
     input  logic                  i_pipe_idle,
     output logic                  o_model_valid,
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

``i_start`` pulses in the cycle the start write takes effect.
``o_load_request`` is high from that cycle (for an aligned start with no load
busy) until the load ends, and closes the ingest. ``o_busy`` covers the same
span. ``o_done`` or ``o_error`` pulses once when a load ends, together with
the final ``o_error_code``, ``o_crc`` and ``o_cycles``, which hold until the
next load ends. ``o_start_ignored`` pulses for a start while busy. Both
engines take the same load bus, and their readback results arrive in the same
cycle.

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
     output logic [AXI_ADDR_W-1:0] o_load_addr,
     input  logic                  i_model_valid,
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
     output logic [NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_class_en,
     output score_t [NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_thresh,
     output code_t  [NUM_REGIONS-1:0][NUM_CLASSES-1:0] o_code,
     output logic                  o_irq
   );

``o_hold``, ``o_load_start`` and the decision registers change in the cycle in
which the write's ``BVALID`` rises. ``i_count_parity`` pulses for a decision
with its parity flag set.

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

The testbench reaches the model RAMs by these paths, for engine ``e``, lane
``l`` and node level ``k``:

.. list-table::
   :header-rows: 1

   * - RAM
     - Path below ``oph_top``
   * - Node level ``k``
     - ``gen_engine[e].u_engine.gen_lane[l].u_lane.gen_level[k].u_ram``
   * - Leaf
     - ``gen_engine[e].u_engine.gen_lane[l].u_leaf.u_ram``
   * - Record FIFO
     - ``u_rec.u_ram``

A node RAM word is a ``node_word_t`` and a leaf RAM word a ``leaf_word_t``, at
the addresses of the image.
