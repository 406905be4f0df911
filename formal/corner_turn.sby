[tasks]
rd4
wr4
rd2
wr2
rd4_cover rd4

[options]
~rd4_cover: mode prove
~rd4_cover: depth 3
rd4_cover: mode cover
rd4_cover: depth 40

[engines]
smtbmc bitwuzla

[script]
rd4: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=0 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
wr4: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=1 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
rd2: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=2 -G LANES_IN=0 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
wr2: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=2 -G LANES_IN=1 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
setundef -undriven -anyseq
prep -flatten -top rdg_corner_turn_fv

[files]
../rtl/rdg_pkg.sv
../rtl/common/rdg_common_pkg.sv
../rtl/dma/rdg_dma_pkg.sv
rdg_sram_2p_oracle.sv
rdg_sram_2p_64x32_fv.sv
../rtl/common/rdg_ram_2p_macro.sv
../rtl/dma/rdg_corner_turn.sv
rdg_corner_turn_fv.sv
