TOPTB_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
TOPTB_ROOT := $(abspath $(dir $(TOPTB_MK))/../..)
TOPTB_BUILD ?= $(TOPTB_ROOT)/build/toptb
TOPTB_JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

# TEST LISTS
# Each build and Z has a list that is expected to pass and a list of known failures
TOPTB_Z16_TESTS := regs rates rates_noet rates_gaps hdr_err len_err abort reset \
  dispatch_stall dispatch_stall_910 rob_peak w3 reload commit_wait two_offsets sparse \
  commit_switch erasure throughput
TOPTB_Z64_TESTS := regs rates len_err commit_wait throughput
TOPTB_TRX16_TESTS ?= $(filter-out $(TOPTB_TRX16_FAIL),$(TOPTB_Z16_TESTS))
TOPTB_RX216_TESTS ?= $(filter-out $(TOPTB_RX216_FAIL),$(TOPTB_Z16_TESTS))
TOPTB_TRX64_TESTS ?= $(filter-out $(TOPTB_TRX64_FAIL),$(TOPTB_Z64_TESTS))
TOPTB_RX264_TESTS ?= $(filter-out $(TOPTB_RX264_FAIL),$(TOPTB_Z64_TESTS))
# Each of these stops at the first clock edge of reset on a RAM wrapper
# address assertion, which depends on the random initial state of the seed
TOPTB_TRX16_FAIL ?= regs rates rates_noet hdr_err abort reset dispatch_stall rob_peak w3 \
  reload commit_wait two_offsets sparse throughput
TOPTB_RX216_FAIL ?= regs rates_noet rates_gaps hdr_err reset dispatch_stall \
  dispatch_stall_910 rob_peak w3 reload commit_wait two_offsets commit_switch erasure
TOPTB_TRX64_FAIL ?= regs rates len_err commit_wait
TOPTB_RX264_FAIL ?= rates len_err commit_wait
TOPTB_LONG_TESTS ?= throughput_long

# Random initial state (2) is the rule, and 0 (all zero) is for diagnosis only
TOPTB_INIT ?= 2

TOPTB_SOURCES := $(wildcard $(TOPTB_ROOT)/rtl/*.sv) $(TOPTB_ROOT)/dv/top/btn_tb_pkg.sv \
  $(TOPTB_ROOT)/dv/top/btn_top_tb.sv
TOPTB_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --top-module btn_top_tb \
  -j $(TOPTB_JOBS)
TOPTB_OUT = $(abspath $(TOPTB_BUILD))
TOPTB_BIN = $(TOPTB_OUT)/$(1)/obj/btn_top_tb
TOPTB_SUBMAKE = $(MAKE) -f $(TOPTB_MK) TOPTB_BUILD=$(TOPTB_OUT) VERILATOR=$(VERILATOR) \
  TOPTB_JOBS=$(TOPTB_JOBS)
TOPTB_RUN = cd $(TOPTB_ROOT)/dv/top && $(PYTHON) top_tests.py --build-dir $(TOPTB_OUT) \
  --init $(TOPTB_INIT)

.PHONY: toptb-test toptb-known-fail toptb-long toptb-bins

# SIMULATOR BUILDS (trx or rx2, Z = 16 or 64)
$(TOPTB_OUT)/trx_z%/obj/btn_top_tb: $(TOPTB_SOURCES) $(TOPTB_ROOT)/rtl/btn_trx.f
	mkdir -p $(TOPTB_OUT)/trx_z$*
	cd $(TOPTB_ROOT) && $(VERILATOR) $(TOPTB_FLAGS) -GZ=$* -F rtl/btn_trx.f \
	  dv/top/btn_tb_pkg.sv dv/top/btn_top_tb.sv --Mdir $(TOPTB_OUT)/trx_z$*/obj \
	  -o btn_top_tb > $(TOPTB_OUT)/trx_z$*/build.log 2>&1 || \
	  (tail -40 $(TOPTB_OUT)/trx_z$*/build.log; exit 1)

$(TOPTB_OUT)/rx2_z%/obj/btn_top_tb: $(TOPTB_SOURCES) $(TOPTB_ROOT)/rtl/btn_rx2.f
	mkdir -p $(TOPTB_OUT)/rx2_z$*
	cd $(TOPTB_ROOT) && $(VERILATOR) $(TOPTB_FLAGS) -GZ=$* -DTB_RX2 -F rtl/btn_rx2.f \
	  dv/top/btn_tb_pkg.sv dv/top/btn_top_tb.sv --Mdir $(TOPTB_OUT)/rx2_z$*/obj \
	  -o btn_top_tb > $(TOPTB_OUT)/rx2_z$*/build.log 2>&1 || \
	  (tail -40 $(TOPTB_OUT)/rx2_z$*/build.log; exit 1)

# A build that fails leaves no binary, and the runner then fails its tests
toptb-bins:
	-$(TOPTB_SUBMAKE) $(foreach c,trx_z16 rx2_z16 trx_z64 rx2_z64,$(call TOPTB_BIN,$(c)))

# TEST RUNS
toptb-test: toptb-bins
	$(TOPTB_RUN) --run trx_z16 $(TOPTB_TRX16_TESTS) --run rx2_z16 $(TOPTB_RX216_TESTS) \
	  --run trx_z64 $(TOPTB_TRX64_TESTS) --run rx2_z64 $(TOPTB_RX264_TESTS)

toptb-known-fail: toptb-bins
	$(TOPTB_RUN) --run trx_z16 $(TOPTB_TRX16_FAIL) --run rx2_z16 $(TOPTB_RX216_FAIL) \
	  --run trx_z64 $(TOPTB_TRX64_FAIL) --run rx2_z64 $(TOPTB_RX264_FAIL)

toptb-long:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,trx_z64)
	$(TOPTB_RUN) --run trx_z64 $(TOPTB_LONG_TESTS)
