module vp_afifo #(
    parameter integer DATA_W = 8,
    parameter integer ADDR_W = 4
) (
    // write side
    input  wire              wr_clk_i,
    input  wire              wr_rst_n_i,
    input  wire              wr_clear_i,
    input  wire              wr_en_i,
    input  wire [DATA_W-1:0] wr_data_i,
    output wire              wr_full_o,
    output wire              wr_afull_o,
    output wire              wr_active_o,

    // read side, first word fall-through
    input  wire              rd_clk_i,
    input  wire              rd_rst_n_i,
    input  wire              rd_clear_i,
    input  wire              rd_ready_i,
    output wire              rd_valid_o,
    output wire [DATA_W-1:0] rd_data_o,
    output wire              rd_active_o
);

  localparam integer PTR_W = ADDR_W + 1;
  localparam [PTR_W-1:0] DEPTH = 1 << ADDR_W;
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_DONE = {SETTLE_W{1'b1}};
  localparam [SETTLE_W-1:0] SETTLE_SAMPLED = 3'd3;
  localparam integer SEEN_W = 2;
  localparam [SEEN_W-1:0] SEEN_DONE = 2'd3;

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

  // write side state
  reg                 wr_ready_r;
  reg  [SETTLE_W-1:0] wr_settle_r;
  reg                 wr_beat_r;
  reg                 wr_peer_beat_r;
  reg  [  SEEN_W-1:0] wr_seen_r;
  reg  [   PTR_W-1:0] wr_bin_r;
  reg  [   PTR_W-1:0] wr_gray_r;
  reg  [   PTR_W-1:0] wr_peer_gray_r;
  wire                wr_peer_ready;
  wire                wr_peer_beat;
  wire [   PTR_W-1:0] wr_peer_gray_sync;
  wire                wr_active;
  wire [   PTR_W-1:0] wr_level;
  wire                wr_push;

  // read side state
  reg                 rd_ready_r;
  reg  [SETTLE_W-1:0] rd_settle_r;
  reg                 rd_beat_r;
  reg                 rd_peer_beat_r;
  reg  [  SEEN_W-1:0] rd_seen_r;
  reg  [   PTR_W-1:0] rd_bin_r;
  reg  [   PTR_W-1:0] rd_gray_r;
  reg  [   PTR_W-1:0] rd_peer_gray_r;
  reg                 rd_out_valid_r;
  wire                rd_peer_ready;
  wire                rd_peer_beat;
  wire [   PTR_W-1:0] rd_peer_gray_sync;
  wire                rd_active;
  wire                rd_empty;
  wire                rd_pop;

  // flag and pointer crossings
  vp_sync2 u_wr_ready_sync (
      .clk_i  (wr_clk_i),
      .rst_n_i(wr_rst_n_i),
      .data_i (rd_ready_r),
      .data_o (wr_peer_ready)
  );

  vp_sync2 u_wr_beat_sync (
      .clk_i  (wr_clk_i),
      .rst_n_i(wr_rst_n_i),
      .data_i (rd_beat_r),
      .data_o (wr_peer_beat)
  );

  vp_sync2 #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk_i  (wr_clk_i),
      .rst_n_i(wr_rst_n_i),
      .data_i (rd_gray_r),
      .data_o (wr_peer_gray_sync)
  );

  vp_sync2 u_rd_ready_sync (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .data_i (wr_ready_r),
      .data_o (rd_peer_ready)
  );

  vp_sync2 u_rd_beat_sync (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .data_i (wr_beat_r),
      .data_o (rd_peer_beat)
  );

  vp_sync2 #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .data_i (wr_gray_r),
      .data_o (rd_peer_gray_sync)
  );

  // a pointer from a side that has just been reset can be caught mid-change.
  // the extra stage makes it arrive one cycle after the ready flag of that
  // side, which already blocks its use.
  always @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_peer_gray_r <= {PTR_W{1'b0}};
    end else begin
      wr_peer_gray_r <= wr_peer_gray_sync;
    end
  end

  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_peer_gray_r <= {PTR_W{1'b0}};
    end else begin
      rd_peer_gray_r <= rd_peer_gray_sync;
    end
  end

  // write side
  assign wr_active = wr_ready_r & wr_peer_ready;
  assign wr_level  = wr_bin_r - to_binary(wr_peer_gray_r);
  assign wr_push   = wr_en_i & wr_active;

  // The other side's stale flag and pointer are flushed only by its own
  // clock, which can stop. A side leaving reset therefore waits for three
  // toggles of the other side's beat, which toggles only while that side is
  // inactive, and then for a pointer view taken after them that reads zero.
  always @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_settle_r    <= {SETTLE_W{1'b0}};
      wr_ready_r     <= 1'b0;
      wr_beat_r      <= 1'b0;
      wr_peer_beat_r <= 1'b0;
      wr_seen_r      <= {SEEN_W{1'b0}};
    end else begin
      if (!wr_active) begin
        wr_beat_r <= !wr_beat_r;
      end
      wr_peer_beat_r <= wr_peer_beat;

      if (wr_settle_r != SETTLE_DONE) begin
        wr_settle_r <= wr_settle_r + 1'b1;
      end

      if (wr_settle_r >= SETTLE_SAMPLED && wr_peer_beat != wr_peer_beat_r &&
          wr_seen_r != SEEN_DONE) begin
        wr_seen_r <= wr_seen_r + 1'b1;
      end

      if (wr_settle_r == SETTLE_DONE && wr_seen_r == SEEN_DONE &&
          wr_peer_gray_r == {PTR_W{1'b0}} && wr_clear_i) begin
        wr_ready_r <= 1'b1;
      end
    end
  end

  always @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_bin_r  <= {PTR_W{1'b0}};
      wr_gray_r <= {PTR_W{1'b0}};
    end else if (!wr_active) begin
      wr_bin_r  <= {PTR_W{1'b0}};
      wr_gray_r <= {PTR_W{1'b0}};
    end else if (wr_push) begin
      wr_bin_r  <= wr_bin_r + 1'b1;
      wr_gray_r <= to_gray(wr_bin_r + 1'b1);
    end
  end

  assign wr_full_o   = !wr_active || wr_level[ADDR_W];
  assign wr_afull_o  = !wr_active || wr_level >= DEPTH - 1'b1;
  assign wr_active_o = wr_active;

  // storage
  vp_ram_dp #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .wr_clk_i (wr_clk_i),
      .wr_en_i  (wr_push),
      .wr_addr_i(wr_bin_r[ADDR_W-1:0]),
      .wr_data_i(wr_data_i),
      .rd_clk_i (rd_clk_i),
      .rd_en_i  (rd_pop),
      .rd_addr_i(rd_bin_r[ADDR_W-1:0]),
      .rd_data_o(rd_data_o)
  );

  // read side
  assign rd_active = rd_ready_r & rd_peer_ready;
  assign rd_empty  = rd_gray_r == rd_peer_gray_r;
  assign rd_pop    = rd_active && !rd_empty && (!rd_out_valid_r || rd_ready_i);

  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_settle_r    <= {SETTLE_W{1'b0}};
      rd_ready_r     <= 1'b0;
      rd_beat_r      <= 1'b0;
      rd_peer_beat_r <= 1'b0;
      rd_seen_r      <= {SEEN_W{1'b0}};
    end else begin
      if (!rd_active) begin
        rd_beat_r <= !rd_beat_r;
      end
      rd_peer_beat_r <= rd_peer_beat;

      if (rd_settle_r != SETTLE_DONE) begin
        rd_settle_r <= rd_settle_r + 1'b1;
      end

      if (rd_settle_r >= SETTLE_SAMPLED && rd_peer_beat != rd_peer_beat_r &&
          rd_seen_r != SEEN_DONE) begin
        rd_seen_r <= rd_seen_r + 1'b1;
      end

      if (rd_settle_r == SETTLE_DONE && rd_seen_r == SEEN_DONE &&
          rd_peer_gray_r == {PTR_W{1'b0}} && rd_clear_i) begin
        rd_ready_r <= 1'b1;
      end
    end
  end

  always @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_bin_r       <= {PTR_W{1'b0}};
      rd_gray_r      <= {PTR_W{1'b0}};
      rd_out_valid_r <= 1'b0;
    end else if (!rd_active) begin
      rd_bin_r       <= {PTR_W{1'b0}};
      rd_gray_r      <= {PTR_W{1'b0}};
      rd_out_valid_r <= 1'b0;
    end else begin
      if (rd_pop) begin
        rd_bin_r  <= rd_bin_r + 1'b1;
        rd_gray_r <= to_gray(rd_bin_r + 1'b1);
      end

      if (rd_pop) begin
        rd_out_valid_r <= 1'b1;
      end else if (rd_ready_i) begin
        rd_out_valid_r <= 1'b0;
      end
    end
  end

  assign rd_valid_o  = rd_out_valid_r & rd_active;
  assign rd_active_o = rd_active;

endmodule
