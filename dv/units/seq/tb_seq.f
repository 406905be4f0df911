-f rtl/seq/seq.f
rtl/acq/rdg_slot_table.sv
dv/units/seq/tb_seq.sv
dv/units/seq/tb_seq_nosinc.sv
