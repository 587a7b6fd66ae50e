Ophiuroid-BDT layout
====================

The block is placed and routed on ASAP7 at 575 MHz with two lanes per engine
(``NUM_LANES`` = 2). Both engines with both model banks, the ingest, merge,
decide, loader, record FIFO and register block are laid out whole, from the
same RTL and constraints as the full-size synthesis. Only the lane count is
reduced. At 32 lanes the design holds about 1.5 million cells and 1,410
macros (see the document Synthesis), which is beyond the layout run's reach.
The feature buffers keep their full size at any lane count, so the two-lane
build still contains 225,189 cells after synthesis, 90 of them macros. Every
unit of the full design appears in it, and only the adder tree of
``oph_reduce`` is narrower than at 32 lanes.

The layout runs the stock OpenROAD flow scripts on the platform ``asap7``.
The settings are in ``syn/config.mk`` and use the flow's own variables only.
The hook ``syn/signoff.tcl`` runs at the end of the flow and writes the
figures that the target checks. The tools that run each step are listed in
the section Layout of the document Tools.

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

The run takes about 10 minutes on four cores and needs about 3.6 GB of memory.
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
     - slack per corner, cells, macros, area and routed nets
   * - ``reports/asap7/oph_top/base/signoff_<corner>_<check>.rpt``
     - the five worst setup or hold paths of each corner, in full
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

Timing uses the constraints of the document Synthesis, with the clock
propagated through the built clock tree and parasitics extracted from the
routed wires. Every input and output has its minimum and maximum delay, so
hold is timed at the ports as well as between registers. The slow corner
(WC) is SS at 0.63 V and 100 °C, and the fast corner (BC) is FF at 0.77 V and
25 °C, with the RVT cells of the platform. The macros have one Liberty corner,
which both corners use.

Layout settings
---------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Core utilization at floorplan
     - 40%, square core, 2 um margin
     - leaves room for the clock tree, the hold buffers and routing of the
       feature selects
   * - Halo around each macro
     - 2 um
     - matches the halo of the platform's macro power grid
   * - Placement density
     - 0.55
     - spreads the cells, which take about 24% of the rows beside the macros
   * - Hold repair margin
     - 20 ps
     - extraction after routing gives about 5 ps less hold slack than the
       estimate that repair works from

Results
-------

All figures below were measured by ``make pnr`` at 575 MHz and four cores, on
a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 225,189 (225,099 standard cells, 69,196 of them registers, and 90
       macros)
   * - Standard cells after layout, without taps and fillers
     - 263,638
   * - Macros
     - 90
   * - Die
     - 464.83 um x 464.83 um
   * - Core area
     - 212,220.5 um²
   * - Area of standard cells
     - 38,954.3 um²
   * - Area of macros
     - 49,208.2 um²
   * - Utilization of the core, cells and macros
     - 41.5%
   * - Worst setup slack, slow corner (WC)
     - +108.28 ps
   * - Worst hold slack, slow corner (WC)
     - +37.78 ps
   * - Worst setup slack, fast corner (BC)
     - +572.63 ps
   * - Worst hold slack, fast corner (BC)
     - +12.92 ps
   * - Router DRC violations
     - 0
   * - Routed nets
     - 271,019 of 271,019
   * - Run time, four cores
     - 9 min 29 s in all, of which 549 s in the flow (about 20 s is
       synthesis)
   * - Peak memory
     - 3.6 GB, in detailed routing

The macros are the 88 model RAMs of four lanes and two banks (eight
``fakeram7_2048x39``, 56 ``fakeram7_256x32`` and 24 ``fakeram7_64x25``) and
the two ``fakeregfile_128x64`` of the record FIFO.

Worst paths
-----------

.. list-table::
   :header-rows: 1

   * - Check
     - Slack
     - Path
   * - Setup, WC
     - +108.28 ps
     - input ``i_feat_tvalid`` to the coordinate register of ``u_ingest``
   * - Hold, WC
     - +37.78 ps
     - first to second bank select register of level 5 in lane 1 of
       engine 0
   * - Setup, BC
     - +572.63 ps
     - record FIFO macro to ``o_rec_tdata``
   * - Hold, BC
     - +12.92 ps
     - leaf address register of bank 0, lane 0, engine 0 to its leaf RAM

Notes
-----

* The architecture estimates about 110,000 cells and 44 macros for two
  lanes, for a single model bank. With two banks synthesis gives 225,189
  cells, the model RAMs double to 88 macros, and the record FIFO adds two.
* The layout closed with the settings above, which are those of the
  single-bank layout. The larger die comes from the same 40% utilization.
* The clock reaches the registers and macros about 340 ps to 460 ps after
  ``i_clk`` at the slow corner, while the minimum input delay is 34.8 ps.
  Hold repair therefore places delay buffers behind most inputs (15,323 hold
  buffers in all, 10,889 after the clock tree and 4,434 after global
  routing), and these buffers lie on the latest setup path, which starts at
  an input.
* ``make pnr`` does not prove the routed netlist equal to the RTL, and it runs
  no DRC on the GDS beyond the router's own checks. The document Netlist
  checks gives the proof and the gate-level test of the routed netlist.
* The full-size design (32 lanes) is not laid out. Its timing is known only
  from synthesis.
