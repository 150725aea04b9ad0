rtl/wb/bza_wb_pkg.sv
rtl/wb/bza_wb_lse_table.sv
rtl/wb/bza_wb_fpadd.sv
rtl/wb/bza_wb_tofp.sv
rtl/wb/bza_wb_div_lane.sv
rtl/wb/bza_wb_lse.sv
rtl/wb/bza_wb_div.sv
rtl/wb/bza_wb_conv.sv
rtl/wb/bza_wb_ser.sv
rtl/wb/bza_wb_wrq.sv
rtl/wb/bza_wb_wr.sv
rtl/wb/bza_wb_comb_read.sv
rtl/wb/bza_wb_comb_buf.sv
rtl/wb/bza_wb_comb_merge.sv
rtl/wb/bza_wb_comb.sv
rtl/wb/bza_wb_ready.sv
rtl/wb/bza_wb.sv
rtl/wb/bza_wr_arb.sv
