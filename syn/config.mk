# Loge-MMSE OpenROAD flow configuration
export PLATFORM            = asap7
export DESIGN_NAME         = lgm_top
export DESIGN_NICKNAME     = lgm_top_$(LGM_BUILD)

LGM_ROOT                  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES       = $(shell sed 's|^|$(LGM_ROOT)/|' $(LGM_ROOT)/rtl/lgm.f)
export SDC_FILE            = $(LGM_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      :=

# Build sizes: synth is the full design, pnr stores 1,024 tones per bank
ifeq ($(LGM_BUILD),pnr)
export VERILOG_TOP_PARAMS  = WBUF_TONES 1024
else
export VERILOG_TOP_PARAMS  = WBUF_TONES 4096
endif

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
