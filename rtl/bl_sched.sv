module bl_sched #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN,
  parameter int unsigned RX_SLOTS = bl_pkg::RX_SLOTS
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [NUM_CHANNELS-1:0] i_desc_valid,
  input bl_pkg::seg_desc_t [NUM_CHANNELS-1:0] i_desc_head,
  input logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_desc_word,
  output logic [NUM_CHANNELS-1:0] o_desc_pop,

  input  logic                                i_tun_req_valid,
  input  logic [   bl_pkg::SEG_LEN_WIDTH-1:0] i_tun_req_len,
  input  logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0] i_tun_req_data,
  output logic                                o_tun_req_pop,
  input  logic                                i_tun_req_credited,
  input  logic                                i_tun_rsp_valid,
  input  logic [   bl_pkg::SEG_LEN_WIDTH-1:0] i_tun_rsp_len,
  input  logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0] i_tun_rsp_data,
  output logic                                o_tun_rsp_pop,

  output logic                                                       o_grant_valid,
  input  logic                                                       i_grant_ready,
  input  logic                                                       i_grant_tunnel_ok,
  output bl_pkg::seg_hdr_t                                           o_grant_hdr,
  output logic             [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_grant_word,
  output logic                                                       o_grant_discard,
  output logic             [           bl_pkg::TUNNEL_SEG_WIDTH-1:0] o_grant_data,

  input bl_pkg::credit_vec_t i_peer_credit,
  input bl_pkg::limits_t     i_peer_limits,
  input logic                i_link_active,
  input logic                i_flush,

  input  logic                                                            i_rate_wr,
  input  logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                         i_rate_wr_channel,
  input  logic [          bl_pkg::RATE_WIDTH-1:0]                         i_rate_wr_value,
  input  logic [                             1:0]                         i_rate_wr_strb,
  output logic                                                            o_rate_wr_done,
  output logic                                                            o_rate_wr_ok,
  output logic [          bl_pkg::RATE_WIDTH-1:0]                         o_rate_old,
  output logic [      bl_pkg::RATE_SUM_WIDTH-1:0]                         o_rate_sum,

  output logic o_busy
);

  import bl_pkg::*;

  localparam int unsigned CHANNEL_WIDTH = $clog2(NUM_CHANNELS);
  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned HELD_BYTES = TUNNEL_REQ_LEN;
  localparam int unsigned HELD_WIDTH = HELD_BYTES * 8;
  localparam int unsigned SHARED_WIDTH = TUNNEL_RSP_LEN * 8;

  typedef struct packed {
    logic discard;
    logic [WORD_WIDTH-1:0] word;
    logic pool;
    logic [AXIS_USER_WIDTH-1:0] tuser;
    logic eop;
    logic sop;
    logic [SEG_LEN_WIDTH-1:0] length;
    logic [4:0] channel;
  } grant_entry_t;

  typedef enum logic [2:0] {
    PICK_NONE       = 3'd0,
    PICK_DISCARD    = 3'd1,
    PICK_TUNNEL_REQ = 3'd2,
    PICK_TUNNEL_RSP = 3'd3,
    PICK_DEFICIT    = 3'd4,
    PICK_SPARE      = 3'd5
  } pick_e;

  // rates and stage
  logic [NUM_CHANNELS-1:0] rated;
  logic write_wait;
  logic write_go;
  logic [CHANNEL_WIDTH-1:0] write_channel;
  logic [NUM_CHANNELS-1:0] stage_onehot;
  logic [RATE_WIDTH-1:0] stage_rate;
  logic stage_busy;
  logic step_due;
  logic [NUM_CHANNELS-1:0] reserved_ok;
  logic [NUM_CHANNELS-1:0] cap_ok;
  logic [NUM_CHANNELS-1:0] positive;
  logic pool_ok;
  logic tun_req_ok;
  logic tun_rsp_ok;

  // candidates
  logic [NUM_CHANNELS-1:0] head_sop;
  logic [NUM_CHANNELS-1:0] discard_r;
  logic [NUM_CHANNELS-1:0] discard_request;
  logic [NUM_CHANNELS-1:0] credit_ok;
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] deficit_eligible;
  logic any_discard;
  logic any_deficit;
  logic any_eligible;

  // round-robin pointers of the two classes
  logic [CHANNEL_WIDTH-1:0] deficit_last_r;
  logic [CHANNEL_WIDTH-1:0] spare_last_r;

  // pick
  logic [NUM_CHANNELS-1:0] pick_request;
  logic [CHANNEL_WIDTH-1:0] pick_last;
  logic [NUM_CHANNELS-1:0] pick_onehot;
  logic [CHANNEL_WIDTH-1:0] pick_index;
  logic can_pick;
  logic stream_inhibit;
  logic tunnel_held;
  logic tunnel_open;
  logic tun_req_go;
  logic tun_rsp_go;
  logic tun_req_spend;
  logic prefer_req_r;
  pick_e pick_choice;
  pick_e pick_kind;
  logic credited_pick;
  logic charged_pick;
  logic use_pool;
  logic [NUM_CHANNELS-1:0] chosen_onehot;
  logic [CHANNEL_WIDTH-1:0] chosen_index;
  seg_desc_t chosen_desc;
  logic [WORD_WIDTH-1:0] chosen_word;
  grant_entry_t pick_entry;

  // output stage
  grant_entry_t entry0_r;
  grant_entry_t entry1_r;
  grant_entry_t stored0_r;
  grant_entry_t stored1_r;
  grant_entry_t entry0_load;
  logic discard0_r;
  logic discard1_r;
  logic pool0_r;
  logic pool1_r;
  logic pick_any;
  logic from1;
  logic load0;
  logic load1;
  logic entry0_clk;
  logic entry1_clk;
  logic valid0_r;
  logic valid1_r;
  logic valid0_after;
  logic valid1_after;
  logic valid0_nxt;
  logic valid1_nxt;
  logic keep0;
  logic keep1;
  logic take;
  logic [HELD_WIDTH-1:0] tunnel_data_r;
  logic tunnel_data_clk;
  logic busy_r;

  bl_sched_rate #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rate (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_rate_wr        (i_rate_wr),
    .i_rate_wr_channel(i_rate_wr_channel),
    .i_rate_wr_value  (i_rate_wr_value),
    .i_rate_wr_strb   (i_rate_wr_strb),
    .o_rate_wr_done   (o_rate_wr_done),
    .o_rate_wr_ok     (o_rate_wr_ok),
    .o_rate_old       (o_rate_old),
    .o_rate_sum       (o_rate_sum),
    .o_rated          (rated),
    .o_write_wait     (write_wait),
    .o_write_channel  (write_channel),
    .i_write_go       (write_go),
    .i_read_onehot    (stage_onehot),
    .o_read_rate      (stage_rate)
  );

  bl_sched_stage #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .RX_SLOTS    (RX_SLOTS)
  ) u_stage (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (i_flush),
    .i_link_active  (i_link_active),
    .i_grant        (credited_pick),
    .i_grant_channel(chosen_index),
    .i_grant_onehot (chosen_onehot & {NUM_CHANNELS{credited_pick}}),
    .i_grant_pool   (use_pool),
    .i_grant_charged(charged_pick),
    .i_grant_length (chosen_desc.length),
    .i_desc_valid   (i_desc_valid),
    .i_write_wait   (write_wait),
    .i_write_channel(write_channel),
    .o_write_go     (write_go),
    .o_onehot       (stage_onehot),
    .o_busy         (stage_busy),
    .o_step_due     (step_due),
    .i_rate         (stage_rate),
    .i_rated        (rated),
    .i_peer_credit  (i_peer_credit),
    .i_peer_limits  (i_peer_limits),
    .o_reserved_ok  (reserved_ok),
    .o_cap_ok       (cap_ok),
    .o_positive     (positive)
  );

  bl_sched_pool #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .RX_SLOTS    (RX_SLOTS),
    .TUNNEL_EN   (TUNNEL_EN)
  ) u_pool (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (i_flush),
    .i_peer_credit (i_peer_credit),
    .i_peer_limits (i_peer_limits),
    .i_pool_pick   (use_pool),
    .i_tun_req_pick(tun_req_spend),
    .i_tun_rsp_pick(o_tun_rsp_pop),
    .o_pool_ok     (pool_ok),
    .o_tun_req_ok  (tun_req_ok),
    .o_tun_rsp_ok  (tun_rsp_ok)
  );

  // candidates
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      head_sop[c] = i_desc_head[c].sop;
    end
  end

  assign discard_request = i_desc_valid & discard_r & ~head_sop;
  assign credit_ok = reserved_ok | (cap_ok & {NUM_CHANNELS{pool_ok}});
  assign eligible = i_desc_valid & ~discard_r & credit_ok;
  assign deficit_eligible = eligible & rated & positive;
  assign any_discard = |discard_request;
  assign any_deficit = |deficit_eligible;
  assign any_eligible = |eligible;

  // one rotating picker, shared by discards and both classes, with discards
  // on the pointer of the uncharged class
  assign pick_request = any_discard ? discard_request : (any_deficit ? deficit_eligible : eligible);
  assign pick_last = (any_discard || !any_deficit) ? spare_last_r : deficit_last_r;

  bl_sched_rr_pick #(
    .WIDTH(NUM_CHANNELS)
  ) u_pick (
    .i_request(pick_request),
    .i_last   (pick_last),
    .o_grant  (pick_onehot),
    .o_index  (pick_index)
  );

  // tunnel segments, one held in the output stage at a time
  assign tunnel_held = (valid0_r && entry0_r.channel[4]) || (valid1_r && entry1_r.channel[4]);
  assign tunnel_open = TUNNEL_EN && i_grant_tunnel_ok && !tunnel_held;
  assign tun_req_go = tunnel_open && i_tun_req_valid && (tun_req_ok || i_tun_req_credited);
  assign tun_rsp_go = tunnel_open && i_tun_rsp_valid && tun_rsp_ok;

  // the stage must be free for a waiting rate write, refill or scan step
  assign can_pick = !valid1_r && !i_flush;
  assign stream_inhibit = stage_busy && (write_wait || step_due);

  always_comb begin
    pick_choice = PICK_NONE;
    if (can_pick) begin
      if (any_discard) begin
        pick_choice = PICK_DISCARD;
      end else if (tun_rsp_go && (!tun_req_go || !prefer_req_r)) begin
        pick_choice = PICK_TUNNEL_RSP;
      end else if (tun_req_go) begin
        pick_choice = PICK_TUNNEL_REQ;
      end else if (stream_inhibit) begin
        pick_choice = PICK_NONE;
      end else if (any_deficit) begin
        pick_choice = PICK_DEFICIT;
      end else if (any_eligible) begin
        pick_choice = PICK_SPARE;
      end
    end
  end

  // the link gate comes last to keep i_link_active off the picker path
  assign pick_kind = (pick_choice == PICK_DISCARD || i_link_active) ? pick_choice : PICK_NONE;

  assign charged_pick = pick_kind == PICK_DEFICIT;
  assign credited_pick = charged_pick || (pick_kind == PICK_SPARE);

  always_comb begin
    chosen_onehot = '0;
    chosen_index  = '0;
    if (credited_pick || pick_kind == PICK_DISCARD) begin
      chosen_onehot = pick_onehot;
      chosen_index  = pick_index;
    end
  end

  always_comb begin
    chosen_desc = '0;
    chosen_word = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (chosen_onehot[c]) begin
        chosen_desc = chosen_desc | i_desc_head[c];
        chosen_word = chosen_word | i_desc_word[c];
      end
    end
  end

  // reserved credit is spent first
  assign use_pool = credited_pick && |(chosen_onehot & ~reserved_ok);

  assign o_desc_pop = chosen_onehot;
  assign o_tun_req_pop = pick_kind == PICK_TUNNEL_REQ;
  assign o_tun_rsp_pop = pick_kind == PICK_TUNNEL_RSP;

  // a request dropped by the transmitter left its credit to the next one
  assign tun_req_spend = o_tun_req_pop && !i_tun_req_credited;

  always_comb begin
    pick_entry = '0;
    if (pick_kind == PICK_TUNNEL_REQ) begin
      pick_entry.channel = CH_TUNNEL_REQ;
      pick_entry.length = i_tun_req_len;
      pick_entry.sop = 1'b1;
      pick_entry.eop = 1'b1;
    end else if (pick_kind == PICK_TUNNEL_RSP) begin
      pick_entry.channel = CH_TUNNEL_RSP;
      pick_entry.length = i_tun_rsp_len;
      pick_entry.sop = 1'b1;
      pick_entry.eop = 1'b1;
    end else begin
      pick_entry.channel = 5'(chosen_index);
      pick_entry.length = chosen_desc.length;
      pick_entry.sop = chosen_desc.sop;
      pick_entry.eop = chosen_desc.eop;
      pick_entry.tuser = chosen_desc.tuser;
      pick_entry.pool = use_pool;
      pick_entry.word = chosen_word;
      pick_entry.discard = pick_kind == PICK_DISCARD;
    end
  end

  // pointer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      deficit_last_r <= '0;
      spare_last_r <= '0;
      prefer_req_r <= 1'b0;
    end else begin
      if (charged_pick) begin
        deficit_last_r <= chosen_index;
      end
      if (pick_kind == PICK_SPARE || pick_kind == PICK_DISCARD) begin
        spare_last_r <= chosen_index;
      end
      if (pick_kind == PICK_TUNNEL_REQ) begin
        prefer_req_r <= 1'b0;
      end
      if (pick_kind == PICK_TUNNEL_RSP) begin
        prefer_req_r <= 1'b1;
      end
    end
  end

  // after a flush every channel drops segments up to its next packet start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else if (i_flush) begin
      discard_r <= '1;
    end else begin
      discard_r <= discard_r & ~(i_desc_valid & head_sop)
          & ~(chosen_onehot & {NUM_CHANNELS{pick_kind == PICK_DISCARD && chosen_desc.eop}});
    end
  end

  // output stage of two entries, loaded through clock gates, in which a flush
  // changes only the discard and pool bits in place
  assign take = valid0_r && i_grant_ready;
  assign valid0_after = take ? valid1_r : valid0_r;
  assign valid1_after = take ? 1'b0 : valid1_r;
  assign pick_any = pick_kind != PICK_NONE;

  // entries left after a flush become discards, and tunnel entries are dropped
  assign keep0 = valid0_after && !(take ? entry1_r.channel[4] : entry0_r.channel[4]);
  assign keep1 = valid1_after && !entry1_r.channel[4];

  always_comb begin
    valid0_nxt = valid0_after;
    valid1_nxt = valid1_after;
    if (i_flush) begin
      valid0_nxt = keep0 || keep1;
      valid1_nxt = keep0 && keep1;
    end else if (pick_any) begin
      if (valid0_after) begin
        valid1_nxt = 1'b1;
      end else begin
        valid0_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid0_r <= 1'b0;
      valid1_r <= 1'b0;
    end else begin
      valid0_r <= valid0_nxt;
      valid1_r <= valid1_nxt;
    end
  end

  assign from1 = i_flush || (take && valid1_r);
  assign load0 = i_flush ? (take || !keep0) : ((take && valid1_r) || (pick_any && !valid0_after));
  assign load1 = !i_flush && pick_any && valid0_after;
  assign entry0_load = from1 ? entry1_r : pick_entry;

  bl_clock_gate u_entry0_gate (
    .i_clk    (i_clk),
    .i_en     (load0),
    .i_test_en(1'b0),
    .o_gclk   (entry0_clk)
  );

  bl_clock_gate u_entry1_gate (
    .i_clk    (i_clk),
    .i_en     (load1),
    .i_test_en(1'b0),
    .o_gclk   (entry1_clk)
  );

  always_ff @(posedge entry0_clk) begin
    stored0_r <= entry0_load;
  end

  always_ff @(posedge entry1_clk) begin
    stored1_r <= pick_entry;
  end

  always_ff @(posedge i_clk) begin
    if (i_flush) begin
      discard0_r <= 1'b1;
      discard1_r <= 1'b1;
      pool0_r <= 1'b0;
      pool1_r <= 1'b0;
    end else begin
      if (load0) begin
        discard0_r <= entry0_load.discard;
        pool0_r <= entry0_load.pool;
      end
      if (load1) begin
        discard1_r <= pick_entry.discard;
        pool1_r <= pick_entry.pool;
      end
    end
  end

  always_comb begin
    entry0_r = stored0_r;
    entry0_r.discard = discard0_r;
    entry0_r.pool = pool0_r;
    entry1_r = stored1_r;
    entry1_r.discard = discard1_r;
    entry1_r.pool = pool1_r;
  end

  // only the bytes a tunnel segment can hold are kept
  bl_clock_gate u_tunnel_data_gate (
    .i_clk    (i_clk),
    .i_en     (o_tun_req_pop || o_tun_rsp_pop),
    .i_test_en(1'b0),
    .o_gclk   (tunnel_data_clk)
  );

  // the transmitter writes only a segment's own length, so the bytes past the
  // longest response load from the request alone
  always_ff @(posedge tunnel_data_clk) begin
    tunnel_data_r[SHARED_WIDTH-1:0] <= o_tun_rsp_pop ? i_tun_rsp_data[SHARED_WIDTH-1:0]
        : i_tun_req_data[SHARED_WIDTH-1:0];
    tunnel_data_r[HELD_WIDTH-1:SHARED_WIDTH] <= i_tun_req_data[HELD_WIDTH-1:SHARED_WIDTH];
  end

  assign o_grant_valid = valid0_r;
  assign o_grant_word = entry0_r.word;
  assign o_grant_discard = entry0_r.discard;
  assign o_grant_data = TUNNEL_SEG_WIDTH'(tunnel_data_r);

  always_comb begin
    o_grant_hdr = '0;
    o_grant_hdr.channel = entry0_r.channel;
    o_grant_hdr.length = entry0_r.length;
    o_grant_hdr.sop = entry0_r.sop;
    o_grant_hdr.eop = entry0_r.eop;
    o_grant_hdr.tuser = entry0_r.tuser;
    o_grant_hdr.pool = entry0_r.pool;
  end

  // waiting work for low-power idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= (|i_desc_valid) || valid0_r || (TUNNEL_EN && (i_tun_req_valid || i_tun_rsp_valid));
    end
  end

  assign o_busy = busy_r;

  // the upper tunnel bytes are never part of a segment
  logic unused_data;
  assign unused_data = ^{i_tun_req_data[TUNNEL_SEG_WIDTH-1:HELD_WIDTH],
                         i_tun_rsp_data[TUNNEL_SEG_WIDTH-1:SHARED_WIDTH]};

  if (TUNNEL_RSP_LEN >= TUNNEL_REQ_LEN) begin : g_held_check
    $error("bl_sched: the tunnel data register assumes requests longer than responses");
  end

`ifndef SYNTHESIS
  // reference credit use at full wire width, kept apart from the stage
  localparam int unsigned CHECK_WIDTH = CREDIT_COUNT_WIDTH;

  logic [NUM_CHANNELS-1:0][CHECK_WIDTH-1:0] check_reserved_r;
  logic [NUM_CHANNELS-1:0][CHECK_WIDTH-1:0] check_pool_r;
  logic [CHECK_WIDTH-1:0] check_req_r;
  logic [CHECK_WIDTH-1:0] check_rsp_r;
  logic [NUM_CHANNELS-1:0][CHECK_WIDTH-1:0] check_used_reserved;
  logic [NUM_CHANNELS-1:0][CHECK_WIDTH-1:0] check_used_pool;
  logic [CHECK_WIDTH+$clog2(NUM_CHANNELS):0] check_pool_total;
  logic check_over;
  logic [CHECK_WIDTH-1:0] check_used_req;
  logic [CHECK_WIDTH-1:0] check_used_rsp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      check_reserved_r <= '0;
      check_pool_r <= '0;
      check_req_r <= '0;
      check_rsp_r <= '0;
    end else begin
      if (credited_pick && use_pool) begin
        check_pool_r[chosen_index] <= check_pool_r[chosen_index] + 1'b1;
      end
      if (credited_pick && !use_pool) begin
        check_reserved_r[chosen_index] <= check_reserved_r[chosen_index] + 1'b1;
      end
      check_req_r <= check_req_r + CHECK_WIDTH'(tun_req_spend);
      check_rsp_r <= check_rsp_r + CHECK_WIDTH'(o_tun_rsp_pop);
    end
  end

  always_comb begin
    check_pool_total = '0;
    check_over = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check_used_reserved[c] = check_reserved_r[c] - i_peer_credit[CC_RESERVED_BASE+c];
      check_used_pool[c] = check_pool_r[c] - i_peer_credit[CC_POOL_BASE+c];
      check_pool_total = check_pool_total + $bits(check_pool_total)'(check_used_pool[c]);
      check_over = check_over || (check_used_pool[c] > i_peer_limits.pool_cap)
          || (check_used_reserved[c] > CHECK_WIDTH'(i_peer_limits.reserve[c]));
    end
  end

  assign check_used_req = check_req_r - i_peer_credit[CC_TUNNEL_REQ];
  assign check_used_rsp = check_rsp_r - i_peer_credit[CC_TUNNEL_RSP];

  a_reserved_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    credited_pick && !use_pool |->
      check_used_reserved[chosen_index] < CHECK_WIDTH'(i_peer_limits.reserve[chosen_index]));
  a_pool_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    use_pool |-> check_used_pool[chosen_index] < i_peer_limits.pool_cap
      && check_pool_total < $bits(
    check_pool_total
  )'(i_peer_limits.pool));
  a_req_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tun_req_spend |-> check_used_req < CHECK_WIDTH'(i_peer_limits.tunnel_req_depth));
  a_rsp_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tun_rsp_pop |-> check_used_rsp < CHECK_WIDTH'(i_peer_limits.tunnel_rsp_depth));
  a_pool_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_active |-> check_pool_total <= $bits(
    check_pool_total
  )'(i_peer_limits.pool));
  a_class_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_active |-> !check_over);

  // pops and picks
  logic [NUM_CHANNELS+1:0] check_pops;
  assign check_pops = {o_desc_pop, o_tun_req_pop, o_tun_rsp_pop};

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_desc_pop & ~i_desc_valid) == '0);
  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_pops));
  a_req_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tun_req_pop |-> i_tun_req_valid && TUNNEL_EN && i_tun_req_len <= SEG_LEN_WIDTH'(HELD_BYTES));
  a_rsp_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tun_rsp_pop |-> i_tun_rsp_valid && TUNNEL_EN && i_tun_rsp_len <= SEG_LEN_WIDTH'(TUNNEL_RSP_LEN));
  a_link_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick_kind != PICK_NONE && pick_kind != PICK_DISCARD) |-> i_link_active);
  a_discard_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_kind == PICK_DISCARD |-> !chosen_desc.sop);
  a_charged_rated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) charged_pick |-> rated[chosen_index]);
  a_spare_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_kind == PICK_SPARE |-> (deficit_eligible == '0));

  // output stage
  logic check_hold_r;
  grant_entry_t check_entry_r;
  logic [TUNNEL_SEG_WIDTH-1:0] check_data_r;

  always_ff @(posedge i_clk) begin
    check_hold_r  <= i_rst_n && o_grant_valid && !i_grant_ready && !i_flush;
    check_entry_r <= entry0_r;
    check_data_r  <= o_grant_data;
  end

  a_grant_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_hold_r |-> o_grant_valid && entry0_r == check_entry_r
      && (!entry0_r.channel[4] || o_grant_data == check_data_r));
  a_pick_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_kind != PICK_NONE) |-> !valid1_r);
  a_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid1_r |-> valid0_r);
  a_one_tunnel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(valid0_r && valid1_r && entry0_r.channel[4] && entry1_r.channel[4]));
`endif

endmodule
