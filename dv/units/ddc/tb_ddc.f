-f rtl/ddc/ddc.f
dv/units/ddc/rdg_ddc_model_pkg.sv
dv/units/ddc/tb_ddc.sv
