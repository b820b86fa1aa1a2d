module bl_ingress_pack (
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0][7:0] i_data,
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0]      i_keep,
  input  logic [                        2:0]      i_offset,
  output logic [bl_pkg::AXIS_KEEP_WIDTH-1:0][7:0] o_data
);

  import bl_pkg::*;

  localparam int unsigned BYTES = AXIS_KEEP_WIDTH;
  localparam int unsigned POSITION_WIDTH = $clog2(BYTES);

  // destination of each byte: the offset plus the kept bytes below it
  logic [BYTES-1:0][POSITION_WIDTH-1:0] target;

  always_comb begin
    logic [POSITION_WIDTH-1:0] position;
    position = i_offset;
    for (int i = 0; i < BYTES; i++) begin
      target[i] = position;
      position  = position + POSITION_WIDTH'(i_keep[i]);
    end
  end

  // each output is an and-or over the input bytes with at most one select
  // set, and zero where no kept byte lands
  always_comb begin
    for (int p = 0; p < BYTES; p++) begin
      o_data[p] = '0;
      for (int i = 0; i < BYTES; i++) begin
        o_data[p] = o_data[p] | ({8{i_keep[i] && target[i] == POSITION_WIDTH'(p)}} & i_data[i]);
      end
    end
  end

endmodule
