# Loge-MMSE OpenROAD flow configuration
export PLATFORM            = asap7

LGM_ROOT                  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LGM_BUILD                 ?= top

# Unit sizes: full stream count, with fewer chains and a 64-tone weight store where
# a unit repeats the same stage per chain or per tone
LGM_PARAMS_lgm_csr         =
LGM_PARAMS_lgm_seq         =
LGM_PARAMS_lgm_wbuf        = WBUF_TONES 64
LGM_PARAMS_lgm_ingest      =
LGM_PARAMS_lgm_gram        = NUM_CHAINS 2 NUM_STREAMS 4
LGM_PARAMS_lgm_inv4        = NUM_STREAMS 4
LGM_PARAMS_lgm_wgen        = NUM_CHAINS 2 NUM_STREAMS 4
LGM_PARAMS_lgm_track       = NUM_CHAINS 2 NUM_STREAMS 4
LGM_PARAMS_lgm_eq          = NUM_CHAINS 2 NUM_STREAMS 4
LGM_PARAMS_lgm_demap       = NUM_STREAMS 4

# Inversion submodules timed alone, at their 24-bit width
LGM_PARAMS_lgm_inv_sub     =
LGM_PARAMS_lgm_inv_cancel  =
LGM_PARAMS_lgm_inv2        = W 24
LGM_PARAMS_lgm_recip       = IW 24 OW 24
LGM_PARAMS_lgm_inv2_det    = W 24
LGM_PARAMS_lgm_inv_kg_entry = W 24
LGM_PARAMS_lgm_inv_hp_part = W 24
LGM_PARAMS_lgm_inv_scale_entry = W 24
LGM_PARAMS_lgm_inv_norm    = N 8 WI 48 FI 46 W 24
LGM_PARAMS_lgm_inv_delay_ram = WIDTH 697 DEPTH 13

# Detector submodules timed alone, at their layout size
LGM_PARAMS_lgm_track_sum   = NUM_CHAINS 1 NUM_STREAMS 1
LGM_PARAMS_lgm_track_ref   = NUM_CHAINS 1 NUM_STREAMS 1
LGM_PARAMS_lgm_track_lane  = NUM_CHAINS 1 NUM_STREAMS 1
LGM_PARAMS_lgm_track_total = NUM_STREAMS 1
LGM_PARAMS_lgm_track_scale =
LGM_PARAMS_lgm_track_decide = NUM_CHAINS 1
LGM_PARAMS_lgm_track_derate =
LGM_PARAMS_lgm_track_residual =
LGM_PARAMS_lgm_track_cells =
LGM_PARAMS_lgm_track_cell_cut = NUM_STREAMS 4
LGM_PARAMS_lgm_track_cell_band = NUM_STREAMS 4

