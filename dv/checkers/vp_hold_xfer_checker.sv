module vp_hold_xfer_checker #(
    parameter int WIDTH = 8
) (
    input logic             both_rst_n,
    input logic             src_clk_i,
    input logic             src_rst_n,
    input logic             src_valid_i,
    input logic [WIDTH-1:0] src_data_i,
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

  // Requests accepted and deliveries seen, with the data of each request by
  // its position. A delivery counts once its pulse is over.
  logic [      1:0] sent;
  logic [      1:0] delivered;
  logic [WIDTH-1:0] sent_data [0:1];
  logic [      1:0] open_count;
  logic [      1:0] waiting;
  assign open_count = sent - delivered;
  assign waiting    = open_count - dst_valid_o;

  always_ff @(posedge src_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      sent <= '0;
    end else if (src_valid_i && src_ready_o) begin
      sent               <= sent + 1'b1;
      sent_data[sent[0]] <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      delivered <= '0;
    end else if (dst_valid_o) begin
      delivered <= delivered + 1'b1;
    end
  end

  // one delivery per request, with the requested word held still meanwhile
  a_no_request_while_open :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n || !started)
      src_valid_i && src_ready_o |-> waiting == 2'd0);

  a_delivery_has_request :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n || !started)
      dst_valid_o |-> open_count != 2'd0 && waiting <= 2'd1);

  a_delivered_word :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n || !started)
      dst_valid_o |-> dst_data_o == sent_data[delivered[0]]);

  a_word_held_while_open :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n || !started)
      waiting != 2'd0 |-> hold_r == sent_data[!sent[0]]);

endmodule

bind vp_hold_xfer vp_hold_xfer_checker #(
    .WIDTH(WIDTH)
) u_hold_xfer_checker (
    .both_rst_n (both_rst_n),
    .src_clk_i  (src_clk_i),
    .src_rst_n  (src_rst_n),
    .src_valid_i(src_valid_i),
    .src_data_i (src_data_i),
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
