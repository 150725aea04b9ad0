rtl/bza_pkg.sv
rtl/if/bza_part_if.sv
rtl/if/bza_block_if.sv
rtl/if/bza_rd_if.sv
rtl/if/bza_retire_if.sv
rtl/if/bza_grant_if.sv
rtl/if/bza_err_if.sv
rtl/common/bza_ram_1r1w.sv
rtl/walk/bza_walk_pkg.sv
rtl/walk/bza_walk_prefetch.sv
rtl/walk/bza_walk_xlate.sv
rtl/walk/bza_walk_out.sv
rtl/walk/bza_walker.sv
dv/unit/walker/tb_walker_mem_pkg.sv
dv/unit/walker/tb_walker_hub.sv
dv/unit/walker/tb_walker.sv
rtl/walk/bza_walker_chk.sv
