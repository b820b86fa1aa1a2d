module bl_sched_pool #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned RX_SLOTS = bl_pkg::RX_SLOTS,
  parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN,
  localparam int unsigned POOL_WIDTH = $clog2(RX_SLOTS)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  input bl_pkg::credit_vec_t i_peer_credit,
  input bl_pkg::limits_t     i_peer_limits,

  input  logic i_pool_pick,
  input  logic i_tun_req_pick,
  input  logic i_tun_rsp_pick,
  output logic o_pool_ok,
  output logic o_tun_req_ok,
  output logic o_tun_rsp_ok
);

  import bl_pkg::*;

  localparam int unsigned CHANNEL_WIDTH = $clog2(NUM_CHANNELS);
  localparam int unsigned DEPTH_WIDTH = $bits(i_peer_limits.tunnel_req_depth);
  localparam logic [POOL_WIDTH-1:0] POOL_MAX = '1;

  logic [CHANNEL_WIDTH-1:0] scan_r;
  logic [POOL_WIDTH-1:0] sample;
  logic [POOL_WIDTH-1:0] partial;
  logic [POOL_WIDTH-1:0] acc_r;
  logic [POOL_WIDTH-1:0] returned_r;
  logic [POOL_WIDTH-1:0] sent_r;
  logic [POOL_WIDTH-1:0] used;
  logic [POOL_WIDTH-1:0] pool_limit;
  logic pool_ok_r;

  // returned pool credit, summed one class per cycle
  always_comb begin
    sample = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (scan_r == CHANNEL_WIDTH'(c)) begin
        sample = sample | i_peer_credit[CC_POOL_BASE+c][POOL_WIDTH-1:0];
      end
    end
  end


  assign partial = acc_r + sample;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      scan_r <= '0;
      acc_r <= '0;
      returned_r <= '0;
    end else if (scan_r == CHANNEL_WIDTH'(NUM_CHANNELS - 1)) begin
      scan_r <= '0;
      acc_r <= '0;
      returned_r <= partial;
    end else begin
      scan_r <= scan_r + CHANNEL_WIDTH'(1);
      acc_r  <= partial;
    end
  end

  // pool in use, never below the true figure because every sample is older than now
  assign used = sent_r - returned_r;
  assign pool_limit = (i_peer_limits.pool > 8'(POOL_MAX)) ? POOL_MAX : POOL_WIDTH'(i_peer_limits.pool);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sent_r <= '0;
      pool_ok_r <= 1'b0;
    end else begin
      sent_r <= sent_r + POOL_WIDTH'(i_pool_pick);
      pool_ok_r <= i_pool_pick ? ({1'b0, used} + 1'b1 < {1'b0, pool_limit}) : (used < pool_limit);
    end
  end

  assign o_pool_ok = pool_ok_r;

  // tunnel request and response classes
  if (TUNNEL_EN) begin : g_tunnel
    logic [DEPTH_WIDTH-1:0] req_sent_r;
    logic [DEPTH_WIDTH-1:0] rsp_sent_r;
    logic [DEPTH_WIDTH-1:0] req_used;
    logic [DEPTH_WIDTH-1:0] rsp_used;
    logic req_ok_r;
    logic rsp_ok_r;

    assign req_used = req_sent_r - i_peer_credit[CC_TUNNEL_REQ][DEPTH_WIDTH-1:0];
    assign rsp_used = rsp_sent_r - i_peer_credit[CC_TUNNEL_RSP][DEPTH_WIDTH-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        req_sent_r <= '0;
        rsp_sent_r <= '0;
        req_ok_r   <= 1'b0;
        rsp_ok_r   <= 1'b0;
      end else begin
        req_sent_r <= req_sent_r + DEPTH_WIDTH'(i_tun_req_pick);
        rsp_sent_r <= rsp_sent_r + DEPTH_WIDTH'(i_tun_rsp_pick);
        req_ok_r <= i_tun_req_pick ? ({1'b0, req_used} + 1'b1 < {1'b0, i_peer_limits.tunnel_req_depth})
            : (req_used < i_peer_limits.tunnel_req_depth);
        rsp_ok_r <= i_tun_rsp_pick ? ({1'b0, rsp_used} + 1'b1 < {1'b0, i_peer_limits.tunnel_rsp_depth})
            : (rsp_used < i_peer_limits.tunnel_rsp_depth);
      end
    end

    assign o_tun_req_ok = req_ok_r;
    assign o_tun_rsp_ok = rsp_ok_r;
  end else begin : g_no_tunnel
    logic unused_depth;
    assign unused_depth = ^{i_peer_limits.tunnel_req_depth, i_peer_limits.tunnel_rsp_depth};
    assign o_tun_req_ok = 1'b0;
    assign o_tun_rsp_ok = 1'b0;
  end

  // limit fields that the stage and other units use
  logic unused_limits;
  assign unused_limits = ^{
    i_peer_limits.lp_en,
    i_peer_limits.time_en,
    i_peer_limits.tunnel_en,
    i_peer_limits.pool_cap,
    i_peer_limits.reserve
  };

`ifndef SYNTHESIS
  a_pool_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pool_pick |-> pool_ok_r);
  a_req_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tun_req_pick |-> o_tun_req_ok);
  a_rsp_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tun_rsp_pick |-> o_tun_rsp_ok);
`endif

endmodule
