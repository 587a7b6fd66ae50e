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

Model banks and hitless swap
----------------------------

The section Model banks and hitless swap of the architecture was reviewed the
same way before design work on it, against the requirements, the plan and the
interface specification of version 1.0. Row R2 was found later by a
top-level test and fixed in the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR8
     - A direct load wrote the inactive bank and then made it active.
       Software of version 1.0 that sets ``HOLD``, starts a load and writes
       the decision registers at the old offsets wrote bank 0 while events
       were decided with bank 1's reset registers. ``MODEL_VALID`` also no
       longer dropped during a direct load, so software waiting for the drop
       hung.
     - high
     - A direct load overwrites the active bank in place after the drain,
       drops and raises ``MODEL_VALID`` as before, and leaves
       ``ACTIVE_BANK`` and the other bank alone. Only a background load
       writes the inactive bank.
     - ``swap_direct_load``, and ``reload``, ``hold`` and ``load_errors``
       unchanged at bank 0
   * - DR9
     - After a swap at event S, events S-7 to S-1 of the old bank are in
       flight for up to ``L`` cycles. Software that saw ``SWAP_DONE`` and
       wrote the old bank's ``THRESH`` and ``CODE`` at once changed the
       recipe under those events.
     - high
     - A write to a decision register of a bank that is not active completes
       only once no event of that bank is in flight. The block counts events
       in flight per bank (``oph_inflight``), and a background load waits on
       the same count.
     - ``swap_write_hold``, ``load_shadow_wait``, ``formal_csr``,
       ``formal_inflight``
   * - DR10
     - At full rate every active-bank RAM is read in every cycle. A readback
       of the shadow bank through the walk's read path found no free cycle,
       or read the active bank and failed, and a shadow parity error would
       have marked a live event.
     - medium
     - Each bank of each RAM is its own instance. Its output goes to the
       walk's bank select and to the readback path, which takes the bank
       being loaded. Readback parity errors go only to the load's result.
     - ``swap_bg_load`` (32 lanes), ``engine_banks``, ``engine_banks32``,
       ``load_shadow_32``
   * - DR11
     - After reset, a background load filled bank 1 and the host armed a
       swap for sequence number 0. The first event was rejected because bank
       0 was invalid, so the sequence number never reached 0 and every load
       start was refused while armed.
     - medium
     - Acceptance is decided once at the deciding beat against the bank the
       event would use, the armed swap's new bank when its sequence number
       equals ``SWAP_SEQ``.
     - ``swap_after_reset``, ``formal_ingest``
   * - DR12
     - ``SWAP_SEQ`` was checked only at the arm. Rewriting it while armed to
       a value already passed, or a refused re-arm that left the old arm with
       a new ``SWAP_SEQ``, put the next match 2^32 events away, with every
       load start refused meanwhile.
     - medium
     - ``SWAP_SEQ`` can be written only while disarmed. A write while armed
       and an arm while armed are refused with ``SWAP_ERR`` and leave the
       checked arm as it was.
     - ``swap_registers``, ``swap_races``, ``formal_ingest``
   * - R2
     - A write to the active bank's decision registers that committed in the
       cycle of the swapping event's deciding beat took effect one cycle
       later, when that bank had just become inactive with its events in
       flight. Those events were decided with one new register and the rest
       of the old recipe.
     - high
     - The register block also holds a write to the active bank while a swap
       for the next event is armed and that bank has events in flight. Only
       the swapping event can then be accepted, so the hold ends within
       ``L + 8`` cycles.
     - ``swap_write_hold``

SECDED and background scrub
---------------------------

