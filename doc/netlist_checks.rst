Ophiuroid-BDT netlist checks
============================

Two checks tie a gate netlist of ``oph_top`` back to the RTL. The equivalence
check proves that the netlist computes what the RTL computes, cycle by cycle,
with the macros compared at their pins. The gate-level test runs the netlist
in the top-level testbench from unknown values and checks that every control
output is known from the cycle after the first reset edge. Both run at the
reduced lane count (``NUM_LANES`` = 2), which is the build that is laid out.
The full-size design is only synthesized, as *Ophiuroid-BDT synthesis*
describes.

The tools behind each step are listed in the document *Tools*.

Running the checks
------------------

You start both checks from the project root:

.. code-block:: sh

   make equiv
   make gates

Without further arguments both take the synthesized 2-lane netlist,
``build/gates/synth/oph_top.v``. If it is missing or older than the RTL,
constraints or synthesis script, the target ``gates-synth`` builds it first
(51 s on four threads in the last run). This is the same synthesis run as
``make synth``, at two lanes, and it also keeps the intermediate stages of
synthesis in ``build/gates/synth/stages`` for the equivalence checker. Keeping
the stages does not change the netlist.

To check another netlist, such as the routed one, you name it:

.. code-block:: sh

   make equiv NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v
   make gates NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v

The netlist must be of the 2-lane build and have ``oph_top`` as its top
module. Results go to a folder named after the netlist file, so the checks of
the synthesized and the routed netlist do not overwrite each other.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``NETLIST``
     - ``build/gates/synth/oph_top.v``
     - netlist to check
   * - ``GATES_LANES``
     - 2
     - ``NUM_LANES`` of the netlist and of the reference
   * - ``EQUIV_HINTS``
     - the synthesis stages, for the default netlist only
     - stages given to the equivalence checker as hints (empty for none)
   * - ``EQUIV_WALL_S``
     - 3000
     - time budget of the proof in seconds
   * - ``GATES_TESTS``
     - ``smoke swap_direct_load swap_registers swap_races swap_write_hold
       ecc_walk fence_offsets hist_control limit_writes ch2_edges``
     - top-level tests to run on the netlist, one after the other
   * - ``GATES_TEST``
     - empty
     - one test to run in place of the list
   * - ``GATES_TIMEOUT_S``
     - 1800
     - time limit of each simulation in seconds
   * - ``GATES_SEED``
     - 1
     - seed of the test and its inputs

Equivalence check
-----------------

``make equiv`` writes the RTL at ``NUM_LANES`` = 2 as a flat reference, with
the four macro types (``fakeram7_2048x39``, ``fakeram7_256x32``,
``fakeregfile_128x64`` and ``fakeregfile_32x46``) kept as black boxes. The
equivalence checker then compares the netlist against it with ``i_clk`` as the
only clock. Each macro instance is compared at its pins, so the check proves
the logic around the RAMs and not the RAM models.

The claim that a pass makes is the following:

* Registers need not pair one to one, so merged, copied or moved registers
  are allowed. The netlist keeps every register and its polarity anyway.
* Every power-up state of the netlist must behave as some power-up state of
  the RTL.
* The reference holds unknown values where the RTL gives an x constant or an
  index that can leave its range. The netlist must agree with the RTL
  whatever value each of them takes.
* Clock crossings are not checked, because the block has one clock.

The target passes only when the checker proves the two designs equal. It
fails when the checker finds a difference, when it gives no answer within
``EQUIV_WALL_S``, and when it refuses an input or cannot run. The verdict is
in ``build/gates/equiv/NAME/report.json`` and the full log in
``proof.log`` beside it.

The inputs are copied into the subfolder ``in`` of the job folder, because
the checker reads no input from its own working folder and no path through a
symbolic link. Each copied stage gets the black-box declarations of the
reference appended. Synthesis packs its stages with gzip once they grow large,
as they do with two model banks. Such a stage holds the netlist in a short
form, and the header of the packed file gives the length of the expanded
text. The target therefore unpacks a packed stage, appends the declarations,
packs it again as one member and raises that length by theirs
(``tools/equiv_stages.py``). The checker reports whether the stages served
in the ``hints`` entry of ``report.json``.

