module bl_ingress_pack (
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0][7:0] i_data,
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0]      i_keep,
  input  logic [                        2:0]      i_offset,
  output logic [bl_pkg::AXIS_KEEP_WIDTH-1:0][7:0] o_data,
  output logic [bl_pkg::AXIS_KEEP_WIDTH-1:0]      o_valid
);

  import bl_pkg::*;

  localparam int unsigned BYTES = AXIS_KEEP_WIDTH;
  localparam int unsigned STAGES = $clog2(BYTES);

  // destination of each kept byte: the offset plus the kept bytes below it
  logic [BYTES-1:0][STAGES-1:0] target;

  always_comb begin
    logic [STAGES-1:0] position;
    position = i_offset;
    for (int i = 0; i < BYTES; i++) begin
      target[i] = position;
      position  = position + STAGES'(i_keep[i]);
    end
  end

  // inverse butterfly: stage s exchanges bytes whose positions differ in bit
  // s only, and sets that bit of each kept byte's position to the bit of its
  // destination. Later stages keep the bit, so the routing is forced, and for
  // packed and rotated destinations no two bytes ever want one position.
  logic [STAGES:0][BYTES-1:0][7:0] stage_data;
  logic [STAGES:0][BYTES-1:0] stage_valid;
  logic [STAGES-1:0][BYTES-1:0][STAGES-1:0] stage_target;

  assign stage_data[0]   = i_data;
  assign stage_valid[0]  = i_keep;
  assign stage_target[0] = target;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    for (genvar q = 0; q < BYTES; q++) begin : g_byte
      localparam int unsigned PARTNER = q ^ (1 << s);
      localparam logic HALF = 1'((q >> s) & 1);

      logic take;

      assign take = stage_valid[s][PARTNER] && stage_target[s][PARTNER][s] == HALF;
      assign stage_data[s+1][q] = take ? stage_data[s][PARTNER] : stage_data[s][q];
      assign stage_valid[s+1][q] = take || (stage_valid[s][q] && stage_target[s][q][s] == HALF);

      if (s + 1 < STAGES) begin : g_tag
        assign stage_target[s+1][q] = take ? stage_target[s][PARTNER] : stage_target[s][q];
      end
    end
  end

  assign o_data  = stage_data[STAGES];
  assign o_valid = stage_valid[STAGES];

endmodule
