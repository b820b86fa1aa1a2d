module bl_segbuf_desc_queue (
  input logic i_clk,
  input logic i_rst_n,

  input logic              i_push,
  input bl_pkg::seg_desc_t i_desc,
  input logic              i_pop,

  output logic                                                        o_valid,
  output bl_pkg::seg_desc_t                                           o_head,
  output logic              [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_word,
  output logic              [                                    1:0] o_free,
  output logic              [  $clog2(bl_pkg::SEGBUF_REGION_WORDS):0] o_tail
);

  import bl_pkg::*;

  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned TAIL_WIDTH = WORD_WIDTH + 1;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned WORD_BYTES_LOG = $clog2(WORD_BYTES);

  typedef struct packed {
    seg_desc_t desc;
    logic [WORD_WIDTH-1:0] word;
  } entry_t;

  logic   [                             1:0] count_r;
  logic   [                             1:0] count_nxt;
  logic   [                  TAIL_WIDTH-1:0] tail_r;
  logic   [SEG_LEN_WIDTH-WORD_BYTES_LOG-1:0] push_words;
  entry_t                                    push_entry;
  entry_t                                    head_r;
  entry_t                                    head_nxt;
  entry_t                                    second_r;
  logic                                      head_load;
  logic                                      second_load;
  logic                                      head_clk;
  logic                                      second_clk;

  // the next segment starts after the last word of this one
  assign push_words = i_desc.length[SEG_LEN_WIDTH-1:WORD_BYTES_LOG]
      + (SEG_LEN_WIDTH - WORD_BYTES_LOG)'(|i_desc.length[WORD_BYTES_LOG-1:0]);
  assign push_entry = '{desc: i_desc, word: tail_r[WORD_WIDTH-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else if (i_push) begin
      tail_r <= tail_r + TAIL_WIDTH'(push_words);
    end
  end

  // two entries, the head is always in head_r
  always_comb begin
    head_load   = 1'b0;
    second_load = 1'b0;
    head_nxt    = push_entry;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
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
    second_r <= push_entry;
  end

  assign o_valid = count_r != 2'd0;
  assign o_head  = head_r.desc;
  assign o_word  = head_r.word;
  assign o_free  = 2'd2 - count_r;
  assign o_tail  = tail_r;

`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2)
  else $error("desc_queue: count %0d", count_r);

  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r != 2'd2 || i_pop)
  else $error("desc_queue: push into a full queue");

  a_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("desc_queue: pop of an empty queue");

  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> i_desc.length <= SEG_LEN_WIDTH'(SEG_MAX_BYTES))
  else $error("desc_queue: segment of %0d bytes", i_desc.length);
`endif

endmodule
