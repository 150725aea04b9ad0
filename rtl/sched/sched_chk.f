rtl/sched/bza_sched_chk.sv
