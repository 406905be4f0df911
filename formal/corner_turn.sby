[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=0 rdg_pkg.sv rdg_ram_2p.sv rdg_ram_2p_macro.sv rdg_dma_pkg.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
prep -top rdg_corner_turn_fv

[files]
../rtl/rdg_pkg.sv
rdg_ram_2p.sv
rdg_ram_2p_macro.sv
../rtl/dma/rdg_dma_pkg.sv
../rtl/dma/rdg_corner_turn.sv
rdg_corner_turn_fv.sv
