module vp_cal_mul (
    clk_ref_i,
    rst_ref_n_i,
    start_i,
    value_i,
    ratio_i,
    done_o,
    product_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] STEPS = 6'd34;

  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire start_i;
  input wire [VP_DIFF_W-1:0] value_i;
  input wire [VP_RATIO_W-1:0] ratio_i;
  output wire done_o;
  output wire [VP_DIFF_W-1:0] product_o;

  reg                   run_r;
  reg                   done_r;
  reg  [   COUNT_W-1:0] count_r;
  reg  [ VP_DIFF_W-1:0] value_r;
  reg  [   VP_DIFF_W:0] high_r;
  reg  [VP_RATIO_W-1:0] low_r;
  reg  [ VP_DIFF_W-1:0] product_r;

  wire [   VP_DIFF_W:0] addend;
  wire [   VP_DIFF_W:0] sum;
  wire [   VP_DIFF_W:0] high_next;
  wire [VP_RATIO_W-1:0] low_next;

  // signed value times unsigned ratio, one ratio bit per cycle from the lsb
  // the ratio bits leave low_r as the product bits enter it
  assign addend = low_r[0] ? {value_r[VP_DIFF_W-1], value_r} : {(VP_DIFF_W + 1) {1'b0}};
  assign sum = high_r + addend;
  assign high_next = {sum[VP_DIFF_W], sum[VP_DIFF_W:1]};
  assign low_next = {sum[0], low_r[VP_RATIO_W-1:1]};

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      run_r     <= 1'b0;
      done_r    <= 1'b0;
      count_r   <= {COUNT_W{1'b0}};
      value_r   <= {VP_DIFF_W{1'b0}};
      high_r    <= {(VP_DIFF_W + 1) {1'b0}};
      low_r     <= {VP_RATIO_W{1'b0}};
      product_r <= {VP_DIFF_W{1'b0}};
    end else begin
      done_r <= 1'b0;
      if (start_i) begin
        run_r   <= 1'b1;
        count_r <= STEPS;
        value_r <= value_i;
        high_r  <= {(VP_DIFF_W + 1) {1'b0}};
        low_r   <= ratio_i;
      end else if (run_r) begin
        high_r  <= high_next;
        low_r   <= low_next;
        count_r <= count_r - 1'b1;
        if (count_r == 6'd1) begin
          // round to nearest on the first dropped bit
          run_r <= 1'b0;
          done_r <= 1'b1;
          product_r <= high_next[VP_DIFF_W-1:0] + {{(VP_DIFF_W - 1) {1'b0}}, low_next[VP_RATIO_W-1]};
        end
      end
    end
  end

  assign done_o = done_r;
  assign product_o = product_r;

endmodule
