-f rtl/comp/comp_standalone.f
dv/units/comp/rdg_comp_model_pkg.sv
dv/units/comp/tb_comp_mem.sv
dv/units/comp/tb_comp.sv
dv/units/comp/tb_comp_l2.sv
dv/units/comp/tb_img_out.sv
dv/units/comp/tb_img_out_l2.sv
