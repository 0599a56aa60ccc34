// receive framing: sfd lanes, end status, fifo full, rx reset in a frame
module vp_mac_rx_cover (
    input logic       clk_rx_i,
    input logic       rst_rx_n_i,
    input logic       sfd_event_o,
    input logic       sfd_lane_o,
    input logic       in_frame_r,
    input logic       fifo_full_i,
    input logic       wr_en_o,
    input logic       wr_eof_o,
    input logic [2:0] wr_status_o
);

  `include "vp_defs.vh"

  default clocking cb @(posedge clk_rx_i);
  endclocking

  wire frame_end = rst_rx_n_i && wr_en_o && wr_eof_o;

  c_sfd_lane0 : cover property (rst_rx_n_i && sfd_event_o && !sfd_lane_o);
  c_sfd_lane1 : cover property (rst_rx_n_i && sfd_event_o && sfd_lane_o);
  c_end_good : cover property (frame_end && wr_status_o == VP_RXST_GOOD);
  c_end_fcs : cover property (frame_end && wr_status_o == VP_RXST_FCS);
  c_end_phy : cover property (frame_end && wr_status_o == VP_RXST_PHY);
  c_end_runt : cover property (frame_end && wr_status_o == VP_RXST_RUNT);
  c_end_giant : cover property (frame_end && wr_status_o == VP_RXST_GIANT);
  c_end_overflow : cover property (frame_end && wr_status_o == VP_RXST_OVERFLOW);
  c_fifo_full : cover property (rst_rx_n_i && fifo_full_i);

  // the frame flag before the reset edge, held through the first reset cycle
  logic frame_seen;
  always_ff @(posedge clk_rx_i) frame_seen <= rst_rx_n_i && in_frame_r;
  c_rx_reset_in_frame : cover property (!rst_rx_n_i && frame_seen);

  // twelve octets of gap and eight of preamble make ten words from end to sfd
  logic [3:0] since_end;
  always_ff @(posedge clk_rx_i or negedge rst_rx_n_i) begin
    if (!rst_rx_n_i) since_end <= 4'hF;
    else if (in_frame_r) since_end <= 4'd0;
    else if (since_end != 4'hF) since_end <= since_end + 4'd1;
  end
  c_rx_minimum_gap : cover property (rst_rx_n_i && sfd_event_o && since_end <= 4'd11);

endmodule

// transmit: frames at the minimum gap, a stamp carried into the next second
module vp_mac_tx_cover (
    input logic       clk_ref_i,
    input logic       rst_ref_n_i,
    input logic       start,
    input logic [2:0] gap_r,
    input logic       last_word_d,
    input logic       t1_valid_r,
    input logic       t1_carry
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  // a frame that starts in the first cycle its gap allows
  logic gap_last;
  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) gap_last <= 1'b0;
    else gap_last <= gap_r == 3'd1 && !last_word_d;
  end

  c_tx_minimum_gap : cover property (start && gap_last);
  c_tx_stamp_next_second : cover property (t1_valid_r && t1_carry);

endmodule

// receive stamps: capture edge, coarse and fine, borrow into the previous second
module vp_mac_stamp_cover (
    input logic clk_ref_i,
    input logic rst_ref_n_i,
    input logic active_i,
    input logic event_now,
    input logic fine,
    input logic use_fall,
    input logic rx_ts_valid_o,
    input logic rx_ts_coarse_o,
    input logic s3_valid_r,
    input logic s3_negative_r
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  c_capture_rise : cover property (event_now && fine && !use_fall);
  c_capture_fall : cover property (event_now && use_fall);
  c_stamp_fine : cover property (rx_ts_valid_o && !rx_ts_coarse_o);
  c_stamp_coarse : cover property (rx_ts_valid_o && rx_ts_coarse_o);
  c_rx_stamp_previous_second : cover property (active_i && s3_valid_r && s3_negative_r);

endmodule

bind vp_mac_rx vp_mac_rx_cover u_rx_cover (
    .clk_rx_i   (clk_rx_i),
    .rst_rx_n_i (rst_rx_n_i),
    .sfd_event_o(sfd_event_o),
    .sfd_lane_o (sfd_lane_o),
    .in_frame_r (in_frame_r),
    .fifo_full_i(fifo_full_i),
    .wr_en_o    (wr_en_o),
    .wr_eof_o   (wr_eof_o),
    .wr_status_o(wr_status_o)
);

bind vp_mac_tx vp_mac_tx_cover u_tx_cover (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .start      (start),
    .gap_r      (gap_r),
    .last_word_d(last_word_d),
    .t1_valid_r (t1_valid_r),
    .t1_carry   (t1_carry)
);

bind vp_mac_stamp vp_mac_stamp_cover u_stamp_cover (
    .clk_ref_i    (clk_ref_i),
    .rst_ref_n_i  (rst_ref_n_i),
    .active_i     (active_i),
    .event_now    (event_now),
    .fine         (fine),
    .use_fall     (use_fall),
    .rx_ts_valid_o(rx_ts_valid_o),
    .rx_ts_coarse_o(rx_ts_coarse_o),
    .s3_valid_r   (s3_valid_r),
    .s3_negative_r(s3_negative_r)
);
