Synthesis and timing
====================

Loge-MMSE is built for one clock, ``clk``, at 533 MHz (period 1,876 ps) on the
ASAP7 PDK. Setup and hold are signed off at both the slow corner (``WC``,
0.63 V, 100 C) and the fast corner (``BC``). The RTL is pipelined so that every stage holds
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
     - every unit alone at its size in ``lgm_top``, then ``lgm_top``
     - unit synthesis and timing, then the whole design timed from unit
       timing models, see `Full design`_
   * - ``make -C syn small``
     - every unit alone at the small build
     - as for ``units``, see `Cells by build`_
   * - ``make -C syn pnr``
     - every unit or sub-unit in ``LAYOUTS`` alone, one after another, each
       at its layout build (``LGM_LAYOUT_<module>``)
     - full flow to the final layout, see `Layout`_
   * - ``make -C syn units``
     - each unit alone, sizes in the table below
     - synthesis, floorplan and the unit timing report
   * - ``make -C syn unit-<module>``
     - one unit, for example ``unit-lgm_eq``
     - as for ``units``, or synthesis and ``parts-<module>`` for a unit
       synthesized by module
   * - ``make -C syn parts-<module>``
     - every kept module of the netlist of ``lgm_inv4`` or ``lgm_gram``, alone
     - the whole unit and each kept module timed in OpenSTA before resizing,
       see `Block inversion by module`_
   * - ``make -C syn layout-<module>``
     - one unit or sub-unit alone at its layout build, for example
       ``layout-lgm_eq_stream``
     - full flow to the final layout
   * - ``make -C syn netlist-<size>``
     - ``lgm_top`` at ``small`` or ``e2e`` size
     - synthesis only, mapped for area
   * - ``make -C syn table RUN=<folder>``
     - a finished run
     - summary table, see below
   * - ``make -C syn same-<module> RUN=<folder>``
     - one module of a finished layout run
     - synthesis of its layout build from the RTL and a compare with the
       run's netlist, see `Layout`_
   * - ``make -C syn small-link``, ``full-link``
     - ``lgm_top`` at the small build or at full size
     - unit timing models and the link of ``lgm_top``, see `Full design`_

Every run is placed under ``BUILD`` (default ``build/syn``). Set ``NUM_CORES``
to limit the threads of each step. The frontend is slang, and the macros of the
RAM wrappers (fakeram7 256x256 and 64x256, fakeregfile 128x64, 64x64 and 32x46) are
read as black boxes from their LEF and Liberty views.

Every unit is flattened before technology mapping, except ``lgm_inv4``,
``lgm_gram``, ``lgm_wgen``, ``lgm_track`` and ``lgm_eq`` at 8 chains and the
netlist builds, which are synthesized by module. The slang frontend gives
every instance a module of its own, so ``syn/dedup.tcl`` first replaces the
instances of each parameter set by one module, named after its source module
with a suffix (``lgm_cmul_p1`` to ``lgm_cmul_p6``). Two modules are joined
when their elaborated bodies are equal once source locations and automatic
name indices are removed. The modules listed for the unit in ``syn/keep.mk``
(``LGM_KEEP_<module>``) keep their hierarchy, and every other module is
flattened into its parent. A unit is synthesized by module when it has
such a list, and you run it flat by clearing the list on the command line
(``make -C syn unit-lgm_inv4 LGM_KEEP_lgm_inv4=``). ``lgm_gram``, ``lgm_wgen``,
``lgm_track`` and ``lgm_eq`` have their lists only when their parameters ask
for 8 chains, because at their 2-chain timing size the flat run removes the
masked chains as constants. ABC then maps each kept module once, and the netlist holds
one copy of it that all its instances share. Because ABC buffers each module
alone, a net that leaves a module (a stage enable that reaches every
multiplier, for example) is still driven by one cell. Neither the resizing of
the floorplan step nor ``repair_design`` buffers such a net before placement,
so the slack of a whole unit synthesized by module includes these nets (see
`Block inversion by module`_).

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
       ``lgm_wbuf`` layout). In a layout, ``syn/cts_ports.tcl`` sets it
       after clock tree synthesis to the middle of the built tree, from
       its earliest arrival at BC to its latest at WC, and repairs timing
       against it
   * - Input delay, every port except ``clk``, from ``clk_io``
     - 563 ps maximum, 0 ps minimum. A sub-unit laid out alone is fed
       from registers of its unit, so its layout sets the maximum to 10 %
       of the period (188 ps, ``LGM_INPUT_PERCENT``)
   * - ``rst_ni`` of a unit or sub-unit
     - an input like the others, at 563 ps maximum and 0 ps minimum in
       every build, with recovery and removal checked at every clear and
       preset pin
   * - ``rst_ni`` of ``lgm_top``
     - false path from the port
   * - Input driver, every port except ``clk``
     - ``BUFx2_ASAP7_75t_R``
   * - Output delay, every port, to ``clk_io``
     - 563 ps maximum, 0 ps minimum
   * - Output load, every port
     - 10 fF

The input and output delays leave 70 % of the period to the logic behind a
port. A path that runs straight from an input port to an output port therefore
has 750 ps. In a unit run the ports are the unit boundaries, so such a path
stands for a combinational path between two units in ``lgm_top``.

Both minimum delays are zero. An output only has to hold its value until the
clock edge, and the next unit assumes that its input can change right after
that edge, so the two sides of a boundary agree on hold as they do on setup,
and the hold of a path between units is checked and repaired at the flop that
it reaches. Each port is driven and loaded as a wire between two units, whose
load is a 50 um route at 0.17 fF/um and one input pin.

In ``lgm_top`` the ``rst_ni`` of every unit is driven by the second stage of
the reset synchronizer, which releases it on a clock edge. Its input delay
stands for the synchronizer's clock-to-output and the reset tree across
``lgm_top``, and a sub-unit keeps the unit's 563 ps because its reset comes
from the same synchronizer. The false path is kept only on the ``rst_ni``
of ``lgm_top``, whose only loads are the synchronizer flops.

Unit timing
-----------

``make -C syn units`` runs every unit through synthesis and the floorplan step,
which resizes cells on violating paths, and then reports setup timing with
``syn/report_unit.tcl``. Before placement the clock is ideal, the delays hold
pin loads but no wires, and the reset nets carry no buffers. The report
therefore covers data endpoints only: flop data pins, macro inputs and output
ports. Recovery and removal checks are left to the layout, and the repair of
the floorplan step leaves them out too (``syn/floorplan_repair.tcl``),
because no resizing can mend the unbuffered reset net. The summary is
written to ``units/summary.txt`` in the build folder, and the worst paths of
each unit to ``reports/asap7/<module>/base/lgm_unit_timing.rpt``.

Every figure before placement in this chapter was measured before the
ports had a driver and a load. The small build of
``lgm_csr``, timed again with them, meets the period with 162 ps (197 ps in
`Cells by build`_).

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
     - 15,092
     - 4,684
     - 8
     - 908
     - pass
   * - ``lgm_wbuf``
     - ``WBUF_TONES`` = 4,096, before the register copies per macro row
     - 41,695
     - 4,824
     - 128
     - 632
     - pass
   * - ``lgm_ingest``
     - full
     - 175,437
     - 11,837
     - 0
     - 258
     - pass
   * - ``lgm_gram``
     - 2 chains, 4 streams
     - 177,082
     - 14,700
     - 0
     - 103
     - pass
   * - ``lgm_inv4``
     - 4 streams
     - 1,256,926
     - 73,190
     - 53
     - 211
     - pass, by module before resizing, see `Block inversion by module`_
   * - ``lgm_wgen``
     - 2 chains, 4 streams
     - 379,382
     - 21,393
     - 6
     - 3
     - pass
   * - ``lgm_track``
     - 2 chains, 4 streams
     - 174,748
     - 9,493
     - 8
     - 35
     - pass
   * - ``lgm_eq``
     - 2 chains, 4 streams
     - 126,935
     - 6,920
     - 0
     - 4
     - pass
   * - ``lgm_demap``
     - ``NUM_STREAMS`` = 4
     - 204,317
     - 10,566
     - 7
     - 250
     - pass

Cells are standard cells after the floorplan step, without tie cells, and
flops are the sequential cells among them. The flop column was added after
``lgm_csr`` was measured. The full-size rows of ``lgm_csr``, ``lgm_seq``
and ``lgm_ingest`` and their worst paths below predate the ready copy of the
reset and later changes. Their later figures are in `Full design`_.
Every row was measured with ``make -C syn unit-<module>``. ``make -C syn units`` synthesizes ``lgm_inv4``
by module, so its summary leaves it out. A unit passes when its worst setup slack at the
slow corner is zero or more.

``lgm_wgen`` was timed again after its adds wider than 32 bits were split
(see the sections on wide adds below), which took its latency from 10 to 12
cycles. It meets the period with 3 ps (27 ps before the split), and its worst
path is still the SINR clamp at the write port. Synthesis left it at -13 ps,
and the floorplan step's repair resized two cells on that path. The run took
75 minutes on a host with a load average of 4 to 41, of which synthesis took
62 minutes, and its largest step needed 2.1 GB. The run predates the rise of
``InvLatency`` from 58 to 62 cycles, which lengthens only the Q delay line by 4
entries and 4 valid flops, away from the worst path. Since that run the SINR
clamps of the tone's context are registered one stage before the write, which
takes the context select off the worst path, and ``lgm_wgen`` builds its
stream pipes and weight lanes only for the streams and chains of its build.
It has not been timed again after these changes, so its row above and its
worst path below are those of the earlier RTL.

After its position rounding was narrowed, ``lgm_demap`` met the period with
250 ps (195 ps before), and its worst path now runs from the registered SINR
into the summary accumulator.

``lgm_track`` was timed again after the verdict's squared correlation sum was
split. It met the period with 35 ps (151 ps after its lane sums were split).
Its worst path now runs from the tap valid port into the reference valid
flags, where one NOR2 drives 18 loads unbuffered for 532 ps before placement.
No verdict stage is among its 30 worst endpoints, the nearest being the
reciprocal output at 199 ps. Since that run the detector registers the tap
valid, the tap, the soft reset, the context windows and the reference bank's
tag at its ports and runs one cycle behind them, so no
path starts at the tap valid port any more, and it builds its lanes and noise
tests only for the chains and streams of its build. Counted from the register
widths in the RTL, the input stage adds 152 flops at the timed size (2 chains,
4 streams) and 302 at 8 x 4, and the new sample is held one stage longer, 256
flops at the timed size and 1,024 at 8 x 4. The derate loop
(``lgm_track_derate``) was added after that as well. ``lgm_track`` has not
been timed again after these changes, so its row above and its worst path
below are those of the earlier RTL.

``lgm_inv4`` is synthesized by module, see `Block inversion by module`_.
Its RTL holds the three-stage ``lgm_cmul`` with both operands split (every
partial product at most 13x13) and the delay lines in shared register-file
RAMs. After elaboration in Yosys (``read_slang``, ``proc`` and ``flatten``) it
holds 67,396 flop bits and 53 fakeregfile 32x46 macros. It held 57,400 flop
bits, of which 10,680 were in delay lines (40,788 before the shared RAMs),
before its wide sums were split and the multiplies of the condition estimate
took three stages. The added bits are mostly the registered partial products
of those 44 multiplies.

``lgm_demap`` was 212,313 cells before its saturation was found from the
leading bits of each lane's 22-bit metric instead of a 64-bit two-way shift.
The cut is small because the 48 exact 12x22 products make up about 94 % of
each stream's logic, and a narrower product would change the LLR rule.

The datapath units repeat the same stages for every chain, so they are timed
with two chains and all four streams. Every pipeline stage of the 8-chain build
is present at that size, and only the adder tree over the chains is shorter,
because it adds once per stage. ``lgm_wbuf`` is timed with 64 tones, where
each bank access drives 4 macros, and at 4,096 tones, where it drives 64 and
the read passes a 16:1 row select. The 4,096-tone row was measured with
``make -C syn unit-lgm_wbuf LGM_PARAMS_lgm_wbuf="WBUF_TONES 4096"
BUILD=<folder>``, in a folder of its own so that it does not replace the
64-tone run. The sizes
are set per unit in ``syn/config.mk`` (``LGM_PARAMS_<module>``). Every unit
run starts from a clean folder, because the flow does not rebuild when only a
top parameter changes.

Technology mapping dominates the run time. A unit of about 200,000 cells takes
about 25 minutes on two cores and ``lgm_wgen`` (379,382 cells) took 62 minutes.
Synthesized by module, ``lgm_gram`` at 8 chains took 21 minutes. Keep the RTL unchanged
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
   * - ``lgm_wbuf`` (64 tones)
     - ``ingest_wbuf_wr_addr_i`` (input)
     - bank watermark register ``watermark_q``
     - 908
   * - ``lgm_wbuf`` (4,096 tones)
     - bank write enable register ``ram_we_q1``
     - write enable of the bank's 64 macros
     - 632
   * - ``lgm_demap``
     - registered SINR ``sinr_q1``
     - summary accumulator ``u_summary.acc_high_q``
     - 250
   * - ``lgm_ingest``
     - whitening scale ``u_setup.scale_o``
     - whitening product ``product_q2``
     - 258
   * - ``lgm_wgen``
     - ``seq_all_ctx_cfg_i`` SINR clamp ``sinr_min`` of slot 2 (input)
     - SINR field of stream 3 in the write data register ``wgen_wbuf_wr_data_o``
     - 3
   * - ``lgm_track``
     - ``ingest_track_valid_i`` (input)
     - reference valid flag ``ref_valid_q``
     - 35
   * - ``lgm_eq``
     - whitened sample ``white_im_q8_o`` of chain 0
     - weight product ``u_mac_mul.prod_ri_q1`` of stream 0, chain 0
     - 4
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
the RU table adds 240 12-bit compares. One layout run holds about 40,000
cells on this host, and the small build of ``lgm_seq`` holds 40,955 after
synthesis, so it is laid out at the small build as its parts (see
`Layout`_).

In ``lgm_wbuf`` at 64 tones the worst path is the decode of an H write, from
its address port to the bank's watermark register. No macro input is driven
from a port in the cycle it arrives, and the read data register of a port is
reached 249 ps after the clock at 64 tones and 367 ps at 4,096 tones (slack
1,607 and 1,499 ps, see `Layout`_). At 4,096 tones the worst path is the
registered write enable of a bank, which drives the write enable pins of all 64
macros of the bank through one inverter (1,041 ps before placement). The
registered enables and address of an access fanned out to the macros of their
bank in the same way. These 4,096-tone figures predate the copies of those
registers per row of macros that the store now has. With the copies the
store meets the period with 861 ps, and its worst path runs from the read
address port to a row address register (see `Full design`_).
In ``lgm_demap`` each stream now has its own copy of the constellation
constants (``axis_q1``), which cut the buffer tree on the old worst path from
about 340 ps to about 30 ps. The worst ``lgm_wgen`` path
starts at an input port, so it has the period less the 563 ps input delay.
The context slot is selected by the tone's context code, and each SINR code is
then clamped to ``sinr_min`` and ``sinr_max`` by two 12-bit compares in series
before the write data register. With 3 ps left before placement, the wires of
the layout were likely to take it below zero, so the selected context's SINR
clamps are now registered one stage earlier. The worst ``lgm_track`` path also
started at an input port, and the tap valid is now registered at the port.
Neither unit has been timed again, so the slack of their new worst paths is
not known.

``lgm_eq`` was timed again after every multiply took two stages
(``EqLatency`` 19, see `Wide adds in the back end`_). It meets the period
with 4 ps, against 249 ps with the three-stage split form, and holds 2,701
fewer flops. Its worst path is again the 15x18 weight product fed by a
whitened sample, which drives the weight products of all four streams. The
30 worst endpoints are all single products (weight, chain rotation and gain
products, 4 to 51 ps), and no final add of a complex multiply is among them.
The run took 34 minutes on a host with a load average of 25 to 35. It
predates the single scaling, whose gain product takes the 35-bit sum of a
stream in two parts, and the unit has not been timed again since. The
stream lane ``lgm_eq_stream`` with the gain 1 + c, its 35-bit join
included, routes with 50.6 ps of setup slack at WC (Layout).

Each changed module was also timed at the smallest build that holds it.
The stage figures below come from the netlists before resizing.

.. list-table::
   :header-rows: 1

   * - Stage
     - 1 chain, 1 stream (ps)
     - 2 chains, 4 streams (ps)
   * - Rotation factor products, 16x16
     - 342
     - 56
   * - Rotation factor sum with the rounding bit and clip, 33 bits
     - 500
     - 171
   * - Chain rotation products, 16x18
     - 360
     - 6
   * - Chain rotation sums, 35 bits
     - 447
     - 204
   * - Whitening product, 18x17
     - 401
     - 147
   * - Weight products, 15x18
     - 325
     - 4
   * - Weight product sums, 34 bits
     - 400
     - 252

The whole unit at 1 chain and 1 stream meets the period with 325 ps after
the floorplan step (``make -C syn unit-lgm_eq
LGM_PARAMS_lgm_eq="NUM_CHAINS 1 NUM_STREAMS 1"``). The same products are
much slower in the flat 2-chain netlist, where ABC maps all 56 multipliers in
one call, so the 2-chain figure is the one to hold against a layout.
Alone, with the 188 ps input delay of their layouts, ``lgm_eq_chain`` meets
the period with 425 ps (rotation factor input into a chain product) and
``lgm_eq_stream`` at 1 chain with 227 ps (exponent shift input to the clip
output), see `Layout`_.

Any unit that fails keeps its figure in the table, and its worst paths are
listed here with the pipelining that closes them.

Block inversion by module
-------------------------

``make -C syn unit-lgm_inv4`` synthesizes ``lgm_inv4`` by module (see
`Flow setup`_) and then runs ``make -C syn parts-lgm_inv4``. That target
times the whole unit and every kept module of the same netlist alone with
``syn/time_parts.tcl`` in OpenSTA. Each module is linked as the top and
constrained by ``syn/constraint.sdc``, at the slow corner, before placement
and before resizing. The summary is written to ``units/lgm_inv4_parts.txt``
in the build folder and the worst path of each module to
``units/lgm_inv4_parts.rpt``. The target fails unless every module has a
slack. The floorplan step is not run, because its resizing took more than
20 minutes on the whole unit and cannot buffer the nets between modules.

The 218 modules that slang elaborates below ``lgm_inv4`` reduce to 63
parameter sets, and ABC maps the 51 kept ones and the top once each. The six
multiplier sets stand for 88 instances. The figures below were measured with
``make -C syn full-lgm_inv4``, which runs ``unit-lgm_inv4`` with the same
``NUM_STREAMS``. Synthesis took 66 minutes on two cores at a load average
near 35, with a peak of 0.57 GB. The flat synthesis had been
stopped after more than 90 minutes of technology mapping, and a flat
``lgm_inv_kg`` alone handed ABC 134,368 gates and was still in ABC after
11 minutes. With the module sets, ABC took about 2 minutes for each 24-bit
multiplier.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - ``lgm_inv4``, ``NUM_STREAMS`` = 4
     - 1,256,926
     - 73,190
     - 53
     - 211

