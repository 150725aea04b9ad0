set clock_period 3000
set io_max_delay [expr {$clock_period * 0.2}]
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are measured from the clock pin of one flop of the block. Every port meets
# a flop of a neighbouring unit on the same clock tree, so after clock tree synthesis the
# delays start and end at that tree's insertion delay, at each corner, and not at the
# ideal clock edge.
set reference {}
foreach pin [get_pins -hierarchical */CLK] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [get_full_name $pin]
    break
  }
}
set reference_args [expr {$reference eq "" ? {} : [list -reference_pin [get_pins $reference]]}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max_delay -clock clk {*}$reference_args $data_inputs
set_input_delay -min $io_min_delay -clock clk {*}$reference_args $data_inputs
set_output_delay -max $io_max_delay -clock clk {*}$reference_args [all_outputs]
set_output_delay -min $io_min_delay -clock clk {*}$reference_args [all_outputs]
