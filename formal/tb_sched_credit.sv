module tb_sched_credit;

  import bl_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic global_clk;
  logic pick;
  logic pick_channel;
  logic pick_charged;
  logic [SEG_LEN_WIDTH-1:0] pick_length;
  logic tun_req_pick;
  logic tun_rsp_pick;
  logic [1:0] desc_valid;
  logic write_wait;
  logic write_channel;
  logic [RATE_WIDTH-1:0] rate;
  logic [1:0] rated;
  logic link_active;
  logic flush;
  logic [1:0][RESERVE_WIDTH-1:0] reserve;
  logic [7:0] pool;
  logic [7:0] pool_cap;
  logic [3:0] req_depth;
  logic [3:0] rsp_depth;
  logic [5:0] arrive;
  logic [5:0] drop;
  logic [5:0] free;
  logic [5:0][1:0] back;

  bl_sched_credit_props u_props (
    .i_global_clk   (global_clk),
    .i_pick         (pick),
    .i_pick_channel (pick_channel),
    .i_pick_charged (pick_charged),
    .i_pick_length  (pick_length),
    .i_tun_req_pick (tun_req_pick),
    .i_tun_rsp_pick (tun_rsp_pick),
    .i_desc_valid   (desc_valid),
    .i_write_wait   (write_wait),
    .i_write_channel(write_channel),
    .i_rate         (rate),
    .i_rated        (rated),
    .i_link_active  (link_active),
    .i_flush        (flush),
    .i_reserve      (reserve),
    .i_pool         (pool),
    .i_pool_cap     (pool_cap),
    .i_req_depth    (req_depth),
    .i_rsp_depth    (rsp_depth),
    .i_arrive       (arrive),
    .i_drop         (drop),
    .i_free         (free),
    .i_return       (back)
  );

  initial begin
    global_clk = 1'b0;
    forever #1 global_clk = !global_clk;
  end

  // percent chance
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // legal limits with room in every class, drawn once per run, because the
  // proof already covers the limits of zero
  task automatic draw_limits();
    reserve[0] = RESERVE_WIDTH'(1 + $urandom % 3);
    reserve[1] = RESERVE_WIDTH'(1 + $urandom % 3);
    pool = 8'(1 + $urandom % (8 - 32'(reserve[0]) - 32'(reserve[1])));
    pool_cap = chance(20) ? 8'(1 + $urandom % 255) : 8'(1 + $urandom % 7);
    req_depth = 4'(1 + $urandom % 3);
    rsp_depth = 4'(1 + $urandom % 3);
  endtask

  // one cycle of stimulus, drawn after the clock edge from the flags of that cycle
  int unsigned slow_returns;
  int unsigned grants;
  int unsigned pool_grants;
  int unsigned tunnel_grants;
  int unsigned flushes;
  int unsigned pool_full;

  task automatic draw_cycle();
    logic active;
    logic channel_ok;

    flush = u_props.started_r && chance(1) && chance(30);
    if (link_active ? (chance(1) && chance(20)) : chance(10)) begin
      link_active = !link_active;
    end
    active = u_props.started_r && link_active && !flush;

    pick = 1'b0;
    tun_req_pick = 1'b0;
    tun_rsp_pick = 1'b0;
    pick_channel = 1'($urandom);
    channel_ok = u_props.reserved_ok[pick_channel]
        || (u_props.cap_ok[pick_channel] && u_props.pool_ok);
    if (active && chance(10)) begin
      tun_req_pick = u_props.tun_req_ok && chance(50);
      tun_rsp_pick = u_props.tun_rsp_ok && !tun_req_pick;
    end else if (active && chance(70)) begin
      pick = channel_ok;
    end
    pick_charged = pick && u_props.stage_positive[pick_channel] && chance(70);
    pick_length = SEG_LEN_WIDTH'($urandom % (SEG_MAX_BYTES + 1));

    desc_valid = 2'($urandom);
    write_wait = chance(5);
    write_channel = 1'($urandom);
    rate = RATE_WIDTH'($urandom % (RATE_CAP + 1));
    rated = 2'($urandom);

    // phases of slow credit return fill the pool
    if (chance(2)) begin
      slow_returns = $urandom % 200;
    end else if (slow_returns != 0) begin
      slow_returns--;
    end
    for (int k = 0; k < 6; k++) begin
      arrive[k] = chance(40);
      drop[k]   = chance(5);
      free[k]   = chance(slow_returns != 0 ? 3 : 40);
      back[k]   = (slow_returns != 0 && !chance(5)) ? 2'd0 : 2'($urandom);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    slow_returns = 0;
    grants = 0;
    pool_grants = 0;
    tunnel_grants = 0;
    flushes = 0;
    pool_full = 0;
    link_active = 1'b1;
    draw_limits();
    draw_cycle();

    repeat (CYCLES) begin
      @(posedge u_props.i_clk);
      grants += 32'(pick);
      pool_grants += 32'(pick && u_props.pick_pool);
      tunnel_grants += 32'(tun_req_pick || tun_rsp_pick);
      flushes += 32'(flush);
      pool_full += 32'(u_props.started_r && !u_props.pool_ok && u_props.pool_r != '0);
      @(negedge u_props.i_clk);
      draw_cycle();
    end

    $display("limits: reserve %0d %0d, pool %0d, cap %0d, depths %0d %0d", reserve[0], reserve[1],
             pool, pool_cap, req_depth, rsp_depth);
    $display(
      "seed %0d: %0d grants, %0d on pool credit, %0d tunnel, %0d flushes, %0d cycles pool full",
      seed, grants, pool_grants, tunnel_grants, flushes, pool_full);
    if (grants == 0 || pool_grants == 0 || pool_full == 0 || tunnel_grants == 0 || flushes == 0) begin
      $display("TEST FAILED: the stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
