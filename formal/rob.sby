[tasks]
oracle
progress
cover
bmc

[options]
oracle: mode prove
oracle: depth 3
progress: mode prove
progress: depth 3
cover: mode cover
cover: depth 21
cover: vcd off
bmc: mode bmc
bmc: depth 23
bmc: aigsmt none

[engines]
oracle: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc: abc bmc3

[script]
oracle: read_slang -DFORMAL -DSYNTHESIS --top rdg_dma_rob_fv rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_256x32_fv.sv rdg_ram_2p_macro.sv rdg_ram_2p.sv rdg_dma_rob.sv rdg_dma_rob_fv.sv
progress: read_slang -DFORMAL -DPROGRESS -DSYNTHESIS --top rdg_dma_rob_fv rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_256x32_fv.sv rdg_ram_2p_macro.sv rdg_ram_2p.sv rdg_dma_rob.sv rdg_dma_rob_fv.sv
bmc: read_slang -DFORMAL -DSKIP_INVARIANTS -DSYNTHESIS --top rdg_dma_rob_fv rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_256x32_fv.sv rdg_ram_2p_macro.sv rdg_ram_2p.sv rdg_dma_rob.sv rdg_dma_rob_fv.sv
cover: read_slang -DFORMAL -DSKIP_INVARIANTS -DSYNTHESIS --top rdg_dma_rob_fv rdg_pkg.sv rdg_common_pkg.sv rdg_dma_pkg.sv rdg_sram_2p_oracle.sv rdg_sram_2p_256x32_fv.sv rdg_ram_2p_macro.sv rdg_ram_2p.sv rdg_dma_rob.sv rdg_dma_rob_fv.sv
setundef -undriven -anyseq
prep -flatten -top rdg_dma_rob_fv

[files]
../rtl/rdg_pkg.sv
../rtl/common/rdg_common_pkg.sv
../rtl/dma/rdg_dma_pkg.sv
rdg_sram_2p_oracle.sv
rdg_sram_2p_256x32_fv.sv
../rtl/common/rdg_ram_2p_macro.sv
../build/formal/rtl/rdg_ram_2p.sv
../rtl/dma/rdg_dma_rob.sv
rdg_dma_rob_fv.sv
