// =============================================================================
// rdg_dma_rd.sv : tiled DMA read side
// =============================================================================

module rdg_dma_rd
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic [AXI_ADDR_W-1:0] i_rd_base,
    input  logic [     DIM_W-1:0] i_rd_rows,
    input  logic [     DIM_W-1:0] i_rd_cols,
    input  logic                  i_rd_by_col,
    input  logic [     DIM_W-1:0] i_rd_lines,
    input  logic [     DIM_W-1:0] i_rd_line_len,
    input  logic                  i_rd_pair,
    input  logic [AXI_ADDR_W-1:0] i_rd_pair_ofs,
    input  logic                  i_rd_start,
    output logic                  o_rd_done,
    input  logic                  i_flush,
    input  logic                  i_stop,
    output logic                  o_idle,
    output logic                  o_err,
    output logic [           1:0] o_err_resp,

    // AXI read client
    output logic    o_ar_valid,
    output axi_ax_t o_ar,
    input  logic    i_ar_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r,

    // Element stream
    output logic                              o_valid,
    input  logic                              i_ready,
    output cplx16_t [NUM_LANES-1:0][PAIR-1:0] o_data,
    output logic    [  STRIP_W-1:0]           o_strip,
    output logic    [   LINE_W-1:0]           o_line,
    output logic    [    POS_W-1:0]           o_pos,
    output logic                              o_last
);

  localparam int SLOTS = TILE_DIM / NUM_LANES;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int LINE_SLOT_W = $clog2(SLOTS);

  typedef logic [TILE_CNT_W-1:0] tile_t;
  typedef logic [ISS_TILE_W-1:0] iss_tile_t;
  typedef logic [STRIP_W-1:0] strip_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;

  // The walk counts addresses in whole tiles, because the base, the row length
  // and the pair offset are all multiples of a tile
  typedef logic [AXI_ADDR_W-TILE_SHIFT-1:0] tile_addr_t;

  // ---------------------------------------------------------------------------
  // Pass state and configuration
  // ---------------------------------------------------------------------------
  dma_state_e             state_r;
  dma_state_e             state_nxt;
  logic                   by_col_r;
  logic                   pair_r;
  strip_t                 strips_m1_r;
  strip_t                 mat_strips_m1_r;
  iss_tile_t              iss_tiles_m1_r;
  tile_t                  ext_tiles_m1_r;
  tile_t                  len_tiles_m1_r;
  tile_addr_t             step_line_r;
  tile_addr_t             step_strip_r;
  tile_addr_t             pair_ofs_r;
  tile_addr_t             pair_back_r;
  logic                   err_r;
  logic                   start;
  logic                   out_end;
  logic                   rob_empty;
  logic                   ar_valid_r;

  logic       [DIM_W-1:0] mat_lines;
  logic       [DIM_W-1:0] extent;
  tile_addr_t             row_tiles;
  tile_addr_t             pair_ofs;

  assign start     = i_rd_start && (state_r == DMA_IDLE) && !i_flush;
  assign mat_lines = i_rd_by_col ? i_rd_cols : i_rd_rows;
  assign extent    = i_rd_by_col ? i_rd_rows : i_rd_cols;
  assign row_tiles = tile_addr_t'(i_rd_cols) >> TILE_W;
  assign pair_ofs  = i_rd_pair_ofs[AXI_ADDR_W-1:TILE_SHIFT];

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
        end else if (out_end) begin
          state_nxt = DMA_IDLE;
        end
      end
      DMA_FLUSH: begin
        if (!i_flush && rob_empty && !ar_valid_r) begin
          state_nxt = DMA_IDLE;
        end
      end
      default: state_nxt = DMA_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= DMA_IDLE;
      o_rd_done <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      o_rd_done <= (state_r == DMA_RUN) && out_end && !i_flush;
    end
  end

  // A paired line covers half of the rows, one tile of each half per pair.
  // The walk steps from an even tile to its odd tile and back to the next
  // even tile, so both steps are formed once here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      by_col_r        <= 1'b0;
      pair_r          <= 1'b0;
      strips_m1_r     <= '0;
      mat_strips_m1_r <= '0;
      iss_tiles_m1_r  <= '0;
      ext_tiles_m1_r  <= '0;
      len_tiles_m1_r  <= '0;
      step_line_r     <= '0;
      step_strip_r    <= '0;
      pair_ofs_r      <= '0;
    end else if (start) begin
      by_col_r        <= i_rd_by_col;
      pair_r          <= i_rd_pair;
      strips_m1_r     <= strip_t'((i_rd_lines >> TILE_W) - 1'b1);
      mat_strips_m1_r <= strip_t'((mat_lines >> TILE_W) - 1'b1);
      iss_tiles_m1_r  <= iss_tile_t'((extent >> TILE_W) - 1'b1);
      ext_tiles_m1_r  <= tile_t'((extent >> (TILE_W + int'(i_rd_pair))) - 1'b1);
      len_tiles_m1_r  <= tile_t'((i_rd_line_len >> TILE_W) - 1'b1);
      step_line_r     <= i_rd_by_col ? row_tiles : tile_addr_t'(1);
      step_strip_r    <= i_rd_by_col ? tile_addr_t'(1) : row_tiles;
      pair_ofs_r      <= pair_ofs;
    end
  end

  // The step back from an odd tile is formed from the registered steps in the
  // cycle after the start. Its first use is on the second burst of the pass,
  // a cycle later. A paired pass reads by column, so the line step is the
  // row length there.
  always_ff @(posedge i_clk) begin
    pair_back_r <= step_line_r - pair_ofs_r;
  end

  assign o_idle = (state_r == DMA_IDLE);

  // ---------------------------------------------------------------------------
  // Burst issue walk
  // ---------------------------------------------------------------------------
  strip_t                    iss_strip_r;
  strip_t                    iss_mat_strip_r;
  iss_tile_t                 iss_tile_r;
  logic                      iss_burst_r;
  logic                      iss_done_r;
  tile_addr_t                iss_strip_addr_r;
  tile_addr_t                iss_tile_addr_r;
  tile_addr_t                iss_tile_step_r;
  logic       [RD_IDX_W-1:0] iss_id_r;
  logic                      rob_alloc_ready;
  logic                      rob_err;
  logic                      iss_load;
  logic                      iss_tile_end;
  logic                      iss_strip_end;
  logic                      iss_mat_end;
  tile_addr_t                base_tile;

  assign iss_load = (state_r == DMA_RUN) && !i_flush && !iss_done_r && !err_r && !rob_err &&
                    !i_stop &&
                    rob_alloc_ready && (!ar_valid_r || i_ar_ready);
  assign iss_tile_end = iss_burst_r;
  assign iss_strip_end = iss_tile_end && (iss_tile_r == iss_tiles_m1_r);
  assign iss_mat_end = (iss_mat_strip_r == mat_strips_m1_r);
  assign base_tile = i_rd_base[AXI_ADDR_W-1:TILE_SHIFT];

  // The step to the next tile is chosen when the tile count moves, so the
  // tile address adder starts from a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_tile_step_r <= '0;
    end else if (start) begin
      iss_tile_step_r <= i_rd_pair ? pair_ofs : (i_rd_by_col ? row_tiles : tile_addr_t'(1));
    end else if (iss_load && iss_strip_end) begin
      iss_tile_step_r <= pair_r ? pair_ofs_r : step_line_r;
    end else if (iss_load && iss_tile_end) begin
      iss_tile_step_r <= !pair_r ? step_line_r : (iss_tile_r[0] ? pair_ofs_r : pair_back_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      iss_done_r <= 1'b0;
      iss_id_r   <= '0;
    end else begin
      if (iss_load) begin
        ar_valid_r <= 1'b1;
      end else if (i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end
      if (start) begin
        iss_done_r <= 1'b0;
        iss_id_r   <= '0;
      end else if (iss_load) begin
        iss_done_r <= iss_strip_end && (iss_strip_r == strips_m1_r);
        iss_id_r   <= (iss_id_r == RD_IDX_W'(RD_DMA_IDS - 1)) ? '0 : iss_id_r + 1'b1;
      end
    end
  end

  // The next tile and strip addresses are summed a cycle ahead. Their
  // operands change only at the start and on the second burst of a tile, and
  // the next such burst is at least two cycles later. The tile address is
  // summed in halves, the upper one for both carries of the lower, and the
  // upper sums are kept apart so that synthesis does not join them into one
  // chain.
  localparam int TILE_ADDR_W = AXI_ADDR_W - TILE_SHIFT;
  localparam int TILE_LOW_W = TILE_ADDR_W / 2;
  localparam int TILE_HIGH_W = TILE_ADDR_W - TILE_LOW_W;

  tile_addr_t                   next_tile_addr;
  tile_addr_t                   next_tile_addr_r;
  tile_addr_t                   next_strip_addr_r;
  logic       [   TILE_LOW_W:0] tile_low;
  (* keep *)
  logic       [TILE_HIGH_W-1:0] tile_high         [2];

  assign tile_low = (TILE_LOW_W + 1)'(iss_tile_addr_r[TILE_LOW_W-1:0]) +
                    (TILE_LOW_W + 1)'(iss_tile_step_r[TILE_LOW_W-1:0]);
  assign tile_high[0] = iss_tile_addr_r[TILE_ADDR_W-1:TILE_LOW_W] +
                        iss_tile_step_r[TILE_ADDR_W-1:TILE_LOW_W];
  assign tile_high[1] = iss_tile_addr_r[TILE_ADDR_W-1:TILE_LOW_W] +
                        iss_tile_step_r[TILE_ADDR_W-1:TILE_LOW_W] + TILE_HIGH_W'(1);

  assign next_tile_addr = {
    tile_low[TILE_LOW_W] ? tile_high[1] : tile_high[0], tile_low[TILE_LOW_W-1:0]
  };

  always_ff @(posedge i_clk) begin
    next_tile_addr_r  <= next_tile_addr;
    next_strip_addr_r <= iss_strip_addr_r + step_strip_r;
  end

  // A pass with twice the matrix lines starts over at the base
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_strip_r      <= '0;
      iss_mat_strip_r  <= '0;
      iss_tile_r       <= '0;
      iss_burst_r      <= 1'b0;
      iss_strip_addr_r <= '0;
      iss_tile_addr_r  <= '0;
    end else if (start) begin
      iss_strip_r      <= '0;
      iss_mat_strip_r  <= '0;
      iss_tile_r       <= '0;
      iss_burst_r      <= 1'b0;
      iss_strip_addr_r <= base_tile;
      iss_tile_addr_r  <= base_tile;
    end else if (iss_load) begin
      iss_burst_r <= !iss_burst_r;
      if (iss_strip_end) begin
        iss_strip_r <= iss_strip_r + 1'b1;
        iss_tile_r  <= '0;
        if (iss_mat_end) begin
          iss_mat_strip_r  <= '0;
          iss_strip_addr_r <= base_tile;
          iss_tile_addr_r  <= base_tile;
        end else begin
          iss_mat_strip_r  <= iss_mat_strip_r + 1'b1;
          iss_strip_addr_r <= next_strip_addr_r;
          iss_tile_addr_r  <= next_strip_addr_r;
        end
      end else if (iss_tile_end) begin
        iss_tile_r      <= iss_tile_r + 1'b1;
        iss_tile_addr_r <= next_tile_addr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (iss_load) begin
      o_ar.id   <= RD_ID_DMA_BASE + AXI_ID_W'(iss_id_r);
      o_ar.addr <= {iss_tile_addr_r, iss_burst_r, {BURST_SHIFT{1'b0}}};
      o_ar.len  <= AXI_LEN_W'(BURST_BEATS - 1);
    end
  end

  assign o_ar_valid = ar_valid_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------
  logic                  rob_avail;
  logic                  rob_drain;
  logic                  rob_beat_valid;
  logic [AXI_DATA_W-1:0] rob_beat_data;

  rdg_dma_rob u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_discard    (state_r == DMA_FLUSH),
      .o_alloc_ready(rob_alloc_ready),
      .i_alloc      (iss_load),
      .i_alloc_id   (iss_id_r),
      .i_r_valid    (i_r_valid),
      .i_r          (i_r),
      .o_drain_avail(rob_avail),
      .i_drain      (rob_drain),
      .o_beat_valid (rob_beat_valid),
      .o_beat_data  (rob_beat_data),
      .o_empty      (rob_empty),
      .o_err        (rob_err),
      .o_err_resp   (o_err_resp)
  );

  assign o_err = rob_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else if (start) begin
      err_r <= 1'b0;
    end else if (rob_err || i_stop) begin
      err_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain into the corner turns
  // ---------------------------------------------------------------------------
  logic [TILE_BEAT_W-1:0] drain_count_r;
  logic                   drain_tile_end_r;
  logic                   drain_odd_r;
  logic                   beat_odd_r;
  logic [       PAIR-1:0] ct_in_ready;
  logic [       PAIR-1:0] ct_in_valid;

  // A beat is read from the reorder buffer one cycle ahead of its write into
  // a corner turn. No read is issued behind a tile's last beat into the same
  // corner turn, because its next buffer may still be owned by the reader.
  // Paired tiles alternate between the two corner turns, even tile first, so
  // they drain without that gap.
  assign rob_drain = (state_r == DMA_RUN) && !i_flush && rob_avail && ct_in_ready[drain_odd_r] &&
                     !(rob_beat_valid && drain_tile_end_r && !pair_r);
  assign ct_in_valid[0] = rob_beat_valid && (state_r == DMA_RUN) && !beat_odd_r;
  assign ct_in_valid[1] = rob_beat_valid && (state_r == DMA_RUN) && beat_odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || start) begin
      drain_count_r    <= '0;
      drain_tile_end_r <= 1'b0;
      drain_odd_r      <= 1'b0;
      beat_odd_r       <= 1'b0;
    end else if (rob_drain) begin
      drain_count_r    <= drain_count_r + 1'b1;
      drain_tile_end_r <= (drain_count_r == TILE_BEAT_W'(TILE_BEATS - 1));
      beat_odd_r       <= drain_odd_r;
      if (drain_count_r == TILE_BEAT_W'(TILE_BEATS - 1)) begin
        drain_odd_r <= pair_r && !drain_odd_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Corner turns, the second one for the odd tile of a pair
  // ---------------------------------------------------------------------------
  logic    [PAIR-1:0]                ct_out_valid;
  logic    [PAIR-1:0]                ct_out_ready;
  cplx16_t [PAIR-1:0][NUM_LANES-1:0] ct_out_data;
  logic    [PAIR-1:0]                ct_empty;

  for (genvar k = 0; k < PAIR; k++) begin : g_turn
    rdg_corner_turn #(
        .NUM_LANES(NUM_LANES),
        .LANES_IN (1'b0)
    ) u_turn (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush || start),
        .i_transpose(by_col_r),
        .i_in_valid (ct_in_valid[k]),
        .o_in_ready (ct_in_ready[k]),
        .i_in_data  (beat_elems_t'(rob_beat_data)),
        .o_out_valid(ct_out_valid[k]),
        .i_out_ready(ct_out_ready[k]),
        .o_out_data (ct_out_data[k]),
        .o_empty    (ct_empty[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Element stream with padding
  // ---------------------------------------------------------------------------
  strip_t                   out_strip_r;
  tile_t                    out_tile_r;
  logic   [     TILE_W-1:0] out_pos_r;
  logic   [LINE_SLOT_W-1:0] out_slot_r;
  logic                     pad_r;
  logic                     out_take;
  logic                     out_fire;
  logic                     beat_end;
  logic                     line_end;

  // Both tiles of a pair leave together. Padding is decided as the tile
  // count moves, so no compare lies before the corner-turn read enables.
  assign o_valid = i_rst_n && (state_r == DMA_RUN) &&
                   (pad_r || (ct_out_valid[0] && (ct_out_valid[1] || !pair_r)));
  assign out_fire = o_valid && i_ready;
  assign out_take = out_fire && !pad_r;
  assign ct_out_ready[0] = out_take;
  assign ct_out_ready[1] = out_take && pair_r;
  assign beat_end = (out_slot_r == LINE_SLOT_W'(SLOTS - 1));
  assign line_end = beat_end && (out_pos_r == TILE_W'(TILE_DIM - 1)) &&
                    (out_tile_r == len_tiles_m1_r);
  assign out_end = out_fire && line_end && (out_strip_r == strips_m1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      out_strip_r <= '0;
      out_tile_r  <= '0;
      out_pos_r   <= '0;
      out_slot_r  <= '0;
      pad_r       <= 1'b0;
    end else if (out_fire) begin
      out_slot_r <= out_slot_r + 1'b1;
      if (beat_end) begin
        out_pos_r <= out_pos_r + 1'b1;
        if (out_pos_r == TILE_W'(TILE_DIM - 1)) begin
          out_tile_r <= line_end ? '0 : out_tile_r + 1'b1;
          pad_r      <= !line_end && (out_tile_r >= ext_tiles_m1_r);
        end
      end
      if (line_end) begin
        out_strip_r <= out_strip_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_data[l][0] = pad_r ? '0 : ct_out_data[0][l];
      o_data[l][1] = (pad_r || !pair_r) ? '0 : ct_out_data[1][l];
    end
  end

  assign o_strip = out_strip_r;
  assign o_line  = LINE_W'({out_slot_r, {LANE_W{1'b0}}});
  assign o_pos   = {out_tile_r, out_pos_r};
  assign o_last  = line_end;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_start |-> (state_r == DMA_IDLE));

  a_base_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (i_rd_base[TILE_SHIFT-1:0] == '0));

  a_pad_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DMA_RUN) |-> (pad_r == (out_tile_r > ext_tiles_m1_r)));

  a_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (i_rd_rows[TILE_W-1:0] == '0) && (i_rd_cols[TILE_W-1:0] == '0) &&
                (i_rd_rows != '0) && (i_rd_cols != '0) &&
                ((i_rd_lines == mat_lines) || (i_rd_lines == (mat_lines << 1))) &&
                (i_rd_line_len >= (extent >> i_rd_pair)) &&
                (i_rd_line_len <= DIM_W'(1 << POS_W)) &&
                (i_rd_lines <= DIM_W'(1 << (STRIP_W + TILE_W))));

  // Paired tiles: columns only, two whole-tile halves, offset to the odd half
  a_pair_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start && i_rd_pair) |-> i_rd_by_col && (i_rd_rows[TILE_W:0] == '0) &&
                               (i_rd_pair_ofs ==
                                ((addr_t'(i_rd_rows) >> 1) * addr_t'(i_rd_cols) << ELEM_SHIFT)));

  // The early sums are current whenever a tile ends
  a_early_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (iss_load && iss_tile_end) |->
          (next_tile_addr_r == iss_tile_addr_r + iss_tile_step_r) &&
          (next_strip_addr_r == iss_strip_addr_r + step_strip_r) &&
          (!pair_r || (pair_back_r == step_line_r - pair_ofs_r)));

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )));

  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> (o_ar.addr[11:0] + 13'(BURST_BYTES) <= 13'h1000));

  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready && !i_flush) |=> (o_valid && $stable(
      o_data
  ) && $stable(
      o_pos
  ) && $stable(
      o_line
  ) && $stable(
      o_strip
  )));

  a_ct_accepts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ct_in_valid & ~ct_in_ready) == '0);

  a_pair_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pair_r |-> !ct_out_valid[1]);

  a_end_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_end |-> rob_empty && iss_done_r && !ar_valid_r);

  a_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_done |-> (ct_empty == '1));

  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DMA_FLUSH) |-> !o_valid && !iss_load);
`endif

endmodule
