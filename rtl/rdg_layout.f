rtl/rdg_pkg.sv
rtl/common/rdg_common_pkg.sv
rtl/regs/rdg_reg_pkg.sv
rtl/afe/rdg_afe_pkg.sv
rtl/ddc/rdg_ddc_pkg.sv
rtl/health/rdg_health_pkg.sv
rtl/acq/rdg_acq_pkg.sv
rtl/axi/rdg_axi_pkg.sv
rtl/dma/rdg_dma_pkg.sv
rtl/fft/rdg_fft_pkg.sv
rtl/stolt/rdg_stolt_pkg.sv
rtl/engine/rdg_engine_pkg.sv
rtl/seq/rdg_seq_pkg.sv
rtl/comp/rdg_comp_pkg.sv
rtl/common/rdg_ram_1p_macro.sv
rtl/common/rdg_ram_2p_macro.sv
rtl/common/rdg_ram_1p.sv
rtl/common/rdg_ram_2p.sv
rtl/common/rdg_fifo.sv
rtl/regs/rdg_regs_counter.sv
rtl/regs/rdg_regs_chan_counters.sv
rtl/regs/rdg_regs_named.sv
rtl/regs/rdg_regs.sv
rtl/afe/rdg_afe_ingest.sv
rtl/ddc/rdg_ddc_lane.sv
rtl/ddc/rdg_ddc.sv
rtl/health/rdg_health_impulse.sv
rtl/health/rdg_health_stats.sv
rtl/acq/rdg_slot_table.sv
rtl/acq/rdg_acq_collect.sv
rtl/acq/rdg_acq_pace.sv
rtl/acq/rdg_acq_track.sv
rtl/acq/rdg_acq_header.sv
rtl/acq/rdg_acq_writer.sv
rtl/axi/rdg_axi_wr.sv
rtl/axi/rdg_axi_rd.sv
rtl/axi/rdg_axi_mgr.sv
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
rtl/stolt/rdg_stolt_add.sv
rtl/stolt/rdg_stolt_window.sv
rtl/stolt/rdg_stolt_lane.sv
rtl/stolt/rdg_stolt.sv
rtl/stolt/rdg_stolt_sign.sv
rtl/health/rdg_health_vector.sv
rtl/health/rdg_health_rotate.sv
rtl/health/rdg_health_linear.sv
rtl/health/rdg_health_repair.sv
rtl/engine/rdg_ch_mask.sv
rtl/engine/rdg_engine.sv
rtl/seq/rdg_job_mul.sv
rtl/seq/rdg_job_const.sv
rtl/seq/rdg_desc_fetch.sv
rtl/seq/rdg_desc_check.sv
rtl/seq/rdg_pairing.sv
rtl/seq/rdg_seq_queue.sv
rtl/seq/rdg_seq_pass.sv
rtl/seq/rdg_seq_status.sv
rtl/seq/rdg_seq.sv
rtl/comp/rdg_log_rom.sv
rtl/comp/rdg_cordic.sv
rtl/comp/rdg_detect.sv
rtl/comp/rdg_comp_quad.sv
rtl/comp/rdg_comp_rd.sv
rtl/comp/rdg_comp_pack.sv
rtl/comp/rdg_comp_wr.sv
rtl/comp/rdg_compounder.sv
rtl/comp/rdg_img_out.sv
rtl/rdg_top.sv
