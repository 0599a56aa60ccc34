// a value the solver picks once for the whole trace (read with
// read_verilog -formal, because the SystemVerilog frontend drops the
// attribute)
module formal_anyconst (
    output wire [15:0] value_o
);

  (* anyconst *) reg [15:0] value;
  assign value_o = value;

endmodule
