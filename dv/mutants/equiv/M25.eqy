[gold]
read_slang @GOLD@/rtl/bza_pkg.sv @GOLD@/rtl/sched/bza_sched_track.sv --top bza_sched_track
prep -top bza_sched_track

[gate]
read_slang @GATE@/rtl/bza_pkg.sv @GATE@/rtl/sched/bza_sched_track.sv --top bza_sched_track
prep -top bza_sched_track

[strategy sby]
use sby
depth 2
engine smtbmc yices
