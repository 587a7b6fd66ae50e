Ophiuroid-BDT layout
====================

The block is placed and routed on ASAP7 at 575 MHz with two lanes per engine
(``NUM_LANES`` = 2). Both engines with both model banks, the ingest, the
second channel's record buffer, the merge, decide, the trigger limiter, the
loader, the record FIFO and the register block are laid out whole, from the
same RTL and constraints as the full-size synthesis. Only the lane count is reduced. At
32 lanes the design holds about 2.2 million cells and 1,296 macros (see the
document Synthesis), which is beyond the layout run's reach. The feature
buffers keep their full size at any lane count, so the two-lane build still
contains 303,155 cells after synthesis, 96 of them macros. Every
unit of the full design appears in it, and only the adder tree of
``oph_reduce`` and the distribution trees to the lanes are narrower than at
32 lanes.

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

The last run took 838 s (about 14 minutes) on four cores and needed 5.0 GB
of memory. On a machine that is heavily shared with other jobs it can take
45 minutes.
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
     - 40%, square core
     - leaves room for the clock tree, the hold buffers and routing of the
       feature selects
   * - Margin between die and core
     - 10 um
     - leaves a routing channel between the pins on the die edge and macros
       that are placed against the core edge
   * - Halo around each macro
     - 8 um
     - a soft blockage for cells beside the dense pin rows of the macros,
       and a routing channel between neighbouring macros
   * - Placement density
     - 0.45
     - spreads the cells, which take about 27% of the rows beside the
       macros
   * - Hold repair margin
     - 20 ps
     - extraction after routing gives a little less hold slack than the
       estimate that repair works from

The margin and the halo were 2 um each in version 1.1. With those values the
macros of this version were placed so that the two register files of the
record FIFO sat against the bottom edge of the core, among 330 of the 608 pins
of that edge. The router then left 50 violations (spacing, end-of-line and
short violations on metal 3 to 6 and the vias between them), all on pins of
the two register files. With the settings above the macro placer found
another arrangement, which routed without a violation. The two changes were
made together, so the share of each in the result is not known.

The fan-out copies moved the cells again. With a halo of 4 um the first run
on the final RTL placed the two register files of the record FIFO side by
side at the top edge of the core, 4 um apart, and the router left 479
violations (metal spacing, end-of-line, corner spacing and 15 shorts on metal
4) in the channel between them, so the run failed in extraction. A run on the
RTL before the per-bit selects became continuous assignments, with the same
settings, had routed with none. The halo was then 6 um.

The histogram memories of version 1.4 moved the macros again. With a halo of
6 um the first run on the final RTL placed one register file of the record
FIFO against the top edge of the core with its pin edge beside a histogram
memory, and the router left 304 violations (metal spacing, shorts, end-of-line
and corner spacing on metal 4) along that pin edge, so the run failed in
extraction. The halo is now 7 um, with which the second run routed without a
violation.

The registered decodes of decide and the feature buffer moved the cells
again. With a halo of 7 um and a placement density of 0.55 the first run on
that RTL left 106 violations (metal spacing, end-of-line and 13 shorts on
metal 4, cut spacing on vias 4 and 6), most of them beside pins hemmed in by
obstructions near the right edge of the core, so the run failed in
extraction. On the next RTL two runs were then made side by side, one with a
halo of 8 um and one with a placement density of 0.50. Both routed without a
violation (setup slack at WC +36.44 ps with the wider halo, +123.99 ps with
the lower density), and the density of 0.50 was kept.

The last fixes to the ingest and the loader moved the cells once more. With
a density of 0.50 the first run on the final RTL left 3 violations
(end-of-line and metal spacing on metal 4) at a pin of one register file of
the record FIFO, so the run failed. Two runs were then made side by side, one
with a halo of 8 um and one with a placement density of 0.45. Both routed
without a violation (setup slack at WC +14.38 ps with the wider halo,
+79.15 ps with the lower density), and the density of 0.45 was kept.

The trigger limits and the second channel of version 1.6 add the six
``fakeregfile_32x46`` of the record buffer, which ``syn/config.mk`` lists
with the other macros. The first run on this RTL, with a halo of 7 um and a
density of 0.45, routed without a violation (setup slack at WC +47.10 ps).
Later changes to the record buffer moved the cells again. With the same
settings a run on the RTL before the record FIFO's output hold routed without
a violation but missed setup at WC by 11.97 ps, on a path from the input
``i_feat_tlast`` to ``u_ingest.seq_r[7]`` through about 30 hold buffers, and
the first run on the final RTL left 78 violations (cut spacing on via 4 and
end-of-line keep-out on metals 4 and 5, beside the pins of a register file),
so it failed in extraction. The next run, with a halo of 8 um, routed without
a violation and met every check, and the halo of 8 um was kept.

