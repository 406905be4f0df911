// =============================================================================
// rdg_regs_named.sv : read value and decode of the named registers
// =============================================================================

module rdg_regs_named
  import rdg_pkg::*;
  import rdg_reg_pkg::*;
#(
    parameter logic [APB_DATA_W-1:0] BUILD_VALUE = '0
) (
    input  reg_addr_t                             i_addr,
    // Register state
    input  logic                                  i_seq_en,
    input  logic                                  i_acq_en,
    input  logic        [            NUM_IRQ-1:0] i_irq_status,
    input  logic        [            NUM_IRQ-1:0] i_irq_enable,
    input  logic        [AXI_ADDR_W-1:DESC_ALIGN] i_desc_base,
    input  logic        [         DESC_IDX_W-1:0] i_desc_count,
    input  logic        [         DESC_IDX_W-1:0] i_desc_tail,
    input  logic        [AXI_ADDR_W-1:RING_ALIGN] i_ring_base,
    input  logic        [  STRIDE_W-1:RING_ALIGN] i_ring_stride,
    input  logic        [       RING_SLOTS_W-1:0] i_ring_slots,
    input  logic                                  i_ring_locked,
    // The FIR taps are read through the table decode
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_cfg_t                              i_acq_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  det_cfg_t                              i_det_live,
    input  geom_cfg_t                             i_geom,
    input  logic        [               CH_W-1:0] i_ch_sel,
    // A pending acquisition start reaches only the ring lock
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_status_t                           i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    // Read value and decode
    output logic        [         APB_DATA_W-1:0] o_value,
    output logic                                  o_mapped,
    output logic                                  o_read_only,
    output logic                                  o_ring,
    output logic                                  o_desc
);

  always_comb begin
    o_value     = '0;
    o_mapped    = 1'b1;
    o_read_only = 1'b0;
    o_ring      = 1'b0;
    o_desc      = 1'b0;

    unique case (i_addr)
      ADDR_ID: begin
        o_value     = ID_VALUE;
        o_read_only = 1'b1;
      end
      ADDR_BUILD: begin
        o_value     = BUILD_VALUE;
        o_read_only = 1'b1;
      end
      ADDR_CTRL: begin
        o_value[CTRL_SEQ_EN_BIT] = i_seq_en;
        o_value[CTRL_ACQ_EN_BIT] = i_acq_en;
      end
      ADDR_STATUS: begin
        o_value[STATUS_BUSY_BIT]               = i_status.seq_busy;
        o_value[STATUS_STOPPED_BIT]            = i_status.seq_stopped;
        o_value[STATUS_ACQ_BIT]                = i_status.acq_active;
        o_value[STATUS_RING_LOCKED_BIT]        = i_ring_locked;
        o_value[STATUS_PASS_LSB+:PASS_NUM_W]   = i_status.pass;
        o_value[STATUS_ACQ_NUM_LSB+:ACQ_NUM_W] = i_status.job_acq_num;
        o_read_only                            = 1'b1;
      end
      ADDR_IRQ_STATUS: begin
        o_value[NUM_IRQ-1:0] = i_irq_status;
      end
      ADDR_IRQ_ENABLE: begin
        o_value[NUM_IRQ-1:0] = i_irq_enable;
      end
      ADDR_DESC_BASE_LO: begin
        o_value[ADDR_HI_LSB-1:DESC_ALIGN] = i_desc_base[ADDR_HI_LSB-1:DESC_ALIGN];
        o_desc                            = 1'b1;
      end
      ADDR_DESC_BASE_HI: begin
        o_value[ADDR_HI_W-1:0] = i_desc_base[AXI_ADDR_W-1:ADDR_HI_LSB];
        o_desc                 = 1'b1;
      end
      ADDR_DESC_COUNT: begin
        o_value[DESC_IDX_W-1:0] = i_desc_count;
        o_desc                  = 1'b1;
      end
      ADDR_DESC_HEAD: begin
        o_value[DESC_IDX_W-1:0] = i_status.desc_head;
        o_read_only             = 1'b1;
      end
      ADDR_DESC_TAIL: begin
        o_value[DESC_IDX_W-1:0] = i_desc_tail;
      end
      ADDR_RING_BASE_LO: begin
        o_value[ADDR_HI_LSB-1:RING_ALIGN] = i_ring_base[ADDR_HI_LSB-1:RING_ALIGN];
        o_ring                            = 1'b1;
      end
      ADDR_RING_BASE_HI: begin
        o_value[ADDR_HI_W-1:0] = i_ring_base[AXI_ADDR_W-1:ADDR_HI_LSB];
        o_ring                 = 1'b1;
      end
      ADDR_RING_STRIDE: begin
        o_value[STRIDE_W-1:RING_ALIGN] = i_ring_stride;
        o_ring                         = 1'b1;
      end
      ADDR_RING_SLOTS: begin
        o_value[RING_SLOTS_W-1:0] = i_ring_slots;
        o_ring                    = 1'b1;
      end
      ADDR_ACQ_LEN: begin
        o_value[LEN_W-1:0] = i_acq_live.len;
      end
      ADDR_ACQ_BLANK: begin
        o_value[BLANK_W-1:0] = i_acq_live.blank;
      end
      ADDR_ACQ_DC_SHIFT: begin
        o_value[DC_SHIFT_W-1:0] = i_acq_live.dc_shift;
      end
      ADDR_ACQ_NEXT_NUM: begin
        o_value[ACQ_NUM_W-1:0] = i_status.acq_next_num;
        o_read_only            = 1'b1;
      end
      ADDR_SLOT_STATE: begin
        o_value     = i_status.slot_state;
        o_read_only = 1'b1;
      end
      ADDR_ARRAY_PITCH: begin
        o_value[PITCH_W-1:0] = i_geom.pitch;
      end
      ADDR_ADC_RATE: begin
        o_value[RATE_W-1:0] = i_geom.adc_rate;
      end
      ADDR_HEALTH_DEAD: begin
        o_value[HEALTH_W-1:0] = i_acq_live.health_dead;
      end
      ADDR_HEALTH_HOT: begin
        o_value[HEALTH_W-1:0] = i_acq_live.health_hot;
      end
      ADDR_HEALTH_OVR: begin
        o_value[HEALTH_W-1:0] = i_acq_live.health_ovr;
      end
      ADDR_HEALTH_FLOOR: begin
        o_value[FLOOR_W-1:0] = i_acq_live.health_floor;
      end
      ADDR_HEALTH_IMPULSE: begin
        o_value[HEALTH_W-1:0] = i_acq_live.health_impulse;
      end
      ADDR_DET_GAIN: begin
        o_value[DET_W-1:0] = i_det_live.gain;
      end
      ADDR_DET_RANGE: begin
        o_value[DET_W-1:0] = i_det_live.range;
      end
      ADDR_CPLX_SHIFT: begin
        o_value[CPLX_SHIFT_W-1:0] = i_det_live.cplx_shift;
      end
      ADDR_OUT_EXP: begin
        o_value[EXP_W-1:0] = i_det_live.out_exp;
      end
      ADDR_JOB_CYCLES: begin
        o_value     = i_status.job_cycles;
        o_read_only = 1'b1;
      end
      ADDR_LAST_STATUS_LO: begin
        o_value     = i_status.last_status[APB_DATA_W-1:0];
        o_read_only = 1'b1;
      end
      ADDR_LAST_STATUS_HI: begin
        o_value     = i_status.last_status[2*APB_DATA_W-1:APB_DATA_W];
        o_read_only = 1'b1;
      end
      ADDR_FATAL_STATUS: begin
        o_value[FATAL_CODE_W-1:0]            = i_status.fatal_code;
        o_value[FATAL_INDEX_LSB+:DESC_IDX_W] = i_status.fatal_index;
        o_read_only                          = 1'b1;
      end
      ADDR_CH_SEL: begin
        o_value[CH_W-1:0] = i_ch_sel;
      end
      default: begin
        o_mapped = 1'b0;
      end
    endcase
  end

endmodule
