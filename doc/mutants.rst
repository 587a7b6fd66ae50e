Mutation testing
================

The mutation run checks that the tests notice a broken design. It plants at
least 30 one-line faults in the RTL (38 at present), one at a time, each in a
copy of the project, and runs the one test that is expected to catch it. A
fault that makes its test fail is killed. A fault that lets its test pass has
survived, and it either gets a test that kills it or is shown to change
nothing that you can observe. The faults are deliberate test bugs. They are
never planted in the product RTL, only in copies under ``build/mutants/``.

The faults are listed in one table, ``dv/mutants/mutants.tsv``. Each row gives
the unit, the file and line, the class of the line (control or data), the old
and new text of the line, the test that should catch the fault, and a waiver
column. The table is committed before any run. Half of its rows are control
lines.

Running the faults
------------------

Run every fault with:

.. code-block:: shell

   make mutants

The target comes from ``dv/mutants/mutants.mk``. For each row it copies the
project without its build folder, its git data and editors' temporary files
into ``build/mutants/<id>/``, checks that the old text is exactly on the
recorded line, replaces that line and runs ``make test TEST=<test> SEED=1`` in
the copy. Four faults run at a time. Before the faults, every test that the
table names runs once on an unchanged copy, so that a test that already fails
cannot kill anything.

.. list-table:: Make variables of the mutation run
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``MUTANTS``
     - all rows
     - Comma-separated ids to run, for example ``MUTANTS=M03,M10``
   * - ``MUTANT_JOBS``
     - 4
     - Faults run at a time, at most 4
   * - ``MUTANT_TIMEOUT``
     - 900
     - Wall-clock limit of one fault in seconds, and again of its proof

The run prints one line per fault as it finishes, writes
``build/mutants/results.tsv`` and ends with a summary. It exits non-zero
unless every row is killed, proved equivalent or waived.

.. list-table:: Verdicts
   :header-rows: 1

   * - Verdict
     - Meaning
     - Counts as
   * - killed
     - The simulator log holds a checker error, a failed assertion, a
       ``TEST FAILED`` line or the testbench watchdog
     - Pass
   * - equivalent
     - The test passed, and eqy proved the faulty module equal to the product
     - Pass
   * - survived (waived)
     - The test passed, and the row carries a written reason
     - Pass
   * - survived
     - The test passed
     - Fail
   * - line gone
     - The old text is no longer on the recorded line
     - Fail until the row is updated or leaves the table
   * - build error
     - The simulator reported a compile or elaboration error
     - Fail until the row leaves the table
   * - time-out
     - No result within the wall-clock limit
     - Fail
   * - error
     - The test failed without a message from the simulator, for example a
       crash or a failed stimulus generator
     - Fail
   * - no baseline
     - The named test is not registered, or fails without the fault
     - Fail

A build error or a time-out is never counted as a kill. A copy stays in
``build/mutants/<id>/`` after the run, with the make output in
``mutant.log`` and the test logs under ``build/test/``, so you can rerun the
test there by hand.

How the lines were drawn
------------------------

The script ``dv/mutants/draw.py`` lists the candidate lines, splits them into
control and data lines, and draws the same number of each. Candidate lines
come from the units and their helper modules, which *Ophiuroid-BDT unit
interfaces* describes.

.. list-table:: Files drawn from
   :header-rows: 1

   * - Unit
     - Files
   * - ingest
     - ``oph_ingest.sv``
   * - inflight
     - ``oph_inflight.sv``
   * - fbuf, lane, leaf, reduce
     - ``oph_fbuf.sv``, ``oph_lane.sv``, ``oph_leaf.sv``, ``oph_reduce.sv``
   * - engine
     - ``oph_engine.sv``, ``oph_signature.sv``
   * - merge
     - ``oph_merge.sv``, ``oph_fifo.sv``
   * - decide, rec
     - ``oph_decide.sv``, ``oph_rec.sv``
   * - load
     - ``oph_load.sv``, ``oph_crc32.sv``
   * - csr
     - ``oph_csr.sv``, ``oph_csr_counter.sv``

The package, the RAM wrappers and the top level are left out. A line is a
candidate when it is logic (an assignment, a condition, a ``case`` or
``return`` expression, a port expression, or the continuation of one of these)
and one of the operators below applies to it. Comments, the module header,
declarations, ``localparam`` and ``parameter`` lines, loop headers, generate
conditions with a named block, elaboration checks and everything between
```ifndef SYNTHESIS`` and ```endif`` are left out. Only the right-hand side of
an assignment is changed, and operators inside a bit or part select are left
alone, except for a bank name.

