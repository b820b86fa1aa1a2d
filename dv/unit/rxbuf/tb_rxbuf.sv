module tb_rxbuf;

  import bl_pkg::*;

  localparam int CHANNELS = 16;
  localparam int SLOTS = 128;
  localparam int CLASSES = 32;
  localparam int RESERVE = 4;
  localparam int POOL = 64;
  localparam int POOL_CAP = 32;
  localparam int DRAIN_LIMIT = 40000;
  localparam int LATENCY_LIMIT = 3;
  localparam int CREDIT_LIMIT = 4;
  localparam int FLUSH_SETTLE = 3;
  localparam int RATE_SEGMENTS = 32;
  localparam int RATE_BEATS = 7 * RATE_SEGMENTS;
  localparam int PACE_SHARED = 98;
  localparam int RATE_FLOOR_BEATS = 63;
  localparam int RATE_FLOOR_CYCLES = 100;
  localparam int PACE_LIMIT = 5 * 2 * FLIT_PAYLOAD_BYTES;
  localparam int WAIT_LIMIT = 128;
  localparam int RELEASE_FILL = 120;
  localparam int FIRST_OFFSET = SEG_HDR_BYTES;
  localparam int LAST_OFFSET = FLIT_PAYLOAD_BYTES;

  localparam int NOTE_KEPT = 0;
  localparam int NOTE_DROP = 1;
  localparam int NOTE_ZERO_FREE = 2;

  localparam int KEPT = 0;
  localparam int DROP_NO_SOP = 1;
  localparam int DROP_NO_SLOT = 2;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic [3:0]  user;
    bit          seg_end;
    int          cls;
  } beat_t;

  typedef struct {
    int         channel;
    int         length;
    bit         sop;
    bit         eop;
    bit [3:0]   tuser;
    bit         pool;
    logic [7:0] bytes[SEG_MAX_BYTES];
  } segment_t;

  typedef struct {
    int due;
    int cls;
  } credit_due_t;

  logic clk = 1'b0;
  logic rst_n;

  logic piece_valid;
  seg_hdr_t piece_hdr;
  logic piece_first;
  logic piece_last;
  logic [FLIT_PAYLOAD_WIDTH-1:0] piece_data;
  logic [FLIT_PAYLOAD_BYTES-1:0] piece_mask;
  logic [SEG_LEN_WIDTH-1:0] piece_offset;
  logic [CHANNELS-1:0] tvalid;
  logic [CHANNELS-1:0] tready;
  logic [CHANNELS-1:0][AXIS_DATA_WIDTH-1:0] tdata;
  logic [CHANNELS-1:0][AXIS_KEEP_WIDTH-1:0] tkeep;
  logic [CHANNELS-1:0] tlast;
  logic [CHANNELS-1:0][AXIS_USER_WIDTH-1:0] tuser;
  credit_count_t [CC_TUNNEL_REQ-1:0] credit;
  logic flush;
  logic seg_drop;

  bl_rxbuf #(
      .NUM_CHANNELS(CHANNELS),
      .RX_SLOTS    (SLOTS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_piece_valid  (piece_valid),
      .i_piece_hdr    (piece_hdr),
      .i_piece_first  (piece_first),
      .i_piece_last   (piece_last),
      .i_piece_data   (piece_data),
      .i_piece_mask   (piece_mask),
      .i_piece_offset (piece_offset),
      .o_m_axis_tvalid(tvalid),
      .i_m_axis_tready(tready),
      .o_m_axis_tdata (tdata),
      .o_m_axis_tkeep (tkeep),
      .o_m_axis_tlast (tlast),
      .o_m_axis_tuser (tuser),
      .o_credit       (credit),
      .i_flush        (flush),
      .o_seg_drop     (seg_drop)
  );

  always #5 clk = !clk;

  // reference model state
  beat_t expected[CHANNELS][$];
  beat_t stale[CHANNELS][$];
  bit    after_flush[CHANNELS];
  bit    had_stale[CHANNELS];
  bit    delivered_open[CHANNELS];
  bit [3:0] open_user[CHANNELS];
  bit    model_in_packet[CHANNELS];
  int    sent_count[CLASSES];
  int    expected_drops;
  int    seen_drops;
  int    errors;
  int    cycle;
  int    beats_seen;

  // driver notes for the monitor, valid with a first piece
  int    note_kind;
  int    note_class;

  // credit and drop timing
  int    returned[CLASSES];
  int    floor_count[CLASSES];
  int    ceiling_count[CLASSES];
  int    last_credit[CLASSES];
  int    settle;
  int    reset_edges;
  bit    release_with_piece;
  int    drop_pulse_due[$];
  credit_due_t credit_due[$];
  bit    flush_held[CHANNELS];

  // case counters
  int    offset_hits[LAST_OFFSET+1][2];
  int    zero_hits[2][2];
  int    drop_hits[3][2];
  int    drop_pool_hits;
  int    held_then_close;
  int    held_last_no_close;
  int    close_direct;

  // traffic state
  int    packet_left[CHANNELS];
  bit [3:0] packet_user[CHANNELS];
  int    ready_percent[CHANNELS];
  bit    stalled[CHANNELS];
  bit    stall_bursts;
  int    stall_left[CHANNELS];
  bit    fill_mode;
  int    fill_used;
  int    latency_channel;
  int    latency_start;
  int    latency_seen;
  int    pace_rate;
  int    pace_budget;
  int    rate_port;
  int    rate_beats;
  int    rate_first;
  int    rate_last;

  // longest run of cycles in which a port is ready, has a stored beat and
  // gets none
  int    wait_run[CHANNELS];
  int    wait_max;
  int    wait_max_port;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic int class_of(input segment_t seg);
    return seg.pool ? CC_POOL_BASE + seg.channel : seg.channel;
  endfunction

  // egress monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (seg_drop) begin
        seen_drops++;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (tvalid[c] && c == latency_channel && latency_seen < 0) begin
          latency_seen = cycle;
        end
        if (tvalid[c] && tready[c]) begin
          check_beat(c);
        end
      end
      check_waits();
      check_drop_pulse();
      check_credit_timing();
      if (flush) begin
        for (int c = 0; c < CHANNELS; c++) begin
          flush_held[c] = tvalid[c] && !tready[c];
        end
      end
      reset_edges = 0;
    end else begin
      check_in_reset();
    end
  end

  task automatic check_waits();
    for (int c = 0; c < CHANNELS; c++) begin
      if (tready[c] && !tvalid[c] && expected[c].size() != 0) begin
        wait_run[c]++;
        if (wait_run[c] > wait_max) begin
          wait_max = wait_run[c];
          wait_max_port = c;
        end
        if (wait_run[c] == WAIT_LIMIT + 1) begin
          fail($sformatf(
               "port %0d: ready with a stored beat and no beat for %0d cycles", c, wait_run[c]));
        end
      end else begin
        wait_run[c] = 0;
      end
    end
  endtask

  // the first edge in reset clears the output registers, so TVALID and
  // o_seg_drop are checked from the second edge on
  task automatic check_in_reset();
    reset_edges++;
    if (reset_edges > 1) begin
      if (tvalid != '0) begin
        fail($sformatf("TVALID %h in reset", tvalid));
      end
      if (seg_drop) begin
        fail("o_seg_drop in reset");
      end
    end
    settle = 1;
    credit_due.delete();
    drop_pulse_due.delete();
    for (int k = 0; k < CLASSES; k++) begin
      returned[k] = 0;
      floor_count[k] = 0;
      ceiling_count[k] = 0;
      last_credit[k] = 0;
    end
  endtask

  task automatic check_beat(input int c);
    beat_t got;
    beat_t want;
    got.data = tdata[c];
    got.keep = tkeep[c];
    got.last = tlast[c];
    got.user = tuser[c];
    beats_seen++;
    if (after_flush[c]) begin
      if (stale[c].size() != 0) begin
        want = stale[c].pop_front();
        if (!same_beat(got, want)) begin
          fail($sformatf("port %0d: the beat held at the flush changed", c));
        end
        had_stale[c] = 1'b1;
        delivered_open[c] = !got.last;
        open_user[c] = got.user;
        if (got.last) begin
          held_last_no_close++;
        end
        return;
      end
      after_flush[c] = 1'b0;
      if (delivered_open[c]) begin
        if (got.keep != 0 || !got.last || got.user != open_user[c]) begin
          fail($sformatf(
               "port %0d: got keep %h last %0d user %h, want the TKEEP-zero TLAST beat after flush with user %h",
               c,
               got.keep,
               got.last,
               got.user,
               open_user[c]
               ));
        end else if (had_stale[c]) begin
          held_then_close++;
        end else begin
          close_direct++;
        end
        delivered_open[c] = 1'b0;
        return;
      end
    end
    if (expected[c].size() == 0) begin
      fail($sformatf("port %0d: unexpected beat keep %h last %0d", c, got.keep, got.last));
      return;
    end
    want = expected[c].pop_front();
    if (!same_beat(got, want)) begin
      fail($sformatf(
           "port %0d: got data %h keep %h last %0d user %h, want %h %h %0d %h",
           c,
           got.data,
           got.keep,
           got.last,
           got.user,
           want.data,
           want.keep,
           want.last,
           want.user
           ));
    end
    if (want.seg_end) begin
      credit_due.push_back('{cycle + CREDIT_LIMIT, want.cls});
      ceiling_count[want.cls]++;
    end
    if (c == rate_port && rate_beats < RATE_BEATS) begin
      if (rate_beats == 0) begin
        rate_first = cycle;
      end
      rate_beats++;
      rate_last = cycle;
    end
    delivered_open[c] = !got.last;
    open_user[c] = got.user;
  endtask

  function automatic bit same_beat(input beat_t got, input beat_t want);
    if (got.keep != want.keep || got.last != want.last || got.user != want.user) begin
      return 1'b0;
    end
    for (int k = 0; k < 8; k++) begin
      if (want.keep[k] && got.data[k*8+:8] !== want.data[k*8+:8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // o_seg_drop pulses exactly one cycle after a dropped first piece
  task automatic check_drop_pulse();
    if (seg_drop) begin
      if (drop_pulse_due.size() != 0 && drop_pulse_due[0] == cycle) begin
        void'(drop_pulse_due.pop_front());
      end else begin
        fail("o_seg_drop pulsed without a dropped segment one cycle before");
      end
    end
    while (drop_pulse_due.size() != 0 && drop_pulse_due[0] <= cycle) begin
      fail($sformatf(
           "no o_seg_drop pulse for the segment dropped at cycle %0d", drop_pulse_due[0] - 1));
      void'(drop_pulse_due.pop_front());
    end
    if (piece_valid && piece_first && note_kind == NOTE_DROP) begin
      drop_pulse_due.push_back(cycle + 1);
      credit_due.push_back('{cycle + CREDIT_LIMIT, note_class});
      ceiling_count[note_class]++;
    end
    if (piece_valid && piece_first && note_kind == NOTE_ZERO_FREE) begin
      ceiling_count[note_class]++;
    end
  endtask

  // a credit is due CREDIT_LIMIT cycles after a drop or a segment's last
  // beat, and one release per class may come before that beat's handshake,
  // because a slot is freed when its last beat lands in the output register
  task automatic check_credit_timing();
    int moved;
    int step;
    if (flush) begin
      settle = FLUSH_SETTLE;
      credit_due.delete();
      drop_pulse_due.delete();
      for (int k = 0; k < CLASSES; k++) begin
        returned[k] = 0;
        floor_count[k] = 0;
        ceiling_count[k] = 0;
        last_credit[k] = 0;
      end
      return;
    end
    if (settle > 0) begin
      settle--;
      if (settle == 0) begin
        for (int k = 0; k < CLASSES; k++) begin
          if (credit[k] !== '0) begin
            fail($sformatf("credit class %0d is %0d, want 0 after reset or flush", k, credit[k]));
          end
          last_credit[k] = 0;
        end
      end
      return;
    end
    moved = 0;
    for (int k = 0; k < CLASSES; k++) begin
      step = (int'(credit[k]) - last_credit[k]) & 8'hff;
      if (step > 1) begin
        fail($sformatf(
             "credit class %0d moved from %0d to %0d in one cycle", k, last_credit[k], credit[k]));
      end
      if (step != 0) begin
        moved++;
      end
      returned[k] += step;
      last_credit[k] = int'(credit[k]);
    end
    if (moved > 1) begin
      fail($sformatf("%0d credit classes moved in one cycle", moved));
    end
    while (credit_due.size() != 0 && credit_due[0].due <= cycle) begin
      floor_count[credit_due[0].cls]++;
      void'(credit_due.pop_front());
    end
    for (int k = 0; k < CLASSES; k++) begin
      if (returned[k] < floor_count[k]) begin
        fail($sformatf("credit class %0d: %0d returned, %0d due", k, returned[k], floor_count[k]));
        floor_count[k] = returned[k];
      end
      if (returned[k] > ceiling_count[k] + 1) begin
        fail($sformatf(
             "credit class %0d: %0d returned, at most %0d released",
             k,
             returned[k],
             ceiling_count[k] + 1
             ));
        ceiling_count[k] = returned[k];
      end
    end
  endtask

  // egress backpressure and stream stability
  beat_t held[CHANNELS];
  bit    was_stalled[CHANNELS];

  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (rst_n && was_stalled[c]) begin
        if (!tvalid[c] || tdata[c] !== held[c].data || tkeep[c] !== held[c].keep
            || tlast[c] !== held[c].last || tuser[c] !== held[c].user) begin
          fail($sformatf("port %0d: beat changed while stalled", c));
        end
      end
      was_stalled[c] <= rst_n && tvalid[c] && !tready[c];
      held[c].data   <= tdata[c];
      held[c].keep   <= tkeep[c];
      held[c].last   <= tlast[c];
      held[c].user   <= tuser[c];
    end
  end

  // random ready with optional long stalls
  always @(negedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (stall_left[c] > 0) begin
        stall_left[c]--;
      end else if (stall_bursts && c != rate_port && $urandom_range(199) == 0) begin
        stall_left[c] = $urandom_range(100, 10);
      end
      tready[c] <= !stalled[c] && stall_left[c] == 0 && ($urandom_range(99) < ready_percent[c]);
    end
  end

  // segment expansion into egress beats
  function automatic void expect_segment(input segment_t seg);
    beat_t beat;
    int words;
    if (seg.sop) begin
      packet_user[seg.channel] = seg.tuser;
    end
    beat.cls = class_of(seg);
    if (seg.length == 0) begin
      if (seg.eop) begin
        beat.data = '0;
        beat.keep = '0;
        beat.last = 1'b1;
        beat.user = packet_user[seg.channel];
        beat.seg_end = 1'b1;
        expected[seg.channel].push_back(beat);
      end
      return;
    end
    words = (seg.length + 7) / 8;
    for (int w = 0; w < words; w++) begin
      beat.data = '0;
      beat.keep = '0;
      for (int k = 0; k < 8; k++) begin
        if (w * 8 + k < seg.length) begin
          beat.data[k*8+:8] = seg.bytes[w*8+k];
          beat.keep[k] = 1'b1;
        end
      end
      beat.last = seg.eop && w == words - 1;
      beat.user = packet_user[seg.channel];
      beat.seg_end = w == words - 1;
      expected[seg.channel].push_back(beat);
    end
  endfunction

  function automatic segment_t make_segment(input int c, input bit force_sop, input int length);
    segment_t seg;
    seg.channel = c;
    if (packet_left[c] == 0 || force_sop) begin
      packet_left[c] = $urandom_range(4, 1);
      seg.sop = 1'b1;
    end else begin
      seg.sop = 1'b0;
    end
    packet_left[c]--;
    seg.eop   = packet_left[c] == 0;
    seg.tuser = 4'($urandom);
    seg.pool  = 1'b0;
    if (length >= 0) begin
      seg.length = length;
    end else if ($urandom_range(9) == 0) begin
      seg.length = 0;
    end else begin
      seg.length = $urandom_range(SEG_MAX_BYTES, 1);
    end
    for (int k = 0; k < SEG_MAX_BYTES; k++) begin
      seg.bytes[k] = 8'($urandom);
    end
    return seg;
  endfunction

  // a whole directed segment, outside the random packet generator
  function automatic segment_t make_directed(input int c, input bit sop, input bit eop,
                                             input int length);
    segment_t seg;
    seg = make_segment(c, 1'b1, length);
    seg.sop = sop;
    seg.eop = eop;
    packet_left[c] = eop ? 0 : 1;
    return seg;
  endfunction

  // piece driver
  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      piece_valid <= 1'b0;
      piece_hdr <= seg_hdr_t'($urandom);
      piece_first <= 1'($urandom);
      piece_last <= 1'($urandom);
      piece_mask <= FLIT_PAYLOAD_BYTES'({$urandom, $urandom});
      piece_offset <= SEG_LEN_WIDTH'($urandom);
      note_kind <= NOTE_KEPT;
      pace_budget = pace_budget + pace_rate > PACE_LIMIT ? PACE_LIMIT : pace_budget + pace_rate;
    end
  endtask

  // Segment bytes from to to-1 are driven at their payload positions. The
  // data starts at payload offset start, and bytes past the end of the
  // payload continue at offset 0 of the next flit.
  task automatic drive_piece(input segment_t seg, input bit first, input bit last, input int start,
                             input int from, input int to, input int note);
    logic [FLIT_PAYLOAD_WIDTH-1:0] data;
    logic [FLIT_PAYLOAD_BYTES-1:0] mask;
    int index;
    int cost;
    for (int k = 0; k < FLIT_PAYLOAD_BYTES; k++) begin
      index = (k - start + FLIT_PAYLOAD_BYTES) % FLIT_PAYLOAD_BYTES;
      mask[k] = index >= from && index < to;
      data[k*8+:8] = mask[k] ? seg.bytes[index] : 8'($urandom);
    end

    // link pacing, in fifths of a payload byte per cycle
    if (pace_rate > 0) begin
      cost = 5 * ($countones(mask) + (first ? SEG_HDR_BYTES : 0));
      while (pace_budget < cost) begin
        idle_cycles(1);
      end
      pace_budget = pace_budget - cost + pace_rate;
    end

    present_piece(seg, first, last, start, data, mask, note);
  endtask

  function automatic seg_hdr_t header_of(input segment_t seg);
    seg_hdr_t hdr;
    hdr = '0;
    hdr.channel = 5'(seg.channel);
    hdr.length = SEG_LEN_WIDTH'(seg.length);
    hdr.sop = seg.sop;
    hdr.eop = seg.eop;
    hdr.tuser = seg.tuser;
    hdr.pool = seg.pool;
    return hdr;
  endfunction

  task automatic present_piece(input segment_t seg, input bit first, input bit last,
                               input int start, input logic [FLIT_PAYLOAD_WIDTH-1:0] data,
                               input logic [FLIT_PAYLOAD_BYTES-1:0] mask, input int note);
    @(negedge clk);
    if (release_with_piece) begin
      rst_n <= 1'b1;
      release_with_piece = 1'b0;
    end
    piece_valid <= 1'b1;
    piece_hdr <= header_of(seg);
    piece_first <= first;
    piece_last <= last;
    piece_data <= data;
    piece_mask <= mask;
    piece_offset <= first ? SEG_LEN_WIDTH'(start) : '0;
    note_kind <= first ? note : NOTE_KEPT;
    note_class <= class_of(seg);
  endtask

  // payload offset of the first data byte for a header at a random offset;
  // a header at the last offset puts the data at the start of the next flit
  function automatic int pick_start();
    int header;
    header = ($urandom_range(9) == 0) ? SEG_HDR_LAST_OFFSET : $urandom_range(SEG_HDR_LAST_OFFSET);
    return (header == SEG_HDR_LAST_OFFSET) ? 0 : header + SEG_HDR_BYTES;
  endfunction

  // the model decides at the first piece whether the segment is kept
  function automatic int model_first_piece(input segment_t seg);
    bit allowed;
    int verdict;
    allowed = seg.sop || model_in_packet[seg.channel];
    if (!allowed) begin
      verdict = DROP_NO_SOP;
    end else if (fill_mode && fill_used >= SLOTS) begin
      verdict = DROP_NO_SLOT;
    end else begin
      verdict = KEPT;
    end
    if (allowed) begin
      model_in_packet[seg.channel] = !seg.eop;
    end
    if (verdict == KEPT) begin
      expect_segment(seg);
      fill_used++;
    end else begin
      expected_drops++;
    end
    sent_count[class_of(seg)]++;
    return verdict;
  endfunction

  function automatic int note_for(input segment_t seg, input int verdict);
    if (verdict != KEPT) begin
      return NOTE_DROP;
    end
    if (seg.length == 0 && !seg.eop) begin
      return NOTE_ZERO_FREE;
    end
    return NOTE_KEPT;
  endfunction

  function automatic void count_case(input segment_t seg, input int verdict, input int start,
                                     input bit two_pieces);
    if (verdict == KEPT) begin
      offset_hits[start==0?LAST_OFFSET : start][two_pieces]++;
      if (seg.length == 0) begin
        zero_hits[seg.sop][seg.eop]++;
      end
    end else begin
      drop_hits[verdict][two_pieces]++;
      if (seg.pool) begin
        drop_pool_hits++;
      end
    end
  endfunction

  task automatic send_segment_at(input segment_t seg, input int start, input int max_gap);
    int split;
    int verdict;
    int note;
    bit two_pieces;
    verdict = model_first_piece(seg);
    note = note_for(seg, verdict);
    two_pieces = (start == 0 && seg.length > 0) || start + seg.length > FLIT_PAYLOAD_BYTES;
    count_case(seg, verdict, start, two_pieces);
    if (start == 0 && seg.length > 0) begin
      drive_piece(seg, 1'b1, 1'b0, 0, 0, 0, note);
      idle_cycles($urandom_range(max_gap));
      drive_piece(seg, 1'b0, 1'b1, 0, 0, seg.length, note);
    end else if (start + seg.length > FLIT_PAYLOAD_BYTES) begin
      split = FLIT_PAYLOAD_BYTES - start;
      drive_piece(seg, 1'b1, 1'b0, start, 0, split, note);
      idle_cycles($urandom_range(max_gap));
      drive_piece(seg, 1'b0, 1'b1, start, split, seg.length, note);
    end else begin
      drive_piece(seg, 1'b1, 1'b1, start, 0, seg.length, note);
    end
    idle_cycles($urandom_range(max_gap));
  endtask

  task automatic send_segment(input segment_t seg, input int max_gap);
    send_segment_at(seg, pick_start(), max_gap);
  endtask

  // credit-obeying sender
  function automatic int in_use(input int cls);
    return (sent_count[cls] - int'(credit[cls])) & 8'hff;
  endfunction

  function automatic int credit_choice(input int c);
    int pool_total;
    pool_total = 0;
    for (int k = 0; k < CHANNELS; k++) begin
      pool_total += in_use(CC_POOL_BASE + k);
    end
    if (in_use(c) < RESERVE) begin
      return 0;
    end
    if (pool_total < POOL && in_use(CC_POOL_BASE + c) < POOL_CAP) begin
      return 1;
    end
    return -1;
  endfunction

  // waits for a credit on channel c and returns the pool bit to use
  task automatic wait_credit(input int c, output bit pool);
    int choice;
    int waited;
    waited = 0;
    choice = credit_choice(c);
    while (choice < 0 && waited < DRAIN_LIMIT) begin
      idle_cycles(1);
      waited++;
      choice = credit_choice(c);
    end
    if (choice < 0) begin
      fail($sformatf("port %0d: no credit came back", c));
    end
    pool = choice == 1;
  endtask

  task automatic credit_traffic(input int segments, input int max_gap, input int exclude);
    int sent;
    int c;
    int choice;
    segment_t seg;
    sent = 0;
    while (sent < segments) begin
      c = $urandom_range(CHANNELS - 1);
      choice = credit_choice(c);
      if (c == exclude || choice < 0) begin
        idle_cycles(1);
        continue;
      end
      seg = make_segment(c, 1'b0, -1);
      seg.pool = choice == 1;
      send_segment(seg, max_gap);
      sent++;
    end
  endtask

  // segments packed into flits as the transmitter lays them out, with the
  // pieces of a flit on consecutive cycles and one payload
  task automatic packed_traffic(input int segments, input int max_gap);
    segment_t seg;
    segment_t carry_seg;
    segment_t flit_seg[3];
    bit flit_first[3];
    bit flit_last[3];
    int flit_start[3];
    int flit_note[3];
    logic [FLIT_PAYLOAD_BYTES-1:0] flit_mask[3];
    logic [FLIT_PAYLOAD_WIDTH-1:0] payload;
    logic [23:0] header_bits;
    bit carry;
    bit close_early;
    int carry_start;
    int carry_note;
    int sent;
    int pieces;
    int position;
    int start;
    int c;
    int choice;
    int verdict;
    int split;
    sent  = 0;
    carry = 1'b0;
    while (sent < segments || carry) begin
      for (int k = 0; k < FLIT_PAYLOAD_BYTES; k++) begin
        payload[k*8+:8] = 8'($urandom);
      end
      pieces   = 0;
      position = 0;

      // rest of the segment that straddled out of the previous flit
      if (carry) begin
        split = carry_start == 0 ? 0 : FLIT_PAYLOAD_BYTES - carry_start;
        flit_mask[0] = '0;
        for (int b = split; b < carry_seg.length; b++) begin
          payload[(b-split)*8+:8] = carry_seg.bytes[b];
          flit_mask[0][b-split]   = 1'b1;
        end
        flit_seg[0] = carry_seg;
        flit_first[0] = 1'b0;
        flit_last[0] = 1'b1;
        flit_start[0] = carry_start;
        flit_note[0] = carry_note;
        position = carry_seg.length - split;
        pieces = 1;
        carry = 1'b0;
      end

      // new segments while the flit has room
      close_early = 1'b0;
      while (pieces < 3 && position <= SEG_HDR_LAST_OFFSET && sent < segments && !close_early) begin
        choice = -1;
        for (int tries = 0; tries < CHANNELS && choice < 0; tries++) begin
          c = $urandom_range(CHANNELS - 1);
          choice = credit_choice(c);
        end
        if (choice < 0) begin
          break;
        end
        seg = make_segment(c, 1'b0, -1);
        seg.pool = choice == 1;
        start = position == SEG_HDR_LAST_OFFSET ? 0 : position + SEG_HDR_BYTES;
        header_bits = 24'(header_of(seg));
        for (int k = 0; k < SEG_HDR_BYTES; k++) begin
          payload[(position+k)*8+:8] = header_bits[k*8+:8];
        end
        verdict = model_first_piece(seg);
        flit_seg[pieces] = seg;
        flit_first[pieces] = 1'b1;
        flit_start[pieces] = start;
        flit_note[pieces] = note_for(seg, verdict);
        flit_mask[pieces] = '0;
        if (start == 0 || start + seg.length > FLIT_PAYLOAD_BYTES) begin
          split = start == 0 ? 0 : FLIT_PAYLOAD_BYTES - start;
          for (int b = 0; b < split; b++) begin
            payload[(start+b)*8+:8] = seg.bytes[b];
            flit_mask[pieces][start+b] = 1'b1;
          end
          flit_last[pieces] = seg.length == 0;
          carry = seg.length != 0;
          carry_seg = seg;
          carry_start = start;
          carry_note = flit_note[pieces];
          position = FLIT_PAYLOAD_BYTES;
        end else begin
          for (int b = 0; b < seg.length; b++) begin
            payload[(start+b)*8+:8] = seg.bytes[b];
            flit_mask[pieces][start+b] = 1'b1;
          end
          flit_last[pieces] = 1'b1;
          position = start + seg.length;
        end
        count_case(seg, verdict, start, carry);
        pieces++;
        sent++;
        close_early = $urandom_range(7) == 0;
      end

      for (int i = 0; i < pieces; i++) begin
        present_piece(flit_seg[i], flit_first[i], flit_last[i], flit_start[i], payload,
                      flit_mask[i], flit_note[i]);
      end
      idle_cycles((pieces < 2 ? 2 - pieces : 0) + $urandom_range(max_gap));
    end
  endtask

  // reset in mid-traffic, then a first piece in the first cycle out of reset
  task automatic reset_in_traffic();
    segment_t seg;
    int port;
    set_ready(30, 100);
    credit_traffic(400, 0, -1);
    port = $urandom_range(CHANNELS - 1);
    seg  = make_directed(port, 1'b1, 1'b1, 40);
    drive_piece(seg, 1'b1, 1'b0, FLIT_PAYLOAD_BYTES - 17, 0, 17, NOTE_KEPT);
    @(negedge clk);
    rst_n <= 1'b0;
    piece_valid <= 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      expected[c].delete();
      stale[c].delete();
      after_flush[c] = 1'b0;
      delivered_open[c] = 1'b0;
      model_in_packet[c] = 1'b0;
      packet_left[c] = 0;
    end
    for (int k = 0; k < CLASSES; k++) begin
      sent_count[k] = 0;
    end
    expected_drops = 0;
    seen_drops = 0;
    repeat (5) @(negedge clk);
    release_with_piece = 1'b1;
    seg = make_segment(port, 1'b1, $urandom_range(SEG_MAX_BYTES, 1));
    send_segment(seg, 0);
    if (release_with_piece) begin
      fail("reset: the first piece was not in the first cycle out of reset");
    end
    credit_traffic(400, 1, -1);
  endtask

  // phase checks
  task automatic wait_drained(input string phase);
    int waited;
    bit busy;
    waited = 0;
    do begin
      idle_cycles(1);
      waited++;
      busy = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        if (!stalled[c] && (expected[c].size() != 0 || tvalid[c])) begin
          busy = 1'b1;
        end
      end
    end while (busy && waited < DRAIN_LIMIT);
    if (busy) begin
      fail($sformatf("%s: egress did not drain", phase));
      for (int c = 0; c < CHANNELS; c++) begin
        if (expected[c].size() != 0) begin
          $display("  port %0d still expects %0d beats", c, expected[c].size());
        end
      end
    end
    idle_cycles(8);
  endtask

  // every credit is back and stays put once the traffic has stopped
  task automatic check_credits(input string phase);
    idle_cycles(2 * CREDIT_LIMIT);
    for (int k = 0; k < CLASSES; k++) begin
      if (int'(credit[k]) != (sent_count[k] & 8'hff)) begin
        fail($sformatf(
             "%s: credit class %0d is %0d, want %0d", phase, k, credit[k], sent_count[k] & 8'hff));
      end
    end
    if (seen_drops != expected_drops) begin
      fail($sformatf("%s: %0d drops seen, %0d expected", phase, seen_drops, expected_drops));
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (after_flush[c] && (delivered_open[c] || stale[c].size() != 0)) begin
        fail($sformatf("%s: port %0d never closed its packet after flush", phase, c));
      end
    end
    $display("%s: done at cycle %0d, %0d beats, %0d drops", phase, cycle, beats_seen, seen_drops);
  endtask

  task automatic set_ready(input int low, input int high);
    for (int c = 0; c < CHANNELS; c++) begin
      ready_percent[c] = $urandom_range(high, low);
      stalled[c] = 1'b0;
    end
  endtask

  task automatic apply_flush();
    @(negedge clk);
    piece_valid <= 1'b0;
    flush <= 1'b1;
    @(negedge clk);
    flush <= 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      stale[c].delete();
      if (flush_held[c]) begin
        stale[c].push_back(expected[c][0]);
      end
      expected[c].delete();
      after_flush[c] = 1'b1;
      had_stale[c] = 1'b0;
      model_in_packet[c] = 1'b0;
      packet_left[c] = 0;
    end
    for (int k = 0; k < CLASSES; k++) begin
      sent_count[k] = 0;
    end
    fill_used = 0;
  endtask

  // every data offset with and without a second piece, and zero-length
  // segments in each sop and eop combination
  task automatic offset_sweep();
    segment_t seg;
    int c;
    int length;
    bit pool;
    c = $urandom_range(CHANNELS - 1);
    for (int start = FIRST_OFFSET; start <= LAST_OFFSET; start++) begin
      for (int two = 0; two < 2; two++) begin
        c = (c + 1) % CHANNELS;
        if (start == LAST_OFFSET) begin
          length = two ? $urandom_range(SEG_MAX_BYTES, 1) : 0;
        end else if (two) begin
          length = $urandom_range(SEG_MAX_BYTES, FLIT_PAYLOAD_BYTES - start + 1);
        end else if ($urandom_range(1)) begin
          length = FLIT_PAYLOAD_BYTES - start;
        end else begin
          length = $urandom_range(FLIT_PAYLOAD_BYTES - start, 1);
        end
        wait_credit(c, pool);
        seg = make_segment(c, 1'b0, length);
        seg.pool = pool;
        send_segment_at(seg, start == LAST_OFFSET ? 0 : start, 1);
      end
    end
    for (int i = 0; i < 8; i++) begin
      c = $urandom_range(CHANNELS - 1);
      if (packet_left[c] != 0) begin
        continue;
      end
      wait_credit(c, pool);
      seg = make_directed(c, 1'b1, 1'b1, 0);
      seg.pool = pool;
      send_segment(seg, 1);
      wait_credit(c, pool);
      seg = make_directed(c, 1'b1, 1'b0, 0);
      seg.pool = pool;
      send_segment(seg, 1);
      wait_credit(c, pool);
      seg = make_directed(c, 1'b0, 1'b0, $urandom_range(SEG_MAX_BYTES, 1));
      seg.pool = pool;
      send_segment(seg, 1);
      wait_credit(c, pool);
      seg = make_directed(c, 1'b0, 1'b0, 0);
      seg.pool = pool;
      send_segment(seg, 1);
      wait_credit(c, pool);
      seg = make_directed(c, 1'b0, 1'b1, 0);
      seg.pool = pool;
      send_segment(seg, 1);
    end
  endtask

  // segments without sop on channels outside a packet, in every piece shape
  task automatic no_sop_drops();
    segment_t seg;
    int c;
    int start;
    int length;
    bit pool;
    for (c = 0; c < CHANNELS; c++) begin
      if (model_in_packet[c]) begin
        wait_credit(c, pool);
        seg = make_directed(c, 1'b0, 1'b1, $urandom_range(SEG_MAX_BYTES));
        seg.pool = pool;
        send_segment(seg, 1);
      end
    end
    for (int i = 0; i < 12; i++) begin
      c = $urandom_range(CHANNELS - 1);
      wait_credit(c, pool);
      start = $urandom_range(FLIT_PAYLOAD_BYTES - 1, FIRST_OFFSET);
      case (i % 4)
        0: length = $urandom_range(FLIT_PAYLOAD_BYTES - start, 1);
        1: begin
          start  = 0;
          length = $urandom_range(SEG_MAX_BYTES, 1);
        end
        2: length = 0;
        default: length = $urandom_range(SEG_MAX_BYTES, FLIT_PAYLOAD_BYTES - start + 1);
      endcase
      seg = make_directed(c, 1'b0, i % 3 == 0, length);
      seg.pool = pool;
      packet_left[c] = 0;
      send_segment_at(seg, start, 2);
    end
  endtask

  // one beat per cycle, with one cycle per 56-byte segment allowed for the
  // change of segment. Beside busy ports, a port under the floor of 0.63 is
  // an error of its own, which no known issue lists.
  task automatic measure_rate(input string phase, input bit shared, input int port);
    segment_t seg;
    int window;
    bit pool;
    set_ready(20, 100);
    stalled[port] = 1'b1;
    for (int i = 0; i < RATE_SEGMENTS; i++) begin
      wait_credit(port, pool);
      seg = make_segment(port, 1'b0, SEG_MAX_BYTES);
      seg.pool = pool;
      send_segment(seg, 0);
    end
    rate_port = port;
    rate_beats = 0;
    stall_bursts = shared;
    pace_rate = PACE_SHARED;
    pace_budget = 0;
    fork
      if (shared) begin
        credit_traffic(1500, 0, port);
      end
      begin
        repeat (40) @(negedge clk);
        ready_percent[port] = 100;
        stalled[port] = 1'b0;
      end
    join
    pace_rate = 0;
    wait_drained(phase);
    stall_bursts = 1'b0;
    window = rate_last - rate_first + 1;
    if (rate_beats != RATE_BEATS) begin
      fail($sformatf(
           "%s: port %0d delivered %0d of %0d backlog beats", phase, port, rate_beats, RATE_BEATS));
    end else begin
      $display("%s: port %0d took %0d beats in %0d cycles, %0.3f beats per cycle (at least 0.875)",
               phase, port, rate_beats, window, real'(rate_beats) / real'(window));
      if (shared && RATE_FLOOR_CYCLES * rate_beats < RATE_FLOOR_BEATS * window) begin
        fail($sformatf("%s: port %0d took %0d beats in %0d cycles, under the floor of 0.63",
                       phase, port, rate_beats, window));
      end
      if (8 * rate_beats < 7 * window) begin
        fail($sformatf("%s: %0d beats in %0d cycles is below 7 in 8", phase, rate_beats, window));
      end
    end
    rate_port = -1;
    check_credits(phase);
  endtask

  // every port stalled while the buffer fills, then all ready at once while
  // traffic goes on
  task automatic release_all();
    set_ready(100, 100);
    for (int c = 0; c < CHANNELS; c++) begin
      stalled[c] = 1'b1;
    end
    credit_traffic(RELEASE_FILL, 0, -1);
    idle_cycles(20);
    wait_max = 0;
    wait_max_port = -1;
    fork
      credit_traffic(1500, 0, -1);
      begin
        repeat (2) @(negedge clk);
        for (int c = 0; c < CHANNELS; c++) begin
          stalled[c] = 1'b0;
        end
      end
    join
    wait_drained("release all");
    $display("release all: longest wait of a ready port with a stored beat %0d cycles on port %0d",
             wait_max, wait_max_port);
    check_credits("release all");
  endtask

  task automatic end_test(input bit all_phases);
    if (all_phases) begin
      check_cases();
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  endtask

  // +rate_shared_only runs the shared rate phase alone after reset, on every
  // port in turn or on the one port that +rate_port names, and
  // +skip_rate_shared runs every phase but that one
  initial begin
    int seed;
    int port;
    int middle_port;
    int end_port;
    int start;
    bit pool;
    bit shared_only;
    bit release_only;
    bit skip_shared;
    segment_t seg;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    shared_only  = $test$plusargs("rate_shared_only");
    release_only = $test$plusargs("release_all_only");
    skip_shared  = $test$plusargs("skip_rate_shared");
    void'($urandom(seed));
    $display("tb_rxbuf seed %0d", seed);
    errors = 0;
    cycle = 0;
    beats_seen = 0;
    expected_drops = 0;
    seen_drops = 0;
    fill_mode = 1'b0;
    fill_used = 0;
    latency_channel = -1;
    latency_seen = 0;
    rate_port = -1;
    rate_beats = 0;
    wait_max = 0;
    wait_max_port = -1;
    pace_rate = 0;
    pace_budget = 0;
    stall_bursts = 1'b0;
    settle = 1;
    reset_edges = 0;
    release_with_piece = 1'b0;
    note_kind = NOTE_KEPT;
    note_class = 0;
    held_then_close = 0;
    held_last_no_close = 0;
    close_direct = 0;
    drop_pool_hits = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      packet_left[c] = 0;
      model_in_packet[c] = 1'b0;
      after_flush[c] = 1'b0;
      had_stale[c] = 1'b0;
      delivered_open[c] = 1'b0;
      open_user[c] = '0;
      wait_run[c] = 0;
      stalled[c] = 1'b0;
      stall_left[c] = 0;
      flush_held[c] = 1'b0;
      ready_percent[c] = 100;
    end
    for (int k = 0; k < CLASSES; k++) begin
      sent_count[k] = 0;
      returned[k] = 0;
      floor_count[k] = 0;
      ceiling_count[k] = 0;
      last_credit[k] = 0;
    end
    for (int d = 0; d <= LAST_OFFSET; d++) begin
      offset_hits[d][0] = 0;
      offset_hits[d][1] = 0;
    end
    for (int i = 0; i < 3; i++) begin
      drop_hits[i][0] = 0;
      drop_hits[i][1] = 0;
    end
    for (int i = 0; i < 2; i++) begin
      zero_hits[i][0] = 0;
      zero_hits[i][1] = 0;
    end
    rst_n = 1'b0;
    flush = 1'b0;
    piece_valid = 1'b0;
    repeat (6) @(negedge clk);
    for (int c = 0; c < CHANNELS; c++) begin
      if (tvalid[c]) begin
        fail($sformatf("port %0d: TVALID high in reset", c));
      end
    end
    rst_n <= 1'b1;
    idle_cycles(4);

    if (shared_only) begin
      if ($value$plusargs("rate_port=%d", port)) begin
        measure_rate("rate shared", 1'b1, port);
      end else begin
        for (int c = 0; c < CHANNELS; c++) begin
          measure_rate("rate shared", 1'b1, c);
        end
      end
      end_test(1'b0);
    end
    if (release_only) begin
      release_all();
      end_test(1'b0);
    end

    // a segment without sop right after reset is dropped
    seg = make_segment(3, 1'b0, 20);
    seg.sop = 1'b0;
    seg.eop = 1'b0;
    packet_left[3] = 0;
    send_segment(seg, 0);
    wait_drained("no sop after reset");
    check_credits("no sop after reset");

    // link to TVALID latency on an idle port
    set_ready(100, 100);
    for (int i = 0; i < 8; i++) begin
      port = $urandom_range(CHANNELS - 1);
      seg  = make_segment(port, 1'b1, $urandom_range(SEG_MAX_BYTES, 1));
      void'(model_first_piece(seg));
      drive_piece(seg, 1'b1, 1'b1, $urandom_range(FLIT_PAYLOAD_BYTES - seg.length), 0, seg.length,
                  NOTE_KEPT);
      latency_channel = port;
      latency_seen = -1;
      @(posedge clk);
      latency_start = cycle;
      idle_cycles(1);
      repeat (LATENCY_LIMIT + 2) @(posedge clk);
      if (latency_seen < 0) begin
        fail($sformatf("port %0d: no TVALID after the link", port));
      end else if (latency_seen - latency_start > LATENCY_LIMIT) begin
        fail($sformatf(
             "port %0d: TVALID %0d cycles after the link", port, latency_seen - latency_start));
      end
      latency_channel = -1;
      wait_drained("latency");
    end
    check_credits("latency");

    // every start offset, each with and without a second piece
    set_ready(30, 100);
    offset_sweep();
    wait_drained("offsets");
    check_credits("offsets");

    // segments without sop outside a packet
    set_ready(50, 100);
    no_sop_drops();
    wait_drained("no sop");
    check_credits("no sop");

    // random traffic within credits
    set_ready(20, 100);
    credit_traffic(3000, 2, -1);
    wait_drained("random");
    check_credits("random");

    // segments packed into flits, with long stalls
    set_ready(20, 100);
    stall_bursts = 1'b1;
    packed_traffic(3000, 1);
    stall_bursts = 1'b0;
    wait_drained("packed");
    check_credits("packed");

    // back-to-back pieces with little backpressure, so ports contend for banks
    set_ready(90, 100);
    credit_traffic(3000, 0, -1);
    wait_drained("busy");
    check_credits("busy");

    // one port stalled for good while the others run
    set_ready(50, 100);
    port = $urandom_range(CHANNELS - 1);
    stalled[port] = 1'b1;
    credit_traffic(2000, 1, -1);
    wait_drained("stalled port");
    if (expected[port].size() == 0) begin
      fail("stalled port: nothing was held back");
    end
    stalled[port] = 1'b0;
    wait_drained("stalled port release");
    check_credits("stalled port");

    // one port with a backlog and a sink that is always ready, alone and
    // with the other ports running under random stalls
    port = $urandom_range(CHANNELS - 1);
    void'($value$plusargs("rate_port=%d", port));
    measure_rate("rate alone", 1'b0, port);
    if (!skip_shared) begin
      port = $urandom_range(CHANNELS - 1);
      void'($value$plusargs("rate_port=%d", port));
      measure_rate("rate shared", 1'b1, port);
    end

    // fill every slot, then drop segments for lack of one. a dropped middle
    // or eop segment leaves its packet state as if it had been kept
    set_ready(100, 100);
    port = $urandom_range(CHANNELS - 1);
    middle_port = (port + 9) % CHANNELS;
    end_port = (port + 10) % CHANNELS;
    stalled[port] = 1'b1;
    stalled[middle_port] = 1'b1;
    stalled[end_port] = 1'b1;
    fill_mode = 1'b1;
    fill_used = 0;
    seg = make_directed(middle_port, !model_in_packet[middle_port], 1'b0, SEG_MAX_BYTES);
    send_segment(seg, 0);
    seg = make_directed(end_port, !model_in_packet[end_port], 1'b0, SEG_MAX_BYTES);
    send_segment(seg, 0);
    for (int i = 0; i < SLOTS + 6; i++) begin
      seg = make_segment(port, 1'b1, SEG_MAX_BYTES);
      seg.eop = 1'b1;
      packet_left[port] = 0;
      send_segment(seg, 0);
    end
    for (int i = 0; i < 8; i++) begin
      port = (port + 1) % CHANNELS;
      if (i % 2 == 0) begin
        seg   = make_directed(port, 1'b1, 1'b1, SEG_MAX_BYTES);
        start = (i % 4 == 0) ? 0 : $urandom_range(FLIT_PAYLOAD_BYTES - 1, FIRST_OFFSET);
      end else begin
        seg   = make_directed(port, 1'b1, 1'b1, $urandom_range(8));
        start = $urandom_range(FLIT_PAYLOAD_BYTES - 8, FIRST_OFFSET);
      end
      seg.pool = i % 3 == 1;
      send_segment_at(seg, start, 1);
    end
    port = (port + CHANNELS - 8) % CHANNELS;
    seg  = make_directed(middle_port, 1'b0, 1'b0, $urandom_range(SEG_MAX_BYTES, 1));
    send_segment(seg, 1);
    seg = make_directed(end_port, 1'b0, 1'b1, $urandom_range(SEG_MAX_BYTES, 1));
    send_segment(seg, 1);
    fill_mode = 1'b0;
    idle_cycles(10);
    stalled[port] = 1'b0;
    stalled[middle_port] = 1'b0;
    stalled[end_port] = 1'b0;
    wait_drained("full");
    wait_credit(middle_port, pool);
    seg = make_directed(middle_port, 1'b0, 1'b1, $urandom_range(SEG_MAX_BYTES, 1));
    seg.pool = pool;
    send_segment(seg, 1);
    wait_credit(end_port, pool);
    seg = make_directed(end_port, 1'b0, 1'b0, $urandom_range(SEG_MAX_BYTES, 1));
    seg.pool = pool;
    send_segment(seg, 1);
    wait_drained("full");
    check_credits("full");
    if (seen_drops < 18) begin
      fail("full: the overflow segments were not dropped");
    end

    // flush with ports holding a beat inside a packet, drained inside a
    // packet, holding a last beat and at a packet boundary
    set_ready(30, 100);
    credit_traffic(300, 1, -1);
    set_ready(100, 100);
    wait_drained("before flush");
    for (int c = 0; c < CHANNELS; c++) begin
      if (c % 4 == 1 || c % 4 == 2) begin
        seg = make_directed(c, !model_in_packet[c], c % 4 == 2, $urandom_range(SEG_MAX_BYTES, 1));
        send_segment(seg, 0);
      end
    end
    wait_drained("flush setup");
    for (int c = 0; c < CHANNELS; c++) begin
      if (c % 4 == 0 || c % 4 == 3) begin
        stalled[c] = 1'b1;
        if (c % 4 == 0) begin
          seg = make_directed(c, !model_in_packet[c], 1'b0, $urandom_range(SEG_MAX_BYTES, 9));
        end else begin
          seg = make_directed(c, !model_in_packet[c], 1'b1, $urandom_range(8, 1));
        end
        send_segment(seg, 0);
      end
    end
    idle_cycles(20);
    port = 4 * $urandom_range(CHANNELS / 4 - 1) + 2;
    seg  = make_directed(port, 1'b1, 1'b1, 40);
    void'(model_first_piece(seg));
    drive_piece(seg, 1'b1, 1'b0, FLIT_PAYLOAD_BYTES - 17, 0, 17, NOTE_KEPT);
    apply_flush();
    drive_piece(seg, 1'b0, 1'b1, FLIT_PAYLOAD_BYTES - 17, 17, 40, NOTE_KEPT);
    idle_cycles(3);

    // a new packet reaches a port whose close beat still waits for room
    for (int c = 0; c < CHANNELS; c += 4) begin
      seg = make_directed(c, 1'b1, 1'b1, $urandom_range(SEG_MAX_BYTES, 1));
      if (stale[c].size() != 0) begin
        seg.tuser = ~stale[c][0].user;
      end
      send_segment(seg, 0);
    end
    idle_cycles(6);
    for (int c = 0; c < CHANNELS; c++) begin
      stalled[c] = 1'b0;
    end
    seg = make_directed(port, 1'b0, 1'b1, 12);
    send_segment(seg, 0);
    wait_drained("flush");
    check_credits("flush");
    if (held_then_close < CHANNELS / 4 || close_direct < CHANNELS / 4
        || held_last_no_close < CHANNELS / 4) begin
      fail($sformatf(
           "flush: %0d held and closed, %0d closed, %0d held a last beat, want %0d of each",
           held_then_close,
           close_direct,
           held_last_no_close,
           CHANNELS / 4
           ));
    end

    // traffic resumes after the flush
    set_ready(10, 100);
    stall_bursts = 1'b1;
    credit_traffic(2000, 3, -1);
    stall_bursts = 1'b0;
    wait_drained("after flush");
    check_credits("after flush");

    release_all();

    // reset in mid-traffic
    reset_in_traffic();
    wait_drained("reset");
    check_credits("reset");

    end_test(1'b1);
  end

  // every listed case must have happened
  task automatic check_cases();
    int missing;
    missing = 0;
    for (int d = FIRST_OFFSET; d <= LAST_OFFSET; d++) begin
      for (int two = 0; two < 2; two++) begin
        if (offset_hits[d][two] == 0) begin
          missing++;
          fail($sformatf("case: no kept segment at data offset %0d with %0d pieces", d, two + 1));
        end
      end
    end
    for (int sop = 0; sop < 2; sop++) begin
      for (int eop = 0; eop < 2; eop++) begin
        if (zero_hits[sop][eop] == 0) begin
          fail($sformatf("case: no zero-length segment with sop %0d eop %0d", sop, eop));
        end
      end
    end
    if (drop_hits[DROP_NO_SOP][0] == 0 || drop_hits[DROP_NO_SOP][1] == 0) begin
      fail("case: no drop without sop for one of the piece counts");
    end
    if (drop_hits[DROP_NO_SLOT][0] == 0 || drop_hits[DROP_NO_SLOT][1] == 0) begin
      fail("case: no drop without a slot for one of the piece counts");
    end
    if (drop_pool_hits == 0) begin
      fail("case: no drop on pool credit");
    end
    $display("cases: offsets 3 to 56 with one and two pieces%s",
             missing == 0 ? "" : " (incomplete)");
    $display("cases: zero length sop/eop 00 %0d, 01 %0d, 10 %0d, 11 %0d", zero_hits[0][0],
             zero_hits[0][1], zero_hits[1][0], zero_hits[1][1]);
    $display("cases: drops without sop %0d+%0d, without slot %0d+%0d (one+two pieces), %0d on pool",
             drop_hits[DROP_NO_SOP][0], drop_hits[DROP_NO_SOP][1], drop_hits[DROP_NO_SLOT][0],
             drop_hits[DROP_NO_SLOT][1], drop_pool_hits);
    $display("cases: flush closes %0d after a held beat, %0d direct, %0d held last beats",
             held_then_close, close_direct, held_last_no_close);
  endtask

  initial begin
    #50000000;
    $fatal(1, "TEST FAILED: timeout");
  end

endmodule