The section SECDED and background scrub of the architecture was reviewed the
same way before design work on it, against the requirements, the plan and the
interface specification of version 1.1. Rows R3 to R5 were found while the
units were specified and are fixed in the design and the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR13
     - The scrubber swept one bank at a time. Under unbroken full-rate traffic
       it moved to the active bank, found no free cycle there and stayed at
       its first address, so the inactive bank was never swept again and a
       second upset there became a UE at the next swap.
     - high
     - Each bank has its own sweep position, and the two sweeps advance
       independently in the free cycles of their own memories.
     - ``scrub_full_rate`` (32 lanes), ``scrub_sweep_rate``,
       ``scrub_repair``, ``formal_scrub``
   * - DR14
     - The scrubber waited for every lane's result and write-back of one
       address before it issued the next, about 7 cycles an address at 32
       lanes, so a sweep took about 14,300 cycles.
     - medium
     - The scrubber issues one position per cycle per bank and never waits
       for a result. Lanes queue corrected words and write them in free
       cycles, and a bank stops reading only while a lane has a write-back
       of it queued.
     - ``scrub_sweep_rate`` (32 lanes), ``scrub_idle``, ``scrub_findings``
   * - DR15
     - Each memory took the sweep address modulo its depth, so a UE in level
       0 was reported 128 times a sweep, filled the log, and kept a later
       walk UE of an event out of it.
     - medium
     - Every word is read once per sweep. Walk and scrub findings go to
       separate logs. ``BANK_UE`` marks a bank with a known UE until a load
       of it starts, only the first scrub UE of a bank is logged and raises
       the cause, and an arm to a bank with ``BANK_UE`` is refused.
     - ``scrub_ue_bookkeeping``, ``ecc_ue_bookkeeping``, ``scrub_idle``, ``scrub_findings``
   * - DR16
     - An injection into a memory that the walk reads in every cycle stayed
       pending forever with no way to withdraw it.
     - low
     - ``ECC_INJECT.CANCEL``, the states pending, done, refused and aborted,
       and a load start of the target bank aborting it.
     - ``ecc_inject_limits``, ``scrub_inject``
   * - R3
     - Reading one sweep address in every memory deep enough for it reads up
       to eight words of a bank in one cycle. Each lane then needs eight
       scrub decoders per bank and can find eight corrected words in one
       cycle, more than any small write-back queue takes.
     - medium
     - Position ``i`` reads leaf word ``i`` and node word ``i`` of the bank,
       counting node words level by level. A sweep still takes 2,048
       positions, and a lane needs one node and one leaf decoder per bank.
     - ``scrub_sweep_rate``, ``scrub_idle``, ``scrub_findings``, ``ecc_decoder``
   * - R4
     - A write-back queue that never overflows must hold every read in flight
       between a lane's check and the scrubber's reaction, about ten entries
       per memory and bank, which costs tens of thousands of flops at full
       size.
     - low
     - Each lane queues two node and two leaf words per bank, and the bank
       stops reading while any lane has one queued. A corrected word that
       finds its queue full is counted and reported, and the next sweep
       repairs it. The specification states this.
     - ``scrub_repair``, ``scrub_idle``, ``scrub_findings``
   * - R5
     - An injection read a word while a sweep read of the same word had a
       write-back queued. The injection then wrote the stale word over the
       repair.
     - medium
     - An injection waits until its bank has no sweep read in flight and no
       write-back queued, and its bank's sweep waits until its write.
     - ``ecc_inject_limits``, ``scrub_inject``

Engine fencing and score histograms
-----------------------------------

