[tasks]
rd4 build_rd4 proof
wr4 build_wr4 proof
rd2 build_rd2 proof
wr2 build_wr2 proof
rd4_cover build_rd4
rd4_bmc
rd4_progress progress
wr4_progress progress
rd2_progress progress
wr2_progress progress

[options]
proof: mode prove
proof: depth 3
progress: mode prove
progress: depth 3
rd4_cover: mode cover
rd4_cover: depth 40
rd4_bmc: mode bmc
rd4_bmc: depth 37

[engines]
proof: smtbmc bitwuzla
rd4_cover: smtbmc bitwuzla
progress: smtbmc bitwuzla
rd4_bmc: abc bmc3

[script]
build_rd4: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=0 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
rd4_progress: read_slang -DFORMAL -DPROGRESS -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=0 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
rd4_bmc: read_slang -DFORMAL -DSKIP_INVARIANTS -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=0 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
build_wr4: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=1 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
wr4_progress: read_slang -DFORMAL -DPROGRESS -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=4 -G LANES_IN=1 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
build_rd2: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=2 -G LANES_IN=0 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
rd2_progress: read_slang -DFORMAL -DPROGRESS -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=2 -G LANES_IN=0 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
build_wr2: read_slang -DFORMAL -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=2 -G LANES_IN=1 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
wr2_progress: read_slang -DFORMAL -DPROGRESS -DSYNTHESIS --top rdg_corner_turn_fv -G NUM_LANES=2 -G LANES_IN=1 rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_64x32_fv.sv rdg_ram_2p_macro.sv rdg_corner_turn.sv rdg_corner_turn_fv.sv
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
