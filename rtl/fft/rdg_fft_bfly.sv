// =============================================================================
// rdg_fft_bfly.sv : single-path delay-feedback radix-2 butterfly stage
// =============================================================================

module rdg_fft_bfly
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter  int DELAY  = 4,
    localparam int DEPTH  = DELAY,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_step,
    input  logic                          i_inverse,
    input  stage_ctrl_t                   i_ctrl,
    input  logic        [     ADDR_W-1:0] i_addr,
    input  cplx18_t                       i_data,
    output cplx18_t                       o_data,
    output logic        [STAGE_SAT_W-1:0] o_sat_count
);

  typedef logic signed [SUM_W-1:0] sum_t;

  cplx18_t                   delayed;
  cplx18_t                   delay_rdata;
  cplx18_t                   delay_hold_r;
  cplx18_t                   delay_wdata;
  logic                      read_pending_r;
  sum_t                      c_re;
  sum_t                      c_im;
  sum_t                      sum_re;
  sum_t                      sum_im;
  sum_t                      diff_re;
  sum_t                      diff_im;
  logic    [            3:0] sat_flags;
  cplx18_t                   sum_out;
  cplx18_t                   diff_out;
  cplx18_t                   data_r;
  logic    [STAGE_SAT_W-1:0] sat_count_r;

  // ---------------------------------------------------------------------------
  // Round and saturate one component
  // ---------------------------------------------------------------------------
  function automatic logic [DATA_W:0] round_saturate(sum_t value, logic shift);
    sum_t                     rounded;
    logic signed [DATA_W-1:0] result;
    logic                     saturated;
    rounded   = shift ? ((value + sum_t'(1)) >>> 1) : value;
    saturated = 1'b0;
    if (rounded > sum_t'(2 ** (DATA_W - 1) - 1)) begin
      result    = {1'b0, {(DATA_W - 1) {1'b1}}};
      saturated = 1'b1;
    end else if (rounded < -sum_t'(2 ** (DATA_W - 1))) begin
      result    = {1'b1, {(DATA_W - 1) {1'b0}}};
      saturated = 1'b1;
    end else begin
      result = DATA_W'(rounded);
    end
    return {saturated, result};
  endfunction

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  // The RAM reads and writes one address per step and returns the old word.
  // Addresses wrap after DELAY - 1 words, so that word was written DELAY steps
  // before the step that uses it, and the last word of the RAM is never used.
  // The read word is held in a register so that it survives a stall.
  rdg_ram_2p #(
      .WIDTH(2 * DATA_W),
      .DEPTH(DEPTH)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (i_step),
      .i_wr_addr(i_addr),
      .i_wdata  (delay_wdata),
      .i_rd_en  (i_step),
      .i_rd_addr(i_addr),
      .o_rdata  (delay_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      delay_hold_r <= delay_rdata;
    end
  end

  assign delayed = read_pending_r ? delay_rdata : delay_hold_r;

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  // Trivial rotation by -j (forward) or +j (inverse) of the lower input
  always_comb begin
    if (!i_ctrl.rotate) begin
      c_re = sum_t'(i_data.re);
      c_im = sum_t'(i_data.im);
    end else if (i_inverse) begin
      c_re = -sum_t'(i_data.im);
      c_im = sum_t'(i_data.re);
    end else begin
      c_re = sum_t'(i_data.im);
      c_im = -sum_t'(i_data.re);
    end
  end

  assign sum_re = sum_t'(delayed.re) + c_re;
  assign sum_im = sum_t'(delayed.im) + c_im;
  assign diff_re = sum_t'(delayed.re) - c_re;
  assign diff_im = sum_t'(delayed.im) - c_im;

  assign {sat_flags[0], sum_out.re} = round_saturate(sum_re, i_ctrl.shift);
  assign {sat_flags[1], sum_out.im} = round_saturate(sum_im, i_ctrl.shift);
  assign {sat_flags[2], diff_out.re} = round_saturate(diff_re, i_ctrl.shift);
  assign {sat_flags[3], diff_out.im} = round_saturate(diff_im, i_ctrl.shift);

  assign delay_wdata = i_ctrl.fill ? i_data : diff_out;

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      data_r <= i_ctrl.fill ? delayed : sum_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else if (i_step && !i_ctrl.fill && i_ctrl.count) begin
      sat_count_r <= STAGE_SAT_W'(sat_flags[0]) + STAGE_SAT_W'(sat_flags[1]) +
          STAGE_SAT_W'(sat_flags[2]) + STAGE_SAT_W'(sat_flags[3]);
    end else begin
      sat_count_r <= '0;
    end
  end

  assign o_data      = data_r;
  assign o_sat_count = sat_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (DELAY < 3) begin : g_bad_delay
    $error("rdg_fft_bfly: DELAY must be at least 3");
  end

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> (int'(i_addr) < DELAY - 1))
  else $error("%m: delay address %0d past %0d", i_addr, DELAY - 2);

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> !$isunknown(i_ctrl))
  else $error("%m: stage control unknown");

endmodule
