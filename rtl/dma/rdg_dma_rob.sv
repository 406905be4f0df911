// =============================================================================
// rdg_dma_rob.sv : read reorder buffer of eight bursts
// =============================================================================

module rdg_dma_rob
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_discard,
    output logic                    o_alloc_ready,
    input  logic                    i_alloc,
    input  logic   [  RD_IDX_W-1:0] i_alloc_id,
    input  logic                    i_r_valid,
    input  axi_r_t                  i_r,
    output logic                    o_drain_avail,
    input  logic                    i_drain,
    output logic                    o_beat_valid,
    output logic   [AXI_DATA_W-1:0] o_beat_data,
    output logic                    o_empty,
    output logic                    o_err,
    output logic   [           1:0] o_err_resp
);

  typedef logic [ROB_SLOT_W-1:0] tag_t;
  typedef logic [ROB_SLOT_W:0] ptr_t;
  typedef logic [BURST_BEAT_W-1:0] beat_t;
  typedef logic [$clog2(TAG_DEPTH+1)-1:0] tag_count_t;

  // Per-ID state covers the whole index range, so that no read passes the
  // end of an array. The two spare entries are never pushed.
  localparam int ID_ENTRIES = 1 << RD_IDX_W;

  // ---------------------------------------------------------------------------
  // Slot reservation
  // ---------------------------------------------------------------------------
  ptr_t                 alloc_ptr_r;
  ptr_t                 drain_ptr_r;
  ptr_t                 occupancy;
  logic [ROB_SLOTS-1:0] filled_r;
  logic [ROB_SLOTS-1:0] filled_nxt;
  logic [ROB_SLOTS-1:0] failed_r;
  logic [ROB_SLOTS-1:0] failed_nxt;
  tag_t                 head;
  logic                 head_filled;
  logic                 slot_done;
  logic                 drop_all;
  ptr_t                 pending_r;

  assign occupancy     = alloc_ptr_r - drain_ptr_r;
  assign o_alloc_ready = (occupancy != ptr_t'(ROB_SLOTS));
  assign o_empty       = (occupancy == '0);
  assign head          = drain_ptr_r[ROB_SLOT_W-1:0];
  assign head_filled   = (occupancy != '0) && filled_r[head];

  // ---------------------------------------------------------------------------
  // Read data stage
  // ---------------------------------------------------------------------------
  logic                  r_valid_r;
  logic [  RD_IDX_W-1:0] r_idx_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [           1:0] r_resp_r;
  logic                  r_last_r;
  logic [  AXI_ID_W-1:0] r_id_offset;

  assign r_id_offset = i_r.id - RD_ID_DMA_BASE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_r_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) begin
      r_idx_r  <= r_id_offset[RD_IDX_W-1:0];
      r_data_r <= i_r.data;
      r_resp_r <= i_r.resp;
      r_last_r <= i_r.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag queues, one per read ID
  // ---------------------------------------------------------------------------
  tag_t             tag_q_r      [ID_ENTRIES] [TAG_DEPTH];
  logic             tag_wr_r     [ID_ENTRIES];
  logic             tag_rd_r     [ID_ENTRIES];
  tag_count_t       tag_count_r  [ID_ENTRIES];
  beat_t            beat_r       [ID_ENTRIES];
  logic       [1:0] resp_r       [ID_ENTRIES];
  tag_t             wr_tag;
  beat_t            wr_beat;
  logic       [1:0] burst_resp;
  logic             burst_end;
  logic             burst_failed;

  assign wr_tag       = tag_q_r[r_idx_r][tag_rd_r[r_idx_r]];
  assign wr_beat      = beat_r[r_idx_r];
  assign burst_end    = r_valid_r && (wr_beat == beat_t'(BURST_BEATS - 1));
  assign burst_resp   = (resp_r[r_idx_r] != AXI_RESP_OKAY) ? resp_r[r_idx_r] : r_resp_r;
  assign burst_failed = burst_end && (burst_resp != AXI_RESP_OKAY);

  for (genvar i = 0; i < ID_ENTRIES; i++) begin : g_id
    logic push;
    logic beat_in;
    logic pop;

    assign push    = i_alloc && (i_alloc_id == RD_IDX_W'(i));
    assign beat_in = r_valid_r && (r_idx_r == RD_IDX_W'(i));
    assign pop     = burst_end && (r_idx_r == RD_IDX_W'(i));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tag_wr_r[i]    <= 1'b0;
        tag_rd_r[i]    <= 1'b0;
        tag_count_r[i] <= '0;
        beat_r[i]      <= '0;
        resp_r[i]      <= AXI_RESP_OKAY;
      end else begin
        if (push) begin
          tag_wr_r[i] <= !tag_wr_r[i];
        end
        if (pop) begin
          tag_rd_r[i] <= !tag_rd_r[i];
        end
        tag_count_r[i] <= tag_count_r[i] + tag_count_t'(push) - tag_count_t'(pop);
        if (beat_in) begin
          beat_r[i] <= beat_r[i] + 1'b1;
          resp_r[i] <= pop ? AXI_RESP_OKAY : burst_resp;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        tag_q_r[i][tag_wr_r[i]] <= alloc_ptr_r[ROB_SLOT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain in slot order
  // ---------------------------------------------------------------------------
  beat_t drain_beat_r;
  logic  beat_valid_r;

  // A burst with an error response is never drained. It holds the drain
  // until the discard, so none of its beats and no later burst reach the
  // corner turns.
  assign o_drain_avail = head_filled && !failed_r[head] && !i_discard;
  assign slot_done     = i_drain && (drain_beat_r == beat_t'(BURST_BEATS - 1));
  // On discard every slot is freed at once when no burst is still arriving
  assign drop_all      = i_discard && (pending_r == '0);

  always_comb begin
    filled_nxt = filled_r;
    failed_nxt = failed_r;
    if (burst_end) begin
      filled_nxt[wr_tag] = 1'b1;
      failed_nxt[wr_tag] = burst_failed;
    end
    if (slot_done) begin
      filled_nxt[head] = 1'b0;
    end
    if (drop_all) begin
      filled_nxt = '0;
      failed_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r  <= '0;
      drain_ptr_r  <= '0;
      pending_r    <= '0;
      filled_r     <= '0;
      failed_r     <= '0;
      drain_beat_r <= '0;
      beat_valid_r <= 1'b0;
    end else begin
      filled_r     <= filled_nxt;
      failed_r     <= failed_nxt;
      beat_valid_r <= i_drain;
      if (i_alloc) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      pending_r <= pending_r + ptr_t'(i_alloc) - ptr_t'(burst_end);
      if (drop_all) begin
        drain_ptr_r <= alloc_ptr_r;
      end else if (slot_done) begin
        drain_ptr_r <= drain_ptr_r + 1'b1;
      end
      if (drop_all) begin
        drain_beat_r <= '0;
      end else if (i_drain) begin
        drain_beat_r <= drain_beat_r + 1'b1;
      end
    end
  end

  assign o_beat_valid = beat_valid_r;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  rdg_ram_2p #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(ROB_DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (r_valid_r && i_rst_n),
      .i_wr_addr({wr_tag, wr_beat}),
      .i_wdata  (r_data_r),
      .i_rd_en  (i_drain),
      .i_rd_addr({head, drain_beat_r}),
      .o_rdata  (o_beat_data)
  );

  // ---------------------------------------------------------------------------
  // Error report, once per burst
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err      <= 1'b0;
      o_err_resp <= AXI_RESP_OKAY;
    end else begin
      o_err <= burst_failed;
      if (burst_end) begin
        o_err_resp <= burst_resp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic reserved(input tag_t slot);
    return ptr_t'(tag_t'(slot - head)) < occupancy;
  endfunction

  a_alloc_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_ready);

  // Read data lands only in a reserved slot that has not been filled
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r |-> (tag_count_r[r_idx_r] != '0) && reserved(
      wr_tag
  ) && !filled_r[wr_tag]);

  a_drain_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain |-> head_filled && !i_discard);

  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> (tag_count_r[i_alloc_id] != tag_count_t'(TAG_DEPTH)));

  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (r_id_offset < AXI_ID_W'(RD_DMA_IDS)));

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r |-> (r_last_r == (wr_beat == beat_t'(BURST_BEATS - 1))));

  a_alloc_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> (i_alloc_id < RD_IDX_W'(RD_DMA_IDS)));

  // Oracle beat of each slot
  // Each reserved slot draws one beat at random and keeps the data that lands
  // there. That beat must be drained exactly once, at its place in slot
  // order, and nothing else may be drained there. The proofs in formal/ check
  // the same with a free beat and datum.
  beat_t                  oracle_beat_r [ROB_SLOTS];
  logic                   oracle_seen_r [ROB_SLOTS];
  logic  [AXI_DATA_W-1:0] oracle_data_r [ROB_SLOTS];
  int                     oracle_hits_r;
  logic                   oracle_due_r;
  tag_t                   oracle_slot_r;
  logic                   oracle_drain;

  assign oracle_drain = i_drain && (drain_beat_r == oracle_beat_r[head]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oracle_hits_r <= 0;
      oracle_due_r  <= 1'b0;
      for (int t = 0; t < ROB_SLOTS; t++) begin
        oracle_seen_r[t] <= 1'b0;
        oracle_beat_r[t] <= beat_t'($urandom());
      end
    end else begin
      oracle_due_r  <= oracle_drain;
      oracle_slot_r <= head;
      if (r_valid_r && (wr_beat == oracle_beat_r[wr_tag])) begin
        oracle_seen_r[wr_tag] <= 1'b1;
        oracle_data_r[wr_tag] <= r_data_r;
      end
      if (oracle_drain) begin
        oracle_hits_r <= oracle_hits_r + 1;
      end
      if (slot_done) begin
        oracle_hits_r       <= 0;
        oracle_seen_r[head] <= 1'b0;
        oracle_beat_r[head] <= beat_t'($urandom());
      end
      if (drop_all) begin
        oracle_hits_r <= 0;
        for (int t = 0; t < ROB_SLOTS; t++) begin
          oracle_seen_r[t] <= 1'b0;
        end
      end
    end
  end

  a_oracle_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      oracle_due_r |-> o_beat_valid && (o_beat_data == oracle_data_r[oracle_slot_r]))
  else $error("%m: oracle beat of slot %0d is misplaced", oracle_slot_r);

  a_oracle_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oracle_drain |-> oracle_seen_r[head])
  else $error("%m: oracle beat of slot %0d drained before it arrived", head);

  a_oracle_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_done |-> (oracle_hits_r + (oracle_drain ? 1 : 0) == 1))
  else $error("%m: oracle beat of slot %0d drained %0d times", head, oracle_hits_r);

  // A burst completed at the head slot without an error is offered for drain
  // in the next cycle
  a_hand_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_end && !burst_failed && (wr_tag == head) && (occupancy != '0) && !i_discard |=>
      o_drain_avail || i_discard)
  else $error("%m: completed head slot not offered");

  // Burst model from the read channel
  // Every issued burst is queued on its ID with the discard epoch it was
  // issued in, and its responses are gathered from the read channel, so the
  // epoch and the error of each beat come from outside the unit.
  localparam int EPOCH_W = 4;
  localparam int DISCARD_EMPTY = 2;

  typedef logic [EPOCH_W-1:0] epoch_t;

  epoch_t                epoch_r;
  epoch_t                epoch_now;
  logic                  discard_q_r;
  logic                  empty_q_r;
  epoch_t                slot_epoch_r      [ ROB_SLOTS];
  logic                  slot_bad_r        [ ROB_SLOTS];
  epoch_t                id_epoch_r        [ID_ENTRIES] [TAG_DEPTH];
  logic                  id_wr_r           [ID_ENTRIES];
  logic                  id_rd_r           [ID_ENTRIES];
  logic   [         1:0] id_resp_r         [ID_ENTRIES];
  logic   [RD_IDX_W-1:0] beat_idx;
  logic   [         1:0] beat_resp;
  logic                  stage_last_r;
  logic                  stage_bad_r;
  logic   [         1:0] stage_resp_r;
  epoch_t                stage_epoch_r;
  logic                  err_expect_r;
  logic   [         1:0] err_expect_resp_r;
  int                    bus_pending_r;
  int                    discard_wait_r;
  logic                  discard_waits;

  assign epoch_now     = (i_discard && !discard_q_r) ? epoch_r + 1'b1 : epoch_r;
  assign discard_waits = i_discard && (bus_pending_r == 0) && !o_empty;

  assign beat_idx      = r_id_offset[RD_IDX_W-1:0];
  assign beat_resp     = (id_resp_r[beat_idx] != AXI_RESP_OKAY) ? id_resp_r[beat_idx] : i_r.resp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r        <= '0;
      discard_q_r    <= 1'b0;
      empty_q_r      <= 1'b1;
      err_expect_r   <= 1'b0;
      bus_pending_r  <= 0;
      discard_wait_r <= 0;
      for (int i = 0; i < ID_ENTRIES; i++) begin
        id_wr_r[i]   <= 1'b0;
        id_rd_r[i]   <= 1'b0;
        id_resp_r[i] <= AXI_RESP_OKAY;
      end
      for (int t = 0; t < ROB_SLOTS; t++) begin
        slot_bad_r[t] <= 1'b0;
      end
    end else begin
      epoch_r        <= epoch_now;
      discard_q_r    <= i_discard;
      empty_q_r      <= o_empty;
      discard_wait_r <= discard_waits ? discard_wait_r + 1 : 0;
      bus_pending_r  <= bus_pending_r + int'(i_alloc) - int'(i_r_valid && i_r.last);
      if (i_alloc) begin
        slot_epoch_r[alloc_ptr_r[ROB_SLOT_W-1:0]] <= epoch_now;
        id_epoch_r[i_alloc_id][id_wr_r[i_alloc_id]] <= epoch_now;
        id_wr_r[i_alloc_id] <= !id_wr_r[i_alloc_id];
      end
      if (i_r_valid) begin
        stage_last_r <= i_r.last;
        stage_bad_r <= (beat_resp != AXI_RESP_OKAY);
        stage_resp_r <= beat_resp;
        stage_epoch_r <= id_epoch_r[beat_idx][id_rd_r[beat_idx]];
        id_resp_r[beat_idx] <= i_r.last ? AXI_RESP_OKAY : beat_resp;
        if (i_r.last) begin
          id_rd_r[beat_idx] <= !id_rd_r[beat_idx];
        end
      end
      err_expect_r <= r_valid_r && stage_last_r && stage_bad_r;
      if (r_valid_r && stage_last_r) begin
        err_expect_resp_r  <= stage_resp_r;
        slot_bad_r[wr_tag] <= stage_bad_r;
      end
    end
  end

  // The neighbour issues nothing while it discards, and lowers the discard
  // only after the buffer is empty
  a_discard_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_discard |-> !i_alloc);

  a_discard_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_q_r && !i_discard |-> empty_q_r)
  else $error("%m: discard lowered before the buffer was empty");

  // No beat of a burst issued before a discard lands in a slot of a later
  // burst or is drained after the discard
  a_beat_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r |-> (slot_epoch_r[wr_tag] == stage_epoch_r))
  else
    $error(
        "%m: beat of epoch %0d written into slot %0d of epoch %0d",
        stage_epoch_r,
        wr_tag,
        slot_epoch_r[wr_tag]
    );

  a_drain_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain |-> (slot_epoch_r[head] == epoch_now))
  else $error("%m: slot %0d of a discarded burst drained", head);

  // Each burst with an error response is reported once, in the cycle after
  // its last beat is registered, with its first error response, and is
  // never drained
  a_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_err == err_expect_r) && (!o_err || (o_err_resp == err_expect_resp_r)))
  else
    $error(
        "%m: error report %0d (%0d), expected %0d (%0d)",
        o_err,
        o_err_resp,
        err_expect_r,
        err_expect_resp_r
    );

  a_err_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain |-> !slot_bad_r[head])
  else $error("%m: slot %0d of a burst with an error response drained", head);

  // Once every issued burst has returned, a discard empties the buffer
  // within DISCARD_EMPTY cycles
  a_discard_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_waits |-> (discard_wait_r < DISCARD_EMPTY))
  else $error("%m: buffer not empty %0d cycles after the discard", discard_wait_r);
`endif

endmodule
