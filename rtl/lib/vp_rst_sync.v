module vp_rst_sync (
    input  wire clk_i,
    input  wire rst_n_i,
    output wire rst_n_o
);

  reg rst_meta_r;
  reg rst_out_r;

  // asynchronous assert, synchronous release
  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_r <= 1'b0;
      rst_out_r  <= 1'b0;
    end else begin
      rst_meta_r <= 1'b1;
      rst_out_r  <= rst_meta_r;
    end
  end

  assign rst_n_o = rst_out_r;

endmodule
