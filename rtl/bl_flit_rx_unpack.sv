module bl_flit_rx_unpack #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic                                  i_flush,
  input logic                                  i_commit,
  input logic [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0] i_payload,

  output logic                                              o_piece_valid,
  output bl_pkg::seg_hdr_t                                  o_piece_hdr,
  output logic                                              o_piece_first,
  output logic                                              o_piece_last,
  output logic             [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0] o_piece_data,
  output logic             [bl_pkg::FLIT_PAYLOAD_BYTES-1:0] o_piece_mask,

  output logic                                            o_tun_seg_valid,
  output bl_pkg::seg_hdr_t                                o_tun_seg_hdr,
  output logic             [bl_pkg::TUNNEL_SEG_WIDTH-1:0] o_tun_seg_data,

  output logic o_proto_error
);

  import bl_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OFFSET_WIDTH = 6;
  localparam int unsigned ROTATE_STAGES = 6;
  localparam int unsigned HDR_WIDTH = SEG_HDR_BYTES * 8;
  localparam int unsigned HDR_POSITIONS = SEG_HDR_LAST_OFFSET + 1;

  localparam logic [OFFSET_WIDTH-1:0] FLIT_BYTES = OFFSET_WIDTH'(FLIT_PAYLOAD_BYTES);
  localparam logic [OFFSET_WIDTH-1:0] FIRST_DATA = OFFSET_WIDTH'(SEG_HDR_BYTES);
  localparam logic [OFFSET_WIDTH-1:0] FIRST_ROOM = OFFSET_WIDTH'(SEG_HDR_LAST_OFFSET);
  localparam logic [OFFSET_WIDTH-1:0] TAIL_START = OFFSET_WIDTH'(HDR_POSITIONS);
  localparam logic [OFFSET_WIDTH-1:0] MAX_LENGTH = OFFSET_WIDTH'(SEG_MAX_BYTES);
  localparam logic [OFFSET_WIDTH-1:0] TUNNEL_MAX_LENGTH = OFFSET_WIDTH'(TUNNEL_SEG_BYTES);
  localparam logic [4:0] STREAM_LIMIT = 5'(NUM_CHANNELS);

  typedef logic [OFFSET_WIDTH-1:0] offset_t;
  typedef logic [FLIT_PAYLOAD_WIDTH-1:0] payload_t;

  function automatic logic header_bad(logic [4:0] channel, offset_t length);
    logic unknown_stream;
    logic unknown_other;
    unknown_stream = channel < CH_TUNNEL_REQ && channel >= STREAM_LIMIT;
    unknown_other  = channel > CH_TUNNEL_RSP && channel != CH_PAD;
    return unknown_stream || unknown_other || (channel != CH_PAD && length > MAX_LENGTH);
  endfunction

  // flit queue, entry 0 is unpacked
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic [COUNT_WIDTH-1:0] count_after_pop;
  payload_t queue0_r;
  payload_t queue1_r;
  logic queue0_load;
  logic queue0_from_queue1;
  logic queue1_load;
  logic queue0_gclk;
  logic queue1_gclk;

  // current item
  logic start_r;
  logic start_nxt;
  seg_hdr_t item_hdr_r;
  seg_hdr_t item_hdr_nxt;
  offset_t data_start_r;
  offset_t data_start_nxt;
  offset_t room_r;
  offset_t room_nxt;
  logic straddle_r;
  logic straddle_nxt;
  seg_hdr_t straddle_hdr_r;
  seg_hdr_t straddle_hdr_nxt;
  offset_t straddle_start_r;
  offset_t straddle_start_nxt;
  offset_t straddle_done_r;
  offset_t straddle_done_nxt;

  // step
  logic active;
  logic continuation;
  seg_hdr_t hdr;
  offset_t length;
  logic tunnel;
  logic fits;
  logic item_pad;
  logic tunnel_bad;
  logic item_bad;
  logic emit;
  logic last;
  offset_t piece_end;
  logic at_tail;
  seg_hdr_t next_hdr;
  logic next_bad;
  logic flit_done;
  logic pop;
  logic new_head;
  seg_hdr_t new_head_hdr;
  offset_t rotate;
  offset_t mask_low;
  offset_t mask_high;
  payload_t rotate_stage[ROTATE_STAGES+1];
  logic [FLIT_PAYLOAD_BYTES-1:0] mask;

  // outputs
  logic piece_valid_r;
  logic tun_valid_r;
  logic first_r;
  logic last_r;
  logic proto_error_r;
  seg_hdr_t out_hdr_r;
  payload_t out_data_r;
  logic [FLIT_PAYLOAD_BYTES-1:0] out_mask_r;
  logic out_gclk;

  // head item
  assign active = count_r != '0 && !i_flush;
  assign continuation = start_r && straddle_r;
  assign hdr = continuation ? straddle_hdr_r : item_hdr_r;
  assign length = hdr.length;
  assign tunnel = hdr.channel == CH_TUNNEL_REQ || hdr.channel == CH_TUNNEL_RSP;
  assign fits = length <= room_r;

  assign item_pad = !continuation && hdr.channel == CH_PAD;

  // tunnel segments that straddle or overrun the tunnel width are malformed
  assign tunnel_bad = tunnel && (!fits || length > TUNNEL_MAX_LENGTH);
  assign item_bad = !continuation && (header_bad(hdr.channel, length) || tunnel_bad);
  assign emit = active && !item_pad && !item_bad;
  assign last = continuation || fits;

  // next header, looked up ahead so that padding costs no cycle
  assign piece_end = continuation ? length - straddle_done_r : data_start_r + length;
  assign at_tail = piece_end >= TAIL_START;

  // a shifter pruned to the header width is far smaller than a 54-way select
  assign next_hdr = HDR_WIDTH'(queue0_r >> {piece_end, 3'b000});

  assign next_bad = header_bad(next_hdr.channel, next_hdr.length);
  assign flit_done = !emit || !last || at_tail || next_hdr.channel == CH_PAD || next_bad;
  assign pop = active && flit_done;

  // queue
  assign count_after_pop = count_r - COUNT_WIDTH'(pop);
  assign queue0_from_queue1 = pop && count_r == COUNT_WIDTH'(2);
  assign queue0_load = queue0_from_queue1 || (i_commit && count_after_pop == '0);
  assign queue1_load = i_commit && count_after_pop == COUNT_WIDTH'(1);
  assign count_nxt = i_flush ? '0 : count_after_pop + COUNT_WIDTH'(i_commit);
  assign new_head = queue0_load;
  assign new_head_hdr = queue0_from_queue1 ? queue1_r[HDR_WIDTH-1:0] : i_payload[HDR_WIDTH-1:0];

  bl_clock_gate u_queue0_gate (
    .i_clk    (i_clk),
    .i_en     (queue0_load),
    .i_test_en(1'b0),
    .o_gclk   (queue0_gclk)
  );

  bl_clock_gate u_queue1_gate (
    .i_clk    (i_clk),
    .i_en     (queue1_load),
    .i_test_en(1'b0),
    .o_gclk   (queue1_gclk)
  );

  always_ff @(posedge queue0_gclk) begin
    queue0_r <= queue0_from_queue1 ? queue1_r : i_payload;
  end

  always_ff @(posedge queue1_gclk) begin
    queue1_r <= i_payload;
  end

  // item and straddle state
  always_comb begin
    start_nxt = start_r;
    item_hdr_nxt = item_hdr_r;
    data_start_nxt = data_start_r;
    room_nxt = room_r;
    if (new_head) begin
      start_nxt = 1'b1;
      item_hdr_nxt = new_head_hdr;
      data_start_nxt = FIRST_DATA;
      room_nxt = FIRST_ROOM;
    end else if (pop) begin
      start_nxt = 1'b1;
    end else if (active) begin
      start_nxt = 1'b0;
      item_hdr_nxt = next_hdr;
      data_start_nxt = piece_end + FIRST_DATA;
      room_nxt = FIRST_ROOM - piece_end;
    end
    if (i_flush) begin
      start_nxt = 1'b1;
    end
  end

  always_comb begin
    straddle_nxt = straddle_r;
    straddle_hdr_nxt = straddle_hdr_r;
    straddle_start_nxt = straddle_start_r;
    straddle_done_nxt = straddle_done_r;
    if (emit && !last) begin
      straddle_nxt = 1'b1;
      straddle_hdr_nxt = hdr;
      straddle_start_nxt = data_start_r;
      straddle_done_nxt = room_r;
    end else if (emit && continuation) begin
      straddle_nxt = 1'b0;
    end
    if (i_flush) begin
      straddle_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      start_r <= 1'b1;
      item_hdr_r <= '0;
      data_start_r <= FIRST_DATA;
      room_r <= FIRST_ROOM;
      straddle_r <= 1'b0;
      straddle_hdr_r <= '0;
      straddle_start_r <= '0;
      straddle_done_r <= '0;
    end else begin
      count_r <= count_nxt;
      start_r <= start_nxt;
      item_hdr_r <= item_hdr_nxt;
      data_start_r <= data_start_nxt;
      room_r <= room_nxt;
      straddle_r <= straddle_nxt;
      straddle_hdr_r <= straddle_hdr_nxt;
      straddle_start_r <= straddle_start_nxt;
      straddle_done_r <= straddle_done_nxt;
    end
  end

  // segment alignment, one shared rotator
  assign rotate = continuation ? straddle_start_r : data_start_r;
  assign rotate_stage[0] = queue0_r;

  for (genvar stage = 0; stage < ROTATE_STAGES; stage++) begin : g_rotate
    localparam int unsigned STEP = ((1 << stage) % FLIT_PAYLOAD_BYTES) * 8;
    assign rotate_stage[stage+1] = rotate[stage] ?
        {rotate_stage[stage][STEP-1:0], rotate_stage[stage][FLIT_PAYLOAD_WIDTH-1:STEP]} :
        rotate_stage[stage];
  end

  // byte mask in segment order
  assign mask_low  = continuation ? straddle_done_r : '0;
  assign mask_high = (fits || continuation) ? length : room_r;

  always_comb begin
    for (int position = 0; position < FLIT_PAYLOAD_BYTES; position++) begin
      mask[position] = offset_t'(position) >= mask_low && offset_t'(position) < mask_high;
    end
  end

  // piece register
  bl_clock_gate u_out_gate (
    .i_clk    (i_clk),
    .i_en     (emit),
    .i_test_en(1'b0),
    .o_gclk   (out_gclk)
  );

  always_ff @(posedge out_gclk) begin
    out_hdr_r  <= hdr;
    out_data_r <= rotate_stage[ROTATE_STAGES];
    out_mask_r <= mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      piece_valid_r <= 1'b0;
      tun_valid_r <= 1'b0;
      first_r <= 1'b0;
      last_r <= 1'b0;
      proto_error_r <= 1'b0;
    end else begin
      piece_valid_r <= emit && !tunnel;
      tun_valid_r <= emit && tunnel;
      first_r <= !continuation;
      last_r <= last;
      proto_error_r <= active && (item_bad || (emit && last && !at_tail && next_bad));
    end
  end

  assign o_piece_valid = piece_valid_r;
  assign o_piece_hdr = out_hdr_r;
  assign o_piece_first = first_r;
  assign o_piece_last = last_r;
  assign o_piece_data = out_data_r;
  assign o_piece_mask = out_mask_r;

  assign o_tun_seg_valid = tun_valid_r;
  assign o_tun_seg_hdr = out_hdr_r;
  for (genvar position = 0; position < TUNNEL_SEG_BYTES; position++) begin : g_tun_data
    assign o_tun_seg_data[position*8+:8] = out_data_r[position*8+:8] & {8{out_mask_r[position]}};
  end

  assign o_proto_error = proto_error_r;

`ifndef SYNTHESIS
  logic segment_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      segment_open_r <= 1'b0;
    end else if (o_piece_valid) begin
      segment_open_r <= !o_piece_last;
    end
  end

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> count_after_pop < COUNT_WIDTH'(QUEUE_DEPTH))
  else $error("bl_flit_rx_unpack: flit queue overflow, piece rule broken");

  a_one_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_piece_valid && o_tun_seg_valid));

  a_first_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_piece_valid |-> o_piece_first == !segment_open_r);

  a_continuation_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_piece_valid && !o_piece_first |-> o_piece_last);

  a_item_in_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active && !start_r |-> data_start_r <= FLIT_BYTES);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_WIDTH'(QUEUE_DEPTH));
`endif

endmodule
