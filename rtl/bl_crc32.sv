module bl_crc32 #(
  parameter int unsigned BYTES = 32
) (
  input  logic [31:0]        i_crc,
  input  logic [BYTES*8-1:0] i_data,
  output logic [31:0]        o_crc
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB88320;

  // reflected crc-32, byte 0 first and bit 0 of each byte first
  always_comb begin
    logic [31:0] crc;
    crc = i_crc;
    for (int bit_index = 0; bit_index < BYTES * 8; bit_index++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ i_data[bit_index]) ? POLY_REFLECTED : 32'h0);
    end
    o_crc = crc;
  end

endmodule