# Layout sizes, near or under the 40,000 cells that one layout run holds on this host
# Register file at full size
LGM_LAYOUT_lgm_csr         = $(LGM_PARAMS_lgm_csr)
# Small build, because the full sequencer holds 58,000 cells. Not laid out whole, because
# the small build holds 40,955 cells after synthesis, above one run.
LGM_LAYOUT_lgm_seq         = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 16 NUM_RUS 2 WBUF_TONES 16
# Parts of the small sequencer build, which hold all of its cells. Each takes unit ports, so
# it keeps the unit's input delay. The counts of the three context parts are each synthesized
# alone.
# Descriptor intake and checks, 4,524 cells
LGM_LAYOUT_lgm_seq_desc    = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 16 NUM_RUS 2 WBUF_TONES 16
# Data intake and its 512-tone FIFO, 8,745 cells and 24 register-file macros
LGM_LAYOUT_lgm_seq_data    =
# Role and bank binding with the bank control of lgm_seq_bank, 8,459 cells
LGM_LAYOUT_lgm_seq_bind    =
# Issue pipeline and RU lookup of the admitted tones, 5,873 cells
LGM_LAYOUT_lgm_seq_issue   = NUM_RUS 2
# Context slots, admission, credits, flush, events and status, 3,962 cells
LGM_LAYOUT_lgm_seq_ctx     =
# Descriptor and threshold snapshots of the four context slots, 4,889 cells
LGM_LAYOUT_lgm_seq_snap    =
# RU table snapshots of the four context slots, 6,892 cells
LGM_LAYOUT_lgm_seq_tables  =
# Store at 1,024 tones, 32 of the 128 macros
LGM_LAYOUT_lgm_wbuf        = WBUF_TONES 1024
# Small build, because the full unit holds 175,000 cells
LGM_LAYOUT_lgm_ingest      = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 16 NUM_RUS 2 WRITE_LATENCY 94
# One chain and one stream, because one chain with two streams holds 41,800 cells
LGM_LAYOUT_lgm_gram        = NUM_CHAINS 1 NUM_STREAMS 1
# One chain and one stream, with the stream pipe, a weight lane and the Q delay line
LGM_LAYOUT_lgm_wgen        = NUM_CHAINS 1 NUM_STREAMS 1
# One stream pipe at full size, fed from the inverse and Q delay line through an exponent add
LGM_LAYOUT_lgm_wgen_stream =
# One weight lane at full size, the real part over four streams
LGM_LAYOUT_lgm_wgen_lane   = NUM_STREAMS 4 PART 0
# Weight products and quantization at one chain and one stream, with the row shift of each
# stream
LGM_LAYOUT_lgm_wgen_weights = NUM_CHAINS 1 NUM_STREAMS 1
# Block A alone, not laid out, because the unit holds 129,600 cells by module at 2 streams
LGM_LAYOUT_lgm_inv4        = NUM_STREAMS 1
# Not laid out, because the unit holds 82,100 cells at one chain and one stream
LGM_LAYOUT_lgm_track       = NUM_CHAINS 1 NUM_STREAMS 1
# Not laid out whole, because the lane sums hold 53,800 cells at one chain and one stream
LGM_LAYOUT_lgm_track_sum   = $(LGM_PARAMS_lgm_track_sum)
# Input registers, job state, reference RAMs and detection registers of the lane sums,
# 19,700 cells, of which the reference RAMs are 4,096 flops. They take the unit's own ports,
# so the layout keeps the unit's input delay.
LGM_LAYOUT_lgm_track_ref   = $(LGM_PARAMS_lgm_track_ref)
# Lane products and chain trees of the lane sums, 14,900 cells, fed from registers of
# lgm_track_ref
LGM_LAYOUT_lgm_track_lane  = $(LGM_PARAMS_lgm_track_lane)
# Stream trees, job and cell sums and the active-sample count of the lane sums, 19,200 cells
LGM_LAYOUT_lgm_track_total = $(LGM_PARAMS_lgm_track_total)
# Not laid out, because the unit holds 43,300 cells at one chain and one stream
LGM_LAYOUT_lgm_eq          = NUM_CHAINS 1 NUM_STREAMS 1
# Not laid out, because the unit holds 60,800 cells at one stream
LGM_LAYOUT_lgm_demap       = NUM_STREAMS 1

# Sub-units, each fed from registers of its unit
# The inversion modules that take a context select, a unit port, the slot enable or RAM read
# data keep the unit's input delay: lgm_inv2_det, lgm_inv_kg_entry, lgm_inv_hp_part,
# lgm_inv_norm, lgm_inv_delay_ram and lgm_inv_cond.
LGM_SUBUNITS               = lgm_track_lane lgm_track_scale lgm_track_decide lgm_track_derate \
                             lgm_track_residual lgm_track_cell_cut lgm_track_cell_band \
                             lgm_eq_stream lgm_eq_chain \
                             lgm_demap_metric lgm_demap_llr \
                             lgm_wgen_lane lgm_recip lgm_inv_scale_entry lgm_inv_sub lgm_inv_cancel
