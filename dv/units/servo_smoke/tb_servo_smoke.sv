`timescale 1ps / 1fs

// vp_servo and vp_osc closed around an ideal plant on the ref clock
module tb_servo_smoke;

  localparam int LOG2 = 10;
  localparam int N = 1 << LOG2;
  localparam int TAG_MASK = (1 << 24) - 1;
  localparam int PERIOD_ONES = (1 << 24) - 1;
  localparam real PULL_PER_CODE = 100.0e-6 / 65536.0;
  localparam longint SUB_PER_CYCLE = 64'd1 << 20;
  localparam longint SUB_PER_SEC = 64'd1000000000 << 16;
  localparam longint SUB_PER_NS = 64'd1 << 16;
  localparam int UPDATE_WINDOW = 258;
  localparam int SAMPLE_DELAY = 5;
  localparam int HOLD_SETTLE = 640;  // ten time constants of the holdover average
  localparam real EXT_QUANTUM_NS = 25.0 * 16.0 / N;  // ext phase step of vp_dmtd
  localparam int PPS_DIV = 10000;  // 10 MHz cycles between pps edges (1 kHz, to keep runs short)

  // spec gains and thresholds for N = 2^10
  localparam logic [21:0] PHASE_KP = 22'h09_9C40;
  localparam logic [21:0] PHASE_KI = 22'h0E_9C40;
  localparam logic [21:0] FREQ_KI = 22'h07_9C40;
  localparam int LOCK_THR = 16;
  localparam int LOCK_COUNT = 64;
  localparam int SETTLE_COUNT = 64;
  localparam int FREQ_TOL = 1;
  localparam longint STEP_THR = 786432;
  localparam int STEP_COUNT = 3;
  localparam int SLIP_BURST = 4;
  localparam int SLIP_WINDOW = 64;
  localparam logic [15:0] NOMINAL = 16'h8000;

  // main states as vp_servo_defs.vh encodes them
  localparam int S_IDLE = 0;
  localparam int S_WAIT = 1;
  localparam int S_FREQ = 2;
  localparam int S_SETTLE = 3;
  localparam int S_STEP = 4;
  localparam int S_TRACK = 5;
  localparam int S_HOLD = 6;
  localparam int S_RELOCK = 7;
  localparam int S_FREE = 8;
  localparam int S_EXT_FREQ = 9;
  localparam int S_EXT_SETTLE = 10;
  localparam int S_EXT_STEP = 11;

  logic clk = 1'b0;
  logic rst_n;
  always #8ns clk = ~clk;

  // dut inputs
  logic            cfg_restart;
  logic            cfg_role_master;
  logic            cfg_extref;
  logic            smp_valid;
  logic [    23:0] smp_ref_tag;
  logic [    23:0] smp_ref_period;
  logic            smp_ref_slip;
  logic            smp_rx_ok;
  logic [LOG2-1:0] smp_rx_phase;
  logic [    23:0] smp_rx_period;
  logic            smp_rx_slip;
  logic            smp_ext_ok;
  logic [LOG2-1:0] smp_ext_phase;
  logic [    23:0] smp_ext_period;
  logic            smp_ext_slip;
  logic            rx_avg_valid;
  logic            dmtd_up;
  logic            link_up;
  logic [     7:0] link_epoch;
  logic            master_valid;
  logic            cal_valid;
  logic [    47:0] cal_offset_sec;
  logic [    63:0] cal_offset_sub;
  logic            cal_offset_large;
  logic [    19:0] cal_cycle_phase;
  logic [    93:0] cal_t2;
  logic [LOG2-1:0] cal_setpoint;
  logic            cal_setpoint_valid;
  logic            cal_setpoint_upd;
  logic [    47:0] tod_sec;
  logic [    29:0] tod_ns;
  logic [    15:0] tod_frac;
  logic            ext_pps_valid;
  logic [    93:0] ext_pps_ts;
  logic [    24:0] ext10_pattern;
  logic            ext10_valid;
  logic            step_ack;

  // dut outputs
  wire             step_req;
  wire  [    47:0] step_sec;
  wire  [    47:0] step_sub;
  wire             loc_req;
  wire  [    15:0] loc_code;
  wire             hlp_req;
  wire  [    15:0] hlp_code;
  wire  [    15:0] loc_last;
  wire  [    15:0] hlp_last;
  wire             loc_hi;
  wire             loc_lo;
  wire             hlp_hi;
  wire             hlp_lo;
  wire  [    15:0] hold_avg;
  wire             srv_track;
  wire             srv_locked;
  wire             srv_hlp_locked;
  wire             srv_holdover;
  wire  [     3:0] srv_state;
  wire  [    31:0] srv_phase_err;
  wire  [     5:0] srv_evt;
  wire             loc_sclk;
  wire             loc_cs_n;
  wire             loc_mosi;
  wire             hlp_sclk;
  wire             hlp_cs_n;
  wire             hlp_mosi;
  wire  [    15:0] dac_loc;
  wire  [    15:0] dac_hlp;

  vp_servo #(
      .VP_MASTER_EN(1),
      .VP_EXTREF_EN(1),
      .VP_DMTD_LOG2(LOG2)
  ) dut (
      .clk_ref_i           (clk),
      .rst_ref_n_i         (rst_n),
      .cfg_enable_i        (1'b1),
      .cfg_restart_i       (cfg_restart),
      .cfg_role_master_i   (cfg_role_master),
      .cfg_extref_i        (cfg_extref),
      .cfg_hlp_kp_i        (PHASE_KP),
      .cfg_hlp_ki_i        (PHASE_KI),
      .cfg_freq_kp_i       (22'd0),
      .cfg_freq_ki_i       (FREQ_KI),
      .cfg_phase_kp_i      (PHASE_KP),
      .cfg_phase_ki_i      (PHASE_KI),
      .cfg_lock_threshold_i(16'(LOCK_THR)),
      .cfg_lock_count_i    (16'(LOCK_COUNT)),
      .cfg_settle_count_i  (16'(SETTLE_COUNT)),
      .cfg_step_threshold_i(32'(STEP_THR)),
      .cfg_step_count_i    (8'(STEP_COUNT)),
      .cfg_freq_tol_i      (16'(FREQ_TOL)),
      .cfg_hlp_setpoint_i  (16'd0),
      .cfg_slip_burst_i    (8'(SLIP_BURST)),
      .cfg_slip_window_i   (16'(SLIP_WINDOW)),
      .cfg_loc_nominal_i   (NOMINAL),
      .cfg_hlp_nominal_i   (NOMINAL),
      .smp_valid_i         (smp_valid),
      .smp_ref_tag_i       (smp_ref_tag),
      .smp_ref_period_i    (smp_ref_period),
      .smp_ref_slip_i      (smp_ref_slip),
      .smp_rx_ok_i         (smp_rx_ok),
      .smp_rx_phase_i      (smp_rx_phase),
      .smp_rx_period_i     (smp_rx_period),
      .smp_rx_slip_i       (smp_rx_slip),
      .smp_ext_ok_i        (smp_ext_ok),
      .smp_ext_phase_i     (smp_ext_phase),
      .smp_ext_period_i    (smp_ext_period),
      .smp_ext_slip_i      (smp_ext_slip),
      .rx_avg_valid_i      (rx_avg_valid),
      .ext_avg_valid_i     (1'b0),
      .dmtd_up_i           (dmtd_up),
      .link_up_i           (link_up),
      .link_epoch_i        (link_epoch),
      .master_valid_i      (master_valid),
      .tlv_valid_i         (1'b1),
      .cal_valid_i         (cal_valid),
      .cal_delay_ms_i      (64'd0),
      .cal_offset_sec_i    (cal_offset_sec),
      .cal_offset_sub_i    (cal_offset_sub),
      .cal_offset_large_i  (cal_offset_large),
      .cal_cycle_phase_i   (cal_cycle_phase),
      .cal_t2_i            (cal_t2),
      .cal_setpoint_i      (cal_setpoint),
      .cal_setpoint_valid_i(cal_setpoint_valid),
      .cal_setpoint_upd_i  (cal_setpoint_upd),
      .tod_sec_i           (tod_sec),
      .tod_ns_i            (tod_ns),
      .tod_frac_i          (tod_frac),
      .ext_pps_valid_i     (ext_pps_valid),
      .ext_pps_ts_i        (ext_pps_ts),
      .ext10_pattern_i     (ext10_pattern),
      .ext10_valid_i       (ext10_valid),
      // only the servo steps the emulated time of day
      .tod_stepped_i       (step_ack),
      .step_req_o          (step_req),
      .step_sec_o          (step_sec),
      .step_sub_o          (step_sub),
      .step_ack_i          (step_ack),
      .loc_req_o           (loc_req),
      .loc_code_o          (loc_code),
      .hlp_req_o           (hlp_req),
      .hlp_code_o          (hlp_code),
      .loc_last_i          (loc_last),
      .hlp_last_i          (hlp_last),
      .loc_lim_hi_i        (loc_hi),
      .loc_lim_lo_i        (loc_lo),
      .hlp_lim_hi_i        (hlp_hi),
      .hlp_lim_lo_i        (hlp_lo),
      .hold_avg_i          (hold_avg),
      .srv_track_o         (srv_track),
      .srv_locked_o        (srv_locked),
      .srv_hlp_locked_o    (srv_hlp_locked),
      .srv_holdover_o      (srv_holdover),
      .srv_state_o         (srv_state),
      .srv_phase_err_o     (srv_phase_err),
      .srv_evt_o           (srv_evt)
  );

  vp_osc u_osc (
      .clk_ref_i     (clk),
      .rst_ref_n_i   (rst_n),
      .rst_por_n_i   (rst_n),
      .srv_loc_req_i (loc_req),
      .srv_loc_code_i(loc_code),
      .srv_hlp_req_i (hlp_req),
      .srv_hlp_code_i(hlp_code),
      .srv_track_i   (srv_track),
      .cfg_manual_i  (1'b0),
      .man_loc_wr_i  (1'b0),
      .man_loc_code_i(16'd0),
      .man_hlp_wr_i  (1'b0),
      .man_hlp_code_i(16'd0),
      .cfg_loc_min_i (16'h0000),
      .cfg_loc_max_i (16'hFFFF),
      .cfg_hlp_min_i (16'h0000),
      .cfg_hlp_max_i (16'hFFFF),
      .cfg_loc_slew_i(16'h1000),
      .cfg_hlp_slew_i(16'h1000),
      .cfg_spi_div_i (8'd2),
      .cfg_spi_mode_i(2'd0),
      .cfg_hold_tau_i(5'd6),
      .dac_loc_sclk_o(loc_sclk),
      .dac_loc_cs_n_o(loc_cs_n),
      .dac_loc_mosi_o(loc_mosi),
      .dac_hlp_sclk_o(hlp_sclk),
      .dac_hlp_cs_n_o(hlp_cs_n),
      .dac_hlp_mosi_o(hlp_mosi),
      .loc_last_o    (loc_last),
      .hlp_last_o    (hlp_last),
      .loc_lim_hi_o  (loc_hi),
      .loc_lim_lo_o  (loc_lo),
      .hlp_lim_hi_o  (hlp_hi),
      .hlp_lim_lo_o  (hlp_lo),
      .hold_avg_o    (hold_avg),
      .spi_busy_o    (),
      .osc_evt_spi_o ()
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME("loc")
  ) u_dac_loc (
      .sclk_i(loc_sclk),
      .cs_n_i(loc_cs_n),
      .mosi_i(loc_mosi),
      .code_o(dac_loc)
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME("hlp")
  ) u_dac_hlp (
      .sclk_i(hlp_sclk),
      .cs_n_i(hlp_cs_n),
      .mosi_i(hlp_mosi),
      .code_o(dac_hlp)
  );

  // run control
  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;
  longint max_cycles = 20_000_000;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  function automatic int urand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic longint wrap_signed(longint value, int bits);
    longint m = value & ((64'd1 << bits) - 1);
    if (m >= (64'd1 << (bits - 1))) m -= (64'd1 << bits);
    return m;
  endfunction

  function automatic longint abs_l(longint value);
    return value < 0 ? -value : value;
  endfunction

  // plant
  real           y_loc0;  // local vcxo offset at the nominal code
  real           y_hlp0;  // helper vcxo offset at the nominal code
  real           hlp_frac;  // helper phase, cycles
  real           m_frac;  // master clock phase, cycles
  real           e_frac;  // 10 MHz phase, cycles
  longint        e_count;  // whole 10 MHz cycles
  real           delay_cyc;  // one-way delay to the rx clock, ref cycles
  int            slide;
  int            hlp_tag;
  bit            ref_level;
  bit            rx_level;
  bit            ext_level;
  bit            link_on;
  bit            ext_on;

  // local time of day and the master time, both in 2^-16 ns
  longint        loc_sec;
  longint        loc_sub;
  longint        mst_sec;
  longint        mst_sub;  // master label of its last edge
  real           err_sub;  // local minus master time at this ref edge

  // ddmtd emulation
  bit            ref_seen;
  int            ref_tag_last;
  int            ref_period;
  int            ref_period_prev;
  int            rx_tag_last;
  int            ext_tag_last;
  bit            rx_seen;
  bit            ext_seen;
  bit            rx_wait;
  int            rx_wait_tag;
  int            rx_wait_period;
  bit            ext_wait;
  int            ext_wait_tag;
  int            ext_wait_period;
  bit            rx_paired;
  int            rx_phase_now;
  int            rx_period_now;
  bit            rx_slip_now;
  bit            ext_paired;
  int            ext_phase_now;
  int            ext_period_now;
  bit            ext_slip_now;
  int            since_rx;
  int            since_ext;

  // sample waiting to cross
  int            smp_due;
  int            q_ref_tag;
  int            q_ref_period;
  bit            q_ref_slip;
  bit            q_rx_ok;
  int            q_rx_phase;
  int            q_rx_period;
  bit            q_rx_slip;
  bit            q_ext_ok;
  int            q_ext_phase;
  int            q_ext_period;
  bit            q_ext_slip;
  int            inject_slip;
  int            beats = 0;
  int            beats_rx_up = 0;

  // calibration results and pps captures
  int            cal_every;
  int            cal_due;
  longint        cal_noise;
  int            pps_due;
  longint        pps_label_sec;
  longint        pps_label_sub;
  real           pps_after_edge;
  int            win_pos;
  bit            win_wait;
  longint        win_resume_sec;
  longint        win_resume_sub;
  logic   [24:0] win_bits;
  longint        cur_sec;
  longint        cur_sub;
  bit            windows_on;

  // step handshake of the emulated vp_tod
  int            ack_timer;
  int            steps = 0;
  bit            step_req_q;
  longint        last_step_sec;
  longint        last_step_sub;
  int            evt_count                                               [6];

  // expected behaviour from the specification, computed here
  typedef struct {
    bit     valid;
    longint sec;
    longint sub;
    bit     is_large;
    int     cycle_phase;
    longint t2_sec;
    longint t2_ns;
  } cal_t;

  typedef struct {
    longint sec;
    longint sub;
    longint k;
    bit     zero;
  } step_t;

  cal_t   cal_pend;
  cal_t   cal_used;
  bit     upd_open;
  longint upd_cycle;
  int     upd_state;
  bit     upd_rx_ok;
  longint upd_err;
  longint upd_tod_sec;
  longint upd_tod_ns;
  bit     upd_req_up;
  bit     pred_step;
  step_t  pred_step_value;
  bit     pred_locked;
  int     pred_lcount;
  int     pred_asks;
  longint settle_sec;
  longint settle_ns;
  int     prev_state;
  bit     step_seen_in_update;
  int     updates_tracking;
  int     window_pos;
  int     sp_now;

  // spec step of a calibration result
  function automatic step_t step_of(cal_t c);
    step_t  s;
    longint d = wrap_signed(longint'(c.cycle_phase), 20);
    longint k = (c.sub - d + (SUB_PER_CYCLE >> 1)) >>> 20;
    longint sub = -(k * SUB_PER_CYCLE + d);
    longint sec = c.is_large ? -c.sec : 0;
    if (sub >= SUB_PER_SEC) begin
      sub -= SUB_PER_SEC;
      sec += 1;
    end else if (sub <= -SUB_PER_SEC) begin
      sub += SUB_PER_SEC;
      sec -= 1;
    end
    s.sec  = wrap_signed(sec, 48);
    s.sub  = sub;
    s.k    = k;
    s.zero = s.sec == 0 && s.sub == 0;
    return s;
  endfunction

  function automatic bit step_asks(step_t s);
    return !s.zero && (s.k == 0 || s.sec != 0 || abs_l(s.sub) >= STEP_THR);
  endfunction

  // time of day outputs
  task automatic drive_tod();
    tod_sec  <= 48'(loc_sec);
    tod_ns   <= 30'(loc_sub >> 16);
    tod_frac <= 16'(loc_sub);
  endtask

  task automatic norm_time(inout longint sec, inout longint sub);
    while (sub >= SUB_PER_SEC) begin
      sub -= SUB_PER_SEC;
      sec++;
    end
    while (sub < 0) begin
      sub += SUB_PER_SEC;
      sec--;
    end
  endtask

  // local minus master time at the current ref edge, in 2^-16 ns
  function automatic real time_error();
    real d = real'(loc_sec - mst_sec) * real'(SUB_PER_SEC);
    return d + real'(loc_sub - mst_sub) - m_frac * real'(SUB_PER_CYCLE);
  endfunction

  function automatic real frac(real x);
    return x - $floor(x);
  endfunction

  // setpoint from the plant's own delay, in phase steps
  function automatic int setpoint_of();
    return int'($floor(frac(delay_cyc) * N + 0.5)) % N;
  endfunction

  // one rising ref edge in the helper domain makes one per-beat sample
  task automatic ref_edge(int tag);
    int p = ref_seen ? ((tag - ref_tag_last) & TAG_MASK) : PERIOD_ONES;
    bit slip;
    if (rx_wait) begin
      // waiting rx edge: nearer of the two ref edges
      int d = (rx_wait_tag - ref_tag_last) & TAG_MASK;
      int d_next = (tag - rx_wait_tag) & TAG_MASK;
      int r = (d_next < d) ? tag : ref_tag_last;
      rx_phase_now = (rx_wait_tag - r) & (N - 1);
      rx_period_now = rx_wait_period;
      rx_paired = 1;
      rx_wait = 0;
    end
    if (ext_wait) begin
      int d = (ext_wait_tag - ref_tag_last) & TAG_MASK;
      int d_next = (tag - ext_wait_tag) & TAG_MASK;
      int r = (d_next < d) ? tag : ref_tag_last;
      ext_phase_now = (ext_wait_tag - r) & (N / 4 - 1);
      ext_period_now = ext_wait_period;
      ext_paired = 1;
      ext_wait = 0;
    end
    slip = (p == PERIOD_ONES) || (ref_period == PERIOD_ONES) ||
        (abs_l(longint'(p) - longint'(ref_period)) > longint'(ref_period / 8));
    ref_period_prev = ref_period;
    ref_period = p;
    ref_tag_last = tag;
    ref_seen = 1;

    // no rx edge for longer than a beat and an eighth
    if (!rx_paired && since_rx > p + p / 8) rx_slip_now = 1;
    if (!ext_paired && since_ext > 6 * p + p / 4 + (6 * p + p / 4) / 8) ext_slip_now = 1;

    q_ref_tag = tag;
    q_ref_period = p;
    q_ref_slip = slip || (inject_slip > 0);
    q_rx_ok = rx_paired;
    if (rx_paired) begin
      q_rx_phase  = rx_phase_now;
      q_rx_period = rx_period_now;
    end
    q_rx_slip = rx_slip_now;
    q_ext_ok  = ext_paired;
    if (ext_paired) begin
      q_ext_phase  = ext_phase_now;
      q_ext_period = ext_period_now;
    end
    q_ext_slip = ext_slip_now;
    if (inject_slip > 0) inject_slip--;
    rx_paired = 0;
    ext_paired = 0;
    rx_slip_now = 0;
    ext_slip_now = 0;
    smp_due = SAMPLE_DELAY;
  endtask

  task automatic rx_edge(int tag);
    int period = rx_seen ? ((tag - rx_tag_last) & TAG_MASK) : PERIOD_ONES;
    int d = (tag - ref_tag_last) & TAG_MASK;
    rx_tag_last = tag;
    rx_seen = 1;
    since_rx = 0;
    if (period == PERIOD_ONES || abs_l(
            longint'(period) - longint'(ref_period)
        ) > longint'(ref_period / 8))
      rx_slip_now = 1;
    if (ref_seen && d <= ref_period / 2) begin
      rx_phase_now = d & (N - 1);
      rx_period_now = period;
      rx_paired = 1;
    end else begin
      rx_wait = 1;
      rx_wait_tag = tag;
      rx_wait_period = period;
    end
  endtask

  task automatic ext_edge(int tag);
    int period = ext_seen ? ((tag - ext_tag_last) & TAG_MASK) : PERIOD_ONES;
    int d = (tag - ref_tag_last) & TAG_MASK;
    int expect_period = 6 * ref_period + ref_period / 4;
    ext_tag_last = tag;
    ext_seen = 1;
    since_ext = 0;
    if (period == PERIOD_ONES || abs_l(
            longint'(period) - longint'(expect_period)
        ) > longint'(expect_period / 8))
      ext_slip_now = 1;
    if (ref_seen && d <= ref_period / 2) begin
      ext_phase_now = d & (N / 4 - 1);
      ext_period_now = period;
      ext_paired = 1;
    end else begin
      ext_wait = 1;
      ext_wait_tag = tag;
      ext_wait_period = period;
    end
  endtask

  // one helper edge at fraction a of the current ref cycle
  task automatic helper_edge(real a, real inc_m, real inc_e);
    bit level;
    hlp_tag = (hlp_tag + 1) & TAG_MASK;
    since_rx++;
    since_ext++;
    level = a < 0.5;
    if (level && !ref_level) ref_edge(hlp_tag);
    ref_level = level;
    if (link_on) begin
      level = frac(m_frac + a * inc_m - delay_cyc) < 0.5;
      if (level && !rx_level) rx_edge(hlp_tag);
      rx_level = level;
    end
    if (ext_on && hlp_tag % 25 == 0) begin
      level = frac(e_frac + a * inc_e) < 0.5;
      if (level && !ext_level) ext_edge(hlp_tag);
      ext_level = level;
    end
  endtask

  // plant step of one ref cycle
  task automatic plant_cycle();
    real y_loc = y_loc0 + (real'(dac_loc) - 32768.0) * PULL_PER_CODE;
    real y_hlp = y_hlp0 + (real'(dac_hlp) - 32768.0) * PULL_PER_CODE;
    real inc_h = real'(N) / real'(N + 1) * (1.0 + y_hlp) / (1.0 + y_loc);
    real inc_m = 1.0 / (1.0 + y_loc);
    real inc_e = 0.16 / (1.0 + y_loc);
    real h_end = hlp_frac + inc_h;
    int  edges = int'($floor(h_end));
    real e_end;
    real a;

    err_sub = time_error();
    drive_tod();

    // 10 MHz level on the ref edge and the 400 ns windows, which after a step
    // resume at the first boundary more than 400 ns after the new time
    if (windows_on) begin
      if (win_pos == 26) begin
        ext10_pattern <= win_bits;
        ext10_valid   <= 1'b1;
        win_pos = -1;
      end else if (win_wait) begin
        if (loc_sec > win_resume_sec || (loc_sec == win_resume_sec && loc_sub >= win_resume_sub))
        begin
          win_wait = 0;
          win_pos  = 0;
        end
      end else if (win_pos < 0 && (loc_sub % (SUB_PER_NS * 400)) < SUB_PER_CYCLE) begin
        win_pos = 0;
      end
      if (win_pos >= 0 && win_pos < 25) win_bits[win_pos] = frac(e_frac) < 0.5;
      if (win_pos >= 0) win_pos++;
    end

    for (int i = 1; i <= edges; i++) helper_edge((real'(i) - hlp_frac) / inc_h, inc_m, inc_e);
    hlp_frac = h_end - real'(edges);

    // master clock and its labels
    m_frac += inc_m;
    if (m_frac >= 1.0) begin
      m_frac -= 1.0;
      mst_sub += SUB_PER_CYCLE;
      norm_time(mst_sec, mst_sub);
    end

    // 10 MHz and the pps on every PPS_DIV-th rising edge
    e_end = e_frac + inc_e;
    if (e_end >= 1.0) begin
      e_count++;
      if (ext_on && e_count % PPS_DIV == 0) begin
        a = (1.0 - e_frac) / inc_e;
        pps_after_edge = a * 16.0;
        pps_label_sec = loc_sec;
        pps_label_sub = loc_sub;
        pps_due = 3;
      end
      e_end -= 1.0;
    end
    e_frac = e_end;

    // local time of day
    loc_sub += SUB_PER_CYCLE;
    norm_time(loc_sec, loc_sub);
  endtask

  // calibration result from the plant's truth
  task automatic send_cal();
    cal_t   c;
    longint sd = loc_sec - mst_sec;
    longint u = loc_sub - mst_sub - longint'(m_frac * real'(SUB_PER_CYCLE)) + cal_noise;
    longint t2_sub = loc_sub - 64'd300 * SUB_PER_CYCLE;
    longint t2_sec = loc_sec;
    if (sd >= -1 && sd <= 1) begin
      c.sub = u + sd * SUB_PER_SEC;
      c.sec = 0;
      c.is_large = 0;
    end else if (u < 0) begin
      c.sub = u + SUB_PER_SEC;
      c.sec = sd - 1;
      c.is_large = 1;
    end else if (u >= SUB_PER_SEC) begin
      c.sub = u - SUB_PER_SEC;
      c.sec = sd + 1;
      c.is_large = 1;
    end else begin
      c.sub = u;
      c.sec = sd;
      c.is_large = 1;
    end
    c.cycle_phase = int'((loc_sub - mst_sub) & (SUB_PER_CYCLE - 1));
    norm_time(t2_sec, t2_sub);
    c.t2_sec  = t2_sec;
    c.t2_ns   = t2_sub >> 16;
    c.valid   = 1;
    cal_noise = longint'(urand_range(-300, 300));
    cal_pend  = c;
    cal_valid <= 1'b1;
    cal_offset_sec <= 48'(c.sec);
    cal_offset_sub <= 64'(c.sub);
    cal_offset_large <= c.is_large;
    cal_cycle_phase <= 20'(c.cycle_phase);
    cal_t2 <= {48'(t2_sec), 30'(c.t2_ns), 16'(t2_sub)};
    cal_setpoint_valid <= 1'b1;
  endtask

  // the delay and bit slide give the phase setpoint
  task automatic set_path(real fiber_ns, int new_slide);
    slide = new_slide;
    delay_cyc = (fiber_ns + 0.8 * real'(slide)) / 16.0;
    cal_setpoint <= LOG2'(setpoint_of());
    cal_setpoint_upd <= 1'b1;
    sp_now = setpoint_of();
  endtask

  real fiber_ns;

  // monitor: the spec's rules against what the dut does
  task automatic monitor();
    int st = int'(srv_state);

    for (int b = 0; b < 6; b++) if (srv_evt[b]) evt_count[b]++;

    // the update starts: the state in force after the at-once rules
    if (upd_open && cycle == upd_cycle + 1) begin
      upd_state = st;
      pred_step = 0;
      step_seen_in_update = 0;
      if (st == S_TRACK || st == S_RELOCK) begin
        if (upd_rx_ok) begin
          bit under_thr = abs_l(upd_err) <= LOCK_THR;
          if (under_thr != pred_locked) begin
            pred_lcount++;
            if (pred_lcount >= LOCK_COUNT) begin
              pred_locked = under_thr;
              pred_lcount = 0;
            end
          end else pred_lcount = 0;
        end
        if (!master_mode() && cal_used.valid && !upd_req_up) begin
          step_t s = step_of(cal_used);
          if (!step_asks(s)) pred_asks = 0;
          else begin
            pred_asks++;
            if (pred_asks >= STEP_COUNT) begin
              pred_asks = 0;
              pred_step = 1;
              pred_step_value = s;
            end
          end
        end
      end else begin
        pred_locked = 0;
        pred_lcount = 0;
        pred_asks   = 0;
      end
      if (st == S_STEP && cal_used.valid && !upd_req_up) begin
        if (cal_used.t2_sec > settle_sec ||
            (cal_used.t2_sec == settle_sec && cal_used.t2_ns > settle_ns)) begin
          step_t s = step_of(cal_used);
          if (!s.zero) begin
            pred_step = 1;
            pred_step_value = s;
          end
        end
      end
    end

    // step requests: when and what the rules predict
    if (step_req && !step_req_q) begin
      steps++;
      last_step_sec = longint'($signed(step_sec));
      last_step_sub = longint'($signed(step_sub));
      if (!master_mode()) begin
        if (!upd_open || !pred_step) fail($sformatf("step request not predicted (state %0d)", st));
        else if (longint'($signed(
                step_sec
            )) != pred_step_value.sec || longint'($signed(
                step_sub
            )) != pred_step_value.sub)
          fail($sformatf(
               "step %0d s %0d, expected %0d s %0d",
               $signed(
                   step_sec
               ),
               $signed(
                   step_sub
               ),
               pred_step_value.sec,
               pred_step_value.sub
               ));
        step_seen_in_update = 1;
      end
      $display("[%0d] step %0d s %0d sub (%0.3f ns), state %0d", cycle, $signed(step_sec),
               $signed(step_sub), real'($signed(step_sub)) / 65536.0, st);
    end

    // the update has ended
    if (upd_open && cycle == upd_cycle + UPDATE_WINDOW) begin
      upd_open = 0;
      if (pred_step && !step_seen_in_update && !master_mode())
        fail($sformatf("predicted step request missing (state %0d)", upd_state));
      if ((st == S_TRACK || st == S_RELOCK) && (upd_state == S_TRACK || upd_state == S_RELOCK) &&
          !master_mode() && srv_locked != pred_locked)
        fail($sformatf("srv_locked %0d, lock rule gives %0d", srv_locked, pred_locked));
      if (upd_state == S_RELOCK && st == S_TRACK && !srv_locked) fail("relock left without lock");
    end

    // settle time: start of the update that left SETTLE for STEP
    if (prev_state == S_SETTLE && st == S_STEP) begin
      settle_sec = upd_tod_sec;
      settle_ns  = upd_tod_ns;
    end
    if (st != prev_state) $display("[%0d] state %0d -> %0d", cycle, prev_state, st);
    prev_state = st;
    step_req_q = step_req;
  endtask

  function automatic bit master_mode();
    return cfg_role_master;
  endfunction

  // clock: plant, emulated vp_tod, sample crossing, calibration results
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);

    smp_valid <= 1'b0;
    cal_valid <= 1'b0;
    cal_setpoint_upd <= 1'b0;
    ext10_valid <= 1'b0;
    ext_pps_valid <= 1'b0;
    step_ack <= 1'b0;

    if (rst_n) begin
      monitor();

      // emulated vp_tod: the step shows with its acknowledge
      if (step_req && !step_ack && ack_timer == 0) ack_timer = urand_range(1, 3);
      else if (ack_timer > 0) begin
        ack_timer--;
        if (ack_timer == 0) begin
          loc_sec += longint'($signed(step_sec));
          loc_sub += longint'($signed(step_sub));
          norm_time(loc_sec, loc_sub);
          step_ack <= 1'b1;
          pred_asks = 0;
          win_pos   = -1;
          win_wait  = 1;
          if (loc_sub / SUB_PER_NS >= 64'd999999200) begin
            win_resume_sec = loc_sec + 1;
            win_resume_sub = 0;
          end else begin
            win_resume_sec = loc_sec;
            win_resume_sub = (loc_sub / (SUB_PER_NS * 400) + 2) * SUB_PER_NS * 400;
          end
        end
      end
    end

    cur_sec = loc_sec;
    cur_sub = loc_sub;
    plant_cycle();

    if (pps_due > 0) begin
      pps_due--;
      if (pps_due == 0) begin
        ext_pps_valid <= 1'b1;
        ext_pps_ts <= {48'(pps_label_sec), 30'(pps_label_sub >> 16), 16'(pps_label_sub)};
      end
    end

    if (smp_due > 0) begin
      smp_due--;
      if (smp_due == 0) begin
        beats++;
        if (link_on) beats_rx_up++;
        smp_valid <= 1'b1;
        smp_ref_tag <= 24'(q_ref_tag);
        smp_ref_period <= 24'(q_ref_period);
        smp_ref_slip <= q_ref_slip;
        smp_rx_ok <= q_rx_ok;
        smp_rx_phase <= LOG2'(q_rx_phase);
        smp_rx_period <= 24'(q_rx_period);
        smp_rx_slip <= q_rx_slip;
        smp_ext_ok <= q_ext_ok;
        smp_ext_phase <= LOG2'(q_ext_phase);
        smp_ext_period <= 24'(q_ext_period);
        smp_ext_slip <= q_ext_slip;
        if (rst_n && !upd_open) begin
          // this sample starts an update: its error, calibration result and time
          upd_open = 1;
          upd_cycle = cycle + 1;
          upd_rx_ok = q_rx_ok;
          upd_err = wrap_signed(longint'(sp_now) - longint'(q_rx_phase), LOG2);
          upd_tod_sec = cur_sec;
          upd_tod_ns = cur_sub >> 16;
          upd_req_up = step_req;
          cal_used = cal_pend;
          cal_pend.valid = 0;
        end
        if (cal_every > 0 && link_on && master_valid && beats % cal_every == 0)
          cal_due = urand_range(100, 800);
      end
    end

    if (cal_due > 0) begin
      cal_due--;
      if (cal_due == 0) send_cal();
    end
  end

  // waits for a number of samples
  task automatic wait_beats(int count);
    int target = beats + count;
    while (beats < target) @(posedge clk);
  endtask

  // waits for a state, up to a bound in samples; returns the samples taken
  task automatic wait_state(int state, int bound, output int taken);
    int start = beats;
    while (int'(srv_state) != state && beats - start < bound) @(posedge clk);
    taken = beats - start;
    if (int'(srv_state) != state)
      fail($sformatf("state %0d not reached in %0d samples", state, bound));
  endtask

  task automatic wait_locked(int bound, output int taken);
    int start = beats;
    while (!srv_locked && beats - start < bound) @(posedge clk);
    taken = beats - start;
    if (!srv_locked) fail($sformatf("no lock within %0d samples", bound));
  endtask

  // lets the update in flight finish, so a level change lands between updates
  task automatic between_updates();
    while (upd_open || smp_due > 0 && smp_due < 3) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // true time error over a number of samples: mean and worst case in ps
  task automatic measure(int count, real limit_ps, string what);
    real sum = 0.0;
    real sum2 = 0.0;
    real worst = 0.0;
    int  n = 0;
    int  target = beats + count;
    while (beats < target) begin
      @(posedge clk);
      if (smp_valid) begin
        real e = err_sub * 1000.0 / 65536.0;
        sum += e;
        sum2 += e * e;
        n++;
        if (e > worst || -e > worst) worst = (e < 0) ? -e : e;
        if (!srv_locked) fail($sformatf("%s: lock lost", what));
      end
    end
    $display("%s: time error mean %0.1f ps, rms %0.1f ps, worst %0.1f ps over %0d samples", what,
             sum / n, $sqrt(sum2 / n), worst, n);
    if (worst > limit_ps)
      fail($sformatf("%s: time error %0.1f ps beyond %0.1f ps", what, worst, limit_ps));
  endtask

  // slave from reset to lock, with the step checked against the plant
  task automatic acquire(int bound);
    int taken;
    int steps_before = steps;
    wait_locked(bound, taken);
    $display("locked after %0d samples, %0d step(s)", beats, steps - steps_before);
    if (int'(srv_state) != S_TRACK) fail("locked outside TRACK");
  endtask

  // holdover: entry, the drift against the plant, then the exit and relock without a step
  real hold_err_start;

  task automatic check_hold_entry(string cause, int at_once);
    int waited = 0;
    while (!srv_holdover && waited < (at_once ? 3 : (SLIP_BURST + 2) * (N + 64))) begin
      @(posedge clk);
      waited++;
    end
    if (!srv_holdover) fail($sformatf("%s: no holdover", cause));
    else if (at_once && waited > 2) fail($sformatf("%s: holdover after %0d cycles", cause, waited));
    if (srv_locked || srv_track) fail($sformatf("%s: lock still reported in holdover", cause));
    hold_err_start = err_sub;
    repeat (2) @(posedge clk);
  endtask

  task automatic check_relock(string cause, int bound);
    int  taken;
    int  steps_before = steps;
    int  start = beats;
    real drift;
    wait_state(S_RELOCK, bound, taken);
    drift = (err_sub - hold_err_start) * 1000.0 / 65536.0;
    $display("%s: holdover drift %0.1f ps", cause, drift);
    if (drift > 1000.0 || drift < -1000.0)
      fail($sformatf("%s: holdover drift %0.1f ps", cause, drift));
    wait_locked(500, taken);
    $display("%s: relocked %0d samples after the exit conditions", cause, beats - start);
    wait_beats(20);
    if (steps != steps_before) fail($sformatf("%s: relock stepped the time", cause));
    if (int'(srv_state) != S_TRACK) fail($sformatf("%s: not back in TRACK", cause));
  endtask

  // the pps edge lands 8 ns after a ref edge and on a whole millisecond of the time
  task automatic check_pps(int count);
    real off_ns;
    real label_ms;
    for (int i = 0; i < count; i++) begin
      @(posedge ext_pps_valid);
      off_ns   = pps_after_edge;
      label_ms = (real'(pps_label_sub % (SUB_PER_NS * 1000000)) / 65536.0 + off_ns) / 1.0e6;
      label_ms = label_ms - $floor(label_ms + 0.5);
      $display("pps %0.3f ns after the ref edge, %0.1f ps from the millisecond", off_ns,
               label_ms * 1.0e9);
      if (off_ns < 8.0 - EXT_QUANTUM_NS || off_ns > 8.0 + EXT_QUANTUM_NS)
        fail($sformatf("pps %0.3f ns after ref edge", off_ns));
      if (label_ms * 1.0e6 > EXT_QUANTUM_NS || label_ms * 1.0e6 < -EXT_QUANTUM_NS)
        fail("pps off the whole millisecond");
      if (!srv_locked) fail("ext lock lost");
    end
  endtask

  initial begin
    real loc_ppm;
    real hlp_ppm;
    int  taken;
    if (!$value$plusargs("test=%s", test_name)) test_name = "acquire";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("loc_ppm=%f", loc_ppm)) loc_ppm = 20.0;
    if (!$value$plusargs("hlp_ppm=%f", hlp_ppm)) hlp_ppm = -20.0;
    void'($urandom(seed));

    y_loc0 = loc_ppm * 1.0e-6;
    y_hlp0 = hlp_ppm * 1.0e-6;
    hlp_frac = real'($urandom % 1000) / 1000.0;
    m_frac = real'($urandom % 1000) / 1000.0;
    e_frac = real'($urandom % 1000) / 1000.0;
    e_count = 0;
    hlp_tag = $urandom & TAG_MASK;
    link_on = 1;
    ext_on = 0;
    ref_seen = 0;
    rx_seen = 0;
    ext_seen = 0;
    ref_period = PERIOD_ONES;
    rx_wait = 0;
    ext_wait = 0;
    rx_paired = 0;
    ext_paired = 0;
    rx_slip_now = 0;
    ext_slip_now = 0;
    since_rx = 0;
    since_ext = 0;
    smp_due = 0;
    inject_slip = 0;
    cal_every = 4;
    cal_due = 0;
    cal_noise = 0;
    pps_due = 0;
    win_pos = -1;
    win_wait = 0;
    windows_on = 0;
    ack_timer = 0;
    upd_open = 0;
    pred_locked = 0;
    pred_lcount = 0;
    pred_asks = 0;
    settle_sec = 0;
    settle_ns = 0;
    prev_state = 0;
    cal_pend.valid = 0;
    cal_used.valid = 0;

    // local time starts at zero, the master somewhere in its day
    loc_sec = 0;
    loc_sub = 0;
    mst_sec = 1000 + ($urandom % 1000);
    mst_sub = longint'($urandom % 1000000) * SUB_PER_NS * 1000 + longint'($urandom % 65536);
    fiber_ns = 200.0 + real'($urandom % 100000) / 10.0;

    cfg_restart = 1'b0;
    cfg_role_master = 1'b0;
    cfg_extref = 1'b0;
    smp_valid = 1'b0;
    smp_ref_tag = '0;
    smp_ref_period = '0;
    smp_ref_slip = 1'b0;
    smp_rx_ok = 1'b0;
    smp_rx_phase = '0;
    smp_rx_period = '0;
    smp_rx_slip = 1'b0;
    smp_ext_ok = 1'b0;
    smp_ext_phase = '0;
    smp_ext_period = '0;
    smp_ext_slip = 1'b0;
    rx_avg_valid = 1'b1;
    dmtd_up = 1'b1;
    link_up = 1'b1;
    link_epoch = 8'd1;
    master_valid = 1'b1;
    cal_valid = 1'b0;
    cal_offset_sec = '0;
    cal_offset_sub = '0;
    cal_offset_large = 1'b0;
    cal_cycle_phase = '0;
    cal_t2 = '0;
    cal_setpoint = '0;
    cal_setpoint_valid = 1'b0;
    cal_setpoint_upd = 1'b0;
    ext_pps_valid = 1'b0;
    ext_pps_ts = '0;
    ext10_pattern = '0;
    ext10_valid = 1'b0;
    step_ack = 1'b0;
    for (int b = 0; b < 6; b++) evt_count[b] = 0;

    case (test_name)
      "subcycle": begin
        // whole cycles already agree, only the sub-cycle labels differ
        mst_sec = 0;
        mst_sub = longint'(urand_range(1, 15)) * SUB_PER_NS + longint'($urandom % 65536);
        m_frac  = 0.0;
      end
      "large": begin
        mst_sec = 1700000000 + ($urandom % 1000);
      end
      "free", "ext", "ext_shift", "ext_restart": begin
        cfg_role_master = 1'b1;
        cfg_extref = test_name != "free";
        link_on = 0;
        link_up = 1'b0;
        master_valid = 1'b0;
        cal_every = 0;
        ext_on = cfg_extref;
        windows_on = ext_on;
      end
      default: ;
    endcase
    set_path(fiber_ns, urand_range(0, 19));
    if (test_name == "subcycle") begin
      // local edges start on the master's, so the residue is the label difference only
      delay_cyc = real'(setpoint_of()) / real'(N);
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "acquire", "subcycle", "large": begin
        acquire(2000);
        measure(200, 150.0, "track");
        if (test_name == "large" && last_step_sec < 1700000000)
          fail($sformatf("step of %0d s for a 1.7e9 s offset", last_step_sec));
        if (test_name == "subcycle" && (last_step_sec != 0 || abs_l(
                last_step_sub
            ) >= SUB_PER_CYCLE))
          fail("first step not inside one cycle");
        if (steps != 1) fail($sformatf("%0d steps, one expected", steps));
      end

      "step_count": begin
        acquire(2000);
        measure(50, 150.0, "before");
        // the master steps by 40 cycles: STEP_COUNT results later the slave follows
        mst_sub += 64'd40 * SUB_PER_CYCLE;
        norm_time(mst_sec, mst_sub);
        wait_beats(STEP_COUNT * cal_every + 8);
        if (steps != 2) fail($sformatf("%0d steps after the master's whole-cycle step", steps));
        wait_locked(500, taken);
        measure(50, 150.0, "after whole-cycle step");
        // a sub-cycle master step: k is zero, so any size asks
        mst_sub += 64'd3 * SUB_PER_NS + 64'd1234;
        norm_time(mst_sec, mst_sub);
        wait_beats(STEP_COUNT * cal_every + 8);
        if (steps != 3) fail($sformatf("%0d steps after the master's sub-cycle step", steps));
        wait_beats(100);
        wait_locked(500, taken);
        measure(50, 150.0, "after sub-cycle step");
      end

      "hold_link": begin
        acquire(2000);
        wait_beats(HOLD_SETTLE);
        measure(20, 150.0, "before");
        between_updates();
        // 5 ms without link, then a new bit slide
        link_on = 0;
        link_up <= 1'b0;
        rx_avg_valid <= 1'b0;
        check_hold_entry("link", 1);
        if (evt_count[1] != 1 || evt_count[3] != 1) fail("holdover or unlock event missing");
        wait_beats(305);
        if (!srv_holdover) fail("link: left holdover with the link down");
        link_on = 1;
        rx_seen = 0;
        link_up <= 1'b1;
        link_epoch <= link_epoch + 8'd1;
        set_path(fiber_ns, (slide + urand_range(8, 12)) % 20);
        wait_beats(16);
        if (!srv_holdover) fail("link: left holdover before the rx average was valid");
        rx_avg_valid <= 1'b1;
        check_relock("link", 10);
        measure(100, 150.0, "after relock");
      end

      "hold_master": begin
        acquire(2000);
        wait_beats(HOLD_SETTLE);
        between_updates();
        master_valid <= 1'b0;
        check_hold_entry("master", 1);
        wait_beats(50);
        if (!srv_holdover) fail("master: left holdover without a master");
        // a fresh Announce is enough, the bit slide has not changed
        master_valid <= 1'b1;
        check_relock("master", 3);
        measure(100, 150.0, "after relock");
      end

      "hold_helper": begin
        acquire(2000);
        wait_beats(HOLD_SETTLE);
        between_updates();
        dmtd_up <= 1'b0;
        @(posedge clk);
        dmtd_up <= 1'b1;
        check_hold_entry("helper", 1);
        if (srv_hlp_locked) fail("helper still locked after dmtd down");
        check_relock("helper", 300);
        measure(100, 150.0, "after relock");
      end

      "hold_slip": begin
        acquire(2000);
        wait_beats(HOLD_SETTLE);
        // three slips then one in the next window: no holdover
        while (window_pos != 56) @(posedge clk);
        inject_slip = SLIP_BURST - 1;
        while (window_pos != 2) @(posedge clk);
        inject_slip = 1;
        wait_beats(20);
        if (srv_holdover) fail("slips of two windows entered holdover");
        // a burst inside one window
        while (window_pos != 10) @(posedge clk);
        inject_slip = SLIP_BURST;
        check_hold_entry("slip", 0);
        check_relock("slip", 3);
        measure(100, 150.0, "after relock");
        if (evt_count[0] != 2 * SLIP_BURST) fail($sformatf("%0d slip events", evt_count[0]));
      end

      "free": begin
        int loc_reqs = 0;
        wait_state(S_FREE, 1000, taken);
        repeat (UPDATE_WINDOW) @(posedge clk);
        for (int i = 0; i < 200 * N; i++) begin
          @(posedge clk);
          if (loc_req) loc_reqs++;
        end
        if (loc_reqs != 0) fail($sformatf("%0d local requests in FREE", loc_reqs));
        if (dac_loc != NOMINAL) fail($sformatf("local dac at %h in FREE", dac_loc));
        if (!srv_hlp_locked) fail("helper not locked in FREE");
        if (u_dac_loc.frames != 1) fail($sformatf("%0d local frames", u_dac_loc.frames));
      end

      "ext": begin
        wait_state(S_TRACK, 6000, taken);
        wait_locked(1000, taken);
        check_pps(4);
        if (steps != 1) fail($sformatf("%0d steps", steps));
        // the reference goes away: ext lost, holdover, and back to the same alignment
        ext_on = 0;
        wait_state(S_HOLD, 200, taken);
        repeat (2) @(posedge clk);
        if (evt_count[5] != 1) fail("ext-lost event");
        ext_on   = 1;
        ext_seen = 0;
        wait_state(S_EXT_FREQ, 200, taken);
        wait_state(S_TRACK, 6000, taken);
        wait_locked(1000, taken);
        check_pps(4);
        if (steps > 2) fail($sformatf("%0d steps", steps));
      end

      "ext_shift": begin
        wait_state(S_TRACK, 6000, taken);
        wait_locked(1000, taken);
        check_pps(4);
        // the reference goes away and comes back 37.3 ns later in phase
        ext_on = 0;
        wait_state(S_HOLD, 200, taken);
        e_frac -= 0.373;
        ext_on   = 1;
        ext_seen = 0;
        wait_state(S_EXT_FREQ, 200, taken);
        wait_state(S_TRACK, 6000, taken);
        wait_locked(1000, taken);
        check_pps(4);
        if (steps != 2) fail($sformatf("%0d steps", steps));
      end

      "ext_restart": begin
        wait_state(S_TRACK, 6000, taken);
        wait_locked(1000, taken);
        check_pps(4);
        // restart with the local oscillator 40 ppm away and the reference 21.1 ns earlier
        between_updates();
        y_loc0 = y_loc0 + 40.0e-6;
        e_frac += 0.211;
        cfg_restart <= 1'b1;
        @(posedge clk);
        cfg_restart <= 1'b0;
        wait_state(S_IDLE, 10, taken);
        wait_state(S_TRACK, 6000, taken);
        wait_locked(1000, taken);
        check_pps(4);
        if (steps != 2) fail($sformatf("%0d steps", steps));
      end

      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("events slip %0d holdover %0d lock %0d unlock %0d helper %0d ext %0d", evt_count[0],
             evt_count[1], evt_count[2], evt_count[3], evt_count[4], evt_count[5]);
    $display("PASS %s seed %0d", test_name, seed);
    $finish;
  end

  // slip windows as the rules count them, from the states seen at each update
  always @(posedge clk) begin
    if (!rst_n) window_pos <= 0;
    else if (upd_open && cycle == upd_cycle + UPDATE_WINDOW - 1) begin
      if (int'(srv_state) != S_TRACK && int'(srv_state) != S_RELOCK) window_pos <= 0;
      else if (upd_state != int'(srv_state)) window_pos <= 0;
      else window_pos <= (window_pos + 1) % SLIP_WINDOW;
    end
  end

endmodule
