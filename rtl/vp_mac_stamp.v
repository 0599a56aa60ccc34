module vp_mac_stamp #(
    parameter integer VP_DMTD_LOG2 = 14
) (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    // sfd counter captures
    input  wire       active_i,
    input  wire [3:0] rise_count_i,
    input  wire [3:0] fall_count_i,
    output wire [3:0] index_o,
    input  wire       lane_i,
    output wire       clear_o,

    // time and phase
    input wire [              47:0] tod_sec_i,
    input wire [              29:0] tod_ns_i,
    input wire [              15:0] tod_frac_i,
    input wire [               7:0] tod_step_epoch_i,
    input wire [               7:0] link_epoch_i,
    input wire                      dmtd_stamp_fine_i,
    input wire [               1:0] dmtd_stamp_sel_i,
    input wire [VP_DMTD_LOG2+6-1:0] dmtd_stamp_phase_i,
    input wire [               7:0] dmtd_stamp_epoch_i,

    // receive timestamp
    output reg        rx_ts_valid_o,
    output reg [ 3:0] rx_ts_fnum_o,
    output reg [93:0] rx_ts_o,
    output reg        rx_ts_coarse_o,
    output reg [ 7:0] rx_ts_step_epoch_o,
    output reg [ 7:0] rx_ts_link_epoch_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAMP_W = VP_DMTD_LOG2 + VP_AVG_FRAC_W + 2;
  localparam integer PHASE_W = STAMP_W + VP_FRAC_W - VP_DMTD_LOG2;
  localparam integer MAG_NS_W = 7;
  localparam integer MAG_W = MAG_NS_W + VP_FRAC_W;

  // sfd word launch to the counter capture is three rx cycles, then three
  // ref cycles to the change detection (four through the falling-edge path
  // when the rx edge sits in the last quarter of the ref cycle).
  localparam [MAG_NS_W-1:0] BACK_NS_EARLY = 7'd96;
  localparam [MAG_NS_W-1:0] BACK_NS_LATE = 7'd112;
  localparam [MAG_NS_W-1:0] LANE0_NS = 7'd8;
  localparam [MAG_NS_W-1:0] LANE1_NS = 7'd16;

  // capture change detection
  reg  [       VP_FNUM_W-1:0] rise_prev_r;
  reg  [       VP_FNUM_W-1:0] fall_prev_r;
  reg  [         VP_TS_W-1:0] rise_tod_r;
  reg  [         VP_TS_W-1:0] fall_tod_r;
  reg  [      VP_EPOCH_W-1:0] rise_step_r;
  reg  [      VP_EPOCH_W-1:0] fall_step_r;
  reg  [      VP_EPOCH_W-1:0] rise_link_r;
  reg  [      VP_EPOCH_W-1:0] fall_link_r;

  // phase
  reg                         stamp_fine_r;
  reg  [                 1:0] stamp_sel_r;
  reg  [         STAMP_W-1:0] stamp_phase_r;
  reg  [      VP_EPOCH_W-1:0] stamp_epoch_r;
  wire                        fine;
  wire [                 1:0] quarter;
  wire                        use_fall;
  wire                        late;
  wire [         PHASE_W-1:0] phase_units;
  wire [       VP_FNUM_W-1:0] sel_count;
  wire [         VP_TS_W-1:0] sel_tod;
  wire                        event_now;
  wire [        MAG_NS_W-1:0] back_ns;
  wire [           MAG_W-1:0] mag;

  // arithmetic pipeline
  reg  [       VP_FNUM_W-1:0] proc_r;
  reg                         s1_valid_r;
  reg  [         VP_TS_W-1:0] s1_tod_r;
  reg  [           MAG_W-1:0] s1_mag_r;
  reg  [       VP_FNUM_W-1:0] s1_fnum_r;
  reg                         s1_coarse_r;
  reg  [      VP_EPOCH_W-1:0] s1_step_r;
  reg  [      VP_EPOCH_W-1:0] s1_link_r;
  reg                         s2_valid_r;
  reg  [        VP_SEC_W-1:0] s2_sec_r;
  reg  [VP_NS_W-MAG_NS_W-1:0] s2_ns_hi_r;
  reg  [             MAG_W:0] s2_low_r;
  reg  [       VP_FNUM_W-1:0] s2_fnum_r;
  reg                         s2_coarse_r;
  reg  [      VP_EPOCH_W-1:0] s2_step_r;
  reg  [      VP_EPOCH_W-1:0] s2_link_r;
  reg                         s3_valid_r;
  reg  [        VP_SEC_W-1:0] s3_sec_r;
  reg  [         VP_NS_W-1:0] s3_ns_r;
  reg  [       VP_FRAC_W-1:0] s3_frac_r;
  reg                         s3_negative_r;
  reg  [       VP_FNUM_W-1:0] s3_fnum_r;
  reg                         s3_coarse_r;
  reg  [      VP_EPOCH_W-1:0] s3_step_r;
  reg  [      VP_EPOCH_W-1:0] s3_link_r;
  wire [             MAG_W:0] low_diff;

  // each capture latches the time of day
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      rise_prev_r <= {VP_FNUM_W{1'b0}};
      fall_prev_r <= {VP_FNUM_W{1'b0}};
      rise_tod_r  <= {VP_TS_W{1'b0}};
      fall_tod_r  <= {VP_TS_W{1'b0}};
      rise_step_r <= {VP_EPOCH_W{1'b0}};
      fall_step_r <= {VP_EPOCH_W{1'b0}};
      rise_link_r <= {VP_EPOCH_W{1'b0}};
      fall_link_r <= {VP_EPOCH_W{1'b0}};
    end else begin
      rise_prev_r <= rise_count_i;
      fall_prev_r <= fall_count_i;
      if (rise_count_i != rise_prev_r) begin
        rise_tod_r  <= {tod_sec_i, tod_ns_i, tod_frac_i};
        rise_step_r <= tod_step_epoch_i;
        rise_link_r <= link_epoch_i;
      end
      if (fall_count_i != fall_prev_r) begin
        fall_tod_r  <= {tod_sec_i, tod_ns_i, tod_frac_i};
        fall_step_r <= tod_step_epoch_i;
        fall_link_r <= link_epoch_i;
      end
    end
  end

  assign clear_o = rise_count_i == {VP_FNUM_W{1'b0}} && fall_count_i == {VP_FNUM_W{1'b0}};

  // phase registers
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      stamp_fine_r  <= 1'b0;
      stamp_sel_r   <= 2'b00;
      stamp_phase_r <= {STAMP_W{1'b0}};
      stamp_epoch_r <= {VP_EPOCH_W{1'b0}};
    end else begin
      stamp_fine_r  <= dmtd_stamp_fine_i;
      stamp_sel_r   <= dmtd_stamp_sel_i;
      stamp_phase_r <= dmtd_stamp_phase_i;
      stamp_epoch_r <= dmtd_stamp_epoch_i;
    end
  end

  // an rx edge in the first or last quarter of the ref cycle is close to the
  // rising ref edge, so the falling-edge capture is the one with margin.
  assign fine = stamp_fine_r && stamp_epoch_r == link_epoch_i;
  assign quarter = stamp_sel_r;
  assign use_fall = fine && (quarter == 2'b00 || quarter == 2'b11);
  assign late = fine && quarter == 2'b11;
  assign phase_units = {stamp_phase_r, {(PHASE_W - STAMP_W) {1'b0}}};

  assign sel_count = use_fall ? fall_prev_r : rise_prev_r;
  assign sel_tod = use_fall ? fall_tod_r : rise_tod_r;
  assign event_now = active_i && sel_count != proc_r;
  assign index_o = proc_r;

  assign back_ns = (late ? BACK_NS_LATE : BACK_NS_EARLY) - (lane_i ? LANE1_NS : LANE0_NS);
  // the stamp phase is signed, a little below zero or above 16 ns at the wrap
  assign mag = {back_ns, {VP_FRAC_W{1'b0}}} -
      (fine ? {{(MAG_W - PHASE_W) {phase_units[PHASE_W-1]}}, phase_units} : {MAG_W{1'b0}});

  // subtract the magnitude, borrowing from the seconds below zero ns
  assign low_diff = {1'b0, s1_tod_r[VP_TS_NS_LSB+MAG_NS_W-1:0]} - {1'b0, s1_mag_r};

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      proc_r        <= {VP_FNUM_W{1'b0}};
      s1_valid_r    <= 1'b0;
      s1_tod_r      <= {VP_TS_W{1'b0}};
      s1_mag_r      <= {MAG_W{1'b0}};
      s1_fnum_r     <= {VP_FNUM_W{1'b0}};
      s1_coarse_r   <= 1'b0;
      s1_step_r     <= {VP_EPOCH_W{1'b0}};
      s1_link_r     <= {VP_EPOCH_W{1'b0}};
      s2_valid_r    <= 1'b0;
      s2_sec_r      <= {VP_SEC_W{1'b0}};
      s2_ns_hi_r    <= {(VP_NS_W - MAG_NS_W) {1'b0}};
      s2_low_r      <= {(MAG_W + 1) {1'b0}};
      s2_fnum_r     <= {VP_FNUM_W{1'b0}};
      s2_coarse_r   <= 1'b0;
      s2_step_r     <= {VP_EPOCH_W{1'b0}};
      s2_link_r     <= {VP_EPOCH_W{1'b0}};
      s3_valid_r    <= 1'b0;
      s3_sec_r      <= {VP_SEC_W{1'b0}};
      s3_ns_r       <= {VP_NS_W{1'b0}};
      s3_frac_r     <= {VP_FRAC_W{1'b0}};
      s3_negative_r <= 1'b0;
      s3_fnum_r     <= {VP_FNUM_W{1'b0}};
      s3_coarse_r   <= 1'b0;
      s3_step_r     <= {VP_EPOCH_W{1'b0}};
      s3_link_r     <= {VP_EPOCH_W{1'b0}};
    end else if (!active_i) begin
      proc_r     <= {VP_FNUM_W{1'b0}};
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      // select
      s1_valid_r <= event_now;
      if (event_now) begin
        proc_r      <= proc_r + 1'b1;
        s1_tod_r    <= sel_tod;
        s1_mag_r    <= mag;
        s1_fnum_r   <= proc_r;
        s1_coarse_r <= !fine;
        s1_step_r   <= use_fall ? fall_step_r : rise_step_r;
        s1_link_r   <= use_fall ? fall_link_r : rise_link_r;
      end

      // low part
      s2_valid_r <= s1_valid_r;
      if (s1_valid_r) begin
        s2_sec_r    <= s1_tod_r[VP_TS_W-1:VP_TS_SEC_LSB];
        s2_ns_hi_r  <= s1_tod_r[VP_TS_SEC_LSB-1:VP_TS_NS_LSB+MAG_NS_W];
        s2_low_r    <= low_diff;
        s2_fnum_r   <= s1_fnum_r;
        s2_coarse_r <= s1_coarse_r;
        s2_step_r   <= s1_step_r;
        s2_link_r   <= s1_link_r;
      end

      // nanoseconds
      s3_valid_r <= s2_valid_r;
      if (s2_valid_r) begin
        s3_sec_r      <= s2_sec_r;
        s3_ns_r       <= {s2_ns_hi_r - s2_low_r[MAG_W], s2_low_r[MAG_W-1:VP_FRAC_W]};
        s3_frac_r     <= s2_low_r[VP_FRAC_W-1:0];
        s3_negative_r <= s2_low_r[MAG_W] && s2_ns_hi_r == {(VP_NS_W - MAG_NS_W) {1'b0}};
        s3_fnum_r     <= s2_fnum_r;
        s3_coarse_r   <= s2_coarse_r;
        s3_step_r     <= s2_step_r;
        s3_link_r     <= s2_link_r;
      end
    end
  end

  // normalize into the previous second
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      rx_ts_valid_o      <= 1'b0;
      rx_ts_fnum_o       <= {VP_FNUM_W{1'b0}};
      rx_ts_o            <= {VP_TS_W{1'b0}};
      rx_ts_coarse_o     <= 1'b0;
      rx_ts_step_epoch_o <= {VP_EPOCH_W{1'b0}};
      rx_ts_link_epoch_o <= {VP_EPOCH_W{1'b0}};
    end else begin
      rx_ts_valid_o <= active_i && s3_valid_r;
      if (active_i && s3_valid_r) begin
        rx_ts_fnum_o       <= s3_fnum_r;
        rx_ts_coarse_o     <= s3_coarse_r;
        rx_ts_step_epoch_o <= s3_step_r;
        rx_ts_link_epoch_o <= s3_link_r;
        if (s3_negative_r) begin
          rx_ts_o <= {s3_sec_r - 1'b1, s3_ns_r + VP_NS_PER_SEC, s3_frac_r};
        end else begin
          rx_ts_o <= {s3_sec_r, s3_ns_r, s3_frac_r};
        end
      end
    end
  end

endmodule
