-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/stolt/stolt.f
rtl/seq/rdg_job_mul.sv
rtl/seq/rdg_job_const.sv
dv/units/stolt/rdg_stolt_model_pkg.sv
dv/units/steer/tb_job_const.sv
