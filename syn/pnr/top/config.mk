PNR_BUILD ?= trx
PNR_Z ?= 16
PNR_CORES ?= 2
PNR_RTL ?= $(abspath $(dir $(DESIGN_CONFIG))../../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = btn_$(PNR_BUILD)
export DESIGN_NICKNAME = btn_$(PNR_BUILD)_z$(PNR_Z)_c$(PNR_CORES)$(PNR_SUFFIX)

export VERILOG_FILES = $(addprefix $(PNR_RTL)/,$(shell cat $(PNR_RTL)/btn_$(PNR_BUILD).f))
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -G Z=$(PNR_Z) -G NUM_CORES=$(PNR_CORES) --unroll-limit=1000000
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE =

# PNR_BLACKBOX = btn_core leaves the cores out, for the run of the rest of
# the top
export SYNTH_BLACKBOXES = $(PNR_BLACKBOX)

# LLR buffer and ROB (fakeregfile), code tables and check messages (fakeram7)
MACROS = fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The cores as macros, from the abstract that the core run writes. They stay
# out of ADDITIONAL_LIBS, which has one view per cell, and join each corner.
ifneq ($(PNR_CORE_RESULTS),)
export ADDITIONAL_LEFS += $(PNR_CORE_RESULTS)/btn_core.lef
CORE_WC_LIB = $(PNR_CORE_RESULTS)/btn_core_WC.lib
CORE_BC_LIB = $(PNR_CORE_RESULTS)/btn_core_BC.lib
endif

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(CORE_WC_LIB)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(CORE_BC_LIB)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
