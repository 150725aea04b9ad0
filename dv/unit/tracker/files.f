rtl/bza_pkg.sv
rtl/if/bza_rsv_if.sv
rtl/if/bza_track_if.sv
rtl/append/bza_tracker.sv
rtl/append/bza_tracker_chk.sv
dv/unit/tracker/tb_tracker.sv
