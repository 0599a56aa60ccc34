// link-down and helper-unlock clearing of the receive average
module vp_dmtd_cover (
    input logic clk_dmtd_i,
    input logic rst_dmtd_n_i,
    input logic cfg_up,
    input logic link_r,
    input logic link_d,
    input logic locked_r,
    input logic locked_d,
    input logic rx_valid
);

  default clocking cb @(posedge clk_dmtd_i);
  endclocking
  default disable iff (!rst_dmtd_n_i);

  c_link_down_clear : cover property (cfg_up && rx_valid && link_r && !link_d);
  c_helper_unlock_clear : cover property (cfg_up && rx_valid && locked_r && !locked_d);

endmodule

// slips on a missing and on a doubled edge
module vp_dmtd_pair_cover (
    input logic        clk_i,
    input logic        rst_n_i,
    input logic        emit_r,
    input logic        missing,
    input logic        edge_slip,
    input logic [23:0] pair_period_r,
    input logic [26:0] expect_lo_r,
    input logic [26:0] expect_hi_r
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_n_i);

  c_slip_missing_edge : cover property (emit_r && missing);
  c_slip_doubled_edge : cover property (edge_slip && {3'b000, pair_period_r} < expect_lo_r);
  c_slip_long_period : cover property (edge_slip && {3'b000, pair_period_r} > expect_hi_r);

endmodule

// averaging blocks whose samples lie on both sides of the phase wrap
module vp_dmtd_avg_cover #(
    parameter integer PHASE_W = 14
) (
    input logic               clk_i,
    input logic               rst_n_i,
    input logic               clear_i,
    input logic               in_valid_i,
    input logic [PHASE_W-1:0] in_phase_i,
    input logic [PHASE_W-1:0] first_r,
    input logic               block_start
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_n_i);

  wire [1:0] sample_quarter = in_phase_i[PHASE_W-1:PHASE_W-2];
  wire [1:0] first_quarter = first_r[PHASE_W-1:PHASE_W-2];
  wire       in_block = !clear_i && in_valid_i && !block_start;

  c_phase_wrap_up : cover property (in_block && first_quarter == 2'b11 && sample_quarter == 2'b00);
  c_phase_wrap_down : cover property (
      in_block && first_quarter == 2'b00 && sample_quarter == 2'b11);

endmodule

bind vp_dmtd vp_dmtd_cover u_dmtd_cover (
    .clk_dmtd_i  (clk_dmtd_i),
    .rst_dmtd_n_i(rst_dmtd_n_i),
    .cfg_up      (cfg_up),
    .link_r      (link_r),
    .link_d      (link_d),
    .locked_r    (locked_r),
    .locked_d    (locked_d),
    .rx_valid    (rx_valid)
);

bind vp_dmtd_pair vp_dmtd_pair_cover u_pair_cover (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .emit_r       (emit_r),
    .missing      (missing),
    .edge_slip    (edge_slip),
    .pair_period_r(pair_period_r),
    .expect_lo_r  (expect_lo_r),
    .expect_hi_r  (expect_hi_r)
);

bind vp_dmtd_avg vp_dmtd_avg_cover #(
    .PHASE_W(PHASE_W)
) u_avg_cover (
    .clk_i      (clk_i),
    .rst_n_i    (rst_n_i),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_phase_i (in_phase_i),
    .first_r    (first_r),
    .block_start(block_start)
);
