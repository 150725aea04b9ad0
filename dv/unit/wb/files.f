rtl/bza_pkg.sv
rtl/if/bza_axi_wr_if.sv
rtl/if/bza_comb_rd_if.sv
rtl/if/bza_drain_if.sv
rtl/if/bza_err_if.sv
rtl/if/bza_part_if.sv
rtl/if/bza_rd_if.sv
rtl/if/bza_retire_if.sv
rtl/if/bza_comb_if.sv
rtl/common/bza_ram_1r1w.sv
-f rtl/wb/wb.f
-f rtl/wb/wb_chk.f
dv/unit/wb/tb_wb_model.cpp
dv/unit/wb/tb_wb.sv
