// median sizes, outliers, alpha writes, bit slides, offsets and setpoints
module vp_cal_cover #(
    parameter integer LOG2 = 14
) (
    input logic            clk_ref_i,
    input logic            rst_ref_n_i,
    input logic            accept,
    input logic      [3:0] size_odd,
    input logic      [3:0] state_r,
    input logic            cfg_alpha_wr_i,
    input logic            slide_moved,
    input logic      [4:0] rec_peer_slide_i,
    input logic            cal_valid_o,
    input logic            cal_reject_o,
    input logic            cal_offset_large_o,
    input logic            cal_setpoint_upd_o,
    input logic [LOG2-1:0] cal_setpoint_o
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  c_median_1 : cover property (accept && size_odd == 4'd1);
  c_median_3 : cover property (accept && size_odd == 4'd3);
  c_median_5 : cover property (accept && size_odd == 4'd5);
  c_median_7 : cover property (accept && size_odd == 4'd7);
  c_median_9 : cover property (accept && size_odd == 4'd9);
  c_median_11 : cover property (accept && size_odd == 4'd11);
  c_median_13 : cover property (accept && size_odd == 4'd13);
  c_median_15 : cover property (accept && size_odd == 4'd15);

  c_outlier : cover property (cal_reject_o);
  c_alpha_write_in_record : cover property (cfg_alpha_wr_i && (accept || state_r != 4'd0));
  c_large_offset : cover property (cal_valid_o && cal_offset_large_o);

  // own bit slide stale against the setpoint, as after a relock
  c_own_slide_recompute : cover property (state_r == 4'd0 && slide_moved);

  // the master's bit slide changes between two records
  logic       peer_seen;
  logic [4:0] peer_slide;
  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      peer_seen  <= 1'b0;
      peer_slide <= '0;
    end else if (accept) begin
      peer_seen  <= 1'b1;
      peer_slide <= rec_peer_slide_i;
    end
  end
  c_peer_slide_change : cover property (accept && peer_seen && rec_peer_slide_i != peer_slide);

  // setpoints in the first and last quarter of the cycle, either side of 16 ns
  wire [1:0] quarter = cal_setpoint_o[LOG2-1:LOG2-2];
  c_setpoint_below_wrap : cover property (cal_setpoint_upd_o && quarter == 2'b11);
  c_setpoint_above_wrap : cover property (cal_setpoint_upd_o && quarter == 2'b00);

endmodule

bind vp_cal vp_cal_cover #(
    .LOG2(LOG2)
) u_cal_cover (
    .clk_ref_i         (clk_ref_i),
    .rst_ref_n_i       (rst_ref_n_i),
    .accept            (accept),
    .size_odd          (size_odd),
    .state_r           (state_r),
    .cfg_alpha_wr_i    (cfg_alpha_wr_i),
    .slide_moved       (slide_moved),
    .rec_peer_slide_i  (rec_peer_slide_i),
    .cal_valid_o       (cal_valid_o),
    .cal_reject_o      (cal_reject_o),
    .cal_offset_large_o(cal_offset_large_o),
    .cal_setpoint_upd_o(cal_setpoint_upd_o),
    .cal_setpoint_o    (cal_setpoint_o)
);
