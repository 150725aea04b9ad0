rtl/common/bza_ram_1r1w.sv
rtl/common/bza_ram_sp.sv
rtl/fetch/bza_fetch_pkg.sv
rtl/fetch/bza_fetch_fifo.sv
rtl/fetch/bza_rdport.sv
rtl/fetch/bza_reorder.sv
rtl/fetch/bza_kv_issue.sv
rtl/fetch/bza_kv_merge.sv
rtl/fetch/bza_meta_hub.sv
rtl/fetch/bza_fetch.sv
