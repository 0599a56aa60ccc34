module vp_dmtd_sampler (
    input  wire clk_i,
    input  wire rst_n_i,
    input  wire clk_data_i,
    output wire sample_o
);

  reg sample_r;

  // clock taken as data, so this flop goes metastable by design
  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sample_r <= 1'b0;
    end else begin
      sample_r <= clk_data_i;
    end
  end

  vp_sync2 u_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .data_i (sample_r),
      .data_o (sample_o)
  );

endmodule
