Ophiuroid-BDT synthesis
=======================

The full-size block (two engines of 32 lanes each) is synthesized and timed
at the slow corner of ASAP7 with one 575 MHz clock. The standard cells are the
RVT libraries of the SS corner (NLDM) of the OpenROAD flow's asap7 platform.
The model RAMs of both banks, which hold every word with its SECDED check
bits, the histogram memories and the record FIFO are macros, which synthesis reads as cells of their
own Liberty files, so they stay black boxes. Layout runs at a reduced lane
count, as the README states, so this run is the only timing of the full
design.

Running synthesis
-----------------

You start the run from the project root:

.. code-block:: sh

   make synth

It takes six to nine minutes on four threads (about 400 s of CPU time) and
needs about 5.8 GB of memory. On a machine that is heavily shared with other
jobs it can take over 20 minutes. You can give ``SYNTH_THREADS=n`` to use another
number of threads. The netlist does not depend on it. Run one synthesis at a
time, because a second run writes the same folder.

The target fails when synthesis exits with an error or its run record does
not report a written netlist. It then lists the nets with the most loads in
``fanout.rpt`` (see Fan-out below). At the end it prints the cells, registers,
area and both slack figures described below, then the macro counts. The
netlist (``oph_top.v``) and the reports go to ``build/synth``. The section
Synthesis of the document Tools lists every report file.

What synthesis does
-------------------

Synthesis reads the RTL file list with ``NUM_LANES`` set to 32 and flattens
the design. Besides the mapping to cells, the run is set up as follows:

* The cells that the platform bars from synthesis (the fractional sizes, scan
  flip-flops and clock-gating cells) are not used.
* Every register keeps its polarity, so that the netlist can be proved equal
  to the RTL.
* Registers that hold equal values are kept apart. The RTL sends the walk,
  load, scrub and injection commands from each engine to its lanes through
  registered distribution trees, in which each lane has a last-stage register
  of its own, and it keeps registered copies of wide enables so that no
  register drives more than 32 loads. Merged, these copies would become one
  register per bit for all 32 lanes. Before the trees, a merged walk control register drove
  the tag selects of every lane of its engine through one net of 35 loads,
  and the worst slack by ideal clocks was -297.6 ps.
* Synthesis builds the logic for 85% of the clock period. The clock in the
  constraints is not changed. Built for the full period, the adders of the
  reduce tree and of the leaf accumulators become ripple-carry chains that
  meet the layout estimate with little to spare and miss the clock in the
  reports by ideal clocks.

Constraints
-----------

The constraints are in ``syn/oph_top.sdc``, and times are in picoseconds.
Every input, reset included, and every output has a maximum and a minimum
delay. Logic outside the block is given 40% of the period at each port, which
leaves 60% (1,043.4 ps) for the logic between the port and the first or last
register inside.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Ports
     - Value
   * - Clock ``core_clock``
     - ``i_clk``
     - 1,739 ps period (575 MHz)
   * - Input delay, maximum
     - all inputs but ``i_clk``
     - 695.6 ps (40% of the period)
   * - Input delay, minimum
     - all inputs but ``i_clk``
     - 34.8 ps (2%)
   * - Output delay, maximum
     - all outputs
     - 695.6 ps (40%)
   * - Output delay, minimum
     - all outputs
     - 34.8 ps (2%)

The synchronous reset ``i_rst_n`` is timed as a data input. The constraints
hold no timing exceptions: no false paths, multicycle paths, clock groups or
case analysis. Synthesis times setup only, so the minimum delays serve the
layout run.

Slack figures
-------------

A run gives two slack figures, which you read differently.

The layout estimate times the netlist with estimated wires, the clock tree
and the buffers that repair will add at the ports and on wide nets. Synthesis
prints it in ``synth.log``, and ``make synth`` repeats the line. The
``oph_top`` section at the start of ``paths_by_group.rpt`` shows the latest
paths behind it. These are timed against 85% of the period, and their slack is
260.9 ps lower than the slack against the clock. The sections that follow it
cover single modules (``oph_lane``, ``oph_leaf``, ``oph_fbuf`` and the flop
RAMs). Their paths to module ports end inside the block, so their slack is not
a figure of the block.

