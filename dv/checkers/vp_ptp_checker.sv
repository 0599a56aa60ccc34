// unit boundary: transmit stream, frame results and the record handshake
module vp_ptp_checker (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        tx_valid_o,
    input logic [15:0] tx_data_o,
    input logic        tx_sof_o,
    input logic        tx_eof_o,
    input logic [ 2:0] tx_tag_o,
    input logic        tx_ready_i,
    input logic        rec_valid_o,
    input logic        rec_ready_i,
    input logic [93:0] rec_t1_o,
    input logic [93:0] rec_t2_o,
    input logic [93:0] rec_t3_o,
    input logic [93:0] rec_t4_o,
    input logic [63:0] rec_cf_ms_o,
    input logic [63:0] rec_cf_sm_o,
    input logic [15:0] rec_seq_o,
    input logic [14:0] ptp_drop_o,
    input logic [10:0] ptp_evt_o
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  // a frame is open from its accepted sof word to its accepted eof word
  logic tx_open;
  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) tx_open <= 1'b0;
    else if (tx_valid_o && tx_ready_i) tx_open <= !tx_eof_o;
  end

  a_tx_line_rate :
  assert property (tx_open |-> tx_valid_o)
  else $error("transmit word missing inside a frame");

  a_tx_sof_only_first :
  assert property (tx_valid_o && tx_open |-> !tx_sof_o)
  else $error("sof inside an open frame");

  a_tx_first_is_sof :
  assert property (tx_valid_o && !tx_open |-> tx_sof_o)
  else $error("frame does not start with sof");

  a_tx_hold :
  assert property (tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(
      {tx_data_o, tx_sof_o, tx_eof_o, tx_tag_o}
  ))
  else $error("transmit word changed while waiting");

  a_rec_hold :
  assert property (rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      {rec_t1_o, rec_t2_o, rec_t3_o, rec_t4_o, rec_cf_ms_o, rec_cf_sm_o, rec_seq_o}
  ))
  else $error("record changed while offered");

  // one result per frame
  a_one_result :
  assert property ($onehot0({ptp_drop_o, ptp_evt_o[0]}))
  else $error("more than one result in a cycle");

  a_result_with_frame :
  assert property (ptp_evt_o[9] == |{ptp_drop_o, ptp_evt_o[0]})
  else $error("frame result and frame event disagree");

endmodule

