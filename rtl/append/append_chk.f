rtl/append/bza_append_chk.sv
rtl/append/bza_append_write_chk.sv
rtl/append/bza_tracker_chk.sv
