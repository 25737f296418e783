current_design $::env(DESIGN_NAME)

set clk_period 2500
set io_delay [expr {$clk_period * 0.3}]

create_clock -name unit_clock -period $clk_period [get_ports i_clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay $io_delay -clock unit_clock $data_inputs
set_output_delay $io_delay -clock unit_clock [all_outputs]
