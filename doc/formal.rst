Formal proofs
=============

The formal run proves, with SymbiYosys, the properties of the block that random
simulation is least likely to break: the order of events through the metadata
queue and the record FIFO, that no event or record is lost or duplicated, that
every event keeps its model bank from acceptance to trigger, that the loader
writes or reads back a bank only while no event of that bank is in flight,
that a swap happens exactly at the event numbered ``SWAP_SEQ``, that the
scrubber never takes a model memory from the walk or touches a bank under load,
that a lane writes back only the corrected words of its own sweep reads, that
the trigger limits follow the token buckets of the specification, that the
second channel's two beats of an event never come from the main stream, and
that each handshake makes progress within a fixed number of cycles. Every
proved property
is written twice. The proof reads a one-expression form, with helper registers
in the wrapper where the property needs history, and the simulator runs the
same property as concurrent SVA under random stimulus that keeps to the same
assumptions.

Each unit is proved at its shipped size, because its sizes come from
``oph_pkg``. ``oph_load`` and ``oph_csr`` take the reduced lane count (2),
which changes only the loader's image geometry and the lane count that
``oph_csr`` reports. ``oph_pair`` is proved with 4 record entries instead of
32. ``oph_fifo`` has its own parameters and is proved at
depths 3 and 4, and at depth 3 with 34-bit entries, which reads its head
through copies of the read pointer as the write-back queues do. The scrubber is proved at its shipped size and, in two more
tasks, with a sweep of 24 positions and other result and busy latencies. The
write-back proof holds one lane and its leaf at full size, with every model RAM
cut so that each read returns a free word.

Running the proofs
------------------

Run every proof and every simulation run with:

.. code-block:: shell

   make formal

The target comes from ``dv/formal/formal.mk``. It runs each unit's ``.sby``
file with all its tasks, writes each task to ``build/formal/<unit>_<task>/``,
and then runs the tests ``formal_<unit>`` through ``make test``. It fails if
any task fails, ends with an error, is left undecided or runs out of time (600
or 900 seconds per task), or if any simulation test fails.

The table gives the wall time of each unit's tasks, added up, and of its
longest task, from the logs of one run of ``make -k -j2 formal`` of version
1.6. All 44 tasks passed, and so did every simulation test. The run took
1,063 s on the 8-core machine, which other jobs shared at a load average of 17
to 30, so these times are two to three times those of a quiet machine. The
merge proof took 325 s here and 124 s when it ran alone. The limit of a task is
wall time, so a starved task can run out of time without a fault. In an earlier
attempt at a load average near 49, ``csr`` task ``prove_logs`` and ``merge``
task ``cover`` did so at 900 s, with only 106 s of process time for the first.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tasks
     - Limit per task
     - Wall time, all tasks (longest task)
     - Result
   * - ``fifo``
     - 4
     - 600 s
     - 5 s (2 s)
     - all passed
   * - ``merge``
     - 2
     - 900 s
     - 513 s (325 s)
     - all passed
   * - ``ingest``
     - 2
     - 600 s
     - 17 s (14 s)
     - all passed
   * - ``decide``
     - 2
     - 600 s
     - 24 s (17 s)
     - all passed
   * - ``rec``
     - 2
     - 900 s
     - 6 s (4 s)
     - all passed
   * - ``csr``
     - 14
     - 900 s
     - 666 s (161 s)
     - all passed
   * - ``load``
     - 2
     - 900 s
     - 303 s (295 s)
     - all passed
   * - ``inflight``
     - 2
     - 600 s
     - 47 s (41 s)
     - all passed
   * - ``banks``
     - 2
     - 900 s
     - 47 s (40 s)
     - all passed
   * - ``scrub``
     - 4
     - 600 s
     - 21 s (10 s)
     - all passed
   * - ``writeback``
     - 4
     - 900 s
     - 155 s (55 s)
     - all passed
   * - ``hist``
     - 1
     - 900 s
     - 10 s (10 s)
     - passed
   * - ``limit``
     - 2
     - 900 s
     - 34 s (30 s)
     - all passed
   * - ``pair``
     - 1
     - 900 s
     - 40 s (40 s)
     - passed

