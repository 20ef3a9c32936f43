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
     - every unit alone, one after another, the weight store at 1,024 tones
     - full flow to the final layout
   * - ``make -C syn units``
     - each unit alone, sizes in the table below
     - synthesis, floorplan and the unit timing report
   * - ``make -C syn unit-<module>``
     - one unit, for example ``unit-lgm_eq``
     - as for ``units``
   * - ``make -C syn layout-<module>``
     - one unit alone, the weight store at 1,024 tones
     - full flow to the final layout
   * - ``make -C syn netlist-<size>``
     - ``lgm_top`` at ``small`` or ``e2e`` size
     - synthesis only, mapped for area
   * - ``make -C syn table RUN=<folder>``
     - a finished run
     - summary table, see below

Every run is placed under ``BUILD`` (default ``build/syn``). Set ``NUM_CORES``
to limit the threads of each step. The frontend is slang, and the macros of the
RAM wrappers (fakeram7 256x256 and 64x256, fakeregfile 128x64, 64x64 and 32x46) are
read as black boxes from their LEF and Liberty views.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 1,876 ps, ideal with latency ``LGM_CLOCK_INSERTION`` until clock tree
       synthesis
   * - Virtual clock ``clk_io``
     - 1,876 ps, latency ``LGM_CLOCK_INSERTION`` (150 ps, 800 ps in the
       ``lgm_wbuf`` layout)
   * - Input delay, every port except ``clk``, from ``clk_io``
     - 563 ps maximum, 94 ps minimum
   * - Output delay, every port, to ``clk_io``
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
     - Flops
     - Macros
     - Worst setup slack (ps)
     - Status
   * - ``lgm_csr``
     - full
     - 28,126
     -
     - 0
     - 124
     - pass
   * - ``lgm_seq``
     - full
     - 58,926
     - 7,188
     - 24
     - 133
     - pass
   * - ``lgm_wbuf``
     - ``WBUF_TONES`` = 64
     - 18,352
     - 2,622
     - 8
     - 943
     - pass
   * - ``lgm_ingest``
     - full
     - 170,327
     - 11,210
     - 0
     - -205
     - fails, split since, not timed again
   * - ``lgm_gram``
     - 2 chains, 4 streams
     - 168,830
     - 12,771
     - 0
     - 105
     - pass
   * - ``lgm_inv4``
     - 4 streams
     -
     -
     -
     -
     - not measured
   * - ``lgm_wgen``
     - 2 chains, 4 streams
     - 378,340
     - 20,286
     - 6
     - 27
     - pass
   * - ``lgm_track``
     - 2 chains, 4 streams
     - 173,234
     - 9,159
     - 8
     - 7
     - pass
   * - ``lgm_eq``
     - 2 chains, 4 streams
     - 126,738
     - 6,631
     - 0
     - 38
     - pass, before the tree split
   * - ``lgm_demap``
     - ``NUM_STREAMS`` = 4
     - 204,356
     - 10,566
     - 7
     - 195
     - pass

Cells are standard cells after the floorplan step, without tie cells, and
flops are the sequential cells among them. The flop column was added after
``lgm_csr`` was measured. Every row was measured with
``make -C syn unit-<module>``. A unit passes when its worst setup slack at the
slow corner is zero or more.

Three rows are not current. ``lgm_ingest`` failed in the first stage of its
whitening setup, which has since been split in two (see below), and has not
been timed again. ``lgm_eq`` was timed before the sums of its products were
split into a low and a high tree, which added one stage. ``lgm_inv4`` has no
figure, because its synthesis was stopped after about 90 minutes of
technology mapping on two cores, so allow several hours for it. Its RTL holds
the three-stage ``lgm_cmul`` with both operands split (every partial product
at most 13x13) and the delay lines in shared register-file RAMs. After
elaboration in Yosys (``read_slang``, ``proc`` and ``flatten``) it holds
57,400 flop bits, of which 10,680 are in delay lines (40,788 before), and 53
fakeregfile 32x46 macros.