The sections Engine fencing and half-rate operation and Per-class score
histograms of the architecture were reviewed the same way before design work
on them, one reviewer each, against the requirements, the plan and the
interface specification of version 1.2. Row R6 was found later by a top-level
test and fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR17
     - At half rate an event paused after its seventh beat and ended 30
       cycles after its first beat. The next event started one cycle later,
       far enough from the first beat to pass the release-1.0 rule, went to
       the same engine and overwrote the feature copy of the first while it
       was still being read. Both decisions were wrong and unflagged.
     - high
     - With one engine fenced, a first beat fewer than 9 cycles after the
       last beat of the last event that was not an overrun is an overrun, so
       the last beats of an engine's events are at least 16 cycles apart.
     - ``fence_offsets``, ``fence_full_rate`` (32 lanes), ``formal_ingest``
   * - DR18
     - An engine fenced and unfenced within one event slot at full rate got
       the next event 8 cycles after its previous one, because the plan sent
       the first event after an unfence to the returning engine.
     - high
     - The engine pointer is kept across every fence and unfence: the next
       event goes to the engine that did not take the last accepted one.
     - ``fence_offsets``, ``fence_full_rate``, ``formal_ingest``
   * - DR19
     - An event began on engine 1 and paused. Engine 1 was fenced, a
       background load succeeded although engine 1's readback failed, and a
       swap to that bank was armed. The paused event was accepted on
       engine 1 and walked an unverified copy.
     - medium
     - Each engine's copy of each bank has its own ``COPY_VALID``, and
       acceptance checks the copy of the event's own engine.
     - ``fence_load``, ``load_readback_fenced``, ``formal_banks``
   * - DR20
     - Automatic fences of both engines reported in one cycle, or a software
       fence granted while the other engine's automatic fence was pending,
       each saw the other engine in service, so both engines were fenced.
     - medium
     - One arbiter takes every request in a fixed order, automatic requests
       first with engine 0 before engine 1, each checked against the state
       the ones before it left.
     - ``fence_limits``, ``fence_same_cycle``, ``fence_random``,
       ``formal_ingest``
   * - DR21
     - After a swap an old-bank event read a UE and fenced its engine,
       although the engine's copy of the new bank was good, and a scrub UE
       in an armed swap's bank did not fence.
     - low
     - The automatic fence acts on UEs in the active bank or the bank of an
       armed swap. A cancel checked in the cycle of the request has already
       disarmed the swap.
     - ``fence_limits``, ``formal_ingest`` (``make formal-ingest`` and its
       simulation run, for the cancel)
   * - DR22
     - Histograms per class only, with one base and shift, mixed one
       region's triggers with another's non-triggers, so no tail equalled a
       trigger count.
     - high
     - One histogram per region and class: each class memory holds 4
       regions of 64 bins, with a base and shift per region.
     - ``hist_full_rate`` (32 lanes)
   * - DR23
     - An event binned in the cycle before a clear's response read its bin
       before the sweep and wrote it after, so the bin kept its old count
       plus one.
     - medium
     - A ``HIST_CTRL`` write that sets ``CLEAR`` or clears ``ENABLE``
       completes only once every earlier event's updates are written, and
       the sweep starts then.
     - ``hist_control``, ``hist_unit_hold``, ``hist_unit_sweep``,
       ``hist_unit_read_clear``, ``formal_hist``
   * - DR24
     - ``HIST_EVENTS`` wrapped after about 60 s at full rate with no flag,
       and a saturated bin beside counting bins broke the window.
     - medium
     - ``HIST_EVENTS`` and the bins stop at their maximum, and an event is
       binned whole or not at all. ``SATURATED`` stops binning until a
       clear.
     - ``hist_unit_saturate`` (count width 6)
   * - DR25
     - Each read of a data register advanced an index, so a repeated or
       replayed read shifted every later bin.
     - medium
     - A paged window of 64 side-effect-free read-only registers.
     - ``hist_control``, ``hist_unit_read_race``, ``hist_unit_rate``
   * - R6
     - The specification let ``FENCE_CTRL.AUTO`` take effect a cycle after
       its write's ``BVALID``, unlike every other register. A write of
       ``AUTO`` whose ``BVALID`` came in the cycle after a UE report fenced
       the engine in the design and not in the reference model.
     - low
     - ``AUTO`` takes effect in its write's ``BVALID`` cycle, as every
       register write does, and an automatic request uses ``AUTO`` as it is
       in its check cycle.
     - ``fence_limits``

Trigger limits and the second sensor channel
--------------------------------------------

