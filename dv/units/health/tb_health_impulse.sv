// =============================================================================
// tb_health_impulse.sv : impulse detector against its reference model
// =============================================================================

module tb_health_impulse #(
    parameter bit STANDALONE = 1'b1
);

  import rdg_pkg::*;
  import rdg_afe_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 38;
  localparam int MAX_N = 4 * REC_LEN_MAX;
  localparam longint WATCHDOG_CYCLES = 5_000_000;

  string test_name;
  bit    done = 1'b0;
  bit    passed = 1'b0;
  int    records;
  int    reset_cycles;
  int    errors;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  longint cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic       [         15:0]            threshold;
  logic       [         11:0]            blank;
  logic                                  in_valid;
  logic       [          1:0]            in_phase;
  logic       [          1:0]            in_step;
  logic       [          9:0]            in_group;
  logic       [AFE_LANES-1:0][ADC_W-1:0] in_data;
  logic       [AFE_LANES-1:0]            in_ovr;
  logic                                  in_first;
  logic       [    LEN_W-1:0]            in_len;
  logic                                  in_last;
  logic                                  in_abort;
  acq_flags_t                            in_flags;
  logic                                  out_valid;
  logic       [          1:0]            out_phase;
  logic       [          1:0]            out_step;
  logic       [          9:0]            out_group;
  logic       [AFE_LANES-1:0][ADC_W-1:0] out_data;
  logic       [AFE_LANES-1:0]            out_ovr;
  logic                                  out_first;
  logic       [    LEN_W-1:0]            out_len;
  logic                                  out_last;
  logic                                  out_abort;
  acq_flags_t                            out_flags;
  logic       [   NUM_CH-1:0]            impulse;

  // The delay lines of the DDC lanes return the detector output of three
  // cycles before as the earlier neighbour, as in the top level
  logic       [AFE_LANES-1:0][ADC_W-1:0] older;

  for (genvar lane = 0; lane < AFE_LANES; lane++) begin : g_history
    rdg_ddc_lane #(
        .HISTORY_TAP(rdg_health_pkg::IMP_OLDER_TAP)
    ) u_history (
        .i_clk     (clk),
        .i_sample  (out_data[lane]),
        .i_coef    ('0),
        .i_acc_step('0),
        .i_out_en  (1'b0),
        .o_data    (),
        .o_sat_re  (),
        .o_sat_im  (),
        .o_history (older[lane])
    );
  end

  rdg_health_impulse dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_threshold (threshold),
      .i_blank     (blank),
      .i_slot_valid(in_valid),
      .i_slot_phase(in_phase),
      .i_slot_step (in_step),
      .i_slot_group(in_group),
      .i_slot_data (in_data),
      .i_slot_ovr  (in_ovr),
      .i_acq_first (in_first),
      .i_acq_len   (in_len),
      .i_acq_last  (in_last),
      .i_acq_abort (in_abort),
      .i_acq_flags (in_flags),
      .i_older     (older),
      .o_slot_valid(out_valid),
      .o_slot_phase(out_phase),
      .o_slot_step (out_step),
      .o_slot_group(out_group),
      .o_slot_data (out_data),
      .o_slot_ovr  (out_ovr),
      .o_acq_first (out_first),
      .o_acq_len   (out_len),
      .o_acq_last  (out_last),
      .o_acq_abort (out_abort),
      .o_acq_flags (out_flags),
      .o_impulse   (impulse)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // One record at a time: the input samples, the samples delivered per
  // channel, and the expected output and hits from the rule of the spec.
  int e_in          [NUM_CH] [MAX_N];
  int r_exp         [NUM_CH] [MAX_N];
  bit hit_exp       [NUM_CH] [MAX_N];
  int r_seen        [NUM_CH] [MAX_N];
  bit hit_seen      [NUM_CH] [MAX_N];
  int delivered     [NUM_CH];
  int seen          [NUM_CH];
  int rec_blank;
  int rec_thresh;
  int total_hits;
  int expected_hits;

  function automatic int median5(int q[5]);
    int v [5];
    int t;
    v = q;
    for (int i = 0; i < 5; i++) begin
      for (int j = 0; j < 4 - i; j++) begin
        if (v[j] > v[j+1]) begin
          t      = v[j];
          v[j]   = v[j+1];
          v[j+1] = t;
        end
      end
    end
    return v[2];
  endfunction

  function automatic int branch_sign(int n);
    return (n % 4 < 2) ? 1 : -1;
  endfunction

  function automatic int abs_int(int v);
    return (v < 0) ? -v : v;
  endfunction

  // Rule of section 3 on one channel, in the order of n
  function automatic void model_record();
    int z;
    int f      [4];
    int h      [3];
    int q      [5];
    int m;
    int p;
    int choice;
    int y;
    bit u1;
    bit u2;
    expected_hits = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int n = 0; n < delivered[c]; n++) begin
        r_exp[c][n]   = e_in[c][n];
        hit_exp[c][n] = 1'b0;
        if (rec_thresh == 0 || n < rec_blank) continue;

        z = branch_sign(n) * e_in[c][n];
        for (int k = 1; k <= 4; k++) begin
          if (n + 2 * k < delivered[c]) f[k-1] = branch_sign(n + 2 * k) * e_in[c][n+2*k];
          else if (n - 2 >= rec_blank) f[k-1] = branch_sign(n - 2) * r_exp[c][n-2];
          else f[k-1] = 0;
        end
        for (int k = 1; k <= 3; k++) begin
          if (n - 2 * k >= rec_blank) h[k-1] = branch_sign(n - 2 * k) * r_exp[c][n-2*k];
          else if (k == 1) h[0] = median5('{z, f[0], f[1], f[2], f[3]});
          else h[k-1] = h[k-2];
        end

        q[0] = 11 * h[2] - 23 * h[1] + 28 * h[0];
        q[1] = -8 * h[1] + 24 * h[0];
        q[2] = -6 * h[1] + 15 * h[0] + 7 * f[0];
        q[3] = -9 * h[1] + 20 * h[0] + 5 * f[1];
        q[4] = -9 * h[1] + 22 * h[0] + 3 * f[2];
        m = median5(q);
        p = 12 * (h[0] + f[0]) - 4 * (h[1] + f[1]);
        u1 = abs_int(3 * f[0] - h[0] - 2 * f[1]) > 3 * rec_thresh;
        u2 = abs_int(2 * f[1] - f[0] - f[2]) > 2 * rec_thresh;
        choice = (!u1 && !u2) ? p : !u1 ? q[2] : !u2 ? q[3] : m;
        y = (abs_int(choice - m) <= 16 * rec_thresh) ? choice : m;

        if (abs_int(16 * z - m) > 16 * rec_thresh) begin
          y = branch_sign(n) * (y >>> 4);
          if (y > 8191) y = 8191;
          if (y < -8192) y = -8192;
          r_exp[c][n]   = y;
          hit_exp[c][n] = 1'b1;
          expected_hits++;
        end
      end
    end
  endfunction

  function automatic void check_record(string what);
    int bad;
    bad = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (seen[c] != delivered[c]) begin
        $error("%s: channel %0d left %0d samples of %0d", what, c, seen[c], delivered[c]);
        bad++;
      end
      for (int n = 0; n < seen[c] && n < delivered[c]; n++) begin
        if (r_seen[c][n] != r_exp[c][n] || hit_seen[c][n] != hit_exp[c][n]) begin
          if (bad < 10) begin
            $error("%s: channel %0d sample %0d out %0d hit %0d, expected %0d hit %0d (in %0d)",
                   what, c, n, r_seen[c][n], hit_seen[c][n], r_exp[c][n], hit_exp[c][n],
                   e_in[c][n]);
          end
          bad++;
        end
      end
    end
    errors += bad;
  endfunction

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  // The side band must be the input delayed by the latency, so the monitor
  // keeps the input of every cycle in a short history.
  typedef struct packed {
    logic             valid;
    logic [1:0]       phase;
    logic [1:0]       step;
    logic [9:0]       group;
    logic [15:0]      ovr;
    logic             first;
    logic [LEN_W-1:0] len;
    logic             last;
    logic             abort;
    acq_flags_t       flags;
  } side_t;

  side_t history[LATENCY+1];

  always @(posedge clk) begin
    side_t now;
    now = '{
        in_valid,
        in_phase,
        in_step,
        in_group,
        in_valid ? in_ovr : 16'(0),
        in_first,
        in_len,
        in_last,
        in_abort,
        in_flags
    };
    for (int k = LATENCY; k > 0; k--) history[k] = history[k-1];
    history[0] = rst_n ? now : '0;
    #1;
    if (rst_n && cycle > LATENCY + 2) begin
      if ({out_valid, out_phase, out_step, out_group, out_ovr, out_first, out_len, out_last,
           out_abort, out_flags} !== history[LATENCY-1]) begin
        $error("cycle %0d: side band %h differs from the input of %0d cycles before, %h", cycle, {
               out_valid, out_phase, out_step, out_group, out_ovr, out_first, out_len, out_last,
               out_abort, out_flags}, LATENCY, history[LATENCY-1]);
        errors++;
      end
      if (out_valid) begin
        for (int lane = 0; lane < AFE_LANES; lane++) begin
          int c;
          int n;
          c              = 4 * lane + out_phase;
          n              = 4 * out_group + out_step;
          r_seen[c][n]   = $signed(out_data[lane]);
          hit_seen[c][n] = impulse[c];
          seen[c]        = n + 1;
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (impulse[c] && !(out_valid && (c % 4 == out_phase))) begin
          $error("cycle %0d: impulse of channel %0d without its slot", cycle, c);
          errors++;
        end
        total_hits += impulse[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_first = 1'b0;
      in_last  = 1'b0;
      in_abort = 1'b0;
      in_flags = '0;
      in_ovr   = '0;
    end
  endtask

  // Sample n of channel c: fs/4 echoes with slow envelopes, noise and
  // impulses, following the mode
  function automatic int stimulus(string mode, int c, int n, int len4, int echo_at, int echo_w);
    real env_i;
    real env_q;
    real x;
    int  v;
    int  branch;
    env_i = 0.0;
    env_q = 0.0;
    if (n >= echo_at && n < echo_at + 4 * echo_w) begin
      x     = (n - echo_at - 2.0 * echo_w) / (0.6 * echo_w);
      env_i = 8191.0 * $exp(-x * x) * ((c % 3 == 0) ? 1.0 : 0.7);
      env_q = 8191.0 * $exp(-x * x) * ((c % 3 == 1) ? 0.0 : 0.6);
    end
    branch = n % 4;
    case (branch)
      0: x = env_i;
      1: x = -env_q;
      2: x = -env_i;
      default: x = env_q;
    endcase
    v = $rtoi(x + ((x >= 0) ? 0.5 : -0.5));
    if (mode != "echo") v += $urandom_range(16) - 8;
    if (mode != "echo" && $urandom_range(99) < 2) begin
      v += ($urandom_range(1) ? 1 : -1) * int'($urandom_range(8191, 1500));
    end
    if (v > 8191) v = 8191;
    if (v < -8192) v = -8192;
    return v;
  endfunction

  task automatic run_record(string mode, int len, int blank_n, int thresh, int abort_at);
    int echo_at;
    int echo_w;
    int slots;
    echo_at = $urandom_range(4 * len - 60);
    echo_w  = $urandom_range(40, 24);
    if (mode == "blank") echo_at = blank_n;

    // Keep a clean echo clear of the blanking and the record end. The rule
    // predicts a cut echo from one side only and may replace samples near the
    // cut, which the model does too.
    if (mode == "echo") begin
      if (echo_at < blank_n) echo_at = blank_n;
      if (echo_at + 4 * echo_w > 4 * len) echo_at = 4 * len - 4 * echo_w;
    end
    slots = 16 * len;
    for (int c = 0; c < NUM_CH; c++) delivered[c] = 0;
    @(negedge clk);
    threshold  = 16'(thresh);
    blank      = 12'(blank_n);
    rec_blank  = blank_n;
    rec_thresh = thresh;
    for (int j = 0; j < slots; j++) begin
      int n;
      int p;
      if (j == abort_at) break;
      n = j / 4;
      p = j % 4;
      in_valid = 1'b1;
      in_phase = 2'(p);
      in_step = 2'(n % 4);
      in_group = 10'(n / 4);
      in_first = (j == 0);
      in_len = LEN_W'(len);
      in_last = (j == slots - 1);
      in_abort = 1'b0;
      in_flags = '0;
      in_ovr = 16'($urandom);
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        int c;
        int v;
        c = 4 * lane + p;
        v = (n < blank_n) ? 0 : stimulus(mode, c, n, 4 * len, echo_at, echo_w);
        e_in[c][n] = v;
        delivered[c] = n + 1;
        in_data[lane] = ADC_W'(v);
      end
      @(negedge clk);
      // Ingest and the blank register change only between records
      threshold = 16'($urandom);
      blank     = 12'($urandom);
    end
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last  = 1'b0;
    if (abort_at < slots) begin
      in_abort = 1'b1;
      in_flags = 5'b00010;
    end
    idle(LATENCY + 4);
    model_record();
    check_record($sformatf("%s record L=%0d B=%0d T=%0d", mode, len, blank_n, thresh));
    if (mode == "echo" && expected_hits != 0) begin
      $error("echo record: the model expects %0d replacements", expected_hits);
      errors++;
    end
    for (int c = 0; c < NUM_CH; c++) seen[c] = 0;
  endtask

  // Drives the stored inputs e_in as one record, aborted at slot abort_at when
  // that lies inside it, and runs the model on it
  task automatic drive_stored_record(int len, int blank_n, int thresh, int abort_at);
    int slots;
    slots = 16 * len;
    @(negedge clk);
    threshold  = 16'(thresh);
    blank      = 12'(blank_n);
    rec_blank  = blank_n;
    rec_thresh = thresh;
    for (int j = 0; j < slots; j++) begin
      int n;
      int p;
      if (j == abort_at) break;
      n = j / 4;
      p = j % 4;
      in_valid = 1'b1;
      in_phase = 2'(p);
      in_step = 2'(n % 4);
      in_group = 10'(n / 4);
      in_first = (j == 0);
      in_len = LEN_W'(len);
      in_last = (j == slots - 1);
      in_abort = 1'b0;
      in_flags = '0;
      in_ovr = '0;
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        delivered[4*lane+p] = n + 1;
        in_data[lane] = ADC_W'(e_in[4*lane+p][n]);
      end
      @(negedge clk);
      threshold = 16'($urandom);
      blank     = 12'($urandom);
    end
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last  = 1'b0;
    if (abort_at < slots) begin
      in_abort = 1'b1;
      in_flags = 5'b00010;
    end
    idle(LATENCY + 4);
    model_record();
  endtask

  // Directed records: a smooth echo on every channel and impulses planted at
  // chosen places, the variant following the channel. Besides the model
  // comparison, the replaced samples must be exactly the planted ones.
  bit planted[NUM_CH][MAX_N];

  function automatic int spike(int thresh);
    return ($urandom_range(1) ? 1 : -1) * int'($urandom_range(4000, thresh + 900));
  endfunction

  task automatic run_cases(int len, int blank_n, int thresh);
    int slots;
    int peak  [NUM_CH];
    int width [NUM_CH];
    int amp   [NUM_CH];
    int wrong;
    slots = 16 * len;
    for (int c = 0; c < NUM_CH; c++) begin
      delivered[c] = 0;
      peak[c]      = 2 * len + 4 * $urandom_range(8) + c % 4;
      width[c]     = $urandom_range(40, 24);
      amp[c]       = $urandom_range(4000, 2000);
      for (int n = 0; n < 4 * len; n++) begin
        real x;
        real env;
        x = (n - peak[c]) / (0.6 * width[c]);
        env = amp[c] * $exp(-x * x);
        e_in[c][n] = (n < blank_n) ? 0 : $rtoi(branch_sign(n) * env + 0.5) + $urandom_range(8) - 4;
        planted[c][n] = 1'b0;
      end

      // Variant of the channel
      case (c % 6)
        0: begin
          for (int k = 0; k < 2; k++) begin
            planted[c][blank_n+k] = 1'b1;
            planted[c][4*len-1-k] = 1'b1;
          end
        end
        1: begin
          planted[c][peak[c]-6+c%4] = 1'b1;
          planted[c][peak[c]-4+c%4] = 1'b1;
        end
        2: planted[c][peak[c]+((c%4<2)?2 :-2)] = 1'b1;
        3: planted[c][peak[c]] = 1'b1;
        4: begin
          planted[c][peak[c]-c%4]   = 1'b1;
          planted[c][peak[c]+4-c%4] = 1'b1;
        end
        default: ;
      endcase
      for (int n = 0; n < 4 * len; n++) begin
        if (planted[c][n]) e_in[c][n] += spike(thresh);
        if (e_in[c][n] > 8191) e_in[c][n] = 8191;
        if (e_in[c][n] < -8192) e_in[c][n] = -8192;
      end
    end

    drive_stored_record(len, blank_n, thresh, slots);
    check_record($sformatf("cases record L=%0d B=%0d T=%0d", len, blank_n, thresh));

    wrong = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int n = 0; n < 4 * len; n++) begin
        if (hit_exp[c][n] != planted[c][n]) begin
          if (wrong < 10) begin
            $error("cases: channel %0d (variant %0d) sample %0d replaced %0d, planted %0d", c,
                   c % 6, n, hit_exp[c][n], planted[c][n]);
          end
          wrong++;
        end
      end
    end
    errors += wrong;
    for (int c = 0; c < NUM_CH; c++) seen[c] = 0;
  endtask

  // Records of noise with two impulses in one branch where the earlier
  // neighbours are missing or few. Pairs 0 to 9 are every pair among the first
  // five samples of the branch, counted in branch steps from B or B + 1, and
  // pairs 10 to 14 count back from the last sample of the branch. Pair 15 is
  // a clean channel. The pair of channel c is bit 1 to 4 of c, its branch bit
  // 0, and bit 5 chooses +7000 on both or random spikes of either sign.
  localparam int EDGE_PAIRS = 16;
  localparam int EDGE_STARTS = 10;
  localparam int EDGE_CLEAN = 15;
  localparam int EDGE_MARGIN = 64;
  localparam int EDGE_FIRST[EDGE_PAIRS] = '{0, 0, 0, 0, 1, 1, 1, 2, 2, 3, 0, 0, 1, 1, 2, 0};
  localparam int EDGE_SECOND[EDGE_PAIRS] = '{1, 2, 3, 4, 2, 3, 4, 3, 4, 4, 1, 2, 2, 3, 3, 0};

  int clean_in[NUM_CH][MAX_N];

  task automatic run_edges(int len, int blank_n, int abort_at);
    int slots;
    int wrong;
    slots = 16 * len;
    for (int c = 0; c < NUM_CH; c++) begin
      int pair;
      int start;
      int last;
      int spots [2];
      pair = (c >> 1) % EDGE_PAIRS;
      start = blank_n + c % 2;
      last = 4 * len - 1 - (4 * len - 1 - start) % 2;
      delivered[c] = 0;
      for (int n = 0; n < 4 * len; n++) begin
        clean_in[c][n] = (n < blank_n) ? 0 : int'($urandom_range(6)) - 3;
        e_in[c][n]     = clean_in[c][n];
        planted[c][n]  = 1'b0;
      end

      // Pairs at the record end are left out of an aborted record
      if (pair < EDGE_STARTS) begin
        spots = '{start + 2 * EDGE_FIRST[pair], start + 2 * EDGE_SECOND[pair]};
      end else if (pair != EDGE_CLEAN && abort_at >= slots) begin
        spots = '{last - 2 * EDGE_FIRST[pair], last - 2 * EDGE_SECOND[pair]};
      end else begin
        spots = '{-1, -1};
      end
      for (int k = 0; k < 2; k++) begin
        int n;
        int size;
        n = spots[k];
        if (n < 0 || n >= 4 * len) continue;
        size = $urandom_range(8000, 3000);
        planted[c][n] = 1'b1;
        e_in[c][n] += (c < 32) ? 7000 : $urandom_range(1) ? size : -size;
        if (e_in[c][n] > 8191) e_in[c][n] = 8191;
        if (e_in[c][n] < -8192) e_in[c][n] = -8192;
      end
    end

    drive_stored_record(len, blank_n, 1200, abort_at);
    check_record($sformatf("edges record L=%0d B=%0d abort at slot %0d", len, blank_n, abort_at));

    // Exactly the planted samples replaced, and every output near the clean
    // input, in the model and in the design
    wrong = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int n = 0; n < delivered[c]; n++) begin
        bit replaced_wrong;
        bit far;
        replaced_wrong = hit_exp[c][n] != planted[c][n] || hit_seen[c][n] != planted[c][n];
        far = abs_int(r_exp[c][n] - clean_in[c][n]) > EDGE_MARGIN ||
            abs_int(r_seen[c][n] - clean_in[c][n]) > EDGE_MARGIN;
        if (replaced_wrong || far) begin
          if (wrong < 10) begin
            $error("edges: channel %0d pair %0d sample %0d out %0d hit %0d, model %0d hit %0d", c,
                   (c >> 1) % EDGE_PAIRS, n, r_seen[c][n], hit_seen[c][n], r_exp[c][n],
                   hit_exp[c][n], " (clean %0d, planted %0d)", clean_in[c][n], planted[c][n]);
          end
          wrong++;
        end
      end
    end
    errors += wrong;
    for (int c = 0; c < NUM_CH; c++) seen[c] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("RECORDS=%d", records)) records = 6;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 5;
    errors = 0;
    total_hits = 0;
    cycle = 0;
    for (int c = 0; c < NUM_CH; c++) seen[c] = 0;
    threshold = '0;
    blank     = '0;
    // The reset is low from the start, so the first rising edge samples it
    idle(reset_cycles);
    rst_n = 1'b1;
    idle(4);

    for (int rec = 0; rec < records; rec++) begin
      int len;
      len = 64 + 16 * $urandom_range(4);
      case (test_name)
        "echo": run_record("echo", len, $urandom_range(40), 400, 1 << 30);
        "blank":
        run_record("blank", len, 4 * $urandom_range(30, 2) + $urandom_range(3), 150, 1 << 30);
        "cases":
        run_cases(len, (rec % 2 == 0) ? 0 : 4 * $urandom_range(12, 1) + $urandom_range(3), 400);
        "edges": begin
          int blank_n;
          int abort_at;
          blank_n  = (rec % 8 == 0) ? 0 : 4 * $urandom_range(20, 1) + rec % 4;
          abort_at = 4 * (blank_n + $urandom_range(9, 3)) + $urandom_range(3);
          run_edges((rec % 2 == 0) ? 64 : len, blank_n, (rec % 3 == 2) ? abort_at : 1 << 30);
        end
        default: begin
          run_record((rec % 3 == 0) ? "echo" : "random", len, $urandom_range(60),
                     (rec % 3 == 0) ? 400 : (rec % 5 == 4) ? 0 : $urandom_range(400, 20),
                     ($urandom_range(3) == 0) ? $urandom_range(16 * len - 1) : 1 << 30);
        end
      endcase
      idle($urandom_range(8, 2));
    end

    $display("impulses counted: %0d", total_hits);
    if (test_name != "echo" && total_hits == 0) begin
      $error("no impulse was replaced");
      errors++;
    end
    if (test_name == "echo" && total_hits != 0) begin
      $error("%0d samples of a clean echo were replaced", total_hits);
      errors++;
    end
    passed = (errors == 0);
    done   = 1'b1;
    if (STANDALONE) begin
      if (passed) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
