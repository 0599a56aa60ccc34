module vp_cal #(
    parameter integer VP_DMTD_LOG2 = 14
) (
    clk_ref_i,
    rst_ref_n_i,
    cfg_dtx_i,
    cfg_drx_i,
    cfg_alpha_i,
    cfg_alpha_wr_i,
    cfg_median_n_i,
    cfg_outlier_bound_i,
    link_bitslide_i,
    cfg_role_master_i,
    cfg_trim_i,
    peer_trim_i,
    peer_trim_valid_i,
    rec_valid_i,
    rec_ready_o,
    rec_t1_i,
    rec_t2_i,
    rec_t3_i,
    rec_t4_i,
    rec_cf_ms_i,
    rec_cf_sm_i,
    rec_peer_dtx_i,
    rec_peer_drx_i,
    rec_peer_slide_i,
    cal_valid_o,
    cal_reject_o,
    cal_delay_ms_o,
    cal_fiber_mm_o,
    cal_offset_sec_o,
    cal_offset_sub_o,
    cal_offset_large_o,
    cal_cycle_phase_o,
    cal_t2_o,
    cal_setpoint_o,
    cal_setpoint_valid_o,
    cal_setpoint_upd_o,
    cal_ratio_busy_o,
    cal_ratio_done_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG2 = VP_DMTD_LOG2;
  localparam integer SUB_W = VP_NS_W + VP_FRAC_W;
  localparam integer SCALE_W = 39;
  localparam integer SLIDE_SUB_W = 21;
  localparam integer FIXED_W = VP_DELAY_W + 3;
  localparam integer BOUND_W = VP_DIFF_W + 1;
  localparam [VP_DIFF_W-1:0] SUB_PER_SEC = 64'd65536000000000;
  localparam integer TRIM_SUM_W = VP_TRIM_W + 1;
  localparam integer ELAPSED_W = 2 * VP_CYCLE_SUB_W;
  localparam [TRIM_SUM_W-1:0] TRIM_MAX = 33'd524287;
  localparam [TRIM_SUM_W-1:0] TRIM_MIN = 33'h1_FFF8_0000;
  localparam [ELAPSED_W-1:0] HALF_CYCLE_SUB = 40'd524288;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_DIFF = 4'd1;
  localparam [STATE_W-1:0] ST_SCALE1 = 4'd2;
  localparam [STATE_W-1:0] ST_SCALE2 = 4'd3;
  localparam [STATE_W-1:0] ST_SCALE3 = 4'd4;
  localparam [STATE_W-1:0] ST_JOIN = 4'd5;
  localparam [STATE_W-1:0] ST_ROUND_TRIP = 4'd6;
  localparam [STATE_W-1:0] ST_FIBER = 4'd7;
  localparam [STATE_W-1:0] ST_TEST = 4'd8;
  localparam [STATE_W-1:0] ST_FILTER = 4'd9;
  localparam [STATE_W-1:0] ST_SCALE_RATIO = 4'd10;
  localparam [STATE_W-1:0] ST_DELAY = 4'd11;
  localparam [STATE_W-1:0] ST_OFFSET = 4'd12;
  localparam [STATE_W-1:0] ST_RESULT = 4'd13;
  localparam [STATE_W-1:0] ST_SLIDE1 = 4'd14;
  localparam [STATE_W-1:0] ST_SLIDE2 = 4'd15;

  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire [VP_DELAY_W-1:0] cfg_dtx_i;
  input wire [VP_DELAY_W-1:0] cfg_drx_i;
  input wire [VP_ALPHA_W-1:0] cfg_alpha_i;
  input wire cfg_alpha_wr_i;
  input wire [VP_MEDIAN_W-1:0] cfg_median_n_i;
  input wire [31:0] cfg_outlier_bound_i;
  input wire [VP_SLIDE_W-1:0] link_bitslide_i;
  input wire cfg_role_master_i;
  input wire [VP_TRIM_W-1:0] cfg_trim_i;
  input wire [VP_TRIM_W-1:0] peer_trim_i;
  input wire peer_trim_valid_i;
  input wire rec_valid_i;
  output wire rec_ready_o;
  input wire [VP_TS_W-1:0] rec_t1_i;
  input wire [VP_TS_W-1:0] rec_t2_i;
  // same-clock differences need the seconds of t3 and t4 only modulo 2^39
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VP_TS_W-1:0] rec_t3_i;
  input wire [VP_TS_W-1:0] rec_t4_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VP_DIFF_W-1:0] rec_cf_ms_i;
  input wire [VP_DIFF_W-1:0] rec_cf_sm_i;
  input wire [VP_DELAY_W-1:0] rec_peer_dtx_i;
  input wire [VP_DELAY_W-1:0] rec_peer_drx_i;
  input wire [VP_SLIDE_W-1:0] rec_peer_slide_i;
  output wire cal_valid_o;
  output wire cal_reject_o;
  output wire [VP_DIFF_W-1:0] cal_delay_ms_o;
  output wire [VP_DIFF_W-1:0] cal_fiber_mm_o;
  output wire [VP_SEC_W-1:0] cal_offset_sec_o;
  output wire [VP_DIFF_W-1:0] cal_offset_sub_o;
  output wire cal_offset_large_o;
  output wire [VP_CYCLE_SUB_W-1:0] cal_cycle_phase_o;
  output wire [VP_TS_W-1:0] cal_t2_o;
  output wire [LOG2-1:0] cal_setpoint_o;
  output wire cal_setpoint_valid_o;
  output wire cal_setpoint_upd_o;
  output wire cal_ratio_busy_o;
  output wire cal_ratio_done_o;

  // slide x 52429 as 3 x slide x 0x1111 x 4 + slide
  function [SLIDE_SUB_W-1:0] slide_to_sub;
    input [VP_SLIDE_W-1:0] slide;
    reg [SLIDE_SUB_W-1:0] wide;
    reg [SLIDE_SUB_W-1:0] triple;
    begin
      wide = {{(SLIDE_SUB_W - VP_SLIDE_W) {1'b0}}, slide};
      triple = (wide << 1) + wide;
      slide_to_sub = (triple << 14) + (triple << 10) + (triple << 6) + (triple << 2) + wide;
    end
  endfunction

  // x 125, modulo 2^39
  function [SCALE_W-1:0] times_125;
    input [SCALE_W-1:0] value;
    begin
      times_125 = (value << 7) - (value << 2) + value;
    end
  endfunction

  // nearest phase step, a half rounding up, 16 ns wrapping to 0
  function [LOG2-1:0] to_setpoint;
    input [LOG2:0] residue_top;
    begin
      to_setpoint = residue_top[LOG2:1] + {{(LOG2 - 1) {1'b0}}, residue_top[0]};
    end
  endfunction

  reg  [       STATE_W-1:0] state_r;

  // record as taken
  reg  [      VP_SEC_W-1:0] t1_sec_r;
  reg  [         SUB_W-1:0] t1_sub_r;
  reg  [      VP_SEC_W-1:0] t2_sec_r;
  reg  [         SUB_W-1:0] t2_sub_r;
  reg  [       SCALE_W-1:0] t3_sec_r;
  reg  [         SUB_W-1:0] t3_sub_r;
  reg  [       SCALE_W-1:0] t4_sec_r;
  reg  [         SUB_W-1:0] t4_sub_r;
  reg  [     VP_DIFF_W-1:0] cf_ms_r;
  reg  [     VP_DIFF_W-1:0] cf_sm_r;
  reg  [    VP_DELAY_W-1:0] peer_dtx_r;
  reg  [    VP_DELAY_W-1:0] peer_drx_r;
  reg  [    VP_SLIDE_W-1:0] peer_slide_r;
  reg  [    VP_DELAY_W-1:0] dtx_r;
  reg  [    VP_DELAY_W-1:0] drx_r;
  reg  [    VP_SLIDE_W-1:0] slide_r;
  reg  [              31:0] bound_r;
  reg  [   VP_MEDIAN_W-1:0] size_r;
  reg  [    VP_RATIO_W-1:0] ratio_r;
  reg  [VP_CYCLE_SUB_W-1:0] trim_r;

  // intermediate results
  reg  [       SCALE_W-1:0] scale41_r;
  reg  [       SCALE_W-1:0] scale32_r;
  reg  [           SUB_W:0] sub41_r;
  reg  [           SUB_W:0] sub32_r;
  reg  [      VP_SEC_W-1:0] cross_sec_r;
  reg  [           SUB_W:0] cross_sub_r;
  reg  [VP_CYCLE_SUB_W-1:0] cycle_r;
  reg  [VP_CYCLE_SUB_W-1:0] cycles_r;
  reg  [   SLIDE_SUB_W-1:0] peer_slide_sub_r;
  reg  [   SLIDE_SUB_W-1:0] slide_sub_r;
  reg  [       FIXED_W-1:0] fixed_peer_r;
  reg  [       FIXED_W-1:0] fixed_own_r;
  reg  [       FIXED_W-1:0] fixed_r;
  reg  [       FIXED_W-1:0] drx_own_r;
  reg  [     VP_DIFF_W-1:0] d41_r;
  reg  [     VP_DIFF_W-1:0] d32_r;
  reg  [     VP_DIFF_W-1:0] delay_mm_r;
  reg  [     VP_DIFF_W-1:0] fiber_mm_r;
  reg  [       BOUND_W-1:0] spread_r;
  reg                       full_r;
  reg                       outlier_r;
  reg  [     VP_DIFF_W-1:0] fiber_ms_r;
  reg  [     VP_DIFF_W-1:0] delay_ms_r;
  reg  [     VP_DIFF_W-1:0] offset_r;
  reg                       near_r;
  reg  [          LOG2-1:0] setpoint_next_r;

  // results
  reg                       valid_r;
  reg                       reject_r;
  reg  [     VP_DIFF_W-1:0] out_delay_ms_r;
  reg  [     VP_DIFF_W-1:0] out_fiber_mm_r;
  reg  [      VP_SEC_W-1:0] out_offset_sec_r;
  reg  [     VP_DIFF_W-1:0] out_offset_sub_r;
  reg                       out_large_r;
  reg  [VP_CYCLE_SUB_W-1:0] out_cycle_r;
  reg  [       VP_TS_W-1:0] out_t2_r;
  reg  [          LOG2-1:0] setpoint_r;
  reg                       setpoint_valid_r;
  reg                       setpoint_upd_r;
  reg  [VP_CYCLE_SUB_W-1:0] last_peer_dtx_r;
  reg  [VP_CYCLE_SUB_W-1:0] last_fiber_ms_r;
  reg  [    VP_SLIDE_W-1:0] setpoint_slide_r;

  wire                      accept;
  wire                      ratio_busy;
  wire                      ratio_done;
  wire [    VP_RATIO_W-1:0] ratio;
  wire                      median_full;
  wire                      median_done;
  wire [     VP_DIFF_W-1:0] median;
  wire                      scale_done;
  wire [     VP_DIFF_W-1:0] scale_product;
  wire [   VP_MEDIAN_W-1:0] size_odd;
  wire [       BOUND_W-1:0] bound_wide;
  wire [       BOUND_W-1:0] over_high;
  wire [       BOUND_W-1:0] over_low;
  wire [     VP_DIFF_W-1:0] offset_up;
  wire [     VP_DIFF_W-1:0] offset_down;
  wire                      offset_negative;
  wire                      offset_whole;
  // the bits below the rounding point only carry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VP_CYCLE_SUB_W-1:0] slide_delay;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      setpoint_load;
  wire                      slide_moved;
  wire                      median_start;
  wire                      scale_start;
  wire [   SLIDE_SUB_W-1:0] peer_slide_sub;
  wire [   SLIDE_SUB_W-1:0] slide_sub;
  wire [   SLIDE_SUB_W-1:0] link_slide_sub;
  wire [       SCALE_W-1:0] scale41_next;
  wire [       SCALE_W-1:0] scale32_next;
  wire [          LOG2-1:0] setpoint_record;
  wire [          LOG2-1:0] setpoint_slide;
  wire [    TRIM_SUM_W-1:0] trim_sum;
  wire                      trim_high;
  wire                      trim_low;
  wire [VP_CYCLE_SUB_W-1:0] trim_clamped;
  // only the cycle count above the rounding point is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     ELAPSED_W-1:0] elapsed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VP_CYCLE_SUB_W-1:0] trim_drift;
  wire [VP_CYCLE_SUB_W-1:0] cycle_whole;

  vp_cal_div u_div (
      .clk_ref_i  (clk_ref_i),
      .rst_ref_n_i(rst_ref_n_i),
      .start_i    (cfg_alpha_wr_i),
      .alpha_i    (cfg_alpha_i),
      .busy_o     (ratio_busy),
      .done_o     (ratio_done),
      .ratio_o    (ratio)
  );

  vp_cal_median u_median (
      .clk_ref_i  (clk_ref_i),
      .rst_ref_n_i(rst_ref_n_i),
      .start_i    (median_start),
      .sample_i   (fiber_mm_r),
      .size_i     (size_r),
      .full_o     (median_full),
      .done_o     (median_done),
      .median_o   (median)
  );

  vp_cal_mul u_mul (
      .clk_ref_i  (clk_ref_i),
      .rst_ref_n_i(rst_ref_n_i),
      .start_i    (scale_start),
      .value_i    (median),
      .ratio_i    (ratio_r),
      .done_o     (scale_done),
      .product_o  (scale_product)
  );

  assign peer_slide_sub = slide_to_sub(peer_slide_r);
  assign slide_sub = slide_to_sub(slide_r);
  assign link_slide_sub = slide_to_sub(link_bitslide_i);
  assign scale41_next = times_125(scale41_r);
  assign scale32_next = times_125(scale32_r);
  assign setpoint_record = to_setpoint(delay_ms_r[VP_CYCLE_SUB_W-1:VP_CYCLE_SUB_W-LOG2-1]);
  assign setpoint_slide = to_setpoint(slide_delay[VP_CYCLE_SUB_W-1:VP_CYCLE_SUB_W-LOG2-1]);

  assign slide_moved = setpoint_valid_r && (link_bitslide_i != setpoint_slide_r);
  assign median_start = (state_r == ST_TEST);
  assign scale_start = (state_r == ST_FILTER) && median_done && !outlier_r;
  assign rec_ready_o = (state_r == ST_IDLE) && !ratio_busy && !slide_moved;
  assign accept = rec_valid_i && rec_ready_o;
  assign size_odd = cfg_median_n_i | {{(VP_MEDIAN_W - 1) {1'b0}}, 1'b1};

  // outlier test against the median held before this record
  assign bound_wide = {{(BOUND_W - 32) {1'b0}}, bound_r};
  assign over_high = bound_wide - spread_r;
  assign over_low = spread_r + bound_wide;

  assign offset_up = offset_r + SUB_PER_SEC;
  assign offset_down = offset_r - SUB_PER_SEC;
  assign offset_negative = offset_r[VP_DIFF_W-1];
  assign offset_whole = !offset_negative && (offset_r >= SUB_PER_SEC);

  // only the residue modulo one cycle matters here
  assign slide_delay = last_peer_dtx_r + last_fiber_ms_r + drx_own_r[VP_CYCLE_SUB_W-1:0];
  assign setpoint_load = (state_r == ST_RESULT) || (state_r == ST_SLIDE2);

  // own trim as vp_tod clamps it, low bits only
  assign trim_sum = {cfg_trim_i[VP_TRIM_W-1], cfg_trim_i}
      + ((!cfg_role_master_i && peer_trim_valid_i)
         ? {peer_trim_i[VP_TRIM_W-1], peer_trim_i} : {TRIM_SUM_W{1'b0}});
  assign trim_high = !trim_sum[TRIM_SUM_W-1] && (trim_sum > TRIM_MAX);
  assign trim_low = trim_sum[TRIM_SUM_W-1] && (trim_sum < TRIM_MIN);
  assign trim_clamped = trim_high ? TRIM_MAX[VP_CYCLE_SUB_W-1:0]
      : trim_low ? TRIM_MIN[VP_CYCLE_SUB_W-1:0] : trim_sum[VP_CYCLE_SUB_W-1:0];

  // t3 against the whole t1, whose fraction travels in cf_ms
  assign cycle_whole = t3_sub_r[VP_CYCLE_SUB_W-1:0] - t1_sub_r[VP_CYCLE_SUB_W-1:0]
      - cf_ms_r[VP_CYCLE_SUB_W-1:0];

  // own cycles from the edge of t1 to t3, and the trim they carry
  assign elapsed = d32_r[ELAPSED_W-1:0] + delay_ms_r[ELAPSED_W-1:0] + HALF_CYCLE_SUB;
  assign trim_drift = cycles_r * trim_r;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (slide_moved) begin
            state_r <= ST_SLIDE1;
          end else if (accept) begin
            state_r <= ST_DIFF;
          end
        end
        ST_DIFF:       state_r <= ST_SCALE1;
        ST_SCALE1:     state_r <= ST_SCALE2;
        ST_SCALE2:     state_r <= ST_SCALE3;
        ST_SCALE3:     state_r <= ST_JOIN;
        ST_JOIN:       state_r <= ST_ROUND_TRIP;
        ST_ROUND_TRIP: state_r <= ST_FIBER;
        ST_FIBER:      state_r <= ST_TEST;
        ST_TEST:       state_r <= ST_FILTER;
        ST_FILTER: begin
          if (median_done) begin
            state_r <= outlier_r ? ST_IDLE : ST_SCALE_RATIO;
          end
        end
        ST_SCALE_RATIO: begin
          if (scale_done) begin
            state_r <= ST_DELAY;
          end
        end
        ST_DELAY:      state_r <= ST_OFFSET;
        ST_OFFSET:     state_r <= ST_RESULT;
        ST_SLIDE1:     state_r <= ST_SLIDE2;
        default:       state_r <= ST_IDLE;
      endcase
    end
  end

  // take the record
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      t1_sec_r     <= {VP_SEC_W{1'b0}};
      t1_sub_r     <= {SUB_W{1'b0}};
      t2_sec_r     <= {VP_SEC_W{1'b0}};
      t2_sub_r     <= {SUB_W{1'b0}};
      t3_sec_r     <= {SCALE_W{1'b0}};
      t3_sub_r     <= {SUB_W{1'b0}};
      t4_sec_r     <= {SCALE_W{1'b0}};
      t4_sub_r     <= {SUB_W{1'b0}};
      cf_ms_r      <= {VP_DIFF_W{1'b0}};
      cf_sm_r      <= {VP_DIFF_W{1'b0}};
      peer_dtx_r   <= {VP_DELAY_W{1'b0}};
      peer_drx_r   <= {VP_DELAY_W{1'b0}};
      peer_slide_r <= {VP_SLIDE_W{1'b0}};
      dtx_r        <= {VP_DELAY_W{1'b0}};
      drx_r        <= {VP_DELAY_W{1'b0}};
      slide_r      <= {VP_SLIDE_W{1'b0}};
      bound_r      <= 32'd0;
      size_r       <= {VP_MEDIAN_W{1'b0}};
      ratio_r      <= {VP_RATIO_W{1'b0}};
      trim_r       <= {VP_CYCLE_SUB_W{1'b0}};
    end else if (accept) begin
      {t1_sec_r, t1_sub_r} <= rec_t1_i;
      {t2_sec_r, t2_sub_r} <= rec_t2_i;
      t3_sec_r             <= rec_t3_i[VP_TS_W-VP_SEC_W+:SCALE_W];
      t3_sub_r             <= rec_t3_i[SUB_W-1:0];
      t4_sec_r             <= rec_t4_i[VP_TS_W-VP_SEC_W+:SCALE_W];
      t4_sub_r             <= rec_t4_i[SUB_W-1:0];
      cf_ms_r              <= rec_cf_ms_i;
      cf_sm_r              <= rec_cf_sm_i;
      peer_dtx_r           <= rec_peer_dtx_i;
      peer_drx_r           <= rec_peer_drx_i;
      peer_slide_r         <= rec_peer_slide_i;
      dtx_r                <= cfg_dtx_i;
      drx_r                <= cfg_drx_i;
      slide_r              <= link_bitslide_i;
      bound_r              <= cfg_outlier_bound_i;
      size_r               <= size_odd;
      ratio_r              <= ratio;
      trim_r               <= trim_clamped;
    end else if (state_r == ST_SLIDE1) begin
      drx_r   <= cfg_drx_i;
      slide_r <= link_bitslide_i;
    end
  end

  // record arithmetic
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      scale41_r        <= {SCALE_W{1'b0}};
      scale32_r        <= {SCALE_W{1'b0}};
      sub41_r          <= {(SUB_W + 1) {1'b0}};
      sub32_r          <= {(SUB_W + 1) {1'b0}};
      cross_sec_r      <= {VP_SEC_W{1'b0}};
      cross_sub_r      <= {(SUB_W + 1) {1'b0}};
      cycle_r          <= {VP_CYCLE_SUB_W{1'b0}};
      cycles_r         <= {VP_CYCLE_SUB_W{1'b0}};
      peer_slide_sub_r <= {SLIDE_SUB_W{1'b0}};
      slide_sub_r      <= {SLIDE_SUB_W{1'b0}};
      fixed_peer_r     <= {FIXED_W{1'b0}};
      fixed_own_r      <= {FIXED_W{1'b0}};
      fixed_r          <= {FIXED_W{1'b0}};
      drx_own_r        <= {FIXED_W{1'b0}};
      d41_r            <= {VP_DIFF_W{1'b0}};
      d32_r            <= {VP_DIFF_W{1'b0}};
      delay_mm_r       <= {VP_DIFF_W{1'b0}};
      fiber_mm_r       <= {VP_DIFF_W{1'b0}};
      spread_r         <= {BOUND_W{1'b0}};
      full_r           <= 1'b0;
      outlier_r        <= 1'b0;
      fiber_ms_r       <= {VP_DIFF_W{1'b0}};
      delay_ms_r       <= {VP_DIFF_W{1'b0}};
      offset_r         <= {VP_DIFF_W{1'b0}};
      near_r           <= 1'b0;
      setpoint_next_r  <= {LOG2{1'b0}};
    end else begin
      case (state_r)
        ST_DIFF: begin
          scale41_r        <= t4_sec_r - t1_sec_r[SCALE_W-1:0];
          scale32_r        <= t3_sec_r - t2_sec_r[SCALE_W-1:0];
          sub41_r          <= {1'b0, t4_sub_r} - {1'b0, t1_sub_r};
          sub32_r          <= {1'b0, t3_sub_r} - {1'b0, t2_sub_r};
          cross_sec_r      <= t2_sec_r - t1_sec_r;
          cross_sub_r      <= {1'b0, t2_sub_r} - {1'b0, t1_sub_r};
          cycle_r          <= cycle_whole;
          peer_slide_sub_r <= peer_slide_sub;
          slide_sub_r      <= slide_sub;
        end
        ST_SCALE1: begin
          scale41_r <= scale41_next;
          scale32_r <= scale32_next;
          fixed_peer_r <= {3'b000, peer_dtx_r} + {3'b000, peer_drx_r}
              + {{(FIXED_W - SLIDE_SUB_W) {1'b0}}, peer_slide_sub_r};
          fixed_own_r  <= {3'b000, dtx_r} + {3'b000, drx_r}
              + {{(FIXED_W - SLIDE_SUB_W) {1'b0}}, slide_sub_r};
          drx_own_r <= {3'b000, drx_r} + {{(FIXED_W - SLIDE_SUB_W) {1'b0}}, slide_sub_r};
        end
        ST_SCALE2: begin
          scale41_r <= scale41_next;
          scale32_r <= scale32_next;
          fixed_r   <= fixed_peer_r + fixed_own_r;
        end
        ST_SCALE3: begin
          scale41_r <= scale41_next;
          scale32_r <= scale32_next;
        end

        // 10^9 x 2^16 is 5^9 x 2^25
        ST_JOIN: begin
          d41_r <= {scale41_r, 25'd0} + {{(VP_DIFF_W - SUB_W - 1) {sub41_r[SUB_W]}}, sub41_r};
          d32_r <= {scale32_r, 25'd0} + {{(VP_DIFF_W - SUB_W - 1) {sub32_r[SUB_W]}}, sub32_r};
        end
        ST_ROUND_TRIP: begin
          delay_mm_r <= d41_r - d32_r - cf_ms_r - cf_sm_r;
        end
        ST_FIBER: begin
          fiber_mm_r <= delay_mm_r - {{(VP_DIFF_W - FIXED_W) {1'b0}}, fixed_r};
        end
        ST_TEST: begin
          spread_r <= {fiber_mm_r[VP_DIFF_W-1], fiber_mm_r} - {median[VP_DIFF_W-1], median};
          full_r   <= median_full;
        end
        ST_FILTER: begin
          outlier_r <= full_r && (over_high[BOUND_W-1] || over_low[BOUND_W-1]);
        end
        ST_SCALE_RATIO: begin
          fiber_ms_r <= scale_product;
        end
        ST_DELAY: begin
          delay_ms_r <= {{(VP_DIFF_W - VP_DELAY_W) {1'b0}}, peer_dtx_r} + fiber_ms_r
              + {{(VP_DIFF_W - FIXED_W) {1'b0}}, drx_own_r};
        end
        ST_OFFSET: begin
          offset_r <= {{(VP_DIFF_W - SUB_W - 1) {cross_sub_r[SUB_W]}}, cross_sub_r}
              - delay_ms_r - cf_ms_r;
          near_r <= (cross_sec_r == {VP_SEC_W{1'b0}})
              || (cross_sec_r == {{(VP_SEC_W - 1) {1'b0}}, 1'b1})
              || (cross_sec_r == {VP_SEC_W{1'b1}});
          setpoint_next_r <= setpoint_record;
          cycles_r <= elapsed[ELAPSED_W-1:VP_CYCLE_SUB_W];
        end
        ST_SLIDE1: begin
          drx_own_r <= {3'b000, cfg_drx_i} + {{(FIXED_W - SLIDE_SUB_W) {1'b0}}, link_slide_sub};
        end
        default: begin
        end
      endcase
    end
  end

  // results
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      valid_r          <= 1'b0;
      reject_r         <= 1'b0;
      out_delay_ms_r   <= {VP_DIFF_W{1'b0}};
      out_fiber_mm_r   <= {VP_DIFF_W{1'b0}};
      out_offset_sec_r <= {VP_SEC_W{1'b0}};
      out_offset_sub_r <= {VP_DIFF_W{1'b0}};
      out_large_r      <= 1'b0;
      out_cycle_r      <= {VP_CYCLE_SUB_W{1'b0}};
      out_t2_r         <= {VP_TS_W{1'b0}};
      last_peer_dtx_r  <= {VP_CYCLE_SUB_W{1'b0}};
      last_fiber_ms_r  <= {VP_CYCLE_SUB_W{1'b0}};
    end else begin
      valid_r  <= (state_r == ST_RESULT);
      reject_r <= (state_r == ST_FILTER) && median_done && outlier_r;
      if (state_r == ST_RESULT) begin
        out_delay_ms_r  <= delay_ms_r;
        out_fiber_mm_r  <= median;
        out_cycle_r     <= cycle_r - trim_drift;
        out_t2_r        <= {t2_sec_r, t2_sub_r};
        last_peer_dtx_r <= peer_dtx_r[VP_CYCLE_SUB_W-1:0];
        last_fiber_ms_r <= fiber_ms_r[VP_CYCLE_SUB_W-1:0];
        out_large_r     <= !near_r;
        if (near_r) begin
          out_offset_sec_r <= {VP_SEC_W{1'b0}};
          if (cross_sec_r == {{(VP_SEC_W - 1) {1'b0}}, 1'b1}) begin
            out_offset_sub_r <= offset_up;
          end else if (cross_sec_r == {VP_SEC_W{1'b1}}) begin
            out_offset_sub_r <= offset_down;
          end else begin
            out_offset_sub_r <= offset_r;
          end
        end else if (offset_negative) begin
          out_offset_sec_r <= cross_sec_r - 1'b1;
          out_offset_sub_r <= offset_up;
        end else if (offset_whole) begin
          out_offset_sec_r <= cross_sec_r + 1'b1;
          out_offset_sub_r <= offset_down;
        end else begin
          out_offset_sec_r <= cross_sec_r;
          out_offset_sub_r <= offset_r;
        end
      end
    end
  end

  // setpoint, also reloaded when the own bit slide moves
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      setpoint_r       <= {LOG2{1'b0}};
      setpoint_valid_r <= 1'b0;
      setpoint_upd_r   <= 1'b0;
      setpoint_slide_r <= {VP_SLIDE_W{1'b0}};
    end else begin
      setpoint_upd_r <= setpoint_load;
      if (state_r == ST_RESULT) begin
        setpoint_r       <= setpoint_next_r;
        setpoint_valid_r <= 1'b1;
        setpoint_slide_r <= slide_r;
      end else if (state_r == ST_SLIDE2) begin
        setpoint_r       <= setpoint_slide;
        setpoint_slide_r <= slide_r;
      end
    end
  end

  assign cal_valid_o = valid_r;
  assign cal_reject_o = reject_r;
  assign cal_delay_ms_o = out_delay_ms_r;
  assign cal_fiber_mm_o = out_fiber_mm_r;
  assign cal_offset_sec_o = out_offset_sec_r;
  assign cal_offset_sub_o = out_offset_sub_r;
  assign cal_offset_large_o = out_large_r;
  assign cal_cycle_phase_o = out_cycle_r;
  assign cal_t2_o = out_t2_r;
  assign cal_setpoint_o = setpoint_r;
  assign cal_setpoint_valid_o = setpoint_valid_r;
  assign cal_setpoint_upd_o = setpoint_upd_r;
  assign cal_ratio_busy_o = ratio_busy;
  assign cal_ratio_done_o = ratio_done;

endmodule