The register block's proof was one bench of all its register modules, which
took 652 s of its 900 s limit on a loaded machine. It is now one wrapper whose
fourteen tasks each turn on one property group (bus, control with the fences,
decision registers, counters, logs, scrub, limits), prove and cover, so that
each task holds the state of its own group only.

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

A fence refusal comes at random in 2 percent of the cycles of ``formal_csr``,
so it meets a committing clear of ``FENCE_STATUS.REFUSED`` only about once a
run. The testbench therefore also refuses a fence at every other such clear, in
the cycle the clear commits, and the run requires at least 5 of these cycles.
The rule takes no random draw, so the other inputs keep their random streams.

The strengthening assertions and the queue checks read registers inside the
unit by hierarchical name. The storage arrays of ``oph_fifo`` are read through
``oph_formal_storage``, which is bound into every ``oph_fifo`` and flattens the
array, because the proof front end cannot read an array by hierarchical name.
The proofs read the RTL with ``SYNTHESIS`` defined, which leaves out the units'
own concurrent assertions, and they use a two-state copy of the record
register file (``oph_formal_regfile.sv``), because the simulation model of
that macro checks its enables for unknown values. The strengthening
assertions are proved like the others, so none of them is assumed.
``oph_csr_bus`` and ``oph_crc32`` keep registered copies of an enable or
pointer to bound its fan-out, and each asserts under ``FORMAL`` that every copy
equals its original, so the proofs of the register block and the loader prove
that as well. ``oph_fifo`` reads a head word wider than 16 bits through
``oph_slice_mux``, which keeps one copy of the read pointer per 16 bits. The
FIFO holds no proof assertion on that child's register. Each wrapper that holds
such a FIFO ties the copies to the read pointer among its strengthening
assertions instead: ``select_copies_p`` of ``oph_formal_fifo`` (34-bit task
only), ``queue_select_p`` of ``oph_formal_merge`` and ``queue_select_s`` of
``oph_formal_writeback``. Without the tie the FIFO's ``head_word_p`` fails the
induction step in the merge and write-back proofs.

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

Scrubber and lane write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scrub requirements are proved in two parts that meet at the lane's inputs.
``oph_formal_scrub`` holds ``oph_scrub`` at 2 lanes and proves the scrubber's
side: which commands it issues, when, to which bank, and that it moves on. Its
tasks are ``prove_full`` at the shipped size, ``prove_busy`` with 24 positions
(20 with a node word), a result latency of 3 and a busy latency of 5,
``prove_result`` with latencies of 6 and 2, and ``cover_busy``. Its simulation
run ``formal_scrub`` is a test of the scrubber's own testbench (``dv/scrub``),
in which a lane model answers every read, for 150,000 cycles of random walk
load, claims, injections and cancels.

``oph_formal_writeback`` proves the lane's side. It holds ``oph_lane`` and
``oph_leaf`` as lane 0, connected as in the engine. The ``.sby`` file carries a
black-box ``oph_ram_sp`` that ``cutpoint`` turns into free outputs, so that
every read of each of the 16 model RAMs (7 node levels and the leaf, in two
banks) returns any word. The wrapper decodes the command of every RAM from the
inputs, follows each sweep read to the word that its RAM returns two cycles
later, and decodes that word with a decoder of its own, written from the check
bit table of the interface specification (section Error correction and
scrub). A word with a CE enters a reference
queue of ``WRITEBACK_DEPTH`` (2) entries per bank, one for node words and one
for leaf words, unless that queue is full, and a flush empties it. An entry
leaves the reference queue in the cycle of its write at the RAM port. The
properties compare every RAM port with the commands and with the head of the
reference queue. The strengthening assertions tie the count, pointers and
entries of the units' queues, and their sweep pipelines, to the reference.
The tasks ``prove_node0``, ``prove_node1`` and ``prove_leaf`` each keep the
assertions of one bank's node memories or of the leaf memories (``chformal``
removes the others), and ``cover`` reaches the cover statements.

