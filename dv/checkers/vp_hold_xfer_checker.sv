module vp_hold_xfer_checker #(
    parameter int WIDTH = 8
) (
    input logic             both_rst_n,
    input logic             src_clk_i,
    input logic             src_rst_n,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic             busy,
    input logic [WIDTH-1:0] hold_r,
    input logic             req_r,
    input logic             dst_clk_i,
    input logic             dst_rst_n,
    input logic             dst_valid_o,
    input logic [WIDTH-1:0] dst_data_o,
    input logic             req_sync,
    input logic             ack_r
);

  // random initial state is only settled once time has advanced past zero, and the inner
  // reset synchronizers only clear on their first clock edge when their input starts low
  bit started = 1'b0;
  initial #1 started = 1'b1;

  // source side
  a_push_when_ready :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n || !both_rst_n || !started) src_valid_i |-> src_ready_o);

  a_not_ready_while_busy :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n || !both_rst_n || !started) busy |-> !src_ready_o);

  a_hold_stable :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n || !both_rst_n || !started)
      !(src_valid_i && src_ready_o) |=> $stable(hold_r) && $stable(req_r));

  a_push_toggles :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_n || !both_rst_n || !started)
      (src_valid_i && src_ready_o) |=> (req_r != $past(req_r)) && busy);

  // destination side
  a_valid_one_cycle :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n || !both_rst_n || !started) dst_valid_o |=> !dst_valid_o);

  a_data_only_with_valid :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n || !both_rst_n || !started)
      !dst_valid_o |-> $stable(dst_data_o));

  a_one_capture_per_request :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n || !both_rst_n || !started) dst_valid_o |-> (ack_r == req_sync));

endmodule

bind vp_hold_xfer vp_hold_xfer_checker #(
    .WIDTH(WIDTH)
) u_hold_xfer_checker (
    .both_rst_n (both_rst_n),
    .src_clk_i  (src_clk_i),
    .src_rst_n  (src_rst_n),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .busy       (busy),
    .hold_r     (hold_r),
    .req_r      (req_r),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_n  (dst_rst_n),
    .dst_valid_o(dst_valid_o),
    .dst_data_o (dst_data_o),
    .req_sync   (req_sync),
    .ack_r      (ack_r)
);
