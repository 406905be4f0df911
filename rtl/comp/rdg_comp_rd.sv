// =============================================================================
// rdg_comp_rd.sv : accumulator read-ahead client
// =============================================================================

module rdg_comp_rd
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic                   i_start,
    input  logic                   i_flush,
    input  logic                   i_stop,
    input  logic                   i_enable,
    input  logic [ AXI_ADDR_W-1:0] i_base,
    input  logic [BURST_IDX_W-1:0] i_bursts,
    output logic                   o_quiet,
    output logic                   o_done,
    output logic                   o_err,
    output logic [            1:0] o_err_resp,

    // AXI read client
    output logic    o_ar_valid,
    output axi_ax_t o_ar,
    input  logic    i_ar_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r,

    // Accumulator beats in address order
    output logic      o_beat_valid,
    input  logic      i_pop,
    output acc_beat_t o_beat
);

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [BURST_IDX_W-1:0] burst_t;

  logic                    ar_valid_r;
  logic                    active_r;
  logic                    drop_r;
  logic                    err_r;
  burst_t                  issued_r;
  burst_t                  bursts_r;
  addr_t                   addr_r;
  logic   [RBUF_CNT_W-1:0] flight_r;
  logic   [RBUF_CNT_W-1:0] held;
  logic                    issue;
  logic                    r_err;
  logic                    fifo_empty;
  logic                    fifo_full;
  logic                    fifo_clear;
  logic                    push;

  // ---------------------------------------------------------------------------
  // Burst issue
  // ---------------------------------------------------------------------------
  // A burst goes out only when the buffer has room for all of its beats,
  // counting those still in flight, because read data has no ready.
  assign issue = active_r && !i_flush && !i_stop && !err_r && !r_err && (issued_r != bursts_r) &&
                 ((flight_r + held) <= RBUF_CNT_W'(RBUF_DEPTH - BURST_BEATS)) &&
                 (!ar_valid_r || i_ar_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (issue) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r <= 1'b0;
      issued_r <= '0;
      bursts_r <= '0;
      addr_r   <= '0;
    end else if (i_start) begin
      active_r <= i_enable;
      issued_r <= '0;
      bursts_r <= i_enable ? i_bursts : '0;
      addr_r   <= i_base;
    end else if (issue) begin
      issued_r <= issued_r + 1'b1;
      addr_r   <= addr_r + addr_t'(BURST_BYTES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_ar.id   <= RD_ID_COMP;
      o_ar.addr <= addr_r;
      o_ar.len  <= AXI_LEN_W'(BURST_BEATS - 1);
    end
  end

  assign o_ar_valid = ar_valid_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  assign r_err = i_r_valid && (i_r.resp != AXI_RESP_OKAY);
  assign push = i_r_valid && !drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + (issue ? RBUF_CNT_W'(BURST_BEATS) : '0) - RBUF_CNT_W'(i_r_valid);
    end
  end

  // Beats of bursts that were in flight at a flush are dropped on arrival
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else if (i_flush) begin
      drop_r <= 1'b1;
    end else if (i_start) begin
      drop_r <= 1'b0;
    end
  end

  // The buffer's synchronous reset doubles as its flush
  assign fifo_clear = !i_rst_n || i_flush;

  rdg_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RBUF_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(!fifo_clear),
      .i_push (push),
      .i_wdata(i_r.data),
      .o_full (fifo_full),
      .i_pop  (i_pop),
      .o_rdata(o_beat),
      .o_empty(fifo_empty),
      .o_count(held)
  );

  assign o_beat_valid = !fifo_empty;

  // ---------------------------------------------------------------------------
  // Errors and completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r      <= 1'b0;
      o_err      <= 1'b0;
      o_err_resp <= AXI_RESP_OKAY;
    end else begin
      o_err <= r_err && !err_r && !drop_r;
      if (r_err && !err_r && !drop_r) begin
        o_err_resp <= i_r.resp;
      end
      if (i_start) begin
        err_r <= 1'b0;
      end else if (r_err) begin
        err_r <= 1'b1;
      end
    end
  end

  assign o_quiet = !ar_valid_r && (flight_r == '0);
  assign o_done  = o_quiet && (issued_r == bursts_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_quiet)
  else $error("%m: pass started with reads outstanding");

  a_base_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start && i_enable) |-> (i_base[BURST_SHIFT-1:0] == '0))
  else $error("%m: accumulator base %h not burst aligned", i_base);

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("%m: AR withdrawn or changed before it was taken");

  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> (13'(o_ar.addr[11:0]) + 13'(BURST_BYTES) <= 13'h1000))
  else $error("%m: AR burst crosses 4 KiB");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (flight_r != '0) && (i_r.id == RD_ID_COMP))
  else $error("%m: read data with no burst outstanding");

  logic [WORD_W-1:0] r_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_beat_r <= '0;
    end else if (i_r_valid) begin
      r_beat_r <= r_beat_r + 1'b1;
    end
  end

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (i_r.last == (r_beat_r == '1)))
  else $error("%m: RLAST not on the sixteenth beat");

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full)
  else $error("%m: read data arrived with the buffer full");

  a_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flight_r + held) <= RBUF_CNT_W'(RBUF_DEPTH))
  else $error("%m: more beats reserved than the buffer holds");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_beat_valid)
  else $error("%m: pop of an empty read buffer");
`endif

endmodule
