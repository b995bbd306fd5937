[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vhc_pkg.sv vhc_event_counters.sv counters_fv.sv --top counters_fv
prep -top counters_fv

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_event_counters.sv
counters_fv.sv
