TOPTB_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
TOPTB_ROOT := $(abspath $(dir $(TOPTB_MK))/../..)
TOPTB_BUILD ?= $(TOPTB_ROOT)/build/toptb
TOPTB_JOBS ?= $(shell nproc)
TOPTB_TEST_JOBS ?= $(TOPTB_JOBS)
VERILATOR ?= verilator
PYTHON ?= python3

# CONFIGURATIONS
# A configuration is build_zZ with _cN added for a core count N other than 8
# (trx_z16, rx2_z64, fh_z16, trx_z16_c2)
TOPTB_CONFIG ?= trx_z16
TOPTB_CORES ?= 8
TOPTB_NAME = $(TOPTB_CONFIG)$(if $(filter-out 8,$(TOPTB_CORES)),_c$(TOPTB_CORES))
TOPTB_TESTS ?= regs rates

# TEST LISTS
# Each build and Z has a list that is expected to pass and a list of known failures
TOPTB_Z16_TESTS := regs rates rates_noet rates_gaps hdr_err len_err abort abort_tail abort_held reset \
  dispatch_stall dispatch_stall_910 rob_peak w3 reload commit_wait two_offsets sparse \
  commit_switch erasure throughput hdr_port irq park_toggle reset_busy reset_first \
  reset_first_setup init_states commit_mid core_turn lane_cover
TOPTB_RX2_ONLY := egress_alt egress_alt_stagger
TOPTB_Z64_TESTS := regs rates len_err commit_wait throughput reset_first init_states
# Encoder, statistics and register tests, the encoder ones in TRX only
TOPTB_CODEC_TESTS := regs_all stat_mixed stat_window stat_stall stat_reset stat_reset_traffic \
  stat_meet stat_snap_edge hdr_wait
TOPTB_TRX_ONLY := enc_rates enc_hdr enc_len enc_abort enc_bp enc_commit enc_wsel enc_reset \
  enc_tput codec_load
TOPTB_CODEC64_TESTS := regs_all stat_window stat_meet stat_mixed stat_stall
TOPTB_TRX64_ONLY := enc_rates enc_len
TOPTB_TRX16_TESTS ?= $(filter-out $(TOPTB_TRX16_FAIL),$(TOPTB_Z16_TESTS) $(TOPTB_CODEC_TESTS) \
  $(TOPTB_TRX_ONLY))
TOPTB_RX216_TESTS ?= $(filter-out $(TOPTB_RX216_FAIL),$(TOPTB_Z16_TESTS) $(TOPTB_RX2_ONLY) \
  $(TOPTB_CODEC_TESTS))
TOPTB_TRX64_TESTS ?= $(filter-out $(TOPTB_TRX64_FAIL),$(TOPTB_Z64_TESTS) $(TOPTB_CODEC64_TESTS) \
  $(TOPTB_TRX64_ONLY))
TOPTB_RX264_TESTS ?= $(filter-out $(TOPTB_RX264_FAIL),$(TOPTB_Z64_TESTS) $(TOPTB_RX2_ONLY) \
  $(TOPTB_CODEC64_TESTS))
# Known failures, each with its reason (none at present)
TOPTB_CODEC_FAIL :=
TOPTB_TRX16_FAIL ?= $(TOPTB_CODEC_FAIL)
TOPTB_RX216_FAIL ?= $(TOPTB_CODEC_FAIL)
TOPTB_TRX64_FAIL ?=
TOPTB_RX264_FAIL ?=

# Longer variants, run outside CI
TOPTB_LONG_TESTS ?= throughput_long enc_tput_long
TOPTB_LONG16_TESTS ?= park_toggle_long reset_busy_long

# Random initial state (2) is the rule, and 0 (all zero) is for diagnosis only
TOPTB_INIT ?= 2

