  // each reset alone in mid-traffic, then an access in its first cycle after

  // back to traffic after a reset: master found again and fine stamps
  task automatic resume_traffic(input int exchanges);
    wait_cycles(50);
    send_announce();
    send_signaling();
    wait_fine(150_000);
    for (int k = 0; k < exchanges; k++) exchange(k, 1'b0);
    drain();
  endtask

  // an exchange left open: Sync and Follow_Up taken, Delay_Req sent, no answer
  task automatic open_exchange();
    int s;
    s = m.sync_seq;
    send_sync(s);
    send_fup(s);
    wait_idle();
    wait_dreq();
    dreq_q.delete();
    m.sync_seq = (s + 1) & 16'hFFFF;
    wait_cycles(60);
  endtask

  task automatic wait_dac_frame_start(input bit helper);
    int i;
    for (i = 0; i < 5000; i++) begin
      @(negedge clk_ref);
      if ((helper ? dac_hlp_cs_n : dac_loc_cs_n) === 1'b0) break;
    end
    if (i == 5000) $fatal(1, "no dac frame to reset into");
  endtask

  // ref reset: PREADY low, a DAC frame in flight finishes, both DACs keep
  // their codes and the servo restarts from them
  task automatic test_rst_ref();
    int          loc_held;
    int          hlp_held;
    int          loc_frames;
    int          hlp_frames;
    longint      access;
    logic [31:0] value;
    bit          err;
    bring_up();
    warm_up(8);

    // both dacs away from nominal, then the servo's first local frame in flight
    apb_write(VP_REG_CTRL, 32'h21 | (32'd1 << VP_CTRL_DAC_MANUAL));
    for (int i = 0; i < 5; i++) begin
      apb_write(VP_REG_MAN_LOC, 32'hB000);
      apb_write(VP_REG_MAN_HLP, 32'h5000);
      wait_cycles(150);
    end
    open_exchange();
    apb_write(VP_REG_CTRL, 32'h21);
    wait_dac_frame_start(1'b0);
    wait_cycles(10);
    loc_held = int'(u_top.osc_loc_last);
    hlp_held = int'(u_top.osc_hlp_last);
    loc_frames = loc_codes.size();
    hlp_frames = hlp_codes.size();
    $display("ref reset with the dacs at %04h and %04h, local frame in flight", loc_held,
             hlp_held);
    #(3000);
    rst_ref_n = 1'b0;
    counts_reset();
    wait_cycles(30);
    #(5000);
    rst_ref_n = 1'b1;

    // the first cycle after the reset input rises starts a read
    apb_timed(1'b0, VP_REG_DTX, '0, 4'h0, ref_index($time) + 1, value, err, access);
    if (err || value != SLAVE_DTX) fail($sformatf("first read after ref reset: %08h err %0d", value, err));
    if (access != ref_release_n + 1)
      fail($sformatf("read completed in cycle %0d, the reset released in %0d", access,
                     ref_release_n));
    if (tod_hist[ref_release_n%HIST] != 0) fail("time of day not zero after ref reset");
    wait_cycles(100);
    if (loc_codes.size() != loc_frames + 1 || loc_codes[$] != loc_held)
      fail($sformatf("local frame in flight: %0d frames, last %04h, expected %04h",
                     loc_codes.size() - loc_frames, loc_codes[$], loc_held));
    if (loc_code != loc_held || hlp_code != hlp_held) fail("a dac moved in the ref reset");
    if (loc_held == 'h8000 || hlp_held == 'h8000) fail("a held code is the nominal code");
    resume_traffic(12);
    if (loc_codes.size() <= loc_frames + 1 || hlp_codes.size() <= hlp_frames)
      fail("the servo sent no code after the ref reset");
    else if (loc_codes[loc_frames+1] != loc_held || hlp_codes[hlp_frames] != hlp_held)
      fail($sformatf("first codes after the ref reset %04h %04h, held %04h %04h",
                     loc_codes[loc_frames+1], hlp_codes[hlp_frames], loc_held, hlp_held));
    if (records_seen < 8) fail($sformatf("%0d records after the ref reset", records_seen));
    check_counters();
  endtask

  // rx reset in the middle of a frame, then Announces placed against the
  // edge at which the synchronized rx reset rises, and the setpoint moved at
  // once by the new bit slide
  task automatic test_rst_rx();
    sn_frame f;
    longint  asserted;
    longint  release_edge;
    longint  seen_edge;
    longint  commits_before;
    longint  first;
    int      offsets[$] = '{0, 5, 6};
    int      setpoint;
    int      old_slide;
    int      epoch;
    bring_up();
    warm_up(8);
    epoch = int'(u_top.link_epoch);
    send_announce();
    f = m.tx_q[$];
    while (f.edge_ps == 0) @(posedge clk_rx);
    repeat (10) @(posedge clk_rx);
    asserted = ref_index($time);
    #(3000);
    rst_rx_n = 1'b0;
    foreach (stamped_q[i]) unsure_q.push_back(stamped_q[i]);
    foreach (sent_q[i]) unsure_q.push_back(sent_q[i]);
    stamped_q.delete();
    sent_q.delete();
    wait_cycles(8);
    if (link_fall_n < asserted || link_fall_n > asserted + 4)
      fail($sformatf("link fell in cycle %0d after an rx reset in %0d", link_fall_n, asserted));
    old_slide = cal_slide;
    rx_bitslide = 5'd12;
    wait_cycles(20);

    // the synchronized reset rises at the second rx edge after the input.
    // an sfd word launched before the sixth rx edge after that one must leave
    // neither stamp nor result, and one launched there must be delivered
    foreach (offsets[i]) begin
      if (i > 0) begin
        rst_rx_n = 1'b0;
        wait_cycles(20);
      end

      // the cut frame and its gap must be off the pins before one is placed
      wait_idle();
      unsure_q.delete();
      release_edge = rx_edge_after($time + 100) + 5 * REF_PERIOD_PS;
      send_announce();
      f = m.tx_q[$];
      f.start_ps = release_edge + (offsets[i] - 4) * REF_PERIOD_PS;
      f.expect_stamp = offsets[i] >= 6;
      dropped_note = $sformatf(" (an Announce had its sfd word %0d rx edges after the rx reset)",
                               offsets[i]);
      commits_before = commits_seen;
      #(release_edge - 2 * REF_PERIOD_PS + 4000 - $time);
      rst_rx_n = 1'b1;
      wait (u_top.rst_rx_n === 1'b1);
      seen_edge = $time;
      wait_idle();
      wait_cycles(100);

      $display("sfd word %0d rx edges after the rx reset: stamp %0d, %0d results", offsets[i],
               f.has_ts, commits_seen - commits_before);
      if (seen_edge != release_edge || f.edge_ps != release_edge + offsets[i] * REF_PERIOD_PS)
        fail($sformatf("rx reset released at %0d ps, sfd word at %0d ps, placed for %0d and %0d",
                       seen_edge, f.edge_ps, release_edge,
                       release_edge + offsets[i] * REF_PERIOD_PS));
      if (f.expect_stamp && !(f.has_ts && commits_seen == commits_before + 1))
        fail($sformatf("sfd word %0d rx edges after the rx reset: stamp %0d, %0d results",
                       offsets[i], f.has_ts, commits_seen - commits_before));
      if (!f.expect_stamp && commits_seen != commits_before)
        fail($sformatf("sfd word %0d rx edges after the rx reset: %0d results", offsets[i],
                       commits_seen - commits_before));
    end
    dropped_note = "";
    if (!u_top.link_up || int'(u_top.link_epoch) != ((epoch + offsets.size()) & 8'hFF) ||
        u_top.link_bitslide != 5'd12)
      fail($sformatf("after the rx reset: link %0d epoch %0d slide %0d", u_top.link_up,
                     u_top.link_epoch, u_top.link_bitslide));

    // the setpoint follows the new bit slide
    if (vpm_cal_slide(ID_DUT, int'(cfg_drx), 12, setpoint) == 0) fail("model setpoint unchanged");
    cal_slide = 12;
    m.delay_ms += ((12 - old_slide) * UI_TENTHS) / 10;
    if (int'(u_top.cal_setpoint) != setpoint)
      fail($sformatf("setpoint %0d after the bit slide change, model %0d", u_top.cal_setpoint,
                     setpoint));
    first = records_seen;
    resume_traffic(12);
    if (records_seen - first < 8) fail($sformatf("%0d records after the rx reset",
                                                 records_seen - first));
  endtask

  // dmtd reset during exchanges: no sample, average or fine stamp from the
  // domain in reset, the wanted Delay_Req held until the stamp phase is calm
  // again, then fine stamps and records as before
  task automatic test_rst_dmtd();
    longint      asserted;
    longint      release_ps;
    longint      first;
    longint      held_before;
    longint      access;
    logic [31:0] value;
    bit          err;
    bring_up();
    warm_up(8);
    fork
      begin
        wait_cycles(600);
        asserted = ref_index($time);
        #(3000);
        rst_dmtd_n = 1'b0;
        // the release keeps the tag counter in step with the helper setpoint
        release_ps = RELEASE_PS + ((($time + 40_000_000 - RELEASE_PS) * 1000) /
                                   (N * HLP_PERIOD_FS) + 1) * (N * HLP_PERIOD_FS / 1000);
        #(release_ps - $time);
        rst_dmtd_n = 1'b1;

        // a ref register read in the first cycle after the reset input rises
        apb_timed(1'b0, VP_REG_DTX, '0, 4'h0, ref_index($time) + 1, value, err, access);
        if (err || value != SLAVE_DTX)
          fail($sformatf("first read after dmtd reset: %08h err %0d", value, err));
      end
    join_none
    held_before = dreq_held;
    for (int k = 0; k < 20; k++) exchange(k, 1'b0);
    if (dmtd_down_n < asserted || dmtd_down_n > asserted + 6)
      fail($sformatf("dmtd_up fell in cycle %0d, the reset came in %0d", dmtd_down_n, asserted));
    if (dreq_held == held_before) fail("no Delay_Req was wanted while the stamp phase was unsettled");

    first = records_seen;
    wait_fine(150_000);
    for (int k = 0; k < 12; k++) exchange(k + 1, 1'b0);
    drain();
    $display("dmtd reset in cycle %0d: up fell %0d, released %0d, first sample %0d, up rose %0d",
             asserted, dmtd_down_n, dmtd_release_n, smp_first_n, dmtd_rise_n);
    $display("calm again in cycle %0d, first Delay_Req after it in %0d", calm_rise_n,
             dreq_after_calm_n);

    // nothing from the domain in reset
    if (smp_in_dmtd_reset != 0)
      fail($sformatf("%0d samples while the dmtd domain was in reset", smp_in_dmtd_reset));
    if (dmtd_release_n <= dmtd_down_n || smp_first_n <= dmtd_release_n)
      fail($sformatf("first sample in cycle %0d, the dmtd reset released in %0d", smp_first_n,
                     dmtd_release_n));
    if (!smp_first_slip) fail("the first sample after the dmtd reset carries no ref slip");
    if (dmtd_rise_n != smp_first_n + 1)
      fail($sformatf("dmtd_up rose in cycle %0d, the first sample came in %0d", dmtd_rise_n,
                     smp_first_n));
    if (avg_while_down != 0)
      fail($sformatf("rx average valid in %0d cycles with dmtd_up low", avg_while_down));
    if (fine_while_down != 0)
      fail($sformatf("fine stamp phase in %0d cycles after dmtd_up was low", fine_while_down));
    if (calm_while_down != 0)
      fail($sformatf("stamp phase calm in %0d cycles after dmtd_up was low", calm_while_down));

    // the held Delay_Req goes once calm, and the slave relocks
    if (dreq_while_restless != 0)
      fail($sformatf("%0d Delay_Req sent while the stamp phase was not calm",
                     dreq_while_restless));
    if (calm_rise_n <= dmtd_rise_n || dreq_after_calm_n < calm_rise_n)
      fail($sformatf("calm again in cycle %0d, first Delay_Req after it in %0d", calm_rise_n,
                     dreq_after_calm_n));
    if (records_seen - first < 8)
      fail($sformatf("%0d records after the dmtd reset", records_seen - first));
  endtask

  // dmtd reset while the rx average is already invalid (k = 15), so that only
  // dmtd_up can tell the stamp phase that the domain went down: calm low and
  // the wanted Delay_Req held while down, no fine stamp, then Delay_Reqs again
  // once calm and fine stamps and records once k is back at 4
  task automatic test_dmtd_down();
    localparam logic [31:0] CFG_SLOW = 32'h0000_0F20;
    localparam logic [31:0] CFG_PLAIN = 32'h0000_0420;
    localparam longint CALM_CYCLES = 6 * (N + 1);
    longint      asserted;
    longint      release_ps;
    longint      calm_first_n;
    longint      frames_before;
    longint      coarse_before;
    longint      fine_before;
    longint      first;
    longint      dreq_down;
    longint      status_reads;
    logic [31:0] status;
    int          i;
    int          k;
    stamp_check_on = 1'b1;
    bring_up();
    warm_up(8);

    // k = 15 clears the average, which then needs 2^15 beats, while
    // records alone bring the calm flag back
    apb_write(VP_REG_DMTD_CFG, CFG_SLOW);
    for (i = 0; i < 4 * (N + 1) && u_top.rx_avg_valid; i++) @(posedge clk_ref);
    if (u_top.rx_avg_valid) $fatal(1, "rx average still valid %0d cycles after k = 15", i);
    slow_avg_on = 1'b1;
    wait_cycles(3);
    if (u_top.rx_stamp_calm) fail("calm flag still high after the average fell");
    for (i = 0; i < 16 * (N + 1) && !u_top.rx_stamp_calm; i++) @(posedge clk_ref);
    if (!u_top.rx_stamp_calm) $fatal(1, "calm flag not back %0d cycles after k = 15", i);
    calm_first_n = calm_rise_n;

    // exchanges go on with coarse stamps, and each is discarded
    frames_before = tx_frames;
    coarse_before = model_coarse;
    for (k = 0; k < 4; k++) exchange(k, 1'b0);
    wait_cycles(100);
    $display("k = 15: calm in cycle %0d, %0d Delay_Req, %0d coarse discards", calm_first_n,
             tx_frames - frames_before, model_coarse - coarse_before);
    if (tx_frames - frames_before < 4 || model_coarse - coarse_before < 4)
      fail($sformatf("k = 15: %0d Delay_Req and %0d coarse discards over 4 exchanges",
                     tx_frames - frames_before, model_coarse - coarse_before));
    if (u_top.rx_avg_valid || !u_top.rx_stamp_calm || !u_top.dmtd_up || !u_top.srv_hlp_locked)
      $fatal(1, "before the dmtd reset: average valid %0d calm %0d up %0d helper locked %0d",
             u_top.rx_avg_valid, u_top.rx_stamp_calm, u_top.dmtd_up, u_top.srv_hlp_locked);

    // the reset under exchanges, with STATUS read while it is held
    asserted = -1;
    status_reads = 0;
    fork
      begin
        wait_cycles(600);
        asserted = ref_index($time);
        #(3000);
        rst_dmtd_n = 1'b0;
        release_ps = RELEASE_PS + ((($time + 40_000_000 - RELEASE_PS) * 1000) /
                                   (N * HLP_PERIOD_FS) + 1) * (N * HLP_PERIOD_FS / 1000);
        wait_cycles(20);
        apb_read(VP_REG_STATUS, status);
        status_reads++;
        if (status[VP_STATUS_DMTD_UP] || status[VP_STATUS_RX_AVG_VALID])
          fail($sformatf("STATUS %08h while the dmtd domain is in reset", status));
        #(release_ps - $time);
        rst_dmtd_n = 1'b1;
      end
    join_none
    k = 0;
    while (k < 60 && !(asserted >= 0 && dmtd_down_n >= asserted && dmtd_rise_n > dmtd_down_n &&
                       calm_rise_n > dmtd_rise_n && dreq_after_calm_n >= calm_rise_n)) begin
      exchange(4 + k, 1'b0);
      k++;
    end
    for (int j = 0; j < 4; j++) exchange(64 + j, 1'b0);
    wait_idle();
    wait_cycles(100);

    dreq_down = 0;
    foreach (dreq_start_n[j])
      if (dreq_start_n[j] >= dmtd_down_n + 2 && dreq_start_n[j] < calm_rise_n) dreq_down++;
    $display("dmtd reset in cycle %0d: up fell %0d, released %0d, up rose %0d", asserted,
             dmtd_down_n, dmtd_release_n, dmtd_rise_n);
    $display("%0d cycles with a Delay_Req wanted while down, %0d usable records after it",
             dreq_wanted_down, records_after_up.size());
    $display("calm again in cycle %0d, first Delay_Req after it in %0d", calm_rise_n,
             dreq_after_calm_n);

    // down: calm low, the wanted Delay_Req held, nothing fine
    if (status_reads != 1) fail("STATUS not read during the dmtd reset");
    if (dmtd_down_n < asserted || dmtd_down_n > asserted + 6)
      fail($sformatf("dmtd_up fell in cycle %0d, the reset came in %0d", dmtd_down_n, asserted));
    if (calm_while_down != 0)
      fail($sformatf("stamp phase calm in %0d cycles after dmtd_up was low", calm_while_down));
    if (dreq_wanted_down == 0) fail("no Delay_Req was wanted while the dmtd domain was down");
    if (dreq_down != 0)
      fail($sformatf("%0d Delay_Req sent between dmtd_up falling and calm again", dreq_down));
    if (dreq_while_restless != 0)
      fail($sformatf("%0d Delay_Req sent while the stamp phase was not calm",
                     dreq_while_restless));
    if (fine_while_slow != 0 || fine_stamps_slow != 0)
      fail($sformatf("with the average invalid: fine stamp phase in %0d cycles, %0d fine stamps",
                     fine_while_slow, fine_stamps_slow));
    if (coarse_stamps_slow == 0) fail("no receive stamp while the average was invalid");

    // up again: calm no earlier than 6(N+1) cycles after the second usable record
    if (records_after_up.size() < 2) begin
      fail($sformatf("%0d usable records after the dmtd reset", records_after_up.size()));
    end else if (calm_rise_n < records_after_up[1] + CALM_CYCLES) begin
      fail($sformatf("calm again in cycle %0d, second record in %0d", calm_rise_n,
                     records_after_up[1]));
    end
    if (calm_rise_n <= dmtd_rise_n || dreq_after_calm_n < calm_rise_n)
      fail($sformatf("calm again in cycle %0d, first Delay_Req after it in %0d", calm_rise_n,
                     dreq_after_calm_n));

    // k back at 4: fine stamps, records and the helper lock as before
    apb_write(VP_REG_DMTD_CFG, CFG_PLAIN);
    slow_avg_on = 1'b0;
    first = records_seen;
    fine_before = stamps_fine;
    wait_fine(150_000);
    for (k = 0; k < 12; k++) exchange(k + 1, 1'b0);
    drain();
    if (records_seen - first < 8)
      fail($sformatf("%0d records after the dmtd reset", records_seen - first));
    if (stamps_fine - fine_before < 12)
      fail($sformatf("%0d fine stamps after k was set back", stamps_fine - fine_before));
    if (stamp_mismatches != 0)
      fail($sformatf("stamp phase differs from the model in %0d cycles", stamp_mismatches));
    check_counters();
  endtask

  // power-on reset: the dacs are taken at their nominal codes again
  task automatic test_rst_por();
    int          loc_frames;
    int          hlp_frames;
    longint      access;
    longint      release_ps;
    logic [31:0] value;
    bit          err;
    bring_up();
    warm_up(4);

    // both dacs well away from nominal first
    apb_write(VP_REG_CTRL, 32'h21 | (32'd1 << VP_CTRL_DAC_MANUAL));
    // one frame per write, each limited to the slew
    for (int i = 0; i < 5; i++) begin
      apb_write(VP_REG_MAN_LOC, 32'hB000);
      apb_write(VP_REG_MAN_HLP, 32'h5000);
      wait_cycles(150);
    end
    if (loc_code != 16'hB000 || hlp_code != 16'h5000)
      fail($sformatf("manual codes not reached: %04h %04h", loc_code, hlp_code));
    open_exchange();
    loc_frames = loc_codes.size();
    hlp_frames = hlp_codes.size();
    #(3000);
    rst_por_n = 1'b0;
    counts_reset();
    wait_cycles(20);
    release_ps = RELEASE_PS + ((($time - RELEASE_PS) * 1000) / (N * HLP_PERIOD_FS) + 1) *
        (N * HLP_PERIOD_FS / 1000);
    #(release_ps - $time);
    rst_por_n = 1'b1;
    apb_timed(1'b0, VP_REG_DAC_LAST, '0, 4'h0, ref_index($time) + 1, value, err, access);
    if (err || value != 32'h8000_8000)
      fail($sformatf("DAC_LAST %08h in the first read after power-on reset", value));
    if (access != ref_release_n + 1)
      fail($sformatf("read completed in cycle %0d, the reset released in %0d", access,
                     ref_release_n));
    resume_traffic(12);
    if (loc_codes.size() <= loc_frames || hlp_codes.size() <= hlp_frames) begin
      fail("no dac frame after the power-on reset");
    end else begin
      if (loc_codes[loc_frames] < 'h8000 - SLEW[15:0] || loc_codes[loc_frames] > 'h8000 + SLEW[15:0] ||
          hlp_codes[hlp_frames] < 'h8000 - SLEW[31:16] || hlp_codes[hlp_frames] > 'h8000 + SLEW[31:16])
        fail($sformatf("first codes after power-on reset %04h %04h, not one slew from nominal",
                       loc_codes[loc_frames], hlp_codes[hlp_frames]));
    end
    if (records_seen < 8) fail($sformatf("%0d records after the power-on reset", records_seen));
    check_counters();
  endtask
