module vp_dmtd_checker (
    input logic       clk_dmtd_i,
    input logic       rst_dmtd_n_i,
    input logic       clk_ref_i,
    input logic       rst_ref_n_i,
    input logic       ref_edge,
    input logic       rx_sample,
    input logic       rx_edge,
    input logic       link_d,
    input logic       locked_d,
    input logic       rx_valid,
    input logic       ext_valid,
    input logic       stage_pend_r,
    input logic       smp_push,
    input logic       smp_up,
    input logic       smp_take,
    input logic       link_up_i,
    input logic       hlp_locked_i,
    input logic [7:0] link_epoch_i,
    input logic [7:0] x_rx_epoch,
    input logic       x_rx_valid,
    input logic       rx_avg_valid_o,
    input logic       dmtd_up_o
);

  // random initial state is only settled once time has advanced past zero
  bit started = 1'b0;
  initial #1 started = 1'b1;

  // one sample per ref beat
  a_sample_per_ref_edge :
  assert property (@(posedge clk_dmtd_i) disable iff (!rst_dmtd_n_i || !started) ref_edge |-> ##2 rx_sample);

  a_sample_only_after_ref_edge :
  assert property (@(posedge clk_dmtd_i) disable iff (!rst_dmtd_n_i || !started)
      rx_sample |-> $past(ref_edge, 2));

  a_ref_edges_apart :
  assert property (@(posedge clk_dmtd_i) disable iff (!rst_dmtd_n_i || !started) ref_edge |=> !ref_edge);

  a_rx_edges_apart :
  assert property (@(posedge clk_dmtd_i) disable iff (!rst_dmtd_n_i || !started) rx_edge |=> !rx_edge);

  a_push_only_pending :
  assert property (@(posedge clk_dmtd_i) disable iff (!rst_dmtd_n_i || !started) smp_push |-> stage_pend_r);

  // link-down and helper unlock clear the averages in the same cycle
  a_link_down_clears :
  assert property (@(posedge clk_dmtd_i) disable iff (!rst_dmtd_n_i || !started) !link_d |=> !rx_valid);

  a_unlock_clears :
  assert property (@(posedge clk_dmtd_i) disable iff (!rst_dmtd_n_i || !started)
      !locked_d |=> !rx_valid && !ext_valid);

  // ref side gating
  a_rx_valid_gated :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      rx_avg_valid_o |-> $past(
      x_rx_valid && link_up_i && hlp_locked_i && (x_rx_epoch == link_epoch_i)
  ));

  a_down_with_crossing :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started) !smp_up |=> !dmtd_up_o);

  a_no_sample_while_down :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started) !smp_up |-> !smp_take);

endmodule

module vp_dmtd_stamp_checker #(
    parameter int LOG2 = 14
) (
    input logic            clk_ref_i,
    input logic            rst_ref_n_i,
    input logic [LOG2+3:0] rx_avg_o,
    input logic            rx_avg_valid_o,
    input logic [     7:0] rx_avg_epoch_o,
    input logic            dmtd_up_o,
    input logic            rx_stamp_fine_o,
    input logic [     1:0] rx_stamp_sel_o,
    input logic [LOG2+5:0] rx_stamp_phase_o,
    input logic [     7:0] rx_stamp_epoch_o
);

  localparam longint N = longint'(1) << LOG2;
  localparam longint QUARTER = 4 * N;
  localparam longint DEV_MAX = N / 4;

  // random initial state is only settled once time has advanced past zero
  bit started = 1'b0;
  initial #1 started = 1'b1;

  longint phase;
  longint low;
  assign phase = longint'($signed(rx_stamp_phase_o));
  assign low   = longint'(rx_stamp_sel_o) * QUARTER;

  a_stamp_zero_when_coarse :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      !rx_stamp_fine_o |-> rx_stamp_sel_o == 2'b00 && rx_stamp_phase_o == '0 &&
      rx_stamp_epoch_o == 8'd0);

  a_stamp_phase_range :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      rx_stamp_fine_o |-> phase >= -DEV_MAX && phase <= 16 * N + DEV_MAX - 1);

  // the capture choice is the quarter of the newest phase, within D_MAX of the stamp phase
  a_stamp_sel_near_phase :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      rx_stamp_fine_o |-> phase >= low - DEV_MAX && phase <= low + QUARTER - 16 + DEV_MAX);

  // the stamp phase is the previous average, unwrapped
  a_stamp_is_average :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      rx_stamp_fine_o |-> (phase - longint'($past(rx_avg_o))) % (16 * N) == 0);

  a_stamp_falls_with_average :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      !rx_avg_valid_o |=> !rx_stamp_fine_o);

  a_stamp_epoch :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      rx_stamp_fine_o |-> rx_stamp_epoch_o == $past(rx_avg_epoch_o));

  a_stamp_needs_dmtd :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i || !started)
      !dmtd_up_o |=> ##1 !rx_stamp_fine_o);

