module tb_stamp;

  timeunit 1fs; timeprecision 1fs;

  `include "vp_defs.vh"
  `include "vp_regs.vh"
  `include "vp_model_dpi.svh"

`ifdef STAMP_LOG2
  localparam int LOG2 = `STAMP_LOG2;
`else
  localparam int LOG2 = 10;
`endif
  localparam int N = 1 << LOG2;
  localparam int ID = 0;
  // a second model that sees a constant local code, to tell which stamps F5 made coarse
  localparam int BLIND_ID = 1;

  typedef logic signed [127:0] wide_t;

  localparam longint UNITS_PER_NS = 65536;
  localparam wide_t UNITS_PER_SEC = 128'd1_000_000_000 * 128'd65536;
  localparam wide_t UNITS_RANGE = UNITS_PER_SEC <<< 48;
  localparam longint STEP_UNITS = 64'd1 << (16 - LOG2);
  localparam int STAMP_STEP = 156 << (14 - LOG2);
  localparam int CALM_MAX = 6 * (N + 1);

  // ref edges at 8 ns + 16 ns x n, helper period 16 ns x (N + 1) / N
  localparam longint REF_FIRST_FS = 8_000_000;
  localparam longint REF_PERIOD_FS = 16_000_000;
  localparam real HLP_FIRST_FS = 3_000_300.0;
  localparam real HLP_PERIOD_FS = 16.0e6 * real'(N + 1) / real'(N);
  localparam longint RELEASE_FS = 1_004_000_000;

  // an rx change this close to a capture edge may be taken by either edge
  localparam longint EDGE_WINDOW_FS = 1000;

  // servo held in SETTLE so that no step moves the time of day
  localparam logic [31:0] LOCK = {16'd8, 16'd64};
  localparam logic [31:0] SETTLE = 32'h0000_FFFF;

  // The ref tag that the helper phase loop sees with ideal clocks, so the
  // helper locks with no frequency feedback. The tag counter starts two
  // helper edges after the release, and a sample leaves the synchronizer two
  // edges after it is taken.
  function automatic int helper_setpoint();
    longint first;
    longint rising;
    real    phase;
    real    advance;
    first   = longint'($ceil((real'(RELEASE_FS) - HLP_FIRST_FS) / HLP_PERIOD_FS));
    phase   = HLP_FIRST_FS + real'(first + 3) * HLP_PERIOD_FS - real'(REF_FIRST_FS);
    phase   = phase - real'(REF_PERIOD_FS) * $floor(phase / real'(REF_PERIOD_FS));
    advance = HLP_PERIOD_FS - real'(REF_PERIOD_FS);
    // each helper edge lands one advance later in the ref period, so count the
    // edges up to the first one past a ref edge
    rising  = first + 3;
    if (phase >= advance) rising += longint'($ceil((real'(REF_PERIOD_FS) - phase) / advance));
    return int'((rising + 1 - first) % N);
  endfunction

  localparam int HLP_SETPOINT = helper_setpoint();

  // run options
  string         test;
  int            seed;
  real           rx_ppm;
  real           rx_phase_ns;
  real           jitter_ps;
  int            trim;
  longint        run_us;
  int            gap_max;
  int            expect_fine;
  int            min_fine_pct;
  int            min_wraps;
  int            rollover;
  int            avg_log2;
  int            aim;
  int            min_changed;
  int            load;
  int            load_small;
  int            load_beats;
  int            min_loads;
  int            pull;
  int            ramp;
  int            ramp_beats;
  int            ramp_steps;
  int            cancel;
  int            cancel_at;
  int            cancel_len;
  int            cancel_every;
  int            cancel_pair;
  int            remote;
  longint        max_cycles;

  // random numbers
  bit     [63:0] rng_state;

  function automatic bit [63:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic real gauss(real sd);
    real u1;
    real u2;
    if (sd <= 0.0) return 0.0;
    u1 = (real'(rnd() >> 11) + 0.5) / 9007199254740992.0;
    u2 = (real'(rnd() >> 11) + 0.5) / 9007199254740992.0;
    return sd * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  task automatic wait_until(real t);
    longint target;
    longint now;
    now = longint'($time);
    target = longint'($floor(t + 0.5));
    if (target <= now) target = now + 1;
    #(target - now);
  endtask

  // clocks
  logic   clk_ref = 1'b0;
  logic   clk_rx = 1'b0;
  logic   clk_dmtd = 1'b0;
  bit     clocks_on = 1'b0;
  real    rx_period_fs;
  real    rx_first_fs;
  longint rx_edge;
  longint rx_edge_fs       [longint];

  initial begin : ref_gen
    wait (clocks_on);
    #(REF_FIRST_FS - REF_PERIOD_FS / 2);
    forever #(REF_PERIOD_FS / 2) clk_ref = ~clk_ref;
  end

  initial begin : hlp_gen
    longint k;
    real    t;
    wait (clocks_on);
    k = 0;
    forever begin
      t = HLP_FIRST_FS + real'(k) * HLP_PERIOD_FS;
      wait_until(t);
      clk_dmtd = 1'b1;
      wait_until(t + HLP_PERIOD_FS / 2.0);
      clk_dmtd = 1'b0;
      k++;
    end
  end

  // With pull set, the local VCXO follows the local code at 50 ppm per 32768 codes
  // from the code of pull_base on. The bench keeps the ref clock ideal, so the rx
  // clock moves the other way instead, which gives the same phase in ref time.
  localparam real PULL_PPM = 50.0;
  // With remote set, the code goes to the far node's VCXO instead, so the rx clock
  // moves as a master sees a slave move and the local code, and with it F5, stays.
  bit pull_on = 1'b0;
  int pull_base = 0;
  int remote_code = 0;

  function automatic int pull_code();
    return remote ? remote_code : int'(u_top.u_osc.loc_last_o);
  endfunction

  function automatic real rx_ppm_now();
    if (!pull_on) return rx_ppm;
    if (remote) return rx_ppm + PULL_PPM * real'(remote_code - pull_base) / 32768.0;
    return rx_ppm - PULL_PPM * real'(int'(u_top.u_osc.loc_last_o) - pull_base) / 32768.0;
  endfunction

  task automatic load_code(input int code);
    if (remote) remote_code = code;
    else apb_write(VP_REG_MAN_LOC, 32'(code));
  endtask

  // rx edges carry their own jitter, and the bench keeps the time of each
  initial begin : rx_gen
    longint k;
    real    base;
    wait (clocks_on);
    k = 0;
    base = rx_first_fs;
    forever begin
      if (!pull) base = rx_first_fs + real'(k) * rx_period_fs;
      wait_until(base + gauss(jitter_ps * 1000.0));
      rx_edge_fs[k] = longint'($time);
      if (rx_edge_fs.exists(k - 256)) rx_edge_fs.delete(k - 256);
      rx_edge = k;
      clk_rx  = 1'b1;
      wait_until(base + rx_period_fs / 2.0);
      clk_rx = 1'b0;
      if (pull) base += real'(REF_PERIOD_FS) / (1.0 + rx_ppm_now() * 1.0e-6);
      k++;
    end
  end

  // resets and pcs
  logic        rst_por_n = 1'b1;
  logic [15:0] rx_data = '0;
  logic [ 1:0] rx_dv = '0;
  logic [ 1:0] rx_er = '0;
  logic        rx_sync = 1'b0;

  // apb
  logic        apb_psel = 1'b0;
  logic        apb_penable = 1'b0;
  logic        apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [ 3:0] apb_pstrb = '0;
  wire  [31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;

  vp_top #(
      .VP_MASTER_EN           (1),
      .VP_EXTREF_EN           (1),
      .VP_DMTD_LOG2           (LOG2),
      .VP_RST_FUP_TIMEOUT     (32'd0),
      .VP_RST_DRESP_TIMEOUT   (32'd0),
      .VP_RST_ANNOUNCE_TIMEOUT(32'd0),
      .VP_RST_HLP_KP          (32'h0009_9C40),
      .VP_RST_HLP_KI          (32'h000E_9C40),
      .VP_RST_FREQ_KP         (32'h0000_0000),
      .VP_RST_FREQ_KI         (32'h0007_9C40),
      .VP_RST_PHASE_KP        (32'h0009_9C40),
      .VP_RST_PHASE_KI        (32'h000E_9C40),
      .VP_RST_LOCK            (LOCK),
      .VP_RST_SETTLE          (SETTLE),
      .VP_RST_FREQ_TOL        (32'd1),
      .VP_RST_HLP_SETPOINT    (32'(HLP_SETPOINT))
  ) u_top (
      .clk_ref_i        (clk_ref),
      .clk_rx_i         (clk_rx),
      .clk_dmtd_i       (clk_dmtd),
      .rst_por_n_i      (rst_por_n),
      .rst_ref_n_i      (1'b1),
      .rst_rx_n_i       (1'b1),
      .rst_dmtd_n_i     (1'b1),
      .pcs_rx_data_i    (rx_data),
      .pcs_rx_dv_i      (rx_dv),
      .pcs_rx_er_i      (rx_er),
      .pcs_rx_sync_i    (rx_sync),
      .pcs_rx_bitslide_i(5'd0),
      .pcs_tx_data_o    (),
      .pcs_tx_en_o      (),
      .pcs_tx_er_o      (),
      .dac_loc_sclk_o   (),
      .dac_loc_cs_n_o   (),
      .dac_loc_mosi_o   (),
      .dac_hlp_sclk_o   (),
      .dac_hlp_cs_n_o   (),
      .dac_hlp_mosi_o   (),
      .ext_10m_i        (1'b0),
      .ext_pps_i        (1'b0),
      .pps_o            (),
      .apb_psel_i       (apb_psel),
      .apb_penable_i    (apb_penable),
      .apb_pwrite_i     (apb_pwrite),
      .apb_paddr_i      (apb_paddr),
      .apb_pwdata_i     (apb_pwdata),
      .apb_pstrb_i      (apb_pstrb),
      .apb_pprot_i      (3'b000),
      .apb_prdata_o     (apb_prdata),
      .apb_pready_o     (apb_pready),
      .apb_pslverr_o    (apb_pslverr),
      .irq_o            ()
  );

  // run control
  longint cycle = 0;
  int     errors = 0;

  always @(posedge clk_ref) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d ref cycles without an end", max_cycles);
  end

  // checks go on after a failure, and the run ends with $fatal
  function automatic void fail(input string message);
    errors++;
    if (errors <= 40) $display("%%Error: cycle %0d: %s", cycle, message);
  endfunction

  function automatic wide_t wide_abs(input wide_t value);
    return value < 0 ? -value : value;
  endfunction

  // timestamps as a count of 2^-16 ns, seconds modulo 2^48
  function automatic wide_t ts_units(input logic [93:0] ts);
    return wide_t'(ts[93:46]) * UNITS_PER_SEC + wide_t'(ts[45:16]) * UNITS_PER_NS +
        wide_t'(ts[15:0]);
  endfunction

  function automatic wide_t wrap_units(input wide_t count);
    wide_t r;
    r = count % UNITS_RANGE;
    if (r < 0) r += UNITS_RANGE;
    return r;
  endfunction

  function automatic logic [93:0] units_ts(input wide_t count);
    wide_t r;
    wide_t sub;
    r   = wrap_units(count);
    sub = r % UNITS_PER_SEC;
    return {48'(r / UNITS_PER_SEC), 30'(sub / UNITS_PER_NS), 16'(sub % UNITS_PER_NS)};
  endfunction

  // a difference of two times, taken modulo the 48-bit seconds
  function automatic wide_t units_diff(input wide_t a, input wide_t b);
    wide_t d;
    d = wrap_units(a - b);
    if (d >= UNITS_RANGE / 2) d -= UNITS_RANGE;
    return d;
  endfunction

  // ref cycle n starts at the rising edge at 8 ns + 16 ns x n
  function automatic longint ref_index(input longint t_fs);
    return (t_fs - REF_FIRST_FS) / REF_PERIOD_FS;
  endfunction

  function automatic longint ref_edge_fs(input longint n);
    return REF_FIRST_FS + n * REF_PERIOD_FS;
  endfunction

  // time-of-day model: set value at the anchor cycle, then one increment per cycle
  bit     anchored = 1'b0;
  longint anchor_n;
  wide_t  anchor_units;
  longint inc_units;

  function automatic wide_t tod_units(input longint n);
    return anchor_units + wide_t'(n - anchor_n) * inc_units;
  endfunction

  function automatic wide_t time_units(input longint t_fs);
    longint n;
    n = ref_index(t_fs);
    return tod_units(n) + wide_t'(t_fs - ref_edge_fs(n)) * inc_units / REF_PERIOD_FS;
  endfunction

  // apb4 master, one caller at a time
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    @(posedge clk_ref);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b1;
    apb_paddr   <= addr;
    apb_pwdata  <= data;
    apb_pstrb   <= 4'hF;
    @(posedge clk_ref);
    apb_penable <= 1'b1;
    do @(posedge clk_ref); while (apb_pready !== 1'b1);
    if (apb_pslverr) fail($sformatf("apb write to 0x%03h answered with PSLVERR", addr));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(posedge clk_ref);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= addr;
    apb_pstrb   <= 4'h0;
    @(posedge clk_ref);
    apb_penable <= 1'b1;
    do @(posedge clk_ref); while (apb_pready !== 1'b1);
    data = apb_prdata;
    if (apb_pslverr) fail($sformatf("apb read of 0x%03h answered with PSLVERR", addr));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // frames
  class stamp_frame;
    int     number;
    int     lane;
    longint edge_k;
    longint edge_fs;
  endclass

  stamp_frame sent_q                [$];
  int         frames_sent = 0;
  bit         frames_on = 1'b0;
  bit         frames_done = 1'b0;
  wide_t      boundary_units;
  bit         boundary_frame = 1'b0;

  // preamble, sfd in the frame's lane, 60 octets and the fcs
  task automatic gmii_send(input int lane);
    byte        line[ $];
    byte        body[60];
    int         fcs;
    stamp_frame f;
    for (int i = 0; i < 60; i++) body[i] = byte'(rnd());
    body[0] = 8'h02;
    body[12] = 8'h08;
    body[13] = 8'h00;
    fcs = vpm_crc32(body, 60);
    repeat (lane == 1 ? 7 : 6) line.push_back(8'h55);
    line.push_back(8'hD5);
    foreach (body[i]) line.push_back(body[i]);
    for (int i = 0; i < 4; i++) line.push_back(byte'(fcs >> (8 * i)));
    for (int w = 0; 2 * w < line.size(); w++) begin
      @(posedge clk_rx);
      rx_data <= {(2 * w + 1 < line.size()) ? line[2*w+1] : 8'h00, line[2*w]};
      rx_dv   <= {2 * w + 1 < line.size(), 1'b1};
      if (w == 3) begin
        f = new();
        f.number = frames_sent++;
        f.lane = lane;
        f.edge_k = rx_edge;
        f.edge_fs = rx_edge_fs[rx_edge];
        sent_q.push_back(f);
      end
    end
    @(posedge clk_rx);
    rx_data <= '0;
    rx_dv   <= '0;
  endtask

  // time left to the second boundary some ref cycles from now
  function automatic wide_t before_boundary(input longint cycles);
    return boundary_units - time_units(longint'($time) + cycles * REF_PERIOD_FS);
  endfunction

  longint pulse_n = 0;
  longint beat_n = 0;
  longint aimed_n = 0;
  longint aimed = 0;

  initial begin : driver
    int     gap;
    longint target;
    wait (frames_on);
    while (frames_on) begin
      gap = 6 + int'(rnd() % 64'(gap_max - 5));

      // one frame whose sfd lies just before the second boundary and whose L lies after it
      if (rollover && !boundary_frame && before_boundary(gap + 44) <= 40 * UNITS_PER_NS) begin
        while (before_boundary(4) > 40 * UNITS_PER_NS) @(posedge clk_rx);
        boundary_frame = 1'b1;
      end else if (aim && pulse_n > aimed_n && beat_n > 0 && ref_index(
              longint'($time)
          ) + gap + 50 >= pulse_n + beat_n - 8) begin
        // The counter change of this frame comes six rx edges after its first word,
        // in ref cycle pulse + beat - 2, so a falling capture latches in the cycle in
        // which the stamp inputs of the next sample appear.
        aimed_n = pulse_n;
        target  = pulse_n + beat_n - 8;
        repeat (6) @(posedge clk_rx);
        while (ref_index(longint'($time)) + 1 < target) @(posedge clk_rx);
        if (ref_index(longint'($time)) + 1 == target) aimed++;
      end else begin
        repeat (gap) @(posedge clk_rx);
      end
      gmii_send(int'(rnd() & 1));
    end
    frames_done = 1'b1;
  end

  // model of the stamp phase, compared in every cycle, with its history
  localparam int HIST = 256;
  bit     h_fine                [HIST];
  int     h_sel                 [HIST];
  int     h_phase               [HIST];
  int     h_epoch               [HIST];
  int     h_link                [HIST];
  int     h_step                [HIST];
  int     h_f3                  [HIST];
  bit     h_blind               [HIST];
  bit     h_exposed             [HIST];
  bit     exposed = 1'b0;
  bit     exposed_ending = 1'b0;
  bit     cancel_on = 1'b0;
  int     pred_fine = 0;
  int     pred_sel = 0;
  int     pred_phase = 0;
  int     pred_epoch = 0;
  int     pred_calm = 0;
  int     blind_fine = 0;
  longint fine_cycles = 0;
  longint calm_cycles = 0;
  longint calm_rises = 0;
  longint calm_falls = 0;
  int     calm_last = 0;
  int     code_last = -1;
  int     pull_last = -1;
  longint big_loads = 0;
  longint small_loads = 0;

  always @(negedge clk_ref) begin
    longint        n;
    int            d_fine;
    int            d_sel;
    int            d_phase;
    int            d_epoch;
    int            usable;
    int            age;
    int            p;
    int            slope;
    int            code;
    int            calm_count;
    int            d_calm;
    int            loc_last;
    int            dummy;
    logic   [93:0] tod;
    n = ref_index(longint'($time));

    // the design against the model's prediction for this cycle
    d_fine = int'(u_top.u_dmtd.rx_stamp_fine_o);
    d_sel = int'(u_top.u_dmtd.rx_stamp_sel_o);
    d_phase = int'($signed(u_top.u_dmtd.rx_stamp_phase_o));
    d_epoch = int'(u_top.u_dmtd.rx_stamp_epoch_o);
    d_calm = int'(u_top.u_dmtd.rx_stamp_calm_o);
    if (d_fine) fine_cycles++;
    if (d_calm != pred_calm)
      fail($sformatf("rx_stamp_calm_o %0d, the model gives %0d", d_calm, pred_calm));
    if (pred_calm) calm_cycles++;
    if (pred_calm && !calm_last) calm_rises++;
    if (!pred_calm && calm_last) calm_falls++;
    calm_last = pred_calm;
    if (d_fine != pred_fine || d_sel != pred_sel || d_phase != pred_phase || d_epoch != pred_epoch)
      fail($sformatf(
           "stamp phase fine %0d sel %0d phase %0d epoch %0d, the model gives %0d %0d %0d %0d",
           d_fine,
           d_sel,
           d_phase,
           d_epoch,
           pred_fine,
           pred_sel,
           pred_phase,
           pred_epoch
           ));
    h_fine[n%HIST]  = pred_fine != 0;
    h_sel[n%HIST]   = pred_sel;
    h_phase[n%HIST] = pred_phase;
    h_epoch[n%HIST] = pred_epoch;
    h_blind[n%HIST] = blind_fine != 0;
    h_link[n%HIST]  = int'(u_top.u_mac.link_epoch_o);
    h_step[n%HIST]  = int'(u_top.u_mac.tod_step_epoch_i);
    if (u_top.u_dmtd.smp_valid_o) begin
      if (pulse_n > 0) beat_n = n - pulse_n;
      pulse_n = n;
    end

    // the last local code as vp_osc sends it, and as vp_dmtd takes it
    loc_last = int'(u_top.u_osc.loc_last_o);
    if (int'(u_top.u_dmtd.loc_last_i) != loc_last)
      fail($sformatf(
           "vp_dmtd loc_last_i %0d, vp_osc loc_last_o %0d", u_top.u_dmtd.loc_last_i, loc_last));
    if (code_last >= 0 && loc_last != code_last) begin
      if (loc_last - code_last > STAMP_STEP || code_last - loc_last > STAMP_STEP) big_loads++;
      else small_loads++;
    end

    // After a load and its return within one beat, the newest record still has the
    // phase from before the load until the cycle after the next sample, because the
    // stamp outputs of that cycle come from the record before the sample.
    if (cancel_on && pull_last >= 0 && pull_code() != pull_last && pull_code() == pull_base)
      exposed = 1'b1;
    h_exposed[n%HIST] = exposed;
    if (exposed_ending) exposed = 1'b0;
    exposed_ending = u_top.u_dmtd.smp_valid_o && exposed;
    pull_last = pull_code();
    code_last = loc_last;

    // the model takes the values of this cycle
    if (!u_top.u_dmtd.rst_ref_n_i) begin
      vpm_stamp_init(ID, LOG2);
      vpm_stamp_init(BLIND_ID, LOG2);
      pred_fine = 0;
      pred_sel = 0;
      pred_phase = 0;
      pred_epoch = 0;
      pred_calm = 0;
      blind_fine = 0;
      h_f3[n%HIST] = 0;
    end else begin
      usable = vpm_stamp_record(ID, age, p, slope, code, calm_count);
      h_f3[n%HIST] = usable && (slope > N / 256 || slope < -(N / 256));
      vpm_stamp_cycle(ID, int'(u_top.u_dmtd.smp_valid_o), int'(u_top.u_dmtd.smp_rx_ok_o),
                      int'(u_top.u_dmtd.smp_rx_phase_o), int'(u_top.u_dmtd.smp_rx_period_o),
                      int'(u_top.u_dmtd.smp_ref_period_o), int'(u_top.u_dmtd.smp_rx_slip_o),
                      int'(u_top.u_dmtd.smp_ref_slip_o), int'(u_top.u_dmtd.rx_avg_o),
                      int'(u_top.u_dmtd.rx_avg_valid_o), int'(u_top.u_dmtd.rx_avg_epoch_o),
                      int'(u_top.u_dmtd.dmtd_up_o), loc_last, pred_fine, pred_sel, pred_phase,
                      pred_epoch, pred_calm);
      vpm_stamp_cycle(BLIND_ID, int'(u_top.u_dmtd.smp_valid_o), int'(u_top.u_dmtd.smp_rx_ok_o),
                      int'(u_top.u_dmtd.smp_rx_phase_o), int'(u_top.u_dmtd.smp_rx_period_o),
                      int'(u_top.u_dmtd.smp_ref_period_o), int'(u_top.u_dmtd.smp_rx_slip_o),
                      int'(u_top.u_dmtd.smp_ref_slip_o), int'(u_top.u_dmtd.rx_avg_o),
                      int'(u_top.u_dmtd.rx_avg_valid_o), int'(u_top.u_dmtd.rx_avg_epoch_o),
                      int'(u_top.u_dmtd.dmtd_up_o), 0, blind_fine, dummy, dummy, dummy, dummy);
    end

    // time of day against its model
    tod = {u_top.u_mac.tod_sec_i, u_top.u_mac.tod_ns_i, u_top.u_mac.tod_frac_i};
    if (anchored && n > anchor_n && ts_units(tod) != wrap_units(tod_units(n)))
      fail($sformatf("time of day %0h, the clock model gives %0h", tod, units_ts(tod_units(n))));
  end

  // receive stamps

  longint stamps = 0;
  longint fine_stamps = 0;
  longint coarse_stamps = 0;
  longint fine_side            [ 2];
  longint fine_sel             [ 4];
  longint f3_stamps = 0;
  longint f5_stamps = 0;
  longint changed = 0;
  longint coarse_over = 0;
  wide_t  worst_allowance = 0;
  longint borrows = 0;
  longint first_fine = -1;
  longint after_first = 0;
  longint fine_after_first = 0;
  wide_t  worst_fine = 0;
  wide_t  worst_coarse = 0;
  longint exposed_fine = 0;
  wide_t  worst_exposed = 0;
  wide_t  worst_unexposed = 0;
  wide_t  fine_bound;
  int     phase_bins           [16];

  // the capture cycles of an rx change: the first rising edge after it plus two, the first
  // falling edge after it plus three (counted from the rising edge before that falling edge)
  function automatic void capture_cycles(input longint t, output longint rise[$],
                                         output longint fall[$]);
    longint m;
    longint d;
    rise.delete();
    fall.delete();
    m = ref_index(t) + 1;
    d = t - ref_edge_fs(m - 1);
    if (d < EDGE_WINDOW_FS) rise.push_back(m + 1);
    rise.push_back(m + 2);
    if (ref_edge_fs(m) - t < EDGE_WINDOW_FS) rise.push_back(m + 3);
    m = ref_index(t - REF_PERIOD_FS / 2) + 1;
    d = t - REF_PERIOD_FS / 2 - ref_edge_fs(m - 1);
    if (d < EDGE_WINDOW_FS) fall.push_back(m + 2);
    fall.push_back(m + 3);
    if (ref_edge_fs(m) + REF_PERIOD_FS / 2 - t < EDGE_WINDOW_FS) fall.push_back(m + 4);
  endfunction

  always @(negedge clk_ref) begin
    longint            n;
    stamp_frame        f;
    logic       [93:0] ts;
    logic       [93:0] expect_ts;
    bit                coarse;
    longint            t_change;
    longint            rise            [$];
    longint            fall            [$];
    longint            y;
    longint            x;
    longint            first_y;
    bit                named_fall;
    bit                first_fall;
    longint            latch_n;
    int                c;
    bit                matched;
    bit                matched_exposed;
    wide_t             truth;
    wide_t             err;
    wide_t             allowance;
    longint            phi_fs;
    string             tried;
    n = ref_index(longint'($time));
    if (u_top.u_mac.rx_ts_valid_o) begin
      ts = u_top.u_mac.rx_ts_o;
      coarse = u_top.u_mac.rx_ts_coarse_o;
      if (sent_q.size() == 0) begin
        fail($sformatf("receive stamp %0h with no frame sent", ts));
      end else if (!anchored) begin
        fail("receive stamp before the time of day was set");
      end else begin
        f = sent_q.pop_front();
        stamps++;
        if (u_top.u_mac.rx_ts_fnum_o != 4'(f.number))
          fail($sformatf(
               "stamp of frame number %0d, frame %0d sent", u_top.u_mac.rx_ts_fnum_o, f.number));
        t_change = rx_edge_fs[f.edge_k+3];
        phi_fs   = t_change - ref_edge_fs(ref_index(t_change));
        phase_bins[phi_fs/1_000_000]++;

        // the model: the stamp is formed in the first cycle after the capture named by the
        // stamp inputs of the cycle before has latched, and either edge may take a change
        // that falls on it
        capture_cycles(t_change, rise, fall);
        matched = 1'b0;
        matched_exposed = 1'b0;
        latch_n = n - 5;
        tried = "";
        foreach (fall[a]) begin
          foreach (rise[b]) begin
            first_y = fall[a] < rise[b] ? fall[a] : rise[b];
            y = first_y;
            do begin
              c = vpm_stamp_coarse(int'(h_fine[y%HIST]), h_epoch[y%HIST], h_link[y%HIST]);
              named_fall = c == 0 && (h_sel[y%HIST] == 0 || h_sel[y%HIST] == 3);
              x = named_fall ? fall[a] : rise[b];
              if (y == first_y) first_fall = named_fall;
              y++;
            end while (x >= y);
            y--;
            vpm_rx_stamp(units_ts(tod_units(x)), f.lane, c, h_sel[y%HIST], h_phase[y%HIST], LOG2,
                         expect_ts);
            tried = {
              tried,
              $sformatf(
                  " [inputs %0d L %0d: %0h coarse %0d sel %0d phase %0d]",
                  y,
                  x,
                  expect_ts,
                  c,
                  h_sel[y%HIST],
                  h_phase[y%HIST]
              )
            };
            if (!matched && expect_ts == ts && c == int'(coarse) && n == y + 5) begin
              matched = 1'b1;
              matched_exposed = h_exposed[y%HIST];
              latch_n = x;
              if (c && h_blind[y%HIST]) f5_stamps++;
              if (!c) fine_sel[h_sel[y%HIST]]++;
              if (named_fall != first_fall) changed++;
            end
          end
        end
        if (h_f3[rise[0]%HIST]) f3_stamps++;
        if (!matched)
          fail($sformatf(
               "frame %0d lane %0d: stamp %0h coarse %0d in cycle %0d matches no model stamp:%s",
               f.number,
               f.lane,
               ts,
               coarse,
               n,
               tried
               ));
        if (u_top.u_mac.rx_ts_link_epoch_o != 8'(h_link[latch_n%HIST]) ||
            u_top.u_mac.rx_ts_step_epoch_o != 8'(h_step[latch_n%HIST]))
          fail($sformatf(
               "frame %0d: stamp link epoch %0d step epoch %0d, at L they were %0d and %0d",
               f.number,
               u_top.u_mac.rx_ts_link_epoch_o,
               u_top.u_mac.rx_ts_step_epoch_o,
               h_link[latch_n%HIST],
               h_step[latch_n%HIST]
               ));

        // Against the true time of the octet after the sfd. The capture sees the counter
        // change three rx edges after E, so jitter and the rx frequency move it from
        // E + 48 ns, and that difference is allowed on top of each bound.
        truth = time_units(f.edge_fs + 64'd8_000_000 * (f.lane + 1));
        err = units_diff(ts_units(ts), truth);
        allowance = wide_t'(t_change - f.edge_fs - 48_000_000);
        allowance = wide_abs(allowance) * UNITS_PER_NS / 1_000_000 + 1;
        if (wide_abs(allowance) > wide_abs(worst_allowance)) worst_allowance = allowance;
        expect_ts = units_ts(tod_units(latch_n));
        if (ts[93:46] != expect_ts[93:46]) borrows++;
        if (coarse) begin
          coarse_stamps++;
          if (wide_abs(err) > wide_abs(worst_coarse)) worst_coarse = err;
          if (wide_abs(err) > 16 * UNITS_PER_NS) coarse_over++;
          if (wide_abs(err) > 16 * UNITS_PER_NS + allowance)
            fail($sformatf(
                 "coarse stamp %0h of frame %0d is %0d units from the true time, allowance %0d",
                 ts,
                 f.number,
                 err,
                 allowance
                 ));
        end else begin
          fine_stamps++;
          fine_side[phi_fs>=8_000_000]++;
          if (first_fine < 0) first_fine = stamps;
          if (wide_abs(err) > wide_abs(worst_fine)) worst_fine = err;
          if (matched_exposed) exposed_fine++;
          if (matched_exposed && wide_abs(err) > wide_abs(worst_exposed)) worst_exposed = err;
          if (!matched_exposed && wide_abs(err) > wide_abs(worst_unexposed)) worst_unexposed = err;
          if (wide_abs(err) > fine_bound + allowance)
            fail($sformatf(
                 "fine stamp %0h of frame %0d is %0d units from the true time, phase %0d ps%s",
                 ts,
                 f.number,
                 err,
                 phi_fs / 1000,
                 matched_exposed ? ", after a cancelled load" : ""
                 ));
        end
        if (first_fine >= 0) begin
          after_first++;
          if (!coarse) fine_after_first++;
        end
      end
    end
  end

  function automatic real units_ns(input wide_t value);
    return real'(longint'(value)) / 65536.0;
  endfunction

  initial begin
    real   wraps;
    int    empty_bins;
    longint set_sec;
    longint trim_units;
    longint set_ns;
    longint set_n;
    logic [93:0] tod;
    logic [31:0] ctrl;
    int code_base;
    int code;
    int loads;
    int position;
    int direction;
    longint step_cycles;
    longint next_n;

    if (!$value$plusargs("test=%s", test)) test = "stamp";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rx_ppm=%f", rx_ppm)) rx_ppm = 0.0;
    if (!$value$plusargs("rx_phase_ns=%f", rx_phase_ns)) rx_phase_ns = 5.25;
    if (!$value$plusargs("jitter_ps=%f", jitter_ps)) jitter_ps = 10.0;
    if (!$value$plusargs("trim=%d", trim)) trim = 0;
    if (!$value$plusargs("run_us=%d", run_us)) run_us = 2000;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 120;
    if (!$value$plusargs("expect_fine=%d", expect_fine)) expect_fine = 1;
    if (!$value$plusargs("min_fine_pct=%d", min_fine_pct)) min_fine_pct = 0;
    if (!$value$plusargs("min_wraps=%d", min_wraps)) min_wraps = 0;
    if (!$value$plusargs("rollover=%d", rollover)) rollover = 1;
    if (!$value$plusargs("avg_log2=%d", avg_log2)) avg_log2 = -1;
    if (!$value$plusargs("aim=%d", aim)) aim = 0;
    if (!$value$plusargs("min_changed=%d", min_changed)) min_changed = 0;
    if (!$value$plusargs("load=%d", load)) load = 0;
    if (!$value$plusargs("load_small=%d", load_small)) load_small = 0;
    if (!$value$plusargs("load_beats=%d", load_beats)) load_beats = 10;
    if (!$value$plusargs("min_loads=%d", min_loads)) min_loads = 0;
    if (!$value$plusargs("pull=%d", pull)) pull = 0;
    if (!$value$plusargs("ramp=%d", ramp)) ramp = 0;
    if (!$value$plusargs("ramp_beats=%d", ramp_beats)) ramp_beats = 4;
    if (!$value$plusargs("ramp_steps=%d", ramp_steps)) ramp_steps = 16;
    if (!$value$plusargs("cancel=%d", cancel)) cancel = 0;
    if (!$value$plusargs("cancel_at=%d", cancel_at)) cancel_at = N / 16;
    if (!$value$plusargs("cancel_len=%d", cancel_len)) cancel_len = N / 2;
    if (!$value$plusargs("cancel_every=%d", cancel_every)) cancel_every = 4;
    if (!$value$plusargs("cancel_pair=%d", cancel_pair)) cancel_pair = 0;
    if (!$value$plusargs("remote=%d", remote)) remote = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10_000_000;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'd7919);
    foreach (fine_side[i]) fine_side[i] = 0;
    foreach (fine_sel[i]) fine_sel[i] = 0;
    foreach (phase_bins[i]) phase_bins[i] = 0;

    // rx clock: period off by rx_ppm, first edge rx_phase_ns after the first ref edge
    rx_period_fs = real'(REF_PERIOD_FS) / (1.0 + rx_ppm * 1.0e-6);
    rx_first_fs = real'(REF_FIRST_FS) + rx_phase_ns * 1.0e6;
    inc_units = (64'd1 << 20) + longint'(trim);
    trim_units = trim < 0 ? -longint'(trim) : longint'(trim);
    fine_bound = wide_t'(64'd65536 + STEP_UNITS + 4 * trim_units);
    $display("test %s seed %0d, N = 2^%0d, helper setpoint %0d", test, seed, LOG2, HLP_SETPOINT);
    $display("rx %0.3f ppm from %0.3f ns, jitter %0.1f ps rms, trim %0d", rx_ppm, rx_phase_ns,
             jitter_ps, trim);

    // power-on, then the link
    vpm_stamp_init(ID, LOG2);
    vpm_stamp_init(BLIND_ID, LOG2);
    clocks_on = 1'b1;
    #1000;
    rst_por_n = 1'b0;
    #(RELEASE_FS - $time);
    rst_por_n = 1'b1;
    repeat (4) @(posedge clk_rx);
    rx_sync <= 1'b1;

    // trim, then a set that puts the second boundary inside the run
    set_sec = 64'd1_700_000_000;
    set_ns  = rollover ? 64'd1_000_000_000 - (run_us / 2) * 1000 : 64'd0;
    if (trim != 0) apb_write(VP_REG_TRIM, 32'(trim));

    // Manual local code with no clamp or slew limit, so that a write moves it at once. The
    // servo stays enabled and its requests are ignored, because CTRL.SERVO_EN low would
    // drop the helper lock and with it every rx average.
    if (load != 0 || ramp != 0 || cancel != 0) begin
      apb_write(VP_REG_LOC_CLAMP, 32'hFFFF_0000);
      apb_write(VP_REG_SLEW, 32'hFFFF_FFFF);
      apb_read(VP_REG_CTRL, ctrl);
      apb_write(VP_REG_CTRL, ctrl | (32'd1 << VP_CTRL_DAC_MANUAL));
    end
    if (avg_log2 >= 0) apb_write(VP_REG_DMTD_CFG, (32'(avg_log2) << VP_DMTD_AVG_LSB) | 32'h20);
    apb_write(VP_REG_SET_SEC_LO, set_sec[31:0]);
    apb_write(VP_REG_SET_SEC_HI, {16'd0, set_sec[47:32]});
    apb_write(VP_REG_SET_NS, set_ns[31:0]);
    apb_write(VP_REG_CMD, 32'd1 << VP_CMD_TOD_SET);
    set_n = -1;
    for (int i = 0; i < 20 && set_n < 0; i++) begin
      @(negedge clk_ref);
      tod = {u_top.u_mac.tod_sec_i, u_top.u_mac.tod_ns_i, u_top.u_mac.tod_frac_i};
      if (tod == {set_sec[47:0], set_ns[29:0], 16'd0}) set_n = ref_index(longint'($time));
    end
    if (set_n < 0) $fatal(1, "the time of day never showed the set value");
    anchor_n = set_n;
    anchor_units = wide_t'(set_sec) * UNITS_PER_SEC + wide_t'(set_ns) * UNITS_PER_NS;
    boundary_units = (wide_t'(set_sec) + 1) * UNITS_PER_SEC;
    anchored = 1'b1;

    // frames until the end of the run, then every stamp in; with load set, the local
    // code goes up and down by load and then by load_small, load_beats beats apart
    frames_on = 1'b1;
    if (load != 0) begin
      code_base = int'(u_top.u_osc.loc_last_o);
      loads = 0;
      while ($time + longint'(load_beats) * (N + 1) * REF_PERIOD_FS <
             run_us * 1_000_000_000 - 1_000_000_000) begin
        repeat (load_beats * (N + 1)) @(posedge clk_ref);
        case (loads % 4)
          0: code = code_base + load;
          1: code = code_base;
          2: code = code_base + load_small;
          default: code = code_base;
        endcase
        apb_write(VP_REG_MAN_LOC, 32'(code));
        loads++;
      end
    end

    // with ramp set, the local code ramps by ramp codes per beat, up for ramp_beats
    // beats and down again, in ramp_steps writes per beat
    if (ramp != 0) begin
      code_base = int'(u_top.u_osc.loc_last_o);
      pull_base = code_base;
      remote_code = code_base;
      pull_on = pull != 0;
      position = 0;
      direction = 1;
      step_cycles = (N + 1 + ramp_steps - 1) / ramp_steps;
      next_n = ref_index(longint'($time)) + step_cycles;
      while ($time + 2 * step_cycles * REF_PERIOD_FS < run_us * 1_000_000_000 - 1_000_000_000) begin
        while (ref_index(longint'($time)) < next_n) @(posedge clk_ref);
        next_n += step_cycles;
        position += direction;
        if (position == ramp_beats * ramp_steps || position == 0) direction = -direction;
        load_code(code_base + ramp * position / ramp_steps);
      end
    end

    // With cancel set, the local code moves by cancel codes cancel_at cycles after a
    // sample and back cancel_len cycles later, every cancel_every beats. With
    // cancel_pair set, the next beat does the same with -cancel, so the phase steps
    // back and the average stays near the newest record's phase.
    if (cancel != 0) begin
      code_base = int'(u_top.u_osc.loc_last_o);
      pull_base = code_base;
      remote_code = code_base;
      pull_on = pull != 0;
      cancel_on = 1'b1;
      loads = 0;
      while ($time + longint'(cancel_every + 2) * (N + 1) * REF_PERIOD_FS <
             run_us * 1_000_000_000 - 1_000_000_000) begin
        repeat (cancel_every * (N + 1) - N / 2) @(posedge clk_ref);
        for (int j = 0; j < (cancel_pair ? 2 : 1); j++) begin
          do @(posedge clk_ref); while (!u_top.u_dmtd.smp_valid_o);
          repeat (cancel_at) @(posedge clk_ref);
          load_code(j == 0 ? code_base + cancel : code_base - cancel);
          repeat (cancel_len) @(posedge clk_ref);
          load_code(code_base);
          loads++;
        end
      end
      $display("%0d loads of %0d codes, each cancelled within one beat", loads, cancel);
    end

    #(run_us * 1_000_000_000 - $time);
    frames_on = 1'b0;
    wait (frames_done);
    repeat (100) @(negedge clk_ref);
    if (sent_q.size() != 0) fail($sformatf("%0d frames got no stamp", sent_q.size()));

    // what the run must show
    wraps = rx_ppm * 1.0e-6 * real'(run_us) * 1.0e9 / real'(REF_PERIOD_FS);
    wraps = wraps < 0.0 ? -wraps : wraps;
    empty_bins = 0;
    foreach (phase_bins[i]) if (phase_bins[i] == 0) empty_bins++;
    if (int'($floor(wraps)) < min_wraps)
      fail($sformatf("the rx phase wraps %0.2f times, the run needs %0d", wraps, min_wraps));
    if (min_wraps > 0 && empty_bins > 0)
      fail($sformatf("%0d of the 16 one-ns phase bins got no stamp", empty_bins));
    if (!expect_fine && (fine_stamps != 0 || fine_cycles != 0))
      fail($sformatf(
           "%0d fine stamps and %0d fine cycles where the stamp phase cannot be known",
           fine_stamps,
           fine_cycles
           ));
    if (expect_fine && fine_stamps == 0) fail("no fine stamp");
    if (expect_fine && 100 * fine_after_first < longint'(min_fine_pct) * after_first)
      fail($sformatf(
           "%0d of %0d stamps after the first fine one are fine, %0d%% needed",
           fine_after_first,
           after_first,
           min_fine_pct
           ));
    if (min_fine_pct > 0 && (fine_side[0] == 0 || fine_side[1] == 0))
      fail($sformatf(
           "fine stamps %0d below 8 ns and %0d above, both needed", fine_side[0], fine_side[1]));
    if (min_fine_pct > 0 && (fine_sel[0] == 0 || fine_sel[3] == 0))
      fail($sformatf(
           "fine stamps with capture 00 %0d and 11 %0d, both needed", fine_sel[0], fine_sel[3]));
    if (rollover && borrows == 0) fail("no stamp borrowed from the second before its L");
    if (big_loads < min_loads)
      fail($sformatf(
           "%0d loads of the local DAC beyond VP_STAMP_STEP, %0d needed", big_loads, min_loads));
    if (min_loads > 0 && (f5_stamps == 0 || calm_rises < 2 || calm_falls < 1))
      fail($sformatf(
           "F5 made %0d stamps coarse, calm output rose %0d and fell %0d times",
           f5_stamps,
           calm_rises,
           calm_falls
           ));
    if (changed < min_changed)
      fail($sformatf("capture choice changed at %0d stamps, %0d needed", changed, min_changed));

    $display("stamps %0d, fine %0d, coarse %0d, fine after the first fine %0d of %0d", stamps,
             fine_stamps, coarse_stamps, fine_after_first, after_first);
    $display("fine by capture 00 %0d, 01 %0d, 10 %0d, 11 %0d", fine_sel[0], fine_sel[1],
             fine_sel[2], fine_sel[3]);
    $display("fine by true phase below 8 ns %0d, above %0d", fine_side[0], fine_side[1]);
    $display("phase wraps %0.2f, slope over N/256 at %0d stamps, borrows %0d", wraps, f3_stamps,
             borrows);
    $display("capture choice changed between the two latches at %0d stamps, %0d frames aimed",
             changed, aimed);
    $display("local code loads beyond VP_STAMP_STEP %0d, within it %0d, stamps coarse by F5 %0d",
             big_loads, small_loads, f5_stamps);
    $display("calm cycles %0d, rises %0d, falls %0d", calm_cycles, calm_rises, calm_falls);
    $display("coarse stamps beyond 16 ns by the rx edges after E %0d, worst allowance %0.4f ns",
             coarse_over, units_ns(worst_allowance));
    if (cancel != 0)
      $display(
          "fine stamps after a cancelled load, before the next sample %0d, worst error %0.4f ns, others %0.4f ns",
          exposed_fine,
          units_ns(
              worst_exposed
          ),
          units_ns(
              worst_unexposed
          )
      );
    $display("worst fine error %0.4f ns, bound %0.4f ns", units_ns(worst_fine), units_ns(fine_bound
             ));
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test, errors);
    $display("worst coarse error %0.3f ns", units_ns(worst_coarse));
    $display("PASS %s: worst fine error %0.4f ns (bound %0.4f ns), %0d fine and %0d coarse stamps",
             test, units_ns(worst_fine), units_ns(fine_bound), fine_stamps, coarse_stamps);
    $finish;
  end

endmodule
