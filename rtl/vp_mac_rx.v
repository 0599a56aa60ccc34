module vp_mac_rx (
    input wire clk_rx_i,
    input wire rst_rx_n_i,

    // pcs receive
    input wire [15:0] pcs_rx_data_i,
    input wire [ 1:0] pcs_rx_dv_i,
    input wire [ 1:0] pcs_rx_er_i,

    // sfd events
    input  wire [3:0] fnum_i,
    output wire       sfd_event_o,
    output wire       sfd_lane_o,

    // receive fifo write side
    input  wire        fifo_active_i,
    input  wire        fifo_full_i,
    input  wire        fifo_afull_i,
    output wire        wr_en_o,
    output wire [15:0] wr_data_o,
    output wire        wr_sof_o,
    output wire        wr_eof_o,
    output wire        wr_last_one_o,
    output wire [ 2:0] wr_status_o,
    output wire [ 3:0] wr_fnum_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [7:0] PREAMBLE = 8'h55;
  localparam [7:0] SFD = 8'hD5;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam integer LEN_W = 11;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [LEN_W-1:0] LEN_MIN_FRAME = VP_MIN_FRAME[LEN_W-1:0];
  localparam [LEN_W-1:0] LEN_MAX_FRAME = VP_MAX_FRAME[LEN_W-1:0];
  localparam [LEN_W-1:0] LEN_NEAR_MAX = LEN_MAX - 11'd2;

  // input registers and one cycle of look-ahead
  reg  [         15:0] in_data_r;
  reg  [          1:0] in_dv_r;
  reg  [          1:0] in_er_r;
  reg  [         15:0] cur_data_r;
  reg  [          1:0] cur_dv_r;
  reg  [          1:0] cur_er_r;

  // framer
  reg                  in_frame_r;
  reg                  sfd_last_r;
  reg                  prev_pre_r;
  reg                  pend_valid_r;
  reg  [          7:0] pend_octet_r;
  reg                  carry_valid_r;
  reg                  first_pend_r;
  reg                  frame_phy_r;
  reg                  frame_keep_r;
  reg  [VP_FNUM_W-1:0] frame_fnum_r;

  wire [          7:0] cur_lo;
  wire [          7:0] cur_hi;
  wire                 hunt;
  wire                 sfd_lane0;
  wire                 sfd_lane1;
  wire                 sfd;
  wire                 take0;
  wire                 take1;
  wire                 frame_end;
  wire                 er_now;
  wire                 phy_total;
  wire [          7:0] first_new;
  reg                  word_valid;
  reg  [         15:0] word_data;
  reg  [          1:0] word_count;
  reg                  word_last;
  reg                  pend_valid_d;
  reg  [          7:0] pend_octet_d;
  reg                  carry_valid_d;

  // realigned words
  reg                  w_valid_r;
  reg  [         15:0] w_data_r;
  reg  [          1:0] w_count_r;
  reg                  w_last_r;
  reg                  w_first_r;
  reg                  w_phy_r;
  reg                  w_keep_r;
  reg  [VP_FNUM_W-1:0] w_fnum_r;

  // fcs, length, hold-back
  reg  [         31:0] crc_r;
  reg  [    LEN_W-1:0] len_r;
  reg                  hold_a_valid_r;
  reg  [         15:0] hold_a_data_r;
  reg                  hold_b_valid_r;
  reg  [         15:0] hold_b_data_r;
  reg                  sof_pend_r;
  wire [         31:0] crc_base;
  wire [         31:0] crc_one;
  wire [         31:0] crc_two;
  wire [         31:0] crc_new;
  wire [    LEN_W-1:0] len_base;
  wire [    LEN_W-1:0] len_new;
  reg  [VP_RXST_W-1:0] end_status;

  // emitted words
  reg                  e_valid_r;
  reg  [         15:0] e_data_r;
  reg                  e_sof_r;
  reg                  e_eof_r;
  reg                  e_last_one_r;
  reg  [VP_RXST_W-1:0] e_status_r;
  reg                  e_keep_r;
  reg  [VP_FNUM_W-1:0] e_fnum_r;

  // fifo writer
  reg                  drop_r;
  reg                  ovf_r;
  reg                  sof_done_r;
  reg                  pend_end_r;
  reg  [         15:0] pend_data_r;
  reg                  pend_sof_r;
  reg                  pend_last_one_r;
  reg  [VP_RXST_W-1:0] pend_status_r;
  reg  [VP_FNUM_W-1:0] pend_fnum_r;
  wire                 drop_now;
  wire                 ovf_now;
  wire                 sof_done_now;
  wire                 pend_write;
  wire                 direct_write;
  wire                 direct_sof;
  wire [VP_RXST_W-1:0] direct_status;

  // input registers
  always @(posedge clk_rx_i or negedge rst_rx_n_i) begin
    if (!rst_rx_n_i) begin
      in_data_r  <= 16'd0;
      in_dv_r    <= 2'b00;
      in_er_r    <= 2'b00;
      cur_data_r <= 16'd0;
      cur_dv_r   <= 2'b00;
      cur_er_r   <= 2'b00;
    end else begin
      in_data_r  <= pcs_rx_data_i;
      in_dv_r    <= pcs_rx_dv_i;
      in_er_r    <= pcs_rx_er_i;
      cur_data_r <= in_data_r;
      cur_dv_r   <= in_dv_r;
      cur_er_r   <= in_er_r;
    end
  end

  // sfd search
  assign cur_lo = cur_data_r[7:0];
  assign cur_hi = cur_data_r[15:8];
  assign hunt = !in_frame_r && !sfd_last_r && !carry_valid_r;
  assign sfd_lane0 = hunt && cur_dv_r[0] && cur_lo == SFD && prev_pre_r;
  assign sfd_lane1 = hunt && !sfd_lane0 && cur_dv_r[1] && cur_hi == SFD &&
      cur_dv_r[0] && cur_lo == PREAMBLE;
  assign sfd = sfd_lane0 || sfd_lane1;

  // frame octets of this cycle, the end seen one octet ahead
  assign take0 = in_frame_r && cur_dv_r[0];
  assign take1 = (in_frame_r && cur_dv_r[0] && cur_dv_r[1]) || (sfd_lane0 && cur_dv_r[1]);
  assign frame_end = (in_frame_r && !(cur_dv_r[0] && cur_dv_r[1] && in_dv_r[0])) ||
      (sfd_lane0 && !(cur_dv_r[1] && in_dv_r[0])) || (sfd_lane1 && !in_dv_r[0]);
  assign first_new = take0 ? cur_lo : cur_hi;

  assign er_now = (take0 && cur_er_r[0]) || (take1 && cur_er_r[1]) ||
      (sfd_lane0 && cur_er_r[0]) || (sfd_lane1 && cur_er_r[1]);
  assign phy_total = (frame_phy_r && !sfd) || er_now;

  // pack octets into words
  always @(*) begin
    word_valid    = 1'b0;
    word_data     = 16'd0;
    word_count    = 2'd0;
    word_last     = 1'b0;
    pend_valid_d  = pend_valid_r;
    pend_octet_d  = pend_octet_r;
    carry_valid_d = 1'b0;

    if (carry_valid_r) begin
      word_valid   = 1'b1;
      word_data    = {8'd0, pend_octet_r};
      word_count   = 2'd1;
      word_last    = 1'b1;
      pend_valid_d = 1'b0;
    end else if (pend_valid_r && take0 && take1) begin
      word_valid    = 1'b1;
      word_data     = {cur_lo, pend_octet_r};
      word_count    = 2'd2;
      pend_valid_d  = 1'b1;
      pend_octet_d  = cur_hi;
      carry_valid_d = frame_end;
    end else if (pend_valid_r && (take0 || take1)) begin
      word_valid   = 1'b1;
      word_data    = {first_new, pend_octet_r};
      word_count   = 2'd2;
      word_last    = frame_end;
      pend_valid_d = 1'b0;
    end else if (pend_valid_r) begin
      word_valid   = frame_end;
      word_data    = {8'd0, pend_octet_r};
      word_count   = 2'd1;
      word_last    = frame_end;
      pend_valid_d = !frame_end;
    end else if (take0 && take1) begin
      word_valid = 1'b1;
      word_data  = cur_data_r;
      word_count = 2'd2;
      word_last  = frame_end;
    end else if (take0 || take1) begin
      word_valid   = frame_end;
      word_data    = {8'd0, first_new};
      word_count   = 2'd1;
      word_last    = frame_end;
      pend_valid_d = !frame_end;
      pend_octet_d = first_new;
    end else if (frame_end) begin
      word_valid = 1'b1;
      word_last  = 1'b1;
    end
  end

  always @(posedge clk_rx_i or negedge rst_rx_n_i) begin
    if (!rst_rx_n_i) begin
      in_frame_r    <= 1'b0;
      sfd_last_r    <= 1'b0;
      prev_pre_r    <= 1'b0;
      pend_valid_r  <= 1'b0;
      pend_octet_r  <= 8'd0;
      carry_valid_r <= 1'b0;
      first_pend_r  <= 1'b0;
      frame_phy_r   <= 1'b0;
      frame_keep_r  <= 1'b0;
      frame_fnum_r  <= {VP_FNUM_W{1'b0}};
    end else begin
      sfd_last_r    <= sfd;
      prev_pre_r    <= cur_dv_r[1] && cur_hi == PREAMBLE;
      pend_valid_r  <= pend_valid_d;
      pend_octet_r  <= pend_octet_d;
      carry_valid_r <= carry_valid_d;
      frame_phy_r   <= phy_total;

      if (sfd) begin
        in_frame_r   <= !frame_end;
        frame_keep_r <= fifo_active_i;
        frame_fnum_r <= fnum_i;
      end else begin
        frame_keep_r <= frame_keep_r && fifo_active_i;
        if (frame_end) begin
          in_frame_r <= 1'b0;
        end
      end

      if (word_valid) begin
        first_pend_r <= 1'b0;
      end else if (sfd) begin
        first_pend_r <= 1'b1;
      end
    end
  end

  assign sfd_event_o = sfd && fifo_active_i;
  assign sfd_lane_o  = sfd_lane1;

  // realigned word stage
  always @(posedge clk_rx_i or negedge rst_rx_n_i) begin
    if (!rst_rx_n_i) begin
      w_valid_r <= 1'b0;
      w_data_r  <= 16'd0;
      w_count_r <= 2'd0;
      w_last_r  <= 1'b0;
      w_first_r <= 1'b0;
      w_phy_r   <= 1'b0;
      w_keep_r  <= 1'b0;
      w_fnum_r  <= {VP_FNUM_W{1'b0}};
    end else begin
      w_valid_r <= word_valid;
      w_data_r  <= word_data;
      w_count_r <= word_count;
      w_last_r  <= word_last;
      w_first_r <= sfd || first_pend_r;
      w_phy_r   <= phy_total;
      w_keep_r  <= fifo_active_i && (sfd || frame_keep_r);
      w_fnum_r  <= sfd ? fnum_i : frame_fnum_r;
    end
  end

  // fcs and length over every octet after the sfd
  assign crc_base = w_first_r ? CRC_INIT : crc_r;

  vp_crc32_d16 u_crc (
      .crc_i   (crc_base),
      .data_i  (w_data_r),
      .crc_lo_o(crc_one),
      .crc_o   (crc_two)
  );

  assign crc_new = w_count_r == 2'd2 ? crc_two : (w_count_r == 2'd1 ? crc_one : crc_base);
  assign len_base = w_first_r ? {LEN_W{1'b0}} : len_r;
  assign len_new = len_base >= LEN_NEAR_MAX ? LEN_MAX : len_base + {{(LEN_W - 2) {1'b0}}, w_count_r};

  // end status, highest precedence first
  always @(*) begin
    if (w_phy_r) begin
      end_status = VP_RXST_PHY;
    end else if (len_new < LEN_MIN_FRAME) begin
      end_status = VP_RXST_RUNT;
    end else if (len_new > LEN_MAX_FRAME) begin
      end_status = VP_RXST_GIANT;
    end else if (crc_new != CRC_RESIDUE) begin
      end_status = VP_RXST_FCS;
    end else begin
      end_status = VP_RXST_GOOD;
    end
  end

  // hold back two words so that the fcs never leaves
  always @(posedge clk_rx_i or negedge rst_rx_n_i) begin
    if (!rst_rx_n_i) begin
      crc_r          <= CRC_INIT;
      len_r          <= {LEN_W{1'b0}};
      hold_a_valid_r <= 1'b0;
      hold_a_data_r  <= 16'd0;
      hold_b_valid_r <= 1'b0;
      hold_b_data_r  <= 16'd0;
      sof_pend_r     <= 1'b0;
      e_valid_r      <= 1'b0;
      e_data_r       <= 16'd0;
      e_sof_r        <= 1'b0;
      e_eof_r        <= 1'b0;
      e_last_one_r   <= 1'b0;
      e_status_r     <= VP_RXST_GOOD;
      e_keep_r       <= 1'b0;
      e_fnum_r       <= {VP_FNUM_W{1'b0}};
    end else begin
      e_valid_r <= 1'b0;

      if (w_valid_r) begin
        crc_r    <= crc_new;
        len_r    <= len_new;
        e_keep_r <= w_keep_r && fifo_active_i;
        e_fnum_r <= w_fnum_r;

        if (w_last_r) begin
          e_valid_r      <= 1'b1;
          e_data_r       <= hold_b_valid_r ? hold_b_data_r : 16'd0;
          e_sof_r        <= w_first_r || sof_pend_r;
          e_eof_r        <= 1'b1;
          e_last_one_r   <= !hold_b_valid_r || w_count_r == 2'd1;
          e_status_r     <= end_status;
          hold_a_valid_r <= 1'b0;
          hold_b_valid_r <= 1'b0;
          sof_pend_r     <= 1'b0;
        end else begin
          e_valid_r      <= hold_b_valid_r;
          e_data_r       <= hold_b_data_r;
          e_sof_r        <= sof_pend_r;
          e_eof_r        <= 1'b0;
          e_last_one_r   <= 1'b0;
          e_status_r     <= VP_RXST_GOOD;
          hold_b_valid_r <= hold_a_valid_r;
          hold_b_data_r  <= hold_a_data_r;
          hold_a_valid_r <= 1'b1;
          hold_a_data_r  <= w_data_r;
          if (w_first_r) begin
            sof_pend_r <= 1'b1;
          end else if (hold_b_valid_r) begin
            sof_pend_r <= 1'b0;
          end
        end
      end
    end
  end

  // fifo writer: data words keep one slot free for the end word
  assign drop_now = e_sof_r ? !e_keep_r : drop_r;
  assign ovf_now = e_sof_r ? 1'b0 : ovf_r;
  assign sof_done_now = e_sof_r ? 1'b0 : sof_done_r;
  assign pend_write = pend_end_r && !fifo_full_i;
  assign direct_write = fifo_active_i && e_valid_r && !drop_now && !pend_end_r &&
      (e_eof_r ? !fifo_full_i : (!fifo_afull_i && !ovf_now));
  assign direct_sof = e_sof_r || (e_eof_r && !sof_done_now);
  assign direct_status = ovf_now ? VP_RXST_OVERFLOW : e_status_r;

  always @(posedge clk_rx_i or negedge rst_rx_n_i) begin
    if (!rst_rx_n_i) begin
      drop_r          <= 1'b1;
      ovf_r           <= 1'b0;
      sof_done_r      <= 1'b0;
      pend_end_r      <= 1'b0;
      pend_data_r     <= 16'd0;
      pend_sof_r      <= 1'b0;
      pend_last_one_r <= 1'b0;
      pend_status_r   <= VP_RXST_GOOD;
      pend_fnum_r     <= {VP_FNUM_W{1'b0}};
    end else if (!fifo_active_i) begin
      drop_r     <= 1'b1;
      ovf_r      <= 1'b0;
      sof_done_r <= 1'b0;
      pend_end_r <= 1'b0;
    end else begin
      if (pend_write) begin
        pend_end_r <= 1'b0;
      end

      if (e_valid_r) begin
        drop_r     <= drop_now;
        ovf_r      <= ovf_now;
        sof_done_r <= sof_done_now;

        if (!drop_now && !e_eof_r) begin
          if (direct_write) begin
            sof_done_r <= sof_done_now || e_sof_r;
          end else begin
            ovf_r <= 1'b1;
          end
        end

        // an end word that finds the fifo full waits for the next free slot
        if (!drop_now && e_eof_r && !direct_write && (!pend_end_r || pend_write)) begin
          pend_end_r      <= 1'b1;
          pend_data_r     <= e_data_r;
          pend_sof_r      <= direct_sof;
          pend_last_one_r <= e_last_one_r;
          pend_status_r   <= direct_status;
          pend_fnum_r     <= e_fnum_r;
        end
      end
    end
  end

  assign wr_en_o       = pend_write || direct_write;
  assign wr_data_o     = pend_write ? pend_data_r : e_data_r;
  assign wr_sof_o      = pend_write ? pend_sof_r : direct_sof;
  assign wr_eof_o      = pend_write ? 1'b1 : e_eof_r;
  assign wr_last_one_o = pend_write ? pend_last_one_r : e_last_one_r;
  assign wr_status_o   = pend_write ? pend_status_r : direct_status;
  assign wr_fnum_o     = pend_write ? pend_fnum_r : e_fnum_r;

endmodule
