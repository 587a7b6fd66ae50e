Mutation testing
================

The mutation run checks that the tests notice a broken design. It plants 30
one-line faults in the RTL, one at a time, each in a copy of the project, and
runs the one test that is expected to catch it. A fault that makes its test
fail is killed. A fault that lets its test pass has survived, and it either
gets a test that kills it or is shown to change nothing that you can observe.
The faults are deliberate test bugs. They are never planted in the product
RTL, only in copies under ``build/mutants/``.

The faults are listed in one table, ``dv/mutants/mutants.tsv``. Each row gives
the unit, the file and line, the class of the line (control or data), the old
and new text of the line, the test that should catch the fault, and a waiver
column. The table is committed before any run.

Running the faults
------------------

Run every fault with:

.. code-block:: shell

   make mutants

The target comes from ``dv/mutants/mutants.mk``. For each row it copies the
project without its build folder and git data into ``build/mutants/<id>/``,
checks that the old text is exactly on the recorded line, replaces that line
and runs ``make test TEST=<test> SEED=1`` in the copy. Four faults run at a
time. Before the faults, every test that the table names runs once on an
unchanged copy, so that a test that already fails cannot kill anything.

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
     - Wall-clock limit of one fault in seconds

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
control and data lines, and draws 15 of each. Candidate lines come from the
units and their helper modules, which *Ophiuroid-BDT unit interfaces* describes.

.. list-table:: Files drawn from
   :header-rows: 1

   * - Unit
     - Files
   * - ingest
     - ``oph_ingest.sv``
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
and its expression holds an operator from the list below. Comments, the
module header, declarations, ``localparam`` and ``parameter`` lines, loop
headers, generate conditions with a named block, elaboration checks and
everything between ```ifndef SYNTHESIS`` and ```endif`` are left out. Only
the right-hand side of an assignment is changed, and operators inside a bit or
part select are left alone.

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
one per unit in the first round, two in the second, and so on, until 15 are
drawn. The table's header gives the number of candidates and a digest of the
files drawn from. The first draw found 381 control and 46 data candidates.
Data lines with an operator are rarer than control lines in this design,
because most of its datapath is plain register transfers.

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

Every place on a line where an operator applies is an offer. The offers are
sorted by operator, in the order of the table, and then by position. The line
number modulo the number of offers picks the fault.

The test of a row is the unit's default test, unless a word on the line, or
in the branch that a condition line guards, points to a test aimed at that
feature. Every test is a CI test of the registered list. The default tests
are ``engine_random`` for the engine units, ``outcomes`` for ingest,
``smoke`` for merge, decide and csr, ``rec_backpressure`` for rec and
``load_good_2`` for load. Readback, parity, saturation and region lines of
the engine units go to ``engine_readback``, ``engine_parity``,
``engine_saturate`` and ``engine_regions``. Error, CRC, response, header and
alignment lines of load go to the load test of that error. In csr, parity log
lines go to ``parity``, load status lines to ``load_errors``, hold lines to
``hold``, and counter and interrupt lines to ``races``.

Keeping the table
-----------------

The drawn columns of a row never change. A row leaves the table only when its
line is gone or its fault does not build, and a comment in the table says
why. A line that moved with its text unchanged keeps its row with the new line
number. To refill a class that has lost rows, run:

.. code-block:: shell

   python3 dv/mutants/draw.py --add

It draws from the current RTL with the same random source, skips lines that
the table already holds, keeps the spread across units and appends the new
rows under a comment with the new digest. Without ``--add`` the script
compares a fresh draw with the table and leaves the table as it is. The test
and waiver columns are kept up after the draw.

The waiver column holds one of these:

* ``-`` for a row that must be killed.
* ``eqy:`` and a reason, for a fault that is equivalent. After the test
  passes, the run proves the faulty module equal to the product's with eqy
  (``NUM_LANES`` = 2 where the module has it) and counts the row as equivalent
  only if the proof passes.
* ``waived:`` and a reason, for a fault that survives without a proof. At most
  two rows are waived.

Results
-------

The first run used the 30 drawn rows on the RTL they were drawn from: 25 were
killed and 5 survived. The second run used the table as it stands now, after
the leaf accumulators were rewritten.

.. list-table:: Results of the current table, seed 1
   :header-rows: 1

   * - Verdict
     - Rows
   * - killed
     - 26: M02, M03, M05, M06, M08 to M10, M13 to M31
   * - equivalent
     - 1: M12
   * - survived (waived)
     - 2: M01, M04
   * - no baseline
     - 1: M11, whose test ``engine_random3`` is not registered yet

The survivors of the first run were resolved as follows.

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
       top-level testbench passes with the fault at seed 1.
   * - M04
     - The readback data valid of a lane resets to 1
     - Waived. The one spurious valid after reset only changes the read
       signature and the readback parity flag of the lane, and both are
       cleared when a readback starts, before the engine samples them. Every CI
       test of the engine testbench passes with the fault at seed 1.
   * - M11
     - The pad of the right lane in the first adder level uses ``<=``
     - Equivalent for an even lane count, wrong for an odd one, where lane 0
       is added twice. No registered test runs an odd lane count. A random
       engine test at 3 lanes kills it and passes without the fault.
   * - M12
     - Saturation to ``SCORE_MAX`` uses ``>=``
     - Equivalent, because a total equal to ``SCORE_MAX`` saturates to the
       same value. eqy proves ``oph_reduce`` equal to the product with the
       fault. The same setup fails on ``>`` to ``<``.
   * - M26
     - The error flag of the loader clears in every cycle outside reset
     - Killed by ``load_crc_error``. Its first test, ``load_good_2``, loads
       a good image only, so the row now names the CRC test.

Row M07 left the table after the first run, because its line (the first-slot
select of the leaf accumulator) was rewritten. M31 was added by a later draw
in its place, and M09 moved from line 244 to line 248 in the same change.

The proof for M12 takes about six minutes, which is most of the run time.
The rest of the run takes under a minute on four cores.
