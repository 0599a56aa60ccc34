module vp_servo_loop (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    input  wire        start_i,
    input  wire [39:0] prop_i,
    input  wire [39:0] integ_term_i,
    input  wire [39:0] integ_i,
    input  wire        lim_hi_i,
    input  wire        lim_lo_i,
    input  wire [15:0] nominal_i,
    output wire [39:0] integ_o,
    output wire [15:0] code_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = VP_INTEG_W + 2;
  localparam integer CODE_SUM_W = SUM_W - 16 + 1;
  localparam signed [VP_INTEG_W-1:0] INTEG_MAX = {1'b0, {(VP_INTEG_W - 1) {1'b1}}};
  localparam signed [VP_INTEG_W-1:0] INTEG_MIN = {1'b1, {(VP_INTEG_W - 1) {1'b0}}};

  reg                          stage1_r;
  reg                          stage2_r;
  reg signed  [VP_INTEG_W-1:0] prop_r;
  reg signed  [VP_INTEG_W-1:0] integ_r;
  reg signed  [     SUM_W-1:0] sum_r;
  reg         [  VP_DAC_W-1:0] code_r;

  wire                         hold_integ;
  wire signed [VP_INTEG_W-1:0] integ_term;
  wire signed [  VP_INTEG_W:0] integ_sum;
  wire signed [     SUM_W-1:0] rounded;
  wire signed [CODE_SUM_W-1:0] code_sum;

  // anti-windup and integrator saturation
  assign hold_integ = (!integ_term_i[VP_INTEG_W-1] && integ_term_i != {VP_INTEG_W{1'b0}} && lim_hi_i)
                   || (integ_term_i[VP_INTEG_W-1] && lim_lo_i);
  assign integ_term = hold_integ ? {VP_INTEG_W{1'b0}} : integ_term_i;
  assign integ_sum = $signed(
      {integ_i[VP_INTEG_W-1], integ_i}
  ) + $signed(
      {integ_term[VP_INTEG_W-1], integ_term}
  );

  // proportional plus integral, rounded to whole codes
  assign rounded = $signed(
      {{2{prop_r[VP_INTEG_W-1]}}, prop_r}
  ) + $signed(
      {{2{integ_r[VP_INTEG_W-1]}}, integ_r}
  ) + $signed(
      {{(SUM_W - 16) {1'b0}}, 1'b1, 15'd0}
  );
  assign code_sum = $signed(
      {1'b0, {(CODE_SUM_W - VP_DAC_W - 1) {1'b0}}, nominal_i}
  ) + $signed(
      {sum_r[SUM_W-1], sum_r[SUM_W-1:16]}
  );

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      stage1_r <= 1'b0;
      stage2_r <= 1'b0;
      prop_r   <= {VP_INTEG_W{1'b0}};
      integ_r  <= {VP_INTEG_W{1'b0}};
      sum_r    <= {SUM_W{1'b0}};
      code_r   <= {VP_DAC_W{1'b0}};
    end else begin
      stage1_r <= start_i;
      stage2_r <= stage1_r;
      if (start_i) begin
        prop_r <= prop_i;
        integ_r <= (integ_sum > $signed(
            {INTEG_MAX[VP_INTEG_W-1], INTEG_MAX}
        )) ? INTEG_MAX : (integ_sum < $signed(
            {INTEG_MIN[VP_INTEG_W-1], INTEG_MIN}
        )) ? INTEG_MIN : integ_sum[VP_INTEG_W-1:0];
      end
      if (stage1_r) begin
        sum_r <= rounded;
      end
      if (stage2_r) begin
        code_r <= code_sum[CODE_SUM_W-1] ? {VP_DAC_W{1'b0}} :
                  (code_sum[CODE_SUM_W-2:VP_DAC_W] != {(CODE_SUM_W - VP_DAC_W - 1) {1'b0}}) ?
                  {VP_DAC_W{1'b1}} : code_sum[VP_DAC_W-1:0];
      end
    end
  end

  assign integ_o = integ_r;
  assign code_o  = code_r;

endmodule
