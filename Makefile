# Loge-MMSE build targets

PYTHON    ?= python3
BUILD     ?= build
export TMPDIR ?= /tmp

# Shipped builds: name and top parameters
CFG_full  := -GNUM_CHAINS=8 -GNUM_STREAMS=4 -GMAX_TONES=4096 -GNUM_RUS=16 -GWBUF_TONES=4096
CFG_small := -GNUM_CHAINS=2 -GNUM_STREAMS=2 -GMAX_TONES=16 -GNUM_RUS=2 -GWBUF_TONES=16
CFG_e2e   := -GNUM_CHAINS=2 -GNUM_STREAMS=2 -GMAX_TONES=4096 -GNUM_RUS=1 -GWBUF_TONES=4096
CFG_pnr   := -GNUM_CHAINS=8 -GNUM_STREAMS=4 -GMAX_TONES=4096 -GNUM_RUS=16 -GWBUF_TONES=1024
CFG_odd3  := -GNUM_CHAINS=4 -GNUM_STREAMS=3 -GMAX_TONES=32 -GNUM_RUS=4 -GWBUF_TONES=32
CFG_odd1  := -GNUM_CHAINS=3 -GNUM_STREAMS=1 -GMAX_TONES=16 -GNUM_RUS=2 -GWBUF_TONES=16
CFG_one   := -GNUM_CHAINS=1 -GNUM_STREAMS=1 -GMAX_TONES=16 -GNUM_RUS=2 -GWBUF_TONES=16
CFG_wide2 := -GNUM_CHAINS=8 -GNUM_STREAMS=2 -GMAX_TONES=32 -GNUM_RUS=4 -GWBUF_TONES=32
CONFIGS   := full small e2e pnr odd3 odd1 one wide2

# A build that lgm_top must refuse: more streams than chains
CFG_bad   := -GNUM_CHAINS=2 -GNUM_STREAMS=4 -GMAX_TONES=16 -GNUM_RUS=2 -GWBUF_TONES=16
BAD_MSG   := NUM_STREAMS must not exceed NUM_CHAINS

RTL_F     := rtl/lgm.f
SIM_F     := rtl/macros.f

.PHONY: all lint elab test formal coverage mutants widths accuracy latency recovery regress synth pnr units clean \
        netlist netlist-reset netlist-test

all: lint elab test

# Expand each build's parameters in make, because a shell loop variable cannot name a make
# variable. Every build is linted before the target fails, and the bad build must fail
# with its message.
lint:
	@status=0; \
	$(foreach cfg,$(CONFIGS),echo "lint: verilator $(cfg)"; \
	  verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(SIM_F) -f $(RTL_F) --top-module lgm_top \
	    $(CFG_$(cfg)) || status=1;) \
	$(foreach cfg,$(CONFIGS),echo "lint: slang $(cfg)"; \
	  slang -q --top lgm_top -f $(SIM_F) -f $(RTL_F) $(subst -G,-G ,$(CFG_$(cfg))) || status=1;) \
	echo "lint: verible format"; \
	verible-verilog-format --verify --inplace $$(grep -h '\.sv$$' $(SIM_F) $(RTL_F)) || status=1; \
	echo "lint: verilator bad, expect a refusal"; \
	out=$$(verilator --lint-only -f $(SIM_F) -f $(RTL_F) --top-module lgm_top $(CFG_bad) 2>&1) \
	  && { echo "lint: verilator took the bad build"; status=1; }; \
	echo "$$out" | grep -q "$(BAD_MSG)" \
	  || { echo "lint: verilator gave no message for the bad build"; status=1; }; \
	echo "lint: slang bad, expect a refusal"; \
	out=$$(slang -q --top lgm_top -f $(SIM_F) -f $(RTL_F) $(subst -G,-G ,$(CFG_bad)) 2>&1) \
	  && { echo "lint: slang took the bad build"; status=1; }; \
	echo "$$out" | grep -q "$(BAD_MSG)" \
	  || { echo "lint: slang gave no message for the bad build"; status=1; }; \
	exit $$status

# Name each build's parameters in make, as for lint
elab:
	@set -e; mkdir -p $(BUILD)/elab; \
	$(foreach cfg,full small one wide2,echo "elab: yosys $(cfg)"; \
	  yosys -q -l $(BUILD)/elab/$(cfg).log \
	    -p "read_slang --top lgm_top -f $(SIM_F) -f $(RTL_F) $(subst -G,-G ,$(CFG_$(cfg))); tcl syn/elab.tcl";)

SUITES    ?=

