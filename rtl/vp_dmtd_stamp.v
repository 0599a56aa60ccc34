module vp_dmtd_stamp #(
    parameter integer VP_DMTD_LOG2  = 14,
    parameter integer VP_STAMP_STEP = 156 << (14 - VP_DMTD_LOG2)
) (
    clk_i,
    rst_n_i,
    smp_valid_i,
    smp_ref_period_i,
    smp_ref_slip_i,
    smp_rx_ok_i,
    smp_rx_phase_i,
    smp_rx_period_i,
    smp_rx_slip_i,
    dmtd_up_i,
    avg_i,
    avg_valid_i,
    avg_epoch_i,
    loc_last_i,
    stamp_fine_o,
    stamp_sel_o,
    stamp_phase_o,
    stamp_epoch_o,
    stamp_calm_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG2 = VP_DMTD_LOG2;
  localparam integer AVG_W = VP_DMTD_LOG2 + VP_AVG_FRAC_W;
  localparam integer STAMP_W = AVG_W + 2;
  localparam integer SLOPE_W = VP_PER_W + 1;
  // 3N + 1 fits below 4N and 6(N + 1) below 8N
  localparam integer AGE_W = VP_DMTD_LOG2 + 2;
  localparam integer AGE_LIMIT = VP_STAMP_AGE_BEATS << LOG2;
  localparam [AGE_W-1:0] AGE_MAX = AGE_LIMIT[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_SAT = AGE_MAX + 1'b1;
  localparam integer CALM_W = VP_DMTD_LOG2 + 3;
  localparam integer CALM_LIMIT = VP_STAMP_CALM_BEATS * ((1 << LOG2) + 1);
  localparam [CALM_W-1:0] CALM_MAX = CALM_LIMIT[CALM_W-1:0];
  localparam integer COUNT_W = VP_STAMP_CALM_REC_W;
  localparam [COUNT_W-1:0] CALM_RECORDS = VP_STAMP_CALM_RECORDS[COUNT_W-1:0];
  localparam integer CODE_DIFF_W = VP_DAC_W + 1;
  localparam signed [CODE_DIFF_W-1:0] STEP_MAX = VP_STAMP_STEP[CODE_DIFF_W-1:0];
  localparam signed [SLOPE_W-1:0] SLOPE_MAX = {{(SLOPE_W - 1) {1'b0}}, 1'b1} << (LOG2 - VP_STAMP_SLOPE_SHIFT);
  localparam signed [AVG_W-1:0] DEV_MAX = {{(AVG_W - 1) {1'b0}}, 1'b1} << (LOG2 - VP_STAMP_DEV_SHIFT);

  input wire clk_i;
  input wire rst_n_i;
  input wire smp_valid_i;
  input wire [VP_PER_W-1:0] smp_ref_period_i;
  input wire smp_ref_slip_i;
  input wire smp_rx_ok_i;
  input wire [LOG2-1:0] smp_rx_phase_i;
  input wire [VP_PER_W-1:0] smp_rx_period_i;
  input wire smp_rx_slip_i;
  input wire dmtd_up_i;
  input wire [AVG_W-1:0] avg_i;
  input wire avg_valid_i;
  input wire [VP_EPOCH_W-1:0] avg_epoch_i;
  input wire [VP_DAC_W-1:0] loc_last_i;
  output wire stamp_fine_o;
  output wire [1:0] stamp_sel_o;
  output wire [STAMP_W-1:0] stamp_phase_o;
  output wire [VP_EPOCH_W-1:0] stamp_epoch_o;
  output wire stamp_calm_o;

  // newest record
  wire                   rec_take;
  wire                   rec_slip;
  wire                   rec_lost;
  wire [    SLOPE_W-1:0] slope;
  wire                   slope_ok;
  reg                    rec_usable_r;
  reg  [       LOG2-1:0] rec_phase_r;
  reg                    rec_slope_ok_r;
  reg  [      AGE_W-1:0] rec_age_r;
  reg  [   VP_DAC_W-1:0] rec_code_r;
  reg  [    COUNT_W-1:0] rec_calm_r;
  reg                    avg_valid_r;

  // local dac code against the newest record
  wire [CODE_DIFF_W-1:0] code_diff;
  wire                   code_ok;
  wire                   code_moved;
  reg                    code_moved_r;
  wire                   steady;
  reg  [     CALM_W-1:0] calm_count_r;
  reg                    calm_r;

  // rule and outputs
  wire [      AVG_W-1:0] dev;
  wire                   dev_ok;
  wire                   fine_d;
  wire [    STAMP_W-1:0] phase_d;
  reg                    fine_r;
  reg  [            1:0] sel_r;
  reg  [    STAMP_W-1:0] phase_r;
  reg  [ VP_EPOCH_W-1:0] epoch_r;

  // sample classes
  assign rec_take = smp_valid_i && smp_rx_ok_i && !smp_rx_slip_i && !smp_ref_slip_i;
  assign rec_slip = smp_valid_i && smp_rx_ok_i && (smp_rx_slip_i || smp_ref_slip_i);
  assign rec_lost = !dmtd_up_i || (avg_valid_r && !avg_valid_i);

  assign slope = {1'b0, smp_rx_period_i} - {1'b0, smp_ref_period_i};
  assign slope_ok = ($signed(slope) <= SLOPE_MAX) && ($signed(slope) >= -SLOPE_MAX);

  assign code_diff = {1'b0, loc_last_i} - {1'b0, rec_code_r};
  assign code_ok = ($signed(code_diff) <= STEP_MAX) && ($signed(code_diff) >= -STEP_MAX);

  // a load beyond the step counts until the next record, also after the code returns
  assign code_moved = code_moved_r || !code_ok;

  // a loss in the cycle of a sample leaves the record unusable
  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rec_usable_r   <= 1'b0;
      rec_phase_r    <= {LOG2{1'b0}};
      rec_slope_ok_r <= 1'b0;
      rec_age_r      <= AGE_SAT;
      rec_code_r     <= {VP_DAC_W{1'b0}};
      rec_calm_r     <= {COUNT_W{1'b0}};
      code_moved_r   <= 1'b0;
      avg_valid_r    <= 1'b0;
    end else begin
      avg_valid_r <= avg_valid_i;
      if (rec_lost) begin
        rec_usable_r <= 1'b0;
      end else if (rec_take) begin
        rec_usable_r <= 1'b1;
      end else if (rec_slip) begin
        rec_usable_r <= 1'b0;
      end
      if (rec_take) begin
        rec_phase_r    <= smp_rx_phase_i;
        rec_slope_ok_r <= slope_ok;
        rec_age_r      <= {AGE_W{1'b0}};
        rec_code_r     <= loc_last_i;
      end else if (rec_age_r != AGE_SAT) begin
        rec_age_r <= rec_age_r + 1'b1;
      end
      code_moved_r <= code_moved && !rec_take;
      if (rec_lost || rec_slip || (rec_take && code_moved)) begin
        rec_calm_r <= {COUNT_W{1'b0}};
      end else if (rec_take && rec_calm_r != CALM_RECORDS) begin
        rec_calm_r <= rec_calm_r + 1'b1;
      end
    end
  end

  // run of cycles with a steady local frequency
  assign steady = (rec_calm_r == CALM_RECORDS) && !code_moved;

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      calm_count_r <= {CALM_W{1'b0}};
      calm_r       <= 1'b0;
    end else begin
      if (!steady) begin
        calm_count_r <= {CALM_W{1'b0}};
      end else if (calm_count_r != CALM_MAX) begin
        calm_count_r <= calm_count_r + 1'b1;
      end
      calm_r <= steady && (calm_count_r >= CALM_MAX - 1'b1);
    end
  end

  // average unwrapped about the newest phase
  assign dev = avg_i - {rec_phase_r, {VP_AVG_FRAC_W{1'b0}}};
  assign dev_ok = ($signed(dev) <= DEV_MAX) && ($signed(dev) >= -DEV_MAX);
  assign phase_d = {2'b00, rec_phase_r, {VP_AVG_FRAC_W{1'b0}}} + {{2{dev[AVG_W-1]}}, dev};

  assign fine_d = avg_valid_i && rec_usable_r && (rec_age_r <= AGE_MAX) && rec_slope_ok_r && dev_ok &&
      steady;

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fine_r  <= 1'b0;
      sel_r   <= 2'b00;
      phase_r <= {STAMP_W{1'b0}};
      epoch_r <= {VP_EPOCH_W{1'b0}};
    end else begin
      fine_r  <= fine_d;
      sel_r   <= fine_d ? rec_phase_r[LOG2-1:LOG2-2] : 2'b00;
      phase_r <= fine_d ? phase_d : {STAMP_W{1'b0}};
      epoch_r <= fine_d ? avg_epoch_i : {VP_EPOCH_W{1'b0}};
    end
  end

  assign stamp_fine_o  = fine_r;
  assign stamp_sel_o   = sel_r;
  assign stamp_phase_o = phase_r;
  assign stamp_epoch_o = epoch_r;
  assign stamp_calm_o  = calm_r;

endmodule
