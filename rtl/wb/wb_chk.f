rtl/wb/bza_wb_chk.sv
rtl/wb/bza_wb_wrq_chk.sv
rtl/wb/bza_wb_comb_chk.sv
rtl/wb/bza_wr_arb_chk.sv
rtl/wb/bza_wb_ready_chk.sv