# Inversion modules at the 24 bits of the inversion path, which also stand for their 16-bit
# copies in the condition estimate
# Not laid out whole, because the 2x2 inverse held 35,040 cells flat
LGM_LAYOUT_lgm_inv2        = W 24
# lgm_inv2 up to the reciprocal operand, its largest part, 11,896 cells
LGM_LAYOUT_lgm_inv2_det    = $(LGM_PARAMS_lgm_inv2_det)
# Reciprocal of lgm_inv2 at the 24 bits of the inversion path, 4,977 cells
LGM_LAYOUT_lgm_recip       = $(LGM_PARAMS_lgm_recip)
# Not laid out whole, because the gain product holds 142,724 cells by module
LGM_LAYOUT_lgm_inv_kg      = W 24
# One of the four repeated entries of lgm_inv_kg at full width, 25,497 cells
LGM_LAYOUT_lgm_inv_kg_entry = $(LGM_PARAMS_lgm_inv_kg_entry)
# Not laid out whole, because the Hermitian product holds 107,155 cells by module
LGM_LAYOUT_lgm_inv_hp      = W 24
# One of the four repeated parts of lgm_inv_hp at full width, 16,952 cells
LGM_LAYOUT_lgm_inv_hp_part = $(LGM_PARAMS_lgm_inv_hp_part)
# Not laid out whole, because the block scaling holds 72,591 cells by module
LGM_LAYOUT_lgm_inv_scale   = W 24
# One of the repeated entries of lgm_inv_scale and lgm_inv2 at full width, 7,967 cells
LGM_LAYOUT_lgm_inv_scale_entry = $(LGM_PARAMS_lgm_inv_scale_entry)
# Normalizer of lgm_inv_kg and lgm_inv_scale, the largest of its sets, 5,382 cells
LGM_LAYOUT_lgm_inv_norm    = $(LGM_PARAMS_lgm_inv_norm)
# Block difference at full width, 8,477 cells
LGM_LAYOUT_lgm_inv_sub     = W 24
# Cancelled pivot test at full width, 1,221 cells
LGM_LAYOUT_lgm_inv_cancel  = W 24
# Short RAM of the block path, the widest, 16 register-file macros and 36 cells
LGM_LAYOUT_lgm_inv_delay_ram = $(LGM_PARAMS_lgm_inv_delay_ram)
# Condition estimate of one stream, on block A0 alone, the smallest build, 22,047 cells
LGM_LAYOUT_lgm_inv_cond    = NUM_STREAMS 1
# Not laid out, because the verdict holds 45,600 cells at one chain
LGM_LAYOUT_lgm_track_verdict = NUM_CHAINS 1
# Energy scaling of the verdict, stages 1 to 8 and the reciprocal, 29,800 cells
LGM_LAYOUT_lgm_track_scale = $(LGM_PARAMS_lgm_track_scale)
# Window tests and correction of the verdict over one chain, 15,700 cells
LGM_LAYOUT_lgm_track_decide = $(LGM_PARAMS_lgm_track_decide)
# Derate of the verdict at full size, one chain per cycle through one reciprocal
LGM_LAYOUT_lgm_track_derate = $(LGM_PARAMS_lgm_track_derate)
# Residual test of the verdict at full size, over every chain's noise
LGM_LAYOUT_lgm_track_residual = $(LGM_PARAMS_lgm_track_residual)
# Not laid out whole, because at four streams it synthesized to 93,754 cells and at one
# stream to 86,641, with its four band lanes side by side at every build
LGM_LAYOUT_lgm_track_cells = NUM_STREAMS 1
# Common cut, job cuts, the limit times the reference energy, and the stage enables and
# stream picks of the band lanes, at four streams, 6,596 cells
LGM_LAYOUT_lgm_track_cell_cut = $(LGM_PARAMS_lgm_track_cell_cut)
# One band lane of the cell test at four streams, 21,970 cells
LGM_LAYOUT_lgm_track_cell_band = $(LGM_PARAMS_lgm_track_cell_band)
# Stream lane over two chains, so that the add tree over the chains is kept
LGM_LAYOUT_lgm_eq_stream   = NUM_CHAINS 2
# Rotation and whitening of one chain
LGM_LAYOUT_lgm_eq_chain    =
# Not laid out, because the stream demapper holds 42,700 cells
LGM_LAYOUT_lgm_demap_stream =
# Positions, folds and metrics of one stream, stages 1 to 7
LGM_LAYOUT_lgm_demap_metric =
# Scaled LLRs of one axis, stages 8 and 9
LGM_LAYOUT_lgm_demap_llr   =
# SINR summary at four streams, fed from the unit's soft reset and SINR ready ports
LGM_LAYOUT_lgm_demap_summary = NUM_STREAMS 4

