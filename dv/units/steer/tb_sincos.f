rtl/rdg_pkg.sv
rtl/stolt/rdg_stolt_pkg.sv
rtl/steer/rdg_mac.sv
rtl/steer/rdg_sincos_rom.sv
rtl/steer/rdg_sincos.sv
dv/units/stolt/rdg_stolt_model_pkg.sv
dv/units/steer/tb_sincos.sv
