module tb_gbn;

  import bl_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned LINKS = 8;
  localparam int unsigned TIMEOUT_MAX = 1;
  localparam int unsigned BOUND = 20;
  localparam int unsigned ROW = REPLAY_ROW_WIDTH;

  typedef struct packed {
    logic [31:0] accepted;
    logic [31:0] naks;
    logic [31:0] timeouts;
    logic [31:0] replays;
    logic [31:0] limit_hits;
    logic [31:0] replayed_flits;
    logic [31:0] retrains;
    logic [31:0] quiet_busy;
    logic [5:0]  max_stall;
  } counts_t;

  logic clk;
  logic rst_n;

  // inputs of each link
  logic [LINKS-1:0] link_ready;
  logic [LINKS-1:0] data_start;
  logic [LINKS-1:0] data_beat1;
  logic [LINKS-1:0] replay_start;
  logic [1:0] pieces[LINKS];
  logic [ROW-1:0] row[LINKS];
  logic [LINKS-1:0] resume;
  logic [15:0] replay_timeout[LINKS];
  logic [3:0] replay_limit[LINKS];
  logic [LINKS-1:0] faults;
  logic [LINKS-1:0] fwd_lose;
  logic [LINKS-1:0] fwd_corrupt;
  logic [LINKS-1:0] fwd_deliver;
  logic [LINKS-1:0] rsp_emit;
  logic [LINKS-1:0] rev_lose;
  logic [LINKS-1:0] rev_deliver;

  // state of each link that the rules depend on
  logic [LINKS-1:0] started;
  logic [LINKS-1:0] beat1;
  logic [LINKS-1:0] replay_beat1;
  logic [LINKS-1:0] window_full;
  logic [LINKS-1:0] replay_pending;
  logic [LINKS-1:0] replay_ready;
  counts_t counts[LINKS];

  // faults end once in a property module and never return, so several links
  // run side by side to reach that end more than once per seed
  for (genvar k = 0; k < LINKS; k++) begin : g_link
    counts_t link_counts;

    bl_gbn_props #(
      .TIMEOUT_MAX(TIMEOUT_MAX),
      .BOUND      (BOUND)
    ) u_props (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_link_ready    (link_ready[k]),
      .i_data_start    (data_start[k]),
      .i_data_beat1    (data_beat1[k]),
      .i_replay_start  (replay_start[k]),
      .i_pieces        (pieces[k]),
      .i_row           (row[k]),
      .i_resume        (resume[k]),
      .i_replay_timeout(replay_timeout[k]),
      .i_replay_limit  (replay_limit[k]),
      .i_faults        (faults[k]),
      .i_fwd_lose      (fwd_lose[k]),
      .i_fwd_corrupt   (fwd_corrupt[k]),
      .i_fwd_deliver   (fwd_deliver[k]),
      .i_rsp_emit      (rsp_emit[k]),
      .i_rev_lose      (rev_lose[k]),
      .i_rev_deliver   (rev_deliver[k])
    );

    assign started[k] = u_props.started_r;
    assign beat1[k] = u_props.beat1_r;
    assign replay_beat1[k] = u_props.replay_beat1_r;
    assign window_full[k] = u_props.o_window_full;
    assign replay_pending[k] = u_props.o_replay_pending;
    assign replay_ready[k] = u_props.o_replay_ready;

    // events as the assertions sample them
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        link_counts <= '0;
      end else begin
        link_counts.accepted <= link_counts.accepted + 32'(u_props.accept);
        link_counts.naks <= link_counts.naks + 32'(u_props.peer_ack_valid && u_props.peer_nak);
        link_counts.timeouts <= link_counts.timeouts
            + 32'(u_props.u_dut.timer_expired && !resume[k]);
        link_counts.replays <= link_counts.replays + 32'(u_props.u_dut.replay_go);
        link_counts.limit_hits <= link_counts.limit_hits + 32'(u_props.u_dut.limit_hit);
        link_counts.replayed_flits <= link_counts.replayed_flits + 32'(replay_start[k]);
        link_counts.retrains <= link_counts.retrains + 32'(u_props.u_dut.resume_ok);
        link_counts.quiet_busy <= link_counts.quiet_busy
            + 32'(u_props.quiet && !u_props.o_window_empty);
        if (u_props.stall_r > link_counts.max_stall) begin
          link_counts.max_stall <= u_props.stall_r;
        end
      end
    end

    assign counts[k] = link_counts;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // percent chance
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // per-link phases: load, fault rate and ack rate change over the run, and
  // faults end for good at a cycle drawn per link
  int unsigned cycle;
  int unsigned quiet_from[LINKS];
  int unsigned load[LINKS];
  int unsigned fault_rate[LINKS];
  int unsigned emit_rate[LINKS];
  int unsigned link_down[LINKS];

  function automatic int unsigned draw_fault_rate();
    case ($urandom % 5)
      0, 1: return 0;
      2: return 2;
      3: return 10;
      default: return 40;
    endcase
  endfunction

  task automatic draw_settings(input int unsigned k);
    quiet_from[k] = CYCLES / 10 + $urandom % (CYCLES * 7 / 10);
    load[k] = 50;
    fault_rate[k] = draw_fault_rate();
    emit_rate[k] = 30;
    link_down[k] = 0;
    replay_timeout[k] = 16'($urandom % (TIMEOUT_MAX + 1));
    replay_limit[k] = chance(50) ? 4'(1 + $urandom % 2) : 4'(1 + $urandom % 15);
  endtask

  // one cycle of a link, drawn after the clock edge from its state
  task automatic draw_link(input int unsigned k);
    logic quiet;
    logic can_start;

    if (chance(1)) begin
      load[k] = $urandom % 101;
    end
    if (chance(1)) begin
      fault_rate[k] = draw_fault_rate();
    end
    if (chance(1)) begin
      emit_rate[k] = $urandom % 101;
    end

    faults[k] = cycle < quiet_from[k];
    quiet = started[k] && !faults[k];

    if (link_down[k] != 0) begin
      link_down[k]--;
    end else if (chance(fault_rate[k]) && chance(5)) begin
      link_down[k] = 1 + $urandom % 30;
    end
    link_ready[k] = quiet || link_down[k] == 0;
    resume[k] = !quiet && started[k] && chance(fault_rate[k]) && chance(3);

    can_start = started[k] && link_ready[k] && !beat1[k] && !resume[k];
    if (quiet) begin
      replay_start[k] = replay_ready[k] && !beat1[k];
    end else begin
      replay_start[k] = can_start && replay_ready[k] && !chance(fault_rate[k]);
    end
    data_start[k] = can_start && !replay_start[k] && !window_full[k] && !replay_pending[k]
        && chance(load[k]);
    data_beat1[k] = beat1[k] && !replay_beat1[k];
    pieces[k] = 2'(1 + $urandom % 3);
    for (int word = 0; word < ROW / 32; word++) begin
      row[k][word*32+:32] = $urandom;
    end

    // drawn also while quiet, where the property module must ignore them
    fwd_lose[k] = chance(fault_rate[k]);
    fwd_corrupt[k] = chance(fault_rate[k]);
    fwd_deliver[k] = !chance(fault_rate[k]);
    rev_lose[k] = chance(fault_rate[k]);
    rev_deliver[k] = !chance(fault_rate[k]);
    rsp_emit[k] = chance(emit_rate[k]);
  endtask

  function automatic string describe(input counts_t counts);
    return {
      $sformatf(
        "%0d accepted, %0d naks, %0d timeouts, %0d replays, %0d limit hits, ",
        counts.accepted,
        counts.naks,
        counts.timeouts,
        counts.replays,
        counts.limit_hits
      ),
      $sformatf(
        "%0d replayed flits, %0d retrains, %0d busy quiet cycles, longest stall %0d",
        counts.replayed_flits,
        counts.retrains,
        counts.quiet_busy,
        counts.max_stall
      )
    };
  endfunction

  task automatic draw_cycle();
    for (int unsigned k = 0; k < LINKS; k++) begin
      draw_link(k);
    end
  endtask

  initial begin
    int unsigned seed;
    counts_t total;
    logic reached;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    for (int unsigned k = 0; k < LINKS; k++) begin
      draw_settings(k);
    end
    rst_n = 1'b0;
    draw_cycle();
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    draw_cycle();

    repeat (CYCLES) begin
      @(posedge clk);
      @(negedge clk);
      cycle++;
      draw_cycle();
    end
    @(posedge clk);
    @(negedge clk);

    total   = '0;
    reached = 1'b1;
    for (int unsigned k = 0; k < LINKS; k++) begin
      $display("link %0d, timeout %0d, limit %0d, quiet from %0d: %s", k, replay_timeout[k],
               replay_limit[k], quiet_from[k], describe(counts[k]));
      total.accepted += counts[k].accepted;
      total.naks += counts[k].naks;
      total.timeouts += counts[k].timeouts;
      total.replays += counts[k].replays;
      total.limit_hits += counts[k].limit_hits;
      total.replayed_flits += counts[k].replayed_flits;
      total.retrains += counts[k].retrains;
      total.quiet_busy += counts[k].quiet_busy;
      if (counts[k].max_stall > total.max_stall) begin
        total.max_stall = counts[k].max_stall;
      end
      reached &= counts[k].accepted != 0 && counts[k].quiet_busy != 0;
    end

    $display("seed %0d: %s", seed, describe(total));
    if (!reached || total.naks == 0 || total.timeouts == 0 || total.replays == 0
        || total.limit_hits == 0 || total.replayed_flits == 0 || total.retrains == 0) begin
      $display("TEST FAILED: the stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
