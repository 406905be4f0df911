// =============================================================================
// rdg_axi_pkg.sv : AXI manager types and constants
// =============================================================================

package rdg_axi_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int GUARD_WINS = 3;
  localparam int WCLIENT_W = $clog2(NUM_WCLIENTS);
  localparam int RCLIENT_W = $clog2(NUM_RCLIENTS);
  localparam int OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int AX_QUEUE = 2;
  localparam int AW_QUEUE = 4;
  localparam int W_QUEUE = 2;
  localparam int PEND_DEPTH = 4;
  localparam int PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_OFS_W = $clog2(PAGE_BYTES);
  localparam int BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int MAX_LEN = BURST_BEATS - 1;

  // Write bursts kept free for the acquisition writer, one group of eight
  localparam int ACQ_RESERVE = 8;

  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Accepted write burst waiting for its data
  typedef struct packed {
    logic                  fault;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } w_pend_t;

  // ---------------------------------------------------------------------------
  // Fixed IDs
  // ---------------------------------------------------------------------------
  function automatic logic [AXI_ID_W-1:0] write_id(input logic [WCLIENT_W-1:0] client);
    case (wclient_e'(client))
      WCLIENT_ACQ:    return WR_ID_ACQ;
      WCLIENT_STATUS: return WR_ID_STATUS;
      WCLIENT_COMP:   return WR_ID_COMP;
      default:        return WR_ID_DMA;
    endcase
  endfunction

  function automatic logic [RCLIENT_W-1:0] read_client(input logic [AXI_ID_W-1:0] id);
    if (id == RD_ID_DESC) begin
      return RCLIENT_W'(RCLIENT_DESC);
    end else if (id == RD_ID_COMP) begin
      return RCLIENT_W'(RCLIENT_COMP);
    end else begin
      return RCLIENT_W'(RCLIENT_DMA);
    end
  endfunction

endpackage
