module bl_tunnel_field #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET = '0,
    localparam int unsigned BYTES = (WIDTH + 7) / 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_write,
    input  logic [BYTES-1:0] i_strb,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_value
);

  // one clock gate per byte lane, so a strobed write needs no hold multiplexer
  for (genvar b = 0; b < BYTES; b++) begin : g_byte
    localparam int unsigned LO = 8 * b;
    localparam int unsigned HI = (8 * b + 7 < WIDTH) ? 8 * b + 7 : WIDTH - 1;

    logic enable;
    logic gclk;
    logic [HI:LO] value_r;

    assign enable = !i_rst_n || (i_write && i_strb[b]);

    bl_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (enable),
        .i_test_en(1'b0),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      value_r <= i_rst_n ? i_data[HI:LO] : RESET[HI:LO];
    end

    assign o_value[HI:LO] = value_r;
  end

endmodule
