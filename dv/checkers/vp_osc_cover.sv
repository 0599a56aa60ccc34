// clamp, slew and replacement on both dacs, spi modes, ref reset in a frame
module vp_osc_cover (
    input logic        clk_ref_i,
    input logic        rst_por_n_i,
    input logic        rst_ref_n_i,
    input logic        loc_new,
    input logic        loc_take,
    input logic        loc_wait_r,
    input logic [15:0] loc_wait_code_r,
    input logic [15:0] loc_min_r,
    input logic [15:0] loc_max_r,
    input logic [15:0] loc_slew_r,
    input logic [15:0] loc_last_o,
    input logic        loc_busy,
    input logic        hlp_new,
    input logic        hlp_take,
    input logic        hlp_wait_r,
    input logic [15:0] hlp_wait_code_r,
    input logic [15:0] hlp_min_r,
    input logic [15:0] hlp_max_r,
    input logic [15:0] hlp_slew_r,
    input logic [15:0] hlp_last_o,
    input logic        hlp_busy,
    input logic        loc_start,
    input logic [ 1:0] spi_mode_r
);

  default clocking cb @(posedge clk_ref_i);
  endclocking
  default disable iff (!rst_por_n_i);

  // the code a take loads, clamped to the limits before the slew
  function automatic logic [15:0] clamp(logic [15:0] code, logic [15:0] low, logic [15:0] high);
    return code > high ? high : code < low ? low : code;
  endfunction

  wire [15:0] loc_clamped = clamp(loc_wait_code_r, loc_min_r, loc_max_r);
  wire [15:0] hlp_clamped = clamp(hlp_wait_code_r, hlp_min_r, hlp_max_r);

  c_loc_clamp_high : cover property (loc_take && loc_wait_code_r > loc_max_r);
  c_loc_clamp_low : cover property (loc_take && loc_wait_code_r < loc_min_r);
  c_loc_slew_up : cover property (
      loc_take && 17'(loc_clamped) > 17'(loc_last_o) + 17'(loc_slew_r));
  c_loc_slew_down : cover property (
      loc_take && 17'(loc_clamped) + 17'(loc_slew_r) < 17'(loc_last_o));
  c_hlp_clamp_high : cover property (hlp_take && hlp_wait_code_r > hlp_max_r);
  c_hlp_clamp_low : cover property (hlp_take && hlp_wait_code_r < hlp_min_r);
  c_hlp_slew_up : cover property (
      hlp_take && 17'(hlp_clamped) > 17'(hlp_last_o) + 17'(hlp_slew_r));
  c_hlp_slew_down : cover property (
      hlp_take && 17'(hlp_clamped) + 17'(hlp_slew_r) < 17'(hlp_last_o));

  // a newer request replaces one still waiting for its frame
  c_loc_replaced : cover property (loc_new && loc_wait_r && !loc_take && rst_ref_n_i);
  c_hlp_replaced : cover property (hlp_new && hlp_wait_r && !hlp_take && rst_ref_n_i);

  c_spi_mode_0 : cover property (loc_start && spi_mode_r == 2'd0);
  c_spi_mode_1 : cover property (loc_start && spi_mode_r == 2'd1);
  c_spi_mode_2 : cover property (loc_start && spi_mode_r == 2'd2);
  c_spi_mode_3 : cover property (loc_start && spi_mode_r == 2'd3);

  c_ref_reset_in_frame : cover property (!rst_ref_n_i && (loc_busy || hlp_busy));

endmodule

bind vp_osc vp_osc_cover u_osc_cover (
    .clk_ref_i      (clk_ref_i),
    .rst_por_n_i    (rst_por_n_i),
    .rst_ref_n_i    (rst_ref_n_i),
    .loc_new        (loc_new),
    .loc_take       (loc_take),
    .loc_wait_r     (loc_wait_r),
    .loc_wait_code_r(loc_wait_code_r),
    .loc_min_r      (loc_min_r),
    .loc_max_r      (loc_max_r),
    .loc_slew_r     (loc_slew_r),
    .loc_last_o     (loc_last_o),
    .loc_busy       (loc_busy),
    .hlp_new        (hlp_new),
    .hlp_take       (hlp_take),
    .hlp_wait_r     (hlp_wait_r),
    .hlp_wait_code_r(hlp_wait_code_r),
    .hlp_min_r      (hlp_min_r),
    .hlp_max_r      (hlp_max_r),
    .hlp_slew_r     (hlp_slew_r),
    .hlp_last_o     (hlp_last_o),
    .hlp_busy       (hlp_busy),
    .loc_start      (loc_start),
    .spi_mode_r     (spi_mode_r)
);
