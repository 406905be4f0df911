-f rtl/engine/engine.f
-f rtl/macros/macros.f
rtl/seq/rdg_job_mul.sv
rtl/seq/rdg_job_const.sv
dv/units/dma/tb_dma_mem.sv
dv/units/seq/tb_engine.sv
dv/units/seq/tb_engine_l2.sv
