rtl/bza_pkg.sv
rtl/if/bza_part_if.sv
rtl/if/bza_rd_if.sv
rtl/if/bza_query_if.sv
rtl/if/bza_retire_if.sv
rtl/if/bza_err_if.sv
rtl/common/bza_ram_1r1w.sv
rtl/qload/bza_qload_factor.sv
rtl/qload/bza_qload.sv
dv/unit/qload/tb_qload_mem_pkg.sv
dv/unit/qload/tb_qload_hub.sv
dv/unit/qload/tb_qload.sv
rtl/qload/bza_qload_chk.sv