The simulation run ``formal_writeback`` uses the real RAM wrappers and macro
models. It fills both banks with loads, reads every memory once, and then runs
walk reads in phases of 0, 30, 70 and 100 percent, claims of a bank with a
flush and loads of that bank, injections of one bit (a CE) or two bits (a UE)
into lane 0 (5 percent go to lane 1), sweep reads aimed mostly at the injected
words, and a flush now and then. It requires at least 20,000 walk reads, 200
node and 200 leaf write-backs, 20 CEs that find their queue full, 10 flushes
with write-backs queued, 50 cycles in which a walk read holds a queued
write-back, and 50 UEs found by a sweep read.

Together the two proofs give the scrub requirements. The walk is never refused
or delayed by the scrubber, because the scrubber never sends a command to a RAM
that the walk uses in that cycle (``read_walk_p``, ``inject_target_p``), and a
lane gives a RAM to the walk whenever the walk asks (``node_walk_p``,
``leaf_walk_p``). No scrub or injection write reaches a bank that is invalid or
under load, because the scrubber sends no read or injection to such a bank,
flushes a claimed bank only after its last command has come back, and releases
it only after the flush has reached the lanes (``read_bank_p``, ``flush_p``,
``released_p``), a lane writes back nothing of a flushed bank until a new
sweep read finds a CE (``node_flush_p``, ``leaf_flush_p``), and the loader
writes nothing before the release (``release_p`` of ``oph_load``). A
write-back goes only to the address that a sweep read found with a CE, carries
the corrected word, and follows the order of the reads (``node_writeback_p``,
``leaf_writeback_p``). The scrubber moves on within its interval plus one cycle
while its memories are free (``progress_p``), and a lane writes its queue head
in the first free cycle of the memory (``node_progress_p``,
``leaf_progress_p``). In simulation the engine's own assertions check the step
between the two proofs: its walk busy mask matches the walk commands that enter
the distribution tree with the scrubber's commands, and no scrub or injection
command reaches a bank under load.

Fencing and histograms
~~~~~~~~~~~~~~~~~~~~~~

``oph_formal_ingest`` proves the fence arbiter against an independent
reference of the specification's order (engine 0's automatic request, engine
1's, then the software request), in which an automatic request counts the
bank of an armed swap unless a cancel is checked in the same cycle, that the starts of one engine are at least
16 cycles apart and that no staging write reaches an engine within 8 cycles
of its accepted event's start (``engine_spacing_p``, ``engine_rest_p``), that
no event starts on an engine whose fence took effect before its first beat
(``fence_first_p``), that both engines are never fenced (``fence_one_p``),
and that an event goes to the engine that did not take the last accepted one
while both are in service (``pointer_p``). ``oph_formal_inflight`` proves the
per-engine busy counts, and ``oph_formal_banks`` adds that a copy is valid
only in a valid bank, that no copy is set while the loader owns its bank,
that an engine without a valid copy of a valid bank stays fenced, and that an
event starts only on an engine whose copy of its bank was valid at its
deciding beat. ``oph_formal_load`` proves that the engines in service in the
end cycle decide a load's result and ``RB_FAIL``. The merge proves that
results of one engine are at least 16 cycles apart and results of the two
engines at least 8.

``oph_formal_hist`` holds ``oph_hist`` with a count width of 3 and its eight
memories cut, so that it proves control and addresses, not count values, which
the simulation runs check. It proves that every update is read in t + 4 and
written to the same word in t + 7, or refused whole with ``SATURATED`` set,
that no other write reaches a memory, so a memory takes one update per event,
that every word is written 0 before ``CLEARING`` drops, which takes exactly
256 cycles, that a disable or clear commits only with no update pending and
waits at most 7 cycles, and that every read gets one response within 16
cycles. The proof is by k-induction at length 10, and its base case stays
inside the clear after reset, so it rests on the induction step.

