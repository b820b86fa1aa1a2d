module tb_flit_rx_unpack;

  import bl_pkg::*;

  localparam int CHANNELS = 16;
  localparam int PHASE_SLOTS = 6000;
  localparam int HDR_POSITIONS = SEG_HDR_LAST_OFFSET + 1;

  typedef struct {
    seg_hdr_t hdr;
    int offset;
    byte unsigned data[$];
  } segment_t;

  typedef enum int {
    BAD_LENGTH,
    BAD_CHANNEL,
    BAD_TUNNEL_LENGTH,
    BAD_TUNNEL_END
  } malformed_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  logic commit;
  logic flit_load;
  logic [FLIT_PAYLOAD_WIDTH-1:0] flit;
  logic piece_valid;
  seg_hdr_t piece_hdr;
  logic piece_first;
  logic piece_last;
  logic [FLIT_PAYLOAD_WIDTH-1:0] piece_data;
  logic [FLIT_PAYLOAD_BYTES-1:0] piece_mask;
  logic [SEG_LEN_WIDTH-1:0] piece_offset;
  logic tun_valid;
  seg_hdr_t tun_hdr;
  logic [TUNNEL_SEG_WIDTH-1:0] tun_data;
  logic [1:0] proto_errors;

  bl_flit_rx_unpack #(
    .NUM_CHANNELS(CHANNELS)
  ) u_unpack (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_flush        (1'b0),
    .i_commit       (commit),
    .i_flit_load    (flit_load),
    .i_flit         (flit),
    .o_piece_valid  (piece_valid),
    .o_piece_hdr    (piece_hdr),
    .o_piece_first  (piece_first),
    .o_piece_last   (piece_last),
    .o_piece_data   (piece_data),
    .o_piece_mask   (piece_mask),
    .o_piece_offset (piece_offset),
    .o_tun_seg_valid(tun_valid),
    .o_tun_seg_hdr  (tun_hdr),
    .o_tun_seg_data (tun_data),
    .o_proto_errors (proto_errors)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // stimulus settings of the running phase
  int idle_percent;
  int small_percent;
  int tunnel_percent;
  int empty_percent;
  int malformed_percent;

  // transmitter model: piece debt and the segment stream
  segment_t expected[$];
  segment_t next_segment;
  bit next_ready = 1'b0;
  segment_t straddle;
  int straddle_sent;
  int straddle_rest = 0;
  int debt = 0;
  int injected = 0;
  bit closing = 1'b0;

  // what the stimulus covered
  bit stream_at[HDR_POSITIONS];
  bit tunnel_at[HDR_POSITIONS];
  int continuations = 0;
  int empty_first_pieces = 0;
  int empty_flits = 0;
  int debt_one_flits = 0;

  function automatic bit is_tunnel(logic [4:0] channel);
    return channel == CH_TUNNEL_REQ || channel == CH_TUNNEL_RSP;
  endfunction

  function automatic segment_t make_segment();
    segment_t segment;
    int length;
    segment.hdr = '0;
    if ($urandom_range(99) < tunnel_percent) begin
      segment.hdr.channel = $urandom_range(1) ? CH_TUNNEL_REQ : CH_TUNNEL_RSP;
      length = $urandom_range(TUNNEL_SEG_BYTES);
    end else begin
      segment.hdr.channel = 5'($urandom_range(CHANNELS - 1));
      length = $urandom_range(99) < small_percent ? $urandom_range(8) :
          $urandom_range(SEG_MAX_BYTES);
    end
    segment.hdr.length = SEG_LEN_WIDTH'(length);
    segment.hdr.sop = 1'($urandom);
    segment.hdr.eop = 1'($urandom);
    segment.hdr.tuser = 4'($urandom);
    segment.hdr.pool = 1'($urandom);
    for (int k = 0; k < length; k++) begin
      segment.data.push_back(8'($urandom));
    end
    return segment;
  endfunction

  // a header that the receiver must treat as the start of padding
  function automatic seg_hdr_t make_malformed(int position);
    seg_hdr_t hdr;
    malformed_e kind;
    hdr = seg_hdr_t'($urandom);
    kind = malformed_e'($urandom_range(3));
    if (kind == BAD_TUNNEL_END && position + SEG_HDR_BYTES + TUNNEL_SEG_BYTES <= FLIT_PAYLOAD_BYTES) begin
      kind = BAD_TUNNEL_LENGTH;
    end
    case (kind)
      BAD_LENGTH: begin
        hdr.channel = 5'($urandom_range(CHANNELS - 1));
        hdr.length = SEG_LEN_WIDTH'($urandom_range(SEG_MAX_BYTES + 1, 63));
      end
      BAD_CHANNEL: begin
        hdr.channel = 5'($urandom_range(int'(CH_TUNNEL_RSP) + 1, int'(CH_PAD) - 1));
      end
      BAD_TUNNEL_LENGTH: begin
        hdr.channel = CH_TUNNEL_REQ;
        hdr.length = SEG_LEN_WIDTH'($urandom_range(TUNNEL_SEG_BYTES + 1, 63));
      end
      default: begin
        hdr.channel = CH_TUNNEL_RSP;
        hdr.length = SEG_LEN_WIDTH'($urandom_range(FLIT_PAYLOAD_BYTES - SEG_HDR_BYTES - position + 1,
                                                   TUNNEL_SEG_BYTES));
      end
    endcase
    return hdr;
  endfunction

  function automatic seg_hdr_t make_padding();
    seg_hdr_t hdr;
    hdr = seg_hdr_t'($urandom);
    hdr.channel = CH_PAD;
    return hdr;
  endfunction

  // one DATA flit under the piece rule; unused bytes are random
  function automatic int build_flit(output logic [FLIT_PAYLOAD_WIDTH-1:0] payload);
    int position;
    int pieces;
    int allowed;
    position = 0;
    pieces = 0;
    allowed = 3 - debt;
    for (int b = 0; b < FLIT_PAYLOAD_BYTES; b++) begin
      payload[b*8+:8] = 8'($urandom);
    end
    if (straddle_rest == 0 && $urandom_range(99) < empty_percent) begin
      payload[SEG_HDR_BYTES*8-1:0] = make_padding();
      empty_flits++;
      return 0;
    end
    if (straddle_rest > 0) begin
      for (int k = 0; k < straddle_rest; k++) begin
        payload[k*8+:8] = straddle.data[straddle_sent+k];
      end
      position = straddle_rest;
      straddle_rest = 0;
      pieces = 1;
      continuations++;
    end
    while (position <= SEG_HDR_LAST_OFFSET && pieces < allowed && !closing) begin
      int length;
      int first;
      if ($urandom_range(99) < malformed_percent) begin
        payload[position*8+:SEG_HDR_BYTES*8] = make_malformed(position);
        injected++;
        return pieces;
      end
      if (!next_ready) begin
        next_segment = make_segment();
        next_ready = 1'b1;
      end
      length = next_segment.data.size();
      if (is_tunnel(
          next_segment.hdr.channel
        ) && position + SEG_HDR_BYTES + length > FLIT_PAYLOAD_BYTES) begin
        break;
      end
      payload[position*8+:SEG_HDR_BYTES*8] = next_segment.hdr;
      next_segment.offset = (position + SEG_HDR_BYTES) % FLIT_PAYLOAD_BYTES;
      expected.push_back(next_segment);
      next_ready = 1'b0;
      pieces++;
      if (is_tunnel(next_segment.hdr.channel)) begin
        tunnel_at[position] = 1'b1;
      end else begin
        stream_at[position] = 1'b1;
      end
      first = FLIT_PAYLOAD_BYTES - position - SEG_HDR_BYTES;
      if (length > first) begin
        if (first == 0) begin
          empty_first_pieces++;
        end
        for (int k = 0; k < first; k++) begin
          payload[(position+SEG_HDR_BYTES+k)*8+:8] = next_segment.data[k];
        end
        straddle = next_segment;
        straddle_sent = first;
        straddle_rest = length - first;
        position = FLIT_PAYLOAD_BYTES;
      end else begin
        for (int k = 0; k < length; k++) begin
          payload[(position+SEG_HDR_BYTES+k)*8+:8] = next_segment.data[k];
        end
        position += SEG_HDR_BYTES + length;
      end
    end
    if (position <= SEG_HDR_LAST_OFFSET) begin
      payload[position*8+:SEG_HDR_BYTES*8] = make_padding();
    end
    return pieces;
  endfunction

  // flit slots of two cycles: beat 0 (and the check of the previous flit),
  // then beat 1, at whose end the flit register loads
  bit sent_r = 1'b0;
  logic [FLIT_PAYLOAD_WIDTH-1:0] sent_payload_r;

  task automatic slot(input bit allow);
    logic [FLIT_PAYLOAD_WIDTH-1:0] payload;
    int pieces;
    bit send;
    @(posedge clk);
    #1;
    flit_load = 1'b0;
    commit = sent_r;
    if (sent_r) begin
      flit = sent_payload_r;
    end
    send = allow && $urandom_range(99) >= idle_percent;
    payload = '0;
    if (send) begin
      pieces = build_flit(payload);
      debt = debt + pieces - 2;
      if (debt < 0) begin
        debt = 0;
      end
      if (debt == 1) begin
        debt_one_flits++;
      end
    end else begin
      debt = debt > 2 ? debt - 2 : 0;
    end
    @(posedge clk);
    #1;
    commit = 1'b0;
    flit_load = send;
    sent_r = send;
    sent_payload_r = payload;
  endtask

  task automatic phase(input string name, input int idle_share, input int small_share,
                       input int tunnel_share, input int empty_share, input int malformed_share);
    idle_percent = idle_share;
    small_percent = small_share;
    tunnel_percent = tunnel_share;
    empty_percent = empty_share;
    malformed_percent = malformed_share;
    for (int s = 0; s < PHASE_SLOTS; s++) begin
      slot(1'b1);
    end
    $display("phase %-12s cycle %-7d segments left %0d", name, cycle, expected.size());
  endtask

  // delivered pieces and tunnel segments against the model
  int delivered = 0;
  int tunnels = 0;
  int tunnel_beside_piece = 0;
  int proto_seen = 0;
  bit open = 1'b0;
  int open_offset;
  byte unsigned got[SEG_MAX_BYTES];
  bit got_valid[SEG_MAX_BYTES];

  always @(posedge clk) begin
    if (rst_n) begin
      proto_seen += int'(proto_errors);
    end
    if (rst_n && piece_valid) begin
      if (piece_first) begin
        if (open) begin
          fail("segment started while another is open");
        end
        if (expected.size() == 0) begin
          fail("piece with no segment outstanding");
        end else if (piece_hdr != expected[0].hdr) begin
          fail($sformatf("header %h delivered, %h expected", piece_hdr, expected[0].hdr));
        end else if (int'(piece_offset) != expected[0].offset) begin
          fail($sformatf("data offset %0d, %0d expected", piece_offset, expected[0].offset));
        end
        open = 1'b1;
        open_offset = int'(piece_offset);
        foreach (got_valid[k]) begin
          got_valid[k] = 1'b0;
        end
      end else if (!open) begin
        fail("continuation piece without an open segment");
      end
      for (int b = 0; b < FLIT_PAYLOAD_BYTES; b++) begin
        if (piece_mask[b] && expected.size() != 0) begin
          int k;
          k = (b - open_offset + FLIT_PAYLOAD_BYTES) % FLIT_PAYLOAD_BYTES;
          if (got_valid[k] || k >= expected[0].data.size()) begin
            fail($sformatf("segment byte %0d delivered twice or past the length", k));
          end else begin
            got_valid[k] = 1'b1;
            got[k] = piece_data[b*8+:8];
          end
        end
      end
      if (piece_last && open && expected.size() != 0) begin
        for (int k = 0; k < expected[0].data.size(); k++) begin
          if (!got_valid[k] || got[k] != expected[0].data[k]) begin
            fail($sformatf("segment %0d byte %0d wrong", delivered, k));
            break;
          end
        end
        void'(expected.pop_front());
        delivered++;
        open = 1'b0;
      end
    end
    // a tunnel segment is presented in its walk cycle, beside the piece
    // walked the cycle before, so the piece above was checked first
    if (rst_n && tun_valid && piece_valid) begin
      tunnel_beside_piece++;
    end
    if (rst_n && tun_valid) begin
      if (open || expected.size() == 0 || tun_hdr != expected[0].hdr) begin
        fail($sformatf("tunnel segment %h not expected here", tun_hdr));
      end else begin
        for (int k = 0; k < TUNNEL_SEG_BYTES; k++) begin
          byte unsigned want;
          want = k < expected[0].data.size() ? expected[0].data[k] : 8'h00;
          if (tun_data[k*8+:8] != want) begin
            fail($sformatf("tunnel byte %0d is %h, %h expected", k, tun_data[k*8+:8], want));
          end
        end
        void'(expected.pop_front());
        delivered++;
        tunnels++;
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    commit = 1'b0;
    flit_load = 1'b0;
    flit = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    phase("gaps", 30, 80, 10, 0, 0);
    phase("back to back", 0, 80, 10, 0, 0);
    phase("tunnel", 5, 60, 60, 0, 0);
    phase("long", 10, 10, 10, 0, 0);
    phase("empty flits", 5, 70, 10, 10, 0);
    phase("malformed", 5, 70, 20, 0, 4);

    // drain: send the rest of a straddling segment, then empty slots until
    // the last flit has been walked and presented
    closing = 1'b1;
    idle_percent = 0;
    malformed_percent = 0;
    empty_percent = 0;
    repeat (2) begin
      slot(1'b1);
    end
    repeat (4) begin
      slot(1'b0);
    end
    if (expected.size() != 0) begin
      fail($sformatf("%0d segments never delivered", expected.size()));
    end
    if (proto_seen != injected) begin
      fail($sformatf(
           "%0d protocol errors reported, %0d malformed headers sent", proto_seen, injected));
    end
    for (int p = 0; p < HDR_POSITIONS; p++) begin
      if (!stream_at[p]) begin
        fail($sformatf("no stream header sent at offset %0d", p));
      end
      if (!tunnel_at[p]) begin
        fail($sformatf("no tunnel header sent at offset %0d", p));
      end
    end
    if (continuations == 0 || empty_first_pieces == 0 || empty_flits == 0 ||
        tunnel_beside_piece == 0) begin
      fail("a flit shape was never sent");
    end
    $display("RESULT segments %0d", delivered);
    $display("RESULT tunnel_segments %0d", tunnels);
    $display("RESULT tunnel_beside_piece %0d", tunnel_beside_piece);
    $display("RESULT continuations %0d", continuations);
    $display("RESULT empty_first_pieces %0d", empty_first_pieces);
    $display("RESULT empty_flits %0d", empty_flits);
    $display("RESULT malformed %0d", injected);
    $display("RESULT flits_at_debt_one %0d", debt_one_flits);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
