rtl/rdg_pkg.sv
rtl/afe/rdg_afe_pkg.sv
rtl/afe/rdg_afe_ingest.sv
