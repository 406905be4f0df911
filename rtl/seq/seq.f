rtl/rdg_pkg.sv
rtl/regs/rdg_reg_pkg.sv
rtl/axi/rdg_axi_pkg.sv
rtl/stolt/rdg_stolt_pkg.sv
rtl/engine/rdg_engine_pkg.sv
rtl/seq/rdg_seq_pkg.sv
rtl/seq/rdg_job_mul.sv
rtl/seq/rdg_job_const.sv
rtl/seq/rdg_desc_fetch.sv
rtl/seq/rdg_desc_check.sv
rtl/seq/rdg_pairing.sv
rtl/seq/rdg_seq_queue.sv
rtl/seq/rdg_seq_pass.sv
rtl/seq/rdg_seq_status.sv
rtl/seq/rdg_seq.sv
