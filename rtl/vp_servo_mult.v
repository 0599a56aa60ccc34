module vp_servo_mult (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    input  wire        start_i,
    input  wire [31:0] error_i,
    input  wire [21:0] gain_i,
    output wire        done_o,
    output wire [39:0] product_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ERR_W = 32;
  localparam integer PROD_W = ERR_W + VP_GAIN_MANT_W + 1;
  localparam integer SCALED_W = PROD_W + 16;
  localparam integer COUNT_W = 5;
  localparam integer UNITY_SHIFT = 16;
  localparam integer LAST_BIT = VP_GAIN_MANT_W - 1;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_RUN = 2'd1;
  localparam [STATE_W-1:0] ST_SCALE = 2'd2;
  localparam [STATE_W-1:0] ST_SAT = 2'd3;

  reg         [        STATE_W-1:0] state_r;
  reg         [        COUNT_W-1:0] count_r;
  reg signed  [         PROD_W-1:0] mcand_r;
  reg         [ VP_GAIN_MANT_W-1:0] mplier_r;
  reg         [VP_GAIN_SHIFT_W-1:0] shift_r;
  reg signed  [         PROD_W-1:0] acc_r;
  reg signed  [       SCALED_W-1:0] scaled_r;
  reg signed  [     VP_INTEG_W-1:0] product_r;
  reg                               done_r;

  wire signed [       SCALED_W-1:0] acc_wide;
  wire signed [       SCALED_W-1:0] left;
  wire signed [       SCALED_W-1:0] round;
  wire signed [       SCALED_W-1:0] right;
  wire        [VP_GAIN_SHIFT_W-1:0] left_amount;
  wire        [VP_GAIN_SHIFT_W-1:0] right_amount;
  wire                              sat_hi;
  wire                              sat_lo;

  localparam signed [VP_INTEG_W-1:0] INTEG_MAX = {1'b0, {(VP_INTEG_W - 1) {1'b1}}};
  localparam signed [VP_INTEG_W-1:0] INTEG_MIN = {1'b1, {(VP_INTEG_W - 1) {1'b0}}};

  // gain shift with rounding, then saturation to the integrator width
  assign acc_wide = {{(SCALED_W - PROD_W) {acc_r[PROD_W-1]}}, acc_r};
  assign left_amount = UNITY_SHIFT[VP_GAIN_SHIFT_W-1:0] - shift_r;
  assign right_amount = shift_r - UNITY_SHIFT[VP_GAIN_SHIFT_W-1:0];
  assign left = acc_wide <<< left_amount;
  assign round = (shift_r > UNITY_SHIFT[VP_GAIN_SHIFT_W-1:0]) ?
      ({{(SCALED_W - 1) {1'b0}}, 1'b1} <<< (right_amount - 1'b1)) : {SCALED_W{1'b0}};
  assign right = (acc_wide + round) >>> right_amount;

  assign sat_hi = !scaled_r[SCALED_W-1] && (scaled_r[SCALED_W-2:VP_INTEG_W-1] != {(SCALED_W - VP_INTEG_W) {1'b0}});
  assign sat_lo = scaled_r[SCALED_W-1] && (scaled_r[SCALED_W-2:VP_INTEG_W-1] != {(SCALED_W - VP_INTEG_W) {1'b1}});

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      state_r   <= ST_IDLE;
      count_r   <= {COUNT_W{1'b0}};
      mcand_r   <= {PROD_W{1'b0}};
      mplier_r  <= {VP_GAIN_MANT_W{1'b0}};
      shift_r   <= {VP_GAIN_SHIFT_W{1'b0}};
      acc_r     <= {PROD_W{1'b0}};
      scaled_r  <= {SCALED_W{1'b0}};
      product_r <= {VP_INTEG_W{1'b0}};
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (start_i) begin
            state_r  <= ST_RUN;
            count_r  <= {COUNT_W{1'b0}};
            mcand_r  <= {{(PROD_W - ERR_W) {error_i[ERR_W-1]}}, error_i};
            mplier_r <= gain_i[VP_GAIN_MANT_W-1:0];
            shift_r  <= gain_i[VP_GAIN_W-1:VP_GAIN_MANT_W];
            acc_r    <= {PROD_W{1'b0}};
          end
        end

        // one mantissa bit per cycle
        ST_RUN: begin
          if (mplier_r[0]) begin
            acc_r <= acc_r + mcand_r;
          end
          mcand_r  <= mcand_r <<< 1;
          mplier_r <= mplier_r >> 1;
          count_r  <= count_r + 1'b1;
          if (count_r == LAST_BIT[COUNT_W-1:0]) begin
            state_r <= ST_SCALE;
          end
        end

        ST_SCALE: begin
          scaled_r <= (shift_r > UNITY_SHIFT[VP_GAIN_SHIFT_W-1:0]) ? right : left;
          state_r  <= ST_SAT;
        end

        default: begin
          product_r <= sat_hi ? INTEG_MAX : sat_lo ? INTEG_MIN : scaled_r[VP_INTEG_W-1:0];
          done_r    <= 1'b1;
          state_r   <= ST_IDLE;
        end
      endcase
    end
  end

  assign done_o    = done_r;
  assign product_o = product_r;

endmodule
