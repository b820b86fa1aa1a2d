module tb_segbuf_alloc;

  import bl_pkg::*;

  localparam int CHANNELS = 16;
  localparam int BANKS = 4;
  localparam int REGION_WORDS = 32;
  localparam int WR_BOUND = CHANNELS;
  localparam int RD_BOUND = 4;
  localparam int RD_LATENCY = 1;
  localparam int SYNC_ROUNDS = 40;
  localparam int RUN_CYCLES = 6000;
  localparam int DRAIN_CYCLES = 3000;
  localparam int SAT_BACKLOG = 48;
  localparam int SAT_FILL_CYCLES = 2000;
  localparam int SAT_CYCLES = 2000;

  logic                                clk = 1'b0;
  logic                                rst_n;

  logic      [CHANNELS-1:0]            wr_req;
  logic      [CHANNELS-1:0][BANKS-1:0] wr_banks;
  logic      [CHANNELS-1:0]            wr_grant;
  logic      [CHANNELS-1:0][      1:0] wr_lane;
  logic      [   BANKS-1:0]            bank_wr_en;
  logic      [   BANKS-1:0][      6:0] bank_wr_addr;
  logic      [   BANKS-1:0][     63:0] bank_wr_data;
  logic      [   BANKS-1:0][      7:0] bank_wr_mask;
  logic      [CHANNELS-1:0]            desc_push;
  seg_desc_t [CHANNELS-1:0]            desc_in;
  logic      [CHANNELS-1:0][      1:0] desc_free;
  logic      [CHANNELS-1:0][      5:0] region_head;
  logic      [CHANNELS-1:0]            desc_valid;
  seg_desc_t [CHANNELS-1:0]            desc_head;
  logic      [CHANNELS-1:0][      4:0] desc_word;
  logic      [CHANNELS-1:0]            desc_pop;
  logic                                rd_push;
  logic      [         3:0]            rd_push_channel;
  logic      [         4:0]            rd_push_word;
  logic      [         5:0]            rd_push_len;
  logic                                rd_push_discard;
  logic      [         7:0]            rd_push_tag;
  logic                                rd_push_ready;
  logic                                rd_idle;
  logic      [   BANKS-1:0]            rd_valid;
  logic      [   BANKS-1:0][     63:0] rd_data;
  logic      [   BANKS-1:0][      7:0] rd_tag;
  logic      [   BANKS-1:0][      2:0] rd_word;
  logic      [   BANKS-1:0][      3:0] rd_bytes;

  bl_segbuf #(
    .NUM_CHANNELS(CHANNELS)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_wr_req         (wr_req),
    .i_wr_banks       (wr_banks),
    .o_wr_grant       (wr_grant),
    .o_wr_lane        (wr_lane),
    .i_bank_wr_en     (bank_wr_en),
    .i_bank_wr_addr   (bank_wr_addr),
    .i_bank_wr_data   (bank_wr_data),
    .i_bank_wr_mask   (bank_wr_mask),
    .i_desc_push      (desc_push),
    .i_desc           (desc_in),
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

  // ingress model
  logic      [      7:0] mem               [CHANNELS] [REGION_WORDS] [8];
  int                    seg_start         [CHANNELS];
  int                    seg_len           [CHANNELS];
  int                    seg_bytes         [CHANNELS];
  bit                    seg_open          [CHANNELS];
  bit                    seg_closed        [CHANNELS];
  bit                    seg_sop_next      [CHANNELS];
  seg_desc_t             seg_desc          [CHANNELS];
  int                    tail_word         [CHANNELS];
  bit                    op_valid          [CHANNELS];
  int                    op_byte           [CHANNELS];
  int                    op_len            [CHANNELS];
  logic      [BANKS-1:0] op_banks          [CHANNELS];
  int                    op_wait           [CHANNELS];
  bit                    op_granted        [CHANNELS];

  // scheduler and transmitter models
  exp_desc_t             desc_exp          [CHANNELS] [           $];
  exp_read_t             tx_queue          [       $];
  exp_read_t             read_exp          [CHANNELS] [           $];
  int                    read_index        [CHANNELS];
  int                    channel_event     [CHANNELS];
  int                    head_seen         [CHANNELS];
  int                    tag_channel       [     256];
  int                    next_tag;

  // run control and statistics
  int                    cycle;
  int                    seed;
  bit                    sync_phase;
  int                    sync_round;
  int                    sync_len;
  int                    sync_op;
  bit                    traffic_on;
  int                    errors;
  int                    words_read;
  int                    reads_done;
  int                    discards_done;
  int                    segments_closed;
  int                    grants_total;
  int                    sync_grant_cycles;
  int                    sync_grants;
  int                    rd_wait_max;
  int                    busy_cycles;
  int                    busy_grants;
  int                    wr_wait_max;
  bit                    sat_phase;
  bit                    sat_hold;
  bit                    sat_measure;
  int                    sat_cycles;
  int                    sat_bytes;
  int                    burst_count       [       5];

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
    wr_banks        = '0;
    bank_wr_en      = '0;
    bank_wr_addr    = '0;
    bank_wr_data    = '0;
    bank_wr_mask    = '0;
    desc_push       = '0;
    desc_in         = '0;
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
      seg_bytes[c]     = 0;
      seg_open[c]      = 1'b0;
      seg_closed[c]    = 1'b0;
      seg_sop_next[c]  = 1'b1;
      tail_word[c]     = 0;
      op_valid[c]      = 1'b0;
      op_wait[c]       = 0;
      op_granted[c]    = 1'b0;
      read_index[c]    = 0;
      channel_event[c] = 0;
      head_seen[c]     = 0;
      desc_exp[c].delete();
      read_exp[c].delete();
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

  // lane operations granted last cycle write their banks now
  task automatic drive_writes();
    bank_wr_en   = '0;
    bank_wr_mask = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (op_granted[c]) begin
        for (int i = 0; i < op_len[c]; i++) begin
          int         pos;
          int         word;
          int         bank;
          logic [7:0] value;

          pos   = op_byte[c] + i;
          word  = (pos / 8) & 31;
          bank  = (word + c) & 3;
          value = 8'($urandom);
          if (bank_wr_en[bank] && bank_wr_addr[bank] != 7'(c * 8 + word / 4)) begin
            fail($sformatf("bank %0d written twice in one cycle", bank));
          end
          bank_wr_en[bank]                 = 1'b1;
          bank_wr_addr[bank]               = 7'(c * 8 + word / 4);
          bank_wr_data[bank][8*(pos%8)+:8] = value;
          bank_wr_mask[bank][pos%8]        = 1'b1;
          mem[c][word][pos%8]              = value;
        end
        op_granted[c] = 1'b0;
        seg_bytes[c] += op_len[c];
        if (seg_bytes[c] == seg_len[c]) begin
          seg_open[c]   = 1'b0;
          seg_closed[c] = 1'b1;
        end
      end
    end
    // unmasked bytes carry garbage
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < 8; i++) begin
        if (!bank_wr_mask[b][i]) begin
          bank_wr_data[b][8*i+:8] = 8'($urandom);
        end
      end
    end
  endtask

  // closed segments become descriptors
  task automatic drive_desc_push();
    desc_push = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (seg_closed[c] && desc_free[c] != 2'd0) begin
        exp_desc_t expected;

        desc_push[c]  = 1'b1;
        desc_in[c]    = seg_desc[c];
        expected.desc = seg_desc[c];
        expected.word = seg_start[c] & 31;
        desc_exp[c].push_back(expected);
        seg_closed[c]   = 1'b0;
        tail_word[c]    = (seg_start[c] + words_of(seg_len[c])) & 63;
        seg_sop_next[c] = seg_desc[c].eop;
        segments_closed++;
      end else begin
        desc_in[c] = seg_desc_t'($urandom);
      end
    end
  endtask

  task automatic open_segment(int c, int len);
    seg_start[c]       = tail_word[c];
    seg_len[c]         = len;
    seg_bytes[c]       = 0;
    seg_desc[c].length = 6'(len);
    seg_desc[c].sop    = seg_sop_next[c];
    seg_desc[c].eop    = ($urandom_range(0, 2) == 0);
    seg_desc[c].tuser  = 4'($urandom);
    if (len == 0) begin
      seg_closed[c] = 1'b1;
    end else begin
      seg_open[c] = 1'b1;
    end
  endtask

  task automatic new_op(int c, int len);
    int first;
    int last;

    op_valid[c] = 1'b1;
    op_byte[c]  = seg_start[c] * 8 + seg_bytes[c];
    op_len[c]   = len;
    op_banks[c] = '0;
    first       = op_byte[c] / 8;
    last        = (op_byte[c] + len - 1) / 8;
    for (int w = first; w <= last; w++) begin
      op_banks[c][(w+c)&3] = 1'b1;
    end
  endtask

  function automatic bit op_fits(int c, int len);
    int word_end;

    word_end = (seg_start[c] * 8 + seg_bytes[c] + len + 7) / 8;
    return region_used(c, word_end & 63) <= REGION_WORDS && region_used(c, word_end & 63) != 0;
  endfunction

  function automatic bit channel_idle(int c);
    return !op_valid[c] && !op_granted[c] && !seg_closed[c];
  endfunction

  // ingress lane operations
  task automatic drive_requests();
    if (sync_phase) begin
      bit all_idle;
      bit all_fit;

      // every channel runs the same segment and operation sizes from equal tails
      all_idle = 1'b1;
      for (int c = 0; c < CHANNELS; c++) begin
        all_idle &= channel_idle(c);
      end
      if (all_idle && traffic_on) begin
        if (!seg_open[0]) begin
          if (sync_round == SYNC_ROUNDS) begin
            sync_phase = 1'b0;
          end else begin
            sync_len = $urandom_range(1, SEG_MAX_BYTES);
            for (int c = 0; c < CHANNELS; c++) begin
              if (tail_word[c] != tail_word[0]) begin
                fail($sformatf(
                     "channel %0d tail %0d differs from %0d", c, tail_word[c], tail_word[0]));
              end
              open_segment(c, sync_len);
            end
            sync_round++;
          end
        end
        if (sync_phase) begin
          sync_op = $urandom_range(1, 16);
          if (sync_op > seg_len[0] - seg_bytes[0]) begin
            sync_op = seg_len[0] - seg_bytes[0];
          end
          all_fit = 1'b1;
          for (int c = 0; c < CHANNELS; c++) begin
            all_fit &= op_fits(c, sync_op);
          end
          if (all_fit) begin
            for (int c = 0; c < CHANNELS; c++) begin
              new_op(c, sync_op);
            end
          end
        end
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (!op_valid[c] && !op_granted[c] && !seg_closed[c] && traffic_on) begin
          if (sat_phase && !seg_open[c]) begin
            open_segment(c, SEG_MAX_BYTES);
          end else if (!seg_open[c] && $urandom_range(0, 3) != 0) begin
            int len;

            len = ($urandom_range(0, 15) == 0) ? 0 : $urandom_range(1, SEG_MAX_BYTES);
            open_segment(c, len);
          end
          if (seg_open[c] && (sat_phase || $urandom_range(0, 4) != 0)) begin
            int len;

            len = sat_phase ? 16 : $urandom_range(1, 16);
            if (len > seg_len[c] - seg_bytes[c]) begin
              len = seg_len[c] - seg_bytes[c];
            end
            if (op_fits(c, len)) begin
              new_op(c, len);
            end
          end
        end
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      wr_req[c]   = op_valid[c];
      wr_banks[c] = op_valid[c] ? op_banks[c] : 4'($urandom);
    end
  endtask

  // independent check of the write grants
  task automatic check_grants();
    int granted;

    granted = 0;
    for (int p = 0; p < CHANNELS; p++) begin
      if (wr_grant[p] && !wr_req[p]) begin
        fail($sformatf("port %0d granted without a request", p));
      end
      if (wr_grant[p]) begin
        granted++;
        for (int q = p + 1; q < CHANNELS; q++) begin
          if (wr_grant[q] && (wr_banks[p] & wr_banks[q]) != '0) begin
            fail($sformatf(
                 "ports %0d and %0d granted bank set %b and %b", p, q, wr_banks[p], wr_banks[q]));
          end
          if (wr_grant[q] && wr_lane[p] == wr_lane[q]) begin
            fail($sformatf("ports %0d and %0d granted lane %0d", p, q, wr_lane[p]));
          end
        end
      end
    end
    if (granted > INGRESS_LANES) begin
      fail($sformatf("%0d ports granted", granted));
    end
    grants_total += granted;
    if ($countones(wr_req) >= INGRESS_LANES) begin
      busy_cycles++;
      busy_grants += granted;
    end
    if (sync_phase && wr_req != '0) begin
      sync_grant_cycles++;
      sync_grants += granted;
    end

    for (int c = 0; c < CHANNELS; c++) begin
      if (op_valid[c] && wr_grant[c]) begin
        op_valid[c]   = 1'b0;
        op_granted[c] = 1'b1;
        op_wait[c]    = 0;
      end else if (op_valid[c]) begin
        op_wait[c]++;
        if (op_wait[c] > wr_wait_max) begin
          wr_wait_max = op_wait[c];
        end
        if (op_wait[c] >= WR_BOUND) begin
          fail($sformatf("port %0d not granted for %0d cycles", c, op_wait[c]));
        end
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
    if (tx_queue.size() != 0 && rd_push_ready && !sat_hold
        && (sat_phase || $urandom_range(0, 4) != 0)) begin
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
    drive_writes();
    drive_desc_push();
    drive_pops();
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
        ) || seg_open[c] || desc_exp[c].size() != 0 || read_exp[c].size() != 0) begin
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
      // open segments still need their remaining bytes
      for (int c = 0; c < CHANNELS; c++) begin
        if (seg_open[c] && !op_valid[c] && !op_granted[c]) begin
          int len;

          len = seg_len[c] - seg_bytes[c];
          if (len > 16) begin
            len = 16;
          end
          if (op_fits(c, len)) begin
            new_op(c, len);
          end
        end
      end
      step();
      count++;
      if (count > DRAIN_CYCLES) begin
        fail("traffic did not drain");
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(region_head[c]) != tail_word[c] || desc_valid[c] || desc_free[c] != 2'd2) begin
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

    $display("segments %0d, reads %0d, discards %0d, words %0d, write grants %0d", segments_closed,
             reads_done, discards_done, words_read, grants_total);
    $display("%0d grants in %0d cycles with four or more requests", busy_grants, busy_cycles);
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
