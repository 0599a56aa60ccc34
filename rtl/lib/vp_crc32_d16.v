module vp_crc32_d16 (
    input  wire [31:0] crc_i,
    input  wire [15:0] data_i,
    output wire [31:0] crc_lo_o,
    output wire [31:0] crc_o
);

  // ieee 802.3, reflected, lane 0 first
  localparam [31:0] POLY = 32'hEDB88320;

  function automatic [31:0] crc_octet;
    input [31:0] crc;
    input [7:0] octet;
    integer bit_index;
    reg [31:0] value;
    begin
      value = crc;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        value = (value >> 1) ^ ((value[0] ^ octet[bit_index]) ? POLY : 32'd0);
      end
      crc_octet = value;
    end
  endfunction

  assign crc_lo_o = crc_octet(crc_i, data_i[7:0]);
  assign crc_o    = crc_octet(crc_lo_o, data_i[15:8]);

endmodule
