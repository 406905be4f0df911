// =============================================================================
// rdg_axi_mem.svh : AXI4 subordinate memory model
// =============================================================================

typedef class rdg_scoreboard;

class rdg_axi_mem;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef bit [AXI_ADDR_W-1:0] addr_t;

  localparam int NUM_IDS = 2 ** AXI_ID_W;

  typedef struct {
    addr_t    base;
    addr_t    limit;
    bit [1:0] resp;
    bit       on_read;
    bit       on_write;
  } err_range_t;

  typedef struct {
    bit [AXI_ID_W-1:0] id;
    addr_t             addr;
    int                len;
    longint            due;
    bit [1:0]          resp;
  } burst_t;

  typedef struct {
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_STRB_W-1:0] strb;
    bit                  last;
  } wbeat_t;

  typedef logic [AXI_DATA_W-1:0] wdata_t;
  typedef logic [AXI_STRB_W-1:0] wstrb_t;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int unsigned   aw_ready_pct = 70;
  int unsigned   w_ready_pct  = 70;
  int unsigned   ar_ready_pct = 70;
  int unsigned   r_gap_pct    = 10;
  int unsigned   rd_lat_min   = 4;
  int unsigned   rd_lat_max   = 60;
  int unsigned   b_lat_min    = 2;
  int unsigned   b_lat_max    = 30;
  // WREADY held low for the first w_stall_low cycles of every
  // w_stall_period, counted from w_stall_from (0 = no stall)
  int unsigned   w_stall_period;
  int unsigned   w_stall_low;
  longint        w_stall_from;
  err_range_t    err_ranges[$];
  rdg_scoreboard sb;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  virtual rdg_axi_if vif;
  byte unsigned      mem        [addr_t];
  longint            cycle;
  burst_t            rd_q       [NUM_IDS][$];
  burst_t            aw_q       [$];
  wbeat_t            w_q        [$];
  int                w_beat;
  burst_t            b_q        [NUM_IDS][$];
  bit [AXI_ID_W-1:0] r_id;
  int                r_beat;
  bit                r_busy;

  // Statistics
  longint            rd_bursts;
  longint            wr_bursts;
  longint            rd_err_bursts;
  longint            wr_err_bursts;
  longint            unwritten_reads;
  longint            unknown_beats;
  int                errors;
  addr_t             rd_log[$];
  addr_t             wr_log[$];

  function new(virtual rdg_axi_if bus);
    vif = bus;
    clear();
  endfunction

  // ---------------------------------------------------------------------------
  // Modes
  // ---------------------------------------------------------------------------
  // Fixed 32-cycle read latency and 80% ready on every channel
  function void set_throughput_mode();
    aw_ready_pct = 80;
    w_ready_pct  = 80;
    ar_ready_pct = 80;
    r_gap_pct    = 20;
    rd_lat_min   = 32;
    rd_lat_max   = 32;
    b_lat_min    = 32;
    b_lat_max    = 32;
  endfunction

  function void set_fast_mode();
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    ar_ready_pct = 100;
    r_gap_pct    = 0;
    rd_lat_min   = 2;
    rd_lat_max   = 2;
    b_lat_min    = 1;
    b_lat_max    = 1;
  endfunction

  // WREADY low for low of every period cycles, from the next cycle on
  function void set_w_stall(int unsigned period, int unsigned low);
    w_stall_period = period;
    w_stall_low    = low;
    w_stall_from   = cycle + 1;
  endfunction

  function void add_error(addr_t base, addr_t limit, bit [1:0] resp, bit on_read, bit on_write);
    err_range_t range;
    range.base     = base;
    range.limit    = limit;
    range.resp     = resp;
    range.on_read  = on_read;
    range.on_write = on_write;
    err_ranges.push_back(range);
  endfunction

  function void clear_errors();
    err_ranges.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------
  function byte unsigned peek(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function void poke(addr_t addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function bit [31:0] peek32(addr_t addr);
    for (int i = 0; i < 4; i++) peek32[8*i+:8] = peek(addr + addr_t'(i));
  endfunction

  function void poke32(addr_t addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) poke(addr + addr_t'(i), value[8*i+:8]);
  endfunction

  function bit [63:0] peek64(addr_t addr);
    peek64 = {peek32(addr + 4), peek32(addr)};
  endfunction

  function void poke64(addr_t addr, bit [63:0] value);
    poke32(addr, value[31:0]);
    poke32(addr + 4, value[63:32]);
  endfunction

  // Bursts whose address lies in [base, limit)
  function int reads_in(addr_t base, addr_t limit);
    int count = 0;
    foreach (rd_log[i]) if (rd_log[i] >= base && rd_log[i] < limit) count++;
    return count;
  endfunction

  function int writes_in(addr_t base, addr_t limit);
    int count = 0;
    foreach (wr_log[i]) if (wr_log[i] >= base && wr_log[i] < limit) count++;
    return count;
  endfunction

  function bit written(addr_t addr);
    return mem.exists(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Bus state
  // ---------------------------------------------------------------------------
  // The memory subsystem shares the block's reset, so a reset drops every
  // burst in flight but keeps the contents.
  function void clear();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_q.delete();
    w_beat = 0;
    r_busy = 1'b0;
    r_beat = 0;
    r_id   = 0;
  endfunction

  function bit [1:0] lookup_resp(addr_t addr, int len, bit is_read);
    int    bytes = (len + 1) * AXI_BEAT_BYTES;
    addr_t last_addr = addr + addr_t'(bytes) - 1;
    foreach (err_ranges[i]) begin
      if ((is_read ? err_ranges[i].on_read : err_ranges[i].on_write) &&
          addr < err_ranges[i].limit && last_addr >= err_ranges[i].base)
        return err_ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  function int unsigned rand_range(int unsigned low, int unsigned high);
    return (high <= low) ? low : $urandom_range(high, low);
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // A beat is stored as two-state bits, so an unknown byte that a strobe
  // enables, or an unknown strobe, fails here rather than landing as 0.
  function void check_known(wdata_t data, wstrb_t strb);
    int bad = 0;
    int first = -1;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if ($isunknown(strb[i]) || (strb[i] === 1'b1 && $isunknown(data[8*i+:8]))) begin
        if (first < 0) first = i;
        bad++;
      end
    end
    if (bad == 0) return;
    unknown_beats++;
    errors++;
    $error("AXI memory: W beat at cycle %0d with %0d unknown enabled bytes or strobes, first byte %0d (strb %b data %h)",
           cycle, bad, first, strb[first], data[8*first+:8]);
  endfunction

  function void store_beat(burst_t burst, int beat, wbeat_t wb);
    addr_t base = burst.addr + addr_t'(beat * AXI_BEAT_BYTES);
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (wb.strb[i]) begin
        if (burst.resp == AXI_RESP_OKAY) mem[base+addr_t'(i)] = wb.data[8*i+:8];
        if (sb != null) sb.on_write(base + addr_t'(i), wb.data[8*i+:8], burst.resp);
      end
    end
  endfunction

  function void match_writes();
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      wbeat_t wb = w_q.pop_front();
      burst_t burst = aw_q[0];
      bit last_expected = (w_beat == burst.len);
      if (wb.last != last_expected) begin
        errors++;
        $error("AXI memory: WLAST %0b on beat %0d of burst at %h len %0d", wb.last, w_beat,
               burst.addr, burst.len);
      end
      store_beat(burst, w_beat, wb);
      if (last_expected || wb.last) begin
        burst.due = cycle + longint'(rand_range(b_lat_min, b_lat_max));
        b_q[burst.id].push_back(burst);
        void'(aw_q.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Response picking
  // ---------------------------------------------------------------------------
  function int pick_id(bit due[NUM_IDS]);
    int ready_ids[$];
    foreach (due[i]) if (due[i]) ready_ids.push_back(i);
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom_range(ready_ids.size() - 1, 0)];
  endfunction

  function int pick_read();
    bit due[NUM_IDS];
    foreach (rd_q[i]) due[i] = rd_q[i].size() > 0 && rd_q[i][0].due <= cycle;
    return pick_id(due);
  endfunction

  function int pick_write_response();
    bit due[NUM_IDS];
    foreach (b_q[i]) due[i] = b_q[i].size() > 0 && b_q[i][0].due <= cycle;
    return pick_id(due);
  endfunction

  function void present_r(bit [AXI_ID_W-1:0] id);
    burst_t burst = rd_q[id][0];
    addr_t  base = burst.addr + addr_t'(r_beat * AXI_BEAT_BYTES);
    bit [AXI_DATA_W-1:0] data;
    for (int i = 0; i < AXI_BEAT_BYTES; i++) begin
      if (!mem.exists(base + addr_t'(i))) unwritten_reads++;
      data[8*i+:8] = peek(base + addr_t'(i));
    end
    vif.rvalid <= 1'b1;
    vif.rid    <= id;
    vif.rdata  <= data;
    vif.rresp  <= burst.resp;
    vif.rlast  <= (r_beat == burst.len);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  function void step();
    burst_t burst;
    cycle++;
    if (!vif.i_rst_n) begin
      clear();
      drive_idle();
      return;
    end

    // Address handshakes
    if (vif.arvalid && vif.arready) begin
      burst.id   = vif.arid;
      burst.addr = vif.araddr;
      burst.len  = int'(vif.arlen);
      burst.resp = lookup_resp(vif.araddr, int'(vif.arlen), 1'b1);
      burst.due  = cycle + longint'(rand_range(rd_lat_min, rd_lat_max));
      rd_q[vif.arid].push_back(burst);
      rd_log.push_back(vif.araddr);
      rd_bursts++;
      if (burst.resp != AXI_RESP_OKAY) rd_err_bursts++;
    end
    if (vif.awvalid && vif.awready) begin
      burst.id   = vif.awid;
      burst.addr = vif.awaddr;
      burst.len  = int'(vif.awlen);
      burst.resp = lookup_resp(vif.awaddr, int'(vif.awlen), 1'b0);
      burst.due  = 0;
      aw_q.push_back(burst);
      wr_log.push_back(vif.awaddr);
      wr_bursts++;
      if (burst.resp != AXI_RESP_OKAY) wr_err_bursts++;
    end
    if (vif.wvalid && vif.wready) begin
      wbeat_t wb;
      check_known(vif.wdata, vif.wstrb);
      wb.data = vif.wdata;
      wb.strb = vif.wstrb;
      wb.last = vif.wlast;
      w_q.push_back(wb);
    end
    match_writes();

    // Response handshakes
    if (vif.rvalid && vif.rready) begin
      if (r_beat == rd_q[r_id][0].len) begin
        void'(rd_q[r_id].pop_front());
        r_busy = 1'b0;
        r_beat = 0;
      end else begin
        r_beat++;
      end
    end
    if (vif.bvalid && vif.bready) begin
      void'(b_q[vif.bid].pop_front());
    end

    // Read data, in order within an ID
    if (vif.rvalid && !vif.rready) begin
      // hold
    end else if (r_busy && !chance(r_gap_pct)) begin
      present_r(r_id);
    end else if (!r_busy) begin
      int id = pick_read();
      if (id >= 0) begin
        r_id   = AXI_ID_W'(id);
        r_beat = 0;
        r_busy = 1'b1;
        present_r(r_id);
      end else begin
        vif.rvalid <= 1'b0;
      end
    end else begin
      vif.rvalid <= 1'b0;
    end

    // Write responses, in order within an ID
    if (!(vif.bvalid && !vif.bready)) begin
      int id = pick_write_response();
      if (id >= 0) begin
        vif.bvalid <= 1'b1;
        vif.bid    <= AXI_ID_W'(id);
        vif.bresp  <= b_q[id][0].resp;
      end else begin
        vif.bvalid <= 1'b0;
      end
    end

    // Address and data ready
    vif.awready <= chance(aw_ready_pct);
    if (w_stall_period != 0 && (cycle - w_stall_from) % longint'(w_stall_period) < longint'(w_stall_low))
      vif.wready <= 1'b0;
    else vif.wready <= chance(w_ready_pct);
    vif.arready <= chance(ar_ready_pct);
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.i_clk);
      step();
    end
  endtask

endclass
