BUILD_DIR ?= build
RTL_DIR := rtl
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

export TMPDIR ?= /tmp
export PYTHONPYCACHEPREFIX := $(abspath $(BUILD_DIR))/pycache

# COMPILER CACHE
# Every Verilator build compiles through ccache with one cache in the build
# folder. Each build would otherwise compile Verilator's runtime library again,
# which is most of the C++ time of the small benches. The mutant rows share the
# cache too.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD_DIR))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# LINT
# Every shipped build at the product size and the layout size, and at the
# proof size with two cores of two slots, two codes a bank and eight ROB
# entries.
BUILDS := trx rx2 fh
LINT_Z := 64 16 4
LINT_RUNS := $(foreach build,$(BUILDS),$(foreach z,$(LINT_Z),$(build).$(z)))
LINT_WAIVERS := $(RTL_DIR)/lint/btn.vlt
LINT_PROOF_PARAMS := -GNUM_CORES=2 -GSLOTS=2 -GNUM_CODES=2 -GROB_DEPTH=8
lint_params = -GZ=$(subst .,,$(suffix $*)) $(if $(filter .4,$(suffix $*)),$(LINT_PROOF_PARAMS))

# Slang adds its extra checks and its driver analysis. Unused signals are left
# to Verilator, whose waivers name each one. Casts to a named width are house
# style even where the type already matches, so useless-cast is off. Each build
# reads only part of the shared package, and RX2 leaves the top's encoder ports
# open because it has no encoder.
# Assertions that hold for one build only have a constant antecedent in the
# other, so seq-no-match is off.
SLANG_FLAGS := -Wextra -Wunassigned-variable -Wundriven-port -Wno-useless-cast \
  -Wno-seq-no-match \
  -Wno-unused-package-parameter -Wno-unused-package-subroutine \
  -Wno-empty-output-connection

# ELAB
# A flat read of a whole build with eight cores at Z = 16 ran out of memory
# (over 8 GB after nine minutes), so the check is split. Each build is read at
# Z = 64 with eight cores as black boxes and at Z = 4 with two real cores, and
# the core is read on its own at Z = 16 (about two minutes). Each entry is
# top.Z.cores, where a top of core means btn_core alone. read_slang ties an
# undriven variable to x, which check does not report, so slang's own driver
# analysis runs first.
ELAB_RUNS := trx.64.8 rx2.64.8 fh.64.8 trx.4.2 rx2.4.2 fh.4.2 core.16.1

.PHONY: all ci lint elab test coverage model synth synth-core synth-units clean

all: ci

# The longest chains go first: the Z = 64 top-level builds and their runs,
# then the mutant baselines and their rows. The short checks fill the gaps.
ci: test mutants lint elab formal coverage

lint: $(addprefix lint-verilator-,$(LINT_RUNS)) $(addprefix lint-slang-,$(LINT_RUNS))
	@echo "lint: $(words $(LINT_RUNS)) builds clean in Verilator and slang"

lint-verilator-%:
	$(VERILATOR) -Wall --lint-only $(LINT_WAIVERS) \
	  -F $(RTL_DIR)/btn_$(basename $*).f --top-module btn_$(basename $*) $(lint_params)

lint-slang-%:
	$(SLANG) -q --error-limit=20 $(SLANG_FLAGS) -Werror \
	  -F $(RTL_DIR)/btn_$(basename $*).f --top btn_$(basename $*) $(lint_params)

elab: $(addprefix elab-,$(ELAB_RUNS))
	@echo "elab: $(words $(ELAB_RUNS)) reads without latches, loops or driver faults"

elab_top = btn_$(word 1,$(subst ., ,$*))
elab_z = $(word 2,$(subst ., ,$*))
elab_cores = $(word 3,$(subst ., ,$*))
elab_params = -GZ=$(elab_z) $(if $(filter btn_core,$(elab_top)),,-GNUM_CORES=$(elab_cores))
elab_boxes = $(if $(filter 64,$(elab_z)),$(if $(filter btn_core,$(elab_top)),,--blackboxed-module btn_core))

elab_script = read_slang -D SYNTHESIS -F $(RTL_DIR)/$(elab_top).f --top $(elab_top) \
  $(elab_params) $(elab_boxes) --unroll-limit=1000000; \
  hierarchy -check -top $(elab_top); \
  proc; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
  flatten; \
  check -assert

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(SLANG) -q -Wnone -Wunassigned-variable -Wundriven-port -Werror \
	  -F $(RTL_DIR)/$(elab_top).f --top $(elab_top) $(elab_params)
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p '$(elab_script)'

