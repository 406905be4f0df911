-f rtl/health/health.f
-f rtl/macros/macros.f
rtl/engine/rdg_ch_mask.sv
dv/units/health/tb_health_repair.sv
