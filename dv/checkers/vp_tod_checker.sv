module vp_tod_checker (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        srv_step_req_i,
    input logic        srv_step_ack_o,
    input logic        sw_set_req_i,
    input logic        sw_step_req_i,
    input logic [47:0] tod_sec_o,
    input logic [29:0] tod_ns_o,
    input logic [15:0] tod_frac_o,
    input logic [ 7:0] tod_step_epoch_o,
    input logic        tod_stepped_o,
    input logic [20:0] inc_r
);

  localparam logic [29:0] NS_PER_SEC = 30'd1000000000;
  localparam logic [127:0] SUB_PER_SEC = 128'd65536000000000;

  logic [127:0] linear;
  logic [127:0] linear_past;
  logic [127:0] advance;
  logic        srv_open_r;
  logic        srv_new;

  assign linear = {80'd0, tod_sec_o} * SUB_PER_SEC + {82'd0, tod_ns_o, tod_frac_o};

  // the seconds wrap modulo 2^48, which is not a step back
  always_ff @(posedge clk_ref_i) begin
    linear_past <= linear;
  end
  assign advance = (linear >= linear_past) ? linear - linear_past
      : linear + (SUB_PER_SEC << 48) - linear_past;

  // a servo request counts once, from its first cycle to its acknowledge
  assign srv_new = srv_step_req_i && !srv_open_r;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      srv_open_r <= 1'b0;
    end else if (srv_step_ack_o) begin
      srv_open_r <= 1'b0;
    end else if (srv_new) begin
      srv_open_r <= 1'b1;
    end
  end

  ns_below_second :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) tod_ns_o < NS_PER_SEC);

  // never backward, and by exactly the increment unless a step shows
  advance_by_increment :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      !tod_stepped_o && $past(rst_ref_n_i) |-> advance == {107'd0, $past(inc_r)});

  never_backward :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      !tod_stepped_o && $past(rst_ref_n_i) |-> advance != 0 && advance < (128'd1 << 21));

  servo_step_within_four :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      srv_new |-> ##[2:4] srv_step_ack_o);

  servo_holds_request :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      srv_open_r && !srv_step_ack_o |-> srv_step_req_i);

  set_within_four :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      sw_set_req_i |-> ##[2:4] tod_stepped_o);

  step_within_four :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      sw_step_req_i |-> ##[2:4] tod_stepped_o);

  ack_with_step :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      srv_step_ack_o |-> tod_stepped_o && srv_open_r);

  epoch_counts_steps :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      $past(rst_ref_n_i) |->
      tod_step_epoch_o == $past(tod_step_epoch_o) + (tod_stepped_o ? 8'd1 : 8'd0));

endmodule

bind vp_tod vp_tod_checker u_tod_checker (
    .clk_ref_i       (clk_ref_i),
    .rst_ref_n_i     (rst_ref_n_i),
    .srv_step_req_i  (srv_step_req_i),
    .srv_step_ack_o  (srv_step_ack_o),
    .sw_set_req_i    (sw_set_req_i),
    .sw_step_req_i   (sw_step_req_i),
    .tod_sec_o       (tod_sec_o),
    .tod_ns_o        (tod_ns_o),
    .tod_frac_o      (tod_frac_o),
    .tod_step_epoch_o(tod_step_epoch_o),
    .tod_stepped_o   (tod_stepped_o),
    .inc_r           (inc_r)
);