A line is control when one of these holds, and data otherwise:

* It lies in a reset branch (``if (!i_rst_n ...)``).
* The last word of the name it assigns, without ``i_``, ``o_``, ``_r`` and
  ``_nxt``, is a control word.
* The name it assigns is declared as a single ``logic`` bit, which covers
  flags, enables and valids.
* The line steps the name it assigns by one, which makes it a counter.
* It is a condition or port expression, and a name in it holds a control word
  or is a single-bit signal.

The control words are: valid, ready, fire, commit, state, parse, busy,
active, pending, sequencing, enable, en, we, start, done, first, last,
accept, reject, rejected, drop, take, push, pop, full, empty, count, pointer,
reserved, unread, drain, since, outstanding, requests, rst, clear, hold,
closed, irq, idle, next, select, level, beat, part, slot, load, read, write
and increment. A continued line takes the class of the line that starts its
statement.

Each class is shuffled with ``shuf --random-source=<(yes y)``, so the draw
repeats for the same RTL. The lines are then taken in shuffled order, at most
one per unit in the first round, two in the second, and so on, until the
class is full. The table's header gives the number of candidates and a digest
of the files drawn from, and every later draw adds a comment with its digest.
The first draw found 381 control
and 46 data candidates and took 15 of each. Data lines with an operator are
rarer than control lines in this design, because most of its datapath is
plain register transfers.

.. list-table:: Fault operators, in the order they are offered
   :header-rows: 1

   * - Operator
     - Change
   * - ``==`` to ``!=``, ``!=`` to ``==``
     - Inverted equality
   * - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
     - Boundary of a comparison
   * - ``&&`` to ``||``, ``||`` to ``&&``
     - Swapped logical operator
   * - ``+`` to ``-``, ``-`` to ``+``
     - Swapped binary arithmetic
   * - ``1'b1`` to ``1'b0``, ``1'b0`` to ``1'b1``
     - Flipped constant bit
   * - Drop ``!``, drop ``~``
     - Removed negation
   * - Swap ``?:`` arms
     - Exchanged arms of a single conditional that forms the whole expression
   * - Bound ``- 1)`` to ``- 2)``
     - Off-by-one on a bound
   * - ``~`` before a bank name
     - The other bank. Offered only on a line that has no other offer, also
       inside a select

Every place on a line where an operator applies is an offer. The offers are
sorted by operator, in the order of the table, and then by position. The line
number modulo the number of offers picks the fault. A bank name is a name
whose last word is ``bank`` (``i_load_bank``, ``read_bank_r[g]``,
``i_event.meta.bank``), taken with the members and selects in front of it.
The bank operator exists because the bank selects of the engine and of decide
are plain transfers and selects, which no other operator reaches.

The test of a row is the unit's default test, unless a word on the line, or
in the branch that a condition line guards, points to a test aimed at that
feature. Every test is a CI test of the registered list.

.. list-table:: Tests of the rows
   :header-rows: 1

   * - Unit
     - Default test
     - Tests picked by a word on the line
   * - fbuf, lane, leaf, reduce, engine
     - ``engine_random``
     - ``engine_readback`` (readback, signature, drain and sequencing),
       ``engine_parity`` (parity and error), ``engine_saturate``
       (``SCORE_MAX`` and ``SCORE_MIN``), ``engine_banks`` (bank),
       ``engine_regions`` (region and bias)
   * - ingest
     - ``outcomes``
     - ``swap_after_reset`` (``bank_ready``), ``swap_registers`` (refusal,
       ``SWAP_SEQ`` behind, ``SWAP_SEQ`` write, cancel and arm checks),
       ``swap_races`` (other swap, sequence and bank lines)
   * - inflight
     - ``swap_write_hold``
     - None
   * - merge
     - ``smoke``
     - None
   * - decide
     - ``smoke``
     - ``swap_full_rate`` (bank)
   * - rec
     - ``rec_backpressure``
     - None
   * - load
     - ``load_good_2``
     - The load test of each error (CRC, response, geometry, header,
       readback parity and mismatch, alignment), ``load_start_busy``
       (ignored start), ``load_start_armed`` (start while a swap is armed),
       ``load_shadow_wait`` (bank busy and bank wait), ``load_shadow_2``
       (other background load and bank lines)
   * - csr
     - ``smoke``
     - ``parity`` (parity log), ``load_errors`` (load status), ``hold``,
       ``races`` (counters and interrupts), ``swap_write_hold`` (decision
       write hold), ``swap_refused`` (refused swaps), ``swap_registers``
       (other swap lines)

