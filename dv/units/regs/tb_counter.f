-f rtl/regs/regs.f
dv/units/regs/tb_rdg_regs_counter.sv
