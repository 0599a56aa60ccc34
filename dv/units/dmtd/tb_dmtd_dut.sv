module tb_dmtd_dut #(
    parameter int VP_EXTREF_EN = 1,
    parameter int VP_DMTD_LOG2 = 14
) (
    input  logic        clk_dmtd,
    input  logic        clk_ref,
    input  logic        rst_dmtd_raw_n,
    input  logic        rst_ref_raw_n,
    input  logic        smp_ref_clk,
    input  logic        smp_rx_clk,
    input  logic        smp_ext_10m,
    input  logic [ 7:0] cfg_hyst,
    input  logic [ 3:0] cfg_avg_log2,
    input  logic        link_up,
    input  logic [ 7:0] link_epoch,
    input  logic        hlp_locked,
    input  logic [15:0] loc_last,
    output logic        rst_dmtd_n,
    output logic        rst_ref_n,
    output logic        smp_valid,
    output logic [23:0] smp_ref_tag,
    output logic [23:0] smp_ref_period,
    output logic        smp_ref_slip,
    output logic        smp_rx_ok,
    output logic [13:0] smp_rx_phase,
    output logic [23:0] smp_rx_period,
    output logic        smp_rx_slip,
    output logic        smp_ext_ok,
    output logic [13:0] smp_ext_phase,
    output logic [23:0] smp_ext_period,
    output logic        smp_ext_slip,
    output logic [17:0] rx_avg,
    output logic        rx_avg_valid,
    output logic [ 7:0] rx_avg_epoch,
    output logic [17:0] ext_avg,
    output logic        ext_avg_valid,
    output logic        rx_stamp_fine,
    output logic [ 1:0] rx_stamp_sel,
    output logic [19:0] rx_stamp_phase,
    output logic [ 7:0] rx_stamp_epoch,
    output logic        rx_stamp_calm,
    output logic        dmtd_up
);

  localparam int LOG2 = VP_DMTD_LOG2;
  localparam int AVG_W = LOG2 + 4;

  logic [LOG2-1:0] rx_phase;
  logic [LOG2-1:0] ext_phase;
  logic [AVG_W-1:0] rx_average;
  logic [AVG_W-1:0] ext_average;
  logic [AVG_W+1:0] stamp_phase;

  vp_rst_sync u_rst_dmtd (
      .clk_i  (clk_dmtd),
      .rst_n_i(rst_dmtd_raw_n),
      .rst_n_o(rst_dmtd_n)
  );

  vp_rst_sync u_rst_ref (
      .clk_i  (clk_ref),
      .rst_n_i(rst_ref_raw_n),
      .rst_n_o(rst_ref_n)
  );

  vp_dmtd #(
      .VP_EXTREF_EN(VP_EXTREF_EN),
      .VP_DMTD_LOG2(VP_DMTD_LOG2)
  ) u_dmtd (
      .clk_dmtd_i      (clk_dmtd),
      .rst_dmtd_n_i    (rst_dmtd_n),
      .clk_ref_i       (clk_ref),
      .rst_ref_n_i     (rst_ref_n),
      .smp_ref_clk_i   (smp_ref_clk),
      .smp_rx_clk_i    (smp_rx_clk),
      .smp_ext_10m_i   (smp_ext_10m),
      .cfg_hyst_i      (cfg_hyst),
      .cfg_avg_log2_i  (cfg_avg_log2),
      .link_up_i       (link_up),
      .link_epoch_i    (link_epoch),
      .hlp_locked_i    (hlp_locked),
      .loc_last_i      (loc_last),
      .smp_valid_o     (smp_valid),
      .smp_ref_tag_o   (smp_ref_tag),
      .smp_ref_period_o(smp_ref_period),
      .smp_ref_slip_o  (smp_ref_slip),
      .smp_rx_ok_o     (smp_rx_ok),
      .smp_rx_phase_o  (rx_phase),
      .smp_rx_period_o (smp_rx_period),
      .smp_rx_slip_o   (smp_rx_slip),
      .smp_ext_ok_o    (smp_ext_ok),
      .smp_ext_phase_o (ext_phase),
      .smp_ext_period_o(smp_ext_period),
      .smp_ext_slip_o  (smp_ext_slip),
      .rx_avg_o        (rx_average),
      .rx_avg_valid_o  (rx_avg_valid),
      .rx_avg_epoch_o  (rx_avg_epoch),
      .ext_avg_o       (ext_average),
      .ext_avg_valid_o (ext_avg_valid),
      .rx_stamp_fine_o (rx_stamp_fine),
      .rx_stamp_sel_o  (rx_stamp_sel),
      .rx_stamp_phase_o(stamp_phase),
      .rx_stamp_epoch_o(rx_stamp_epoch),
      .rx_stamp_calm_o (rx_stamp_calm),
      .dmtd_up_o       (dmtd_up)
  );

  assign smp_rx_phase = 14'(rx_phase);
  assign smp_ext_phase = 14'(ext_phase);
  assign rx_avg = 18'(rx_average);
  assign ext_avg = 18'(ext_average);
  assign rx_stamp_phase = 20'($signed(stamp_phase));

endmodule