Trigger limits and the second channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``oph_formal_decide`` drives ``i_limit_map`` freely, like the other decision
registers, and carries the map of the event's bank and region, taken in the
cycle the event enters, beside the enables. ``target_p`` proves that the
decision names the map entry of the winning class. When no class is enabled,
the unit promises only that ``NONE`` is set, because such a decision never
passes and the limiter never reads its bucket, so the ``BUCKET`` field is left
unchecked there. ``matched_p`` proves that the decision carries the event's
``matched`` bit.

``oph_formal_ingest`` takes ``i_ch2_enable``, ``i_ch2_beat`` and
``i_pair_matched`` as free inputs and keeps the event's enable and ``BEAT`` as
taken at its first beat. ``pair_start_p`` proves that ``o_pair_start`` is high
exactly in the cycle after a first beat that is not an overrun while the
enable is 1, with the engine that the reference gives for the event and the
coordinate of that beat. ``ch2_mask_p`` proves that no staging write of an
event with the channel enabled carries beat ``BEAT`` or ``BEAT`` + 1, and
``stage_beat_p`` that every staging write carries the place of its own beat.
``stage_ref_p`` expects no write for those two beats and a write for
every other beat, so a mask that takes a later ``CH2_CTRL`` value fails it.
``matched_p`` proves that the metadata's ``matched`` bit is ``i_pair_matched``
of the acceptance cycle when the event's match ran, and 0 otherwise. The proof
lets ``BEAT`` be 7, which masks beat 7 alone. The simulation run keeps
``BEAT`` at 0 to 6, as the register stores it, because the unit's own
assertion expects two masked beats.

The merge proof follows the ``matched`` bit beside the engine, bank and region
of each event (``bank_p``, ``queue_tag_p``), so a merged event leaves with the
bit it was pushed with.

Token buckets
~~~~~~~~~~~~~

``oph_formal_limit`` holds ``oph_limit`` at its shipped size (eight buckets,
32-bit periods, 16-bit bursts). A reference written from the specification's
bucket rules (section Trigger limits) keeps, per bucket, the enable, period
and burst in effect, the level, and the cycles to the next token. The
decision, the class enables, the bucket enables, the periods and the bursts
are free. The proof shows that every decision leaves exactly one trigger
``LIMIT_STAGES`` later, that each level follows the reference and never passes
the burst in effect, that a trigger is limited exactly when it passed and its
enabled bucket was empty, with pass and code 0, that every other field is
unchanged, and that the limited count pulses for that bucket. A strengthening
assertion ties the unit's period counters and flags to the reference. The
proof is by k-induction at length 4 and takes about 30 s. The cover task
reaches a limited trigger and a take in a cycle that also adds a token, both
at step 4.

Second channel
~~~~~~~~~~~~~~

``oph_formal_pair`` holds ``oph_pair`` with 4 record entries instead of 32,
and its RAM wrappers are cut, so every read returns a free word. The ch2
stream, the settings, the match starts, coordinates and outcomes are free
within the ingest's rules. The proof shows that every record ends exactly
once, that a reserved record ends only with its event's outcome, that at most
one record is reserved, that a match selects only a record that was a
candidate in its compare cycle, and that the record counters add up to the
records seen. Strengthening assertions tie the unit's entry, framing and
match pipeline state to the wrapper. The proof is by k-induction at length 8
and takes about 30 s. The ``.sby`` file has no cover task.

Register block limit tasks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tasks ``prove_limit`` and ``cover_limit`` of the register block's proof
turn on the property group of the trigger limit and second channel
registers. They prove that ``LIMIT_CTRL``, ``LIMIT_PERIOD``
with its write pulse, ``LIMIT_BURST`` and the ``CH2_CTRL``, ``CH2_TOL_X``,
``CH2_TOL_Y`` and ``CH2_AGE`` settings show the written bytes from the cycle in
which ``BVALID`` rises, with a ``BEAT`` of 7 stored as 6, and that every read of
these registers returns the written value, or the unit's input for
``LIMIT_LEVEL`` and ``CH2_STATUS``. The
decision task proves that ``LIMIT_MAP`` follows its writes from its reset value
under the rules of the other decision registers (``limit_map_p``).
``prove_limit`` closes at length 6 in about 20 s. ``cover_limit`` reaches a
``BEAT`` write of 7 at step 4, a byte write of a period and a ``LIMIT_LEVEL``
read at step 5, and a rewrite of the same period at step 7.

