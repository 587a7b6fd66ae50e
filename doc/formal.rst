Formal proofs
=============

The formal run proves, with SymbiYosys, the properties of the block that random
simulation is least likely to break: the order of events through the metadata
queue and the record FIFO, that no event or record is lost or duplicated, that
every event keeps its model bank from acceptance to trigger, that the loader
writes or reads back a bank only while no event of that bank is in flight,
that a swap happens exactly at the event numbered ``SWAP_SEQ``, and that each
handshake makes progress within a fixed number of cycles. Every proved property
is written twice. The proof reads a one-expression form, with helper registers
in the wrapper where the property needs history, and the simulator runs the
same property as concurrent SVA under random stimulus that keeps to the same
assumptions.

Each unit is proved at its shipped size, because its sizes come from
``oph_pkg``. ``oph_load`` and ``oph_csr`` take the reduced lane count (2),
which changes only the loader's image geometry and the lane count that
``oph_csr`` reports. ``oph_fifo`` has its own parameters and is proved at
depths 3 and 4.

Running the proofs
------------------

Run every proof and every simulation run with:

.. code-block:: shell

   make formal

The target comes from ``dv/formal/formal.mk``. It runs each unit's ``.sby``
file with all its tasks, writes each task to ``build/formal/<unit>_<task>/``,
and then runs the tests ``formal_<unit>`` through ``make test``. It fails if
any task fails, ends with an error, is left undecided or runs out of time (600
or 900 seconds per task), or if any simulation test fails. A whole run takes
about two minutes on one core. The longest tasks are the merge proof (about 35
seconds), the loader's cover task (about 25 seconds) and the bank proof (about
15 seconds).

You can run one unit's proof with ``make formal-<unit>`` (for example ``make
formal-merge``) and one simulation run with ``make test TEST=formal_merge``.
The simulation tests are also listed in ``dv/tests.list``, so they run in
every ``make test``.

How the proofs are built
------------------------

Each unit has a wrapper, ``dv/formal/oph_formal_<unit>.sv``, that instantiates
the unit, takes its inputs as free inputs, and holds the helper registers.
Under ``FORMAL`` it holds:

* the environment assumptions, and an assumption that the first cycle is a
  reset cycle,
* the checked properties, each one expression,
* strengthening assertions that tie the helper registers to the unit's own
  registers, so that k-induction closes at a short length,
* cover statements that show that the checked events can happen.

Without ``FORMAL`` the same wrapper holds the properties and assumptions as
concurrent SVA, and ``dv/formal/oph_tb_formal.sv`` drives it at random with a
reset in mid-traffic. That testbench also requires a minimum count of each
checked event and prints ``TEST PASSED``. The units' own assertions are active
in these runs as well. Every run lasts 60,000 cycles, except ``formal_banks``,
which lasts 240,000 cycles because a load at 2 lanes takes about 5,000.

The strengthening assertions and the queue checks read registers inside the
unit by hierarchical name. The storage arrays of ``oph_fifo`` are read through
``oph_formal_storage``, which is bound into every ``oph_fifo`` and flattens the
array, because the proof front end cannot read an array by hierarchical name.
The proofs read the RTL with ``SYNTHESIS`` defined, which leaves out the units'
own concurrent assertions, and they use a two-state copy of the record
register file (``oph_formal_regfile.sv``), because the simulation model of
that macro checks its enables for unknown values. The strengthening
assertions are proved like the others, so none of them is assumed.

Bank ownership bench
~~~~~~~~~~~~~~~~~~~~

The proofs of the loader and the event counter take the behaviour of the
ingest and the pipeline as assumptions. ``oph_formal_banks`` proves the three
units together. It holds
``oph_ingest``, ``oph_inflight`` and ``oph_load`` (2 lanes), connected as in
``oph_top``. The engines, the merge and the decide unit are replaced by a
delay line that carries every started event and its bank for exactly L - 1
(71) cycles from ``o_start`` to its trigger, where the event retires in
``oph_inflight``. The pipeline counts as idle for the loader exactly when the
delay line is empty. That the real units behave like the delay line follows
from the merge and decide proofs (``progress_p``, ``bank_p``, ``latency_p``,
``payload_p``) and from the assertions of ``oph_top``, which check in every
top-level test that each engine result comes ``ENGINE_STAGES`` cycles after its
start and that each trigger comes L - 1 cycles after its start with the bank of
its metadata.

