Ophiuroid-BDT interface specification
=====================================

Ophiuroid-BDT takes candidate events of 64 signed 16-bit features on a 128-bit
AXI4-Stream, runs a boosted decision-tree ensemble over every accepted event
and issues one decision on the trigger port exactly ``L`` cycles after the
event's last beat. A record with all eight class scores leaves on a second
128-bit AXI4-Stream. Model images are read from DRAM through a 128-bit AXI4
read master, and you control the block through a 32-bit AXI4-Lite slave with
one interrupt.

This document specifies everything you can observe at the ports and
registers of ``oph_top``. Where it and any other document disagree, this one
decides. The reference model (``model/oph_model.py``) implements the
arithmetic and the image format given here. The file formats of the model
are in *Ophiuroid-BDT file formats*.

Clock and reset
---------------

The block has one clock, ``i_clk``, at 575 MHz, and one synchronous
active-low reset, ``i_rst_n``. One cycle of reset is enough. Every port is
sampled at the rising edge. In this document "cycle n" is the cycle that ends at rising edge n, and a
transfer "happens in cycle n" when its valid and ready are both high at edge
n.

Ports
-----

The sizes below are for every build. ``NUM_LANES`` (32 at full size) changes
only the model size and the image length.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_LANES``
     - 32
     - Lanes per engine, 1 to 32. Each lane holds 16 trees.

.. list-table:: Ports of ``oph_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_feat_tvalid``
     - in
     - 1
     - Feature stream valid
   * - ``o_feat_tready``
     - out
     - 1
     - High in every cycle outside reset
   * - ``i_feat_tdata``
     - in
     - 128
     - Eight features per beat
   * - ``i_feat_tuser``
     - in
     - 58
     - Invalid flags, region, coordinate
   * - ``i_feat_tlast``
     - in
     - 1
     - Last beat of an event
   * - ``o_trig_valid``
     - out
     - 1
     - One cycle per accepted event, no ready
   * - ``o_trig_seq``
     - out
     - 32
     - Sequence number
   * - ``o_trig_coord``
     - out
     - 48
     - Stage coordinate
   * - ``o_trig_region``
     - out
     - 2
     - Region
   * - ``o_trig_class``
     - out
     - 3
     - Winning class
   * - ``o_trig_score``
     - out
     - 25
     - Winning class score, two's complement
   * - ``o_trig_code``
     - out
     - 4
     - Trigger code, 0 when the decision does not pass
   * - ``o_trig_pass``
     - out
     - 1
     - Decision passes its threshold
   * - ``o_trig_parity_err``
     - out
     - 1
     - A model read for this event had an uncorrectable error
   * - ``o_trig_limited``
     - out
     - 1
     - The decision passed and was limited by its bucket
   * - ``i_ch2_tvalid``
     - in
     - 1
     - Second channel stream valid
   * - ``o_ch2_tready``
     - out
     - 1
     - High in every cycle outside reset
   * - ``i_ch2_tdata``
     - in
     - 128
     - Eight second-channel features per beat
   * - ``i_ch2_tuser``
     - in
     - 58
     - Invalid flags, coordinate
   * - ``i_ch2_tlast``
     - in
     - 1
     - Last beat of a record
   * - ``o_rec_tvalid``
     - out
     - 1
     - Record stream valid
   * - ``i_rec_tready``
     - in
     - 1
     - Record stream ready
   * - ``o_rec_tdata``
     - out
     - 128
     - Record beat
   * - ``o_rec_tlast``
     - out
     - 1
     - Last beat of a record
   * - ``o_dram_arvalid``
     - out
     - 1
     - Read address valid
   * - ``i_dram_arready``
     - in
     - 1
     - Read address ready
   * - ``o_dram_arid``
     - out
     - 4
     - Always 0
   * - ``o_dram_araddr``
     - out
     - 40
     - Byte address, 256-byte aligned
   * - ``o_dram_arlen``
     - out
     - 8
     - Always 15 (16 beats)
   * - ``o_dram_arsize``
     - out
     - 3
     - Always 4 (16 bytes)
   * - ``o_dram_arburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``i_dram_rvalid``
     - in
     - 1
     - Read data valid
   * - ``o_dram_rready``
     - out
     - 1
     - Read data ready
   * - ``i_dram_rid``
     - in
     - 4
     - Read ID, ignored
   * - ``i_dram_rdata``
     - in
     - 128
     - Read data
   * - ``i_dram_rresp``
     - in
     - 2
     - Read response
   * - ``i_dram_rlast``
     - in
     - 1
     - Last beat of a burst
   * - ``i_csr_awvalid``
     - in
     - 1
     - Write address valid
   * - ``o_csr_awready``
     - out
     - 1
     - Write address ready
   * - ``i_csr_awaddr``
     - in
     - 12
     - Write byte address
   * - ``i_csr_wvalid``
     - in
     - 1
     - Write data valid
   * - ``o_csr_wready``
     - out
     - 1
     - Write data ready
   * - ``i_csr_wdata``
     - in
     - 32
     - Write data
   * - ``i_csr_wstrb``
     - in
     - 4
     - Byte strobes
   * - ``o_csr_bvalid``
     - out
     - 1
     - Write response valid
   * - ``i_csr_bready``
     - in
     - 1
     - Write response ready
   * - ``o_csr_bresp``
     - out
     - 2
     - Write response
   * - ``i_csr_arvalid``
     - in
     - 1
     - Read address valid
   * - ``o_csr_arready``
     - out
     - 1
     - Read address ready
   * - ``i_csr_araddr``
     - in
     - 12
     - Read byte address
   * - ``o_csr_rvalid``
     - out
     - 1
     - Read data valid
   * - ``i_csr_rready``
     - in
     - 1
     - Read data ready
   * - ``o_csr_rdata``
     - out
     - 32
     - Read data
   * - ``o_csr_rresp``
     - out
     - 2
     - Read response
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high, level

The AXI4-Lite protection signals and the AXI4 read attributes not listed
(``ARLOCK``, ``ARCACHE``, ``ARPROT``, ``ARQOS``) are not present. Tie them to
their defaults in your interconnect.

Feature stream
--------------

An event is eight beats framed by ``TLAST``. Beat ``b`` (0 to 7) carries
features ``8b`` to ``8b+7``.

.. list-table:: Beat layout
   :header-rows: 1

   * - Bits
     - Field
     - Beats
   * - ``TDATA[16j+15:16j]``
     - Feature ``8b+j``, signed
     - every beat
   * - ``TUSER[j]``, j = 0 to 7
     - Feature ``8b+j`` is invalid
     - every beat
   * - ``TUSER[9:8]``
     - Region (0 to 3)
     - first beat, ignored on the others
   * - ``TUSER[57:10]``
     - Stage coordinate
     - first beat, ignored on the others

``o_feat_tready`` is high in every cycle that follows an edge at which
``i_rst_n`` was sampled high. ``TVALID`` may drop within an event or between events for any
number of cycles.

Event outcomes
--------------

Every event that starts at the port ends in exactly one of four outcomes. The
conditions are checked in the order of the table, and the first that holds
decides. The four counters therefore add up to the events seen.

.. list-table:: Event outcomes
   :header-rows: 1

   * - Outcome
     - Condition
     - Counter and interrupt cause
   * - Overrun
     - The first beat arrives fewer than 8 cycles after the first beat of the
       previous event, whatever that event's outcome. Or one engine is fenced
       in the cycle of the first beat, and the first beat arrives fewer than 9
       cycles after the last beat of the last event that was not an overrun
       (see Engine fencing).
     - ``OVERRUN``
   * - Rejected
     - In any cycle from the first beat to the deciding beat the ingest is
       closed, or at the deciding beat the copy of the bank that the event
       would use is not valid in the event's engine (``COPY_VALID``, see Model
       banks and Engine fencing).
     - ``REJECTED``, ``REJECT``
   * - Framing error
     - ``TLAST`` on a beat before the eighth, or no ``TLAST`` on the eighth beat.
     - ``FRAMING``, ``FRAMING``
   * - Accepted
     - Otherwise. The outcome is decided at the eighth beat.
     - ``ACCEPTED``

An event that is not accepted is discarded up to and including its ``TLAST``
beat. An event without ``TLAST`` on its eighth beat therefore continues until
a beat with ``TLAST``, and the next event starts after it.

The outcome of a short event is decided at its ``TLAST`` beat, that of an
overrun at its first beat and that of every other event at its eighth beat.
This beat is the event's deciding beat.
Its counter and interrupt cause show it from the second cycle after that beat.
A clear of the counter or cause whose ``BVALID`` rises in that same cycle
leaves the counter at 1 and the cause set.

The ingest is closed while ``CTRL.HOLD`` is 1 and while a direct load is
requested, pending or running. A background load leaves it open. A ``CTRL``
write or a ``LOAD_CTRL.START`` write takes effect
in the cycle in which its ``BVALID`` first rises. An event whose eighth beat
arrives in that cycle or later is rejected. An event whose eighth beat arrived
earlier completes normally. A misaligned start (see Model load) does not close
the ingest.

After reset the first event is never an overrun. Only accepted events advance
the sequence number, which starts at 0 after reset, increments by one per
accepted event and wraps at 2^32. With both engines in service, accepted
events go to the two engines in turn, engine 0 first after reset, so the event
with sequence number n runs on engine n mod 2 until an engine is fenced.

Decision arithmetic
-------------------

Trees
~~~~~

The model holds ``16 x NUM_LANES`` trees of depth 7 (512 at full size), eight
classes and four region models. Tree ``t`` has a tag of enable, model (0 to 3)
and class (0 to 7). A tree of depth ``d`` below 7 is padded to depth 7 in the
image so that every tree takes seven node decisions and ends at one of 128
leaves. The packer fills the nodes below the last level of a tree of depth
``d`` with feature 0, threshold -32768 and default-left 0, and repeats leaf
``j`` at the depth-7 leaves ``j x 2^(7-d)`` to ``(j+1) x 2^(7-d) - 1``.

A node holds a signed 16-bit threshold, a 6-bit feature index and a
default-left bit. At a node the walk goes:

* to the default side (left when default-left is 1) when the feature is
  invalid,
* left when the feature is less than the threshold, as signed numbers,
* right when the feature is equal to or greater than the threshold.

The path starts at 0. At each level it becomes ``2 x path`` going left and
``2 x path + 1`` going right, so after level 6 it is the leaf index 0 to 127.
Level ``k`` (0 to 6) of a tree holds ``2^k`` nodes, indexed by the path taken
so far.

Scores
~~~~~~

For an event of region ``r`` a tree contributes its leaf value to its class
when its enable bit is 1 and its model equals ``r``, and contributes nothing
otherwise. Leaf values are signed 16-bit.

The score of class ``c`` is the sum of all contributions to ``c`` plus the
bias ``BIAS[r][c]`` (signed 25-bit, from the image), computed exactly and then
saturated to the 25-bit range -2^24 to 2^24-1. Because 512 leaves stay within
2^24 in magnitude, only the bias can push a sum past the rails.

Decision
~~~~~~~~

The candidates of an event of region ``r`` are the classes whose bit is set in
``CLASS_EN[r]``. The decision registers ``CLASS_EN``, ``THRESH``, ``CODE`` and
``LIMIT_MAP`` are those of the event's bank (see Model banks). The winner is
the candidate with the highest score, and the lowest class index wins a tie. The decision passes when the winner's score is
equal to or greater than ``THRESH[r][winner]``. The trigger code is
``CODE[r][winner]`` when the decision passes and 0 otherwise. When no class is
enabled the decision reports class 0, score 0, no pass and code 0.

