Ophiuroid-BDT layout
====================

The block is placed and routed on ASAP7 at 575 MHz with two lanes per engine
(``NUM_LANES`` = 2). Both engines, the ingest, merge, decide, loader, record
FIFO and register block are laid out whole, from the same RTL and constraints
as the full-size synthesis. Only the lane count is reduced. At 32 lanes the
design holds over 1.1 million cells and 706 macros (see the document
Synthesis), which is beyond the layout run's reach. The feature buffers keep
their full size at any lane count, so the two-lane build still contains
188,516 cells after synthesis. Every unit of the full design appears in it,
and only the adder tree of ``oph_reduce`` is narrower than at 32 lanes.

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

The run takes about 7 minutes on four cores and needs about 3.4 GB of memory.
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
     - spreads the cells, which take about 30% of the rows
   * - Hold repair margin
     - 20 ps
     - extraction after routing gives about 5 ps less hold slack than the
       estimate that repair works from

Results
-------

All figures below were measured by ``make pnr``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 188,516 (58,788 registers)
   * - Standard cells after layout, without taps and fillers
     - 217,569
   * - Macros
     - 46
   * - Die
     - 375.41 um x 375.41 um
   * - Area of standard cells
     - 32,669 um²
   * - Area of macros
     - 24,885 um²
   * - Utilization of the core, cells and macros
     - 41.8%
   * - Worst setup slack, slow corner (WC)
     - +116.27 ps
   * - Worst hold slack, slow corner (WC)
     - +38.71 ps
   * - Worst setup slack, fast corner (BC)
     - +608.22 ps
   * - Worst hold slack, fast corner (BC)
     - +14.59 ps
   * - Router DRC violations
     - 0
   * - Routed nets
     - 222,921 of 222,921
   * - Run time, four cores
     - about 7 minutes (312 s in the flow)

The macros are the 44 model RAMs of four lanes (four ``fakeram7_2048x39``,
28 ``fakeram7_256x32`` and 12 ``fakeram7_64x25``) and the two
``fakeregfile_128x64`` of the record FIFO.

Worst paths
-----------

.. list-table::
   :header-rows: 1

   * - Check
     - Slack
     - Path
   * - Setup, WC
     - +116.27 ps
     - input ``i_feat_tvalid`` to the sequence number register of ``u_ingest``
   * - Hold, WC
     - +38.71 ps
     - one threshold register of a level-5 lane stage to the next
   * - Setup, BC
     - +608.22 ps
     - record FIFO macro to ``o_rec_tdata``
   * - Hold, BC
     - +14.59 ps
     - level 6 address register of lane 1 to its node RAM

Notes
-----

* The architecture's estimate of about 110,000 cells and 44 macros for two
  lanes is low. Synthesis gives 188,516 cells, and the record FIFO adds two
  macros to the 44 model RAMs.
* The clock tree has a latency of about 350 ps to 400 ps at the slow corner,
  while the minimum input delay is 34.8 ps. Hold repair therefore places
  delay buffers behind most inputs (15,165 hold buffers in all), and these
  buffers lie on the latest setup path, which starts at an input.
* ``make pnr`` does not prove the routed netlist equal to the RTL, and it runs
  no DRC on the GDS beyond the router's own checks.
* The full-size design (32 lanes) is not laid out. Its timing is known only
  from synthesis.