TOPTB_SVA := $(addprefix $(TOPTB_ROOT)/dv/formal/,btn_top_sva.sv btn_ctab_sva.sv btn_core_sva.sv \
  btn_stat_sva.sv btn_lbuf_record.sv btn_lbuf_sva.sv btn_csr_sva.sv btn_ing_record.sv btn_ing_sva.sv \
  btn_gov_sva.sv btn_sva_bind.sv)
# The encoder checks go into the TRX and FH builds only, because RX2 has no encoder
TOPTB_ENC_SVA := $(addprefix $(TOPTB_ROOT)/dv/formal/,btn_enc_record.sv btn_enc_sva.sv btn_enc_bind.sv)
TOPTB_SVA += $(addprefix $(TOPTB_ROOT)/dv/top/,btn_turn_pkg.sv btn_turn_mon.sv btn_turn_bind.sv)
TOPTB_SOURCES := $(wildcard $(TOPTB_ROOT)/rtl/*.sv $(TOPTB_ROOT)/rtl/macros/*.sv) $(wildcard $(TOPTB_ROOT)/rtl/*.f) \
  $(TOPTB_ROOT)/dv/top/btn_tb_pkg.sv $(TOPTB_ROOT)/dv/top/btn_top_tb.sv $(TOPTB_SVA) $(TOPTB_ENC_SVA)
# Verilator compiles the model's hot code at -Os. At -O1 the core's large files
# compile in about half the time, and the tests run no slower.
TOPTB_OPT ?= -O1
# gcc takes superlinear time on the largest functions of a model, so they are
# split at 1,000 statements. That cut the C++ compile of trx_z16_c2 from 93 s
# to 68 s of CPU time (200 statements gave 77 s), and three of its tests took
# the same CPU time as before.
TOPTB_SPLIT ?= 1000
# The control file overrides the no_inline_module pragmas of two core modules
TOPTB_VLT := $(TOPTB_ROOT)/rtl/lint/btn_toptb_inline.vlt
TOPTB_FLAGS := $(TOPTB_VLT) --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --top-module btn_top_tb \
  -j $(TOPTB_JOBS) -MAKEFLAGS OPT_FAST=$(TOPTB_OPT) --output-split-cfuncs $(TOPTB_SPLIT)
# COVERAGE
# The configurations in TOPTB_COVERAGE carry line and user coverage, and every
# run writes coverage.dat into its test folder. The Makefile lists the Z = 16
# ones, so mutant and manual builds stay plain.
TOPTB_COVERAGE ?=
TOPTB_COV_SOURCES := $(addprefix $(TOPTB_ROOT)/dv/coverage/,btn_cov_file.sv btn_cov_top.sv \
  btn_cov_bind.sv)
# The core's datapath modules carry no points here (see the control file).
TOPTB_COV_VLT := $(TOPTB_ROOT)/rtl/lint/btn_toptb_cov.vlt
TOPTB_COV_FLAGS := $(TOPTB_COV_VLT) --coverage-line --coverage-user $(TOPTB_COV_SOURCES)
toptb_cov = $(if $(filter $*,$(TOPTB_COVERAGE)),$(TOPTB_COV_FLAGS))

TOPTB_OUT = $(abspath $(TOPTB_BUILD))
TOPTB_BIN = $(TOPTB_OUT)/$(1)/obj/btn_top_tb
TOPTB_SUBMAKE = $(MAKE) -f $(TOPTB_MK) TOPTB_BUILD=$(TOPTB_OUT) VERILATOR="$(VERILATOR)" \
  TOPTB_JOBS=$(TOPTB_JOBS) TOPTB_COVERAGE="$(TOPTB_COVERAGE)"
TOPTB_RUN = cd $(TOPTB_ROOT)/dv/top && $(PYTHON) top_tests.py --build-dir $(TOPTB_OUT) \
  --init $(TOPTB_INIT) --jobs $(TOPTB_TEST_JOBS)

.PHONY: toptb-test toptb-known-fail toptb-long toptb-bins toptb-run

# SIMULATOR BUILDS
# The stem is the configuration name, split here into build, Z and core count
toptb_words = $(subst _, ,$*)
toptb_build = $(word 1,$(toptb_words))
toptb_z = $(patsubst z%,%,$(word 2,$(toptb_words)))
toptb_cores = $(or $(patsubst c%,%,$(word 3,$(toptb_words))),8)

# The flags file changes only when coverage is switched, and then forces a rebuild
.PRECIOUS: $(TOPTB_OUT)/%/flags
$(TOPTB_OUT)/%/flags: FORCE
	mkdir -p $(@D)
	echo '$(toptb_cov)' | cmp -s - $@ || echo '$(toptb_cov)' > $@

# Sources are named from the top of the tree, because the assertion messages in
# the C++ carry their file names. A mutant row, built in its own copy of the
# tree, then finds the baseline's objects in the compiler cache.
toptb_local = $(patsubst $(TOPTB_ROOT)/%,%,$(1))

# The old binary goes first, so a failed build never leaves a stale one to run
$(TOPTB_OUT)/%/obj/btn_top_tb: $(TOPTB_SOURCES) $(TOPTB_VLT) $(TOPTB_COV_SOURCES) $(TOPTB_COV_VLT) \
  $(TOPTB_OUT)/%/flags
	rm -f $@
	mkdir -p $(TOPTB_OUT)/$*
	cd $(TOPTB_ROOT) && $(VERILATOR) $(TOPTB_FLAGS) -GZ=$(toptb_z) \
	  -GNUM_CORES=$(toptb_cores) $(if $(filter rx2,$(toptb_build)),-DTB_RX2) \
	  $(if $(filter fh,$(toptb_build)),-DTB_FH) \
	  -F rtl/btn_$(toptb_build).f dv/top/btn_tb_pkg.sv dv/top/btn_top_tb.sv $(call toptb_local,$(TOPTB_SVA) \
	  $(if $(filter trx fh,$(toptb_build)),$(TOPTB_ENC_SVA)) $(toptb_cov)) \
	  --Mdir $(TOPTB_OUT)/$*/obj -o btn_top_tb > $(TOPTB_OUT)/$*/build.log 2>&1 || \
	  (tail -40 $(TOPTB_OUT)/$*/build.log; exit 1)

.PHONY: FORCE
FORCE:

# A build that fails leaves no binary, and the runner then fails its tests
# The Z = 64 builds take longest, so they start first
toptb-bins:
	-$(TOPTB_SUBMAKE) $(foreach c,trx_z64 rx2_z64 trx_z16 rx2_z16 fh_z16,$(call TOPTB_BIN,$(c)))

# TEST RUNS
toptb-test: toptb-bins
	$(TOPTB_RUN) --run trx_z16 $(TOPTB_TRX16_TESTS) --run rx2_z16 $(TOPTB_RX216_TESTS) \
	  --run trx_z64 $(TOPTB_TRX64_TESTS) --run rx2_z64 $(TOPTB_RX264_TESTS) \
	  --run fh_z16 $(TOPTB_FH16_TESTS)

toptb-known-fail: toptb-bins
	$(TOPTB_RUN) --run trx_z16 $(TOPTB_TRX16_FAIL) --run rx2_z16 $(TOPTB_RX216_FAIL) \
	  --run trx_z64 $(TOPTB_TRX64_FAIL) --run rx2_z64 $(TOPTB_RX264_FAIL) \
	  $(if $(TOPTB_FH16_FAIL),--run fh_z16 $(TOPTB_FH16_FAIL))

toptb-long:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,trx_z64) $(call TOPTB_BIN,trx_z16) \
	  $(call TOPTB_BIN,rx2_z16)
	$(TOPTB_RUN) --run trx_z64 $(TOPTB_LONG_TESTS) --run trx_z16,rx2_z16 $(TOPTB_LONG16_TESTS)