endmodule

// rule F5 and the calm run, from the ports of vp_dmtd_stamp
module vp_dmtd_calm_checker #(
    parameter int LOG2 = 14,
    parameter int STEP = 156
) (
    input logic        clk_i,
    input logic        rst_n_i,
    input logic        smp_valid_i,
    input logic        smp_ref_slip_i,
    input logic        smp_rx_ok_i,
    input logic        smp_rx_slip_i,
    input logic        dmtd_up_i,
    input logic        avg_valid_i,
    input logic [15:0] loc_last_i,
    input logic        stamp_fine_o,
    input logic        stamp_calm_o
);

  localparam longint N = longint'(1) << LOG2;
  localparam longint AGE_MAX = 3 * N;
  localparam longint CALM_RUN = 6 * (N + 1);

  // random initial state is only settled once time has advanced past zero
  bit started = 1'b0;
  initial #1 started = 1'b1;

  // own copy of the newest record's code, age, calm count and moved flag
  logic take;
  logic slip;
  logic lost;
  logic avg_valid_q;
  logic [15:0] code_q;
  logic moved_q;
  int calm_q;
  int wait_q;
  int records_q;
  longint age_q;
  longint run_q;
  longint step;
  logic code_ok;
  logic f5;

  assign take = smp_valid_i && smp_rx_ok_i && !smp_rx_slip_i && !smp_ref_slip_i;
  assign slip = smp_valid_i && smp_rx_ok_i && (smp_rx_slip_i || smp_ref_slip_i);
  assign lost = !dmtd_up_i || (avg_valid_q && !avg_valid_i);
  assign step = longint'(loc_last_i) - longint'(code_q);
  assign code_ok = step <= STEP && step >= -STEP;
  assign f5 = calm_q == 2 && code_ok && !moved_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      avg_valid_q <= 1'b0;
      code_q <= '0;
      moved_q <= 1'b0;
      calm_q <= 0;
      wait_q <= 0;
      records_q <= 2;
      age_q <= AGE_MAX + 1;
      run_q <= 0;
    end else begin
      avg_valid_q <= avg_valid_i;
      if (take) code_q <= loc_last_i;
      moved_q <= !take && (moved_q || !code_ok);
      if (!code_ok) wait_q <= take ? 2 : 3;
      else if (take && wait_q > 0) wait_q <= wait_q - 1;
      if (take && !code_ok) records_q <= 0;
      else if (take && records_q < 2) records_q <= records_q + 1;
      if (lost || slip || (take && (!code_ok || moved_q))) calm_q <= 0;
      else if (take && calm_q < 2) calm_q <= calm_q + 1;
      if (take) age_q <= 0;
      else if (age_q <= AGE_MAX) age_q <= age_q + 1;
      run_q <= !f5 ? 0 : (run_q < CALM_RUN) ? run_q + 1 : CALM_RUN;
    end
  end

  // fine needs F2 and F5 in the previous cycle
  a_fine_needs_age :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started)
      stamp_fine_o |-> $past(age_q) <= AGE_MAX);

  a_fine_needs_f5 :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started) stamp_fine_o |-> $past(f5));

  // a load step above the limit drops fine and calm in the next cycle
  a_step_drops_fine :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started)
      !code_ok |=> !stamp_fine_o && !stamp_calm_o);

  // after a large step at a record, fine low through the second record after it
  // records_q counts them because Verilator 5.052 misses a goto match in the first cycle
  // after |=> and would then wait for a third record.
  a_step_record_waits :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started)
      records_q < 2 |-> !stamp_fine_o);

  // a large load, returned or not, keeps fine low until the third record after it
  a_load_waits_three_records :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started)
      stamp_fine_o |-> $past(wait_q) == 0);

  // calm is high exactly after a full run of F5
  a_calm_after_run :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started)
      stamp_calm_o == (run_q == CALM_RUN));

  a_calm_drops_with_loss :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started)
      lost || slip |=> ##1 !stamp_calm_o);

endmodule

module vp_dmtd_avg_checker (
    input logic       clk_i,
    input logic       rst_n_i,
    input logic       clear_i,
    input logic [3:0] avg_log2_i,
    input logic       in_valid_i,
    input logic       valid_o
);

  // random initial state is only settled once time has advanced past zero
  bit started = 1'b0;
  initial #1 started = 1'b1;

  int unsigned accepted;

  // phases accepted since the last clearing event
  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) accepted <= 0;
    else if (clear_i) accepted <= 0;
    else if (in_valid_i && accepted < 32'hFFFF_FFFF) accepted <= accepted + 1;
  end

  a_valid_after_full_block :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started)
      valid_o |-> accepted >= (32'd1 << avg_log2_i));

  a_clear_drops_valid :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started) clear_i |=> !valid_o);