The whole unit meets the period before placement. Its worst path is that of
``lgm_inv_cond`` alone, from the P0 diagonal input into the register of the
largest diagonal. Timed alone, each kept module sees an ideal driver at its
input ports, so its own figure leaves out the nets between modules. Neither
figure replaces a run with buffering, which only the layout flow does here.
Earlier runs of the same target were set by nets of the slot enable, which
no buffer reaches before placement: -1,544 ps when one enable from
``gram_inv_valid_i`` still held every stage register (one ``BUFx4f`` into
752 pins), -3,356 ps when that enable, unregistered, drove only the RAMs and
block differences (one ``INVx1`` into 134 pins), and -3,660 ps when it was
registered once for each of its five users and the copy for the condition
estimate drove the enables of the block difference that forms F in the
condition estimate. The previous run of ``full-lgm_inv4`` gave -49 ps on the
adjugate negation in front of ``u_kg_x`` (see `Full design`_).

The flops inside the kept modules keep their enable muxes, because the
constant enable is tied in the parent and synthesis does not carry a
constant into a kept module.

The kept modules, timed alone, are listed below. The modules of the
condition estimate work on 16 bits (``CondW``) and those of the inversion
path on 24 bits (``InvW``). Instances counts the instances in ``lgm_inv4``,
and each row counts the cells of the kept modules below it.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter set
     - Instances
     - Cells
     - Flops
     - Worst setup slack (ps)
   * - ``lgm_cmul_p2``, ``lgm_cmul_p6``
     - 24x24, three stages, two forms of the conjugate
     - 18, 14
     - 17,096, 16,498
     - 595, 595
     - 271, 210
   * - ``lgm_cmul_p4``
     - 24x25, three stages
     - 12
     - 16,789
     - 607
     - 100
   * - ``lgm_cmul_p3``, ``lgm_cmul_p5``
     - 16x16, three stages, two forms of the conjugate
     - 18, 14
     - 8,060, 8,174
     - 403, 403
     - 445, 363
   * - ``lgm_cmul_p1``
     - 16x17, three stages
     - 12
     - 8,515
     - 415
     - 375
   * - ``lgm_recip_p2``, ``lgm_recip_p1``
     - 24 and 16 bits
     - 2, 2
     - 4,942, 3,392
     - 117, 85
     - 669, 791
   * - ``lgm_inv2_p2``, ``lgm_inv2_p1``
     - 24 and 16 bits
     - 2, 2
     - 78,864, 41,208
     - 4,583, 3,213
     - 210, 363
   * - ``lgm_inv_kg_p4``, ``lgm_inv_kg_p3``
     - 24 bits, ``NEGATE`` 0 and 1
     - 1, 1
     - 142,724, 143,695
     - 6,210, 6,212
     - 210, 210
   * - ``lgm_inv_kg_p2``, ``lgm_inv_kg_p1``
     - 16 bits, ``NEGATE`` 0 and 1
     - 1, 1
     - 70,336, 70,880
     - 3,943, 3,943
     - 363, 363
   * - ``lgm_inv_scale_p1``, ``lgm_inv_scale_p2``
     - 24 and 16 bits
     - 2, 2
     - 72,591, 37,397
     - 3,072, 2,111
     - 124, 375
   * - ``lgm_inv_hp_p1``, ``lgm_inv_hp_p2``
     - 24 and 16 bits
     - 2, 2
     - 107,155, 51,011
     - 4,338, 2,817
     - 271, 445
   * - ``lgm_inv_sub_p1``, ``lgm_inv_sub_p2``
     - 24 and 16 bits
     - 2, 2
     - 8,554, 5,204
     - 1,344, 783
     - 552, 703
   * - ``lgm_inv_norm_p1`` to ``_p10``
     - 10 sets of entry count and width
     - 1 to 4 each
     - 895 to 5,317
     - 158 to 608
     - 873 to 954
   * - ``lgm_inv_delay_p1`` to ``_p16``
     - 16 sets of width and depth
     - 1 or 2 each
     - 12 to 1,152
     - 12 to 1,056
     - 1,191 to 1,215
   * - ``lgm_inv_delay_ram_p1`` to ``_p4``
     - 4 sets, 9 to 16 fakeregfile 32x46 macros each
     - 1 each
     - 36
     - 20 to 27
     - 1,024 to 1,095
   * - ``lgm_inv_cond``
     - ``NUM_STREAMS`` = 4
     - 1
     - 420,837
     - 29,020
     - 211

Every module meets the period alone. The least slack is in ``lgm_cmul_p4``
(100 ps) and ``lgm_inv_scale_p1`` (124 ps), both from an input port into a
first-stage partial product. The 24-bit ``lgm_inv2`` went from -44 ps to
158 ps when its off-diagonal negate moved in front of its delay line, and
gives 210 ps in the run of the table. The worst path of ``lgm_inv_cond``
runs from its Gram input into the register of the largest diagonal.

The figures of this section predate the split of ``lgm_inv2``,
``lgm_inv_kg``, ``lgm_inv_hp`` and ``lgm_inv_scale`` into repeated modules
(see `Inversion layout builds`_). The keep list now also holds those
modules (``lgm_inv2_det``, ``lgm_inv_kg_entry``, ``lgm_inv_hp_part`` and
``lgm_inv_scale_entry``), so ABC maps each of their parameter sets once
instead of mapping each parent whole.

The longer list has been run only at the small build, with ``make -C syn
small-lgm_inv4`` (``NUM_STREAMS`` = 2), once before and once after the
change on otherwise the same tree. At 2 streams the unit has no block path,
so only ``lgm_inv2_det`` and ``lgm_inv_scale_entry`` are present.
``syn/dedup.tcl`` joined them as it joins the other modules, into
``lgm_inv2_det_p1`` and ``_p2`` (16 and 24 bits, one instance each) and
``lgm_inv_scale_entry_p1`` and ``_p2`` (16 and 24 bits, two instances
each). ``lgm_inv_kg_entry`` and ``lgm_inv_hp_part`` have not been
synthesized by module, because the 4-stream build holds more than 300,000
cells and ``full-lgm_inv4`` was not run on this tree. Both runs were made
with ``NUM_CORES`` at 2 on a shared host at a load average of 8 to 12.

.. list-table::
   :header-rows: 1

   * - Figure, small build
     - Before
     - After
   * - ``lgm_inv4`` cells, flops, macros
     - 126,194, 9,023, 3
     - 126,329, 9,023, 3
   * - ``lgm_inv4`` worst setup slack (ps)
     - 444
     - 444
   * - ``lgm_inv_cond`` cells, worst setup slack (ps)
     - 43,389, 444
     - 43,474, 444
   * - ``lgm_inv2_p2`` (24 bits) cells, worst setup slack (ps)
     - 78,739, 196
     - 78,789, 196
   * - ``lgm_inv2_p1`` (16 bits) cells, worst setup slack (ps)
     - 38,642, 0
     - 38,727, 0
   * - ``lgm_inv2_det_p2``, ``lgm_inv2_det_p1`` cells
     - flattened
     - 35,740, 16,844
   * - ``lgm_inv2_det_p2``, ``lgm_inv2_det_p1`` worst setup slack (ps)
     - flattened
     - 196, 0
   * - ``lgm_inv_scale_entry_p2``, ``lgm_inv_scale_entry_p1`` cells
     - flattened
     - 17,003, 7,971
   * - ``lgm_inv_scale_entry_p2``, ``lgm_inv_scale_entry_p1`` worst setup
       slack (ps)
     - flattened
     - 125, 12
   * - Synthesis (``1_2_yosys``), minutes:seconds
     - 5:52
     - 5:39
   * - Whole target, minutes:seconds, peak memory
     - 7:01, 0.63 GB
     - 6:49, 0.65 GB

Every other kept module (``lgm_cmul``, ``lgm_recip``, ``lgm_inv_norm``,
``lgm_inv_delay`` and ``lgm_inv_delay_ram``) kept its cells and slack, and
the worst path of the unit is still the one from the A0 normalizer of the
condition estimate into a first-stage product of the 16-bit determinant.
The change added 135 cells. At 2 streams it made no difference to the run
time beyond the noise of the host, because each ``lgm_inv2`` holds one
determinant and two scale entries, and an entry holds little more than one
``lgm_cmul``, which was kept already. The gain is expected in the block path
at 4 streams, where ``lgm_inv_kg`` alone handed ABC 134,368 gates, and has
not been measured. The run before the change gave 77 cells more than the
``lgm_inv4`` row of `Cells by build`_, which was measured on an earlier
tree.

The 0 ps of the 16-bit ``lgm_inv2_det`` is the path that gave the 16-bit
``lgm_inv2`` its 0 ps before the change, and the -13 ps of ``lgm_cmul_p2``
(the ``u_mul_ad`` multiply of that determinant) did not change. Both are
paths from an input port, at the default input delay of 563 ps, into a
first-stage product register. In the whole unit the same registers have at
least the unit's 444 ps.

The table above predates the trace estimate and the two-stage multiplies of
the condition estimate, so its rows for the 16-bit modules and for
``lgm_inv_cond`` are those of the three-stage form. ``full-lgm_inv4`` has
not been run again. The condition estimate was then timed alone at the slow
corner before placement, in the builds below.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Worst setup slack (ps)
     - Worst path
   * - ``lgm_inv_cond``, ``NUM_STREAMS`` = 2, after the floorplan step
     - 21,952
     - 2,611
     - 297
     - P0 diagonal port into the first pair sum of the trace
   * - ``lgm_inv_kg``, ``W`` = 16, after the floorplan step
     - 48,527
     - 1,987
     - -165
     - adjugate port into a 16x16 product register
   * - ``lgm_inv_kg``, ``W`` = 16, before resizing, input delay of 188 ps
     - 48,527
     - 1,987
     - 155
     - the same path
   * - ``lgm_inv_scale``, ``W`` = 16, after the floorplan step
     - 16,167
     - 951
     - 31
     - reciprocal port into a 16x17 product register
   * - ``lgm_inv_scale``, ``W`` = 16, before resizing, input delay of 188 ps
     - 16,167
     - 951
     - 407
     - the same path

The 2-stream build of ``lgm_inv_cond`` is the smallest that holds its
16-bit ``lgm_inv2`` with the two-stage multiplies, the trace sums, the
alignment, the float conversion and the limit compare. The 4-stream build
held 420,837 cells and was not run. In the 2-stream build the product stage
of the two-stage multiplies has 387 ps of slack and the 33-bit sum stage
404 ps, and no stage after A0^-1 is among the 30 worst endpoints. ``lgm_inv_kg`` at 16
bits (``make -C syn unit-lgm_inv_kg LGM_PARAMS_lgm_inv_kg="W 16"``) holds
the gain products of the block path. Every adjugate entry drives the
multipliers of both rows, and from a port with the default input delay of
563 ps the 16x16 product misses the period. In ``lgm_inv_cond`` the
gain products take their operands from the registers of the normalizers,
the delay RAMs and the block difference, so the same netlist was timed again
with ``LGM_INPUT_PERCENT`` at 10, as for a sub-unit laid out alone, and meets
the period with 155 ps. ``lgm_inv_scale`` at 16 bits holds the 16x17
multiplies, whose 34-bit sum stage is the widest of the condition estimate.
It meets the period at either input delay, and its sum stage is not among
its 30 worst endpoints. ``lgm_inv_hp`` at 16 bits was not timed.

Ingest and Gram
---------------

Every add and compare in ``lgm_ingest`` and ``lgm_gram`` is at most 32 bits
wide. The Gram sums are kept at full width for exactness, so the wider ones are
split: the low part and its carry or compare result are registered, and the
high part is finished in the next stage. Each split gives the same bits as the
full-width operation, so the model is unchanged.

.. list-table::
   :header-rows: 1

   * - Operation
     - Full width (bits)
     - Split
   * - Chain sums of the Gram entries
     - 34 to 36
     - Each product is cut at bit 16 into an unsigned low part and a signed
       high part, which are added in two trees of 17 to 19 bits. One stage
       then adds the carries of the low tree to the high sum (20 bits).
   * - Square of a diagonal term
     - 33
     - The two squares are added in 32 bits, because each is at most 2^30.
   * - Loading scaled and rounded
     - 39
     - Low 21 bits with the rounding bit, then the high 22 bits.
   * - Loading raised to the floor
     - 42
     - The floor has 32 bits, so the compare takes the low 32 bits of the
       loading and any set bit above them.
   * - Loading rounded to a float
     - 42
     - Only the low 26 bits of the rounding add are kept.
   * - Loaded diagonal, diagonal plus floor
     - 43 and 42
     - Low 16 bits, then the high 26 bits with the carry and the saturation.
   * - Largest active diagonal
     - 42
     - Low 21 bits of every ordered pair, then the high 21 bits and the pick.
   * - Block rounding
     - 43
     - Only the low 25 bits of the rounding add are kept, because the
       rounded value has 24.
   * - Whitening setup floor compare
     - 38
     - Low 19 bits, then the high 19 bits.
   * - Whitening setup reference pick
     - 38
     - Low 19 bits of all 28 pairs of chains at once, then the high 19 bits
       and the pick of the lowest chain among equal values. This replaces the
       three-level tournament, so the setup still takes 8 cycles.
   * - Whitening setup reference equality
     - 38
     - Low 19 bits beside the table product, the high 19 bits beside the
       rounding.

The splits add two stages to the block path (``GramLatency`` = 16) and one to
the Q path (``GramQLatency`` = 6). ``lgm_wgen`` and the background read-back
spacing in ``lgm_top`` take both from ``lgm_front_pkg``. A loaded diagonal
now saturates 9 cycles after its input.

The table below holds the figures of the two units. ``lgm_ingest`` was timed
with ``make -C syn unit-lgm_ingest`` on the RTL in which the floor conversion
and the floor compare already took one stage each, but before the compares
were cut to 19 bits. It now meets the period, and its setup compares had more
than 280 ps of slack. The worst paths were the 16x16 multiplies of the setup
table values (251 ps) and of the whitening (270 ps). Timed again after the
compares were cut, the unit meets the period with 214 ps, and its worst path
is the whitening multiply. Timed once more after the background build took
the weight store's three-cycle read, it meets the period with 258 ps on the
same path.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - ``lgm_ingest``, full
     - floor compare in its own stage, 38-bit compares
     - 170,982
     - 11,669
     - 0
     - 251
   * - ``lgm_ingest``, full
     - compares cut to 19 bits
     - 174,490
     - 11,824
     - 0
     - 214
   * - ``lgm_ingest``, full
     - three-cycle weight reads in the background build
     - 175,437
     - 11,837
     - 0
     - 258
   * - ``lgm_gram``, 2 chains, 4 streams
     - registered input, sums at full width
     - 168,830
     - 12,771
     - 0
     - 105
   * - ``lgm_gram``, 2 chains, 4 streams
     - sums split
     - 177,082
     - 14,700
     - 0
     - 103
   * - ``lgm_gram``, 2 chains, 4 streams
     - sums split, by module before resizing
     - 506,149
     - 24,236
     - 0
     - -562
   * - ``lgm_gram``, 8 chains, 4 streams
     - sums split, by module before resizing
     - 600,883
     - 31,052
     - 0
     - -869

Before the split, the worst ``lgm_gram`` path was the 16x16 multiply from the
registered input through the stream mask (105 ps), and at 2 chains the chain
adder tree kept 219 ps and the loaded diagonal 149 ps.

After the split, at 2 chains, the worst ``lgm_gram`` path runs from the
registered input into the first stage of a 16x16 complex multiply (103 ps).
At 8 chains the unit is synthesized by module (see `Flow setup`_) and timed
like ``lgm_inv4`` (see `Block inversion by module`_), with
``make -C syn unit-lgm_gram LGM_PARAMS_lgm_gram="NUM_CHAINS 8 NUM_STREAMS 4"``.
The parameters reach ``VERILOG_TOP_PARAMS`` from the command line. Use a build
folder of its own (``BUILD``) if you want to keep the 2-chain run, because the
target clears the unit's folder. The keep list holds ``lgm_cmul``,
``lgm_gram_split_sum``, ``lgm_add_tree``, ``lgm_normalize`` and
``lgm_sign_count``. The 104 modules that slang elaborates below ``lgm_gram``
reduce to 9 parameter sets, and the 48 complex multipliers share one of them.
Synthesis took 21 minutes on two cores on a shared host, with a peak of
1.6 GB. ABC took 18 minutes of it, nearly all on the 170,310 gates of the
unit's own logic (the diagonal squares, the stream mask, the loading and the
compares), which stays flat.

Its whole-unit row is the last of the table above. The unit fails by 869 ps before
placement and before resizing. The worst path is logic inside the unit's own module, not a
net between kept modules. It starts at the stream count of the registered
tone header (``input_q1``), whose decoded mask gates the 256 sample bits of one
stream across the 8 chains. ABC buffered that mask as a serial chain of 25
buffers, most of them driving 10 loads, which takes 1,177 ps. The mask gate then
drives 12 pins in one ``lgm_cmul``, whose first-stage partial product takes
another 1,316 ps. The repair after placement is expected to replace the chain
with a tree, which has not been run at this size.

The kept modules, timed alone, are listed below. Instances counts the
instances in ``lgm_gram``, and each row counts the cells of the kept modules
below it.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter set
     - Instances
     - Cells
     - Flops
     - Worst setup slack (ps)
   * - ``lgm_cmul``
     - 16x16, two stages, conjugate of the second operand
     - 48
     - 7,993
     - 194
     - -35
   * - ``lgm_gram_split_sum``
     - 8 inputs of 33 bits, split at bit 16
     - 16
     - 2,142
     - 260
     - 807
   * - ``lgm_add_tree``
     - one half of a split sum
     - 32
     - 1,071
     - 130
     - 807
   * - ``lgm_normalize_p1``
     - 16 values of the condition estimate
     - 1
     - 4,099
     - 523
     - 898
   * - ``lgm_normalize_p2``, ``lgm_normalize_p3``
     - 4 and 8 values of 24 bits
     - 2, 1
     - 1,651, 3,177
     - 205, 397
     - 923, 903
   * - ``lgm_sign_count_p1`` to ``_p3``
     - one per ``lgm_normalize`` set
     - 1, 1, 2
     - 216 to 451
     - 0
     - 406 to 430

``lgm_cmul`` alone fails by 35 ps because its worst path starts at an input
port, which leaves only 70 % of the period to the multiply. Inside the unit
its inputs come from the mask gates, which are registered data one gate deep.

The 2-chain size was also run by module, with ``make -C syn unit-lgm_gram
LGM_KEEP_lgm_gram="lgm_cmul lgm_gram_split_sum lgm_add_tree lgm_normalize
lgm_sign_count"``,
so that it can be compared with the flat run of the same RTL. The two modes
differ in two ways. The RTL builds the multipliers and sums for all 8 chains
and zeroes the samples of the chains above ``NUM_CHAINS``. The flat run
removes the masked chains by constant propagation, but constants do not
cross the boundary of a kept module, so by module the 36 multipliers and the
sums of the masked chains stay (506,149 cells against 177,082). The flat
run's slack is also taken after the resizing of the floorplan step, and the
run by module is timed before any resizing. The worst path by module is the same stream mask into a multiplier,
here through 17 buffers in series (788 ps), which gives -562 ps where the flat
run meets the period with 103 ps. Each kept module times the same at both
sizes and differs by at most 51 cells. Synthesis by module took 9 minutes at
2 chains.