# One configuration and a named list, for example
# make -f dv/top/top.mk toptb-run TOPTB_CONFIG=trx_z16 TOPTB_CORES=2 TOPTB_TESTS="rates regs"
toptb-run:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,$(TOPTB_NAME))
	$(TOPTB_RUN) --run $(TOPTB_NAME) $(TOPTB_TESTS)

# GOVERNOR, DISPATCH POLICY AND PARKING TESTS
# These need the governor, weighted round robin and reserves. Each list less
# its known failures runs ahead of toptb-test.
TOPTB_SCHED16_TESTS := gov_load gov_overload gov_stall park_oldest park_all reconfig commit_full \
  gov_sink gov_egress_stall turn_burst park_staged park_rotate reset_staged gov_empty_release
TOPTB_SCHED_TRX_ONLY := gov_inflight gov_hyst
TOPTB_SCHED_RX2_ONLY := gov_rx2_mix wrr_share rsv_park mixed_core gov_rx2_both
TOPTB_SCHED64_TESTS := gov_load
TOPTB_SCHED_TRX16_FAIL ?=
TOPTB_SCHED_RX216_FAIL ?=
TOPTB_SCHED_TRX64_FAIL ?=
TOPTB_SCHED_RX264_FAIL ?=
TOPTB_SCHED_TRX16 = $(filter-out $(TOPTB_SCHED_TRX16_FAIL),$(TOPTB_SCHED16_TESTS) \
  $(TOPTB_SCHED_TRX_ONLY))