endmodule

module vp_dmtd_chan_checker #(
    parameter int HYST_W = 8
) (
    input logic              clk_i,
    input logic              rst_n_i,
    input logic              run_i,
    input logic              sample_en_i,
    input logic [HYST_W-1:0] hyst_i,
    input logic [HYST_W-1:0] run_r,
    input logic              open_r,
    input logic              edge_o
);

  // random initial state is only settled once time has advanced past zero
  bit started = 1'b0;
  initial #1 started = 1'b1;

  // H as the channel's last sample used it, 0 acting as 1. A change of H
  // reaches the run count only at the next sample, which the ext channel
  // takes once every 25 cycles.
  logic [HYST_W-1:0] hyst_used;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) hyst_used <= HYST_W'(1);
    else if (run_i && sample_en_i) hyst_used <= (hyst_i == '0) ? HYST_W'(1) : hyst_i;
  end

  a_run_below_hysteresis :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started) run_r < hyst_used)
  else $error("run count %0d at H %0d of the last sample", run_r, hyst_used);

  a_no_window_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started) !run_i |=> !open_r);

  a_rising_edges_apart :
  assert property (@(posedge clk_i) disable iff (!rst_n_i || !started) edge_o |=> !edge_o);

endmodule

bind vp_dmtd vp_dmtd_checker u_dmtd_checker (
    .clk_dmtd_i    (clk_dmtd_i),
    .rst_dmtd_n_i  (rst_dmtd_n_i),
    .clk_ref_i     (clk_ref_i),
    .rst_ref_n_i   (rst_ref_n_i),
    .ref_edge      (ref_edge),
    .rx_sample     (rx_sample),
    .rx_edge       (rx_edge),
    .link_d        (link_d),
    .locked_d      (locked_d),
    .rx_valid      (rx_valid),
    .ext_valid     (ext_valid),
    .stage_pend_r  (stage_pend_r),
    .smp_push      (smp_push),
    .smp_up        (smp_up),
    .smp_take      (smp_take),
    .link_up_i     (link_up_i),
    .hlp_locked_i  (hlp_locked_i),
    .link_epoch_i  (link_epoch_i),
    .x_rx_epoch    (x_rx_epoch),
    .x_rx_valid    (x_rx_valid),
    .rx_avg_valid_o(rx_avg_valid_o),
    .dmtd_up_o     (dmtd_up_o)
);

bind vp_dmtd vp_dmtd_stamp_checker #(
    .LOG2(VP_DMTD_LOG2)
) u_stamp_checker (
    .clk_ref_i       (clk_ref_i),
    .rst_ref_n_i     (rst_ref_n_i),
    .rx_avg_o        (rx_avg_o),
    .rx_avg_valid_o  (rx_avg_valid_o),
    .rx_avg_epoch_o  (rx_avg_epoch_o),
    .dmtd_up_o       (dmtd_up_o),
    .rx_stamp_fine_o (rx_stamp_fine_o),
    .rx_stamp_sel_o  (rx_stamp_sel_o),
    .rx_stamp_phase_o(rx_stamp_phase_o),
    .rx_stamp_epoch_o(rx_stamp_epoch_o)
);

bind vp_dmtd_stamp vp_dmtd_calm_checker #(
    .LOG2(VP_DMTD_LOG2),
    .STEP(VP_STAMP_STEP)
) u_calm_checker (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .smp_valid_i   (smp_valid_i),
    .smp_ref_slip_i(smp_ref_slip_i),
    .smp_rx_ok_i   (smp_rx_ok_i),
    .smp_rx_slip_i (smp_rx_slip_i),
    .dmtd_up_i     (dmtd_up_i),
    .avg_valid_i   (avg_valid_i),
    .loc_last_i    (loc_last_i),
    .stamp_fine_o  (stamp_fine_o),
    .stamp_calm_o  (stamp_calm_o)
);

bind vp_dmtd_avg vp_dmtd_avg_checker u_avg_checker (
    .clk_i     (clk_i),
    .rst_n_i   (rst_n_i),
    .clear_i   (clear_i),
    .avg_log2_i(avg_log2_i),
    .in_valid_i(in_valid_i),
    .valid_o   (valid_o)
);

bind vp_dmtd_chan vp_dmtd_chan_checker #(
    .HYST_W(VP_HYST_W)
) u_chan_checker (
    .clk_i      (clk_i),
    .rst_n_i    (rst_n_i),
    .run_i      (run_i),
    .sample_en_i(sample_en_i),
    .hyst_i     (hyst_i),
    .run_r      (run_r),
    .open_r     (open_r),
    .edge_o     (edge_o)
);
