Design review
=============

The architecture was reviewed before design work against the requirements
alone. Reviewers worked concrete cases through the plan, recomputed its
budgets and reported faults they could show with a failing case. The table
keeps each finding, its fix and the test or run that covers it. A test name is
a ``make test TEST=name`` target.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - The first slot of an event loaded only its own class's accumulator.
       The next event on the same engine follows with no idle cycle, so the
       other seven classes kept the previous event's sums.
     - high
     - The first slot starts a new sum in all eight accumulators and clears
       the event's parity flag.
     - ``engine_back_to_back``, ``full_rate_ci``
   * - DR2
     - A load waited for an event in progress. A short event without
       ``TLAST`` followed by silence, or a long ``TVALID`` gap, held the load
       forever or far past the load time target.
     - high
     - A start closes the ingest at once. Every event not yet accepted at its
       eighth beat is rejected, and the loader waits on the ingest's
       registered closed flag and then on the accepted events draining.
     - ``load_drain``, ``load_drain_2``
   * - DR3
     - Levels 0 to 3 of every lane in flops cost 369,000 flops at full size.
     - high
     - Levels 2 and 3 map to ``fakeram7_64x25`` macros (model RAM flop limit
       1,024 bits).
     - ``make synth`` reports cells, flops and macros
   * - DR4
     - The parity log needs the full sequence number of the failing event,
       but the engine carried only a short tag.
     - medium
     - Each engine's control pipeline carries the full 32-bit sequence
       number.
     - ``parity``, ``engine_parity``
   * - DR5
     - With zero bias, full-scale leaves cannot reach the score rails, so a
       missing or wrapping clamp would pass the corner test.
     - medium
     - The bias add is 30 bits wide, and the corner tests set the bias to
       either rail.
     - ``corners``, ``engine_saturate``
   * - DR6
     - A load address that is not 256-byte aligned made bursts cross 4 KB.
     - low
     - A misaligned start is refused with ``MISALIGNED`` and issues no read.
     - ``load_errors``, ``load_misaligned``
   * - DR7
     - No single register-file macro held the record FIFO.
     - low
     - Two ``fakeregfile_128x64`` side by side, 128 beats, 42 records.
     - ``rec_backpressure``
   * - R1
     - After a reload, the decision registers (``THRESH``, ``CLASS_EN``,
       ``CODE``) are live registers outside the image. The ingest reopened by
       itself at ``LOAD_DONE``, so events scored by the new trees were
       compared with the old thresholds until the host finished writing them.
     - high
     - ``CTRL.HOLD`` rejects every event until software clears it. Software
       sets it before the start, writes the decision registers during the
       load and clears it after ``LOAD_DONE`` (Recipe change in the interface
       specification).
     - ``hold``
