# Map the row arrays to flops before matching. Kept as memories, eqy pairs their read ports
# by position, and Yosys numbers the ports of the snapshot array in a different order in the
# two builds, which shows up as a false difference in the end-state offsets.

[gold]
read_slang --keep-hierarchy @GOLD@/rtl/bza_pkg.sv @GOLD@/rtl/compute/bza_compute_pkg.sv @GOLD@/rtl/compute/bza_prefix_add.sv @GOLD@/rtl/compute/bza_mul_add.sv @GOLD@/rtl/compute/bza_exp2_table.sv @GOLD@/rtl/compute/bza_exp2.sv @GOLD@/rtl/compute/bza_acc_lane.sv @GOLD@/rtl/compute/bza_softmax_rows.sv --top bza_softmax_rows -G ROWS=2
hierarchy -top bza_softmax_rows
blackbox bza_exp2* bza_acc_lane* bza_mul_add*
prep -top bza_softmax_rows
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy @GATE@/rtl/bza_pkg.sv @GATE@/rtl/compute/bza_compute_pkg.sv @GATE@/rtl/compute/bza_prefix_add.sv @GATE@/rtl/compute/bza_mul_add.sv @GATE@/rtl/compute/bza_exp2_table.sv @GATE@/rtl/compute/bza_exp2.sv @GATE@/rtl/compute/bza_acc_lane.sv @GATE@/rtl/compute/bza_softmax_rows.sv --top bza_softmax_rows -G ROWS=2
hierarchy -top bza_softmax_rows
blackbox bza_exp2* bza_acc_lane* bza_mul_add*
prep -top bza_softmax_rows
memory_map
opt_clean

[strategy simple]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