The registers used by one decision are sampled together in one cycle, so a
register write lands either wholly before or wholly after any decision. A
trigger that leaves before the write's ``BVALID`` rises uses the old value, and
one that leaves 8 or more cycles after it uses the new value.

Trigger port
------------

For every accepted event, ``o_trig_valid`` is high for exactly one cycle,
``L = 74`` cycles after the event's eighth beat: when the eighth beat happens
in cycle n, ``o_trig_valid`` is high in cycle n + 74. The other trigger outputs
are valid in that cycle and hold no meaning in others. ``L`` is the same for
every event, region, model, tree depth, model bank, swap, register setting,
limit, second-channel match and record backpressure. Triggers leave in event order. The trigger port has no ready, and
nothing at any other port can delay or suppress a trigger.

``o_trig_score`` is the winner's score, also when the decision does not pass.
``o_trig_parity_err`` is 1 when any node or leaf read of any tree for this
event had an uncorrectable error, whether or not the tree contributed (see
Error correction and scrub). A corrected error changes nothing on the trigger
port. ``o_trig_limited`` is 1 when the decision passed its threshold and was
limited by its bucket, in which case ``o_trig_pass`` and ``o_trig_code`` are 0
(see Trigger limits).

Record stream
-------------

Every decision also produces a record of three beats, with ``TLAST`` on the
third. A record is queued only when the record FIFO has room for all three of
its beats. The record of a trigger in cycle T is queued when at most 125 beats
of earlier records had not been taken by the sink by cycle T - 1. Otherwise the
whole record is dropped, ``REC_DROPPED`` increments and the ``REC_DROP`` cause
is set. Outside reset the stream therefore never carries part of a record, and
records that leave are in event order. The FIFO holds 128 beats,
or 42 records. With the sink stalled from an empty FIFO, the first 42 records
are kept and every later one is dropped until the sink takes beats again.
``REC_SENT`` increments on the ``TLAST`` beat of each record that leaves.

.. list-table:: Record beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Sequence number
   * - 79:32
     - Stage coordinate
   * - 81:80
     - Region
   * - 82
     - 0
   * - 83
     - Matched: a second-channel record was selected for this event (see
       Second sensor channel)
   * - 86:84
     - Class
   * - 87
     - Bank of the event
   * - 91:88
     - Trigger code
   * - 92
     - Pass
   * - 93
     - Uncorrectable error, as ``o_trig_parity_err``
   * - 94
     - Corrected error: a model read for this event had a corrected error
   * - 95
     - Limited, as ``o_trig_limited``
   * - 127:96
     - Winning score, sign-extended to 32 bits

Beat 1 carries the scores of classes 0 to 3 and beat 2 those of classes 4 to
7, class ``c`` of the beat in bits ``32(c mod 4)+31`` to ``32(c mod 4)``, each
sign-extended to 32 bits. Every field of a record but the bank equals the same
field of the event's trigger, and the corrected-error and matched bits have no
trigger field.

Model image
-----------

A model image is a sequence of 128-bit beats in DRAM, beat ``i`` at byte
address ``base + 16i`` in little-endian byte order, so byte 0 of a beat is bits
7:0. Fields inside a beat are numbered from bit 0. The image length in beats
is fixed by ``NUM_LANES``.

.. list-table:: Image sections, in order
   :header-rows: 1

   * - Section
     - Beats
     - At 32 lanes
   * - Header
     - 1
     - 1
   * - Bias table
     - 8
     - 8
   * - Slot tags
     - ``NUM_LANES``
     - 32
   * - Node vectors
     - ``2032 x NV``, ``NV = ceil(24 x NUM_LANES / 128)``
     - 12,192
   * - Leaf vectors
     - ``2048 x LV``, ``LV = ceil(16 x NUM_LANES / 128)``
     - 8,192
   * - CRC trailer
     - 1
     - 1
   * - Padding to a multiple of 16 beats
     - 0 to 15
     - 6

At 32 lanes the image is 20,426 beats, or 20,432 with padding (1,277 bursts).
At 2 lanes it is 4,092 beats, or 4,096 with padding (256 bursts).

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 31:0
     - Magic
     - ``0x4F504842``
   * - 39:32
     - Format version
     - 1
   * - 47:40
     - Lanes
     - ``NUM_LANES``
   * - 55:48
     - Slots per lane
     - 16
   * - 63:56
     - Depth
     - 7
   * - 71:64
     - Classes
     - 8
   * - 79:72
     - Regions
     - 4
   * - 111:80
     - Image beats, trailer included, padding excluded
     - 20,426 at 32 lanes
   * - 127:112
     - Reserved, ignored
     - 0

The bias table holds 32 fields of 32 bits, field ``8r + c`` for region ``r``
and class ``c``, four fields per beat with field ``4i + j`` in bits
``32j+31:32j`` of bias beat ``i``. Bits 24:0 of a field are the signed bias and
bits 31:25 are ignored.

Slot tag beat ``l`` belongs to lane ``l``. Byte ``s`` of it is the tag of slot
``s``: bit 0 enable, bits 2:1 model, bits 5:3 class, bits 7:6 ignored.

Tree ``t`` sits in lane ``t div 16``, slot ``t mod 16``.

A node vector holds one node of every lane at the same level and address. The
vectors run level 0 to level 6, and within level ``k`` through addresses 0 to
``16 x 2^k - 1``, where the address of a node is ``slot x 2^k + path``. The
vector is ``NV`` beats. Lane ``l``'s 24-bit field is at bits ``24l+23:24l`` of
the vector, counted across its beats from bit 0 of its first beat. Field bits
15:0 are the threshold, bits 21:16 the feature index, bit 22 default-left, and
bit 23 is ignored. Bits beyond the last lane are ignored.

A leaf vector holds one leaf of every lane at the same address ``slot x 128 +
leaf index``, for addresses 0 to 2047 in order. Lane ``l``'s signed 16-bit
value is at bits ``16l+15:16l`` of the ``LV``-beat vector.

The CRC trailer carries in bits 31:0 the CRC-32 of every byte of every beat
before it, as zlib's ``crc32`` computes it (reflected polynomial
``0xEDB88320``, initial value and final XOR ``0xFFFFFFFF``). Its bits 127:32
and the padding beats are read but ignored.

Model load
----------

This section describes the direct load, which replaces the model of the
active bank while the ingest is closed. The background load, which fills the
other bank while events are decided, is described under Model banks. Both
read and check the image in the same way.

You load a model as follows:

1. Write the image's byte address to ``LOAD_ADDR_LO`` and ``LOAD_ADDR_HI``. It
   must be 256-byte aligned.
2. Optionally set ``CTRL.HOLD`` and write the decision registers once
   ``STATUS.MODEL_VALID`` has dropped (see Recipe change).
3. Write 1 to ``LOAD_CTRL.START``.
4. Wait for the ``LOAD_DONE`` or ``LOAD_ERR`` cause, or poll
   ``STATUS.LOAD_BUSY``.

A start closes the ingest in the cycle its ``BVALID`` rises. The loader then
waits until every accepted event has left the trigger port, which takes at most
``L + 8`` cycles, and drops ``STATUS.MODEL_VALID``. It reads the image with
16-beat INCR bursts of ID 0, at most 32 outstanding, and accepts read data in
every cycle (``RREADY`` is high whenever a read is outstanding). It checks the
header, computes the CRC over every beat before the trailer, writes the model
into both engines as it arrives, and compares the CRC. It then reads back
every model memory and table of the bank in both engines and checks the
error-correcting code of every word and a signature of the data. On success ``STATUS.MODEL_VALID`` rises, ``LOAD_DONE``
is set and the ingest opens again for the next event that starts. A full
image at 32 lanes is loaded and verified within 24,000 cycles of the start
write's ``BVALID`` at a DRAM read latency of 300 cycles. This holds for a
background load under events at full rate too.

A load ends in one cycle, E. From cycle E, ``STATUS.LOAD_BUSY`` and
``STATUS.INGEST_CLOSED`` (unless ``CTRL.HOLD`` is 1) are 0, ``STATUS.MODEL_VALID``
is 1 after a successful load, a start whose ``BVALID`` rises in cycle E or later
is accepted, and an event whose first beat comes in cycle E or later is
accepted when it meets the other conditions. The ``LOAD_DONE`` or ``LOAD_ERR``
cause, ``LOAD_STATUS``, ``LOAD_CRC`` and ``LOAD_CYCLES`` show the end from cycle
E + 1, so ``o_irq`` rises in cycle E + 2 when the cause is enabled.
``LOAD_CYCLES`` is E - b, where b is the cycle in which the start's ``BVALID``
rises.

A load that fails stops writing, takes every read beat still outstanding, and
ends with ``STATUS.MODEL_VALID`` at 0, the error code in
``LOAD_STATUS.ERR_CODE`` and ``LOAD_ERR`` set. The model memories then hold a
partial image, and every event is rejected until a later load succeeds. When
the block reports the end of a load, ``o_dram_arvalid`` is low and no read is
outstanding.

.. list-table:: Load error codes
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - ``OK``
     - No error
   * - 1
     - ``HEADER``
     - Wrong magic or format version
   * - 2
     - ``GEOMETRY``
     - Lanes, slots, depth, classes, regions or image beats differ from the
       hardware
   * - 3
     - ``READ``
     - A read beat came back with ``RRESP`` other than OKAY
   * - 4
     - ``CRC``
     - The trailer's CRC differs from the CRC computed
   * - 5
     - ``READBACK``
     - A memory or table read back differs from what was written
   * - 6
     - ``ECC``
     - A word read back has a nonzero syndrome, corrected or not
   * - 7
     - ``MISALIGNED``
     - The start address has one of bits 7:0 set

The header is checked first and an image with a bad header is not written.
A misaligned start of either kind issues no read, does not close the ingest and
leaves every bank and ``STATUS.MODEL_VALID`` as they were. A misaligned start
ends in cycle b + 1.
A start of either kind while a load is pending or running or a swap is
armed, and a ``LOAD_CTRL`` write with both ``START`` and ``SHADOW`` set, is
ignored whatever its address and sets ``LOAD_STATUS.START_IGNORED``. A start in the cycle in which a load reports its
end is accepted. When several errors occur in one load, the first in image
order is reported, and the readback errors come last. A readback with both a
nonzero syndrome and a mismatch reports ``ECC``. A read error on a padding beat
still reports ``READ``, because readback starts only after every beat of the
image has arrived.

``LOAD_CRC`` holds the CRC computed over the beats that arrived before the
trailer, or before the error that ended the load. A misaligned start reports
``LOAD_CYCLES`` 1 and ``LOAD_CRC`` 0.

Recipe change
-------------

``THRESH``, ``CLASS_EN`` and ``CODE`` are live registers outside the image. To
change the model and its recipe together without any event decided by a mix
of the two, set ``CTRL.HOLD`` before the start, write the decision registers
after the start, and clear ``CTRL.HOLD`` after ``LOAD_DONE``. While
``CTRL.HOLD`` is 1 every event is rejected. Events already accepted before
the hold are decided with the registers as they were when each decision was
made (see Decision).

Model banks
-----------

