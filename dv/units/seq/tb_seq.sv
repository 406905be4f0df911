// =============================================================================
// tb_seq.sv : job sequencer testbench with engine and memory models
// =============================================================================

`timescale 1ns / 1ps

module tb_seq #(
    parameter bit SINC_EN = 1'b1
);

  import rdg_pkg::*;
  import rdg_reg_pkg::*;
  import rdg_seq_pkg::*;
  import rdg_engine_pkg::*;

  localparam int FFT_MAX_LOG2 = 10;
  localparam int GUARD_WINS = rdg_axi_pkg::GUARD_WINS;
  localparam int WATCHDOG = 400_000;
  localparam int BOUND = JOB_END_BOUND;
  localparam int EMPTY_PASS_GAP = 5;
  localparam int PASS4_GAP = 3;

  localparam logic [AXI_ADDR_W-1:0] DESC_BASE = 40'h00_1000_0000;
  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h00_2000_0000;
  localparam logic [AXI_ADDR_W-1:0] BUF_BASE = 40'h00_4000_0000;
  localparam int RING_STRIDE = 1024 + 256 * 1024;
  localparam int DESC_COUNT = 16;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #6.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  // ===========================================================================
  // DUT signals
  // ===========================================================================
  desc_cfg_t                                              desc_cfg;
  ring_cfg_t                                              ring_cfg;
  geom_cfg_t                                              geom_cfg;
  fft_sched_t                                             fft_sched;
  logic                                                   abort;
  logic                                                   seq_restart;
  logic                                                   job_sat;
  logic                                                   frame_start;
  reg_events_t                                            events;
  reg_status_t                                            status;
  logic                                                   ar_valid;
  axi_ax_t                                                ar;
  logic                                                   ar_ready;
  logic                                                   r_valid;
  axi_r_t                                                 r;
  logic                                                   aw_valid;
  axi_ax_t                                                aw;
  logic                                                   aw_ready;
  logic                                                   w_valid;
  axi_w_t                                                 w;
  logic                                                   w_ready;
  logic                                                   b_valid;
  axi_b_t                                                 b;
  guard_win_t                                             guard_acq     [GUARD_WINS];
  guard_win_t                                             guard_status  [GUARD_WINS];
  guard_win_t                                             guard_comp    [GUARD_WINS];
  guard_win_t                                             guard_dma     [GUARD_WINS];
  logic                                                   guard_fault;
  wclient_e                                               guard_client;
  slot_entry_t                                            slots         [ MAX_SLOTS];
  logic                      [                SLOT_W-1:0] slot_oldest;
  logic                      [                  SLOT_W:0] slot_used;
  logic                      [             ACQ_NUM_W-1:0] acq_next_num;
  logic                                                   slot_release;
  logic                                                   eng_start;
  logic                                                   eng_flush;
  logic                                                   eng_stop;
  engine_cfg_t                                            eng_cfg;
  rdg_stolt_pkg::job_const_t                              job_const;
  logic                                                   eng_pass_done;
  logic                                                   eng_rd_done;
  logic                                                   eng_idle;
  logic                                                   eng_err;
  logic                      [                       1:0] eng_err_resp;
  logic                                                   comp_start;
  logic                                                   comp_flush;
  logic                                                   comp_stop;
  comp_cfg_t                                              comp_cfg;
  logic                                                   comp_done;
  logic                                                   comp_idle;
  logic                                                   comp_err;
  logic                      [                       1:0] comp_err_resp;
  logic                                                   rcp_req;
  logic                      [ rdg_stolt_pkg::MANT_W-1:0] rcp_mant;
  logic                                                   rcp_valid;
  logic                      [rdg_stolt_pkg::RECIP_W-1:0] rcp_recip;

  // ===========================================================================
  // DUT and slot table
  // ===========================================================================
  rdg_seq #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .SINC_EN     (SINC_EN),
      .COMPOUND_EN (1'b1)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_desc_cfg     (desc_cfg),
      .i_ring_cfg     (ring_cfg),
      .i_geom_cfg     (geom_cfg),
      .i_fft_sched    (fft_sched),
      .i_abort        (abort),
      .i_seq_restart  (seq_restart),
      .i_job_sat      (job_sat),
      .o_frame_start  (frame_start),
      .o_events       (events),
      .o_status       (status),
      .o_ar_valid     (ar_valid),
      .o_ar           (ar),
      .i_ar_ready     (ar_ready),
      .i_r_valid      (r_valid),
      .i_r            (r),
      .o_aw_valid     (aw_valid),
      .o_aw           (aw),
      .i_aw_ready     (aw_ready),
      .o_w_valid      (w_valid),
      .o_w            (w),
      .i_w_ready      (w_ready),
      .i_b_valid      (b_valid),
      .i_b            (b),
      .o_guard_acq    (guard_acq),
      .o_guard_status (guard_status),
      .o_guard_comp   (guard_comp),
      .o_guard_dma    (guard_dma),
      .i_guard_fault  (guard_fault),
      .i_guard_client (guard_client),
      .i_slots        (slots),
      .i_slot_oldest  (slot_oldest),
      .i_slot_used    (slot_used),
      .i_acq_next_num (acq_next_num),
      .o_slot_release (slot_release),
      .o_eng_start    (eng_start),
      .o_eng_flush    (eng_flush),
      .o_eng_stop     (eng_stop),
      .o_eng_cfg      (eng_cfg),
      .o_const        (job_const),
      .i_eng_pass_done(eng_pass_done),
      .i_eng_rd_done  (eng_rd_done),
      .i_eng_idle     (eng_idle),
      .i_eng_err      (eng_err),
      .i_eng_err_resp (eng_err_resp),
      .o_comp_start   (comp_start),
      .o_comp_flush   (comp_flush),
      .o_comp_stop    (comp_stop),
      .o_comp_cfg     (comp_cfg),
      .i_comp_done    (comp_done),
      .i_comp_idle    (comp_idle),
      .i_comp_err     (comp_err),
      .i_comp_err_resp(comp_err_resp),
      .o_rcp_valid    (rcp_req),
      .o_rcp_mant     (rcp_mant),
      .i_rcp_valid    (rcp_valid),
      .i_rcp_recip    (rcp_recip)
  );

  logic              acq_start;
  logic [ LEN_W-1:0] acq_len;
  logic              acq_keep;
  logic [SLOT_W-1:0] acq_newest;
  logic              acq_outcome;
  logic [SLOT_W-1:0] acq_outcome_slot;
  logic              acq_outcome_damaged;
  logic              evt_filled;
  logic              evt_dropped;
  logic              evt_damaged;

  rdg_slot_table u_slots (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_ring_slots     (ring_cfg.slots),
      .i_start          (acq_start),
      .i_start_len      (acq_len),
      .o_start_keep     (acq_keep),
      .o_newest         (acq_newest),
      .i_outcome        (acq_outcome),
      .i_outcome_slot   (acq_outcome_slot),
      .i_outcome_damaged(acq_outcome_damaged),
      .i_outcome_flags  ('0),
      .o_slots          (slots),
      .o_oldest         (slot_oldest),
      .o_used_count     (slot_used),
      .o_next_num       (acq_next_num),
      .i_release        (slot_release),
      .o_evt_filled     (evt_filled),
      .o_evt_dropped    (evt_dropped),
      .o_evt_damaged    (evt_damaged)
  );

  // ===========================================================================
  // Descriptor model
  // ===========================================================================
  typedef struct {
    logic [15:0]        acq_num;
    logic               first;
    logic               last;
    logic               bmode_en;
    logic               cplx_en;
    logic signed [15:0] angle;
    logic [15:0]        speed;
    logic [10:0]        rec_len;
    logic [15:0]        demod;
    logic signed [10:0] band_lo;
    logic signed [10:0] band_hi;
    logic               sinc;
    logic signed [15:0] time_offset;
    logic [63:0]        ch_mask;
    logic [63:0]        addr[NUM_BUFS];
    logic [31:0]        size[NUM_BUFS];
    geom_cfg_t          geom;
  } tb_desc_t;

  logic     [255:0] mem      [logic        [34:0]];
  tb_desc_t         ring     [DESC_COUNT];
  int               tail = 0;

  function automatic int axial(input int len);
    int n = 64;
    while (n < len) n = n * 2;
    return n;
  endfunction

  function automatic int need_shift(input int buffer);
    case (buffer)
      BUF_ACCUM: return 10;
      BUF_BMODE: return 7;
      default:   return 9;
    endcase
  endfunction

  // A clean job of length len using its own buffer set
  function automatic tb_desc_t make_desc(input int acq_num, input int len, input bit first,
                                         input bit last);
    tb_desc_t d;
    int n = axial(len);
    d.acq_num  = 16'(acq_num);
    d.first    = first;
    d.last     = last;
    d.bmode_en = 1'b1;
    d.cplx_en  = 1'b0;
    d.angle    = 16'sd1200;
    d.speed    = 16'd1540;
    d.rec_len  = 11'(len);
    d.demod    = 16'd8192;
    d.band_lo  = -11'(n / 2);
    d.band_hi  = 11'(n / 2 - 1);
    d.sinc     = 1'b1;
    d.time_offset = -16'sd248;
    d.ch_mask  = '1;
    d.geom     = '{pitch: 16'd5033, adc_rate: 16'd19531};
    for (int k = 0; k < NUM_BUFS; k++) begin
      d.addr[k] = 64'(BUF_BASE) + 64'(k) * 64'h100_0000;
      d.size[k] = 32'(n) << need_shift(k);
    end
    return d;
  endfunction

  function automatic int band_width(input tb_desc_t d);
    return int'(d.band_hi) - int'(d.band_lo) + 1;
  endfunction

  function automatic longint buf_need(input tb_desc_t d, input int k);
    if (k == BUF_SCRATCH_B) return longint'(band_width(d)) << 9;
    return longint'(axial(int'(d.rec_len))) << need_shift(k);
  endfunction

  function automatic bit buf_used(input tb_desc_t d, input int k);
    case (k)
      BUF_ACCUM: return !(d.first && d.last);
      BUF_BMODE: return d.bmode_en && d.last;
      BUF_CPLX:  return d.cplx_en && d.last;
      default:   return 1'b1;
    endcase
  endfunction

  function automatic bit spans_meet(input longint a0, input longint a1, input longint b0,
                                    input longint b1);
    return (a0 < b1) && (b0 < a1);
  endfunction

  // Expected result of the checks, written from the interface datasheet
  function automatic status_code_e model_check(input tb_desc_t d);
    int     len = int'(d.rec_len);
    int     n;
    int     bits = 0;
    longint top = longint'(1) << 40;
    longint ring_bytes = longint'(ring_cfg.stride) * longint'(ring_cfg.slots);
    if (len < 64 || len > 1024 || (len % 16) != 0) return ST_ERR_LEN;
    n = axial(len);
    if (d.angle > 5461 || d.angle < -5461) return ST_ERR_ANGLE;
    if (d.speed < 1000 || d.speed > 2000) return ST_ERR_SPEED;
    if (longint'(d.geom.pitch) * longint'(d.geom.adc_rate) < (longint'(d.speed) << 14) ||
        longint'(d.geom.pitch) * longint'(d.geom.adc_rate) >= (longint'(d.speed) << 18))
      return ST_ERR_GEOMETRY;
    if (d.demod == 0 || d.demod >= 32768) return ST_ERR_DEMOD;
    if (int'(d.band_lo) < -n || int'(d.band_hi) > n - 1 || d.band_lo > d.band_hi ||
        (int'(d.band_lo) % 32) != 0 || ((int'(d.band_hi) + 1) % 32) != 0)
      return ST_ERR_BAND;
    for (int c = 0; c < 64; c++) bits += int'(d.ch_mask[c]);
    if (bits < 2) return ST_ERR_MASK;
    for (int k = 0; k < NUM_BUFS; k++)
    if (buf_used(d, k) && ((d.addr[k] % 4096) != 0 || (d.addr[k] >> 40) != 0)) return ST_ERR_ALIGN;
    for (int k = 0; k < NUM_BUFS; k++)
    if (buf_used(
            d, k
        ) && ((longint'(d.size[k]) < buf_need(
            d, k
        )) || (longint'(d.addr[k]) + longint'(d.size[k]) > top)))
      return ST_ERR_SMALL;
    for (int k = 0; k < NUM_BUFS; k++) begin
      if (!buf_used(d, k)) continue;
      for (int o = k + 1; o < NUM_BUFS; o++)
      if (buf_used(
              d, o
          ) && spans_meet(
              longint'(d.addr[k]),
              longint'(d.addr[k]) + d.size[k],
              longint'(d.addr[o]),
              longint'(d.addr[o]) + d.size[o]
          ))
        return ST_ERR_OVERLAP;
      if (spans_meet(
              longint'(d.addr[k]),
              longint'(d.addr[k]) + d.size[k],
              longint'(DESC_BASE),
              longint'(DESC_BASE) + 128 * DESC_COUNT
          ) || spans_meet(
              longint'(d.addr[k]),
              longint'(d.addr[k]) + d.size[k],
              longint'(ring_cfg.base),
              longint'(ring_cfg.base) + ring_bytes
          ))
        return ST_ERR_OVERLAP;
    end
    return ST_DONE;
  endfunction

  function automatic logic [34:0] beat_of(input logic [AXI_ADDR_W-1:0] addr);
    return addr[AXI_ADDR_W-1:5];
  endfunction

  function automatic void store_desc(input int index, input tb_desc_t d);
    logic [1023:0] raw = '0;
    logic [AXI_ADDR_W-1:0] entry = DESC_BASE + AXI_ADDR_W'(index * 128);
    raw[15:0]    = d.acq_num;
    raw[16]      = d.first;
    raw[17]      = d.last;
    raw[18]      = d.bmode_en;
    raw[19]      = d.cplx_en;
    raw[20]      = d.sinc;
    raw[47:32]   = d.angle;
    raw[63:48]   = d.speed;
    raw[74:64]   = d.rec_len;
    raw[95:80]   = d.demod;
    raw[106:96]  = d.band_lo;
    raw[122:112] = d.band_hi;
    raw[191:128] = d.ch_mask;
    raw[207:192] = d.time_offset;
    for (int k = 0; k < NUM_BUFS; k++) begin
      raw[(32+16*k)*8+:64]   = d.addr[k];
      raw[(32+16*k+8)*8+:32] = d.size[k];
    end
    for (int q = 0; q < 4; q++) begin
      mem[beat_of(entry)+35'(q)] = raw[256*q+:256];
    end
    ring[index] = d;
  endfunction

  function automatic logic [63:0] status_of(input int index);
    logic [AXI_ADDR_W-1:0] entry = DESC_BASE + AXI_ADDR_W'(index * 128);
    return mem[beat_of(entry)+35'(3)][128+:64];
  endfunction

  // The geometry registers are those of the descriptor's own fetch
  task automatic push_desc(input tb_desc_t d);
    geom_cfg = d.geom;
    store_desc(tail, d);
    tail = (tail + 1) % DESC_COUNT;
    @(negedge clk);
    desc_cfg.tail = 13'(tail);
  endtask

  // ===========================================================================
  // Memory model: descriptor reads and status writes
  // ===========================================================================
  int fetch_err_index = -1;
  int status_err_index = -1;
  int ready_pct = 80;
  int fetches = 0;
  int last_event = 0;
  int status_writes = 0;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    at;
  } read_req_t;

  read_req_t read_q[$];

  always @(negedge clk) begin
    ar_ready <= rst_n && (($urandom % 100) < ready_pct);
    aw_ready <= rst_n && (($urandom % 100) < ready_pct);
    w_ready  <= rst_n && (($urandom % 100) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && ar_valid && ar_ready) begin
      read_q.push_back('{addr: ar.addr, at: cycle + 8 + int'($urandom % 24)});
      fetches++;
      if (ar.id != RD_ID_DESC || ar.len != 8'd3) fail("descriptor read with a wrong ID or length");
    end
  end

  initial begin
    r_valid = 1'b0;
    r       = '0;
    forever begin
      @(negedge clk);
      r_valid = 1'b0;
      if (!rst_n) begin
        read_q.delete();
      end else if (read_q.size() != 0 && cycle >= read_q[0].at) begin
        automatic read_req_t req = read_q.pop_front();
        automatic int index = int'((req.addr - DESC_BASE) >> 7);
        for (int q = 0; q < 4 && rst_n; q++) begin
          r_valid = 1'b1;
          r.id    = RD_ID_DESC;
          r.data  = mem.exists(beat_of(req.addr) + 35'(q)) ? mem[beat_of(req.addr)+35'(q)] : '0;
          r.resp  = (index == fetch_err_index && q == 2) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
          r.last  = (q == 3);
          @(posedge clk);
          last_event = cycle;
          @(negedge clk);
          r_valid = 1'b0;
        end
      end
    end
  end

  // Status writes: AW, then W, then B after a delay
  logic [AXI_ADDR_W-1:0] aw_addr_q[$];
  int                    b_due_q  [$];
  logic [           1:0] b_resp_q [$];

  always @(posedge clk) begin
    if (rst_n && aw_valid && aw_ready) begin
      aw_addr_q.push_back(aw.addr);
      if (aw.id != WR_ID_STATUS || aw.len != 0) fail("status write with a wrong ID or length");
      if (!guard_status[0].en || aw.addr < guard_status[0].base ||
          aw.addr + 32 > guard_status[0].limit)
        fail("status write outside the status window");
    end
    if (rst_n && w_valid && w_ready) begin
      logic [AXI_ADDR_W-1:0] addr;
      int index;
      if (aw_addr_q.size() == 0) begin
        fail("status write data before its address");
      end else begin
        addr  = aw_addr_q.pop_front();
        index = int'((addr - DESC_BASE) >> 7);
        if (w.strb != 32'h00FF_0000 || !w.last) fail("status write strobes or last flag");
        for (int k = 0; k < 32; k++) begin
          if (w.strb[k]) mem[beat_of(addr)][8*k+:8] = w.data[8*k+:8];
        end
        status_writes++;
        b_due_q.push_back(cycle + 4 + int'($urandom % 12));
        b_resp_q.push_back((index == status_err_index) ? AXI_RESP_DECERR : AXI_RESP_OKAY);
      end
    end
  end

  initial begin
    b_valid = 1'b0;
    b       = '0;
    forever begin
      @(negedge clk);
      b_valid = 1'b0;
      if (!rst_n) begin
        b_due_q.delete();
        b_resp_q.delete();
        aw_addr_q.delete();
      end else if (b_due_q.size() != 0 && cycle >= b_due_q[0]) begin
        void'(b_due_q.pop_front());
        b_valid = 1'b1;
        b.id    = WR_ID_STATUS;
        b.resp  = b_resp_q.pop_front();
        @(posedge clk);
        last_event = cycle;
      end
    end
  end

  // ===========================================================================
  // Shared reciprocal model
  // ===========================================================================
  // The constants are not checked here, so fixed plausible results are enough.
  logic [8:0] rcp_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      rcp_pipe <= '0;
    end else begin
      rcp_pipe <= {rcp_pipe[7:0], rcp_req};
    end
  end

  assign rcp_valid = rcp_pipe[8];
  assign rcp_recip = 26'h1800000;

  // ===========================================================================
  // Engine and compounder models
  // ===========================================================================
  // A pass runs for a random time. An injected error leaves a random number of
  // responses outstanding, which arrive after the stop.
  logic  abort_drive = 1'b0;
  int    inject_pass = 0;
  int    inject_at = 0;
  string inject_kind = "";
  int    pass_min = 40;
  int    pass_max = 160;
  int    drain_max = 60;
  bit    eng_running = 0;
  bit    comp_running = 0;
  int    eng_left = 0;
  int    comp_left = 0;
  int    eng_elapsed = 0;
  int    drain_left = 0;
  bit    draining = 0;
  int    pass_seen = 0;
  int    flushes = 0;
  engine_cfg_t cfg_log[$];
  // DMA windows of each pass, GUARD_WINS entries a pass. A queue of arrays
  // would be simpler, but Verilator cannot read its elements.
  guard_win_t  win_log[$];

  task automatic pulse_fault();
    case (inject_kind)
      "eng_slverr": begin
        eng_err <= 1'b1;
        eng_err_resp <= AXI_RESP_SLVERR;
      end
      "eng_decerr": begin
        eng_err <= 1'b1;
        eng_err_resp <= AXI_RESP_DECERR;
      end
      "comp_decerr": begin
        comp_err <= 1'b1;
        comp_err_resp <= AXI_RESP_DECERR;
      end
      "guard": begin
        guard_fault  <= 1'b1;
        guard_client <= WCLIENT_DMA;
      end
      "abort": abort <= 1'b1;
      default: ;
    endcase
    draining   <= 1'b1;
    drain_left <= 1 + int'($urandom % drain_max);
  endtask

  always @(posedge clk) begin
    eng_pass_done <= 1'b0;
    eng_rd_done   <= 1'b0;
    comp_done     <= 1'b0;
    eng_err       <= 1'b0;
    comp_err      <= 1'b0;
    guard_fault   <= 1'b0;
    abort         <= abort_drive;
    if (!rst_n) begin
      eng_running  <= 1'b0;
      comp_running <= 1'b0;
      draining     <= 1'b0;
      eng_idle     <= 1'b1;
      comp_idle    <= 1'b1;
    end else begin
      if (eng_start) begin
        cfg_log.push_back(eng_cfg);
        foreach (guard_dma[w]) win_log.push_back(guard_dma[w]);
        eng_running <= 1'b1;
        eng_idle    <= 1'b0;
        eng_left    <= pass_min + int'($urandom % (pass_max - pass_min + 1));
        eng_elapsed <= 0;
        pass_seen   <= pass_seen + 1;
      end
      if (comp_start) begin
        comp_running <= 1'b1;
        comp_idle    <= 1'b0;
        comp_left    <= pass_min + int'($urandom % (pass_max - pass_min + 1));
      end

      if (eng_running && !draining) begin
        eng_elapsed <= eng_elapsed + 1;
        if (inject_pass == int'(eng_cfg.pass) + 1 && eng_elapsed == inject_at && inject_kind != "")
        begin
          pulse_fault();
        end else if (eng_left == 0) begin
          eng_running   <= 1'b0;
          eng_idle      <= 1'b1;
          eng_pass_done <= 1'b1;
          last_event    <= cycle;
        end else begin
          eng_left <= eng_left - 1;
          if (eng_cfg.pass == PASS_AXIAL && eng_left == 5) eng_rd_done <= 1'b1;
        end
      end
      if (comp_running && !draining) begin
        if (comp_left == 0) begin
          comp_running <= 1'b0;
          comp_idle    <= 1'b1;
          comp_done    <= 1'b1;
          last_event   <= cycle;
        end else begin
          comp_left <= comp_left - 1;
        end
      end

      // Containment: responses keep arriving until the drain ends
      if (draining) begin
        if (drain_left == 1) begin
          draining     <= 1'b0;
          eng_running  <= 1'b0;
          comp_running <= 1'b0;
          eng_idle     <= 1'b1;
          comp_idle    <= 1'b1;
          last_event   <= cycle;
          inject_kind  <= "";
        end
        drain_left <= drain_left - 1;
      end
      if (eng_flush) flushes <= flushes + 1;
      if (eng_flush && !draining && eng_running) begin
        eng_running  <= 1'b0;
        comp_running <= 1'b0;
        eng_idle     <= 1'b1;
        comp_idle    <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bound and event monitors
  // ===========================================================================
  int max_gap = 0;
  int job_done_events = 0;
  int job_err_events = 0;
  int stale_events = 0;
  int stop_events = 0;
  int empty_events = 0;
  int frame_starts = 0;
  int releases = 0;
  int comp_starts = 0;
  int pass_done_cycle = 0;
  int comp_done_cycle = 0;
  int aw_cycle = 0;
  bit aw_was_valid = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_valid && !aw_was_valid) begin
        aw_cycle = cycle;
        if (cycle - last_event > max_gap) max_gap = cycle - last_event;
        if (cycle - last_event > BOUND)
          fail($sformatf("status write %0d cycles after the last event", cycle - last_event));
      end
      aw_was_valid <= aw_valid;
      if (events.job_done) job_done_events++;
      if (events.job_err) job_err_events++;
      if (events.slot_stale) stale_events++;
      if (events.seq_stop) stop_events++;
      if (events.desc_empty) empty_events++;
      if (frame_start) frame_starts++;
      if (slot_release) releases++;
      if (comp_start) comp_starts++;
      if (eng_pass_done) pass_done_cycle = cycle;
      if (comp_done) comp_done_cycle = cycle;
      if (acq_start || acq_outcome || abort) last_event = cycle;
    end else begin
      aw_was_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    abort_drive = 1'b1;
    @(negedge clk);
    abort_drive = 1'b0;
  endtask

  task automatic pulse_restart();
    @(negedge clk);
    seq_restart = 1'b1;
    @(negedge clk);
    seq_restart = 1'b0;
  endtask

  // Starts an acquisition and returns its slot, or -1 when it is dropped
  task automatic acq_begin(input int len, output int slot, output int number);
    @(negedge clk);
    acq_start = 1'b1;
    acq_len   = 11'(len);
    number    = int'(acq_next_num);
    slot      = acq_keep ? int'(acq_newest) : -1;
    @(negedge clk);
    acq_start = 1'b0;
  endtask

  task automatic acq_end(input int slot, input bit damaged);
    @(negedge clk);
    acq_outcome         = 1'b1;
    acq_outcome_slot    = SLOT_W'(slot);
    acq_outcome_damaged = damaged;
    @(negedge clk);
    acq_outcome = 1'b0;
  endtask

  // An acquisition dropped because the ring is switched off for its start
  task automatic acq_drop(output int number);
    logic [4:0] slots_saved = ring_cfg.slots;
    @(negedge clk);
    ring_cfg.slots = '0;
    tick(2);
    acq_begin(128, slot, number);
    if (slot != -1) fail("acquisition kept with no ring");
    ring_cfg.slots = slots_saved;
    tick(4);
  endtask

  // One filled acquisition
  task automatic acq_fill(input int len, output int slot, output int number);
    acq_begin(len, slot, number);
    if (slot >= 0) acq_end(slot, 1'b0);
  endtask

  task automatic wait_status(input int count);
    int start = cycle;
    while (status_writes < count || b_due_q.size() != 0 || b_valid) begin
      @(negedge clk);
    end
    tick(4);
  endtask

  task automatic wait_idle();
    while (status.seq_busy) @(negedge clk);
    tick(4);
  endtask

  task automatic expect_code(input int index, input status_code_e code, input int pass = -1);
    logic [63:0] word = status_of(index);
    if (word[7:0] != 8'(code)) begin
      fail($sformatf(
           "descriptor %0d ended with code 0x%02x, expected 0x%02x (%s)",
           index,
           word[7:0],
           8'(code),
           code.name()
           ));
    end
    if (word[31:16] != ring[index].acq_num) begin
      fail($sformatf("descriptor %0d status carries number %0d", index, word[31:16]));
    end
    if (pass >= 0 && int'(word[10:8]) != pass) begin
      fail($sformatf("descriptor %0d status carries pass %0d, expected %0d", index, word[10:8], pass
           ));
    end
  endtask

  function automatic logic [AXI_ADDR_W-1:0] record_base(input int slot);
    return RING_BASE + AXI_ADDR_W'(slot * RING_STRIDE) + 40'd1024;
  endfunction

  // Checks the four pass configurations of the last migrated job
  task automatic check_passes(input tb_desc_t d, input int slot);
    int n = axial(int'(d.rec_len));
    engine_cfg_t c;
    guard_win_t  win;
    if (cfg_log.size() < 4) begin
      fail($sformatf("%0d passes configured, expected 4", cfg_log.size()));
      return;
    end
    while (cfg_log.size() > 4) begin
      void'(cfg_log.pop_front());
      repeat (GUARD_WINS) void'(win_log.pop_front());
    end
    for (int p = 0; p < 4; p++) begin
      c = cfg_log[p];
      if (c.band_lo != d.band_lo || int'(c.band) != band_width(d) || c.rec_len != d.rec_len ||
          c.sinc != (SINC_EN && d.sinc) || c.time_offset != d.time_offset || c.ch_mask != d.ch_mask ||
          c.sched != fft_sched[p])
        fail($sformatf("pass %0d per-job values %p", p + 1, c));
      for (int w = 0; w < 2; w++) begin
        win = win_log[GUARD_WINS*p+w];
        if (!win.en || win.base != d.addr[w][39:0] || win.limit != 41'(d.addr[w]) + 41'(d.size[w]))
          fail($sformatf("pass %0d DMA window %0d %p", p + 1, w, win));
      end
    end
    c = cfg_log[0];
    if (c.pass != PASS_AXIAL || c.rd_base != record_base(slot) || c.rd_rows != 64 ||
        c.rd_cols != 12'(d.rec_len) || c.rd_by_col || c.rd_lines != 128 ||
        c.rd_line_len != 12'(n) || c.rd_pair || c.wr_base != d.addr[BUF_SCRATCH_A][39:0] ||
        c.wr_rows != 128 || int'(c.wr_cols) != band_width(d) / 2 || !c.wr_split || c.inverse ||
        c.lines != 128 || (1 << c.log2_n) != n)
      fail($sformatf("pass 1 configuration %p", c));
    c = cfg_log[1];
    if (c.pass != PASS_LATERAL || c.rd_base != d.addr[BUF_SCRATCH_A][39:0] || c.rd_rows != 64 ||
        int'(c.rd_cols) != band_width(d) || !c.rd_by_col || c.rd_lines != c.rd_cols ||
        c.rd_line_len != 128 || c.rd_pair || c.wr_base != d.addr[BUF_SCRATCH_B][39:0] ||
        int'(c.wr_rows) != band_width(d) || c.wr_cols != 128 || c.wr_split || c.log2_n != 7 ||
        c.inverse || int'(c.lines) != band_width(d))
      fail($sformatf("pass 2 configuration %p", c));
    c = cfg_log[2];
    if (c.pass != PASS_STOLT || c.rd_base != d.addr[BUF_SCRATCH_B][39:0] ||
        int'(c.rd_rows) != band_width(d) || c.rd_cols != 128 || !c.rd_by_col ||
        c.rd_lines != 128 || int'(c.rd_line_len) != band_width(d) / 2 || !c.rd_pair ||
        c.rd_pair_ofs != 40'(band_width(d) / 2 * 512) || c.wr_base != d.addr[BUF_SCRATCH_A][39:0] ||
        c.wr_rows != 128 || c.wr_cols != 12'(n) || c.wr_split || !c.inverse || c.lines != 128 ||
        (1 << c.log2_n) != n)
      fail($sformatf("pass 3 configuration %p", c));
    c = cfg_log[3];
    if (c.pass != PASS_INV_LAT || c.rd_base != d.addr[BUF_SCRATCH_A][39:0] || c.rd_rows != 128 ||
        c.rd_cols != 12'(n) || !c.rd_by_col || c.rd_lines != 12'(n) || c.rd_line_len != 128 ||
        c.rd_pair || c.log2_n != 7 || !c.inverse || c.lines != 12'(n))
      fail($sformatf("pass 4 configuration %p", c));
    win_log.delete();
    cfg_log.delete();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name;
  int    slot;
  int    number;
  int    jobs;

  task automatic setup();
    desc_cfg            = '{base: DESC_BASE, count: 13'(DESC_COUNT), tail: '0, seq_en: 1'b1};
    ring_cfg            = '{base: RING_BASE, stride: 24'(RING_STRIDE), slots: 5'd4, acq_en: 1'b1};
    geom_cfg            = '{pitch: 16'd5033, adc_rate: 16'd19531};
    fft_sched           = {10'h3F0, 10'h3E0, 10'h3C0, 10'h3FE};
    seq_restart         = 1'b0;
    job_sat             = 1'b0;
    acq_start           = 1'b0;
    acq_len             = '0;
    acq_outcome         = 1'b0;
    acq_outcome_slot    = '0;
    acq_outcome_damaged = 1'b0;
    eng_err_resp        = '0;
    comp_err_resp       = '0;
    guard_client        = WCLIENT_ACQ;
    tail                = 0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    tick(5);
    rst_n = 1'b1;
  endtask

  // One clean job after another, checking pass configuration and events
  task automatic test_clean_jobs();
    int count = 6;
    for (int j = 0; j < count; j++) begin
      tb_desc_t d = make_desc(0, 64 + 64 * (j % 4) + ((j == 5) ? 16 : 0), j == 0, j == count - 1);
      // The last job's SCRATCH_B ends exactly at 2^40, the top of its window
      if (j == count - 1) begin
        d.addr[BUF_SCRATCH_B] = (64'(1) << 40) - 64'(d.size[BUF_SCRATCH_B]);
      end
      acq_fill(int'(d.rec_len), slot, number);
      d.acq_num = 16'(number);
      push_desc(d);
      wait_status(j + 1);
      expect_code(j, ST_DONE, 4);
      check_passes(d, slot);
    end
    if (job_done_events != count) fail($sformatf("%0d job-done events", job_done_events));
    if (frame_starts != 1) fail($sformatf("%0d frame starts, expected 1", frame_starts));
    if (releases != count) fail($sformatf("%0d slot releases, expected %0d", releases, count));
    if (empty_events != count) fail($sformatf("%0d ring-empty events", empty_events));
    if (int'(status.desc_head) != count) fail("descriptor head did not advance");
    if (status.last_status.code != ST_DONE || status.job_cycles == 0) fail("last status registers");
  endtask

  // The widest band window of the largest record: 2,048 lines in pass 2,
  // then a narrow window at the lower edge of the grid
  task automatic test_wide_band();
    tb_desc_t d;
    d = make_desc(0, 1024, 1, 0);
    d.band_lo = -11'sd1024;
    d.band_hi = 11'sd1023;
    d.size[BUF_SCRATCH_B] = 32'h10_0000;
    acq_fill(int'(d.rec_len), slot, number);
    d.acq_num = 16'(number);
    push_desc(d);
    wait_status(1);
    expect_code(0, ST_DONE, 4);
    check_passes(d, slot);
    d = make_desc(0, 1008, 0, 1);
    d.band_lo = -11'sd1024;
    d.band_hi = -11'sd993;
    acq_fill(int'(d.rec_len), slot, number);
    d.acq_num = 16'(number);
    push_desc(d);
    wait_status(2);
    expect_code(1, ST_DONE, 4);
    check_passes(d, slot);
  endtask

  // Every check alone, then two faults at once to show their order
  task automatic test_desc_checks();
    tb_desc_t d;
    status_code_e want[$];
    tb_desc_t list[$];
    int first_index;

    d = make_desc(0, 128, 1, 1);
    d.rec_len = 11'd48;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.rec_len = 11'd1040;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.rec_len = 11'd136;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.angle = 16'sd5462;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.angle = -16'sd5462;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.speed = 16'd999;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.speed = 16'd2001;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.demod = 16'd0;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.demod = 16'd32768;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.speed = 16'd1540;
    d.geom  = '{pitch: 16'd1539, adc_rate: 16'd16384};
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.speed = 16'd1540;
    d.geom  = '{pitch: 16'd1540, adc_rate: 16'd16384};
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.speed = 16'd1540;
    d.geom  = '{pitch: 16'd24640, adc_rate: 16'd16384};
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.speed = 16'd1540;
    d.geom  = '{pitch: 16'd24639, adc_rate: 16'd16384};
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.band_lo = -11'sd160;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.band_hi = 11'sd159;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.band_lo = -11'sd48;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.band_hi = 11'sd62;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.band_lo = 11'sd32;
    d.band_hi = 11'sd31;
    list.push_back(d);
    // The widest window of N = 128 needs SCRATCH_B of 512 B = 128 KiB
    d = make_desc(0, 128, 1, 1);
    d.band_lo = -11'sd128;
    d.band_hi = 11'sd127;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.band_lo = -11'sd128;
    d.band_hi = 11'sd127;
    d.size[BUF_SCRATCH_B] = 32'h2_0000;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.band_lo = 11'sd10;
    d.band_hi = 11'sd9;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.ch_mask = 64'h0000_0100_0000_0000;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.ch_mask = '0;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_SCRATCH_B] += 64'h800;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_CPLX] = 64'h1_0000_0000_0000;
    d.cplx_en = 1;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.size[BUF_SCRATCH_A] -= 1;
    list.push_back(d);
    d = make_desc(0, 128, 0, 1);
    d.size[BUF_ACCUM] = 32'd1024 * 127;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_BMODE] = 64'hFF_FFFF_F000;
    d.size[BUF_BMODE] = 32'h2000;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_SCRATCH_B] = d.addr[BUF_SCRATCH_A] + 64'h1000;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_BMODE] = 64'(DESC_BASE) + 64'h400;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_SCRATCH_A] = 64'(RING_BASE) + 64'h4_0000;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_SCRATCH_A] = 64'(RING_BASE) - 64'h1_0000;
    list.push_back(d);
    // Unused buffers are not checked
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_ACCUM] = 64'h123;
    d.size[BUF_ACCUM] = 0;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.bmode_en = 0;
    d.addr[BUF_BMODE] = d.addr[BUF_SCRATCH_A];
    list.push_back(d);
    // Two faults: the earlier check names the error
    d = make_desc(0, 128, 1, 1);
    d.speed = 16'd3000;
    d.ch_mask = '0;
    list.push_back(d);
    d = make_desc(0, 128, 1, 1);
    d.addr[BUF_SCRATCH_A] += 64'h40;
    d.size[BUF_SCRATCH_A] = 0;
    list.push_back(d);
    d = make_desc(0, 2000, 1, 1);
    d.angle = 16'sd9000;
    list.push_back(d);

    // The record was dropped, so passing descriptors end with ERR_NO_RECORD
    acq_drop(number);
    for (int k = 0; k < list.size(); k++) begin
      list[k].acq_num = 16'(number);
      want.push_back(model_check(list[k]));
    end
    first_index = tail;
    for (int k = 0; k < list.size(); k++) begin
      push_desc(list[k]);
      wait_status(k + 1);
      expect_code((first_index + k) % DESC_COUNT, (want[k] == ST_DONE) ? ST_ERR_NO_RECORD : want[k],
                  0);
    end
  endtask

  // Random descriptors against the check model
  task automatic test_desc_random();
    int count = 120;
    acq_drop(number);
    for (int k = 0; k < count; k++) begin
      tb_desc_t d = make_desc(number, 64 * (1 + int'($urandom % 16)), 1, 1);
      status_code_e want;
      case ($urandom % 13)
        0: d.rec_len = 11'($urandom);
        1: d.angle = 16'(5400 + int'($urandom % 120)) * (($urandom % 2) ? -1 : 1);
        2: d.speed = 16'(980 + int'($urandom % 40)) + (($urandom % 2) ? 16'd1000 : 16'd0);
        3: d.demod = ($urandom % 2) ? 16'($urandom) : '0;
        4: begin
          if ($urandom % 2) begin
            d.band_lo = 11'($signed(11'($urandom)) >>> ($urandom % 4));
            d.band_hi = 11'($signed(11'($urandom)) >>> ($urandom % 4));
          end else begin
            d.band_lo = 11'(32 * (int'($urandom % 80) - 40));
            d.band_hi = 11'(32 * (int'($urandom % 80) - 40) - 1);
          end
          if ($urandom % 2) d.size[BUF_SCRATCH_B] = 32'h10_0000;
        end
        5: d.ch_mask = 64'(1) << ($urandom % 64) | (($urandom % 2) ? 64'(1) << ($urandom % 64) : 0);
        6:
        d.addr[$urandom % NUM_BUFS] += 64'(($urandom % 2) ? 64'h10 << ($urandom % 8) : 64'h1 << (40 + $urandom % 24));
        7: d.size[$urandom%NUM_BUFS] = 32'($urandom) >> ($urandom % 24);
        8: d.addr[$urandom%NUM_BUFS] = d.addr[$urandom%NUM_BUFS] + 64'(($urandom % 64) * 4096);
        9: d.addr[$urandom%NUM_BUFS] = 64'(RING_BASE) + 64'(($urandom % 2048) * 4096) - 64'h80_0000;
        10: d.addr[$urandom%NUM_BUFS] = 64'(DESC_BASE) - 64'(($urandom % 2) * 4096);
        11: begin
          d.geom.pitch    = 16'($urandom);
          d.geom.adc_rate = 16'($urandom);
        end
        default: begin
          d.first = 1'($urandom);
          d.last = 1'($urandom);
          d.cplx_en = 1'($urandom);
          d.bmode_en = 1'($urandom);
        end
      endcase
      d.acq_num = 16'(number);
      want = model_check(d);
      push_desc(d);
      wait_status(k + 1);
      expect_code((tail + DESC_COUNT - 1) % DESC_COUNT,
                  (want == ST_DONE) ? ST_ERR_NO_RECORD : want);
    end
  endtask

  // Pairing rules: stale slot, damaged, length mismatch, filling, dropped, newer
  task automatic test_pairing();
    int s0, n0, s1, n1, s2, n2;
    tb_desc_t d;
    int writes = 0;

    // Stale slot before the record
    acq_fill(128, s0, n0);
    acq_fill(128, s1, n1);
    d = make_desc(n1, 128, 1, 1);
    push_desc(d);
    wait_status(++writes);
    expect_code(0, ST_DONE, 4);
    if (stale_events != 1) fail($sformatf("%0d stale events, expected 1", stale_events));
    check_passes(d, s1);

    // Damaged record
    acq_begin(128, s0, n0);
    acq_end(s0, 1'b1);
    push_desc(make_desc(n0, 128, 1, 1));
    wait_status(++writes);
    expect_code(1, ST_ERR_DAMAGED, 0);

    // Length mismatch
    acq_fill(256, s0, n0);
    push_desc(make_desc(n0, 128, 1, 1));
    wait_status(++writes);
    expect_code(2, ST_ERR_REC_LEN, 0);
    if (slot_used != 0) fail("slots left in use after damaged and mismatched records");

    // Waiting on a filling slot
    acq_begin(128, s0, n0);
    push_desc(make_desc(n0, 128, 1, 1));
    tick(400);
    if (status_writes != writes) fail("job did not wait for its filling record");
    if (status.pass != 0 || !status.seq_busy) fail("waiting job shows a pass or is not busy");
    acq_end(s0, 1'b0);
    wait_status(++writes);
    expect_code(3, ST_DONE, 4);

    // Waiting before the acquisition has started
    push_desc(make_desc(int'(acq_next_num), 128, 1, 1));
    tick(300);
    if (status_writes != writes) fail("job did not wait for its acquisition to start");
    acq_fill(128, s0, n0);
    wait_status(++writes);
    expect_code(4, ST_DONE, 4);

    // Four filled slots and a fifth acquisition dropped on the full ring
    begin
      int first_num;
      acq_fill(128, s0, first_num);
      for (int k = 1; k < 4; k++) acq_fill(128, s0, n0);
      acq_begin(128, s1, n1);
      if (s1 != -1) fail("acquisition on a full ring was kept");
      // The oldest slot is stale, the next one is the record
      push_desc(make_desc(first_num + 1, 128, 1, 1));
      wait_status(++writes);
      expect_code(5, ST_DONE, 4);
      if (stale_events != 2) fail($sformatf("%0d stale events, expected 2", stale_events));
      // A number older than every slot finds a newer slot and takes nothing
      push_desc(make_desc(first_num, 128, 1, 1));
      wait_status(++writes);
      expect_code(6, ST_ERR_NO_RECORD, 0);
      if (slot_used != 2) fail($sformatf("%0d slots in use, expected 2", slot_used));
      // The dropped number releases the rest as stale and finds no record
      push_desc(make_desc(n1, 128, 1, 1));
      wait_status(++writes);
      expect_code(7, ST_ERR_NO_RECORD, 0);
      if (stale_events != 4) fail($sformatf("%0d stale events, expected 4", stale_events));
      if (slot_used != 0) fail("slots left in use");
    end
  endtask

  // Dropped acquisition, rejected descriptor and abort in a frame
  task automatic test_frames();
    int s[8];
    int n[8];
    tb_desc_t d;
    int writes = 0;

    ring_cfg.slots = 5'd2;
    tick(4);

    // Frame of three: A0 fills, A1 dropped, A2 fills
    acq_fill(128, s[0], n[0]);
    push_desc(make_desc(n[0], 128, 1, 0));
    wait_status(++writes);
    expect_code(0, ST_DONE, 4);
    acq_fill(128, s[1], n[1]);
    acq_fill(128, s[2], n[2]);
    acq_begin(128, s[3], n[3]);
    if (s[3] != -1) fail("third acquisition on a two-slot ring was kept");
    push_desc(make_desc(n[1], 128, 0, 0));
    wait_status(++writes);
    expect_code(1, ST_DONE, 4);
    check_passes(ring[1], s[1]);
    push_desc(make_desc(n[3], 128, 0, 1));
    wait_status(++writes);
    expect_code(2, ST_ERR_NO_RECORD, 0);

    // The next frame pairs with its own record, after the stale one
    acq_fill(128, s[4], n[4]);
    d = make_desc(n[4], 128, 1, 0);
    push_desc(d);
    wait_status(++writes);
    expect_code(3, ST_DONE, 4);
    check_passes(d, s[4]);
    if (stale_events != 1) fail($sformatf("%0d stale events, expected 1", stale_events));

    // Rejected descriptor in mid-frame, then the rest of the frame
    acq_fill(128, s[5], n[5]);
    d = make_desc(n[5], 128, 0, 0);
    d.speed = 16'd100;
    push_desc(d);
    wait_status(++writes);
    expect_code(4, ST_ERR_SPEED, 0);
    acq_fill(128, s[6], n[6]);
    push_desc(make_desc(n[6], 128, 0, 1));
    wait_status(++writes);
    expect_code(5, ST_ERR_FRAME, 0);
    if (slot_used != 0) fail("frame error did not release its record");

    // Abort in mid-frame, then later jobs with their own records
    acq_fill(128, s[0], n[0]);
    push_desc(make_desc(n[0], 128, 1, 0));
    wait_status(++writes);
    expect_code(6, ST_DONE, 4);
    acq_fill(128, s[1], n[1]);
    push_desc(make_desc(n[1], 128, 0, 0));
    while (status.pass != 2) tick();
    pulse_abort();
    wait_status(++writes);
    expect_code(7, ST_ERR_ABORT, 2);
    acq_fill(128, s[2], n[2]);
    push_desc(make_desc(n[2], 128, 0, 1));
    wait_status(++writes);
    expect_code(8, ST_ERR_FRAME, 0);
    acq_fill(128, s[3], n[3]);
    d = make_desc(n[3], 128, 1, 1);
    push_desc(d);
    wait_status(++writes);
    expect_code(9, ST_DONE, 4);
    check_passes(d, s[3]);

    // A job without FIRST and no open frame
    acq_fill(128, s[4], n[4]);
    push_desc(make_desc(n[4], 128, 0, 1));
    wait_status(++writes);
    expect_code(10, ST_ERR_FRAME, 0);
    if (slot_used != 0) fail("slots left in use at the end");
  endtask

  // Error containment in every pass and the end bound
  task automatic test_errors(input string kind, input int pass, input status_code_e code);
    tb_desc_t d;
    int writes = 0;
    for (int k = 0; k < 6; k++) begin
      acq_fill(128, slot, number);
      d = make_desc(number, 128, 1, 1);
      inject_kind = kind;
      inject_pass = (pass == 0) ? 1 + (k % 4) : pass;
      inject_at = int'($urandom % 40);
      push_desc(d);
      wait_status(++writes);
      expect_code(k, code, inject_pass);
      cfg_log.delete();
    end
    if (flushes < 12) fail($sformatf("%0d flushes for 6 contained jobs", flushes));
    if (job_err_events != 6) fail($sformatf("%0d job-error events", job_err_events));
    if (slot_used != 0) fail("slots left in use after contained errors");
    // A clean job afterwards
    acq_fill(128, slot, number);
    d = make_desc(number, 128, 1, 1);
    push_desc(d);
    wait_status(++writes);
    expect_code(6, ST_DONE, 4);
    check_passes(d, slot);
  endtask

  // Abort while waiting for a record and while constants are computed
  task automatic test_abort_wait();
    int writes = 0;
    push_desc(make_desc(int'(acq_next_num), 128, 1, 1));
    tick(200);
    pulse_abort();
    wait_status(++writes);
    expect_code(0, ST_ERR_ABORT, 0);
    // The number is used up: the record that arrives later is stale
    acq_fill(128, slot, number);
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    while (!u_dut.u_job_const.o_busy) tick();
    pulse_abort();
    wait_status(++writes);
    expect_code(1, ST_ERR_ABORT, 0);
    if (stale_events != 1) fail($sformatf("%0d stale events, expected 1", stale_events));
    // Abort with no job running has no effect
    pulse_abort();
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    wait_status(++writes);
    expect_code(2, ST_DONE, 4);
    // Abort while the status is written has no effect
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    while (!aw_valid) tick();
    pulse_abort();
    wait_status(++writes);
    expect_code(3, ST_DONE, 4);
  endtask

  // DECERR on a descriptor fetch: final, no retry, head kept
  task automatic test_fatal_fetch();
    int fetched;
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    wait_status(1);
    fetch_err_index = 1;
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    while (!status.seq_stopped) tick();
    fetched = fetches;
    tick(500);
    if (fetches != fetched) fail("failed descriptor fetch was retried");
    if (status.fatal_code != 8'(ST_FATAL_FETCH) || status.fatal_index != 1)
      fail("FATAL_STATUS after a fetch error");
    if (status.desc_head != 1) fail("descriptor head moved past the failed fetch");
    if (stop_events != 1) fail("no SEQ_STOP event");
    if (status_writes != 1) fail("a status was written for the failed fetch");
    // Restart fetches the same descriptor again
    fetch_err_index = -1;
    pulse_restart();
    wait_status(2);
    expect_code(1, ST_DONE, 4);
  endtask

  // Fetch error of the prefetched descriptor during pass 4
  task automatic test_fatal_prefetch();
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    fetch_err_index = 1;
    push_desc(make_desc(number + 1, 128, 1, 1));
    wait_status(1);
    while (!status.seq_stopped) tick();
    expect_code(0, ST_DONE, 4);
    if (status.fatal_code != 8'(ST_FATAL_FETCH) || status.fatal_index != 1)
      fail("FATAL_STATUS after a prefetch error");
    if (status_writes != 1) fail("status written for the failed prefetch");
  endtask

  // DECERR on the status write: final, no retry
  task automatic test_fatal_status();
    acq_fill(128, slot, number);
    status_err_index = 0;
    push_desc(make_desc(number, 128, 1, 1));
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    wait_status(1);
    while (!status.seq_stopped) tick();
    tick(500);
    if (status_writes != 1) fail("status write retried or next job run while stopped");
    if (status.fatal_code != 8'(ST_FATAL_STATUS) || status.fatal_index != 0)
      fail("FATAL_STATUS after a status error");
    if (stop_events != 1) fail("no SEQ_STOP event");
    status_err_index = -1;
    pulse_restart();
    wait_status(2);
    expect_code(1, ST_DONE, 4);
  endtask

  // The next descriptor is fetched during pass 4 and a rejected one ends right after
  task automatic test_prefetch();
    int fetch_pass;
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 0));
    begin
      tb_desc_t d = make_desc(number + 1, 128, 0, 1);
      d.demod = 0;
      push_desc(d);
    end
    while (fetches < 2) tick();
    fetch_pass = int'(status.pass);
    if (fetch_pass != 4) fail($sformatf("second descriptor fetched in pass %0d", fetch_pass));
    wait_status(2);
    expect_code(0, ST_DONE, 4);
    expect_code(1, ST_ERR_DEMOD, 0);
  endtask

  // Jobs that write nothing in pass 4 run it empty: a single angle and the
  // last angle of a frame with neither image. The first angle of that frame
  // writes the accumulator, so its pass 4 runs.
  task automatic test_no_output();
    tb_desc_t d;
    int starts;
    int comps;
    int pass4_end;
    for (int k = 0; k < 3; k++) begin
      bit first = (k != 2);
      bit last = (k != 1);
      acq_fill(128 + 64 * k, slot, number);
      d = make_desc(number, 128 + 64 * k, first, last);
      if (last) begin
        d.bmode_en = 1'b0;
        d.cplx_en  = 1'b0;
      end
      starts = pass_seen;
      comps  = comp_starts;
      push_desc(d);
      wait_status(k + 1);
      expect_code(k, ST_DONE, 4);
      if (last) begin
        if (pass_seen - starts != 3 || comp_starts != comps)
          fail($sformatf("job %0d: %0d engine and %0d compounder starts, expected 3 and 0", k,
                         pass_seen - starts, comp_starts - comps));
        if (aw_cycle - pass_done_cycle != EMPTY_PASS_GAP)
          fail($sformatf("job %0d: status write %0d cycles after the end of pass 3, expected %0d",
                         k, aw_cycle - pass_done_cycle, EMPTY_PASS_GAP));
        cfg_log.delete();
        win_log.delete();
      end else begin
        if (comp_starts - comps != 1) fail($sformatf("job %0d: no pass-4 compounder start", k));
        pass4_end = (comp_done_cycle > pass_done_cycle) ? comp_done_cycle : pass_done_cycle;
        if (aw_cycle - pass4_end != PASS4_GAP)
          fail($sformatf("job %0d: status write %0d cycles after the end of pass 4, expected %0d",
                         k, aw_cycle - pass4_end, PASS4_GAP));
        check_passes(d, slot);
      end
    end
    if (job_done_events != 3) fail($sformatf("%0d job-done events", job_done_events));
  endtask

  // Reset in the middle of a job, then a fetch in the first cycle after it
  task automatic test_reset();
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    while (status.pass != 3) tick();
    tick(7);
    rst_n = 1'b0;
    #1;
    if (ar_valid || aw_valid || w_valid || slot_release)
      fail("request in the first cycle of reset");
    tick();
    if (ar_valid || aw_valid || w_valid || slot_release || eng_start) fail("request during reset");
    tick(3);
    mem.delete();
    cfg_log.delete();
    setup();
    status_writes = 0;
    ready_pct = 100;
    store_desc(0, make_desc(0, 128, 1, 1));
    tail = 1;
    desc_cfg.tail = 13'(tail);
    rst_n = 1'b1;
    if (status.seq_busy || status.desc_head != 0) fail("sequencer state survived the reset");
    tick();
    if (!ar_valid) fail("no descriptor fetch in the first cycle after reset");
    acq_fill(128, slot, number);
    wait_status(1);
    expect_code(0, ST_DONE, 4);
    check_passes(ring[0], slot);
  endtask

  // SEQ_EN gating
  task automatic test_seq_en();
    desc_cfg.seq_en = 1'b0;
    acq_fill(128, slot, number);
    push_desc(make_desc(number, 128, 1, 1));
    tick(300);
    if (fetches != 0) fail("descriptor fetched while SEQ_EN is 0");
    desc_cfg.seq_en = 1'b1;
    wait_status(1);
    expect_code(0, ST_DONE, 4);
  endtask

  initial begin
    abort = 1'b0;
    eng_pass_done = 1'b0;
    eng_rd_done = 1'b0;
    eng_idle = 1'b1;
    eng_err = 1'b0;
    comp_done = 1'b0;
    comp_idle = 1'b1;
    comp_err = 1'b0;
    guard_fault = 1'b0;
    setup();
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    void'($value$plusargs("ready=%d", ready_pct));
    do_reset();
    tick(2);

    case (test_name)
      "clean":          test_clean_jobs();
      "wide":           test_wide_band();
      "desc_checks":    test_desc_checks();
      "desc_random":    test_desc_random();
      "pairing":        test_pairing();
      "frames":         test_frames();
      "err_eng_slverr": test_errors("eng_slverr", 0, ST_ERR_SLVERR);
      "err_eng_decerr": test_errors("eng_decerr", 0, ST_ERR_DECERR);
      "err_comp":       test_errors("comp_decerr", 4, ST_ERR_DECERR);
      "err_guard":      test_errors("guard", 0, ST_ERR_GUARD);
      "abort_pass":     test_errors("abort", 0, ST_ERR_ABORT);
      "abort_wait":     test_abort_wait();
      "fatal_fetch":    test_fatal_fetch();
      "fatal_prefetch": test_fatal_prefetch();
      "fatal_status":   test_fatal_status();
      "prefetch":       test_prefetch();
      "reset":          test_reset();
      "seq_en":         test_seq_en();
      "no_output":      test_no_output();
      default:          fail($sformatf("unknown test %s", test_name));
    endcase

    tick(20);
    $display(
        "end bound: largest gap from the last event to a status write was %0d cycles (limit %0d)",
        max_gap, BOUND);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
