// =============================================================================
// rdg_seq_queue.sv : descriptor fetch, checks and prefetch hold
// =============================================================================

module rdg_seq_queue
  import rdg_pkg::*;
  import rdg_reg_pkg::*;
  import rdg_seq_pkg::*;
#(
    parameter int FFT_MAX_LOG2 = 10,
    parameter bit COMPOUND_EN  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input desc_cfg_t                    i_desc_cfg,
    input logic      [  AXI_ADDR_W-1:0] i_ring_base,
    input logic      [    STRIDE_W-1:0] i_ring_stride,
    input logic      [RING_SLOTS_W-1:0] i_ring_slots,
    input geom_cfg_t                    i_geom_cfg,

    // Sequencer
    input  logic                  i_idle,
    input  logic                  i_prefetch_window,
    output logic                  o_take,
    output logic                  o_stop_fatal_fetch,
    output logic [DESC_IDX_W-1:0] o_fatal_index,

    // Descriptor and its check, held until the next fetch
    output desc_t                      o_desc,
    output check_t                     o_check,
    output geom_cfg_t                  o_geom,
    output logic      [     END_W-1:0] o_buf_end [NUM_BUFS],
    output logic      [DESC_IDX_W-1:0] o_index,
    output logic      [AXI_ADDR_W-1:0] o_entry,
    output logic      [DESC_IDX_W-1:0] o_head,
    output logic                       o_busy,
    output logic                       o_idle,
    output logic      [     END_W-1:0] o_ring_end,

    // Descriptor read client
    output logic    o_ar_valid,
    output axi_ax_t o_ar,
    input  logic    i_ar_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r
);

  typedef logic [END_W-1:0] end_t;

  // ===========================================================================
  // Raw-record ring extent
  // ===========================================================================
  // The stride and the slot count are registered here first, because their
  // registers drive the register file as well. The product is formed from
  // two half-stride products, registered before they are added, so the
  // multiply spans two stages. The end is summed in halves, the low half with
  // its carry first, because the ring base comes from a register with a wide
  // fan-out.
  localparam int STRIDE_LOW_W = STRIDE_W / 2;
  localparam int RING_BYTES_W = STRIDE_W + RING_SLOTS_W;
  localparam int END_LOW_W = END_W / 2;
  localparam int END_HIGH_W = END_W - END_LOW_W;

  logic [                          STRIDE_W-1:0] ring_stride_r;
  logic [                      RING_SLOTS_W-1:0] ring_slots_r;
  logic [         STRIDE_LOW_W+RING_SLOTS_W-1:0] ring_part_low_r;
  logic [STRIDE_W-STRIDE_LOW_W+RING_SLOTS_W-1:0] ring_part_high_r;
  logic [                      RING_BYTES_W-1:0] ring_bytes_q_r;
  logic [                           END_LOW_W:0] ring_end_low_r;
  logic [                        END_HIGH_W-1:0] ring_end_high_r;
  end_t                                          ring_base_ext;
  end_t                                          ring_bytes_ext;

  assign ring_base_ext  = end_t'(i_ring_base);
  assign ring_bytes_ext = end_t'(ring_bytes_q_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_stride_r    <= '0;
      ring_slots_r     <= '0;
      ring_part_low_r  <= '0;
      ring_part_high_r <= '0;
      ring_bytes_q_r   <= '0;
      ring_end_low_r   <= '0;
      ring_end_high_r  <= '0;
      o_ring_end       <= '0;
    end else begin
      ring_stride_r <= i_ring_stride;
      ring_slots_r <= i_ring_slots;
      ring_part_low_r <= ring_stride_r[STRIDE_LOW_W-1:0] * ring_slots_r;
      ring_part_high_r <= ring_stride_r[STRIDE_W-1:STRIDE_LOW_W] * ring_slots_r;
      ring_bytes_q_r   <= (RING_BYTES_W'(ring_part_high_r) << STRIDE_LOW_W) +
                          RING_BYTES_W'(ring_part_low_r);
      ring_end_low_r   <= (END_LOW_W + 1)'(ring_base_ext[END_LOW_W-1:0]) +
                          (END_LOW_W + 1)'(ring_bytes_ext[END_LOW_W-1:0]);
      ring_end_high_r <= ring_base_ext[END_W-1:END_LOW_W] + ring_bytes_ext[END_W-1:END_LOW_W];
      o_ring_end <= {
        ring_end_high_r + END_HIGH_W'(ring_end_low_r[END_LOW_W]), ring_end_low_r[END_LOW_W-1:0]
      };
    end
  end

  // ===========================================================================
  // Descriptor fetch and checks
  // ===========================================================================
  logic                fetch_allow;
  logic                fetch_busy;
  logic                fetch_valid;
  logic                fetch_fatal;
  logic                ring_empty;
  logic [NUM_BUFS-1:0] fetch_addr_high;
  logic                check_busy;
  logic                check_valid;

  rdg_desc_fetch u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_seq_en    (i_desc_cfg.seq_en),
      .i_desc_base (i_desc_cfg.base),
      .i_desc_count(i_desc_cfg.count),
      .i_desc_tail (i_desc_cfg.tail),
      .o_head      (o_head),
      .o_empty     (ring_empty),
      .i_allow     (fetch_allow),
      .o_busy      (fetch_busy),
      .o_valid     (fetch_valid),
      .o_fatal     (fetch_fatal),
      .o_desc      (o_desc),
      .o_addr_high (fetch_addr_high),
      .o_index     (o_index),
      .o_entry     (o_entry),
      .o_ar_valid  (o_ar_valid),
      .o_ar        (o_ar),
      .i_ar_ready  (i_ar_ready),
      .i_r_valid   (i_r_valid),
      .i_r         (i_r)
  );

  rdg_desc_check #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .COMPOUND_EN (COMPOUND_EN)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (fetch_valid),
      .i_desc      (o_desc),
      .i_addr_high (fetch_addr_high),
      .i_geom      (i_geom_cfg),
      .i_desc_base (i_desc_cfg.base),
      .i_desc_count(i_desc_cfg.count),
      .i_ring_base (i_ring_base),
      .i_ring_end  (o_ring_end),
      .o_busy      (check_busy),
      .o_valid     (check_valid),
      .o_result    (o_check),
      .o_geom      (o_geom),
      .o_buf_end   (o_buf_end)
  );

  // ---------------------------------------------------------------------------
  // Fetched descriptor waiting for the job before it to end
  // ---------------------------------------------------------------------------
  // The fetch and check units hold the descriptor and its result until the
  // next fetch, which is not allowed while one is waiting.
  logic pend_valid_r;
  logic fatal_pend_r;

  assign o_take             = i_idle && !fatal_pend_r && pend_valid_r;
  assign o_stop_fatal_fetch = i_idle && fatal_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r  <= 1'b0;
      fatal_pend_r  <= 1'b0;
      o_fatal_index <= '0;
    end else begin
      if (check_valid) begin
        pend_valid_r <= 1'b1;
      end else if (o_take) begin
        pend_valid_r <= 1'b0;
      end
      if (fetch_fatal) begin
        fatal_pend_r  <= 1'b1;
        o_fatal_index <= o_index;
      end else if (o_stop_fatal_fetch) begin
        fatal_pend_r <= 1'b0;
      end
    end
  end

  assign fetch_allow = i_prefetch_window && !fetch_busy && !pend_valid_r && !check_busy &&
                       !fatal_pend_r;
  assign o_busy = pend_valid_r || fetch_busy || check_busy;
  assign o_idle = !pend_valid_r && !fetch_busy && !check_busy && ring_empty;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_fetch_pending_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_valid |-> !pend_valid_r)
  else $error("%m: second descriptor checked while one waits");

  a_take_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> !fetch_busy && !check_busy)
  else $error("%m: job taken while its descriptor is still fetched or checked");

endmodule