``lgm_demap`` was 212,313 cells before its saturation was found from the
leading bits of each lane's 22-bit metric instead of a 64-bit two-way shift.
The cut is small because the 48 exact 12x22 products make up about 94 % of
each stream's logic, and a narrower product would change the LLR rule.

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
     - bank 0 write data register ``ram_wdata_q1``
     - 943
   * - ``lgm_demap``
     - scale register ``scale_mant_q7``
     - product register ``product_q8``
     - 195
   * - ``lgm_wgen``
     - ``seq_all_ctx_cfg_i`` SINR clamps (input)
     - SINR field of ``wgen_wbuf_wr_data_o`` (output)
     - 27
   * - ``lgm_track``
     - ``ingest_track_valid_i`` (input)
     - reference valid bit ``ref_valid_q``
     - 7
   * - ``lgm_eq``
     - whitened sample ``white_im_q9``
     - first stage of a weight multiplier
     - 38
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

In ``lgm_wbuf`` the worst path is the bank write decode, which selects the
write data of all 1,024 bits of the bank's data register. No macro input is
driven from a port in the cycle it arrives (see `Layout`_).
In ``lgm_demap`` each stream now has its own copy of the constellation
constants (``axis_q1``), which cut the buffer tree on the old worst path from
about 340 ps to about 30 ps. The worst ``lgm_wgen`` and ``lgm_track`` paths
start at input ports, so they have the period less the 563 ps input delay. If
they tighten in the layout, the context's SINR clamps and the tap valid are
registered one stage earlier. In ``lgm_eq`` about 140 ps of the worst path is
fan-out buffering of the whitened sample.

Any unit that fails keeps its figure in the table, and its worst paths are
listed here with the pipelining that closes them.

Ingest and Gram
---------------

The ``lgm_gram`` figures come from ``make -C syn unit-lgm_gram``. The
``lgm_ingest`` figures were taken on its synthesized netlist (``1_synth.odb``)
with the endpoints of ``syn/report_unit.tcl``, because its floorplan step did
not end. The repair loop of that step stayed between -153 ps and -160 ps for
more than 600 passes and was stopped. Flops are counted in the synthesis
report.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - ``lgm_ingest``, full
     - setup compare in one stage
     - 170,327
     - 11,210
     - 0
     - -205
   * - ``lgm_gram``, 2 chains, 4 streams
     - registered input
     - 168,830
     - 12,771
     - 0
     - 105

In ``lgm_ingest`` every failing endpoint (296 bits of ``u_setup.lin_q1`` and
96 bits of ``u_setup.eff_q1``) was in the first stage of the whitening setup.
The path started at the context configuration input, selected the noise floor
of the job's context, converted it to a linear value with a 38-bit shift and
compared it with each chain's converted variance. The conversion and the
compare now take one stage each, so the setup takes 8 cycles
(``IngestSetupLatency``). All other endpoints of ``lgm_ingest`` had at least
100 ps of slack. The unit has not been timed again since the split.

In ``lgm_gram`` the squares and cross products multiplied the unit input
directly. The input is now registered, so the block path takes 14 cycles and
the Q path 5. The worst path left is the 16x16 multiply from that register
through the stream mask (105 ps). The chain adder tree at 2 chains keeps 219 ps
and the loaded diagonal 149 ps. The 8-chain build, whose tree adds three times
instead of once, has not been timed.

Every complex multiply in the two units takes two stages (four products, then
one add), and every stage holds at most one add or compare wider than 8 bits.
Several of those are wider than 32 bits, because the Gram sums are kept at
full width.

.. list-table::
   :header-rows: 1

   * - Stage
     - Width (bits)
   * - Chain adder tree, one level per stage
     - 34, 35 and 36
   * - Loading scaled and rounded
     - 39
   * - Loading raised to the floor, largest active diagonal (compares)
     - 42
   * - Loaded diagonal and unloaded diagonal plus floor
     - 43 and 42
   * - Block rounding
     - 43
   * - Whitening setup floor compare and reference pick (compares)
     - 38

