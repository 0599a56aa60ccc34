module vp_osc #(
    parameter [15:0] VP_RST_LOC_NOMINAL = 16'h8000,
    parameter [15:0] VP_RST_HLP_NOMINAL = 16'h8000
) (
    input wire clk_ref_i,
    input wire rst_ref_n_i,
    input wire rst_por_n_i,

    // servo requests
    input wire        srv_loc_req_i,
    input wire [15:0] srv_loc_code_i,
    input wire        srv_hlp_req_i,
    input wire [15:0] srv_hlp_code_i,
    input wire        srv_track_i,

    // manual mode and configuration
    input wire        cfg_manual_i,
    input wire        man_loc_wr_i,
    input wire [15:0] man_loc_code_i,
    input wire        man_hlp_wr_i,
    input wire [15:0] man_hlp_code_i,
    input wire [15:0] cfg_loc_min_i,
    input wire [15:0] cfg_loc_max_i,
    input wire [15:0] cfg_hlp_min_i,
    input wire [15:0] cfg_hlp_max_i,
    input wire [15:0] cfg_loc_slew_i,
    input wire [15:0] cfg_hlp_slew_i,
    input wire [ 7:0] cfg_spi_div_i,
    input wire [ 1:0] cfg_spi_mode_i,
    input wire [ 4:0] cfg_hold_tau_i,

    // dac pins
    output wire dac_loc_sclk_o,
    output wire dac_loc_cs_n_o,
    output wire dac_loc_mosi_o,
    output wire dac_hlp_sclk_o,
    output wire dac_hlp_cs_n_o,
    output wire dac_hlp_mosi_o,

    // status to the servo and registers
    output wire [15:0] loc_last_o,
    output wire [15:0] hlp_last_o,
    output wire        loc_lim_hi_o,
    output wire        loc_lim_lo_o,
    output wire        hlp_lim_hi_o,
    output wire        hlp_lim_lo_o,
    output wire [15:0] hold_avg_o,
    output wire        spi_busy_o,
    output wire        osc_evt_spi_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AVG_W = 32;
  localparam integer AVG_FRAC_W = 16;

  wire                           loc_new;
  wire        [    VP_DAC_W-1:0] loc_new_code;
  wire                           hlp_new;
  wire        [    VP_DAC_W-1:0] hlp_new_code;
  wire                           loc_take;
  wire                           hlp_take;
  wire                           loc_idle;
  wire                           loc_start;
  wire                           loc_busy;
  wire                           hlp_busy;
  wire                           loc_end;
  wire                           hlp_end;
  // the helper dac keeps no average
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           hlp_idle;
  wire                           hlp_start;
  /* verilator lint_on UNUSEDSIGNAL */

  // feed stage
  reg                            loc_wait_r;
  reg         [    VP_DAC_W-1:0] loc_wait_code_r;
  reg                            hlp_wait_r;
  reg         [    VP_DAC_W-1:0] hlp_wait_code_r;
  reg         [    VP_DAC_W-1:0] loc_min_r;
  reg         [    VP_DAC_W-1:0] loc_max_r;
  reg         [    VP_DAC_W-1:0] hlp_min_r;
  reg         [    VP_DAC_W-1:0] hlp_max_r;
  reg         [    VP_DAC_W-1:0] loc_slew_r;
  reg         [    VP_DAC_W-1:0] hlp_slew_r;
  reg         [VP_SPI_DIV_W-1:0] spi_div_r;
  reg         [             1:0] spi_mode_r;
  reg         [    VP_TAU_W-1:0] hold_tau_r;
  reg                            track_r;

  // holdover average, output stage
  reg                            seed_pending_r;
  reg                            avg_track_r;
  reg                            avg_seed_r;
  reg         [    VP_TAU_W-1:0] avg_tau_r;
  reg         [       AVG_W-1:0] avg_r;
  reg         [    VP_DAC_W-1:0] hold_avg_r;
  reg                            avg_load_r;
  reg                            evt_second_r;

  wire signed [         AVG_W:0] avg_delta;
  // the top bit only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [         AVG_W:0] avg_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [    VP_DAC_W-1:0] avg_round;

  // request select
  assign loc_new      = cfg_manual_i ? man_loc_wr_i : srv_loc_req_i;
  assign loc_new_code = cfg_manual_i ? man_loc_code_i : srv_loc_code_i;
  assign hlp_new      = cfg_manual_i ? man_hlp_wr_i : srv_hlp_req_i;
  assign hlp_new_code = cfg_manual_i ? man_hlp_code_i : srv_hlp_code_i;

  // Cleared synchronously one cycle into a ref reset rather than by it, so
  // that the values seen by the limit stage never change between clock edges.
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      loc_wait_r      <= 1'b0;
      loc_wait_code_r <= VP_RST_LOC_NOMINAL;
      hlp_wait_r      <= 1'b0;
      hlp_wait_code_r <= VP_RST_HLP_NOMINAL;
    end else if (!rst_ref_n_i) begin
      loc_wait_r <= 1'b0;
      hlp_wait_r <= 1'b0;
    end else begin
      if (loc_new) begin
        loc_wait_r      <= 1'b1;
        loc_wait_code_r <= loc_new_code;
      end else if (loc_take) begin
        loc_wait_r <= 1'b0;
      end

      if (hlp_new) begin
        hlp_wait_r      <= 1'b1;
        hlp_wait_code_r <= hlp_new_code;
      end else if (hlp_take) begin
        hlp_wait_r <= 1'b0;
      end
    end
  end

  // configuration copies
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      loc_min_r  <= {VP_DAC_W{1'b0}};
      loc_max_r  <= {VP_DAC_W{1'b1}};
      hlp_min_r  <= {VP_DAC_W{1'b0}};
      hlp_max_r  <= {VP_DAC_W{1'b1}};
      loc_slew_r <= {VP_DAC_W{1'b0}};
      hlp_slew_r <= {VP_DAC_W{1'b0}};
      spi_div_r  <= {VP_SPI_DIV_W{1'b0}};
      spi_mode_r <= 2'd0;
      hold_tau_r <= {VP_TAU_W{1'b0}};
      track_r    <= 1'b0;
    end else if (rst_ref_n_i) begin
      loc_min_r  <= cfg_loc_min_i;
      loc_max_r  <= cfg_loc_max_i;
      hlp_min_r  <= cfg_hlp_min_i;
      hlp_max_r  <= cfg_hlp_max_i;
      loc_slew_r <= cfg_loc_slew_i;
      hlp_slew_r <= cfg_hlp_slew_i;
      spi_div_r  <= cfg_spi_div_i;
      spi_mode_r <= cfg_spi_mode_i;
      hold_tau_r <= cfg_hold_tau_i;
      track_r    <= srv_track_i;
    end
  end

  vp_osc_spi #(
      .RESET_CODE(VP_RST_LOC_NOMINAL)
  ) u_loc (
      .clk_ref_i   (clk_ref_i),
      .rst_por_n_i (rst_por_n_i),
      .ref_up_i    (rst_ref_n_i),
      .wait_valid_i(loc_wait_r),
      .wait_code_i (loc_wait_code_r),
      .min_i       (loc_min_r),
      .max_i       (loc_max_r),
      .slew_i      (loc_slew_r),
      .mode_i      (spi_mode_r),
      .div_i       (spi_div_r),
      .take_o      (loc_take),
      .idle_o      (loc_idle),
      .start_o     (loc_start),
      .last_o      (loc_last_o),
      .lim_hi_o    (loc_lim_hi_o),
      .lim_lo_o    (loc_lim_lo_o),
      .busy_o      (loc_busy),
      .end_o       (loc_end),
      .sclk_o      (dac_loc_sclk_o),
      .cs_n_o      (dac_loc_cs_n_o),
      .mosi_o      (dac_loc_mosi_o)
  );

  vp_osc_spi #(
      .RESET_CODE(VP_RST_HLP_NOMINAL)
  ) u_hlp (
      .clk_ref_i   (clk_ref_i),
      .rst_por_n_i (rst_por_n_i),
      .ref_up_i    (rst_ref_n_i),
      .wait_valid_i(hlp_wait_r),
      .wait_code_i (hlp_wait_code_r),
      .min_i       (hlp_min_r),
      .max_i       (hlp_max_r),
      .slew_i      (hlp_slew_r),
      .mode_i      (spi_mode_r),
      .div_i       (spi_div_r),
      .take_o      (hlp_take),
      .idle_o      (hlp_idle),
      .start_o     (hlp_start),
      .last_o      (hlp_last_o),
      .lim_hi_o    (hlp_lim_hi_o),
      .lim_lo_o    (hlp_lim_lo_o),
      .busy_o      (hlp_busy),
      .end_o       (hlp_end),
      .sclk_o      (dac_hlp_sclk_o),
      .cs_n_o      (dac_hlp_cs_n_o),
      .mosi_o      (dac_hlp_mosi_o)
  );

  // A single low cycle of track_r between two loads counts as a rise and
  // arms the seed for the next tracked load.
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      seed_pending_r <= 1'b1;
    end else if (!track_r) begin
      seed_pending_r <= 1'b1;
    end else if (loc_take) begin
      seed_pending_r <= 1'b0;
    end
  end

  // holdover average
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      avg_track_r <= 1'b0;
      avg_seed_r  <= 1'b0;
      avg_tau_r   <= {VP_TAU_W{1'b0}};
    end else if (loc_idle) begin
      avg_track_r <= track_r;
      avg_seed_r  <= track_r && seed_pending_r;
      avg_tau_r   <= hold_tau_r;
    end
  end

  assign avg_delta = $signed({1'b0, loc_last_o, {AVG_FRAC_W{1'b0}}}) - $signed({1'b0, avg_r});
  assign avg_step  = avg_delta >>> avg_tau_r;
  assign avg_round = avg_r[AVG_W-1:AVG_FRAC_W] + {{(VP_DAC_W - 1) {1'b0}}, avg_r[AVG_FRAC_W-1]};

  // loc_last_o holds the new code from the cycle after start
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      avg_load_r <= 1'b0;
      avg_r      <= {VP_RST_LOC_NOMINAL, {AVG_FRAC_W{1'b0}}};
      hold_avg_r <= VP_RST_LOC_NOMINAL;
    end else begin
      avg_load_r <= loc_start && avg_track_r;
      if (avg_load_r && avg_seed_r) begin
        avg_r <= {loc_last_o, {AVG_FRAC_W{1'b0}}};
      end else if (avg_load_r) begin
        avg_r <= avg_r + avg_step[AVG_W-1:0];
      end
      hold_avg_r <= avg_round;
    end
  end

  // frame events, a second end in the same cycle follows one cycle later
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      evt_second_r <= 1'b0;
    end else begin
      evt_second_r <= loc_end && hlp_end;
    end
  end

  assign hold_avg_o    = hold_avg_r;
  assign spi_busy_o    = loc_busy || hlp_busy;
  assign osc_evt_spi_o = loc_end || hlp_end || evt_second_r;

endmodule
