module vp_ptp_tx (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    input wire        cfg_enable_i,
    input wire [47:0] cfg_mac_addr_i,
    input wire [63:0] cfg_clock_id_i,
    input wire [15:0] cfg_port_num_i,
    input wire [ 7:0] cfg_domain_i,
    input wire [ 7:0] cfg_log_sync_i,
    input wire [ 7:0] cfg_log_announce_i,
    input wire [ 7:0] cfg_log_delay_i,
    input wire [ 7:0] cfg_log_signal_i,
    input wire [31:0] cfg_quality_i,
    input wire [31:0] cfg_quality2_i,
    input wire [23:0] cfg_tlv_org_i,
    input wire [23:0] cfg_tlv_subtype_i,
    input wire [31:0] cfg_dtx_i,
    input wire [31:0] cfg_drx_i,
    input wire [31:0] cfg_trim_i,

    input wire [47:0] tod_sec_i,
    input wire [29:0] tod_ns_i,
    input wire [ 7:0] master_epoch_i,
    input wire [ 4:0] link_bitslide_i,

    // requests, in scheduler order
    input wire        fu_req_i,
    input wire [15:0] fu_seq_i,
    input wire [47:0] fu_sec_i,
    input wire [29:0] fu_ns_i,
    input wire [15:0] fu_frac_i,
    input wire [ 7:0] fu_epoch_i,
    input wire        dresp_req_i,
    input wire [15:0] dresp_seq_i,
    input wire [47:0] dresp_sec_i,
    input wire [29:0] dresp_ns_i,
    input wire [63:0] dresp_cf_i,
    input wire [ 7:0] dresp_epoch_i,
    input wire        dresp_coarse_i,
    input wire [79:0] dresp_port_i,
    input wire        dreq_req_i,
    input wire        sync_req_i,
    input wire        sig_req_i,
    input wire        ann_req_i,

    output wire        fu_start_o,
    output wire        dreq_start_o,
    output wire        sync_start_o,
    output wire        sig_start_o,
    output wire        ann_start_o,
    output wire [15:0] sync_seq_o,
    output wire [15:0] dreq_seq_o,
    output wire        dresp_done_o,

    output reg         tx_valid_o,
    output reg  [15:0] tx_data_o,
    output reg         tx_sof_o,
    output reg         tx_eof_o,
    output wire        tx_last_one_o,
    output reg  [ 2:0] tx_tag_o,
    input  wire        tx_ready_i
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  `include "vp_ptp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FRAME_OCTETS = VP_ETH_HDR_LEN + VP_LEN_SIGNALING;
  localparam integer FRAME_BITS = 8 * FRAME_OCTETS;
  localparam integer BODY_BITS = 8 * (VP_LEN_SIGNALING - VP_HDR_LEN);
  localparam integer WORD_W = 6;

  // the tlv ids and delays of Signaling, the quality words of Announce, the
  // correction and requester of Delay_Resp, or the t1 fraction of Follow_Up
  localparam integer DETAIL_W = 144;

  // index of the last word of each frame
  localparam integer LAST_SYNC = (VP_ETH_HDR_LEN + VP_LEN_SYNC) / 2 - 1;
  localparam integer LAST_DELAY_REQ = (VP_ETH_HDR_LEN + VP_LEN_DELAY_REQ) / 2 - 1;
  localparam integer LAST_FOLLOW_UP = (VP_ETH_HDR_LEN + VP_LEN_FOLLOW_UP) / 2 - 1;
  localparam integer LAST_DELAY_RESP = (VP_ETH_HDR_LEN + VP_LEN_DELAY_RESP) / 2 - 1;
  localparam integer LAST_ANNOUNCE = (VP_ETH_HDR_LEN + VP_LEN_ANNOUNCE) / 2 - 1;
  localparam integer LAST_SIGNALING = (VP_ETH_HDR_LEN + VP_LEN_SIGNALING) / 2 - 1;

  localparam [7:0] CONTROL_SYNC = 8'd0;
  localparam [7:0] CONTROL_DELAY_REQ = 8'd1;
  localparam [7:0] CONTROL_FOLLOW_UP = 8'd2;
  localparam [7:0] CONTROL_DELAY_RESP = 8'd3;
  localparam [7:0] CONTROL_OTHER = 8'd5;
  localparam [7:0] LOG_INTERVAL_NONE = 8'h7F;

  // choice of the next message
  reg busy_r;
  wire choose = cfg_enable_i && !busy_r;
  wire pick_fu = choose && fu_req_i;
  wire pick_dresp = choose && !fu_req_i && dresp_req_i;
  wire pick_dreq = choose && !fu_req_i && !dresp_req_i && dreq_req_i;
  wire pick_sync = choose && !fu_req_i && !dresp_req_i && !dreq_req_i && sync_req_i;
  wire pick_sig = choose && !fu_req_i && !dresp_req_i && !dreq_req_i && !sync_req_i && sig_req_i;
  wire pick_ann = choose && !fu_req_i && !dresp_req_i && !dreq_req_i && !sync_req_i && !sig_req_i &&
      ann_req_i;
  wire pick = pick_fu || pick_dresp || pick_dreq || pick_sync || pick_sig || pick_ann;

  // sequence counters
  reg [15:0] sync_seq_r;
  reg [15:0] dreq_seq_r;
  reg [15:0] ann_seq_r;
  reg [15:0] sig_seq_r;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      sync_seq_r <= 16'd0;
      dreq_seq_r <= 16'd0;
      ann_seq_r  <= 16'd0;
      sig_seq_r  <= 16'd0;
    end else begin
      if (pick_sync) sync_seq_r <= sync_seq_r + 16'd1;
      if (pick_dreq) dreq_seq_r <= dreq_seq_r + 16'd1;
      if (pick_ann) ann_seq_r <= ann_seq_r + 16'd1;
      if (pick_sig) sig_seq_r <= sig_seq_r + 16'd1;
    end
  end

  assign sync_seq_o = sync_seq_r;
  assign dreq_seq_o = dreq_seq_r;

  // fields taken when the message is chosen
  reg [3:0] msg_r;
  reg [15:0] seq_r;
  reg [47:0] snap_sec_r;
  reg [29:0] snap_ns_r;
  reg [7:0] epoch_r;
  reg coarse_r;
  reg [4:0] sig_slide_r;
  reg [47:0] mac_r;
  reg [7:0] domain_r;
  reg [63:0] clock_id_r;
  reg [15:0] port_num_r;
  reg [7:0] log_interval_r;
  reg [DETAIL_W-1:0] detail_r;
  reg [WORD_W-1:0] word_r;
  reg [WORD_W-1:0] last_word_r;

  reg [3:0] pick_msg;
  reg [15:0] pick_seq;
  reg [2:0] pick_tag;
  reg [WORD_W-1:0] pick_last;
  reg [47:0] pick_sec;
  reg [29:0] pick_ns;
  reg [7:0] pick_epoch;
  reg pick_coarse;
  reg [7:0] pick_log;
  reg [DETAIL_W-1:0] pick_detail;

  // Every field that is not constant is taken in the pick cycle. The frame
  // leaves word by word afterwards, and a configuration write or a disable
  // during it would otherwise mix two settings in one field.
  always @(*) begin
    pick_sec = tod_sec_i;
    pick_ns = tod_ns_i;
    pick_epoch = master_epoch_i;
    pick_coarse = 1'b0;
    pick_detail = {DETAIL_W{1'b0}};
    if (pick_fu) begin
      pick_msg = VP_MSG_FOLLOW_UP;
      pick_seq = fu_seq_i;
      pick_tag = VP_TXTAG_FOLLOW_UP;
      pick_last = LAST_FOLLOW_UP[WORD_W-1:0];
      pick_log = cfg_log_sync_i;
      pick_sec = fu_sec_i;
      pick_ns = fu_ns_i;
      pick_epoch = fu_epoch_i;
      pick_detail = {{(DETAIL_W - 16) {1'b0}}, fu_frac_i};
    end else if (pick_dresp) begin
      pick_msg = VP_MSG_DELAY_RESP;
      pick_seq = dresp_seq_i;
      pick_tag = VP_TXTAG_DELAY_RESP;
      pick_last = LAST_DELAY_RESP[WORD_W-1:0];
      pick_log = cfg_log_delay_i;
      pick_sec = dresp_sec_i;
      pick_ns = dresp_ns_i;
      pick_epoch = dresp_epoch_i;
      pick_coarse = dresp_coarse_i;
      pick_detail = {dresp_cf_i, dresp_port_i};
    end else if (pick_sync) begin
      pick_msg  = VP_MSG_SYNC;
      pick_seq  = sync_seq_r;
      pick_tag  = VP_TXTAG_SYNC;
      pick_last = LAST_SYNC[WORD_W-1:0];
      pick_log  = cfg_log_sync_i;
    end else if (pick_sig) begin
      pick_msg = VP_MSG_SIGNALING;
      pick_seq = sig_seq_r;
      pick_tag = VP_TXTAG_SIGNALING;
      pick_last = LAST_SIGNALING[WORD_W-1:0];
      pick_log = cfg_log_signal_i;
      pick_detail = {cfg_tlv_org_i, cfg_tlv_subtype_i, cfg_dtx_i, cfg_drx_i, cfg_trim_i};
    end else if (pick_ann) begin
      pick_msg = VP_MSG_ANNOUNCE;
      pick_seq = ann_seq_r;
      pick_tag = VP_TXTAG_ANNOUNCE;
      pick_last = LAST_ANNOUNCE[WORD_W-1:0];
      pick_log = cfg_log_announce_i;
      pick_detail = {{(DETAIL_W - 64) {1'b0}}, cfg_quality_i, cfg_quality2_i};
    end else begin
      pick_msg  = VP_MSG_DELAY_REQ;
      pick_seq  = dreq_seq_r;
      pick_tag  = VP_TXTAG_DELAY_REQ;
      pick_last = LAST_DELAY_REQ[WORD_W-1:0];
      pick_log  = LOG_INTERVAL_NONE;
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      msg_r <= VP_MSG_DELAY_REQ;
      seq_r <= 16'd0;
      snap_sec_r <= 48'd0;
      snap_ns_r <= 30'd0;
      epoch_r <= 8'd0;
      coarse_r <= 1'b0;
      sig_slide_r <= 5'd0;
      mac_r <= 48'd0;
      domain_r <= 8'd0;
      clock_id_r <= 64'd0;
      port_num_r <= 16'd0;
      log_interval_r <= LOG_INTERVAL_NONE;
      detail_r <= {DETAIL_W{1'b0}};
      last_word_r <= LAST_DELAY_REQ[WORD_W-1:0];
      tx_tag_o <= VP_TXTAG_DELAY_REQ;
    end else if (pick) begin
      msg_r <= pick_msg;
      seq_r <= pick_seq;
      snap_sec_r <= pick_sec;
      snap_ns_r <= pick_ns;
      epoch_r <= pick_epoch;
      coarse_r <= pick_coarse;
      sig_slide_r <= link_bitslide_i;
      mac_r <= cfg_mac_addr_i;
      domain_r <= cfg_domain_i;
      clock_id_r <= cfg_clock_id_i;
      port_num_r <= cfg_port_num_i;
      log_interval_r <= pick_log;
      detail_r <= pick_detail;
      last_word_r <= pick_last;
      tx_tag_o <= pick_tag;
    end
  end

  assign fu_start_o   = pick_fu;
  assign dreq_start_o = pick_dreq;
  assign sync_start_o = pick_sync;
  assign sig_start_o  = pick_sig;
  assign ann_start_o  = pick_ann;

  // views of the detail word
  wire [15:0] fu_frac = detail_r[15:0];
  wire [63:0] dresp_cf = detail_r[DETAIL_W-1-:64];
  wire [79:0] dresp_port = detail_r[79:0];
  wire [31:0] quality = detail_r[63:32];
  wire [31:0] quality2 = detail_r[31:0];
  wire [23:0] tlv_org = detail_r[DETAIL_W-1-:24];
  wire [23:0] tlv_subtype = detail_r[DETAIL_W-25-:24];
  wire [31:0] dtx = detail_r[95:64];
  wire [31:0] drx = detail_r[63:32];
  wire [31:0] trim = detail_r[31:0];

  // header fields per message
  reg [7:0] control;
  reg [15:0] msg_len;
  reg [15:0] flags;
  reg [63:0] correction;
  reg [31:0] type_specific;
  reg [BODY_BITS-1:0] body;

  wire [79:0] target_all = {80{1'b1}};

  always @(*) begin
    control = CONTROL_OTHER;
    msg_len = VP_LEN_SIGNALING[15:0];
    flags = 16'd0;
    correction = 64'd0;
    type_specific = 32'd0;
    body = {BODY_BITS{1'b0}};
    case (msg_r)
      VP_MSG_SYNC: begin
        control = CONTROL_SYNC;
        msg_len = VP_LEN_SYNC[15:0];
        flags = VP_FLAG_TWO_STEP;
        body[BODY_BITS-1-:80] = {snap_sec_r, 2'b00, snap_ns_r};
      end
      VP_MSG_DELAY_REQ: begin
        control = CONTROL_DELAY_REQ;
        msg_len = VP_LEN_DELAY_REQ[15:0];
        body[BODY_BITS-1-:80] = {snap_sec_r, 2'b00, snap_ns_r};
      end
      VP_MSG_FOLLOW_UP: begin
        control = CONTROL_FOLLOW_UP;
        msg_len = VP_LEN_FOLLOW_UP[15:0];
        correction = {48'd0, fu_frac};
        type_specific = {epoch_r, 24'd0};
        body[BODY_BITS-1-:80] = {snap_sec_r, 2'b00, snap_ns_r};
      end
      VP_MSG_DELAY_RESP: begin
        control = CONTROL_DELAY_RESP;
        msg_len = VP_LEN_DELAY_RESP[15:0];
        correction = dresp_cf;
        type_specific = {epoch_r, 7'd0, coarse_r, 16'd0};
        body[BODY_BITS-1-:160] = {snap_sec_r, 2'b00, snap_ns_r, dresp_port};
      end
      VP_MSG_ANNOUNCE: begin
        msg_len = VP_LEN_ANNOUNCE[15:0];
        body[BODY_BITS-1-:240] = {
          snap_sec_r,
          2'b00,
          snap_ns_r,
          8'd0,
          quality2[31:24],
          8'd0,
          quality[23:16],
          quality[7:0],
          quality[15:8],
          quality2[15:0],
          quality[31:24],
          clock_id_r,
          16'd0,
          quality2[23:16]
        };
      end
      default: begin
        body = {
          target_all,
          VP_TLV_ORG_EXT,
          VP_TLV_LENGTH_FIELD,
          tlv_org,
          tlv_subtype,
          epoch_r,
          8'd0,
          3'd0,
          sig_slide_r,
          8'd0,
          dtx,
          drx,
          trim
        };
      end
    endcase
  end

  wire [FRAME_BITS-1:0] frame = {
    VP_PTP_MCAST,
    mac_r,
    VP_ETHERTYPE_PTP,
    4'd0,
    msg_r,
    VP_PTP_VERSION_BYTE,
    msg_len,
    domain_r,
    8'd0,
    flags,
    correction,
    type_specific,
    clock_id_r,
    port_num_r,
    seq_r,
    control,
    log_interval_r,
    body
  };

  // word k carries frame octets 2k (bits 7:0) and 2k+1
  wire [WORD_W-1:0] next_word = word_r + 1'b1;
  wire [31:0] next_bit = {{(28 - WORD_W) {1'b0}}, next_word, 4'd0};
  wire [15:0] next_data = {frame[FRAME_BITS-9-next_bit-:8], frame[FRAME_BITS-1-next_bit-:8]};
  wire accept = tx_valid_o && tx_ready_i;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      busy_r <= 1'b0;
      word_r <= {WORD_W{1'b0}};
      tx_valid_o <= 1'b0;
      tx_data_o <= 16'd0;
      tx_sof_o <= 1'b0;
      tx_eof_o <= 1'b0;
    end else begin
      if (pick) begin
        busy_r <= 1'b1;
        word_r <= {WORD_W{1'b0}};
        tx_valid_o <= 1'b1;
        tx_data_o <= {VP_PTP_MCAST[39:32], VP_PTP_MCAST[47:40]};
        tx_sof_o <= 1'b1;
        tx_eof_o <= 1'b0;
      end else if (accept) begin
        tx_sof_o <= 1'b0;
        if (tx_eof_o) begin
          busy_r <= 1'b0;
          tx_valid_o <= 1'b0;
          tx_eof_o <= 1'b0;
        end else begin
          word_r <= next_word;
          tx_data_o <= next_data;
          tx_eof_o <= next_word == last_word_r;
        end
      end
    end
  end

  assign dresp_done_o  = accept && tx_eof_o && (msg_r == VP_MSG_DELAY_RESP);
  assign tx_last_one_o = 1'b0;

endmodule