Layout
------

The whole design is far larger than one layout run can hold on a 24 GB host,
which takes about 60,000 cells on ASAP7, so ``make -C syn pnr`` lays out every
unit alone, one run at a time, from the same ``syn/config.mk`` and
``syn/constraint.sdc``. ``make -C syn layout-<module>`` runs one unit. Each
unit is laid out at its timing size (the table above), except ``lgm_wbuf``,
which stores 1,024 tones per bank (``LGM_LAYOUT_<module>`` in
``syn/config.mk``). Its 32 fakeram7 256x256 macros are placed by
``syn/macro_grid.tcl`` in eight columns of four, with a 2 um halo and a
routing channel on the left of every column, because every pin of the macro
sits on its left edge. The macros' LEF and Liberty views come from the
platform, and their GDS cells are allowed to be empty.

Inside ``lgm_wbuf`` every bank access is decoded from the ports and the bank
state and then registered (``ram_en_q1``, ``ram_we_q1``, ``ram_addr_q1`` and
``ram_wdata_q1``), so no macro input is driven from a port or through the
access multiplexer in the same cycle. The placer can put these registers next
to the macros of their bank. Every access reaches its macro one cycle after its
decode, in the order of decode, so the bank states that the decode checks
still apply. The read data leave the unit straight from the macro outputs
through the row and bank select, whose select lines are registered. The macro
registers its read data (218 ps from the clock), so the read latency at the
ports stays two cycles and no consumer changes.

In the ``lgm_wbuf`` layout the core is sized to the macro grid by
``DIE_AREA`` and ``CORE_AREA`` instead of ``CORE_UTILIZATION``. The columns are
50 um apart, which leaves a 16.75 um channel beside each column, and the rows
90 um apart. The core is 420 um by 376 um, against the 484 um square of the
utilization target.

The ports are timed against the virtual clock ``clk_io``, whose latency
``LGM_CLOCK_INSERTION`` stands for the clock tree insertion delay at the
flops of the neighbouring units. For ``lgm_wbuf`` it is 800 ps. The first
layout's register tree, before repair, reached its flops after 537 to 792 ps
at BC and 780 to 1,086 ps at WC. The flow repairs hold at both corners, so the
value is taken where the BC range ends and the WC range begins. A port-fed
flop at the late end of the WC tree then misses hold by at most about 190 ps
less its input wire, and an output flop at the early end of the BC tree by at
most about 170 ps less its clock-to-output delay and wire. At WC an output
path loses at most the 286 ps between 800 ps and the latest flop, which its
1,313 ps budget can afford.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Cells after synthesis
     - Macros
     - Furthest step
     - Result
   * - First
     - ``WBUF_TONES`` = 1,024
     - 34,498
     - 32
     - clock tree synthesis
     - failed, see below
   * - Second
     - ``WBUF_TONES`` = 1,024
     - 33,120
     - 32
     - clock tree synthesis, still running
     - not known, see below

