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
point by point with the run of the plan above. Each of the five top-level
models holds all 811 line and branch points of the RTL in the data, so no RTL
line drops out of the figures at 2 lanes. No point was reached only by a
top-level test at 1, 5, 17 or 32 lanes, and both runs gave the same figures
and the same missed points. The top-level tests that are registered at other
lane counts therefore run on the 2-lane model, with inputs generated for 2
lanes, and their runs at the registered lane counts stay in ``make test``.

Apart from ``oph_top.sv``, which only the top-level bench holds, two points are
reached by one model only. Line 165 of ``oph_ram_sp.sv`` (a backdoor flip in
the third macro row of a wrapper) is reached only by the top-level tests
``perr_both``, ``perr_both_5`` and ``perr_clear_race``, and the ``else`` arm at
line 229 of ``oph_load.sv`` only by the 2-lane loader model. The 3-lane and
32-lane engine models and the 6-lane and 32-lane loader models reach no point
of their own. They stay because their tests are in CI and each of them builds
in under two minutes while the top-level model compiles, so they add no time to
the run.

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
``oph_pkg.sv`` does not appear in the table. The points of ``oph_top.sv`` lie
in the register that its assertions use to follow a load's readback.

Figures
~~~~~~~

These figures were measured by ``make coverage`` with seed 1 over 88 CI tests:
44 of the top-level bench, 16 of the engine bench, 19 of the loader bench and 9
of the formal bench.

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
     - 281 / 281
     - 100.0
     - 80 / 80
     - 100.0
   * - ``oph_csr_counter.sv``
     - 11 / 11
     - 100.0
     - 4 / 4
     - 100.0
   * - ``oph_decide.sv``
     - 64 / 65
     - 98.5
     - 21 / 22
     - 95.5
   * - ``oph_engine.sv``
     - 192 / 192
     - 100.0
     - 50 / 50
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
   * - ``oph_inflight.sv``
     - 13 / 13
     - 100.0
     - 2 / 2
     - 100.0
   * - ``oph_ingest.sv``
     - 145 / 145
     - 100.0
     - 42 / 42
     - 100.0
   * - ``oph_lane.sv``
     - 62 / 62
     - 100.0
     - 14 / 14
     - 100.0
   * - ``oph_leaf.sv``
     - 85 / 85
     - 100.0
     - 26 / 26
     - 100.0
   * - ``oph_load.sv``
     - 264 / 264
     - 100.0
     - 90 / 90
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
     - 28 / 36
     - 77.8
     - 4 / 5
     - 80.0
   * - ``oph_rec.sv``
     - 91 / 91
     - 100.0
     - 36 / 36
     - 100.0
   * - ``oph_reduce.sv``
     - 45 / 45
     - 100.0
     - 8 / 8
     - 100.0
   * - ``oph_signature.sv``
     - 9 / 9
     - 100.0
     - 2 / 2
     - 100.0
   * - ``oph_top.sv``
     - 7 / 7
     - 100.0
     - 2 / 2
     - 100.0
   * - Total
     - 1382 / 1424
     - 97.1
     - 417 / 422
     - 98.8

Every missed point of the RAM wrappers lies in their simulation-only backdoor,
which the testbenches use to read, write and flip words of the model memories.
No CI test calls the backdoor of ``oph_ram_1r1w`` (the record buffer) or
``backdoor_write`` of ``oph_ram_sp``. A test that flips or reads a record
buffer word through the backdoor would reach the first, and a test that
preloads a model memory through the backdoor would reach the second.

Verilator 5.052 places no counter in an ``if`` arm that ends in ``return``, so
such an arm reads as missed even when it runs. This is the case for lines 44
and 45 of ``oph_decide.sv`` (the higher class wins the argmax) and for the case
items at lines 151 to 154 of ``oph_ram_sp.sv`` (the backdoor read, which every
parity test runs through ``backdoor_flip``). These points are left in the
figures as missed and are not waived.

Every line and branch of the bank feature is hit: the swap logic of
``oph_ingest.sv``, the bank registers and write hold of ``oph_csr.sv``, the
background load of ``oph_load.sv``, the bank selects of the engine and the
in-flight counts of ``oph_inflight.sv``.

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

