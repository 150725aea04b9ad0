rtl/qload/bza_qload_factor.sv
rtl/qload/bza_qload.sv
