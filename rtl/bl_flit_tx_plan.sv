module bl_flit_tx_plan #(
  parameter int unsigned DRAIN_CYCLES = 4,
  localparam int unsigned FLITS = 3,
  localparam int unsigned BUF_WIDTH = 2,
  localparam int unsigned OFFSET_WIDTH = 6,
  localparam int unsigned RETURN_WIDTH = 3
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  input  logic                                           i_grant_valid,
  output logic                                           o_grant_ready,
  output logic                                           o_grant_tunnel_ok,
  input  logic [                                    4:0] i_grant_channel,
  input  logic [              bl_pkg::SEG_LEN_WIDTH-1:0] i_grant_len,
  input  logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_grant_word,
  input  logic                                           i_grant_discard,

  output logic                                           o_rd_push,
  output logic [       $clog2(bl_pkg::MAX_CHANNELS)-1:0] o_rd_push_channel,
  output logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_rd_push_word,
  output logic [              bl_pkg::SEG_LEN_WIDTH-1:0] o_rd_push_len,
  output logic                                           o_rd_push_discard,
  output logic [               bl_pkg::RD_TAG_WIDTH-1:0] o_rd_push_tag,
  input  logic                                           i_rd_push_ready,
  input  logic                                           i_rd_idle,

  output logic                                      o_drain,
  output logic                                      o_hdr_write,
  output logic                                      o_hdr_tunnel,
  output logic [   BUF_WIDTH-1:0]                   o_hdr_buf,
  output logic [OFFSET_WIDTH-1:0]                   o_hdr_offset,
  input  logic [       FLITS-1:0][RETURN_WIDTH-1:0] i_ret_words,

  input  logic [             1:0] i_debt,
  input  logic                    i_tx_start,
  output logic                    o_tx_ready,
  output logic [   BUF_WIDTH-1:0] o_tx_buf,
  output logic [             1:0] o_tx_pieces,
  output logic [OFFSET_WIDTH-1:0] o_tx_end,
  output logic                    o_tx_pad,
  output logic                    o_idle,

  input  logic i_req_stale,
  output logic o_req_sent,
  output logic o_req_dropped
);

  import bl_pkg::*;

  localparam int unsigned PAYLOAD = FLIT_PAYLOAD_BYTES;
  localparam int unsigned FILL_WIDTH = OFFSET_WIDTH + 1;
  localparam int unsigned PEND_WIDTH = 4;
  localparam int unsigned WORDS_WIDTH = 3;
  localparam int unsigned DRAIN_WIDTH = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned SLOT_SHIFT = 3;
  localparam logic [BUF_WIDTH-1:0] LAST_BUF = BUF_WIDTH'(FLITS - 1);

  // flit buffer state
  logic [FLITS-1:0] used_r;
  logic [FLITS-1:0] used_nxt;
  logic [FLITS-1:0] closed_r;
  logic [FLITS-1:0] closed_nxt;
  logic [FLITS-1:0][PEND_WIDTH-1:0] pend_r;
  logic [FLITS-1:0][PEND_WIDTH-1:0] pend_nxt;
  logic [FLITS-1:0][1:0] pieces_r;
  logic [FLITS-1:0][1:0] pieces_nxt;
  logic [FLITS-1:0][OFFSET_WIDTH-1:0] end_r;
  logic [FLITS-1:0][OFFSET_WIDTH-1:0] end_nxt;

  // open flit
  logic open_r;
  logic open_nxt;
  logic [BUF_WIDTH-1:0] cur_r;
  logic [BUF_WIDTH-1:0] cur_nxt;
  logic [BUF_WIDTH-1:0] next_buf;
  logic [OFFSET_WIDTH-1:0] fill_r;
  logic [OFFSET_WIDTH-1:0] fill_nxt;
  logic [1:0] open_pieces_r;
  logic [1:0] open_pieces_nxt;
  logic tunnel_r;
  logic tunnel_nxt;
  logic [BUF_WIDTH-1:0] tx_ptr_r;
  logic [BUF_WIDTH-1:0] tx_ptr_nxt;

  // flits that hold a tunnel request and nothing else
  logic [FLITS-1:0] request_r;
  logic [FLITS-1:0] request_nxt;
  logic skip;

  // drain after flush
  logic drain_r;
  logic drain_nxt;
  logic [DRAIN_WIDTH-1:0] drain_count_r;
  logic [DRAIN_WIDTH-1:0] drain_count_nxt;

  function automatic logic [BUF_WIDTH-1:0] buf_after(input logic [BUF_WIDTH-1:0] index);
    return (index == LAST_BUF) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [1:0] debt_after(input logic [1:0] debt, input logic [1:0] pieces);
    logic [2:0] sum;
    sum = {1'b0, debt} + {1'b0, pieces};
    return (sum > 3'd2) ? 2'(sum - 3'd2) : 2'd0;
  endfunction

  assign next_buf = buf_after(cur_r);

  // debt ahead of the open flit, as if the closed flits went back to back;
  // a flit starting this cycle is not yet in i_debt
  logic [1:0] debt_before;
  always_comb begin
    logic [BUF_WIDTH-1:0] index;
    debt_before = i_debt;
    index = tx_ptr_r;
    for (int i = 0; i < FLITS; i++) begin
      if (used_r[index] && closed_r[index]) begin
        debt_before = debt_after(debt_before, pieces_r[index]);
      end
      index = buf_after(index);
    end
  end

  // A request whose access has ended is never sent. Its flit is freed in turn
  // instead, which is why a tunnel request takes a flit of its own.
  assign skip = request_r[tx_ptr_r] && i_req_stale;

  // A buffer is free again in the cycle its flit starts. Its beat 1 is read in
  // the next cycle, which is safe because a header placed in a buffer that is
  // not open starts at offset 0, and read data lands two cycles after a grant.
  logic [FLITS-1:0] buf_free;

  always_comb begin
    for (int f = 0; f < FLITS; f++) begin
      buf_free[f] = !used_r[f] || ((i_tx_start || skip) && tx_ptr_r == BUF_WIDTH'(f));
    end
  end

  // grant fit
  logic [SEG_LEN_WIDTH-1:0] grant_len;
  logic grant_tunnel;
  logic grant_request;
  logic [OFFSET_WIDTH-1:0] base_fill;
  logic [1:0] base_pieces;
  logic [FILL_WIDTH-1:0] data_start;
  logic [FILL_WIDTH-1:0] data_end;
  logic straddle;
  logic piece_ok;
  logic room_ok;
  logic next_ok;
  logic fits;
  logic push_needed;
  logic take;
  logic take_stream;
  logic close_open;

  assign grant_len = i_grant_len;
  assign grant_tunnel = (i_grant_channel == CH_TUNNEL_REQ) || (i_grant_channel == CH_TUNNEL_RSP);
  assign grant_request = i_grant_channel == CH_TUNNEL_REQ;
  assign base_fill = open_r ? fill_r : '0;
  assign base_pieces = open_r ? open_pieces_r : '0;
  assign data_start = FILL_WIDTH'(base_fill) + FILL_WIDTH'(SEG_HDR_BYTES);
  assign data_end = data_start + FILL_WIDTH'(grant_len);
  assign straddle = data_end > FILL_WIDTH'(PAYLOAD);
  assign piece_ok = (base_pieces < 2'(MAX_PIECES_PER_FLIT))
      && ({1'b0, debt_before} + {1'b0, base_pieces} <= 3'd2);
  assign room_ok = open_r || buf_free[cur_r];
  assign next_ok = buf_free[next_buf];
  assign push_needed = (grant_len != '0) && (i_grant_discard || !grant_tunnel);

  always_comb begin
    fits = room_ok && piece_ok;
    if (grant_tunnel) begin
      fits = fits && !open_r;
    end else if (straddle) begin
      fits = fits && next_ok;
    end
  end

  // discards skip the drain because they return no data
  assign o_grant_ready = i_rst_n && (!push_needed || i_rd_push_ready)
      && (i_grant_discard || (!drain_r && fits));
  assign take = i_grant_valid && o_grant_ready;
  assign take_stream = take && !i_grant_discard;
  assign o_grant_tunnel_ok = !(open_r && tunnel_r) && !drain_r;

  // A partly filled flit is closed once it is the oldest and nothing joins it
  // this cycle, or when the waiting grant cannot join it. Tunnel segments open
  // a flit of their own at offset 0, which keeps their data off the byte shift
  // of the header lane.
  always_comb begin
    close_open = 1'b0;
    if (open_r && !take_stream) begin
      if (cur_r == tx_ptr_r) begin
        close_open = 1'b1;
      end
      if (i_grant_valid && !i_grant_discard && !drain_r && (!piece_ok || grant_tunnel)) begin
        close_open = 1'b1;
      end
    end
  end

  // read-window push
  assign o_rd_push = take && push_needed;
  assign o_rd_push_channel = i_grant_channel[$clog2(MAX_CHANNELS)-1:0];
  assign o_rd_push_word = i_grant_word;
  assign o_rd_push_len = grant_len;
  assign o_rd_push_discard = i_grant_discard;
  assign o_rd_push_tag = RD_TAG_WIDTH'({cur_r, data_start[OFFSET_WIDTH-1:0]});

  // segment header write
  assign o_hdr_write = take_stream;
  assign o_hdr_tunnel = grant_tunnel;
  assign o_hdr_buf = cur_r;
  assign o_hdr_offset = base_fill;

  // Words are counted in the buffer that holds their first byte. A word that
  // spills into the next buffer lands before the buffer it is counted in is
  // complete, and buffers are sent in order.
  logic [WORDS_WIDTH-1:0] words_all;
  logic [WORDS_WIDTH-1:0] words_here;
  logic [WORDS_WIDTH-1:0] words_next;
  logic [FILL_WIDTH-1:0] carry_fill;
  logic [1:0] new_pieces;
  logic more_ok;

  always_comb begin
    words_all = (grant_tunnel || grant_len == '0) ? '0
        : WORDS_WIDTH'((grant_len - 1'b1) >> SLOT_SHIFT) + 1'b1;
    if (straddle) begin
      words_here = WORDS_WIDTH'(PAYLOAD >> SLOT_SHIFT) - WORDS_WIDTH'(data_start >> SLOT_SHIFT);
    end else begin
      words_here = words_all;
    end
    words_next = words_all - words_here;
    carry_fill = data_end - FILL_WIDTH'(PAYLOAD);
    new_pieces = base_pieces + 1'b1;
    more_ok = (new_pieces < 2'(MAX_PIECES_PER_FLIT))
        && ({1'b0, debt_before} + {1'b0, new_pieces} <= 3'd2);
  end

  always_comb begin
    used_nxt = used_r;
    closed_nxt = closed_r;
    pieces_nxt = pieces_r;
    end_nxt = end_r;
    open_nxt = open_r;
    cur_nxt = cur_r;
    fill_nxt = fill_r;
    open_pieces_nxt = open_pieces_r;
    tunnel_nxt = tunnel_r;
    tx_ptr_nxt = tx_ptr_r;
    request_nxt = request_r;

    // returned words
    for (int f = 0; f < FLITS; f++) begin
      pend_nxt[f] = pend_r[f] - PEND_WIDTH'(i_ret_words[f]);
    end

    if (i_tx_start || skip) begin
      used_nxt[tx_ptr_r] = 1'b0;
      closed_nxt[tx_ptr_r] = 1'b0;
      request_nxt[tx_ptr_r] = 1'b0;
      tx_ptr_nxt = buf_after(tx_ptr_r);
    end

    if (close_open) begin
      closed_nxt[cur_r] = 1'b1;
      pieces_nxt[cur_r] = open_pieces_r;
      end_nxt[cur_r] = fill_r;
      open_nxt = 1'b0;
      cur_nxt = next_buf;
    end

    if (take_stream) begin
      used_nxt[cur_r] = 1'b1;
      pend_nxt[cur_r] = pend_nxt[cur_r] + PEND_WIDTH'(words_here);
      if (straddle) begin
        closed_nxt[cur_r] = 1'b1;
        pieces_nxt[cur_r] = new_pieces;
        end_nxt[cur_r] = OFFSET_WIDTH'(PAYLOAD);
        used_nxt[next_buf] = 1'b1;
        pend_nxt[next_buf] = pend_nxt[next_buf] + PEND_WIDTH'(words_next);
        cur_nxt = next_buf;
        fill_nxt = carry_fill[OFFSET_WIDTH-1:0];
        open_pieces_nxt = 2'd1;
        tunnel_nxt = 1'b0;
        open_nxt = 1'b1;
        // the carried data can fill the next flit on its own
        if (carry_fill > FILL_WIDTH'(SEG_HDR_LAST_OFFSET)) begin
          closed_nxt[next_buf] = 1'b1;
          pieces_nxt[next_buf] = 2'd1;
          end_nxt[next_buf] = carry_fill[OFFSET_WIDTH-1:0];
          open_nxt = 1'b0;
          cur_nxt = buf_after(next_buf);
        end
      end else if (data_end > FILL_WIDTH'(SEG_HDR_LAST_OFFSET) || !more_ok || grant_request) begin
        closed_nxt[cur_r] = 1'b1;
        pieces_nxt[cur_r] = new_pieces;
        end_nxt[cur_r] = data_end[OFFSET_WIDTH-1:0];
        request_nxt[cur_r] = grant_request;
        open_nxt = 1'b0;
        cur_nxt = next_buf;
      end else begin
        fill_nxt = data_end[OFFSET_WIDTH-1:0];
        open_pieces_nxt = new_pieces;
        tunnel_nxt = (open_r && tunnel_r) || grant_tunnel;
        open_nxt = 1'b1;
      end
    end
  end

  // returns of reads pushed before a flush are dropped until the window has been idle
  always_comb begin
    drain_nxt = drain_r;
    drain_count_nxt = drain_count_r;
    if (drain_r) begin
      if (!i_rd_idle) begin
        drain_count_nxt = '0;
      end else if (drain_count_r == DRAIN_WIDTH'(DRAIN_CYCLES - 1)) begin
        drain_nxt = 1'b0;
      end else begin
        drain_count_nxt = drain_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      used_r <= '0;
      closed_r <= '0;
      pend_r <= '0;
      pieces_r <= '0;
      end_r <= '0;
      open_r <= 1'b0;
      cur_r <= '0;
      fill_r <= '0;
      open_pieces_r <= '0;
      tunnel_r <= 1'b0;
      tx_ptr_r <= '0;
      request_r <= '0;
      drain_r <= 1'b1;
      drain_count_r <= '0;
    end else begin
      used_r <= used_nxt;
      closed_r <= closed_nxt;
      pend_r <= pend_nxt;
      pieces_r <= pieces_nxt;
      end_r <= end_nxt;
      open_r <= open_nxt;
      cur_r <= cur_nxt;
      fill_r <= fill_nxt;
      open_pieces_r <= open_pieces_nxt;
      tunnel_r <= tunnel_nxt;
      tx_ptr_r <= tx_ptr_nxt;
      request_r <= request_nxt;
      drain_r <= drain_nxt;
      drain_count_r <= drain_count_nxt;
    end
  end

  // oldest flit to the transmitter
  assign o_tx_buf = tx_ptr_r;
  assign o_tx_ready = used_r[tx_ptr_r] && closed_r[tx_ptr_r] && (pend_r[tx_ptr_r] == '0) && !skip;
  assign o_tx_pieces = pieces_r[tx_ptr_r];
  assign o_tx_end = end_r[tx_ptr_r];
  assign o_tx_pad = end_r[tx_ptr_r] <= OFFSET_WIDTH'(SEG_HDR_LAST_OFFSET);
  assign o_drain = drain_r;
  assign o_idle = (used_r == '0) && !drain_r;
  assign o_req_sent = i_tx_start && request_r[tx_ptr_r];
  assign o_req_dropped = skip;

`ifndef SYNTHESIS
  logic [FLITS-1:0] pend_over;

  always_comb begin
    for (int f = 0; f < FLITS; f++) begin
      pend_over[f] = pend_r[f] > PEND_WIDTH'(SEG_WORDS_MAX + MAX_PIECES_PER_FLIT - 1);
    end
  end

  buffer_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_r <= LAST_BUF && tx_ptr_r <= LAST_BUF);
  push_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_push |-> i_rd_push_ready);
  header_offset_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_write |-> o_hdr_offset <= OFFSET_WIDTH'(SEG_HDR_LAST_OFFSET));
  new_flit_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_write && (!open_r || o_hdr_tunnel) |-> o_hdr_offset == '0);
  pieces_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> open_pieces_r != 2'd0 && fill_r <= OFFSET_WIDTH'(SEG_HDR_LAST_OFFSET));
  pending_words_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_over == '0);
  start_only_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_start |-> o_tx_ready);
  open_flit_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> used_r[cur_r] && !closed_r[cur_r]);
  grant_length_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> i_grant_len <= SEG_LEN_WIDTH'(SEG_MAX_BYTES));
  for (genvar f = 0; f < FLITS; f++) begin : g_buf_check
    request_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        request_r[f] |-> used_r[f] && closed_r[f] && pieces_r[f] == 2'd1 && pend_r[f] == '0);
    returns_only_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || drain_r)
        i_ret_words[f] != '0 |-> used_r[f] && 32'(i_ret_words[f]) <= 32'(pend_r[f]));
  end
`endif

endmodule
