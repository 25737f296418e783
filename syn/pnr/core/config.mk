PNR_Z ?= 16
PNR_RTL ?= $(abspath $(dir $(DESIGN_CONFIG))../../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = btn_core
export DESIGN_NICKNAME = btn_core_z$(PNR_Z)

export VERILOG_FILES = $(addprefix $(PNR_RTL)/,$(shell cat $(PNR_RTL)/btn_core.f))
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -G Z=$(PNR_Z) -G SLOTS=4
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE =

# Check-message banks
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
