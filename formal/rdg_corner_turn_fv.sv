// =============================================================================
// rdg_corner_turn_fv.sv : oracle harness for the corner turn
// =============================================================================

module rdg_corner_turn_fv
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
#(
    parameter  int NUM_LANES = 4,
    parameter  bit LANES_IN  = 1'b0,
    parameter  int READY_GAP = 4,
    localparam int IN_ELEMS  = LANES_IN ? NUM_LANES : BEAT_ELEMS,
    localparam int OUT_ELEMS = LANES_IN ? BEAT_ELEMS : NUM_LANES
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_in_valid,
    input  cplx16_t [IN_ELEMS-1:0] i_in_data,
    input  logic                   i_out_ready,
    input  logic                   i_transpose,
    input  logic                   i_pick,
    input  logic    [  TILE_W-1:0] i_oracle_row,
    input  logic    [  TILE_W-1:0] i_oracle_col,
    input  cplx16_t                i_oracle_data,
    output logic    [IN_ELEMS-1:0] o_in_hit,
    output logic                   o_oracle_out
);

  localparam int SLOTS = TILE_DIM / NUM_LANES;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int LINE_SLOT_W = $clog2(SLOTS);
  localparam int LANE_BEATS = TILE_DIM * SLOTS;
  localparam int IN_BEATS = LANES_IN ? LANE_BEATS : TILE_BEATS;
  localparam int OUT_BEATS = LANES_IN ? TILE_BEATS : LANE_BEATS;
  localparam int IN_CNT_W = $clog2(IN_BEATS);
  localparam int OUT_CNT_W = $clog2(OUT_BEATS);
  // Once the tile of the oracle is complete, at most 2 x OUT_BEATS + 2 beats
  // leave up to the oracle, the skid refills in at most two cycles, and the
  // consumer is ready at least once in every READY_GAP cycles
  localparam int DRAIN_LIMIT = READY_GAP * (2 * OUT_BEATS + 4);
  localparam int WAIT_W = $clog2(DRAIN_LIMIT + 2);

  typedef logic [TILE_W-1:0] idx_t;

  typedef enum logic [1:0] {
    ORACLE_WAIT,
    ORACLE_IN,
    ORACLE_OUT,
    ORACLE_FLUSHED
  } oracle_e;

  // ---------------------------------------------------------------------------
  // Oracle, chosen in reset and held
  // ---------------------------------------------------------------------------
  logic    transpose_r;
  idx_t    oracle_row_r;
  idx_t    oracle_col_r;
  cplx16_t oracle_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transpose_r   <= i_transpose;
      oracle_row_r  <= i_oracle_row;
      oracle_col_r  <= i_oracle_col;
      oracle_data_r <= i_oracle_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                    in_ready;
  logic                    out_valid;
  cplx16_t [OUT_ELEMS-1:0] out_data;
  logic                    empty;

  rdg_corner_turn #(
      .NUM_LANES(NUM_LANES),
      .LANES_IN (LANES_IN)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_transpose(transpose_r),
      .i_in_valid (i_in_valid),
      .o_in_ready (in_ready),
      .i_in_data  (i_in_data),
      .o_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (out_data),
      .o_empty    (empty)
  );

  // ---------------------------------------------------------------------------
  // Beat positions
  // ---------------------------------------------------------------------------
  // Tiles are counted modulo four, which names the tiles in flight apart. Two
  // full buffers and the last beats of a third tile in the skid make three.
  logic    [          1:0] in_tile_r;
  logic    [ IN_CNT_W-1:0] in_count_r;
  logic    [          1:0] out_tile_r;
  logic    [OUT_CNT_W-1:0] out_count_r;
  logic                    in_fire;
  logic                    out_fire;
  logic    [          1:0] tiles_ahead;
  oracle_e                 state_r;
  logic    [          1:0] oracle_tile_r;

  assign in_fire     = i_in_valid && in_ready;
  assign out_fire    = out_valid && i_out_ready;
  assign tiles_ahead = in_tile_r - out_tile_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_tile_r   <= '0;
      in_count_r  <= '0;
      out_tile_r  <= '0;
      out_count_r <= '0;
    end else begin
      if (in_fire) begin
        in_count_r <= in_count_r + 1'b1;
        if (in_count_r == IN_CNT_W'(IN_BEATS - 1)) begin
          in_tile_r <= in_tile_r + 1'b1;
        end
      end
      if (out_fire) begin
        out_count_r <= out_count_r + 1'b1;
        if (out_count_r == OUT_CNT_W'(OUT_BEATS - 1)) begin
          out_tile_r <= out_tile_r + 1'b1;
        end
      end
    end
  end

  // Tile coordinates of element e of a row-port beat or a lane-port beat
  function automatic logic is_oracle_row(input logic [TILE_BEAT_W-1:0] count, input int e);
    idx_t row;
    idx_t col;
    row = count[TILE_BEAT_W-1:1];
    col = idx_t'({count[0], 3'b000}) + idx_t'(e);
    return (row == oracle_row_r) && (col == oracle_col_r);
  endfunction

  function automatic logic is_oracle_lane(input logic [$clog2(LANE_BEATS)-1:0] count, input int e);
    idx_t line;
    idx_t pos;
    line = idx_t'({count[LINE_SLOT_W-1:0], {LANE_W{1'b0}}}) + idx_t'(e);
    pos  = count[LINE_SLOT_W+:TILE_W];
    return transpose_r ? (pos == oracle_row_r) && (line == oracle_col_r) :
        (line == oracle_row_r) && (pos == oracle_col_r);
  endfunction

  // ---------------------------------------------------------------------------
  // Oracle element in and out
  // ---------------------------------------------------------------------------
  // The oracle is the element at its place in the first tile offered while
  // i_pick is high
  logic                 in_ok;
  logic                 in_exact;
  logic                 out_ok;
  logic                 out_none;
  logic [OUT_ELEMS-1:0] out_hit;

  always_comb begin
    in_ok    = 1'b1;
    in_exact = 1'b1;
    out_ok   = 1'b1;
    out_none = 1'b1;
    for (int e = 0; e < IN_ELEMS; e++) begin
      o_in_hit[e] = (state_r == ORACLE_WAIT) && i_pick &&
          (LANES_IN ? is_oracle_lane(in_count_r, e) : is_oracle_row(in_count_r, e));
      if (o_in_hit[e] != (i_in_data[e] == oracle_data_r)) in_ok = 1'b0;
      if (i_in_data[e] != (o_in_hit[e] ? oracle_data_r : ~oracle_data_r)) in_exact = 1'b0;
    end
    for (int e = 0; e < OUT_ELEMS; e++) begin
      out_hit[e] = (state_r == ORACLE_IN) && (out_tile_r == oracle_tile_r) &&
          (LANES_IN ? is_oracle_row(out_count_r, e) : is_oracle_lane(out_count_r, e));
      if (out_hit[e] != (out_data[e] == oracle_data_r)) out_ok = 1'b0;
      if (out_data[e] == oracle_data_r) out_none = 1'b0;
    end
  end

  // rewrite_tile_r is the tile whose writes replace the oracle in its bank
  // once it has left or was flushed, counted as in_tile_r counts
  logic [1:0] rewrite_tile_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ORACLE_WAIT;
      oracle_tile_r  <= '0;
      rewrite_tile_r <= '0;
    end else if (i_flush) begin
      // A beat taken in the flush cycle is dropped with the rest
      if (in_fire && (o_in_hit != '0)) begin
        state_r        <= ORACLE_FLUSHED;
        oracle_tile_r  <= in_tile_r;
        rewrite_tile_r <= {1'b0, in_tile_r[0]};
      end else if (state_r != ORACLE_WAIT) begin
        state_r        <= ORACLE_FLUSHED;
        rewrite_tile_r <= {1'b0, oracle_tile_r[0]};
      end
    end else begin
      if (in_fire && (o_in_hit != '0)) begin
        state_r       <= ORACLE_IN;
        oracle_tile_r <= in_tile_r;
      end
      if (out_fire && (out_hit != '0)) begin
        state_r        <= ORACLE_OUT;
        rewrite_tile_r <= oracle_tile_r + 2'd2;
      end
    end
  end

  assign o_oracle_out = out_fire && (out_hit != '0);

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // Cycles since the consumer was last ready, and cycles the oracle has waited
  // since its tile was complete
  logic [WAIT_W-1:0] ready_gap_r;
  logic [WAIT_W-1:0] wait_r;
  logic              tile_complete;

  assign tile_complete = (state_r == ORACLE_IN) && (in_tile_r != oracle_tile_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_gap_r <= '0;
      wait_r      <= '0;
    end else begin
      ready_gap_r <= i_out_ready ? '0 : ready_gap_r + 1'b1;
      if (!tile_complete || i_flush) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The oracle element enters once at its own place, and every other element
  // differs from it. It must then leave at its own place and nowhere else. The
  // proofs give every other element the complement of the datum, which stands
  // for any other value because the unit never looks at data.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // The macro models track the oracle datum
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_link
    always_comb begin
      m_datum : assume (u_dut.g_bank[b].u_bank.g_64x32.u_macro.u_core.oracle_data == oracle_data_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  localparam int GW = OUT_CNT_W + 2;

  typedef logic [GW-1:0] global_t;

  cplx16_t                 bank_rdata       [NUM_BANKS];
  logic                    bank_held        [NUM_BANKS];
  logic    [          5:0] bank_held_addr   [NUM_BANKS];
  logic    [          1:0] pipe;
  global_t                 out_global;
  global_t                 issue_global;
  global_t                 oracle_global;
  global_t                 oracle_dist;
  logic    [          1:0] issue_tile;
  logic    [          1:0] full_count;
  logic    [          1:0] issue_ahead;
  logic    [          1:0] oracle_ahead;
  logic    [          1:0] out_rewrite_dist;
  logic    [          1:0] rewrite_dist;
  idx_t                    oracle_bank;
  logic    [ IN_CNT_W-1:0] oracle_in_beat;
  logic    [OUT_CNT_W-1:0] oracle_out_beat;
  int                      oracle_elem;
  logic    [OUT_CNT_W-1:0] pend_beat;
  idx_t                    pend_base;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_state
    assign bank_rdata[b]     = u_dut.g_bank[b].u_bank.g_64x32.u_macro.u_core.rdata_r;
    assign bank_held[b]      = u_dut.g_bank[b].u_bank.g_64x32.u_macro.u_core.held_r;
    assign bank_held_addr[b] = u_dut.g_bank[b].u_bank.g_64x32.u_macro.u_core.held_addr_r;
  end

  // Beat places of the oracle on the row port and the lane port
  function automatic logic [TILE_BEAT_W-1:0] row_beat();
    return {oracle_row_r, oracle_col_r[TILE_W-1]};
  endfunction

  function automatic logic [$clog2(LANE_BEATS)-1:0] lane_beat();
    idx_t line;
    idx_t pos;
    line = transpose_r ? oracle_col_r : oracle_row_r;
    pos  = transpose_r ? oracle_row_r : oracle_col_r;
    return {pos, line[TILE_W-1:LANE_W]};
  endfunction

  function automatic int lane_elem();
    idx_t line;
    line = transpose_r ? oracle_col_r : oracle_row_r;
    return int'(line[LANE_W-1:0]);
  endfunction

  always_comb begin
    pipe             = 2'(u_dut.rd_pend_r) + u_dut.skid_count_r;
    out_global       = {out_tile_r, out_count_r};
    issue_global     = out_global + global_t'(pipe);
    issue_tile       = issue_global[GW-1-:2];
    full_count       = in_tile_r - issue_tile;
    issue_ahead      = issue_tile - out_tile_r;
    oracle_ahead     = oracle_tile_r - out_tile_r;
    out_rewrite_dist = rewrite_tile_r - out_tile_r;
    oracle_bank      = oracle_row_r + oracle_col_r;
    if (LANES_IN) begin
      oracle_in_beat  = IN_CNT_W'(lane_beat());
      oracle_out_beat = OUT_CNT_W'(row_beat());
      oracle_elem     = int'(oracle_col_r[2:0]);
    end else begin
      oracle_in_beat  = IN_CNT_W'(row_beat());
      oracle_out_beat = OUT_CNT_W'(lane_beat());
      oracle_elem     = lane_elem();
    end
    oracle_global = {oracle_tile_r, oracle_out_beat};
    oracle_dist   = oracle_global - out_global;
    rewrite_dist  = ((state_r == ORACLE_IN) ? oracle_tile_r + 2'd2 : rewrite_tile_r) - in_tile_r;
    pend_beat     = OUT_CNT_W'(issue_global - global_t'(1));
    if (LANES_IN) begin
      pend_base = idx_t'(pend_beat[TILE_BEAT_W-1:1]) + idx_t'({pend_beat[0], 3'b000});
    end else begin
      pend_base = idx_t'({pend_beat[LINE_SLOT_W-1:0], {LANE_W{1'b0}}}) +
          idx_t'(pend_beat[LINE_SLOT_W+:TILE_W]);
    end
  end

`ifndef SKIP_INVARIANTS
  always_comb begin
    if (i_rst_n) begin
      // Buffer ownership
      a_in_count : assert (in_count_r == u_dut.in_count_r);
      a_wr_buf : assert (u_dut.wr_buf_r == in_tile_r[0]);
      a_rd_ptr : assert ({u_dut.rd_buf_r, u_dut.out_count_r} == issue_global[OUT_CNT_W:0]);
      a_full_count : assert (full_count <= 2'd2);
      a_full :
      assert ((u_dut.full_r[u_dut.rd_buf_r] == (full_count != '0)) &&
          (u_dut.full_r[!u_dut.rd_buf_r] == (full_count == 2'd2)));
      a_read_start : assert ((full_count != '0) || (u_dut.out_count_r == '0));
      a_write_start : assert ((full_count != 2'd2) || (in_count_r == '0));
      a_ahead : assert ((issue_ahead <= 2'd1) && ((3'(full_count) + 3'(issue_ahead)) <= 3'd3));
      a_skid :
      assert ((u_dut.skid_count_r <= 2'd2) && (pipe <= 2'd2) &&
          (u_dut.skid_wr_r == (u_dut.skid_rd_r ^ u_dut.skid_count_r[0])));
      a_pend_base : assert (!u_dut.rd_pend_r || (u_dut.rd_base_r == pend_base));
`ifdef PROGRESS
      // Cycles still needed: the next ready, one ready for every beat up to
      // the oracle, and one for every refill cycle of the skid
      if (tile_complete) begin
        a_budget :
        assert ((oracle_dist <= global_t'(2 * OUT_BEATS + 1)) &&
            (int'(wait_r) + READY_GAP - int'(ready_gap_r) + READY_GAP * (int'(oracle_dist) +
             ((oracle_dist < global_t'(pipe)) ? 0 : 2 - int'(pipe))) <= DRAIN_LIMIT));
      end
`endif

      // Where the oracle is
      if (state_r == ORACLE_WAIT) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          assert (!bank_held[b]);
        end
      end else begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          assert (!bank_held[b] || ((idx_t'(b) == oracle_bank) &&
              (bank_held_addr[b] == {1'b0, oracle_tile_r[0], oracle_row_r})));
        end
      end
      if (state_r == ORACLE_IN) begin
        a_oracle_tile :
        assert ((oracle_ahead <= tiles_ahead) &&
            ((oracle_tile_r != in_tile_r) || (in_count_r > oracle_in_beat)));
        a_oracle_ahead : assert (oracle_dist < global_t'(3 * OUT_BEATS));
        a_oracle_banked : assert ((oracle_dist < global_t'(pipe)) || bank_held[oracle_bank]);
        a_rewrite_in :
        assert (!bank_held[oracle_bank] || (rewrite_dist <= 2'd2) &&
            ((rewrite_dist != '0) || (in_count_r <= oracle_in_beat)));
      end else if (state_r != ORACLE_WAIT) begin
        a_rewrite_buffer : assert (rewrite_tile_r[0] == oracle_tile_r[0]);
        a_rewrite :
        assert (!bank_held[oracle_bank] || ((rewrite_dist <= 2'd1) &&
            ((rewrite_dist != '0) || (in_count_r <= oracle_in_beat))));
        // The reader stays behind the tile that rewrites the word. After a
        // flush the tiles are counted from 0 again.
        if (state_r == ORACLE_OUT) begin
          a_rewrite_out : assert (rewrite_tile_r == oracle_tile_r + 2'd2);
          a_oracle_left :
          assert (!bank_held[oracle_bank] || (oracle_dist >= global_t'(2 * OUT_BEATS)));
          a_rewrite_ahead :
          assert (!bank_held[oracle_bank] || ((out_rewrite_dist <= 2'd2) &&
              (rewrite_dist <= out_rewrite_dist)));
        end else begin
          a_rewrite_flushed :
          assert (!bank_held[oracle_bank] ||
              ((rewrite_tile_r <= 2'd1) && (in_tile_r <= rewrite_tile_r) && (out_tile_r <= in_tile_r)));
        end
      end

      // Read data in flight
      for (int e = 0; e < OUT_ELEMS; e++) begin
        assert (!u_dut.rd_pend_r ||
            (bank_rdata[idx_t'(u_dut.rd_base_r + idx_t'(e))] ==
             (((state_r == ORACLE_IN) && (oracle_dist == global_t'(u_dut.skid_count_r)) &&
               (e == oracle_elem)) ? oracle_data_r : ~oracle_data_r)));
        for (int k = 0; k < 2; k++) begin
          assert ((k >= int'(u_dut.skid_count_r)) ||
              (u_dut.skid_data_r[u_dut.skid_rd_r ^ k[0]][e] ==
               (((state_r == ORACLE_IN) && (oracle_dist == global_t'(k)) && (e == oracle_elem)) ?
                oracle_data_r : ~oracle_data_r)));
        end
      end
    end
  end
`endif

  always_comb begin
    m_reset : assume (i_rst_n == started_r);
    if (i_rst_n) begin
      m_unique : assume (!i_in_valid || in_exact);
`ifdef PROGRESS
      m_ready : assume (ready_gap_r < WAIT_W'(READY_GAP));
      a_progress : assert (wait_r <= WAIT_W'(DRAIN_LIMIT));
`else
      a_oracle : assert (!out_fire || out_ok);
      a_none : assert (!out_fire || (state_r == ORACLE_IN) || out_none);
      a_no_early : assert (!out_fire || (tiles_ahead != '0));
      c_oracle_out : cover (o_oracle_out);
`endif
    end
  end
`else
  m_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> in_ok);
  a_oracle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire |-> out_ok);
  a_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_fire && (state_r != ORACLE_IN) |-> out_none);
  a_no_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire |-> (tiles_ahead != '0));
`endif

endmodule
