module bl_rxbuf_credit #(
    parameter int unsigned NUM_CLASSES = bl_pkg::CC_TUNNEL_REQ
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic [NUM_CLASSES-1:0] i_event,

    output bl_pkg::credit_count_t [NUM_CLASSES-1:0] o_credit
);

  import bl_pkg::*;

  // The counters take at most one event per cycle, so they share one
  // incrementer. The event comes one-hot and selects and gates the counter
  // directly.
  credit_count_t                   current;
  credit_count_t                   sum;
  credit_count_t [NUM_CLASSES-1:0] counts;

  always_comb begin
    current = '0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      current = current | (counts[k] & {CREDIT_COUNT_WIDTH{i_event[k]}});
    end
  end

  assign sum = (i_flush || !i_rst_n) ? '0 : current + 1'b1;

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_count
    credit_count_t count_r;
    logic count_clk;

    bl_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (!i_rst_n || i_flush || i_event[k]),
        .i_test_en(1'b0),
        .o_gclk   (count_clk)
    );

    // reset and flush load zero through the gate
    always_ff @(posedge count_clk) begin
      count_r <= sum;
    end

    assign counts[k] = count_r;
  end

  assign o_credit = counts;

`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_event));
`endif

endmodule
