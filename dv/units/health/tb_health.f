-f rtl/health/health.f
-f rtl/macros/macros.f
rtl/engine/rdg_ch_mask.sv
rtl/ddc/rdg_ddc_lane.sv
dv/units/health/tb_health_impulse.sv
dv/units/health/tb_health_stats.sv
dv/units/health/tb_health_repair.sv
dv/units/health/tb_health.sv
