module vp_afifo_checker #(
    parameter int PTR_W  = 5,
    parameter int DATA_W = 8
) (
    input logic              wr_clk_i,
    input logic              wr_rst_n_i,
    input logic              wr_push,
    input logic [DATA_W-1:0] wr_data_i,
    input logic [DATA_W-1:0] rd_data_o,
    input logic              wr_full_o,
    input logic              wr_ready_r,
    input logic              wr_active,
    input logic [ PTR_W-1:0] wr_bin_r,
    input logic [ PTR_W-1:0] wr_gray_r,
    input logic              rd_clk_i,
    input logic              rd_rst_n_i,
    input logic              rd_pop,
    input logic              rd_empty,
    input logic              rd_ready_r,
    input logic              rd_active,
    input logic [ PTR_W-1:0] rd_bin_r,
    input logic [ PTR_W-1:0] rd_gray_r,
    input logic              rd_valid_o,
    input logic              rd_ready_i
);

  localparam logic [PTR_W-1:0] DEPTH = 1 << (PTR_W - 1);

  // never written full, never read empty
  a_no_write_full :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i) wr_push |-> !wr_full_o);

  a_no_read_empty :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i) rd_pop |-> !rd_empty);

  // one gray step per cycle while active
  a_wr_gray_step :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i) $past(
      wr_active
  ) |-> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1);

  a_rd_gray_step :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i) $past(
      rd_active
  ) |-> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1);

  // A side comes up only after the other side has cleared its pointer, so no
  // word of an ended session crosses into the new one. Sampled across the
  // domains in simulation only.
  a_wr_up_after_flush :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i || !rd_rst_n_i) $rose(
      wr_ready_r
  ) |-> rd_gray_r == '0);

  a_rd_up_after_flush :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i || !wr_rst_n_i) $rose(
      rd_ready_r
  ) |-> wr_gray_r == '0);

  // true occupancy, sampled across the domains in simulation only
  a_occupancy :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i || !rd_rst_n_i)
      wr_active && rd_active |-> PTR_W'(wr_bin_r - rd_bin_r) <= DEPTH);

  // head word waits while not taken
  a_head_hold :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i)
      rd_valid_o && !rd_ready_i ##1 rd_active |-> rd_valid_o);

  // Words accepted in this session and not yet delivered, in order. A flush
  // of the write side ends the session, and a read side flush always brings
  // one on the write side before the read side comes up again.
  logic [DATA_W-1:0] shadow[$];
  int unsigned ram_held;
  assign ram_held = shadow.size() - rd_valid_o;

  always @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i || !wr_active) begin
      shadow.delete();
    end else if (wr_push) begin
      shadow.push_back(wr_data_i);
    end
  end

  always @(posedge rd_clk_i) begin
    if (rd_rst_n_i && rd_valid_o && rd_ready_i && shadow.size() != 0) begin
      void'(shadow.pop_front());
    end
  end

  // nothing lost, duplicated or reordered
  a_order :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i || !wr_rst_n_i || !wr_active)
      rd_valid_o && rd_ready_i |-> shadow.size() != 0 && rd_data_o == shadow[0]);

  // a write goes only into a free entry, and only while active
  a_write_free_entry :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n_i || !rd_rst_n_i || !rd_active)
      wr_push |-> ram_held < int'(DEPTH));

  a_write_active :
  assert property (@(posedge wr_clk_i) wr_push |-> wr_rst_n_i && wr_active);

  a_valid_active :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i) !rd_active |-> !rd_valid_o);

endmodule

bind vp_afifo vp_afifo_checker #(
    .PTR_W (PTR_W),
    .DATA_W(DATA_W)
) u_vp_afifo_checker (
    .wr_clk_i  (wr_clk_i),
    .wr_rst_n_i(wr_rst_n_i),
    .wr_push   (wr_push),
    .wr_data_i (wr_data_i),
    .rd_data_o (rd_data_o),
    .wr_full_o (wr_full_o),
    .wr_ready_r(wr_ready_r),
    .wr_active (wr_active),
    .wr_bin_r  (wr_bin_r),
    .wr_gray_r (wr_gray_r),
    .rd_clk_i  (rd_clk_i),
    .rd_rst_n_i(rd_rst_n_i),
    .rd_pop    (rd_pop),
    .rd_empty  (rd_empty),
    .rd_ready_r(rd_ready_r),
    .rd_active (rd_active),
    .rd_bin_r  (rd_bin_r),
    .rd_gray_r (rd_gray_r),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i)
);
