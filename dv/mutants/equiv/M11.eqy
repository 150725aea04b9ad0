[gold]
read_slang --keep-hierarchy @GOLD@/rtl/bza_pkg.sv @GOLD@/rtl/if/bza_part_if.sv @GOLD@/rtl/if/bza_rd_if.sv @GOLD@/rtl/if/bza_query_if.sv @GOLD@/rtl/if/bza_retire_if.sv @GOLD@/rtl/if/bza_err_if.sv @GOLD@/rtl/common/bza_ram_1r1w.sv @GOLD@/rtl/qload/bza_qload_factor.sv @GOLD@/rtl/qload/bza_qload.sv @GOLD@/dv/mutants/equiv/bza_qload_flat.sv --top bza_qload_flat
hierarchy -top bza_qload_flat
blackbox bza_ram_1r1w* bza_qload_factor*
prep -top bza_qload_flat

[gate]
read_slang --keep-hierarchy @GATE@/rtl/bza_pkg.sv @GATE@/rtl/if/bza_part_if.sv @GATE@/rtl/if/bza_rd_if.sv @GATE@/rtl/if/bza_query_if.sv @GATE@/rtl/if/bza_retire_if.sv @GATE@/rtl/if/bza_err_if.sv @GATE@/rtl/common/bza_ram_1r1w.sv @GATE@/rtl/qload/bza_qload_factor.sv @GATE@/rtl/qload/bza_qload.sv @GATE@/dv/mutants/equiv/bza_qload_flat.sv --top bza_qload_flat
hierarchy -top bza_qload_flat
blackbox bza_ram_1r1w* bza_qload_factor*
prep -top bza_qload_flat

[strategy simple]
use sat
depth 2

[strategy deep]
use sby
depth 2
engine smtbmc yices
