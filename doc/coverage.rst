Coverage
========

Coverage of the RTL is measured by running the CI tests of ``dv/tests.list``
in Verilator, because the simulator that runs ``make test`` counts no
coverage. Three kinds are measured: the lines and branches of ``rtl/*.sv``,
and the cover points of the test plan, which are ``cover property``
statements in bind modules under ``dv/cover/``. The same testbenches,
generator inputs and plusargs are used as in ``make test``, so a test sees the
same stimulus in both. The requirement is 90% of the lines and 90% of the
branches, every exclusion with a reason, and every cover point hit at least
once. CI runs ``make coverage`` beside the other checks.

Running
-------

Run the measurement with:

.. code-block:: shell

   make coverage

The target builds one Verilator model for each bench and lane count in the
plan below (``--binary --timing --assert --coverage-line --coverage-user``,
with the bench's C files and ``-GNUM_LANES``), and every CI test of that bench
and lane count runs in the same model. Each test runs with ``+TEST``,
``+SEED`` and ``+DIR`` as in ``make test``, as soon as its model is built. The
data of all runs is merged with ``verilator_coverage``. A test passes when the
model exits with 0 and its log holds ``TEST PASSED`` and no ``TEST FAILED``.

``make coverage`` fails when any of these holds:

- a model does not build, a test fails, or a tool cannot be started
- a build or a test runs past its time-out
- the merged data or a report cannot be written
- the line or the branch total is below 90%
- a waiver no longer matches a source line and a point
- a cover point is missing from the data or was never hit

.. list-table:: Make variables
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SEED``
     - 1
     - Seed of every test, as in ``make test``
   * - ``COVERAGE_JOBS``
     - ``nproc``
     - Builds and tests run at a time
   * - ``COVERAGE_BUILD_JOBS``
     - 2
     - Compiler jobs of each model build other than the top-level model
   * - ``COVERAGE_TOP_BUILD_JOBS``
     - ``COVERAGE_JOBS``
     - Compiler jobs of the top-level model build
   * - ``COVERAGE_JOBS_FILE``
     - empty
     - A file whose number, when set, replaces ``COVERAGE_JOBS`` while the
       step runs, so that the step can take the cores of the other CI steps
       as they end
   * - ``COVERAGE_BENCH_C_FLAGS``
     - ``hist:-O1 formal:-O1 limit:-O1``
     - C++ flags of one bench's models, as ``BENCH:FLAGS``
   * - ``COVERAGE_LANES``
     - ``top:2 engine:2 load:2,6 scrub:2``
     - Lane counts of a bench's models, as ``BENCH:L1,L2``. The bench's tests
       registered at another lane count run on the first model
   * - ``COVERAGE_TIMEOUT``
     - 3600
     - Seconds for each model build and each test. A build or test that runs
       longer is stopped with every compiler job that it started

The models are compiled at ``-O0``, except those of the histogram, formal and
limiter benches, which are compiled at ``-O1`` because their runs take longer
than an optimized build. The counts do not depend on the flags. The record
buffer's bench stays at ``-O0``: at ``-O1`` its model took 874 s to build in
one CI run, against 73 s at ``-O0`` and 353 s for its longest test. The
top-level testbench becomes one very large C++ function. At ``-O0`` it compiled
in 341 s with three compilers in the run below, and an earlier version of it
had not finished after 17 minutes at ``-O1``, while most tests run in seconds. The top-level model is
started first, because it and its tests are the longest path of the run.
Verilator keeps each model's objects in ``build/coverage/model``, so a model
whose sources have not changed since the last run is rebuilt in about a
second.

Models and lane counts
~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Models of ``make coverage``
   :header-rows: 1

   * - Bench
     - Lane counts
     - Tests
   * - ``top``
     - 2
     - Every top-level CI test, those registered at 1, 5, 17 and 32 lanes
       included
   * - ``engine``
     - 2
     - Every engine CI test, those registered at 3, 5, 17 and 32 lanes
       included
   * - ``load``
     - 2 and 6
     - As registered, those at 32 lanes on the 2-lane model
   * - ``scrub``
     - 2
     - Every scrubber CI test, those registered at 32 lanes included
   * - ``formal``
     - 2
     - As registered
   * - ``ecc``
     - 2
     - As registered
   * - ``hist``
     - 2
     - As registered
   * - ``limit``
     - 2
     - As registered
   * - ``pair``
     - 2
     - As registered

Tests registered at other lane counts run on the first model of their bench,
with inputs generated for its lane count, and their runs at the registered lane
counts stay in ``make test``. For the top-level bench this choice was made for
version 1.1 from one run with a model for every registered lane count, which
reached no line or branch point that the 2-lane model missed. For the engine,
load and scrubber benches it was made for version 1.6 by comparing the merged
data of the last run with models at every registered lane count against the
same data without the models now left out: no line, branch or cover point was
lost. A generate block that starts to depend on the lane count calls for that
comparison again, because a line that exists only in a model left out is not
counted at all rather than counted as missed.

A few points are reached by one model only. Before the fan-out copies these
were the lines of ``oph_top.sv`` and one register read with an empty log
(top-level model only), two counter clear arms and the pointer wrap of the
leaf's write-back queue (formal bench only) and one arm of ``oph_load.sv``
(2-lane loader model only). That list was not measured again after the
copies.

Results
-------

.. list-table:: Results in ``build/coverage``
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - lines and branches hit per RTL file and in total, and the waived points
   * - ``missed.txt``
     - every line and branch not hit, with its source text
   * - ``covers.txt``
     - every cover point with its hits and the tests that hit it most
   * - ``annotate/``
     - the RTL annotated with counts (``verilator_coverage --annotate``)
   * - ``coverage.dat``, ``coverage.info``
     - the merged data, also as an LCOV trace
   * - ``times.txt``
     - build and run time of each model and test, used to start the longest
       tests first in the next run
   * - ``model/BENCH_LANES/``
     - the models and their build logs
   * - ``run/BENCH/TEST_SEED/``
     - the inputs, log and data of each test

What is counted
~~~~~~~~~~~~~~~

Only ``rtl/*.sv`` is counted for lines and branches. The testbenches and the
bind modules are compiled with line coverage off, and the macro simulation
models of ``rtl/macros`` are not reported. A line is a statement line of a
procedural block or function, and it is hit when any point that spans it was
counted. A branch is one arm of an ``if`` or of a conditional operator. Case
items are counted as lines. Points of one source line are added up over every
instance and every model. Continuous assignments carry no points, and
Verilator places none in the functions of a package, so ``oph_pkg.sv`` does not
appear in the table. The decoder bench (``dv/ecc``) holds only the package, so
its run adds no line, branch or cover point. It runs because it is a CI test,
and its failure would fail ``make coverage``. The points of ``oph_top.sv`` lie
in the registers that its assertions use to follow a load's readback.

Figures
~~~~~~~

These figures were measured by ``make coverage`` with seed 1 over every CI
test of version 1.6, in ``.ci/run`` on a fresh clone with an empty ``HOME``,
with four coverage jobs and all eight once the other steps had ended, in
1,372 s. No test is left out (``dv/coverage_skips.txt`` is empty), and every
cover point was hit. The tests that the registry marks ``random`` start the
design from random register values in the models too.

.. list-table:: Coverage per unit
   :header-rows: 1

   * - File
     - Lines
     - Line %
     - Branches
     - Branch %
   * - ``oph_any.sv``
     - 23 / 23
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_collect.sv``
     - 29 / 29
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_crc32.sv``
     - 20 / 20
     - 100.0
     - 6 / 6
     - 100.0
   * - ``oph_csr.sv``
     - 25 / 25
     - 100.0
     - 2 / 2
     - 100.0
   * - ``oph_csr_bus.sv``
     - 81 / 81
     - 100.0
     - 30 / 30
     - 100.0
   * - ``oph_csr_ch2.sv``
     - 35 / 35
     - 100.0
     - 16 / 16
     - 100.0
   * - ``oph_csr_control.sv``
     - 140 / 140
     - 100.0
     - 28 / 28
     - 100.0
   * - ``oph_csr_counter.sv``
     - 11 / 11
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_csr_counters.sv``
     - 11 / 11
     - 100.0
     - 2 / 2
     - 100.0
   * - ``oph_csr_decision.sv``
     - 46 / 46
     - 100.0
     - 12 / 12
     - 100.0
   * - ``oph_csr_limit.sv``
     - 34 / 34
     - 100.0
     - 16 / 16
     - 100.0
   * - ``oph_csr_log.sv``
     - 15 / 15
     - 100.0
     - 6 / 6
     - 100.0
   * - ``oph_csr_logs.sv``
     - 88 / 88
     - 100.0
     - 20 / 20
     - 100.0
   * - ``oph_csr_scrub.sv``
     - 93 / 93
     - 100.0
     - 28 / 28
     - 100.0
   * - ``oph_decide.sv``
     - 116 / 116
     - 100.0
     - 12 / 12
     - 100.0
   * - ``oph_distribute.sv``
     - 17 / 17
     - 100.0
     - 2 / 2
     - 100.0
   * - ``oph_engine.sv``
     - 86 / 86
     - 100.0
     - 20 / 20
     - 100.0
   * - ``oph_fbuf.sv``
     - 57 / 57
     - 100.0
     - 10 / 10
     - 100.0
   * - ``oph_fifo.sv``
     - 16 / 16
     - 100.0
     - 14 / 14
     - 100.0
   * - ``oph_hist.sv``
     - 225 / 225
     - 100.0
     - 78 / 78
     - 100.0
   * - ``oph_hist_bin.sv``
     - 15 / 15
     - 100.0
     - 0 / 0
     - 100.0
   * - ``oph_inflight.sv``
     - 27 / 27
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_ingest.sv``
     - 228 / 228
     - 100.0
     - 74 / 74
     - 100.0
   * - ``oph_lane.sv``
     - 158 / 158
     - 100.0
     - 32 / 32
     - 100.0
   * - ``oph_leaf.sv``
     - 176 / 176
     - 100.0
     - 44 / 44
     - 100.0
   * - ``oph_limit.sv``
     - 99 / 99
     - 100.0
     - 14 / 14
     - 100.0
   * - ``oph_load.sv``
     - 168 / 168
     - 100.0
     - 66 / 66
     - 100.0
   * - ``oph_load_image.sv``
     - 139 / 139
     - 100.0
     - 40 / 40
     - 100.0
   * - ``oph_lowest.sv``
     - 40 / 40
     - 100.0
     - 8 / 8
     - 100.0
   * - ``oph_merge.sv``
     - 8 / 8
     - 100.0
     - 2 / 2
     - 100.0
   * - ``oph_pair.sv``
     - 208 / 208
     - 100.0
     - 69 / 70
     - 98.6
   * - ``oph_ram_1r1w.sv``
     - 0 / 33
     - 0.0
     - 0 / 3
     - 0.0
   * - ``oph_ram_flops.sv``
     - 6 / 6
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_ram_sp.sv``
     - 25 / 33
     - 75.8
     - 2 / 3
     - 66.7
   * - ``oph_readback.sv``
     - 63 / 63
     - 100.0
     - 22 / 22
     - 100.0
   * - ``oph_rec.sv``
     - 93 / 93
     - 100.0
     - 34 / 34
     - 100.0
   * - ``oph_reduce.sv``
     - 69 / 69
     - 100.0
     - 16 / 16
     - 100.0
   * - ``oph_scrub.sv``
     - 177 / 177
     - 100.0
     - 30 / 30
     - 100.0
   * - ``oph_signature.sv``
     - 9 / 9
     - 100.0
     - 2 / 2
     - 100.0
   * - ``oph_slice_mux.sv``
     - 9 / 9
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_slice_reg.sv``
     - 8 / 8
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_top.sv``
     - 14 / 14
     - 100.0
     - 4 / 4
     - 100.0
   * - Total
     - 2,907 / 2,948
     - 98.6
     - 789 / 794
     - 99.4


Every missed point of the RAM wrappers lies in their simulation-only backdoor,
which the testbenches use to read, write and flip words of the memories. No
CI test calls the backdoor of ``oph_ram_1r1w`` (the record FIFO and the ch2
record buffer) or ``backdoor_write`` of ``oph_ram_sp``. A test that flips or
reads a record word through the backdoor would reach the first, and a test
that preloads a model memory through the backdoor would reach the second.

Verilator 5.052 places no counter in an ``if`` arm or a case item that ends
in ``return``, so such an arm reads as missed even when it runs. This is the
case for the case items at lines 150 to 153 of ``oph_ram_sp.sv`` (the backdoor
read, which the engine and top-level tests run through ``backdoor_read`` and
``backdoor_flip``). These points are left in the figures as missed and are not
waived.

The ``default`` arm of the read select at line 118 of ``oph_csr_limit.sv`` is
dead code. The array field of an address in the limit block has two bits, and
the four arrays (``LIMIT_CTRL``, ``LIMIT_PERIOD``, ``LIMIT_BURST`` and
``LIMIT_LEVEL``) name all four values, so ``dv/coverage_waivers.txt`` waives
it.

The ``else`` branch at line 352 of ``oph_pair.sv`` holds a record's age at its
largest value, 65,535. It is taken only by a record that is still held 65,535
cycles after its last beat: one that is not selected while ``CH2_AGE`` is
65,535 (its reset value), or one selected by an event whose deciding beat
comes that late. No CI test keeps a record that long. A record buffer unit
test that leaves one record for 65,536 cycles with ``CH2_AGE`` at its reset
value would reach it.

Every line and branch of the scrubber, the injection, the lanes' scrub reads
and write-back queues, the register block's scrub and injection registers and
logs, and the distribution and reduction trees is hit.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage_waivers.txt`` that names the file,
the text of the lines, the kinds of point and the reason. A waiver that no
longer matches a line and a point makes ``make coverage`` fail, so that a
changed line is looked at again.

.. list-table:: Waived points
   :header-rows: 1

   * - Place
     - Points
     - Reason
   * - ``oph_crc32.sv``, functions ``crc_beat``, ``data_masks`` and
       ``state_masks``
     - all (8)
     - Constant functions of the ``DATA_MASKS`` and ``STATE_MASKS``
       localparams, evaluated at elaboration and never at run time
   * - ``oph_distribute.sv``, ``oph_any.sv`` and ``oph_lowest.sv``,
       functions ``span`` and ``nodes``
     - all (15)
     - Constant functions of the tree geometry. They size the stages and
       pick constant register indices, and no value of theirs depends on a
       signal. Verilator evaluates some of the indices once at start-up,
       which is why a few of these lines show counts
   * - ``oph_load.sv``, ``default`` of the state case
     - all (1)
     - The state register is reset to ``STATE_IDLE`` and only loaded with one of
       the five states, so the unused encodings never occur
   * - ``oph_scrub.sv``, ``default`` of the injection state case
     - all (1)
     - The injection state is reset to ``INJECT_IDLE`` and only loaded with one
       of the three states, so encoding 3 never occurs
   * - ``oph_ram_sp.sv``, ``default`` arms of the backdoor row select
     - all (2)
     - The address is range-checked first, and a wrapper has at most four rows
   * - ``oph_ram_1r1w.sv``, ``default`` arms of the backdoor column select
     - all (2)
     - The backdoor indexes bits of the built columns only, and a wrapper has at
       most four columns
   * - ``oph_ram_sp.sv`` and ``oph_ram_1r1w.sv``, ``if (backdoor_in_range(...))``
     - else (6)
     - Taken only after the backdoor has reported an address outside the array,
       which is a testbench fault

Concurrent assertions and elaboration ``$error`` blocks carry no line or
branch points, so they need no waiver.

Assertions under Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 evaluates ``$past`` of a signal declared inside a generate
loop, and the antecedent of ``|=>`` on such a signal, with the value of the
loop's first pass. The other passes of the loop then check the wrong bank. A
check with a small module showed it for both forms, and showed ``$past`` of a
module-level array indexed by the loop variable, or of a hierarchical name
into the loop, to be right. A coverage build of the engine bench stopped
``engine_scrub`` on ``writeback_write_a`` of bank 1 in ``oph_leaf``, which the
simulator of ``make test`` passes.

The assertions that use such a signal now keep its history in registers of
their own inside the ``ifndef SYNTHESIS`` block, and read those registers with
``|->``. The grant and flush registers are reset with the unit, so each
assertion checks exactly the cycles it checked before, and none of them changed
its meaning.

.. list-table:: Assertions with their history in registers
   :header-rows: 1

   * - Unit
     - Assertions
     - Registers
   * - ``oph_leaf``, per bank
     - ``writeback_write_a``, ``writeback_address_a``, ``writeback_word_a``,
       ``flush_empties_a``
     - ``grant_r``, ``flush_r``, ``head_r``
   * - ``oph_lane``, per bank
     - ``flush_empties_a``
     - ``flush_r``

Cover points
------------

Each cover point of the test plan is a labelled ``cover property`` in a bind
module under ``dv/cover/``. A bind module watches the ports of one unit and a
few of its named registers, and it is bound to every instance of that unit.
The benches list the bind modules in their file lists (``dv/cover/top.f``,
``engine.f`` and ``load.f``, and ``oph_cover_pair.sv`` in the record buffer's
bench), so the simulator of ``make test`` compiles and runs them too, and
Verilator counts them with ``--coverage-user``. A bench whose file list does
not name ``dv/cover/BENCH.f`` gets that list added to its coverage model. This
brings ``oph_cover_scrub`` into the scrubber's own testbench (``scrub.f``),
``oph_cover_limit`` into the limiter's (``limit.f``), and the lane and leaf
bind modules into the formal bench (``formal.f``), which holds a lane and its
leaf in ``formal_writeback``. The two saturation covers of ``oph_reduce``
itself are counted the same way.

The swap points of the model banks are in ``oph_cover_bank``, which is bound
to ``oph_ingest`` beside ``oph_cover_ingest``, because the ingest checks the
swap requests and picks each event's bank. The scrub points are in
``oph_cover_scrub`` (bound to ``oph_scrub``) for the sweep reads, the
hand-over to a load and the injections, and in ``oph_cover_lane`` and
``oph_cover_leaf`` for what the lanes find and write back. The walk's errors are
covered twice: per memory where the walk's decoder of a level or of the leaf
classifies a word that the walk read, three cycles after the read, and as
node or leaf reports where they leave the engine for the logs.

The trigger limit points are in ``oph_cover_limit``, bound to ``oph_limit``. It
reads the decision, the settings from the register block, and the settings in
effect, the level, the period counter's flags and the add and take of each
bucket. A ``LIMIT_BURST`` or ``LIMIT_PERIOD`` write is seen in the cycle in
which the new value reaches the limiter and differs from the value in effect,
or with the period write pulse. A limit across a swap is found by
``oph_cover_limit_swap``, which keeps the bank of the decision that took each
bucket's last token. Only a swap puts decisions of both banks in the decided
stream, so a decision limited by an empty bucket whose last token the other
bank took is such a limit. The module is bound to ``oph_limit`` but listed in
the top-level bench only, because the limiter's own bench sends decisions of
random banks and would hit it without a swap. The ``LIMIT_MAP`` write held for the inactive bank is seen in
the register block, by ``oph_cover_csr_decision`` bound to
``oph_csr_decision``. The second channel's points are in ``oph_cover_pair``,
bound to ``oph_pair``, which reads the record framing, the entry masks of the
expiry and the stages of the match.

A cover property counts every clock cycle in which it matches, outside reset
unless it watches the reset. Verilator adds up the counts of one label over
every instance and every run: a label in a generate loop or in an arrayed
instance gets one count. ``make coverage`` therefore reports each label once,
with the sum. A case that must be hit once per instance, such as a limited
decision of each of the eight buckets, has one label per instance
(``c_limited_bucket_0`` to ``c_limited_bucket_7``), as the bank 1 points have
one per engine.

The properties use plain expressions, ``##1`` and consecutive repetition
(``[*N]``). With Verilator 5.052 on this machine, a small check counted such
properties exactly, while a cover of an implication (``a |-> ##1 b``) counted
nothing, so no cover point is written as an implication. The sequence
operators ``or``, ``within`` and ``[->N]`` are not used, because Verilator does
not check them.

The hit counts below are from the run of version 1.6 (Figures), in which
every one of the 216 cover points was hit. ``make coverage`` writes them to
``build/coverage/covers.txt``, with the three tests that hit each point most.
The window points count the waiting records in the cycle of a compare.

.. list-table:: Cover points and their hits, seed 1
   :header-rows: 1

   * - Cover point
     - Meaning
     - Hits
     - Tests with most hits
   * - ``oph_cover_bank.c_swap_done``
     - A swap to the other bank at the event with ``SWAP_SEQ``
     - 50
     - ``swap_races``, ``fence_random``, ``swap_write_hold``
   * - ``oph_cover_bank.c_arm_refused``
     - An arm is refused when it is checked
     - 21
     - ``swap_load_errors``, ``swap_races``, ``swap_registers``
   * - ``oph_cover_bank.c_arm_bank_ue``
     - An arm to a valid bank with ``BANK_UE`` set
     - 4
     - ``ecc_ue_bookkeeping``, ``scrub_ue_bookkeeping``, ``fence_limits``
   * - ``oph_cover_bank.c_arm_fenced_ue``
     - An arm taken although the fenced engine has ``BANK_UE`` set for the bank
     - 1
     - ``fence_limits``
   * - ``oph_cover_bank.c_swap_half_rate``
     - A swap taken with one engine fenced
     - 7
     - ``fence_random``, ``fence_limits``, ``fence_load``
   * - ``oph_cover_bank.c_seq_write_refused``
     - A ``SWAP_SEQ`` write is refused because a swap is armed
     - 4
     - ``swap_races``, ``swap_registers``
   * - ``oph_cover_bank.c_background_traffic``
     - An event is accepted while a background load runs
     - 11,834
     - ``swap_load_errors``, ``swap_bg_load``, ``swap_write_hold``
   * - ``oph_cover_bank.c_bank1_engine0``
     - An event of bank 1 starts in engine 0
     - 2,802
     - ``swap_write_hold``, ``fence_random``, ``scrub_full_rate``
   * - ``oph_cover_bank.c_bank1_engine1``
     - An event of bank 1 starts in engine 1
     - 3,017
     - ``fence_random``, ``swap_write_hold``, ``scrub_full_rate``
   * - ``oph_cover_counter.c_counter_saturate``
     - A saturating counter at its limit increments
     - 185,485
     - ``formal_csr``, ``limit_counters``, ``counter_limits``
   * - ``oph_cover_counter.c_counter_wrap``
     - A wrapping counter at its limit increments
     - 202
     - ``formal_csr``, ``counter_limits``, ``csr_map``
   * - ``oph_cover_csr.c_accepted``
     - Event accepted
     - 93,465
     - ``formal_csr``, ``swap_load_errors``, ``fence_offsets``
   * - ``oph_cover_csr.c_overrun``
     - Event overrun
     - 33,193
     - ``formal_csr``, ``fence_random``, ``stress``
   * - ``oph_cover_csr.c_rejected``
     - Event rejected
     - 39,225
     - ``formal_csr``, ``stress``, ``reload_5``
   * - ``oph_cover_csr.c_framing``
     - Event with a framing error
     - 30,997
     - ``formal_csr``, ``stress``, ``fence_random``
   * - ``oph_cover_csr.c_accepted_clear``
     - Accepted in the cycle of its counter clear
     - 6
     - ``formal_csr``, ``races``, ``counter_limits``
   * - ``oph_cover_csr.c_overrun_clear``
     - Overrun in the cycle of its counter clear
     - 7
     - ``formal_csr``, ``counter_limits``
   * - ``oph_cover_csr.c_rejected_clear``
     - Rejected in the cycle of its counter clear
     - 2
     - ``formal_csr``, ``counter_limits``
   * - ``oph_cover_csr.c_framing_clear``
     - Framing error in the cycle of its counter clear
     - 4
     - ``formal_csr``, ``counter_limits``
   * - ``oph_cover_csr.c_rec_dropped_clear``
     - Record dropped in the cycle of its counter clear
     - 3
     - ``formal_csr``, ``counter_limits``
   * - ``oph_cover_csr.c_irq_set_clear``
     - An interrupt cause set in the cycle of its clear
     - 15
     - ``formal_csr``, ``races``, ``ecc_log_races``
   * - ``oph_cover_csr.c_ue_both``
     - UE reports from both engines in one cycle
     - 770
     - ``formal_csr``, ``perr_both_5``, ``perr_both``
   * - ``oph_cover_csr.c_ue_clear``
     - A UE report in the cycle of a clear of the uncorrectable log
     - 1
     - ``perr_clear_race``
   * - ``oph_cover_csr.c_ce_report``
     - A walk CE report reaches the corrected log
     - 9,614
     - ``scrub_walk_meet``, ``formal_csr``, ``fence_offsets``
   * - ``oph_cover_csr.c_scrub_report``
     - A scrub finding is captured by the scrub log
     - 1,568
     - ``formal_csr``, ``scrub_walk_meet``, ``scrub_load_race``
   * - ``oph_cover_csr.c_scrub_ue_repeat``
     - A scrub UE of a bank with ``BANK_UE`` set is counted only
     - 1,160
     - ``formal_csr``, ``fence_limits``, ``scrub_ue_bookkeeping``
   * - ``oph_cover_csr.c_bank_ue_claim``
     - A load claims a bank with ``BANK_UE`` set
     - 251
     - ``formal_csr``, ``fence_limits``, ``reg_strobes``
   * - ``oph_cover_csr.c_inject_refused``
     - ``ECC_INJECT_CTRL.GO`` refused by the registers
     - 51
     - ``formal_csr``, ``ecc_inject_limits``
   * - ``oph_cover_csr.c_inject_go_pending``
     - ``GO`` while an injection is pending, ignored
     - 1
     - ``ecc_inject_limits``
   * - ``oph_cover_csr.c_inject_done``
     - An engine reports an injection done
     - 275
     - ``ecc_walk_5``, ``ecc_walk``, ``ecc_ue_bookkeeping``
   * - ``oph_cover_csr.c_inject_aborted``
     - An engine reports an injection aborted
     - 14
     - ``formal_csr``, ``scrub_load_race``, ``ecc_inject_limits``
   * - ``oph_cover_csr.c_write_held``
     - A decision register write is ready to commit and held because events of its bank are in flight
     - 8,078
     - ``formal_csr``, ``swap_write_hold``, ``limit_writes``
   * - ``oph_cover_csr.c_write_held_swap``
     - The same for a write to the active bank, held because a swap with ``SWAP_SEQ`` equal to ``NEXT_SEQ`` can come
     - 1,720
     - ``formal_csr``, ``swap_write_hold``
   * - ``oph_cover_csr.c_fence_request``
     - A ``FENCE_CTRL`` write with byte 0 enabled, which makes a request
     - 731
     - ``fence_offsets``, ``formal_csr``, ``fence_random``
   * - ``oph_cover_csr.c_fence_auto_only``
     - A ``FENCE_CTRL`` write without byte 0, which makes no request
     - 69
     - ``formal_csr``, ``reg_strobes``
   * - ``oph_cover_csr.c_fence_refused_clear``
     - A refused fence in the cycle its ``REFUSED`` flag is cleared
     - 20
     - ``formal_csr``
   * - ``oph_cover_csr.c_hist_write_held``
     - A histogram control write held by the histogram unit
     - 101
     - ``hist_control``, ``formal_csr``, ``fence_random``
   * - ``oph_cover_csr.c_hist_read_waiting``
     - A read of the histogram window waits for the unit's answer
     - 109,933
     - ``hist_control``, ``fence_random``, ``hist_swap``
   * - ``oph_cover_csr.c_limit_period_rewrite``
     - A ``LIMIT_PERIOD`` write of the value it holds, which is still reported to the limiter
     - 71
     - ``limit_writes``, ``csr_map``, ``formal_csr``
   * - ``oph_cover_csr.c_ch2_beat_clamped``
     - A ``CH2_CTRL`` write of ``BEAT`` 7, stored as 6
     - 3
     - ``csr_map``, ``ch2_ctrl``
   * - ``oph_cover_csr.c_ch2_expired_several``
     - Several ch2 records expire in one cycle, counted at once
     - 18
     - ``ch2_ctrl``, ``csr_map``, ``ch2_outcomes``
   * - ``oph_cover_csr_decision.c_limit_map_held_inactive``
     - A ``LIMIT_MAP`` write to the inactive bank held while events of that bank are in flight
     - 64
     - ``limit_writes``
   * - ``oph_cover_decide.c_trigger_pass``
     - A decision that passes its threshold
     - 42,633
     - ``swap_load_errors``, ``fence_offsets``, ``limit_full_rate``
   * - ``oph_cover_decide.c_trigger_fail``
     - A decision that fails its threshold
     - 20,845
     - ``swap_load_errors``, ``hist_full_rate``, ``fence_offsets``
   * - ``oph_cover_decide.c_uncorrectable_flagged``
     - A decision carrying the uncorrectable flag
     - 232
     - ``ecc_ue_bookkeeping``, ``hist_control``, ``fence_random``
   * - ``oph_cover_decide.c_corrected_flagged``
     - A decision carrying the corrected flag
     - 4,979
     - ``fence_offsets``, ``fence_random``, ``load_bank_hold``
   * - ``oph_cover_decide.c_both_flagged``
     - A decision carrying both flags
     - 106
     - ``ecc_ue_bookkeeping``, ``fence_random``, ``ecc_log_races``
   * - ``oph_cover_engine.c_all_invalid``
     - An event starts with all 64 features invalid
     - 888
     - ``engine_all_invalid``, ``stress``, ``swap_load_errors``
   * - ``oph_cover_engine.c_ue_node``
     - A walk UE report of a node level leaves the engine
     - 228
     - ``ecc_ue_bookkeeping``, ``hist_control``, ``fence_random``
   * - ``oph_cover_engine.c_ue_leaf``
     - A walk UE report of the leaf leaves the engine
     - 31
     - ``perr_clear_race``, ``reg_strobes``, ``engine_ecc5``
   * - ``oph_cover_engine.c_ce_node``
     - A walk CE report of a node level leaves the engine
     - 9,965
     - ``scrub_walk_meet``, ``fence_offsets``, ``fence_random``
   * - ``oph_cover_engine.c_ce_leaf``
     - A walk CE report of the leaf leaves the engine
     - 38
     - ``ecc_log_races``, ``ecc_walk_5``, ``ecc_walk``
   * - ``oph_cover_engine.c_ue_and_ce``
     - A UE report and a CE report in one cycle
     - 66
     - ``ecc_ue_bookkeeping``, ``fence_limits``, ``reg_strobes``
   * - ``oph_cover_engine.c_ue_bank1``
     - A walk UE report in a walk of bank 1
     - 32
     - ``fence_random``, ``engine_ecc5``, ``engine_ecc32``
   * - ``oph_cover_engine.c_ce_bank1``
     - A walk CE report in a walk of bank 1
     - 798
     - ``fence_random``, ``fence_load``, ``ecc_walk_5``
   * - ``oph_cover_engine.c_result_both_flags``
     - An engine result with both flags
     - 109
     - ``ecc_ue_bookkeeping``, ``fence_random``, ``ecc_log_races``
   * - ``oph_cover_engine.c_scrub_ce``
     - A scrub CE report leaves the engine
     - 119
     - ``scrub_walk_meet``, ``scrub_load_race``, ``engine_scrub32``
   * - ``oph_cover_engine.c_scrub_ue``
     - A scrub UE report leaves the engine
     - 43
     - ``fence_limits``, ``ecc_ue_bookkeeping``, ``scrub_ue_bookkeeping``
   * - ``oph_cover_engine.c_scrub_leaf``
     - A scrub report of a leaf word leaves the engine
     - 15
     - ``scrub_ue_bookkeeping``, ``scrub_sweep_rate``, ``scrub_repair``
   * - ``oph_cover_hist.c_winner``
     - An event binned in ``WINNER`` mode
     - 2,765
     - ``hist_full_rate``, ``formal_hist``, ``fence_random``
   * - ``oph_cover_hist.c_all_classes``
     - An event binned in ``ALL`` mode with every class enabled
     - 1,077
     - ``hist_full_rate``, ``hist_swap``, ``fence_random``
   * - ``oph_cover_hist.c_all_some``
     - An event binned in ``ALL`` mode with several but not all classes enabled
     - 1,498
     - ``hist_full_rate``, ``fence_random``, ``formal_hist``
   * - ``oph_cover_hist.c_bank_masked``
     - An event left out by the bank mask
     - 3,381
     - ``formal_hist``, ``hist_swap``, ``fence_random``
   * - ``oph_cover_hist.c_uncorrectable``
     - An event with an uncorrectable error left out
     - 210
     - ``formal_hist``, ``hist_control``, ``fence_random``
   * - ``oph_cover_hist.c_no_class``
     - An event with no enabled class left out
     - 1,153
     - ``hist_class_en_race``, ``formal_hist``, ``fence_random``
   * - ``oph_cover_hist.c_during_clear``
     - An event left out during the clear sweep
     - 1,213
     - ``formal_hist``, ``fence_random``, ``hist_control``
   * - ``oph_cover_hist.c_saturated_events``
     - An event refused with ``HIST_EVENTS`` at its limit
     - 35
     - ``formal_hist``
   * - ``oph_cover_hist.c_clear``
     - A clear sweep starts
     - 136
     - ``formal_hist``, ``hist_control``, ``fence_random``
   * - ``oph_cover_hist.c_clear_again``
     - A clear committed while a sweep runs
     - 38
     - ``formal_hist``, ``fence_random``
   * - ``oph_cover_hist.c_disable``
     - A ``HIST_CTRL`` write clears ``ENABLE``
     - 184
     - ``formal_hist``, ``hist_control``, ``fence_random``
   * - ``oph_cover_hist.c_shift_clamped``
     - A ``HIST_SHIFT`` write above 24, stored as 24
     - 97
     - ``formal_hist``, ``csr_map``, ``hist_control``
   * - ``oph_cover_hist.c_held``
     - A disable or clear held while earlier updates are pending
     - 267
     - ``formal_hist``, ``hist_control``, ``fence_random``
   * - ``oph_cover_hist.c_held_commit``
     - A held disable or clear commits
     - 48
     - ``formal_hist``, ``hist_control``, ``fence_random``
   * - ``oph_cover_hist.c_read_waits``
     - A bin read waits for a free memory cycle
     - 38
     - ``formal_hist``, ``hist_control``
   * - ``oph_cover_hist.c_read_same_bin``
     - A bin read meets an update of the same bin still to be written
     - 9
     - ``hist_control``
   * - ``oph_cover_hist.c_read_clearing``
     - A bin read during the clear sweep
     - 2,012
     - ``formal_hist``, ``hist_control``, ``hist_swap``
   * - ``oph_cover_ingest.c_reset_full_rate``
     - Reset after 16 beats back to back (two events at full rate)
     - 8
     - ``swap_reset``, ``reset_traffic``, ``limit_reset``
   * - ``oph_cover_ingest.c_load_request_traffic``
     - Beats arrive in the cycle in which a load asks the ingest to close
     - 19
     - ``ch2_outcomes``, ``stress``, ``swap_direct_load``
   * - ``oph_cover_ingest.c_software_fence``
     - A software fence granted
     - 265
     - ``fence_offsets``, ``reg_strobes``, ``fence_random``
   * - ``oph_cover_ingest.c_software_unfence``
     - A software unfence granted
     - 281
     - ``fence_offsets``, ``fence_limits``, ``reg_strobes``
   * - ``oph_cover_ingest.c_auto_fence_engine0``
     - An automatic fence of engine 0 granted
     - 13
     - ``fence_limits``, ``fence_same_cycle``, ``fence_random``
   * - ``oph_cover_ingest.c_auto_fence_engine1``
     - An automatic fence of engine 1 granted
     - 6
     - ``reg_strobes``, ``fence_random``, ``fence_limits``
   * - ``oph_cover_ingest.c_refused_both_engines``
     - A software request to fence both engines refused
     - 18
     - ``fence_random``, ``reg_strobes``, ``fence_limits``
   * - ``oph_cover_ingest.c_refused_both_bits``
     - A software request that changes both bits refused
     - 15
     - ``fence_random``, ``fence_limits``, ``reg_strobes``
   * - ``oph_cover_ingest.c_refused_unfence_copy``
     - An unfence refused because a copy of a valid bank is not valid
     - 8
     - ``fence_random``, ``fence_load``, ``fence_limits``
   * - ``oph_cover_ingest.c_refused_unfence_bank_ue``
     - An unfence refused because the engine has ``BANK_UE`` set
     - 10
     - ``fence_limits``, ``fence_random``, ``fence_scrub_copy``
   * - ``oph_cover_ingest.c_refused_auto_partner``
     - An automatic request refused because the other engine is fenced
     - 8
     - ``fence_limits``, ``fence_random``
   * - ``oph_cover_ingest.c_refused_auto_both``
     - Both engines request an automatic fence in one cycle with both in service
     - 1
     - ``fence_limits``
   * - ``oph_cover_ingest.c_half_rate_overrun``
     - An overrun by the half-rate rule alone
     - 2,094
     - ``fence_random``, ``fence_offsets``, ``fence_limits``
   * - ``oph_cover_ingest.c_rejected_copy``
     - An event rejected because its engine's copy of its bank is not valid
     - 1
     - ``fence_load``
   * - ``oph_cover_lane.c_feature_equal``
     - A valid feature equal to the node threshold at a compare, counted once per lane and cycle
     - 264,570
     - ``engine_random32``, ``engine_random3``, ``engine_random``
   * - ``oph_cover_lane.c_walk_ue_level0``
     - A walk read of a level 0 word with a UE
     - 814
     - ``formal_writeback``, ``hist_control``, ``ecc_ue_bookkeeping``
   * - ``oph_cover_lane.c_walk_ue_level1``
     - A walk read of a level 1 word with a UE
     - 811
     - ``formal_writeback``
   * - ``oph_cover_lane.c_walk_ue_level2``
     - A walk read of a level 2 word with a UE
     - 819
     - ``formal_writeback``
   * - ``oph_cover_lane.c_walk_ue_level3``
     - A walk read of a level 3 word with a UE
     - 392
     - ``formal_writeback``, ``ecc_walk_5``, ``ecc_walk``
   * - ``oph_cover_lane.c_walk_ue_level4``
     - A walk read of a level 4 word with a UE
     - 325
     - ``formal_writeback``, ``fence_random``, ``ecc_ue_bookkeeping``
   * - ``oph_cover_lane.c_walk_ue_level5``
     - A walk read of a level 5 word with a UE
     - 174
     - ``formal_writeback``, ``fence_random``, ``ecc_ue_bookkeeping``
   * - ``oph_cover_lane.c_walk_ue_level6``
     - A walk read of a level 6 word with a UE
     - 136
     - ``formal_writeback``, ``fence_limits``, ``perr_clear_race``
   * - ``oph_cover_lane.c_walk_ce_level0``
     - A walk read of a level 0 word with a CE
     - 9,871
     - ``scrub_walk_meet``, ``fence_offsets``, ``fence_random``
   * - ``oph_cover_lane.c_walk_ce_level1``
     - A walk read of a level 1 word with a CE
     - 46
     - ``formal_writeback``, ``ecc_walk_5``, ``ecc_walk``
   * - ``oph_cover_lane.c_walk_ce_level2``
     - A walk read of a level 2 word with a CE
     - 27
     - ``formal_writeback``, ``ecc_walk_5``, ``ecc_walk``
   * - ``oph_cover_lane.c_walk_ce_level3``
     - A walk read of a level 3 word with a CE
     - 19
     - ``ecc_walk_5``, ``ecc_walk``, ``formal_writeback``
   * - ``oph_cover_lane.c_walk_ce_level4``
     - A walk read of a level 4 word with a CE
     - 20
     - ``ecc_walk_5``, ``ecc_walk``, ``formal_writeback``
   * - ``oph_cover_lane.c_walk_ce_level5``
     - A walk read of a level 5 word with a CE
     - 17
     - ``ecc_walk_5``, ``ecc_walk``, ``engine_ecc5``
   * - ``oph_cover_lane.c_walk_ce_level6``
     - A walk read of a level 6 word with a CE
     - 45
     - ``ecc_log_races``, ``ecc_walk_5``, ``ecc_walk``
   * - ``oph_cover_lane.c_node_ce_queued``
     - A sweep read finds a node word with a CE and queues it
     - 1,308
     - ``formal_writeback``, ``scrub_walk_meet``, ``scrub_load_race``
   * - ``oph_cover_lane.c_node_ce_full``
     - A sweep read finds a node word with a CE and its queue full
     - 31
     - ``scrub_walk_meet``, ``formal_writeback``
   * - ``oph_cover_lane.c_node_writeback``
     - A node write-back is granted
     - 1,289
     - ``formal_writeback``, ``scrub_walk_meet``, ``scrub_load_race``
   * - ``oph_cover_lane.c_node_writeback_held``
     - A queued node write-back waits because a command takes its RAM
     - 1,028
     - ``formal_writeback``, ``scrub_load_race``, ``scrub_walk_meet``
   * - ``oph_cover_lane.c_node_flush_drop``
     - A flush drops queued node write-backs
     - 13
     - ``formal_writeback``
   * - ``oph_cover_leaf.c_walk_ue_leaf``
     - A walk read of a leaf word with a UE
     - 144
     - ``formal_writeback``, ``perr_clear_race``, ``reg_strobes``
   * - ``oph_cover_leaf.c_walk_ce_leaf``
     - A walk read of a leaf word with a CE
     - 38
     - ``ecc_log_races``, ``ecc_walk_5``, ``ecc_walk``
   * - ``oph_cover_leaf.c_leaf_ce_queued``
     - A sweep read finds a leaf word with a CE and queues it
     - 818
     - ``formal_writeback``, ``scrub_sweep_rate``, ``scrub_repair``
   * - ``oph_cover_leaf.c_leaf_ce_full``
     - A sweep read finds a leaf word with a CE and its queue full
     - 29
     - ``formal_writeback``
   * - ``oph_cover_leaf.c_leaf_writeback``
     - A leaf write-back is granted
     - 797
     - ``formal_writeback``, ``scrub_sweep_rate``, ``scrub_repair``
   * - ``oph_cover_leaf.c_leaf_writeback_walk``
     - A walk read of a bank with a queued leaf write-back
     - 315
     - ``formal_writeback``
   * - ``oph_cover_leaf.c_leaf_flush_drop``
     - A flush drops queued leaf write-backs
     - 13
     - ``formal_writeback``
   * - ``oph_cover_limit.c_limited_bucket_0``
     - A decision limited by bucket 0
     - 3,075
     - ``limit_unit_random``, ``formal_limit``, ``limit_reset``
   * - ``oph_cover_limit.c_limited_bucket_1``
     - A decision limited by bucket 1
     - 2,800
     - ``limit_unit_random``, ``formal_limit``, ``limit_writes``
   * - ``oph_cover_limit.c_limited_bucket_2``
     - A decision limited by bucket 2
     - 2,665
     - ``limit_unit_random``, ``formal_limit``, ``limit_writes``
   * - ``oph_cover_limit.c_limited_bucket_3``
     - A decision limited by bucket 3
     - 3,357
     - ``limit_unit_random``, ``formal_limit``, ``limit_full_rate``
   * - ``oph_cover_limit.c_limited_bucket_4``
     - A decision limited by bucket 4
     - 2,445
     - ``limit_unit_random``, ``formal_limit``, ``limit_full_rate``
   * - ``oph_cover_limit.c_limited_bucket_5``
     - A decision limited by bucket 5
     - 2,858
     - ``limit_unit_random``, ``formal_limit``, ``limit_full_rate``
   * - ``oph_cover_limit.c_limited_bucket_6``
     - A decision limited by bucket 6
     - 2,394
     - ``limit_unit_random``, ``formal_limit``, ``limit_unit_edges``
   * - ``oph_cover_limit.c_limited_bucket_7``
     - A decision limited by bucket 7
     - 2,626
     - ``limit_unit_random``, ``formal_limit``, ``limit_full_rate``
   * - ``oph_cover_limit.c_map_none``
     - A passing decision whose ``LIMIT_MAP`` entry names no bucket
     - 8,293
     - ``limit_unit_random``, ``formal_limit``, ``limit_full_rate``
   * - ``oph_cover_limit.c_not_passed``
     - A decision that does not pass, mapped to an enabled bucket
     - 12,569
     - ``limit_unit_random``, ``formal_limit``, ``limit_full_rate``
   * - ``oph_cover_limit.c_take_and_add``
     - A take and a token add of one bucket in one cycle
     - 1,345
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_edges``
   * - ``oph_cover_limit.c_token_full``
     - A token due to a full bucket
     - 483,951
     - ``limit_unit_random``, ``formal_limit``, ``limit_unit_edges``
   * - ``oph_cover_limit.c_burst_add_below``
     - A new ``LIMIT_BURST`` below ``LEVEL`` takes effect in the cycle of a token add
     - 181
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_burst_offsets``
   * - ``oph_cover_limit.c_burst_add_at``
     - The same with the new burst equal to ``LEVEL``
     - 28
     - ``formal_limit``, ``limit_unit_burst_offsets``, ``limit_unit_random``
   * - ``oph_cover_limit.c_burst_add_above``
     - The same with the new burst above ``LEVEL``
     - 134
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_burst_offsets``
   * - ``oph_cover_limit.c_burst_take_below``
     - A new ``LIMIT_BURST`` below ``LEVEL`` takes effect in the cycle of a take
     - 94
     - ``formal_limit``, ``limit_unit_burst_offsets``, ``limit_unit_random``
   * - ``oph_cover_limit.c_burst_take_at``
     - The same with the new burst equal to ``LEVEL``
     - 22
     - ``limit_unit_burst_offsets``, ``formal_limit``
   * - ``oph_cover_limit.c_burst_take_above``
     - The same with the new burst above ``LEVEL``
     - 136
     - ``formal_limit``, ``limit_unit_burst_offsets``, ``limit_unit_random``
   * - ``oph_cover_limit.c_period_rewrite``
     - A ``LIMIT_PERIOD`` write to a running bucket that keeps its next token
     - 7,982
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_period_rewrite``
   * - ``oph_cover_limit.c_period_nearer``
     - A ``LIMIT_PERIOD`` write to a running bucket that brings its next token nearer
     - 5,585
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_long_period``
   * - ``oph_cover_limit.c_period_from_zero``
     - A ``LIMIT_PERIOD`` write that starts the count of an enabled bucket with period 0
     - 846
     - ``limit_unit_random``, ``formal_limit``, ``limit_unit_long_period``
   * - ``oph_cover_limit.c_period_same_at_due``
     - A ``LIMIT_PERIOD`` rewrite with the same value in the cycle a token is due
     - 128
     - ``limit_unit_random``, ``formal_limit``, ``limit_unit_period_rewrite``
   * - ``oph_cover_limit.c_period_larger_at_due``
     - A ``LIMIT_PERIOD`` rewrite with a larger value in the cycle a token is due
     - 1,470
     - ``limit_unit_random``, ``formal_limit``, ``limit_unit_edges``
   * - ``oph_cover_limit.c_period_to_zero``
     - A ``LIMIT_PERIOD`` write of 0 that stops a running count
     - 776
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_long_period``
   * - ``oph_cover_limit.c_period_zero_take``
     - A take from a bucket with period 0, whose tokens came from its enable
     - 1,142
     - ``limit_unit_random``, ``formal_limit``, ``limit_unit_edges``
   * - ``oph_cover_limit.c_burst_zero_limited``
     - A decision limited by an enabled bucket with burst 0
     - 8,423
     - ``limit_unit_random``, ``formal_limit``, ``limit_writes``
   * - ``oph_cover_limit.c_enable_meets_decision``
     - A bucket enabled in the cycle a decision reads it
     - 55
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_edges``
   * - ``oph_cover_limit.c_disable_meets_decision``
     - A bucket disabled in the cycle a decision reads it
     - 51
     - ``formal_limit``, ``limit_unit_random``, ``limit_unit_edges``
   * - ``oph_cover_load.c_load_done``
     - A load ends without error
     - 377
     - ``load_edges``, ``scrub_load_race``, ``fence_limits``
   * - ``oph_cover_load.c_error_header``
     - Load error 1, header
     - 5
     - ``load_errors``, ``swap_load_errors``, ``load_bad_magic``
   * - ``oph_cover_load.c_error_geometry``
     - Load error 2, geometry
     - 4
     - ``load_errors``, ``swap_load_errors``, ``load_bad_geometry``
   * - ``oph_cover_load.c_error_read``
     - Load error 3, read response
     - 3
     - ``swap_load_errors``, ``load_read_error``, ``load_errors``
   * - ``oph_cover_load.c_error_crc``
     - Load error 4, CRC
     - 6
     - ``fence_rb_fail``, ``swap_load_errors``, ``load_errors``
   * - ``oph_cover_load.c_error_readback``
     - Load error 5, readback mismatch
     - 18
     - ``load_fence_edge``, ``load_readback_service``, ``load_readback_fenced``
   * - ``oph_cover_load.c_error_ecc``
     - Load error 6, readback ECC
     - 18
     - ``load_readback_service``, ``load_fence_edge``, ``fence_rb_fail``
   * - ``oph_cover_load.c_error_misaligned``
     - Load error 7, misaligned address
     - 8
     - ``load_misaligned``, ``fence_rb_fail``, ``swap_load_errors``
   * - ``oph_cover_load.c_start_in_flight``
     - A load starts while events are in the pipeline
     - 51
     - ``ch2_outcomes``, ``swap_load_errors``, ``swap_refused``
   * - ``oph_cover_load.c_start_ignored``
     - A start while a load is busy is ignored
     - 17
     - ``load_start_armed``, ``swap_refused``, ``load_start_busy``
   * - ``oph_cover_load.c_background_wait``
     - A background load waits for the events of its target bank to leave
     - 626
     - ``load_shadow_wait``, ``load_shadow_32``, ``load_shadow_2``
   * - ``oph_cover_load.c_direct_release_wait``
     - A direct load is ready to write and waits for the scrubber's release
     - 2,564
     - ``load_release_late``, ``load_edges``, ``scrub_load_race``
   * - ``oph_cover_load.c_background_release_wait``
     - A background load is ready to write and waits for the scrubber's release
     - 2,046
     - ``load_release_late``, ``scrub_load_race``, ``load_fence_edge``
   * - ``oph_cover_load.c_release_stale``
     - A release still high from the bank's previous claim
     - 12
     - ``load_release_lag``
   * - ``oph_cover_load.c_done_fenced_readback_failed``
     - A load that succeeds although the fenced engine's readback failed
     - 21
     - ``load_fence_edge``, ``fence_random``, ``fence_load``
   * - ``oph_cover_load.c_error_service_readback``
     - A load that fails on the readback of an engine in service
     - 36
     - ``load_fence_edge``, ``load_readback_service``, ``load_readback_fenced``
   * - ``oph_cover_load.c_error_service_readback_fenced``
     - As above, with the other engine fenced
     - 5
     - ``load_readback_fenced``, ``load_fence_shadow``
   * - ``oph_cover_load.c_fence_change_readback``
     - A fence change during a load's readback
     - 6
     - ``load_fence_edge``
   * - ``oph_cover_load.c_reset_in_load``
     - Reset while a load runs
     - 3
     - ``swap_reset``, ``reset_short``, ``reset_load``
   * - ``oph_cover_pair.c_end_matched``
     - A record ends matched
     - 4,289
     - ``ch2_full_rate``, ``ch2_bound``, ``pair_unit_random``
   * - ``oph_cover_pair.c_end_discarded``
     - A record ends discarded
     - 1,178
     - ``ch2_outcomes``, ``formal_pair``, ``pair_unit_random``
   * - ``oph_cover_pair.c_end_expired_age``
     - A record expires by age
     - 2,584
     - ``formal_pair``, ``pair_unit_random``, ``ch2_outcomes``
   * - ``oph_cover_pair.c_end_expired_disabled``
     - A record expires because ``ENABLE`` is 0
     - 351
     - ``pair_unit_random``, ``formal_pair``, ``pair_unit_enable``
   * - ``oph_cover_pair.c_end_expired_several``
     - Several records expire in one cycle
     - 492
     - ``pair_unit_random``, ``formal_pair``, ``pair_unit_enable``
   * - ``oph_cover_pair.c_end_dropped_disabled``
     - A record dropped at its first beat because ``ENABLE`` is 0
     - 3,023
     - ``formal_pair``, ``pair_unit_random``, ``ch2_ctrl``
   * - ``oph_cover_pair.c_end_dropped_full``
     - A record dropped at its first beat because all 32 entries are held
     - 2,428
     - ``pair_unit_random``, ``formal_pair``, ``pair_unit_full``
   * - ``oph_cover_pair.c_end_dropped_arriving``
     - A record dropped after its first beat because ``ENABLE`` was cleared
     - 92
     - ``pair_unit_random``, ``formal_pair``, ``pair_unit_enable``
   * - ``oph_cover_pair.c_end_framing_first``
     - A framing error, ``TLAST`` on the first beat
     - 6,578
     - ``formal_pair``, ``pair_unit_random``, ``pair_unit_framing``
   * - ``oph_cover_pair.c_end_framing_second``
     - A framing error, no ``TLAST`` on the second beat
     - 1,270
     - ``formal_pair``, ``pair_unit_random``, ``pair_unit_framing``
   * - ``oph_cover_pair.c_place_after_full``
     - A record placed in the entry freed in the cycle after a drop on a full buffer
     - 19
     - ``formal_pair``, ``pair_unit_full``, ``pair_unit_expiry``
   * - ``oph_cover_pair.c_oldest_of_several``
     - The oldest of three or more candidates selected, not in the lowest of their entries
     - 125
     - ``pair_unit_random``, ``pair_unit_oldest``, ``formal_pair``
   * - ``oph_cover_pair.c_window_x_on_low``
     - A waiting record on the low bound of the X window
     - 434
     - ``pair_unit_window``, ``ch2_full_rate``, ``formal_pair``
   * - ``oph_cover_pair.c_window_x_past_low``
     - A waiting record one below the low bound of the X window
     - 86
     - ``formal_pair``, ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_window_x_on_high``
     - A waiting record on the high bound of the X window
     - 484
     - ``ch2_full_rate``, ``pair_unit_window``, ``formal_pair``
   * - ``oph_cover_pair.c_window_x_past_high``
     - A waiting record one above the high bound of the X window
     - 87
     - ``formal_pair``, ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_window_x_zero``
     - A waiting record at X 0 with the low bound of the window at 0
     - 8
     - ``pair_unit_window``, ``ch2_window``, ``formal_pair``
   * - ``oph_cover_pair.c_window_x_top``
     - A waiting record at the largest X with the high bound there
     - 6
     - ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_window_x_below_zero``
     - The X window reaching below 0, with a record inside it
     - 304
     - ``formal_pair``, ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_window_x_above_top``
     - The X window reaching above the largest X, with a record inside it
     - 16
     - ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_window_y_on_low``
     - A waiting record on the low bound of the Y window
     - 580
     - ``ch2_full_rate``, ``pair_unit_window``, ``formal_pair``
   * - ``oph_cover_pair.c_window_y_past_low``
     - A waiting record one below the low bound of the Y window
     - 77
     - ``formal_pair``, ``pair_unit_window``, ``pair_unit_random``
   * - ``oph_cover_pair.c_window_y_on_high``
     - A waiting record on the high bound of the Y window
     - 593
     - ``ch2_full_rate``, ``pair_unit_window``, ``formal_pair``
   * - ``oph_cover_pair.c_window_y_past_high``
     - A waiting record one above the high bound of the Y window
     - 76
     - ``formal_pair``, ``pair_unit_window``, ``pair_unit_random``
   * - ``oph_cover_pair.c_window_y_zero``
     - A waiting record at Y 0 with the low bound of the window at 0
     - 10
     - ``pair_unit_window``, ``formal_pair``, ``ch2_window``
   * - ``oph_cover_pair.c_window_y_top``
     - A waiting record at the largest Y with the high bound there
     - 7
     - ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_window_y_below_zero``
     - The Y window reaching below 0, with a record inside it
     - 319
     - ``formal_pair``, ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_window_y_above_top``
     - The Y window reaching above the largest Y, with a record inside it
     - 16
     - ``pair_unit_window``, ``ch2_window``
   * - ``oph_cover_pair.c_due_at_compare``
     - A record falls due in the cycle of a compare
     - 377
     - ``formal_pair``, ``pair_unit_random``, ``ch2_window``
   * - ``oph_cover_pair.c_pending_expired``
     - A record kept pending over a match expires after it
     - 494
     - ``formal_pair``, ``pair_unit_random``, ``pair_unit_enable``
   * - ``oph_cover_pair.c_pending_selected``
     - A record selected while it is due or pending expiry
     - 101
     - ``formal_pair``, ``pair_unit_enable``, ``ch2_ctrl``
   * - ``oph_cover_pair.c_selected_when_due``
     - A record selected in the cycle it falls due, in which it would otherwise expire
     - 34
     - ``formal_pair``, ``pair_unit_random``, ``pair_unit_enable``
   * - ``oph_cover_rec.c_fifo_full``
     - The record FIFO holds 42 records with the sink stalled
     - 3,527
     - ``counter_limits``, ``hist_swap``, ``rec_backpressure``
   * - ``oph_cover_rec.c_drop_full``
     - A record dropped because the FIFO has no room for its three beats
     - 240
     - ``hist_swap``, ``rec_backpressure``, ``limit_full_rate``
   * - ``oph_cover_reduce.c_clamp_high``
     - A class total above 2^24-1 is clamped to the upper rail
     - 958
     - ``corners_5``, ``corners_1``, ``corners``
   * - ``oph_cover_reduce.c_clamp_low``
     - A class total below -2^24 is clamped to the lower rail
     - 1,761
     - ``engine_banks32``, ``engine_banks``, ``engine_threshold_equal``
   * - ``oph_cover_scrub.c_read_clean``
     - A sweep read comes back clean
     - 961,633
     - ``scrub_load_race``, ``scrub_random``, ``scrub_sweep_rate``
   * - ``oph_cover_scrub.c_read_ce``
     - A sweep read comes back with a CE
     - 9,846
     - ``scrub_random``, ``formal_scrub``, ``scrub_walk_meet``
   * - ``oph_cover_scrub.c_read_ue``
     - A sweep read comes back with a UE
     - 34,751
     - ``scrub_random``, ``formal_scrub``, ``scrub_findings_32``
   * - ``oph_cover_scrub.c_claim_reads``
     - A claim arrives with sweep reads of its bank in flight
     - 246
     - ``formal_scrub``, ``scrub_random``, ``scrub_load_race``
   * - ``oph_cover_scrub.c_claim_finding``
     - A finding of a read in flight at a claim is discarded
     - 174
     - ``formal_scrub``, ``scrub_random``, ``scrub_claim``
   * - ``oph_cover_scrub.c_flush``
     - A claimed bank is flushed
     - 1,039
     - ``formal_scrub``, ``scrub_random``, ``load_edges``
   * - ``oph_cover_scrub.c_release``
     - A claimed bank is released
     - 1,000
     - ``formal_scrub``, ``scrub_random``, ``load_edges``
   * - ``oph_cover_scrub.c_inject_done``
     - An injection write is issued (done)
     - 993
     - ``scrub_random``, ``formal_scrub``, ``ecc_walk_5``
   * - ``oph_cover_scrub.c_inject_refused``
     - An injection refused by the scrubber (bank invalid or claimed)
     - 318
     - ``formal_scrub``, ``scrub_random``, ``scrub_inject_32``
   * - ``oph_cover_scrub.c_inject_cancelled``
     - A pending injection aborted by a cancel
     - 204
     - ``formal_scrub``, ``scrub_random``, ``scrub_inject_32``
   * - ``oph_cover_scrub.c_inject_claimed``
     - A pending injection aborted by a load start of its bank
     - 43
     - ``formal_scrub``, ``scrub_random``, ``scrub_load_race``
   * - ``oph_cover_scrub.c_inject_ram_wait``
     - A pending injection waits because the walk uses its RAM
     - 82,147
     - ``scrub_random``, ``formal_scrub``, ``ecc_inject_limits``
   * - ``oph_cover_scrub.c_inject_writeback_wait``
     - An injection read waits for the bank's write-backs
     - 4,387
     - ``scrub_random``, ``formal_scrub``, ``scrub_inject_32``
   * - ``oph_cover_limit_swap.c_limited_across_swap``
     - A decision limited by an empty bucket whose last token a decision of the other bank took
     - 20
     - ``limit_full_rate``
   * - ``oph_reduce.c_saturate_high``
     - The same per class, in the RTL (``c_saturate_high``)
     - 3,212
     - ``corners_5``, ``corners_1``, ``corners``
   * - ``oph_reduce.c_saturate_low``
     - The same per class, in the RTL (``c_saturate_low``)
     - 3,779
     - ``corners_5``, ``corners_1``, ``corners``


The equal-feature cover follows each level read five cycles to its compare
stage, and the walk's error covers follow it three cycles to its decode. The
compare delay was checked against the reference model's count in
``engine_threshold_equal``, which reports 43,388 node decisions on an equal
feature. Counted per level and lane with that delay, a check build found the
same 43,388, and other delays gave other counts.

``c_all_invalid`` counts the 200 all-invalid events of ``engine_all_invalid``
and the all-invalid events of the random top-level traffic.

Run time
--------

On eight cores that a CI run shared, ``make coverage`` with
``COVERAGE_JOBS=4`` (all eight once the other steps had ended), three
compilers for the top-level model and one for each other took 1,372 s, and
its builds and runs added up to 4,193 s of work. The top-level model took
341 s to build. The longest tests were ``hist_reset_short`` (416 s) and the
three ``reset_short_features`` tests (154 s to 158 s each).

The copies first made the models six to nine times slower (``engine_random``
took 72 s against 8 s), because several copies were per-bit loops in
procedural blocks, some with a division in the index. Written as continuous
assignments they cost much less, but ``engine_random`` still takes about 14 s
in its model. The rest of that slowdown was not traced.

Building the 2-lane top-level model needs about 12 GB of memory at the peak of
its C++ compile, measured as the sum over Verilator and its two compile jobs,
most of it for the testbench. The RTL at 2 lanes is a small part of the model.
The run above used six jobs on a machine with 24 GB. To repeat the lane count
comparison above, run:

.. code-block:: shell

   make coverage COVERAGE_LANES=top:2,1,5,17,32 COVERAGE_JOBS=1

With one job only one top-level model is compiled at a time.

Known issues
------------

- No engine or top-level test plants a UE at node level 1 or 2, so
  ``c_walk_ue_level1`` and ``c_walk_ue_level2`` are hit only by
  ``formal_writeback``, where the lane's walk reads words that an injection
  has spoiled. The engine-level UE reports of those two levels are not
  reached by any test.
- A CE that finds the leaf queue full, a flush that drops queued write-backs,
  a walk read beside a queued leaf write-back and the wrap of the leaf queue's
  pointers are reached only by ``formal_writeback``.
- Among the top-level tests, four counter clear points (overrun, rejected,
  framing and record dropped), the counter limit points and the uncorrectable
  log race points are hit only by ``counter_limits``, ``perr_both``,
  ``perr_both_5`` and ``perr_clear_race``, two of them (rejected and record
  dropped) by ``counter_limits`` alone. ``c_inject_go_pending`` is hit once,
  by ``ecc_inject_limits``, and ``c_rejected_copy`` and ``c_arm_fenced_ue``
  once each, by ``fence_load`` and ``fence_limits``. If one of those tests
  stops reaching its case, ``make coverage`` fails on these points.
- ``c_write_held_swap`` is hit by ``formal_csr`` and, at top level, only by
  ``swap_write_hold`` in a single cycle. ``c_fence_refused_clear`` is hit by
  ``formal_csr`` only, because no top-level test clears a refusal in the cycle
  it is set. That test now refuses a fence at every other committing clear of
  ``REFUSED`` and requires at least 5 such cycles, since a change to its
  random stream once left the case unhit. ``c_rejected_clear``,
  ``c_rec_dropped_clear`` and ``c_limit_period_rewrite`` are hit once or
  twice by ``formal_csr`` and could be lost to such a change in the same way.
- ``c_limited_across_swap`` is hit by ``limit_full_rate`` alone, at 2 lanes
  in the coverage model. The swap of ``limit_writes`` meets bucket 0 with a
  burst of 0, so no decision of bank 0 takes a token before it, and
  ``limit_reset`` has no swap. ``make coverage`` fails on this point whenever
  that test fails or stops reaching the case. A ``limit_writes``
  epoch that lets bank 0 empty a bucket before the swap, with bank 1's map
  sending a passing class to that bucket, would hit it too.
- ``c_limit_map_held_inactive`` is hit by ``limit_writes`` alone, in its one
  held ``LIMIT_MAP`` write after the swap. ``c_burst_take_at`` is hit by the
  limiter's bench only (``limit_unit_burst_offsets`` and ``formal_limit``).
