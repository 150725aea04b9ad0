`verilator_config

// bound checkers are not part of the design, which rtl/bza.f lists
coverage_off -file "*rtl/*_chk.sv"

// constant functions, evaluated during elaboration only
coverage_off -file "*rtl/compute/bza_csa_tree.sv" -lines 17-21
coverage_off -file "*rtl/compute/bza_prefix_add.sv" -lines 10-14

// every call of these functions is counted on their first line, but Verilator 5.052 never counts the
// blocks of their if chains, whose arms all end in return, though every call takes one arm
coverage_off -file "*rtl/wb/bza_wb_div_lane.sv" -lines 30-36
coverage_off -file "*rtl/wb/bza_wb_div_lane.sv" -lines 129-137
