Formal proofs
=============

The formal run proves, with SymbiYosys, the properties of the block that random
simulation is least likely to break: the order of events through the metadata
queue and the record FIFO, that no event or record is lost or duplicated, that
the loader owns the model memories only while the pipeline is drained, and
that each handshake makes progress within a fixed number of cycles. Every
proved property is written twice. The proof reads a one-expression form, with
helper registers in the wrapper where the property needs history, and the
simulator runs the same property as concurrent SVA under random stimulus that
keeps to the same assumptions.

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
under a minute on three cores.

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
concurrent SVA, and ``dv/formal/oph_tb_formal.sv`` drives it at random for
60,000 cycles with a reset in mid-traffic. That testbench also requires a
minimum count of each checked event and prints ``TEST PASSED``. The units'
own assertions are active in these runs as well.

The strengthening assertions and the queue checks read registers inside the
unit by hierarchical name. The storage arrays of ``oph_fifo`` are read through
``oph_formal_storage``, which is bound into every ``oph_fifo`` and flattens the
array, because the proof front end cannot read an array by hierarchical name.
The proofs read the RTL with ``SYNTHESIS`` defined, which leaves out the units'
own concurrent assertions, and they use a two-state copy of the record
register file (``oph_formal_regfile.sv``), because the simulation model of
that macro checks its enables for unknown values. The strengthening
assertions are proved like the others, so none of them is assumed.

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
       Each engine returns exactly one result, ``ENGINE_STAGES`` (56) cycles
       after the push of its event, with that event's sequence number.
   * - ``oph_ingest``
     - None. The stream, the flags and the load request are free.
   * - ``oph_decide``
     - None.
   * - ``oph_rec``
     - Decisions are at least 8 cycles apart. The sink is free.
   * - ``oph_csr``
     - ``i_load_done`` and ``i_load_error`` are never high together. All other
       inputs, the AXI4-Lite master included, are free.
   * - ``oph_load``
     - The ingest closes one cycle after the load request, as ``oph_ingest``
       does. Once the pipeline has been idle behind the closed ingest it stays
       idle. DRAM returns beats only for requested bursts, with ``RLAST`` on the
       16th beat. Both engines end their readback in the same cycle.

Properties and results
----------------------

All proofs are full proofs by k-induction (``mode prove``). The depth column
gives the induction length, which is also the depth of the base case. Every
property below was proved, and every cover statement was reached, with the RTL
as committed.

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
     - Every pushed event leaves as a merged event exactly 57 cycles later.
     - 3
     - proved
   * - ``oph_ingest``
     - ``outcome_owed_p``, ``outcome_one_p``, ``outcome_by_last_p``
     - Every TLAST-delimited packet gets exactly one outcome (accepted,
       overrun, rejected or framing), by the cycle after its last beat.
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
       any cycle from its first beat to its last, or if ``i_model_valid`` was
       low at its first beat.
     - 4
     - proved
   * - ``oph_ingest``
     - ``start_seq_p``
     - A start follows a last beat, comes with the metadata push and the
       accepted count, and numbers events 0, 1, 2 and so on.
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
       region, scores and parity flag.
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
     - 4
     - proved
   * - ``oph_csr``
     - ``b_held_p``, ``r_held_p``
     - BVALID with BRESP, and RVALID with RDATA and RRESP, hold until taken.
     - 4
     - proved
   * - ``oph_csr``
     - ``reset_quiet_p``
     - In the cycle after a reset cycle every ready and valid is low.
     - 4
     - proved
   * - ``oph_csr``
     - ``read_latency_p``, ``write_latency_p``
     - A read is answered 3 cycles after its address is taken. A complete
       write with no response pending is answered in the next cycle.
     - 4
     - proved
   * - ``oph_csr``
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
     - ``request_p``, ``one_end_p``, ``load_end_p``
     - The load request covers the whole load, and every start gets exactly
       one end pulse (done or error, never both).
     - 6
     - proved
   * - ``oph_load``
     - ``ar_held_p``, ``outstanding_p``
     - ARVALID and ARADDR hold until taken, and at most 32 bursts are
       outstanding.
     - 6
     - proved

Cover statements
----------------

Each ``.sby`` file has a ``cover`` task that must reach every cover statement
of its wrapper. Reaching them shows that the assumptions leave the checked
events possible. The second merged event is reached at step 67, a load that
ends in error after fetching at step 41, and the others within 20 steps.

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
* The engines are modelled by their fixed latency only. Scores, the argmax of
  ``oph_decide``, the CRC and the image parse are checked by the simulation
  tests against the reference model.
* Progress of a whole load depends on DRAM and takes thousands of cycles, so
  only the bounds on each handshake are proved. A successful load with its
  readback is not reached in the proofs or in ``formal_load``, which ends
  loads on CRC, header and read errors.
