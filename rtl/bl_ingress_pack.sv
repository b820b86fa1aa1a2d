module bl_ingress_pack (
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0][7:0] i_data,
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0]      i_keep,
  input  logic [                           2:0] i_offset,
  output logic [bl_pkg::AXIS_KEEP_WIDTH-1:0][7:0] o_data
);

  import bl_pkg::*;

  localparam int unsigned BYTES = AXIS_KEEP_WIDTH;
  localparam int unsigned STAGES = $clog2(BYTES);

  // null bytes below each byte
  logic [BYTES-1:0][STAGES-1:0] nulls_below;

  always_comb begin
    logic [STAGES-1:0] count;
    count = '0;
    for (int i = 0; i < BYTES; i++) begin
      nulls_below[i] = count;
      count = count + STAGES'(!i_keep[i]);
    end
  end

  // compress: stage s moves a byte down by 2^s when bit s of its distance is
  // set. Distances rise with the byte index, so two bytes never meet.
  logic [STAGES:0][BYTES-1:0][7:0] packed_data;
  logic [STAGES-1:0][BYTES-1:0] packed_valid;
  logic [STAGES-1:0][BYTES-1:0][STAGES-1:0] packed_shift;

  assign packed_data[0]  = i_data;
  assign packed_valid[0] = i_keep;
  assign packed_shift[0] = nulls_below;

  for (genvar s = 0; s < STAGES; s++) begin : g_compress
    for (genvar p = 0; p < BYTES; p++) begin : g_byte
      if (p + (1 << s) < BYTES) begin : g_upper
        logic move_in;

        assign move_in = packed_valid[s][p+(1<<s)] && packed_shift[s][p+(1<<s)][s];
        assign packed_data[s+1][p] = move_in ? packed_data[s][p+(1<<s)] : packed_data[s][p];
        if (s + 1 < STAGES) begin : g_tag
          assign packed_shift[s+1][p] = move_in ? packed_shift[s][p+(1<<s)] : packed_shift[s][p];
          assign packed_valid[s+1][p] = move_in || (packed_valid[s][p] && !packed_shift[s][p][s]);
        end
      end else begin : g_top
        assign packed_data[s+1][p] = packed_data[s][p];
        if (s + 1 < STAGES) begin : g_tag
          assign packed_shift[s+1][p] = packed_shift[s][p];
          assign packed_valid[s+1][p] = packed_valid[s][p] && !packed_shift[s][p][s];
        end
      end
    end
  end

  // rotate up by the fill offset
  logic [STAGES:0][BYTES-1:0][7:0] rotated;

  assign rotated[0] = packed_data[STAGES];

  for (genvar s = 0; s < STAGES; s++) begin : g_rotate
    for (genvar p = 0; p < BYTES; p++) begin : g_byte
      assign rotated[s+1][p] = i_offset[s] ? rotated[s][(p+BYTES-(1<<s))%BYTES] : rotated[s][p];
    end
  end

  assign o_data = rotated[STAGES];

endmodule