The sections Per-class trigger limits and Second sensor channel of the
architecture were reviewed the same way before design work on them, one
reviewer each, against the requirements, the plan and the interface
specification of version 1.4.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR26
     - Buckets were indexed by the bare class. A storm of region 0's class 3
       emptied bucket 3, so region 2's class 3, a killer defect, lost about
       998 of every 1,000 captures, and a swap to a recipe that renumbers its
       classes kept the old policy.
     - high
     - Eight buckets belong to the capture system. Each bank holds
       ``LIMIT_MAP[r]`` naming the bucket of each class, or none, sampled by
       decide with the event's bank's decision registers and written under
       their rules. Reset maps class c to bucket c.
     - ``limit_full_rate`` (32 lanes), ``limit_writes``
   * - DR27
     - ``LEVEL`` 4, burst 10, and a write of burst 4 in the cycle a token
       was due. The clamp saw 4 not below 4, the add compared with the old
       burst, ``LEVEL`` became 5 and then climbed past every burst and
       wrapped.
     - medium
     - A token is added only while ``LEVEL`` is below the burst, and every
       cycle's ``LEVEL`` is clamped to the burst in effect after that
       cycle's writes.
     - ``limit_unit_burst_offsets``, ``limit_writes``, ``formal_limit``
   * - DR28
     - Software rewrote ``LIMIT_PERIOD`` every millisecond with a period of
       2 ms. Each write restarted the counter, so once the burst was spent
       the class got no trigger at all.
     - medium
     - A period write makes the next token due at the nearer of the one
       already scheduled and one new period away.
     - ``limit_unit_period_rewrite``, ``limit_writes``
   * - DR29
     - A 24-bit period gave at least 34 tokens per second, so a sample of 2
       captures per second needed software re-enables and put host timing
       into the rate.
     - low
     - ``LIMIT_PERIOD`` is 32 bits, down to about 0.13 tokens per second,
       with the counter's end flagged a cycle early for timing.
     - ``limit_unit_long_period``, ``make synth``
   * - DR30
     - ``CH2_AGE`` 120 and a lead of 115: the record was selected at the
       event's first beat and expired before the event was accepted, so it
       counted as expired and matched. With a lead of 119 a new record took
       its entry between the select and the read, and the event was decided
       on another location's features.
     - high
     - A selected record never ages, expires or is removed until its event's
       outcome, and no record expires while a match is in progress.
     - ``ch2_outcomes``, ``pair_unit_expiry``, ``formal_pair``
   * - DR31
     - A one-beat event is a framing error decided at its first beat, but
       its record was reserved later and never released, so runt events
       filled the buffer. A load request just after a first beat did the
       same.
     - medium
     - A selected record ends at the later of a fixed stage after the select
       and the cycle after its event's deciding beat, whatever the outcome.
     - ``ch2_outcomes``, ``pair_unit_outcomes``, ``formal_pair``
   * - DR32
     - Events A (X = 100) and B (X = 103) within a window of 4. A had a
       framing error and its record was released, so B took A's older
       record and was decided on A's features. During a direct load no
       record was ever used up and the buffer overflowed.
     - medium
     - A selected record ends with its event's outcome whatever it is,
       counted as matched or as discarded (``CH2_DISCARDED``).
     - ``ch2_outcomes``, ``pair_unit_outcomes``
   * - DR33
     - ``ENABLE`` cleared during an event removed its selected record and
       then used the main stream's beats over its features while the event
       was accepted as matched. ``BEAT`` moved mid-event lost the channel's
       data, and a record straddling the clear was counted twice.
     - medium
     - ``ENABLE``, ``BEAT`` and the window are taken at the event's first
       beat and hold to its outcome. A clear spares the selected record and
       drops an arriving record once. The reference model takes the cycle of
       every ``CH2_*`` write.
     - ``ch2_ctrl``, ``pair_unit_enable``
   * - DR34
     - A record holds its entry from its first beat to its event's outcome,
       its lead plus about 10 cycles, so 32 entries hold a lead of about 247
       cycles at the sustained rate, not 256. At a lead of 250 one record in
       33 was dropped.
     - low
     - The specification states the bound: 246 cycles at one record and one
       event per 8 cycles, less 8 for each record of a burst beyond that
       rate.
     - ``ch2_bound`` (leads 246 and 247, and bursts), ``ch2_full_rate`` (32 lanes)

The reviews also checked and found sound the spacing of decisions (at least 8
cycles, 16 at half rate) against a bucket's read and update, the limiter's
stage within the latency limit (``L`` of 74 against 80), a one-cycle period
counter, token count and 8-to-1 bucket select at 575 MHz, a period of 0, a
burst of 0 and a full bucket, triggers, records and histograms untouched by
record sink stalls, the match budget (compare, oldest select, read and
staging write before the level 0 copy at the tenth cycle after a first beat
or later), the channel's staging writes against the previous event's copy on
the same engine at full and half rate, overruns skipping the match, the
engine choice under fencing, one record read per event from a 1R1W RAM, and
reset clearing.
