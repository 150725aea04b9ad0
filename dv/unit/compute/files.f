// keep array loops rolled in the simulation model: unrolled, the 32-row build is about 11 MB of C++
--unroll-count 4
rtl/bza_pkg.sv
rtl/if/bza_kv_if.sv
rtl/if/bza_query_if.sv
rtl/if/bza_drain_if.sv
rtl/if/bza_score_if.sv
rtl/if/bza_prob_if.sv
-f rtl/compute/compute.f
dv/unit/compute/tb_compute_model.sv
dv/unit/compute/tb_compute.sv
-f rtl/compute/compute_chk.f
