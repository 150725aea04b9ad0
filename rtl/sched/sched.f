rtl/sched/bza_sched_flag_next.sv
rtl/sched/bza_sched_count.sv
rtl/sched/bza_sched_queue.sv
rtl/sched/bza_sched_issue.sv
rtl/sched/bza_sched_grant.sv
rtl/sched/bza_sched_track.sv
rtl/sched/bza_sched.sv
