module osc_prove (
    input logic        clk_ref_i,
    input logic        rst_ref_n_i,
    input logic        rst_por_n_i,
    input logic        srv_loc_req_i,
    input logic [15:0] srv_loc_code_i,
    input logic        srv_hlp_req_i,
    input logic [15:0] srv_hlp_code_i,
    input logic        srv_track_i,
    input logic        cfg_manual_i,
    input logic        man_loc_wr_i,
    input logic [15:0] man_loc_code_i,
    input logic        man_hlp_wr_i,
    input logic [15:0] man_hlp_code_i,
    input logic [15:0] cfg_loc_min_i,
    input logic [15:0] cfg_loc_max_i,
    input logic [15:0] cfg_hlp_min_i,
    input logic [15:0] cfg_hlp_max_i,
    input logic [15:0] cfg_loc_slew_i,
    input logic [15:0] cfg_hlp_slew_i,
    input logic [ 7:0] cfg_spi_div_i,
    input logic [ 1:0] cfg_spi_mode_i,
    input logic [ 4:0] cfg_hold_tau_i
);

  localparam logic [15:0] LOC_NOMINAL = 16'h8000;
  localparam logic [15:0] HLP_NOMINAL = 16'h8000;

  logic        dac_loc_sclk_o;
  logic        dac_loc_cs_n_o;
  logic        dac_loc_mosi_o;
  logic        dac_hlp_sclk_o;
  logic        dac_hlp_cs_n_o;
  logic        dac_hlp_mosi_o;
  logic [15:0] loc_last_o;
  logic [15:0] hlp_last_o;
  logic        loc_lim_hi_o;
  logic        loc_lim_lo_o;
  logic        hlp_lim_hi_o;
  logic        hlp_lim_lo_o;
  logic [15:0] hold_avg_o;
  logic        spi_busy_o;
  logic        osc_evt_spi_o;

  vp_osc #(
      .VP_RST_LOC_NOMINAL(LOC_NOMINAL),
      .VP_RST_HLP_NOMINAL(HLP_NOMINAL)
  ) u_dut (
      .clk_ref_i     (clk_ref_i),
      .rst_ref_n_i   (rst_ref_n_i),
      .rst_por_n_i   (rst_por_n_i),
      .srv_loc_req_i (srv_loc_req_i),
      .srv_loc_code_i(srv_loc_code_i),
      .srv_hlp_req_i (srv_hlp_req_i),
      .srv_hlp_code_i(srv_hlp_code_i),
      .srv_track_i   (srv_track_i),
      .cfg_manual_i  (cfg_manual_i),
      .man_loc_wr_i  (man_loc_wr_i),
      .man_loc_code_i(man_loc_code_i),
      .man_hlp_wr_i  (man_hlp_wr_i),
      .man_hlp_code_i(man_hlp_code_i),
      .cfg_loc_min_i (cfg_loc_min_i),
      .cfg_loc_max_i (cfg_loc_max_i),
      .cfg_hlp_min_i (cfg_hlp_min_i),
      .cfg_hlp_max_i (cfg_hlp_max_i),
      .cfg_loc_slew_i(cfg_loc_slew_i),
      .cfg_hlp_slew_i(cfg_hlp_slew_i),
      .cfg_spi_div_i (cfg_spi_div_i),
      .cfg_spi_mode_i(cfg_spi_mode_i),
      .cfg_hold_tau_i(cfg_hold_tau_i),
      .dac_loc_sclk_o(dac_loc_sclk_o),
      .dac_loc_cs_n_o(dac_loc_cs_n_o),
      .dac_loc_mosi_o(dac_loc_mosi_o),
      .dac_hlp_sclk_o(dac_hlp_sclk_o),
      .dac_hlp_cs_n_o(dac_hlp_cs_n_o),
      .dac_hlp_mosi_o(dac_hlp_mosi_o),
      .loc_last_o    (loc_last_o),
      .hlp_last_o    (hlp_last_o),
      .loc_lim_hi_o  (loc_lim_hi_o),
      .loc_lim_lo_o  (loc_lim_lo_o),
      .hlp_lim_hi_o  (hlp_lim_hi_o),
      .hlp_lim_lo_o  (hlp_lim_lo_o),
      .hold_avg_o    (hold_avg_o),
      .spi_busy_o    (spi_busy_o),
      .osc_evt_spi_o (osc_evt_spi_o)
  );

  // power-on reset first, and any MIN and MAX
  logic started = 1'b0;
  always_ff @(posedge clk_ref_i) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_por_n_i);
  end

  osc_code_check #(
      .NOMINAL(LOC_NOMINAL)
  ) u_loc_check (
      .clk_ref_i  (clk_ref_i),
      .rst_por_n_i(rst_por_n_i),
      .take_i     (u_dut.u_loc.take_o),
      .load_i     (u_dut.u_loc.start_r),
      .code_i     (u_dut.u_loc.code_r),
      .min_i      (u_dut.u_loc.min_i),
      .max_i      (u_dut.u_loc.max_i),
      .slew_i     (u_dut.u_loc.slew_i),
      .last_i     (loc_last_o)
  );

  osc_code_check #(
      .NOMINAL(HLP_NOMINAL)
  ) u_hlp_check (
      .clk_ref_i  (clk_ref_i),
      .rst_por_n_i(rst_por_n_i),
      .take_i     (u_dut.u_hlp.take_o),
      .load_i     (u_dut.u_hlp.start_r),
      .code_i     (u_dut.u_hlp.code_r),
      .min_i      (u_dut.u_hlp.min_i),
      .max_i      (u_dut.u_hlp.max_i),
      .slew_i     (u_dut.u_hlp.slew_i),
      .last_i     (hlp_last_o)
  );

