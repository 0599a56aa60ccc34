module vp_dmtd_avg #(
    parameter integer PHASE_W = 14
) (
    clk_i,
    rst_n_i,
    clear_i,
    avg_log2_i,
    in_valid_i,
    in_phase_i,
    avg_o,
    valid_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_n_i;
  input wire clear_i;
  input wire [3:0] avg_log2_i;
  input wire in_valid_i;
  input wire [PHASE_W-1:0] in_phase_i;
  output wire [PHASE_W+VP_AVG_FRAC_W-1:0] avg_o;
  output wire valid_o;

  localparam integer CNT_W = 16;
  localparam integer SUM_W = PHASE_W + CNT_W;
  localparam integer AVG_W = PHASE_W + VP_AVG_FRAC_W;
  localparam integer SCALED_W = SUM_W + VP_AVG_FRAC_W;

  // block in progress
  reg  [   CNT_W-1:0] count_r;
  reg  [ PHASE_W-1:0] first_r;
  reg  [   SUM_W-1:0] sum_r;

  wire [   CNT_W-1:0] block_len;
  wire [   CNT_W-1:0] count_next;
  wire                block_start;
  wire                block_full;
  wire [ PHASE_W-1:0] first_eff;
  wire [ PHASE_W-1:0] dev;
  wire [   SUM_W-1:0] dev_ext;
  wire [   SUM_W-1:0] sum_next;

  // completed block
  reg                 done_r;
  reg  [ PHASE_W-1:0] done_first_r;
  reg  [   SUM_W-1:0] done_sum_r;

  wire [SCALED_W-1:0] scaled;
  wire [SCALED_W-1:0] round_bias;
  // the average is taken modulo the range, so the top bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   AVG_W-1:0] avg_d;

  reg  [   AVG_W-1:0] avg_r;
  reg                 valid_r;

  // signed distance from the first phase of the block, modulo the range
  assign block_len   = {{(CNT_W - 1) {1'b0}}, 1'b1} << avg_log2_i;
  assign count_next  = count_r + 1'b1;
  assign block_start = (count_r == {CNT_W{1'b0}});
  assign block_full  = (count_next == block_len);
  assign first_eff   = block_start ? in_phase_i : first_r;
  assign dev         = block_start ? {PHASE_W{1'b0}} : (in_phase_i - first_r);
  assign dev_ext     = {{CNT_W{dev[PHASE_W-1]}}, dev};
  assign sum_next    = sum_r + dev_ext;

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      count_r      <= {CNT_W{1'b0}};
      first_r      <= {PHASE_W{1'b0}};
      sum_r        <= {SUM_W{1'b0}};
      done_r       <= 1'b0;
      done_first_r <= {PHASE_W{1'b0}};
      done_sum_r   <= {SUM_W{1'b0}};
    end else if (clear_i) begin
      count_r <= {CNT_W{1'b0}};
      first_r <= {PHASE_W{1'b0}};
      sum_r   <= {SUM_W{1'b0}};
      done_r  <= 1'b0;
    end else begin
      done_r <= in_valid_i && block_full;
      if (in_valid_i) begin
        first_r <= first_eff;
        if (block_full) begin
          count_r      <= {CNT_W{1'b0}};
          sum_r        <= {SUM_W{1'b0}};
          done_first_r <= first_eff;
          done_sum_r   <= sum_next;
        end else begin
          count_r <= count_next;
          sum_r   <= sum_next;
        end
      end
    end
  end

  // scale to four fraction bits, divide by 2^k rounding half up
  assign scaled = {done_sum_r, {VP_AVG_FRAC_W{1'b0}}};
  assign round_bias = (avg_log2_i == 4'd0) ? {SCALED_W{1'b0}} :
      ({{(SCALED_W - 1) {1'b0}}, 1'b1} << (avg_log2_i - 4'd1));
  assign shifted = $signed(scaled + round_bias) >>> avg_log2_i;
  assign avg_d = {done_first_r, {VP_AVG_FRAC_W{1'b0}}} + shifted[AVG_W-1:0];

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      avg_r   <= {AVG_W{1'b0}};
      valid_r <= 1'b0;
    end else if (clear_i) begin
      avg_r   <= {AVG_W{1'b0}};
      valid_r <= 1'b0;
    end else if (done_r) begin
      avg_r   <= avg_d;
      valid_r <= 1'b1;
    end
  end

  assign avg_o   = avg_r;
  assign valid_o = valid_r;

endmodule
