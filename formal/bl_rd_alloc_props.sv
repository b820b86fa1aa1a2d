module bl_rd_alloc_props (
  input logic                                           i_clk,
  input logic                                           i_rst_n,
  input logic                                           i_push,
  input logic [       $clog2(bl_pkg::MAX_CHANNELS)-1:0] i_push_channel,
  input logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_push_word,
  input logic [              bl_pkg::SEG_LEN_WIDTH-1:0] i_push_len,
  input logic                                           i_push_discard,
  input logic [               bl_pkg::RD_TAG_WIDTH-1:0] i_push_tag
);

  import bl_pkg::*;

  localparam int unsigned CHANNELS = 2;
  localparam int unsigned ENTRIES = SEGBUF_WINDOW;
  localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES);
  localparam int unsigned BANK_WIDTH = $clog2(SEGBUF_BANKS);
  localparam int unsigned INDEX_WIDTH = 3;

  logic                                                   push_ready;
  logic                                                   idle;
  logic [SEGBUF_BANKS-1:0]                                bank_rd_en;
  logic [SEGBUF_BANKS-1:0][$clog2(SEGBUF_BANK_DEPTH)-1:0] bank_rd_addr;
  logic [SEGBUF_BANKS-1:0]                                rd_valid;
  logic [SEGBUF_BANKS-1:0][             RD_TAG_WIDTH-1:0] rd_tag;
  logic [SEGBUF_BANKS-1:0][                          2:0] rd_word;
  logic [SEGBUF_BANKS-1:0][                          3:0] rd_bytes;
  logic [    CHANNELS-1:0][$clog2(SEGBUF_REGION_WORDS):0] region_head;

  bl_segbuf_rd_alloc #(
    .NUM_CHANNELS(CHANNELS)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_push        (i_push),
    .i_push_channel(i_push_channel),
    .i_push_word   (i_push_word),
    .i_push_len    (i_push_len),
    .i_push_discard(i_push_discard),
    .i_push_tag    (i_push_tag),
    .o_push_ready  (push_ready),
    .o_idle        (idle),
    .o_bank_rd_en  (bank_rd_en),
    .o_bank_rd_addr(bank_rd_addr),
    .o_rd_valid    (rd_valid),
    .o_rd_tag      (rd_tag),
    .o_rd_word     (rd_word),
    .o_rd_bytes    (rd_bytes),
    .o_region_head (region_head)
  );

  // the first cycle is a reset
  logic                                 started_r = 1'b0;
  logic [ENTRIES-1:0][             2:0] wait_r;
  logic [ENTRIES-1:0][SEGBUF_BANKS-1:0] reach;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!i_rst_n || !u_dut.waiting[e] || u_dut.granted[e]) begin
        wait_r[e] <= '0;
      end else begin
        wait_r[e] <= wait_r[e] + 1'b1;
      end
    end
  end

  // banks of the words from the next one to the last, at most four
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int b = 0; b < SEGBUF_BANKS; b++) begin
        logic [ BANK_WIDTH-1:0] distance;
        logic [INDEX_WIDTH-1:0] left;

        distance = BANK_WIDTH'(b) - u_dut.word_r[e][BANK_WIDTH-1:0]
            - BANK_WIDTH'(u_dut.channel_r[e]);
        left = u_dut.last_byte_r[e][SEG_LEN_WIDTH-1:INDEX_WIDTH] - u_dut.index_r[e];
        reach[e][b] = INDEX_WIDTH'(distance) <= left;
      end
    end
  end

`ifdef FORMAL
  // pushes as the transmitter makes them
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_push) begin
      assume (push_ready);
      assume (i_push_channel < 4'(CHANNELS));
      assume (i_push_len != '0 && i_push_len <= SEG_LEN_WIDTH'(SEG_MAX_BYTES));
    end
  end

  // checks, one expression each
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int b = 0; b < SEGBUF_BANKS; b++) begin
        assert ((u_dut.bank_win[b] & (u_dut.bank_win[b] - 1'b1)) == '0);
      end
      for (int e = 0; e < ENTRIES; e++) begin
        assert (!u_dut.granted[e] || u_dut.waiting[e]);
        assert (!u_dut.granted[e] || u_dut.claim[e][u_dut.bank[e]]);
        assert ((u_dut.claim[e] & ~u_dut.need[e]) == '0);
        assert ((u_dut.claim[e] & ~reach[e]) == '0);
        assert (u_dut.priority_r != ENTRY_WIDTH'(e) || !u_dut.waiting[e] || u_dut.claim[e] == reach[e]);
        assert (!(u_dut.waiting[e] && !u_dut.granted[e] && wait_r[e] == 3'd3));
        for (int b = 0; b < SEGBUF_BANKS; b++) begin
          assert (!u_dut.claim[e][b] || (u_dut.span[e][b] & ~u_dut.claim[e]) == '0);
        end
        for (int f = e + 1; f < ENTRIES; f++) begin
          assert ((u_dut.claim[e] & u_dut.claim[f]) == '0);
          assert (!(u_dut.ready[e] && u_dut.ready[f] && u_dut.channel_r[e] == u_dut.channel_r[f]));
        end
      end
    end
  end
`else
  first_cycle_reset :
  assume property (@(posedge i_clk) !started_r |-> !i_rst_n);
  push_legal :
  assume property (@(posedge i_clk)
    i_push |-> push_ready && i_push_channel < 4'(CHANNELS) && i_push_len != '0
      && i_push_len <= SEG_LEN_WIDTH'(SEG_MAX_BYTES));

  for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_bank_checks
    bank_one_winner :
    assert property (@(posedge i_clk)
      started_r && i_rst_n |-> (u_dut.bank_win[b] & (u_dut.bank_win[b] - 1'b1)) == '0);
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_checks
    granted_waiting :
    assert property (@(posedge i_clk) started_r && i_rst_n |-> !u_dut.granted[e] || u_dut.waiting[e]);
    granted_claims_bank :
    assert property (@(posedge i_clk)
      started_r && i_rst_n |-> !u_dut.granted[e] || u_dut.claim[e][u_dut.bank[e]]);
    claim_needed :
    assert property (@(posedge i_clk)
      started_r && i_rst_n |-> (u_dut.claim[e] & ~u_dut.need[e]) == '0);
    claim_reachable :
    assert property (@(posedge i_clk) started_r && i_rst_n |-> (u_dut.claim[e] & ~reach[e]) == '0);
    head_claims_all :
    assert property (@(posedge i_clk)
      started_r && i_rst_n |-> u_dut.priority_r != ENTRY_WIDTH'(e) || !u_dut.waiting[e]
        || u_dut.claim[e] == reach[e]);
    grant_within_four :
    assert property (@(posedge i_clk)
      started_r && i_rst_n |-> !(u_dut.waiting[e] && !u_dut.granted[e] && wait_r[e] == 3'd3));

    for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_span
      claim_span :
      assert property (@(posedge i_clk)
        started_r && i_rst_n |-> !u_dut.claim[e][b] || (u_dut.span[e][b] & ~u_dut.claim[e]) == '0);
    end

    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      claims_disjoint :
      assert property (@(posedge i_clk)
        started_r && i_rst_n |-> (u_dut.claim[e] & u_dut.claim[f]) == '0);
      one_ready_per_channel :
      assert property (@(posedge i_clk)
        started_r && i_rst_n |-> !(u_dut.ready[e] && u_dut.ready[f]
          && u_dut.channel_r[e] == u_dut.channel_r[f]));
    end
  end
`endif

endmodule
