Coverage
========

Line and branch coverage of the RTL is measured by running the CI tests of
``dv/tests.list`` in Verilator, because the simulator that runs ``make test``
counts no coverage. The same testbenches, generator inputs and plusargs are
used, so a test sees the same stimulus in both. The requirement is 90% of the
lines and 90% of the branches of the RTL, with every exclusion given a reason.

Running
-------

Run the measurement with:

.. code-block:: shell

   make coverage

The target builds one Verilator model for each bench and lane count that the
CI tests use (``--binary --timing --assert --coverage-line --coverage-user``,
with the bench's C files and ``-GNUM_LANES``), runs every CI test in its model
with ``+TEST``, ``+SEED`` and ``+DIR`` as ``make test`` does, and merges the
data. A test passes when the model exits with 0 and its log holds
``TEST PASSED`` and no ``TEST FAILED``. The target fails when a model does not
build, a test fails, a waiver no longer matches the source, or the line or
branch total is below 90%.

.. list-table:: Make variables
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SEED``
     - 1
     - Seed of every test, as in ``make test``
   * - ``COVERAGE_JOBS``
     - 3
     - Builds or tests run at a time

The models are compiled at ``-O0``, because the top-level testbench turns into
one very large C++ function that takes far longer to compile with optimization
than the tests take to run. Converting a top-level model needs about 14 GB of
memory, so top-level models are built one at a time. A full run over the 55
tests took about 35 minutes on a shared machine, of which the five top-level
models took 24.

.. list-table:: Results in ``build/coverage``
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - lines and branches hit per RTL file and in total, and the waived points
   * - ``missed.txt``
     - every line and branch not hit, with its source text
   * - ``annotate/``
     - the RTL annotated with counts (``verilator_coverage --annotate``)
   * - ``coverage.dat``, ``coverage.info``
     - the merged data, also as an LCOV trace
   * - ``model/BENCH_LANES/``
     - the models and their build logs
   * - ``run/BENCH/TEST_SEED/``
     - the inputs, log and data of each test

What is counted
---------------

Only ``rtl/*.sv`` is reported. The testbenches are compiled with coverage off,
and the macro simulation models of ``rtl/macros`` are not reported. A line is
a statement line of a procedural block or function, and it is hit when any
point that spans it was counted. A branch is one arm of an ``if`` or of a
conditional operator. Case items are counted as lines. Points of one source
line are added up over every instance and every model. Continuous assignments
carry no points, so ``oph_top.sv`` and ``oph_pkg.sv``, which hold none of the
above, do not appear in the table.

Results
-------

These figures were measured by ``make coverage`` with seed 1 over 55 CI tests
of the engine, loader and top-level testbenches.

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
such an arm reads as missed even when it runs. This is the case for line 43
and 44 of ``oph_decide.sv`` (the higher class wins the argmax) and for the case
items at lines 151 to 154 of ``oph_ram_sp.sv`` (the backdoor read, which every
parity test runs through ``backdoor_flip``). These points are left in the
figures as missed and are not waived.

Exclusions
----------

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

Concurrent assertions and elaboration ``$error`` blocks carry no coverage
points, so they need no waiver.

Cover points
------------

The test plan's corner cases are not yet written as ``cover property``
statements. Until they are, the logs of the coverage run show which of them the
CI tests reach.

.. list-table:: Cover points in the logs of the coverage run
   :header-rows: 1

   * - Cover point
     - Test
     - Seen in the log
   * - Feature equal to a threshold
     - ``engine_threshold_equal``
     - 43,388 of 89,600 node decisions on an equal feature
   * - Event with every feature invalid
     - ``engine_all_invalid``
     - 200 such events streamed and checked
   * - Leaves at full scale, score saturated at the upper and lower rails,
       bias at either rail
     - ``engine_saturate``, ``engine_saturate32``, ``corners``
     - phases "upper rail edge", "lower rail edge" and "bias at the rail" run
       and checked. The log gives no count of clamped scores
   * - Every event outcome
     - ``outcomes``, ``stress``
     - accepted 114, overrun 130, rejected 430 and framing 90 in one run
   * - Trigger pass and fail
     - ``corners``
     - variants with 800 of 800 and 0 of 800 events passing
   * - Record dropped
     - ``rec_backpressure``, ``rec_fill``
     - 45 and 2 records dropped and counted
   * - Every load error code
     - ``load_*`` of the loader bench, ``load_errors``
     - codes 1 to 7 all reported (``HEADER`` to ``MISALIGNED``), and a start
       while busy ignored
   * - Parity error on a node and a leaf read
     - ``parity``, ``parity_5``, ``engine_parity``, ``engine_parity32``
     - node parity error at seq 100 and leaf parity error at seq 180 logged
   * - Load request with events in flight
     - ``load_inflight``
     - 102 events decided across the load start
   * - Reset during full-rate traffic
     - ``reset_traffic``, ``reset_short``, ``engine_reset``
     - reset during traffic, a one-cycle reset with the stream running and one
       during a load

Known issues
------------

- The registry now lists the ``formal`` bench, whose tests were not part of
  the run above. In Verilator, ``formal_load`` stops with "model write seen
  874 times, at least 1000 needed", so ``make coverage`` fails until that test
  reaches its count in Verilator too.
- A full run takes longer than the half hour that CI aims at, mostly for the
  five top-level models.
