-f rtl/common/common.f
-f rtl/macros/macros.f
dv/units/common/rdg_ram_1p_checker.sv
dv/units/common/rdg_ram_2p_checker.sv
dv/units/common/rdg_fifo_checker.sv
dv/units/common/tb_rdg_ram_1p.sv
dv/units/common/tb_rdg_ram_2p.sv
dv/units/common/tb_rdg_fifo.sv
dv/units/common/tb_rdg_ram_macros.sv
