-f rtl/acq/acq.f
-f rtl/macros/macros.f
dv/units/acq/tb_acq_writer.sv
dv/units/acq/tb_acq_writer_health.sv