The simulation run ``formal_banks`` feeds the loader complete images with a
correct header and CRC, so that most loads succeed, and gives 15 percent of
loads a header, CRC, read or readback fault. It arms swaps to the loaded
inactive bank up to 20 events ahead and, after most swaps, starts a background
load of the old bank within 40 cycles, while the old bank's events are still
in flight.

Environment
-----------

Every assumption follows a rule of the Ophiuroid-BDT interface specification or
of the unit interfaces document.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assumptions
   * - ``oph_fifo``
     - No push while full and no pop while empty, as the merge uses it.
   * - ``oph_merge``
     - Metadata pushes are at least 8 cycles apart, with consecutive sequence
       numbers from 0 and the engine equal to bit 0 of the sequence number.
       Each engine returns exactly one result, ``ENGINE_STAGES`` (64) cycles
       after the push of its event, with that event's sequence number and
       bank.
   * - ``oph_ingest``
     - A ``SWAP_SEQ`` write never pulses in the cycle of an arm or a cancel.
       The stream, the flags, the bank validity, the load signals and the
       other swap requests are free, and an arm and a cancel can pulse
       together.
   * - ``oph_decide``
     - None. The decision registers of both banks are free and can change in
       any cycle.
   * - ``oph_rec``
     - Decisions are at least 8 cycles apart. The sink is free.
   * - ``oph_csr``
     - ``i_load_done`` and ``i_load_error`` are never high together. All other
       inputs, the AXI4-Lite master, the busy banks and the swap state
       included, are free.
   * - ``oph_load``
     - The ingest closes one cycle after the load request, as ``oph_ingest``
       does. Once the pipeline has been idle behind the closed ingest it stays
       idle. Once the target bank of a background load has been seen free of
       events it stays free until the load ends. DRAM returns beats only for
       requested bursts, with ``RLAST`` on the 16th beat. Both engines end
       their readback in the same cycle.
   * - ``oph_inflight``
     - Metadata pushes are at least 8 cycles apart. The wrapper retires each
       event L - 1 cycles after its push, with its bank.
   * - ``oph_formal_banks``
     - The ``SWAP_SEQ`` rule of ``oph_ingest`` and the DRAM rules of
       ``oph_load``. Both engines end their readback in the same cycle, and
       only between ``o_readback_start`` and that end. The stream, ``CTRL.HOLD``,
       the swap requests and the load starts of either kind, at any address,
       are otherwise free.

Several of these assumptions are proved elsewhere. The ingest's ``SWAP_SEQ``
rule follows from ``command_p`` of ``oph_csr``, which sends at most one request
per write response and never two in consecutive cycles. The loader's
assumptions on the idle pipeline and the quiet bank are proved as
``idle_kept_p`` and ``quiet_kept_p`` in ``oph_formal_banks``. The merge's
assumptions on the timing and bank of engine results are checked in simulation
by the assertions of
``oph_top`` and by the merge's own assertion that a result carries the bank of
the event at the head of the queue.

Properties and results
----------------------

All proofs are full proofs by k-induction (``mode prove``), and none is
bounded. The depth column gives the induction length, which is also the depth
of the base case. Every property below was proved, and every cover statement
was reached, with the RTL as committed.

