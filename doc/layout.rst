Ophiuroid-BDT layout
====================

The block is placed and routed on ASAP7 at 575 MHz with two lanes per engine
(``NUM_LANES`` = 2). Both engines with both model banks, the ingest, the
second channel's record buffer, the merge, decide, the trigger limiter, the
loader, the record FIFO and the register block are laid out whole, from the
same RTL and constraints as the full-size synthesis. Only the lane count is
reduced. At 32 lanes the design holds about 2.2 million cells and 1,296 macros (see the
document Synthesis), which is beyond the layout run's reach. The feature
buffers keep their full size at any lane count, so the two-lane build still
contains 304,783 cells after synthesis, 96 of them macros. Every
unit of the full design appears in it, and only the adder tree of
``oph_reduce`` and the distribution trees to the lanes are narrower than at
32 lanes.

The layout runs the stock OpenROAD flow scripts on the platform ``asap7``.
The settings are in ``syn/config.mk`` and use the flow's own variables only.
The hook ``syn/signoff.tcl`` runs at the end of the flow and writes the
figures that the target checks. The tools that run each step, and the hook
that aligns the port clock with the clock tree, are listed in the document
Tools.

Running the layout
------------------

You start the run from the project root:

.. code-block:: sh

   make pnr

The target first synthesizes the design at ``NUM_LANES`` = 2 in the same way
as ``make synth``, into ``build/pnr/synth``. It then clears the earlier layout
and runs the flow from floorplan to the final GDS in ``build/pnr``, taking the
synthesized netlist as the flow's synthesis result. The flow never
synthesizes the design again.

The last run took 472 s in all on four cores, of which the flow took 438 s,
and needed 4.7 GB of memory.
You can give ``PNR_CORES=n`` to use another number of cores. Run one layout at
a time, because a second run clears the same folder.

.. list-table::
   :header-rows: 1

   * - File in ``build/pnr``
     - Contents
   * - ``synth/``
     - netlist and synthesis reports at two lanes
   * - ``results/asap7/oph_top/base/6_final.gds``
     - final layout, with the macros as empty cells
   * - ``results/asap7/oph_top/base/6_final.v``
     - routed netlist
   * - ``results/asap7/oph_top/base/6_final.def``, ``6_final.spef``
     - routed design and its extracted parasitics
   * - ``reports/asap7/oph_top/base/signoff.rpt``
     - slack per corner, slack of the port paths per corner, cells, macros,
       area and routed nets
   * - ``reports/asap7/oph_top/base/signoff_<corner>_<check>.rpt``
     - the five worst setup or hold paths of each corner, in full
   * - ``reports/asap7/oph_top/base/signoff_<corner>_<check>_inputs.rpt``,
       ``signoff_<corner>_<check>_outputs.rpt``
     - the five worst paths from the inputs and to the outputs, with the
       latency of both clocks in full
   * - ``reports/asap7/oph_top/base/5_route_drc.rpt``
     - violations left by the router (empty when there are none)
   * - ``reports/asap7/oph_top/base/6_finish.rpt``
     - the flow's own final timing report
   * - ``flow.log``, ``runtime.txt``, ``logs/``
     - flow output, run time in seconds and the log of each stage

Checks
------

After the flow ends, the target reads the reports and prints one line per
check. It fails when any check fails, when a report is missing or when a
figure cannot be read from it.

.. list-table::
   :header-rows: 1

   * - Check
     - Passes when
   * - Setup, slow corner (WC)
     - worst slack >= 0
   * - Hold, slow corner (WC)
     - worst slack >= 0
   * - Setup, fast corner (BC)
     - worst slack >= 0
   * - Hold, fast corner (BC)
     - worst slack >= 0
   * - Routing
     - every signal net with two or more pins has wires, and the design
       counts as routed
   * - Router DRC
     - no violation listed in ``5_route_drc.rpt`` and a count of 0 in the
       route stage's metrics

The worst slacks of the port paths are written to ``signoff.rpt`` as well
(``input_setup_slack``, ``output_hold_slack`` and so on). They are part of the
four checks above, which take every path.

