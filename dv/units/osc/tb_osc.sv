`timescale 1ps / 1fs

module tb_osc;

  `include "vp_model_dpi.svh"

  localparam time PERIOD = 16ns;
  localparam logic [15:0] LOC_NOMINAL = 16'h8000;
  localparam logic [15:0] HLP_NOMINAL = 16'h7F00;
  localparam int LOC = 0;
  localparam int HLP = 1;

  // clocks and resets
  logic clk = 1'b0;
  logic por_in_n;
  logic ref_in_n;
  wire  rst_ref_n;
  wire  rst_por_n;

  always #(PERIOD / 2) clk = ~clk;

  vp_rst_sync u_rst_ref (
      .clk_i  (clk),
      .rst_n_i(por_in_n & ref_in_n),
      .rst_n_o(rst_ref_n)
  );

  vp_rst_sync u_rst_por (
      .clk_i  (clk),
      .rst_n_i(por_in_n),
      .rst_n_o(rst_por_n)
  );

  // register and servo side, reset with the ref domain like vp_csr
  logic        srv_req    [2];
  logic [15:0] srv_code   [2];
  logic        srv_track;
  logic        manual;
  logic        man_wr     [2];
  logic [15:0] man_code   [2];
  logic [15:0] cfg_min    [2];
  logic [15:0] cfg_max    [2];
  logic [15:0] cfg_slew   [2];
  logic [ 7:0] cfg_div;
  logic [ 1:0] cfg_mode;
  logic [ 4:0] cfg_tau;

  // values written by the test, applied to the registers while out of reset
  logic [15:0] set_min    [2];
  logic [15:0] set_max    [2];
  logic [15:0] set_slew   [2];
  logic [ 7:0] set_div;
  logic [ 1:0] set_mode;
  logic [ 4:0] set_tau;
  logic        set_manual;
  logic        set_track;

  always @(posedge clk or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      cfg_min <= '{16'h0000, 16'h0000};
      cfg_max <= '{16'hFFFF, 16'hFFFF};
      cfg_slew <= '{16'h1000, 16'h1000};
      cfg_div <= 8'd2;
      cfg_mode <= 2'd0;
      cfg_tau <= 5'd8;
      manual <= 1'b0;
      srv_track <= 1'b0;
    end else begin
      cfg_min <= set_min;
      cfg_max <= set_max;
      cfg_slew <= set_slew;
      cfg_div <= set_div;
      cfg_mode <= set_mode;
      cfg_tau <= set_tau;
      manual <= set_manual;
      srv_track <= set_track;
    end
  end

  // dut
  wire [15:0] loc_last;
  wire [15:0] hlp_last;
  wire        loc_lim_hi;
  wire        loc_lim_lo;
  wire        hlp_lim_hi;
  wire        hlp_lim_lo;
  wire [15:0] hold_avg;
  wire        spi_busy;
  wire        evt_spi;
  wire        sclk       [2];
  wire        cs_n       [2];
  wire        mosi       [2];

  vp_osc #(
      .VP_RST_LOC_NOMINAL(LOC_NOMINAL),
      .VP_RST_HLP_NOMINAL(HLP_NOMINAL)
  ) dut (
      .clk_ref_i     (clk),
      .rst_ref_n_i   (rst_ref_n),
      .rst_por_n_i   (rst_por_n),
      .srv_loc_req_i (srv_req[LOC] & rst_ref_n),
      .srv_loc_code_i(srv_code[LOC]),
      .srv_hlp_req_i (srv_req[HLP] & rst_ref_n),
      .srv_hlp_code_i(srv_code[HLP]),
      .srv_track_i   (srv_track),
      .cfg_manual_i  (manual),
      .man_loc_wr_i  (man_wr[LOC] & rst_ref_n),
      .man_loc_code_i(man_code[LOC]),
      .man_hlp_wr_i  (man_wr[HLP] & rst_ref_n),
      .man_hlp_code_i(man_code[HLP]),
      .cfg_loc_min_i (cfg_min[LOC]),
      .cfg_loc_max_i (cfg_max[LOC]),
      .cfg_hlp_min_i (cfg_min[HLP]),
      .cfg_hlp_max_i (cfg_max[HLP]),
      .cfg_loc_slew_i(cfg_slew[LOC]),
      .cfg_hlp_slew_i(cfg_slew[HLP]),
      .cfg_spi_div_i (cfg_div),
      .cfg_spi_mode_i(cfg_mode),
      .cfg_hold_tau_i(cfg_tau),
      .dac_loc_sclk_o(sclk[LOC]),
      .dac_loc_cs_n_o(cs_n[LOC]),
      .dac_loc_mosi_o(mosi[LOC]),
      .dac_hlp_sclk_o(sclk[HLP]),
      .dac_hlp_cs_n_o(cs_n[HLP]),
      .dac_hlp_mosi_o(mosi[HLP]),
      .loc_last_o    (loc_last),
      .hlp_last_o    (hlp_last),
      .loc_lim_hi_o  (loc_lim_hi),
      .loc_lim_lo_o  (loc_lim_lo),
      .hlp_lim_hi_o  (hlp_lim_hi),
      .hlp_lim_lo_o  (hlp_lim_lo),
      .hold_avg_o    (hold_avg),
      .spi_busy_o    (spi_busy),
      .osc_evt_spi_o (evt_spi)
  );

  // reference model of doc/spec/osc.rst, evaluated on the values before each edge
  typedef struct {
    logic [15:0] code;
    logic [1:0]  mode;
    int          div;
  } frame_t;

  logic          m_wait        [2];
  logic   [15:0] m_wait_code   [2];
  logic   [15:0] m_min         [2];
  logic   [15:0] m_max         [2];
  logic   [15:0] m_slew        [2];
  logic   [ 7:0] m_div;
  logic   [ 1:0] m_mode;
  logic   [ 4:0] m_tau;
  logic          m_track;
  logic          m_launch      [2];
  int            m_busy        [2];
  frame_t        m_next        [2];
  logic          m_next_hi     [2];
  logic          m_next_lo     [2];
  logic          m_next_track;
  logic          m_next_seed;
  logic   [ 4:0] m_next_tau;
  logic          m_track_rose;
  int            m_seed_count;
  logic   [15:0] m_last        [2];
  logic          m_hi          [2];
  logic          m_lo          [2];
  longint        m_avg;
  frame_t        expected      [2] [$];
  int            m_evt_count;
  int            frames_sent   [2];
  int            dut_evt_count;

  // clamp and slew from the C model
  function automatic logic [15:0] limit(input logic [15:0] request, input logic [15:0] last,
                                        input logic [15:0] lo, input logic [15:0] hi,
                                        input logic [15:0] slew);
    int lim_hi;
    int lim_lo;
    return 16'(vpm_osc_limit(
        int'(request), int'(last), int'(lo), int'(hi), int'(slew), lim_hi, lim_lo
    ));
  endfunction

  task automatic model_por();
    for (int d = 0; d < 2; d++) begin
      m_wait[d] = 0;
      m_launch[d] = 0;
      m_busy[d] = 0;
      m_hi[d] = 0;
      m_lo[d] = 0;
      expected[d].delete();
    end
    m_last[LOC] = LOC_NOMINAL;
    m_last[HLP] = HLP_NOMINAL;
    m_avg = longint'(LOC_NOMINAL) << 16;
    m_track = 1'b0;
    m_track_rose = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_por_n) begin
      logic ref_up;
      logic req[2];
      logic [15:0] code[2];
      logic take[2];
      ref_up = rst_ref_n;
      for (int d = 0; d < 2; d++) begin
        req[d]  = manual ? (man_wr[d] & rst_ref_n) : (srv_req[d] & rst_ref_n);
        code[d] = manual ? man_code[d] : srv_code[d];
        take[d] = ref_up && m_wait[d] && !m_launch[d] && m_busy[d] == 0;
      end
      for (int d = 0; d < 2; d++) begin
        // frame in flight
        if (m_busy[d] > 0) begin
          m_busy[d]--;
          if (m_busy[d] == 0) m_evt_count++;
        end
        if (m_launch[d]) begin
          m_launch[d] = 0;
          m_busy[d] = 32 * m_next[d].div + 2;
          m_last[d] = m_next[d].code;
          m_hi[d] = m_next_hi[d];
          m_lo[d] = m_next_lo[d];
          expected[d].push_back(m_next[d]);
          if (d == LOC && m_next_seed) begin
            m_avg = longint'(m_next[d].code) << 16;
            m_seed_count++;
          end else if (d == LOC && m_next_track) begin
            longint delta;
            delta = (longint'(m_next[d].code) << 16) - m_avg;
            m_avg = m_avg + (delta >>> m_next_tau);
          end
        end
        if (take[d]) begin
          m_launch[d] = 1;
          m_next[d].code = limit(m_wait_code[d], m_last[d], m_min[d], m_max[d], m_slew[d]);
          m_next[d].mode = m_mode;
          m_next[d].div = (m_div == 0) ? 1 : m_div;
          m_next_hi[d] = m_wait_code[d] > m_next[d].code;
          m_next_lo[d] = m_wait_code[d] < m_next[d].code;
          if (d == LOC) begin
            // the first tracked load after a rise of srv_track seeds the average
            m_next_track = m_track;
            m_next_seed  = m_track && m_track_rose;
            m_next_tau   = m_tau;
            if (m_track) m_track_rose = 1'b0;
          end
        end
        // waiting register
        if (!ref_up) m_wait[d] = 0;
        else if (req[d]) begin
          m_wait[d] = 1;
          m_wait_code[d] = code[d];
        end else if (take[d]) m_wait[d] = 0;
      end
      // configuration copies
      if (ref_up && srv_track && !m_track) m_track_rose = 1'b1;
      if (ref_up) begin
        m_min   = cfg_min;
        m_max   = cfg_max;
        m_slew  = cfg_slew;
        m_div   = cfg_div;
        m_mode  = cfg_mode;
        m_tau   = cfg_tau;
        m_track = srv_track;
      end
    end
  end

  // last codes and flags every cycle, average when quiet
  always @(negedge clk) begin
    if (rst_por_n) begin
      if (loc_last !== m_last[LOC] || hlp_last !== m_last[HLP])
        $error("last codes %h %h, expected %h %h", loc_last, hlp_last, m_last[LOC], m_last[HLP]);
      if (loc_lim_hi !== m_hi[LOC] || loc_lim_lo !== m_lo[LOC] || hlp_lim_hi !== m_hi[HLP] ||
          hlp_lim_lo !== m_lo[HLP])
        $error(
            "limit flags %b%b %b%b, expected %b%b %b%b",
            loc_lim_hi,
            loc_lim_lo,
            hlp_lim_hi,
            hlp_lim_lo,
            m_hi[LOC],
            m_lo[LOC],
            m_hi[HLP],
            m_lo[HLP]
        );
      if (spi_busy !== (m_launch[LOC] || m_busy[LOC] > 0 || m_launch[HLP] || m_busy[HLP] > 0))
        $error("spi_busy %b does not match the model", spi_busy);
      if (evt_spi === 1'b1) dut_evt_count++;
      if (!m_launch[LOC] && m_busy[LOC] < 32) begin
        logic [15:0] avg_code;
        avg_code = 16'((m_avg + 32768) >> 16);
        if (hold_avg !== avg_code) $error("hold_avg %h, expected %h", hold_avg, avg_code);
      end
    end
  end

  // spi decoders, written from the frame description
  for (genvar d = 0; d < 2; d++) begin : g_decode
    logic [15:0] shift;
    int          bits;
    time         cs_fall;
    time         last_edge;
    logic [ 1:0] mode_seen;

    always @(negedge cs_n[d]) begin
      if (rst_por_n === 1'b1) begin
        shift = '0;
        bits = 0;
        cs_fall = $time;
        last_edge = $time;
        if (expected[d].size() == 0) $error("dac %0d: frame with none expected", d);
        else begin
          mode_seen = expected[d][0].mode;
          if (sclk[d] !== mode_seen[1]) $error("dac %0d: sclk not idle at chip select", d);
        end
      end
    end

    always @(sclk[d]) begin
      if (cs_n[d] === 1'b0 && expected[d].size() > 0) begin
        int div;
        div = expected[d][0].div;
        // every sclk transition sits on a half period boundary
        if (($time - cs_fall) != PERIOD * (1 + div * (((($time - cs_fall) / PERIOD) - 1) / div)))
          $error("dac %0d: sclk edge off the half period grid", d);
        if (sclk[d] === (mode_seen[1] ~^ mode_seen[0])) begin
          shift = {shift[14:0], mosi[d]};
          bits++;
        end
      end
    end

    always @(mosi[d]) begin
      time now;
      now = $time;
      // let chip select settle in the same time step
      #1ps;
      if (cs_n[d] === 1'b0 && now != cs_fall && expected[d].size() > 0) begin
        // data changes at even half period starts only
        int half;
        half = int'(((now - cs_fall) / PERIOD) - 1) / expected[d][0].div;
        if ((now - cs_fall) < PERIOD || (half % 2) != 0 ||
            (now - cs_fall) != PERIOD * (1 + half * expected[d][0].div))
          $error("dac %0d: mosi changed inside a bit", d);
      end
    end

    always @(posedge cs_n[d]) begin
      if (rst_por_n === 1'b1 && expected[d].size() > 0) begin
        frame_t f;
        f = expected[d].pop_front();
        if (bits != 16) $error("dac %0d: %0d bits in a frame", d, bits);
        if (shift !== f.code) $error("dac %0d: frame carried %h, expected %h", d, shift, f.code);
        if ($time - cs_fall != PERIOD * (32 * f.div + 2))
          $error("dac %0d: chip select low for %0t", d, $time - cs_fall);
        frames_sent[d]++;
      end
    end
  end

  // stimulus helpers
  int unsigned seed;
  int cycles;
  int watchdog;

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic request(int d, logic [15:0] code);
    srv_req[d]  <= 1'b1;
    srv_code[d] <= code;
    @(negedge clk);
    srv_req[d] <= 1'b0;
  endtask

  task automatic manual_write(int d, logic [15:0] code);
    man_wr[d]   <= 1'b1;
    man_code[d] <= code;
    @(negedge clk);
    man_wr[d] <= 1'b0;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (spi_busy || dut.loc_wait_r || dut.hlp_wait_r) begin
      @(negedge clk);
      guard++;
      if (guard > 100000) $fatal(1, "dac never idle");
    end
    tick(4);
  endtask

  task automatic defaults();
    set_min = '{16'h0000, 16'h0000};
    set_max = '{16'hFFFF, 16'hFFFF};
    set_slew = '{16'h1000, 16'h1000};
    set_div = 8'd2;
    set_mode = 2'd0;
    set_tau = 5'd8;
    set_manual = 1'b0;
    set_track = 1'b0;
  endtask

  task automatic power_on();
    por_in_n = 1'b0;
    ref_in_n = 1'b1;
    tick(5);
    model_por();
    por_in_n = 1'b1;
    tick(5);
  endtask

  // tests
  task automatic test_clamp();
    for (int i = 0; i < 200; i++) begin
      int d;
      d = $urandom() % 2;
      set_min[d] = 16'($urandom() % 16'h9000);
      set_max[d] = set_min[d] + 16'($urandom() % 16'h6000);
      set_slew[d] = 16'($urandom() % 16'h3000);
      tick(3);
      request(d, 16'($urandom()));
      if ($urandom() % 2) wait_idle();
      else tick($urandom() % 80);
    end
  endtask

  // a clamp minimum above the maximum, with requests on both sides of each
  task automatic test_clamp_inverted();
    for (int i = 0; i < 200; i++) begin
      int d;
      logic [15:0] request_code;
      d = $urandom() % 2;
      set_max[d] = 16'($urandom() % 16'hE000);
      set_min[d] = set_max[d] + 16'd1 + 16'($urandom() % (16'hFFFF - set_max[d]));
      set_slew[d] = (i % 4 == 0) ? 16'hFFFF : 16'($urandom() % 16'h3000);
      tick(3);
      case ($urandom() % 4)
        0: request_code = 16'($urandom() % (int'(set_max[d]) + 1));
        1: request_code = set_max[d] + 16'($urandom() % (int'(set_min[d] - set_max[d]) + 1));
        2: request_code = set_min[d] + 16'($urandom() % (65536 - int'(set_min[d])));
        default: request_code = 16'($urandom());
      endcase
      request(d, request_code);
      if ($urandom() % 2) wait_idle();
      else tick($urandom() % 80);
    end
    wait_idle();
    // with no slew limit the last loads sit exactly at each maximum
    set_slew = '{16'hFFFF, 16'hFFFF};
    for (int d = 0; d < 2; d++) begin
      set_max[d] = 16'h4000;
      set_min[d] = 16'hC000;
    end
    tick(3);
    for (int d = 0; d < 2; d++) begin
      request(d, 16'h2000);
      wait_idle();
      if ((d == LOC ? loc_last : hlp_last) !== 16'h4000)
        $error("dac %0d: inverted clamp gave %h", d, d == LOC ? loc_last : hlp_last);
    end
  endtask

  task automatic test_slew_fast_writes();
    set_manual = 1'b1;
    set_slew   = '{16'h0040, 16'h0040};
    tick(3);
    for (int i = 0; i < 50; i++) begin
      logic [15:0] base;
      base = 16'h8000 + 16'(i * 16'h00C0);
      manual_write(LOC, base + 16'h0040);
      manual_write(LOC, base + 16'h0080);
      manual_write(HLP, base - 16'h0100);
      manual_write(LOC, base + 16'h00C0);
      tick($urandom() % 40);
    end
    // requests right at the slew limit and one past it
    for (int i = 0; i < 20; i++) begin
      int step;
      step = (i % 2) ? 16'h0041 : 16'h0040;
      manual_write(LOC, m_last[LOC] + 16'(step));
      wait_idle();
      manual_write(LOC, m_last[LOC] - 16'(step));
      wait_idle();
    end
    // servo requests are ignored in manual mode
    request(LOC, 16'h0000);
    wait_idle();
  endtask

  task automatic test_replace();
    for (int i = 0; i < 300; i++) begin
      int d;
      d = $urandom() % 2;
      request(d, 16'h8000 + 16'($urandom() % 16'h2000) - 16'h1000);
      tick($urandom() % 30);
    end
    wait_idle();
  endtask

  task automatic test_modes();
    int divs[6] = '{0, 1, 2, 3, 7, 255};
    for (int m = 0; m < 4; m++) begin
      foreach (divs[k]) begin
        set_mode = 2'(m);
        set_div  = 8'(divs[k]);
        tick(3);
        request(LOC, 16'($urandom()));
        request(HLP, 16'($urandom()));
        wait_idle();
      end
    end
    // a mode change between frames only
    set_div = 8'd3;
    for (int i = 0; i < 40; i++) begin
      request($urandom() % 2, 16'($urandom()));
      set_mode = 2'($urandom());
      tick($urandom() % 120);
    end
    wait_idle();
  endtask

  task automatic test_holdover();
    set_track = 1'b1;
    for (int i = 0; i < 400; i++) begin
      if (i % 50 == 0) set_tau = 5'($urandom() % 12);
      if (i % 70 == 35) set_track = ~set_track;
      request(LOC, 16'hA000 + 16'($urandom() % 16'h0100));
      wait_idle();
    end
  endtask

  task automatic expect_hold_avg(logic [15:0] code, string what);
    if (hold_avg !== code) $error("%s: hold_avg %h, expected %h", what, hold_avg, code);
  endtask

  task automatic load_local(logic [15:0] code);
    request(LOC, code);
    wait_idle();
  endtask

  task automatic test_holdover_seed();
    logic [15:0] held;
    set_slew = '{16'hFFFF, 16'hFFFF};
    set_tau  = 5'd6;
    tick(3);

    // untracked loads leave the power-on average
    load_local(16'h9000);
    expect_hold_avg(LOC_NOMINAL, "untracked load");

    // first rise seeds, later loads average
    set_track = 1'b1;
    tick(3);
    load_local(16'hA000);
    expect_hold_avg(16'hA000, "first load after the rise");
    load_local(16'hA400);
    load_local(16'hA400);
    if (hold_avg <= 16'hA000 || hold_avg >= 16'hA400)
      $error("tracked loads: hold_avg %h, expected between A000 and A400", hold_avg);

    // a fall freezes the average
    held = hold_avg;
    set_track = 1'b0;
    tick(3);
    load_local(16'h6000);
    load_local(16'h6800);
    expect_hold_avg(held, "untracked loads");

    // rising again seeds once more
    set_track = 1'b1;
    tick(3);
    load_local(16'h7000);
    expect_hold_avg(16'h7000, "first load after the second rise");
    load_local(16'h7400);
    if (hold_avg == 16'h7400 || hold_avg == 16'h7000)
      $error("second tracked load: hold_avg %h did not average", hold_avg);

    // a short drop between two loads also counts as a rise
    set_track = 1'b0;
    tick(2);
    set_track = 1'b1;
    tick(3);
    load_local(16'h7800);
    expect_hold_avg(16'h7800, "load after a short drop");

    // a rise during an untracked frame seeds the next load
    set_track = 1'b0;
    tick(3);
    request(LOC, 16'h9000);
    tick(10);
    set_track = 1'b1;
    tick(3);
    load_local(16'h9100);
    expect_hold_avg(16'h9100, "load taken after a rise in mid-frame");
    load_local(16'h9200);
    if (hold_avg == 16'h9200) $error("load after the seed did not average");

    // a drop and rise during a tracked frame seeds the next load
    request(LOC, 16'h9800);
    tick(10);
    set_track = 1'b0;
    tick(4);
    set_track = 1'b1;
    tick(3);
    load_local(16'h9900);
    expect_hold_avg(16'h9900, "load after a drop in mid-frame");

    // srv_track falls with a ref reset and seeds again when it rises
    load_local(16'hB000);
    ref_reset(5000, 3);
    @(posedge rst_ref_n);
    tick(4);
    load_local(16'hB200);
    expect_hold_avg(16'hB200, "first load after a ref reset");

    if (m_seed_count != 6) $error("%0d seeded loads in the model, expected 6", m_seed_count);
  endtask

  task automatic ref_reset(int phase_ps, int cycles_low);
    // assert between edges, away from the edge itself
    #(phase_ps * 1ps);
    ref_in_n = 1'b0;
    tick(cycles_low);
    ref_in_n = 1'b1;
  endtask

  task automatic test_ref_reset_mid_frame();
    set_track = 1'b1;
    for (int i = 0; i < 40; i++) begin
      logic [15:0] loc_before;
      logic [15:0] hlp_before;
      request(LOC, 16'($urandom()));
      request(HLP, 16'($urandom()));
      tick(3 + $urandom() % 40);
      loc_before = m_last[LOC];
      hlp_before = m_last[HLP];
      fork
        ref_reset(1000 + $urandom() % 14000, 2 + $urandom() % 6);
        begin
          // a request that would follow the frame must not survive the reset
          request(LOC, 16'h1234);
        end
      join
      // first cycle after the synchronized reset releases
      @(posedge rst_ref_n);
      @(negedge clk);
      manual_write(LOC, 16'h0);
      if (m_last[LOC] !== loc_before || m_last[HLP] !== hlp_before)
        $error(
            "a ref reset moved a dac: %h %h, were %h %h",
            m_last[LOC],
            m_last[HLP],
            loc_before,
            hlp_before
        );
      if (dut.loc_wait_r || dut.hlp_wait_r) $error("waiting codes survived the ref reset");
      request(LOC, 16'h8100);
      if (!dut.loc_wait_r) $error("request in the first cycle after reset was lost");
      wait_idle();
    end
  endtask

  task automatic test_case4_mode_then_reset();
    for (int i = 0; i < 80; i++) begin
      int lead;
      set_mode = 2'd0;
      set_div  = 8'(1 + i % 2);
      tick(3);
      if (i % 2 == 0) begin
        // a frame in flight, the next code waits behind it
        request(LOC, 16'h8000 + 16'(i));
        tick(2);
        request(LOC, 16'h9000 + 16'(i));
        lead = $urandom() % 70;
        tick(lead);
        set_mode = 2'(1 + $urandom() % 3);
        tick(1);
        ref_reset(100 + $urandom() % 15800, 2);
      end else begin
        // an idle dac and a reset just before the edge that would take the code
        set_mode = 2'(1 + $urandom() % 3);
        tick(3);
        request(LOC, 16'hA000 + 16'(i));
        ref_reset(100 + $urandom() % 7000, 2);
      end
      tick(2);
      set_mode = 2'd0;
      wait_idle();
    end
  endtask

  task automatic test_por();
    // power-on reset in mid-frame restarts from the nominal codes
    request(LOC, 16'hC000);
    request(HLP, 16'h4000);
    tick(20);
    por_in_n = 1'b0;
    tick(1);
    if (cs_n[LOC] !== 1'b1 || cs_n[HLP] !== 1'b1) $error("chip select low in power-on reset");
    if (loc_last !== LOC_NOMINAL || hlp_last !== HLP_NOMINAL || hold_avg !== LOC_NOMINAL)
      $error("power-on reset values %h %h %h", loc_last, hlp_last, hold_avg);
    tick(3);
    model_por();
    por_in_n = 1'b1;
    tick(4);
    request(LOC, 16'hFFFF);
    request(HLP, 16'h0000);
    wait_idle();
  endtask

  task automatic test_random();
    for (int i = 0; i < 600; i++) begin
      case ($urandom() % 10)
        0: set_slew[$urandom()%2] = 16'($urandom() % 16'h0800);
        1: set_div = 8'($urandom() % 5);
        2: set_mode = 2'($urandom());
        3: set_manual = ~set_manual;
        4: set_track = ~set_track;
        5: manual_write($urandom() % 2, 16'($urandom()));
        6: ref_reset($urandom() % 16000, 2 + $urandom() % 4);
        default: request($urandom() % 2, 16'($urandom()));
      endcase
      tick($urandom() % 50);
    end
    wait_idle();
  endtask

  task automatic expect_last(int d, logic [15:0] code, string what);
    if ((d == LOC ? loc_last : hlp_last) !== code)
      $error("dac %0d, %s: last code %h, expected %h", d, what, d == LOC ? loc_last : hlp_last,
             code);
  endtask

  // a slew of zero holds a dac outside its clamp, as the limits of the C model do
  task automatic test_clamp_slew_zero();
    set_manual = 1'b1;
    set_min = '{16'h1000, 16'h1000};
    set_max = '{16'h2000, 16'h2000};
    set_slew = '{16'h0000, 16'h0000};
    tick(3);
    manual_write(LOC, 16'h1800);
    wait_idle();
    expect_last(LOC, LOC_NOMINAL, "slew 0 above the clamp");
    manual_write(HLP, 16'h0400);
    wait_idle();
    expect_last(HLP, HLP_NOMINAL, "slew 0 above the clamp");

    // a slew of one walks the local dac down, then zero holds it again
    set_slew = '{16'h0001, 16'h0000};
    tick(3);
    for (int i = 0; i < 4; i++) begin
      manual_write(LOC, 16'h0000);
      wait_idle();
    end
    expect_last(LOC, LOC_NOMINAL - 16'd4, "slew 1 towards the clamp");
    set_slew = '{16'h0000, 16'h0000};
    tick(3);
    manual_write(LOC, 16'hFFFF);
    wait_idle();
    expect_last(LOC, LOC_NOMINAL - 16'd4, "slew 0 after slew 1");

    // below the clamp
    set_slew = '{16'hFFFF, 16'hFFFF};
    set_min = '{16'h0000, 16'h0000};
    tick(3);
    manual_write(LOC, 16'h0800);
    wait_idle();
    set_min = '{16'h1000, 16'h1000};
    set_slew = '{16'h0000, 16'h0000};
    tick(3);
    manual_write(LOC, 16'h1800);
    wait_idle();
    expect_last(LOC, 16'h0800, "slew 0 below the clamp");
  endtask

  // a minimum above the maximum clamps every request to the maximum
  task automatic test_clamp_min_above_max();
    set_manual = 1'b1;
    set_min = '{16'h9000, 16'h9000};
    set_max = '{16'h7000, 16'h7000};
    set_slew = '{16'hFFFF, 16'hFFFF};
    tick(3);
    manual_write(LOC, 16'h8000);
    wait_idle();
    expect_last(LOC, 16'h7000, "request between maximum and minimum");
    manual_write(HLP, 16'hF000);
    wait_idle();
    expect_last(HLP, 16'h7000, "request above the minimum");

    // from below the maximum, a request below it still loads the maximum
    set_min[LOC] = 16'h0000;
    tick(3);
    manual_write(LOC, 16'h2000);
    wait_idle();
    set_min[LOC] = 16'h9000;
    tick(3);
    manual_write(LOC, 16'h2000);
    wait_idle();
    expect_last(LOC, 16'h7000, "request below the maximum");
  endtask

  // clamp, slew and mode written in each cycle around the take of a code
  task automatic test_config_at_take();
    for (int kind = 0; kind < 3; kind++) begin
      for (int lead = 0; lead < 8; lead++) begin
        set_min  = '{16'h0000, 16'h0000};
        set_max  = '{16'hFFFF, 16'hFFFF};
        set_slew = '{16'hFFFF, 16'hFFFF};
        set_mode = 2'd0;
        tick(4);
        request(LOC, (lead % 2 == 0) ? 16'hC000 : 16'h4000);
        tick(lead);
        case (kind)
          0: set_max[LOC] = 16'h5000;
          1: set_slew[LOC] = 16'h0100;
          default: set_mode = 2'd3;
        endcase
        wait_idle();
      end
    end
  endtask

  initial begin
    string test;
    for (int d = 0; d < 2; d++) begin
      srv_req[d] = 0;
      srv_code[d] = 0;
      man_wr[d] = 0;
      man_code[d] = 0;
      frames_sent[d] = 0;
    end
    m_evt_count   = 0;
    m_seed_count  = 0;
    dut_evt_count = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "random";
    defaults();
    power_on();
    case (test)
      "clamp": test_clamp();
      "clamp_inverted": test_clamp_inverted();
      "slew_fast_writes": test_slew_fast_writes();
      "replace": test_replace();
      "modes": test_modes();
      "holdover": test_holdover();
      "holdover_seed": test_holdover_seed();
      "ref_reset_mid_frame": test_ref_reset_mid_frame();
      "case4_mode_then_reset": test_case4_mode_then_reset();
      "por": test_por();
      "random": test_random();
      "clamp_slew_zero": test_clamp_slew_zero();
      "clamp_min_above_max": test_clamp_min_above_max();
      "config_at_take": test_config_at_take();
      default: $fatal(1, "unknown test %s", test);
    endcase
    wait_idle();
    for (int d = 0; d < 2; d++)
    if (expected[d].size() != 0) $error("dac %0d: %0d frames never sent", d, expected[d].size());
    if (dut_evt_count != m_evt_count)
      $error("%0d frame events, expected %0d", dut_evt_count, m_evt_count);
    if (frames_sent[LOC] + frames_sent[HLP] == 0) $error("no frame was sent");
    $display("frames %0d local, %0d helper", frames_sent[LOC], frames_sent[HLP]);
    if ($test$plusargs("fail_check")) $error("forced failure");
    $display("PASS %s seed %0d", test, seed);
    $finish;
  end

  initial begin
    watchdog = 5_000_000;
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", watchdog);
  end

endmodule
