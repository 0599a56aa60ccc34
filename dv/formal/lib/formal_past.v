// value of the previous solver step, for ghost state that no design clock
// samples (read with read_verilog -formal)
module formal_past (
    input  wire data_i,
    output reg  data_o
);

  initial data_o = 1'b0;

  always @($global_clock) begin
    data_o <= data_i;
  end

endmodule