The two runs below came before the synthesis by module and were stopped in
technology mapping. They give no figure.

.. list-table::
   :header-rows: 1

   * - Run
     - Before ABC
     - In ABC
     - End
   * - By module (``SYNTH_HIERARCHICAL=1``), before the modules were joined
     - not recorded
     - 32 adder trees and 5 of the 48 complex multipliers mapped, about
       1.5 minutes each
     - stopped after 25 minutes of technology mapping
   * - Flat
     - 8.5 minutes, 2.2 GB
     - 662,315 gates in one call, not finished after 53 minutes (0.8 GB
       beside the 2.2 GB of Yosys)
     - stopped, no cell count or slack

Wide adds in the back end
-------------------------

Every add, subtract and compare of ``lgm_wgen``, ``lgm_eq``, ``lgm_demap`` and
``lgm_track`` was checked against the budget of one add of at most 32 bits per
stage. The ones below were wider and have been split, each bit-exact with the
model (unit tests and top-level cases at 2x2 and 8x4).

.. list-table::
   :header-rows: 1

   * - Unit
     - Stage
     - Before (bits)
     - After (bits)
   * - ``lgm_wgen``
     - MSE product, merge of its two halves
     - 36
     - 18, then 18 in the next stage
   * - ``lgm_wgen``
     - one minus the MSE
     - 41
     - 21, then 20 with the borrow in the next stage
   * - ``lgm_eq``
     - rounding of the rotated and whitened samples
     - 36
     - 22
   * - ``lgm_eq``
     - rounding of the scaled symbol
     - 47 as written
     - 18
   * - ``lgm_demap``
     - axis position, rounding and clip to the outermost point
     - 36
     - 22
   * - ``lgm_track``
     - lane sums, one tree level per stage
     - 34 to 38
     - 18 to 22, low and high trees
   * - ``lgm_track``
     - job accumulator and its join at the end of the job
     - 23
     - 28
   * - ``lgm_track_verdict``
     - sum of the squared correlation parts, after merging each square
     - 36, after two 27-bit merges
     - 29 (real and imaginary parts paired), then a 27-bit merge in the next stage
   * - ``lgm_track_verdict``
     - correction product, merged and negated for the imaginary part
     - 37, after a 28-bit merge
     - 19 (negation of the imaginary part four stages earlier), then the 28-bit merge
   * - ``lgm_eq``
     - gain product of the 35-bit sum
     - 52
     - 35 with a 17-bit second operand, the low 17 bits of the sum multiplied
       apart and joined in the next stage

A rounding add is done on the shifted value with the last dropped bit as the
carry, so it is no wider than its result. The two ``lgm_wgen`` splits add two
stages, so ``WgenLatency`` is 12 and the weights are held two stages to meet
the SINR and gain. The ``lgm_track`` accumulator keeps the low and high
sums apart for the whole job, so its latency is unchanged. The squared
correlation takes one more verdict stage. The imaginary part of the
correlation is negated where it is only carried, and the product of the
negated value is exact, so the correction needs no extra stage. The
detector's latency (``TrackLatency``, 33 cycles) is set by the derate loop
that follows the correction (:doc:`arith_track`, Timing).

Every multiply of ``lgm_eq`` takes the two stages that the requirements give
for a complex multiply. The rotation of each chain (16x18) and the weight
products (15x18) use the two-stage ``lgm_cmul``, whose second stage adds two
products on 35 and 34 bits. The rotation factor adds its two 16x16 products
and the rounding bit 2^13 on 33 bits and clips the factor in the same stage.
The whitening multiply forms the whole 18x17 product in one stage. The gain
multiply registers the products of the 17-bit factor M with both parts of
the stream's sum (17x17 for the low part and 18x18 for the high part) and
joins them with one 35-bit add. Only the low 17 bits of that add have two
operands, and the upper 18 bits take the carry into the high product. The
final adds of a complex multiply and this join are the only adds of the
back end wider than 32 bits, and each is one carry chain between two
registers, so ``EqLatency`` is 19 and the weight read, three cycles long, is
issued at stage 4 (``EqReadStage``). The unit was timed again after this
change, see `Unit timing`_. The 17-bit factor M and its 35-bit join came
later and have not been timed.

One stage is left as it is. The ``lgm_demap`` scale product merges its two
halves on 32 bits (bits 16 to 47).

The compares of ``lgm_eq`` and ``lgm_track_verdict`` that clip a
34- to 70-bit value to a fixed limit compare with a constant, so they reduce
to a check of the upper bits and hold no carry chain.

Block inversion
---------------

The inversion path of ``lgm_inv4`` works on 24-bit mantissas and the condition
estimate on 16 bits. The complex multiplies of the inversion path (24x24 and
24x25) take the three-stage ``lgm_cmul``. Those of the condition estimate
(16x16 and 16x17) take the two-stage form, whose second stage adds or
subtracts two whole products in one 33- or 34-bit carry-propagate add. The
final add of a complex multiply is not an adder tree, and a sum of this width
fits the period after the product register. The widths below are those of the
24-bit path, as ``$alu`` and ``$macc`` cells after ``alumacc`` in Yosys.

.. list-table::
   :header-rows: 1

   * - Stage of the three-stage ``lgm_cmul``
     - Operation
     - Width (bits)
   * - 1
     - four partial products of each real product
     - at most 13x13
   * - 2
     - low and high sums of the six partial products of each output
     - 27, and 25 or 26
   * - 3
     - carry of the low sum into the high sum
     - 25 or 26

No stage of ``lgm_cmul`` adds more than 27 bits. The second stage reduces six
partial products in carry-save form before its one carry-propagate add.

The 48-bit sums of two products in ``lgm_inv_kg`` and ``lgm_inv_hp`` and the
48-bit difference in ``lgm_inv_sub`` are added in two stages. The first adds
the low 24 bits of the operands (26 bits wide with the carry, 25 for the
difference) and, beside it, the high 24 bits. The second adds the carry into
the high half (24 bits). At 16 bits these sums are 32 bits wide and take one
stage. ``lgm_inv_sub`` at 24 bits, timed alone before placement
(``make -C syn unit-lgm_inv_sub``), meets the period at the slow corner with
451 ps of slack in 10,925 cells. Its worst path runs from the exponent inputs
to the registered alignment shifts.

``lgm_inv2`` subtracts the low 24 bits and the high 26 bits of a*d and
abs(b)^2 separately, in its determinant module ``lgm_inv2_det``. The next
stage carries the borrow of the low half into the high half and compares
the floor with the two halves at the same time, so it selects the floored
determinant without a 50-bit compare. The test for a determinant at or below
zero is a sign bit and a zero detect, and the leading-zero count and
normalizing shift that follow hold no carry chain.

``lgm_recip`` forms only the low ``IW + 3`` bits of ``x*seed``. They hold
``x*seed - 1`` exactly, because the seed is within 0.63 * 2^-SEEDW of ``1/x``.
The product of the seed and the rounded correction step then replaces the
13x27 product, and the clamp is the carry bit of the final add. The widths
below are those of the 24-bit instance in ``lgm_inv2``.

.. list-table::
   :header-rows: 1

   * - Module
     - Stage
     - Width (bits)
   * - ``lgm_inv2``
     - low and high halves of a*d - abs(b)^2
     - 25 and 26
   * - ``lgm_inv2``
     - borrow into the high half, floor compare of each half
     - 26, 27 and 24
   * - ``lgm_recip``
     - low bits of x*seed (24x13) with the rounding bias
     - 27
   * - ``lgm_recip``
     - seed times correction step (13x17), rounded
     - 31
   * - ``lgm_recip``
     - seed plus the scaled term
     - 25

The two blocks were timed alone with ``make -C syn unit-lgm_recip`` and
``make -C syn unit-lgm_inv2``, before and after the split, at the sizes in
``syn/config.mk``.

.. list-table::
   :header-rows: 1

   * - Block
     - RTL
     - Cells
     - Flops
     - Worst setup slack (ps)
   * - ``lgm_recip``, 24 bits
     - 38-bit subtraction and 41-bit rounding add
     - 6,681
     - 148
     - 401
   * - ``lgm_recip``, 24 bits
     - low product bits, adds of at most 31 bits
     - 5,397
     - 117
     - 757
   * - ``lgm_inv2``, 24 bits
     - 50-bit determinant and floor compare
     - 44,618
     - 3,326
     - 4
   * - ``lgm_inv2``, 24 bits
     - determinant and floor compare by halves
     - 43,108
     - 3,296
     - 17
   * - ``lgm_inv2``, 24 bits
     - off-diagonal negate ahead of its delay line
     - 41,530
     - 3,298
     - 107

The worst path of ``lgm_recip`` is now the seed lookup from ``x_i``, which
the unit run drives from a port. The worst path of ``lgm_inv2`` ran from
``herm_i`` into the first stage of ``lgm_cmul`` in the first two runs, and
the off-diagonal multiply took its operand through a 24-bit negate. The
negate now sits in front of the delay line that feeds that multiply, which
gave the third row (``make -C syn unit-lgm_inv2``). The floor select
of ``lgm_inv2`` keeps 485 ps of slack, less than the 795 ps of the 50-bit
compare, because it waits for the zero detect of the high difference.

Layout
------

The whole design is far larger than one layout run can hold on a 24 GB host,
which is about 40,000 cells on ASAP7 (about 12 GB in detailed routing), so
``make -C syn pnr`` lays out every unit alone, one run at a time, from the
same ``syn/config.mk`` and ``syn/constraint.sdc``. ``make -C syn
layout-<module>`` runs one unit. Each unit is laid out at the smallest build
that holds its logic, set by ``LGM_LAYOUT_<module>`` in ``syn/config.mk``.
Where even that build is too large, its sub-units are laid out in its place,
and ``LAYOUTS`` in ``syn/Makefile`` lists what ``pnr`` runs. The store's 32
fakeram7 256x256 macros are placed by ``syn/macro_grid.tcl`` in eight
columns of four, with a 2 um halo and a routing channel on the left of every
column, because every pin of the macro sits on its left edge. The macros' LEF
and Liberty views come from the platform, and their GDS cells are allowed to
be empty.

A layout passes when every net is routed with no router DRC violation and
no setup, hold, recovery or removal slack is negative at WC or BC. The runs
described in this section were made under the previous constraints, with
ports that had no driver or load, the reset input of the unit cut by a false
path and a minimum output delay of +94 ps. They report setup at WC and hold
at BC only.

The table below gives the layout build of each unit. Every row was measured
with ``make -C syn unit-<module> LGM_PARAMS_<module>="<build>"``, so cells
and slack are taken after the floorplan step and before placement, as in
`Unit timing`_. Pins counts the port bits. A die must give the pins a
perimeter of about 1 um for every 10.4 of them, so a unit with thousands of
pins gets a larger die than its cells need.

.. list-table::
   :header-rows: 1

   * - Unit or sub-unit
     - Build
     - Cells
     - Flops
     - Pins
     - Slack before placement (ps)
     - Use
   * - ``lgm_csr``
     - full
     - 28,126
     - 3,545
     - 2,416
     - 124
     - layout build
   * - ``lgm_seq``
     - small build
     - 40,266
     - 6,748
     - 5,760
     - 283
     - layout build
   * - ``lgm_ingest``
     - small build
     - 33,394
     - 2,935
     - 7,939
     - 199
     - layout build
   * - ``lgm_gram``
     - 1 chain, 1 stream
     - 24,744
     - 3,700
     - 4,007
     - 533
     - layout build
   * - ``lgm_gram``
     - 1 chain, 2 streams
     - 41,814
     - 5,424
     - 4,007
     - 356
     - above one run
   * - ``lgm_wgen``
     - 1 chain, 1 stream
     - 23,557
     - 2,393
     - 3,671
     - 264
     - replaced by its modules
   * - ``lgm_wgen_lane``
     - 4 streams, real part
     - 22,640
     - 920
     - 364
     - not measured
     - layout build of ``lgm_wgen``
   * - ``lgm_wgen_stream``
     - one stream
     - 13,409
     - 842
     - 85
     - not measured
     - layout build of ``lgm_wgen``
   * - ``lgm_eq``
     - 1 chain, 1 stream
     - 40,073
     - 2,660
     - 3,262
     - 325
     - above one run
   * - ``lgm_eq_stream``
     - ``NUM_CHAINS`` = 2
     - 23,975
     - 1,208
     - 229
     - -70
     - layout build of ``lgm_eq``
   * - ``lgm_eq_stream``
     - ``NUM_CHAINS`` = 1
     - 16,041
     - 968
     - 165
     - -53
     - not used
   * - ``lgm_eq_chain``
     - one chain
     - 12,899
     - 404
     - 137
     - 50
     - layout build of ``lgm_eq``
   * - ``lgm_demap``
     - 1 stream
     - 60,826
     - 4,217
     - 1,839
     - 268
     - above one run
   * - ``lgm_demap_stream``
     - one stream
     - 42,655
     - 1,668
     - 219
     - -15
     - above one run, split
   * - ``lgm_demap_llr``
     - one axis
     - 10,959
     - 274
     - 213
     - not measured
     - layout build of ``lgm_demap``
   * - ``lgm_track``
     - 1 chain, 1 stream
     - 82,086
     - 9,201
     - 2,822
     - 329
     - above one run
   * - ``lgm_track_verdict``
     - ``NUM_CHAINS`` = 1
     - 45,576
     - 3,100
     - 488
     - 133
     - above one run
   * - ``lgm_track_sum``
     - 1 chain, 1 stream
     - 38,576
     - 6,101
     - 3,182
     - 437
     - replaced by its parts
   * - ``lgm_track_scale``
     - one lane
     - 29,793
     - 2,163
     - 556
     - 147
     - layout build of ``lgm_track``
   * - ``lgm_track_decide``
     - ``NUM_CHAINS`` = 1
     - 15,723
     - 922
     - 551
     - 56
     - layout build of ``lgm_track``
   * - ``lgm_inv2``
     - ``W`` = 24
     - 35,040
     - 3,298
     - 273
     - 159
     - replaced by its modules
   * - ``lgm_inv2``
     - ``W`` = 16
     - 18,700
     - 2,344
     - 201
     - 319
     - not used
   * - ``lgm_inv_cond``
     - 1 stream
     - 21,093
     - 3,179
     - 287
     - 548
     - layout build of ``lgm_inv4``
   * - ``lgm_inv_sub``
     - ``W`` = 24
     - 8,477
     - 1,344
     - 328
     - 460
     - layout build of ``lgm_inv4``

A row marked "above one run" holds more than about 40,000 cells. The rows
of ``lgm_wgen_lane``, ``lgm_wgen_stream`` and ``lgm_demap_llr`` come from the
floorplan step of their layout runs, with the flops counted in the
synthesis report and the pins by the pin placer, and their slack before
placement was not measured.
``lgm_track`` holds 9,201 flops even at one chain and one stream, and its
verdict 45,576 cells at one chain, because its sums keep the width of the
largest build (``AccW``) at every size. Its layout therefore takes the
three parts of the lane sums, ``lgm_track_ref`` (the input registers, the
job state and the two 64-entry reference RAMs, which stay in flops at one
lane), ``lgm_track_lane`` (the lane products and the trees over the chains)
and ``lgm_track_total`` (the tree over the streams and the job and cell
sums), and the modules of the verdict, among them ``lgm_track_scale``
(the energy scaling of the verdict up to its stage-8 registers),
``lgm_track_decide``
(the window tests, the correction and the verdict register) and
``lgm_track_derate`` (the derate loop, at full size). ``lgm_track_ref``
takes the unit's own ports and keeps the unit input delay, and the others
are fed from registers.
``lgm_demap`` at one stream is still 60,826 cells, because one stream's 48
products of 12 by 22 bits make up most of its logic. Every build here is
flat, and a flat ``lgm_inv2`` of 16 bits (18,700 cells) is less than half
the size of the same module mapped by module (41,465 cells before resizing,
see `Cells by build`_). ``lgm_wbuf`` keeps the 1,024-tone build of its runs
below.

The layout builds leave out the following logic:

.. list-table::
   :header-rows: 1

   * - Unit
     - Laid out as
     - Left out
   * - ``lgm_gram``
     - 1 chain, 1 stream
     - the off-diagonal products and the add tree over the chains
   * - ``lgm_wgen``
     - ``lgm_wgen_lane`` (real part, 4 streams), ``lgm_wgen_stream``
     - the other 63 lanes and 3 stream pipes, the Q delay line, the merge
       and rounding of the weights and the weight word
   * - ``lgm_eq``
     - ``lgm_eq_stream`` at 2 chains, ``lgm_eq_chain``
     - the job control, the weight read and the rotation products of
       ``lgm_eq``
   * - ``lgm_demap``
     - ``lgm_demap_metric``, ``lgm_demap_llr``, ``lgm_demap_summary`` at
       4 streams
     - the input registers, the other three streams, the second axis and
       the LLR packing and output FIFOs
   * - ``lgm_track``
     - ``lgm_track_ref`` and ``lgm_track_lane`` at 1 chain and 1 stream,
       ``lgm_track_total`` at 1 stream, ``lgm_track_scale``,
       ``lgm_track_decide`` at 1 chain
     - the lanes of further chains and streams and the verdict's valid
       pipeline
   * - ``lgm_inv4``
     - its modules at 24 bits and ``lgm_inv_cond`` at 1 stream, see
       `Inversion layout builds`_
     - the logic of ``lgm_inv4`` and ``lgm_inv_block`` outside these
       modules (context selects,
       alignment of R, exponent adds and delay lines in flops). The smaller
       sets of ``lgm_inv_norm`` and ``lgm_inv_delay_ram`` are not laid out
       apart.

``lgm_demap_stream`` is above one run, so it is built from two modules.
``lgm_demap_metric`` takes the tone through stages 1 to 7 (positions, folds,
metrics and the scale mantissa and shift), and one ``lgm_demap_llr`` per axis
holds stages 8 and 9 (the six 12x22 products, the saturation test and the
8-bit window). The registers, their enables and their order are those of the
single module, so the LLRs are unchanged bit for bit and cycle for cycle. The
two copies of the shift decode, one in each axis, are the only added logic.
A Verilator run of the old and the new stream side by side on 400,000
random cycles found no difference at the outputs. On the split, the
back-end unit test passed 11 of 11 and the top-level testbench passed every
run at the small build (20) and at 2x2 (82), and three 8x4 runs
(``8x4/throughput``, ``8x4/case/ru_streams_mixed_snr40`` and
``8x4/case/sat_full_scale_8x4``). The other 8x4 runs were not repeated. ``lgm_wgen`` is laid out by its
two repeated modules at full size, one weight lane and one stream pipe, in
place of the whole unit at one chain and one stream.