The reports by ideal clocks (``summary.rpt``, ``endpoints.rpt``,
``worst_path.rpt`` and the second part of ``paths_by_group.rpt``) take wires by
fan-out alone and no repair, against the full period. Their slack is the more
pessimistic of the two on high-fan-out nets and long adders.

Results
-------

All figures below were measured by ``make synth`` on the full-size design of
version 1.4, with engine fencing, the score histograms and the slice
registers. The second column gives the figures of version 1.2, and the third
those of version 1.1, before SECDED, the scrubber and the distribution trees.

.. list-table::
   :header-rows: 1

   * - Figure
     - Version 1.4
     - Version 1.2
     - Version 1.1
   * - Cells
     - 2,133,044
     - 2,167,238
     - 1,529,478
   * - Registers
     - 554,583
     - 589,196
     - 400,769
   * - Area, cells and macros
     - 1,150,197 um²
     - 1,158,465 um²
     - 997,465 um²
   * - Area of the macros
     - 828,867 um²
     - 826,115 um²
     - 763,854 um²
   * - Worst slack, layout estimate
     - +209 ps
     - +237 ps
     - +254 ps
   * - Worst slack, ideal clocks
     - +170.3 ps
     - +137.4 ps
     - +116.3 ps
   * - Total negative slack, ideal clocks
     - 0 ps
     - 0 ps
     - 0 ps
   * - Largest load count of a register, through buffers and inverters
     - 43
     - 113
     -
   * - Largest driven net
     - 101 loads
     - 286 loads
     - 461 loads
   * - Nets over the slew limit, before repair
     - 39,814
     - 25,683
     - 18,965
   * - Worst slew, before repair (limit 227 ps)
     - 718 ps
     - 718 ps
     - 911 ps
   * - Nets over the capacitance limit, before repair
     - 3,712
     - 3,732
     - 1,677
   * - Nets over the fan-out limit
     - 0
     - 0
     - 0

Fencing, the histograms with their eight memories, and the slice registers
added 2,045 registers and 4,567 um² over version 1.2, of which 2,752 um² are
the histogram macros. The registered decodes of decide and the feature
buffer then removed about 36,700 registers, most of them the feature
buffer's first select stage, which now holds one-hot copies of the index in
place of eight candidate features. Spread over more, shorter nets, the
decodes leave more nets over the slew limit before repair.

The macro counts from ``make synth`` match the memory plan of the
architecture, with two engines of 32 lanes and two model banks. Each bank of
each model RAM is its own instance, so every lane holds 20 model macros and
the block holds 1,280, plus the eight histogram memories and the two register
files of the record FIFO.

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Area (um²)
     - Use
   * - ``fakeram7_2048x39``
     - 128
     - 429,293.7
     - leaf values, one per lane and bank
   * - ``fakeram7_256x32``
     - 1,160
     - 399,022.6
     - node levels 2 to 6, nine per lane and bank (one each for levels 2 to
       4, two for level 5 and four for level 6), and one histogram memory per
       class
   * - ``fakeregfile_128x64``
     - 2
     - 550.4
     - record FIFO, shared by both banks

Node levels 0 and 1 are built from flip-flops (16 and 32 words of 29 bits,
1,392 bits per lane and bank), as ``memories.rpt`` lists.

Worst path groups
-----------------

The table gives the worst endpoint of each group by ideal clocks, from the
``paths_by_group.rpt`` of ``make synth``.

.. list-table::
   :header-rows: 1

   * - Group
     - Worst slack
     - Path
   * - Input to register
     - +286.9 ps
     - ``i_rec_tready`` to the unread count of the record unit,
       ``u_rec.unread_r[7]``
   * - Register to register
     - +170.3 ps
     - the bias select of class 6 to its total in the reduce unit of engine
       1, ``u_reduce.bias_select_r[6][0]`` to ``u_reduce.total_r[6][28]``
   * - Register to output
     - +825.4 ps
     - record FIFO macro to ``o_rec_tdata``
   * - Input to output
     - none
     - no path from an input to an output

