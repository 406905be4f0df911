// =============================================================================
// tb_axi_mgr.sv : AXI manager unit testbench
// =============================================================================

module tb_axi_mgr;

  import rdg_pkg::*;
  import rdg_axi_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int WATCHDOG = 400_000;
  localparam longint WIN_SPAN = 64'h8_0100;
  localparam longint READ_BASE = 64'h80_0000_0000 - 64'h100_0000;

  int                            bursts_per_client;
  int                            ready_pct;
  int                            lat_min;
  int                            lat_max;
  int                            fault_pct;
  int                            err_on;
  int                            reset_at;
  int                            expect_full;
  int                            acq_period;
  int                            full_load;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic       [NUM_WCLIENTS-1:0] aw_valid;
  axi_ax_t                       aw                [NUM_WCLIENTS];
  logic       [NUM_WCLIENTS-1:0] aw_ready;
  logic       [NUM_WCLIENTS-1:0] w_valid;
  axi_w_t                        w                 [NUM_WCLIENTS];
  logic       [NUM_WCLIENTS-1:0] w_ready;
  logic       [NUM_WCLIENTS-1:0] b_valid;
  axi_b_t                        b                 [NUM_WCLIENTS];
  guard_win_t                    guard             [NUM_WCLIENTS] [GUARD_WINS];
  logic                          guard_fault;
  wclient_e                      guard_client;
  logic       [NUM_RCLIENTS-1:0] ar_valid;
  axi_ax_t                       ar                [NUM_RCLIENTS];
  logic       [NUM_RCLIENTS-1:0] ar_ready;
  logic       [NUM_RCLIENTS-1:0] r_valid;
  axi_r_t                        r;
  logic       [    AXI_ID_W-1:0] awid;
  logic       [  AXI_ADDR_W-1:0] awaddr;
  logic       [   AXI_LEN_W-1:0] awlen;
  logic       [             2:0] awsize;
  logic       [             1:0] awburst;
  logic                          awvalid;
  logic                          awready;
  logic       [  AXI_DATA_W-1:0] wdata;
  logic       [  AXI_STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          wready;
  logic       [    AXI_ID_W-1:0] bid;
  logic       [             1:0] bresp;
  logic                          bvalid;
  logic                          bready;
  logic       [    AXI_ID_W-1:0] arid;
  logic       [  AXI_ADDR_W-1:0] araddr;
  logic       [   AXI_LEN_W-1:0] arlen;
  logic       [             2:0] arsize;
  logic       [             1:0] arburst;
  logic                          arvalid;
  logic                          arready;
  logic       [    AXI_ID_W-1:0] rid;
  logic       [  AXI_DATA_W-1:0] rdata;
  logic       [             1:0] rresp;
  logic                          rlast;
  logic                          rvalid;
  logic                          rready;

  // DUT inputs change only at the falling edge, half a cycle after the
  // processes of the rising edge have set them, and the DUT outputs are
  // sampled two time units later. No process of the rising edge then races
  // the DUT or its assertions.
  logic                          rst_n_pin = 1'b0;
  logic       [NUM_WCLIENTS-1:0] aw_valid_pin;
  axi_ax_t                       aw_pin            [NUM_WCLIENTS];
  logic       [NUM_WCLIENTS-1:0] w_valid_pin;
  axi_w_t                        w_pin             [NUM_WCLIENTS];
  guard_win_t                    guard_pin         [NUM_WCLIENTS] [GUARD_WINS];
  logic       [NUM_RCLIENTS-1:0] ar_valid_pin;
  axi_ax_t                       ar_pin            [NUM_RCLIENTS];
  logic                          awready_pin;
  logic                          wready_pin;
  logic       [    AXI_ID_W-1:0] bid_pin;
  logic       [             1:0] bresp_pin;
  logic                          bvalid_pin;
  logic                          arready_pin;
  logic       [    AXI_ID_W-1:0] rid_pin;
  logic       [  AXI_DATA_W-1:0] rdata_pin;
  logic       [             1:0] rresp_pin;
  logic                          rlast_pin;
  logic                          rvalid_pin;

  always @(negedge clk) begin
    rst_n_pin <= rst_n;
    aw_valid_pin <= aw_valid;
    for (int c = 0; c < NUM_WCLIENTS; c++) aw_pin[c] <= aw[c];
    w_valid_pin <= w_valid;
    for (int c = 0; c < NUM_WCLIENTS; c++) w_pin[c] <= w[c];
    for (int c = 0; c < NUM_WCLIENTS; c++) guard_pin[c] <= guard[c];
    ar_valid_pin <= ar_valid;
    for (int c = 0; c < NUM_RCLIENTS; c++) ar_pin[c] <= ar[c];
    awready_pin <= awready;
    wready_pin <= wready;
    bid_pin <= bid;
    bresp_pin <= bresp;
    bvalid_pin <= bvalid;
    arready_pin <= arready;
    rid_pin <= rid;
    rdata_pin <= rdata;
    rresp_pin <= rresp;
    rlast_pin <= rlast;
    rvalid_pin <= rvalid;
  end

  logic     [NUM_WCLIENTS-1:0] aw_ready_dut;
  logic     [NUM_WCLIENTS-1:0] w_ready_dut;
  logic     [NUM_WCLIENTS-1:0] b_valid_dut;
  axi_b_t                      b_dut            [NUM_WCLIENTS];
  logic                        guard_fault_dut;
  wclient_e                    guard_client_dut;
  logic     [NUM_RCLIENTS-1:0] ar_ready_dut;
  logic     [NUM_RCLIENTS-1:0] r_valid_dut;
  axi_r_t                      r_dut;
  logic     [    AXI_ID_W-1:0] awid_dut;
  logic     [  AXI_ADDR_W-1:0] awaddr_dut;
  logic     [   AXI_LEN_W-1:0] awlen_dut;
  logic     [             2:0] awsize_dut;
  logic     [             1:0] awburst_dut;
  logic                        awvalid_dut;
  logic     [  AXI_DATA_W-1:0] wdata_dut;
  logic     [  AXI_STRB_W-1:0] wstrb_dut;
  logic                        wlast_dut;
  logic                        wvalid_dut;
  logic                        bready_dut;
  logic     [    AXI_ID_W-1:0] arid_dut;
  logic     [  AXI_ADDR_W-1:0] araddr_dut;
  logic     [   AXI_LEN_W-1:0] arlen_dut;
  logic     [             2:0] arsize_dut;
  logic     [             1:0] arburst_dut;
  logic                        arvalid_dut;
  logic                        rready_dut;

  always @(negedge clk) begin
    #2;
    aw_ready <= aw_ready_dut;
    w_ready  <= w_ready_dut;
    b_valid  <= b_valid_dut;
    for (int c = 0; c < NUM_WCLIENTS; c++) b[c] <= b_dut[c];
    guard_fault  <= guard_fault_dut;
    guard_client <= guard_client_dut;
    ar_ready     <= ar_ready_dut;
    r_valid      <= r_valid_dut;
    r            <= r_dut;
    awid         <= awid_dut;
    awaddr       <= awaddr_dut;
    awlen        <= awlen_dut;
    awsize       <= awsize_dut;
    awburst      <= awburst_dut;
    awvalid      <= awvalid_dut;
    wdata        <= wdata_dut;
    wstrb        <= wstrb_dut;
    wlast        <= wlast_dut;
    wvalid       <= wvalid_dut;
    bready       <= bready_dut;
    arid         <= arid_dut;
    araddr       <= araddr_dut;
    arlen        <= arlen_dut;
    arsize       <= arsize_dut;
    arburst      <= arburst_dut;
    arvalid      <= arvalid_dut;
    rready       <= rready_dut;
  end

  rdg_axi_mgr u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n_pin),
      .i_aw_valid    (aw_valid_pin),
      .i_aw          (aw_pin),
      .o_aw_ready    (aw_ready_dut),
      .i_w_valid     (w_valid_pin),
      .i_w           (w_pin),
      .o_w_ready     (w_ready_dut),
      .o_b_valid     (b_valid_dut),
      .o_b           (b_dut),
      .i_guard       (guard_pin),
      .o_guard_fault (guard_fault_dut),
      .o_guard_client(guard_client_dut),
      .i_ar_valid    (ar_valid_pin),
      .i_ar          (ar_pin),
      .o_ar_ready    (ar_ready_dut),
      .o_r_valid     (r_valid_dut),
      .o_r           (r_dut),
      .o_axi_awid    (awid_dut),
      .o_axi_awaddr  (awaddr_dut),
      .o_axi_awlen   (awlen_dut),
      .o_axi_awsize  (awsize_dut),
      .o_axi_awburst (awburst_dut),
      .o_axi_awvalid (awvalid_dut),
      .i_axi_awready (awready_pin),
      .o_axi_wdata   (wdata_dut),
      .o_axi_wstrb   (wstrb_dut),
      .o_axi_wlast   (wlast_dut),
      .o_axi_wvalid  (wvalid_dut),
      .i_axi_wready  (wready_pin),
      .i_axi_bid     (bid_pin),
      .i_axi_bresp   (bresp_pin),
      .i_axi_bvalid  (bvalid_pin),
      .o_axi_bready  (bready_dut),
      .o_axi_arid    (arid_dut),
      .o_axi_araddr  (araddr_dut),
      .o_axi_arlen   (arlen_dut),
      .o_axi_arsize  (arsize_dut),
      .o_axi_arburst (arburst_dut),
      .o_axi_arvalid (arvalid_dut),
      .i_axi_arready (arready_pin),
      .i_axi_rid     (rid_pin),
      .i_axi_rdata   (rdata_pin),
      .i_axi_rresp   (rresp_pin),
      .i_axi_rlast   (rlast_pin),
      .i_axi_rvalid  (rvalid_pin),
      .o_axi_rready  (rready_dut)
  );

  always #5 clk = !clk;

  longint cycle = 0;
  int     errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED: cycle watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Reference functions
  // ---------------------------------------------------------------------------
  function automatic logic [AXI_DATA_W-1:0] beat_data(input int client, input int seq,
                                                      input int beat);
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < 8; k++) d[32*k+:32] = 32'(client * 1_000_003 + seq * 7919 + beat * 131 + k);
    return d;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_data(input longint addr);
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < 8; k++) d[32*k+:32] = 32'(addr * 13 + k * 977) ^ 32'(addr >> 7);
    return d;
  endfunction

  // Error responses picked from the address, so both sides agree
  function automatic logic [1:0] mem_resp(input longint addr);
    if (!err_on) return AXI_RESP_OKAY;
    if (((addr >> 9) * 2654435761) % 23 == 5) return AXI_RESP_SLVERR;
    if (((addr >> 9) * 2654435761) % 29 == 7) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  // With top_window, window 1 of the DMA client ends exactly at 2^40
  int top_window;

  function automatic longint win_base(input int c, input int g);
    if (top_window != 0 && c == WCLIENT_DMA && g == 1) return (64'(1) << 40) - 64'h8_0000;
    return longint'(c + 1) * 64'h1000_0000 + longint'(g) * 64'h10_0000;
  endfunction

  function automatic longint win_limit(input int c, input int g);
    if (top_window != 0 && c == WCLIENT_DMA && g == 1) return 64'(1) << 40;
    return win_base(c, g) + WIN_SPAN;
  endfunction

  // ---------------------------------------------------------------------------
  // Write clients
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     addr;
    int         len;
    int         seq;
    bit         in_window;
    logic [1:0] resp;
  } wburst_t;

  wburst_t wpend          [NUM_WCLIENTS] [         $];
  wburst_t wdata_q        [NUM_WCLIENTS] [         $];
  wburst_t bexp           [NUM_WCLIENTS] [         $];
  int      wseq           [NUM_WCLIENTS];
  int      wdone          [NUM_WCLIENTS];
  int      wbeat          [NUM_WCLIENTS];
  int      next_ofs       [NUM_WCLIENTS] [GUARD_WINS];
  int      faults_expected[NUM_WCLIENTS];
  int      faults_seen    [NUM_WCLIENTS];
  bit      fault_waiting  [NUM_WCLIENTS];
  bit      aw_staged      [NUM_WCLIENTS];
  bit      aw_checked     [NUM_WCLIENTS];
  bit      clients_on;
  bit      first_req;

  // Acquisition load: client 0 asks for eight bursts every acq_period cycles
  // and must have sent their data before the next period ends, the budget of
  // the writer's double buffer
  int      acq_credit;
  longint  acq_group_start[$];
  int      acq_beats;
  longint  acq_worst;

  function automatic wburst_t new_wburst(input int c);
    wburst_t bt;
    int      g;
    bt.seq = wseq[c]++;
    bt.len = (full_load != 0) ? 15 : $urandom_range(15);
    if ($urandom_range(99) < fault_pct) begin
      // Straddle the limit of window 0, or land in the disabled window 2
      if ($urandom_range(1) == 0) begin
        bt.addr = win_base(c, 0) + WIN_SPAN - 64'h100;
        bt.len  = 15;
      end else begin
        bt.addr = win_base(c, 2) + 64'h1000;
      end
      bt.in_window = 1'b0;
      bt.resp = AXI_RESP_SLVERR;
    end else begin
      g = $urandom_range(1);
      bt.addr = win_base(c, g) + longint'(next_ofs[c][g]) * 512;
      if (bt.addr + 512 == win_limit(c, g)) bt.len = 15;
      next_ofs[c][g] = (next_ofs[c][g] + 1) % 1024;
      bt.in_window = 1'b1;
      bt.resp = mem_resp(bt.addr);
    end
    return bt;
  endfunction

  function automatic bit want_request(input int c);
    if (acq_period > 0 && c == WCLIENT_ACQ) begin
      if (acq_credit == 0) return 0;
      acq_credit--;
      return 1;
    end
    return (full_load != 0) || ($urandom_range(99) < 60);
  endfunction

  task automatic acq_beat_sent();
    longint took;
    acq_beats++;
    if (acq_beats % (8 * BURST_BEATS) == 0) begin
      took = cycle - acq_group_start.pop_front();
      if (took > acq_worst) acq_worst = took;
      if (took > longint'(acq_period))
        fail($sformatf("acquisition group %0d took %0d cycles, period %0d",
                       acq_beats / (8 * BURST_BEATS) - 1, took, acq_period));
    end
  endtask

  for (genvar c = 0; c < NUM_WCLIENTS; c++) begin : g_wclient
    always @(posedge clk) begin
      if (!rst_n) begin
        // A staged request is presented in the first cycle after reset
        aw_valid[c] <= first_req && (c == WCLIENT_COMP) && (wpend[c].size() > 0);
        if (wpend[c].size() > 0) begin
          aw[c] <= '{
              id: write_id(WCLIENT_W'(c)),
              addr: AXI_ADDR_W'(wpend[c][0].addr),
              len: AXI_LEN_W'(wpend[c][0].len)
          };
        end
        w_valid[c] <= 1'b0;
        aw_staged[c]  = 1'b0;
        aw_checked[c] = 1'b0;
      end else begin
        // Responses in order, before a new request of the same cycle
        if (b_valid[c]) begin
          if (bexp[c].size() == 0) begin
            fail($sformatf("client %0d: response with nothing outstanding", c));
          end else begin
            wburst_t bt;
            bt = bexp[c].pop_front();
            if (b[c].resp != bt.resp || b[c].id != write_id(WCLIENT_W'(c)))
              fail($sformatf(
                   "client %0d burst %0d: response %0d ID %0d, expected %0d",
                   c,
                   bt.seq,
                   b[c].resp,
                   b[c].id,
                   bt.resp
                   ));
            if (bt.in_window) check_written(c, bt);
            if (!bt.in_window) fault_waiting[c] = 1'b0;
            wdone[c]++;
          end
        end

        // Requests
        aw_checked[c] = aw_staged[c];
        aw_staged[c]  = aw_valid[c] && aw_ready[c];
        if (aw_valid[c] && aw_ready[c]) begin
          wburst_t bt;
          bt = wpend[c].pop_front();
          wdata_q[c].push_back(bt);
          bexp[c].push_back(bt);
          if (!bt.in_window) begin
            faults_expected[c]++;
            fault_waiting[c] = 1'b1;
          end
          aw_valid[c] <= 1'b0;
        end
        if (acq_period > 0 && c == WCLIENT_ACQ && clients_on && wseq[c] < bursts_per_client &&
            cycle % longint'(acq_period) == 0) begin
          acq_credit += 8;
          acq_group_start.push_back(cycle);
        end
        if ((!aw_valid[c] || aw_ready[c]) && clients_on && wseq[c] < bursts_per_client &&
            want_request(c)) begin
          wburst_t bt;
          bt = new_wburst(c);
          wpend[c].push_back(bt);
          aw_valid[c] <= 1'b1;
          aw[c] <= '{
              id: write_id(WCLIENT_W'(c)),
              addr: AXI_ADDR_W'(bt.addr),
              len: AXI_LEN_W'(bt.len)
          };
        end

        // Data, in request order
        if (w_valid[c] && w_ready[c]) begin
          if (acq_period > 0 && c == WCLIENT_ACQ) acq_beat_sent();
          if (wbeat[c] == wdata_q[c][0].len) begin
            void'(wdata_q[c].pop_front());
            wbeat[c] = 0;
          end else begin
            wbeat[c]++;
          end
          w_valid[c] <= 1'b0;
        end
        if ((!w_valid[c] || w_ready[c]) && wdata_q[c].size() > 0 &&
            ((full_load != 0) || $urandom_range(99) < 85)) begin
          w_valid[c] <= 1'b1;
          w[c] <= '{
              data: beat_data(c, wdata_q[c][0].seq, wbeat[c]),
              strb: '1,
              last: (wbeat[c] == wdata_q[c][0].len)
          };
        end

      end
    end
  end

  // Faulted bursts: the pulse names the client
  always @(posedge clk) begin
    if (rst_n && guard_fault) faults_seen[int'(guard_client)]++;
  end

  // ---------------------------------------------------------------------------
  // Read clients
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     addr;
    int         len;
    int         id;
    logic [1:0] resp;
  } rburst_t;

  rburst_t rexp                   [           8] [$];
  int      rbeat                  [           8];
  int      rissued                [NUM_RCLIENTS];
  int      rdone                  [NUM_RCLIENTS];
  longint  raddr_next = READ_BASE;

  for (genvar c = 0; c < NUM_RCLIENTS; c++) begin : g_rclient
    always @(posedge clk) begin
      if (!rst_n) begin
        ar_valid[c] <= 1'b0;
      end else begin
        if (ar_valid[c] && ar_ready[c]) begin
          rburst_t rb;
          rb.addr = longint'(ar[c].addr);
          rb.len  = int'(ar[c].len);
          rb.id   = int'(ar[c].id);
          rb.resp = mem_resp(rb.addr);
          rexp[rb.id].push_back(rb);
          ar_valid[c] <= 1'b0;
        end
        if ((!ar_valid[c] || ar_ready[c]) && clients_on && rissued[c] < bursts_per_client &&
            $urandom_range(
                99
            ) < 60) begin
          int id;
          id = (c == RCLIENT_DESC) ? int'(RD_ID_DESC) : (c == RCLIENT_COMP) ? int'(RD_ID_COMP) :
               int'(RD_ID_DMA_BASE) + $urandom_range(RD_DMA_IDS - 1);
          ar_valid[c] <= 1'b1;
          ar[c] <= '{
              id: AXI_ID_W'(id),
              addr: AXI_ADDR_W'(raddr_next),
              len: AXI_LEN_W'($urandom_range(15))
          };
          raddr_next += 512;
          rissued[c]++;
        end
      end
    end
  end

  // Read data per ID, routed to its own client only
  always @(posedge clk) begin
    if (rst_n && r_valid != '0) begin
      int id;
      int c;
      id = int'(r.id);
      c  = (id == RD_ID_DESC) ? RCLIENT_DESC : (id == RD_ID_COMP) ? RCLIENT_COMP : RCLIENT_DMA;
      if (r_valid != (NUM_RCLIENTS'(1) << c))
        fail($sformatf("R beat of ID %0d routed to %b", id, r_valid));
      if (rexp[id].size() == 0) begin
        fail($sformatf("R beat of ID %0d with nothing outstanding", id));
      end else begin
        rburst_t rb;
        rb = rexp[id][0];
        if (r.data != read_data(
                rb.addr + 32 * rbeat[id]
            ) || r.resp != rb.resp || r.last != (rbeat[id] == rb.len))
          fail($sformatf(
               "ID %0d burst %h beat %0d: wrong data, response or last", id, rb.addr, rbeat[id]));
        if (rbeat[id] == rb.len) begin
          void'(rexp[id].pop_front());
          rbeat[id] = 0;
          rdone[c]++;
        end else begin
          rbeat[id]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory: random ready and latency, responses reordered across IDs
  // ---------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int     len;
    int     id;
    longint due;
    int     beats;
  } sburst_t;

  logic    [AXI_DATA_W-1:0] mem            [longint];
  sburst_t                  s_aw           [$];
  logic    [  AXI_DATA_W:0] s_w            [$];
  sburst_t                  s_b            [8]       [$];
  sburst_t                  s_r            [8]       [$];
  int                       s_wr_out = 0;
  int                       s_rd_out = 0;
  int                       max_wr_out = 0;
  int                       max_rd_out = 0;
  longint                   written        [longint];

  task automatic check_written(input int c, input wburst_t bt);
    for (int k = 0; k <= bt.len; k++) begin
      longint a;
      a = (bt.addr >> 5) + k;
      if (!mem.exists(a) || mem[a] != beat_data(c, bt.seq, k))
        fail($sformatf("client %0d burst %0d beat %0d not in memory", c, bt.seq, k));
    end
  endtask

  function automatic int wclient_of(input longint addr);
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      for (int g = 0; g < GUARD_WINS; g++) begin
        if (guard[c][g].en && addr >= longint'(guard[c][g].base) &&
            addr < longint'(guard[c][g].limit))
          return c;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
    end else begin
      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);
      arready <= ($urandom_range(99) < ready_pct);

      if (awvalid && awready) begin
        sburst_t sb;
        sb.addr  = longint'(awaddr);
        sb.len   = int'(awlen);
        sb.id    = int'(awid);
        sb.beats = 0;
        if (awsize != 3'd5 || awburst != 2'b01) fail("AW size or burst type");
        if (wclient_of(sb.addr) != sb.id || wclient_of(sb.addr + 32 * (sb.len + 1) - 1) != sb.id)
          fail($sformatf("AW %h length %0d ID %0d outside its client's windows", awaddr, awlen, awid
               ));
        s_aw.push_back(sb);
        s_wr_out++;
      end
      if (wvalid && wready) s_w.push_back({wlast, wdata});
      if (wvalid && wstrb != '1) fail("W strobes changed");

      // Join W beats to requests in order
      while (s_aw.size() > 0 && s_w.size() > 0) begin
        logic [AXI_DATA_W:0] beat;
        beat = s_w.pop_front();
        mem[(s_aw[0].addr>>5)+s_aw[0].beats] = beat[AXI_DATA_W-1:0];
        if (beat[AXI_DATA_W] != (s_aw[0].beats == s_aw[0].len))
          fail($sformatf("WLAST on beat %0d of %0d", s_aw[0].beats, s_aw[0].len));
        if (s_aw[0].beats == s_aw[0].len) begin
          sburst_t sb;
          sb     = s_aw.pop_front();
          sb.due = cycle + $urandom_range(lat_min, lat_max);
          s_b[sb.id].push_back(sb);
        end else begin
          s_aw[0].beats++;
        end
      end

      if (arvalid && arready) begin
        sburst_t sb;
        sb.addr  = longint'(araddr);
        sb.len   = int'(arlen);
        sb.id    = int'(arid);
        sb.beats = 0;
        sb.due   = cycle + $urandom_range(lat_min, lat_max);
        if (arsize != 3'd5 || arburst != 2'b01) fail("AR size or burst type");
        s_r[sb.id].push_back(sb);
        s_rd_out++;
      end
      if (s_wr_out > max_wr_out) max_wr_out = s_wr_out;
      if (s_rd_out > max_rd_out) max_rd_out = s_rd_out;
      if (s_wr_out > MAX_OUTSTANDING) fail($sformatf("%0d write bursts outstanding", s_wr_out));
      if (s_rd_out > MAX_OUTSTANDING) fail($sformatf("%0d read bursts outstanding", s_rd_out));

      // One B and one R beat per cycle, from a random ready ID
      bvalid <= 1'b0;
      begin
        int start;
        start = $urandom_range(7);
        for (int k = 0; k < 8; k++) begin
          int id;
          id = (start + k) % 8;
          if (s_b[id].size() > 0 && s_b[id][0].due <= cycle) begin
            bvalid <= 1'b1;
            bid    <= AXI_ID_W'(id);
            bresp  <= mem_resp(s_b[id][0].addr);
            void'(s_b[id].pop_front());
            s_wr_out--;
            break;
          end
        end
      end
      rvalid <= 1'b0;
      begin
        int start;
        start = $urandom_range(7);
        for (int k = 0; k < 8; k++) begin
          int id;
          id = (start + k) % 8;
          if (s_r[id].size() > 0 && s_r[id][0].due <= cycle && $urandom_range(99) < 90) begin
            rvalid <= 1'b1;
            rid    <= AXI_ID_W'(id);
            rdata  <= read_data(s_r[id][0].addr + 32 * s_r[id][0].beats);
            rresp  <= mem_resp(s_r[id][0].addr);
            rlast  <= (s_r[id][0].beats == s_r[id][0].len);
            if (s_r[id][0].beats == s_r[id][0].len) begin
              void'(s_r[id].pop_front());
              s_rd_out--;
            end else begin
              s_r[id][0].beats++;
            end
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol checks on the client side
  // ---------------------------------------------------------------------------
  // These run with the sampling of the DUT outputs, which are what the next
  // rising edge will see. A write client whose request was accepted at one of
  // the last two rising edges sits in the guard or check stage and cannot be
  // granted.
  int tb_wr_out;

  always @(negedge clk) begin
    #2;
    if (!rst_n_pin) begin
      if (aw_ready_dut != '0 || w_ready_dut != '0 || ar_ready_dut != '0 || awvalid_dut ||
          wvalid_dut || arvalid_dut || bready_dut || rready_dut)
        fail("handshake output high in reset");
    end else if (cycle > 0) begin
      if (!bready_dut || !rready_dut) fail("BREADY or RREADY low out of reset");
      // Fixed priority among clients that can be granted. A client is also
      // held off with a full pending queue, which needs at least PEND_DEPTH
      // bursts without all their data, and every client but the writer is
      // held off once the writer's reserve is reached.
      tb_wr_out = 0;
      for (int c = 0; c < NUM_WCLIENTS; c++) tb_wr_out += bexp[c].size();
      for (int c = 0; c < NUM_WCLIENTS; c++) begin
        if (aw_ready_dut[c]) begin
          for (int h = 0; h < c; h++) begin
            if (aw_valid_pin[h] && !fault_waiting[h] && !aw_staged[h] && !aw_checked[h] &&
                wdata_q[h].size() < PEND_DEPTH &&
                (h == WCLIENT_ACQ || tb_wr_out < MAX_OUTSTANDING - ACQ_RESERVE))
              fail($sformatf("write client %0d granted over client %0d", c, h));
          end
        end
      end
      for (int c = 0; c < NUM_RCLIENTS; c++) begin
        if (ar_ready_dut[c]) begin
          for (int h = 0; h < c; h++) begin
            if (ar_valid_pin[h]) fail($sformatf("read client %0d granted over client %0d", c, h));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  task automatic clear_all();
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      wpend[c].delete();
      wdata_q[c].delete();
      bexp[c].delete();
      wbeat[c]         = 0;
      fault_waiting[c] = 1'b0;
    end
    for (int id = 0; id < 8; id++) begin
      rexp[id].delete();
      s_b[id].delete();
      s_r[id].delete();
      rbeat[id] = 0;
    end
    s_aw.delete();
    s_w.delete();
    s_wr_out = 0;
    s_rd_out = 0;
  endtask

  function automatic bit all_done();
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      if (wseq[c] < bursts_per_client || bexp[c].size() > 0 || wpend[c].size() > 0) return 0;
    end
    for (int c = 0; c < NUM_RCLIENTS; c++) begin
      if (rissued[c] < bursts_per_client) return 0;
    end
    for (int id = 0; id < 8; id++) begin
      if (rexp[id].size() > 0) return 0;
    end
    return 1;
  endfunction

  initial begin
    int total_w;
    int total_r;
    if (!$value$plusargs("BURSTS=%d", bursts_per_client)) bursts_per_client = 200;
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("LAT_MIN=%d", lat_min)) lat_min = 1;
    if (!$value$plusargs("LAT_MAX=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("FAULT=%d", fault_pct)) fault_pct = 10;
    if (!$value$plusargs("ERR=%d", err_on)) err_on = 1;
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("EXPECT_FULL=%d", expect_full)) expect_full = 0;
    if (!$value$plusargs("ACQ_PERIOD=%d", acq_period)) acq_period = 0;
    if (!$value$plusargs("FULL_LOAD=%d", full_load)) full_load = 0;
    if (!$value$plusargs("TOP_WINDOW=%d", top_window)) top_window = 0;
    acq_credit = 0;
    acq_beats  = 0;
    acq_worst  = 0;

    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      for (int g = 0; g < GUARD_WINS; g++) begin
        guard[c][g].en    = (g != 2);
        guard[c][g].base  = AXI_ADDR_W'(win_base(c, g));
        guard[c][g].limit = (AXI_ADDR_W + 1)'(win_limit(c, g));
        next_ofs[c][g]    = (top_window != 0 && c == WCLIENT_DMA && g == 1) ? 1008 : 0;
      end
      wseq[c] = 0;
      wdone[c] = 0;
      faults_expected[c] = 0;
      faults_seen[c] = 0;
    end
    for (int c = 0; c < NUM_RCLIENTS; c++) begin
      rissued[c] = 0;
      rdone[c]   = 0;
    end
    clients_on = 1'b0;
    first_req = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    clients_on <= 1'b1;

    if (reset_at > 0) begin
      // Reset in mid-traffic, then a request in the first cycle after it
      repeat (reset_at) @(posedge clk);
      clients_on <= 1'b0;
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      clear_all();
      for (int c = 0; c < NUM_WCLIENTS; c++) begin
        wseq[c] = 0;
        faults_expected[c] = 0;
        faults_seen[c] = 0;
      end
      for (int c = 0; c < NUM_RCLIENTS; c++) rissued[c] = 0;
      begin
        wburst_t bt;
        bt = new_wburst(WCLIENT_COMP);
        bt.addr = win_base(WCLIENT_COMP, 1) + 64'h4_0000;
        bt.in_window = 1'b1;
        bt.resp = mem_resp(bt.addr);
        wpend[WCLIENT_COMP].push_back(bt);
        first_req <= 1'b1;
      end
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      first_req <= 1'b0;
      if (!aw_ready[WCLIENT_COMP]) fail("request in the first cycle after reset not accepted");
      clients_on <= 1'b1;
    end

    while (!all_done()) @(posedge clk);
    repeat (50) @(posedge clk);

    total_w = 0;
    total_r = 0;
    for (int c = 0; c < NUM_WCLIENTS; c++) begin
      total_w += wdone[c];
      if (faults_seen[c] != faults_expected[c])
        fail($sformatf(
             "client %0d: %0d guard pulses, expected %0d", c, faults_seen[c], faults_expected[c]));
    end
    for (int c = 0; c < NUM_RCLIENTS; c++) total_r += rdone[c];
    if (s_wr_out != 0 || s_rd_out != 0) fail("bursts left outstanding at the memory");
    if (expect_full && (max_wr_out != MAX_OUTSTANDING || max_rd_out != MAX_OUTSTANDING))
      fail($sformatf(
           "outstanding peaked at %0d writes and %0d reads, expected %0d",
           max_wr_out,
           max_rd_out,
           MAX_OUTSTANDING
           ));
    $display("%0d write and %0d read bursts, peak outstanding %0d and %0d, %0d cycles", total_w,
             total_r, max_wr_out, max_rd_out, cycle);
    if (acq_period > 0) begin
      if (acq_group_start.size() != 0) fail("acquisition groups left unsent");
      $display("acquisition groups: worst %0d cycles from request to last beat, period %0d",
               acq_worst, acq_period);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
