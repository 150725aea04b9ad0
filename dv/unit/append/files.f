rtl/bza_pkg.sv
rtl/append/bza_append_pkg.sv
rtl/append/bza_append_div.sv
rtl/append/bza_append_lane.sv
dv/unit/append/tb_append.sv
