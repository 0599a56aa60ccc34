`timescale 1ps / 1fs

module tb_node #(
    parameter integer        MASTER_EN   = 1,
    parameter integer        EXTREF_EN   = 1,
    parameter bit            ROLE_MASTER = 1'b0,
    parameter integer        LOG2        = 10,
    parameter logic   [47:0] MAC_ADDR    = 48'h02_56_50_00_00_01,
    parameter logic   [63:0] CLOCK_ID    = 64'h0256_50FF_FE00_0001,
    parameter logic   [31:0] DTX         = 32'd0,
    parameter logic   [31:0] DRX         = 32'd0,
    parameter logic   [31:0] ALPHA       = 32'd0,
    parameter logic   [31:0] PPS_PERIOD  = 32'd16000,
    parameter real           JITTER_PS   = 2.0,
    parameter integer        SEED        = 1,
    parameter string         NAME        = "node"
) (
    input  wire        rst_por_n_i,
    input  wire        clk_rx_i,
    input  wire [15:0] pcs_rx_data_i,
    input  wire [ 1:0] pcs_rx_dv_i,
    input  wire [ 1:0] pcs_rx_er_i,
    input  wire        pcs_rx_sync_i,
    input  wire [ 4:0] pcs_rx_bitslide_i,
    input  wire        ext_10m_i,
    input  wire        ext_pps_i,
    output wire        clk_ref_o,
    output wire [15:0] pcs_tx_data_o,
    output wire [ 1:0] pcs_tx_en_o,
    output wire [ 1:0] pcs_tx_er_o,
    output wire        pps_o
);

  import vp_plant_pkg::*;

  `include "vp_regs.vh"
  `include "vp_pcap_dpi.svh"

  localparam integer N = 1 << LOG2;

  // gains and thresholds of the servo section for N = 2^10, or the reset values of
  // vp_top with TB_DEFAULT_GAINS
  localparam logic [31:0] PHASE_KP = 32'h0009_9C40;
  localparam logic [31:0] PHASE_KI = 32'h000E_9C40;
  localparam logic [31:0] FREQ_KP = 32'h0000_0000;
  localparam logic [31:0] FREQ_KI = 32'h0007_9C40;
  localparam logic [31:0] LOCK = 32'h0040_0010;
  localparam logic [31:0] FREQ_TOL = 32'd1;

  // exchanges every 100 us, announce and calibration every millisecond
  localparam logic [31:0] SYNC_INTERVAL = 32'd6250;
  localparam logic [31:0] ANNOUNCE_INTERVAL = 32'd62500;
  localparam logic [31:0] SIGNAL_INTERVAL = 32'd62500;
  localparam logic [31:0] FUP_TIMEOUT = 32'd3125;
  localparam logic [31:0] DRESP_TIMEOUT = 32'd4375;
  localparam logic [31:0] ANNOUNCE_TIMEOUT = 32'd187500;

  logic        rst_ref_n = 1'b1;
  logic        rst_rx_n = 1'b1;
  logic        rst_dmtd_n = 1'b1;

  wire         clk_dmtd;
  wire  [15:0] loc_code;
  wire  [15:0] hlp_code;
  wire         dac_loc_sclk;
  wire         dac_loc_cs_n;
  wire         dac_loc_mosi;
  wire         dac_hlp_sclk;
  wire         dac_hlp_cs_n;
  wire         dac_hlp_mosi;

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

  // oscillators and their dacs
  vp_vcxo #(
      .JITTER_PS(JITTER_PS),
      .START_PS (2000.0),
      .SEED     (SEED)
  ) u_loc_vcxo (
      .code_i(loc_code),
      .clk_o (clk_ref_o)
  );

  vp_vcxo #(
      .RATIO_NUM(N),
      .RATIO_DEN(N + 1),
      .JITTER_PS(JITTER_PS),
      .START_PS (5000.0),
      .SEED     (SEED + 1)
  ) u_hlp_vcxo (
      .code_i(hlp_code),
      .clk_o (clk_dmtd)
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME({NAME, " local dac"})
  ) u_loc_dac (
      .sclk_i(dac_loc_sclk),
      .cs_n_i(dac_loc_cs_n),
      .mosi_i(dac_loc_mosi),
      .code_o(loc_code)
  );

  vp_spi_dac #(
      .MODE(0),
      .NAME({NAME, " helper dac"})
  ) u_hlp_dac (
      .sclk_i(dac_hlp_sclk),
      .cs_n_i(dac_hlp_cs_n),
      .mosi_i(dac_hlp_mosi),
      .code_o(hlp_code)
  );

  vp_top #(
      .VP_MASTER_EN            (MASTER_EN),
      .VP_EXTREF_EN            (EXTREF_EN),
      .VP_DMTD_LOG2            (LOG2),
      .VP_RST_ROLE_MASTER      (ROLE_MASTER),
      .VP_RST_MAC_ADDR         (MAC_ADDR),
      .VP_RST_CLOCK_ID         (CLOCK_ID),
      .VP_RST_SYNC_INTERVAL    (SYNC_INTERVAL),
      .VP_RST_ANNOUNCE_INTERVAL(ANNOUNCE_INTERVAL),
      .VP_RST_SIGNAL_INTERVAL  (SIGNAL_INTERVAL),
      .VP_RST_FUP_TIMEOUT      (FUP_TIMEOUT),
      .VP_RST_DRESP_TIMEOUT    (DRESP_TIMEOUT),
      .VP_RST_ANNOUNCE_TIMEOUT (ANNOUNCE_TIMEOUT),
      .VP_RST_DTX              (DTX),
      .VP_RST_DRX              (DRX),
      .VP_RST_ALPHA            (ALPHA),
`ifndef TB_DEFAULT_GAINS
      .VP_RST_HLP_KP           (PHASE_KP),
      .VP_RST_HLP_KI           (PHASE_KI),
      .VP_RST_FREQ_KP          (FREQ_KP),
      .VP_RST_FREQ_KI          (FREQ_KI),
      .VP_RST_PHASE_KP         (PHASE_KP),
      .VP_RST_PHASE_KI         (PHASE_KI),
      .VP_RST_LOCK             (LOCK),
      .VP_RST_FREQ_TOL         (FREQ_TOL),
