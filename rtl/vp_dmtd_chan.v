module vp_dmtd_chan #(
    parameter integer VP_DMTD_LOG2 = 14,
    parameter integer TAG_STEP     = 1
) (
    clk_i,
    rst_n_i,
    smp_clk_i,
    run_i,
    sample_en_i,
    tag_i,
    hyst_i,
    edge_o,
    edge_tag_o,
    edge_period_o,
    age_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_n_i;
  input wire smp_clk_i;
  input wire run_i;
  input wire sample_en_i;
  input wire [VP_TAG_W-1:0] tag_i;
  input wire [VP_HYST_W-1:0] hyst_i;
  output wire edge_o;
  output wire [VP_TAG_W-1:0] edge_tag_o;
  output wire [VP_PER_W-1:0] edge_period_o;
  output wire [VP_PER_W-1:0] age_o;

  localparam integer OLD_W = VP_DMTD_LOG2 - 4;
  localparam [OLD_W-1:0] OLD_LAST = {OLD_W{1'b1}};
  localparam [VP_PER_W-1:0] PER_ONES = {VP_PER_W{1'b1}};
  localparam [VP_TAG_W-1:0] STEP = TAG_STEP[VP_TAG_W-1:0];
  localparam integer CENTRE = (TAG_STEP - 1) / 2;
  localparam [VP_TAG_W-1:0] CENTRE_OFFSET = CENTRE[VP_TAG_W-1:0];

  wire                 sample;

  // deglitcher state
  reg                  level_r;
  reg                  open_r;
  reg  [ VP_TAG_W-1:0] start_r;
  reg  [    OLD_W-1:0] old_r;
  reg  [VP_HYST_W-1:0] run_r;

  reg                  level_d;
  reg                  open_d;
  reg  [ VP_TAG_W-1:0] start_d;
  reg  [    OLD_W-1:0] old_d;
  reg  [VP_HYST_W-1:0] run_d;
  reg                  rise_d;
  reg  [ VP_TAG_W-1:0] rise_tag_d;

  wire [  VP_HYST_W:0] hyst_eff;
  wire [  VP_HYST_W:0] run_next;

  // edge and period stages
  reg                  rise_r;
  reg  [ VP_TAG_W-1:0] rise_tag_r;
  reg                  edge_r;
  reg  [ VP_TAG_W-1:0] edge_tag_r;
  reg  [ VP_PER_W-1:0] edge_period_r;
  reg  [ VP_TAG_W-1:0] last_tag_r;
  reg  [ VP_PER_W-1:0] age_r;
  wire [ VP_TAG_W-1:0] tag_diff;

  vp_dmtd_sampler u_sampler (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .clk_data_i(smp_clk_i),
      .sample_o  (sample)
  );

  assign hyst_eff = (hyst_i == {VP_HYST_W{1'b0}}) ? {{VP_HYST_W{1'b0}}, 1'b1} : {1'b0, hyst_i};
  assign run_next = {1'b0, run_r} + 1'b1;

  // deglitch
  // a decimated sample stands for the whole interval since the previous one, so its tag is
  // moved back to the middle of that interval to match the full-rate channels
  always @(*) begin
    level_d    = level_r;
    open_d     = open_r;
    start_d    = start_r;
    old_d      = old_r;
    run_d      = run_r;
    rise_d     = 1'b0;
    rise_tag_d = start_r + STEP * old_r - CENTRE_OFFSET;

    if (!run_i) begin
      level_d = 1'b0;
      open_d  = 1'b0;
      old_d   = {OLD_W{1'b0}};
      run_d   = {VP_HYST_W{1'b0}};
    end else if (sample_en_i) begin
      if (sample != level_r) begin
        if (!open_r) begin
          open_d     = 1'b1;
          start_d    = tag_i;
          old_d      = {OLD_W{1'b0}};
          rise_tag_d = tag_i - CENTRE_OFFSET;
        end
        if (run_next >= hyst_eff) begin
          level_d = sample;
          open_d  = 1'b0;
          run_d   = {VP_HYST_W{1'b0}};
          rise_d  = sample;
        end else begin
          run_d = run_next[VP_HYST_W-1:0];
        end
      end else begin
        run_d = {VP_HYST_W{1'b0}};
        if (open_r) begin
          if (old_r == OLD_LAST) begin
            open_d = 1'b0;
          end else begin
            old_d = old_r + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      level_r    <= 1'b0;
      open_r     <= 1'b0;
      start_r    <= {VP_TAG_W{1'b0}};
      old_r      <= {OLD_W{1'b0}};
      run_r      <= {VP_HYST_W{1'b0}};
      rise_r     <= 1'b0;
      rise_tag_r <= {VP_TAG_W{1'b0}};
    end else begin
      level_r    <= level_d;
      open_r     <= open_d;
      start_r    <= start_d;
      old_r      <= old_d;
      run_r      <= run_d;
      rise_r     <= rise_d;
      rise_tag_r <= rise_tag_d;
    end
  end

  // beat period
  assign tag_diff = rise_tag_r - last_tag_r;

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      edge_r        <= 1'b0;
      edge_tag_r    <= {VP_TAG_W{1'b0}};
      edge_period_r <= PER_ONES;
      last_tag_r    <= {VP_TAG_W{1'b0}};
      age_r         <= PER_ONES;
    end else begin
      edge_r <= rise_r;
      if (rise_r) begin
        edge_tag_r    <= rise_tag_r;
        edge_period_r <= (age_r == PER_ONES) ? PER_ONES : tag_diff[VP_PER_W-1:0];
        last_tag_r    <= rise_tag_r;
        age_r         <= {VP_PER_W{1'b0}};
      end else if (age_r != PER_ONES) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  assign edge_o        = edge_r;
  assign edge_tag_o    = edge_tag_r;
  assign edge_period_o = edge_period_r;
  assign age_o         = age_r;

endmodule
