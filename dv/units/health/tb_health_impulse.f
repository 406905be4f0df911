-f rtl/health/health.f
-f rtl/macros/macros.f
rtl/ddc/rdg_ddc_lane.sv
dv/units/health/tb_health_impulse.sv
