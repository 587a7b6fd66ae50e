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
     - 2,162,976
     - 2,133,044
     - 2,167,238
     - 1,529,478
   * - Registers
     - 561,955
     - 554,583
     - 589,196
     - 400,769
   * - Area, cells and macros
     - 1,155,185 um²
     - 1,150,197 um²
     - 1,158,465 um²
     - 997,465 um²
   * - Area of the macros
     - 829,361 um²
     - 828,867 um²
     - 826,115 um²
     - 763,854 um²
   * - Worst slack, layout estimate
     - +139 ps
     - +209 ps
     - +237 ps
     - +254 ps
   * - Worst slack, ideal clocks
     - +142.7 ps
     - +170.3 ps
     - +137.4 ps
     - +116.3 ps
   * - Total negative slack, ideal clocks
     - 0 ps
     - 0 ps
     - 0 ps
     - 0 ps
   * - Largest load count of a register, through buffers and inverters
     - 36
     - 43
     - 113
     -
   * - Largest driven net
     - 101 loads
     - 101 loads
     - 286 loads
     - 461 loads
   * - Nets over the slew limit, before repair
     - 39,942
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

The trigger limits and the second channel added 29,932 cells, 7,372
registers and 4,988 um² over version 1.4, of which 494 um² are the six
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

The table gives the worst endpoint of each group by ideal clocks, from the
``paths_by_group.rpt`` of ``make synth``.

.. list-table::
   :header-rows: 1

   * - Group
     - Worst slack
     - Path
   * - Input to register
     - +234.8 ps
     - ``i_rst_n`` to the readback signature of lane 2 in engine 0,
       ``u_lane.u_read_signature.signature_r[23]``
   * - Register to register
     - +142.7 ps
     - the second to the third adder level of class 4 in the reduce unit of
       engine 0, ``gen_tree[2].sum_r[4][0]`` to ``gen_tree[3].sum_r[2][25]``
   * - Register to output
     - +825.4 ps
     - record FIFO macro to ``o_rec_tdata``
   * - Input to output
     - none
     - no path from an input to an output

By ideal clocks the 20 worst endpoints all lie in the adder trees and totals
of ``u_reduce`` (+142.7 ps to +193.6 ps). The adders of the trees have not
changed since version 1.4, and the worst endpoint lies 27.9 ps below the
next, so the drop from +170.3 ps comes from the mapping of one adder in this
run rather than from a longer path in the RTL. By the layout estimate the
latest path runs from the fifth adder level of class 0 in engine 1 to its
total, with 139 ps to spare. The reset input now heads the input group, and
``i_rec_tready`` to ``u_rec.unread_r[7]``, the worst of version 1.4
(+286.9 ps), follows at +247.1 ps. By ideal clocks no path of the limiter or
the record buffer is among the four that the report lists for each group. Among the layout
estimate's paths, the limiter's trigger register now drives the latest path
to an output (``u_limit.trigger_valid_r`` to ``o_trig_valid``, +90.1 ps
against 85% of the period, so +351 ps against the clock). The ideal-clock slack moves by some tens of picoseconds between runs of nearly
equal RTL: in version 1.4 a run before the decision registers were written
byte by byte gave +121.3 ps and +141 ps, and the final run +170.3 ps.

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
a strobe bit feeds one gate per register. Five registers are over the rule:

.. list-table::
   :header-rows: 1

   * - Register
     - Loads
     - What it drives
   * - ``u_ingest.meta_r[80]`` and ``[81]``
     - 36
     - the region of the accepted event in the ingest's metadata, which the
       start of both engines and the merge's metadata queue read
   * - ``u_csr.u_bus.group_word_r[5][6]``
     - 35
     - bit 6 of the read word address that the bus keeps for the trigger
       limit group, which decodes that group's read data
   * - ``u_ingest.meta_r[83]``
     - 34
     - the engine bit of the same metadata, which the in-flight count and
       the merge's metadata queue read
   * - ``u_csr.u_bus.u_write_buffer.data_r[162]``
     - 34
     - strobe byte 2 of the scrub and injection group

None of them was over the rule in version 1.4, whose five were the strobe
copies of the control group (39 to 43 loads) and strobe byte 3 of the scrub
and injection group (36). The control group's copies now drive 25 and 26
loads. Which strobe copies come out over the rule depends on how synthesis
maps the byte merges, and in earlier runs of version 1.4 up to 19 copies were
over it (up to 73 loads). At 2 lanes the strobe copies of version 1.2 drive
up to 102 loads.

The largest nets are set by gates, not registers: decoded enables that
synthesis builds once and that drive a wide register. The largest net has
101 loads, as in version 1.4, and is set by an ``OR2x4`` gate. Through
buffers and inverters, 970 gates drive more than 64 pins, the largest 200.
The cell section also lists 519 model RAM macros with more than 64 pins,
because a macro's loads are summed over all of its read data pins. Of the 32
gates with 200 pins, the two traced (one in each engine) decode the engine's
bias load from ``bias_bank_r`` and ``bias_beat_r``, as in version 1.4, and
128 gates follow with 192 pins. Gates are not bound by the register rule, and
these nets are left to the buffering of layout.

Open items
----------

* The 39,942 nets over the slew limit and 3,713 over the capacitance limit
  are left to the repair step of layout. The full-size design is not laid
  out, so the repair of these nets at full size has not been shown.
* Five registers drive more than 32 loads, and 970 gates drive more than 64
  pins through buffers (Fan-out above).
* Only the slow corner and setup are timed here. Hold and the fast corner are
  timed in the layout run at the reduced lane count.
* ``make synth`` does not prove the full-size netlist equal to the RTL.
