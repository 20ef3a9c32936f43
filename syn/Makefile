# Loge-MMSE synthesis and layout through the OpenROAD flow

BUILD     ?= $(CURDIR)/../build/syn
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
UNITS     ?= lgm_csr lgm_seq lgm_wbuf lgm_ingest lgm_gram lgm_inv4 lgm_wgen lgm_track lgm_eq lgm_demap
# Layouts of pnr, with lgm_inv4, lgm_wgen, lgm_track, lgm_eq and lgm_demap as sub-units, and
# lgm_seq as its parts
LAYOUTS   ?= lgm_csr lgm_seq_desc lgm_seq_data lgm_seq_bind lgm_seq_issue lgm_seq_ctx lgm_seq_snap \
             lgm_seq_tables lgm_wbuf lgm_ingest lgm_gram lgm_inv2_det lgm_recip lgm_inv_kg_entry \
             lgm_inv_hp_part lgm_inv_scale_entry lgm_inv_norm lgm_inv_sub lgm_inv_cancel \
             lgm_inv_delay_ram lgm_inv_cond lgm_wgen_stream lgm_wgen_lane lgm_wgen_weights \
             lgm_track_ref lgm_track_lane lgm_track_total lgm_track_scale lgm_track_decide \
             lgm_track_derate lgm_track_residual lgm_track_cell_cut lgm_track_cell_band \
             lgm_eq_stream lgm_eq_chain lgm_demap_metric lgm_demap_llr lgm_demap_summary

FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk NUM_CORES=$(NUM_CORES)

.PHONY: synth pnr units table parts small full-top small-top full-models small-models full-link \
        small-link

# Unit parameters of lgm_top at its defaults
# WRITE_LATENCY is BgWriteLatency of lgm_top, from the latencies in the packages.
LGM_FULL_lgm_csr    =
LGM_FULL_lgm_seq    =
LGM_FULL_lgm_wbuf   = WBUF_TONES 4096
LGM_FULL_lgm_ingest = WRITE_LATENCY 94
LGM_FULL_lgm_gram   = NUM_CHAINS 8 NUM_STREAMS 4
LGM_FULL_lgm_inv4   = NUM_STREAMS 4
LGM_FULL_lgm_wgen   = NUM_CHAINS 8 NUM_STREAMS 4
LGM_FULL_lgm_track  = NUM_CHAINS 8 NUM_STREAMS 4
LGM_FULL_lgm_eq     = NUM_CHAINS 8 NUM_STREAMS 4
LGM_FULL_lgm_demap  = NUM_STREAMS 4

# Unit parameters of lgm_top at the small build
LGM_SMALL_lgm_csr    = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 16 NUM_RUS 2 WBUF_TONES 16
LGM_SMALL_lgm_seq    = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 16 NUM_RUS 2 WBUF_TONES 16
LGM_SMALL_lgm_wbuf   = WBUF_TONES 16
LGM_SMALL_lgm_ingest = NUM_CHAINS 2 NUM_STREAMS 2 MAX_TONES 16 NUM_RUS 2 WRITE_LATENCY 94
LGM_SMALL_lgm_gram   = NUM_CHAINS 2 NUM_STREAMS 2
LGM_SMALL_lgm_inv4   = NUM_STREAMS 2
LGM_SMALL_lgm_wgen   = NUM_CHAINS 2 NUM_STREAMS 2
LGM_SMALL_lgm_track  = NUM_CHAINS 2 NUM_STREAMS 2
LGM_SMALL_lgm_eq     = NUM_CHAINS 2 NUM_STREAMS 2
LGM_SMALL_lgm_demap  = NUM_STREAMS 2

# Build the full design bottom-up: every unit alone at its size in lgm_top, then the glue
# of lgm_top with the units as black boxes, then the whole design timed from unit models
FULL = $(BUILD)/full

synth:
	@failed=""; for unit in $(UNITS); do \
	  echo "synth: $$unit"; \
	  $(MAKE) --no-print-directory full-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: flow failed for$$failed"; exit 1; fi
	$(MAKE) --no-print-directory full-top
	$(MAKE) --no-print-directory full-link

# Count the cells of every unit at the small build
small:
	@failed=""; for unit in $(UNITS); do \
	  echo "small: $$unit"; \
	  $(MAKE) --no-print-directory small-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "small: flow failed for$$failed"; exit 1; fi

# Lay out every unit or sub-unit alone, one run at a time, because the whole design is too
# large for one run
pnr:
	@failed=""; for unit in $(LAYOUTS); do \
	  echo "pnr: $$unit"; \
	  $(MAKE) --no-print-directory layout-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: flow failed for$$failed"; exit 1; fi

# Lay out one unit alone, from a clean folder
layout-%:
	rm -rf $(foreach dir,logs objects reports results,$(BUILD)/layout/$(dir)/asap7/$*_layout)
	mkdir -p $(BUILD)/layout
	cd $(BUILD)/layout && $(FLOW) LGM_BUILD=layout LGM_UNIT=$* WORK_HOME=$(BUILD)/layout

