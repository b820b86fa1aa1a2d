module bl_rxbuf_alloc #(
    parameter  int unsigned NUM_PORTS  = bl_pkg::NUM_CHANNELS,
    parameter  int unsigned NUM_BANKS  = bl_pkg::RXBUF_DATA_BANKS,
    parameter  int unsigned NUM_LANES  = bl_pkg::EGRESS_LANES,
    localparam int unsigned BANK_WIDTH = $clog2(NUM_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_PORTS-1:0]                 i_req,
    input  logic [NUM_PORTS-1:0][BANK_WIDTH-1:0] i_bank,
    output logic [NUM_PORTS-1:0]                 o_grant,
    output logic [NUM_BANKS-1:0]                 o_bank_grant,
    output logic [NUM_BANKS-1:0][ NUM_PORTS-1:0] o_bank_port,
    output logic [NUM_LANES-1:0][ NUM_BANKS-1:0] o_lane_bank,

    input  logic [NUM_PORTS-1:0] i_start_req,
    output logic [NUM_PORTS-1:0] o_start_grant
);

  import bl_pkg::*;

  localparam int unsigned PORT_WIDTH = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned LANE_WIDTH = $clog2(NUM_LANES);
  localparam int unsigned LANE_COUNT_WIDTH = $clog2(NUM_LANES + 1);

  logic [PORT_WIDTH-1:0]                port_rot_r;
  logic [BANK_WIDTH-1:0]                bank_rot_r;
  logic [ NUM_BANKS-1:0][NUM_PORTS-1:0] bank_req;
  logic [ NUM_BANKS-1:0][NUM_PORTS-1:0] bank_winner;
  logic [ NUM_BANKS-1:0]                bank_busy;

  // round-robin pick starting at the rotating pointer
  function automatic logic [NUM_PORTS-1:0] rr_pick(input logic [NUM_PORTS-1:0] req,
                                                   input logic [PORT_WIDTH-1:0] rot);
    logic [NUM_PORTS-1:0] upper;
    upper = req & ~((NUM_PORTS'(1) << rot) - 1'b1);
    if (upper != '0) begin
      return upper & (~upper + 1'b1);
    end
    return req & (~req + 1'b1);
  endfunction

  // rotating pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rot_r <= '0;
      bank_rot_r <= '0;
    end else begin
      port_rot_r <= (32'(port_rot_r) == NUM_PORTS - 1) ? '0 : port_rot_r + 1'b1;
      bank_rot_r <= (32'(bank_rot_r) == NUM_BANKS - 1) ? '0 : bank_rot_r + 1'b1;
    end
  end

  // one port per bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        bank_req[b][p] = i_req[p] && 32'(i_bank[p]) == b;
      end
      bank_winner[b] = rr_pick(bank_req[b], port_rot_r);
      bank_busy[b]   = |bank_req[b];
    end
  end

  // first banks in rotating order get the lanes
  always_comb begin
    logic [LANE_COUNT_WIDTH-1:0] lanes_used;
    int unsigned bank;
    lanes_used   = '0;
    o_bank_grant = '0;
    o_lane_bank  = '0;
    for (int unsigned i = 0; i < NUM_BANKS; i++) begin
      bank = 32'(bank_rot_r) + i;
      if (bank >= NUM_BANKS) begin
        bank = bank - NUM_BANKS;
      end
      if (bank_busy[bank] && 32'(lanes_used) < NUM_LANES) begin
        o_bank_grant[bank] = 1'b1;
        o_lane_bank[LANE_WIDTH'(lanes_used)][bank] = 1'b1;
        lanes_used = lanes_used + 1'b1;
      end
    end
  end

  always_comb begin
    o_grant = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_port[b] = o_bank_grant[b] ? bank_winner[b] : '0;
      o_grant = o_grant | o_bank_port[b];
    end
  end

  assign o_start_grant = rr_pick(i_start_req, port_rot_r);

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_lane_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_bank_grant) <= NUM_LANES);

  a_start_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_start_grant));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_bank_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bank_port[b]));
  end
`endif

endmodule
