// =============================================================================
// rdg_img_out.sv : per-angle complex image writer without compounding
// =============================================================================

module rdg_img_out
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic       i_start,
    input  logic       i_flush,
    input  logic       i_stop,
    output logic       o_done,
    output logic       o_idle,
    output logic       o_err,
    output logic [1:0] o_err_resp,

    // Job configuration, stable from i_start to o_done
    input logic                  i_cplx_en,
    input logic [AXI_ADDR_W-1:0] i_cplx_base,
    input logic [     LEN_W-1:0] i_rows,

    // Pass-4 rows from the FFT engine
    input  logic                                  i_valid,
    output logic                                  o_ready,
    input  cplx16_t [              NUM_LANES-1:0] i_data,
    input  logic    [rdg_engine_pkg::STRIP_W-1:0] i_strip,
    input  logic    [                 LINE_W-1:0] i_line,
    input  logic    [                  POS_W-1:0] i_pos,
    input  logic                                  i_last,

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

  typedef logic [UNIT_SLOTS_W-1:0] unit_t;

  // ===========================================================================
  // Pass state
  // ===========================================================================
  comp_state_e                  state_r;
  comp_state_e                  state_nxt;
  unit_t                        unit_slots_r;
  logic                         err_seen_r;
  logic                         stop_r;
  logic                         stop;
  logic                         wr_quiet;
  logic                         wr_done;
  logic                         wr_err;
  logic                         quads_done;
  logic                         pixels_valid_r;
  logic                         finish;
  logic        [QUAD_CNT_W-1:0] quads;

  assign stop   = stop_r || err_seen_r || wr_err;
  assign quads  = QUAD_CNT_W'(i_rows) << (COL_W - QUAD_ROWS_W);
  assign finish = (state_r == COMP_RUN) && quads_done && !pixels_valid_r && wr_done && !err_seen_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      COMP_IDLE: begin
        if (i_flush) begin
          state_nxt = COMP_FLUSH;
        end else if (i_start) begin
          state_nxt = COMP_RUN;
        end
      end
      COMP_RUN: begin
        if (i_flush) begin
          state_nxt = COMP_FLUSH;
        end else if (finish) begin
          state_nxt = COMP_IDLE;
        end
      end
      COMP_FLUSH: begin
        if (!i_flush && wr_quiet) begin
          state_nxt = COMP_IDLE;
        end
      end
      default: state_nxt = COMP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r       <= 1'b0;
      state_r      <= COMP_IDLE;
      o_done       <= 1'b0;
      err_seen_r   <= 1'b0;
      unit_slots_r <= '0;
    end else begin
      stop_r  <= i_stop;
      state_r <= state_nxt;
      o_done  <= finish && !i_flush;
      if (i_start) begin
        err_seen_r   <= 1'b0;
        unit_slots_r <= i_cplx_en ? unit_t'(CPLX_SLOTS) : '0;
      end else if (wr_err) begin
        err_seen_r <= 1'b1;
      end
    end
  end

  assign o_idle = (state_r == COMP_IDLE);
  assign o_err  = wr_err && !err_seen_r;

  // ===========================================================================
  // Input rows
  // ===========================================================================
  logic                        quad_valid;
  logic                        quad_ready;
  quad_t                       quad;
  logic  [          COL_W-1:0] quad_col;
  logic                        quad_fire;
  logic                        unit_start;
  logic  [IBUF_SLOT_CNT_W-1:0] slots_free;
  quad_t                       pixels_r;

  assign unit_start = (quad_col == '0);
  assign quad_ready = (state_r == COMP_RUN) && !stop &&
                      (!unit_start || (slots_free >= IBUF_SLOT_CNT_W'(unit_slots_r)));
  assign quad_fire = quad_valid && quad_ready;

  rdg_comp_quad #(
      .NUM_LANES(NUM_LANES)
  ) u_quad (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_flush     (i_flush),
      .i_enable    ((state_r == COMP_RUN) && !stop),
      .i_quads     (quads),
      .i_valid     (i_valid),
      .o_ready     (o_ready),
      .i_data      (i_data),
      .i_strip     (i_strip),
      .i_line      (i_line),
      .i_pos       (i_pos),
      .i_last      (i_last),
      .o_quad_valid(quad_valid),
      .i_quad_ready(quad_ready),
      .o_quad      (quad),
      .o_col       (quad_col),
      .o_done      (quads_done)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pixels_valid_r <= 1'b0;
    end else begin
      pixels_valid_r <= quad_fire && (unit_slots_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (quad_fire) begin
      pixels_r <= quad;
    end
  end

  // ===========================================================================
  // Image buffer and writes
  // ===========================================================================
  logic                    pack_wr_en;
  logic  [IBUF_ADDR_W-1:0] pack_wr_addr;
  logic  [ AXI_DATA_W-1:0] pack_wr_data;
  logic                    pack_complete;
  unit_t                   pack_complete_slots;

  rdg_comp_pack u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_flush         (i_flush),
      .i_cplx_en       (i_cplx_en),
      .i_bmode_en      (1'b0),
      .i_cplx_valid    (pixels_valid_r),
      .i_cplx          (pixels_r),
      .i_bmode_valid   (1'b0),
      .i_bmode         ('0),
      .o_wr_en         (pack_wr_en),
      .o_wr_addr       (pack_wr_addr),
      .o_wr_data       (pack_wr_data),
      .o_complete      (pack_complete),
      .o_complete_slots(pack_complete_slots)
  );

  rdg_comp_wr u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_flush         (i_flush),
      .i_stop          (stop),
      .i_mode          (i_cplx_en ? WR_IMAGE : WR_NONE),
      .i_cplx_en       (i_cplx_en),
      .i_bmode_en      (1'b0),
      .i_accum_base    ('0),
      .i_cplx_base     (i_cplx_base),
      .i_bmode_base    ('0),
      .i_rows          (i_rows),
      .o_quiet         (wr_quiet),
      .o_done          (wr_done),
      .o_err           (wr_err),
      .o_err_resp      (o_err_resp),
      .o_free          (slots_free),
      .i_alloc         (quad_fire && unit_start && (unit_slots_r != '0)),
      .i_alloc_slots   (unit_slots_r),
      .i_wr_en         (pack_wr_en),
      .i_wr_addr       (pack_wr_addr),
      .i_wr_data       (pack_wr_data),
      .i_complete      (pack_complete),
      .i_complete_slots(pack_complete_slots),
      .o_aw_valid      (o_aw_valid),
      .o_aw            (o_aw),
      .i_aw_ready      (i_aw_ready),
      .o_w_valid       (o_w_valid),
      .o_w             (o_w),
      .i_w_ready       (i_w_ready),
      .i_b_valid       (i_b_valid),
      .i_b             (i_b)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == COMP_IDLE))
  else $error("%m: start while a pass runs");

  a_config_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == COMP_RUN) |-> $stable(
      {i_cplx_en, i_cplx_base, i_rows}
  ))
  else $error("%m: configuration changed during the pass");

  a_done_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> wr_quiet && !pixels_valid_r)
  else $error("%m: pass done with traffic outstanding");
`endif

endmodule
