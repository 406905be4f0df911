rtl/rdg_pkg.sv
rtl/afe/rdg_afe_pkg.sv
rtl/acq/rdg_acq_pkg.sv
rtl/health/rdg_health_pkg.sv
-f rtl/common/common.f
rtl/health/rdg_health_stats.sv
rtl/acq/rdg_slot_table.sv
rtl/acq/rdg_acq_collect.sv
rtl/acq/rdg_acq_pace.sv
rtl/acq/rdg_acq_track.sv
rtl/acq/rdg_acq_header.sv
rtl/acq/rdg_acq_writer.sv
