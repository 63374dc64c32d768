// CRC-32 of IEEE 802.3 advanced by one byte, least significant bit first.

module mtn_crc32_d8 (
    input  logic [31:0] crc_i,
    input  logic [ 7:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;  // reflected 0x04C11DB7

  always_comb begin
    crc_o = crc_i;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (crc_o[0] ^ data_i[bit_index]) begin
        crc_o = (crc_o >> 1) ^ POLYNOMIAL;
      end else begin
        crc_o = crc_o >> 1;
      end
    end
  end

endmodule
