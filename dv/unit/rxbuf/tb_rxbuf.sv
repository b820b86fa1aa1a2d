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

  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic [3:0]  user;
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
  bit    delivered_open[CHANNELS];
  bit    model_in_packet[CHANNELS];
  int    sent_count[CLASSES];
  int    expected_drops;
  int    seen_drops;
  int    errors;
  int    cycle;
  int    beats_seen;
  int    close_beats;

  // traffic state
  int    packet_left[CHANNELS];
  bit [3:0] packet_user[CHANNELS];
  int    ready_percent[CHANNELS];
  bit    stalled[CHANNELS];
  bit    fill_mode;
  int    fill_used;
  int    latency_channel;
  int    latency_start;
  int    latency_seen;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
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
    end
  end

  task automatic check_beat(input int c);
    beat_t got;
    beat_t want;
    got.data = tdata[c];
    got.keep = tkeep[c];
    got.last = tlast[c];
    got.user = tuser[c];
    beats_seen++;
    if (after_flush[c]) begin
      if (stale[c].size() != 0 && same_beat(got, stale[c][0])) begin
        void'(stale[c].pop_front());
        delivered_open[c] = !got.last;
        return;
      end
      after_flush[c] = 1'b0;
      stale[c].delete();
      if (delivered_open[c]) begin
        if (got.keep != 0 || !got.last) begin
          fail($sformatf("port %0d: expected the empty TLAST beat after flush", c));
        end
        close_beats++;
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
    delivered_open[c] = !got.last;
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

  always @(negedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      tready[c] <= !stalled[c] && ($urandom_range(99) < ready_percent[c]);
    end
  end

  // segment expansion into egress beats
  function automatic void expect_segment(input segment_t seg);
    beat_t beat;
    int words;
    if (seg.sop) begin
      packet_user[seg.channel] = seg.tuser;
    end
    if (seg.length == 0) begin
      if (seg.eop) begin
        beat.data = '0;
        beat.keep = '0;
        beat.last = 1'b1;
        beat.user = packet_user[seg.channel];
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

  // piece driver
  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      piece_valid <= 1'b0;
      piece_hdr   <= seg_hdr_t'($urandom);
      piece_first <= 1'($urandom);
      piece_last  <= 1'($urandom);
      piece_mask  <= FLIT_PAYLOAD_BYTES'({$urandom, $urandom});
      piece_offset <= SEG_LEN_WIDTH'($urandom);
    end
  endtask

  // Segment bytes from to to-1 are driven at their payload positions. The
  // data starts at payload offset start, and bytes past the end of the
  // payload continue at offset 0 of the next flit.
  task automatic drive_piece(input segment_t seg, input bit first, input bit last, input int start,
                             input int from, input int to);
    seg_hdr_t hdr;
    logic [FLIT_PAYLOAD_WIDTH-1:0] data;
    logic [FLIT_PAYLOAD_BYTES-1:0] mask;
    int index;
    hdr = '0;
    hdr.channel = 5'(seg.channel);
    hdr.length = SEG_LEN_WIDTH'(seg.length);
    hdr.sop = seg.sop;
    hdr.eop = seg.eop;
    hdr.tuser = seg.tuser;
    hdr.pool = seg.pool;
    for (int k = 0; k < FLIT_PAYLOAD_BYTES; k++) begin
      index = (k - start + FLIT_PAYLOAD_BYTES) % FLIT_PAYLOAD_BYTES;
      mask[k] = index >= from && index < to;
      data[k*8+:8] = mask[k] ? seg.bytes[index] : 8'($urandom);
    end
    @(negedge clk);
    piece_valid <= 1'b1;
    piece_hdr   <= hdr;
    piece_first <= first;
    piece_last  <= last;
    piece_data  <= data;
    piece_mask  <= mask;
    piece_offset <= first ? SEG_LEN_WIDTH'(start) : '0;
  endtask

  // payload offset of the first data byte for a header at a random offset;
  // a header at the last offset puts the data at the start of the next flit
  function automatic int pick_start();
    int header;
    header = ($urandom_range(9) == 0) ? SEG_HDR_LAST_OFFSET : $urandom_range(SEG_HDR_LAST_OFFSET);
    return (header == SEG_HDR_LAST_OFFSET) ? 0 : header + SEG_HDR_BYTES;
  endfunction

  // the model decides at the first piece whether the segment is kept
  function automatic void model_first_piece(input segment_t seg);
    bit allowed;
    bit drop;
    allowed = seg.sop || model_in_packet[seg.channel];
    drop = !allowed || (fill_mode && fill_used >= SLOTS);
    if (allowed) begin
      model_in_packet[seg.channel] = !seg.eop;
    end
    if (drop) begin
      expected_drops++;
    end else begin
      expect_segment(seg);
      fill_used++;
    end
    sent_count[seg.pool?CC_POOL_BASE+seg.channel : seg.channel]++;
  endfunction

  task automatic send_segment(input segment_t seg, input int max_gap);
    int start;
    int split;
    model_first_piece(seg);
    start = pick_start();
    if (start == 0 && seg.length > 0) begin
      drive_piece(seg, 1'b1, 1'b0, 0, 0, 0);
      idle_cycles($urandom_range(max_gap));
      drive_piece(seg, 1'b0, 1'b1, 0, 0, seg.length);
    end else if (start + seg.length > FLIT_PAYLOAD_BYTES) begin
      split = FLIT_PAYLOAD_BYTES - start;
      drive_piece(seg, 1'b1, 1'b0, start, 0, split);
      idle_cycles($urandom_range(max_gap));
      drive_piece(seg, 1'b0, 1'b1, start, split, seg.length);
    end else begin
      drive_piece(seg, 1'b1, 1'b1, start, 0, seg.length);
    end
    idle_cycles($urandom_range(max_gap));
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

  task automatic credit_traffic(input int segments, input int max_gap);
    int sent;
    int c;
    int choice;
    segment_t seg;
    sent = 0;
    while (sent < segments) begin
      c = $urandom_range(CHANNELS - 1);
      choice = credit_choice(c);
      if (choice < 0) begin
        idle_cycles(1);
        continue;
      end
      seg = make_segment(c, 1'b0, -1);
      seg.pool = choice == 1;
      send_segment(seg, max_gap);
      sent++;
    end
  endtask

  // phase checks
  task automatic wait_drained(input string phase, input int skip);
    int waited;
    bit busy;
    waited = 0;
    do begin
      idle_cycles(1);
      waited++;
      busy = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        if (c != skip && (expected[c].size() != 0 || tvalid[c])) begin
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

  task automatic check_credits(input string phase);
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
      if (after_flush[c] && delivered_open[c]) begin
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
      stale[c] = expected[c];
      expected[c].delete();
      after_flush[c] = 1'b1;
      model_in_packet[c] = 1'b0;
      packet_left[c] = 0;
    end
    for (int k = 0; k < CLASSES; k++) begin
      sent_count[k] = 0;
    end
    fill_used = 0;
  endtask

  initial begin
    int seed;
    int port;
    segment_t seg;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_rxbuf seed %0d", seed);
    errors = 0;
    cycle = 0;
    beats_seen = 0;
    close_beats = 0;
    expected_drops = 0;
    seen_drops = 0;
    fill_mode = 1'b0;
    fill_used = 0;
    latency_channel = -1;
    latency_seen = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      packet_left[c] = 0;
      model_in_packet[c] = 1'b0;
      after_flush[c] = 1'b0;
      delivered_open[c] = 1'b0;
      stalled[c] = 1'b0;
      ready_percent[c] = 100;
    end
    for (int k = 0; k < CLASSES; k++) begin
      sent_count[k] = 0;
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

    // a segment without sop right after reset is dropped
    seg = make_segment(3, 1'b0, 20);
    seg.sop = 1'b0;
    seg.eop = 1'b0;
    packet_left[3] = 0;
    send_segment(seg, 0);
    wait_drained("no sop after reset", -1);
    check_credits("no sop after reset");

    // link to TVALID latency on an idle port
    set_ready(100, 100);
    for (int i = 0; i < 8; i++) begin
      port = $urandom_range(CHANNELS - 1);
      seg  = make_segment(port, 1'b1, $urandom_range(SEG_MAX_BYTES, 1));
      model_first_piece(seg);
      drive_piece(seg, 1'b1, 1'b1, $urandom_range(FLIT_PAYLOAD_BYTES - seg.length), 0, seg.length);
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
      wait_drained("latency", -1);
    end
    check_credits("latency");

    // random traffic within credits
    set_ready(20, 100);
    credit_traffic(3000, 2);
    wait_drained("random", -1);
    check_credits("random");

    // back-to-back pieces with little backpressure, so ports contend for banks
    set_ready(90, 100);
    credit_traffic(3000, 0);
    wait_drained("busy", -1);
    check_credits("busy");

    // one port stalled for good while the others run
    set_ready(50, 100);
    port = $urandom_range(CHANNELS - 1);
    stalled[port] = 1'b1;
    credit_traffic(2000, 1);
    wait_drained("stalled port", port);
    if (expected[port].size() == 0) begin
      fail("stalled port: nothing was held back");
    end
    stalled[port] = 1'b0;
    wait_drained("stalled port release", -1);
    check_credits("stalled port");

    // more segments than slots on one stalled channel
    set_ready(100, 100);
    port = $urandom_range(CHANNELS - 1);
    stalled[port] = 1'b1;
    fill_mode = 1'b1;
    fill_used = 0;
    for (int i = 0; i < SLOTS + 6; i++) begin
      seg = make_segment(port, 1'b1, SEG_MAX_BYTES);
      seg.eop = 1'b1;
      packet_left[port] = 0;
      send_segment(seg, 0);
    end
    fill_mode = 1'b0;
    idle_cycles(10);
    stalled[port] = 1'b0;
    wait_drained("full", -1);
    check_credits("full");
    if (seen_drops < 7) begin
      fail("full: the overflow segments were not dropped");
    end

    // flush with ports inside packets and a segment cut in two
    set_ready(30, 100);
    credit_traffic(300, 1);
    wait_drained("before flush", -1);
    for (int c = 0; c < CHANNELS; c += 3) begin
      stalled[c] = 1'b1;
      seg = make_segment(c, 1'b0, $urandom_range(SEG_MAX_BYTES, 9));
      seg.eop = 1'b0;
      packet_left[c] = 2;
      send_segment(seg, 0);
    end
    idle_cycles(20);
    for (int c = 0; c < CHANNELS; c++) begin
      stalled[c] = 1'b0;
    end
    port = $urandom_range(CHANNELS - 1);
    seg  = make_segment(port, 1'b0, 40);
    model_first_piece(seg);
    drive_piece(seg, 1'b1, 1'b0, FLIT_PAYLOAD_BYTES - 17, 0, 17);
    apply_flush();
    drive_piece(seg, 1'b0, 1'b1, FLIT_PAYLOAD_BYTES - 17, 17, 40);
    idle_cycles(3);
    seg = make_segment(port, 1'b0, 12);
    seg.sop = 1'b0;
    packet_left[port] = 0;
    send_segment(seg, 0);
    wait_drained("flush", -1);
    check_credits("flush");
    if (close_beats < (CHANNELS + 2) / 3) begin
      fail($sformatf("flush: %0d ports closed their packet", close_beats));
    end

    // traffic resumes after the flush
    set_ready(10, 100);
    credit_traffic(2000, 3);
    wait_drained("after flush", -1);
    check_credits("after flush");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  initial begin
    #50000000;
    $fatal(1, "TEST FAILED: timeout");
  end

endmodule
