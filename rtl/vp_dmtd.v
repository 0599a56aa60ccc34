module vp_dmtd #(
    parameter integer VP_EXTREF_EN  = 1,
    parameter integer VP_DMTD_LOG2  = 14,
    parameter integer VP_STAMP_STEP = 156 << (14 - VP_DMTD_LOG2)
) (
    clk_dmtd_i,
    rst_dmtd_n_i,
    clk_ref_i,
    rst_ref_n_i,
    smp_ref_clk_i,
    smp_rx_clk_i,
    smp_ext_10m_i,
    cfg_hyst_i,
    cfg_avg_log2_i,
    link_up_i,
    link_epoch_i,
    hlp_locked_i,
    loc_last_i,
    smp_valid_o,
    smp_ref_tag_o,
    smp_ref_period_o,
    smp_ref_slip_o,
    smp_rx_ok_o,
    smp_rx_phase_o,
    smp_rx_period_o,
    smp_rx_slip_o,
    smp_ext_ok_o,
    smp_ext_phase_o,
    smp_ext_period_o,
    smp_ext_slip_o,
    rx_avg_o,
    rx_avg_valid_o,
    rx_avg_epoch_o,
    ext_avg_o,
    ext_avg_valid_o,
    rx_stamp_fine_o,
    rx_stamp_sel_o,
    rx_stamp_phase_o,
    rx_stamp_epoch_o,
    rx_stamp_calm_o,
    dmtd_up_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG2 = VP_DMTD_LOG2;
  localparam integer AVG_W = VP_DMTD_LOG2 + VP_AVG_FRAC_W;
  localparam integer STAMP_W = AVG_W + 2;
  localparam integer EXT_PHASE_W = VP_DMTD_LOG2 - 2;
  localparam integer EXT_AVG_W = EXT_PHASE_W + VP_AVG_FRAC_W;
  localparam integer AVG_LOG2_W = 4;
  localparam integer DECIMATE_W = 5;
  localparam [DECIMATE_W-1:0] DECIMATE_LAST = 5'd24;
  localparam integer EXT_TAG_STEP = 25;
  localparam integer CFG_W = VP_HYST_W + AVG_LOG2_W + 1 + VP_EPOCH_W + 1;
  localparam integer CHAN_W = 1 + LOG2 + VP_PER_W + 1;
  localparam integer SMP_W = VP_TAG_W + VP_PER_W + 1 + 2 * CHAN_W + AVG_W + 1 + VP_EPOCH_W + AVG_W + 1;
  localparam [VP_PER_W-1:0] PER_ONES = {VP_PER_W{1'b1}};
  localparam integer REF_LIM_W = VP_PER_W + 1;

  input wire clk_dmtd_i;
  input wire rst_dmtd_n_i;
  input wire clk_ref_i;
  input wire rst_ref_n_i;
  input wire smp_ref_clk_i;
  input wire smp_rx_clk_i;
  input wire smp_ext_10m_i;
  input wire [VP_HYST_W-1:0] cfg_hyst_i;
  input wire [AVG_LOG2_W-1:0] cfg_avg_log2_i;
  input wire link_up_i;
  input wire [VP_EPOCH_W-1:0] link_epoch_i;
  input wire hlp_locked_i;
  input wire [VP_DAC_W-1:0] loc_last_i;
  output wire smp_valid_o;
  output wire [VP_TAG_W-1:0] smp_ref_tag_o;
  output wire [VP_PER_W-1:0] smp_ref_period_o;
  output wire smp_ref_slip_o;
  output wire smp_rx_ok_o;
  output wire [LOG2-1:0] smp_rx_phase_o;
  output wire [VP_PER_W-1:0] smp_rx_period_o;
  output wire smp_rx_slip_o;
  output wire smp_ext_ok_o;
  output wire [LOG2-1:0] smp_ext_phase_o;
  output wire [VP_PER_W-1:0] smp_ext_period_o;
  output wire smp_ext_slip_o;
  output wire [AVG_W-1:0] rx_avg_o;
  output wire rx_avg_valid_o;
  output wire [VP_EPOCH_W-1:0] rx_avg_epoch_o;
  output wire [AVG_W-1:0] ext_avg_o;
  output wire ext_avg_valid_o;
  output wire rx_stamp_fine_o;
  output wire [1:0] rx_stamp_sel_o;
  output wire [STAMP_W-1:0] rx_stamp_phase_o;
  output wire [VP_EPOCH_W-1:0] rx_stamp_epoch_o;
  output wire rx_stamp_calm_o;
  output wire dmtd_up_o;

  // ref side: configuration sender
  wire [     CFG_W-1:0] cfg_word;
  reg  [     CFG_W-1:0] cfg_sent_r;
  reg                   cfg_sent_ok_r;
  wire                  cfg_push;
  wire                  cfg_src_ready;
  wire                  cfg_src_up;

  // dmtd side: configuration copy
  wire                  cfg_take;
  wire [     CFG_W-1:0] cfg_rx_word;
  wire                  cfg_up;
  wire [ VP_HYST_W-1:0] cfg_rx_hyst;
  wire [AVG_LOG2_W-1:0] cfg_rx_avg_log2;
  wire                  cfg_rx_link;
  wire [VP_EPOCH_W-1:0] cfg_rx_epoch;
  wire                  cfg_rx_locked;
  reg                   cfg_seen_r;
  reg  [ VP_HYST_W-1:0] hyst_r;
  reg  [AVG_LOG2_W-1:0] avg_log2_r;
  reg                   link_r;
  reg  [VP_EPOCH_W-1:0] epoch_r;
  reg                   locked_r;
  reg                   link_d;
  reg  [AVG_LOG2_W-1:0] avg_log2_d;
  reg  [VP_EPOCH_W-1:0] epoch_d;
  reg                   locked_d;

  // tag counter and ext decimation
  reg  [  VP_TAG_W-1:0] tag_r;
  reg  [DECIMATE_W-1:0] decimate_r;
  wire                  ext_sample_en;

  // channels
  wire                  ref_edge;
  wire [  VP_TAG_W-1:0] ref_tag;
  wire [  VP_PER_W-1:0] ref_period;
  // the ref channel has no missing-edge check, samples form on its edges
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  VP_PER_W-1:0] ref_age;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  rx_edge;
  wire [  VP_TAG_W-1:0] rx_tag;
  wire [  VP_PER_W-1:0] rx_period;
  wire [  VP_PER_W-1:0] rx_age;

  // ref slip and sample alignment
  reg  [  VP_PER_W-1:0] ref_prev_period_r;
  reg                   ref_prev_bad_r;
  reg  [ REF_LIM_W-1:0] ref_lo_r;
  reg  [ REF_LIM_W-1:0] ref_hi_r;
  wire                  ref_slip;
  reg  [  VP_TAG_W-1:0] ref_tag_f_r;
  reg  [  VP_PER_W-1:0] ref_period_f_r;
  reg                   ref_slip_f_r;
  reg  [  VP_TAG_W-1:0] ref_tag_s_r;
  reg  [  VP_PER_W-1:0] ref_period_s_r;
  reg                   ref_slip_s_r;

  // rx pairing and average
  wire                  rx_avg_in;
  wire [      LOG2-1:0] rx_avg_phase;
  wire                  rx_pair_clear;
  wire                  rx_sample;
  wire                  rx_ok;
  wire [      LOG2-1:0] rx_phase;
  wire [  VP_PER_W-1:0] rx_sample_period;
  wire                  rx_slip;
  wire                  rx_clear;
  wire [     AVG_W-1:0] rx_avg;
  wire                  rx_valid;

  // ext pairing and average
  wire                  ext_ok;
  wire [      LOG2-1:0] ext_phase;
  wire [  VP_PER_W-1:0] ext_sample_period;
  wire                  ext_slip;
  wire [     AVG_W-1:0] ext_avg;
  wire                  ext_valid;
  wire                  avg_common_clear;

  // sample staging and crossing
  wire [     SMP_W-1:0] stage_d;
  reg  [     SMP_W-1:0] stage_r;
  reg                   stage_pend_r;
  wire                  smp_push;
  wire                  smp_src_ready;
  wire                  smp_src_up;
  wire                  smp_take;
  wire [     SMP_W-1:0] smp_word;
  wire                  smp_up;

  // ref side: fields of the last sample
  wire [     AVG_W-1:0] x_rx_avg;
  wire                  x_rx_valid;
  wire [VP_EPOCH_W-1:0] x_rx_epoch;
  wire [     AVG_W-1:0] x_ext_avg;
  wire                  x_ext_valid;
  reg  [     AVG_W-1:0] rx_avg_r;
  reg                   rx_avg_valid_r;
  reg  [VP_EPOCH_W-1:0] rx_avg_epoch_r;
  reg  [     AVG_W-1:0] ext_avg_r;
  reg                   ext_avg_valid_r;
  reg                   dmtd_up_r;

  // configuration crossing, ref to dmtd
  assign cfg_word = {cfg_hyst_i, cfg_avg_log2_i, link_up_i, link_epoch_i, hlp_locked_i};
  assign cfg_push = cfg_src_ready && (!cfg_sent_ok_r || (cfg_word != cfg_sent_r));

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      cfg_sent_r    <= {CFG_W{1'b0}};
      cfg_sent_ok_r <= 1'b0;
    end else if (!cfg_src_up) begin
      cfg_sent_ok_r <= 1'b0;
    end else if (cfg_push) begin
      cfg_sent_r    <= cfg_word;
      cfg_sent_ok_r <= 1'b1;
    end
  end

  vp_hold_xfer #(
      .WIDTH(CFG_W)
  ) u_cfg_xfer (
      .src_clk_i  (clk_ref_i),
      .src_rst_n_i(rst_ref_n_i),
      .src_valid_i(cfg_push),
      .src_data_i (cfg_word),
      .src_ready_o(cfg_src_ready),
      .src_up_o   (cfg_src_up),
      .dst_clk_i  (clk_dmtd_i),
      .dst_rst_n_i(rst_dmtd_n_i),
      .dst_valid_o(cfg_take),
      .dst_data_o (cfg_rx_word),
      .dst_up_o   (cfg_up)
  );

  assign {cfg_rx_hyst, cfg_rx_avg_log2, cfg_rx_link, cfg_rx_epoch, cfg_rx_locked} = cfg_rx_word;

  // link and lock read as down while the ref side is in reset
  always @(*) begin
    link_d     = link_r;
    locked_d   = locked_r;
    epoch_d    = epoch_r;
    avg_log2_d = avg_log2_r;
    if (!cfg_up) begin
      link_d   = 1'b0;
      locked_d = 1'b0;
    end else if (cfg_take) begin
      link_d     = cfg_rx_link;
      locked_d   = cfg_rx_locked;
      epoch_d    = cfg_rx_epoch;
      avg_log2_d = cfg_rx_avg_log2;
    end
  end

  always @(posedge clk_dmtd_i or negedge rst_dmtd_n_i) begin
    if (!rst_dmtd_n_i) begin
      cfg_seen_r <= 1'b0;
      hyst_r     <= {VP_HYST_W{1'b0}};
      avg_log2_r <= {AVG_LOG2_W{1'b0}};
      link_r     <= 1'b0;
      epoch_r    <= {VP_EPOCH_W{1'b0}};
      locked_r   <= 1'b0;
    end else begin
      link_r     <= link_d;
      locked_r   <= locked_d;
      epoch_r    <= epoch_d;
      avg_log2_r <= avg_log2_d;
      if (cfg_take) begin
        cfg_seen_r <= 1'b1;
        hyst_r     <= cfg_rx_hyst;
      end
    end
  end

  // tag counter and ext decimation
  always @(posedge clk_dmtd_i or negedge rst_dmtd_n_i) begin
    if (!rst_dmtd_n_i) begin
      tag_r      <= {VP_TAG_W{1'b0}};
      decimate_r <= {DECIMATE_W{1'b0}};
    end else begin
      tag_r      <= tag_r + 1'b1;
      decimate_r <= (decimate_r == DECIMATE_LAST) ? {DECIMATE_W{1'b0}} : decimate_r + 1'b1;
    end
  end

  assign ext_sample_en = (decimate_r == {DECIMATE_W{1'b0}});

  // ref and rx channels
  vp_dmtd_chan #(
      .VP_DMTD_LOG2(VP_DMTD_LOG2),
      .TAG_STEP    (1)
  ) u_ref_chan (
      .clk_i        (clk_dmtd_i),
      .rst_n_i      (rst_dmtd_n_i),
      .smp_clk_i    (smp_ref_clk_i),
      .run_i        (cfg_seen_r),
      .sample_en_i  (1'b1),
      .tag_i        (tag_r),
      .hyst_i       (hyst_r),
      .edge_o       (ref_edge),
      .edge_tag_o   (ref_tag),
      .edge_period_o(ref_period),
      .age_o        (ref_age)
  );

  vp_dmtd_chan #(
      .VP_DMTD_LOG2(VP_DMTD_LOG2),
      .TAG_STEP    (1)
  ) u_rx_chan (
      .clk_i        (clk_dmtd_i),
      .rst_n_i      (rst_dmtd_n_i),
      .smp_clk_i    (smp_rx_clk_i),
      .run_i        (cfg_seen_r),
      .sample_en_i  (1'b1),
      .tag_i        (tag_r),
      .hyst_i       (hyst_r),
      .edge_o       (rx_edge),
      .edge_tag_o   (rx_tag),
      .edge_period_o(rx_period),
      .age_o        (rx_age)
  );

  // ref slip against the previous ref period
  assign ref_slip = ref_prev_bad_r || (ref_period == PER_ONES) ||
      ({1'b0, ref_period} < ref_lo_r) || ({1'b0, ref_period} > ref_hi_r);

  always @(posedge clk_dmtd_i or negedge rst_dmtd_n_i) begin
    if (!rst_dmtd_n_i) begin
      ref_prev_period_r <= PER_ONES;
      ref_prev_bad_r    <= 1'b1;
      ref_lo_r          <= {REF_LIM_W{1'b0}};
      ref_hi_r          <= {REF_LIM_W{1'b0}};
      ref_tag_f_r       <= {VP_TAG_W{1'b0}};
      ref_period_f_r    <= {VP_PER_W{1'b0}};
      ref_slip_f_r      <= 1'b0;
      ref_tag_s_r       <= {VP_TAG_W{1'b0}};
      ref_period_s_r    <= {VP_PER_W{1'b0}};
      ref_slip_s_r      <= 1'b0;
    end else begin
      ref_prev_bad_r <= (ref_prev_period_r == PER_ONES);
      ref_lo_r       <= {1'b0, ref_prev_period_r} - {4'd0, ref_prev_period_r[VP_PER_W-1:3]};
      ref_hi_r       <= {1'b0, ref_prev_period_r} + {4'd0, ref_prev_period_r[VP_PER_W-1:3]};
      if (ref_edge) begin
        ref_prev_period_r <= ref_period;
        ref_tag_f_r       <= ref_tag;
        ref_period_f_r    <= ref_period;
        ref_slip_f_r      <= ref_slip;
      end
      ref_tag_s_r    <= ref_tag_f_r;
      ref_period_s_r <= ref_period_f_r;
      ref_slip_s_r   <= ref_slip_f_r;
    end
  end

  // rx pairing and average
  vp_dmtd_pair #(
      .PHASE_W    (LOG2),
      .EXT_CHANNEL(0)
  ) u_rx_pair (
      .clk_i          (clk_dmtd_i),
      .rst_n_i        (rst_dmtd_n_i),
      .ref_edge_i     (ref_edge),
      .ref_tag_i      (ref_tag),
      .ref_period_i   (ref_period),
      .edge_i         (rx_edge),
      .tag_i          (rx_tag),
      .period_i       (rx_period),
      .age_i          (rx_age),
      .avg_valid_o    (rx_avg_in),
      .avg_phase_o    (rx_avg_phase),
      .avg_clear_o    (rx_pair_clear),
      .sample_o       (rx_sample),
      .sample_ok_o    (rx_ok),
      .sample_phase_o (rx_phase),
      .sample_period_o(rx_sample_period),
      .sample_slip_o  (rx_slip)
  );

  // a clear takes effect in the cycle the new state is loaded
  assign avg_common_clear = !locked_d || (avg_log2_d != avg_log2_r);
  assign rx_clear = avg_common_clear || !link_d || (epoch_d != epoch_r) || rx_pair_clear;

  vp_dmtd_avg #(
      .PHASE_W(LOG2)
  ) u_rx_avg (
      .clk_i     (clk_dmtd_i),
      .rst_n_i   (rst_dmtd_n_i),
      .clear_i   (rx_clear),
      .avg_log2_i(avg_log2_r),
      .in_valid_i(rx_avg_in),
      .in_phase_i(rx_avg_phase),
      .avg_o     (rx_avg),
      .valid_o   (rx_valid)
  );

  // ext channel
  generate
    if (VP_EXTREF_EN != 0) begin : g_ext
      wire                   edge_seen;
      wire [   VP_TAG_W-1:0] edge_tag;
      wire [   VP_PER_W-1:0] edge_period;
      wire [   VP_PER_W-1:0] edge_age;
      wire                   avg_in;
      wire [EXT_PHASE_W-1:0] avg_phase;
      wire                   pair_clear;
      wire                   sample;
      wire [EXT_PHASE_W-1:0] phase;
      wire [  EXT_AVG_W-1:0] avg;

      vp_dmtd_chan #(
          .VP_DMTD_LOG2(VP_DMTD_LOG2),
          .TAG_STEP    (EXT_TAG_STEP)
      ) u_ext_chan (
          .clk_i        (clk_dmtd_i),
          .rst_n_i      (rst_dmtd_n_i),
          .smp_clk_i    (smp_ext_10m_i),
          .run_i        (cfg_seen_r),
          .sample_en_i  (ext_sample_en),
          .tag_i        (tag_r),
          .hyst_i       (hyst_r),
          .edge_o       (edge_seen),
          .edge_tag_o   (edge_tag),
          .edge_period_o(edge_period),
          .age_o        (edge_age)
      );

      vp_dmtd_pair #(
          .PHASE_W    (EXT_PHASE_W),
          .EXT_CHANNEL(1)
      ) u_ext_pair (
          .clk_i          (clk_dmtd_i),
          .rst_n_i        (rst_dmtd_n_i),
          .ref_edge_i     (ref_edge),
          .ref_tag_i      (ref_tag),
          .ref_period_i   (ref_period),
          .edge_i         (edge_seen),
          .tag_i          (edge_tag),
          .period_i       (edge_period),
          .age_i          (edge_age),
          .avg_valid_o    (avg_in),
          .avg_phase_o    (avg_phase),
          .avg_clear_o    (pair_clear),
          .sample_o       (sample),
          .sample_ok_o    (ext_ok),
          .sample_phase_o (phase),
          .sample_period_o(ext_sample_period),
          .sample_slip_o  (ext_slip)
      );

      vp_dmtd_avg #(
          .PHASE_W(EXT_PHASE_W)
      ) u_ext_avg (
          .clk_i     (clk_dmtd_i),
          .rst_n_i   (rst_dmtd_n_i),
          .clear_i   (avg_common_clear || pair_clear),
          .avg_log2_i(avg_log2_r),
          .in_valid_i(avg_in),
          .in_phase_i(avg_phase),
          .avg_o     (avg),
          .valid_o   (ext_valid)
      );

      assign ext_phase = {2'b00, phase};
      assign ext_avg   = {2'b00, avg};

      // both pairing blocks see the same ref edges
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_sample = sample;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_no_ext
      assign ext_ok            = 1'b0;
      assign ext_phase         = {LOG2{1'b0}};
      assign ext_sample_period = {VP_PER_W{1'b0}};
      assign ext_slip          = 1'b0;
      assign ext_avg           = {AVG_W{1'b0}};
      assign ext_valid         = 1'b0;

      // the 10 MHz channel is left out of this build
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ext = smp_ext_10m_i ^ ext_sample_en;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // sample staging
  assign stage_d = {
    ref_tag_s_r,
    ref_period_s_r,
    ref_slip_s_r,
    rx_ok,
    rx_phase,
    rx_sample_period,
    rx_slip,
    ext_ok,
    ext_phase,
    ext_sample_period,
    ext_slip,
    rx_avg,
    rx_valid,
    epoch_r,
    ext_avg,
    ext_valid
  };

  assign smp_push = stage_pend_r && smp_src_ready;

  // a newer sample replaces one that has not left yet
  always @(posedge clk_dmtd_i or negedge rst_dmtd_n_i) begin
    if (!rst_dmtd_n_i) begin
      stage_r      <= {SMP_W{1'b0}};
      stage_pend_r <= 1'b0;
    end else begin
      if (rx_sample) begin
        stage_r <= stage_d;
      end
      stage_pend_r <= smp_src_up && (rx_sample || (stage_pend_r && !smp_push));
    end
  end

  vp_hold_xfer #(
      .WIDTH(SMP_W)
  ) u_smp_xfer (
      .src_clk_i  (clk_dmtd_i),
      .src_rst_n_i(rst_dmtd_n_i),
      .src_valid_i(smp_push),
      .src_data_i (stage_r),
      .src_ready_o(smp_src_ready),
      .src_up_o   (smp_src_up),
      .dst_clk_i  (clk_ref_i),
      .dst_rst_n_i(rst_ref_n_i),
      .dst_valid_o(smp_take),
      .dst_data_o (smp_word),
      .dst_up_o   (smp_up)
  );

  // ref side outputs
  assign {
    smp_ref_tag_o,
    smp_ref_period_o,
    smp_ref_slip_o,
    smp_rx_ok_o,
    smp_rx_phase_o,
    smp_rx_period_o,
    smp_rx_slip_o,
    smp_ext_ok_o,
    smp_ext_phase_o,
    smp_ext_period_o,
    smp_ext_slip_o,
    x_rx_avg,
    x_rx_valid,
    x_rx_epoch,
    x_ext_avg,
    x_ext_valid
  } = smp_word;

  assign smp_valid_o = smp_take;

  // gate averages with the ref-side link and lock state
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      rx_avg_r        <= {AVG_W{1'b0}};
      rx_avg_valid_r  <= 1'b0;
      rx_avg_epoch_r  <= {VP_EPOCH_W{1'b0}};
      ext_avg_r       <= {AVG_W{1'b0}};
      ext_avg_valid_r <= 1'b0;
      dmtd_up_r       <= 1'b0;
    end else begin
      rx_avg_r        <= x_rx_avg;
      rx_avg_valid_r  <= x_rx_valid && link_up_i && hlp_locked_i && (x_rx_epoch == link_epoch_i);
      rx_avg_epoch_r  <= x_rx_epoch;
      ext_avg_r       <= x_ext_avg;
      ext_avg_valid_r <= x_ext_valid && hlp_locked_i;
      if (!smp_up) begin
        dmtd_up_r <= 1'b0;
      end else if (smp_take) begin
        dmtd_up_r <= 1'b1;
      end
    end
  end

  assign rx_avg_o        = rx_avg_r;
  assign rx_avg_valid_o  = rx_avg_valid_r;
  assign rx_avg_epoch_o  = rx_avg_epoch_r;
  assign ext_avg_o       = ext_avg_r;
  assign ext_avg_valid_o = ext_avg_valid_r;
  assign dmtd_up_o       = dmtd_up_r;

  // stamp phase from the newest rx sample
  vp_dmtd_stamp #(
      .VP_DMTD_LOG2 (VP_DMTD_LOG2),
      .VP_STAMP_STEP(VP_STAMP_STEP)
  ) u_stamp (
      .clk_i           (clk_ref_i),
      .rst_n_i         (rst_ref_n_i),
      .smp_valid_i     (smp_take),
      .smp_ref_period_i(smp_ref_period_o),
      .smp_ref_slip_i  (smp_ref_slip_o),
      .smp_rx_ok_i     (smp_rx_ok_o),
      .smp_rx_phase_i  (smp_rx_phase_o),
      .smp_rx_period_i (smp_rx_period_o),
      .smp_rx_slip_i   (smp_rx_slip_o),
      .dmtd_up_i       (dmtd_up_r),
      .avg_i           (rx_avg_r),
      .avg_valid_i     (rx_avg_valid_r),
      .avg_epoch_i     (rx_avg_epoch_r),
      .loc_last_i      (loc_last_i),
      .stamp_fine_o    (rx_stamp_fine_o),
      .stamp_sel_o     (rx_stamp_sel_o),
      .stamp_phase_o   (rx_stamp_phase_o),
      .stamp_epoch_o   (rx_stamp_epoch_o),
      .stamp_calm_o    (rx_stamp_calm_o)
  );

endmodule
