// trim, steps across a second, set meeting a step, pps sources
module vp_tod_cover (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic [20:0] trim_r,
    input logic        trim_high,
    input logic        trim_low,
    input logic        apply,
    input logic        apply_set,
    input logic [47:0] sec_r,
    input logic [47:0] sec_next,
    input logic        sw_set_req_i,
    input logic        sw_step_req_i,
    input logic        srv_step_req_i,
    input logic        second_cross,
    input logic        due_reached
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_ref_n_i);

  c_trim_positive : cover property (!trim_r[20] && trim_r != '0);
  c_trim_negative : cover property (trim_r[20]);
  c_trim_clamp_high : cover property (trim_high);
  c_trim_clamp_low : cover property (trim_low);

  c_step_forward_second : cover property (apply && !apply_set && sec_next > sec_r);
  c_step_back_second : cover property (apply && !apply_set && sec_next < sec_r);
  c_set_with_sw_step : cover property (sw_set_req_i && sw_step_req_i);
  c_set_with_servo_step : cover property (sw_set_req_i && srv_step_req_i);

  c_pps_second : cover property (second_cross);
  c_pps_period : cover property (due_reached);

endmodule

bind vp_tod vp_tod_cover u_tod_cover (
    .clk_ref_i     (clk_ref_i),
    .rst_ref_n_i   (rst_ref_n_i),
    .trim_r        (trim_r),
    .trim_high     (trim_high),
    .trim_low      (trim_low),
    .apply         (apply),
    .apply_set     (apply_set),
    .sec_r         (sec_r),
    .sec_next      (sec_next),
    .sw_set_req_i  (sw_set_req_i),
    .sw_step_req_i (sw_step_req_i),
    .srv_step_req_i(srv_step_req_i),
    .second_cross  (second_cross),
    .due_reached   (due_reached)
);
