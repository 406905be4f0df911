// =============================================================================
// rdg_bus_monitor.svh : write windows and job end bound
// =============================================================================

class rdg_bus_monitor;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  // Limits have one more bit, so a window can end at 2^40
  typedef struct {
    addr_t             base;
    bit [AXI_ADDR_W:0] limit;
    string             name;
  } window_t;

  // Abort takes effect up to this many cycles late, after the per-job constants
  localparam int ABORT_DELAY = 320;

  virtual rdg_axi_if vif;
  virtual rdg_apb_if apb;
  virtual rdg_afe_if afe;
  bit                windows_on;
  window_t           windows [NUM_WCLIENTS][$];
  int                errors;
  int                max_reports = 8;

  // Events that the end bound counts from, in testbench cycles
  longint            cycle;
  longint            last_response;
  longint            last_event;
  longint            worst_gap;
  int                status_writes;
  longint            status_cycles[$];
  // Cleared by the self-test, whose requester is not the block
  bit                block_rules = 1'b1;

  function new(virtual rdg_axi_if bus, virtual rdg_apb_if apb_bus, virtual rdg_afe_if afe_bus);
    vif = bus;
    apb = apb_bus;
    afe = afe_bus;
  endfunction

  // ---------------------------------------------------------------------------
  // Windows of each write ID
  // ---------------------------------------------------------------------------
  function void allow(int id, addr_t base, bit [AXI_ADDR_W:0] limit, string name);
    window_t window;
    window.base  = base;
    window.limit = limit;
    window.name  = name;
    windows[id].push_back(window);
  endfunction

  function void clear();
    foreach (windows[i]) windows[i].delete();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("BUS MONITOR: %s", text);
  endfunction

  function void check_aw(int id, addr_t addr, int len);
    addr_t last;
    if (!windows_on) return;
    last = addr + addr_t'((len + 1) * AXI_BEAT_BYTES) - 1;
    for (int i = 0; i < windows[id].size(); i++)
      if (addr >= windows[id][i].base && {1'b0, last} < windows[id][i].limit) return;
    fail($sformatf("write ID %0d burst at %h, %0d beats, outside the declared buffers", id, addr, len + 1));
  endfunction

  // Status writes carry exactly the eight status bytes
  function void check_status_beat(bit [AXI_STRB_W-1:0] strb);
    if (block_rules && strb != AXI_STRB_W'(32'h00FF_0000)) fail($sformatf("status write with strobes %h", strb));
  endfunction

  // ---------------------------------------------------------------------------
  // End bound
  // ---------------------------------------------------------------------------
  // An APB write (tail, abort, restart) or an AFE event can also end a wait,
  // so each counts as an event. An abort may be held for the constants.
  function void note_event(longint delay = 0);
    if (cycle + delay > last_event) last_event = cycle + delay;
  endfunction

  function void on_status_aw(addr_t addr);
    longint from = (last_response > last_event) ? last_response : last_event;
    longint gap = cycle - from;
    status_writes++;
    status_cycles.push_back(cycle);
    if (gap > worst_gap) worst_gap = gap;
    if (block_rules && gap > longint'(JOB_END_BOUND))
      fail($sformatf("status write to %h presented at cycle %0d, %0d cycles after the last response or event, bound %0d",
                     addr, cycle, gap, JOB_END_BOUND));
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  bit                  aw_seen;
  int                  since_strobe;
  int                  aw_ids  [$];
  int                  aw_beats[$];
  bit [AXI_STRB_W-1:0] w_strbs [$];

  // W beats may arrive ahead of their AW, so both are queued and paired
  function void match_beats();
    while (aw_ids.size() > 0 && w_strbs.size() > 0) begin
      bit [AXI_STRB_W-1:0] strb = w_strbs.pop_front();
      if (aw_ids[0] == WR_ID_STATUS) check_status_beat(strb);
      aw_beats[0]--;
      if (aw_beats[0] == 0) begin
        void'(aw_ids.pop_front());
        void'(aw_beats.pop_front());
      end
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.i_clk);
      cycle++;
      if (!vif.i_rst_n) begin
        aw_seen = 1'b0;
        aw_ids.delete();
        aw_beats.delete();
        w_strbs.delete();
        continue;
      end
      if (vif.awvalid && !aw_seen) begin
        check_aw(int'(vif.awid), addr_t'(vif.awaddr), int'(vif.awlen));
        if (vif.awid == WR_ID_STATUS) on_status_aw(addr_t'(vif.awaddr));
      end
      aw_seen = vif.awvalid && !vif.awready;
      if (vif.awvalid && vif.awready) begin
        aw_ids.push_back(int'(vif.awid));
        aw_beats.push_back(int'(vif.awlen) + 1);
      end
      if (vif.wvalid && vif.wready) w_strbs.push_back(vif.wstrb);
      match_beats();
      if ((vif.rvalid && vif.rready) || (vif.bvalid && vif.bready)) last_response = cycle;
      if (apb.psel && apb.penable && apb.pwrite && apb.pready)
        note_event(apb.paddr == 12'h008 ? longint'(ABORT_DELAY) : 0);
      if (afe.acq_start) note_event();
      if (afe.frame) begin
        if (since_strobe != AFE_PHASES) note_event();
        since_strobe = 1;
      end else begin
        if (since_strobe == AFE_PHASES) note_event();
        since_strobe++;
      end
    end
  endtask

endclass
