UNIT ?= btn_disp
UNIT_Z ?= 64
UNIT_BUILD ?= 1
UNIT_RTL ?= $(abspath $(dir $(DESIGN_CONFIG))../../rtl)

unit_files.btn_disp = btn_pkg.sv btn_disp.sv
unit_files.btn_rob = btn_pkg.sv btn_ram_1r1w.sv btn_rob_free.sv btn_rob_out.sv \
                     btn_rob_unload.sv btn_rob.sv
unit_files.btn_ctab = btn_pkg.sv btn_ram_1p.sv btn_ctab_commit.sv btn_ctab_bank.sv btn_ctab.sv
unit_files.btn_csr = btn_pkg.sv btn_csr.sv

# Product sizes are the parameter defaults. RX2 is the default build because
# it adds the choice between the two streams.
unit_params.btn_disp = -G Z=$(UNIT_Z) -G BUILD=$(UNIT_BUILD)
unit_params.btn_rob = -G Z=$(UNIT_Z) -G BUILD=$(UNIT_BUILD)
unit_params.btn_ctab = -G Z=$(UNIT_Z)
unit_params.btn_csr = -G Z=$(UNIT_Z) -G BUILD=$(UNIT_BUILD)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_z$(UNIT_Z)

export VERILOG_FILES = $(addprefix $(UNIT_RTL)/,$(unit_files.$(UNIT)))
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = $(unit_params.$(UNIT))
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE =

# The RAM wrappers are black boxes, which bbox.py turns into Liberty cells
# with the read access and setup time of the platform's fakeram7 macros.
export SYNTH_BLACKBOXES = btn_ram_1r1w btn_ram_1p

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Placement is only a cross-check for units without RAMs. The load bus gives
# btn_disp more pins than this die holds, so it needs a DIE_AREA of about
# 340 um square.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
