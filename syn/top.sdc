set clock_period 3000
set io_max_delay [expr {$clock_period * 0.2}]
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $io_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]
