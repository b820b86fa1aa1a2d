module bl_rxbuf_alloc #(
    parameter  int unsigned NUM_PORTS  = bl_pkg::NUM_CHANNELS,
    parameter  int unsigned RX_SLOTS   = bl_pkg::RX_SLOTS,
    localparam int unsigned NUM_BANKS  = bl_pkg::RXBUF_DATA_BANKS,
    localparam int unsigned NUM_LANES  = bl_pkg::EGRESS_LANES,
    localparam int unsigned SLOT_WIDTH = $clog2(RX_SLOTS),
    localparam int unsigned WORD_WIDTH = $clog2(NUM_BANKS)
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
    input  logic                                 i_end_block,
    output logic [NUM_PORTS-1:0]                 o_grant,

    output logic [NUM_BANKS-1:0]                 o_bank_rd_en,
    output logic [NUM_BANKS-1:0][SLOT_WIDTH-1:0] o_bank_rd_addr,

    output logic [NUM_LANES-1:0][      NUM_PORTS-1:0] o_lane_port,
    output logic [NUM_LANES-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] o_lane_from_bottom,
    output logic [NUM_LANES-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] o_lane_from_middle,
    output logic [NUM_LANES-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] o_lane_from_top,
    output logic [NUM_LANES-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] o_lane_rotate,

    output logic                  o_end_valid,
    output logic [NUM_PORTS-1:0]  o_end_port,
    output logic [SLOT_WIDTH-1:0] o_end_slot
);

  import bl_pkg::*;

  localparam int unsigned PORT_WIDTH = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned LANE_WIDTH = $clog2(NUM_LANES);

  logic [PORT_WIDTH-1:0]                 port_rot_r;
  logic [LANE_WIDTH-1:0]                 lane_rot_r;

  // lane candidates
  logic [ NUM_LANES-1:0][ NUM_PORTS-1:0] lane_req;
  logic [ NUM_LANES-1:0][ NUM_PORTS-1:0] pick;
  logic [ NUM_LANES-1:0]                 cand;
  logic [ NUM_LANES-1:0]                 high;
  logic [ NUM_LANES-1:0]                 two;
  logic [ NUM_LANES-1:0]                 is_end;
  logic [ NUM_LANES-1:0][SLOT_WIDTH-1:0] slot;
  logic [ NUM_LANES-1:0][           2:0] shift;
  logic [ NUM_LANES-1:0]                 bottom;
  logic [ NUM_LANES-1:0]                 top;
  logic [ NUM_LANES-1:0]                 granted;
  logic [ NUM_PORTS-1:0]                 from_rot;

  // first set bit of a vector
  function automatic logic [NUM_PORTS-1:0] first_one(input logic [NUM_PORTS-1:0] vector);
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      first_one[p] = vector[p] && !seen;
      seen = seen || vector[p];
    end
  endfunction

  // round-robin pick starting at the rotating pointer
  function automatic logic [NUM_PORTS-1:0] rr_pick(input logic [NUM_PORTS-1:0] req,
                                                   input logic [NUM_PORTS-1:0] upper_mask);
    logic [NUM_PORTS-1:0] upper;
    upper = req & upper_mask;
    return (upper != '0) ? first_one(upper) : first_one(req);
  endfunction

  // start words served by a lane: 2l and 2l+1, and word 6 alone on lane 3
  function automatic logic lane_serves(input int unsigned lane, input logic [WORD_WIDTH-1:0] word);
    return 32'(word) >> 1 == lane;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rot_r <= '0;
      lane_rot_r <= '0;
    end else begin
      port_rot_r <= (32'(port_rot_r) == NUM_PORTS - 1) ? '0 : port_rot_r + 1'b1;
      lane_rot_r <= lane_rot_r + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      from_rot[p] = 32'(port_rot_r) <= p;
    end
  end

  // one candidate port per lane
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        lane_req[l][p] = i_req[p] && lane_serves(l, i_word[p]) && !i_flush;
      end
      pick[l] = rr_pick(lane_req[l], from_rot);
      cand[l] = |lane_req[l];
      high[l] = 1'b0;
      two[l] = 1'b0;
      is_end[l] = 1'b0;
      slot[l] = '0;
      shift[l] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pick[l][p]) begin
          high[l]  = high[l] | i_word[p][0];
          two[l]   = two[l] | i_two[p];
          is_end[l] = is_end[l] | i_end[p];
          slot[l]  = slot[l] | i_slot[p];
          shift[l] = shift[l] | i_shift[p];
        end
      end
    end
  end

  // Lane l shares bank 2l with lane l-1 and bank 2l+2 with lane l+1 (bank 0
  // for lane 3). A lane takes its bottom bank when it starts at word 2l, and
  // its top bank when it starts at 2l+1, or at word 6, and needs a second word.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      bottom[l] = !high[l];
      top[l] = (high[l] || l == NUM_LANES - 1) && two[l];
    end
  end

  // lanes granted in rotating order
  // At most one granted beat ends a segment, so one slot is released per cycle.
  always_comb begin
    logic end_used;
    logic [LANE_WIDTH-1:0] lane;
    logic [LANE_WIDTH-1:0] prev;
    logic [LANE_WIDTH-1:0] next;
    granted  = '0;
    end_used = 1'b0;
    for (int i = 0; i < NUM_LANES; i++) begin
      lane = lane_rot_r + LANE_WIDTH'(i);
      prev = lane - 1'b1;
      next = lane + 1'b1;
      if (cand[lane] && !(is_end[lane] && (end_used || i_end_block))
          && !(granted[prev] && top[prev] && bottom[lane])
          && !(granted[next] && top[lane] && bottom[next])) begin
        granted[lane] = 1'b1;
        end_used = end_used | is_end[lane];
      end
    end
  end

  always_comb begin
    o_grant = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      o_grant = o_grant | (pick[l] & {NUM_PORTS{granted[l]}});
    end
  end

  // bank reads
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      int unsigned prev;
      prev = (l + NUM_LANES - 1) % NUM_LANES;
      if (l < NUM_LANES - 1) begin
        o_bank_rd_en[2*l+1] = granted[l] && (high[l] || two[l]);
        o_bank_rd_addr[2*l+1] = slot[l];
      end
      o_bank_rd_en[2*l] = (granted[l] && bottom[l]) || (granted[prev] && top[prev]);
      o_bank_rd_addr[2*l] = (granted[prev] && top[prev]) ? slot[prev] : slot[l];
    end
  end

  // end of segment
  always_comb begin
    o_end_valid = 1'b0;
    o_end_port = '0;
    o_end_slot = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (granted[l] && is_end[l]) begin
        o_end_valid = 1'b1;
        o_end_port  = o_end_port | pick[l];
        o_end_slot  = o_end_slot | slot[l];
      end
    end
  end

  // lane selects for the read data, decoded here so the lanes get them from flops
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < AXIS_KEEP_WIDTH; k++) begin
        o_lane_from_bottom[l][k] <= !high[l] && 3'(k) >= shift[l];
        o_lane_from_middle[l][k] <= high[l] ? 3'(k) >= shift[l] : 3'(k) < shift[l];
        o_lane_from_top[l][k] <= high[l] && 3'(k) < shift[l];
        o_lane_rotate[l][k] <= shift[l] == 3'(k);
      end
    end
    if (!i_rst_n) begin
      o_lane_port <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        o_lane_port[l] <= granted[l] ? pick[l] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(granted & is_end));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_pick_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick[l]));

    a_shared_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(granted[l] && top[l] && granted[(l+1)%NUM_LANES] && bottom[(l+1)%NUM_LANES]))
    else $error("bl_rxbuf_alloc: bank %0d given to two lanes", (2 * l + 2) % NUM_BANKS);
  end
`endif

endmodule
