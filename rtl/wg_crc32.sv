// CRC-32 of one slice of bytes on the reflected zlib register.
module wg_crc32 #(
    parameter int unsigned Bytes = 4
) (
    input  logic [       31:0] crc_i,
    input  logic [8*Bytes-1:0] data_i,
    output logic [       31:0] crc_o
);

  localparam int unsigned CrcW = 32;
  localparam int unsigned DataW = 8 * Bytes;
  localparam logic [CrcW-1:0] Poly = 32'hEDB8_8320;  // reflected 0x04C11DB7

  // BITWISE UPDATE
  // Bit 0 of the first byte goes in first, as the reflected register wants.

  always_comb begin
    logic [CrcW-1:0] crc;
    crc = crc_i;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data_i[bit_index]) ? Poly : '0);
    end
    crc_o = crc;
  end

endmodule
