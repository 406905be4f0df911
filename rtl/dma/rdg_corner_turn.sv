// =============================================================================
// rdg_corner_turn.sv : double-buffered 16 x 16 tile corner turn
// =============================================================================

module rdg_corner_turn
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
#(
    parameter  int NUM_LANES = 4,
    parameter  bit LANES_IN  = 1'b0,
    localparam int IN_ELEMS  = LANES_IN ? NUM_LANES : BEAT_ELEMS,
    localparam int OUT_ELEMS = LANES_IN ? BEAT_ELEMS : NUM_LANES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_transpose,
    input  logic                    i_in_valid,
    output logic                    o_in_ready,
    input  cplx16_t [ IN_ELEMS-1:0] i_in_data,
    output logic                    o_out_valid,
    input  logic                    i_out_ready,
    output cplx16_t [OUT_ELEMS-1:0] o_out_data,
    output logic                    o_empty
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int SLOTS = TILE_DIM / NUM_LANES;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int LINE_SLOT_W = $clog2(SLOTS);
  localparam int LANE_BEATS = TILE_DIM * SLOTS;
  localparam int IN_BEATS = LANES_IN ? LANE_BEATS : TILE_BEATS;
  localparam int OUT_BEATS = LANES_IN ? TILE_BEATS : LANE_BEATS;
  localparam int IN_CNT_W = $clog2(IN_BEATS);
  localparam int OUT_CNT_W = $clog2(OUT_BEATS);
  localparam int SKID_DEPTH = 2;
  localparam int BANK_MACRO_DEPTH = 64;
  localparam int BANK_MACRO_AW = $clog2(BANK_MACRO_DEPTH);

  typedef logic [TILE_W-1:0] idx_t;

  // Bank b holds element (r, q) of a tile when b = (r + q) mod 16, at row r.
  // A tile row and a run of lanes along either axis then fall in distinct banks.
  typedef struct packed {
    idx_t base;
    idx_t pos;
    logic [LINE_SLOT_W-1:0] slot;
    idx_t row;
  } coord_t;

  function automatic coord_t lane_coord(input logic [$clog2(LANE_BEATS)-1:0] count);
    coord_t c;
    c.slot = count[LINE_SLOT_W-1:0];
    c.pos  = count[LINE_SLOT_W+:TILE_W];
    c.row  = '0;
    c.base = idx_t'({c.slot, {LANE_W{1'b0}}}) + c.pos;
    return c;
  endfunction

  function automatic coord_t row_coord(input logic [TILE_BEAT_W-1:0] count);
    coord_t c;
    c.slot = '0;
    c.pos  = '0;
    c.row  = count[TILE_BEAT_W-1:1];
    c.base = c.row + idx_t'({count[0], {($clog2(BEAT_ELEMS)) {1'b0}}});
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  logic [          1:0] full_r;
  logic [          1:0] full_nxt;
  logic                 wr_buf_r;
  logic                 rd_buf_r;
  logic [ IN_CNT_W-1:0] in_count_r;
  logic [OUT_CNT_W-1:0] out_count_r;
  logic                 in_fire;
  logic                 in_tile_end;
  logic                 rd_issue;
  logic                 out_tile_end;

  assign o_in_ready   = i_rst_n && !full_r[wr_buf_r];
  assign in_fire      = i_in_valid && o_in_ready;
  assign in_tile_end  = in_fire && (in_count_r == IN_CNT_W'(IN_BEATS - 1));
  assign out_tile_end = rd_issue && (out_count_r == OUT_CNT_W'(OUT_BEATS - 1));

  always_comb begin
    full_nxt = full_r;
    if (in_tile_end) begin
      full_nxt[wr_buf_r] = 1'b1;
    end
    if (out_tile_end) begin
      full_nxt[rd_buf_r] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      full_r      <= '0;
      wr_buf_r    <= 1'b0;
      rd_buf_r    <= 1'b0;
      in_count_r  <= '0;
      out_count_r <= '0;
    end else begin
      full_r <= full_nxt;
      if (in_fire) begin
        in_count_r <= in_count_r + 1'b1;
      end
      if (in_tile_end) begin
        wr_buf_r <= !wr_buf_r;
      end
      if (rd_issue) begin
        out_count_r <= out_count_r + 1'b1;
      end
      if (out_tile_end) begin
        rd_buf_r <= !rd_buf_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coordinates of the current beats
  // ---------------------------------------------------------------------------
  // Each side reads only the fields of its own addressing
  /* verilator lint_off UNUSEDSIGNAL */
  coord_t in_c;
  coord_t out_c;
  /* verilator lint_on UNUSEDSIGNAL */

  if (LANES_IN) begin : g_lanes_in
    assign in_c  = lane_coord(in_count_r);
    assign out_c = row_coord(out_count_r);
  end else begin : g_rows_in
    assign in_c  = row_coord(in_count_r);
    assign out_c = lane_coord(out_count_r);
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic    [NUM_BANKS-1:0] bank_wr_en;
  logic    [NUM_BANKS-1:0] bank_rd_en;
  logic    [  BANK_AW-1:0] bank_wr_addr[NUM_BANKS];
  logic    [  BANK_AW-1:0] bank_rd_addr[NUM_BANKS];
  cplx16_t                 bank_wdata  [NUM_BANKS];
  cplx16_t                 bank_rdata  [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    idx_t in_offset;
    idx_t out_offset;
    idx_t in_row;
    idx_t out_row;

    assign in_offset  = idx_t'(b) - in_c.base;
    assign out_offset = idx_t'(b) - out_c.base;

    // Lane side: lane l sits at (line, pos) or (pos, line), line = slot * NUM_LANES + l
    if (LANES_IN) begin : g_map
      assign in_row = i_transpose ? in_c.pos : idx_t'({in_c.slot, in_offset[LANE_W-1:0]});
      assign out_row = out_c.row;
      assign bank_wr_en[b] = in_fire && (in_offset < idx_t'(NUM_LANES));
      assign bank_rd_en[b] = rd_issue && (out_offset < idx_t'(BEAT_ELEMS));
      assign bank_wdata[b] = i_in_data[in_offset[LANE_W-1:0]];
    end else begin : g_map
      assign in_row = in_c.row;
      assign out_row = i_transpose ? out_c.pos : idx_t'({out_c.slot, out_offset[LANE_W-1:0]});
      assign bank_wr_en[b] = in_fire && (in_offset < idx_t'(BEAT_ELEMS));
      assign bank_rd_en[b] = rd_issue && (out_offset < idx_t'(NUM_LANES));
      assign bank_wdata[b] = i_in_data[in_offset[$clog2(BEAT_ELEMS)-1:0]];
    end

    assign bank_wr_addr[b] = {wr_buf_r, in_row};
    assign bank_rd_addr[b] = {rd_buf_r, out_row};

    // A bank is one 64 x 32 macro, which is smaller than its 1 kbit in
    // flip-flops; the upper half of the macro is not used. The macro is
    // placed without the wrapper's write holding, because a bank never
    // reads and writes one word in the same cycle (a_no_write_read_clash).
    rdg_ram_2p_macro #(
        .MACRO_WIDTH(ELEM_W),
        .MACRO_DEPTH(BANK_MACRO_DEPTH)
    ) u_bank (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(BANK_MACRO_AW'(bank_wr_addr[b])),
        .i_wdata  (bank_wdata[b]),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr(BANK_MACRO_AW'(bank_rd_addr[b])),
        .o_rdata  (bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read issue and output skid
  // ---------------------------------------------------------------------------
  logic                    rd_pend_r;
  idx_t                    rd_base_r;
  cplx16_t [OUT_ELEMS-1:0] rd_elems;
  cplx16_t [OUT_ELEMS-1:0] skid_data_r  [SKID_DEPTH];
  logic                    skid_wr_r;
  logic                    skid_rd_r;
  logic    [          1:0] skid_count_r;
  logic    [          1:0] occupancy;
  logic                    out_fire;

  // One skid entry is reserved for every read in flight, so the issue looks
  // at this cycle's pop to keep one beat per cycle with two entries.
  assign out_fire  = o_out_valid && i_out_ready;
  assign occupancy = skid_count_r + 2'(rd_pend_r);
  assign rd_issue  = i_rst_n && full_r[rd_buf_r] && (occupancy <= 2'(1) + 2'(out_fire));

  always_comb begin
    for (int e = 0; e < OUT_ELEMS; e++) begin
      rd_elems[e] = bank_rdata[idx_t'(rd_base_r+idx_t'(e))];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_pend_r    <= 1'b0;
      skid_wr_r    <= 1'b0;
      skid_rd_r    <= 1'b0;
      skid_count_r <= '0;
    end else begin
      rd_pend_r <= rd_issue;
      if (rd_pend_r) begin
        skid_wr_r <= !skid_wr_r;
      end
      if (out_fire) begin
        skid_rd_r <= !skid_rd_r;
      end
      skid_count_r <= skid_count_r + 2'(rd_pend_r) - 2'(out_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_base_r <= out_c.base;
    end
    if (rd_pend_r) begin
      skid_data_r[skid_wr_r] <= rd_elems;
    end
  end

  assign o_out_valid = (skid_count_r != '0);
  assign o_out_data  = skid_data_r[skid_rd_r];
  assign o_empty     = (full_r == '0) && (in_count_r == '0) && !rd_pend_r && (skid_count_r == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (!(NUM_LANES == 2 || NUM_LANES == 4)) begin : g_lanes_check
    $error("rdg_corner_turn: NUM_LANES must be 2 or 4");
  end

  // Writer and reader never own the same buffer
  a_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (in_fire && rd_issue) |-> (wr_buf_r != rd_buf_r));

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      in_fire |-> !full_r[wr_buf_r]);

  a_read_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rd_issue |-> full_r[rd_buf_r]);

  // A buffer is filled from its first beat before the other one is started
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (in_count_r != '0) |-> !full_r[wr_buf_r]);

  a_skid_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) occupancy <= 2'(SKID_DEPTH));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_out_valid && !i_out_ready && !i_flush) |=> (o_out_valid && $stable(
      o_out_data
  )));

  a_no_write_read_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (in_fire && rd_issue) |-> (bank_wr_addr[0][BANK_AW-1] != bank_rd_addr[0][BANK_AW-1]));

  // Oracle element of each tile
  // Each tile draws one place at random and keeps the element written there.
  // The element must leave exactly once, at its place in the other addressing,
  // and nothing else may leave there. Records are kept for four tiles, so a
  // tile that starts while the last beats of the one before it are still in
  // the skid does not overwrite its record. The proofs in formal/ check the
  // same with a free place and datum.
  typedef struct packed {
    idx_t    row;
    idx_t    col;
    logic    transpose;
    logic    seen;
    cplx16_t data;
  } oracle_t;

  localparam int LANE_CNT_W = $clog2(LANE_BEATS);

  oracle_t                 oracle_r          [4];
  oracle_t                 oracle_in_place;
  idx_t                    draw_row_r;
  idx_t                    draw_col_r;
  logic    [          1:0] oracle_in_tile_r;
  logic    [          1:0] oracle_out_tile_r;
  logic    [OUT_CNT_W-1:0] oracle_beat_r;
  int                      oracle_hits_r;
  int                      ready_wait_r;
  logic    [ IN_ELEMS-1:0] oracle_in;
  logic    [OUT_ELEMS-1:0] oracle_out;
  logic                    oracle_match;

  // Each place test reads only the fields and element index bits it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic at_row_place(input logic [TILE_BEAT_W-1:0] count, input int e,
                                        input oracle_t oracle);
    return (idx_t'(count[TILE_BEAT_W-1:1]) == oracle.row) &&
        (idx_t'({count[0], 3'b000}) + idx_t'(e) == oracle.col);
  endfunction

  function automatic logic at_lane_place(input logic [LANE_CNT_W-1:0] count, input int e,
                                         input oracle_t oracle);
    idx_t line;
    idx_t pos;
    line = idx_t'({count[LINE_SLOT_W-1:0], {LANE_W{1'b0}}}) + idx_t'(e);
    pos  = count[LINE_SLOT_W+:TILE_W];
    return oracle.transpose ? (pos == oracle.row) && (line == oracle.col) :
        (line == oracle.row) && (pos == oracle.col);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int oracle_first(input logic [IN_ELEMS-1:0] hits);
    for (int e = IN_ELEMS - 1; e >= 0; e--) begin
      if (hits[e]) oracle_first = e;
    end
  endfunction

  // A new tile takes the place drawn in the cycle of its first beat
  always_comb begin
    oracle_in_place = oracle_r[oracle_in_tile_r];
    if (in_count_r == '0) begin
      oracle_in_place.row       = draw_row_r;
      oracle_in_place.col       = draw_col_r;
      oracle_in_place.transpose = i_transpose;
      oracle_in_place.seen      = 1'b0;
    end
  end

  always_comb begin
    oracle_match = 1'b1;
    for (int e = 0; e < IN_ELEMS; e++) begin
      oracle_in[e] = LANES_IN ? at_lane_place(LANE_CNT_W'(in_count_r), e, oracle_in_place) :
          at_row_place(TILE_BEAT_W'(in_count_r), e, oracle_in_place);
    end
    for (int e = 0; e < OUT_ELEMS; e++) begin
      oracle_out[e] = LANES_IN ?
          at_row_place(TILE_BEAT_W'(oracle_beat_r), e, oracle_r[oracle_out_tile_r]) :
          at_lane_place(LANE_CNT_W'(oracle_beat_r), e, oracle_r[oracle_out_tile_r]);
      if (oracle_out[e] && (o_out_data[e] != oracle_r[oracle_out_tile_r].data)) begin
        oracle_match = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    draw_row_r <= idx_t'($urandom());
    draw_col_r <= idx_t'($urandom());
    if (!i_rst_n || i_flush) begin
      oracle_in_tile_r  <= '0;
      oracle_out_tile_r <= '0;
      oracle_beat_r     <= '0;
      oracle_hits_r     <= 0;
      ready_wait_r      <= 0;
    end else begin
      if (in_fire) begin
        oracle_r[oracle_in_tile_r] <= oracle_in_place;
        if (oracle_in != '0) begin
          oracle_r[oracle_in_tile_r].seen <= 1'b1;
          oracle_r[oracle_in_tile_r].data <= i_in_data[oracle_first(oracle_in)];
        end
      end
      if (in_tile_end) begin
        oracle_in_tile_r <= oracle_in_tile_r + 1'b1;
      end
      if (out_fire) begin
        oracle_beat_r <= oracle_beat_r + 1'b1;
        oracle_hits_r <= oracle_hits_r + ((oracle_out != '0) ? 1 : 0);
        if (oracle_beat_r == OUT_CNT_W'(OUT_BEATS - 1)) begin
          oracle_out_tile_r <= oracle_out_tile_r + 1'b1;
          oracle_hits_r     <= 0;
        end
      end
      // Consumer-ready cycles spent on the tile being read out since it was
      // complete
      if ((out_fire && (oracle_beat_r == OUT_CNT_W'(OUT_BEATS - 1))) ||
          ((oracle_in_tile_r == oracle_out_tile_r) && (oracle_beat_r == '0))) begin
        ready_wait_r <= 0;
      end else if (i_out_ready) begin
        ready_wait_r <= ready_wait_r + 1;
      end
    end
  end

  a_oracle_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      out_fire && (oracle_out != '0) |-> oracle_r[oracle_out_tile_r].seen && oracle_match)
  else $error("%m: oracle element of the tile is missing or misplaced");

  a_oracle_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      out_fire && (oracle_beat_r == OUT_CNT_W'(OUT_BEATS - 1)) |->
      (oracle_hits_r + ((oracle_out != '0) ? 1 : 0) == 1))
  else $error("%m: oracle place of the tile left %0d times", oracle_hits_r);

  // A complete tile leaves at one beat for each cycle the consumer is ready,
  // after at most one earlier tile
  a_oracle_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) ready_wait_r <= OUT_BEATS + 4)
  else $error("%m: tile waited %0d ready cycles", ready_wait_r);
`endif

endmodule
