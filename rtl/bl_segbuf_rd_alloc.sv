module bl_segbuf_rd_alloc #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                                           i_push,
  input  logic [       $clog2(bl_pkg::MAX_CHANNELS)-1:0] i_push_channel,
  input  logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_push_word,
  input  logic [              bl_pkg::SEG_LEN_WIDTH-1:0] i_push_len,
  input  logic                                           i_push_discard,
  input  logic [               bl_pkg::RD_TAG_WIDTH-1:0] i_push_tag,
  output logic                                           o_push_ready,
  output logic                                           o_idle,

  output logic [bl_pkg::SEGBUF_BANKS-1:0]                                        o_bank_rd_en,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][$clog2(bl_pkg::SEGBUF_BANK_DEPTH)-1:0] o_bank_rd_addr,

  output logic [bl_pkg::SEGBUF_BANKS-1:0]                           o_rd_valid,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0] o_rd_tag,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][                     2:0] o_rd_word,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][                     3:0] o_rd_bytes,

  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] o_region_head
);

  import bl_pkg::*;

  localparam int unsigned ENTRIES = SEGBUF_WINDOW;
  localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES);
  localparam int unsigned BANK_WIDTH = $clog2(SEGBUF_BANKS);
  localparam int unsigned CHANNEL_WIDTH = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned HEAD_WIDTH = WORD_WIDTH + 1;
  localparam int unsigned ROW_WIDTH = $clog2(SEGBUF_BANK_DEPTH);
  localparam int unsigned ROW_CHANNEL_WIDTH = ROW_WIDTH - (WORD_WIDTH - BANK_WIDTH);
  localparam int unsigned INDEX_WIDTH = 3;

  // window entries
  logic [      ENTRIES-1:0]                                      valid_r;
  logic [      ENTRIES-1:0]                                      valid_nxt;
  logic [      ENTRIES-1:0]                                      discard_r;
  logic [      ENTRIES-1:0][CHANNEL_WIDTH-1:0]                   channel_r;
  logic [      ENTRIES-1:0][   WORD_WIDTH-1:0]                   word_r;
  logic [      ENTRIES-1:0][  INDEX_WIDTH-1:0]                   index_r;
  logic [      ENTRIES-1:0][SEG_LEN_WIDTH-1:0]                   last_byte_r;
  logic [      ENTRIES-1:0][ RD_TAG_WIDTH-1:0]                   tag_r;
  logic [      ENTRIES-1:0][      ENTRIES-1:0]                   after_r;
  logic [      ENTRIES-1:0][      ENTRIES-1:0]                   after_nxt;
  logic                                                          push_ready_r;
  logic [  ENTRY_WIDTH-1:0]                                      priority_r;

  logic [      ENTRIES-1:0]                                      ready;
  logic [      ENTRIES-1:0]                                      waiting;
  logic [      ENTRIES-1:0]                                      granted;
  logic [      ENTRIES-1:0]                                      done;
  logic [      ENTRIES-1:0][   BANK_WIDTH-1:0]                   bank;
  logic [      ENTRIES-1:0][  INDEX_WIDTH-1:0]                   last_index;
  logic [      ENTRIES-1:0][  INDEX_WIDTH-1:0]                   last_offset;
  logic [      ENTRIES-1:0]                                      last_near;
  logic [      ENTRIES-1:0][   BANK_WIDTH-1:0]                   last_bank;
  logic [      ENTRIES-1:0][  INDEX_WIDTH-1:0]                   words;
  logic [      ENTRIES-1:0][  INDEX_WIDTH-1:0]                   step;
  logic [      ENTRIES-1:0][ SEGBUF_BANKS-1:0]                   need;
  logic [      ENTRIES-1:0][ SEGBUF_BANKS-1:0]                   claim;
  logic [      ENTRIES-1:0][ SEGBUF_BANKS-1:0][SEGBUF_BANKS-1:0] span;
  logic [      ENTRIES-1:0][ SEGBUF_BANKS-1:0][  BANK_WIDTH-1:0] offset;
  logic [ SEGBUF_BANKS-1:0][      ENTRIES-1:0]                   bank_win;

  logic                                                          push_accept;
  logic [  ENTRY_WIDTH-1:0]                                      push_slot;
  logic [CHANNEL_WIDTH-1:0]                                      push_channel;
  logic [      ENTRIES-1:0]                                      push_after;

  logic [ NUM_CHANNELS-1:0][   HEAD_WIDTH-1:0]                   head_r;
  logic [ NUM_CHANNELS-1:0][  INDEX_WIDTH-1:0]                   head_step;

  logic [ SEGBUF_BANKS-1:0]                                      rd_valid_r;
  logic [ SEGBUF_BANKS-1:0][ RD_TAG_WIDTH-1:0]                   rd_tag_r;
  logic [ SEGBUF_BANKS-1:0][  INDEX_WIDTH-1:0]                   rd_word_r;
  logic [ SEGBUF_BANKS-1:0][              3:0]                   rd_bytes_r;
  logic [ SEGBUF_BANKS-1:0][ RD_TAG_WIDTH-1:0]                   rd_tag_nxt;
  logic [ SEGBUF_BANKS-1:0][  INDEX_WIDTH-1:0]                   rd_word_nxt;
  logic [ SEGBUF_BANKS-1:0][              3:0]                   rd_bytes_nxt;

  // entry state
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ready[e]       = valid_r[e] && after_r[e] == '0;
      waiting[e]     = ready[e] && !discard_r[e];
      bank[e]        = word_r[e][BANK_WIDTH-1:0] + BANK_WIDTH'(channel_r[e]);
      last_index[e]  = last_byte_r[e][SEG_LEN_WIDTH-1:INDEX_WIDTH];
      last_offset[e] = last_index[e] - index_r[e];
      last_near[e]   = last_offset[e] < INDEX_WIDTH'(SEGBUF_BANKS);
      last_bank[e]   = bank[e] + last_offset[e][BANK_WIDTH-1:0];
    end
  end

  // banks of the next words, seen from each bank
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int b = 0; b < SEGBUF_BANKS; b++) begin
        offset[e][b] = BANK_WIDTH'(b) - bank[e];
        need[e][b]   = waiting[e] && INDEX_WIDTH'(offset[e][b]) <= last_offset[e];
        for (int s = 0; s < SEGBUF_BANKS; s++) begin
          span[e][b][s] = BANK_WIDTH'(BANK_WIDTH'(s) - bank[e]) <= offset[e][b];
        end
      end
    end
  end

  // entries claim banks in rotating priority. An entry takes the banks of its
  // next words up to the first bank already taken, which keeps its words in
  // order. The top entry always gets every bank it needs.
  always_comb begin
    logic [SEGBUF_BANKS-1:0] taken;

    claim = '0;
    taken = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      logic [ENTRY_WIDTH-1:0] e;

      e = priority_r + ENTRY_WIDTH'(k);
      for (int b = 0; b < SEGBUF_BANKS; b++) begin
        claim[e][b] = need[e][b] && (taken & span[e][b]) == '0;
      end
      taken = taken | claim[e];
    end
  end

  always_comb begin
    for (int b = 0; b < SEGBUF_BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        bank_win[b][e] = claim[e][b];
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      granted[e] = |claim[e];
      words[e]   = '0;
      for (int b = 0; b < SEGBUF_BANKS; b++) begin
        words[e] = words[e] + INDEX_WIDTH'(claim[e][b]);
      end
      done[e] = (last_near[e] && claim[e][last_bank[e]]) || (ready[e] && discard_r[e]);
      if (ready[e] && discard_r[e]) begin
        step[e] = last_index[e] + 1'b1;
      end else begin
        step[e] = words[e];
      end
    end
  end

  // push into the lowest free entry
  always_comb begin
    push_slot = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        push_slot = ENTRY_WIDTH'(e);
      end
    end
    push_accept  = i_push && push_ready_r;
    push_channel = CHANNEL_WIDTH'(i_push_channel);
    for (int f = 0; f < ENTRIES; f++) begin
      push_after[f] = valid_r[f] && !done[f] && channel_r[f] == push_channel;
    end
  end

  // later entries of a channel wait for the earlier ones
  always_comb begin
    valid_nxt = valid_r & ~done;
    for (int e = 0; e < ENTRIES; e++) begin
      after_nxt[e] = after_r[e] & ~done;
    end
    if (push_accept) begin
      valid_nxt[push_slot] = 1'b1;
      after_nxt[push_slot] = push_after;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      after_r      <= '0;
      push_ready_r <= 1'b0;
      priority_r   <= '0;
    end else begin
      valid_r      <= valid_nxt;
      after_r      <= after_nxt;
      push_ready_r <= !(&valid_nxt);
      priority_r   <= priority_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (push_accept && push_slot == ENTRY_WIDTH'(e)) begin
        discard_r[e]   <= i_push_discard;
        channel_r[e]   <= push_channel;
        word_r[e]      <= i_push_word;
        index_r[e]     <= '0;
        last_byte_r[e] <= i_push_len - 1'b1;
        tag_r[e]       <= i_push_tag;
      end else if (granted[e]) begin
        word_r[e]  <= word_r[e] + WORD_WIDTH'(words[e]);
        index_r[e] <= index_r[e] + words[e];
      end
    end
  end

  // bank reads, and word tags aligned with the read data. The entry fields are
  // selected before the bank offset is added, so the adders exist once per
  // bank rather than once per entry and bank.
  always_comb begin
    for (int b = 0; b < SEGBUF_BANKS; b++) begin
      logic [   BANK_WIDTH-1:0] start;
      logic [   BANK_WIDTH-1:0] position;
      logic [CHANNEL_WIDTH-1:0] channel;
      logic [   WORD_WIDTH-1:0] word;
      logic [  INDEX_WIDTH-1:0] index;
      logic [  INDEX_WIDTH-1:0] last;
      logic [  INDEX_WIDTH-1:0] tail;

      start         = '0;
      channel       = '0;
      word          = '0;
      index         = '0;
      last          = '0;
      tail          = '0;
      rd_tag_nxt[b] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (bank_win[b][e]) begin
          start         = start | bank[e];
          channel       = channel | channel_r[e];
          word          = word | word_r[e];
          index         = index | index_r[e];
          last          = last | last_offset[e];
          tail          = tail | last_byte_r[e][INDEX_WIDTH-1:0];
          rd_tag_nxt[b] = rd_tag_nxt[b] | tag_r[e];
        end
      end

      position          = BANK_WIDTH'(b) - start;
      word              = word + WORD_WIDTH'(position);
      o_bank_rd_en[b]   = |bank_win[b];
      o_bank_rd_addr[b] = {ROW_CHANNEL_WIDTH'(channel), word[WORD_WIDTH-1:BANK_WIDTH]};
      rd_word_nxt[b]    = index + INDEX_WIDTH'(position);
      if (!o_bank_rd_en[b]) begin
        rd_bytes_nxt[b] = '0;
      end else if (INDEX_WIDTH'(position) == last) begin
        rd_bytes_nxt[b] = {1'b0, tail} + 1'b1;
      end else begin
        rd_bytes_nxt[b] = 4'd8;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= o_bank_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_tag_r   <= rd_tag_nxt;
    rd_word_r  <= rd_word_nxt;
    rd_bytes_r <= rd_bytes_nxt;
  end

  assign o_rd_valid   = rd_valid_r;
  assign o_rd_tag     = rd_tag_r;
  assign o_rd_word    = rd_word_r;
  assign o_rd_bytes   = rd_bytes_r;
  assign o_push_ready = push_ready_r;
  assign o_idle       = valid_r == '0 && rd_valid_r == '0;

  // region heads, one step per channel per cycle
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      head_step[c] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (valid_r[e] && channel_r[e] == CHANNEL_WIDTH'(c)) begin
          head_step[c] = head_step[c] | step[e];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!i_rst_n) begin
        head_r[c] <= '0;
      end else begin
        head_r[c] <= head_r[c] + HEAD_WIDTH'(head_step[c]);
      end
    end
  end

  assign o_region_head = head_r;

`ifndef SYNTHESIS
  logic [ENTRIES-1:0][2:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!i_rst_n || !waiting[e] || granted[e]) begin
        wait_r[e] <= '0;
      end else begin
        wait_r[e] <= wait_r[e] + 1'b1;
      end
    end
  end

  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_push_ready)
  else $error("rd_alloc: push while the window is full");

  a_push_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> i_push_len != '0 && i_push_len <= SEG_LEN_WIDTH'(SEG_MAX_BYTES))
  else $error("rd_alloc: push of length %0d", i_push_len);

  a_push_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> 32'(i_push_channel) < NUM_CHANNELS)
  else $error("rd_alloc: push for channel %0d", i_push_channel);

  for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_bank_checks
    a_bank_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_win[b]))
    else $error("rd_alloc: bank %0d granted twice", b);
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_checks
    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting[e] && wait_r[e] == 3'd3 |-> granted[e])
    else $error("rd_alloc: entry %0d waited four cycles", e);

    a_grant_need :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted[e] |-> claim[e][bank[e]] && (claim[e] & ~need[e]) == '0)
    else $error("rd_alloc: entry %0d granted a bank it does not need", e);

    a_top_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      priority_r == ENTRY_WIDTH'(e) |-> claim[e] == need[e])
    else $error("rd_alloc: top entry %0d short of banks", e);

    for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_run_checks
      a_grant_run :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        claim[e][b] |-> (span[e][b] & ~claim[e]) == '0)
      else $error("rd_alloc: entry %0d skips a word before bank %0d", e, b);
    end

    a_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step[e] != '0 |-> word_r[e] == head_r[channel_r[e]][WORD_WIDTH-1:0])
    else $error("rd_alloc: entry %0d frees word %0d out of order", e, word_r[e]);

    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair_checks
      a_channel_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ready[e] && ready[f] && channel_r[e] == channel_r[f]))
      else $error("rd_alloc: entries %0d and %0d of one channel both ready", e, f);
    end
  end
`endif

endmodule
