Ophiuroid-BDT synthesis
=======================

The full-size block (two engines of 32 lanes each) is synthesized and timed
at the slow corner of ASAP7 with one 575 MHz clock. The standard cells are the
RVT libraries of the SS corner (NLDM) of the OpenROAD flow's asap7 platform.
The model RAMs of both banks and the record FIFO are macros, which synthesis
reads as cells of their own Liberty files, so they stay black boxes. Layout
runs at a reduced lane count, as the README states, so this run is the only
timing of the full design.

Running synthesis
-----------------

You start the run from the project root:

.. code-block:: sh

   make synth

It takes about two minutes on four threads and needs about 4.7 GB of memory.
You can give ``SYNTH_THREADS=n`` to use another number of threads. The netlist
does not depend on it. Run one synthesis at a time, because a second run
writes the same folder.

The target fails when synthesis exits with an error or its run record does
not report a written netlist. At the end it prints the cells, registers, area
and both slack figures described below, then the macro counts. The netlist
(``oph_top.v``) and the reports go to ``build/synth``. The section Synthesis
of the document Tools lists every report file.

What synthesis does
-------------------

Synthesis reads the RTL file list with ``NUM_LANES`` set to 32 and flattens
the design. Besides the mapping to cells, the run is set up as follows:

* The cells that the platform bars from synthesis (the fractional sizes, scan
  flip-flops and clock-gating cells) are not used.
* Every register keeps its polarity, so that the netlist can be proved equal
  to the RTL.
* Registers that hold equal values are kept apart. The RTL copies the walk
  control once per group of four lanes and carries the slot number in every
  lane, so that no single register drives all 32 lanes. Merged, one register
  drove the tag selects of every lane of its engine through one net of 35
  loads, and the worst slack by ideal clocks was -297.6 ps.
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

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,529,478
   * - Registers
     - 400,769
   * - Area, cells and macros
     - 997,465 um²
   * - Area of the macros
     - 763,854 um²
   * - Worst slack, layout estimate
     - +254 ps
   * - Worst slack, ideal clocks
     - +116.3 ps
   * - Total negative slack, ideal clocks
     - 0 ps
   * - Nets over the slew limit, before repair
     - 18,965
   * - Nets over the capacitance limit, before repair
     - 1,677
   * - Nets over the fan-out limit
     - 0

The macro counts from ``make synth`` match the memory plan of the
architecture, with two engines of 32 lanes and two model banks. Each bank of
each model RAM is its own instance, so every lane holds 22 model macros and
the block holds 1,408, plus the two register files of the record FIFO.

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
     - 896
     - 308,210.5
     - node levels 4 to 6, seven per lane and bank
   * - ``fakeram7_64x25``
     - 384
     - 25,799.0
     - node levels 2 and 3, three per lane and bank
   * - ``fakeregfile_128x64``
     - 2
     - 550.4
     - record FIFO, shared by both banks

Node levels 0 and 1 are built from flip-flops (1,152 bits per lane and bank),
as ``memories.rpt`` lists.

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
     - +373.0 ps
     - ``i_rst_n`` to the write signature of lane 27 of engine 0,
       ``u_leaf.u_write_signature.signature_r[1]``
   * - Register to register
     - +116.3 ps
     - first to second adder level of class 5 in ``u_reduce`` of engine 0,
       ``gen_tree[1].sum_r[6][0]`` to ``gen_tree[2].sum_r[3][24]``
   * - Register to output
     - +825.4 ps
     - record FIFO macro to ``o_rec_tdata``
   * - Input to output
     - none
     - no path from an input to an output

Both slack figures are set in the adder trees of ``u_reduce``. By ideal
clocks the worst path is the register-to-register path in the table, with
116.3 ps to spare. The first endpoint outside the adder trees is the decision
register ``u_csr.thresh_r[1076]``, reached from the armed flag of the swap
(``u_ingest.armed_r``) with 134.5 ps. By the layout estimate the latest path
runs from the third to the fourth adder level of class 4 in engine 0
(``gen_tree[3].sum_r[2][0]`` to ``gen_tree[4].sum_r[1][26]``), with 254 ps to
spare.

The path from ``i_feat_tvalid`` to the sequence number ``u_ingest.seq_r`` set
the worst slack before the sequence-number logic was restructured. It no
longer appears among the worst endpoints of the reports. Timed from
``i_feat_tvalid`` alone, the netlist of ``make synth`` reaches the sequence
number with 574.5 ps to spare, and the worst endpoint from that input is the
event coordinate ``u_ingest.coord_r[0]``, with 391.8 ps.

Open items
----------

* The 18,965 nets over the slew limit and 1,677 over the capacitance limit are
  left to the repair step of layout, as are the buffers of six nets that drive
  16 to 265 register pins each. The worst slew (911 ps against a limit of
  227 ps) is on the node write data of the lanes (``u_lane.write_data_r``).
  Each bit drives every node RAM of its lane in both banks, 20 macros and the
  flop levels, through 117 pins. The full-size design is not laid out, so the
  repair of these nets at full size has not been shown.
* Only the slow corner and setup are timed here. Hold and the fast corner are
  timed in the layout run at the reduced lane count.
* ``make synth`` does not prove the full-size netlist equal to the RTL.