# Time each unit alone through synthesis and floorplan
# A unit is rebuilt from scratch every time because the flow does not track the top parameters.
units:
	@failed=""; for unit in $(UNITS); do \
	  echo "units: $$unit"; \
	  $(MAKE) --no-print-directory unit-$$unit || failed="$$failed $$unit"; \
	done; \
	echo "units: summary in $(BUILD)/units/summary.txt"; \
	cat $(BUILD)/units/reports/asap7/*/base/lgm_unit_timing.txt | tee $(BUILD)/units/summary.txt; \
	if [ -n "$$failed" ]; then echo "units: flow failed for$$failed"; exit 1; fi

unit-%:
	mkdir -p $(BUILD)/units
	rm -rf $(foreach dir,logs objects reports results,$(BUILD)/units/$(dir)/asap7/$*)
	cd $(BUILD)/units && $(FLOW) LGM_BUILD=unit LGM_UNIT=$* WORK_HOME=$(BUILD)/units synth
	cd $(BUILD)/units && $(FLOW) LGM_BUILD=unit LGM_UNIT=$* WORK_HOME=$(BUILD)/units 2_1_floorplan
	cd $(BUILD)/units && $(FLOW) LGM_BUILD=unit LGM_UNIT=$* WORK_HOME=$(BUILD)/units \
	  RUN_SCRIPT=$(CURDIR)/report_unit.tcl RUN_LOG_NAME_STEM=2_9_unit_timing run

# Time a unit by module where syn/keep.mk gives it a keep list: one synthesis maps every
# parameter set once, then the whole unit and each kept module are timed alone from that
# netlist
# The floorplan step is left out, because its resizing cannot buffer the nets between
# kept modules before placement.
include $(CURDIR)/keep.mk
BY_MODULE = $(foreach unit,$(UNITS),$(if $(LGM_KEEP_$(unit)),$(unit)))

$(addprefix unit-,$(BY_MODULE)): unit-%:
	mkdir -p $(BUILD)/units
	rm -rf $(foreach dir,logs objects reports results,$(BUILD)/units/$(dir)/asap7/$**)
	cd $(BUILD)/units && $(FLOW) LGM_BUILD=unit LGM_UNIT=$* WORK_HOME=$(BUILD)/units synth
	$(MAKE) --no-print-directory parts-$*

# Synthesize one unit at full size
full-%:
	$(MAKE) --no-print-directory unit-$* BUILD=$(FULL) LGM_PARAMS_$*="$(LGM_FULL_$*)"

# Synthesize one unit at the small build
small-%:
	$(MAKE) --no-print-directory unit-$* BUILD=$(BUILD)/small LGM_PARAMS_$*="$(LGM_SMALL_$*)"

# Synthesize the glue of lgm_top, every unit a black box, at full size or at the small build
# The flow stops at the netlist, because OpenROAD has no LEF view of a unit.
GLUE_NETLIST = $(BUILD)/$(1)/top/results/asap7/lgm_top_glue/base/1_2_yosys.v

full-top small-top: %-top:
	rm -rf $(foreach dir,logs objects reports results,$(BUILD)/$*/top/$(dir)/asap7/lgm_top_glue)
	mkdir -p $(BUILD)/$*/top
	cd $(BUILD)/$*/top && $(FLOW) LGM_BUILD=top LGM_SIZE=$* WORK_HOME=$(BUILD)/$*/top \
	  $(call GLUE_NETLIST,$*)

# Extract a timing model of every unit at the slow corner from the unit's own netlist
full-models small-models: %-models: $(foreach unit,$(UNITS),$(BUILD)/%/models/$(unit).lib)

MODEL = mkdir -p $(@D) && LGM_LIBS="$(LIBS_WC)" LGM_NETLIST=$< LGM_UNIT=$* LGM_MODEL=$@ \
  LGM_SDC=$(CURDIR)/constraint.sdc LGM_CLOCK_INSERTION=150 \
  sta -no_init -no_splash -exit $(CURDIR)/unit_model.tcl

$(BUILD)/full/models/%.lib: $(BUILD)/full/units/results/asap7/%/base/1_2_yosys.v \
  $(CURDIR)/unit_model.tcl $(CURDIR)/constraint.sdc
	$(MODEL)

$(BUILD)/small/models/%.lib: $(BUILD)/small/units/results/asap7/%/base/1_2_yosys.v \
  $(CURDIR)/unit_model.tcl $(CURDIR)/constraint.sdc
	$(MODEL)

# Link lgm_top from its glue and the unit models and time setup, hold, recovery and removal
# at the slow corner
# A unit's internal paths keep the slack of its own run, which the summary takes with its
# cells, flops and macros.
LINK_SECTIONS = "Worst setup paths, one" "Worst setup paths from unit" "Worst hold paths, one" \
  "Worst hold paths from unit" "Reset paths from the synchronizer, setup and recovery" \
  "Reset paths from the synchronizer, hold and removal" "Worst setup path," \
  "Worst setup path from unit" "Worst hold path," "Worst hold path from unit" \
  "Worst recovery path from the synchronizer" "Worst removal path from the synchronizer" \
  "Reset path to s_axis_chest_tready" "Reset path to s_axis_data_tready" "Reset path to pready" \
  "Reset path to pslverr" "Reset path to s_axis_desc_tready"

