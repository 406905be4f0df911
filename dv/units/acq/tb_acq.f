-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/acq/acq.f
dv/units/acq/tb_acq_writer.sv
