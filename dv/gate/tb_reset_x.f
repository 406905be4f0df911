+define+RDG_GATE
rtl/rdg_pkg.sv
-f rtl/macros/macros.f
dv/gate/tb_reset_x.sv