Environment
-----------

Every assumption follows a rule of the Ophiuroid-BDT interface specification or
of the unit interfaces document.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assumptions
   * - ``oph_fifo``
     - No push while full and no pop while empty, as the merge uses it. The
       flush is free.
   * - ``oph_merge``
     - The fence state is a free input. It never fences both engines, and a
       fence or unfence always passes through both engines in service, as the
       ingest's arbiter allows. Each metadata push carries the next sequence
       number from 0 and the engine that the ingest's engine choice gives in
       that fence state. While one engine is fenced, that is the engine in
       service. Otherwise it is the engine that did not take the last push,
       and engine 0 comes first after reset. Pushes are at least 8 cycles
       apart, and two pushes to one engine are at least 16 apart. Each engine
       returns exactly one result ``ENGINE_STAGES`` (65) cycles after the push
       of its event, with that event's sequence number, bank and region. It
       holds its result at zero while it returns none, so ``result_idle_a`` is
       assumed, not proved.
   * - ``oph_ingest``
     - A ``SWAP_SEQ`` write never pulses in the cycle of an arm or a cancel.
       The stream, the flags, the bank validity, the load signals and the
       other swap requests are free, and an arm and a cancel can pulse
       together. The second channel's enable, ``BEAT`` (0 to 7) and
       ``i_pair_matched`` are free.
   * - ``oph_decide``
     - None. The decision registers of both banks, the limit maps included,
       are free and can change in any cycle.
   * - ``oph_limit``
     - A period changes only in a cycle of its write pulse. Everything else is
       free.
   * - ``oph_pair``
     - A match starts only once the last match has its outcome and 8 cycles
       after the last start, and not in the first cycle out of reset. An
       acceptance comes 7 or more cycles after its start and never with a
       start, and the outcomes come one at a time. ``BEAT`` is at most 6.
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
   * - ``oph_scrub``
     - ``SCRUB_CTRL.INTERVAL`` is at most 2, to keep the proof short. The walk's
       busy mask, the findings, the write-back flags, the bank validity, the
       claims, the enable, the injection requests and the cancels are free.
   * - ``oph_formal_writeback``
     - No RAM gets two commands in one cycle: the walk never meets a load, and
       a sweep read or an injection never meets the walk or a load. An
       injection is alone in its bank, with no sweep read and no load of that
       bank. No injection reads and writes at once, and no load writes and
       reads at once. Loads, sweep reads and injections name words inside
       their memory. The walk, the features, the load data, the sweep
       addresses, the flushes and the RAM contents are otherwise free.

Several of these assumptions are proved elsewhere. The ingest's ``SWAP_SEQ``
rule follows from ``command_p`` of ``oph_csr``, which sends at most one request
per write response and never two in consecutive cycles. The loader's
assumptions on the idle pipeline and the quiet bank are proved as
``idle_kept_p`` and ``quiet_kept_p`` in ``oph_formal_banks``. The write-back
proof's rules for sweep reads and injections are the scrubber's
``read_walk_p``, ``read_inject_p``, ``read_bank_p`` and ``inject_target_p``,
and a load meets neither the walk nor the scrubber because it owns a bank with
``BANK_VALID`` at 0 that the scrubber has released (``owner_p`` of
``oph_formal_banks`` and ``release_p`` of ``oph_load``). The limiter's period
rule is ``limit_registers_p`` of ``oph_csr``, which pulses the write of a
period in the cycle its new value appears. The pair unit's rule on ``BEAT`` is
``ch2_registers_p`` and ``limit_range_p`` of ``oph_csr``. Its rules on starts
and outcomes come from the ingest's framing: a match starts only after a first
beat that is not an overrun (``pair_start_p``), so at least 8 cycles after the
last one, and every event gets its outcome by the cycle after its last beat
(``outcome_by_last_p``). The merge's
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

