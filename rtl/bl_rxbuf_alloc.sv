module bl_rxbuf_alloc #(
    parameter  int unsigned NUM_PORTS  = bl_pkg::NUM_CHANNELS,
    parameter  int unsigned RX_SLOTS   = bl_pkg::RX_SLOTS,
    localparam int unsigned NUM_BANKS  = bl_pkg::RXBUF_DATA_BANKS,
    localparam int unsigned NUM_LANES  = bl_pkg::EGRESS_LANES,
    localparam int unsigned SLOT_WIDTH = $clog2(RX_SLOTS),
    localparam int unsigned WORD_WIDTH = $clog2(NUM_BANKS),
    localparam int unsigned WORD_BYTES = bl_pkg::AXIS_KEEP_WIDTH,
    localparam int unsigned MAX_ENDS   = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic [NUM_PORTS-1:0]                 i_req,
    input  logic [NUM_PORTS-1:0][WORD_WIDTH-1:0] i_word,
    input  logic [NUM_PORTS-1:0]                 i_two,
    input  logic [NUM_PORTS-1:0]                 i_end,
    input  logic [NUM_PORTS-1:0][SLOT_WIDTH-1:0] i_slot,
    input  logic [NUM_PORTS-1:0][           2:0] i_shift,
    input  logic [          1:0]                 i_end_room,
    input  logic [NUM_PORTS-1:0]                 i_keep,
    input  logic [NUM_PORTS-1:0]                 i_turn,
    output logic [NUM_PORTS-1:0]                 o_grant,
    output logic [NUM_PORTS-1:0]                 o_held_grant,
    output logic [NUM_PORTS-1:0]                 o_waiting,
    output logic [NUM_PORTS-1:0]                 o_kept,

    input logic [ NUM_PORTS-1:0] i_early,
    input logic [WORD_WIDTH-1:0] i_early_word,
    input logic                  i_early_two,
    input logic                  i_early_end,
    input logic [SLOT_WIDTH-1:0] i_early_slot,
    input logic [           2:0] i_early_shift,

    output logic [NUM_BANKS-1:0]                 o_bank_rd_en,
    output logic [NUM_BANKS-1:0][SLOT_WIDTH-1:0] o_bank_rd_addr,

    output logic [NUM_LANES-1:0][ NUM_PORTS-1:0] o_lane_port,
    output logic [NUM_LANES-1:0]                 o_lane_active,
    output logic [NUM_LANES-1:0][ NUM_BANKS-1:0] o_lane_second_bank,
    output logic [NUM_LANES-1:0][WORD_BYTES-1:0] o_lane_from_fresh,
    output logic [NUM_LANES-1:0][WORD_BYTES-1:0] o_lane_from_carry,
    output logic [NUM_LANES-1:0][WORD_BYTES-1:0] o_lane_from_second,
    output logic [NUM_LANES-1:0][           5:0] o_lane_stage,
    output logic [NUM_BANKS-1:0]                 o_fresh_bank,

    output logic [MAX_ENDS-1:0]                 o_end_valid,
    output logic [MAX_ENDS-1:0][ NUM_PORTS-1:0] o_end_port,
    output logic [MAX_ENDS-1:0][SLOT_WIDTH-1:0] o_end_slot
);

  import bl_pkg::*;

  localparam int unsigned PORT_WIDTH = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned LANE_COUNT_WIDTH = $clog2(NUM_LANES + 1);
  localparam int unsigned STARVE_CYCLES = 2;
  localparam int unsigned STARVE_WIDTH = $clog2(STARVE_CYCLES + 1);
  localparam logic [WORD_WIDTH-1:0] LAST_WORD = WORD_WIDTH'(NUM_BANKS - 1);

  // request of one port as seen by a lane
  typedef struct packed {
    logic valid;
    logic [WORD_WIDTH-1:0] word;
    logic two;
    logic is_end;
    logic [SLOT_WIDTH-1:0] slot;
    logic [2:0] shift;
  } request_t;

  logic     [PORT_WIDTH-1:0]                 port_rot_r;
  logic     [ NUM_LANES-1:0]                 lane_rot_r;

  // bindings
  logic     [ NUM_LANES-1:0]                 bound_r;
  logic     [ NUM_LANES-1:0][ NUM_PORTS-1:0] bound_port_r;
  logic     [ NUM_LANES-1:0]                 bound_nxt;
  logic     [ NUM_LANES-1:0][ NUM_PORTS-1:0] bound_port_nxt;
  logic     [ NUM_LANES-1:0][SLOT_WIDTH-1:0] bound_slot_r;
  logic     [ NUM_LANES-1:0][           2:0] bound_shift_r;
  logic     [ NUM_PORTS-1:0]                 bound_ports;
  logic     [ NUM_LANES-1:0]                 kept_r;
  logic     [ NUM_LANES-1:0]                 kept_nxt;
  logic     [ NUM_LANES-1:0]                 kept_alive;
  logic     [ NUM_PORTS-1:0]                 kept_ports;
  logic     [ NUM_LANES-1:0]                 early_lane;
  logic                                      early_kept;
  logic                                      turn_wait;
  logic                                      turn_starved;
  logic                                      kept_release;
  logic     [ STARVE_WIDTH-1:0]              starve_r;
  logic     [LANE_COUNT_WIDTH-1:0]           free_count;
  logic                                      second_room;
  request_t [ NUM_LANES-1:0]                 held;
  logic     [ NUM_LANES-1:0][ NUM_BANKS-1:0] held_needs;
  logic     [ NUM_LANES-1:0]                 held_prime;
  logic     [ NUM_LANES-1:0][ NUM_PORTS-1:0] held_beat_port;
  logic     [ NUM_LANES-1:0]                 held_grant;
  logic     [ NUM_LANES-1:0]                 held_beat;
  logic     [ NUM_LANES-1:0]                 lane_free;
  logic     [ NUM_BANKS-1:0]                 held_used;
  logic     [           1:0]                 held_ends;
  logic                                      end_free;
  logic     [ NUM_PORTS-1:0]                 wanting;
  logic     [ NUM_PORTS-1:0]                 lane_open;
  logic     [ NUM_PORTS-1:0]                 direct;
  logic     [ NUM_PORTS-1:0]                 primable;
  logic                                      early_direct;
  logic                                      early_primable;
  request_t                                  early;

  // first new binding: a beat, or a prime when the beat does not fit
  logic     [ NUM_PORTS-1:0]                 new_pick;
  request_t                                  fresh;
  logic                                      fresh_direct;
  logic     [ NUM_BANKS-1:0]                 fresh_needs;
  logic     [ NUM_LANES-1:0]                 fresh_lane;
  logic                                      fresh_grant;

  // second new binding, always a prime
  logic     [ NUM_PORTS-1:0]                 second_pick;
  request_t                                  second;
  logic     [ NUM_BANKS-1:0]                 second_needs;
  logic     [ NUM_LANES-1:0]                 second_lane;
  logic                                      second_grant;

  // lanes in this cycle
  logic     [ NUM_LANES-1:0]                 lane_grant;
  logic     [ NUM_LANES-1:0]                 lane_beat;
  logic     [ NUM_LANES-1:0]                 lane_prime;
  logic     [ NUM_LANES-1:0][ NUM_PORTS-1:0] lane_port;
  request_t [ NUM_LANES-1:0]                 lane_request;
  logic     [ NUM_LANES-1:0][ NUM_BANKS-1:0] lane_needs;
  logic     [ NUM_LANES-1:0]                 lane_end;

  function automatic logic [NUM_PORTS-1:0] first_one(input logic [NUM_PORTS-1:0] vector);
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      first_one[p] = vector[p] && !seen;
      seen = seen || vector[p];
    end
  endfunction

  function automatic logic [NUM_PORTS-1:0] last_one(input logic [NUM_PORTS-1:0] vector);
    logic seen;
    seen = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      last_one[p] = vector[p] && !seen;
      seen = seen || vector[p];
    end
  endfunction

  function automatic logic [NUM_LANES-1:0] lowest_lane(input logic [NUM_LANES-1:0] vector);
    logic seen;
    seen = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lowest_lane[l] = vector[l] && !seen;
      seen = seen || vector[l];
    end
  endfunction

  // the slot and shift of a bound port are taken from the lane's own copy
  function automatic request_t request_of(input logic [NUM_PORTS-1:0] port, input logic full);
    request_t request;
    request = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port[p]) begin
        request.valid  = request.valid | i_req[p];
        request.word   = request.word | i_word[p];
        request.two    = request.two | i_two[p];
        request.is_end = request.is_end | i_end[p];
        if (full) begin
          request.slot  = request.slot | i_slot[p];
          request.shift = request.shift | i_shift[p];
        end
      end
    end
    return request;
  endfunction

  function automatic logic [NUM_BANKS-1:0] bank_of(input logic [WORD_WIDTH-1:0] word);
    logic [NUM_BANKS-1:0] bank;
    bank = '0;
    bank[word] = 1'b1;
    return bank;
  endfunction

  function automatic logic [NUM_BANKS-1:0] second_of(input logic [WORD_WIDTH-1:0] word,
                                                     input logic two);
    return two ? bank_of((word == LAST_WORD) ? '0 : word + 1'b1) : '0;
  endfunction

  // banks of a beat read without a kept word
  function automatic logic [NUM_BANKS-1:0] fresh_needs_of(input logic [WORD_WIDTH-1:0] word,
                                                          input logic two);
    return bank_of(word) | second_of(word, two);
  endfunction

  // bank of a prime, none when the shift is zero
  function automatic logic [NUM_BANKS-1:0] prime_needs_of(input logic [WORD_WIDTH-1:0] word,
                                                          input logic [2:0] shift);
    return (shift != '0) ? bank_of(word) : '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rot_r <= '0;
    end else begin
      port_rot_r <= (32'(port_rot_r) == NUM_PORTS - 1) ? '0 : port_rot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_rot_r <= NUM_LANES'(1);
    end else begin
      lane_rot_r <= {lane_rot_r[NUM_LANES-2:0], lane_rot_r[NUM_LANES-1]};
    end
  end

  // A bound lane serves its port for the rest of a segment and keeps the
  // second word of each beat, which is the first word of the next beat. A
  // continuing beat then reads one bank: its second word, or its only word
  // when the shift is zero. A lane kept across a segment end takes the slot
  // and shift of the segment its port loads, and its first request reads the
  // first word alone, as a beat when the shift is zero and as a prime
  // otherwise.
  always_comb begin
    bound_ports = '0;
    kept_ports = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      held[l] = request_of(bound_port_r[l], 1'b0);
      held[l].valid = held[l].valid && bound_r[l] && !i_flush;
      held[l].slot = bound_slot_r[l];
      held[l].shift = bound_shift_r[l];
      held_needs[l] = (kept_r[l] || held[l].shift == '0) ? bank_of(held[l].word) :
          second_of(held[l].word, held[l].two);
      held_prime[l] = kept_r[l] && held[l].shift != '0;
      held_beat_port[l] = held_prime[l] ? '0 : bound_port_r[l];
      kept_alive[l] = bound_r[l] && kept_r[l] && !i_flush &&
          (bound_port_r[l] & (i_req | i_early | i_keep)) != '0;
      early_lane[l] = kept_r[l] && bound_r[l] && (bound_port_r[l] & i_early) != '0;
      lane_free[l] = !held[l].valid && !kept_alive[l];
      kept_ports = kept_ports | ((bound_r[l] && kept_r[l]) ? bound_port_r[l] : '0);
      bound_ports = bound_ports | (bound_r[l] ? bound_port_r[l] : '0);
    end
    early_kept = early_lane != '0;
  end

  // Bound lanes go first, from a first lane that rotates every cycle. Two
  // bound ports collide only while they are at the same word, and the one that
  // wins moves on. Granted beats end at most i_end_room segments, which the
  // release queue can take. Each start lane has its own copy of the search, so
  // the rotation is a select from a flop.
  always_comb begin
    logic [NUM_LANES-1:0][NUM_LANES-1:0] grant_from;
    logic [NUM_LANES-1:0][NUM_BANKS-1:0] used_from;
    logic [NUM_LANES-1:0][1:0] ends_from;
    for (int r = 0; r < NUM_LANES; r++) begin
      grant_from[r] = '0;
      used_from[r]  = '0;
      ends_from[r]  = '0;
      for (int i = 0; i < NUM_LANES; i++) begin
        int l;
        l = (r + i) % NUM_LANES;
        if (held[l].valid && (held_needs[l] & used_from[r]) == '0 &&
            !(held[l].is_end && ends_from[r] >= i_end_room)) begin
          grant_from[r][l] = 1'b1;
          used_from[r] = used_from[r] | held_needs[l];
          ends_from[r] = ends_from[r] + 2'(held[l].is_end);
        end
      end
    end
    held_used  = '0;
    held_ends  = '0;
    held_grant = '0;
    for (int r = 0; r < NUM_LANES; r++) begin
      if (lane_rot_r[r]) begin
        held_used  = held_used | used_from[r];
        held_ends  = held_ends | ends_from[r];
        held_grant = held_grant | grant_from[r];
      end
    end
    held_beat = held_grant & ~held_prime;
    end_free  = held_ends < i_end_room;
  end

  // A waiting port fits when its first beat finds its banks free (direct), or
  // when the lane can at least be primed: the first word is read into the kept
  // word and the beat follows as a continuing beat of one bank. Lanes that
  // stream in step hold every other bank, so a wait for two adjacent free
  // banks can last a whole segment, while a prime costs at most the cycle it
  // takes. A prime of a beat with shift zero reads nothing.
  // The first beat of a segment that loads in this cycle is requested from the
  // load bus, so a port streams across segments without a gap. At most one
  // port loads per cycle.
  always_comb begin
    early.valid = 1'b1;
    early.word = i_early_word;
    early.two = i_early_two;
    early.is_end = i_early_end;
    early.slot = i_early_slot;
    early.shift = i_early_shift;
    early_direct = (fresh_needs_of(i_early_word, i_early_two) & held_used) == '0 &&
        !(i_early_end && !end_free);
    early_primable = (prime_needs_of(i_early_word, i_early_shift) & held_used) == '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      direct[p] = (fresh_needs_of(i_word[p], i_two[p]) & held_used) == '0 &&
          !(i_end[p] && !end_free);
      primable[p] = (prime_needs_of(i_word[p], i_shift[p]) & held_used) == '0;
      if (i_early[p]) begin
        direct[p]   = early_direct;
        primable[p] = early_primable;
      end
    end
    wanting = ((i_req & ~bound_ports) | i_early) & {NUM_PORTS{!i_flush}};
  end

  // While the port at the turn waits for a lane, one free lane is left for
  // it. After STARVE_CYCLES cycles with no free lane, ending lanes are not
  // kept and, once no lane streams, kept lanes are given up. The delay is
  // there because beside 15 busy ports the turn is short of a lane at about
  // a third of the segment ends of a streaming port, and taking the lane at
  // once costs that port more than a third of its rate.
  always_comb begin
    free_count = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      free_count = free_count + LANE_COUNT_WIDTH'(lane_free[l]);
    end
    turn_wait = (i_turn & wanting & ~kept_ports) != '0;
    lane_open = i_early & {NUM_PORTS{early_kept}};
    if (free_count > (turn_wait ? LANE_COUNT_WIDTH'(1) : '0)) begin
      lane_open = '1;
    end else if (free_count != '0) begin
      lane_open = lane_open | i_turn;
    end
    second_room = !turn_wait || free_count > LANE_COUNT_WIDTH'(2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !turn_wait || lane_free != '0) begin
      starve_r <= '0;
    end else if (!turn_starved) begin
      starve_r <= starve_r + 1'b1;
    end
  end

  assign turn_starved = turn_wait && lane_free == '0 && starve_r == STARVE_WIDTH'(STARVE_CYCLES);
  assign kept_release = turn_starved && (bound_r & ~kept_r) == '0;

  // The port at the turn goes first when it fits. Next comes a port whose
  // next segment loads in this cycle, because it has just given up its lane
  // and would otherwise queue behind every other port at each segment. The
  // first binding then goes to the next waiting port with a priority that
  // rotates every cycle. Rotating from the last winner instead lets later
  // segments pass one that arrived first and lengthens the worst latency. The
  // second binding goes to a loading port that the turn displaced, or else to
  // the last waiting port in the same order.
  always_comb begin
    logic [NUM_PORTS-1:0] waiting;
    logic [NUM_PORTS-1:0] upper;
    logic [NUM_PORTS-1:0] lower;
    logic                 early_second;
    waiting = wanting & lane_open & (direct | primable);
    for (int p = 0; p < NUM_PORTS; p++) begin
      upper[p] = waiting[p] && 32'(port_rot_r) <= p;
    end
    new_pick = (upper != '0) ? first_one(upper) : first_one(waiting);
    if ((waiting & i_early) != '0) begin
      new_pick = i_early;
    end
    if ((waiting & i_turn) != '0) begin
      new_pick = i_turn;
    end
    fresh = ((new_pick & i_early) != '0) ? early : request_of(new_pick, 1'b1);
    fresh_direct = (new_pick & direct) != '0;
    fresh_needs = fresh_direct ? fresh_needs_of(fresh.word, fresh.two) :
        prime_needs_of(fresh.word, fresh.shift);
    fresh_lane = ((new_pick & i_early) != '0 && early_kept) ? early_lane : lowest_lane(lane_free);
    fresh_grant = new_pick != '0;

    waiting = wanting & primable & ~i_early;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lower[p] = waiting[p] && 32'(port_rot_r) > p;
    end
    early_second = (wanting & primable & i_early & ~new_pick) != '0;
    second_pick  = (lower != '0) ? last_one(lower) : last_one(waiting);
    if (early_second) begin
      second_pick = i_early;
    end
    second = early_second ? early : request_of(second_pick, 1'b1);
    second_needs = prime_needs_of(second.word, second.shift);
    second_lane = (early_second && early_kept) ? early_lane : lowest_lane(lane_free & ~fresh_lane);
    second_grant = fresh_grant && (second_pick & ~new_pick) != '0 && second_lane != '0 &&
        (second_needs & fresh_needs) == '0 && ((early_second && early_kept) || second_room);
  end

  assign o_kept = kept_ports;

  // The held grants alone go to the segment fetch, so only the bound lanes
  // are in front of the metadata read address.
  always_comb begin
    o_grant = '0;
    o_held_grant = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_beat[l] = held_beat[l] || (fresh_grant && fresh_lane[l] && fresh_direct);
      lane_prime[l] = (held_grant[l] && held_prime[l]) ||
          (fresh_grant && fresh_lane[l] && !fresh_direct) || (second_grant && second_lane[l]);
      lane_grant[l] = lane_beat[l] || lane_prime[l];
      lane_port[l] = '0;
      if (held_grant[l]) begin
        lane_port[l] = held_beat_port[l];
      end else if (lane_beat[l]) begin
        lane_port[l] = new_pick;
      end
      if (held_grant[l]) begin
        lane_request[l] = held[l];
        lane_needs[l]   = held_needs[l];
      end else if (second_grant && second_lane[l]) begin
        lane_request[l] = second;
        lane_needs[l]   = second_needs;
      end else begin
        lane_request[l] = fresh;
        lane_needs[l]   = fresh_needs;
      end
      lane_end[l] = lane_beat[l] && lane_request[l].is_end;
      o_grant = o_grant | (held_grant[l] ? held_beat_port[l] : '0);
      o_held_grant = o_held_grant | (held_grant[l] ? held_beat_port[l] : '0);
    end
    o_grant = o_grant | (new_pick & direct);
  end

  // binding state
  always_comb begin
    o_waiting = wanting;
    if (fresh_grant) begin
      o_waiting = o_waiting & ~new_pick;
    end
    if (second_grant) begin
      o_waiting = o_waiting & ~second_pick;
    end
  end

  // A lane that ends a segment of a port with more to read is kept, unless
  // the turn is short of a lane.
  always_comb begin
    logic held_keep;
    logic fresh_keep;
    fresh_keep = (new_pick & i_keep) != '0 && !turn_starved;
    for (int l = 0; l < NUM_LANES; l++) begin
      held_keep = (bound_port_r[l] & i_keep) != '0 && !turn_starved;
      bound_port_nxt[l] = bound_port_r[l];
      if (held_grant[l]) begin
        kept_nxt[l]  = held_beat[l] && held[l].is_end;
        bound_nxt[l] = !kept_nxt[l] || held_keep;
      end else begin
        kept_nxt[l]  = kept_r[l];
        bound_nxt[l] = kept_r[l] ? kept_alive[l] && !kept_release : held[l].valid;
      end
      if (fresh_grant && fresh_lane[l]) begin
        kept_nxt[l] = fresh_direct && fresh.is_end;
        bound_nxt[l] = !kept_nxt[l] || fresh_keep;
        bound_port_nxt[l] = new_pick;
      end
      if (second_grant && second_lane[l]) begin
        kept_nxt[l] = 1'b0;
        bound_nxt[l] = 1'b1;
        bound_port_nxt[l] = second_pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bound_port_r <= bound_port_nxt;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_grant[l] && !held_grant[l]) begin
        bound_slot_r[l]  <= lane_request[l].slot;
        bound_shift_r[l] <= lane_request[l].shift;
      end else if (early_lane[l]) begin
        bound_slot_r[l]  <= early.slot;
        bound_shift_r[l] <= early.shift;
      end
    end
    if (!i_rst_n || i_flush) begin
      bound_r <= '0;
      kept_r  <= '0;
    end else begin
      bound_r <= bound_nxt;
      kept_r  <= kept_nxt & bound_nxt;
    end
  end

  // bank reads, taken from the requests rather than the lanes, so the choice
  // of a free lane is not in their path
  always_comb begin
    o_bank_rd_en   = '0;
    o_bank_rd_addr = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (held_grant[l] && held_needs[l][b]) begin
          o_bank_rd_en[b]   = 1'b1;
          o_bank_rd_addr[b] = o_bank_rd_addr[b] | held[l].slot;
        end
      end
      if (fresh_grant && fresh_needs[b]) begin
        o_bank_rd_en[b]   = 1'b1;
        o_bank_rd_addr[b] = o_bank_rd_addr[b] | fresh.slot;
      end
      if (second_grant && second_needs[b]) begin
        o_bank_rd_en[b]   = 1'b1;
        o_bank_rd_addr[b] = o_bank_rd_addr[b] | second.slot;
      end
    end
  end

  // segment ends, bound lanes first and then the new binding, taken from
  // the requests so that the choice of a free lane is not in their path
  always_comb begin
    logic [1:0] count;
    o_end_valid = '0;
    o_end_port = '0;
    o_end_slot = '0;
    count = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (held_beat[l] && held[l].is_end) begin
        for (int e = 0; e < MAX_ENDS; e++) begin
          if (count == 2'(e)) begin
            o_end_valid[e] = 1'b1;
            o_end_port[e]  = bound_port_r[l];
            o_end_slot[e]  = held[l].slot;
          end
        end
        count = count + 1'b1;
      end
    end
    if (fresh_grant && fresh_direct && fresh.is_end) begin
      for (int e = 0; e < MAX_ENDS; e++) begin
        if (count == 2'(e)) begin
          o_end_valid[e] = 1'b1;
          o_end_port[e]  = new_pick;
          o_end_slot[e]  = fresh.slot;
        end
      end
    end
  end

  // Lane selects for the read data, decoded here so the lanes get them from
  // flops. A beat with shift zero is its first word alone, read through the
  // second-word path, and so is the word of a prime. Only the first new
  // binding can read a first word for a beat, so the lanes share one
  // first-word path.
  always_ff @(posedge i_clk) begin
    o_fresh_bank <= (fresh_direct && fresh.shift != '0) ? bank_of(fresh.word) : '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [2:0] shift;
      logic fresh_lane_beat;
      shift = lane_request[l].shift;
      fresh_lane_beat = !held_grant[l];
      if (lane_beat[l] && fresh_lane_beat && shift != '0) begin
        o_lane_second_bank[l] <= second_of(lane_request[l].word, lane_request[l].two);
      end else begin
        o_lane_second_bank[l] <= lane_needs[l];
      end
      for (int k = 0; k < WORD_BYTES; k++) begin
        o_lane_from_fresh[l][k]  <= fresh_lane_beat && shift != '0 && 3'(k) >= shift;
        o_lane_from_carry[l][k]  <= !fresh_lane_beat && shift != '0 && 3'(k) >= shift;
        o_lane_from_second[l][k] <= shift == '0 || 3'(k) < shift;
      end
      o_lane_stage[l] <= {shift[2], !shift[2], shift[1], !shift[1], shift[0], !shift[0]};
    end
    if (!i_rst_n) begin
      o_lane_port   <= '0;
      o_lane_active <= '0;
    end else begin
      o_lane_port   <= lane_port;
      o_lane_active <= lane_grant;
    end
  end

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~(i_req | i_early)) == '0);

  a_early_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_early
  ) && (i_early & i_req) == '0);

  a_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(lane_end) <= 32'(i_end_room));

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      new_pick
  ) && $onehot0(
      second_pick
  ));

  a_two_bindings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    second_grant |-> fresh_grant && (second_pick & new_pick) == '0 && (second_lane & fresh_lane) == '0);

  a_kept_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (kept_r & ~bound_r) == '0);

  // a loading port with a kept lane is bound on that lane and no other
  a_kept_lane_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    early_kept && fresh_grant && (new_pick & i_early) != '0 |-> fresh_lane == early_lane);

  a_kept_lane_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    early_kept && second_grant && (second_pick & i_early) != '0 |-> second_lane == early_lane);

  // a port other than the turn never takes the last free lane while the turn waits
  a_turn_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_wait && free_count == LANE_COUNT_WIDTH'(1) && fresh_grant && (new_pick & i_turn) == '0
    |-> fresh_lane == early_lane);

  a_held_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_held_grant & ~o_grant) == '0);

  // a port is bound to at most one lane
  a_bound_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      bound_ports
  ) == $countones(
      bound_r
  ));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    logic [NUM_LANES-1:0] readers;
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_reader
      assign readers[l] = lane_grant[l] && lane_needs[l][b];
    end

    a_bank_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(readers))
    else $error("bl_rxbuf_alloc: bank %0d given to two lanes", b);
  end
`endif

endmodule
