module tb_cal;

  `include "vp_model_dpi.svh"

  localparam longint S = 64'd65536000000000;
  localparam longint UI_SUB = 52429;
  localparam longint NS = 65536;
  localparam longint HALF_PERIOD = 8000;

  typedef struct {
    longint t1_sec;
    longint t1_sub;
    longint t2_sec;
    longint t2_sub;
    longint t3_sec;
    longint t3_sub;
    longint t4_sec;
    longint t4_sub;
    longint cf_ms;
    longint cf_sm;
    longint peer_dtx;
    longint peer_drx;
    longint peer_slide;
  } record_t;

  typedef struct {
    bit     reject;
    longint delay_ms;
    longint fiber_mm;
    longint offset_sec;
    longint offset_sub;
    bit     is_large;
    longint cycle_phase;
    longint t2_sec;
    longint t2_sub;
    longint setpoint14;
    longint setpoint10;
  } result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [31:0] cfg_dtx = '0;
  logic [31:0] cfg_drx = '0;
  logic [31:0] cfg_alpha = '0;
  logic cfg_alpha_wr = 1'b0;
  logic [3:0] cfg_median_n = 4'd1;
  logic [31:0] cfg_bound = 32'hFFFF_FFFF;
  logic [4:0] bitslide = '0;
  logic role_master = 1'b0;
  logic [31:0] cfg_trim = '0;
  logic [31:0] peer_trim = '0;
  logic peer_trim_valid = 1'b0;
  logic rec_valid = 1'b0;
  logic rec_ready;
  logic rec_ready10;
  logic [93:0] t1 = '0;
  logic [93:0] t2 = '0;
  logic [93:0] t3 = '0;
  logic [93:0] t4 = '0;
  logic [63:0] cf_ms = '0;
  logic [63:0] cf_sm = '0;
  logic [31:0] peer_dtx = '0;
  logic [31:0] peer_drx = '0;
  logic [4:0] peer_slide = '0;

  logic cal_valid;
  logic cal_reject;
  logic [63:0] delay_ms;
  logic [63:0] fiber_mm;
  logic [47:0] offset_sec;
  logic [63:0] offset_sub;
  logic offset_large;
  logic [19:0] cycle_phase;
  logic [93:0] cal_t2;
  logic [13:0] setpoint;
  logic setpoint_valid;
  logic setpoint_upd;
  logic ratio_busy;
  logic ratio_done;

  logic cal_valid10;
  logic cal_reject10;
  logic [63:0] delay_ms10;
  logic [63:0] fiber_mm10;
  logic [47:0] offset_sec10;
  logic [63:0] offset_sub10;
  logic offset_large10;
  logic [19:0] cycle_phase10;
  logic [93:0] cal_t2_10;
  logic [9:0] setpoint10;
  logic setpoint_valid10;
  logic setpoint_upd10;
  logic ratio_busy10;
  logic ratio_done10;

  always #(HALF_PERIOD * 1ps) clk = ~clk;

  vp_cal #(
      .VP_DMTD_LOG2(14)
  ) dut (
      .clk_ref_i           (clk),
      .rst_ref_n_i         (rst_n),
      .cfg_dtx_i           (cfg_dtx),
      .cfg_drx_i           (cfg_drx),
      .cfg_alpha_i         (cfg_alpha),
      .cfg_alpha_wr_i      (cfg_alpha_wr),
      .cfg_median_n_i      (cfg_median_n),
      .cfg_outlier_bound_i (cfg_bound),
      .link_bitslide_i     (bitslide),
      .cfg_role_master_i   (role_master),
      .cfg_trim_i          (cfg_trim),
      .peer_trim_i         (peer_trim),
      .peer_trim_valid_i   (peer_trim_valid),
      .rec_valid_i         (rec_valid),
      .rec_ready_o         (rec_ready),
      .rec_t1_i            (t1),
      .rec_t2_i            (t2),
      .rec_t3_i            (t3),
      .rec_t4_i            (t4),
      .rec_cf_ms_i         (cf_ms),
      .rec_cf_sm_i         (cf_sm),
      .rec_peer_dtx_i      (peer_dtx),
      .rec_peer_drx_i      (peer_drx),
      .rec_peer_slide_i    (peer_slide),
      .cal_valid_o         (cal_valid),
      .cal_reject_o        (cal_reject),
      .cal_delay_ms_o      (delay_ms),
      .cal_fiber_mm_o      (fiber_mm),
      .cal_offset_sec_o    (offset_sec),
      .cal_offset_sub_o    (offset_sub),
      .cal_offset_large_o  (offset_large),
      .cal_cycle_phase_o   (cycle_phase),
      .cal_t2_o            (cal_t2),
      .cal_setpoint_o      (setpoint),
      .cal_setpoint_valid_o(setpoint_valid),
      .cal_setpoint_upd_o  (setpoint_upd),
      .cal_ratio_busy_o    (ratio_busy),
      .cal_ratio_done_o    (ratio_done)
  );

  vp_cal #(
      .VP_DMTD_LOG2(10)
  ) dut10 (
      .clk_ref_i           (clk),
      .rst_ref_n_i         (rst_n),
      .cfg_dtx_i           (cfg_dtx),
      .cfg_drx_i           (cfg_drx),
      .cfg_alpha_i         (cfg_alpha),
      .cfg_alpha_wr_i      (cfg_alpha_wr),
      .cfg_median_n_i      (cfg_median_n),
      .cfg_outlier_bound_i (cfg_bound),
      .link_bitslide_i     (bitslide),
      .cfg_role_master_i   (role_master),
      .cfg_trim_i          (cfg_trim),
      .peer_trim_i         (peer_trim),
      .peer_trim_valid_i   (peer_trim_valid),
      .rec_valid_i         (rec_valid),
      .rec_ready_o         (rec_ready10),
      .rec_t1_i            (t1),
      .rec_t2_i            (t2),
      .rec_t3_i            (t3),
      .rec_t4_i            (t4),
      .rec_cf_ms_i         (cf_ms),
      .rec_cf_sm_i         (cf_sm),
      .rec_peer_dtx_i      (peer_dtx),
      .rec_peer_drx_i      (peer_drx),
      .rec_peer_slide_i    (peer_slide),
      .cal_valid_o         (cal_valid10),
      .cal_reject_o        (cal_reject10),
      .cal_delay_ms_o      (delay_ms10),
      .cal_fiber_mm_o      (fiber_mm10),
      .cal_offset_sec_o    (offset_sec10),
      .cal_offset_sub_o    (offset_sub10),
      .cal_offset_large_o  (offset_large10),
      .cal_cycle_phase_o   (cycle_phase10),
      .cal_t2_o            (cal_t2_10),
      .cal_setpoint_o      (setpoint10),
      .cal_setpoint_valid_o(setpoint_valid10),
      .cal_setpoint_upd_o  (setpoint_upd10),
      .cal_ratio_busy_o    (ratio_busy10),
      .cal_ratio_done_o    (ratio_done10)
  );

  // model state
  longint m_ratio;
  longint m_history[$];
  int m_size;
  bit m_have_result;
  longint m_last_peer_dtx;
  longint m_last_fiber_ms;
  longint m_setpoint_slide;
  longint m_setpoint14;
  longint m_setpoint10;

  longint cycle = 0;
  longint errors = 0;
  longint results = 0;
  longint rejects = 0;
  longint updates = 0;
  longint max_latency = 0;
  longint max_reject_latency = 0;
  longint back_to_back = 0;
  longint c_models = 0;
  longint accept_cycle;
  result_t expected;
  bit expect_open = 1'b0;
  longint max_cycles = 3000000;

  function automatic longint sext(longint value, int bits);
    longint sign;
    sign = longint'(1) << (bits - 1);
    value = value & ((longint'(1) << bits) - 1);
    return (value ^ sign) - sign;
  endfunction

  function automatic longint ratio_of(logic [31:0] alpha);
    logic signed [127:0] a;
    logic signed [127:0] num;
    logic signed [127:0] den;
    logic signed [127:0] q;
    a = 128'($signed(alpha));
    num = ((128'sd1 <<< 32) + a) <<< 35;
    den = (128'sd1 <<< 33) + a;
    q = num / den;
    return longint'((q + 1) >>> 1);
  endfunction

  function automatic longint diff_same(longint a_sec, longint a_sub, longint b_sec, longint b_sub);
    longint sec;
    sec = (a_sec - b_sec) & 64'h0000_FFFF_FFFF_FFFF;
    return sec * S + a_sub - b_sub;
  endfunction

  function automatic longint setpoint_of(longint delay, int log2);
    longint residue;
    residue = delay & 64'hF_FFFF;
    return ((residue + (longint'(1) << (19 - log2))) >> (20 - log2)) & ((longint'(1) << log2) - 1);
  endfunction

  // own trim as vp_tod clamps it
  function automatic longint trim_of();
    longint sum;
    sum = longint'($signed(cfg_trim));
    if (!role_master && peer_trim_valid) sum += longint'($signed(peer_trim));
    if (sum > 524287) sum = 524287;
    if (sum < -524288) sum = -524288;
    return sum;
  endfunction

  function automatic longint median_of(longint values[$]);
    longint sorted[$];
    sorted = values;
    sorted.sort();
    return sorted[(sorted.size() - 1) / 2];
  endfunction

  // expected outcome of one record, updating the model history
  function automatic result_t model_record(record_t r);
    result_t out;
    longint d41;
    longint d32;
    longint delay_mm;
    longint drx_m;
    longint drx_s;
    longint fiber;
    longint med_before;
    longint m;
    logic signed [127:0] product;
    longint fiber_ms;
    longint sd;
    longint u;
    longint cycles;
    int size;

    size = int'(cfg_median_n) | 1;
    if (size != m_size) begin
      m_history.delete();
      m_size = size;
    end

    d41 = diff_same(r.t4_sec, r.t4_sub, r.t1_sec, r.t1_sub);
    d32 = diff_same(r.t3_sec, r.t3_sub, r.t2_sec, r.t2_sub);
    delay_mm = d41 - d32 - r.cf_ms - r.cf_sm;
    drx_m = r.peer_drx + r.peer_slide * UI_SUB;
    drx_s = longint'(cfg_drx) + longint'(bitslide) * UI_SUB;
    fiber = delay_mm - (r.peer_dtx + drx_m + longint'(cfg_dtx) + drx_s);

    out.reject = 1'b0;
    if (m_history.size() == size) begin
      logic signed [127:0] spread;
      med_before = median_of(m_history);
      spread = 128'(fiber) - 128'(med_before);
      if (spread > 128'(longint'(cfg_bound)) || spread < -128'(longint'(cfg_bound))) out.reject = 1'b1;
      void'(m_history.pop_front());
    end
    m_history.push_back(fiber);
    if (out.reject) return out;

    m = median_of(m_history);
    product = 128'(m) * 128'(m_ratio) + (128'sd1 <<< 33);
    fiber_ms = longint'(product >>> 34);
    out.delay_ms = r.peer_dtx + fiber_ms + drx_s;
    out.fiber_mm = m;

    sd = sext(r.t2_sec - r.t1_sec, 48);
    u = (r.t2_sub - r.t1_sub) - out.delay_ms - r.cf_ms;
    if (sd >= -1 && sd <= 1) begin
      out.is_large = 1'b0;
      out.offset_sec = 0;
      out.offset_sub = u + sd * S;
    end else begin
      out.is_large = 1'b1;
      if (u < 0) begin
        out.offset_sec = sd - 1;
        out.offset_sub = u + S;
      end else if (u >= S) begin
        out.offset_sec = sd + 1;
        out.offset_sub = u - S;
      end else begin
        out.offset_sec = sd;
        out.offset_sub = u;
      end
    end
    out.offset_sec &= 64'h0000_FFFF_FFFF_FFFF;
    // whole t1 is t1 + cf_ms, and the own cycles from its edge to t3 carry the trim
    cycles = (d32 + out.delay_ms + 64'h8_0000) >>> 20;
    out.cycle_phase = ((r.t3_sub & 64'hF_FFFF) - (r.t1_sub & 64'hF_FFFF) - r.cf_ms
        - cycles * trim_of()) & 64'hF_FFFF;
    out.t2_sec = r.t2_sec;
    out.t2_sub = r.t2_sub;
    out.setpoint14 = setpoint_of(out.delay_ms, 14);
    out.setpoint10 = setpoint_of(out.delay_ms, 10);

    m_have_result = 1'b1;
    m_last_peer_dtx = r.peer_dtx;
    m_last_fiber_ms = fiber_ms;
    m_setpoint_slide = longint'(bitslide);
    m_setpoint14 = out.setpoint14;
    m_setpoint10 = out.setpoint10;
    return out;
  endfunction

  function automatic longint rnd(longint low, longint high);
    return low + longint'({$urandom, $urandom} % 64'(high - low + 1));
  endfunction

  // the C model must give what the bench arithmetic gives
  task automatic check_c_model(result_t want);
    longint c_delay;
    longint c_fiber;
    longint c_sec;
    longint c_sub;
    int c_large;
    int c_cycle;
    int c_setpoint;
    int c_valid;
    for (int id = 0; id < 2; id++) begin
      vpm_cal_trim(id, int'(role_master), int'(cfg_trim), int'(peer_trim), int'(peer_trim_valid));
      c_valid = vpm_cal_record(id, int'(cfg_dtx), int'(cfg_drx), int'(cfg_median_n), int'(cfg_bound),
                               t1, t2, t3, t4, longint'(cf_ms), longint'(cf_sm), int'(peer_dtx),
                               int'(peer_drx), int'(peer_slide), int'(bitslide), c_delay, c_fiber,
                               c_sec, c_sub, c_large, c_cycle, c_setpoint);
      if (c_valid == int'(want.reject)) begin
        fail($sformatf("C model valid %0d, bench reject %0b", c_valid, want.reject));
      end else if (c_valid != 0) begin
        if (c_delay != want.delay_ms || c_fiber != want.fiber_mm
            || (c_sec & 64'h0000_FFFF_FFFF_FFFF) != want.offset_sec || c_sub != want.offset_sub
            || c_large != int'(want.is_large) || longint'(c_cycle) != want.cycle_phase
            || longint'(c_setpoint) != (id == 0 ? want.setpoint14 : want.setpoint10))
          fail($sformatf("C model %0d differs: delay %0d fiber %0d sec %0d sub %0d setpoint %0d",
                         id, c_delay, c_fiber, c_sec, c_sub, c_setpoint));
      end
      c_models++;
    end
  endtask

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic record_t current_record();
    record_t r;
    r.t1_sec = longint'(t1[93:46]);
    r.t1_sub = longint'(t1[45:0]);
    r.t2_sec = longint'(t2[93:46]);
    r.t2_sub = longint'(t2[45:0]);
    r.t3_sec = longint'(t3[93:46]);
    r.t3_sub = longint'(t3[45:0]);
    r.t4_sec = longint'(t4[93:46]);
    r.t4_sub = longint'(t4[45:0]);
    r.cf_ms = longint'(cf_ms);
    r.cf_sm = longint'(cf_sm);
    r.peer_dtx = longint'(peer_dtx);
    r.peer_drx = longint'(peer_drx);
    r.peer_slide = longint'(peer_slide);
    return r;
  endfunction

  // scoreboard
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
      if (rec_ready != rec_ready10) fail("the two instances differ in rec_ready");

      if (cal_valid || cal_reject) begin
        longint latency;
        latency = cycle - accept_cycle;
        if (!expect_open) begin
          fail("answer without a record");
        end else if (cal_reject != expected.reject) begin
          fail($sformatf("reject %0b expected %0b", cal_reject, expected.reject));
        end else if (cal_valid) begin
          if (longint'(delay_ms) != expected.delay_ms)
            fail($sformatf("delay_ms %0d expected %0d", $signed(delay_ms), expected.delay_ms));
          if (longint'(fiber_mm) != expected.fiber_mm)
            fail($sformatf("fiber_mm %0d expected %0d", $signed(fiber_mm), expected.fiber_mm));
          if (offset_large != expected.is_large) fail("offset large flag");
          if (longint'(offset_sec) != expected.offset_sec)
            fail($sformatf("offset_sec %0d expected %0d", offset_sec, expected.offset_sec));
          if (longint'(offset_sub) != expected.offset_sub)
            fail($sformatf("offset_sub %0d expected %0d", $signed(offset_sub), expected.offset_sub));
          if (longint'(cycle_phase) != expected.cycle_phase) fail("cycle phase");
          if (cal_t2 != {expected.t2_sec[47:0], expected.t2_sub[45:0]}) fail("t2");
          if (!setpoint_upd || !setpoint_valid) fail("setpoint not loaded with the result");
          if (longint'(setpoint) != expected.setpoint14)
            fail($sformatf("setpoint %0d expected %0d", setpoint, expected.setpoint14));
          if (longint'(setpoint10) != expected.setpoint10)
            fail($sformatf("setpoint at LOG2 10 %0d expected %0d", setpoint10, expected.setpoint10));
          if (latency > max_latency) max_latency = latency;
          results++;
        end else begin
          if (latency > max_reject_latency) max_reject_latency = latency;
          rejects++;
        end
        if ({cal_valid, cal_reject, delay_ms, fiber_mm, offset_sec, offset_sub, offset_large,
             cycle_phase, cal_t2} != {cal_valid10, cal_reject10, delay_ms10, fiber_mm10,
             offset_sec10, offset_sub10, offset_large10, cycle_phase10, cal_t2_10})
          fail("the two instances differ");
        expect_open = 1'b0;
      end

      if (setpoint_upd) updates++;

      if (rec_valid && rec_ready) begin
        if (expect_open) fail("record taken while one is open");
        if (cal_valid || cal_reject) back_to_back++;
        expected = model_record(current_record());
        check_c_model(expected);
        expect_open = 1'b1;
        accept_cycle = cycle;
      end
    end
  end

  // the recompute samples the bit slide and drx two cycles before its load
  longint slide_hist[4];
  longint drx_hist[4];

  always @(posedge clk) begin
    slide_hist[cycle%4] <= longint'(bitslide);
    drx_hist[cycle%4]   <= longint'(cfg_drx);
    if (rst_n && setpoint_upd && !cal_valid) begin
      longint delay;
      longint slide;
      slide = slide_hist[(cycle-2)%4];
      delay = m_last_peer_dtx + m_last_fiber_ms + drx_hist[(cycle-2)%4] + slide * UI_SUB;
      if (longint'(setpoint) != setpoint_of(delay, 14) || longint'(setpoint10) != setpoint_of(delay, 10))
        fail($sformatf("recomputed setpoint %0d expected %0d", setpoint, setpoint_of(delay, 14)));
      if (!m_have_result) fail("setpoint recomputed before any result");
      for (int id = 0; id < 2; id++) begin
        int c_setpoint;
        void'(vpm_cal_slide(id, int'(drx_hist[(cycle-2)%4]), int'(slide), c_setpoint));
        if (longint'(c_setpoint) != setpoint_of(delay, id == 0 ? 14 : 10))
          fail($sformatf("C model %0d recomputed setpoint %0d", id, c_setpoint));
      end
      m_setpoint_slide = slide;
      m_setpoint14 = setpoint_of(delay, 14);
      m_setpoint10 = setpoint_of(delay, 10);
    end
  end

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_model();
    m_history.delete();
    m_size = 0;
    m_have_result = 1'b0;
    m_ratio = ratio_of(cfg_alpha);
    expect_open = 1'b0;
    vpm_cal_init(0, 14, int'(cfg_alpha));
    vpm_cal_init(1, 10, int'(cfg_alpha));
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!rec_ready) begin
      @(negedge clk);
      guard++;
      if (guard > 200) begin
        fail("rec_ready stays low");
        return;
      end
    end
  endtask

  task automatic stamp(output logic [93:0] value, input longint sec, input longint sub);
    value = {sec[47:0], sub[45:0]};
  endtask

  // time plus a sub-second amount, normalized
  task automatic advance(input longint sec, input longint sub, input longint amount,
                         output longint out_sec, output longint out_sub);
    out_sub = sub + amount;
    out_sec = sec;
    while (out_sub >= S) begin
      out_sub -= S;
      out_sec += 1;
    end
    while (out_sub < 0) begin
      out_sub += S;
      out_sec -= 1;
    end
  endtask

  // an exchange with master time ms.msub at t1, slave offset, one-way delays
  task automatic send(longint m_sec, longint m_sub, longint offset, longint fwd, longint back,
                      longint gap, longint cf_fwd = 0, longint cf_back = 0);
    longint s1;
    longint u1;
    longint s2;
    longint u2;
    longint s3;
    longint u3;
    longint s4;
    longint u4;
    // t2 = t1 + fwd + offset (slave clock), t3 = t2 + gap, t4 = t3 - offset + back
    advance(m_sec, m_sub, fwd + offset, s2, u2);
    advance(s2, u2, gap, s3, u3);
    advance(s3, u3, back - offset, s4, u4);
    wait_idle();
    stamp(t1, m_sec, m_sub);
    stamp(t2, s2, u2);
    stamp(t3, s3, u3);
    stamp(t4, s4, u4);
    cf_ms = cf_fwd;
    cf_sm = cf_back;
    rec_valid = 1'b1;
    @(posedge clk);
    while (!rec_ready) @(posedge clk);
    @(negedge clk);
    rec_valid = 1'b0;
    t1 = {$urandom, $urandom, $urandom};
    t4 = {$urandom, $urandom, $urandom};
  endtask

  task automatic write_alpha(longint alpha);
    cfg_alpha = alpha[31:0];
    cfg_alpha_wr = 1'b1;
    cycles(1);
    cfg_alpha_wr = 1'b0;
    m_ratio = ratio_of(cfg_alpha);
    vpm_cal_alpha(0, int'(cfg_alpha));
    vpm_cal_alpha(1, int'(cfg_alpha));
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) fail(what);
  endtask

  // tests
  task automatic test_basic();
    cfg_median_n = 4'd1;
    // 5 us each way, no offset, stamps across a second: 5000 ns exactly
    send(10, S - 3000 * NS, 0, 5000 * NS, 5000 * NS, 1000 * NS);
    wait_idle();
    expect_true(delay_ms == 64'(5000 * NS), "basic delay of 5000 ns");
    expect_true(offset_sub == 0 && !offset_large, "basic zero offset");
    expect_true(setpoint == 14'd8192, "basic setpoint of 8 ns");

    // offset, corrections and fixed delays
    cfg_dtx = 32'd300 * NS;
    cfg_drx = 32'd200 * NS;
    peer_dtx = 32'd250 * NS;
    peer_drx = 32'd150 * NS;
    peer_slide = 5'd7;
    bitslide = 5'd12;
    send(1234, 777 * NS + 5, -123456789, 20000 * NS + 4321, 20000 * NS + 999, 3000 * NS, 77, -55);
    send(1234, S - 1, 50 * NS, 8 * NS, 9 * NS, 16 * NS);
    send(1234, S - 1, -(S / 2), 8 * NS, 9 * NS, 16 * NS);
    wait_idle();
    bitslide = 5'd0;
    cycles(5);
    expect_true(results >= 4, "basic results");
  endtask

  task automatic test_rollover();
    cfg_median_n = 4'd1;
    // stamps with ns and fraction at their top, and seconds moving in every stamp
    for (int i = 0; i < 40; i++) begin
      send(100 + i, S - 1 - rnd(0, 3000), rnd(0, 2000) - 1000,
           rnd(1, 65536 * 40), rnd(1, 65536 * 40), rnd(0, 65536 * 40));
    end
    wait_idle();
  endtask

  task automatic test_large();
    cfg_median_n = 4'd1;
    // master near 1.7e9 s, slave at 0: far ahead of the 64-bit form
    send(1_700_000_000, 123_456_789 * NS, -(1_700_000_000 * S) - 123_456_789 * NS + 1000 * NS,
         10000 * NS, 10000 * NS, 2000 * NS);
    wait_idle();
    expect_true(offset_large == 1'b1, "large offset flagged");
    // the other way, and just outside and inside one second
    send(5, 1000, 1_700_000_000 * S, 10000 * NS, 10000 * NS, 2000 * NS);
    send(5, 1000, 2 * S + 5, 10000 * NS, 10000 * NS, 2000 * NS);
    send(5, 1000, S + 5, 10000 * NS, 10000 * NS, 2000 * NS);
    send(5, S - 1000, -S - 7, 10000 * NS, 10000 * NS, 2000 * NS);
    send(5, 1000, -2 * S + 7, 10 * NS, 10 * NS, 20 * NS, 0, 0);
    send(5, 1000, -2 * S - 10001 * NS, 10000 * NS, 10000 * NS, 2000 * NS);
    // seconds difference of -1 and +1 inside the joined form
    send(5, 1000 * NS, -20000 * NS, 10000 * NS, 10000 * NS, 2000 * NS);
    send(5, S - 1000 * NS, 20000 * NS, 10000 * NS, 10000 * NS, 2000 * NS);
    // a negative correction lifts the sub-second part above one second
    send(5, 100 * NS, 8 * S - 10150 * NS, 10000 * NS, 10000 * NS, 2000 * NS, -30000 * NS, 0);
    wait_idle();
    expect_true(offset_large && offset_sec == 48'd8, "large offset carried into the seconds");
  endtask

  task automatic test_median(int size, int count);
    cfg_median_n = size[3:0];
    cfg_bound = 32'd200 * NS;
    for (int i = 0; i < count; i++) begin
      longint fwd;
      fwd = 40000 * NS + rnd(0, 65536 * 50);
      // one in six is far off, on either side
      if (rnd(0, 5) == 0) fwd += (rnd(0, 1) ? 1 : -1) * 65536 * rnd(150, 2000);
      send(2000 + i, rnd(0, 1000) * NS, rnd(0, 10000) - 5000, fwd,
           40000 * NS + rnd(0, 65536 * 50), 1000 * NS);
    end
    wait_idle();
    cfg_bound = 32'hFFFF_FFFF;
  endtask

  task automatic test_alpha();
    longint values[7] = '{0, 32'h8000_0000, 32'h7FFF_FFFF, 32'h0000_1234, 32'hFFFF_0000, 32'h4000_0000,
                          32'hC000_0001};
    cfg_median_n = 4'd1;
    foreach (values[i]) begin
      longint start;
      wait_idle();
      write_alpha(values[i]);
      expect_true(ratio_busy == 1'b1, "busy after an alpha write");
      start = cycle;
      while (!ratio_done) @(negedge clk);
      expect_true(cycle - start == 35, $sformatf("division took %0d cycles", cycle - start + 1));
      send(3000 + i, 0, 777, 30000 * NS + i, 20000 * NS, 1000 * NS);
    end

    // long delays make the last bit of the ratio visible
    for (int i = 0; i < 24; i++) begin
      wait_idle();
      write_alpha(rnd(0, 64'hFFFF_FFFF));
      send(3050 + i, 0, 0, 20_000_000 * NS + rnd(0, 65536 * 1000), 20_000_000 * NS, 1000 * NS);
    end

    // a second write during a division restarts it
    wait_idle();
    write_alpha(32'h1000_0000);
    cycles(10);
    write_alpha(-32'sh0800_0000);
    cycles(20);
    expect_true(ratio_busy == 1'b1, "busy after a restart");
    send(3100, 0, 0, 30000 * NS, 20000 * NS, 1000 * NS);

    // a record taken in the cycle of the write keeps the old ratio
    wait_idle();
    stamp(t1, 3200, 0);
    stamp(t2, 3200, 30000 * NS);
    stamp(t3, 3200, 31000 * NS);
    stamp(t4, 3200, 51000 * NS);
    cf_ms = 0;
    cf_sm = 0;
    rec_valid = 1'b1;
    cfg_alpha = 32'h2000_0000;
    cfg_alpha_wr = 1'b1;
    cycles(1);
    rec_valid = 1'b0;
    cfg_alpha_wr = 1'b0;
    m_ratio = ratio_of(cfg_alpha);
    vpm_cal_alpha(0, int'(cfg_alpha));
    vpm_cal_alpha(1, int'(cfg_alpha));
    wait_idle();
    write_alpha(0);
  endtask

  task automatic test_slide();
    cfg_median_n = 4'd3;
    cfg_drx = 32'd123 * NS + 17;
    send(4000, 0, 0, 33333 * NS, 33333 * NS, 1000 * NS);
    send(4001, 0, 0, 33333 * NS, 33333 * NS, 1000 * NS);
    wait_idle();
    for (int i = 0; i < 20; i++) begin
      bitslide = rnd(0, 19);
      cycles(8);
      if (longint'(bitslide) != m_setpoint_slide) fail("slide not taken");
    end
    // a change while a record is in flight
    fork
      send(4002, 0, 0, 33333 * NS, 33333 * NS, 1000 * NS);
      begin
        cycles(3);
        bitslide = bitslide + 5'd3;
      end
    join
    wait_idle();
    cycles(10);
    expect_true(updates > 20, "setpoint updates");
  endtask

  task automatic test_setpoint_edges();
    cfg_median_n = 4'd1;
    cfg_dtx = 0;
    cfg_drx = 0;
    peer_dtx = 0;
    peer_drx = 0;
    peer_slide = 0;
    bitslide = 0;
    // one-way delays just under 16 ns multiples, just over, and at half steps
    send(5000, 0, 0, 1000 * 16 * NS - 1, 1000 * 16 * NS - 1, 100 * NS);
    send(5001, 0, 0, 1000 * 16 * NS + 1, 1000 * 16 * NS + 1, 100 * NS);
    send(5002, 0, 0, 1000 * 16 * NS - 32, 1000 * 16 * NS - 32, 100 * NS);
    send(5003, 0, 0, 1000 * 16 * NS - 31, 1000 * 16 * NS - 31, 100 * NS);
    send(5004, 0, 0, 1000 * 16 * NS + 32, 1000 * 16 * NS + 32, 100 * NS);
    send(5005, 0, 0, 1000 * 16 * NS + 31, 1000 * 16 * NS + 31, 100 * NS);
    send(5006, 0, 0, 1000 * 16 * NS - 512, 1000 * 16 * NS - 512, 100 * NS);
    wait_idle();
  endtask

  task automatic test_size_change();
    cfg_median_n = 4'd5;
    for (int i = 0; i < 7; i++) send(6000 + i, 0, 0, (1000 + i) * NS, 1000 * NS, 100 * NS);
    cfg_median_n = 4'd6;
    for (int i = 0; i < 9; i++) send(6100 + i, 0, 0, (2000 - i) * NS, 1000 * NS, 100 * NS);
    cfg_median_n = 4'd0;
    for (int i = 0; i < 3; i++) send(6200 + i, 0, 0, (3000 - i) * NS, 1000 * NS, 100 * NS);
    wait_idle();
  endtask

  task automatic test_reset();
    cfg_median_n = 4'd3;
    for (int i = 0; i < 4; i++) send(7000 + i, 0, 0, 9000 * NS, 9000 * NS, 100 * NS);
    // a reset with a record in flight
    fork
      send(7010, 0, 0, 9000 * NS, 9000 * NS, 100 * NS);
      begin
        cycles(6);
        rst_n = 1'b0;
        cycles(2);
        reset_model();
        rst_n = 1'b1;
      end
    join
    // no record during the first division, then an empty history
    for (int i = 0; i < 36; i++) begin
      if (rec_ready) fail("rec_ready during the division after reset");
      cycles(1);
    end
    send(7020, 0, 0, 1000 * NS, 1000 * NS, 100 * NS);
    send(7021, 0, 0, 90000 * NS, 90000 * NS, 100 * NS);
    wait_idle();
  endtask

  task automatic test_trim();
    longint trims[6] = '{1, -1, 105, -3000, 600000, -700000};
    cfg_median_n = 4'd1;
    cfg_dtx = 32'd300 * NS;
    cfg_drx = 32'd200 * NS;
    peer_dtx = 32'd250 * NS;
    peer_drx = 32'd150 * NS;
    // master trim alone, own trim alone, both, and sums past the clamp
    foreach (trims[i]) begin
      peer_trim = trims[i][31:0];
      peer_trim_valid = 1'b1;
      cfg_trim = '0;
      send(8000 + i, rnd(0, 999_999) * NS, rnd(0, 65536 * 16) - 65536 * 8, 10000 * NS + rnd(0, 9999),
           10000 * NS, rnd(100, 1_000_000) * NS, rnd(0, 65536 * 50), rnd(0, 65536 * 50));
      cfg_trim = trims[(i + 1) % 6][31:0];
      send(8100 + i, rnd(0, 999_999) * NS, rnd(0, 65536 * 16), 5000 * NS, 5000 * NS + rnd(0, 9999),
           rnd(100, 2_000_000) * NS);
    end
    cfg_trim = 32'h7FFF_FFFF;
    peer_trim = 32'h7FFF_FFFF;
    send(8200, 0, 777, 20000 * NS, 20000 * NS, 300_000 * NS);
    cfg_trim = 32'h8000_0000;
    peer_trim = 32'h8000_0000;
    send(8201, 0, -777, 20000 * NS, 20000 * NS, 300_000 * NS);
    // the peer trim is not used without its valid flag or in a master
    cfg_trim = 32'd3;
    peer_trim = 32'd40;
    peer_trim_valid = 1'b0;
    send(8202, 0, 0, 20000 * NS, 20000 * NS, 700_000 * NS);
    peer_trim_valid = 1'b1;
    role_master = 1'b1;
    send(8203, 0, 0, 20000 * NS, 20000 * NS, 700_000 * NS);
    role_master = 1'b0;
    // random trims and gaps, the trim changed while a record is in flight
    for (int i = 0; i < 40; i++) begin
      cfg_trim = 32'(rnd(-200, 200));
      peer_trim = 32'(rnd(-200, 200));
      peer_trim_valid = rnd(0, 3) != 0;
      fork
        send(8300 + i, rnd(0, 999_999) * NS + rnd(0, 65535), rnd(0, 65536 * 40) - 65536 * 20,
             rnd(1, 65536 * 60000), rnd(1, 65536 * 60000), rnd(0, 65536 * 3_000_000),
             rnd(0, 65536 * 100), rnd(0, 65536 * 100));
        begin
          cycles(int'(rnd(0, 20)));
          cfg_trim = 32'(rnd(-200, 200));
        end
      join
    end
    wait_idle();
    cfg_trim = '0;
    peer_trim = '0;
    peer_trim_valid = 1'b0;
    cfg_dtx = '0;
    cfg_drx = '0;
    peer_dtx = '0;
    peer_drx = '0;
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles(3);
    reset_model();
    rst_n = 1'b1;
    cycles(40);

    if (test == "basic" || test == "all") test_basic();
    if (test == "rollover" || test == "all") test_rollover();
    if (test == "large" || test == "all") test_large();
    if (test == "median" || test == "all") begin
      test_median(1, 20);
      test_median(3, 40);
      test_median(7, 60);
      test_median(15, 120);
    end
    if (test == "median_sizes") begin
      test_median(5, 40);
      test_median(9, 80);
      test_median(11, 90);
      test_median(13, 100);
    end
    if (test == "alpha" || test == "all") test_alpha();
    if (test == "slide" || test == "all") test_slide();
    if (test == "setpoint" || test == "all") test_setpoint_edges();
    if (test == "size" || test == "all") test_size_change();
    if (test == "reset" || test == "all") test_reset();
    if (test == "trim" || test == "all") test_trim();

    wait_idle();
    cycles(5);
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS cal %s: %0d results, %0d rejects, %0d setpoint loads, latency %0d (reject %0d), %0d taken with an answer, %0d C model records",
             test, results, rejects, updates, max_latency, max_reject_latency, back_to_back, c_models);
    $finish;
  end

endmodule