// exchange assembler invariants
module vp_ptp_slave_checker (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        frm_done_i,
    input logic [15:0] frm_seq_i,
    input logic        ev_start,
    input logic        ev_stamp,
    input logic        ev_ann_to,
    input logic        ev_dr_to,
    input logic        ev_age_to,
    input logic        ev_release,
    input logic        ev_reject,
    input logic [ 1:0] outstanding,
    input logic [ 1:0] t1_ok_r,
    input logic [ 1:0] t3_ok_r,
    input logic [ 1:0] t4_ok_r,
    input logic        rel_slot,
    input logic        rel_master_ok,
    input logic        rel_epoch_ok,
    input logic        rel_coarse,
    input logic [15:0] rel_seq,
    input logic        cmt_found,
    input logic        cmt_restart,
    input logic        cmt_sync,
    input logic        active_i,
    input logic        hold_valid_r,
    input logic        stamp_arrives,
    input logic        want_slot,
    input logic [ 1:0] slot_clear,
    input logic [ 1:0] slot_fill,
    input logic [ 1:0] slot_t3,
    input logic [ 1:0] complete,
    input logic        rec_valid_o,
    input logic        rec_ready_i,
    input logic [15:0] rec_seq_o
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  a_one_outstanding :
  assert property ($countones(outstanding) <= 1)
  else $error("more than one Delay_Req outstanding");

  a_one_event :
  assert property ($onehot0(
      {frm_done_i, ev_start, ev_stamp, ev_ann_to, ev_dr_to, ev_age_to, ev_release || ev_reject}
  ))
  else $error("two assembler writers in one cycle");

  // the four parts of a released record come from one slot and one master epoch
  a_release_whole :
  assert property (ev_release |-> t1_ok_r[rel_slot] && t3_ok_r[rel_slot] && t4_ok_r[rel_slot] &&
      rel_master_ok && rel_epoch_ok && !rel_coarse)
  else $error("incomplete or mixed record released");

  a_stamp_not_lost :
  assert property (hold_valid_r && !ev_stamp |-> !stamp_arrives)
  else $error("transmit stamp overwrote a held one");

  a_stamp_before_request :
  assert property (ev_start |-> !hold_valid_r && !stamp_arrives)
  else $error("Delay_Req chosen while a transmit stamp was pending");

  // ghost owner of the request in flight and of the held stamp, stale once
  // its slot is freed or filled again
  logic flight_valid;
  logic flight_live;
  logic flight_slot;
  logic held_live;
  logic held_slot;
  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      flight_valid <= 1'b0;
      flight_live <= 1'b0;
      flight_slot <= 1'b0;
      held_live <= 1'b0;
      held_slot <= 1'b0;
    end else begin
      if (slot_clear[flight_slot] || slot_fill[flight_slot]) flight_live <= 1'b0;
      if (slot_clear[held_slot] || slot_fill[held_slot]) held_live <= 1'b0;
      if (ev_start) begin
        flight_valid <= 1'b1;
        flight_live  <= 1'b1;
        flight_slot  <= want_slot;
      end else if (stamp_arrives) begin
        flight_valid <= 1'b0;
        held_live <= flight_valid && flight_live &&
            !(slot_clear[flight_slot] || slot_fill[flight_slot]);
        held_slot <= flight_slot;
      end
    end
  end

  a_t3_owner :
  assert property (|slot_t3 |-> held_live && slot_t3[held_slot])
  else $error("t3 taken from another Delay_Req");

  // release order: sequenceIds increase until the master changes or restarts,
  // or until an accepted Sync is no longer newer than the last release
  logic        seq_valid;
  logic [15:0] seq_last;
  logic [15:0] seq_distance;
  logic [15:0] sync_distance;
  assign seq_distance  = rel_seq - seq_last;
  assign sync_distance = frm_seq_i - seq_last;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      seq_valid <= 1'b0;
      seq_last  <= 16'd0;
    end else if (cmt_found || cmt_restart || ev_ann_to || !active_i) begin
      seq_valid <= 1'b0;
    end else if (cmt_sync && (sync_distance == 16'd0 || sync_distance[15])) begin
      seq_valid <= 1'b0;
    end else if (ev_release) begin
      seq_valid <= 1'b1;
      seq_last  <= rel_seq;
    end
  end

  a_release_order :
  assert property (ev_release && seq_valid |-> seq_distance != 16'd0 && !seq_distance[15])
  else $error("release out of sequenceId order");

  // the record shown is the one released
  a_record_seq :
  assert property (ev_release |=> rec_valid_o && rec_seq_o == $past(rel_seq))
  else $error("record does not carry the released sequenceId");

  // One release per accepted Sync of a sequenceId. The set holds the releases
  // up to the previous cycle and is read and updated between the edges. The
  // check reads only the flag, because a property that names the set makes
  // the simulator copy the whole set in every cycle.
  bit          released_ids[int];
  logic        release_last;
  logic [15:0] release_seq_last;
  logic        sync_last;
  logic [15:0] sync_seq_last;
  logic        released_before;
  always_ff @(posedge clk_ref_i) begin
    release_last     <= rst_ref_n_i && ev_release;
    release_seq_last <= rel_seq;
    sync_last        <= rst_ref_n_i && (cmt_sync || cmt_restart);
    sync_seq_last    <= frm_seq_i;
  end

  always @(negedge clk_ref_i) begin
    if (!rst_ref_n_i) begin
      released_ids.delete();
    end else begin
      if (sync_last) released_ids.delete(int'(sync_seq_last));
      if (release_last) released_ids[int'(release_seq_last)] = 1'b1;
    end
    released_before = released_ids.exists(int'(rel_seq));
  end

  a_release_once :
  assert property (ev_release |-> !released_before)
  else $error("exchange released twice");

  // A complete slot is released or discarded within six cycles in which the
  // record output is free, with receive commits at least eight cycles apart.
  logic [3:0] complete_age[2];
  logic [3:0] commit_gap;
  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      complete_age[0] <= '0;
      complete_age[1] <= '0;
      commit_gap      <= 4'd8;
    end else begin
      commit_gap <= frm_done_i ? 4'd1 : (commit_gap == 4'd8 ? commit_gap : commit_gap + 1'b1);
      for (int slot = 0; slot < 2; slot++) begin
        if (!complete[slot] || (frm_done_i && commit_gap != 4'd8)) begin
          complete_age[slot] <= '0;
        end else if ((!rec_valid_o || rec_ready_i) && complete_age[slot] != 4'hF) begin
          complete_age[slot] <= complete_age[slot] + 1'b1;
        end
      end
    end
  end

  a_release_bound :
  assert property (complete_age[0] < 4'd6 && complete_age[1] < 4'd6)
  else $error("complete exchange neither released nor discarded within six cycles");

endmodule

module vp_ptp_master_checker (
    input logic       clk_ref_i,
    input logic       rst_ref_n_i,
    input logic [1:0] count_r
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  a_queue_bound :
  assert property (count_r <= 2'd2)
  else $error("Delay_Resp queue over two");

endmodule

// builder: the fields of a frame hold from its pick cycle to its last word
module vp_ptp_tx_checker #(
    parameter int FRAME_BITS = 672
) (
    input logic                  clk_ref_i,
    input logic                  rst_ref_n_i,
    input logic                  busy_r,
    input logic [FRAME_BITS-1:0] frame,
    input logic                  tx_valid_o,
    input logic                  tx_eof_o,
    input logic                  tx_ready_i
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  a_frame_hold :
  assert property (busy_r && !(tx_valid_o && tx_ready_i && tx_eof_o) |=> $stable(frame))
  else $error("frame field changed while the frame is sent");

endmodule

bind vp_ptp vp_ptp_checker u_ptp_checker (.*);

bind vp_ptp_tx vp_ptp_tx_checker #(
    .FRAME_BITS(FRAME_BITS)
) u_tx_checker (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .busy_r     (busy_r),
    .frame      (frame),
    .tx_valid_o (tx_valid_o),
    .tx_eof_o   (tx_eof_o),
    .tx_ready_i (tx_ready_i)
);

bind vp_ptp_slave vp_ptp_slave_checker u_slave_checker (
    .clk_ref_i    (clk_ref_i),
    .rst_ref_n_i  (rst_ref_n_i),
    .frm_done_i   (frm_done_i),
    .frm_seq_i    (frm_seq_i),
    .ev_start     (ev_start),
    .ev_stamp     (ev_stamp),
    .ev_ann_to    (ev_ann_to),
    .ev_dr_to     (ev_dr_to),
    .ev_age_to    (ev_age_to),
    .ev_release   (ev_release),
    .ev_reject    (ev_reject),
    .outstanding  (outstanding),
    .t1_ok_r      (t1_ok_r),
    .t3_ok_r      (t3_ok_r),
    .t4_ok_r      (t4_ok_r),
    .rel_slot     (rel_slot),
    .rel_master_ok(rel_master_ok),
    .rel_epoch_ok (rel_epoch_ok),
    .rel_coarse   (rel_coarse),
    .rel_seq      (seq_r[rel_slot]),
    .cmt_found    (cmt_found),
    .cmt_restart  (cmt_restart),
    .cmt_sync     (cmt_sync),
    .active_i     (active_i),
    .hold_valid_r (hold_valid_r),
    .stamp_arrives(stamp_arrives),
    .want_slot    (want_slot),
    .slot_clear   (slot_clear),
    .slot_fill    (slot_fill),
    .slot_t3      (slot_t3),
    .complete     (complete),
    .rec_valid_o  (rec_valid_o),
    .rec_ready_i  (rec_ready_i),
    .rec_seq_o    (rec_seq_o)
);

bind vp_ptp_master vp_ptp_master_checker u_master_checker (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .count_r    (count_r)
);
