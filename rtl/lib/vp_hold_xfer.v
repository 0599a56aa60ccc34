module vp_hold_xfer #(
    parameter integer WIDTH = 8
) (
    input  wire             src_clk_i,
    input  wire             src_rst_n_i,
    input  wire             src_valid_i,
    input  wire [WIDTH-1:0] src_data_i,
    output wire             src_ready_o,
    output wire             src_up_o,

    input  wire             dst_clk_i,
    input  wire             dst_rst_n_i,
    output wire             dst_valid_o,
    output wire [WIDTH-1:0] dst_data_o,
    output wire             dst_up_o
);

  // either reset flushes both sides
  wire             both_rst_n;
  wire             src_rst_n;
  wire             dst_rst_n;

  reg              src_up_r;
  reg              dst_up_r;
  reg  [WIDTH-1:0] hold_r;
  reg              req_r;
  wire             ack_sync;
  wire             busy;

  wire             req_sync;
  reg              ack_r;
  reg              valid_r;
  reg  [WIDTH-1:0] data_r;

  assign both_rst_n = src_rst_n_i & dst_rst_n_i;

  vp_rst_sync u_src_rst (
      .clk_i  (src_clk_i),
      .rst_n_i(both_rst_n),
      .rst_n_o(src_rst_n)
  );

  vp_rst_sync u_dst_rst (
      .clk_i  (dst_clk_i),
      .rst_n_i(both_rst_n),
      .rst_n_o(dst_rst_n)
  );

  // source side
  vp_sync2 u_ack_sync (
      .clk_i  (src_clk_i),
      .rst_n_i(src_rst_n),
      .data_i (ack_r),
      .data_o (ack_sync)
  );

  assign busy        = req_r ^ ack_sync;
  assign src_ready_o = src_up_r & ~busy;
  assign src_up_o    = src_up_r;

  always @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_up_r <= 1'b0;
      hold_r   <= {WIDTH{1'b0}};
      req_r    <= 1'b0;
    end else begin
      src_up_r <= 1'b1;
      if (src_valid_i && src_ready_o) begin
        hold_r <= src_data_i;
        req_r  <= ~req_r;
      end
    end
  end

  // destination side
  vp_sync2 u_req_sync (
      .clk_i  (dst_clk_i),
      .rst_n_i(dst_rst_n),
      .data_i (req_r),
      .data_o (req_sync)
  );

  // hold_r has been stable for two dst cycles when req_sync moves
  always @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_up_r <= 1'b0;
      ack_r    <= 1'b0;
      valid_r  <= 1'b0;
      data_r   <= {WIDTH{1'b0}};
    end else begin
      dst_up_r <= 1'b1;
      valid_r  <= req_sync ^ ack_r;
      if (req_sync ^ ack_r) begin
        ack_r  <= req_sync;
        data_r <= hold_r;
      end
    end
  end

  assign dst_valid_o = valid_r;
  assign dst_data_o  = data_r;
  assign dst_up_o    = dst_up_r;

endmodule