Timing
------

Timing uses the constraints of the document Synthesis, with the clock
propagated through the built clock tree and parasitics extracted from the
routed wires. The slow corner (WC) is SS at 0.63 V and 100 °C, and the fast
corner (BC) is FF at 0.77 V and 25 °C, with the RVT cells of the platform.
The macros have one Liberty corner, which both corners use.

The port delays count from the virtual clock ``port_clock``, which stands for
the clock of the registers outside the block. From the floorplan on, every
step of the flow gives it the arrival of the built clock tree at the block's
registers as its source latency, so a port path keeps the 60% of the period
that the constraints leave inside the block, counted from the registers'
own clock edge, at the corner that this latency matches (see below). Before
the tree is built both clocks are ideal. Every input
and output has its minimum and maximum delay, so hold is timed at the ports
as well as between registers.

The layout gives ``port_clock`` one source latency for both corners. Its
early value is the earliest arrival at any register at BC, and its late value
lies within the arrivals at WC. Each check at a port therefore matches the
registers at one corner and is stricter than the budget at the other:

.. list-table::
   :header-rows: 1

   * - Port check
     - Latency of ``port_clock``
     - Matches the registers at
     - At the other corner
   * - Input, setup
     - late
     - WC
     - BC input paths are timed about 150 ps to 195 ps tighter
   * - Input, hold
     - early
     - BC
     - WC inputs need about 165 ps to 215 ps of delay, which hold repair adds
   * - Output, setup
     - early
     - BC
     - WC output paths are timed about 165 ps to 215 ps tighter
   * - Output, hold
     - late
     - WC
     - BC outputs need about 150 ps to 195 ps of delay, which hold repair adds

At the matching corner a port path keeps its 60% of the period to within
the skew of the tree (51 ps at WC, 45 ps at BC). At the other corner it is
given less.

Layout settings
---------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Core utilization at floorplan
     - 40%, square core
     - leaves room for the clock tree, the hold buffers and routing of the
       feature selects
   * - Margin between die and core
     - 10 um
     - leaves a routing channel between the pins on the die edge and macros
       that are placed against the core edge, where the pins of the record
       FIFO register files would otherwise sit among the die's pins
   * - Halo around each macro
     - 8 um
     - a soft blockage for cells beside the dense pin rows of the macros,
       and a routing channel between neighbouring macros and beside the pin
       edges of the two record FIFO register files
   * - Placement density
     - 0.45
     - spreads the cells, which take about 25% of the rows beside the
       macros, so that the router finds room at the macro pins
   * - Hold repair margin
     - 20 ps
     - extraction after routing gives a little less hold slack than the
       estimate that repair works from

With a smaller halo or a denser placement the router has left violations
beside the pins of the register files, because the macro placer then sets
them against the core edge or beside another macro's pin edge.

Results
-------

All figures below were measured by ``make pnr`` at 575 MHz on four cores, on
the final RTL of version 1.6, on a machine with eight cores shared with other
jobs. The synthesis at two lanes behind it is in ``build/pnr/synth``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 304,783 (96 of them macros)
   * - Standard cells after layout, without taps and fillers
     - 341,569
   * - Hold buffers in the routed netlist
     - 10,979 (5,620 behind inputs, 2,446 before outputs)
   * - Macros
     - 96
   * - Die
     - 529.55 um x 529.55 um
   * - Core area
     - 259,442.5 um²
   * - Area of standard cells
     - 50,921.0 um²
   * - Area of macros
     - 56,360.1 um²
   * - Utilization of the core, cells and macros
     - 41.4%
   * - Clock arrival at the registers and macros, WC
     - 415 ps to 466 ps after ``i_clk``
   * - Clock arrival at the registers and macros, BC
     - 249 ps to 294 ps after ``i_clk``
   * - Source latency of ``port_clock``, early and late
     - 249.26 ps and 444.31 ps
   * - Worst setup slack, slow corner (WC)
     - +92.74 ps
   * - Worst hold slack, slow corner (WC)
     - +14.58 ps
   * - Worst setup slack, fast corner (BC)
     - +389.06 ps
   * - Worst hold slack, fast corner (BC)
     - +1.72 ps
   * - Router DRC violations
     - 0
   * - Routed nets
     - 350,366 of 350,366
   * - Run time of the flow, four cores
     - 438 s
   * - Peak memory
     - 4.7 GB, in detailed routing

