rtl/rdg_pkg.sv
rtl/regs/rdg_reg_pkg.sv
rtl/common/rdg_common_pkg.sv
rtl/afe/rdg_afe_pkg.sv
rtl/ddc/rdg_ddc_pkg.sv
rtl/acq/rdg_acq_pkg.sv
rtl/axi/rdg_axi_pkg.sv
rtl/common/rdg_ram_1p_macro.sv
rtl/common/rdg_ram_2p_macro.sv
rtl/common/rdg_ram_1p.sv
rtl/common/rdg_ram_2p.sv
rtl/common/rdg_fifo.sv
rtl/regs/rdg_regs_counter.sv
rtl/regs/rdg_regs_chan_counters.sv
rtl/regs/rdg_regs.sv
rtl/afe/rdg_afe_ingest.sv
rtl/ddc/rdg_ddc_lane.sv
rtl/ddc/rdg_ddc.sv
rtl/acq/rdg_slot_table.sv
rtl/acq/rdg_acq_collect.sv
rtl/acq/rdg_acq_pace.sv
rtl/acq/rdg_acq_writer.sv
rtl/axi/rdg_axi_wr.sv
rtl/axi/rdg_axi_rd.sv
rtl/axi/rdg_axi_mgr.sv
rtl/rdg_top.sv
