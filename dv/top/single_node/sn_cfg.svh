  // configuration writes and disables while a frame is being sent

  // frames off the transmit line, from the destination address to the fcs
  bit      capture_on = 1'b0;
  sn_frame captured          [$];
  longint  captured_lead     [$];

  function automatic logic [63:0] frame_field(input sn_frame f, input int at, input int octets);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < octets; i++)
    value = {value[55:0], at + i < f.octets.size() ? f.octets[at+i] : 8'h00};
    return value;
  endfunction

  function automatic void capture_frame();
    sn_frame f;
    f = new();
    f.octets = tx_line[8:$];
    f.edge_ps = tx_sfd_ps;
    if (f.octets.size() > VP_ETH_HDR_LEN + VP_HDR_LEN) begin
      f.msg_type = int'(frame_field(f, VP_ETH_HDR_LEN + VP_HDR_TYPE, 1) & 64'hF);
      f.seq = int'(frame_field(f, VP_ETH_HDR_LEN + VP_HDR_SEQUENCE, 2));
    end
    captured.push_back(f);
    captured_lead.push_back(f.msg_type == VP_MSG_ANNOUNCE ? choice_lead(f) : -1);
  endfunction

  function automatic longint sfd_cycle(input sn_frame f);
    return ref_index(f.edge_ps);
  endfunction

  // octet i of the frame is on the line in cycle sfd + 1 + i / 2
  function automatic longint last_cycle(input sn_frame f);
    return sfd_cycle(f) + 1 + (f.octets.size() - 1) / 2;
  endfunction

  function automatic string message_name(input int msg_type);
    case (msg_type)
      VP_MSG_SYNC: return "Sync";
      VP_MSG_DELAY_REQ: return "Delay_Req";
      VP_MSG_FOLLOW_UP: return "Follow_Up";
      VP_MSG_DELAY_RESP: return "Delay_Resp";
      VP_MSG_ANNOUNCE: return "Announce";
      VP_MSG_SIGNALING: return "Signaling";
      default: return $sformatf("type %0d", msg_type);
    endcase
  endfunction

  function automatic string frame_name(input sn_frame f);
    return
        $sformatf("%s seq %0d (SFD in cycle %0d)", message_name(f.msg_type), f.seq, sfd_cycle(f));
  endfunction

  function automatic string hex_text(input logic [63:0] value, input int octets);
    string text;
    text = "0x";
    for (int i = 2 * octets - 1; i >= 0; i--) text = {text, $sformatf("%h", value[4*i+:4])};
    return text;
  endfunction

  function automatic string offset_text(input longint offset);
    return offset < 0 ? $sformatf("SFD - %0d", -offset) : $sformatf("SFD + %0d", offset);
  endfunction

  function automatic bit frame_good(input string run, input sn_frame f);
    byte         buffer[2048];
    int unsigned fcs;
    if (f.octets.size() < VP_MIN_FRAME || f.octets.size() > 2048) begin
      fail($sformatf("%s: frame of %0d octets in cycle %0d", run, f.octets.size(), sfd_cycle(f)));
      return 1'b0;
    end
    foreach (f.octets[i]) buffer[i] = f.octets[i];
    fcs = sn_zlib_crc32(buffer, f.octets.size() - 4);
    if (frame_field(
            f, f.octets.size() - 4, 4
        ) != {32'd0, fcs[7:0], fcs[15:8], fcs[23:16], fcs[31:24]}) begin
      fail($sformatf("%s: %s has a bad fcs", run, frame_name(f)));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // a value with every octet under the mask changed
  function automatic logic [31:0] every_octet_changed(input logic [31:0] value,
                                                      input logic [31:0] mask);
    for (int i = 0; i < 4; i++) if (mask[8*i]) value[8*i+:8] ^= 8'(m.rnd_range(1, 255));
    return value;
  endfunction

  task automatic wait_link_up();
    logic [31:0] status;
    status = '0;
    for (int i = 0; i < 500 && !status[VP_STATUS_LINK_UP]; i++) begin
      wait_cycles(20);
      apb_read(VP_REG_STATUS, status);
    end
    if (!status[VP_STATUS_LINK_UP]) $fatal(1, "no link up, STATUS %08h", status);
  endtask

  // master role with the given intervals, still disabled, every frame captured
  localparam logic [31:0] CTRL_MASTER = 32'd1 << VP_CTRL_ROLE_MASTER;
  localparam logic [31:0] CTRL_SLAVE = 32'd1 << VP_CTRL_SERVO_EN;
  localparam logic [31:0] CTRL_ON = 32'd1 << VP_CTRL_ENABLE;

  task automatic master_setup(input logic [31:0] sync_interval,
                              input logic [31:0] announce_interval,
                              input logic [31:0] signal_interval);
    power_on();
    tx_check_on = 1'b0;
    capture_on  = 1'b1;
    wait_link_up();
    apb_write(VP_REG_CTRL, CTRL_MASTER);
    apb_write(VP_REG_SYNC_INTERVAL, sync_interval);
    apb_write(VP_REG_ANNOUNCE_INTERVAL, announce_interval);
    apb_write(VP_REG_SIGNAL_INTERVAL, signal_interval);
  endtask

  // SFD cycle of the next frame of a type captured from index first on
  task automatic wait_message(input int msg_type, inout int first, input int limit,
                              output longint sfd);
    sfd = -1;
    for (int c = 0; c < limit && sfd < 0; c++) begin
      @(posedge clk_ref);
      while (sfd < 0 && first < captured.size()) begin
        if (captured[first].msg_type == msg_type) sfd = sfd_cycle(captured[first]);
        first++;
      end
    end
    if (sfd < 0) $fatal(1, "no %s within %0d cycles", message_name(msg_type), limit);
  endtask

  // write sweeps, one write per frame at an offset from its SFD

  // A message is chosen five cycles before its SFD on an idle line, so a write
  // more than eight cycles before the SFD must show in that frame. A later one
  // up to the last octet may show or not, but whole.

  localparam int CHOICE_LEAD = 8;
  localparam int OUT_NONE = 0;
  localparam int OUT_OLD = 1;
  localparam int OUT_NEW = 2;
  localparam int OUT_MIXED = 3;

  logic   [11:0] sweep_addr   [$];
  string         sweep_name   [$];
  logic   [31:0] sweep_start  [$];
  logic   [31:0] sweep_now    [$];
  string         field_name   [$];
  int            field_reg    [$];
  int            field_at     [$];
  int            field_octets [$];
  int            field_lsb    [$];
  int            zero_at      [$];
  string         zero_name    [$];
  int            write_reg    [$];
  logic   [31:0] write_old    [$];
  logic   [31:0] write_new    [$];
  longint        write_access [$];
  longint        write_target [$];
  int            write_outcome[$];

  function automatic void sweep_register(input string name, input logic [11:0] addr);
    sweep_addr.push_back(addr);
    sweep_name.push_back(name);
  endfunction

  // a field of the last register added, at a frame octet
  function automatic void sweep_field(input string name, input int at, input int octets,
                                      input int lsb);
    field_name.push_back(name);
    field_reg.push_back(sweep_addr.size() - 1);
    field_at.push_back(at);
    field_octets.push_back(octets);
    field_lsb.push_back(lsb);
  endfunction

  function automatic void sweep_zero(input string name, input int at);
    zero_name.push_back(name);
    zero_at.push_back(at);
  endfunction

  function automatic logic [31:0] sweep_mask(input int r);
    logic [31:0] mask;
    mask = '0;
    foreach (field_reg[i])
    if (field_reg[i] == r) mask |= 32'((64'd1 << (8 * field_octets[i])) - 1) << field_lsb[i];
    return mask;
  endfunction

  function automatic logic [31:0] sweep_seen(input sn_frame f, input int r);
    logic [31:0] value;
    value = '0;
    foreach (field_reg[i])
    if (field_reg[i] == r)
      value |= 32'(frame_field(f, field_at[i], field_octets[i])) << field_lsb[i];
    return value;
  endfunction

  // the fields of a register, each as seen, old and new
  function automatic string sweep_fields(input int r, input logic [31:0] seen,
                                         input logic [31:0] old, input logic [31:0] new_value,
                                         input bit has_new);
    string        text;
    logic  [31:0] mask;
    text = "";
    foreach (field_reg[i]) begin
      if (field_reg[i] != r) continue;
      mask = 32'((64'd1 << (8 * field_octets[i])) - 1);
      if (text != "") text = {text, ", "};
      text = {
        text,
        $sformatf(
            "%s %s", field_name[i], hex_text(64'((seen >> field_lsb[i]) & mask), field_octets[i])
        )
      };
      if (has_new)
        text = {
          text,
          $sformatf(
              " (old %s, new %s)",
              hex_text(
                  64'((old >> field_lsb[i]) & mask), field_octets[i]
              ),
              hex_text(
                  64'((new_value >> field_lsb[i]) & mask), field_octets[i]
              )
          )
        };
    end
    return text;
  endfunction

  // cycles from the choice of a message to its SFD, found from its
  // originTimestamp, the time of day in the cycle it was chosen
  function automatic longint choice_lead(input sn_frame f);
    logic [77:0] origin;
    origin = {
      frame_field(f, VP_ETH_HDR_LEN + VP_BODY_TIMESTAMP, 6) [47:0],
      frame_field(f, VP_ETH_HDR_LEN + VP_BODY_TIMESTAMP + 6, 4) [29:0]
    };
    for (longint n = sfd_cycle(f); n > sfd_cycle(f) - 64; n--)
    if (tod_hist[n%HIST][93:16] == origin) return sfd_cycle(f) - n;
    return -1;
  endfunction

  // start values written while disabled, then enable
  task automatic sweep_begin();
    logic [31:0] value;
    foreach (sweep_addr[r]) begin
      value = every_octet_changed(32'(m.rnd()), sweep_mask(r));
      value &= sweep_mask(r);
      if (sweep_addr[r] == VP_REG_TRIM) tod_inc_next = vpm_tod_inc(int'(value), 0, 0, 1);
      apb_write(sweep_addr[r], value);
      sweep_start.push_back(value);
      sweep_now.push_back(value);
    end
    apb_write(VP_REG_CTRL, CTRL_MASTER | CTRL_ON);
  endtask

  task automatic sweep_run(input string run, input int msg_type, input int first_offset,
                           input int last_offset);
    int            first;
    longint        sfd;
    longint        base;
    longint        period;
    longint        target;
    longint        access;
    longint        sweep_from;
    logic   [31:0] value;
    logic   [31:0] data;
    bit            err;

    // the period from the second and third frame after enable
    first = 0;
    wait_message(msg_type, first, 4000, sfd);
    wait_message(msg_type, first, 4000, base);
    wait_message(msg_type, first, 4000, sfd);
    period = sfd - base;
    sweep_from = sfd + 1;
    $display("%s: %s every %0d cycles", run, message_name(msg_type), period);
    if (period < 2 * (last_offset - first_offset))
      $fatal(
          1,
          "%s: period %0d too short for offsets %0d to %0d",
          run,
          period,
          first_offset,
          last_offset
      );

    foreach (sweep_addr[r]) begin
      for (int offset = first_offset; offset <= last_offset; offset++) begin
        target = base + period * ((ref_index($time) + 4 - first_offset - base) / period + 1);
        value  = every_octet_changed(sweep_now[r], sweep_mask(r));
        if (sweep_addr[r] == VP_REG_TRIM) tod_inc_next = vpm_tod_inc(int'(value), 0, 0, 1);
        apb_timed(1'b1, sweep_addr[r], value, 4'hF, target + offset - 1, data, err, access);
        if (err) fail($sformatf("%s: PSLVERR on the write of %s", run, sweep_name[r]));

        // the new increment shows before the next one is expected
        if (sweep_addr[r] == VP_REG_TRIM) wait_cycles(4);
        write_reg.push_back(r);
        write_old.push_back(sweep_now[r]);
        write_new.push_back(value);
        write_access.push_back(access);
        write_target.push_back(target);
        write_outcome.push_back(OUT_NONE);
        sweep_now[r] = value;
      end
    end
    wait_cycles(int'(2 * period));
    sweep_check(run, msg_type, sweep_from, base, period);
  endtask

  function automatic void sweep_check(input string run, input int msg_type, input longint from,
                                      input longint base, input longint period);
    sn_frame        f;
    longint         sfd;
    longint         last;
    logic    [31:0] old;
    logic    [31:0] seen;
    logic    [31:0] mask;
    int             old_from;
    int             landed   [$];
    int             outcome;
    int             frames;
    string          text;
    sn_frame        aimed    [longint];
    longint         lead;
    longint         lead_max;
    int             width;
    frames   = 0;
    lead_max = -1;
    foreach (captured[i]) begin
      f   = captured[i];
      sfd = sfd_cycle(f);
      if (f.msg_type != msg_type || sfd < from || !frame_good(run, f)) continue;
      frames++;
      last = last_cycle(f);
      if ((sfd - base) % period != 0)
        fail($sformatf(
             "%s: %s off the period of %0d cycles from cycle %0d", run, frame_name(f), period, base
             ));
      if (msg_type == VP_MSG_ANNOUNCE) begin
        lead = captured_lead[i];
        if (lead < 0 || lead > CHOICE_LEAD)
          fail($sformatf(
               "%s: %s chosen %0d cycles before its SFD, the window assumes %0d at most",
               run,
               frame_name(
                   f
               ),
               lead,
               CHOICE_LEAD
               ));
        if (lead > lead_max) lead_max = lead;
      end
      foreach (zero_at[z])
      if (frame_field(f, zero_at[z], 1) != 0)
        fail($sformatf(
             "%s: %s: %s is %s, expected 0",
             run,
             frame_name(
                 f
             ),
             zero_name[z],
             hex_text(
                 frame_field(f, zero_at[z], 1), 1
             )
             ));

      foreach (sweep_addr[r]) begin
        old = sweep_start[r];
        old_from = -1;
        landed.delete();
        foreach (write_reg[j]) begin
          if (write_reg[j] != r) continue;
          if (write_access[j] < sfd - CHOICE_LEAD) begin
            old = write_new[j];
            old_from = j;
          end else if (write_access[j] <= last) begin
            landed.push_back(j);
          end
        end
        mask = sweep_mask(r);
        seen = sweep_seen(f, r);
        width = mask[31:24] != 0 ? 4 : 3;
        outcome = OUT_MIXED;
        if (((seen ^ old) & mask) == 0) outcome = OUT_OLD;
        foreach (landed[k]) if (((seen ^ write_new[landed[k]]) & mask) == 0) outcome = OUT_NEW;
        if (outcome != OUT_MIXED) continue;
        if (landed.size() > 0)
          text = $sformatf(
              "expected old %s or new %s whole, written with access cycle %s",
              hex_text(
                  64'(old), width
              ),
              hex_text(
                  64'(write_new[landed[0]]), width
              ),
              offset_text(
                  write_access[landed[0]] - sfd
              )
          );
        else if (old_from >= 0)
          text = $sformatf(
              "expected %s whole, written with access cycle %s",
              hex_text(
                  64'(old), width
              ),
              offset_text(
                  write_access[old_from] - sfd
              )
          );
        else
          text = $sformatf("expected %s whole, written before enable", hex_text(64'(old), width));
        fail($sformatf(
             "%s: %s: %s %s; %s",
             run,
             frame_name(
                 f
             ),
             sweep_name[r],
             sweep_fields(
                 r, seen, old, landed.size() > 0 ? write_new[landed[0]] : old, landed.size() > 0
             ),
             text
             ));
      end
    end

    // what the frame each write aimed at carried
    foreach (captured[i])
    if (captured[i].msg_type == msg_type && sfd_cycle(captured[i]) >= from)
      aimed[sfd_cycle(captured[i])] = captured[i];
    foreach (write_reg[j]) begin
      if (!aimed.exists(write_target[j])) continue;
      mask = sweep_mask(write_reg[j]);
      seen = sweep_seen(aimed[write_target[j]], write_reg[j]);
      write_outcome[j] = OUT_MIXED;
      if (((seen ^ write_old[j]) & mask) == 0) write_outcome[j] = OUT_OLD;
      if (((seen ^ write_new[j]) & mask) == 0) write_outcome[j] = OUT_NEW;
    end
    foreach (write_reg[j])
    if (write_outcome[j] == OUT_NONE)
      fail($sformatf(
           "%s: no %s with its SFD in cycle %0d for the write of %s at %s",
           run,
           message_name(
               msg_type
           ),
           write_target[j],
           sweep_name[write_reg[j]],
           offset_text(
               write_access[j] - write_target[j]
           )
           ));
    foreach (sweep_addr[r]) $display("%s: %s", run, sweep_summary(r));
    $display("%s: %0d %s frames checked, %0d writes", run, frames, message_name(msg_type),
             write_reg.size());
    if (lead_max >= 0) $display("%s: chosen at most %0d cycles before the SFD", run, lead_max);
  endfunction

  function automatic string outcome_name(input int outcome);
    case (outcome)
      OUT_OLD:   return "old whole";
      OUT_NEW:   return "new whole";
      OUT_MIXED: return "mixed";
      default:   return "no frame";
    endcase
  endfunction

  // what the frame a write aimed at carried, by the offset of its access cycle
  function automatic string sweep_summary(input int r);
    string  text;
    longint offset;
    longint start;
    int     outcome;
    int     last_outcome;
    longint last_offset;
    text = sweep_name[r];
    last_outcome = -1;
    start = 0;
    last_offset = 0;
    foreach (write_reg[j]) begin
      if (write_reg[j] != r) continue;
      offset  = write_access[j] - write_target[j];
      outcome = write_outcome[j];
      if (outcome != last_outcome) begin
        if (last_outcome >= 0)
          text = {text, $sformatf(" %0d..%0d %s,", start, last_offset, outcome_name(last_outcome))};
        start = offset;
        last_outcome = outcome;
      end
      last_offset = offset;
    end
    if (last_outcome >= 0)
      text = {text, $sformatf(" %0d..%0d %s", start, last_offset, outcome_name(last_outcome))};
    return text;
  endfunction

  // TLV fields of Signaling, frame octet 14 + 44 + TLV offset
  task automatic test_cfg_write_tlv();
    localparam int TLV_AT = VP_ETH_HDR_LEN + VP_BODY_TLV;
    master_setup(32'd0, 32'd0, 32'd240);
    sweep_register("TLV_ORG", VP_REG_TLV_ORG);
    sweep_field("organizationId (TLV offset 4)", TLV_AT + VP_TLV_ORG_ID, 3, 0);
    sweep_register("TLV_SUBTYPE", VP_REG_TLV_SUBTYPE);
    sweep_field("organizationSubType (TLV offset 7)", TLV_AT + VP_TLV_SUBTYPE, 3, 0);
    sweep_register("DTX", VP_REG_DTX);
    sweep_field("transmit delay (TLV offset 14)", TLV_AT + VP_TLV_TX_DELAY, 4, 0);
    sweep_register("DRX", VP_REG_DRX);
    sweep_field("receive delay (TLV offset 18)", TLV_AT + VP_TLV_RX_DELAY, 4, 0);
    sweep_register("TRIM", VP_REG_TRIM);
    sweep_field("frequency trim (TLV offset 22)", TLV_AT + VP_TLV_TRIM, 4, 0);
    sweep_zero("TLV flags (TLV offset 11)", TLV_AT + VP_TLV_FLAGS);
    sweep_zero("TLV reserved (TLV offset 13)", TLV_AT + VP_TLV_RESERVED);
    sweep_begin();
    sweep_run("cfg_write_tlv", VP_MSG_SIGNALING, -24, 48);
  endtask

  // Announce fields of QUALITY and QUALITY2, frame octet 14 + PTP offset
  task automatic test_cfg_write_announce();
    localparam int PTP_AT = VP_ETH_HDR_LEN;
    master_setup(32'd0, 32'd240, 32'd0);
    sweep_register("QUALITY", VP_REG_QUALITY);
    sweep_field("grandmasterPriority1 (PTP offset 47)", PTP_AT + 47, 1, 16);
    sweep_field("clockClass (PTP offset 48)", PTP_AT + 48, 1, 0);
    sweep_field("clockAccuracy (PTP offset 49)", PTP_AT + 49, 1, 8);
    sweep_field("grandmasterPriority2 (PTP offset 52)", PTP_AT + 52, 1, 24);
    sweep_register("QUALITY2", VP_REG_QUALITY2);
    sweep_field("currentUtcOffset low octet (PTP offset 45)", PTP_AT + 45, 1, 24);
    sweep_field("offsetScaledLogVariance (PTP offset 50)", PTP_AT + 50, 2, 0);
    sweep_field("timeSource (PTP offset 63)", PTP_AT + 63, 1, 16);
    sweep_zero("currentUtcOffset high octet (PTP offset 44)", PTP_AT + 44);
    sweep_zero("reserved (PTP offset 46)", PTP_AT + 46);
    sweep_zero("stepsRemoved (PTP offset 61)", PTP_AT + 61);
    sweep_zero("stepsRemoved (PTP offset 62)", PTP_AT + 62);
    sweep_begin();
    sweep_run("cfg_write_announce", VP_MSG_ANNOUNCE, -24, 46);
  endtask

  // Identity at a disable. The registers are written while enabled and take
  // effect only at the next enable, so every frame must carry the identity
  // in force when it was chosen, which is the one before the disable.

  localparam int IDENT_REGS = 6;
  localparam logic [11:0] IDENT_ADDR[IDENT_REGS] = '{
      VP_REG_MAC_LO,
      VP_REG_MAC_HI,
      VP_REG_CLOCK_ID_LO,
      VP_REG_CLOCK_ID_HI,
      VP_REG_PORT,
      VP_REG_LOG_INTERVALS
  };
  localparam logic [31:0] IDENT_MASK[IDENT_REGS] = '{
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF
  };

  typedef logic [31:0] ident_t[IDENT_REGS];

  function automatic void ident_draw(input ident_t from, output ident_t to);
    foreach (to[i]) to[i] = every_octet_changed(from[i], IDENT_MASK[i]) & IDENT_MASK[i];
  endfunction

  task automatic ident_write(input ident_t value);
    foreach (value[i]) apb_write(IDENT_ADDR[i], value[i]);
  endtask

  task automatic ident_read_back(input string run, input ident_t value);
    logic [31:0] data;
    foreach (value[i]) begin
      apb_read(IDENT_ADDR[i], data);
      if (data != value[i])
        fail($sformatf(
             "%s: register 0x%03h reads %08h after a write of %08h",
             run,
             IDENT_ADDR[i],
             data,
             value[i]
             ));
    end
  endtask

  // the identity fields of a message, frame octet and width
  function automatic logic [63:0] ident_field(input ident_t id, input int field,
                                              input int msg_type);
    case (field)
      0: return {16'd0, id[1][15:0], id[0]};
      1: return 64'(id[4][23:16]);
      2: return {id[3], id[2]};
      3: return 64'(id[4][15:0]);
      default:
      case (msg_type)
        VP_MSG_SYNC, VP_MSG_FOLLOW_UP: return 64'(id[5][7:0]);
        VP_MSG_ANNOUNCE: return 64'(id[5][15:8]);
        VP_MSG_DELAY_RESP: return 64'(id[5][23:16]);
        VP_MSG_SIGNALING: return 64'(id[5][31:24]);
        default: return 64'h7F;
      endcase
    endcase
  endfunction

  localparam int IDENT_FIELDS = 5;
  localparam int IDENT_AT[IDENT_FIELDS] = '{6, 18, 34, 42, 47};
  localparam int IDENT_OCTETS[IDENT_FIELDS] = '{6, 1, 8, 2, 1};

  function automatic string ident_name(input int field);
    case (field)
      0: return "source MAC";
      1: return "domainNumber";
      2: return "sourcePortIdentity clockIdentity";
      3: return "sourcePortIdentity portNumber";
      default: return "logMessageInterval";
    endcase
  endfunction

  // every identity field against the one in force, returning old, new or mixed
  function automatic int ident_check(input string run, input sn_frame f, input ident_t in_force,
                                     input ident_t written, input string when);
    logic [63:0] seen;
    logic [63:0] old;
    logic [63:0] new_value;
    bit          all_old;
    bit          all_new;
    all_old = 1'b1;
    all_new = 1'b1;
    for (int i = 0; i < IDENT_FIELDS; i++) begin
      seen = frame_field(f, IDENT_AT[i], IDENT_OCTETS[i]);
      old = ident_field(in_force, i, f.msg_type);
      new_value = ident_field(written, i, f.msg_type);
      if (seen != old) all_old = 1'b0;
      if (seen != new_value) all_new = 1'b0;
      if (seen != old)
        fail($sformatf(
             "%s: %s, %s: %s %s, expected %s in force when it was chosen (new %s)",
             run,
             frame_name(
                 f
             ),
             when,
             ident_name(
                 i
             ),
             hex_text(
                 seen, IDENT_OCTETS[i]
             ),
             hex_text(
                 old, IDENT_OCTETS[i]
             ),
             hex_text(
                 new_value, IDENT_OCTETS[i]
             )
             ));
    end
    return all_old ? OUT_OLD : (all_new ? OUT_NEW : OUT_MIXED);
  endfunction

  // k ranges with the same outcome, as "k a..b: text"
  string  round_text[$];
  longint round_k   [$];

  function automatic void round_summary(input string run);
    string  text;
    longint start;
    text  = "";
    start = 0;
    foreach (round_text[i]) begin
      if (i == 0 || round_text[i] != round_text[i-1]) start = round_k[i];
      if (i == round_text.size() - 1 || round_text[i] != round_text[i+1])
        $display("%s: k %0d..%0d: %s", run, start, round_k[i], round_text[i]);
    end
  endfunction

  task automatic test_cfg_disable_identity();
    localparam logic [31:0] SYNC_INTERVAL = 32'd400;
    localparam int K_FIRST = -10;
    localparam int K_LAST = 80;
    ident_t        old_id;
    ident_t        new_id;
    int            first;
    int            scan;
    longint        s1;
    longint        s2;
    longint        period;
    longint        target;
    longint        access;
    logic   [31:0] data;
    bit            err;
    string         text;
    string         run;
    int            outcome;
    run = "cfg_disable_identity";
    master_setup(SYNC_INTERVAL, 32'd0, 32'd0);
    foreach (old_id[i]) old_id[i] = '0;
    ident_draw(old_id, old_id);
    ident_write(old_id);
    period = 0;

    // the first round measures the Sync period, the others disable at SFD + k
    for (int k = K_FIRST - 1; k <= K_LAST; k++) begin
      first = captured.size();
      apb_write(VP_REG_CTRL, CTRL_MASTER | CTRL_ON);
      scan = first;
      wait_message(VP_MSG_SYNC, scan, 3 * SYNC_INTERVAL, s1);
      if (k < K_FIRST) begin
        wait_message(VP_MSG_SYNC, scan, 3 * SYNC_INTERVAL, s2);
        period = s2 - s1;
        $display("%s: Sync every %0d cycles", run, period);
        wait_cycles(150);
        apb_write(VP_REG_CTRL, CTRL_MASTER);
        target = s2;
        new_id = old_id;
      end else begin
        ident_draw(old_id, new_id);
        ident_write(new_id);
        ident_read_back(run, new_id);
        target = s1 + period;
        apb_timed(1'b1, VP_REG_CTRL, CTRL_MASTER, 4'hF, target + k - 1, data, err, access);
      end
      do wait_cycles(10); while (ref_index($time) < target + 150);

      // every frame since the enable, and what went out after the disable
      text = "";
      for (int i = first; i < captured.size(); i++) begin
        if (!frame_good(run, captured[i])) continue;
        outcome = ident_check(
            run,
            captured[i],
            old_id,
            new_id,
            k < K_FIRST ? "no disable" : $sformatf(
                "disable access cycle Sync %s", offset_text(k))
        );
        if (k >= K_FIRST && sfd_cycle(captured[i]) >= target - CHOICE_LEAD) begin
          if (captured[i].msg_type == VP_MSG_SYNC && sfd_cycle(captured[i]) != target)
            fail($sformatf(
                 "%s: %s, expected the Sync in cycle %0d", run, frame_name(captured[i]), target));
          if (text != "") text = {text, ", "};
          text = {text, message_name(captured[i].msg_type), " ", outcome_name(outcome)};
        end
      end
      if (k >= K_FIRST) begin
        if (k >= 0 && text == "")
          fail($sformatf("%s: no Sync in cycle %0d for k = %0d", run, target, k));
        if (text == "") text = "nothing sent";
        round_text.push_back(text);
        round_k.push_back(k);
        ident_write(old_id);
      end
    end
    round_summary(run);
  endtask

  // a slave's Delay_Req, the Sync placed so that the Delay_Req comes at a
  // known cycle
  task automatic test_cfg_disable_identity_slave();
    localparam int K_FIRST = -10;
    localparam int K_LAST = 36;
    ident_t         old_id;
    ident_t         new_id;
    int             first;
    int             scan;
    longint         latency;
    longint         edge_ps;
    longint         sfd;
    longint         target;
    longint         access;
    logic    [31:0] data;
    bit             err;
    string          text;
    string          run;
    int             outcome;
    sn_frame        f;
    run = "cfg_disable_identity_slave";
    bring_up();
    warm_up(4);
    drain();

    // the model does not follow a disable, so the frames are checked here alone
    sb_on = 1'b0;
    tx_check_on = 1'b0;
    capture_on = 1'b1;
    old_id = '{
        SLAVE_MAC[31:0],
        {16'd0, SLAVE_MAC[47:32]},
        SLAVE_ID[31:0],
        SLAVE_ID[63:32],
        {8'd0, DOMAIN, SLAVE_PORT},
        32'h00FD_00FD
    };
    ident_write(old_id);
    latency = 0;

    // the first round measures the Delay_Req latency from the Sync's SFD edge
    for (int k = K_FIRST - 1; k <= K_LAST; k++) begin
      first = captured.size();
      send_announce();
      wait_idle();
      new_id = old_id;
      if (k >= K_FIRST) begin
        ident_draw(old_id, new_id);
        ident_write(new_id);
        ident_read_back(run, new_id);
      end
      edge_ps = rx_edge_after($time + 8 * REF_PERIOD_PS);
      f = m.queue_sync(m.sync_seq, F_NONE, -1, $time);
      f.start_ps = edge_ps - 4 * REF_PERIOD_PS;
      f.sfd_lane = 1;
      m.sync_seq = (m.sync_seq + 1) & 16'hFFFF;
      if (k < K_FIRST) begin
        scan = first;
        wait_message(VP_MSG_DELAY_REQ, scan, 400, sfd);
        latency = sfd - ref_index(edge_ps);
        $display("%s: Delay_Req SFD %0d cycles after the Sync's SFD edge", run, latency);
        target = sfd;
        wait_cycles(60);
        apb_write(VP_REG_CTRL, CTRL_SLAVE);
      end else begin
        target = ref_index(edge_ps) + latency;
        apb_timed(1'b1, VP_REG_CTRL, CTRL_SLAVE, 4'hF, target + k - 1, data, err, access);
      end
      wait_idle();
      do wait_cycles(10); while (ref_index($time) < target + 80);

      text = "";
      for (int i = first; i < captured.size(); i++) begin
        if (!frame_good(run, captured[i])) continue;
        outcome = ident_check(
            run,
            captured[i],
            old_id,
            new_id,
            k < K_FIRST ? "no disable" : $sformatf(
                "disable access cycle Delay_Req %s", offset_text(k))
        );
        if (captured[i].msg_type != VP_MSG_DELAY_REQ)
          fail($sformatf("%s: %s sent by a slave", run, frame_name(captured[i])));
        else if (sfd_cycle(captured[i]) != target)
          fail($sformatf(
               "%s: %s, expected the Delay_Req in cycle %0d", run, frame_name(captured[i]), target
               ));
        if (text != "") text = {text, ", "};
        text = {text, message_name(captured[i].msg_type), " ", outcome_name(outcome)};
      end
      if (k >= K_FIRST) begin
        if (k >= 0 && text == "")
          fail($sformatf("%s: no Delay_Req in cycle %0d for k = %0d", run, target, k));
        if (text == "") text = "nothing sent";
        round_text.push_back(text);
        round_k.push_back(k);
      end
      ident_write(old_id);
      apb_write(VP_REG_CTRL, CTRL_SLAVE | CTRL_ON);
    end
    round_summary(run);
  endtask
