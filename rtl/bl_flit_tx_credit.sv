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
  localparam logic [CREDIT_CLASS_WIDTH-1:0] LAST_CLASS = CREDIT_CLASS_WIDTH'(CLASSES - 1);

  credit_vec_t sent_r;
  logic [CLASSES-1:0] changed_r;
  logic [CREDIT_CLASS_WIDTH-1:0] class_r;
  logic [CREDIT_CLASS_WIDTH-1:0] class_nxt;
  logic [CREDIT_CLASS_WIDTH-1:0] last_r;

  // counts last put on the wire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sent_r <= '0;
      changed_r <= '0;
      last_r <= LAST_CLASS;
    end else begin
      if (i_sent_all) begin
        sent_r <= i_local_credit;
      end else if (i_sent_one) begin
        sent_r[class_r] <= i_local_credit[class_r];
      end
      for (int c = 0; c < CLASSES; c++) begin
        changed_r[c] <= i_local_credit[c] != sent_r[c];
      end
      if (i_sent_one || i_sent_all) begin
        last_r <= class_r;
      end
    end
  end

  // next changed class after the last one sent, else round-robin
  always_comb begin
    logic found_above;
    logic found_any;
    logic [CREDIT_CLASS_WIDTH-1:0] first_above;
    logic [CREDIT_CLASS_WIDTH-1:0] first_any;
    found_above = 1'b0;
    found_any   = 1'b0;
    first_above = '0;
    first_any   = '0;
    for (int c = CLASSES - 1; c >= 0; c--) begin
      if (changed_r[c] && CREDIT_CLASS_WIDTH'(c) != last_r) begin
        found_any = 1'b1;
        first_any = CREDIT_CLASS_WIDTH'(c);
        if (CREDIT_CLASS_WIDTH'(c) > last_r) begin
          found_above = 1'b1;
          first_above = CREDIT_CLASS_WIDTH'(c);
        end
      end
    end
    if (found_above) begin
      class_nxt = first_above;
    end else if (found_any) begin
      class_nxt = first_any;
    end else begin
      class_nxt = (last_r == LAST_CLASS) ? '0 : last_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      class_r <= '0;
    end else begin
      class_r <= class_nxt;
    end
  end

  assign o_class = class_r;
  assign o_count = i_local_credit[class_r];
  assign o_news  = changed_r != '0;

`ifndef SYNTHESIS
  class_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      class_r <= LAST_CLASS && last_r <= LAST_CLASS);
`endif

endmodule
