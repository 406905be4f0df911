-f rtl/common/common.f
-f rtl/steer/steer.f
dv/units/stolt/rdg_stolt_model_pkg.sv
dv/units/steer/tb_steer.sv
dv/units/steer/tb_steer_l2.sv
