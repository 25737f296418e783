foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*] {
  read_liberty $lib
}
read_liberty $::env(RAM_LIB)
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC)

check_setup -verbose -unconstrained_endpoints -no_clock -loops
report_tns
report_wns
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1

# Register and RAM paths inside the unit
set ram_outputs [get_pins -quiet -hierarchical */o_r*data*]
report_checks -path_delay max -from [concat [all_registers -clock_pins] $ram_outputs] \
  -to [all_registers -data_pins] -group_path_count 5 -fields {fanout} -digits 1
if {[llength $ram_outputs] > 0} {
  report_checks -path_delay max -from $ram_outputs -group_path_count 2 -fields {fanout} -digits 1
}