``oph_formal_banks`` needs an induction length of 10. The spacing of starts
then follows from the ingest's beat counting inside the window, which holds a
whole event of eight beats and its start. At 9 and below the induction fails
on ``flight_spacing_p``, because the window can begin inside an event whose
earlier beats it does not see.

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - Statement
     - Depth
     - Result
   * - ``oph_fifo``
     - ``watch_order_p``
     - A watched entry leaves at exactly its turn and carries the data it was
       pushed with (no entry lost, duplicated or reordered).
     - 4
     - proved, depths 3 and 4
   * - ``oph_fifo``
     - ``empty_p``, ``full_p``
     - The flags match the count of an ideal queue.
     - 4
     - proved, depths 3 and 4
   * - ``oph_merge``
     - ``no_overflow_p``
     - The metadata queue is never full when a push arrives.
     - 3
     - proved
   * - ``oph_merge``
     - ``result_queued_p``
     - Every result finds an event at the head of the queue.
     - 3
     - proved
   * - ``oph_merge``
     - ``one_event_p``
     - Each result gives exactly one merged event, ``MERGE_STAGES`` later.
     - 3
     - proved
   * - ``oph_merge``
     - ``order_p``
     - The k-th merged event carries sequence number k, its engine, and the
       scores and parity flag of its own result.
     - 3
     - proved
   * - ``oph_merge``
     - ``progress_p``
     - Every pushed event leaves as a merged event exactly 65 cycles later.
     - 3
     - proved
   * - ``oph_merge``
     - ``bank_p``, ``result_bank_p``
     - A merged event carries the bank of its push, and the queue head has the
       bank of the result that meets it.
     - 3
     - proved
   * - ``oph_ingest``
     - ``outcome_owed_p``, ``outcome_one_p``, ``outcome_by_last_p``
     - Every TLAST-delimited packet gets exactly one outcome (accepted,
       overrun, rejected or framing), by the cycle after its last beat.
     - 4
     - proved
   * - ``oph_ingest``
     - ``outcome_ref_p``
     - Each outcome is the one that a reference model of the specification
       gives, including the rejection of an event whose bank is not valid at
       its deciding beat.
     - 4
     - proved
   * - ``oph_ingest``
     - ``start_onehot_p``, ``start_alternate_p``
     - A start goes to one engine, and starts alternate between engines,
       engine 0 first after reset.
     - 4
     - proved
   * - ``oph_ingest``
     - ``start_spacing_p``
     - Two starts are at least 8 cycles apart.
     - 4
     - proved
   * - ``oph_ingest``
     - ``start_open_p``
     - No event is started if ``i_hold`` or ``i_load_request`` was high in
       any cycle from its first beat to its last, or while ``o_closed`` is
       high.
     - 4
     - proved
   * - ``oph_ingest``
     - ``start_seq_p``
     - A start follows a last beat, comes with the metadata push and the
       accepted count, and numbers events 0, 1, 2 and so on.
     - 4
     - proved
   * - ``oph_ingest``
     - ``start_bank_p``
     - The start and the metadata carry the bank that the event would use at
       its deciding beat, which is the new bank for the swapping event.
     - 4
     - proved
   * - ``oph_ingest``
     - ``swap_state_p``
     - ``ACTIVE_BANK``, the armed flag, ``SWAP_SEQ`` and ``NEXT_SEQ`` follow the
       reference model in every cycle.
     - 4
     - proved
   * - ``oph_ingest``
     - ``swap_exact_p``
     - A swap happens exactly when the accepted event's sequence number equals
       the armed ``SWAP_SEQ``. ``ACTIVE_BANK`` changes only then, and the done
       pulse carries that sequence number.
     - 4
     - proved
   * - ``oph_ingest``
     - ``refused_p``, ``refused_quiet_p``
     - A request is refused exactly when the specification says so, and a
       refused request changes nothing but the refusal.
     - 4
     - proved
   * - ``oph_decide``
     - ``latency_p``
     - Every merged event gives exactly one decision at the trigger,
       ``DECIDE_STAGES`` (6) cycles later, and no decision comes otherwise.
     - 8
     - proved
   * - ``oph_decide``
     - ``payload_p``
     - The decision carries its own event's sequence number, coordinate,
       region, bank, scores and parity flag.
     - 8
     - proved
   * - ``oph_decide``
     - ``verdict_p``
     - The class, score, pass flag and code are those that an independent
       argmax gives from the enables, thresholds and codes of the event's own
       bank and region, all taken in the cycle the event entered.
     - 8
     - proved
   * - ``oph_decide``
     - ``idle_p``
     - ``o_idle`` is 1 exactly when no event is in the unit.
     - 8
     - proved
   * - ``oph_rec``
     - ``admit_p``, ``drop_only_decision_p``
     - A decision is written exactly when all 3 beats fit, and is otherwise
       dropped and counted.
     - 6
     - proved
   * - ``oph_rec``
     - ``occupancy_p``, ``take_held_p``
     - The FIFO holds 0 to 128 beats, and only admitted beats are offered.
     - 6
     - proved
   * - ``oph_rec``
     - ``whole_records_p``, ``tlast_p``, ``sent_p``
     - The FIFO always holds whole records plus the rest of the record being
       sent, TLAST marks every third beat, and each record sent is counted
       once.
     - 6
     - proved
   * - ``oph_rec``
     - ``stable_p``
     - TVALID, TDATA and TLAST hold while the sink stalls.
     - 6
     - proved
   * - ``oph_rec``
     - ``progress_p``
     - A held beat reaches TVALID within 2 cycles.
     - 6
     - proved
   * - ``oph_csr``
     - ``b_request_p``, ``write_open_p``, ``r_request_p``, ``read_open_p``
     - Every response answers a request. At most two addresses and two data
       beats are open, and one read.
     - 6
     - proved
   * - ``oph_csr``
     - ``b_held_p``, ``r_held_p``
     - BVALID with BRESP, and RVALID with RDATA and RRESP, hold until taken.
     - 6
     - proved
   * - ``oph_csr``
     - ``reset_quiet_p``
     - In the cycle after a reset cycle every ready and valid is low.
     - 6
     - proved
   * - ``oph_csr``
     - ``read_latency_p``, ``write_latency_p``
     - A read is answered 3 cycles after its address is taken. A complete
       write that is not held is answered in the next cycle.
     - 6
     - proved
   * - ``oph_csr``
     - ``write_hold_p``, ``bank_kept_p``
     - A write to a decision register of bank b completes only when b has no
       event in flight, or b is active and no swap for ``NEXT_SEQ`` is armed or
       being checked. Otherwise the decision registers of b never change.
     - 6
     - proved
   * - ``oph_csr``
     - ``command_p``, ``request_match_p``
     - A load start, a ``SWAP_SEQ`` write, an arm and a cancel pulse only in the
       cycle a write's BVALID rises, one at a time, never in consecutive
       cycles, and each matches the register and bits of its write.
     - 6
     - proved
   * - ``oph_csr``
     - ``load_both_p``, ``swap_both_p``
     - A ``LOAD_CTRL`` write with ``START`` and ``SHADOW`` both set starts
       nothing and shows ``START_IGNORED`` 2 cycles after its BVALID. A
       ``SWAP_CTRL`` write with ``ARM`` and ``CANCEL`` both set sends neither and
       sets ``SWAP_STATUS.REFUSED`` and the ``SWAP_ERR`` cause 3 cycles after.
     - ``count_hold_p``, ``count_step_p``
     - Each of the seven counters keeps its value without an increment and
       steps by one with an increment below all ones.
     - 4
     - proved
   * - ``oph_csr``
     - ``count_limit_p``
     - At all ones an increment leaves ``ACCEPTED`` and ``REC_SENT`` at 0 and
       every other counter at all ones.
     - 4
     - proved
   * - ``oph_csr``
     - ``count_clear_p``
     - A ``COUNT_CLEAR`` write leaves each counter it names at 0, or at 1 when
       an increment reaches the counter at the same edge, in the first cycle
       of the write's response, from any value up to all ones.
     - 4
     - proved
   * - ``oph_load``
     - ``ownership_p``
     - The model memories are cleared, written and read back only while the
       load request is high, after the pipeline was idle behind the closed
       ingest, and with the model marked invalid.
     - 6
     - proved
   * - ``oph_load``
     - ``ownership_p``
     - The target bank is cleared, written and read back only with its
       ``BANK_VALID`` at 0, for a direct load after the pipeline was idle
       behind the closed ingest, and for a background load once the bank was
       free of events, with the ingest open.
     - 6
     - proved
   * - ``oph_load``
     - ``request_p``
     - A direct load keeps the load request high for its whole span, and a
       background load never raises it.
     - 6
     - proved
   * - ``oph_load``
     - ``armed_start_p``
     - A start is never taken while a swap is armed.
     - 6
     - proved
   * - ``oph_load``
     - ``bank_valid_p``
     - ``BANK_VALID`` of the target bank is 0 while a load of that bank waits
       for the bank, fetches or reads back, and a ``BANK_VALID`` bit rises only
       with ``o_done`` of a load of that bank.
     - 6
     - proved
   * - ``oph_load``
     - ``one_end_p``, ``load_end_p``
     - Every start gets exactly one end pulse (done or error, never both).
     - 6
     - proved
   * - ``oph_load``
     - ``ar_held_p``, ``outstanding_p``
     - ARVALID and ARADDR hold until taken, and at most 32 bursts are
       outstanding.
     - 6
     - proved
   * - ``oph_inflight``
     - ``busy_p``
     - ``o_bank_busy`` of a bank is 1 exactly while an event of that bank is
       in flight, from its push to its trigger cycle.
     - 3
     - proved
   * - ``oph_inflight``
     - ``count_p``, ``no_wrap_p``
     - Each bank's count equals its number of events in flight, and never
       wraps in either direction.
     - 3
     - proved
   * - ``oph_formal_banks``
     - ``owner_p``, ``owner_count_p``, ``owner_flight_p``
     - While the loader clears, writes or reads back a bank, ``o_bank_busy``
       of that bank is 0, its count is 0, and no started event of that bank is
       between its start and its trigger.
     - 10
     - proved
   * - ``oph_formal_banks``
     - ``load_kind_p``
     - While a load runs no swap is armed. A background load targets the
       inactive bank and leaves the ingest open, and a direct load targets the
       active bank and closes the ingest.
     - 10
     - proved
   * - ``oph_formal_banks``
     - ``idle_kept_p``, ``quiet_kept_p``
     - The pipeline stays idle once drained behind the closed ingest, and the
       target bank of a background load stays free of events once seen free.
     - 10
     - proved

