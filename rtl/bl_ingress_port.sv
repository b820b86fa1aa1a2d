module bl_ingress_port #(
  parameter int unsigned CHANNEL = 0
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                               i_tvalid,
  output logic                               o_tready,
  input  logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_tdata,
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_tkeep,
  input  logic                               i_tlast,
  input  logic [bl_pkg::AXIS_USER_WIDTH-1:0] i_tuser,

  input logic [7:0] i_hold_now,
  input logic [7:0] i_hold_deadline,
  input logic       i_hold_one,

  output logic                                           o_wr_req,
  output logic                                           o_wr_urgent,
  output logic                                           o_wr_early,
  output logic                                           o_wr_commit,
  output logic [               bl_pkg::SEGBUF_BANKS-1:0] o_wr_bank,
  output logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_wr_word,
  input  logic                                           i_wr_grant,

  output logic [bl_pkg::INGRESS_SLOTS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] o_slot_data,

  output logic                                                      o_desc_push,
  output bl_pkg::seg_desc_t                                         o_desc,
  output logic                                                      o_desc_done,
  input  logic              [                                  1:0] i_desc_free,
  input  logic              [$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] i_region_head,

  output logic o_busy
);

  import bl_pkg::*;

  localparam int unsigned BYTES = AXIS_KEEP_WIDTH;
  localparam int unsigned BYTE_WIDTH = $clog2(BYTES);
  localparam int unsigned COUNT_WIDTH = BYTE_WIDTH + 1;
  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned PTR_WIDTH = WORD_WIDTH + 1;
  localparam int unsigned TAIL_WIDTH = PTR_WIDTH + BYTE_WIDTH;
  localparam int unsigned SEG_WORD_WIDTH = SEG_LEN_WIDTH - BYTE_WIDTH;
  localparam int unsigned BANK_WIDTH = $clog2(SEGBUF_BANKS);
  localparam logic [BANK_WIDTH-1:0] BANK_BASE = BANK_WIDTH'(CHANNEL % SEGBUF_BANKS);
  localparam logic [SEG_WORD_WIDTH-1:0] SEG_LAST_WORD = SEG_WORD_WIDTH'(SEG_WORDS_MAX - 1);
  localparam logic [PTR_WIDTH-1:0] REGION_LIMIT = PTR_WIDTH'(SEGBUF_REGION_WORDS);
  localparam int unsigned WAIT_WIDTH = $clog2(INGRESS_SLOTS + 1);

  logic tready_r;
  logic [TAIL_WIDTH-1:0] tail_r;
  logic [WAIT_WIDTH-1:0] waiting_r;
  logic inflight_r;
  logic [SEG_WORD_WIDTH-1:0] seg_words_r;
  logic mid_packet_r;
  logic in_packet_r;
  logic [AXIS_USER_WIDTH-1:0] tuser_r;
  logic [7:0] deadline_r;
  logic expired_r;
  logic pend_r;
  logic [SEG_LEN_WIDTH-1:0] pend_length_r;
  logic pend_sop_r;
  logic pend_eop_r;
  logic [INGRESS_SLOTS-1:0] end_flag_r;

  // accepted beat
  logic accept;
  logic [COUNT_WIDTH-1:0] count;
  logic [PTR_WIDTH-1:0] tail_word;
  logic [BYTE_WIDTH-1:0] tail_byte;
  logic [COUNT_WIDTH-1:0] fill;
  logic [SEG_LEN_WIDTH-1:0] total;
  logic [TAIL_WIDTH-1:0] end_pos;
  logic [PTR_WIDTH-1:0] close_word;
  logic [AXIS_USER_WIDTH-1:0] packet_tuser;
  logic word_closed;
  logic word_done;
  logic [WAIT_WIDTH-1:0] words_added;

  assign accept    = i_tvalid && tready_r;
  assign tail_word = tail_r[TAIL_WIDTH-1:BYTE_WIDTH];
  assign tail_byte = tail_r[BYTE_WIDTH-1:0];

  always_comb begin
    count = '0;
    if (accept) begin
      for (int i = 0; i < BYTES; i++) begin
        count = count + COUNT_WIDTH'(i_tkeep[i]);
      end
    end
  end

  // every segment starts on a word boundary, so the open segment's length is
  // its word count followed by the fill byte, and one small add of the fill
  // byte and the kept-byte count decides every limit
  logic seg_open;
  logic seg_last_word;
  logic word_filled;
  logic fill_aligned;
  logic total_zero;
  logic reach_full;
  logic pass_full;
  logic reach_double;

  assign fill          = COUNT_WIDTH'(tail_byte) + count;
  assign seg_open      = seg_words_r != '0 || tail_byte != '0;
  assign seg_last_word = seg_words_r == SEG_LAST_WORD;
  assign word_filled   = fill[BYTE_WIDTH];
  assign fill_aligned  = fill[BYTE_WIDTH-1:0] == '0;
  assign total_zero    = seg_words_r == '0 && fill == '0;
  assign reach_full    = seg_last_word && word_filled;
  assign pass_full     = reach_full && !fill_aligned;
  assign reach_double  = seg_last_word || (seg_words_r == SEG_LAST_WORD - 1'b1 && word_filled);

  assign total         = {seg_words_r + SEG_WORD_WIDTH'(word_filled), fill[BYTE_WIDTH-1:0]};
  assign end_pos       = {tail_word + PTR_WIDTH'(word_filled), fill[BYTE_WIDTH-1:0]};
  assign close_word    = end_pos[TAIL_WIDTH-1:BYTE_WIDTH] + PTR_WIDTH'(!fill_aligned);
  assign packet_tuser  = in_packet_r ? tuser_r : i_tuser;

  // compaction into the buffer
  logic [BYTES-1:0][7:0] packed_bytes;
  logic [BYTES-1:0] open_position;

  bl_ingress_pack u_pack (
    .i_data  (i_tdata),
    .i_keep  (i_tkeep),
    .i_offset(tail_byte),
    .o_data  (packed_bytes)
  );

  assign open_position = {BYTES{1'b1}} << tail_byte;

  // an accepted beat loads every free byte, kept or not. Bytes past the
  // fill are free, and so is the other slot in mid-word, because no word
  // waits then. The enables therefore come from registers and TVALID only.
  for (genvar s = 0; s < INGRESS_SLOTS; s++) begin : g_slot
    for (genvar p = 0; p < BYTES; p++) begin : g_byte
      logic byte_load;
      logic byte_clk;
      logic [7:0] byte_r;

      assign byte_load = accept && (open_position[p] == (tail_word[0] == 1'(s)));

      bl_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (byte_load),
        .i_test_en(1'b0),
        .o_gclk   (byte_clk)
      );

      always_ff @(posedge byte_clk) begin
        byte_r <= packed_bytes[p];
      end

      assign o_slot_data[s][8*p+:8] = byte_r;
    end
  end

  // closes of this cycle, oldest first: the pending close, then at 56 bytes,
  // then at TLAST or on the hold timer
  logic hold_match;
  logic expire;
  logic close_full;
  logic close_end;
  logic close_rest;
  logic room;
  logic pend_push;
  logic pend_free;
  logic pend_last_slot;
  logic pend_done;
  seg_desc_t close_desc;
  logic close_last_slot;
  logic close_blocked;
  logic close_valid;
  logic close_push;
  logic close_take;

  assign hold_match     = expired_r || i_hold_now == deadline_r;
  assign expire         = i_hold_one || (seg_open && hold_match);
  assign close_full     = reach_full;
  assign close_end      = (accept && i_tlast) || (expire && !close_full && !total_zero);
  assign close_rest     = pass_full && ((accept && i_tlast) || i_hold_one);
  assign room           = i_desc_free != 2'd0;

  // a zero-length segment shares the last word of the segment before it, so
  // it waits until that segment is done
  assign pend_push      = pend_r && room && (pend_length_r != '0 || end_flag_r == '0);
  assign pend_free      = !pend_r || pend_push;
  // the pending segment ends where the open one starts, so it is complete
  // when no more words wait than the open segment has filled
  assign pend_last_slot = !(tail_word[0] ^ seg_words_r[0]);
  assign pend_done      = pend_length_r == '0 || SEG_WORD_WIDTH'(waiting_r) <= seg_words_r;

  always_comb begin
    close_desc       = '0;
    close_desc.sop   = !mid_packet_r;
    close_desc.tuser = packet_tuser;
    if (close_full) begin
      close_desc.length = SEG_LEN_WIDTH'(SEG_MAX_BYTES);
      close_desc.eop    = accept && i_tlast && fill_aligned;
      close_last_slot   = tail_word[0];
    end else begin
      close_desc.length = total;
      close_desc.eop    = accept && i_tlast;
      close_last_slot   = !close_word[0];
    end
  end

  assign close_valid   = close_full || close_end;
  assign close_blocked = !close_full && total_zero && end_flag_r != '0;
  assign close_push    = close_valid && room && !pend_push && !close_blocked;
  assign close_take    = close_push || (close_valid && pend_free);

  // descriptor push; a segment is done when its last word was granted earlier
  logic push;
  logic push_done;
  seg_desc_t push_desc;
  logic push_slot;

  assign push = pend_push || close_push;
  // a pending close is pushed at the latest with the next accepted beat, so
  // TUSER is still the one of its packet
  always_comb begin
    push_desc = close_desc;
    if (pend_push) begin
      push_desc.length = pend_length_r;
      push_desc.sop    = pend_sop_r;
      push_desc.eop    = pend_eop_r;
      push_desc.tuser  = tuser_r;
    end
  end

  assign push_slot = pend_push ? pend_last_slot : close_last_slot;
  assign push_done = push && (pend_push ? pend_done
      : !close_full && (total_zero || (waiting_r == '0 && words_added == '0)));

  // pending close
  logic pend_nxt;
  logic [SEG_LEN_WIDTH-1:0] pend_length_nxt;
  logic pend_sop_nxt;
  logic pend_eop_nxt;
  logic pend_nonzero;

  always_comb begin
    if (close_rest || (close_take && !close_push)) begin
      pend_nonzero = close_rest || close_full || !total_zero;
    end else begin
      pend_nonzero = pend_length_r != '0;
    end
  end

  always_comb begin
    pend_nxt        = pend_r && !pend_push;
    pend_length_nxt = pend_length_r;
    pend_sop_nxt    = pend_sop_r;
    pend_eop_nxt    = pend_eop_r;
    if (close_rest) begin
      pend_nxt        = 1'b1;
      pend_length_nxt = SEG_LEN_WIDTH'(fill[BYTE_WIDTH-1:0]);
      pend_sop_nxt    = 1'b0;
      pend_eop_nxt    = accept && i_tlast;
    end else if (close_take && !close_push) begin
      pend_nxt        = 1'b1;
      pend_length_nxt = close_desc.length;
      pend_sop_nxt    = close_desc.sop;
      pend_eop_nxt    = close_desc.eop;
    end
  end

  // open segment and fill position
  logic [SEG_WORD_WIDTH-1:0] seg_words_nxt;
  logic seg_open_nxt;
  logic mid_packet_nxt;
  logic [TAIL_WIDTH-1:0] tail_nxt;

  assign word_closed = (close_take && !close_full) || close_rest;
  assign words_added = WAIT_WIDTH'(word_filled) + WAIT_WIDTH'(word_closed && !fill_aligned);
  assign word_done   = word_filled || (word_closed && fill != '0);
  assign tail_nxt    = word_closed ? {close_word, BYTE_WIDTH'(0)} : end_pos;

  always_comb begin
    if (close_full) begin
      seg_words_nxt = '0;
      seg_open_nxt  = !close_rest && !fill_aligned;
    end else begin
      seg_words_nxt = close_take ? '0 : total[SEG_LEN_WIDTH-1:BYTE_WIDTH];
      seg_open_nxt  = !close_take && !total_zero;
    end

    if (close_rest) begin
      mid_packet_nxt = !(accept && i_tlast);
    end else if (close_take) begin
      mid_packet_nxt = !close_desc.eop;
    end else begin
      mid_packet_nxt = mid_packet_r;
    end
  end

  // word requests, one word at a time in order
  logic [WAIT_WIDTH-1:0] waiting_nxt;
  logic [WORD_WIDTH-1:0] next_word;
  logic [BANK_WIDTH-1:0] bank;

  // with no word waiting, a port that takes a beat asks early for the bank of
  // its open word, at the lowest priority. The grant is used only if the beat
  // completes or closes the word. Only TVALID reaches the arbiters this way,
  // never the byte count.
  logic grant_used;

  assign o_wr_req = waiting_r != '0 || accept || (seg_open && (hold_match || i_hold_one));
  assign o_wr_early = waiting_r == '0;
  assign grant_used = i_wr_grant && (waiting_r != '0 || word_done);
  assign waiting_nxt = waiting_r + words_added - WAIT_WIDTH'(grant_used);

  // the waiting word keeps the buffer from taking a full beat, or it ends a
  // closed segment
  assign o_wr_urgent = waiting_r > WAIT_WIDTH'(1) || (waiting_r != '0 && tail_byte != '0)
      || end_flag_r[next_word[0]];
  assign next_word = tail_word[WORD_WIDTH-1:0] - WORD_WIDTH'(waiting_r);
  assign bank = next_word[BANK_WIDTH-1:0] + BANK_BASE;

  always_comb begin
    o_wr_bank       = '0;
    o_wr_bank[bank] = 1'b1;
  end

  assign o_wr_word = next_word;

  // segment-end flags; the word written this cycle reports its segment done
  logic [INGRESS_SLOTS-1:0] end_flag_nxt;
  logic written_slot;
  logic written_end;

  assign written_slot = !next_word[0];
  assign written_end  = inflight_r && end_flag_r[written_slot];

  always_comb begin
    end_flag_nxt = end_flag_r;
    if (written_end) begin
      end_flag_nxt[written_slot] = 1'b0;
    end
    if (push && !push_done) begin
      end_flag_nxt[push_slot] = 1'b1;
    end
  end

  assign o_desc_push = push;
  assign o_desc      = push_desc;
  assign o_desc_done = written_end || push_done;

  // hold timer: a deadline on the shared cycle count, loaded in the cycle of
  // the segment's first byte. The match is kept once seen, because the count
  // wraps while a deferred close waits.
  logic hold_restart;
  logic expired_nxt;
  logic deadline_clk;

  assign hold_restart = seg_open_nxt && (!seg_open || close_full);
  assign expired_nxt  = seg_open_nxt && !hold_restart && hold_match;

  bl_clock_gate u_deadline_gate (
    .i_clk    (i_clk),
    .i_en     (hold_restart),
    .i_test_en(1'b0),
    .o_gclk   (deadline_clk)
  );

  // not reset: read only while a segment is open, and its first byte loads it
  always_ff @(posedge deadline_clk) begin
    deadline_r <= i_hold_deadline;
  end

  // not reset: read only inside a packet or while a close is pending
  always_ff @(posedge i_clk) begin
    if (accept) begin
      tuser_r <= packet_tuser;
    end
    pend_length_r <= pend_length_nxt;
    pend_sop_r    <= pend_sop_nxt;
    pend_eop_r    <= pend_eop_nxt;
  end

  // registered ready: buffer, region and descriptor room for any next beat.
  // A beat can close two segments only when the open one may reach 56 bytes.
  logic tready_nxt;
  logic [PTR_WIDTH-1:0] used_now;
  logic [INGRESS_SLOTS:0] region_fits;
  logic [WAIT_WIDTH-1:0] region_need;
  logic span_two;

  assign span_two = !word_closed && !fill_aligned;
  assign used_now = tail_word - i_region_head;

  // words that still fit in the region, from registers. A word closed in this
  // cycle and a partly filled word count alike, so the need does not depend
  // on the close.
  always_comb begin
    for (int k = 0; k <= INGRESS_SLOTS; k++) begin
      region_fits[k] = used_now < REGION_LIMIT - PTR_WIDTH'(k);
    end
  end

  assign region_need = WAIT_WIDTH'(word_filled) + WAIT_WIDTH'(!fill_aligned);

  always_comb begin
    logic slots_ok;
    logic region_ok;
    logic entry_ok;
    logic two_closes;
    logic desc_ok;

    slots_ok   = span_two ? waiting_nxt == '0 : waiting_nxt <= WAIT_WIDTH'(1);
    region_ok  = region_fits[region_need];
    entry_ok   = i_desc_free == 2'd2 || (i_desc_free == 2'd1 && !push);
    two_closes = !close_full && !close_take && reach_double;
    if (pend_nxt) begin
      desc_ok = entry_ok && !two_closes && pend_nonzero;
    end else begin
      desc_ok = entry_ok || !two_closes;
    end
    tready_nxt = slots_ok && region_ok && desc_ok;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r     <= 1'b1;
      tail_r       <= '0;
      waiting_r    <= '0;
      inflight_r   <= 1'b0;
      seg_words_r  <= '0;
      mid_packet_r <= 1'b0;
      in_packet_r  <= 1'b0;
      expired_r    <= 1'b0;
      pend_r       <= 1'b0;
      end_flag_r   <= '0;
    end else begin
      tready_r     <= tready_nxt;
      tail_r       <= tail_nxt;
      waiting_r    <= waiting_nxt;
      inflight_r   <= grant_used;
      seg_words_r  <= seg_words_nxt;
      mid_packet_r <= mid_packet_nxt;
      if (accept) begin
        in_packet_r <= !i_tlast;
      end
      expired_r  <= expired_nxt;
      pend_r     <= pend_nxt;
      end_flag_r <= end_flag_nxt;
    end
  end

  // every word is written whole; bytes past a segment's end are never read
  assign o_tready = tready_r && i_rst_n;
  assign o_wr_commit = inflight_r;
  assign o_busy = waiting_r != '0 || inflight_r || seg_open || pend_r || end_flag_r != '0;

`ifndef SYNTHESIS
  logic [PTR_WIDTH-1:0] used_words;
  assign used_words = tail_word + PTR_WIDTH'(tail_byte != '0) - i_region_head;

  a_grant_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> o_wr_req)
  else $error("ingress port %0d: grant without a request", CHANNEL);

  a_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_r <= WAIT_WIDTH'(INGRESS_SLOTS))
  else $error("ingress port %0d: %0d words waiting", CHANNEL, waiting_r);

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && tail_byte != '0 |-> waiting_r == '0)
  else $error("ingress port %0d: beat accepted over a waiting word", CHANNEL);

  a_region_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_words) <= SEGBUF_REGION_WORDS)
  else $error("ingress port %0d: region overfilled", CHANNEL);

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> room)
  else $error("ingress port %0d: push into a full descriptor queue", CHANNEL);

  a_close_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && close_valid |-> close_take)
  else $error("ingress port %0d: a beat's close found no room", CHANNEL);
  a_pend_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && pend_r |-> pend_push)
  else $error("ingress port %0d: beat accepted before the pending close", CHANNEL);

  a_rest_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_rest |-> close_push)
  else $error("ingress port %0d: second close without room", CHANNEL);

  a_open_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> waiting_r <= WAIT_WIDTH'(1))
  else $error("ingress port %0d: beat accepted over two waiting words", CHANNEL);

  a_segment_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_words_r <= SEG_LAST_WORD)
  else $error("ingress port %0d: open segment of %0d words", CHANNEL, seg_words_r);

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(written_end && push_done))
  else $error("ingress port %0d: two segments done in one cycle", CHANNEL);

  a_desc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> (32'(push_desc.length) <= SEG_MAX_BYTES && (push_desc.length != '0 || push_desc.eop)))
  else $error("ingress port %0d: descriptor of %0d bytes", CHANNEL, push_desc.length);
`endif

endmodule