Every engine holds two banks of the model, 0 and 1. A bank is a whole model
image: the node levels and leaves of every lane, the slot tags and the bias
table. ``CLASS_EN``, ``THRESH``, ``CODE`` and ``LIMIT_MAP`` also exist once per
bank, and a bank together with its decision registers is a recipe. Every accepted event
is computed with one bank and decided with that bank's registers from start
to end, whatever happens to the other bank or to ``ACTIVE_BANK`` while it is
in flight. An event is in flight from the cycle after its deciding beat up to
and including its trigger cycle.

``STATUS.ACTIVE_BANK`` names the bank that the next accepted event uses unless
a swap is due. ``STATUS.BANK_VALID`` has one bit per bank, set when the bank
was loaded, checked and read back without error. ``STATUS.MODEL_VALID`` is
``BANK_VALID`` of the active bank. After reset ``ACTIVE_BANK`` is 0, no bank
is valid and no swap is armed. Software that never swaps uses bank 0 alone at
the register offsets of version 1.0 and sees the behaviour of version 1.0.

The bank that an event would use is the armed swap's new bank when a swap is
armed and the event's sequence number equals ``SWAP_SEQ``, and ``ACTIVE_BANK``
otherwise, both taken at its deciding beat. An event whose bank is not valid
at its deciding beat is rejected. An accepted event carries its bank in bit 87
of its record's beat 0 and, for an error found by its walk, in the log
registers.

Background load
~~~~~~~~~~~~~~~

A write of 1 to ``LOAD_CTRL.SHADOW`` starts a background load into the bank
that is not active. It leaves the ingest open and events keep being decided
with the active bank, so none is rejected because of it. Unless the start is
misaligned, ``STATUS.LOAD_BUSY`` is 1 and ``BANK_VALID`` of the target bank is 0
from the cycle after its ``BVALID``. The loader then waits until no event of
the target bank is in flight, which matters only right after a swap and takes
at most ``L + 8`` cycles. It
then reads, checks, writes and reads back the image exactly as a direct load
does, in the target bank of both engines. A success sets ``BANK_VALID`` of the
target bank and ``LOAD_DONE``, and changes no other bank and no
``ACTIVE_BANK``. A failure leaves the target bank invalid and sets
``LOAD_ERR``. Readback errors of a background load go only to its
result, as ``ECC`` or ``READBACK`` in ``LOAD_STATUS.ERR_CODE`` and per engine
in ``RB_FAIL``. They never mark an event
or reach a log. ``LOAD_STATUS.BANK`` names the target bank of the
last load that started, whether or not it wrote anything. It changes at the
start, unlike the other fields of ``LOAD_STATUS``, which show the end.

A direct load (``LOAD_CTRL.START``) always writes the active bank in place, as
described under Model load. It leaves ``ACTIVE_BANK``, the other bank and the
other bank's decision registers alone.

Swap
~~~~

To swap to a new recipe without stopping traffic:

1. Load the inactive bank with a background load and wait for ``LOAD_DONE``.
2. Write the inactive bank's decision registers.
3. Write the sequence number of the first event that must use the new bank to
   ``SWAP_SEQ``. ``NEXT_SEQ`` reads the sequence number that the next
   accepted event will get.
4. Write 1 to ``SWAP_CTRL.ARM``.
5. Wait for the ``SWAP_DONE`` cause, or poll ``SWAP_STATUS``.

While a swap is armed, the accepted event whose sequence number equals
``SWAP_SEQ`` is the first to use the new bank, and every later event uses it
too. Sequence numbers advance by one per accepted event, so the swap happens
at an event boundary with no event rejected and no change to ``L``. When that
event's deciding beat happens in cycle m, ``ACTIVE_BANK`` changes and the
swap disarms from cycle m + 1. ``STATUS.ACTIVE_BANK``, ``SWAP_STATUS.ARMED``,
``SWAP_STATUS.DONE``, ``SWAP_LAST_SEQ`` and the ``SWAP_DONE`` cause show the
swap from cycle m + 2. A load start whose ``BVALID`` rises in cycle m + 1 or
later finds the swap disarmed and is accepted. The old bank stays valid, so you can swap back later
without a load.

A ``SWAP_SEQ`` write, an arm and a cancel whose ``BVALID`` rises in cycle n are
each checked in cycle n + 1 against the state of that cycle. ``NEXT_SEQ`` in
cycle n + 1 counts every event accepted up to cycle n.

* An arm is refused when in cycle n + 1 a swap is already armed, the inactive
  bank is not valid or has ``BANK_UE`` set (see Error correction and scrub),
  a load is pending or running, or ``SWAP_SEQ`` is behind,
  that is when ``SWAP_SEQ - NEXT_SEQ`` taken as a signed 32-bit number is
  negative. An arm that is not refused applies to every event whose deciding
  beat is in cycle n + 1 or later, and ``SWAP_STATUS.ARMED`` shows it from
  cycle n + 3. An arm for the very next event
  (``SWAP_SEQ`` equal to ``NEXT_SEQ``) is therefore taken by that event even
  when its deciding beat is in cycle n + 1.
* When the event with ``SWAP_SEQ`` is accepted in cycle n, before the arm is
  checked, ``SWAP_SEQ`` is behind in cycle n + 1 and the arm is refused.
* A ``SWAP_SEQ`` write is refused while a swap is armed in cycle n + 1.
  Otherwise ``SWAP_SEQ`` takes the new value in cycle n + 1.
* A cancel disarms from cycle n + 1: an event whose deciding beat is in cycle
  n + 1 or later does not swap. A swap already done in cycle n or earlier
  stays done. A cancel with no swap armed does nothing.
* A ``SWAP_CTRL`` write with both ``ARM`` and ``CANCEL`` set is refused.
* A ``SWAP_SEQ`` write with no byte strobe set writes nothing and is neither
  checked nor refused.

A refused request changes nothing but ``SWAP_STATUS.REFUSED`` and the
``SWAP_ERR`` cause, which it sets from cycle n + 3. An armed swap stays armed
with the ``SWAP_SEQ`` that was checked at its arm.

Because an armed swap blocks every load start and a running load blocks every
arm, a load start and an arm never both take effect. Whichever has its
``BVALID`` first wins. An arm that comes second is refused, and a start that
comes second is ignored with ``START_IGNORED``.

Decision registers of a bank in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bank 0's decision registers are at the offsets of version 1.0 and bank 1's are
0x400 above them. Both sets can be read at any time. The active bank's
registers are live, as in version 1.0. A write to a decision register of bank
b is held back while events of bank b are in flight and either b is not
active, or a swap is armed (or an arm is being checked) with ``SWAP_SEQ``
equal to ``NEXT_SEQ``, so that the next accepted event leaves b. The write
commits in the first cycle in which neither holds, and it takes effect and
its ``BVALID`` rises in the next. Otherwise the write completes at once. The
second condition covers a write whose ``BVALID`` would fall in the cycle right
after a swap's deciding beat, when the old bank has just become inactive.
While it holds, the only event that can be accepted is the swapping one, so
the events of bank b leave within ``L + 8`` cycles whether or not traffic goes
on. No event is therefore decided with one bank's model and a mix of two
recipes. After a swap at event S the events of
the old bank leave within ``L + 8`` cycles, and a write to the old bank
waits at most that long. The write channel holds no other write meanwhile,
and reads go on.

A write to the registers of the bank that an armed swap will activate
completes at once when no event of that bank is in flight. After a swap back
within ``L + 8`` cycles, events of that bank can still be in flight, and the
write is held as above. The events of
the swap are decided with those registers as they stand at each decision.

Error correction and scrub
--------------------------

Every word of every node level and leaf memory, in both banks of both engines,
is stored with six check bits of a single-error-correcting,
double-error-detecting (SECDED) Hsiao code. The model image carries data only,
and the block computes the check bits as it writes each word. The slot tags,
the bias tables and the registers are not covered.

.. list-table:: Stored words
   :header-rows: 1

   * - Word
     - Bits
     - Fields
   * - Node
     - 29
     - [15:0] threshold, [21:16] feature index, [22] default-left, [28:23]
       check bits 0 to 5
   * - Leaf
     - 22
     - [15:0] leaf value, [21:16] check bits 0 to 5

Data bit i of a word is bit i of the stored word, and check bit j is stored
word bit 23 + j of a node word and 16 + j of a leaf word. Check bit j is the
XOR of the data bits in its row of the table below. A leaf word uses data bits
0 to 15 only.

.. list-table:: Check bits
   :header-rows: 1

   * - Check bit
     - Node data bits
     - Leaf data bits
   * - 0
     - 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 20, 21, 22
     - 0, 1, 2, 3, 4, 5, 6, 7, 8, 9
   * - 1
     - 0, 1, 2, 3, 10, 11, 12, 13, 14, 15, 20, 21, 22
     - 0, 1, 2, 3, 10, 11, 12, 13, 14, 15
   * - 2
     - 0, 4, 5, 6, 10, 11, 12, 16, 17, 18, 20, 21, 22
     - 0, 4, 5, 6, 10, 11, 12
   * - 3
     - 1, 4, 7, 8, 10, 13, 14, 16, 17, 19, 20, 21
     - 1, 4, 7, 8, 10, 13, 14
   * - 4
     - 2, 5, 7, 9, 11, 13, 15, 16, 18, 19, 20, 22
     - 2, 5, 7, 9, 11, 13, 15
   * - 5
     - 3, 6, 8, 9, 12, 14, 15, 17, 18, 19, 21, 22
     - 3, 6, 8, 9, 12, 14, 15

The column of data bit i is the set of check bits that cover it. The syndrome
of a word read is its stored check bits XOR the check bits computed from its
stored data. A word is decoded as follows:

* A zero syndrome is clean.
* A syndrome equal to the column of a data bit of the word is a corrected
  error (CE), and that data bit is inverted.
* A syndrome with exactly one bit set is a CE in that check bit, and the data
  is used as stored.
* Any other syndrome is an uncorrectable error (UE), and the data is used as
  stored. Every double-bit error is a UE, and so is a leaf syndrome that equals
  the column of node data bit 16 to 22.

Errors seen by an event
~~~~~~~~~~~~~~~~~~~~~~~

Every node and leaf read of the walk is decoded, and the walk uses the
corrected word, so a CE never changes a decision. An event's reads are all
node and leaf reads of its 16 slots in every lane, including slots outside its
region.

* An event with any CE has bit 94 (corrected) of its record's beat 0 set and
  increments ``CORRECTED``, also when the lane and slot of that CE report a UE.
  Its trigger is unchanged.
* An event with any UE has ``o_trig_parity_err`` and bit 93 of its record set
  and increments ``UNCORRECTABLE``, as a parity error did in version 1.1.

Each lane reports at most one error per tree slot: its first UE along the walk
(level 0 to 6, then the leaf) if it has one, and otherwise its first CE. Per
engine and slot, the lowest lane that reports a UE sends a UE report, and the
lowest lane that reports a CE sends a CE report. A UE report sets the
``ECC_UE`` cause and goes to the uncorrectable log, and a CE report sets the
``ECC_CE`` cause and goes to the corrected log. Both logs hold walk reports
only, so their sequence number always names an event. A UE report also sets
``BANK_UE`` of the event's bank. An engine sends the reports of an event's slots one slot per
cycle in slot order, slot s in cycle d + s + 46 when the event's deciding beat
is in cycle d, and reports from both engines in one cycle are captured engine 0
first. The reports of an event therefore reach the logs and causes before its
trigger. A UE or CE report in cycle r sets its cause from cycle r + 1.
``UNCORRECTABLE`` and ``CORRECTED`` count a decision from the cycle after its
trigger.

