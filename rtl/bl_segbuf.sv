module bl_segbuf #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                          i_wr_req,
  input  logic [NUM_CHANNELS-1:0]                                          i_wr_urgent,
  input  logic [NUM_CHANNELS-1:0]                                          i_wr_early,
  input  logic [NUM_CHANNELS-1:0]                                          i_wr_commit,
  input  logic [NUM_CHANNELS-1:0][               bl_pkg::SEGBUF_BANKS-1:0] i_wr_bank,
  input  logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_wr_word,
  output logic [NUM_CHANNELS-1:0]                                          o_wr_grant,

  input  logic [NUM_CHANNELS-1:0][bl_pkg::INGRESS_SLOTS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] i_slot_data,

  input  logic              [NUM_CHANNELS-1:0]                                        i_desc_push,
  input  bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                                        i_desc,
  input  logic              [NUM_CHANNELS-1:0]                                        i_desc_done,
  output logic              [NUM_CHANNELS-1:0][                                  1:0] o_desc_free,
  output logic              [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] o_region_head,

  output logic [NUM_CHANNELS-1:0] o_desc_valid,
  output bl_pkg::seg_desc_t [NUM_CHANNELS-1:0] o_desc_head,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_desc_word,
  input logic [NUM_CHANNELS-1:0] i_desc_pop,

  input logic i_rd_push,
  input logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0] i_rd_push_channel,
  input logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_rd_push_word,
  input logic [bl_pkg::SEG_LEN_WIDTH-1:0] i_rd_push_len,
  input logic i_rd_push_discard,
  input logic [bl_pkg::RD_TAG_WIDTH-1:0] i_rd_push_tag,
  output logic o_rd_push_ready,
  output logic o_rd_idle,
  output logic [bl_pkg::SEGBUF_BANKS-1:0] o_rd_valid,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][63:0] o_rd_data,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0] o_rd_tag,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][2:0] o_rd_word,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][3:0] o_rd_bytes
);

  import bl_pkg::*;

  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned HEAD_WIDTH = WORD_WIDTH + 1;
  localparam int unsigned ROW_WIDTH = $clog2(SEGBUF_BANK_DEPTH);
  localparam int unsigned BANK_WIDTH = $clog2(SEGBUF_BANKS);
  localparam int unsigned CHANNEL_WIDTH = ROW_WIDTH - (WORD_WIDTH - BANK_WIDTH);
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned WORD_BYTES = WORD_BITS / 8;
  localparam int unsigned BYTE_WIDTH = $clog2(WORD_BYTES);

  logic [SEGBUF_BANKS-1:0]                   bank_rd_en;
  logic [SEGBUF_BANKS-1:0][   ROW_WIDTH-1:0] bank_rd_addr;
  logic [SEGBUF_BANKS-1:0]                   bank_wr_en;
  logic [SEGBUF_BANKS-1:0][   ROW_WIDTH-1:0] bank_wr_addr;
  logic [SEGBUF_BANKS-1:0][   WORD_BITS-1:0] bank_wr_data;

  // write arbiters, one per bank
  logic [SEGBUF_BANKS-1:0][NUM_CHANNELS-1:0] bank_req;
  logic [SEGBUF_BANKS-1:0][NUM_CHANNELS-1:0] bank_waiting;
  logic [SEGBUF_BANKS-1:0][NUM_CHANNELS-1:0] bank_grant;
  logic [SEGBUF_BANKS-1:0][NUM_CHANNELS-1:0] select_r;
  logic [SEGBUF_BANKS-1:0][   ROW_WIDTH-1:0] addr_nxt;

  always_comb begin
    for (int b = 0; b < SEGBUF_BANKS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bank_req[b][c]     = i_wr_req[c] && i_wr_bank[c][b];
        bank_waiting[b][c] = !i_wr_early[c] && i_wr_bank[c][b];
      end
    end
  end

  for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_arb
    bl_segbuf_wr_arb #(
      .PORTS(NUM_CHANNELS)
    ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (bank_req[b]),
      .i_waiting(bank_waiting[b]),
      .i_urgent (i_wr_urgent),
      .o_grant  (bank_grant[b])
    );
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_wr_grant[c] = 1'b0;
      for (int b = 0; b < SEGBUF_BANKS; b++) begin
        o_wr_grant[c] = o_wr_grant[c] | bank_grant[b][c];
      end
    end
  end

  // row of the granted word; the channel field comes from the grant
  always_comb begin
    for (int b = 0; b < SEGBUF_BANKS; b++) begin
      addr_nxt[b] = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (bank_grant[b][c]) begin
          addr_nxt[b] = addr_nxt[b] | {CHANNEL_WIDTH'(c), i_wr_word[c][WORD_WIDTH-1:BANK_WIDTH]};
        end
      end
    end
  end

  // only the grant flags need a reset; the select and row are don't-care
  // without a grant
  logic [SEGBUF_BANKS-1:0] granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= '0;
    end else begin
      for (int b = 0; b < SEGBUF_BANKS; b++) begin
        granted_r[b] <= |bank_grant[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    select_r     <= bank_grant;
    bank_wr_addr <= addr_nxt;
  end

  // one-hot select of the granted word. Bank b only ever holds slot
  // (b - c) mod 2 of port c, so each port has one source per bank.
  always_comb begin
    for (int b = 0; b < SEGBUF_BANKS; b++) begin
      bank_wr_en[b]   = 1'b0;
      bank_wr_data[b] = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (select_r[b][c]) begin
          bank_wr_en[b]   = bank_wr_en[b] | i_wr_commit[c];
          bank_wr_data[b] = bank_wr_data[b] | i_slot_data[c][(b+SEGBUF_BANKS-c%SEGBUF_BANKS)%2];
        end
      end
      bank_wr_en[b] = bank_wr_en[b] && granted_r[b];
    end
  end

  // descriptor queues
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_desc
    bl_segbuf_desc_queue u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_desc_push[c]),
      .i_desc (i_desc[c]),
      .i_done (i_desc_done[c]),
      .i_pop  (i_desc_pop[c]),
      .o_valid(o_desc_valid[c]),
      .o_head (o_desc_head[c]),
      .o_word (o_desc_word[c]),
      .o_free (o_desc_free[c])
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
    bl_ram_1r1w #(
      .DEPTH(SEGBUF_BANK_DEPTH),
      .WIDTH(WORD_BITS)
    ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (bank_rd_en[b]),
      .i_rd_addr(bank_rd_addr[b]),
      .o_rd_data(o_rd_data[b]),
      .i_wr_en  (bank_wr_en[b]),
      .i_wr_addr(bank_wr_addr[b]),
      .i_wr_data(bank_wr_data[b]),
      .i_wr_mask('1)
    );
  end

`ifndef SYNTHESIS
  function automatic int unsigned words_of(input logic [SEG_LEN_WIDTH-1:0] length);
    return (32'(length) + WORD_BYTES - 1) >> BYTE_WIDTH;
  endfunction

  // ends of the pushed segments and of those shown to the scheduler
  logic [NUM_CHANNELS-1:0][HEAD_WIDTH-1:0] desc_tail_r;
  logic [NUM_CHANNELS-1:0][HEAD_WIDTH-1:0] ready_tail_r;
  int unsigned pushed_words[NUM_CHANNELS][$];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!i_rst_n) begin
        desc_tail_r[c]  <= '0;
        ready_tail_r[c] <= '0;
        pushed_words[c].delete();
      end else begin
        if (i_desc_push[c]) begin
          desc_tail_r[c] <= desc_tail_r[c] + HEAD_WIDTH'(words_of(i_desc[c].length));
          pushed_words[c].push_back(words_of(i_desc[c].length));
        end
        if (i_desc_done[c] && pushed_words[c].size() != 0) begin
          ready_tail_r[c] <= ready_tail_r[c] + HEAD_WIDTH'(pushed_words[c].pop_front());
        end
      end
    end
  end

  // a word is in use from region_head up to the end of the segments shown to
  // the scheduler. Reads stay inside that range and writes outside it, which
  // keeps a read and a write off one row in every cycle.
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
    used   = ready_tail_r[channel] - o_region_head[channel];
    offset = word - o_region_head[channel][WORD_WIDTH-1:0];
    return used[WORD_WIDTH] || HEAD_WIDTH'(offset) < used;
  endfunction

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_checks
    a_region_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      HEAD_WIDTH'(desc_tail_r[c] - o_region_head[c]) <= HEAD_WIDTH'(SEGBUF_REGION_WORDS))
    else $error("segbuf: channel %0d region overfilled", c);

    a_pop_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop[c] |-> o_desc_valid[c])
    else $error("segbuf: channel %0d pops a descriptor that is not shown", c);
  end

  for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_bank_checks
    a_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) granted_r[b] |-> $onehot(select_r[b]))
    else $error("segbuf: bank %0d selects %b", b, select_r[b]);

    a_write_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_grant[b] & ~bank_req[b]) == '0)
    else $error("segbuf: bank %0d granted without a request", b);

    a_read_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_rd_en[b] |-> word_in_use(
      b, bank_rd_addr[b]
    ))
    else $error("segbuf: bank %0d reads row %0d outside a closed segment", b, bank_rd_addr[b]);

    a_write_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_wr_en[b] |-> !word_in_use(
      b, bank_wr_addr[b]
    ))
    else $error("segbuf: bank %0d writes row %0d of a closed segment", b, bank_wr_addr[b]);

    a_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bank_rd_en[b] && bank_wr_en[b] && bank_rd_addr[b] == bank_wr_addr[b]))
    else $error("segbuf: bank %0d read and write of row %0d", b, bank_rd_addr[b]);
  end

  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_desc_pop))
  else $error("segbuf: descriptor pops on several channels");
`endif

endmodule
