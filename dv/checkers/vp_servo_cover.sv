// states of both machines, holdover causes and their exits, steps
module vp_servo_fsm_cover (
    input logic       clk_ref_i,
    input logic       rst_ref_n_i,
    input logic [3:0] mstate_r,
    input logic [1:0] hstate_r,
    input logic       master_mode_r,
    input logic [4:0] hold_mask_r,
    input logic       step_req_r
);

  `include "vp_servo_defs.vh"

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  // main machine entries
  c_enter_idle : cover property (mstate_r != VP_SRV_IDLE ##1 mstate_r == VP_SRV_IDLE);
  c_enter_wait_helper : cover property (
      mstate_r != VP_SRV_WAIT_HELPER ##1 mstate_r == VP_SRV_WAIT_HELPER);
  c_enter_freq : cover property (mstate_r != VP_SRV_FREQ ##1 mstate_r == VP_SRV_FREQ);
  c_enter_settle : cover property (mstate_r != VP_SRV_SETTLE ##1 mstate_r == VP_SRV_SETTLE);
  c_enter_step : cover property (mstate_r != VP_SRV_STEP ##1 mstate_r == VP_SRV_STEP);
  c_enter_track : cover property (mstate_r != VP_SRV_TRACK ##1 mstate_r == VP_SRV_TRACK);
  c_enter_holdover : cover property (
      mstate_r != VP_SRV_HOLDOVER ##1 mstate_r == VP_SRV_HOLDOVER);
  c_enter_relock : cover property (mstate_r != VP_SRV_RELOCK ##1 mstate_r == VP_SRV_RELOCK);
  c_enter_free : cover property (mstate_r != VP_SRV_FREE ##1 mstate_r == VP_SRV_FREE);
  c_enter_ext_freq : cover property (
      mstate_r != VP_SRV_EXT_FREQ ##1 mstate_r == VP_SRV_EXT_FREQ);
  c_enter_ext_settle : cover property (
      mstate_r != VP_SRV_EXT_SETTLE ##1 mstate_r == VP_SRV_EXT_SETTLE);
  c_enter_ext_step : cover property (
      mstate_r != VP_SRV_EXT_STEP ##1 mstate_r == VP_SRV_EXT_STEP);

  // helper machine entries
  c_helper_off : cover property (hstate_r != VP_HLP_OFF ##1 hstate_r == VP_HLP_OFF);
  c_helper_freq : cover property (hstate_r != VP_HLP_FREQ ##1 hstate_r == VP_HLP_FREQ);
  c_helper_phase : cover property (hstate_r != VP_HLP_PHASE ##1 hstate_r == VP_HLP_PHASE);
  c_helper_locked : cover property (hstate_r != VP_HLP_LOCKED ##1 hstate_r == VP_HLP_LOCKED);

  // holdover causes at entry, kept until the exit
  logic       hold_prev;
  logic [4:0] entry_mask;
  wire        hold_now = mstate_r == VP_SRV_HOLDOVER;
  wire        hold_entry = hold_now && !hold_prev;
  wire        hold_exit = hold_prev && !hold_now &&
      (mstate_r == VP_SRV_RELOCK || mstate_r == VP_SRV_EXT_FREQ);

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      hold_prev  <= 1'b0;
      entry_mask <= '0;
    end else begin
      hold_prev <= hold_now;
      if (hold_entry) entry_mask <= hold_mask_r;
    end
  end

  c_hold_link : cover property (hold_entry && hold_mask_r[VP_HOLD_LINK]);
  c_hold_master : cover property (hold_entry && hold_mask_r[VP_HOLD_MASTER]);
  c_hold_helper : cover property (hold_entry && hold_mask_r[VP_HOLD_HELPER]);
  c_hold_slip : cover property (hold_entry && hold_mask_r[VP_HOLD_SLIP]);
  c_hold_ext : cover property (hold_entry && hold_mask_r[VP_HOLD_EXT]);
  c_exit_link : cover property (hold_exit && entry_mask[VP_HOLD_LINK]);
  c_exit_master : cover property (hold_exit && entry_mask[VP_HOLD_MASTER]);
  c_exit_helper_slave : cover property (hold_exit && entry_mask[VP_HOLD_HELPER] && !master_mode_r);
  c_exit_helper_master : cover property (hold_exit && entry_mask[VP_HOLD_HELPER] && master_mode_r);
  c_exit_slip : cover property (hold_exit && entry_mask[VP_HOLD_SLIP]);
  c_exit_ext : cover property (hold_exit && entry_mask[VP_HOLD_EXT]);

  // step requests
  c_step_acquire : cover property ($rose(step_req_r) && mstate_r == VP_SRV_STEP);
  c_step_ext_acquire : cover property ($rose(step_req_r) && mstate_r == VP_SRV_EXT_STEP);
  c_step_track : cover property (
      $rose(step_req_r) && (mstate_r == VP_SRV_TRACK || mstate_r == VP_SRV_RELOCK));

endmodule

// anti-windup of either loop
module vp_servo_loop_cover (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        start_i,
    input logic        hold_integ,
    input logic        lim_hi_i,
    input logic        lim_lo_i
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  c_windup_high : cover property (start_i && hold_integ && lim_hi_i);
  c_windup_low : cover property (start_i && hold_integ && lim_lo_i);

endmodule

bind vp_servo_fsm vp_servo_fsm_cover u_fsm_cover (
    .clk_ref_i    (clk_ref_i),
    .rst_ref_n_i  (rst_ref_n_i),
    .mstate_r     (mstate_r),
    .hstate_r     (hstate_r),
    .master_mode_r(master_mode_r),
    .hold_mask_r  (hold_mask_r),
    .step_req_r   (step_req_r)
);

bind vp_servo_loop vp_servo_loop_cover u_loop_cover (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .start_i    (start_i),
    .hold_integ (hold_integ),
    .lim_hi_i   (lim_hi_i),
    .lim_lo_i   (lim_lo_i)
);
