`timescale 1ps / 1fs

module tb_single_node;

  import sn_pkg::*;

  `include "vp_regs.vh"

`ifdef SN_SLAVE_ONLY
  localparam int MASTER_EN = 0;
  localparam int EXTREF_EN = 0;
`else
  localparam int MASTER_EN = 1;
  localparam int EXTREF_EN = 1;
`endif

  // ptp_evt_o bits
  localparam int EVT_DISCARDED = 2;
  localparam int EVT_RESTART = 6;
  localparam int EVT_COARSE = 7;

  // ref edges at 8 ns + 16 ns x n, helper period 16 ns x (N + 1) / N
  localparam longint REF_FIRST_PS = 8000;
  localparam longint REF_PERIOD_PS = 16000;
  localparam longint HLP_FIRST_FS = 3_000_300;
  localparam longint HLP_PERIOD_FS = 16_000_000 + 16_000_000 / N;
  localparam longint RELEASE_PS = 1_004_000;

  // servo held in SETTLE so that no step moves the time of day
  localparam logic [31:0] LOCK = {16'd8, 16'd64};
  localparam logic [31:0] SETTLE = 32'h0000_FFFF;
  localparam logic [31:0] PPS_PERIOD = 32'd16_000;
  localparam logic [31:0] PPS_WIDTH = 32'd100;
  localparam logic [31:0] SLEW = 32'h1000_1000;
  localparam logic [31:0] LOC_CLAMP = 32'hFFFF_0000;
  localparam logic [31:0] HLP_CLAMP = 32'hFFFF_0000;
  localparam int STAMP_STEP = 65535;

  // The ref tag that the helper phase loop sees with ideal clocks, so the
  // helper locks with no frequency feedback. The tag counter starts two
  // helper edges after the release, and a sample leaves the synchronizer two
  // edges after it is taken.
  function automatic int helper_setpoint();
    longint first;
    longint phase;
    longint rising;
    bit     found;
    first  = (RELEASE_PS * 1000 - HLP_FIRST_FS + HLP_PERIOD_FS - 1) / HLP_PERIOD_FS;
    rising = 0;
    found  = 1'b0;
    for (longint k = first + 3; k < first + 3 + N + 1; k++) begin
      phase = (HLP_FIRST_FS + k * HLP_PERIOD_FS - REF_FIRST_PS * 1000) % (REF_PERIOD_PS * 1000);
      if (!found && phase < HLP_PERIOD_FS - REF_PERIOD_PS * 1000) begin
        rising = k;
        found  = 1'b1;
      end
    end
    return int'((rising + 1 - first) % N);
  endfunction

  localparam int HLP_SETPOINT = helper_setpoint();

  // clocks
  logic clk_ref = 1'b0;
  logic clk_rx = 1'b0;
  logic clk_dmtd = 1'b0;
  int   rx_phase_ps;

  initial begin
    forever #(REF_PERIOD_PS / 2) clk_ref = ~clk_ref;
  end

  initial begin
    if (!$value$plusargs("rx_phase_ps=%d", rx_phase_ps)) rx_phase_ps = 5250;
    #(rx_phase_ps);
    forever begin
      #(REF_PERIOD_PS / 2) clk_rx = 1'b1;
      #(REF_PERIOD_PS / 2) clk_rx = 1'b0;
    end
  end

  initial begin
    #(3000.3);
    forever begin
      clk_dmtd = 1'b1;
      #(8007.812);
      clk_dmtd = 1'b0;
      #(8007.813);
    end
  end

  // resets
  logic        rst_por_n = 1'b1;
  logic        rst_ref_n = 1'b1;
  logic        rst_rx_n = 1'b1;
  logic        rst_dmtd_n = 1'b1;

  // pcs
  logic [15:0] rx_data = '0;
  logic [ 1:0] rx_dv = '0;
  logic [ 1:0] rx_er = '0;
  logic        rx_sync = 1'b0;
  logic [ 4:0] rx_bitslide = 5'(SLAVE_SLIDE);
  wire  [15:0] tx_data;
  wire  [ 1:0] tx_en;
  wire  [ 1:0] tx_er;

  // dacs
  wire         dac_loc_sclk;
  wire         dac_loc_cs_n;
  wire         dac_loc_mosi;
  wire         dac_hlp_sclk;
  wire         dac_hlp_cs_n;
  wire         dac_hlp_mosi;
  wire  [15:0] loc_code;
  wire  [15:0] hlp_code;
  wire         pps;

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
  wire         irq;

  // the harness clocks ignore the DAC codes, so no code change moves the
  // slope and the stamp rule's code step is set to its largest value
  vp_top #(
      .VP_MASTER_EN           (MASTER_EN),
      .VP_EXTREF_EN           (EXTREF_EN),
      .VP_DMTD_LOG2           (LOG2),
      .VP_STAMP_STEP          (STAMP_STEP),
      .VP_RST_MAC_ADDR        (SLAVE_MAC),
      .VP_RST_CLOCK_ID        (SLAVE_ID),
      .VP_RST_PORT_NUM        (SLAVE_PORT),
      .VP_RST_DOMAIN          (DOMAIN),
      .VP_RST_FUP_TIMEOUT     (32'd0),
      .VP_RST_DRESP_TIMEOUT   (32'd0),
      .VP_RST_ANNOUNCE_TIMEOUT(32'd0),
      .VP_RST_TLV_ORG         ({8'd0, TLV_ORG}),
      .VP_RST_TLV_SUBTYPE     ({8'd0, TLV_SUBTYPE}),
      .VP_RST_DTX             (SLAVE_DTX),
      .VP_RST_DRX             (SLAVE_DRX),
      .VP_RST_ALPHA           (ALPHA),
      .VP_RST_MEDIAN          (MEDIAN),
      .VP_RST_OUTLIER_BOUND   (OUTLIER_BOUND),
      .VP_RST_HLP_KP          (32'h0009_9C40),
      .VP_RST_HLP_KI          (32'h000E_9C40),
      .VP_RST_FREQ_KP         (32'h0000_0000),
      .VP_RST_FREQ_KI         (32'h0007_9C40),
      .VP_RST_PHASE_KP        (32'h0009_9C40),
      .VP_RST_PHASE_KI        (32'h000E_9C40),
      .VP_RST_LOCK            (LOCK),
      .VP_RST_SETTLE          (SETTLE),
      .VP_RST_FREQ_TOL        (32'd1),
      .VP_RST_HLP_SETPOINT    (32'(HLP_SETPOINT)),
      .VP_RST_LOC_CLAMP       (LOC_CLAMP),
      .VP_RST_HLP_CLAMP       (HLP_CLAMP),
      .VP_RST_SLEW            (SLEW),
      .VP_RST_PPS_PERIOD      (PPS_PERIOD),
      .VP_RST_PPS_WIDTH       (PPS_WIDTH)
  ) u_top (
      .clk_ref_i        (clk_ref),
      .clk_rx_i         (clk_rx),
      .clk_dmtd_i       (clk_dmtd),
      .rst_por_n_i      (rst_por_n),
      .rst_ref_n_i      (rst_ref_n),
      .rst_rx_n_i       (rst_rx_n),
      .rst_dmtd_n_i     (rst_dmtd_n),
      .pcs_rx_data_i    (rx_data),
      .pcs_rx_dv_i      (rx_dv),
      .pcs_rx_er_i      (rx_er),
      .pcs_rx_sync_i    (rx_sync),
      .pcs_rx_bitslide_i(rx_bitslide),
      .pcs_tx_data_o    (tx_data),
      .pcs_tx_en_o      (tx_en),
      .pcs_tx_er_o      (tx_er),
      .dac_loc_sclk_o   (dac_loc_sclk),
      .dac_loc_cs_n_o   (dac_loc_cs_n),
      .dac_loc_mosi_o   (dac_loc_mosi),
      .dac_hlp_sclk_o   (dac_hlp_sclk),
      .dac_hlp_cs_n_o   (dac_hlp_cs_n),
      .dac_hlp_mosi_o   (dac_hlp_mosi),
      .ext_10m_i        (1'b0),
      .ext_pps_i        (1'b0),
      .pps_o            (pps),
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
      .irq_o            (irq)
  );

  // a second core with the default parameters, clocked only to read the
  // reset values that sw/vp_regs.h gives, with its rx and dmtd domains held
  // in reset so that nothing moves the registers
  logic        plain_on = 1'b0;
  logic        plain_por_n = 1'b1;
  logic        plain_hold_n = 1'b1;
  logic        plain_psel = 1'b0;
  logic        plain_penable = 1'b0;
  logic [11:0] plain_paddr = '0;
  wire  [31:0] plain_prdata;
  wire         plain_pready;
  wire         plain_pslverr;
  wire         plain_clk = clk_ref & plain_on;

  vp_top #(
      .VP_MASTER_EN(MASTER_EN),
      .VP_EXTREF_EN(EXTREF_EN)
  ) u_plain (
      .clk_ref_i        (plain_clk),
      .clk_rx_i         (clk_rx & plain_on),
      .clk_dmtd_i       (clk_dmtd & plain_on),
      .rst_por_n_i      (plain_por_n),
      .rst_ref_n_i      (1'b1),
      .rst_rx_n_i       (plain_hold_n),
      .rst_dmtd_n_i     (plain_hold_n),
      .pcs_rx_data_i    (16'h0000),
      .pcs_rx_dv_i      (2'b00),
      .pcs_rx_er_i      (2'b00),
      .pcs_rx_sync_i    (1'b0),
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
      .apb_psel_i       (plain_psel),
      .apb_penable_i    (plain_penable),
      .apb_pwrite_i     (1'b0),
      .apb_paddr_i      (plain_paddr),
      .apb_pwdata_i     (32'd0),
      .apb_pstrb_i      (4'h0),
      .apb_pprot_i      (3'b000),
      .apb_prdata_o     (plain_prdata),
      .apb_pready_o     (plain_pready),
      .apb_pslverr_o    (plain_pslverr),
      .irq_o            ()
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME("local dac")
  ) u_loc_dac (
      .sclk_i(dac_loc_sclk),
      .cs_n_i(dac_loc_cs_n),
      .mosi_i(dac_loc_mosi),
      .code_o(loc_code)
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME("helper dac")
  ) u_hlp_dac (
      .sclk_i(dac_hlp_sclk),
      .cs_n_i(dac_hlp_cs_n),
      .mosi_i(dac_hlp_mosi),
      .code_o(hlp_code)
  );

  // run control
  string  test;
  int     seed;
  longint max_cycles;
  longint cycle = 0;
  int     errors = 0;

  always @(posedge clk_ref) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d ref cycles without an end", max_cycles);
  end

  // checks go on after a failure, and the run ends with $fatal
  function automatic void fail(input string message);
    errors++;
    $display("%%Error: cycle %0d: %s", cycle, message);
  endfunction

  // ref cycle index n of the cycle that starts at 8 ns + 16 ns x n
  function automatic longint ref_index(input longint t_ps);
    return (t_ps - REF_FIRST_PS) / REF_PERIOD_PS;
  endfunction

  // slave time of day as sampled in every ref cycle
  localparam int HIST = 8192;
  logic   [93:0] tod_hist                          [HIST];
  bit            tod_check_on = 1'b1;
  longint        tod_inc_units = 16 * UNITS_PER_NS;
  longint        tod_inc_next = 16 * UNITS_PER_NS;
  int            own_trim = 0;
  longint        tod_steps_seen = 0;
  longint        last_step_n = -1;
  longint        pps_cycles                        [   $];
  logic   [93:0] tod_last;
  bit            tod_last_valid = 1'b0;

  // Readers at a negedge take the current cycle from the top directly,
  // because the history entry of that cycle is written at the same negedge.
  function automatic logic [93:0] tod_at(input longint n);
    if (n == ref_index($time)) return {u_top.tod_sec, u_top.tod_ns, u_top.tod_frac};
    return tod_hist[n%HIST];
  endfunction

  always @(negedge clk_ref) begin
    longint        n;
    logic   [93:0] now;
    n = ref_index($time);
    now = {u_top.tod_sec, u_top.tod_ns, u_top.tod_frac};
    tod_hist[n%HIST] = now;
    if (u_top.tod_stepped) begin
      tod_steps_seen++;
      last_step_n = n;
    end
    if (u_top.tod_pps_evt) pps_cycles.push_back(n);
    if (!u_top.rst_ref_n) begin
      tod_last_valid = 1'b0;
    end else begin
      // a trim change shows once, as the switch to the next increment
      if (tod_check_on && tod_last_valid && !u_top.tod_stepped && ts_diff(
              now, tod_last
          ) == tod_inc_next)
        tod_inc_units = tod_inc_next;
      else if (tod_check_on && tod_last_valid && !u_top.tod_stepped && ts_diff(
              now, tod_last
          ) != tod_inc_units)
        fail($sformatf("time of day moved from %0h to %0h in one cycle", tod_last, now));
      if (now[45:16] >= 30'd1_000_000_000) fail($sformatf("time of day ns out of range: %0h", now));
      tod_last = now;
      tod_last_valid = 1'b1;
    end
  end

  // slave time at t_ps, from a cycle already sampled
  function automatic wide_t slave_units(input longint t_ps);
    longint n;
    n = ref_index(t_ps);
    return ts_units(tod_at(n)) + ps_units(t_ps - (REF_FIRST_PS + n * REF_PERIOD_PS));
  endfunction

  // the testbench master, and slave minus master time, the same at every instant
  sn_master m;
  wide_t    offset_truth;

  // apb4 master

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] read_data,
                            output bit slverr);
    @(posedge clk_ref);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= data;
    apb_pstrb   <= write ? strb : 4'h0;
    @(posedge clk_ref);
    apb_penable <= 1'b1;
    do @(posedge clk_ref); while (apb_pready !== 1'b1);
    read_data = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // one server drives the port, so apb_access has one call site
  bit          apb_q_write    [$];
  logic [11:0] apb_q_addr     [$];
  logic [31:0] apb_q_data     [$];
  logic [ 3:0] apb_q_strb     [$];
  logic [31:0] apb_last_data;
  bit          apb_last_err;
  int          apb_issued = 0;
  int          apb_done = 0;

  initial begin
    logic [31:0] data;
    bit          err;
    forever begin
      @(negedge clk_ref);
      if (apb_q_addr.size() > 0) begin
        apb_access(apb_q_write.pop_front(), apb_q_addr.pop_front(), apb_q_data.pop_front(),
                   apb_q_strb.pop_front(), data, err);
        apb_last_data = data;
        apb_last_err  = err;
        apb_done++;
      end
    end
  end

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] read_data, output bit slverr);
    int ticket;
    ticket = ++apb_issued;
    apb_q_write.push_back(write);
    apb_q_addr.push_back(addr);
    apb_q_data.push_back(data);
    apb_q_strb.push_back(strb);
    while (apb_done < ticket) @(posedge clk_ref);
    read_data = apb_last_data;
    slverr = apb_last_err;
  endtask

  // a transfer with its setup in the given ref cycle, returning its access cycle
  task automatic apb_timed(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, input longint setup,
                           output logic [31:0] read_data, output bit slverr, output longint access);
    do @(posedge clk_ref); while (ref_index($time) < setup);
    if (ref_index($time) != setup) fail($sformatf("apb setup cycle %0d already past", setup));
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= data;
    apb_pstrb   <= write ? strb : 4'h0;
    @(posedge clk_ref);
    apb_penable <= 1'b1;
    do @(posedge clk_ref); while (apb_pready !== 1'b1);
    access = ref_index($time) - 1;
    read_data = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit          slverr;
    apb_xfer(1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr) fail($sformatf("apb write to 0x%03h answered with PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_xfer(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr) fail($sformatf("apb read of 0x%03h answered with PSLVERR", addr));
  endtask

  task automatic read_counter(input int index, output logic [31:0] value);
    apb_read(VP_REG_COUNTER_BASE + 12'(4 * index), value);
  endtask

  // frames on the receive side

  sn_frame sent_q   [$];
  sn_frame unsure_q [$];
  string   dropped_note = "";
  sn_frame stamped_q[$];
  longint  frames_sent = 0;

  // preamble, sfd in the frame's lane, frame, then the gap
  task automatic gmii_send(input sn_frame f, input int gap_words = 6);
    byte line[$];
    int sfd_at;
    int er_at;
    repeat (f.sfd_lane == 1 ? 7 : 6) line.push_back(8'h55);
    sfd_at = line.size();
    line.push_back(8'hD5);
    foreach (f.octets[i]) line.push_back(f.octets[i]);
    er_at = f.er_index < 0 ? -1 : sfd_at + 1 + f.er_index;
    for (int w = 0; 2 * w < line.size(); w++) begin
      @(posedge clk_rx);
      rx_data <= {(2 * w + 1 < line.size()) ? line[2*w+1] : 8'h00, line[2*w]};
      rx_dv   <= {2 * w + 1 < line.size(), 1'b1};
      rx_er   <= {er_at == 2 * w + 1, er_at == 2 * w};
      if (w == sfd_at / 2) begin
        f.edge_ps = $time;
        frames_sent++;
        if (f.expect_stamp) sent_q.push_back(f);
      end
    end
    @(posedge clk_rx);
    rx_data <= '0;
    rx_dv   <= '0;
    rx_er   <= '0;
    f.sent = 1'b1;
    repeat (gap_words - 1) @(posedge clk_rx);
  endtask

  // one driver sends every frame, so gmii_send has one call site
  bit driver_busy = 1'b0;

  initial begin
    sn_frame f;
    forever begin
      @(posedge clk_rx);
      if (m != null && m.tx_q.size() > 0 && $time >= m.tx_q[0].start_ps) begin
        driver_busy = 1'b1;
        f = m.tx_q.pop_front();
        gmii_send(f);
        driver_busy = 1'b0;
      end
    end
  end

  // transmit monitor

  sn_dreq        dreq_q              [$];
  sn_dreq        dreq_by_t3          [logic [93:0]];
  byte           tx_line             [$];
  longint        tx_sfd_ps;
  bit            tx_sfd_seen = 1'b0;
  logic   [93:0] tx_sfd_truth;
  longint        tx_frames = 0;
  int            dreq_expect_seq = 0;
  bit            tx_check_on = 1'b1;

  always @(negedge clk_ref) begin
    if (tx_en != 2'b00) begin
      if (tx_er != 2'b00) fail($sformatf("transmit error lanes %b", tx_er));
      if (tx_en == 2'b11 && tx_data == 16'hD555 && !tx_sfd_seen && tx_line.size() == 6) begin
        tx_sfd_seen  = 1'b1;
        tx_sfd_ps    = ($time - REF_PERIOD_PS / 2);
        tx_sfd_truth = units_ts(ts_units(tod_at(ref_index(tx_sfd_ps))) + 16 * UNITS_PER_NS);
      end
      if (tx_en[0]) tx_line.push_back(tx_data[7:0]);
      if (tx_en[1]) tx_line.push_back(tx_data[15:8]);
      if (tx_en == 2'b10) fail("transmit enable in lane 1 only");
    end else if (tx_line.size() > 0) begin
      tx_frame_done();
      tx_line.delete();
      tx_sfd_seen = 1'b0;
    end
  end

  function automatic void tx_frame_done();
    byte         buffer  [2048];
    byte         frame   [   $];
    int          verdict;
    int unsigned fcs;
    sn_dreq      d;
    tx_frames++;
    if (capture_on && tx_sfd_seen) capture_frame();
    if (!tx_check_on) return;
    if (!tx_sfd_seen || tx_line.size() < 8) begin
      fail($sformatf("transmit frame of %0d octets without preamble and sfd", tx_line.size()));
      return;
    end
    for (int i = 0; i < 7; i++)
    if (tx_line[i] != 8'h55) fail($sformatf("preamble octet %0d is %02h", i, tx_line[i]));
    frame = tx_line[8:$];
    if (frame.size() < VP_MIN_FRAME) fail($sformatf("transmit frame of %0d octets", frame.size()));
    foreach (frame[i]) buffer[i] = frame[i];
    fcs = sn_zlib_crc32(buffer, frame.size() - 4);
    if ({frame[$], frame[$-1], frame[$-2], frame[$-3]} != fcs)
      fail($sformatf(
           "transmit fcs %02h%02h%02h%02h, zlib gives %08h",
           frame[$],
           frame[$-1],
           frame[$-2],
           frame[$-3],
           fcs
           ));
    verdict = vpm_msg_decode(ID_MON, buffer, frame.size() - 4, VP_RXST_GOOD);
    if (verdict != VPM_ACCEPT || vpm_msg_get(ID_MON, VPM_TYPE) != VP_MSG_DELAY_REQ) begin
      fail($sformatf(
           "transmit frame not a valid Delay_Req: verdict %0d type %0d",
           verdict,
           vpm_msg_get(
               ID_MON, VPM_TYPE
           )
           ));
      return;
    end
    d = new();
    d.seq = int'(vpm_msg_get(ID_MON, VPM_SEQ));
    d.correction = vpm_msg_get(ID_MON, VPM_CORRECTION);
    d.clock_id = vpm_msg_get(ID_MON, VPM_CLOCK_ID);
    d.port = 16'(vpm_msg_get(ID_MON, VPM_PORT));
    d.sfd_ps = tx_sfd_ps;
    d.t3 = ts_units(tx_sfd_truth);
    d.origin = {48'(vpm_msg_get(ID_MON, VPM_TS_SEC)), 30'(vpm_msg_get(ID_MON, VPM_TS_NS)), 16'd0};
    if (d.seq != dreq_expect_seq)
      fail($sformatf("Delay_Req sequenceId %0d, expected %0d", d.seq, dreq_expect_seq));
    dreq_expect_seq = (d.seq + 1) & 16'hFFFF;
    if (d.clock_id != SLAVE_ID || d.port != SLAVE_PORT || d.correction != 0)
      fail($sformatf("Delay_Req identity %h/%0d correction %0d", d.clock_id, d.port, d.correction));
    if (vpm_msg_get(
            ID_MON, VPM_SRC
        ) != SLAVE_MAC || vpm_msg_get(
            ID_MON, VPM_LENGTH
        ) != 44 || vpm_msg_get(
            ID_MON, VPM_CONTROL
        ) != 1 || vpm_msg_get(
            ID_MON, VPM_LOG_INTERVAL
        ) != 8'h7F)
      fail("Delay_Req header fields");
    if (ts_units(d.origin) > d.t3 || d.t3 - ts_units(d.origin) > 64'd2000 * UNITS_PER_NS)
      fail($sformatf(
           "Delay_Req originTimestamp %0h far from its send time %0h", d.origin, tx_sfd_truth));
    dreq_q.push_back(d);
    dreq_by_t3[tx_sfd_truth] = d;
  endfunction

  // scoreboard

  sn_record        expect_q                      [ $];
  sn_result        result_q                      [ $];
  int              model_verdicts                [16];
  longint          model_released = 0;
  longint          model_discarded = 0;
  longint          model_dreq_waits = 0;
  longint          model_dresp_timeouts = 0;
  longint          dresp_timeout_n = -1;
  longint          dreq_offer_n = -1;
  longint          model_coarse = 0;
  longint          model_restarts = 0;
  longint          model_rejects = 0;
  longint          records_seen = 0;
  int              released_seqs                 [ $];
  longint          results_seen = 0;
  longint          commits_seen = 0;
  longint          last_result_n = -1;
  bit              sb_on = 1'b1;
  bit              dreq_offered = 1'b0;
  int              last_dreq_seq = -1;
  bit              stamp_pending                 [ 2];
  logic     [93:0] stamp_ts                      [ 2];
  logic     [ 7:0] stamp_epoch                   [ 2];
  logic     [ 7:0] stamp_link                    [ 2];
  logic     [31:0] cfg_dtx = SLAVE_DTX;
  logic     [31:0] cfg_drx = SLAVE_DRX;
  logic     [31:0] cfg_median = MEDIAN;
  logic     [31:0] cfg_bound = OUTLIER_BOUND;
  int              cal_slide = SLAVE_SLIDE;
  longint          t2_tolerance = 2 * STEP_UNITS;

  // reception truth of each Sync, by sequenceId
  wide_t           sent_t2                       [int];
  wide_t           sent_offset                   [int];

  // Syncs whose Delay_Resp carries a t4 that is not the master's time
  bit              forged_t4                     [int];

  function automatic void model_reset();
    vpm_codec_config(ID_DUT, longint'(SLAVE_MAC), int'(DOMAIN), 1, 0, longint'(SLAVE_ID),
                     int'(SLAVE_PORT), int'(TLV_ORG), int'(TLV_SUBTYPE));
    vpm_asm_init(ID_DUT, longint'(SLAVE_ID), int'(SLAVE_PORT));
    vpm_cal_init(ID_DUT, LOG2, int'(ALPHA));
    sent_q.delete();
    stamped_q.delete();
    expect_q.delete();
    result_q.delete();
    stamp_pending[0] = 1'b0;
    stamp_pending[1] = 1'b0;
    last_dreq_seq = -1;
    dreq_expect_seq = 0;
  endfunction

  function automatic int design_verdict();
    int count;
    int verdict;
    count   = 0;
    verdict = -1;
    for (int i = 0; i < VP_DROP_W; i++)
    if (u_top.ptp_drop[i]) begin
      count++;
      verdict = i;
    end
    if (u_top.ptp_evt[0]) begin
      count++;
      verdict = VPM_ACCEPT;
    end
    return count == 1 ? verdict : -1 - count;
  endfunction

  function automatic void take_released(input int released);
    sn_record r;
    for (int i = 0; i < released && i < 2; i++) begin
      r = new();
      vpm_asm_record(ID_DUT, i, r.t1, r.t2, r.t3, r.t4, r.cf_ms, r.cf_sm, r.peer_dtx, r.peer_drx,
                     r.peer_slide, r.seq);
      expect_q.push_back(r);
    end
    model_released += released;
  endfunction

  function automatic void count_events(input int evt);
    if (evt[EVT_DISCARDED]) model_discarded++;
    if (evt[EVT_COARSE]) model_coarse++;
    if (evt[EVT_RESTART]) model_restarts++;
  endfunction

  // one received frame, committed by the core in the previous cycle
  function automatic void model_commit(input sn_frame f);
    byte buffer[2048];
    int length;
    int verdict;
    int evt;
    int released;
    length = f.octets.size() - 4;
    if (length < 0) length = 0;
    foreach (f.octets[i]) buffer[i] = f.octets[i];
    verdict = vpm_msg_decode(ID_DUT, buffer, length, f.status);
    verdict = vpm_asm_receive(
        ID_DUT,
        verdict,
        1,
        f.ts,
        int'(f.coarse),
        int'(f.step_epoch),
        int'(f.link_epoch),
        int'(u_top.tod_step_epoch),
        int'(u_top.link_epoch),
        evt,
        released
    );
    model_verdicts[verdict]++;
    count_events(evt);
    take_released(released);
    if (design_verdict() != verdict)
      fail($sformatf(
           "frame %0d (type %0d seq %0d fault %0d): core verdict %0d, model %0d",
           commits_seen,
           f.msg_type,
           f.seq,
           f.kind,
           design_verdict(),
           verdict
           ));
  endfunction

  // expected calibration result of a record taken by vp_cal
  function automatic void model_calibrate(input sn_record r);
    sn_result x;
    int       valid;
    x = new();
    vpm_cal_trim(ID_DUT, 0, own_trim, m.trim, 1);
    valid = vpm_cal_record(
        ID_DUT,
        int'(cfg_dtx),
        int'(cfg_drx),
        int'(cfg_median),
        int'(cfg_bound),
        r.t1,
        r.t2,
        r.t3,
        r.t4,
        r.cf_ms,
        r.cf_sm,
        r.peer_dtx,
        r.peer_drx,
        r.peer_slide,
        cal_slide,
        x.delay_ms,
        x.fiber_mm,
        x.offset_sec,
        x.offset_sub,
        x.offset_large,
        x.cycle_phase,
        x.setpoint
    );
    x.valid = valid != 0;
    x.t2 = r.t2;
    x.offset_truth = sent_offset.exists(r.seq) ? sent_offset[r.seq] : offset_truth;
    x.delay_truth = m.delay_ms;
    x.forged = forged_t4.exists(r.seq);
    if (!x.valid) model_rejects++;
    result_q.push_back(x);
  endfunction

  // records checked against what the master actually sent
  function automatic void check_truth(input sn_record r);
    wide_t  t2_truth;
    sn_dreq d;
    if (!m.sent_t1.exists(r.seq) || r.t1 != m.sent_t1[r.seq] || r.cf_ms != m.sent_cf_ms[r.seq])
      fail($sformatf("record %0d: t1 %0h cf_ms %0d not sent by the master", r.seq, r.t1, r.cf_ms));
    if (sent_t2.exists(r.seq)) begin
      t2_truth = sent_t2[r.seq];
      if (wide_abs(ts_units(r.t2) - t2_truth) > t2_tolerance)
        fail($sformatf(
             "record %0d: t2 %0h is %0d units from its reception time",
             r.seq,
             r.t2,
             ts_units(
                 r.t2
             ) - t2_truth
             ));
    end else begin
      fail($sformatf("record %0d: no Sync received with this sequenceId", r.seq));
    end
    if (!dreq_by_t3.exists(r.t3)) begin
      fail($sformatf("record %0d: t3 %0h is no Delay_Req send time", r.seq, r.t3));
    end else begin
      d = dreq_by_t3[r.t3];
      if (!m.sent_t4.exists(d.seq) || r.t4 != m.sent_t4[d.seq] || r.cf_sm != m.sent_cf_sm[d.seq])
        fail($sformatf(
             "record %0d: t4 %0h cf_sm %0d not the answer to Delay_Req %0d",
             r.seq,
             r.t4,
             r.cf_sm,
             d.seq
             ));
      if (ts_units(r.t3) < ts_units(r.t2)) fail($sformatf("record %0d: t3 before t2", r.seq));
    end
    if (r.peer_dtx != MASTER_DTX || r.peer_drx != MASTER_DRX || r.peer_slide != MASTER_SLIDE)
      fail($sformatf(
           "record %0d: calibration values %0d %0d %0d", r.seq, r.peer_dtx, r.peer_drx, r.peer_slide
           ));
  endfunction

  always @(negedge clk_ref) begin
    sn_frame  f;
    sn_record e;
    sn_result x;
    int       evt;
    int       released;
    int       taken;
    if (sb_on && u_top.rst_ref_n) begin
      // receive stamps, in sfd order
      if (u_top.rx_ts_valid) begin
        if (sent_q.size() == 0 && unsure_q.size() > 0 && !unsure_q[$].has_ts) begin
          // the stamp of a frame cut by an rx reset may still come
          unsure_q[$].has_ts = 1'b1;
          unsure_q[$].ts = u_top.rx_ts;
        end else if (sent_q.size() == 0) begin
          fail($sformatf("receive stamp %0h with no frame sent%s", u_top.rx_ts, dropped_note));
        end else begin
          f = sent_q.pop_front();
          f.has_ts = 1'b1;
          f.ts = u_top.rx_ts;
          f.coarse = u_top.rx_ts_coarse;
          f.step_epoch = u_top.rx_ts_step_epoch;
          f.link_epoch = u_top.rx_ts_link_epoch;
          f.truth = slave_units(f.edge_ps + 8000 * (f.sfd_lane + 1));
          if (wide_abs(ts_units(f.ts) - f.truth) > (f.coarse ? 16 * UNITS_PER_NS : t2_tolerance))
            fail($sformatf(
                 "receive stamp %0h (coarse %0d) is %0d units from the sfd time",
                 f.ts,
                 f.coarse,
                 ts_units(
                     f.ts
                 ) - f.truth
                 ));
          if (f.msg_type == VP_MSG_SYNC && f.kind == F_NONE) begin
            sent_t2[f.seq] = f.truth;
            sent_offset[f.seq] = f.truth - m.master_units(f.edge_ps + 8000 * (f.sfd_lane + 1));
          end
          stamped_q.push_back(f);
        end
      end

      // Delay_Req chosen in the cycle before its first word is offered
      if (u_top.tx_valid && u_top.tx_sof && u_top.tx_tag == VP_TXTAG_DELAY_REQ) begin
        if (!dreq_offered) begin
          dreq_offer_n  = ref_index($time);
          last_dreq_seq = vpm_asm_dreq_sent(ID_DUT);
          if (last_dreq_seq < 0) fail("the core sent a Delay_Req that the model does not want");
        end
        dreq_offered = 1'b1;
      end else if (!(u_top.tx_valid && u_top.tx_sof)) begin
        dreq_offered = 1'b0;
      end

      // the outstanding slot at its Delay_Resp timeout, discarded in the cycle before
      if (u_top.ptp_evt[4]) begin
        if (!vpm_asm_timeout(ID_DUT, VPM_TIMEOUT_DRESP, int'(u_top.tod_step_epoch),
                             int'(u_top.link_epoch), evt, released))
          fail("the core discarded a slot at the Delay_Resp timeout that the model has not");
        model_dresp_timeouts++;
        dresp_timeout_n = ref_index($time);
        count_events(evt);
        take_released(released);
      end

      // a wanted Delay_Req past its wait limit, discarded in the cycle before
      if (u_top.ptp_evt[10]) begin
        if (!vpm_asm_timeout(ID_DUT, VPM_TIMEOUT_DREQ_WAIT, int'(u_top.tod_step_epoch),
                             int'(u_top.link_epoch), evt, released))
          fail("the core discarded a slot at the Delay_Req wait limit that the model has not");
        model_dreq_waits++;
        count_events(evt);
        take_released(released);
      end

      // receive commit, made in the cycle before the result
      if (u_top.ptp_evt[9]) begin
        commits_seen++;
        last_result_n = ref_index($time);
        if (stamped_q.size() == 0 && unsure_q.size() > 0) begin
          // a frame cut by an rx reset ends as a PHY error or not at all
          f = unsure_q.pop_front();
          f.status = VP_RXST_PHY;
          model_commit(f);
        end else if (stamped_q.size() == 0) begin
          fail({"frame result with no stamped frame", dropped_note});
        end else begin
          model_commit(stamped_q.pop_front());
        end
      end

      // transmit stamps apply two cycles after they arrive, behind commits
      if (stamp_pending[1]) begin
        taken = vpm_asm_tx_stamp(
          ID_DUT,
          stamp_ts[1],
          int'(stamp_epoch[1]),
          int'(stamp_link[1]),
          int'(u_top.tod_step_epoch),
          int'(u_top.link_epoch),
          evt,
          released
        );
        count_events(evt);
        take_released(released);
      end
      stamp_pending[1] = stamp_pending[0];
      stamp_ts[1] = stamp_ts[0];
      stamp_epoch[1] = stamp_epoch[0];
      stamp_link[1] = stamp_link[0];
      stamp_pending[0] = 1'b0;
      if (u_top.tx_ts_valid && u_top.tx_ts_tag == VP_TXTAG_DELAY_REQ) begin
        if (u_top.tx_ts != tx_sfd_truth)
          fail($sformatf("transmit stamp %0h, the sfd left at %0h", u_top.tx_ts, tx_sfd_truth));
        stamp_pending[0] = 1'b1;
        stamp_ts[0] = u_top.tx_ts;
        stamp_epoch[0] = u_top.tx_ts_step_epoch;
        stamp_link[0] = u_top.link_epoch;
      end

      // records into vp_cal
      if (u_top.rec_valid && u_top.rec_ready) begin
        records_seen++;
        released_seqs.push_back(int'(u_top.rec_seq));
        if (expect_q.size() == 0) begin
          fail($sformatf("record %0d released, the model releases none", u_top.rec_seq));
        end else begin
          e = expect_q.pop_front();
          if (u_top.rec_t1 != e.t1 || u_top.rec_t2 != e.t2 || u_top.rec_t3 != e.t3 ||
              u_top.rec_t4 != e.t4 || u_top.rec_cf_ms != e.cf_ms || u_top.rec_cf_sm != e.cf_sm ||
              u_top.rec_peer_dtx != e.peer_dtx || u_top.rec_peer_drx != e.peer_drx ||
              u_top.rec_peer_slide != e.peer_slide || u_top.rec_seq != e.seq)
            fail($sformatf(
                 {
                   "record %0d differs from the model's %0d: t1 %0h/%0h t2 %0h/%0h ",
                   "t3 %0h/%0h t4 %0h/%0h cf %0d/%0d %0d/%0d"
                 },
                 u_top.rec_seq,
                 e.seq,
                 u_top.rec_t1,
                 e.t1,
                 u_top.rec_t2,
                 e.t2,
                 u_top.rec_t3,
                 e.t3,
                 u_top.rec_t4,
                 e.t4,
                 u_top.rec_cf_ms,
                 e.cf_ms,
                 u_top.rec_cf_sm,
                 e.cf_sm
                 ));
          check_truth(e);
          model_calibrate(e);
        end
      end

      // calibration results
      if (u_top.cal_valid || u_top.cal_reject) begin
        results_seen++;
        if (u_top.cal_valid && u_top.cal_reject) fail("cal_valid and cal_reject together");
        if (result_q.size() == 0) begin
          fail("calibration result without a record");
        end else begin
          x = result_q.pop_front();
          if (x.valid != u_top.cal_valid)
            fail($sformatf(
                 "calibration %s, the model %s",
                 u_top.cal_valid ? "valid" : "reject",
                 x.valid ? "valid" : "reject"
                 ));
          else if (x.valid) check_result(x);
        end
      end
    end
  end

  function automatic void check_result(input sn_result x);
    wide_t offset;
    wide_t delay_error;
    int    setpoint_truth;
    if (u_top.cal_delay_ms != x.delay_ms || u_top.cal_fiber_mm != x.fiber_mm ||
        u_top.cal_offset_sec != 48'(x.offset_sec) || u_top.cal_offset_sub != x.offset_sub ||
        u_top.cal_offset_large != x.offset_large[0] ||
        u_top.cal_cycle_phase != 20'(x.cycle_phase) || u_top.cal_setpoint != LOG2'(x.setpoint) ||
        u_top.cal_t2 != x.t2)
      fail($sformatf(
           {
             "calibration differs from the model: delay %0d/%0d fiber %0d/%0d ",
             "offset %0d:%0d/%0d:%0d large %0d/%0d phase %0h/%0h setpoint %0d/%0d"
           },
           $signed(
               u_top.cal_delay_ms
           ),
           x.delay_ms,
           $signed(
               u_top.cal_fiber_mm
           ),
           x.fiber_mm,
           $signed(
               u_top.cal_offset_sec
           ),
           $signed(
               u_top.cal_offset_sub
           ),
           x.offset_sec,
           x.offset_sub,
           u_top.cal_offset_large,
           x.offset_large,
           u_top.cal_cycle_phase,
           x.cycle_phase,
           u_top.cal_setpoint,
           x.setpoint
           ));

    // against the plant, unless the master sent a t4 that is not its time
    if (x.forged) return;
    delay_error = wide_t'($signed(u_top.cal_delay_ms)) - x.delay_truth;
    if (wide_abs(delay_error) > 3 * STEP_UNITS)
      fail($sformatf("delay_ms %0d, the plant has %0d", $signed(u_top.cal_delay_ms), x.delay_truth
           ));
    offset = wide_t'($signed(u_top.cal_offset_sec)) * UNITS_PER_SEC +
        wide_t'($signed(u_top.cal_offset_sub));
    if (wide_abs(offset - x.offset_truth) > 4 * STEP_UNITS)
      fail($sformatf("offset %0d, the clocks differ by %0d", offset, x.offset_truth));
    setpoint_truth = int'(((x.delay_truth % (64'd1 << 20)) + (STEP_UNITS / 2)) / STEP_UNITS) % N;
    if ((int'(u_top.cal_setpoint) - setpoint_truth + N + N / 2) % N > N / 2 + 2 ||
        (int'(u_top.cal_setpoint) - setpoint_truth + N + N / 2) % N < N / 2 - 2)
      fail($sformatf("setpoint %0d, the plant gives %0d", u_top.cal_setpoint, setpoint_truth));
  endfunction

  // reset monitors

  bit     ref_rst_last = 1'b0;
  longint ref_release_n = -1;
  bit     link_last = 1'b0;
  longint link_fall_n = -1;
  longint link_rise_n = -1;
  longint smp_last_n = -1;
  bit     dmtd_up_last = 1'b0;
  longint dmtd_down_n = -1;
  longint dmtd_rise_n = -1;
  longint spi_base = 0;

  always @(negedge clk_ref) begin
    longint n;
    n = ref_index($time);
    if (!u_top.rst_ref_n && apb_pready === 1'b1)
      fail("PREADY high while the ref domain is in reset");
    if (u_top.rst_ref_n && !ref_rst_last) ref_release_n = n;
    ref_rst_last = u_top.rst_ref_n;
    if (link_last && !u_top.link_up) link_fall_n = n;
    if (!link_last && u_top.link_up) link_rise_n = n;
    link_last = u_top.link_up;
    if (u_top.smp_valid) smp_last_n = n;
    if (dmtd_up_last && !u_top.dmtd_up) dmtd_down_n = n;
    if (!dmtd_up_last && u_top.dmtd_up) dmtd_rise_n = n;
    dmtd_up_last = u_top.dmtd_up;
  end

  // what the ref side shows while the dmtd domain is in reset or just out of it
  longint dmtd_release_n = -1;
  longint smp_in_dmtd_reset = 0;
  longint smp_first_n = -1;
  bit     smp_first_slip = 1'b0;
  longint avg_while_down = 0;
  longint fine_while_down = 0;
  longint calm_while_down = 0;
  longint dreq_while_restless = 0;
  longint dreq_held = 0;
  longint calm_rise_n = -1;
  longint dreq_after_calm_n = -1;
  bit     dmtd_core_rst_last = 1'b1;
  bit     dmtd_up_d1 = 1'b0;
  bit     dmtd_up_d2 = 1'b0;
  bit     calm_last = 1'b0;

  always @(negedge clk_ref) begin
    longint n;
    n = ref_index($time);
    if (u_top.rst_ref_n) begin
      if (!dmtd_core_rst_last && u_top.rst_dmtd_n) dmtd_release_n = n;
      if (!u_top.rst_dmtd_n && u_top.smp_valid) smp_in_dmtd_reset++;
      if (u_top.smp_valid && dmtd_down_n >= 0 && smp_first_n <= dmtd_down_n) begin
        smp_first_n = n;
        smp_first_slip = u_top.smp_ref_slip;
      end
      if (!u_top.dmtd_up && u_top.rx_avg_valid) avg_while_down++;
      if (!dmtd_up_d1 && u_top.rx_stamp_fine) fine_while_down++;
      if (!dmtd_up_d2 && u_top.rx_stamp_calm) calm_while_down++;
      if (u_top.u_ptp.dreq_start && !u_top.rx_stamp_calm) dreq_while_restless++;
      if (u_top.u_ptp.dreq_req && !u_top.rx_stamp_calm) dreq_held++;
      if (!calm_last && u_top.rx_stamp_calm) calm_rise_n = n;
      if (u_top.u_ptp.dreq_start && calm_rise_n >= 0 && dreq_after_calm_n < calm_rise_n)
        dreq_after_calm_n = n;
    end
    dmtd_core_rst_last = u_top.rst_dmtd_n;
    dmtd_up_d2 = dmtd_up_d1;
    dmtd_up_d1 = u_top.dmtd_up;
    calm_last = u_top.rx_stamp_calm;
  end

  // the stamp phase model against the design, in the runs that turn it on
  // before power-on

  bit     stamp_check_on = 1'b0;
  int     pred_fine = 0;
  int     pred_sel;
  int     pred_phase;
  int     pred_epoch;
  int     pred_calm = 0;
  longint stamp_mismatches = 0;

  always @(negedge clk_ref) begin
    if (stamp_check_on) begin
      if (int'(u_top.rx_stamp_fine) != pred_fine || int'(u_top.rx_stamp_calm) != pred_calm) begin
        stamp_mismatches++;
        if (stamp_mismatches <= 8)
          fail($sformatf("stamp phase fine %0d calm %0d, the model gives %0d %0d",
                         u_top.rx_stamp_fine, u_top.rx_stamp_calm, pred_fine, pred_calm));
      end

      // the model takes the values of this cycle
      if (!u_top.rst_ref_n) begin
        vpm_stamp_init_step(0, LOG2, STAMP_STEP);
        pred_fine = 0;
        pred_calm = 0;
      end else begin
        vpm_stamp_cycle(0, int'(u_top.smp_valid), int'(u_top.smp_rx_ok),
                        int'(u_top.smp_rx_phase), int'(u_top.smp_rx_period),
                        int'(u_top.smp_ref_period), int'(u_top.smp_rx_slip),
                        int'(u_top.smp_ref_slip), int'(u_top.rx_avg), int'(u_top.rx_avg_valid),
                        int'(u_top.rx_avg_epoch), int'(u_top.dmtd_up), int'(u_top.osc_loc_last),
                        pred_fine, pred_sel, pred_phase, pred_epoch, pred_calm);
      end
    end
  end

  // stamps, records and Delay_Reqs while the rx average is held invalid
  bit     slow_avg_on = 1'b0;
  longint fine_while_slow = 0;
  longint fine_stamps_slow = 0;
  longint stamps_fine = 0;
  longint coarse_stamps_slow = 0;
  longint dreq_wanted_down = 0;
  longint dreq_start_n[$];
  longint records_after_up[$];

  always @(negedge clk_ref) begin
    longint n;
    n = ref_index($time);
    if (stamp_check_on && u_top.rst_ref_n) begin
      if (slow_avg_on && u_top.rx_stamp_fine) fine_while_slow++;
      if (u_top.rx_ts_valid && !u_top.rx_ts_coarse) stamps_fine++;
      if (slow_avg_on && u_top.rx_ts_valid) begin
        if (u_top.rx_ts_coarse) coarse_stamps_slow++;
        else fine_stamps_slow++;
      end
      if (u_top.u_ptp.dreq_start) dreq_start_n.push_back(n);
      if (u_top.u_ptp.dreq_req && dmtd_down_n >= 0 && n >= dmtd_down_n + 2 &&
          dmtd_rise_n < dmtd_down_n)
        dreq_wanted_down++;
      if (u_top.smp_valid && u_top.smp_rx_ok && !u_top.smp_rx_slip && !u_top.smp_ref_slip &&
          u_top.dmtd_up && dmtd_release_n >= 0 && n > dmtd_release_n)
        records_after_up.push_back(n);
    end
  end

  // dac codes as the dac models received them

  int     loc_codes           [$];
  int     hlp_codes           [$];
  longint loc_frames_seen = 0;
  longint hlp_frames_seen = 0;

  always @(negedge clk_ref) begin
    if (u_loc_dac.frames != loc_frames_seen) begin
      loc_frames_seen = u_loc_dac.frames;
      loc_codes.push_back(int'(loc_code));
    end
    if (u_hlp_dac.frames != hlp_frames_seen) begin
      hlp_frames_seen = u_hlp_dac.frames;
      hlp_codes.push_back(int'(hlp_code));
    end
  end

  import "DPI-C" function int sn_reg_count();
  import "DPI-C" function void sn_reg_info(
    input  int index,
    output int addr,
    output int access,
    output int bits,
    output int has_reset,
    output int reset
  );

  `include "sn_master.svh"
  `include "sn_tests.svh"
  `include "sn_regs.svh"
  `include "sn_resets.svh"
  `include "sn_cfg.svh"

endmodule
