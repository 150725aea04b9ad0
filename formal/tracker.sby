[tasks]
kind
pdr

[options]
mode prove
kind: depth 2
kind: timeout 300
pdr: timeout 1800

[engines]
kind: smtbmc yices
pdr: abc pdr

[script]
read_slang -D FORMAL bza_pkg.sv bza_rsv_if.sv bza_track_if.sv bza_tracker.sv bza_tracker_chk.sv bza_tracker_proof.sv --top bza_tracker_proof
prep -top bza_tracker_proof

[files]
../rtl/bza_pkg.sv
../rtl/if/bza_rsv_if.sv
../rtl/if/bza_track_if.sv
../rtl/append/bza_tracker.sv
../rtl/append/bza_tracker_chk.sv
bza_tracker_proof.sv