By ideal clocks the 20 worst endpoints all lie in the adder trees and totals
of ``u_reduce`` (+170.3 ps to +207.2 ps). By the layout estimate the latest
path runs from the fifth adder level of class 2 in engine 0 to its total,
with 209 ps to spare. In the run before the last fixes to the ingest and the
loader, the worst endpoint by ideal clocks was the ingest's compare of the
armed swap's sequence number (+103.6 ps), with 104 ps to spare by the layout
estimate. The histogram unit, whose write hold is
combinational from the trigger register through the register bus's commit
into the histogram settings, is not among the worst paths. The ideal-clock
slack moves by some tens of picoseconds between runs of nearly equal RTL: a
run of the same design before the decision registers were written byte by
byte gave +121.3 ps and +141 ps. The final RTL differs from the run before
it by a gate in the automatic fence request and two in the CRC enable, and
its worst endpoint moved from the ingest (+103.6 ps) to the adder trees
(+170.3 ps).

Fan-out
-------

``make synth`` runs ``syn/fanout.py`` on the netlist and writes the 12
driven nets with the most loads to ``fanout.rpt``, each with the register or
cell that sets it. The register figures below come from the same script with
``--top 400000``, which lists every driven net and cell. The script follows buffers and inverters, clock inverters
included, back to that cell. It leaves out the clock, the reset and the nets
of tie cells. The netlist has one tie-low net, which holds the unused write
data and address bits of the model RAM macros, and one tie-high net.

The first section of the report lists nets, and the second lists the cells
that set them, each with the loads of every net it reaches through buffers
and inverters. The second section is the one that the fan-out rule of the
unit interfaces (at most 32 loads per register) is checked against. Every
wide register that one enable loads, and every wide word that one select
steers, now goes through ``oph_slice_reg`` or ``oph_slice_mux`` (unit
interfaces, Slice registers), and the ingest sends each engine five copies of
its start. The register bus's write data and strobes are loaded in slices
under registered copies of ``WREADY``, and the histogram settings and the
decision registers are written byte by byte under their own enables, so that
a strobe bit feeds one gate per register. Of the five registers over the rule
in version 1.2 (113, 80, 80, 37 and 37 loads), and the three over it in the
first synthesis of version 1.4 (39, 36 and 36), none is over it now. Five
registers are over it, all copies of the strobe that the bus keeps for the
register groups:

.. list-table::
   :header-rows: 1

   * - Register
     - Loads
     - What it drives
   * - ``u_csr.u_bus.u_write_buffer.data_r[72]`` to ``[75]``
     - 39 to 43
     - the strobe bytes of the control group, which mask the written bits
       of its command registers and select the bytes of the load address and
       of ``SWAP_SEQ``
   * - ``u_csr.u_bus.u_write_buffer.data_r[91]``
     - 36
     - strobe byte 3 of the scrub and injection group

Which copies come out over the rule depends on how synthesis maps the byte
merges. In the run before the last fixes to the ingest and the loader, the
four control-group copies were over it at 41 to 46 loads and the scrub
group's copy was not. In the run before the decision registers were written byte by byte,
19 strobe copies of the control, decision and threshold groups were over it
(up to 73 loads), and so were the loader's readback start (35) and one read
enable copy of the bus (34). At 2 lanes the strobe copies of version 1.2
drive up to 102 loads.

The largest nets are set by gates, not registers: decoded enables that
synthesis builds once and that drive a wide register. The three largest of
the first synthesis of version 1.4 are gone: the register bus's write-data
capture (273 loads), decide's first-stage decode of the event's bank and
region (up to 253) and the feature buffer's staging write decode (272), now
registered one-hot copies decoded a cycle early. The feature select of the
lanes (up to 239) now reads registered one-hot copies in the feature buffer.
The largest net now has 101 loads. Through buffers, 1,491 gates drive more
than 64 pins, the largest 200. In the run before the last fixes, with 1,492
such gates, the largest were the engine's bias-load decode (``bias_bank_r``
and ``bias_beat_r``, 200 pins each), a decode of each leaf's command bank
(192) and the write decode of the merge's metadata queue (168). Gates are not bound
by the register rule, and these nets are left to the buffering of layout.

Open items
----------

* The 39,814 nets over the slew limit and 3,712 over the capacitance limit
  are left to the repair step of layout. The full-size design is not laid
  out, so the repair of these nets at full size has not been shown.
* Five registers drive more than 32 loads, and 1,491 gates drive more than
  64 pins through buffers (Fan-out above).
* Only the slow corner and setup are timed here. Hold and the fast corner are
  timed in the layout run at the reduced lane count.
* ``make synth`` does not prove the full-size netlist equal to the RTL.
