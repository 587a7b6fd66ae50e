Ophiuroid-BDT file formats
==========================

The reference model, ``model/oph_model.py``, computes from an ensemble and a
list of events the decision and the record that the block must produce for
every accepted event. Its arithmetic, the trigger and record fields and the
model image follow the sections Decision arithmetic, Trigger port, Record
stream and Model image of the *Ophiuroid-BDT interface specification*. This
guide describes the files that you exchange with the model: the ensemble
JSON, the event file, the decision configuration, the expected decisions, the
error plan with its walk reports, and the decoder vectors. All multi-byte
binary fields are little-endian.

Typical use
-----------

You train an ensemble offline, write it as an ensemble JSON with integer
thresholds and leaves, and pack it into a model image:

.. code-block:: sh

   python3 model/oph_model.py pack --ensemble logic_l3.json --out logic_l3.img

You then check the model against onnxruntime on a set of events, and write the
decisions that the testbench expects:

.. code-block:: sh

   python3 model/oph_model.py xcheck --ensemble logic_l3.json --events ev_seed7.bin
   python3 model/oph_model.py expect --ensemble logic_l3.json --events ev_seed7.bin \
       --config recipe.json --out expected.txt

When the block holds two models, one per bank, and swaps between them at
chosen sequence numbers, you give the model of bank 1 and the swap points as
well (see Model banks and swaps):

.. code-block:: sh

   python3 model/oph_model.py expect --ensemble logic_l3.json --config recipe.json \
       --bank1-ensemble logic_l4.json --bank1-config recipe_l4.json \
       --swap 5000 --swap 90000 --events ev_seed7.bin --out expected.txt

For tests without a trained ensemble, the model draws random inputs:

.. code-block:: sh

   python3 model/oph_model.py random-ensemble --seed 7 --lanes 32 --out rand7.json
   python3 model/oph_model.py events --seed 7 --count 200000 --ensemble rand7.json \
       --out ev_seed7.bin

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Reads
     - Writes
   * - ``pack``
     - ``--ensemble``, ``--lanes`` (default 32)
     - ``--out`` binary image, ``--hex`` optional hex image
   * - ``xcheck``
     - ``--ensemble``, ``--events``, ``--lanes``, ``--limit``
     - Differing events on standard output, exit status 1 if any
   * - ``expect``
     - ``--ensemble``, ``--events``, ``--config``, ``--lanes``, ``--first-seq``,
       ``--bank1-ensemble``, ``--bank1-config``, ``--swap`` (repeatable),
       ``--active-bank``, ``--error-plan``
     - ``--out`` expected decisions, ``--errors-out`` walk reports of the
       error plan
   * - ``random-ensemble``
     - ``--seed``, ``--lanes``, ``--depth-min``, ``--depth-max``,
       ``--disabled-fraction``, ``--full-scale max|min``, ``--bias max|min``,
       ``--trees``, ``--regions``
     - ``--out`` ensemble JSON
   * - ``events``
     - ``--seed``, ``--count``, ``--ensemble``, ``--invalid-fraction``,
       ``--threshold-hit-fraction``, ``--all-invalid-fraction``, ``--regions``
     - ``--out`` event file
   * - ``ecc-vectors``
     - ``--seed``, ``--words`` (data words of each kind, default 64)
     - ``--out`` decoder vectors
   * - ``ecc-word``
     - ``--memory`` (0 to 6 node level, 7 leaf) and either ``--data`` or
       ``--word``, in hexadecimal
     - The stored word of the data, or the syndrome, status and data used of
       the stored word, on standard output

Every command reports its progress on standard error. The same functions are
available when you import the module (``load_ensemble``, ``pack``,
``read_events``, ``scores``, ``decide``, ``expect``, ``expect_swap``,
``expect_with_errors``, ``record_beats`` and others), which is how the tests
and the testbench scripts use it.

Ensemble JSON
-------------

An ensemble is one JSON object:

.. code-block:: json

   {
     "format": "ophiuroid-ensemble",
     "version": 1,
     "bias": [[0, 0, 0, 0, 0, 0, 0, 0], [0, 0, 0, 0, 0, 0, 0, 0],
              [0, 0, 0, 0, 0, 0, 0, 0], [0, 0, 0, 0, 0, 0, 0, 0]],
     "trees": [
       {"model": 0, "class": 3, "enabled": true, "depth": 2,
        "feature": [5, 12, 40], "threshold": [100, -250, 0],
        "default_left": [1, 0, 0], "leaf": [-7, 11, 300, -1]}
     ]
   }

