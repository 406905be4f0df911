rtl/rdg_pkg.sv
rtl/acq/rdg_acq_pkg.sv
rtl/acq/rdg_slot_table.sv
rtl/acq/rdg_acq_collect.sv
rtl/acq/rdg_acq_writer.sv
