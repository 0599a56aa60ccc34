module vp_xpcs_elastic_rd #(
    parameter integer ITEM_W = 1
) (
    rd_clk_i,
    rd_rst_n_i,
    rd_en_i,
    rd_data_o,
    rd_ctrl_o,
    rd_mark_o,
    rd_item_o,
    rd_up_o,
    rd_insert_o,
    rd_delete_o,
    rd_underflow_o,
    ready_o,
    beat_o,
    gray_o,
    item_gray_o,
    peer_ready_i,
    peer_beat_i,
    peer_gray_i,
    ram_en_o,
    ram_addr_o,
    ram_data_i,
    item_en_o,
    item_addr_o,
    item_data_i
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vp_xpcs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COL_W = VPX_DATA_W / VPX_COLS;
  localparam integer COLC_W = VPX_CTRL_W / VPX_COLS;
  localparam integer MARK_W = VPX_COLS;
  localparam integer WORD_W = VPX_DATA_W + VPX_CTRL_W + MARK_W + 1;
  localparam integer CUT_BIT = VPX_DATA_W + VPX_CTRL_W + MARK_W;
  localparam integer PTR_W = VPX_FIFO_ADDR_W + 1;
  localparam integer ITEM_PTR_W = VPX_ITEM_ADDR_W + 1;
  localparam integer BANK_ADDR_W = VPX_FIFO_ADDR_W - 1;
  localparam integer ITEM_BANK_ADDR_W = VPX_ITEM_ADDR_W - 1;
  localparam integer BANKS = 2;
  localparam integer LANE_W = 2;
  localparam integer FETCH_W = 2;
  localparam integer FETCH_COLS = BANKS * VPX_COLS;
  localparam integer COLUMN_W = COL_W + COLC_W;
  localparam integer QUEUE_W = 3;
  localparam [PTR_W-1:0] HIGH = VPX_FIFO_HIGH[PTR_W-1:0];
  localparam [PTR_W-1:0] LOW = VPX_FIFO_LOW[PTR_W-1:0];
  localparam [PTR_W-1:0] CENTRE = VPX_FIFO_CENTRE[PTR_W-1:0];

  input wire rd_clk_i;
  input wire rd_rst_n_i;
  input wire rd_en_i;
  output wire [VPX_DATA_W-1:0] rd_data_o;
  output wire [VPX_CTRL_W-1:0] rd_ctrl_o;
  output wire [MARK_W-1:0] rd_mark_o;
  output wire [ITEM_W-1:0] rd_item_o;
  output wire rd_up_o;
  output wire rd_insert_o;
  output wire rd_delete_o;
  output wire rd_underflow_o;
  output wire ready_o;
  output wire beat_o;
  output wire [PTR_W-1:0] gray_o;
  output wire [ITEM_PTR_W-1:0] item_gray_o;
  input wire peer_ready_i;
  input wire peer_beat_i;
  input wire [PTR_W-1:0] peer_gray_i;
  output wire [BANKS-1:0] ram_en_o;
  output wire [BANKS*BANK_ADDR_W-1:0] ram_addr_o;
  input wire [BANKS*WORD_W-1:0] ram_data_i;
  output wire [BANKS-1:0] item_en_o;
  output wire [BANKS*ITEM_BANK_ADDR_W-1:0] item_addr_o;
  input wire [BANKS*ITEM_W-1:0] item_data_i;

  function automatic [PTR_W-1:0] to_gray;
    input [PTR_W-1:0] value;
    begin
      to_gray = value ^ (value >> 1);
    end
  endfunction

  function automatic [PTR_W-1:0] to_binary;
    input [PTR_W-1:0] gray;
    integer bit_index;
    begin
      to_binary[PTR_W-1] = gray[PTR_W-1];
      for (bit_index = PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        to_binary[bit_index] = to_binary[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction


  function automatic [ITEM_PTR_W-1:0] item_to_gray;
    input [ITEM_PTR_W-1:0] value;
    begin
      item_to_gray = value ^ (value >> 1);
    end
  endfunction

  // peer view
  wire                           peer_ready;
  wire                           peer_beat;
  wire [              PTR_W-1:0] peer_gray_sync;
  reg  [              PTR_W-1:0] peer_bin_r;
  wire                           ready;
  wire                           up_next;
  wire                           up;

  // pointers and level
  reg  [              PTR_W-1:0] bin_r;
  reg  [              PTR_W-1:0] gray_r;
  reg  [         ITEM_PTR_W-1:0] item_bin_r;
  reg  [         ITEM_PTR_W-1:0] item_gray_r;
  wire [         ITEM_PTR_W-1:0] item_bin_next;
  wire [              PTR_W-1:0] avail;
  wire [              PTR_W-1:0] level;
  wire [            QUEUE_W-1:0] queue_words;
  reg                            level_high_r;
  reg                            level_low_r;
  reg                            level_centre_r;

  // two banks give up to two words a cycle
  reg  [            FETCH_W-1:0] fetch_count_r;
  reg                            fetch_first_r;
  wire [            FETCH_W-1:0] pop_count;
  wire                           pop_one;
  wire                           pop_two;
  wire                           fetch_free;
  wire                           fetch_move;
  wire [             WORD_W-1:0] fetch_word0;
  wire [             WORD_W-1:0] fetch_word1;
  wire [        BANK_ADDR_W-1:0] odd_addr;
  wire [        BANK_ADDR_W-1:0] even_addr;
  wire                           item_mark0;
  wire                           item_mark1;
  wire [   ITEM_BANK_ADDR_W-1:0] item_odd_addr;
  wire [   ITEM_BANK_ADDR_W-1:0] item_even_addr;

  // classified words waiting for the column queue
  wire [         FETCH_COLS-1:0] class_start;
  wire [         FETCH_COLS-1:0] class_term;
  wire [         FETCH_COLS-1:0] class_idle;
  wire [         FETCH_COLS-1:0] class_oset;
  wire [  LANE_W*FETCH_COLS-1:0] class_lane;
  wire [         FETCH_COLS-1:0] class_same;
  wire [COLUMN_W*FETCH_COLS-1:0] fetch_cols;
  reg  [            FETCH_W-1:0] ws_count_r;
  reg  [   BANKS*VPX_DATA_W-1:0] ws_data_r;
  reg  [   BANKS*VPX_CTRL_W-1:0] ws_ctrl_r;
  reg  [         FETCH_COLS-1:0] ws_mark_r;
  reg  [              BANKS-1:0] ws_cut_r;
  reg  [         FETCH_COLS-1:0] ws_start_r;
  reg  [         FETCH_COLS-1:0] ws_term_r;
  reg  [         FETCH_COLS-1:0] ws_idle_r;
  reg  [         FETCH_COLS-1:0] ws_oset_r;
  reg  [  LANE_W*FETCH_COLS-1:0] ws_lane_r;
  reg  [         FETCH_COLS-1:0] ws_same_r;
  reg  [              BANKS-1:0] ws_item_bank_r;
  wire [       BANKS*ITEM_W-1:0] ws_item;
  reg  [           COLUMN_W-1:0] last_col_r;
  reg                            last_valid_r;
  wire                           take;

  // peer flags and pointer
  vp_sync2 u_ready_sync (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .data_i (peer_ready_i),
      .data_o (peer_ready)
  );

  vp_sync2 u_beat_sync (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .data_i (peer_beat_i),
      .data_o (peer_beat)
  );

  vp_sync2 #(
      .WIDTH(PTR_W)
  ) u_ptr_sync (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .data_i (peer_gray_i),
      .data_o (peer_gray_sync)
  );

  // one stage behind the ready flag, as in vp_afifo
  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      peer_bin_r <= {PTR_W{1'b0}};
    end else begin
      peer_bin_r <= to_binary(peer_gray_sync);
    end
  end

  // restart handshake
  vp_xpcs_elastic_start u_start (
      .clk_i       (rd_clk_i),
      .rst_n_i     (rd_rst_n_i),
      .peer_ready_i(peer_ready),
      .peer_beat_i (peer_beat),
      .peer_clear_i(peer_bin_r == {PTR_W{1'b0}}),
      .ready_o     (ready),
      .beat_o      (beat_o),
      .up_o        (up)
  );

  // Pops and the level thresholds stop in the cycle the peer flag falls,
  // before a pointer view taken during the peer's reset can be used.
  assign up_next = ready && peer_ready;
  assign avail = peer_bin_r - bin_r;

  // level counts the words already fetched, and thresholds are registered
  // for the column logic
  assign level = avail + {{(PTR_W - FETCH_W) {1'b0}}, fetch_count_r}
      + {{(PTR_W - FETCH_W) {1'b0}}, ws_count_r}
      + {{(PTR_W - QUEUE_W) {1'b0}}, queue_words};

  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      level_high_r   <= 1'b0;
      level_low_r    <= 1'b0;
      level_centre_r <= 1'b0;
    end else begin
      level_high_r   <= up && up_next && level > HIGH;
      level_low_r    <= up && up_next && level < LOW;
      level_centre_r <= up && up_next && level >= CENTRE;
    end
  end

  // pops
  assign fetch_free = fetch_count_r == 2'd0 || fetch_move;
  assign fetch_move = fetch_count_r != 2'd0 && (ws_count_r == 2'd0 || take);
  assign pop_two = up && up_next && fetch_free && avail >= 2;
  assign pop_one = up && up_next && fetch_free && avail == 1;
  assign pop_count = {pop_two, pop_one};

  // the word at the read pointer sits in bank bin_r[0], the one after it in
  // the other bank
  assign odd_addr = bin_r[VPX_FIFO_ADDR_W-1:1];
  assign even_addr = bin_r[VPX_FIFO_ADDR_W-1:1] + {{(BANK_ADDR_W - 1) {1'b0}}, bin_r[0]};
  assign ram_en_o = {pop_two || (pop_one && bin_r[0]), pop_two || (pop_one && !bin_r[0])};
  assign ram_addr_o = {odd_addr, even_addr};

  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      bin_r         <= {PTR_W{1'b0}};
      gray_r        <= {PTR_W{1'b0}};
      fetch_count_r <= 2'd0;
      fetch_first_r <= 1'b0;
    end else if (!up) begin
      bin_r         <= {PTR_W{1'b0}};
      gray_r        <= {PTR_W{1'b0}};
      fetch_count_r <= 2'd0;
      fetch_first_r <= 1'b0;
    end else begin
      if (pop_one || pop_two) begin
        bin_r         <= bin_r + {{(PTR_W - FETCH_W) {1'b0}}, pop_count};
        gray_r        <= to_gray(bin_r + {{(PTR_W - FETCH_W) {1'b0}}, pop_count});
        fetch_first_r <= bin_r[0];
      end
      if (fetch_free) begin
        fetch_count_r <= pop_count;
      end
    end
  end

  assign fetch_word0 = fetch_first_r ? ram_data_i[WORD_W+:WORD_W] : ram_data_i[0+:WORD_W];
  assign fetch_word1 = fetch_first_r ? ram_data_i[0+:WORD_W] : ram_data_i[WORD_W+:WORD_W];

  // column view of the fetched words, lane 0 of the first word first
  assign fetch_cols = {
    fetch_word1[VPX_DATA_W+COLC_W+:COLC_W],
    fetch_word1[COL_W+:COL_W],
    fetch_word1[VPX_DATA_W+:COLC_W],
    fetch_word1[0+:COL_W],
    fetch_word0[VPX_DATA_W+COLC_W+:COLC_W],
    fetch_word0[COL_W+:COL_W],
    fetch_word0[VPX_DATA_W+:COLC_W],
    fetch_word0[0+:COL_W]
  };

  genvar column;
  generate
    for (column = 0; column < FETCH_COLS; column = column + 1) begin : g_col
      vp_xpcs_elastic_class u_class (
          .data_i (fetch_cols[column*COLUMN_W+:COL_W]),
          .ctrl_i (fetch_cols[column*COLUMN_W+COL_W+:COLC_W]),
          .start_o(class_start[column]),
          .term_o (class_term[column]),
          .idle_o (class_idle[column]),
          .oset_o (class_oset[column]),
          .lane_o (class_lane[column*LANE_W+:LANE_W])
      );

      // equal to the column before it in the stored stream
      if (column == 0) begin : g_first
        assign class_same[column] = last_valid_r && fetch_cols[0+:COLUMN_W] == last_col_r;
      end else begin : g_next
        assign class_same[column] = fetch_cols[column*COLUMN_W+:COLUMN_W]
            == fetch_cols[(column-1)*COLUMN_W+:COLUMN_W];
      end
    end
  endgenerate

  // items of marked words, read as their words move on
  assign item_mark0 = |fetch_word0[VPX_DATA_W+VPX_CTRL_W+:MARK_W];
  assign item_mark1 = fetch_count_r == 2'd2 && |fetch_word1[VPX_DATA_W+VPX_CTRL_W+:MARK_W];
  assign item_odd_addr = item_bin_r[VPX_ITEM_ADDR_W-1:1];
  assign item_even_addr = item_bin_r[VPX_ITEM_ADDR_W-1:1]
      + {{(ITEM_BANK_ADDR_W - 1) {1'b0}}, item_bin_r[0]};
  assign item_en_o = {
    fetch_move && ((item_mark0 && item_mark1) || ((item_mark0 || item_mark1) && item_bin_r[0])),
    fetch_move && ((item_mark0 && item_mark1) || ((item_mark0 || item_mark1) && !item_bin_r[0]))
  };
  assign item_addr_o = {item_odd_addr, item_even_addr};
  assign item_bin_next = item_bin_r + {{(ITEM_PTR_W - 1) {1'b0}}, item_mark0}
      + {{(ITEM_PTR_W - 1) {1'b0}}, item_mark1};

  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      item_bin_r     <= {ITEM_PTR_W{1'b0}};
      item_gray_r    <= {ITEM_PTR_W{1'b0}};
      ws_item_bank_r <= {BANKS{1'b0}};
    end else if (!up) begin
      item_bin_r     <= {ITEM_PTR_W{1'b0}};
      item_gray_r    <= {ITEM_PTR_W{1'b0}};
      ws_item_bank_r <= {BANKS{1'b0}};
    end else if (fetch_move) begin
      item_bin_r     <= item_bin_next;
      item_gray_r    <= item_to_gray(item_bin_next);
      ws_item_bank_r <= {item_bin_r[0] ^ item_mark0, item_bin_r[0]};
    end
  end

  // word stage
  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      ws_count_r   <= 2'd0;
      ws_data_r    <= {BANKS{VPX_WORD_IDLE}};
      ws_ctrl_r    <= {BANKS{VPX_WORDC_CTRL}};
      ws_mark_r    <= {FETCH_COLS{1'b0}};
      ws_cut_r     <= {BANKS{1'b0}};
      ws_start_r   <= {FETCH_COLS{1'b0}};
      ws_term_r    <= {FETCH_COLS{1'b0}};
      ws_idle_r    <= {FETCH_COLS{1'b0}};
      ws_oset_r    <= {FETCH_COLS{1'b0}};
      ws_lane_r    <= {(LANE_W * FETCH_COLS) {1'b0}};
      ws_same_r    <= {FETCH_COLS{1'b0}};
      last_col_r   <= {COLUMN_W{1'b0}};
      last_valid_r <= 1'b0;
    end else if (!up) begin
      ws_count_r   <= 2'd0;
      last_valid_r <= 1'b0;
    end else if (fetch_move) begin
      ws_count_r <= fetch_count_r;
      ws_data_r <= {fetch_word1[0+:VPX_DATA_W], fetch_word0[0+:VPX_DATA_W]};
      ws_ctrl_r <= {fetch_word1[VPX_DATA_W+:VPX_CTRL_W], fetch_word0[VPX_DATA_W+:VPX_CTRL_W]};
      ws_mark_r <= {
        fetch_word1[VPX_DATA_W+VPX_CTRL_W+:MARK_W], fetch_word0[VPX_DATA_W+VPX_CTRL_W+:MARK_W]
      };
      ws_cut_r <= {fetch_word1[CUT_BIT], fetch_word0[CUT_BIT]};
      ws_start_r <= class_start;
      ws_term_r <= class_term;
      ws_idle_r <= class_idle;
      ws_oset_r <= class_oset;
      ws_lane_r <= class_lane;
      ws_same_r <= class_same;
      last_col_r   <= fetch_count_r == 2'd2 ? fetch_cols[3*COLUMN_W+:COLUMN_W]
          : fetch_cols[COLUMN_W+:COLUMN_W];
      last_valid_r <= 1'b1;
    end else if (take) begin
      ws_count_r <= 2'd0;
    end
  end

  assign ws_item = {
    ws_item_bank_r[1] ? item_data_i[ITEM_W+:ITEM_W] : item_data_i[0+:ITEM_W],
    ws_item_bank_r[0] ? item_data_i[ITEM_W+:ITEM_W] : item_data_i[0+:ITEM_W]
  };

  // column queue, rate compensation and output word
  vp_xpcs_elastic_col #(
      .ITEM_W(ITEM_W)
  ) u_col (
      .clk_i         (rd_clk_i),
      .rst_n_i       (rd_rst_n_i),
      .up_i          (up),
      .rd_en_i       (rd_en_i),
      .level_high_i  (level_high_r),
      .level_low_i   (level_low_r),
      .level_centre_i(level_centre_r),
      .ws_count_i    (ws_count_r),
      .ws_data_i     (ws_data_r),
      .ws_ctrl_i     (ws_ctrl_r),
      .ws_mark_i     (ws_mark_r),
      .ws_cut_i      (ws_cut_r),
      .ws_start_i    (ws_start_r),
      .ws_term_i     (ws_term_r),
      .ws_idle_i     (ws_idle_r),
      .ws_oset_i     (ws_oset_r),
      .ws_lane_i     (ws_lane_r),
      .ws_same_i     (ws_same_r),
      .ws_item_i     (ws_item),
      .take_o        (take),
      .words_o       (queue_words),
      .rd_data_o     (rd_data_o),
      .rd_ctrl_o     (rd_ctrl_o),
      .rd_mark_o     (rd_mark_o),
      .rd_item_o     (rd_item_o),
      .rd_insert_o   (rd_insert_o),
      .rd_delete_o   (rd_delete_o),
      .rd_underflow_o(rd_underflow_o)
  );

  assign ready_o     = ready;
  assign gray_o      = gray_r;
  assign item_gray_o = item_gray_r;
  assign rd_up_o     = up;

endmodule