`endif
      .VP_RST_HOLD_TAU         (32'd5),
      .VP_RST_PPS_PERIOD       (PPS_PERIOD),
      .VP_RST_PPS_WIDTH        (32'd100)
  ) u_top (
      .clk_ref_i        (clk_ref_o),
      .clk_rx_i         (clk_rx_i),
      .clk_dmtd_i       (clk_dmtd),
      .rst_por_n_i      (rst_por_n_i),
      .rst_ref_n_i      (rst_ref_n),
      .rst_rx_n_i       (rst_rx_n),
      .rst_dmtd_n_i     (rst_dmtd_n),
      .pcs_rx_data_i    (pcs_rx_data_i),
      .pcs_rx_dv_i      (pcs_rx_dv_i),
      .pcs_rx_er_i      (pcs_rx_er_i),
      .pcs_rx_sync_i    (pcs_rx_sync_i),
      .pcs_rx_bitslide_i(pcs_rx_bitslide_i),
      .pcs_tx_data_o    (pcs_tx_data_o),
      .pcs_tx_en_o      (pcs_tx_en_o),
      .pcs_tx_er_o      (pcs_tx_er_o),
      .dac_loc_sclk_o   (dac_loc_sclk),
      .dac_loc_cs_n_o   (dac_loc_cs_n),
      .dac_loc_mosi_o   (dac_loc_mosi),
      .dac_hlp_sclk_o   (dac_hlp_sclk),
      .dac_hlp_cs_n_o   (dac_hlp_cs_n),
      .dac_hlp_mosi_o   (dac_hlp_mosi),
      .ext_10m_i        (ext_10m_i),
      .ext_pps_i        (ext_pps_i),
      .pps_o            (pps_o),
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

  // apb4 master
  longint apb_writes = 0;
  longint apb_reads = 0;

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data);
    if (write) apb_writes++;
    else apb_reads++;
    @(posedge clk_ref_o);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= data;
    apb_pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk_ref_o);
    apb_penable <= 1'b1;
    do @(posedge clk_ref_o); while (!apb_pready);
    read_data = apb_prdata;
    if (apb_pslverr) $error("%s: apb error at 0x%03h", NAME, addr);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  task automatic enable_pps_period();
    logic [31:0] ctrl;
    apb_read(VP_REG_CTRL, ctrl);
    apb_write(VP_REG_CTRL, ctrl | (32'd1 << VP_CTRL_PPS_PERIOD));
  endtask

  task automatic set_time(input logic [47:0] sec, input logic [29:0] ns);
    apb_write(VP_REG_SET_SEC_LO, sec[31:0]);
    apb_write(VP_REG_SET_SEC_HI, {16'd0, sec[47:32]});
    apb_write(VP_REG_SET_NS, {2'd0, ns});
    apb_write(VP_REG_CMD, 32'd1 << VP_CMD_TOD_SET);
  endtask

  task automatic step_time(input logic [47:0] sec, input logic [47:0] sub);
    apb_write(VP_REG_STEP_SEC_LO, sec[31:0]);
    apb_write(VP_REG_STEP_SEC_HI, {16'd0, sec[47:32]});
    apb_write(VP_REG_STEP_SUB_LO, sub[31:0]);
    apb_write(VP_REG_STEP_SUB_HI, {16'd0, sub[47:32]});
    apb_write(VP_REG_CMD, 32'd1 << VP_CMD_TOD_STEP);
  endtask

  // transmit capture, from a microsecond after power-on reset
  int     pcap = -1;
  bit     tap_on = 1'b0;
  longint frames_sent = 0;
  event   frame_sent;
  longint last_end_ps;
  int     last_length;
  byte    last_frame      [];

  string  pcap_path;

  initial begin
    string test;
    int    run_seed;
    if (!$value$plusargs("test=%s", test)) test = "run";
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
    pcap_path = $sformatf("%s_%0d_%s.pcap", test, run_seed, NAME);
    pcap = vp_pcap_open(pcap_path);
    if (pcap < 0) $fatal(1, "%s: cannot open %s", NAME, pcap_path);
  end

  always @(posedge rst_por_n_i) begin
    #(1.0e6);
    tap_on = 1'b1;
  end

  always @(negedge clk_ref_o) begin
    if (tap_on) begin
      int status;
      status = vp_pcap_word(pcap, longint'($realtime), int'(pcs_tx_data_o), int'(pcs_tx_en_o),
                            int'(pcs_tx_er_o));
      if (status == VP_PCAP_ERROR) $error("%s transmit: %s", NAME, vp_pcap_message(pcap));
      if (status == VP_PCAP_FRAME_OK) begin
        last_length = vp_pcap_last_length(pcap);
        last_frame  = new[last_length];
        foreach (last_frame[i]) last_frame[i] = byte'(vp_pcap_last_octet(pcap, i));
        last_end_ps = longint'($realtime);
        frames_sent++;
        ->frame_sent;
      end
    end
  end

  // time of day of every rising ref edge, read at the falling edge, for the record check
  localparam int HISTORY = 16384;
  localparam longint SUB_PER_SEC = 64'd1_000_000_000 * 64'd65536;
  localparam longint NOMINAL_INC = 64'd1 << 20;

  typedef logic signed [127:0] units_t;

  longint history_rise      [HISTORY];
  units_t history_time      [HISTORY];
  bit     history_step      [HISTORY];
  longint history_count = 0;

  function automatic units_t tod_units(input logic [93:0] ts);
    return $signed({80'd0, ts[93:46]}) * $signed({64'd0, SUB_PER_SEC}) +
        $signed({98'd0, ts[45:16]}) * 128'sd65536 + $signed({112'd0, ts[15:0]});
  endfunction

  always @(negedge clk_ref_o) begin
    int     slot;
    units_t now_time;
    units_t advance;
    slot = int'(history_count % HISTORY);
    now_time = tod_units({u_top.tod_sec, u_top.tod_ns, u_top.tod_frac});
    advance = history_count > 0 ? now_time - history_time[int'((history_count-1)%HISTORY)] : 0;
    history_rise[slot] = u_loc_vcxo.rise_fs;
    history_time[slot] = now_time;
    // a step, a set or a reset, so no increment leads into this edge
    history_step[slot] = u_top.tod_stepped || history_count == 0 || advance < (NOMINAL_INC >> 1) ||
        advance >= 3 * (NOMINAL_INC >> 1);
    history_count++;
  end

  function automatic units_t history_at(input longint index);
    return history_time[int'(index%HISTORY)];
  endfunction

  // last edge at or before the instant, -1 when the history no longer holds it
  function automatic longint edge_before(input longint at_fs);
    longint low;
    longint high;
    longint middle;
    low  = history_count > HISTORY ? history_count - HISTORY : 0;
    high = history_count - 1;
    if (high < low || history_rise[int'(low%HISTORY)] > at_fs) return -1;
    while (low < high) begin
      middle = (low + high + 1) / 2;
      if (history_rise[int'(middle%HISTORY)] <= at_fs) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  // time of day at an instant, interpolated over the increment of its cycle
  function automatic units_t time_at(input longint at_fs, input longint index);
    longint start;
    real    span;
    real    inc;
    start = history_rise[int'(index%HISTORY)];
    span  = 16_000_000.0;
    inc   = $itor(NOMINAL_INC);
    if (index + 1 < history_count && !history_step[int'((index+1)%HISTORY)]) begin
      span = $itor(history_rise[int'((index+1)%HISTORY)] - start);
      inc  = $itor(history_at(index + 1) - history_at(index));
    end
    return history_at(index) + units_t'(longint'($itor(at_fs - start) * inc / span));
  endfunction

  // time of day at an instant on the scale of a later edge, for a step just after it
  function automatic units_t time_back(input longint at_fs, input longint index);
    return history_at(index) - units_t'(longint'($itor(history_rise[int'(index%HISTORY)] - at_fs) *
                                                 $itor(NOMINAL_INC) / 16_000_000.0));
  endfunction

  // largest trim per cycle from the edge before an instant to count edges later
  function automatic longint trim_near(input longint index, input int count);
    longint worst;
    units_t inc;
    worst = 0;
    for (longint k = index + 1; k <= index + count && k < history_count; k++) begin
      if (history_step[int'(k%HISTORY)]) continue;
      inc = history_at(k) - history_at(k - 1) - NOMINAL_INC;
      if (inc < 0) inc = -inc;
      if (longint'(inc) > worst) worst = longint'(inc);
    end
    return worst;
  endfunction

  function automatic longint step_after(input longint index, input int count);
    for (longint k = index + 1; k <= index + count && k < history_count; k++)
    if (history_step[int'(k%HISTORY)]) return k;
    return -1;
  endfunction

  // start-of-frame delimiters on both sides of the node, named by message type and sequenceId
  typedef struct {
    longint at_fs;
    units_t sent;
    int     lane;
    int     kind;
    int     seq;
    bit     good;
  } sfd_t;

  localparam int EVENTS = 256;

  sfd_t        tx_sfds              [$];
  sfd_t        rx_sfds              [$];
  sfd_t        tx_open;
  bit          tx_open_valid = 1'b0;
  logic [15:0] tx_last_word = '0;

  always @(negedge clk_ref_o) begin
    if (pcs_tx_en_o == 2'b11 && pcs_tx_data_o == 16'hD555 && tx_last_word == 16'h5555) begin
      tx_open.at_fs = u_loc_vcxo.rise_fs;
      tx_open.sent  = tod_units({u_top.tod_sec, u_top.tod_ns, u_top.tod_frac}) + NOMINAL_INC;
      tx_open.lane  = 1;
      tx_open_valid = 1'b1;
    end
    tx_last_word = pcs_tx_en_o == 2'b11 ? pcs_tx_data_o : 16'h0000;
  end

  always @(frame_sent) begin
    if (tx_open_valid) begin
      tx_open.kind = ptp_type();
      tx_open.seq  = ptp_seq();
      tx_open.good = 1'b1;
      tx_sfds.push_back(tx_open);
      if (tx_sfds.size() > EVENTS) void'(tx_sfds.pop_front());
      tx_open_valid = 1'b0;
    end
  end

  function automatic logic [31:0] crc_octet(input logic [31:0] crc, input logic [7:0] octet);
    crc = crc ^ {24'd0, octet};
    for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
    return crc;
  endfunction

  longint       rx_last_fs = 0;
  longint       rx_prev_fs = 0;
  logic   [7:0] rx_last_octet = '0;
  bit           rx_last_dv = 1'b0;
  bit           rx_in_frame = 1'b0;
  sfd_t         rx_open;
  byte          rx_octets          [$];

  task automatic rx_octet(input logic [7:0] octet, input bit dv);
    logic [31:0] crc;
    if (!rx_in_frame) return;
    if (dv) begin
      rx_octets.push_back(octet);
      return;
    end
    rx_in_frame = 1'b0;
    crc = 32'hFFFFFFFF;
    foreach (rx_octets[i]) crc = crc_octet(crc, rx_octets[i]);
    rx_open.good = crc == 32'hDEBB20E3 && rx_octets.size() >= 64;
    rx_open.kind = rx_octets.size() > 14 ? int'(rx_octets[14]) & 4'hF : -1;
    rx_open.seq = rx_octets.size() > 45 ? (int'(rx_octets[44]) & 8'hFF) << 8 | int'(rx_octets[45]) & 8'hFF : -1;
    rx_sfds.push_back(rx_open);
    if (rx_sfds.size() > EVENTS) void'(rx_sfds.pop_front());
  endtask

  // the sfd octet is launched at the rising edge before the one that samples it
  always @(posedge clk_rx_i) begin
    rx_prev_fs = rx_last_fs;
    rx_last_fs = now_fs();
    if (!rx_in_frame && pcs_rx_dv_i[0] && pcs_rx_data_i[7:0] == 8'hD5 && rx_last_dv &&
        rx_last_octet == 8'h55) begin
      rx_open.at_fs = rx_prev_fs;
      rx_open.lane  = 0;
      rx_in_frame   = 1'b1;
      rx_octets.delete();
      rx_octet(pcs_rx_data_i[15:8], pcs_rx_dv_i[1]);
    end else if (!rx_in_frame && pcs_rx_dv_i == 2'b11 && pcs_rx_data_i == 16'hD555) begin
      rx_open.at_fs = rx_prev_fs;
      rx_open.lane  = 1;
      rx_in_frame   = 1'b1;
      rx_octets.delete();
    end else begin
      rx_octet(pcs_rx_data_i[7:0], pcs_rx_dv_i[0]);
      rx_octet(pcs_rx_data_i[15:8], pcs_rx_dv_i[0] && pcs_rx_dv_i[1]);
    end
    rx_last_octet = pcs_rx_data_i[15:8];
    rx_last_dv = pcs_rx_dv_i[1];
  end

  // receive stamps as the mac gives them
  typedef struct {
    logic [93:0] ts;
    bit          coarse;
  } rx_stamp_t;

  rx_stamp_t rx_stamps[$];

  always @(negedge clk_ref_o) begin
    rx_stamp_t stamp;
    if (u_top.rx_ts_valid) begin
      stamp.ts = u_top.rx_ts;
      stamp.coarse = u_top.rx_ts_coarse;
      rx_stamps.push_back(stamp);
      if (rx_stamps.size() > EVENTS) void'(rx_stamps.pop_front());
    end
  end

  function automatic int find_stamp(input units_t value);
    for (int i = rx_stamps.size() - 1; i >= 0; i--)
    if (tod_units(rx_stamps[i].ts) == value) return i;
    return -1;
  endfunction

  // the Delay_Req sent nearest to a time of day
  function automatic int nearest_request(input units_t value);
    int     best;
    units_t distance;
    units_t best_distance;
    best = -1;
    best_distance = 0;
    foreach (tx_sfds[i]) begin
      if (tx_sfds[i].kind != 4'h1) continue;
      distance = tx_sfds[i].sent - value;
      if (distance < 0) distance = -distance;
      if (best < 0 || distance < best_distance) begin
        best = i;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  function automatic int find_sfd(input bit receive, input int kind, input int seq);
    if (receive) begin
      for (int i = rx_sfds.size() - 1; i >= 0; i--)
      if (rx_sfds[i].good && rx_sfds[i].kind == kind && rx_sfds[i].seq == seq) return i;
    end else begin
      for (int i = tx_sfds.size() - 1; i >= 0; i--)
      if (tx_sfds[i].kind == kind && tx_sfds[i].seq == seq) return i;
    end
    return -1;
  endfunction

  // local dac codes as the plant sees them
  typedef struct {
    longint at_fs;
    int     code;
  } code_change_t;

  code_change_t code_log[$];

  always @(loc_code) begin
    code_change_t change;
    change.at_fs = now_fs();
    change.code  = int'(loc_code);
    code_log.push_back(change);
    if (code_log.size() > 4096) void'(code_log.pop_front());
  end

  // largest move of the local code within any span of window_fs that ends in [from_fs, to_fs]
  function automatic int code_move(input longint from_fs, input longint to_fs,
                                   input longint window_fs);
    int worst;
    int move;
    worst = 0;
    for (int j = code_log.size() - 1; j > 0; j--) begin
      if (code_log[j].at_fs > to_fs) continue;
      if (code_log[j].at_fs < from_fs - window_fs) break;
      for (int i = j - 1; i >= 0; i--) begin
        move = code_log[j].code - code_log[i].code;
        if (move < 0) move = -move;
        if (move > worst) worst = move;
        // the code in force at the start of the span is the last change before it
        if (code_log[i].at_fs < code_log[j].at_fs - window_fs) break;
      end
    end
    return worst;
  endfunction

  // ptp fields of the last frame sent, offsets from the start of the message
  function automatic int ptp_octet(input int offset);
    int index;
    index = 14 + offset;
    return (index < last_length) ? int'(last_frame[index]) & 8'hFF : -1;
  endfunction

  function automatic int ptp_type();
    return ptp_octet(0) & 4'hF;
  endfunction

  function automatic int ptp_seq();
    return (ptp_octet(30) << 8) | ptp_octet(31);
  endfunction

endmodule
