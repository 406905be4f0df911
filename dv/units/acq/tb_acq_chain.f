-f rtl/afe/afe.f
-f rtl/ddc/ddc.f
-f rtl/acq/acq.f
-f rtl/macros/macros.f
dv/units/ddc/rdg_ddc_model_pkg.sv
dv/units/acq/tb_acq_chain.sv
