module vp_mac_tx (
    input wire clk_ref_i,
    input wire rst_ref_n_i,

    // frame words from vp_ptp
    input  wire        tx_valid_i,
    input  wire [15:0] tx_data_i,
    input  wire        tx_sof_i,
    input  wire        tx_eof_i,
    input  wire        tx_last_one_i,
    input  wire [ 2:0] tx_tag_i,
    output wire        tx_ready_o,

    // pcs transmit
    output wire [15:0] pcs_tx_data_o,
    output wire [ 1:0] pcs_tx_en_o,
    output wire [ 1:0] pcs_tx_er_o,

    // time of day
    input wire [47:0] tod_sec_i,
    input wire [29:0] tod_ns_i,
    input wire [15:0] tod_frac_i,
    input wire [ 7:0] tod_step_epoch_i,

    // transmit timestamp
    output reg         tx_ts_valid_o,
    output reg  [ 2:0] tx_ts_tag_o,
    output reg  [93:0] tx_ts_o,
    output reg  [ 7:0] tx_ts_step_epoch_o,
    output wire        tx_sent_o
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "vp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PRE = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_PAD = 3'd3;
  localparam [2:0] ST_FCS = 3'd4;
  localparam [2:0] ST_FCS_ODD = 3'd5;
  localparam [2:0] ST_DISCARD = 3'd6;

  localparam [15:0] WORD_PRE = 16'h5555;
  localparam [15:0] WORD_SFD = 16'hD555;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam integer OCTET_W = 11;
  localparam [OCTET_W-1:0] OCTET_MAX = {OCTET_W{1'b1}};
  localparam integer MIN_DATA_OCTETS = VP_MIN_FRAME - 4;
  localparam [OCTET_W-1:0] MIN_DATA = MIN_DATA_OCTETS[OCTET_W-1:0];
  localparam [OCTET_W-1:0] OCTET_NEAR_MAX = OCTET_MAX - 11'd2;
  localparam [OCTET_W-1:0] OCTET_STEP = 2;
  localparam integer GAP_W = 3;
  localparam integer GAP_WORDS = VP_IFG_OCTETS / 2;
  localparam [GAP_W-1:0] GAP_CYCLES = GAP_WORDS[GAP_W-1:0];
  localparam [1:0] PRE_WORDS = 2'd3;
  localparam [VP_NS_W-1:0] SFD_OFFSET_NS = 2 * 8;

  reg  [           2:0] state_r;
  reg  [           2:0] state_d;
  reg  [           1:0] pre_count_r;
  reg  [   OCTET_W-1:0] octets_r;
  reg  [   OCTET_W-1:0] octets_d;
  reg  [          31:0] crc_r;
  reg  [          31:0] crc_d;
  reg                   fcs_step_r;
  reg  [     GAP_W-1:0] gap_r;
  reg  [          15:0] out_data_r;
  reg  [           1:0] out_en_r;
  reg  [           1:0] out_er_r;
  reg  [          15:0] out_data_d;
  reg  [           1:0] out_en_d;
  reg  [           1:0] out_er_d;
  reg                   last_word_d;
  reg                   sent_r;
  reg                   sfd_on_line_r;
  reg  [VP_TXTAG_W-1:0] tag_r;
  reg  [          15:0] crc_word;
  wire [          31:0] crc_one;
  wire [          31:0] crc_two;
  wire [          31:0] fcs;
  wire [   OCTET_W-1:0] octets_two;
  wire                  start;

  // timestamp pipeline
  reg                   t1_valid_r;
  reg  [  VP_SEC_W-1:0] t1_sec_r;
  reg  [   VP_NS_W-1:0] t1_ns_r;
  reg  [ VP_FRAC_W-1:0] t1_frac_r;
  reg  [VP_EPOCH_W-1:0] t1_step_r;
  reg  [VP_TXTAG_W-1:0] t1_tag_r;
  reg                   t2_valid_r;
  reg  [  VP_SEC_W-1:0] t2_sec_r;
  reg  [   VP_NS_W-1:0] t2_ns_r;
  reg                   t2_carry_r;
  reg  [ VP_FRAC_W-1:0] t2_frac_r;
  reg  [VP_EPOCH_W-1:0] t2_step_r;
  reg  [VP_TXTAG_W-1:0] t2_tag_r;
  wire                  t1_carry;

  assign tx_ready_o = state_r == ST_DATA || state_r == ST_DISCARD ||
      (state_r == ST_IDLE && tx_valid_i && !tx_sof_i);
  assign start = state_r == ST_IDLE && gap_r == {GAP_W{1'b0}} && tx_valid_i && tx_sof_i;
  assign fcs = ~crc_r;
  assign octets_two = octets_r >= OCTET_NEAR_MAX ? OCTET_MAX : octets_r + OCTET_STEP;

  vp_crc32_d16 u_crc (
      .crc_i   (crc_r),
      .data_i  (crc_word),
      .crc_lo_o(crc_one),
      .crc_o   (crc_two)
  );

  // next word on the line
  always @(*) begin
    state_d     = state_r;
    octets_d    = octets_r;
    crc_d       = crc_r;
    crc_word    = 16'd0;
    out_data_d  = 16'd0;
    out_en_d    = 2'b00;
    out_er_d    = 2'b00;
    last_word_d = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (start) begin
          out_data_d = WORD_PRE;
          out_en_d   = 2'b11;
          state_d    = ST_PRE;
        end
      end

      ST_PRE: begin
        out_en_d = 2'b11;
        if (pre_count_r == PRE_WORDS) begin
          out_data_d = WORD_SFD;
          state_d    = ST_DATA;
          octets_d   = {OCTET_W{1'b0}};
          crc_d      = CRC_INIT;
        end else begin
          out_data_d = WORD_PRE;
        end
      end

      ST_DATA: begin
        out_en_d = 2'b11;
        if (!tx_valid_i) begin
          // a missing word aborts the frame
          out_er_d    = 2'b11;
          last_word_d = 1'b1;
          state_d     = ST_DISCARD;
        end else if (tx_eof_i && tx_last_one_i && octets_r >= MIN_DATA - 1'b1) begin
          // odd end with no padding, the fcs starts in lane 1
          crc_word   = tx_data_i;
          out_data_d = {~crc_one[7:0], tx_data_i[7:0]};
          crc_d      = crc_one;
          state_d    = ST_FCS_ODD;
        end else begin
          crc_word   = tx_eof_i && tx_last_one_i ? {8'd0, tx_data_i[7:0]} : tx_data_i;
          out_data_d = crc_word;
          crc_d      = crc_two;
          octets_d   = octets_two;
          if (tx_eof_i) begin
            state_d = octets_two < MIN_DATA ? ST_PAD : ST_FCS;
          end
        end
      end

      ST_PAD: begin
        out_en_d = 2'b11;
        crc_d    = crc_two;
        octets_d = octets_two;
        if (octets_two >= MIN_DATA) begin
          state_d = ST_FCS;
        end
      end

      ST_FCS: begin
        out_en_d = 2'b11;
        if (!fcs_step_r) begin
          out_data_d = fcs[15:0];
        end else begin
          out_data_d  = fcs[31:16];
          last_word_d = 1'b1;
          state_d     = ST_IDLE;
        end
      end

      ST_FCS_ODD: begin
        if (!fcs_step_r) begin
          out_data_d = fcs[23:8];
          out_en_d   = 2'b11;
        end else begin
          out_data_d  = {8'd0, fcs[31:24]};
          out_en_d    = 2'b01;
          last_word_d = 1'b1;
          state_d     = ST_IDLE;
        end
      end

      ST_DISCARD: begin
        if (tx_valid_i && tx_eof_i) begin
          state_d = ST_IDLE;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      state_r       <= ST_IDLE;
      pre_count_r   <= 2'd0;
      octets_r      <= {OCTET_W{1'b0}};
      crc_r         <= CRC_INIT;
      fcs_step_r    <= 1'b0;
      gap_r         <= {GAP_W{1'b0}};
      out_data_r    <= 16'd0;
      out_en_r      <= 2'b00;
      out_er_r      <= 2'b00;
      sent_r        <= 1'b0;
      sfd_on_line_r <= 1'b0;
      tag_r         <= {VP_TXTAG_W{1'b0}};
    end else begin
      state_r       <= state_d;
      octets_r      <= octets_d;
      crc_r         <= crc_d;
      out_data_r    <= out_data_d;
      out_en_r      <= out_en_d;
      out_er_r      <= out_er_d;
      sent_r        <= last_word_d;
      sfd_on_line_r <= state_r == ST_PRE && state_d == ST_DATA;

      if (start) begin
        pre_count_r <= 2'd1;
        tag_r       <= tx_tag_i;
      end else if (state_r == ST_PRE) begin
        pre_count_r <= pre_count_r + 1'b1;
      end

      if (state_r == ST_FCS || state_r == ST_FCS_ODD) begin
        fcs_step_r <= !fcs_step_r;
      end else begin
        fcs_step_r <= 1'b0;
      end

      if (last_word_d) begin
        gap_r <= GAP_CYCLES;
      end else if (gap_r != {GAP_W{1'b0}}) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  assign pcs_tx_data_o = out_data_r;
  assign pcs_tx_en_o   = out_en_r;
  assign pcs_tx_er_o   = out_er_r;
  assign tx_sent_o     = sent_r;

  // sfd word on the line: its edge time plus 16 ns
  assign t1_carry      = t1_ns_r >= VP_NS_PER_SEC;

  always @(posedge clk_ref_i or negedge rst_ref_n_i) begin
    if (!rst_ref_n_i) begin
      t1_valid_r         <= 1'b0;
      t1_sec_r           <= {VP_SEC_W{1'b0}};
      t1_ns_r            <= {VP_NS_W{1'b0}};
      t1_frac_r          <= {VP_FRAC_W{1'b0}};
      t1_step_r          <= {VP_EPOCH_W{1'b0}};
      t1_tag_r           <= {VP_TXTAG_W{1'b0}};
      t2_valid_r         <= 1'b0;
      t2_sec_r           <= {VP_SEC_W{1'b0}};
      t2_ns_r            <= {VP_NS_W{1'b0}};
      t2_carry_r         <= 1'b0;
      t2_frac_r          <= {VP_FRAC_W{1'b0}};
      t2_step_r          <= {VP_EPOCH_W{1'b0}};
      t2_tag_r           <= {VP_TXTAG_W{1'b0}};
      tx_ts_valid_o      <= 1'b0;
      tx_ts_tag_o        <= {VP_TXTAG_W{1'b0}};
      tx_ts_o            <= {VP_TS_W{1'b0}};
      tx_ts_step_epoch_o <= {VP_EPOCH_W{1'b0}};
    end else begin
      t1_valid_r <= sfd_on_line_r;
      if (sfd_on_line_r) begin
        t1_sec_r  <= tod_sec_i;
        t1_ns_r   <= tod_ns_i + SFD_OFFSET_NS;
        t1_frac_r <= tod_frac_i;
        t1_step_r <= tod_step_epoch_i;
        t1_tag_r  <= tag_r;
      end

      t2_valid_r <= t1_valid_r;
      if (t1_valid_r) begin
        t2_sec_r   <= t1_sec_r;
        t2_ns_r    <= t1_carry ? t1_ns_r - VP_NS_PER_SEC : t1_ns_r;
        t2_carry_r <= t1_carry;
        t2_frac_r  <= t1_frac_r;
        t2_step_r  <= t1_step_r;
        t2_tag_r   <= t1_tag_r;
      end

      tx_ts_valid_o <= t2_valid_r;
      if (t2_valid_r) begin
        tx_ts_o            <= {t2_sec_r + t2_carry_r, t2_ns_r, t2_frac_r};
        tx_ts_tag_o        <= t2_tag_r;
        tx_ts_step_epoch_o <= t2_step_r;
      end
    end
  end

endmodule
