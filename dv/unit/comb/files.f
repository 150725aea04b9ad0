rtl/bza_pkg.sv
rtl/if/bza_comb_if.sv
rtl/if/bza_comb_rd_if.sv
rtl/common/bza_ram_1r1w.sv
rtl/wb/bza_wb_pkg.sv
rtl/wb/bza_wb_fpadd.sv
rtl/wb/bza_wb_comb_read.sv
rtl/wb/bza_wb_comb_buf.sv
rtl/wb/bza_wb_comb_merge.sv
rtl/wb/bza_wb_comb.sv
rtl/wb/bza_wb_comb_chk.sv
dv/unit/comb/tb_comb.sv
