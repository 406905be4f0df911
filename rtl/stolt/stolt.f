rtl/rdg_pkg.sv
rtl/stolt/rdg_stolt_pkg.sv
rtl/steer/rdg_en_delay.sv
rtl/steer/rdg_mac.sv
rtl/steer/rdg_sincos_rom.sv
rtl/steer/rdg_sincos.sv
rtl/steer/rdg_rotator.sv
rtl/stolt/rdg_divide.sv
rtl/stolt/rdg_recip.sv
rtl/stolt/rdg_sinc_rom.sv
rtl/stolt/rdg_stolt_add.sv
rtl/stolt/rdg_stolt_window.sv
rtl/stolt/rdg_stolt_lane.sv
rtl/stolt/rdg_stolt.sv
rtl/stolt/rdg_stolt_sign.sv