Results
-------

All figures below were measured by ``make pnr`` at 575 MHz and four cores
on version 1.6. The second column gives the same target on version 1.4, the
third on version 1.2 and the fourth on version 1.1.

.. list-table::
   :header-rows: 1

   * - Figure
     - Version 1.6
     - Version 1.4
     - Version 1.2
     - Version 1.1
   * - Cells after synthesis
     - 303,813 (96 of them macros)
     - 270,932 (90 of them macros)
     - 266,263
     - 225,189
   * - Standard cells after layout, without taps and fillers
     - 350,001
     - 305,769
     - 300,942
     - 263,638
   * - Macros
     - 96
     - 90
     - 82
     - 90
   * - Die
     - 529.47 um x 529.47 um
     - 516.23 um x 516.23 um
     - 507.25 um x 507.25 um
     - 464.83 um x 464.83 um
   * - Core area
     - 259,250.0 um²
     - 245,952.5 um²
     - 237,168.0 um²
     - 212,220.5 um²
   * - Area of standard cells
     - 51,688.2 um²
     - 45,957.3 um²
     - 45,252.7 um²
     - 38,954.3 um²
   * - Area of macros
     - 56,360.1 um²
     - 55,747.2 um²
     - 52,938.3 um²
     - 49,208.2 um²
   * - Utilization of the core, cells and macros
     - 41.7%
     - 41.4%
     - 41.4%
     - 41.5%
   * - Worst setup slack, slow corner (WC)
     - +4.19 ps
     - +79.15 ps
     - +72.71 ps
     - +108.28 ps
   * - Worst hold slack, slow corner (WC)
     - +36.81 ps
     - +40.00 ps
     - +28.72 ps
     - +37.78 ps
   * - Worst setup slack, fast corner (BC)
     - +461.50 ps
     - +562.20 ps
     - +564.38 ps
     - +572.63 ps
   * - Worst hold slack, fast corner (BC)
     - +9.98 ps
     - +12.15 ps
     - +14.34 ps
     - +12.92 ps
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
   * - Routed nets
     - 358,860 of 358,860
     - 314,133 of 314,133
     - 308,401 of 308,401
     - 271,019 of 271,019
   * - Run time of the flow, four cores
     - 1,084 s
     - 370 s
     - 1,061 s
     - 9 min 29 s in all
   * - Peak memory
     - 4.7 GB, in detailed routing
     - 4.1 GB, in detailed routing
     - 4.1 GB
     - 3.6 GB

This run is the third on the final RTL of version 1.6, made on a machine
shared with other jobs. The synthesis at two lanes behind it is in
``build/pnr/synth``.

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
     - +4.19 ps
     - input ``i_rst_n``, behind hold buffers, to the loader's read address
       valid, ``u_load.ar_valid_r``
   * - Hold, WC
     - +36.81 ps
     - control pipeline of engine 1 (``control_r[26][34]`` to
       ``control_r[27][34]``)
   * - Setup, BC
     - +461.50 ps
     - record FIFO macro to ``o_rec_tdata[27]`` through the output hold's
       select
   * - Hold, BC
     - +9.98 ps
     - leaf RAM address register of lane 0 in engine 0
       (``u_leaf.gen_bank[1].ram_addr_r[1]``) to its bank 1 leaf RAM macro

Notes
-----

* With two banks and the check bits of SECDED, the model RAMs of two lanes
  per engine take 80 macros (20 per lane), the histograms add eight, the
  record FIFO two and the second channel six.
* The clock reaches the registers of the worst paths at the slow corner 409 ps
  to 436 ps after ``i_clk``, while the minimum input delay is 34.8 ps. Hold
  repair therefore places delay buffers behind most inputs (24,360 hold
  buffers in the routed netlist). These buffers lie on the latest setup path,
  which starts at an input port, and the margin they leave at WC changes by
  tens of picoseconds from run to run (+47.10 ps, -11.97 ps and +4.19 ps in
  the three runs of this version).
* ``make pnr`` does not prove the routed netlist equal to the RTL, and it runs
  no DRC on the GDS beyond the router's own checks. The document Netlist
  checks gives the proof and the gate-level test of the routed netlist.
* The full-size design (32 lanes) is not laid out. Its timing is known only
  from synthesis.
