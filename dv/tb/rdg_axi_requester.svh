// =============================================================================
// rdg_axi_requester.svh : AXI4 manager stimulus for the memory self-test
// =============================================================================

class rdg_axi_requester;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  typedef struct {
    bit [AXI_ID_W-1:0] id;
    addr_t             addr;
    int                len;
    bit [1:0]          resp;
  } req_t;

  virtual rdg_axi_if   vif;
  byte unsigned        shadow [addr_t];
  req_t                aw_todo[$];
  req_t                w_todo [$];
  req_t                b_wait [$];
  req_t                ar_todo[$];
  req_t                r_wait [$];
  int                  r_beat [2**AXI_ID_W];
  int                  errors;
  int                  ready_pct = 80;
  int                  out_of_order;
  int                  rd_done;
  int                  wr_done;

  function new(virtual rdg_axi_if bus);
    vif = bus;
  endfunction

  function void fail(string text);
    errors++;
    $error("AXI requester: %s", text);
  endfunction

  function void clear();
    aw_todo.delete();
    w_todo.delete();
    b_wait.delete();
    ar_todo.delete();
    r_wait.delete();
    foreach (r_beat[i]) r_beat[i] = 0;
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awsize  <= 3'd5;
    vif.arsize  <= 3'd5;
    vif.awburst <= 2'b01;
    vif.arburst <= 2'b01;
  endfunction

  static function bit [AXI_DATA_W-1:0] beat_data();
    bit [AXI_DATA_W-1:0] data;
    for (int i = 0; i < AXI_DATA_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function void queue_write(bit [AXI_ID_W-1:0] id, addr_t addr, int len, bit [1:0] resp);
    req_t req;
    req.id   = id;
    req.addr = addr;
    req.len  = len;
    req.resp = resp;
    aw_todo.push_back(req);
    w_todo.push_back(req);
  endfunction

  function void queue_read(bit [AXI_ID_W-1:0] id, addr_t addr, int len, bit [1:0] resp);
    req_t req;
    req.id   = id;
    req.addr = addr;
    req.len  = len;
    req.resp = resp;
    ar_todo.push_back(req);
  endfunction

  function int outstanding_reads();
    return r_wait.size();
  endfunction

  function bit idle();
    return aw_todo.size() == 0 && w_todo.size() == 0 && b_wait.size() == 0 &&
           ar_todo.size() == 0 && r_wait.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel processes
  // ---------------------------------------------------------------------------
  task run_aw();
    forever begin
      @(posedge vif.i_clk);
      if (!vif.i_rst_n) begin
        vif.awvalid <= 1'b0;
        continue;
      end
      if (vif.awvalid && vif.awready) begin
        b_wait.push_back(aw_todo.pop_front());
        vif.awvalid <= 1'b0;
      end else if (vif.awvalid) begin
        continue;
      end
      if (aw_todo.size() > 0 && b_wait.size() < MAX_OUTSTANDING && $urandom_range(3, 0) != 0) begin
        vif.awvalid <= 1'b1;
        vif.awid    <= aw_todo[0].id;
        vif.awaddr  <= aw_todo[0].addr;
        vif.awlen   <= AXI_LEN_W'(aw_todo[0].len);
      end
    end
  endtask

  task run_w();
    int beat = 0;
    forever begin
      @(posedge vif.i_clk);
      if (!vif.i_rst_n) begin
        vif.wvalid <= 1'b0;
        beat = 0;
        continue;
      end
      if (vif.wvalid && vif.wready) begin
        addr_t base = w_todo[0].addr + addr_t'(beat * AXI_BEAT_BYTES);
        if (w_todo[0].resp == AXI_RESP_OKAY)
          for (int i = 0; i < AXI_STRB_W; i++)
            if (vif.wstrb[i]) shadow[base+addr_t'(i)] = vif.wdata[8*i+:8];
        if (beat == w_todo[0].len) begin
          void'(w_todo.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
        vif.wvalid <= 1'b0;
      end else if (vif.wvalid) begin
        continue;
      end
      if (w_todo.size() > 0 && $urandom_range(4, 0) != 0) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= beat_data();
        vif.wstrb  <= ($urandom_range(3, 0) == 0) ? AXI_STRB_W'({$urandom, $urandom}) : '1;
        vif.wlast  <= (beat == w_todo[0].len);
      end
    end
  endtask

  task run_b();
    forever begin
      @(posedge vif.i_clk);
      if (!vif.i_rst_n) begin
        vif.bready <= 1'b0;
        continue;
      end
      if (vif.bvalid && vif.bready) begin
        int hit = -1;
        foreach (b_wait[i]) if (b_wait[i].id == vif.bid && hit < 0) hit = i;
        if (hit < 0) fail($sformatf("B on ID %0d with no write outstanding", vif.bid));
        else begin
          if (hit != 0) out_of_order++;
          if (vif.bresp != b_wait[hit].resp)
            fail($sformatf("BRESP %0d at %h, expected %0d", vif.bresp, b_wait[hit].addr, b_wait[hit].resp));
          b_wait.delete(hit);
          wr_done++;
        end
      end
      vif.bready <= $urandom_range(99, 0) < ready_pct;
    end
  endtask

  task run_ar();
    forever begin
      @(posedge vif.i_clk);
      if (!vif.i_rst_n) begin
        vif.arvalid <= 1'b0;
        continue;
      end
      if (vif.arvalid && vif.arready) begin
        r_wait.push_back(ar_todo.pop_front());
        vif.arvalid <= 1'b0;
      end else if (vif.arvalid) begin
        continue;
      end
      if (ar_todo.size() > 0 && r_wait.size() < MAX_OUTSTANDING && $urandom_range(3, 0) != 0) begin
        vif.arvalid <= 1'b1;
        vif.arid    <= ar_todo[0].id;
        vif.araddr  <= ar_todo[0].addr;
        vif.arlen   <= AXI_LEN_W'(ar_todo[0].len);
      end
    end
  endtask

  task run_r();
    forever begin
      @(posedge vif.i_clk);
      if (!vif.i_rst_n) begin
        vif.rready <= 1'b0;
        foreach (r_beat[i]) r_beat[i] = 0;
        continue;
      end
      if (vif.rvalid && vif.rready) begin
        int hit = -1;
        foreach (r_wait[i]) if (r_wait[i].id == vif.rid && hit < 0) hit = i;
        if (hit < 0) fail($sformatf("R on ID %0d with no read outstanding", vif.rid));
        else begin
          addr_t base = r_wait[hit].addr + addr_t'(r_beat[vif.rid] * AXI_BEAT_BYTES);
          if (r_beat[vif.rid] == 0 && hit != 0) out_of_order++;
          if (vif.rresp != r_wait[hit].resp)
            fail($sformatf("RRESP %0d at %h, expected %0d", vif.rresp, base, r_wait[hit].resp));
          for (int i = 0; i < AXI_BEAT_BYTES; i++) begin
            byte unsigned expected = shadow.exists(base + addr_t'(i)) ? shadow[base+addr_t'(i)] : 8'h00;
            if (vif.rdata[8*i+:8] != expected) begin
              fail($sformatf("read %h gave %h, expected %h", base + addr_t'(i), vif.rdata[8*i+:8], expected));
              break;
            end
          end
          if (vif.rlast != (r_beat[vif.rid] == r_wait[hit].len)) fail("RLAST on the wrong beat");
          if (vif.rlast) begin
            r_wait.delete(hit);
            r_beat[vif.rid] = 0;
            rd_done++;
          end else begin
            r_beat[vif.rid]++;
          end
        end
      end
      vif.rready <= $urandom_range(99, 0) < ready_pct;
    end
  endtask

  task run();
    drive_idle();
    fork
      run_aw();
      run_w();
      run_b();
      run_ar();
      run_r();
    join_none
  endtask

endclass