# Compile the simulation builds through ccache when it is installed, with its cache kept
# under the build folder so that it lasts from one run to the next
test coverage mutants: export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
test coverage mutants: export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) $(SUITES)

coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD)/cov

# Prove the properties, then run them as assertions in the sequencer and back-end unit tests
formal:
	@status=0; \
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal || status=1; \
	$(PYTHON) dv/formal/run_props_sim.py --build $(BUILD)/formal/sim || status=1; \
	exit $$status

MUTANT_ARGS ?=

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants $(MUTANT_ARGS)

widths:
	$(PYTHON) dv/model/widths.py

# Measure accuracy on 20,000 channels: 25 bins of 800 tones
accuracy:
	$(PYTHON) dv/model/gen_cases.py --only acc_ --accuracy-tones 800 --out $(BUILD)/accuracy/cases
	$(PYTHON) dv/tb/run.py --build $(BUILD)/accuracy --build-jobs 2 --jobs 2 --cases $(BUILD)/accuracy/cases \
	  --only '8x4/case/acc_*'
	$(PYTHON) dv/model/accuracy.py --cases $(BUILD)/accuracy/cases --dumps $(BUILD)/accuracy/dumps

latency:
	$(PYTHON) dv/tb/run.py --build $(BUILD)/latency --build-jobs 2 --jobs 2 --only 8x4/latency

# Cycles from the next packet's start to its first estimate beat taken, after every malformed case
recovery:
	$(PYTHON) dv/tb/recovery.py --build $(BUILD)/recovery --build-jobs 2 --jobs 2

# Run random seeds beyond those of CI, at least two of every profile, each on its profile's build
SEEDS     ?= random_mixed_policies_2 random_mixed_policies_3 random_long_delay_2 random_long_delay_3 \
             random_mixed_rus_2 random_mixed_rus_3 random_backpressure_2 random_backpressure_3 \
             random_wide_packets_1 random_wide_packets_2 random_framing_errors_2 random_framing_errors_3 \
             random_corners_1 random_corners_2 random_handovers_1 random_handovers_2 random_handovers_3 \
             random_handovers_6 random_saturation_2 random_saturation_3 random_aborted_builds_2 \
             random_aborted_builds_3 random_tag_leave_8x4_2 random_tag_leave_8x4_3 random_data_stall_8x4_2 \
             random_data_stall_8x4_3 random_ld_faults_2 random_ld_faults_3 random_tag_reuse_2 \
             random_tag_reuse_3 random_data_stall_2 random_data_stall_3 random_small_2 random_small_3 \
             random_tag_leave_small_3 random_tag_leave_small_4 random_data_stall_small_2 \
             random_data_stall_small_3 random_odd3_2 random_odd3_3 random_odd1_2 random_odd1_3 random_one_2 \
             random_one_3 random_wide2_2 random_wide2_3

regress:
	$(PYTHON) dv/tb/run.py --build $(BUILD)/regress --build-jobs 2 --jobs 2 --no-cases --only '*/random/*' \
	  --random $(SEEDS)

synth pnr units:
	$(MAKE) -C syn $@ BUILD=$(abspath $(BUILD))/syn

# Gate-level runs of lgm_top through the flow's synthesis
FLOW_HOME   ?= /opt/orfs/flow
STDCELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_DIR := $(abspath $(BUILD))/netlist
NETLIST_SYN := $(abspath $(BUILD))/syn/netlist/results/asap7
NETLIST_RTL := $(shell cat $(RTL_F))

netlist: netlist-reset netlist-test

# Synthesize a netlist build once, and again only when the RTL is newer
$(NETLIST_SYN)/lgm_top_%/base/1_2_yosys.v: $(NETLIST_RTL)
	$(MAKE) -C syn netlist-$* BUILD=$(abspath $(BUILD))/syn

# Leave reset from X in Icarus at the small size
netlist-reset: $(NETLIST_SYN)/lgm_top_small/base/1_2_yosys.v
	mkdir -p $(NETLIST_DIR)/reset
	iverilog -g2012 -o $(NETLIST_DIR)/reset/sim -s lgm_netlist_reset_tb \
	  $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v \
	  $$(cat $(SIM_F)) rtl/lgm_pkg.sv rtl/csr/lgm_regs_pkg.sv $< dv/netlist/lgm_netlist_reset_tb.sv
	vvp -n $(NETLIST_DIR)/reset/sim | tee $(NETLIST_DIR)/reset/sim.log
	@grep -q "netlist_reset: PASS" $(NETLIST_DIR)/reset/sim.log

