rtl/bza_pkg.sv
rtl/if/bza_job_if.sv
rtl/if/bza_part_if.sv
rtl/if/bza_retire_if.sv
rtl/if/bza_grant_if.sv
rtl/if/bza_jobend_if.sv
-f rtl/sched/sched.f
dv/unit/sched/tb_sched_env.sv
dv/unit/sched/tb_sched.sv
-f rtl/sched/sched_chk.f
