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

The last run took about two minutes on four threads (89 s of wall-clock time
and 216 s of CPU time in synthesis, then about 40 s for the fan-out list) and
needed 5.6 GB of memory. On a machine that is heavily shared with other jobs
it can take over 20 minutes. You can give ``SYNTH_THREADS=n`` to use another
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
  register per bit for all 32 lanes. A single walk control register that
  drove the tag selects of every lane of its engine missed the clock by
  297.6 ps by ideal clocks.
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

The registers on the other side of the ports are clocked from the same root
as the block, through a clock tree like the block's own. The port delays are
therefore given against a virtual clock, ``port_clock``, of the same period,
whose edge stands at the block's registers, and not against ``core_clock`` at
``i_clk``. Synthesis counts the delays of a virtual clock from the clock edge
at the registers, so every port path keeps its 60% of the period whatever the
depth of the clock tree. Port delays on ``core_clock`` would count from the
clock's source instead, and an input would gain the insertion delay of the
tree and an output would lose it (323 ps at full size by the layout
estimate). Layout gives ``port_clock`` the insertion delay of the built tree
as its source latency at every step, so the two clocks stay aligned there
too.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Ports
     - Value
   * - Clock ``core_clock``
     - ``i_clk``
     - 1,739 ps period (575 MHz)
   * - Virtual clock ``port_clock``
     - none
     - 1,739 ps period, edge at the block's registers
   * - Input delay, maximum, on ``port_clock``
     - all inputs but ``i_clk``
     - 695.6 ps (40% of the period)
   * - Input delay, minimum, on ``port_clock``
     - all inputs but ``i_clk``
     - 34.8 ps (2%)
   * - Output delay, maximum, on ``port_clock``
     - all outputs
     - 695.6 ps (40%)
   * - Output delay, minimum, on ``port_clock``
     - all outputs
     - 34.8 ps (2%)

The synchronous reset ``i_rst_n`` is timed as a data input. The two clocks
are timed against each other as one synchronous pair. The constraints hold no
timing exceptions: no false paths, multicycle paths, clock groups or case
analysis. Synthesis times setup only, so the minimum delays serve the layout
run.

Slack figures
-------------

A run gives two slack figures, which you read differently.

The layout estimate times the netlist with estimated wires, the clock tree
and the buffers that repair will add at the ports and on wide nets. Synthesis
prints it in ``synth.log``, and ``make synth`` repeats the line. The
``oph_top`` section at the start of ``paths_by_group.rpt`` shows the latest
paths behind it. These are timed against 85% of the period, so a path
between registers there has 260.9 ps less slack than against the clock. The
port delays are scaled with the period there as well, and an input that is
read all over the die, such as the reset, is taken to arrive later. Compare
port paths by their ideal-clock figures, which give each the full 1,043.4 ps.
The sections that follow the ``oph_top`` section cover single modules
(``oph_lane``, ``oph_leaf``, ``oph_reduce``, ``oph_fbuf`` and the flop RAMs).
Their paths to module ports end inside the block, so their slack is not a
figure of the block.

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
     - 2,166,205
   * - Registers
     - 562,116
   * - Area, cells and macros
     - 1,155,721 um²
   * - Area of the macros
     - 829,361 um²
   * - Worst slack, layout estimate
     - +185 ps
   * - Worst slack, ideal clocks
     - +140.6 ps
   * - Total negative slack, ideal clocks
     - 0 ps
   * - Largest load count of a register, through buffers and inverters
     - 34
   * - Largest driven net
     - 101 loads
   * - Nets over the slew limit, before repair
     - 39,839
   * - Worst slew, before repair (limit 227 ps)
     - 718 ps
   * - Nets over the capacitance limit, before repair
     - 3,713
   * - Nets over the fan-out limit
     - 0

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

The table gives the worst slack and path of each path group by ideal clocks
(the second part of ``paths_by_group.rpt``) and by the layout estimate (its
``oph_top`` section, against 85% of the period).