The bank ownership proof covers every order of loads, swaps, arms, cancels and
events that the assumptions allow, among them a background load of the old
bank that starts right after a swap.

Cover statements
----------------

Each ``.sby`` file has a ``cover`` task that must reach every cover statement
of its wrapper, within a bounded depth. Reaching them shows that the
assumptions leave the checked events possible. The merge cover task searches
to depth 80 because ``ENGINE_STAGES`` is 64, and reaches the second merged
event at step 75. Both banks busy at once is reached at
step 73 and a bank going idle again at step 74 (depth 90). A load that ends in
error after fetching is reached at step 40 (depth 48). The others are reached
within 20 steps, among them a swap at step 19 and the ``oph_formal_banks``
writes of a direct and a background load at steps 11 and 10.

Limits
------

These points are not covered by the proofs:

* A counter needs 2^32 increments to reach all ones, so no cover statement
  reaches the limit. The induction proves the limit from any state, the cover
  task reaches a clear with an increment in its cycle, and in ``formal_csr``
  the wrapper sets each counter near all ones through the simulator's force
  and release. That run requires at least 1,000 increments at the limit and 5
  clears with an increment at the limit, and its checks skip the edge after
  each such deposit.
* The record FIFO's data is not followed through the register file. The
  proofs show that the output holds while stalled and that only whole records
  leave, and the top-level tests check the record contents.
* A record drop needs about 350 cycles of a stalled sink to fill the FIFO, so
  no cover statement reaches it. The simulation run ``formal_rec`` requires at
  least 10 drops.
* The engines are modelled by their fixed latency only. Scores, the CRC and
  the image parse are checked by the simulation tests against the reference
  model.
* Progress of a whole load depends on DRAM and takes thousands of cycles, so
  only the bounds on each handshake are proved. No event is accepted until a
  load of 4,096 beats succeeds, so no cover task reaches an accepted event in
  ``oph_formal_banks``, a successful load or a readback. The induction covers
  those states, and the simulation run ``formal_banks`` reaches them. It
  requires at least 20 successful loads, 10 swaps, 5 background loads that
  waited for events of their bank, 3 direct loads that drained events, and
  300 readback cycles with events of the other bank in flight.
