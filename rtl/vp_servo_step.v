module vp_servo_step (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    input wire        start_i,
    input wire [63:0] offset_sub_i,
    input wire [47:0] offset_sec_i,
    input wire        offset_large_i,
    input wire [19:0] cycle_phase_i,
    input wire [31:0] threshold_i,

    output wire [47:0] step_sec_o,
    output wire [47:0] step_sub_o,
    output wire        step_zero_o,
    output wire        step_asks_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CYCLE_W = VP_CYCLE_SUB_W;
  localparam signed [VP_DIFF_W-1:0] HALF_CYCLE = 64'sd524288;
  localparam signed [VP_DIFF_W-1:0] ONE_SECOND = 64'sd65536000000000;

  // the low bits are dropped by the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [VP_DIFF_W-1:0] round_r;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [  CYCLE_W-1:0] phase_r;
  reg                         large_r;
  reg         [ VP_SEC_W-1:0] sec_in_r;
  reg signed  [VP_DIFF_W-1:0] whole_r;
  reg                         k_zero_r;
  reg signed  [VP_DIFF_W-1:0] step_r;
  reg signed  [ VP_SUB_W-1:0] sub_r;
  reg signed  [ VP_SEC_W-1:0] carry_r;
  reg signed  [ VP_SEC_W-1:0] sec_r;
  reg signed  [ VP_SUB_W-1:0] sub_out_r;
  reg                         zero_r;
  reg                         asks_r;
  reg                         k_zero_d1_r;
  reg                         k_zero_d2_r;

  wire signed [VP_DIFF_W-1:0] phase_wide;
  wire signed [ VP_SUB_W-1:0] sub_abs;
  wire signed [VP_DIFF_W-1:0] whole;

  assign phase_wide = {{(VP_DIFF_W - CYCLE_W) {phase_r[CYCLE_W-1]}}, phase_r};
  assign whole = {round_r[VP_DIFF_W-1:CYCLE_W], {CYCLE_W{1'b0}}};
  assign sub_abs = sub_out_r[VP_SUB_W-1] ? -sub_out_r : sub_out_r;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      round_r     <= {VP_DIFF_W{1'b0}};
      phase_r     <= {CYCLE_W{1'b0}};
      large_r     <= 1'b0;
      sec_in_r    <= {VP_SEC_W{1'b0}};
      whole_r     <= {VP_DIFF_W{1'b0}};
      k_zero_r    <= 1'b0;
      step_r      <= {VP_DIFF_W{1'b0}};
      sub_r       <= {VP_SUB_W{1'b0}};
      carry_r     <= {VP_SEC_W{1'b0}};
      sec_r       <= {VP_SEC_W{1'b0}};
      sub_out_r   <= {VP_SUB_W{1'b0}};
      zero_r      <= 1'b1;
      asks_r      <= 1'b0;
      k_zero_d1_r <= 1'b0;
      k_zero_d2_r <= 1'b0;
    end else begin
      // k rounded to whole cycles
      if (start_i) begin
        round_r <= $signed(
            offset_sub_i
        ) - {{(VP_DIFF_W - CYCLE_W) {cycle_phase_i[CYCLE_W-1]}}, cycle_phase_i} + HALF_CYCLE;
        phase_r <= cycle_phase_i;
        large_r <= offset_large_i;
        sec_in_r <= offset_sec_i;
      end

      whole_r     <= whole + phase_wide;
      k_zero_r    <= round_r[VP_DIFF_W-1:CYCLE_W] == {(VP_DIFF_W - CYCLE_W) {1'b0}};

      step_r      <= -whole_r;
      k_zero_d1_r <= k_zero_r;

      // keep the sub-second part below one second
      if (step_r >= ONE_SECOND) begin
        sub_r   <= step_r[VP_SUB_W-1:0] - ONE_SECOND[VP_SUB_W-1:0];
        carry_r <= {{(VP_SEC_W - 1) {1'b0}}, 1'b1};
      end else if (step_r <= -ONE_SECOND) begin
        sub_r   <= step_r[VP_SUB_W-1:0] + ONE_SECOND[VP_SUB_W-1:0];
        carry_r <= {VP_SEC_W{1'b1}};
      end else begin
        sub_r   <= step_r[VP_SUB_W-1:0];
        carry_r <= {VP_SEC_W{1'b0}};
      end
      k_zero_d2_r <= k_zero_d1_r;

      sec_r <= (large_r ? -$signed(sec_in_r) : {VP_SEC_W{1'b0}}) + carry_r;
      sub_out_r <= sub_r;

      zero_r <= sec_r == {VP_SEC_W{1'b0}} && sub_out_r == {VP_SUB_W{1'b0}};
      asks_r <= (sec_r != {VP_SEC_W{1'b0}} || sub_out_r != {VP_SUB_W{1'b0}})
             && (k_zero_d2_r || sec_r != {VP_SEC_W{1'b0}}
                 || sub_abs >= $signed(
          {{(VP_SUB_W - 32) {1'b0}}, threshold_i}
      ));
    end
  end

  assign step_sec_o  = sec_r;
  assign step_sub_o  = sub_out_r;
  assign step_zero_o = zero_r;
  assign step_asks_o = asks_r;

endmodule
