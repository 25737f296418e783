foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*] {
  read_liberty $lib
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(NETLIST) {
  read_verilog $netlist
}
link_design -no_black_boxes $::env(DESIGN_NAME)
read_sdc $::env(SDC)

# COUNTS
# Each core counts as one cell here, and its own cells are in the core run.
# Unit instances are not cells, so they are left out.
set cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]
set cores [get_cells -quiet -hierarchical -filter "ref_name == btn_core" *]
puts "COUNT cells [llength $cells] macros [llength $macros] cores [llength $cores]"

# The core model carries no area, so the area of the core run is added.
set area [expr {[llength $cores] * $::env(CORE_AREA)}]
foreach cell $cells {
  set lib_cell [get_property $cell liberty_cell]
  if {[get_name $lib_cell] ne "btn_core"} {
    set area [expr {$area + [get_property $lib_cell area]}]
  }
}
puts "AREA [format %.1f $area] cores"

check_setup -verbose -unconstrained_endpoints -no_clock -loops
# WORST SLACK PER CLOCK
foreach path [find_timing_paths -path_delay max -group_path_count 1] {
  set clock [get_name [get_property $path endpoint_clock]]
  puts "SLACK $clock [format %.1f [get_property $path slack]]"
}

report_tns
report_wns
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1
report_checks -path_delay min -digits 1

# Paths through the cores' pins and the macros
if {[llength $cores] > 0} {
  puts "STAGE core_in"
  report_checks -path_delay max -to [get_pins -of_objects $cores -filter "direction == input"] \
    -fields {fanout} -digits 1
  puts "STAGE core_out"
  report_checks -path_delay max -from [get_pins -of_objects $cores -filter "direction == output"] \
    -fields {fanout} -digits 1
}
if {[llength $macros] > 0} {
  puts "STAGE macro_in"
  report_checks -path_delay max -to [get_pins -of_objects $macros -filter "direction == input"] \
    -fields {fanout} -digits 1
  puts "STAGE macro_out"
  report_checks -path_delay max -from [get_pins -of_objects $macros -filter "direction == output"] \
    -fields {fanout} -digits 1

  # The read address of the LLR buffer drives 40 tiles a bank
  set lbuf_read {}
  foreach pin [get_pins -of_objects $macros -filter "direction == input"] {
    if {[string match "*u_lbuf/*/raddr_in*" [get_full_name $pin]]} {
      lappend lbuf_read $pin
    }
  }
  if {[llength $lbuf_read] > 0} {
    puts "STAGE lbuf_read"
    report_checks -path_delay max -to $lbuf_read -fields {fanout} -digits 1
  }
}