A sub-unit laid out alone is fed from registers of its unit, so its layout
sets ``LGM_INPUT_PERCENT`` to 10, which gives an input delay of 188 ps
instead of 563 ps. A sub-unit is laid out this way only where every input
is a register of its parent with no logic between, as listed below. Where an
input passes logic in the parent, the sub-unit keeps the unit's 30 %.

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Input delay
     - Registers that feed it in the parent
   * - ``lgm_track_decide``
     - 10 %
     - the stage-8 outputs of ``lgm_track_scale`` and its reciprocal output
       register, the verdict's ``valid_q``, and from ``lgm_track_ref`` the
       noise registers ``noise_new_q`` and ``noise_ref_q``, the chain mask
       ``detect_chain_mask_q`` and the registered soft reset
       ``soft_reset_q1``
   * - ``lgm_track_scale``
     - 10 %
     - the verdict's ``valid_q``, from ``lgm_track_total`` the totals
       ``total_q``, ``total_valid_q``, ``total_ok_q`` and ``total_tag_q``, and
       from ``lgm_track_ref`` the window registers ``detect_corr_thresh_q``,
       ``detect_gain_min_q``, ``detect_gain_max_q`` and ``detect_snr_window_q``
   * - ``lgm_track_lane``
     - 10 %
     - the sample registers ``new_entries_q3`` and ``ref_entries_q3`` of
       ``lgm_track_ref``
   * - ``lgm_track_total``
     - 10 %, ``rst_ni`` 30 %
     - the control register ``ctrl_q3`` and the registered soft reset
       ``soft_reset_q1`` of ``lgm_track_ref`` (``LGM_REGISTERED_INPUTS``) and
       the last chain-tree or delay registers of ``lgm_track_lane``
   * - ``lgm_wgen_lane``
     - 10 %
     - the entry registers ``entry_q1`` of R and of the channel in
       ``lgm_wgen``, through the wiring of ``lgm_wgen_weights``
   * - ``lgm_demap_metric``
     - 10 %
     - ``valid_q``, ``x_hat_q1``, ``sinr_q1``, ``ill_cond_q1``,
       ``llr_scale_q1``, ``ill_derate_q1`` and the stream's constants
       ``axis_q1`` in ``lgm_demap``
   * - ``lgm_demap_llr``
     - 10 %
     - the stage-7 registers of ``lgm_demap_metric`` (``metric_q7``,
       ``one_q``, ``bits_q``, ``scale_mant_q7``, ``scale_shift_q7`` and
       ``scale_zero_q7``) and ``valid_q`` of ``lgm_demap``
   * - ``lgm_recip``
     - 10 %
     - the reciprocal operand ``recip_in_o`` of ``lgm_inv2_det``
       (``recip_in_q4`` in ``lgm_inv2``)
   * - ``lgm_inv_scale_entry``
     - 10 %
     - the last stage of the adjugate product delay lines (``u_delay_x_adj``
       and ``u_delay_z_adj`` in ``lgm_inv_block``, ``u_delay_adj`` in
       ``lgm_inv2``) and the reciprocal output register ``r_o`` of
       ``lgm_recip``
   * - ``lgm_inv_sub``
     - 10 %
     - the last stage of ``u_delay_d`` and ``u_delay_a_inv`` in
       ``lgm_inv_block`` and the output registers of the normalizer
       of ``lgm_inv_hp``
   * - ``lgm_inv_cancel``
     - 10 %
     - the output registers of the normalizer of ``u_sub_e`` and the last
       stage of ``u_delay_d_diag`` in ``lgm_inv_block``
   * - ``lgm_inv2_det``
     - 30 %
     - none alone: the determinant floor is picked from the context port of
       ``lgm_inv4`` by the delayed header (``floor_a``, ``floor_e``)
   * - ``lgm_inv_kg_entry``
     - 30 %
     - none alone: X reaches the gain product of Z from the read data of a
       delay RAM (``u_kg_z``, ``u_kg_z0``)
   * - ``lgm_inv_hp_part``
     - 30 %
     - none alone: Bn and X reach the Hermitian products from the read data
       of a delay RAM
   * - ``lgm_inv_norm``
     - 30 %
     - none alone: ``u_norm_a`` in ``lgm_inv4`` takes block A from the Gram
       port
   * - ``lgm_inv_delay_ram``
     - 30 %
     - none alone: its enable is ``pipe_en``, an OR of the valid port and the
       slot valids, and it also takes the read data of the other RAM
   * - ``lgm_inv_cond``
     - 30 %
     - none alone: P0 comes from the Gram port of ``lgm_inv4``, the slot
       enable from the port's valid, and the pivot limit through the context
       select
   * - ``lgm_wgen_stream``
     - 30 %
     - none alone: the exponent sum is added from the inverse port and the Q
       delay line in ``lgm_wgen``
   * - ``lgm_demap_summary``
     - 30 %
     - none alone: it takes the unit's soft reset and SINR ready ports

The sub-unit slack figures before layout, in the table of kept modules
above, are taken at 563 ps, where the input ports set the figure of every sub-unit with a negative slack: the
whitened sample into the weight products of ``lgm_eq_stream`` and the
level spacing and the equalized symbol into a product of
``lgm_demap_stream``. The rotation factor input of ``lgm_eq_chain`` also
feeds a product directly, which leaves it 50 ps. With the layout's input
delay, ``make -C syn parts`` gives 231 ps for ``lgm_eq_stream`` at 2 chains
(227 ps at 1 chain), 425 ps for ``lgm_eq_chain``, 319 ps for
``lgm_demap_stream``, and 420 ps for ``lgm_track_scale`` and 431 ps for
``lgm_track_decide``, on their netlists before resizing. The worst
``lgm_eq_stream`` path then runs from the exponent shift input to the clip
output, which in ``lgm_eq`` starts at a register. The ``lgm_eq`` rows were
measured after the equalizer's multiplies took two stages, and the layout
of ``lgm_eq_chain`` below predates that change.

After clock tree synthesis, ``syn/cts_ports.tcl`` refers the ports to the
tree that was built. It takes the earliest register clock arrival at BC and
the latest at WC, sets the latency of ``clk_io`` to their midpoint, writes
the three figures to ``reports/asap7/<design>/base/4_clock_io.txt``, and
only then repairs setup and hold. The flow repairs hold at both corners, so
with the latency fixed at 150 ps every flop fed from an input port missed
hold by the whole tree delay at WC. The tree of the ``lgm_seq`` layout
reached its flops at 285 ps to 538 ps, which gives 411 ps. Timed on that
tree before repair, the worst hold slack was -36 ps (on a macro write data
pin inside the unit) against -373 ps at 150 ps, and the worst setup slack
was 99 ps. The latency in ``syn/constraint.sdc`` still holds for synthesis
and placement, where the clock is ideal.

Inside ``lgm_wbuf`` every bank access is decoded from the ports and the bank
state and then registered (``ram_en_q1``, ``ram_we_q1``, ``ram_addr_q1`` and
``ram_wdata_q1``), so no macro input is driven from a port or through the
access multiplexer in the same cycle. The placer can put these registers next
to the macros of their bank. Every access reaches its macro one cycle after its
decode, in the order of decode, so the bank states that the decode checks
still apply.

A read takes three cycles (``WbufRdLat`` in ``lgm_pkg``). The access is
registered in the first, the macro registers its read data in the second (218
ps from the clock), and in the third the word passes the row select of
``lgm_ram_1p`` and the bank pick of ``lgm_wbuf`` into the read data register of
its port (``eq_data_q3``, ``back_data_q3``), which drives the outputs. Both
selects are one-hot registers. The row select loads on every read of its
bank and the bank picks load every cycle, and both are cleared by the reset.
Every 256-bit slice of the word, one macro column, has its own
copy of each, so no select register drives more than 256 bits, and the
placer can put every copy beside the macros of its slice. The copies carry the
``keep`` attribute, because synthesis merges registers that have the same
input. ``lgm_eq`` issues its read at stage ``EqReadStage`` = 4, so the word
still meets the whitened samples at stage 8, and ``lgm_ingest_bg`` forwards a
read-back tone ``IngestBgLatency`` = 4 cycles after its read.

The read data register was added because the path from a macro to the
output port does not fit in one cycle once the wires of the full store are
counted. The figures below are the inputs of that estimate.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Source
   * - Macro clock to ``wbuf_eq_rd_data_o`` without the register, 4,096
       tones, before placement
     - 364 ps (218 ps clock-to-output, 146 ps through the 16:1 row select and
       the bank pick)
     - ``make -C syn unit-lgm_wbuf``, 4,096 tones, with the select copies,
       before the read data register was added. With the register the same
       target gives 367 ps from the clock to the register (see `Worst
       paths`_)
   * - Budget from the clock to an output port
     - 1,313 ps
     - the 563 ps output delay
   * - Buffered wire at WC
     - about 120 ps per 100 um (495 ps over about 400 um)
     - the address net of the first ``lgm_wbuf`` layout, after placement
   * - Area of the 128 macros of a 4,096-tone store on the layout grid
       (50 by 90 um per macro)
     - 0.58 mm2, 760 um on a side when square
     - ``syn/macro_grid.tcl``
   * - Clock tree latency beyond the port reference at WC
     - up to 286 ps
     - the first ``lgm_wbuf`` layout

A read bit can travel 800 um or more from its macro to the port, about
1,000 ps, so the unregistered path would need about 1,360 ps plus the clock
tree excess against 1,313 ps, and the 563 ps left outside the port must also
carry the 1,024-bit word to the equalizer. With the register, the macro to
register path has the whole period less setup, and the register drives the
port.

At 64 tones the select copies cut the unit from 18,352 to 12,908 cells,
because every read bit is one AND-OR cell on two one-hot picks instead of
about three gates behind a binary select. The read data registers then add
2,049 flops, for 15,092 cells.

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
     - clock tree synthesis
     - stopped in setup repair at -742 ps, see below
   * - Third
     - ``WBUF_TONES`` = 1,024
     - not recorded
     - 32
     - clock tree synthesis
     - ended with the host in setup repair, see below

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
shorten it. After the tree was built (8 to 9 buffer levels, 314 um average
sink wire), setup repair found 2,071 violating endpoints and was still at
-742 ps, led by ``wbuf_ingest_rd_data_o`` and ``wbuf_eq_rd_data_o``, when the
run was stopped after 29 minutes in that step. The read-data outputs now set
the period, because one select register drives 1,024 bits across the core and
the macro's 218 ps clock-to-output adds to it. The copies of the select
registers per slice and the read data register described above were made
after this run.

The third run took the store with those copies and the registered read
data through the same flow. Placement ended with 60,403 instances, of which
9,781 were buffers that the resizer inserted, which is above the size that
one layout run should hold on this host. The total negative setup slack at
WC was -14.1 ns after the resizing and -15.0 ns after detailed placement.
The run was in the setup repair after clock tree synthesis when the host
was shut down, and no later report was written. The store has had three
layout runs without a routed result, and its figures stand as a missed
target in :doc:`known_issues`.

``lgm_csr`` is laid out at its full size (``make -C syn layout-lgm_csr``)
with ``LGM_CLOCK_INSERTION`` at 150 ps. A first run in a core at 40 %
utilization met setup (1.2 ps) and hold after global routing, but its
detailed routing still held 1,433 violations after two optimization passes,
and a second run resumed from its global routing was ended by the host's
out-of-memory handler. The layout now uses a core at 30 % utilization,
which gives the routing channels of the register file more room, and that run
finished with every net routed and no violation.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Nets routed
     - 33,696 of 33,696
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC
     - 52.1 ps (TNS 0)
   * - Worst hold slack, BC
     - 36.8 ps
   * - Standard cells
     - 35,412
   * - Area
     - 4,126 um2
   * - Detailed routing
     - 11,514 violations after the first pass, then 1,930, 1,455, 26, 4
       and 4, and none after the seventh pass, in 5,393 s at 12.2 GB peak
       on 4 threads
   * - Whole run
     - 6,944 s

The figures come from ``make -C syn table RUN=<build>/layout`` on the run
of ``make -C syn layout-lgm_csr NUM_CORES=4``.

``lgm_eq_chain``, the rotation and whitening of one equalizer chain, is laid
out at its one size (``make -C syn layout-lgm_eq_chain NUM_CORES=4``) with
the default core. Its first run met setup by 414.6 ps after global routing
and was stopped at 80 % of the first detailed routing pass, when the shell
that had started it ended. The flow was then run again from its global
routing result with the same configuration, and it finished with every net
routed and no violation. That layout was made from the three-stage
multiplies and has not been run again since the chain took the two-stage
``lgm_cmul``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Nets routed
     - 13,392 of 13,392
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC
     - 436.3 ps (TNS 0)
   * - Worst hold slack, BC
     - 34.9 ps
   * - Standard cells
     - 14,066
   * - Area
     - 1,727 um2
   * - Detailed routing
     - 2,099 violations after the first pass, then 172, 62 and none after
       the fourth pass, in 72 min at 5.0 GB peak on 4 threads, on a host
       with a load average of 17 to 31

``lgm_ingest`` is laid out at the small build (``make -C syn
layout-lgm_ingest``). Its 33,705 cells (4,223 um2 after synthesis) need
only a 103 um core at 40 % utilization, but its 7,939 port pins need a die
perimeter of 762 um, and the first run stopped at pin placement
(``PPL-0024``). The die is therefore set to 210 um on a side, and the core
is filled to 12 %. The second run met setup and hold after global routing,
and was stopped in detailed routing to free the host's memory for the
full-size syntheses, because the router had grown to 18.9 GB on the large
core.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Worst setup slack after global routing, WC
     - 0.73 ps (TNS 0)
   * - Worst hold slack after global routing
     - 21.4 ps
   * - Design area after global routing
     - 4,823 um2
   * - Detailed routing
     - 7,223 violations after the first pass, stopped in the second
       pass after 32 minutes

The router grew from 1.9 GB to 18.9 GB in that first pass, on 4
threads. The port widths come from the package constants, so every build
of ``lgm_ingest`` has the same 7,939 pins, and no build that fits one run
holds enough cells for its core to give them the perimeter. The layout
therefore places the pins on every track of M4 and M5 instead of every
second one (``PLACE_PINS_ARGS``), which needs a perimeter of about 380 um,
and sizes the core by its cells at 35 % utilization, which gives a die of
about 110 um on a side.

``lgm_seq`` is laid out at the small build as its seven parts, each alone
(``make -C syn layout-lgm_seq_ctx``, for example), because the whole small
build is above one run. The parts hold every cell of the unit, and ``lgm_seq``
itself only connects them. The counts of the first four parts come from a
synthesis of the unit by module, and the three context parts were each
synthesized alone.

================== ======================================================= ========
Part               Logic                                                   Cells
================== ======================================================= ========
``lgm_seq_desc``   descriptor intake and checks                            4,526
``lgm_seq_data``   data intake and its 512-tone FIFO (24 macros)           8,669
``lgm_seq_bind``   role and bank binding, with the bank control of         9,872
                   ``lgm_seq_bank`` (2,740)
``lgm_seq_issue``  issue pipeline and RU lookup of the admitted tones      5,785
``lgm_seq_ctx``    context slot state, admission, credits, flush, events   3,962
                   and status
``lgm_seq_snap``   descriptor and threshold snapshots of the four slots    4,889
``lgm_seq_tables`` RU table snapshots of the four slots                    6,892
================== ======================================================= ========

The snapshots are kept apart from the context logic because each of their
3,460 flops loads from a port and needs hold buffers. A single context part
that also held the snapshots (17,293 cells synthesized alone) stopped in hold
repair and in global-route repair at about 46,000 placed cells. Both stores
write the slot at the tail pointer of ``lgm_seq_ctx`` and drive their outputs
straight from their flops. ``lgm_seq_ctx`` reads only the tag, RU select, tone
count, validation result, RU valid bits, end of the last RU and data timeout
of each slot, and returns the RU valid bits masked for a packet with a
descriptor error. ``lgm_seq`` joins the two stores into the snapshot array of
``lgm_seq_bind`` and the RU tables of ``lgm_seq_issue``, so no part adds a
cycle.

Each part takes unit ports, so it keeps the unit's input delay. The inputs
that come straight from registers of another part (``LGM_REGISTERED_INPUTS``
in ``syn/config.mk``) take 10 % instead, which are the context slots,
snapshots, estimate pointer and flush state of ``lgm_seq_bind`` and the
snapshot fields of ``lgm_seq_ctx``. The pins of every part except
``lgm_seq_data`` go on every track. ``lgm_seq_ctx`` (1,844 port bits),
``lgm_seq_snap`` (1,796) and ``lgm_seq_tables`` (2,564) keep the core at 40 %,
where every second track would leave too little perimeter.

The whole small build was laid out once (``make -C syn layout-lgm_seq``),
42,821 cells and 24 fakeregfile 128x64 macros in a 176 um square die at 40 %
utilization, with 5,760 port pins. Its first run met setup after placement,
and after the tree was built setup repair reached 1.7 ps. Hold repair then
found 4,992 endpoints with hold violations at up to -373 ps, all of them
flops loaded from input ports (the data FIFO write data, the context
registers and the configuration outputs), and stopped at its buffer limit
(``RSZ-0060``) after 9,708 hold buffers, with -261 ps left. The port
reference of ``syn/cts_ports.tcl`` above was added after this run, and
the whole build has not been laid out again.

``lgm_gram`` is laid out at one chain and one stream (``make -C syn
layout-lgm_gram``), 26,290 cells after the floorplan step in a 100 um square
die at 35 % utilization, which leaves its 4,007 port pins the perimeter they
need. The port reference put ``clk_io`` at 224 ps on a register tree of
152 ps (BC) to 295 ps (WC), and after the tree the repair found no setup or
hold violation. After global routing the worst setup slack was 210 ps and
the worst hold slack 19.3 ps.

The router then grew from 1.2 GB to 3.8 GB at 10 % of its first pass and
to 7.6 GB at 70 %, with 1,732 violations, when the host's out-of-memory
handler ended it at 8.3 GB, 50 minutes into detailed routing and 117 minutes
into the run. The other jobs on the host held most of its memory at the
time. Synthesis took 8.5 minutes, global placement 13 minutes and global
routing 19 minutes, on a host with a load average of about 20. The run has
no final result, and ``make -C syn table`` fails on it for the missing
corner report.

``lgm_eq_chain`` (``make -C syn layout-lgm_eq_chain``), the smallest layout
build, was started next and was stopped in its synthesis step, with the
other jobs of its host, before it gave a result. Its next run finished (see
above).

``lgm_track_decide`` at one chain (``make -C syn layout-lgm_track_decide
NUM_CORES=4``) held 15,724 cells after the floorplan step and 16,016 after
placement, with 922 flops and 551 port pins, in the default core at 40 %
utilization. The port reference put ``clk_io`` at 140 ps on a register tree
of 95 ps (BC) to 185 ps (WC). After global routing the worst setup slack was
263.0 ps and the worst hold slack 51.5 ps, with no violation at either
corner. Detailed routing left 2,522 violations after its first pass and was
at 1,417 with 60 % of the second done when the host's out-of-memory handler
ended it at 5.2 GB, 27 minutes into the step, with the other jobs of the host
holding about 15 GB. The router had 0.9 of a core on average, at a load
average of 20 to 32. The steps before routing took 6 minutes. The flow was
then run again from its global routing result with the same configuration
and the detailed router on 2 threads (``LGM_ROUTE_THREADS=2``), and it
finished with every net routed and no violation.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Nets routed
     - 15,644 of 15,644
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC
     - 300.5 ps (TNS 0)
   * - Worst hold slack, BC
     - 49.8 ps
   * - Standard cells
     - 16,128
   * - Area
     - 1,954 um2
   * - Detailed routing
     - 2,522 violations after the first pass, then 224, 117, 14, 7, 4, 4
       and none after the eighth pass, in 69 min at 4.8 GB peak on 2
       threads, on a host with a load average of 10 to 30


