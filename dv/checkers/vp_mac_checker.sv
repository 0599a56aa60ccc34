module vp_mac_checker #(
    parameter int LOG2 = 14
) (
    input logic            clk_ref_i,
    input logic            rst_ref_n_i,
    input logic            rd_active,
    input logic            rx_valid_o,
    input logic            rx_sof_o,
    input logic            rx_eof_o,
    input logic [     3:0] rx_fnum_o,
    input logic            rx_ts_valid_o,
    input logic [     3:0] rx_ts_fnum_o,
    input logic            tx_valid_i,
    input logic            tx_sof_i,
    input logic            tx_eof_i,
    input logic            tx_ready_o,
    input logic [    15:0] pcs_tx_data_o,
    input logic [     1:0] pcs_tx_en_o,
    input logic [     1:0] pcs_tx_er_o,
    input logic            tx_ts_valid_o,
    input logic            link_up_o,
    input logic [     7:0] link_epoch_o,
    input logic            dmtd_stamp_fine_i,
    input logic [     1:0] dmtd_stamp_sel_i,
    input logic [LOG2+5:0] dmtd_stamp_phase_i
);

  localparam longint N = longint'(1) << LOG2;
  localparam longint QUARTER = 4 * N;
  localparam longint DEV_MAX = N / 4;

  longint stamp_phase;
  longint stamp_low;
  assign stamp_phase = longint'($signed(dmtd_stamp_phase_i));
  assign stamp_low   = longint'(dmtd_stamp_sel_i) * QUARTER;

  logic       rx_open;
  logic       tx_open;
  logic [3:0] ts_next;
  logic [3:0] sof_next;
  int         ts_ahead;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      rx_open  <= 1'b0;
      tx_open  <= 1'b0;
      ts_next  <= '0;
      sof_next <= '0;
      ts_ahead <= 0;
    end else begin
      if (rx_valid_o && rx_eof_o) begin
        rx_open <= 1'b0;
      end else if (rx_valid_o && rx_sof_o) begin
        rx_open <= 1'b1;
      end

      if (tx_valid_i && tx_ready_o && tx_eof_i) begin
        tx_open <= 1'b0;
      end else if (tx_valid_i && tx_ready_o && tx_sof_i) begin
        tx_open <= 1'b1;
      end

      if (!rd_active) begin
        ts_next  <= '0;
        sof_next <= '0;
        ts_ahead <= 0;
      end else begin
        if (rx_ts_valid_o) begin
          ts_next <= ts_next + 1'b1;
        end
        if (rx_valid_o && rx_sof_o) begin
          sof_next <= rx_fnum_o + 1'b1;
        end
        ts_ahead <= ts_ahead + int'(rx_ts_valid_o) - int'(rx_valid_o && rx_sof_o);
      end
    end
  end

  // receive stream: frames nest, timestamps in sfd order and ahead of their frame
  a_rx_sof_closed :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      rx_valid_o && rx_sof_o |-> !rx_open);

  a_rx_word_in_frame :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      rx_valid_o && !rx_sof_o |-> rx_open);

  a_rx_ts_order :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      rx_ts_valid_o |-> rx_ts_fnum_o == ts_next);

  a_rx_fnum_order :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      rx_valid_o && rx_sof_o && rd_active |-> rx_fnum_o == sof_next);

  a_rx_ts_before_sof :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      rx_valid_o && rx_sof_o && rd_active |-> ts_ahead > 0);

  // transmit stream: a word every cycle once a frame is accepted
  a_tx_ready_in_frame :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) tx_open |-> tx_ready_o);

  // line: preamble and sfd, then gap of six idle cycles
  a_tx_preamble :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) $rose(
      pcs_tx_en_o[0]
  ) |-> pcs_tx_en_o == 2'b11 && pcs_tx_data_o == 16'h5555 ##1 pcs_tx_data_o == 16'h5555 ##1
      pcs_tx_data_o == 16'h5555 ##1 pcs_tx_data_o == 16'hD555 ##[1:8] tx_ts_valid_o);

  a_tx_lane_order :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) pcs_tx_en_o != 2'b10);

  a_tx_gap :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) $fell(
      pcs_tx_en_o[0]
  ) |-> pcs_tx_en_o == 2'b00 [* 6]);

  a_tx_er_in_frame :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      pcs_tx_er_o != 2'b00 |-> pcs_tx_en_o == 2'b11);

  // stamp phase within D_MAX of one ref cycle and of the chosen quarter
  a_stamp_phase_range :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      dmtd_stamp_fine_i |-> stamp_phase >= -DEV_MAX && stamp_phase <= 16 * N + DEV_MAX - 1);

  a_stamp_sel_near_phase :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i)
      dmtd_stamp_fine_i |-> stamp_phase >= stamp_low - DEV_MAX &&
      stamp_phase <= stamp_low + QUARTER - 16 + DEV_MAX);

  // link epoch moves only as the link rises
  a_link_epoch :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_n_i) link_epoch_o != $past(
      link_epoch_o
  ) |-> $rose(
      link_up_o
  ));

endmodule

bind vp_mac vp_mac_checker #(
    .LOG2(VP_DMTD_LOG2)
) u_vp_mac_checker (
    .clk_ref_i         (clk_ref_i),
    .rst_ref_n_i       (rst_ref_n_i),
    .rd_active         (rd_active),
    .rx_valid_o        (rx_valid_o),
    .rx_sof_o          (rx_sof_o),
    .rx_eof_o          (rx_eof_o),
    .rx_fnum_o         (rx_fnum_o),
    .rx_ts_valid_o     (rx_ts_valid_o),
    .rx_ts_fnum_o      (rx_ts_fnum_o),
    .tx_valid_i        (tx_valid_i),
    .tx_sof_i          (tx_sof_i),
    .tx_eof_i          (tx_eof_i),
    .tx_ready_o        (tx_ready_o),
    .pcs_tx_data_o     (pcs_tx_data_o),
    .pcs_tx_en_o       (pcs_tx_en_o),
    .pcs_tx_er_o       (pcs_tx_er_o),
    .tx_ts_valid_o     (tx_ts_valid_o),
    .link_up_o         (link_up_o),
    .link_epoch_o      (link_epoch_o),
    .dmtd_stamp_fine_i (dmtd_stamp_fine_i),
    .dmtd_stamp_sel_i  (dmtd_stamp_sel_i),
    .dmtd_stamp_phase_i(dmtd_stamp_phase_i)
);