TOPTB_SCHED_RX216 = $(filter-out $(TOPTB_SCHED_RX216_FAIL),$(TOPTB_SCHED16_TESTS) \
  $(TOPTB_SCHED_RX2_ONLY))
TOPTB_SCHED_TRX64 = $(filter-out $(TOPTB_SCHED_TRX64_FAIL),$(TOPTB_SCHED64_TESTS))

.PHONY: toptb-sched toptb-sched-known-fail toptb-gov

toptb-test: toptb-sched
toptb-known-fail: toptb-sched-known-fail
toptb-long: toptb-gov

toptb-sched: toptb-bins
	$(TOPTB_RUN) --run trx_z16 $(TOPTB_SCHED_TRX16) --run rx2_z16 $(TOPTB_SCHED_RX216) \
	  --run trx_z64 $(TOPTB_SCHED_TRX64)

# Known failures never stop the other known-failure runs
toptb-sched-known-fail: toptb-bins
	-$(TOPTB_RUN) --run trx_z16 $(TOPTB_SCHED_TRX16_FAIL) --run rx2_z16 $(TOPTB_SCHED_RX216_FAIL) \
	  --run trx_z64 $(TOPTB_SCHED_TRX64_FAIL) --run rx2_z64 $(TOPTB_SCHED_RX264_FAIL)

# The governor target: 2,000 frames at rate 3/4, Z = 64, TRX (outside CI)
toptb-gov:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,trx_z64)
	$(TOPTB_RUN) --run trx_z64 gov_load_long

# SLOT TURNOVER RUNS OUTSIDE CI
# The reconfiguration run at Z = 64 on both builds, one Z = 64 build at a time,
# and longer variants of the slot turnover tests
TOPTB_TURNOVER_LONG16 := gov_egress_stall_long park_rotate_long
TOPTB_TURNOVER_LONG64 := gov_sink_long

.PHONY: toptb-reconfig toptb-turnover-long

toptb-long: toptb-reconfig toptb-turnover-long

toptb-reconfig:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,trx_z64)
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,rx2_z64)
	$(TOPTB_RUN) --run trx_z64,rx2_z64 reconfig_long

toptb-turnover-long:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,trx_z16)
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,rx2_z16)
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,trx_z64)
	$(TOPTB_RUN) --run trx_z16,rx2_z16 $(TOPTB_TURNOVER_LONG16) --run trx_z64 $(TOPTB_TURNOVER_LONG64)