The slack of the paths that start at an input or end at an output is given
below for each corner and check. The latency is that of ``port_clock`` on
the worst path.

.. list-table::
   :header-rows: 1

   * - Corner
     - Check
     - Inputs
     - Outputs
     - Latency of ``port_clock``
   * - WC
     - setup
     - +152.76 ps
     - +175.83 ps
     - 444.31 ps at the inputs, 249.26 ps at the outputs
   * - WC
     - hold
     - +14.58 ps
     - +368.39 ps
     - 249.26 ps at the inputs, 444.31 ps at the outputs
   * - BC
     - setup
     - +389.06 ps
     - +603.98 ps
     - 444.31 ps at the inputs, 249.26 ps at the outputs
   * - BC
     - hold
     - +81.10 ps
     - +28.82 ps
     - 249.26 ps at the inputs, 444.31 ps at the outputs

The macros are the 80 model RAMs of four lanes and two banks (eight
``fakeram7_2048x39`` and 72 ``fakeram7_256x32``), the eight
``fakeram7_256x32`` of the histograms, the two ``fakeregfile_128x64`` of the
record FIFO and the six ``fakeregfile_32x46`` of the second channel's record
buffer.

Worst paths
-----------

.. list-table::
   :header-rows: 1

   * - Check
     - Slack
     - Path
   * - Setup, WC
     - +92.74 ps
     - adder tree of class 4 in the reduce stage of engine 0
       (``gen_tree[3].sum_r[2][0]`` to ``gen_tree[4].sum_r[1][26]``)
   * - Hold, WC
     - +14.58 ps
     - input ``i_dram_rvalid`` to the loader's beat valid,
       ``u_load.beat_valid_r``
   * - Setup, BC
     - +389.06 ps
     - input ``i_rst_n`` to the write response valid of the register bus,
       ``u_csr.u_bus.bvalid_r``
   * - Hold, BC
     - +1.72 ps
     - RAM address register of level 5 in lane 0 of engine 1
       (``gen_bank[1].ram_addr_r[2]``) to its bank 1 RAM macro

The worst input path at WC runs from ``i_rst_n`` to ``u_csr.u_bus.bvalid_r``
(+152.76 ps). It takes 878 ps after its input delay, 263 ps of it in seven
hold buffers on the reset's fan-out. The worst output path at WC runs from
``u_rec.fresh_r[5]`` to ``o_rec_tdata[47]`` (+175.83 ps) through eight hold
buffers. Its hold slack is +99.29 ps at BC and +515.24 ps at WC, so these
buffers were placed for hold at BC.

Notes
-----

* With two banks and the check bits of SECDED, the model RAMs of two lanes
  per engine take 80 macros (20 per lane), the histograms add eight, the
  record FIFO two and the second channel six.
* Hold buffers are the cells that hold repair inserts, named ``hold`` and a
  number in the routed netlist (``BUFx2_ASAP7_75t_R`` and
  ``BUFx4_ASAP7_75t_R``), and are counted as such. The port hold checks
  that bind lie at the corner that the single latency of ``port_clock`` does
  not match (see Timing): at WC for the inputs (+14.58 ps, against +81.10 ps
  at BC) and at BC for the outputs (+28.82 ps, against +368.39 ps at WC).
* ``make pnr`` does not prove the routed netlist equal to the RTL, and it runs
  no DRC on the GDS beyond the router's own checks. The document Netlist
  checks gives the proof and the gate-level test of the routed netlist.
* The full-size design (32 lanes) is not laid out. Its timing is known only
  from synthesis.
