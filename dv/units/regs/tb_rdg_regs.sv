// =============================================================================
// tb_rdg_regs.sv : register file testbench
// =============================================================================

module tb_rdg_regs #(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10,
    parameter bit HEALTH_EN    = 1'b1,
    parameter bit SINC_EN      = 1'b1,
    parameter bit COMPOUND_EN  = 1'b1
);

  import rdg_pkg::*;
  import rdg_reg_pkg::*;
  import rdg_regs_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  typedef logic [$clog2(RDG_NUM_WORDS)-1:0] word_index_t;

  localparam int CHAN_FULL_CYCLES = AFE_PHASES * (1 << CH_CNT_W) + 16;

  // Cycles from an acquisition begin to its start at the slot table, about
  // those of the DDC and health pipelines at the top level
  localparam int SLOT_DELAY = 40;

  localparam logic [31:0] BUILD_EXPECTED =
      (32'(NUM_LANES) << RDG_BUILD_NUM_LANES_SHIFT) |
      (32'(FFT_MAX_LOG2) << RDG_BUILD_FFT_MAX_LOG2_SHIFT) |
      (32'(HEALTH_EN) << RDG_BUILD_HEALTH_EN_SHIFT) |
      (32'(SINC_EN) << RDG_BUILD_SINC_EN_SHIFT) |
      (32'(COMPOUND_EN) << RDG_BUILD_COMPOUND_EN_SHIFT);

  // ---------------------------------------------------------------------------
  // Clock, bus and stimulus signals
  // ---------------------------------------------------------------------------
  logic clk;
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  rdg_apb_if apb (.clk(clk));

  reg_events_t  ev_rand;
  reg_events_t  ev_force;
  sat_counts_t  sat_rand;
  sat_counts_t  sat_force;
  logic         sat_force_en;
  chan_events_t chan_rand;
  chan_events_t chan_force;
  logic         chan_force_en;
  reg_status_t  status;
  logic         acq_start_rand;
  logic         acq_start_force;
  logic         frame_start_rand;
  logic         frame_start_force;

  reg_events_t  events;
  sat_counts_t  sat;
  chan_events_t chan;
  chan_events_t chan_raw;
  logic         acq_start;
  logic         slot_start;
  logic         frame_start;

  acq_cfg_t     acq_cfg;
  ring_cfg_t    ring_cfg;
  desc_cfg_t    desc_cfg;
  det_cfg_t     det_cfg;
  geom_cfg_t    geom_cfg;
  fft_sched_t   fft_sched;
  logic         abort;
  logic         seq_restart;
  logic         irq;

  // Rates in events per thousand cycles
  int unsigned  rate_events;
  int unsigned  rate_sat;
  int unsigned  rate_chan;
  int unsigned  rate_status;
  int unsigned  rate_start;

  assign events      = ev_rand | ev_force;
  assign sat         = sat_force_en ? sat_force : sat_rand;
  assign chan_raw    = chan_force_en ? chan_force : chan_rand;
  assign acq_start   = acq_start_rand | acq_start_force;
  assign frame_start = frame_start_rand | frame_start_force;

  // Every begun acquisition reaches the slot table SLOT_DELAY cycles later
  logic [SLOT_DELAY-1:0] slot_line;

  always @(posedge clk) begin
    if (!apb.rst_n) slot_line <= '0;
    else slot_line <= {slot_line[SLOT_DELAY-2:0], acq_start};
  end

  assign slot_start = slot_line[SLOT_DELAY-1];

  // The health inputs are tied off when the unit is not built
  always_comb begin
    chan = chan_raw;
    if (!HEALTH_EN) begin
      chan.impulse    = '0;
      chan.mark_valid = 1'b0;
      chan.dead       = '0;
      chan.hot        = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  rdg_regs #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .HEALTH_EN   (HEALTH_EN),
      .SINC_EN     (SINC_EN),
      .COMPOUND_EN (COMPOUND_EN)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (apb.rst_n),
      .i_apb_psel   (apb.psel),
      .i_apb_penable(apb.penable),
      .i_apb_pwrite (apb.pwrite),
      .i_apb_paddr  (apb.paddr),
      .i_apb_pwdata (apb.pwdata),
      .i_apb_pstrb  (apb.pstrb),
      .i_apb_pprot  (apb.pprot),
      .o_apb_pready (apb.pready),
      .o_apb_prdata (apb.prdata),
      .o_apb_pslverr(apb.pslverr),
      .i_acq_start  (acq_start),
      .i_slot_start (slot_start),
      .i_frame_start(frame_start),
      .i_events     (events),
      .i_sat        (sat),
      .i_chan       (chan),
      .i_status     (status),
      .o_acq_cfg    (acq_cfg),
      .o_ring_cfg   (ring_cfg),
      .o_desc_cfg   (desc_cfg),
      .o_det_cfg    (det_cfg),
      .o_geom_cfg   (geom_cfg),
      .o_fft_sched  (fft_sched),
      .o_abort      (abort),
      .o_seq_restart(seq_restart),
      .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Random stimulus
  // ---------------------------------------------------------------------------
  function automatic bit chance(input int unsigned per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  function automatic logic [NUM_CH-1:0] sparse_mask();
    logic [NUM_CH-1:0] mask;
    mask = {$urandom, $urandom};
    return mask & {$urandom, $urandom} & {$urandom, $urandom};
  endfunction

  always @(posedge clk) begin
    reg_events_t next_events;
    sat_counts_t next_sat;
    chan_events_t next_chan;
    logic [$bits(reg_status_t)-1:0] status_bits;

    next_events = '0;
    if (chance(rate_events)) next_events = reg_events_t'($urandom) & reg_events_t'($urandom);
    ev_rand <= next_events;

    next_sat = '0;
    if (chance(rate_sat)) begin
      next_sat = {$urandom, $urandom};
      next_sat &= {$urandom, $urandom};
    end
    sat_rand <= next_sat;

    next_chan = '0;
    if (chance(rate_chan)) begin
      next_chan.ovr        = {16'($urandom), 2'($urandom)};
      next_chan.ddc_sat    = {16'($urandom), 2'($urandom)};
      next_chan.dc_sat     = {16'($urandom), 2'($urandom)};
      next_chan.impulse    = sparse_mask();
      next_chan.mark_valid = chance(300);
      next_chan.dead       = sparse_mask();
      next_chan.hot        = sparse_mask();
    end
    chan_rand <= next_chan;

    // The inputs that lock the rings are clear in about half of the draws
    if (chance(rate_status)) begin
      reg_status_t next_status;
      for (int i = 0; i < $bits(reg_status_t); i += 32) begin
        status_bits[i+:32] = $urandom;
      end
      next_status = reg_status_t'(status_bits);
      if (chance(500)) begin
        next_status.acq_pending = 1'b0;
        next_status.acq_active  = 1'b0;
        next_status.slot_state  = '0;
        next_status.seq_busy    = 1'b0;
      end
      if (chance(500)) next_status.desc_head = desc_cfg.tail;
      status <= next_status;
    end

    acq_start_rand   <= chance(rate_start);
    frame_start_rand <= chance(rate_start);
  end

  // ---------------------------------------------------------------------------
  // Model and watchdog
  // ---------------------------------------------------------------------------
  rdg_regs_model model;
  rdg_apb_driver drv;
  int unsigned   cycle;
  int unsigned   watchdog_limit;
  int unsigned   tb_errors;
  int unsigned   abort_pulses;
  int unsigned   restart_pulses;

  always @(posedge clk) begin
    regs_sample_t s;
    s.rst_n       = apb.rst_n;
    s.psel        = apb.psel;
    s.penable     = apb.penable;
    s.pwrite      = apb.pwrite;
    s.paddr       = apb.paddr;
    s.pwdata      = apb.pwdata;
    s.pstrb       = apb.pstrb;
    s.pready      = apb.pready;
    s.prdata      = apb.prdata;
    s.pslverr     = apb.pslverr;
    s.acq_start   = acq_start;
    s.slot_start  = slot_start;
    s.frame_start = frame_start;
    s.events      = events;
    s.sat         = sat;
    s.chan        = chan;
    s.status      = status;
    s.acq_cfg     = acq_cfg;
    s.ring_cfg    = ring_cfg;
    s.desc_cfg    = desc_cfg;
    s.det_cfg     = det_cfg;
    s.geom_cfg    = geom_cfg;
    s.fft_sched   = fft_sched;
    s.abort       = abort;
    s.seq_restart = seq_restart;
    s.irq         = irq;
    if (model != null) model.step(s);
    abort_pulses <= abort_pulses + 32'(abort);
    restart_pulses <= restart_pulses + 32'(seq_restart);

    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_limit);
    end
  end

  function automatic void check(input bit condition, input string what);
    if (!condition) begin
      tb_errors++;
      $error("check: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic quiet();
    rate_events = 0;
    rate_sat    = 0;
    rate_chan   = 0;
    rate_status = 0;
    rate_start  = 0;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic busy();
    rate_events = 100;
    rate_sat    = 100;
    rate_chan   = 200;
    rate_status = 20;
    rate_start  = 10;
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    drv.read(addr, data);
    check(data === expected, $sformatf("%s: 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  task automatic access_check(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input bit expect_error, input string what);
    logic [31:0] rdata;
    logic        slverr;
    // A reset never meets these transfers
    /* verilator lint_off UNUSEDSIGNAL */
    bit          aborted;
    /* verilator lint_on UNUSEDSIGNAL */
    drv.transfer(write, addr, data, 4'hF, rdata, slverr, aborted);
    check(slverr === expect_error, $sformatf("%s at 0x%03h: PSLVERR %b", what, addr, slverr));
    if (!write && expect_error) check(rdata === '0, $sformatf("%s: read data not 0", what));
  endtask

  task automatic strobe_check(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit expect_error, input string what);
    // Write data only
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] rdata;
    bit          aborted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        slverr;
    drv.transfer(1'b1, addr, data, strb, rdata, slverr, aborted);
    check(slverr === expect_error, $sformatf("%s at 0x%03h: PSLVERR %b", what, addr, slverr));
  endtask

  // Writes refused for their value or the descriptor ring lock, from the
  // outputs that the model checks
  function automatic bit refused_value(input logic [11:0] addr, input logic [31:0] data);
    word_index_t w;
    if (addr == 12'(RDG_RING_SLOTS_OFFSET)) return (data & RDG_RING_SLOTS_SLOTS_MASK) > MAX_SLOTS;
    if (addr == 12'(RDG_DESC_TAIL_OFFSET)) begin
      return (data & RDG_DESC_TAIL_TAIL_MASK) >= 32'(desc_cfg.count);
    end
    w = word_index_t'(model.word_index(addr));
    if (RDG_WORD_DESC_LOCK[w] != 0) return status.seq_busy || (status.desc_head != desc_cfg.tail);
    return 1'b0;
  endfunction

  task automatic status_check(input bit locked, input string what);
    logic [31:0] data;
    drv.read(12'(RDG_STATUS_OFFSET), data);
    check(data[RDG_STATUS_RING_LOCKED_SHIFT] === locked, $sformatf(
          "%s: STATUS.RING_LOCKED %b", what, data[RDG_STATUS_RING_LOCKED_SHIFT]));
  endtask

  // Every ring register refused, or each written with a legal value
  task automatic ring_writes(input bit refused, input string what);
    for (int w = 0; w < RDG_NUM_WORDS; w++) begin
      logic [31:0] data;
      if (RDG_WORD_RING_LOCK[w] == 0) continue;
      data = $urandom;
      if (RDG_WORD_OFFSET[w] == RDG_RING_SLOTS_OFFSET) data = $urandom_range(MAX_SLOTS, 1);
      access_check(1'b1, 12'(RDG_WORD_OFFSET[w]), data, refused, {what, " ", rdg_word_name(w)});
    end
    status_check(refused, what);
  endtask

  function automatic logic [11:0] random_addr();
    int unsigned pick;
    word_index_t w;
    pick = $urandom_range(99, 0);
    w    = word_index_t'($urandom_range(RDG_NUM_WORDS - 1, 0));
    if (pick < 80) return 12'(RDG_WORD_OFFSET[w]);
    if (pick < 90) return 12'($urandom) & 12'hFFC;
    if (pick < 95) return 12'(RDG_WORD_OFFSET[w]) | 12'($urandom_range(3, 1));
    return 12'(RDG_CH_SEL_OFFSET + 4 * $urandom_range(7, 0));
  endfunction

  task automatic random_transfer();
    // Random traffic is checked by the model, not here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] rdata;
    logic        slverr;
    bit          aborted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] data;
    logic [ 3:0] strb;
    logic [11:0] addr;
    addr = random_addr();
    data = $urandom;
    strb = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;

    // Keep counter clears and aborts rare so counts build up
    if (addr == 12'(RDG_CTRL_OFFSET) && $urandom_range(7, 0) != 0) data &= 32'h0000_00FF;
    drv.transfer($urandom_range(1, 0) == 1, addr, data, strb, rdata, slverr, aborted);
  endtask

  // Pulses one forced input in the cycle that starts at this edge
  task automatic force_events(input reg_events_t value);
    ev_force <= value;
    @(posedge clk);
    ev_force <= '0;
  endtask

  task automatic force_all_increments();
    ev_force      <= '1;
    sat_force     <= '1;
    sat_force_en  <= 1'b1;
    chan_force    <= '1;
    chan_force_en <= 1'b1;
    @(posedge clk);
    ev_force      <= '0;
    sat_force_en  <= 1'b0;
    chan_force_en <= 1'b0;
  endtask

  task automatic reset_block(input int unsigned cycles);
    apb.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    apb.rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    quiet();
    for (int w = 0; w < RDG_NUM_WORDS; w++) begin
      logic [31:0] expected;
      expected = RDG_WORD_FROM_BUILD[w] != 0 ? BUILD_EXPECTED : RDG_WORD_RESET[w];
      read_check(12'(RDG_WORD_OFFSET[w]), expected, rdg_word_name(w));
    end
  endtask

  task automatic test_access();
    logic [31:0] pattern[3];
    quiet();
    pattern = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h0};
    for (int w = 0; w < RDG_NUM_WORDS; w++) begin
      logic [11:0] addr;
      bit          read_only;
      addr      = 12'(RDG_WORD_OFFSET[w]);
      read_only = (RDG_WORD_RW_MASK[w] | RDG_WORD_W1C_MASK[w] | RDG_WORD_W1P_MASK[w]) == 0;
      if (addr == 12'(RDG_CTRL_OFFSET)) continue;
      pattern[2] = $urandom;
      foreach (pattern[p]) begin
        access_check(1'b1, addr, pattern[p], read_only || refused_value(addr, pattern[p]),
                     rdg_word_name(w));
        access_check(1'b0, addr, '0, 1'b0, rdg_word_name(w));
      end
    end

    // The ring registers are locked while acquisition is enabled
    drv.write(12'(RDG_CTRL_OFFSET), RDG_CTRL_ACQ_EN_MASK);
    for (int w = 0; w < RDG_NUM_WORDS; w++) begin
      if (RDG_WORD_RING_LOCK[w] != 0) begin
        access_check(1'b1, 12'(RDG_WORD_OFFSET[w]), $urandom, 1'b1, "locked ring");
        access_check(1'b0, 12'(RDG_WORD_OFFSET[w]), '0, 1'b0, "locked ring read");
      end
    end
    drv.write(12'(RDG_CTRL_OFFSET), RDG_CTRL_SEQ_EN_MASK);
    for (int w = 0; w < RDG_NUM_WORDS; w++) begin
      if (RDG_WORD_RING_LOCK[w] != 0) begin
        logic [31:0] data;
        data = $urandom;
        access_check(1'b1, 12'(RDG_WORD_OFFSET[w]), data, refused_value(
                     12'(RDG_WORD_OFFSET[w]), data), "unlocked ring");
        drv.read(12'(RDG_WORD_OFFSET[w]), pattern[0]);
      end
    end

    // Unmapped and misaligned addresses
    for (int unsigned offset = 0; offset < 4096; offset += 4) begin
      if (model.word_index(12'(offset)) < 0) begin
        access_check(1'b0, 12'(offset), '0, 1'b1, "unmapped read");
        access_check(1'b1, 12'(offset), $urandom, 1'b1, "unmapped write");
      end
    end
    for (int w = 0; w < RDG_NUM_WORDS; w++) begin
      logic [11:0] addr;
      addr = 12'(RDG_WORD_OFFSET[w]) | 12'($urandom_range(3, 1));
      access_check(1'b0, addr, '0, 1'b1, "misaligned read");
      access_check(1'b1, addr, $urandom, 1'b1, "misaligned write");
    end
  endtask

  task automatic test_irq_pulses();
    int unsigned pulses_before;
    quiet();
    drv.write(12'(RDG_IRQ_ENABLE_OFFSET), '1);

    // Each source alone, then its clear
    for (int b = 0; b < NUM_IRQ; b++) begin
      reg_events_t value;
      value = '0;
      case (b)
        0: value.job_done = 1'b1;
        1: value.job_err = 1'b1;
        2: value.acq_done = 1'b1;
        3: value.acq_drop = 1'b1;
        4: value.acq_damaged = 1'b1;
        5: value.seq_stop = 1'b1;
        6: value.lost_sync = 1'b1;
        8: value.desc_empty = 1'b1;
        default: ;
      endcase
      if (b == IRQ_SAT) begin
        sat_force    <= '0;
        sat_force.fft <= 8'd3;
        sat_force_en <= 1'b1;
        @(posedge clk);
        sat_force_en <= 1'b0;
      end else begin
        force_events(value);
      end
      repeat (3) @(posedge clk);
      check(irq === 1'b1, $sformatf("o_irq low after source %0d", b));
      read_check(12'(RDG_IRQ_STATUS_OFFSET), 32'(1) << b, "IRQ_STATUS one source");

      // Event seen in the cycle of its own clear, so pulsed in the setup phase
      fork
        drv.write(12'(RDG_IRQ_STATUS_OFFSET), 32'(1) << b);
        begin
          // The setup phase starts at this edge
          if (b == IRQ_SAT) begin
            sat_force_en <= 1'b1;
            @(posedge clk);
            sat_force_en <= 1'b0;
          end else begin
            force_events(value);
          end
        end
      join
      read_check(12'(RDG_IRQ_STATUS_OFFSET), 32'(1) << b, "IRQ_STATUS set in clear cycle");
      drv.write(12'(RDG_IRQ_STATUS_OFFSET), 32'(1) << b);
      read_check(12'(RDG_IRQ_STATUS_OFFSET), '0, "IRQ_STATUS cleared");
    end

    // Short frame also raises AFE_SYNC; masked sources keep o_irq low
    drv.write(12'(RDG_IRQ_ENABLE_OFFSET), '0);
    force_events('{short_frame: 1'b1, default: 1'b0});
    repeat (3) @(posedge clk);
    check(irq === 1'b0, "o_irq high with every source masked");
    read_check(12'(RDG_IRQ_STATUS_OFFSET), 32'(1) << IRQ_AFE_SYNC, "short frame");
    drv.write(12'(RDG_IRQ_ENABLE_OFFSET), 32'(1) << IRQ_AFE_SYNC);
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "o_irq low after enable");
    drv.write(12'(RDG_IRQ_STATUS_OFFSET), '1, 4'b1110);
    read_check(12'(RDG_IRQ_STATUS_OFFSET), 32'(1) << IRQ_AFE_SYNC, "W1C without strobe");
    drv.write(12'(RDG_IRQ_STATUS_OFFSET), '1, 4'b0001);
    read_check(12'(RDG_IRQ_STATUS_OFFSET), '0, "W1C with strobe");

    // Pulse bits
    pulses_before = abort_pulses;
    drv.write(12'(RDG_CTRL_OFFSET), RDG_CTRL_ABORT_MASK);
    repeat (2) @(posedge clk);
    check(abort_pulses == pulses_before + 1, "one ABORT pulse");
    pulses_before = restart_pulses;
    drv.write(12'(RDG_CTRL_OFFSET), RDG_CTRL_SEQ_RESTART_MASK);
    repeat (2) @(posedge clk);
    check(restart_pulses == pulses_before + 1, "one SEQ_RESTART pulse");
    pulses_before = abort_pulses + restart_pulses;
    drv.write(12'(RDG_CTRL_OFFSET), '1, 4'b1101);
    repeat (2) @(posedge clk);
    check(abort_pulses + restart_pulses == pulses_before, "pulse without strobe");
    read_check(12'(RDG_CTRL_OFFSET), RDG_CTRL_SEQ_EN_MASK | RDG_CTRL_ACQ_EN_MASK,
               "CTRL reads only its RW bits");
    check(model.hit_w1c_with_event >= NUM_IRQ, "W1C in the event cycle not reached");
  endtask

  task automatic test_strobes();
    // Read data is checked by the model
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] data;
    /* verilator lint_on UNUSEDSIGNAL */
    quiet();
    for (int i = 0; i < 400; i++) begin
      word_index_t w;
      logic [11:0] addr;
      w    = word_index_t'($urandom_range(RDG_NUM_WORDS - 1, 0));
      addr = 12'(RDG_WORD_OFFSET[w]);
      if (RDG_WORD_RW_MASK[w] == 0 && RDG_WORD_W1C_MASK[w] == 0) continue;
      drv.write(addr, $urandom, 4'($urandom));
      drv.read(addr, data);
    end
  endtask

  task automatic test_back_to_back();
    busy();
    drv.idle_max = 0;
    repeat (3000) random_transfer();
    check(model.hit_b2b > 2000, "too few back-to-back transfers");
  endtask

  task automatic test_reset_mid();
    busy();
    drv.idle_max = 1;
    for (int i = 0; i < 24; i++) begin
      bit stop;
      bit stopped;
      stop    = 1'b0;
      stopped = 1'b0;
      fork
        begin
          while (!stop) random_transfer();
          stopped = 1'b1;
        end
        begin
          repeat ($urandom_range(300, 20)) @(posedge clk);
          case (i % 3)
            0: @(drv.access_started);
            1: @(drv.setup_started);
            default: ;
          endcase
          stop = 1'b1;
          apb.rst_n <= 1'b0;
          wait (stopped);
          @(posedge clk);
          if (i % 2 == 0) begin
            // Setup phase in the first cycle after reset
            apb.rst_n <= 1'b1;
            random_transfer();
          end else begin
            // Setup phase in the last reset cycle
            fork
              random_transfer();
              begin
                @(posedge clk);
                apb.rst_n <= 1'b1;
              end
            join
          end
          repeat ($urandom_range(40, 1)) random_transfer();
        end
      join
    end
    check(model.hit_reset_in_access > 0, "no reset in an access phase");
    check(model.hit_reset_in_setup > 0, "no reset in a setup phase");
    check(model.hit_first_cycle_access >= 12, "no setup in the first cycle after reset");
    check(model.hit_wait_state >= 12, "no setup phase in reset");
  endtask

  task automatic test_shadow();
    // Read data is checked by the model
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] data;
    /* verilator lint_on UNUSEDSIGNAL */
    quiet();
    for (int i = 0; i < 200; i++) begin
      word_index_t        w;
      logic        [11:0] addr;
      bit                 frame;
      do w = word_index_t'($urandom_range(RDG_NUM_WORDS - 1, 0)); while (RDG_WORD_SHADOW[w] == 0);
      addr  = 12'(RDG_WORD_OFFSET[w]);
      frame = RDG_WORD_SHADOW[w] == 2;
      case ($urandom_range(
          2, 0
      ))
        0: begin
          drv.write(addr, $urandom);
          @(posedge clk);
          if (frame) frame_start_force <= 1'b1;
          else acq_start_force <= 1'b1;
          @(posedge clk);
          acq_start_force   <= 1'b0;
          frame_start_force <= 1'b0;
        end
        1: begin
          fork
            drv.write(addr, $urandom);
            begin
              @(drv.access_started);
              if (frame) frame_start_force <= 1'b1;
              else acq_start_force <= 1'b1;
              @(posedge clk);
              acq_start_force   <= 1'b0;
              frame_start_force <= 1'b0;
            end
          join
        end
        default: begin
          drv.write(addr, $urandom);
        end
      endcase
      drv.read(addr, data);
    end
    check(model.hit_acq_load_with_write > 0, "no acquisition load with a write");
    check(model.hit_frame_load_with_write > 0, "no frame load with a write");
  endtask

  task automatic test_counters();
    quiet();

    // Sixteen lanes in each phase reach every channel once
    for (int p = 0; p < AFE_PHASES; p++) begin
      chan_force               <= '0;
      chan_force.ovr.lanes     <= '1;
      chan_force.ovr.phase     <= PHASE_W'(p);
      chan_force.ddc_sat.lanes <= '1;
      chan_force.ddc_sat.phase <= PHASE_W'(p);
      chan_force.dc_sat.lanes  <= '1;
      chan_force.dc_sat.phase  <= PHASE_W'(p);
      chan_force_en            <= 1'b1;
      @(posedge clk);
    end
    chan_force_en <= 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      drv.write(12'(RDG_CH_SEL_OFFSET), ch);
      read_check(12'(RDG_CH_OVR_OFFSET), 1, "CH_OVR after one pass");
      read_check(12'(RDG_CH_DDC_SAT_OFFSET), 1, "CH_DDC_SAT after one pass");
      read_check(12'(RDG_CH_DC_SAT_OFFSET), 1, "CH_DC_SAT after one pass");
    end

    // Every counter at once, then a clear in the cycle of more increments
    force_all_increments();
    force_all_increments();
    fork
      drv.write(12'(RDG_CTRL_OFFSET), RDG_CTRL_CNT_CLEAR_MASK);
      begin
        // The setup phase starts at this edge
        force_all_increments();
      end
    join
    for (int w = 0; w < RDG_NUM_WORDS; w++) begin
      if (RDG_WORD_OFFSET[w] >= RDG_CNT_JOBS_DONE_OFFSET &&
          RDG_WORD_OFFSET[w] <= RDG_CNT_DET_SAT_OFFSET) begin
        read_check(12'(RDG_WORD_OFFSET[w]), '0, "counter after clear");
      end
    end
    check(model.hit_clear_with_inc > 0, "no clear in an increment cycle");

    // Random increments with reads
    busy();
    drv.idle_max = 2;
    repeat (2000) random_transfer();
  endtask

  task automatic test_chan_saturation();
    quiet();
    chan_force    <= '1;
    chan_force_en <= 1'b1;
    for (int i = 0; i < CHAN_FULL_CYCLES; i++) begin
      chan_force.ovr.phase     <= PHASE_W'(i);
      chan_force.ddc_sat.phase <= PHASE_W'(i);
      chan_force.dc_sat.phase  <= PHASE_W'(i);
      @(posedge clk);
    end
    chan_force_en <= 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      drv.write(12'(RDG_CH_SEL_OFFSET), ch);
      for (int k = 0; k < NUM_CHCNT; k++) begin
        logic [31:0] expected;
        expected = (HEALTH_EN || k < 3) ? 32'h0000_FFFF : 32'h0;
        read_check(12'(RDG_CH_OVR_OFFSET + 4 * k), expected, "per-channel counter at full");
      end
    end
    check(model.hit_chcnt_full > 0, "no increment of a full counter");
    drv.write(12'(RDG_CTRL_OFFSET), RDG_CTRL_CNT_CLEAR_MASK);
    read_check(12'(RDG_CH_HOT_OFFSET), '0, "CH_HOT after clear");
  endtask

  // Reads every register at the offset and reset value the software header gives
  task automatic test_header();
    int          file;
    string       line;
    string       name;
    string       value;
    string       prefix;
    int unsigned number;
    int unsigned offset_of [string];
    int unsigned reset_of  [string];
    int unsigned array_base[string];
    int unsigned checked;
    quiet();
    file = $fopen("include/rdg_regs.h", "r");
    check(file != 0, "include/rdg_regs.h cannot be opened");
    if (file == 0) return;
    while ($fgets(
        line, file
    ) > 0) begin
      if ($sscanf(line, "#define %s %s", name, value) != 2) continue;
      if (name.len() > 10 && name.substr(name.len() - 10, name.len() - 1) == "_OFFSET(k)") begin
        if ($sscanf(value, "(0x%h", number) == 1) begin
          array_base[name.substr(0, name.len()-11)] = number;
        end
        continue;
      end
      if ($sscanf(value, "0x%h", number) != 1) continue;
      if (name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_OFFSET") begin
        offset_of[name.substr(0, name.len()-8)] = number;
      end
      if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_RESET") begin
        reset_of[name.substr(0, name.len()-7)] = number;
      end
    end
    $fclose(file);
    foreach (offset_of[key]) begin
      int w;
      prefix = key;
      w = model.word_index(12'(offset_of[prefix]));
      check(w >= 0, {prefix, " has no register in the map"});
      if (w < 0) continue;
      check({"RDG_", rdg_word_name(w)} == prefix, {prefix, " names another register"});
      if (reset_of.exists(prefix)) begin
        read_check(12'(offset_of[prefix]), reset_of[prefix], {prefix, " reset"});
        checked++;
      end else begin
        check(RDG_WORD_FROM_BUILD[w] != 0, {prefix, " has no reset value"});
        read_check(12'(offset_of[prefix]), BUILD_EXPECTED, {prefix, " build value"});
      end
    end
    foreach (array_base[key]) begin
      prefix = key;
      check(reset_of.exists(prefix), {prefix, " has no reset value"});
      for (int k = 0; k < FIR_TAPS; k++) begin
        read_check(12'(array_base[prefix] + 4 * k), reset_of[prefix], {prefix, " element reset"});
        checked++;
      end
    end
    check(checked >= 50, $sformatf("only %0d registers found in the header", checked));
  endtask

  // RING_SLOTS above 16 is refused and leaves the count as it was, also when
  // the value comes from a partial write
  task automatic test_ring_slots_limit();
    quiet();
    access_check(1'b1, 12'(RDG_RING_SLOTS_OFFSET), 32'd16, 1'b0, "RING_SLOTS 16");
    for (int value = MAX_SLOTS + 1; value < 32; value++) begin
      access_check(1'b1, 12'(RDG_RING_SLOTS_OFFSET), 32'(value), 1'b1, "RING_SLOTS above 16");
      check(ring_cfg.slots == RING_SLOTS_W'(MAX_SLOTS), "refused RING_SLOTS reached the ring");
    end
    read_check(12'(RDG_RING_SLOTS_OFFSET), 32'd16, "RING_SLOTS after refused writes");
    access_check(1'b1, 12'(RDG_RING_SLOTS_OFFSET), 32'hFFFF_FFF1, 1'b1,
                 "RING_SLOTS 17 in a wide word");
    access_check(1'b1, 12'(RDG_RING_SLOTS_OFFSET), 32'h20, 1'b0, "RING_SLOTS with an unlisted bit");
    read_check(12'(RDG_RING_SLOTS_OFFSET), 32'd0, "RING_SLOTS field of an unlisted bit");
    access_check(1'b1, 12'(RDG_RING_SLOTS_OFFSET), 32'd4, 1'b0, "RING_SLOTS 4");
    strobe_check(12'(RDG_RING_SLOTS_OFFSET), 32'h11, 4'b1110, 1'b0,
                 "RING_SLOTS 17 without its strobe");
    read_check(12'(RDG_RING_SLOTS_OFFSET), 32'd4, "RING_SLOTS after a write without its strobe");
  endtask

  // DESC_TAIL at or above DESC_COUNT is refused, with every ring size refusing
  // every tail while DESC_COUNT is 0
  task automatic test_desc_tail_limit();
    quiet();
    access_check(1'b1, 12'(RDG_DESC_TAIL_OFFSET), 32'd0, 1'b1, "DESC_TAIL with no ring");
    access_check(1'b1, 12'(RDG_DESC_COUNT_OFFSET), 32'd8, 1'b0, "DESC_COUNT 8");
    access_check(1'b1, 12'(RDG_DESC_TAIL_OFFSET), 32'd7, 1'b0, "DESC_TAIL 7 of 8");
    access_check(1'b1, 12'(RDG_DESC_TAIL_OFFSET), 32'd8, 1'b1, "DESC_TAIL at DESC_COUNT");
    access_check(1'b1, 12'(RDG_DESC_TAIL_OFFSET), 32'h1FFF, 1'b1, "DESC_TAIL at its largest");
    strobe_check(12'(RDG_DESC_TAIL_OFFSET), 32'h0000_0100, 4'b0010, 1'b1,
                 "DESC_TAIL 263 by byte 1");
    check(desc_cfg.tail == 13'd7, "refused DESC_TAIL reached the sequencer");
    read_check(12'(RDG_DESC_TAIL_OFFSET), 32'd7, "DESC_TAIL after refused writes");
    access_check(1'b1, 12'(RDG_DESC_TAIL_OFFSET), 32'hFFFF_E003, 1'b0,
                 "DESC_TAIL 3 in a wide word");
    read_check(12'(RDG_DESC_TAIL_OFFSET), 32'd3, "DESC_TAIL of unlisted bits");
  endtask

  // DESC_BASE and DESC_COUNT only while the sequencer is idle and the ring
  // empty, and a new size restarts the tail at entry 0
  task automatic test_desc_lock();
    logic [11:0] desc_regs[3];
    desc_regs = '{
        12'(RDG_DESC_BASE_LO_OFFSET),
        12'(RDG_DESC_BASE_HI_OFFSET),
        12'(RDG_DESC_COUNT_OFFSET)
    };
    quiet();
    access_check(1'b1, 12'(RDG_DESC_COUNT_OFFSET), 32'd16, 1'b0, "DESC_COUNT 16");
    access_check(1'b1, 12'(RDG_DESC_TAIL_OFFSET), 32'd5, 1'b0, "DESC_TAIL 5");

    // A descriptor queued
    status.desc_head = 13'd3;
    foreach (desc_regs[i]) access_check(1'b1, desc_regs[i], 32'h80, 1'b1, "ring not empty");
    read_check(12'(RDG_DESC_COUNT_OFFSET), 32'd16, "DESC_COUNT after a refused write");

    // The sequencer busy with the ring empty
    status.desc_head = 13'd5;
    status.seq_busy  = 1'b1;
    foreach (desc_regs[i]) access_check(1'b1, desc_regs[i], 32'h80, 1'b1, "sequencer busy");
    check(desc_cfg.count == 13'd16 && desc_cfg.base == '0, "refused write reached the sequencer");

    // Idle and empty: the same size keeps the tail, a new one restarts it
    status.seq_busy = 1'b0;
    access_check(1'b1, 12'(RDG_DESC_BASE_LO_OFFSET), 32'h0001_0080, 1'b0, "DESC_BASE_LO idle");
    access_check(1'b1, 12'(RDG_DESC_BASE_HI_OFFSET), 32'h12, 1'b0, "DESC_BASE_HI idle");
    access_check(1'b1, 12'(RDG_DESC_COUNT_OFFSET), 32'd16, 1'b0, "DESC_COUNT unchanged");
    read_check(12'(RDG_DESC_TAIL_OFFSET), 32'd5, "DESC_TAIL after the same size");
    access_check(1'b1, 12'(RDG_DESC_COUNT_OFFSET), 32'd4, 1'b0, "DESC_COUNT below the tail");
    read_check(12'(RDG_DESC_TAIL_OFFSET), 32'd0, "DESC_TAIL after a new size");
    check(desc_cfg.count == 13'd4 && desc_cfg.tail == '0, "new size not at the sequencer");
    status.desc_head = '0;
    access_check(1'b1, 12'(RDG_DESC_COUNT_OFFSET), 32'd0, 1'b0, "DESC_COUNT 0");
    access_check(1'b1, 12'(RDG_DESC_TAIL_OFFSET), 32'd0, 1'b1, "DESC_TAIL with the ring off");
  endtask

  // Each condition alone locks the ring registers, and STATUS.RING_LOCKED
  // shows it
  task automatic test_ring_lock(input string condition);
    ring_cfg_t ring_before;
    quiet();
    ring_writes(1'b0, "idle");
    ring_before = ring_cfg;
    case (condition)
      "acq_en": drv.write(12'(RDG_CTRL_OFFSET), RDG_CTRL_ACQ_EN_MASK);
      "pending": status.acq_pending = 1'b1;
      "active": status.acq_active = 1'b1;
      "seq_busy": status.seq_busy = 1'b1;
      "flight": begin
        acq_start_force <= 1'b1;
        @(posedge clk);
        acq_start_force <= 1'b0;
      end
      "slot_filling": status.slot_state[MAX_SLOTS-1] = SLOT_FILLING;
      "slot_filled": status.slot_state[0] = SLOT_FILLED;
      "slot_damaged": status.slot_state[$urandom_range(MAX_SLOTS-1, 0)] = SLOT_DAMAGED;
      default: check(1'b0, {"unknown lock condition ", condition});
    endcase
    ring_writes(1'b1, condition);
    check(
        ring_cfg.base == ring_before.base && ring_cfg.stride == ring_before.stride &&
          ring_cfg.slots == ring_before.slots,
        {condition, ": refused write reached the ring"});
    case (condition)
      "acq_en": drv.write(12'(RDG_CTRL_OFFSET), 32'h0);
      "flight": repeat (SLOT_DELAY) @(posedge clk);
      default:  status = '0;
    endcase
    ring_writes(1'b0, {condition, " cleared"});
  endtask

  task automatic test_random();
    busy();
    drv.idle_max = 3;
    repeat (5000) random_transfer();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test;

    apb.rst_n         = 1'b0;
    apb.psel          = 1'b0;
    apb.penable       = 1'b0;
    apb.pwrite        = 1'b0;
    apb.paddr         = '0;
    apb.pwdata        = '0;
    apb.pstrb         = '0;
    apb.pprot         = '0;
    ev_force          = '0;
    sat_force         = '0;
    sat_force_en      = 1'b0;
    chan_force        = '0;
    chan_force_en     = 1'b0;
    status            = '0;
    acq_start_force   = 1'b0;
    frame_start_force = 1'b0;
    rate_events       = 0;
    rate_sat          = 0;
    rate_chan         = 0;
    rate_status       = 0;
    rate_start        = 0;
    watchdog_limit    = 400_000;
    cycle             = 0;
    tb_errors         = 0;
    abort_pulses      = 0;
    restart_pulses    = 0;

    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (test == "chan_saturation") watchdog_limit = CHAN_FULL_CYCLES + 20_000;
    model = new(BUILD_EXPECTED, HEALTH_EN);
    drv   = new(apb);

    repeat (3) @(posedge clk);
    apb.rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      "reset_values":     test_reset_values();
      "access":           test_access();
      "irq_pulses":       test_irq_pulses();
      "strobes":          test_strobes();
      "back_to_back":     test_back_to_back();
      "reset_mid":        test_reset_mid();
      "shadow":           test_shadow();
      "counters":         test_counters();
      "chan_saturation":  test_chan_saturation();
      "random":           test_random();
      "header":           test_header();
      "ring_slots_limit": test_ring_slots_limit();
      "desc_tail_limit":  test_desc_tail_limit();
      "desc_lock":        test_desc_lock();
      default: begin
        if (test.len() > 10 && test.substr(0, 9) == "ring_lock_") begin
          test_ring_lock(test.substr(10, test.len() - 1));
        end else begin
          check(1'b0, {"unknown test ", test});
        end
      end
    endcase

    quiet();
    repeat (4) @(posedge clk);
    model.report();
    $display("tb: %0d transfers in %0d cycles", drv.transfers, cycle);
    if (model.errors == 0 && tb_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d model and %0d testbench mismatches", model.errors, tb_errors);
    end
    $finish;
  end

endmodule
