foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
set ::env(DESIGN_NAME) $::env(TOP)
read_sdc $::env(SDC)

proc report_stage {name pattern} {
  set pins [get_pins -quiet -hierarchical $pattern]
  if {[llength $pins] > 0} {
    puts "STAGE $name"
    report_checks -path_delay max -to $pins -fields {fanout} -digits 1
  }
}

report_tns
report_wns
report_checks -path_delay max -group_path_count 10 -format end

report_stage P0 {*p1_*_r*/D}
report_stage P1 {*p2_*_r*/D}
report_stage P2 {*group_min_r*/D}
report_stage P3 {*p4_msg_r*/D}
report_stage P4 {*app_r*/D}
report_stage P4_control {*state_r*/D}
report_stage unload {*flips_r*/D}
