rtl/rdg_pkg.sv
rtl/afe/rdg_afe_pkg.sv
rtl/ddc/rdg_ddc_pkg.sv
rtl/common/rdg_common_pkg.sv
rtl/engine/rdg_engine_pkg.sv
rtl/health/rdg_health_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/health/rdg_health_impulse.sv
rtl/health/rdg_health_stats.sv
rtl/health/rdg_health_repair.sv
rtl/engine/rdg_ch_mask.sv
dv/units/health/tb_health_impulse.sv
dv/units/health/tb_health_stats.sv
dv/units/health/tb_health_repair.sv
dv/units/health/tb_health.sv
