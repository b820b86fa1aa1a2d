module tb_ingress;

  import bl_pkg::*;

  localparam int CHANNELS = 16;
  localparam int BANKS = 4;
  localparam int REGION_WORDS = 32;
  localparam int SEG_MAX = 56;
  localparam int WORD_WIDTH = $clog2(REGION_WORDS);
  localparam int TAG_COUNT = 256;

  // tolerances of the checks, in cycles
  localparam int HOLD_EARLY = 2;
  localparam int HOLD_LATE = 2;
  localparam int CLOSE_LIGHT = 4;
  localparam int CLOSE_LOADED = 36;
  localparam int EMPTY_RUN = 3;
  localparam int READ_WAIT = 8;
  localparam int STALL_LIMIT = 24;
  localparam int REGION_SLACK = 6;
  localparam int SPARSE_BACKLOG = 2;
  localparam int SPARSE_STALL = 8;
  localparam int PENDING_MAX = 8;
  localparam int HANG_LIMIT = 2000;
  localparam int DRAIN_LIMIT = 5000;
  localparam int MAX_ERRORS = 10;

  // scenarios, picked by seed modulo 10 or by +test=
  typedef enum int {
    T_RANDOM = 0,
    T_CLOSE_RULES = 1,
    T_HOLD_IN_WORD = 2,
    T_REGION_FULL = 3,
    T_DESC_FULL = 4,
    T_FULL_RATE = 5,
    T_SPARSE = 6,
    T_RESET = 7,
    T_TWO_CLOSES = 8,
    T_SPARSE_RANDOM = 9
  } test_t;

  localparam string TEST_NAMES[10] = '{
      "random",
      "close_rules",
      "hold_in_word",
      "region_full",
      "desc_full",
      "full_rate",
      "sparse",
      "reset",
      "two_closes",
      "sparse_random"
  };

  typedef enum int {
    MODE_RANDOM,
    MODE_FULL,
    MODE_SAMPLE,
    MODE_TRICKLE
  } mode_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    bit          last;
    logic [3:0]  user;
    int          due;
  } beat_t;

  // one accepted byte, or the end of a packet
  typedef struct {
    logic [7:0] data;
    bit         last;
    bit         null_last;
    logic [3:0] user;
    int         cycle;
  } item_t;

  typedef struct {
    int length;
    bit sop;
    bit eop;
  } expect_t;

  class stream_source;
    beat_t planned[$];
    beat_t current;
    bit    presenting;
    int    next_due;
    int    beats;
    int    bytes;
    int    stall_cycles;
    int    stall_run;
    int    stall_max;
    int    backlog_max;

    function bit offer(int now);
      if (!presenting && planned.size() != 0 && planned[0].due <= now) begin
        current = planned.pop_front();
        presenting = 1'b1;
      end
      return presenting;
    endfunction

    function int backlog(int now);
      int n = int'(presenting);
      foreach (planned[i]) begin
        if (planned[i].due <= now) n++;
      end
      return n;
    endfunction

    function bit idle();
      return !presenting && planned.size() == 0;
    endfunction

    function void clear_stats();
      stall_run = 0;
      beats = 0;
      bytes = 0;
      stall_cycles = 0;
      stall_max = 0;
      backlog_max = 0;
    endfunction
  endclass

  class read_entry;
    int         tag;
    int         channel;
    int         word;
    int         length;
    int         words;
    int         next;
    bit         discard;
    bit         checked;
    int         progress;
    int         push_cycle;
    logic [7:0] data       [SEG_MAX];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [CHANNELS-1:0] s_tvalid;
  logic [CHANNELS-1:0] s_tready;
  logic [CHANNELS-1:0][AXIS_DATA_WIDTH-1:0] s_tdata;
  logic [CHANNELS-1:0][AXIS_KEEP_WIDTH-1:0] s_tkeep;
  logic [CHANNELS-1:0] s_tlast;
  logic [CHANNELS-1:0][AXIS_USER_WIDTH-1:0] s_tuser;
  logic [7:0] hold_cycles;
  logic [CHANNELS-1:0] desc_valid;
  seg_desc_t [CHANNELS-1:0] desc_head;
  logic [CHANNELS-1:0][$clog2(SEGBUF_REGION_WORDS)-1:0] desc_word;
  logic [CHANNELS-1:0] desc_pop;
  logic rd_push;
  logic [$clog2(MAX_CHANNELS)-1:0] rd_push_channel;
  logic [$clog2(SEGBUF_REGION_WORDS)-1:0] rd_push_word;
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
  logic busy;

  bl_ingress_pair #(
      .NUM_CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s_axis_tvalid  (s_tvalid),
      .o_s_axis_tready  (s_tready),
      .i_s_axis_tdata   (s_tdata),
      .i_s_axis_tkeep   (s_tkeep),
      .i_s_axis_tlast   (s_tlast),
      .i_s_axis_tuser   (s_tuser),
      .i_hold_cycles    (hold_cycles),
      .o_desc_valid     (desc_valid),
      .o_desc_head      (desc_head),
      .o_desc_word      (desc_word),
      .i_desc_pop       (desc_pop),
      .i_rd_push        (rd_push),
      .i_rd_push_channel(rd_push_channel),
      .i_rd_push_word   (rd_push_word),
      .i_rd_push_len    (rd_push_len),
      .i_rd_push_discard(rd_push_discard),
      .i_rd_push_tag    (rd_push_tag),
      .o_rd_push_ready  (rd_push_ready),
      .o_rd_idle        (rd_idle),
      .o_rd_valid       (rd_valid),
      .o_rd_data        (rd_data),
      .o_rd_tag         (rd_tag),
      .o_rd_word        (rd_word),
      .o_rd_bytes       (rd_bytes),
      .o_busy           (busy)
  );

  always #5 clk = ~clk;

  // run control
  int                 seed;
  test_t              test;
  string              test_name;
  int                 cycle;
  int                 errors;
  int                 hold;
  int                 close_lat;
  int                 reset_from;
  int                 reset_until;
  bit                 in_reset;
  int                 reset_cycle;
  bit                 draining;
  int                 drain_start;
  int                 quiet_run;
  int                 last_progress;
  int                 max_cycles;
  bit                 directed;
  int                 random_pop;
  int                 random_push;
  int                 plan_end;
  int                 trace;

  // sources
  stream_source       source              [ CHANNELS];
  bit                 gen_on              [ CHANNELS];
  mode_t              gen_mode            [ CHANNELS];
  int                 gen_rate            [ CHANNELS];
  int                 gen_min             [ CHANNELS];
  int                 gen_max             [ CHANNELS];
  int                 gen_gap             [ CHANNELS];
  int                 gen_period          [ CHANNELS];
  int                 sample_acc          [ CHANNELS];

  // reference model of the pair
  item_t              expected            [ CHANNELS] [$];
  expect_t            directed_exp        [ CHANNELS] [$];
  bit                 src_first           [ CHANNELS];
  logic         [3:0] src_user            [ CHANNELS];
  bit                 in_packet           [ CHANNELS];
  int                 open_count          [ CHANNELS];
  bit                 late_reported       [ CHANNELS];
  int                 start_word          [ CHANNELS];
  bit                 prev_hold           [ CHANNELS];
  bit                 prev_full           [ CHANNELS];
  int                 prev_first          [ CHANNELS];
  int                 prev_last_cycle     [ CHANNELS];

  // transmitter model
  int                 pop_pct;
  int                 push_pct;
  int                 discard_pct;
  int                 pop_block_until     [ CHANNELS];
  bit                 read_block          [ CHANNELS];
  read_entry          pending             [        $];
  read_entry          channel_reads       [ CHANNELS] [$];
  read_entry          tag_map             [int];
  bit                 stale_tag           [TAG_COUNT];
  int                 next_tag;
  int                 last_push;
  bit                 head_seen           [ CHANNELS];
  int                 head_visible        [ CHANNELS];
  int                 desc_low_run        [ CHANNELS];
  int                 room_run            [ CHANNELS];
  int                 idle_low_run;

  // statistics and cover counts
  int                 seg_total;
  int                 seg_hold;
  int                 seg_full;
  int                 seg_eop;
  int                 seg_zero_sop;
  int                 seg_zero_after;
  int                 seg_hold_in_word;
  int                 seg_two_closes;
  int                 seg_discarded;
  int                 beats_null;
  int                 beats_sparse_keep;
  int                 packets_null_first;
  int                 stall_region;
  int                 stall_desc;
  int                 first_cycle_accepts;
  int                 words_read;
  int                 bytes_read;
  int                 measure_start;

  // reporting

  function automatic void fail(int channel, string message);
    errors++;
    $display("ERROR seed %0d test %s cycle %0d channel %0d: %s", seed, test_name, cycle, channel,
             message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int words_of(int length);
    return (length + 7) / 8;
  endfunction

  function automatic int popcount8(logic [7:0] value);
    int n = 0;
    for (int k = 0; k < 8; k++) n += int'(value[k]);
    return n;
  endfunction

  function automatic bit contiguous_low(logic [7:0] keep);
    return ((keep + 8'd1) & keep) == 8'd0;
  endfunction

  // stimulus

  function automatic logic [7:0] random_keep();
    int pick = $urandom_range(99);
    int count;
    if (pick < 35) return 8'hFF;
    if (pick < 55) begin
      count = $urandom_range(7, 1);
      return 8'((1 << count) - 1);
    end
    if (pick < 80) return 8'($urandom);
    if (pick < 90) return 8'h00;
    if (pick < 95) return 8'(1 << $urandom_range(7));
    count = $urandom_range(7, 1);
    return 8'(8'hFF << count);
  endfunction

  function automatic logic [7:0] trickle_keep();
    int pick = $urandom_range(9);
    if (pick < 4) return 8'((1 << $urandom_range(3, 1)) - 1);
    if (pick < 7) return 8'(1 << $urandom_range(7));
    if (pick < 8) return 8'h00;
    return 8'($urandom);
  endfunction

  function automatic void plan_beat(int c, logic [7:0] keep, bit last, logic [3:0] user, int due);
    beat_t beat;
    beat.data = {$urandom, $urandom};
    beat.keep = keep;
    beat.last = last;
    beat.user = user;
    beat.due  = due;
    source[c].planned.push_back(beat);
  endfunction

  // full beats, then one beat with the low bytes kept
  function automatic int plan_bytes(int c, int count, bit last, logic [3:0] user, int due);
    int left = count;
    int take;
    while (left > 0) begin
      take = (left > 8) ? 8 : left;
      left -= take;
      plan_beat(c, 8'((1 << take) - 1), last && left == 0, user, due);
      user = 4'($urandom);
      due++;
    end
    return due;
  endfunction

  function automatic void expect_segment(int c, int length, bit sop, bit eop);
    expect_t entry;
    entry.length = length;
    entry.sop = sop;
    entry.eop = eop;
    directed_exp[c].push_back(entry);
  endfunction

  function automatic void generate_packet(int c);
    int count = $urandom_range(gen_max[c], gen_min[c]);
    int due = (source[c].next_due > cycle) ? source[c].next_due : cycle;
    logic [3:0] user = 4'($urandom);
    logic [7:0] keep;
    bit last;
    if (gen_mode[c] == MODE_SAMPLE) begin
      for (int i = 0; i < count; i++) begin
        due = sample_acc[c] / 1000;
        sample_acc[c] += gen_period[c];
        plan_beat(c, 8'h0F, i == count - 1, (i == 0) ? user : 4'($urandom), due);
      end
      source[c].next_due = sample_acc[c] / 1000;
      return;
    end
    for (int i = 0; i < count; i++) begin
      last = (i == count - 1);
      case (gen_mode[c])
        MODE_FULL: keep = 8'hFF;
        MODE_TRICKLE: keep = trickle_keep();
        default: keep = random_keep();
      endcase
      plan_beat(c, keep, last, (i == 0) ? user : 4'($urandom), due);
      due++;
      if ($urandom_range(99) >= gen_rate[c]) begin
        due += $urandom_range(3 * 100 / (gen_rate[c] + 1), 1);
      end
      if ($urandom_range(99) < gen_gap[c]) begin
        // gaps near the hold time probe both sides of the close
        if ($urandom_range(1) == 0) due += hold + $urandom_range(12) - 6;
        else due += $urandom_range(2 * hold + 10);
        if (due < cycle) due = cycle;
      end
    end
    source[c].next_due = due;
  endfunction

  // reference model

  function automatic void restart_model();
    for (int c = 0; c < CHANNELS; c++) begin
      expected[c].delete();
      open_count[c] = 0;
      src_first[c] = 1'b1;
      in_packet[c] = 1'b0;
      start_word[c] = 0;
      prev_hold[c] = 1'b0;
      prev_full[c] = 1'b0;
      head_seen[c] = 1'b0;
      desc_low_run[c] = 0;
      room_run[c] = 0;
      foreach (channel_reads[c][i]) begin
        if (!channel_reads[c][i].discard) stale_tag[channel_reads[c][i].tag] = 1'b1;
      end
      channel_reads[c].delete();
    end
    pending.delete();
    tag_map.delete();
  endfunction

  function automatic void accept_beat(int c, beat_t beat);
    item_t item;
    if (src_first[c]) begin
      src_user[c]  = beat.user;
      src_first[c] = 1'b0;
      if (beat.keep == 8'h00) packets_null_first++;
    end
    if (beat.keep == 8'h00) beats_null++;
    else if (!contiguous_low(beat.keep)) beats_sparse_keep++;
    item.user = src_user[c];
    item.cycle = cycle;
    item.last = 1'b0;
    item.null_last = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (beat.keep[k]) begin
        item.data = beat.data[8*k+:8];
        expected[c].push_back(item);
        open_count[c]++;
      end
    end
    if (beat.last) begin
      item.data = 8'h00;
      item.last = 1'b1;
      item.null_last = (beat.keep == 8'h00);
      expected[c].push_back(item);
      src_first[c] = 1'b1;
    end
    source[c].beats++;
    source[c].bytes += popcount8(beat.keep);
    if (trace == c) begin
      $display("trace cycle %0d channel %0d accept keep %02h last %0b user %0h", cycle, c,
               beat.keep, beat.last, beat.user);
    end
    last_progress = cycle;
  endfunction

  // matches a popped descriptor against the accepted stream and returns its bytes
  function automatic bit match_segment(int c, seg_desc_t desc, int word, int visible,
                                       output logic [7:0] data[SEG_MAX]);
    int length = int'(desc.length);
    int first = 0;
    int last_cycle = 0;
    item_t item;
    string text;

    seg_total++;
    if (directed_exp[c].size() != 0) begin
      expect_t want = directed_exp[c].pop_front();
      if (want.length != length || want.sop != desc.sop || want.eop != desc.eop) begin
        fail(c, $sformatf(
             "segment length %0d sop %0b eop %0b, expected length %0d sop %0b eop %0b",
             length,
             desc.sop,
             desc.eop,
             want.length,
             want.sop,
             want.eop
             ));
      end
    end else if (directed) begin
      fail(c, $sformatf(
           "segment length %0d sop %0b eop %0b beyond the expected list", length, desc.sop, desc.eop
           ));
    end

    if (length > SEG_MAX) begin
      fail(c, $sformatf("segment length %0d is over 56", length));
      return 1'b0;
    end
    if (desc.sop == in_packet[c]) begin
      fail(c, $sformatf("sop %0b, expected %0b", desc.sop, !in_packet[c]));
    end
    if (word != start_word[c]) begin
      fail(c, $sformatf("segment starts at word %0d, expected %0d", word, start_word[c]));
    end
    start_word[c] = (start_word[c] + words_of(length)) % REGION_WORDS;

    if (desc.sop && expected[c].size() != 0 && desc.tuser != expected[c][0].user) begin
      fail(c, $sformatf("tuser %0h, expected %0h", desc.tuser, expected[c][0].user));
    end

    if (length == 0) begin
      if (!desc.eop) fail(c, "zero-length segment without eop");
      if (expected[c].size() == 0 || !expected[c][0].last) begin
        fail(c, "zero-length segment where no TLAST is pending");
        return 1'b0;
      end
      item = expected[c].pop_front();
      if (!item.null_last) begin
        fail(c, "zero-length segment although the TLAST beat carried bytes");
      end else if (in_packet[c] && prev_hold[c] && item.cycle < prev_first[c] + hold - HOLD_EARLY) begin
        fail(c, $sformatf(
             {
               "null TLAST beat at cycle %0d came before the open segment's hold ",
               "time (first byte at cycle %0d) but did not close it with eop"
             },
             item.cycle,
             prev_first[c]
             ));
      end
      if (desc.sop) seg_zero_sop++;
      else seg_zero_after++;
      in_packet[c] = 1'b0;
      prev_hold[c] = 1'b0;
      prev_full[c] = 1'b0;
      return 1'b1;
    end

    for (int i = 0; i < length; i++) begin
      if (expected[c].size() == 0) begin
        fail(c, $sformatf("segment of %0d bytes but only %0d bytes were accepted", length, i));
        return 1'b0;
      end
      if (expected[c][0].last) begin
        fail(c, $sformatf("segment of %0d bytes runs past TLAST after %0d bytes", length, i));
        return 1'b0;
      end
      item = expected[c].pop_front();
      open_count[c]--;
      data[i] = item.data;
      if (i == 0) first = item.cycle;
      else if (item.cycle >= first + hold + HOLD_LATE) begin
        fail(c, $sformatf(
             {
               "byte %0d accepted at cycle %0d joined a segment whose hold timer ",
               "expired at cycle %0d"
             },
             i,
             item.cycle,
             first + hold
             ));
      end
      last_cycle = item.cycle;
    end

    if (desc.eop) begin
      if (expected[c].size() == 0 || !expected[c][0].last) begin
        fail(c, "eop on a segment that does not end at TLAST");
      end else begin
        item = expected[c].pop_front();
        if (item.null_last && item.cycle >= first + hold + HOLD_LATE) begin
          fail(c, $sformatf(
               {
                 "null TLAST beat at cycle %0d closed with eop a segment whose hold ",
                 "timer expired at cycle %0d"
               },
               item.cycle,
               first + hold
               ));
        end
        if (prev_full[c] && in_packet[c] && last_cycle == prev_last_cycle[c]) seg_two_closes++;
      end
      seg_eop++;
    end else begin
      if (expected[c].size() != 0 && expected[c][0].last && !expected[c][0].null_last) begin
        fail(c, "segment ends at the last byte of a TLAST beat without eop");
      end
      if (length < SEG_MAX) begin
        seg_hold++;
        if (length % 8 != 0) seg_hold_in_word++;
        if (visible < first + hold) begin
          fail(c, $sformatf(
               {
                 "hold close of %0d bytes visible at cycle %0d, before the hold time ",
                 "of its first byte (cycle %0d + %0d)"
               },
               length,
               visible,
               first,
               hold
               ));
        end
        if (expected[c].size() != 0 && expected[c][0].cycle < first + hold - HOLD_EARLY) begin
          text = expected[c][0].last ? "null TLAST" : "next byte";
          fail(c, $sformatf(
               {
                 "hold close of %0d bytes (first byte at cycle %0d) left out the %s ",
                 "accepted at cycle %0d, before the hold time"
               },
               length,
               first,
               text,
               expected[c][0].cycle
               ));
        end
      end else begin
        seg_full++;
      end
    end

    in_packet[c] = !desc.eop;
    prev_hold[c] = !desc.eop && length < SEG_MAX;
    prev_full[c] = !desc.eop && length == SEG_MAX;
    prev_first[c] = first;
    prev_last_cycle[c] = last_cycle;
    return 1'b1;
  endfunction

  // latest cycle by which the oldest open segment must be visible
  function automatic int close_deadline(int c);
    int count = 0;
    int deadline;
    if (expected[c][0].last) return expected[c][0].cycle + close_lat;
    deadline = expected[c][0].cycle + hold + close_lat;
    foreach (expected[c][i]) begin
      if (expected[c][i].last) begin
        if (expected[c][i].cycle + close_lat < deadline)
          deadline = expected[c][i].cycle + close_lat;
        break;
      end
      count++;
      if (count == SEG_MAX) begin
        if (expected[c][i].cycle + close_lat < deadline)
          deadline = expected[c][i].cycle + close_lat;
        break;
      end
    end
    return deadline;
  endfunction

  function automatic int open_bytes(int c);
    return open_count[c];
  endfunction

  function automatic int unread_words(int c);
    int count = 0;
    foreach (pending[i]) begin
      if (pending[i].channel == c) count += pending[i].words;
    end
    foreach (channel_reads[c][i]) begin
      if (!channel_reads[c][i].discard)
        count += channel_reads[c][i].words - channel_reads[c][i].next;
    end
    return count;
  endfunction

  function automatic int pending_count(int c);
    int count = 0;
    foreach (pending[i]) count += int'(pending[i].channel == c);
    return count;
  endfunction

  // transmitter side

  function automatic void take_read_words();
    int banks_of_tag[int][$];
    int tags[$];
    int indices[$];
    int bank;
    int index;
    int want;
    read_entry entry;

    for (int b = 0; b < BANKS; b++) begin
      if (rd_valid[b]) begin
        int tag = int'(rd_tag[b]);
        if (!tag_map.exists(tag)) begin
          if (stale_tag[tag])
            fail(-1, $sformatf("bank %0d returned a word of tag %0d from before the reset", b, tag
                 ));
          else
            fail(-1, $sformatf(
                 "bank %0d returned a word of tag %0d, which is not outstanding", b, tag));
        end else begin
          banks_of_tag[tag].push_back(b);
        end
        words_read++;
        last_progress = cycle;
      end
    end

    for (int c = 0; c < CHANNELS; c++) begin
      while (channel_reads[c].size() != 0) begin
        entry = channel_reads[c][0];
        if (entry.discard) begin
          void'(channel_reads[c].pop_front());
          continue;
        end
        if (!banks_of_tag.exists(entry.tag)) break;
        indices.delete();
        foreach (banks_of_tag[entry.tag][i])
        indices.push_back(int'(rd_word[banks_of_tag[entry.tag][i]]));
        indices.sort();
        foreach (indices[i]) begin
          if (indices[i] != entry.next + i) begin
            fail(c, $sformatf(
                 "tag %0d returned word %0d, expected word %0d",
                 entry.tag,
                 indices[i],
                 entry.next + i
                 ));
          end
        end
        foreach (banks_of_tag[entry.tag][i]) begin
          bank  = banks_of_tag[entry.tag][i];
          index = int'(rd_word[bank]);
          if (index >= entry.words) continue;
          want = (entry.length - 8 * index > 8) ? 8 : entry.length - 8 * index;
          if (int'(rd_bytes[bank]) != want) begin
            fail(c, $sformatf(
                 "tag %0d word %0d has %0d bytes, expected %0d",
                 entry.tag,
                 index,
                 rd_bytes[bank],
                 want
                 ));
          end
          if (bank != (entry.word + index + c) % BANKS) begin
            fail(c, $sformatf(
                 "tag %0d word %0d came from bank %0d, expected bank %0d",
                 entry.tag,
                 index,
                 bank,
                 (entry.word + index + c) % BANKS
                 ));
          end
          for (int k = 0; k < want; k++) begin
            if (entry.checked && rd_data[bank][8*k+:8] !== entry.data[8*index+k]) begin
              fail(c, $sformatf(
                   "tag %0d segment byte %0d is %02h, expected %02h",
                   entry.tag,
                   8 * index + k,
                   rd_data[bank][8*k+:8],
                   entry.data[8*index+k]
                   ));
            end
          end
          bytes_read += want;
        end
        entry.next += indices.size();
        entry.progress = cycle;
        banks_of_tag.delete(entry.tag);
        if (entry.next >= entry.words) begin
          tag_map.delete(entry.tag);
          void'(channel_reads[c].pop_front());
          if (channel_reads[c].size() != 0) channel_reads[c][0].progress = cycle;
        end else begin
          break;
        end
      end
    end

    tags.delete();
    foreach (banks_of_tag[tag]) tags.push_back(tag);
    foreach (tags[i]) begin
      fail(tag_map[tags[i]].channel, $sformatf("tag %0d returned a word out of push order", tags[i]
           ));
    end

    for (int c = 0; c < CHANNELS; c++) begin
      if (channel_reads[c].size() != 0 && !channel_reads[c][0].discard &&
          cycle - channel_reads[c][0].progress > READ_WAIT) begin
        fail(c, $sformatf(
             "read of tag %0d waited %0d cycles for a word",
             channel_reads[c][0].tag,
             cycle - channel_reads[c][0].progress
             ));
        channel_reads[c][0].progress = cycle;
      end
    end
  endfunction

  function automatic void pop_descriptor();
    int candidates[$];
    int c;
    read_entry entry;
    logic [7:0] bytes[SEG_MAX];

    desc_pop = '0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (desc_valid[ch]) begin
        desc_low_run[ch] = 0;
        if (!head_seen[ch]) begin
          head_seen[ch] = 1'b1;
          head_visible[ch] = cycle;
        end
        if (cycle >= pop_block_until[ch] && pending_count(ch) < PENDING_MAX)
          candidates.push_back(ch);
      end else begin
        desc_low_run[ch]++;
      end
    end
    if (candidates.size() == 0 || $urandom_range(99) >= pop_pct) return;

    c = candidates[$urandom_range(candidates.size()-1)];
    desc_pop[c] = 1'b1;
    head_seen[c] = 1'b0;
    late_reported[c] = 1'b0;
    last_progress = cycle;
    entry = new();
    entry.channel = c;
    entry.word = int'(desc_word[c]);
    entry.length = int'(desc_head[c].length);
    entry.words = words_of(entry.length);
    entry.next = 0;
    entry.discard = ($urandom_range(99) < discard_pct);
    entry.checked = match_segment(c, desc_head[c], entry.word, head_visible[c], bytes);
    entry.data = bytes;
    if (trace == c) begin
      $display(
          "trace cycle %0d channel %0d pop length %0d sop %0b eop %0b tuser %0h word %0d visible %0d",
          cycle, c, entry.length, desc_head[c].sop, desc_head[c].eop, desc_head[c].tuser,
          entry.word, head_visible[c]);
    end
    if (entry.length > SEG_MAX) entry.length = SEG_MAX;
    if (entry.length != 0) pending.push_back(entry);
    if (entry.discard) seg_discarded++;
  endfunction

  function automatic void push_read();
    read_entry entry;
    int index = -1;

    rd_push = 1'b0;
    rd_push_channel = '0;
    rd_push_word = '0;
    rd_push_len = '0;
    rd_push_discard = 1'b0;
    rd_push_tag = '0;
    if (!rd_push_ready || $urandom_range(99) >= push_pct) return;
    foreach (pending[i]) begin
      if (!read_block[pending[i].channel]) begin
        index = i;
        break;
      end
    end
    if (index < 0) return;

    entry = pending[index];
    pending.delete(index);
    entry.tag = next_tag;
    next_tag = (next_tag + 1) % TAG_COUNT;
    stale_tag[entry.tag] = 1'b0;
    entry.progress = cycle;
    entry.push_cycle = cycle;
    rd_push = 1'b1;
    rd_push_channel = ($clog2(MAX_CHANNELS))'(entry.channel);
    rd_push_word = WORD_WIDTH'(entry.word);
    rd_push_len = SEG_LEN_WIDTH'(entry.length);
    rd_push_discard = entry.discard;
    rd_push_tag = RD_TAG_WIDTH'(entry.tag);
    if (!entry.discard) tag_map[entry.tag] = entry;
    channel_reads[entry.channel].push_back(entry);
    last_push = cycle;
  endfunction

  // sources

  function automatic void drive_sources();
    bit offered;
    for (int c = 0; c < CHANNELS; c++) begin
      if (gen_on[c] && source[c].planned.size() < 2) generate_packet(c);
      offered = source[c].offer(cycle);
      s_tvalid[c] = offered;
      s_tdata[c] = source[c].current.data;
      s_tkeep[c] = source[c].current.keep;
      s_tlast[c] = source[c].current.last;
      s_tuser[c] = source[c].current.user;
      if (source[c].backlog(cycle) > source[c].backlog_max)
        source[c].backlog_max = source[c].backlog(cycle);
      if (!offered) begin
        source[c].stall_run = 0;
      end else if (s_tready[c]) begin
        if (reset_cycle == 1) first_cycle_accepts++;
        accept_beat(c, source[c].current);
        source[c].presenting = 1'b0;
        source[c].stall_run  = 0;
      end else begin
        source[c].stall_cycles++;
        source[c].stall_run++;
        if (source[c].stall_run > source[c].stall_max) source[c].stall_max = source[c].stall_run;
        if (desc_valid[c]) stall_desc++;
        if (unread_words(c) + words_of(open_bytes(c)) >= REGION_WORDS - 4) stall_region++;
      end
    end
  endfunction

  // checks on every cycle out of reset

  function automatic void check_cycle();
    bit reads_outstanding = 1'b0;
    bit reads_old = 1'b0;

    for (int c = 0; c < CHANNELS; c++) begin
      // a segment whose last word waits for region space may close late
      if (unread_words(c) + words_of(open_bytes(c)) + 2 <= REGION_WORDS) room_run[c]++;
      else room_run[c] = 0;

      if (desc_low_run[c] >= EMPTY_RUN && room_run[c] >= close_lat && expected[c].size() != 0 &&
          !late_reported[c] && cycle > close_deadline(
              c
          )) begin
        fail(c, $sformatf(
             {
               "no descriptor by cycle %0d for the open segment whose oldest item ",
               "was accepted at cycle %0d"
             },
             close_deadline(
                 c
             ),
             expected[c][0].cycle
             ));
        late_reported[c] = 1'b1;
      end

      if (words_of(open_bytes(c)) + unread_words(c) > REGION_WORDS + REGION_SLACK) begin
        fail(c, $sformatf(
             "%0d unread words accepted into a region of %0d",
             words_of(
                 open_bytes(c)
             ) + unread_words(
                 c
             ),
             REGION_WORDS
             ));
      end

      if (source[c].stall_run > STALL_LIMIT && desc_low_run[c] >= source[c].stall_run && open_bytes(
              c
          ) <= 64 && unread_words(
              c
          ) <= 8) begin
        fail(c, $sformatf(
             "TREADY low for %0d cycles with room in the region and descriptor queue",
             source[c].stall_run
             ));
        source[c].stall_run = 0;
      end

      if (desc_low_run[c] >= EMPTY_RUN && expected[c].size() != 0 &&
          expected[c][0].cycle <= cycle - EMPTY_RUN && !busy) begin
        fail(c, $sformatf(
             "o_busy low while a byte accepted at cycle %0d has no descriptor", expected[c][0].cycle
             ));
      end

      foreach (channel_reads[c][i]) begin
        if (!channel_reads[c][i].discard) begin
          reads_outstanding = 1'b1;
          if (channel_reads[c][i].push_cycle <= cycle - 2) reads_old = 1'b1;
        end
      end
    end

    if (reads_old && rd_idle) begin
      fail(-1, "o_rd_idle high while a read is outstanding");
    end
    if (!reads_outstanding && pending.size() == 0 && cycle - last_push > 8 && !rd_idle) begin
      idle_low_run++;
      if (idle_low_run == 5) fail(-1, "o_rd_idle low with no read outstanding");
    end else begin
      idle_low_run = 0;
    end
  endfunction

  function automatic bit all_done();
    for (int c = 0; c < CHANNELS; c++) begin
      if (!source[c].idle() || expected[c].size() != 0 || channel_reads[c].size() != 0) return 1'b0;
      if (desc_valid[c]) return 1'b0;
    end
    return pending.size() == 0 && rd_idle && !busy;
  endfunction

  // scenario set-up

  function automatic void set_defaults();
    hold = 32;
    close_lat = CLOSE_LOADED;
    pop_pct = 100;
    push_pct = 100;
    discard_pct = 0;
    reset_from = 0;
    reset_until = 8;
    max_cycles = 200000;
    for (int c = 0; c < CHANNELS; c++) begin
      gen_on[c] = 1'b0;
      gen_mode[c] = MODE_RANDOM;
      gen_rate[c] = 50;
      gen_min[c] = 1;
      gen_max[c] = 8;
      gen_gap[c] = 0;
      gen_period[c] = 3255;
      sample_acc[c] = 0;
      pop_block_until[c] = 0;
      read_block[c] = 1'b0;
    end
  endfunction

  function automatic void start_draining();
    draining = 1'b1;
    drain_start = cycle;
    pop_pct = 100;
    push_pct = 100;
    for (int c = 0; c < CHANNELS; c++) begin
      gen_on[c] = 1'b0;
      pop_block_until[c] = 0;
      read_block[c] = 1'b0;
    end
  endfunction

  // every close rule once per channel, far from the hold boundary
  function automatic int plan_close_rules(int c, int due);
    int gap = hold + 12;
    logic [3:0] user;

    // 56 bytes with TLAST
    due = plan_bytes(c, 56, 1'b1, 4'($urandom), due) + gap;
    expect_segment(c, 56, 1, 1);
    // 57 bytes
    due = plan_bytes(c, 57, 1'b1, 4'($urandom), due) + gap;
    expect_segment(c, 56, 1, 0);
    expect_segment(c, 1, 0, 1);
    // 52 bytes and an 8-byte TLAST beat
    due = plan_bytes(c, 52, 1'b0, 4'($urandom), due);
    plan_beat(c, 8'hFF, 1'b1, 4'($urandom), due);
    due += 1 + gap;
    expect_segment(c, 56, 1, 0);
    expect_segment(c, 4, 0, 1);
    // 10 bytes and a null TLAST beat right behind them
    due = plan_bytes(c, 10, 1'b0, 4'($urandom), due);
    plan_beat(c, 8'h00, 1'b1, 4'($urandom), due);
    due += 1 + gap;
    expect_segment(c, 10, 1, 1);
    // 10 bytes, hold close, then a null TLAST beat
    due = plan_bytes(c, 10, 1'b0, 4'($urandom), due) + gap;
    plan_beat(c, 8'h00, 1'b1, 4'($urandom), due);
    due += 1 + gap;
    expect_segment(c, 10, 1, 0);
    expect_segment(c, 0, 0, 1);
    // a packet of null beats only
    plan_beat(c, 8'h00, 1'b0, 4'hA, due);
    plan_beat(c, 8'h00, 1'b0, 4'h3, due + 1);
    plan_beat(c, 8'h00, 1'b1, 4'h5, due + 2);
    due += 3 + gap;
    expect_segment(c, 0, 1, 1);
    // null first beat carries the TUSER
    plan_beat(c, 8'h00, 1'b0, 4'h6, due);
    due = plan_bytes(c, 20, 1'b1, 4'h9, due + 1) + gap;
    expect_segment(c, 20, 1, 1);
    // scattered TKEEP
    plan_beat(c, 8'h81, 1'b0, 4'h2, due);
    plan_beat(c, 8'h5A, 1'b0, 4'h4, due + 1);
    plan_beat(c, 8'h00, 1'b0, 4'h4, due + 2);
    plan_beat(c, 8'hC3, 1'b0, 4'h4, due + 3);
    plan_beat(c, 8'h24, 1'b1, 4'h4, due + 4);
    due += 5 + gap;
    expect_segment(c, 12, 1, 1);
    // hold closes inside a word, then more of the same packet
    due = plan_bytes(c, 3, 1'b0, 4'($urandom), due) + gap;
    due = plan_bytes(c, 5, 1'b0, 4'($urandom), due) + gap;
    due = plan_bytes(c, 12, 1'b1, 4'($urandom), due) + gap;
    expect_segment(c, 3, 1, 0);
    expect_segment(c, 5, 0, 0);
    expect_segment(c, 12, 0, 1);
    // two full segments
    due = plan_bytes(c, 112, 1'b1, 4'($urandom), due) + gap;
    expect_segment(c, 56, 1, 0);
    expect_segment(c, 56, 0, 1);
    // 56 bytes, then a late null TLAST beat
    due = plan_bytes(c, 56, 1'b0, 4'($urandom), due) + gap;
    plan_beat(c, 8'h00, 1'b1, 4'($urandom), due);
    due += 1 + gap;
    expect_segment(c, 56, 1, 0);
    expect_segment(c, 0, 0, 1);
    // one byte in the top lane
    plan_beat(c, 8'h80, 1'b1, 4'($urandom), due);
    due += 1 + gap;
    expect_segment(c, 1, 1, 1);
    // bytes on both sides of the hold time
    user = 4'($urandom);
    plan_beat(c, 8'h01, 1'b0, user, due);
    plan_beat(c, 8'h02, 1'b0, 4'($urandom), due + hold - 5);
    plan_beat(c, 8'h04, 1'b0, 4'($urandom), due + hold + 5);
    due += hold + 5 + gap;
    plan_beat(c, 8'h00, 1'b1, 4'($urandom), due);
    expect_segment(c, 2, 1, 0);
    expect_segment(c, 1, 0, 0);
    expect_segment(c, 0, 0, 1);
    return due + 1 + gap;
  endfunction

  // every TKEEP pattern at every fill byte of a word
  function automatic int plan_keep_sweep(int c, int due);
    for (int fill = 0; fill < 8; fill++) begin
      for (int pattern = 0; pattern < 256; pattern++) begin
        logic [7:0] keep = 8'(pattern);
        if (fill != 0) begin
          plan_beat(c, 8'((1 << fill) - 1), 1'b0, 4'($urandom), due);
          due++;
        end
        plan_beat(c, keep, 1'b1, 4'($urandom), due);
        due += 2;
        expect_segment(c, fill + popcount8(keep), 1, 1);
      end
    end
    return due;
  endfunction

  // a null TLAST beat a few cycles either side of the hold close, with waiting descriptors
  function automatic void plan_hold_edge(int c, int due, int waiting, int delta, int unblock);
    for (int i = 0; i < waiting; i++) due = plan_bytes(c, 8, 1'b1, 4'($urandom), due);
    due += 4;
    void'(plan_bytes(c, $urandom_range(8, 1), 1'b0, 4'($urandom), due));
    plan_beat(c, 8'h00, 1'b1, 4'($urandom), due + hold + delta);
    void'(plan_bytes(c, 10, 1'b1, 4'($urandom), due + hold + delta + 1));
    pop_block_until[c] = unblock;
  endfunction

  // channel c holds waiting descriptors, then one beat closes two segments
  function automatic int plan_two_closes(int c, int due, int waiting, int open, int unblock,
                                         logic [7:0] keep = 8'hFF);
    // with two waiting the queue is full and TREADY may drop anywhere, so only the model checks
    bit exact = (waiting == 1);
    for (int i = 0; i < waiting; i++) begin
      due = plan_bytes(c, 8, 1'b1, 4'($urandom), due);
      if (exact) expect_segment(c, 8, 1, 1);
    end
    due += 8;
    due = plan_bytes(c, open, 1'b0, 4'($urandom), due);
    plan_beat(c, keep, 1'b1, 4'($urandom), due);
    if (exact) begin
      expect_segment(c, 56, 1, 0);
      expect_segment(c, open + popcount8(keep) - 56, 0, 1);
    end
    due += 12;
    due = plan_bytes(c, 20, 1'b1, 4'($urandom), due);
    if (exact) expect_segment(c, 20, 1, 1);
    pop_block_until[c] = unblock;
    return due;
  endfunction

  function automatic void setup_test();
    set_defaults();
    directed = 1'b0;
    case (test)
      T_RANDOM: begin
        int holds [8] = '{1, 2, 3, 8, 16, 32, 64, 255};
        int reader[3] = '{40, 80, 100};
        hold = holds[$urandom_range(7)];
        pop_pct = reader[$urandom_range(2)];
        push_pct = reader[$urandom_range(2)];
        random_pop = pop_pct;
        random_push = push_pct;
        discard_pct = 6;
        for (int c = 0; c < CHANNELS; c++) begin
          int rates[4] = '{5, 20, 50, 100};
          gen_on[c]   = 1'b1;
          gen_rate[c] = rates[$urandom_range(3)];
          gen_max[c]  = 20;
          gen_gap[c]  = 10;
        end
      end
      T_CLOSE_RULES: begin
        // one channel at a time, so the light-load close latency applies
        int due = 20;
        directed  = 1'b1;
        close_lat = CLOSE_LIGHT;
        for (int c = 0; c < CHANNELS; c++) due = plan_close_rules(c, due);
        plan_end = plan_keep_sweep(seed % CHANNELS, due);
      end
      T_HOLD_IN_WORD: begin
        hold = ($urandom_range(1) == 0) ? 8 : 16;
        for (int c = 0; c < CHANNELS; c++) begin
          gen_on[c]   = (c != 0);
          gen_mode[c] = MODE_TRICKLE;
          gen_rate[c] = 60;
          gen_min[c]  = 3;
          gen_max[c]  = 12;
          gen_gap[c]  = 40;
        end
        // the directed case first on channel 0
        directed = 1'b0;
        void'(plan_bytes(0, 3, 1'b0, 4'($urandom), 20));
        void'(plan_bytes(0, 5, 1'b0, 4'($urandom), 20 + hold + 12));
        void'(plan_bytes(0, 12, 1'b1, 4'($urandom), 20 + 2 * hold + 24));
        expect_segment(0, 3, 1, 0);
        expect_segment(0, 5, 0, 0);
        expect_segment(0, 12, 0, 1);
        source[0].next_due = 40 + 3 * hold;
      end
      T_REGION_FULL: begin
        for (int c = 0; c < CHANNELS; c++) begin
          gen_on[c]   = 1'b1;
          gen_mode[c] = (c < 4) ? MODE_FULL : MODE_RANDOM;
          gen_rate[c] = (c < 4) ? 100 : 20;
          gen_min[c]  = (c < 4) ? 4 : 1;
          gen_max[c]  = (c < 4) ? 40 : 8;
        end
      end
      T_DESC_FULL: begin
        int holds[3] = '{4, 8, 32};
        hold = holds[$urandom_range(2)];
        for (int c = 0; c < CHANNELS; c++) begin
          gen_on[c]   = 1'b1;
          gen_rate[c] = 50;
          gen_max[c]  = 2;
          gen_gap[c]  = 10;
        end
      end
      T_FULL_RATE: begin
        for (int c = 0; c < CHANNELS; c++) begin
          gen_mode[c] = MODE_FULL;
          gen_rate[c] = 100;
          gen_min[c]  = 2;
          gen_max[c]  = 128;
        end
      end
      T_SPARSE, T_SPARSE_RANDOM: begin
        if (test == T_SPARSE_RANDOM) begin
          int holds[3] = '{20, 24, 32};
          hold = holds[$urandom_range(2)];
          pop_pct = 90;
          push_pct = 90;
        end
        for (int c = 0; c < CHANNELS; c++) begin
          gen_on[c] = 1'b1;
          gen_mode[c] = MODE_SAMPLE;
          gen_min[c] = 16;
          gen_max[c] = 256;
          sample_acc[c] = 100 * 1000;
          if (test == T_SPARSE_RANDOM) begin
            gen_period[c] = $urandom_range(4000, 3000);
            sample_acc[c] += $urandom_range(4000);
          end
        end
      end
      T_RESET: begin
        pop_pct  = 80;
        push_pct = 90;
        for (int c = 0; c < CHANNELS; c++) begin
          int rates[3] = '{20, 50, 100};
          gen_on[c]   = 1'b1;
          gen_rate[c] = rates[$urandom_range(2)];
          gen_max[c]  = 12;
          gen_gap[c]  = 5;
        end
      end
      T_TWO_CLOSES: begin
        close_lat = CLOSE_LIGHT;
      end
      default: ;
    endcase
  endfunction

  bit sparse_reported[CHANNELS];

  localparam int FULL_SLOT = 300;
  localparam int FULL_ON = 150;
  localparam int FULL_GROUP = 100 + CHANNELS * FULL_SLOT;
  localparam int FULL_ALL = FULL_GROUP + 400;

  function automatic void begin_measure();
    measure_start = cycle;
    for (int c = 0; c < CHANNELS; c++) source[c].clear_stats();
  endfunction

  function automatic void report_ports(string label, int ports[$]);
    int  span = cycle - measure_start;
    int  total = 0;
    real lowest = 1.0;
    real rate;
    int  stalls = 0;
    int  longest = 0;
    int  backlog = 0;
    foreach (ports[i]) begin
      total += source[ports[i]].bytes;
      rate = real'(source[ports[i]].beats) / real'(span);
      if (rate < lowest) lowest = rate;
      stalls += source[ports[i]].stall_cycles;
      if (source[ports[i]].stall_max > longest) longest = source[ports[i]].stall_max;
      if (source[ports[i]].backlog_max > backlog) backlog = source[ports[i]].backlog_max;
    end
    $display("%s", $sformatf(
                       {"RESULT %s ports %0d cycles %0d bytes_per_cycle %0.2f ",
                        "lowest_port_beats_per_cycle %0.3f stall_cycles %0d longest_stall %0d ",
                        "max_backlog %0d"}, label, ports.size(), span, real'(total) / real'(span),
                         lowest, stalls, longest, backlog));
  endfunction

  // per-cycle scenario control
  function automatic void scenario_step();
    int ports[$];
    case (test)
      T_RANDOM: begin
        // reader pauses fill regions and descriptor queues
        if (cycle == 3000 || cycle == 9000) pop_pct = 0;
        if (cycle == 6000) push_pct = 0;
        if (cycle == 3400 || cycle == 9300) pop_pct = random_pop;
        if (cycle == 6400) push_pct = random_push;
        // single channels stop being popped or read for a while
        if (cycle % 500 == 0 && cycle < 20000 && $urandom_range(99) < 40) begin
          int c = $urandom_range(CHANNELS - 1);
          if ($urandom_range(1) == 0) pop_block_until[c] = cycle + $urandom_range(400, 50);
          else read_block[c] = !read_block[c];
        end
        if (cycle == 20000) start_draining();
      end
      T_CLOSE_RULES, T_HOLD_IN_WORD: begin
        if (test == T_HOLD_IN_WORD && cycle == 40 + 3 * hold) gen_on[0] = 1'b1;
        if (test == T_HOLD_IN_WORD && cycle == 8000) start_draining();
        if (test == T_CLOSE_RULES && cycle == plan_end) start_draining();
      end
      T_REGION_FULL: begin
        // channels 0 to 3 stop being read three times
        if (cycle == 500 || cycle == 2000 || cycle == 3500) begin
          for (int c = 0; c < 4; c++) read_block[c] = 1'b1;
        end
        if (cycle == 1000 || cycle == 2500 || cycle == 4000) begin
          for (int c = 0; c < 4; c++) begin
            if (source[c].stall_max < 50)
              fail(c, "TREADY never stayed low while the channel was not read");
            read_block[c] = 1'b0;
          end
        end
        if (cycle == 1001 || cycle == 2501 || cycle == 4001) begin
          for (int c = 0; c < 4; c++) source[c].clear_stats();
          begin_measure();
        end
        if (cycle == 1100 || cycle == 2600 || cycle == 4100) begin
          for (int c = 0; c < 4; c++) ports.push_back(c);
          report_ports("region_recovery", ports);
          for (int c = 0; c < 4; c++) begin
            if (source[c].beats < 40) fail(c, "port did not recover after its region was read");
          end
        end
        if (cycle == 5000) start_draining();
      end
      T_DESC_FULL: begin
        if (cycle == 300) for (int c = 0; c < 8; c++) pop_block_until[c] = 700;
        if (cycle == 1000) begin
          for (int c = 0; c < CHANNELS; c++) begin
            pop_block_until[c] = 1400;
            source[c].clear_stats();
          end
        end
        if (cycle == 1800) for (int c = 0; c < CHANNELS; c += 2) pop_block_until[c] = 2100;
        if (cycle == 699 || cycle == 1399) begin
          for (int c = 0; c < 8; c++) begin
            if (source[c].stall_max < 100)
              fail(c, "TREADY never stayed low while descriptors were not popped");
          end
        end
        if (cycle == 3000) start_draining();
      end
      T_FULL_RATE: begin
        // one port alone at a beat per cycle, then three ports, then all 16
        if (cycle >= 100 && cycle < 100 + CHANNELS * FULL_SLOT) begin
          int port = (cycle - 100) / FULL_SLOT;
          int offset = (cycle - 100) % FULL_SLOT;
          if (offset == 0) gen_on[port] = 1'b1;
          if (offset == 10) begin_measure();
          if (offset == FULL_ON) begin
            ports.push_back(port);
            report_ports("full_rate_one_port", ports);
            if (source[port].stall_cycles != 0) begin
              fail(port, $sformatf(
                   "TREADY low for %0d cycles at one beat per cycle on one port",
                   source[port].stall_cycles
                   ));
            end
            gen_on[port] = 1'b0;
          end
        end
        if (cycle == FULL_GROUP) for (int c = 0; c < 3; c++) gen_on[c] = 1'b1;
        if (cycle == FULL_GROUP + 10) begin_measure();
        if (cycle == FULL_GROUP + 300) begin
          for (int c = 0; c < 3; c++) ports.push_back(c);
          report_ports("full_rate_three_ports", ports);
          for (int c = 0; c < 3; c++) begin
            if (source[c].beats < (cycle - measure_start) * 95 / 100) begin
              fail(c, $sformatf(
                   "%0d beats in %0d cycles with three ports at full rate",
                   source[c].beats,
                   cycle - measure_start
                   ));
            end
            gen_on[c] = 1'b0;
          end
        end
        if (cycle == FULL_ALL) for (int c = 0; c < CHANNELS; c++) gen_on[c] = 1'b1;
        if (cycle == FULL_ALL + 500) begin_measure();
        if (cycle == FULL_ALL + 2500) begin
          int total = 0;
          for (int c = 0; c < CHANNELS; c++) begin
            ports.push_back(c);
            total += source[c].bytes;
          end
          report_ports("full_rate_sixteen_ports", ports);
          for (int c = 0; c < CHANNELS; c++) begin
            if (source[c].bytes * CHANNELS * 4 < total) begin
              fail(c, $sformatf(
                   "port carried %0d of %0d bytes with all 16 at full rate", source[c].bytes, total
                   ));
            end
          end
          start_draining();
        end
      end
      T_SPARSE, T_SPARSE_RANDOM: begin
        if (cycle == 600) begin_measure();
        if (cycle >= 600 && cycle < 10600 && test == T_SPARSE) begin
          // one report per port
          for (int c = 0; c < CHANNELS; c++) begin
            if (!sparse_reported[c] && source[c].backlog(cycle) > SPARSE_BACKLOG) begin
              fail(c, $sformatf("%0d samples due at a sparse source", source[c].backlog(cycle)));
              sparse_reported[c] = 1'b1;
            end
            if (!sparse_reported[c] && source[c].stall_run > SPARSE_STALL) begin
              fail(c, $sformatf("TREADY low for %0d cycles at a sparse source", source[c].stall_run
                   ));
              sparse_reported[c] = 1'b1;
            end
          end
        end
        if (cycle == 10600) begin
          for (int c = 0; c < CHANNELS; c++) ports.push_back(c);
          report_ports((test == T_SPARSE) ? "sparse_aligned" : "sparse_random", ports);
          start_draining();
        end
      end
      T_RESET: begin
        // the first two resets meet full descriptor queues and full regions
        if (cycle == 1800) pop_pct = 0;
        if (cycle == 4700) push_pct = 0;
        if (cycle == 2100) pop_pct = 80;
        if (cycle == 5100) push_pct = 90;
        if (cycle == 2000 || cycle == 5000 || cycle == 8000 || cycle == 8050) begin
          reset_from  = cycle + $urandom_range(40);
          reset_until = reset_from + $urandom_range(5, 1);
        end
        if (cycle == 12000) start_draining();
      end
      T_TWO_CLOSES: begin
        // channel 3 alone, then with a full queue, then with 50 open bytes
        if (cycle == 20) void'(plan_two_closes(3, 30, 1, 52, 200));
        if (cycle == 260) void'(plan_two_closes(3, 270, 2, 52, 450));
        if (cycle == 500) void'(plan_two_closes(3, 510, 1, 50, 700));
        if (cycle == 760) begin
          close_lat = CLOSE_LOADED;
          for (int c = 0; c < CHANNELS; c++) void'(plan_two_closes(c, 770, 1, 52, 1000));
        end
        if (cycle == 1100) begin
          for (int c = 0; c < CHANNELS; c++) begin
            // a scattered TLAST beat that still carries the segment past 56 bytes
            int open = $urandom_range(55, 49);
            logic [7:0] keep = 8'($urandom);
            while (open + popcount8(keep) <= SEG_MAX) keep = keep | 8'(1 << $urandom_range(7));
            void'(plan_two_closes(
                c,
                1110 + $urandom_range(
                    6
                ),
                $urandom_range(
                    2, 1
                ),
                open,
                1300 + $urandom_range(
                    60
                ),
                keep
            ));
          end
        end
        if (cycle == 1500) begin
          for (int c = 0; c < CHANNELS; c++) begin
            plan_hold_edge(c, 1510 + 4 * c, c % 3, (c % 9) - 4, 1600 + $urandom_range(40));
          end
        end
        if (cycle == 1700) start_draining();
      end
      default: ;
    endcase
  endfunction

  // one cycle: sample outputs after the falling edge and drive the inputs

  task automatic step();
    if (!rst_n) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        reset_cycle = 0;
        restart_model();
        // every source offers a beat through the reset and in the first cycle after it
        for (int c = 0; c < CHANNELS; c++) begin
          if (source[c].idle() && gen_on[c]) generate_packet(c);
          if (gen_on[c] && source[c].planned.size() != 0) source[c].planned[0].due = cycle;
        end
      end
      reset_cycle++;
      if (reset_cycle >= 2 && (desc_valid != '0 || rd_valid != '0 || rd_push_ready)) begin
        fail(-1, $sformatf(
             "desc_valid %h rd_valid %h rd_push_ready %b in reset",
             desc_valid,
             rd_valid,
             rd_push_ready
             ));
      end
      desc_pop = '0;
      rd_push  = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        s_tvalid[c] = source[c].offer(cycle);
        s_tdata[c]  = source[c].current.data;
        s_tkeep[c]  = source[c].current.keep;
        s_tlast[c]  = source[c].current.last;
        s_tuser[c]  = source[c].current.user;
        if (s_tvalid[c] && s_tready[c]) fail(c, "beat accepted in reset");
      end
      return;
    end

    if (in_reset) begin
      in_reset = 1'b0;
      reset_cycle = 1;
      // every region and queue is empty, so an offered beat must be taken
      for (int c = 0; c < CHANNELS; c++) begin
        if (source[c].presenting && !s_tready[c])
          fail(c, "TREADY low in the first cycle after reset");
      end
      if (desc_valid != '0 || rd_valid != '0) begin
        fail(-1, $sformatf(
             "desc_valid %h rd_valid %h in the first cycle after reset", desc_valid, rd_valid));
      end
      if (busy) fail(-1, "o_busy high in the first cycle after reset");
    end else begin
      reset_cycle = 0;
    end

    take_read_words();
    pop_descriptor();
    push_read();
    drive_sources();
    check_cycle();
  endtask

  // assertions on the handshakes

  for (genvar c = 0; c < CHANNELS; c++) begin : g_port
    a_axis_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid[c] && !s_tready[c] |=> s_tvalid[c] && $stable(
        s_tdata[c]
    ) && $stable(
        s_tkeep[c]
    ) && $stable(
        s_tlast[c]
    ) && $stable(
        s_tuser[c]
    ))
    else $error("AXI-Stream beat changed before acceptance on port %0d", c);

    a_no_accept_in_reset :
    assert property (@(posedge clk) !rst_n |-> !s_tready[c])
    else $error("TREADY high in reset on port %0d", c);

    a_desc_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid[c] && !desc_pop[c] |=> desc_valid[c] && $stable(
        desc_head[c]
    ) && $stable(
        desc_word[c]
    ))
    else $error("descriptor of channel %0d changed before it was popped", c);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) desc_pop[c] |-> desc_valid[c])
    else $error("pop without a descriptor on channel %0d", c);

    a_desc_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid[c] |-> desc_head[c].length <= SEG_MAX && (desc_head[c].length != 0 || desc_head[c].eop))
    else $error("descriptor of channel %0d has length %0d", c, desc_head[c].length);
  end

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(desc_pop))
  else $error("more than one descriptor popped");

  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_push |-> rd_push_ready)
  else $error("read pushed while the window was full");

  a_push_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_push |-> rd_push_len != 0 && rd_push_len <= SEG_MAX)
  else $error("read pushed with length %0d", rd_push_len);

  // main loop

  initial begin
    int scenario;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    scenario = seed % 10;
    if ($value$plusargs("test=%s", test_name)) begin
      scenario = -1;
      for (int t = 0; t < 10; t++) begin
        if (TEST_NAMES[t] == test_name) scenario = t;
      end
      if (scenario < 0) $fatal(1, "unknown test %s", test_name);
    end
    test = test_t'(scenario);
    test_name = TEST_NAMES[scenario];

    for (int c = 0; c < CHANNELS; c++) source[c] = new();
    restart_model();
    s_tvalid = '0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = '0;
    s_tuser = '0;
    desc_pop = '0;
    rd_push = 1'b0;
    rd_push_channel = '0;
    rd_push_word = '0;
    rd_push_len = '0;
    rd_push_discard = 1'b0;
    rd_push_tag = '0;
    next_tag = 0;
    last_push = -100;
    cycle = 0;
    setup_test();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("trace=%d", trace)) trace = -1;
    hold_cycles = 8'(hold);
    $display("seed %0d test %s hold %0d", seed, test_name, hold);

    forever begin
      @(negedge clk);
      cycle++;
      scenario_step();
      rst_n = !(cycle >= reset_from && cycle < reset_until);
      #1;
      step();

      if (!in_reset && !draining && cycle - last_progress > HANG_LIMIT) begin
        fail(-1, $sformatf("nothing accepted, popped or read for %0d cycles", HANG_LIMIT));
        break;
      end
      if (draining) begin
        quiet_run = all_done() ? quiet_run + 1 : 0;
        if (quiet_run == 8) break;
        if (cycle - drain_start > DRAIN_LIMIT) begin
          for (int c = 0; c < CHANNELS; c++) begin
            if (!source[c].idle() || expected[c].size() != 0 || channel_reads[c].size() != 0) begin
              fail(c, $sformatf(
                   "not drained: source idle %0b, %0d items without a descriptor, %0d reads",
                   source[c].idle(),
                   expected[c].size(),
                   channel_reads[c].size()
                   ));
            end
          end
          fail(-1, $sformatf("drain timed out, rd_idle %0b o_busy %0b", rd_idle, busy));
          break;
        end
      end
      if (cycle >= max_cycles) begin
        fail(-1, $sformatf("cycle watchdog at %0d cycles", max_cycles));
        break;
      end
    end

    for (int c = 0; c < CHANNELS; c++) begin
      if (directed_exp[c].size() != 0) begin
        fail(c, $sformatf(
             "%0d expected segments never arrived, next length %0d",
             directed_exp[c].size(),
             directed_exp[c][0].length
             ));
      end
    end

    // each scenario must have reached what it is for
    case (test)
      T_RANDOM: begin
        if (seg_hold == 0 || seg_zero_sop + seg_zero_after == 0 || beats_sparse_keep == 0 || beats_null == 0)
          fail(-1, "random run missed a close rule or a TKEEP kind");
      end
      T_CLOSE_RULES: begin
        if (seg_zero_sop < CHANNELS || seg_zero_after < 2 * CHANNELS || seg_hold_in_word < 2 * CHANNELS)
          fail(-1, "close rules not all seen");
        // one port at a time and an eager reader, so nothing is ever full
        for (int c = 0; c < CHANNELS; c++) begin
          if (source[c].stall_cycles != 0) begin
            fail(c, $sformatf("TREADY low for %0d cycles with nothing full", source[c].stall_cycles));
          end
        end
      end
      T_HOLD_IN_WORD: if (seg_hold_in_word < 100) fail(-1, "too few hold closes inside a word");
      T_REGION_FULL: if (stall_region == 0) fail(-1, "no stall with a full region");
      T_DESC_FULL: if (stall_desc == 0) fail(-1, "no stall with a full descriptor queue");
      T_RESET:
      if (first_cycle_accepts == 0) fail(-1, "no beat accepted in the first cycle after a reset");
      T_TWO_CLOSES:
      if (seg_two_closes < 2 + CHANNELS) fail(-1, "too few beats that closed two segments");
      default: ;
    endcase

    $display("%s", $sformatf({"RESULT segments %0d hold %0d full %0d eop %0d zero_sop %0d ",
                              "zero_after_hold %0d hold_in_word %0d two_closes %0d discarded %0d"},
                               seg_total, seg_hold, seg_full, seg_eop, seg_zero_sop,
                               seg_zero_after, seg_hold_in_word, seg_two_closes, seg_discarded));
    $display("%s",
             $sformatf(
                 {"RESULT null_beats %0d scattered_keep_beats %0d null_first_packets %0d ",
                  "stalls_region %0d stalls_desc %0d first_cycle_accepts %0d words_read %0d ",
                  "bytes_read %0d cycles %0d"}, beats_null, beats_sparse_keep, packets_null_first,
                   stall_region, stall_desc, first_cycle_accepts, words_read, bytes_read, cycle));

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
