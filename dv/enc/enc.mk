ENC_DV := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ENC_ROOT := $(abspath $(ENC_DV)/../..)

ENC_BUILD ?= $(ENC_ROOT)/build/enctb
ENC_VEC ?= $(ENC_BUILD)/vec
ENC_ZS ?= 16 64
ENC_SETS ?= rates match errors reset stall full paced
ENC_SEED ?= 1
VERILATOR ?= verilator
PYTHON ?= python3

ENC_RTL := $(addprefix $(ENC_ROOT)/rtl/,btn_pkg.sv btn_enc_pkg.sv macros/btn_macro_1r1w_model.sv macros/fakeregfile_64x64.sv \
	macros/fakeregfile_128x64.sv btn_ram_1r1w.sv \
	btn_mcs_lookup.sv btn_enc_in.sv btn_enc_acc.sv btn_enc_par.sv btn_enc_out.sv btn_enc.sv)
ENC_SVA := $(addprefix $(ENC_ROOT)/dv/formal/,btn_enc_record.sv btn_enc_sva.sv btn_enc_bind.sv)
ENC_DEPS := $(ENC_RTL) $(ENC_SVA) $(ENC_DV)/btn_enc_tb.sv
ENC_JOBS ?= 3
# The hot code is compiled at -O1 instead of Verilator's -Os, which compiles
# faster and runs no slower
ENC_OPT ?= -O1
ENC_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -j $(ENC_JOBS) --top-module btn_enc_tb \
	-MAKEFLAGS OPT_FAST=$(ENC_OPT) --output-split-cfuncs 1000
ENC_RUN_FLAGS := +seed=$(ENC_SEED) +verilator+rand+reset+2 +verilator+seed+$(ENC_SEED)

# The builds at each Z listed in ENC_COVERAGE carry coverage, and each of
# their runs writes its set's .dat beside its log. The duplex build stays
# plain, because it is a second TRX build at Z = 16 and the top-level runs
# already cover that design. The coverage builds leave the C++ files
# ungrouped, as the mutant rows do, so that a mutant baseline at the same Z
# compiles from the cache.
ENC_COVERAGE ?=
enc_cov = $(if $(filter $(1),$(ENC_COVERAGE)),--coverage-line --coverage-user --output-groups 0)
ENC_LOGS := $(foreach z,$(ENC_ZS),$(foreach t,$(ENC_SETS),$(ENC_BUILD)/z$(z)/$(t).log))

