rtl/walk/bza_walker_chk.sv
