rtl/rdg_pkg.sv
rtl/engine/rdg_engine_pkg.sv
rtl/comp/rdg_comp_pkg.sv
rtl/comp/rdg_log_rom.sv
rtl/comp/rdg_cordic.sv
rtl/comp/rdg_detect.sv
rtl/comp/rdg_comp_quad.sv
rtl/comp/rdg_comp_rd.sv
rtl/comp/rdg_comp_pack.sv
rtl/comp/rdg_comp_wr.sv
rtl/comp/rdg_compounder.sv
rtl/comp/rdg_img_out.sv
