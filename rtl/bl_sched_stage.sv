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
  input logic                             i_grant_charged,
  input logic [bl_pkg::SEG_LEN_WIDTH-1:0] i_grant_length,
  input logic [         NUM_CHANNELS-1:0] i_desc_valid,

  input  logic                     i_write_wait,
  input  logic [CHANNEL_WIDTH-1:0] i_write_channel,
  output logic                     o_write_go,

  output logic [      NUM_CHANNELS-1:0] o_onehot,
  output logic                          o_busy,
  output logic                          o_step_due,
  input  logic [bl_pkg::RATE_WIDTH-1:0] i_rate,
  input  logic [      NUM_CHANNELS-1:0] i_rated,

  input bl_pkg::credit_vec_t i_peer_credit,
  input bl_pkg::limits_t     i_peer_limits,

  output logic [NUM_CHANNELS-1:0] o_reserved_ok,
  output logic [NUM_CHANNELS-1:0] o_cap_ok,
  output logic [NUM_CHANNELS-1:0] o_positive
);

  import bl_pkg::*;

  localparam int unsigned RESERVED_WIDTH = RESERVE_WIDTH;
  localparam int unsigned POOL_WIDTH = $clog2(RX_SLOTS);
  localparam int unsigned DEFICIT_WIDTH = RATE_WIDTH + 1;
  localparam int unsigned WIRE_MAX = SEG_MAX_BYTES + SEG_HDR_BYTES;
  localparam int unsigned PERIOD_WIDTH = 8;
  localparam int unsigned SLOT_WIDTH = PERIOD_WIDTH - $clog2(MAX_CHANNELS);
  localparam int unsigned SCAN_WAIT = 8;
  localparam int unsigned WAIT_WIDTH = $clog2(SCAN_WAIT);
  localparam logic [POOL_WIDTH-1:0] POOL_MAX = '1;
  localparam logic signed [DEFICIT_WIDTH-1:0] DEFICIT_KEEP = DEFICIT_WIDTH'(WIRE_MAX);
  localparam logic signed [DEFICIT_WIDTH-1:0] DEFICIT_LOW = -DEFICIT_WIDTH'(WIRE_MAX - 1);
  localparam logic signed [DEFICIT_WIDTH-1:0] DEFICIT_HIGH = DEFICIT_WIDTH'(RATE_CAP + WIRE_MAX);

  typedef struct packed {
    logic [RESERVED_WIDTH-1:0] sent_reserved;
    logic [POOL_WIDTH-1:0] sent_pool;
    logic [DEFICIT_WIDTH-1:0] deficit;
  } entry_t;

  // grant of the previous cycle
  logic grant_r;
  logic [CHANNEL_WIDTH-1:0] channel_r;
  logic pool_r;
  logic charged_r;
  logic [SEG_LEN_WIDTH-1:0] length_r;

  // refill slots, one channel every 16 cycles of the 256-cycle period
  logic [PERIOD_WIDTH-1:0] period_r;
  logic [PERIOD_WIDTH-SLOT_WIDTH-1:0] slot;
  logic refill_due;
  logic refill_wait_r;
  logic refill_urgent;
  logic refill_step;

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

  // deficit
  logic charge;
  logic signed [DEFICIT_WIDTH-1:0] deficit;
  logic signed [DEFICIT_WIDTH-1:0] kept;
  logic signed [DEFICIT_WIDTH-1:0] addend_a;
  logic signed [DEFICIT_WIDTH-1:0] addend_b;
  logic signed [DEFICIT_WIDTH-1:0] deficit_nxt;
  logic positive_nxt;
  logic [NUM_CHANNELS-1:0] positive_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      grant_r <= 1'b0;
      channel_r <= '0;
      pool_r <= 1'b0;
      charged_r <= 1'b0;
      length_r <= '0;
    end else begin
      grant_r <= i_grant;
      if (i_grant) begin
        channel_r <= i_grant_channel;
        pool_r <= i_grant_pool;
        charged_r <= i_grant_charged;
        length_r <= i_grant_length;
      end
    end
  end

  // a refill takes a free stage cycle and stops stream picks only from the
  // middle of its 16-cycle slot, so the slot number still names its channel
  // when the stage gets to it. Rate-zero channels are skipped to leave their
  // cycles to the scan, because their next refill with a rate clamps the
  // deficit in the same way.
  assign slot = period_r[PERIOD_WIDTH-1:SLOT_WIDTH];
  assign refill_urgent = refill_wait_r && period_r[SLOT_WIDTH-1];
  assign refill_due = period_r[SLOT_WIDTH-1:0] == '0 && 32'(slot) < NUM_CHANNELS
      && i_rated[CHANNEL_WIDTH'(slot)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r <= '0;
      refill_wait_r <= 1'b0;
    end else begin
      period_r <= period_r + PERIOD_WIDTH'(1);
      if (refill_due) begin
        refill_wait_r <= 1'b1;
      end else if (refill_step) begin
        refill_wait_r <= 1'b0;
      end
    end
  end

  // the last grant is booked first, then a waiting rate write, then the stage
  // follows the last channel while it has segments, unless a scan step or a
  // refill is overdue, then refills and otherwise scans
  assign scan_due = wait_r == WAIT_WIDTH'(SCAN_WAIT - 1);
  assign follow   = i_desc_valid[channel_r] && !scan_due && !refill_urgent;

  always_comb begin
    o_write_go  = 1'b0;
    refill_step = 1'b0;
    scan_step   = 1'b0;
    if (grant_r) begin
      index = channel_r;
    end else if (i_write_wait) begin
      index = i_write_channel;
      o_write_go = 1'b1;
    end else if (follow) begin
      index = channel_r;
    end else if (refill_wait_r) begin
      index = CHANNEL_WIDTH'(slot);
      refill_step = 1'b1;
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

  assign o_onehot   = index_onehot;
  assign o_busy     = grant_r;
  assign o_step_due = scan_due || refill_urgent;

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
    entry_nxt.deficit = deficit_nxt;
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

  // both flags of another granted channel drop until the stage books it, so
  // its next grant cannot fall back on pool credit while reserved credit is free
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
          reserved_ok_r[c] <= 1'b0;
          cap_ok_r[c] <= 1'b0;
        end
      end
    end
  end

  assign o_reserved_ok = reserved_ok_r;
  assign o_cap_ok = cap_ok_r;

  // one adder refills the deficit with the rate, keeping at most one segment's
  // wire bytes of the old deficit, or charges a booked grant its wire bytes
  assign charge = grant_r && charged_r;
  assign deficit = entry.deficit;
  assign kept = (deficit > DEFICIT_KEEP) ? DEFICIT_KEEP : deficit;
  assign addend_a = refill_step ? DEFICIT_WIDTH'(i_rate) : deficit;

  always_comb begin
    addend_b = '0;
    if (refill_step) begin
      addend_b = kept;
    end else if (charge) begin
      addend_b = -(DEFICIT_WIDTH'(length_r) + DEFICIT_WIDTH'(SEG_HDR_BYTES));
    end
  end

  assign deficit_nxt = addend_a + addend_b;

  // a charged grant of the same channel in this cycle may take up to one
  // segment's wire bytes more
  assign positive_nxt = (same_grant && i_grant_charged) ? deficit_nxt > DEFICIT_KEEP : deficit_nxt > 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      positive_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (index_onehot[c]) begin
          positive_r[c] <= positive_nxt;
        end
      end
    end
  end

  assign o_positive = positive_r;

  // channel table, written only for the booked grant and the refill and
  // cleared through the shared write value
  assign entry_write = (!i_rst_n || i_flush) ? '0 : entry_nxt;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_table
    logic   gate_clk;
    logic   gate_en;
    entry_t value_r;

    assign gate_en = !i_rst_n || i_flush || (grant_r && channel_r == CHANNEL_WIDTH'(c))
        || (refill_step && slot == $bits(slot)'(c));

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
  a_charged_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant && i_grant_charged |-> positive_r[i_grant_channel]);
  a_table_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r |-> index == channel_r);
  a_scan_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_due && !grant_r |-> scan_step || o_write_go || refill_step);
  a_refill_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_due |-> !refill_wait_r);
  a_deficit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    charge || refill_step |-> deficit_nxt >= DEFICIT_LOW && deficit_nxt <= DEFICIT_HIGH);
`endif

endmodule