``lgm_demap_metric`` (stages 1 to 7 of a stream demapper, 10 % input delay)
and ``lgm_demap_summary`` (4 streams, 30 %) were laid out side by side with
``make -C syn layout-lgm_demap_metric NUM_CORES=4`` and ``make -C syn
layout-lgm_demap_summary NUM_CORES=4`` on an otherwise idle host, after a
first run of each was ended in detailed routing with the other jobs of the
host. Both finished in about 28 minutes.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``lgm_demap_metric``
     - ``lgm_demap_summary``
   * - Nets routed
     - 20,498 of 20,498
     - 20,535 of 20,535
   * - Router DRC violations
     - 0
     - 0
   * - Worst setup slack, WC
     - 218.2 ps (TNS 0)
     - 15.0 ps (TNS 0)
   * - Worst hold slack, BC
     - 49.9 ps
     - 36.1 ps
   * - Standard cells
     - 21,473
     - 21,618
   * - Area
     - 2,564 um2
     - 2,691 um2

``lgm_wgen_lane``, one weight lane at full size (the real part over four
streams), is laid out with ``make -C syn layout-lgm_wgen_lane NUM_CORES=4``
in the default core at 40 % utilization. It held 22,640 cells after the
floorplan step, with 920 flops and 364 port pins. The port reference put
``clk_io`` at 157 ps on a register tree of 105 ps (BC) to 210 ps (WC). After
global routing the worst setup slack was 225.1 ps and the worst hold slack
29.8 ps, and the run finished with every net routed and no violation.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Nets routed
     - 22,666 of 22,666
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC
     - 244.5 ps (TNS 0)
   * - Worst hold slack, BC
     - 31.0 ps
   * - Standard cells
     - 23,492
   * - Area
     - 2,904 um2
   * - Detailed routing
     - 2,874 violations after the first pass, then 197, 68, 1, 1 and none
       after the sixth pass, in 46 min at 7.1 GB peak on 4 threads
   * - Whole run
     - 4,182 s, on a host with a load average of 20 to 37

``lgm_wgen_stream``, one stream pipe at full size, is laid out with
``make -C syn layout-lgm_wgen_stream NUM_CORES=4 LGM_ROUTE_THREADS=2`` in the
default core at 40 % utilization, with the unit's input delay. It held
13,409 cells after the floorplan step, with 842 flops and 85 port pins. The
port reference put ``clk_io`` at 130 ps on a register tree of 78 ps (BC) to
181 ps (WC). After global routing the worst setup slack was 190.3 ps and the
worst hold slack 25.1 ps, and the run finished with every net routed and no
violation.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Nets routed
     - 12,816 of 12,816
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC
     - 240.6 ps (TNS 0)
   * - Worst hold slack, BC
     - 26.3 ps
   * - Standard cells
     - 13,517
   * - Area
     - 1,662 um2
   * - Detailed routing
     - 3,005 violations after the first pass, then 414, 314 and none after
       the fourth pass, in 48 min at 4.2 GB peak on 2 threads
   * - Whole run
     - 4,309 s, on a host with a load average of 10 to 30

``lgm_demap_llr``, the scaled LLRs of one axis, is laid out with ``make -C
syn layout-lgm_demap_llr NUM_CORES=4 LGM_ROUTE_THREADS=2`` in the default
core at 40 % utilization. It held 10,959 cells after the floorplan step,
with 274 flops and 213 port pins. The port reference put ``clk_io`` at
104 ps on a register tree of 70 ps (BC) to 138 ps (WC). After global
routing the worst setup slack was 186.9 ps and the worst hold slack 51.3 ps,
and the run finished with every net routed and no violation.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Nets routed
     - 10,830 of 10,830
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC
     - 225.3 ps (TNS 0)
   * - Worst hold slack, BC
     - 49.9 ps
   * - Standard cells
     - 11,314
   * - Area
     - 1,301 um2
   * - Detailed routing
     - 1,449 violations after the first pass, then 120, 52 and none after
       the fourth pass, in 20 min at 3.5 GB peak on 2 threads
   * - Whole run
     - 1,596 s

``lgm_demap_metric`` held 21,140 cells after the floorplan step, with
1,127 flops and 423 port pins, and ``lgm_demap_summary`` at four streams
21,284 cells, with 1,875 flops and 137 port pins. With the two axes, the
split stream holds 43,058 cells against 42,655 for the single module, the
difference being the shift decode of the second axis and the optimization
that the module boundaries prevent. Both runs finished with every net routed
and no violation (see the table above).

The third run of ``lgm_ingest`` placed the pins on every track and sized
the core by its cells at 35 %, which gave a core of 11,928 um2, about
109 um on a side. It routed every net with no violation, and the router
peaked at 12.3 GB against 18.9 GB on the 210 um die of the second run. That
run was made before the ready copy of the reset (``rst_ready_ni``, see
`Full design`_) and the shared width names were added to the unit, so it
does not stand for this RTL.

``lgm_eq_chain`` with the two-stage multiplies, ``lgm_eq_stream`` at two
chains, ``lgm_track_scale`` and ``lgm_inv2_det`` (see `Inversion layout
builds`_) were then laid out two at a time with 3 threads each, beside
tests and syntheses. Each routed every net with no violation and met setup
at WC and hold at BC. ``lgm_eq_stream`` keeps the least setup slack of
these, 29.5 ps, on the add tree over its two chains.

A layout stands for the RTL as long as the netlist it was made from does.
``make -C syn same-<module> RUN=<folder>`` synthesizes a module's layout
build from the RTL again and compares the netlist with that of the run,
without the source attributes, which carry line numbers. The runs that
this check matched to this tree are named below the README's layout table.

Every run is listed below. The figures of a finished run come from
``make -C syn table RUN=<build>/layout``, and those of a run that stopped
from its last log. Cells are standard cells after the floorplan step unless
marked, and after the final step for a finished run. The runs below were
made under the previous constraints, so their hold at WC and setup at BC
were not reported. A run under the present constraints gives setup with
recovery and hold with removal at both corners.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Cells
     - Result
     - Worst setup slack, WC (ps)
     - Worst hold slack, WC (ps)
     - Worst setup slack, BC (ps)
     - Worst hold slack, BC (ps)
     - Detailed routing
   * - ``lgm_wbuf``, first
     - ``WBUF_TONES`` = 1,024, a quarter of the store
     - 34,498 after synthesis
     - failed in hold repair after the tree (``RSZ-0060``)
     - -415
     - not reported
     - not reported
     - -966
     - not routed
   * - ``lgm_wbuf``, second
     - as above
     - 33,120 after synthesis
     - stopped in setup repair after the tree
     - -742
     - not reported
     - not reported
     - not reached
     - not routed
   * - ``lgm_wbuf``, third
     - as above
     - not recorded
     - ended with the host in setup repair after the tree
     - TNS -15.0 ns after placement
     - not reported
     - not reported
     - not reached
     - not routed
   * - ``lgm_csr``, 40 %
     - full, under one run
     - not recorded
     - stopped in detailed routing
     - 1.2 after global routing
     - not reported
     - not reported
     - met after global routing
     - 1,433 violations after two passes
   * - ``lgm_csr``, resumed
     - as above
     - not recorded
     - ended by the out-of-memory handler in detailed routing
     -
     - not reported
     - not reported
     -
     -
   * - ``lgm_csr``, 30 %
     - as above
     - 35,412
     - pass
     - 52.1 (TNS 0)
     - not reported
     - not reported
     - 36.8
     - 33,696 of 33,696 nets, no violation, 6,944 s, 12.2 GB
   * - ``lgm_ingest``, first
     - small build, because the full unit holds 175,000 cells
     - 33,705 after synthesis
     - stopped at pin placement (``PPL-0024``)
     -
     - not reported
     - not reported
     -
     - not routed
   * - ``lgm_ingest``, 210 um die
     - as above
     - 33,705 after synthesis
     - stopped in detailed routing
     - 0.73 after global routing
     - not reported
     - not reported
     - 21.4 after global routing
     - 7,223 violations after the first pass, 18.9 GB
   * - ``lgm_seq``
     - small build, because the full unit holds 58,000 cells
     - 42,821
     - failed in hold repair after the tree (``RSZ-0060``)
     - 1.7 after the tree
     - not reported
     - not reported
     - -261
     - not routed, 40 min
   * - ``lgm_gram``
     - 1 chain, 1 stream, see the table of layout builds
     - 26,290
     - ended by the out-of-memory handler in detailed routing
     - 210 after global routing
     - not reported
     - not reported
     - 19.3 after global routing
     - 1,732 violations at 70 % of the first pass, 8.3 GB, 50 min
   * - ``lgm_eq_chain``
     - one chain, a sub-unit of ``lgm_eq``, see the table of layout builds
     - 13,648 before placement
     - stopped in synthesis, no result
     -
     - not reported
     - not reported
     -
     -
   * - ``lgm_eq_chain``
     - as above
     - 14,066
     - pass
     - 436.3 (TNS 0)
     - not reported
     - not reported
     - 34.9
     - 13,392 of 13,392 nets, no violation, resumed from global routing,
       5.0 GB
   * - ``lgm_track_decide``, first
     - 1 chain, a sub-unit of ``lgm_track``, see the table of layout builds
     - 16,016 after placement
     - ended by the out-of-memory handler in detailed routing
     - 263.0 after global routing
     - not reported
     - not reported
     - 51.5 after global routing
     - 1,417 violations at 60 % of the second pass, 5.2 GB, 27 min
   * - ``lgm_track_decide``, resumed
     - as above
     - 16,128
     - pass
     - 300.5 (TNS 0)
     - not reported
     - not reported
     - 49.8
     - 15,644 of 15,644 nets, no violation, resumed from global routing,
       4.8 GB
   * - ``lgm_wgen_stream``
     - one stream pipe at full size, a sub-unit of ``lgm_wgen``
     - 13,517
     - pass
     - 240.6 (TNS 0)
     - not reported
     - not reported
     - 26.3
     - 12,816 of 12,816 nets, no violation, 4.2 GB
   * - ``lgm_demap_llr``
     - one axis, a sub-unit of ``lgm_demap``
     - 11,314
     - pass
     - 225.3 (TNS 0)
     - not reported
     - not reported
     - 49.9
     - 10,830 of 10,830 nets, no violation, 3.5 GB
   * - ``lgm_wgen_lane``
     - one lane at full size, a sub-unit of ``lgm_wgen``
     - 23,492
     - pass
     - 244.5 (TNS 0)
     - not reported
     - not reported
     - 31.0
     - 22,666 of 22,666 nets, no violation, 7.1 GB
   * - ``lgm_demap_metric``
     - stages 1 to 7 of a stream demapper
     - 21,473
     - pass
     - 218.2 (TNS 0)
     - not reported
     - not reported
     - 49.9
     - 20,498 of 20,498 nets, no violation
   * - ``lgm_demap_summary``
     - SINR summary at 4 streams
     - 21,618
     - pass
     - 15.0 (TNS 0)
     - not reported
     - not reported
     - 36.1
     - 20,535 of 20,535 nets, no violation
   * - ``lgm_ingest``, third
     - small build, pins on every track, core at 35 %
     - 34,522
     - pass
     - 52.1 (TNS 0)
     - not reported
     - not reported
     - 19.6
     - 33,297 of 33,297 nets, no violation, 12.3 GB, 57 min
   * - ``lgm_eq_chain``, two-stage
     - one chain, two-stage multiplies
     - 13,527
     - pass
     - 153.8 (TNS 0)
     - not reported
     - not reported
     - 50.6
     - 12,889 of 12,889 nets, no violation, 4.5 GB
   * - ``lgm_eq_stream``
     - one stream lane over 2 chains
     - 24,098
     - pass
     - 29.5 (TNS 0)
     - not reported
     - not reported
     - 45.1
     - 23,106 of 23,106 nets, no violation, 8.0 GB
   * - ``lgm_track_scale``
     - energy scaling of the verdict
     - 30,270
     - pass
     - 226.3 (TNS 0)
     - not reported
     - not reported
     - 39.2
     - 29,152 of 29,152 nets, no violation, 10.2 GB, 59 min
   * - ``lgm_inv2_det``
     - ``lgm_inv2`` up to the reciprocal operand, 24 bits
     - 12,609
     - pass
     - 40.0 (TNS 0)
     - not reported
     - not reported
     - 30.1
     - 11,985 of 11,985 nets, no violation, 4.4 GB
   * - ``lgm_track_sum``
     - 1 chain, 1 stream, lane sums and reference RAMs
     - 39,822
     - pass
     - 221.8 (TNS 0)
     - not reported
     - not reported
     - 7.6
     - 38,215 of 38,215 nets, no violation, 13.0 GB, 52 min
   * - ``lgm_inv_hp_part``
     - one part of ``lgm_inv_hp``, 24 bits
     - 17,748
     - pass
     - 20.4 (TNS 0)
     - not reported
     - not reported
     - 29.9
     - 17,095 of 17,095 nets, no violation, 5.6 GB
   * - ``lgm_inv_scale_entry``
     - one entry of ``lgm_inv_scale``, 24 bits
     - 8,500
     - pass
     - 449.8 (TNS 0)
     - not reported
     - not reported
     - 31.4
     - 7,992 of 7,992 nets, no violation, 3.3 GB
   * - ``lgm_recip``
     - 24 bits
     - 5,089
     - pass
     - 602.0 (TNS 0)
     - not reported
     - not reported
     - 42.9
     - 4,751 of 4,751 nets, no violation, 4.1 GB
   * - ``lgm_inv_sub``
     - 24 bits
     - 9,061
     - pass
     - 788.4 (TNS 0)
     - not reported
     - not reported
     - 26.4
     - 8,611 of 8,611 nets, no violation, 3.6 GB