A report names the engine, bank, lane, memory (0 to 6 for a node level, 7 for
the leaf), address within that memory, syndrome and sequence number. The node
address at level k is the slot number times 2^k plus the k path bits taken
(0 for left), and the leaf address is the slot number times 128 plus the seven
path bits.

Scrub
~~~~~

With ``SCRUB_CTRL.ENABLE`` set, each engine's scrubber reads every word of each
bank that is valid and not the target of a load, corrects what it can, and
writes the corrected word back. Each bank has its own sweep position, from 0 to
2,047. Position i reads leaf address i and node word i of the bank, where the
node words are counted level by level: level k holds words 16(2^k - 1) to
16(2^(k+1) - 1) - 1, so positions 2,032 to 2,047 read the leaf only. Every
word is therefore read once per sweep. The position of a bank moves on once
both of its reads are made, returns to 0 after 2,047, and then the bank's
count of completed sweeps (``SCRUB_SWEEPS``) increments.

The walk always has a model memory first, then the loader, then the scrubber,
so the scrubber never delays an event, never changes ``L`` and never lowers
throughput. Each read of a bank goes to a memory in a cycle in which the walk
does not use it, and the two reads of one position can be made in different
cycles. The two banks are swept independently. The inactive bank and an idle
active bank are swept at up to one position per cycle, and a bank whose events
keep its memories busy is swept only in the gaps. Under unbroken full-rate
traffic the walk reads every memory of the active bank in every cycle, so the
active bank's sweep stands still while the inactive bank's goes on. To sweep
the words that the walk is using, load the same image into the inactive bank
with a background load and swap to it. The old bank is then inactive and is
swept at full rate. ``SCRUB_CTRL.INTERVAL`` adds that many idle cycles between
two reads of one bank. A new ``INTERVAL`` applies from the next read of each
bank, and a wait already begun runs out. Clearing ``ENABLE`` stops new reads
and keeps the positions.

A CE found by the scrubber is counted in ``SCRUB_CE``, and its lane queues the
corrected word, with new check bits, for writing back to the same address. The
scrubber issues no read of that bank while any lane has a write-back of it
queued, and each queued word is written in the first cycle its memory is free.
Each lane queues at most two node words and two leaf words per bank. A CE found
while its queue is full is counted and reported but not written back, and the
next sweep finds it again. A UE found by the scrubber is counted in
``SCRUB_UE`` and its word is left as it is. ``SCRUB_CE`` and ``SCRUB_UE`` count
scrub reads, one bank and one position in one engine, with at least one CE or
UE in any lane. Here a scrub read is what one engine issues to one bank in
one cycle, so the leaf and node words of one position count once when they are
read together and twice when they are read in different cycles. A scrub
finding never marks an event.

The scrub log captures the first finding, CE or UE, with its engine, bank,
lane, memory, address and syndrome. Each engine sends at most one report per
cycle. When one read finds several errors, the report names the lowest lane,
and the node word before the leaf word of that lane. When both banks of an
engine find errors in one cycle, bank 0's finding is the report and bank 1's
is counted only. Reports of both engines in one cycle are captured engine 0
first. A scrub UE also
sets ``BANK_UE`` of its bank and the ``ECC_UE`` cause, but only while that
bank's ``BANK_UE`` is 0. A later scrub UE of a bank whose ``BANK_UE`` is set
is counted only, so that a bad word found on every sweep does not fill the
log. ``BANK_UE`` of a bank clears when a load of that bank starts, and an arm
of a swap to a bank with ``BANK_UE`` set is refused.

A sweep of a valid bank that the walk leaves free, with ``INTERVAL`` at 0 and
no CE, takes 2,048 cycles, one position per cycle, and with ``INTERVAL`` at N
it takes 2,047(N + 1) + 1 cycles. Each word written back adds at most 32
cycles.

Loads and the scrubber
~~~~~~~~~~~~~~~~~~~~~~

A load of either kind owns its target bank from the cycle after its start's
``BVALID``. From that cycle the scrubber issues no read or injection command to
the bank, discards the findings of its reads still in flight (they are neither
counted nor reported, although a lane can still write a corrected word back
until the release), aborts an injection into the bank whose write it has
not issued, and sets the bank's position to 0. Once every read issued before
has reached the lanes, it drops the bank's write-backs still queued in every
lane and releases the bank, within 32 cycles of the start. A write-back or an
injection write issued before the start can still reach the memory until the
release. The loader writes nothing to the bank before the release, so no scrub
or injection write can land on a word of the new image. The bank's sweep
starts again in the cycle after the load ends, when the load has made it
valid.

Error injection
~~~~~~~~~~~~~~~

``ECC_INJECT`` plants an error in one stored word without a backdoor. Write
the word's engine, bank, lane, memory and address to ``ECC_INJECT_WHERE`` and
one or two bit positions to ``ECC_INJECT_BITS``, then write 1 to
``ECC_INJECT_CTRL.GO``. The engine's scrubber reads the word, inverts those
bits without computing new check bits, and writes it back, as one
read-modify-write in free cycles of that memory. One bit gives a CE and two
give a UE. The injection runs whether or not ``SCRUB_CTRL.ENABLE`` is set, and
the sweep of the other bank goes on meanwhile. While an injection is pending,
its own bank issues no sweep read.

.. list-table:: Injection states
   :header-rows: 1

   * - ``STATE``
     - Name
     - Meaning
   * - 0
     - ``IDLE``
     - No injection since reset
   * - 1
     - ``PENDING``
     - Accepted and not yet written
   * - 2
     - ``DONE``
     - Written. The stored word has changed no later than 16 cycles after
       ``STATE`` reads ``DONE``.
   * - 3
     - ``REFUSED``
     - Not carried out, see below
   * - 4
     - ``ABORTED``
     - Cancelled, or its bank was claimed by a load start or became invalid,
       before its write

A ``GO`` is refused when the lane is not below the lane count, the address is
not below the memory's depth, a bit position is not below the word's width,
``TWO`` is set with ``SECOND`` equal to ``FIRST``, the bank is not valid, or a
load of the bank is pending or running. ``SECOND`` is checked only when ``TWO`` is set. A ``GO`` while an injection
is pending is ignored, and a pending injection keeps the fields it was started
with when ``ECC_INJECT_WHERE`` or ``ECC_INJECT_BITS`` is written. ``STATE``
shows the outcome of a ``GO`` (``PENDING`` or ``REFUSED``) no later than 8
cycles after its ``BVALID``. Writing 1 to ``ECC_INJECT_CTRL.CANCEL`` aborts a pending
injection, and a write with both bits set is a cancel only. No injection write is
issued after the cycle in which a cancel's ``BVALID`` rises or a load of its
bank starts. An injection whose write was issued before a load start reads
``DONE``, and its write reaches the memory before the load's first write.

The walk has the memory first, so an injection into a memory that the walk
reads in every cycle (the active bank under unbroken traffic) stays pending
until the traffic leaves a gap or the injection is cancelled. An event reads a
word either as it was before the injection's write or as it is after it.

With the scrub enabled, an injected CE can be found and repaired by the sweep
before an event reads it. To see a planted CE on events, disable the scrub, or
plant it at a position of its bank that the sweep has just passed
(``SCRUB_POSITION``) and send the events before the sweep comes round again.

Engine fencing
--------------

An engine whose copy of the model, or whose logic, has gone bad can be taken
out of service, or fenced. Every accepted event then runs through the other
engine. The block keeps one event per 8 cycles with both engines in service
(full rate) and one event per 16 cycles with one engine fenced (half rate),
and every decision leaves at the same ``L`` in both. At most one engine is
fenced at a time, so at least one engine is always in service. Software that
never fences sees the behaviour of version 1.2.

``FENCED`` has one bit per engine and resets to 0. You fence and unfence
through ``FENCE_CTRL.FENCE``, and with ``FENCE_CTRL.AUTO`` set the block fences
an engine by itself when that engine finds an uncorrectable error in the bank
its next events will use. One arbiter takes every request, from software and
from the automatic fence, so two requests can never fence both engines.

Engine choice and half rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine of an event is chosen at its first beat and never changes,
because its beats are written into that engine as they arrive. At a first
beat in cycle m that is not an overrun, the event goes to the engine in
service when ``FENCED`` has a bit set in cycle m. Otherwise it goes to the
engine that did not take the last accepted event, which is engine 0 after
reset. Only accepted events move that choice on, also across every fence and
unfence. An event that began before a fence took effect keeps its engine,
and events already accepted on an engine that is then fenced complete and are
decided at ``L`` as usual.

An engine needs 16 cycles between the last beats of two of its events. With
both engines in service the event of the other engine between them keeps
them apart. With one engine fenced nothing does, so the half-rate rule of the
outcome table applies: a first beat in a cycle in which ``FENCED`` has a bit
set is an overrun when it comes fewer than 9 cycles after the last beat of
the last event that was not an overrun. The last beat of an event is the beat
that ends it, that is its ``TLAST`` beat. The rule counts from the last such
event whichever engine took it, so an event that follows a switch to half
rate too closely is an overrun even when the engine in service was free. The
release-1.0 rule (8 cycles between first beats) is checked first and holds in
both modes.

A source that sends unbroken events one per 8 cycles at half rate therefore
has every second event accepted and the others counted as overruns, and a
source that sends one event per 16 cycles loses none. The first beats of
accepted events on one engine are at least 16 cycles apart in every mode and
across every fence and unfence.

Requests
~~~~~~~~

A ``FENCE_CTRL`` write with byte 0 enabled requests ``FENCED`` equal to the
``FENCE`` value written. A value equal to ``FENCED`` requests nothing. A
request is refused when the value is 3, when it differs from ``FENCED`` in
both bits (unfence one engine first, then fence the other), or when it
unfences an engine that may not return. A refused request changes nothing
else and sets ``FENCE_STATUS.REFUSED`` and the ``FENCE_ERR`` cause.

An engine may return to service only when, for every bank whose
``BANK_VALID`` is 1, its copy is valid (``COPY_VALID``) and its ``BANK_UE`` is
0, so that no event reaches a copy that was not loaded and checked.

A ``FENCE_CTRL`` write whose ``BVALID`` rises in cycle n is checked in cycle
n + 1 against the state of that cycle. A granted request changes ``FENCED``
from cycle n + 2, so it applies to every event whose first beat is in cycle
n + 2 or later, and events whose first beat is in cycle n + 1 or earlier keep
the state before it. ``FENCE_STATUS`` and the ``FENCE_ERR`` cause show the
outcome from cycle n + 3. ``FENCE_CTRL.AUTO`` takes effect in cycle n, as
every register write does.

Automatic fence
~~~~~~~~~~~~~~~

With ``FENCE_CTRL.AUTO`` set, each of the following is an automatic request
to fence engine e:

* a UE report of engine e's walk in cycle r (see Errors seen by an event)
  for an event of bank b,
* a scrub read of engine e in cycle r that finds a UE in bank b, whether or
  not it reaches the scrub log,

when, in cycle r + 1, ``AUTO`` is 1 and b is the active bank or the bank of an
armed swap. A
walk UE of an event of the old bank after a swap therefore does not fence,
and a scrub UE in the bank of an armed swap does.

