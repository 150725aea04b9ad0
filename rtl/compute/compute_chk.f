rtl/compute/bza_score_chk.sv
rtl/compute/bza_softmax_chk.sv
rtl/compute/bza_pv_chk.sv
