-f rtl/fetch/fetch_chk.f
-f rtl/front/front_chk.f
-f rtl/sched/sched_chk.f
-f rtl/walk/walk_chk.f
-f rtl/qload/qload_chk.f
-f rtl/compute/compute_chk.f
-f rtl/wb/wb_chk.f
-f rtl/append/append_chk.f
