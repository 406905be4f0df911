// =============================================================================
// rdg_top.sv : Ridgeline-FKM plane-wave beamformer top level
// =============================================================================

module rdg_top
  import rdg_pkg::*;
#(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10,
    parameter bit HEALTH_EN    = 1'b1,
    parameter bit SINC_EN      = 1'b1,
    parameter bit COMPOUND_EN  = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,

    // AFE port
    input  logic [AFE_LANES-1:0][ADC_W-1:0]      i_afe_data,
    input  logic [AFE_LANES-1:0]                 i_afe_ovr,
    input  logic                                 i_afe_frame,
    input  logic                                 i_afe_acq_start,

    // APB4 completer
    input  logic                                 i_apb_psel,
    input  logic                                 i_apb_penable,
    input  logic                                 i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0]                i_apb_paddr,
    input  logic [APB_DATA_W-1:0]                i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0]              i_apb_pstrb,
    input  logic [2:0]                           i_apb_pprot,
    output logic                                 o_apb_pready,
    output logic [APB_DATA_W-1:0]                o_apb_prdata,
    output logic                                 o_apb_pslverr,

    // AXI4 manager, write address
    output logic [AXI_ID_W-1:0]                  o_axi_awid,
    output logic [AXI_ADDR_W-1:0]                o_axi_awaddr,
    output logic [AXI_LEN_W-1:0]                 o_axi_awlen,
    output logic [2:0]                           o_axi_awsize,
    output logic [1:0]                           o_axi_awburst,
    output logic                                 o_axi_awvalid,
    input  logic                                 i_axi_awready,

    // AXI4 manager, write data
    output logic [AXI_DATA_W-1:0]                o_axi_wdata,
    output logic [AXI_STRB_W-1:0]                o_axi_wstrb,
    output logic                                 o_axi_wlast,
    output logic                                 o_axi_wvalid,
    input  logic                                 i_axi_wready,

    // AXI4 manager, write response
    input  logic [AXI_ID_W-1:0]                  i_axi_bid,
    input  logic [1:0]                           i_axi_bresp,
    input  logic                                 i_axi_bvalid,
    output logic                                 o_axi_bready,

    // AXI4 manager, read address
    output logic [AXI_ID_W-1:0]                  o_axi_arid,
    output logic [AXI_ADDR_W-1:0]                o_axi_araddr,
    output logic [AXI_LEN_W-1:0]                 o_axi_arlen,
    output logic [2:0]                           o_axi_arsize,
    output logic [1:0]                           o_axi_arburst,
    output logic                                 o_axi_arvalid,
    input  logic                                 i_axi_arready,

    // AXI4 manager, read data
    input  logic [AXI_ID_W-1:0]                  i_axi_rid,
    input  logic [AXI_DATA_W-1:0]                i_axi_rdata,
    input  logic [1:0]                           i_axi_rresp,
    input  logic                                 i_axi_rlast,
    input  logic                                 i_axi_rvalid,
    output logic                                 o_axi_rready,

    // Interrupt
    output logic                                 o_irq
);

endmodule