The swap points of the model banks are in ``oph_cover_bank``, which is bound
to ``oph_ingest`` beside ``oph_cover_ingest``, because the ingest checks the
swap requests and picks each event's bank. The points of the bank feature that
belong to another unit are in that unit's bind module: the held decision
register write in ``oph_cover_csr``, the background load's wait in
``oph_cover_load`` and the parity error of bank 1 in ``oph_cover_engine``.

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
     - 3,271
     - ``engine_random32``, ``engine_banks32``, ``engine_random3``
   * - ``oph_cover_reduce.c_clamp_low``
     - A class total below -2^24 is clamped to the lower rail
     - 2,565
     - ``engine_random3``, ``engine_banks32``, ``engine_random32``
   * - ``oph_reduce.c_saturate_high``, ``c_saturate_low``
     - The same per class, in the RTL
     - 5,780 and 4,703
     - ``engine_random32``, ``corners_5``, ``corners_1``
   * - ``oph_cover_lane.c_feature_equal``
     - A valid feature equal to the node threshold at a compare, counted
       once per lane and cycle
     - 574,790
     - ``engine_random32``, ``engine_banks32``, ``engine_saturate32``
   * - ``oph_cover_engine.c_all_invalid``
     - An event starts with all 64 features invalid
     - 528
     - ``engine_all_invalid`` (200), ``stress``, ``swap_load_errors``
   * - ``oph_cover_csr.c_accepted``
     - Event accepted
     - 30,496
     - ``swap_load_errors``, ``swap_bg_load``, ``swap_full_rate``
   * - ``oph_cover_csr.c_overrun``
     - Event overrun
     - 1,055
     - ``stress``, ``outcomes``, ``framing_edges``
   * - ``oph_cover_csr.c_rejected``
     - Event rejected
     - 8,391
     - ``stress``, ``reload_5``, ``reload_1``
   * - ``oph_cover_csr.c_framing``
     - Event with a framing error
     - 436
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
     - ``perr_both_5``, ``perr_both``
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
     - 20,900
     - ``swap_load_errors``, ``swap_bg_load``, ``hold``
   * - ``oph_cover_decide.c_trigger_fail``
     - A decision that fails its threshold
     - 9,561
     - ``swap_load_errors``, ``swap_bg_load``, ``full_rate_ci``
   * - ``oph_cover_decide.c_parity_flagged``
     - A decision carrying the parity error flag
     - 32
     - ``perr_clear_race``, ``counter_limits``, ``swap_parity``
   * - ``oph_cover_engine.c_parity_node``
     - A parity error reported on a node read
     - 44
     - ``perr_clear_race``, ``counter_limits``, ``engine_parity32``
   * - ``oph_cover_engine.c_parity_leaf``
     - A parity error reported on a leaf read
     - 21
     - ``perr_clear_race``, ``engine_parity32``, ``engine_parity``
   * - ``oph_cover_rec.c_fifo_full``
     - The record FIFO holds 42 records with the sink stalled
     - 2,016
     - ``counter_limits``, ``rec_backpressure``, ``rec_fill``
   * - ``oph_cover_rec.c_drop_full``
     - A record dropped because the FIFO has no room for its three beats
     - 62
     - ``rec_backpressure``, ``stress``, ``counter_limits``
   * - ``oph_cover_load.c_load_done``
     - A load ends without error
     - 166
     - ``load_edges``, ``load_shadow_wait``, ``stress``
   * - ``oph_cover_load.c_error_header``
     - Load error 1, header
     - 4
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
     - 4
     - ``swap_load_errors``, ``load_errors``, ``load_crc_error_6``
   * - ``oph_cover_load.c_error_readback``
     - Load error 5, readback mismatch
     - 4
     - ``swap_load_errors``, ``load_shadow_error``, ``load_readback_parity``
   * - ``oph_cover_load.c_error_parity``
     - Load error 6, readback parity
     - 5
     - ``load_readback_parity``, ``swap_load_errors``, ``swap_bg_load``
   * - ``oph_cover_load.c_error_misaligned``
     - Load error 7, misaligned address
     - 5
     - ``load_misaligned``, ``swap_load_errors``, ``load_errors``
   * - ``oph_cover_load.c_start_in_flight``
     - A load starts while events are in the pipeline
     - 30
     - ``swap_load_errors``, ``swap_refused``, ``stress``
   * - ``oph_cover_load.c_start_ignored``
     - A start while a load is busy is ignored
     - 17
     - ``load_start_armed``, ``swap_refused``, ``load_start_busy``
   * - ``oph_cover_load.c_reset_in_load``
     - Reset while a load runs
     - 3
     - ``swap_reset``, ``reset_short``, ``reset_load``
   * - ``oph_cover_ingest.c_reset_full_rate``
     - Reset after 16 beats back to back (two events at full rate)
     - 3
     - ``swap_reset``, ``reset_traffic``
   * - ``oph_cover_ingest.c_load_request_traffic``
     - Beats arrive in the cycle in which a load asks the ingest to close
     - 13
     - ``stress``, ``swap_direct_load``, ``reload_5``
   * - ``oph_cover_bank.c_swap_done``
     - A swap to the other bank at the event with ``SWAP_SEQ``
     - 29
     - ``swap_races``, ``swap_write_hold``, ``swap_write_at_once``
   * - ``oph_cover_bank.c_arm_refused``
     - An arm is refused when it is checked
     - 17
     - ``swap_load_errors``, ``swap_races``, ``swap_registers``
   * - ``oph_cover_bank.c_seq_write_refused``
     - A ``SWAP_SEQ`` write is refused because a swap is armed
     - 4
     - ``swap_races``, ``swap_registers``
   * - ``oph_cover_bank.c_background_traffic``
     - An event is accepted while a background load runs
     - 7,553
     - ``swap_load_errors``, ``swap_bg_load``, ``swap_write_hold``
   * - ``oph_cover_bank.c_bank1_engine0``
     - An event of bank 1 starts in engine 0
     - 1,068
     - ``swap_write_hold``, ``swap_full_rate``, ``swap_parity``
   * - ``oph_cover_bank.c_bank1_engine1``
     - An event of bank 1 starts in engine 1
     - 1,072
     - ``swap_write_hold``, ``swap_full_rate``, ``swap_parity``
   * - ``oph_cover_csr.c_write_held``
     - A decision register write is ready to commit and held because
       events of its bank are in flight, so its ``BVALID`` is delayed
     - 65
     - ``swap_write_hold``
   * - ``oph_cover_csr.c_write_held_swap``
     - The same for a write to the active bank, held because a swap
       with ``SWAP_SEQ`` equal to ``NEXT_SEQ`` can come
     - 1
     - ``swap_write_hold``
   * - ``oph_cover_load.c_background_wait``
     - A background load waits for the events of its target bank to
       leave
     - 516
     - ``load_shadow_wait``, ``load_shadow_2``, ``load_ctrl_bits``
   * - ``oph_cover_engine.c_parity_bank1``
     - A parity error reported in a walk of bank 1
     - 23
     - ``engine_parity32``, ``engine_parity``, ``engine_banks32``

