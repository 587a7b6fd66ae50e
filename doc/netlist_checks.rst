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
(about 40 seconds on four threads). This is the same synthesis run as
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
   * - ``GATES_TEST``
     - ``smoke``
     - top-level test to run on the netlist
   * - ``GATES_SEED``
     - 1
     - seed of the test and its inputs

Equivalence check
-----------------

``make equiv`` writes the RTL at ``NUM_LANES`` = 2 as a flat reference, with
the four macro types (``fakeram7_2048x39``, ``fakeram7_256x32``,
``fakeram7_64x25`` and ``fakeregfile_128x64``) kept as black boxes. The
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
as they do with two model banks, so the target unpacks a packed stage before
appending to it. The checker reports whether the stages served in the
``hints`` entry of ``report.json``.

Gate-level test
---------------

``make gates`` generates the inputs of the test with the top-level generator
and runs the top-level testbench with the netlist in place of the RTL. The
netlist is simulated with the standard-cell models of the ASAP7 platform of
the layout flow (the RVT cell models and the empty models of the tap, fill
and decap cells), without timing, and with the project's own macro models.
The run has four states and no random start, so every register and macro
word starts unknown.

A wrapper in ``dv/gates`` takes the place of ``oph_top``. It holds the
netlist, whose top is renamed ``oph_gates_netlist`` for the run, and the
X check of the control outputs. The check watches these outputs from the
cycle after the first reset edge to the end of the test:

``o_feat_tready``, ``o_trig_valid``, ``o_rec_tvalid``, ``o_dram_arvalid``,
``o_dram_rready``, ``o_csr_awready``, ``o_csr_wready``, ``o_csr_arready``,
``o_csr_bvalid``, ``o_csr_rvalid`` and ``o_irq``.

It also reports how many of them are unknown before the first clock edge,
which shows that the netlist really starts from X.

Some top-level tests flip bits of the model RAMs through the hierarchy of the
RTL, one RAM per bank (``gen_bank[b].u_ram`` under each level and leaf). A
flat netlist has no such hierarchy, so the wrapper gives those paths a target
that stops the run with an error. The ``smoke`` test and most swap tests use
no backdoor access. The ``parity`` test does, and it stops at its first flip
on a netlist.

The target passes when the simulator exits with 0 and the log
``build/gates/sim/NAME/TEST_SEED/sim.log`` holds ``TEST PASSED`` and
``X CHECK PASSED``.

Results
-------

The routed netlist is the one that ``make pnr`` leaves in
``build/pnr/results/asap7/oph_top/base/6_final.v``. Its synthesized netlist is
byte for byte the one that ``make gates-synth`` writes. Times are wall-clock
times on a shared machine with eight cores.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Netlist
     - Result
     - Time
   * - Synthesis
     - ``make gates-synth``
     - synthesized, 225,099 standard cells and 90 macros
     - netlist written, self-check of synthesis proved
     - 40 s
   * - Equivalence
     - ``make equiv``
     - synthesized
     - equivalent, 90 macros compared at their pins, synthesis stages used
       as hints
     - 1 min 26 s
   * - Equivalence
     - ``make equiv NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v``
     - routed, 263,638 standard cells and 90 macros
     - equivalent, 90 macros compared at their pins, no hints
     - 46 s
   * - Gate-level test
     - ``make gates``
     - synthesized
     - ``smoke`` seed 1 passed (300 events, 300 triggers, 300 records), all
       11 control outputs unknown before the first edge and known in each of
       the 10,354 cycles after it
     - 10 s
   * - Gate-level test
     - ``make gates NETLIST=build/pnr/results/asap7/oph_top/base/6_final.v``
     - routed
     - ``smoke`` seed 1 passed with the same figures
     - 12 s
   * - Gate-level test
     - ``make gates GATES_TEST=swap_direct_load`` (likewise
       ``swap_registers``, ``swap_races`` and ``swap_write_hold``), each with
       and without ``NETLIST=`` the routed netlist
     - synthesized and routed
     - all four passed at seed 1 on both netlists, every control output
       known after reset (16,190 to 27,850 cycles), and
       ``swap_direct_load`` swapped to bank 1 and back to bank 0
     - 14 s to 21 s each

The time of the proof varies with the load of the machine. The checker itself
took 1 min 20 s on the synthesized netlist with the stages as hints, and 49 s
in an earlier run in which the stages were unreadable and left out. On the
routed netlist it took 45 s. No difference and no unknown control output was
found.

Open items
----------

* ``make gates`` runs one test at one seed. The tests that use the RAM
  backdoor (``parity``, ``swap_parity``, ``swap_load_errors`` and
  ``swap_bg_load``) cannot run on a flat netlist.
* The gate-level test runs without timing. Setup and hold are left to the
  timing of the layout run.
* The full-size design (``NUM_LANES`` = 32) is neither proved nor simulated
  as a netlist.
* Neither check runs in CI.
