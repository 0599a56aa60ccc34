module vp_csr_read #(
    parameter integer VP_MASTER_EN = 1,
    parameter integer VP_EXTREF_EN = 1,
    parameter integer VP_DMTD_LOG2 = 14
) (
    clk_ref_i,
    rst_ref_n_i,
    addr_i,
    load_i,
    word_o,
    mapped_o,
    cnt_hit_i,
    cnt_value_i,
    irq_status_i,
    irq_enable_i,
    enable_i,
    role_master_i,
    extref_i,
    dac_manual_i,
    pps_period_en_i,
    servo_en_i,
    mac_addr_i,
    clock_id_i,
    port_num_i,
    domain_i,
    sync_interval_i,
    announce_interval_i,
    signal_interval_i,
    log_intervals_i,
    fup_timeout_i,
    dresp_timeout_i,
    announce_timeout_i,
    quality_i,
    quality2_i,
    tlv_org_i,
    tlv_subtype_i,
    dtx_i,
    drx_i,
    alpha_i,
    median_n_i,
    outlier_bound_i,
    step_threshold_i,
    hlp_kp_i,
    hlp_ki_i,
    freq_kp_i,
    freq_ki_i,
    phase_kp_i,
    phase_ki_i,
    lock_i,
    settle_count_i,
    step_count_i,
    freq_tol_i,
    hlp_setpoint_i,
    slip_burst_i,
    slip_window_i,
    loc_nominal_i,
    loc_clamp_i,
    hlp_nominal_i,
    hlp_clamp_i,
    slew_i,
    spi_div_i,
    spi_mode_i,
    hold_tau_i,
    man_loc_code_i,
    man_hlp_code_i,
    trim_i,
    pps_period_i,
    pps_width_i,
    set_sec_i,
    set_ns_i,
    step_sec_i,
    step_sub_i,
    dmtd_hyst_i,
    dmtd_avg_log2_i,
    st_link_up_i,
    st_link_epoch_i,
    st_link_bitslide_i,
    st_hlp_locked_i,
    st_locked_i,
    st_master_valid_i,
    st_rx_avg_valid_i,
    st_ext_avg_valid_i,
    st_holdover_i,
    st_tlv_valid_i,
    st_dmtd_up_i,
    st_spi_busy_i,
    st_ratio_busy_i,
    st_servo_state_i,
    st_master_port_id_i,
    st_peer_epoch_i,
    st_peer_slide_i,
    st_delay_ms_i,
    st_offset_sub_i,
    st_offset_sec_i,
    st_fiber_mm_i,
    st_phase_err_i,
    st_setpoint_i,
    st_loc_last_i,
    st_hlp_last_i,
    st_hold_avg_i,
    st_tod_sec_i,
    st_tod_ns_i,
    st_tod_frac_i,
    st_ext_pps_ts_i,
    st_rx_avg_i,
    st_ext_avg_i,
    st_ref_period_i,
    st_rx_period_i,
    st_ext_period_i
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  `include "vp_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG2 = VP_DMTD_LOG2;
  localparam integer AVG_W = VP_DMTD_LOG2 + VP_AVG_FRAC_W;
  localparam integer WORD_W = 32;
  localparam integer PORT_ID_W = 80;
  localparam [0:0] MASTER_BUILD = (VP_MASTER_EN != 0);
  localparam [0:0] EXTREF_BUILD = (VP_EXTREF_EN != 0);
  localparam [VP_BUILD_LOG2_W-1:0] BUILD_LOG2 = VP_DMTD_LOG2[VP_BUILD_LOG2_W-1:0];

  input wire clk_ref_i;
  input wire rst_ref_n_i;

  input wire [VP_APB_AW-1:0] addr_i;
  input wire load_i;
  output reg [WORD_W-1:0] word_o;
  output reg mapped_o;
  input wire cnt_hit_i;
  input wire [VP_CNT_W-1:0] cnt_value_i;
  input wire [VP_IRQ_NUM-1:0] irq_status_i;
  input wire [VP_IRQ_NUM-1:0] irq_enable_i;

  input wire enable_i;
  input wire role_master_i;
  input wire extref_i;
  input wire dac_manual_i;
  input wire pps_period_en_i;
  input wire servo_en_i;
  input wire [47:0] mac_addr_i;
  input wire [63:0] clock_id_i;
  input wire [VP_PORT_NUM_W-1:0] port_num_i;
  input wire [VP_PORT_DOMAIN_W-1:0] domain_i;
  input wire [WORD_W-1:0] sync_interval_i;
  input wire [WORD_W-1:0] announce_interval_i;
  input wire [WORD_W-1:0] signal_interval_i;
  input wire [WORD_W-1:0] log_intervals_i;
  input wire [WORD_W-1:0] fup_timeout_i;
  input wire [WORD_W-1:0] dresp_timeout_i;
  input wire [WORD_W-1:0] announce_timeout_i;
  input wire [WORD_W-1:0] quality_i;
  input wire [WORD_W-1:0] quality2_i;
  input wire [VP_TLV_ID_W-1:0] tlv_org_i;
  input wire [VP_TLV_ID_W-1:0] tlv_subtype_i;
  input wire [VP_DELAY_W-1:0] dtx_i;
  input wire [VP_DELAY_W-1:0] drx_i;
  input wire [VP_ALPHA_W-1:0] alpha_i;
  input wire [VP_MEDIAN_W-1:0] median_n_i;
  input wire [WORD_W-1:0] outlier_bound_i;
  input wire [WORD_W-1:0] step_threshold_i;
  input wire [VP_GAIN_W-1:0] hlp_kp_i;
  input wire [VP_GAIN_W-1:0] hlp_ki_i;
  input wire [VP_GAIN_W-1:0] freq_kp_i;
  input wire [VP_GAIN_W-1:0] freq_ki_i;
  input wire [VP_GAIN_W-1:0] phase_kp_i;
  input wire [VP_GAIN_W-1:0] phase_ki_i;
  input wire [WORD_W-1:0] lock_i;
  input wire [VP_SETTLE_W-1:0] settle_count_i;
  input wire [VP_STEP_COUNT_W-1:0] step_count_i;
  input wire [VP_FREQ_TOL_W-1:0] freq_tol_i;
  input wire [VP_HLP_SETPOINT_W-1:0] hlp_setpoint_i;
  input wire [VP_SLIP_BURST_W-1:0] slip_burst_i;
  input wire [VP_SLIP_WINDOW_W-1:0] slip_window_i;
  input wire [VP_DAC_W-1:0] loc_nominal_i;
  input wire [WORD_W-1:0] loc_clamp_i;
  input wire [VP_DAC_W-1:0] hlp_nominal_i;
  input wire [WORD_W-1:0] hlp_clamp_i;
  input wire [WORD_W-1:0] slew_i;
  input wire [VP_SPI_DIV_W-1:0] spi_div_i;
  input wire [VP_SPI_MODE_W-1:0] spi_mode_i;
  input wire [VP_TAU_W-1:0] hold_tau_i;
  input wire [VP_DAC_W-1:0] man_loc_code_i;
  input wire [VP_DAC_W-1:0] man_hlp_code_i;
  input wire [VP_TRIM_W-1:0] trim_i;
  input wire [VP_NS_W-1:0] pps_period_i;
  input wire [WORD_W-1:0] pps_width_i;
  input wire [VP_SEC_W-1:0] set_sec_i;
  input wire [VP_NS_W-1:0] set_ns_i;
  input wire [VP_SEC_W-1:0] step_sec_i;
  input wire [VP_SUB_W-1:0] step_sub_i;
  input wire [VP_HYST_W-1:0] dmtd_hyst_i;
  input wire [VP_DMTD_AVG_W-1:0] dmtd_avg_log2_i;

  input wire st_link_up_i;
  input wire [VP_EPOCH_W-1:0] st_link_epoch_i;
  input wire [VP_SLIDE_W-1:0] st_link_bitslide_i;
  input wire st_hlp_locked_i;
  input wire st_locked_i;
  input wire st_master_valid_i;
  input wire st_rx_avg_valid_i;
  input wire st_ext_avg_valid_i;
  input wire st_holdover_i;
  input wire st_tlv_valid_i;
  input wire st_dmtd_up_i;
  input wire st_spi_busy_i;
  input wire st_ratio_busy_i;
  input wire [VP_STATUS_STATE_W-1:0] st_servo_state_i;
  input wire [PORT_ID_W-1:0] st_master_port_id_i;
  input wire [VP_EPOCH_W-1:0] st_peer_epoch_i;
  input wire [VP_SLIDE_W-1:0] st_peer_slide_i;
  input wire [VP_DIFF_W-1:0] st_delay_ms_i;
  input wire [VP_DIFF_W-1:0] st_offset_sub_i;
  input wire [VP_SEC_W-1:0] st_offset_sec_i;
  input wire [VP_DIFF_W-1:0] st_fiber_mm_i;
  input wire [WORD_W-1:0] st_phase_err_i;
  input wire [LOG2-1:0] st_setpoint_i;
  input wire [VP_DAC_W-1:0] st_loc_last_i;
  input wire [VP_DAC_W-1:0] st_hlp_last_i;
  input wire [VP_DAC_W-1:0] st_hold_avg_i;
  input wire [VP_SEC_W-1:0] st_tod_sec_i;
  input wire [VP_NS_W-1:0] st_tod_ns_i;
  input wire [VP_FRAC_W-1:0] st_tod_frac_i;
  // the capture is good to one ref cycle, so the fraction is not reported
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VP_TS_W-1:0] st_ext_pps_ts_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AVG_W-1:0] st_rx_avg_i;
  input wire [AVG_W-1:0] st_ext_avg_i;
  input wire [VP_PER_W-1:0] st_ref_period_i;
  input wire [VP_PER_W-1:0] st_rx_period_i;
  input wire [VP_PER_W-1:0] st_ext_period_i;

  // words captured by a read of the first word of their group
  reg [VP_SEC_W-33:0] snap_sec_hi_r;
  reg [  VP_NS_W-1:0] snap_ns_r;
  reg [VP_FRAC_W-1:0] snap_frac_r;
  reg [   WORD_W-1:0] delay_hi_r;
  reg [   WORD_W-1:0] offset_sub_hi_r;
  reg [ VP_SEC_W-1:0] offset_sec_r;
  reg [   WORD_W-1:0] fiber_hi_r;
  reg [VP_SEC_W-33:0] ext_sec_hi_r;
  reg [  VP_NS_W-1:0] ext_ns_r;

  // group captures
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      snap_sec_hi_r   <= {(VP_SEC_W - 32) {1'b0}};
      snap_ns_r       <= {VP_NS_W{1'b0}};
      snap_frac_r     <= {VP_FRAC_W{1'b0}};
      delay_hi_r      <= {WORD_W{1'b0}};
      offset_sub_hi_r <= {WORD_W{1'b0}};
      offset_sec_r    <= {VP_SEC_W{1'b0}};
      fiber_hi_r      <= {WORD_W{1'b0}};
      ext_sec_hi_r    <= {(VP_SEC_W - 32) {1'b0}};
      ext_ns_r        <= {VP_NS_W{1'b0}};
    end else if (load_i) begin
      case (addr_i)
        VP_REG_SNAP_SEC_LO: begin
          snap_sec_hi_r <= st_tod_sec_i[VP_SEC_W-1:32];
          snap_ns_r     <= st_tod_ns_i;
          snap_frac_r   <= st_tod_frac_i;
        end
        VP_REG_DELAY_MS_LO: delay_hi_r <= st_delay_ms_i[63:32];
        VP_REG_OFFSET_SUB_LO: begin
          offset_sub_hi_r <= st_offset_sub_i[63:32];
          offset_sec_r    <= st_offset_sec_i;
        end
        VP_REG_FIBER_MM_LO: fiber_hi_r <= st_fiber_mm_i[63:32];
        VP_REG_EXT_PPS_SEC: begin
          ext_sec_hi_r <= st_ext_pps_ts_i[VP_TS_W-1:VP_TS_SEC_LSB+32];
          ext_ns_r     <= st_ext_pps_ts_i[VP_TS_NS_LSB+:VP_NS_W];
        end
        default:            ;
      endcase
    end
  end

  // read mux
  always @* begin
    word_o   = {WORD_W{1'b0}};
    mapped_o = 1'b1;
    case (addr_i)
      VP_REG_ID:         word_o = VP_ID_VALUE;
      VP_REG_BUILD: begin
        word_o[VP_BUILD_MASTER_EN] = MASTER_BUILD;
        word_o[VP_BUILD_EXTREF_EN] = EXTREF_BUILD;
        word_o[VP_BUILD_LOG2_LSB+:VP_BUILD_LOG2_W] = BUILD_LOG2;
      end
      VP_REG_CTRL: begin
        word_o[VP_CTRL_ENABLE]      = enable_i;
        word_o[VP_CTRL_ROLE_MASTER] = role_master_i;
        word_o[VP_CTRL_EXTREF]      = extref_i;
        word_o[VP_CTRL_DAC_MANUAL]  = dac_manual_i;
        word_o[VP_CTRL_PPS_PERIOD]  = pps_period_en_i;
        word_o[VP_CTRL_SERVO_EN]    = servo_en_i;
      end
      VP_REG_STATUS: begin
        word_o[VP_STATUS_LINK_UP]                      = st_link_up_i;
        word_o[VP_STATUS_HLP_LOCKED]                   = st_hlp_locked_i;
        word_o[VP_STATUS_LOCKED]                       = st_locked_i;
        word_o[VP_STATUS_MASTER_VALID]                 = st_master_valid_i;
        word_o[VP_STATUS_RX_AVG_VALID]                 = st_rx_avg_valid_i;
        word_o[VP_STATUS_EXT_AVG_VALID]                = st_ext_avg_valid_i;
        word_o[VP_STATUS_HOLDOVER]                     = st_holdover_i;
        word_o[VP_STATUS_TLV_VALID]                    = st_tlv_valid_i;
        word_o[VP_STATUS_DMTD_UP]                      = st_dmtd_up_i;
        word_o[VP_STATUS_SPI_BUSY]                     = st_spi_busy_i;
        word_o[VP_STATUS_RATIO_BUSY]                   = st_ratio_busy_i;
        word_o[VP_STATUS_STATE_LSB+:VP_STATUS_STATE_W] = st_servo_state_i;
      end
      VP_REG_IRQ_STATUS: word_o[VP_IRQ_NUM-1:0] = irq_status_i;
      VP_REG_IRQ_ENABLE: word_o[VP_IRQ_NUM-1:0] = irq_enable_i;
      VP_REG_CMD:        word_o = {WORD_W{1'b0}};

      VP_REG_MAC_LO:       word_o = mac_addr_i[31:0];
      VP_REG_MAC_HI:       word_o[VP_HALF_W-1:0] = mac_addr_i[47:32];
      VP_REG_CLOCK_ID_LO:  word_o = clock_id_i[31:0];
      VP_REG_CLOCK_ID_HI:  word_o = clock_id_i[63:32];
      VP_REG_PORT: begin
        word_o[VP_PORT_NUM_LSB+:VP_PORT_NUM_W]       = port_num_i;
        word_o[VP_PORT_DOMAIN_LSB+:VP_PORT_DOMAIN_W] = domain_i;
      end
      VP_REG_MASTER_ID_LO: word_o = st_master_port_id_i[47:16];
      VP_REG_MASTER_ID_HI: word_o = st_master_port_id_i[79:48];
      VP_REG_MASTER_PORT:  word_o[VP_PORT_NUM_W-1:0] = st_master_port_id_i[15:0];

      VP_REG_SYNC_INTERVAL: word_o = sync_interval_i;
      VP_REG_ANNOUNCE_INTERVAL: word_o = announce_interval_i;
      VP_REG_SIGNAL_INTERVAL: word_o = signal_interval_i;
      VP_REG_LOG_INTERVALS: word_o = log_intervals_i;
      VP_REG_FUP_TIMEOUT: word_o = fup_timeout_i;
      VP_REG_DRESP_TIMEOUT: word_o = dresp_timeout_i;
      VP_REG_ANNOUNCE_TIMEOUT: word_o = announce_timeout_i;
      VP_REG_QUALITY: word_o = quality_i;
      VP_REG_QUALITY2: word_o = quality2_i;
      VP_REG_TLV_ORG: word_o[VP_TLV_ID_W-1:0] = tlv_org_i;
      VP_REG_TLV_SUBTYPE: word_o[VP_TLV_ID_W-1:0] = tlv_subtype_i;

      VP_REG_DTX: word_o = dtx_i;
      VP_REG_DRX: word_o = drx_i;
      VP_REG_ALPHA: word_o = alpha_i;
      VP_REG_MEDIAN: word_o[VP_MEDIAN_W-1:0] = median_n_i;
      VP_REG_OUTLIER_BOUND: word_o = outlier_bound_i;
      VP_REG_STEP_THRESHOLD: word_o = step_threshold_i;
      VP_REG_LINK: begin
        word_o[VP_LINK_SLIDE_LSB+:VP_SLIDE_W] = st_link_bitslide_i;
        word_o[VP_LINK_EPOCH_LSB+:VP_EPOCH_W] = st_link_epoch_i;
      end
      VP_REG_PEER_CAL: begin
        word_o[VP_LINK_SLIDE_LSB+:VP_SLIDE_W] = st_peer_slide_i;
        word_o[VP_LINK_EPOCH_LSB+:VP_EPOCH_W] = st_peer_epoch_i;
      end
      VP_REG_DELAY_MS_LO: word_o = st_delay_ms_i[31:0];
      VP_REG_DELAY_MS_HI: word_o = delay_hi_r;
      VP_REG_OFFSET_SUB_LO: word_o = st_offset_sub_i[31:0];
      VP_REG_OFFSET_SUB_HI: word_o = offset_sub_hi_r;
      VP_REG_OFFSET_SEC_LO: word_o = offset_sec_r[31:0];
      VP_REG_OFFSET_SEC_HI: word_o[VP_SEC_W-33:0] = offset_sec_r[VP_SEC_W-1:32];
      VP_REG_FIBER_MM_LO: word_o = st_fiber_mm_i[31:0];
      VP_REG_FIBER_MM_HI: word_o = fiber_hi_r;

      VP_REG_HLP_KP:       word_o[VP_GAIN_W-1:0] = hlp_kp_i;
      VP_REG_HLP_KI:       word_o[VP_GAIN_W-1:0] = hlp_ki_i;
      VP_REG_FREQ_KP:      word_o[VP_GAIN_W-1:0] = freq_kp_i;
      VP_REG_FREQ_KI:      word_o[VP_GAIN_W-1:0] = freq_ki_i;
      VP_REG_PHASE_KP:     word_o[VP_GAIN_W-1:0] = phase_kp_i;
      VP_REG_PHASE_KI:     word_o[VP_GAIN_W-1:0] = phase_ki_i;
      VP_REG_LOCK:         word_o = lock_i;
      VP_REG_SETTLE:       word_o[VP_SETTLE_W-1:0] = settle_count_i;
      VP_REG_STEP_COUNT:   word_o[VP_STEP_COUNT_W-1:0] = step_count_i;
      VP_REG_FREQ_TOL:     word_o[VP_FREQ_TOL_W-1:0] = freq_tol_i;
      VP_REG_HLP_SETPOINT: word_o[VP_HLP_SETPOINT_W-1:0] = hlp_setpoint_i;
      VP_REG_SLIP: begin
        word_o[VP_SLIP_BURST_LSB+:VP_SLIP_BURST_W]   = slip_burst_i;
        word_o[VP_SLIP_WINDOW_LSB+:VP_SLIP_WINDOW_W] = slip_window_i;
      end
      VP_REG_SERVO_STATUS: begin
        word_o[VP_SERVO_STATE_LSB+:VP_STATUS_STATE_W] = st_servo_state_i;
        word_o[VP_SERVO_HLP_LOCKED]                   = st_hlp_locked_i;
        word_o[VP_SERVO_LOCKED]                       = st_locked_i;
        word_o[VP_SERVO_HOLDOVER]                     = st_holdover_i;
      end
      VP_REG_PHASE_ERROR:  word_o = st_phase_err_i;
      VP_REG_SETPOINT:     word_o[LOG2-1:0] = st_setpoint_i;

      VP_REG_LOC_NOMINAL: word_o[VP_DAC_W-1:0] = loc_nominal_i;
      VP_REG_LOC_CLAMP: word_o = loc_clamp_i;
      VP_REG_HLP_NOMINAL: word_o[VP_DAC_W-1:0] = hlp_nominal_i;
      VP_REG_HLP_CLAMP: word_o = hlp_clamp_i;
      VP_REG_SLEW: word_o = slew_i;
      VP_REG_SPI: begin
        word_o[VP_SPI_DIV_LSB+:VP_SPI_DIV_W]   = spi_div_i;
        word_o[VP_SPI_MODE_LSB+:VP_SPI_MODE_W] = spi_mode_i;
      end
      VP_REG_HOLD_TAU: word_o[VP_TAU_W-1:0] = hold_tau_i;
      VP_REG_MAN_LOC: word_o[VP_DAC_W-1:0] = man_loc_code_i;
      VP_REG_MAN_HLP: word_o[VP_DAC_W-1:0] = man_hlp_code_i;
      VP_REG_DAC_LAST: begin
        word_o[VP_HALF_LO_LSB+:VP_HALF_W] = st_loc_last_i;
        word_o[VP_HALF_HI_LSB+:VP_HALF_W] = st_hlp_last_i;
      end
      VP_REG_HOLD_AVG: word_o[VP_DAC_W-1:0] = st_hold_avg_i;

      VP_REG_TRIM: word_o = trim_i;
      VP_REG_PPS_PERIOD: word_o[VP_NS_W-1:0] = pps_period_i;
      VP_REG_PPS_WIDTH: word_o = pps_width_i;
      VP_REG_SNAP_SEC_LO: word_o = st_tod_sec_i[31:0];
      VP_REG_SNAP_SEC_HI: word_o[VP_SEC_W-33:0] = snap_sec_hi_r;
      VP_REG_SNAP_NS: word_o[VP_NS_W-1:0] = snap_ns_r;
      VP_REG_SNAP_FRAC: word_o[VP_FRAC_W-1:0] = snap_frac_r;
      VP_REG_SET_SEC_LO: word_o = set_sec_i[31:0];
      VP_REG_SET_SEC_HI: word_o[VP_SEC_W-33:0] = set_sec_i[VP_SEC_W-1:32];
      VP_REG_SET_NS: word_o[VP_NS_W-1:0] = set_ns_i;
      VP_REG_STEP_SEC_LO: word_o = step_sec_i[31:0];
      VP_REG_STEP_SEC_HI: word_o[VP_SEC_W-33:0] = step_sec_i[VP_SEC_W-1:32];
      VP_REG_STEP_SUB_LO: word_o = step_sub_i[31:0];
      VP_REG_STEP_SUB_HI: word_o[VP_SUB_W-33:0] = step_sub_i[VP_SUB_W-1:32];
      VP_REG_EXT_PPS_SEC: word_o = st_ext_pps_ts_i[VP_TS_SEC_LSB+:32];
      VP_REG_EXT_PPS_NS: word_o[VP_NS_W-1:0] = ext_ns_r;
      VP_REG_EXT_PPS_SEC_HI: word_o[VP_SEC_W-33:0] = ext_sec_hi_r;

      VP_REG_DMTD_CFG: begin
        word_o[VP_DMTD_HYST_LSB+:VP_HYST_W]    = dmtd_hyst_i;
        word_o[VP_DMTD_AVG_LSB+:VP_DMTD_AVG_W] = dmtd_avg_log2_i;
      end
      VP_REG_DMTD_RX_PHASE:   word_o[AVG_W-1:0] = st_rx_avg_i;
      VP_REG_DMTD_EXT_PHASE:  word_o[AVG_W-1:0] = st_ext_avg_i;
      VP_REG_DMTD_REF_PERIOD: word_o[VP_PER_W-1:0] = st_ref_period_i;
      VP_REG_DMTD_RX_PERIOD:  word_o[VP_PER_W-1:0] = st_rx_period_i;
      VP_REG_DMTD_EXT_PERIOD: word_o[VP_PER_W-1:0] = st_ext_period_i;

      default: begin
        if (cnt_hit_i) begin
          word_o = cnt_value_i;
        end else begin
          mapped_o = 1'b0;
        end
      end
    endcase
  end

endmodule