The scrubber and write-back proofs close at an induction length of 4. In the
write-back proof that takes the strengthening assertions on the queues and
sweep pipelines. Without those on the pipelines the induction fails at 4,
because the window can begin with a read in a lane's pipeline that the wrapper
does not follow.

The decide proof's base case of length 8 ends one step before the first
decision can leave, at step 8, so its decision properties rest on the
induction step.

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
     - The flags match the count of an ideal queue, which a flush empties.
     - 4
     - proved, depths 3 and 4
   * - ``oph_fifo``
     - ``select_copies_p``
     - Every copy of the read pointer in the head word's select equals the
       pointer. It is a strengthening assertion of the wrapper.
     - 4
     - proved, depth 3 with 34-bit entries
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
     - The k-th merged event carries sequence number k, the engine of its
       result, and the scores and parity flags of its own result.
     - 3
     - proved
   * - ``oph_merge``
     - ``progress_p``
     - Every pushed event leaves as a merged event exactly 66 cycles later.
     - 3
     - proved
   * - ``oph_merge``
     - ``bank_p``, ``result_bank_p``
     - A merged event carries the engine, bank, region and ``matched`` bit of
       its push.
     - 3
     - proved
   * - ``oph_merge``
     - ``result_engine_p``, ``result_seq_p``, ``result_region_p``
     - The queue head names the engine, sequence number and region of the
       result that meets it.
     - 3
     - proved
   * - ``oph_merge``
     - ``result_onehot_p``, ``result_spacing_p``, ``engine_spacing_p``,
       ``engine_fence_p``
     - Results arrive one at a time and at least 8 cycles apart, and one
       engine's results at least 16 apart, in every fence state.
     - 3
     - proved
   * - ``oph_merge``
     - ``idle_p``, ``event_held_p``
     - The merge is never idle with a merged event, and the merged event
       holds between results.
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
   * - ``oph_ingest``
     - ``pair_start_p``
     - ``o_pair_start`` is high exactly in the cycle after a first beat that is
       not an overrun while ``i_ch2_enable`` is 1, with the event's engine and
       the coordinate of that beat.
     - 4
     - proved
   * - ``oph_ingest``
     - ``ch2_mask_p``, ``stage_beat_p``, ``stage_ref_p``
     - While the channel is enabled for an event, no staging write of that
       event carries beat ``BEAT`` or ``BEAT`` + 1, both taken at its first
       beat. Every other beat is written with its own beat index.
     - 4
     - proved
   * - ``oph_ingest``
     - ``matched_p``
     - The metadata's ``matched`` bit is ``i_pair_matched`` of the acceptance
       cycle when the event's match ran, and 0 otherwise.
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
     - ``hold_p``
     - The decision output changes only with a new decision, although the
       inner stages load in every cycle.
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
   * - ``oph_decide``
     - ``target_p``
     - The decision names the ``LIMIT_MAP`` entry of its winning class in the
       event's own bank and region, taken in the cycle the event entered, and
       sets ``NONE`` when no class is enabled.
     - 8
     - proved
   * - ``oph_decide``
     - ``matched_p``
     - The decision carries its event's ``matched`` bit.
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
     - 6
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
     - ``ownership_p``
     - The target bank is cleared, written and read back only with its
       ``BANK_VALID`` at 0, for a direct load after the pipeline was idle
       behind the closed ingest, and for a background load once the bank was
       free of events, with the ingest open.
     - 6
     - proved
   * - ``oph_load``
     - ``bank_settled_p``
     - The load bank has held its value for two cycles at every clear, write
       and readback start, so the lanes can steer from registered copies of
       it.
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
   * - ``oph_scrub``
     - ``read_bank_p``
     - No sweep read goes to a bank that is claimed or not valid.
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``read_walk_p``
     - No sweep read goes to a RAM that the walk uses in the same cycle.
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``read_inject_p``
     - No sweep read goes to the bank of a pending injection.
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``flush_p``
     - A claimed bank gets one flush, without a sweep read in its cycle, and
       only once its last command is as old as the longer of the result and
       busy latencies.
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``released_p``, ``release_bound_p``
     - A bank is released only while it is claimed, after its flush and at
       least the busy latency after it. A claim is released at the latest the
       longer latency plus the busy latency after it starts (16 cycles at the
       shipped size).
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``progress_p``
     - A bank that is enabled, valid, unclaimed, free of write-backs and of a
       pending injection, and whose RAMs the walk leaves free, moves its
       position within the interval loaded at its last step plus one cycle.
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``inject_target_p``
     - An injection command carries the accepted request and goes only to a
       RAM that the walk leaves free, in a valid bank that no load has claimed.
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``inject_read_p``, ``inject_write_p``
     - The injection read comes once the bank's sweep reads have returned and
       its lanes hold no write-back. The write comes at least
       ``SCRUB_LANE_LATENCY`` (4) cycles after the read, and never in or after
       the cycle of a cancel or an abort.
     - 4
     - proved, all three tasks
   * - ``oph_scrub``
     - ``inject_status_p``
     - Done, refused and aborted pulse exactly one cycle after the write, the
       refusal and the abort, one at a time.
     - 4
     - proved, all three tasks
   * - ``oph_formal_writeback``
     - ``node_walk_p``, ``leaf_walk_p``
     - A walk read of any of the 16 RAMs gets that RAM's port in the next
       cycle, as a read at the walk's address.
     - 4
     - proved
   * - ``oph_formal_writeback``
     - ``node_command_p``, ``leaf_command_p``
     - A load, a sweep read and an injection read or write also get the port
       in the next cycle, with their own direction and address.
     - 4
     - proved
   * - ``oph_formal_writeback``
     - ``node_idle_p``, ``leaf_idle_p``
     - A port is enabled only for a command or a write.
     - 4
     - proved
   * - ``oph_formal_writeback``
     - ``node_writeback_p``, ``leaf_writeback_p``
     - Every write that no command asked for goes to the RAM, level and
       address of the oldest entry of the reference queue and carries its word,
       which is the word that the RAM returned for a sweep read with a CE,
       corrected and with new check bits. Entries leave in the order of their
       reads.
     - 4
     - proved
   * - ``oph_formal_writeback``
     - ``node_flush_p``, ``leaf_flush_p``
     - After a flush of a bank no write-back reaches a RAM of that bank until a
       later sweep read of that bank finds a CE.
     - 4
     - proved
   * - ``oph_formal_writeback``
     - ``node_progress_p``, ``leaf_progress_p``
     - The oldest pending write-back is written in the cycle after the first
       cycle in which its RAM has no command, no flush comes and no load or
       injection writes the bank.
     - 4
     - proved
   * - ``oph_limit``
     - ``trigger_once_p``, ``fields_p``
     - Every decision leaves exactly one trigger ``LIMIT_STAGES`` (1) cycle
       later, nothing else leaves, and every field but pass, code and
       ``LIMITED`` is unchanged.
     - 4
     - proved
   * - ``oph_limit``
     - ``level_p``, ``level_burst_p``
     - Each bucket's level follows the specification's token bucket and never
       passes the burst in effect.
     - 4
     - proved
   * - ``oph_limit``
     - ``limited_p``, ``verdict_p``, ``count_p``
     - A trigger is limited exactly when it passed and its enabled bucket was
       empty in its read cycle, leaves with pass and code 0, and pulses the
       limited count of that bucket.
     - 4
     - proved
   * - ``oph_pair``
     - ``once_p``, ``counters_add_p``
     - Every record ends exactly once, and the counters add up to the records
       seen.
     - 8
     - proved, 4 entries
   * - ``oph_pair``
     - ``reserved_kept_p``, ``reserved_one_p``
     - A reserved record ends only with its event's outcome, and at most one
       record is reserved.
     - 8
     - proved, 4 entries
   * - ``oph_pair``
     - ``match_matchable_p``
     - A match selects only a record that held a complete, unreserved entry
       inside the event's window in the compare cycle.
     - 8
     - proved, 4 entries
   * - ``oph_csr``
     - ``limit_registers_p``, ``burst_p``, ``ch2_registers_p``
     - The limit and second channel settings show their written bytes from the
       cycle ``BVALID`` rises, and a period changes only with its write pulse.
     - 6
     - proved
   * - ``oph_csr``
     - ``limit_read_p``, ``ch2_read_p``, ``limit_map_p``
     - Reads of these registers return their written values, or the level and
       entry count inputs, and ``LIMIT_MAP`` follows its writes from its reset
       value.
     - 6
     - proved