Automatic requests are checked in cycle r + 1, ahead of a software request
checked in the same cycle: engine 0's first, then engine 1's, then the
software request, each against the state that the ones before it left. An
automatic request for an engine that is already fenced does nothing. One for
an engine whose partner is fenced, or was fenced by a request checked before
it in the same cycle, is refused and sets ``FENCE_STATUS.REFUSED`` and the
``FENCE_ERR`` cause. A granted automatic fence changes ``FENCED`` from cycle
r + 2 and sets ``FENCE_STATUS.AUTO_FENCED``, ``FENCE_STATUS.AUTO_ENGINE`` and
the ``FENCE`` cause from cycle r + 3. When both engines report in one cycle
with both in service, engine 0 is fenced and engine 1's request is refused.

A UE report of slot s of an event whose deciding beat is in cycle d is in
cycle d + s + 46, so its fence applies to events whose first beat is in cycle
d + s + 48 or later. At full rate up to four more events can start on the
engine after the one that saw the error. Each of them carries its own error
flag when its walk reads a bad word.

Copies and loads
~~~~~~~~~~~~~~~~

Each engine's copy of each bank has a valid bit, ``COPY_VALID[e][b]``, which
is 1 when the last load of bank b succeeded and engine e's copy read back
without error. A load of either kind still writes both engines in the same
cycle and reads both back, whatever the fence state, so a fenced engine can be
repaired by a load. A load start clears ``COPY_VALID`` of its bank in both
engines in the cycle in which it clears ``BANK_VALID``.

A load ends in cycle E. The engines in service are those whose ``FENCED`` bit
is 0 in cycle E. A mismatch or a nonzero syndrome in the readback of an engine
in service fails the load with ``READBACK`` or ``ECC`` as in version 1.2. The
readback errors of a fenced engine do not fail the load. A load that
succeeds sets ``BANK_VALID`` of its bank and ``COPY_VALID`` of that bank for
every engine whose readback was clean. A load that fails leaves ``COPY_VALID``
of its bank at 0 in both engines. ``LOAD_STATUS.RB_FAIL`` has one bit per
engine, set when that engine's readback in the last load found a mismatch or
a nonzero syndrome, and shows from cycle E + 1 like the other fields. A load
that ends before its readback, a misaligned start among them, reports
``RB_FAIL`` 0.
A load that fails because of one engine names that engine there, so you can
fence it and load again. The load time of Model load holds with either engine
fenced.

An event is rejected when, at its deciding beat, ``COPY_VALID`` of its own
engine for the bank it would use is 0. An event that began on an engine
before that engine was fenced can therefore never run on a copy that a later
load left unverified.

``BANK_UE`` is kept per engine and bank. ``BANK_UE[e][b]`` is set by a UE
report of engine e's walk for an event of bank b and by a scrub UE of engine
e in bank b, and cleared when a load of bank b starts. A report in cycle r
sets it from cycle r + 1, so an arm or an unfence checked in cycle r + 1
already sees it. ``COPY_STATUS`` shows
both per-engine sets. ``SCRUB_STATUS.BANK_UE[b]`` reads the OR of
``BANK_UE[e][b]`` over the engines in service. An arm of a swap is refused
when that field is 1 for the inactive bank. The scrub log and the ``ECC_UE``
cause take a scrub UE of bank b only while ``BANK_UE[e][b]`` is 0 in both
engines, as in version 1.2.

A fenced engine
~~~~~~~~~~~~~~~

A fenced engine takes no new event, and its walk stops once its events have
been decided. The loader writes and reads it back as above. Its scrubber keeps
sweeping every bank whose copy in that engine is valid, and injections into
it are carried out, so you can examine it while fenced. Each engine's
scrubber sweeps the banks whose ``COPY_VALID`` bit of that engine is 1, and an
injection into engine e's bank b is refused when ``COPY_VALID[e][b]`` is 0 or
a load of bank b is pending or running.

``FENCE_STATUS.BUSY[e]`` is 1 from cycle d + 1 to cycle d + 67 of every
accepted event that engine e holds, where d is the cycle of its deciding beat.
``FENCE_STATUS.HALF_RATE`` is 1 while ``FENCED`` has a bit set.

Swaps work in both modes. An armed swap is taken by the accepted event with
``SWAP_SEQ`` on whichever engine it runs. A fence or unfence while a swap is
armed changes nothing in the swap.

Recovering from a hard fault
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset puts both engines in service, clears ``AUTO`` and clears every
``COPY_VALID`` and ``BANK_UE`` bit. A fault that survives reset therefore
shows as a failed load that names its engine. To run on the other engine:

1. Read ``LOAD_STATUS`` after ``LOAD_ERR``. ``RB_FAIL`` names the engine e
   whose readback failed.
2. Write ``FENCE_CTRL.FENCE`` with bit e set, and check that
   ``FENCE_STATUS.REFUSED`` stayed 0.
3. Load the image again. The load succeeds with ``RB_FAIL`` bit e set, and
   the block runs at half rate.

To bring a repaired engine back, load every valid bank again with both
engines' readbacks clean (``RB_FAIL`` 0), then write 0 to
``FENCE_CTRL.FENCE``.

Score histograms
----------------

The block keeps a histogram of the decided scores for every region and
class, so that you can set ``THRESH[r][c]`` and predict the trigger rate of a
threshold before you write it. Each histogram has 64 bins of 32-bit counts
and is kept in hardware at full rate. The histograms read the decided events
only. They never delay or change a trigger or a record, and a stall of the
record sink does not touch them.

Bins
~~~~

Each region r has a base ``HIST_BASE[r]`` (a signed 25-bit score) and a shift
``HIST_SHIFT[r]`` from 0 to 24. For a score s of region r, let d be s minus
``HIST_BASE[r]`` and k be ``HIST_SHIFT[r]``:

* bin 0 when d is negative,
* bin 63 when d is 62 x 2^k or more,
* bin 1 + (d >> k) otherwise.

Bins 1 to 62 are therefore 2^k wide and start at the base. With the base at
-2^24, a shift of 20 or more covers the whole score range, and a shift of 0
resolves single codes.

What is counted
~~~~~~~~~~~~~~~

An event is binned when, in its trigger cycle, ``HIST_CTRL.ENABLE`` is 1, the
bit of its bank in ``HIST_CTRL.BANKS`` is 1, its ``o_trig_parity_err`` is 0,
at least one class is enabled in ``CLASS_EN`` of its bank and region (as
decide sampled it), ``HIST_STATUS.CLEARING`` is 0 and ``HIST_STATUS.SATURATED``
is 0. An event with an uncorrectable error still triggers but is not binned,
so it is missing from the tails. An event with a corrected error is binned.

In ``WINNER`` mode (``MODE`` 0) a binned event adds one to the histogram of
its region and its winning class, in the bin of the winning score. The tail of
class c's histogram at and above a threshold is then the number of triggers
of class c that the threshold would have passed. In ``ALL`` mode (``MODE`` 1) a
binned event adds one to the histogram of its region and each enabled class
c, in the bin of class c's own score. ``HIST_EVENTS`` counts binned events.

An event is binned whole or not at all. An event that would be binned, but
one of whose bins or ``HIST_EVENTS`` is at 2^32 - 1, is not binned and sets
``HIST_STATUS.SATURATED``, and from then no event is binned until a clear. The
bins and ``HIST_EVENTS`` therefore always describe the same events.

The settings (``HIST_CTRL``, ``HIST_BASE``, ``HIST_SHIFT``) used for an event
are those in effect in its trigger cycle. A write is in effect from the cycle
in which its ``BVALID`` rises, so an event whose trigger is in that cycle or
later uses the new value, and an earlier one the old value. A change
therefore applies from one event to the next and never within one event.

Clear and disable
~~~~~~~~~~~~~~~~~

Writing 1 to ``HIST_CTRL.CLEAR`` zeros every bin, ``HIST_EVENTS`` and
``SATURATED``. A ``HIST_CTRL`` write that sets ``CLEAR`` or clears ``ENABLE``
completes only once the updates of every event triggered before it have been
written: its ``BVALID`` rises in a cycle n such that every event triggered
before cycle n has its updates written, which is at most 8 cycles later than
it would otherwise. No count of an earlier event can then survive a clear,
and a disable leaves a settled set of bins.

A clear whose ``BVALID`` rises in cycle n sets ``HIST_EVENTS`` and
``SATURATED`` to 0 in cycle n and sweeps the bins from cycle n to cycle
n + 255. ``HIST_STATUS.CLEARING`` is 1 during the sweep, and events whose
trigger is in those cycles are not binned. A write of ``CLEAR`` and
``ENABLE`` together starts counting again with the events triggered from
cycle n + 256.

Reading the bins
~~~~~~~~~~~~~~~~

``HIST_PAGE`` selects a region and class, and the 64 bins of that histogram
are the read-only registers ``HIST_BIN[0]`` to ``HIST_BIN[63]``. A read has no
side effect, so a repeated read of a bin returns the same value while no
event updates it, and 32 pages of 64 reads return every bin. A read takes a
cycle in which the class's memory is free, so it can wait behind updates, but
it never delays an update. A read whose address handshake is in cycle a
returns the value that the bin held in some cycle from a to the read's
``RVALID``. The updates of an event triggered in cycle t are written by cycle
t + 7, so a read whose address handshake is in cycle t + 8 or later sees
them, and a read that overlaps them returns the count either before or after
them. A read whose address handshake is in a cycle with ``CLEARING`` 1
returns 0. To read a set of
bins that belongs to one instant, disable the histograms first.

Calibrating thresholds
~~~~~~~~~~~~~~~~~~~~~~

1. Write ``HIST_CTRL`` with ``ENABLE`` 0, and set ``HIST_BASE[r]`` and
   ``HIST_SHIFT[r]`` for each region and the bank mask and mode.
2. Write ``HIST_CTRL`` with ``CLEAR`` and ``ENABLE`` set, and wait until
   ``CLEARING`` reads 0.
3. Run the traffic you want to calibrate on. Interleaved regions are
   counted in their own histograms in one run.
4. Write ``HIST_CTRL`` with ``ENABLE`` 0, then read ``HIST_EVENTS`` and the
   pages you need.
5. For region r and class c in ``WINNER`` mode, the number of triggers that a
   threshold T at a bin edge (T = base + (i - 1) x 2^k) would have passed is
   the sum of bins i to 63. Choose ``THRESH[r][c]`` from that tail.

Trigger limits
--------------

A storm of nuisance events of one class can fire the patch-capture trigger
faster than the capture system takes images, and then real defects of other
classes lose their captures. Eight token buckets cap the rate of passing
triggers. Limiting never drops or delays a decision: every accepted event
still leaves the trigger port exactly ``L`` cycles after its eighth beat. A
limited decision leaves with ``o_trig_pass`` 0, ``o_trig_code`` 0 and
``o_trig_limited`` 1, and its class and scores unchanged. Software that never
enables a bucket sees the behaviour of version 1.4.

Buckets and map
~~~~~~~~~~~~~~~

The eight buckets belong to the capture system, not to a recipe. Each bank
holds a map ``LIMIT_MAP[r]`` per region that names, for each class c, the
bucket of that class (field ``BUCKET``, 0 to 7) or none (field ``NONE`` set).
The map is a decision register of its bank, like ``THRESH``, ``CLASS_EN`` and
``CODE``. It is sampled with them, and writes to it follow the same rules,
including the wait for a bank that is not active and has events in flight
(see Model banks). Its reset value maps class c of every region to bucket c,
so the plain per-class case needs no map writes.

