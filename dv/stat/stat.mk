STAT_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
STAT_ROOT := $(abspath $(dir $(STAT_MK))/../..)
STAT_BUILD ?= $(STAT_ROOT)/build/stat
STAT_JOBS ?= 3
STAT_SEEDS ?= 1 2 3
VERILATOR ?= verilator
PYTHON ?= python3

STAT_OUT = $(abspath $(STAT_BUILD))
STAT_RTL := rtl/btn_pkg.sv rtl/macros/btn_macro_1r1w_model.sv rtl/macros/fakeregfile_64x64.sv \
  rtl/macros/fakeregfile_128x64.sv rtl/btn_ram_1r1w.sv rtl/btn_stat_rmw.sv rtl/btn_stat.sv
STAT_SOURCES := $(addprefix $(STAT_ROOT)/,$(STAT_RTL) dv/stat/btn_stat_tb.sv)
CSR_RTL := rtl/btn_pkg.sv rtl/btn_csr.sv
CSR_SOURCES := $(addprefix $(STAT_ROOT)/,$(CSR_RTL) dv/stat/btn_csr_tb.sv)
# The hot code is compiled at -O1 instead of Verilator's -Os, which compiles
# faster and runs no slower
STAT_OPT ?= -O1
STAT_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -j $(STAT_JOBS) \
  -MAKEFLAGS OPT_FAST=$(STAT_OPT) --output-split-cfuncs 1000

# With STAT_COVERAGE set, each run writes coverage.dat beside its log
STAT_COVERAGE ?=
# Each bench takes only its own bind file. Verilator looks for the module of a
# bind target that is missing, and would read the other bench's binary in obj/.
STAT_COV_SOURCES := dv/coverage/btn_cov_file.sv dv/coverage/btn_cov_stat_bind.sv \
  dv/coverage/btn_cov_csr_bind.sv
# The coverage builds leave the C++ files ungrouped, as the mutant rows do, so
# that a mutant baseline compiles from the cache.
stat_cov = $(if $(STAT_COVERAGE),--coverage-line --coverage-user --output-groups 0 dv/coverage/btn_cov_file.sv \
  dv/coverage/btn_cov_$(1)_bind.sv)

.PHONY: stat-test stat-flags-force

# One simulator per build (trx, rx2 and fh, which is TRX with HARQ). The old
# binary goes first, so a failed build leaves none to run and the test fails.
stat_params = -GBUILD=$(if $(filter rx2,$(1)),1,0) $(if $(filter fh,$(1)),-GHARQ=1)

$(STAT_OUT)/%/obj/btn_stat_tb: $(STAT_SOURCES) $(addprefix $(STAT_ROOT)/,$(STAT_COV_SOURCES)) \
  $(STAT_OUT)/%/flags
	rm -f $@
	mkdir -p $(STAT_OUT)/$*
	cd $(STAT_ROOT) && $(VERILATOR) $(STAT_FLAGS) --top-module btn_stat_tb \
	  $(call stat_params,$*) $(STAT_RTL) dv/stat/btn_stat_tb.sv $(call stat_cov,stat) \
	  --Mdir $(STAT_OUT)/$*/obj -o btn_stat_tb \
	  > $(STAT_OUT)/$*/build.log 2>&1 || (tail -40 $(STAT_OUT)/$*/build.log; exit 1)

# The register block on its own, with stand-ins for the code table and the
# statistics
$(STAT_OUT)/%/obj/btn_csr_tb: $(CSR_SOURCES) $(addprefix $(STAT_ROOT)/,$(STAT_COV_SOURCES)) \
  $(STAT_OUT)/%/flags
	rm -f $@
	mkdir -p $(STAT_OUT)/$*
	cd $(STAT_ROOT) && $(VERILATOR) $(STAT_FLAGS) --top-module btn_csr_tb \
	  $(call stat_params,$*) $(CSR_RTL) dv/stat/btn_csr_tb.sv $(call stat_cov,csr) \
	  --Mdir $(STAT_OUT)/$*/obj -o btn_csr_tb \
	  > $(STAT_OUT)/$*/build_csr.log 2>&1 || (tail -40 $(STAT_OUT)/$*/build_csr.log; exit 1)

# The flags file changes only when coverage is switched, and then forces a rebuild
.PRECIOUS: $(STAT_OUT)/%/flags
$(STAT_OUT)/%/flags: stat-flags-force
	@mkdir -p $(@D)
	@echo '$(STAT_COVERAGE)' | cmp -s - $@ || echo '$(STAT_COVERAGE)' > $@

# Both runners go first, so a failure of one still reports the other
stat-test: $(foreach b,trx rx2 fh,$(STAT_OUT)/$(b)/obj/btn_stat_tb $(STAT_OUT)/$(b)/obj/btn_csr_tb)
	cd $(STAT_ROOT) && status=0; \
	$(PYTHON) dv/stat/stat_test.py --build-dir $(STAT_OUT)/runs \
	  --seeds $(STAT_SEEDS) --sim trx=$(STAT_OUT)/trx/obj/btn_stat_tb \
	  --sim rx2=$(STAT_OUT)/rx2/obj/btn_stat_tb --sim fh=$(STAT_OUT)/fh/obj/btn_stat_tb || status=1; \
	$(PYTHON) dv/stat/csr_test.py --build-dir $(STAT_OUT)/runs \
	  --seeds $(STAT_SEEDS) --sim trx=$(STAT_OUT)/trx/obj/btn_csr_tb \
	  --sim rx2=$(STAT_OUT)/rx2/obj/btn_csr_tb --sim fh=$(STAT_OUT)/fh/obj/btn_csr_tb || status=1; \
	exit $$status
