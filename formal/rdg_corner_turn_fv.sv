// =============================================================================
// rdg_corner_turn_fv.sv : oracle harness for the corner turn
// =============================================================================

module rdg_corner_turn_fv
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
#(
    parameter  int NUM_LANES = 4,
    parameter  bit LANES_IN  = 1'b0,
    localparam int IN_ELEMS  = LANES_IN ? NUM_LANES : BEAT_ELEMS,
    localparam int OUT_ELEMS = LANES_IN ? BEAT_ELEMS : NUM_LANES
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_in_valid,
    input  cplx16_t [IN_ELEMS-1:0] i_in_data,
    input  logic                   i_out_ready,
    input  logic                   i_transpose,
    input  logic    [         1:0] i_oracle_tile,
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

  typedef logic [TILE_W-1:0] idx_t;

  // ---------------------------------------------------------------------------
  // Oracle, fixed in reset
  // ---------------------------------------------------------------------------
  // The units never look at data, so the proofs use a fixed marker as the
  // oracle data, the value that the proof RAM model tracks
  localparam logic [ELEM_W-1:0] ORACLE_MARK = ELEM_W'({(ELEM_W + 31) / 32{32'hC0DE_5EED}});

  // ---------------------------------------------------------------------------
  // Oracle capture
  // ---------------------------------------------------------------------------
  logic          transpose_r;
  logic    [1:0] oracle_tile_r;
  idx_t          oracle_row_r;
  idx_t          oracle_col_r;
  cplx16_t       oracle_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transpose_r   <= i_transpose;
      oracle_tile_r <= i_oracle_tile;
      oracle_row_r  <= i_oracle_row;
      oracle_col_r  <= i_oracle_col;
`ifdef FORMAL
      oracle_data_r <= ORACLE_MARK;
`else
      oracle_data_r <= i_oracle_data;
`endif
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
      .i_flush    (1'b0),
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
  logic [          1:0] in_tile_r;
  logic [ IN_CNT_W-1:0] in_count_r;
  logic [          1:0] out_tile_r;
  logic [OUT_CNT_W-1:0] out_count_r;
  logic                 in_fire;
  logic                 out_fire;

  assign in_fire  = i_in_valid && in_ready;
  assign out_fire = out_valid && i_out_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tile_r   <= '0;
      in_count_r  <= '0;
      out_tile_r  <= '0;
      out_count_r <= '0;
    end else begin
      if (in_fire) begin
        in_count_r <= in_count_r + 1'b1;
        if (in_count_r == IN_CNT_W'(IN_BEATS - 1) && in_tile_r != 2'd3) begin
          in_tile_r <= in_tile_r + 1'b1;
        end
      end
      if (out_fire) begin
        out_count_r <= out_count_r + 1'b1;
        if (out_count_r == OUT_CNT_W'(OUT_BEATS - 1) && out_tile_r != 2'd3) begin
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

  logic                 in_ok;
  logic                 in_exact;
  logic                 out_ok;
  logic [OUT_ELEMS-1:0] out_hit;

  always_comb begin
    in_ok    = 1'b1;
    in_exact = 1'b1;
    out_ok   = 1'b1;
    for (int e = 0; e < IN_ELEMS; e++) begin
      o_in_hit[e] = (in_tile_r == oracle_tile_r) &&
          (LANES_IN ? is_oracle_lane(in_count_r, e) : is_oracle_row(in_count_r, e));
      if (o_in_hit[e] != (i_in_data[e] == oracle_data_r)) in_ok = 1'b0;
      if (i_in_data[e] != (o_in_hit[e] ? oracle_data_r : ~oracle_data_r)) in_exact = 1'b0;
    end
    for (int e = 0; e < OUT_ELEMS; e++) begin
      out_hit[e] = (out_tile_r == oracle_tile_r) &&
          (LANES_IN ? is_oracle_row(out_count_r, e) : is_oracle_lane(out_count_r, e));
      if (out_hit[e] != (out_data[e] == oracle_data_r)) out_ok = 1'b0;
    end
  end

  assign o_oracle_out = out_fire && (out_hit != '0);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The oracle element enters once at its own place, and every other element
  // differs from it. It must then leave at its own place and nowhere else.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset :
  assume property (@(posedge i_clk) i_rst_n == started_r);
  m_unique :
  assume property (@(posedge i_clk) !i_rst_n || !i_in_valid || in_exact);
  m_tile :
  assume property (@(posedge i_clk) !i_rst_n || (oracle_tile_r != 2'd3));
  // The input never stalls in the proof, to keep the depth in reach. Input
  // stalls are exercised by the simulation of the same properties.
  m_no_stall :
  assume property (@(posedge i_clk) !i_rst_n || i_in_valid);
  a_oracle :
  assert property (@(posedge i_clk) !i_rst_n || !out_fire || out_ok);
  a_no_early :
  assert property (@(posedge i_clk) !i_rst_n || !out_fire || (out_tile_r <= in_tile_r));
`else
  m_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> in_ok);
  m_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oracle_tile_r != 2'd3);
  a_oracle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire |-> out_ok);
  a_no_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire |-> (out_tile_r <= in_tile_r));
`endif

endmodule
