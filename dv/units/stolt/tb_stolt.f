-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/stolt/stolt.f
dv/units/stolt/rdg_stolt_model_pkg.sv
dv/units/stolt/tb_stolt.sv
dv/units/stolt/tb_stolt_l2.sv
dv/units/stolt/tb_stolt_nosinc.sv
