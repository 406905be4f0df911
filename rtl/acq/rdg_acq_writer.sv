// =============================================================================
// rdg_acq_writer.sv : acquisition writer into the raw-record ring
// =============================================================================

module rdg_acq_writer
  import rdg_pkg::*;
  import rdg_acq_pkg::*;
  import rdg_health_pkg::*;
#(
    parameter bit HEALTH_EN = 1'b0
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Shadowed health thresholds
    input  logic        [    ENERGY_W-1:0] i_health_floor,
    input  logic        [     RATIO_W-1:0] i_health_dead,
    input  logic        [     RATIO_W-1:0] i_health_hot,
    input  logic        [ OVR_LIMIT_W-1:0] i_health_ovr,
    input  logic        [IMP_THRESH_W-1:0] i_health_impulse,
    // Ring registers, KiB aligned so bits 9:0 are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  AXI_ADDR_W-1:0] i_ring_base,
    input  logic        [  AXI_ADDR_W-1:0] i_ring_stride,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [        SLOT_W:0] i_ring_slots,
    // DDC
    input  logic                           i_acq_start,
    input  logic        [       LEN_W-1:0] i_acq_len,
    input  logic                           i_smp_valid,
    input  logic        [             1:0] i_smp_phase,
    input  logic        [       LEN_W-1:0] i_smp_index,
    input  cplx16_t                        i_smp_data      [AFE_LANES],
    input  logic                           i_acq_end,
    input  logic                           i_acq_abort,
    input  acq_flags_t                     i_acq_flags,
    // Ingest overrange pulses
    input  logic        [   AFE_LANES-1:0] i_ovr_lanes,
    input  logic        [             1:0] i_ovr_phase,
    // AXI write client
    output logic                           o_aw_valid,
    output axi_ax_t                        o_aw,
    input  logic                           i_aw_ready,
    output logic                           o_w_valid,
    output axi_w_t                         o_w,
    input  logic                           i_w_ready,
    input  logic                           i_b_valid,
    input  axi_b_t                         i_b,
    // Sequencer
    output slot_entry_t                    o_slots         [MAX_SLOTS],
    output logic        [      SLOT_W-1:0] o_oldest,
    output logic        [        SLOT_W:0] o_used_count,
    output logic        [   ACQ_NUM_W-1:0] o_next_num,
    input  logic                           i_release,
    // Events
    output logic                           o_evt_filled,
    output logic                           o_evt_dropped,
    output logic                           o_evt_damaged,
    // Health marks of a closed record, for the channel counters
    output logic                           o_marks_valid,
    output logic        [      NUM_CH-1:0] o_marks_dead,
    output logic        [      NUM_CH-1:0] o_marks_hot
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [KIB_ADDR_W-1:0] kib_addr_t;

  // ---------------------------------------------------------------------------
  // Per-slot tracking state
  // ---------------------------------------------------------------------------
  logic       [MAX_SLOTS-1:0] slot_stop;
  logic       [MAX_SLOTS-1:0] pending;

  // ---------------------------------------------------------------------------
  // Open acquisition
  // ---------------------------------------------------------------------------
  logic                       open_r;
  logic                       kept_r;
  slot_t                      cur_slot_r;
  logic       [ACQ_NUM_W-1:0] cur_num_r;
  logic       [    LEN_W-1:0] cur_len_r;
  logic       [    GROUP_W:0] groups_r;
  logic                       keep;
  slot_t                      newest;
  logic                       claim;
  logic                       closing;
  logic                       restart;
  logic                       close_live;
  logic                       close_header;
  logic                       close_stop;
  logic                       close_damaged;
  acq_flags_t                 close_flags;
  logic                       groups_done;
  logic                       snap_busy;

  assign claim       = i_acq_start && keep;
  assign closing     = open_r && (i_acq_end || i_acq_abort || i_acq_start);
  assign restart     = open_r && i_acq_start && !i_acq_end && !i_acq_abort;
  assign close_live  = closing && kept_r && !slot_stop[cur_slot_r];
  assign groups_done = (groups_r == {1'b0, cur_len_r[LEN_W-1:COL_W]});

  // End of a kept acquisition
  // A header needs a whole record and a free snapshot. Every other close
  // stops the acquisition, and any damage flag makes the outcome DAMAGED.
  always_comb begin
    close_header  = close_live && i_acq_end && groups_done && !snap_busy;
    close_stop    = close_live && !close_header;
    close_damaged = close_stop || (close_live && i_acq_end && (i_acq_flags != '0));
    close_flags   = (i_acq_end || i_acq_abort) ? i_acq_flags : '0;
    if (restart) begin
      close_flags.restarted = 1'b1;
    end
    if (close_live && i_acq_end && groups_done && snap_busy) begin
      close_flags.overflow = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      kept_r <= 1'b0;
    end else if (i_acq_start) begin
      open_r <= 1'b1;
      kept_r <= keep;
    end else if (i_acq_end || i_acq_abort) begin
      open_r <= 1'b0;
      kept_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_acq_start) begin
      cur_slot_r <= newest;
      cur_num_r  <= o_next_num;
      cur_len_r  <= i_acq_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------
  logic                       outcome;
  slot_t                      outcome_slot;
  logic                       outcome_damaged;
  acq_flags_t                 outcome_flags;

  // Health marks, defined with the header below
  logic                       marks_valid;
  logic                       marks_ready;
  logic       [   NUM_CH-1:0] marks_dead;
  logic       [   NUM_CH-1:0] marks_hot;
  logic                       marks_unusable;
  slot_t                      hdr_slot;
  logic       [ACQ_NUM_W-1:0] hdr_num;

  rdg_slot_table u_slot_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ring_slots     (i_ring_slots),
      .i_start          (i_acq_start),
      .i_start_len      (i_acq_len),
      .o_start_keep     (keep),
      .o_newest         (newest),
      .i_outcome        (outcome),
      .i_outcome_slot   (outcome_slot),
      .i_outcome_damaged(outcome_damaged),
      .i_outcome_flags  (outcome_flags),
      .i_marks          (marks_valid),
      .i_marks_slot     (hdr_slot),
      .i_marks_num      (hdr_num),
      .i_marks_unusable (marks_unusable),
      .i_marks_flagged  (marks_dead | marks_hot),
      .o_slots          (o_slots),
      .o_oldest         (o_oldest),
      .o_used_count     (o_used_count),
      .o_next_num       (o_next_num),
      .i_release        (i_release),
      .o_evt_filled     (o_evt_filled),
      .o_evt_dropped    (o_evt_dropped),
      .o_evt_damaged    (o_evt_damaged)
  );

  // ---------------------------------------------------------------------------
  // Slot address
  // ---------------------------------------------------------------------------
  // base + slot * stride in KiB units. The base and the partial products of
  // the slot bits are reduced to two carry-save words in the first stage and
  // added in two halves in the next two, and the first group follows.
  localparam int KIB_LOW_W = KIB_ADDR_W / 2;
  localparam int KIB_HIGH_W = KIB_ADDR_W - KIB_LOW_W;

  kib_addr_t       base_kib_r;
  kib_addr_t       stride_kib_r;
  slot_t           addr_slot_r;
  logic      [3:0] addr_stage_r;
  kib_addr_t       save_sum;
  kib_addr_t       save_carry;
  kib_addr_t       save_sum_r;
  kib_addr_t       save_carry_r;
  logic            low_carry_r;
  kib_addr_t       slot_kib_r;
  kib_addr_t       group_kib_r;
  logic            group_done;

  // Sum and carry of three words, the carry shifted into its place
  function automatic void save_add(input kib_addr_t a, input kib_addr_t b, input kib_addr_t c,
                                   output kib_addr_t sum, output kib_addr_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  always_comb begin
    save_sum   = base_kib_r;
    save_carry = '0;
    for (int k = 0; k < $bits(slot_t); k++) begin
      save_add(save_sum, save_carry, addr_slot_r[k] ? stride_kib_r << k : '0, save_sum, save_carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_stage_r <= '0;
    end else begin
      addr_stage_r <= {addr_stage_r[2:0], claim};
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      base_kib_r   <= i_ring_base[AXI_ADDR_W-1:KIB_SHIFT];
      stride_kib_r <= i_ring_stride[AXI_ADDR_W-1:KIB_SHIFT];
      addr_slot_r  <= newest;
    end
    if (addr_stage_r[0]) begin
      save_sum_r   <= save_sum;
      save_carry_r <= save_carry;
    end
    if (addr_stage_r[1]) begin
      {low_carry_r, slot_kib_r[KIB_LOW_W-1:0]} <= (KIB_LOW_W + 1)'(save_sum_r[KIB_LOW_W-1:0]) +
                                                  (KIB_LOW_W + 1)'(save_carry_r[KIB_LOW_W-1:0]);
    end
    if (addr_stage_r[2]) begin
      slot_kib_r[KIB_ADDR_W-1:KIB_LOW_W] <= save_sum_r[KIB_ADDR_W-1:KIB_LOW_W] +
                                            save_carry_r[KIB_ADDR_W-1:KIB_LOW_W] +
                                            KIB_HIGH_W'(low_carry_r);
    end
    if (addr_stage_r[3]) begin
      group_kib_r <= slot_kib_r + kib_addr_t'(1);
    end else if (group_done) begin
      group_kib_r <= group_kib_r + kib_addr_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Sample beats and halves
  // ---------------------------------------------------------------------------
  logic                  collecting;
  logic                  take_beat;
  logic                  overflow;
  logic                  write_beat;
  logic                  fill_half_r;
  logic [NUM_HALVES-1:0] half_busy_r;
  logic [NUM_HALVES-1:0] half_free;

  assign collecting = open_r && kept_r && !slot_stop[cur_slot_r];
  assign take_beat  = i_smp_valid && collecting && (i_smp_index < cur_len_r);
  assign overflow   = take_beat && half_busy_r[fill_half_r];
  assign write_beat = take_beat && !overflow;
  assign group_done = write_beat && (i_smp_index[COL_W-1:0] == '1) && (i_smp_phase == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_half_r <= 1'b0;
      half_busy_r <= '0;
      groups_r    <= '0;
    end else begin
      for (int h = 0; h < NUM_HALVES; h++) begin
        if (group_done && (fill_half_r == h[0])) begin
          half_busy_r[h] <= 1'b1;
        end else if (half_free[h]) begin
          half_busy_r[h] <= 1'b0;
        end
      end
      if (group_done) begin
        fill_half_r <= !fill_half_r;
      end
      if (i_acq_start) begin
        groups_r <= '0;
      end else if (group_done) begin
        groups_r <= groups_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Overrange counts, channel health and header beats
  // ---------------------------------------------------------------------------
  logic                  snap_free;
  logic [HDR_BEAT_W-1:0] s1_hdr_beat_r;
  logic [AXI_DATA_W-1:0] header_data;

  rdg_acq_header #(
      .HEALTH_EN(HEALTH_EN)
  ) u_header (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_health_floor  (i_health_floor),
      .i_health_dead   (i_health_dead),
      .i_health_hot    (i_health_hot),
      .i_health_ovr    (i_health_ovr),
      .i_health_impulse(i_health_impulse),
      .i_acq_start     (i_acq_start),
      .i_smp_valid     (i_smp_valid),
      .i_smp_phase     (i_smp_phase),
      .i_smp_index     (i_smp_index),
      .i_smp_data      (i_smp_data),
      .i_ovr_lanes     (i_ovr_lanes),
      .i_ovr_phase     (i_ovr_phase),
      .i_closing       (closing),
      .i_close_header  (close_header),
      .i_cur_slot      (cur_slot_r),
      .i_cur_num       (cur_num_r),
      .i_cur_len       (cur_len_r),
      .i_acq_flags     (i_acq_flags),
      .o_snap_busy     (snap_busy),
      .i_snap_free     (snap_free),
      .i_hdr_beat      (s1_hdr_beat_r),
      .o_header_data   (header_data),
      .o_marks_ready   (marks_ready),
      .o_marks_valid   (marks_valid),
      .o_marks_dead    (marks_dead),
      .o_marks_hot     (marks_hot),
      .o_marks_unusable(marks_unusable),
      .o_hdr_slot      (hdr_slot),
      .o_hdr_num       (hdr_num)
  );

  assign o_marks_valid = marks_valid;
  assign o_marks_dead  = marks_dead;
  assign o_marks_hot   = marks_hot;

  // ---------------------------------------------------------------------------
  // Burst job queue
  // ---------------------------------------------------------------------------
  localparam int JOBQ_PTR_W = $clog2(JOBQ_DEPTH);

  burst_job_t                  jobq_r       [JOBQ_DEPTH];
  logic       [JOBQ_PTR_W-1:0] jobq_wr_r;
  logic       [JOBQ_PTR_W-1:0] jobq_rd_r;
  logic       [  JOBQ_PTR_W:0] jobq_count_r;
  logic                        jobq_push;
  burst_job_t                  jobq_wdata;
  logic                        jobq_pop;

  always_comb begin
    jobq_push  = group_done || close_header;
    jobq_wdata = '0;
    if (close_header) begin
      jobq_wdata.kind = JOB_HEADER;
      jobq_wdata.slot = cur_slot_r;
      jobq_wdata.addr = {slot_kib_r, KIB_SHIFT'(0)};
    end else begin
      jobq_wdata.kind        = JOB_GROUP;
      jobq_wdata.slot        = cur_slot_r;
      jobq_wdata.half        = fill_half_r;
      jobq_wdata.addr        = {group_kib_r, KIB_SHIFT'(0)};
      jobq_wdata.tile_stride = {cur_len_r, 6'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobq_wr_r    <= '0;
      jobq_rd_r    <= '0;
      jobq_count_r <= '0;
    end else begin
      jobq_wr_r    <= jobq_wr_r + JOBQ_PTR_W'(jobq_push);
      jobq_rd_r    <= jobq_rd_r + JOBQ_PTR_W'(jobq_pop);
      jobq_count_r <= jobq_count_r + (JOBQ_PTR_W + 1)'(jobq_push) - (JOBQ_PTR_W + 1)'(jobq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (jobq_push) begin
      jobq_r[jobq_wr_r] <= jobq_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // AW generation
  // ---------------------------------------------------------------------------
  logic                          act_valid_r;
  job_kind_e                     act_kind_r;
  slot_t                         act_slot_r;
  logic                          act_half_r;
  logic      [TILE_STRIDE_W-1:0] act_stride_r;
  logic      [  BURST_IDX_W-1:0] act_burst_r;
  logic      [   AXI_ADDR_W-1:0] act_tile_r;
  logic      [   AXI_ADDR_W-1:0] act_upper_next_r;
  logic      [  TILE_STRIDE_W:0] act_lower_next;
  logic                          aw_valid_r;
  logic      [   AXI_ADDR_W-1:0] aw_addr_r;
  logic                          aw_fire;
  logic                          act_last;
  logic                          act_drop;
  logic                          act_present;
  logic                          tagq_full;
  logic      [        OUT_W-1:0] tagq_count;
  logic                          wcmd_full;
  logic                          drop_half;
  logic                          drop_snap;

  assign aw_fire = o_aw_valid && i_aw_ready;
  assign act_last    = (act_kind_r == JOB_GROUP) ? (act_burst_r == BURST_IDX_W'(GROUP_BURSTS - 1)) :
                                                   (act_burst_r == BURST_IDX_W'(HEADER_BURSTS - 1));
  assign act_drop = act_valid_r && !aw_valid_r && slot_stop[act_slot_r];
  assign act_present = act_valid_r && !aw_valid_r && !slot_stop[act_slot_r] && !tagq_full &&
                       !wcmd_full && ((act_kind_r != JOB_HEADER) || marks_ready);
  assign jobq_pop = !act_valid_r && (jobq_count_r != '0);
  assign drop_half = act_drop && (act_kind_r == JOB_GROUP);
  assign drop_snap = act_drop && (act_kind_r == JOB_HEADER);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r <= 1'b0;
      aw_valid_r  <= 1'b0;
    end else begin
      if (jobq_pop) begin
        act_valid_r <= 1'b1;
      end else if (act_drop || (aw_fire && act_last)) begin
        act_valid_r <= 1'b0;
      end
      if (act_present) begin
        aw_valid_r <= 1'b1;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (jobq_pop) begin
      act_kind_r   <= jobq_r[jobq_rd_r].kind;
      act_slot_r   <= jobq_r[jobq_rd_r].slot;
      act_half_r   <= jobq_r[jobq_rd_r].half;
      act_stride_r <= jobq_r[jobq_rd_r].tile_stride;
      act_tile_r   <= jobq_r[jobq_rd_r].addr;
      act_burst_r  <= '0;
    end else if (aw_fire) begin
      act_burst_r <= act_burst_r + BURST_IDX_W'(1);
      if (act_burst_r[0]) begin
        act_tile_r <= act_lower_next[TILE_STRIDE_W] ? act_upper_next_r : act_tile_r;
        act_tile_r[TILE_STRIDE_W-1:0] <= act_lower_next[TILE_STRIDE_W-1:0];
      end
    end
    if (act_present) begin
      aw_addr_r <= act_burst_r[0] ? act_tile_r + AXI_ADDR_W'(HALF_TILE) : act_tile_r;
    end
  end

  // Next tile address. The stride is added to the lower bits at the burst,
  // and the upper bits take the carry from a copy incremented beforehand, which
  // is current because a burst is never issued in the cycle after the address
  // changes.
  assign act_lower_next = (TILE_STRIDE_W + 1)'(act_tile_r[TILE_STRIDE_W-1:0]) +
                          (TILE_STRIDE_W + 1)'(act_stride_r);

  always_ff @(posedge i_clk) begin
    act_upper_next_r <= act_tile_r + AXI_ADDR_W'(1 << TILE_STRIDE_W);
  end

  assign o_aw_valid = aw_valid_r && i_rst_n;
  assign o_aw.id    = WR_ID_ACQ;
  assign o_aw.addr  = aw_addr_r;
  assign o_aw.len   = AXI_LEN_W'(BURST_BEATS - 1);

  // ---------------------------------------------------------------------------
  // W commands
  // ---------------------------------------------------------------------------
  // Occupancy is not needed, o_full holds AW back
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WCMD_DEPTH+1)-1:0] wcmd_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wcmd_t wcmd_wdata;
  wcmd_t wcmd_head;
  logic wcmd_empty;
  logic wcmd_pop;

  assign wcmd_wdata = '{kind: act_kind_r, half: act_half_r, burst: act_burst_r};

  rdg_fifo #(
      .WIDTH($bits(wcmd_t)),
      .DEPTH(WCMD_DEPTH)
  ) u_wcmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_fire),
      .i_wdata(wcmd_wdata),
      .o_full (wcmd_full),
      .i_pop  (wcmd_pop),
      .o_rdata(wcmd_head),
      .o_empty(wcmd_empty),
      .o_count(wcmd_count)
  );

  // ---------------------------------------------------------------------------
  // W beat reads
  // ---------------------------------------------------------------------------
  localparam int WQ_COUNT_W = $clog2(WQ_DEPTH + 1);

  logic      [BEAT_IDX_W-1:0] beat_r;
  logic                       issue;
  logic                       issue_last;
  logic      [WQ_COUNT_W-1:0] wq_count;
  logic                       s1_valid_r;
  job_kind_e                  s1_kind_r;
  logic                       s1_last_r;
  logic                       s1_free_half_r;
  logic                       s1_half_r;
  logic                       s1_free_snap_r;
  logic      [AXI_DATA_W-1:0] group_data;
  axi_w_t                     wq_wdata;
  logic                       wq_empty;
  // Reads are issued against the count, so the full flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       wq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read only as far ahead as the W queue has room
  assign issue      = !wcmd_empty && ((wq_count + WQ_COUNT_W'(s1_valid_r)) < WQ_COUNT_W'(WQ_DEPTH));
  assign issue_last = issue && (beat_r == '1);
  assign wcmd_pop   = issue_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r         <= '0;
      s1_valid_r     <= 1'b0;
      s1_free_half_r <= 1'b0;
      s1_free_snap_r <= 1'b0;
    end else begin
      if (issue) begin
        beat_r <= beat_r + BEAT_IDX_W'(1);
      end
      s1_valid_r <= issue;
      s1_free_half_r <= issue_last && (wcmd_head.kind == JOB_GROUP) &&
                        (wcmd_head.burst == BURST_IDX_W'(GROUP_BURSTS - 1));
      s1_free_snap_r <= issue_last && (wcmd_head.kind == JOB_HEADER) &&
                        (wcmd_head.burst == BURST_IDX_W'(HEADER_BURSTS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_kind_r     <= wcmd_head.kind;
      s1_hdr_beat_r <= {wcmd_head.burst[0], beat_r};
      s1_last_r     <= (beat_r == '1);
      s1_half_r     <= wcmd_head.half;
    end
  end

  rdg_acq_collect u_collect (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (write_beat),
      .i_wr_half    (fill_half_r),
      .i_wr_phase   (i_smp_phase),
      .i_wr_col     (i_smp_index[COL_W-1:0]),
      .i_wr_data    (i_smp_data),
      .i_rd_valid   (issue && (wcmd_head.kind == JOB_GROUP)),
      .i_rd_half    (wcmd_head.half),
      .i_rd_cgroup  (wcmd_head.burst[BURST_IDX_W-1:1]),
      .i_rd_row     ({wcmd_head.burst[0], beat_r[BEAT_IDX_W-1:1]}),
      .i_rd_col_half(beat_r[0]),
      .o_rd_data    (group_data)
  );

  assign wq_wdata.data = (s1_kind_r == JOB_GROUP) ? group_data : header_data;
  assign wq_wdata.strb = '1;
  assign wq_wdata.last = s1_last_r;

  rdg_fifo #(
      .WIDTH($bits(axi_w_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s1_valid_r),
      .i_wdata(wq_wdata),
      .o_full (wq_full),
      .i_pop  (o_w_valid && i_w_ready),
      .o_rdata(o_w),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  assign o_w_valid = !wq_empty && i_rst_n;

  // ---------------------------------------------------------------------------
  // Buffer release
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      half_free[h] = (s1_free_half_r && (s1_half_r == h[0])) || (drop_half && (act_half_r == h[0]));
    end
  end

  assign snap_free = s1_free_snap_r || drop_snap;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  slot_t tag_head;
  logic  tagq_empty;
  logic  b_error;

  rdg_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(OUT_MAX)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_fire),
      .i_wdata(act_slot_r),
      .o_full (tagq_full),
      .i_pop  (i_b_valid),
      .o_rdata(tag_head),
      .o_empty(tagq_empty),
      .o_count(tagq_count)
  );

  assign b_error = i_b_valid && (i_b.resp != AXI_RESP_OKAY);

  // ---------------------------------------------------------------------------
  // Per-slot tracking
  // ---------------------------------------------------------------------------
  // Slots with a job still queued or being issued
  always_comb begin
    logic [JOBQ_PTR_W-1:0] offset;
    pending = '0;
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      offset = JOBQ_PTR_W'(i) - jobq_rd_r;
      if ((JOBQ_PTR_W + 1)'(offset) < jobq_count_r) begin
        pending[jobq_r[i].slot] = 1'b1;
      end
    end
    if (act_valid_r) begin
      pending[act_slot_r] = 1'b1;
    end
  end

  rdg_acq_track u_track (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_claim          (claim),
      .i_newest         (newest),
      .i_close_live     (close_live),
      .i_close_stop     (close_stop),
      .i_close_damaged  (close_damaged),
      .i_close_flags    (close_flags),
      .i_overflow       (overflow),
      .i_cur_slot       (cur_slot_r),
      .i_aw_fire        (aw_fire),
      .i_act_slot       (act_slot_r),
      .i_b_valid        (i_b_valid),
      .i_b_error        (b_error),
      .i_tag_head       (tag_head),
      .i_pending        (pending),
      .o_stop           (slot_stop),
      .o_outcome        (outcome),
      .o_outcome_slot   (outcome_slot),
      .o_outcome_damaged(outcome_damaged),
      .o_outcome_flags  (outcome_flags)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [LEN_W-1:0] expect_index_r;
  logic [      1:0] expect_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_index_r <= '0;
      expect_phase_r <= '0;
    end else begin
      if (i_acq_start) begin
        expect_index_r <= '0;
        expect_phase_r <= '0;
      end else if (i_smp_valid) begin
        expect_phase_r <= i_smp_phase + 2'd1;
        expect_index_r <= (i_smp_phase == 2'd3) ? i_smp_index + LEN_W'(1) : i_smp_index;
      end
    end
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_smp_valid && open_r) |-> (i_smp_index == expect_index_r) && (i_smp_phase == expect_phase_r))
  else $error("%m: beat m=%0d p=%0d out of order", i_smp_index, i_smp_phase);

  a_beat_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_smp_valid && open_r) |-> (i_smp_index < cur_len_r))
  else $error("%m: beat index %0d beyond L", i_smp_index);

  a_beat_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_smp_valid |-> !(i_acq_start || i_acq_end || i_acq_abort))
  else $error("%m: sample beat in the cycle of a start, end or abort");

  a_len_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_start |-> (i_acq_len >= LEN_W'(REC_LEN_MIN)) && (i_acq_len <= LEN_W'(REC_LEN_MAX)) &&
                      (i_acq_len[COL_W-1:0] == '0))
  else $error("%m: record length %0d not legal", i_acq_len);

  a_address_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jobq_push |-> (addr_stage_r == '0))
  else $error("%m: burst job pushed before its slot address is known");

  a_write_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire |-> (o_slots[act_slot_r].state == SLOT_FILLING))
  else $error("%m: burst issued to slot %0d that is not filling", act_slot_r);

  a_tile_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire && act_burst_r[0] |-> $stable(
      act_tile_r
  ))
  else $error("%m: burst issued before the incremented tile address is ready");

  a_jobq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jobq_push |-> (jobq_count_r < (JOBQ_PTR_W + 1)'(JOBQ_DEPTH)))
  else $error("%m: burst job queue overflow");

  a_half_set_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_done |-> !half_free[fill_half_r])
  else $error("%m: half filled and freed in one cycle");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !tagq_empty)
  else $error("%m: write response with no burst outstanding");

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagq_count <= OUT_W'(OUT_MAX))
  else $error("%m: more than %0d bursts outstanding", OUT_MAX);

  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> (i_b.id == WR_ID_ACQ))
  else $error("%m: write response with ID %0d", i_b.id);

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> o_aw_valid && $stable(
      o_aw
  ))
  else $error("%m: AW request dropped or changed before it was accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> o_w_valid && $stable(
      o_w
  ))
  else $error("%m: W beat dropped or changed before it was accepted");

endmodule
