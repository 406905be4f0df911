[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top rdg_slot_table_fv rdg_pkg.sv rdg_slot_table.sv rdg_slot_table_fv.sv
prep -flatten -top rdg_slot_table_fv

[files]
../rtl/rdg_pkg.sv
../rtl/acq/rdg_slot_table.sv
rdg_slot_table_fv.sv
