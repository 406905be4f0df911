// =============================================================================
// tb_comp_mem.sv : AXI client memory model for the compounder testbench
// =============================================================================

module tb_comp_mem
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
  int           ready_pct = 100;
  int           lat_min = 1;
  int           lat_max = 1;
  int           rd_err_burst = -1;
  int           wr_err_burst = -1;
  logic   [1:0] err_resp = AXI_RESP_SLVERR;
  longint       win_lo                     [$];
  longint       win_hi                     [$];

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  int           errors;
  int           rd_bursts;
  int           wr_bursts;
  longint       cycle;

  initial begin
    errors    = 0;
    rd_bursts = 0;
    wr_bursts = 0;
    cycle     = 0;
  end

  logic [AXI_DATA_W-1:0] mem[longint];

  function automatic logic [AXI_DATA_W-1:0] read_beat(input longint addr);
    return mem.exists(addr >> 5) ? mem[addr>>5] : {8{POISON}};
  endfunction

  function automatic void write_beat(input longint addr, input logic [AXI_DATA_W-1:0] data);
    mem[addr>>5] = data;
  endfunction

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  function automatic bit coin(input int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic void fail(input string msg);
    errors++;
    $error("tb_comp_mem: %s", msg);
  endfunction

  function automatic bit in_window(input longint addr);
    foreach (win_lo[i]) begin
      if (addr >= win_lo[i] && addr + longint'(BURST_BYTES) <= win_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  typedef struct {
    longint     addr;
    int         beats;
    longint     due;
    logic [1:0] resp;
  } burst_t;

  burst_t rd_q[$];
  burst_t wr_q[$];
  burst_t b_q [$];

  function automatic int outstanding();
    return rd_q.size() + wr_q.size() + b_q.size();
  endfunction

  // The model processes keep their queues with blocking updates
  /* verilator lint_off BLKSEQ */

  // ---------------------------------------------------------------------------
  // Reads, in order on the one ID
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ar_ready <= 1'b0;
      o_r_valid  <= 1'b0;
      rd_q.delete();
    end else begin
      burst_t b;
      cycle++;

      if (i_ar_valid && o_ar_ready) begin
        b.addr  = longint'(i_ar.addr);
        b.beats = int'(i_ar.len) + 1;
        b.due   = cycle + longint'(latency());
        b.resp  = (rd_bursts == rd_err_burst) ? err_resp : AXI_RESP_OKAY;
        if (i_ar.len != AXI_LEN_W'(BURST_BEATS - 1)) fail($sformatf("AR len %0d", i_ar.len));
        if ((b.addr % longint'(BURST_BYTES)) != 0) fail($sformatf("AR addr %h", i_ar.addr));
        if (i_ar.id != RD_ID_COMP) fail($sformatf("AR id %0d", i_ar.id));
        rd_q.push_back(b);
        rd_bursts++;
      end
      o_ar_ready <= coin(ready_pct);

      o_r_valid  <= 1'b0;
      if (rd_q.size() != 0 && rd_q[0].due <= cycle && coin(ready_pct)) begin
        o_r_valid <= 1'b1;
        o_r.id    <= RD_ID_COMP;
        o_r.data  <= read_beat(rd_q[0].addr);
        o_r.resp  <= rd_q[0].resp;
        o_r.last  <= (rd_q[0].beats == 1);
        rd_q[0].addr += longint'(AXI_BEAT_BYTES);
        rd_q[0].beats--;
        if (rd_q[0].beats == 0) void'(rd_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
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
        if (i_aw.id != WR_ID_COMP) fail($sformatf("AW id %0d", i_aw.id));
        if ((b.addr % longint'(BURST_BYTES)) != 0) fail($sformatf("AW addr %h", i_aw.addr));
        if (!in_window(b.addr)) fail($sformatf("AW addr %h outside the job's buffers", i_aw.addr));
        wr_q.push_back(b);
        wr_bursts++;
      end
      o_aw_ready <= coin(ready_pct);

      if (i_w_valid && o_w_ready) begin
        if (wr_q.size() == 0) begin
          fail("W beat ahead of its AW");
        end else begin
          if (i_w.strb != '1) fail("W strobes not all set");
          write_beat(wr_q[0].addr, i_w.data);
          wr_q[0].addr += longint'(AXI_BEAT_BYTES);
          wr_q[0].beats--;
          if (i_w.last != (wr_q[0].beats == 0)) fail("WLAST misplaced");
          if (wr_q[0].beats == 0) begin
            b = wr_q.pop_front();
            b.due = cycle + longint'(latency());
            b_q.push_back(b);
          end
        end
      end
      o_w_ready <= coin(ready_pct);

      o_b_valid <= 1'b0;
      if (b_q.size() != 0 && b_q[0].due <= cycle) begin
        b = b_q.pop_front();
        o_b_valid <= 1'b1;
        o_b.id    <= WR_ID_COMP;
        o_b.resp  <= b.resp;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
