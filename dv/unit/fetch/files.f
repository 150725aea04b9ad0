rtl/bza_pkg.sv
rtl/if/bza_axi_rd_if.sv
rtl/if/bza_block_if.sv
rtl/if/bza_rd_if.sv
rtl/if/bza_comb_rd_if.sv
rtl/if/bza_kv_if.sv
rtl/if/bza_retire_if.sv
rtl/if/bza_err_if.sv
rtl/if/bza_track_if.sv
rtl/if/bza_bypass_if.sv
-f rtl/fetch/fetch.f
dv/unit/fetch/tb_fetch_pkg.sv
dv/unit/fetch/tb_fetch_axi_mem.sv
dv/unit/fetch/tb_fetch_meta_req.sv
dv/unit/fetch/tb_fetch_comb_req.sv
dv/unit/fetch/tb_fetch.sv
-f rtl/fetch/fetch_chk.f
