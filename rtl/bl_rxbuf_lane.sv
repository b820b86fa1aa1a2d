module bl_rxbuf_lane (
    input logic                               i_high,
    input logic [                        2:0] i_shift,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_bottom,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_middle,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_top,

    output logic [bl_pkg::AXIS_DATA_WIDTH-1:0] o_data
);

  import bl_pkg::*;

  localparam int unsigned WORD_BYTES = AXIS_DATA_WIDTH / 8;

  logic [AXIS_DATA_WIDTH-1:0] merged;

  // The beat is bytes shift to 7 of the first word followed by bytes 0 to
  // shift-1 of the second. Both sit at their own positions in the merged word,
  // so one rotation by shift puts the beat in order.
  always_comb begin
    for (int k = 0; k < WORD_BYTES; k++) begin
      if (3'(k) >= i_shift) begin
        merged[k*8+:8] = i_high ? i_middle[k*8+:8] : i_bottom[k*8+:8];
      end else begin
        merged[k*8+:8] = i_high ? i_top[k*8+:8] : i_middle[k*8+:8];
      end
    end
  end

  // rotate right by shift bytes, one stage per shift bit
  always_comb begin
    logic [AXIS_DATA_WIDTH-1:0] by_one;
    logic [AXIS_DATA_WIDTH-1:0] by_two;
    by_one = i_shift[0] ? {merged[7:0], merged[AXIS_DATA_WIDTH-1:8]} : merged;
    by_two = i_shift[1] ? {by_one[15:0], by_one[AXIS_DATA_WIDTH-1:16]} : by_one;
    o_data = i_shift[2] ? {by_two[31:0], by_two[AXIS_DATA_WIDTH-1:32]} : by_two;
  end

endmodule
