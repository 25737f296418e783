TOP_BUILD ?= trx
TOP_Z ?= 64
TOP_CORES ?= 8
TOP_RTL ?= $(abspath $(dir $(DESIGN_CONFIG))../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = btn_$(TOP_BUILD)
export DESIGN_NICKNAME = btn_$(TOP_BUILD)_z$(TOP_Z)

export VERILOG_FILES = $(addprefix $(TOP_RTL)/,$(shell cat $(TOP_RTL)/btn_$(TOP_BUILD).f))
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -G Z=$(TOP_Z) -G NUM_CORES=$(TOP_CORES) --unroll-limit=1000000
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE =

# One area pass in ABC, as in the core run
export ABC_AREA = 1

# The cores are timed on their own, and the top reads the timing model that
# the core run writes.
export SYNTH_BLACKBOXES = btn_core

# LLR buffer and ROB (fakeregfile), code tables (fakeram7)
MACROS = fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
