rtl/compute/bza_compute_pkg.sv
rtl/compute/bza_prefix_add.sv
rtl/compute/bza_csa_tree.sv
rtl/compute/bza_mul_add.sv
rtl/compute/bza_exp2_table.sv
rtl/compute/bza_exp2.sv
rtl/compute/bza_acc_lane.sv
rtl/compute/bza_dot_row.sv
rtl/compute/bza_score_row.sv
rtl/compute/bza_score.sv
rtl/compute/bza_softmax_rows.sv
rtl/compute/bza_softmax.sv
rtl/compute/bza_pv_lanes.sv
rtl/compute/bza_pv_row.sv
rtl/compute/bza_pv.sv
rtl/compute/bza_compute.sv
