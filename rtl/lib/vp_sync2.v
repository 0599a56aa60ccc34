module vp_sync2 #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk_i,
    input  wire             rst_n_i,
    input  wire [WIDTH-1:0] data_i,
    output wire [WIDTH-1:0] data_o
);

  reg [WIDTH-1:0] sync_meta_r;
  reg [WIDTH-1:0] sync_out_r;

  always @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_meta_r <= RESET_VALUE;
      sync_out_r  <= RESET_VALUE;
    end else begin
      sync_meta_r <= data_i;
      sync_out_r  <= sync_meta_r;
    end
  end

  assign data_o = sync_out_r;

endmodule
