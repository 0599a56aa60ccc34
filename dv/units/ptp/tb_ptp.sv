`timescale 1ps / 1fs

module tb_ptp #(
    parameter int MASTER_EN = 1,
    parameter int LOG2 = 14
);

  `include "vp_model_dpi.svh"

  localparam time PERIOD = 16000;
  localparam int ID_DUT = 1;  // codec and assembler as the dut sees frames
  localparam int ID_PEER = 2;  // codec of the far end
  localparam int ID_GEN = 3;  // frames the far end sends
  localparam longint PTP_MCAST = 48'h01_1B_19_00_00_00;
  localparam bit [23:0] TLV_ORG = 24'h565054;
  localparam bit [23:0] TLV_SUB = 24'h000001;
  localparam int SEC_LSB = 46;

  // drop indices
  localparam int D_FCS = 0, D_PHY = 1, D_RUNT = 2, D_GIANT = 3, D_OVERFLOW = 4, D_NOT_PTP = 5;
  localparam int D_VERSION = 6, D_MALFORMED = 7, D_TYPE = 8, D_SOURCE = 9, D_DUPLICATE = 10;
  localparam int D_SEQUENCE = 11, D_EPOCH = 12, D_TS = 13, D_QUEUE = 14, ACCEPT = 15;
  localparam int M_SYNC = 0, M_DREQ = 1, M_FUP = 8, M_DRESP = 9, M_ANN = 11, M_SIG = 12;
  localparam int T_SYNC = 0, T_DREQ = 1, T_FUP = 2, T_DRESP = 3, T_ANN = 4, T_SIG = 5;

  bit clk = 0;
  always #(PERIOD / 2) clk = ~clk;
  bit rst_n = 0;
  bit rst_por_n = 0;
  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // configuration
  logic        cfg_enable = 0;
  logic        cfg_role_master = 0;
  logic [47:0] cfg_mac_addr = 48'h02_56_50_00_00_01;
  logic [63:0] cfg_clock_id = 64'h0256_50FF_FE00_0001;
  logic [15:0] cfg_port_num = 16'd1;
  logic [ 7:0] cfg_domain = 8'd4;
  logic [31:0] cfg_sync_interval = 0;
  logic [31:0] cfg_announce_interval = 0;
  logic [31:0] cfg_signal_interval = 0;
  logic [ 7:0] cfg_log_sync = 8'hFD;
  logic [ 7:0] cfg_log_announce = 8'h01;
  logic [ 7:0] cfg_log_delay = 8'hFC;
  logic [ 7:0] cfg_log_signal = 8'h02;
  logic [31:0] cfg_fup_timeout = 0;
  logic [31:0] cfg_dresp_timeout = 0;
  logic [31:0] cfg_announce_timeout = 0;
  logic [31:0] cfg_quality = 32'h80_81_FE_F8;
  logic [31:0] cfg_quality2 = 32'h25_A0_4E5D;
  logic [23:0] cfg_tlv_org = TLV_ORG;
  logic [23:0] cfg_tlv_subtype = TLV_SUB;
  logic [31:0] cfg_dtx = 32'h0012_3456;
  logic [31:0] cfg_drx = 32'h0023_4567;
  logic [31:0] cfg_trim = 32'hFFFF_FF9C;

  // link and time of day
  logic        link_up = 1;
  logic [ 7:0] link_epoch = 8'd3;
  logic [ 4:0] link_bitslide = 5'd11;
  logic [47:0] tod_sec = 48'h0000_6553_F100;
  logic [29:0] tod_ns = 30'd999_999_000;
  logic [15:0] tod_frac = 16'h1234;
  logic [ 7:0] tod_step_epoch = 8'd7;
  logic        dmtd_calm = 1;

  always @(posedge clk) begin
    if (tod_ns + 30'd16 >= 30'd1_000_000_000) begin
      tod_ns  <= tod_ns + 30'd16 - 30'd1_000_000_000;
      tod_sec <= tod_sec + 48'd1;
    end else begin
      tod_ns <= tod_ns + 30'd16;
    end
  end

  function automatic bit [93:0] tod_now();
    return {tod_sec, tod_ns, tod_frac};
  endfunction

  // time of day moved by a signed count of 2^-16 ns, normalized by the model
  function automatic bit [93:0] tod_plus(longint sub);
    bit [93:0] result;
    vpm_ts_add_step({tod_sec, tod_ns, tod_frac}, 0, sub, result);
    return result;
  endfunction

  // dut
  logic        rx_valid = 0;
  logic [15:0] rx_data = 0;
  logic        rx_sof = 0;
  logic        rx_eof = 0;
  logic        rx_last_one = 0;
  logic [ 2:0] rx_status = 0;
  logic [ 3:0] rx_fnum = 0;
  logic        rx_ts_valid = 0;
  logic [ 3:0] rx_ts_fnum = 0;
  logic [93:0] rx_ts = 0;
  logic        rx_ts_coarse = 0;
  logic [ 7:0] rx_ts_step_epoch = 0;
  logic [ 7:0] rx_ts_link_epoch = 0;
  wire         tx_valid;
  wire  [15:0] tx_data;
  wire         tx_sof;
  wire         tx_eof;
  wire         tx_last_one;
  wire  [ 2:0] tx_tag;
  logic        tx_ready = 1;
  logic        tx_ts_valid = 0;
  logic [ 2:0] tx_ts_tag = 0;
  logic [93:0] tx_ts = 0;
  logic [ 7:0] tx_ts_step_epoch = 0;
  wire         rec_valid;
  logic        rec_ready = 1;
  wire  [93:0] rec_t1;
  wire  [93:0] rec_t2;
  wire  [93:0] rec_t3;
  wire  [93:0] rec_t4;
  wire  [63:0] rec_cf_ms;
  wire  [63:0] rec_cf_sm;
  wire  [31:0] rec_peer_dtx;
  wire  [31:0] rec_peer_drx;
  wire  [ 4:0] rec_peer_slide;
  wire  [15:0] rec_seq;
  wire         master_valid;
  wire  [79:0] master_port_id;
  wire         tlv_valid;
  wire  [ 7:0] peer_epoch;
  wire  [ 4:0] peer_slide;
  wire  [31:0] peer_trim;
  wire  [14:0] ptp_drop;
  wire  [10:0] ptp_evt;

  vp_ptp #(
      .VP_MASTER_EN(MASTER_EN),
      .VP_DMTD_LOG2(LOG2)
  ) dut (
      .clk_ref_i              (clk),
      .rst_ref_n_i            (rst_n),
      .rst_por_n_i            (rst_por_n),
      .cfg_enable_i           (cfg_enable),
      .cfg_role_master_i      (cfg_role_master),
      .cfg_mac_addr_i         (cfg_mac_addr),
      .cfg_clock_id_i         (cfg_clock_id),
      .cfg_port_num_i         (cfg_port_num),
      .cfg_domain_i           (cfg_domain),
      .cfg_sync_interval_i    (cfg_sync_interval),
      .cfg_announce_interval_i(cfg_announce_interval),
      .cfg_signal_interval_i  (cfg_signal_interval),
      .cfg_log_sync_i         (cfg_log_sync),
      .cfg_log_announce_i     (cfg_log_announce),
      .cfg_log_delay_i        (cfg_log_delay),
      .cfg_log_signal_i       (cfg_log_signal),
      .cfg_fup_timeout_i      (cfg_fup_timeout),
      .cfg_dresp_timeout_i    (cfg_dresp_timeout),
      .cfg_announce_timeout_i (cfg_announce_timeout),
      .cfg_quality_i          (cfg_quality),
      .cfg_quality2_i         (cfg_quality2),
      .cfg_tlv_org_i          (cfg_tlv_org),
      .cfg_tlv_subtype_i      (cfg_tlv_subtype),
      .cfg_dtx_i              (cfg_dtx),
      .cfg_drx_i              (cfg_drx),
      .cfg_trim_i             (cfg_trim),
      .link_up_i              (link_up),
      .link_epoch_i           (link_epoch),
      .link_bitslide_i        (link_bitslide),
      .tod_sec_i              (tod_sec),
      .tod_ns_i               (tod_ns),
      .tod_step_epoch_i       (tod_step_epoch),
      .dmtd_calm_i            (dmtd_calm),
      .rx_valid_i             (rx_valid),
      .rx_data_i              (rx_data),
      .rx_sof_i               (rx_sof),
      .rx_eof_i               (rx_eof),
      .rx_last_one_i          (rx_last_one),
      .rx_status_i            (rx_status),
      .rx_fnum_i              (rx_fnum),
      .rx_ts_valid_i          (rx_ts_valid),
      .rx_ts_fnum_i           (rx_ts_fnum),
      .rx_ts_i                (rx_ts),
      .rx_ts_coarse_i         (rx_ts_coarse),
      .rx_ts_step_epoch_i     (rx_ts_step_epoch),
      .rx_ts_link_epoch_i     (rx_ts_link_epoch),
      .tx_valid_o             (tx_valid),
      .tx_data_o              (tx_data),
      .tx_sof_o               (tx_sof),
      .tx_eof_o               (tx_eof),
      .tx_last_one_o          (tx_last_one),
      .tx_tag_o               (tx_tag),
      .tx_ready_i             (tx_ready),
      .tx_ts_valid_i          (tx_ts_valid),
      .tx_ts_tag_i            (tx_ts_tag),
      .tx_ts_i                (tx_ts),
      .tx_ts_step_epoch_i     (tx_ts_step_epoch),
      .rec_valid_o            (rec_valid),
      .rec_ready_i            (rec_ready),
      .rec_t1_o               (rec_t1),
      .rec_t2_o               (rec_t2),
      .rec_t3_o               (rec_t3),
      .rec_t4_o               (rec_t4),
      .rec_cf_ms_o            (rec_cf_ms),
      .rec_cf_sm_o            (rec_cf_sm),
      .rec_peer_dtx_o         (rec_peer_dtx),
      .rec_peer_drx_o         (rec_peer_drx),
      .rec_peer_slide_o       (rec_peer_slide),
      .rec_seq_o              (rec_seq),
      .master_valid_o         (master_valid),
      .master_port_id_o       (master_port_id),
      .tlv_valid_o            (tlv_valid),
      .peer_epoch_o           (peer_epoch),
      .peer_slide_o           (peer_slide),
      .peer_trim_o            (peer_trim),
      .ptp_drop_o             (ptp_drop),
      .ptp_evt_o              (ptp_evt)
  );

  // bookkeeping
  string test_name;
  int seed;
  int errors = 0;
  bit debug = 0;
  int drop_count[15];
  int evt_count[11];
  int model_released = 0;
  int model_discard_steps = 0;
  int records_seen = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
  endtask

  task automatic check_eq(string what, longint got, longint want);
    if (got != want) fail($sformatf("%s: got 0x%0h, want 0x%0h", what, got, want));
  endtask

  // far end identity
  logic [63:0] peer_clock_id = 64'h00AA_BBFF_FECC_0042;
  logic [15:0] peer_port = 16'd3;
  logic [47:0] peer_mac = 48'h02_AA_BB_CC_00_42;

  function automatic bit dut_is_master();
    return (MASTER_EN != 0) && cfg_role_master;
  endfunction

  task automatic config_codecs();
    // the dut as a receiver, and the far end as a receiver of dut frames
    vpm_codec_config(ID_DUT, cfg_mac_addr, cfg_domain, cfg_enable, dut_is_master(), cfg_clock_id,
                     cfg_port_num, cfg_tlv_org, cfg_tlv_subtype);
    vpm_codec_config(ID_PEER, peer_mac, cfg_domain, 1, !dut_is_master(), peer_clock_id, peer_port,
                     cfg_tlv_org, cfg_tlv_subtype);
    vpm_codec_config(ID_GEN, peer_mac, cfg_domain, 1, !dut_is_master(), peer_clock_id, peer_port,
                     cfg_tlv_org, cfg_tlv_subtype);
  endtask

  // ------------------------------------------------------------------
  // receive driver

  typedef struct {
    byte data[];
    int len;
    int status;
    bit has_ts;
    bit [93:0] ts;
    bit coarse;
    bit [7:0] step;
    bit [7:0] link;
  } rx_frame_t;

  rx_frame_t rx_started[$];
  bit [93:0] last_rx_stamp;
  int rx_idle_pct = 0;
  bit [3:0] fnum_next = 0;

  // stamp modes
  localparam int TS_EARLY = 0, TS_AT_SOF = 1, TS_NONE = 2, TS_WRONG = 3;

  task automatic drive_frame(byte data[], int len, int status = 0, int ts_mode = TS_EARLY,
                             int gap = 2, bit coarse = 0, int step = -1, int link = -1);
    rx_frame_t f;
    int words = (len + 1) / 2;
    bit [93:0] stamp = tod_now();
    if (gap == 0 && ts_mode == TS_EARLY) ts_mode = TS_AT_SOF;
    last_rx_stamp = stamp;
    f.data = data;
    f.len = len;
    f.status = status;
    f.has_ts = (ts_mode == TS_EARLY) || (ts_mode == TS_AT_SOF);
    f.ts = stamp;
    f.coarse = coarse;
    f.step = (step < 0) ? tod_step_epoch : step[7:0];
    f.link = (link < 0) ? link_epoch : link[7:0];
    for (int i = 0; i < gap; i++) begin
      @(negedge clk);
      rx_valid = 0;
      rx_sof = 0;
      rx_eof = 0;
      rx_ts_valid = 0;
      if (ts_mode != TS_NONE && ts_mode != TS_AT_SOF && i == gap - 1) begin
        rx_ts_valid = 1;
        rx_ts_fnum = (ts_mode == TS_WRONG) ? fnum_next + 4'd5 : fnum_next;
        rx_ts = stamp;
        rx_ts_coarse = coarse;
        rx_ts_step_epoch = f.step;
        rx_ts_link_epoch = f.link;
      end
    end
    rx_started.push_back(f);
    for (int w = 0; w < words; w++) begin
      @(negedge clk);
      rx_ts_valid = 0;
      if (w == 0 && ts_mode == TS_AT_SOF) begin
        rx_ts_valid = 1;
        rx_ts_fnum = fnum_next;
        rx_ts = stamp;
        rx_ts_coarse = coarse;
        rx_ts_step_epoch = f.step;
        rx_ts_link_epoch = f.link;
      end
      while (w > 0 && ($urandom % 100) < rx_idle_pct) begin
        rx_valid = 0;
        rx_sof = 0;
        rx_eof = 0;
        @(negedge clk);
      end
      rx_valid = 1;
      rx_sof = (w == 0);
      rx_eof = (w == words - 1);
      rx_fnum = fnum_next;
      rx_data = {(2 * w + 1 < len) ? data[2*w+1] : 8'h00, data[2*w]};
      rx_last_one = (w == words - 1) && (len % 2 == 1);
      rx_status = (w == words - 1) ? status[2:0] : 3'd0;
    end
    @(negedge clk);
    rx_valid = 0;
    rx_sof = 0;
    rx_eof = 0;
    rx_ts_valid = 0;
    fnum_next = fnum_next + 4'd1;
  endtask

  // ------------------------------------------------------------------
  // message builders on the far end codec

  // the dpi takes fixed arrays only
  task automatic encode(ref byte frame[], ref int len);
    byte buffer[2048];
    len = vpm_msg_encode(ID_GEN, buffer);
    frame = new[len];
    for (int i = 0; i < len; i++) frame[i] = buffer[i];
  endtask

  function automatic int decode(int id, byte data[], int status = 0);
    byte buffer[8192];
    foreach (data[i]) buffer[i] = data[i];
    return vpm_msg_decode(id, buffer, data.size(), status);
  endfunction

  task automatic build(int msg_type, int seq, ref byte frame[], ref int len);
    vpm_msg_begin(ID_GEN, msg_type);
    vpm_msg_set(ID_GEN, VPM_SEQ, seq);
    encode(frame, len);
  endtask

  task automatic send(int msg_type, int seq, int ts_mode = TS_EARLY, int gap = 2, bit coarse = 0,
                      int step = -1, int link = -1);
    byte f[];
    int len;
    build(msg_type, seq, f, len);
    drive_frame(f, len, 0, ts_mode, gap, coarse, step, link);
  endtask

  task automatic begin_msg(int msg_type, int seq);
    vpm_msg_begin(ID_GEN, msg_type);
    vpm_msg_set(ID_GEN, VPM_SEQ, seq);
  endtask

  task automatic send_built(int ts_mode = TS_EARLY, int gap = 2, bit coarse = 0, int status = 0);
    byte f[];
    int len;
    encode(f, len);
    drive_frame(f, len, status, ts_mode, gap, coarse);
  endtask

  // follow_up, delay_resp and signaling from the far end master
  task automatic send_fup(int seq, bit [93:0] t1, int epoch, int gap = 2);
    begin_msg(M_FUP, seq);
    vpm_msg_set(ID_GEN, VPM_TS_SEC, t1[93:46]);
    vpm_msg_set(ID_GEN, VPM_TS_NS, t1[45:16]);
    vpm_msg_set(ID_GEN, VPM_CORRECTION, t1[15:0]);
    vpm_msg_set(ID_GEN, VPM_TYPE_SPECIFIC, epoch << 24);
    send_built(TS_EARLY, gap);
  endtask

  task automatic send_dresp(int seq, bit [93:0] t4, int epoch, bit coarse = 0, int gap = 2);
    begin_msg(M_DRESP, seq);
    vpm_msg_set(ID_GEN, VPM_TS_SEC, t4[93:46]);
    vpm_msg_set(ID_GEN, VPM_TS_NS, t4[45:16]);
    vpm_msg_set(ID_GEN, VPM_CORRECTION, -longint'(t4[15:0]));
    vpm_msg_set(ID_GEN, VPM_TYPE_SPECIFIC, (epoch << 24) | (coarse << 16));
    vpm_msg_set(ID_GEN, VPM_TARGET_CLOCK_ID, cfg_clock_id);
    vpm_msg_set(ID_GEN, VPM_TARGET_PORT, cfg_port_num);
    send_built(TS_EARLY, gap);
  endtask

  task automatic send_tlv(int seq, int epoch, int gap = 2);
    begin_msg(M_SIG, seq);
    vpm_msg_set(ID_GEN, VPM_TLV_EPOCH, epoch);
    vpm_msg_set(ID_GEN, VPM_TLV_SLIDE, 5'd17);
    vpm_msg_set(ID_GEN, VPM_TLV_TX_DELAY, 32'h0001_2345);
    vpm_msg_set(ID_GEN, VPM_TLV_RX_DELAY, 32'h0002_3456);
    vpm_msg_set(ID_GEN, VPM_TLV_TRIM, -12);
    send_built(TS_EARLY, gap);
  endtask

  task automatic send_sync(int seq, int gap = 2, bit coarse = 0, int step = -1, int link = -1);
    begin_msg(M_SYNC, seq);
    vpm_msg_set(ID_GEN, VPM_CORRECTION, 64'd77);
    begin
      byte f[];
      int len;
      encode(f, len);
      drive_frame(f, len, 0, TS_EARLY, gap, coarse, step, link);
    end
  endtask

  // ------------------------------------------------------------------
  // transmit side: ready, stamps, capture, pcap

  int ready_low_pct = 0;
  bit tx_open = 0;
  byte tx_bytes[$];
  int tx_tag_cur;
  longint tx_sof_cycle;
  int tx_frames = 0;
  int pcap_fd = 0;
  int pcap_frames = 0;
  bit stamp_hold = 0;  // tests can hold back transmit stamps
  bit tx_found;

  typedef struct {
    byte data[];
    int tag;
    bit [93:0] stamp;
    bit [7:0] step;
    bit [7:0] link;
    longint cycle;
  } tx_frame_t;
  tx_frame_t tx_done[$];

  typedef struct {
    longint due;
    int tag;
    bit [93:0] ts;
    bit [7:0] step;
  } stamp_t;
  stamp_t stamps_due[$];
  int stamp_delay = 6;
  bit [93:0] stamp_of_tag[8];

  always @(negedge clk) begin
    if (!tx_open && ($urandom % 100) < ready_low_pct) tx_ready = 0;
    else tx_ready = 1;
    tx_ts_valid = 0;
    if (stamps_due.size() > 0 && stamps_due[0].due <= cyc && !stamp_hold) begin
      tx_ts_valid = 1;
      tx_ts_tag = stamps_due[0].tag[2:0];
      tx_ts = stamps_due[0].ts;
      tx_ts_step_epoch = stamps_due[0].step;
      void'(stamps_due.pop_front());
    end
  end

  task automatic pcap_open(string name);
    pcap_fd = $fopen(name, "wb");
    if (pcap_fd == 0) fail($sformatf("cannot open %s", name));
    // little-endian pcap header, ethernet link type
    $fwrite(pcap_fd, "%c%c%c%c", 8'hD4, 8'hC3, 8'hB2, 8'hA1);
    $fwrite(pcap_fd, "%c%c%c%c", 8'h02, 8'h00, 8'h04, 8'h00);
    $fwrite(pcap_fd, "%c%c%c%c%c%c%c%c", 0, 0, 0, 0, 0, 0, 0, 0);
    $fwrite(pcap_fd, "%c%c%c%c", 8'hFF, 8'hFF, 8'h00, 8'h00);
    $fwrite(pcap_fd, "%c%c%c%c", 8'h01, 8'h00, 8'h00, 8'h00);
  endtask

  task automatic pcap_put32(int value);
    $fwrite(pcap_fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endtask

  task automatic pcap_write(byte data[]);
    int len = (data.size() < 60) ? 60 : data.size();
    longint us = cyc * 16 / 1000;
    if (pcap_fd == 0) return;
    pcap_put32(int'(us / 1000000));
    pcap_put32(int'(us % 1000000));
    pcap_put32(len);
    pcap_put32(len);
    for (int i = 0; i < len; i++) $fwrite(pcap_fd, "%c", (i < data.size()) ? data[i] : 8'h00);
    pcap_frames++;
  endtask

  // tshark must decode every frame as PTPv2 with nothing malformed
  task automatic tshark_check(string name, int frames);
    string cmd;
    int rc;
    $fflush(pcap_fd);
    $fclose(pcap_fd);
    pcap_fd = 0;
    cmd = $sformatf({"out=$(tshark -r %s -V 2>&1) || exit 2; ",
                     "echo \"$out\" > %s.txt; ",
                     "echo \"$out\" | grep -qi -e malformed -e 'Severity level: Error' && exit 3; ",
                     "n=$(echo \"$out\" | grep -c '^Precision Time Protocol (IEEE1588)'); ",
                     "[ \"$n\" -eq %0d ] || exit 4; exit 0"}, name, name, frames);
    rc = $system(cmd);
    if (rc != 0) fail($sformatf("tshark check of %s failed (status %0d)", name, rc));
    else $display("tshark: %0d frames in %s decode as PTPv2, none malformed", frames, name);
  endtask

  // ------------------------------------------------------------------
  // cycle monitor: model calls in event order, then result checks

  typedef struct {
    longint due;
    int verdict;
    int evt;
  } expect_t;
  expect_t results_due[$];

  typedef struct {
    bit [93:0] t1, t2, t3, t4;
    longint cf_ms, cf_sm;
    int dtx, drx, slide, seq;
  } rec_t;
  rec_t rec_expected[$];

  rx_frame_t rx_cur;
  byte rx_bytes[$];
  bit rx_in_frame = 0;
  rx_frame_t commit_due[$];
  longint commit_cycle[$];
  bit model_on = 1;
  int master_known = 0;
  logic [79:0] master_slave_id;
  int master_queue = 0;

  task automatic collect_records(int released);
    for (int i = 0; i < released; i++) begin
      rec_t r;
      vpm_asm_record(ID_DUT, i, r.t1, r.t2, r.t3, r.t4, r.cf_ms, r.cf_sm, r.dtx, r.drx, r.slide,
                     r.seq);
      rec_expected.push_back(r);
    end
    model_released += released;
  endtask

  // a master's own checks 8 to 12 (the assembler model is the slave's)
  function automatic int master_verdict(rx_frame_t f, int verdict);
    logic [79:0] src;
    if (verdict != ACCEPT) return verdict;
    if (!f.has_ts) return D_TS;
    src = {vpm_msg_get(ID_DUT, VPM_CLOCK_ID), 16'(vpm_msg_get(ID_DUT, VPM_PORT))};
    if (master_known && src != master_slave_id) return D_SOURCE;
    if (f.step != tod_step_epoch || f.link != link_epoch) return D_EPOCH;
    if (master_queue == 2) return D_QUEUE;
    master_known = 1;
    master_slave_id = src;
    master_queue++;
    return ACCEPT;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_in_frame <= 0;
    end else begin
      // events of the previous cycle that the model must see first
      if (model_on && !dut_is_master() && (ptp_evt[3] || ptp_evt[4] || ptp_evt[5] ||
                                           ptp_evt[10])) begin
        int evt, released, applied;
        int which;
        which = ptp_evt[5] ? VPM_TIMEOUT_ANNOUNCE : ptp_evt[4] ? VPM_TIMEOUT_DRESP :
            ptp_evt[10] ? VPM_TIMEOUT_DREQ_WAIT : VPM_TIMEOUT_FUP0;
        applied = vpm_asm_timeout(ID_DUT, which, tod_step_epoch, link_epoch, evt, released);
        if (!applied && which == VPM_TIMEOUT_FUP0)
          applied = vpm_asm_timeout(ID_DUT, VPM_TIMEOUT_FUP1, tod_step_epoch, link_epoch, evt,
                                    released);
        if (!applied) fail("the dut timed out where the model has nothing to time out");
        if (evt[2]) model_discard_steps++;
        collect_records(released);
      end

      if (!link_up || !cfg_enable) master_known = 0;
      if (!cfg_enable) master_queue = 0;

      // transmit words
      if (tx_valid && tx_ready) begin
        if (tx_sof) begin
          if (tx_open) fail("tx_sof inside an open frame");
          tx_open = 1;
          tx_bytes.delete();
          tx_tag_cur = tx_tag;
          tx_sof_cycle = cyc;
          begin
            stamp_t s;
            s.due = cyc + stamp_delay;
            s.tag = tx_tag;
            s.ts = tod_plus(16 << 16);
            s.step = tod_step_epoch;
            stamps_due.push_back(s);
            stamp_of_tag[tx_tag] = s.ts;
          end
          if (model_on && !dut_is_master() && tx_tag == T_DREQ) begin
            void'(vpm_asm_dreq_sent(ID_DUT));
          end
        end else if (!tx_open) begin
          fail("transmit word outside a frame");
        end
        tx_bytes.push_back(tx_data[7:0]);
        tx_bytes.push_back(tx_data[15:8]);
        if (tx_eof) begin
          tx_frame_t t;
          t.data = new[tx_bytes.size()];
          foreach (tx_bytes[i]) t.data[i] = tx_bytes[i];
          t.tag = tx_tag_cur;
          t.cycle = tx_sof_cycle;
          tx_done.push_back(t);
          tx_open = 0;
          tx_frames++;
          pcap_write(t.data);
          if (dut_is_master() && tx_tag_cur == T_DRESP) master_queue--;
        end
      end

      // transmit stamp handed to the model once the dut can apply it
      if (model_on && !dut_is_master() && tx_ts_valid && tx_ts_tag == T_DREQ) begin
        int evt, released;
        void'(vpm_asm_tx_stamp(ID_DUT, tx_ts, tx_ts_step_epoch, link_epoch, tod_step_epoch,
                               link_epoch, evt, released));
        if (evt[2]) model_discard_steps++;
        collect_records(released);
      end

      // received frames as driven
      if (rx_valid && rx_sof) begin
        rx_cur = rx_started.pop_front();
        rx_in_frame <= 1;
      end
      if (rx_valid && (rx_sof || rx_in_frame) && rx_eof) begin
        rx_in_frame <= 0;
        commit_due.push_back(rx_cur);
        commit_cycle.push_back(cyc + 1);
      end

      // commit in the cycle after the eof word
      if (commit_cycle.size() > 0 && commit_cycle[0] == cyc) begin
        rx_frame_t f;
        expect_t e;
        int verdict;
        f = commit_due.pop_front();
        void'(commit_cycle.pop_front());
        verdict = decode(ID_DUT, f.data, f.status);
        e.evt = 0;
        if (dut_is_master()) begin
          verdict = master_verdict(f, verdict);
        end else if (model_on) begin
          int evt, released;
          verdict = vpm_asm_receive(ID_DUT, verdict, f.has_ts, f.ts, f.coarse, f.step, f.link,
                                    tod_step_epoch, link_epoch, evt, released);
          e.evt = evt;
          if (evt[2]) model_discard_steps++;
          collect_records(released);
        end else if (verdict == ACCEPT && !f.has_ts) begin
          verdict = D_TS;
        end
        e.due = cyc + 1;
        e.verdict = verdict;
        results_due.push_back(e);
      end

      if (debug && (ptp_evt != 0 || ptp_drop != 0))
        $display("[%0d] evt=%b drop=%b", cyc, ptp_evt, ptp_drop);
      if (debug && tx_valid && tx_ready && tx_sof) $display("[%0d] tx tag %0d", cyc, tx_tag);

      // results two cycles after the eof word
      for (int i = 0; i < 15; i++) if (ptp_drop[i]) drop_count[i]++;
      for (int i = 0; i < 11; i++) if (ptp_evt[i]) evt_count[i]++;
      if (ptp_evt[9]) begin
        if (results_due.size() == 0 || results_due[0].due != cyc) begin
          fail("frame result without a frame");
        end else begin
          expect_t e;
          e = results_due.pop_front();
          if (e.verdict == ACCEPT) begin
            if (!ptp_evt[0] || ptp_drop != 0)
              fail($sformatf("frame should be accepted, drop=%b", ptp_drop));
          end else if (ptp_evt[0] || ptp_drop != 15'(1 << e.verdict)) begin
            fail($sformatf("frame should drop with reason %0d, drop=%b accept=%b", e.verdict,
                           ptp_drop, ptp_evt[0]));
          end
          if (model_on && !dut_is_master()) begin
            if (ptp_evt[6] != e.evt[6]) fail("master restart event differs from the model");
            if (ptp_evt[8] != e.evt[8]) fail("master found event differs from the model");
          end
        end
      end else if (ptp_drop != 0 || ptp_evt[0]) begin
        fail("frame result outside its cycle");
      end
      if (results_due.size() > 0 && results_due[0].due < cyc) begin
        fail("missing frame result");
        void'(results_due.pop_front());
      end

      // records handed to vp_cal
      if (rec_valid && rec_ready) begin
        records_seen++;
        rec_t2_t3 = stamp_units(rec_t3) - stamp_units(rec_t2);
        if (model_on && !dut_is_master()) begin
          if (rec_expected.size() == 0) begin
            fail("record released that the model does not release");
          end else begin
            rec_t r;
            r = rec_expected.pop_front();
            check_eq("rec t1", rec_t1, r.t1);
            check_eq("rec t2", rec_t2, r.t2);
            check_eq("rec t3", rec_t3, r.t3);
            check_eq("rec t4", rec_t4, r.t4);
            check_eq("rec cf_ms", rec_cf_ms, r.cf_ms);
            check_eq("rec cf_sm", rec_cf_sm, r.cf_sm);
            check_eq("rec peer dtx", rec_peer_dtx, r.dtx);
            check_eq("rec peer drx", rec_peer_drx, r.drx);
            check_eq("rec peer slide", rec_peer_slide, r.slide);
            check_eq("rec seq", rec_seq, r.seq);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // helpers for tests

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_tx(int tag, output tx_frame_t t, input int limit = 20000,
                         input bit optional = 0, output bit found);
    int waited = 0;
    found = 0;
    forever begin
      while (tx_done.size() > 0) begin
        t = tx_done.pop_front();
        if (t.tag == tag) begin
          found = 1;
          return;
        end
      end
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        if (!optional) fail($sformatf("no frame with tag %0d within %0d cycles", tag, limit));
        return;
      end
    end
  endtask

  task automatic enable_role(bit master);
    @(negedge clk);
    cfg_enable = 0;
    cycles(2);
    cfg_role_master = master;
    config_codecs();
    vpm_asm_init(ID_DUT, cfg_clock_id, cfg_port_num);
    @(negedge clk);
    cfg_enable = 1;
    config_codecs();
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 0;
    cycles(3);
    rst_n = 1;
    tx_open = 0;
    stamps_due.delete();
    tx_done.delete();
    fnum_next = 0;
  endtask

  // the far end master appears: announce, then its tlv
  task automatic find_master(int tlv_epoch);
    send(M_ANN, 100);
    send_tlv(200, tlv_epoch);
    cycles(4);
    if (!master_valid) fail("master not found after its announce");
    check_eq("master port id", master_port_id, {peer_clock_id, peer_port});
    if (!tlv_valid) fail("tlv not stored");
  endtask

  // one exchange from the far end master, answering the dut's delay_req
  task automatic exchange(int seq, int epoch, bit fup_late = 0, bit coarse_t4 = 0,
                          int dresp_epoch = -1);
    tx_frame_t dreq;
    bit [93:0] t1 = tod_plus(-(1000 << 16) + 'h0777);
    int dreq_seq;
    send_sync(seq);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    dreq_seq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
    if (!fup_late) send_fup(seq, t1, epoch);
    cycles(10);
    send_dresp(dreq_seq, tod_plus('h0ABC), (dresp_epoch < 0) ? epoch :
               dresp_epoch, coarse_t4);
  endtask

  // ------------------------------------------------------------------
  // field checks of the frames the dut sends

  task automatic check_common(tx_frame_t t, int msg_type, int len);
    check_eq("far end verdict", decode(ID_PEER, t.data), ACCEPT);
    if (t.data.size() != 14 + len)
      fail($sformatf("type %0d frame length %0d", msg_type, t.data.size()));
    check_eq("dst", vpm_msg_get(ID_PEER, VPM_DST), PTP_MCAST);
    check_eq("src", vpm_msg_get(ID_PEER, VPM_SRC), cfg_mac_addr);
    check_eq("ethertype", vpm_msg_get(ID_PEER, VPM_ETHERTYPE), 16'h88F7);
    check_eq("type", vpm_msg_get(ID_PEER, VPM_TYPE), msg_type);
    check_eq("majorSdoId", vpm_msg_get(ID_PEER, VPM_MAJOR_SDO), 0);
    check_eq("version", vpm_msg_get(ID_PEER, VPM_VERSION), 8'h12);
    check_eq("length", vpm_msg_get(ID_PEER, VPM_LENGTH), len);
    check_eq("domain", vpm_msg_get(ID_PEER, VPM_DOMAIN), cfg_domain);
    check_eq("minorSdoId", vpm_msg_get(ID_PEER, VPM_MINOR_SDO), 0);
    check_eq("flags", vpm_msg_get(ID_PEER, VPM_FLAGS), msg_type == M_SYNC ? 16'h0200 : 0);
    check_eq("clock id", vpm_msg_get(ID_PEER, VPM_CLOCK_ID), cfg_clock_id);
    check_eq("port", vpm_msg_get(ID_PEER, VPM_PORT), cfg_port_num);
    case (msg_type)
      M_SYNC: check_eq("control", vpm_msg_get(ID_PEER, VPM_CONTROL), 0);
      M_DREQ: check_eq("control", vpm_msg_get(ID_PEER, VPM_CONTROL), 1);
      M_FUP: check_eq("control", vpm_msg_get(ID_PEER, VPM_CONTROL), 2);
      M_DRESP: check_eq("control", vpm_msg_get(ID_PEER, VPM_CONTROL), 3);
      default: check_eq("control", vpm_msg_get(ID_PEER, VPM_CONTROL), 5);
    endcase
    case (msg_type)
      M_SYNC, M_FUP: check_eq("log interval", vpm_msg_get(ID_PEER, VPM_LOG_INTERVAL), cfg_log_sync);
      M_DREQ: check_eq("log interval", vpm_msg_get(ID_PEER, VPM_LOG_INTERVAL), 8'h7F);
      M_DRESP: check_eq("log interval", vpm_msg_get(ID_PEER, VPM_LOG_INTERVAL), cfg_log_delay);
      M_ANN: check_eq("log interval", vpm_msg_get(ID_PEER, VPM_LOG_INTERVAL), cfg_log_announce);
      default: check_eq("log interval", vpm_msg_get(ID_PEER, VPM_LOG_INTERVAL), cfg_log_signal);
    endcase
    if (msg_type != M_FUP && msg_type != M_DRESP) begin
      check_eq("correction", vpm_msg_get(ID_PEER, VPM_CORRECTION), 0);
      check_eq("type specific", vpm_msg_get(ID_PEER, VPM_TYPE_SPECIFIC), 0);
    end
  endtask

  function automatic int octet(byte data[], int index);
    return int'({data[index]});
  endfunction

  // originTimestamp within a few cycles of the time the frame was chosen
  task automatic check_origin(tx_frame_t t);
    longint sec = vpm_msg_get(ID_PEER, VPM_TS_SEC);
    longint ns = vpm_msg_get(ID_PEER, VPM_TS_NS);
    longint now_ns = longint'(tod_sec) * 1000000000 + tod_ns;
    longint then_ns = sec * 1000000000 + ns;
    longint age = now_ns - then_ns;
    if (ns >= 1000000000 || age < 0 || age > 16 * 20000)
      fail($sformatf("originTimestamp %0d.%09d is not the time of day when sent", sec, ns));
  endtask

  // ------------------------------------------------------------------
  // tests

  task automatic test_codec_master();
    tx_frame_t t;
    bit [93:0] t1;
    bit [93:0] t4;
    int seen_sig = 0;
    pcap_open($sformatf("%s.pcap", test_name));
    cfg_sync_interval = 600;
    cfg_announce_interval = 1500;
    cfg_signal_interval = 2500;
    enable_role(1);

    // the tlv of the current epoch comes first
    wait_tx(T_SIG, t, 100, 0, tx_found);
    check_common(t, M_SIG, 70);
    check_eq("target clock", vpm_msg_get(ID_PEER, VPM_TARGET_CLOCK_ID), -1);
    check_eq("target port", vpm_msg_get(ID_PEER, VPM_TARGET_PORT), 16'hFFFF);
    check_eq("has tlv", vpm_msg_get(ID_PEER, VPM_HAS_CAL), 1);
    check_eq("tlv org", vpm_msg_get(ID_PEER, VPM_TLV_ORG), cfg_tlv_org);
    check_eq("tlv subtype", vpm_msg_get(ID_PEER, VPM_TLV_SUBTYPE), cfg_tlv_subtype);
    check_eq("tlv epoch", vpm_msg_get(ID_PEER, VPM_TLV_EPOCH), 8'(tod_step_epoch + link_epoch));
    check_eq("tlv slide", vpm_msg_get(ID_PEER, VPM_TLV_SLIDE), link_bitslide);
    check_eq("tlv dtx", vpm_msg_get(ID_PEER, VPM_TLV_TX_DELAY), cfg_dtx);
    check_eq("tlv drx", vpm_msg_get(ID_PEER, VPM_TLV_RX_DELAY), cfg_drx);
    check_eq("tlv trim", vpm_msg_get(ID_PEER, VPM_TLV_TRIM), $signed(cfg_trim));
    check_eq("tlv flags octet", octet(t.data, 14+44+11), 0);
    check_eq("tlv reserved octet", octet(t.data, 14+44+13), 0);

    // sync, then its follow_up with t1 and the epoch of t1
    wait_tx(T_SYNC, t, 2000, 0, tx_found);
    check_common(t, M_SYNC, 44);
    check_origin(t);
    begin
      int sync_seq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
      t1 = stamp_of_tag[T_SYNC];
      wait_tx(T_FUP, t, 200, 0, tx_found);
      check_common(t, M_FUP, 44);
      check_eq("fup seq", vpm_msg_get(ID_PEER, VPM_SEQ), sync_seq);
      check_eq("fup t1 sec", vpm_msg_get(ID_PEER, VPM_TS_SEC), t1[93:46]);
      check_eq("fup t1 ns", vpm_msg_get(ID_PEER, VPM_TS_NS), t1[45:16]);
      check_eq("fup correction", vpm_msg_get(ID_PEER, VPM_CORRECTION), t1[15:0]);
      check_eq("fup type specific", vpm_msg_get(ID_PEER, VPM_TYPE_SPECIFIC),
               {8'(tod_step_epoch + link_epoch), 24'd0});
    end

    // announce
    wait_tx(T_ANN, t, 3000, 0, tx_found);
    check_common(t, M_ANN, 64);
    check_origin(t);
    check_eq("utc offset", octet(t.data, 14+44) * 256 + octet(t.data, 14+45), cfg_quality2[31:24]);
    check_eq("reserved", octet(t.data, 14+46), 0);
    check_eq("priority1", octet(t.data, 14+47), cfg_quality[23:16]);
    check_eq("class", octet(t.data, 14+48), cfg_quality[7:0]);
    check_eq("accuracy", octet(t.data, 14+49), cfg_quality[15:8]);
    check_eq("variance", octet(t.data, 14+50) * 256 + octet(t.data, 14+51), cfg_quality2[15:0]);
    check_eq("priority2", octet(t.data, 14+52), cfg_quality[31:24]);
    check_eq("gm identity", vpm_msg_get(ID_PEER, VPM_GM_ID), cfg_clock_id);
    check_eq("steps removed", octet(t.data, 14+61) * 256 + octet(t.data, 14+62), 0);
    check_eq("time source", octet(t.data, 14+63), cfg_quality2[23:16]);

    // a delay_req is answered with t4, the requester and the epoch of t4
    begin_msg(M_DREQ, 16'hBEEF);
    vpm_msg_set(ID_GEN, VPM_CORRECTION, 64'd5000);
    begin
      byte f[];
      int len;
      encode(f, len);
      drive_frame(f, len, 0, TS_EARLY, 2, 1);
      t4 = last_rx_stamp;
    end
    wait_tx(T_DRESP, t, 2000, 0, tx_found);
    check_common(t, M_DRESP, 54);
    check_eq("dresp seq", vpm_msg_get(ID_PEER, VPM_SEQ), 16'hBEEF);
    check_eq("dresp requester clock", vpm_msg_get(ID_PEER, VPM_TARGET_CLOCK_ID), peer_clock_id);
    check_eq("dresp requester port", vpm_msg_get(ID_PEER, VPM_TARGET_PORT), peer_port);
    check_eq("dresp type specific", vpm_msg_get(ID_PEER, VPM_TYPE_SPECIFIC),
             {8'(tod_step_epoch + link_epoch), 7'd0, 1'b1, 16'd0});
    check_eq("dresp t4 sec", vpm_msg_get(ID_PEER, VPM_TS_SEC), t4[93:46]);
    check_eq("dresp t4 ns", vpm_msg_get(ID_PEER, VPM_TS_NS), t4[45:16]);
    check_eq("dresp correction", vpm_msg_get(ID_PEER, VPM_CORRECTION), 5000 - longint'(t4[15:0]));

    // the signaling interval keeps running
    wait_tx(T_SIG, t, 3000, 0, tx_found);
    check_common(t, M_SIG, 70);
    cycles(200);
    tshark_check($sformatf("%s.pcap", test_name), pcap_frames);
  endtask

  task automatic test_codec_slave();
    tx_frame_t t;
    pcap_open($sformatf("%s.pcap", test_name));
    enable_role(0);
    find_master(8'(tod_step_epoch + 1));
    send_sync(40);
    wait_tx(T_DREQ, t, 500, 0, tx_found);
    check_common(t, M_DREQ, 44);
    check_eq("seq", vpm_msg_get(ID_PEER, VPM_SEQ), 0);
    check_origin(t);
    cycles(50);
    tshark_check($sformatf("%s.pcap", test_name), pcap_frames);
  endtask

  // every drop reason exactly once, one frame each
  task automatic test_drops();
    byte f[];
    int len;
    int expect_bits[15];
    enable_role(0);
    find_master(8'(tod_step_epoch + 1));
    send_sync(10);
    cycles(80);

    // status reasons
    for (int st = 1; st <= 5; st++) begin
      build(M_SYNC, 11, f, len);
      drive_frame(f, len, st);
    end

    // not ptp: another ethertype
    vpm_msg_begin(ID_GEN, M_SYNC);
    vpm_msg_set(ID_GEN, VPM_ETHERTYPE, 16'h0800);
    send_built();

    // version
    begin_msg(M_SYNC, 12);
    vpm_msg_set(ID_GEN, VPM_VERSION, 8'h11);
    send_built();

    // malformed: tlv chain past messageLength
    begin_msg(M_SIG, 13);
    encode(f, len);
    f[14+44+3] = 8'd24;
    drive_frame(f, len);

    // unexpected type for a slave
    send(M_DREQ, 14);

    // wrong source
    begin_msg(M_SYNC, 15);
    vpm_msg_set(ID_GEN, VPM_PORT, 9);
    send_built();

    // duplicate sync
    send_sync(10);

    // out of sequence follow_up
    send_fup(999, tod_now(), 0);

    // stale epoch of the sync stamp
    send_sync(20, 2, 0, 8'(tod_step_epoch - 1));

    // no timestamp
    send(M_SYNC, 21, TS_NONE);

    cycles(100);

    // queue full in the master role
    if (MASTER_EN != 0) begin
      tx_ready = 0;
      ready_low_pct = 100;
      enable_role(1);
      link_up = 0;
      send(M_DREQ, 1);
      send(M_DREQ, 2);
      send(M_DREQ, 3);
      cycles(20);
      link_up = 1;
      ready_low_pct = 0;
      cycles(600);
    end
    for (int i = 0; i < 15; i++) begin
      int want = (i == D_QUEUE && MASTER_EN == 0) ? 0 : 1;
      if (drop_count[i] != want) fail($sformatf("drop reason %0d counted %0d times", i, drop_count[i]));
    end
  endtask

  // back-to-back frames at the minimum gap, mixed with other traffic
  task automatic test_b2b();
    byte f[];
    int len;
    tx_frame_t dreq;
    rx_idle_pct = 10;
    enable_role(0);
    find_master(8'(tod_step_epoch + link_epoch));
    for (int n = 0; n < 40; n++) begin
      int seq = 16'hFFF0 + n;
      // other frames around the exchange, with no gap at all
      vpm_msg_begin(ID_GEN, M_SYNC);
      vpm_msg_set(ID_GEN, VPM_ETHERTYPE, 16'h0806);
      encode(f, len);
      drive_frame(f, 60, 0, TS_AT_SOF, 0);
      begin
        byte runt[] = new[9];
        foreach (runt[i]) runt[i] = byte'($urandom);
        drive_frame(runt, 9, 3, TS_AT_SOF, 0);
      end
      send_sync(seq, 0);
      send(M_ANN, 300 + n, TS_AT_SOF, 0);
      wait_tx(T_DREQ, dreq, 400, 0, tx_found);
      void'(decode(ID_PEER, dreq.data));
      send_fup(seq, tod_plus(-(3000 << 16)), 8'(tod_step_epoch + link_epoch), 0);
      send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), 8'(tod_step_epoch + link_epoch),
                 0, 0);
      begin
        byte odd[] = new[61];
        vpm_msg_begin(ID_GEN, M_SYNC);
        vpm_msg_set(ID_GEN, VPM_DST, 48'h01_00_5E_00_01_81);
        encode(f, len);
        foreach (odd[i]) odd[i] = (i < len) ? f[i] : 8'h5A;
        drive_frame(odd, 61, 0, TS_AT_SOF, 0);
      end
    end
    cycles(200);
    if (records_seen != 40) fail($sformatf("%0d records released, 40 expected", records_seen));
  endtask

  task automatic test_master_queue();
    tx_frame_t t;
    bit [7:0] old_epoch;
    cfg_signal_interval = 0;
    enable_role(1);
    wait_tx(T_SIG, t, 100, 0, tx_found);

    // hold the mac so that no delay_resp can start, fill the queue
    ready_low_pct = 100;
    cycles(2);
    send(M_DREQ, 100);
    send(M_DREQ, 101);
    send(M_DREQ, 102);
    cycles(10);
    check_eq("queue full drops", drop_count[D_QUEUE], 1);
    ready_low_pct = 0;
    wait_tx(T_DRESP, t, 200, 0, tx_found);
    void'(decode(ID_PEER, t.data));
    check_eq("first dresp seq", vpm_msg_get(ID_PEER, VPM_SEQ), 100);
    wait_tx(T_DRESP, t, 200, 0, tx_found);
    void'(decode(ID_PEER, t.data));
    check_eq("second dresp seq", vpm_msg_get(ID_PEER, VPM_SEQ), 101);

    // a step changes the master epoch: the tlv goes out before the next delay_resp, and
    // the delay_resp already chosen before the step goes first
    old_epoch = tod_step_epoch + link_epoch;
    ready_low_pct = 100;
    cycles(2);
    send(M_DREQ, 103);
    send(M_DREQ, 104);
    cycles(3);
    tod_step_epoch = tod_step_epoch + 1;
    cycles(5);
    ready_low_pct = 0;
    begin
      tx_frame_t first;
      int order[$];
      while (order.size() < 3) begin
        wait_tx_any(first);
        void'(decode(ID_PEER, first.data));
        if (first.tag == T_SIG) begin
          check_eq("new tlv epoch", vpm_msg_get(ID_PEER, VPM_TLV_EPOCH), 8'(old_epoch + 1));
          order.push_back(0);
        end else if (first.tag == T_DRESP) begin
          check_eq("dresp keeps the epoch of its t4", vpm_msg_get(ID_PEER, VPM_TYPE_SPECIFIC) >> 24,
                   old_epoch);
          order.push_back(int'(vpm_msg_get(ID_PEER, VPM_SEQ)));
        end
      end
      if (order[0] != 103 || order[1] != 0 || order[2] != 104)
        fail($sformatf("order after the step: %p", order));
    end

    // link down: delay_resp and tlv wait, the known slave is forgotten
    send(M_DREQ, 104);
    link_up = 0;
    cycles(300);
    while (tx_done.size() > 0) begin
      t = tx_done.pop_front();
      if (t.tag == T_DRESP || t.tag == T_SIG) fail("delay_resp or tlv sent with the link down");
    end
    link_epoch = link_epoch + 1;
    link_up = 1;
    wait_tx(T_SIG, t, 100, 0, tx_found);
    wait_tx(T_DRESP, t, 100, 0, tx_found);
    void'(decode(ID_PEER, t.data));
    check_eq("held dresp epoch", vpm_msg_get(ID_PEER, VPM_TYPE_SPECIFIC) >> 24,
             8'(tod_step_epoch + link_epoch - 1));

    // another slave after the link came back is accepted
    peer_clock_id = 64'h1111_22FF_FE33_4444;
    config_codecs();
    send(M_DREQ, 7);
    wait_tx(T_DRESP, t, 200, 0, tx_found);
    // and the first one is now a wrong source
    peer_clock_id = 64'h00AA_BBFF_FECC_0042;
    config_codecs();
    send(M_DREQ, 8);
    cycles(50);
    check_eq("source drops", drop_count[D_SOURCE], 1);
  endtask

  task automatic wait_tx_any(output tx_frame_t t);
    int waited = 0;
    while (tx_done.size() == 0) begin
      @(negedge clk);
      if (++waited > 2000) begin
        fail("no frame sent");
        return;
      end
    end
    t = tx_done.pop_front();
  endtask

  task automatic test_slave_exchange();
    int epoch;
    enable_role(0);
    epoch = 8'(tod_step_epoch + 5);
    find_master(epoch);

    // plain exchanges across the sequenceId wrap
    for (int seq = 16'hFFFD; seq < 16'hFFFD + 6; seq++) exchange(seq & 16'hFFFF, epoch);
    cycles(100);
    check_eq("released", evt_count[1], 6);

    // follow_up after the next sync completes its own exchange
    begin
      tx_frame_t dreq;
      bit [93:0] t1a = tod_plus(-(900 << 16));
      int dseq;
      send_sync(20);
      wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
      void'(decode(ID_PEER, dreq.data));
      dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
      send_sync(21);
      send_fup(20, t1a, epoch);
      send_dresp(dseq, tod_now(), epoch);
      send_fup(21, tod_plus(-(800 << 16)), epoch);
      cycles(100);
      check_eq("released with a late follow_up", evt_count[1], 7);
    end
    cycles(50);
    if (rec_expected.size() != 0) fail("model released more records than the dut");
  endtask

  task automatic test_slave_dup();
    int epoch;
    tx_frame_t dreq;
    int dseq;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);

    // follow_up duplicated while its slot waits for the delay_resp
    send_sync(50);
    send_sync(50);
    send_sync(49);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
    send_fup(50, tod_now(), epoch);
    send_fup(50, tod_now(), epoch);
    send_fup(48, tod_now(), epoch);
    send_dresp(dseq + 1, tod_now(), epoch);
    send_dresp(dseq, tod_now(), epoch);

    // delay_resp duplicated while its slot waits for the follow_up
    send_sync(51);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
    send_dresp(dseq, tod_now(), epoch);
    send_dresp(dseq, tod_now(), epoch);
    send_fup(51, tod_now(), epoch);
    send_sync(50);
    cycles(200);
    check_eq("duplicates", drop_count[D_DUPLICATE], 3);
    check_eq("out of sequence", drop_count[D_SEQUENCE], 4);
    check_eq("released", evt_count[1], 2);
  endtask

  task automatic test_slave_timeouts();
    int epoch;
    longint start;
    tx_frame_t dreq;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    cfg_fup_timeout = 500;
    cfg_dresp_timeout = 700;
    cfg_announce_timeout = 3000;
    find_master(epoch);

    // follow_up never comes: the slot goes at exactly the programmed age
    send_sync(1);
    start = cyc;
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch);
    wait_evt(3, 1000);
    // commit at eof + 1, event visible one cycle after the timeout holds
    check_eq("fup timeout cycle", evt_cycle - sync_commit_cycle, 500 + 1);

    // delay_resp never comes
    send_sync(2);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    send_fup(2, tod_now(), epoch);
    wait_evt(4, 1000);
    check_eq("dresp timeout cycle", evt_cycle - dreq_pick_cycle, 700 + 1);

    // the announce timeout loses the master and clears the tlv
    wait_evt(5, 4000);
    cycles(2);
    if (master_valid) fail("master_valid still high after the announce timeout");
    if (tlv_valid) fail("tlv still valid after master loss");
    send_sync(3);
    cycles(60);
    check_eq("sync without a master", drop_count[D_SOURCE], 1);
    send(M_ANN, 101);
    cycles(5);
    if (!master_valid) fail("master_valid did not rise on a fresh announce");
    check_eq("timeout events", evt_count[3] + evt_count[4] + evt_count[5], 3);
  endtask

  longint sync_commit_cycle;
  longint dreq_pick_cycle;
  always @(posedge clk) begin
    if (rx_valid && rx_eof && rx_cur.len > 0 && rx_cur.data[14][3:0] == M_SYNC)
      sync_commit_cycle = cyc + 1;
  end
  // a delay_req is chosen in the cycle before its first word is offered
  logic tx_valid_q = 0;
  always @(posedge clk) begin
    tx_valid_q <= tx_valid;
    if (tx_valid && !tx_valid_q && tx_tag == T_DREQ) dreq_pick_cycle = cyc - 1;
  end

  longint evt_cycle;

  task automatic wait_evt(int bit_index, int limit);
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (ptp_evt[bit_index]) begin
        evt_cycle = cyc;
        @(negedge clk);
        return;
      end
    end
    fail($sformatf("event %0d did not come within %0d cycles", bit_index, limit));
  endtask

  task automatic test_slave_restart();
    int epoch;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    exchange(5000, epoch);
    exchange(5001, epoch);
    cycles(50);
    // the master restarts at zero: two drops, then the third is taken
    send_sync(0);
    send_sync(1);
    cycles(60);
    check_eq("restart drops", drop_count[D_SEQUENCE], 2);
    if (!tlv_valid) fail("tlv cleared before the restart");
    send_sync(2);
    cycles(60);
    check_eq("restart events", evt_count[6], 1);
    if (tlv_valid) fail("tlv kept after a restart");
    // the restarting sync is taken and completes its own exchange
    begin
      tx_frame_t dreq;
      wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
      void'(decode(ID_PEER, dreq.data));
      send_tlv(201, epoch);
      send_fup(2, tod_plus(-(700 << 16)), epoch);
      send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch);
    end
    cycles(100);
    check_eq("released after the restart", evt_count[1], 3);
  endtask

  task automatic test_slave_coarse();
    int epoch;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    exchange(1, epoch, 0, 1);
    cycles(100);
    check_eq("coarse t4 released", evt_count[1], 0);
    check_eq("coarse t4 event", evt_count[7], 1);
    // coarse t2
    begin
      tx_frame_t dreq;
      send_sync(2, 2, 1);
      wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
      void'(decode(ID_PEER, dreq.data));
      send_fup(2, tod_now(), epoch);
      send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch);
    end
    cycles(100);
    check_eq("coarse events", evt_count[7], 2);
    exchange(3, epoch);
    cycles(100);
    check_eq("fine exchange released", evt_count[1], 1);
  endtask

  task automatic test_slave_epoch();
    int epoch;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    // follow_up and delay_resp epochs differ
    exchange(1, epoch, 0, 0, epoch + 1);
    cycles(100);
    // both differ from the stored tlv
    exchange(2, epoch + 1);
    cycles(100);
    check_eq("mixed epochs released", evt_count[1], 0);
    // local step between sync and release
    begin
      tx_frame_t dreq;
      send_sync(3);
      wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
      void'(decode(ID_PEER, dreq.data));
      send_fup(3, tod_now(), epoch);
      tod_step_epoch = tod_step_epoch + 1;
      send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch);
    end
    cycles(100);
    check_eq("local step released", evt_count[1], 0);
    check_eq("discards", evt_count[2], 3);
    send_tlv(210, 8'(tod_step_epoch + link_epoch));
    exchange(4, 8'(tod_step_epoch + link_epoch));
    cycles(100);
    check_eq("matching epochs released", evt_count[1], 1);
  endtask

  // receive commit, transmit stamp and a timeout meet in one cycle
  task automatic test_writers();
    int epoch;
    tx_frame_t dreq;
    longint sync1_commit;
    longint x;
    byte ann[];
    int ann_len;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    cfg_fup_timeout = 400;
    find_master(epoch);
    stamp_hold = 1;
    send_sync(10);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    send_fup(10, tod_plus(-(500 << 16)), epoch);
    send_sync(11);
    sync1_commit = sync_commit_cycle;
    x = sync1_commit + 400;

    // an announce whose commit lands in cycle x, the stamp arriving in cycle x - 1
    build(M_ANN, 150, ann, ann_len);
    begin
      int words = (ann_len + 1) / 2;
      while (cyc < x - 1 - 3 - words) @(negedge clk);
    end
    fork
      drive_frame(ann, ann_len, 0, TS_EARLY, 3);
      begin
        while (cyc < x - 2) @(negedge clk);
        @(posedge clk);
        #1;
        stamp_hold = 0;
      end
    join
    // timeout must have come two cycles after the stamp's cycle
    cycles(20);
    check_eq("fup timeout of the second slot", evt_count[3], 1);
    check_eq("fup timeout cycle", writers_timeout_cycle, x + 2 + 1);
    check_eq("announce commit cycle", writers_accept_cycle, x + 1);
    send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch);
    cycles(100);
    check_eq("exchange with the held stamp released", evt_count[1], 1);
  endtask

  longint writers_timeout_cycle;
  longint writers_accept_cycle;
  always @(posedge clk) begin
    if (ptp_evt[3]) writers_timeout_cycle = cyc;
    if (ptp_evt[0]) writers_accept_cycle = cyc;
  end

  // reset in mid traffic, then a frame in the first cycle after it
  task automatic test_reset();
    int epoch;
    byte f[];
    int len;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    exchange(1, epoch);
    cycles(30);
    // reset while a frame is half received
    build(M_ANN, 7, f, len);
    fork
      drive_frame(f, len);
      begin
        cycles(12);
        model_on = 0;
        rst_n = 0;
        cycles(2);
        rst_n = 1;
      end
    join
    results_due.delete();
    commit_due.delete();
    commit_cycle.delete();
    rec_expected.delete();
    cycles(1);
    if (master_valid || tlv_valid || rec_valid || tx_valid) fail("state survived the reset");
    vpm_asm_init(ID_DUT, cfg_clock_id, cfg_port_num);
    model_on = 1;
    // a frame starting in the first cycle after reset
    send(M_ANN, 8, TS_AT_SOF, 0);
    cycles(10);
    if (!master_valid) fail("announce after reset not taken");
    send_tlv(300, epoch);
    exchange(2, epoch);
    cycles(100);
  endtask

  // random mix against the model
  task automatic test_random();
    int epoch;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    rx_idle_pct = 5;
    ready_low_pct = 20;
    find_master(epoch);
    for (int n = 0; n < 300; n++) begin
      int seq = 16'hFF00 + n;
      int r = $urandom % 100;
      tx_frame_t dreq;
      int dseq;
      send_sync(seq, $urandom % 3, ($urandom % 50) == 0);
      // no delay_req while an earlier one is still outstanding
      wait_tx(T_DREQ, dreq, 300, 1, tx_found);
      if (!tx_found) continue;
      void'(decode(ID_PEER, dreq.data));
      dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
      if (r < 5) send_sync(seq, $urandom % 3);
      if (r >= 5 && r < 10) send_fup(seq - 3, tod_now(), epoch, $urandom % 3);
      if (r >= 10 && r < 15) begin
        byte f[];
        int len;
        build(M_FUP, seq, f, len);
        drive_frame(f, len, 1 + $urandom % 5);
      end
      if (r >= 15 && r < 20) send(M_ANN, n, TS_EARLY, $urandom % 3);
      if (r >= 20 && r < 23) send_tlv(n, epoch, $urandom % 3);
      if (r < 90) send_fup(seq, tod_plus(-(longint'($urandom % 5000) << 16)), epoch, $urandom % 3);
      if (r >= 40 && r < 45) send_sync(seq + 1, $urandom % 3);
      if (r < 95) send_dresp(dseq, tod_now(), epoch, ($urandom % 40) == 0, $urandom % 3);
      if (r >= 60 && r < 64) send_dresp(dseq, tod_now(), epoch, 0, $urandom % 3);
      cycles($urandom % 20);
    end
    cycles(300);
    if (rec_expected.size() != 0) fail("model released records the dut did not");
    $display("random: %0d records released, %0d frames accepted", evt_count[1], evt_count[0]);
  endtask


  // ------------------------------------------------------------------
  // cases found by the exchange models

  // far-end slave on the model assembler, fed with every frame the dut sends
  typedef struct {
    bit [93:0] t1;
    bit [93:0] t4;
  } peer_rec_t;
  peer_rec_t peer_records[$];
  int peer_epochs[$];  // master epochs carried by tlv, follow_up and delay_resp
  int peer_tlv_epoch;

  task automatic peer_take(tx_frame_t t);
    int verdict, evt, released;
    verdict = decode(ID_PEER, t.data);
    if (t.tag == T_SIG) begin
      peer_tlv_epoch = int'(vpm_msg_get(ID_PEER, VPM_TLV_EPOCH));
      peer_epochs.push_back(peer_tlv_epoch);
    end
    if (t.tag == T_FUP || t.tag == T_DRESP)
      peer_epochs.push_back(int'(vpm_msg_get(ID_PEER, VPM_TYPE_SPECIFIC) >> 24));
    void'(vpm_asm_receive(ID_PEER, verdict, 1, tod_now(), 0, 0, 0, 0, 0, evt, released));
    for (int i = 0; i < released; i++) begin
      peer_rec_t r;
      bit [93:0] t2, t3;
      longint cf_ms, cf_sm;
      int dtx, drx, slide, seq;
      vpm_asm_record(ID_PEER, i, r.t1, t2, t3, r.t4, cf_ms, cf_sm, dtx, drx, slide, seq);
      peer_records.push_back(r);
    end
  endtask

  // hand every frame the dut sends to the far-end slave until one with this tag
  task automatic peer_until(int tag, int limit = 5000);
    tx_frame_t t;
    int waited = 0;
    forever begin
      while (tx_done.size() > 0) begin
        t = tx_done.pop_front();
        peer_take(t);
        if (t.tag == tag) return;
      end
      @(negedge clk);
      if (++waited > limit) begin
        fail($sformatf("no frame with tag %0d within %0d cycles", tag, limit));
        return;
      end
    end
  endtask

  // the far-end slave sends its wanted delay_req, with t3 taken now
  task automatic peer_dreq();
    int dseq = vpm_asm_dreq_sent(ID_PEER);
    int evt, released;
    if (dseq < 0) begin
      fail("far-end slave has no delay_req to send");
      return;
    end
    void'(vpm_asm_tx_stamp(ID_PEER, tod_now(), 0, 0, 0, 0, evt, released));
    send(M_DREQ, dseq);
  endtask

  // ref reset of the master alone: the step and link epochs restart, the
  // link comes back with the next link epoch
  task automatic master_ref_reset(output bit [93:0] when);
    @(negedge clk);
    when = tod_now();
    rst_n = 0;
    link_up = 0;
    tod_step_epoch = 0;
    link_epoch = 0;
    cycles(3);
    rst_n = 1;
    tx_open = 0;
    stamps_due.delete();
    tx_done.delete();
    master_queue = 0;
    master_known = 0;
    cycles(30);
    link_epoch = 1;
    link_up = 1;
  endtask

  task automatic test_epoch_reset();
    bit [93:0] reset_tod;
    int epochs_before[$];
    int kept;
    cfg_sync_interval = 1500;
    cfg_announce_interval = 400;
    cfg_signal_interval = 700;
    tod_step_epoch = 0;
    link_epoch = 1;
    enable_role(1);
    vpm_asm_init(ID_PEER, peer_clock_id, peer_port);

    // one exchange answered, then a second sync with its follow_up
    peer_until(T_SYNC);
    peer_until(T_FUP);
    peer_dreq();
    peer_until(T_DRESP);
    check_eq("records before the reset", peer_records.size(), 1);
    peer_until(T_SYNC);
    peer_until(T_FUP);
    epochs_before = peer_epochs;
    kept = epochs_before[epochs_before.size()-1];
    foreach (epochs_before[i]) check_eq("epoch before the reset", epochs_before[i], kept);
    peer_epochs.delete();

    // the master restarts alone, the far-end slave still holds sync, follow_up
    // and its delay_req, which reaches the master before its first sync
    master_ref_reset(reset_tod);
    peer_until(T_SIG);
    peer_dreq();
    peer_until(T_DRESP);
    cycles(50);
    foreach (peer_records[i]) begin
      bit t1_before = peer_records[i].t1 < reset_tod;
      bit t4_before = peer_records[i].t4 < reset_tod;
      if (t1_before != t4_before) fail("far-end slave released a record that spans the reset");
    end
    check_eq("records after the reset", peer_records.size(), 1);
    // one step for the reset, one for the link-up after it
    foreach (peer_epochs[i]) check_eq("epoch after the reset", peer_epochs[i], 8'(kept + 2));

    // a step advances the kept epoch, and a second reset advances it again
    tod_step_epoch = tod_step_epoch + 1;
    peer_until(T_SIG);
    check_eq("epoch after a step", peer_tlv_epoch, 8'(kept + 3));
    cycles(20);
    master_ref_reset(reset_tod);
    peer_until(T_SIG);
    check_eq("epoch after a second reset", peer_tlv_epoch, 8'(kept + 5));
    cycles(50);
  endtask

  // accepted ids move half the id space past the last release
  task automatic test_release_wrap();
    int epoch;
    tx_frame_t dreq;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    cfg_dresp_timeout = 600;
    find_master(epoch);
    exchange(16'h0064, epoch);
    cycles(100);
    check_eq("first release", evt_count[1], 1);

    // follow_up in, delay_resp withheld until its timeout
    send_sync(16'h4064);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    send_fup(16'h4064, tod_plus(-(900 << 16)), epoch);
    wait_evt(4, 2000);

    exchange(16'h8064, epoch);
    cycles(100);
    check_eq("exchange of sync 0x8064 released", evt_count[1], 2);
    check_eq("sequence drops", drop_count[D_SEQUENCE], 0);
  endtask

  // a held stamp meets a sync commit that fills its slot again
  task automatic test_stamp_order();
    int epoch;
    tx_frame_t dreq;
    longint commit;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    cfg_announce_timeout = 3000;
    find_master(epoch);
    stamp_hold = 1;
    send_sync(10);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    wait_evt(5, 5000);

    // master found again, the old stamp still held back
    send(M_ANN, 101);
    send_tlv(201, epoch);
    cycles(4);
    fork
      send_sync(11);
      begin
        @(posedge clk iff (rx_valid && rx_eof));
        #1;
        stamp_hold = 0;
      end
    join
    commit = sync_commit_cycle;
    wait_tx(T_DREQ, dreq, 200, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    send_fup(11, tod_plus(-(700 << 16)), epoch);
    send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch);
    cycles(100);
    check_eq("released with its own t3", evt_count[1], 1);
    if (dreq_pick_cycle < commit + 2)
      fail($sformatf("delay_req chosen %0d cycles after the commit, before the held stamp",
                     dreq_pick_cycle - commit));
  endtask

  // a sync that finds another slot outstanding gets no delay_req and ages out
  task automatic test_no_dreq();
    int epoch;
    tx_frame_t dreq;
    int dseq;
    longint commit;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    cfg_fup_timeout = 800;
    find_master(epoch);
    send_sync(30);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
    send_sync(31);
    commit = sync_commit_cycle;
    send_fup(30, tod_plus(-(900 << 16)), epoch);
    send_fup(31, tod_plus(-(800 << 16)), epoch);
    wait_evt(2, 1000);
    check_eq("slot without a delay_req freed at its age", evt_cycle - commit, 800 + 1);
    check_eq("follow_up timeouts", evt_count[3], 0);
    send_dresp(dseq, tod_now(), epoch);
    cycles(100);
    check_eq("outstanding exchange released", evt_count[1], 1);

    // the freed slot takes the next sync without an eviction
    exchange(32, epoch);
    cycles(100);
    check_eq("next exchange released", evt_count[1], 2);
    check_eq("discards", evt_count[2], 1);
  endtask

  // a wanted delay_req waits while the local frequency is not steady, then goes
  task automatic test_dreq_calm();
    int epoch;
    tx_frame_t dreq;
    int dseq;
    longint rise;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    @(negedge clk);
    dmtd_calm = 0;
    send_sync(40);
    send_fup(40, tod_plus(-(900 << 16)), epoch);
    wait_tx(T_DREQ, dreq, 3000, 1, tx_found);
    if (tx_found) fail("delay_req sent while dmtd_calm_i is low");

    // the slot stays wanted, so a later sync gets no delay_req of its own
    send_sync(41);
    send_fup(41, tod_plus(-(800 << 16)), epoch);
    wait_tx(T_DREQ, dreq, 2000, 1, tx_found);
    if (tx_found) fail("delay_req sent while dmtd_calm_i is low");
    @(negedge clk);
    dmtd_calm = 1;
    rise = cyc;
    wait_tx(T_DREQ, dreq, 100, 0, tx_found);
    if (!tx_found) return;
    if (dreq.cycle < rise) fail("delay_req started before dmtd_calm_i rose");
    void'(decode(ID_PEER, dreq.data));
    dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
    send_dresp(dseq, tod_now(), epoch);
    cycles(100);
    check_eq("exchange of the held delay_req released", evt_count[1], 1);
  endtask

  // 2^-16 ns since the bench's first second, enough for the stamps of one run
  function automatic longint stamp_units(bit [93:0] ts);
    logic signed [47:0] seconds = $signed(ts[93:46] - 48'h0000_6553_F100);
    return longint'(seconds) * 64'd65536000000000 + longint'(ts[45:16]) * 65536 +
        longint'(ts[15:0]);
  endfunction

  longint rec_t2_t3;

  // a wanted delay_req held past the wait limit loses its slot, and the record
  // released after calm returns keeps t2 and t3 within four beats
  task automatic test_dreq_wait();
    int epoch;
    tx_frame_t dreq;
    int dseq;
    longint first_commit;
    longint wait_cycles = longint'(vpm_asm_wait_cycles(LOG2));
    longint bound = vpm_asm_t2_t3_bound(LOG2);
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    @(negedge clk);
    dmtd_calm = 0;
    send_sync(60);
    first_commit = sync_commit_cycle;
    send_fup(60, tod_plus(-(900 << 16)), epoch);
    cycles(int'(wait_cycles / 3));

    // a later sync gets no delay_req while the first one is held
    send_sync(61);
    send_fup(61, tod_plus(-(800 << 16)), epoch);
    wait_evt(10, int'(wait_cycles));
    check_eq("delay_req wait cycle", evt_cycle - first_commit, wait_cycles + 1);
    check_eq("discards at the wait limit", evt_count[2], 1);
    check_eq("follow_up timeouts", evt_count[3], 0);
    wait_tx(T_DREQ, dreq, 10, 1, tx_found);
    if (tx_found) fail("delay_req sent while dmtd_calm_i is low");

    // the next sync wants its own delay_req, which leaves once calm returns
    cycles(100);
    send_sync(62);
    send_fup(62, tod_plus(-(700 << 16)), epoch);
    cycles(int'(wait_cycles / 2));
    wait_tx(T_DREQ, dreq, 10, 1, tx_found);
    if (tx_found) fail("delay_req sent while dmtd_calm_i is low");
    @(negedge clk);
    dmtd_calm = 1;
    wait_tx(T_DREQ, dreq, 100, 0, tx_found);
    if (!tx_found) return;
    void'(decode(ID_PEER, dreq.data));
    dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));
    send_dresp(dseq, tod_now(), epoch);
    cycles(100);
    check_eq("exchange of sync 62 released", evt_count[1], 1);
    check_eq("released seq", rec_seq, 62);
    if (rec_t2_t3 < 0 || rec_t2_t3 > bound)
      fail($sformatf("t3 - t2 of the record is %0d units, bound %0d", rec_t2_t3, bound));
    $display("t3 - t2 of the record: %.1f ns, bound %.1f ns, wait limit %0d cycles",
             $itor(rec_t2_t3) / 65536.0, $itor(bound) / 65536.0, wait_cycles);

    // a delay_req is never chosen once the wait limit is reached, even as calm rises
    @(negedge clk);
    dmtd_calm = 0;
    send_sync(63);
    first_commit = sync_commit_cycle;
    send_fup(63, tod_plus(-(600 << 16)), epoch);
    while (cyc < first_commit + wait_cycles) @(negedge clk);
    dmtd_calm = 1;
    wait_evt(10, 10);
    check_eq("delay_req wait cycle with calm rising", evt_cycle - first_commit, wait_cycles + 1);
    wait_tx(T_DREQ, dreq, 10, 1, tx_found);
    if (tx_found) fail("delay_req chosen at the wait limit");
    check_eq("delay_req wait events", evt_count[10], 2);
  endtask

  // a Sync, its Delay_Req and Delay_Resp, and no Follow_Up
  task automatic exchange_without_t1(int seq, int epoch, output bit [93:0] t4);
    tx_frame_t dreq;
    send_sync(seq);
    wait_tx(T_DREQ, dreq, 20000, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    cycles(10);
    t4 = tod_plus('h0123);
    send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), t4, epoch);
    cycles(100);
  endtask

  // a whole exchange that must be the one released, with its own t1 and t4
  task automatic released_exchange(input logic [15:0] seq, input int epoch, input int t1_back_ns,
                                   input int dreq_wait, input bit [93:0] stale_t4,
                                   input string stale_what);
    tx_frame_t dreq;
    bit [93:0] t1;
    bit [93:0] t4;
    send_sync(seq);
    wait_tx(T_DREQ, dreq, dreq_wait, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    t1 = tod_plus(-(t1_back_ns << 16));
    send_fup(seq, t1, epoch);
    cycles(10);
    t4 = tod_plus('h0456);
    send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), t4, epoch);
    cycles(100);
    check_eq("released", evt_count[1], 1);
    check_eq("record seq", rec_seq, seq);
    if (rec_t1[93:16] != t1[93:16] || rec_t4[93:16] != t4[93:16])
      fail($sformatf("record t1 %h t4 %h, the exchange sent %h and %h", rec_t1, rec_t4, t1, t4));
    if (rec_t4[93:16] == stale_t4[93:16]) fail({"record completed with the t4 of ", stale_what});
  endtask

  // Follow_Up timeout off: a slot with t4 and no t1 must be gone before its
  // Sync id comes round, or the Follow_Up of the new Sync completes it
  task automatic test_fup_off_wrap();
    int epoch;
    bit [93:0] stale_t4;
    bit [93:0] unused_t4;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    cfg_fup_timeout = 0;
    find_master(epoch);

    // slot 0 and then slot 1 left with t4 and no t1
    exchange_without_t1(16'hFFE0, epoch, unused_t4);
    exchange_without_t1(16'hFFF0, epoch, stale_t4);
    check_eq("discards with both slots held", evt_count[2], 0);

    // ids cross the wrap in two steps just short of half the id space, each
    // exchange lost to a coarse t4, which frees only its own slot
    exchange(16'h7FE0, epoch, 0, 1);
    cycles(100);
    check_eq("older slot and coarse exchange discarded", evt_count[2], 2);
    exchange(16'hFFD0, epoch, 0, 1);
    cycles(100);
    check_eq("slot of Sync 0xFFF0 discarded by Sync 0xFFD0", evt_count[2], 4);
    check_eq("coarse discards", evt_count[7], 2);

    // Sync 0xFFF0 again, with its own exchange
    released_exchange(16'hFFF0, epoch, 900, 20000, stale_t4, "the old exchange");
    check_eq("discards", evt_count[2], 4);
    check_eq("model discards", model_discard_steps, 4);
    check_eq("sequence drops", drop_count[D_SEQUENCE], 0);
    check_eq("duplicate drops", drop_count[D_DUPLICATE], 0);
  endtask

  // ref reset with the role left enabled
  task automatic reset_enabled();
    cycles(100);
    model_on = 0;
    reset_dut();
    results_due.delete();
    commit_due.delete();
    commit_cycle.delete();
    rec_expected.delete();
    vpm_asm_init(ID_DUT, cfg_clock_id, cfg_port_num);
    model_on = 1;
    cycles(2);
    if (!cfg_enable || master_valid || tlv_valid) fail("reset did not restart the slave");
  endtask

  // the first sync after a reset is taken whatever its sequenceId
  task automatic test_sync_after_reset();
    int epoch;
    int first_seq[3] = '{16'h0000, 16'hFFFF, 16'h8000};
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    exchange(16'h0005, epoch);
    cycles(100);
    check_eq("released before the reset", evt_count[1], 1);

    foreach (first_seq[i]) begin
      reset_enabled();
      find_master(epoch);
      exchange(first_seq[i], epoch);
      cycles(100);
      check_eq($sformatf("released after reset %0d", i), evt_count[1], i + 2);
    end
    check_eq("duplicate drops", drop_count[D_DUPLICATE], 0);
    check_eq("sequence drops", drop_count[D_SEQUENCE], 0);
  endtask

  // far-end message with a chosen nanoseconds field
  task automatic send_timestamped(int msg_type, int seq, bit [93:0] stamp, longint ns, int epoch);
    begin_msg(msg_type, seq);
    vpm_msg_set(ID_GEN, VPM_TS_SEC, stamp[93:46]);
    vpm_msg_set(ID_GEN, VPM_TS_NS, ns);
    case (msg_type)
      M_SYNC: vpm_msg_set(ID_GEN, VPM_CORRECTION, 64'd77);
      M_FUP: begin
        vpm_msg_set(ID_GEN, VPM_CORRECTION, stamp[15:0]);
        vpm_msg_set(ID_GEN, VPM_TYPE_SPECIFIC, epoch << 24);
      end
      M_DRESP: begin
        vpm_msg_set(ID_GEN, VPM_CORRECTION, -longint'(stamp[15:0]));
        vpm_msg_set(ID_GEN, VPM_TYPE_SPECIFIC, epoch << 24);
        vpm_msg_set(ID_GEN, VPM_TARGET_CLOCK_ID, cfg_clock_id);
        vpm_msg_set(ID_GEN, VPM_TARGET_PORT, cfg_port_num);
      end
      default: ;
    endcase
    send_built();
  endtask

  task automatic test_timestamp_range();
    int epoch;
    int accepted;
    int malformed = 0;
    int dseq;
    tx_frame_t t;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    find_master(epoch);
    accepted = evt_count[0];

    // sync
    send_timestamped(M_SYNC, 40, tod_now(), 1_000_000_000, epoch);
    send_timestamped(M_SYNC, 41, tod_now(), 32'hFFFF_FFFF, epoch);
    send_timestamped(M_SYNC, 42, tod_now(), 999_999_999, epoch);
    malformed += 2;
    wait_tx(T_DREQ, t, 500, 0, tx_found);
    void'(decode(ID_PEER, t.data));
    dseq = int'(vpm_msg_get(ID_PEER, VPM_SEQ));

    // follow_up
    send_timestamped(M_FUP, 42, tod_plus(-(900 << 16)), 1_000_000_000, epoch);
    send_timestamped(M_FUP, 42, tod_plus(-(900 << 16)), 999_999_999, epoch);
    malformed++;

    // delay_resp
    send_timestamped(M_DRESP, dseq, tod_now(), 1_000_000_000, epoch);
    send_timestamped(M_DRESP, dseq, tod_now(), 999_999_999, epoch);
    malformed++;
    cycles(100);
    check_eq("slave accepts", evt_count[0] - accepted, 3);
    check_eq("exchange with 999999999 ns released", evt_count[1], 1);

    // delay_req in the master role
    if (MASTER_EN != 0) begin
      enable_role(1);
      accepted = evt_count[0];
      send_timestamped(M_DREQ, 60, tod_now(), 1_000_000_000, epoch);
      send_timestamped(M_DREQ, 61, tod_now(), 999_999_999, epoch);
      malformed++;
      wait_tx(T_DRESP, t, 500, 0, tx_found);
      void'(decode(ID_PEER, t.data));
      check_eq("delay_resp answers the good delay_req", vpm_msg_get(ID_PEER, VPM_SEQ), 61);
      cycles(20);
      check_eq("master accepts", evt_count[0] - accepted, 1);
    end

    for (int i = 0; i < 15; i++)
      check_eq($sformatf("drop reason %0d count", i), drop_count[i],
               (i == D_MALFORMED) ? malformed : 0);
  endtask

  // frames at the edges of the receive rules: a PTP header cut short, a
  // Signaling message whose messageLength ends inside a TLV header, a
  // calibration TLV with a lengthField other than 22, and frames longer than
  // the 4094 octets at which the word count saturates
  task automatic test_rx_limits();
    byte f[];
    byte g[];
    int len;
    enable_role(0);
    find_master(8'(tod_step_epoch + 1));

    build(M_SYNC, 30, f, len);
    g = new[40];
    foreach (g[i]) g[i] = f[i];
    drive_frame(g, 40);

    begin_msg(M_SIG, 31);
    encode(f, len);
    f[16] = 8'd0;
    f[17] = 8'd46;
    drive_frame(f, len);

    begin_msg(M_SIG, 32);
    encode(f, len);
    f[14+44+2] = 8'd0;
    f[14+44+3] = 8'd20;
    drive_frame(f, len);

    // padding is ignored, so the long Announce is accepted
    build(M_ANN, 33, f, len);
    g = new[4200];
    foreach (f[i]) g[i] = f[i];
    drive_frame(g, 4200);
    build(M_SYNC, 34, f, len);
    g = new[4301];
    foreach (f[i]) g[i] = f[i];
    drive_frame(g, 4301, D_GIANT + 1);

    // a foreign TLV of 40 octets is skipped before the calibration TLV
    begin_msg(M_SIG, 35);
    vpm_msg_set(ID_GEN, VPM_TLV_EPOCH, 8'h3C);
    vpm_msg_set(ID_GEN, VPM_TLV_SLIDE, 5'd21);
    vpm_msg_set(ID_GEN, VPM_TLV_TRIM, 77);
    encode(f, len);
    g = new[len + 44];
    for (int i = 0; i < 58; i++) g[i] = f[i];
    g[58] = 8'h80;
    g[59] = 8'h00;
    g[60] = 8'd0;
    g[61] = 8'd40;
    for (int i = 62; i < 102; i++) g[i] = byte'($urandom);
    for (int i = 58; i < len; i++) g[i+44] = f[i];
    g[16] = 8'(((len + 44 - 14) >> 8) & 8'hFF);
    g[17] = 8'((len + 44 - 14) & 8'hFF);
    drive_frame(g, len + 44);

    // a messageType no role receives
    build(M_SYNC, 36, f, len);
    f[14] = (f[14] & 8'hF0) | 8'h2;
    drive_frame(f, len);
    cycles(50);

    check_eq("malformed drops", drop_count[D_MALFORMED], 3);
    check_eq("giant drops", drop_count[D_GIANT], 1);
    check_eq("type drops", drop_count[D_TYPE], 1);
    check_eq("accepted frames", evt_count[0], 4);
    check_eq("tlv epoch", peer_epoch, 8'h3C);
    check_eq("tlv slide", peer_slide, 21);
    check_eq("tlv trim", peer_trim, 77);

    // a Delay_Req whose stamp carries another step epoch, in the master role
    if (MASTER_EN != 0) begin
      enable_role(1);
      send(M_DREQ, 40, TS_EARLY, 2, 0, 8'(tod_step_epoch - 1));
      send(M_DREQ, 41, TS_EARLY, 2, 0, -1, 8'(link_epoch + 1));
      cycles(50);
      check_eq("epoch drops", drop_count[D_EPOCH], 2);
    end
  endtask

  // vp_cal holds rec_ready low over three exchanges: the first record waits
  // in the output, and the next two complete both slots before any release
  task automatic test_rec_stall();
    int epoch;
    enable_role(0);
    epoch = 8'(tod_step_epoch + 2);
    find_master(epoch);
    @(negedge clk);
    rec_ready = 0;
    for (int seq = 50; seq < 53; seq++) begin
      exchange(seq, epoch);
      cycles(60);
    end
    if (records_seen != 0) fail("record taken while rec_ready was low");
    @(negedge clk);
    rec_ready = 1;
    cycles(100);
    check_eq("records after the stall", records_seen, 3);
    check_eq("released", evt_count[1], 3);
  endtask

  // Follow_Up timeout off: the slot of Sync 0 keeps t4 and no t1 while Syncs 1
  // to 0x8000 go by, each exchange lost to a coarse t4, which frees only its
  // own slot. Sync 0x8000 is the first that is not newer than 0 and must
  // discard it, or the Follow_Up of the next Sync 0 matches both slots.
  task automatic test_held_slot_wrap();
    int epoch;
    tx_frame_t dreq;
    bit [93:0] stale_t4;
    int dut_before;
    int model_before;
    int want;
    enable_role(0);
    epoch = 8'(tod_step_epoch + link_epoch);
    cfg_fup_timeout = 0;
    cfg_dresp_timeout = 0;
    find_master(epoch);

    // Sync 0xFFFF fills slot 0 and waits for its Follow_Up, so that Sync 0
    // is held in slot 1
    send_sync(16'hFFFF);
    wait_tx(T_DREQ, dreq, 200, 0, tx_found);
    void'(decode(ID_PEER, dreq.data));
    send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch, 1);
    exchange_without_t1(16'h0000, epoch, stale_t4);
    send_fup(16'hFFFF, tod_plus(-(900 << 16)), epoch);
    cycles(4);
    check_eq("discards with the slot of Sync 0 held", evt_count[2], 1);

    for (int seq = 1; seq <= 16'h8000; seq++) begin
      // the sync commit, checked once its follow_up is in
      dut_before = evt_count[2];
      model_before = model_discard_steps;
      want = (seq == 16'h8000) ? 1 : 0;
      send_sync(seq);
      send_fup(seq, tod_plus(-(900 << 16)), epoch);
      if (evt_count[2] - dut_before != want || model_discard_steps - model_before != want)
        fail($sformatf("Sync 0x%04h: %0d discards, model %0d, want %0d", seq,
                       evt_count[2] - dut_before, model_discard_steps - model_before, want));

      // the coarse delay_resp frees the slot of this sync alone
      dut_before = evt_count[2];
      model_before = model_discard_steps;
      wait_tx(T_DREQ, dreq, 200, 0, tx_found);
      if (!tx_found) return;
      void'(decode(ID_PEER, dreq.data));
      send_dresp(int'(vpm_msg_get(ID_PEER, VPM_SEQ)), tod_now(), epoch, 1);
      cycles(4);
      if (evt_count[2] - dut_before != 1 || model_discard_steps - model_before != 1)
        fail($sformatf("exchange of Sync 0x%04h: %0d discards, model %0d, want 1", seq,
                       evt_count[2] - dut_before, model_discard_steps - model_before));
    end
    check_eq("discards up to Sync 0x8000", evt_count[2], 16'h8002);

    // Sync 0xFFFF is newer than 0x8000, and Sync 0 comes round again
    exchange(16'hFFFF, epoch, 0, 1);
    cycles(100);
    released_exchange(16'h0000, epoch, 800, 200, stale_t4, "the first Sync 0");
    check_eq("discards", evt_count[2], 16'h8003);
    check_eq("model discards", model_discard_steps, 16'h8003);
    check_eq("coarse discards", evt_count[7], 16'h8002);
    check_eq("sequence drops", drop_count[D_SEQUENCE], 0);
    check_eq("duplicate drops", drop_count[D_DUPLICATE], 0);
    $display("held_slot_wrap: %0d discards (model %0d), %0d coarse, %0d released (model %0d)",
             evt_count[2], model_discard_steps, evt_count[7], evt_count[1], model_released);
  endtask

  // ------------------------------------------------------------------
  // configuration of a message taken in the cycle it is chosen

  typedef struct {
    logic        enable;
    logic [4:0]  starts;
    logic [47:0] mac;
    logic [63:0] clock_id;
    logic [15:0] port;
    logic [7:0]  domain;
    logic [7:0]  log_sync;
    logic [7:0]  log_announce;
    logic [7:0]  log_delay;
    logic [7:0]  log_signal;
    logic [31:0] quality;
    logic [31:0] quality2;
    logic [23:0] tlv_org;
    logic [23:0] tlv_sub;
    logic [31:0] dtx;
    logic [31:0] drx;
    logic [31:0] trim;
  } cfg_set_t;

  // bits of cfg_set_t.starts
  localparam int S_ANN = 0, S_SIG = 1, S_SYNC = 2, S_DREQ = 3, S_FUP = 4;

  function automatic cfg_set_t cfg_now();
    cfg_set_t c;
    c.enable = cfg_enable;
    c.starts = {dut.fu_start, dut.dreq_start, dut.sync_start, dut.sig_start, dut.ann_start};
    c.mac = cfg_mac_addr;
    c.clock_id = cfg_clock_id;
    c.port = cfg_port_num;
    c.domain = cfg_domain;
    c.log_sync = cfg_log_sync;
    c.log_announce = cfg_log_announce;
    c.log_delay = cfg_log_delay;
    c.log_signal = cfg_log_signal;
    c.quality = cfg_quality;
    c.quality2 = cfg_quality2;
    c.tlv_org = cfg_tlv_org;
    c.tlv_sub = cfg_tlv_subtype;
    c.dtx = cfg_dtx;
    c.drx = cfg_drx;
    c.trim = cfg_trim;
    return c;
  endfunction

  task automatic cfg_apply(cfg_set_t c);
    cfg_mac_addr = c.mac;
    cfg_clock_id = c.clock_id;
    cfg_port_num = c.port;
    cfg_domain = c.domain;
    cfg_log_sync = c.log_sync;
    cfg_log_announce = c.log_announce;
    cfg_log_delay = c.log_delay;
    cfg_log_signal = c.log_signal;
    cfg_quality = c.quality;
    cfg_quality2 = c.quality2;
    cfg_tlv_org = c.tlv_org;
    cfg_tlv_subtype = c.tlv_sub;
    cfg_dtx = c.dtx;
    cfg_drx = c.drx;
    cfg_trim = c.trim;
  endtask

  // every octet changed: the identity and log intervals, and with all set
  // the quality words, TLV ids and delays too
  function automatic cfg_set_t cfg_flip(cfg_set_t c, bit all);
    cfg_set_t n = c;
    n.mac = c.mac ^ {6{8'h5A}};
    n.clock_id = c.clock_id ^ {8{8'h5A}};
    n.port = c.port ^ {2{8'h5A}};
    n.domain = c.domain ^ 8'h5A;
    n.log_sync = c.log_sync ^ 8'h5A;
    n.log_announce = c.log_announce ^ 8'h5A;
    n.log_delay = c.log_delay ^ 8'h5A;
    n.log_signal = c.log_signal ^ 8'h5A;
    if (all) begin
      n.quality = c.quality ^ {4{8'h5A}};
      n.quality2 = c.quality2 ^ {4{8'h5A}};
      n.tlv_org = c.tlv_org ^ {3{8'h5A}};
      n.tlv_sub = c.tlv_sub ^ {3{8'h5A}};
      n.dtx = c.dtx ^ {4{8'h5A}};
      n.drx = c.drx ^ {4{8'h5A}};
      n.trim = c.trim ^ {4{8'h5A}};
    end
    return n;
  endfunction

  // inputs of the cycle before each accepted sof word, the pick cycle while
  // tx_ready stays high
  cfg_set_t cfg_before;
  cfg_set_t cfg_at_pick[longint];

  always @(posedge clk) begin
    if (rst_n && tx_valid && tx_ready && tx_sof) cfg_at_pick[cyc] = cfg_before;
    cfg_before = cfg_now();
  end

  function automatic logic [63:0] octets_be(byte data[], int first, int count);
    logic [63:0] value = '0;
    for (int i = 0; i < count; i++) value = {value[55:0], data[first+i]};
    return value;
  endfunction

  task automatic fail_capped(string msg);
    if (errors < 40) fail(msg);
    else errors++;
  endtask

  task automatic check_whole(string what, tx_frame_t t, logic [63:0] got, logic [63:0] old_value,
                             logic [63:0] new_value, logic [63:0] at_pick);
    if (got != old_value && got != new_value)
      fail_capped($sformatf("%s of tag %0d, sof at %0d: 0x%0h is neither the old 0x%0h nor the new 0x%0h",
                            what, t.tag, t.cycle, got, old_value, new_value));
    else if (got != at_pick)
      fail_capped($sformatf("%s of tag %0d, sof at %0d: 0x%0h, but 0x%0h in its pick cycle", what,
                            t.tag, t.cycle, got, at_pick));
  endtask

  // every configuration field of a sent frame against the inputs of its pick
  // cycle, at the offsets of Protocol engine, Frames sent
  task automatic check_frame_config(tx_frame_t t, cfg_set_t old_cfg, cfg_set_t new_cfg);
    cfg_set_t p;
    int len;
    int start;
    if (!cfg_at_pick.exists(t.cycle)) begin
      fail($sformatf("no pick cycle recorded for the frame with sof at %0d", t.cycle));
      return;
    end
    p = cfg_at_pick[t.cycle];
    case (t.tag)
      T_SYNC: begin
        len   = 44;
        start = S_SYNC;
      end
      T_DREQ: begin
        len   = 44;
        start = S_DREQ;
      end
      T_FUP: begin
        len   = 44;
        start = S_FUP;
      end
      T_DRESP: begin
        len   = 54;
        start = -1;
      end
      T_ANN: begin
        len   = 64;
        start = S_ANN;
      end
      default: begin
        len   = 70;
        start = S_SIG;
      end
    endcase
    if (t.data.size() != 14 + len) begin
      fail($sformatf("tag %0d frame length %0d", t.tag, t.data.size()));
      return;
    end
    if (!p.enable) fail_capped($sformatf("tag %0d chosen at %0d while disabled", t.tag, t.cycle - 1));
    if (p.starts != ((start < 0) ? 5'd0 : 5'(1 << start)))
      fail_capped($sformatf("tag %0d: start outputs %b in the cycle before its sof", t.tag, p.starts));

    check_whole("source MAC", t, octets_be(t.data, 6, 6), old_cfg.mac, new_cfg.mac, p.mac);
    check_whole("domainNumber", t, octets_be(t.data, 18, 1), old_cfg.domain, new_cfg.domain,
                p.domain);
    check_whole("clockIdentity", t, octets_be(t.data, 34, 8), old_cfg.clock_id, new_cfg.clock_id,
                p.clock_id);
    check_whole("portNumber", t, octets_be(t.data, 42, 2), old_cfg.port, new_cfg.port, p.port);
    case (t.tag)
      T_SYNC, T_FUP:
      check_whole("logMessageInterval", t, octets_be(t.data, 47, 1), old_cfg.log_sync,
                  new_cfg.log_sync, p.log_sync);
      T_DREQ: check_eq("Delay_Req logMessageInterval", octets_be(t.data, 47, 1), 8'h7F);
      T_DRESP:
      check_whole("logMessageInterval", t, octets_be(t.data, 47, 1), old_cfg.log_delay,
                  new_cfg.log_delay, p.log_delay);
      T_ANN:
      check_whole("logMessageInterval", t, octets_be(t.data, 47, 1), old_cfg.log_announce,
                  new_cfg.log_announce, p.log_announce);
      default:
      check_whole("logMessageInterval", t, octets_be(t.data, 47, 1), old_cfg.log_signal,
                  new_cfg.log_signal, p.log_signal);
    endcase

    if (t.tag == T_ANN) begin
      check_whole("quality", t, {t.data[66], t.data[61], t.data[63], t.data[62]}, old_cfg.quality,
                  new_cfg.quality, p.quality);
      check_whole("quality2", t, {t.data[59], t.data[77], t.data[64], t.data[65]},
                  old_cfg.quality2, new_cfg.quality2, p.quality2);
      check_whole("grandmasterIdentity", t, octets_be(t.data, 67, 8), old_cfg.clock_id,
                  new_cfg.clock_id, p.clock_id);
      check_eq("Announce octets 58, 60, 75 and 76", {t.data[58], t.data[60], t.data[75], t.data[76]},
               0);
    end
    if (t.tag == T_SIG) begin
      check_eq("tlvType and lengthField", octets_be(t.data, 58, 4), 64'h0003_0016);
      check_whole("organizationId", t, octets_be(t.data, 62, 3), old_cfg.tlv_org, new_cfg.tlv_org,
                  p.tlv_org);
      check_whole("organizationSubType", t, octets_be(t.data, 65, 3), old_cfg.tlv_sub,
                  new_cfg.tlv_sub, p.tlv_sub);
      check_whole("transmit delay", t, octets_be(t.data, 72, 4), old_cfg.dtx, new_cfg.dtx, p.dtx);
      check_whole("receive delay", t, octets_be(t.data, 76, 4), old_cfg.drx, new_cfg.drx, p.drx);
      check_whole("frequency trim", t, octets_be(t.data, 80, 4), old_cfg.trim, new_cfg.trim,
                  p.trim);
    end

    // the far end takes it with the domain and TLV ids of the pick cycle
    vpm_codec_config(ID_PEER, peer_mac, p.domain, 1, !dut_is_master(), peer_clock_id, peer_port,
                     p.tlv_org, p.tlv_sub);
    begin
      int verdict = decode(ID_PEER, t.data);
      if (verdict != ACCEPT)
        fail_capped($sformatf("tag %0d, sof at %0d: the far end drops it with reason %0d", t.tag,
                              t.cycle, verdict));
    end
  endtask

  // frames of a trial, each checked against the inputs of its pick cycle,
  // with cycles counted from the trial's base
  task automatic collect_sent(cfg_set_t first, cfg_set_t next, longint base,
                              ref tx_frame_t sent[$]);
    sent.delete();
    while (tx_done.size() > 0) begin
      tx_frame_t t = tx_done.pop_front();
      check_frame_config(t, first, next);
      t.cycle = t.cycle - base;
      sent.push_back(t);
    end
  endtask

  // The master run of one trial. With the enable high and the link down two
  // Delay_Req are queued, then from the link-up cycle (cycle 0) come
  // Signaling, both Delay_Resp, Sync, Follow_Up and Announce. In cycle
  // `change` the inputs become `next`, and with `drop` the enable falls in
  // that same cycle and rises again in cycle 217. Returns the frames sent
  // with their sof cycles counted from cycle 0.
  localparam int TRIAL_CYCLES = 217;
  localparam logic [15:0] TRIAL_DREQ_SEQ = 16'h2340;

  task automatic master_trial(int change, cfg_set_t first, cfg_set_t next, bit drop,
                              ref tx_frame_t sent[$]);
    longint base;
    bit [93:0] t4[2];
    bit [93:0] t1;
    logic [15:0] sync_seq;
    bit [7:0] epoch = 8'(tod_step_epoch + link_epoch);
    @(negedge clk);
    cfg_enable = 0;
    link_up = 0;
    cfg_apply(first);
    cfg_sync_interval = 150;
    cfg_announce_interval = 200;
    cfg_signal_interval = 0;
    cycles(8);
    tx_done.delete();
    cfg_at_pick.delete();
    enable_role(1);
    for (int i = 0; i < 2; i++) begin
      begin_msg(M_DREQ, TRIAL_DREQ_SEQ + i);
      vpm_msg_set(ID_GEN, VPM_CORRECTION, 1000 * (i + 1));
      send_built(TS_EARLY, 2, i[0]);
      t4[i] = last_rx_stamp;
    end
    cycles(1);
    base = cyc + 3;
    for (int n = -3; n < TRIAL_CYCLES; n++) begin
      if (n == 0) link_up = 1;
      if (n == change) begin
        cfg_apply(next);
        if (drop) cfg_enable = 0;
      end
      @(negedge clk);
    end
    if (tx_open) fail("frame still open at the end of a trial");
    if (drop) begin
      cfg_enable = 1;
      cycles(50);
    end
    cfg_enable = 0;
    cycles(10);

    collect_sent(first, next, base, sent);

    // queued fields: both Delay_Resp, and the Follow_Up of the Sync
    begin
      int resp = 0;
      foreach (sent[i]) begin
        tx_frame_t t = sent[i];
        if (t.tag == T_DRESP && resp < 2) begin
          check_eq("Delay_Resp sequenceId", octets_be(t.data, 44, 2), TRIAL_DREQ_SEQ + resp);
          check_eq("Delay_Resp t4 seconds", octets_be(t.data, 48, 6), t4[resp][93:46]);
          check_eq("Delay_Resp t4 nanoseconds", octets_be(t.data, 54, 4), t4[resp][45:16]);
          check_eq("Delay_Resp correctionField", octets_be(t.data, 22, 8),
                   64'(1000 * (resp + 1)) - 64'(t4[resp][15:0]));
          check_eq("Delay_Resp messageTypeSpecific", octets_be(t.data, 30, 4),
                   {epoch, 7'd0, resp[0], 16'd0});
          check_eq("requestingPortIdentity clock", octets_be(t.data, 58, 8), peer_clock_id);
          check_eq("requestingPortIdentity port", octets_be(t.data, 66, 2), peer_port);
          resp++;
        end
        if (t.tag == T_SYNC) begin
          sync_seq = octets_be(t.data, 44, 2);
          t1 = stamp_of_tag[T_SYNC];
        end
        if (t.tag == T_FUP) begin
          check_eq("Follow_Up sequenceId", octets_be(t.data, 44, 2), sync_seq);
          check_eq("Follow_Up t1 seconds", octets_be(t.data, 48, 6), t1[93:46]);
          check_eq("Follow_Up t1 nanoseconds", octets_be(t.data, 54, 4), t1[45:16]);
          check_eq("Follow_Up correctionField", octets_be(t.data, 22, 8), t1[15:0]);
          check_eq("Follow_Up messageTypeSpecific", octets_be(t.data, 30, 4), {epoch, 24'd0});
        end
      end
    end
  endtask

  // The slave run of one trial: the far end master is found and sends a
  // Sync, whose commit is cycle 0. The Delay_Req follows, and in cycle
  // `change` the inputs become `next`, with `drop` also the enable low.
  int trial_sync_seq = 16'h0300;

  task automatic slave_trial(int change, cfg_set_t first, cfg_set_t next, bit drop,
                             ref tx_frame_t sent[$]);
    longint base;
    @(negedge clk);
    cfg_enable = 0;
    link_up = 1;
    cfg_apply(first);
    cycles(8);
    tx_done.delete();
    cfg_at_pick.delete();
    enable_role(0);
    find_master(8'(tod_step_epoch + link_epoch));
    send_sync(trial_sync_seq);
    trial_sync_seq++;
    base = cyc;
    for (int n = 0; n < 40; n++) begin
      if (n == change) begin
        cfg_apply(next);
        if (drop) cfg_enable = 0;
      end
      @(negedge clk);
    end
    if (tx_open) fail("frame still open at the end of a trial");
    cfg_enable = 0;
    cycles(10);
    collect_sent(first, next, base, sent);
  endtask

  function automatic string schedule_text(tx_frame_t sent[$]);
    string text = "";
    foreach (sent[i]) text = {text, $sformatf(" tag %0d at %0d", sent[i].tag, sent[i].cycle)};
    return text;
  endfunction

  // a trial sends the frames of the run without a change, at the same cycles
  task automatic check_schedule(string what, int change, tx_frame_t sent[$], tx_frame_t plan[$],
                                bit drop);
    int want = 0;
    foreach (plan[i]) if (!drop || plan[i].cycle - 1 < change) want++;
    if (sent.size() < want) begin
      fail_capped($sformatf("%s, change at %0d: sent%s, planned%s", what, change,
                            schedule_text(sent), schedule_text(plan)));
      return;
    end
    for (int i = 0; i < want; i++)
      if (sent[i].tag != plan[i].tag || sent[i].cycle != plan[i].cycle)
        fail_capped($sformatf("%s, change at %0d: sent%s, planned%s", what, change,
                              schedule_text(sent), schedule_text(plan)));
    if (sent.size() != want + (drop && plan[0].tag == T_SIG ? 1 : 0))
      fail_capped($sformatf("%s, change at %0d: sent%s, planned%s", what, change,
                            schedule_text(sent), schedule_text(plan)));
  endtask

  // a slave's Delay_Req with the change in every cycle across it
  task automatic slave_sweep(input cfg_set_t old_cfg, input cfg_set_t new_cfg, input bit drop_enable);
    tx_frame_t plan[$];
    tx_frame_t sent[$];
    int last;
    slave_trial(40, old_cfg, new_cfg, 0, plan);
    $display("slave plan:%s", schedule_text(plan));
    if (plan.size() != 1 || plan[0].tag != T_DREQ)
      fail($sformatf("slave plan:%s", schedule_text(plan)));
    last = plan[0].cycle + plan[0].data.size() / 2 + 1;
    for (int change = 0; change <= last && change < 40; change++) begin
      slave_trial(change, old_cfg, new_cfg, drop_enable, sent);
      check_schedule("slave", change, sent, plan, drop_enable);
      if (errors > 100) break;
    end
  endtask

  // a master's frames with the change in every cycle from first to last
  task automatic master_sweep(input int first, input int last, input cfg_set_t old_cfg,
                              input cfg_set_t new_cfg, input bit drop_enable,
                              input tx_frame_t plan[$]);
    tx_frame_t sent[$];
    for (int change = first; change <= last; change++) begin
      master_trial(change, old_cfg, new_cfg, drop_enable, sent);
      check_schedule("master", change, sent, plan, drop_enable);
      if (errors > 100) break;
    end
  endtask

  // every configuration input changes, all octets at once, in every cycle
  // from before the first pick to after the last word of each message type
  task automatic test_cfg_pick();
    cfg_set_t old_cfg = cfg_now();
    cfg_set_t new_cfg = cfg_flip(old_cfg, 1);
    tx_frame_t plan[$];
    int last;
    model_on = 0;

    if (MASTER_EN != 0) begin
      master_trial(TRIAL_CYCLES, old_cfg, new_cfg, 0, plan);
      $display("master plan:%s", schedule_text(plan));
      if (plan.size() != 6 || plan[0].tag != T_SIG || plan[1].tag != T_DRESP ||
          plan[2].tag != T_DRESP || plan[3].tag != T_SYNC || plan[4].tag != T_FUP ||
          plan[5].tag != T_ANN)
        fail($sformatf("master plan:%s", schedule_text(plan)));
      last = plan[$].cycle + plan[$].data.size() / 2 + 1;
      if (last >= TRIAL_CYCLES) fail("master plan runs past the trial");
      master_sweep(-3, last, old_cfg, new_cfg, 0, plan);
    end

    slave_sweep(old_cfg, new_cfg, 0);
    cfg_apply(old_cfg);
    config_codecs();
  endtask

  // the enable falls in every cycle across a Delay_Resp from the second queue
  // entry, a Sync and its Follow_Up, and a slave's Delay_Req, while the
  // identity and log intervals change in that same cycle
  task automatic test_disable_pick();
    cfg_set_t old_cfg = cfg_now();
    cfg_set_t new_cfg = cfg_flip(old_cfg, 0);
    tx_frame_t plan[$];
    int first;
    int last;
    model_on = 0;

    if (MASTER_EN != 0) begin
      master_trial(TRIAL_CYCLES, old_cfg, new_cfg, 0, plan);
      $display("master plan:%s", schedule_text(plan));
      if (plan.size() != 6 || plan[2].tag != T_DRESP || plan[4].tag != T_FUP)
        fail($sformatf("master plan:%s", schedule_text(plan)));
      first = plan[2].cycle - 3;
      last  = plan[4].cycle + plan[4].data.size() / 2 + 1;
      master_sweep(first, last, old_cfg, new_cfg, 1, plan);
    end

    slave_sweep(old_cfg, new_cfg, 1);
    cfg_apply(old_cfg);
    config_codecs();
  endtask

  // ------------------------------------------------------------------

  initial begin
    int watchdog;
    if (!$value$plusargs("test=%s", test_name)) test_name = "codec_master";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    void'($urandom(seed));
    vpm_asm_init(ID_DUT, cfg_clock_id, cfg_port_num);
    config_codecs();
    fork
      begin
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog: %s ran past %0d cycles", test_name, watchdog);
      end
    join_none
    cycles(3);
    rst_n = 1;
    rst_por_n = 1;
    cycles(3);
    case (test_name)
      "codec_master": if (MASTER_EN != 0) test_codec_master();
      "codec_slave": test_codec_slave();
      "drops": test_drops();
      "b2b": test_b2b();
      "master_queue": if (MASTER_EN != 0) test_master_queue();
      "slave_exchange": test_slave_exchange();
      "slave_dup": test_slave_dup();
      "slave_timeouts": test_slave_timeouts();
      "slave_restart": test_slave_restart();
      "slave_coarse": test_slave_coarse();
      "slave_epoch": test_slave_epoch();
      "writers": test_writers();
      "reset": test_reset();
      "random": test_random();
      "epoch_reset": if (MASTER_EN != 0) test_epoch_reset();
      "release_wrap": test_release_wrap();
      "stamp_order": test_stamp_order();
      "no_dreq": test_no_dreq();
      "dreq_calm": test_dreq_calm();
      "dreq_wait": test_dreq_wait();
      "sync_after_reset": test_sync_after_reset();
      "timestamp_range": test_timestamp_range();
      "fup_off_wrap": test_fup_off_wrap();
      "rx_limits": test_rx_limits();
      "rec_stall": test_rec_stall();
      "held_slot_wrap": test_held_slot_wrap();
      "cfg_pick": test_cfg_pick();
      "disable_pick": test_disable_pick();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    cycles(20);
    if (results_due.size() != 0) fail("frames without a result");
    if (rec_expected.size() != 0) fail("records the model released are missing");
    if (!dut_is_master() && model_on && evt_count[1] != model_released)
      fail($sformatf("released %0d, model %0d", evt_count[1], model_released));
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s (seed %0d, %0d frames sent, %0d records)", test_name, seed, tx_frames,
             records_seen);
    $finish;
  end

endmodule
