package bl_tb_pkg;

  localparam int NUM_DIES = 2;
  localparam int NUM_PORTS = 16;
  localparam int FLIT_PAYLOAD = 56;
  localparam int HEADER_LAST_OFFSET = 53;
  localparam int NUM_CLASSES = 34;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0] keep;
    logic last;
    logic [3:0] user;
  } axis_beat_t;

  typedef axis_beat_t beat_queue_t[$];

  typedef enum int {
    KEEP_FULL,
    KEEP_RANDOM,
    KEEP_RANDOM_LAST,
    KEEP_NULL
  } keep_mode_e;

  typedef enum int {
    PACE_RANDOM,
    PACE_SAMPLES
  } pace_mode_e;

  // how a stream segment on the wire was closed
  typedef enum int {
    CLOSE_LAST,
    CLOSE_NULL_LAST,
    CLOSE_FULL,
    CLOSE_HOLD
  } close_kind_e;

  // shared testbench state
  longint cycle;
  int error_count;
  int phy_latency[NUM_DIES];

  // source and sink controls, indexed by die and channel
  axis_beat_t source_queue[NUM_DIES][NUM_PORTS][$];
  pace_mode_e source_pace[NUM_DIES][NUM_PORTS];
  int source_gap_percent[NUM_DIES][NUM_PORTS];
  int source_phase[NUM_DIES][NUM_PORTS];
  int sample_rate_per_10000 = 3072;
  longint pacing_start = 64'h7fff_ffff_ffff_ffff;
  int source_max_backlog[NUM_DIES][NUM_PORTS];
  int source_max_stall[NUM_DIES][NUM_PORTS];
  longint source_stall_cycles[NUM_DIES][NUM_PORTS];
  int sink_ready_percent[NUM_DIES][NUM_PORTS];
  bit sink_stall[NUM_DIES][NUM_PORTS];
  longint seed_base;

  // register tunnel accesses, indexed by die
  typedef struct {
    bit write;
    logic [31:0] address;
    logic [31:0] data;
    logic [1:0] response;
    longint address_cycle;
    longint queued_cycle;
    longint done_cycle;
  } axil_access_t;

  bit axil_queued[NUM_DIES];
  axil_access_t axil_requests[NUM_DIES][$];
  axil_access_t axil_results[NUM_DIES][$];
  axil_access_t axil_served[NUM_DIES][$];
  int axil_ready_percent[NUM_DIES] = '{100, 100};
  int axil_delay_max[NUM_DIES];
  int axil_hold_next_read[NUM_DIES];
  int axil_hold_next_write[NUM_DIES];

  function automatic void error(string message);
    error_count++;
    if (error_count <= 40) $display("ERROR cycle %0d: %s", cycle, message);
    if (error_count == 41) $display("ERROR further errors not printed");
  endfunction

  function automatic logic [31:0] axil_read_value(logic [31:0] address);
    return address ^ 32'h5A5A_0000;
  endfunction

  function automatic int popcount8(logic [7:0] value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(value[i]);
    return count;
  endfunction

  // xorshift64*, one instance per process so results do not depend on scheduling order
  class bl_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int low, int high);
      longint unsigned span = longint'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  function automatic longint unsigned mix_seed(longint unsigned seed, int salt);
    return seed ^ (longint'(salt) * 64'hD6E8_FEB8_6659_FD93);
  endfunction

  // crc-32, ieee 802.3, reflected, byte k of the input in bits 8k+7:8k
  function automatic logic [31:0] crc32(logic [479:0] bytes, int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc ^= {24'd0, bytes[8*i+:8]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // stimulus
  function automatic logic [7:0] keep_with_count(bl_random rng, int count);
    logic [7:0] keep = 8'h00;
    int placed = 0;
    while (placed < count) begin
      int position = rng.range(0, 7);
      if (!keep[position]) begin
        keep[position] = 1'b1;
        placed++;
      end
    end
    return keep;
  endfunction

  function automatic beat_queue_t make_packet(bl_random rng, int length, keep_mode_e mode,
                                              logic [3:0] user);
    beat_queue_t beats;
    axis_beat_t beat;
    int remaining = length;

    if (mode == KEEP_NULL || length == 0) begin
      int count = rng.range(1, 3);
      for (int i = 0; i < count; i++) begin
        beat.data = rng.next();
        beat.keep = 8'h00;
        beat.last = (i == count - 1);
        beat.user = user;
        beats.push_back(beat);
      end
      return beats;
    end

    while (remaining > 0) begin
      int count;
      beat.data = rng.next();
      beat.user = user;
      case (mode)
        KEEP_RANDOM: begin
          if (rng.chance(5)) count = 0;
          else count = rng.range(1, 8);
          if (count > remaining) count = remaining;
          beat.keep = keep_with_count(rng, count);
        end
        KEEP_RANDOM_LAST: begin
          count = remaining >= 8 && remaining != 8 ? 8 : remaining;
          beat.keep = count == 8 ? 8'hFF : keep_with_count(rng, count);
        end
        default: begin
          count = remaining > 8 ? 8 : remaining;
          beat.keep = 8'(((1 << count) - 1));
        end
      endcase
      remaining -= count;
      beat.last = (remaining == 0);
      beats.push_back(beat);
    end

    // some packets end with a separate null beat carrying tlast
    if (mode == KEEP_RANDOM && rng.chance(10)) begin
      beats[beats.size()-1].last = 1'b0;
      beat.data = rng.next();
      beat.keep = 8'h00;
      beat.last = 1'b1;
      beats.push_back(beat);
    end
    return beats;
  endfunction

  function automatic void push_packet(int die, int channel, beat_queue_t beats);
    foreach (beats[i]) source_queue[die][channel].push_back(beats[i]);
  endfunction

  function automatic int queued_beats(int die, int channel);
    return source_queue[die][channel].size();
  endfunction

  // one packet as accepted at an ingress port
  class bl_packet_record;
    int id;
    byte unsigned data[$];
    longint accept_cycle[$];
    bit beat_end[$];
    logic [3:0] user;
    longint first_cycle;
    bit closed;
    bit abandoned;
    bit may_lose;
    bit null_last;
  endclass

  // per-channel reference model, indexed by the source die
  class bl_stream_model;
    bl_packet_record expected[NUM_DIES][NUM_PORTS][$];
    bl_packet_record open_record[NUM_DIES][NUM_PORTS];
    int next_id[NUM_DIES][NUM_PORTS];
    bit uncertain;

    // egress side, indexed by the source die of the traffic
    byte unsigned rx_data[NUM_DIES][NUM_PORTS][$];
    longint rx_present[NUM_DIES][NUM_PORTS][$];
    logic [3:0] rx_user[NUM_DIES][NUM_PORTS];
    bit rx_active[NUM_DIES][NUM_PORTS];
    int rx_beats[NUM_DIES][NUM_PORTS];

    // counts
    int sent[NUM_DIES][NUM_PORTS];
    int received[NUM_DIES][NUM_PORTS];
    int lost[NUM_DIES][NUM_PORTS];
    int cut[NUM_DIES][NUM_PORTS];
    int dropped_at_reset[NUM_DIES][NUM_PORTS];
    int after_link[NUM_DIES][NUM_PORTS];
    longint rx_bytes[NUM_DIES][NUM_PORTS];
    longint link_return_cycle;

    // throughput window
    longint window_start;
    longint window_end;
    longint window_bytes[NUM_DIES][NUM_PORTS];

    // latency
    longint latency_start;
    longint latency_end;
    longint latency_count;
    longint latency_sum;
    longint latency_max;
    string latency_worst;

    function new();
      window_start = -1;
      window_end = -1;
      latency_start = 64'h7fff_ffff_ffff_ffff;
      latency_end = 64'h7fff_ffff_ffff_ffff;
      link_return_cycle = 0;
    endfunction

    function void ingress(int die, int channel, axis_beat_t beat);
      bl_packet_record record = open_record[die][channel];
      int last_index = -1;

      if (record == null) begin
        record = new();
        record.id = next_id[die][channel]++;
        record.user = beat.user;
        record.first_cycle = cycle;
        record.may_lose = uncertain;
        expected[die][channel].push_back(record);
        open_record[die][channel] = record;
        sent[die][channel]++;
      end

      for (int k = 0; k < 8; k++) begin
        if (beat.keep[k]) begin
          record.data.push_back(beat.data[8*k+:8]);
          record.accept_cycle.push_back(cycle);
          record.beat_end.push_back(1'b0);
          last_index = record.data.size() - 1;
        end
      end
      if (last_index >= 0) record.beat_end[last_index] = 1'b1;

      if (beat.last) begin
        record.closed = 1'b1;
        record.null_last = (beat.keep == 8'h00);
        open_record[die][channel] = null;
      end
    endfunction

    // the source die was reset with a packet partly accepted
    function void abandon(int die, int channel);
      bl_packet_record record = open_record[die][channel];
      if (record == null) return;
      record.abandoned = 1'b1;
      record.closed = 1'b1;
      record.may_lose = 1'b1;
      open_record[die][channel] = null;
    endfunction

    // a die reset: everything accepted so far, and until the link returns, may be lost
    function void reset_event();
      for (int d = 0; d < NUM_DIES; d++) begin
        for (int c = 0; c < NUM_PORTS; c++) begin
          foreach (expected[d][c][i]) expected[d][c][i].may_lose = 1'b1;
        end
      end
      uncertain = 1'b1;
    endfunction

    function void link_returned();
      uncertain = 1'b0;
      link_return_cycle = cycle;
    endfunction

    function void sink_reset(int die, int channel);
      if (!rx_active[die][channel]) return;
      rx_active[die][channel] = 1'b0;
      rx_data[die][channel].delete();
      rx_present[die][channel].delete();
      dropped_at_reset[die][channel]++;
    endfunction

    function void egress(int die, int channel, axis_beat_t beat, longint present);
      int count = popcount8(beat.keep);
      string where = $sformatf("die %s egress channel %0d", die == 0 ? "B" : "A", channel);

      if (beat.keep != 8'((1 << count) - 1))
        error($sformatf("%s: TKEEP 0x%02h not contiguous from byte 0", where, beat.keep));
      if (beat.keep == 8'h00 && !beat.last)
        error($sformatf("%s: TKEEP zero on a beat without TLAST", where));

      if (!rx_active[die][channel]) begin
        rx_active[die][channel] = 1'b1;
        rx_user[die][channel] = beat.user;
        rx_beats[die][channel] = 0;
      end else if (beat.user != rx_user[die][channel]) begin
        error($sformatf("%s: TUSER changed inside a packet, 0x%0h then 0x%0h", where,
                        rx_user[die][channel], beat.user));
      end
      rx_beats[die][channel]++;

      for (int k = 0; k < 8; k++) begin
        if (beat.keep[k]) begin
          rx_data[die][channel].push_back(beat.data[8*k+:8]);
          rx_present[die][channel].push_back(present);
        end
      end
      rx_bytes[die][channel] += count;
      if (cycle >= window_start && cycle < window_end) window_bytes[die][channel] += count;

      if (beat.last) begin
        match(die, channel, beat.keep == 8'h00, where);
        rx_active[die][channel] = 1'b0;
        rx_data[die][channel].delete();
        rx_present[die][channel].delete();
      end
    endfunction

    function bit same_bytes(bl_packet_record record, int die, int channel, bit prefix);
      int size = rx_data[die][channel].size();
      if (prefix ? size > record.data.size() : size != record.data.size()) return 1'b0;
      for (int i = 0; i < size; i++) if (record.data[i] != rx_data[die][channel][i]) return 1'b0;
      return 1'b1;
    endfunction

    function int first_difference(bl_packet_record record, int die, int channel);
      int size = rx_data[die][channel].size();
      for (int i = 0; i < size && i < record.data.size(); i++)
        if (record.data[i] != rx_data[die][channel][i]) return i;
      return size < record.data.size() ? size : record.data.size();
    endfunction

    function void match(int die, int channel, bit zero_last, string where);
      int size = rx_data[die][channel].size();
      logic [3:0] user = rx_user[die][channel];

      while (expected[die][channel].size() > 0) begin
        bl_packet_record record = expected[die][channel][0];
        bit user_ok = (record.user == user);

        if (record.closed && !record.abandoned && user_ok && same_bytes(record, die, channel, 0))
        begin
          if (zero_last && size > 0 && !record.null_last && !record.may_lose)
            error($sformatf("%s: packet %0d ends with a TKEEP-zero TLAST beat, its last ingress beat carried data",
                            where, record.id));
          if (size == 0 && rx_beats[die][channel] != 1)
            error($sformatf("%s: all-null packet %0d arrived as %0d beats", where, record.id,
                            rx_beats[die][channel]));
          measure(record, die, channel);
          received[die][channel]++;
          if (record.first_cycle >= link_return_cycle && link_return_cycle > 0)
            after_link[die][channel]++;
          void'(expected[die][channel].pop_front());
          return;
        end

        if (record.may_lose && zero_last && user_ok && same_bytes(record, die, channel, 1)) begin
          measure(record, die, channel);
          cut[die][channel]++;
          void'(expected[die][channel].pop_front());
          return;
        end

        if (record.may_lose) begin
          lost[die][channel]++;
          void'(expected[die][channel].pop_front());
          continue;
        end

        error($sformatf("%s: packet %0d (accepted from cycle %0d) expected %0d bytes TUSER 0x%0h, seen %0d bytes TUSER 0x%0h, first difference at byte %0d%s",
                        where, record.id, record.first_cycle, record.data.size(), record.user,
                        size, user, first_difference(record, die, channel),
                        record.closed ? string'("") : string'(", ingress TLAST not yet accepted")));
        void'(expected[die][channel].pop_front());
        return;
      end
      error($sformatf("%s: unexpected packet of %0d bytes TUSER 0x%0h, nothing outstanding", where,
                      size, user));
    endfunction

    function void measure(bl_packet_record record, int die, int channel);
      for (int i = 0; i < rx_data[die][channel].size(); i++) begin
        longint latency;
        if (!record.beat_end[i]) continue;
        if (record.accept_cycle[i] < latency_start || record.accept_cycle[i] >= latency_end) continue;
        latency = rx_present[die][channel][i] - record.accept_cycle[i] - phy_latency[die];
        latency_count++;
        latency_sum += latency;
        if (latency > latency_max) begin
          latency_max = latency;
          latency_worst = $sformatf("die %s to %s channel %0d packet %0d byte %0d accepted cycle %0d presented cycle %0d",
                                    die == 0 ? "A" : "B", die == 0 ? "B" : "A", channel, record.id, i,
                                    record.accept_cycle[i], rx_present[die][channel][i]);
        end
      end
    endfunction

    // packets that must still arrive
    function int outstanding();
      int count = 0;
      for (int d = 0; d < NUM_DIES; d++) begin
        for (int c = 0; c < NUM_PORTS; c++) begin
          foreach (expected[d][c][i]) if (!expected[d][c][i].may_lose) count++;
          count += source_queue[d][c].size();
        end
      end
      return count;
    endfunction

    function void final_check();
      for (int d = 0; d < NUM_DIES; d++) begin
        for (int c = 0; c < NUM_PORTS; c++) begin
          string path = $sformatf("die %s to %s channel %0d", d == 0 ? "A" : "B", d == 0 ? "B" : "A", c);
          int missing = 0;
          foreach (expected[d][c][i]) begin
            if (expected[d][c][i].may_lose) lost[d][c]++;
            else begin
              if (missing == 0)
                error($sformatf("%s: packet %0d of %0d bytes (accepted from cycle %0d) never arrived%s",
                                path, expected[d][c][i].id, expected[d][c][i].data.size(),
                                expected[d][c][i].first_cycle,
                                expected[d][c][i].closed ? string'("") : string'(", ingress TLAST not accepted")));
              missing++;
            end
          end
          if (missing > 1) error($sformatf("%s: %0d packets missing in all", path, missing));
          if (rx_active[d][c])
            error($sformatf("%s: egress stopped inside a packet after %0d bytes", path,
                            rx_data[d][c].size()));
          if (source_queue[d][c].size() > 0)
            error($sformatf("%s: %0d ingress beats never accepted", path, source_queue[d][c].size()));
        end
      end
    endfunction

    function void report();
      $display("%-8s %7s %7s %7s %7s %7s %9s", "path", "channel", "sent", "recv", "lost", "cut", "bytes");
      for (int d = 0; d < NUM_DIES; d++) begin
        for (int c = 0; c < NUM_PORTS; c++) begin
          if (sent[d][c] == 0 && received[d][c] == 0) continue;
          $display("%-8s %7d %7d %7d %7d %7d %9d", d == 0 ? "A to B" : "B to A", c, sent[d][c],
                   received[d][c], lost[d][c], cut[d][c], rx_bytes[d][c]);
        end
      end
    endfunction
  endclass

  // one stream or tunnel segment as decoded from the wire, stamped when its last byte is seen
  typedef struct {
    int channel;
    int length;
    bit sop;
    bit eop;
    bit pool;
    longint cycle;
  } wire_segment_t;

  // one tunnel request as decoded from the wire, stamped with the cycle its flit first started
  typedef struct {
    logic [7:0] tag;
    bit write;
    logic [31:0] address;
    logic [31:0] data;
    logic [5:0] seq;
    longint cycle;
  } wire_request_t;

  // wire monitor on one transmit side, written from the flit format alone
  class bl_flit_monitor;
    string name;

    bit have_beat0;
    logic [255:0] beat0;
    int idle_cycles;
    int piece_debt;

    // segment stream and sequence tracking
    bit synced;
    logic [5:0] next_seq;
    int carry;
    int carry_channel;
    bit stored[64];
    logic [447:0] stored_payload[64];
    int stored_pieces[64];
    int stored_bytes[64];

    logic [15:0] stored_eop[64];

    // last flit decoded
    bit flit_seen;
    longint beats;
    longint flit_beat;
    logic [2:0] flit_kind;
    logic [5:0] flit_seq;
    logic [5:0] flit_ack;
    bit flit_nak;
    bit flit_replay;
    int flit_pieces;
    logic [15:0] flit_eop;
    longint data_sent_cycle[64];

    // credits
    int sent_class[NUM_CLASSES];
    int freed_advertised[NUM_CLASSES];

    // counts
    longint flits;
    longint data_flits;
    longint replayed_flits;
    longint kind_count[8];
    longint segments;

    // wire cases that directed tests must reach
    longint stream_header_at[FLIT_PAYLOAD];
    longint empty_first_piece;
    longint shared_words;
    longint tunnel_header_at[4][FLIT_PAYLOAD];
    int piece_debt_max;
    bit previous_replay;
    int replay_three;
    longint debt_after_replay;
    longint piece_flits[4];
    longint channel_bytes[18];

    // counts for the cover points
    longint nak_flits;
    longint close_count[4];
    logic [7:0] init_flags;
    int init_pool;
    longint init_flits;

    // efficiency window
    longint window_start = -1;
    longint window_end = -1;
    longint window_data_flits;
    longint window_segment_bytes;

    // segments in wire order, logged only while record_segments is set
    bit record_segments;
    wire_segment_t segment_log[$];
    wire_segment_t carry_segment;

    // tunnel requests in the order of their first DATA flits, logged only while record_requests is
    // set. Every valid beat 0 counts as a start, also one the PHY drops after train_done falls.
    bit record_requests;
    wire_request_t request_log[$];
    bit raw_beat1;
    bit start_pending[64];
    longint start_cycle[64];
    longint flit_start;

    function new(string name);
      this.name = name;
    endfunction

    int untrained_cycles;

    function void link_lost();
      have_beat0 = 1'b0;
      idle_cycles = 0;
      piece_debt = 0;
    endfunction

    function void fresh_start();
      synced = 1'b0;
      carry = 0;
      foreach (stored[i]) stored[i] = 1'b0;
      foreach (start_pending[i]) start_pending[i] = 1'b0;
      foreach (sent_class[i]) sent_class[i] = 0;
    endfunction

    function void sample(bit in_reset, bit trained, bit valid, logic [255:0] data);
      flit_seen = 1'b0;
      if (valid) beats++;
      raw_start(in_reset, valid, data);
      if (in_reset) begin
        link_lost();
        return;
      end
      // beats in the two cycles after train_done falls are allowed and lost
      if (!trained) begin
        if (valid && untrained_cycles >= 2) error($sformatf("%s: beat sent while train_done is low", name));
        untrained_cycles++;
        link_lost();
        return;
      end
      untrained_cycles = 0;
      if (have_beat0) begin
        have_beat0 = 1'b0;
        if (!valid) begin
          error($sformatf("%s: flit beat 1 missing in the cycle after beat 0", name));
          return;
        end
        flit(beat0, data);
        return;
      end
      if (!valid) begin
        idle_cycles++;
        return;
      end
      beat0 = data;
      have_beat0 = 1'b1;
    endfunction

    // first start of each DATA flit not yet decoded, from the raw beats
    function void raw_start(bit in_reset, bit valid, logic [255:0] data);
      logic [5:0] seq = data[8:3];
      if (in_reset || !valid) begin
        raw_beat1 = 1'b0;
        return;
      end
      raw_beat1 = !raw_beat1;
      if (!raw_beat1 || data[2:0] != 3'd1) return;
      if ((!synced || 6'(seq - next_seq) < 6'd32) && !start_pending[seq]) begin
        start_pending[seq] = 1'b1;
        start_cycle[seq] = cycle;
      end
    endfunction

    function byte unsigned payload_byte(logic [447:0] payload, int index);
      return payload[8*index+:8];
    endfunction

    function void flit(logic [255:0] first, logic [255:0] second);
      logic [479:0] covered = {second[223:0], first};
      logic [447:0] payload = {second[223:0], first[255:32]};
      logic [31:0] header = first[31:0];
      logic [2:0] kind = header[2:0];
      logic [5:0] seq = header[8:3];
      int credit_class = int'(header[21:16]);
      logic [31:0] crc = crc32(covered, 60);

      flits++;
      kind_count[kind]++;
      flit_seen = 1'b1;
      flit_beat = beats - 1;
      flit_kind = kind;
      flit_seq = seq;
      flit_ack = header[14:9];
      flit_nak = header[15];
      flit_replay = 1'b0;
      flit_pieces = 0;
      flit_eop = '0;
      if (crc != second[255:224]) begin
        error($sformatf("%s: CRC 0x%08h on the wire, 0x%08h computed, header 0x%08h", name,
                        second[255:224], crc, header));
        return;
      end
      if (header[31:30] != 2'b00) error($sformatf("%s: reserved header bits set, header 0x%08h", name, header));
      if (kind != 3'd1 && seq != 6'd0) error($sformatf("%s: nonzero seq in a kind %0d flit", name, kind));
      if (flit_nak) nak_flits++;
      if (credit_class < NUM_CLASSES) freed_advertised[credit_class] = int'(header[29:22]);
      else error($sformatf("%s: credit class %0d out of range", name, credit_class));

      if (kind != 3'd1) begin
        idle_cycles += 2;
      end

      case (kind)
        3'd1: data_flit(seq, payload);
        3'd2: begin
          for (int n = 0; n < NUM_CLASSES; n++) freed_advertised[n] = int'(payload_byte(payload, n));
          for (int n = NUM_CLASSES; n < FLIT_PAYLOAD; n++)
            if (payload_byte(payload, n) != 0) error($sformatf("%s: ACK payload byte %0d nonzero", name, n));
        end
        3'd3: begin
          for (int n = 25; n < FLIT_PAYLOAD; n++)
            if (payload_byte(payload, n) != 0) error($sformatf("%s: TIME payload byte %0d nonzero", name, n));
        end
        3'd4: begin
          if (payload[0]) fresh_start();
          init_flags = payload_byte(payload, 0);
          init_pool = int'(payload_byte(payload, 10));
          init_flits++;
          for (int n = 0; n < NUM_CLASSES; n++) freed_advertised[n] = int'(payload_byte(payload, 13 + n));
          for (int n = 47; n < FLIT_PAYLOAD; n++)
            if (payload_byte(payload, n) != 0) error($sformatf("%s: INIT payload byte %0d nonzero", name, n));
        end
        default: error($sformatf("%s: unknown flit kind %0d", name, kind));
      endcase
    endfunction

    function void data_flit(logic [5:0] seq, logic [447:0] payload);
      int pieces;
      int data_bytes;
      logic [15:0] eop;

      if (!synced || seq == next_seq) begin
        flit_start = start_pending[seq] ? start_cycle[seq] : cycle - 1;
        start_pending[seq] = 1'b0;
        parse(payload, pieces, data_bytes, eop);
        stored_eop[seq] = eop;
        data_sent_cycle[seq] = cycle;
        stored[seq] = 1'b1;
        stored_payload[seq] = payload;
        stored_pieces[seq] = pieces;
        stored_bytes[seq] = data_bytes;
        next_seq = seq + 6'd1;
        synced = 1'b1;
      end else if (stored[seq]) begin
        replayed_flits++;
        flit_replay = 1'b1;
        if (stored_payload[seq] != payload)
          error($sformatf("%s: replay of seq %0d differs from the original payload", name, seq));
        pieces = stored_pieces[seq];
        data_bytes = stored_bytes[seq];
      end else begin
        error($sformatf("%s: DATA seq %0d is neither the next (%0d) nor a stored flit", name, seq, next_seq));
        return;
      end

      flit_pieces = pieces;
      flit_eop = stored_eop[seq];
      if (!flit_replay && pieces <= 3) piece_flits[pieces]++;
      data_flits++;
      if (cycle >= window_start && cycle < window_end) begin
        window_data_flits++;
        window_segment_bytes += data_bytes;
      end

      if (pieces > 3) error($sformatf("%s: DATA seq %0d holds %0d pieces", name, seq, pieces));
      // the receiver unpacks one piece in every cycle that carries no DATA beat
      piece_debt -= idle_cycles;
      if (piece_debt < 0) piece_debt = 0;
      idle_cycles = 0;
      piece_debt += pieces - 2;
      if (piece_debt < 0) piece_debt = 0;
      if (piece_debt > piece_debt_max) piece_debt_max = piece_debt;
      if (piece_debt > 1)
        error($sformatf("%s: piece debt %0d after DATA seq %0d with %0d pieces", name, piece_debt, seq, pieces));

      // a new three-piece flit right behind a replay that held two three-piece flits
      if (flit_replay) begin
        if (pieces == 3) replay_three++;
      end else begin
        if (previous_replay && pieces == 3 && replay_three >= 2) debt_after_replay++;
        replay_three = 0;
      end
      previous_replay = flit_replay;
    endfunction

    function void parse(logic [447:0] payload, output int pieces, output int data_bytes,
                        output logic [15:0] eop);
      int offset = 0;
      int last_data = -1;
      pieces = 0;
      data_bytes = 0;
      eop = '0;

      if (carry > 0) begin
        int count = carry > FLIT_PAYLOAD ? FLIT_PAYLOAD : carry;
        pieces++;
        data_bytes += count;
        carry -= count;
        offset = count;
        channel_bytes[carry_channel] += count;
        if (carry_channel < 16) last_data = count - 1;
        if (carry == 0 && record_segments) begin
          carry_segment.cycle = cycle;
          segment_log.push_back(carry_segment);
        end
      end

      while (offset <= HEADER_LAST_OFFSET) begin
        logic [23:0] header = payload[8*offset+:24];
        int channel = int'(header[4:0]);
        int length = int'(header[10:5]);
        int room;
        int count;

        if (channel == 31) break;
        if (channel > 17) begin
          error($sformatf("%s: segment channel %0d at offset %0d", name, channel, offset));
          break;
        end
        if (length > FLIT_PAYLOAD) begin
          error($sformatf("%s: segment length %0d at offset %0d", name, length, offset));
          break;
        end
        if (header[23:18] != 0) error($sformatf("%s: reserved segment bits set at offset %0d", name, offset));

        pieces++;
        segments++;
        if (channel < 16) begin
          stream_header_at[offset]++;
          if (offset == HEADER_LAST_OFFSET && length > 0) empty_first_piece++;
        end else if (offset + 4 < FLIT_PAYLOAD) begin
          logic [7:0] flags = payload_byte(payload, offset + 4);
          bit write = channel == 16 ? flags[0] : flags[2];
          tunnel_header_at[2 * (channel - 16) + int'(write)][offset]++;
          if (channel == 16 && record_requests && offset + 3 + length <= FLIT_PAYLOAD)
            request_log.push_back('{tag: payload_byte(payload, offset + 3), write: write,
                                    address: payload[8*(offset+5)+:32],
                                    data: write ? payload[8*(offset+9)+:32] : 32'h0,
                                    seq: flit_seq, cycle: flit_start});
        end
        if (channel < 16 && header[12]) eop[channel] = 1'b1;
        if (channel < 16) begin
          if (header[12] && length == 0) close_count[CLOSE_NULL_LAST]++;
          else if (header[12]) close_count[CLOSE_LAST]++;
          else if (length == FLIT_PAYLOAD) close_count[CLOSE_FULL]++;
          else close_count[CLOSE_HOLD]++;
        end
        if (channel < 16) sent_class[header[17] ? 16 + channel : channel]++;
        else sent_class[channel == 16 ? 32 : 33]++;

        offset += 3;
        room = FLIT_PAYLOAD - offset;
        count = length > room ? room : length;
        data_bytes += count;
        channel_bytes[channel] += count;
        if (channel < 16 && count > 0) begin
          // two stream pieces with data in one payload word
          if (last_data >= 0 && last_data / 8 == offset / 8) shared_words++;
          last_data = offset + count - 1;
        end
        offset += count;
        carry_segment = '{channel: channel, length: length, sop: header[11], eop: header[12], pool: header[17],
                          cycle: cycle};
        if (length > count) begin
          if (channel >= 16) error($sformatf("%s: tunnel segment straddles a flit", name));
          carry = length - count;
          carry_channel = channel;
        end else if (record_segments) begin
          segment_log.push_back(carry_segment);
        end
      end
    endfunction
  endclass

  bl_stream_model model;
  bl_flit_monitor monitor[NUM_DIES];

endpackage
