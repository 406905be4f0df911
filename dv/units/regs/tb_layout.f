-f rtl/regs/regs.f
+incdir+dv/units/regs
dv/units/regs/rdg_apb_if.sv
dv/units/regs/rdg_regs_tb_pkg.sv
dv/units/regs/tb_rdg_regs.sv
dv/units/regs/tb_rdg_regs_layout.sv