full-link small-link: %-link: %-models
	LGM_LIBS="$(LIBS_WC) $(foreach unit,$(UNITS),$(BUILD)/$*/models/$(unit).lib)" \
	  LGM_NETLIST=$(call GLUE_NETLIST,$*) LGM_UNITS="$(UNITS)" LGM_UNIT_RUNS=$(BUILD)/$*/units \
	  LGM_SDC=$(CURDIR)/constraint.sdc LGM_CLOCK_INSERTION=150 \
	  LGM_REPORT=$(BUILD)/$*/lgm_top_timing.rpt LGM_SUMMARY=$(BUILD)/$*/lgm_top_timing.txt \
	  sta -no_init -no_splash -exit $(CURDIR)/link_top.tcl
	@for section in $(LINK_SECTIONS); do \
	  grep -q "^$$section" $(BUILD)/$*/lgm_top_timing.rpt || \
	    { echo "$@: no section $$section in the report"; exit 1; }; \
	done
	@setup=$$(grep -c "wns_ps -\?[0-9]" $(BUILD)/$*/lgm_top_timing.txt); \
	  hold=$$(grep -c "whs_ps -\?[0-9]" $(BUILD)/$*/lgm_top_timing.txt); \
	  test $$setup -eq $$(($(words $(UNITS)) + 4)) -a $$hold -eq 4 || \
	    { echo "$@: summary incomplete"; exit 1; }
	cat $(BUILD)/$*/lgm_top_timing.txt

# Time the whole unit and each kept module alone from the unit's netlist, before resizing
LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
LIBS_WC     = $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_2*.lib.gz)) \
              $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(foreach macro,fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
                fakeregfile_32x46,$(LIB_DIR)/$(macro).lib)

parts-%:
	$(MAKE) --no-print-directory parts NETLIST=$(BUILD)/units/results/asap7/$*/base/1_2_yosys.v \
	  SUMMARY=$(BUILD)/units/$*_parts.txt

# Time every module of a by-module netlist alone, the top included, or only PARTS
parts:
	parts="$(PARTS)"; test -n "$$parts" || parts="$$(sed -n 's/^module \([a-z0-9_]*\)(.*/\1/p' $(NETLIST))"; \
	LGM_LIBS="$(LIBS_WC)" LGM_NETLIST="$(NETLIST)" LGM_SDC=$(CURDIR)/constraint.sdc \
	  LGM_CLOCK_INSERTION=150 LGM_SUMMARY=$(SUMMARY) LGM_PARTS="$$parts" \
	  sta -no_init -no_splash -exit $(CURDIR)/time_parts.tcl && \
	test $$(grep -c "wns_ps -\?[0-9]" $(SUMMARY)) -eq $$(echo $$parts | wc -w)

# Synthesize lgm_top at a netlist simulation size, small or e2e
netlist-%:
	rm -rf $(foreach dir,logs objects reports results,$(BUILD)/netlist/$(dir)/asap7/lgm_top_$*)
	mkdir -p $(BUILD)/netlist
	cd $(BUILD)/netlist && $(FLOW) LGM_BUILD=netlist LGM_SIZE=$* WORK_HOME=$(BUILD)/netlist synth

# Summarize a finished run, for example RUN=$(BUILD)/layout
table:
	@test -n "$(RUN)" || { echo "table: set RUN to the work folder of a run"; exit 1; }
	python3 $(CURDIR)/flow_table.py $(RUN)

# Check that a finished layout still stands for the RTL: synthesize the module's layout
# build again and compare its netlist with the run's, source attributes left out, for
# example RUN=$(BUILD)/layout
SAME_NETLIST = results/asap7/$*_layout/base/1_2_yosys.v
SAME_STRIP   = sed -E -e '/^ *\(\* .* \*\)$$/d' -e 's/\(\* [^*]* \*\) *//g' -e '/^\/\* Generated/d'

same-%:
	@test -n "$(RUN)" || { echo "same: set RUN to the work folder of a layout run"; exit 1; }
	rm -rf $(foreach dir,logs objects reports results,$(BUILD)/same/$(dir)/asap7/$*_layout)
	mkdir -p $(BUILD)/same
	cd $(BUILD)/same && $(FLOW) LGM_BUILD=layout LGM_UNIT=$* WORK_HOME=$(BUILD)/same synth
	$(SAME_STRIP) $(RUN)/$(SAME_NETLIST) > $(BUILD)/same/$*_run.v
	$(SAME_STRIP) $(BUILD)/same/$(SAME_NETLIST) > $(BUILD)/same/$*_rtl.v
	@cmp -s $(BUILD)/same/$*_run.v $(BUILD)/same/$*_rtl.v \
	  && echo "same: $* netlist of $(RUN) matches the RTL" \
	  || { echo "same: $* netlist of $(RUN) differs from the RTL"; exit 1; }
