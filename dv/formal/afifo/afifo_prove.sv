module afifo_prove #(
    parameter int ADDR_W = 1
) (
    input logic wr_clk_i,
    input logic wr_rst_n_i,
    input logic wr_clear_i,
    input logic wr_en_i,
    input logic wr_data_i,
    input logic rd_clk_i,
    input logic rd_rst_n_i,
    input logic rd_clear_i,
    input logic rd_ready_i,
    input logic track_i
);

  localparam int DATA_W = 1;
  localparam int COUNT_W = ADDR_W + 2;
  localparam logic [COUNT_W-1:0] DEPTH = 1 << ADDR_W;

  logic              wr_full_o;
  logic              wr_afull_o;
  logic              wr_active_o;
  logic              rd_valid_o;
  logic [DATA_W-1:0] rd_data_o;
  logic              rd_active_o;

  vp_afifo #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .wr_clk_i   (wr_clk_i),
      .wr_rst_n_i (wr_rst_n_i),
      .wr_clear_i (wr_clear_i),
      .wr_en_i    (wr_en_i),
      .wr_data_i  (wr_data_i),
      .wr_full_o  (wr_full_o),
      .wr_afull_o (wr_afull_o),
      .wr_active_o(wr_active_o),
      .rd_clk_i   (rd_clk_i),
      .rd_rst_n_i (rd_rst_n_i),
      .rd_clear_i (rd_clear_i),
      .rd_ready_i (rd_ready_i),
      .rd_valid_o (rd_valid_o),
      .rd_data_o  (rd_data_o),
      .rd_active_o(rd_active_o)
  );

  // both sides start in reset
  logic wr_started = 1'b0;
  logic rd_started = 1'b0;
  logic started;
  always_ff @(posedge wr_clk_i) wr_started <= 1'b1;
  always_ff @(posedge rd_clk_i) rd_started <= 1'b1;
  assign started = wr_started && rd_started;
`ifndef FROM_ACTIVE
  always_comb begin
    if (!wr_started) assume (!wr_rst_n_i);
    if (!rd_started) assume (!rd_rst_n_i);
  end
`endif

  // Both clocks run at 62.5 MHz, so neither has three rising edges between two
  // of the other. CLOCK_STOP lifts this, so the write clock may stop.
`ifndef CLOCK_STOP
  logic       wr_toggle;
  logic       rd_seen;
  logic       wr_seen;
  logic       rd_toggle;
  logic [1:0] wr_ticks;
  logic [1:0] rd_ticks;

  always_ff @(posedge wr_clk_i) begin
    wr_toggle <= !wr_toggle;
    rd_seen   <= rd_toggle;
    wr_ticks  <= (rd_seen != rd_toggle) ? 2'd1 : wr_ticks + 1'b1;
  end

  always_ff @(posedge rd_clk_i) begin
    rd_toggle <= !rd_toggle;
    wr_seen   <= wr_toggle;
    rd_ticks  <= (wr_seen != wr_toggle) ? 2'd1 : rd_ticks + 1'b1;
  end

  always_comb begin
    assume (wr_ticks <= 2'd2);
    assume (rd_ticks <= 2'd2);
  end
`endif

`ifdef NO_RESET
  // no reset after the handshake
  always_comb assume (wr_rst_n_i && rd_rst_n_i);
`endif

  // the writer honours the full flag
  always_comb assume (!(wr_en_i && wr_full_o));

  // words accepted and delivered in this session
  logic [COUNT_W-1:0] wr_count;
  logic [COUNT_W-1:0] rd_count;
  logic [COUNT_W-1:0] held;
  assign held = wr_count - rd_count;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_count <= '0;
    end else if (!wr_active_o) begin
      wr_count <= '0;
    end else if (wr_en_i) begin
      wr_count <= wr_count + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_count <= '0;
    end else if (!rd_active_o) begin
      rd_count <= '0;
    end else if (rd_valid_o && rd_ready_i) begin
      rd_count <= rd_count + 1'b1;
    end
  end

  // one tracked word, picked freely among the writes
  logic               track_valid;
  logic               track_lost;
  logic               track_read;
  logic [COUNT_W-1:0] track_position;
  logic [ DATA_W-1:0] track_data;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      track_valid    <= 1'b0;
      track_position <= '0;
      track_data     <= '0;
    end else if (!track_valid && wr_active_o && wr_en_i && track_i) begin
      track_valid    <= 1'b1;
      track_position <= wr_count;
      track_data     <= wr_data_i;
    end
  end

  // A flush on either side after the tracked write discards it. The read side
  // counts only once it was up with the tracked word written, because it may
  // come up after the write.
  logic wr_flushed;
  logic rd_flushed;
  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_flushed <= 1'b1;
    end else if (track_valid && !wr_active_o) begin
      wr_flushed <= 1'b1;
    end else if (!track_valid) begin
      wr_flushed <= 1'b0;
    end
  end

  logic rd_was_active;
  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_flushed    <= 1'b1;
      rd_was_active <= 1'b0;
      track_read    <= 1'b0;
    end else begin
      if (track_valid && rd_active_o) begin
        rd_was_active <= 1'b1;
      end
      if (track_valid && rd_was_active && !rd_active_o) begin
        rd_flushed <= 1'b1;
      end else if (!track_valid) begin
        rd_flushed <= 1'b0;
      end
      if (track_valid && rd_valid_o && rd_ready_i && rd_count == track_position) begin
        track_read <= 1'b1;
      end
    end
  end