.. list-table:: Ensemble keys
   :header-rows: 1

   * - Key
     - Value
   * - ``format``
     - ``"ophiuroid-ensemble"``
   * - ``version``
     - 1
   * - ``bias``
     - Four rows (region 0 to 3) of eight integers (class 0 to 7), each from
       -2^24 to 2^24-1
   * - ``trees``
     - Up to ``16 x NUM_LANES`` trees. A ``null`` entry is an unused slot.

Tree ``t`` of the list is placed in lane ``t div 16``, slot ``t mod 16``. Slots
beyond the end of the list are packed as disabled, with every field 0. An
ensemble with more trees than the lane count holds is refused.

.. list-table:: Tree keys
   :header-rows: 1

   * - Key
     - Value
   * - ``model``
     - Region model, 0 to 3
   * - ``class``
     - Class the leaves add to, 0 to 7
   * - ``enabled``
     - ``true`` or ``false``. A disabled tree is still packed.
   * - ``depth``
     - ``d``, 1 to 7
   * - ``feature``
     - ``2^d - 1`` feature indices, 0 to 63
   * - ``threshold``
     - ``2^d - 1`` signed 16-bit thresholds
   * - ``default_left``
     - ``2^d - 1`` flags, 0 or 1 (``true`` and ``false`` are also read)
   * - ``leaf``
     - ``2^d`` signed 16-bit leaf values

Nodes are in heap order: node ``i`` has its left child at ``2i + 1`` and its
right child at ``2i + 2``, so level ``k`` holds nodes ``2^k - 1`` to
``2^(k+1) - 2`` and node ``2^k - 1 + p`` is the node reached by path ``p``.
Leaf ``j`` is the leaf reached by path ``j`` after the last level. The walk
goes left when the feature is less than the threshold and right when it is
equal or greater, as the interface specification states.

Thresholds and leaves are 16-bit integer codes. If your trainer produces
floating-point values, you must quantize them before writing the file.

Shallow trees in the image
~~~~~~~~~~~~~~~~~~~~~~~~~~

A tree of depth ``d`` below 7 is padded when it is packed. Every node below
level ``d - 1`` gets feature 0, threshold -32768 and default-left 0, so it
sends a valid feature right. Each original leaf ``j`` is repeated over the
``2^(7-d)`` depth-7 leaves ``j x 2^(7-d)`` to ``(j+1) x 2^(7-d) - 1``. Any path
through the padded levels therefore ends at a leaf equal to the original
leaf, whichever way the padding nodes go.

Model image files
-----------------

``pack`` writes the image exactly as the block reads it from DRAM: beat ``i``
is bytes ``16i`` to ``16i + 15`` of the file, padding beats included. At 32
lanes the file is 20,432 beats (326,912 bytes). With ``--hex`` it also writes
one beat per line as 32 hexadecimal digits, most significant digit first,
which ``$readmemh`` reads directly into a 128-bit memory. The CRC-32 of the
image is printed on standard error.

Event file
----------

An event file is a sequence of 152-byte records without a header, one record
per event, in the order in which the events are sent. Its size must be a
multiple of 152 bytes.

.. list-table:: Event record
   :header-rows: 1

   * - Bytes
     - Field
     - Type
     - Meaning
   * - 0 to 127
     - ``feature``
     - 64 x int16
     - Feature ``f`` at bytes ``2f`` and ``2f + 1``
   * - 128 to 135
     - ``invalid``
     - uint64
     - Bit ``f`` set when feature ``f`` is invalid
   * - 136 to 143
     - ``coord``
     - uint64
     - Stage coordinate in bits 47:0, bits 63:48 written as 0 and ignored
   * - 144
     - ``region``
     - uint8
     - Region, 0 to 3
   * - 145 to 151
     - ``pad``
     - 7 x uint8
     - Written as 0 and ignored

In NumPy the record is ``EVENT_DTYPE``, and ``read_events`` and
``write_events`` read and write a file. To drive the feature stream, you send
feature ``8b + j`` in ``TDATA[16j+15:16j]`` of beat ``b`` and its invalid bit
in ``TUSER[j]`` of the same beat. The region goes in ``TUSER[9:8]`` and the
coordinate in ``TUSER[57:10]`` of beat 0.

