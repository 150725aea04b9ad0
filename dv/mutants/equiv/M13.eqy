[gold]
read_slang @GOLD@/rtl/bza_pkg.sv @GOLD@/rtl/compute/bza_compute_pkg.sv @GOLD@/rtl/compute/bza_prefix_add.sv @GOLD@/rtl/compute/bza_acc_lane.sv --top bza_acc_lane
prep -top bza_acc_lane

[gate]
read_slang @GATE@/rtl/bza_pkg.sv @GATE@/rtl/compute/bza_compute_pkg.sv @GATE@/rtl/compute/bza_prefix_add.sv @GATE@/rtl/compute/bza_acc_lane.sv --top bza_acc_lane
prep -top bza_acc_lane

[strategy sby]
use sby
depth 2
engine smtbmc yices
