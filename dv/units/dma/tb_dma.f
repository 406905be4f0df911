-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/dma/dma.f
dv/units/dma/tb_dma_mem.sv
dv/units/dma/tb_dma.sv
dv/units/dma/tb_dma_l2.sv
