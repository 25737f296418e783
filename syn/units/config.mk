UNIT ?= btn_disp
UNIT_Z ?= 64
UNIT_BUILD ?= 1
UNIT_RTL ?= $(abspath $(dir $(DESIGN_CONFIG))../../rtl)

unit_files.btn_disp = btn_pkg.sv btn_disp.sv
unit_files.btn_rob = btn_pkg.sv macros/btn_macro_1r1w_model.sv macros/fakeregfile_64x64.sv \
                     macros/fakeregfile_128x64.sv btn_ram_1r1w.sv btn_rob_free.sv btn_rob_out.sv \
                     btn_rob_unload.sv btn_rob.sv
unit_files.btn_ctab = btn_pkg.sv macros/btn_macro_1p_model.sv macros/fakeram7_64x256.sv \
                      btn_ram_1p.sv btn_ctab_commit.sv btn_ctab_bank.sv btn_ctab_mask.sv btn_ctab.sv
unit_files.btn_gov = btn_pkg.sv btn_gov.sv
unit_files.btn_ing = btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv
unit_files.btn_lbuf = btn_pkg.sv macros/btn_macro_1r1w_model.sv macros/fakeregfile_64x64.sv \
                      macros/fakeregfile_128x64.sv btn_ram_1r1w.sv btn_lbuf_fifo.sv btn_lbuf.sv
unit_files.btn_csr = btn_pkg.sv btn_csr.sv
unit_files.btn_stat = btn_pkg.sv macros/btn_macro_1r1w_model.sv macros/fakeregfile_64x64.sv \
                      macros/fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv
unit_files.btn_enc = btn_pkg.sv btn_enc_pkg.sv macros/btn_macro_1r1w_model.sv macros/fakeregfile_64x64.sv \
                     macros/fakeregfile_128x64.sv btn_ram_1r1w.sv btn_mcs_lookup.sv btn_enc_in.sv \
                     btn_enc_acc.sv btn_enc_par.sv btn_enc_out.sv btn_enc.sv

# Product sizes are the parameter defaults. RX2 is the default build because
# it adds the choice between the two streams.
unit_params.btn_disp = -G Z=$(UNIT_Z) -G BUILD=$(UNIT_BUILD)
unit_params.btn_rob = -G Z=$(UNIT_Z) -G BUILD=$(UNIT_BUILD)
unit_params.btn_ctab = -G Z=$(UNIT_Z)
unit_params.btn_gov =
unit_params.btn_ing = -G Z=$(UNIT_Z) -G LANES=$(shell expr $(if $(filter 1,$(UNIT_BUILD)),4,8) \* $(UNIT_Z))
unit_params.btn_lbuf = -G Z=$(UNIT_Z) -G NUM_PORTS=$(if $(filter 1,$(UNIT_BUILD)),2,1)
unit_params.btn_csr = -G Z=$(UNIT_Z) -G BUILD=$(UNIT_BUILD)
unit_params.btn_stat = -G BUILD=$(UNIT_BUILD)
unit_params.btn_enc = -G Z=$(UNIT_Z) -G NUM_CODES=8

# The top runs give the parameters of each unit instance instead.
UNIT_PARAMS ?= $(unit_params.$(UNIT))

# The parity pipeline of btn_enc (eight stages of 640 bits at Z = 64) is read
# as one 5,120-bit array. Its limit is raised to keep these registers in flops.
ifeq ($(UNIT),btn_enc)
export SYNTH_MEMORY_MAX_BITS = 5120
endif

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_z$(UNIT_Z)

export VERILOG_FILES = $(addprefix $(UNIT_RTL)/,$(unit_files.$(UNIT)))
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = $(UNIT_PARAMS)
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE =

MACROS = fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Placement is only a cross-check. The load bus gives
# btn_disp more pins than this die holds, so it needs a DIE_AREA of about
# 340 um square.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
