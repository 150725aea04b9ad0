rtl/qload/bza_qload_chk.sv