Keeping the table
-----------------

The drawn columns of a row never change. When the RTL changes, a row whose old
text is on exactly one line of its file moves to that line, and only its line
number changes. A row leaves the table when its old text is gone, when it is
on more than one line of its file, or when its fault does not build. A comment
in the table names every row that left and why. A row that left never comes
back in another form, and its id is never used again.

To refill a class that has lost rows, run:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since <revision> --per-class <count>

It draws from the current RTL with the same random source, skips lines that
the table already holds, keeps the spread across units and appends the new
rows under a comment with the new digest, until each class holds ``count``
rows (15 by default). ``--changed-since`` limits the draw to lines added or
changed since a git revision, and then only the rows already on those lines
count towards the spread. Without ``--add`` the script compares a fresh draw
with the table and leaves the table as it is. The test and waiver columns are
kept up after the draw.

The waiver column holds one of these:

* ``-`` for a row that must be killed.
* ``eqy:`` and a reason, for a fault that is equivalent. After the test
  passes, the run proves the faulty module equal to the product's with eqy
  (``NUM_LANES`` = 2 where the module has it) and counts the row as equivalent
  only if the proof passes.
* ``eqy unmatched=NAME,...:`` and a reason, for a fault in the reset value of
  a register. eqy matches nets of the same name in both designs and proves
  each one separately, so a changed reset value always fails at the register
  itself. The named nets are left unmatched, so that the proof follows the
  register's value through the logic that reads it to the next matched net.
  Name the register and the nets between it and the first register that
  cannot see the difference.
* ``waived:`` and a reason, for a fault that survives without a proof. At most
  two rows are waived.

Changes for the model banks
---------------------------

The model banks changed ten of the RTL files drawn from and added
``oph_inflight.sv``, so the table was revised before it was run again. Every row whose old text is still on
exactly one line moved to that line.

.. list-table:: Rows that moved
   :header-rows: 1

   * - Row
     - File
     - Old line
     - New line
   * - M01, M02
     - ``oph_ingest.sv``
     - 103, 143
     - 178, 218
   * - M04
     - ``oph_lane.sv``
     - 48
     - 50
   * - M09
     - ``oph_leaf.sv``
     - 248
     - 327
   * - M10 to M12
     - ``oph_reduce.sv``
     - 67, 102, 127
     - 73, 110, 135
   * - M13 to M15
     - ``oph_engine.sv``
     - 262, 353, 362
     - 280, 376, 385
   * - M19 to M21
     - ``oph_decide.sv``
     - 93, 162, 164
     - 94, 165, 167
   * - M22
     - ``oph_rec.sv``
     - 172
     - 173
   * - M23 to M25
     - ``oph_load.sv``
     - 89, 254, 358
     - 96, 287, 404

M03, M17 and M18 kept their lines. Ten rows left the table.

.. list-table:: Rows that left
   :header-rows: 1

   * - Row
     - Line
     - Reason
   * - M05, M06
     - ``oph_lane.sv`` 160, 172
     - Gone. The bank select stage after the node read renumbered the lane
       registers.
   * - M08, M31
     - ``oph_leaf.sv`` 175, 157
     - Gone. The bank select stage after the leaf read renumbered the leaf
       registers.
   * - M16
     - ``oph_engine.sv`` 399
     - ``if (!i_rst_n) begin`` is now on 8 lines of the file.
   * - M26
     - ``oph_load.sv`` 415
     - ``if (!i_rst_n || start_accept) begin`` is now on 4 lines of the file.
   * - M27
     - ``oph_csr.sv`` 139
     - Gone. The threshold block has one case per bank.
   * - M28, M29
     - ``oph_csr.sv`` 315, 325
     - Gone. The write selects compare ``aw_address``, and the threshold
       select adds the bank's base.
   * - M30
     - ``oph_csr.sv`` 331
     - ``if (!i_rst_n) begin`` is now on 12 lines of the file.