The bank ownership proof covers every order of loads, swaps, arms, cancels and
events that the assumptions allow, among them a background load of the old
bank that starts right after a swap.

Cover statements
----------------

Each ``.sby`` file but that of ``oph_formal_pair`` has a ``cover`` task that
must reach every cover statement of its wrapper, within a bounded depth. Reaching them shows that the
assumptions leave the checked events possible. The merge cover task searches
to depth 90 because ``ENGINE_STAGES`` is 65. It reaches the second merged
event and an unfence between two events at step 76, and a fence between two
events and two events in a row on engine 1, 16 cycles apart with engine 0
fenced, at step 84. It writes its traces by simulating the solver's witness,
which is much faster than reading them from the solver. Both banks busy at once is reached at
step 73 and a bank going idle again at step 74 (depth 90). A load that ends in
error after fetching is reached at step 40 (depth 48). The others are reached
within 20 steps, among them a swap at step 19 and the ``oph_formal_banks``
writes of a direct and a background load at steps 11 and 10.

The scrubber's cover task runs at the reduced sweep of ``prove_busy`` to depth
40. It reaches an injection aborted after its read at step 4, a bank held for
the whole interval at step 5, an injection written and a release of each bank
at step 8, and a completed sweep of each bank at step 26. The write-back cover
task searches to depth 16. It reaches a walk read that holds a queued leaf
write-back at step 6, and at step 7 a node write-back in each bank, a leaf
write-back with a full queue behind it, a CE that finds the node queue and one
that finds the leaf queue full, and a flush that drops a full node queue and a
leaf entry.

