// =============================================================================
// rdg_desc_fetch.sv : descriptor ring head, fetch burst and decode
// =============================================================================

module rdg_desc_fetch
  import rdg_pkg::*;
  import rdg_reg_pkg::DESC_IDX_W;
  import rdg_seq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Ring registers
    input  logic                     i_seq_en,
    input  logic    [AXI_ADDR_W-1:0] i_desc_base,
    input  logic    [DESC_IDX_W-1:0] i_desc_count,
    input  logic    [DESC_IDX_W-1:0] i_desc_tail,
    output logic    [DESC_IDX_W-1:0] o_head,
    output logic                     o_empty,
    // Fetch control
    input  logic                     i_allow,
    output logic                     o_busy,
    output logic                     o_valid,
    output logic                     o_fatal,
    output desc_t                    o_desc,
    output logic    [  NUM_BUFS-1:0] o_addr_high,
    output logic    [DESC_IDX_W-1:0] o_index,
    output logic    [AXI_ADDR_W-1:0] o_entry,
    // AXI read client
    output logic                     o_ar_valid,
    output axi_ax_t                  o_ar,
    input  logic                     i_ar_ready,
    input  logic                     i_r_valid,
    // Read data arrives here already routed by its ID
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_r_t                   i_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_ADDR,
    FETCH_DATA
  } fetch_state_e;

  typedef logic [DESC_IDX_W-1:0] index_t;

  fetch_state_e                   state_r;
  fetch_state_e                   state_nxt;
  index_t                         head_r;
  index_t                         head;
  index_t                         count_r;
  logic                           count_changed;
  logic                           head_moved;
  index_t                         index_r;
  logic         [ AXI_ADDR_W-1:0] entry_r;
  logic         [DESC_BEAT_W-1:0] beat_r;
  logic                           resp_bad_r;
  logic         [  DESC_BITS-1:0] raw_r;
  logic                           valid_r;
  logic                           fatal_r;
  logic                           launch;
  logic                           last_beat;
  logic                           resp_bad;
  index_t                         head_next;

  // ---------------------------------------------------------------------------
  // Fetch decision
  // ---------------------------------------------------------------------------
  // A new ring size restarts the head at entry 0 in the cycle it is seen. The
  // register file takes a size only with the ring idle and empty, and moves
  // its tail to 0 at the same edge, so the ring stays empty.
  assign count_changed = (i_desc_count != count_r);
  assign head = count_changed ? '0 : head_r;
  assign head_moved = count_changed && (head_r != '0);

  assign o_empty = (head == i_desc_tail);
  assign launch    = (state_r == FETCH_IDLE) && i_allow && i_seq_en && (i_desc_count != '0) &&
                     !head_moved && !o_empty;
  assign last_beat = (state_r == FETCH_DATA) && i_r_valid && (beat_r == DESC_BEAT_W'(DESC_BEATS - 1));
  assign resp_bad = resp_bad_r || (i_r_valid && (i_r.resp != AXI_RESP_OKAY));
  assign head_next = (head_r >= i_desc_count - index_t'(1)) ? '0 : head_r + index_t'(1);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      FETCH_IDLE: if (launch) state_nxt = FETCH_ADDR;
      FETCH_ADDR: if (i_ar_ready) state_nxt = FETCH_DATA;
      FETCH_DATA: if (last_beat) state_nxt = FETCH_IDLE;
      default:    state_nxt = FETCH_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= FETCH_IDLE;
      head_r     <= '0;
      count_r    <= '0;
      beat_r     <= '0;
      resp_bad_r <= 1'b0;
      valid_r    <= 1'b0;
      fatal_r    <= 1'b0;
    end else begin
      state_r <= state_nxt;
      count_r <= i_desc_count;
      valid_r <= last_beat && !resp_bad;
      fatal_r <= last_beat && resp_bad;

      if (launch) begin
        beat_r     <= '0;
        resp_bad_r <= 1'b0;
      end else if ((state_r == FETCH_DATA) && i_r_valid) begin
        beat_r     <= beat_r + DESC_BEAT_W'(1);
        resp_bad_r <= resp_bad;
      end

      // The head moves only past a descriptor that arrived whole and clean
      if (count_changed) begin
        head_r <= '0;
      end else if (last_beat && !resp_bad) begin
        head_r <= head_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address and data
  // ---------------------------------------------------------------------------
  // Entry address, one cycle ahead
  // The low sum and both candidates for the upper bits are registered before
  // the launch, which then only selects by the carry. The head never moves in
  // the cycle before a launch, because the fetch is still busy in that cycle,
  // and a restart that moves it holds the launch for the cycle it is seen.
  // A base written in the cycle before a launch takes effect from the next
  // fetch.
  localparam int ENTRY_LOW_W = DESC_IDX_W + DESC_SHIFT;
  localparam int ENTRY_HIGH_W = AXI_ADDR_W - ENTRY_LOW_W;

  logic [   ENTRY_LOW_W:0] entry_low;
  logic [   ENTRY_LOW_W:0] entry_low_r;
  logic [ENTRY_HIGH_W-1:0] base_high_r;
  logic [ENTRY_HIGH_W-1:0] base_high_inc_r;

  assign entry_low = (ENTRY_LOW_W + 1)'(i_desc_base[ENTRY_LOW_W-1:0]) +
                     ((ENTRY_LOW_W + 1)'(head) << DESC_SHIFT);

  always_ff @(posedge i_clk) begin
    entry_low_r     <= entry_low;
    base_high_r     <= i_desc_base[AXI_ADDR_W-1:ENTRY_LOW_W];
    base_high_inc_r <= i_desc_base[AXI_ADDR_W-1:ENTRY_LOW_W] + ENTRY_HIGH_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      index_r <= head_r;
      entry_r <= {
        entry_low_r[ENTRY_LOW_W] ? base_high_inc_r : base_high_r, entry_low_r[ENTRY_LOW_W-1:0]
      };
    end
    if ((state_r == FETCH_DATA) && i_r_valid) begin
      raw_r[beat_r*AXI_DATA_W+:AXI_DATA_W] <= i_r.data;
    end
  end

  assign o_ar_valid = i_rst_n && (state_r == FETCH_ADDR);
  assign o_ar       = '{id: RD_ID_DESC, addr: entry_r, len: AXI_LEN_W'(DESC_BEATS - 1)};

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  function automatic logic [ADDR_FIELD_W-1:0] buf_addr(input buf_e b);
    return raw_r[(BUF_FIELD_OFS+BUF_FIELD_STEP*int'(b))*8+:ADDR_FIELD_W];
  endfunction

  function automatic logic [SIZE_W-1:0] buf_size(input buf_e b);
    return raw_r[(BUF_FIELD_OFS+BUF_FIELD_STEP*int'(b)+BUF_SIZE_OFS)*8+:SIZE_W];
  endfunction

  always_comb begin
    o_desc.acq_num        = raw_r[0+:ACQ_NUM_W];
    o_desc.first_angle    = raw_r[16];
    o_desc.last_angle     = raw_r[17];
    o_desc.bmode_en       = raw_r[18];
    o_desc.cplx_en        = raw_r[19];
    o_desc.sinc_sel       = raw_r[20];
    o_desc.angle          = raw_r[32+:16];
    o_desc.sound_speed    = raw_r[48+:16];
    o_desc.rec_len        = raw_r[64+:LEN_W];
    o_desc.demod          = raw_r[80+:16];
    o_desc.band_lo        = raw_r[96+:LEN_W];
    o_desc.band_hi        = raw_r[112+:LEN_W];
    o_desc.ch_mask        = raw_r[128+:NUM_CH];
    o_desc.time_offset    = raw_r[192+:16];
    o_desc.scratch_a      = buf_addr(BUF_SCRATCH_A) [AXI_ADDR_W-1:0];
    o_desc.scratch_a_size = buf_size(BUF_SCRATCH_A);
    o_desc.scratch_b      = buf_addr(BUF_SCRATCH_B) [AXI_ADDR_W-1:0];
    o_desc.scratch_b_size = buf_size(BUF_SCRATCH_B);
    o_desc.accum          = buf_addr(BUF_ACCUM) [AXI_ADDR_W-1:0];
    o_desc.accum_size     = buf_size(BUF_ACCUM);
    o_desc.bmode          = buf_addr(BUF_BMODE) [AXI_ADDR_W-1:0];
    o_desc.bmode_size     = buf_size(BUF_BMODE);
    o_desc.cplx           = buf_addr(BUF_CPLX) [AXI_ADDR_W-1:0];
    o_desc.cplx_size      = buf_size(BUF_CPLX);
    for (int b = 0; b < NUM_BUFS; b++) begin
      o_addr_high[b] = (buf_addr(buf_e'(b)) [ADDR_FIELD_W-1:AXI_ADDR_W] != '0);
    end
  end

  assign o_head  = head;
  assign o_busy  = (state_r != FETCH_IDLE) || valid_r || fatal_r;
  assign o_valid = valid_r;
  assign o_fatal = fatal_r;
  assign o_index = index_r;
  assign o_entry = entry_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_ar_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ar_valid)
  else $error("%m: read request in reset");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("%m: read request dropped or changed before it was accepted");

  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> (state_r == FETCH_DATA))
  else $error("%m: descriptor read data without a fetch in flight");

  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == FETCH_DATA) && i_r_valid) |-> (i_r.last == last_beat))
  else $error("%m: descriptor burst last flag on beat %0d", beat_r);

  a_entry_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> (o_ar.addr[DESC_SHIFT-1:0] == '0))
  else $error("%m: descriptor entry not aligned to its size");

  a_entry_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> $stable(head))
  else $error("%m: fetch launched in the cycle after the head moved");

  a_head_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_desc_count != '0) && !count_changed |-> (head_r < i_desc_count))
  else $error("%m: head %0d outside a ring of %0d entries", head_r, i_desc_count);

  a_resize_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_changed |-> (state_r == FETCH_IDLE) && !valid_r && !fatal_r)
  else $error("%m: ring size changed during a fetch");

  a_outcome_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(valid_r && fatal_r))
  else $error("%m: fetch both valid and failed");

endmodule
