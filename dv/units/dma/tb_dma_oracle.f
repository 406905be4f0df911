-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/dma/dma.f
formal/rdg_corner_turn_fv.sv
formal/rdg_dma_rob_fv.sv
dv/units/dma/tb_dma_oracle.sv
