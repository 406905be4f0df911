// =============================================================================
// rdg_axi_wr.sv : write arbitration, guard, W order and B routing
// =============================================================================

module rdg_axi_wr
  import rdg_pkg::*;
  import rdg_axi_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Clients
    input  logic       [NUM_WCLIENTS-1:0] i_aw_valid,
    input  axi_ax_t                       i_aw          [NUM_WCLIENTS],
    output logic       [NUM_WCLIENTS-1:0] o_aw_ready,
    input  logic       [NUM_WCLIENTS-1:0] i_w_valid,
    input  axi_w_t                        i_w           [NUM_WCLIENTS],
    output logic       [NUM_WCLIENTS-1:0] o_w_ready,
    output logic       [NUM_WCLIENTS-1:0] o_b_valid,
    output axi_b_t                        o_b           [NUM_WCLIENTS],
    input  guard_win_t                    i_guard       [NUM_WCLIENTS][GUARD_WINS],
    output logic                          o_guard_fault,
    output wclient_e                      o_guard_client,
    // AXI
    output logic       [    AXI_ID_W-1:0] o_axi_awid,
    output logic       [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic       [   AXI_LEN_W-1:0] o_axi_awlen,
    output logic       [             2:0] o_axi_awsize,
    output logic       [             1:0] o_axi_awburst,
    output logic                          o_axi_awvalid,
    input  logic                          i_axi_awready,
    output logic       [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic       [  AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                          o_axi_wlast,
    output logic                          o_axi_wvalid,
    input  logic                          i_axi_wready,
    input  logic       [    AXI_ID_W-1:0] i_axi_bid,
    input  logic       [             1:0] i_axi_bresp,
    input  logic                          i_axi_bvalid,
    output logic                          o_axi_bready
);

  typedef logic [WCLIENT_W-1:0] client_t;
  typedef logic [OUT_W-1:0] out_count_t;

  // Queue occupancies are not needed, the full flags hold requests back
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(AW_QUEUE+1)-1:0] awq_count;
  logic       [ $clog2(W_QUEUE+1)-1:0] wq_count;
  logic       [      PEND_COUNT_W-1:0] pend_count   [NUM_WCLIENTS];
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Request arbitration
  // ---------------------------------------------------------------------------
  logic       [      NUM_WCLIENTS-1:0] fault_hold_r;
  logic       [      NUM_WCLIENTS-1:0] staged;
  logic       [      NUM_WCLIENTS-1:0] budget_ok;
  logic       [      NUM_WCLIENTS-1:0] pend_full;
  logic       [      NUM_WCLIENTS-1:0] eligible;
  logic                                any_eligible;
  client_t                             grant;
  // The AXI ID is fixed per client, so the client's own ID field is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  axi_ax_t                             grant_aw;
  /* verilator lint_on UNUSEDSIGNAL */
  out_count_t                          wr_out_r;
  logic                                aw_fire;

  // A request waits one cycle in the guard stage, with the windows of its
  // client, and one more in the check stage, with the verdict. A client with
  // a request in either is not eligible, so a guard fault holds off its next
  // burst in time.
  logic                                req_valid_r;
  client_t                             req_client_r;
  logic       [        AXI_ADDR_W-1:0] req_addr_r;
  logic       [         AXI_LEN_W-1:0] req_len_r;
  logic       [        PAGE_OFS_W-1:0] req_last_r;
  logic                                req_cross_r;
  guard_win_t                          req_guard_r  [  GUARD_WINS];
  logic                                chk_valid_r;
  client_t                             chk_client_r;

  always_comb begin
    staged = '0;
    if (req_valid_r) begin
      staged[req_client_r] = 1'b1;
    end
    if (chk_valid_r) begin
      staged[chk_client_r] = 1'b1;
    end
  end

  // The last ACQ_RESERVE bursts of the budget go only to the writer, so a
  // group of its bursts never waits for responses to engine traffic
  always_comb begin
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      if (c == int'(WCLIENT_ACQ)) begin
        budget_ok[c] = (wr_out_r < out_count_t'(MAX_OUTSTANDING));
      end else begin
        budget_ok[c] = (wr_out_r < out_count_t'(MAX_OUTSTANDING - ACQ_RESERVE));
      end
    end
  end

  // Reset gates only the handshake, which keeps i_rst_n off the grant mux
  // and the page compare behind it
  assign eligible = i_aw_valid & ~fault_hold_r & ~staged & ~pend_full & budget_ok;
  assign any_eligible = (eligible != '0);
  assign aw_fire = any_eligible && i_rst_n;

  // Fixed priority, client 0 first
  always_comb begin
    grant = '0;
    for (int c = NUM_WCLIENTS - 1; c >= 0; c--) begin
      if (eligible[c]) begin
        grant = client_t'(c);
      end
    end
    grant_aw = i_aw[grant];
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      o_aw_ready[c] = aw_fire && (grant == client_t'(c));
    end
  end

  // Last byte of the burst within its page, and whether the burst leaves it
  logic [PAGE_OFS_W:0] grant_last;

  assign grant_last = (PAGE_OFS_W + 1)'(grant_aw.addr[PAGE_OFS_W-1:0]) +
                      (PAGE_OFS_W + 1)'({grant_aw.len, {BEAT_SHIFT{1'b1}}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r  <= 1'b0;
      req_client_r <= '0;
    end else begin
      req_valid_r <= aw_fire;
      if (aw_fire) begin
        req_client_r <= grant;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      req_addr_r  <= grant_aw.addr;
      req_len_r   <= grant_aw.len;
      req_last_r  <= grant_last[PAGE_OFS_W-1:0];
      req_cross_r <= grant_last[PAGE_OFS_W];
      req_guard_r <= i_guard[grant];
    end
  end

  // ---------------------------------------------------------------------------
  // Write guard
  // ---------------------------------------------------------------------------
  // The last byte is compared against the limit, which equals comparing the
  // end address as long as the burst stays in its page. A burst that leaves
  // its page fails. The verdict is registered in the check stage, because
  // the window compares and the counters behind them do not fit one cycle.
  logic [AXI_ADDR_W-1:0] req_last_addr;
  logic                  guard_pass;
  logic [AXI_ADDR_W-1:0] chk_addr_r;
  logic [ AXI_LEN_W-1:0] chk_len_r;
  logic                  chk_ok_r;
  logic                  chk_pass;
  logic                  chk_fault;

  assign req_last_addr = {req_addr_r[AXI_ADDR_W-1:PAGE_OFS_W], req_last_r};

  always_comb begin
    guard_pass = 1'b0;
    for (int g = 0; g < GUARD_WINS; g++) begin
      if (req_guard_r[g].en && (req_addr_r >= req_guard_r[g].base) &&
          ({1'b0, req_last_addr} < req_guard_r[g].limit)) begin
        guard_pass = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r  <= 1'b0;
      chk_client_r <= '0;
    end else begin
      chk_valid_r <= req_valid_r;
      if (req_valid_r) begin
        chk_client_r <= req_client_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      chk_addr_r <= req_addr_r;
      chk_len_r  <= req_len_r;
      chk_ok_r   <= guard_pass && !req_cross_r;
    end
  end

  assign chk_pass  = chk_valid_r && chk_ok_r;
  assign chk_fault = chk_valid_r && !chk_ok_r;

  // ---------------------------------------------------------------------------
  // Pending bursts per client
  // ---------------------------------------------------------------------------
  // Accepted bursts wait here, faulted ones included, until the W selection
  // below takes them in the client's own order.
  w_pend_t                    pend_wdata;
  w_pend_t                    pend_head  [NUM_WCLIENTS];
  logic    [NUM_WCLIENTS-1:0] pend_empty;
  logic    [NUM_WCLIENTS-1:0] pend_push;
  logic    [NUM_WCLIENTS-1:0] pend_pop;

  assign pend_wdata = '{fault: !chk_ok_r, addr: chk_addr_r, len: chk_len_r};

  for (genvar c = 0; c < NUM_WCLIENTS; c++) begin : g_pend
    assign pend_push[c] = chk_valid_r && (chk_client_r == client_t'(c));

    rdg_fifo #(
        .WIDTH($bits(w_pend_t)),
        .DEPTH(PEND_DEPTH)
    ) u_pend (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (pend_push[c]),
        .i_wdata(pend_wdata),
        .o_full (pend_full[c]),
        .i_pop  (pend_pop[c]),
        .o_rdata(pend_head[c]),
        .o_empty(pend_empty[c]),
        .o_count(pend_count[c])
    );
  end

  // ---------------------------------------------------------------------------
  // W selection
  // ---------------------------------------------------------------------------
  // A burst is started only when its client presents its first beat, and the
  // writer wins every selection it takes part in. Its data therefore waits for
  // at most the one burst already on the W channel. The AW request goes to AXI
  // in the cycle its burst is selected, so AXI sees W in AW order.
  logic                       act_valid_r;
  client_t                    act_client_r;
  logic                       act_fault_r;
  logic    [   AXI_LEN_W-1:0] act_len_r;
  logic    [   AXI_LEN_W-1:0] wbeat_r;
  logic                       awq_full;
  logic                       wq_full;
  logic                       w_take;
  logic                       w_fire;
  logic                       w_last;
  logic                       burst_end;
  logic                       sel_open;
  logic    [NUM_WCLIENTS-1:0] candidate;
  logic                       select;
  client_t                    sel_client;
  w_pend_t                    sel_head;
  axi_w_t                     w_sel;

  assign w_take    = i_rst_n && act_valid_r && (act_fault_r || !wq_full);
  assign w_sel     = i_w[act_client_r];
  assign w_fire    = w_take && i_w_valid[act_client_r];
  assign w_last    = (wbeat_r == act_len_r);
  assign burst_end = w_fire && w_last;
  assign sel_open  = i_rst_n && (!act_valid_r || burst_end);

  always_comb begin
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      candidate[c] = !pend_empty[c] && i_w_valid[c] && (pend_head[c].fault || !awq_full);
    end
  end

  // Fixed priority, client 0 first
  always_comb begin
    sel_client = '0;
    for (int c = NUM_WCLIENTS - 1; c >= 0; c--) begin
      if (candidate[c]) begin
        sel_client = client_t'(c);
      end
    end
    sel_head = pend_head[sel_client];
    select   = sel_open && (candidate != '0);
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      pend_pop[c]  = select && (sel_client == client_t'(c));
      o_w_ready[c] = w_take && (act_client_r == client_t'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r  <= 1'b0;
      act_client_r <= '0;
      act_fault_r  <= 1'b0;
      act_len_r    <= '0;
      wbeat_r      <= '0;
    end else begin
      if (select) begin
        act_valid_r  <= 1'b1;
        act_client_r <= sel_client;
        act_fault_r  <= sel_head.fault;
        act_len_r    <= sel_head.len;
      end else if (burst_end) begin
        act_valid_r <= 1'b0;
      end
      if (w_fire) begin
        wbeat_r <= w_last ? '0 : wbeat_r + AXI_LEN_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AW queue
  // ---------------------------------------------------------------------------
  axi_ax_t awq_wdata;
  axi_ax_t awq_head;
  logic    awq_push;
  logic    awq_empty;

  assign awq_push  = select && !sel_head.fault;
  assign awq_wdata = '{id: write_id(sel_client), addr: sel_head.addr, len: sel_head.len};

  rdg_fifo #(
      .WIDTH($bits(axi_ax_t)),
      .DEPTH(AW_QUEUE)
  ) u_awq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (awq_push),
      .i_wdata(awq_wdata),
      .o_full (awq_full),
      .i_pop  (o_axi_awvalid && i_axi_awready),
      .o_rdata(awq_head),
      .o_empty(awq_empty),
      .o_count(awq_count)
  );

  assign o_axi_awvalid = !awq_empty && i_rst_n;
  assign o_axi_awid    = awq_head.id;
  assign o_axi_awaddr  = awq_head.addr;
  assign o_axi_awlen   = awq_head.len;
  assign o_axi_awsize  = AXI_SIZE_32B;
  assign o_axi_awburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------------
  // W beats
  // ---------------------------------------------------------------------------
  logic   wq_empty;
  axi_w_t wq_wdata;
  axi_w_t wq_head;

  // WLAST comes from the beat count, not from the client
  assign wq_wdata = '{data: w_sel.data, strb: w_sel.strb, last: w_last};

  rdg_fifo #(
      .WIDTH($bits(axi_w_t)),
      .DEPTH(W_QUEUE)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_fire && !act_fault_r),
      .i_wdata(wq_wdata),
      .o_full (wq_full),
      .i_pop  (o_axi_wvalid && i_axi_wready),
      .o_rdata(wq_head),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  assign o_axi_wvalid = !wq_empty && i_rst_n;
  assign o_axi_wdata  = wq_head.data;
  assign o_axi_wstrb  = wq_head.strb;
  assign o_axi_wlast  = wq_head.last;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic       [NUM_WCLIENTS-1:0] b_hit;
  logic       [NUM_WCLIENTS-1:0] fault_wdone_r;
  logic       [NUM_WCLIENTS-1:0] fault_send;
  out_count_t                    axi_out_r      [NUM_WCLIENTS];
  logic       [NUM_WCLIENTS-1:0] b_valid_r;
  axi_b_t                        b_r            [NUM_WCLIENTS];
  logic                          guard_fault_r;
  client_t                       guard_client_r;
  out_count_t                    delivered;

  assign o_axi_bready = i_rst_n;

  always_comb begin
    delivered = '0;
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      b_hit[c] = i_axi_bvalid && (i_axi_bid == write_id(WCLIENT_W'(c)));
      // A guard fault answers only after every older burst of its client
      fault_send[c] = fault_hold_r[c] && fault_wdone_r[c] && (axi_out_r[c] == '0);
      delivered = delivered + out_count_t'(b_hit[c]) + out_count_t'(fault_send[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_hold_r   <= '0;
      fault_wdone_r  <= '0;
      b_valid_r      <= '0;
      guard_fault_r  <= 1'b0;
      guard_client_r <= '0;
      wr_out_r       <= '0;
      for (int c = 0; c < NUM_WCLIENTS; c++) begin
        axi_out_r[c] <= '0;
      end
    end else begin
      wr_out_r      <= wr_out_r + out_count_t'(aw_fire) - delivered;
      guard_fault_r <= chk_fault;
      if (chk_valid_r) begin
        guard_client_r <= chk_client_r;
      end
      for (int c = 0; c < NUM_WCLIENTS; c++) begin
        axi_out_r[c] <= axi_out_r[c] + out_count_t'(chk_pass && (chk_client_r == client_t'(c)))
                        - out_count_t'(b_hit[c]);
        if (chk_fault && (chk_client_r == client_t'(c))) begin
          fault_hold_r[c] <= 1'b1;
        end else if (fault_send[c]) begin
          fault_hold_r[c] <= 1'b0;
        end
        if (burst_end && act_fault_r && (act_client_r == client_t'(c))) begin
          fault_wdone_r[c] <= 1'b1;
        end else if (fault_send[c]) begin
          fault_wdone_r[c] <= 1'b0;
        end
        b_valid_r[c] <= b_hit[c] || fault_send[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      if (b_hit[c]) begin
        b_r[c] <= '{id: i_axi_bid, resp: i_axi_bresp};
      end else if (fault_send[c]) begin
        b_r[c] <= '{id: write_id(WCLIENT_W'(c)), resp: AXI_RESP_SLVERR};
      end
    end
  end

  assign o_b_valid      = b_valid_r & {NUM_WCLIENTS{i_rst_n}};
  assign o_b            = b_r;
  assign o_guard_fault  = guard_fault_r;
  assign o_guard_client = wclient_e'(guard_client_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_awvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axi_awvalid && !i_axi_awready) |=> o_axi_awvalid &&
      $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen}
  ))
  else $error("%m: AWVALID dropped or AW payload changed before AWREADY");

  a_wvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axi_wvalid && !i_axi_wready) |=> o_axi_wvalid &&
      $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ))
  else $error("%m: WVALID dropped or W payload changed before WREADY");

  a_awq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awq_push |-> !awq_full)
  else $error("%m: W selection pushed into a full AW queue");

  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_valid_r |-> !pend_full[chk_client_r])
  else $error("%m: check stage pushed into the full pending queue of client %0d", chk_client_r);

  a_acq_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_fire && (grant != client_t'(WCLIENT_ACQ))) |->
      (wr_out_r < out_count_t'(MAX_OUTSTANDING - ACQ_RESERVE)))
  else $error("%m: client %0d took a burst of the writer's reserve", grant);

  a_select_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (act_valid_r && !burst_end) |-> !select)
  else $error("%m: burst selected while another one is on the W channel");

  a_acq_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (select && candidate[WCLIENT_ACQ]) |-> (sel_client == client_t'(WCLIENT_ACQ)))
  else $error("%m: writer passed over at a W selection");

  a_w_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_w_ready != '0) |-> act_valid_r)
  else $error("%m: W ready with no burst selected");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_out_r <= out_count_t'(MAX_OUTSTANDING))
  else $error("%m: %0d write bursts outstanding", wr_out_r);

  a_client_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (w_sel.last == w_last))
  else
    $error(
        "%m: client %0d W last disagrees with beat %0d of %0d", act_client_r, wbeat_r, act_len_r
    );

  a_known_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> (b_hit != '0))
  else $error("%m: B response with unknown ID %0d", i_axi_bid);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> (axi_out_r[int'(i_axi_bid) % NUM_WCLIENTS] != '0))
  else $error("%m: B response for ID %0d with no burst outstanding", i_axi_bid);

  for (genvar c = 0; c < NUM_WCLIENTS; c++) begin : g_client_check
    axi_ax_t client_aw;
    axi_w_t  client_w;

    assign client_aw = i_aw[c];
    assign client_w  = i_w[c];

    // The previous values are kept in registers that only the assertions
    // read, because Verilator 5.052 mis-samples $stable of these copies
    axi_ax_t client_aw_past_r;
    axi_w_t  client_w_past_r;

    always_ff @(posedge i_clk) begin
      client_aw_past_r <= client_aw;
      client_w_past_r  <= client_w;
    end

    a_client_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_aw_valid[c] |-> (i_aw[c].id == write_id(
        WCLIENT_W'(c)
    )))
    else $error("%m: write client %0d uses ID %0d", c, i_aw[c].id);

    a_client_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_aw_valid[c] |-> (i_aw[c].len <= AXI_LEN_W'(MAX_LEN)) &&
        (i_aw[c].addr[BEAT_SHIFT-1:0] == '0) &&
        ((32'(i_aw[c].addr[PAGE_OFS_W-1:0]) + ((32'(i_aw[c].len) + 1) << BEAT_SHIFT)) <=
         PAGE_BYTES))
    else
      $error(
          "%m: write client %0d burst at %h length %0d is not legal", c, i_aw[c].addr, i_aw[c].len
      );

    a_client_aw_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_aw_valid[c] && !o_aw_ready[c]) |=> i_aw_valid[c] && (client_aw == client_aw_past_r))
    else $error("%m: write client %0d withdrew or changed its AW request", c);

    a_client_w_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_w_valid[c] && !o_w_ready[c]) |=> i_w_valid[c] && (client_w == client_w_past_r))
    else $error("%m: write client %0d withdrew or changed its W beat", c);

    a_fault_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_hold_r[c] |-> !o_aw_ready[c])
    else $error("%m: write client %0d accepted while a guard fault waits", c);
  end

endmodule
