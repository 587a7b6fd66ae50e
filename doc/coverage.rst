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
once. CI runs ``make coverage`` after the other checks.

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
   * - ``COVERAGE_LANES``
     - ``top:2``
     - Lane counts of a bench's models, as ``BENCH:L1,L2``. The bench's tests
       registered at another lane count run on the first model

The models are compiled at ``-O0``. The top-level testbench becomes one very
large C++ function, which compiles in about 90 seconds at ``-O0`` and had not
finished after 17 minutes at ``-O1``, while the tests themselves run in
seconds. The top-level model is started first, because it and its tests are
the longest path of the run.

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
     - 2, 3 and 32
     - As registered
   * - ``load``
     - 2, 6 and 32
     - As registered
   * - ``formal``
     - 2
     - As registered

The lane counts were chosen from one run with a model for every registered
bench and lane count (top-level models at 1, 2, 5, 17 and 32 lanes), compared
point by point. Every one of the 697 line and branch points of the RTL is
present in the 2-lane top-level model, so no RTL line drops out of the figures
at 2 lanes. No point was reached only by a top-level test at 1, 5, 17 or 32
lanes. In fact no point was reached by the top-level tests alone, because the
engine, loader and formal benches also reach every point that they reach. The
top-level tests that are registered at other lane counts therefore run on the
2-lane model, with inputs generated for 2 lanes, and their runs at the
registered lane counts stay in ``make test``.

Among the unit benches one point depends on the lane count. Line 165 of
``oph_ram_sp.sv`` (a backdoor flip in the third macro row of a wrapper) is
reached only by ``engine_parity32``, so the 32-lane engine model stays. The
3-lane engine model and the 6-lane and 32-lane loader models reach no point of
their own. They stay because their tests are in CI and each of them builds in
about a minute while the top-level model compiles, so they add no time to the
run.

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
instance and every model. Continuous assignments carry no points, so
``oph_top.sv`` and ``oph_pkg.sv``, which hold none of the above, do not appear
in the table.

Figures
~~~~~~~

These figures were measured by ``make coverage`` with seed 1 over 66 CI tests
of the top-level, engine, loader and formal benches.

.. list-table:: Coverage per unit
   :header-rows: 1

   * - File
     - Lines
     - Line %
     - Branches
     - Branch %
   * - ``oph_crc32.sv``
     - 20 / 20
     - 100.0
     - 6 / 6
     - 100.0
   * - ``oph_csr.sv``
     - 217 / 217
     - 100.0
     - 74 / 74
     - 100.0
   * - ``oph_csr_counter.sv``
     - 11 / 11
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_decide.sv``
     - 62 / 63
     - 98.4
     - 21 / 22
     - 95.5
   * - ``oph_engine.sv``
     - 174 / 174
     - 100.0
     - 46 / 46
     - 100.0
   * - ``oph_fbuf.sv``
     - 34 / 34
     - 100.0
     - 8 / 8
     - 100.0
   * - ``oph_fifo.sv``
     - 14 / 14
     - 100.0
     - 12 / 12
     - 100.0
   * - ``oph_ingest.sv``
     - 104 / 104
     - 100.0
     - 26 / 26
     - 100.0
   * - ``oph_lane.sv``
     - 53 / 53
     - 100.0
     - 14 / 14
     - 100.0
   * - ``oph_leaf.sv``
     - 56 / 56
     - 100.0
     - 20 / 20
     - 100.0
   * - ``oph_load.sv``
     - 247 / 247
     - 100.0
     - 80 / 80
     - 100.0
   * - ``oph_merge.sv``
     - 11 / 11
     - 100.0
     - 6 / 6
     - 100.0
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
     - 27 / 36
     - 75.0
     - 4 / 5
     - 80.0
   * - ``oph_rec.sv``
     - 90 / 90
     - 100.0
     - 36 / 36
     - 100.0
   * - ``oph_reduce.sv``
     - 38 / 38
     - 100.0
     - 8 / 8
     - 100.0
   * - ``oph_signature.sv``
     - 9 / 9
     - 100.0
     - 2 / 2
     - 100.0
   * - Total
     - 1173 / 1216
     - 96.5
     - 371 / 376
     - 98.7

Every missed point of the RAM wrappers lies in their simulation-only backdoor,
which the testbenches use to read, write and flip words of the model memories.
No CI test calls the backdoor of ``oph_ram_1r1w`` (the record buffer) or
``backdoor_write`` of ``oph_ram_sp``. A test that flips or reads a record
buffer word through the backdoor would reach the first, and a test that
preloads a model memory through the backdoor would reach the second. Line 166
of ``oph_ram_sp.sv`` needs a flip in the fourth row of a wrapper built from
four macro rows.

