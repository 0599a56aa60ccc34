module tb_mac;

  import "DPI-C" function int unsigned tb_mac_crc32(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int LOG2 = 14;
  localparam int AVG_W = LOG2 + 4;
  localparam int STAMP_W = AVG_W + 2;
  localparam longint UNITS_NS = 65536;
  localparam longint NS_SEC = 1000000000;
  localparam longint UNITS_SEC = NS_SEC * UNITS_NS;
  localparam longint SEC_BASE = 1234567;
  localparam longint STEP_UNITS = 64'd1 << (20 - LOG2);
  localparam real REF_PERIOD = 16000.0;
  localparam real REF_FIRST_RISE = 8000.0;

  localparam int ST_GOOD = 0;
  localparam int ST_FCS = 1;
  localparam int ST_PHY = 2;
  localparam int ST_RUNT = 3;
  localparam int ST_GIANT = 4;
  localparam int ST_OVERFLOW = 5;

  typedef struct {
    byte unsigned d;
    bit dv;
    bit er;
    int sfd_id;
  } octet_t;

  typedef struct {
    int id;
    byte unsigned data[$];
    int status;
    bit droppable;
    bit overflow_ok;
    bit absent;
  } rx_frame_t;

  typedef struct {
    int id;
    longint truth;
    bit coarse;
    bit check_value;
    bit droppable;
  } rx_stamp_t;

  typedef struct {
    byte unsigned data[$];
    int tag;
    bit abort;
  } tx_frame_t;

  typedef struct {
    longint value;
    int tag;
    longint cycle;
  } tx_stamp_t;

  // run control
  string test_name;
  int seed;
  longint cycle = 0;
  longint max_cycles = 400000;
  int errors = 0;

  // clocks and resets
  logic clk_ref = 1'b0;
  logic clk_rx = 1'b0;
  real rx_period = 16000.0;
  real rx_stretch = 0.0;
  bit rx_stop = 1'b0;
  real rx_last_rise = 0.0;
  logic rst_ref_raw_n = 1'b1;
  logic rst_rx_raw_n = 1'b1;
  logic rst_ref_n;
  logic rst_rx_n;

  always #8000 clk_ref = ~clk_ref;

  // an edge on the reset inputs before the first clock
  initial begin
    #1000;
    rst_ref_raw_n = 1'b0;
    rst_rx_raw_n  = 1'b0;
  end

  initial begin
    #3000;
    forever begin
      if (rx_stop) begin
        #1000;
      end else begin
        clk_rx = 1'b1;
        rx_last_rise = $realtime;
        #(rx_period / 2.0);
        clk_rx = 1'b0;
        #(rx_period / 2.0 + rx_stretch);
        rx_stretch = 0.0;
      end
    end
  end

  vp_rst_sync u_rst_ref (
      .clk_i  (clk_ref),
      .rst_n_i(rst_ref_raw_n),
      .rst_n_o(rst_ref_n)
  );

  vp_rst_sync u_rst_rx (
      .clk_i  (clk_rx),
      .rst_n_i(rst_rx_raw_n),
      .rst_n_o(rst_rx_n)
  );

  // Routing delays in ps from the rx-side flops of the link level count and
  // of the FIFO write ready flag to their ref-side synchronizers
  // (+level_delay0, +level_delay1, +ready_delay). Only the rx_reset_skew test
  // forces the synchronizer inputs to these delayed copies.
  int level_delay[2] = '{0, 0};
  int ready_delay = 0;
  logic [1:0] level_late;
  logic ready_late;

  always @(dut.u_link.level_gray_r[0]) begin
    level_late[0] <= #(level_delay[0]) dut.u_link.level_gray_r[0];
  end

  always @(dut.u_link.level_gray_r[1]) begin
    level_late[1] <= #(level_delay[1]) dut.u_link.level_gray_r[1];
  end

  always @(dut.u_fifo.wr_ready_r) begin
    ready_late <= #(ready_delay) dut.u_fifo.wr_ready_r;
  end

  // time of day model, 2^-16 ns above SEC_BASE seconds
  longint tod_rel = 0;
  longint tod_set_value = 0;
  bit tod_set_pending = 1'b1;
  real anchor_time = 0.0;
  longint anchor_rel = 0;
  logic [7:0] step_epoch = 8'h5A;

  always @(posedge clk_ref) begin
    longint next;
    next = tod_set_pending ? tod_set_value : tod_rel + 16 * UNITS_NS;
    if (tod_set_pending) begin
      tod_set_pending = 1'b0;
      anchor_time = $realtime;
      anchor_rel = next;
    end
    tod_rel <= next;
  end

  wire [47:0] tod_sec = 48'(SEC_BASE + tod_rel / UNITS_SEC);
  wire [29:0] tod_ns = 30'((tod_rel % UNITS_SEC) / UNITS_NS);
  wire [15:0] tod_frac = 16'(tod_rel % UNITS_NS);

  function automatic longint truth_at(real t);
    return anchor_rel + longint'((t - anchor_time) * 65.536);
  endfunction

  function automatic longint stamp_rel(logic [93:0] ts);
    longint sec;
    longint ns;
    sec = longint'(ts[93:46]);
    ns  = longint'(ts[45:16]);
    if (ns >= NS_SEC) begin
      $error("stamp ns field %0d not below 10^9", ns);
      errors++;
    end
    return (sec - SEC_BASE) * UNITS_SEC + ns * UNITS_NS + longint'(ts[15:0]);
  endfunction

  // stamp phase, supplied equal to the truth
  real phase_ps = 11000.0;
  logic [1:0] stamp_sel = '0;
  logic [STAMP_W-1:0] stamp_phase = '0;
  logic stamp_fine = 1'b1;
  bit stamp_epoch_wrong = 1'b0;
  wire [7:0] link_epoch;
  wire [7:0] stamp_epoch = link_epoch + (stamp_epoch_wrong ? 8'd1 : 8'd0);

  // pcs and stream signals
  logic [15:0] pcs_rx_data = '0;
  logic [1:0] pcs_rx_dv = '0;
  logic [1:0] pcs_rx_er = '0;
  logic pcs_rx_sync = 1'b0;
  logic [4:0] pcs_rx_bitslide = 5'd0;
  wire [15:0] pcs_tx_data;
  wire [1:0] pcs_tx_en;
  wire [1:0] pcs_tx_er;
  wire link_up;
  wire [4:0] link_bitslide;
  wire rx_valid;
  wire [15:0] rx_data;
  wire rx_sof;
  wire rx_eof;
  wire rx_last_one;
  wire [2:0] rx_status;
  wire [3:0] rx_fnum;
  wire rx_ts_valid;
  wire [3:0] rx_ts_fnum;
  wire [93:0] rx_ts;
  wire rx_ts_coarse;
  wire [7:0] rx_ts_step_epoch;
  wire [7:0] rx_ts_link_epoch;
  logic tx_valid = 1'b0;
  logic [15:0] tx_data = '0;
  logic tx_sof = 1'b0;
  logic tx_eof = 1'b0;
  logic tx_last_one = 1'b0;
  logic [2:0] tx_tag = '0;
  wire tx_ready;
  wire tx_ts_valid;
  wire [2:0] tx_ts_tag;
  wire [93:0] tx_ts;
  wire [7:0] tx_ts_step_epoch;
  wire [2:0] mac_evt;

  vp_mac #(
      .VP_DMTD_LOG2(LOG2)
  ) dut (
      .clk_ref_i         (clk_ref),
      .rst_ref_n_i       (rst_ref_n),
      .clk_rx_i          (clk_rx),
      .rst_rx_n_i        (rst_rx_n),
      .pcs_rx_data_i     (pcs_rx_data),
      .pcs_rx_dv_i       (pcs_rx_dv),
      .pcs_rx_er_i       (pcs_rx_er),
      .pcs_rx_sync_i     (pcs_rx_sync),
      .pcs_rx_bitslide_i (pcs_rx_bitslide),
      .pcs_tx_data_o     (pcs_tx_data),
      .pcs_tx_en_o       (pcs_tx_en),
      .pcs_tx_er_o       (pcs_tx_er),
      .tod_sec_i         (tod_sec),
      .tod_ns_i          (tod_ns),
      .tod_frac_i        (tod_frac),
      .tod_step_epoch_i  (step_epoch),
      .dmtd_stamp_fine_i (stamp_fine),
      .dmtd_stamp_sel_i  (stamp_sel),
      .dmtd_stamp_phase_i(stamp_phase),
      .dmtd_stamp_epoch_i(stamp_epoch),
      .link_up_o         (link_up),
      .link_epoch_o      (link_epoch),
      .link_bitslide_o   (link_bitslide),
      .rx_valid_o        (rx_valid),
      .rx_data_o         (rx_data),
      .rx_sof_o          (rx_sof),
      .rx_eof_o          (rx_eof),
      .rx_last_one_o     (rx_last_one),
      .rx_status_o       (rx_status),
      .rx_fnum_o         (rx_fnum),
      .rx_ts_valid_o     (rx_ts_valid),
      .rx_ts_fnum_o      (rx_ts_fnum),
      .rx_ts_o           (rx_ts),
      .rx_ts_coarse_o    (rx_ts_coarse),
      .rx_ts_step_epoch_o(rx_ts_step_epoch),
      .rx_ts_link_epoch_o(rx_ts_link_epoch),
      .tx_valid_i        (tx_valid),
      .tx_data_i         (tx_data),
      .tx_sof_i          (tx_sof),
      .tx_eof_i          (tx_eof),
      .tx_last_one_i     (tx_last_one),
      .tx_tag_i          (tx_tag),
      .tx_ready_o        (tx_ready),
      .tx_ts_valid_o     (tx_ts_valid),
      .tx_ts_tag_o       (tx_ts_tag),
      .tx_ts_o           (tx_ts),
      .tx_ts_step_epoch_o(tx_ts_step_epoch),
      .mac_evt_o         (mac_evt)
  );

  // watchdog
  always @(posedge clk_ref) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d ref cycles", cycle);
    end
  end

  // pcs receive driver
  octet_t oq[$];
  rx_frame_t sent_frames[int];
  rx_frame_t exp_frames[$];
  rx_stamp_t exp_stamps[$];
  bit expect_coarse = 1'b0;
  bit check_stamps = 1'b1;
  bit mark_droppable = 1'b0;
  bit mark_absent = 1'b0;
  bit overflow_ok = 1'b0;
  int next_id = 0;
  bit prev_empty = 1'b0;

  function automatic octet_t idle_octet();
    octet_t o;
    o.d = 8'h00;
    o.dv = 1'b0;
    o.er = 1'b0;
    o.sfd_id = -1;
    return o;
  endfunction

  always @(posedge clk_rx) begin
    octet_t o[2];
    for (int k = 0; k < 2; k++) begin
      o[k] = oq.size() > 0 ? oq.pop_front() : idle_octet();
    end
    pcs_rx_data <= {o[1].d, o[0].d};
    pcs_rx_dv   <= {o[1].dv, o[0].dv};
    pcs_rx_er   <= {o[1].er, o[0].er};
    for (int k = 0; k < 2; k++) begin
      if (o[k].sfd_id >= 0 && !sent_frames[o[k].sfd_id].absent) begin
        rx_stamp_t s;
        s.id = o[k].sfd_id;
        s.truth = truth_at($realtime) + longint'(8 * (k + 1)) * UNITS_NS;
        s.coarse = expect_coarse;
        s.check_value = check_stamps;
        s.droppable = sent_frames[o[k].sfd_id].droppable;
        exp_stamps.push_back(s);
      end
    end
  end

  function automatic int expected_status(int n, bit fcs_bad, bit phy);
    if (phy) return ST_PHY;
    if (n < 64) return ST_RUNT;
    if (n > 1522) return ST_GIANT;
    if (fcs_bad) return ST_FCS;
    return ST_GOOD;
  endfunction

  // n octets after the sfd, fcs included
  task automatic queue_frame(int n, int gap, int preamble, bit fcs_bad, int er_at, bit ptp);
    byte unsigned octets[$];
    rx_frame_t f;
    octet_t o;
    int unsigned crc;
    for (int k = 0; k < n - 4; k++) octets.push_back(byte'($urandom));
    if (ptp && n >= 18) begin
      octets[0]  = 8'h01;
      octets[1]  = 8'h1B;
      octets[2]  = 8'h19;
      octets[3]  = 8'h00;
      octets[4]  = 8'h00;
      octets[5]  = 8'h00;
      octets[12] = 8'h88;
      octets[13] = 8'hF7;
    end
    if (n >= 4) begin
      crc = 0;
      foreach (octets[k]) crc = tb_mac_crc32(crc, octets[k]);
      if (fcs_bad) crc = crc ^ (32'd1 << ($urandom % 32));
      for (int k = 0; k < 4; k++) octets.push_back(byte'(crc >> (8 * k)));
    end else begin
      octets.delete();
      for (int k = 0; k < n; k++) octets.push_back(byte'($urandom));
    end

    f.id = next_id++;
    f.status = expected_status(n, fcs_bad, er_at >= -1);
    f.droppable = mark_droppable;
    f.overflow_ok = overflow_ok;
    f.absent = mark_absent;
    f.data.delete();
    if (n > 4) begin
      for (int k = 0; k < n - 4; k++) f.data.push_back(octets[k]);
    end else begin
      f.data.push_back(8'h00);
    end
    sent_frames[f.id] = f;
    if (!f.absent) exp_frames.push_back(f);

    // after an empty frame the minimum gap could put two sfds in adjacent cycles
    if (prev_empty && gap < 3) gap = 3;
    prev_empty = n == 0;
    for (int k = 0; k < gap; k++) oq.push_back(idle_octet());
    for (int k = 0; k < preamble; k++) begin
      o = idle_octet();
      o.d = 8'h55;
      o.dv = 1'b1;
      oq.push_back(o);
    end
    o = idle_octet();
    o.d = 8'hD5;
    o.dv = 1'b1;
    o.er = er_at == -1;
    o.sfd_id = f.id;
    oq.push_back(o);
    foreach (octets[k]) begin
      o = idle_octet();
      o.d = octets[k];
      o.dv = 1'b1;
      o.er = er_at == k;
      oq.push_back(o);
    end
  endtask

  task automatic wait_rx_idle(int extra);
    while (oq.size() > 0) @(posedge clk_ref);
    repeat (extra) @(posedge clk_ref);
  endtask

  // receive stream monitor
  byte unsigned cur[$];
  bit cur_open = 1'b0;
  int frames_checked = 0;
  int overflow_frames = 0;
  int cut_frames = 0;
  int stamps_checked = 0;
  int coarse_checked = 0;
  int exp_ts_fnum = 0;

  function automatic bit is_prefix(byte unsigned head[$], byte unsigned full[$]);
    if (head.size() > full.size()) return 1'b0;
    foreach (head[k]) if (head[k] != full[k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit frame_matches(rx_frame_t f, byte unsigned got[$], int status);
    byte unsigned head[$];
    int tail;
    if (status == f.status && got == f.data) return 1'b1;
    if (f.overflow_ok && status == ST_OVERFLOW) begin
      tail = f.data.size() % 2 == 1 ? 1 : 2;
      if (got.size() < tail) return 1'b0;
      for (int k = 0; k < tail; k++) begin
        if (got[got.size()-tail+k] != f.data[f.data.size()-tail+k]) return 1'b0;
      end
      // an end word written alone leaves no head, and [0:-1] is no empty slice
      if (got.size() > tail) head = got[0:got.size()-tail-1];
      return head.size() % 2 == 0 && head.size() < f.data.size() && is_prefix(head, f.data);
    end
    if (f.droppable && status == ST_PHY && got.size() >= 2) begin
      if (got[got.size()-1] != 8'h00 || got[got.size()-2] != 8'h00) return 1'b0;
      head = got[0:got.size()-3];
      return is_prefix(head, f.data);
    end
    return 1'b0;
  endfunction

  task automatic check_frame(byte unsigned got[$], int status);
    while (exp_frames.size() > 0) begin
      rx_frame_t f;
      f = exp_frames[0];
      if (frame_matches(f, got, status)) begin
        void'(exp_frames.pop_front());
        frames_checked++;
        if (status == ST_OVERFLOW && f.status != ST_OVERFLOW) overflow_frames++;
        if (status == ST_PHY && f.droppable && got != f.data) cut_frames++;
        return;
      end
      if (f.droppable) begin
        void'(exp_frames.pop_front());
        continue;
      end
      $error("rx frame %0d: got %0d octets status %0d, expected %0d octets status %0d", f.id,
             got.size(), status, f.data.size(), f.status);
      errors++;
      void'(exp_frames.pop_front());
      return;
    end
    $error("rx frame received with nothing expected (%0d octets, status %0d)", got.size(), status);
    errors++;
  endtask

  always @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      cur_open = 1'b0;
    end else if (rx_valid) begin
      if (rx_sof) begin
        if (cur_open) begin
          $error("rx start of frame inside an open frame");
          errors++;
        end
        cur.delete();
        cur_open = 1'b1;
      end
      if (!cur_open) begin
        $error("rx word outside a frame");
        errors++;
      end
      cur.push_back(rx_data[7:0]);
      if (!(rx_eof && rx_last_one)) cur.push_back(rx_data[15:8]);
      if (rx_eof) begin
        cur_open = 1'b0;
        check_frame(cur, int'(rx_status));
      end
    end
  end

  // receive timestamp monitor
  always @(posedge clk_ref) begin
    if (!rst_ref_n || !dut.rd_active) begin
      exp_ts_fnum = 0;
    end else if (rx_ts_valid) begin
      longint got;
      longint err;
      bit done;
      got = stamp_rel(rx_ts);
      if (int'(rx_ts_fnum) != exp_ts_fnum % 16) begin
        $error("rx stamp fnum %0d, expected %0d", rx_ts_fnum, exp_ts_fnum % 16);
        errors++;
      end
      exp_ts_fnum++;
      done = 1'b0;
      while (!done && exp_stamps.size() > 0) begin
        rx_stamp_t s;
        bit ok;
        s   = exp_stamps[0];
        err = got - s.truth;
        if (!s.check_value) begin
          ok = 1'b1;
        end else if (s.coarse) begin
          ok = rx_ts_coarse && err > -16 * UNITS_NS && err < 16 * UNITS_NS;
        end else begin
          ok = !rx_ts_coarse && err >= -STEP_UNITS && err <= STEP_UNITS;
        end
        if (ok || !s.droppable) begin
          void'(exp_stamps.pop_front());
          done = 1'b1;
          if (!ok) begin
            $error(
                "rx stamp of frame %0d: error %0d units, coarse %0d (expected %0d), phase %0.3f ps",
                s.id, err, rx_ts_coarse, s.coarse, phase_ps);
            errors++;
          end else if (s.check_value) begin
            if (s.coarse) coarse_checked++;
            else stamps_checked++;
          end
        end else begin
          void'(exp_stamps.pop_front());
        end
      end
      if (!done) begin
        $error("rx stamp with none expected");
        errors++;
      end
      if (rx_ts_step_epoch != step_epoch || rx_ts_link_epoch != link_epoch) begin
        $error("rx stamp epochs %0d %0d", rx_ts_step_epoch, rx_ts_link_epoch);
        errors++;
      end
    end
  end

  // transmit source, as vp_ptp drives it
  tx_frame_t tx_expected[$];
  tx_stamp_t tx_stamps[$];
  int tx_checked = 0;
  int tx_aborts_checked = 0;
  int tx_stamps_checked = 0;

  task automatic tx_drive_word(byte unsigned data[$], int index, int tag);
    int nwords;
    nwords      = (data.size() + 1) / 2;
    tx_valid    = 1'b1;
    tx_sof      = index == 0;
    tx_eof      = index == nwords - 1;
    tx_last_one = index == nwords - 1 && data.size() % 2 == 1;
    tx_tag      = 3'(tag);
    tx_data     = {2 * index + 1 < data.size() ? data[2*index+1] : 8'h00, data[2*index]};
  endtask

  // stimulus changes on the falling edge; the first word is seen at the
  // next rising edge
  task automatic tx_send(byte unsigned data[$], int tag, int abort_word);
    tx_frame_t f;
    int nwords;
    int index;
    bit accepted;
    f.data  = data;
    f.tag   = tag;
    f.abort = abort_word >= 0;
    tx_expected.push_back(f);
    nwords = (data.size() + 1) / 2;
    index  = 0;
    @(negedge clk_ref);
    tx_drive_word(data, 0, tag);
    forever begin
      @(posedge clk_ref);
      accepted = tx_valid && tx_ready;
      @(negedge clk_ref);
      if (accepted) begin
        index++;
        if (index == nwords) begin
          tx_valid = 1'b0;
          tx_sof   = 1'b0;
          tx_eof   = 1'b0;
          break;
        end
        if (index == abort_word) begin
          tx_valid = 1'b0;
          @(negedge clk_ref);
        end
        tx_drive_word(data, index, tag);
      end
    end
  endtask

  function automatic void random_payload(ref byte unsigned data[$], input int len);
    data.delete();
    for (int k = 0; k < len; k++) data.push_back(byte'($urandom));
  endfunction

  // transmit line monitor
  int tx_idle_run = 100;
  bit tx_in_frame = 1'b0;
  int tx_word = 0;
  bit tx_abort_seen = 1'b0;
  longint tx_sfd_cycle = 0;
  byte unsigned tx_got[$];

  task automatic tx_frame_done();
    tx_frame_t f;
    byte unsigned body[$];
    int unsigned crc;
    int unsigned fcs;
    if (tx_expected.size() == 0) begin
      $error("tx frame on the line with none sent");
      errors++;
      return;
    end
    f = tx_expected.pop_front();
    if (tx_abort_seen || f.abort) begin
      if (!(tx_abort_seen && f.abort)) begin
        $error("tx abort seen %0d, expected %0d", tx_abort_seen, f.abort);
        errors++;
      end else if (!is_prefix(tx_got, f.data)) begin
        $error("tx aborted frame does not start with the frame data");
        errors++;
      end else begin
        tx_aborts_checked++;
      end
      return;
    end
    if (tx_got.size() != (f.data.size() > 60 ? f.data.size() : 60) + 4) begin
      $error("tx frame of %0d octets gave %0d on the line", f.data.size(), tx_got.size());
      errors++;
      return;
    end
    body = tx_got[0:tx_got.size()-5];
    crc  = 0;
    foreach (body[k]) crc = tb_mac_crc32(crc, body[k]);
    fcs = {
      tx_got[tx_got.size()-1],
      tx_got[tx_got.size()-2],
      tx_got[tx_got.size()-3],
      tx_got[tx_got.size()-4]
    };
    if (fcs != crc) begin
      $error("tx fcs %08x, zlib gives %08x", fcs, crc);
      errors++;
    end
    foreach (body[k]) begin
      if (body[k] != (k < f.data.size() ? f.data[k] : 8'h00)) begin
        $error("tx octet %0d is %02x", k, body[k]);
        errors++;
        break;
      end
    end
    tx_checked++;
  endtask

  always @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      tx_in_frame = 1'b0;
      tx_idle_run = 100;
    end else if (!tx_in_frame) begin
      if (pcs_tx_en == 2'b00) begin
        tx_idle_run++;
      end else begin
        if (tx_idle_run < 6) begin
          $error("tx gap of %0d cycles", tx_idle_run);
          errors++;
        end
        if (pcs_tx_en != 2'b11 || pcs_tx_data != 16'h5555) begin
          $error("tx frame does not start with preamble");
          errors++;
        end
        tx_in_frame = 1'b1;
        tx_word = 1;
        tx_abort_seen = 1'b0;
        tx_got.delete();
      end
    end else begin
      if (tx_word < 3) begin
        if (pcs_tx_en != 2'b11 || pcs_tx_data != 16'h5555) begin
          $error("tx preamble word %0d is %04x", tx_word, pcs_tx_data);
          errors++;
        end
      end else if (tx_word == 3) begin
        if (pcs_tx_en != 2'b11 || pcs_tx_data != 16'hD555) begin
          $error("tx sfd word is %04x", pcs_tx_data);
          errors++;
        end else begin
          tx_stamp_t s;
          s.value = tod_rel + 16 * UNITS_NS;
          s.tag   = tx_expected.size() > 0 ? tx_expected[0].tag : -1;
          s.cycle = cycle;
          tx_stamps.push_back(s);
        end
      end else begin
        if (pcs_tx_er != 2'b00) tx_abort_seen = 1'b1;
        if (pcs_tx_en == 2'b11) begin
          if (pcs_tx_er == 2'b00) begin
            tx_got.push_back(pcs_tx_data[7:0]);
            tx_got.push_back(pcs_tx_data[15:8]);
          end
        end else begin
          if (pcs_tx_en == 2'b01) tx_got.push_back(pcs_tx_data[7:0]);
          tx_in_frame = 1'b0;
          tx_idle_run = pcs_tx_en == 2'b00 ? 1 : 0;
          tx_frame_done();
        end
      end
      tx_word++;
    end
  end

  always @(posedge clk_ref) begin
    if (rst_ref_n && tx_ts_valid) begin
      tx_stamp_t s;
      if (tx_stamps.size() == 0) begin
        $error("tx stamp with none expected");
        errors++;
      end else begin
        s = tx_stamps.pop_front();
        if (stamp_rel(
                tx_ts
            ) != s.value || int'(tx_ts_tag) != s.tag || cycle - s.cycle > 8 ||
                tx_ts_step_epoch != step_epoch) begin
          $error("tx stamp %0d tag %0d after %0d cycles, expected %0d tag %0d", stamp_rel(tx_ts),
                 tx_ts_tag, cycle - s.cycle, s.value, s.tag);
          errors++;
        end else begin
          tx_stamps_checked++;
        end
      end
    end
  end

  // event counters
  int link_rises = 0;
  int link_falls = 0;
  int tx_sent = 0;

  always @(posedge clk_ref) begin
    if (rst_ref_n) begin
      if (mac_evt[0]) tx_sent++;
      if (mac_evt[1]) link_rises++;
      if (mac_evt[2]) link_falls++;
      if (mac_evt[1] != (link_up && !$past(link_up))) begin
        $error("link up event out of step with link_up_o");
        errors++;
      end
    end
  end

  // helpers
  function automatic longint phase_units(real phi);
    return longint'($floor(phi * real'(longint'(1) << AVG_W) / REF_PERIOD));
  endfunction

  // rx clock at phi, stamp phase given as stamped_phi (phi or phi +/- one
  // ref period across the wrap) and capture choice from newest_phi
  task automatic set_phase_as(real phi, real stamped_phi, real newest_phi);
    real current;
    real delta;
    @(posedge clk_rx);
    current = rx_last_rise - REF_FIRST_RISE;
    current = current - $floor(current / REF_PERIOD) * REF_PERIOD;
    delta   = phi - current;
    if (delta < 0.0) delta = delta + REF_PERIOD;
    rx_stretch = delta;
    phase_ps = stamped_phi;
    stamp_phase = STAMP_W'(phase_units(stamped_phi));
    stamp_sel = 2'(phase_units(newest_phi) >> (AVG_W - 2));
    repeat (4) @(posedge clk_rx);
  endtask

  task automatic set_phase(real phi);
    set_phase_as(phi, phi, phi);
  endtask

  task automatic tod_set(longint value);
    tod_set_value   = value;
    tod_set_pending = 1'b1;
  endtask

  task automatic wait_link(bit up, int limit);
    int count;
    count = 0;
    while (link_up !== up) begin
      @(posedge clk_ref);
      count++;
      if (count > limit) begin
        $error("link_up_o did not become %0d", up);
        errors++;
        return;
      end
    end
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic bring_up();
    tod_set(longint'($urandom % 1000) * UNITS_SEC / 1000 + longint'($urandom % 65536));
    repeat (5) @(posedge clk_ref);
    rst_ref_raw_n = 1'b1;
    rst_rx_raw_n = 1'b1;
    pcs_rx_bitslide = 5'd7;
    pcs_rx_sync = 1'b1;
    wait_link(1'b1, 200);
    check(link_epoch == 8'd1 && link_bitslide == 5'd7, "first link-up epoch or bit slide");
  endtask

  task automatic random_rx_traffic(int frames, bit with_errors);
    for (int k = 0; k < frames; k++) begin
      int n;
      int pick;
      int er_at;
      bit fcs_bad;
      pick = $urandom % 100;
      if (pick < 8) n = $urandom % 64;
      else if (pick < 12 && with_errors) n = 1523 + $urandom % 80;
      else if (pick < 70) n = 64 + $urandom % 70;
      else n = 64 + $urandom % 1459;
      fcs_bad = with_errors && ($urandom % 10 == 0);
      er_at   = -2;
      if (with_errors && $urandom % 20 == 0) er_at = int'($urandom % (n + 1)) - 1;
      queue_frame(n, $urandom % 3 == 0 ? 1 : 1 + $urandom % 12, 1 + $urandom % 7, fcs_bad, er_at,
                  $urandom % 2 == 0);
    end
  endtask

  task automatic tx_random(int frames);
    byte unsigned data[$];
    for (int k = 0; k < frames; k++) begin
      random_payload(data, 1 + $urandom % 200);
      tx_send(data, $urandom % 6, -1);
    end
  endtask

  task automatic drain(int extra);
    wait_rx_idle(extra);
    check(exp_frames.size() == 0, $sformatf("%0d rx frames not delivered", exp_frames.size()));
    check(exp_stamps.size() == 0, $sformatf("%0d rx stamps not presented", exp_stamps.size()));
    check(tx_expected.size() == 0, $sformatf("%0d tx frames not seen", tx_expected.size()));
    check(tx_stamps.size() == 0, $sformatf("%0d tx stamps not returned", tx_stamps.size()));
  endtask

  // tests
  task automatic test_rx_random();
    set_phase(real'($urandom % 16000) + 0.25);
    fork
      random_rx_traffic(600, 1'b1);
      begin
        @(posedge clk_ref);
        tx_random(150);
      end
    join
    drain(200);
    check(frames_checked == 600, $sformatf("%0d rx frames checked", frames_checked));
    check(stamps_checked == 600, $sformatf("%0d rx stamps checked", stamps_checked));
    check(tx_checked == 150, "tx frames checked");
  endtask

  task automatic test_rx_phase();
    real phases[$] = '{
        0.0,
        1.0,
        500.0,
        3999.0,
        4000.0,
        4001.0,
        6000.0,
        7999.0,
        8000.0,
        8001.0,
        11999.0,
        12000.0,
        12001.0,
        14000.0,
        15990.0,
        15999.0,
        15999.999
    };
    int expected;
    for (int k = 0; k < 16; k++) phases.push_back(real'($urandom % 16000000) / 1000.0);
    expected = 0;
    foreach (phases[p]) begin
      set_phase(phases[p]);
      repeat (20) @(posedge clk_ref);
      for (int k = 0; k < 6; k++) queue_frame(64 + $urandom % 40, 1 + k % 2, 3 + k % 2, 0, -2, 1);
      drain(80);
      expected += 6;
    end
    check(stamps_checked == expected, $sformatf("%0d fine stamps checked", stamps_checked));

    // coarse while the stamp phase is unknown or of another link epoch
    stamp_fine = 1'b0;
    expect_coarse = 1'b1;
    repeat (10) @(posedge clk_ref);
    for (int k = 0; k < 8; k++) queue_frame(70, 1 + k % 2, 2, 0, -2, 1);
    drain(80);
    stamp_fine = 1'b1;
    stamp_epoch_wrong = 1'b1;
    repeat (10) @(posedge clk_ref);
    for (int k = 0; k < 8; k++) queue_frame(70, 1 + k % 2, 2, 0, -2, 1);
    drain(80);
    check(coarse_checked == 16, $sformatf("%0d coarse stamps checked", coarse_checked));
  endtask

  // stamp phase from the other side of the wrap, capture choice off its quarter
  task automatic test_rx_wrap();
    real cases[$][3] = '{
        '{15900.0, -100.0, 100.0},
        '{15750.0, -250.0, 0.0},
        '{15999.0, -1.0, 200.0},
        '{100.0, 16100.0, 15900.0},
        '{240.0, 16240.0, 15999.0},
        '{1.0, 16001.0, 15800.0},
        '{4200.0, 4200.0, 3990.0},
        '{3800.0, 3800.0, 4010.0},
        '{11800.0, 11800.0, 12010.0},
        '{12200.0, 12200.0, 11990.0},
        '{7800.0, 7800.0, 8010.0}
    };
    int expected;
    expected = 0;
    foreach (cases[c]) begin
      set_phase_as(cases[c][0], cases[c][1], cases[c][2]);
      repeat (20) @(posedge clk_ref);
      for (int k = 0; k < 6; k++) queue_frame(64 + $urandom % 40, 1 + k % 2, 3 + k % 2, 0, -2, 1);
      drain(80);
      expected += 6;
    end
    check(stamps_checked == expected, $sformatf("%0d fine stamps checked", stamps_checked));
  endtask

  task automatic test_rx_rollover();
    int borrows;
    set_phase(real'($urandom % 16000) + 0.5);
    borrows = 0;
    for (int pass = 0; pass < 4; pass++) begin
      tod_set(
          longint'(pass + 1) * UNITS_SEC - longint'(150 + pass) * 16 * UNITS_NS -
              longint'($urandom % 65536));
      @(posedge clk_ref);
      for (int k = 0; k < 60; k++) queue_frame(1 + k % 4, 1, 1, 0, -2, 0);
      fork
        while (oq.size() > 0) begin
          @(posedge clk_ref);
          if (dut.u_stamp.s3_valid_r && dut.u_stamp.s3_negative_r) borrows++;
        end
      join
      drain(80);
    end
    check(borrows > 0, "no stamp borrowed from the seconds");
    check(frames_checked == 240 && stamps_checked == 240, "rollover frames and stamps");
  endtask

  task automatic test_rx_overflow();
    rx_period = 12800.0;
    stamp_fine = 1'b0;
    expect_coarse = 1'b1;
    check_stamps = 1'b0;
    overflow_ok = 1'b1;
    repeat (50) @(posedge clk_ref);
    for (int k = 0; k < 40; k++) begin
      queue_frame(k % 4 == 3 ? 64 + $urandom % 20 : 900 + $urandom % 600, 1, 1, 0, -2, 1);
    end
    drain(400);
    // 450 words arrive in 450 rx cycles, while ref reads at most 360 of them
    check(overflow_frames > 0, "no frame overflowed");
    check(frames_checked == 40, $sformatf("%0d rx frames checked", frames_checked));
  endtask

  // With the rx clock four times the ref clock, the runt behind each longer
  // frame finds the FIFO nearly full, so its end word can be the only word of
  // its frame written, carrying both sof and the overflow status.
  task automatic test_rx_pend();
    fast_rx();
    for (int k = 0; k < 12; k++) begin
      queue_frame(40 + 2 * k, 1, 1, 0, -2, 1);
      queue_frame(6 + k % 3, 1, 1, 0, -2, 1);
      wait_rx_idle(60);
    end
    drain(400);
    check(overflow_frames > 0, "no frame overflowed");
    check(frames_checked == 24, $sformatf("%0d rx frames checked", frames_checked));
  endtask

  // With the rx clock four times the ref clock, a frame that ends just as the
  // FIFO fills is followed by the end word of a short frame that finds no
  // free entry and waits in the holding register. The frame lengths sweep
  // across the point at which the FIFO fills.
  bit pend_seen;
  int pend_count = 0;
  int credit_top = 0;

  always @(posedge clk_rx) begin
    if (dut.u_rx.pend_end_r && !pend_seen) pend_count++;
    pend_seen <= dut.u_rx.pend_end_r;
  end

  always @(posedge clk_ref) begin
    if (dut.credit_r == '1) credit_top++;
  end

  task automatic fast_rx();
    rx_period = 4000.0;
    stamp_fine = 1'b0;
    expect_coarse = 1'b1;
    check_stamps = 1'b0;
    overflow_ok = 1'b1;
    repeat (50) @(posedge clk_ref);
  endtask

  task automatic test_rx_pend_end();
    fast_rx();
    for (int k = 0; k < 80; k++) begin
      queue_frame(16 + 2 * (k % 40), 1, 1, 0, -2, 1);
      queue_frame(k % 3, 1, 1, 0, -2, 1);
      wait_rx_idle(60);
    end
    drain(400);
    check(pend_count > 0, "no end word waited for a free entry");
    check(frames_checked == 160, $sformatf("%0d frames checked", frames_checked));
    $display("tb_mac: %0d end words waited", pend_count);
  endtask

  // Three empty frames behind the frame that fills the FIFO: a second end
  // word that arrives while the first waits loses its frame with no word, and
  // the timestamps of enough lost frames take the credit count to its top.
  // The frames sent afterwards must still pass whole.
  task automatic test_rx_lost();
    int lost;
    fast_rx();
    mark_droppable = 1'b1;
    for (int k = 0; k < 160; k++) begin
      queue_frame(16 + 2 * (k % 40), 1, 1, 0, -2, 1);
      for (int j = 0; j < 3; j++) queue_frame(0, 1, 1, 0, -2, 1);
      wait_rx_idle(60);
    end
    mark_droppable = 1'b0;
    wait_rx_idle(400);
    lost = 160 * 4 - frames_checked;
    rx_period = 16000.0;
    repeat (50) @(posedge clk_ref);
    for (int k = 0; k < 10; k++) queue_frame(64 + $urandom % 100, 2, 2, 0, -2, 1);
    drain(200);
    check(lost > 0, "no frame lost behind a waiting end word");
    check(credit_top > 0, "credit count never reached its top");
    check(frames_checked == 160 * 4 - lost + 10, $sformatf(
          "%0d frames checked after %0d losses", frames_checked, lost));
    $display("tb_mac: %0d frames lost, %0d cycles at the credit top", lost, credit_top);
  endtask

  // frames past the 2047 octets at which the length counter saturates are
  // still delivered in full, with the giant status
  task automatic test_rx_long();
    set_phase(real'($urandom % 16000) + 0.5);
    for (int k = 0; k < 6; k++) begin
      queue_frame(2044 + k + (k / 3) * 1900, 2, 3, k == 4, -2, 1);
      drain(100);
    end
    check(frames_checked == 6 && stamps_checked == 6, "long frames and stamps");
  endtask

  task automatic test_tx_all();
    byte unsigned data[$];
    int frames;
    frames = 0;
    tod_set(UNITS_SEC - 40000 * UNITS_NS);
    @(posedge clk_ref);
    for (int len = 1; len <= 140; len++) begin
      random_payload(data, len);
      tx_send(data, len % 6, -1);
      frames++;
    end
    foreach (data[k]) data[k] = 8'h00;
    for (int len = 1000; len <= 1518; len += 259) begin
      random_payload(data, len);
      tx_send(data, 1, -1);
      frames++;
    end

    // sfd on the line 8 ns before a second: the stamp carries into the seconds
    repeat (20) @(posedge clk_ref);
    @(negedge clk_ref);
    tod_set(2 * UNITS_SEC - 8 * UNITS_NS - 64 * UNITS_NS);
    @(posedge clk_ref);
    random_payload(data, 60);
    tx_send(data, 2, -1);
    frames++;
    drain(40);
    check(tx_checked == frames && tx_stamps_checked == frames, "tx frames and stamps");
    check(tx_sent == frames, $sformatf("%0d frame-sent events", tx_sent));
  endtask

  // sfd on the line from 24 ns before a second to 8 ns after it, one frame
  // each. At 16 ns before, the stamp lands exactly on the second.
  task automatic test_tx_second();
    byte unsigned data[$];
    int frames;
    frames = 0;
    for (int offset = -24; offset <= 8; offset += 8) begin
      repeat (20) @(posedge clk_ref);
      @(negedge clk_ref);
      tod_set(2 * UNITS_SEC + longint'(offset) * UNITS_NS - 64 * UNITS_NS);
      @(posedge clk_ref);
      random_payload(data, 60);
      tx_send(data, 2, -1);
      frames++;
      drain(40);
    end
    check(tx_checked == frames && tx_stamps_checked == frames, "tx frames and stamps");
    check(tx_sent == frames, $sformatf("%0d frame-sent events", tx_sent));
  endtask

  // transmit frames past the 2047 octets at which the octet count saturates
  task automatic test_tx_long();
    byte unsigned data[$];
    for (int k = 0; k < 4; k++) begin
      random_payload(data, 2044 + k + (k / 2) * 1001);
      tx_send(data, k, -1);
    end
    drain(40);
    check(tx_checked == 4 && tx_stamps_checked == 4, "long tx frames and stamps");
  endtask

  task automatic test_tx_abort();
    byte unsigned data[$];
    for (int k = 0; k < 6; k++) begin
      random_payload(data, 80 + k);
      tx_send(data, k, k % 2 == 0 ? -1 : 2 + k);
      random_payload(data, 20);
      tx_send(data, 5, -1);
    end
    drain(40);
    check(tx_aborts_checked == 3 && tx_checked == 9, "tx aborts and frames");
    check(tx_stamps_checked == 12, "tx stamps after aborts");
    check(tx_sent == 12, $sformatf("%0d frame-sent events for 12 frames, 3 aborted", tx_sent));
  endtask

  task automatic test_link();
    int rises;
    int falls;
    repeat (5) @(posedge clk_ref);
    rises = link_rises;
    falls = link_falls;

    // bit slide holds while the link is up
    pcs_rx_bitslide = 5'd9;
    repeat (20) @(posedge clk_ref);
    check(link_bitslide == 5'd7 && link_epoch == 8'd1, "bit slide changed while up");

    // one rx cycle without sync
    @(negedge clk_rx);
    pcs_rx_sync = 1'b0;
    @(negedge clk_rx);
    pcs_rx_sync = 1'b1;
    pcs_rx_bitslide = 5'd11;
    repeat (6) @(negedge clk_rx);
    pcs_rx_bitslide = 5'd3;
    repeat (20) @(posedge clk_ref);
    check(link_up && link_epoch == 8'd2 && link_bitslide == 5'd11, $sformatf(
          "short sync drop: epoch %0d slide %0d", link_epoch, link_bitslide));
    check(link_rises == rises + 1 && link_falls == falls + 1, $sformatf(
          "short sync drop events: %0d rises, %0d falls", link_rises - rises, link_falls - falls));

    // long drop
    pcs_rx_sync = 1'b0;
    wait_link(1'b0, 10);
    repeat (50) @(posedge clk_ref);
    pcs_rx_bitslide = 5'd19;
    pcs_rx_sync = 1'b1;
    wait_link(1'b1, 10);
    check(link_epoch == 8'd3 && link_bitslide == 5'd19, "long drop epoch or bit slide");

    // rx clock stops
    rx_stop = 1'b1;
    wait_link(1'b0, 40);
    repeat (100) @(posedge clk_ref);
    rx_stop = 1'b0;
    wait_link(1'b1, 40);
    check(link_epoch == 8'd4 && link_bitslide == 5'd19, "clock stop epoch or bit slide");
    repeat (5) @(posedge clk_ref);
    check(link_rises == rises + 3 && link_falls == falls + 3, $sformatf(
          "link events: %0d rises, %0d falls", link_rises - rises, link_falls - falls));

    // frames still pass
    set_phase(5000.0);
    for (int k = 0; k < 10; k++) queue_frame(80, 1, 2, 0, -2, 1);
    drain(80);
    check(frames_checked == 10, "frames after the link tests");
  endtask

  // The level count stands at 11 after one rise and one fall of sync, and an
  // rx reset takes both of its bits to 0 at once. The reset is asserted at
  // every 50 ps step of a ref cycle, with the routing delays of the plusargs.
  // The link must stay down, with no event and the same epoch and bit slide,
  // until sync rises again, and that rise must reach link_up_o by the fifth
  // ref edge after the rx side records it.
  bit link_quiet = 1'b0;
  int quiet_offset = 0;
  int quiet_hits = 0;
  int quiet_last = -1;

  always @(posedge clk_ref) begin
    if (link_quiet && (link_up || mac_evt[1] || mac_evt[2]) && quiet_last != quiet_offset) begin
      $error("link up %0d, events %b during the rx reset at offset %0d ps", link_up, mac_evt[2:1],
             quiet_offset);
      errors++;
      quiet_hits++;
      quiet_last = quiet_offset;
    end
  end

  task automatic test_rx_reset_skew();
    localparam int STEP_PS = 50;
    localparam int OFFSETS = 16000 / STEP_PS;
    logic [7:0] epoch;
    logic [4:0] slide;
    logic [4:0] new_slide;
    int rises;
    int falls;
    int edges;
    int edges_max;
    int waited;
    bit same;
    string what;
    edges_max = 0;
    $display("tb_mac: level bits %0d and %0d ps, ready flag %0d ps", level_delay[0],
             level_delay[1], ready_delay);
    level_late = dut.u_link.level_gray_r;
    ready_late = dut.u_fifo.wr_ready_r;
    force dut.u_link.u_level_sync.data_i = level_late;
    force dut.u_fifo.u_rd_ready_sync.data_i = ready_late;
    for (int k = 0; k < OFFSETS; k++) begin
      pcs_rx_sync = 1'b0;
      wait_link(1'b0, 20);
      repeat (10) @(posedge clk_ref);
      check(dut.u_link.level_gray_r == 2'b11 && dut.rd_active,
            "level count not at 11 with the FIFO active");
      epoch = link_epoch;
      slide = link_bitslide;
      rises = link_rises;
      falls = link_falls;

      quiet_offset = k * STEP_PS;
      link_quiet = 1'b1;
      @(posedge clk_ref);
      #(k * STEP_PS);
      rst_rx_raw_n = 1'b0;
      repeat (8) @(posedge clk_ref);
      rst_rx_raw_n = 1'b1;
      waited = 0;
      while (!dut.rd_active && waited < 200) begin
        @(posedge clk_ref);
        waited++;
      end
      check(dut.rd_active, "FIFO not active again after the rx reset");
      repeat (5) @(posedge clk_ref);
      link_quiet = 1'b0;
      what = $sformatf("offset %0d ps", k * STEP_PS);
      same = link_epoch == epoch && link_bitslide == slide;
      check(same, $sformatf("%s: epoch %0d, bit slide %0d", what, link_epoch, link_bitslide));
      check(link_rises == rises && link_falls == falls, $sformatf(
            "%s: %0d rises, %0d falls", what, link_rises - rises, link_falls - falls));

      // the real relock
      new_slide = 5'(1 + k % 31);
      @(negedge clk_rx);
      pcs_rx_bitslide = new_slide;
      pcs_rx_sync = 1'b1;
      @(dut.u_link.level_gray_r);
      edges = 0;
      while (!link_up && edges < 10) begin
        @(posedge clk_ref);
        #1;
        edges++;
      end
      if (edges > edges_max) edges_max = edges;
      check(link_up && edges <= 5, $sformatf("%s: link up after %0d ref edges", what, edges));
      @(posedge clk_ref);
      #1;
      same = link_epoch == epoch + 8'd1 && link_bitslide == new_slide;
      check(same && link_rises == rises + 1, $sformatf(
            "%s: relock epoch %0d, bit slide %0d", what, link_epoch, link_bitslide));
    end
    release dut.u_link.u_level_sync.data_i;
    release dut.u_fifo.u_rd_ready_sync.data_i;
    $display("tb_mac: %0d of %0d offsets gave a link event during the rx reset", quiet_hits,
             OFFSETS);
    $display("tb_mac: relock seen at most %0d ref edges after the recorded rise", edges_max);
  endtask

  task automatic test_rx_reset();
    int cut_start;
    set_phase(9000.0);

    // long frames in flight when the rx reset hits
    mark_droppable = 1'b1;
    for (int k = 0; k < 4; k++) queue_frame(1400, 1, 7, 0, -2, 1);
    mark_droppable = 1'b0;
    while (!(cur_open && cur.size() > 200)) @(posedge clk_ref);
    rst_rx_raw_n = 1'b0;
    oq.delete();
    wait_link(1'b0, 10);
    repeat (10) @(posedge clk_rx);
    check(!cur_open, "frame left open by the rx reset");

    // a frame that starts in the first rx cycle after the reset ends
    rst_rx_raw_n = 1'b1;
    @(posedge rst_rx_n);
    mark_droppable = 1'b1;
    queue_frame(90, 0, 1, 0, -2, 1);
    mark_droppable = 1'b0;
    wait_link(1'b1, 100);
    repeat (40) @(posedge clk_ref);
    for (int k = 0; k < 20; k++) queue_frame(64 + $urandom % 100, 1, 1 + $urandom % 7, 0, -2, 1);
    drain(100);
    check(cut_frames == 1, $sformatf("%0d frames closed by the reset", cut_frames));
    check(link_epoch == 8'd2, "epoch after the rx reset");
    check(frames_checked >= 21, $sformatf("%0d frames after the rx reset", frames_checked));
  endtask

  // a frame whose sfd word is launched k rx edges after the edge at which the
  // synchronized rx reset rises. before the sixth edge the fifo is inactive
  // and the frame must leave no word and no stamp. the short reset lasts 5.5
  // ref cycles up to that edge.
  task automatic test_rx_reset_first();
    int offsets[$] = '{0, 1, 2, 5, 6, 7};
    int epoch;
    int checked;
    int lead;
    string what;
    set_phase(9000.0);
    for (int short_reset = 0; short_reset < 2; short_reset++) begin
      foreach (offsets[i]) begin
        for (int lane = 0; lane < 2; lane++) begin
          epoch = int'(link_epoch);
          if (short_reset != 0) begin
            @(negedge clk_rx);
            rst_rx_raw_n = 1'b0;
            repeat (4) @(negedge clk_rx);
          end else begin
            rst_rx_raw_n = 1'b0;
            wait_link(1'b0, 10);
            repeat (20) @(posedge clk_ref);
            @(negedge clk_rx);
          end

          // the synchronizer output rises at the second rx edge after the
          // release, which launches the second pair queued here
          rst_rx_raw_n = 1'b1;
          checked = frames_checked;
          lead = 2 + 2 * offsets[i] + lane;
          mark_absent = offsets[i] < 6;
          queue_frame(90, lead - (lead > 7 ? 7 : lead), lead > 7 ? 7 : lead, 0, -2, 1);
          mark_absent = 1'b0;
          @(posedge clk_rx);
          #1;
          check(!rst_rx_n, "rx reset released an edge early");
          @(posedge clk_rx);
          #1;
          check(rst_rx_n, "rx reset not released at the expected edge");

          wait_link(1'b1, 100);
          check(int'(link_epoch) == epoch + 1, "epoch after the rx reset");
          wait_rx_idle(40);
          for (int k = 0; k < 4; k++) begin
            queue_frame(64 + $urandom % 100, 1, 1 + $urandom % 7, 0, -2, 1);
          end
          drain(100);
          what = $sformatf("sfd %0d edges after the release, lane %0d", offsets[i], lane);
          check(frames_checked - checked == (offsets[i] < 6 ? 4 : 5), {what, ": frame count"});
        end
      end
    end
  endtask

  task automatic test_ref_reset();
    byte unsigned data[$];
    int checked;
    set_phase(2000.0);
    pcs_rx_bitslide = 5'd13;
    mark_droppable  = 1'b1;
    for (int k = 0; k < 4; k++) queue_frame(900, 1, 7, 0, -2, 1);
    mark_droppable = 1'b0;
    while (!(cur_open && cur.size() > 100)) @(posedge clk_ref);
    rst_ref_raw_n = 1'b0;
    repeat (10) @(posedge clk_ref);
    check(!link_up && !rx_valid && link_epoch == 8'd0, "ref outputs in reset");
    rst_ref_raw_n = 1'b1;

    // transmit frame offered in the first cycle after the reset ends
    @(posedge rst_ref_n);
    random_payload(data, 70);
    fork
      tx_send(data, 3, -1);
      begin
        @(posedge clk_ref);
        @(posedge clk_ref);
        check(pcs_tx_en == 2'b11, "tx did not start right after the ref reset");
      end
    join
    wait_link(1'b1, 100);
    check(link_epoch == 8'd1 && link_bitslide == 5'd7, "link after the ref reset");
    wait_rx_idle(50);
    checked = frames_checked;
    for (int k = 0; k < 20; k++) queue_frame(64 + $urandom % 100, 1, 1 + $urandom % 7, 0, -2, 1);
    drain(100);
    check(frames_checked - checked == 20, "frames after the ref reset");
    check(tx_checked == 1 && tx_stamps_checked == 1, "tx frame after the ref reset");
  endtask

  // The rx clock stops in the middle of a frame with the write pointer at a
  // given value, the ref side is reset and released during the stop, and the
  // rx clock then resumes fast with the frame still arriving. The words written
  // right after the resume belong to the ended session and must never come
  // out, and the frames after it must all pass.
  task automatic test_ref_rx_stop();
    int  checked;
    int  guard;
    int  stop_at [4] = '{0, 0, 31, 1};
    real phases  [4] = '{2000.0, 9000.0, 5000.0, 13000.0};
    for (int round = 0; round < 4; round++) begin
      set_phase(phases[round]);

      // Stop inside a frame whose SFD count is zero, so that the ref side has
      // no SFD pending and only the FIFO handshake holds it back. The phase
      // moves with the stop, so these stamps are not checked.
      check_stamps = 1'b0;
      mark_droppable = 1'b1;
      guard = 0;
      do begin
        if (oq.size() < 400) queue_frame(600, 1, 7, 0, -2, 1);
        @(negedge clk_rx);
        guard++;
        if (guard > 100000) $fatal(1, "round %0d: no stop point found", round);
      end while (!(oq.size() > 100 && dut.u_rx.in_frame_r && dut.sfd_count == '0 &&
                   dut.u_fifo.wr_bin_r == 5'(stop_at[round])));
      mark_droppable = 1'b0;
      rx_stop = 1'b1;
      $display("tb_mac: round %0d, rx clock stopped at %0t", round, $realtime);
      repeat (4) @(posedge clk_ref);
      rst_ref_raw_n = 1'b0;
      repeat (10) @(posedge clk_ref);
      rst_ref_raw_n = 1'b1;
      repeat (60) @(posedge clk_ref);
      check(!dut.u_fifo.rd_active, "ref side came up with the rx clock stopped");
      // a recovered clock can come back with short cycles, so the first rx
      // edges fall faster than the ref edges that sample them
      rx_period = 10000.0;
      rx_stop   = 1'b0;
      $display("tb_mac: round %0d, rx clock resumed at %0t", round, $realtime);
      repeat (6) @(posedge clk_rx);
      rx_period = 16000.0;
      wait_link(1'b1, 200);
      wait_rx_idle(50);
      set_phase(phases[round]);
      check_stamps = 1'b1;
      checked = frames_checked;
      for (int k = 0; k < 20; k++) queue_frame(64 + $urandom % 100, 1, 1 + $urandom % 7, 0, -2, 1);
      drain(100);
      check(frames_checked - checked == 20, $sformatf(
            "round %0d: %0d frames after the stop", round, frames_checked - checked));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rx_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("level_delay0=%d", level_delay[0]));
    void'($value$plusargs("level_delay1=%d", level_delay[1]));
    void'($value$plusargs("ready_delay=%d", ready_delay));
    void'($urandom(seed));
    $display("tb_mac: test %s seed %0d", test_name, seed);
    bring_up();
    case (test_name)
      "rx_random":      test_rx_random();
      "rx_phase":       test_rx_phase();
      "rx_wrap":        test_rx_wrap();
      "rx_rollover":    test_rx_rollover();
      "rx_overflow":    test_rx_overflow();
      "rx_pend":        test_rx_pend();
      "rx_pend_end":    test_rx_pend_end();
      "rx_lost":        test_rx_lost();
      "rx_long":        test_rx_long();
      "tx_all":         test_tx_all();
      "tx_second":      test_tx_second();
      "tx_abort":       test_tx_abort();
      "tx_long":        test_tx_long();
      "link":           test_link();
      "rx_reset":       test_rx_reset();
      "rx_reset_skew":  test_rx_reset_skew();
      "ref_reset":      test_ref_reset();
      "rx_reset_first": test_rx_reset_first();
      "ref_rx_stop":    test_ref_rx_stop();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    repeat (10) @(posedge clk_ref);
    $display("tb_mac: %0d rx frames, %0d fine and %0d coarse stamps, %0d tx frames, %0d aborts",
             frames_checked, stamps_checked, coarse_checked, tx_checked, tx_aborts_checked);
    if (errors != 0) $fatal(1, "tb_mac: %0d errors", errors);
    $display("PASS tb_mac %s", test_name);
    $finish;
  end

endmodule
