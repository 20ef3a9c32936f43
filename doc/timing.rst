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
     - 27,948
     - 0
     - 329
     - pass
   * - ``lgm_wbuf``
     - ``WBUF_TONES`` = 64
     - 20,835
     - 8
     - 829
     - pass
   * - ``lgm_demap``
     - ``NUM_STREAMS`` = 4
     - 212,313
     - 7
     - 235
     - pass
   * - ``lgm_seq``
     - full
     - 71,234
     - 24
     - 338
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
     - 378,340 (20,286 flops)
     - 6
     - 27
     - pass
   * - ``lgm_track``
     - 2 chains, 4 streams
     -
     -
     -
     - not measured
   * - ``lgm_eq``
     - 2 chains, 4 streams
     -
     -
     -
     - not measured

Cells are standard cells after the floorplan step, without tie cells. A unit
passes when its worst setup slack at the slow corner is zero or more.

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
     - 329
   * - ``lgm_csr``
     - ``paddr_i`` (input)
     - counter register ``count_q``
     - 565
   * - ``lgm_wbuf``
     - ``wgen_wbuf_wr_dummy_i`` (input)
     - bank 1 macro ``addr_in``
     - 829
   * - ``lgm_demap``
     - constellation register ``axis_q1``
     - stream 2 product register ``prod_q2``
     - 235
   * - ``lgm_seq``
     - ``s_axis_data_tuser`` (input)
     - ``s_axis_data_tready`` (output)
     - 338
   * - ``lgm_seq``
     - ``wbuf_seq_tag_i`` (input)
     - bank reference count ``u_bind.ref_q``
     - 393
   * - ``lgm_wgen``
     - ``seq_all_ctx_cfg_i`` (input, SINR clamps)
     - weight word register ``wgen_wbuf_wr_data_o`` (SINR field)
     - 27

The worst ``lgm_csr`` path is the APB address decode for ``pslverr_o``, which
runs from an input port to an output port. Its budget is 750 ps of logic
rather than the full period, and it is met with 329 ps to spare.

The worst ``lgm_seq`` path is also port to port. The data tag in TUSER is
compared with the open packet before TREADY is driven, so ``s_axis_data_tready``
depends on ``s_axis_data_tuser`` in the same cycle. It meets the 750 ps budget,
which assumes that the source drives TUSER from a register and takes TREADY
into a register.

The ``lgm_wgen`` figures are from ``make -C syn unit-lgm_wgen``, with the
flops counted in the synthesized netlist. The worst path selects the SINR clamps of
the tone's context from the input port and compares them with the SINR code
before the weight word is registered. It runs from an input port, so it has
the period less the 563 ps input delay. If it tightens in the layout, register
the clamps of the tone's context one stage earlier.

In ``lgm_wbuf`` the worst path is the bank write decode into the macro address.
In ``lgm_demap`` the worst path is the multiply of the equalized symbol by the
inverse constellation spacing (``prod_q2``). About 340 ps of it is the buffer
tree that spreads the constellation constants in ``axis_q1`` over the eight
multipliers of the four streams. If this stage tightens in the layout, a copy
of ``axis_q1`` per stream removes most of that tree.

No measured unit fails. Any unit that fails keeps its figure in the table, and
its worst paths are listed here with the pipelining that would close them.

Layout
------

``make -C syn pnr`` runs the full flow on ``lgm_top`` with 1,024 tones per
bank. The weight store then holds 32 fakeram7 256x256 macros, placed with a
halo of 2 um. Run it on a copy of the repository in a folder of its own. A
layout on ASAP7 needs about 18 GB of memory per 60,000 cells, and
``lgm_demap`` alone has about 212,000 cells, so size the machine for the whole
design before you start. No layout result is recorded yet.

``make -C syn synth`` runs synthesis and the floorplan of the full design with
4,096 tones per bank. Run it only when the units pass, because it is the
largest build of the project.
