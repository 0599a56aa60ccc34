// each domain reset alone in mid-traffic, then an access in its first cycle
module vp_top_cover (
    input logic       clk_ref_i,
    input logic       clk_rx_i,
    input logic       rst_por_n_i,
    input logic       rst_ref_n_i,
    input logic       rst_rx_n_i,
    input logic       rst_dmtd_n_i,
    input logic       rst_ref_n,
    input logic       rst_rx_n,
    input logic       apb_psel_i,
    input logic [1:0] pcs_rx_dv_i,
    input logic [1:0] pcs_tx_en_o,
    input logic       dac_loc_cs_n_o,
    input logic       dac_hlp_cs_n_o,
    input logic       dmtd_up
);

  wire line_busy = pcs_rx_dv_i != 2'b00 || pcs_tx_en_o != 2'b00;
  wire dac_busy = !dac_loc_cs_n_o || !dac_hlp_cs_n_o;

  // ref reset, seen from the ref clock; its access is an apb transfer
  // waiting in the first cycle the synchronized reset is high again
  logic ref_prev;
  logic ref_sync_prev;
  logic ref_armed;

  wire  ref_fall = ref_prev && !rst_ref_n_i;
  wire  ref_alone = rst_por_n_i && rst_rx_n_i && rst_dmtd_n_i;
  wire  ref_first = rst_ref_n && !ref_sync_prev;

  always_ff @(posedge clk_ref_i) begin
    ref_prev      <= rst_ref_n_i;
    ref_sync_prev <= rst_ref_n;
    if (!ref_alone && !rst_ref_n) ref_armed <= 1'b0;
    else if (ref_fall) ref_armed <= line_busy || dac_busy;
    else if (ref_first) ref_armed <= 1'b0;
  end

  c_ref_reset_in_traffic : cover property (@(posedge clk_ref_i)
      ref_fall && ref_alone && (line_busy || dac_busy));
  c_ref_reset_then_access : cover property (@(posedge clk_ref_i)
      ref_armed && ref_first && apb_psel_i);

  // dmtd reset, seen from the ref clock; its access is an apb transfer in the
  // first ref cycle after the reset input rises
  logic dmtd_prev;
  logic dmtd_armed;
  logic dmtd_after;

  wire  dmtd_fall = dmtd_prev && !rst_dmtd_n_i;
  wire  dmtd_rise = !dmtd_prev && rst_dmtd_n_i;
  wire  dmtd_alone = rst_por_n_i && rst_rx_n_i && rst_ref_n_i;

  always_ff @(posedge clk_ref_i) begin
    dmtd_prev  <= rst_dmtd_n_i;
    dmtd_after <= dmtd_armed && dmtd_rise;
    if (!dmtd_alone && !rst_dmtd_n_i) dmtd_armed <= 1'b0;
    else if (dmtd_fall) dmtd_armed <= dmtd_up;
    else if (dmtd_rise) dmtd_armed <= 1'b0;
  end

  c_dmtd_reset_in_traffic : cover property (@(posedge clk_ref_i)
      dmtd_fall && dmtd_alone && dmtd_up);
  c_dmtd_reset_then_access : cover property (@(posedge clk_ref_i) dmtd_after && apb_psel_i);

  // rx reset, seen from the rx clock; its access is a word in the first cycle
  logic rx_prev;
  logic rx_sync_prev;
  logic rx_armed;
  wire  rx_fall = rx_prev && !rst_rx_n_i;
  wire  rx_alone = rst_por_n_i && rst_ref_n_i && rst_dmtd_n_i;

  always_ff @(posedge clk_rx_i) begin
    rx_prev      <= rst_rx_n_i;
    rx_sync_prev <= rst_rx_n;
    if (!rx_alone && !rst_rx_n) rx_armed <= 1'b0;
    else if (rx_fall) rx_armed <= pcs_rx_dv_i != 2'b00;
    else if (rst_rx_n && rx_sync_prev) rx_armed <= 1'b0;
  end

  c_rx_reset_in_traffic : cover property (@(posedge clk_rx_i)
      rx_fall && rx_alone && pcs_rx_dv_i != 2'b00);
  c_rx_reset_then_access : cover property (@(posedge clk_rx_i)
      rx_armed && rst_rx_n && !rx_sync_prev && pcs_rx_dv_i != 2'b00);

endmodule

bind vp_top vp_top_cover u_top_cover (
    .clk_ref_i     (clk_ref_i),
    .clk_rx_i      (clk_rx_i),
    .rst_por_n_i   (rst_por_n_i),
    .rst_ref_n_i   (rst_ref_n_i),
    .rst_rx_n_i    (rst_rx_n_i),
    .rst_dmtd_n_i  (rst_dmtd_n_i),
    .rst_ref_n     (rst_ref_n),
    .rst_rx_n      (rst_rx_n),
    .apb_psel_i    (apb_psel_i),
    .pcs_rx_dv_i   (pcs_rx_dv_i),
    .pcs_tx_en_o   (pcs_tx_en_o),
    .dac_loc_cs_n_o(dac_loc_cs_n_o),
    .dac_hlp_cs_n_o(dac_hlp_cs_n_o),
    .dmtd_up       (dmtd_up)
);
