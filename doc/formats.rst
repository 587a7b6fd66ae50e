Ophiuroid-BDT file formats
==========================

The reference model, ``model/oph_model.py``, computes from an ensemble and a
list of events the decision and the record that the block must produce for
every accepted event. Its arithmetic, the trigger and record fields and the
model image follow the sections Decision arithmetic, Trigger port, Record
stream and Model image of the *Ophiuroid-BDT interface specification*. This
guide describes the files that you exchange with the model: the ensemble
JSON, the event file, the decision configuration and the expected decisions.
All multi-byte binary fields are little-endian.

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
       ``--active-bank``
     - ``--out`` expected decisions
   * - ``random-ensemble``
     - ``--seed``, ``--lanes``, ``--depth-min``, ``--depth-max``,
       ``--disabled-fraction``, ``--full-scale max|min``, ``--bias max|min``,
       ``--trees``, ``--regions``
     - ``--out`` ensemble JSON
   * - ``events``
     - ``--seed``, ``--count``, ``--ensemble``, ``--invalid-fraction``,
       ``--threshold-hit-fraction``, ``--all-invalid-fraction``, ``--regions``
     - ``--out`` event file

Every command reports its progress on standard error. The same functions are
available when you import the module (``load_ensemble``, ``pack``,
``read_events``, ``scores``, ``decide``, ``expect``, ``expect_swap``,
``record_beats`` and others), which is how the tests and the testbench scripts
use it.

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

``expect`` writes one line per accepted event, in event order, with 17
hexadecimal fields separated by single spaces. Negative scores are written as
25-bit two's complement, the form of ``o_trig_score``. The file holds no
header or comment, so ``$fscanf`` with seventeen ``%h`` conversions reads one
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
     - Parity error, always 0
   * - 9
     - 1
     - Bank of the event, the value of record bit 87
   * - 10 to 17
     - 7 each
     - Scores of classes 0 to 7

For example, the line

::

   00000002 53dde849eabc 0 5 001901a 0 1 0 1 00174cf 000d9a9 1febb86 000227e 1ff0b52 001901a 1ff55ae 1ff8b46

is the decision of sequence number 2 in region 0, decided in bank 1 and won by
class 5 with score 0x1901a. It passes with code 0, and class 2 scored
-0x1447a.

Every event given to ``expect`` is taken as accepted, so the sequence numbers
run from ``--first-seq`` (default 0) up by one per line and wrap at 2^32. A
test that makes the block reject, drop or overrun events must pass only the
accepted ones to ``expect``. The parity field is always 0, and a test that
injects a parity error sets it on the affected events itself.

The three record beats of a decision come from ``record_beats``, which
returns them as 128-bit integers in the layout of the interface
specification, the bank included.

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