The decide cover task reaches, at step 8, a matched decision whose bucket
differs from its class number and a decision with no enabled class whose
class 0 maps to a bucket. The ingest cover task reaches a match start on
engine 1 with ``BEAT`` 0 at step 5, a masked beat after a ``CH2_CTRL`` change
within its event at step 4, and at step 11 an accepted event whose eighth beat
was masked and a matched accepted event.

Limits
------

These points are not covered by the proofs:

* The pair proof holds 4 record entries, not 32, and cuts the record RAMs, so
  it proves the entry bookkeeping and the selection, not the features that
  reach staging or ``o_matched``. It has no cover task.
* The decide proof leaves the ``BUCKET`` field unchecked for a decision with no
  enabled class, which never passes and so is never limited.
* ``fence_first_p`` and ``pointer_p`` look at the staging write of beat 0, which
  an event with ``BEAT`` 0 and the channel enabled does not have. For such an
  event the engine is checked by ``stage_ref_p`` on its other writes and by
  ``pair_start_p``, both against the reference's engine choice.
* No proof follows the ``matched`` bit through ``oph_top`` from the ingest's
  metadata to the merge's queue. The top-level tests check it in the records.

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
* The scrubber's proof keeps ``SCRUB_CTRL.INTERVAL`` at 2 or below, so
  ``progress_p`` is proved for those intervals only. The scrubber's own
  assertion ``progress_a`` checks the same bound at any interval in
  simulation. The scrubber's testbench runs intervals of 0, 2 and 3 in its
  ``interval`` test, and its random tests change the interval between 0 and 3
  while they run.
* The write-back proof cuts the RAMs, so it shows what each lane reads and
  writes at the RAM ports, not what a RAM stores. The engine and top-level
  tests compare the stored words of both banks with the reference model after
  the scrub.
* The write-back proof holds lane 0. The other lanes differ only in the lane
  number that an injection must match.
* Between the two proofs lie the distribution tree, which delays the walk and
  scrub commands alike, and the reduction of the lanes' findings and flags.
  The engine's assertions check them in simulation, and the scrubber proof
  takes their latencies as parameters, so each of its tasks covers one choice
  of latencies.
