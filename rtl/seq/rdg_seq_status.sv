// =============================================================================
// rdg_seq_status.sv : job status write, registers, events and frame state
// =============================================================================

module rdg_seq_status
  import rdg_pkg::*;
  import rdg_reg_pkg::*;
  import rdg_seq_pkg::*;
#(
    localparam int ENTRY_W = AXI_ADDR_W - DESC_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Running job
    input logic         [   STAMP_W-1:0] i_job_cycles,
    input logic         [ ACQ_NUM_W-1:0] i_acq_num,
    input logic                          i_first_angle,
    input logic                          i_last_angle,
    input logic         [   ENTRY_W-1:0] i_entry_num,
    input logic         [DESC_IDX_W-1:0] i_index,
    input status_code_e                  i_code,
    input logic         [PASS_NUM_W-1:0] i_pass,
    input logic                          i_sat,

    // Sequencer state
    input logic                  i_form,
    input logic                  i_aw_phase,
    input logic                  i_w_phase,
    input logic                  i_status_b,
    input logic                  i_fatal_status,
    input logic                  i_stop_fatal_fetch,
    input logic [DESC_IDX_W-1:0] i_fatal_fetch_index,
    input logic                  i_stale,
    input logic                  i_queue_idle,
    input logic                  i_running,
    input logic                  i_stopped,
    input logic                  i_queue_busy,
    input logic [DESC_IDX_W-1:0] i_desc_head,

    // Status write client, response handled by the sequencer
    output logic    o_aw_valid,
    output axi_ax_t o_aw,
    output logic    o_w_valid,
    output axi_w_t  o_w,

    output reg_events_t o_events,
    output reg_status_t o_status,
    output logic        o_frame_open,
    output logic        o_frame_failed
);

  // ===========================================================================
  // Status word
  // ===========================================================================
  status_t status_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_word_r <= '0;
    end else if (i_form) begin
      status_word_r <= '{
          cycles: i_job_cycles,
          acq_num: i_acq_num,
          reserved: '0,
          saturated: i_sat,
          pass: i_pass,
          code: i_code
      };
    end
  end

  assign o_aw_valid = i_rst_n && i_aw_phase;
  assign o_aw = '{id: WR_ID_STATUS, addr: {i_entry_num, DESC_SHIFT'(STATUS_BEAT_OFS)}, len: '0};
  assign o_w_valid = i_rst_n && i_w_phase;
  assign o_w.data = AXI_DATA_W'(status_word_r) << (STATUS_BYTE * 8);
  assign o_w.strb = STATUS_STRB;
  assign o_w.last = 1'b1;

  // ===========================================================================
  // Frame state
  // ===========================================================================
  logic job_failed;

  assign job_failed = (i_code != ST_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_frame_open   <= 1'b0;
      o_frame_failed <= 1'b0;
    end else if (i_fatal_status || i_stop_fatal_fetch) begin
      o_frame_open   <= 1'b0;
      o_frame_failed <= 1'b0;
    end else if (i_status_b) begin
      if (i_last_angle) begin
        o_frame_open   <= 1'b0;
        o_frame_failed <= 1'b0;
      end else if (i_first_angle) begin
        o_frame_open   <= 1'b1;
        o_frame_failed <= job_failed;
      end else begin
        o_frame_failed <= o_frame_failed || job_failed;
      end
    end
  end

  // ===========================================================================
  // Registers, counters and interrupts
  // ===========================================================================
  status_t                    last_status_r;
  logic    [            31:0] job_cycles_r;
  logic    [FATAL_CODE_W-1:0] fatal_code_r;
  logic    [  DESC_IDX_W-1:0] fatal_index_r;
  logic                       evt_done_r;
  logic                       evt_err_r;
  logic                       evt_stale_r;
  logic                       evt_stop_r;
  logic                       evt_empty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_status_r <= '0;
      job_cycles_r  <= '0;
      fatal_code_r  <= '0;
      fatal_index_r <= '0;
      evt_done_r    <= 1'b0;
      evt_err_r     <= 1'b0;
      evt_stale_r   <= 1'b0;
      evt_stop_r    <= 1'b0;
      evt_empty_r   <= 1'b0;
    end else begin
      evt_done_r  <= i_status_b && !job_failed;
      evt_err_r   <= i_status_b && job_failed;
      evt_stale_r <= i_stale;
      evt_stop_r  <= i_fatal_status || i_stop_fatal_fetch;
      evt_empty_r <= i_status_b && i_queue_idle;

      if (i_status_b) begin
        last_status_r <= status_word_r;
        job_cycles_r  <= i_job_cycles;
      end

      if (i_fatal_status) begin
        fatal_code_r  <= FATAL_CODE_W'(ST_FATAL_STATUS);
        fatal_index_r <= i_index;
      end else if (i_stop_fatal_fetch) begin
        fatal_code_r  <= FATAL_CODE_W'(ST_FATAL_FETCH);
        fatal_index_r <= i_fatal_fetch_index;
      end
    end
  end

  always_comb begin
    o_events = '0;
    o_events.job_done = evt_done_r;
    o_events.job_err = evt_err_r;
    o_events.slot_stale = evt_stale_r;
    o_events.seq_stop = evt_stop_r;
    o_events.desc_empty = evt_empty_r;

    o_status = '0;
    o_status.seq_busy    = i_running || i_queue_busy;
    o_status.seq_stopped = i_stopped;
    o_status.pass = i_running ? i_pass : '0;
    o_status.job_acq_num = i_acq_num;
    o_status.desc_head = i_desc_head;
    o_status.job_cycles = job_cycles_r;
    o_status.last_status = last_status_r;
    o_status.fatal_code = fatal_code_r;
    o_status.fatal_index = fatal_index_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_form, i_aw_phase, i_w_phase}
  ))
  else $error("%m: status write phases overlap");

  a_fatal_is_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fatal_status |-> i_status_b)
  else $error("%m: fatal status without a status response");

endmodule
