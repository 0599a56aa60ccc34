module tb_tod;

  localparam longint S = 64'd65536000000000;
  localparam longint NS_PER_SEC = 64'd1000000000;
  localparam longint HALF_PERIOD = 8000;
  localparam int HISTORY = 4096;

  typedef enum int {
    KIND_SET,
    KIND_STEP,
    KIND_SRV
  } kind_t;

  typedef struct {
    kind_t  kind;
    longint sec;
    longint sub;
  } request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic cfg_role_master = 1'b0;
  logic [31:0] cfg_trim = '0;
  logic [31:0] peer_trim = '0;
  logic peer_trim_valid = 1'b0;
  logic pps_period_en = 1'b0;
  logic [29:0] pps_period = '0;
  logic [31:0] pps_width = 32'd4;
  logic srv_req = 1'b0;
  logic [47:0] srv_sec = '0;
  logic [47:0] srv_sub = '0;
  logic sw_set = 1'b0;
  logic [47:0] sw_set_sec = '0;
  logic [29:0] sw_set_ns = '0;
  logic sw_step = 1'b0;
  logic [47:0] sw_step_sec = '0;
  logic [47:0] sw_step_sub = '0;
  logic ext_pps = 1'b0;
  logic ext_10m = 1'b0;

  logic srv_ack;
  logic [47:0] tod_sec;
  logic [29:0] tod_ns;
  logic [15:0] tod_frac;
  logic [7:0] epoch;
  logic stepped;
  logic pps_evt;
  logic pps;
  logic ext_pps_valid;
  logic [93:0] ext_pps_ts;
  logic [24:0] ext10_pattern;
  logic ext10_valid;

  logic srv_ack0;
  logic [47:0] tod_sec0;
  logic [29:0] tod_ns0;
  logic [15:0] tod_frac0;
  logic [7:0] epoch0;
  logic stepped0;
  logic pps_evt0;
  logic pps0;
  logic ext_pps_valid0;
  logic [93:0] ext_pps_ts0;
  logic [24:0] ext10_pattern0;
  logic ext10_valid0;

  always #(HALF_PERIOD * 1ps) clk = ~clk;

  vp_tod #(
      .VP_EXTREF_EN(1)
  ) dut (
      .clk_ref_i          (clk),
      .rst_ref_n_i        (rst_n),
      .cfg_role_master_i  (cfg_role_master),
      .cfg_trim_i         (cfg_trim),
      .peer_trim_i        (peer_trim),
      .peer_trim_valid_i  (peer_trim_valid),
      .cfg_pps_period_en_i(pps_period_en),
      .cfg_pps_period_i   (pps_period),
      .cfg_pps_width_i    (pps_width),
      .srv_step_req_i     (srv_req),
      .srv_step_sec_i     (srv_sec),
      .srv_step_sub_i     (srv_sub),
      .srv_step_ack_o     (srv_ack),
      .sw_set_req_i       (sw_set),
      .sw_set_sec_i       (sw_set_sec),
      .sw_set_ns_i        (sw_set_ns),
      .sw_step_req_i      (sw_step),
      .sw_step_sec_i      (sw_step_sec),
      .sw_step_sub_i      (sw_step_sub),
      .ext_pps_i          (ext_pps),
      .ext_10m_i          (ext_10m),
      .tod_sec_o          (tod_sec),
      .tod_ns_o           (tod_ns),
      .tod_frac_o         (tod_frac),
      .tod_step_epoch_o   (epoch),
      .tod_stepped_o      (stepped),
      .tod_pps_evt_o      (pps_evt),
      .pps_o              (pps),
      .ext_pps_valid_o    (ext_pps_valid),
      .ext_pps_ts_o       (ext_pps_ts),
      .ext10_pattern_o    (ext10_pattern),
      .ext10_valid_o      (ext10_valid)
  );

  vp_tod #(
      .VP_EXTREF_EN(0)
  ) dut_noext (
      .clk_ref_i          (clk),
      .rst_ref_n_i        (rst_n),
      .cfg_role_master_i  (cfg_role_master),
      .cfg_trim_i         (cfg_trim),
      .peer_trim_i        (peer_trim),
      .peer_trim_valid_i  (peer_trim_valid),
      .cfg_pps_period_en_i(pps_period_en),
      .cfg_pps_period_i   (pps_period),
      .cfg_pps_width_i    (pps_width),
      .srv_step_req_i     (srv_req),
      .srv_step_sec_i     (srv_sec),
      .srv_step_sub_i     (srv_sub),
      .srv_step_ack_o     (srv_ack0),
      .sw_set_req_i       (sw_set),
      .sw_set_sec_i       (sw_set_sec),
      .sw_set_ns_i        (sw_set_ns),
      .sw_step_req_i      (sw_step),
      .sw_step_sec_i      (sw_step_sec),
      .sw_step_sub_i      (sw_step_sub),
      .ext_pps_i          (ext_pps),
      .ext_10m_i          (ext_10m),
      .tod_sec_o          (tod_sec0),
      .tod_ns_o           (tod_ns0),
      .tod_frac_o         (tod_frac0),
      .tod_step_epoch_o   (epoch0),
      .tod_stepped_o      (stepped0),
      .tod_pps_evt_o      (pps_evt0),
      .pps_o              (pps0),
      .ext_pps_valid_o    (ext_pps_valid0),
      .ext_pps_ts_o       (ext_pps_ts0),
      .ext10_pattern_o    (ext10_pattern0),
      .ext10_valid_o      (ext10_valid0)
  );

  // model state, for the cycle now ending
  longint m_sec;
  longint m_sub;
  longint m_inc;
  longint m_inc_next;
  int unsigned m_epoch;
  bit m_stepped;
  bit m_ack;
  bit m_srv_taken;
  request_t m_queue[$];
  bit m_due_valid;
  longint m_due;
  longint m_period;
  bit m_pps;
  bit m_pps_evt;
  longint m_pps_count;
  bit model_on = 1'b0;

  // window model: next boundary, last sample cycle of the current window, and
  // the start cycles of windows whose pattern is still to come
  longint w_sec;
  longint w_ns;
  longint w_last;
  longint w_starts[$];
  longint w_step_cycle;
  longint w_step_ns;

  // bookkeeping
  longint cycle = 0;
  longint errors = 0;
  longint hist_sec[HISTORY];
  longint hist_sub[HISTORY];
  longint hist_time[HISTORY];
  longint pps_events = 0;
  longint steps_seen = 0;
  longint acks_seen = 0;
  longint patterns_seen = 0;
  longint pps_stamps_seen = 0;
  longint pps_stamps_borrowed = 0;
  longint last_window = -1;
  longint max_cycles = 2000000;
  longint ext_pps_expect_cycle = -1;
  longint windows_seen = 0;
  longint step_windows = 0;
  longint step_windows_second = 0;
  longint step_window_max_cycles = 0;
  longint level_phase_ps = 3300;
  bit ext10_check = 1'b1;

  function automatic longint sext48(logic [47:0] value);
    return longint'({{16{value[47]}}, value});
  endfunction

  function automatic longint clamp_trim(longint value);
    if (value > 524287) return 524287;
    if (value < -524288) return -524288;
    return value;
  endfunction

  function automatic longint mask48(longint value);
    return value & 64'h0000_FFFF_FFFF_FFFF;
  endfunction

  function automatic request_t norm_step(kind_t kind, logic [47:0] sec, logic [47:0] sub);
    request_t request;
    longint u;
    u = sext48(sub);
    if (u > S - 1) u = S - 1;
    if (u < -(S - 1)) u = -(S - 1);
    request.kind = kind;
    request.sec  = sext48(sec);
    request.sub  = u;
    return request;
  endfunction

  function automatic request_t norm_set(logic [47:0] sec, logic [29:0] ns);
    request_t request;
    longint sec_value;
    longint ns_value;
    sec_value = longint'(sec);
    ns_value  = longint'(ns);
    if (ns_value >= NS_PER_SEC) begin
      ns_value  -= NS_PER_SEC;
      sec_value += 1;
    end
    request.kind = KIND_SET;
    request.sec  = mask48(sec_value);
    request.sub  = ns_value * 65536;
    return request;
  endfunction

  function automatic void remove_kind(kind_t kind);
    for (int i = 0; i < m_queue.size(); i++) begin
      if (m_queue[i].kind == kind) begin
        m_queue.delete(i);
        return;
      end
    end
  endfunction

  // level of the external 10 MHz at a time in ps
  function automatic bit level_at(longint time_ps);
    longint phase;
    phase = (time_ps - level_phase_ps) % 100000;
    if (phase < 0) phase += 100000;
    return phase < 50000;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // next boundary after a step or set whose new time has ns in the second
  function automatic longint step_boundary_ns(longint ns);
    longint boundary;
    boundary = 400 * (ns / 400 + 2);
    if (boundary >= NS_PER_SEC) boundary = NS_PER_SEC;
    return boundary;
  endfunction

  // windows of the cycle now ending, whose time is m_sec.m_sub
  task automatic window_cycle();
    longint ns;
    longint sec_ahead;
    bit expect_valid;
    ns = m_sub >> 16;

    expect_valid = (w_starts.size() != 0 && w_starts[0] == cycle - 26);
    if (ext10_valid != expect_valid)
      fail($sformatf("pattern valid %0b expected %0b", ext10_valid, expect_valid));
    if (expect_valid) void'(w_starts.pop_front());

    if (m_stepped) begin
      // the window in progress is dropped, its pattern never shows
      while (w_starts.size() != 0 && w_starts[$] >= cycle - 25) void'(w_starts.pop_back());
      w_last = cycle;
      w_sec = m_sec;
      w_ns = step_boundary_ns(ns);
      if (w_ns == NS_PER_SEC) begin
        w_sec = mask48(m_sec + 1);
        w_ns  = 0;
      end
      if (!(w_ns > ns + 400 || (w_ns == 0 && ns >= 999_999_200)))
        fail($sformatf("boundary %0d ns after a step to %0d ns", w_ns, ns));
      w_step_cycle = cycle;
      w_step_ns = ns;
      return;
    end

    sec_ahead = sext48(m_sec - w_sec);
    if (sec_ahead > 0 || (sec_ahead == 0 && ns >= w_ns)) begin
      if (sec_ahead > 1 || (sec_ahead == 1 && ns >= 400))
        fail($sformatf("time %0d.%0d passed the boundary %0d.%0d", m_sec, ns, w_sec, w_ns));
      if (cycle > w_last) begin
        w_starts.push_back(cycle);
        w_last = cycle + 24;
        windows_seen++;
        if (w_step_cycle >= 0) begin
          step_windows++;
          if (w_ns == 0) step_windows_second++;
          if (cycle - w_step_cycle > step_window_max_cycles)
            step_window_max_cycles = cycle - w_step_cycle;
        end
      end
      w_step_cycle = -1;
      w_ns += 400;
      if (w_ns == NS_PER_SEC) begin
        w_sec = mask48(w_sec + 1);
        w_ns  = 0;
      end
    end
  endtask

  // compare, then advance the model by one cycle
  always @(posedge clk) begin
    if (rst_n && model_on) begin
      longint dut_sub;
      longint next_sec;
      longint next_sub;
      bit apply;
      request_t head;
      bit crossed;
      bit fire;
      bit ack_next;

      dut_sub = longint'({tod_ns, tod_frac});
      if (longint'(tod_sec) != m_sec || dut_sub != m_sub)
        fail($sformatf("time %0d.%0d expected %0d.%0d", tod_sec, dut_sub, m_sec, m_sub));
      if (stepped != m_stepped) fail($sformatf("stepped %0b expected %0b", stepped, m_stepped));
      if (srv_ack != m_ack) fail($sformatf("ack %0b expected %0b", srv_ack, m_ack));
      if (epoch != m_epoch[7:0]) fail($sformatf("epoch %0d expected %0d", epoch, m_epoch[7:0]));
      if (pps != m_pps) fail($sformatf("pps %0b expected %0b", pps, m_pps));
      if (pps_evt != m_pps_evt) fail($sformatf("pps event %0b expected %0b", pps_evt, m_pps_evt));

      // the build without external reference differs only in the ext outputs
      if ({tod_sec0, tod_ns0, tod_frac0, epoch0, stepped0, srv_ack0, pps0, pps_evt0} !=
          {tod_sec, tod_ns, tod_frac, epoch, stepped, srv_ack, pps, pps_evt})
        fail("instance without external reference differs");
      if (ext_pps_valid0 || ext10_valid0 || ext_pps_ts0 != '0 || ext10_pattern0 != '0)
        fail("external outputs not zero without external reference");

      pps_events += pps_evt;
      steps_seen += stepped;
      acks_seen += srv_ack;
      window_cycle();

      // apply the oldest waiting request
      apply = (m_queue.size() != 0);
      crossed = 1'b0;
      ack_next = 1'b0;
      if (apply) begin
        head = m_queue.pop_front();
        ack_next = (head.kind == KIND_SRV);
        if (head.kind == KIND_SET) begin
          next_sec = head.sec;
          next_sub = head.sub;
        end else begin
          next_sub = m_sub + m_inc + head.sub;
          next_sec = m_sec + head.sec;
          while (next_sub >= S) begin
            next_sub -= S;
            next_sec += 1;
          end
          while (next_sub < 0) begin
            next_sub += S;
            next_sec -= 1;
          end
          next_sec = mask48(next_sec);
        end
      end else begin
        next_sub = m_sub + m_inc;
        next_sec = m_sec;
        if (next_sub >= S) begin
          next_sub -= S;
          next_sec = mask48(next_sec + 1);
          crossed = 1'b1;
        end
      end

      // pps due instants
      fire = 1'b0;
      if (apply) begin
        m_due_valid = 1'b0;
      end else if (crossed) begin
        fire = 1'b1;
        m_period = longint'(pps_period);
        m_due = m_period;
        m_due_valid = pps_period_en && m_period != 0 && m_period < NS_PER_SEC;
      end else if (m_due_valid && (next_sub >> 16) >= m_due) begin
        fire = 1'b1;
        m_due += m_period;
        m_due_valid = (m_due < NS_PER_SEC);
      end
      if (fire) begin
        m_pps = (pps_width != 0);
        m_pps_count = longint'(pps_width) - 1;
      end else if (m_pps) begin
        if (m_pps_count == 0) m_pps = 1'b0;
        else m_pps_count--;
      end
      m_pps_evt = fire;

      // requests seen in this cycle wait from the next one
      if (sw_set) begin
        remove_kind(KIND_SET);
        m_queue.push_back(norm_set(sw_set_sec, sw_set_ns));
      end
      if (sw_step) begin
        remove_kind(KIND_STEP);
        m_queue.push_back(norm_step(KIND_STEP, sw_step_sec, sw_step_sub));
      end
      if (srv_req && !m_srv_taken) begin
        m_queue.push_back(norm_step(KIND_SRV, srv_sec, srv_sub));
        m_srv_taken = 1'b1;
      end else if (m_ack) begin
        m_srv_taken = 1'b0;
      end

      m_sec = next_sec;
      m_sub = next_sub;
      m_stepped = apply;
      m_ack = ack_next;
      if (apply) m_epoch++;
      m_inc = m_inc_next;
      m_inc_next = 1048576 + clamp_trim(longint'($signed(cfg_trim)) +
          ((!cfg_role_master && peer_trim_valid) ? longint'($signed(peer_trim)) : 0));
    end
  end

  // history of the time and edge of each cycle
  always @(posedge clk) begin
    if (rst_n) begin
      hist_sec[cycle % HISTORY]  <= longint'(tod_sec);
      hist_sub[cycle % HISTORY]  <= longint'({tod_ns, tod_frac});
      hist_time[cycle % HISTORY] <= $time - 2 * HALF_PERIOD;
      cycle <= cycle + 1;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // external pps stamp: T(d) - 32 ns, d the cycle in which the synchronized
  // edge is first seen
  always @(posedge clk) begin
    if (rst_n && ext_pps_valid) begin
      longint d;
      longint exp_sec;
      longint exp_sub;
      d = ext_pps_expect_cycle;
      if (d < 0 || cycle != d + 2) begin
        fail($sformatf("external pps stamp in cycle %0d, expected %0d", cycle, d + 2));
      end else begin
        exp_sec = hist_sec[d % HISTORY];
        exp_sub = hist_sub[d % HISTORY] - 32 * 65536;
        if (exp_sub < 0) begin
          exp_sub += S;
          exp_sec = mask48(exp_sec - 1);
          pps_stamps_borrowed++;
        end
        if (ext_pps_ts != {exp_sec[47:0], exp_sub[45:0]})
          fail($sformatf("external pps stamp %0h expected %0d.%0d", ext_pps_ts, exp_sec, exp_sub));
      end
      pps_stamps_seen++;
      ext_pps_expect_cycle = -1;
    end
  end

  // 10 MHz pattern: bit j is the level at the edge starting cycle s + j, and
  // cycle s is the first at or past a 400 ns boundary
  always @(posedge clk) begin
    if (rst_n && ext10_valid && ext10_check && cycle > 40) begin
      longint s;
      longint ns_now;
      longint ns_before;
      s = cycle - 26;
      for (int j = 0; j < 25; j++) begin
        if (ext10_pattern[j] != level_at(hist_time[(s+j)%HISTORY]))
          fail($sformatf("pattern bit %0d is %0b", j, ext10_pattern[j]));
      end
      ns_now = hist_sub[s % HISTORY] >> 16;
      ns_before = hist_sub[(s - 1) % HISTORY] >> 16;
      if (hist_sec[s%HISTORY] == hist_sec[(s-1)%HISTORY] && (ns_now / 400) == (ns_before / 400))
        fail($sformatf("window at cycle %0d does not start at a boundary", s));
      patterns_seen++;
      last_window = s;
    end
  end

  // external 10 MHz, edges at the phase plus multiples of 50 ns
  always begin
    longint now_ps;
    longint wait_ps;
    now_ps = $time;
    wait_ps = 50000 - ((now_ps - level_phase_ps) % 50000 + 50000) % 50000;
    #(wait_ps * 1ps);
    ext_10m = level_at($time);
  end

  // servo drops its request in the cycle after the acknowledge
  always @(posedge clk) begin
    if (srv_ack) begin
      @(negedge clk);
      srv_req <= 1'b0;
    end
  end

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_and_start();
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    m_sec = 0;
    m_sub = 0;
    m_inc = 1048576;
    m_inc_next = 1048576;
    m_epoch = 0;
    m_stepped = 0;
    m_ack = 0;
    m_srv_taken = 0;
    m_queue.delete();
    m_due_valid = 0;
    m_due = 0;
    m_period = 0;
    m_pps = 0;
    m_pps_evt = 0;
    m_pps_count = 0;
    w_sec = 0;
    w_ns = 0;
    w_last = -1;
    w_starts.delete();
    w_step_cycle = -1;
    w_step_ns = 0;
    model_on = 1'b1;
  endtask

  task automatic do_set(longint sec, longint ns);
    sw_set = 1'b1;
    sw_set_sec = sec[47:0];
    sw_set_ns = ns[29:0];
    cycles(1);
    sw_set = 1'b0;
  endtask

  task automatic do_step(longint sec, longint sub);
    sw_step = 1'b1;
    sw_step_sec = sec[47:0];
    sw_step_sub = sub[47:0];
    cycles(1);
    sw_step = 1'b0;
  endtask

  task automatic do_servo_step(longint sec, longint sub);
    srv_req = 1'b1;
    srv_sec = sec[47:0];
    srv_sub = sub[47:0];
    cycles(1);
    wait (!srv_req);
    cycles(1);
  endtask

  task automatic expect_count(string what, longint value, longint low, longint high);
    if (value < low || value > high) fail($sformatf("%s: %0d, expected %0d to %0d", what, value, low, high));
  endtask

  // tests
  task automatic test_trim();
    cfg_trim = 32'd300;
    cycles(50);
    cfg_trim = -32'sd7000;
    cycles(50);
    cfg_trim = 32'h7FFF_FFFF;
    cycles(10);
    cfg_trim = 32'h8000_0000;
    cycles(10);
    cfg_trim = 32'd12;
    peer_trim = -32'sd40;
    peer_trim_valid = 1'b1;
    cycles(20);
    cfg_role_master = 1'b1;
    cycles(20);
    cfg_role_master = 1'b0;
    peer_trim = 32'h7FFF_FFF0;
    cycles(10);
    peer_trim_valid = 1'b0;
    cycles(20);
    cfg_trim = '0;
    peer_trim = '0;
  endtask

  task automatic test_steps();
    do_set(1000, 999_999_990);
    cycles(3);
    do_step(0, 5 * 65536);
    cycles(5);
    do_step(0, -(20 * 65536) - 77);
    cycles(5);
    do_step(3, S - 1);
    cycles(5);
    do_step(-2, -(S - 1));
    cycles(5);
    do_servo_step(-1, 123456789);
    do_servo_step(0, -(500_000_000 * 65536));
    do_servo_step(7, 65535);
    do_step(0, 48'sh7FFF_FFFF_FFFF);
    cycles(5);
    do_step(0, 48'sh8000_0000_0000);
    cycles(5);
    do_set(5, 1_000_000_005);
    cycles(5);
    do_set(48'hFFFF_FFFF_FFFF, 999_999_999);
    cycles(5);
    do_set(20, 999_999_999);
    cycles(4);
    do_step(0, 65535);
    cycles(6);

    // the running add and the step both carry a second in one cycle
    do_set(30, 999_999_990);
    do_step(1, S - 1);
    cycles(4);
    do_set(31, 999_999_990);
    do_servo_step(0, S - 65536);
    cycles(4);
    do_set(32, 999_999_990);
    do_step(0, -1);
    cycles(4);
  endtask

  task automatic test_collide();
    // same cycle: set, software step, servo step, in that order
    do_set(50, 999_999_000);
    cycles(4);
    sw_set = 1'b1;
    sw_set_sec = 48'd60;
    sw_set_ns = 30'd999_999_980;
    sw_step = 1'b1;
    sw_step_sec = 48'd1;
    sw_step_sub = 48'd65536 * 3;
    srv_req = 1'b1;
    srv_sec = -48'sd1;
    srv_sub = 48'd65536 * 40;
    cycles(1);
    sw_set = 1'b0;
    sw_step = 1'b0;
    wait (!srv_req);
    cycles(4);

    // servo first, software a cycle later
    srv_req = 1'b1;
    srv_sec = 48'd2;
    srv_sub = -48'sd65536;
    cycles(1);
    sw_step = 1'b1;
    sw_step_sec = 48'd0;
    sw_step_sub = 48'd100;
    cycles(1);
    sw_step = 1'b0;
    wait (!srv_req);
    cycles(4);

    // software step and servo step together, then a set
    sw_step = 1'b1;
    sw_step_sec = -48'sd3;
    sw_step_sub = 48'd5;
    srv_req = 1'b1;
    srv_sec = 48'd0;
    srv_sub = 48'd65536 * 999_999_999;
    cycles(1);
    sw_step = 1'b0;
    sw_set = 1'b1;
    sw_set_sec = 48'd77;
    sw_set_ns = 30'd1;
    cycles(1);
    sw_set = 1'b0;
    wait (!srv_req);
    cycles(6);
  endtask

  task automatic test_pps_seconds();
    longint first_count;
    pps_width = 32'd3;
    pps_period_en = 1'b0;
    do_set(100, 999_999_000);
    first_count = pps_events;
    cycles(200);
    expect_count("whole second pulses", pps_events - first_count, 1, 1);
    pps_width = 32'd0;
    do_set(101, 999_999_500);
    cycles(100);
    pps_width = 32'd1;
    do_set(102, 999_999_600);
    cycles(100);
    expect_count("whole second pulses", pps_events - first_count, 3, 3);
  endtask

  task automatic test_pps_period();
    longint first_count;
    pps_width = 32'd5;
    pps_period_en = 1'b1;
    pps_period = 30'd1000;
    do_set(200, 999_999_900);
    cycles(20);
    first_count = pps_events;
    cycles(625);
    expect_count("period pulses over 10 us", pps_events - first_count, 10, 10);

    // a period that does not divide 10^9, and pulses longer than the period
    pps_period = 30'd333_333_334;
    pps_width = 32'd100;
    do_set(201, 333_333_300);
    cycles(10);
    pps_period = 30'd48;
    do_set(202, 999_999_800);
    cycles(300);
    pps_width = 32'd2;
    pps_period = 30'd0;
    do_set(203, 999_999_950);
    cycles(40);
    pps_period = 30'd1_000_000_000;
    do_set(204, 999_999_950);
    cycles(40);
    pps_period = 30'd16;
    do_set(205, 999_999_950);
    cycles(40);
    pps_period_en = 1'b0;
    cycles(10);
  endtask

  task automatic test_restart();
    longint first_count;
    pps_width = 32'd2;
    pps_period_en = 1'b1;
    pps_period = 30'd800;
    do_set(300, 999_999_900);
    cycles(200);

    // no period pulse after a step until the next whole second
    do_step(0, 65536 * 100);
    first_count = pps_events;
    cycles(200);
    expect_count("pulses after a step", pps_events - first_count, 0, 0);
    do_step(0, 65536 * (1_000_000_000 - 10_000));
    cycles(300);
    expect_count("pulses after the next second", pps_events - first_count, 1, 3);

    // a step in a pulse keeps its width
    pps_width = 32'd30;
    do_set(301, 999_999_980);
    cycles(4);
    do_servo_step(0, 65536 * 5000);
    cycles(40);
    pps_period_en = 1'b0;
  endtask

  // period pulses, then a set made inside a pulse. every time here sits on
  // the 16 ns grid, so each rise must show its due instant exactly.
  task automatic test_pps_set();
    longint rises[$];
    longint due;
    pps_width = 32'd100;
    pps_period = 30'd16_000;
    pps_period_en = 1'b1;
    cycles(2);
    do_set(7, 999_980_000);
    for (int c = 0; c < 5300; c++) begin
      @(negedge clk);
      if (pps_evt) rises.push_back(longint'(tod_sec) * NS_PER_SEC + longint'(tod_ns));
    end
    do_set(11, 999_991_008);
    for (int c = 0; c < 2700; c++) begin
      @(negedge clk);
      if (pps_evt) rises.push_back(longint'(tod_sec) * NS_PER_SEC + longint'(tod_ns));
    end
    pps_period_en = 1'b0;
    expect_count("rises", rises.size(), 8, 8);
    foreach (rises[i]) begin
      due = i < 5 ? 8 * NS_PER_SEC + 16_000 * i : 12 * NS_PER_SEC + 16_000 * (i - 5);
      if (rises[i] != due) fail($sformatf("rise %0d at %0d ns, due at %0d ns", i, rises[i], due));
    end
  endtask

  task automatic test_ext_pps();
    do_set(400, 999_999_000);
    for (int k = 0; k < 6; k++) begin
      cycles(30 + k);
      ext_pps_pulse(1000 + k * 2000);
    end
    expect_count("external pps stamps", pps_stamps_seen, 6, 6);
  endtask

  // external PPS pulse of ten cycles, rising delay_ps after a clock edge
  task automatic ext_pps_pulse(input int delay_ps);
    @(posedge clk);
    #(delay_ps * 1ps);
    ext_pps = 1'b1;
    // first flop samples at the next edge, the level is seen a cycle later
    ext_pps_expect_cycle = cycle + 2;
    cycles(10);
    ext_pps = 1'b0;
    cycles(10);
  endtask

  // edges seen less than 32 ns after a second starts, so that the stamp
  // borrows from the seconds
  task automatic test_ext_pps_borrow();
    for (int k = 0; k < 16; k++) begin
      do_set(600 + k, 999_999_840 + 2 * k);
      cycles(8 + k % 4);
      ext_pps_pulse(1000);
    end
    expect_count("external pps stamps", pps_stamps_seen, 16, 16);
    expect_count("stamps borrowing a second", pps_stamps_borrowed, 1, 16);
  endtask

  task automatic test_ext10(longint phase_ps);
    longint first_count;
    ext10_check = 1'b0;
    level_phase_ps = phase_ps;
    cycles(40);
    ext10_check = 1'b1;
    first_count = patterns_seen;
    do_set(500, 999_999_000);
    cycles(600);
    expect_count("10 MHz patterns", patterns_seen - first_count, 20, 40);
  endtask

  // window restart after sets and steps, at every trim extreme
  task automatic test_ext_step();
    longint first_windows;
    longint first_second;
    longint first_started;
    longint set_ns[] = '{123_456_789, 400_000_000, 399_999_999, 999_999_199, 999_999_200,
                         999_999_599, 999_999_600, 999_999_990, 0, 999_998_801};
    longint trims[] = '{0, 524287, -524288};
    first_windows = step_windows;
    first_second  = step_windows_second;

    foreach (trims[t]) begin
      cfg_trim = trims[t][31:0];
      cycles(4);
      foreach (set_ns[i]) begin
        do_set(600 + i, set_ns[i]);
        cycles(120);
      end

      // steps that land near the end of a second, forward and backward
      do_set(620, 999_990_000);
      cycles(5);
      do_step(0, 65536 * 9_500);
      cycles(120);
      do_set(621, 100);
      cycles(3);
      do_step(0, -65536 * 500);
      cycles(120);
      do_set(622, 999_999_000);
      cycles(3);
      do_step(1, 65536 * 700 + 12345);
      cycles(120);

      // a step inside a window, and steps one and two cycles apart
      do_set(630, 5_000);
      first_started = windows_seen;
      wait (windows_seen != first_started);
      cycles(10);
      do_step(0, 65536 * 1_234);
      cycles(120);
      do_set(631, 999_999_500);
      do_step(0, -65536 * 300_000);
      cycles(120);
      do_set(632, 333_333_333);
      cycles(1);
      do_step(0, 65536 * 666_666_000);
      cycles(120);

      // set, software step and servo step applied in three consecutive cycles
      sw_set = 1'b1;
      sw_set_sec = 48'd640;
      sw_set_ns = 30'd999_999_900;
      sw_step = 1'b1;
      sw_step_sec = 48'd0;
      sw_step_sub = 48'd65536 * 250;
      srv_req = 1'b1;
      srv_sec = 48'd0;
      srv_sub = -48'sd65536 * 700;
      cycles(1);
      sw_set  = 1'b0;
      sw_step = 1'b0;
      wait (!srv_req);
      cycles(120);
    end
    cfg_trim = '0;

    expect_count("windows after a step or set", step_windows - first_windows, 54, 54);
    expect_count("of them at the whole second", step_windows_second - first_second, 27, 27);
    $display("windows after steps: %0d, %0d at the whole second, at most %0d cycles after the step",
             step_windows - first_windows, step_windows_second - first_second,
             step_window_max_cycles);
  endtask

  // a ref reset clears the held stamp and pattern, and the next capture is
  // taken as usual
  task automatic test_ext_reset();
    longint first_count;
    first_count = pps_stamps_seen;
    do_set(700, 999_999_000);
    cycles(30);
    ext_pps_pulse(1000);
    cycles(30);
    expect_count("external pps stamps before the reset", pps_stamps_seen - first_count, 1, 1);
    if (ext_pps_ts == '0) fail("external pps stamp zero before the reset");
    reset_and_start();
    for (int c = 0; c < 20; c++) begin
      if (ext_pps_ts != '0) fail($sformatf("external pps stamp %0h after reset", ext_pps_ts));
      if (ext10_pattern != '0) fail($sformatf("10 MHz pattern %0h after reset", ext10_pattern));
      cycles(1);
    end
    ext_pps_pulse(3000);
    expect_count("external pps stamps after the reset", pps_stamps_seen - first_count, 2, 2);
  endtask

  task automatic test_random(int count);
    for (int i = 0; i < count; i++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 10) begin
        cfg_trim = $urandom_range(0, 2000) - 1000;
      end else if (choice < 14) begin
        peer_trim = $urandom_range(0, 200) - 100;
        peer_trim_valid = $urandom_range(0, 1);
        cfg_role_master = $urandom_range(0, 1);
      end else if (choice < 20) begin
        do_step($urandom_range(0, 4) - 2, {$urandom, $urandom} % (2 * S) - S);
      end else if (choice < 26) begin
        fork
          do_servo_step($urandom_range(0, 2) - 1, {$urandom, $urandom} % (2 * S) - S);
          begin
            cycles($urandom_range(0, 3));
            if ($urandom_range(0, 1)) do_step(0, $urandom_range(0, 100000) - 50000);
            else do_set($urandom_range(0, 1000), 1_000_000_000 - $urandom_range(1, 5000));
          end
        join
      end else if (choice < 30) begin
        do_set($urandom_range(0, 1000), 1_000_000_000 - $urandom_range(1, 5000));
      end else if (choice < 34) begin
        pps_period_en = $urandom_range(0, 1);
        pps_period = 30'd400 * $urandom_range(1, 5);
        pps_width = $urandom_range(0, 40);
      end else begin
        cycles($urandom_range(1, 60));
      end
    end
  endtask

  // Software repeats its commands every two cycles while a set, a software step
  // and a servo step wait, so the second step replaces a waiting one and is
  // applied in its place.
  task automatic test_replace();
    longint steps_before;
    do_set(80, 0);
    cycles(4);
    steps_before = steps_seen;
    sw_set = 1'b1;
    sw_set_sec = 48'd90;
    sw_set_ns = 30'd100;
    sw_step = 1'b1;
    sw_step_sec = 48'd0;
    sw_step_sub = 48'd65536 * 10;
    cycles(1);
    sw_set = 1'b0;
    sw_step = 1'b0;
    srv_req = 1'b1;
    srv_sec = 48'd0;
    srv_sub = 48'd65536 * 20;
    cycles(1);
    sw_set = 1'b1;
    sw_set_sec = 48'd91;
    sw_set_ns = 30'd200;
    sw_step = 1'b1;
    sw_step_sub = 48'd65536 * 30;
    cycles(1);
    sw_set = 1'b0;
    sw_step = 1'b0;
    cycles(1);
    sw_step = 1'b1;
    sw_step_sub = 48'd65536 * 40;
    cycles(1);
    sw_step = 1'b0;
    wait (!srv_req);
    cycles(10);
    expect_count("steps and sets applied", steps_seen - steps_before, 5, 5);
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles(2);
    reset_and_start();
    cycles(5);

    if (test == "trim" || test == "all") test_trim();
    if (test == "steps" || test == "all") test_steps();
    if (test == "collide" || test == "all") test_collide();
    if (test == "pps" || test == "all") test_pps_seconds();
    if (test == "period" || test == "all") test_pps_period();
    if (test == "restart" || test == "all") test_restart();
    if (test == "pps_set" || test == "all") test_pps_set();
    if (test == "ext" || test == "all") begin
      test_ext_pps();
      test_ext10(3300);
      test_ext10(27100);
      test_ext10(51900);
      test_ext10(88700);
    end
    if (test == "ext_step" || test == "all") test_ext_step();
    if (test == "ext_borrow" || test == "all") test_ext_pps_borrow();
    if (test == "ext_reset" || test == "all") test_ext_reset();
    if (test == "random" || test == "all") test_random(3000);
    if (test == "replace" || test == "all") test_replace();
    if (test == "reset") begin
      do_set(9, 999_999_990);
      cycles(3);
      do_step(1, 77);
      reset_and_start();
      do_step(0, 65536 * 12);
      cycles(20);
    end

    cycles(10);
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS tod %s: %0d cycles, %0d steps, %0d pps events, %0d patterns, %0d stamps, %0d windows",
             test, cycle, steps_seen, pps_events, patterns_seen, pps_stamps_seen, windows_seen);
    $finish;
  end

endmodule
