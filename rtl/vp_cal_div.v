module vp_cal_div (
    clk_ref_i,
    rst_ref_n_i,
    start_i,
    alpha_i,
    busy_o,
    done_o,
    ratio_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUOT_W = VP_RATIO_W + 1;
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] STEPS = 6'd35;
  localparam [VP_RATIO_W-1:0] ONE = 34'h1_0000_0000;
  localparam [VP_RATIO_W-1:0] TWO = 34'h2_0000_0000;

  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire start_i;
  input wire [VP_ALPHA_W-1:0] alpha_i;
  output wire busy_o;
  output wire done_o;
  output wire [VP_RATIO_W-1:0] ratio_o;

  reg                   first_r;
  reg                   run_r;
  reg                   done_r;
  reg  [   COUNT_W-1:0] count_r;
  reg  [VP_RATIO_W-1:0] den_r;
  reg  [VP_RATIO_W-1:0] rem_r;
  reg  [    QUOT_W-2:0] quot_r;
  reg  [VP_RATIO_W-1:0] ratio_r;

  wire                  start;
  wire [VP_RATIO_W-1:0] num_start;
  wire [VP_RATIO_W-1:0] den_start;
  wire [  VP_RATIO_W:0] rem_shift;
  wire [  VP_RATIO_W:0] rem_less;
  wire                  quot_bit;
  wire [    QUOT_W-1:0] quot_next;

  // the first division runs straight after reset with the reset value of alpha
  assign start = start_i || first_r;

  // (2^32 + alpha) / (2^33 + alpha), numerator always below denominator
  assign num_start = {{2{alpha_i[VP_ALPHA_W-1]}}, alpha_i} + ONE;
  assign den_start = {{2{alpha_i[VP_ALPHA_W-1]}}, alpha_i} + TWO;

  // restoring step
  assign rem_shift = {rem_r, 1'b0};
  assign rem_less = rem_shift - {1'b0, den_r};
  assign quot_bit = !rem_less[VP_RATIO_W];
  assign quot_next = {quot_r, quot_bit};

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      first_r <= 1'b1;
      run_r   <= 1'b0;
      done_r  <= 1'b0;
      count_r <= {COUNT_W{1'b0}};
      den_r   <= {VP_RATIO_W{1'b0}};
      rem_r   <= {VP_RATIO_W{1'b0}};
      quot_r  <= {(QUOT_W - 1) {1'b0}};
      ratio_r <= {VP_RATIO_W{1'b0}};
    end else begin
      first_r <= 1'b0;
      done_r  <= 1'b0;
      if (start) begin
        run_r   <= 1'b1;
        count_r <= STEPS;
        den_r   <= den_start;
        rem_r   <= num_start;
        quot_r  <= {(QUOT_W - 1) {1'b0}};
      end else if (run_r) begin
        rem_r   <= quot_bit ? rem_less[VP_RATIO_W-1:0] : rem_shift[VP_RATIO_W-1:0];
        quot_r  <= quot_next[QUOT_W-2:0];
        count_r <= count_r - 1'b1;
        if (count_r == 6'd1) begin
          run_r   <= 1'b0;
          done_r  <= 1'b1;
          ratio_r <= quot_next[QUOT_W-1:1] + {{(VP_RATIO_W - 1) {1'b0}}, quot_next[0]};
        end
      end
    end
  end

  assign busy_o  = run_r || first_r;
  assign done_o  = done_r;
  assign ratio_o = ratio_r;

endmodule
