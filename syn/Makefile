# Loge-MMSE synthesis and layout through the OpenROAD flow

BUILD     ?= $(CURDIR)/../build/syn
FLOW_HOME ?= /opt/orfs/flow
NPROC     := $(shell nproc)

.PHONY: synth pnr

synth:
	mkdir -p $(BUILD)/synth
	cd $(BUILD)/synth && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/config.mk LGM_BUILD=synth NUM_CORES=$(NPROC) \
	  WORK_HOME=$(BUILD)/synth synth
	cd $(BUILD)/synth && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/config.mk LGM_BUILD=synth NUM_CORES=$(NPROC) \
	  WORK_HOME=$(BUILD)/synth floorplan

pnr:
	mkdir -p $(BUILD)/pnr
	cd $(BUILD)/pnr && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/config.mk LGM_BUILD=pnr NUM_CORES=$(NPROC) \
	  WORK_HOME=$(BUILD)/pnr
