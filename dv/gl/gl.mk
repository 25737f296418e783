# GATE LEVEL
# The TRX top with two cores at GL_Z, every unit from the flow's synthesis and
# the RAM macros from their models. The core is synthesized once for both
# instances, and the rest of the top with the cores as black boxes. Both runs
# keep their larger modules, so each distinct module is mapped and compiled
# once.
GL_Z ?= 4
GL_DIR = $(abspath $(BUILD_DIR))/gl
GL_FLOW_DIR = $(GL_DIR)/flow
GL_FLOW = env TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath dv/gl/config.mk) WORK_HOME=$(GL_FLOW_DIR) GL_Z=$(GL_Z) NUM_CORES=1
gl_synth = $(GL_FLOW_DIR)/results/asap7/gl_$(1)_z$(GL_Z)/base/1_2_yosys.v
GL_NETLIST = $(GL_DIR)/z$(GL_Z)/btn_trx.v
GL_SOURCES = $(wildcard rtl/*.sv rtl/*.f) $(addprefix dv/gl/,config.mk canonicalize.tcl merge_modules.py)

GL_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_STDCELL)/*RVT*.v) $(GL_STDCELL)/empty.v
GL_MACROS = $(wildcard rtl/macros/*.sv)

.PHONY: gl gl-reset gl-test gl-netlist
gl: gl-reset gl-test
gl-netlist: $(GL_NETLIST)

# SYNTHESIS
# The two runs are independent and can go in parallel (make -j2)
$(GL_FLOW_DIR)/results/asap7/gl_%_z$(GL_Z)/base/1_2_yosys.v: $(GL_SOURCES)
	mkdir -p $(GL_FLOW_DIR)
	/usr/bin/time -v -o $(GL_FLOW_DIR)/synth_$*.time $(GL_FLOW) GL_PART=$* $@

# The flow writes the RTL parameters on each black-box core. Neither
# simulator accepts them on the core's netlist, so they are cut from the
# instances.
$(GL_NETLIST): $(call gl_synth,rest) $(call gl_synth,core)
	mkdir -p $(@D)
	perl -0pe 's/\n(\s*btn_core) #\(.*?\n\s*\) /\n$$1 /gs' $< > $@.tmp
	cat $(call gl_synth,core) >> $@.tmp
	mv $@.tmp $@

# RESET FROM X
gl-reset: $(GL_NETLIST)
	mkdir -p $(GL_DIR)/z$(GL_Z)/reset
	/usr/bin/time -v -o $(GL_DIR)/z$(GL_Z)/reset/build.time \
	  iverilog -g2012 -o $(GL_DIR)/z$(GL_Z)/reset/sim -s btn_gl_reset_tb \
	  -P btn_gl_reset_tb.Z=$(GL_Z) dv/gl/btn_gl_reset_tb.sv $(GL_NETLIST) $(GL_MACROS) \
	  $(GL_CELLS) > $(GL_DIR)/z$(GL_Z)/reset/build.log 2>&1 || \
	  (tail -20 $(GL_DIR)/z$(GL_Z)/reset/build.log; exit 1)
	/usr/bin/time -v -o $(GL_DIR)/z$(GL_Z)/reset/run.time \
	  vvp -n $(GL_DIR)/z$(GL_Z)/reset/sim > $(GL_DIR)/z$(GL_Z)/reset/sim.log 2>&1
	grep -E '^(after reset|ERROR|TEST)' $(GL_DIR)/z$(GL_Z)/reset/sim.log
	grep -q '^TEST PASSED' $(GL_DIR)/z$(GL_Z)/reset/sim.log

# TOP-LEVEL TEST
# Verilator cannot read the platform's flop models, which are UDP tables, so
# Yosys writes flop models from the Liberty file in their place. The bound
# assertions name RTL signals and are left out. The netlist has no
# parameters, so the bench's Z and NUM_CORES on it are ignored
# (PINNOTFOUND).
#
# Verilator does not get through the whole netlist as one model, so the
# modules in dv/gl/hier.vlt are verilated as hierarchical blocks, each once
# for all its instances. Verilator would hold the whole parsed design while
# its make runs the blocks, so it only writes the plan (MAKE=true) and the
# blocks are run after it exits. Every block run parses the whole netlist
# again, so they run one at a time. Each run writes C++ only (no --binary,
# whose build would run serially inside the top's run), and the C++ is
# compiled in parallel afterwards, unoptimized because the test is short.
GL_SEQ_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
GL_TEST_DIR = $(GL_DIR)/z$(GL_Z)/test
GL_CONFIG = trx_z$(GL_Z)_c2
GL_TB = $(GL_TEST_DIR)/$(GL_CONFIG)/obj/btn_top_tb
GL_PLAIN_NETLIST = $(GL_DIR)/z$(GL_Z)/btn_trx_plain.v
GL_VERILATOR_CELLS = $(filter-out %SEQ_RVT_TT_220101.v,$(GL_CELLS)) $(GL_DIR)/seq_cells.v
GL_JOBS ?= 3
GL_TESTS ?= rates

# Verilator does not match a hierarchical block by an escaped name or by a
# name with a double underscore, so the module names that the flow writes
# from the instance paths are made plain
$(GL_PLAIN_NETLIST): $(GL_NETLIST)
	perl -pe 's/\\(btn_\w+)\$$(\S+) /my ($$m, $$p) = ($$1, $$2); $$p =~ s|\W+|_|g; "$${m}_at_$$p "/ge' \
	  $< > $@.tmp
	mv $@.tmp $@

$(GL_DIR)/seq_cells.v: $(GL_SEQ_LIB)
	mkdir -p $(@D)
	$(YOSYS) -q -p 'read_liberty -ignore_miss_func $<; write_verilog -noattr $@'

$(GL_TB): $(GL_PLAIN_NETLIST) $(GL_DIR)/seq_cells.v dv/gl/hier.vlt dv/top/btn_tb_pkg.sv dv/top/btn_top_tb.sv
	rm -rf $(GL_TEST_DIR)/$(GL_CONFIG)
	mkdir -p $(GL_TEST_DIR)/$(GL_CONFIG)
	MAKE=true /usr/bin/time -v -o $(GL_TEST_DIR)/$(GL_CONFIG)/plan.time \
	  $(VERILATOR) --cc --exe --main --timing --x-initial unique --x-assign unique -Wno-fatal \
	  -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-PINNOTFOUND --timescale 1ns/1ps \
	  --top-module btn_top_tb -GZ=$(GL_Z) -GNUM_CORES=2 --hierarchical \
	  dv/gl/hier.vlt rtl/btn_pkg.sv dv/top/btn_tb_pkg.sv dv/top/btn_top_tb.sv $(GL_PLAIN_NETLIST) \
	  $(GL_MACROS) \
	  $(GL_VERILATOR_CELLS) \
	  --Mdir $(GL_TEST_DIR)/$(GL_CONFIG)/obj -o btn_top_tb \
	  > $(GL_TEST_DIR)/$(GL_CONFIG)/plan.log 2>&1 || \
	  (tail -20 $(GL_TEST_DIR)/$(GL_CONFIG)/plan.log; exit 1)
	/usr/bin/time -v -o $(GL_TEST_DIR)/$(GL_CONFIG)/verilate.time \
	  $(MAKE) -C $(GL_TEST_DIR)/$(GL_CONFIG)/obj -f Vbtn_top_tb_hier.mk -j 1 \
	  hier_verilation > $(GL_TEST_DIR)/$(GL_CONFIG)/verilate.log 2>&1 || \
	  (tail -20 $(GL_TEST_DIR)/$(GL_CONFIG)/verilate.log; exit 1)
	/usr/bin/time -v -o $(GL_TEST_DIR)/$(GL_CONFIG)/build.time \
	  $(MAKE) -C $(GL_TEST_DIR)/$(GL_CONFIG)/obj -f Vbtn_top_tb_hier.mk -j $(GL_JOBS) OPT_FAST=-O0 \
	  OPT_SLOW=-O0 hier_build > $(GL_TEST_DIR)/$(GL_CONFIG)/build.log 2>&1 || \
	  (tail -20 $(GL_TEST_DIR)/$(GL_CONFIG)/build.log; exit 1)

gl-test: $(GL_TB)
	cd dv/top && /usr/bin/time -v -o $(GL_TEST_DIR)/run.time \
	  $(PYTHON) top_tests.py --build-dir $(GL_TEST_DIR) --run $(GL_CONFIG) $(GL_TESTS)