The value of an invalid feature is carried in the file but never used, and the
random events give such features arbitrary values to show that. Random events
also put features exactly on thresholds of the ensemble (``--ensemble``), at
-32768 and 32767, and include events with every feature invalid.

Decision configuration
----------------------

The decision registers, which are outside the image, are given as a JSON
object. Without ``--config`` the model uses the reset values: every class
enabled, every threshold 0 and every code 0.

.. code-block:: json

   {
     "format": "ophiuroid-config",
     "version": 1,
     "class_en": [255, 255, 15, 255],
     "thresh": [[0, 0, 0, 0, 0, 0, 0, 0], [0, 0, 0, 0, 0, 0, 0, 0],
                [5000, 5000, 0, 0, 0, 0, 0, 0], [0, 0, 0, 0, 0, 0, 0, 0]],
     "code": [[0, 0, 0, 0, 0, 0, 0, 0], [0, 0, 0, 0, 0, 0, 0, 0],
              [1, 2, 3, 4, 0, 0, 0, 0], [0, 0, 0, 0, 0, 0, 0, 0]]
   }

.. list-table:: Configuration keys
   :header-rows: 1

   * - Key
     - Value
     - Register
   * - ``class_en``
     - Four class-enable masks, bit ``c`` for class ``c``
     - ``CLASS_EN[r]`` = ``class_en[r]``
   * - ``thresh``
     - Four rows of eight signed thresholds, -2^24 to 2^24-1
     - ``THRESH[r][c]`` = ``thresh[r][c]``, bits 24:0
   * - ``code``
     - Four rows of eight trigger codes, 0 to 15
     - ``CODE[r]`` bits ``4c+3:4c`` = ``code[r][c]``

``format`` and ``version`` can be left out. ``config_registers`` returns the
register offsets and values that set the block to a configuration.

Expected decisions
------------------

``expect`` writes one line per accepted event, in event order, with 19
hexadecimal fields separated by single spaces. Negative scores are written as
25-bit two's complement, the form of ``o_trig_score``. The file holds no
header or comment, so ``$fscanf`` with nineteen ``%h`` conversions reads one
decision.

.. list-table:: Fields of a line
   :header-rows: 1

   * - Field
     - Digits
     - Content
   * - 1
     - 8
     - Sequence number
   * - 2
     - 12
     - Stage coordinate
   * - 3
     - 1
     - Region
   * - 4
     - 1
     - Winning class
   * - 5
     - 7
     - Winning score
   * - 6
     - 1
     - Trigger code
   * - 7
     - 1
     - Pass
   * - 8
     - 1
     - Error flags: bit 0 uncorrectable (record bit 93), bit 1 corrected
       (record bit 94)
   * - 9
     - 1
     - Bank of the event, the value of record bit 87
   * - 10 to 17
     - 7 each
     - Scores of classes 0 to 7
   * - 18
     - 1
     - Limited, the value of ``o_trig_limited`` and record bit 95
   * - 19
     - 1
     - Matched, the value of record bit 83

For example, the line

::

   00000002 53dde849eabc 0 5 001901a 0 1 0 1 00174cf 000d9a9 1febb86 000227e 1ff0b52 001901a 1ff55ae 1ff8b46 0 0

is the decision of sequence number 2 in region 0, decided in bank 1 and won by
class 5 with score 0x1901a. It passes with code 0, and class 2 scored
-0x1447a.

Every event given to ``expect`` is taken as accepted, so the sequence numbers
run from ``--first-seq`` (default 0) up by one per line and wrap at 2^32. A
test that makes the block reject, drop or overrun events must pass only the
accepted ones to ``expect``. The error flags are 0 unless you give an error
plan (see Error plans). Limited and matched are 0 from ``expect``. The
bucket model sets limited and clears pass and code of the decisions it limits
(see Trigger limits), and matched is set only for events that a second-channel
record was selected for. ``read_expected`` also reads lines of 17 fields,
written before these two fields existed, and takes both as 0.

The three record beats of a decision come from ``record_beats``, which
returns them as 128-bit integers in the layout of the interface
specification, the bank, both error bits, matched and limited included.

Model banks and swaps
---------------------

The block holds two banks, each with its own model and its own decision
registers, and every accepted event is decided with the model and the
registers of one bank (see Model banks in the interface specification). The
model follows this with the bank of every event.