A decision is mapped to bucket b when its winning class maps to b in
``LIMIT_MAP`` of the event's bank and region. A decision with no enabled class
reports class 0 and never passes, so it is never limited.

Bucket state
~~~~~~~~~~~~

Bucket b has ``LIMIT_PERIOD[b]`` (cycles per token, 32 bits), ``LIMIT_BURST[b]``
(the bucket size, 16 bits), an enable bit ``LIMIT_CTRL.ENABLE[b]``, a token
count ``LEVEL[b]`` and a period counter. All of them change only at rising
edges. Below, ``X(t)`` is the value of ``X`` in cycle t, and a register written
in cycle w is one whose write's ``BVALID`` rises in cycle w.

While bucket b is disabled, ``LEVEL(t)`` is 0 and the counter is stopped. In
each cycle t in which the bucket is enabled:

* A token is due in cycle t when ``LIMIT_PERIOD`` is not 0 and the counter
  reaches the end of a period in cycle t. The counter runs so that tokens are
  due in cycles e + P, e + 2P, ... for a bucket enabled in cycle e with a
  period of P, as long as the period is not written.
* ``add(t)`` is 1 when a token is due in cycle t and ``LEVEL(t)`` is below
  ``LIMIT_BURST(t)``.
* ``take(t)`` is 1 when a decision reads the bucket in cycle t and takes a
  token (see Limiting).
* ``LEVEL(t+1)`` is the smaller of ``LEVEL(t) + add(t) - take(t)`` and
  ``LIMIT_BURST(t+1)``.

A token added and a token taken in the same cycle leave ``LEVEL`` unchanged.
``LEVEL`` therefore never exceeds the burst, also across a write of
``LIMIT_BURST``.

Writes take effect as follows, for a write in cycle w:

* Enabling a disabled bucket fills it: ``LEVEL(w+1)`` is ``LIMIT_BURST(w+1)``,
  and the first token is due in cycle w + ``LIMIT_PERIOD``. The bucket counts
  as disabled in cycle w, so a decision that reads it in cycle w is not
  limited and takes no token. Writing 1 to the bit of an enabled bucket
  changes nothing.
* Disabling a bucket stops it: ``LEVEL(w+1)`` is 0. A decision that reads it
  in cycle w still sees it enabled with ``LEVEL(w)``.
* A write of ``LIMIT_PERIOD`` with P' while the bucket is enabled restarts the
  count from the smaller of the cycles still to run and P'. If the next token
  was due in cycle w + k (k of 1 or more, counting a token due in cycle w as
  already given), it is now due in cycle w + min(k, P'), and tokens follow
  every P' cycles from there. A period of 0 stops the tokens. A write of a
  period other than 0 to a bucket whose period was 0 makes the first token
  due in cycle w + P'. Rewriting the same period therefore never delays a
  token. A write with only some byte strobes set is a write of the merged
  period and restarts the count in the same way. A write with no byte strobe
  set changes nothing.
* A write of ``LIMIT_BURST`` is in effect from cycle w + 1, so ``LEVEL(w+1)`` is
  clamped to it and ``add(w)`` still compares with the old burst. A burst
  below ``LEVEL`` lowers ``LEVEL`` to it.

A period of 0 adds no tokens, so an enabled bucket then only drains and gives
a fixed number of passing triggers per enable. A burst of 0 limits every
passing decision mapped to the bucket. The rate of bucket b is 575 MHz
divided by ``LIMIT_PERIOD[b]`` tokens per second, from about 0.13 per second
at a period of 2^32 - 1.

Limiting
~~~~~~~~

A decision whose trigger leaves in cycle T reads its bucket in cycle T - 1.
It takes a token (``take(T-1)`` of its bucket is 1) when it passes its
threshold, its winning class maps to a bucket b, bucket b is enabled in cycle
T - 1 and ``LEVEL(T-1)`` of bucket b is 1 or more. It is limited when it
passes its threshold, maps to an enabled bucket, and that bucket's
``LEVEL(T-1)`` is 0. A decision that does not pass, or whose class maps to no
bucket or to a disabled one, takes no token and is never limited. A decision
with an uncorrectable error is treated like any other.

A limited decision leaves the trigger port with ``o_trig_pass`` 0,
``o_trig_code`` 0 and ``o_trig_limited`` 1, and every other trigger field as
without limiting. Its record carries the same pass, code and ``LIMITED`` bits
in beat 0, with its class and all scores unchanged, so you can see what was
held back. ``LIMIT_COUNT[b]`` counts the decisions that bucket b limited and
the ``LIMIT`` cause is set by each of them, both visible from cycle T + 1.
The histograms bin the scores and are not affected by limiting.

``LIMIT_LEVEL[b]`` reads ``LEVEL`` of bucket b. Decisions leave at least 8
cycles apart (16 at half rate), so a bucket is read by at most one decision
in a cycle.

Second sensor channel
---------------------

The inspection tool sees each location with a second detector channel, whose
front end reports its candidates on the ch2 stream. Each ch2 record carries
16 features and the stage coordinate of its location. The block pairs every
main-stream event with the oldest ch2 record within a window around the
event's coordinate, and evaluates the ensemble on the main features with
those 16 in place of the features of two main-stream beats. ``L``, the
throughput and every main-stream timing rule are unchanged. While
``CH2_CTRL.ENABLE`` is 0 the block behaves exactly as version 1.5, and every
ch2 record is dropped and counted.

Records
~~~~~~~

A ch2 record is two beats framed by ``TLAST``, in the main stream's beat
layout: beat ``k`` (0 or 1) carries ch2 features ``8k`` to ``8k+7`` in
``TDATA`` with their invalid flags in ``TUSER[7:0]``, and the first beat
carries the coordinate in ``TUSER[57:10]``. ``TUSER[9:8]`` is ignored.
``o_ch2_tready`` is high in every cycle outside reset, and ``TVALID`` may drop
within or between records.

For matching, a coordinate is read as Y in bits 47:24 and X in bits 23:0, both
unsigned. A record matches an event when the distance between their X values
is at most ``CH2_TOL_X`` and the distance between their Y values is at most
``CH2_TOL_Y``, computed without wrap.

The record buffer holds ``CH2_ENTRIES`` (32) records. Every ch2 record ends
in exactly one of five ways, so the counters add up to the records seen:

.. list-table:: Record ends
   :header-rows: 1

   * - End
     - When
     - Counter and interrupt cause
   * - Dropped
     - At its first beat ``ENABLE`` is 0 or all 32 entries are held, or
       ``ENABLE`` is 0 in a later cycle up to its last beat. The rest of
       the record is discarded through ``TLAST``.
     - ``CH2_DROPPED``, ``CH2``
   * - Framing error
     - ``TLAST`` on its first beat, or no ``TLAST`` on its second beat. The
       rest is discarded through ``TLAST``.
     - ``CH2_FRAMING``, ``CH2``
   * - Matched
     - Selected by an event that is accepted
     - ``CH2_MATCHED``
   * - Discarded
     - Selected by an event that is rejected or has a framing error
     - ``CH2_DISCARDED``
   * - Expired
     - Not selected within ``CH2_AGE`` cycles of its last beat, or held while
       ``ENABLE`` is 0
     - ``CH2_EXPIRED``

A record holds an entry from its first beat to the cycle in which it ends,
and the entry is free for a record whose first beat is in the next cycle. A
record dropped at its first beat holds no entry. The conditions of
a record's first beat are checked in the order of the table.

Matching
~~~~~~~~

The match of an event runs when its first beat, in cycle F, is not an
overrun and ``ENABLE`` is 1 in cycle F. ``ENABLE``, ``CH2_CTRL.BEAT`` and the
window (``CH2_TOL_X``, ``CH2_TOL_Y``) are taken from cycle F and hold for the
event up to its outcome, so a later write changes nothing for it. Whether the
event is later accepted does not matter.

The compare is in cycle F + 2. Its candidates are the records that hold an
entry in cycle F + 2, have not ended, are not selected by another event,
whose last beat was in cycle F + 1 or earlier, and that match the event. The
candidate whose first beat came earliest is selected. A record whose last beat
meets the event's first beat, or follows it by one cycle, is therefore still
a candidate.

The event's features at beats ``BEAT`` and ``BEAT`` + 1 (features
``8 x BEAT`` to ``8 x BEAT + 15``, ``BEAT`` from 0 to 6) are replaced by the
selected record's 16 features and invalid flags, in the record's order. When
no record is selected, those 16 features are invalid, so the trees take their
default directions there. The main stream's data and flags of those two beats
are not used. An accepted event whose match ran carries ``MATCHED`` in bit 83
of its record's beat 0 when a record was selected, and counts in
``CH2_MISSED`` when none was. Accepted events whose match ran are therefore
``CH2_MATCHED`` plus ``CH2_MISSED``.

A selected record ends in cycle max(F + 4, D + 1), where D is the cycle of
the event's deciding beat: matched when the event is accepted, discarded
otherwise. A selected record never expires and is never dropped. Only one
main-stream event is open at a time, so at most one record is selected at a
time.

Expiry
~~~~~~

A record whose last beat is in cycle n and that is not selected expires in
the first cycle t, from n + 1 on, in which t - n - 1 is at least ``CH2_AGE``
(its value in cycle t), or in which ``ENABLE`` is 0. No record expires in
cycles F + 1 to F + 3 of a match, and a record due to expire then expires in
cycle F + 4 unless it was selected. A record can therefore be a candidate
when the lead from its last beat to the event's first beat is at most
``CH2_AGE`` cycles.

Entries and lead
~~~~~~~~~~~~~~~~

With unbroken beats, a record matched by an accepted event holds its entry
from its first beat to F + 8, which is its lead D (last beat to the event's
first beat) plus 10 cycles. With one record and one event every 8 cycles and
a fixed lead D, a new record finds a free entry as long as D is at most 246
cycles. At a lead of 247 one record in 33 is dropped and its event finds no
record. A burst of records faster than one per 8 cycles takes one more entry
for each record beyond that rate. With k such records the buffer holds a lead
of 246 - 8k cycles whatever their spacing, and of 246 - 6k cycles when they
come one every 2 cycles. ``CH2_AGE`` must be at least the lead. Records may
arrive at up to one every 2 cycles.

Loads, fences and swaps
~~~~~~~~~~~~~~~~~~~~~~~

A direct load closes the main stream and leaves the ch2 stream running. The
events it rejects discard their selected records, and the other records expire.
Fences and swaps do not touch the ch2 stream: the features go to the engine
chosen at the event's first beat.

Counters
~~~~~~~~

A record's end and an event counted in ``CH2_MISSED`` show in their counters
from the second cycle after the cycle in which they happen, where a missed
event happens at its deciding beat. The ``CH2`` cause follows the same timing.
``CH2_STATUS.ENTRIES`` is the number of records that held an entry in the
cycle before.

Registers
---------

