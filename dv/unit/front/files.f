+incdir+dv/unit/front
rtl/bza_pkg.sv
rtl/if/bza_axil_if.sv
rtl/if/bza_rd_if.sv
rtl/if/bza_axi_wr_if.sv
rtl/if/bza_job_if.sv
rtl/if/bza_jobend_if.sv
rtl/if/bza_err_if.sv
-f rtl/front/front.f
-f rtl/front/front_chk.f
dv/unit/front/tb_front.sv