Of the 20 rows that stayed, 11 are control and 9 are data. The new rows were
drawn from the lines changed since release 1 (commit ``48b022c``) with:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since 48b022c --per-class 19

This found 130 control and 68 data candidates and added M32 to M49, 8
control and 10 data rows, so the table holds 19 of each. A count of 19 per
class is the smallest that gives every unit with changed lines a new row.

.. list-table:: Rows drawn on the bank code
   :header-rows: 1

   * - Area
     - Rows
   * - Ingest swap logic and framing
     - M33 (accept framing), M43 (active bank at a swap)
   * - Events in flight per bank
     - M38 (reset), M46 (trigger count)
   * - Background load
     - M36 (load clear after the bank wait), M47 (target bank)
   * - Swap and decision registers
     - M32 (``SWAP_STATUS.ARMED`` reset), M40 (threshold decode of both
       banks)
   * - Engine bank select
     - M35 (leaf read bank), M41 (result bank), M44 (node read bank), M45
       (bias load bank)
   * - Decide bank select
     - M39 (class enables of the event's bank), M48 (bank of the decision)
   * - Renumbered engine stages
     - M34 (branch compare), M37 (leaf write strobe reset), M42 (carry reset)
   * - Record
     - M49 (bank bit of beat 0)

Results
-------

The first run used the 30 drawn rows on the RTL they were drawn from: 25 were
killed and 5 survived. The table as it stands now was run at seed 1 after the
model banks.

.. list-table:: Results of the current table, seed 1
   :header-rows: 1

   * - Verdict
     - Rows
   * - killed
     - 33: M02, M03, M09 to M11, M13 to M15, M17 to M25, M33 to M36, M38 to
       M49
   * - equivalent
     - 2: M12, M32
   * - survived (waived)
     - 2: M01, M04
   * - survived
     - 1: M37

``make mutants`` therefore fails on M37, which is a known issue. M47 is
killed by the load testbench's cycle watchdog, because the load with the
fault never ends. Every other kill is a checker error or a failed assertion.

.. list-table:: Survivors
   :header-rows: 1

   * - Row
     - Fault
     - Resolution
   * - M01
     - ``stage_write`` defaults to 1 in ingest, so a staging write happens
       in every cycle
     - Waived. The extra writes go to the engine that is not due, or to a
       group that a real beat of the next event overwrites before that
       engine's next start. The level copies read the staging buffer only
       after an event's eighth beat, so no score changes. Every CI test of the
       top-level testbench passes with the fault at seed 1, the swap tests
       included.
   * - M04
     - The readback data valid of a lane resets to 1
     - Waived. The one spurious valid after reset only changes the read
       signature and the readback parity flag of the lane, and both are
       cleared when a readback starts, before the engine samples them. Every CI
       test of the engine testbench passes with the fault at seed 1.
   * - M11
     - The pad of the right lane in the first adder level uses ``<=``
     - Killed by ``engine_random3``, which now is a CI test at 3 lanes.
   * - M12
     - Saturation to ``SCORE_MAX`` uses ``>=``
     - Equivalent, because a total equal to ``SCORE_MAX`` saturates to the
       same value. eqy proves ``oph_reduce`` equal to the product with the
       fault. The same setup fails on ``>`` to ``<``.
   * - M32
     - ``SWAP_STATUS.ARMED`` resets to 1
     - Equivalent. The register follows the armed swap from the first cycle
       after reset, and the earliest read samples it two cycles later. eqy
       proves ``oph_csr`` equal to the product with the register, the read
       data mux, the read step, the read handshake and the port enable left
       unmatched. The same setup fails when the register is stuck at 1 after
       reset.
   * - M37
     - The write strobe of the leaf signature resets to 1
     - Not resolved. The strobe adds one word to the leaf write signature in
       the first cycle after reset, and every load clears that signature with
       ``i_load_clear`` before its first write, so the engine never reports
       the word. Every CI test of the engine testbench passes with the fault
       at seed 1. The fault is equivalent only under that load protocol. The
       leaf's own mismatch output shows the word, so eqy cannot prove the
       leaf equal to the product, and the two waivers are taken by M01 and
       M04, which are of the same kind.

The run takes about 10 minutes on four cores. The proofs of M12 and M32 take
about 9 and 6 minutes and run side by side. The tests take under a minute in
all, the longest being ``swap_full_rate`` at up to 45 seconds.