The register window is 4 KB. Every register is 32 bits wide and byte strobes
are honoured on writable fields. Address bits 1:0 are ignored. Reserved bits read 0. A read of an address
that is not in the table returns 0 with ``SLVERR``, and a write to it is
ignored and answered with ``SLVERR``. Writes to read-only registers are ignored
and answered with ``OKAY``. The C header ``sw/oph_regs.h`` holds the same map.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4F504842
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010006
     - [31:16] major, [15:0] minor. Engine fencing came with version 1.3,
       the score histograms with 1.4, the trigger limits with 1.5 and the
       second sensor channel with 1.6.
   * - 0x008
     - ``GEOMETRY``
     - RO
     - see fields
     - [7:0] lanes per engine, [15:8] slots (16), [23:16] depth (7),
       [27:24] classes (8), [31:28] regions (4)
   * - 0x00C
     - ``LATENCY``
     - RO
     - 74
     - [7:0] ``L`` in cycles
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] ``HOLD``: reject every event
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - [0] ``MODEL_VALID``, [1] ``LOAD_BUSY``, [2] ``INGEST_CLOSED`` (1 while
       ``CTRL.HOLD`` is 1 or a direct load is requested, pending or running),
       [3] ``ACTIVE_BANK``, [5:4] ``BANK_VALID``, one bit per bank
   * - 0x020
     - ``LOAD_ADDR_LO``
     - RW
     - 0
     - Image byte address bits 31:0
   * - 0x024
     - ``LOAD_ADDR_HI``
     - RW
     - 0
     - [7:0] image byte address bits 39:32
   * - 0x028
     - ``LOAD_CTRL``
     - WO
     - 0
     - [0] ``START``: write 1 to start a direct load, [1] ``SHADOW``: write 1 to
       start a background load, both read 0
   * - 0x02C
     - ``LOAD_STATUS``
     - RO, W1C
     - 0
     - [3:0] ``ERR_CODE`` of the last load, [8] ``DONE`` (last load ended
       without error), [9] ``ERROR`` (last load ended with an error),
       [12] ``BANK``, the target bank of the last load, [16] ``START_IGNORED``
       (W1C), [21:20] ``RB_FAIL``, one bit per engine whose readback in the
       last load found an error (see Engine fencing)
   * - 0x030
     - ``LOAD_CRC``
     - RO
     - 0
     - CRC-32 computed over the last image
   * - 0x034
     - ``LOAD_CYCLES``
     - RO
     - 0
     - Cycles from the start to the end of the last load (see Model load)
   * - 0x040
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - Pending causes, one bit each (see Interrupt)
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enable, one bit per cause
   * - 0x050
     - ``UE_STATUS``
     - RO, W1C
     - 0
     - Uncorrectable log: [0] ``VALID``, [1] ``OVERFLOW``, [13:8] ``SYNDROME``.
       Writing 1 to bit 0 clears all three. Named ``PERR_STATUS`` before
       version 1.2.
   * - 0x054
     - ``UE_WHERE``
     - RO
     - 0
     - [0] engine, [1] bank, [12:8] lane, [18:16] memory (0 to 6 node level,
       7 leaf), [30:20] address within the memory. Named ``PERR_WHERE``
       before version 1.2.
   * - 0x058
     - ``UE_SEQ``
     - RO
     - 0
     - Sequence number of the event. Named ``PERR_SEQ`` before version 1.2.
   * - 0x060
     - ``COUNT_CLEAR``
     - WO
     - 0
     - Write 1 to bit ``i`` to clear counter ``i`` of the counter table
   * - 0x068
     - ``NEXT_SEQ``
     - RO
     - 0
     - Sequence number of the next accepted event
   * - 0x070
     - ``SWAP_SEQ``
     - RW
     - 0
     - Sequence number of the first event of the new bank. A write while a
       swap is armed is refused.
   * - 0x074
     - ``SWAP_CTRL``
     - WO
     - 0
     - [0] ``ARM``, [1] ``CANCEL``: write 1 to arm or cancel a swap, both
       read 0
   * - 0x078
     - ``SWAP_STATUS``
     - RO, W1C
     - 0
     - [0] ``ARMED``, [1] ``DONE`` (a swap happened, W1C), [2] ``REFUSED``
       (a swap request was refused, W1C)
   * - 0x07C
     - ``SWAP_LAST_SEQ``
     - RO
     - 0
     - Sequence number of the first event of the last swap
   * - 0x080 + 4i
     - Counters
     - RO
     - 0
     - See the counter table
   * - 0x100 + 4r
     - ``CLASS_EN[r]``
     - RW
     - 0xFF
     - [7:0] class enables of region ``r``
   * - 0x140 + 4r
     - ``CODE[r]``
     - RW
     - 0
     - Trigger code of class ``c`` of region ``r`` in [4c+3:4c]
   * - 0x160 + 4r
     - ``LIMIT_MAP[r]``
     - RW
     - 0x76543210
     - Bucket of class ``c`` of region ``r`` in [4c+2:4c] (``BUCKET``), and
       [4c+3] (``NONE``) set when the class maps to no bucket
   * - 0x200 + 32r + 4c
     - ``THRESH[r][c]``
     - RW
     - 0
     - [24:0] signed threshold, read back sign-extended to 32 bits
   * - 0x400 + the offset of bank 0
     - ``CLASS_EN``, ``CODE``, ``LIMIT_MAP`` and ``THRESH`` of bank 1
     - RW
     - as bank 0
     - As bank 0. A write to the registers of a bank that is not active can
       wait (see Model banks).
   * - 0x700
     - ``SCRUB_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [31:16] ``INTERVAL``, idle cycles between two reads of
       one bank
   * - 0x704
     - ``SCRUB_STATUS``
     - RO
     - 0
     - [1:0] ``BANK_UE``, one bit per bank, the OR over the engines in
       service of ``COPY_STATUS.BANK_UE`` (see Engine fencing)
   * - 0x708 + 4e
     - ``SCRUB_POSITION[e]``
     - RO
     - 0
     - Sweep positions of engine ``e``, each the position whose reads are not
       yet all made: [10:0] bank 0, [26:16] bank 1
   * - 0x710 + 4e
     - ``SCRUB_SWEEPS[e]``
     - RO
     - 0
     - Completed sweeps of engine ``e``, wrapping: [15:0] bank 0, [31:16]
       bank 1
   * - 0x720
     - ``ECC_INJECT_WHERE``
     - RW
     - 0
     - [0] engine, [1] bank, [12:8] lane, [18:16] memory, [30:20] address
       within the memory, as ``UE_WHERE``
   * - 0x724
     - ``ECC_INJECT_BITS``
     - RW
     - 0
     - [4:0] ``FIRST`` bit position, [12:8] ``SECOND`` bit position, [16]
       ``TWO``: invert the second bit too
   * - 0x728
     - ``ECC_INJECT_CTRL``
     - WO
     - 0
     - [0] ``GO``, [1] ``CANCEL``: write 1 to start or cancel an injection,
       both read 0
   * - 0x72C
     - ``ECC_INJECT_STATUS``
     - RO
     - 0
     - [2:0] ``STATE`` (see Error injection)
   * - 0x740
     - ``CE_STATUS``
     - RO, W1C
     - 0
     - Corrected log: [0] ``VALID``, [1] ``OVERFLOW``, [13:8] ``SYNDROME``.
       Writing 1 to bit 0 clears all three.
   * - 0x744
     - ``CE_WHERE``
     - RO
     - 0
     - As ``UE_WHERE``
   * - 0x748
     - ``CE_SEQ``
     - RO
     - 0
     - Sequence number of the event
   * - 0x750
     - ``SCRUB_LOG_STATUS``
     - RO, W1C
     - 0
     - Scrub log: [0] ``VALID``, [1] ``OVERFLOW``, [2] ``UE``, set when the
       captured finding is a UE, [13:8] ``SYNDROME``. Writing 1 to bit 0 clears
       all four.
   * - 0x754
     - ``SCRUB_LOG_WHERE``
     - RO
     - 0
     - As ``UE_WHERE``
   * - 0x7C0
     - ``FENCE_CTRL``
     - RW
     - 0
     - [1:0] ``FENCE``: write the requested ``FENCED``, one bit per engine,
       reads ``FENCED``. [8] ``AUTO``: fence an engine on an uncorrectable
       error in the bank its next events use
   * - 0x7C4
     - ``FENCE_STATUS``
     - RO, W1C
     - 0
     - [1:0] ``FENCED``, [3:2] ``BUSY``, one bit per engine holding an
       accepted event, [4] ``HALF_RATE``, [8] ``REFUSED`` (a fence request
       was refused, W1C), [9] ``AUTO_FENCED`` (an automatic fence was
       granted, W1C), [12] ``AUTO_ENGINE``, the engine of the last automatic
       fence
   * - 0x7C8
     - ``COPY_STATUS``
     - RO
     - 0
     - [1:0] ``COPY_VALID`` of engine 0 and [3:2] of engine 1, one bit per
       bank, [9:8] ``BANK_UE`` of engine 0 and [11:10] of engine 1, one bit
       per bank
   * - 0x800
     - ``HIST_CTRL``
     - RW
     - 0x30
     - [0] ``ENABLE``, [1] ``MODE`` (0 ``WINNER``, 1 ``ALL``), [5:4]
       ``BANKS``, one bit per bank whose events are binned, [8] ``CLEAR``:
       write 1 to clear every bin, reads 0. A write that sets ``CLEAR`` or
       clears ``ENABLE`` can wait (see Score histograms).
   * - 0x804
     - ``HIST_STATUS``
     - RO
     - 0x1 during the clear after reset
     - [0] ``CLEARING``, [1] ``SATURATED``
   * - 0x808
     - ``HIST_EVENTS``
     - RO
     - 0
     - Binned events, stops at 2^32 - 1
   * - 0x80C
     - ``HIST_PAGE``
     - RW
     - 0
     - [2:0] class, [9:8] region of the histogram that ``HIST_BIN`` reads
   * - 0x810 + 4r
     - ``HIST_BASE[r]``
     - RW
     - 0
     - [24:0] signed score at the start of bin 1 of region ``r``, read back
       sign-extended to 32 bits
   * - 0x820 + 4r
     - ``HIST_SHIFT[r]``
     - RW
     - 0
     - [4:0] log2 of the bin width of region ``r``. A value above 24 is
       stored as 24.
   * - 0x900 + 4i
     - ``HIST_BIN[i]``
     - RO
     - 0
     - Bin ``i`` (0 to 63) of the histogram that ``HIST_PAGE`` selects
   * - 0xA00
     - ``LIMIT_CTRL``
     - RW
     - 0
     - [7:0] ``ENABLE``, one bit per bucket
   * - 0xA20 + 4b
     - ``LIMIT_PERIOD[b]``
     - RW
     - 0
     - Cycles per token of bucket ``b``, 0 for no tokens
   * - 0xA40 + 4b
     - ``LIMIT_BURST[b]``
     - RW
     - 0
     - [15:0] size of bucket ``b``
   * - 0xA60 + 4b
     - ``LIMIT_LEVEL[b]``
     - RO
     - 0
     - [15:0] tokens in bucket ``b``, 0 while it is disabled
   * - 0xB00
     - ``CH2_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [10:8] ``BEAT``, the first of the two main-stream
       beats whose features the second channel replaces (0 to 6, a value of 7
       is stored as 6)
   * - 0xB04
     - ``CH2_TOL_X``
     - RW
     - 0
     - [23:0] window half-width in X
   * - 0xB08
     - ``CH2_TOL_Y``
     - RW
     - 0
     - [23:0] window half-width in Y
   * - 0xB0C
     - ``CH2_AGE``
     - RW
     - 0xFFFF
     - [15:0] cycles a record waits after its last beat before it expires
   * - 0xB10
     - ``CH2_STATUS``
     - RO
     - 0
     - [5:0] ``ENTRIES``, records holding an entry

