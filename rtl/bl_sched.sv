module bl_sched #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                     i_desc_valid,
  input  bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                        i_desc_head,
  input  logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_desc_word,
  output logic [NUM_CHANNELS-1:0]                                     o_desc_pop,

  input  logic                                                        i_tun_req_valid,
  input  logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            i_tun_req_len,
  input  logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         i_tun_req_data,
  output logic                                                        o_tun_req_pop,
  input  logic                                                        i_tun_rsp_valid,
  input  logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            i_tun_rsp_len,
  input  logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         i_tun_rsp_data,
  output logic                                                        o_tun_rsp_pop,

  output logic                                                        o_grant_valid,
  input  logic                                                        i_grant_ready,
  input  logic                                                        i_grant_tunnel_ok,
  output bl_pkg::seg_hdr_t                                            o_grant_hdr,
  output logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]              o_grant_word,
  output logic                                                        o_grant_discard,
  output logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         o_grant_data,

  input  bl_pkg::credit_vec_t                                         i_peer_credit,
  input  bl_pkg::limits_t                                             i_peer_limits,
  input  logic                                                        i_link_active,
  input  logic                                                        i_flush,

  input  logic                                                        i_rate_wr,
  input  logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                     i_rate_wr_channel,
  input  logic [bl_pkg::RATE_WIDTH-1:0]                               i_rate_wr_value,
  output logic                                                        o_rate_wr_done,
  output logic                                                        o_rate_wr_ok,
  output logic [NUM_CHANNELS-1:0][bl_pkg::RATE_WIDTH-1:0]             o_rate,
  output logic [bl_pkg::RATE_SUM_WIDTH-1:0]                           o_rate_sum,

  output logic                                                        o_busy
);

  import bl_pkg::*;

  localparam int unsigned CHANNEL_WIDTH = $clog2(NUM_CHANNELS);
  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned COUNT_WIDTH = CREDIT_COUNT_WIDTH;
  localparam int unsigned SHIFT_MAX = 6;
  localparam int unsigned SHIFT_WIDTH = 3;
  localparam int unsigned QUANTUM_WIDTH = RATE_WIDTH + SHIFT_MAX;
  localparam int unsigned DEFICIT_WIDTH = QUANTUM_WIDTH + 1;
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned NUM_GROUPS = (NUM_CHANNELS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_SUM_WIDTH = COUNT_WIDTH + $clog2(GROUP_SIZE);
  localparam int unsigned POOL_SUM_WIDTH = GROUP_SUM_WIDTH + $clog2(NUM_GROUPS);
  localparam int unsigned POOL_NEED_WIDTH = POOL_SUM_WIDTH + 2;
  localparam int unsigned WRITE_SUM_WIDTH = RATE_SUM_WIDTH + 1;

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
    PICK_CONTINUE   = 3'd4,
    PICK_VISIT      = 3'd5,
    PICK_ZERO       = 3'd6
  } pick_e;

  // smallest shift that lifts the smallest nonzero rate to at least 64 bytes
  function automatic logic [SHIFT_WIDTH-1:0] quantum_shift(input logic [RATE_WIDTH-1:0] rate);
    if (rate >= RATE_WIDTH'(64)) begin
      return SHIFT_WIDTH'(0);
    end else if (rate >= RATE_WIDTH'(32)) begin
      return SHIFT_WIDTH'(1);
    end else if (rate >= RATE_WIDTH'(16)) begin
      return SHIFT_WIDTH'(2);
    end else if (rate >= RATE_WIDTH'(8)) begin
      return SHIFT_WIDTH'(3);
    end else if (rate >= RATE_WIDTH'(4)) begin
      return SHIFT_WIDTH'(4);
    end else if (rate >= RATE_WIDTH'(2)) begin
      return SHIFT_WIDTH'(5);
    end
    return SHIFT_WIDTH'(SHIFT_MAX);
  endfunction

  // rate registers
  logic [NUM_CHANNELS-1:0][RATE_WIDTH-1:0] rate_r;
  logic [NUM_CHANNELS-1:0] rated_r;
  logic [RATE_SUM_WIDTH-1:0] rate_sum_r;
  logic write_pending_r;
  logic write_in_range_r;
  logic [CHANNEL_WIDTH-1:0] write_channel_r;
  logic [RATE_WIDTH-1:0] write_value_r;
  logic [RATE_WIDTH-1:0] write_old_r;
  logic [WRITE_SUM_WIDTH-1:0] write_sum;
  logic write_ok;
  logic write_done_r;
  logic write_ok_r;

  // quantum scale
  logic [CHANNEL_WIDTH-1:0] scan_index_r;
  logic [RATE_WIDTH-1:0] scan_min_r;
  logic [CHANNEL_WIDTH-1:0] read_index;
  logic [RATE_WIDTH-1:0] read_rate;
  logic [RATE_WIDTH-1:0] scan_min_nxt;
  logic [SHIFT_WIDTH-1:0] shift_r;

  // credit counts and flags
  logic [NUM_CHANNELS-1:0][COUNT_WIDTH-1:0] sent_reserved_r;
  logic [NUM_CHANNELS-1:0][COUNT_WIDTH-1:0] sent_pool_r;
  logic [COUNT_WIDTH-1:0] sent_tun_req_r;
  logic [COUNT_WIDTH-1:0] sent_tun_rsp_r;
  logic [NUM_CHANNELS-1:0][COUNT_WIDTH-1:0] used_reserved;
  logic [NUM_CHANNELS-1:0][COUNT_WIDTH-1:0] used_pool;
  logic [COUNT_WIDTH-1:0] used_tun_req;
  logic [COUNT_WIDTH-1:0] used_tun_rsp;
  logic [NUM_CHANNELS-1:0][RESERVE_WIDTH-1:0] reserve_less_one;
  logic [COUNT_WIDTH-1:0] cap_less_one;
  logic [NUM_CHANNELS-1:0] reserved_ge1_r;
  logic [NUM_CHANNELS-1:0] reserved_ge2_r;
  logic [NUM_CHANNELS-1:0] cap_ge1_r;
  logic [NUM_CHANNELS-1:0] cap_ge2_r;
  logic tun_req_credit_r;
  logic tun_rsp_credit_r;
  logic [NUM_CHANNELS-1:0] last_reserved_r;
  logic [NUM_CHANNELS-1:0] last_pool_r;
  logic [NUM_CHANNELS-1:0] reserved_ok;
  logic [NUM_CHANNELS-1:0] cap_ok;
  logic pool_ok;
  logic [NUM_CHANNELS-1:0] credit_ok;

  // pool pipeline
  logic [NUM_GROUPS-1:0][GROUP_SUM_WIDTH-1:0] group_sum;
  logic [NUM_GROUPS-1:0][GROUP_SUM_WIDTH-1:0] group_sum_r;
  logic [POOL_SUM_WIDTH-1:0] pool_sum;
  logic [POOL_SUM_WIDTH-1:0] pool_used_r;
  logic [POOL_NEED_WIDTH-1:0] pool_need;
  logic pool_pick_d1_r;
  logic pool_pick_d2_r;
  logic pool_free_ge1_r;
  logic pool_free_ge2_r;

  // selection
  logic [NUM_CHANNELS-1:0] discard_r;
  logic [NUM_CHANNELS-1:0] open_r;
  logic [NUM_CHANNELS-1:0] positive;
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] rated_eligible;
  logic [NUM_CHANNELS-1:0] zero_eligible;
  logic [NUM_CHANNELS-1:0] discard_request;
  logic [NUM_CHANNELS-1:0] current_onehot;
  logic [NUM_CHANNELS-1:0] discard_onehot;
  logic [NUM_CHANNELS-1:0] rated_onehot;
  logic [NUM_CHANNELS-1:0] zero_onehot;
  logic [CHANNEL_WIDTH-1:0] discard_index;
  logic [CHANNEL_WIDTH-1:0] rated_index;
  logic [CHANNEL_WIDTH-1:0] zero_index;
  logic [CHANNEL_WIDTH-1:0] current_r;
  logic [CHANNEL_WIDTH-1:0] zero_last_r;
  logic [CHANNEL_WIDTH-1:0] discard_last_r;
  logic in_visit_r;
  logic continue_visit;
  logic any_discard;
  logic any_rated;
  logic any_zero;
  logic can_pick;
  logic tunnel_open;
  logic tunnel_held;
  logic tun_req_go;
  logic tun_rsp_go;
  logic prefer_req_r;
  pick_e pick_choice;
  pick_e pick_kind;
  logic stream_pick;
  logic credited_pick;
  logic use_pool;
  logic pool_pick;
  logic [NUM_CHANNELS-1:0] chosen_onehot;
  logic [CHANNEL_WIDTH-1:0] chosen_index;
  seg_desc_t chosen_desc;
  logic [WORD_WIDTH-1:0] chosen_word;
  grant_entry_t pick_entry;

  // deficit charge stage
  logic charge_valid_r;
  logic charge_visit_r;
  logic [CHANNEL_WIDTH-1:0] charge_channel_r;
  logic [SEG_LEN_WIDTH-1:0] charge_length_r;
  logic [NUM_CHANNELS-1:0][DEFICIT_WIDTH-1:0] deficit_r;
  logic [DEFICIT_WIDTH-1:0] deficit_sel;
  logic [DEFICIT_WIDTH-1:0] deficit_base;
  logic [DEFICIT_WIDTH-1:0] deficit_nxt;
  logic [QUANTUM_WIDTH-1:0] quantum;

  // output stage
  grant_entry_t entry0_r;
  grant_entry_t entry1_r;
  grant_entry_t entry0_after;
  grant_entry_t entry0_nxt;
  grant_entry_t entry1_nxt;
  logic valid0_r;
  logic valid1_r;
  logic valid0_after;
  logic valid1_after;
  logic valid0_nxt;
  logic valid1_nxt;
  logic keep0;
  logic keep1;
  logic take;
  logic [TUNNEL_SEG_WIDTH-1:0] tunnel_data_r;
  logic tunnel_data_clk;
  logic busy_r;

  // rate write, checked one cycle after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pending_r <= 1'b0;
    end else begin
      write_pending_r <= i_rate_wr;
    end
  end

  // the write and the background scan share one read port
  assign read_index = i_rate_wr ? CHANNEL_WIDTH'(i_rate_wr_channel) : scan_index_r;
  assign read_rate  = rate_r[read_index];

  always_ff @(posedge i_clk) begin
    if (i_rate_wr) begin
      write_channel_r <= CHANNEL_WIDTH'(i_rate_wr_channel);
      write_value_r <= i_rate_wr_value;
      write_in_range_r <= 32'(i_rate_wr_channel) < NUM_CHANNELS;
      write_old_r <= read_rate;
    end
  end

  assign write_sum = WRITE_SUM_WIDTH'(rate_sum_r) - WRITE_SUM_WIDTH'(write_old_r)
      + WRITE_SUM_WIDTH'(write_value_r);
  assign write_ok = write_in_range_r && (write_sum <= WRITE_SUM_WIDTH'(RATE_CAP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_done_r <= 1'b0;
      write_ok_r <= 1'b0;
      rate_sum_r <= '0;
      rated_r <= '0;
    end else begin
      write_done_r <= write_pending_r;
      if (write_pending_r) begin
        write_ok_r <= write_ok;
      end
      if (write_pending_r && write_ok) begin
        rate_sum_r <= RATE_SUM_WIDTH'(write_sum);
        rated_r[write_channel_r] <= write_value_r != '0;
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_rate
    logic rate_clk;
    logic rate_en;
    logic [RATE_WIDTH-1:0] value_r;

    assign rate_en = !i_rst_n || (write_pending_r && write_ok && (write_channel_r == CHANNEL_WIDTH'(c)));

    bl_clock_gate u_rate_gate (
        .i_clk    (i_clk),
        .i_en     (rate_en),
        .i_test_en(1'b0),
        .o_gclk   (rate_clk)
    );

    always_ff @(posedge rate_clk) begin
      if (!i_rst_n) begin
        value_r <= '0;
      end else begin
        value_r <= write_value_r;
      end
    end

    assign rate_r[c] = value_r;
  end

  assign o_rate = rate_r;
  assign o_rate_sum = rate_sum_r;
  assign o_rate_wr_done = write_done_r;
  assign o_rate_wr_ok = write_ok_r;

  // background scan for the smallest nonzero rate
  assign scan_min_nxt = (read_rate != '0 && read_rate < scan_min_r) ? read_rate : scan_min_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_index_r <= '0;
      scan_min_r <= '1;
      shift_r <= '0;
    end else if (!i_rate_wr) begin
      if (scan_index_r == CHANNEL_WIDTH'(NUM_CHANNELS - 1)) begin
        scan_index_r <= '0;
        scan_min_r <= '1;
        shift_r <= quantum_shift(scan_min_nxt);
      end else begin
        scan_index_r <= scan_index_r + CHANNEL_WIDTH'(1);
        scan_min_r   <= scan_min_nxt;
      end
    end
  end

  // credits in use per class
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      used_reserved[c] = sent_reserved_r[c] - i_peer_credit[CC_RESERVED_BASE+c];
      used_pool[c] = sent_pool_r[c] - i_peer_credit[CC_POOL_BASE+c];
    end
  end

  assign used_tun_req = sent_tun_req_r - i_peer_credit[CC_TUNNEL_REQ];
  assign used_tun_rsp = sent_tun_rsp_r - i_peer_credit[CC_TUNNEL_RSP];

  // a limit of zero leaves no second credit
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reserve_less_one[c] = (i_peer_limits.reserve[c] == '0) ? '0
          : i_peer_limits.reserve[c] - RESERVE_WIDTH'(1);
    end
  end

  assign cap_less_one = (i_peer_limits.pool_cap == '0) ? '0
      : i_peer_limits.pool_cap - COUNT_WIDTH'(1);

  // at least one and at least two credits left, one cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_ge1_r <= '0;
      reserved_ge2_r <= '0;
      cap_ge1_r <= '0;
      cap_ge2_r <= '0;
      tun_req_credit_r <= 1'b0;
      tun_rsp_credit_r <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        reserved_ge1_r[c] <= used_reserved[c] < COUNT_WIDTH'(i_peer_limits.reserve[c]);
        reserved_ge2_r[c] <= used_reserved[c] < COUNT_WIDTH'(reserve_less_one[c]);
        cap_ge1_r[c] <= used_pool[c] < i_peer_limits.pool_cap;
        cap_ge2_r[c] <= used_pool[c] < cap_less_one;
      end
      tun_req_credit_r <= used_tun_req < COUNT_WIDTH'(i_peer_limits.tunnel_req_depth);
      tun_rsp_credit_r <= used_tun_rsp < COUNT_WIDTH'(i_peer_limits.tunnel_rsp_depth);
    end
  end

  // pool in use, three stages behind the sent counts
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_sum[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        if (g * GROUP_SIZE + k < NUM_CHANNELS) begin
          group_sum[g] = group_sum[g] + GROUP_SUM_WIDTH'(used_pool[g*GROUP_SIZE+k]);
        end
      end
    end
  end

  always_comb begin
    pool_sum = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      pool_sum = pool_sum + POOL_SUM_WIDTH'(group_sum_r[g]);
    end
  end

  // pool picks of the last two cycles are not yet in pool_used_r
  assign pool_need = POOL_NEED_WIDTH'(pool_used_r) + POOL_NEED_WIDTH'(pool_pick_d1_r)
      + POOL_NEED_WIDTH'(pool_pick_d2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_sum_r <= '0;
      // start full, so no pool credit is spent before the first sum arrives
      pool_used_r <= '1;
      pool_pick_d1_r <= 1'b0;
      pool_pick_d2_r <= 1'b0;
      pool_free_ge1_r <= 1'b0;
      pool_free_ge2_r <= 1'b0;
    end else begin
      group_sum_r <= group_sum;
      pool_used_r <= pool_sum;
      pool_pick_d1_r <= pool_pick;
      pool_pick_d2_r <= pool_pick_d1_r;
      pool_free_ge1_r <= pool_need < POOL_NEED_WIDTH'(i_peer_limits.pool);
      pool_free_ge2_r <= pool_need + POOL_NEED_WIDTH'(1) < POOL_NEED_WIDTH'(i_peer_limits.pool);
    end
  end

  // eligibility, corrected for the previous cycle's pick
  assign reserved_ok = (last_reserved_r & reserved_ge2_r) | (~last_reserved_r & reserved_ge1_r);
  assign cap_ok = (last_pool_r & cap_ge2_r) | (~last_pool_r & cap_ge1_r);
  assign pool_ok = pool_pick_d1_r ? pool_free_ge2_r : pool_free_ge1_r;
  assign credit_ok = reserved_ok | (cap_ok & {NUM_CHANNELS{pool_ok}});

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      positive[c] = !deficit_r[c][DEFICIT_WIDTH-1];
    end
  end

  assign discard_request = i_desc_valid & discard_r;
  assign eligible = i_desc_valid & ~discard_r & credit_ok;
  assign rated_eligible = eligible & rated_r;
  assign zero_eligible = eligible & ~rated_r;
  assign current_onehot = NUM_CHANNELS'(1) << current_r;
  assign continue_visit = in_visit_r && |(rated_eligible & positive & current_onehot);
  assign any_discard = |discard_request;
  assign any_rated = |rated_eligible;
  assign any_zero = |zero_eligible;

  // one rotating picker per case, chosen after the pick
  bl_sched_rr_pick #(
      .WIDTH(NUM_CHANNELS)
  ) u_discard_pick (
      .i_request(discard_request),
      .i_last   (discard_last_r),
      .o_grant  (discard_onehot),
      .o_index  (discard_index)
  );

  bl_sched_rr_pick #(
      .WIDTH(NUM_CHANNELS)
  ) u_rated_pick (
      .i_request(rated_eligible),
      .i_last   (current_r),
      .o_grant  (rated_onehot),
      .o_index  (rated_index)
  );

  bl_sched_rr_pick #(
      .WIDTH(NUM_CHANNELS)
  ) u_zero_pick (
      .i_request(zero_eligible),
      .i_last   (zero_last_r),
      .o_grant  (zero_onehot),
      .o_index  (zero_index)
  );

  // tunnel segments, one held in the output stage at a time
  assign tunnel_held = (valid0_r && entry0_r.channel[4]) || (valid1_r && entry1_r.channel[4]);
  assign tunnel_open = TUNNEL_EN && i_grant_tunnel_ok && !tunnel_held;
  assign tun_req_go = tunnel_open && i_tun_req_valid && tun_req_credit_r;
  assign tun_rsp_go = tunnel_open && i_tun_rsp_valid && tun_rsp_credit_r;

  assign can_pick = !valid1_r && !i_flush;

  always_comb begin
    pick_choice = PICK_NONE;
    if (can_pick) begin
      if (any_discard) begin
        pick_choice = PICK_DISCARD;
      end else if (tun_rsp_go && (!tun_req_go || !prefer_req_r)) begin
        pick_choice = PICK_TUNNEL_RSP;
      end else if (tun_req_go) begin
        pick_choice = PICK_TUNNEL_REQ;
      end else if (continue_visit) begin
        pick_choice = PICK_CONTINUE;
      end else if (any_rated) begin
        pick_choice = PICK_VISIT;
      end else if (any_zero) begin
        pick_choice = PICK_ZERO;
      end
    end
  end

  // the link gate comes last to keep i_link_active off the picker path
  assign pick_kind = (pick_choice == PICK_DISCARD || i_link_active) ? pick_choice : PICK_NONE;

  assign stream_pick = (pick_kind == PICK_DISCARD) || (pick_kind == PICK_CONTINUE)
      || (pick_kind == PICK_VISIT) || (pick_kind == PICK_ZERO);
  assign credited_pick = stream_pick && (pick_kind != PICK_DISCARD);

  always_comb begin
    chosen_onehot = '0;
    chosen_index  = '0;
    case (pick_kind)
      PICK_DISCARD: begin
        chosen_onehot = discard_onehot;
        chosen_index  = discard_index;
      end
      PICK_CONTINUE: begin
        chosen_onehot = current_onehot;
        chosen_index  = current_r;
      end
      PICK_VISIT: begin
        chosen_onehot = rated_onehot;
        chosen_index  = rated_index;
      end
      PICK_ZERO: begin
        chosen_onehot = zero_onehot;
        chosen_index  = zero_index;
      end
      default: ;
    endcase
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

  assign use_pool = credited_pick && |(chosen_onehot & ~reserved_ok);
  assign pool_pick = use_pool;

  assign o_desc_pop = chosen_onehot;
  assign o_tun_req_pop = pick_kind == PICK_TUNNEL_REQ;
  assign o_tun_rsp_pop = pick_kind == PICK_TUNNEL_RSP;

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

  // sent counts, packet state and pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sent_reserved_r <= '0;
      sent_pool_r <= '0;
      sent_tun_req_r <= '0;
      sent_tun_rsp_r <= '0;
      last_reserved_r <= '0;
      last_pool_r <= '0;
      open_r <= '0;
      current_r <= '0;
      zero_last_r <= '0;
      discard_last_r <= '0;
      in_visit_r <= 1'b0;
      prefer_req_r <= 1'b0;
    end else begin
      last_reserved_r <= '0;
      last_pool_r <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (credited_pick && chosen_onehot[c]) begin
          open_r[c] <= !chosen_desc.eop;
          if (use_pool) begin
            sent_pool_r[c] <= sent_pool_r[c] + COUNT_WIDTH'(1);
          end else begin
            sent_reserved_r[c] <= sent_reserved_r[c] + COUNT_WIDTH'(1);
          end
        end
      end
      if (credited_pick) begin
        if (use_pool) begin
          last_pool_r <= chosen_onehot;
        end else begin
          last_reserved_r <= chosen_onehot;
        end
      end
      if (pick_kind == PICK_TUNNEL_REQ) begin
        sent_tun_req_r <= sent_tun_req_r + COUNT_WIDTH'(1);
        prefer_req_r   <= 1'b0;
      end
      if (pick_kind == PICK_TUNNEL_RSP) begin
        sent_tun_rsp_r <= sent_tun_rsp_r + COUNT_WIDTH'(1);
        prefer_req_r   <= 1'b1;
      end
      if (pick_kind == PICK_VISIT) begin
        current_r  <= chosen_index;
        in_visit_r <= 1'b1;
      end
      if (pick_kind == PICK_ZERO) begin
        zero_last_r <= chosen_index;
      end
      if (pick_kind == PICK_DISCARD) begin
        discard_last_r <= chosen_index;
      end
    end
  end

  // a flush discards the rest of every packet that was started
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else if (i_flush) begin
      discard_r <= discard_r | open_r;
    end else if (pick_kind == PICK_DISCARD && chosen_desc.eop) begin
      discard_r <= discard_r & ~chosen_onehot;
    end
  end

  // deficit charge, one cycle after the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      charge_valid_r <= 1'b0;
    end else begin
      charge_valid_r <= (pick_kind == PICK_CONTINUE) || (pick_kind == PICK_VISIT);
    end
  end

  always_ff @(posedge i_clk) begin
    charge_visit_r   <= pick_kind == PICK_VISIT;
    charge_channel_r <= chosen_index;
    charge_length_r  <= chosen_desc.length;
  end

  assign deficit_sel = deficit_r[charge_channel_r];
  assign quantum = QUANTUM_WIDTH'(rate_r[charge_channel_r]) << shift_r;

  // a new visit drops any positive leftover and adds one quantum
  always_comb begin
    deficit_base = deficit_sel;
    if (charge_visit_r) begin
      deficit_base = (deficit_sel[DEFICIT_WIDTH-1] ? deficit_sel : '0) + {1'b0, quantum};
    end
    deficit_nxt = deficit_base - DEFICIT_WIDTH'(charge_length_r) - DEFICIT_WIDTH'(SEG_HDR_BYTES);
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_deficit
    logic deficit_clk;
    logic deficit_en;
    logic [DEFICIT_WIDTH-1:0] value_r;

    assign deficit_en = !i_rst_n || i_flush
        || (charge_valid_r && (charge_channel_r == CHANNEL_WIDTH'(c)));

    bl_clock_gate u_deficit_gate (
        .i_clk    (i_clk),
        .i_en     (deficit_en),
        .i_test_en(1'b0),
        .o_gclk   (deficit_clk)
    );

    always_ff @(posedge deficit_clk) begin
      if (!i_rst_n || i_flush) begin
        value_r <= '0;
      end else begin
        value_r <= deficit_nxt;
      end
    end

    assign deficit_r[c] = value_r;
  end

  // output stage of two entries
  assign take = valid0_r && i_grant_ready;
  assign valid0_after = take ? valid1_r : valid0_r;
  assign valid1_after = take ? 1'b0 : valid1_r;
  assign entry0_after = take ? entry1_r : entry0_r;

  // entries left after a flush become discards, and tunnel entries are dropped
  assign keep0 = valid0_after && !entry0_after.channel[4];
  assign keep1 = valid1_after && !entry1_r.channel[4];

  always_comb begin
    valid0_nxt = valid0_after;
    valid1_nxt = valid1_after;
    entry0_nxt = entry0_after;
    entry1_nxt = entry1_r;
    if (i_flush) begin
      valid0_nxt = keep0 || keep1;
      valid1_nxt = keep0 && keep1;
      entry0_nxt = keep0 ? entry0_after : entry1_r;
      entry0_nxt.discard = 1'b1;
      entry0_nxt.pool = 1'b0;
      entry1_nxt.discard = 1'b1;
      entry1_nxt.pool = 1'b0;
    end else if (pick_kind != PICK_NONE) begin
      if (valid0_after) begin
        valid1_nxt = 1'b1;
        entry1_nxt = pick_entry;
      end else begin
        valid0_nxt = 1'b1;
        entry0_nxt = pick_entry;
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

  always_ff @(posedge i_clk) begin
    entry0_r <= entry0_nxt;
    entry1_r <= entry1_nxt;
  end

  bl_clock_gate u_tunnel_data_gate (
      .i_clk    (i_clk),
      .i_en     (o_tun_req_pop || o_tun_rsp_pop),
      .i_test_en(1'b0),
      .o_gclk   (tunnel_data_clk)
  );

  always_ff @(posedge tunnel_data_clk) begin
    tunnel_data_r <= o_tun_rsp_pop ? i_tun_rsp_data : i_tun_req_data;
  end

  assign o_grant_valid = valid0_r;
  assign o_grant_word = entry0_r.word;
  assign o_grant_discard = entry0_r.discard;
  assign o_grant_data = tunnel_data_r & {TUNNEL_SEG_WIDTH{entry0_r.channel[4]}};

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

  // limit fields that only other units use
  logic unused_limits;
  assign unused_limits = ^{i_peer_limits.lp_en, i_peer_limits.time_en, i_peer_limits.tunnel_en};

`ifndef SYNTHESIS
  logic [POOL_SUM_WIDTH-1:0] check_pool_used;
  logic check_cap_exceeded;
  logic [NUM_CHANNELS+1:0] check_pops;
  logic [$bits(grant_entry_t)+TUNNEL_SEG_WIDTH-1:0] check_grant;

  always_comb begin
    check_pool_used = '0;
    check_cap_exceeded = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check_pool_used = check_pool_used + POOL_SUM_WIDTH'(used_pool[c]);
      check_cap_exceeded = check_cap_exceeded || (used_pool[c] > i_peer_limits.pool_cap);
    end
  end

  assign check_pops  = {o_desc_pop, o_tun_req_pop, o_tun_rsp_pop};
  assign check_grant = {entry0_r, o_grant_data};

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_desc_pop & ~i_desc_valid) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_pops));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tun_req_pop |-> i_tun_req_valid && TUNNEL_EN);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tun_rsp_pop |-> i_tun_rsp_valid && TUNNEL_EN);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pick_kind != PICK_NONE && pick_kind != PICK_DISCARD) |-> i_link_active);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (credited_pick && !use_pool) |-> {1'b0, used_reserved[chosen_index]}
      < (COUNT_WIDTH + 1)'(i_peer_limits.reserve[chosen_index]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      use_pool |-> used_pool[chosen_index] < i_peer_limits.pool_cap
      && check_pool_used < POOL_SUM_WIDTH'(i_peer_limits.pool));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tun_req_pop |-> used_tun_req < COUNT_WIDTH'(i_peer_limits.tunnel_req_depth));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tun_rsp_pop |-> used_tun_rsp < COUNT_WIDTH'(i_peer_limits.tunnel_rsp_depth));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_active |-> check_pool_used <= POOL_SUM_WIDTH'(i_peer_limits.pool));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_active |-> !check_cap_exceeded);

  logic check_hold_r;
  logic [$bits(grant_entry_t)+TUNNEL_SEG_WIDTH-1:0] check_grant_r;

  always_ff @(posedge i_clk) begin
    check_hold_r  <= i_rst_n && o_grant_valid && !i_grant_ready && !i_flush;
    check_grant_r <= check_grant;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_hold_r |-> o_grant_valid && (check_grant == check_grant_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_kind != PICK_NONE) |-> !valid1_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid1_r |-> valid0_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid0_r && valid1_r && entry0_r.channel[4] && entry1_r.channel[4]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_wr |-> !write_pending_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rate_sum <= RATE_SUM_WIDTH'(RATE_CAP));
`endif

endmodule
