HARQ_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
HARQ_ROOT := $(abspath $(dir $(HARQ_MK))/../..)
HARQ_BUILD ?= $(HARQ_ROOT)/build/harq
HARQ_JOBS ?= 2
HARQ_ZS ?= 16 4
HARQ_SEEDS ?= 1 2 3
VERILATOR ?= verilator

HARQ_OUT = $(abspath $(HARQ_BUILD))
HARQ_RTL := rtl/btn_pkg.sv rtl/macros/btn_macro_1r1w_model.sv rtl/macros/fakeregfile_64x64.sv \
  rtl/macros/fakeregfile_128x64.sv rtl/btn_ram_1r1w.sv rtl/btn_harq.sv
HARQ_SOURCES := $(addprefix $(HARQ_ROOT)/,$(HARQ_RTL) dv/harq/btn_harq_tb.sv)
# The hot code is compiled at -O1 instead of Verilator's -Os, as in the other
# unit benches
HARQ_OPT ?= -O1
HARQ_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -j $(HARQ_JOBS) --top-module btn_harq_tb \
  -MAKEFLAGS OPT_FAST=$(HARQ_OPT) --output-split-cfuncs 1000
HARQ_RUNS := $(foreach z,$(HARQ_ZS),$(foreach seed,$(HARQ_SEEDS),z$(z)/seed$(seed)))

.PHONY: harq-test
.PRECIOUS: $(HARQ_OUT)/z%/obj/btn_harq_tb

# One simulator per Z. The old binary goes first, so a failed build leaves
# none to run and the test fails.
$(HARQ_OUT)/z%/obj/btn_harq_tb: $(HARQ_SOURCES) $(HARQ_MK)
	rm -f $@
	mkdir -p $(HARQ_OUT)/z$*
	cd $(HARQ_ROOT) && $(VERILATOR) $(HARQ_FLAGS) -GZ=$* $(HARQ_RTL) dv/harq/btn_harq_tb.sv \
	  --Mdir $(HARQ_OUT)/z$*/obj -o btn_harq_tb \
	  > $(HARQ_OUT)/z$*/build.log 2>&1 || (tail -40 $(HARQ_OUT)/z$*/build.log; exit 1)

# RUNS
# Each log ends with the simulator's exit status.
define HARQ_RUN
$(HARQ_OUT)/z$(1)/seed$(2).log: $(HARQ_OUT)/z$(1)/obj/btn_harq_tb
	$$< +verilator+rand+reset+2 +verilator+seed+$(2) > $$@ 2>&1; echo "exit $$$$?" >> $$@
endef
$(foreach z,$(HARQ_ZS),$(foreach seed,$(HARQ_SEEDS),$(eval $(call HARQ_RUN,$(z),$(seed)))))

harq-test: $(addprefix $(HARQ_OUT)/,$(addsuffix .log,$(HARQ_RUNS)))
	@fail=0; for run in $(HARQ_RUNS); do \
	  log=$(HARQ_OUT)/$$run.log; \
	  if grep -q '^PASS' $$log && grep -q '^exit 0' $$log && ! grep -q '%Error' $$log; then \
	    echo "harq $$run: pass"; else echo "harq $$run: FAIL, see $$log"; fail=1; fi; \
	done; exit $$fail
