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
  registered distribution trees, in which each register of the last stage
  serves four lanes. Merged, these copies would become one register per bit
  for all 32 lanes. Before the trees, a merged walk control register drove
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
The column for version 1.1 gives the figures of the same target on the
design before SECDED, the scrubber and the distribution trees were added.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Version 1.1
   * - Cells
     - 2,091,056
     - 1,529,478
   * - Registers
     - 552,618
     - 400,769
   * - Area, cells and macros
     - 1,147,075 um²
     - 997,465 um²
   * - Area of the macros
     - 826,115 um²
     - 763,854 um²
   * - Worst slack, layout estimate
     - +249 ps
     - +254 ps
   * - Worst slack, ideal clocks
     - +175.5 ps
     - +116.3 ps
   * - Total negative slack, ideal clocks
     - 0 ps
     - 0 ps
   * - Nets over the slew limit, before repair
     - 21,160
     - 18,965
   * - Worst slew, before repair (limit 227 ps)
     - 652 ps
     - 911 ps
   * - Nets over the capacitance limit, before repair
     - 12
     - 1,677
   * - Nets over the fan-out limit
     - 0
     - 0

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
     - +273.2 ps
     - ``i_rst_n`` to the read signature of lane 0 of engine 0,
       ``u_leaf.u_read_signature.signature_r[23]``
   * - Register to register
     - +175.5 ps
     - third to fourth adder level of class 1 in ``u_reduce`` of engine 0,
       ``gen_tree[3].sum_r[1][0]`` to ``gen_tree[4].sum_r[0][26]``
   * - Register to output
     - +825.4 ps
     - record FIFO macro to ``o_rec_tdata``
   * - Input to output
     - none
     - no path from an input to an output

Both slack figures are set in the adder trees of ``u_reduce``. By ideal
clocks the 20 worst endpoints of ``endpoints.rpt`` all lie in these trees,
the first at the register-to-register path in the table. By the layout
estimate the latest path runs from the second to the third adder level of
class 6 in engine 0 (``gen_tree[2].sum_r[1][0]`` to
``gen_tree[3].sum_r[0][26]``), with 249 ps to spare. In the same estimate the
latest input path runs from ``i_rst_n`` to ``u_scrub.node_done_r[0]`` of
engine 1 (+370.1 ps), and the latest output path from
``u_decide.decision_r[316]`` to ``o_trig_parity_err`` (+323.1 ps).

Fan-out
-------

``make synth`` runs ``syn/fanout.py`` on the netlist and writes the 12
driven nets with the most loads to ``fanout.rpt``, each with the register or
cell that sets it. The script follows buffers and inverters back to that
cell. It leaves out the clock, the reset and the nets of tie cells. The
netlist has one tie-low net, with 6,037 loads, which holds the unused write
data and address bits of the model RAM macros, and one tie-high net.

.. list-table::
   :header-rows: 1

   * - Loads
     - Net, set by
     - Version 1.1
   * - 358, 345, 333 and 323
     - the bank bit of one last-stage register of the load tree of engine 1
       (``u_load_tree.gen_broadcast.gen_stage[2].node_r[4][127]``), split by
       synthesis into four nets behind an inverter and three buffers
     - 461, an OR of the reset and a clear
   * - 339 to 319
     - the ``result_load`` bit of a last-stage register of the walk tree
       (``u_walk_tree.gen_broadcast.gen_stage[2].node_r[n][0]``), six of the
       twelve nets
     - 386, the ``result_load`` registers
   * - 329
     - the first-stage valid flag of the decision pipeline,
       ``u_decide.s1_valid_r``, behind an inverter
     -
   * - 323
     - the bank bit of a last-stage register of the load tree of engine 0
       (``node_r[7][127]``)
     -

The largest net of version 1.1 is gone, and the largest net is now 103 loads
smaller. Each last-stage register of a tree serves four lanes. Where
synthesis has split the loads of a register over several nets, as for the
bank bit above, the register appears once for each net. These nets are left
to the buffering of layout.

Open items
----------

* The 21,160 nets over the slew limit and 12 over the capacitance limit are
  left to the repair step of layout. The worst slew (652 ps against a limit
  of 227 ps) is on the node write data of a lane (``u_lane.write_data_r``),
  each bit of which drives 59 pins: the write data of all 18 node RAM macros
  of its lane and the flop levels. The worst capacitance (97.3 fF against a
  limit of 92.2 fF) is on the bank select ``u_reduce.class_bank_r[7]`` of
  engine 1, with 101 loads. The full-size design is not laid out, so the
  repair of these nets at full size has not been shown.
* Only the slow corner and setup are timed here. Hold and the fast corner are
  timed in the layout run at the reduced lane count.
* ``make synth`` does not prove the full-size netlist equal to the RTL.