# Netlist simulation sizes of lgm_top, as CFG_small and CFG_e2e in the top makefile
LGM_NETLIST_small          = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 16 NUM_RUS 2 WBUF_TONES 16
LGM_NETLIST_e2e            = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 4096 NUM_RUS 1 WBUF_TONES 4096

# Build sizes: top is the glue of the full design, layout is one unit at its layout size
ifeq ($(LGM_BUILD),unit)
export DESIGN_NAME         = $(LGM_UNIT)
export DESIGN_NICKNAME     = $(LGM_UNIT)
export VERILOG_TOP_PARAMS  = $(LGM_PARAMS_$(LGM_UNIT))
else ifeq ($(LGM_BUILD),layout)
export DESIGN_NAME         = $(LGM_UNIT)
export DESIGN_NICKNAME     = $(LGM_UNIT)_layout
export VERILOG_TOP_PARAMS  = $(LGM_LAYOUT_$(LGM_UNIT))
else ifeq ($(LGM_BUILD),part)
# One kept module of a by-module synthesis, timed alone from its parent's netlist
export DESIGN_NAME         = $(LGM_UNIT)
export DESIGN_NICKNAME     = $(LGM_PARENT).$(LGM_UNIT)
export SYNTH_NETLIST_FILES = $(LGM_PARENT_NETLIST)
else ifeq ($(LGM_BUILD),netlist)
export DESIGN_NAME         = lgm_top
export DESIGN_NICKNAME     = lgm_top_$(LGM_SIZE)
export VERILOG_TOP_PARAMS  = $(LGM_NETLIST_$(LGM_SIZE))
# Map for area, which takes a fraction of the time, because the netlist is only simulated
export ABC_AREA            = 1
# Synthesize by module as for lgm_inv4, with every unit and the repeated pipes kept
export SYNTH_HIERARCHICAL  = 1
export SYNTH_CANONICALIZE_TCL = $(LGM_ROOT)/syn/dedup.tcl
export LGM_KEEP_MODULES    = lgm_csr lgm_seq lgm_wbuf lgm_ingest lgm_gram lgm_inv4 lgm_wgen \
                             lgm_wgen_stream lgm_track lgm_eq lgm_demap lgm_demap_out \
                             $(LGM_KEEP_lgm_inv4)
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
else
# Glue of lgm_top, linked with the unit timing models
export DESIGN_NAME         = lgm_top
export DESIGN_NICKNAME     = lgm_top_glue
# Full size by default, or a netlist size such as small (LGM_SIZE)
export VERILOG_TOP_PARAMS  = $(LGM_NETLIST_$(LGM_SIZE))
export SYNTH_BLACKBOXES    = lgm_csr lgm_seq lgm_wbuf lgm_ingest lgm_gram lgm_inv4 lgm_wgen \
                             lgm_track lgm_eq lgm_demap
export SYNTH_CANONICALIZE_TCL = $(LGM_ROOT)/syn/glue.tcl
endif

export VERILOG_FILES       = $(addprefix $(LGM_ROOT)/,$(shell cat $(LGM_ROOT)/rtl/lgm.f))
# Clock tree insertion delay expected at the unit's flops, in ps, for the port delays
export LGM_CLOCK_INSERTION ?= 150

