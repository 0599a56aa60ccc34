  // pacing of the testbench master, whose messages sn_master builds

  task automatic wait_sent(input sn_frame f);
    while (!f.sent) @(posedge clk_rx);
  endtask

  task automatic wait_idle();
    while (m.tx_q.size() > 0 || driver_busy) @(posedge clk_rx);
  endtask

  function automatic void send_announce(input int fault = F_NONE);
    m.send_announce($time, fault);
  endfunction

  function automatic void send_signaling(input int fault = F_NONE, input int epoch = -1);
    m.send_signaling(fault, epoch);
  endfunction

  // a sync edge asked for lands on the rx edge that launches its sfd word,
  // four rx cycles after the driver takes the frame
  longint last_sync_edge_ps;

  task automatic send_sync(input int seq, input int fault = F_NONE, input longint cf = -1,
                           input longint sfd_edge_ps = 0);
    sn_frame f;
    f = m.queue_sync(seq, fault, cf, $time);
    if (sfd_edge_ps > 0) f.start_ps = sfd_edge_ps - 4 * REF_PERIOD_PS;
    wait_sent(f);
    m.note_sync(f);
    last_sync_edge_ps = f.edge_ps;
  endtask

  function automatic void send_fup(input int seq, input int fault = F_NONE, input int epoch = -1,
                                   input longint t1_shift = 0);
    m.send_fup(seq, $time, fault, epoch, t1_shift);
  endfunction

  function automatic void send_dresp(input sn_dreq d, input int fault = F_NONE,
                                     input bit coarse = 1'b0, input int epoch = -1,
                                     input longint t4_shift = 0);
    m.send_dresp(d, $time, fault, coarse, epoch, t4_shift);
  endfunction

  task automatic wait_dreq(input int limit = 150);
    for (int i = 0; i < limit && dreq_q.size() == 0; i++) @(posedge clk_ref);
  endtask

  // answers every Delay_Req that comes within the wait
  task automatic answer_dreqs(input int limit = 150, input bit faults = 1'b1);
    wait_idle();
    wait_dreq(limit);
    while (dreq_q.size() > 0)
      send_dresp(dreq_q.pop_front(), faults ? m.draw_fault(VP_MSG_DELAY_RESP) : F_NONE);
    wait_idle();
  endtask

  task automatic exchange(input int index, input bit faults = 1'b1);
    if (index % 16 == 0) send_announce(faults ? m.draw_fault(VP_MSG_ANNOUNCE) : F_NONE);
    if (index % 4 == 0) send_signaling(faults ? m.draw_fault(VP_MSG_SIGNALING) : F_NONE);
    send_sync(m.sync_seq, faults ? m.draw_fault(VP_MSG_SYNC) : F_NONE);
    send_fup(m.sync_seq, faults ? m.draw_fault(VP_MSG_FOLLOW_UP) : F_NONE);
    answer_dreqs(150, faults);
    m.sync_seq = (m.sync_seq + 1) & 16'hFFFF;
  endtask
