module vp_servo_checker (
    input wire        clk_ref_i,
    input wire        rst_ref_n_i,
    input wire        busy_r,
    input wire        step_req_o,
    input wire        step_ack_i,
    input wire [ 3:0] mstate_r,
    input wire [39:0] integ_hlp_r,
    input wire [39:0] integ_loc_r
);

  `include "vp_servo_defs.vh"

  logic [8:0] busy_cycles;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) busy_cycles <= '0;
    else if (!busy_r) busy_cycles <= '0;
    else if (busy_cycles != 9'h1FF) busy_cycles <= busy_cycles + 1'b1;
  end

  // every update ends within VP_UPDATE_CYCLES
  a_update_bound :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
    busy_cycles < VP_UPDATE_CYCLES - 1);

  // step request held until its acknowledge
  a_step_held :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
    step_req_o && !step_ack_i |=> step_req_o);

  a_step_states :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) $rose(
      step_req_o
  ) |-> $past(
      mstate_r
  ) == VP_SRV_STEP || $past(
      mstate_r
  ) == VP_SRV_TRACK || $past(
      mstate_r
  ) == VP_SRV_RELOCK || $past(
      mstate_r
  ) == VP_SRV_EXT_STEP);

  // saturating integrators never jump across the wrap
  a_hlp_no_wrap :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) !($past(
      integ_hlp_r[39:38]
  ) == 2'b01 && integ_hlp_r[39:38] == 2'b10) && !($past(
      integ_hlp_r[39:38]
  ) == 2'b10 && integ_hlp_r[39:38] == 2'b01));

  a_loc_no_wrap :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) !($past(
      integ_loc_r[39:38]
  ) == 2'b01 && integ_loc_r[39:38] == 2'b10) && !($past(
      integ_loc_r[39:38]
  ) == 2'b10 && integ_loc_r[39:38] == 2'b01));

endmodule

bind vp_servo vp_servo_checker u_vp_servo_checker (
    .clk_ref_i  (clk_ref_i),
    .rst_ref_n_i(rst_ref_n_i),
    .busy_r     (busy_r),
    .step_req_o (step_req_o),
    .step_ack_i (step_ack_i),
    .mstate_r   (mstate),
    .integ_hlp_r(integ_hlp),
    .integ_loc_r(integ_loc)
);
