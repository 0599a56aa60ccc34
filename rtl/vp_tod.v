module vp_tod #(
    parameter integer VP_EXTREF_EN = 1
) (
    clk_ref_i,
    rst_ref_n_i,
    cfg_role_master_i,
    cfg_trim_i,
    peer_trim_i,
    peer_trim_valid_i,
    cfg_pps_period_en_i,
    cfg_pps_period_i,
    cfg_pps_width_i,
    srv_step_req_i,
    srv_step_sec_i,
    srv_step_sub_i,
    srv_step_ack_o,
    sw_set_req_i,
    sw_set_sec_i,
    sw_set_ns_i,
    sw_step_req_i,
    sw_step_sec_i,
    sw_step_sub_i,
    ext_pps_i,
    ext_10m_i,
    tod_sec_o,
    tod_ns_o,
    tod_frac_o,
    tod_step_epoch_o,
    tod_stepped_o,
    tod_pps_evt_o,
    pps_o,
    ext_pps_valid_o,
    ext_pps_ts_o,
    ext10_pattern_o,
    ext10_valid_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUB_W = VP_NS_W + VP_FRAC_W;
  localparam integer INC_W = 21;
  localparam integer TRIM_SUM_W = VP_TRIM_W + 1;
  localparam integer PPS_WIDTH_W = 32;
  localparam integer PATTERN_W = 25;
  localparam [SUB_W+1:0] SUB_PER_SEC = 48'd65536000000000;
  localparam [INC_W-1:0] INC_NOMINAL = 21'd1048576;
  localparam [TRIM_SUM_W-1:0] TRIM_MAX = 33'd524287;
  localparam [TRIM_SUM_W-1:0] TRIM_MIN = 33'h1_FFF8_0000;

  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire cfg_role_master_i;
  input wire [VP_TRIM_W-1:0] cfg_trim_i;
  input wire [VP_TRIM_W-1:0] peer_trim_i;
  input wire peer_trim_valid_i;
  input wire cfg_pps_period_en_i;
  input wire [VP_NS_W-1:0] cfg_pps_period_i;
  input wire [PPS_WIDTH_W-1:0] cfg_pps_width_i;
  input wire srv_step_req_i;
  input wire [VP_SEC_W-1:0] srv_step_sec_i;
  input wire [VP_SUB_W-1:0] srv_step_sub_i;
  output wire srv_step_ack_o;
  input wire sw_set_req_i;
  input wire [VP_SEC_W-1:0] sw_set_sec_i;
  input wire [VP_NS_W-1:0] sw_set_ns_i;
  input wire sw_step_req_i;
  input wire [VP_SEC_W-1:0] sw_step_sec_i;
  input wire [VP_SUB_W-1:0] sw_step_sub_i;
  input wire ext_pps_i;
  input wire ext_10m_i;
  output wire [VP_SEC_W-1:0] tod_sec_o;
  output wire [VP_NS_W-1:0] tod_ns_o;
  output wire [VP_FRAC_W-1:0] tod_frac_o;
  output wire [VP_EPOCH_W-1:0] tod_step_epoch_o;
  output wire tod_stepped_o;
  output wire tod_pps_evt_o;
  output wire pps_o;
  output wire ext_pps_valid_o;
  output wire [VP_TS_W-1:0] ext_pps_ts_o;
  output wire [PATTERN_W-1:0] ext10_pattern_o;
  output wire ext10_valid_o;

  reg  [   VP_SEC_W-1:0] sec_r;
  reg  [      SUB_W-1:0] sub_r;
  reg  [      INC_W-1:0] inc_r;
  reg  [ VP_EPOCH_W-1:0] epoch_r;
  reg                    stepped_r;
  reg                    second_r;

  reg                    due_valid_r;
  reg  [    VP_NS_W-1:0] due_ns_r;
  reg  [    VP_NS_W-1:0] period_r;
  reg                    pps_r;
  reg                    pps_evt_r;
  reg  [PPS_WIDTH_W-1:0] pps_count_r;

  wire                   apply;
  wire                   apply_set;
  wire [   VP_SEC_W-1:0] apply_sec;
  wire [   VP_SEC_W-1:0] apply_sec_up;
  wire [      SUB_W-1:0] apply_sub;

  wire [ TRIM_SUM_W-1:0] trim_sum;
  wire [      INC_W-1:0] trim_clamped;
  wire                   trim_high;
  wire                   trim_low;
  reg  [      INC_W-1:0] trim_r;
  wire [      INC_W-1:0] inc_d;

  wire [      SUB_W+1:0] sub_sum;
  wire [      SUB_W+1:0] sub_less_one;
  wire [      SUB_W+1:0] sub_less_two;
  wire                   carry_one;
  wire                   carry_two;
  wire [      SUB_W-1:0] sub_next;
  wire [   VP_SEC_W-1:0] sec_next;
  wire [   VP_SEC_W-1:0] sec_plus_zero;
  wire [   VP_SEC_W-1:0] sec_plus_one;
  wire [   VP_SEC_W-1:0] sec_plus_two;
  // bit 0 only carries one into the sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     VP_SEC_W:0] sec_sum_two;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                   second_cross;
  wire                   due_reached;
  wire                   pps_fire;
  wire [      VP_NS_W:0] due_ns_next;
  wire                   period_ok;
  wire [        SUB_W:0] threshold_keep;
  wire [        SUB_W:0] threshold_next;
  wire [        SUB_W:0] threshold_second;
  reg  [        SUB_W:0] threshold_r;

  vp_tod_step u_step (
      .clk_ref_i     (clk_ref_i),
      .rst_ref_n_i   (rst_ref_n_i),
      .srv_step_req_i(srv_step_req_i),
      .srv_step_sec_i(srv_step_sec_i),
      .srv_step_sub_i(srv_step_sub_i),
      .srv_step_ack_o(srv_step_ack_o),
      .sw_set_req_i  (sw_set_req_i),
      .sw_set_sec_i  (sw_set_sec_i),
      .sw_set_ns_i   (sw_set_ns_i),
      .sw_step_req_i (sw_step_req_i),
      .sw_step_sec_i (sw_step_sec_i),
      .sw_step_sub_i (sw_step_sub_i),
      .apply_o       (apply),
      .apply_set_o   (apply_set),
      .apply_sec_o   (apply_sec),
      .apply_sec_up_o(apply_sec_up),
      .apply_sub_o   (apply_sub)
  );

  // increment with clamped trim
  assign trim_sum = {cfg_trim_i[VP_TRIM_W-1], cfg_trim_i}
      + ((!cfg_role_master_i && peer_trim_valid_i)
         ? {peer_trim_i[VP_TRIM_W-1], peer_trim_i} : {TRIM_SUM_W{1'b0}});
  assign trim_high = !trim_sum[TRIM_SUM_W-1] && (trim_sum > TRIM_MAX);
  assign trim_low = trim_sum[TRIM_SUM_W-1] && (trim_sum < TRIM_MIN);
  assign trim_clamped = trim_high ? TRIM_MAX[INC_W-1:0]
      : trim_low ? TRIM_MIN[INC_W-1:0] : trim_sum[INC_W-1:0];

  // the trim takes an extra register so that the threshold below starts
  // from flops
  assign inc_d = INC_NOMINAL + trim_r;

  // running add
  // the step part is already normalized, so at most two seconds carry out
  assign sub_sum = {2'b00, sub_r} + {{(SUB_W + 2 - INC_W) {1'b0}}, inc_r} + {2'b00, apply_sub};
  assign sub_less_one = sub_sum - SUB_PER_SEC;
  assign sub_less_two = sub_sum - {SUB_PER_SEC[SUB_W:0], 1'b0};
  assign carry_two = !sub_less_two[SUB_W+1];
  assign carry_one = !sub_less_one[SUB_W+1];

  assign sec_plus_zero = sec_r + apply_sec;
  assign sec_plus_one = sec_r + apply_sec_up;
  assign sec_sum_two = {sec_r, 1'b1} + {apply_sec_up, 1'b1};
  assign sec_plus_two = sec_sum_two[VP_SEC_W:1];

  assign sub_next = carry_two ? sub_less_two[SUB_W-1:0]
      : carry_one ? sub_less_one[SUB_W-1:0] : sub_sum[SUB_W-1:0];

  // an and-or select keeps synthesis from merging the three seconds adders
  // into one behind the carry, which would put them in series with the
  // sub-second add
  assign sec_next = ({VP_SEC_W{carry_two}} & sec_plus_two)
      | ({VP_SEC_W{carry_one && !carry_two}} & sec_plus_one)
      | ({VP_SEC_W{!carry_one}} & sec_plus_zero);

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      sec_r     <= {VP_SEC_W{1'b0}};
      sub_r     <= {SUB_W{1'b0}};
      inc_r     <= INC_NOMINAL;
      trim_r    <= {INC_W{1'b0}};
      epoch_r   <= {VP_EPOCH_W{1'b0}};
      stepped_r <= 1'b0;
      second_r  <= 1'b0;
    end else begin
      trim_r    <= trim_clamped;
      inc_r     <= inc_d;
      stepped_r <= apply;
      second_r  <= second_cross;
      if (apply) begin
        epoch_r <= epoch_r + 1'b1;
      end
      if (apply_set) begin
        sec_r <= apply_sec;
        sub_r <= apply_sub;
      end else begin
        sec_r <= sec_next;
        sub_r <= sub_next;
      end
    end
  end

  // pps due instants
  assign second_cross = !apply && carry_one;
  assign due_reached = !apply && due_valid_r && ($signed({1'b0, sub_r}) >= $signed(threshold_r));
  assign pps_fire = second_cross || due_reached;
  assign due_ns_next = {1'b0, due_ns_r} + {1'b0, period_r};
  assign period_ok = (cfg_pps_period_i != {VP_NS_W{1'b0}}) && (cfg_pps_period_i < VP_NS_PER_SEC);

  // compare the count before the add with the due instant less the next
  // increment, which keeps the compare off the running adder
  assign threshold_keep = {1'b0, due_ns_r, {VP_FRAC_W{1'b0}}} - {{(SUB_W + 1 - INC_W) {1'b0}}, inc_d};
  assign threshold_next = {1'b0, due_ns_next[VP_NS_W-1:0], {VP_FRAC_W{1'b0}}}
      - {{(SUB_W + 1 - INC_W) {1'b0}}, inc_d};
  assign threshold_second = {1'b0, cfg_pps_period_i, {VP_FRAC_W{1'b0}}}
      - {{(SUB_W + 1 - INC_W) {1'b0}}, inc_d};

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      due_valid_r <= 1'b0;
      due_ns_r    <= {VP_NS_W{1'b0}};
      period_r    <= {VP_NS_W{1'b0}};
      threshold_r <= {(SUB_W + 1) {1'b0}};
    end else if (apply) begin
      due_valid_r <= 1'b0;
      threshold_r <= threshold_keep;
    end else if (second_cross) begin
      due_valid_r <= cfg_pps_period_en_i && period_ok;
      due_ns_r    <= cfg_pps_period_i;
      period_r    <= cfg_pps_period_i;
      threshold_r <= threshold_second;
    end else if (due_reached) begin
      due_valid_r <= (due_ns_next < {1'b0, VP_NS_PER_SEC});
      due_ns_r    <= due_ns_next[VP_NS_W-1:0];
      threshold_r <= threshold_next;
    end else begin
      threshold_r <= threshold_keep;
    end
  end

  // pulse width
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      pps_r       <= 1'b0;
      pps_evt_r   <= 1'b0;
      pps_count_r <= {PPS_WIDTH_W{1'b0}};
    end else begin
      pps_evt_r <= pps_fire;
      if (pps_fire) begin
        pps_r       <= (cfg_pps_width_i != {PPS_WIDTH_W{1'b0}});
        pps_count_r <= cfg_pps_width_i;
      end else if (pps_r) begin
        if (pps_count_r == {{(PPS_WIDTH_W - 1) {1'b0}}, 1'b1}) begin
          pps_r <= 1'b0;
        end else begin
          pps_count_r <= pps_count_r - 1'b1;
        end
      end
    end
  end

  generate
    if (VP_EXTREF_EN != 0) begin : g_ext
      vp_tod_ext u_ext (
          .clk_ref_i      (clk_ref_i),
          .rst_ref_n_i    (rst_ref_n_i),
          .ext_pps_i      (ext_pps_i),
          .ext_10m_i      (ext_10m_i),
          .tod_sec_i      (sec_r),
          .tod_sub_i      (sub_r),
          .second_i       (second_r),
          .stepped_i      (stepped_r),
          .ext_pps_valid_o(ext_pps_valid_o),
          .ext_pps_ts_o   (ext_pps_ts_o),
          .ext10_pattern_o(ext10_pattern_o),
          .ext10_valid_o  (ext10_valid_o)
      );
    end else begin : g_no_ext
      // the external inputs are left unconnected in this build
      wire unused_ext = ext_pps_i ^ ext_10m_i ^ second_r;
      assign ext_pps_valid_o = 1'b0;
      assign ext_pps_ts_o    = {VP_TS_W{1'b0}};
      assign ext10_pattern_o = {PATTERN_W{1'b0}};
      assign ext10_valid_o   = 1'b0;
    end
  endgenerate

  assign tod_sec_o = sec_r;
  assign tod_ns_o = sub_r[SUB_W-1:VP_FRAC_W];
  assign tod_frac_o = sub_r[VP_FRAC_W-1:0];
  assign tod_step_epoch_o = epoch_r;
  assign tod_stepped_o = stepped_r;
  assign tod_pps_evt_o = pps_evt_r;
  assign pps_o = pps_r;

endmodule
