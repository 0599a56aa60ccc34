module vp_osc_spi_checker #(
    parameter logic [15:0] RESET_CODE = 16'h8000
) (
    input wire        clk_ref_i,
    input wire        rst_por_n_i,
    input wire        ref_up_i,
    input wire        take_o,
    input wire        start_r,
    input wire [15:0] code_r,
    input wire [15:0] last_r,
    input wire [15:0] min_i,
    input wire [15:0] max_i,
    input wire [15:0] slew_i,
    input wire [ 1:0] mode_r,
    input wire [ 7:0] div_r,
    input wire        sclk_o,
    input wire        cs_n_o
);

  logic [ 5:0] sclk_edges;
  logic [15:0] cs_low_cycles;
  logic [15:0] min_at_take;
  logic [15:0] max_at_take;
  logic [15:0] slew_at_take;
  logic        sclk_last;

  always_ff @(posedge clk_ref_i) begin
    sclk_last <= sclk_o;
    if (take_o) begin
      min_at_take  <= min_i;
      max_at_take  <= max_i;
      slew_at_take <= slew_i;
    end
    if (cs_n_o) begin
      sclk_edges    <= '0;
      cs_low_cycles <= '0;
    end else begin
      cs_low_cycles <= cs_low_cycles + 1'b1;
      if (sclk_o != sclk_last) sclk_edges <= sclk_edges + 1'b1;
    end
  end

  function automatic logic [16:0] distance(input logic [15:0] a, input logic [15:0] b);
    return (a > b) ? {1'b0, a - b} : {1'b0, b - a};
  endfunction

  // last code loaded into the shifter
  logic [15:0] sent;
  always_ff @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      sent <= RESET_CODE;
    end else if (start_r) begin
      sent <= code_r;
    end
  end

  // a minimum above the maximum leaves the maximum alone
  logic [15:0] low_at_take;
  logic        within_clamp;
  logic        toward_clamp;
  assign low_at_take = (min_at_take > max_at_take) ? max_at_take : min_at_take;
  assign within_clamp = code_r >= low_at_take && code_r <= max_at_take;
  assign toward_clamp = (sent < low_at_take && code_r >= sent) ||
      (sent > max_at_take && code_r <= sent);

  // slew against the last code sent, clamp unless the slew still holds the
  // code on its way into the clamp
  a_slew :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) start_r |-> distance(
      code_r, sent
  ) <= {1'b0, slew_at_take});

  a_clamp :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i)
    start_r |-> within_clamp || (toward_clamp && distance(
      code_r, sent
  ) == {1'b0, slew_at_take}));

  a_last_is_sent :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) last_r == sent);

  // sixteen sclk periods, divider and mode held for the frame
  a_sixteen_periods :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) $rose(
      cs_n_o
  ) |-> sclk_edges == 6'd32);

  a_frame_length :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) $rose(
      cs_n_o
  ) |-> cs_low_cycles == 16'd32 * div_r + 16'd2);

  a_mode_held :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) (!cs_n_o && $past(
      !cs_n_o
  )) |-> $stable(
      mode_r
  ) && $stable(
      div_r
  ));

  a_sclk_idle_at_cs :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) ($fell(
      cs_n_o
  ) || $rose(
      cs_n_o
  )) |-> sclk_o == mode_r[1]);

  // no frame starts from a decision taken while the ref domain was in reset
  a_no_load_in_reset :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) start_r |-> $past(ref_up_i));

  a_take_idle :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) take_o |=> start_r ##1 !cs_n_o);

endmodule

module vp_osc_checker (
    input wire        clk_ref_i,
    input wire        rst_por_n_i,
    input wire        rst_ref_n_i,
    input wire        loc_wait_r,
    input wire        hlp_wait_r,
    input wire        spi_busy_o,
    input wire        dac_loc_cs_n_o,
    input wire        dac_hlp_cs_n_o,
    input wire        osc_evt_spi_o,
    input wire        avg_load_r,
    input wire        avg_seed_r,
    input wire [31:0] avg_r,
    input wire [15:0] loc_last_o
);

  a_wait_cleared_in_reset :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i)
    !rst_ref_n_i |=> !loc_wait_r && !hlp_wait_r);

  a_busy_covers_frames :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i)
    (!dac_loc_cs_n_o || !dac_hlp_cs_n_o) |-> spi_busy_o);

  a_event_per_frame :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i) ($rose(
      dac_loc_cs_n_o
  ) || $rose(
      dac_hlp_cs_n_o
  )) |-> osc_evt_spi_o);

  // a seeded load replaces the average with the code just sent
  a_seed_sets_average :
  assert property (@(posedge clk_ref_i) disable iff (!rst_por_n_i)
    avg_load_r && avg_seed_r |=> avg_r == {$past(
      loc_last_o
  ), 16'h0000});

endmodule

bind vp_osc_spi vp_osc_spi_checker #(
    .RESET_CODE(RESET_CODE)
) u_vp_osc_spi_checker (
    .clk_ref_i  (clk_ref_i),
    .rst_por_n_i(rst_por_n_i),
    .ref_up_i   (ref_up_i),
    .take_o     (take_o),
    .start_r    (start_r),
    .code_r     (code_r),
    .last_r     (last_r),
    .min_i      (min_i),
    .max_i      (max_i),
    .slew_i     (slew_i),
    .mode_r     (mode_r),
    .div_r      (div_r),
    .sclk_o     (sclk_o),
    .cs_n_o     (cs_n_o)
);

bind vp_osc vp_osc_checker u_vp_osc_checker (
    .clk_ref_i     (clk_ref_i),
    .rst_por_n_i   (rst_por_n_i),
    .rst_ref_n_i   (rst_ref_n_i),
    .loc_wait_r    (loc_wait_r),
    .hlp_wait_r    (hlp_wait_r),
    .spi_busy_o    (spi_busy_o),
    .dac_loc_cs_n_o(dac_loc_cs_n_o),
    .dac_hlp_cs_n_o(dac_hlp_cs_n_o),
    .osc_evt_spi_o (osc_evt_spi_o),
    .avg_load_r    (avg_load_r),
    .avg_seed_r    (avg_seed_r),
    .avg_r         (avg_r),
    .loc_last_o    (loc_last_o)
);
