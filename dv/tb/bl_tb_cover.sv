module bl_tb_cover (
  input logic i_clk,
  input logic [1:0] i_rst_n,
  input logic i_psel[2],
  input logic i_penable[2],
  input logic i_pwrite[2],
  input logic [11:0] i_paddr[2],
  input logic i_pready[2],
  input logic [31:0] i_prdata[2],
  input logic i_pslverr[2],
  input logic [2:0] i_link_state[2]
);

  import bl_tb_pkg::*;

  localparam logic [2:0] STATE_ACTIVE = 3'd3;
  localparam logic [2:0] STATE_LP = 3'd5;
  localparam logic [11:0] REG_RATE_FIRST = 12'h080;
  localparam logic [11:0] REG_RATE_LAST = 12'h0BC;
  localparam logic [11:0] REG_CNT_DUP_FLIT = 12'h108;
  localparam logic [11:0] REG_CNT_PEER_RESET = 12'h11C;
  localparam logic [11:0] REG_CNT_TUNNEL_TIMEOUT = 12'h120;
  localparam logic [11:0] REG_CNT_TIME_DROPPED = 12'h128;
  localparam int POOL_CLASS = 16;

  // the credit view is trusted only once both INIT vectors of a fresh start have passed
  localparam int SETTLE_CYCLES = 300;

  // start low, because the covers sample them before the first clock edge that writes them
  logic close_last = 1'b0;
  logic close_null_last = 1'b0;
  logic close_full = 1'b0;
  logic close_hold = 1'b0;
  logic nak = 1'b0;
  logic replay = 1'b0;
  logic duplicate = 1'b0;
  logic peer_reset = 1'b0;
  logic lp_entry = 1'b0;
  logic lp_wake = 1'b0;
  logic tunnel_timeout = 1'b0;
  logic pool_exhausted = 1'b0;
  logic admission_refused = 1'b0;
  logic time_dropped = 1'b0;

  longint seen_close[2][4] = '{default: 0};
  longint seen_nak[2] = '{default: 0};
  longint seen_replay[2] = '{default: 0};
  logic [2:0] state_previous[2] = '{default: 3'd0};
  int active_cycles = 0;

  function automatic bit counter_read(int d, logic [11:0] address);
    return i_rst_n[d] && i_psel[d] && i_penable[d] && i_pready[d] && !i_pwrite[d] && !i_pslverr[d] &&
           i_paddr[d] == address && i_prdata[d] != '0;
  endfunction

  // pool slots the sender has spent and the receiver has not yet advertised as freed
  function automatic bit pool_full(int d);
    int used = 0;
    if (monitor[d] == null || monitor[1-d] == null || monitor[1-d].init_pool == 0) return 1'b0;
    for (int c = 0; c < NUM_PORTS; c++) begin
      int spent = (monitor[d].sent_class[POOL_CLASS+c] - monitor[1-d].freed_advertised[POOL_CLASS+c]) % 256;
      if (spent < 0) spent += 256;
      if (spent > monitor[1-d].init_pool) return 1'b0;
      used += spent;
    end
    return used >= monitor[1-d].init_pool;
  endfunction

  always @(posedge i_clk) begin
    close_last <= 1'b0;
    close_null_last <= 1'b0;
    close_full <= 1'b0;
    close_hold <= 1'b0;
    nak <= 1'b0;
    replay <= 1'b0;
    duplicate <= 1'b0;
    peer_reset <= 1'b0;
    lp_entry <= 1'b0;
    lp_wake <= 1'b0;
    tunnel_timeout <= 1'b0;
    pool_exhausted <= 1'b0;
    admission_refused <= 1'b0;
    time_dropped <= 1'b0;

    if (i_link_state[0] == STATE_ACTIVE && i_link_state[1] == STATE_ACTIVE) active_cycles++;
    else active_cycles = 0;

    for (int d = 0; d < 2; d++) begin
      // wire monitor counts
      if (monitor[d] != null) begin
        if (monitor[d].close_count[CLOSE_LAST] != seen_close[d][CLOSE_LAST]) close_last <= 1'b1;
        if (monitor[d].close_count[CLOSE_NULL_LAST] != seen_close[d][CLOSE_NULL_LAST]) close_null_last <= 1'b1;
        if (monitor[d].close_count[CLOSE_FULL] != seen_close[d][CLOSE_FULL]) close_full <= 1'b1;
        if (monitor[d].close_count[CLOSE_HOLD] != seen_close[d][CLOSE_HOLD]) close_hold <= 1'b1;
        if (monitor[d].nak_flits != seen_nak[d]) nak <= 1'b1;
        if (monitor[d].replayed_flits != seen_replay[d]) replay <= 1'b1;
        foreach (seen_close[d][k]) seen_close[d][k] = monitor[d].close_count[k];
        seen_nak[d] = monitor[d].nak_flits;
        seen_replay[d] = monitor[d].replayed_flits;
      end
      if (active_cycles > SETTLE_CYCLES && pool_full(d)) pool_exhausted <= 1'b1;

      // link state port
      if (i_rst_n[d] && i_link_state[d] == STATE_LP && state_previous[d] != STATE_LP) lp_entry <= 1'b1;
      if (i_rst_n[d] && i_link_state[d] == STATE_ACTIVE && state_previous[d] == STATE_LP) lp_wake <= 1'b1;
      state_previous[d] = i_link_state[d];

      // register reads and refused writes
      if (counter_read(d, REG_CNT_DUP_FLIT)) duplicate <= 1'b1;
      if (counter_read(d, REG_CNT_PEER_RESET)) peer_reset <= 1'b1;
      if (counter_read(d, REG_CNT_TUNNEL_TIMEOUT)) tunnel_timeout <= 1'b1;
      if (counter_read(d, REG_CNT_TIME_DROPPED)) time_dropped <= 1'b1;
      if (i_rst_n[d] && i_psel[d] && i_penable[d] && i_pready[d] && i_pwrite[d] && i_pslverr[d] &&
          i_paddr[d] >= REG_RATE_FIRST && i_paddr[d] <= REG_RATE_LAST)
        admission_refused <= 1'b1;
    end
  end

  c_close_last : cover property (@(posedge i_clk) close_last);
  c_close_null_last : cover property (@(posedge i_clk) close_null_last);
  c_close_full : cover property (@(posedge i_clk) close_full);
  c_close_hold : cover property (@(posedge i_clk) close_hold);
  c_nak : cover property (@(posedge i_clk) nak);
  c_replay : cover property (@(posedge i_clk) replay);
  c_duplicate : cover property (@(posedge i_clk) duplicate);
  c_peer_reset : cover property (@(posedge i_clk) peer_reset);
  c_lp_entry : cover property (@(posedge i_clk) lp_entry);
  c_lp_wake : cover property (@(posedge i_clk) lp_wake);
  c_tunnel_timeout : cover property (@(posedge i_clk) tunnel_timeout);
  c_pool_exhausted : cover property (@(posedge i_clk) pool_exhausted);
  c_admission_refused : cover property (@(posedge i_clk) admission_refused);
  c_time_dropped : cover property (@(posedge i_clk) time_dropped);

endmodule