Gate-level test
---------------

``make gates`` runs each test of ``GATES_TESTS`` in turn. For each test it
generates the inputs with the top-level generator and runs the top-level
testbench with the netlist in place of the RTL. The netlist is simulated with
the standard-cell models of the ASAP7 platform of the layout flow (the RVT
cell models and the empty models of the tap, fill and decap cells), without
timing, and with the project's own macro models. The run has four states and
no random start, so every register and macro word starts unknown.

A wrapper in ``dv/gates`` takes the place of ``oph_top``. It holds the
netlist, whose top is renamed ``oph_gates_netlist`` for the run, and the
X check of the control outputs. The check watches these outputs from the
cycle after the first reset edge to the end of the test:

``o_feat_tready``, ``o_ch2_tready``, ``o_trig_valid``, ``o_rec_tvalid``,
``o_dram_arvalid``, ``o_dram_rready``, ``o_csr_awready``, ``o_csr_wready``,
``o_csr_arready``, ``o_csr_bvalid``, ``o_csr_rvalid`` and ``o_irq``.

It also reports how many of them are unknown before the first clock edge,
which shows that the netlist really starts from X.

The tests of the list reach the design through its ports alone. ``ecc_walk``
plants its errors through the ``ECC_INJECT`` registers. It injects a
correctable error into two words of every memory (the seven node levels and
the leaf) of both banks, 32 words in all. For each word it checks the CE log,
the interrupt cause and the ``CORRECTED`` counter against the events that
read it, then injects the same bits again to restore the word. It then
injects an error into the inactive bank, which no event reads, and
uncorrectable errors into a node word and a leaf word of bank 1 in both
engines, and checks the UE log, ``UNCORRECTABLE`` and
``SCRUB_STATUS.BANK_UE``. It needs no backdoor. ``limit_writes`` and
``ch2_edges`` likewise check the trigger limits and the second channel
through the register map, the trigger port and the ch2 stream alone.

Other top-level tests reach into the RTL hierarchy, and these cannot run on
a flat netlist:

* Tests that flip stored bits call ``backdoor_flip`` of the RAM wrapper of
  one level or leaf of one bank (``gen_bank[b].u_ram``), and the scrub tests
  read stored words through its ``backdoor_read``. In the netlist the RAM
  wrapper is gone. The words of node levels 0 and 1 are single flip-flops,
  and those of the other levels and the leaf lie in macro instances, a level
  split over up to four macros by address. The wrapper in ``dv/gates`` gives
  both calls a target that stops the run with an error.
* Tests of the counter limits force a counter register
  (``u_csr.u_counters.gen_counter[i].u_counter.count_r``) and watch the
  increment pulses and walk reports at the ports of ``u_csr``. The wrapper
  gives these names signals that stay low and a counter that nothing reads,
  so such a test fails on the netlist. It carries the 24 counters of this
  version, the new count inputs of the limiter and the second channel among
  them.
* The register-map test ``csr_map`` follows the settings that the register
  block drives into the limiter and the second channel (the limit maps,
  bucket enables, periods and bursts, and the ``CH2_CTRL``, window and age
  settings). The wrapper gives these names signals that stay unknown, so
  that test fails on the netlist.

A test passes when the simulator exits with 0 within ``GATES_TIMEOUT_S`` and
its log ``build/gates/sim/NAME/TEST_SEED/sim.log`` holds ``TEST PASSED`` and
``X CHECK PASSED``. The target passes when every test of the list passes, and
at the end names the tests that failed.

Results
-------

