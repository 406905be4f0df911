// =============================================================================
// tb_sincos.sv : sine and cosine error and latency over every segment
// =============================================================================

module tb_sincos;
  import rdg_stolt_pkg::*;
  import rdg_stolt_model_pkg::*;

  localparam int LATENCY = 7;
  localparam int SEGMENTS = 1024;
  localparam real BOUND = 1.27;
  localparam real TWO_PI = 2.0 * 3.14159265358979323846;
  localparam int EDGE_RESID[7] = '{-32768, -32767, -1, 0, 1, 32766, 32767};

  logic   clk;
  logic   en;
  phase_t phase;
  trig_t  cos_out;
  trig_t  sin_out;

  rdg_sincos u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_phase(phase),
      .o_cos  (cos_out),
      .o_sin  (sin_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int checked;
  real worst;
  real segment_worst[SEGMENTS];
  longint unsigned sampled[$];

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // The result of the phase sampled at an enabled edge is at the outputs after
  // the seventh enabled edge, counting that edge.
  task automatic check_output();
    longint unsigned p;
    int cos_v;
    int sin_v;
    real angle;
    real error_c;
    real error_s;
    int segment;
    p = sampled[$-(LATENCY-1)];
    sincos(p, cos_v, sin_v);
    if ($signed(cos_out) != cos_v || $signed(sin_out) != sin_v) begin
      errors++;
      if (errors < 20) begin
        $error("phase %08h: got %0d %0d, expected %0d %0d", p, $signed(cos_out), $signed(sin_out),
               cos_v, sin_v);
      end
    end
    angle   = TWO_PI * real'(p) / (2.0 ** 32);
    error_c = real'($signed(cos_out)) - (2.0 ** 18) * $cos(angle);
    error_s = real'($signed(sin_out)) - (2.0 ** 18) * $sin(angle);
    if (error_c < 0) error_c = -error_c;
    if (error_s < 0) error_s = -error_s;
    if (error_s > error_c) error_c = error_s;
    segment = int'(p >> 22);
    if (error_c > segment_worst[segment]) segment_worst[segment] = error_c;
    if (error_c > worst) worst = error_c;
    if (error_c >= BOUND) begin
      errors++;
      $error("phase %08h: error %.4f LSB at or above the bound", p, error_c);
    end
    checked++;
  endtask

  task automatic apply(input longint unsigned p);
    phase <= PHASE_W'(p);
    do begin
      en <= ($urandom_range(99) < 75);
      @(posedge clk);
      #1;
      if (en) begin
        sampled.push_back(longint'(phase));
        if (sampled.size() >= LATENCY) check_output();
      end
    end while (!en);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    real least;
    errors  = 0;
    checked = 0;
    worst   = 0.0;
    en      = 1'b0;
    phase   = '0;
    foreach (segment_worst[s]) segment_worst[s] = 0.0;
    repeat (2) @(posedge clk);

    // Every segment of every quadrant, at the ends and middle of its residual
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int r = 0; r < 7; r++) begin
        longint unsigned p;
        p = (longint'(s) << 22) | (longint'(EDGE_RESID[r] + 32768) << 6) | $urandom_range(63);
        apply(p);
      end
      repeat (4) apply((longint'(s) << 22) | $urandom_range((1 << 22) - 1));
    end
    apply(0);
    repeat (LATENCY) apply({$urandom, $urandom} & 64'hFFFF_FFFF);

    least = segment_worst[0];
    foreach (segment_worst[s]) if (segment_worst[s] < least) least = segment_worst[s];
    $display("%0d phases, largest error %.4f LSB, per segment %.4f to %.4f LSB", checked, worst,
             least, worst);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatches");
    end
    $finish;
  end

endmodule
