Synthesis and timing
====================

Loge-MMSE is built for one clock, ``clk``, at 533 MHz (period 1,876 ps) on the
ASAP7 PDK. Setup is signed off at the slow corner (``WC``, 0.63 V, 100 C) and
hold at the fast corner (``BC``). The RTL is pipelined so that every stage holds
at most one 16x16 multiply (about 1.5 ns at the slow corner) or one 32-bit add
(about 1.1 ns). The flow is OpenROAD-flow-scripts, driven from ``syn/``.

Flow setup
----------

``syn/config.mk`` is the design configuration for the flow, and
``syn/constraint.sdc`` holds the constraints. You select the build with
``LGM_BUILD``, and the makefile in ``syn/`` sets it for you.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Steps
   * - ``make -C syn synth``
     - ``lgm_top``, ``WBUF_TONES`` = 4,096
     - synthesis and floorplan
   * - ``make -C syn pnr``
     - ``lgm_top``, ``WBUF_TONES`` = 1,024
     - full flow to the final layout
   * - ``make -C syn units``
     - each unit alone, sizes in the table below
     - synthesis, floorplan and the unit timing report
   * - ``make -C syn unit-<module>``
     - one unit, for example ``unit-lgm_eq``
     - as for ``units``

Every run is placed under ``BUILD`` (default ``build/syn``). Set ``NUM_CORES``
to limit the threads of each step. The frontend is slang, and the macros of the
RAM wrappers (fakeram7 256x256 and 64x256, fakeregfile 128x64 and 64x64) are
read as black boxes from their LEF and Liberty views.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 1,876 ps, ideal until clock tree synthesis
   * - Input delay, every port except ``clk``
     - 563 ps maximum, 94 ps minimum
   * - Output delay, every port
     - 563 ps maximum, 94 ps minimum
   * - ``rst_ni``
     - false path from the port

The input and output delays leave 70 % of the period to the logic behind a
port. A path that runs straight from an input port to an output port therefore
has 750 ps. In a unit run the ports are the unit boundaries, so such a path
stands for a combinational path between two units in ``lgm_top``.

Unit timing
-----------

``make -C syn units`` runs every unit through synthesis and the floorplan step,
which resizes cells on violating paths, and then reports setup timing with
``syn/report_unit.tcl``. Before placement the clock is ideal, the delays hold
pin loads but no wires, and the reset nets carry no buffers. The report
therefore covers data endpoints only: flop data pins, macro inputs and output
ports. Recovery and removal checks are left to the layout. The summary is
written to ``units/summary.txt`` in the build folder, and the worst paths of
each unit to ``reports/asap7/<module>/base/lgm_unit_timing.rpt``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Status
   * - ``lgm_csr``
     - full
     - 28,126
     - 0
     - 124
     - pass
   * - ``lgm_wbuf``
     - ``WBUF_TONES`` = 64
     - 20,835
     - 8
     - 829
     - pass
   * - ``lgm_demap``
     - ``NUM_STREAMS`` = 4
     - 204,356
     - 7
     - 195
     - pass
   * - ``lgm_seq``
     - full
     - 58,926
     - 24
     - 133
     - pass
   * - ``lgm_ingest``
     - full
     -
     -
     -
     - not measured
   * - ``lgm_gram``
     - 2 chains, 4 streams
     -
     -
     -
     - not measured
   * - ``lgm_inv4``
     - 4 streams
     -
     -
     -
     - not measured
   * - ``lgm_wgen``
     - 2 chains, 4 streams
     -
     -
     -
     - not measured
   * - ``lgm_track``
     - 2 chains, 4 streams
     -
     -
     -
     - not measured
   * - ``lgm_eq``
     - 2 chains, 4 streams
     - 126,738
     - 0
     - 38
     - pass

Cells are standard cells after the floorplan step, without tie cells. The
``lgm_seq`` and ``lgm_csr`` rows were measured with ``make -C syn unit-lgm_seq``
and ``make -C syn unit-lgm_csr``, which run the same steps for one unit. A unit
passes when its worst setup slack at the slow corner is zero or more.

Flip-flops are counted from the synthesis report of the same run
(``reports/asap7/<module>/base/synth_stat.txt`` in the build folder).

.. list-table::
   :header-rows: 1

   * - Unit
     - Flip-flops
   * - ``lgm_eq``
     - 6,631
   * - ``lgm_demap``
     - 10,566

The ``lgm_eq`` figures were measured before the products of a stream were
summed in separate low and high halves (see below). That change adds one
pipeline stage and has not been timed yet.

``lgm_demap`` had 212,313 cells when each of its 48 LLR lanes shifted the
scaled metric both ways across 64 bits and compared the result with the 8-bit
limits. Each lane now finds the saturation from the leading bits of its 22-bit
metric and keeps only an 8-bit window of the product, which brings the unit to
204,356 cells in the same target. Most of what is left is the 12 by 22 bit
product of each lane, which the LLR must keep whole to stay exact.

The datapath units repeat the same stages for every chain, so they are timed
with two chains and all four streams. Every pipeline stage of the 8-chain build
is present at that size, and only the adder tree over the chains is shorter,
because it adds once per stage. ``lgm_wbuf`` is timed with 64 tones, so each
bank address drives 4 macros rather than the 64 macros of a 4,096-tone bank.
The address fan-out of the full store must be checked in the layout. The sizes
are set per unit in ``syn/config.mk`` (``LGM_PARAMS_<module>``). Every unit
run starts from a clean folder, because the flow does not rebuild when only a
top parameter changes.

