Mutation testing
================

The mutation run checks that the tests notice a broken design. It plants at
least 30 one-line faults in the RTL (86 at present), one at a time, each in a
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
the copy. ``MUTANT_JOBS`` faults run at a time, each simulation on one thread.
Before the faults, every test that the table names runs once on an unchanged
copy, so that a test that already fails cannot kill anything. With
``MUTANT_BASELINE`` set to the results file of a test run of the same tree
(``.ci/run`` passes the test step's), the named tests found passing there
count as passed without a run of their own.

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
     - Faults run at a time, at most 8
   * - ``MUTANT_TIMEOUT``
     - 900
     - Wall-clock limit of one fault in seconds, and again of its proof
   * - ``MUTANT_BASELINE``
     - none
     - Results file of a test run of the same tree, whose passing named
       tests need no baseline run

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
     - The test passed, and eqy proved the fan-out cone of the changed line
       equal to the product's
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
   * - scrub
     - ``oph_scrub.sv``
   * - engine
     - ``oph_engine.sv``, ``oph_readback.sv``, ``oph_collect.sv``,
       ``oph_signature.sv``, ``oph_distribute.sv``, ``oph_lowest.sv``,
       ``oph_any.sv``
   * - merge
     - ``oph_merge.sv``, ``oph_fifo.sv``
   * - decide, rec
     - ``oph_decide.sv``, ``oph_rec.sv``
   * - load
     - ``oph_load.sv``, ``oph_load_image.sv``, ``oph_crc32.sv``
   * - csr
     - ``oph_csr.sv``, ``oph_csr_bus.sv``, ``oph_csr_control.sv``,
       ``oph_csr_counter.sv``, ``oph_csr_counters.sv``,
       ``oph_csr_decision.sv``, ``oph_csr_log.sv``, ``oph_csr_logs.sv``,
       ``oph_csr_scrub.sv``

The packages, the RAM wrappers and the top level are left out. A line is a
candidate when it is logic (an assignment, a condition, a ``case`` or
``return`` expression, a port expression, or the continuation of one of these)
and one of the operators below applies to it. Comments, the module header,
declarations, ``localparam`` and ``parameter`` lines, loop headers, generate
conditions with a named block, elaboration checks, lines that name only
upper-case constants (such as the continued condition of an elaboration check)
and everything between ```ifndef SYNTHESIS`` or ```ifdef FORMAL`` and
```endif`` are left out. Only the right-hand side of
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
The key of an assignment pattern (``bank:``) names a field, not a value, and
is not offered.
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
       ``engine_scrub`` (scrub, write-back, flush, release, claim, sweep and
       injection), ``engine_ecc`` (ECC, syndrome, corrected and
       uncorrectable flags, error flags and reports), ``engine_saturate``
       (``SCORE_MAX`` and ``SCORE_MIN``), ``engine_banks`` (bank),
       ``engine_regions`` (region and bias)
   * - scrub
     - ``scrub_random``
     - ``scrub_inject`` (injection), ``scrub_claim`` (claim, flush, release
       and quiet count), ``scrub_findings`` (findings, reports, CE and UE
       counts and the issue history), ``scrub_interval`` (interval and
       wait), ``scrub_walk`` (walk busy)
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
       readback ECC and mismatch, alignment), ``load_release_late`` (bank
       claim and scrub release), ``load_start_busy``
       (ignored start), ``load_start_armed`` (start while a swap is armed),
       ``load_shadow_wait`` (bank busy and bank wait), ``load_shadow_2``
       (other background load and bank lines)
   * - csr
     - ``smoke``
     - ``ecc_ue_bookkeeping`` (bank UE flags), ``ecc_inject_limits``
       (injection target, bits and checks), ``scrub_repair`` (scrub control,
       position, sweeps and scrub log), ``ecc_walk`` (CE and UE logs),
       ``load_errors`` (load status), ``hold``,
       ``races`` (counters and interrupts), ``swap_write_hold`` (decision
       write hold), ``swap_refused`` (refused swaps), ``swap_registers``
       (other swap lines)

Keeping the table
-----------------

The drawn columns of a row never change. When the RTL changes, a row whose old
text is on exactly one line of its file moves to that line, and only its line
number changes. A row leaves the table when its old text is gone from its
file, when it is on more than one line of its file, or when its fault does not
build. The file is a drawn column, so a row whose text has moved to another
file leaves as well. A changed text is a gone line, never an edit of the row.
A comment in the table names every row that left and why. A row that left is
never edited back in, and its id is never used again. Its line, as it now
reads, can come back only as a new row of a later draw.

To refill a class that has lost rows, run:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since <revision> --per-class <count>

It draws from the current RTL with the same random source, skips lines that
the table already holds, keeps the spread across units and appends the new
rows under a comment with the new digest, until each class holds ``count``
rows (15 by default). ``--changed-since`` limits the draw to lines added or
changed since a git revision, every line of a file that the revision does not
hold included, and then only the rows already on those lines count towards the
spread. Without ``--add`` the script compares a fresh draw with the table and
leaves the table as it is. The test and waiver columns are kept up after the
draw.

The waiver column holds one of these:

* ``-`` for a row that must be killed.
* ``eqy:`` and a reason, for a fault that is equivalent. After the test
  passes, the run proves the fan-out cone of the changed line equal to the
  product's with eqy, as described below, and counts the row as equivalent
  only if the proof passes.
* ``eqy unmatched=NAME,...:`` and a reason, for a fault in the reset value of
  a register. eqy matches nets of the same name in both designs and proves
  them equal, so a changed reset value always fails at the register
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

Equivalence proofs with eqy
---------------------------

An ``eqy`` row is proved on the part of its module that the changed line can
reach. After the row's test passes, ``run.py`` elaborates the product's module
and the faulty one with Yosys and the slang frontend, flattened and at
``NUM_LANES`` = 2 where the module has it. It takes the cells whose source
range covers the changed line, or, for a line that only connects nets, the
bits of the signal that the line assigns. From there it follows every net
forward, through registers, to the outputs, which gives the fan-out cone of the
line. Both designs are then cut down to that cone:

* A register outside the cone in both designs never sees the fault, so its
  output becomes an input port of the same name in both.
* An output outside the cone is left out, with the logic that only it needs.
* A register that drives a net named by ``unmatched=`` stays in.

eqy proves the two cones equal as one partition (``merge *``) with its
SymbiYosys strategy and the SMT engine (``smtbmc yices``, depth 2). A line
that leaves neither a cell nor an assigned signal after elaboration is proved
on the whole module in the same way. The proof has its own wall-clock limit of
``MUTANT_TIMEOUT`` (900 s by default), elaboration included, and counts only if
eqy passes within it. The files of the proof stay in
``build/mutants/<id>/eqy/``: both cones in JSON, ``mutant.eqy`` and
``eqy.log``.

.. list-table:: Proof times of the eqy rows
   :header-rows: 1

   * - Row
     - Cone of the changed line, SMT strategy
     - Whole module, SAT strategy
   * - M12
     - 6 to 8 s
     - 604 s
   * - M32
     - 6 to 7 s
     - 385 s

The earlier setup proved the whole module with eqy's SAT strategy. Besides
taking minutes, it called a real fault equivalent, an inverted bank bit in
``oph_reduce``. The cone setup fails on the inverted result bank of
``oph_reduce`` (the fault of M41) and on M12's line with ``<`` in place of
``>``, and it proves M12's line with ``> SCORE_MAX - 1``, which is equivalent
too. M32 has since left the table, and its time was measured before.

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

The miters assume the following and nothing else. Walk, load, readback, scrub
and injection commands, banks, levels, addresses and data are free in every
cycle, including combinations that the engine never drives. So are the lane's
walk reports and scrub results at the leaf's inputs.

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
every cycle, the walk's error reports, the scrub results and the write-back
busy flags included, except the readback outputs (``o_readback_mismatch`` and
``o_readback_ecc_err``). These must be equal from the second cycle after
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
readback ECC flag are equal once their clear has been seen, and the
mismatch register once both clears have been seen. These assertions are
proved along with the outputs, so they add no assumption.

Both proofs close by k-induction at depth 10, each in two and a half to four
minutes while the other faults of the run share the machine. The cover tasks
take 30 to 40 seconds for the lane and 10 to 15 for the leaf. Both proofs also
close at depth 3, in about a minute. At depth 2 the induction fails at the
assertion on ``readback_data_valid_r``, because it may start from an
unreachable state in the first cycles after reset. A depth of 10 lets the base
case reach the compared readback outputs. Each miter was checked on faults
that are not equivalent. Every one of them fails the base case by step
7, where step 0 is the reset cycle, at a readback output or the register that
drives it.

.. list-table:: Faults that the miters must not prove
   :header-rows: 1

   * - Fault
     - Failed assertion
   * - Leaf write strobe stuck at 1 after reset (``write_r <= 1'b1;`` in
       place of ``write_r <= i_leaf_write;``)
     - ``mismatch_r`` of the leaf, which drives ``o_readback_mismatch``,
       step 7, after ``write_r`` at step 3
   * - M37 with the clear of the leaf write signature tied to 0
     - ``mismatch_r`` of the leaf, step 6
   * - M04 with the read clear left out of the lane's readback ECC flag
     - ``o_readback_ecc_err`` of the lane, step 6
   * - Clear of the lane read signature tied to 0
     - ``mismatch_r`` of the lane, step 7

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

Changes for error correction and the scrubber
---------------------------------------------

Error correction on the model memories, the scrubber, the distribution and
reduction trees of the engine and the split of the register block changed
most of the files drawn from, so the table was revised before it was run
again. Every row whose old text is still on exactly one line of its file moved
to that line.

.. list-table:: Rows that moved
   :header-rows: 1

   * - Row
     - File
     - Old line
     - New line
   * - M01, M02, M33, M43
     - ``oph_ingest.sv``
     - 178, 218, 209, 240
     - 186, 226, 217, 248
   * - M03
     - ``oph_fbuf.sv``
     - 52
     - 56
   * - M04, M34, M44
     - ``oph_lane.sv``
     - 50, 209, 168
     - 98, 396, 351
   * - M37, M42
     - ``oph_leaf.sv``
     - 113, 231
     - 170, 468
   * - M10 to M12, M41
     - ``oph_reduce.sv``
     - 73, 110, 135, 148
     - 83, 153, 181, 195
   * - M45
     - ``oph_engine.sv``
     - 300
     - 405
   * - M19 to M21, M39, M48
     - ``oph_decide.sv``
     - 94, 165, 167, 114, 109
     - 95, 168, 170, 116, 111
   * - M22, M49
     - ``oph_rec.sv``
     - 173, 134
     - 175, 135
   * - M23 to M25, M36, M47
     - ``oph_load.sv``
     - 96, 287, 404, 298, 271
     - 98, 317, 434, 328, 279

M17, M18, M38 and M46 kept their lines. Seven rows left the table.

.. list-table:: Rows that left
   :header-rows: 1

   * - Row
     - Line
     - Reason
   * - M09
     - ``oph_leaf.sv`` 327
     - Gone. The readback flag is an ECC flag now, and its set line reads
       ``readback_ecc_r <= 1'b1;``.
   * - M13, M14, M15, M35
     - ``oph_engine.sv`` 280, 376, 385, 348
     - Gone. The load command, the readback flags, the sums stage and the
       leaf read bank were renamed when the engine gained its trees.
   * - M32
     - ``oph_csr.sv`` 546
     - Gone from its file. ``swap_armed_r <= 1'b0;`` is now in
       ``oph_csr_control.sv``.
   * - M40
     - ``oph_csr.sv`` 190
     - Gone from its file. The threshold decode is now in the register
       package, which is not drawn from.

Of the 31 rows that stayed, 15 are control and 16 are data. The new rows were
drawn from the lines changed since commit ``2a6a3c8``, the last before error
correction, with:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since 2a6a3c8 --per-class 20

This found 302 control and 144 data candidates and added M50 to M58, 5
control and 4 data rows, so the table holds 20 of each. A count of 20 per
class is the smallest that gives the scrubber a row of each class.
``oph_readback.sv`` and ``oph_collect.sv`` were split from ``oph_engine.sv``
after this draw. Their lines were candidates in ``oph_engine.sv`` then, and
later draws take them from their own files.

.. list-table:: Rows drawn on error correction and the scrubber
   :header-rows: 1

   * - Row
     - Unit, class
     - Line
     - Fault
     - Test
   * - M50
     - csr, control
     - ``oph_csr_bus.sv`` 90
     - The write data handshake fires on valid or ready alone
     - ``smoke``
   * - M51
     - leaf, control
     - ``oph_leaf.sv`` 191
     - The condition of a bank's injection write is inverted
     - ``engine_scrub``
   * - M52
     - scrub, control
     - ``oph_scrub.sv`` 70
     - The last address of a node level is two past the level's end
     - ``scrub_random``
   * - M53
     - lane, control
     - ``oph_lane.sv`` 84
     - An injection matches every lane but its target
     - ``ecc_inject_limits``
   * - M54
     - ingest, control
     - ``oph_ingest.sv`` 160
     - The arm check requires a pending cancel
     - ``swap_registers``
   * - M55
     - csr, data
     - ``oph_csr_decision.sv`` 63
     - The threshold write select subtracts the region and class offset
     - ``smoke``
   * - M56
     - leaf, data
     - ``oph_leaf.sv`` 162
     - A load writes the leaf words of the other bank
     - ``engine_banks``
   * - M57
     - reduce, data
     - ``oph_reduce.sv`` 119
     - The arms of the right lane's error flags are swapped, so the odd
       lanes' flags are lost
     - ``engine_ecc``
   * - M58
     - scrub, data
     - ``oph_scrub.sv`` 164
     - An injection is checked and issued against the other bank
     - ``scrub_inject``

The draw gave M57 ``engine_random``, which sets no error flag. Its test is
``engine_ecc``, and the word ``flags`` now points engine lines to that test.
M53 was drawn with ``engine_scrub`` and survived it, see the results.

Changes for the fan-out copies
------------------------------

The fan-out copies changed most files drawn from again. Every row whose old
text is still on exactly one line of its file moved to that line.

.. list-table:: Rows that moved
   :header-rows: 1

   * - Row
     - File
     - Old line
     - New line
   * - M03
     - ``oph_fbuf.sv``
     - 56
     - 70
   * - M04, M34, M44, M53
     - ``oph_lane.sv``
     - 98, 396, 351, 84
     - 118, 448, 398, 104
   * - M37, M42, M51
     - ``oph_leaf.sv``
     - 170, 468, 191
     - 211, 511, 232
   * - M10, M11, M12, M57
     - ``oph_reduce.sv``
     - 83, 153, 181, 119
     - 104, 176, 215, 142
   * - M18
     - ``oph_merge.sv``
     - 66
     - 69
   * - M19, M39, M48
     - ``oph_decide.sv``
     - 95, 116, 111
     - 109, 135, 130
   * - M23, M24, M25, M36, M47
     - ``oph_load.sv``
     - 98, 317, 434, 328, 279
     - 106, 332, 449, 343, 294
   * - M45
     - ``oph_engine.sv``
     - 405
     - 429
   * - M50, M55
     - ``oph_csr_bus.sv``, ``oph_csr_decision.sv``
     - 90, 63
     - 100, 65

Five rows left the table.

.. list-table:: Rows that left
   :header-rows: 1

   * - Row
     - Line
     - Reason
   * - M17
     - ``oph_merge.sv`` 46
     - Gone. The merge ORs the two engines' results, which are zero while not
       valid.
   * - M20, M21
     - ``oph_decide.sv`` 168, 170
     - Gone. The decision is formed in ``decision_nxt`` and loaded in groups.
   * - M41
     - ``oph_reduce.sv`` 195
     - Gone. The result is one assignment pattern, cleared while no result is
       due.
   * - M56
     - ``oph_leaf.sv`` 162
     - Gone. The leaf's write decode compares a registered copy of the load
       bank.

Before this draw ``draw.py`` learned to leave out the assertions under
```ifdef FORMAL``, lines of constants only and the keys of assignment
patterns, because a first draw on the new RTL offered all three. The new rows
were drawn from the lines changed since commit ``fd6c474``, the last before
the copies, with:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since fd6c474 --per-class 22

It added M59 to M67, 2 control and 7 data rows, so the table holds 22 of each.

.. list-table:: Rows drawn on the fan-out copies
   :header-rows: 1

   * - Row
     - Unit, class
     - Line
     - Fault
     - Test
   * - M59
     - leaf, control
     - ``oph_leaf.sv`` 420
     - The leaf reports write-back busy only when the lane's node queue is
       busy too
     - ``scrub_repair``
   * - M60
     - load, control
     - ``oph_load.sv`` 653
     - The part-enable copies of the vector assembly hold at 0 outside reset
     - ``load_good_2``
   * - M61
     - leaf, data
     - ``oph_leaf.sv`` 190
     - The tag readback reads the other bank's tag table
     - ``engine_banks``
   * - M62
     - engine, data
     - ``oph_collect.sv`` 266
     - The CE report names the other bank
     - ``engine_ecc``
   * - M63
     - lane, data
     - ``oph_lane.sv`` 95
     - The write-data copies of the load bank take the other bank
     - ``engine_banks``
   * - M64
     - load, data
     - ``oph_load.sv`` 691
     - The node select copies of the load data are inverted
     - ``load_good_2``
   * - M65
     - reduce, data
     - ``oph_reduce.sv`` 194
     - The bias slice copies of a class take the other bank
     - ``engine_banks``
   * - M66
     - merge, data
     - ``oph_merge.sv`` 56
     - The metadata queue is flushed in every cycle
     - ``smoke``
   * - M67
     - csr, data
     - ``oph_csr_bus.sv`` 220
     - A register read returns 0 on a hit and the data on a miss
     - ``smoke``

The draw gave M59 ``engine_scrub``, whose sweep ends before its check, so a
leaf write-back that the faulty busy flag lets the sweep hold off still lands
in time, and the row survived it. Its test is ``scrub_repair``, which checks
that every corrected word is repaired within the sweep time.

The per-bit selects of the copies were then written as continuous
assignments of generate loops, because as procedural loops they slowed the
Verilator models of ``make coverage`` several times over. M04, M34, M44, M53
and M63 in ``oph_lane.sv``, M42 in ``oph_leaf.sv`` and M19, M39 and M48 in
``oph_decide.sv`` moved by one to six lines. M61 left the table, because its
line became an ``assign``, and the same draw command added M68 (leaf, data,
``oph_leaf.sv`` 203: a load writes a leaf RAM whenever the bank copy names it,
with or without a write), whose test is ``engine_banks``.

Changes for fencing and histograms
----------------------------------

Fencing, the histograms and the slice registers changed most files drawn
from. Every row whose old text is still on exactly one line of its file moved
to that line. Six rows left: M24 (the loader's end code is now chosen by a
case statement), M49 (the record head takes its bank from another register),
M67 (the register bus's read data is now an ``oph_slice_reg``), and M38, M60
and M90, whose lines moved while their text stands on several lines of their
file. The files
``oph_hist.sv``, ``oph_hist_bin.sv``, ``oph_slice_reg.sv`` and
``oph_slice_mux.sv`` joined the draw, with the default tests
``hist_unit_rate`` for the histograms and ``engine_random`` for the slice
modules, and the words of fencing and of the histograms name their tests. The
new rows were drawn from the lines changed since commit ``c856e84``, the last
before this work, in three steps:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since c856e84 --per-class 30
   python3 dv/mutants/draw.py --add --changed-since c856e84 --per-class 33 --unit hist
   python3 dv/mutants/draw.py --add --changed-since c856e84 --per-class 34 --unit slice
   python3 dv/mutants/draw.py --add --changed-since c856e84 --per-class 33 --unit hist

The first added M69 to M87, 8 control and 11 data rows, of which only two fell
on the histograms. The option ``--unit`` limits a draw to the lines of named
units, and the second step added M88 to M93 on the histograms and the third
M94 on the slice modules. M90 then left with the last changes to
``oph_hist.sv``, and the fourth step added M95 and M96, control rows of the
histograms, so that the histograms hold four control and five data rows. The
table then holds 33 control and 33 data rows.

The draw gave M87 (the bank of a walk UE report inverted) ``swap_races``,
which sets no ``AUTO``, and it survived there. Its test is ``fence_limits``,
whose automatic fences after a swap depend on that bank. M01, which had been
waived as equivalent since version 1.0, is no longer equivalent: with one
engine fenced, the extra staging writes land in the engine that still holds
the last event's beats, and ``fence_offsets`` catches it. Its waiver is gone.
M92 (the clamp of ``HIST_SHIFT`` at ``>=`` rather than ``>``) is equivalent,
because a written value of 24 is stored as 24 either way. Its cone in
``oph_hist`` holds the memory macros, which the proof's front end reads only
as black boxes, and eqy's partition step then stops, so M92 is waived.

Changes for the loader split and the registered decodes
--------------------------------------------------------

The image parser left ``oph_load.sv`` for ``oph_load_image.sv``, the
histogram settings are now written byte by byte under their own enables, and
decide, the feature buffer, the register bus and the ingest gained registered
copies of their decoded enables. Every row whose old text is still on exactly
one line of its file moved to that line. Six rows left: M03 (the feature
buffer's staging write is now decoded a cycle early), M23 and M64 (their lines
moved to ``oph_load_image.sv``, and a row never changes its file), M39
(decide's first stage now registers the class enables of every
configuration), and M91 and M92 (the byte merge of the histogram settings is
gone). ``oph_load_image.sv`` joined the draw in the unit ``load``. The new
rows were drawn from the lines changed since commit ``889a289``, the last
before this work:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since 889a289 --per-class 34

This added M97 to M104, four control and four data rows, on the loader, the
histograms, decide, the ingest and the feature buffer. The table then holds 34
control and 34 data rows. The draw gave M101 (decide's class enable select
with ``||`` for ``&&``, which enables every class) ``smoke``, which enables
every class itself, and it survived there. Its test is ``formal_decide``,
which checks random class enables against a reference. M103 then left with
its line, when the feature buffer's entry select was rewritten as word
operations, and a further draw with the same command added M105, a data row
on the feature buffer's group decode, so that the table holds 34 rows of each
class.

Fixes to the ingest and the loader
----------------------------------

The automatic fence request now leaves out the bank of a swap whose cancel is
checked in the same cycle, and the loader's CRC stops at the first failed
beat. Every row kept its line. One row of each class was drawn from the lines
changed since commit ``8f75ff9``, the last before these fixes:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since 8f75ff9 --per-class 35

This added M106 (a control row on the CRC enable, ``load_good_2``) and M107 (a
data row that swaps the arms of the ingest's bank select for the automatic
request). The draw gave M107 ``swap_registers``, which never sets ``AUTO``,
so the fault would have no automatic request to act on. Its test is
``fence_limits``, which checks which banks an automatic request counts. Both
were run with ``run.py --only M106,M107`` on the final RTL and killed, and
again with the whole table in ``.ci/run``.

Trigger limits and the second channel
-------------------------------------

The limiter and the record buffer joined the draw as the units ``limit``
(``rtl/oph_limit.sv``, default test ``limit_unit_random``) and ``pair``
(``rtl/oph_pair.sv``, default test ``pair_unit_random``), and the register
block's new files ``oph_csr_limit.sv`` and ``oph_csr_ch2.sv`` joined the unit
``csr``. The changes moved 28 rows to new lines of the same text, and no row
left. Four control and four data rows were drawn from each new unit, on the
lines changed since commit ``116c459``, the last before this work:

.. code-block:: shell

   python3 dv/mutants/draw.py --add --changed-since 116c459 --unit limit --per-class 39
   python3 dv/mutants/draw.py --add --changed-since 116c459 --unit pair --per-class 43

This added M108 to M115 on the limiter (the take, the idle flag, the limited
flag, the counter's enable, the token due flag, the level step and its
compare) and M116 to M123 on the record buffer (the drop count, the framing
of a second beat, the arrival order, the outcome of a match, the age count,
the window compare and the window's upper bound). The table then holds 43
control and 43 data rows. All 16 were run with ``run.py --only`` on the final
RTL and killed, by the unit benches' checkers against their own models and by
the record buffer's assertions, and again with the whole table in
``.ci/run``.

Results
-------

The first run used the 30 drawn rows on the RTL they were drawn from: 25 were
killed and 5 survived. The table as it stands now was run at seed 1 by
``.ci/run`` on a fresh clone of the final RTL, and ``make mutants`` passes.

.. list-table:: Results of the current table, seed 1
   :header-rows: 1

   * - Verdict
     - Rows
   * - killed
     - 83: M01, M02, M10, M11, M18, M19, M22, M25, M33, M34, M36, M42 to M48,
       M50 to M55, M57 to M59, M62, M63, M65, M66, M68 to M89, M93 to M102,
       M104 to M123
   * - equivalent
     - 1: M12
   * - protocol equivalent
     - 2: M04, M37

Every kill is a checker error or a failed assertion. M01, waived since version
1.0, is now killed by ``fence_offsets`` through the ingest's assertion that no
staging write reaches an engine while its last event is still being copied.

.. list-table:: Survivors
   :header-rows: 1

   * - Row
     - Fault
     - Resolution
   * - M01
     - ``stage_write`` defaults to 1 in ingest, so a staging write happens
       in every cycle
     - Waived until version 1.3 as equivalent: the extra writes went to the
       engine that was not due. With one engine fenced they reach the engine
       in service while its last event is still in staging, and
       ``fence_offsets`` kills the fault.
   * - M04
     - The readback data valid of a lane resets to 1
     - Protocol equivalent. The one spurious valid after reset only adds a
       word to the read signature of the lane and may set its readback ECC
       flag, and the read clear at the start of a readback resets both before
       the engine samples them. All 20 CI tests of the engine testbench pass
       with the fault at seed 1, and the lane miter proves the lane equal to
       the product under its input protocol.
   * - M11
     - The pad of the right lane in the first adder level uses ``<=``
     - Killed by ``engine_random3``, which now is a CI test at 3 lanes.
   * - M12
     - Saturation to ``SCORE_MAX`` uses ``>=``
     - Equivalent, because a total equal to ``SCORE_MAX`` saturates to the
       same value. eqy proves the cone of the line in ``oph_reduce`` equal to
       the product's.
   * - M37
     - The write strobe of the leaf signature resets to 1
     - Protocol equivalent. The strobe adds one word to the leaf write
       signature in the first cycle after reset, and every load clears that
       signature with ``i_load_clear`` before its first write, so the engine
       never reports the word. The leaf's own mismatch output shows it until
       then, so eqy can't prove the leaf equal to the product. All 20 CI tests
       of the engine testbench pass with the fault at seed 1, and the leaf
       miter proves the leaf equal to the product under its input protocol.
   * - M53
     - An injection matches every lane but its target
     - Killed by ``ecc_inject_limits``. ``engine_scrub`` at seed 1 completes
       one injection, into a leaf word, which the faulty node match never
       sees, so the row survived it. ``ecc_inject_limits`` injects into node words of named
       lanes and checks the lane in ``CE_WHERE``. ``ecc_walk``,
       ``scrub_repair``, ``engine_scrub17`` and ``engine_scrub32`` kill the
       fault at seed 1 as well.
The run of the current table took 495 s on eight jobs in ``.ci/run`` of
version 1.6, after the coverage step had ended, with the baseline of every
named test taken from the test step's results. In the run before, the miters
of M04 and M37 failed their induction, because the FIFO's select tie had
moved from the FIFO into the proof wrappers; the miters now hold the tie
themselves. In version 1.4 the table took 1,139 s on two jobs beside the
coverage step. Run on its own, the baseline takes a few minutes, most of it
``swap_full_rate`` at 32 lanes. The longest faults are M48 and M39 on
``swap_full_rate``, at two to ten minutes each on one simulator thread, and
the miters of M04 and M37 at two to four minutes with their tests. M12 takes 12 seconds with its
test and proof. The other faults take under a minute each. M59 was run again
alone with its new test, and was killed in 15 seconds.
