module bl_rxbuf_lane #(
    localparam int unsigned NUM_BANKS = bl_pkg::RXBUF_DATA_BANKS
) (
    input logic i_clk,

    input logic                                                            i_active,
    input logic [              NUM_BANKS-1:0]                              i_second_bank,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0]                              i_from_fresh,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0]                              i_from_carry,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0]                              i_from_second,
    input logic [                        5:0]                              i_stage,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0]                              i_fresh_data,
    input logic [              NUM_BANKS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] i_bank_data,

    output logic [bl_pkg::AXIS_DATA_WIDTH-1:0] o_data
);

  import bl_pkg::*;

  localparam int unsigned WORD_BYTES = AXIS_KEEP_WIDTH;

  logic [AXIS_DATA_WIDTH-1:0] second;
  logic [AXIS_DATA_WIDTH-1:0] merged;
  logic [AXIS_DATA_WIDTH-1:0] by_one;
  logic [AXIS_DATA_WIDTH-1:0] by_two;
  logic [AXIS_DATA_WIDTH-1:0] carry_r;
  logic                       carry_clk;

  // All selects come decoded from flops, because the mapper folds a decoder
  // into the 64-bit data path at about twice the cell count.
  always_comb begin
    second = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      second = second | (i_bank_data[b] & {AXIS_DATA_WIDTH{i_second_bank[b]}});
    end
  end

  // The beat is bytes shift to 7 of its first word followed by bytes 0 to
  // shift-1 of its second. Both keep their own positions in the merged word,
  // and one rotation by shift puts the beat in order. The first word is the
  // fresh word on a lane's first beat of a segment, and the kept second word
  // of the previous beat after that.
  for (genvar k = 0; k < WORD_BYTES; k++) begin : g_merge
    assign merged[k*8+:8] = (i_fresh_data[k*8+:8] & {8{i_from_fresh[k]}})
        | (carry_r[k*8+:8] & {8{i_from_carry[k]}}) | (second[k*8+:8] & {8{i_from_second[k]}});
  end

  // rotate right by shift bytes; each stage takes both select polarities,
  // the unrotated one first
  assign by_one = (merged & {AXIS_DATA_WIDTH{i_stage[0]}})
      | ({merged[7:0], merged[AXIS_DATA_WIDTH-1:8]} & {AXIS_DATA_WIDTH{i_stage[1]}});
  assign by_two = (by_one & {AXIS_DATA_WIDTH{i_stage[2]}})
      | ({by_one[15:0], by_one[AXIS_DATA_WIDTH-1:16]} & {AXIS_DATA_WIDTH{i_stage[3]}});
  assign o_data = (by_two & {AXIS_DATA_WIDTH{i_stage[4]}})
      | ({by_two[31:0], by_two[AXIS_DATA_WIDTH-1:32]} & {AXIS_DATA_WIDTH{i_stage[5]}});

  // the second word of this beat is the first word of the next one
  bl_clock_gate u_carry_gate (
      .i_clk    (i_clk),
      .i_en     (i_active),
      .i_test_en(1'b0),
      .o_gclk   (carry_clk)
  );

  always_ff @(posedge carry_clk) begin
    carry_r <= second;
  end

endmodule
