rtl/rdg_pkg.sv
rtl/afe/rdg_afe_pkg.sv
rtl/ddc/rdg_ddc_pkg.sv
rtl/engine/rdg_engine_pkg.sv
rtl/health/rdg_health_pkg.sv
-f rtl/common/common.f
rtl/health/rdg_health_impulse.sv
rtl/health/rdg_health_stats.sv
rtl/health/rdg_health_vector.sv
rtl/health/rdg_health_rotate.sv
rtl/health/rdg_health_linear.sv
rtl/health/rdg_health_repair.sv