The equal-feature cover follows each level read three cycles to its compare
stage. The delay was checked against the reference model's count in
``engine_threshold_equal``, which reports 43,388 node decisions on an equal
feature. Counted per level and lane with the three-cycle delay, a check build
found the same 43,388, and two or four cycles gave other counts.

``c_all_invalid`` counts exactly the 200 all-invalid events of
``engine_all_invalid``.

Run time
--------

On eight cores that other jobs shared, ``make coverage`` took 313 s. The
top-level model took 274 s to build, and its 44 tests and the merge then took
about 40 s. The seven unit models and their 44 tests ran while it compiled.

.. list-table:: CI steps of one run of ``.ci/run`` from a fresh clone
   :header-rows: 1

   * - Step
     - Time
   * - ``make lint``
     - 111 s
   * - ``make test``
     - 185 s
   * - ``make elab``
     - 1 s
   * - ``make mutants``
     - 555 s
   * - ``make formal``
     - 105 s
   * - ``make coverage``
     - 307 s

The whole run, Python packages included, took 1,266 s (21 minutes) on eight
cores, with an empty ``HOME``.

Building the 2-lane top-level model needs about 5.9 GB of memory at the peak
of the C++ compile, most of it for the testbench. The RTL at 2 lanes is a small
part of the model. To repeat the lane count comparison above, run:

.. code-block:: shell

   make coverage COVERAGE_LANES=top:2,1,5,17,32 COVERAGE_JOBS=2

It took 18 minutes. Two jobs keep the top-level builds within 24 GB, and four
at once exceeded it.

Known issues
------------

- Four counter clear points (overrun, rejected, framing and record dropped),
  the counter limit points and the parity log race points are hit only by
  ``counter_limits``, ``perr_both`` and ``perr_clear_race``. If one of those
  tests stops reaching its case, ``make coverage`` fails on these points.
- ``c_write_held`` and ``c_write_held_swap`` are hit only by
  ``swap_write_hold``, and ``c_write_held_swap`` in a single cycle. A change to
  the timing of that test can leave the second point unhit.
