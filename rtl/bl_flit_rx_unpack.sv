module bl_flit_rx_unpack #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic                                  i_flush,
  input logic                                  i_commit,
  input logic                                  i_flit_load,
  input logic [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0] i_flit,

  output logic                                              o_piece_valid,
  output bl_pkg::seg_hdr_t                                  o_piece_hdr,
  output logic                                              o_piece_first,
  output logic                                              o_piece_last,
  output logic             [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0] o_piece_data,
  output logic             [bl_pkg::FLIT_PAYLOAD_BYTES-1:0] o_piece_mask,
  output logic             [    bl_pkg::SEG_LEN_WIDTH-1:0] o_piece_offset,

  output logic                                            o_tun_seg_valid,
  output bl_pkg::seg_hdr_t                                o_tun_seg_hdr,
  output logic             [bl_pkg::TUNNEL_SEG_WIDTH-1:0] o_tun_seg_data,

  output logic [1:0] o_proto_errors
);

  import bl_pkg::*;

  localparam int unsigned OFFSET_WIDTH = SEG_LEN_WIDTH;
  localparam int unsigned END_WIDTH = OFFSET_WIDTH + 1;
  localparam int unsigned HDR_WIDTH = SEG_HDR_BYTES * 8;
  localparam int unsigned WINDOW_WIDTH = HDR_WIDTH + TUNNEL_SEG_WIDTH;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned WORD_WIDTH = WORD_BYTES * 8;
  localparam int unsigned BYTE_SELECT_WIDTH = $clog2(WORD_BYTES);
  localparam int unsigned WORD_SELECT_WIDTH = OFFSET_WIDTH - BYTE_SELECT_WIDTH;
  localparam int unsigned PAYLOAD_WORDS = FLIT_PAYLOAD_BYTES / WORD_BYTES;
  localparam int unsigned SPAN_WORDS = (WORD_BYTES - 1 + WINDOW_WIDTH / 8 + WORD_BYTES - 1) / WORD_BYTES;
  localparam int unsigned SPAN_WIDTH = SPAN_WORDS * WORD_WIDTH;

  localparam logic [OFFSET_WIDTH-1:0] MAX_LENGTH = OFFSET_WIDTH'(SEG_MAX_BYTES);
  localparam logic [OFFSET_WIDTH-1:0] TUNNEL_MAX_LENGTH = OFFSET_WIDTH'(TUNNEL_SEG_BYTES);
  localparam logic [END_WIDTH-1:0] FIRST_DATA = END_WIDTH'(SEG_HDR_BYTES);
  localparam logic [END_WIDTH-1:0] FLIT_END = END_WIDTH'(FLIT_PAYLOAD_BYTES);
  localparam logic [END_WIDTH-1:0] LAST_HDR = END_WIDTH'(SEG_HDR_LAST_OFFSET);
  localparam logic [4:0] STREAM_LIMIT = 5'(NUM_CHANNELS);

  typedef logic [OFFSET_WIDTH-1:0] offset_t;
  typedef logic [END_WIDTH-1:0] end_t;
  typedef logic [FLIT_PAYLOAD_WIDTH-1:0] payload_t;

  function automatic logic header_bad(logic [4:0] channel, offset_t length);
    logic unknown_stream;
    logic unknown_other;
    unknown_stream = channel < CH_TUNNEL_REQ && channel >= STREAM_LIMIT;
    unknown_other  = channel > CH_TUNNEL_RSP && channel != CH_PAD;
    return unknown_stream || unknown_other || (channel != CH_PAD && length > MAX_LENGTH);
  endfunction

  function automatic logic is_tunnel(logic [4:0] channel);
    return channel == CH_TUNNEL_REQ || channel == CH_TUNNEL_RSP;
  endfunction

  // a tunnel segment must end in its flit and fit the tunnel width
  function automatic logic item_bad(logic [4:0] channel, offset_t length, end_t stop);
    return header_bad(channel, length) ||
      (is_tunnel(channel) && (stop > FLIT_END || length > TUNNEL_MAX_LENGTH));
  endfunction

  // byte b is set when b < bound, built from the two octal digits of the bound
  function automatic logic [FLIT_PAYLOAD_BYTES-1:0] below(offset_t bound);
    logic [7:0] high_above;
    logic [7:0] high_equal;
    logic [7:0] low_above;
    for (int digit = 0; digit < 8; digit++) begin
      high_above[digit] = bound[5:3] > 3'(digit);
      high_equal[digit] = bound[5:3] == 3'(digit);
      low_above[digit]  = bound[2:0] > 3'(digit);
    end
    for (int position = 0; position < FLIT_PAYLOAD_BYTES; position++) begin
      below[position] = high_above[position/8] || (high_equal[position/8] && low_above[position%8]);
    end
  endfunction

  // flit being walked and its position
  logic held_gclk;
  payload_t held_r;
  logic held_valid_r;
  offset_t position_r;

  // accepted flit still in the flit register
  logic waiting_r;
  logic waiting;

  // segment straddling into the next flit
  logic straddle_r;
  offset_t straddle_rest_r;

  // item at the walk position
  logic [PAYLOAD_WORDS-1:0] word_hot;
  logic [WORD_BYTES-1:0] byte_hot;
  logic [SPAN_WIDTH-1:0] span;
  logic [WINDOW_WIDTH-1:0] held_window;
  seg_hdr_t held_hdr;
  end_t held_start;
  end_t held_stop;
  logic held_pad;
  logic held_bad;
  logic held_item;

  // first item of the waiting flit
  seg_hdr_t first_hdr;
  end_t first_stop;
  logic first_pad;
  logic first_bad;
  logic take;

  // chosen item
  logic item_valid;
  logic item_continuation;
  seg_hdr_t item_hdr;
  end_t item_start;
  end_t item_stop;
  logic item_tunnel;
  logic item_fits;
  logic item_room;
  offset_t piece_start;
  offset_t piece_stop;
  logic [TUNNEL_SEG_WIDTH-1:0] tunnel_data;

  // piece registers
  logic piece_valid_r;
  seg_hdr_t hdr_out_r;
  logic first_r;
  logic last_r;
  offset_t start_r;
  offset_t stop_r;
  logic [1:0] proto_errors_r;

  // The header window is taken from the three words that hold it and then
  // from its first byte within them. Both selects are one-hot AND-OR terms,
  // which map to fewer cells than a binary shifter.
  always_comb begin
    for (int word = 0; word < PAYLOAD_WORDS; word++) begin
      word_hot[word] = position_r[OFFSET_WIDTH-1:BYTE_SELECT_WIDTH] == WORD_SELECT_WIDTH'(word);
    end
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      byte_hot[lane] = position_r[BYTE_SELECT_WIDTH-1:0] == BYTE_SELECT_WIDTH'(lane);
    end
  end

  always_comb begin
    span = '0;
    for (int word = 0; word < PAYLOAD_WORDS; word++) begin
      for (int slot = 0; slot < SPAN_WORDS && word + slot < PAYLOAD_WORDS; slot++) begin
        span[slot*WORD_WIDTH+:WORD_WIDTH] |=
            held_r[(word+slot)*WORD_WIDTH+:WORD_WIDTH] & {WORD_WIDTH{word_hot[word]}};
      end
    end
  end

  always_comb begin
    held_window = '0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      held_window |= span[lane*8+:WINDOW_WIDTH] & {WINDOW_WIDTH{byte_hot[lane]}};
    end
  end

  assign held_hdr = held_window[HDR_WIDTH-1:0];
  assign held_start = end_t'(position_r) + FIRST_DATA;
  assign held_stop = held_start + end_t'(held_hdr.length);
  assign held_pad = held_hdr.channel == CH_PAD;
  assign held_bad = !held_pad && item_bad(held_hdr.channel, held_hdr.length, held_stop);
  assign held_item = held_valid_r && !held_pad && !held_bad;

  // a flit starts with a header at offset 0 or with the rest of a straddling segment
  assign waiting = (waiting_r || i_commit) && !i_flush;
  assign take = waiting && !held_item;
  assign first_hdr = i_flit[HDR_WIDTH-1:0];
  assign first_stop = FIRST_DATA + end_t'(first_hdr.length);
  assign first_pad = first_hdr.channel == CH_PAD;
  assign first_bad = !first_pad && item_bad(first_hdr.channel, first_hdr.length, first_stop);

  // a continuation piece carries no header, so o_piece_hdr is undefined on it
  assign item_hdr = held_item ? held_hdr : first_hdr;
  assign item_continuation = !held_item && straddle_r;

  always_comb begin
    item_start = held_start;
    item_stop  = held_stop;
    if (item_continuation) begin
      item_start = '0;
      item_stop  = end_t'(straddle_rest_r);
    end else if (!held_item) begin
      item_start = FIRST_DATA;
      item_stop  = first_stop;
    end
  end

  assign item_valid = !i_flush &&
      (held_item || (take && (straddle_r || (!first_pad && !first_bad))));
  assign item_tunnel = !item_continuation && is_tunnel(item_hdr.channel);
  assign item_fits = item_stop <= FLIT_END;
  assign item_room = item_stop <= LAST_HDR;

  // a header at offset 53 leaves an empty first piece, reported at offset 0
  // where its data continues
  always_comb begin
    piece_start = offset_t'(item_start);
    piece_stop = item_fits ? offset_t'(item_stop) : offset_t'(FLIT_END);
    if (item_start == FLIT_END) begin
      piece_start = '0;
      piece_stop  = '0;
    end
  end

  // tunnel bytes from the window or the waiting flit, cleared past the length
  for (genvar position = 0; position < TUNNEL_SEG_BYTES; position++) begin : g_tunnel_data
    logic keep;
    assign keep = offset_t'(position) < item_hdr.length;
    assign tunnel_data[position*8+:8] =
        (held_window[HDR_WIDTH+position*8+:8] & {8{keep && held_item}}) |
        (i_flit[HDR_WIDTH+position*8+:8] & {8{keep && !held_item}});
  end

  // walk state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_valid_r <= 1'b0;
      position_r <= '0;
      waiting_r <= 1'b0;
      straddle_r <= 1'b0;
    end else begin
      waiting_r <= waiting && !take;
      held_valid_r <= item_valid && item_fits && item_room;
      position_r <= offset_t'(item_stop);
      if (item_valid && !item_fits) begin
        straddle_r <= 1'b1;
      end else if (item_valid && item_continuation) begin
        straddle_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_valid && !item_fits) begin
      straddle_rest_r <= offset_t'(item_stop - FLIT_END);
    end
  end

  // the flit moves out of the flit register when its first item is walked
  bl_clock_gate u_held_gate (
    .i_clk    (i_clk),
    .i_en     (take),
    .i_test_en(1'b0),
    .o_gclk   (held_gclk)
  );

  always_ff @(posedge held_gclk) begin
    held_r <= i_flit;
  end

  // piece registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      piece_valid_r  <= 1'b0;
      proto_errors_r <= '0;
    end else begin
      piece_valid_r <= item_valid && !item_tunnel;
      proto_errors_r <= 2'(held_valid_r && held_bad && !i_flush) +
          2'(take && !straddle_r && first_bad);
    end
  end

  always_ff @(posedge i_clk) begin
    hdr_out_r <= item_hdr;
    first_r <= !item_continuation;
    last_r <= item_continuation || item_fits;
    start_r <= piece_start;
    stop_r <= piece_stop;
  end

  // outputs
  assign o_piece_mask = below(stop_r) & ~below(start_r);

  assign o_piece_valid = piece_valid_r;
  assign o_piece_hdr = hdr_out_r;
  assign o_piece_first = first_r;
  assign o_piece_last = last_r;
  assign o_piece_data = held_r;
  assign o_piece_offset = start_r;

  // tunnel segments leave in the cycle they are walked, so their data needs no register
  assign o_tun_seg_valid = item_valid && item_tunnel;
  assign o_tun_seg_hdr = item_hdr;
  assign o_tun_seg_data = tunnel_data;

  assign o_proto_errors = proto_errors_r;

`ifndef SYNTHESIS
  logic segment_open_r;
  logic [1:0] held_tag_r;
  logic [1:0] piece_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      segment_open_r <= 1'b0;
    end else if (o_piece_valid) begin
      segment_open_r <= !o_piece_last;
    end
  end

  // flit identity, to check that piece data holds for the whole flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_tag_r  <= '0;
      piece_tag_r <= '0;
    end else begin
      held_tag_r  <= held_tag_r + 2'(take);
      piece_tag_r <= held_tag_r + 2'(take);
    end
  end

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flit_load && waiting |-> take)
  else
    $error("bl_flit_rx_unpack: accepted flit overwritten before it was walked, piece rule broken");

  a_piece_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_piece_valid && $past(
    o_piece_valid
  ) && piece_tag_r == $past(
    piece_tag_r
  ) |-> $stable(
    o_piece_data
  ));

  a_first_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_piece_valid |-> o_piece_first == !segment_open_r);

  a_continuation_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_piece_valid && !o_piece_first |-> o_piece_last);

  a_walk_in_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_valid_r |-> end_t'(position_r) <= LAST_HDR);

  a_tunnel_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tun_seg_valid |-> !item_continuation && item_fits);
`endif

endmodule