export SDC_FILE            = $(LGM_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE     :=

# RAM macros behind lgm_ram_1p and lgm_ram_1r1w
LGM_MACROS                 = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
                             fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach macro,$(LGM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(LGM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Sign off setup and hold at both corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Report setup and hold by corner after the final report
export POST_FINAL_REPORT_TCL = $(LGM_ROOT)/syn/corner_report.tcl

# Synthesize a unit by module where syn/keep.mk gives it a keep list
include $(LGM_ROOT)/syn/keep.mk
ifeq ($(LGM_BUILD),unit)
# Repair the data paths of a unit run before placement, the reset release left out
export FOOTPRINT_TCL       = $(LGM_ROOT)/syn/floorplan_repair.tcl
ifneq ($(LGM_KEEP_$(LGM_UNIT)),)
export SYNTH_HIERARCHICAL  = 1
export SYNTH_CANONICALIZE_TCL = $(LGM_ROOT)/syn/dedup.tcl
export LGM_KEEP_MODULES    = $(LGM_KEEP_$(LGM_UNIT))
# Keep only the modules named above
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
endif
endif

export MACRO_PLACE_HALO    = 2 2
ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_wbuf)
export MACRO_PLACEMENT_TCL = $(LGM_ROOT)/syn/macro_grid.tcl
# Timing-driven global placement stalled in its first repair of the spread store, so the
# placer runs on wirelength and timing is repaired after placement.
export GPL_TIMING_DRIVEN   = 0
# Fit the core to the macro grid of syn/macro_grid.tcl with a margin for the port pins
export DIE_AREA            = 0 0 430 386
export CORE_AREA           = 5 5 425 381
# Refer the ports to 800 ps, where the first layout's register tree ended at BC (537 to 792 ps)
# and began at WC (780 to 1,086 ps), because the flow repairs hold at both corners
export LGM_CLOCK_INSERTION = 800
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_ingest)
# Place the 7,939 port pins on every track instead of every second one, which halves the
# perimeter they need to about 380 um, so the core is sized by its cells. Every build holds
# the same ports, and a die sized for the pins at the default spacing (210 um square) took
# the router to 18.9 GB.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 35
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_gram)
# Place the 4,007 port pins on every track, because a core sized by its cells at 35 % left
# them 381 um of perimeter against the 385 um they need at every second track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 35
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_seq_desc)
# Place the 3,313 port pins on every track and size the core at 15 %, because a core sized by
# its cells at 40 % would leave them about 140 um of perimeter against the 318 um they need at
# every second track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 15
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_seq_bind)
# Place the 5,479 port pins, most of them the context slots, on every track and size the core
# at 12 %, because a core sized by its cells at 40 % would leave them about 190 um of perimeter
# against the 526 um they need at every second track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 12
# The context slots, estimate pointer and flush state come from registers of lgm_seq_ctx and
# the snapshots from registers of lgm_seq_snap and lgm_seq_tables. The estimate pointer fans
# into the bank commands through most of the cycle, which the unit's 30 % input share left
# 12.9 ps short at WC.
export LGM_REGISTERED_INPUTS = ctx_i* snap_i* est_ptr_i* flush_busy_i
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_track_total)
# The control and soft reset come from registers of lgm_track_ref and the column sums from
# registers of lgm_track_lane. Only the reset is a unit port.
export LGM_REGISTERED_INPUTS = ref_total_* lane_total_*
export CORE_UTILIZATION    = 40
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_track_cell_cut)
# Place the 2,202 port pins, most of them the cell sums, on every track, because a core sized
# by its cells would leave them 189 um of perimeter against the 211 um they need at every second
# track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 40
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_seq_issue)
# Place the 2,814 port pins on every track, because a core sized by its cells at 40 % would
# leave them about 206 um of perimeter against the 270 um they need at every second track.
# The core is placed at 30 %, because at 40 % two pins at the die edge were routed too close
# to the clock net (two M5 spacing violations).
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 30
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_seq_ctx)
# Place the 1,844 port pins on every track, because a core sized by its cells at 40 % would
# leave them about 135 um of perimeter against the 177 um they need at every second track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 40
# The snapshot fields come from registers of lgm_seq_snap and lgm_seq_tables
export LGM_REGISTERED_INPUTS = snap_view*
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_seq_snap)
# Place the 1,796 port pins on every track, because a core sized by its cells at 40 % would
# leave them about 183 um of perimeter, barely above the 172 um they need at every second track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 40
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_seq_tables)
# Place the 2,564 port pins on every track, because a core sized by its cells at 40 % would
# leave them about 219 um of perimeter against the 246 um they need at every second track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 40
else ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_csr)
# Leave the register file room to route, because at 40 % detailed routing still held 1,433
# violations after two optimization passes
export CORE_UTILIZATION    = 30
else
export CORE_UTILIZATION    = 40
endif
ifneq ($(filter layoutlgm_inv_delay_ram layoutlgm_seq_data,$(LGM_BUILD)$(LGM_UNIT)),)
# The write data ports of the RAM macros need about 40 ps of hold delay each, and the buffers
# outnumber the 20 % of the instances that repair allows by default (RSZ-0060 in the first
# runs of lgm_inv_delay_ram and lgm_seq_data).
export LGM_HOLD_BUFFER_PERCENT = 100
# Leave the hold buffers room beside the macro pins, where detailed placement could not put
# 1,274 of them at 44 % utilization
export CORE_UTILIZATION    = 25
endif
ifeq ($(LGM_BUILD)$(LGM_UNIT),layoutlgm_inv_kg_entry)
# Repair setup 30 ps past zero, because the input-to-multiplier paths repaired to zero ended at
# -5.7 ps at WC once routed
export SETUP_SLACK_MARGIN  = 30
endif
ifneq ($(filter layoutlgm_seq_ctx layoutlgm_seq_snap layoutlgm_seq_tables,$(LGM_BUILD)$(LGM_UNIT)),)
# Most flops of the three context parts load from a port. In the first run of the context part,
# which then held the snapshots, their hold buffers outnumbered the 20 % of the instances that
# repair allows by default (RSZ-0060).
export LGM_HOLD_BUFFER_PERCENT = 100
endif
export GDS_ALLOW_EMPTY     = fake.*
export PLACE_DENSITY       = 0.55