# The duplex run puts the whole TRX build at rate 3/4 with both directions
# at full load on one bank.
ENC_DUPLEX_FRAMES ?= 300
ENC_DUPLEX_DIR := $(ENC_BUILD)/duplex_z16
ENC_DUPLEX_VEC := $(ENC_VEC)/seed$(ENC_SEED)/duplex_z16/duplex.vec
ENC_DUPLEX_LOG := $(ENC_DUPLEX_DIR)/duplex.log
ENC_DUPLEX_DEPS := $(ENC_ROOT)/rtl/btn_trx.f $(wildcard $(ENC_ROOT)/rtl/*.sv $(ENC_ROOT)/rtl/macros/*.sv) \
	$(ENC_DV)/btn_trx_duplex_tb.sv

# VECTORS
define ENC_VECTORS
$(ENC_VEC)/seed$(ENC_SEED)/z$(1)/stamp: $(ENC_DV)/gen_vectors.py $(wildcard $(ENC_ROOT)/dv/model/btn_model/*.py)
	$(PYTHON) $(ENC_DV)/gen_vectors.py --z $(1) --seed $(ENC_SEED) --out $(ENC_VEC)/seed$(ENC_SEED)/z$(1)
	touch $$@
endef
$(foreach z,$(ENC_ZS),$(eval $(call ENC_VECTORS,$(z))))

$(ENC_DUPLEX_VEC): $(ENC_DV)/gen_vectors.py $(wildcard $(ENC_ROOT)/dv/model/btn_model/*.py)
	$(PYTHON) $(ENC_DV)/gen_vectors.py --z 16 --seed $(ENC_SEED) --sets --duplex $(ENC_DUPLEX_FRAMES) \
		--out $(@D)

# BUILDS
# A failed build leaves no Venc, so its runs still leave logs that count as failed.
# Sources are named from the top of the tree, so that the file names in the
# assertion messages, and with them the C++ of a mutant row, do not depend on
# the copy of the tree.
enc_local = $(patsubst $(ENC_ROOT)/%,%,$(1))
define ENC_MODEL
$(ENC_BUILD)/z$(1)/build.stamp: $(ENC_DEPS) $(ENC_BUILD)/z$(1)/flags
	@mkdir -p $$(@D)
	@rm -f $$(@D)/Venc
	@echo "verilator encoder Z=$(1)"
	@-cd $(ENC_ROOT) && $(VERILATOR) $(ENC_VFLAGS) $(call enc_cov,$(1)) -GZ=$(1) -Mdir $$(@D) -o Venc \
		$(call enc_local,$(ENC_DEPS)) > $$(@D)/build.log 2>&1 \
		|| tail -n 40 $$(@D)/build.log
	@touch $$@
endef
$(foreach z,$(ENC_ZS),$(eval $(call ENC_MODEL,$(z))))

$(ENC_DUPLEX_DIR)/build.stamp: $(ENC_DUPLEX_DEPS)
	@mkdir -p $(@D)
	@rm -f $(@D)/Vduplex
	@echo "verilator TRX duplex Z=16"
	@-cd $(ENC_ROOT) && $(VERILATOR) $(ENC_VFLAGS:btn_enc_tb=btn_trx_duplex_tb) -GZ=16 -Mdir $(@D) \
		-o Vduplex -F rtl/btn_trx.f dv/enc/btn_trx_duplex_tb.sv > $(@D)/build.log 2>&1 \
		|| tail -n 40 $(@D)/build.log
	@touch $@

# The flags file changes only when coverage is switched, and then forces a rebuild
$(ENC_BUILD)/%/flags: enc-flags-force
	@mkdir -p $(@D)
	@echo '$(call enc_cov,$(*:z%=%))' | cmp -s - $@ || echo '$(call enc_cov,$(*:z%=%))' > $@

# RUNS
define ENC_RUN
$(ENC_BUILD)/z$(1)/$(2).log: $(ENC_BUILD)/z$(1)/build.stamp $(ENC_VEC)/seed$(ENC_SEED)/z$(1)/stamp
	@rm -f $$(@D)/$(2).dat
	@if [ -x $$(@D)/Venc ]; then \
		$$(@D)/Venc +vectors=$(ENC_VEC)/seed$(ENC_SEED)/z$(1)/$(2).vec $(ENC_RUN_FLAGS) \
			+verilator+coverage+file+$$(@D)/$(2).dat > $$@ 2>&1; \
		echo "exit $$$$?" >> $$@; \
	else \
		echo "no simulation model, see $$(@D)/build.log" > $$@; \
	fi
endef
$(foreach z,$(ENC_ZS),$(foreach t,$(ENC_SETS),$(eval $(call ENC_RUN,$(z),$(t)))))

$(ENC_DUPLEX_LOG): $(ENC_DUPLEX_DIR)/build.stamp $(ENC_DUPLEX_VEC)
	@if [ -x $(@D)/Vduplex ]; then \
		$(@D)/Vduplex +vectors=$(ENC_DUPLEX_VEC) $(ENC_RUN_FLAGS) > $@ 2>&1; \
		echo "exit $$?" >> $@; \
	else \
		echo "no simulation model, see $(@D)/build.log" > $@; \
	fi

.PHONY: enc-vectors enc-build enc-test enc-flags-force $(ENC_LOGS) $(ENC_DUPLEX_LOG)

enc-vectors: $(foreach z,$(ENC_ZS),$(ENC_VEC)/seed$(ENC_SEED)/z$(z)/stamp)

enc-build: $(foreach z,$(ENC_ZS),$(ENC_BUILD)/z$(z)/build.stamp)
	@for z in $(ENC_ZS); do test -x $(ENC_BUILD)/z$$z/Venc || { echo "no model for Z=$$z"; exit 1; }; done

# ENC_DUPLEX= leaves the duplex run out, for the mutant rows
ENC_DUPLEX ?= 1
ENC_TEST_LOGS := $(ENC_LOGS) $(if $(ENC_DUPLEX),$(ENC_DUPLEX_LOG))

enc-test: $(ENC_TEST_LOGS)
	@pass=0; fail=0; \
	for log in $(ENC_TEST_LOGS); do \
		grep -h '^enc \|^trx \|^  ' $$log; \
		if grep -q '^RESULT PASS' $$log && grep -q '^exit 0$$' $$log; then \
			pass=$$((pass + 1)); \
		else \
			fail=$$((fail + 1)); echo "FAILED $$log"; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
