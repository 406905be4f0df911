// =============================================================================
// tb_acq_writer.sv : acquisition writer unit testbench
// =============================================================================

module tb_acq_writer #(
    parameter bit HEALTH_EN = 1'b0
);

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam longint RING_BASE = 64'h00_1234_0000;
  localparam int WATCHDOG = 600_000;
  localparam int HDR_WORDS = SLOT_HDR_BYTES / 4;

  string  test;
  int     num_acq;
  int     ring_slots;
  int     aw_ready_pct;
  int     w_ready_pct;
  int     lat_max;
  int     fixed_len;
  int     release_max;
  longint ring_stride;

  // Health thresholds, fixed for a whole test
  localparam longint HEALTH_FLOOR = 64'd0;
  localparam int HEALTH_DEAD = 250;
  localparam int HEALTH_HOT = 260;
  localparam int HEALTH_OVR = 2;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
  logic                         rst_n;
  logic        [AXI_ADDR_W-1:0] ring_base;
  logic        [AXI_ADDR_W-1:0] ring_stride_sig;
  logic        [      SLOT_W:0] ring_slots_sig;
  logic                         acq_start;
  logic        [     LEN_W-1:0] acq_len;
  logic                         smp_valid;
  logic        [           1:0] smp_phase;
  logic        [     LEN_W-1:0] smp_index;
  cplx16_t                      smp_data            [AFE_LANES];
  logic                         acq_end;
  logic                         acq_abort;
  acq_flags_t                   acq_flags;
  logic        [ AFE_LANES-1:0] ovr_lanes;
  logic        [           1:0] ovr_phase;
  logic                         aw_valid;
  axi_ax_t                      aw;
  logic                         aw_ready;
  logic                         w_valid;
  axi_w_t                       w;
  logic                         w_ready;
  logic                         b_valid;
  axi_b_t                       b;
  slot_entry_t                  slots               [MAX_SLOTS];
  logic        [    SLOT_W-1:0] oldest;
  logic        [      SLOT_W:0] used_count;
  logic        [ ACQ_NUM_W-1:0] next_num;
  logic                         release_slot;
  logic                         evt_filled;
  logic                         evt_dropped;
  logic                         evt_damaged;

  // DUT inputs change only at the falling edge, half a cycle after the
  // processes of the rising edge have set them, and the DUT outputs are
  // sampled two time units later for those processes. No process of the
  // rising edge then races the DUT or its assertions.
  logic                         rst_n_pin = 1'b0;
  logic        [AXI_ADDR_W-1:0] ring_base_pin;
  logic        [AXI_ADDR_W-1:0] ring_stride_sig_pin;
  logic        [      SLOT_W:0] ring_slots_sig_pin;
  logic                         acq_start_pin;
  logic        [     LEN_W-1:0] acq_len_pin;
  logic                         smp_valid_pin;
  logic        [           1:0] smp_phase_pin;
  logic        [     LEN_W-1:0] smp_index_pin;
  cplx16_t                      smp_data_pin        [AFE_LANES];
  logic                         acq_end_pin;
  logic                         acq_abort_pin;
  acq_flags_t                   acq_flags_pin;
  logic        [ AFE_LANES-1:0] ovr_lanes_pin;
  logic        [           1:0] ovr_phase_pin;
  logic                         aw_ready_pin;
  logic                         w_ready_pin;
  logic                         b_valid_pin;
  axi_b_t                       b_pin;
  logic                         release_slot_pin;
  logic                         aw_valid_dut;
  axi_ax_t                      aw_dut;
  logic                         w_valid_dut;
  axi_w_t                       w_dut;
  slot_entry_t                  slots_dut           [MAX_SLOTS];
  logic        [    SLOT_W-1:0] oldest_dut;
  logic        [      SLOT_W:0] used_count_dut;
  logic        [ ACQ_NUM_W-1:0] next_num_dut;
  logic                         evt_filled_dut;
  logic                         evt_dropped_dut;
  logic                         evt_damaged_dut;

  always @(negedge clk) begin
    rst_n_pin <= rst_n;
    ring_base_pin <= ring_base;
    ring_stride_sig_pin <= ring_stride_sig;
    ring_slots_sig_pin <= ring_slots_sig;
    acq_start_pin <= acq_start;
    acq_len_pin <= acq_len;
    smp_valid_pin <= smp_valid;
    smp_phase_pin <= smp_phase;
    smp_index_pin <= smp_index;
    for (int k = 0; k < AFE_LANES; k++) smp_data_pin[k] <= smp_data[k];
    acq_end_pin <= acq_end;
    acq_abort_pin <= acq_abort;
    acq_flags_pin <= acq_flags;
    ovr_lanes_pin <= ovr_lanes;
    ovr_phase_pin <= ovr_phase;
    aw_ready_pin <= aw_ready;
    w_ready_pin <= w_ready;
    b_valid_pin <= b_valid;
    b_pin <= b;
    release_slot_pin <= release_slot;
  end

  always @(negedge clk) begin
    #2;
    aw_valid <= aw_valid_dut;
    aw <= aw_dut;
    w_valid <= w_valid_dut;
    w <= w_dut;
    for (int k = 0; k < MAX_SLOTS; k++) slots[k] <= slots_dut[k];
    oldest <= oldest_dut;
    used_count <= used_count_dut;
    next_num <= next_num_dut;
    evt_filled <= evt_filled_dut;
    evt_dropped <= evt_dropped_dut;
    evt_damaged <= evt_damaged_dut;
  end

  rdg_acq_writer #(
      .HEALTH_EN(HEALTH_EN)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n_pin),
      .i_health_floor  (32'(HEALTH_FLOOR)),
      .i_health_dead   (16'(HEALTH_DEAD)),
      .i_health_hot    (16'(HEALTH_HOT)),
      .i_health_ovr    (16'(HEALTH_OVR)),
      .i_health_impulse(16'h1234),
      .i_ring_base     (ring_base_pin),
      .i_ring_stride   (ring_stride_sig_pin),
      .i_ring_slots    (ring_slots_sig_pin),
      .i_acq_start     (acq_start_pin),
      .i_acq_len       (acq_len_pin),
      .i_smp_valid     (smp_valid_pin),
      .i_smp_phase     (smp_phase_pin),
      .i_smp_index     (smp_index_pin),
      .i_smp_data      (smp_data_pin),
      .i_acq_end       (acq_end_pin),
      .i_acq_abort     (acq_abort_pin),
      .i_acq_flags     (acq_flags_pin),
      .i_ovr_lanes     (ovr_lanes_pin),
      .i_ovr_phase     (ovr_phase_pin),
      .o_aw_valid      (aw_valid_dut),
      .o_aw            (aw_dut),
      .i_aw_ready      (aw_ready_pin),
      .o_w_valid       (w_valid_dut),
      .o_w             (w_dut),
      .i_w_ready       (w_ready_pin),
      .i_b_valid       (b_valid_pin),
      .i_b             (b_pin),
      .o_slots         (slots_dut),
      .o_oldest        (oldest_dut),
      .o_used_count    (used_count_dut),
      .o_next_num      (next_num_dut),
      .i_release       (release_slot_pin),
      .o_evt_filled    (evt_filled_dut),
      .o_evt_dropped   (evt_dropped_dut),
      .o_evt_damaged   (evt_damaged_dut),
      .o_marks_valid   (),
      .o_marks_dead    (),
      .o_marks_hot     ()
  );

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  typedef enum int {
    EXP_FILLED,
    EXP_DAMAGED,
    EXP_FREED
  } expect_e;

  typedef struct {
    int         num;
    int         slot;
    int         len;
    bit         kept;
    bit         done;
    bit         discard;
    bit         damaged;
    expect_e    outcome;
    acq_flags_t flags;
    acq_flags_t hdr_flags;
    int         ovr[NUM_CH];
  } acq_t;

  acq_t   acqs                     [        $];
  int     slot_owner               [MAX_SLOTS];
  int     errors = 0;
  longint cycle = 0;
  int     cnt_filled = 0;
  int     cnt_dropped = 0;
  int     cnt_damaged = 0;
  int     exp_filled = 0;
  int     exp_dropped = 0;
  int     exp_damaged = 0;
  int     ovr_acc                  [   NUM_CH];
  int     tb_next_num = 0;
  int     tb_newest = 0;
  int     open_idx = -1;
  bit     stall_aw = 0;
  int     err_acq = -1;
  int     err_burst = -1;
  int     release_filling_acq = -1;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  function automatic cplx16_t sample (input int num, input int ch, input int m);
    cplx16_t s;
    s.re = 16'(num * 7919 + ch * 131 + m * 17 + 5);
    s.im = 16'(~(num * 31 + ch * 1009 + m * 3));
    return s;
  endfunction

  function automatic longint slot_addr(input int s);
    return RING_BASE + longint'(s) * ring_stride;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED: cycle watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Memory model at the client interface
  // ---------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int     len;
    int     slot;
  } burst_t;

  typedef struct {
    longint due;
    logic [1:0] resp;
  } resp_t;

  logic   [31:0] mem            [longint];
  burst_t        aw_q           [        $];
  resp_t         b_q            [        $];
  int            wbeat = 0;
  int            slot_bursts    [MAX_SLOTS];
  int            slot_out       [MAX_SLOTS];
  int            slot_after_err [MAX_SLOTS];
  bit            slot_err_seen  [MAX_SLOTS];
  longint        last_b_due = 0;

  function automatic int addr_slot(input longint addr);
    if (addr < RING_BASE) return -1;
    if ((addr - RING_BASE) / ring_stride >= ring_slots) return -1;
    return int'((addr - RING_BASE) / ring_stride);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
    end else begin
      aw_ready <= !stall_aw && ($urandom_range(99) < aw_ready_pct);
      w_ready  <= ($urandom_range(99) < w_ready_pct);

      // Requests
      if (aw_valid && aw_ready) begin
        burst_t bt;
        int     s;
        bt.addr = longint'(aw.addr);
        bt.len  = int'(aw.len);
        s       = addr_slot(bt.addr);
        bt.slot = s;
        if (s < 0 || slot_owner[s] < 0) begin
          fail($sformatf("burst at %h outside every kept slot", aw.addr));
        end else begin
          longint ofs;
          ofs = bt.addr - slot_addr(s);
          if (ofs + 512 > 1024 + 256 * acqs[slot_owner[s]].len)
            fail($sformatf("burst at %h past the end of slot %0d", aw.addr, s));
          if (slot_err_seen[s]) begin
            slot_after_err[s]++;
            if (slot_after_err[s] > 1)
              fail($sformatf("slot %0d issued a burst after its error response", s));
          end
          slot_bursts[s]++;
          slot_out[s]++;
        end
        if (aw.len != 15 || aw.id != WR_ID_ACQ || aw.addr[8:0] != 0)
          fail($sformatf("burst %h has length %0d ID %0d", aw.addr, aw.len, aw.id));
        aw_q.push_back(bt);
      end

      // Data
      if (w_valid && w_ready) begin
        if (aw_q.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          burst_t bt;
          bt = aw_q[0];
          for (int k = 0; k < 8; k++) begin
            mem[(bt.addr+32*wbeat+4*k)>>2] = w.data[32*k+:32];
          end
          if (w.strb != '1) fail("partial strobes");
          if (w.last != (wbeat == bt.len)) fail($sformatf("WLAST on beat %0d", wbeat));
          if (wbeat == bt.len) begin
            resp_t r;
            r.due = cycle + 1 + $urandom_range(lat_max);
            if (r.due <= last_b_due) r.due = last_b_due + 1;
            last_b_due = r.due;
            r.resp = pick_resp(bt);
            b_q.push_back(r);
            void'(aw_q.pop_front());
            wbeat = 0;
          end else begin
            wbeat++;
          end
        end
      end

      // Responses in order, one ID
      b_valid <= 1'b0;
      if (b_q.size() > 0 && b_q[0].due <= cycle) begin
        b_valid <= 1'b1;
        b.id    <= WR_ID_ACQ;
        b.resp  <= b_q[0].resp;
        void'(b_q.pop_front());
      end
    end
  end

  // Burst count per slot, in W completion order, picks the injected error
  int slot_wdone[MAX_SLOTS];

  function automatic logic [1:0] pick_resp(input burst_t bt);
    logic [1:0] resp;
    resp = AXI_RESP_OKAY;
    if (bt.slot >= 0 && slot_owner[bt.slot] >= 0) begin
      if (acqs[slot_owner[bt.slot]].num == err_acq && slot_wdone[bt.slot] == err_burst)
        resp = (err_burst % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      slot_wdone[bt.slot]++;
    end
    return resp;
  endfunction

  // Response bookkeeping as the writer sees it
  burst_t b_track[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_valid && aw_ready)
        b_track.push_back('{addr: longint'(aw.addr), len: 15, slot: addr_slot(longint'(aw.addr))
                          });
      if (b_valid) begin
        burst_t bt;
        if (b_track.size() == 0) begin
          fail("response with nothing outstanding");
        end else begin
          bt = b_track.pop_front();
          if (bt.slot >= 0) begin
            slot_out[bt.slot]--;
            if (b.resp != AXI_RESP_OKAY) slot_err_seen[bt.slot] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot outcomes and events
  // ---------------------------------------------------------------------------
  // The sequencer model releases the oldest slot once it has an outcome. It
  // runs in the same process after the outcome checks, so a slot that gets
  // its outcome and is released at one edge is always checked first.
  slot_state_e prev_state       [MAX_SLOTS];
  int          release_wait = 0;
  bit          hold_release = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < MAX_SLOTS; s++) prev_state[s] <= SLOT_FREE;
    end else begin
      if (evt_filled) cnt_filled++;
      if (evt_dropped) cnt_dropped++;
      if (evt_damaged) cnt_damaged++;
      for (int s = 0; s < MAX_SLOTS; s++) begin
        prev_state[s] <= slots[s].state;
        if (prev_state[s] == SLOT_FILLING && slots[s].state != SLOT_FILLING) begin
          slot_outcome(s, slots[s].state);
        end
      end
    end

    release_slot <= 1'b0;
    if (rst_n && !release_slot && !hold_release && used_count != 0) begin
      int i;
      i = slot_owner[oldest];
      if (slots[oldest].state == SLOT_FILLED || slots[oldest].state == SLOT_DAMAGED) begin
        if (release_wait == 0) begin
          release_slot <= 1'b1;
          release_wait = $urandom_range(release_max);
          if (i >= 0) slot_owner[oldest] = -1;
        end else begin
          release_wait--;
        end
      end else if (slots[oldest].state == SLOT_FILLING && i >= 0 &&
                   acqs[i].num == release_filling_acq && !acqs[i].discard) begin
        release_slot <= 1'b1;
        acqs[i].discard = 1'b1;
      end
    end
  end

  task automatic slot_outcome(input int s, input slot_state_e state);
    int i;
    i = slot_owner[s];
    if (i < 0) begin
      fail($sformatf("slot %0d left FILLING with no acquisition", s));
      return;
    end
    if (slot_out[s] != 0)
      fail($sformatf("slot %0d took its outcome with %0d responses missing", s, slot_out[s]));
    if (!acqs[i].done && !slots[s].flags.overflow && !slots[s].flags.bus_error)
      fail($sformatf("slot %0d took its outcome before its acquisition ended", s));
    acqs[i].outcome = acqs[i].discard ? EXP_FREED : acqs[i].damaged ? EXP_DAMAGED : EXP_FILLED;
    case (acqs[i].outcome)
      EXP_FILLED: begin
        if (state != SLOT_FILLED)
          fail($sformatf(
               "acquisition %0d: slot %0d is %s, expected FILLED", acqs[i].num, s, state.name()));
        else check_record(i);
        exp_filled++;
      end
      EXP_DAMAGED: begin
        if (state != SLOT_DAMAGED)
          fail($sformatf(
               "acquisition %0d: slot %0d is %s, expected DAMAGED", acqs[i].num, s, state.name()));
        if (slots[s].flags != acqs[i].flags)
          fail($sformatf(
               "acquisition %0d: flags %b, expected %b", acqs[i].num, slots[s].flags, acqs[i].flags
               ));
        exp_damaged++;
      end
      EXP_FREED: begin
        if (state != SLOT_FREE)
          fail($sformatf(
               "discarded acquisition %0d: slot %0d is %s, expected FREE",
               acqs[i].num,
               s,
               state.name()
               ));
        if (acqs[i].damaged) exp_damaged++;
      end
    endcase
    if (state != SLOT_FREE && (slots[s].acq_num != 16'(acqs[i].num) ||
                               slots[s].rec_len != LEN_W'(acqs[i].len)))
      fail($sformatf(
           "slot %0d entry holds number %0d length %0d", s, slots[s].acq_num, slots[s].rec_len));
    if (state == SLOT_FREE) slot_owner[s] = -1;
  endtask

  // Header words and slot marks of channel health, from the record's samples
  logic [31:0] health_word    [HDR_WORDS];
  int          health_flagged;

  task automatic health_words(input int i, input int len);
    longint              energy  [NUM_CH];
    longint              sorted  [     $];
    longint              median;
    logic   [NUM_CH-1:0] dead;
    logic   [NUM_CH-1:0] hot;
    int                  flagged;
    int                  s;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint sum;
      sum = 0;
      for (int m = 0; m < len; m++) begin
        cplx16_t v;
        v = sample (acqs[i].num, ch, m);
        sum += longint'($signed(v.re)) * $signed(v.re) + longint'($signed(v.im)) * $signed(v.im);
      end
      energy[ch] = sum >> 10;
      if (energy[ch] >= HEALTH_FLOOR) sorted.push_back(energy[ch]);
    end
    sorted.sort();
    median  = (sorted.size() == 0) ? 0 : sorted[(sorted.size()-1)/2];
    flagged = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      dead[ch] = (energy[ch] < HEALTH_FLOOR) || (256 * energy[ch] < median * HEALTH_DEAD);
      hot[ch] = !dead[ch] && ((256 * energy[ch] > median * HEALTH_HOT) ||
                              (acqs[i].ovr[ch] > HEALTH_OVR));
      flagged += dead[ch] || hot[ch];
    end
    health_flagged += flagged;
    for (int k = 0; k < HDR_WORDS; k++) health_word[k] = '0;
    health_word[2] = dead[31:0];
    health_word[3] = dead[63:32];
    health_word[4] = hot[31:0];
    health_word[5] = hot[63:32];
    health_word[6] = 32'h1234;
    health_word[7] = {15'b0, flagged > 32, 1'b0, 7'(flagged), 1'b0, 7'(sorted.size())};
    for (int ch = 0; ch < NUM_CH; ch++) health_word[8+ch] = 32'(energy[ch]);
    health_word[104] = 32'(median);
    s = acqs[i].slot;
    if (slots[s].flagged !== (dead | hot) || slots[s].unusable !== (flagged > 32))
      fail($sformatf(
           "acquisition %0d: slot marks %h unusable %0b, expected %h %0b",
           acqs[i].num,
           slots[s].flagged,
           slots[s].unusable,
           dead | hot,
           flagged > 32
           ));
  endtask

  // Every byte of record and header
  task automatic check_record(input int i);
    longint        base;
    int            len;
    int            bad;
    logic   [31:0] got;
    logic   [31:0] want;
    base = slot_addr(acqs[i].slot);
    len  = acqs[i].len;
    bad  = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int m = 0; m < len; m++) begin
        longint a;
        a = base + 1024 + ((ch / 16) * (len / 16) + m / 16) * 1024 + (ch % 16) * 64 + (m % 16) * 4;
        want = sample (acqs[i].num, ch, m);
        got = mem.exists(a >> 2) ? mem[a>>2] : 32'hxxxx_xxxx;
        if (got !== want) begin
          if (bad < 5)
            fail($sformatf(
                 "acquisition %0d ch %0d m %0d: %h, expected %h", acqs[i].num, ch, m, got, want));
          bad++;
        end
      end
    end
    if (HEALTH_EN) health_words(i, len);
    for (int k = 0; k < HDR_WORDS; k++) begin
      want = '0;
      if (k == 0) want = {5'b0, 11'(len), 16'(acqs[i].num)};
      if (k == 1) want = 32'(acqs[i].hdr_flags);
      if (k >= 72 && k < 104) want = {16'(acqs[i].ovr[2*(k-72)+1]), 16'(acqs[i].ovr[2*(k-72)])};
      if (HEALTH_EN && ((k >= 2 && k < 72) || k == 104)) want = health_word[k];
      got = mem.exists((base + 4 * k) >> 2) ? mem[(base+4*k)>>2] : 32'hxxxx_xxxx;
      if (got !== want) begin
        if (bad < 10)
          fail($sformatf(
               "acquisition %0d header word %0d: %h, expected %h", acqs[i].num, k, got, want));
        bad++;
      end
    end
    if (bad > 0) fail($sformatf("acquisition %0d: %0d words wrong", acqs[i].num, bad));
  endtask

  // ---------------------------------------------------------------------------
  // DDC driver
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    acq_start <= 1'b0;
    acq_end   <= 1'b0;
    acq_abort <= 1'b0;
    acq_flags <= '0;
    smp_valid <= 1'b0;
  endtask

  // Overrange pulses are counted by the testbench too
  always @(posedge clk) begin
    logic [AFE_LANES-1:0] lanes;
    logic [          1:0] phase;
    lanes = '0;
    phase = 2'($urandom_range(3));
    for (int l = 0; l < AFE_LANES; l++) lanes[l] = ($urandom_range(99) < 3);
    ovr_lanes <= lanes;
    ovr_phase <= phase;
  end

  task automatic clear_ovr();
    for (int c = 0; c < NUM_CH; c++) ovr_acc[c] = 0;
  endtask

  // Monitor at the DUT's own sampling edge: overrange counts, start decisions
  int mon_open = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < AFE_LANES; l++) begin
        if (ovr_lanes[l] && ovr_acc[4*l+ovr_phase] < 65535) ovr_acc[4*l+ovr_phase]++;
      end
      if (mon_open >= 0 && (acq_end || acq_abort || acq_start)) begin
        for (int c = 0; c < NUM_CH; c++) acqs[mon_open].ovr[c] = ovr_acc[c];
        clear_ovr();
      end
      if (acq_start) begin
        int i;
        i = acqs.size() - 1;
        if (next_num != 16'(acqs[i].num))
          fail($sformatf("next number %0d, expected %0d", next_num, acqs[i].num));
        acqs[i].slot = tb_newest;
        acqs[i].kept = (ring_slots != 0) && (slots[tb_newest].state == SLOT_FREE);
        if (acqs[i].kept) begin
          if (slot_owner[tb_newest] >= 0)
            fail($sformatf(
                 "slot %0d reported FREE while acquisition %0d holds it",
                 tb_newest,
                 acqs[slot_owner[tb_newest]].num
                 ));
          slot_owner[tb_newest] = i;
          tb_newest             = (tb_newest + 1) % ring_slots;
        end else begin
          exp_dropped++;
        end
        mon_open = i;
      end else if (acq_end || acq_abort) begin
        mon_open = -1;
      end
    end
  end

  // Close the open acquisition; the DUT sees it at the next edge
  task automatic close_open(input bit is_end, input acq_flags_t flags, input bit restart);
    int i;
    i = open_idx;
    if (i < 0) return;
    acqs[i].done = 1'b1;
    open_idx     = -1;
    // A stopped acquisition records nothing more
    if (acqs[i].flags.overflow || acqs[i].flags.bus_error) return;
    if (is_end && !restart) acqs[i].hdr_flags = flags;
    acqs[i].flags = acqs[i].flags | flags;
    if (restart) acqs[i].flags.restarted = 1'b1;
    if (!is_end || restart || flags != '0) acqs[i].damaged = 1'b1;
  endtask

  task automatic start_acq(input int len, input bit restart_open);
    acq_t a;
    @(posedge clk);
    if (restart_open) close_open(1'b0, '0, 1'b1);
    a.num       = tb_next_num;
    a.len       = len;
    a.slot      = -1;
    a.kept      = 1'b0;
    a.done      = 1'b0;
    a.discard   = 1'b0;
    a.damaged   = 1'b0;
    a.flags     = '0;
    a.hdr_flags = '0;
    a.outcome   = EXP_FILLED;
    for (int c = 0; c < NUM_CH; c++) a.ovr[c] = 0;
    tb_next_num = (tb_next_num + 1) % 65536;
    acqs.push_back(a);
    open_idx = acqs.size() - 1;
    acq_start <= 1'b1;
    acq_len   <= LEN_W'(len);
    @(posedge clk);
    acq_start <= 1'b0;
  endtask

  // Drive m = first .. last, one beat every gap cycles
  task automatic drive_samples(input int num, input int first, input int last, input int gap);
    for (int m = first; m < last; m++) begin
      for (int p = 0; p < 4; p++) begin
        smp_valid <= 1'b1;
        smp_phase <= 2'(p);
        smp_index <= LEN_W'(m);
        for (int l = 0; l < AFE_LANES; l++) smp_data[l] <= sample (num, 4 * l + p, m);
        @(posedge clk);
        smp_valid <= 1'b0;
        repeat (gap - 1) @(posedge clk);
      end
    end
  endtask

  task automatic end_acq(input acq_flags_t flags);
    acq_end   <= 1'b1;
    acq_flags <= flags;
    close_open(1'b1, flags, 1'b0);
    @(posedge clk);
    acq_end   <= 1'b0;
    acq_flags <= '0;
  endtask

  task automatic abort_acq(input acq_flags_t flags);
    acq_abort <= 1'b1;
    acq_flags <= flags;
    close_open(1'b0, flags, 1'b0);
    @(posedge clk);
    acq_abort <= 1'b0;
    acq_flags <= '0;
  endtask

  task automatic full_acq(input int len, input int gap);
    int n;
    start_acq(len, 1'b0);
    n = acqs[$].num;
    repeat ($urandom_range(1, 6)) @(posedge clk);
    drive_samples(n, 0, len, gap);
    repeat ($urandom_range(1, 4)) @(posedge clk);
    end_acq('0);
  endtask

  function automatic int random_len();
    int lens[5] = '{64, 128, 256, 512, 1024};
    if (fixed_len > 0) return fixed_len;
    return lens[$urandom_range(4)];
  endfunction

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    idle_inputs();
    repeat (cycles) @(posedge clk);
    aw_q.delete();
    b_q.delete();
    b_track.delete();
    acqs.delete();
    wbeat       = 0;
    tb_next_num = 0;
    tb_newest   = 0;
    open_idx    = -1;
    mon_open    = -1;
    last_b_due  = 0;
    clear_ovr();
    for (int s = 0; s < MAX_SLOTS; s++) begin
      slot_owner[s]     = -1;
      slot_bursts[s]    = 0;
      slot_out[s]       = 0;
      slot_after_err[s] = 0;
      slot_err_seen[s]  = 0;
      slot_wdone[s]     = 0;
    end
    rst_n <= 1'b1;
  endtask

  // Handshake outputs stay low in any cycle with reset low, checked where the
  // outputs are sampled
  always @(negedge clk) begin
    #2;
    if (!rst_n_pin && (aw_valid_dut || w_valid_dut)) fail("writer valid high in reset");
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic wait_idle();
    int guard;
    guard = 0;
    while (1) begin
      bit busy;
      busy = 0;
      for (int i = 0; i < acqs.size(); i++) begin
        if (acqs[i].kept && slot_owner[acqs[i].slot] >= 0 &&
            slots[acqs[i].slot].state == SLOT_FILLING)
          busy = 1;
      end
      if (!busy && b_q.size() == 0 && aw_q.size() == 0) break;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic run_basic();
    for (int k = 0; k < num_acq; k++) begin
      full_acq(random_len(), 4);
      repeat ($urandom_range(0, 300)) @(posedge clk);
    end
  endtask

  // Ring of two slots with no release: the third and fourth starts are dropped
  task automatic run_drop();
    hold_release <= 1'b1;
    for (int k = 0; k < 4; k++) begin
      full_acq(64, 4);
      repeat (50) @(posedge clk);
    end
    wait_idle();
    if (used_count != 2) fail($sformatf("used count %0d, expected 2", used_count));
    hold_release <= 1'b0;
    for (int k = 0; k < 2; k++) begin
      full_acq(128, 4);
      repeat (20) @(posedge clk);
    end
  endtask

  // Abort, restart, short frame, then clean records
  task automatic run_abort();
    acq_flags_t f;
    full_acq(64, 4);
    start_acq(256, 1'b0);
    drive_samples(acqs[$].num, 0, 100, 4);
    f = '0;
    f.lost_sync = 1'b1;
    abort_acq(f);
    repeat (10) @(posedge clk);
    start_acq(128, 1'b0);
    drive_samples(acqs[$].num, 0, 40, 4);
    start_acq(64, 1'b1);
    drive_samples(acqs[$].num, 0, 64, 4);
    f = '0;
    f.short_frame = 1'b1;
    end_acq(f);
    repeat (10) @(posedge clk);
    start_acq(64, 1'b0);
    abort_acq('0);
    full_acq(128, 4);
    full_acq(64, 5);
  endtask

  // AW held off long enough for the double buffer to overflow
  task automatic run_overflow();
    full_acq(64, 4);
    start_acq(256, 1'b0);
    acqs[$].flags.overflow = 1'b1;
    acqs[$].damaged = 1'b1;
    drive_samples(acqs[$].num, 0, 8, 4);
    stall_aw <= 1'b1;
    drive_samples(acqs[$].num, 8, 64, 4);
    stall_aw <= 1'b0;
    drive_samples(acqs[$].num, 64, 256, 4);
    end_acq('0);
    full_acq(64, 4);
    full_acq(128, 4);
  endtask

  // Error responses on a data burst and on a header burst
  task automatic run_slverr();
    full_acq(64, 4);
    err_acq   = 1;
    err_burst = 3;
    start_acq(128, 1'b0);
    acqs[$].flags.bus_error = 1'b1;
    acqs[$].damaged = 1'b1;
    drive_samples(acqs[$].num, 0, 128, 4);
    end_acq('0);
    wait_idle();
    err_acq   = 2;
    err_burst = 8 * 4 + 1;
    start_acq(64, 1'b0);
    acqs[$].flags.bus_error = 1'b1;
    acqs[$].damaged = 1'b1;
    drive_samples(acqs[$].num, 0, 64, 4);
    end_acq('0);
    full_acq(64, 4);
  endtask

  // Release of a slot while it fills
  task automatic run_release_filling();
    full_acq(64, 4);
    release_filling_acq <= 1;
    full_acq(128, 4);
    repeat (5) @(posedge clk);
    release_filling_acq <= 2;
    start_acq(128, 1'b0);
    drive_samples(acqs[$].num, 0, 50, 4);
    abort_acq('0);
    full_acq(64, 4);
    full_acq(64, 4);
  endtask

  // Reset in mid-traffic, then a start in the first cycle after reset
  task automatic run_reset();
    full_acq(64, 4);
    start_acq(256, 1'b0);
    drive_samples(acqs[$].num, 0, 70, 4);
    apply_reset(3);
    full_acq_now(128);
    full_acq(64, 4);
  endtask

  // Start in the very cycle that apply_reset releases reset
  task automatic full_acq_now(input int len);
    acq_t a;
    a.num       = tb_next_num;
    a.len       = len;
    a.slot      = -1;
    a.kept      = 1'b0;
    a.done      = 1'b0;
    a.discard   = 1'b0;
    a.damaged   = 1'b0;
    a.flags     = '0;
    a.hdr_flags = '0;
    a.outcome   = EXP_FILLED;
    for (int c = 0; c < NUM_CH; c++) a.ovr[c] = 0;
    tb_next_num++;
    acqs.push_back(a);
    open_idx = acqs.size() - 1;
    acq_start <= 1'b1;
    acq_len   <= LEN_W'(len);
    @(posedge clk);
    acq_start <= 1'b0;
    drive_samples(a.num, 0, len, 4);
    end_acq('0);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    if (!$value$plusargs("ACQS=%d", num_acq)) num_acq = 10;
    if (!$value$plusargs("SLOTS=%d", ring_slots)) ring_slots = 4;
    if (!$value$plusargs("AW_READY=%d", aw_ready_pct)) aw_ready_pct = 80;
    if (!$value$plusargs("W_READY=%d", w_ready_pct)) w_ready_pct = 80;
    if (!$value$plusargs("LAT_MAX=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("LEN=%d", fixed_len)) fixed_len = 0;
    if (!$value$plusargs("RELEASE_MAX=%d", release_max)) release_max = 400;
    ring_stride     = 1024 + 256 * 1024 + 4096;

    ring_base       = AXI_ADDR_W'(RING_BASE);
    ring_stride_sig = AXI_ADDR_W'(ring_stride);
    ring_slots_sig  = (SLOT_W + 1)'(ring_slots);
    smp_index       = '0;
    smp_phase       = '0;
    acq_len         = '0;
    for (int l = 0; l < AFE_LANES; l++) smp_data[l] = '0;
    idle_inputs();
    apply_reset(5);
    repeat (3) @(posedge clk);

    case (test)
      "basic":           run_basic();
      "drop":            run_drop();
      "abort":           run_abort();
      "overflow":        run_overflow();
      "slverr":          run_slverr();
      "release_filling": run_release_filling();
      "reset":           run_reset();
      default:           fail($sformatf("unknown test %s", test));
    endcase
    wait_idle();

    // Release what is left so that discarded and damaged slots are all counted
    repeat (release_max + 200) @(posedge clk);

    for (int i = 0; i < acqs.size(); i++) begin
      if (acqs[i].kept && slots[acqs[i].slot].state == SLOT_FILLING &&
          slot_owner[acqs[i].slot] >= 0)
        fail($sformatf("acquisition %0d never left FILLING", acqs[i].num));
    end
    if (cnt_filled != exp_filled)
      fail($sformatf("%0d filled events, expected %0d", cnt_filled, exp_filled));
    if (cnt_dropped != exp_dropped)
      fail($sformatf("%0d dropped events, expected %0d", cnt_dropped, exp_dropped));
    if (cnt_damaged != exp_damaged)
      fail($sformatf("%0d damaged events, expected %0d", cnt_damaged, exp_damaged));
    if (exp_filled == 0) fail("no record was checked");
    if (HEALTH_EN) begin
      $display("%0d channels flagged in the checked records", health_flagged);
      if (health_flagged == 0) fail("no channel was flagged");
    end

    $display("%s: %0d acquisitions, %0d filled, %0d dropped, %0d damaged, %0d cycles", test,
             acqs.size(), exp_filled, exp_dropped, exp_damaged, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