# RX2 STRESS TESTS
# Two streams at unequal rates and lengths, one stream's head held up, commits
# and errors on one stream, reserves, resets and random mixes
# (dv/top/tests_rx2.py). The CI list took 49 CPU seconds on the coverage build
# of rx2_z16, and the rest runs outside CI. rx2_alt_one_beat holds the egress
# while one-beat frames of both streams become ready, and checks that they
# still leave in turn.
TOPTB_RX2_STRESS16 := rx2_commit_port rx2_len_one rx2_rsv_fill rx2_et_split rx2_abort_split \
  rx2_alt_one_beat
TOPTB_RX2_STRESS_LONG := rx2_skew rx2_hol rx2_wrr_skew rx2_commit_load rx2_stat_split \
  rx2_reset_odd rx2_commit_slot rx2_mix_a rx2_mix_b rx2_mix_c rx2_mix_long rx2_wrr_skew_long \
  rx2_egress_hold
TOPTB_RX2_STRESS_Z4 := $(TOPTB_RX2_STRESS16) rx2_skew rx2_hol rx2_wrr_skew rx2_commit_load \
  rx2_stat_split rx2_reset_odd rx2_commit_slot rx2_mix_a rx2_mix_b rx2_mix_c rx2_egress_hold
# Known failures
TOPTB_RX2_STRESS16_FAIL ?=
TOPTB_RX2_STRESS_Z4_FAIL ?=

.PHONY: toptb-rx2-stress toptb-rx2-stress-known-fail toptb-rx2-stress-long

toptb-test: toptb-rx2-stress
toptb-known-fail: toptb-rx2-stress-known-fail
toptb-long: toptb-rx2-stress-long

toptb-rx2-stress: toptb-bins
	$(TOPTB_RUN) --run rx2_z16 $(filter-out $(TOPTB_RX2_STRESS16_FAIL),$(TOPTB_RX2_STRESS16))

toptb-rx2-stress-known-fail: toptb-bins
	$(if $(TOPTB_RX2_STRESS16_FAIL)$(TOPTB_RX2_STRESS_Z4_FAIL), \
	  -$(TOPTB_SUBMAKE) $(call TOPTB_BIN,rx2_z4))
	$(if $(TOPTB_RX2_STRESS16_FAIL)$(TOPTB_RX2_STRESS_Z4_FAIL), \
	  -$(TOPTB_RUN) --run rx2_z16 $(TOPTB_RX2_STRESS16_FAIL) --run rx2_z4 $(TOPTB_RX2_STRESS_Z4_FAIL))

toptb-rx2-stress-long:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,rx2_z16)
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,rx2_z4)
	$(TOPTB_RUN) --run rx2_z16 $(filter-out $(TOPTB_RX2_STRESS16_FAIL),$(TOPTB_RX2_STRESS_LONG)) \
	  --run rx2_z4 $(filter-out $(TOPTB_RX2_STRESS_Z4_FAIL),$(TOPTB_RX2_STRESS_Z4))

# TRX STRESS CASES
# Resets at chosen points, commits under load and against a first beat, errors
# back to back, fixed egress and coded output patterns, and random mixes. The CI
# list is kept to about a CPU minute, and the rest run in toptb-long.
TOPTB_STRESS16_TESTS := stress_reset_mid stress_commit_meet stress_et_meet stress_commit_load \
  stress_reset_write
TOPTB_STRESS_LONG16 := stress_err_mix stress_commit_load_long stress_egress_pat stress_duplex \
  stress_mix_a stress_mix_b stress_mix_c stress_mix_long stress_reset_pulse stress_reset_pulse_egress
# Known failures
TOPTB_STRESS16_FAIL ?=
TOPTB_STRESS16 = $(filter-out $(TOPTB_STRESS16_FAIL),$(TOPTB_STRESS16_TESTS))
TOPTB_STRESS_LONG = $(filter-out $(TOPTB_STRESS16_FAIL),$(TOPTB_STRESS_LONG16))

.PHONY: toptb-stress toptb-stress-known-fail toptb-stress-long