The runs below were made under the present constraints. Recovery is counted
in setup and removal in hold, and of these modules only ``lgm_inv_delay_ram``
and ``lgm_track_decide`` have clear pins (their recovery and removal are
given below the table). Hold is
repaired to 40 ps (``HOLD_SLACK_MARGIN``), because registered outputs at the
early end of the clock tree repaired to 20 ps ended below zero at BC once
routed in the first runs of ``lgm_gram``, ``lgm_inv2_det`` and
``lgm_inv_cond``. The runs whose build names 20 ps, and every run above
``lgm_gram`` in the table, were made with 20 ps, which
a flop-to-output path of ``lgm_inv_cancel`` needed after it ended at -2.6 ps
at BC with 0 ps. Runs
of ``lgm_inv_hp_part``, ``lgm_recip``, ``lgm_inv_scale_entry`` and
``lgm_csr`` under a first form of these constraints (minimum delays of
+-5 % of the period) were ended by the out-of-memory handler, ended with
hold at -11.2 ps at BC or were stopped, and ``lgm_inv_norm`` under that form
stopped in hold repair at the buffer limit (``RSZ-0060``, 1,206 buffers),
which led to the zero minimum delays.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Cells
     - Result
     - Worst setup slack, WC (ps)
     - Worst hold slack, WC (ps)
     - Worst setup slack, BC (ps)
     - Worst hold slack, BC (ps)
     - Detailed routing
   * - ``lgm_inv_norm``
     - ``N`` 8, 48 to 24 bits
     - 6,778
     - pass
     - 664.0 (TNS 0)
     - 29.0
     - 939.1 (TNS 0)
     - 17.2
     - 6,757 of 6,757 nets, no violation, 4.0 GB
   * - ``lgm_inv_cancel``
     - 24 bits
     - 1,461
     - pass
     - 821.2 (TNS 0)
     - 27.7
     - 1,255.4 (TNS 0)
     - 43.8
     - 1,437 of 1,437 nets, no violation, 1.6 GB
   * - ``lgm_recip``
     - 24 bits
     - 5,124
     - pass
     - 600.4 (TNS 0)
     - 34.1
     - 1,264.4 (TNS 0)
     - 24.7
     - 4,786 of 4,786 nets, no violation, 2.7 GB
   * - ``lgm_inv_scale_entry``
     - one entry of ``lgm_inv_scale``, 24 bits
     - 8,496
     - pass
     - 448.4 (TNS 0)
     - 64.0
     - 1,051.2 (TNS 0)
     - 12.7
     - 7,988 of 7,988 nets, no violation, 3.3 GB
   * - ``lgm_demap_llr``
     - one axis of a stream demapper
     - 11,315
     - pass
     - 256.3 (TNS 0)
     - 47.7
     - 958.0 (TNS 0)
     - 27.4
     - 10,832 of 10,832 nets, no violation, 3.8 GB
   * - ``lgm_wgen_stream``
     - one stream pipe of ``lgm_wgen``
     - 13,536
     - pass
     - 226.1 (TNS 0)
     - 53.8
     - 783.2 (TNS 0)
     - 17.4
     - 12,834 of 12,834 nets, no violation, 4.5 GB
   * - ``lgm_inv_sub``
     - 24 bits
     - 9,586
     - pass
     - 790.2 (TNS 0)
     - 42.0
     - 1,217.4 (TNS 0)
     - 9.3
     - 9,137 of 9,137 nets, no violation, 5.7 GB
   * - ``lgm_inv_delay_ram``
     - ``WIDTH`` 697, ``DEPTH`` 13, 16 macros
     - 4,716
     - pass
     - 963.0 (TNS 0)
     - 28.1
     - 1,078.1 (TNS 0)
     - 32.5
     - 5,331 of 5,331 nets, no violation, 3.0 GB
   * - ``lgm_track_derate``
     - full size
     - 9,060
     - pass
     - 413.8 (TNS 0)
     - 55.5
     - 1,080.2 (TNS 0)
     - 27.5
     - 8,741 of 8,741 nets, no violation, 2.9 GB
   * - ``lgm_track_decide``
     - one chain
     - 16,443
     - pass
     - 253.2 (TNS 0)
     - 54.3
     - 964.1 (TNS 0)
     - 2.8
     - 15,962 of 15,962 nets, no violation, 5.1 GB
   * - ``lgm_gram``
     - one chain, one stream, hold repaired to 20 ps
     - 23,641
     - fail (hold at BC)
     - 134.8 (TNS 0)
     - 57.8
     - 1,047.9 (TNS 0)
     - -13.9 (TNS -959.9)
     - 22,534 of 22,534 nets, no violation, 7.6 GB
   * - ``lgm_gram``
     - one chain, one stream, hold repaired to 40 ps
     - 24,821
     - pass
     - 145.1 (TNS 0)
     - 74.5
     - 1,052.6 (TNS 0)
     - 8.2
     - 23,714 of 23,714 nets, no violation, 7.7 GB
   * - ``lgm_eq_chain``
     - one chain
     - 13,558
     - pass
     - 161.3 (TNS 0)
     - 55.6
     - 922.8 (TNS 0)
     - 8.1
     - 12,919 of 12,919 nets, no violation, 4.0 GB
   * - ``lgm_inv_hp_part``
     - one part, 24 bits
     - 17,759
     - pass
     - 16.5 (TNS 0)
     - 60.6
     - 651.8 (TNS 0)
     - 6.6
     - 17,105 of 17,105 nets, no violation, 5.1 GB
   * - ``lgm_inv2_det``
     - 24 bits, hold repaired to 20 ps
     - 12,801
     - fail (hold at BC)
     - 27.3 (TNS 0)
     - 56.9
     - 641.1 (TNS 0)
     - -1.1 (TNS -2.3)
     - 12,176 of 12,176 nets, no violation, 4.2 GB
   * - ``lgm_inv_cond``
     - one stream, hold repaired to 20 ps
     - 22,283
     - fail (hold at BC)
     - 238.8 (TNS 0)
     - 55.5
     - 1,007.1 (TNS 0)
     - -0.7 (TNS -0.7)
     - 21,107 of 21,107 nets, no violation, 7.0 GB
   * - ``lgm_track_residual``
     - full size, hold repaired to 20 ps
     - 27,541
     - fail (hold at BC)
     - 198.1 (TNS 0)
     - 84.4
     - 950.3 (TNS 0)
     - -3.1 (TNS -3.1)
     - 26,572 of 26,572 nets, no violation, 7.9 GB
   * - ``lgm_demap_metric``
     - stages 1 to 7
     - 21,892
     - pass
     - 280.8 (TNS 0)
     - 75.1
     - 974.5 (TNS 0)
     - 17.5
     - 20,918 of 20,918 nets, no violation, 6.3 GB
   * - ``lgm_track_sum``
     - one chain, one stream, hold repaired to 40 ps
     - 42,634
     - fail (hold at BC)
     - 183.1 (TNS 0)
     - 72.6
     - 808.2 (TNS 0)
     - -3.2 (TNS -7.5)
     - 41,024 of 41,024 nets, no violation, 12.6 GB
   * - ``lgm_track_residual``
     - full size
     - 27,552
     - pass
     - 201.4 (TNS 0)
     - 96.7
     - 945.8 (TNS 0)
     - 20.5
     - 26,583 of 26,583 nets, no violation, 7.6 GB
   * - ``lgm_track_scale``
     - energy scaling of the verdict
     - 31,524
     - pass
     - 214.2 (TNS 0)
     - 91.2
     - 944.1 (TNS 0)
     - 6.6
     - 30,408 of 30,408 nets, no violation, 8.7 GB
   * - ``lgm_track_decide``
     - one chain, with the residual trip
     - 16,702
     - pass
     - 265.8 (TNS 0)
     - 71.1
     - 992.1 (TNS 0)
     - 19.2
     - 16,219 of 16,219 nets, no violation, 5.0 GB
   * - ``lgm_seq_desc``
     - small build
     - 7,929
     - pass
     - 100.4 (TNS 0)
     - 51.0
     - 442.2 (TNS 0)
     - 40.6
     - 9,690 of 9,690 nets, no violation, 5.7 GB
   * - ``lgm_seq_bind``
     - small build, every input at 30 %
     - 13,367
     - fail (setup at WC)
     - -12.9 (TNS -27.8)
     - 58.2
     - 315.4 (TNS 0)
     - 23.5
     - 15,778 of 15,778 nets, no violation, 5.5 GB
   * - ``lgm_track_sum``
     - one chain, one stream, hold repaired to 60 ps
     - 46,369
     - pass
     - 178.8 (TNS 0)
     - 112.5
     - 810.0 (TNS 0)
     - 18.1
     - 44,759 of 44,759 nets, no violation, 12.9 GB
   * - ``lgm_seq_data``
     - small build, hold buffers up to the instance count
     - 20,128
     - fail (setup at WC, hold at BC)
     - -15.0 (TNS -43.4)
     - 95.1
     - 371.4 (TNS 0)
     - -15.6 (TNS -275.9)
     - 19,047 of 19,047 nets, no violation, 10.9 GB
   * - ``lgm_seq_issue``
     - small build, core at 40 %
     - 7,885
     - fail (2 DRC violations)
     - 394.0 (TNS 0)
     - 58.3
     - 846.9 (TNS 0)
     - 19.7
     - 7,981 of 7,981 nets, 2 violations, 3.3 GB
   * - ``lgm_csr``
     - full size, core at 30 %
     - 40,293
     - fail (setup at WC)
     - -26.6 (TNS -26.6)
     - 87.6
     - 403.2 (TNS 0)
     - 7.7
     - 38,577 of 38,577 nets, no violation, 11.8 GB
   * - ``lgm_seq_bind``
     - small build, inputs from registers of other parts at 10 %
     - 13,118
     - pass
     - 50.7 (TNS 0)
     - 55.6
     - 437.9 (TNS 0)
     - 20.3
     - 15,529 of 15,529 nets, no violation, 5.6 GB
   * - ``lgm_ingest``
     - small build, hold repaired to 40 ps
     - 37,377
     - fail (hold at BC)
     - 68.9 (TNS 0)
     - 78.2
     - 423.5 (TNS 0)
     - -9.9 (TNS -20.0)
     - 36,154 of 36,154 nets, no violation, 10.6 GB
   * - ``lgm_inv2_det``
     - 24 bits, hold repaired to 40 ps
     - 13,324
     - pass
     - 22.4 (TNS 0)
     - 66.5
     - 639.2 (TNS 0)
     - 16.5
     - 12,699 of 12,699 nets, no violation, 4.2 GB
   * - ``lgm_ingest``
     - small build, hold repaired to 60 ps
     - 40,675
     - pass
     - 108.8 (TNS 0)
     - 111.0
     - 440.6 (TNS 0)
     - 16.8
     - 39,452 of 39,452 nets, no violation, 11.0 GB
   * - ``lgm_seq_issue``
     - small build, core at 30 %
     - 8,134
     - fail (2 DRC violations)
     - 393.6 (TNS 0)
     - 59.8
     - 836.6 (TNS 0)
     - 20.1
     - 8,055 of 8,055 nets, 2 violations, 2.9 GB
   * - ``lgm_inv_cond``
     - one stream, hold repaired to 40 ps
     - 24,006
     - pass
     - 242.1 (TNS 0)
     - 73.8
     - 1,007.5 (TNS 0)
     - 22.8
     - 22,830 of 22,830 nets, no violation, 7.4 GB
   * - ``lgm_inv_kg_entry``
     - 24 bits
     - 27,168
     - fail (setup at WC)
     - -5.7 (TNS -5.7)
     - 78.4
     - 606.5 (TNS 0)
     - 15.4
     - 26,106 of 26,106 nets, no violation, 7.7 GB
   * - ``lgm_inv_kg_entry``
     - 24 bits, setup repaired to 30 ps
     - 27,190
     - pass
     - 16.3 (TNS 0)
     - 79.2
     - 605.0 (TNS 0)
     - 14.8
     - 26,128 of 26,128 nets, no violation, 7.7 GB
   * - ``lgm_demap_summary``
     - 4 streams
     - 21,683
     - pass
     - 15.4 (TNS 0)
     - 83.7
     - 630.4 (TNS 0)
     - 13.9
     - 20,601 of 20,601 nets, no violation, 6.5 GB
   * - ``lgm_wgen_lane``
     - full size, real part over four streams
     - 23,593
     - pass
     - 243.8 (TNS 0)
     - 85.8
     - 952.6 (TNS 0)
     - 19.9
     - 22,770 of 22,770 nets, no violation, 6.9 GB
   * - ``lgm_wgen_weights``
     - one chain, one stream
     - 16,546
     - pass
     - 0.6 (TNS 0)
     - 75.9
     - 622.9 (TNS 0)
     - 19.8
     - 15,837 of 15,837 nets, no violation, 5.5 GB
   * - ``lgm_wgen_stream``
     - full size, row shift
     - 14,024
     - pass
     - 245.7 (TNS 0)
     - 74.4
     - 760.1 (TNS 0)
     - 17.9
     - 13,325 of 13,325 nets, no violation, 5.1 GB
   * - ``lgm_eq_stream``
     - two chains, one scaling
     - 24,077
     - pass
     - 77.3 (TNS 0)
     - 82.8
     - 855.1 (TNS 0)
     - 14.7
     - 23,084 of 23,084 nets, no violation, 7.1 GB
   * - ``lgm_seq_tables``
     - small build
     - 14,233
     - pass
     - 562.2 (TNS 0)
     - 53.6
     - 809.3 (TNS 0)
     - 17.4
     - 14,042 of 14,042 nets, no violation, 4.3 GB
   * - ``lgm_seq_snap``
     - small build
     - 8,487
     - pass
     - 522.9 (TNS 0)
     - 55.8
     - 841.5 (TNS 0)
     - 22.7
     - 8,385 of 8,385 nets, no violation, 3.5 GB
   * - ``lgm_seq_ctx``
     - small build, without the snapshots
     - 6,304
     - pass
     - 92.9 (TNS 0)
     - 47.2
     - 399.4 (TNS 0)
     - 25.1
     - 6,695 of 6,695 nets, no violation, 3.9 GB
   * - ``lgm_ingest``
     - small build, tap after the RU lookup, hold repaired to 60 ps
     - 42,822
     - pass
     - 60.2 (TNS 0)
     - 91.6
     - 398.7 (TNS 0)
     - 27.6
     - 41,562 of 41,562 nets, no violation, 11.7 GB
   * - ``lgm_track_residual``
     - full size, limit of rho 1 and seven bins
     - 28,251
     - pass
     - 213.4 (TNS 0)
     - 83.1
     - 940.3 (TNS 0)
     - 15.4
     - 27,271 of 27,271 nets, no violation, 8.0 GB
   * - ``lgm_track_decide``
     - one chain, with the cell trip and derate product
     - 16,983
     - pass
     - 159.3 (TNS 0)
     - 78.9
     - 915.3 (TNS 0)
     - 18.0
     - 16,505 of 16,505 nets, no violation, 5.2 GB
   * - ``lgm_csr``
     - full size, registered APB decode
     - 40,295
     - pass
     - 152.0 (TNS 0)
     - 88.3
     - 610.1 (TNS 0)
     - 0.9
     - 38,612 of 38,612 nets, no violation, 11.7 GB
   * - ``lgm_track_ref``
     - one chain, one stream, hold repaired to 60 ps
     - 22,523
     - pass
     - 524.0 (TNS 0)
     - 110.0
     - 928.2 (TNS 0)
     - 28.6
     - 21,608 of 21,608 nets, no violation, 8.0 GB
   * - ``lgm_track_lane``
     - one chain, one stream, hold repaired to 60 ps
     - 16,924
     - pass
     - 93.0 (TNS 0)
     - 103.2
     - 870.3 (TNS 0)
     - 34.6
     - 16,177 of 16,177 nets, no violation, 5.2 GB
   * - ``lgm_demap_metric``
     - stages 1 to 7, ceiling of every tone
     - 22,092
     - pass
     - 200.5 (TNS 0)
     - 70.7
     - 940.8 (TNS 0)
     - 15.8
     - 21,114 of 21,114 nets, no violation, 6.5 GB
   * - ``lgm_track_total``
     - one stream, hold repaired to 60 ps
     - 23,735
     - pass
     - 575.8 (TNS 0)
     - 99.3
     - 1,089.4 (TNS 0)
     - 35.0
     - 22,803 of 22,803 nets, no violation, 6.7 GB
   * - ``lgm_wgen_stream``
     - full size, 16-bit gain
     - 14,121
     - pass
     - 218.7 (TNS 0)
     - 76.2
     - 754.2 (TNS 0)
     - 18.0
     - 13,416 of 13,416 nets, no violation, 5.6 GB
   * - ``lgm_eq_stream``
     - two chains, 16-bit gain
     - 26,417
     - pass
     - 40.3 (TNS 0)
     - 87.9
     - 832.0 (TNS 0)
     - 10.6
     - 25,370 of 25,370 nets, no violation, 7.8 GB
   * - ``lgm_track_cell_band``
     - four streams
     - 22,669
     - pass
     - 183.7 (TNS 0)
     - 76.4
     - 931.0 (TNS 0)
     - 19.7
     - 22,155 of 22,155 nets, no violation, 7.1 GB
   * - ``lgm_track_cell_cut``
     - four streams, pins on every track
     - 8,276
     - pass
     - 524.2 (TNS 0)
     - 53.0
     - 1,015.0 (TNS 0)
     - 28.7
     - 9,302 of 9,302 nets, no violation, 2.8 GB
   * - ``lgm_wgen_stream``
     - full size, c code
     - 14,638
     - pass
     - 33.5 (TNS 0)
     - 75.7
     - 763.8 (TNS 0)
     - 25.6
     - 13,915 of 13,915 nets, no violation, 5.2 GB
   * - ``lgm_eq_stream``
     - two chains, gain 1 + c
     - 28,707
     - pass
     - 50.6 (TNS 0)
     - 91.0
     - 843.7 (TNS 0)
     - 15.8
     - 27,619 of 27,619 nets, no violation, 8.4 GB

The runs from ``lgm_inv_cond`` (hold repaired to 40 ps) down were made from
the commits that hold each module's present RTL and constraints:
``lgm_inv_cond``, the first ``lgm_inv_kg_entry`` and ``lgm_demap_summary`` from
57fd3da, the second ``lgm_inv_kg_entry`` and ``lgm_wgen_lane`` from 493f1a5,
``lgm_wgen_weights`` from 0537637, the sequencer parts from edeff8a, the
runs with the c code of ``lgm_wgen_stream`` from cf7a0e1 and of
``lgm_eq_stream`` from da416b1, ``lgm_track_cell_band`` from 70156ca and
``lgm_track_cell_cut`` from 90d0922, ``lgm_ingest`` and ``lgm_csr`` from 6d4f88b,
``lgm_track_residual`` and ``lgm_track_decide`` from f0476a1, ``lgm_track_ref``
and ``lgm_track_lane`` from 034d6f3, ``lgm_demap_metric`` from f3b2010 and
``lgm_track_total`` from 484c3ad. Later commits change none of these modules,
except that the float helpers of ``lgm_track_scale`` moved into
``lgm_track_pkg`` unchanged. The first ``lgm_inv_kg_entry`` run missed setup
at WC on a path from ``off_k_i`` into the first multiplier stage, and the
second repaired setup to 30 ps (``SETUP_SLACK_MARGIN``). Earlier starts of
``lgm_demap_summary`` and ``lgm_inv_kg_entry`` were ended by the out-of-memory
handler in detailed routing beside test builds, and one start of ``lgm_csr``
was stopped beside ``lgm_ingest`` to keep both below the memory of the host.
The first start of ``lgm_track_total`` stopped at the floorplan, because its
build set no core utilization, and the first two starts of
``lgm_track_cell_cut`` stopped at pin placement and at the floorplan, before
its build placed the pins on every track with a core utilization of 40 %.
The runs with the 16-bit gain of ``lgm_wgen_stream`` and ``lgm_eq_stream``
from 91b6fce hold an earlier gain code and no longer stand for the RTL.
``lgm_track_cells`` is laid out as its parts, the cut and one of its four
identical band lanes. Whole, it synthesized to 93,754 cells at four streams
and its run was ended by the out-of-memory handler in detailed routing at
23 GB, and at one stream it synthesized to 86,641 cells and its run was
stopped in detailed routing at 12 GB, because the four band lanes run side by
side at every build. The stage enables and stream picks that a band lane takes pass an
OR of four stage bits and a small priority encoder in the cut, so the
10 % input delay of a sub-unit is slightly optimistic for those inputs,
and each pick drives about 75 select loads in the lane. The lane's
183.7 ps of setup slack at WC covers that difference many times over.

``lgm_inv_delay_ram`` has recovery slack of 1,219.3 ps at WC and 1,207.9 ps
at BC and removal slack of 28.1 ps at WC and 71.5 ps at BC, and
``lgm_track_decide`` 1,228.5 ps and 1,208.0 ps, and 59.2 ps and 86.9 ps
(1,202.7 ps and 1,192.8 ps, and 85.2 ps and 102.5 ps, in its run with the
residual trip). Its 697 write
data ports feed macro pins that need hold delay, so its build lets hold
repair add buffers up to the number of instances (``LGM_HOLD_BUFFER_PERCENT``)
and places the core at 25 %. The first run at the default limit stopped at
the buffer limit (``RSZ-0060``), and the second, at 44 % utilization, could
not place 1,274 hold buffers (``DPL-0036``). ``lgm_gram`` has recovery slack of 1,133.3 ps at
WC and 1,143.9 ps at BC and removal slack of 138.1 ps and 142.8 ps. A run of
``lgm_inv_cond`` was ended by the out-of-memory handler in detailed routing,
beside test builds, and its second run repaired hold to 20 ps and ended at
-0.7 ps at BC.
Runs of ``lgm_track_scale`` and ``lgm_demap_summary`` were stopped in
detailed routing to leave memory to a CI run, and a run of ``lgm_seq`` at
its small build was stopped in global routing, because it held 41,566
cells after synthesis and 52,416 after placement, above one run.

The layout builds of ``lgm_track_sum`` (46,369 cells) and ``lgm_csr``
(40,293 cells) hold more than the 40,000 cells of one run on this host, and
they routed in 13.2 GB and 11.8 GB. The first run of ``lgm_track_sum``, with
hold repaired to 40 ps, ended at -3.2 ps at BC on a registered output, and the
first of ``lgm_ingest`` at -9.9 ps, so their builds repair hold to 60 ps. ``lgm_csr`` misses setup at WC by 26.6 ps on the
path from ``paddr_i`` through the address decode to the write enable of a
counter. The address arrives 30 % into the cycle like every unit input. That
run predates the register that holds the decode from the APB setup phase,
which takes the path out of the access cycle, and has not been repeated. ``lgm_seq_data`` missed in both of its
runs. The first stopped in hold repair at the buffer limit (``RSZ-0060``).
The second, with hold buffers up to its instance count, ended at -15.0 ps of
setup at WC on the paths from ``s_axis_data_tuser`` to a FIFO macro and to
``stall_o``, and at -15.6 ps of hold at BC on the registered head output.
Both setup paths start at unit ports with the 30 % input share. The first run
of ``lgm_seq_bind`` gave every input that share and ended 12.9 ps short at WC
on a path from the estimate pointer, which is a register of ``lgm_seq_ctx``,
so its second run gives the inputs from those registers 10 %. Both runs of
``lgm_seq_issue`` left two M5 spacing violations between edge pins and the
clock net, at 40 % and at 30 %. The runs of the context part, when it also
held the snapshots, stopped in hold repair and in global-route repair, and its
three parts ``lgm_seq_ctx``, ``lgm_seq_snap`` and ``lgm_seq_tables`` have no
run yet.

Inversion layout builds
~~~~~~~~~~~~~~~~~~~~~~~

``lgm_inv4`` is laid out module by module at the 24 bits of the inversion
path, and every build must stay under 35,000 cells, which leaves a margin
below the 40,000 cells of one run. Synthesized by module at 24 bits,
``lgm_inv2`` held 78,864 cells, ``lgm_inv_kg`` 142,724, ``lgm_inv_hp``
107,155 and ``lgm_inv_scale`` 72,591 (see `Block inversion by module`_).
These four are therefore built from repeated modules (see :doc:`arith_inv`,
Block operations), which are laid out in their place. The parents keep their
ports, parameters, latency and outputs bit for bit, and hold only the
normalizer, the exponent adds and the delay lines in flops beside their
modules. The 16-bit copies in the condition estimate are smaller than the
24-bit builds and are not laid out apart. ``LAYOUTS`` in ``syn/Makefile``
holds every build below.

Each row was measured flat with the target given (``make -C syn
unit-<module> LGM_PARAMS_<module>="<build>"``), after the floorplan step and
at the unit's input delay of 563 ps. The builds are also the defaults of
``LGM_PARAMS_<module>`` and ``LGM_LAYOUT_<module>`` in ``syn/config.mk``.

