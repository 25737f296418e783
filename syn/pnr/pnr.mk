# LAYOUT
# The stock flow on ASAP7 at the WC and BC corners. Each design runs in its
# own folder under build/pnr, and report.tcl prints its figures and fails on
# any miss. The core and the rest of the top run apart, at the reduced size
# PNR_Z, and the top reads the core's abstract as a macro.
PNR_DIR = $(abspath $(BUILD_DIR))/pnr
PNR_CONFIG = $(abspath syn/pnr)
PNR_Z ?= 4
PNR_JOBS ?= 4
PNR_FLOW = env TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile NUM_CORES=$(PNR_JOBS)
PNR_CORE = $(PNR_FLOW) DESIGN_CONFIG=$(PNR_CONFIG)/core/config.mk WORK_HOME=$(PNR_DIR)/core
PNR_TOP = $(PNR_FLOW) DESIGN_CONFIG=$(PNR_CONFIG)/top/config.mk WORK_HOME=$(PNR_DIR)/top \
  PNR_CORES=2 PNR_BLACKBOX=btn_core PNR_SUFFIX=_rest
PNR_CORE_RESULTS = $(PNR_DIR)/core/results/asap7/btn_core_z$(PNR_Z)/base

# The report's lines start with the design name, PASS or FAIL
pnr_report = status=0; $(1) run RUN_SCRIPT=$(PNR_CONFIG)/report.tcl RUN_LOG_NAME_STEM=pnr_report \
  > $(2) 2>&1 || status=1; grep -E '^(btn_|PASS|FAIL)' $(2) || tail -20 $(2); exit $$status

.PHONY: pnr pnr-core pnr-top pnr-report
pnr: pnr-core pnr-top
	$(MAKE) pnr-report

pnr-core:
	mkdir -p $(PNR_DIR)/core
	/usr/bin/time -v -o $(PNR_DIR)/core/flow_z$(PNR_Z).time $(PNR_CORE) PNR_Z=$(PNR_Z)
	$(PNR_CORE) PNR_Z=$(PNR_Z) generate_abstract

pnr-top: pnr-core
	mkdir -p $(PNR_DIR)/top
	/usr/bin/time -v -o $(PNR_DIR)/top/flow_z$(PNR_Z).time $(PNR_TOP) PNR_Z=$(PNR_Z) \
	  PNR_CORE_RESULTS=$(PNR_CORE_RESULTS)

pnr-report:
	@$(call pnr_report,$(PNR_CORE) PNR_Z=$(PNR_Z),$(PNR_DIR)/core/report_z$(PNR_Z).log)
	@$(call pnr_report,$(PNR_TOP) PNR_Z=$(PNR_Z) PNR_CORE_RESULTS=$(PNR_CORE_RESULTS), \
	  $(PNR_DIR)/top/report_z$(PNR_Z).log)

# SIZING
# Synthesis only, for the cell counts that choose between whole, reduced and
# unit-by-unit runs
pnr-size:
	$(PNR_CORE) PNR_Z=$(SIZE_Z) synth
	$(PNR_TOP) PNR_Z=$(SIZE_Z) synth
	grep -H "Chip area\|cells$$" $(PNR_DIR)/*/reports/asap7/*_z$(SIZE_Z)*/base/synth_stat.txt

# GATE LEVEL
# The netlist of the TRX top with two cores at Z = 16, put together from the
# synthesis of the core and of the rest of the top
GL_DIR = $(abspath $(BUILD_DIR))/gl
GL_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_STDCELL)/*RVT*.v) $(GL_STDCELL)/empty.v
GL_MACROS = $(filter-out %_model.sv,$(wildcard rtl/macros/*.sv)) $(wildcard rtl/macros/*_model.sv)
GL_CORE = $(PNR_DIR)/core/results/asap7/btn_core_z16/base/1_2_yosys.v
GL_REST = $(PNR_DIR)/top/results/asap7/btn_trx_z16_c2_rest/base/1_2_yosys.v
GL_NETLIST = $(GL_REST) $(GL_CORE)

$(GL_CORE):
	$(PNR_CORE) PNR_Z=16 synth
$(GL_REST):
	$(PNR_TOP) PNR_Z=16 synth

.PHONY: gl gl-reset gl-test
gl: gl-reset gl-test

gl-reset: $(GL_NETLIST)
	mkdir -p $(GL_DIR)/reset
	iverilog -g2012 -o $(GL_DIR)/reset/sim -s btn_gl_reset_tb dv/gl/btn_gl_reset_tb.sv \
	  $(GL_NETLIST) $(GL_MACROS) $(GL_CELLS) > $(GL_DIR)/reset/build.log 2>&1 || \
	  (tail -20 $(GL_DIR)/reset/build.log; exit 1)
	vvp -n $(GL_DIR)/reset/sim > $(GL_DIR)/reset/sim.log 2>&1
	grep -E '^(after reset|ERROR|TEST)' $(GL_DIR)/reset/sim.log
	grep -q '^TEST PASSED' $(GL_DIR)/reset/sim.log
