module vp_cal_median (
    clk_ref_i,
    rst_ref_n_i,
    start_i,
    sample_i,
    size_i,
    full_o,
    done_o,
    median_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 15;
  localparam integer AGE_W = VP_MEDIAN_W;
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_DELETE = 3'd1;
  localparam [STATE_W-1:0] ST_COMPARE = 3'd2;
  localparam [STATE_W-1:0] ST_INSERT = 3'd3;
  localparam [STATE_W-1:0] ST_READ = 3'd4;

  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire start_i;
  input wire [VP_DIFF_W-1:0] sample_i;
  input wire [VP_MEDIAN_W-1:0] size_i;
  output wire full_o;
  output wire done_o;
  output wire [VP_DIFF_W-1:0] median_o;

  reg  [        STATE_W-1:0] state_r;
  reg  [    VP_MEDIAN_W-1:0] size_r;
  reg  [    VP_MEDIAN_W-1:0] count_r;
  reg  [      VP_DIFF_W-1:0] sample_r;
  reg  [      VP_DIFF_W-1:0] median_r;
  reg                        done_r;

  // values in ascending signed order, entry 0 lowest
  reg  [DEPTH*VP_DIFF_W-1:0] value_r;
  reg  [    DEPTH*AGE_W-1:0] age_r;
  wire [          DEPTH-1:0] above_now;
  reg  [          DEPTH-1:0] above_r;
  wire [            DEPTH:0] removed;
  wire [    VP_MEDIAN_W-1:0] count_start;
  wire [    VP_MEDIAN_W-1:0] oldest_age;
  wire [                2:0] middle;

  assign count_start = (size_i != size_r) ? {VP_MEDIAN_W{1'b0}} : count_r;
  assign oldest_age = count_r - 1'b1;
  assign middle = count_r[3:1] - {2'b00, !count_r[0]};

  assign removed[0] = 1'b0;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      wire [VP_DIFF_W-1:0] value = value_r[i*VP_DIFF_W+:VP_DIFF_W];
      wire [AGE_W-1:0] age = age_r[i*AGE_W+:AGE_W];
      wire held = (i < count_r);
      wire [VP_DIFF_W-1:0] value_below;
      wire [AGE_W-1:0] age_below;
      wire shift_up;
      wire [VP_DIFF_W-1:0] value_next_up;
      wire [AGE_W-1:0] age_next_up;

      // an empty entry counts as above every sample; the compare has a cycle
      // of its own because the sample fans out to every entry
      assign above_now[i] = !held || ($signed(value) > $signed(sample_r));

      // removal shifts every entry above the oldest one down by one
      assign removed[i+1] = removed[i] || (held && (age == oldest_age));

      if (i == 0) begin : g_bottom
        assign value_below = sample_r;
        assign age_below   = {AGE_W{1'b0}};
        assign shift_up    = 1'b0;
      end else begin : g_inner
        assign value_below = value_r[(i-1)*VP_DIFF_W+:VP_DIFF_W];
        assign age_below   = age_r[(i-1)*AGE_W+:AGE_W];
        assign shift_up    = above_r[i-1];
      end

      if (i == DEPTH - 1) begin : g_top
        assign value_next_up = value;
        assign age_next_up   = age;
      end else begin : g_lower
        assign value_next_up = value_r[(i+1)*VP_DIFF_W+:VP_DIFF_W];
        assign age_next_up   = age_r[(i+1)*AGE_W+:AGE_W];
      end

      always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
        if (!rst_ref_n_i) begin
          value_r[i*VP_DIFF_W+:VP_DIFF_W] <= {VP_DIFF_W{1'b0}};
          age_r[i*AGE_W+:AGE_W]           <= {AGE_W{1'b0}};
        end else if (state_r == ST_DELETE) begin
          if (removed[i+1]) begin
            value_r[i*VP_DIFF_W+:VP_DIFF_W] <= value_next_up;
            age_r[i*AGE_W+:AGE_W]           <= age_next_up;
          end
        end else if (state_r == ST_INSERT) begin
          if (!above_r[i]) begin
            age_r[i*AGE_W+:AGE_W] <= age + 1'b1;
          end else if (shift_up) begin
            value_r[i*VP_DIFF_W+:VP_DIFF_W] <= value_below;
            age_r[i*AGE_W+:AGE_W]           <= age_below + 1'b1;
          end else begin
            value_r[i*VP_DIFF_W+:VP_DIFF_W] <= sample_r;
            age_r[i*AGE_W+:AGE_W]           <= {AGE_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      state_r  <= ST_IDLE;
      size_r   <= {VP_MEDIAN_W{1'b0}};
      count_r  <= {VP_MEDIAN_W{1'b0}};
      sample_r <= {VP_DIFF_W{1'b0}};
      above_r  <= {DEPTH{1'b0}};
      median_r <= {VP_DIFF_W{1'b0}};
      done_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (start_i) begin
            size_r   <= size_i;
            count_r  <= count_start;
            sample_r <= sample_i;
            state_r  <= (count_start == size_i) ? ST_DELETE : ST_COMPARE;
          end
        end
        ST_DELETE: begin
          count_r <= count_r - 1'b1;
          state_r <= ST_COMPARE;
        end
        ST_COMPARE: begin
          above_r <= above_now;
          state_r <= ST_INSERT;
        end
        ST_INSERT: begin
          count_r <= count_r + 1'b1;
          state_r <= ST_READ;
        end
        ST_READ: begin
          median_r <= value_r[middle*VP_DIFF_W+:VP_DIFF_W];
          done_r   <= 1'b1;
          state_r  <= ST_IDLE;
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  assign full_o   = (size_r == size_i) && (count_r == size_r);
  assign done_o   = done_r;
  assign median_o = median_r;

endmodule
