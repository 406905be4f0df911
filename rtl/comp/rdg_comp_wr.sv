// =============================================================================
// rdg_comp_wr.sv : image buffer and burst writer
// =============================================================================

module rdg_comp_wr
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic                      i_start,
    input  logic                      i_flush,
    input  logic                      i_stop,
    input  wr_mode_e                  i_mode,
    input  logic                      i_cplx_en,
    input  logic                      i_bmode_en,
    input  logic     [AXI_ADDR_W-1:0] i_accum_base,
    input  logic     [AXI_ADDR_W-1:0] i_cplx_base,
    input  logic     [AXI_ADDR_W-1:0] i_bmode_base,
    input  logic     [     LEN_W-1:0] i_rows,
    output logic                      o_quiet,
    output logic                      o_done,
    output logic                      o_err,
    output logic     [           1:0] o_err_resp,

    // Slot allocation and fill
    output logic [IBUF_SLOT_CNT_W-1:0] o_free,
    input  logic                       i_alloc,
    input  logic [   UNIT_SLOTS_W-1:0] i_alloc_slots,
    input  logic                       i_wr_en,
    input  logic [    IBUF_ADDR_W-1:0] i_wr_addr,
    input  logic [     AXI_DATA_W-1:0] i_wr_data,
    input  logic                       i_complete,
    input  logic [   UNIT_SLOTS_W-1:0] i_complete_slots,

    // AXI write client
    output logic    o_aw_valid,
    output axi_ax_t o_aw,
    input  logic    i_aw_ready,
    output logic    o_w_valid,
    output axi_w_t  o_w,
    input  logic    i_w_ready,
    input  logic    i_b_valid,
    input  axi_b_t  i_b
);

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [IBUF_SLOT_CNT_W-1:0] slot_cnt_t;
  typedef logic [BURST_IDX_W-1:0] burst_t;
  typedef logic [UNIT_SLOTS_W-1:0] unit_t;

  localparam int SKID_CNT_W = $clog2(SKID_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  logic   active_r;
  logic   flushing_r;
  logic   err_r;
  unit_t  unit_slots_r;
  logic   cplx_first_r;
  burst_t total_r;
  burst_t acked_r;
  unit_t  unit_slots;
  burst_t total;

  // Bursts per pass: 2N accumulator bursts, or N complex rows and N/4 B-mode groups
  always_comb begin
    unit_slots = '0;
    total      = '0;
    unique case (i_mode)
      WR_ACCUM: begin
        unit_slots = unit_t'(1);
        total      = burst_t'(i_rows) << 1;
      end
      WR_IMAGE: begin
        unit_slots = (i_cplx_en ? unit_t'(CPLX_SLOTS) : '0) + unit_t'(i_bmode_en);
        total = (i_cplx_en ? burst_t'(i_rows) : '0) + (i_bmode_en ? burst_t'(i_rows) >> 2 : '0);
      end
      default: begin
        unit_slots = '0;
        total      = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_slots_r <= '0;
      cplx_first_r <= 1'b0;
      total_r      <= '0;
    end else if (i_start) begin
      unit_slots_r <= unit_slots;
      cplx_first_r <= (i_mode == WR_ACCUM) || i_cplx_en;
      total_r      <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot ring
  // ---------------------------------------------------------------------------
  // Counters of whole slots: allocated, filled, address issued and read out
  // of the buffer. Each runs ahead of the next and wraps at twice the ring.
  slot_cnt_t alloc_r;
  slot_cnt_t filled_r;
  slot_cnt_t issued_r;
  slot_cnt_t fetched_r;
  logic      aw_valid_r;
  logic      aw_load;
  logic      reset_ring;

  assign reset_ring = !i_rst_n || i_start || (flushing_r && o_quiet);

  always_ff @(posedge i_clk) begin
    if (reset_ring) begin
      alloc_r  <= '0;
      filled_r <= '0;
    end else if (!flushing_r && !i_flush) begin
      if (i_alloc) begin
        alloc_r <= alloc_r + slot_cnt_t'(i_alloc_slots);
      end
      if (i_complete) begin
        filled_r <= filled_r + slot_cnt_t'(i_complete_slots);
      end
    end
  end

  assign o_free = slot_cnt_t'(SLOTS) - (alloc_r - fetched_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      flushing_r <= 1'b0;
    end else if (i_flush) begin
      active_r   <= 1'b0;
      flushing_r <= 1'b1;
    end else if (flushing_r && o_quiet) begin
      flushing_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst addresses
  // ---------------------------------------------------------------------------
  addr_t main_addr_r;
  addr_t bmode_addr_r;
  unit_t sub_r;
  logic  use_main;
  logic  aw_step;

  // Complex rows 4g to 4g+3 of a group go out before its B-mode burst
  assign use_main = cplx_first_r && (sub_r < unit_t'(CPLX_SLOTS));
  assign aw_step  = active_r && !i_stop && !err_r && (issued_r != filled_r) &&
                    (!aw_valid_r || i_aw_ready);
  assign aw_load = aw_step && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (i_aw_ready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_r    <= '0;
      issued_r <= '0;
    end else if (i_start) begin
      sub_r    <= '0;
      issued_r <= '0;
    end else if (flushing_r && o_quiet) begin
      issued_r <= '0;
    end else if (aw_load) begin
      issued_r <= issued_r + 1'b1;
      sub_r    <= (sub_r == unit_slots_r - 1'b1) ? '0 : sub_r + 1'b1;
    end
  end

  // The addresses and the AW payload move on aw_step, which leaves out the
  // flush. A flush ends the pass's bursts, and the next start loads the
  // addresses again, so the extra step is never seen. This keeps the wide
  // address registers off the flush fan-out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_addr_r  <= '0;
      bmode_addr_r <= '0;
    end else if (i_start) begin
      main_addr_r  <= (i_mode == WR_ACCUM) ? i_accum_base : i_cplx_base;
      bmode_addr_r <= i_bmode_base;
    end else if (aw_step) begin
      if (use_main) begin
        main_addr_r <= main_addr_r + addr_t'(BURST_BYTES);
      end else begin
        bmode_addr_r <= bmode_addr_r + addr_t'(BURST_BYTES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_step) begin
      o_aw.id   <= WR_ID_COMP;
      o_aw.addr <= use_main ? main_addr_r : bmode_addr_r;
      o_aw.len  <= AXI_LEN_W'(BURST_BEATS - 1);
    end
  end

  assign o_aw_valid = aw_valid_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Image buffer
  // ---------------------------------------------------------------------------
  logic [    WORD_W-1:0] fetch_word_r;
  logic                  fetch;
  logic                  fetch_pending_r;
  logic [AXI_DATA_W-1:0] ram_rdata;
  logic [SKID_CNT_W-1:0] skid_count;
  logic                  skid_full;
  logic                  skid_empty;
  logic                  skid_clear;
  logic [AXI_DATA_W-1:0] skid_data;

  // The first words of a filled slot are read into the skid buffer before its
  // address is taken. At a flush, words of slots never issued stay there
  // until the buffer is cleared.
  assign fetch = (fetched_r != filled_r) &&
                 ((SKID_CNT_W'(fetch_pending_r) + skid_count) < SKID_CNT_W'(SKID_DEPTH));

  rdg_ram_2p #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(IBUF_DEPTH)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en && active_r && !i_flush && i_rst_n),
      .i_wr_addr(i_wr_addr),
      .i_wdata  (i_wr_data),
      .i_rd_en  (fetch && i_rst_n),
      .i_rd_addr({fetched_r[IBUF_SLOT_W-1:0], fetch_word_r}),
      .o_rdata  (ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (reset_ring) begin
      fetched_r       <= '0;
      fetch_word_r    <= '0;
      fetch_pending_r <= 1'b0;
    end else begin
      fetch_pending_r <= fetch;
      if (fetch) begin
        fetch_word_r <= fetch_word_r + 1'b1;
        if (fetch_word_r == '1) begin
          fetched_r <= fetched_r + 1'b1;
        end
      end
    end
  end

  assign skid_clear = reset_ring;

  rdg_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(!skid_clear),
      .i_push (fetch_pending_r),
      .i_wdata(ram_rdata),
      .o_full (skid_full),
      .i_pop  (o_w_valid && i_w_ready),
      .o_rdata(skid_data),
      .o_empty(skid_empty),
      .o_count(skid_count)
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  slot_cnt_t              accepted_r;
  slot_cnt_t              sent_r;
  logic      [WORD_W-1:0] w_beat_r;
  logic                   w_fire;

  // Data of a burst moves only after its address was taken
  assign o_w_valid = i_rst_n && !skid_empty && (sent_r != accepted_r);
  assign o_w.data  = skid_data;
  assign o_w.strb  = '1;
  assign o_w.last  = (w_beat_r == '1);
  assign w_fire    = o_w_valid && i_w_ready;

  always_ff @(posedge i_clk) begin
    if (reset_ring) begin
      accepted_r <= '0;
      sent_r     <= '0;
      w_beat_r   <= '0;
    end else begin
      if (o_aw_valid && i_aw_ready) begin
        accepted_r <= accepted_r + 1'b1;
      end
      if (w_fire) begin
        w_beat_r <= w_beat_r + 1'b1;
        if (o_w.last) begin
          sent_r <= sent_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic      b_err;
  slot_cnt_t b_out_r;

  assign b_err = i_b_valid && (i_b.resp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_out_r    <= '0;
      acked_r    <= '0;
      err_r      <= 1'b0;
      o_err      <= 1'b0;
      o_err_resp <= AXI_RESP_OKAY;
    end else begin
      b_out_r <= b_out_r + slot_cnt_t'(o_aw_valid && i_aw_ready) - slot_cnt_t'(i_b_valid);
      o_err   <= b_err && !err_r && active_r;
      if (b_err && !err_r && active_r) begin
        o_err_resp <= i_b.resp;
      end
      if (i_start) begin
        acked_r <= '0;
        err_r   <= 1'b0;
      end else begin
        if (i_b_valid) begin
          acked_r <= acked_r + 1'b1;
        end
        if (b_err) begin
          err_r <= 1'b1;
        end
      end
    end
  end

  assign o_quiet = !aw_valid_r && (sent_r == accepted_r) && (b_out_r == '0);
  assign o_done  = active_r && (acked_r == total_r) && o_quiet;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_quiet && !flushing_r)
  else $error("%m: pass started with writes outstanding");

  // Only the bases the pass writes are checked, as the descriptor checks do
  a_bases_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |->
      ((i_mode != WR_ACCUM) || (i_accum_base[BURST_SHIFT-1:0] == '0)) &&
      ((i_mode != WR_IMAGE) || !i_cplx_en || (i_cplx_base[BURST_SHIFT-1:0] == '0)) &&
      ((i_mode != WR_IMAGE) || !i_bmode_en || (i_bmode_base[BURST_SHIFT-1:0] == '0)))
  else $error("%m: image base not burst aligned");

  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> (slot_cnt_t'(i_alloc_slots) <= o_free))
  else $error("%m: %0d slots allocated with %0d free", i_alloc_slots, o_free);

  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((filled_r - fetched_r) <= (alloc_r - fetched_r)) &&
      ((issued_r - fetched_r) <= (filled_r - fetched_r)) &&
      ((alloc_r - fetched_r) <= slot_cnt_t'(SLOTS)))
  else $error("%m: slot counters out of order");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )))
  else $error("%m: AW withdrawn or changed before it was taken");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )))
  else $error("%m: W withdrawn or changed before it was taken");

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> (13'(o_aw.addr[11:0]) + 13'(BURST_BYTES) <= 13'h1000))
  else $error("%m: AW burst crosses 4 KiB");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> (b_out_r != '0) && (i_b.id == WR_ID_COMP))
  else $error("%m: write response with no burst outstanding");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_pending_r |-> !skid_full)
  else $error("%m: skid buffer overrun");

  logic      [IBUF_SLOT_W-1:0] fill_slot;
  slot_cnt_t                   fill_place;

  assign fill_slot  = i_wr_addr[IBUF_ADDR_W-1:WORD_W];
  assign fill_place = slot_cnt_t'(IBUF_SLOT_W'(fill_slot - filled_r[IBUF_SLOT_W-1:0]));

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_en && active_r && !i_flush) |-> (fill_place < (alloc_r - filled_r)))
  else $error("%m: write into slot %0d that is not being filled", fill_slot);
`endif

endmodule
