rtl/fetch/bza_fetch_fifo_chk.sv
rtl/fetch/bza_rdport_chk.sv
rtl/fetch/bza_reorder_chk.sv
rtl/fetch/bza_kv_issue_chk.sv
rtl/fetch/bza_kv_merge_chk.sv
rtl/fetch/bza_meta_hub_chk.sv
