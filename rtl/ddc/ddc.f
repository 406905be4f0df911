-f rtl/afe/afe.f
rtl/ddc/rdg_ddc_pkg.sv
rtl/ddc/rdg_ddc_lane.sv
rtl/ddc/rdg_ddc.sv
