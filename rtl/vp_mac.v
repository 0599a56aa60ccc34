module vp_mac #(
    parameter integer VP_DMTD_LOG2 = 14
) (
    input wire clk_ref_i,
    input wire rst_ref_n_i,
    input wire clk_rx_i,
    input wire rst_rx_n_i,

    // pcs receive, rx domain
    input wire [15:0] pcs_rx_data_i,
    input wire [ 1:0] pcs_rx_dv_i,
    input wire [ 1:0] pcs_rx_er_i,
    input wire        pcs_rx_sync_i,
    input wire [ 4:0] pcs_rx_bitslide_i,

    // pcs transmit
    output wire [15:0] pcs_tx_data_o,
    output wire [ 1:0] pcs_tx_en_o,
    output wire [ 1:0] pcs_tx_er_o,

    // time of day and stamp phase
    input wire [              47:0] tod_sec_i,
    input wire [              29:0] tod_ns_i,
    input wire [              15:0] tod_frac_i,
    input wire [               7:0] tod_step_epoch_i,
    input wire                      dmtd_stamp_fine_i,
    input wire [               1:0] dmtd_stamp_sel_i,
    input wire [VP_DMTD_LOG2+6-1:0] dmtd_stamp_phase_i,
    input wire [               7:0] dmtd_stamp_epoch_i,

    // link
    output wire       link_up_o,
    output wire [7:0] link_epoch_o,
    output wire [4:0] link_bitslide_o,

    // receive stream
    output reg        rx_valid_o,
    output reg [15:0] rx_data_o,
    output reg        rx_sof_o,
    output reg        rx_eof_o,
    output reg        rx_last_one_o,
    output reg [ 2:0] rx_status_o,
    output reg [ 3:0] rx_fnum_o,

    // receive timestamp
    output wire        rx_ts_valid_o,
    output wire [ 3:0] rx_ts_fnum_o,
    output wire [93:0] rx_ts_o,
    output wire        rx_ts_coarse_o,
    output wire [ 7:0] rx_ts_step_epoch_o,
    output wire [ 7:0] rx_ts_link_epoch_o,

    // transmit stream
    input  wire        tx_valid_i,
    input  wire [15:0] tx_data_i,
    input  wire        tx_sof_i,
    input  wire        tx_eof_i,
    input  wire        tx_last_one_i,
    input  wire [ 2:0] tx_tag_i,
    output wire        tx_ready_o,

    // transmit timestamp
    output wire        tx_ts_valid_o,
    output wire [ 2:0] tx_ts_tag_o,
    output wire [93:0] tx_ts_o,
    output wire [ 7:0] tx_ts_step_epoch_o,

    // events: tx frame sent, link up, link down
    output wire [2:0] mac_evt_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FIFO_ADDR_W = 4;
  localparam integer WORD_DATA_LSB = 0;
  localparam integer WORD_SOF = 16;
  localparam integer WORD_EOF = 17;
  localparam integer WORD_LAST_ONE = 18;
  localparam integer WORD_STATUS_LSB = 19;
  localparam integer WORD_FNUM_LSB = WORD_STATUS_LSB + VP_RXST_W;
  localparam integer WORD_W = WORD_FNUM_LSB + VP_FNUM_W;
  localparam integer CREDIT_W = 5;
  localparam [CREDIT_W-1:0] CREDIT_MAX = {CREDIT_W{1'b1}};

  // rx to fifo
  wire                 sfd_event;
  wire                 sfd_lane;
  wire [VP_FNUM_W-1:0] sfd_count;
  wire                 wr_en;
  wire [         15:0] wr_data;
  wire                 wr_sof;
  wire                 wr_eof;
  wire                 wr_last_one;
  wire [VP_RXST_W-1:0] wr_status;
  wire [VP_FNUM_W-1:0] wr_fnum;
  wire                 wr_full;
  wire                 wr_afull;
  wire                 wr_active;

  // fifo to ref
  wire                 rd_valid;
  wire                 rd_ready;
  wire [   WORD_W-1:0] rd_word;
  wire                 rd_active;
  wire                 head_sof;
  wire                 take;
  wire                 close;
  reg                  frame_open_r;
  reg  [ CREDIT_W-1:0] credit_r;

  // sfd crossing
  wire [VP_FNUM_W-1:0] rise_count;
  wire [VP_FNUM_W-1:0] fall_count;
  wire [VP_FNUM_W-1:0] stamp_index;
  wire                 stamp_lane;
  wire                 stamp_clear;

  wire                 link_rise;
  wire                 link_fall;
  wire                 tx_sent;

  vp_mac_rx u_rx (
      .clk_rx_i     (clk_rx_i),
      .rst_rx_n_i   (rst_rx_n_i),
      .pcs_rx_data_i(pcs_rx_data_i),
      .pcs_rx_dv_i  (pcs_rx_dv_i),
      .pcs_rx_er_i  (pcs_rx_er_i),
      .fnum_i       (sfd_count),
      .sfd_event_o  (sfd_event),
      .sfd_lane_o   (sfd_lane),
      .fifo_active_i(wr_active),
      .fifo_full_i  (wr_full),
      .fifo_afull_i (wr_afull),
      .wr_en_o      (wr_en),
      .wr_data_o    (wr_data),
      .wr_sof_o     (wr_sof),
      .wr_eof_o     (wr_eof),
      .wr_last_one_o(wr_last_one),
      .wr_status_o  (wr_status),
      .wr_fnum_o    (wr_fnum)
  );

  vp_afifo #(
      .DATA_W(WORD_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk_i   (clk_rx_i),
      .wr_rst_n_i (rst_rx_n_i),
      .wr_clear_i (1'b1),
      .wr_en_i    (wr_en),
      .wr_data_i  ({wr_fnum, wr_status, wr_last_one, wr_eof, wr_sof, wr_data}),
      .wr_full_o  (wr_full),
      .wr_afull_o (wr_afull),
      .wr_active_o(wr_active),
      .rd_clk_i   (clk_ref_i),
      .rd_rst_n_i (rst_ref_n_i),
      .rd_clear_i (stamp_clear),
      .rd_ready_i (rd_ready),
      .rd_valid_o (rd_valid),
      .rd_data_o  (rd_word),
      .rd_active_o(rd_active)
  );

  vp_gray_sync #(
      .WIDTH    (VP_FNUM_W),
      .PAYLOAD_W(1)
  ) u_sfd_sync (
      .src_clk_i       (clk_rx_i),
      .src_rst_n_i     (rst_rx_n_i),
      .src_clear_i     (!wr_active),
      .src_event_i     (sfd_event),
      .src_payload_i   (sfd_lane),
      .src_count_o     (sfd_count),
      .dst_clk_i       (clk_ref_i),
      .dst_rst_n_i     (rst_ref_n_i),
      .dst_rise_count_o(rise_count),
      .dst_fall_count_o(fall_count),
      .dst_index_i     (stamp_index),
      .dst_payload_o   (stamp_lane)
  );

  vp_mac_stamp #(
      .VP_DMTD_LOG2(VP_DMTD_LOG2)
  ) u_stamp (
      .clk_ref_i         (clk_ref_i),
      .rst_ref_n_i       (rst_ref_n_i),
      .active_i          (rd_active),
      .rise_count_i      (rise_count),
      .fall_count_i      (fall_count),
      .index_o           (stamp_index),
      .lane_i            (stamp_lane),
      .clear_o           (stamp_clear),
      .tod_sec_i         (tod_sec_i),
      .tod_ns_i          (tod_ns_i),
      .tod_frac_i        (tod_frac_i),
      .tod_step_epoch_i  (tod_step_epoch_i),
      .link_epoch_i      (link_epoch_o),
      .dmtd_stamp_fine_i (dmtd_stamp_fine_i),
      .dmtd_stamp_sel_i  (dmtd_stamp_sel_i),
      .dmtd_stamp_phase_i(dmtd_stamp_phase_i),
      .dmtd_stamp_epoch_i(dmtd_stamp_epoch_i),
      .rx_ts_valid_o     (rx_ts_valid_o),
      .rx_ts_fnum_o      (rx_ts_fnum_o),
      .rx_ts_o           (rx_ts_o),
      .rx_ts_coarse_o    (rx_ts_coarse_o),
      .rx_ts_step_epoch_o(rx_ts_step_epoch_o),
      .rx_ts_link_epoch_o(rx_ts_link_epoch_o)
  );

  vp_mac_link u_link (
      .clk_rx_i         (clk_rx_i),
      .rst_rx_n_i       (rst_rx_n_i),
      .pcs_rx_sync_i    (pcs_rx_sync_i),
      .pcs_rx_bitslide_i(pcs_rx_bitslide_i),
      .clk_ref_i        (clk_ref_i),
      .rst_ref_n_i      (rst_ref_n_i),
      .rx_active_i      (rd_active),
      .link_up_o        (link_up_o),
      .link_epoch_o     (link_epoch_o),
      .link_bitslide_o  (link_bitslide_o),
      .link_rise_o      (link_rise),
      .link_fall_o      (link_fall)
  );

  vp_mac_tx u_tx (
      .clk_ref_i         (clk_ref_i),
      .rst_ref_n_i       (rst_ref_n_i),
      .tx_valid_i        (tx_valid_i),
      .tx_data_i         (tx_data_i),
      .tx_sof_i          (tx_sof_i),
      .tx_eof_i          (tx_eof_i),
      .tx_last_one_i     (tx_last_one_i),
      .tx_tag_i          (tx_tag_i),
      .tx_ready_o        (tx_ready_o),
      .pcs_tx_data_o     (pcs_tx_data_o),
      .pcs_tx_en_o       (pcs_tx_en_o),
      .pcs_tx_er_o       (pcs_tx_er_o),
      .tod_sec_i         (tod_sec_i),
      .tod_ns_i          (tod_ns_i),
      .tod_frac_i        (tod_frac_i),
      .tod_step_epoch_i  (tod_step_epoch_i),
      .tx_ts_valid_o     (tx_ts_valid_o),
      .tx_ts_tag_o       (tx_ts_tag_o),
      .tx_ts_o           (tx_ts_o),
      .tx_ts_step_epoch_o(tx_ts_step_epoch_o),
      .tx_sent_o         (tx_sent)
  );

  assign mac_evt_o = {link_fall, link_rise, tx_sent};

  // a start of frame leaves the fifo only after its timestamp: one credit per
  // timestamp presented, one spent per start of frame.
  assign head_sof = rd_word[WORD_SOF];
  assign rd_ready = !head_sof || credit_r != {CREDIT_W{1'b0}};
  assign take = rd_valid && rd_ready;
  assign close = frame_open_r && !rd_active;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      credit_r <= {CREDIT_W{1'b0}};
    end else if (!rd_active) begin
      credit_r <= {CREDIT_W{1'b0}};
    end else if (rx_ts_valid_o && !(take && head_sof)) begin
      if (credit_r != CREDIT_MAX) begin
        credit_r <= credit_r + 1'b1;
      end
    end else if (!rx_ts_valid_o && take && head_sof) begin
      credit_r <= credit_r - 1'b1;
    end
  end

  // receive stream out; a frame cut by an rx reset is closed as a phy error
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      frame_open_r  <= 1'b0;
      rx_valid_o    <= 1'b0;
      rx_data_o     <= 16'd0;
      rx_sof_o      <= 1'b0;
      rx_eof_o      <= 1'b0;
      rx_last_one_o <= 1'b0;
      rx_status_o   <= VP_RXST_GOOD;
      rx_fnum_o     <= {VP_FNUM_W{1'b0}};
    end else begin
      rx_valid_o <= take || close;
      if (close) begin
        frame_open_r  <= 1'b0;
        rx_data_o     <= 16'd0;
        rx_sof_o      <= 1'b0;
        rx_eof_o      <= 1'b1;
        rx_last_one_o <= 1'b0;
        rx_status_o   <= VP_RXST_PHY;
      end else if (take) begin
        frame_open_r  <= !rd_word[WORD_EOF];
        rx_data_o     <= rd_word[WORD_DATA_LSB+:16];
        rx_sof_o      <= rd_word[WORD_SOF];
        rx_eof_o      <= rd_word[WORD_EOF];
        rx_last_one_o <= rd_word[WORD_LAST_ONE];
        rx_status_o   <= rd_word[WORD_STATUS_LSB+:VP_RXST_W];
        if (rd_word[WORD_SOF]) begin
          rx_fnum_o <= rd_word[WORD_FNUM_LSB+:VP_FNUM_W];
        end
      end
    end
  end

endmodule
