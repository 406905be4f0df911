-f rtl/health/health.f
-f rtl/macros/macros.f
dv/units/health/tb_health_stats.sv