toptb-test: toptb-stress
toptb-known-fail: toptb-stress-known-fail
toptb-long: toptb-stress-long

toptb-stress: toptb-bins
	$(TOPTB_RUN) --run trx_z16 $(TOPTB_STRESS16)

toptb-stress-known-fail: toptb-bins
	$(if $(TOPTB_STRESS16_FAIL),-$(TOPTB_RUN) --run trx_z16 $(TOPTB_STRESS16_FAIL))

toptb-stress-long:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,trx_z16)
	$(TOPTB_RUN) --run trx_z16 $(TOPTB_STRESS_LONG)

# LONG SUITES ON BOTH Z = 16 BUILDS
# A suite NAME lists TOPTB_NAME16_TESTS for both builds, TOPTB_NAME_TRX_ONLY and
# TOPTB_NAME_RX2_ONLY (either can be left out), and the known failures in
# TOPTB_NAME_TRX16_FAIL and TOPTB_NAME_RX216_FAIL. Its targets build trx_z16 and
# rx2_z16 themselves instead of using toptb-bins, to avoid the Z = 64 builds.
define toptb_long_suite
.PHONY: toptb-$(1) toptb-$(1)-known-fail

toptb-long: toptb-$(1)
toptb-known-fail: toptb-$(1)-known-fail

toptb-$(1):
	-$$(TOPTB_SUBMAKE) $$(call TOPTB_BIN,trx_z16)
	-$$(TOPTB_SUBMAKE) $$(call TOPTB_BIN,rx2_z16)
	$$(TOPTB_RUN) --run trx_z16 $$(filter-out $$(TOPTB_$(2)_TRX16_FAIL),$$(TOPTB_$(2)16_TESTS) \
	  $$(TOPTB_$(2)_TRX_ONLY)) \
	  --run rx2_z16 $$(filter-out $$(TOPTB_$(2)_RX216_FAIL),$$(TOPTB_$(2)16_TESTS) \
	  $$(TOPTB_$(2)_RX2_ONLY))

toptb-$(1)-known-fail:
	$$(if $$(TOPTB_$(2)_TRX16_FAIL)$$(TOPTB_$(2)_RX216_FAIL), \
	  -$$(TOPTB_SUBMAKE) $$(call TOPTB_BIN,trx_z16) $$(call TOPTB_BIN,rx2_z16))
	$$(if $$(TOPTB_$(2)_TRX16_FAIL)$$(TOPTB_$(2)_RX216_FAIL), \
	  -$$(TOPTB_RUN) --run trx_z16 $$(TOPTB_$(2)_TRX16_FAIL) --run rx2_z16 $$(TOPTB_$(2)_RX216_FAIL))
endef

# RUN-TIME PROGRAMMING CASES
# Code-table writes and readback, refused accesses, codes configured per bank,
# commits against paused frames, a code rewritten beside frames of the other
# bank, bank references after every error kind, every core but one parked,
# and statistics of batches under a governor limit held by filler frames
# (dv/top/tests_prog.py). They run outside CI.
TOPTB_PROG16_TESTS := prog_ct_errs prog_wsel_switch prog_cfg_bank prog_commit_pend prog_code_swap \
  prog_ref_leak prog_park_one prog_gov_pin
TOPTB_PROG_TRX_ONLY := prog_enc_reload
TOPTB_PROG_RX2_ONLY := prog_commit_both
# Known failures, each with its reason (none at present)
TOPTB_PROG_TRX16_FAIL ?=
TOPTB_PROG_RX216_FAIL ?=

$(eval $(call toptb_long_suite,prog,PROG))

# APB, CODE-TABLE, RATE-MATCHING EDGE AND STATISTICS CASES
# Register accesses refused for their strobe, address or reserved bits, random
# register and code-table traffic, a bank loaded under traffic, frames at the
# beat edges of every port, commits, aborts and snapshots placed against frame
# boundaries, and WIN_CFG writes within a window (dv/top/tests_apb.py). They
# run outside CI.
TOPTB_APB16_TESTS := apb_strobe apb_address apb_random apb_reserved rate_edges stat_window_cfg \
  irq_commit_meet abort_after_last code_table_full stat_win_burst ct_row_count ct_random \
  bank_active abort_both ct_load_busy commit_close
