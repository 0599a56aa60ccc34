module vp_gray_sync_checker #(
    parameter int WIDTH = 4
) (
    input logic             src_clk_i,
    input logic             src_rst_n_i,
    input logic             src_clear_i,
    input logic             src_event_i,
    input logic [WIDTH-1:0] src_gray_r,
    input logic [WIDTH-1:0] src_bin_r
);

  // one gray step per event, events at least two source cycles apart
  a_src_gray_step :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n_i) !$past(
      src_clear_i
  ) |-> $countones(
      src_gray_r ^ $past(src_gray_r)
  ) <= 1);

  a_event_spacing :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n_i) src_event_i |=> !src_event_i);

  a_gray_of_count :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n_i)
      src_gray_r == (src_bin_r ^ (src_bin_r >> 1)));

  a_clear_holds_zero :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n_i)
      src_clear_i |=> src_gray_r == '0);

endmodule

bind vp_gray_sync vp_gray_sync_checker #(
    .WIDTH(WIDTH)
) u_vp_gray_sync_checker (
    .src_clk_i  (src_clk_i),
    .src_rst_n_i(src_rst_n_i),
    .src_clear_i(src_clear_i),
    .src_event_i(src_event_i),
    .src_gray_r (src_gray_r),
    .src_bin_r  (src_bin_r)
);
