// register accesses, counter and interrupt races, snapshots during a step
module vp_csr_cover (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pready_o,
    input logic [11:0] apb_paddr_i,
    input logic        read_load,
    input logic [15:0] irq_set,
    input logic [15:0] irq_clear,
    input logic        tod_stepped
);

  `include "vp_regs.vh"

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  wire        access = apb_psel_i && apb_penable_i && apb_pready_o;
  wire [11:0] address = {apb_paddr_i[11:2], 2'b00};
  wire [ 9:0] word = apb_paddr_i[11:2];

  covergroup cg_csr_access;
    cp_register: coverpoint address iff (access) {
      bins register[] = {
      VP_REG_ID, VP_REG_BUILD, VP_REG_CTRL, VP_REG_STATUS,
      VP_REG_IRQ_STATUS, VP_REG_IRQ_ENABLE, VP_REG_CMD, VP_REG_MAC_LO,
      VP_REG_MAC_HI, VP_REG_CLOCK_ID_LO, VP_REG_CLOCK_ID_HI, VP_REG_PORT,
      VP_REG_MASTER_ID_LO, VP_REG_MASTER_ID_HI, VP_REG_MASTER_PORT,
      VP_REG_SYNC_INTERVAL, VP_REG_ANNOUNCE_INTERVAL, VP_REG_SIGNAL_INTERVAL,
      VP_REG_LOG_INTERVALS, VP_REG_FUP_TIMEOUT, VP_REG_DRESP_TIMEOUT,
      VP_REG_ANNOUNCE_TIMEOUT, VP_REG_QUALITY, VP_REG_QUALITY2,
      VP_REG_TLV_ORG, VP_REG_TLV_SUBTYPE, VP_REG_DTX, VP_REG_DRX,
      VP_REG_ALPHA, VP_REG_MEDIAN, VP_REG_OUTLIER_BOUND,
      VP_REG_STEP_THRESHOLD, VP_REG_LINK, VP_REG_PEER_CAL,
      VP_REG_DELAY_MS_LO, VP_REG_DELAY_MS_HI, VP_REG_OFFSET_SUB_LO,
      VP_REG_OFFSET_SUB_HI, VP_REG_OFFSET_SEC_LO, VP_REG_OFFSET_SEC_HI,
      VP_REG_FIBER_MM_LO, VP_REG_FIBER_MM_HI, VP_REG_HLP_KP, VP_REG_HLP_KI,
      VP_REG_FREQ_KP, VP_REG_FREQ_KI, VP_REG_PHASE_KP, VP_REG_PHASE_KI,
      VP_REG_LOCK, VP_REG_SETTLE, VP_REG_STEP_COUNT, VP_REG_FREQ_TOL,
      VP_REG_HLP_SETPOINT, VP_REG_SLIP, VP_REG_SERVO_STATUS,
      VP_REG_PHASE_ERROR, VP_REG_SETPOINT, VP_REG_LOC_NOMINAL,
      VP_REG_LOC_CLAMP, VP_REG_HLP_NOMINAL, VP_REG_HLP_CLAMP, VP_REG_SLEW,
      VP_REG_SPI, VP_REG_HOLD_TAU, VP_REG_MAN_LOC, VP_REG_MAN_HLP,
      VP_REG_DAC_LAST, VP_REG_HOLD_AVG, VP_REG_TRIM, VP_REG_PPS_PERIOD,
      VP_REG_PPS_WIDTH, VP_REG_SNAP_SEC_LO, VP_REG_SNAP_SEC_HI,
      VP_REG_SNAP_NS, VP_REG_SNAP_FRAC, VP_REG_SET_SEC_LO,
      VP_REG_SET_SEC_HI, VP_REG_SET_NS, VP_REG_STEP_SEC_LO,
      VP_REG_STEP_SEC_HI, VP_REG_STEP_SUB_LO, VP_REG_STEP_SUB_HI,
      VP_REG_EXT_PPS_SEC, VP_REG_EXT_PPS_NS, VP_REG_EXT_PPS_SEC_HI,
      VP_REG_DMTD_CFG, VP_REG_DMTD_RX_PHASE, VP_REG_DMTD_EXT_PHASE,
      VP_REG_DMTD_REF_PERIOD, VP_REG_DMTD_RX_PERIOD, VP_REG_DMTD_EXT_PERIOD
      };
    }
    cp_counter: coverpoint word iff (access) {
      bins counter[] = {[VP_REG_COUNTER_BASE / 4 : VP_REG_COUNTER_BASE / 4 + VP_CNT_NUM - 1]};
    }
  endgroup

  cg_csr_access u_access = new();

  always_ff @(posedge clk_ref_i) begin
    if (rst_ref_n_i) u_access.sample();
  end

  c_w1c_meets_set : cover property (|(irq_set & irq_clear));
  c_snapshot_in_step : cover property (
      read_load && address == VP_REG_SNAP_SEC_LO && tod_stepped);

endmodule

// an event in the cycle of its counter's clear, a counter reaching the top
module vp_csr_count_cover #(
    parameter integer NUM = 32
) (
    input logic           clk_ref_i,
    input logic           rst_ref_n_i,
    input logic [NUM-1:0] cnt_evt_i,
    input logic [NUM-1:0] clear,
    input logic           sat_evt_o
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  c_event_meets_clear : cover property (|(cnt_evt_i & clear));
  c_saturation : cover property (sat_evt_o);

endmodule

// counter 23 (STEP) counts time of day steps and sets
bind vp_csr vp_csr_cover u_csr_cover (
    .clk_ref_i    (clk_ref_i),
    .rst_ref_n_i  (rst_ref_n_i),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pready_o (apb_pready_o),
    .apb_paddr_i  (apb_paddr_i),
    .read_load    (read_load),
    .irq_set      (irq_set),
    .irq_clear    (irq_clear),
    .tod_stepped  (cnt_evt_i[23])
);

bind vp_csr_count vp_csr_count_cover #(
    .NUM(VP_CNT_NUM)
) u_count_cover (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .cnt_evt_i  (cnt_evt_i),
    .clear      (clear),
    .sat_evt_o  (sat_evt_o)
);
