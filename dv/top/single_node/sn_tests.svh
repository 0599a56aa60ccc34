  // bring-up

  // the reset input falls after time zero so that every asynchronous reset sees an edge
  task automatic power_on();
    #1;
    rst_por_n = 1'b0;
    plain_por_n = 1'b0;
    plain_hold_n = 1'b0;
    #(RELEASE_PS - $time);
    rst_por_n = 1'b1;
    repeat (4) @(posedge clk_rx);
    rx_sync <= 1'b1;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk_ref);
  endtask

  // link up, helper locked and a valid rx phase average, so stamps are fine
  task automatic wait_fine(input int limit = 100_000);
    int i;
    for (i = 0; i < limit; i++) begin
      @(posedge clk_ref);
      if (u_top.link_up && u_top.srv_hlp_locked && u_top.rx_avg_valid) break;
    end
    if (i == limit)
      $fatal(1, "no fine stamps after %0d cycles: link %0d helper locked %0d average valid %0d",
             limit, u_top.link_up, u_top.srv_hlp_locked, u_top.rx_avg_valid);
  endtask

  task automatic note_offset();
    longint n;
    @(negedge clk_ref);
    n = ref_index($time);
    offset_truth = ts_units(tod_at(n)) - m.master_units(REF_FIRST_PS + n * REF_PERIOD_PS);
  endtask

  task automatic bring_up();
    power_on();
    wait_fine();
    note_offset();
    send_announce();
    send_signaling();
  endtask

  // a ref or power-on reset clears the core's counters and protocol state
  function automatic void counts_reset();
    foreach (model_verdicts[i]) model_verdicts[i] = 0;
    model_released = 0;
    model_discarded = 0;
    model_coarse = 0;
    model_restarts = 0;
    model_dreq_waits = 0;
    model_dresp_timeouts = 0;
    model_rejects = 0;
    commits_seen = 0;
    records_seen = 0;
    tx_frames = 0;
    tod_steps_seen = 0;
    spi_base = loc_frames_seen + hlp_frames_seen;
    dreq_q.delete();
    model_reset();
  endfunction

  // the model's expectations all met and the pipes empty
  task automatic drain();
    wait_idle();
    wait_cycles(400);
    unsure_q.delete();
    if (expect_q.size() != 0)
      fail($sformatf("%0d records expected by the model were never released", expect_q.size()));
    if (result_q.size() != 0)
      fail($sformatf("%0d calibration results never came", result_q.size()));
    if (sent_q.size() != 0) fail($sformatf("%0d frames sent got no stamp", sent_q.size()));
    if (stamped_q.size() != 0)
      fail($sformatf("%0d stamped frames got no result", stamped_q.size()));
    if (records_seen != model_released)
      fail($sformatf("%0d records released, the model releases %0d", records_seen,
                     model_released));
  endtask

  function automatic bit was_released(input int seq);
    foreach (released_seqs[i]) if (released_seqs[i] == (seq & 16'hFFFF)) return 1'b1;
    return 1'b0;
  endfunction

  // every counter against the model and the monitors
  task automatic check_counters();
    logic [31:0] value;
    longint      expected;
    string       name;
    string       line;
    line = "counters:";
    for (int i = 0; i < VP_CNT_NUM; i++) begin
      read_counter(i, value);
      line = {line, $sformatf(" %0d=%0d", i, value)};
      expected = -1;
      name = $sformatf("counter %0d", i);
      if (i < VP_DROP_W) expected = model_verdicts[i];
      case (i)
        VP_CNT_RX_PTP: expected = model_verdicts[VPM_ACCEPT];
        VP_CNT_TX_FRAME: expected = tx_frames;
        VP_CNT_RELEASED: expected = model_released;
        VP_CNT_DISCARDED: expected = model_discarded;
        VP_CNT_FUP_TIMEOUT, VP_CNT_ANNOUNCE_TIMEOUT: expected = 0;
        VP_CNT_DRESP_TIMEOUT: expected = model_dresp_timeouts;
        VP_CNT_DREQ_WAIT: expected = model_dreq_waits;
        VP_CNT_OUTLIER: expected = model_rejects;
        VP_CNT_STEP: expected = tod_steps_seen;
        VP_CNT_RX_FRAME: expected = commits_seen;
        VP_CNT_SPI_FRAME: expected = loc_frames_seen + hlp_frames_seen - spi_base;
        VP_CNT_MASTER_RESTART: expected = model_restarts;
        VP_CNT_COARSE: expected = model_coarse;
        default: ;
      endcase
      // a frame still on the wire may count in between
      if (i == VP_CNT_SPI_FRAME && value + 2 >= expected && value <= expected + 2) expected = value;
      if (expected >= 0 && longint'(value) != expected)
        fail($sformatf("%s reads %0d, expected %0d", name, value, expected));
    end
    $display("%s", line);
  endtask

  task automatic report_injected();
    $display("injected: fcs %0d, truncated %0d, malformed %0d, duplicated %0d, out of sequence %0d",
             m.injected[F_FCS], m.injected[F_RUNT], m.injected[F_MALFORMED], m.injected[F_DUPLICATE],
             m.injected[F_SEQUENCE]);
    $display("model verdicts: fcs %0d runt %0d malformed %0d duplicate %0d sequence %0d source %0d",
             model_verdicts[VP_DROP_FCS], model_verdicts[VP_DROP_RUNT],
             model_verdicts[VP_DROP_MALFORMED], model_verdicts[VP_DROP_DUPLICATE],
             model_verdicts[VP_DROP_SEQUENCE], model_verdicts[VP_DROP_SOURCE]);
    $display("accepted %0d, released %0d, discarded %0d, coarse %0d, restarts %0d",
             model_verdicts[VPM_ACCEPT], model_released, model_discarded, model_coarse,
             model_restarts);
  endtask

  // robustness target

  task automatic test_robust();
    int exchanges;
    if (!$value$plusargs("exchanges=%d", exchanges)) exchanges = 10_000;
    bring_up();
    for (int k = 0; k < 8; k++) exchange(k, 1'b0);
    m.fault_permille = 50;
    for (int k = 8; k < exchanges; k++) begin
      exchange(k);
      if (k % 1000 == 0) $display("exchange %0d, %0d records", k, records_seen);
    end
    m.fault_permille = 0;
    for (int k = 0; k < 8; k++) exchange(k * 4, 1'b0);
    drain();
    report_injected();
    if (m.injected[F_FCS] == 0 || m.injected[F_RUNT] == 0 || m.injected[F_MALFORMED] == 0 ||
        m.injected[F_DUPLICATE] == 0 || m.injected[F_SEQUENCE] == 0)
      fail("a fault kind was never m.injected");
    if (model_verdicts[VP_DROP_FCS] != m.injected[F_FCS] ||
        model_verdicts[VP_DROP_RUNT] != m.injected[F_RUNT] ||
        model_verdicts[VP_DROP_MALFORMED] != m.injected[F_MALFORMED])
      fail("fcs, runt or malformed drops differ from the frames m.injected");
    if (model_verdicts[VP_DROP_DUPLICATE] == 0 || model_verdicts[VP_DROP_SEQUENCE] == 0)
      fail("no duplicate or out-of-sequence drop");
    if (records_seen < exchanges / 2)
      fail($sformatf("only %0d records over %0d exchanges", records_seen, exchanges));
    check_counters();
  endtask

  // corner cases

  task automatic warm_up(input int count = 8);
    for (int k = 0; k < count; k++) exchange(k, 1'b0);
  endtask

  // the Follow_Up of a Sync comes after the next Sync
  task automatic test_fup_late();
    int s;
    bring_up();
    warm_up();
    for (int k = 0; k < 12; k++) begin
      s = m.sync_seq;
      if (k % 4 == 0) send_signaling();
      send_sync(s);
      send_sync(s + 1);
      send_fup(s);
      if (k % 2 == 1) answer_dreqs();
      send_fup(s + 1);
      answer_dreqs();
      m.sync_seq = (s + 2) & 16'hFFFF;
      wait_cycles(200);
      if (!was_released(s)) fail($sformatf("exchange %0d with a late Follow_Up not released", s));
      exchange(k * 4 + 1, 1'b0);
      exchange(k * 4 + 2, 1'b0);
    end
    drain();
  endtask

  // software set of the slave time, returning the ref cycle that shows it
  task automatic set_slave_time(input longint sec, input int ns, output longint shown);
    longint steps;
    steps = tod_steps_seen;
    apb_write(VP_REG_SET_SEC_LO, sec[31:0]);
    apb_write(VP_REG_SET_SEC_HI, {16'd0, sec[47:32]});
    apb_write(VP_REG_SET_NS, ns);
    apb_write(VP_REG_CMD, 32'd1 << VP_CMD_TOD_SET);
    for (int i = 0; i < 20 && tod_steps_seen == steps; i++) @(negedge clk_ref);
    if (tod_steps_seen == steps) $fatal(1, "software set of the time of day never applied");
    shown = last_step_n;
    if (tod_hist[shown%HIST] != {sec[47:0], 30'(ns), 16'd0})
      fail($sformatf("time of day %0h after a set to %0d s %0d ns", tod_hist[shown%HIST], sec, ns));
  endtask

  // first rx edge at or after t_ps
  function automatic longint rx_edge_after(input longint t_ps);
    longint first;
    first = REF_FIRST_PS + rx_phase_ps;
    return t_ps <= first ? first : first + (t_ps - first + REF_PERIOD_PS - 1) / REF_PERIOD_PS * REF_PERIOD_PS;
  endfunction

  // timestamps that carry across a second: master stamps through their
  // corrections, slave stamps by setting the slave time just before a second
  task automatic test_rollover();
    wide_t       boundary;
    wide_t       whole;
    wide_t       real_t4;
    logic [93:0] real_t1;
    logic [93:0] real_t4_ts;
    longint      shown;
    longint      t_boundary;
    longint      lag_ps;
    longint      target;
    int          s;
    int          rx_carries;
    int          tx_carries;
    int          master_misses;
    wide_t       now;
    sn_dreq      d;
    bring_up();
    warm_up();
    lag_ps = 0;
    rx_carries = 0;
    tx_carries = 0;
    master_misses = 0;
    for (int k = 0; k < 24; k++) begin
      if (k % 4 == 0) send_signaling();
      wait_idle();
      s = m.sync_seq;

      // the slave second ends 4 us after the set
      if (k % 2 == 1 || lag_ps > 0) begin
        set_slave_time(64'd5 + k, 1_000_000_000 - 4000, shown);
        t_boundary = REF_FIRST_PS + (shown + 250) * REF_PERIOD_PS;
        if (k % 2 == 1)
          target = rx_edge_after(t_boundary - 16_000 + m.rnd_range(0, 2) * REF_PERIOD_PS);
        else
          target = rx_edge_after(t_boundary - 16_000 - m.rnd_range(0, 1) * REF_PERIOD_PS - lag_ps);
      end else begin
        target = rx_edge_after($time + 1) + 5 * REF_PERIOD_PS;
      end

      // the master second starts 50 to 300 ns before t1 or before t4
      now = k % 2 == 0 ? m.master_units(target + 12_000) - m.delay_ms :
          m.master_units(target + lag_ps + 16_000) + m.delay_sm;
      boundary = (now / UNITS_PER_SEC + 1) * UNITS_PER_SEC;
      m.master_base += boundary - now + wide_t'(m.rnd_range(50, 300)) * UNITS_PER_NS;
      send_sync(s, F_NONE, -1, target);

      // t1 or t4 written just before the second, the rest in the correction
      real_t1 = units_ts(m.sync_t1_real[s]);
      whole = (m.sync_t1_real[s] - m.sync_cf[s]) / UNITS_PER_NS * UNITS_PER_NS;
      boundary = m.sync_t1_real[s] / UNITS_PER_SEC * UNITS_PER_SEC;
      send_fup(s, F_NONE, -1, k % 2 == 0 ?
               longint'(whole - boundary) + m.rnd_range(1, 5) * UNITS_PER_NS : 0);
      wait_idle();
      wait_dreq();
      if (dreq_q.size() != 1) fail($sformatf("%0d Delay_Req after Sync %0d", dreq_q.size(), s));
      while (dreq_q.size() > 0) begin
        d = dreq_q.pop_front();
        lag_ps = d.sfd_ps - last_sync_edge_ps;
        real_t4 = m.master_units(d.sfd_ps + 16000) + m.delay_sm;
        whole = real_t4 / UNITS_PER_NS * UNITS_PER_NS;
        boundary = real_t4 / UNITS_PER_SEC * UNITS_PER_SEC;
        send_dresp(d, F_NONE, 1'b0, -1, k % 2 == 1 ?
                   longint'(boundary - whole) - m.rnd_range(1, 5) * UNITS_PER_NS : 0);
        real_t4_ts = units_ts(real_t4);
        if (k % 2 == 1 && real_t4_ts[93:46] == m.sent_t4[d.seq][93:46]) master_misses++;
        if (d.t3 / UNITS_PER_SEC != (d.t3 - 16 * UNITS_PER_NS) / UNITS_PER_SEC) tx_carries++;
      end
      if (k % 2 == 0 && m.sent_t1[s][93:46] == real_t1[93:46]) master_misses++;
      if (sent_t2.exists(s) && sent_t2[s] % UNITS_PER_SEC < 48 * UNITS_PER_NS) rx_carries++;
      m.sync_seq = (s + 1) & 16'hFFFF;
      wait_idle();
      wait_cycles(100);
      if (!was_released(s)) fail($sformatf("exchange %0d across a second not released", s));
    end
    if (master_misses > 0) fail($sformatf("%0d master stamps not across a second", master_misses));
    drain();
    $display("receive stamps within 48 ns after a second: %0d, transmit stamps across one: %0d",
             rx_carries, tx_carries);
    if (rx_carries < 4 || tx_carries < 4) fail("too few slave stamps across a second");
  endtask

  // the master's sequenceId wraps
  task automatic test_seq_wrap();
    bring_up();
    m.sync_seq = 16'hFFF0;
    warm_up();
    for (int k = 0; k < 24; k++) exchange(k, 1'b0);
    drain();
    for (int s = 'hFFF8; s <= 'h10007; s++)
      if (!was_released(s)) fail($sformatf("exchange %04h not released across the wrap", s & 16'hFFFF));
  endtask

  // each message type duplicated and out of sequence
  task automatic test_dup_ooo();
    int     kind;
    int     type_index;
    int     s;
    int     drops_before;
    sn_dreq d;
    bring_up();
    warm_up();
    drops_before = model_verdicts[VP_DROP_DUPLICATE] + model_verdicts[VP_DROP_SEQUENCE];
    for (int k = 0; k < 30; k++) begin
      kind = (k % 2 == 0) ? F_DUPLICATE : F_SEQUENCE;
      type_index = (k / 2) % 3;
      s = m.sync_seq;
      if (k % 4 == 0) send_signaling();
      send_sync(s, type_index == 0 ? kind : F_NONE);
      send_fup(s, type_index == 1 ? kind : F_NONE);
      wait_idle();
      wait_dreq();
      if (dreq_q.size() == 0) fail($sformatf("no Delay_Req after Sync %0d", s));
      while (dreq_q.size() > 0) send_dresp(dreq_q.pop_front(), type_index == 2 ? kind : F_NONE);
      m.sync_seq = (s + 1) & 16'hFFFF;
      wait_idle();
      wait_cycles(100);
      if (!was_released(s))
        fail($sformatf("exchange %0d not released next to a %s message", s,
                       kind == F_DUPLICATE ? "duplicated" : "stale"));
    end
    drain();
    if (model_verdicts[VP_DROP_DUPLICATE] + model_verdicts[VP_DROP_SEQUENCE] - drops_before != 30)
      fail("not every extra message was dropped as a duplicate or out of sequence");
    if (m.injected[F_DUPLICATE] != 15 || m.injected[F_SEQUENCE] != 15) fail("injection count");
  endtask

  // master restart: sequenceIds from 0 again and a new epoch, link up all along
  task automatic test_restart();
    int mark;
    int first;
    bring_up();
    m.sync_seq = 1000;
    warm_up(12);
    wait_cycles(200);
    mark = released_seqs.size();
    m.sync_seq = 0;
    m.epoch = 8'h01;
    send_signaling();
    for (int k = 0; k < 16; k++) exchange(k + 1, 1'b0);
    drain();
    first = -1;
    for (int i = mark; i < released_seqs.size(); i++)
      if (released_seqs[i] < 1000 && first < 0) first = released_seqs[i];
    if (model_restarts != 1) fail($sformatf("%0d master restarts seen by the model", model_restarts));
    if (first < 0 || first > 7)
      fail($sformatf("first release after the restart is sequenceId %0d", first));
    else $display("released again from sequenceId %0d after the restart", first);
    check_counters();
  endtask

  // a coarse t4 never gives a record
  task automatic test_coarse_t4();
    int s;
    bring_up();
    warm_up();
    for (int k = 0; k < 12; k++) begin
      s = m.sync_seq;
      if (k % 4 == 0) send_signaling();
      send_sync(s);
      send_fup(s);
      wait_idle();
      wait_dreq();
      while (dreq_q.size() > 0) send_dresp(dreq_q.pop_front(), F_NONE, k % 2 == 0);
      m.sync_seq = (s + 1) & 16'hFFFF;
      wait_idle();
      wait_cycles(100);
      if (was_released(s) == (k % 2 == 0))
        fail($sformatf("exchange %0d with coarse t4 %0d: released %0d", s, k % 2 == 0,
                       was_released(s)));
    end
    drain();
    if (model_coarse != 6) fail($sformatf("%0d coarse discards, expected 6", model_coarse));
  endtask

  function automatic longint increment_of(input int own, input int peer);
    longint trim;
    trim = longint'(own) + longint'(peer);
    if (trim > (64'sd1 <<< 19) - 1) trim = (64'sd1 <<< 19) - 1;
    if (trim < -(64'sd1 <<< 19)) trim = -(64'sd1 <<< 19);
    return (64'sd1 <<< 20) + trim;
  endfunction

  // records calibrated with the own trim and the master's trim from its TLV, which
  // also sets the master's rate, so the plant's delay and offset still hold
  task automatic test_trim();
    int own  [4] = '{0, 3, 3, -6};
    int peer [4] = '{-37, -37, 52, 52};
    int released_before;
    m.trim = peer[0];
    tod_inc_next = increment_of(0, peer[0]);
    bring_up();
    wait_idle();
    wait_cycles(50);
    for (int phase = 0; phase < 4; phase++) begin
      if (peer[phase] != m.trim) begin
        m.set_trim($time, peer[phase]);
        tod_inc_next = increment_of(own_trim, peer[phase]);
        send_signaling();
        wait_idle();
        wait_cycles(50);
      end
      if (own[phase] != own_trim) begin
        apb_write(VP_REG_TRIM, own[phase]);
        own_trim = own[phase];
        tod_inc_next = increment_of(own_trim, m.trim);
      end
      wait_cycles(20);
      if (tod_inc_units != tod_inc_next)
        fail($sformatf("time of day increment %0d, trims %0d and %0d give %0d", tod_inc_units,
                       own_trim, m.trim, tod_inc_next));
      released_before = records_seen;
      for (int k = 0; k < 12; k++) exchange(k + 1, 1'b0);
      drain();
      $display("own trim %0d, master trim %0d: %0d records", own_trim, m.trim,
               records_seen - released_before);
      if (records_seen - released_before < 8)
        fail($sformatf("%0d records with own trim %0d and master trim %0d", records_seen - released_before,
                       own_trim, m.trim));
    end
    check_counters();
  endtask

  localparam wide_t NS = wide_t'(UNITS_PER_NS);
  localparam wide_t SEC = wide_t'(UNITS_PER_SEC);
  localparam wide_t RANGE = SEC <<< 48;

  function automatic void rule_case(input string name, input wide_t from, input wide_t to,
                                    input bit legal);
    if (vp_invariant_pkg::tod_no_backward(from, to) != legal)
      fail($sformatf("checker rule: %s judged %s", name, legal ? "backward" : "legal"));
  endfunction

  // the seconds wrap from 2^48 - 1 to 0 by the increment alone
  task automatic test_tod_wrap();
    longint        shown;
    logic   [93:0] last_before;
    logic   [93:0] first_after;
    power_on();
    wait_cycles(300);
    for (int k = 0; k < 4; k++) begin
      set_slave_time(64'hFFFF_FFFF_FFFF, 1_000_000_000 - 1000 + k * 2, shown);
      wait_cycles(120);
      last_before = tod_hist[(shown+62)%HIST];
      first_after = tod_hist[(shown+63)%HIST];
      if (last_before != {48'hFFFF_FFFF_FFFF, 30'(999_999_992 + k * 2), 16'd0} ||
          first_after != {48'd0, 30'(8 + k * 2), 16'd0})
        fail($sformatf("time of day %0h then %0h across the wrap of the seconds", last_before,
                       first_after));
    end
    $display("the seconds wrapped 4 times by the increment");

    // the invariant checker's rule on moves that the design does not make
    rule_case("wrap by 16 ns", RANGE - 8 * NS, 8 * NS, 1'b1);
    rule_case("wrap by one unit", RANGE - 1, 0, 1'b1);
    rule_case("wrap by 28 ns", RANGE - 8 * NS, 20 * NS, 1'b0);
    rule_case("forward by 16 ns", 5 * SEC, 5 * SEC + 16 * NS, 1'b1);
    rule_case("back by one unit", 5 * SEC, 5 * SEC - 1, 1'b0);
    rule_case("no move", 5 * SEC, 5 * SEC, 1'b0);
    rule_case("back by 16 ns through the wrap", 8 * NS, RANGE - 8 * NS, 1'b0);
    rule_case("back by one unit through the wrap", 0, RANGE - 1, 1'b0);
    rule_case("back by 2^47 s - 1 unit through the wrap", 0, (RANGE >>> 1) + 1, 1'b0);
    rule_case("back from 2^48 - 1 s to 0 s", RANGE - SEC, 0, 1'b0);
  endtask

  // Counterexample 2 of the exchange protocol models: the accepted ids move half
  // the id space past the last release, and the exchange of Sync B + 0x8000 is
  // released
  task automatic test_release_wrap();
    localparam int DRESP_TIMEOUT = 2000;
    int     first;
    int     lost;
    int     wrapped;
    sn_dreq d;
    bring_up();
    apb_write(VP_REG_DRESP_TIMEOUT, DRESP_TIMEOUT);
    m.sync_seq = 16'h1801;
    warm_up();
    drain();
    first = (m.sync_seq - 1) & 16'hFFFF;
    if (!was_released(first)) fail($sformatf("exchange %04h before the wrap not released", first));

    // Follow_Up and Delay_Req of B + 0x4000, its Delay_Resp withheld
    lost = (first + 16'h4000) & 16'hFFFF;
    send_sync(lost);
    send_fup(lost);
    wait_idle();
    wait_dreq();
    if (dreq_q.size() != 1) fail($sformatf("%0d Delay_Req after Sync %04h", dreq_q.size(), lost));
    d = dreq_q.pop_front();
    for (int c = 0; c < DRESP_TIMEOUT + 400 && model_dresp_timeouts == 0; c++) @(posedge clk_ref);
    if (model_dresp_timeouts != 1)
      fail($sformatf("%0d Delay_Resp timeouts for Sync %04h", model_dresp_timeouts, lost));
    else if (dresp_timeout_n - dreq_offer_n != DRESP_TIMEOUT)
      fail($sformatf("Delay_Resp timeout %0d cycles after the Delay_Req, the timeout is %0d",
                     dresp_timeout_n - dreq_offer_n, DRESP_TIMEOUT));

    // a good exchange with B + 0x8000, not newer than the last release
    wrapped = (first + 16'h8000) & 16'hFFFF;
    m.sync_seq = wrapped;
    exchange(1, 1'b0);
    exchange(2, 1'b0);
    drain();
    if (was_released(lost)) fail($sformatf("exchange %04h without its Delay_Resp released", lost));
    if (!was_released(wrapped))
      fail($sformatf("exchange %04h not released after %04h", wrapped, first));
    if (!was_released(wrapped + 1))
      fail($sformatf("exchange %04h not released", (wrapped + 1) & 16'hFFFF));
    check_counters();
  endtask

  // Delay_Resps whose t4 lies 1 to 10 us before the t1 of their exchange, with
  // no outlier filter in the way, are released and calibrated as the C model does
  task automatic test_t4_before_t1();
    int     s;
    int     early_ns;
    int     early;
    wide_t  real_t4;
    sn_dreq d;
    bring_up();
    cfg_median = 32'd1;
    cfg_bound  = 32'hFFFF_FFFF;
    apb_write(VP_REG_MEDIAN, cfg_median);
    apb_write(VP_REG_OUTLIER_BOUND, cfg_bound);
    wait_cycles(50);
    exchange(0, 1'b0);
    exchange(1, 1'b0);
    drain();
    early = 0;
    for (int k = 0; k < 4; k++) begin
      s = m.sync_seq;
      send_sync(s);
      send_fup(s);
      wait_idle();
      wait_dreq();
      if (dreq_q.size() != 1) fail($sformatf("%0d Delay_Req after Sync %0d", dreq_q.size(), s));
      while (dreq_q.size() > 0) begin
        d = dreq_q.pop_front();
        early_ns = m.rnd_range(1000, 10_000);
        real_t4 = m.master_units(d.sfd_ps + 16000) + m.delay_sm;
        m.t4_glitch = ts_units(m.sent_t1[s]) - wide_t'(early_ns) * UNITS_PER_NS - real_t4;
        forged_t4[s] = 1'b1;
        send_dresp(d);
        m.t4_glitch = 0;
        if (ts_diff(m.sent_t4[d.seq], m.sent_t1[s]) >= 0)
          fail($sformatf("Delay_Resp %0d: t4 %0h not before t1 %0h", d.seq, m.sent_t4[d.seq],
                         m.sent_t1[s]));
        else early++;
      end
      m.sync_seq = (s + 1) & 16'hFFFF;
      wait_idle();
      wait_cycles(100);
      if (!was_released(s)) fail($sformatf("exchange %0d with t4 before t1 not released", s));
      exchange(k + 2, 1'b0);
    end
    drain();
    if (early != 4) fail($sformatf("%0d Delay_Resps with t4 before t1, expected 4", early));
    $display("records with t4 before t1: %0d, calibration results %0d", early, results_seen);
    check_counters();
  endtask

  initial begin
    longint master_sec;
    longint master_ns;
    if (!$value$plusargs("test=%s", test)) test = "robust";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("master_sec=%d", master_sec)) master_sec = 1_700_000_000;
    if (!$value$plusargs("master_ns=%d", master_ns)) master_ns = 123_456_789;
    m = new(seed, wide_t'(master_sec) * UNITS_PER_SEC + wide_t'(master_ns) * UNITS_PER_NS + 'h1234);
    foreach (model_verdicts[i]) model_verdicts[i] = 0;
    vpm_codec_config(ID_PEER, longint'(MASTER_MAC), int'(DOMAIN), 1, 1, longint'(MASTER_ID),
                     int'(MASTER_PORT), int'(TLV_ORG), int'(TLV_SUBTYPE));
    vpm_codec_config(ID_MON, longint'(MASTER_MAC), int'(DOMAIN), 1, 1, longint'(MASTER_ID),
                     int'(MASTER_PORT), int'(TLV_ORG), int'(TLV_SUBTYPE));
    model_reset();
    $display("test %s seed %0d, helper setpoint %0d", test, seed, HLP_SETPOINT);
    case (test)
      "robust": test_robust();
      "fup_late": test_fup_late();
      "rollover": test_rollover();
      "seq_wrap": test_seq_wrap();
      "dup_ooo": test_dup_ooo();
      "restart": test_restart();
      "coarse_t4": test_coarse_t4();
      "tod_wrap": test_tod_wrap();
      "trim": test_trim();
      "regs_reset": test_regs_reset();
      "noapb": test_noapb();
      "pslverr": test_pslverr();
      "strobe": test_strobe();
      "cnt_clear": test_cnt_clear();
      "w1c": test_w1c();
      "snapshot": test_snapshot();
      "pps": test_pps();
      "dac": test_dac();
      "cal": test_cal();
      "rst_ref": test_rst_ref();
      "rst_rx": test_rst_rx();
      "rst_dmtd": test_rst_dmtd();
      "dmtd_down": test_dmtd_down();
      "rst_por": test_rst_por();
      "cfg_write_tlv": test_cfg_write_tlv();
      "cfg_write_announce": test_cfg_write_announce();
      "cfg_disable_identity": test_cfg_disable_identity();
      "cfg_disable_identity_slave": test_cfg_disable_identity_slave();
      "release_wrap": test_release_wrap();
      "t4_before_t1": test_t4_before_t1();
      default: $fatal(1, "unknown test %s", test);
    endcase
    errors += m.errors;
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test, errors);
    if (errors == 0) $display("PASS %s: %0d records, %0d results, %0d frames", test,
                              records_seen, results_seen, frames_sent);
    $finish;
  end
