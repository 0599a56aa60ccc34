module tb_dmtd;

  timeunit 1fs; timeprecision 1fs;

  localparam real REF_PERIOD_FS = 16.0e6;
  localparam real EXT_PERIOD_FS = 100.0e6;
  localparam int NUM_DUTS = 3;

  // run options
  string test_name;
  int unsigned seed;
  int log2;
  int noext;
  int hyst;
  int avg_log2;
  int loc_code;
  real jitter_ps;
  real ext_jitter_ps;
  real rx_ppm;
  real raw_tol_ps;
  real avg_tol_ps;
  real ext_raw_tol_ps;
  real ext_avg_tol_ps;
  longint max_ref_cycles;
  int sel;

  int n_steps;
  real step_fs;
  real unit_fs;

  // clocks
  logic ref_clk = 1'b0;
  logic rx_clk = 1'b0;
  logic ext_clk = 1'b0;
  logic hlp_clk = 1'b0;
  real jitter_fs;
  real ext_jitter_fs;
  real hlp_nominal_fs;
  real hlp_period_fs;
  real hlp_t0;
  longint hlp_k;
  real rx_period_fs;
  real rx_phase_fs;
  bit rx_stop;
  real ref_shift_fs;
  bit hlp_stop;
  real ext_phase_fs;
  bit clocks_on;

  bit [63:0] rng_state[4];

  // ref-domain stimulus
  logic rst_dmtd_raw_n = 1'b1;
  logic rst_ref_raw_n = 1'b1;
  logic [7:0] cfg_hyst;
  logic [3:0] cfg_avg_log2;
  logic link_up;
  logic [7:0] link_epoch;
  logic hlp_locked;
  logic [15:0] loc_last;

  // per-build outputs
  logic clk_dmtd_a[NUM_DUTS];
  logic clk_ref_a[NUM_DUTS];
  logic rst_dmtd_n_a[NUM_DUTS];
  logic rst_ref_n_a[NUM_DUTS];
  logic smp_valid_a[NUM_DUTS];
  logic [23:0] smp_ref_tag_a[NUM_DUTS];
  logic [23:0] smp_ref_period_a[NUM_DUTS];
  logic smp_ref_slip_a[NUM_DUTS];
  logic smp_rx_ok_a[NUM_DUTS];
  logic [13:0] smp_rx_phase_a[NUM_DUTS];
  logic [23:0] smp_rx_period_a[NUM_DUTS];
  logic smp_rx_slip_a[NUM_DUTS];
  logic smp_ext_ok_a[NUM_DUTS];
  logic [13:0] smp_ext_phase_a[NUM_DUTS];
  logic [23:0] smp_ext_period_a[NUM_DUTS];
  logic smp_ext_slip_a[NUM_DUTS];
  logic [17:0] rx_avg_a[NUM_DUTS];
  logic rx_avg_valid_a[NUM_DUTS];
  logic [7:0] rx_avg_epoch_a[NUM_DUTS];
  logic [17:0] ext_avg_a[NUM_DUTS];
  logic ext_avg_valid_a[NUM_DUTS];
  logic rx_stamp_fine_a[NUM_DUTS];
  logic [1:0] rx_stamp_sel_a[NUM_DUTS];
  logic [19:0] rx_stamp_phase_a[NUM_DUTS];
  logic [7:0] rx_stamp_epoch_a[NUM_DUTS];
  logic rx_stamp_calm_a[NUM_DUTS];
  logic dmtd_up_a[NUM_DUTS];

  // selected build
  logic rst_dmtd_n;
  logic rst_ref_n;
  logic smp_valid;
  logic [23:0] smp_ref_tag;
  logic [23:0] smp_ref_period;
  logic smp_ref_slip;
  logic smp_rx_ok;
  logic [13:0] smp_rx_phase;
  logic [23:0] smp_rx_period;
  logic smp_rx_slip;
  logic smp_ext_ok;
  logic [13:0] smp_ext_phase;
  logic [23:0] smp_ext_period;
  logic smp_ext_slip;
  logic [17:0] rx_avg;
  logic rx_avg_valid;
  logic [7:0] rx_avg_epoch;
  logic [17:0] ext_avg;
  logic ext_avg_valid;
  logic rx_stamp_fine;
  logic [1:0] rx_stamp_sel;
  logic [19:0] rx_stamp_phase;
  logic [7:0] rx_stamp_epoch;
  logic rx_stamp_calm;
  logic dmtd_up;

  // monitor state
  longint ref_cycles;
  longint sample_count;
  longint rx_ok_count;
  longint rx_missing_count;
  longint ext_ok_count;
  bit raw_check_rx;
  bit raw_check_ext;
  bit slip_check_ref;
  bit slip_check_rx;
  bit slip_check_ext;
  bit zero_check_ext;
  real worst_raw_ps;
  real worst_ext_raw_ps;
  real worst_avg_ps;
  real worst_ext_avg_ps;
  int errors;
  longint ref_slips;
  longint ref_slips_rx_ok;
  longint rx_slips;
  longint ext_slips;
  longint samples_since_mark;
  longint last_record_cycle;

  // random numbers
  function automatic real uniform(int stream);
    bit [63:0] x;
    x = rng_state[stream];
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    rng_state[stream] = x;
    return (real'(x >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gauss(int stream, real sd);
    real u1;
    real u2;
    if (sd <= 0.0) return 0.0;
    u1 = uniform(stream);
    u2 = uniform(stream);
    return sd * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real wrap(real value, real range);
    real r;
    r = value - range * $floor(value / range);
    if (r >= range / 2.0) r -= range;
    return r;
  endfunction

  task automatic wait_until(real t);
    longint target;
    longint now;
    now = longint'($time);
    target = longint'($floor(t + 0.5));
    if (target <= now) target = now + 1;
    #(target - now);
  endtask

  // clock generators
  initial begin : ref_gen
    longint k;
    real base;
    wait (clocks_on);
    k = 0;
    forever begin
      base = real'(k) * REF_PERIOD_FS + ref_shift_fs;
      wait_until(base + gauss(0, jitter_fs));
      ref_clk = 1'b1;
      wait_until(base + REF_PERIOD_FS / 2.0 + gauss(0, jitter_fs));
      ref_clk = 1'b0;
      k++;
    end
  end

  initial begin : rx_gen
    longint k;
    real base;
    wait (clocks_on);
    k = 0;
    forever begin
      if (rx_stop) begin
        rx_clk = 1'b0;
        wait (!rx_stop);
      end
      base = real'(k) * rx_period_fs + rx_phase_fs;
      if (base + rx_period_fs / 2.0 < $realtime) begin
        k++;
      end else begin
        wait_until(base + gauss(1, jitter_fs));
        rx_clk = 1'b1;
        wait_until(base + rx_period_fs / 2.0 + gauss(1, jitter_fs));
        rx_clk = 1'b0;
        k++;
      end
    end
  end

  initial begin : ext_gen
    longint k;
    real base;
    wait (clocks_on);
    k = 0;
    forever begin
      base = real'(k) * EXT_PERIOD_FS + ext_phase_fs;
      if (base + EXT_PERIOD_FS / 2.0 < $realtime) begin
        k++;
      end else begin
        wait_until(base + gauss(2, ext_jitter_fs));
        ext_clk = 1'b1;
        wait_until(base + EXT_PERIOD_FS / 2.0 + gauss(2, ext_jitter_fs));
        ext_clk = 1'b0;
        k++;
      end
    end
  end

  initial begin : hlp_gen
    real t;
    wait (clocks_on);
    forever begin
      if (hlp_stop) begin
        wait (!hlp_stop);
        hlp_t0 = $realtime;
        hlp_k  = 0;
      end
      t = hlp_t0 + real'(hlp_k) * hlp_period_fs;
      wait_until(t);
      hlp_clk = 1'b1;
      wait_until(t + hlp_period_fs / 2.0);
      hlp_clk = 1'b0;
      hlp_k++;
    end
  end

  task automatic set_helper_ppm(real ppm);
    hlp_t0 = hlp_t0 + real'(hlp_k) * hlp_period_fs;
    hlp_k = 0;
    hlp_period_fs = hlp_nominal_fs / (1.0 + ppm * 1.0e-6);
  endtask

  // builds: 0 is 2^14 with ext, 1 is 2^10 with ext, 2 is 2^14 without ext
  for (genvar i = 0; i < NUM_DUTS; i++) begin : g_clk
    assign clk_dmtd_a[i] = (sel == i) ? hlp_clk : 1'b0;
    assign clk_ref_a[i]  = (sel == i) ? ref_clk : 1'b0;
  end

  tb_dmtd_dut #(
      .VP_EXTREF_EN(1),
      .VP_DMTD_LOG2(14)
  ) u_dut14 (
      .clk_dmtd      (clk_dmtd_a[0]),
      .clk_ref       (clk_ref_a[0]),
      .rst_dmtd_raw_n(rst_dmtd_raw_n),
      .rst_ref_raw_n (rst_ref_raw_n),
      .smp_ref_clk   (ref_clk),
      .smp_rx_clk    (rx_clk),
      .smp_ext_10m   (ext_clk),
      .cfg_hyst      (cfg_hyst),
      .cfg_avg_log2  (cfg_avg_log2),
      .link_up       (link_up),
      .link_epoch    (link_epoch),
      .hlp_locked    (hlp_locked),
      .loc_last      (loc_last),
      .rst_dmtd_n    (rst_dmtd_n_a[0]),
      .rst_ref_n     (rst_ref_n_a[0]),
      .smp_valid     (smp_valid_a[0]),
      .smp_ref_tag   (smp_ref_tag_a[0]),
      .smp_ref_period(smp_ref_period_a[0]),
      .smp_ref_slip  (smp_ref_slip_a[0]),
      .smp_rx_ok     (smp_rx_ok_a[0]),
      .smp_rx_phase  (smp_rx_phase_a[0]),
      .smp_rx_period (smp_rx_period_a[0]),
      .smp_rx_slip   (smp_rx_slip_a[0]),
      .smp_ext_ok    (smp_ext_ok_a[0]),
      .smp_ext_phase (smp_ext_phase_a[0]),
      .smp_ext_period(smp_ext_period_a[0]),
      .smp_ext_slip  (smp_ext_slip_a[0]),
      .rx_avg        (rx_avg_a[0]),
      .rx_avg_valid  (rx_avg_valid_a[0]),
      .rx_avg_epoch  (rx_avg_epoch_a[0]),
      .ext_avg       (ext_avg_a[0]),
      .ext_avg_valid (ext_avg_valid_a[0]),
      .rx_stamp_fine (rx_stamp_fine_a[0]),
      .rx_stamp_sel  (rx_stamp_sel_a[0]),
      .rx_stamp_phase(rx_stamp_phase_a[0]),
      .rx_stamp_epoch(rx_stamp_epoch_a[0]),
      .rx_stamp_calm (rx_stamp_calm_a[0]),
      .dmtd_up       (dmtd_up_a[0])
  );

  tb_dmtd_dut #(
      .VP_EXTREF_EN(1),
      .VP_DMTD_LOG2(10)
  ) u_dut10 (
      .clk_dmtd      (clk_dmtd_a[1]),
      .clk_ref       (clk_ref_a[1]),
      .rst_dmtd_raw_n(rst_dmtd_raw_n),
      .rst_ref_raw_n (rst_ref_raw_n),
      .smp_ref_clk   (ref_clk),
      .smp_rx_clk    (rx_clk),
      .smp_ext_10m   (ext_clk),
      .cfg_hyst      (cfg_hyst),
      .cfg_avg_log2  (cfg_avg_log2),
      .link_up       (link_up),
      .link_epoch    (link_epoch),
      .hlp_locked    (hlp_locked),
      .loc_last      (loc_last),
      .rst_dmtd_n    (rst_dmtd_n_a[1]),
      .rst_ref_n     (rst_ref_n_a[1]),
      .smp_valid     (smp_valid_a[1]),
      .smp_ref_tag   (smp_ref_tag_a[1]),
      .smp_ref_period(smp_ref_period_a[1]),
      .smp_ref_slip  (smp_ref_slip_a[1]),
      .smp_rx_ok     (smp_rx_ok_a[1]),
      .smp_rx_phase  (smp_rx_phase_a[1]),
      .smp_rx_period (smp_rx_period_a[1]),
      .smp_rx_slip   (smp_rx_slip_a[1]),
      .smp_ext_ok    (smp_ext_ok_a[1]),
      .smp_ext_phase (smp_ext_phase_a[1]),
      .smp_ext_period(smp_ext_period_a[1]),
      .smp_ext_slip  (smp_ext_slip_a[1]),
      .rx_avg        (rx_avg_a[1]),
      .rx_avg_valid  (rx_avg_valid_a[1]),
      .rx_avg_epoch  (rx_avg_epoch_a[1]),
      .ext_avg       (ext_avg_a[1]),
      .ext_avg_valid (ext_avg_valid_a[1]),
      .rx_stamp_fine (rx_stamp_fine_a[1]),
      .rx_stamp_sel  (rx_stamp_sel_a[1]),
      .rx_stamp_phase(rx_stamp_phase_a[1]),
      .rx_stamp_epoch(rx_stamp_epoch_a[1]),
      .rx_stamp_calm (rx_stamp_calm_a[1]),
      .dmtd_up       (dmtd_up_a[1])
  );

  tb_dmtd_dut #(
      .VP_EXTREF_EN(0),
      .VP_DMTD_LOG2(14)
  ) u_dut14_noext (
      .clk_dmtd      (clk_dmtd_a[2]),
      .clk_ref       (clk_ref_a[2]),
      .rst_dmtd_raw_n(rst_dmtd_raw_n),
      .rst_ref_raw_n (rst_ref_raw_n),
      .smp_ref_clk   (ref_clk),
      .smp_rx_clk    (rx_clk),
      .smp_ext_10m   (ext_clk),
      .cfg_hyst      (cfg_hyst),
      .cfg_avg_log2  (cfg_avg_log2),
      .link_up       (link_up),
      .link_epoch    (link_epoch),
      .hlp_locked    (hlp_locked),
      .loc_last      (loc_last),
      .rst_dmtd_n    (rst_dmtd_n_a[2]),
      .rst_ref_n     (rst_ref_n_a[2]),
      .smp_valid     (smp_valid_a[2]),
      .smp_ref_tag   (smp_ref_tag_a[2]),
      .smp_ref_period(smp_ref_period_a[2]),
      .smp_ref_slip  (smp_ref_slip_a[2]),
      .smp_rx_ok     (smp_rx_ok_a[2]),
      .smp_rx_phase  (smp_rx_phase_a[2]),
      .smp_rx_period (smp_rx_period_a[2]),
      .smp_rx_slip   (smp_rx_slip_a[2]),
      .smp_ext_ok    (smp_ext_ok_a[2]),
      .smp_ext_phase (smp_ext_phase_a[2]),
      .smp_ext_period(smp_ext_period_a[2]),
      .smp_ext_slip  (smp_ext_slip_a[2]),
      .rx_avg        (rx_avg_a[2]),
      .rx_avg_valid  (rx_avg_valid_a[2]),
      .rx_avg_epoch  (rx_avg_epoch_a[2]),
      .ext_avg       (ext_avg_a[2]),
      .ext_avg_valid (ext_avg_valid_a[2]),
      .rx_stamp_fine (rx_stamp_fine_a[2]),
      .rx_stamp_sel  (rx_stamp_sel_a[2]),
      .rx_stamp_phase(rx_stamp_phase_a[2]),
      .rx_stamp_epoch(rx_stamp_epoch_a[2]),
      .rx_stamp_calm (rx_stamp_calm_a[2]),
      .dmtd_up       (dmtd_up_a[2])
  );

  always_comb begin
    rst_dmtd_n = rst_dmtd_n_a[sel];
    rst_ref_n = rst_ref_n_a[sel];
    smp_valid = smp_valid_a[sel];
    smp_ref_tag = smp_ref_tag_a[sel];
    smp_ref_period = smp_ref_period_a[sel];
    smp_ref_slip = smp_ref_slip_a[sel];
    smp_rx_ok = smp_rx_ok_a[sel];
    smp_rx_phase = smp_rx_phase_a[sel];
    smp_rx_period = smp_rx_period_a[sel];
    smp_rx_slip = smp_rx_slip_a[sel];
    smp_ext_ok = smp_ext_ok_a[sel];
    smp_ext_phase = smp_ext_phase_a[sel];
    smp_ext_period = smp_ext_period_a[sel];
    smp_ext_slip = smp_ext_slip_a[sel];
    rx_avg = rx_avg_a[sel];
    rx_avg_valid = rx_avg_valid_a[sel];
    rx_avg_epoch = rx_avg_epoch_a[sel];
    ext_avg = ext_avg_a[sel];
    ext_avg_valid = ext_avg_valid_a[sel];
    rx_stamp_fine = rx_stamp_fine_a[sel];
    rx_stamp_sel = rx_stamp_sel_a[sel];
    rx_stamp_phase = rx_stamp_phase_a[sel];
    rx_stamp_epoch = rx_stamp_epoch_a[sel];
    rx_stamp_calm = rx_stamp_calm_a[sel];
    dmtd_up = dmtd_up_a[sel];
  end

  // truth
  function automatic real rx_truth_steps();
    return wrap(rx_phase_fs, REF_PERIOD_FS) / step_fs;
  endfunction

  function automatic real ext_truth_steps();
    return wrap(ext_phase_fs, 4.0e6) / step_fs;
  endfunction

  function automatic real steps_to_ps(real steps);
    return steps * step_fs / 1000.0;
  endfunction

  // watchdog and sample monitor, sampled away from the ref edge
  always @(negedge ref_clk) begin
    ref_cycles++;
    if (ref_cycles > max_ref_cycles) begin
      $fatal(1, "FAIL watchdog: %0d ref cycles in test %s", ref_cycles, test_name);
    end
    if (zero_check_ext && (smp_ext_ok || smp_ext_slip || smp_ext_phase != 0 ||
        smp_ext_period != 0 || ext_avg != 0 || ext_avg_valid)) begin
      $error("ext outputs not zero in a build without the ext channel");
      errors++;
    end
    if (smp_valid) monitor_sample();
    stamp_model_step();
  end

  task automatic monitor_sample();
    real err;
    sample_count++;
    if (smp_rx_ok) rx_ok_count++;
    else rx_missing_count++;
    if (smp_ext_ok) ext_ok_count++;
    samples_since_mark++;
    if (smp_rx_ok && !smp_rx_slip && !smp_ref_slip) last_record_cycle = ref_cycles;
    if (smp_ref_slip) ref_slips++;
    if (smp_ref_slip && smp_rx_ok) ref_slips_rx_ok++;
    if (smp_rx_slip) rx_slips++;
    if (smp_ext_slip) ext_slips++;
    if (slip_check_ref && smp_ref_slip) begin
      $error("unexpected ref slip at sample %0d", sample_count);
      errors++;
    end
    if (slip_check_rx && smp_rx_slip) begin
      $error("unexpected rx slip at sample %0d", sample_count);
      errors++;
    end
    if (slip_check_ext && smp_ext_slip) begin
      $error("unexpected ext slip at sample %0d", sample_count);
      errors++;
    end
    if (raw_check_rx && smp_rx_ok && !smp_rx_slip) begin
      err = wrap(real'(smp_rx_phase) - rx_truth_steps(), real'(n_steps));
      if (fabs(steps_to_ps(err)) > worst_raw_ps) worst_raw_ps = fabs(steps_to_ps(err));
      if (fabs(steps_to_ps(err)) > raw_tol_ps) begin
        $error("rx sample %0d off by %0.2f ps (phase %0d, truth %0.2f steps)", sample_count,
               steps_to_ps(err), smp_rx_phase, rx_truth_steps());
        errors++;
      end
    end
    if (raw_check_ext && smp_ext_ok && !smp_ext_slip) begin
      err = wrap(real'(smp_ext_phase) - ext_truth_steps(), real'(n_steps) / 4.0);
      if (fabs(steps_to_ps(err)) > worst_ext_raw_ps) worst_ext_raw_ps = fabs(steps_to_ps(err));
      if (fabs(steps_to_ps(err)) > ext_raw_tol_ps) begin
        $error("ext sample %0d off by %0.2f ps (phase %0d, truth %0.2f steps)", sample_count,
               steps_to_ps(err), smp_ext_phase, ext_truth_steps());
        errors++;
      end
    end
  endtask

  // stamp phase rule of the specification, evaluated on the ports of vp_dmtd
  bit m_usable;
  longint m_phase;
  longint m_slope;
  longint m_age;
  longint m_code;
  bit m_moved;
  int m_calm;
  longint m_run;
  bit m_calm_out;
  longint stamp_step;
  bit m_avg_valid;
  bit m_fine;
  int m_sel;
  longint m_stamp;
  int m_epoch;
  bit stamp_truth_check;
  longint stamp_fine_cycles;
  longint stamp_wrap_cycles;
  longint stamp_mismatches;
  real worst_stamp_ps;
  real worst_margin_ps = 16000.0;

  function automatic longint signed_mod(longint value, longint range);
    longint r;
    r = value % range;
    if (r < 0) r += range;
    if (r >= range / 2) r -= range;
    return r;
  endfunction

  // rx-to-ref phase at time t, allowing for an rx frequency offset and a ref shift
  function automatic real rx_truth_fs(real t);
    real k;
    real phase;
    k = $floor((t - rx_phase_fs) / rx_period_fs);
    phase = rx_phase_fs - ref_shift_fs + k * (rx_period_fs - REF_PERIOD_FS);
    return phase - REF_PERIOD_FS * $floor(phase / REF_PERIOD_FS);
  endfunction

  task automatic stamp_model_reset();
    m_usable = 1'b0;
    m_phase = 0;
    m_slope = 0;
    m_age = 0;
    m_code = 0;
    m_moved = 1'b0;
    m_calm = 0;
    m_run = 0;
    m_calm_out = 1'b0;
    m_avg_valid = 1'b0;
    m_fine = 1'b0;
    m_sel = 0;
    m_stamp = 0;
    m_epoch = 0;
  endtask

  task automatic stamp_check_outputs();
    longint got;
    real err_ps;
    real margin_ps;
    real capture_fs;
    got = longint'($signed(rx_stamp_phase));
    if (rx_stamp_fine != m_fine || int'(rx_stamp_sel) != m_sel || got != m_stamp ||
        int'(rx_stamp_epoch) != m_epoch || rx_stamp_calm != m_calm_out) begin
      if (stamp_mismatches < 10)
        $error("stamp outputs fine %0d sel %0d phase %0d epoch %0d calm %0d, rule gives %0d %0d %0d %0d %0d",
               rx_stamp_fine, rx_stamp_sel, got, rx_stamp_epoch, rx_stamp_calm, m_fine, m_sel,
               m_stamp, m_epoch, m_calm_out);
      stamp_mismatches++;
      errors++;
    end
    if (!rx_stamp_fine) return;
    stamp_fine_cycles++;
    if (got < 0 || got >= 16 * longint'(n_steps)) stamp_wrap_cycles++;
    if (!stamp_truth_check) return;

    // within the bound of the stamp phase, and the chosen capture clear of the rx edge
    err_ps = wrap(real'(got) * unit_fs - rx_truth_fs($realtime), REF_PERIOD_FS) / 1000.0;
    capture_fs = (rx_stamp_sel == 2'b01 || rx_stamp_sel == 2'b10) ? 0.0 : REF_PERIOD_FS / 2.0;
    margin_ps = fabs(wrap(rx_truth_fs($realtime) - capture_fs, REF_PERIOD_FS)) / 1000.0;
    if (fabs(err_ps) > worst_stamp_ps) worst_stamp_ps = fabs(err_ps);
    if (margin_ps < worst_margin_ps) worst_margin_ps = margin_ps;
    if (fabs(err_ps) > 750.0 || margin_ps < 3500.0) begin
      if (stamp_mismatches < 10)
        $error("stamp phase %0d sel %0d: off the truth by %0.1f ps, capture %0.1f ps from the edge",
               got, rx_stamp_sel, err_ps, margin_ps);
      stamp_mismatches++;
      errors++;
    end
  endtask

  task automatic stamp_model_step();
    longint n;
    longint dev;
    longint code_step;
    bit steady;
    bit fine;
    bit lost;
    if (!rst_ref_n) begin
      stamp_model_reset();
      return;
    end
    stamp_check_outputs();

    // conditions of this cycle give the outputs of the next
    n = longint'(n_steps);
    dev = signed_mod(longint'(rx_avg) - 16 * m_phase, 16 * n);
    code_step = longint'(loc_last) - m_code;
    m_moved = m_moved || code_step > stamp_step || code_step < -stamp_step;
    steady = m_calm == 2 && !m_moved;
    fine = rx_avg_valid && m_usable && m_age <= 3 * n && m_slope <= n / 256 &&
        m_slope >= -n / 256 && dev <= n / 4 && dev >= -n / 4 && steady;
    m_fine = fine;
    m_sel = fine ? int'(m_phase * 4 / n) : 0;
    m_stamp = fine ? 16 * m_phase + dev : 0;
    m_epoch = fine ? int'(rx_avg_epoch) : 0;
    m_run = !steady ? 0 : (m_run < 6 * (n + 1)) ? m_run + 1 : m_run;
    m_calm_out = m_run == 6 * (n + 1);

    // newest record
    lost = !dmtd_up || (m_avg_valid && !rx_avg_valid);
    m_avg_valid = rx_avg_valid;
    if (smp_valid && smp_rx_ok && !smp_rx_slip && !smp_ref_slip) begin
      m_phase = longint'(smp_rx_phase);
      m_slope = longint'(smp_rx_period) - longint'(smp_ref_period);
      m_age = 0;
      m_usable = 1'b1;
      if (m_moved) m_calm = 0;
      else if (m_calm < 2) m_calm++;
      m_code = longint'(loc_last);
      m_moved = 1'b0;
    end else begin
      m_age++;
      if (smp_valid && smp_rx_ok) begin
        m_usable = 1'b0;
        m_calm = 0;
      end
    end
    if (lost) begin
      m_usable = 1'b0;
      m_calm = 0;
    end
  endtask

  // ref-domain helpers
  task automatic ref_wait(int cycles);
    repeat (cycles) @(posedge ref_clk);
    #1000;
  endtask

  task automatic wait_samples(int count);
    longint target;
    target = sample_count + count;
    while (sample_count < target) ref_wait(1);
  endtask

  task automatic wait_rx_valid(int max_samples, output longint good_seen);
    longint limit;
    limit = sample_count + max_samples;
    while (!(rx_avg_valid && rx_avg_epoch == link_epoch)) begin
      if (sample_count > limit) begin
        $error("rx average not valid after %0d samples", max_samples);
        errors++;
        break;
      end
      ref_wait(1);
    end
    good_seen = samples_since_mark;
  endtask

  task automatic wait_ext_valid(int max_samples);
    longint limit;
    limit = sample_count + max_samples;
    while (!ext_avg_valid) begin
      if (sample_count > limit) begin
        $error("ext average not valid after %0d samples", max_samples);
        errors++;
        break;
      end
      ref_wait(1);
    end
  endtask

  task automatic link_bounce(int down_cycles);
    link_up = 1'b0;
    ref_wait(down_cycles);
    link_epoch = link_epoch + 1'b1;
    link_up = 1'b1;
    samples_since_mark = 0;
    #1000;
  endtask

  function automatic real rx_avg_error_ps();
    real err;
    err = wrap(real'(rx_avg) - 16.0 * rx_truth_steps(), 16.0 * real'(n_steps));
    return err * unit_fs / 1000.0;
  endfunction

  function automatic real ext_avg_error_ps();
    real err;
    err = wrap(real'(ext_avg) - 16.0 * ext_truth_steps(), 4.0 * real'(n_steps));
    return err * unit_fs / 1000.0;
  endfunction

  task automatic check_rx_avg(string what);
    real err;
    err = rx_avg_error_ps();
    if (fabs(err) > worst_avg_ps) worst_avg_ps = fabs(err);
    if (fabs(err) > avg_tol_ps) begin
      $error("%s: rx average off by %0.3f ps (avg %0d, truth %0.3f steps)", what, err, rx_avg,
             rx_truth_steps());
      errors++;
    end
  endtask

  task automatic check_ext_avg(string what);
    real err;
    err = ext_avg_error_ps();
    if (fabs(err) > worst_ext_avg_ps) worst_ext_avg_ps = fabs(err);
    if (fabs(err) > ext_avg_tol_ps) begin
      $error("%s: ext average off by %0.3f ps (avg %0d, truth %0.3f steps)", what, err, ext_avg,
             ext_truth_steps());
      errors++;
    end
  endtask

  // an average of 2^k edges spans at least 2^k - 1 ref beats
  task automatic check_count(string what, longint beats, int needed);
    if (beats < needed - 1) begin
      $error("%s: average valid %0d beats after the clearing event, needs %0d edges", what,
             beats, needed);
      errors++;
    end
  endtask

  // the resets fall after time zero so that every flop sees the edge
  task automatic start_up();
    #100;
    rst_dmtd_raw_n = 1'b0;
    rst_ref_raw_n  = 1'b0;
    clocks_on      = 1'b1;
    ref_wait(8);
    rst_dmtd_raw_n = 1'b1;
    rst_ref_raw_n  = 1'b1;
    while (!dmtd_up) ref_wait(1);
    wait_samples(4);
  endtask

  task automatic settle_rx(string what);
    longint good;
    slip_check_rx = 1'b0;
    raw_check_rx  = 1'b0;
    wait_samples(3);
    link_bounce(8);
    wait_samples(1);
    raw_check_rx  = 1'b1;
    slip_check_rx = 1'b1;
    wait_rx_valid(4 << avg_log2, good);
    check_count(what, good, 1 << avg_log2);
    check_rx_avg(what);
  endtask

  // tests
  task automatic test_acc();
    real points[16];
    points[0]  = 0.2e3;
    points[15] = 15999.8e3;
    for (int i = 1; i < 15; i++) points[i] = real'(i) * 1066.666e3 + 37.5e3;
    slip_check_ref = 1'b1;
    for (int i = 0; i < 16; i++) begin
      rx_phase_fs = points[i];
      settle_rx($sformatf("point %0d (%0.1f ps)", i, points[i] / 1000.0));
      $display("point %2d  truth %9.1f ps  avg error %7.3f ps", i, points[i] / 1000.0,
               rx_avg_error_ps());
    end
  endtask

  task automatic test_slip();
    longint slips_before;
    real shift_fs;
    slip_check_ref = 1'b1;
    rx_phase_fs = 5.3e6;
    settle_rx("before");
    wait_samples(6);

    // missing edges: stop the rx clock for two beats
    slip_check_rx = 1'b0;
    raw_check_rx = 1'b0;
    slips_before = rx_slips;
    rx_stop = 1'b1;
    wait_samples(3);
    if (rx_slips == slips_before) begin
      $error("no rx slip while the rx clock was stopped");
      errors++;
    end
    if (rx_avg_valid) begin
      $error("rx average still valid with the rx clock stopped");
      errors++;
    end
    rx_stop = 1'b0;
    wait_samples(3);
    settle_rx("after missing edges");
    wait_samples(4);

    // doubled edge: advance the rx clock by half a period just after its beat edge
    slip_check_rx = 1'b0;
    raw_check_rx = 1'b0;
    slips_before = rx_slips;
    if (sel == 0) @(posedge u_dut14.u_dmtd.u_rx_chan.edge_o);
    else if (sel == 1) @(posedge u_dut10.u_dmtd.u_rx_chan.edge_o);
    else @(posedge u_dut14_noext.u_dmtd.u_rx_chan.edge_o);
    shift_fs = -REF_PERIOD_FS / 2.0;
    rx_phase_fs = rx_phase_fs + shift_fs;
    wait_samples(3);
    if (rx_slips == slips_before) begin
      $error("no rx slip after a doubled edge");
      errors++;
    end
    settle_rx("after doubled edge");
    wait_samples(8);
    $display("rx slips seen: %0d", rx_slips);
  endtask

  task automatic check_periods(string what, real hlp_ppm);
    real t_h;
    real ref_expect;
    real rx_expect;
    real ext_expect;
    real ref_sum;
    real rx_sum;
    int count;
    int ext_edges;
    t_h = hlp_nominal_fs / (1.0 + hlp_ppm * 1.0e-6);
    ref_expect = REF_PERIOD_FS / (t_h - REF_PERIOD_FS);
    rx_expect = rx_period_fs / (t_h - rx_period_fs);
    ext_expect = 25.0 / (25.0 * t_h / EXT_PERIOD_FS - 4.0);
    ref_sum = 0.0;
    rx_sum = 0.0;
    count = 0;
    ext_edges = 0;

    // the first ext period after a change spans both frequencies
    while (count < 8 || ext_edges < 2) begin
      ref_wait(1);
      if (smp_valid) begin
        if (fabs(real'(smp_ref_period) - ref_expect) > 30.0) begin
          $error("%s: ref period %0d, expected %0.1f", what, smp_ref_period, ref_expect);
          errors++;
        end
        if (smp_rx_ok && fabs(real'(smp_rx_period) - rx_expect) > 30.0) begin
          $error("%s: rx period %0d, expected %0.1f", what, smp_rx_period, rx_expect);
          errors++;
        end
        if (smp_ext_ok) begin
          ext_edges++;
          if (ext_edges > 1 && fabs(real'(smp_ext_period) - ext_expect) > 60.0) begin
            $error("%s: ext period %0d, expected %0.1f", what, smp_ext_period, ext_expect);
            errors++;
          end
        end
        if (count < 8) begin
          ref_sum += real'(smp_ref_period);
          rx_sum += real'(smp_rx_period);
          count++;
        end
      end
    end
    if (fabs(ref_sum / 8.0 - ref_expect) > 6.0 || fabs(rx_sum / 8.0 - rx_expect) > 6.0) begin
      $error("%s: mean periods ref %0.1f rx %0.1f, expected %0.1f and %0.1f", what,
             ref_sum / 8.0, rx_sum / 8.0, ref_expect, rx_expect);
      errors++;
    end
    $display("%s: ref period %0.1f (expected %0.1f), rx %0.1f (expected %0.1f), ext %0d (expected %0.1f)",
             what, ref_sum / 8.0, ref_expect, rx_sum / 8.0, rx_expect, smp_ext_period,
             ext_expect);
  endtask

  task automatic test_ppm();
    rx_phase_fs = 3.1e6;
    slip_check_ref = 1'b0;
    wait_samples(4);
    check_periods("helper on frequency", 0.0);
    set_helper_ppm(20.0);
    wait_samples(3);
    slip_check_ref = 1'b1;
    slip_check_rx = 1'b1;
    check_periods("helper +20 ppm", 20.0);
    slip_check_ref = 1'b0;
    slip_check_rx = 1'b0;
    set_helper_ppm(-20.0);
    wait_samples(3);
    slip_check_ref = 1'b1;
    slip_check_rx = 1'b1;
    check_periods("helper -20 ppm", -20.0);
  endtask

  task automatic test_ext();
    real points[4];
    points[0] = 0.35e6;
    points[1] = 1.42e6;
    points[2] = 2.77e6;
    points[3] = 3.96e6;
    rx_phase_fs = 7.0e6;
    slip_check_ref = 1'b1;
    for (int i = 0; i < 4; i++) begin
      raw_check_ext = 1'b0;
      slip_check_ext = 1'b0;
      ext_phase_fs = points[i] + 100.0e6 * real'(i);
      wait_samples(14);
      hlp_locked = 1'b0;
      ref_wait(8);
      hlp_locked = 1'b1;
      #1000;
      raw_check_ext = 1'b1;
      slip_check_ext = 1'b1;
      wait_samples(1);
      if (ext_avg_valid) begin
        $error("ext average valid right after a helper unlock");
        errors++;
      end
      wait_ext_valid(12 << avg_log2);
      check_ext_avg($sformatf("ext point %0d", i));
      $display("ext point %0d  truth %7.1f ps  avg error %7.3f ps", i, points[i] / 1000.0,
               ext_avg_error_ps());
    end
  endtask

  task automatic test_link();
    longint good;
    rx_phase_fs = 11.7e6;
    slip_check_ref = 1'b1;
    settle_rx("first link-up");
    for (int k = 0; k < 3; k++) begin
      avg_log2 = (k == 0) ? 2 : (k == 1) ? 5 : 4;
      cfg_avg_log2 = 4'(avg_log2);
      wait_samples(2);

      // link down: valid falls within two ref cycles and stays low
      link_up = 1'b0;
      ref_wait(2);
      if (rx_avg_valid) begin
        $error("rx average valid two cycles after link-down");
        errors++;
      end
      wait_samples(3);
      if (rx_avg_valid) begin
        $error("rx average valid while the link is down");
        errors++;
      end

      // link up with a new phase, whose first edge is a slip
      slip_check_rx = 1'b0;
      rx_phase_fs = rx_phase_fs + 6.1e6;
      wait_samples(2);
      link_epoch = link_epoch + 1'b1;
      link_up = 1'b1;
      samples_since_mark = 0;
      #1000;
      raw_check_rx = 1'b0;
      wait_samples(2);
      raw_check_rx = 1'b1;
      wait_rx_valid(4 << avg_log2, good);
      slip_check_rx = 1'b1;
      check_count($sformatf("k=%0d after link-up", avg_log2), good, 1 << avg_log2);
      check_rx_avg($sformatf("k=%0d after link-up", avg_log2));
    end

    // a flap shorter than the crossing still clears
    link_up = 1'b0;
    ref_wait(1);
    link_epoch = link_epoch + 1'b1;
    link_up = 1'b1;
    samples_since_mark = 0;
    ref_wait(1);
    if (rx_avg_valid) begin
      $error("rx average valid after a one-cycle link flap");
      errors++;
    end
    wait_rx_valid(4 << avg_log2, good);
    check_count("after a short flap", good, 1 << avg_log2);
    check_rx_avg("after a short flap");
  endtask

  task automatic test_unlock();
    longint good;
    rx_phase_fs = 2.2e6;
    slip_check_ref = 1'b1;
    settle_rx("before unlock");
    wait_ext_valid(12 << avg_log2);
    hlp_locked = 1'b0;
    ref_wait(2);
    if (rx_avg_valid || ext_avg_valid) begin
      $error("averages valid two cycles after helper unlock");
      errors++;
    end
    repeat (6) begin
      wait_samples(1);
      if (rx_avg_valid || ext_avg_valid) begin
        $error("averages valid while the helper is unlocked");
        errors++;
      end
    end
    hlp_locked = 1'b1;
    samples_since_mark = 0;
    #1000;
    wait_rx_valid(4 << avg_log2, good);
    check_count("after relock", good, 1 << avg_log2);
    check_rx_avg("after relock");
  endtask

  task automatic test_dmtd_reset();
    longint good;
    longint count_before;
    rx_phase_fs = 9.4e6;
    slip_check_ref = 1'b1;
    settle_rx("before dmtd reset");

    // reset in the middle of a beat
    wait_samples(1);
    ref_wait(300);
    slip_check_ref = 1'b0;
    slip_check_rx = 1'b0;
    raw_check_rx = 1'b0;
    rst_dmtd_raw_n = 1'b0;
    ref_wait(2);
    if (dmtd_up || rx_avg_valid || ext_avg_valid || smp_ref_tag != 0 || rx_avg != 0 ||
        rx_stamp_fine || rx_stamp_phase != 0) begin
      $error("ref side not flushed during dmtd reset");
      errors++;
    end
    count_before = sample_count;
    ref_wait(2000);
    if (sample_count != count_before) begin
      $error("samples delivered during dmtd reset");
      errors++;
    end

    // new epoch in the first dmtd cycle after the release
    rst_dmtd_raw_n = 1'b1;
    @(posedge rst_dmtd_n);
    @(posedge ref_clk);
    #1000;
    link_epoch = link_epoch + 1'b1;
    samples_since_mark = 0;
    while (!dmtd_up) ref_wait(1);
    wait_samples(3);
    raw_check_rx = 1'b1;
    slip_check_rx = 1'b1;
    slip_check_ref = 1'b1;
    wait_rx_valid(4 << avg_log2, good);
    check_count("after dmtd reset", good, 1 << avg_log2);
    check_rx_avg("after dmtd reset");
  endtask

  task automatic test_ref_reset();
    longint good;
    longint tag_before;
    rx_phase_fs = 14.1e6;
    slip_check_ref = 1'b1;
    settle_rx("before ref reset");
    wait_samples(1);
    tag_before = longint'(smp_ref_tag);
    ref_wait(500);
    slip_check_rx = 1'b0;
    raw_check_rx = 1'b0;
    rst_ref_raw_n = 1'b0;
    ref_wait(2);
    if (dmtd_up || smp_valid || rx_avg_valid || smp_ref_tag != 0 || rx_avg != 0 ||
        rx_stamp_fine || rx_stamp_phase != 0) begin
      $error("ref side not cleared during ref reset");
      errors++;
    end
    ref_wait(40000);

    // new block length in the first ref cycle after the release
    rst_ref_raw_n = 1'b1;
    @(posedge rst_ref_n);
    #1000;
    avg_log2 = 3;
    cfg_avg_log2 = 4'(avg_log2);
    samples_since_mark = 0;
    while (!dmtd_up) ref_wait(1);
    if ((longint'(smp_ref_tag) - tag_before) < 2 * n_steps) begin
      $error("tag counter restarted by a ref reset alone (%0d then %0d)", tag_before,
             smp_ref_tag);
      errors++;
    end
    raw_check_rx = 1'b1;
    slip_check_rx = 1'b1;
    wait_rx_valid(4 << avg_log2, good);
    check_count("after ref reset", good, 1 << avg_log2);
    check_rx_avg("after ref reset");
  endtask

  task automatic test_noext();
    zero_check_ext = 1'b1;
    rx_phase_fs = 4.4e6;
    slip_check_ref = 1'b1;
    settle_rx("without ext");
    wait_samples(8);
  endtask

  // helper off frequency: every rx edge pairs with the nearer ref edge
  task automatic test_offfreq();
    real points[4];
    real ppm;
    real t_h;
    real tick_fs;
    real beat;
    real truth;
    real err;
    int checked;
    int seen;
    if (!$value$plusargs("hlp_ppm=%f", ppm)) ppm = 100.0;
    points[0] = 0.2 * REF_PERIOD_FS;
    points[1] = 0.7 * REF_PERIOD_FS;
    points[2] = 0.4 * REF_PERIOD_FS;
    points[3] = 0.9 * REF_PERIOD_FS;
    slip_check_ref = 1'b0;
    set_helper_ppm(ppm);
    t_h = hlp_nominal_fs / (1.0 + ppm * 1.0e-6);
    tick_fs = t_h - REF_PERIOD_FS;
    beat = REF_PERIOD_FS / tick_fs;
    for (int i = 0; i < 4; i++) begin
      rx_phase_fs = points[i];
      wait_samples(4);
      truth = wrap(rx_phase_fs / tick_fs, beat);
      checked = 0;
      seen = 0;
      while (checked < 8) begin
        ref_wait(1);
        if (smp_valid) seen++;
        if (seen > 32) begin
          $error("helper %0.1f ppm, point %0d: %0d good rx samples in 32", ppm, i, checked);
          errors++;
          break;
        end
        if (smp_valid && smp_rx_ok && !smp_rx_slip) begin
          checked++;
          err = wrap(real'(smp_rx_phase) - truth, real'(n_steps));
          if (fabs(err * tick_fs / 1000.0) > raw_tol_ps) begin
            $error("helper %0.1f ppm, point %0d: rx phase %0d, expected %0.1f mod %0d", ppm, i,
                   smp_rx_phase, truth, n_steps);
            errors++;
          end
        end
      end
      $display("helper %0.1f ppm, point %0d: truth %0.1f steps, last phase %0d", ppm, i, truth,
               smp_rx_phase);
    end
  endtask

  // stamp phase: waits until the stamp phase is known, then watches it
  task automatic wait_stamp_fine(int max_samples, string what);
    longint limit;
    limit = sample_count + max_samples;
    while (!rx_stamp_fine) begin
      if (sample_count > limit) begin
        $error("%s: stamp phase not known after %0d samples", what, max_samples);
        errors++;
        break;
      end
      ref_wait(1);
    end
  endtask

  task automatic watch_stamp(int samples, output longint fine_cycles);
    longint first;
    first = stamp_fine_cycles;
    wait_samples(samples);
    fine_cycles = stamp_fine_cycles - first;
  endtask

  // points on both sides of the wrap and on the quarter boundaries
  task automatic test_stamp_wrap();
    real points[8];
    longint fine_cycles;
    points[0] = REF_PERIOD_FS - 0.01e3;
    points[1] = 0.01e3;
    points[2] = REF_PERIOD_FS - 0.1e3;
    points[3] = 0.1e3;
    points[4] = 4.0e6;
    points[5] = 8.0e6;
    points[6] = 12.0e6;
    points[7] = 6.3e6;
    slip_check_ref = 1'b1;
    for (int i = 0; i < 8; i++) begin
      stamp_truth_check = 1'b0;
      rx_phase_fs = points[i];
      settle_rx($sformatf("stamp point %0d", i));
      stamp_truth_check = 1'b1;
      wait_stamp_fine(8 << avg_log2, $sformatf("stamp point %0d", i));
      watch_stamp(24, fine_cycles);
      if (fine_cycles == 0) begin
        $error("stamp point %0d: stamp phase never known", i);
        errors++;
      end
      $display("stamp point %0d  truth %9.2f ps  stamp phase %0d sel %0d, %0d fine cycles", i,
               points[i] / 1000.0, $signed(rx_stamp_phase), rx_stamp_sel, fine_cycles);
    end
    if (stamp_wrap_cycles == 0) begin
      $error("the stamp phase never lay beyond the wrap of the newest sample");
      errors++;
    end
  endtask

  // rx off frequency: fine only while the slope is within N/256
  task automatic test_stamp_slope();
    int expect_fine;
    longint good;
    longint fine_cycles;
    if (!$value$plusargs("expect_fine=%d", expect_fine)) expect_fine = 1;
    rx_phase_fs = 2.0e6;
    slip_check_ref = 1'b1;
    wait_samples(3);
    link_bounce(8);
    stamp_truth_check = 1'b1;
    wait_rx_valid(4 << avg_log2, good);
    watch_stamp(300, fine_cycles);
    if (expect_fine != 0 && fine_cycles == 0) begin
      $error("rx at %0.1f ppm: stamp phase never known", rx_ppm);
      errors++;
    end
    if (expect_fine == 0 && stamp_fine_cycles != 0) begin
      $error("rx at %0.1f ppm: stamp phase known in %0d cycles", rx_ppm, stamp_fine_cycles);
      errors++;
    end
    $display("rx at %0.1f ppm: slope %0d, %0d fine cycles in 300 samples", rx_ppm,
             longint'(smp_rx_period) - longint'(smp_ref_period), fine_cycles);
  endtask

  // helper stopped: no sample arrives and the newest record ages out
  task automatic test_stamp_age();
    longint start;
    longint fell;
    rx_phase_fs = 9.9e6;
    slip_check_ref = 1'b1;
    stamp_truth_check = 1'b1;
    settle_rx("before the helper stops");
    wait_stamp_fine(8 << avg_log2, "before the helper stops");
    wait_samples(1);
    ref_wait(20);
    slip_check_ref = 1'b0;
    slip_check_rx = 1'b0;
    raw_check_rx = 1'b0;
    hlp_stop = 1'b1;
    start = ref_cycles;
    fell = -1;
    while (ref_cycles - start < 6 * longint'(n_steps)) begin
      ref_wait(1);
      if (fell < 0 && !rx_stamp_fine) fell = ref_cycles - last_record_cycle;
    end
    if (fell < 0 || !rx_avg_valid || rx_stamp_fine) begin
      $error("helper stopped: stamp phase still known (fell after %0d cycles, average valid %0d)",
             fell, rx_avg_valid);
      errors++;
    end

    // age 3N, in the cycle 3N + 1 after the record's pulse, is the last fine input, so fine is
    // low from cycle 3N + 3, read here one count early as the counter steps on falling edges
    if (fell != 3 * longint'(n_steps) + 2) begin
      $error("helper stopped: stamp phase unknown %0d ref cycles after the newest record, rule gives %0d",
             fell, 3 * longint'(n_steps) + 2);
      errors++;
    end
    $display("helper stopped: stamp phase unknown %0d ref cycles after the newest record, average still valid",
             fell);
    hlp_stop = 1'b0;
    wait_samples(3);
    raw_check_rx = 1'b1;
    slip_check_rx = 1'b1;
    slip_check_ref = 1'b1;
    wait_stamp_fine(8 << avg_log2, "after the helper restarts");
  endtask

  // ref clock shifted: a ref slip drops the record while the average stays valid
  task automatic test_stamp_slip();
    longint slips_before;
    rx_phase_fs = 5.3e6;
    slip_check_ref = 1'b1;
    stamp_truth_check = 1'b1;
    settle_rx("before the ref shift");
    wait_stamp_fine(8 << avg_log2, "before the ref shift");
    wait_samples(2);
    slip_check_ref = 1'b0;
    slip_check_rx = 1'b0;
    raw_check_rx = 1'b0;
    stamp_truth_check = 1'b0;
    slips_before = ref_slips_rx_ok;
    ref_shift_fs = 3.0e6;
    while (ref_slips_rx_ok == slips_before) ref_wait(1);
    ref_wait(1);
    if (!rx_avg_valid || rx_stamp_fine) begin
      $error("ref slip: stamp phase %0d with the average valid %0d", rx_stamp_fine, rx_avg_valid);
      errors++;
    end
    wait_samples(2);
    stamp_truth_check = 1'b1;
    wait_stamp_fine(8 << avg_log2, "after the ref shift");
    wait_samples(24);
  endtask

  // local dac loads against rule F5 and the calm run
  task automatic wait_calm(longint max_cycles, string what, output longint waited);
    longint start;
    start = ref_cycles;
    while (!rx_stamp_calm) begin
      if (ref_cycles - start > max_cycles) begin
        $error("%s: calm not high after %0d ref cycles", what, max_cycles);
        errors++;
        break;
      end
      ref_wait(1);
    end
    waited = ref_cycles - start;
  endtask

  // a load of the given size half a beat after a sample
  task automatic load_mid_beat(longint delta);
    wait_samples(1);
    ref_wait(n_steps / 2);
    loc_last = 16'(longint'(loc_last) + delta);
  endtask

  // stamp and calm must hold through the next samples
  task automatic expect_held(int samples, string what);
    longint target;
    target = sample_count + samples;
    while (sample_count < target) begin
      ref_wait(1);
      if (!rx_stamp_fine || !rx_stamp_calm) begin
        $error("%s: fine %0d calm %0d", what, rx_stamp_fine, rx_stamp_calm);
        errors++;
        break;
      end
    end
  endtask

  // a large load: both low in the next cycle, and the record that sees the load zeroes the
  // calm count, so fine is back at the third record and calm 6(N+1) cycles after F5
  task automatic expect_dropped(string what);
    longint start;
    longint records;
    longint back;
    longint waited;
    start = ref_cycles;
    ref_wait(1);
    if (rx_stamp_fine || rx_stamp_calm) begin
      $error("%s: fine %0d calm %0d in the cycle after the load", what, rx_stamp_fine,
             rx_stamp_calm);
      errors++;
    end
    records = 0;
    back = -1;
    while (back < 0 && records < 8) begin
      ref_wait(1);
      if (smp_valid && smp_rx_ok && !smp_rx_slip && !smp_ref_slip) records++;
      if (rx_stamp_fine) back = ref_cycles - start;
      if (rx_stamp_calm) begin
        $error("%s: calm high %0d ref cycles after the load, before fine", what,
               ref_cycles - start);
        errors++;
        break;
      end
    end
    if (back < 0 || records < 3) begin
      $error("%s: fine back after %0d records (%0d cycles)", what, records, back);
      errors++;
    end
    wait_calm(6 * (longint'(n_steps) + 1) + 4 * longint'(n_steps), what, waited);
    if (waited != 6 * (longint'(n_steps) + 1) - 1) begin
      $error("%s: calm back %0d ref cycles after fine, rule gives %0d", what, waited,
             6 * (longint'(n_steps) + 1) - 1);
      errors++;
    end
    $display("%s: fine back %0d ref cycles after the load (%0d records), calm %0d cycles later",
             what, back, records, waited);
  endtask

  task automatic test_stamp_calm();
    longint waited;
    rx_phase_fs = 7.1e6;
    slip_check_ref = 1'b1;
    stamp_truth_check = 1'b1;
    settle_rx("before the loads");
    wait_stamp_fine(8 << avg_log2, "before the loads");
    wait_calm(12 * longint'(n_steps), "before the loads", waited);
    $display("step limit %0d codes, calm after %0d ref cycles of fine", stamp_step, waited);

    load_mid_beat(stamp_step);
    expect_held(3, "load of exactly the limit up");
    load_mid_beat(-stamp_step);
    expect_held(3, "load of exactly the limit down");

    load_mid_beat(stamp_step + 1);
    expect_dropped("load one above the limit up");
    load_mid_beat(-stamp_step - 1);
    expect_dropped("load one above the limit down");

    // a load above the limit counts even when the code returns before the next sample
    load_mid_beat(stamp_step + 1);
    ref_wait(n_steps / 4);
    loc_last = 16'(longint'(loc_last) - stamp_step - 1);
    expect_dropped("load one above the limit and back within a beat");

    // the limit is against the newest record, so a ramp below it per beat keeps calm
    for (int i = 0; i < 6; i++) begin
      load_mid_beat(stamp_step / 2);
      expect_held(1, $sformatf("ramp step %0d", i));
    end

    // two loads within one beat add up
    load_mid_beat(3 * stamp_step / 4);
    ref_wait(n_steps / 8);
    if (!rx_stamp_fine || !rx_stamp_calm) begin
      $error("first of two loads within a beat: fine %0d calm %0d", rx_stamp_fine, rx_stamp_calm);
      errors++;
    end
    loc_last = 16'(longint'(loc_last) + 3 * stamp_step / 4);
    expect_dropped("two loads within a beat");
    wait_samples(4);
  endtask

  // a ref reset clears the moved flag and the code of the record, so after it a code within
  // the step of zero is no load and one beyond it is. The rx clock stops across the reset,
  // because the first sample after it is a loss and would clear the flag by its record.
  task automatic ref_reset_with_code(longint code);
    slip_check_rx = 1'b0;
    raw_check_rx = 1'b0;
    rx_stop = 1'b1;
    wait_samples(2);
    rst_ref_raw_n = 1'b0;
    ref_wait(8);
    loc_last = 16'(code);
    rst_ref_raw_n = 1'b1;
    @(posedge rst_ref_n);
    #1000;
    while (!dmtd_up) ref_wait(1);
    wait_samples(2);
    rx_stop = 1'b0;
    wait_samples(3);
    raw_check_rx = 1'b1;
    slip_check_rx = 1'b1;
  endtask

  task automatic test_stamp_reset();
    longint codes[3];
    longint waited;
    codes[0] = longint'(loc_code);
    codes[1] = stamp_step + 1;
    codes[2] = stamp_step;
    rx_phase_fs = 3.7e6;
    slip_check_ref = 1'b1;
    stamp_truth_check = 1'b1;
    settle_rx("before the resets");
    for (int i = 0; i < 3; i++) begin
      ref_reset_with_code(codes[i]);
      wait_calm(16 * longint'(n_steps), $sformatf("code %0d after a ref reset", codes[i]), waited);
      $display("code %0d after a ref reset: calm %0d ref cycles after the rx clock returned",
               codes[i], waited);
      wait_samples(2);
    end
  endtask

  // slips of each channel since a mark, none expected beyond one per change of H
  longint hyst_changes;
  longint slips_mark[3];

  task automatic mark_slips();
    hyst_changes = 0;
    slips_mark[0] = ref_slips;
    slips_mark[1] = rx_slips;
    slips_mark[2] = ext_slips;
  endtask

  task automatic check_slips(string what);
    longint seen[3];
    seen[0] = ref_slips - slips_mark[0];
    seen[1] = rx_slips - slips_mark[1];
    seen[2] = ext_slips - slips_mark[2];
    $display("%s: %0d changes of H, slips ref %0d rx %0d ext %0d", what, hyst_changes, seen[0],
             seen[1], seen[2]);
    if (seen[0] > hyst_changes || seen[1] > hyst_changes || seen[2] > hyst_changes) begin
      $error("%s: more slips than changes of H", what);
      errors++;
    end
  endtask

  // both averages valid again and on the truth, with their phases checked meanwhile
  task automatic check_both_averages(string what);
    longint good;
    wait_rx_valid(8 << avg_log2, good);
    wait_ext_valid(24 << avg_log2);
    check_rx_avg(what);
    check_ext_avg(what);
  endtask

  // DMTD_CFG.hyst written alternately high (128 to 255) and low (1 to 40) every
  // 300 to 2,500 ref cycles, with the external 10 MHz running
  task automatic test_hyst_toggle();
    longint cycles;
    longint stop;
    longint ext_before;
    bit high;
    rx_phase_fs = 6.3e6;
    ext_phase_fs = 1.9e6;
    settle_rx("before the changes");
    wait_ext_valid(24 << avg_log2);
    raw_check_ext = 1'b1;
    mark_slips();
    ext_before = ext_ok_count;
    high = 1'b0;
    stop = ref_cycles + 16 * longint'(n_steps);
    while (ref_cycles < stop) begin
      cfg_hyst = high ? 8'(128 + int'(uniform(3) * 128.0)) : 8'(1 + int'(uniform(3) * 40.0));
      hyst_changes++;
      high = !high;
      cycles = 300 + longint'(uniform(3) * 2201.0);
      repeat (cycles) begin
        ref_wait(1);
        if (!dmtd_up) begin
          $error("dmtd_up low %0d changes of H in", hyst_changes);
          errors++;
          return;
        end
      end
    end
    check_slips("while H changes");
    if (ext_ok_count - ext_before < 2) begin
      $error("%0d ext edges while H changes", ext_ok_count - ext_before);
      errors++;
    end
    check_both_averages("after the changes of H");
  endtask

  // A ref reset returns DMTD_CFG to its reset value (H = 32) while the dmtd
  // domain runs on, here while the ext channel counts a run of the old H.
  task automatic test_hyst_ref_reset();
    longint limit;
    rx_phase_fs = 8.8e6;
    ext_phase_fs = 0.7e6;
    cfg_hyst = 8'd200;
    settle_rx("before the ref resets");
    wait_ext_valid(24 << avg_log2);
    raw_check_ext = 1'b1;
    for (int i = 0; i < 3; i++) begin
      cfg_hyst = 8'd200;
      wait_samples(2);
      mark_slips();

      // the ports do not show the run count, so the reset is timed from inside
      limit = ref_cycles + 8 * longint'(n_steps);
      while (u_dut14.u_dmtd.g_ext.u_ext_chan.run_r < 8'd100 && ref_cycles < limit) ref_wait(1);
      if (ref_cycles >= limit) begin
        $error("no ext run of 100 samples");
        errors++;
        return;
      end
      raw_check_rx = 1'b0;
      rst_ref_raw_n = 1'b0;
      cfg_hyst = 8'd32;
      hyst_changes++;
      ref_wait(8);
      rst_ref_raw_n = 1'b1;
      @(posedge rst_ref_n);
      #1000;
      limit = ref_cycles + 4 * longint'(n_steps);
      while (!dmtd_up && ref_cycles < limit) ref_wait(1);
      if (!dmtd_up) begin
        $error("dmtd_up low after ref reset %0d", i);
        errors++;
        return;
      end
      raw_check_rx = 1'b1;
      samples_since_mark = 0;
      check_both_averages($sformatf("after ref reset %0d", i));
      wait_samples(8);
      check_slips($sformatf("ref reset %0d", i));
    end
  endtask

  initial begin
    real start_time;
    if (!$value$plusargs("test=%s", test_name)) test_name = "acc";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("log2=%d", log2)) log2 = 14;
    if (!$value$plusargs("noext=%d", noext)) noext = 0;
    if (!$value$plusargs("hyst=%d", hyst)) hyst = 32;
    if (!$value$plusargs("k=%d", avg_log2)) avg_log2 = 4;
    if (!$value$plusargs("jitter_ps=%f", jitter_ps)) jitter_ps = 10.0;
    if (!$value$plusargs("ext_jitter_ps=%f", ext_jitter_ps)) ext_jitter_ps = 10.0;
    if (!$value$plusargs("rx_ppm=%f", rx_ppm)) rx_ppm = 0.0;
    if (!$value$plusargs("raw_tol_ps=%f", raw_tol_ps)) raw_tol_ps = 50.0;
    if (!$value$plusargs("avg_tol_ps=%f", avg_tol_ps)) avg_tol_ps = 4.0;
    if (!$value$plusargs("ext_raw_tol_ps=%f", ext_raw_tol_ps)) ext_raw_tol_ps = 75.0;
    if (!$value$plusargs("ext_avg_tol_ps=%f", ext_avg_tol_ps)) ext_avg_tol_ps = 12.0;
    if (!$value$plusargs("max_ref_cycles=%d", max_ref_cycles)) max_ref_cycles = 20000000;
    if (!$value$plusargs("loc_code=%d", loc_code)) loc_code = 32768;

    if (log2 == 10) sel = 1;
    else if (log2 == 14 && noext != 0) sel = 2;
    else if (log2 == 14) sel = 0;
    else $fatal(1, "FAIL log2 must be 10 or 14");

    n_steps = 1 << log2;
    step_fs = REF_PERIOD_FS / real'(n_steps);
    unit_fs = step_fs / 16.0;
    jitter_fs = jitter_ps * 1000.0;
    ext_jitter_fs = ext_jitter_ps * 1000.0;
    for (int i = 0; i < 4; i++) rng_state[i] = {32'h2545F491, seed} * (2 * i + 3) + 64'h9E37;
    hlp_nominal_fs = REF_PERIOD_FS * real'(n_steps + 1) / real'(n_steps);
    hlp_period_fs = hlp_nominal_fs;
    hlp_t0 = uniform(3) * REF_PERIOD_FS;
    hlp_k = 0;
    rx_period_fs = REF_PERIOD_FS / (1.0 + rx_ppm * 1.0e-6);
    rx_phase_fs = 0.0;
    ext_phase_fs = 0.0;
    ref_shift_fs = 0.0;
    stamp_model_reset();

    cfg_hyst = 8'(hyst);
    cfg_avg_log2 = 4'(avg_log2);
    link_up = 1'b1;
    link_epoch = 8'd1;
    hlp_locked = 1'b1;
    loc_last = 16'(loc_code);
    stamp_step = longint'(156) << (14 - log2);

    start_time = $realtime;
    start_up();
    case (test_name)
      "acc": test_acc();
      "slip": test_slip();
      "ppm": test_ppm();
      "ext": test_ext();
      "link": test_link();
      "unlock": test_unlock();
      "dmtd_reset": test_dmtd_reset();
      "ref_reset": test_ref_reset();
      "noext": test_noext();
      "offfreq": test_offfreq();
      "stamp_wrap": test_stamp_wrap();
      "stamp_slope": test_stamp_slope();
      "stamp_age": test_stamp_age();
      "stamp_slip": test_stamp_slip();
      "stamp_calm": test_stamp_calm();
      "stamp_reset": test_stamp_reset();
      "hyst_toggle": test_hyst_toggle();
      "hyst_ref_reset": test_hyst_ref_reset();
      default: $fatal(1, "FAIL unknown test %s", test_name);
    endcase

    $display("test %s N=2^%0d: %0d samples, rx ok missing in %0d, slips ref %0d rx %0d ext %0d",
             test_name, log2, sample_count, rx_missing_count, ref_slips, rx_slips, ext_slips);
    $display("worst raw rx error %0.3f ps, worst rx average error %0.3f ps", worst_raw_ps,
             worst_avg_ps);
    $display("worst raw ext error %0.3f ps, worst ext average error %0.3f ps", worst_ext_raw_ps,
             worst_ext_avg_ps);
    $display("stamp phase known in %0d cycles (%0d beyond the wrap), worst error %0.3f ps, worst capture margin %0.1f ps",
             stamp_fine_cycles, stamp_wrap_cycles, worst_stamp_ps, worst_margin_ps);
    $display("simulated %0.3f ms", ($realtime - start_time) / 1.0e12);
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
