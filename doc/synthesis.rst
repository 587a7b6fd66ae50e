Ophiuroid-BDT synthesis
=======================

The full-size block (two engines of 32 lanes each) is synthesized and timed
at the slow corner of ASAP7 with one 575 MHz clock. The standard cells are the
RVT libraries of the SS corner (NLDM) of the OpenROAD flow's asap7 platform.
The model RAMs of both banks, which hold every word with its SECDED check
bits, the histogram memories, the record FIFO and the feature RAMs of the
second channel's record buffer are macros, which synthesis reads as cells of
their own Liberty files, so they stay black boxes. Layout runs at a reduced
lane count, as the README states, so this run is the only timing of the full
design.

Running synthesis
-----------------

You start the run from the project root:

.. code-block:: sh

   make synth

The last run took about four minutes on four threads (245 s of wall-clock
time, 472 s of CPU time) and needed 5.4 GB of memory. On a machine that is
heavily shared with other jobs it can take over 20 minutes. You can give
``SYNTH_THREADS=n`` to use another number of threads. The netlist does not depend on it. Run one synthesis at a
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
cover single modules (``oph_lane``, ``oph_leaf``, ``oph_reduce``, ``oph_fbuf``
and the flop RAMs). Their paths to module ports end inside the block, so their slack is not
a figure of the block.

The reports by ideal clocks (``summary.rpt``, ``endpoints.rpt``,
``worst_path.rpt`` and the second part of ``paths_by_group.rpt``) take wires by
fan-out alone and no repair, against the full period. Their slack is the more
pessimistic of the two on high-fan-out nets and long adders.

Results
-------

All figures below were measured by ``make synth`` on the full-size design of
version 1.6, which adds the trigger limits (``oph_limit`` after
``oph_decide``, one more pipeline stage, so ``L`` is 74) and the second
sensor channel (``oph_pair`` with its record buffer), with their registers in
the register block. The second column gives the figures of version 1.4, the
third those of version 1.2 and the fourth those of version 1.1, before
SECDED, the scrubber and the distribution trees.

.. list-table::
   :header-rows: 1

   * - Figure
     - Version 1.6
     - Version 1.4
     - Version 1.2
     - Version 1.1
   * - Cells
     - 2,163,322
     - 2,133,044
     - 2,167,238
     - 1,529,478
   * - Registers
     - 562,116
     - 554,583
     - 589,196
     - 400,769
   * - Area, cells and macros
     - 1,155,267 um²
     - 1,150,197 um²
     - 1,158,465 um²
     - 997,465 um²
   * - Area of the macros
     - 829,361 um²
     - 828,867 um²
     - 826,115 um²
     - 763,854 um²
   * - Worst slack, layout estimate
     - +163 ps
     - +209 ps
     - +237 ps
     - +254 ps
   * - Worst slack, ideal clocks
     - +134.4 ps
     - +170.3 ps
     - +137.4 ps
     - +116.3 ps
   * - Total negative slack, ideal clocks
     - 0 ps
     - 0 ps
     - 0 ps
     - 0 ps
   * - Largest load count of a register, through buffers and inverters
     - 34
     - 43
     - 113
     -
   * - Largest driven net
     - 101 loads
     - 101 loads
     - 286 loads
     - 461 loads
   * - Nets over the slew limit, before repair
     - 40,033
     - 39,814
     - 25,683
     - 18,965
   * - Worst slew, before repair (limit 227 ps)
     - 718 ps
     - 718 ps
     - 718 ps
     - 911 ps
   * - Nets over the capacitance limit, before repair
     - 3,713
     - 3,712
     - 3,732
     - 1,677
   * - Nets over the fan-out limit
     - 0
     - 0
     - 0
     - 0

The trigger limits and the second channel added 30,278 cells, 7,533
registers and 5,070 um² over version 1.4, with the record FIFO's output hold
(136 registers, below), of which 494 um² are the six
register files of the record buffer. The rest is the logic and the flops of
the two new units and of their registers.
Fencing, the histograms with their eight memories, and the slice registers of
version 1.4 had added 2,045 registers and 4,567 um² over version 1.2, before
the registered decodes of decide and the feature buffer removed about 36,700
registers.

The macro counts from ``make synth`` match the memory plan of the
architecture, with two engines of 32 lanes and two model banks. Each bank of
each model RAM is its own instance, so every lane holds 20 model macros and
the block holds 1,280, plus the eight histogram memories, the two register
files of the record FIFO and the six of the second channel, 1,296 in all.
The record buffer keeps the features of each of its 32 entries in two RAMs of
32 words of 136 bits (one per record beat, eight features and their invalid
flags), and the RAM wrapper maps each RAM to three ``fakeregfile_32x46`` side
by side.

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
   * - ``fakeregfile_32x46``
     - 6
     - 494.5
     - features of the second channel's record buffer, three per beat