.. list-table::
   :header-rows: 1

   * - Group
     - Ideal clocks
     - Layout estimate
   * - Input to register
     - +240.3 ps, ``i_rec_tready`` to the record FIFO's count
       (``u_rec.unread_r[7]``)
     - +84.9 ps, ``i_rst_n`` to a read signature register of lane 24's leaf
       in engine 1
   * - Register to register
     - +140.6 ps, the adder tree of class 3 in the reduce unit of engine 0,
       from level 3 to level 4 (``gen_tree[4].sum_r[0][26]``)
     - -76.0 ps (+185 ps against the clock), the same adder
   * - Register to output
     - +675.4 ps, ``u_limit.kept_r[280]`` to ``o_trig_region[0]``
     - +340.5 ps, the same path
   * - Input to output
     - no path
     - no path

The worst endpoint by ideal clocks (``endpoints.rpt``) is the reduce tree's
path in the table. The 19 endpoints that follow it lie in the adder trees of
``u_reduce`` and in the bucket cycle counters of the limiter
(``u_limit.left_r``), at +175.6 ps to +201.2 ps. The record FIFO's read
enable, formed from ``i_rec_tready``, also loads the 16 copies of the select
that holds the output beat while the sink stalls, because the register file's
output is unknown after a cycle without a read, so its count is the latest
input path. By the estimate the reset is the latest input, because it is read
by registers all over the die. Its path there starts at 848.6 ps, 257.4 ps
after the input delay scaled to the aim. The latest output is region bit 0 of
the limiter's decision, which is also one of the four registers over the
fan-out rule (Fan-out below). The ideal-clock slack moves by some tens of
picoseconds between runs of nearly equal RTL.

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
   * - ``u_limit.kept_r[280]``
     - 34
     - region bit 0 of the limiter's decision, to ``o_trig_region[0]``, the
       record and the histogram's select of the region's base and shift
   * - ``u_ingest.meta_r[82]``
     - 34
     - the bank bit of the event metadata, to every entry of the merge's
       metadata queue and to the engines' start
   * - ``u_ingest.meta_r[80]``
     - 33
     - region bit 0 of the event metadata, to the same loads
   * - ``u_csr.u_bus.group_word_r[5][6]``
     - 33
     - a bit of the register bus's read address for the limit group, decoded
       into the read data select of the limit registers

Which registers come out over the rule depends on how synthesis maps the
selects and enables.

The largest nets are set by gates, not registers: decoded enables that
synthesis builds once and that drive a wide register. The largest net has
101 loads and is set by an ``OR3x4`` gate in each engine that decodes the
bias readback beat (``readback_bias_beat_r`` with ``bias_bank_r``). Through
buffers and inverters, 970 gates drive more than 64 pins, the largest 200.
The cell section also lists 520 macros with more than 64 pins, because a
macro's loads are summed over all of its read data pins. The 32 gates with
200 pins, 16 in each engine, decode the engine's bias load from
``bias_bank_r``, ``bias_beat_r`` and ``bias_write_r`` into the bias registers
of the reduce unit. The 128 that follow with 192 pins, two per lane, decode
each leaf's command bank with the last stage of the load tree into the leaf's
tag registers. The write decodes of the 16 entries of the merge's metadata
queue come next, at 158 to 170 pins. Gates are not bound by the register
rule, and these nets are left to the buffering of layout.

Open items
----------

* The 39,839 nets over the slew limit and 3,713 over the capacitance limit
  are left to the repair step of layout. The full-size design is not laid
  out, so the repair of these nets at full size has not been shown.
* Four registers drive more than 32 loads, and 970 gates drive more than 64
  pins through buffers (Fan-out above).
* Only the slow corner and setup are timed here. Hold and the fast corner are
  timed in the layout run at the reduced lane count.
* ``make synth`` does not prove the full-size netlist equal to the RTL.
