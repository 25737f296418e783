PNR_BUILD ?= trx
PNR_Z ?= 16
PNR_CORES ?= 2
PNR_RTL ?= $(abspath $(dir $(DESIGN_CONFIG))../../../rtl)

# PNR_UNIT names one unit of the top for a run of its own, with the
# parameters that the top gives it
unit_params.btn_lbuf = -G Z=$(PNR_Z) -G NUM_PORTS=$(if $(filter rx2,$(PNR_BUILD)),2,1)

export PLATFORM = asap7
ifeq ($(PNR_UNIT),)
export DESIGN_NAME = btn_$(PNR_BUILD)
export DESIGN_NICKNAME = btn_$(PNR_BUILD)_z$(PNR_Z)_c$(PNR_CORES)$(PNR_SUFFIX)
TOP_PARAMS = -G Z=$(PNR_Z) -G NUM_CORES=$(PNR_CORES)
else
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)_$(PNR_BUILD)_z$(PNR_Z)
TOP_PARAMS = $(unit_params.$(PNR_UNIT))
endif

export VERILOG_FILES = $(addprefix $(PNR_RTL)/,$(shell cat $(PNR_RTL)/btn_$(PNR_BUILD).f))
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = $(TOP_PARAMS) --unroll-limit=1000000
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

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
