module bl_sched_credit_props (
  // one global step is half a clock cycle
  (* gclk *) input logic i_global_clk,

  // grants as bl_sched makes them
  input logic                             i_pick,
  input logic                             i_pick_channel,
  input logic                             i_pick_charged,
  input logic [bl_pkg::SEG_LEN_WIDTH-1:0] i_pick_length,
  input logic                             i_tun_req_pick,
  input logic                             i_tun_rsp_pick,

  // what else moves the channel stage
  input logic [                   1:0] i_desc_valid,
  input logic                          i_write_wait,
  input logic                          i_write_channel,
  input logic [bl_pkg::RATE_WIDTH-1:0] i_rate,
  input logic [                   1:0] i_rated,
  input logic                          i_link_active,
  input logic                          i_flush,

  // receiver limits, taken at reset
  input logic [1:0][bl_pkg::RESERVE_WIDTH-1:0] i_reserve,
  input logic [7:0]                            i_pool,
  input logic [7:0]                            i_pool_cap,
  input logic [3:0]                            i_req_depth,
  input logic [3:0]                            i_rsp_depth,

  // wire and receiver, per class
  input logic [5:0]      i_arrive,
  input logic [5:0]      i_drop,
  input logic [5:0]      i_free,
  input logic [5:0][1:0] i_return
);

  import bl_pkg::*;

  localparam int unsigned CHANNELS = 2;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned CLASSES = 3 * CHANNELS;
  localparam int unsigned POOL_CLASS = CHANNELS;
  localparam int unsigned REQ_CLASS = 2 * CHANNELS;
  localparam int unsigned RSP_CLASS = 2 * CHANNELS + 1;
  localparam int unsigned RESERVED_WIDTH = RESERVE_WIDTH;
  localparam int unsigned POOL_WIDTH = $clog2(SLOTS);
  localparam int unsigned DEPTH_WIDTH = 4;
  localparam int unsigned COUNT_WIDTH = 4;
  localparam int unsigned SUM_WIDTH = COUNT_WIDTH + 2;

  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [SUM_WIDTH-1:0] sum_t;

  logic clk_r = 1'b0;
  logic i_clk;

  always_ff @(posedge i_global_clk) begin
    clk_r <= !clk_r;
  end

  assign i_clk = clk_r;

  // reset in the first cycle only, limits held from then on
  logic started_r = 1'b0;
  logic i_rst_n;
  logic [1:0][RESERVE_WIDTH-1:0] reserve_r;
  logic [7:0] pool_r;
  logic [7:0] pool_cap_r;
  logic [3:0] req_depth_r;
  logic [3:0] rsp_depth_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      reserve_r   <= i_reserve;
      pool_r      <= i_pool;
      pool_cap_r  <= i_pool_cap;
      req_depth_r <= i_req_depth;
      rsp_depth_r <= i_rsp_depth;
    end
  end

  assign i_rst_n = started_r;

  credit_vec_t peer_credit;
  limits_t peer_limits;

  always_comb begin
    peer_limits = '0;
    peer_limits.reserve[CHANNELS-1:0] = reserve_r;
    peer_limits.pool = pool_r;
    peer_limits.pool_cap = pool_cap_r;
    peer_limits.tunnel_req_depth = req_depth_r;
    peer_limits.tunnel_rsp_depth = rsp_depth_r;
  end

  // credit accounting of bl_sched
  logic [CHANNELS-1:0] reserved_ok;
  logic [CHANNELS-1:0] cap_ok;
  logic pool_ok;
  logic tun_req_ok;
  logic tun_rsp_ok;
  logic pick_pool;
  logic stage_write_go;
  logic [CHANNELS-1:0] stage_onehot;
  logic stage_busy;
  logic stage_step_due;
  logic [CHANNELS-1:0] stage_positive;

  // the class rule of bl_sched: reserved credit first, then pool under the cap
  assign pick_pool = !reserved_ok[i_pick_channel];

  bl_sched_stage #(
    .NUM_CHANNELS(CHANNELS),
    .RX_SLOTS    (SLOTS)
  ) u_stage (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (i_flush),
    .i_link_active  (i_link_active),
    .i_grant        (i_pick),
    .i_grant_channel(i_pick_channel),
    .i_grant_onehot (CHANNELS'(i_pick) << i_pick_channel),
    .i_grant_pool   (pick_pool),
    .i_grant_charged(i_pick_charged),
    .i_grant_length (i_pick_length),
    .i_desc_valid   (i_desc_valid),
    .i_write_wait   (i_write_wait),
    .i_write_channel(i_write_channel),
    .o_write_go     (stage_write_go),
    .o_onehot       (stage_onehot),
    .o_busy         (stage_busy),
    .o_step_due     (stage_step_due),
    .i_rate         (i_rate),
    .i_rated        (i_rated),
    .i_peer_credit  (peer_credit),
    .i_peer_limits  (peer_limits),
    .o_reserved_ok  (reserved_ok),
    .o_cap_ok       (cap_ok),
    .o_positive     (stage_positive)
  );

  bl_sched_pool #(
    .NUM_CHANNELS(CHANNELS),
    .RX_SLOTS    (SLOTS),
    .TUNNEL_EN   (1'b1)
  ) u_pool (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (i_flush),
    .i_peer_credit (peer_credit),
    .i_peer_limits (peer_limits),
    .i_pool_pick   (i_pick && pick_pool),
    .i_tun_req_pick(i_tun_req_pick),
    .i_tun_rsp_pick(i_tun_rsp_pick),
    .o_pool_ok     (pool_ok),
    .o_tun_req_ok  (tun_req_ok),
    .o_tun_rsp_ok  (tun_rsp_ok)
  );

  logic outputs_unused;
  assign outputs_unused = ^{stage_write_go, stage_busy, stage_step_due};

  // class of this cycle's grant
  logic granted;
  logic [2:0] grant_class;

  always_comb begin
    granted = i_pick || i_tun_req_pick || i_tun_rsp_pick;
    if (i_tun_req_pick) begin
      grant_class = 3'(REQ_CLASS);
    end else if (i_tun_rsp_pick) begin
      grant_class = 3'(RSP_CLASS);
    end else begin
      grant_class = {1'b0, pick_pool, i_pick_channel};
    end
  end

  // wire (output stage included), receiver and credit return, per class
  count_t [CLASSES-1:0] wire_r;
  count_t [CLASSES-1:0] held_r;
  count_t [CLASSES-1:0] unreturned_r;
  count_t [CLASSES-1:0] returned_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < CLASSES; k++) begin
      logic   arrive;
      logic   drop;
      logic   free;
      count_t back;

      arrive = i_arrive[k] && wire_r[k] != '0;
      drop = i_drop[k] && !i_arrive[k] && wire_r[k] != '0;
      free = i_free[k] && held_r[k] != '0;
      back   = (COUNT_WIDTH'(i_return[k]) > unreturned_r[k]) ? unreturned_r[k]
          : COUNT_WIDTH'(i_return[k]);

      if (!i_rst_n || i_flush) begin
        wire_r[k] <= '0;
        held_r[k] <= '0;
        unreturned_r[k] <= '0;
        returned_r[k] <= '0;
      end else begin
        wire_r[k] <= wire_r[k] + COUNT_WIDTH'(granted && grant_class == 3'(k))
            - COUNT_WIDTH'(arrive || drop);
        held_r[k] <= held_r[k] + COUNT_WIDTH'(arrive) - COUNT_WIDTH'(free);
        unreturned_r[k] <= unreturned_r[k] + COUNT_WIDTH'(drop) + COUNT_WIDTH'(free) - back;
        returned_r[k] <= returned_r[k] + back;
      end
    end
  end

  // the sender sees the receiver's cumulative freed count of each class
  always_comb begin
    peer_credit = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      peer_credit[CC_RESERVED_BASE+c] = 8'(returned_r[c]);
      peer_credit[CC_POOL_BASE+c] = 8'(returned_r[POOL_CLASS+c]);
    end
    peer_credit[CC_TUNNEL_REQ] = 8'(returned_r[REQ_CLASS]);
    peer_credit[CC_TUNNEL_RSP] = 8'(returned_r[RSP_CLASS]);
  end

  // the scheduler's own use of each class, with the grant that the stage books this cycle
  logic [CHANNELS-1:0][RESERVED_WIDTH-1:0] used_reserved;
  logic [CHANNELS-1:0][POOL_WIDTH-1:0] used_pool;
  logic [POOL_WIDTH-1:0] sent_pool_total;
  logic [DEPTH_WIDTH-1:0] used_req;
  logic [DEPTH_WIDTH-1:0] used_rsp;
  sum_t [CLASSES-1:0] outstanding;
  sum_t pool_outstanding;

  always_comb begin
    sent_pool_total = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      logic booking;
      logic [RESERVED_WIDTH-1:0] sent_reserved;
      logic [POOL_WIDTH-1:0] sent_pool;

      booking = u_stage.grant_r && u_stage.channel_r == 1'(c);
      sent_reserved = u_stage.table_r[c].sent_reserved + RESERVED_WIDTH'(booking && !u_stage.pool_r);
      sent_pool = u_stage.table_r[c].sent_pool + POOL_WIDTH'(booking && u_stage.pool_r);
      used_reserved[c] = sent_reserved - returned_r[c][RESERVED_WIDTH-1:0];
      used_pool[c] = sent_pool - returned_r[POOL_CLASS+c][POOL_WIDTH-1:0];
      sent_pool_total = sent_pool_total + sent_pool;
    end
  end

  assign used_req = u_pool.g_tunnel.req_sent_r - returned_r[REQ_CLASS];
  assign used_rsp = u_pool.g_tunnel.rsp_sent_r - returned_r[RSP_CLASS];

  always_comb begin
    for (int k = 0; k < CLASSES; k++) begin
      outstanding[k] = SUM_WIDTH'(wire_r[k]) + SUM_WIDTH'(held_r[k]) + SUM_WIDTH'(unreturned_r[k]);
    end
    pool_outstanding = outstanding[POOL_CLASS] + outstanding[POOL_CLASS+1];
  end

  // pool in use as bl_sched_pool estimates it, now and at the next published sum
  logic [POOL_WIDTH-1:0] pool_limit;
  logic [POOL_WIDTH-1:0] pool_estimate;
  logic [POOL_WIDTH-1:0] pool_pending;
  logic [  CHANNELS-1:0] reserved_sound;
  logic [  CHANNELS-1:0] cap_sound;
  logic [CHANNELS-1:0][RESERVED_WIDTH-1:0] seen_r;
  logic [CHANNELS-1:0][RESERVED_WIDTH-1:0] used_seen;
  logic [  CHANNELS-1:0] reserved_first;

  assign pool_limit = (pool_r > 8'(2 ** POOL_WIDTH - 1)) ? '1 : POOL_WIDTH'(pool_r);
  assign pool_estimate = u_pool.sent_r - u_pool.returned_r;
  assign pool_pending = u_pool.sent_r - u_pool.acc_r - returned_r[POOL_CLASS+1][POOL_WIDTH-1:0];

  // a flag never shows a credit that is not there
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      reserved_sound[c] = !reserved_ok[c] || used_reserved[c] < reserve_r[c];
      cap_sound[c] = !cap_ok[c] || 8'(used_pool[c]) < pool_cap_r;
    end
  end

  // returned reserved credit as the stage last saw it
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (!i_rst_n || i_flush) begin
        seen_r[c] <= '0;
      end else if (stage_onehot[c]) begin
        seen_r[c] <= returned_r[c][RESERVED_WIDTH-1:0];
      end
    end
  end

  // a channel falls back on pool credit only when its reserved credit is spent
  // as far as the stage has seen the returns
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      used_seen[c] = used_reserved[c] + returned_r[c][RESERVED_WIDTH-1:0] - seen_r[c];
      reserved_first[c] = reserved_ok[c] || !cap_ok[c] || used_seen[c] >= reserve_r[c];
    end
  end

  // limits as a receiver advertises them, and grants as bl_sched makes them
  logic limits_legal;
  logic pick_legal;

  assign limits_legal = reserve_r[0] != '0 && reserve_r[0] <= 4'd3 && reserve_r[1] != '0
      && reserve_r[1] <= 4'd3 && 9'(pool_r) + 9'(reserve_r[0]) + 9'(reserve_r[1]) <= 9'(SLOTS)
      && req_depth_r <= 4'd3 && rsp_depth_r <= 4'd3;
  assign pick_legal = (32'(i_pick) + 32'(i_tun_req_pick) + 32'(i_tun_rsp_pick) <= 1)
      && (!granted || (started_r && i_link_active && !i_flush))
      && (!i_pick || reserved_ok[i_pick_channel] || (cap_ok[i_pick_channel] && pool_ok))
      && (!i_tun_req_pick || tun_req_ok) && (!i_tun_rsp_pick || tun_rsp_ok)
      && (!i_pick_charged || (i_pick && stage_positive[i_pick_channel]));

`ifdef FORMAL
  always_comb begin
    assume (!started_r || limits_legal);
    assume (!i_flush || started_r);
    assume (pick_legal);
  end

  // checks, one expression each
  always_comb begin
    if (started_r) begin
      assert (SUM_WIDTH'(used_reserved[0]) == outstanding[0]);
      assert (SUM_WIDTH'(used_reserved[1]) == outstanding[1]);
      assert (SUM_WIDTH'(used_pool[0]) == outstanding[POOL_CLASS]);
      assert (SUM_WIDTH'(used_pool[1]) == outstanding[POOL_CLASS+1]);
      assert (SUM_WIDTH'(used_req) == outstanding[REQ_CLASS]);
      assert (SUM_WIDTH'(used_rsp) == outstanding[RSP_CLASS]);
      assert (outstanding[0] <= SUM_WIDTH'(reserve_r[0]));
      assert (outstanding[1] <= SUM_WIDTH'(reserve_r[1]));
      assert (8'(outstanding[POOL_CLASS]) <= pool_cap_r);
      assert (8'(outstanding[POOL_CLASS+1]) <= pool_cap_r);
      assert (8'(pool_outstanding) <= pool_r);
      assert (outstanding[REQ_CLASS] <= SUM_WIDTH'(req_depth_r));
      assert (outstanding[RSP_CLASS] <= SUM_WIDTH'(rsp_depth_r));
      assert (u_pool.sent_r == sent_pool_total);
      assert (reserved_sound == '1);
      assert (cap_sound == '1);
      assert (reserved_first == '1);
      assert (!tun_req_ok || used_req < req_depth_r);
      assert (!tun_rsp_ok || used_rsp < rsp_depth_r);
      assert (!pool_ok || pool_estimate < pool_limit);
      assert (pool_estimate <= pool_limit);
      assert (pool_outstanding <= SUM_WIDTH'(pool_estimate));
      assert (u_pool.scan_r == 1'b1 || u_pool.acc_r == '0);
      assert (u_pool.scan_r == 1'b0 || pool_outstanding <= SUM_WIDTH'(pool_pending));
      assert (u_pool.scan_r == 1'b0 || pool_pending <= pool_estimate);
    end
  end
`else
  legal_limits :
  assume property (@(posedge i_clk) started_r |-> limits_legal);
  flush_after_reset :
  assume property (@(posedge i_clk) i_flush |-> started_r);
  legal_picks :
  assume property (@(posedge i_clk) pick_legal);

  reserved_0_conserved :
  assert property (@(posedge i_clk) started_r |-> SUM_WIDTH'(used_reserved[0]) == outstanding[0]);
  reserved_1_conserved :
  assert property (@(posedge i_clk) started_r |-> SUM_WIDTH'(used_reserved[1]) == outstanding[1]);
  pool_0_conserved :
  assert property (@(posedge i_clk)
    started_r |-> SUM_WIDTH'(used_pool[0]) == outstanding[POOL_CLASS]);
  pool_1_conserved :
  assert property (@(posedge i_clk)
    started_r |-> SUM_WIDTH'(used_pool[1]) == outstanding[POOL_CLASS+1]);
  request_conserved :
  assert property (@(posedge i_clk) started_r |-> SUM_WIDTH'(used_req) == outstanding[REQ_CLASS]);
  response_conserved :
  assert property (@(posedge i_clk) started_r |-> SUM_WIDTH'(used_rsp) == outstanding[RSP_CLASS]);
  reserved_0_bound :
  assert property (@(posedge i_clk) started_r |-> outstanding[0] <= SUM_WIDTH'(reserve_r[0]));
  reserved_1_bound :
  assert property (@(posedge i_clk) started_r |-> outstanding[1] <= SUM_WIDTH'(reserve_r[1]));
  cap_0_bound :
  assert property (@(posedge i_clk) started_r |-> 8'(outstanding[POOL_CLASS]) <= pool_cap_r);
  cap_1_bound :
  assert property (@(posedge i_clk) started_r |-> 8'(outstanding[POOL_CLASS+1]) <= pool_cap_r);
  pool_bound :
  assert property (@(posedge i_clk) started_r |-> 8'(pool_outstanding) <= pool_r);
  request_bound :
  assert property (@(posedge i_clk) started_r |-> outstanding[REQ_CLASS] <= SUM_WIDTH'(req_depth_r));
  response_bound :
  assert property (@(posedge i_clk) started_r |-> outstanding[RSP_CLASS] <= SUM_WIDTH'(rsp_depth_r));
  pool_total :
  assert property (@(posedge i_clk) started_r |-> u_pool.sent_r == sent_pool_total);
  reserved_flags_sound :
  assert property (@(posedge i_clk) started_r |-> reserved_sound == '1);
  cap_flags_sound :
  assert property (@(posedge i_clk) started_r |-> cap_sound == '1);
  reserved_first_flags :
  assert property (@(posedge i_clk) started_r |-> reserved_first == '1);
  request_flag_sound :
  assert property (@(posedge i_clk) started_r && tun_req_ok |-> used_req < req_depth_r);
  response_flag_sound :
  assert property (@(posedge i_clk) started_r && tun_rsp_ok |-> used_rsp < rsp_depth_r);
  pool_flag_sound :
  assert property (@(posedge i_clk) started_r && pool_ok |-> pool_estimate < pool_limit);
  pool_estimate_bound :
  assert property (@(posedge i_clk) started_r |-> pool_estimate <= pool_limit);
  pool_estimate_safe :
  assert property (@(posedge i_clk) started_r |-> pool_outstanding <= SUM_WIDTH'(pool_estimate));
  scan_starts_empty :
  assert property (@(posedge i_clk) started_r && u_pool.scan_r == 1'b0 |-> u_pool.acc_r == '0);
  pool_pending_safe :
  assert property (@(posedge i_clk)
    started_r && u_pool.scan_r != 1'b0 |-> pool_outstanding <= SUM_WIDTH'(pool_pending));
  pool_pending_bound :
  assert property (@(posedge i_clk)
    started_r && u_pool.scan_r != 1'b0 |-> pool_pending <= pool_estimate);
`endif

endmodule
