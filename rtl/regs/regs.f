rtl/rdg_pkg.sv
rtl/regs/rdg_reg_pkg.sv
rtl/regs/rdg_regs_counter.sv
rtl/regs/rdg_regs_chan_counters.sv
rtl/regs/rdg_regs_named.sv
rtl/regs/rdg_regs.sv
