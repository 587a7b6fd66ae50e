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
unless every row is killed, proved equivalent, proved equivalent under the
protocol or waived.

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
   * - protocol equivalent
     - The test passed, and the unit's miter proved the faulty unit equal to
       the product under the unit's input protocol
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
* ``miter:`` and a reason, for a fault that is equivalent only under the
  input protocol of its unit. After the test passes, the run proves the faulty
  unit with the unit's miter, described below, and counts the row as
  protocol equivalent only if the proof closes.
* ``waived:`` and a reason, for a fault that survives without a proof. At most
  two rows are waived.

Miter proofs under the input protocol
-------------------------------------

Some faults change a port of their unit only at times when the engine never
looks at it. eqy can't prove such a fault equivalent, because it compares the
ports in every cycle and knows nothing of the unit's inputs. A row whose
waiver column begins with ``miter:`` is proved instead with a formal miter in
SymbiYosys, which drives the product's unit and the faulty copy from the same
inputs and compares their outputs. This is neither an eqy nor an mcy proof.
It shows the fault equivalent only for the inputs and the times that its
assumptions allow, and these are listed below.

After the row's test passes, ``run.py`` copies ``oph_miter_<unit>.sby`` into
``build/mutants/<id>/miter/``, writes the product's unit there as the module
``oph_<unit>_gold`` and the faulty copy as ``oph_<unit>_gate``, and runs
SymbiYosys on it, with ``make``'s ``MUTANT_TIMEOUT`` as its wall-clock limit.
The row counts only if the prove task closes by k-induction and the cover task
reaches a compared readback with both readback outputs set. A miter exists for
``oph_lane`` and ``oph_leaf``, and the fault must lie in the unit's own file.
You can rerun a proof by hand with ``sby -f oph_miter_<unit>.sby`` in that
folder.

.. list-table:: Files of the miters, in ``dv/mutants/``
   :header-rows: 1

   * - File
     - Contents
   * - ``oph_miter_lane.sv``, ``oph_miter_lane.sby``
     - The lane miter and its proof and cover tasks
   * - ``oph_miter_leaf.sv``, ``oph_miter_leaf.sby``
     - The leaf miter and its proof and cover tasks
   * - ``oph_miter_clears.sv``
     - Counts the cycles since reset, notes the two readback clears and holds
       the reset and clear assumptions
   * - ``oph_miter_tags.sv``
     - Flat view of the leaf's slot tag tables, bound into both copies so that
       the miter can compare them
   * - ``oph_miter_ram_sp.sv``
     - The RAM wrapper's ports only, read as a blackbox and cut

The miters assume the following and nothing else. Walk, load and readback
commands, banks, levels, addresses and data are free in every cycle, including
combinations that the engine never drives.

.. list-table:: Assumptions of the miters
   :header-rows: 1

   * - Assumption
     - Reason
   * - Reset is asserted in the first cycle. It may be asserted again at any
       time.
     - As in every formal proof of the project.
   * - Both copies power up with the same value in every register and the same
       contents in every RAM.
     - The copies stand for two netlists of the same flops and macros, so only
       the faulty line may make them differ.
   * - Every RAM is cut at its wrapper. Its read word is free in every cycle,
       and both copies read the same word from the same RAM.
     - The miter asserts that both copies drive every RAM port alike in every
       cycle (enable, write, address and write data are registers that it
       compares), so two RAMs with the same contents return the same word.
   * - ``i_clear_write`` and ``i_clear_read`` are 0 in the first two cycles
       after reset.
     - In the engine both come from registers that reset to 0 and follow the
       loader's ``o_load_clear`` and ``o_readback_start``, which are reset
       registers too, so no clear reaches a lane or leaf before the third
       cycle after reset.

The miter asserts that every output of the unit is equal in both copies in
every cycle, except the readback outputs (``o_readback_mismatch`` and
``o_readback_parity_err``). These must be equal from the second cycle after
both a write clear and a read clear have been seen since the last reset,
because each signature reaches its output through one more register. The
engine uses them only within that time. *Ophiuroid-BDT
unit interfaces* (``oph_engine``) has every load begin with ``i_load_clear``
before its first write, and a readback start after the last write. The engine
passes both on to every lane and leaf a cycle later and samples the lanes'
readback outputs only at the end of the readback, which takes over 2,000
cycles.

To let the induction close, the miter also asserts that every register of the
two copies is equal in every cycle, with these exceptions. The readback
strobes and valids (``write_r``, ``readback_r``, ``readback_data_valid_r``
and ``readback_word_valid_r``) are equal from the second or third cycle after
reset, when a changed reset value has left them. The signatures and the
readback parity flag are equal once their clear has been seen, and the
mismatch register once both clears have been seen. These assertions are
proved along with the outputs, so they add no assumption.

Both proofs close by k-induction at depth 10, the lane's in about 15 seconds
and the leaf's in about a minute. They also close at depth 3. At depth 2 the
induction fails, because it may start from an unreachable state in which
``readback_r`` differs in the first cycle after reset. A depth of 10 lets the
base case reach the compared readback outputs. Each miter was checked on
faults that are not equivalent. Every one of them fails the base case by step
7, where step 0 is the reset cycle, at a readback output or the register that
drives it.

.. list-table:: Faults that the miters must not prove
   :header-rows: 1

   * - Fault
     - Failed assertion
   * - Leaf write strobe stuck at 1 after reset (``write_r <= 1'b1;`` in
       place of ``write_r <= i_leaf_write;``)
     - ``o_readback_mismatch`` of the leaf, step 7
   * - M37 with the clear of the leaf write signature tied to 0
     - ``o_readback_mismatch`` of the leaf, step 6
   * - M04 with the read clear left out of the lane's readback parity flag
     - ``o_readback_parity_err`` of the lane, step 6
   * - Clear of the lane read signature tied to 0
     - ``mismatch_r`` of the lane, which drives ``o_readback_mismatch``,
       step 7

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
drawn from the lines changed since version 1.0 (commit ``48b022c``) with:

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
model banks, with the miter route for M04 and M37, and ``make mutants``
passes.

.. list-table:: Results of the current table, seed 1
   :header-rows: 1

   * - Verdict
     - Rows
   * - killed
     - 33: M02, M03, M09 to M11, M13 to M15, M17 to M25, M33 to M36, M38 to
       M49
   * - equivalent
     - 2: M12, M32
   * - protocol equivalent
     - 2: M04, M37
   * - survived (waived)
     - 1: M01

M47 is killed by the load testbench's cycle watchdog, because the load with the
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
     - Protocol equivalent. The one spurious valid after reset only adds a
       word to the read signature of the lane and may set its readback parity
       flag, and the read clear at the start of a readback resets both before
       the engine samples them. Every CI test of the engine testbench passes
       with the fault at seed 1, and the lane miter proves the lane equal to
       the product under its input protocol.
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
     - Protocol equivalent. The strobe adds one word to the leaf write
       signature in the first cycle after reset, and every load clears that
       signature with ``i_load_clear`` before its first write, so the engine
       never reports the word. The leaf's own mismatch output shows it until
       then, so eqy can't prove the leaf equal to the product. Every CI test
       of the engine testbench passes with the fault at seed 1, and the leaf
       miter proves the leaf equal to the product under its input protocol.

The run takes about 11 minutes on four cores. The proofs of M12 and M32 take
about 10 and 6 minutes and run side by side, and the miters of M04 and M37
take under half a minute and about a minute. The tests take under a minute in
all, the longest being ``swap_full_rate`` at up to 45 seconds.