TOPTB_APB_TRX_ONLY := stat_snap_coded enc_w3 stat_enc_stall apb_random_long ct_random_long
# Known failures, each with its reason
TOPTB_APB_TRX16_FAIL ?=
TOPTB_APB_RX216_FAIL ?=

$(eval $(call toptb_long_suite,apb,APB))

# HARQ COMBINING (btn_fh)
# The HARQ cases of dv/top/tests_harq.py and the ordering cases of
# dv/top/tests_harq_order.py run on fh_z16 in CI.
TOPTB_HARQ16_TESTS := harq_fresh_combined harq_ir harq_b2b_empty harq_b2b_process harq_interleave \
  harq_len_err harq_window harq_snap harq_saturate harq_reset harq_tput
TOPTB_HARQ_ORDER_TESTS := harq_order_flush harq_order_wsel harq_order_move
# Known failures, each with its reason (none at present)
TOPTB_FH16_FAIL ?=
TOPTB_FH16_TESTS ?= $(filter-out $(TOPTB_FH16_FAIL),$(TOPTB_HARQ16_TESTS) $(TOPTB_HARQ_ORDER_TESTS))

# TRX TESTS ON btn_fh
# Every TRX list of trx_z16, in CI and outside, runs on fh_z16 with HARQ
# traffic off (process 0, retx 0), so every frame is fresh and its egress TUSER
# bits 31:24 read 0x40. toptb-fh-long runs the long ones alone. A test is left
# out only where btn_fh differs from btn_trx by design, each with its reason
# (none at present, because the register tests check the btn_fh map there).
TOPTB_FH_TRX_EXCLUDE :=
# Known failures, each with its reason:
# - gov_overload: every frame is bit-exact, but btn_fh cuts more frames than
#   btn_trx on the same stimulus (116 against 104 of 300), so the overload has
#   drained before the GOV_STS samples and none reads a limit below 8. Samples
#   800 cycles earlier read a limit of 3.
TOPTB_FH_TRX_FAIL ?= gov_overload
TOPTB_FH_TRX_LONG = $(filter-out $(TOPTB_FH_TRX_EXCLUDE) $(TOPTB_FH_TRX_FAIL),$(TOPTB_LONG16_TESTS) \
  $(TOPTB_STRESS_LONG) $(TOPTB_TURNOVER_LONG16))
TOPTB_FH_TRX16 = $(filter-out $(TOPTB_FH_TRX_EXCLUDE) $(TOPTB_FH_TRX_FAIL),$(TOPTB_TRX16_TESTS) \
  $(TOPTB_SCHED_TRX16) $(TOPTB_STRESS16) $(TOPTB_PROG16_TESTS) $(TOPTB_PROG_TRX_ONLY) \
  $(TOPTB_APB16_TESTS) $(TOPTB_APB_TRX_ONLY)) $(TOPTB_FH_TRX_LONG)

.PHONY: toptb-fh-trx toptb-fh-long toptb-fh-trx-known-fail

toptb-fh-trx:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,fh_z16)
	$(TOPTB_RUN) --run fh_z16 $(TOPTB_FH_TRX16)

toptb-fh-long:
	-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,fh_z16)
	$(TOPTB_RUN) --run fh_z16 $(TOPTB_FH_TRX_LONG)

toptb-fh-trx-known-fail:
	$(if $(TOPTB_FH_TRX_FAIL),-$(TOPTB_SUBMAKE) $(call TOPTB_BIN,fh_z16))
	$(if $(TOPTB_FH_TRX_FAIL),-$(TOPTB_RUN) --run fh_z16 $(TOPTB_FH_TRX_FAIL))
