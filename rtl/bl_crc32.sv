module bl_crc32 #(
  parameter int unsigned BYTES = 32
) (
  input  logic [31:0]        i_crc,
  input  logic [BYTES*8-1:0] i_data,
  output logic [31:0]        o_crc
);

  localparam int unsigned DATA_BITS = BYTES * 8;
  localparam int unsigned IN_BITS = 32 + DATA_BITS;
  localparam logic [31:0] POLY_REFLECTED = 32'hEDB88320;

  // reflected crc-32, byte 0 first and bit 0 of each byte first
  function automatic logic [31:0] serial_update(logic [31:0] crc, logic [DATA_BITS-1:0] data);
    for (int bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data[bit_index]) ? POLY_REFLECTED : 32'h0);
    end
    return crc;
  endfunction

  // the update is linear, so each output bit is the parity of a fixed subset
  // of the inputs; the subsets are found by feeding one input bit at a time
  function automatic logic [31:0][IN_BITS-1:0] build_matrix();
    logic [31:0][IN_BITS-1:0] matrix;
    logic [31:0] column;
    logic [DATA_BITS-1:0] data;
    for (int input_bit = 0; input_bit < IN_BITS; input_bit++) begin
      data = '0;
      if (input_bit < 32) begin
        column = serial_update(32'h1 << input_bit, data);
      end else begin
        data[input_bit-32] = 1'b1;
        column = serial_update(32'h0, data);
      end
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        matrix[out_bit][input_bit] = column[out_bit];
      end
    end
    return matrix;
  endfunction

  localparam logic [31:0][IN_BITS-1:0] MATRIX = build_matrix();

  // one balanced parity tree per output bit
  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      o_crc[out_bit] = ^(MATRIX[out_bit] & {i_data, i_crc});
    end
  end

endmodule
