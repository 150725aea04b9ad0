[gold]
read_slang @GOLD@/rtl/bza_pkg.sv @GOLD@/rtl/compute/bza_compute_pkg.sv @GOLD@/rtl/compute/bza_prefix_add.sv @GOLD@/rtl/compute/bza_mul_add.sv @GOLD@/rtl/compute/bza_exp2_table.sv @GOLD@/rtl/compute/bza_exp2.sv @GOLD@/rtl/compute/bza_acc_lane.sv @GOLD@/rtl/compute/bza_softmax_rows.sv --top bza_softmax_rows -G ROWS=2
prep -top bza_softmax_rows

[gate]
read_slang @GATE@/rtl/bza_pkg.sv @GATE@/rtl/compute/bza_compute_pkg.sv @GATE@/rtl/compute/bza_prefix_add.sv @GATE@/rtl/compute/bza_mul_add.sv @GATE@/rtl/compute/bza_exp2_table.sv @GATE@/rtl/compute/bza_exp2.sv @GATE@/rtl/compute/bza_acc_lane.sv @GATE@/rtl/compute/bza_softmax_rows.sv --top bza_softmax_rows -G ROWS=2
prep -top bza_softmax_rows

[strategy sby]
use sby
depth 2
engine smtbmc yices