# MUTANTS
# The rows marked ci=yes run in ci. Included ahead of the suites, because the
# top-level rules find their own file as the last one read.
include dv/mutants/mutants.mk

# FORMAL
include dv/formal/formal.mk

# TEST
# The unit and top-level suites bring their own rules. Their outputs go under
# BUILD_DIR, and a suite whose rules are missing fails the target.
export CORE_BUILD := $(abspath $(BUILD_DIR))/coretb
export TOPTB_BUILD := $(abspath $(BUILD_DIR))/toptb
export STAT_BUILD := $(abspath $(BUILD_DIR))/stat
export ENC_BUILD := $(abspath $(BUILD_DIR))/enctb
export DISP_BUILD := $(abspath $(BUILD_DIR))/disptb
export HARQ_BUILD := $(abspath $(BUILD_DIR))/harqtb
SUITE_FILES := dv/core/core.mk dv/enc/enc.mk dv/stat/stat.mk dv/top/top.mk dv/disp/disp.mk \
  dv/harq/harq.mk

# The Z = 16 builds of the unit and top-level testbenches and the statistics
# benches are built with coverage, and each run leaves its own data file. The
# Z = 64 builds add no point that Z = 16 misses, so they stay plain.
# COVERAGE= builds everything plain.
# The mutant rows build the unit benches with the same coverage, so that each
# baseline is the simulator that make test built and compiles from the cache.
COVERAGE ?= 1
export CORE_COVERAGE := $(if $(COVERAGE),16)
export ENC_COVERAGE := $(if $(COVERAGE),16)
export STAT_COVERAGE := $(COVERAGE)
TOPTB_COVERAGE := $(if $(COVERAGE),trx_z16 rx2_z16)

# The mutant rows read the vectors of the unit suites instead of making their
# own, and the mutants target waits until they exist.
export CORE_VEC := $(CORE_BUILD)/vec
export ENC_VEC := $(ENC_BUILD)/vec

include $(wildcard $(SUITE_FILES))
mutants: $(if $(wildcard dv/core/core.mk),core-vectors) $(if $(wildcard dv/enc/enc.mk),enc-vectors)

# A baseline built beside its unit build finds nothing in the cache, so the
# mutants wait for the unit coverage builds too.
mutants: $(foreach c,$(filter $(CORE_COVERAGE:%=z%_%),$(CORE_CONFIGS)),$(CORE_BUILD)/$(c)/build.stamp) \
  $(foreach z,$(filter $(ENC_COVERAGE),$(ENC_ZS)),$(ENC_BUILD)/z$(z)/build.stamp) \
  $(if $(STAT_COVERAGE),$(foreach b,trx rx2,$(STAT_OUT)/$(b)/obj/btn_stat_tb $(STAT_OUT)/$(b)/obj/btn_csr_tb))

MISSING_SUITES := $(filter-out $(wildcard $(SUITE_FILES)),$(SUITE_FILES))
TEST_SUITES := $(if $(wildcard dv/top/top.mk),toptb-test) \
  $(if $(wildcard dv/enc/enc.mk),enc-test) $(if $(wildcard dv/core/core.mk),core-test) \
  $(if $(wildcard dv/stat/stat.mk),stat-test) $(if $(wildcard dv/disp/disp.mk),disp-test) \
  $(if $(wildcard dv/harq/harq.mk),harq-test) model-test

test: $(TEST_SUITES)
ifneq ($(MISSING_SUITES),)
	@echo "test: FAIL, suite missing: $(MISSING_SUITES)"
	@exit 1
endif

.PHONY: model-test
model-test:
	PYTHONPATH=dv/model $(PYTHON) -m pytest -q -o cache_dir=$(abspath $(BUILD_DIR))/pytest \
	  dv/model/tests dv/tests/test_regmap.py

