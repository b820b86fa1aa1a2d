module bl_segbuf_desc_queue (
  input logic i_clk,
  input logic i_rst_n,

  input logic              i_push,
  input bl_pkg::seg_desc_t i_desc,
  input logic              i_done,
  input logic              i_pop,

  output logic                                                        o_valid,
  output bl_pkg::seg_desc_t                                           o_head,
  output logic              [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_word,
  output logic              [                                    1:0] o_free
);

  import bl_pkg::*;

  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned WORD_BYTES_LOG = 3;
  localparam int unsigned COUNT_WIDTH = $clog2(SEGBUF_DESC_DEPTH + 1);

  logic      [COUNT_WIDTH-1:0] count_r;
  logic      [COUNT_WIDTH-1:0] count_nxt;
  logic      [COUNT_WIDTH-1:0] shown_r;
  logic      [ WORD_WIDTH-1:0] start_r;
  logic      [ WORD_WIDTH-1:0] head_words;
  seg_desc_t                   head_r;
  seg_desc_t                   head_nxt;
  seg_desc_t                   second_r;
  logic                        head_load;
  logic                        second_load;
  logic                        head_clk;
  logic                        second_clk;

  // two entries, the head is always in head_r
  always_comb begin
    head_load   = 1'b0;
    second_load = 1'b0;
    head_nxt    = i_desc;
    count_nxt   = count_r;
    unique case (count_r)
      2'd0: begin
        head_load = i_push;
        count_nxt = i_push ? 2'd1 : 2'd0;
      end
      2'd1: begin
        head_load   = i_push && i_pop;
        second_load = i_push && !i_pop;
        count_nxt   = 2'd1 + 2'(i_push) - 2'(i_pop);
      end
      default: begin
        head_load   = i_pop;
        second_load = i_push && i_pop;
        head_nxt    = second_r;
        count_nxt   = i_pop && !i_push ? 2'd1 : 2'd2;
      end
    endcase
  end

  // the head's first word follows the last word of the popped segment, so the
  // start word is kept once per channel rather than in every entry
  assign head_words = WORD_WIDTH'(head_r.length[SEG_LEN_WIDTH-1:WORD_BYTES_LOG])
      + WORD_WIDTH'(|head_r.length[WORD_BYTES_LOG-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      shown_r <= '0;
      start_r <= '0;
    end else begin
      count_r <= count_nxt;
      shown_r <= shown_r + COUNT_WIDTH'(i_done) - COUNT_WIDTH'(i_pop);
      if (i_pop) begin
        start_r <= start_r + head_words;
      end
    end
  end

  // clock-gated entries
  bl_clock_gate u_head_gate (
    .i_clk    (i_clk),
    .i_en     (head_load),
    .i_test_en(1'b0),
    .o_gclk   (head_clk)
  );

  bl_clock_gate u_second_gate (
    .i_clk    (i_clk),
    .i_en     (second_load),
    .i_test_en(1'b0),
    .o_gclk   (second_clk)
  );

  always_ff @(posedge head_clk) begin
    head_r <= head_nxt;
  end

  always_ff @(posedge second_clk) begin
    second_r <= i_desc;
  end

  // a descriptor is shown once ingress reports its last word written
  assign o_valid = shown_r != '0;
  assign o_head  = head_r;
  assign o_word  = start_r;
  assign o_free  = 2'd2 - count_r;

`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2)
  else $error("desc_queue: count %0d", count_r);

  a_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shown_r <= count_r)
  else $error("desc_queue: %0d shown of %0d entries", shown_r, count_r);

  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r != 2'd2 || i_pop)
  else $error("desc_queue: push into a full queue");

  a_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("desc_queue: pop of a descriptor that is not shown");

  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> i_desc.length <= SEG_LEN_WIDTH'(SEG_MAX_BYTES))
  else $error("desc_queue: segment of %0d bytes", i_desc.length);
`endif

endmodule
