`verilator_config

// The top-level coverage builds leave the core's datapath modules out. Their
// counters sit inside the loops of every lane and check node, which slows the
// simulation, and the core unit runs at Z = 16 hit every one of their points.
coverage_off -file "*/btn_core_lane.sv"
coverage_off -file "*/btn_core_col.sv"
coverage_off -file "*/btn_cnu_check.sv"
coverage_off -file "*/btn_core_read.sv"
