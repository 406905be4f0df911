rtl/rdg_pkg.sv
rtl/axi/rdg_axi_pkg.sv
-f rtl/common/common.f
rtl/axi/rdg_axi_wr.sv
rtl/axi/rdg_axi_rd.sv
rtl/axi/rdg_axi_mgr.sv
