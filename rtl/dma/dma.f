rtl/rdg_pkg.sv
rtl/dma/rdg_dma_pkg.sv
rtl/dma/rdg_corner_turn.sv
rtl/dma/rdg_dma_rob.sv
rtl/dma/rdg_dma_rd.sv
rtl/dma/rdg_dma_wr.sv
