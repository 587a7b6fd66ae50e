Ophiuroid-BDT synthesis
=======================

The full-size block (two engines of 32 lanes each) is synthesized and timed
at the slow corner of ASAP7 with one 575 MHz clock. The standard cells are the
RVT libraries of the SS corner (NLDM) of the OpenROAD flow's asap7 platform.
The model RAMs of both banks, which hold every word with its SECDED check
bits, and the record FIFO are macros, which synthesis reads as cells of their
own Liberty files, so they stay black boxes. Layout runs at a reduced lane
count, as the README states, so this run is the only timing of the full
design.

Running synthesis
-----------------

You start the run from the project root:

.. code-block:: sh

   make synth

It takes six to nine minutes on four threads (about 400 s of CPU time) and
needs about 5.6 GB of memory. On a machine that is heavily shared with other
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

All figures below were measured by ``make synth`` on the full-size design.
The second column gives the figures of the same target before the fan-out
copies (the registers that drive at most 32 loads, see Fan-out), and the
third those of version 1.1, before SECDED, the scrubber and the distribution
trees.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Before the copies
     - Version 1.1
   * - Cells
     - 2,167,238
     - 2,091,056
     - 1,529,478
   * - Registers
     - 589,196
     - 552,618
     - 400,769
   * - Area, cells and macros
     - 1,158,465 um²
     - 1,147,075 um²
     - 997,465 um²
   * - Area of the macros
     - 826,115 um²
     - 826,115 um²
     - 763,854 um²
   * - Worst slack, layout estimate
     - +237 ps
     - +249 ps
     - +254 ps
   * - Worst slack, ideal clocks
     - +137.4 ps
     - +175.5 ps
     - +116.3 ps
   * - Total negative slack, ideal clocks
     - 0 ps
     - 0 ps
     - 0 ps
   * - Largest load count of a register, through buffers and inverters
     - 113
     - 1,976
     -
   * - Largest driven net
     - 286 loads
     - 358 loads
     - 461 loads
   * - Nets over the slew limit, before repair
     - 25,683
     - 21,160
     - 18,965
   * - Worst slew, before repair (limit 227 ps)
     - 718 ps
     - 652 ps
     - 911 ps
   * - Nets over the capacitance limit, before repair
     - 3,732
     - 12
     - 1,677
   * - Nets over the fan-out limit
     - 0
     - 0
     - 0

The copies add 36,578 registers (6.6%) and 11,390 um² of cell area (1.0%).
Most of the new slew and capacitance violations are on nets of single-size
registers that now drive up to 32 loads each, which the repair step of layout
resizes or buffers.

The macro counts from ``make synth`` match the memory plan of the
architecture, with two engines of 32 lanes and two model banks. Each bank of
each model RAM is its own instance, so every lane holds 20 model macros and
the block holds 1,280, plus the two register files of the record FIFO.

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
     - 1,152
     - 396,270.7
     - node levels 2 to 6, nine per lane and bank (one each for levels 2 to
       4, two for level 5 and four for level 6)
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
     - +304.5 ps
     - ``i_rec_tready`` to the unread count of the record unit,
       ``u_rec.unread_r[7]``
   * - Register to register
     - +137.4 ps
     - second to third adder level of class 6 in ``u_reduce`` of engine 0,
       ``gen_tree[2].sum_r[3][0]`` to ``gen_tree[3].sum_r[1][25]``
   * - Register to output
     - +825.4 ps
     - record FIFO macro to ``o_rec_tdata``
   * - Input to output
     - none
     - no path from an input to an output

Both slack figures are set in the adder trees of ``u_reduce``. By ideal
clocks the 20 worst endpoints of ``endpoints.rpt`` all lie in these trees,
the first at the register-to-register path in the table. By the layout
estimate the latest path runs from the third to the fourth adder level of
class 7 in engine 0 (``gen_tree[3].sum_r[2][0]`` to
``gen_tree[4].sum_r[1][27]``), with 237 ps to spare. The ideal-clock slack of
these adders moves by some tens of picoseconds between runs of nearly equal
RTL (+168.7 ps in a run before the per-bit selects became continuous
assignments).

Fan-out
-------

``make synth`` runs ``syn/fanout.py`` on the netlist and writes the 12
driven nets with the most loads to ``fanout.rpt``, each with the register or
cell that sets it. The script follows buffers and inverters back to that
cell. It leaves out the clock, the reset and the nets of tie cells. The
netlist has one tie-low net, with 6,037 loads, which holds the unused write
data and address bits of the model RAM macros, and one tie-high net.

The first section of the report lists nets, and the second lists the cells
that set them, each with the loads of every net it reaches through buffers
and inverters. The second section is the one that the fan-out rule of the
unit interfaces (at most 32 loads per register) is checked against. In the
run above, every register of the distribution trees, the lanes, the feature
buffer, the reduce unit, decide, the loader and the register bus is at 32
loads or fewer. Five registers are over it:

.. list-table::
   :header-rows: 1

   * - Register
     - Loads
     - What it drives
   * - ``u_rec.write_beat_r[1]``
     - 113
     - the beat select of the record unit's write data
   * - ``u_ingest.start_r[1]``, ``u_ingest.start_r[0]``
     - 80, 80
     - the start of an event at each engine's control pipeline and feature
       buffer
   * - ``u_csr.u_scrub.first_r[4]``
     - 37
     - the decode of the first flipped bit of ``ECC_INJECT_BITS``
   * - ``u_ingest.swap_done_r``
     - 37
     - the swap flag at the bank registers and the register block

Before the copies the largest register was a last-stage register of the walk
tree, whose ``result_load`` bit reached 1,976 pins of four lanes.

The largest nets are now set by gates, not registers: decoded enables that
synthesis builds once and that drive a wide register. The largest net, 286
loads, is set by a gate of both engines' result valid bits in front of the
merge, and the largest cell, 645 loads through buffers, loads the record
unit's held decision on an accepted decision (``u_rec.record_r``). Gates are not
bound by the rule, and these nets are left to the buffering of layout.

Open items
----------

* The 25,683 nets over the slew limit and 3,732 over the capacitance limit
  are left to the repair step of layout. The full-size design is not laid
  out, so the repair of these nets at full size has not been shown.
* Five registers drive more than 32 loads (table above).
* Only the slow corner and setup are timed here. Hold and the fast corner are
  timed in the layout run at the reduced lane count.
* ``make synth`` does not prove the full-size netlist equal to the RTL.
