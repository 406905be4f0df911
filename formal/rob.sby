[options]
mode bmc
depth 36

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS --top rdg_dma_rob_fv rdg_pkg.sv rdg_ram_2p.sv rdg_dma_pkg.sv rdg_dma_rob.sv rdg_dma_rob_fv.sv
prep -top rdg_dma_rob_fv

[files]
../rtl/rdg_pkg.sv
rdg_ram_2p.sv
../rtl/dma/rdg_dma_pkg.sv
../rtl/dma/rdg_dma_rob.sv
rdg_dma_rob_fv.sv