Without ``--bank1-ensemble``, every event is decided with ``--ensemble`` and
``--config`` and written with bank ``--active-bank`` (default 0). With it,
``--ensemble`` and ``--config`` are bank 0's model and registers and
``--bank1-ensemble`` and ``--bank1-config`` are bank 1's. The first event
uses bank ``--active-bank``. Each ``--swap S`` is one swap: the event with
sequence number ``S`` and every later event use the other bank, exactly as
the block does for a swap armed with ``SWAP_SEQ`` equal to ``S``. Several
swaps give swaps back and forth. The compare is made on the sequence number
after its wrap at 2^32, and a swap whose sequence number no event carries
changes nothing. ``--swap`` needs ``--bank1-ensemble``.

``expect_swap`` does the same when you import the module. It takes one
``(model, config)`` pair per bank, where the model is an ensemble or a packed
image, so that you can check an image as the block reads it.
``bank_of_events`` returns just the bank of every event. A direct load
replaces the active bank's model and keeps its registers, so you model it by
computing the events after it with the new model in that bank.

Stored words and errors
-----------------------

The block stores every node and leaf word with six check bits (see Error
correction and scrub in the interface specification). The model computes the
same stored words and decodes them with its own implementation of the check-bit
table and the decode rules, so that you can plan errors in the stored bits and
get the decisions, record bits, log reports and counts that the block must
produce.

.. list-table:: Stored-word functions
   :header-rows: 1

   * - Function
     - Result
   * - ``ecc_encode(data, width)``
     - Check bits of a 23-bit node or 16-bit leaf data word
   * - ``ecc_store(data, width)``
     - Stored word, data in the low bits and the check bits above them
   * - ``ecc_syndrome(data, check, width)``
     - Stored check bits XOR the check bits of the stored data
   * - ``ecc_classify(syndrome, width)``
     - ``ECC_CLEAN`` (0), ``ECC_CORRECTED`` (1) or ``ECC_UNCORRECTABLE`` (2)
   * - ``ecc_flip_mask(syndrome, width)``
     - Data bits that the decoder inverts, 0 for a check-bit CE and a UE
   * - ``ecc_decode(word, width)``
     - Status, syndrome and the data that the walk uses
   * - ``stored_memories(model, lanes)``
     - The clean stored words of one bank, one array per memory, indexed by
       lane and address
   * - ``read_addresses(model, events, lanes)``
     - The address that every event reads in every memory of every tree

``width`` is ``NODE_DATA_W`` (23) or ``LEAF_DATA_W`` (16). The ``_array``
forms of ``ecc_encode`` and ``ecc_decode`` take NumPy arrays.
``ModelMemories`` holds the stored words of both engines and both banks:
``load`` writes a model into one bank of both engines, ``flip`` and ``apply``
invert stored bits of one word without new check bits, as an injection does,
and ``read`` and ``decode`` return one word. Memory 0 to 6 is a node level
and memory 7 the leaf memory, and addresses are those of the interface
specification. To find a word that a chosen event reads, take it from
``read_addresses``.

Error plans
~~~~~~~~~~~

An error plan lists stored-bit flips, one per line. Each line holds eight or
nine decimal integers separated by spaces. Text from ``#`` to the end of a line
is a comment, and blank lines are ignored.

.. list-table:: Fields of an error plan line
   :header-rows: 1

   * - Field
     - Name
     - Value
   * - 1
     - Engine
     - 0 or 1
   * - 2
     - Bank
     - 0 or 1
   * - 3
     - Lane
     - 0 to ``NUM_LANES`` - 1
   * - 4
     - Memory
     - 0 to 6 for a node level, 7 for the leaf memory
   * - 5
     - Address
     - Below the memory's depth: 16 x 2^k at level k, 2,048 in the leaf
       memory
   * - 6
     - First bit
     - Position in the stored word, below 29 for a node and 22 for a leaf
   * - 7
     - Second bit
     - A second position, different from the first, or -1 for a single bit
   * - 8
     - First sequence number
     - The flip is in effect for events from this sequence number on
   * - 9
     - Last sequence number
     - The last event that sees the flip, or -1 (or no field) for no end

For example, this plan gives every event on engine 0 a CE in the root of slot 3
of lane 1, and events 100 to 400 on engine 1 a UE in a leaf word:

::

   # engine bank lane memory address first second first_seq last_seq
   0 0 1 0 3 5 -1 0 -1
   1 0 0 7 1500 2 11 100 400

An event with sequence number ``n`` runs on engine ``n`` mod 2, because the
engines take accepted events in turn from engine 0 after reset. It reads its
bank's words in that engine, and it sees every flip of that engine and bank
whose range holds ``n``. Flips of one word add up, so two single-bit lines on
one word give a double-bit error. Use the last sequence number for a word that
the scrub repairs or a load rewrites. Sequence numbers are compared without
wrap.

``read_error_plan`` and ``write_error_plan`` read and write the file, and
``ErrorFlip`` is one line as a named tuple, with ``None`` for -1. ``expect``
with ``--error-plan`` applies a plan to its events, and
``expect_with_errors`` does the same when you import the module. It takes the
arguments of ``expect_swap`` and the plan, and optionally the sequence number
of every event, -1 for an event that the plan skips. It returns the decisions
and the walk reports. A decision uses the data that the walk uses: corrected
after a CE and as stored after a UE, so a UE can change a score. The
decision's ``parity_err`` is set when any read of the event had a UE, and its
``corrected`` when any read had a CE, also a CE in a lane and slot whose UE
is the one reported.

Walk reports
~~~~~~~~~~~~

Per event and slot, the model gives the UE report of the lowest lane with a
UE and the CE report of the lowest lane with a CE and no UE. A lane's report
names its first such read along the walk, level 0 to 6 and then the leaf.
``--errors-out`` writes one report per line, ordered by event, slot and kind,
as eleven decimal fields.

.. list-table:: Fields of a report line
   :header-rows: 1

   * - Field
     - Content
   * - 1
     - Event index in the event file, from 0
   * - 2
     - Sequence number
   * - 3
     - Kind, 0 for a UE report and 1 for a CE report
   * - 4 to 9
     - Engine, bank, slot, lane, memory and address
   * - 10
     - Syndrome
   * - 11
     - The value of ``UE_WHERE`` or ``CE_WHERE`` for the report

``read_reports`` reads the file back. ``error_totals`` gives the increments
of ``UNCORRECTABLE`` and ``CORRECTED``, the report counts, the ``ECC_UE`` and
``ECC_CE`` causes and the ``BANK_UE`` bits. ``walk_log`` gives a log's
``VALID`` and ``OVERFLOW`` after the reports of one kind, starting from a
clear log, and the reports that it may capture. The interface specification
orders the reports of one engine and slot only, so every report of the first
reporting event and of the event after it is a candidate. To check the
captured location exactly, plan a single report between two clears of the log.
``where_value`` and ``log_status_value`` pack the log registers.

Top-level testbench inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level input generator takes ``--error-plan`` for every test, and a
test can add flips with ``add_flip``. It then numbers the events in stream
order, giving a sequence number to each event that it expects to be accepted
and to each whose outcome is decided during the run, and applies the plan to
every variant. With a plan it writes these files beside the usual ones. Their
fields are decimal.

.. list-table:: Generator files with an error plan
   :header-rows: 1

   * - File
     - Content
   * - ``errors.txt``
     - The plan, nine fields a line, without comments
   * - ``ecc_<v>.txt``
     - One line per event of variant ``v``: assumed sequence number (-1 for
       none), engine (-1 for none), UE flag, CE flag, UE reports, CE reports
   * - ``ecc_reports_<v>.txt``
     - The walk reports of variant ``v``, as above

``expect_<v>.txt`` then holds the decisions under the plan. The manifest
gains ``error_flips`` and, per variant, ``variant_<v>_uncorrectable``,
``variant_<v>_corrected``, ``variant_<v>_ue_reports``,
``variant_<v>_ce_reports`` and ``variant_<v>_bank_ue``. Check the sequence
number of each trigger against the assumed one, because a rejected event
shifts the numbering of the events after it. Without a plan, the generator
writes exactly the files it wrote before.

Decoder vectors
~~~~~~~~~~~~~~~

``ecc-vectors`` writes the vectors that the decoder testbench compares with
the block's decoder functions. The first line holds the number of vectors.
Each further line holds eight hexadecimal fields: kind, data width, stored
word, error pattern, syndrome, status, flip mask and corrected data. A kind 0
vector is a clean stored word with an error pattern to XOR into it. The data
words of each width are all-zero, all-one, every single one and random, and
each gets no error, every single-bit error, every double-bit error and every
triple error in the check bits. A kind 1 vector is a bare syndrome, all 64 for
each width, with only the status and flip mask to check.

