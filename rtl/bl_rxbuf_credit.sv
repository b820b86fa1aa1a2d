module bl_rxbuf_credit #(
    parameter  int unsigned NUM_CLASSES = 2 * bl_pkg::NUM_CHANNELS,
    localparam int unsigned CLASS_WIDTH = $clog2(NUM_CLASSES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                   i_event,
    input logic [CLASS_WIDTH-1:0] i_class,

    output bl_pkg::credit_count_t [NUM_CLASSES-1:0] o_credit
);

  import bl_pkg::*;

  // the counters take at most one event per cycle, so they share one incrementer
  logic                                  event_r;
  logic          [CLASS_WIDTH-1:0]       class_r;
  credit_count_t                         sum;
  logic          [NUM_CLASSES-1:0]       count_en;
  logic          [NUM_CLASSES-1:0]       count_clk;
  credit_count_t [NUM_CLASSES-1:0]       counts;

  always_ff @(posedge i_clk) begin
    class_r <= i_class;
    if (!i_rst_n) begin
      event_r <= 1'b0;
    end else begin
      event_r <= i_event && !i_flush;
    end
  end

  assign sum = (i_flush || !i_rst_n) ? '0 : counts[class_r] + 1'b1;

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_count
    assign count_en[k] = !i_rst_n || i_flush || (event_r && 32'(class_r) == k);

    bl_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (count_en[k]),
        .i_test_en(1'b0),
        .o_gclk   (count_clk[k])
    );

    credit_count_t count_r;

    always_ff @(posedge count_clk[k]) begin
      count_r <= sum;
    end

    assign counts[k] = count_r;
  end

  assign o_credit = counts;

`ifndef SYNTHESIS
  a_class_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |-> 32'(i_class) < NUM_CLASSES);
`endif

endmodule
