// =============================================================================
// tb_dma_mem.sv : AXI client memory model for the DMA testbench
// =============================================================================

module tb_dma_mem
  import rdg_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_ar_valid,
    input  axi_ax_t i_ar,
    output logic    o_ar_ready,
    output logic    o_r_valid,
    output axi_r_t  o_r,
    input  logic    i_aw_valid,
    input  axi_ax_t i_aw,
    output logic    o_aw_ready,
    input  logic    i_w_valid,
    input  axi_w_t  i_w,
    output logic    o_w_ready,
    output logic    o_b_valid,
    output axi_b_t  o_b
);

  localparam logic [31:0] POISON = 32'hDEAD_BEEF;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int                      ready_pct = 100;
  // WREADY alone: a random share (-1 takes ready_pct), then a low window of
  // w_low_cycles either at the start of every w_period cycles or after each
  // beat that leaves w_hold_left beats in its burst (0 and -1 for none)
  int                      w_ready_pct = -1;
  int                      w_low_cycles = 0;
  int                      w_period = 0;
  int                      w_hold_left = -1;
  longint                  w_hold_end = 0;
  int                      lat_min = 1;
  int                      lat_max = 1;
  bit                      interleave = 1'b0;
  int                      rd_err_burst = -1;
  int                      wr_err_burst = -1;
  logic   [           1:0] err_resp = AXI_RESP_SLVERR;
  longint                  rd_lo = 0;
  longint                  rd_hi = 0;
  longint                  wr_lo = 0;
  longint                  wr_hi = 0;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  int                      errors = 0;
  int                      rd_bursts = 0;
  int                      rd_pass_first = 0;
  int                      wr_bursts = 0;
  longint                  cycle = 0;

  // ---------------------------------------------------------------------------
  // Storage, one 256-bit word per beat address
  // ---------------------------------------------------------------------------
  logic   [AXI_DATA_W-1:0] mem                        [longint];

  function automatic void poke(input longint addr, input logic [31:0] value);
    longint key;
    logic [AXI_DATA_W-1:0] word;
    key = addr >> 5;
    word = mem.exists(key) ? mem[key] : {8{POISON}};
    word[32*((addr>>2)&7)+:32] = value;
    mem[key] = word;
  endfunction

  function automatic logic [31:0] peek(input longint addr);
    longint key;
    key = addr >> 5;
    if (!mem.exists(key)) begin
      return POISON;
    end
    return mem[key][32*((addr>>2)&7)+:32];
  endfunction

  function automatic void clear(input longint lo, input longint hi);
    for (longint a = lo; a < hi; a += AXI_BEAT_BYTES) begin
      mem.delete(a >> 5);
    end
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_beat(input longint addr);
    return mem.exists(addr >> 5) ? mem[addr>>5] : {8{POISON}};
  endfunction

  function automatic int outstanding();
    int n;
    n = wr_q.size() + b_q.size();
    foreach (rd_q[i]) n += rd_q[i].size();
    return n;
  endfunction

  // Decides WREADY of the next cycle
  function automatic bit w_window_low();
    return ((w_period > 0) && ((cycle % w_period) < w_low_cycles)) || (cycle < w_hold_end);
  endfunction

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  function automatic bit coin(input int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("tb_dma_mem: %s", msg);
  endtask

  // ---------------------------------------------------------------------------
  // Read bursts, one queue per ID
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     addr;
    int         beats;
    longint     due;
    logic [1:0] resp;
  } burst_t;

  burst_t rd_q   [1<<AXI_ID_W] [$];
  burst_t wr_q   [          $];
  burst_t b_q    [          $];
  int     r_lock;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ar_ready <= 1'b0;
      o_r_valid  <= 1'b0;
      r_lock = -1;
      foreach (rd_q[i]) rd_q[i].delete();
    end else begin
      burst_t                  b;
      int                      pick;
      int                      eligible[$];
      logic   [AXI_DATA_W-1:0] flip;

      cycle++;
      eligible.delete();

      // Address
      if (i_ar_valid && o_ar_ready) begin
        b.addr  = longint'(i_ar.addr);
        b.beats = int'(i_ar.len) + 1;
        b.due   = cycle + latency();
        b.resp  = (rd_bursts == rd_err_burst) ? err_resp : AXI_RESP_OKAY;
        if (i_ar.len != AXI_LEN_W'(BURST_BEATS - 1)) fail($sformatf("AR len %0d", i_ar.len));
        if ((b.addr % BURST_BYTES) != 0) fail($sformatf("AR addr %h", i_ar.addr));
        if (b.addr < rd_lo || b.addr + BURST_BYTES > rd_hi) begin
          fail($sformatf("AR addr %h outside the source matrix", i_ar.addr));
        end
        // Bursts of a pass take the read IDs in turn
        if (int'(i_ar.id) != int'(RD_ID_DMA_BASE) + (rd_bursts - rd_pass_first) % RD_DMA_IDS) begin
          fail($sformatf("AR id %0d on burst %0d of the pass", i_ar.id, rd_bursts - rd_pass_first));
        end
        rd_q[i_ar.id].push_back(b);
        rd_bursts++;
      end
      o_ar_ready <= coin(ready_pct);

      // Data, out of order across IDs
      o_r_valid  <= 1'b0;
      if (coin(ready_pct)) begin
        foreach (rd_q[i]) begin
          if (rd_q[i].size() != 0 && rd_q[i][0].due <= cycle) eligible.push_back(i);
        end
        pick = -1;
        if (!interleave && r_lock >= 0) begin
          pick = r_lock;
        end else if (eligible.size() != 0) begin
          pick = eligible[$urandom_range(eligible.size()-1, 0)];
        end
        if (pick >= 0) begin
          // A failed burst returns the complement of the memory, so a beat of
          // it that reaches the stream fails the data check
          flip = {AXI_DATA_W{rd_q[pick][0].resp != AXI_RESP_OKAY}};

          o_r_valid <= 1'b1;
          o_r.id    <= AXI_ID_W'(pick);
          o_r.data  <= read_beat(rd_q[pick][0].addr) ^ flip;
          o_r.resp  <= rd_q[pick][0].resp;
          o_r.last  <= (rd_q[pick][0].beats == 1);
          rd_q[pick][0].addr += AXI_BEAT_BYTES;
          rd_q[pick][0].beats--;
          if (rd_q[pick][0].beats == 0) begin
            void'(rd_q[pick].pop_front());
            r_lock = -1;
          end else begin
            r_lock = pick;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write bursts
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_aw_ready <= 1'b0;
      o_w_ready  <= 1'b0;
      o_b_valid  <= 1'b0;
      wr_q.delete();
      b_q.delete();
    end else begin
      burst_t b;

      if (i_aw_valid && o_aw_ready) begin
        b.addr  = longint'(i_aw.addr);
        b.beats = int'(i_aw.len) + 1;
        b.due   = 0;
        b.resp  = (wr_bursts == wr_err_burst) ? err_resp : AXI_RESP_OKAY;
        if (i_aw.len != AXI_LEN_W'(BURST_BEATS - 1)) fail($sformatf("AW len %0d", i_aw.len));
        if (i_aw.id != WR_ID_DMA) fail($sformatf("AW id %0d", i_aw.id));
        if (b.addr < wr_lo || b.addr + BURST_BYTES > wr_hi) begin
          fail($sformatf("AW addr %h outside the destination matrix", i_aw.addr));
        end
        wr_q.push_back(b);
        wr_bursts++;
      end
      o_aw_ready <= coin(ready_pct);

      if (i_w_valid && o_w_ready) begin
        if (wr_q.size() == 0) begin
          fail("W beat ahead of its AW");
        end else begin
          logic [AXI_DATA_W-1:0] word;
          word = read_beat(wr_q[0].addr);
          for (int i = 0; i < AXI_STRB_W; i++) begin
            if (i_w.strb[i]) word[8*i+:8] = i_w.data[8*i+:8];
          end
          mem[wr_q[0].addr>>5] = word;
          wr_q[0].addr += AXI_BEAT_BYTES;
          wr_q[0].beats--;
          if (i_w.last != (wr_q[0].beats == 0)) fail("WLAST misplaced");
          if (wr_q[0].beats == w_hold_left) w_hold_end = cycle + w_low_cycles;
          if (wr_q[0].beats == 0) begin
            b = wr_q.pop_front();
            b.due = cycle + latency();
            b_q.push_back(b);
          end
        end
      end
      o_w_ready <= coin((w_ready_pct < 0) ? ready_pct : w_ready_pct) && !w_window_low();

      o_b_valid <= 1'b0;
      if (b_q.size() != 0 && b_q[0].due <= cycle) begin
        b = b_q.pop_front();
        o_b_valid <= 1'b1;
        o_b.id    <= WR_ID_DMA;
        o_b.resp  <= b.resp;
      end
    end
  end

endmodule
