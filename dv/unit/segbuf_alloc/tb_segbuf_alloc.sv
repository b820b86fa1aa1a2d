module tb_segbuf_alloc;

  import bl_pkg::*;

  localparam int CHANNELS = 16;
  localparam int BANKS = 4;
  localparam int REGION_WORDS = 32;
  localparam int WR_BOUND = CHANNELS - 1;
  localparam int RD_BOUND = 4;
  localparam int RD_LATENCY = 1;
  localparam int SYNC_ROUNDS = 40;
  localparam int RUN_CYCLES = 6000;
  localparam int DRAIN_CYCLES = 3000;
  localparam int SAT_BACKLOG = 48;
  localparam int SAT_FILL_CYCLES = 2000;
  localparam int SAT_CYCLES = 2000;

  logic                                      clk = 1'b0;
  logic                                      rst_n;

  logic      [CHANNELS-1:0]                  wr_req;
  logic      [CHANNELS-1:0]                  wr_urgent;
  logic      [CHANNELS-1:0]                  wr_early;
  logic      [CHANNELS-1:0]                  wr_commit;
  logic      [CHANNELS-1:0][BANKS-1:0]       wr_bank;
  logic      [CHANNELS-1:0][      4:0]       wr_word;
  logic      [CHANNELS-1:0]                  wr_grant;
  logic      [CHANNELS-1:0][      1:0][63:0] slot_data;
  logic      [CHANNELS-1:0]                  desc_push;
  seg_desc_t [CHANNELS-1:0]                  desc_in;
  logic      [CHANNELS-1:0]                  desc_done;
  logic      [CHANNELS-1:0][      1:0]       desc_free;
  logic      [CHANNELS-1:0][      5:0]       region_head;
  logic      [CHANNELS-1:0]                  desc_valid;
  seg_desc_t [CHANNELS-1:0]                  desc_head;
  logic      [CHANNELS-1:0][      4:0]       desc_word;
  logic      [CHANNELS-1:0]                  desc_pop;
  logic                                      rd_push;
  logic      [         3:0]                  rd_push_channel;
  logic      [         4:0]                  rd_push_word;
  logic      [         5:0]                  rd_push_len;
  logic                                      rd_push_discard;
  logic      [         7:0]                  rd_push_tag;
  logic                                      rd_push_ready;
  logic                                      rd_idle;
  logic      [   BANKS-1:0]                  rd_valid;
  logic      [   BANKS-1:0][     63:0]       rd_data;
  logic      [   BANKS-1:0][      7:0]       rd_tag;
  logic      [   BANKS-1:0][      2:0]       rd_word;
  logic      [   BANKS-1:0][      3:0]       rd_bytes;

  bl_segbuf #(
    .NUM_CHANNELS(CHANNELS)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_wr_req         (wr_req),
    .i_wr_urgent      (wr_urgent),
    .i_wr_early       (wr_early),
    .i_wr_commit      (wr_commit),
    .i_wr_bank        (wr_bank),
    .i_wr_word        (wr_word),
    .o_wr_grant       (wr_grant),
    .i_slot_data      (slot_data),
    .i_desc_push      (desc_push),
    .i_desc           (desc_in),
    .i_desc_done      (desc_done),
    .o_desc_free      (desc_free),
    .o_region_head    (region_head),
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
    .o_rd_bytes       (rd_bytes)
  );

  always #5 clk = ~clk;

  // closed segment as the scheduler should see it
  typedef struct {
    seg_desc_t desc;
    int word;
  } exp_desc_t;

  // read window entry as the transmitter pushed it
  typedef struct {
    int tag;
    int channel;
    int word;
    int len;
    int words;
    bit discard;
    int push_cycle;
    logic [7:0] data[7][8];
  } exp_read_t;

  // word of a segment on its way through an ingress slot
  typedef struct {
    int word;
    int last;
    logic [7:0] data[8];
  } exp_word_t;

  // pushed segment whose last word may still be unwritten
  typedef struct {
    int end_word;
    int words;
  } exp_open_t;

  // ingress model; word indices count up without wrapping
  logic      [7:0] mem               [CHANNELS] [REGION_WORDS] [8];
  int              seg_start         [CHANNELS];
  int              seg_len           [CHANNELS];
  bit              seg_closed        [CHANNELS];
  bit              seg_sop_next      [CHANNELS];
  seg_desc_t       seg_desc          [CHANNELS];
  int              tail_word         [CHANNELS];
  exp_word_t       word_queue        [CHANNELS] [           $];
  exp_word_t       slot_item         [CHANNELS] [           2];
  bit              slot_loaded       [CHANNELS] [           2];
  int              slot_free_at      [CHANNELS] [           2];
  int              next_request      [CHANNELS];
  int              written_end       [CHANNELS];
  int              granted_word      [CHANNELS];
  bit              granted           [CHANNELS];
  int              request_wait      [CHANNELS];
  int              urgent_wait       [CHANNELS];
  exp_open_t       undone            [CHANNELS] [           $];
  int              ready_model       [CHANNELS];
  int              arb_last          [   BANKS];

  // scheduler and transmitter models
  exp_desc_t       desc_exp          [CHANNELS] [           $];
  exp_read_t       tx_queue          [       $];
  exp_read_t       read_exp          [CHANNELS] [           $];
  int              read_index        [CHANNELS];
  int              channel_event     [CHANNELS];
  int              head_seen         [CHANNELS];
  int              tag_channel       [     256];
  int              next_tag;

  // run control and statistics
  int              cycle;
  int              seed;
  bit              sync_phase;
  int              sync_round;
  int              sync_len;
  int              sync_op;
  bit              traffic_on;
  int              errors;
  int              words_read;
  int              reads_done;
  int              discards_done;
  int              segments_closed;
  int              grants_total;
  int              sync_grant_cycles;
  int              sync_grants;
  int              rd_wait_max;
  int              busy_cycles;
  int              busy_grants;
  int              wr_wait_max;
  int              words_written;
  int              done_late;
  int              early_grants;
  bit              sat_phase;
  bit              sat_hold;
  bit              sat_measure;
  int              sat_cycles;
  int              sat_bytes;
  int              burst_count       [       5];

  function automatic int words_of(int len);
    return (len + 7) / 8;
  endfunction

  function automatic int region_used(int channel, int word_end);
    return (word_end - int'(region_head[channel])) & 63;
  endfunction

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    $fatal(1, "tb_segbuf_alloc: check failed");
  endtask

  task automatic clear_inputs();
    wr_req          = '0;
    wr_urgent       = '0;
    wr_early        = '0;
    wr_commit       = '0;
    wr_bank         = '0;
    wr_word         = '0;
    slot_data       = '0;
    desc_push       = '0;
    desc_in         = '0;
    desc_done       = '0;
    desc_pop        = '0;
    rd_push         = 1'b0;
    rd_push_channel = '0;
    rd_push_word    = '0;
    rd_push_len     = '0;
    rd_push_discard = 1'b0;
    rd_push_tag     = '0;
  endtask

  task automatic reset_model();
    for (int c = 0; c < CHANNELS; c++) begin
      seg_start[c]     = 0;
      seg_len[c]       = 0;
      seg_closed[c]    = 1'b0;
      seg_sop_next[c]  = 1'b1;
      tail_word[c]     = 0;
      next_request[c]  = 0;
      written_end[c]   = 0;
      granted[c]       = 1'b0;
      request_wait[c]  = 0;
      urgent_wait[c]   = 0;
      ready_model[c]   = 0;
      read_index[c]    = 0;
      channel_event[c] = 0;
      head_seen[c]     = 0;
      for (int i = 0; i < 2; i++) begin
        slot_loaded[c][i]  = 1'b0;
        slot_free_at[c][i] = 0;
      end
      word_queue[c].delete();
      undone[c].delete();
      desc_exp[c].delete();
      read_exp[c].delete();
    end
    for (int b = 0; b < BANKS; b++) begin
      arb_last[b] = BANKS * CHANNELS - 1;
    end
    tx_queue.delete();
    sync_phase = 1'b1;
    sync_round = 0;
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    clear_inputs();
    repeat (cycles) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
  endtask

  function automatic int read_ready(int c);
    int ready;

    ready = read_exp[c][0].push_cycle + 1;
    if (channel_event[c] > ready) begin
      ready = channel_event[c];
    end
    return ready;
  endfunction

  // returned words, region heads and the read bound
  task automatic observe();
    int returned[CHANNELS];
    int bank_order[BANKS];

    for (int c = 0; c < CHANNELS; c++) begin
      returned[c] = 0;
    end

    // words of one tag may arrive together in any bank order
    bank_order = '{0, 1, 2, 3};
    for (int i = 1; i < BANKS; i++) begin
      for (int j = i; j > 0; j--) begin
        if (rd_word[bank_order[j]] < rd_word[bank_order[j-1]]) begin
          int swap;

          swap            = bank_order[j];
          bank_order[j]   = bank_order[j-1];
          bank_order[j-1] = swap;
        end
      end
    end

    for (int n = 0; n < BANKS; n++) begin
      int b;

      b = bank_order[n];
      if (rd_valid[b]) begin
        int        c;
        exp_read_t entry;
        int        index;
        int        bytes;

        c = tag_channel[rd_tag[b]];
        if (c < 0 || read_exp[c].size() == 0) begin
          fail($sformatf("bank %0d returned unknown tag %0d", b, rd_tag[b]));
        end
        entry = read_exp[c][0];
        index = read_index[c];
        if (entry.discard || entry.tag != int'(rd_tag[b])) begin
          fail($sformatf("channel %0d: tag %0d returned, expected tag %0d", c, rd_tag[b], entry.tag
               ));
        end
        if (int'(rd_word[b]) != index) begin
          fail($sformatf("tag %0d: word %0d returned, expected %0d", entry.tag, rd_word[b], index));
        end
        bytes = (index == entry.words - 1) ? entry.len - 8 * index : 8;
        if (int'(rd_bytes[b]) != bytes) begin
          fail($sformatf(
               "tag %0d word %0d: %0d bytes, expected %0d", entry.tag, index, rd_bytes[b], bytes));
        end
        if (b != ((entry.word + index + c) & 3)) begin
          fail($sformatf("tag %0d word %0d came from bank %0d", entry.tag, index, b));
        end
        for (int i = 0; i < bytes; i++) begin
          if (rd_data[b][8*i+:8] !== entry.data[index][i]) begin
            fail($sformatf(
                 "tag %0d word %0d byte %0d: %02x, expected %02x",
                 entry.tag,
                 index,
                 i,
                 rd_data[b][8*i+:8],
                 entry.data[index][i]
                 ));
          end
        end
        if (cycle - read_ready(c) > rd_wait_max) begin
          rd_wait_max = cycle - read_ready(c);
        end
        if (sat_measure) begin
          sat_bytes += bytes;
        end
        words_read++;
        returned[c]++;
        read_index[c] = index + 1;
        if (read_index[c] == entry.words) begin
          void'(read_exp[c].pop_front());
          read_index[c] = 0;
          reads_done++;
        end
      end
    end

    for (int c = 0; c < CHANNELS; c++) begin
      int delta;

      delta        = (int'(region_head[c]) - head_seen[c]) & 63;
      head_seen[c] = int'(region_head[c]);
      if (returned[c] != 0) begin
        burst_count[returned[c]]++;
        channel_event[c] = cycle;
      end
      delta -= returned[c];
      if (delta != 0) begin
        if (read_exp[c].size() == 0 || !read_exp[c][0].discard
            || read_exp[c][0].words != delta || read_index[c] != 0) begin
          fail($sformatf("channel %0d region head moved by %0d unexpectedly", c, delta));
        end
        void'(read_exp[c].pop_front());
        discards_done++;
        channel_event[c] = cycle;
      end

      // the next item of a channel is due within the bound of the later of
      // its push and the last step of that channel
      if (read_exp[c].size() != 0 && cycle - read_ready(c) > RD_BOUND + RD_LATENCY - 1) begin
        fail($sformatf(
             "channel %0d: tag %0d word %0d not served %0d cycles after it was due",
             c,
             read_exp[c][0].tag,
             read_index[c],
             cycle - read_ready(
               c
             )
             ));
      end
    end
  endtask

  // a word granted in the last cycle is written from its slot in this one
  task automatic drive_writes();
    for (int c = 0; c < CHANNELS; c++) begin
      // an early grant that found no word is not committed, and the bank
      // must not write
      wr_commit[c] = granted[c];
      if (granted[c]) begin
        exp_word_t item;
        int        slot;

        slot = granted_word[c] % 2;
        item = slot_item[c][slot];
        if (!slot_loaded[c][slot] || item.word != granted_word[c]) begin
          fail($sformatf("channel %0d: granted word %0d is not in its slot", c, granted_word[c]));
        end
        for (int i = 0; i <= item.last; i++) begin
          mem[c][item.word%REGION_WORDS][i] = item.data[i];
        end
        slot_loaded[c][slot]  = 1'b0;
        slot_free_at[c][slot] = cycle + 1;
        written_end[c]        = item.word + 1;
        granted[c]            = 1'b0;
        words_written++;
      end
    end
  endtask

  // a pushed segment is reported done once its last word is written, in
  // order, at most one per channel and cycle
  task automatic drive_done();
    for (int c = 0; c < CHANNELS; c++) begin
      desc_done[c] = 1'b0;
      if (desc_push[c]) begin
        undone[c].push_back('{end_word: seg_start[c] + words_of(int'(desc_in[c].length)),
                            words: words_of(int'(desc_in[c].length))});
      end
      if (undone[c].size() != 0 && written_end[c] >= undone[c][0].end_word) begin
        if (sat_phase || $urandom_range(0, 3) != 0) begin
          desc_done[c] = 1'b1;
          void'(undone[c].pop_front());
        end else begin
          done_late++;
        end
      end
    end
  endtask

  // closed segments become descriptors, often before their words are written
  task automatic drive_desc_push();
    desc_push = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (seg_closed[c] && desc_free[c] != 2'd0 && (sat_phase || $urandom_range(0, 3) != 0)) begin
        exp_desc_t expected;

        desc_push[c]  = 1'b1;
        desc_in[c]    = seg_desc[c];
        expected.desc = seg_desc[c];
        expected.word = seg_start[c] % REGION_WORDS;
        desc_exp[c].push_back(expected);
        seg_closed[c]   = 1'b0;
        seg_sop_next[c] = seg_desc[c].eop;
        segments_closed++;
      end else begin
        desc_in[c] = seg_desc_t'($urandom);
      end
    end
  endtask

  // a segment is closed at once, and its words are queued for the slots
  task automatic open_segment(int c, int len);
    seg_start[c]       = tail_word[c];
    seg_len[c]         = len;
    seg_desc[c].length = 6'(len);
    seg_desc[c].sop    = seg_sop_next[c];
    seg_desc[c].eop    = ($urandom_range(0, 2) == 0);
    seg_desc[c].tuser  = 4'($urandom);
    for (int w = 0; w < words_of(len); w++) begin
      exp_word_t item;

      item.word = seg_start[c] + w;
      item.last = (w == words_of(len) - 1) ? (len - 1) % 8 : 7;
      for (int i = 0; i < 8; i++) begin
        item.data[i] = 8'($urandom);
      end
      word_queue[c].push_back(item);
    end
    tail_word[c]  = seg_start[c] + words_of(len);
    seg_closed[c] = 1'b1;
  endtask

  function automatic bit channel_idle(int c);
    return word_queue[c].size() == 0 && !slot_loaded[c][0] && !slot_loaded[c][1] && !granted[c]
        && !seg_closed[c];
  endfunction

  function automatic bit region_room(int c, int word);
    return ((word + 1 - int'(region_head[c])) & 63) <= REGION_WORDS;
  endfunction

  function automatic bit segment_fits(int c, int len);
    return ((tail_word[c] + words_of(len) - int'(region_head[c])) & 63) <= REGION_WORDS;
  endfunction

  // load queued words into free slots and ask for the oldest loaded word
  task automatic load_slots();
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k < 2 && word_queue[c].size() != 0; k++) begin
        exp_word_t item;
        int        slot;

        item = word_queue[c][0];
        slot = item.word % 2;
        if (slot_loaded[c][slot] || cycle < slot_free_at[c][slot] || !region_room(
            c, item.word
          ) || !(sat_phase || sync_phase || $urandom_range(
            0, 3
          ) != 0)) begin
          break;
        end
        void'(word_queue[c].pop_front());
        slot_item[c][slot]   = item;
        slot_loaded[c][slot] = 1'b1;
        for (int i = 0; i < 8; i++) begin
          slot_data[c][slot][8*i+:8] = (i <= item.last) ? item.data[i] : 8'($urandom);
        end
      end
      // free slots carry garbage, but a slot written in this cycle keeps its word
      for (int slot = 0; slot < 2; slot++) begin
        if (!slot_loaded[c][slot] && cycle >= slot_free_at[c][slot]) begin
          slot_data[c][slot] = {$urandom, $urandom};
        end
      end
    end
  endtask

  // segments and word requests
  task automatic drive_requests();
    if (sync_phase) begin
      bit all_idle;

      // every channel runs the same segment sizes from equal tails
      all_idle = 1'b1;
      for (int c = 0; c < CHANNELS; c++) begin
        all_idle &= channel_idle(c);
      end
      if (all_idle && traffic_on) begin
        if (sync_round == SYNC_ROUNDS) begin
          sync_phase = 1'b0;
        end else begin
          int base;

          sync_len = $urandom_range(1, SEG_MAX_BYTES);
          base     = tail_word[0];
          for (int c = 0; c < CHANNELS; c++) begin
            if (!segment_fits(c, sync_len)) begin
              sync_len = 0;
            end
          end
          for (int c = 0; c < CHANNELS; c++) begin
            if (tail_word[c] != base) begin
              fail($sformatf("channel %0d tail %0d differs from %0d", c, tail_word[c], base));
            end
            if (sync_len != 0) begin
              open_segment(c, sync_len);
            end
          end
          sync_round += int'(sync_len != 0);
        end
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (traffic_on && !seg_closed[c] && word_queue[c].size() < 4) begin
          int len;

          len = ($urandom_range(0, 15) == 0) ? 0 : $urandom_range(1, SEG_MAX_BYTES);
          if (sat_phase) begin
            len = SEG_MAX_BYTES;
          end
          if (segment_fits(c, len) && (sat_phase || $urandom_range(0, 3) == 0)) begin
            open_segment(c, len);
          end
        end
      end
    end

    load_slots();
    for (int c = 0; c < CHANNELS; c++) begin
      int slot;

      // a request may start late, but once raised it stays until granted
      slot = next_request[c] % 2;
      wr_req[c] = slot_loaded[c][slot] && slot_item[c][slot].word == next_request[c] && !granted[c]
          && (request_wait[c] != 0 || sat_phase || sync_phase || $urandom_range(0, 7) != 0);
      // urgency is random but, like a port's, kept until the grant, and a
      // request turns urgent after eight cycles as a hold-timer close would
      // make it
      if (!wr_req[c]) begin
        wr_urgent[c] = 1'($urandom);
      end else if (!wr_urgent[c] || request_wait[c] == 0) begin
        wr_urgent[c] = (request_wait[c] >= 8) || ($urandom_range(0, 3) == 0) ||
          (request_wait[c] != 0 && wr_urgent[c]);
      end
      // a port with no word ready holds wr_early high and may ask early for
      // the bank of its next word
      wr_early[c] = !wr_req[c];
      if (!wr_req[c] && !granted[c] && $urandom_range(0, 3) == 0) begin
        wr_req[c]    = 1'b1;
        wr_early[c]  = 1'b1;
        wr_urgent[c] = 1'b0;
      end
      wr_word[c] = wr_req[c] ? 5'(next_request[c]) : 5'($urandom);
      wr_bank[c] = wr_req[c] ? 4'(1 << ((next_request[c] + c) % BANKS)) : 4'($urandom);
    end
  endtask

  // grants checked against a round-robin model of each bank
  task automatic check_grants();
    int granted_count;
    int expected[BANKS];

    for (int b = 0; b < BANKS; b++) begin
      bit any_urgent;
      bit any_plain;

      any_urgent = 1'b0;
      any_plain  = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        any_urgent |= wr_req[c] && wr_bank[c][b] && wr_urgent[c];
        any_plain |= wr_req[c] && wr_bank[c][b] && !wr_early[c];
      end
      expected[b] = -1;
      for (int k = 1; k <= CHANNELS; k++) begin
        int c;

        c = (arb_last[b] + k) % CHANNELS;
        if (wr_req[c] && wr_bank[c][b] && (any_urgent ? wr_urgent[c] : !any_plain || !wr_early[c])) begin
          expected[b] = c;
          break;
        end
      end
      if (expected[b] >= 0) begin
        arb_last[b] = expected[b];
      end
    end

    granted_count = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      bit want;

      want = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        want |= expected[b] == c;
      end
      if (wr_grant[c] !== want) begin
        fail($sformatf("channel %0d: grant %b, round-robin model expects %b", c, wr_grant[c], want
             ));
      end
      if (wr_grant[c] && wr_early[c]) begin
        early_grants++;
      end else if (wr_grant[c]) begin
        granted_count++;
        granted[c]      = 1'b1;
        granted_word[c] = next_request[c];
        next_request[c]++;
        request_wait[c] = 0;
        urgent_wait[c]  = 0;
      end else if (wr_req[c] && !wr_early[c]) begin
        request_wait[c]++;
        urgent_wait[c] += int'(wr_urgent[c]);
        if (request_wait[c] > wr_wait_max) begin
          wr_wait_max = request_wait[c];
        end
        if (urgent_wait[c] > WR_BOUND) begin
          fail(
            $sformatf(
            "channel %0d waited %0d cycles while urgent for bank %b", c, urgent_wait[c], wr_bank[c]
            ));
        end
      end
    end
    for (int p = 0; p < CHANNELS; p++) begin
      for (int q = p + 1; q < CHANNELS; q++) begin
        if (wr_grant[p] && wr_grant[q] && wr_bank[p] == wr_bank[q]) begin
          fail($sformatf("channels %0d and %0d granted bank %b together", p, q, wr_bank[p]));
        end
      end
    end

    grants_total += granted_count;
    if ($countones(wr_req) >= BANKS) begin
      busy_cycles++;
      busy_grants += granted_count;
    end
    if (sync_phase && wr_req != '0) begin
      sync_grant_cycles++;
      sync_grants += granted_count;
    end
  endtask

  // descriptors are shown exactly when the model has a done one
  task automatic check_ready();
    for (int c = 0; c < CHANNELS; c++) begin
      if (desc_valid[c] !== (ready_model[c] != 0)) begin
        fail($sformatf(
             "channel %0d: desc_valid %b with %0d segments done", c, desc_valid[c], ready_model[c]
             ));
      end
    end
  endtask

  // scheduler pops descriptors, one channel per cycle
  task automatic drive_pops();
    int first;

    desc_pop = '0;
    if ($urandom_range(0, 3) == 0) begin
      return;
    end
    first = $urandom_range(0, CHANNELS - 1);
    for (int k = 0; k < CHANNELS; k++) begin
      int c;

      c = (first + k) % CHANNELS;
      if (desc_valid[c]) begin
        exp_desc_t expected;
        exp_read_t entry;

        if (desc_exp[c].size() == 0) begin
          fail($sformatf("channel %0d shows a descriptor that was never pushed", c));
        end
        expected = desc_exp[c].pop_front();
        if (desc_head[c] != expected.desc || int'(desc_word[c]) != expected.word) begin
          fail($sformatf(
               "channel %0d head %p word %0d, expected %p word %0d",
               c,
               desc_head[c],
               desc_word[c],
               expected.desc,
               expected.word
               ));
        end
        desc_pop[c] = 1'b1;
        if (expected.desc.length != 0) begin
          entry.channel = c;
          entry.word    = expected.word;
          entry.len     = int'(expected.desc.length);
          entry.words   = words_of(entry.len);
          entry.discard = !sat_phase && ($urandom_range(0, 7) == 0);
          tx_queue.push_back(entry);
        end
        break;
      end
    end
  endtask

  // transmitter pushes reads
  task automatic drive_read_push();
    rd_push         = 1'b0;
    rd_push_channel = 4'($urandom);
    rd_push_word    = 5'($urandom);
    rd_push_len     = 6'($urandom);
    rd_push_discard = 1'($urandom);
    rd_push_tag     = 8'($urandom);
    if (sat_measure && tx_queue.size() != 0) begin
      sat_cycles++;
    end
    if (tx_queue.size() != 0 && rd_push_ready && !sat_hold && (sat_phase || $urandom_range(
        0, 4
      ) != 0)) begin
      exp_read_t entry;

      entry            = tx_queue.pop_front();
      entry.tag        = next_tag;
      entry.push_cycle = cycle;
      next_tag         = (next_tag + 1) % 256;
      for (int w = 0; w < entry.words; w++) begin
        for (int i = 0; i < 8; i++) begin
          entry.data[w][i] = mem[entry.channel][(entry.word+w)&31][i];
        end
      end
      tag_channel[entry.tag] = entry.discard ? -1 : entry.channel;
      read_exp[entry.channel].push_back(entry);
      rd_push         = 1'b1;
      rd_push_channel = 4'(entry.channel);
      rd_push_word    = 5'(entry.word);
      rd_push_len     = 6'(entry.len);
      rd_push_discard = entry.discard;
      rd_push_tag     = 8'(entry.tag);
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    observe();
    check_ready();
    drive_writes();
    drive_desc_push();
    drive_done();
    drive_pops();
    for (int c = 0; c < CHANNELS; c++) begin
      ready_model[c] += int'(desc_done[c]) - int'(desc_pop[c]);
    end
    drive_read_push();
    drive_requests();
    #1;
    check_grants();
  endtask

  function automatic bit all_drained();
    if (tx_queue.size() != 0 || !rd_idle) begin
      return 1'b0;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (!channel_idle(
          c
        ) || undone[c].size() != 0 || desc_exp[c].size() != 0 || read_exp[c].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic run(int cycles);
    traffic_on = 1'b1;
    repeat (cycles) step();
  endtask

  task automatic drain();
    int count;

    traffic_on = 1'b0;
    count      = 0;
    while (!all_drained()) begin
      step();
      count++;
      if (count > DRAIN_CYCLES) begin
        fail("traffic did not drain");
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(region_head[c]) != tail_word[c] % 64 || desc_valid[c] || desc_free[c] != 2'd2) begin
        fail($sformatf("channel %0d head %0d tail %0d after drain", c, region_head[c], tail_word[c]
             ));
      end
    end
  endtask

  // 56-byte segments on every channel, a backlog of reads, then reads
  // pushed whenever the window has room
  task automatic saturate();
    int count;

    do_reset(2);
    sync_phase = 1'b0;
    sat_phase  = 1'b1;
    sat_hold   = 1'b1;
    traffic_on = 1'b1;
    count      = 0;
    while (tx_queue.size() < SAT_BACKLOG) begin
      step();
      count++;
      if (count > SAT_FILL_CYCLES) begin
        fail("saturation backlog did not build up");
      end
    end
    sat_hold    = 1'b0;
    sat_measure = 1'b1;
    count       = 0;
    while (tx_queue.size() != 0 && count < SAT_CYCLES) begin
      step();
      count++;
    end
    sat_measure = 1'b0;
    sat_phase   = 1'b0;
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_segbuf_alloc: seed %0d", seed);
    for (int t = 0; t < 256; t++) begin
      tag_channel[t] = -1;
    end
    next_tag          = 0;
    cycle             = 0;
    errors            = 0;
    words_read        = 0;
    reads_done        = 0;
    discards_done     = 0;
    segments_closed   = 0;
    grants_total      = 0;
    sync_grant_cycles = 0;
    sync_grants       = 0;
    busy_cycles       = 0;
    busy_grants       = 0;
    rd_wait_max       = 0;
    wr_wait_max       = 0;
    words_written     = 0;
    done_late         = 0;
    early_grants      = 0;
    traffic_on        = 1'b0;
    sat_phase         = 1'b0;
    sat_hold          = 1'b0;
    sat_measure       = 1'b0;
    sat_cycles        = 0;
    sat_bytes         = 0;
    burst_count       = '{default: 0};
    reset_model();
    do_reset(4);

    // synchronized channels, then random traffic
    run(RUN_CYCLES);
    $display("synchronized phase: %0d grants in %0d cycles with requests", sync_grants,
             sync_grant_cycles);

    // reset in mid-traffic, then a second run
    do_reset(3);
    sync_grants       = 0;
    sync_grant_cycles = 0;
    run(RUN_CYCLES);
    drain();
    saturate();

    $display("segments %0d, reads %0d, discards %0d, words read %0d, words written %0d",
             segments_closed, reads_done, discards_done, words_read, words_written);
    $display("write grants %0d, early grants without a word %0d, segments reported done late %0d",
             grants_total, early_grants, done_late);
    if (early_grants == 0) begin
      $fatal(1, "tb_segbuf_alloc: no early request was granted");
    end
    $display("%0d grants in %0d cycles with four or more requests", busy_grants, busy_cycles);
    if (busy_cycles == 0 || wr_wait_max < 3) begin
      $fatal(1, "tb_segbuf_alloc: the write arbiters were never under contention");
    end
    $display("longest write wait %0d cycles, longest read wait %0d cycles", wr_wait_max,
             rd_wait_max);
    $display("cycles with 1, 2, 3 and 4 words of one tag: %0d %0d %0d %0d", burst_count[1],
             burst_count[2], burst_count[3], burst_count[4]);
    $display("saturated read bandwidth %0.2f bytes per cycle (%0d bytes in %0d cycles)",
             real'(sat_bytes) / real'(sat_cycles), sat_bytes, sat_cycles);
    if (burst_count[2] == 0 || burst_count[3] == 0 || burst_count[4] == 0) begin
      $fatal(1, "tb_segbuf_alloc: no several-word reads seen");
    end
    if (errors == 0 && reads_done > 100 && discards_done > 10) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_segbuf_alloc: too little traffic or errors");
    end
    $finish;
  end

endmodule
