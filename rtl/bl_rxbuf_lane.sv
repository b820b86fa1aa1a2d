module bl_rxbuf_lane #(
    localparam int unsigned NUM_BANKS = bl_pkg::RXBUF_DATA_BANKS
) (
    input logic i_clk,

    input logic                                                i_active,
    input logic                                                i_first_carry,
    input logic [                             NUM_BANKS-1:0]   i_first_bank,
    input logic [                             NUM_BANKS-1:0]   i_second_bank,
    input logic [               bl_pkg::AXIS_KEEP_WIDTH-1:0]   i_from_first,
    input logic [               bl_pkg::AXIS_KEEP_WIDTH-1:0]   i_rotate,
    input logic [NUM_BANKS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0]   i_bank_data,

    output logic [bl_pkg::AXIS_DATA_WIDTH-1:0] o_data
);

  import bl_pkg::*;

  localparam int unsigned WORD_BYTES = AXIS_KEEP_WIDTH;

  logic [AXIS_DATA_WIDTH-1:0] first;
  logic [AXIS_DATA_WIDTH-1:0] second;
  logic [AXIS_DATA_WIDTH-1:0] merged;
  logic [AXIS_DATA_WIDTH-1:0] carry_r;
  logic                       carry_clk;

  // The selects come decoded from flops, because the mapper folds a decoder
  // into the 64-bit data path at about twice the cell count.
  always_comb begin
    first  = carry_r & {AXIS_DATA_WIDTH{i_first_carry}};
    second = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      first  = first | (i_bank_data[b] & {AXIS_DATA_WIDTH{i_first_bank[b]}});
      second = second | (i_bank_data[b] & {AXIS_DATA_WIDTH{i_second_bank[b]}});
    end
  end

  // The beat is bytes shift to 7 of the first word followed by bytes 0 to
  // shift-1 of the second. Both keep their own positions in the merged word,
  // and one rotation by shift puts the beat in order.
  for (genvar k = 0; k < WORD_BYTES; k++) begin : g_merge
    assign merged[k*8+:8] = i_from_first[k] ? first[k*8+:8] : second[k*8+:8];
  end

  always_comb begin
    o_data = '0;
    for (int r = 0; r < WORD_BYTES; r++) begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        o_data[k*8+:8] = o_data[k*8+:8] | (merged[((k+r)%WORD_BYTES)*8+:8] & {8{i_rotate[r]}});
      end
    end
  end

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
