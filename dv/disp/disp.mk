DISP_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
DISP_ROOT := $(abspath $(dir $(DISP_MK))/../..)
DISP_BUILD ?= $(DISP_ROOT)/build/disptb
DISP_JOBS ?= 2
VERILATOR ?= verilator

DISP_OUT = $(abspath $(DISP_BUILD))
DISP_RTL := rtl/btn_pkg.sv rtl/macros/btn_macro_1r1w_model.sv rtl/macros/fakeregfile_64x64.sv \
  rtl/macros/fakeregfile_128x64.sv rtl/btn_ram_1r1w.sv rtl/btn_rob_free.sv rtl/btn_rob_out.sv \
  rtl/btn_rob_unload.sv rtl/btn_rob.sv rtl/btn_disp.sv rtl/btn_gov.sv
DISP_TB := dv/disp/btn_core_stub.sv dv/disp/btn_disp_tb.sv
DISP_SOURCES := $(addprefix $(DISP_ROOT)/,$(DISP_RTL) $(DISP_TB))
DISP_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -j $(DISP_JOBS) --top-module btn_disp_tb

# RUNS
# Each run is its own build, named by its testbench parameters. The load is one
# frame every five cycles at rate 3/4. The behavioural cores draw 2 to 5
# iterations (mean 3.5), or 3 to 6 in the overload runs, which make the
# governor cut. The late park runs park the core of some decisions in the
# cycle after the decision. The HARQ run carries a status per frame through the
# ROB.
DISP_RUNS := trx rx2 trx_park rx2_park trx_over rx2_over trx_late_park rx2_late_park trx_harq
disp_params_trx :=
disp_params_rx2 := -GBUILD=1
disp_params_trx_park := -GPARK_CORE=3
disp_params_rx2_park := -GBUILD=1 -GPARK_CORE=3
disp_params_trx_over := -GITER_BASE=3
disp_params_rx2_over := -GBUILD=1 -GITER_BASE=3 -GPARK_CORE=0
disp_params_trx_late_park := -GPARK_AFTER_DECISION=1
disp_params_rx2_late_park := -GBUILD=1 -GPARK_AFTER_DECISION=1
disp_params_trx_harq := -GHARQ=1

.PHONY: disp-test
.PRECIOUS: $(DISP_OUT)/%/obj/btn_disp_tb

# The old binary goes first, so a failed build leaves none to run.
$(DISP_OUT)/%/obj/btn_disp_tb: $(DISP_SOURCES) $(DISP_MK)
	rm -f $@
	mkdir -p $(DISP_OUT)/$*
	cd $(DISP_ROOT) && $(VERILATOR) $(DISP_FLAGS) $(disp_params_$*) -Mdir $(DISP_OUT)/$*/obj -o btn_disp_tb \
	  $(DISP_RTL) $(DISP_TB) > $(DISP_OUT)/$*/build.log 2>&1 || { tail -n 30 $(DISP_OUT)/$*/build.log; exit 1; }

$(DISP_OUT)/%/run.log: $(DISP_OUT)/%/obj/btn_disp_tb
	$< +verilator+rand+reset+2 +verilator+seed+1 > $@ 2>&1; echo "exit $$?" >> $@

disp-test: $(addprefix $(DISP_OUT)/,$(addsuffix /run.log,$(DISP_RUNS)))
	@fail=0; for run in $(DISP_RUNS); do \
	  log=$(DISP_OUT)/$$run/run.log; \
	  if grep -q '^PASS' $$log && grep -q '^exit 0' $$log && ! grep -q '%Error' $$log; then \
	    echo "disp $$run: pass"; else echo "disp $$run: FAIL, see $$log"; fail=1; fi; \
	done; exit $$fail
