CORE_DV := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CORE_ROOT := $(abspath $(CORE_DV)/../..)

CORE_BUILD ?= $(CORE_ROOT)/build/coretb
CORE_VEC ?= $(CORE_BUILD)/vec
CORE_ZS ?= 16 64
CORE_SLOTS ?= 4 2
CORE_SETS ?= rates match limit corner special reset random clamp turn queue
CORE_SEED ?= 1
VERILATOR ?= verilator
PYTHON ?= python3

CORE_RTL_F := $(CORE_ROOT)/rtl/btn_core.f
CORE_DEPS := $(CORE_RTL_F) $(wildcard $(CORE_ROOT)/rtl/*.sv $(CORE_ROOT)/rtl/macros/*.sv) $(CORE_DV)/btn_core_tb.sv
CORE_JOBS ?= 0
# The hot code is compiled at -O1 instead of Verilator's -Os, which compiles
# faster and runs no slower
CORE_OPT ?= -O1
CORE_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -j $(CORE_JOBS) --top-module btn_core_tb \
	-MAKEFLAGS OPT_FAST=$(CORE_OPT) --output-split-cfuncs 1000
CORE_RUN_FLAGS := +seed=$(CORE_SEED) +verilator+rand+reset+2 +verilator+seed+$(CORE_SEED)

# The builds at each Z listed in CORE_COVERAGE carry coverage, and each of
# their runs writes its set's .dat beside its log. They leave the C++ files
# ungrouped, as the mutant rows do, so that a mutant baseline of the same
# configuration compiles from the cache.
CORE_COVERAGE ?=
core_cov = $(if $(filter $(1),$(CORE_COVERAGE)),--coverage-line --coverage-user --output-groups 0)

CORE_CONFIGS := $(foreach z,$(CORE_ZS),$(foreach s,$(CORE_SLOTS),z$(z)_s$(s)))
CORE_LOGS := $(foreach c,$(CORE_CONFIGS),$(foreach t,$(CORE_SETS),$(CORE_BUILD)/$(c)/$(t).log))

# VECTORS
define CORE_VECTORS
$(CORE_VEC)/seed$(CORE_SEED)/z$(1)/stamp: $(CORE_DV)/gen_vectors.py $(wildcard $(CORE_ROOT)/dv/model/btn_model/*.py)
	$(PYTHON) $(CORE_DV)/gen_vectors.py --z $(1) --seed $(CORE_SEED) --out $(CORE_VEC)/seed$(CORE_SEED)/z$(1)
	touch $$@
endef
$(foreach z,$(CORE_ZS),$(eval $(call CORE_VECTORS,$(z))))

# BUILDS
# A failed build leaves no Vcore, so its runs still leave logs that count as failed.
# Sources are named from the top of the tree, so that the file names in the
# assertion messages, and with them the C++ of a mutant row, do not depend on
# the copy of the tree.
define CORE_MODEL
$(CORE_BUILD)/z$(1)_s$(2)/build.stamp: $(CORE_DEPS) $(CORE_BUILD)/z$(1)_s$(2)/flags
	@mkdir -p $$(@D)
	@rm -f $$(@D)/Vcore
	@echo "verilator Z=$(1) SLOTS=$(2)"
	@-cd $(CORE_ROOT) && $(VERILATOR) $(CORE_VFLAGS) $(call core_cov,$(1)) -GZ=$(1) -GSLOTS=$(2) \
		-Mdir $$(@D) -o Vcore -F rtl/btn_core.f dv/core/btn_core_tb.sv > $$(@D)/build.log 2>&1 \
		|| tail -n 40 $$(@D)/build.log
	@touch $$@
endef
$(foreach z,$(CORE_ZS),$(foreach s,$(CORE_SLOTS),$(eval $(call CORE_MODEL,$(z),$(s)))))

# The flags file changes only when coverage is switched, and then forces a rebuild
core_stem_z = $(patsubst z%,%,$(word 1,$(subst _, ,$*)))
$(CORE_BUILD)/%/flags: core-flags-force
	@mkdir -p $(@D)
	@echo '$(call core_cov,$(core_stem_z))' | cmp -s - $@ || echo '$(call core_cov,$(core_stem_z))' > $@

# RUNS
define CORE_RUN
$(CORE_BUILD)/z$(1)_s$(2)/$(3).log: $(CORE_BUILD)/z$(1)_s$(2)/build.stamp $(CORE_VEC)/seed$(CORE_SEED)/z$(1)/stamp
	@rm -f $$(@D)/$(3).dat
	@if [ -x $$(@D)/Vcore ]; then \
		$$(@D)/Vcore +vectors=$(CORE_VEC)/seed$(CORE_SEED)/z$(1)/$(3).vec $(CORE_RUN_FLAGS) \
			+verilator+coverage+file+$$(@D)/$(3).dat > $$@ 2>&1; \
		echo "exit $$$$?" >> $$@; \
	else \
		echo "no simulation model, see $$(@D)/build.log" > $$@; \
	fi
endef
$(foreach z,$(CORE_ZS),$(foreach s,$(CORE_SLOTS),$(foreach t,$(CORE_SETS),\
	$(eval $(call CORE_RUN,$(z),$(s),$(t))))))

.PHONY: core-vectors core-build core-test core-flags-force $(CORE_LOGS)

core-vectors: $(foreach z,$(CORE_ZS),$(CORE_VEC)/seed$(CORE_SEED)/z$(z)/stamp)

core-build: $(foreach c,$(CORE_CONFIGS),$(CORE_BUILD)/$(c)/build.stamp)
	@for c in $(CORE_CONFIGS); do test -x $(CORE_BUILD)/$$c/Vcore || { echo "no model for $$c"; exit 1; }; done

core-test: $(CORE_LOGS)
	@pass=0; fail=0; \
	for log in $(CORE_LOGS); do \
		grep -h '^core \|^  ' $$log; \
		if grep -q '^RESULT PASS' $$log && grep -q '^exit 0$$' $$log; then \
			pass=$$((pass + 1)); \
		else \
			fail=$$((fail + 1)); echo "FAILED $$log"; \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
