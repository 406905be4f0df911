-f rtl/macros/macros.f
-f rtl/fft/fft.f
dv/units/fft/rdg_fft_model_pkg.sv
dv/units/fft/rdg_fft_align_tb.sv
dv/units/fft/rdg_fft_align_tb_l2.sv
