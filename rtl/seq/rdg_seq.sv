// =============================================================================
// rdg_seq.sv : job sequencer
// =============================================================================

module rdg_seq
  import rdg_pkg::*;
  import rdg_reg_pkg::*;
  import rdg_seq_pkg::*;
  import rdg_engine_pkg::*;
#(
    parameter  int FFT_MAX_LOG2 = 10,
    parameter  bit SINC_EN      = 1'b1,
    parameter  bit COMPOUND_EN  = 1'b1,
    localparam int GUARD_WINS   = rdg_axi_pkg::GUARD_WINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  desc_cfg_t   i_desc_cfg,
    // ACQ_EN is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_cfg_t   i_ring_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  geom_cfg_t   i_geom_cfg,
    input  fft_sched_t  i_fft_sched,
    input  logic        i_abort,
    input  logic        i_seq_restart,
    input  logic        i_job_sat,
    output logic        o_frame_start,
    output reg_events_t o_events,
    output reg_status_t o_status,

    // Descriptor read client
    output logic    o_ar_valid,
    output axi_ax_t o_ar,
    input  logic    i_ar_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r,

    // Status write client
    output logic    o_aw_valid,
    output axi_ax_t o_aw,
    input  logic    i_aw_ready,
    output logic    o_w_valid,
    output axi_w_t  o_w,
    input  logic    i_w_ready,
    input  logic    i_b_valid,
    // The status write has a single fixed ID
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_b_t  i_b,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write guard windows
    output guard_win_t o_guard_acq   [GUARD_WINS],
    output guard_win_t o_guard_status[GUARD_WINS],
    output guard_win_t o_guard_comp  [GUARD_WINS],
    output guard_win_t o_guard_dma   [GUARD_WINS],
    input  logic       i_guard_fault,
    input  wclient_e   i_guard_client,

    // Slot table
    input  slot_entry_t                 i_slots       [MAX_SLOTS],
    input  logic        [   SLOT_W-1:0] i_slot_oldest,
    input  logic        [     SLOT_W:0] i_slot_used,
    input  logic        [ACQ_NUM_W-1:0] i_acq_next_num,
    output logic                        o_slot_release,

    // Engine
    output logic                            o_eng_start,
    output logic                            o_eng_flush,
    output logic                            o_eng_stop,
    output engine_cfg_t                     o_eng_cfg,
    output rdg_stolt_pkg::job_const_t       o_const,
    input  logic                            i_eng_pass_done,
    input  logic                            i_eng_rd_done,
    input  logic                            i_eng_idle,
    input  logic                            i_eng_err,
    input  logic                      [1:0] i_eng_err_resp,

    // Compounder or image output
    output logic            o_comp_start,
    output logic            o_comp_flush,
    output logic            o_comp_stop,
    output comp_cfg_t       o_comp_cfg,
    input  logic            i_comp_done,
    input  logic            i_comp_idle,
    input  logic            i_comp_err,
    input  logic      [1:0] i_comp_err_resp,

    // Shared reciprocal for the per-job constants
    output logic                              o_rcp_valid,
    output logic [ rdg_stolt_pkg::MANT_W-1:0] o_rcp_mant,
    input  logic                              i_rcp_valid,
    input  logic [rdg_stolt_pkg::RECIP_W-1:0] i_rcp_recip
);

  localparam int DRAIN_SETTLE = 3;
  localparam int SETTLE_W = $clog2(DRAIN_SETTLE + 1);
  localparam int PASS_LAST = 4;

  typedef enum logic [3:0] {
    JOB_IDLE,
    JOB_DECIDE,
    JOB_PAIR,
    JOB_CONST,
    JOB_SETUP,
    JOB_PASS,
    JOB_DRAIN,
    JOB_CLEAR,
    JOB_END,
    JOB_STATUS_AW,
    JOB_STATUS_W,
    JOB_STATUS_B,
    JOB_STOPPED
  } job_state_e;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [END_W-1:0] end_t;
  typedef logic [PASS_NUM_W-1:0] pass_num_t;

  job_state_e                  state_r;
  job_state_e                  state_nxt;

  // ===========================================================================
  // Descriptor fetch, checks and the descriptor waiting for its job
  // ===========================================================================
  logic                        take;
  logic                        stop_fatal_fetch;
  logic                        prefetch_window;
  logic                        queue_busy;
  logic                        queue_idle;
  desc_t                       fetch_desc;
  check_t                      check_result;
  geom_cfg_t                   check_geom;
  end_t                        check_buf_end    [NUM_BUFS];
  logic       [DESC_IDX_W-1:0] fetch_index;
  addr_t                       fetch_entry;
  logic       [DESC_IDX_W-1:0] fatal_pend_index;
  logic       [DESC_IDX_W-1:0] desc_head;
  end_t                        ring_end;

  rdg_seq_queue #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .COMPOUND_EN (COMPOUND_EN)
  ) u_queue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_cfg        (i_desc_cfg),
      .i_ring_base       (i_ring_cfg.base),
      .i_ring_stride     (i_ring_cfg.stride),
      .i_ring_slots      (i_ring_cfg.slots),
      .i_geom_cfg        (i_geom_cfg),
      .i_idle            (state_r == JOB_IDLE),
      .i_prefetch_window (prefetch_window),
      .o_take            (take),
      .o_stop_fatal_fetch(stop_fatal_fetch),
      .o_fatal_index     (fatal_pend_index),
      .o_desc            (fetch_desc),
      .o_check           (check_result),
      .o_geom            (check_geom),
      .o_buf_end         (check_buf_end),
      .o_index           (fetch_index),
      .o_entry           (fetch_entry),
      .o_head            (desc_head),
      .o_busy            (queue_busy),
      .o_idle            (queue_idle),
      .o_ring_end        (ring_end),
      .o_ar_valid        (o_ar_valid),
      .o_ar              (o_ar),
      .i_ar_ready        (i_ar_ready),
      .i_r_valid         (i_r_valid),
      .i_r               (i_r)
  );

  // ===========================================================================
  // Running job
  // ===========================================================================
  desc_t                         job_desc_r;
  check_t                        job_check_r;
  logic         [DESC_IDX_W-1:0] job_index_r;
  addr_t                         job_entry_r;
  logic         [   STAMP_W-1:0] job_cycles_r;
  geom_cfg_t                     job_geom_r;
  end_t                          job_buf_end_r    [NUM_BUFS];
  end_t                          job_entry_end_r;
  pass_num_t                     pass_r;
  status_code_e                  code_r;
  logic                          slot_held_r;
  logic         [    SLOT_W-1:0] slot_r;
  logic                          job_sat_r;
  logic                          abort_req_r;
  logic                          stop_r;
  logic         [  SETTLE_W-1:0] settle_r;
  logic                          eng_done_seen_r;
  logic                          comp_done_seen_r;
  logic                          frame_open;
  logic                          frame_failed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_desc_r  <= '0;
      job_check_r <= '{code: ST_DONE, log2_n: 4'(LOG2_N_MIN), band: '0, used: '0};
      job_index_r <= '0;
      job_entry_r <= '0;
      job_geom_r  <= '0;
    end else if (take) begin
      job_desc_r  <= fetch_desc;
      job_check_r <= check_result;
      job_index_r <= fetch_index;
      job_entry_r <= fetch_entry;
      job_geom_r  <= check_geom;
    end
  end

  // Cycles since the job was taken, counted rather than taken as the
  // difference of two time stamps, so no 32-bit subtraction meets the status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_cycles_r <= '0;
    end else if (take) begin
      job_cycles_r <= STAMP_W'(1);
    end else begin
      job_cycles_r <= job_cycles_r + STAMP_W'(1);
    end
  end

  // Buffer ends come from the checks, whose adders are split over two
  // stages, so no adder lies between the descriptor and a guard window. The
  // entry end is an increment of the 128-byte entry number, formed every
  // cycle while the descriptor waits, because the entry is held from the
  // fetch launch until after the take.
  end_t entry_end_next_r;

  always_ff @(posedge i_clk) begin
    entry_end_next_r <= (end_t'(fetch_entry[AXI_ADDR_W-1:DESC_SHIFT]) + end_t'(1)) << DESC_SHIFT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_buf_end_r   <= '{default: '0};
      job_entry_end_r <= '0;
    end else if (take) begin
      job_buf_end_r   <= check_buf_end;
      job_entry_end_r <= entry_end_next_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Pairing
  // ---------------------------------------------------------------------------
  logic                      pair_start;
  logic                      pair_cancel;
  logic                      pair_busy;
  logic                      pair_done;
  status_code_e              pair_code;
  logic         [SLOT_W-1:0] pair_slot;
  logic         [NUM_CH-1:0] pair_flagged;
  logic                      pair_release;
  logic                      pair_stale;
  logic                      abort_now;

  assign abort_now   = i_abort || abort_req_r;
  assign pair_start  = (state_r == JOB_DECIDE) && (job_check_r.code == ST_DONE) && !abort_now;
  assign pair_cancel = (state_r == JOB_PAIR) && abort_now;

  rdg_pairing u_pairing (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (pair_start),
      .i_cancel    (pair_cancel),
      .i_acq_num   (job_desc_r.acq_num),
      .i_rec_len   (job_desc_r.rec_len),
      .i_ch_mask   (job_desc_r.ch_mask),
      .o_busy      (pair_busy),
      .o_done      (pair_done),
      .o_code      (pair_code),
      .o_slot      (pair_slot),
      .o_flagged   (pair_flagged),
      .i_slots     (i_slots),
      .i_oldest    (i_slot_oldest),
      .i_used_count(i_slot_used),
      .i_next_num  (i_acq_next_num),
      .o_release   (pair_release),
      .o_stale     (pair_stale)
  );

  // ---------------------------------------------------------------------------
  // Per-job constants
  // ---------------------------------------------------------------------------
  logic const_start_r;
  logic const_flush;
  logic const_busy;
  logic const_done;

  rdg_job_const u_job_const (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (const_start_r),
      .i_flush      (const_flush),
      .i_angle      (job_desc_r.angle),
      .i_sound_speed(job_desc_r.sound_speed),
      .i_rec_len    (job_desc_r.rec_len),
      .i_demod      (job_desc_r.demod),
      .i_band_lo    (job_desc_r.band_lo),
      .i_band_hi    (job_desc_r.band_hi),
      .i_time_offset(job_desc_r.time_offset),
      .i_pitch      (job_geom_r.pitch),
      .i_rate       (job_geom_r.adc_rate),
      .o_busy       (const_busy),
      .o_done       (const_done),
      .o_const      (o_const),
      .o_rcp_valid  (o_rcp_valid),
      .o_rcp_mant   (o_rcp_mant),
      .i_rcp_valid  (i_rcp_valid),
      .i_rcp_recip  (i_rcp_recip)
  );

  // ---------------------------------------------------------------------------
  // Errors of the job's traffic
  // ---------------------------------------------------------------------------
  logic         guard_hit;
  logic         fault;
  status_code_e fault_code;

  assign guard_hit = i_guard_fault && ((i_guard_client == WCLIENT_DMA) ||
                                       (i_guard_client == WCLIENT_COMP));
  assign fault = guard_hit || i_eng_err || i_comp_err || abort_now;

  always_comb begin
    if (guard_hit) begin
      fault_code = ST_ERR_GUARD;
    end else if (i_eng_err) begin
      fault_code = (i_eng_err_resp == AXI_RESP_DECERR) ? ST_ERR_DECERR : ST_ERR_SLVERR;
    end else if (i_comp_err) begin
      fault_code = (i_comp_err_resp == AXI_RESP_DECERR) ? ST_ERR_DECERR : ST_ERR_SLVERR;
    end else begin
      fault_code = ST_ERR_ABORT;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame rules
  // ---------------------------------------------------------------------------
  logic frame_reject;

  assign frame_reject = !job_desc_r.first_angle && (!frame_open || frame_failed);

  // ===========================================================================
  // Job state machine
  // ===========================================================================
  logic pass_complete;
  logic pass_empty;
  logic status_b;
  logic fatal_status;

  // Pass 4 of a job that writes nothing in it is empty: neither the engine nor
  // the compounder is started and the pass ends after its setup. Otherwise the
  // pass would still read M3 and the accumulator and end long after the job's
  // last memory response.
  assign pass_empty = (pass_r == pass_num_t'(PASS_LAST)) && !job_check_r.used[BUF_BMODE] &&
                      !job_check_r.used[BUF_CPLX] && !(COMPOUND_EN && !job_desc_r.last_angle);
  assign pass_complete = eng_done_seen_r && ((pass_r != pass_num_t'(PASS_LAST)) || comp_done_seen_r);
  assign status_b = (state_r == JOB_STATUS_B) && i_b_valid;
  assign fatal_status = status_b && (i_b.resp != AXI_RESP_OKAY);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      JOB_IDLE: begin
        if (stop_fatal_fetch) begin
          state_nxt = JOB_STOPPED;
        end else if (take) begin
          state_nxt = JOB_DECIDE;
        end
      end
      JOB_DECIDE: begin
        state_nxt = pair_start ? JOB_PAIR : JOB_END;
      end
      JOB_PAIR: begin
        if (abort_now) begin
          state_nxt = JOB_END;
        end else if (pair_done) begin
          state_nxt = ((pair_code == ST_DONE) && !frame_reject) ? JOB_CONST : JOB_END;
        end
      end
      JOB_CONST: begin
        if (const_done) begin
          state_nxt = abort_now ? JOB_END : JOB_SETUP;
        end
      end
      JOB_SETUP: begin
        state_nxt = JOB_PASS;
      end
      JOB_PASS: begin
        if (fault) begin
          state_nxt = JOB_DRAIN;
        end else if (pass_complete) begin
          state_nxt = (pass_r == pass_num_t'(PASS_LAST)) ? JOB_END : JOB_SETUP;
        end
      end
      JOB_DRAIN: begin
        if ((settle_r == '0) && i_eng_idle && i_comp_idle) begin
          state_nxt = JOB_CLEAR;
        end
      end
      JOB_CLEAR: begin
        state_nxt = JOB_END;
      end
      JOB_END: begin
        state_nxt = JOB_STATUS_AW;
      end
      JOB_STATUS_AW: begin
        if (i_aw_ready) state_nxt = JOB_STATUS_W;
      end
      JOB_STATUS_W: begin
        if (i_w_ready) state_nxt = JOB_STATUS_B;
      end
      JOB_STATUS_B: begin
        if (i_b_valid) begin
          state_nxt = fatal_status ? JOB_STOPPED : JOB_IDLE;
        end
      end
      JOB_STOPPED: begin
        if (i_seq_restart) state_nxt = JOB_IDLE;
      end
      default: state_nxt = JOB_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Job control registers
  // ---------------------------------------------------------------------------
  logic abortable;
  logic own_release_r;

  assign abortable = (state_r == JOB_DECIDE) || (state_r == JOB_PAIR) || (state_r == JOB_CONST) ||
                     (state_r == JOB_SETUP) || (state_r == JOB_PASS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= JOB_IDLE;
      pass_r           <= '0;
      code_r           <= ST_DONE;
      slot_held_r      <= 1'b0;
      slot_r           <= '0;
      job_sat_r        <= 1'b0;
      abort_req_r      <= 1'b0;
      stop_r           <= 1'b0;
      settle_r         <= '0;
      eng_done_seen_r  <= 1'b0;
      comp_done_seen_r <= 1'b0;
      const_start_r    <= 1'b0;
      own_release_r    <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      const_start_r <= 1'b0;
      own_release_r <= 1'b0;

      // Job start
      if (take) begin
        pass_r      <= '0;
        code_r      <= ST_DONE;
        job_sat_r   <= 1'b0;
        abort_req_r <= 1'b0;
        stop_r      <= 1'b0;
      end

      // Abort request, kept until a state that acts on it
      if (abortable && i_abort) begin
        abort_req_r <= 1'b1;
      end

      if (i_job_sat && (state_r != JOB_IDLE) && (state_r != JOB_STOPPED)) begin
        job_sat_r <= 1'b1;
      end

      unique case (state_r)
        JOB_DECIDE: begin
          if (job_check_r.code != ST_DONE) begin
            code_r <= job_check_r.code;
          end else if (abort_now) begin
            code_r <= ST_ERR_ABORT;
          end
        end

        JOB_PAIR: begin
          if (pair_done && (pair_code == ST_DONE)) begin
            slot_held_r <= 1'b1;
            slot_r      <= pair_slot;
          end
          if (abort_now) begin
            code_r <= ST_ERR_ABORT;
          end else if (pair_done) begin
            if (pair_code != ST_DONE) begin
              code_r <= pair_code;
            end else if (frame_reject) begin
              code_r <= ST_ERR_FRAME;
            end else begin
              const_start_r <= 1'b1;
            end
          end
        end

        // An abort waits for the constants, whose shared units may still
        // answer a request, and then ends the job before its first pass
        JOB_CONST: begin
          if (const_done) begin
            if (abort_now) begin
              code_r <= ST_ERR_ABORT;
            end else begin
              pass_r <= pass_r + pass_num_t'(1);
            end
          end
        end

        JOB_SETUP: begin
          eng_done_seen_r  <= pass_empty;
          comp_done_seen_r <= pass_empty;
        end

        JOB_PASS: begin
          if (i_eng_pass_done) eng_done_seen_r <= 1'b1;
          if (i_comp_done) comp_done_seen_r <= 1'b1;

          // The record is free once pass 1 has read its last element
          if ((pass_r == pass_num_t'(1)) && i_eng_rd_done && slot_held_r) begin
            slot_held_r   <= 1'b0;
            own_release_r <= 1'b1;
          end

          if (fault) begin
            code_r   <= fault_code;
            stop_r   <= 1'b1;
            settle_r <= SETTLE_W'(DRAIN_SETTLE);
          end else if (pass_complete && (pass_r != pass_num_t'(PASS_LAST))) begin
            pass_r <= pass_r + pass_num_t'(1);
          end
        end

        JOB_DRAIN: begin
          if (settle_r != '0) begin
            settle_r <= settle_r - SETTLE_W'(1);
          end
        end

        JOB_END: begin
          if (slot_held_r) begin
            slot_held_r   <= 1'b0;
            own_release_r <= 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Status write, registers, events and frame state
  // ===========================================================================
  rdg_seq_status u_status (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_job_cycles       (job_cycles_r),
      .i_acq_num          (job_desc_r.acq_num),
      .i_first_angle      (job_desc_r.first_angle),
      .i_last_angle       (job_desc_r.last_angle),
      .i_entry_num        (job_entry_r[AXI_ADDR_W-1:DESC_SHIFT]),
      .i_index            (job_index_r),
      .i_code             (code_r),
      .i_pass             (pass_r),
      .i_sat              (job_sat_r),
      .i_form             (state_r == JOB_END),
      .i_aw_phase         (state_r == JOB_STATUS_AW),
      .i_w_phase          (state_r == JOB_STATUS_W),
      .i_status_b         (status_b),
      .i_fatal_status     (fatal_status),
      .i_stop_fatal_fetch (stop_fatal_fetch),
      .i_fatal_fetch_index(fatal_pend_index),
      .i_stale            (pair_stale),
      .i_queue_idle       (queue_idle),
      .i_running          ((state_r != JOB_IDLE) && (state_r != JOB_STOPPED)),
      .i_stopped          (state_r == JOB_STOPPED),
      .i_queue_busy       (queue_busy),
      .i_desc_head        (desc_head),
      .o_aw_valid         (o_aw_valid),
      .o_aw               (o_aw),
      .o_w_valid          (o_w_valid),
      .o_w                (o_w),
      .o_events           (o_events),
      .o_status           (o_status),
      .o_frame_open       (frame_open),
      .o_frame_failed     (frame_failed)
  );

  // ===========================================================================
  // Pass configuration and write guard windows
  // ===========================================================================
  logic eng_start_r;
  logic comp_start_r;
  logic flush_r;
  logic traffic;
  logic status_win;

  // Windows open with the state that uses them
  assign traffic = (state_nxt == JOB_CONST) || (state_nxt == JOB_SETUP) ||
                   (state_nxt == JOB_PASS) || (state_nxt == JOB_DRAIN) || (state_nxt == JOB_CLEAR);
  assign status_win = (state_nxt == JOB_STATUS_AW) || (state_nxt == JOB_STATUS_W) ||
                      (state_nxt == JOB_STATUS_B);

  rdg_seq_pass #(
      .SINC_EN(SINC_EN)
  ) u_pass (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (job_desc_r),
      .i_check       (job_check_r),
      .i_buf_end     (job_buf_end_r),
      .i_entry       (job_entry_r),
      .i_entry_end   (job_entry_end_r),
      .i_slot        (slot_r),
      .i_flagged     (pair_flagged),
      .i_fft_sched   (i_fft_sched),
      .i_ring_base   (i_ring_cfg.base),
      .i_ring_stride (i_ring_cfg.stride),
      .i_ring_end    (ring_end),
      .i_setup       (state_r == JOB_SETUP),
      .i_pass        (pass_r),
      .i_traffic     (traffic),
      .i_status_win  (status_win),
      .o_eng_cfg     (o_eng_cfg),
      .o_comp_cfg    (o_comp_cfg),
      .o_guard_acq   (o_guard_acq),
      .o_guard_status(o_guard_status),
      .o_guard_comp  (o_guard_comp),
      .o_guard_dma   (o_guard_dma)
  );

  // Starts follow the configuration by one cycle, flushes enter containment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_start_r  <= 1'b0;
      comp_start_r <= 1'b0;
      flush_r      <= 1'b0;
    end else begin
      eng_start_r <= (state_r == JOB_SETUP) && !pass_empty;
      comp_start_r <= (state_r == JOB_SETUP) && (pass_r == pass_num_t'(PASS_LAST)) && !pass_empty;
      flush_r <= ((state_nxt == JOB_DRAIN) && (state_r != JOB_DRAIN)) || (state_r == JOB_CLEAR);
    end
  end

  assign const_flush = flush_r;
  assign o_eng_start = eng_start_r;
  assign o_eng_flush = flush_r;
  assign o_eng_stop = stop_r;
  assign o_comp_start = comp_start_r;
  assign o_comp_flush = flush_r;
  assign o_comp_stop = stop_r;

  assign o_slot_release = i_rst_n && (pair_release || own_release_r);
  assign o_frame_start = const_start_r && job_desc_r.first_angle;

  // The next descriptor is fetched between jobs and while pass 4 runs
  assign prefetch_window = (state_r == JOB_IDLE) ||
                           ((pass_r == pass_num_t'(PASS_LAST)) && (state_r != JOB_STOPPED));

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_aw_valid && !o_w_valid && !o_ar_valid)
  else $error("%m: request in reset");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )))
  else $error("%m: status write request dropped before it was accepted");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )))
  else $error("%m: status write data dropped before it was accepted");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> (state_r == JOB_STATUS_B))
  else $error("%m: status write response without a write in flight");

  a_status_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> (o_guard_status[0].en && (o_aw.addr == o_guard_status[0].base)))
  else $error("%m: status write outside its own window");

  a_one_slot_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pair_release && own_release_r))
  else $error("%m: two slot releases in one cycle");

  a_pair_release_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_release |-> (state_r == JOB_PAIR))
  else $error("%m: pairing released a slot outside the search");

  a_no_traffic_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_eng_err || i_comp_err || i_eng_pass_done || i_comp_done) |->
      ((state_r == JOB_PASS) || (state_r == JOB_DRAIN) || (state_r == JOB_CLEAR)))
  else $error("%m: engine or compounder event outside a pass");

  a_start_needs_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_eng_start || o_comp_start) |-> !stop_r)
  else $error("%m: pass started during containment");

  a_empty_pass_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_eng_start || o_comp_start) |-> !pass_empty)
  else $error("%m: empty pass 4 started the engine or the compounder");

  a_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> $stable(fetch_entry))
  else $error("%m: descriptor entry changed in the cycle before the take");

  a_const_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) const_start_r |-> !const_busy)
  else $error("%m: per-job constants started while busy");

  a_pass_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_r <= pass_num_t'(PASS_LAST))
  else $error("%m: pass number %0d out of range", pass_r);

  a_pair_idle_at_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !pair_busy && !slot_held_r)
  else $error("%m: job taken while the previous one still pairs or holds a slot");

endmodule
