rtl/rdg_pkg.sv
rtl/afe/rdg_afe_pkg.sv
rtl/ddc/rdg_ddc_pkg.sv
rtl/health/rdg_health_pkg.sv
rtl/health/rdg_health_impulse.sv
rtl/health/rdg_health_stats.sv
