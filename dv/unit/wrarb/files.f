rtl/bza_pkg.sv
rtl/if/bza_axi_wr_if.sv
rtl/wb/bza_wr_arb.sv
rtl/wb/bza_wr_arb_chk.sv
dv/unit/wrarb/tb_wrarb.sv