.. list-table::
   :header-rows: 1

   * - Module
     - Build
     - Cells
     - Flops
     - Slack before placement (ps)
     - Measured with
   * - ``lgm_inv_kg_entry``
     - ``W`` = 24, one entry of ``lgm_inv_kg``
     - 25,497
     - 1,180
     - 91
     - ``unit-lgm_inv_kg_entry``, ``W 24``
   * - ``lgm_inv_hp_part``
     - ``W`` = 24, one part of ``lgm_inv_hp``
     - 16,952
     - 689
     - 111
     - ``unit-lgm_inv_hp_part``, ``W 24``
   * - ``lgm_inv2_det``
     - ``W`` = 24
     - 11,896
     - 1,014
     - 166
     - ``unit-lgm_inv2_det``, ``W 24``
   * - ``lgm_inv_scale_entry``
     - ``W`` = 24, one entry of ``lgm_inv_scale`` or of the adjugate in
       ``lgm_inv2``
     - 7,967
     - 390
     - 327
     - ``unit-lgm_inv_scale_entry``, ``W 24``
   * - ``lgm_recip``
     - ``IW`` = ``OW`` = 24
     - 4,977
     - 117
     - 749
     - ``unit-lgm_recip``, ``IW 24 OW 24``
   * - ``lgm_inv_sub``
     - ``W`` = 24
     - 8,477
     - 1,344
     - 460
     - ``unit-lgm_inv_sub``
   * - ``lgm_inv_norm``
     - eight entries of 48 bits, as in ``lgm_inv_kg`` and ``lgm_inv_scale``
     - 5,382
     - 608
     - 887
     - ``unit-lgm_inv_norm``, ``N 8 WI 48 FI 46 W 24``
   * - ``lgm_inv_cancel``
     - ``W`` = 24
     - 1,221
     - 99
     - 578
     - ``unit-lgm_inv_cancel``
   * - ``lgm_inv_delay_ram``
     - the short RAM of ``lgm_inv_block`` (697 bits, 13 stages)
     - 36
     - 11
     - 1,024
     - ``unit-lgm_inv_delay_ram``, ``WIDTH 697 DEPTH 13``
   * - ``lgm_inv_cond``
     - ``NUM_STREAMS`` = 1
     - 22,047
     - 2,611
     - 466
     - ``unit-lgm_inv_cond``, ``NUM_STREAMS 1``

``lgm_inv_kg_entry`` holds the product of a real diagonal term of G and the
product of g12, and ``lgm_inv_hp_part`` two products of which one real part
is read. In a flat build synthesis removes the unused half of each
multiplier, so an entry holds about one and a half 24-bit complex multiplies
and a part about one. The entry is laid out in the form of M(i,0) of X. The
form of M(i,1) of Z, with ``NEGATE``, ``CONJ_OFF`` and ``NEG_OFF_IM`` set,
holds 25,490 cells with 133 ps of slack (``unit-lgm_inv_kg_entry``,
``W 24 NEGATE 1 CONJ_OFF 1 NEG_OFF_IM 1``). The RAM build holds 16 fakeregfile 32x46
macros. ``lgm_inv_cond`` at one stream inverts A0 alone, and its block path
at three and four streams is made of the same modules at 16 bits.

The split was checked against the previous RTL with Yosys on the flattened
old and new parents, each at 24 and 16 bits and ``lgm_inv_kg`` at both values
of ``NEGATE``. The wires of the new modules were first renamed to the names
they had in the old module, so that ``equiv_make`` pairs every register.
``equiv_simple``, ``equiv_simple`` over 12 steps and ``equiv_induct`` then
proved the eight pairs of ``lgm_inv_scale``, ``lgm_inv_kg`` and
``lgm_inv_hp``. Without further help the ``lgm_inv2`` proofs did not finish
and were stopped after 19 and 3 minutes, because its adjugate delay line
lost a stage to ``lgm_inv2_det``. With ``equiv_struct`` before the 12-step
pass, both ``lgm_inv2`` pairs were proved. The same scripts did not prove ``lgm_inv_kg`` with mutant
m21 applied or ``lgm_inv2`` with the conjugate of ``u_mul_bb`` cleared. In
Verilator, the old and the new modules ran side by side for 200,000 random
cycles at each width, with operands drawn from normalized mantissas, corner
values and raw bits, and no output differed on any cycle. With m21 applied,
``lgm_inv_kg`` differed on 19,733 of 20,000 cycles in the same testbench.

On the split, the inversion unit test passed 29 of 29 cases (``python3
dv/run_tests.py --suite unit --only unit_inv``), ``make lint`` and ``make
elab`` were clean, mutants m21 and m28 were killed, and m23 was proved
equivalent again in its new file. Nine top-level runs passed:
``2x2/throughput``, ``2x2/case/cond_equal_basis``, ``8x4/throughput`` and
the 8x4 cases ``cond_equal_basis_8x4``, ``equal_columns_high_load_8x4``,
``sat_inv_floor_a_8x4``, ``inv_invalid_zero_load_8x4``,
``acc_cond100_snr20`` and ``acc_cond1000_snr40``. The other top-level runs
were not repeated, and none of the layout builds above has been run.

Full design
-----------

``make synth`` builds the full design bottom-up, so that no synthesis run
holds more than one unit, and then times ``lgm_top`` from a timing model of
each unit. You can also run its steps alone.

.. list-table::
   :header-rows: 1

   * - Step
     - Target
     - Result
   * - Every unit alone, with the parameters that ``lgm_top`` passes at its
       defaults
     - ``make -C syn full-<module>``
     - netlist and report of the unit in ``full/units``
   * - The glue of ``lgm_top`` (reset synchronizer and event merge), every
       unit a black box (``SYNTH_BLACKBOXES``)
     - ``make -C syn full-top``
     - netlist in ``full/top``
   * - A timing model of every unit at WC, from the unit's netlist
     - ``make -C syn full-models``
     - ``full/models/<module>.lib``
   * - ``lgm_top`` linked from the glue and the ten unit models, timed at WC
     - ``make -C syn full-link``, which first extracts any model that is
       missing or older than its netlist
     - ``full/lgm_top_timing.txt`` and ``full/lgm_top_timing.rpt``

``lgm_csr``, ``lgm_seq``, ``lgm_wbuf``, ``lgm_ingest`` and ``lgm_demap`` are
synthesized flat and timed after the floorplan step, as in `Unit timing`_.
``lgm_inv4`` and the units that repeat their stages per chain (``lgm_gram``,
``lgm_wgen``, ``lgm_track`` and ``lgm_eq`` at 8 chains) are synthesized by
module with their lists in ``syn/keep.mk`` and timed with
``parts-<module>``, see `Block inversion by module`_. For ``lgm_ingest``,
``WRITE_LATENCY`` is set to the 94 cycles of ``BgWriteLatency`` in
``lgm_top``.

The whole design is timed hierarchically, because OpenSTA grew past 15 GB
when it linked the ten unit netlists flat. ``syn/unit_model.tcl`` reads the
netlist of one unit, with its hierarchy where it is synthesized by module,
together with the slow-corner libraries and ``syn/constraint.sdc``, as the
unit's own timing does. It then writes a Liberty model of the whole unit
with the OpenSTA command ``write_timing_model``. The model holds the setup
and hold margins from each input to the unit's flops and macros, the delay
from the clock to each output and the delay of each combinational path from
an input to an output. ``syn/link_top.tcl`` reads the glue netlist with the
ten models as cells, links ``lgm_top``, applies the same SDC and times every
path that crosses a unit boundary, whether it runs between two units, from
an input port or to an output port. A path inside a unit is absorbed into
its model, so it keeps the slack of the unit's own run.

Three things differ from the unit runs while a model is extracted:

* The ideal clock latency (``LGM_CLOCK_INSERTION``) is removed, because
  ``lgm_top`` applies it again at the model's clock pin. Kept in the
  model, it would give a path from an input port into a unit 150 ps too
  much slack and a path from a unit to an output port 150 ps too little.
* The inputs have no driving cell, because the link times each model pin
  from its real driver in the glue or in another model.
* The reset input carries the unit's reset budget instead of its clear
  pins. Before placement ``rst_ni`` drives every clear and preset pin of
  the unit on one unbuffered net, so a margin taken through it holds either
  one driver into thousands of pins or no reset tree at all, and neither
  means anything. ``syn/unit_model.tcl`` therefore extracts the model with
  recovery and removal switched off and then gives ``rst_ni`` a recovery
  check of the period less its maximum input delay (1,313 ps) and a removal
  check of its minimum input delay (0 ps), both against ``clk``, and the
  load of one ``BUFx2_ASAP7_75t_R`` input in place of the clear pins. This
  is the budget against which the unit's layout checks recovery and removal
  behind the port. A gate that ``rst_ni`` reaches besides the clear and
  preset pins is extracted as any other input.

A model arc holds the latest path between its pins, which the link would
also use for hold. ``syn/unit_model.tcl`` therefore also writes, beside
each model (``<module>.early``), the earliest arrival at every output from
the clock and, with every input at zero delay, from the inputs. On each
minimum path, ``syn/link_top.tcl`` replaces the delay of every model arc by
that earliest arrival, from the clock for the arc that launches the path
and from the inputs for an arc that the path crosses. The earliest arrival
from all inputs together bounds the arc from any one, so the hold slack
is never overstated, and it can be understated at an output that some
input reaches quickly and another slowly.

The ready outputs are gated with a copy of the synchronizer's last stage
instead of the reset net. ``lgm_rst_sync`` drives this copy
(``rst_ready_no``) into the ``rst_ready_ni`` input of ``lgm_csr``,
``lgm_seq`` and ``lgm_ingest``, where it holds ``pready``, ``pslverr``,
``s_axis_chest_tready`` and ``s_axis_data_tready`` low. The copy has the
same input and clear as the last stage, so both have the same value in
every cycle, and a ``keep`` attribute on both stops synthesis from
merging them.
``s_axis_desc_tready`` needs no such gate, because the reset clears
CTRL.ENABLE, which holds it low until you set the bit. The unit runs time
``rst_ready_ni`` as any other input.

The link checks setup, hold, recovery and removal at the slow corner. The
release of the reset is timed from the synchronizer to the recovery and
removal checks at the ``rst_ni`` pin of every unit and at the clear pins of
the glue, and the link fails if a unit's ``rst_ni`` has no recovery check.
The arcs through the clear and preset pins are switched off
(``sta_preset_clear_arcs_enabled``, also the OpenSTA default), because
releasing a clear or preset never changes a flop's output. The models are
extracted from the synthesis netlists, before any resizing, and the
boundary paths are timed without wires. Before placement an output has no
hold buffer, so the hold slack of a path from a unit register to an output
port of ``lgm_top`` leaves out what the unit's layout adds. The removal at
a unit's ``rst_ni`` likewise compares the synchronizer's own
clock-to-output with the zero budget, without the reset tree of a layout. Hold at the fast corner is left
to the unit layouts.

``full/lgm_top_timing.txt`` holds one line for each of the following.

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - Each unit
     - cells, flops, macros and worst setup slack of the unit's own run,
       from ``lgm_unit_timing.txt`` or, for a unit synthesized by module,
       ``<module>_parts.txt``
   * - ``glue of lgm_top``
     - cells and flops of the glue
   * - ``outside the units``, two lines
     - worst setup slack (``wns_ps``) and worst hold slack (``whs_ps``),
       each with its start and end point, outside the units, paths from
       the reset synchronizer left out
   * - ``unit to unit``, two lines
     - worst setup and worst hold slack, each with its start and end point,
       from one unit to another
   * - ``reset synchronizer``, two lines
     - worst slack of setup and recovery, and of hold and removal, each
       with its start and end point, from the reset synchronizer
   * - ``lgm_top``
     - cells, flops and macros summed over the lines above, the design's
       worst setup slack, the least of the setup lines above and of the
       unit runs, and its worst hold slack, the least of the hold lines

``full/lgm_top_timing.rpt`` lists the 30 worst setup and the 30 worst hold
endpoints outside the units and from unit to unit, with their start points
and slack, and every endpoint reached from the reset synchronizer for setup
and recovery and for hold and removal. It then gives in full the worst setup
and hold path outside the units and from unit to unit, the worst recovery
and removal path from the synchronizer, and the path from the synchronizer
to each of the five ready outputs, or ``None`` where there is no such path.
A hold path in full shows the model arcs at their latest delay, and its
slack in the lists is the one with the earliest arrivals. The hold lists
are taken from the 1,000 worst minimum paths of each path group, up to 10
for each endpoint. ``full-link`` fails when a unit netlist, model or file
of earliest arrivals is missing, a unit is not linked to its model, a unit's
``rst_ni`` has no recovery check, a unit run has no summary line, a section
of the report is missing or a summary line has no slack.

Small build
~~~~~~~~~~~

The small build (2 chains, 2 streams, 16 tones, 2 RUs, 16 tones per bank) was
linked under the present constraints from commit d2e9b61, whose RTL every
later commit keeps, with ``make -C syn small small-top small-link`` (results
in ``small`` of the build folder). The link times setup and hold at the slow
corner, recovery and removal from the reset synchronizer to every unit, and
hold from unit to unit. Every path meets its budget.

.. list-table::
   :header-rows: 1

   * - Figure
     - Small build, present constraints
   * - Cells, flops and macros, ten units and the glue
     - 831,294 cells, 65,472 flops, 50 macros
   * - Worst setup and hold slack of ``lgm_top``
     - 35 ps and 21 ps
   * - Worst setup slack outside the units
     - 35 ps, ``s_axis_desc_tdata[123]`` (input) to ``s_axis_chest_tready``
   * - Worst hold slack outside the units
     - 21 ps, ``paddr[9]`` to the ``paddr_i`` pin of ``lgm_csr``
   * - Worst setup and hold slack from unit to unit
     - 476 ps (``seq_ingest_later_tags_o`` of ``lgm_seq`` into
       ``lgm_ingest``) and 38 ps (``gram_wgen_q_o`` of ``lgm_gram`` into
       ``lgm_wgen``)
   * - Recovery and removal from the reset synchronizer
     - 437.9 ps and 139.0 ps
   * - Reset synchronizer to ``s_axis_chest_tready``, ``s_axis_data_tready``,
       ``pready`` and ``pslverr``
     - 1,151.2, 1,125.7, 1,084.1 and 1,056.9 ps
   * - Worst setup slack inside a unit, from the unit runs
     - 121 ps (``lgm_seq``)

The rest of this section describes the earlier link under the previous
constraints.


The hierarchical timing has been run at the small build only (2 chains,
2 streams, 16 tones, 2 RUs, 16 tones per bank), with the same steps and
results in ``small`` of the build folder. ``make -C syn small-<module>``
synthesizes each unit with the parameters that ``lgm_top`` passes at that
build (``LGM_SMALL_<module>``), ``make -C syn small-top`` synthesizes the
glue with ``LGM_NETLIST_small``, and ``make -C syn small-link`` extracts the
ten models and times ``lgm_top``. The units were synthesized from the RTL
with the ready copy of the reset, before ``lgm_inv2``, ``lgm_inv_kg``,
``lgm_inv_hp`` and ``lgm_inv_scale`` were split into repeated modules, so the
``lgm_inv4`` figures predate that split. They took 1 to 10 minutes each,
one at a time, at a peak of at most 0.85 GB, on a shared host. Their
figures are listed in `Cells by build`_. The glue took 7 seconds, the ten models 1 minute 49 seconds together at a
peak of 0.55 GB, and the link 5 seconds. These figures were measured under
the previous constraints and with the previous link, which timed setup only
and left the reset release at the unit pins unchecked.

The link scripts with the reset and hold checks were run on the small glue
with a model of the small ``lgm_csr`` alone (18,351 cells), the other nine
units left as black boxes, while both minimum port delays were still 94 ps.
The model took 49 seconds and the link 4 seconds. The recovery at the
``rst_ni`` of ``lgm_csr`` met its budget with 469 ps. The synchronizer's
last stage and its inverter release the reset 91 ps after the clock edge
at WC, which missed the removal budget of that time by 3 ps, and the worst
hold slack outside the units was -12 ps, from the register of ``prdata_o``
to the ``prdata`` port. With both minimum delays at zero the removal
budget is 0 ps, and this run has not been repeated.

.. list-table::
   :header-rows: 1

   * - Figure
     - Small build
   * - Cells, flops and macros, ten units and the glue
     - 691,104 cells, 56,534 flops, 50 macros
   * - Worst setup slack of the design, slow corner
     - 166 ps, inside ``lgm_track``
   * - Worst setup slack inside a unit, from the unit runs
     - 166 ps (``lgm_track``)
   * - Worst setup slack outside the units, reset synchronizer left out
     - 197 ps, ``paddr[6]`` (input) through ``lgm_csr`` to ``pslverr``
   * - Worst setup slack from unit to unit
     - 560 ps, ``csr_seq_ru_written_o`` of ``lgm_csr`` through
       ``lgm_seq`` (to ``seq_ingest_later_tags_o``) and ``lgm_ingest`` (to
       ``ingest_seq_job_ready_o``) into ``ingest_seq_job_ready_i`` of
       ``lgm_seq``
   * - Reset synchronizer to ``s_axis_chest_tready``
     - 1,187 ps
   * - Reset synchronizer to ``s_axis_data_tready``
     - 1,159 ps
   * - Reset synchronizer to ``pready``
     - 1,152 ps
   * - Reset synchronizer to ``pslverr``
     - 1,090 ps
   * - Reset synchronizer to ``s_axis_desc_tready``
     - no path

Every path meets the period. The worst paths outside the units start at
input ports, where the 563 ps input delay leaves the least time. Those that
end at ``pslverr``, ``s_axis_chest_tready`` (307 ps) and
``s_axis_data_tready`` (362 ps) run from port to port through one unit, so
they had the same 750 ps in the unit's own run. Before the ready copy, the
reset path was the worst path to each of these ports and hid them from the
list of one path per endpoint. The worst path from unit to unit runs
through two combinational paths of other units. Together they take 936 ps
from the ``lgm_csr`` output to the ``lgm_seq`` input and meet the setup
margin of ``lgm_seq`` with 560 ps.

Each reset path starts at the ready copy in the glue. Its inverter drives
the ``rst_ready_ni`` inputs of three units (1.6 fF) in 26 ps, and the units
add 24 ps (``s_axis_chest_tready``), 52 ps (``s_axis_data_tready``), 60 ps
(``pready``) and 121 ps (``pslverr``) to the port. The only other endpoint
of the copy is the registered FIFO stall event of ``lgm_seq``, with 1,684
ps. The last synchronizer stage drives the reset inputs of all ten units
through one ``INVx1`` (2,631.3 fF before placement, 16,802 ps), because each
model then presented the clear pins of its whole unit at ``rst_ni``. The
models now present one buffer input there, and the link checks the release
against each unit's reset budget.

