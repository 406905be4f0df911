-f rtl/seq/seq.f
rtl/steer/rdg_mac.sv
rtl/steer/rdg_sincos_rom.sv
rtl/steer/rdg_sincos.sv
rtl/acq/rdg_slot_table.sv
dv/units/seq/tb_seq.sv
