module tb_gbn;

  import bl_pkg::*;

  localparam int CHANNELS = 16;
  localparam int SEQ_MOD = 1 << SEQ_WIDTH;
  localparam int REGION = SEGBUF_REGION_WORDS;
  localparam int REGION_LIMIT = 24;
  localparam int WINDOW_ENTRIES = 4;
  localparam int READ_DELAY = 2;
  localparam int MAX_LATENCY = 64;
  localparam int DRAIN_LIMIT = 40000;
  localparam int TIME_WAIT_LIMIT = 72;
  localparam int REPLAY_TIMEOUT = 512;
  localparam int REPLAY_LIMIT = 4;

  typedef struct {
    seg_hdr_t   hdr;
    logic [7:0] bytes[SEG_MAX_BYTES];
  } segment_t;

  typedef struct {
    int channel;
    int word;
    int length;
    int tag;
    int next_word;
    int ready_cycle;
  } read_entry_t;

  logic clk = 1'b0;
  logic rst_n;
  logic [TIME_WIDTH-1:0] now;
  int cycle;

  always #5 clk = !clk;

  // side A transmitter, fed by the scheduler and segment-buffer models
  logic grant_valid;
  logic grant_ready;
  logic grant_tunnel_ok;
  seg_hdr_t grant_hdr;
  logic [$clog2(REGION)-1:0] grant_word;
  logic rd_push;
  logic [$clog2(MAX_CHANNELS)-1:0] rd_push_channel;
  logic [$clog2(REGION)-1:0] rd_push_word;
  logic [SEG_LEN_WIDTH-1:0] rd_push_len;
  logic rd_push_discard;
  logic [RD_TAG_WIDTH-1:0] rd_push_tag;
  logic rd_push_ready;
  logic rd_idle;
  logic [SEGBUF_BANKS-1:0] rd_valid;
  logic [SEGBUF_BANKS-1:0][63:0] rd_data;
  logic [SEGBUF_BANKS-1:0][RD_TAG_WIDTH-1:0] rd_tag;
  logic [SEGBUF_BANKS-1:0][2:0] rd_word;
  logic [SEGBUF_BANKS-1:0][3:0] rd_bytes;

  // link control, shared by both sides as bl_link would drive them
  link_state_e link_state;
  logic tx_enable;
  logic rx_enable;
  logic [1:0] init_req;
  logic [1:0] init_sent;
  logic [1:0] resume;
  logic [1:0][WIRE_SEQ_WIDTH-1:0] resume_seq;
  logic [1:0] replay_pulse;
  logic [1:0] replay_limit_pulse;
  logic [1:0] tx_idle;
  logic [15:0] replay_timeout;
  logic [3:0] replay_limit;
  credit_vec_t [1:0] local_credit;
  limits_t limits;

  // per side: index 0 is A, 1 is B
  logic [1:0] tx_valid;
  logic [1:0][PHY_WIDTH-1:0] tx_data;
  logic [1:0] rx_valid;
  logic [1:0][PHY_WIDTH-1:0] rx_data;
  logic [1:0][WIRE_SEQ_WIDTH-1:0] ack_seq;
  logic [1:0] nak_pending;
  logic [1:0] nak_sent;
  logic [1:0] ack_resend;
  logic [1:0] peer_ack_valid;
  logic [1:0][WIRE_SEQ_WIDTH-1:0] peer_ack;
  logic [1:0] peer_nak;
  credit_vec_t [1:0] peer_credit;
  logic [1:0] init_valid;
  init_msg_t [1:0] init_msg;
  logic [1:0] time_valid;
  time_msg_t [1:0] time_msg_rx;
  logic [1:0][TIME_WIDTH-1:0] time_capture;
  logic [1:0] crc_error;
  logic [1:0] seq_error;
  logic [1:0] dup_flit;
  logic [1:0] proto_error;

  logic piece_valid;
  seg_hdr_t piece_hdr;
  logic piece_first;
  logic piece_last;
  logic [FLIT_PAYLOAD_WIDTH-1:0] piece_data;
  logic [FLIT_PAYLOAD_BYTES-1:0] piece_mask;
  logic [SEG_LEN_WIDTH-1:0] piece_offset;

  logic time_req;
  time_msg_t time_msg_tx;
  logic time_sent;
  logic [TIME_WIDTH-1:0] time_stamp;

  bl_flit_tx u_a_tx (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_grant_valid    (grant_valid),
    .o_grant_ready    (grant_ready),
    .o_grant_tunnel_ok(grant_tunnel_ok),
    .i_grant_hdr      (grant_hdr),
    .i_grant_word     (grant_word),
    .i_grant_discard  (1'b0),
    .i_grant_data     ('0),
    .i_tun_req_stale  (1'b0),
    .o_tun_req_sent   (),
    .o_tun_req_dropped(),
    .o_rd_push        (rd_push),
    .o_rd_push_channel(rd_push_channel),
    .o_rd_push_word   (rd_push_word),
    .o_rd_push_len    (rd_push_len),
    .o_rd_push_discard(rd_push_discard),
    .o_rd_push_tag    (rd_push_tag),
    .i_rd_push_ready  (rd_push_ready),
    .i_rd_idle        (rd_idle),
    .i_rd_valid       (rd_valid),
    .i_rd_data        (rd_data),
    .i_rd_tag         (rd_tag),
    .i_rd_word        (rd_word),
    .i_rd_bytes       (rd_bytes),
    .i_rx_ack_seq     (ack_seq[0]),
    .i_rx_nak_pending (nak_pending[0]),
    .o_rx_nak_sent    (nak_sent[0]),
    .i_rx_ack_resend  (ack_resend[0]),
    .i_peer_ack_valid (peer_ack_valid[0]),
    .i_peer_ack       (peer_ack[0]),
    .i_peer_nak       (peer_nak[0]),
    .i_local_credit   (local_credit[0]),
    .i_link_state     (link_state),
    .i_tx_enable      (tx_enable),
    .i_phy_trained    (1'b1),
    .i_init_req       (init_req[0]),
    .i_init_fresh     (1'b0),
    .i_init_seen      (1'b1),
    .i_init_heard     (1'b1),
    .i_local_limits   (limits),
    .o_init_sent      (init_sent[0]),
    .i_flush          (1'b0),
    .i_resume         (resume[0]),
    .i_resume_seq     (resume_seq[0]),
    .o_replay_limit   (replay_limit_pulse[0]),
    .o_replay         (replay_pulse[0]),
    .o_tx_idle        (tx_idle[0]),
    .i_time           (now),
    .i_time_req       (time_req),
    .i_time_msg       (time_msg_tx),
    .o_time_sent      (time_sent),
    .o_time_stamp     (time_stamp),
    .i_replay_timeout (replay_timeout),
    .i_replay_limit   (replay_limit),
    .i_ack_refresh    (16'd256),
    .o_phy_tx_valid   (tx_valid[0]),
    .o_phy_tx_data    (tx_data[0])
  );

  // the return path sends no DATA and no TIME
  bl_flit_tx #(
    .TIME_EN(1'b0)
  ) u_b_tx (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_grant_valid    (1'b0),
    .o_grant_ready    (),
    .o_grant_tunnel_ok(),
    .i_grant_hdr      ('0),
    .i_grant_word     ('0),
    .i_grant_discard  (1'b0),
    .i_grant_data     ('0),
    .i_tun_req_stale  (1'b0),
    .o_tun_req_sent   (),
    .o_tun_req_dropped(),
    .o_rd_push        (),
    .o_rd_push_channel(),
    .o_rd_push_word   (),
    .o_rd_push_len    (),
    .o_rd_push_discard(),
    .o_rd_push_tag    (),
    .i_rd_push_ready  (1'b1),
    .i_rd_idle        (1'b1),
    .i_rd_valid       ('0),
    .i_rd_data        ('0),
    .i_rd_tag         ('0),
    .i_rd_word        ('0),
    .i_rd_bytes       ('0),
    .i_rx_ack_seq     (ack_seq[1]),
    .i_rx_nak_pending (nak_pending[1]),
    .o_rx_nak_sent    (nak_sent[1]),
    .i_rx_ack_resend  (ack_resend[1]),
    .i_peer_ack_valid (peer_ack_valid[1]),
    .i_peer_ack       (peer_ack[1]),
    .i_peer_nak       (peer_nak[1]),
    .i_local_credit   (local_credit[1]),
    .i_link_state     (link_state),
    .i_tx_enable      (tx_enable),
    .i_phy_trained    (1'b1),
    .i_init_req       (init_req[1]),
    .i_init_fresh     (1'b0),
    .i_init_seen      (1'b1),
    .i_init_heard     (1'b1),
    .i_local_limits   (limits),
    .o_init_sent      (init_sent[1]),
    .i_flush          (1'b0),
    .i_resume         (resume[1]),
    .i_resume_seq     (resume_seq[1]),
    .o_replay_limit   (replay_limit_pulse[1]),
    .o_replay         (replay_pulse[1]),
    .o_tx_idle        (tx_idle[1]),
    .i_time           (now),
    .i_time_req       (1'b0),
    .i_time_msg       ('0),
    .o_time_sent      (),
    .o_time_stamp     (),
    .i_replay_timeout (replay_timeout),
    .i_replay_limit   (replay_limit),
    .i_ack_refresh    (16'd256),
    .o_phy_tx_valid   (tx_valid[1]),
    .o_phy_tx_data    (tx_data[1])
  );

  for (genvar side = 0; side < 2; side++) begin : g_rx
    logic unused_valid;
    seg_hdr_t unused_hdr;
    logic unused_first;
    logic unused_last;
    logic [FLIT_PAYLOAD_WIDTH-1:0] unused_data;
    logic [FLIT_PAYLOAD_BYTES-1:0] unused_mask;
    logic [SEG_LEN_WIDTH-1:0] unused_offset;

    // side 0 (A) receives from B, side 1 (B) receives from A
    bl_flit_rx u_rx (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_phy_rx_valid  (rx_valid[side]),
      .i_phy_rx_data   (rx_data[side]),
      .i_rx_enable     (rx_enable),
      .i_flush         (1'b0),
      .i_credit_enable (1'b1),
      .o_piece_valid   (unused_valid),
      .o_piece_hdr     (unused_hdr),
      .o_piece_first   (unused_first),
      .o_piece_last    (unused_last),
      .o_piece_data    (unused_data),
      .o_piece_mask    (unused_mask),
      .o_piece_offset  (unused_offset),
      .o_tun_seg_valid (),
      .o_tun_seg_hdr   (),
      .o_tun_seg_data  (),
      .o_ack_seq       (ack_seq[side]),
      .o_nak_pending   (nak_pending[side]),
      .i_nak_sent      (nak_sent[side]),
      .o_ack_resend    (ack_resend[side]),
      .o_peer_ack_valid(peer_ack_valid[side]),
      .o_peer_ack      (peer_ack[side]),
      .o_peer_nak      (peer_nak[side]),
      .o_peer_credit   (peer_credit[side]),
      .o_init_valid    (init_valid[side]),
      .o_init_msg      (init_msg[side]),
      .i_time          (now),
      .o_time_valid    (time_valid[side]),
      .o_time_msg      (time_msg_rx[side]),
      .o_time_capture  (time_capture[side]),
      .o_crc_error     (crc_error[side]),
      .o_seq_error     (seq_error[side]),
      .o_dup_flit      (dup_flit[side]),
      .o_proto_error   (proto_error[side])
    );
  end

  assign piece_valid = g_rx[1].unused_valid;
  assign piece_hdr = g_rx[1].unused_hdr;
  assign piece_first = g_rx[1].unused_first;
  assign piece_last = g_rx[1].unused_last;
  assign piece_data = g_rx[1].unused_data;
  assign piece_mask = g_rx[1].unused_mask;
  assign piece_offset = g_rx[1].unused_offset;

  int errors;

  function automatic void fail(input string message);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now <= now + 1'b1;
  end

  // each direction delays beats by a fixed latency and flips bits on chosen beats
  int latency[2];
  int error_rate[2];
  bit corrupt_all[2];
  bit corrupt_nak_flits[2];
  int corrupt_data_seq[2];
  bit corrupt_ack_flit[2];
  bit channel_kill;
  int corrupted_beats[2];
  int lost_naks;
  int corrupted_ack_flits;
  int corrupted_target_flits;

  logic [1:0] pipe_valid[MAX_LATENCY];
  logic [1:0][PHY_WIDTH-1:0] pipe_data[MAX_LATENCY];
  bit in_beat1[2];
  bit corrupt_flit[2];
  int last_data_seq;

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      logic [PHY_WIDTH-1:0] beat;
      flit_hdr_t hdr;
      bit flip;
      beat = tx_data[side];
      hdr = beat[31:0];
      flip = 1'b0;
      if (rst_n && tx_valid[side]) begin
        if (!in_beat1[side]) begin
          corrupt_flit[side] = 1'b0;
          if (side == 0 && hdr.kind == KIND_DATA) begin
            last_data_seq = int'(hdr.seq);
          end
          if (corrupt_nak_flits[side] && hdr.nak) begin
            corrupt_flit[side] = 1'b1;
            lost_naks++;
          end
          if (corrupt_ack_flit[side] && hdr.kind == KIND_ACK) begin
            corrupt_flit[side] = 1'b1;
            corrupt_ack_flit[side] = 1'b0;
            corrupted_ack_flits++;
          end
          if (corrupt_data_seq[side] >= 0 && hdr.kind == KIND_DATA && int'(hdr.seq) == corrupt_data_seq[side]) begin
            corrupt_flit[side] = 1'b1;
            corrupt_data_seq[side] = -1;
            corrupted_target_flits++;
          end
        end
        flip = corrupt_all[side] || (corrupt_flit[side] && in_beat1[side])
            || (error_rate[side] > 0 && $urandom_range(9999) < error_rate[side]);
        if (flip) begin
          beat[$urandom_range(PHY_WIDTH - 1)] ^= 1'b1;
          corrupted_beats[side]++;
        end
        in_beat1[side] = !in_beat1[side];
      end else begin
        in_beat1[side] = 1'b0;
      end
      for (int stage = MAX_LATENCY - 1; stage > 0; stage--) begin
        pipe_valid[stage][side] <= pipe_valid[stage-1][side] && !channel_kill;
        pipe_data[stage][side] <= pipe_data[stage-1][side];
      end
      pipe_valid[0][side] <= rst_n && tx_valid[side] && !channel_kill;
      pipe_data[0][side] <= beat;
    end
  end

  always_comb begin
    // side 1 receives what side 0 sent
    rx_valid[1] = pipe_valid[latency[0]-1][0];
    rx_data[1] = pipe_data[latency[0]-1][0];
    rx_valid[0] = pipe_valid[latency[1]-1][1];
    rx_data[0] = pipe_data[latency[1]-1][1];
  end

  // scheduler and segment buffer
  segment_t expected[$];
  int generated;
  int delivered;
  int to_generate;
  int load_percent;
  int short_segments;
  logic [7:0] region[CHANNELS][REGION][8];
  int write_word[CHANNELS];
  int words_held[CHANNELS];
  read_entry_t reads[$];
  segment_t next_segment;
  bit next_ready;

  function automatic int words_of(input int length);
    return (length + 7) / 8;
  endfunction

  function automatic segment_t make_segment();
    segment_t seg;
    seg.hdr = '0;
    seg.hdr.channel = 5'($urandom_range(CHANNELS - 1));
    if (short_segments != 0) begin
      seg.hdr.length = 6'($urandom_range(14, 8));
    end else if ($urandom_range(9) == 0) begin
      seg.hdr.length = 6'($urandom_range(3));
    end else begin
      seg.hdr.length = 6'($urandom_range(SEG_MAX_BYTES));
    end
    seg.hdr.sop = 1'($urandom);
    seg.hdr.eop = 1'($urandom);
    seg.hdr.tuser = 4'($urandom);
    seg.hdr.pool = 1'($urandom);
    for (int k = 0; k < SEG_MAX_BYTES; k++) begin
      seg.bytes[k] = (k < int'(seg.hdr.length)) ? 8'($urandom) : 8'h00;
    end
    return seg;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
      grant_hdr <= '0;
      grant_word <= '0;
      rd_valid <= '0;
      rd_push_ready <= 1'b0;
      rd_idle <= 1'b1;
      next_ready = 1'b0;
      reads.delete();
      for (int c = 0; c < CHANNELS; c++) begin
        write_word[c] = 0;
        words_held[c] = 0;
      end
    end else begin
      int channel;
      int count;

      // grant taken this cycle
      if (grant_valid && grant_ready) begin
        channel = int'(grant_hdr.channel);
        for (int k = 0; k < int'(grant_hdr.length); k++) begin
          region[channel][(write_word[channel] + k / 8) % REGION][k % 8] = next_segment.bytes[k];
        end
        write_word[channel] = (write_word[channel] + words_of(int'(grant_hdr.length))) % REGION;
        words_held[channel] += words_of(int'(grant_hdr.length));
        expected.push_back(next_segment);
        generated++;
        next_ready = 1'b0;
      end

      // read pushes
      if (rd_push) begin
        read_entry_t entry;
        entry.channel = int'(rd_push_channel);
        entry.word = int'(rd_push_word);
        entry.length = int'(rd_push_len);
        entry.tag = int'(rd_push_tag);
        entry.next_word = 0;
        entry.ready_cycle = cycle + READ_DELAY;
        if (rd_push_discard) begin
          fail("discard read pushed");
        end
        reads.push_back(entry);
      end

      // word returns, up to four words of the oldest entry
      rd_valid <= '0;
      if (reads.size() != 0 && reads[0].ready_cycle <= cycle + 1) begin
        count = $urandom_range(4, 1);
        for (int lane = 0; lane < SEGBUF_BANKS; lane++) begin
          if (lane < count && reads[0].next_word < words_of(reads[0].length)) begin
            int k;
            int word;
            logic [63:0] value;
            k = reads[0].next_word;
            word = (reads[0].word + k) % REGION;
            for (int b = 0; b < 8; b++) begin
              value[b*8+:8] = (8 * k + b < reads[0].length) ? region[reads[0].channel][word][b] : 8'hxx;
            end
            rd_valid[lane] <= 1'b1;
            rd_data[lane] <= value;
            rd_tag[lane] <= RD_TAG_WIDTH'(reads[0].tag);
            rd_word[lane] <= 3'(k);
            rd_bytes[lane] <= 4'((reads[0].length - 8 * k) > 8 ? 8 : reads[0].length - 8 * k);
            reads[0].next_word++;
            words_held[reads[0].channel]--;
          end
        end
        if (reads[0].next_word == words_of(reads[0].length)) begin
          void'(reads.pop_front());
        end
      end
      rd_push_ready <= reads.size() < WINDOW_ENTRIES - 1;
      rd_idle <= reads.size() == 0;

      // next grant
      if (!next_ready && generated < to_generate) begin
        next_segment = make_segment();
        next_ready = 1'b1;
      end
      channel = int'(next_segment.hdr.channel);
      // a grant is held until taken
      if (!grant_valid || grant_ready) begin
        grant_valid <= next_ready && ($urandom_range(99) < load_percent)
            && (words_held[channel] + words_of(int'(next_segment.hdr.length)) <= REGION_LIMIT);
      end
      grant_hdr <= next_segment.hdr;
      grant_word <= 5'(write_word[channel]);
    end
  end

  // delivered segment stream
  bit open;
  int open_length;
  int open_offset;
  logic [7:0] got_bytes[SEG_MAX_BYTES];
  bit got_valid[SEG_MAX_BYTES];

  always @(posedge clk) begin
    if (rst_n && piece_valid) begin
      if (piece_first) begin
        if (open) begin
          fail("segment started while another is open");
        end
        if (expected.size() == 0) begin
          fail($sformatf("segment delivered with none outstanding, channel %0d", piece_hdr.channel));
        end else if (piece_hdr != expected[0].hdr) begin
          fail($sformatf("header %h delivered, %h expected", piece_hdr, expected[0].hdr));
        end
        open = 1'b1;
        open_length = int'(piece_hdr.length);
        open_offset = int'(piece_offset);
        if (open_offset >= FLIT_PAYLOAD_BYTES) begin
          fail($sformatf("segment data offset %0d outside the payload", open_offset));
        end
        for (int k = 0; k < SEG_MAX_BYTES; k++) begin
          got_valid[k] = 1'b0;
        end
      end else if (!open) begin
        fail("continuation piece without an open segment");
      end
      // pieces are not rotated: payload byte b holds segment byte b - offset,
      // and the second piece of a straddling segment wraps to payload byte 0
      for (int b = 0; b < FLIT_PAYLOAD_BYTES; b++) begin
        if (piece_mask[b]) begin
          int k;
          k = (b - open_offset + FLIT_PAYLOAD_BYTES) % FLIT_PAYLOAD_BYTES;
          if (got_valid[k] || k >= open_length) begin
            fail($sformatf("byte %0d delivered twice or past the length", k));
          end
          got_valid[k] = 1'b1;
          got_bytes[k] = piece_data[b*8+:8];
        end
      end
      if (piece_last && open && expected.size() != 0) begin
        for (int k = 0; k < open_length; k++) begin
          if (!got_valid[k] || got_bytes[k] !== expected[0].bytes[k]) begin
            fail($sformatf("segment %0d byte %0d wrong", delivered, k));
            break;
          end
        end
        void'(expected.pop_front());
        delivered++;
        open = 1'b0;
      end
    end
    if (rst_n && proto_error[1]) begin
      fail("protocol error on the data path");
    end
  end

  // every header carries the ack and nak of its slot cycle, replays included
  logic [1:0][WIRE_SEQ_WIDTH-1:0] slot_ack;
  logic [1:0] slot_nak;
  bit [1:0] port_beat1;

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      flit_hdr_t hdr;
      hdr = tx_data[side][31:0];
      if (rst_n && tx_valid[side] && !port_beat1[side]) begin
        if (hdr.ack != slot_ack[side] || hdr.nak != slot_nak[side]) begin
          fail($sformatf("side %0d header ack %0d nak %0d, slot cycle had %0d %0d", side, hdr.ack,
                         hdr.nak, slot_ack[side], slot_nak[side]));
        end
      end
      port_beat1[side] = rst_n && tx_valid[side] && !port_beat1[side];
    end
    slot_ack <= ack_seq;
    slot_nak <= nak_pending;
  end

  // replay monitor
  int replays[2];
  int limits_seen[2];
  int since_progress;
  logic [WIRE_SEQ_WIDTH-1:0] last_ack;
  int wrap_replays;
  int debt_waits;
  int three_piece_replays;
  int replay_flits;
  int last_replay_seq;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_progress = 0;
      last_ack = '1;
      last_replay_seq = -1;
    end else begin
      if (peer_ack_valid[0] && peer_ack[0] != last_ack) begin
        last_ack = peer_ack[0];
        since_progress = 0;
      end
      if (resume[0]) begin
        since_progress = 0;
      end
      for (int side = 0; side < 2; side++) begin
        replays[side] += int'(replay_pulse[side]);
      end
      if (replay_pulse[0]) begin
        since_progress++;
      end
      if (replay_limit_pulse[0]) begin
        limits_seen[0]++;
        if (since_progress != int'(replay_limit)) begin
          fail($sformatf("replay limit after %0d replays, %0d expected", since_progress, replay_limit));
        end
        since_progress = 0;
      end
      if (replay_limit_pulse[1]) begin
        fail("return path hit its replay limit");
      end

      // coverage only, read from the transmitter
      if (u_a_tx.send_replay) begin
        replay_flits++;
        if (last_replay_seq == SEQ_MOD - 1 && int'(u_a_tx.replay_seq) == 0) begin
          wrap_replays++;
        end
        last_replay_seq = int'(u_a_tx.replay_seq);
        if (u_a_tx.replay_pieces == 2'd3) begin
          three_piece_replays++;
        end
      end else if (u_a_tx.send_data) begin
        last_replay_seq = -1;
      end
      if (u_a_tx.sequenced_ok && u_a_tx.replay_ready && !u_a_tx.replay_debt_ok) begin
        debt_waits++;
      end
    end
  end

  // time flits
  int time_requests;
  int time_on_wire;
  int time_received;
  int time_wait;
  int time_max_wait;
  bit time_enable;
  time_msg_t time_sent_msgs[$];
  bit a_beat1;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_req <= 1'b0;
      a_beat1 = 1'b0;
    end else begin
      flit_hdr_t hdr;
      hdr = tx_data[0][31:0];

      // requests, held until sent
      if (time_sent) begin
        time_req <= 1'b0;
        if (!time_req) begin
          fail("o_time_sent without a request");
        end
      end else if (!time_req && time_enable && $urandom_range(299) == 0) begin
        time_msg_t msg;
        msg.frame_time = {$urandom, $urandom};
        msg.tx_stamp = {$urandom, $urandom};
        msg.measure = {$urandom, $urandom};
        msg.measure_valid = 1'($urandom);
        time_msg_tx <= msg;
        time_req <= 1'b1;
        time_requests++;
        time_wait = 0;
      end
      if (time_req && !time_sent && link_state == LINK_ACTIVE && tx_enable) begin
        time_wait++;
        if (time_wait > time_max_wait) begin
          time_max_wait = time_wait;
        end
      end

      // transmit stamp, seen on the port
      if (tx_valid[0] && !a_beat1 && hdr.kind == KIND_TIME) begin
        time_msg_t on_wire;
        time_on_wire++;
        on_wire.frame_time = tx_data[0][32+:64];
        on_wire.tx_stamp = tx_data[0][96+:64];
        on_wire.measure = tx_data[0][160+:64];
        on_wire.measure_valid = tx_data[0][224];
        if (!time_sent || time_stamp != now) begin
          fail("o_time_sent or o_time_stamp not with beat 0");
        end
        if (on_wire.tx_stamp != now) begin
          fail($sformatf("stamp %0d on the wire in cycle with time %0d", on_wire.tx_stamp, now));
        end
        if (on_wire.frame_time != time_msg_tx.frame_time || on_wire.measure != time_msg_tx.measure
            || on_wire.measure_valid != time_msg_tx.measure_valid) begin
          fail("TIME payload differs from the request");
        end
        if (hdr.seq != '0) begin
          fail("TIME flit with a sequence number");
        end
        time_sent_msgs.push_back(on_wire);
      end else if (time_sent) begin
        fail("o_time_sent without a TIME beat 0");
      end
      a_beat1 = tx_valid[0] && !a_beat1;

      // receiver side, in order, corrupted ones dropped
      if (time_valid[1]) begin
        time_received++;
        while (time_sent_msgs.size() != 0 && time_sent_msgs[0] != time_msg_rx[1]) begin
          void'(time_sent_msgs.pop_front());
        end
        if (time_sent_msgs.size() == 0) begin
          fail("TIME flit received that was not sent or arrived twice");
        end else begin
          void'(time_sent_msgs.pop_front());
        end
      end
    end
  end

  // link control
  bit retraining;
  int retrains;
  int resumes;

  task automatic retrain();
    bit [1:0] got_init;
    retraining = 1'b1;
    retrains++;
    link_state <= LINK_RETRAIN;
    tx_enable <= 1'b0;
    rx_enable <= 1'b0;
    channel_kill <= 1'b1;
    repeat (MAX_LATENCY + 8) @(posedge clk);
    channel_kill <= 1'b0;
    link_state <= LINK_INIT;
    tx_enable <= 1'b1;
    rx_enable <= 1'b1;
    got_init = '0;
    for (int attempt = 0; attempt < 50 && got_init != 2'b11; attempt++) begin
      init_req <= 2'b11;
      @(posedge clk);
      init_req <= 2'b00;
      for (int wait_cycle = 0; wait_cycle < 64; wait_cycle++) begin
        @(posedge clk);
        got_init |= init_valid;
      end
    end
    if (got_init != 2'b11) begin
      fail("INIT exchange after a retrain did not complete");
    end
    for (int side = 0; side < 2; side++) begin
      if (init_msg[side].expected_seq != ack_seq[1-side] + 1'b1) begin
        fail("INIT expected sequence differs from the peer receiver");
      end
      resume_seq[side] <= init_msg[side].expected_seq;
    end
    link_state <= LINK_ACTIVE;
    resume <= 2'b11;
    resumes++;
    @(posedge clk);
    resume <= 2'b00;
    retraining = 1'b0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (replay_limit_pulse[0] && !retraining) begin
        corrupt_all[0] = 1'b0;
        retrain();
      end
    end
  end

  // credit news in both directions; a count moves by 1 to 7 in a cycle, as
  // the transmitter's change detection requires
  bit credit_enable;

  always @(posedge clk) begin
    if (!rst_n) begin
      local_credit <= '0;
    end else if (credit_enable && $urandom_range(63) == 0) begin
      int side;
      int class_index;
      side = $urandom_range(1);
      class_index = $urandom_range(NUM_CREDIT_CLASSES - 1);
      local_credit[side][class_index] <= local_credit[side][class_index] + 8'($urandom_range(7, 1));
    end
  end

  task automatic drain(input string name);
    int waited;
    waited = 0;
    while ((generated < to_generate || expected.size() != 0 || !tx_idle[0] || retraining)
           && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_LIMIT) begin
      fail($sformatf("%s: not drained, %0d of %0d delivered, %0d outstanding", name, delivered,
                     generated, expected.size()));
    end
    $display("phase %-16s cycle %7d delivered %6d replays %4d lost naks %3d corrupted %5d/%5d", name,
             cycle, delivered, replays[0], lost_naks, corrupted_beats[0], corrupted_beats[1]);
  endtask

  task automatic run(input string name, input int segments, input int load);
    load_percent = load;
    to_generate = generated + segments;
  endtask

  task automatic wait_generated();
    while (generated < to_generate) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_seq(input int seq);
    // wait for a DATA flit with this sequence number on the A port
    int guard;
    guard = 0;
    while (!(tx_valid[0] && tx_data[0][2:0] == KIND_DATA && int'(tx_data[0][8:3]) == seq) && guard < DRAIN_LIMIT) begin
      @(posedge clk);
      guard++;
    end
  endtask

  initial begin
    int seed;
    int limits_before;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int side = 0; side < 2; side++) begin
      latency[side] = $urandom_range(24, 3);
      error_rate[side] = 0;
      corrupt_all[side] = 1'b0;
      corrupt_nak_flits[side] = 1'b0;
      corrupt_data_seq[side] = -1;
      corrupt_ack_flit[side] = 1'b0;
    end
    $display("seed %0d latency A to B %0d, B to A %0d", seed, latency[0], latency[1]);
    rst_n = 1'b0;
    cycle = 0;
    now = 64'h0000_0100_0000_0000 + 64'($urandom);
    link_state = LINK_ACTIVE;
    tx_enable = 1'b1;
    rx_enable = 1'b1;
    init_req = '0;
    resume = '0;
    resume_seq = '0;
    channel_kill = 1'b0;
    replay_timeout = 16'(REPLAY_TIMEOUT);
    replay_limit = 4'(REPLAY_LIMIT);
    limits = '0;
    short_segments = 0;
    time_enable = 1'b1;
    credit_enable = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // clean traffic
    run("clean", 400, 100);
    drain("clean");

    // random bit flips at several rates in both directions
    error_rate[0] = 20;
    error_rate[1] = 20;
    run("rate 0.2%", 1500, 100);
    drain("rate 0.2%");
    error_rate[0] = 200;
    error_rate[1] = 100;
    run("rate 2%", 1500, 100);
    drain("rate 2%");
    error_rate[0] = 1000;
    error_rate[1] = 500;
    run("rate 10%", 600, 60);
    drain("rate 10%");
    error_rate[0] = 0;
    error_rate[1] = 0;

    // corrupted ACK-only flits in both directions, with and without data in flight
    for (int n = 0; n < 6; n++) begin
      corrupt_ack_flit[n % 2] = 1'b1;
      run("ack flits", 40, 20);
      wait_generated();
    end
    drain("ack flits");
    if (corrupted_ack_flits < 4) begin
      fail("too few corrupted ACK flits");
    end

    // lost NAKs: the return path loses every NAK, so only the timer recovers
    corrupt_nak_flits[1] = 1'b1;
    for (int n = 0; n < 4; n++) begin
      run("lost nak", 60, 100);
      repeat ($urandom_range(60, 10)) @(posedge clk);
      corrupt_data_seq[0] = (last_data_seq + 3) % SEQ_MOD;
      wait_generated();
    end
    drain("lost nak");
    corrupt_nak_flits[1] = 1'b0;
    if (lost_naks == 0) begin
      fail("no NAK was lost");
    end

    // sequence wrap inside a replay: corrupt the flits just before seq 0
    for (int n = 0; n < 4; n++) begin
      run("wrap", 200, 100);
      wait_seq(SEQ_MOD - 8);
      corrupt_data_seq[0] = SEQ_MOD - 2 - n;
      wait_generated();
    end
    drain("wrap");

    // three-piece flits with an error inside the burst
    short_segments = 1;
    for (int n = 0; n < 6; n++) begin
      run("three pieces", 300, 100);
      repeat ($urandom_range(200, 40)) @(posedge clk);
      corrupt_data_seq[0] = (last_data_seq + 3) % SEQ_MOD;
      wait_generated();
    end
    drain("three pieces");
    if (corrupted_target_flits < 10) begin
      fail($sformatf("only %0d chosen flits corrupted", corrupted_target_flits));
    end
    error_rate[0] = 300;
    run("three pieces 3%", 1500, 100);
    drain("three pieces 3%");
    error_rate[0] = 0;
    short_segments = 0;

    // replay limit: the forward path fails until the limit retrains the link
    limits_before = limits_seen[0];
    run("limit", 300, 100);
    repeat (100) @(posedge clk);
    corrupt_all[0] = 1'b1;
    drain("limit");
    if (limits_seen[0] == limits_before) begin
      fail("replay limit never reached");
    end

    // retrain and resume in mid-traffic, with errors around it
    error_rate[0] = 50;
    error_rate[1] = 50;
    for (int n = 0; n < 4; n++) begin
      run("resume", 300, 100);
      repeat ($urandom_range(300, 20)) @(posedge clk);
      retrain();
      wait_generated();
    end
    drain("resume");
    error_rate[0] = 0;
    error_rate[1] = 0;

    // a timer shorter than the round trip, so timer replays meet acks in flight
    replay_timeout = 16'($urandom_range(2 * (latency[0] + latency[1]) + 40, 24));
    replay_limit = 4'($urandom_range(REPLAY_LIMIT, 1));
    error_rate[0] = 100;
    run("short timer", 1000, 100);
    drain("short timer");
    error_rate[0] = 0;
    replay_timeout = 16'(REPLAY_TIMEOUT);
    replay_limit = 4'(REPLAY_LIMIT);

    // time flits at saturation, then the end state
    run("time", 1000, 100);
    drain("time");
    time_enable = 1'b0;
    credit_enable = 1'b0;
    repeat (600) @(posedge clk);

    if (time_requests == 0 || time_on_wire != time_requests - int'(time_req)) begin
      fail($sformatf("%0d TIME requests, %0d TIME flits", time_requests, time_on_wire));
    end
    if (time_max_wait > TIME_WAIT_LIMIT) begin
      fail($sformatf("a TIME request waited %0d cycles", time_max_wait));
    end
    if (peer_credit[0] != local_credit[1] || peer_credit[1] != local_credit[0]) begin
      fail("credit vectors did not converge");
    end
    if (wrap_replays == 0) begin
      fail("no replay crossed the sequence wrap");
    end
    if (three_piece_replays == 0) begin
      fail("no three-piece flit was replayed");
    end
    if (delivered != generated || generated == 0) begin
      fail($sformatf("%0d segments generated, %0d delivered", generated, delivered));
    end
    $display("segments %0d replays %0d replayed flits %0d wrap %0d three-piece %0d debt waits %0d",
             delivered, replays[0], replay_flits, wrap_replays, three_piece_replays, debt_waits);
    $display("limits %0d retrains %0d lost naks %0d corrupted ack flits %0d time %0d/%0d/%0d max wait %0d",
             limits_seen[0], retrains, lost_naks, corrupted_ack_flits, time_requests, time_on_wire,
             time_received, time_max_wait);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $display("TEST FAILED: global timeout");
    $finish;
  end

endmodule
