foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC)

report_tns
report_wns
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1
report_checks -path_delay min -digits 1
