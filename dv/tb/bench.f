+incdir+dv/tb
+incdir+dv/model
dv/tb/rdg_tb_ctl_if.sv
dv/tb/rdg_axi_if.sv
dv/tb/rdg_apb_if.sv
dv/tb/rdg_afe_if.sv
dv/tb/rdg_tb_pkg.sv
dv/tb/rdg_axi_checker.sv
dv/tb/rdg_apb_checker.sv
dv/tb/rdg_port_x_checker.sv
dv/model/rdg_model_pkg.sv
dv/tb/tb_top.sv