The first run (``make -C syn layout-lgm_wbuf``) placed the design in a
484 um square core, with port delays referred to the ideal clock. After
detailed placement, with an ideal clock, the worst setup slack at WC was
-226 ps (total -44.4 ns). The worst path ran from the ``wgen_wbuf_wr_valid_i``
port through the bank's read and write address multiplexer to the address
pins of a macro across the core, about 1,100 ps of wire and buffers after the
563 ps input delay. Its register clock tree had 9 buffer levels and an average
sink wire of 343 um. After the tree was built, setup repair stopped at
-415 ps on 23 endpoints, led by the bank tag outputs, and hold repair found 11,117
endpoints with hold violations of up to -966 ps and stopped at its buffer
limit (``RSZ-0060``) after 17,102 hold buffers. Those endpoints were flops
loaded straight from input ports, whose minimum input delay of 94 ps did not
include the insertion delay that the flops saw. The registered accesses, the
smaller core and the port latency above are the changes made for the second
run. The second run was started on that tree, with 33,120 cells after
synthesis in a core at 59 % utilization. After detailed placement, with an
ideal clock, its worst setup slack at WC was -178.6 ps (total -23.2 ns). The
worst path now runs from the registered bank select of the equalizer read
(``eq_bank_q2``) through about 1,000 ps of buffers that carry it to all 1,024
bits of the select, to ``wbuf_eq_rd_data_o``. Copies of the select register
for every 256-bit slice, placed beside the macros of that slice, would
shorten it. The run was in clock tree synthesis when this section was
written. No other unit has been laid out.

``make -C syn synth`` runs synthesis and the floorplan of the full design with
4,096 tones per bank. Run it only when the units pass, because it is the
largest build of the project. Start it only with at least 14 GB of memory
free, and under a virtual memory limit of about 14 GB (``ulimit -v``), so that
it stops rather than exhausting the host. It has not been run yet, so no
full-design cell count or slack is recorded.

Run summary
-----------

The flow's own reports give the worst slack over all corners together. The
final report step therefore sources ``syn/corner_report.tcl``, which writes
``reports/asap7/<design>/base/6_corner_report.rpt`` with the routed and
unrouted signal nets and the worst slack and total negative slack of setup
and hold at each corner. ``make -C syn table RUN=<folder>`` then prints one
table for every design run found under the work folder ``<folder>``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
   * - Nets routed and unrouted
     - ``6_corner_report.rpt``, signal nets with two or more pins, with or
       without wires
   * - Router DRC violations
     - ``logs/.../5_2_route.json``, after the last detailed routing iteration
   * - Worst setup slack and TNS at ``WC``, worst hold slack at ``BC``
     - ``6_corner_report.rpt``
   * - Standard cells, macros and area
     - ``logs/.../6_report.json``

A missing file or line fails the run in the table, and the script exits
with an error. A run made before the corner report was added has no
``6_corner_report.rpt``. Rerun its final report step
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=... do-6_report`` in its work
folder) to add it.

Gate-level simulation
---------------------

``make netlist`` synthesizes ``lgm_top`` through the flow and simulates the
netlist with the ASAP7 cell models (``*RVT*.v`` and ``empty.v``) and the macro
models in ``rtl/macros``. Netlist builds are mapped for area, because only
their function is used.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Check
   * - ``make netlist-reset``
     - ``small``: 2 chains, 2 streams, 16 tones, 2 RUs, 16 tones per bank
     - Icarus Verilog from X. ``rst_ni`` is held low for 8 cycles and
       released, and every TVALID, TREADY, TLAST, ``pready``, ``pslverr``
       and ``irq_o`` must be known from the second reset cycle to 66
       cycles after the release.
   * - ``make netlist-test``
     - ``e2e``: 2 chains, 2 streams, 4,096 tones, 1 RU
     - The top-level testbench in Verilator with the netlist in place of the
       RTL, on one model case (``NETLIST_CASE``, by default
       ``2x2/case/noise_zero``).

The top-level testbench is built at 2x2 with 4,096 tones and 1 RU, and every
model case is written for that size, so ``netlist-test`` uses the ``e2e``
build. The netlist is wrapped in ``dv/netlist/lgm_top_netlist.sv``, which
gives the testbench its view of the block reset through a copy of the reset
synchronizer. The testbench's internal monitors of estimate jobs, weight
writes and equalized tones see no activity in a netlist run, so the run
checks the LLR and SINR streams and the counters only.

Neither target has produced a result yet. The synthesis of the small build
was stopped after 57 minutes on a loaded host with two cores, still in the
generic optimization of the flow's synthesis script, before flop mapping and
ABC. The ``e2e`` build has not been synthesized.
