module vp_afifo_checker #(
    parameter int PTR_W = 5
) (
    input logic             wr_clk_i,
    input logic             wr_rst_n_i,
    input logic             wr_push,
    input logic             wr_full_o,
    input logic             wr_active,
    input logic [PTR_W-1:0] wr_bin_r,
    input logic [PTR_W-1:0] wr_gray_r,
    input logic             rd_clk_i,
    input logic             rd_rst_n_i,
    input logic             rd_pop,
    input logic             rd_empty,
    input logic             rd_active,
    input logic [PTR_W-1:0] rd_bin_r,
    input logic [PTR_W-1:0] rd_gray_r,
    input logic             rd_valid_o,
    input logic             rd_ready_i
);

  localparam logic [PTR_W-1:0] DEPTH = 1 << (PTR_W - 1);

  // never written full, never read empty
  a_no_write_full :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i) wr_push |-> !wr_full_o);

  a_no_read_empty :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i) rd_pop |-> !rd_empty);

  // one gray step per cycle while active
  a_wr_gray_step :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i) $past(
      wr_active
  ) |-> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1);

  a_rd_gray_step :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i) $past(
      rd_active
  ) |-> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1);

  // true occupancy, sampled across the domains in simulation only
  a_occupancy :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i || !rd_rst_n_i)
      wr_active && rd_active |-> PTR_W'(wr_bin_r - rd_bin_r) <= DEPTH);

  // head word waits while not taken
  a_head_hold :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i)
      rd_valid_o && !rd_ready_i ##1 rd_active |-> rd_valid_o);

endmodule

bind vp_afifo vp_afifo_checker #(
    .PTR_W(PTR_W)
) u_vp_afifo_checker (
    .wr_clk_i  (wr_clk_i),
    .wr_rst_n_i(wr_rst_n_i),
    .wr_push   (wr_push),
    .wr_full_o (wr_full_o),
    .wr_active (wr_active),
    .wr_bin_r  (wr_bin_r),
    .wr_gray_r (wr_gray_r),
    .rd_clk_i  (rd_clk_i),
    .rd_rst_n_i(rd_rst_n_i),
    .rd_pop    (rd_pop),
    .rd_empty  (rd_empty),
    .rd_active (rd_active),
    .rd_bin_r  (rd_bin_r),
    .rd_gray_r (rd_gray_r),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i)
);
