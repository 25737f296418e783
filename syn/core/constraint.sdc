current_design $::env(DESIGN_NAME)

set clk_period 2500
set io_delay [expr {$clk_period * 0.2}]

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# The reset is left untimed until placement buffers its fanout.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "i_rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay $io_delay -clock core_clock $data_inputs
set_output_delay $io_delay -clock core_clock [all_outputs]
