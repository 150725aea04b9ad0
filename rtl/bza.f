rtl/bza_pkg.sv
rtl/if/bza_axi_rd_if.sv
rtl/if/bza_axi_wr_if.sv
rtl/if/bza_axil_if.sv
rtl/if/bza_block_if.sv
rtl/if/bza_drain_if.sv
rtl/if/bza_err_if.sv
rtl/if/bza_job_if.sv
rtl/if/bza_jobend_if.sv
rtl/if/bza_kv_if.sv
rtl/if/bza_part_if.sv
rtl/if/bza_prob_if.sv
rtl/if/bza_query_if.sv
rtl/if/bza_rd_if.sv
rtl/if/bza_comb_rd_if.sv
rtl/if/bza_retire_if.sv
rtl/if/bza_grant_if.sv
rtl/if/bza_score_if.sv
rtl/if/bza_track_if.sv
rtl/if/bza_rsv_if.sv
rtl/if/bza_bypass_if.sv
rtl/if/bza_comb_if.sv
-f rtl/fetch/fetch.f
-f rtl/front/front.f
-f rtl/sched/sched.f
-f rtl/walk/walk.f
-f rtl/qload/qload.f
-f rtl/compute/compute.f
-f rtl/wb/wb.f
-f rtl/append/append.f
rtl/bza_top.sv
