rtl/rdg_pkg.sv
rtl/regs/rdg_reg_pkg.sv
rtl/common/rdg_common_pkg.sv
rtl/dma/rdg_dma_pkg.sv
rtl/fft/rdg_fft_pkg.sv
rtl/stolt/rdg_stolt_pkg.sv
rtl/engine/rdg_engine_pkg.sv
rtl/common/rdg_ram_1p_macro.sv
rtl/common/rdg_ram_2p_macro.sv
rtl/common/rdg_ram_1p.sv
rtl/common/rdg_ram_2p.sv
rtl/common/rdg_fifo.sv
rtl/dma/rdg_corner_turn.sv
rtl/dma/rdg_dma_rob.sv
rtl/dma/rdg_dma_rd.sv
rtl/dma/rdg_dma_wr.sv
rtl/fft/rdg_fft_twiddle_rom.sv
rtl/fft/rdg_fft_bfly.sv
rtl/fft/rdg_fft_twmul.sv
rtl/fft/rdg_fft_lane.sv
rtl/fft/rdg_fft_ctrl.sv
rtl/fft/rdg_fft_obuf_ram.sv
rtl/fft/rdg_fft_obuf.sv
rtl/fft/rdg_fft_engine.sv
rtl/fft/rdg_fft_align.sv
rtl/steer/rdg_en_delay.sv
rtl/steer/rdg_mac.sv
rtl/steer/rdg_sincos_rom.sv
rtl/steer/rdg_sincos.sv
rtl/steer/rdg_rotator.sv
rtl/steer/rdg_nco.sv
rtl/steer/rdg_steer.sv
rtl/stolt/rdg_divide.sv
rtl/stolt/rdg_recip.sv
rtl/stolt/rdg_sinc_rom.sv
rtl/stolt/rdg_stolt_window.sv
rtl/stolt/rdg_stolt_lane.sv
rtl/stolt/rdg_stolt.sv
rtl/stolt/rdg_stolt_sign.sv
rtl/health/rdg_health_pkg.sv
rtl/health/rdg_health_vector.sv
rtl/health/rdg_health_rotate.sv
rtl/health/rdg_health_linear.sv
rtl/health/rdg_health_repair.sv
rtl/engine/rdg_ch_mask.sv
rtl/engine/rdg_engine.sv
