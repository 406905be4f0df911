// =============================================================================
// rdg_dma_wr.sv : tiled DMA write side
// =============================================================================

module rdg_dma_wr
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic [AXI_ADDR_W-1:0] i_wr_base,
    input  logic [     DIM_W-1:0] i_wr_rows,
    input  logic [     DIM_W-1:0] i_wr_cols,
    input  logic                  i_wr_split,
    input  logic                  i_wr_start,
    output logic                  o_wr_done,
    input  logic                  i_flush,
    input  logic                  i_stop,
    output logic                  o_idle,
    output logic                  o_err,
    output logic [           1:0] o_err_resp,

    // Element stream
    input  logic                    i_valid,
    output logic                    o_ready,
    input  cplx16_t [NUM_LANES-1:0] i_data,
    input  logic    [  STRIP_W-1:0] i_strip,
    input  logic    [   LINE_W-1:0] i_line,
    input  logic    [    POS_W-1:0] i_pos,
    input  logic                    i_last,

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

  localparam int SLOTS = TILE_DIM / NUM_LANES;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int LINE_SLOT_W = $clog2(SLOTS);
  localparam int PEND_W = 3;
  localparam int OUTST_W = $clog2(MAX_OUTSTANDING + 1);

  typedef logic [TILE_CNT_W-1:0] tile_t;
  typedef logic [STRIP_W-1:0] strip_t;

  // Burst addresses count whole bursts, because the base and every step are
  // multiples of a tile
  typedef logic [AXI_ADDR_W-BURST_SHIFT-1:0] burst_addr_t;

  // ---------------------------------------------------------------------------
  // Pass state and configuration
  // ---------------------------------------------------------------------------
  dma_state_e               state_r;
  dma_state_e               state_nxt;
  strip_t                   strips_m1_r;
  strip_t                   half_strips_m1_r;
  tile_t                    tiles_m1_r;
  logic                     err_r;
  logic                     b_err;
  logic                     start;
  logic                     quiet;
  logic                     pass_end;
  logic                     in_done_r;
  logic                     aw_all_r;
  logic                     aw_valid_r;
  logic       [ PEND_W-1:0] w_pend_r;
  logic       [OUTST_W-1:0] b_out_r;

  assign start    = i_wr_start && (state_r == DMA_IDLE) && !i_flush;
  assign quiet    = !aw_valid_r && (w_pend_r == '0) && (b_out_r == '0);
  assign pass_end = (state_r == DMA_RUN) && !i_flush && in_done_r && aw_all_r && quiet;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      DMA_IDLE: begin
        if (i_flush) begin
          state_nxt = DMA_FLUSH;
        end else if (start) begin
          state_nxt = DMA_RUN;
        end
      end
      DMA_RUN: begin
        if (i_flush) begin
          state_nxt = DMA_FLUSH;
        end else if (pass_end) begin
          state_nxt = DMA_IDLE;
        end
      end
      DMA_FLUSH: begin
        if (!i_flush && quiet) begin
          state_nxt = DMA_IDLE;
        end
      end
      default: state_nxt = DMA_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= DMA_IDLE;
      o_wr_done        <= 1'b0;
      strips_m1_r      <= '0;
      half_strips_m1_r <= '0;
      tiles_m1_r       <= '0;
    end else begin
      state_r   <= state_nxt;
      o_wr_done <= pass_end;
      if (start) begin
        strips_m1_r      <= strip_t'((i_wr_rows >> TILE_W) - 1'b1);
        half_strips_m1_r <= strip_t'((i_wr_rows >> (TILE_W + int'(i_wr_split))) - 1'b1);
        tiles_m1_r       <= tile_t'((i_wr_cols >> TILE_W) - 1'b1);
      end
    end
  end

  assign o_idle = (state_r == DMA_IDLE);

  // ---------------------------------------------------------------------------
  // Stream input
  // ---------------------------------------------------------------------------
  strip_t                   in_strip_r;
  logic   [      POS_W-1:0] in_pos_r;
  logic   [LINE_SLOT_W-1:0] in_slot_r;
  logic                     ct_in_ready;
  logic                     in_fire;
  logic                     in_beat_end;
  logic                     in_line_end;
  logic                     in_tile_end;
  logic                     tile_full_r;

  assign o_ready     = i_rst_n && (state_r == DMA_RUN) && !in_done_r && ct_in_ready;
  assign in_fire     = i_valid && o_ready;
  assign in_beat_end = (in_slot_r == LINE_SLOT_W'(SLOTS - 1));
  assign in_line_end = in_beat_end && (in_pos_r == {tiles_m1_r, {TILE_W{1'b1}}});
  assign in_tile_end = in_fire && in_beat_end && (in_pos_r[TILE_W-1:0] == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      in_strip_r <= '0;
      in_pos_r   <= '0;
      in_slot_r  <= '0;
      in_done_r  <= 1'b0;
    end else if (in_fire) begin
      in_slot_r <= in_slot_r + 1'b1;
      if (in_beat_end) begin
        in_pos_r <= in_line_end ? '0 : in_pos_r + 1'b1;
      end
      if (in_line_end) begin
        in_strip_r <= in_strip_r + 1'b1;
        in_done_r  <= (in_strip_r == strips_m1_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_full_r <= 1'b0;
    end else begin
      tile_full_r <= in_tile_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Corner turn
  // ---------------------------------------------------------------------------
  logic        ct_flush;
  logic        ct_out_valid;
  logic        ct_out_ready;
  beat_elems_t ct_out_data;
  logic        ct_empty;

  // Flushed only once no accepted burst still needs its write data
  assign ct_flush = start || ((state_r == DMA_FLUSH) && !i_flush && quiet);

  rdg_corner_turn #(
      .NUM_LANES(NUM_LANES),
      .LANES_IN (1'b1)
  ) u_turn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (ct_flush),
      .i_transpose(1'b0),
      .i_in_valid (i_valid && (state_r == DMA_RUN) && !in_done_r),
      .o_in_ready (ct_in_ready),
      .i_in_data  (i_data),
      .o_out_valid(ct_out_valid),
      .i_out_ready(ct_out_ready),
      .o_out_data (ct_out_data),
      .o_empty    (ct_empty)
  );

  // ---------------------------------------------------------------------------
  // Burst walk
  // ---------------------------------------------------------------------------
  logic   [1:0] tiles_ready_r;
  logic         aw_burst_r;
  strip_t       aw_strip_r;
  strip_t       aw_half_strip_r;
  tile_t        aw_tile_r;
  logic         aw_free;
  logic         aw_load;
  logic         aw_fire;
  logic         aw_tile_end;
  logic         aw_strip_end;

  // The address registers advance on aw_free, which leaves out the flush,
  // stop and response error terms of aw_load. Each of those ends the pass's
  // bursts for good, so one extra advance is never seen, and the wide
  // address registers stay off the flush path.
  assign aw_free = (state_r == DMA_RUN) && !err_r && !aw_all_r && (tiles_ready_r != '0) &&
                   (b_out_r != OUTST_W'(MAX_OUTSTANDING)) && (!aw_valid_r || i_aw_ready);
  assign aw_load = aw_free && !i_flush && !b_err && !i_stop;
  assign aw_fire = aw_valid_r && i_aw_ready;
  assign aw_tile_end = aw_load && aw_burst_r;
  assign aw_strip_end = aw_burst_r && (aw_tile_r == tiles_m1_r);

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
    if (!i_rst_n || ct_flush) begin
      tiles_ready_r <= '0;
      aw_burst_r    <= 1'b0;
      aw_strip_r    <= '0;
      aw_tile_r     <= '0;
      aw_all_r      <= 1'b0;
    end else begin
      tiles_ready_r <= tiles_ready_r + 2'(tile_full_r) - 2'(aw_tile_end);
      if (aw_load) begin
        aw_burst_r <= !aw_burst_r;
      end
      if (aw_tile_end) begin
        if (aw_tile_r == tiles_m1_r) begin
          aw_tile_r  <= '0;
          aw_strip_r <= aw_strip_r + 1'b1;
          aw_all_r   <= (aw_strip_r == strips_m1_r);
        end else begin
          aw_tile_r <= aw_tile_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Burst addresses
  // ---------------------------------------------------------------------------
  // With the split, the second half of the lines starts again at the top of
  // the matrix, one line length to the right.
  burst_addr_t base;
  burst_addr_t line_bursts;
  burst_addr_t aw_addr_r;
  burst_addr_t aw_strip_addr_r;
  burst_addr_t strip_step_r;
  burst_addr_t half_base_r;
  burst_addr_t half_step_r;
  burst_addr_t next_strip_addr_r;
  logic        half_add_r;
  logic        half_join_r;
  logic        half_carry_r;

  assign base        = i_wr_base[AXI_ADDR_W-1:BURST_SHIFT];
  assign line_bursts = burst_addr_t'(i_wr_cols) >> (BURST_SHIFT - TILE_W - ELEM_SHIFT);

  // The half base is loaded with the base at the start and moved by one line
  // length in the next two cycles, low half first, so no adder sits behind
  // the pass inputs and no carry runs the whole address. It is first needed
  // after a whole tile has come in. The line length is half the strip step
  // with the split and the whole step without it, so its register leaves the
  // split out of the add.
  localparam int BURST_ADDR_W = AXI_ADDR_W - BURST_SHIFT;
  localparam int HALF_LOW_W = BURST_ADDR_W / 2;
  localparam int HALF_HIGH_W = BURST_ADDR_W - HALF_LOW_W;

  logic [   HALF_LOW_W:0] half_low;
  logic [HALF_HIGH_W-1:0] half_high;

  assign half_low  = (HALF_LOW_W + 1)'(half_base_r[HALF_LOW_W-1:0]) +
                     (HALF_LOW_W + 1)'(half_step_r[HALF_LOW_W-1:0]);
  assign half_high = half_base_r[BURST_ADDR_W-1:HALF_LOW_W] +
                     half_step_r[BURST_ADDR_W-1:HALF_LOW_W] + HALF_HIGH_W'(half_carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_add_r   <= 1'b0;
      half_join_r  <= 1'b0;
      half_carry_r <= 1'b0;
      half_base_r  <= '0;
      half_step_r  <= '0;
    end else if (start) begin
      half_add_r  <= 1'b1;
      half_join_r <= 1'b0;
      half_base_r <= base;
      half_step_r <= line_bursts;
    end else if (half_add_r) begin
      half_add_r                  <= 1'b0;
      half_join_r                 <= 1'b1;
      half_carry_r                <= half_low[HALF_LOW_W];
      half_base_r[HALF_LOW_W-1:0] <= half_low[HALF_LOW_W-1:0];
    end else if (half_join_r) begin
      half_join_r                            <= 1'b0;
      half_base_r[BURST_ADDR_W-1:HALF_LOW_W] <= half_high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_addr_r       <= '0;
      aw_strip_addr_r <= '0;
      aw_half_strip_r <= '0;
      strip_step_r    <= '0;
    end else if (start) begin
      aw_addr_r       <= base;
      aw_strip_addr_r <= base;
      aw_half_strip_r <= '0;
      strip_step_r    <= i_wr_split ? (line_bursts << 1) : line_bursts;
    end else if (aw_free) begin
      if (!aw_strip_end) begin
        aw_addr_r <= aw_addr_r + 1'b1;
      end else if (aw_half_strip_r == half_strips_m1_r) begin
        aw_addr_r       <= half_base_r;
        aw_strip_addr_r <= half_base_r;
        aw_half_strip_r <= '0;
      end else begin
        aw_addr_r       <= next_strip_addr_r;
        aw_strip_addr_r <= next_strip_addr_r;
        aw_half_strip_r <= aw_half_strip_r + 1'b1;
      end
    end
  end

  // The next strip's address is summed a cycle ahead. A strip ends only on
  // the second burst of a tile, so it is at least two cycles after the strip
  // address or the step last changed.
  always_ff @(posedge i_clk) begin
    next_strip_addr_r <= aw_strip_addr_r + strip_step_r;
  end

  always_ff @(posedge i_clk) begin
    if (aw_free) begin
      o_aw.id   <= WR_ID_DMA;
      o_aw.addr <= {aw_addr_r, {BURST_SHIFT{1'b0}}};
      o_aw.len  <= AXI_LEN_W'(BURST_BEATS - 1);
    end
  end

  assign o_aw_valid = aw_valid_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  logic [BURST_BEAT_W-1:0] w_beat_r;
  logic                    w_fire;
  logic                    w_last;

  // Write data of a burst moves only after its address is accepted
  assign o_w_valid    = i_rst_n && ct_out_valid && (w_pend_r != '0);
  assign ct_out_ready = i_w_ready && (w_pend_r != '0);
  assign w_fire       = o_w_valid && i_w_ready;
  assign w_last       = (w_beat_r == BURST_BEAT_W'(BURST_BEATS - 1));

  assign o_w.data     = ct_out_data;
  assign o_w.strb     = '1;
  assign o_w.last     = w_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
      w_pend_r <= '0;
      b_out_r  <= '0;
    end else begin
      if (w_fire) begin
        w_beat_r <= w_beat_r + 1'b1;
      end
      w_pend_r <= w_pend_r + PEND_W'(aw_fire) - PEND_W'(w_fire && w_last);
      b_out_r  <= b_out_r + OUTST_W'(aw_load) - OUTST_W'(i_b_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  assign b_err = i_b_valid && (i_b.resp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r      <= 1'b0;
      o_err      <= 1'b0;
      o_err_resp <= AXI_RESP_OKAY;
    end else begin
      o_err <= b_err;
      if (i_b_valid) begin
        o_err_resp <= i_b.resp;
      end
      if (start) begin
        err_r <= 1'b0;
      end else if (b_err || i_stop) begin
        err_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_start |-> (state_r == DMA_IDLE));

  a_base_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (i_wr_base[TILE_SHIFT-1:0] == '0));

  a_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (i_wr_rows[TILE_W-1:0] == '0) && (i_wr_cols[TILE_W-1:0] == '0) &&
                (i_wr_rows != '0) && (i_wr_cols != '0) &&
                (i_wr_cols <= DIM_W'(1 << POS_W)) &&
                (i_wr_rows <= DIM_W'(1 << (STRIP_W + TILE_W))) &&
                (!i_wr_split || (i_wr_rows[TILE_W:0] == '0)));

  // Incoming beats follow the position-major, slot-minor strip order
  a_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire |-> (i_strip == in_strip_r) && (i_pos == in_pos_r) &&
                  (i_line == LINE_W'({in_slot_r, {LANE_W{1'b0}}})) &&
                  (i_last == in_line_end));

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )));

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )));

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> (o_aw.addr[11:0] + 13'(BURST_BYTES) <= 13'h1000));

  // The half base is complete before the first tile can end a strip
  a_half_base_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_free |-> !half_add_r && !half_join_r);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> (b_out_r != '0) && (i_b.id == WR_ID_DMA));

  // Both tiles of the corner turn can have their bursts accepted while the
  // last beats of the tile before them still wait in the turn's output skid,
  // so one burst more than the two tiles hold awaits its data
  localparam int CT_TILES = BANK_DEPTH / TILE_DIM;
  localparam int TILE_BURSTS = TILE_BEATS / BURST_BEATS;
  localparam int W_PEND_MAX = CT_TILES * TILE_BURSTS + 1;

  if (W_PEND_MAX >= (1 << PEND_W)) begin : g_bad_pend_width
    $error("rdg_dma_wr: the pending burst count is too narrow");
  end

  a_w_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_pend_r <= PEND_W'(W_PEND_MAX));

  a_tiles_ready_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tiles_ready_r <= 2'(CT_TILES));

  a_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_done |-> ct_empty);

  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DMA_FLUSH) |-> !o_ready && !aw_load);
`endif

endmodule
