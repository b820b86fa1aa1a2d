module bl_rxbuf_lane (
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_from_bottom,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_from_middle,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_from_top,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_rotate,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_bottom,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_middle,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_top,

    output logic [bl_pkg::AXIS_DATA_WIDTH-1:0] o_data
);

  import bl_pkg::*;

  localparam int unsigned WORD_BYTES = AXIS_KEEP_WIDTH;

  logic [AXIS_DATA_WIDTH-1:0] merged;

  // The beat is bytes shift to 7 of the first word followed by bytes 0 to
  // shift-1 of the second. Both keep their own positions in the merged word,
  // and one rotation by shift puts the beat in order. The selects come decoded
  // from flops, because the mapper folds a decoder into the data path badly.
  for (genvar k = 0; k < WORD_BYTES; k++) begin : g_merge
    assign merged[k*8+:8] = (i_bottom[k*8+:8] & {8{i_from_bottom[k]}})
        | (i_middle[k*8+:8] & {8{i_from_middle[k]}}) | (i_top[k*8+:8] & {8{i_from_top[k]}});
  end

  always_comb begin
    o_data = '0;
    for (int r = 0; r < WORD_BYTES; r++) begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        o_data[k*8+:8] = o_data[k*8+:8] | (merged[((k+r)%WORD_BYTES)*8+:8] & {8{i_rotate[r]}});
      end
    end
  end

endmodule
