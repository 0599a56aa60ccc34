`timescale 1ps / 1fs

// message building lives in classes, which verilator keeps out of line
package sn_pkg;

  `include "vp_defs.vh"
  `include "vp_ptp_defs.vh"
  `include "vp_model_dpi.svh"

  import "DPI-C" function int unsigned sn_zlib_crc32(
    input byte data[],
    input int  len
  );

  typedef logic signed [127:0] wide_t;

  localparam int LOG2 = 10;
  localparam int N = 1 << LOG2;
  localparam longint UNITS_PER_NS = 65536;
  localparam longint UNITS_PER_SEC = 64'd1_000_000_000 * 64'd65536;
  localparam longint STEP_UNITS = 64'd1 << (20 - LOG2);

  // model instances
  localparam int ID_DUT = 0;
  localparam int ID_PEER = 1;
  localparam int ID_MON = 2;

  // identities and fixed delays of both ends, in 2^-16 ns
  localparam logic [47:0] SLAVE_MAC = 48'h02_56_50_00_00_01;
  localparam logic [63:0] SLAVE_ID = 64'h0256_50FF_FE00_0001;
  localparam logic [15:0] SLAVE_PORT = 16'd1;
  localparam logic [47:0] MASTER_MAC = 48'h02_56_50_00_00_99;
  localparam logic [63:0] MASTER_ID = 64'h0256_50FF_FE00_0099;
  localparam logic [15:0] MASTER_PORT = 16'd1;
  localparam logic [7:0] DOMAIN = 8'd0;
  localparam logic [23:0] TLV_ORG = 24'h56_50_54;
  localparam logic [23:0] TLV_SUBTYPE = 24'h00_00_01;
  localparam logic [31:0] SLAVE_DTX = 32'd200_000;
  localparam logic [31:0] SLAVE_DRX = 32'd300_000;
  localparam logic [31:0] MASTER_DTX = 32'd150_000;
  localparam logic [31:0] MASTER_DRX = 32'd250_000;
  localparam int MASTER_SLIDE = 3;
  localparam int SLAVE_SLIDE = 7;
  localparam logic [31:0] ALPHA = 32'h0100_0000;
  localparam logic [31:0] MEDIAN = 32'd7;
  localparam logic [31:0] OUTLIER_BOUND = 32'd655_360;

  // plant: 1 us of fiber slave to master, alpha longer the other way
  localparam longint FIBER_SM = 64'd65_536_000;
  localparam longint FIBER_MS = FIBER_SM + (FIBER_SM >>> 8);
  localparam longint UI_TENTHS = 524_288;
  localparam longint DELAY_MS = MASTER_DTX + FIBER_MS + SLAVE_DRX +
      (SLAVE_SLIDE * UI_TENTHS + 5) / 10;
  localparam longint DELAY_SM = SLAVE_DTX + FIBER_SM + MASTER_DRX +
      (MASTER_SLIDE * UI_TENTHS + 5) / 10;

  // injected faults
  localparam int F_NONE = 0;
  localparam int F_FCS = 1;
  localparam int F_RUNT = 2;
  localparam int F_MALFORMED = 3;
  localparam int F_DUPLICATE = 4;
  localparam int F_SEQUENCE = 5;
  localparam int F_KINDS = 6;

  function automatic wide_t ts_units(input logic [93:0] ts);
    return wide_t'(ts[93:46]) * UNITS_PER_SEC + wide_t'(ts[45:16]) * UNITS_PER_NS +
        wide_t'(ts[15:0]);
  endfunction

  // a - b with the seconds taken modulo 2^48, as a signed count
  function automatic wide_t ts_diff(input logic [93:0] a, input logic [93:0] b);
    wide_t range;
    wide_t d;
    range = wide_t'(UNITS_PER_SEC) <<< 48;
    d = (ts_units(a) - ts_units(b)) % range;
    if (d < 0) d += range;
    if (d >= range / 2) d -= range;
    return d;
  endfunction

  function automatic logic [93:0] units_ts(input wide_t count);
    wide_t sec;
    wide_t sub;
    sec = count / UNITS_PER_SEC;
    sub = count % UNITS_PER_SEC;
    if (sub < 0) begin
      sub += UNITS_PER_SEC;
      sec -= 1;
    end
    return {sec[47:0], 30'(sub / UNITS_PER_NS), 16'(sub % UNITS_PER_NS)};
  endfunction

  function automatic wide_t ps_units(input longint t_ps);
    return wide_t'(t_ps) * UNITS_PER_NS / 1000;
  endfunction

  function automatic wide_t wide_abs(input wide_t value);
    return value < 0 ? -value : value;
  endfunction

  class sn_frame;
    byte           octets       [$];
    int            status;
    int            sfd_lane;
    int            er_index;
    int            kind;
    int            msg_type;
    int            seq;
    bit            expect_stamp;
    bit            sent;
    longint        start_ps;
    longint        edge_ps;
    bit            has_ts;
    logic   [93:0] ts;
    bit            coarse;
    logic   [ 7:0] step_epoch;
    logic   [ 7:0] link_epoch;
    wide_t         truth;

    function new();
      status = VP_RXST_GOOD;
      sfd_lane = 1;
      er_index = -1;
      kind = F_NONE;
      msg_type = -1;
      seq = -1;
      expect_stamp = 1'b1;
      sent = 1'b0;
      start_ps = 0;
      has_ts = 1'b0;
    endfunction
  endclass

  class sn_dreq;
    int            seq;
    longint        correction;
    logic   [63:0] clock_id;
    logic   [15:0] port;
    longint        sfd_ps;
    wide_t         t3;
    logic   [93:0] origin;
  endclass

  class sn_record;
    logic   [93:0] t1;
    logic   [93:0] t2;
    logic   [93:0] t3;
    logic   [93:0] t4;
    longint        cf_ms;
    longint        cf_sm;
    int            peer_dtx;
    int            peer_drx;
    int            peer_slide;
    int            seq;
  endclass

  class sn_result;
    bit            valid;
    longint        delay_ms;
    longint        fiber_mm;
    longint        offset_sec;
    longint        offset_sub;
    int            offset_large;
    int            cycle_phase;
    int            setpoint;
    logic   [93:0] t2;
    wide_t         offset_truth;
    longint        delay_truth;
    bit            forged;
  endclass

  // the testbench master: message codec, faults and ideal time
  class sn_master;
    int unsigned        rng_state;
    int                 errors;
    wide_t              master_base;
    int                 sync_seq;
    int                 ann_seq;
    int                 sig_seq;
    int                 epoch;
    int                 fault_permille;
    longint             delay_ms;
    longint             delay_sm;
    longint             t4_glitch;
    int                 trim;
    int                 injected          [F_KINDS];
    longint             cf_sync_max;
    longint             sync_cf[int];
    wide_t              sync_t1_real[int];
    logic        [93:0] sent_t1[int];
    longint             sent_cf_ms[int];
    logic        [93:0] sent_t4[int];
    longint             sent_cf_sm[int];
    sn_frame            tx_q              [      $];

    function new(input int seed, input wide_t base);
      rng_state = 32'h9E37_79B9 ^ (unsigned'(seed) * 32'd7919);
      master_base = base;
      errors = 0;
      sync_seq = 0;
      ann_seq = 0;
      sig_seq = 0;
      epoch = 8'h21;
      fault_permille = 0;
      cf_sync_max = 64'd100 * UNITS_PER_NS;
      delay_ms = DELAY_MS;
      delay_sm = DELAY_SM;
      t4_glitch = 0;
      trim = 0;
      foreach (injected[i]) injected[i] = 0;
    endfunction

    function int unsigned rnd();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction

    function int rnd_range(input int low, input int high);
      return low + int'(rnd() % unsigned'(high - low + 1));
    endfunction

    // the master's time runs at the rate its trim gives, as its calibration TLV says
    function wide_t master_units(input longint t_ps);
      return master_base + ps_units(t_ps) + ps_units(t_ps) * wide_t'(trim) / (wide_t'(1) <<< 20);
    endfunction

    // a new rate from now on, with no jump of the master time
    function void set_trim(input longint now_ps, input int value);
      master_base += ps_units(now_ps) * wide_t'(trim - value) / (wide_t'(1) <<< 20);
      trim = value;
    endfunction

    // frame without fcs, padded to 60 octets unless asked not to
    function sn_frame frame_of(input byte body[$], input bit pad = 1'b1);
      sn_frame     f;
      byte         buffer[2048];
      int unsigned fcs;
      f = new();
      f.octets = body;
      if (pad) while (f.octets.size() < VP_MIN_FRAME - 4) f.octets.push_back(8'h00);
      foreach (f.octets[i]) buffer[i] = f.octets[i];
      fcs = sn_zlib_crc32(buffer, f.octets.size());
      if (fcs != 32'(vpm_crc32(buffer, f.octets.size()))) begin
        errors++;
        $display("%%Error: model crc %08h differs from zlib %08h", vpm_crc32(
                 buffer, f.octets.size()), fcs);
      end
      for (int i = 0; i < 4; i++) f.octets.push_back(byte'(fcs >> (8 * i)));
      f.status = f.octets.size() < VP_MIN_FRAME ? VP_RXST_RUNT :
          (f.octets.size() > VP_MAX_FRAME ? VP_RXST_GIANT : VP_RXST_GOOD);
      return f;
    endfunction

    function void msg_begin(input int msg_type, input int seq);
      vpm_msg_begin(ID_PEER, msg_type);
      vpm_msg_set(ID_PEER, VPM_SEQ, longint'(seq & 16'hFFFF));
    endfunction

    function void msg_bytes(output byte body[$]);
      byte buffer [2048];
      int  length;
      length = vpm_msg_encode(ID_PEER, buffer);
      body.delete();
      for (int i = 0; i < length; i++) body.push_back(buffer[i]);
    endfunction

    function sn_frame clone_frame(input sn_frame f);
      sn_frame copy;
      copy = new();
      copy.octets = f.octets;
      copy.status = f.status;
      copy.sfd_lane = f.sfd_lane;
      copy.er_index = f.er_index;
      copy.msg_type = f.msg_type;
      copy.seq = f.seq;
      return copy;
    endfunction

    function int draw_fault(input int msg_type);
      int kind;
      if (fault_permille == 0 || int'(rnd() % 1000) >= fault_permille) return F_NONE;
      kind = rnd_range(F_FCS, F_SEQUENCE);
      if (msg_type == VP_MSG_ANNOUNCE || msg_type == VP_MSG_SIGNALING)
        kind = rnd_range(F_FCS, F_MALFORMED);
      return kind;
    endfunction

    // malformed in one of the ways of receive check 6
    function void malform(ref byte body[$], input int msg_type);
      int          way;
      int unsigned ns;
      way = rnd_range(0, 2);
      if (msg_type == VP_MSG_SIGNALING && way == 2) way = 3;
      case (way)
        0: begin
          body[VP_ETH_HDR_LEN+VP_HDR_LENGTH]   = 8'h00;
          body[VP_ETH_HDR_LEN+VP_HDR_LENGTH+1] = byte'(vpm_msg_get(ID_PEER, VPM_LENGTH) - 2);
        end
        1: begin
          body[VP_ETH_HDR_LEN+VP_HDR_LENGTH]   = 8'h01;
          body[VP_ETH_HDR_LEN+VP_HDR_LENGTH+1] = 8'h00;
        end
        2: begin
          ns = 32'd1_000_000_000 + rnd() % 32'd3_000_000_000;
          for (int i = 0; i < 4; i++)
          body[VP_ETH_HDR_LEN+VP_BODY_TIMESTAMP+6+i] = byte'(ns >> (24 - 8 * i));
        end
        default: body[VP_ETH_HDR_LEN+VP_BODY_TLV+VP_TLV_LENGTH+1] = 8'd23;
      endcase
    endfunction

    // queues the message built on the master codec, with its fault
    function sn_frame queue_built(input int msg_type, input int seq, input int fault,
                                  input int kind = -1);
      byte     body   [$];
      byte     cut    [$];
      sn_frame f;
      sn_frame copy;
      int      index;
      int      length;
      msg_bytes(body);
      case (fault)
        F_RUNT: begin
          length = rnd_range(16, 55);
          for (int i = 0; i < length; i++) cut.push_back(body[i]);
          f = frame_of(cut, 1'b0);
        end
        F_MALFORMED: begin
          malform(body, msg_type);
          f = frame_of(body);
        end
        F_FCS: begin
          f = frame_of(body);
          index = rnd_range(0, f.octets.size() - 1);
          f.octets[index] ^= byte'(1 << rnd_range(0, 7));
          f.status = VP_RXST_FCS;
        end
        default: f = frame_of(body);
      endcase
      f.kind = kind >= 0 ? kind : (fault == F_DUPLICATE || fault == F_SEQUENCE ? F_NONE : fault);
      f.msg_type = msg_type;
      f.seq = seq;
      f.sfd_lane = int'(rnd() & 1);
      tx_q.push_back(f);
      if (fault == F_DUPLICATE) begin
        copy = clone_frame(f);
        copy.kind = F_DUPLICATE;
        copy.sfd_lane = int'(rnd() & 1);
        tx_q.push_back(copy);
      end
      if (kind < 0) injected[fault]++;
      return f;
    endfunction

    function void send_announce(input longint now_ps, input int fault = F_NONE);
      sn_frame        f;
      logic    [93:0] now;
      now = units_ts(master_units(now_ps));
      msg_begin(VP_MSG_ANNOUNCE, ann_seq);
      vpm_msg_set(ID_PEER, VPM_TS_SEC, longint'(now[93:46]));
      vpm_msg_set(ID_PEER, VPM_TS_NS, longint'(now[45:16]));
      f = queue_built(VP_MSG_ANNOUNCE, ann_seq, fault);
      ann_seq++;
    endfunction

    function void send_signaling(input int fault = F_NONE, input int tlv_epoch = -1);
      sn_frame f;
      msg_begin(VP_MSG_SIGNALING, sig_seq);
      vpm_msg_set(ID_PEER, VPM_TLV_EPOCH, tlv_epoch < 0 ? epoch : tlv_epoch);
      vpm_msg_set(ID_PEER, VPM_TLV_SLIDE, MASTER_SLIDE);
      vpm_msg_set(ID_PEER, VPM_TLV_TX_DELAY, MASTER_DTX);
      vpm_msg_set(ID_PEER, VPM_TLV_RX_DELAY, MASTER_DRX);
      vpm_msg_set(ID_PEER, VPM_TLV_TRIM, longint'(trim));
      f = queue_built(VP_MSG_SIGNALING, sig_seq, fault);
      sig_seq++;
    endfunction

    // a stale message of the same type ahead of the real one
    function void send_stale(input int msg_type, input int seq, input longint now_ps);
      sn_frame        f;
      logic    [93:0] now;
      now = units_ts(master_units(now_ps));
      msg_begin(msg_type, seq);
      vpm_msg_set(ID_PEER, VPM_TS_SEC, longint'(now[93:46]));
      vpm_msg_set(ID_PEER, VPM_TS_NS, longint'(now[45:16]));
      vpm_msg_set(ID_PEER, VPM_TYPE_SPECIFIC, epoch << 24);
      vpm_msg_set(ID_PEER, VPM_TARGET_CLOCK_ID, longint'(SLAVE_ID));
      vpm_msg_set(ID_PEER, VPM_TARGET_PORT, longint'(SLAVE_PORT));
      f = queue_built(msg_type, seq, F_NONE, F_SEQUENCE);
    endfunction

    function sn_frame queue_sync(input int seq, input int fault, input longint cf,
                                 input longint now_ps);
      logic   [93:0] now;
      longint        cf_sync;
      if (fault == F_SEQUENCE) send_stale(VP_MSG_SYNC, seq - rnd_range(1, 50), now_ps);
      cf_sync = cf >= 0 ? cf : longint'(rnd()) % cf_sync_max;
      now = units_ts(master_units(now_ps));
      msg_begin(VP_MSG_SYNC, seq);
      vpm_msg_set(ID_PEER, VPM_TS_SEC, longint'(now[93:46]));
      vpm_msg_set(ID_PEER, VPM_TS_NS, longint'(now[45:16]));
      vpm_msg_set(ID_PEER, VPM_CORRECTION, cf_sync);
      sync_cf[seq&16'hFFFF] = cf_sync;
      return queue_built(VP_MSG_SYNC, seq, fault);
    endfunction

    // t1 is the ideal master time at which the sync left, one fiber delay
    // before it reached the slave
    function void note_sync(input sn_frame f);
      sync_t1_real[f.seq&16'hFFFF] = master_units(f.edge_ps + 8000 * (f.sfd_lane + 1)) - delay_ms;
    endfunction

    // t1 goes out in whole nanoseconds with the rest in the correction, and a
    // t1 shift moves whole units from one to the other
    function void send_fup(input int seq, input longint now_ps, input int fault = F_NONE,
                           input int fup_epoch = -1, input longint t1_shift = 0);
      sn_frame        f;
      wide_t          whole;
      longint         cf_fup;
      logic    [93:0] t1;
      seq &= 16'hFFFF;
      if (fault == F_SEQUENCE) send_stale(VP_MSG_FOLLOW_UP, seq + 1000 + rnd_range(0, 100), now_ps);
      whole = (sync_t1_real[seq] - sync_cf[seq]) / UNITS_PER_NS * UNITS_PER_NS - t1_shift;
      cf_fup = longint'(sync_t1_real[seq] - sync_cf[seq] - whole);
      t1 = units_ts(whole);
      msg_begin(VP_MSG_FOLLOW_UP, seq);
      vpm_msg_set(ID_PEER, VPM_TS_SEC, longint'(t1[93:46]));
      vpm_msg_set(ID_PEER, VPM_TS_NS, longint'(t1[45:16]));
      vpm_msg_set(ID_PEER, VPM_CORRECTION, cf_fup);
      vpm_msg_set(ID_PEER, VPM_TYPE_SPECIFIC, (fup_epoch < 0 ? epoch : fup_epoch) << 24);
      f = queue_built(VP_MSG_FOLLOW_UP, seq, fault);
      if (fault == F_NONE || fault == F_DUPLICATE || fault == F_SEQUENCE) begin
        sent_t1[seq] = t1;
        sent_cf_ms[seq] = sync_cf[seq] + cf_fup;
      end
    endfunction

    // t4 is the ideal master time one fiber delay after the Delay_Req left
    function void send_dresp(input sn_dreq d, input longint now_ps, input int fault = F_NONE,
                             input bit coarse = 1'b0, input int dresp_epoch = -1,
                             input longint t4_shift = 0);
      sn_frame        f;
      wide_t          real_t4;
      wide_t          whole;
      longint         cf;
      logic    [93:0] t4;
      if (fault == F_SEQUENCE) send_stale(VP_MSG_DELAY_RESP, d.seq + 1 + rnd_range(0, 20), now_ps);
      real_t4 = master_units(d.sfd_ps + 16000) + delay_sm + t4_glitch;
      whole = real_t4 / UNITS_PER_NS * UNITS_PER_NS + t4_shift;
      cf = longint'(whole - real_t4) + d.correction;
      t4 = units_ts(whole);
      msg_begin(VP_MSG_DELAY_RESP, d.seq);
      vpm_msg_set(ID_PEER, VPM_TS_SEC, longint'(t4[93:46]));
      vpm_msg_set(ID_PEER, VPM_TS_NS, longint'(t4[45:16]));
      vpm_msg_set(ID_PEER, VPM_CORRECTION, cf);
      vpm_msg_set(ID_PEER, VPM_TYPE_SPECIFIC,
                  ((dresp_epoch < 0 ? epoch : dresp_epoch) << 24) | (int'(coarse) << 16));
      vpm_msg_set(ID_PEER, VPM_TARGET_CLOCK_ID, longint'(d.clock_id));
      vpm_msg_set(ID_PEER, VPM_TARGET_PORT, longint'(d.port));
      f = queue_built(VP_MSG_DELAY_RESP, d.seq, fault);
      if (!coarse && (fault == F_NONE || fault == F_DUPLICATE || fault == F_SEQUENCE)) begin
        sent_t4[d.seq] = t4;
        sent_cf_sm[d.seq] = cf;
      end
    endfunction
  endclass

endpackage