endmodule

module osc_code_check #(
    parameter logic [15:0] NOMINAL = 16'h8000
) (
    input logic        clk_ref_i,
    input logic        rst_por_n_i,
    input logic        take_i,
    input logic        load_i,
    input logic [15:0] code_i,
    input logic [15:0] min_i,
    input logic [15:0] max_i,
    input logic [15:0] slew_i,
    input logic [15:0] last_i
);

  // last code loaded into the shifter, and the limits at the take
  logic [15:0] sent;
  logic [15:0] min_taken;
  logic [15:0] max_taken;
  logic [15:0] slew_taken;
  logic        started;

  always_ff @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      sent       <= NOMINAL;
      min_taken  <= '0;
      max_taken  <= '0;
      slew_taken <= '0;
      started    <= 1'b0;
    end else begin
      started <= 1'b1;
      if (take_i) begin
        min_taken  <= min_i;
        max_taken  <= max_i;
        slew_taken <= slew_i;
      end
      if (load_i) begin
        sent <= code_i;
      end
    end
  end

  // a MIN above MAX leaves MAX alone
  logic [16:0] step;
  logic [15:0] low_taken;
  logic        within_clamp;
  logic        toward;
  assign step = (code_i >= sent) ? {1'b0, code_i - sent} : {1'b0, sent - code_i};
  assign low_taken = (min_taken > max_taken) ? max_taken : min_taken;
  assign within_clamp = code_i >= low_taken && code_i <= max_taken;
  assign toward = (sent < low_taken && code_i >= sent) || (sent > max_taken && code_i <= sent);

  always_comb begin
    if (rst_por_n_i && started) begin
      // the status output is the last code sent
      assert (last_i == sent);
      if (load_i) begin
        // within the slew of the last code sent
        assert (step <= {1'b0, slew_taken});
        // within the clamp, unless the slew still holds it on its way there
        assert (within_clamp || (toward && step == {1'b0, slew_taken}));
      end
    end
  end

  always_comb begin
    if (rst_por_n_i && started) begin
      cover (load_i && !within_clamp && toward && slew_taken == 16'd3);
      cover (load_i && within_clamp && code_i == max_taken && sent == max_taken - 16'd2);
      cover (load_i && min_taken > max_taken && code_i == max_taken && sent < max_taken);
    end
  end

endmodule