# Run one top-level case on the netlist of the case's size
NETLIST_SIZE  ?= small
NETLIST_CASE  ?= small/case/small_backpressure
NETLIST_LIBS  := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/*RVT_TT*.lib*)
NETLIST_UNITS := wgen demap track gram eq seq ingest wbuf csr inv4
NETLIST_GATES  = $(NETLIST_DIR)/gates_$(NETLIST_SIZE)

# Replace every cell by its Liberty function in Yosys, one module at a time, because
# Verilator needs hours and more than 7 GB for close to a million cell instances, and
# Yosys needs about 1 GB for every 10 MB of netlist it reads. Every design module gets
# the suffix _gates, because the unit checkers are bound by module name and would reach
# for internal signals the netlist does not have.
$(NETLIST_DIR)/gates_%/gates.done: $(NETLIST_SYN)/lgm_top_%/base/1_2_yosys.v
	rm -rf $(NETLIST_DIR)/cells_$* $(@D)
	mkdir -p $(NETLIST_DIR)/cells_$* $(@D)
	awk '/^module /{close(f); f = "$(NETLIST_DIR)/cells_$*/" substr($$2, 1, index($$2, "(") - 1)} \
	  f && !/^\(\*/{print > f}' $<
	ls $(NETLIST_DIR)/cells_$* | xargs -P 2 -I{} yosys -q -l $(@D)/{}.log \
	  -p "read_liberty -ignore_miss_func $(NETLIST_LIBS); read_verilog $(NETLIST_DIR)/cells_$*/{}; \
	      hierarchy -top {}; flatten; opt_clean -purge; write_verilog -noattr $(@D)/{}_gates.v"
	sed -i -e 's/^module \(lgm_[a-z0-9_]*\)/module \1_gates/' -e 's/^\( *\)\(lgm_[a-z0-9_]*\) /\1\2_gates /' \
	  $(@D)/*.v
	sed -i -e '1i `define LGM_NETLIST' -e '1i `define LGM_NETLIST_$*' $(@D)/lgm_top_gates.v
	touch $@

# Verilate and compile each unit into a library of its own, two at a time, because one
# Verilator process needs more than 6 GB just to read the whole converted netlist. The
# testbench build then sees only the glue of lgm_top and a wrapper for each unit.
# Verilator is run without --build, because it would hold its memory through the C++
# compile. The C++ is compiled without optimization, because the default -Os on the
# gates takes hours and the case runs only a few thousand cycles.
$(NETLIST_DIR)/gates_%/units.done: $(NETLIST_DIR)/gates_%/gates.done
	echo $(NETLIST_UNITS) | tr ' ' '\n' | xargs -P 2 -I{} sh -c \
	  'echo "netlist: verilate lgm_{}_gates"; \
	   { verilator --cc --lib-create lgm_{}_gates --top-module lgm_{}_gates \
	       --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	       -Werror-USERERROR -Werror-USERFATAL \
	       --Mdir $(@D)/lib_{} -y $(@D) $$(cat $(SIM_F)) $(@D)/lgm_{}_gates.v && \
	     MAKEFLAGS= make -C $(@D)/lib_{} -f Vlgm_{}_gates.mk OPT_FAST=-O0 OPT_SLOW=-O0; } \
	   > $(@D)/lib_{}.log 2>&1 || { echo "netlist: lgm_{}_gates FAILED, see $(@D)/lib_{}.log"; exit 1; }'
	touch $@

.PRECIOUS: $(NETLIST_DIR)/gates_%/gates.done $(NETLIST_DIR)/gates_%/units.done

netlist-test: $(NETLIST_GATES)/units.done
	mkdir -p $(NETLIST_DIR)/test
	{ cat $(SIM_F); grep '_pkg.sv$$' $(RTL_F); echo rtl/common/lgm_rst_sync.sv; \
	  echo $(NETLIST_GATES)/lgm_top_gates.v; \
	  $(foreach unit,$(NETLIST_UNITS),echo $(NETLIST_GATES)/lib_$(unit)/lgm_$(unit)_gates.sv \
	    $(NETLIST_GATES)/lib_$(unit)/liblgm_$(unit)_gates.a;) \
	  echo dv/netlist/lgm_top_netlist.sv; } | tr ' ' '\n' > $(NETLIST_DIR)/test/netlist.f
	MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0" \
	  $(PYTHON) dv/tb/run.py --build $(NETLIST_DIR)/test/tb --file-list $(NETLIST_DIR)/test/netlist.f \
	  --only '$(NETLIST_CASE)' --jobs 1 --build-jobs 2 | tee $(NETLIST_DIR)/test/run.log
	@grep -q "^PASS  $(NETLIST_CASE) " $(NETLIST_DIR)/test/run.log

clean:
	rm -rf $(BUILD)
