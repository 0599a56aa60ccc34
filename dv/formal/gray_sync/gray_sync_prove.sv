module gray_sync_prove (
    input logic       src_clk_i,
    input logic       src_rst_n_i,
    input logic       src_clear_i,
    input logic       src_event_i,
    input logic [1:0] src_payload_i,
    input logic       dst_clk_i,
    input logic       dst_rst_n_i,
    input logic [2:0] dst_index_i
);

  localparam int WIDTH = 3;
  localparam int PAYLOAD_W = 2;

  logic [    WIDTH-1:0] src_count_o;
  logic [    WIDTH-1:0] dst_rise_count_o;
  logic [    WIDTH-1:0] dst_fall_count_o;
  logic [PAYLOAD_W-1:0] dst_payload_o;

  vp_gray_sync #(
      .WIDTH    (WIDTH),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_dut (
      .src_clk_i       (src_clk_i),
      .src_rst_n_i     (src_rst_n_i),
      .src_clear_i     (src_clear_i),
      .src_event_i     (src_event_i),
      .src_payload_i   (src_payload_i),
      .src_count_o     (src_count_o),
      .dst_clk_i       (dst_clk_i),
      .dst_rst_n_i     (dst_rst_n_i),
      .dst_rise_count_o(dst_rise_count_o),
      .dst_fall_count_o(dst_fall_count_o),
      .dst_index_i     (dst_index_i),
      .dst_payload_o   (dst_payload_o)
  );

  logic src_started = 1'b0;
  logic dst_started = 1'b0;
  logic started;
  always_ff @(posedge src_clk_i) src_started <= 1'b1;
  always_ff @(posedge dst_clk_i) dst_started <= 1'b1;
  assign started = src_started && dst_started;
  always_comb begin
    if (!src_started) assume (!src_rst_n_i);
    if (!dst_started) assume (!dst_rst_n_i);
  end

  // the source spaces its events by two cycles
  logic event_last;
  always_ff @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      event_last <= 1'b0;
    end else begin
      event_last <= src_event_i;
    end
  end
  always_comb assume (!(event_last && src_event_i));

  // one gray bit per source step, and a clear returns to zero
  logic [WIDTH-1:0] gray_last;
  logic             clear_last;
  logic             src_step_seen;
  always_ff @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      gray_last     <= '0;
      clear_last    <= 1'b0;
      src_step_seen <= 1'b0;
    end else begin
      gray_last     <= u_dut.src_gray_r;
      clear_last    <= src_clear_i;
      src_step_seen <= 1'b1;
    end
  end

  always_comb begin
    if (started && src_rst_n_i) begin
      if (src_step_seen) begin
        assert ($countones(u_dut.src_gray_r ^ gray_last) <= 1 || clear_last);
        assert (!clear_last || u_dut.src_gray_r == '0);
      end
      assert (u_dut.src_gray_r == (src_count_o ^ (src_count_o >> 1)));
    end
  end

  // the count wraps and reaches the destination on both edges
  always_comb begin
    if (started) begin
      cover (src_step_seen && gray_last == 3'd4 && u_dut.src_gray_r == 3'd0);
      cover (dst_rise_count_o == 3'd7 && dst_fall_count_o == 3'd7);
    end
  end

endmodule
