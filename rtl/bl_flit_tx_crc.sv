module bl_flit_tx_crc #(
  localparam int unsigned BEAT1_BYTES = bl_pkg::PHY_BYTES - bl_pkg::FLIT_CRC_BYTES
) (
  input  logic                         i_clk,
  input  logic                         i_beat0_load,
  input  logic [bl_pkg::PHY_WIDTH-1:0] i_beat0,
  input  logic [    BEAT1_BYTES*8-1:0] i_beat1,
  output logic [                 31:0] o_crc
);

  import bl_pkg::*;

  logic [31:0] beat0_crc;
  logic [31:0] beat0_crc_r;
  logic [31:0] beat1_crc;

  // beat 0 runs in the cycle before it is on the port, beat 1 in the next
  bl_crc32 #(
    .BYTES(PHY_BYTES)
  ) u_beat0 (
    .i_crc (32'hFFFF_FFFF),
    .i_data(i_beat0),
    .o_crc (beat0_crc)
  );

  always_ff @(posedge i_clk) begin
    if (i_beat0_load) begin
      beat0_crc_r <= beat0_crc;
    end
  end

  bl_crc32 #(
    .BYTES(BEAT1_BYTES)
  ) u_beat1 (
    .i_crc (beat0_crc_r),
    .i_data(i_beat1),
    .o_crc (beat1_crc)
  );

  assign o_crc = ~beat1_crc;

endmodule
