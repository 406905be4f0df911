// =============================================================================
// rdg_acq_header.sv : overrange counts, channel health and header beats
// =============================================================================

module rdg_acq_header
  import rdg_pkg::*;
  import rdg_acq_pkg::*;
  import rdg_health_pkg::*;
#(
    parameter bit HEALTH_EN = 1'b0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Shadowed health thresholds, unused without channel health
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [    ENERGY_W-1:0] i_health_floor,
    input  logic       [     RATIO_W-1:0] i_health_dead,
    input  logic       [     RATIO_W-1:0] i_health_hot,
    input  logic       [ OVR_LIMIT_W-1:0] i_health_ovr,
    input  logic       [IMP_THRESH_W-1:0] i_health_impulse,
    // Samples, read only by the health statistics
    input  logic                          i_acq_start,
    input  logic                          i_smp_valid,
    input  logic       [             1:0] i_smp_phase,
    input  logic       [       LEN_W-1:0] i_smp_index,
    input  cplx16_t                       i_smp_data      [AFE_LANES],
    /* verilator lint_on UNUSEDSIGNAL */
    // Ingest overrange pulses
    input  logic       [   AFE_LANES-1:0] i_ovr_lanes,
    input  logic       [             1:0] i_ovr_phase,
    // Record close
    input  logic                          i_closing,
    input  logic                          i_close_header,
    input  logic       [      SLOT_W-1:0] i_cur_slot,
    input  logic       [   ACQ_NUM_W-1:0] i_cur_num,
    input  logic       [       LEN_W-1:0] i_cur_len,
    input  acq_flags_t                    i_acq_flags,
    // Snapshot in use until its header bursts are read or dropped
    output logic                          o_snap_busy,
    input  logic                          i_snap_free,
    // Header beat
    input  logic       [  HDR_BEAT_W-1:0] i_hdr_beat,
    output logic       [  AXI_DATA_W-1:0] o_header_data,
    // Health marks of the header record
    output logic                          o_marks_ready,
    output logic                          o_marks_valid,
    output logic       [      NUM_CH-1:0] o_marks_dead,
    output logic       [      NUM_CH-1:0] o_marks_hot,
    output logic                          o_marks_unusable,
    output logic       [      SLOT_W-1:0] o_hdr_slot,
    output logic       [   ACQ_NUM_W-1:0] o_hdr_num
);

  // ---------------------------------------------------------------------------
  // Overrange counts and snapshot
  // ---------------------------------------------------------------------------
  logic       [   SLOT_W-1:0] hdr_slot_r;
  logic       [ACQ_NUM_W-1:0] hdr_num_r;
  logic                       snap_busy_r;
  logic       [AFE_LANES-1:0] ovr_lanes_r;
  logic       [          1:0] ovr_phase_r;
  logic                       clear_counts_r;
  logic                       capture_r;
  logic       [    OVR_W-1:0] ovr_count_r    [NUM_CH];
  logic       [    OVR_W-1:0] ovr_count_nxt  [NUM_CH];
  logic       [    OVR_W-1:0] ovr_snap_r     [NUM_CH];
  logic       [    LEN_W-1:0] hdr_len_r;
  acq_flags_t                 hdr_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_lanes_r    <= '0;
      ovr_phase_r    <= '0;
      clear_counts_r <= 1'b0;
      capture_r      <= 1'b0;
    end else begin
      ovr_lanes_r    <= i_ovr_lanes;
      ovr_phase_r    <= i_ovr_phase;
      clear_counts_r <= i_closing;
      capture_r      <= i_close_header;
    end
  end

  // One saturating incrementer per lane, shared by the lane's four channels
  always_comb begin
    logic [OVR_W-1:0] count;
    ovr_count_nxt = ovr_count_r;
    for (int l = 0; l < AFE_LANES; l++) begin
      count = ovr_count_r[AFE_PHASES*l+int'(ovr_phase_r)];
      if (ovr_lanes_r[l] && (count != '1)) begin
        ovr_count_nxt[AFE_PHASES*l+int'(ovr_phase_r)] = count + OVR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_counts_r) begin
      for (int c = 0; c < NUM_CH; c++) begin
        ovr_count_r[c] <= '0;
      end
    end else begin
      ovr_count_r <= ovr_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture_r) begin
      ovr_snap_r <= ovr_count_nxt;
    end
    if (i_close_header) begin
      hdr_slot_r  <= i_cur_slot;
      hdr_num_r   <= i_cur_num;
      hdr_len_r   <= i_cur_len;
      hdr_flags_r <= i_acq_flags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_busy_r <= 1'b0;
    end else if (i_close_header) begin
      snap_busy_r <= 1'b1;
    end else if (i_snap_free) begin
      snap_busy_r <= 1'b0;
    end
  end

  assign o_snap_busy = snap_busy_r;
  assign o_hdr_slot  = hdr_slot_r;
  assign o_hdr_num   = hdr_num_r;

  // ---------------------------------------------------------------------------
  // Channel health
  // ---------------------------------------------------------------------------
  // The header waits for the marks of its record, and the marks stay until
  // the next header, which cannot close before this one has been read out.
  logic                    marks_valid;
  logic                    marks_ready;
  logic [      NUM_CH-1:0] marks_dead;
  logic [      NUM_CH-1:0] marks_hot;
  logic [    ENERGY_W-1:0] marks_energy    [NUM_CH];
  logic [    ENERGY_W-1:0] marks_median;
  logic [  CH_COUNT_W-1:0] marks_above;
  logic [  CH_COUNT_W-1:0] marks_flagged;
  logic                    marks_unusable;
  logic [IMP_THRESH_W-1:0] marks_threshold;

  if (HEALTH_EN) begin : g_health
    rdg_health_stats u_health_stats (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_floor     (i_health_floor),
        .i_dead_ratio(i_health_dead),
        .i_hot_ratio (i_health_hot),
        .i_ovr_limit (i_health_ovr),
        .i_threshold (i_health_impulse),
        .i_acq_start (i_acq_start),
        .i_smp_valid (i_smp_valid),
        .i_smp_phase (i_smp_phase),
        .i_smp_index (i_smp_index),
        .i_smp_data  (i_smp_data),
        .i_close     (i_close_header),
        .i_ovr_count (ovr_snap_r),
        .o_ready     (marks_ready),
        .o_mark_valid(marks_valid),
        .o_dead      (marks_dead),
        .o_hot       (marks_hot),
        .o_energy    (marks_energy),
        .o_median    (marks_median),
        .o_above     (marks_above),
        .o_flagged   (marks_flagged),
        .o_unusable  (marks_unusable),
        .o_threshold (marks_threshold)
    );
  end else begin : g_no_health
    assign marks_ready     = 1'b1;
    assign marks_valid     = 1'b0;
    assign marks_dead      = '0;
    assign marks_hot       = '0;
    assign marks_median    = '0;
    assign marks_above     = '0;
    assign marks_flagged   = '0;
    assign marks_unusable  = 1'b0;
    assign marks_threshold = '0;
    for (genvar c = 0; c < NUM_CH; c++) begin : g_energy
      assign marks_energy[c] = '0;
    end
  end

  assign o_marks_ready    = marks_ready;
  assign o_marks_valid    = marks_valid;
  assign o_marks_dead     = marks_dead;
  assign o_marks_hot      = marks_hot;
  assign o_marks_unusable = marks_unusable;

  // ---------------------------------------------------------------------------
  // Header beat
  // ---------------------------------------------------------------------------
  // Words 0 to 7 in beat 0, energies in beats 1 to 8, overrange
  // counts in beats 9 to 12 and the median in beat 13
  always_comb begin
    o_header_data = '0;
    if (i_hdr_beat == '0) begin
      o_header_data[31:0]    = {5'b0, hdr_len_r, hdr_num_r};
      o_header_data[63:32]   = {27'b0, hdr_flags_r};
      o_header_data[127:64]  = marks_dead;
      o_header_data[191:128] = marks_hot;
      o_header_data[223:192] = 32'(marks_threshold);
      o_header_data[255:224] = {15'b0, marks_unusable, 1'b0, marks_flagged, 1'b0, marks_above};
    end
    for (int k = 0; k < HDR_ENERGY_BEATS; k++) begin
      if (i_hdr_beat == HDR_BEAT_W'(HDR_ENERGY_BEAT + k)) begin
        for (int c = 0; c < WORDS_PER_BEAT; c++) begin
          o_header_data[c*ENERGY_W+:ENERGY_W] = marks_energy[WORDS_PER_BEAT*k+c];
        end
      end
    end
    if (i_hdr_beat == HDR_BEAT_W'(HDR_MEDIAN_BEAT)) begin
      o_header_data[ENERGY_W-1:0] = marks_median;
    end
    for (int k = 0; k < HDR_OVR_BEATS; k++) begin
      if (i_hdr_beat == HDR_BEAT_W'(HDR_OVR_BEAT + k)) begin
        for (int c = 0; c < CH_PER_BEAT; c++) begin
          o_header_data[c*OVR_W+:OVR_W] = ovr_snap_r[CH_PER_BEAT*k+c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_snapshot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_header |-> !snap_busy_r)
  else $error("%m: header closed while the snapshot is in use");

endmodule
