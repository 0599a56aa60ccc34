`timescale 1ps / 1fs

module vp_spi_dac #(
    parameter integer        MODE       = 0,
    parameter logic   [15:0] RESET_CODE = 16'h8000,
    parameter string         NAME       = "dac"
) (
    input  wire         sclk_i,
    input  wire         cs_n_i,
    input  wire         mosi_i,
    output logic [15:0] code_o = RESET_CODE
);

  localparam logic CPOL = MODE[1];
  localparam logic CPHA = MODE[0];
  // modes 0 and 3 sample on the rising edge, 1 and 2 on the falling edge
  localparam logic SAMPLE_RISE = (CPOL == CPHA);

  logic   [15:0] shift;
  logic          cs_n_last;
  bit            in_frame;
  integer        bits;
  longint        frames;

  // a faulty dac holds the fault code and keeps taking frames underneath
  bit            faulty = 1'b0;
  logic   [15:0] received = RESET_CODE;

  initial begin
    shift = '0;
    bits = 0;
    cs_n_last = 1'b0;
    in_frame = 1'b0;
    frames = 0;
  end

  // a frame needs a high-to-low cs_n seen here, so the power-up value starts none
  always @(cs_n_i) begin
    if (cs_n_i === 1'b0 && cs_n_last === 1'b1) begin
      in_frame = 1'b1;
      bits = 0;
      shift = '0;
      if (sclk_i !== CPOL) begin
        $error("%s: sclk idles at %b at the start of a frame, mode %0d wants %b", NAME, sclk_i,
               MODE, CPOL);
      end
    end else if (cs_n_i === 1'b1 && in_frame) begin
      in_frame = 1'b0;
      if (bits == 16) begin
        received = shift;
        if (!faulty) code_o = shift;
        frames = frames + 1;
      end else begin
        $error("%s: frame of %0d bits, code kept at 0x%04h", NAME, bits, code_o);
      end
    end
    cs_n_last = cs_n_i;
  end

  // data bits, msb first
  always @(sclk_i) begin
    if (in_frame && sclk_i === SAMPLE_RISE) begin
      shift = {shift[14:0], mosi_i};
      bits  = bits + 1;
    end
  end

  task automatic fault(input logic [15:0] code, input real duration_ps);
    faulty = 1'b1;
    code_o = code;
    #(duration_ps);
    faulty = 1'b0;
    code_o = received;
  endtask

endmodule
