module bl_flit_tx_crc (
  input  logic                         i_clk,
  input  logic                         i_beat0_load,
  input  logic                         i_beat1,
  input  logic [bl_pkg::PHY_WIDTH-1:0] i_beat,
  output logic [                 31:0] o_crc
);

  import bl_pkg::*;

  localparam int unsigned CRC_WIDTH = 32;
  localparam int unsigned SPLIT = PHY_WIDTH - CRC_WIDTH;
  localparam logic [CRC_WIDTH-1:0] POLY_REFLECTED = 32'hEDB88320;

  // register value that becomes the initial all-ones after 32 zero bits
  function automatic logic [CRC_WIDTH-1:0] before_zero_word(input logic [CRC_WIDTH-1:0] crc);
    for (int step = 0; step < CRC_WIDTH; step++) begin
      logic low;
      low = crc[CRC_WIDTH-1];
      crc = ((crc ^ (low ? POLY_REFLECTED : '0)) << 1) | CRC_WIDTH'(low);
    end
    return crc;
  endfunction

  localparam logic [CRC_WIDTH-1:0] LEAD = before_zero_word('1);

  // One tree serves both beats. The 60 covered bytes are taken as 32 zero bits
  // and two 256-bit chunks, and a register value is folded into the first 32
  // bits of a chunk, so the tree always starts from zero. Chunk 0 is the lead
  // word with beat 0 bytes 0 to 27, chunk 1 is beat 0 bytes 28 to 31, folded
  // with the chunk 0 result, followed by beat 1 bytes 0 to 27.
  logic [CRC_WIDTH-1:0] fold_r;
  logic [CRC_WIDTH-1:0] tree_crc;
  logic [PHY_WIDTH-1:0] chunk;

  assign chunk = {i_beat[SPLIT-1:0], i_beat1 ? fold_r : LEAD};

  bl_crc32 #(
    .BYTES(PHY_BYTES)
  ) u_tree (
    .i_crc ('0),
    .i_data(chunk),
    .o_crc (tree_crc)
  );

  always_ff @(posedge i_clk) begin
    if (i_beat0_load) begin
      fold_r <= tree_crc ^ i_beat[PHY_WIDTH-1:SPLIT];
    end
  end

  assign o_crc = ~tree_crc;

endmodule
