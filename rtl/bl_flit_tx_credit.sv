module bl_flit_tx_credit (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  input bl_pkg::credit_vec_t i_local_credit,
  input logic                i_sent_one,
  input logic                i_sent_all,

  output logic [bl_pkg::CREDIT_CLASS_WIDTH-1:0] o_class,
  output logic [bl_pkg::CREDIT_COUNT_WIDTH-1:0] o_count,
  output logic                                  o_news
);

  import bl_pkg::*;

  localparam int unsigned CLASSES = NUM_CREDIT_CLASSES;
  localparam int unsigned STEP_WIDTH = 3;
  localparam logic [CREDIT_CLASS_WIDTH-1:0] LAST_CLASS = CREDIT_CLASS_WIDTH'(CLASSES - 1);

  // A count moves by less than 2^STEP_WIDTH per cycle, so its low bits show
  // every change. A changed class stays dirty until a header or a full vector
  // carries it.
  logic [CLASSES-1:0][STEP_WIDTH-1:0] low_r;
  logic [CLASSES-1:0] dirty_r;
  logic [CLASSES-1:0] dirty_nxt;
  logic [CLASSES-1:0] sent_map;
  logic [CREDIT_CLASS_WIDTH-1:0] class_r;
  logic [CREDIT_CLASS_WIDTH-1:0] class_nxt;

  always_comb begin
    sent_map = '0;
    if (i_sent_all) begin
      sent_map = '1;
    end else if (i_sent_one) begin
      sent_map[class_r] = 1'b1;
    end
    for (int c = 0; c < CLASSES; c++) begin
      dirty_nxt[c] = !sent_map[c] && (dirty_r[c] || i_local_credit[c][STEP_WIDTH-1:0] != low_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      dirty_r <= '0;
    end else begin
      dirty_r <= dirty_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (!i_rst_n) begin
        low_r[c] <= '0;
      end else begin
        low_r[c] <= i_local_credit[c][STEP_WIDTH-1:0];
      end
    end
  end

  // next dirty class after the one now offered, else the next class in order
  always_comb begin
    logic [CLASSES-1:0] above;
    logic found_above;
    logic found_any;
    logic [CREDIT_CLASS_WIDTH-1:0] first_above;
    logic [CREDIT_CLASS_WIDTH-1:0] first_any;

    for (int c = 0; c < CLASSES; c++) begin
      above[c] = dirty_r[c] && CREDIT_CLASS_WIDTH'(c) > class_r;
    end
    found_above = 1'b0;
    found_any   = 1'b0;
    first_above = '0;
    first_any   = '0;
    for (int c = CLASSES - 1; c >= 0; c--) begin
      if (above[c]) begin
        found_above = 1'b1;
        first_above = CREDIT_CLASS_WIDTH'(c);
      end
      if (dirty_r[c]) begin
        found_any = 1'b1;
        first_any = CREDIT_CLASS_WIDTH'(c);
      end
    end
    if (found_above) begin
      class_nxt = first_above;
    end else if (found_any) begin
      class_nxt = first_any;
    end else begin
      class_nxt = (class_r == LAST_CLASS) ? '0 : class_r + 1'b1;
    end
  end

  // the offered class moves on only when a flit has carried it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      class_r <= '0;
    end else if (i_sent_one || i_sent_all || !dirty_r[class_r]) begin
      class_r <= class_nxt;
    end
  end

  assign o_class = class_r;
  assign o_count = i_local_credit[class_r];
  assign o_news  = dirty_r != '0;

`ifndef SYNTHESIS
  credit_vec_t credit_prev_r;
  logic flush_r;

  // the previous counts are the reset values in the cycle after a reset,
  // however short, as low_r is
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_prev_r <= '0;
    end else begin
      credit_prev_r <= i_local_credit;
    end
    flush_r <= i_flush;
  end

  class_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) class_r <= LAST_CLASS);
  for (genvar c = 0; c < CLASSES; c++) begin : g_class_check
    credit_step_small :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || flush_r)
        CREDIT_COUNT_WIDTH'(i_local_credit[c] - credit_prev_r[c]) < CREDIT_COUNT_WIDTH'(1 << STEP_WIDTH));
  end
`endif

endmodule
