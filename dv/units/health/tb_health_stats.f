-f rtl/health/health.f
dv/units/health/tb_health_stats.sv
