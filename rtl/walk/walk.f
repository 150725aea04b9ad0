rtl/walk/bza_walk_pkg.sv
rtl/walk/bza_walk_prefetch.sv
rtl/walk/bza_walk_xlate.sv
rtl/walk/bza_walk_out.sv
rtl/walk/bza_walker.sv
