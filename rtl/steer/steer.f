rtl/rdg_pkg.sv
rtl/stolt/rdg_stolt_pkg.sv
rtl/steer/rdg_en_delay.sv
rtl/steer/rdg_mac.sv
rtl/steer/rdg_sincos_rom.sv
rtl/steer/rdg_sincos.sv
rtl/steer/rdg_rotator.sv
rtl/steer/rdg_nco.sv
rtl/steer/rdg_steer.sv
