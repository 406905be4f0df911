-f rtl/common/common.f
-f rtl/axi/axi.f
dv/units/axi/tb_axi_mgr.sv
