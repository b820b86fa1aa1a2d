module bl_sched_stage #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned RX_SLOTS = bl_pkg::RX_SLOTS,
  localparam int unsigned CHANNEL_WIDTH = $clog2(NUM_CHANNELS)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,
  input logic i_link_active,

  input logic                             i_grant,
  input logic [        CHANNEL_WIDTH-1:0] i_grant_channel,
  input logic [         NUM_CHANNELS-1:0] i_grant_onehot,
  input logic                             i_grant_pool,
  input logic                             i_grant_rated,
  input logic                             i_grant_visit,
  input logic [bl_pkg::SEG_LEN_WIDTH-1:0] i_grant_length,
  input logic [         NUM_CHANNELS-1:0] i_desc_valid,

  input  logic                     i_write_wait,
  input  logic [CHANNEL_WIDTH-1:0] i_write_channel,
  output logic                     o_write_go,

  output logic [     CHANNEL_WIDTH-1:0] o_channel,
  output logic [      NUM_CHANNELS-1:0] o_onehot,
  output logic                          o_busy,
  output logic                          o_scan_due,
  input  logic [bl_pkg::RATE_WIDTH-1:0] i_rate,

  input bl_pkg::credit_vec_t i_peer_credit,
  input bl_pkg::limits_t     i_peer_limits,

  output logic [NUM_CHANNELS-1:0] o_reserved_ok,
  output logic [NUM_CHANNELS-1:0] o_cap_ok,
  output logic                    o_budget_ok
);

  import bl_pkg::*;

  localparam int unsigned RESERVED_WIDTH = RESERVE_WIDTH;
  localparam int unsigned POOL_WIDTH = $clog2(RX_SLOTS);
  localparam int unsigned BUDGET_WIDTH = RATE_WIDTH + 1;
  localparam int unsigned CARRY_WIDTH = $clog2(SEG_MAX_BYTES + SEG_HDR_BYTES + 1);
  localparam int unsigned SCAN_WAIT = 8;
  localparam int unsigned WAIT_WIDTH = $clog2(SCAN_WAIT);
  localparam logic [POOL_WIDTH-1:0] POOL_MAX = '1;
  localparam logic [CARRY_WIDTH-1:0] CARRY_MAX = '1;

  typedef struct packed {
    logic [RESERVED_WIDTH-1:0] sent_reserved;
    logic [POOL_WIDTH-1:0] sent_pool;
    logic [CARRY_WIDTH-1:0] carry;
  } entry_t;

  // grant of the previous cycle
  logic grant_r;
  logic [CHANNEL_WIDTH-1:0] channel_r;
  logic pool_r;
  logic rated_r;
  logic visit_r;
  logic [SEG_LEN_WIDTH-1:0] length_r;

  // channel choice
  logic [CHANNEL_WIDTH-1:0] scan_r;
  logic [WAIT_WIDTH-1:0] wait_r;
  logic scan_due;
  logic follow;
  logic scan_step;
  logic [CHANNEL_WIDTH-1:0] index;
  logic [NUM_CHANNELS-1:0] index_onehot;

  // selected channel state
  entry_t [NUM_CHANNELS-1:0] table_r;
  entry_t entry;
  entry_t entry_nxt;
  entry_t entry_write;
  logic [RESERVED_WIDTH-1:0] reserve;
  logic [POOL_WIDTH-1:0] cap_limit;
  logic [RESERVED_WIDTH-1:0] returned_reserved;
  logic [POOL_WIDTH-1:0] returned_pool;
  logic [RESERVED_WIDTH-1:0] used_reserved;
  logic [POOL_WIDTH-1:0] used_pool;
  logic reserved_one;
  logic reserved_two;
  logic cap_one;
  logic cap_two;
  logic same_grant;
  logic reserved_nxt;
  logic cap_nxt;
  logic [NUM_CHANNELS-1:0] reserved_ok_r;
  logic [NUM_CHANNELS-1:0] cap_ok_r;

  // visit budget
  logic charge;
  logic [BUDGET_WIDTH-1:0] budget_r;
  logic [BUDGET_WIDTH-1:0] budget_first;
  logic [BUDGET_WIDTH-1:0] budget_run;
  logic [BUDGET_WIDTH-1:0] budget_nxt;
  logic [BUDGET_WIDTH-1:0] overdraw;
  logic [CARRY_WIDTH-1:0] carry_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      grant_r <= 1'b0;
      channel_r <= '0;
      pool_r <= 1'b0;
      rated_r <= 1'b0;
      visit_r <= 1'b0;
      length_r <= '0;
    end else begin
      grant_r <= i_grant;
      if (i_grant) begin
        channel_r <= i_grant_channel;
        pool_r <= i_grant_pool;
        rated_r <= i_grant_rated;
        visit_r <= i_grant_visit;
        length_r <= i_grant_length;
      end
    end
  end

  // the last grant is booked first, a waiting rate write next, then the stage
  // follows the last channel while it has segments and otherwise scans
  assign scan_due = wait_r == WAIT_WIDTH'(SCAN_WAIT - 1);
  assign follow   = i_desc_valid[channel_r] && !scan_due;

  always_comb begin
    o_write_go = 1'b0;
    scan_step  = 1'b0;
    if (grant_r) begin
      index = channel_r;
    end else if (i_write_wait) begin
      index = i_write_channel;
      o_write_go = 1'b1;
    end else if (follow) begin
      index = channel_r;
    end else begin
      index = scan_r;
      scan_step = 1'b1;
    end
  end

  assign index_onehot = NUM_CHANNELS'(1) << index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      scan_r <= '0;
      wait_r <= '0;
    end else if (scan_step) begin
      scan_r <= (scan_r == CHANNEL_WIDTH'(NUM_CHANNELS - 1)) ? '0 : scan_r + CHANNEL_WIDTH'(1);
      wait_r <= '0;
    end else if (!scan_due) begin
      wait_r <= wait_r + WAIT_WIDTH'(1);
    end
  end

  assign o_channel  = index;
  assign o_onehot   = index_onehot;
  assign o_busy     = grant_r;
  assign o_scan_due = scan_due;

  // credit left in the selected channel's two classes
  always_comb begin
    entry = '0;
    reserve = '0;
    returned_reserved = '0;
    returned_pool = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (index_onehot[c]) begin
        entry = entry | table_r[c];
        reserve = reserve | i_peer_limits.reserve[c];
        returned_reserved = returned_reserved
            | i_peer_credit[CC_RESERVED_BASE+c][RESERVED_WIDTH-1:0];
        returned_pool = returned_pool | i_peer_credit[CC_POOL_BASE+c][POOL_WIDTH-1:0];
      end
    end
  end

  assign cap_limit = (i_peer_limits.pool_cap > 8'(POOL_MAX)) ? POOL_MAX
      : POOL_WIDTH'(i_peer_limits.pool_cap);

  always_comb begin
    entry_nxt = entry;
    entry_nxt.sent_reserved = entry.sent_reserved + RESERVED_WIDTH'(grant_r && !pool_r);
    entry_nxt.sent_pool = entry.sent_pool + POOL_WIDTH'(grant_r && pool_r);
    entry_nxt.carry = carry_nxt;
  end

  assign used_reserved = entry_nxt.sent_reserved - returned_reserved;
  assign used_pool = entry_nxt.sent_pool - returned_pool;
  assign reserved_one = used_reserved < reserve;
  assign reserved_two = {1'b0, used_reserved} + 1'b1 < {1'b0, reserve};
  assign cap_one = used_pool < cap_limit;
  assign cap_two = {1'b0, used_pool} + 1'b1 < {1'b0, cap_limit};

  // a grant of the same channel in this cycle takes one more credit
  assign same_grant = i_grant && (i_grant_channel == index);
  assign reserved_nxt = (same_grant && !i_grant_pool) ? reserved_two : reserved_one;
  assign cap_nxt = (same_grant && i_grant_pool) ? cap_two : cap_one;

  // flags of other granted channels drop until the stage books them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || !i_link_active) begin
      reserved_ok_r <= '0;
      cap_ok_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (index_onehot[c]) begin
          reserved_ok_r[c] <= reserved_nxt;
          cap_ok_r[c] <= cap_nxt;
        end else if (i_grant_onehot[c]) begin
          if (i_grant_pool) begin
            cap_ok_r[c] <= 1'b0;
          end else begin
            reserved_ok_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  assign o_reserved_ok = reserved_ok_r;
  assign o_cap_ok = cap_ok_r;

  // the first charge of a visit adds the quantum less the carried overdraw, and
  // later charges have their own subtractor to keep the rate read off the path
  // to the continue decision
  assign charge = grant_r && rated_r;
  assign budget_first = BUDGET_WIDTH'(i_rate) - BUDGET_WIDTH'(entry.carry) - BUDGET_WIDTH'(length_r)
      - BUDGET_WIDTH'(SEG_HDR_BYTES);
  assign budget_run = budget_r - BUDGET_WIDTH'(length_r) - BUDGET_WIDTH'(SEG_HDR_BYTES);
  assign budget_nxt = visit_r ? budget_first : budget_run;
  assign overdraw = BUDGET_WIDTH'(0) - budget_nxt;

  always_comb begin
    carry_nxt = entry.carry;
    if (charge) begin
      if (!budget_nxt[BUDGET_WIDTH-1]) begin
        carry_nxt = '0;
      end else if (overdraw > BUDGET_WIDTH'(CARRY_MAX)) begin
        carry_nxt = CARRY_MAX;
      end else begin
        carry_nxt = CARRY_WIDTH'(overdraw);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      budget_r <= '0;
    end else if (charge) begin
      budget_r <= budget_nxt;
    end
  end

  // the charge of the last grant counts, so a visit overdraws by at most one segment
  assign o_budget_ok = charge ? !budget_run[BUDGET_WIDTH-1] : !budget_r[BUDGET_WIDTH-1];

  // channel table, written only for the booked grant and cleared through the
  // shared write value
  assign entry_write = (!i_rst_n || i_flush) ? '0 : entry_nxt;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_table
    logic   gate_clk;
    logic   gate_en;
    entry_t value_r;

    assign gate_en = !i_rst_n || i_flush || (grant_r && channel_r == CHANNEL_WIDTH'(c));

    bl_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     (gate_en),
      .i_test_en(1'b0),
      .o_gclk   (gate_clk)
    );

    always_ff @(posedge gate_clk) begin
      value_r <= entry_write;
    end

    assign table_r[c] = value_r;
  end

  // limit fields that other units use
  logic unused_limits;
  assign unused_limits = ^{
    i_peer_limits.lp_en,
    i_peer_limits.time_en,
    i_peer_limits.tunnel_en,
    i_peer_limits.tunnel_rsp_depth,
    i_peer_limits.tunnel_req_depth,
    i_peer_limits.pool
  };

`ifndef SYNTHESIS
  a_grant_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> (i_grant_pool ? cap_ok_r[i_grant_channel] : reserved_ok_r[i_grant_channel]));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> i_grant_onehot == (NUM_CHANNELS'(1) << i_grant_channel));
  a_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_grant |-> i_grant_onehot == '0);
  a_visit_rated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_visit |-> i_grant && i_grant_rated);
  a_table_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r |-> index == channel_r);
  a_scan_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_due && !grant_r |-> scan_step || o_write_go);
`endif

endmodule