# COVERAGE
# Each run of make test is listed with its data file and its simulator, so a
# missing file or one older than its simulator fails the report. make test
# runs first when a file is missing or when the goals include it.
COV_DIR := $(abspath $(BUILD_DIR))/coverage
cov_runs = $(foreach data,$(1),$(data) $(2))
COV_TOP_RUNS := \
  $(if $(filter trx_z16,$(TOPTB_COVERAGE)),$(call cov_runs,$(foreach t,$(TOPTB_TRX16_TESTS) \
    $(TOPTB_SCHED_TRX16),$(TOPTB_OUT)/trx_z16/tests/$(t)/coverage.dat),$(call TOPTB_BIN,trx_z16))) \
  $(if $(filter rx2_z16,$(TOPTB_COVERAGE)),$(call cov_runs,$(foreach t,$(TOPTB_RX216_TESTS) \
    $(TOPTB_SCHED_RX216),$(TOPTB_OUT)/rx2_z16/tests/$(t)/coverage.dat),$(call TOPTB_BIN,rx2_z16)))
COV_UNIT_RUNS := \
  $(foreach c,$(filter $(CORE_COVERAGE:%=z%_%),$(CORE_CONFIGS)),$(call cov_runs,\
    $(foreach t,$(CORE_SETS),$(CORE_BUILD)/$(c)/$(t).dat),$(CORE_BUILD)/$(c)/Vcore)) \
  $(foreach z,$(filter $(ENC_COVERAGE),$(ENC_ZS)),$(call cov_runs,\
    $(foreach t,$(ENC_SETS),$(ENC_BUILD)/z$(z)/$(t).dat),$(ENC_BUILD)/z$(z)/Venc)) \
  $(if $(STAT_COVERAGE),$(foreach b,trx rx2,$(foreach n,$(STAT_SEEDS),\
    $(STAT_OUT)/runs/$(b)_seed$(n)/coverage.dat $(STAT_OUT)/$(b)/obj/btn_stat_tb \
    $(STAT_OUT)/runs/csr_$(b)_seed$(n)/coverage.dat $(STAT_OUT)/$(b)/obj/btn_csr_tb)))
COV_RUNS := $(strip $(COV_TOP_RUNS) $(COV_UNIT_RUNS))
COV_FILES := $(foreach i,$(shell seq 1 2 $(words $(COV_RUNS))),$(word $(i),$(COV_RUNS)))
COV_MISSING = $(filter-out $(wildcard $(COV_FILES)),$(COV_FILES))

coverage: $(if $(filter ci test,$(MAKECMDGOALS))$(COV_MISSING),test)
	@mkdir -p $(COV_DIR)
	@printf '%s %s\n' $(COV_RUNS) > $(COV_DIR)/runs.txt
	$(PYTHON) dv/coverage/report.py --runs $(COV_DIR)/runs.txt --out $(COV_DIR) \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt

# OUTSIDE CI
model:
	PYTHONPATH=dv/model $(PYTHON) -m btn_model.accuracy
	PYTHONPATH=dv/model $(PYTHON) -m btn_model.chase

# The core and the tops are timed apart at Z = 64, because a flat run does not
# fit the machine. Every distinct module of the core (syn/core/modules) and
# every unit of a top is synthesized once on its own, and OpenSTA links the
# netlists. Each top reads the port timing model that the core run writes.
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME
SYN_DIR = $(abspath $(BUILD_DIR))/syn
SYN_BUILDS ?= trx rx2

synth: synth-units
	sh syn/core/run.sh 64 4 $(SYN_DIR)/btn_core_z64
	for build in $(SYN_BUILDS); do \
	  sh syn/top/run.sh $$build 64 8 $(SYN_DIR)/btn_$${build}_z64 $(SYN_DIR)/units \
	    $(SYN_DIR)/btn_core_z64 || exit 1; \
	done
	@cat $(SYN_DIR)/units/*/summary.txt $(SYN_DIR)/btn_core_z64/*/summary.txt \
	  $(SYN_DIR)/btn_core_z64/summary.txt \
	  $(foreach build,$(SYN_BUILDS),$(SYN_DIR)/btn_$(build)_z64/summary.txt)

# One core module at a time (SYN_TOP = btn_core or a name in syn/core/modules)
SYN_Z ?= 16
SYN_TOP ?= btn_core
synth-core:
	sh syn/core/run.sh $(SYN_Z) 4 $(SYN_DIR)/$(SYN_TOP)_z$(SYN_Z) $(SYN_TOP)

# The units of each top at Z = 64 with the parameters that the top gives
# them, RAMs on their macros
synth-units:
	for build in $(SYN_BUILDS); do \
	  sh syn/top/run.sh $$build 64 8 $(SYN_DIR)/btn_$${build}_z64 $(SYN_DIR)/units || exit 1; \
	done

include syn/pnr/pnr.mk
include dv/gl/gl.mk

clean:
	rm -rf $(BUILD_DIR)