.. list-table:: Counters
   :header-rows: 1

   * - i
     - Offset
     - Name
     - Counts
     - At the limit
   * - 0
     - 0x080
     - ``ACCEPTED``
     - Accepted events
     - wraps
   * - 1
     - 0x084
     - ``OVERRUN``
     - Overrun events
     - saturates
   * - 2
     - 0x088
     - ``REJECTED``
     - Rejected events
     - saturates
   * - 3
     - 0x08C
     - ``FRAMING``
     - Events with a framing error
     - saturates
   * - 4
     - 0x090
     - ``REC_SENT``
     - Records that left the record stream
     - wraps
   * - 5
     - 0x094
     - ``REC_DROPPED``
     - Records dropped
     - saturates
   * - 6
     - 0x098
     - ``UNCORRECTABLE``
     - Decisions with the uncorrectable error flag (named ``PARITY`` before
       version 1.2)
     - saturates
   * - 7
     - 0x09C
     - ``CORRECTED``
     - Decisions with the corrected error flag
     - saturates
   * - 8
     - 0x0A0
     - ``SCRUB_CE``
     - Scrub reads with a CE, up to four in one cycle
     - saturates
   * - 9
     - 0x0A4
     - ``SCRUB_UE``
     - Scrub reads with a UE, up to four in one cycle
     - saturates
   * - 10 + b
     - 0x0A8 + 4b
     - ``LIMIT_COUNT[b]``
     - Decisions limited by bucket ``b`` (0 to 7)
     - saturates
   * - 18
     - 0x0C8
     - ``CH2_MATCHED``
     - Second-channel records matched by an accepted event
     - wraps
   * - 19
     - 0x0CC
     - ``CH2_MISSED``
     - Accepted events whose match found no record
     - saturates
   * - 20
     - 0x0D0
     - ``CH2_EXPIRED``
     - Second-channel records expired
     - saturates
   * - 21
     - 0x0D4
     - ``CH2_DISCARDED``
     - Second-channel records selected by an event that was not accepted
     - saturates
   * - 22
     - 0x0D8
     - ``CH2_DROPPED``
     - Second-channel records dropped
     - saturates
   * - 23
     - 0x0DC
     - ``CH2_FRAMING``
     - Second-channel records with a framing error
     - saturates

A counter that increments in the cycle in which software clears it reads 1
afterwards, so no count is lost.

Logs
~~~~

The uncorrectable, corrected and scrub logs follow one rule. The first report
while a log's ``VALID`` is 0 is captured and sets ``VALID``. Any other report
while ``VALID`` is 1, or in the same cycle as the one captured, sets
``OVERFLOW``. Writing 1 to bit 0 of the log's status register clears it, and a
report in the cycle of that write is captured, so ``VALID`` reads 1 afterwards.
Which report a log captures when several arrive in one cycle is given under
Error correction and scrub. A scrub UE of a bank whose ``BANK_UE`` is already
set is not a report for the scrub log.

Interrupt
~~~~~~~~~

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``LOAD_DONE``
     - A load ends without error
   * - 1
     - ``LOAD_ERR``
     - A load ends with an error, including a misaligned start
   * - 2
     - ``ECC_UE``
     - A UE report of the walk, or a scrub UE in a bank whose ``BANK_UE`` was
       0 (named ``PARITY`` before version 1.2)
   * - 3
     - ``REC_DROP``
     - A record is dropped
   * - 4
     - ``OVERRUN``
     - An event is an overrun
   * - 5
     - ``FRAMING``
     - An event has a framing error
   * - 6
     - ``REJECT``
     - An event is rejected
   * - 7
     - ``SWAP_DONE``
     - A swap happened
   * - 8
     - ``SWAP_ERR``
     - An arm, cancel or ``SWAP_SEQ`` write was refused
   * - 9
     - ``ECC_CE``
     - A CE report of the walk
   * - 10
     - ``FENCE``
     - An automatic fence was granted
   * - 11
     - ``FENCE_ERR``
     - A fence request, from software or automatic, was refused
   * - 12
     - ``LIMIT``
     - A decision is limited
   * - 13
     - ``CH2``
     - A second-channel record is dropped or has a framing error

``o_irq`` is the registered OR of the causes that are both pending and
enabled, so it follows a change of either by one cycle. When hardware sets a
cause in the cycle in which software writes 1 to clear it, the cause stays
set.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

Write address and write data may arrive in either order or together. One write
and one read are handled at a time each, and a write and a read may be in
progress together. A read returns the value that the register holds in the
cycle after its address handshake (the histogram bins follow their own rule,
see Score histograms). When a read and a write to the same register complete
in the same cycle, the read returns the value before the write. A write takes
effect, and its ``BVALID`` rises, in the first cycle in which its own response
is on the port.

Requests that meet
------------------

.. list-table:: Outcome when requests meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - Hardware sets an interrupt cause, software clears it in the same cycle
     - The cause stays set
   * - A counter increments, software clears it in the same cycle
     - The counter reads 1
   * - ``LOAD_CTRL.START`` while a load is pending or running
     - Ignored, ``START_IGNORED`` set
   * - A register write and a decision
     - The decision uses all old or all new values (see Decision)
   * - A load start and an event in progress
     - The event is rejected unless its eighth beat came before the start's
       ``BVALID``
   * - A load start and an event whose first beat is in the same cycle
     - The event is rejected
   * - A report and the clear of its log in the same cycle
     - The report is captured, ``VALID`` reads 1
   * - Reports from both engines to one log in one cycle
     - Engine 0 is captured, ``OVERFLOW`` is set
   * - A walk CE and a scrub CE in one cycle
     - Each goes to its own log and counter
   * - A load start and a scrub read or queued write-back of its bank
     - The scrub read's finding is discarded. The write-back is written if it
       finds a free cycle before the release and dropped otherwise. No scrub
       write reaches the bank after the load's first write.
   * - A load start and a pending injection into its bank
     - The injection is ``ABORTED`` and writes nothing, unless its write was
       issued before the start, in which case it reads ``DONE``
   * - ``CANCEL`` and an injection's write in the same cycle
     - The write was issued first when ``STATE`` reads ``DONE``, otherwise
       the injection is ``ABORTED`` and writes nothing
   * - An injection and a sweep read of the same word
     - The bank's sweep waits while the injection is pending, so the sweep
       reads the word before or after the injection, never between its read
       and its write
   * - A swap that makes an injection's bank active before its write
     - The injection waits for a cycle in which the walk leaves the memory
       free, and events read the word before or after its write
   * - An arm to a bank whose ``BANK_UE`` is set
     - Refused (``REFUSED``, ``SWAP_ERR``)
   * - An arm, cancel or ``SWAP_SEQ`` write and the event with ``SWAP_SEQ``
     - See Swap under Model banks
   * - An arm and a load start, either order
     - The first to raise ``BVALID`` takes effect. An arm that comes second
       is refused (``REFUSED``, ``SWAP_ERR``), a start that comes second is
       ignored (``START_IGNORED``)
   * - A decision register write to the inactive bank and events of that bank
       in flight
     - ``BVALID`` waits until they have left or the bank is active
   * - A background load start and events of its target bank in flight
     - The load writes nothing until they have left
   * - A ``FENCE_CTRL`` write whose ``BVALID`` rises in cycle n and an
       event's first beat in cycle m
     - The new ``FENCED`` applies when m is n + 2 or later, the old one
       otherwise
   * - An automatic fence and a software request checked in the same cycle
     - The automatic fence is checked first, engine 0 before engine 1, and
       the software request against the state it leaves
   * - Automatic fences of both engines in one cycle
     - Engine 0 is fenced, engine 1's request is refused
   * - A fence or unfence during a load's readback
     - The engines in service in the cycle the load ends decide its result
   * - A fence or unfence while a swap is armed
     - The swap is unchanged and is taken by the event with ``SWAP_SEQ`` on
       its engine
   * - An unfence and a load of a bank whose copy in that engine is not valid
     - The unfence is refused while that bank is valid and the copy is not
   * - A ``HIST_CTRL`` write that sets ``CLEAR`` or clears ``ENABLE``, and
       updates still to be written
     - ``BVALID`` waits until every event triggered before it is written
   * - A ``HIST_BIN`` read and an update of the same bin
     - The read returns the count before or after the update (see Score
       histograms)
   * - A decision and a token added to its bucket in its read cycle
     - The decision reads ``LEVEL`` before the token, and a take and an add
       in one cycle leave ``LEVEL`` unchanged
   * - A ``LIMIT_CTRL`` write and a decision that reads the bucket in the
       write's cycle
     - The decision sees the bucket as before the write
   * - A ``LIMIT_BURST`` or ``LIMIT_PERIOD`` write while the bucket is enabled
     - See Bucket state under Trigger limits
   * - A ``LIMIT_MAP`` write and a swap
     - Each event is limited by the map of its own bank, as sampled with its
       other decision registers
   * - A ch2 record whose last beat is in cycle F or F + 1 of an event's first
       beat F
     - The record is a candidate of that event's match
   * - A ch2 record's first beat and an entry freed in the same cycle
     - The entry is free for records whose first beat comes in the next cycle
   * - A ``CH2_CTRL``, ``CH2_TOL_X`` or ``CH2_TOL_Y`` write and an event
     - The event uses the values in effect in the cycle of its first beat
   * - ``ENABLE`` cleared while a record is arriving
     - The record is dropped once, and its remaining beats are discarded
   * - ``ENABLE`` cleared while a record is selected
     - The record ends with its event, as matched or discarded
   * - A load request and a match in progress
     - The match runs, and the rejected event discards its record

Reset
-----

In every cycle that follows an edge at which ``i_rst_n`` was sampled low, the
block holds ``o_feat_tready``, ``o_ch2_tready``, ``o_csr_awready``,
``o_csr_wready``, ``o_csr_arready`` and ``o_dram_rready`` low, and
``o_trig_valid``, ``o_rec_tvalid``, ``o_dram_arvalid``, ``o_csr_bvalid``,
``o_csr_rvalid`` and ``o_irq`` low. Reset clears every register to its reset
value, every counter, the sequence number, the engine alternation, the
metadata queue and the record FIFO. It sets ``ACTIVE_BANK`` to 0, clears
``BANK_VALID`` of both banks, the armed swap and ``SWAP_SEQ``, and so drops
``STATUS.MODEL_VALID``. It also clears ``SCRUB_CTRL``, the sweep positions and
counts, ``BANK_UE``, the three logs and the injection state, and drops every
queued write-back and a pending injection. It puts both engines in service,
clears ``FENCE_CTRL``, ``FENCE_STATUS`` and every ``COPY_VALID`` bit, resets
the histogram registers and starts the same 256-cycle clear of the bins
that ``HIST_CTRL.CLEAR`` runs. It disables every bucket, so every ``LEVEL`` is
0, and sets every ``LIMIT_MAP`` to its reset value. It empties the ch2 record
buffer and resets ``CH2_CTRL`` and the other ch2 registers. A write-back or injection cut off by
reset leaves no word that is read before the next load, because no bank is
valid. The model memories keep their contents but every
event is rejected until a load succeeds, or until a background load
succeeds and a swap to its bank is armed for the next event. Events, triggers and records in flight at reset are lost and
not counted. Reads outstanding on the DRAM port are abandoned, so the DRAM
side must be reset together with the block. A record cut by reset and a
register access without its response are abandoned too, so the record sink and
the register master must be reset together with the block, like the DRAM side.
A transfer on any port in the first cycle after reset is handled normally.