Verilator 5.052 places no counter in an ``if`` arm that ends in ``return``, so
such an arm reads as missed even when it runs. This is the case for lines 43
and 44 of ``oph_decide.sv`` (the higher class wins the argmax) and for the case
items at lines 151 to 154 of ``oph_ram_sp.sv`` (the backdoor read, which every
parity test runs through ``backdoor_flip``). These points are left in the
figures as missed and are not waived.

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
   * - ``oph_load.sv``, ``default`` of the state case
     - all (1)
     - The state register is reset to ``STATE_IDLE`` and only loaded with one of
       the five states, so the unused encodings never occur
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

Cover points
------------

Each cover point of the test plan is a labelled ``cover property`` in a bind
module under ``dv/cover/``. A bind module watches the ports of one unit and a
few of its named registers, and it is bound to every instance of that unit.
The benches list the bind modules in their file lists (``dv/cover/top.f``,
``engine.f`` and ``load.f``), so the simulator of ``make test`` compiles and
runs them too, and Verilator counts them with ``--coverage-user``. The two
saturation covers of ``oph_reduce`` itself are counted the same way.

A cover property counts every clock cycle in which it matches, outside reset
unless it watches the reset. Verilator adds up the counts of one label over
every instance and every run: a label in a generate loop or in an arrayed
instance gets one count. ``make coverage`` therefore reports each label once,
with the sum.