Technology mapping dominates the run time. A unit of about 200,000 cells takes
about 25 minutes on two cores, and ``lgm_gram`` at 8 chains takes well over
that, so allow for it when you time a unit at full size. Keep the RTL unchanged
while the units run, because the flow synthesizes a unit again from the start
when any file in ``rtl/lgm.f`` is newer than its netlist.

Worst paths
-----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Slack (ps)
   * - ``lgm_csr``
     - ``paddr_i`` (input)
     - ``pslverr_o`` (output)
     - 124
   * - ``lgm_csr``
     - ``paddr_i`` (input)
     - counter register ``count_q``
     - 581
   * - ``lgm_wbuf``
     - ``wgen_wbuf_wr_dummy_i`` (input)
     - bank 1 macro ``addr_in``
     - 829
   * - ``lgm_demap``
     - scale mantissa ``scale_mant_q7`` (stream 2)
     - LLR product ``product_q8`` (stream 2)
     - 195
   * - ``lgm_demap``
     - constellation register ``axis_q1`` (stream 2)
     - axis product ``prod_q2`` (stream 2)
     - 212
   * - ``lgm_eq``
     - whitened sample ``white_im_q9``
     - weight product ``u_mac_mul`` (stream 1, chain 1)
     - 38
   * - ``lgm_eq``
     - correction register ``corr_q1``
     - rotation product ``u_rot_mul``
     - 50
   * - ``lgm_seq``
     - ``s_axis_desc_tdata`` RU table select (input)
     - RU range check ``u_desc.range_error_q1``
     - 133
   * - ``lgm_seq``
     - ``s_axis_desc_tdata`` RU table select (input)
     - context snapshot of the RU table
     - 180

The worst ``lgm_csr`` path is the APB address decode for ``pslverr_o``, which
runs from an input port to an output port. Its budget is 750 ps of logic
rather than the full period, and it is met with 124 ps to spare. About 350 ps
of it is a chain of buffers on the decoded address before placement.

The worst ``lgm_seq`` paths start at the descriptor port. A descriptor is
copied into its context slot in the cycle it is accepted, and the RU table it
selects is checked against its tone count in that same cycle, so the table
select in TDATA drives a 512-bit multiplexer, the end-of-RU adders and the
range compares. Before placement the select net is buffered as a chain, which
takes about 700 ps of the path. If the path tightens in the layout, move the
range and chain-count checks one stage later, where the entry ends are already
registered. The data tag in TUSER is still compared with the open packet
before ``s_axis_data_tready`` is driven, and that port-to-port path meets its
750 ps budget.

``lgm_seq`` holds 7,188 flops after synthesis. Counted from the register
widths in the RTL, about 3,500 of them are the four context snapshots (each with its 512-bit RU table, 228 bits of
thresholds and the descriptor), about 1,500 the issue pipeline that carries
each data tone beside the RU lookup, and 969 the newest data beat and the two
head registers of the data FIFO. The FIFO itself, 512 tones of 323 bits, is
held in 24 fakeregfile_128x64 macros through ``lgm_ram_1r1w``. Each flop with
an enable costs a multiplexer on ASAP7, which has no enable flop, so the flops
and their enables make up most of the cells. The pairwise overlap check of
the RU table adds 240 12-bit compares. A layout of ``lgm_seq`` alone must stay
under 60,000 cells, so the 58,926 cells leave little room for new state.

In ``lgm_wbuf`` the worst path is the bank write decode into the macro address.
In ``lgm_demap`` the worst path is the multiply of the metrics by the 12-bit
scale mantissa (``product_q8``), where each mantissa bit drives the twelve
multipliers of its stream. Each stream has its own copy of the constellation
constants (``axis_q1``), so the buffer tree in front of the multiply by the
inverse constellation spacing (``prod_q2``) is down to about 30 ps.

In ``lgm_eq`` the worst paths are the first stage of the weight multipliers
(15 by 18 bits). Each whitened sample feeds the multipliers of all four
streams, and about 140 ps of the path is the buffer tree of that fan-out. The
eight products of a stream are summed in two adder trees, one for the low 16
bits and one for the high 16 bits of every 32-bit product, and one more stage
joins the two sums. Every add in the trees is then at most 20 bits wide at 8
chains. A 2-chain run has only the first level of each tree, so the trees at 8
chains are timed only by ``make -C syn synth``.

No measured unit fails. Any unit that fails keeps its figure in the table, and
its worst paths are listed here with the pipelining that would close them.

Layout
------

``make -C syn pnr`` runs the full flow on ``lgm_top`` with 1,024 tones per
bank. The weight store then holds 32 fakeram7 256x256 macros, placed with a
halo of 2 um. Run it on a copy of the repository in a folder of its own. A
layout on ASAP7 needs about 18 GB of memory per 60,000 cells, and
``lgm_demap`` alone has about 204,000 cells, so size the machine for the whole
design before you start. No layout result is recorded yet.

``make -C syn synth`` runs synthesis and the floorplan of the full design with
4,096 tones per bank. Run it only when the units pass, because it is the
largest build of the project.
