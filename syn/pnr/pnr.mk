# LAYOUT
# The stock flow on ASAP7 at the WC and BC corners. The core and the top are
# far past 40,000 cells, so make pnr lays them out unit by unit, all from
# syn/pnr/config.mk and syn/pnr/constraint.sdc. A run is named by its unit
# and, for a unit that the RX2 build changes, by the build (btn_disp-rx2).
# The code table, the encoder and the check-node unit are past 40,000 cells
# at Z = 16, so their parts and their own logic are laid out instead. The
# core's parts come last.
# report.tcl prints the figures of a routed run and fails on any miss.
PNR_DIR = $(abspath $(BUILD_DIR))/pnr
PNR_CONFIG = $(abspath syn/pnr)
PNR_Z ?= 16
PNR_JOBS ?= 3
PNR_RUNS ?= btn_gov btn_csr btn_stat btn_rob btn_ctab_bank btn_ctab_mask btn_ctab_commit \
  btn_ctab_own btn_enc_in btn_enc_acc btn_enc_par btn_enc_out btn_enc_own btn_disp btn_disp-rx2 \
  btn_ing btn_ing-rx2 btn_lbuf btn_lbuf-rx2 btn_csr-rx2 btn_stat-rx2 btn_rob-rx2 \
  btn_core_col btn_core_channel btn_core_read btn_core_lane btn_cnu_check btn_cnu_own \
  btn_core_stage btn_core_turn btn_core_unload btn_core_map btn_core_code btn_core_own
PNR_FLOW = env TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile NUM_CORES=$(PNR_JOBS) \
  DESIGN_CONFIG=$(PNR_CONFIG)/config.mk
PNR_CORE = $(PNR_FLOW) WORK_HOME=$(PNR_DIR)/core PNR_UNIT=btn_core
PNR_TOP = $(PNR_FLOW) WORK_HOME=$(PNR_DIR)/top PNR_CORES=2 PNR_BLACKBOX=btn_core PNR_SUFFIX=_rest
PNR_UNIT = $(PNR_FLOW) WORK_HOME=$(PNR_DIR)/unit PNR_Z=$(PNR_Z)

# Wall-clock time and peak memory of a flow run, from its time file
pnr_time = awk '/Elapsed \(wall/ {time = $$NF} /Maximum resident/ {peak = $$NF} \
  END {printf "$(2) run time %s peak memory %.1f GB\n", time, peak / 1048576}' $(1)

# The report's lines start with the design name, PASS or FAIL
pnr_report = status=0; $(1) run RUN_SCRIPT=$(PNR_CONFIG)/report.tcl RUN_LOG_NAME_STEM=pnr_report \
  > $(2) 2>&1 || status=1; grep -E '^(btn_|PASS|FAIL)' $(2) || tail -20 $(2); exit $$status

.PHONY: pnr pnr-core pnr-size
pnr: $(addprefix pnr-unit-,$(PNR_RUNS))

pnr-unit-%: unit = $(word 1,$(subst -, ,$*))
pnr-unit-%: build = $(or $(word 2,$(subst -, ,$*)),trx)
pnr-unit-%:
	mkdir -p $(PNR_DIR)/unit
	/usr/bin/time -v -o $(PNR_DIR)/unit/flow_$*.time $(PNR_UNIT) PNR_UNIT=$(unit) PNR_BUILD=$(build)
	@$(call pnr_time,$(PNR_DIR)/unit/flow_$*.time,$*)
	@$(call pnr_report,$(PNR_UNIT) PNR_UNIT=$(unit) PNR_BUILD=$(build),$(PNR_DIR)/unit/report_$*_z$(PNR_Z).log)

# The whole core at PNR_Z, for a machine that can route it
pnr-core:
	mkdir -p $(PNR_DIR)/core
	/usr/bin/time -v -o $(PNR_DIR)/core/flow_z$(PNR_Z).time $(PNR_CORE) PNR_Z=$(PNR_Z)
	@$(call pnr_report,$(PNR_CORE) PNR_Z=$(PNR_Z),$(PNR_DIR)/core/report_z$(PNR_Z).log)

# SIZING
# Synthesis only, for the cell counts that choose between whole, reduced and
# unit-by-unit runs: the core, and the rest of the top with two cores as
# black boxes
pnr-size:
	$(PNR_CORE) PNR_Z=$(PNR_Z) synth
	$(PNR_TOP) PNR_Z=$(PNR_Z) synth
	grep -H "cells$$" $(PNR_DIR)/*/reports/asap7/*_z$(PNR_Z)*/base/synth_stat.txt