# Refer the port delays to the built clock tree and repair timing after it
# Hold is repaired 40 ps past zero, because the repair works on estimated wires, and registered
# outputs at the early end of the tree repaired to 20 ps ended at -13.9, -1.1 and -0.7 ps at BC
# once routed.
ifeq ($(LGM_BUILD),layout)
export SKIP_CTS_REPAIR_TIMING = 1
ifneq ($(filter lgm_track_ref lgm_track_lane lgm_track_total lgm_ingest,$(LGM_UNIT)),)
# The registered outputs of the detector sums and of ingest, repaired to 40 ps, ended at
# -3.2 ps and -9.9 ps at BC. The three parts of the sums keep the margin of the whole.
export HOLD_SLACK_MARGIN   = 60
else
export HOLD_SLACK_MARGIN   = 40
endif
export POST_CTS_TCL        = $(LGM_ROOT)/syn/cts_ports.tcl
# Give a sub-unit's inputs the delay of a register and a wire, 188 ps
ifneq ($(filter $(LGM_UNIT),$(LGM_SUBUNITS)),)
export LGM_INPUT_PERCENT   = 10
endif
endif

# Cap the detailed router's threads, which sets its memory
ifneq ($(LGM_ROUTE_THREADS),)
export PRE_DETAIL_ROUTE_TCL = $(LGM_ROOT)/syn/route_threads.tcl
endif
