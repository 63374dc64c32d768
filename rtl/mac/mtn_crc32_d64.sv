// CRC-32 of IEEE 802.3 advanced by one to eight bytes of a 64-bit beat.

module mtn_crc32_d64 (
    input  logic [31:0] crc_i,
    input  logic [63:0] data_i,   // byte 0 first on the wire
    input  logic [ 3:0] bytes_i,  // 1..8 valid bytes from byte 0
    output logic [31:0] crc_o
);

  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;

  // Every byte count has its own XOR network and the count only drives the
  // final select, to keep the select out of the chain.
  logic [8:1][31:0] partial;

  always_comb begin
    for (int count = 1; count <= 8; count++) begin
      logic [31:0] value;
      value = crc_i;
      for (int bit_index = 0; bit_index < 8 * count; bit_index++) begin
        if (value[0] ^ data_i[bit_index]) begin
          value = (value >> 1) ^ POLYNOMIAL;
        end else begin
          value = value >> 1;
        end
      end
      partial[count] = value;
    end
  end

  always_comb begin
    crc_o = partial[8];
    for (int count = 1; count < 8; count++) begin
      if (bytes_i == 4'(count)) begin
        crc_o = partial[count];
      end
    end
  end

endmodule