The routed netlist is the one that ``make pnr`` leaves in
``build/pnr/results/asap7/oph_top/base/6_final.v`` for version 1.6, laid out
as the document *Ophiuroid-BDT layout* describes. Its synthesized netlist is
byte for byte the one that ``make gates-synth`` writes. Both gate-level runs
ran the ten tests of the default ``GATES_TESTS``. Times are wall-clock times
on a machine with eight cores that was shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Netlist
     - Result
     - Time
   * - Synthesis
     - ``make gates-synth``
     - synthesized, 304,687 standard cells and 96 macros
     - netlist written, self-check of synthesis partly proved and partly
       simulated, as its log states
     - 51 s
   * - Equivalence
     - ``make equiv``
     - synthesized
     - equivalent, 96 macros compared at their pins, synthesis stages used
       as hints
     - 3 min 5 s in the checker
   * - Equivalence
     - ``make equiv NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v``
     - routed, 341,569 standard cells and 96 macros
     - equivalent, 96 macros compared at their pins, no hints
     - 51 s in the checker
   * - Gate-level test
     - ``make gates``
     - synthesized
     - all ten tests passed at seed 1, all 12 control outputs unknown
       before the first edge and known in each cycle after it
     - 7 min 6 s in the simulator (426 s)
   * - Gate-level test
     - ``make gates NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v``
     - routed
     - all ten tests passed at seed 1 with the same figures
     - 7 min 10 s in the simulator (430 s)

The tests gave the same figures on both netlists. Every trigger came 74
cycles after its event, which is ``L`` of this version.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles after reset, every control output known
     - Triggers and records
     - Also seen
   * - ``smoke``
     - 10,692
     - 300
     -
   * - ``swap_direct_load``
     - 27,969
     - 814
     - swap to bank 1 and back to bank 0
   * - ``swap_registers``
     - 16,554
     - 65
     -
   * - ``swap_races``
     - 18,991
     - 61
     -
   * - ``swap_write_hold``
     - 28,206
     - 1,700
     -
   * - ``ecc_walk``
     - 27,706
     - 340
     - injections through ``ECC_INJECT`` read by their events, one swap to
       bank 1
   * - ``fence_offsets``
     - 90,411
     - 3,599
     - fence and unfence of each engine at every offset of two event slots,
       half-rate traffic with pauses, engine marker planted by
       ``ECC_INJECT``
   * - ``hist_control``
     - 91,729
     - 567 triggers
     - every histogram register, clears and disables around updates, a UE
       injected through ``ECC_INJECT``, reset during counting
   * - ``limit_writes``
     - 26,854
     - 1,329
     - 318 writes and 305 reads of the trigger limit registers over two
       epochs, 559 limited triggers as the model has them, every trigger at
       its planned cycle, the ``LIMIT`` cause and ``o_irq``, a background
       load into bank 1 and two swaps armed
   * - ``ch2_edges``
     - 103,862
     - 1,026
     - 1,884 ch2 records, each counted at its end (989 matched, 497
       discarded, 386 expired, 9 dropped, 3 framing errors), 37 events
       missed, 448 rejected, 53 framing-error and 3 overrun events, the
       model reloaded between pieces of the test

No difference and no unknown control output was found. The time of the
proof varies with the load of the machine.

Open items
----------

* ``make gates`` runs ten tests at one seed. ``ch2_edges``, which holds the
  cases of ``ch2_bound``, ``ch2_window`` and ``ch2_outcomes``, stands for the
  second channel, and ``limit_writes`` for the trigger limits.
* The tests that flip or read stored bits through the RAM backdoor (among
  them ``parity``, ``swap_parity``, ``swap_load_errors``, ``swap_bg_load``,
  the scrub tests, ``fence_full_rate``, ``fence_load`` and ``fence_limits``),
  the tests of the counter limits and ``csr_map`` cannot run on a flat
  netlist.
* The gate-level test runs without timing. Setup and hold are left to the
  timing of the layout run.
* The full-size design (``NUM_LANES`` = 32) is neither proved nor simulated
  as a netlist.
* Neither check runs in CI.
