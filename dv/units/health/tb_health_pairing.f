rtl/rdg_pkg.sv
rtl/seq/rdg_seq_pkg.sv
rtl/seq/rdg_pairing.sv
dv/units/health/tb_health_pairing.sv
