// =============================================================================
// rdg_top.sv : Ridgeline-FKM plane-wave beamformer top level
// =============================================================================

module rdg_top
  import rdg_pkg::*;
#(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10,
    parameter bit HEALTH_EN    = 1'b1,
    parameter bit SINC_EN      = 1'b1,
    parameter bit COMPOUND_EN  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AFE port
    input logic [AFE_LANES-1:0][ADC_W-1:0] i_afe_data,
    input logic [AFE_LANES-1:0]            i_afe_ovr,
    input logic                            i_afe_frame,
    input logic                            i_afe_acq_start,

    // APB4 completer
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    // AXI4 manager, write address
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,

    // AXI4 manager, write data
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,

    // AXI4 manager, write response
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,

    // AXI4 manager, read address
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,

    // AXI4 manager, read data
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // Interrupt
    output logic o_irq
);

  import rdg_reg_pkg::*;

  // ===========================================================================
  // Client buses
  // ===========================================================================
  logic [NUM_WCLIENTS-1:0] aw_valid;
  axi_ax_t aw_req[NUM_WCLIENTS];
  logic [NUM_WCLIENTS-1:0] aw_ready;
  logic [NUM_WCLIENTS-1:0] w_valid;
  axi_w_t w_req[NUM_WCLIENTS];
  logic [NUM_WCLIENTS-1:0] w_ready;
  logic [NUM_WCLIENTS-1:0] b_valid;
  axi_b_t b_resp[NUM_WCLIENTS];
  guard_win_t guard[NUM_WCLIENTS][rdg_axi_pkg::GUARD_WINS];
  logic guard_fault;
  wclient_e guard_client;
  logic [NUM_RCLIENTS-1:0] ar_valid;
  axi_ax_t ar_req[NUM_RCLIENTS];
  logic [NUM_RCLIENTS-1:0] ar_ready;
  logic [NUM_RCLIENTS-1:0] r_valid;
  axi_r_t r_resp;

  guard_win_t job_guard_status[rdg_axi_pkg::GUARD_WINS];
  guard_win_t job_guard_comp[rdg_axi_pkg::GUARD_WINS];
  guard_win_t job_guard_dma[rdg_axi_pkg::GUARD_WINS];
  guard_win_t job_guard_acq[rdg_axi_pkg::GUARD_WINS];
  sat_counts_t eng_sat;
  logic job_sat_any;
  logic eng_start;
  logic eng_flush;
  logic eng_stop;
  rdg_engine_pkg::engine_cfg_t eng_cfg;
  rdg_stolt_pkg::job_const_t job_const;
  logic eng_pass_done;
  logic eng_rd_done;
  logic eng_idle;
  logic eng_err;
  logic [1:0] eng_err_resp;
  logic comp_start;
  logic comp_flush;
  logic comp_stop;
  // The image output of the build without the compounder reads only the
  // complex image fields
  /* verilator lint_off UNUSEDSIGNAL */
  rdg_seq_pkg::comp_cfg_t comp_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic comp_done;
  logic comp_idle;
  logic comp_err;
  logic [1:0] comp_err_resp;
  logic [rdg_comp_pkg::SAT_COUNT_W-1:0] comp_sat_count;
  logic [rdg_comp_pkg::SAT_COUNT_W-1:0] det_sat_count;
  logic row_valid;
  logic row_ready;
  cplx16_t [NUM_LANES-1:0] row_data;
  logic [rdg_engine_pkg::STRIP_W-1:0] row_strip;
  logic [LINE_W-1:0] row_line;
  logic [POS_W-1:0] row_pos;
  logic row_last;
  logic const_rcp_req;
  logic [rdg_stolt_pkg::MANT_W-1:0] const_rcp_mant;
  logic const_rcp_valid;
  logic [rdg_stolt_pkg::RECIP_W-1:0] const_rcp_recip;
  // Acquisition events come from the writer, not the sequencer
  /* verilator lint_off UNUSEDSIGNAL */
  reg_events_t job_events;
  /* verilator lint_on UNUSEDSIGNAL */
  sat_counts_t job_sat;
  reg_status_t job_status;

  // ===========================================================================
  // Registers
  // ===========================================================================
  acq_cfg_t acq_cfg;
  ring_cfg_t ring_cfg;
  desc_cfg_t desc_cfg;
  det_cfg_t det_cfg;
  geom_cfg_t geom_cfg;
  fft_sched_t fft_sched;
  reg_events_t reg_events;
  sat_counts_t sat_counts;
  chan_events_t chan_events;
  reg_status_t reg_status;
  logic ctl_abort;
  logic ctl_seq_restart;
  logic acq_begin;
  logic acq_pending;
  logic pace_start;
  logic frame_start;

  rdg_regs #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .HEALTH_EN   (HEALTH_EN),
      .SINC_EN     (SINC_EN),
      .COMPOUND_EN (COMPOUND_EN)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_pready (o_apb_pready),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .i_acq_start  (acq_begin),
      .i_slot_start (pace_start),
      .i_frame_start(frame_start),
      .i_events     (reg_events),
      .i_sat        (sat_counts),
      .i_chan       (chan_events),
      .i_status     (reg_status),
      .o_acq_cfg    (acq_cfg),
      .o_ring_cfg   (ring_cfg),
      .o_desc_cfg   (desc_cfg),
      .o_det_cfg    (det_cfg),
      .o_geom_cfg   (geom_cfg),
      .o_fft_sched  (fft_sched),
      .o_abort      (ctl_abort),
      .o_seq_restart(ctl_seq_restart),
      .o_irq        (o_irq)
  );

  // ===========================================================================
  // AFE ingest
  // ===========================================================================
  logic                                                    slot_valid;
  logic       [                    PHASE_W-1:0]            slot_phase;
  logic       [        rdg_afe_pkg::STEP_W-1:0]            slot_step;
  logic       [       rdg_afe_pkg::GROUP_W-1:0]            slot_group;
  logic       [                  AFE_LANES-1:0][ADC_W-1:0] slot_data;
  logic       [                  AFE_LANES-1:0]            slot_ovr;
  logic                                                    ingest_first;
  logic       [                      LEN_W-1:0]            ingest_len;
  logic                                                    ingest_last;
  logic                                                    ingest_abort;
  acq_flags_t                                              ingest_flags;
  logic                                                    evt_short_frame;
  logic                                                    evt_lost_sync;
  logic       [                  AFE_LANES-1:0]            dc_sat_lanes;
  logic       [                    PHASE_W-1:0]            dc_sat_phase;
  logic       [rdg_afe_pkg::DC_SAT_COUNT_W-1:0]            dc_sat_count;

  rdg_afe_ingest u_afe_ingest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_afe_data     (i_afe_data),
      .i_afe_ovr      (i_afe_ovr),
      .i_afe_frame    (i_afe_frame),
      .i_afe_acq_start(i_afe_acq_start),
      .i_acq_en       (ring_cfg.acq_en),
      .i_acq_len      (acq_cfg.len),
      .i_acq_blank    (acq_cfg.blank),
      .i_acq_dc_shift (acq_cfg.dc_shift),
      .o_acq_begin    (acq_begin),
      .o_acq_pending  (acq_pending),
      .o_slot_valid   (slot_valid),
      .o_slot_phase   (slot_phase),
      .o_slot_step    (slot_step),
      .o_slot_group   (slot_group),
      .o_slot_data    (slot_data),
      .o_slot_ovr     (slot_ovr),
      .o_acq_first    (ingest_first),
      .o_acq_len      (ingest_len),
      .o_acq_last     (ingest_last),
      .o_acq_abort    (ingest_abort),
      .o_acq_flags    (ingest_flags),
      .o_short_frame  (evt_short_frame),
      .o_lost_sync    (evt_lost_sync),
      .o_dc_sat_lanes (dc_sat_lanes),
      .o_dc_sat_phase (dc_sat_phase),
      .o_dc_sat_count (dc_sat_count)
  );

  // ===========================================================================
  // Impulse detection
  // ===========================================================================
  logic                                             fir_valid;
  logic       [             PHASE_W-1:0]            fir_phase;
  logic       [ rdg_afe_pkg::STEP_W-1:0]            fir_step;
  logic       [rdg_afe_pkg::GROUP_W-1:0]            fir_group;
  logic       [           AFE_LANES-1:0][ADC_W-1:0] fir_data;
  logic       [           AFE_LANES-1:0]            fir_ovr;
  logic                                             fir_first;
  logic       [               LEN_W-1:0]            fir_len;
  logic                                             fir_last;
  logic                                             fir_abort;
  acq_flags_t                                       fir_flags;
  logic       [              NUM_CH-1:0]            impulse;
  // The DDC delay line holds the detector's earlier neighbours, unused
  // without channel health
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           AFE_LANES-1:0][ADC_W-1:0] fir_history;
  /* verilator lint_on UNUSEDSIGNAL */

  if (HEALTH_EN) begin : g_impulse
    rdg_health_impulse u_health_impulse (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_threshold (acq_cfg.health_impulse),
        .i_blank     (acq_cfg.blank),
        .i_slot_valid(slot_valid),
        .i_slot_phase(slot_phase),
        .i_slot_step (slot_step),
        .i_slot_group(slot_group),
        .i_slot_data (slot_data),
        .i_slot_ovr  (slot_ovr),
        .i_acq_first (ingest_first),
        .i_acq_len   (ingest_len),
        .i_acq_last  (ingest_last),
        .i_acq_abort (ingest_abort),
        .i_acq_flags (ingest_flags),
        .i_older     (fir_history),
        .o_slot_valid(fir_valid),
        .o_slot_phase(fir_phase),
        .o_slot_step (fir_step),
        .o_slot_group(fir_group),
        .o_slot_data (fir_data),
        .o_slot_ovr  (fir_ovr),
        .o_acq_first (fir_first),
        .o_acq_len   (fir_len),
        .o_acq_last  (fir_last),
        .o_acq_abort (fir_abort),
        .o_acq_flags (fir_flags),
        .o_impulse   (impulse)
    );
  end else begin : g_no_impulse
    assign fir_valid = slot_valid;
    assign fir_phase = slot_phase;
    assign fir_step  = slot_step;
    assign fir_group = slot_group;
    assign fir_data  = slot_data;
    assign fir_ovr   = slot_ovr;
    assign fir_first = ingest_first;
    assign fir_len   = ingest_len;
    assign fir_last  = ingest_last;
    assign fir_abort = ingest_abort;
    assign fir_flags = ingest_flags;
    assign impulse   = '0;
  end

  // ===========================================================================
  // DDC
  // ===========================================================================
  logic                                          ddc_start;
  logic       [                       LEN_W-1:0] ddc_len;
  logic                                          smp_valid;
  logic       [                     PHASE_W-1:0] smp_phase;
  logic       [                       LEN_W-1:0] smp_index;
  cplx16_t    [                   AFE_LANES-1:0] smp_data;
  logic                                          ddc_end;
  logic                                          ddc_abort;
  acq_flags_t                                    ddc_flags;
  logic                                          acq_active;
  logic       [                   AFE_LANES-1:0] ovr_lanes;
  logic       [                     PHASE_W-1:0] ovr_phase;
  logic       [                   AFE_LANES-1:0] ddc_sat_lanes;
  logic       [                     PHASE_W-1:0] ddc_sat_phase;
  logic       [rdg_ddc_pkg::DDC_SAT_COUNT_W-1:0] ddc_sat_count;

  rdg_ddc #(
      .HISTORY_TAP(rdg_health_pkg::IMP_OLDER_TAP)
  ) u_ddc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_valid   (fir_valid),
      .i_slot_phase   (fir_phase),
      .i_slot_step    (fir_step),
      .i_slot_group   (fir_group),
      .i_slot_data    (fir_data),
      .i_slot_ovr     (fir_ovr),
      .i_acq_first    (fir_first),
      .i_acq_len      (fir_len),
      .i_acq_last     (fir_last),
      .i_acq_abort    (fir_abort),
      .i_acq_flags    (fir_flags),
      .i_fir_coef     (acq_cfg.fir),
      .o_acq_start    (ddc_start),
      .o_acq_len      (ddc_len),
      .o_smp_valid    (smp_valid),
      .o_smp_phase    (smp_phase),
      .o_smp_index    (smp_index),
      .o_smp_data     (smp_data),
      .o_acq_end      (ddc_end),
      .o_acq_abort    (ddc_abort),
      .o_acq_flags    (ddc_flags),
      .o_acq_active   (acq_active),
      .o_ovr_lanes    (ovr_lanes),
      .o_ovr_phase    (ovr_phase),
      .o_ddc_sat_lanes(ddc_sat_lanes),
      .o_ddc_sat_phase(ddc_sat_phase),
      .o_ddc_sat_count(ddc_sat_count),
      .o_history      (fir_history)
  );

  // ===========================================================================
  // Acquisition writer and slot table
  // ===========================================================================
  logic        [     LEN_W-1:0] pace_len;
  logic                         pace_valid;
  logic        [   PHASE_W-1:0] pace_phase;
  logic        [     LEN_W-1:0] pace_index;
  cplx16_t     [ AFE_LANES-1:0] pace_data;
  logic                         pace_end;
  logic                         pace_abort;
  acq_flags_t                   pace_flags;
  logic        [ AFE_LANES-1:0] pace_ovr_lanes;
  logic        [   PHASE_W-1:0] pace_ovr_phase;
  cplx16_t                      smp_lanes       [AFE_LANES];
  slot_entry_t                  slots           [MAX_SLOTS];
  logic        [    SLOT_W-1:0] slot_oldest;
  logic        [      SLOT_W:0] slot_used;
  logic        [ ACQ_NUM_W-1:0] acq_next_num;
  logic                         slot_release;
  logic                         evt_acq_filled;
  logic                         evt_acq_dropped;
  logic                         evt_acq_damaged;
  logic        [AXI_ADDR_W-1:0] ring_stride;

  always_comb begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      smp_lanes[lane] = pace_data[lane];
    end
  end

  assign ring_stride = AXI_ADDR_W'(ring_cfg.stride);

  rdg_acq_pace u_acq_pace (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_acq_start(ddc_start),
      .i_acq_len  (ddc_len),
      .i_smp_valid(smp_valid),
      .i_smp_phase(smp_phase),
      .i_smp_index(smp_index),
      .i_smp_data (smp_data),
      .i_acq_end  (ddc_end),
      .i_acq_abort(ddc_abort),
      .i_acq_flags(ddc_flags),
      .i_ovr_lanes(ovr_lanes),
      .i_ovr_phase(ovr_phase),
      .o_acq_start(pace_start),
      .o_acq_len  (pace_len),
      .o_smp_valid(pace_valid),
      .o_smp_phase(pace_phase),
      .o_smp_index(pace_index),
      .o_smp_data (pace_data),
      .o_acq_end  (pace_end),
      .o_acq_abort(pace_abort),
      .o_acq_flags(pace_flags),
      .o_ovr_lanes(pace_ovr_lanes),
      .o_ovr_phase(pace_ovr_phase)
  );

  logic              marks_valid;
  logic [NUM_CH-1:0] marks_dead;
  logic [NUM_CH-1:0] marks_hot;

  rdg_acq_writer #(
      .HEALTH_EN(HEALTH_EN)
  ) u_acq_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_health_floor  (acq_cfg.health_floor),
      .i_health_dead   (acq_cfg.health_dead),
      .i_health_hot    (acq_cfg.health_hot),
      .i_health_ovr    (acq_cfg.health_ovr),
      .i_health_impulse(acq_cfg.health_impulse),
      .i_ring_base     (ring_cfg.base),
      .i_ring_stride   (ring_stride),
      .i_ring_slots    (ring_cfg.slots),
      .i_acq_start     (pace_start),
      .i_acq_len       (pace_len),
      .i_smp_valid     (pace_valid),
      .i_smp_phase     (pace_phase),
      .i_smp_index     (pace_index),
      .i_smp_data      (smp_lanes),
      .i_acq_end       (pace_end),
      .i_acq_abort     (pace_abort),
      .i_acq_flags     (pace_flags),
      .i_ovr_lanes     (pace_ovr_lanes),
      .i_ovr_phase     (pace_ovr_phase),
      .o_aw_valid      (aw_valid[WCLIENT_ACQ]),
      .o_aw            (aw_req[WCLIENT_ACQ]),
      .i_aw_ready      (aw_ready[WCLIENT_ACQ]),
      .o_w_valid       (w_valid[WCLIENT_ACQ]),
      .o_w             (w_req[WCLIENT_ACQ]),
      .i_w_ready       (w_ready[WCLIENT_ACQ]),
      .i_b_valid       (b_valid[WCLIENT_ACQ]),
      .i_b             (b_resp[WCLIENT_ACQ]),
      .o_slots         (slots),
      .o_oldest        (slot_oldest),
      .o_used_count    (slot_used),
      .o_next_num      (acq_next_num),
      .i_release       (slot_release),
      .o_evt_filled    (evt_acq_filled),
      .o_evt_dropped   (evt_acq_dropped),
      .o_evt_damaged   (evt_acq_damaged),
      .o_marks_valid   (marks_valid),
      .o_marks_dead    (marks_dead),
      .o_marks_hot     (marks_hot)
  );

  // ===========================================================================
  // AXI manager
  // ===========================================================================
  always_comb begin
    guard[WCLIENT_ACQ]    = job_guard_acq;
    guard[WCLIENT_STATUS] = job_guard_status;
    guard[WCLIENT_COMP]   = job_guard_comp;
    guard[WCLIENT_DMA]    = job_guard_dma;
  end

  rdg_axi_mgr u_axi_mgr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_valid    (aw_valid),
      .i_aw          (aw_req),
      .o_aw_ready    (aw_ready),
      .i_w_valid     (w_valid),
      .i_w           (w_req),
      .o_w_ready     (w_ready),
      .o_b_valid     (b_valid),
      .o_b           (b_resp),
      .i_guard       (guard),
      .o_guard_fault (guard_fault),
      .o_guard_client(guard_client),
      .i_ar_valid    (ar_valid),
      .i_ar          (ar_req),
      .o_ar_ready    (ar_ready),
      .o_r_valid     (r_valid),
      .o_r           (r_resp),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready)
  );

  // ===========================================================================
  // Counters, events and status
  // ===========================================================================
  always_comb begin
    reg_events                = '0;
    reg_events.acq_done       = evt_acq_filled;
    reg_events.acq_drop       = evt_acq_dropped;
    reg_events.acq_damaged    = evt_acq_damaged;
    reg_events.short_frame    = evt_short_frame;
    reg_events.lost_sync      = evt_lost_sync;
    reg_events.job_done       = job_events.job_done;
    reg_events.job_err        = job_events.job_err;
    reg_events.slot_stale     = job_events.slot_stale;
    reg_events.seq_stop       = job_events.seq_stop;
    reg_events.desc_empty     = job_events.desc_empty;

    sat_counts                = job_sat;
    sat_counts.dc             = SAT_INC_W'(dc_sat_count);
    sat_counts.ddc            = SAT_INC_W'(ddc_sat_count);

    chan_events               = '0;
    chan_events.ovr.lanes     = ovr_lanes;
    chan_events.ovr.phase     = ovr_phase;
    chan_events.ddc_sat.lanes = ddc_sat_lanes;
    chan_events.ddc_sat.phase = ddc_sat_phase;
    chan_events.dc_sat.lanes  = dc_sat_lanes;
    chan_events.dc_sat.phase  = dc_sat_phase;
    chan_events.impulse       = impulse;
    chan_events.mark_valid    = marks_valid;
    chan_events.dead          = marks_dead;
    chan_events.hot           = marks_hot;

    reg_status                = job_status;
    reg_status.acq_active     = acq_active;
    reg_status.acq_pending    = acq_pending;
    reg_status.acq_next_num   = acq_next_num;
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      reg_status.slot_state[slot] = slots[slot].state;
    end
  end

  // ===========================================================================
  // Job sequencer
  // ===========================================================================
  rdg_seq #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .SINC_EN     (SINC_EN),
      .COMPOUND_EN (COMPOUND_EN)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_desc_cfg     (desc_cfg),
      .i_ring_cfg     (ring_cfg),
      .i_geom_cfg     (geom_cfg),
      .i_fft_sched    (fft_sched),
      .i_abort        (ctl_abort),
      .i_seq_restart  (ctl_seq_restart),
      .i_job_sat      (job_sat_any),
      .o_frame_start  (frame_start),
      .o_events       (job_events),
      .o_status       (job_status),
      .o_ar_valid     (ar_valid[RCLIENT_DESC]),
      .o_ar           (ar_req[RCLIENT_DESC]),
      .i_ar_ready     (ar_ready[RCLIENT_DESC]),
      .i_r_valid      (r_valid[RCLIENT_DESC]),
      .i_r            (r_resp),
      .o_aw_valid     (aw_valid[WCLIENT_STATUS]),
      .o_aw           (aw_req[WCLIENT_STATUS]),
      .i_aw_ready     (aw_ready[WCLIENT_STATUS]),
      .o_w_valid      (w_valid[WCLIENT_STATUS]),
      .o_w            (w_req[WCLIENT_STATUS]),
      .i_w_ready      (w_ready[WCLIENT_STATUS]),
      .i_b_valid      (b_valid[WCLIENT_STATUS]),
      .i_b            (b_resp[WCLIENT_STATUS]),
      .o_guard_acq    (job_guard_acq),
      .o_guard_status (job_guard_status),
      .o_guard_comp   (job_guard_comp),
      .o_guard_dma    (job_guard_dma),
      .i_guard_fault  (guard_fault),
      .i_guard_client (guard_client),
      .i_slots        (slots),
      .i_slot_oldest  (slot_oldest),
      .i_slot_used    (slot_used),
      .i_acq_next_num (acq_next_num),
      .o_slot_release (slot_release),
      .o_eng_start    (eng_start),
      .o_eng_flush    (eng_flush),
      .o_eng_stop     (eng_stop),
      .o_eng_cfg      (eng_cfg),
      .o_const        (job_const),
      .i_eng_pass_done(eng_pass_done),
      .i_eng_rd_done  (eng_rd_done),
      .i_eng_idle     (eng_idle),
      .i_eng_err      (eng_err),
      .i_eng_err_resp (eng_err_resp),
      .o_comp_start   (comp_start),
      .o_comp_flush   (comp_flush),
      .o_comp_stop    (comp_stop),
      .o_comp_cfg     (comp_cfg),
      .i_comp_done    (comp_done),
      .i_comp_idle    (comp_idle),
      .i_comp_err     (comp_err),
      .i_comp_err_resp(comp_err_resp),
      .o_rcp_valid    (const_rcp_req),
      .o_rcp_mant     (const_rcp_mant),
      .i_rcp_valid    (const_rcp_valid),
      .i_rcp_recip    (const_rcp_recip)
  );

  // ===========================================================================
  // Migration engine
  // ===========================================================================
  rdg_engine #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .HEALTH_EN   (HEALTH_EN),
      .SINC_EN     (SINC_EN)
  ) u_engine (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (eng_start),
      .i_flush    (eng_flush),
      .i_stop     (eng_stop),
      .i_cfg      (eng_cfg),
      .i_const    (job_const),
      .i_out_exp  (det_cfg.out_exp),
      .o_pass_done(eng_pass_done),
      .o_rd_done  (eng_rd_done),
      .o_idle     (eng_idle),
      .o_err      (eng_err),
      .o_err_resp (eng_err_resp),
      .o_sat      (eng_sat),
      .o_ar_valid (ar_valid[RCLIENT_DMA]),
      .o_ar       (ar_req[RCLIENT_DMA]),
      .i_ar_ready (ar_ready[RCLIENT_DMA]),
      .i_r_valid  (r_valid[RCLIENT_DMA]),
      .i_r        (r_resp),
      .o_aw_valid (aw_valid[WCLIENT_DMA]),
      .o_aw       (aw_req[WCLIENT_DMA]),
      .i_aw_ready (aw_ready[WCLIENT_DMA]),
      .o_w_valid  (w_valid[WCLIENT_DMA]),
      .o_w        (w_req[WCLIENT_DMA]),
      .i_w_ready  (w_ready[WCLIENT_DMA]),
      .i_b_valid  (b_valid[WCLIENT_DMA]),
      .i_b        (b_resp[WCLIENT_DMA]),
      .o_row_valid(row_valid),
      .i_row_ready(row_ready),
      .o_row_data (row_data),
      .o_row_strip(row_strip),
      .o_row_line (row_line),
      .o_row_pos  (row_pos),
      .o_row_last (row_last),
      .i_rcp_valid(const_rcp_req),
      .i_rcp_mant (const_rcp_mant),
      .o_rcp_valid(const_rcp_valid),
      .o_rcp_recip(const_rcp_recip)
  );

  // ===========================================================================
  // Compounder and detector, or complex image output
  // ===========================================================================
  if (COMPOUND_EN) begin : g_compound
    rdg_compounder #(
        .NUM_LANES(NUM_LANES)
    ) u_compounder (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_start         (comp_start),
        .i_flush         (comp_flush),
        .i_stop          (comp_stop),
        .o_done          (comp_done),
        .o_idle          (comp_idle),
        .o_err           (comp_err),
        .o_err_resp      (comp_err_resp),
        .i_first_angle   (comp_cfg.first_angle),
        .i_last_angle    (comp_cfg.last_angle),
        .i_bmode_en      (comp_cfg.bmode_en),
        .i_cplx_en       (comp_cfg.cplx_en),
        .i_accum_base    (comp_cfg.accum),
        .i_bmode_base    (comp_cfg.bmode),
        .i_cplx_base     (comp_cfg.cplx),
        .i_rows          (comp_cfg.rows),
        .i_det_gain      (det_cfg.gain),
        .i_det_range     (det_cfg.range),
        .i_cplx_shift    (det_cfg.cplx_shift),
        .i_valid         (row_valid),
        .o_ready         (row_ready),
        .i_data          (row_data),
        .i_strip         (row_strip),
        .i_line          (row_line),
        .i_pos           (row_pos),
        .i_last          (row_last),
        .o_ar_valid      (ar_valid[RCLIENT_COMP]),
        .o_ar            (ar_req[RCLIENT_COMP]),
        .i_ar_ready      (ar_ready[RCLIENT_COMP]),
        .i_r_valid       (r_valid[RCLIENT_COMP]),
        .i_r             (r_resp),
        .o_aw_valid      (aw_valid[WCLIENT_COMP]),
        .o_aw            (aw_req[WCLIENT_COMP]),
        .i_aw_ready      (aw_ready[WCLIENT_COMP]),
        .o_w_valid       (w_valid[WCLIENT_COMP]),
        .o_w             (w_req[WCLIENT_COMP]),
        .i_w_ready       (w_ready[WCLIENT_COMP]),
        .i_b_valid       (b_valid[WCLIENT_COMP]),
        .i_b             (b_resp[WCLIENT_COMP]),
        .o_comp_sat_count(comp_sat_count),
        .o_det_sat_count (det_sat_count)
    );
  end else begin : g_image_out
    rdg_img_out #(
        .NUM_LANES(NUM_LANES)
    ) u_img_out (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (comp_start),
        .i_flush    (comp_flush),
        .i_stop     (comp_stop),
        .o_done     (comp_done),
        .o_idle     (comp_idle),
        .o_err      (comp_err),
        .o_err_resp (comp_err_resp),
        .i_cplx_en  (comp_cfg.cplx_en),
        .i_cplx_base(comp_cfg.cplx),
        .i_rows     (comp_cfg.rows),
        .i_valid    (row_valid),
        .o_ready    (row_ready),
        .i_data     (row_data),
        .i_strip    (row_strip),
        .i_line     (row_line),
        .i_pos      (row_pos),
        .i_last     (row_last),
        .o_aw_valid (aw_valid[WCLIENT_COMP]),
        .o_aw       (aw_req[WCLIENT_COMP]),
        .i_aw_ready (aw_ready[WCLIENT_COMP]),
        .o_w_valid  (w_valid[WCLIENT_COMP]),
        .o_w        (w_req[WCLIENT_COMP]),
        .i_w_ready  (w_ready[WCLIENT_COMP]),
        .i_b_valid  (b_valid[WCLIENT_COMP]),
        .i_b        (b_resp[WCLIENT_COMP])
    );

    // The complex image output reads nothing and has no saturating stage
    assign ar_valid[RCLIENT_COMP] = 1'b0;
    assign ar_req[RCLIENT_COMP]   = '0;
    assign comp_sat_count         = '0;
    assign det_sat_count          = '0;

    // The image output reads no accumulator and takes no detection settings
    logic unused_compound;
    assign unused_compound = ^{ar_ready[RCLIENT_COMP], r_valid[RCLIENT_COMP], det_cfg.gain,
                               det_cfg.range, det_cfg.cplx_shift};
  end

  // ===========================================================================
  // Job saturation
  // ===========================================================================
  always_comb begin
    job_sat      = eng_sat;
    job_sat.comp = SAT_INC_W'(comp_sat_count);
    job_sat.det  = SAT_INC_W'(det_sat_count);
    job_sat.dc   = '0;
    job_sat.ddc  = '0;
  end

  assign job_sat_any = |{job_sat.fft, job_sat.steer, job_sat.stolt, job_sat.align, job_sat.comp,
                         job_sat.det};

endmodule
