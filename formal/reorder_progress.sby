[tasks]
kind
pdr
cover

[options]
kind: mode prove
pdr: mode prove
cover: mode cover
cover: depth 16
kind: depth 12
kind: timeout 300
pdr: timeout 1800

[engines]
kind: smtbmc yices
cover: smtbmc yices
pdr: abc pdr

[script]
~pdr: read_slang -D FORMAL --blackboxed-module bza_ram_1r1w bza_pkg.sv bza_fetch_pkg.sv bza_ram_1r1w.sv bza_reorder.sv bza_reorder_fv.sv bza_reorder_progress.sv --top bza_reorder
pdr: read_slang -D FORMAL -D PROGRESS_LIMIT_W=6 --blackboxed-module bza_ram_1r1w bza_pkg.sv bza_fetch_pkg.sv bza_ram_1r1w.sv bza_reorder.sv bza_reorder_fv.sv bza_reorder_progress.sv --top bza_reorder
prep -top bza_reorder
cutpoint -blackbox

[files]
../rtl/bza_pkg.sv
../rtl/fetch/bza_fetch_pkg.sv
../rtl/common/bza_ram_1r1w.sv
../rtl/fetch/bza_reorder.sv
bza_reorder_fv.sv
bza_reorder_progress.sv
