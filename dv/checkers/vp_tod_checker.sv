module vp_tod_checker (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        cfg_role_master_i,
    input logic [31:0] cfg_trim_i,
    input logic [31:0] peer_trim_i,
    input logic        peer_trim_valid_i,
    input logic        srv_step_req_i,
    input logic [47:0] srv_step_sec_i,
    input logic [47:0] srv_step_sub_i,
    input logic        srv_step_ack_o,
    input logic        sw_set_req_i,
    input logic [47:0] sw_set_sec_i,
    input logic [29:0] sw_set_ns_i,
    input logic        sw_step_req_i,
    input logic [47:0] sw_step_sec_i,
    input logic [47:0] sw_step_sub_i,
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

  // Reference model of the time: the increment from the trim two registers
  // back, and the waiting requests applied oldest first (set, software step,
  // servo step within one arrival cycle).
  localparam logic [45:0] SUB_S = 46'd65536000000000;
  localparam logic signed [32:0] TRIM_MAX = 33'sd524287;
  localparam logic signed [32:0] TRIM_MIN = -33'sd524288;
  localparam logic [20:0] INC_NOMINAL = 21'd1048576;

  logic signed [32:0] trim_sum;
  logic signed [20:0] trim_clamped;
  logic signed [20:0] trim_model;
  logic        [20:0] inc_model;

  assign trim_sum = $signed({cfg_trim_i[31], cfg_trim_i}) +
      ((!cfg_role_master_i && peer_trim_valid_i) ? $signed({peer_trim_i[31], peer_trim_i}) : 33'sd0);
  assign trim_clamped = (trim_sum > TRIM_MAX) ? TRIM_MAX[20:0] :
      (trim_sum < TRIM_MIN) ? TRIM_MIN[20:0] : trim_sum[20:0];

  function automatic logic signed [47:0] clamp_sub(input logic [47:0] sub);
    logic signed [47:0] value;
    value = $signed(sub);
    if (value > $signed({2'b00, SUB_S - 46'd1})) return $signed({2'b00, SUB_S - 46'd1});
    if (value < -$signed({2'b00, SUB_S - 46'd1})) return -$signed({2'b00, SUB_S - 46'd1});
    return value;
  endfunction

  logic               set_wait;
  logic               step_wait;
  logic               srv_wait;
  logic        [ 1:0] set_age;
  logic        [ 1:0] step_age;
  logic        [ 1:0] srv_age;
  logic        [47:0] set_sec;
  logic        [29:0] set_ns;
  logic        [47:0] step_sec;
  logic signed [47:0] step_sub;
  logic        [47:0] srv_sec;
  logic signed [47:0] srv_sub;
  logic               set_first;
  logic               step_first;
  logic               srv_first;
  logic               srv_take;

  assign set_first  = set_wait && (!step_wait || set_age >= step_age) &&
      (!srv_wait || set_age >= srv_age);
  assign step_first = step_wait && (!set_wait || step_age > set_age) &&
      (!srv_wait || step_age >= srv_age);
  assign srv_first  = srv_wait && (!set_wait || srv_age > set_age) &&
      (!step_wait || srv_age > step_age);
  assign srv_take   = srv_step_req_i && !srv_wait && !srv_step_ack_o;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      trim_model <= '0;
      inc_model  <= INC_NOMINAL;
      set_wait   <= 1'b0;
      step_wait  <= 1'b0;
      srv_wait   <= 1'b0;
      set_age    <= '0;
      step_age   <= '0;
      srv_age    <= '0;
    end else begin
      trim_model <= trim_clamped;
      inc_model  <= INC_NOMINAL + trim_model;
      set_age    <= (set_age == 2'd3) ? set_age : set_age + 1'b1;
      step_age   <= (step_age == 2'd3) ? step_age : step_age + 1'b1;
      srv_age    <= (srv_age == 2'd3) ? srv_age : srv_age + 1'b1;
      if (set_first) set_wait <= 1'b0;
      if (step_first) step_wait <= 1'b0;
      if (srv_first) srv_wait <= 1'b0;
      if (sw_set_req_i) begin
        set_wait <= 1'b1;
        set_age  <= '0;
        set_sec  <= sw_set_sec_i;
        set_ns   <= sw_set_ns_i;
      end
      if (sw_step_req_i) begin
        step_wait <= 1'b1;
        step_age  <= '0;
        step_sec  <= sw_step_sec_i;
        step_sub  <= clamp_sub(sw_step_sub_i);
      end
      if (srv_take) begin
        srv_wait <= 1'b1;
        srv_age  <= '0;
        srv_sec  <= srv_step_sec_i;
        srv_sub  <= clamp_sub(srv_step_sub_i);
      end
    end
  end

  logic        [45:0] sub_now;
  logic        [47:0] add_sec;
  logic signed [47:0] add_sub;
  logic signed [49:0] total;
  logic        [47:0] next_sec;
  logic        [45:0] next_sub;

  assign sub_now = {tod_ns_o, tod_frac_o};
  assign add_sec = step_first ? step_sec : srv_first ? srv_sec : '0;
  assign add_sub = step_first ? step_sub : srv_first ? srv_sub : '0;
  assign total = $signed({4'b0000, sub_now}) + $signed({29'd0, inc_model}) +
      $signed({{2{add_sub[47]}}, add_sub});

  always_comb begin
    if (total < 0) begin
      next_sec = tod_sec_o + add_sec - 48'd1;
      next_sub = total[45:0] + SUB_S;
    end else if (total < $signed({4'b0000, SUB_S})) begin
      next_sec = tod_sec_o + add_sec;
      next_sub = total[45:0];
    end else if (total < $signed({3'b000, SUB_S, 1'b0})) begin
      next_sec = tod_sec_o + add_sec + 48'd1;
      next_sub = total[45:0] - SUB_S;
    end else begin
      next_sec = tod_sec_o + add_sec + 48'd2;
      next_sub = total[45:0] - {SUB_S[44:0], 1'b0};
    end
    if (set_first) begin
      next_sec = (set_ns >= NS_PER_SEC) ? set_sec + 48'd1 : set_sec;
      next_sub = {(set_ns >= NS_PER_SEC) ? set_ns - NS_PER_SEC : set_ns, 16'd0};
    end
  end

  logic        expect_valid;
  logic [47:0] expect_sec;
  logic [45:0] expect_sub;
  logic        expect_step;
  logic        expect_ack;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      expect_valid <= 1'b0;
      expect_step  <= 1'b0;
      expect_ack   <= 1'b0;
    end else begin
      expect_valid <= 1'b1;
      expect_sec   <= next_sec;
      expect_sub   <= next_sub;
      expect_step  <= set_first || step_first || srv_first;
      expect_ack   <= srv_first;
    end
  end

  // the programmed increment every cycle, or exactly the commanded step or set
  model_time :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      expect_valid |-> tod_sec_o == expect_sec && {tod_ns_o, tod_frac_o} == expect_sub);

  model_increment :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) inc_r == inc_model);

  model_step_shown :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      expect_valid |-> tod_stepped_o == expect_step && srv_step_ack_o == expect_ack);

  model_request_waits :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      (!set_wait || set_age <= 2'd2) && (!step_wait || step_age <= 2'd2) &&
      (!srv_wait || srv_age <= 2'd2));

endmodule

bind vp_tod vp_tod_checker u_tod_checker (
    .clk_ref_i        (clk_ref_i),
    .rst_ref_n_i      (rst_ref_n_i),
    .cfg_role_master_i(cfg_role_master_i),
    .cfg_trim_i       (cfg_trim_i),
    .peer_trim_i      (peer_trim_i),
    .peer_trim_valid_i(peer_trim_valid_i),
    .srv_step_req_i   (srv_step_req_i),
    .srv_step_sec_i   (srv_step_sec_i),
    .srv_step_sub_i   (srv_step_sub_i),
    .srv_step_ack_o   (srv_step_ack_o),
    .sw_set_req_i     (sw_set_req_i),
    .sw_set_sec_i     (sw_set_sec_i),
    .sw_set_ns_i      (sw_set_ns_i),
    .sw_step_req_i    (sw_step_req_i),
    .sw_step_sec_i    (sw_step_sec_i),
    .sw_step_sub_i    (sw_step_sub_i),
    .tod_sec_o        (tod_sec_o),
    .tod_ns_o         (tod_ns_o),
    .tod_frac_o       (tod_frac_o),
    .tod_step_epoch_o (tod_step_epoch_o),
    .tod_stepped_o    (tod_stepped_o),
    .inc_r            (inc_r)
);
