module vp_pulse_sync (
    input  wire src_clk_i,
    input  wire src_rst_n_i,
    input  wire src_pulse_i,
    input  wire dst_clk_i,
    input  wire dst_rst_n_i,
    output wire dst_pulse_o
);

  reg        src_toggle_r;
  wire       dst_toggle;
  reg        dst_toggle_r;

  always @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      src_toggle_r <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_r <= ~src_toggle_r;
    end
  end

  vp_sync2 u_sync (
      .clk_i  (dst_clk_i),
      .rst_n_i(dst_rst_n_i),
      .data_i (src_toggle_r),
      .data_o (dst_toggle)
  );

  always @(posedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      dst_toggle_r <= 1'b0;
    end else begin
      dst_toggle_r <= dst_toggle;
    end
  end

  assign dst_pulse_o = dst_toggle ^ dst_toggle_r;

endmodule
