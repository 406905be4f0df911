// =============================================================================
// tb_stolt_sign.sv : depth sign stage testbench
// =============================================================================

module tb_stolt_sign;
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;

  localparam int NUM_LANES = 4;
  localparam int SAT_W = $clog2(2 * NUM_LANES + 1);
  localparam int BEATS = 4000;
  localparam int WATCHDOG = 40000;

  logic                    clk;
  logic                    rst_n;
  logic                    enable;
  logic                    in_valid;
  logic                    in_ready;
  cplx16_t [NUM_LANES-1:0] in_data;
  logic    [    POS_W-1:0] in_pos;
  logic                    out_valid;
  logic                    out_ready;
  cplx16_t [NUM_LANES-1:0] out_data;
  logic    [    POS_W-1:0] out_pos;
  logic    [    SAT_W-1:0] sat_inc;

  rdg_stolt_sign #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_en     (enable),
      .i_flush  (1'b0),
      .i_valid  (in_valid),
      .o_ready  (in_ready),
      .i_data   (in_data),
      .i_strip  ('0),
      .i_line   ('0),
      .i_pos    (in_pos),
      .i_last   (1'b0),
      .o_valid  (out_valid),
      .i_ready  (out_ready),
      .o_data   (out_data),
      .o_strip  (),
      .o_line   (),
      .o_pos    (out_pos),
      .o_last   (),
      .o_sat_inc(sat_inc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycles;
  int errors;
  int sent;
  int received;
  int expected_sat;
  int seen_sat;
  cplx16_t [NUM_LANES-1:0] queue_data[$];
  logic [POS_W-1:0] queue_pos[$];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic logic signed [15:0] negate(input logic signed [15:0] value, inout int count);
    if (value == -16'sd32768) begin
      count++;
      return 16'sd32767;
    end
    return -value;
  endfunction

  // Expected values are formed at the input handshake
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      cplx16_t [NUM_LANES-1:0] want;
      for (int l = 0; l < NUM_LANES; l++) begin
        want[l] = in_data[l];
        if (enable && in_pos[0]) begin
          want[l].re = negate(in_data[l].re, expected_sat);
          want[l].im = negate(in_data[l].im, expected_sat);
        end
      end
      queue_data.push_back(want);
      queue_pos.push_back(in_pos);
    end
    if (rst_n) seen_sat += int'(sat_inc);
    if (rst_n && out_valid && out_ready) begin
      cplx16_t [NUM_LANES-1:0] want;
      want = queue_data.pop_front();
      if (out_data !== want || out_pos !== queue_pos.pop_front()) begin
        errors++;
        $error("beat %0d differs", received);
      end
      received++;
    end
  end

  initial begin
    cycles = 0;
    errors = 0;
    sent = 0;
    received = 0;
    expected_sat = 0;
    seen_sat = 0;
    rst_n = 1'b0;
    enable = 1'b1;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    in_pos = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        while (sent < BEATS) begin
          in_valid <= ($urandom_range(99) < 70);
          for (int l = 0; l < NUM_LANES; l++) begin
            in_data[l].re <= ($urandom_range(9) == 0) ? 16'h8000 : 16'($urandom);
            in_data[l].im <= ($urandom_range(9) == 0) ? 16'h8000 : 16'($urandom);
          end
          in_pos <= POS_W'($urandom);
          enable <= (sent < BEATS / 2);
          @(posedge clk);
          if (in_valid && in_ready) sent++;
        end
        in_valid <= 1'b0;
      end
      begin
        while (received < BEATS) begin
          out_ready <= ($urandom_range(99) < 70);
          @(posedge clk);
        end
      end
    join
    if (seen_sat != expected_sat || expected_sat == 0) begin
      errors++;
      $error("saturations counted %0d, expected %0d", seen_sat, expected_sat);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatches");
    end
    $finish;
  end

endmodule