Node levels 0 and 1 are built from flip-flops (16 and 32 words of 29 bits,
1,392 bits per lane and bank), as ``memories.rpt`` lists.

Worst path groups
-----------------

The worst endpoint by ideal clocks (``endpoints.rpt``) is an input path:
``i_rec_tready`` to ``u_rec.unread_r[7]``, at +134.4 ps. The record FIFO's
read enable, formed from ``i_rec_tready``, now also loads the 16 copies of
the select that holds the output beat while the sink stalls, because the
register file's output is unknown after a cycle without a read. The same path
was +247.1 ps before that change. The worst register-to-register endpoint is
the total of class 6 in the reduce unit of engine 0
(``u_reduce.bias_select_r[6][0]`` to ``u_reduce.total_r[6][28]``), at
+167.8 ps, and the 17 endpoints that follow it lie in the adder trees and
totals of ``u_reduce`` and the histogram's bin difference (+174.7 ps to
+189.4 ps). By the layout estimate the latest path runs from a leaf result
of lane 15 in engine 1 through the first adder level of class 6, with 163 ps
to spare. Among the layout estimate's paths to outputs, the record FIFO's
register file to ``o_rec_tdata`` through the output hold's select is the
latest, at +88.6 ps against 85% of the period (+349 ps against the clock).
The ideal-clock slack moves by some tens of picoseconds between runs of nearly
equal RTL: the run of this version before the output hold gave +176.2 ps and
+110 ps by the layout estimate.

Fan-out
-------

``make synth`` runs ``syn/fanout.py`` on the netlist and writes the 12
driven nets with the most loads to ``fanout.rpt``, each with the register or
cell that sets it. The register figures below come from the same script with
``--top 400000``, which lists the 400,000 nets and the 400,000 cells with the
most loads, down to three loads, so every register and gate over the rules
below is in it. The script follows buffers and inverters, clock inverters
included, back to that cell. It leaves out the clock, the reset and the nets
of tie cells. The netlist has one tie-low net, which holds the unused write
data and address bits of the model RAM macros, and one tie-high net.

The first section of the report lists nets, and the second lists the cells
that set them, each with the loads of every net it reaches through buffers
and inverters. The second section is the one that the fan-out rule of the
unit interfaces (at most 32 loads per register) is checked against. Every
wide register that one enable loads, and every wide word that one select
steers, goes through ``oph_slice_reg`` or ``oph_slice_mux`` (unit
interfaces, Slice registers), and the ingest sends each engine five copies of
its start. The register bus's write data and strobes are loaded in slices
under registered copies of ``WREADY``, the limit maps and the bucket
registers take copies of their own, and the histogram settings and the
decision registers are written byte by byte under their own enables, so that
a strobe bit feeds one gate per register. Four registers are over the rule:

.. list-table::
   :header-rows: 1

   * - Register
     - Loads
     - What it drives
   * - ``u_merge.u_event_select.select_r[3]`` and ``[7]``
     - 34
     - copies of the merge's event select, each steering a slice of the
       merged event
   * - ``u_pair.placed_r[3]`` and ``[18]``
     - 33
     - the record buffer's placement flags of entries 3 and 18, which load
       the entry's coordinate, age and arrival order

Which registers come out over the rule depends on how synthesis maps the
selects and enables. In earlier runs of this version the ingest's metadata
bits (33 to 36 loads), two register-bus
registers (34 and 35) and the first copies of the record buffer's staging
word load (33 and 34) were over it instead; the load copies now steer 16 bits
each, and the output hold's copies 8 bits each (19 loads). In version 1.4 the
five over the rule were the strobe copies of the control group (39 to 43
loads) and strobe byte 3 of the scrub and injection group (36), and in
earlier runs of version 1.4 up to 19 copies were over it (up to 73 loads).

The largest nets are set by gates, not registers: decoded enables that
synthesis builds once and that drive a wide register. The largest net has
101 loads, as in version 1.4, and is set by an ``OR2x4`` gate. Through
buffers and inverters, 973 gates drive more than 64 pins, the largest 200.
The cell section also lists 521 macros with more than 64 pins,
because a macro's loads are summed over all of its read data pins. Of the 32
gates with 200 pins, the two traced (one in each engine) decode the engine's
bias load from ``bias_bank_r`` and ``bias_beat_r``, as in version 1.4, and
128 gates follow with 192 pins. Gates are not bound by the register rule, and
these nets are left to the buffering of layout.

Open items
----------

* The 40,033 nets over the slew limit and 3,713 over the capacitance limit
  are left to the repair step of layout. The full-size design is not laid
  out, so the repair of these nets at full size has not been shown.
* Four registers drive more than 32 loads, and 973 gates drive more than 64
  pins through buffers (Fan-out above).
* Only the slow corner and setup are timed here. Hold and the fast corner are
  timed in the layout run at the reduced lane count.
* ``make synth`` does not prove the full-size netlist equal to the RTL.