`ifdef FROM_ACTIVE
  // Start right after the reset handshake with both sides active and the
  // FIFO empty, so that the bounded depth is spent on traffic and later
  // resets.
  always_comb begin
    if (!wr_started || !rd_started) begin
      assume (u_dut.wr_settle_r == 3'd7 && u_dut.wr_seen_r == 2'd3 && u_dut.wr_ready_r);
      assume (u_dut.u_wr_ready_sync.sync_meta_r && u_dut.u_wr_ready_sync.sync_out_r);
      assume (u_dut.u_wr_ptr_sync.sync_meta_r == '0 && u_dut.u_wr_ptr_sync.sync_out_r == '0);
      assume (u_dut.wr_peer_gray_r == '0 && u_dut.wr_bin_r == '0 && u_dut.wr_gray_r == '0);
      assume (u_dut.rd_settle_r == 3'd7 && u_dut.rd_seen_r == 2'd3 && u_dut.rd_ready_r);
      assume (u_dut.u_rd_ready_sync.sync_meta_r && u_dut.u_rd_ready_sync.sync_out_r);
      assume (u_dut.u_rd_ptr_sync.sync_meta_r == '0 && u_dut.u_rd_ptr_sync.sync_out_r == '0);
      assume (u_dut.rd_peer_gray_r == '0 && u_dut.rd_bin_r == '0 && u_dut.rd_gray_r == '0);
      assume (!u_dut.rd_out_valid_r);
      assume (wr_count == '0 && rd_count == '0 && !track_valid && !track_read);
      assume (!wr_flushed && !rd_flushed && !rd_was_active);
    end
  end
`endif

  assign track_lost = wr_flushed || rd_flushed || !wr_rst_n_i || !rd_rst_n_i;

  // the tracked word comes out at its own position with its own data
  logic both_active;
  assign both_active = wr_active_o && rd_active_o;

  always_comb begin
    if (started && both_active && track_valid && !track_lost && !track_read && rd_valid_o &&
        rd_count == track_position) begin
      assert (rd_data_o == track_data);
    end
  end

  // a word is delivered only after it was written, and one is written only
  // into a free entry
  always_comb begin
    if (started && both_active) begin
      assert (!rd_valid_o || held != '0);
      assert (held <= DEPTH + 1'b1);
      assert (!(wr_en_i && held - rd_valid_o >= DEPTH));
    end
  end

  // nothing is accepted while the write side is in reset or flushed
  always_comb begin
    if (started && (!wr_rst_n_i || !wr_active_o)) begin
      assert (!u_dut.u_ram.wr_en_i);
    end
    if (started && (!rd_rst_n_i || !rd_active_o)) begin
      assert (!rd_valid_o);
    end
  end


`ifdef INDUCTION_HELPERS
  // Steady state after the handshake. Each synchronizer stage holds a pointer
  // no later than the stage before it and no earlier than the pointer it
  // trails, the counts match the pointers and the tracked word sits in the
  // entry of its position until it is read.
  function automatic logic [ADDR_W:0] from_gray(input logic [ADDR_W:0] gray);
    logic [ADDR_W:0] value;
    value[ADDR_W] = gray[ADDR_W];
    for (int i = ADDR_W - 1; i >= 0; i--) value[i] = value[i+1] ^ gray[i];
    return value;
  endfunction

  function automatic logic [ADDR_W:0] ahead(input logic [ADDR_W:0] later,
                                            input logic [ADDR_W:0] earlier);
    return later - earlier;
  endfunction

  logic [ADDR_W:0] wr_bin;
  logic [ADDR_W:0] rd_bin;
  logic [ADDR_W:0] rd_sees_meta;
  logic [ADDR_W:0] rd_sees_out;
  logic [ADDR_W:0] rd_sees;
  logic [ADDR_W:0] wr_sees_meta;
  logic [ADDR_W:0] wr_sees_out;
  logic [ADDR_W:0] wr_sees;
  logic [ADDR_W:0] in_ram;
  assign wr_bin       = u_dut.wr_bin_r;
  assign rd_bin       = u_dut.rd_bin_r;
  assign rd_sees_meta = from_gray(u_dut.u_rd_ptr_sync.sync_meta_r);
  assign rd_sees_out  = from_gray(u_dut.u_rd_ptr_sync.sync_out_r);
  assign rd_sees      = from_gray(u_dut.rd_peer_gray_r);
  assign wr_sees_meta = from_gray(u_dut.u_wr_ptr_sync.sync_meta_r);
  assign wr_sees_out  = from_gray(u_dut.u_wr_ptr_sync.sync_out_r);
  assign wr_sees      = from_gray(u_dut.wr_peer_gray_r);
  assign in_ram       = ahead(wr_bin, rd_bin);

  always_comb begin
    assert (u_dut.wr_ready_r && u_dut.rd_ready_r && wr_active_o && rd_active_o);
    assert (u_dut.wr_settle_r == 3'd7 && u_dut.rd_settle_r == 3'd7);
    assert (u_dut.wr_seen_r == 2'd3 && u_dut.rd_seen_r == 2'd3);
    assert (u_dut.u_wr_ready_sync.sync_meta_r && u_dut.u_wr_ready_sync.sync_out_r);
    assert (u_dut.u_rd_ready_sync.sync_meta_r && u_dut.u_rd_ready_sync.sync_out_r);
    assert (u_dut.wr_gray_r == (wr_bin ^ (wr_bin >> 1)));
    assert (u_dut.rd_gray_r == (rd_bin ^ (rd_bin >> 1)));
    assert (in_ram <= DEPTH[ADDR_W:0]);
    assert (ahead(wr_bin, rd_sees_meta) <= ahead(wr_bin, rd_sees_out));
    assert (ahead(wr_bin, rd_sees_out) <= ahead(wr_bin, rd_sees));
    assert (ahead(wr_bin, rd_sees) <= in_ram);
    assert (ahead(rd_bin, wr_sees_meta) <= ahead(rd_bin, wr_sees_out));
    assert (ahead(rd_bin, wr_sees_out) <= ahead(rd_bin, wr_sees));
    assert (ahead(rd_bin, wr_sees) <= ahead(wr_bin, wr_sees));
    assert (ahead(wr_bin, wr_sees) <= DEPTH[ADDR_W:0]);
    assert (wr_count[ADDR_W:0] == wr_bin);
    assert (held == {1'b0, in_ram} + u_dut.rd_out_valid_r);
    assert (!wr_flushed && !rd_flushed);
    if (track_valid && !track_read) begin
      assert (track_position - rd_count < held);
      if (rd_valid_o && track_position == rd_count) begin
        assert (rd_data_o == track_data);
      end else begin
        assert (u_dut.u_ram.mem_r[track_position[ADDR_W-1:0]] == track_data);
      end
    end
  end
`endif

  // reachability, also after a reset of either side
  logic wr_reset_seen = 1'b0;
  logic rd_reset_seen = 1'b0;
  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) wr_reset_seen <= 1'b1;
    else wr_reset_seen <= wr_reset_seen;
  end
  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) rd_reset_seen <= 1'b1;
    else rd_reset_seen <= rd_reset_seen;
  end

  always_comb begin
    if (started) begin
      cover (track_read && both_active && track_data == 1'b1);
      cover (both_active && held == DEPTH + 1'b1);
`ifdef FROM_ACTIVE
      cover (rd_reset_seen && both_active && rd_valid_o);
      cover (wr_reset_seen && both_active && rd_valid_o);
`endif
    end
  end

endmodule
