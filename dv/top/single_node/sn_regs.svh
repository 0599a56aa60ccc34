  // register tests through the apb port

  bit mapped[1024];

  function automatic void map_registers();
    int addr;
    int access;
    int bits;
    int has_reset;
    int reset;
    foreach (mapped[i]) mapped[i] = 1'b0;
    for (int i = 0; i < sn_reg_count(); i++) begin
      sn_reg_info(i, addr, access, bits, has_reset, reset);
      mapped[addr>>2] = 1'b1;
    end
    for (int i = 0; i < VP_CNT_NUM; i++) mapped[(VP_REG_COUNTER_BASE>>2)+i] = 1'b1;
  endfunction

  task automatic plain_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    @(posedge clk_ref);
    plain_psel    <= 1'b1;
    plain_penable <= 1'b0;
    plain_paddr   <= addr;
    @(posedge clk_ref);
    plain_penable <= 1'b1;
    do @(posedge clk_ref); while (plain_pready !== 1'b1);
    data = plain_prdata;
    err = plain_pslverr;
    plain_psel    <= 1'b0;
    plain_penable <= 1'b0;
  endtask

  // reset values: the default core against the header, this core against
  // the parameters it was built with
  task automatic test_regs_reset();
    int          addr;
    int          access;
    int          bits;
    int          has_reset;
    int          reset;
    logic [31:0] value;
    logic [31:0] expected;
    bit          err;
    longint      released;
    logic [11:0] own_addr [$];
    logic [31:0] own_value[$];

    power_on();
    plain_on = 1'b1;
    #(REF_PERIOD_PS * 5);
    plain_por_n = 1'b1;
    released = cycle;
    wait (u_plain.rst_ref_n === 1'b1);
    if (cycle - released > 10) fail("default core: reset too slow for the status read");

    // status first, before the ratio divider finishes, and captured words
    // before the reads that capture them
    for (int pass = 0; pass < 2; pass++)
    for (int i = -1 - VP_CNT_NUM; i < sn_reg_count(); i++) begin
      if (i == -1 - VP_CNT_NUM) begin
        addr = VP_REG_IRQ_STATUS;
        bits = 32'hFFFF;
        has_reset = 1;
        reset = 0;
      end else if (i < 0) begin
        addr = VP_REG_COUNTER_BASE + 4 * (i + VP_CNT_NUM);
        bits = 32'hFFFF_FFFF;
        has_reset = 1;
        reset = 0;
      end else begin
        sn_reg_info(i, addr, access, bits, has_reset, reset);
      end
      if (i >= 0 && addr == VP_REG_IRQ_STATUS) continue;
      if (pass != (addr == VP_REG_SNAP_SEC_LO || addr == VP_REG_DELAY_MS_LO ||
                   addr == VP_REG_OFFSET_SUB_LO || addr == VP_REG_FIBER_MM_LO ||
                   addr == VP_REG_EXT_PPS_SEC))
        continue;
      plain_read(12'(addr), value, err);
      if (err) fail($sformatf("default core: PSLVERR reading 0x%03h", addr));
      expected = reset;
      if (addr == VP_REG_BUILD) expected = {reset[31:2], EXTREF_EN != 0, MASTER_EN != 0};
      if ((value & ~bits) != 0)
        fail($sformatf("default core: 0x%03h reads %08h, bits outside %08h", addr, value, bits));
      if (has_reset && (value & bits) != (expected & bits))
        fail($sformatf("default core: 0x%03h resets to %08h, the header gives %08h", addr, value,
                       expected));
    end
    plain_on = 1'b0;

    // this core's own parameters
    wait_cycles(10);
    own_addr = '{VP_REG_BUILD, VP_REG_CTRL, VP_REG_MAC_LO, VP_REG_MAC_HI, VP_REG_CLOCK_ID_LO,
                 VP_REG_CLOCK_ID_HI, VP_REG_PORT, VP_REG_FUP_TIMEOUT, VP_REG_DRESP_TIMEOUT,
                 VP_REG_ANNOUNCE_TIMEOUT, VP_REG_TLV_ORG, VP_REG_TLV_SUBTYPE, VP_REG_DTX,
                 VP_REG_DRX, VP_REG_ALPHA, VP_REG_MEDIAN, VP_REG_OUTLIER_BOUND, VP_REG_HLP_KP,
                 VP_REG_HLP_KI, VP_REG_FREQ_KP, VP_REG_FREQ_KI, VP_REG_PHASE_KP, VP_REG_PHASE_KI,
                 VP_REG_LOCK, VP_REG_SETTLE, VP_REG_FREQ_TOL, VP_REG_HLP_SETPOINT,
                 VP_REG_LOC_CLAMP, VP_REG_HLP_CLAMP, VP_REG_SLEW, VP_REG_MAN_LOC, VP_REG_MAN_HLP,
                 VP_REG_PPS_PERIOD, VP_REG_PPS_WIDTH};
    own_value = '{{20'd0, 4'(LOG2), 6'd0, EXTREF_EN != 0, MASTER_EN != 0}, 32'h21,
                  SLAVE_MAC[31:0], {16'd0, SLAVE_MAC[47:32]}, SLAVE_ID[31:0], SLAVE_ID[63:32],
                  {8'd0, DOMAIN, SLAVE_PORT}, 0, 0, 0, {8'd0, TLV_ORG}, {8'd0, TLV_SUBTYPE},
                  SLAVE_DTX, SLAVE_DRX, ALPHA, MEDIAN, OUTLIER_BOUND, 32'h0009_9C40,
                  32'h000E_9C40, 0, 32'h0007_9C40, 32'h0009_9C40, 32'h000E_9C40, LOCK, SETTLE,
                  1, HLP_SETPOINT, LOC_CLAMP, HLP_CLAMP, SLEW, 32'h8000, 32'h8000, PPS_PERIOD,
                  PPS_WIDTH};
    foreach (own_addr[i]) begin
      apb_read(own_addr[i], value);
      if (value != own_value[i])
        fail($sformatf("0x%03h resets to %08h, its parameter gives %08h", own_addr[i], value,
                       own_value[i]));
    end
  endtask

  // records with the reset values alone
  task automatic test_noapb();
    bring_up();
    for (int k = 0; k < 40; k++) exchange(k, 1'b0);
    drain();
    if (apb_issued != 0 || apb_psel !== 1'b0) fail("the port saw a transfer");
    if (records_seen < 36 || results_seen != records_seen)
      fail($sformatf("%0d records and %0d results over 40 exchanges", records_seen, results_seen));
  endtask

  // every word address: mapped ones answer, others raise PSLVERR and change nothing
  task automatic test_pslverr();
    logic [31:0] value;
    logic [31:0] read_before[1024];
    logic [31:0] after;
    bit          err;
    int          addr;
    int          access;
    int          bits;
    int          has_reset;
    int          reset;
    bit          rw    [1024];
    power_on();
    wait_cycles(50);
    map_registers();
    foreach (rw[i]) rw[i] = 1'b0;
    for (int i = 0; i < sn_reg_count(); i++) begin
      sn_reg_info(i, addr, access, bits, has_reset, reset);
      if (access == 0 && addr != VP_REG_CTRL) rw[addr>>2] = 1'b1;
    end
    for (int w = 0; w < 1024; w++) begin
      apb_xfer(1'b0, 12'(4 * w), '0, 4'h0, value, err);
      if (err != !mapped[w])
        fail($sformatf("read of 0x%03h: PSLVERR %0d, mapped %0d", 4 * w, err, mapped[w]));
      read_before[w] = value;
    end
    for (int w = 0; w < 1024; w++) begin
      if (mapped[w]) continue;
      apb_xfer(1'b1, 12'(4 * w), 32'hFFFF_FFFF, 4'hF, value, err);
      if (!err) fail($sformatf("write to unmapped 0x%03h without PSLVERR", 4 * w));
    end
    for (int w = 0; w < 1024; w++) begin
      if (!rw[w]) continue;
      apb_xfer(1'b0, 12'(4 * w), '0, 4'h0, after, err);
      if (after != read_before[w])
        fail($sformatf("0x%03h changed from %08h to %08h by unmapped writes", 4 * w, read_before[w],
                       after));
    end
    for (int low = 1; low < 4; low++) begin
      apb_xfer(1'b0, 12'(VP_REG_DTX + low), '0, 4'h0, value, err);
      if (err || value != SLAVE_DTX) fail($sformatf("address bits 1:0 = %0d not ignored", low));
    end
  endtask

  // byte strobes on plain registers, commands, counters and interrupt status
  task automatic test_strobe();
    logic [11:0] regs    [4];
    logic [31:0] value;
    logic [31:0] data;
    logic [31:0] expected;
    longint      steps;
    bit          err;
    power_on();
    wait_fine();
    regs = '{VP_REG_SYNC_INTERVAL, VP_REG_ANNOUNCE_INTERVAL, VP_REG_SIGNAL_INTERVAL,
             VP_REG_QUALITY};
    foreach (regs[r]) begin
      apb_read(regs[r], expected);
      for (int strb = 0; strb < 16; strb++) begin
        data = m.rnd();
        apb_xfer(1'b1, regs[r], data, 4'(strb), value, err);
        for (int b = 0; b < 4; b++) if (strb[b]) expected[8*b+:8] = data[8*b+:8];
        apb_read(regs[r], value);
        if (value != expected)
          fail($sformatf("0x%03h strobes %04b: reads %08h, expected %08h", regs[r], strb[3:0],
                         value, expected));
      end
    end

    // a command needs the strobe of byte 0
    apb_write(VP_REG_SET_SEC_LO, 32'd9);
    apb_write(VP_REG_SET_NS, 32'd5000);
    steps = tod_steps_seen;
    apb_xfer(1'b1, VP_REG_CMD, 32'd1 << VP_CMD_TOD_SET, 4'b1110, value, err);
    wait_cycles(10);
    if (tod_steps_seen != steps) fail("a set without the strobe of byte 0 applied");
    apb_xfer(1'b1, VP_REG_CMD, 32'd1 << VP_CMD_TOD_SET, 4'b0001, value, err);
    wait_cycles(10);
    if (tod_steps_seen != steps + 1) fail("a set with the strobe of byte 0 did not apply");

    // a counter clears only with a strobe
    read_counter(VP_CNT_STEP, value);
    if (value != 1) fail($sformatf("step counter %0d after one set", value));
    apb_xfer(1'b1, VP_REG_COUNTER_BASE + 4 * VP_CNT_STEP, 32'hFFFF_FFFF, 4'b0000, data, err);
    read_counter(VP_CNT_STEP, value);
    if (value != 1) fail("a counter write without strobes cleared it");
    apb_xfer(1'b1, VP_REG_COUNTER_BASE + 4 * VP_CNT_STEP, 32'h0, 4'b0100, data, err);
    read_counter(VP_CNT_STEP, value);
    if (value != 0) fail("a counter write with one strobe did not clear it");

    // a status bit clears only with the strobe of its byte
    apb_read(VP_REG_IRQ_STATUS, value);
    if (!value[VP_IRQ_STEP]) fail("no step interrupt after a set");
    apb_xfer(1'b1, VP_REG_IRQ_STATUS, 32'd1 << VP_IRQ_STEP, 4'b1110, data, err);
    apb_read(VP_REG_IRQ_STATUS, value);
    if (!value[VP_IRQ_STEP]) fail("a W1C write without the strobe of its byte cleared the bit");
    apb_xfer(1'b1, VP_REG_IRQ_STATUS, 32'd1 << VP_IRQ_STEP, 4'b0001, data, err);
    apb_read(VP_REG_IRQ_STATUS, value);
    if (value[VP_IRQ_STEP]) fail("a W1C write did not clear the bit");
  endtask

  // Announce whose sfd word is launched on the rx edge at edge_ps
  function automatic void announce_at(input longint edge_ps);
    send_announce();
    m.tx_q[$].start_ps = edge_ps - 4 * REF_PERIOD_PS;
    m.tx_q[$].sfd_lane = 1;
  endfunction

  // a counter clear whose access cycle meets the counter's event
  task automatic test_cnt_clear();
    longint      sfd_edge;
    longint      latency;
    longint      result;
    longint      access;
    logic [31:0] value;
    bit          err;
    bring_up();
    warm_up(4);
    wait_idle();
    sfd_edge = rx_edge_after($time + 20 * REF_PERIOD_PS);
    announce_at(sfd_edge);
    wait_idle();
    wait_cycles(40);
    latency = last_result_n - ref_index(sfd_edge);
    for (int offset = -1; offset <= 1; offset++) begin
      sfd_edge = rx_edge_after($time + 20 * REF_PERIOD_PS);
      result = ref_index(sfd_edge) + latency;
      announce_at(sfd_edge);
      apb_timed(1'b1, VP_REG_COUNTER_BASE + 4 * VP_CNT_RX_FRAME, 32'h0, 4'hF, result + offset - 1,
                value, err, access);
      wait_idle();
      wait_cycles(40);
      if (last_result_n != result)
        fail($sformatf("frame result in cycle %0d, expected %0d", last_result_n, result));
      read_counter(VP_CNT_RX_FRAME, value);
      if (value != (offset <= 0 ? 1 : 0))
        fail($sformatf("clear %0d cycles after the event: counter reads %0d", offset, value));
      apb_write(VP_REG_COUNTER_BASE + 4 * VP_CNT_RX_FRAME, 0);
    end
  endtask

  // pps in period mode from a second that the set puts 20 us ahead
  task automatic start_pps(output longint first_due);
    longint shown;
    apb_write(VP_REG_CTRL, 32'h21 | (32'd1 << VP_CTRL_PPS_PERIOD));
    set_slave_time(64'd7, 1_000_000_000 - 20_000, shown);
    first_due = shown + 20_000 / 16;
  endtask

  // a W1C write whose access cycle meets the source pulse of its bit
  task automatic test_w1c();
    longint      due;
    longint      pulse;
    longint      access;
    logic [31:0] value;
    logic [31:0] data;
    bit          err;
    bit          irq_seen[4];
    bring_up();
    apb_write(VP_REG_IRQ_ENABLE, 32'd1 << VP_IRQ_PPS);
    start_pps(due);
    for (int trial = 0; trial < 3; trial++) begin
      pulse = due + (trial + 1) * (PPS_PERIOD / 16);
      apb_write(VP_REG_IRQ_STATUS, 32'hFFFF);
      apb_timed(1'b1, VP_REG_IRQ_STATUS, 32'd1 << VP_IRQ_PPS, 4'hF, pulse + trial - 2, data, err,
                access);
      for (int c = 0; c < 4; c++) begin
        @(negedge clk_ref);
        irq_seen[c] = irq;
        if (ref_index($time) != access + 1 + c) fail("irq sampling out of step");
      end
      apb_read(VP_REG_IRQ_STATUS, value);
      if (pps_cycles.size() == 0 || pps_cycles[$] != pulse)
        fail($sformatf("pps pulse not in cycle %0d", pulse));
      if (value[VP_IRQ_PPS] != (trial != 2))
        fail($sformatf("W1C %0d cycles after the pulse: status bit %0d", trial - 1,
                       value[VP_IRQ_PPS]));
      // irq_o two cycles after the pulse, and low two after the clearing write
      if (irq_seen[pulse+1-access] !== 1'b1 ||
          (pulse - access >= 0 && irq_seen[pulse-access] !== 1'b0))
        fail($sformatf("irq_o not high from two cycles after the pulse (trial %0d)", trial));
      if (irq_seen[3] !== (trial != 2))
        fail($sformatf("irq_o %b three cycles after the write (trial %0d)", irq_seen[3], trial));
    end
    apb_write(VP_REG_IRQ_ENABLE, 0);
  endtask

  // time-of-day snapshot read in the cycle in which a step shows, and either side
  task automatic test_snapshot();
    logic [31:0] sec_lo;
    logic [31:0] sec_hi;
    logic [31:0] ns;
    logic [31:0] frac;
    logic [31:0] data;
    logic [47:0] step_sub;
    longint      access;
    longint      setup;
    bit          err;
    bring_up();
    step_sub = 48'(64'd500_012_345 * UNITS_PER_NS + 44_433);
    apb_write(VP_REG_STEP_SEC_LO, 32'd0);
    apb_write(VP_REG_STEP_SEC_HI, 32'd0);
    apb_write(VP_REG_STEP_SUB_LO, step_sub[31:0]);
    apb_write(VP_REG_STEP_SUB_HI, {16'd0, step_sub[47:32]});
    for (int offset = -1; offset <= 1; offset++) begin
      apb_timed(1'b1, VP_REG_CMD, 32'd1 << VP_CMD_TOD_STEP, 4'hF, ref_index($time) + 4, data, err,
                access);
      setup = access + 3 + offset;
      apb_timed(1'b0, VP_REG_SNAP_SEC_LO, '0, 4'h0, setup, sec_lo, err, access);
      apb_read(VP_REG_SNAP_SEC_HI, sec_hi);
      apb_read(VP_REG_SNAP_NS, ns);
      apb_read(VP_REG_SNAP_FRAC, frac);
      if (last_step_n != setup - offset)
        fail($sformatf("step showed in cycle %0d, two after its command pulse is %0d", last_step_n,
                       setup - offset));
      if ({sec_hi[15:0], sec_lo, ns[29:0], frac[15:0]} != tod_hist[setup%HIST])
        fail($sformatf("snapshot %0h, the time in its setup cycle was %0h (offset %0d)",
                       {sec_hi[15:0], sec_lo, ns[29:0], frac[15:0]}, tod_hist[setup%HIST], offset));
      wait_cycles(20);
    end
  endtask

  // pps in period mode: rise, width, and the restart at a whole second after a set
  task automatic test_pps();
    longint due;
    longint shown;
    longint start;
    longint rises[$];
    longint highs;
    bit     expect_high;
    power_on();
    wait_cycles(100);
    start_pps(due);
    start = ref_index($time);
    for (longint c = start + 1; c < due + 4 * (PPS_PERIOD / 16) + 10; c++) begin
      @(negedge clk_ref);
      expect_high = 1'b0;
      for (int k = 0; k < 5; k++)
        if (c >= due + k * (PPS_PERIOD / 16) && c < due + k * (PPS_PERIOD / 16) + PPS_WIDTH)
          expect_high = 1'b1;
      if (ref_index($time) != c) fail("pps sampling out of step");
      if (pps !== expect_high)
        fail($sformatf("pps_o %b in cycle %0d (%0d after the second)", pps, c, c - due));
    end

    // a set restarts the sequence at the next whole second
    set_slave_time(64'd11, 1_000_000_000 - 8992, shown);
    due = shown + 8992 / 16;
    start = ref_index($time);
    for (longint c = start + 1; c < due + 2 * (PPS_PERIOD / 16); c++) begin
      @(negedge clk_ref);
      if (ref_index($time) != c) fail("pps sampling out of step after the set");
      expect_high = (c >= due && c < due + PPS_WIDTH) ||
          (c >= due + PPS_PERIOD / 16 && c < due + PPS_PERIOD / 16 + PPS_WIDTH);
      if (c > shown + PPS_WIDTH && pps !== expect_high)
        fail($sformatf("after the set: pps_o %b in cycle %0d (%0d after the second, time %0h)",
                       pps, c, c - due, tod_hist[c%HIST]));
    end
  endtask

  // manual codes through clamp and slew, one frame each and faster than frames
  task automatic test_dac();
    int          code;
    int          expected;
    int          lim_hi;
    int          lim_lo;
    int          dac;
    int          frames;
    logic [31:0] value;
    int          w        [3];
    int          first;
    bring_up();
    apb_write(VP_REG_CTRL, 32'h21 | (32'd1 << VP_CTRL_DAC_MANUAL));
    apb_write(VP_REG_LOC_CLAMP, {16'h9000, 16'h7000});
    apb_write(VP_REG_HLP_CLAMP, {16'hA000, 16'h6000});
    apb_write(VP_REG_SLEW, {16'h0200, 16'h0100});
    wait_cycles(300);
    vpm_osc_reset(ID_DUT, int'(loc_code), int'(hlp_code));
    first = loc_codes.size();
    vpm_osc_config(ID_DUT, 'h7000, 'h9000, 'h6000, 'hA000, 'h0100, 'h0200, 8);
    for (int i = 0; i < 40; i++) begin
      dac = i % 2;
      code = i % 7 == 3 ? 0 : (i % 7 == 5 ? 'hFFFF : int'(m.rnd() & 16'hFFFF));
      frames = dac == 0 ? loc_codes.size() : hlp_codes.size();
      apb_write(dac == 0 ? VP_REG_MAN_LOC : VP_REG_MAN_HLP, code);
      expected = vpm_osc_load(ID_DUT, dac, code, 0, lim_hi, lim_lo);
      for (int c = 0; c < 200 && (dac == 0 ? loc_codes.size() : hlp_codes.size()) == frames; c++)
        @(posedge clk_ref);
      if ((dac == 0 ? loc_codes.size() : hlp_codes.size()) != frames + 1) begin
        fail($sformatf("manual code %04h gave no frame to dac %0d", code, dac));
      end else if ((dac == 0 ? loc_codes[$] : hlp_codes[$]) != expected) begin
        fail($sformatf("manual code %04h: dac %0d got %04h, expected %04h", code, dac,
                       dac == 0 ? loc_codes[$] : hlp_codes[$], expected));
      end
      apb_read(VP_REG_DAC_LAST, value);
      if (value[16*dac+:16] != expected)
        fail($sformatf("DAC_LAST %08h after code %04h", value, expected));
    end

    // three writes inside one frame: the last replaces the one waiting
    frames = loc_codes.size();
    foreach (w[i]) w[i] = int'(m.rnd() & 16'hFFFF);
    foreach (w[i]) apb_write(VP_REG_MAN_LOC, w[i]);
    expected = vpm_osc_load(ID_DUT, 0, w[0], 0, lim_hi, lim_lo);
    code = vpm_osc_load(ID_DUT, 0, w[2], 0, lim_hi, lim_lo);
    wait_cycles(400);
    if (loc_codes.size() != frames + 2 || loc_codes[frames] != expected ||
        loc_codes[frames+1] != code)
      fail($sformatf("writes %04h %04h %04h inside a frame: %0d frames, expected %04h then %04h",
                     w[0], w[1], w[2], loc_codes.size() - frames, expected, code));
    for (int i = first; i < loc_codes.size(); i++)
      if (loc_codes[i] < 'h7000 || loc_codes[i] > 'h9000)
        fail($sformatf("local code %04h outside the clamp", loc_codes[i]));
  endtask

  // calibration for known delays, a change of every calibration register and an outlier
  task automatic test_cal();
    logic [31:0] value;
    int          rejects;
    bring_up();
    for (int k = 0; k < 12; k++) exchange(k, 1'b0);
    drain();

    // new own delays, asymmetry, median length and bound, and the plant to match
    cfg_dtx = 32'd350_000;
    cfg_drx = 32'd120_000;
    cfg_median = 32'd3;
    cfg_bound = 32'd131_072;
    apb_write(VP_REG_DTX, cfg_dtx);
    apb_write(VP_REG_DRX, cfg_drx);
    apb_write(VP_REG_MEDIAN, cfg_median);
    apb_write(VP_REG_OUTLIER_BOUND, cfg_bound);
    apb_write(VP_REG_ALPHA, 32'hFE00_0000);
    vpm_cal_alpha(ID_DUT, 32'hFE00_0000);
    m.delay_ms = MASTER_DTX + (FIBER_SM - (FIBER_SM >>> 7)) + cfg_drx +
        (SLAVE_SLIDE * UI_TENTHS + 5) / 10;
    m.delay_sm = cfg_dtx + FIBER_SM + MASTER_DRX + (MASTER_SLIDE * UI_TENTHS + 5) / 10;
    wait_cycles(100);
    for (int k = 0; k < 12; k++) exchange(k + 1, 1'b0);

    // one exchange 5 ns longer on the way back
    m.t4_glitch = 64'd5 * UNITS_PER_NS;
    rejects = model_rejects;
    exchange(1, 1'b0);
    m.t4_glitch = 0;
    for (int k = 0; k < 6; k++) exchange(k + 2, 1'b0);
    drain();
    if (model_rejects != rejects + 1)
      fail($sformatf("%0d outliers for one glitched exchange", model_rejects - rejects));
    apb_read(VP_REG_IRQ_STATUS, value);
    if (!value[VP_IRQ_OUTLIER]) fail("no outlier interrupt");
    read_counter(VP_CNT_OUTLIER, value);
    if (value != model_rejects) fail($sformatf("outlier counter %0d", value));
  endtask
