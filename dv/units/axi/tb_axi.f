-f rtl/axi/axi.f
dv/units/axi/tb_axi_mgr.sv