The properties use plain expressions, ``##1`` and consecutive repetition
(``[*N]``). With Verilator 5.052 on this machine, a small check counted such
properties exactly, while a cover of an implication (``a |-> ##1 b``) counted
nothing, so no cover point is written as an implication. The sequence
operators ``or``, ``within`` and ``[->N]`` are not used, because Verilator does
not check them.

.. list-table:: Cover points and their hits, seed 1
   :header-rows: 1

   * - Cover point
     - Meaning
     - Hits
     - Tests with most hits
   * - ``oph_cover_reduce.c_clamp_high``
     - A class total above 2^24-1 is clamped to the upper rail
     - 3,060
     - ``engine_random32``, ``engine_random3``, ``engine_random``
   * - ``oph_cover_reduce.c_clamp_low``
     - A class total below -2^24 is clamped to the lower rail
     - 1,953
     - ``engine_random3``, ``engine_random32``, ``corners_5``
   * - ``oph_reduce.c_saturate_high``, ``c_saturate_low``
     - The same per class, in the RTL
     - 5,419 and 3,976
     - ``engine_random32``, ``corners``
   * - ``oph_cover_lane.c_feature_equal``
     - A valid feature equal to the node threshold at a compare, counted
       once per lane and cycle
     - 582,304
     - ``engine_random32``, ``engine_saturate32``, ``engine_random3``
   * - ``oph_cover_engine.c_all_invalid``
     - An event starts with all 64 features invalid
     - 475
     - ``engine_all_invalid`` (200), ``stress``, ``hold``
   * - ``oph_cover_csr.c_accepted``
     - Event accepted
     - 16,677
     - ``full_rate_ci``, ``hold``, ``reset_short``
   * - ``oph_cover_csr.c_overrun``
     - Event overrun
     - 1,053
     - ``stress``, ``outcomes``, ``framing_edges``
   * - ``oph_cover_csr.c_rejected``
     - Event rejected
     - 7,330
     - ``stress``, ``reload_5``, ``reload_1``
   * - ``oph_cover_csr.c_framing``
     - Event with a framing error
     - 743
     - ``stress``, ``outcomes``, ``framing_edges``
   * - ``oph_cover_csr.c_accepted_clear``
     - Accepted in the cycle of its counter clear
     - 2
     - ``races``, ``counter_limits``
   * - ``oph_cover_csr.c_overrun_clear``
     - Overrun in the cycle of its counter clear
     - 1
     - ``counter_limits``
   * - ``oph_cover_csr.c_rejected_clear``
     - Rejected in the cycle of its counter clear
     - 1
     - ``counter_limits``
   * - ``oph_cover_csr.c_framing_clear``
     - Framing error in the cycle of its counter clear
     - 1
     - ``counter_limits``
   * - ``oph_cover_csr.c_rec_dropped_clear``
     - Record dropped in the cycle of its counter clear
     - 1
     - ``counter_limits``
   * - ``oph_cover_csr.c_irq_set_clear``
     - An interrupt cause set in the cycle of its clear
     - 1
     - ``races``
   * - ``oph_cover_csr.c_perr_both``
     - Parity errors from both engines in one cycle
     - 2
     - ``perr_both``, ``perr_both_5``
   * - ``oph_cover_csr.c_perr_clear``
     - A parity error in the cycle of a ``PERR_STATUS`` clear
     - 1
     - ``perr_clear_race``
   * - ``oph_cover_counter.c_counter_saturate``
     - A saturating counter at its limit increments
     - 15
     - ``counter_limits``
   * - ``oph_cover_counter.c_counter_wrap``
     - A wrapping counter at its limit increments
     - 4
     - ``counter_limits``
   * - ``oph_cover_decide.c_trigger_pass``
     - A decision that passes its threshold
     - 11,343
     - ``hold``, ``full_rate_ci``, ``stress``
   * - ``oph_cover_decide.c_trigger_fail``
     - A decision that fails its threshold
     - 5,319
     - ``full_rate_ci``, ``hold``, ``load_inflight``
   * - ``oph_cover_decide.c_parity_flagged``
     - A decision carrying the parity error flag
     - 30
     - ``perr_clear_race``, ``counter_limits``, ``perr_both_5``
   * - ``oph_cover_engine.c_parity_node``
     - A parity error reported on a node read
     - 39
     - ``perr_clear_race``, ``counter_limits``, ``engine_parity``
   * - ``oph_cover_engine.c_parity_leaf``
     - A parity error reported on a leaf read
     - 16
     - ``perr_clear_race``, ``engine_parity``, ``engine_parity32``
   * - ``oph_cover_rec.c_fifo_full``
     - The record FIFO holds 42 records with the sink stalled
     - 1,907
     - ``counter_limits``, ``rec_backpressure``, ``rec_fill``
   * - ``oph_cover_rec.c_drop_full``
     - A record dropped because the FIFO has no room for its three beats
     - 59
     - ``rec_backpressure``, ``counter_limits``, ``stress``
   * - ``oph_cover_load.c_load_done``
     - A load ends without error
     - 115
     - ``load_edges``, ``stress``, ``corners_5``
   * - ``oph_cover_load.c_error_header``
     - Load error 1, header
     - 3
     - ``load_errors``, ``load_bad_magic``
   * - ``oph_cover_load.c_error_geometry``
     - Load error 2, geometry
     - 3
     - ``load_errors``, ``load_bad_geometry``
   * - ``oph_cover_load.c_error_read``
     - Load error 3, read response
     - 2
     - ``load_read_error``, ``load_errors``
   * - ``oph_cover_load.c_error_crc``
     - Load error 4, CRC
     - 3
     - ``load_errors``, ``load_crc_error_6``, ``load_crc_error``
   * - ``oph_cover_load.c_error_readback``
     - Load error 5, readback mismatch
     - 2
     - ``load_readback_parity``, ``load_readback_mismatch``
   * - ``oph_cover_load.c_error_parity``
     - Load error 6, readback parity
     - 2
     - ``load_readback_parity``
   * - ``oph_cover_load.c_error_misaligned``
     - Load error 7, misaligned address
     - 3
     - ``load_misaligned``, ``load_errors``
   * - ``oph_cover_load.c_start_in_flight``
     - A load starts while events are in the pipeline
     - 14
     - ``stress``, ``reload_5``, ``reload_1``
   * - ``oph_cover_load.c_start_ignored``
     - A start while a load is busy is ignored
     - 6
     - ``load_start_busy``, ``load_edges``, ``load_errors``
   * - ``oph_cover_load.c_reset_in_load``
     - Reset while a load runs
     - 2
     - ``reset_short``, ``reset_load``
   * - ``oph_cover_ingest.c_reset_full_rate``
     - Reset after 16 beats back to back (two events at full rate)
     - 1
     - ``reset_traffic``
   * - ``oph_cover_ingest.c_load_request_traffic``
     - Beats arrive in the cycle in which a load asks the ingest to close
     - 9
     - ``stress``, ``reload_5``, ``reload_1``

The equal-feature cover follows each level read three cycles to its compare
stage. The delay was checked against the reference model's count in
``engine_threshold_equal``, which reports 43,388 node decisions on an equal
feature. Counted per level and lane with the three-cycle delay, a check build
found the same 43,388, and two or four cycles gave other counts.

``c_all_invalid`` counts exactly the 200 all-invalid events of
``engine_all_invalid``.

Run time
--------

In a CI run on eight cores, ``make coverage`` took 182 s. The top-level model
took 141 s to build, and its 32 tests and the merge then took about 40 s. The
seven unit models and their 34 tests ran while it compiled. The whole CI run
(``.ci/run`` with an empty ``HOME``) took 715 s, about 12 minutes, on a machine
that other jobs shared.

.. list-table:: Steps of one CI run
   :header-rows: 1

   * - Step
     - Time
   * - ``make lint``
     - 77 s
   * - ``make test``
     - 89 s
   * - ``make elab``
     - 2 s
   * - ``make mutants``
     - 319 s
   * - ``make formal``
     - 44 s
   * - ``make coverage``
     - 182 s
   * - Whole run, Python packages included
     - 715 s

Building the 2-lane top-level model needs about 3.4 GB of memory, most of it
for compiling the testbench, and the RTL at 2 lanes is a small part of the
model. A second model bank doubles the model memories but not the testbench,
so the run is expected to stay well inside the half hour.

Known issues
------------

- Four counter clear points (overrun, rejected, framing and record dropped),
  the counter limit points and the parity log race points are hit only by
  ``counter_limits``, ``perr_both`` and ``perr_clear_race``. If one of those
  tests stops reaching its case, ``make coverage`` fails on these points.
