module vp_ptp_rx (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    input wire        cfg_enable_i,
    input wire        role_master_i,
    input wire [47:0] cfg_mac_addr_i,
    input wire [ 7:0] cfg_domain_i,
    input wire [23:0] cfg_tlv_org_i,
    input wire [23:0] cfg_tlv_subtype_i,

    input wire        rx_valid_i,
    input wire [15:0] rx_data_i,
    input wire        rx_sof_i,
    input wire        rx_eof_i,
    input wire        rx_last_one_i,
    input wire [ 2:0] rx_status_i,
    input wire [ 3:0] rx_fnum_i,

    input wire        rx_ts_valid_i,
    input wire [ 3:0] rx_ts_fnum_i,
    input wire [93:0] rx_ts_i,
    input wire        rx_ts_coarse_i,
    input wire [ 7:0] rx_ts_step_epoch_i,
    input wire [ 7:0] rx_ts_link_epoch_i,

    output reg         frm_done_o,
    output reg  [14:0] frm_drop_o,
    output reg  [ 3:0] frm_type_o,
    output reg  [15:0] frm_seq_o,
    output reg  [79:0] frm_src_o,
    output reg  [63:0] frm_cf_o,
    output reg  [ 7:0] frm_mts_epoch_o,
    output reg         frm_mts_coarse_o,
    output wire [47:0] frm_ts_sec_o,
    output wire [29:0] frm_ts_ns_o,
    output reg  [79:0] frm_req_port_o,
    output reg         frm_tlv_found_o,
    output reg  [ 7:0] frm_tlv_epoch_o,
    output reg  [ 4:0] frm_tlv_slide_o,
    output reg  [31:0] frm_tlv_dtx_o,
    output reg  [31:0] frm_tlv_drx_o,
    output reg  [31:0] frm_tlv_trim_o,
    output reg  [93:0] frm_stamp_o,
    output reg         frm_stamp_coarse_o,
    output reg  [ 7:0] frm_stamp_step_o,
    output reg  [ 7:0] frm_stamp_link_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  `include "vp_ptp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = 11;
  localparam integer OCT_W = 17;
  localparam [WORD_W-1:0] WORD_MAX = {WORD_W{1'b1}};

  // frame octet offsets of the fields, always even
  localparam integer ETH_TYPE_WORD = 6;
  localparam integer PTP_WORD = VP_ETH_HDR_LEN / 2;
  localparam integer LENGTH_WORD = PTP_WORD + VP_HDR_LENGTH / 2;
  localparam integer DOMAIN_WORD = PTP_WORD + VP_HDR_DOMAIN / 2;
  localparam integer CF_WORD = PTP_WORD + VP_HDR_CORRECTION / 2;
  localparam integer MTS_WORD = PTP_WORD + VP_HDR_TYPE_SPECIFIC / 2;
  localparam integer SRC_WORD = PTP_WORD + VP_HDR_SOURCE_PORT / 2;
  localparam integer SEQ_WORD = PTP_WORD + VP_HDR_SEQUENCE / 2;
  localparam integer TS_WORD = PTP_WORD + VP_BODY_TIMESTAMP / 2;
  localparam integer REQ_WORD = PTP_WORD + VP_BODY_REQ_PORT / 2;
  localparam integer HDR_END = VP_ETH_HDR_LEN + VP_HDR_LEN;
  localparam integer TLV_FIRST = VP_ETH_HDR_LEN + VP_BODY_TLV;

  // word positions inside a tlv
  localparam [3:0] TLV_POS_LENGTH = 4'd1;
  localparam [3:0] TLV_POS_ORG = 4'd2;
  localparam [3:0] TLV_POS_ORG_SUB = 4'd3;
  localparam [3:0] TLV_POS_SUB = 4'd4;
  localparam [3:0] TLV_POS_EPOCH = 4'd5;
  localparam [3:0] TLV_POS_SLIDE = 4'd6;
  localparam [3:0] TLV_POS_DTX = 4'd7;
  localparam [3:0] TLV_POS_DRX = 4'd9;
  localparam [3:0] TLV_POS_TRIM = 4'd11;
  localparam [3:0] TLV_POS_LAST = 4'd12;

  // octet order on the stream: bits 7:0 come first
  wire [15:0] word_be = {rx_data_i[7:0], rx_data_i[15:8]};

  reg in_frame_r;
  reg [WORD_W-1:0] word_r;
  wire take = rx_valid_i && (rx_sof_i || in_frame_r);
  wire [WORD_W-1:0] word = rx_sof_i ? {WORD_W{1'b0}} : word_r;
  wire [OCT_W-1:0] octet = {{(OCT_W - WORD_W - 1) {1'b0}}, word, 1'b0};
  wire [31:0] word_num = {{(32 - WORD_W) {1'b0}}, word};

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      in_frame_r <= 1'b0;
      word_r <= {WORD_W{1'b0}};
    end else if (take) begin
      in_frame_r <= !rx_eof_i;
      word_r <= (word == WORD_MAX) ? WORD_MAX : word + 1'b1;
    end
  end

  // destination and ethertype
  reg mcast_ok_r;
  reg station_ok_r;
  reg ethertype_ok_r;
  reg mcast_ok_d;
  reg station_ok_d;
  reg ethertype_ok_d;

  always @(*) begin
    mcast_ok_d = mcast_ok_r;
    station_ok_d = station_ok_r;
    ethertype_ok_d = ethertype_ok_r;
    if (take) begin
      case (word_num)
        0: begin
          mcast_ok_d   = word_be == VP_PTP_MCAST[47:32];
          station_ok_d = word_be == cfg_mac_addr_i[47:32];
        end
        1: begin
          mcast_ok_d   = mcast_ok_r && (word_be == VP_PTP_MCAST[31:16]);
          station_ok_d = station_ok_r && (word_be == cfg_mac_addr_i[31:16]);
        end
        2: begin
          mcast_ok_d   = mcast_ok_r && (word_be == VP_PTP_MCAST[15:0]);
          station_ok_d = station_ok_r && (word_be == cfg_mac_addr_i[15:0]);
        end
        ETH_TYPE_WORD: ethertype_ok_d = word_be == VP_ETHERTYPE_PTP;
        default: ;
      endcase
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      mcast_ok_r <= 1'b0;
      station_ok_r <= 1'b0;
      ethertype_ok_r <= 1'b0;
    end else begin
      mcast_ok_r <= mcast_ok_d;
      station_ok_r <= station_ok_d;
      ethertype_ok_r <= ethertype_ok_d;
    end
  end

  // header fields
  // These registers are read by the commit in the cycle after the eof word. A frame that
  // follows at once writes its first word at the end of that cycle, so no copy is kept.
  reg [3:0] version_r;
  reg [15:0] msg_len_r;
  reg [OCT_W-1:0] msg_end_r;
  reg [7:0] domain_r;
  reg [15:0] ts_ns_hi_r;
  reg [15:0] ts_sec_hi_r;
  reg [15:0] ts_sec_mid_r;
  reg [15:0] ts_sec_lo_r;
  reg ts_ns_bad_r;
  reg [29:0] ts_ns_r;

  wire [31:0] ts_ns_full = {ts_ns_hi_r, word_be};
  wire ts_word_last = take && (word_num == TS_WORD + 4);
  wire ts_ns_bad_d = ts_word_last ? (ts_ns_full >= {2'b00, VP_NS_PER_SEC}) : ts_ns_bad_r;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      frm_type_o <= 4'd0;
      version_r <= 4'd0;
      msg_len_r <= 16'd0;
      msg_end_r <= {OCT_W{1'b0}};
      domain_r <= 8'd0;
      frm_cf_o <= 64'd0;
      frm_mts_epoch_o <= 8'd0;
      frm_mts_coarse_o <= 1'b0;
      frm_src_o <= 80'd0;
      frm_seq_o <= 16'd0;
      ts_sec_hi_r <= 16'd0;
      ts_sec_mid_r <= 16'd0;
      ts_sec_lo_r <= 16'd0;
      ts_ns_hi_r <= 16'd0;
      ts_ns_r <= 30'd0;
      ts_ns_bad_r <= 1'b0;
      frm_req_port_o <= 80'd0;
    end else begin
      ts_ns_bad_r <= ts_ns_bad_d;
      if (take) begin
        case (word_num)
          PTP_WORD: begin
            frm_type_o <= rx_data_i[3:0];
            version_r  <= rx_data_i[11:8];
          end
          LENGTH_WORD: begin
            msg_len_r <= word_be;
            msg_end_r <= {1'b0, word_be} + VP_ETH_HDR_LEN[OCT_W-1:0];
          end
          DOMAIN_WORD: domain_r <= rx_data_i[7:0];
          CF_WORD: frm_cf_o[63:48] <= word_be;
          CF_WORD + 1: frm_cf_o[47:32] <= word_be;
          CF_WORD + 2: frm_cf_o[31:16] <= word_be;
          CF_WORD + 3: frm_cf_o[15:0] <= word_be;
          MTS_WORD: begin
            frm_mts_epoch_o  <= rx_data_i[7:0];
            frm_mts_coarse_o <= rx_data_i[8+VP_MTS_FLAG_COARSE];
          end
          SRC_WORD: frm_src_o[79:64] <= word_be;
          SRC_WORD + 1: frm_src_o[63:48] <= word_be;
          SRC_WORD + 2: frm_src_o[47:32] <= word_be;
          SRC_WORD + 3: frm_src_o[31:16] <= word_be;
          SRC_WORD + 4: frm_src_o[15:0] <= word_be;
          SEQ_WORD: frm_seq_o <= word_be;
          TS_WORD: ts_sec_hi_r <= word_be;
          TS_WORD + 1: ts_sec_mid_r <= word_be;
          TS_WORD + 2: ts_sec_lo_r <= word_be;
          TS_WORD + 3: ts_ns_hi_r <= word_be;
          TS_WORD + 4: ts_ns_r <= ts_ns_full[29:0];
          REQ_WORD: frm_req_port_o[79:64] <= word_be;
          REQ_WORD + 1: frm_req_port_o[63:48] <= word_be;
          REQ_WORD + 2: frm_req_port_o[47:32] <= word_be;
          REQ_WORD + 3: frm_req_port_o[31:16] <= word_be;
          REQ_WORD + 4: frm_req_port_o[15:0] <= word_be;
          default: ;
        endcase
      end
    end
  end

  assign frm_ts_sec_o = {ts_sec_hi_r, ts_sec_mid_r, ts_sec_lo_r};
  assign frm_ts_ns_o  = ts_ns_r;

  // tlv chain of signaling messages
  reg [OCT_W-1:0] tlv_next_r;
  reg [3:0] tlv_pos_r;
  reg [15:0] tlv_type_r;
  reg [15:0] tlv_len_r;
  reg [15:0] tlv_org_hi_r;
  reg [7:0] tlv_org_lo_r;
  reg [7:0] tlv_sub_hi_r;
  reg tlv_ours_r;
  reg tlv_bad_r;
  reg tlv_found_r;

  reg [OCT_W-1:0] tlv_next_d;
  reg [3:0] tlv_pos_d;
  reg tlv_ours_d;
  reg tlv_bad_d;
  reg tlv_found_d;

  wire signaling = frm_type_o == VP_MSG_SIGNALING;
  wire tlv_walk = take && !rx_sof_i && signaling && (octet >= TLV_FIRST[OCT_W-1:0]) && (octet < msg_end_r);
  wire tlv_header = tlv_walk && (octet == tlv_next_r);
  wire [OCT_W-1:0] tlv_after = octet + 17'd2 + {1'b0, word_be};
  wire tlv_org_match = {tlv_org_hi_r, tlv_org_lo_r} == cfg_tlv_org_i;
  wire tlv_sub_match = {tlv_sub_hi_r, word_be} == cfg_tlv_subtype_i;
  wire tlv_is_cal = (tlv_type_r == VP_TLV_ORG_EXT) && tlv_org_match && tlv_sub_match;

  always @(*) begin
    tlv_next_d  = tlv_next_r;
    tlv_pos_d   = tlv_pos_r;
    tlv_ours_d  = tlv_ours_r;
    tlv_bad_d   = tlv_bad_r;
    tlv_found_d = tlv_found_r;
    if (take && rx_sof_i) begin
      tlv_next_d  = TLV_FIRST[OCT_W-1:0];
      tlv_pos_d   = 4'd0;
      tlv_ours_d  = 1'b0;
      tlv_bad_d   = 1'b0;
      tlv_found_d = 1'b0;
    end else if (tlv_header) begin
      tlv_pos_d  = TLV_POS_LENGTH;
      tlv_ours_d = 1'b0;
      if (octet + 17'd4 > msg_end_r) begin
        tlv_bad_d = 1'b1;
      end
    end else if (tlv_walk && (tlv_pos_r != 4'd0)) begin
      tlv_pos_d = (tlv_pos_r == 4'hF) ? 4'hF : tlv_pos_r + 4'd1;
      if (tlv_pos_r == TLV_POS_LENGTH) begin
        tlv_next_d = tlv_after;
        if (word_be[0] || (tlv_after > msg_end_r)) begin
          tlv_bad_d = 1'b1;
        end
      end
      if (tlv_pos_r == TLV_POS_SUB && tlv_is_cal) begin
        if (tlv_len_r == VP_TLV_LENGTH_FIELD) begin
          tlv_ours_d = 1'b1;
        end else begin
          tlv_bad_d = 1'b1;
        end
      end
      if (tlv_pos_r == TLV_POS_LAST && tlv_ours_r) begin
        tlv_found_d = 1'b1;
      end
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      tlv_next_r <= TLV_FIRST[OCT_W-1:0];
      tlv_pos_r <= 4'd0;
      tlv_ours_r <= 1'b0;
      tlv_bad_r <= 1'b0;
      tlv_found_r <= 1'b0;
      tlv_type_r <= 16'd0;
      tlv_len_r <= 16'd0;
      tlv_org_hi_r <= 16'd0;
      tlv_org_lo_r <= 8'd0;
      tlv_sub_hi_r <= 8'd0;
    end else begin
      tlv_next_r  <= tlv_next_d;
      tlv_pos_r   <= tlv_pos_d;
      tlv_ours_r  <= tlv_ours_d;
      tlv_bad_r   <= tlv_bad_d;
      tlv_found_r <= tlv_found_d;
      if (tlv_header) begin
        tlv_type_r <= word_be;
      end else if (tlv_walk) begin
        case (tlv_pos_r)
          TLV_POS_LENGTH: tlv_len_r <= word_be;
          TLV_POS_ORG: tlv_org_hi_r <= word_be;
          TLV_POS_ORG_SUB: begin
            tlv_org_lo_r <= rx_data_i[7:0];
            tlv_sub_hi_r <= rx_data_i[15:8];
          end
          default: ;
        endcase
      end
    end
  end

  // calibration fields, last tlv of ours wins
  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      frm_tlv_epoch_o <= 8'd0;
      frm_tlv_slide_o <= 5'd0;
      frm_tlv_dtx_o   <= 32'd0;
      frm_tlv_drx_o   <= 32'd0;
      frm_tlv_trim_o  <= 32'd0;
    end else if (tlv_walk && !tlv_header && tlv_ours_r) begin
      case (tlv_pos_r)
        TLV_POS_EPOCH: frm_tlv_epoch_o <= rx_data_i[7:0];
        TLV_POS_SLIDE: frm_tlv_slide_o <= rx_data_i[4:0];
        TLV_POS_DTX: frm_tlv_dtx_o[31:16] <= word_be;
        TLV_POS_DTX + 4'd1: frm_tlv_dtx_o[15:0] <= word_be;
        TLV_POS_DRX: frm_tlv_drx_o[31:16] <= word_be;
        TLV_POS_DRX + 4'd1: frm_tlv_drx_o[15:0] <= word_be;
        TLV_POS_TRIM: frm_tlv_trim_o[31:16] <= word_be;
        TLV_POS_TRIM + 4'd1: frm_tlv_trim_o[15:0] <= word_be;
        default: ;
      endcase
    end
  end

  // rx timestamp pairing
  reg held_valid_r;
  reg [3:0] held_fnum_r;
  reg [93:0] held_ts_r;
  reg held_coarse_r;
  reg [7:0] held_step_r;
  reg [7:0] held_link_r;
  reg stamp_ok_r;

  wire sof_take = take && rx_sof_i;
  wire live_match = rx_ts_valid_i && (rx_ts_fnum_i == rx_fnum_i);
  wire held_match = held_valid_r && (held_fnum_r == rx_fnum_i);

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      held_valid_r <= 1'b0;
      held_fnum_r <= 4'd0;
      held_ts_r <= {VP_TS_W{1'b0}};
      held_coarse_r <= 1'b0;
      held_step_r <= 8'd0;
      held_link_r <= 8'd0;
    end else if (rx_ts_valid_i && !(sof_take && live_match)) begin
      held_valid_r <= 1'b1;
      held_fnum_r <= rx_ts_fnum_i;
      held_ts_r <= rx_ts_i;
      held_coarse_r <= rx_ts_coarse_i;
      held_step_r <= rx_ts_step_epoch_i;
      held_link_r <= rx_ts_link_epoch_i;
    end else if (sof_take && held_match) begin
      held_valid_r <= 1'b0;
    end
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      stamp_ok_r <= 1'b0;
      frm_stamp_o <= {VP_TS_W{1'b0}};
      frm_stamp_coarse_o <= 1'b0;
      frm_stamp_step_o <= 8'd0;
      frm_stamp_link_o <= 8'd0;
    end else if (sof_take) begin
      stamp_ok_r <= live_match || held_match;
      if (live_match) begin
        frm_stamp_o <= rx_ts_i;
        frm_stamp_coarse_o <= rx_ts_coarse_i;
        frm_stamp_step_o <= rx_ts_step_epoch_i;
        frm_stamp_link_o <= rx_ts_link_epoch_i;
      end else begin
        frm_stamp_o <= held_ts_r;
        frm_stamp_coarse_o <= held_coarse_r;
        frm_stamp_step_o <= held_step_r;
        frm_stamp_link_o <= held_link_r;
      end
    end
  end

  // verdict at the eof word
  wire [OCT_W-1:0] frame_len = octet + 17'd2 - {16'd0, rx_last_one_i};
  wire [31:0] frame_len_num = {{(32 - OCT_W) {1'b0}}, frame_len};
  wire stamp_ok = rx_sof_i ? (live_match || held_match) : stamp_ok_r;

  reg type_ok;
  reg [15:0] type_min_len;
  reg has_timestamp;

  always @(*) begin
    type_ok = 1'b0;
    has_timestamp = 1'b1;
    case (frm_type_o)
      VP_MSG_SYNC: begin
        type_ok = !role_master_i;
        type_min_len = VP_LEN_SYNC[15:0];
      end
      VP_MSG_DELAY_REQ: begin
        type_ok = role_master_i;
        type_min_len = VP_LEN_DELAY_REQ[15:0];
      end
      VP_MSG_FOLLOW_UP: begin
        type_ok = !role_master_i;
        type_min_len = VP_LEN_FOLLOW_UP[15:0];
      end
      VP_MSG_DELAY_RESP: begin
        type_ok = !role_master_i;
        type_min_len = VP_LEN_DELAY_RESP[15:0];
      end
      VP_MSG_ANNOUNCE: begin
        type_ok = !role_master_i;
        type_min_len = VP_LEN_ANNOUNCE[15:0];
      end
      VP_MSG_SIGNALING: begin
        type_ok = !role_master_i;
        type_min_len = VP_BODY_TLV[15:0];
        has_timestamp = 1'b0;
      end
      default: begin
        type_min_len  = 16'd0;
        has_timestamp = 1'b0;
      end
    endcase
    type_ok = type_ok && cfg_enable_i;
  end

  reg [14:0] drop_d;

  always @(*) begin
    drop_d = 15'd0;
    case (rx_status_i)
      VP_RXST_GOOD: begin
        if ((frame_len_num < VP_ETH_HDR_LEN) || !(mcast_ok_d || station_ok_d) || !ethertype_ok_d) begin
          drop_d[VP_DROP_NOT_PTP] = 1'b1;
        end else if (frame_len_num < HDR_END) begin
          drop_d[VP_DROP_MALFORMED] = 1'b1;
        end else if ((version_r != VP_PTP_VERSION) || (domain_r != cfg_domain_i)) begin
          drop_d[VP_DROP_VERSION] = 1'b1;
        end else if (!type_ok) begin
          drop_d[VP_DROP_TYPE] = 1'b1;
        end else if ((msg_len_r < type_min_len) || (msg_end_r > frame_len) ||
                     (has_timestamp && ts_ns_bad_d) || (signaling && tlv_bad_d)) begin
          drop_d[VP_DROP_MALFORMED] = 1'b1;
        end else if (!stamp_ok) begin
          drop_d[VP_DROP_TS_MISMATCH] = 1'b1;
        end
      end
      VP_RXST_FCS: drop_d[VP_DROP_FCS] = 1'b1;
      VP_RXST_PHY: drop_d[VP_DROP_PHY] = 1'b1;
      VP_RXST_RUNT: drop_d[VP_DROP_RUNT] = 1'b1;
      VP_RXST_GIANT: drop_d[VP_DROP_GIANT] = 1'b1;
      default: drop_d[VP_DROP_OVERFLOW] = 1'b1;
    endcase
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      frm_done_o <= 1'b0;
      frm_drop_o <= 15'd0;
      frm_tlv_found_o <= 1'b0;
    end else begin
      frm_done_o <= take && rx_eof_i;
      if (take && rx_eof_i) begin
        frm_drop_o <= drop_d;
        frm_tlv_found_o <= tlv_found_d;
      end
    end
  end

endmodule
