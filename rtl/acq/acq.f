rtl/rdg_pkg.sv
rtl/acq/rdg_acq_pkg.sv
-f rtl/common/common.f
rtl/acq/rdg_slot_table.sv
rtl/acq/rdg_acq_collect.sv
rtl/acq/rdg_acq_pace.sv
rtl/acq/rdg_acq_writer.sv
