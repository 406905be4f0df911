-f rtl/common/common.f
-f rtl/stolt/stolt.f
dv/units/stolt/tb_stolt_sign.sv
