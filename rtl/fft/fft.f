rtl/rdg_pkg.sv
rtl/common/rdg_common_pkg.sv
rtl/fft/rdg_fft_pkg.sv
rtl/common/rdg_ram_1p_macro.sv
rtl/common/rdg_ram_2p_macro.sv
rtl/common/rdg_ram_1p.sv
rtl/common/rdg_ram_2p.sv
rtl/common/rdg_fifo.sv
rtl/fft/rdg_fft_twiddle_rom.sv
rtl/fft/rdg_fft_bfly.sv
rtl/fft/rdg_fft_twmul.sv
rtl/fft/rdg_fft_lane.sv
rtl/fft/rdg_fft_ctrl.sv
rtl/fft/rdg_fft_obuf_ram.sv
rtl/fft/rdg_fft_obuf.sv
rtl/fft/rdg_fft_engine.sv
rtl/fft/rdg_fft_align.sv
