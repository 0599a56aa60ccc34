module vp_ram_dp #(
    parameter integer DATA_W = 8,
    parameter integer ADDR_W = 4
) (
    input  wire              wr_clk_i,
    input  wire              wr_en_i,
    input  wire [ADDR_W-1:0] wr_addr_i,
    input  wire [DATA_W-1:0] wr_data_i,
    input  wire              rd_clk_i,
    input  wire              rd_en_i,
    input  wire [ADDR_W-1:0] rd_addr_i,
    output reg  [DATA_W-1:0] rd_data_o
);

  localparam integer DEPTH = 1 << ADDR_W;

  reg [DATA_W-1:0] mem_r[0:DEPTH-1];

  always @(posedge wr_clk_i) begin
    if (wr_en_i) begin
      mem_r[wr_addr_i] <= wr_data_i;
    end
  end

  always @(posedge rd_clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem_r[rd_addr_i];
    end
  end

endmodule
