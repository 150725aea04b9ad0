rtl/append/bza_append_pkg.sv
rtl/append/bza_append_div.sv
rtl/append/bza_append_lane.sv
rtl/append/bza_append_quant.sv
rtl/append/bza_append_bypass.sv
rtl/append/bza_append_read.sv
rtl/append/bza_append_rsv.sv
rtl/append/bza_append_write.sv
rtl/append/bza_append.sv
rtl/append/bza_tracker.sv