Cross-check with onnxruntime
----------------------------

``xcheck`` builds one ``TreeEnsembleRegressor`` graph (domain ``ai.onnx.ml``)
per region model from the enabled trees of that model, at their own depth and
without padding. Each graph has eight targets, one per class, and sums the
leaves with the region's bias as base values. The left child is the true
branch of a ``BRANCH_LT`` node, an invalid feature is fed as NaN, and a node
sends NaN to the true branch when its default-left bit is 1. Each event is run
through the graph of its region.

onnxruntime computes in single precision without saturation. Its scores are
clamped to -2^24 to 2^24-1 before they are compared, and they are exact
while every class sum stays within 2^24 in magnitude. Every graph also
contains a one-leaf tree of weight 0 on every class, because onnxruntime
reports 0, not the base value, for a class that no reached leaf adds to.

``xcheck`` prints one line for every event whose eight scores differ in any
class, then the number of events compared and the number that differ. Its
exit status is 1 when any event differs, 0 when none does and 2 when a file
cannot be read or is malformed.

Trigger limits
--------------

The bucket model, ``model/oph_limit.py``, follows the eight token buckets
cycle by cycle (see Trigger limits in the interface specification). You give
it every decision with its trigger cycle T, its pass, bank, region and
winning class, and every register write with the cycle in which its
``BVALID`` rises. It reads each decision's bucket from the ``LIMIT_MAP`` of
the decision's bank and region in cycle T - 1, and applies the token add, the
take, the clamp to the burst after the cycle's writes, the fill on enable,
the period rewrite and the disable exactly as the specification states them.
It returns each decision's pass, code and limited bit, ``LIMIT_COUNT`` of
every bucket, the ``LIMIT`` cause and ``LEVEL`` of every bucket in any cycle.

.. code-block:: python

   import oph_limit as limit

   writes = [limit.Write(100, limit.period_address(3), 5750),
             limit.Write(110, limit.burst_address(3), 4),
             limit.Write(120, limit.LIMIT_CTRL, 0x08)]
   limited, limits, result = limit.limit_decisions(decisions, triggers, writes)
   level = limits.level_at(3, cycle)

``decisions`` is an array of ``DECISION_DTYPE`` from ``expect`` and
``triggers`` holds the trigger cycle of each decision, at most one decision
reading in any cycle. The decisions that come back have pass and code cleared
and limited set where the bucket limited them, and ``result`` adds the bucket
of each decision (-1 for none) and whether it took a token. Writes to other
registers are ignored, except a write of 1 to ``IRQ_STATUS.LIMIT``, which
clears the cause.

.. list-table:: Bucket model
   :header-rows: 1

   * - Name
     - Use
   * - ``Limits(start)``
     - The buckets and maps at their reset values from cycle ``start``
   * - ``Limits.preset(address, value)``
     - A ``LIMIT_MAP`` word written before any decision
   * - ``Limits.run(...)``
     - Decisions and writes of one stretch of time; a later call continues
       from the cycle where the last one ended
   * - ``level_at(b, t)``, ``count_at(b, t)``, ``cause_at(t)``
     - ``LEVEL``, ``LIMIT_COUNT`` and the ``LIMIT`` cause in cycle t
   * - ``map_value(targets)``, ``map_targets(value)``
     - A ``LIMIT_MAP`` word from eight buckets (``None`` for no bucket), and
       back
   * - ``period_address(b)``, ``burst_address(b)``, ``level_address(b)``,
       ``count_address(b)``, ``map_address(bank, r)``
     - Register offsets of the interface specification

A read whose address handshake is in cycle a returns the value of cycle
a + 1, so a ``LIMIT_LEVEL[b]`` read returns ``level_at(b, a + 1)``. A
``LIMIT_COUNT`` or cause shows a limited decision from T + 1.

A ``LIMIT_MAP`` write is a decision register write: a decision triggered
before its ``BVALID`` uses the old map and one triggered 8 or more cycles
after it the new map. The model raises ``AmbiguousDecision`` for a passing
decision in between whose class the write moves, so a test must keep map
writes clear of the decisions of their bank. For a write that waits for the
events of an inactive bank, give the cycle in which its ``BVALID`` finally
rises.

