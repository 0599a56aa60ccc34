module vp_osc_spi #(
    parameter [15:0] RESET_CODE = 16'h8000
) (
    input wire clk_ref_i,
    input wire rst_por_n_i,

    // waiting code and its settings, from the feed stage
    input  wire        ref_up_i,
    input  wire        wait_valid_i,
    input  wire [15:0] wait_code_i,
    input  wire [15:0] min_i,
    input  wire [15:0] max_i,
    input  wire [15:0] slew_i,
    input  wire [ 1:0] mode_i,
    input  wire [ 7:0] div_i,
    output wire        take_o,

    // load and frame status
    output wire        idle_o,
    output wire        start_o,
    output wire [15:0] last_o,
    output wire        lim_hi_o,
    output wire        lim_lo_o,
    output wire        busy_o,
    output wire        end_o,

    // spi pins
    output wire sclk_o,
    output wire cs_n_o,
    output wire mosi_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEP_W = 6;
  localparam [STEP_W-1:0] STEP_SETUP = 6'd0;
  localparam [STEP_W-1:0] STEP_LAST_HALF = 6'd32;
  localparam [STEP_W-1:0] STEP_HOLD = 6'd33;
  localparam integer MODE_CPOL = 1;
  localparam integer MODE_CPHA = 0;

  reg                            start_r;
  reg                            active_r;
  reg         [      STEP_W-1:0] step_r;
  reg         [VP_SPI_DIV_W-1:0] tick_r;
  reg         [    VP_DAC_W-1:0] shift_r;
  reg         [             1:0] mode_r;
  reg         [VP_SPI_DIV_W-1:0] div_r;
  reg         [    VP_DAC_W-1:0] code_r;
  reg                            code_hi_r;
  reg                            code_lo_r;
  reg         [    VP_DAC_W-1:0] last_r;
  reg                            lim_hi_r;
  reg                            lim_lo_r;
  reg                            sclk_r;
  reg                            cs_n_r;
  reg                            mosi_r;
  reg                            end_r;

  wire                           idle;
  wire        [    VP_DAC_W-1:0] clamped;
  wire signed [    VP_DAC_W+1:0] delta;
  wire signed [    VP_DAC_W+1:0] slew;
  wire        [    VP_DAC_W-1:0] limited;
  wire        [VP_SPI_DIV_W-1:0] div_eff;
  wire                           cpol;
  wire                           cpha;

  assign idle = !start_r && !active_r;

  // clamp with max winning, then slew against the last loaded code
  assign clamped = (wait_code_i > max_i || min_i > max_i) ? max_i :
      (wait_code_i < min_i) ? min_i : wait_code_i;
  assign delta = $signed({2'b00, clamped}) - $signed({2'b00, last_r});
  assign slew = $signed({2'b00, slew_i});
  assign limited = (delta > slew) ? last_r + slew_i : (delta < -slew) ? last_r - slew_i : clamped;

  assign div_eff = (div_i == {VP_SPI_DIV_W{1'b0}}) ? {{(VP_SPI_DIV_W - 1) {1'b0}}, 1'b1} : div_i;
  assign cpol = mode_r[MODE_CPOL];
  assign cpha = mode_r[MODE_CPHA];

  // The data registers follow the feed stage in every idle cycle and only
  // start_r depends on the take decision. A ref reset caught in the setup
  // window can then only decide whether a clean frame starts.
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      code_r    <= {VP_DAC_W{1'b0}};
      code_hi_r <= 1'b0;
      code_lo_r <= 1'b0;
      mode_r    <= 2'd0;
      div_r     <= {{(VP_SPI_DIV_W - 1) {1'b0}}, 1'b1};
    end else if (idle) begin
      code_r    <= limited;
      code_hi_r <= wait_code_i > limited;
      code_lo_r <= wait_code_i < limited;
      mode_r    <= mode_i;
      div_r     <= div_eff;
    end
  end

  assign take_o = ref_up_i && wait_valid_i && idle;

  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      start_r <= 1'b0;
    end else begin
      start_r <= take_o;
    end
  end

  // frame sequencer
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      active_r <= 1'b0;
      step_r   <= STEP_SETUP;
      tick_r   <= {VP_SPI_DIV_W{1'b0}};
      shift_r  <= {VP_DAC_W{1'b0}};
      sclk_r   <= 1'b0;
      cs_n_r   <= 1'b1;
      mosi_r   <= 1'b0;
      end_r    <= 1'b0;
    end else begin
      end_r <= 1'b0;
      if (start_r) begin
        active_r <= 1'b1;
        step_r   <= STEP_SETUP;
        tick_r   <= {VP_SPI_DIV_W{1'b0}};
        shift_r  <= code_r;
        cs_n_r   <= 1'b0;
        mosi_r   <= code_r[VP_DAC_W-1];
      end else if (idle) begin
        sclk_r <= mode_i[MODE_CPOL];
      end else if (active_r) begin
        if (step_r == STEP_HOLD) begin
          active_r <= 1'b0;
          cs_n_r   <= 1'b1;
          mosi_r   <= 1'b0;
          end_r    <= 1'b1;
        end else if (tick_r == {VP_SPI_DIV_W{1'b0}}) begin
          step_r <= step_r + 1'b1;
          tick_r <= div_r - 1'b1;
          if (step_r == STEP_LAST_HALF) begin
            sclk_r <= cpol;
          end else begin
            // entering half period h = step_r
            sclk_r <= cpol ^ (cpha ? ~step_r[0] : step_r[0]);
            if (step_r != STEP_SETUP && !step_r[0]) begin
              shift_r <= {shift_r[VP_DAC_W-2:0], 1'b0};
              mosi_r  <= shift_r[VP_DAC_W-2];
            end
          end
        end else begin
          tick_r <= tick_r - 1'b1;
        end
      end
    end
  end

  // last code and limit flags
  always @(posedge clk_ref_i or negedge rst_por_n_i) begin
    if (!rst_por_n_i) begin
      last_r   <= RESET_CODE;
      lim_hi_r <= 1'b0;
      lim_lo_r <= 1'b0;
    end else if (start_r) begin
      last_r   <= code_r;
      lim_hi_r <= code_hi_r;
      lim_lo_r <= code_lo_r;
    end
  end

  assign idle_o   = idle;
  assign start_o  = start_r;
  assign last_o   = last_r;
  assign lim_hi_o = lim_hi_r;
  assign lim_lo_o = lim_lo_r;
  assign busy_o   = !idle;
  assign end_o    = end_r;
  assign sclk_o   = sclk_r;
  assign cs_n_o   = cs_n_r;
  assign mosi_o   = mosi_r;

endmodule
