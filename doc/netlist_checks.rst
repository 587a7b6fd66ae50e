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
(about 80 seconds on four threads). This is the same synthesis run as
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
       ecc_walk fence_offsets hist_control``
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
the three macro types (``fakeram7_2048x39``, ``fakeram7_256x32`` and
``fakeregfile_128x64``) kept as black boxes. The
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

``o_feat_tready``, ``o_trig_valid``, ``o_rec_tvalid``, ``o_dram_arvalid``,
``o_dram_rready``, ``o_csr_awready``, ``o_csr_wready``, ``o_csr_arready``,
``o_csr_bvalid``, ``o_csr_rvalid`` and ``o_irq``.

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
``SCRUB_STATUS.BANK_UE``. It needs no backdoor.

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
  so such a test fails on the netlist.

A test passes when the simulator exits with 0 within ``GATES_TIMEOUT_S`` and
its log ``build/gates/sim/NAME/TEST_SEED/sim.log`` holds ``TEST PASSED`` and
``X CHECK PASSED``. The target passes when every test of the list passes, and
at the end names the tests that failed.

Results
-------

The routed netlist is the one that ``make pnr`` leaves in
``build/pnr/results/asap7/oph_top/base/6_final.v``. Its synthesized netlist is
byte for byte the one that ``make gates-synth`` writes. Times are wall-clock
times on a machine with eight cores that was shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Netlist
     - Result
     - Time
   * - Synthesis
     - ``make gates-synth``
     - synthesized, 270,842 standard cells and 90 macros
     - netlist written, self-check of synthesis proved
     - about 2 min
   * - Equivalence
     - ``make equiv``
     - synthesized
     - equivalent, 90 macros compared at their pins, synthesis stages used
       as hints
     - 1 min 26 s in the checker
   * - Equivalence
     - ``make equiv NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v``
     - routed, 305,769 standard cells and 90 macros
     - equivalent, 90 macros compared at their pins, no hints
     - 50 s in the checker
   * - Gate-level test
     - ``make gates``
     - synthesized
     - all eight tests passed at seed 1, all 11 control outputs unknown
       before the first edge and known in each cycle after it
     - about 5 min
   * - Gate-level test
     - ``make gates NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v``
     - routed
     - all eight tests passed at seed 1 with the same figures
     - about 5 min

The tests gave the same figures on both netlists:

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles after reset, every control output known
     - Triggers and records
     - Also seen
   * - ``smoke``
     - 10,554
     - 300
     -
   * - ``swap_direct_load``
     - 27,821
     - 814
     - swap to bank 1 and back to bank 0
   * - ``swap_registers``
     - 16,407
     - 65
     -
   * - ``swap_races``
     - 18,828
     - 61
     -
   * - ``swap_write_hold``
     - 28,064
     - 1,700
     -
   * - ``ecc_walk``
     - 27,524
     - 340
     - injections through ``ECC_INJECT`` read by their events, one swap to
       bank 1
   * - ``fence_offsets``
     - 90,218
     - 3,599
     - fence and unfence of each engine at every offset of two event slots,
       half-rate traffic with pauses, engine marker planted by
       ``ECC_INJECT``
   * - ``hist_control``
     - 91,466
     - 567 triggers
     - every histogram register, clears and disables around updates, a UE
       injected through ``ECC_INJECT``, reset during counting

In version 1.1 the checker took 1 min 20 s on the synthesized netlist with
the stages as hints and 45 s on the routed netlist, for 90 macros. The time
of the proof varies with the load of the machine. In an earlier run of this
version on a heavily loaded machine, the checker read the stages but left
them out after they passed their share of the time, and still proved the
synthesized netlist equal in 16 min. No difference and no unknown control
output was found.

Open items
----------

* ``make gates`` runs eight tests at one seed. The tests that flip or read
  stored bits through the RAM backdoor (among them ``parity``,
  ``swap_parity``, ``swap_load_errors``, ``swap_bg_load``, the scrub tests,
  ``fence_full_rate``, ``fence_load`` and ``fence_limits``) and the tests of
  the counter limits cannot run on a flat netlist.
* The gate-level test runs without timing. Setup and hold are left to the
  timing of the layout run.
* The full-size design (``NUM_LANES`` = 32) is neither proved nor simulated
  as a netlist.
* Neither check runs in CI.