Testbench expected lines
~~~~~~~~~~~~~~~~~~~~~~~~

The top-level scoreboard reads the expected decisions of variant v from
``expect_<v>.txt``, one line per event in stream order, in decimal: class,
score, code, pass, bank, the eight scores, limited and matched. A line that
ends after the scores has limited and matched 0. A test may replace the lines
of one variant from its own file (``load_expected_file`` of the scoreboard),
which is how the limit tests give the decisions after the buckets.

Limit test inputs
~~~~~~~~~~~~~~~~~

The limit tests play events and make register writes at planned cycles, so
that the model knows every trigger and every write. Cycles are counted from
the anchor of an epoch, which the testbench picks when the epoch starts.
Every bucket is disabled between two epochs, so the time between them does
not matter. The generator writes these files beside the usual ones, all in
decimal.

.. list-table:: Limit test files
   :header-rows: 1

   * - File
     - One line per
     - Fields
   * - ``limit_writes.txt``
     - Planned write
     - Epoch, cycle, cycle of its ``BVALID`` (later for a write that waits),
       address, data
   * - ``limit_reads.txt``
     - Planned read
     - Epoch, cycle of its address handshake, address
   * - ``limit_timelines.txt``
     - Change of a value
     - Kind (0 ``LEVEL``, 1 ``LIMIT_COUNT``, 2 the ``LIMIT`` cause,
       3 ``LIMIT_CTRL``), epoch, bucket (0 for the others), cycle, value
       from that cycle on
   * - ``limit_events.txt``
     - Event
     - Index, epoch, cycle of its first beat, trigger cycle (-1 for none)
   * - ``limit_expect.txt``
     - Event
     - The expected line of the event after the buckets

The manifest gives each epoch's lead, segment, first beat and end, the
windows of the record sink stalls, and the steps that the testbench makes at
run time: a background load with the recipe and map of its bank, an arm, a
reset. No planned write falls in the window of such a step.

Second sensor channel
---------------------

The second-channel model, ``model/oph_pair.py``, gives every event the
features that the block pairs into it (see Second sensor channel in the
interface specification). It runs cycle by cycle over the record buffer: it
takes the cycle of every main-stream first and deciding beat with the event's
outcome, the cycle of every ch2 beat, and the cycle in which the ``BVALID`` of
every ``CH2_*`` write rises. It applies the window, the oldest-first select,
the compare at F + 2, the end of a selected record, expiry with its hold, drops,
framing, the ``ENABLE`` rules and the entry limit, and returns for every event
whether its match ran, the record it selected and its ``MATCHED`` bit, and for
every record how and in which cycle it ended. The merged events then go
through ``expect`` or ``xcheck`` unchanged, so you check the decisions of
paired events exactly as those of plain ones.

You merge a ch2 record file into an event file, and check the merged events
against onnxruntime:

.. code-block:: sh

   python3 model/oph_pair.py merge --events ev_seed7.bin --records ch2_seed7.txt \
       --out merged.bin --summary pairs.txt
   python3 model/oph_model.py xcheck --ensemble rand7.json --events merged.bin

To try this without a record file of your own, ``draw`` writes one for an
event file. It times the events at one per 8 cycles, all accepted, and gives
each a record that leads it by a fixed lead, inside the window, but for a
fraction that it leaves out:

.. code-block:: sh

   python3 model/oph_pair.py draw --events ev_seed7.bin --seed 7 --lead 40 \
       --out ch2_seed7.txt

.. list-table:: Commands of the second-channel model
   :header-rows: 1

   * - Command
     - Reads
     - Writes
   * - ``merge``
     - ``--events``, ``--records``
     - ``--out`` merged event file, ``--summary`` optional pairs, and the six
       counters on standard output
   * - ``draw``
     - ``--events``, ``--seed``, ``--lead`` (default 40), ``--beat`` (default
       3), ``--tol-x`` and ``--tol-y`` (default 4), ``--missing`` (default
       0.1)
     - ``--out`` ch2 record file

In the merged file, features ``8 x BEAT`` to ``8 x BEAT + 15`` of an event
whose match ran hold the selected record's features and invalid flags, or are
all invalid when no record was selected. An event whose match did not run (an
overrun, or ``ENABLE`` 0 at its first beat) keeps its own features. A
``--summary`` line holds the event index, 1 when its match ran, the index of
the selected record (-1 for none) and ``MATCHED``, in decimal.

