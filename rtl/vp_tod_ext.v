module vp_tod_ext (
    clk_ref_i,
    rst_ref_n_i,
    ext_pps_i,
    ext_10m_i,
    tod_sec_i,
    tod_sub_i,
    second_i,
    stepped_i,
    ext_pps_valid_o,
    ext_pps_ts_o,
    ext10_pattern_o,
    ext10_valid_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUB_W = VP_NS_W + VP_FRAC_W;
  localparam integer PATTERN_W = 25;
  localparam integer WINDOW_COUNT_W = 5;
  localparam [WINDOW_COUNT_W-1:0] WINDOW_LEN = 5'd25;
  localparam [VP_NS_W-1:0] WINDOW_NS = 30'd400;
  localparam [SUB_W:0] SUB_PER_SEC = 47'd65536000000000;
  localparam [SUB_W:0] SYNC_LATENCY_SUB = 47'd2097152;
  localparam integer REMAINDER_W = 5;
  localparam integer OFFSET_W = 6;
  localparam integer DIGIT_COUNT_W = 4;
  localparam [DIGIT_COUNT_W-1:0] STEP_DIGITS = 4'd13;
  localparam [REMAINDER_W:0] TWENTY_FIVE = 6'd25;
  localparam [OFFSET_W-1:0] TWO_WINDOWS_SIXTEENTHS = 6'd50;
  localparam [VP_NS_W-1:0] LAST_STEP_NS = 30'd999999200;

  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire ext_pps_i;
  input wire ext_10m_i;
  input wire [VP_SEC_W-1:0] tod_sec_i;
  input wire [SUB_W-1:0] tod_sub_i;
  input wire second_i;
  input wire stepped_i;
  output wire ext_pps_valid_o;
  output wire [VP_TS_W-1:0] ext_pps_ts_o;
  output wire [PATTERN_W-1:0] ext10_pattern_o;
  output wire ext10_valid_o;

  wire                      pps_sync;
  reg                       pps_prev_r;
  reg                       capture_r;
  reg  [      VP_SEC_W-1:0] capture_sec_r;
  reg  [         SUB_W-1:0] capture_sub_r;
  reg                       pps_valid_r;
  reg  [      VP_SEC_W-1:0] pps_sec_r;
  reg  [         SUB_W-1:0] pps_sub_r;
  wire                      pps_rise;
  wire [           SUB_W:0] capture_less;

  wire                      level_sync;
  reg  [     PATTERN_W-2:0] shift_r;
  reg  [     PATTERN_W-1:0] pattern_r;
  reg                       pattern_valid_r;
  reg  [       VP_NS_W-1:0] boundary_ns_r;
  reg                       boundary_second_r;
  reg  [WINDOW_COUNT_W-1:0] window_count_r;
  wire                      boundary_hit;
  wire                      window_start;
  wire                      window_done;
  wire [         VP_NS_W:0] boundary_next;
  wire [     PATTERN_W-1:0] shift_next;

  reg  [ DIGIT_COUNT_W-1:0] step_count_r;
  reg  [   REMAINDER_W-1:0] step_remainder_r;
  wire [               1:0] step_digit;
  wire [   REMAINDER_W-1:0] step_remainder_next;
  wire [      OFFSET_W-1:0] step_offset;

  // external pps edge
  // a reset level of one keeps an input already high at reset from counting
  // as an edge
  vp_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_pps_sync (
      .clk_i  (clk_ref_i),
      .rst_n_i(rst_ref_n_i),
      .data_i (ext_pps_i),
      .data_o (pps_sync)
  );

  assign pps_rise = pps_sync && !pps_prev_r;
  assign capture_less = {1'b0, capture_sub_r} - SYNC_LATENCY_SUB;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      pps_prev_r    <= 1'b1;
      capture_r     <= 1'b0;
      capture_sec_r <= {VP_SEC_W{1'b0}};
      capture_sub_r <= {SUB_W{1'b0}};
      pps_valid_r   <= 1'b0;
      pps_sec_r     <= {VP_SEC_W{1'b0}};
      pps_sub_r     <= {SUB_W{1'b0}};
    end else begin
      pps_prev_r  <= pps_sync;
      capture_r   <= pps_rise;
      pps_valid_r <= capture_r;
      if (pps_rise) begin
        capture_sec_r <= tod_sec_i;
        capture_sub_r <= tod_sub_i;
      end

      // remove the two synchronizer cycles
      if (capture_r) begin
        if (capture_less[SUB_W]) begin
          pps_sec_r <= capture_sec_r - 1'b1;
          pps_sub_r <= capture_less[SUB_W-1:0] + SUB_PER_SEC[SUB_W-1:0];
        end else begin
          pps_sec_r <= capture_sec_r;
          pps_sub_r <= capture_less[SUB_W-1:0];
        end
      end
    end
  end

  // 10 MHz level windows
  vp_sync2 #(
      .WIDTH(1)
  ) u_level_sync (
      .clk_i  (clk_ref_i),
      .rst_n_i(rst_ref_n_i),
      .data_i (ext_10m_i),
      .data_o (level_sync)
  );

  assign boundary_hit = !stepped_i
      && (boundary_second_r ? second_i : (tod_sub_i[SUB_W-1:VP_FRAC_W] >= boundary_ns_r));
  assign window_start = boundary_hit && (window_count_r <= 5'd1);
  assign window_done = !stepped_i && (window_count_r == 5'd1);
  assign boundary_next = {1'b0, boundary_ns_r} + {1'b0, WINDOW_NS};
  assign shift_next = {level_sync, shift_r};

  // boundary after a step
  // boundary_ns_r keeps the new ns rounded down to 16 ns while the second mode
  // covers the computation. Two bits per cycle give x = ns / 16 modulo 25, and
  // the boundary is then (x - x mod 25 + 50) x 16 ns. It loads 13 cycles after
  // the step, before the time can reach it.
  function automatic [REMAINDER_W-1:0] mod25_shift(input [REMAINDER_W-1:0] remainder, input in_bit);
    reg [REMAINDER_W:0] shifted;
    begin
      shifted = {remainder, in_bit};
      if (shifted >= TWENTY_FIVE) begin
        shifted = shifted - TWENTY_FIVE;
      end
      mod25_shift = shifted[REMAINDER_W-1:0];
    end
  endfunction

  assign step_digit = boundary_ns_r[{step_count_r, 1'b0}+2+:2];
  assign step_remainder_next = mod25_shift(
      mod25_shift(step_remainder_r, step_digit[1]), step_digit[0]
  );
  assign step_offset = TWO_WINDOWS_SIXTEENTHS - {1'b0, step_remainder_next};

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      step_count_r     <= {DIGIT_COUNT_W{1'b0}};
      step_remainder_r <= {REMAINDER_W{1'b0}};
    end else if (stepped_i) begin
      step_count_r     <= (tod_sub_i[SUB_W-1:VP_FRAC_W] < LAST_STEP_NS) ? STEP_DIGITS
          : {DIGIT_COUNT_W{1'b0}};
      step_remainder_r <= {REMAINDER_W{1'b0}};
    end else if (step_count_r != {DIGIT_COUNT_W{1'b0}}) begin
      step_count_r     <= step_count_r - 1'b1;
      step_remainder_r <= step_remainder_next;
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      boundary_ns_r     <= {VP_NS_W{1'b0}};
      boundary_second_r <= 1'b0;
    end else if (stepped_i) begin
      boundary_ns_r     <= {tod_sub_i[SUB_W-1:VP_FRAC_W+4], 4'd0};
      boundary_second_r <= 1'b1;
    end else if (step_count_r == {{(DIGIT_COUNT_W - 1) {1'b0}}, 1'b1}) begin
      boundary_ns_r     <= boundary_ns_r + {{(VP_NS_W - OFFSET_W - 4) {1'b0}}, step_offset, 4'd0};
      boundary_second_r <= 1'b0;
    end else if (boundary_hit) begin
      if (boundary_second_r) begin
        boundary_ns_r     <= WINDOW_NS;
        boundary_second_r <= 1'b0;
      end else if (boundary_next == {1'b0, VP_NS_PER_SEC}) begin
        boundary_second_r <= 1'b1;
      end else begin
        boundary_ns_r <= boundary_next[VP_NS_W-1:0];
      end
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      shift_r         <= {(PATTERN_W - 1) {1'b0}};
      pattern_r       <= {PATTERN_W{1'b0}};
      pattern_valid_r <= 1'b0;
      window_count_r  <= {WINDOW_COUNT_W{1'b0}};
    end else begin
      shift_r         <= shift_next[PATTERN_W-1:1];
      pattern_valid_r <= window_done;
      if (window_done) begin
        pattern_r <= shift_next;
      end
      if (stepped_i) begin
        window_count_r <= {WINDOW_COUNT_W{1'b0}};
      end else if (window_start) begin
        window_count_r <= WINDOW_LEN;
      end else if (window_count_r != {WINDOW_COUNT_W{1'b0}}) begin
        window_count_r <= window_count_r - 1'b1;
      end
    end
  end

  assign ext_pps_valid_o = pps_valid_r;
  assign ext_pps_ts_o = {pps_sec_r, pps_sub_r};
  assign ext10_pattern_o = pattern_r;
  assign ext10_valid_o = pattern_valid_r;

endmodule
