CORE_Z ?= 16
CORE_SLOTS ?= 4
CORE_TOP ?= btn_core
CORE_RTL ?= $(abspath $(dir $(DESIGN_CONFIG))../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = $(CORE_TOP)
export DESIGN_NICKNAME = $(CORE_TOP)_z$(CORE_Z)_s$(CORE_SLOTS)

export VERILOG_FILES = $(CORE_RTL)/btn_pkg.sv \
                       $(CORE_RTL)/btn_core_pkg.sv \
                       $(CORE_RTL)/btn_ram_1p.sv \
                       $(CORE_RTL)/btn_cnu.sv \
                       $(CORE_RTL)/btn_core_map.sv \
                       $(CORE_RTL)/btn_core_app.sv \
                       $(CORE_RTL)/btn_core_unload.sv \
                       $(CORE_RTL)/btn_core.sv
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -G Z=$(CORE_Z) $(if $(filter btn_core,$(CORE_TOP)),-G SLOTS=$(CORE_SLOTS))
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# The RAM wrapper has no macro mapping yet, so the check-message banks are
# synthesized as flops. Their clock-to-output then stands in for the macro's.
export SYNTH_MEMORY_MAX_BITS = 262144

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
