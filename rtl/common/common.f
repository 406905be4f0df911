rtl/common/rdg_common_pkg.sv
rtl/common/rdg_ram_1p_macro.sv
rtl/common/rdg_ram_2p_macro.sv
rtl/common/rdg_ram_1p.sv
rtl/common/rdg_ram_2p.sv
rtl/common/rdg_fifo.sv
