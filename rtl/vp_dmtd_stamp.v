module vp_dmtd_stamp #(
    parameter integer VP_DMTD_LOG2 = 14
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
    stamp_fine_o,
    stamp_sel_o,
    stamp_phase_o,
    stamp_epoch_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG2 = VP_DMTD_LOG2;
  localparam integer AVG_W = VP_DMTD_LOG2 + VP_AVG_FRAC_W;
  localparam integer STAMP_W = AVG_W + 2;
  localparam integer SLOPE_W = VP_PER_W + 1;
  localparam integer AGE_W = VP_DMTD_LOG2 + VP_STAMP_AGE_SHIFT + 1;
  localparam [AGE_W-1:0] AGE_MAX = {{(AGE_W - 1) {1'b0}}, 1'b1} << (LOG2 + VP_STAMP_AGE_SHIFT);
  localparam [AGE_W-1:0] AGE_ONES = {AGE_W{1'b1}};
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
  output wire stamp_fine_o;
  output wire [1:0] stamp_sel_o;
  output wire [STAMP_W-1:0] stamp_phase_o;
  output wire [VP_EPOCH_W-1:0] stamp_epoch_o;

  // newest record
  wire                  rec_take;
  wire                  rec_slip;
  wire                  rec_lost;
  wire [   SLOPE_W-1:0] slope;
  wire                  slope_ok;
  reg                   rec_usable_r;
  reg  [      LOG2-1:0] rec_phase_r;
  reg                   rec_slope_ok_r;
  reg  [     AGE_W-1:0] rec_age_r;
  reg                   avg_valid_r;

  // rule and outputs
  wire [     AVG_W-1:0] dev;
  wire                  dev_ok;
  wire                  fine_d;
  wire [   STAMP_W-1:0] phase_d;
  reg                   fine_r;
  reg  [           1:0] sel_r;
  reg  [   STAMP_W-1:0] phase_r;
  reg  [VP_EPOCH_W-1:0] epoch_r;

  // sample classes
  assign rec_take = smp_valid_i && smp_rx_ok_i && !smp_rx_slip_i && !smp_ref_slip_i;
  assign rec_slip = smp_valid_i && smp_rx_ok_i && (smp_rx_slip_i || smp_ref_slip_i);
  assign rec_lost = !dmtd_up_i || (avg_valid_r && !avg_valid_i);

  assign slope = {1'b0, smp_rx_period_i} - {1'b0, smp_ref_period_i};
  assign slope_ok = ($signed(slope) <= SLOPE_MAX) && ($signed(slope) >= -SLOPE_MAX);

  // a loss in the cycle of a sample leaves the record unusable
  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rec_usable_r   <= 1'b0;
      rec_phase_r    <= {LOG2{1'b0}};
      rec_slope_ok_r <= 1'b0;
      rec_age_r      <= AGE_ONES;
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
      end else if (rec_age_r != AGE_ONES) begin
        rec_age_r <= rec_age_r + 1'b1;
      end
    end
  end

  // average unwrapped about the newest phase
  assign dev = avg_i - {rec_phase_r, {VP_AVG_FRAC_W{1'b0}}};
  assign dev_ok = ($signed(dev) <= DEV_MAX) && ($signed(dev) >= -DEV_MAX);
  assign phase_d = {2'b00, rec_phase_r, {VP_AVG_FRAC_W{1'b0}}} + {{2{dev[AVG_W-1]}}, dev};

  assign fine_d = avg_valid_i && rec_usable_r && (rec_age_r <= AGE_MAX) && rec_slope_ok_r && dev_ok;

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

endmodule
