module bl_segbuf #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                     i_wr_req,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::SEGBUF_BANKS-1:0]           i_wr_banks,
  output logic [NUM_CHANNELS-1:0]                                     o_wr_grant,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::INGRESS_LANES)-1:0]  o_wr_lane,

  input  logic [bl_pkg::SEGBUF_BANKS-1:0]                             i_bank_wr_en,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][$clog2(bl_pkg::SEGBUF_BANK_DEPTH)-1:0] i_bank_wr_addr,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][63:0]                       i_bank_wr_data,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][7:0]                        i_bank_wr_mask,

  input  logic [NUM_CHANNELS-1:0]                                     i_desc_push,
  input  bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                        i_desc,
  output logic [NUM_CHANNELS-1:0][1:0]                                o_desc_free,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] o_region_head,

  output logic [NUM_CHANNELS-1:0]                                     o_desc_valid,
  output bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                        o_desc_head,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_desc_word,
  input  logic [NUM_CHANNELS-1:0]                                     i_desc_pop,

  input  logic                                                        i_rd_push,
  input  logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                     i_rd_push_channel,
  input  logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]              i_rd_push_word,
  input  logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            i_rd_push_len,
  input  logic                                                        i_rd_push_discard,
  input  logic [bl_pkg::RD_TAG_WIDTH-1:0]                             i_rd_push_tag,
  output logic                                                        o_rd_push_ready,
  output logic                                                        o_rd_idle,
  output logic [bl_pkg::SEGBUF_BANKS-1:0]                             o_rd_valid,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][63:0]                       o_rd_data,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0]   o_rd_tag,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][2:0]                        o_rd_word,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][3:0]                        o_rd_bytes
);

  import bl_pkg::*;

  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned HEAD_WIDTH = WORD_WIDTH + 1;
  localparam int unsigned ROW_WIDTH = $clog2(SEGBUF_BANK_DEPTH);
  localparam int unsigned BANK_WIDTH = $clog2(SEGBUF_BANKS);
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned WORD_BYTES = WORD_BITS / 8;

  logic [NUM_CHANNELS-1:0][HEAD_WIDTH-1:0] desc_tail;
  logic [SEGBUF_BANKS-1:0]                 bank_rd_en;
  logic [SEGBUF_BANKS-1:0][ ROW_WIDTH-1:0] bank_rd_addr;
  logic [SEGBUF_BANKS-1:0][ WORD_BITS-1:0] bank_wr_bits;

  // write allocator
  bl_segbuf_wr_alloc #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_wr_alloc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (i_wr_req),
    .i_banks(i_wr_banks),
    .o_grant(o_wr_grant),
    .o_lane (o_wr_lane)
  );

  // descriptor queues
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_desc
    bl_segbuf_desc_queue u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_desc_push[c]),
      .i_desc (i_desc[c]),
      .i_pop  (i_desc_pop[c]),
      .o_valid(o_desc_valid[c]),
      .o_head (o_desc_head[c]),
      .o_word (o_desc_word[c]),
      .o_free (o_desc_free[c]),
      .o_tail (desc_tail[c])
    );
  end

  // read window and allocator
  bl_segbuf_rd_alloc #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rd_alloc (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_push        (i_rd_push),
    .i_push_channel(i_rd_push_channel),
    .i_push_word   (i_rd_push_word),
    .i_push_len    (i_rd_push_len),
    .i_push_discard(i_rd_push_discard),
    .i_push_tag    (i_rd_push_tag),
    .o_push_ready  (o_rd_push_ready),
    .o_idle        (o_rd_idle),
    .o_bank_rd_en  (bank_rd_en),
    .o_bank_rd_addr(bank_rd_addr),
    .o_rd_valid    (o_rd_valid),
    .o_rd_tag      (o_rd_tag),
    .o_rd_word     (o_rd_word),
    .o_rd_bytes    (o_rd_bytes),
    .o_region_head (o_region_head)
  );

  // banks
  for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_bank
    for (genvar i = 0; i < WORD_BYTES; i++) begin : g_mask
      assign bank_wr_bits[b][i*8+:8] = {8{i_bank_wr_mask[b][i]}};
    end

    bl_ram_1r1w #(
      .DEPTH(SEGBUF_BANK_DEPTH),
      .WIDTH(WORD_BITS)
    ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (bank_rd_en[b]),
      .i_rd_addr(bank_rd_addr[b]),
      .o_rd_data(o_rd_data[b]),
      .i_wr_en  (i_bank_wr_en[b]),
      .i_wr_addr(i_bank_wr_addr[b]),
      .i_wr_data(i_bank_wr_data[b]),
      .i_wr_mask(bank_wr_bits[b])
    );
  end

`ifndef SYNTHESIS
  // a word is in use from region_head up to the tail of the closed segments.
  // reads stay inside that range and writes outside it, which keeps a read
  // and a write off one row in every cycle
  function automatic logic word_in_use(input int unsigned bank_index,
                                       input logic [ROW_WIDTH-1:0] row);
    int unsigned                  channel;
    logic        [WORD_WIDTH-1:0] word;
    logic        [HEAD_WIDTH-1:0] used;
    logic        [WORD_WIDTH-1:0] offset;

    channel = 32'(row[ROW_WIDTH-1:WORD_WIDTH-BANK_WIDTH]);
    word    = {row[WORD_WIDTH-BANK_WIDTH-1:0], BANK_WIDTH'(bank_index - channel)};
    if (channel >= NUM_CHANNELS) begin
      return 1'b0;
    end
    used   = desc_tail[channel] - o_region_head[channel];
    offset = word - o_region_head[channel][WORD_WIDTH-1:0];
    return used[WORD_WIDTH] || HEAD_WIDTH'(offset) < used;
  endfunction

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_checks
    a_region_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      HEAD_WIDTH'(desc_tail[c] - o_region_head[c]) <= HEAD_WIDTH'(SEGBUF_REGION_WORDS))
    else $error("segbuf: channel %0d region overfilled", c);
  end

  for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_bank_checks
    a_read_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_rd_en[b] |-> word_in_use(
      b, bank_rd_addr[b]
    ))
    else $error("segbuf: bank %0d reads row %0d outside a closed segment", b, bank_rd_addr[b]);

    a_write_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_wr_en[b] |-> !word_in_use(
      b, i_bank_wr_addr[b]
    ))
    else $error("segbuf: bank %0d writes row %0d of a closed segment", b, i_bank_wr_addr[b]);

    a_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bank_rd_en[b] && i_bank_wr_en[b] && bank_rd_addr[b] == i_bank_wr_addr[b]))
    else $error("segbuf: bank %0d read and write of row %0d", b, bank_rd_addr[b]);
  end

  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_desc_pop))
  else $error("segbuf: descriptor pops on several channels");
`endif

endmodule