Ch2 record file
~~~~~~~~~~~~~~~

A ch2 record file is a text file of three kinds of lines, with fields
separated by spaces. Text from ``#`` to the end of a line is a comment, and
blank lines are ignored. Cycles are decimal and count from any origin that
all lines of the file share.

.. list-table:: Lines of a ch2 record file
   :header-rows: 1

   * - Line
     - Fields
   * - ``event FIRST DECIDE OUTCOME``
     - One line per event of the event file, in its order: the cycle of the
       first beat, the cycle of the deciding beat (-1 for an event that is
       never decided) and the outcome, ``accepted``, ``overrun``, ``rejected``
       or ``framing``
   * - ``record CYCLES COORD INVALID FEATURES``
     - One line per framed unit of the ch2 stream, in stream order: the cycle
       of every beat, separated by commas, with ``TLAST`` on the last; the
       coordinate of the first beat in 12 hexadecimal digits; the 16 invalid
       flags in 4 hexadecimal digits, bit ``j`` for feature ``j``; and the 16
       features in 64 hexadecimal digits, feature ``j`` in bits
       ``16j+15:16j``, most significant digit first
   * - ``write CYCLE REGISTER VALUE [STROBE]``
     - A register write whose ``BVALID`` rises in the cycle given:
       ``CH2_CTRL``, ``CH2_TOL_X``, ``CH2_TOL_Y`` or ``CH2_AGE`` (or the
       offset), the value (``0x`` for hexadecimal) and the byte strobes in one
       hexadecimal digit, 0xF when left out

The registers start at their reset values, so ``ENABLE`` is 0 until a
``write`` line sets it. A unit of one beat is a framing error, one of two
beats is a record, and one of three or more is a framing error at its
second beat whose later beats are discarded. The coordinates of the events
come from the event file. For example:

::

   write 0 CH2_TOL_X 0x4
   write 1 CH2_CTRL 0x301
   record 10,11 0000a0000064 0000 0001000200030004000500060007000800090010001100120013001400150016
   event 20 27 accepted

pairs the event with first beat 20 with the record whose last beat is in cycle
11, when the event's X is within 4 of 100 and its Y is 160, and places the
record's features in beats 3 and 4 of the event.

Importing the module
~~~~~~~~~~~~~~~~~~~~

``pair(events, records, writes)`` runs the model on ``MainEvent``,
``Record`` and ``Write`` tuples and returns the per-event and per-record
results, the cycle of every counter increment and every ``CH2`` cause, and
the entries held in every cycle. ``merge`` gives the merged events and
``matched_flags`` the ``MATCHED`` bit of every event. ``counters_at``,
``cause_at`` and ``entries_read`` give what software reads: a counter and the
cause show an increment from the second cycle after it, and a
``CH2_STATUS`` read whose address handshake is in cycle a returns the
entries held in cycle a. ``check_totals`` checks that every record ended
once and that matched plus missed equals the accepted events whose match ran.
``read_record_file`` and ``write_record_file`` read and write the record
file.

Top-level testbench inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The second-channel tests of the top-level generator plan every beat of both
streams and every register write at a cycle of their own, run the ingest and
second-channel models over the plan, and write the expected decisions of the
merged events, with ``MATCHED`` in the last field of each line. They add
these files beside the usual ones.

.. list-table:: Generator files of the second-channel tests
   :header-rows: 1

   * - File
     - Content
   * - ``ch2.txt``
     - The ch2 stream, in the line format of ``events.txt``: features 0 to 15
       of a line are the record's, with their flags in the low bits of the
       invalid field, and the outcome field holds the record's end (0
       dropped, 1 framing, 2 matched, 3 discarded, 4 expired, -1 none). A
       piece plays one or more segments, each after the one before with no
       idle cycle between them
   * - ``ch2_units.txt``
     - One line per unit: stream (0 main, 1 ch2), line index, piece and the
       planned cycle of its first beat from the piece's start, -1 when the
       unit is not played
   * - ``ch2_records.txt``, ``events.bin``, ``ensemble.json``
     - The plan as a ch2 record file, the events as sent and the ensemble, for
       ``merge`` and ``xcheck``, in tests without a reset

The manifest describes each piece (``ch2_piece_<p>_...``): its setup, its
planned writes and reads with the values that the reads must return, a reset
when there is one, and the counters, the ``CH2`` cause and the register
values that the piece leaves.