Every unit has been synthesized at full size with ``make -C syn
full-<module>`` (a step of ``make synth``). For a flat unit the figures are
taken after the floorplan step, and for a unit synthesized by module before
resizing. The ``lgm_csr`` and ``lgm_ingest`` figures were measured with
the ready copy of the reset, and the ``lgm_wbuf`` figures come from the
RTL as it stands, apart from names, comments and formatting. The other
figures, those of ``lgm_csr``, ``lgm_ingest`` and ``lgm_wgen`` included,
predate the changes listed after the table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ps)
     - Worst path
   * - ``lgm_csr``
     - 28,301
     - 3,545
     - 0
     - 170
     - ``paddr_i`` (input) to the counter registers ``count_q``
   * - ``lgm_seq``
     - 57,860
     - 7,197
     - 24
     - 140
     - ``s_axis_desc_tdata`` RU table select (input) to the RU range check
       ``u_desc.range_error_q1``
   * - ``lgm_wbuf``
     - 42,051
     - 5,116
     - 128
     - 861
     - ``eq_wbuf_rd_addr_i`` (input) to the row address register
       ``row_addr_q1`` of bank 0
   * - ``lgm_ingest``
     - 174,147
     - 11,867
     - 0
     - 277
     - estimate tap register ``ingest_track_tap_o`` to the product
       ``product_q2`` of a chain and stream
   * - ``lgm_gram``, by module
     - 557,706
     - 31,052
     - 0
     - 215
     - chain input register ``h_q1`` of chain 4 to the squared entry
       ``square_im_q2``
   * - ``lgm_inv4``, by module
     - 1,256,926
     - 73,190
     - 53
     - 211
     - ``gram_inv_blocks_i`` P0 diagonal ``p0.d11`` (input) to the largest
       diagonal register ``u_cond/diag_max_q``
   * - ``lgm_wgen``, by module
     - 1,567,329
     - 73,927
     - 18
     - 357
     - entry register ``entry_q1`` to the low-half product ``term_lo_q2``
       of a lane
   * - ``lgm_track``, by module
     - 591,541
     - 27,670
     - 32
     - 246
     - new-entry register ``new_entries_q3`` to the squared sample
       ``new_sq_im_q4`` of a lane
   * - ``lgm_eq``, by module
     - 455,373
     - 26,300
     - 0
     - 493
     - rotation phase ``phase_q1`` to the rotation product ``rot_ri_q2``
   * - ``lgm_demap``
     - 201,674
     - 10,535
     - 7
     - 159
     - LLR scale ``llr_scale_q2`` of stream 2 to its product
       ``rho_scaled_q3``

.. list-table::
   :header-rows: 1

   * - Unit
     - Changes made after its full-size run
   * - ``lgm_seq``
     - the hold of an unknown-tag beat only for a waiting descriptor of its
       own tag, and the derate in the packet context
   * - ``lgm_gram``
     - the P0 diagonals formed without the loading floor, and the split into
       ``lgm_gram_diag`` and ``lgm_gram_block``
   * - ``lgm_inv4``
     - the cancelled-pivot test, the trace estimate of the condition with
       two-stage multiplies (``CondLatency`` 55, which removed the largest
       diagonal register ``u_cond/diag_max_q`` of the worst path), and the
       block paths moved into ``lgm_inv_block``, the fold of the two block
       paths into one module, the split of ``lgm_inv2``, ``lgm_inv_kg``,
       ``lgm_inv_hp`` and ``lgm_inv_scale`` into repeated modules, and the
       cancelled-pivot threshold of 2^-16
   * - ``lgm_track``
     - the verdict's products normalized with two shifts, the split into
       ``lgm_track_sum``, ``lgm_track_scale`` and ``lgm_track_decide``, the
       derate loop ``lgm_track_derate``, the residual test with its bins,
       and the cell test ``lgm_track_cells`` with the count ``S_a``
   * - ``lgm_eq``
     - the two-stage multiplies (``EqLatency`` 19), the SINR derate
       products and the single scaling of the tone exponent and the gain
   * - ``lgm_csr``
     - the address decode registered in the APB setup phase
   * - ``lgm_ingest``
     - the track tap one cycle later, after the RU lookup, with the stream
       columns outside the RU zeroed
   * - ``lgm_wgen``
     - the row shift of every stream
   * - ``lgm_demap``
     - the split of each stream into ``lgm_demap_metric`` and
       ``lgm_demap_llr``, bit for bit as before

Each weight product lane of ``lgm_wgen`` (one stream, one chain and one
half of the product and its sums) is an instance of ``lgm_wgen_lane``, kept
by module at 8 chains, so ABC maps two lanes of about 22,700 cells instead of
all 64 lanes of ``lgm_wgen_weights`` in one netlist of 1.9 million gates. The
8-chain unit took 33 minutes at a peak of 5.6 GB, 10 of them in ABC and 7.5
in the timing of its parts, and meets the period with 357 ps. Its worst
path starts at the entry register ``entry_q1``, which drives 49 lane inputs
with no buffer, and ends in the low-half product of a lane. The lane of the
imaginary part gives -5 ps alone, from an input port with an ideal driver
and the 563 ps input delay, as ``lgm_cmul`` does below. In the unit the same
logic is driven from its register and meets the period.

The 8-chain ``lgm_eq`` took 21 minutes at a peak of 1.6 GB on a loaded
host and meets the period as a whole unit by module, with 493 ps before
resizing. Its chain lanes (``lgm_eq_chain``), stream lanes
(``lgm_eq_stream``), complex multipliers and add trees are kept, and no net
between them sets the slack. The stream lane gives -233 ps alone, on a path
that runs straight from its exponent shift input to its clip output and so
gets only 40 % of the period between the port delays. In the unit that path
starts at a register and meets the period.

These ``lgm_eq`` figures predate the two-stage multiplies (``EqLatency``
19). The 8-chain unit has not been synthesized again, because it holds
about 455,000 cells, above the 300,000 cells that one synthesis may take
on this host. Its changed modules were timed alone at their smallest
builds instead (see `Unit timing`_), where every two-stage multiply meets
the period with 325 ps or more.

The 8-chain ``lgm_track`` took 62 minutes at a peak of 2.1 GB on a loaded
host and meets the period with 246 ps. Its figure used to be set by one
``NOR2x1`` after the registered tap valid, which drove 66 loads of the
reference RAM address and valid flags unbuffered (-1,259 ps). Each
reference RAM slice of at most 8 lanes now has its own registered sample
index and bank decodes, and the detector sample registers load without an
enable. The worst path now runs from the new-entry register through the
squaring of a lane (``new_sq_im_q4``), with no net of more than 10 loads.
Alone, the verdict module meets the period with 177 ps and ``lgm_cmul``
with 6 ps from an input port.

``lgm_inv4`` meets the period with 211 ps. Its synthesis took 66 minutes on
two cores at a load average near 35. Its figure used to be set by one
register of the slot enable, which drove 134 pins of the delay RAMs through
one ``INVx1`` (-2,810 ps), and then by the negation of the adjugate's
off-diagonal entries between the normalizer of block A (``u_norm_a/y_o``)
and the first multiplier stage of the gain product ``u_kg_x``, mapped as a
ripple of 15 OR gates and an XOR (-49 ps). Each delay RAM now registers its
own write enable, read enable and pointer enable. ``lgm_inv_kg`` now takes
the Hermitian block itself, swaps its diagonal in the wiring and negates the
two products with the off-diagonal entry in its sum stage, which gives the
same sums bit for bit and leaves no logic in front of the multipliers. In
that run the worst path started at the P0 diagonal port and ended in the
register of the largest diagonal in the condition estimate, the same path as
``lgm_inv_cond`` alone. The trace estimate has since replaced the largest
diagonal, so that path no longer exists. Every kept module meets the period
alone, the least being 100 ps (``lgm_cmul_p4``, from an input port into a
first-stage partial product). The unit had 1,365,787 cells in the run before the enable
change and has about 1.26 million since, and the cause of the drop has not
been traced.

The 8-chain ``lgm_gram`` meets the period with 215 ps. Its figure used to
be set by the stream-count mask, which a register per chain drove into
about 160 multiplier inputs, buffered by ABC as 16 buffers in series
(-470 ps). The streams outside the RU are now zeroed as the input lanes are
registered, so no mask reaches the multipliers, and the worst path runs from
the chain input register to a squared entry. Alone, ``lgm_cmul`` meets the
period with 6 ps from an input port.

Cells by build
--------------

The table below compares every unit at the small build (2 chains, 2
streams, 16 tones, 2 RUs, 16 tones per bank) with the same unit at full size.
A small-build row was measured with ``make -C syn small-<module>``, which
runs ``unit-<module>`` with the unit's small-build parameters into
``small/units`` of the build folder, and is taken only once the unit's
per-parameter trimming is in the RTL. Cells are counted after the floorplan
step, as in `Unit timing`_, except for ``lgm_inv4``, which is synthesized by
module at every size and counted, with its slack, before resizing. The
small-build columns come from the unit runs of `Small build`_, and the
full-size column repeats the table of `Full design`_.

.. list-table::
   :header-rows: 1

   * - Unit
     - Small build cells
     - Small build flops
     - Small build slack (ps)
     - Full size cells
   * - ``lgm_csr``
     - 18,351
     - 1,809
     - 197
     - 28,301
   * - ``lgm_seq``
     - 40,306
     - 6,755
     - 208
     - 57,860
   * - ``lgm_wbuf``
     - 14,965
     - 4,680
     - 923
     - 42,051
   * - ``lgm_ingest``
     - 33,340
     - 2,935
     - 243
     - 174,147
   * - ``lgm_gram``
     - 54,844
     - 5,954
     - 336
     - 557,706
   * - ``lgm_inv4``, by module
     - 126,117
     - 9,023
     - 444
     - 1,256,926
   * - ``lgm_eq``
     - 82,572
     - 4,508
     - 210
     - 455,373
   * - ``lgm_wgen``
     - 101,307
     - 7,430
     - 203
     - 1,567,329
   * - ``lgm_track``
     - 111,098
     - 7,114
     - 166
     - 591,541
   * - ``lgm_demap``
     - 108,051
     - 6,323
     - 206
     - 201,674

Run summary
-----------

The flow's own reports give the worst slack over all corners together. The
final report step therefore sources ``syn/corner_report.tcl``, which writes
``reports/asap7/<design>/base/6_corner_report.rpt`` with the routed and
unrouted signal nets and, for each corner, one line for each check with its
worst slack and total negative slack (``WC setup 52.1 0.0``). Setup takes
every maximum check and hold every minimum check, so recovery is counted in
setup and removal in hold, and the two lines cover the whole sign-off.
Recovery and removal, the checks of the clear and preset pins, also have
lines of their own, and their worst slack is ``NA`` in a design without
such pins. ``make -C syn table RUN=<folder>`` then prints one table for
every design run found under the work folder ``<folder>``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
   * - Nets routed and unrouted
     - ``6_corner_report.rpt``, signal nets with two or more pins, with or
       without wires
   * - Router DRC violations
     - ``logs/.../5_2_route.json``, after the last detailed routing iteration
   * - Worst slack and TNS of setup and hold, worst slack of recovery and
       removal, each at ``WC`` and ``BC``
     - ``6_corner_report.rpt``
   * - Standard cells, macros and area
     - ``logs/.../6_report.json``

A missing file or line fails the run in the table, as does a setup or hold
line without a path, and the script exits with an error. A run made before
the corner report was added has no ``6_corner_report.rpt``, and one made
before recovery and removal had lines of their own lacks those lines.
Rerun its final report step (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=... do-6_report`` in its work folder) to write the report
again.

Gate-level simulation
---------------------

``make netlist`` synthesizes ``lgm_top`` through the flow and simulates the
netlist, with the models in ``rtl/macros`` in place of the macros. Netlist
builds are mapped for area, because only their function is used, and they are
synthesized by module like ``lgm_inv4`` (see `Flow setup`_). Every unit, the
weight-generation stream pipe, the demapper output stage and the kept modules
of ``lgm_inv4`` keep their hierarchy, and the netlist holds one module for
each of their parameter sets. At the small size the 405 modules that slang
elaborates below ``lgm_top`` reduce to 45 in the netlist, and the four stream
pipes that ``lgm_wgen`` then built share one module. A netlist is synthesized once and is
used again by later runs until a file in ``rtl/lgm.f`` is newer than it. To
synthesize it again anyway, run ``make -C syn netlist-<size>``.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Check
   * - ``make netlist-reset``
     - ``small``: 2 chains, 2 streams, 16 tones, 2 RUs, 16 tones per bank
     - Icarus Verilog from X, with the ASAP7 cell models (``*RVT*.v`` and
       ``empty.v``). ``rst_ni`` is held low for 8 cycles and
       released. The testbench then reads the registers over APB, raises
       ``irq_o`` with a flush and clears it. Every TVALID, TREADY, TLAST,
       ``pready``, ``pslverr`` and ``irq_o`` must be known from the second
       reset cycle to the end of the run.
   * - ``make netlist-test``
     - ``NETLIST_SIZE``, by default ``small``
     - The top-level testbench in Verilator with the netlist in place of the
       RTL, on one model case (``NETLIST_CASE``, by default
       ``small/case/small_backpressure``, two recompute packets with the
       LLR sink 30 % ready and gaps in the sources). The cells are replaced
       by their Liberty functions, and each unit is compiled into a library
       of its own (see below).

Both targets use the one small netlist by default. To run a 2x2 case at
4,096 tones, set ``NETLIST_SIZE=e2e`` (2 chains, 2 streams, 4,096 tones,
1 RU) and ``NETLIST_CASE``, for example ``2x2/case/noise_zero``. The netlist
is wrapped in ``dv/netlist/lgm_top_netlist.sv``, which gives the testbench its
view of the block reset through a copy of the reset synchronizer. The wrapper stops
the build when the testbench size differs from the netlist size, which the
makefile defines at the head of its copy of the netlist
(``LGM_NETLIST_<size>``). The testbench's internal monitors of estimate jobs,
weight writes and equalized tones see no activity in a netlist run, so the
run checks the LLR and SINR streams and the counters only.

The makefile also gives every module of its netlist copy the suffix ``_gates``
(``lgm_seq_gates``, for example). The unit checkers are bound by module name
and connect to internal signals, so a kept unit under its RTL name would stop
the testbench build. Under the new names the binds find no module and are
skipped, while the checkers bound to ``lgm_top`` still watch the ports.

Verilator does not build the netlist with the cell models in useful time, so
``make netlist-test`` prepares it in two steps, in
``<build>/netlist/gates_<size>``:

#. The netlist is split into one file per module, and Yosys replaces every
   cell by its function from the ASAP7 RVT Liberty files at the typical
   corner (``read_liberty -ignore_miss_func``, ``flatten``,
   ``opt_clean -purge``, ``write_verilog -noattr``). The result holds plain
   assignments and one register for each flop. Two modules are converted at
   a time, because Yosys needs about 1 GB for every 10 MB of netlist it
   reads.
#. Each of the ten units is verilated and compiled on its own into a library
   (``verilator --lib-create``), two at a time. One Verilator process that
   read the whole converted netlist passed 6 GB in its first minute. The
   testbench build then compiles only the glue of ``lgm_top`` and a wrapper
   for each unit library. All of this C++ is compiled without optimization.

Both steps are run again only when the netlist is newer than their results.
The converted flops are ordinary registers, so they start from random values
in the same way as the flops of the RTL run (``--x-initial unique`` and
``+verilator+rand+reset+2``). This also holds inside the unit libraries,
because they use the simulation context of the testbench.

The small netlist was synthesized by module in 50 minutes at a peak of
2.4 GB (``make -C syn netlist-small NUM_CORES=2``) and holds 887,256 cells.
It was synthesized before the cancelled-pivot test of ``lgm_inv4`` was
added, which sits in the block path of 3 and 4 streams that the small build
does not have. It also predates the two-stage equalizer multiplies, the trace
estimate of the condition, the PIVOT_LIMIT reset of 2,048 and the P0
diagonals without the loading floor, which the small build does have, so the
netlist does not hold the logic of the RTL as it stands. The results below
are for that netlist.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Elapsed
   * - ``make netlist-reset``
     - pass: the 10 control outputs known in 606 checked cycles, 128
       register reads, a write held through the reset
     - 6 min 7 s, at a peak of 9.5 GB while Icarus compiles
   * - ``make netlist-test``
     - pass: 96 LLR beats and 4 SINR beats equal to the model, 78 register
       reads checked
     - 30 min from the netlist, 15 s of it in the case, at a peak of
       3.0 GB

Both were measured on a shared host with a load average of 17 to 30. The
step figures below come from two runs on an earlier netlist of the same
size, the first step from one and the others from the next, which found the
converted netlist in place.

.. list-table::
   :header-rows: 1

   * - Step of ``make netlist-test``
     - Elapsed
     - Peak memory
   * - Cells replaced by their functions (Yosys, two at a time)
     - 6 min 56 s
     - 2.1 GB
   * - Unit libraries (Verilator and C++, two at a time)
     - 38 min 29 s
     - 4.3 GB, at most 3.0 GB in one process (``lgm_inv4``)
   * - Testbench build
     - 1 min 13 s, and 2 min 20 s in a later run
     - 1.4 GB
   * - Case ``small/case/small_backpressure``
     - 20 s
     - 65 MB

An earlier build that read the netlist with the cell models
(``*RVT*.v``) into Verilator was still in Verilator's own passes after
55 minutes at 7.4 GB and was stopped.

The synthesis runs of the small build before the one above are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Furthest step
     - Elapsed
     - Peak memory
     - End
   * - ``small``, flat (``make -C syn netlist-small``)
     - generic optimization (coarse passes)
     - 57 min
     - not recorded
     - stopped
   * - ``small``, hierarchy kept (``make -C syn netlist-small``)
     - technology mapping (``techmap``) after the coarse passes
     - 31 min
     - 10.1 GB
     - stopped, host memory exhausted
   * - ``small``, by module (``make -C syn netlist-small``)
     - resource sharing (``share``) in the coarse passes
     - 6 min
     - 0.3 GB
     - stopped, to free the host for the ``lgm_inv4`` timing runs
   * - ``small``, by module (``make -C syn netlist-small``)
     - flop mapping after ``techmap``, before ABC
     - 32 min
     - 3.9 GB
     - stopped before ABC
   * - ``small``, by module, two cores
       (``make -C syn netlist-small NUM_CORES=2``)
     - ABC, one kept module after another
     - 58 min
     - 3.9 GB
     - ended in ABC with 69 of 70 kept modules mapped, no netlist written

The coarse passes took about 20 minutes with the hierarchy kept. The memory
then grew in ``techmap``, which turns every multiplier and adder into single
gates before ABC, and the run was stopped at 10.1 GB because the host had no
memory left for other runs. Keeping the hierarchy gives no reuse, because
slang names each module after its instance path, so each instance is mapped
on its own. The small build was also larger than its sizes suggest. The
inversion was then always 4x4, and ``lgm_wgen`` then built four stream pipes at any
stream count (it now builds one per stream), so the small build holds the same
``lgm_inv4`` whose unit synthesis did not finish in 90 minutes.

Synthesis by module removes that repetition. ``lgm_inv4`` alone, synthesized
by module, took 24 minutes and 0.55 GB, so the small build is expected to
need far less than the 10.1 GB of the run above. The second by-module run of
the small build finished ``techmap`` at 3.9 GB, but it was stopped before ABC.
The third reached ABC after 41 minutes, on a host with a load average of 12 to
18, and its memory stayed at 3.9 GB. ABC mapped 69 of its 70 kept modules in
the next 17 minutes, and the run ended in ABC on ``lgm_wgen`` after 58
minutes without writing a netlist.
