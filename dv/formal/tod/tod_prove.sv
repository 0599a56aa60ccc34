module tod_prove (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        cfg_role_master_i,
    input logic [31:0] cfg_trim_i,
    input logic [31:0] peer_trim_i,
    input logic        peer_trim_valid_i,
    input logic        cfg_pps_period_en_i,
    input logic [29:0] cfg_pps_period_i,
    input logic [31:0] cfg_pps_width_i,
    input logic        srv_step_req_i,
    input logic [47:0] srv_step_sec_i,
    input logic [47:0] srv_step_sub_i,
    input logic        sw_set_req_i,
    input logic [47:0] sw_set_sec_i,
    input logic [29:0] sw_set_ns_i,
    input logic        sw_step_req_i,
    input logic [47:0] sw_step_sec_i,
    input logic [47:0] sw_step_sub_i
);

  localparam logic [45:0] SUB_PER_SEC = 46'd65536000000000;
  localparam logic [29:0] NS_PER_SEC = 30'd1000000000;
  localparam logic signed [32:0] TRIM_MAX = 33'sd524287;
  localparam logic signed [32:0] TRIM_MIN = -33'sd524288;
  localparam logic [20:0] INC_NOMINAL = 21'd1048576;

  logic        srv_step_ack_o;
  logic [47:0] tod_sec_o;
  logic [29:0] tod_ns_o;
  logic [15:0] tod_frac_o;
  logic [ 7:0] tod_step_epoch_o;
  logic        tod_stepped_o;
  logic        tod_pps_evt_o;
  logic        pps_o;
  logic        ext_pps_valid_o;
  logic [93:0] ext_pps_ts_o;
  logic [24:0] ext10_pattern_o;
  logic        ext10_valid_o;

  vp_tod #(
      .VP_EXTREF_EN(0)
  ) u_dut (
      .clk_ref_i          (clk_ref_i),
      .rst_ref_n_i        (rst_ref_n_i),
      .cfg_role_master_i  (cfg_role_master_i),
      .cfg_trim_i         (cfg_trim_i),
      .peer_trim_i        (peer_trim_i),
      .peer_trim_valid_i  (peer_trim_valid_i),
      .cfg_pps_period_en_i(cfg_pps_period_en_i),
      .cfg_pps_period_i   (cfg_pps_period_i),
      .cfg_pps_width_i    (cfg_pps_width_i),
      .srv_step_req_i     (srv_step_req_i),
      .srv_step_sec_i     (srv_step_sec_i),
      .srv_step_sub_i     (srv_step_sub_i),
      .srv_step_ack_o     (srv_step_ack_o),
      .sw_set_req_i       (sw_set_req_i),
      .sw_set_sec_i       (sw_set_sec_i),
      .sw_set_ns_i        (sw_set_ns_i),
      .sw_step_req_i      (sw_step_req_i),
      .sw_step_sec_i      (sw_step_sec_i),
      .sw_step_sub_i      (sw_step_sub_i),
      .ext_pps_i          (1'b0),
      .ext_10m_i          (1'b0),
      .tod_sec_o          (tod_sec_o),
      .tod_ns_o           (tod_ns_o),
      .tod_frac_o         (tod_frac_o),
      .tod_step_epoch_o   (tod_step_epoch_o),
      .tod_stepped_o      (tod_stepped_o),
      .tod_pps_evt_o      (tod_pps_evt_o),
      .pps_o              (pps_o),
      .ext_pps_valid_o    (ext_pps_valid_o),
      .ext_pps_ts_o       (ext_pps_ts_o),
      .ext10_pattern_o    (ext10_pattern_o),
      .ext10_valid_o      (ext10_valid_o)
  );

  logic started = 1'b0;
  always_ff @(posedge clk_ref_i) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_ref_n_i);
  end

  // increment model: the trim passes two registers
  logic signed [32:0] trim_sum;
  logic signed [20:0] trim_clamped;
  logic signed [20:0] trim_model;
  logic        [20:0] inc_model;

  assign trim_sum = $signed(
      {cfg_trim_i[31], cfg_trim_i}
  ) + ((!cfg_role_master_i && peer_trim_valid_i) ? $signed(
      {peer_trim_i[31], peer_trim_i}
  ) : 33'sd0);
  assign trim_clamped = (trim_sum > TRIM_MAX) ? TRIM_MAX[20:0] :
      (trim_sum < TRIM_MIN) ? TRIM_MIN[20:0] : trim_sum[20:0];

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      trim_model <= '0;
      inc_model  <= INC_NOMINAL;
    end else begin
      trim_model <= trim_clamped;
      inc_model  <= INC_NOMINAL + trim_model;
    end
  end

  // waiting requests with their age in cycles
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
  logic               srv_new;

  function automatic logic signed [47:0] clamp_sub(input logic [47:0] sub);
    logic signed [47:0] value;
    value = $signed(sub);
    if (value > $signed({2'b00, SUB_PER_SEC - 46'd1})) return $signed({2'b00, SUB_PER_SEC - 46'd1});
    if (value < -$signed({2'b00, SUB_PER_SEC - 46'd1}))
      return -$signed({2'b00, SUB_PER_SEC - 46'd1});
    return value;
  endfunction

  // the oldest request goes first, and within one arrival cycle set, step, servo
  logic set_first;
  logic step_first;
  logic srv_first;
  assign set_first  = set_wait && (!step_wait || set_age >= step_age) &&
      (!srv_wait || set_age >= srv_age);
  assign step_first = step_wait && (!set_wait || step_age > set_age) &&
      (!srv_wait || step_age >= srv_age);
  assign srv_first  = srv_wait && (!set_wait || srv_age > set_age) &&
      (!step_wait || srv_age > step_age);

  assign srv_new = srv_step_req_i && !srv_wait && !srv_step_ack_o;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      set_wait  <= 1'b0;
      step_wait <= 1'b0;
      srv_wait  <= 1'b0;
      set_age   <= '0;
      step_age  <= '0;
      srv_age   <= '0;
      set_sec   <= '0;
      set_ns    <= '0;
      step_sec  <= '0;
      step_sub  <= '0;
      srv_sec   <= '0;
      srv_sub   <= '0;
    end else begin
      set_age  <= (set_age == 2'd3) ? set_age : set_age + 1'b1;
      step_age <= (step_age == 2'd3) ? step_age : step_age + 1'b1;
      srv_age  <= (srv_age == 2'd3) ? srv_age : srv_age + 1'b1;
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
      if (srv_new) begin
        srv_wait <= 1'b1;
        srv_age  <= '0;
        srv_sec  <= srv_step_sec_i;
        srv_sub  <= clamp_sub(srv_step_sub_i);
      end
    end
  end

  // expected time of the next cycle
  logic        [45:0] sub_now;
  logic        [47:0] add_sec;
  logic signed [47:0] add_sub;
  logic signed [49:0] total;
  logic        [47:0] next_sec;
  logic        [45:0] next_sub;
  logic        [47:0] set_sec_norm;
  logic        [29:0] set_ns_norm;

  assign sub_now = {tod_ns_o, tod_frac_o};
  assign add_sec = step_first ? step_sec : srv_first ? srv_sec : '0;
  assign add_sub = step_first ? step_sub : srv_first ? srv_sub : '0;
  assign total = $signed(
      {4'b0000, sub_now}
  ) + $signed(
      {29'd0, inc_model}
  ) + $signed(
      {{2{add_sub[47]}}, add_sub}
  );
  assign set_sec_norm = (set_ns >= NS_PER_SEC) ? set_sec + 48'd1 : set_sec;
  assign set_ns_norm = (set_ns >= NS_PER_SEC) ? set_ns - NS_PER_SEC : set_ns;

  always_comb begin
    if (total < 0) begin
      next_sec = tod_sec_o + add_sec - 48'd1;
      next_sub = total[45:0] + SUB_PER_SEC;
    end else if (total < $signed({4'b0000, SUB_PER_SEC})) begin
      next_sec = tod_sec_o + add_sec;
      next_sub = total[45:0];
    end else if (total < $signed({3'b000, SUB_PER_SEC, 1'b0})) begin
      next_sec = tod_sec_o + add_sec + 48'd1;
      next_sub = total[45:0] - SUB_PER_SEC;
    end else begin
      next_sec = tod_sec_o + add_sec + 48'd2;
      next_sub = total[45:0] - {SUB_PER_SEC[44:0], 1'b0};
    end
    if (set_first) begin
      next_sec = set_sec_norm;
      next_sub = {set_ns_norm, 16'd0};
    end
  end

  logic        expect_valid;
  logic [47:0] expect_sec;
  logic [45:0] expect_sub;
  logic        expect_step;
  logic        expect_ack;
  logic [ 7:0] expect_epoch;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      expect_valid <= 1'b0;
      expect_sec   <= '0;
      expect_sub   <= '0;
      expect_step  <= 1'b0;
      expect_ack   <= 1'b0;
      expect_epoch <= '0;
    end else begin
      expect_valid <= 1'b1;
      expect_sec   <= next_sec;
      expect_sub   <= next_sub;
      expect_step  <= set_first || step_first || srv_first;
      expect_ack   <= srv_first;
      expect_epoch <= expect_epoch + (set_first || step_first || srv_first);
    end
  end

  always_comb begin
    if (started && rst_ref_n_i) begin
      assert (tod_ns_o < NS_PER_SEC);
      assert (tod_step_epoch_o == expect_epoch);
      if (expect_valid) begin
        // the programmed increment, or exactly the commanded step or set
        assert (tod_sec_o == expect_sec);
        assert ({tod_ns_o, tod_frac_o} == expect_sub);
        assert (tod_stepped_o == expect_step);
        assert (srv_step_ack_o == expect_ack);
      end else begin
        assert (tod_sec_o == '0 && tod_ns_o == '0 && tod_frac_o == '0);
      end
      // a request shows within four cycles
      assert (!set_wait || set_age <= 2'd2);
      assert (!step_wait || step_age <= 2'd2);
      assert (!srv_wait || srv_age <= 2'd2);
    end
  end

`ifdef INDUCTION_HELPERS
  // state correspondence that lets k-induction close
  always_comb begin
    if (started && rst_ref_n_i) begin
      assert (u_dut.trim_r == trim_model);
      assert (u_dut.inc_r == inc_model);
      assert (u_dut.u_step.set_full_r == set_wait);
      assert (u_dut.u_step.step_full_r == step_wait);
      assert (u_dut.u_step.srv_full_r == srv_wait);
      assert (u_dut.u_step.srv_taken_r == (srv_wait || srv_step_ack_o));
      if (set_wait) begin
        assert ({u_dut.u_step.set_sec_r, u_dut.u_step.set_sub_r} ==
                {set_sec_norm, set_ns_norm, 16'd0});
      end
      if (step_wait) begin
        assert (u_dut.u_step.step_sub_r == (step_sub < 0 ? step_sub[45:0] + SUB_PER_SEC : step_sub[45:0]));
        assert (u_dut.u_step.step_sec_r == (step_sub < 0 ? step_sec - 48'd1 : step_sec));
        assert (u_dut.u_step.step_sec_up_r == (step_sub < 0 ? step_sec : step_sec + 48'd1));
      end
      if (srv_wait) begin
        assert (u_dut.u_step.srv_sub_r == (srv_sub < 0 ? srv_sub[45:0] + SUB_PER_SEC : srv_sub[45:0]));
        assert (u_dut.u_step.srv_sec_r == (srv_sub < 0 ? srv_sec - 48'd1 : srv_sec));
        assert (u_dut.u_step.srv_sec_up_r == (srv_sub < 0 ? srv_sec : srv_sec + 48'd1));
      end
      if (set_wait && step_wait) assert (u_dut.u_step.set_before_step_r == (set_age >= step_age));
      if (set_wait && srv_wait) assert (u_dut.u_step.set_before_srv_r == (set_age >= srv_age));
      if (step_wait && srv_wait) assert (u_dut.u_step.step_before_srv_r == (step_age >= srv_age));
      assert (u_dut.epoch_r == expect_epoch);
      assert (step_sub < $signed(
          {2'b00, SUB_PER_SEC}
      ) && step_sub > -$signed(
          {2'b00, SUB_PER_SEC}
      ));
      assert (srv_sub < $signed({2'b00, SUB_PER_SEC}) && srv_sub > -$signed({2'b00, SUB_PER_SEC}));
      assert (!expect_valid || expect_sub < SUB_PER_SEC);
    end
  end
`endif

  always_comb begin
    if (started && rst_ref_n_i) begin
      cover (expect_valid && expect_step && set_wait && step_wait && srv_wait);
      cover (expect_valid && tod_sec_o == 48'd1 && !expect_step);
    end
  end

endmodule
