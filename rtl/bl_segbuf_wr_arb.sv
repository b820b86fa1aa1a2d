module bl_segbuf_wr_arb #(
  parameter int unsigned PORTS = bl_pkg::NUM_CHANNELS
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [PORTS-1:0] i_req,
  input  logic [PORTS-1:0] i_waiting,
  input  logic [PORTS-1:0] i_urgent,
  output logic [PORTS-1:0] o_grant
);

  // urgent waiting words first, early requests last, and within a class the
  // ports after the last grant first. The classes of waiting words come from
  // registers, so only an early request's TVALID reaches the order.
  logic [PORTS-1:0] after_r;
  logic [PORTS-1:0] urgent;
  logic [PORTS-1:0] candidates;
  logic [PORTS-1:0] upper;
  logic [PORTS-1:0] upper_first;
  logic [PORTS-1:0] lower_first;

  assign urgent      = i_waiting & i_urgent;
  assign candidates  = (urgent != '0) ? urgent : (i_waiting != '0) ? i_waiting : i_req;
  assign upper       = candidates & after_r;
  assign upper_first = upper & (~upper + 1'b1);
  assign lower_first = candidates & (~candidates + 1'b1);
  assign o_grant     = (upper != '0) ? upper_first : lower_first;

  // ports strictly above the granted one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '0;
    end else if (o_grant != '0) begin
      after_r <= ~((o_grant << 1) - 1'b1) & ~o_grant;
    end
  end

`ifndef SYNTHESIS
  logic [PORTS-1:0][$clog2(PORTS+1)-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!i_rst_n || !urgent[p] || o_grant[p]) begin
        wait_r[p] <= '0;
      end else begin
        wait_r[p] <= wait_r[p] + 1'b1;
      end
    end
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("wr_arb: several grants %b", o_grant);

  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("wr_arb: grant without a request");

  // a waiting word always asks, and an early request is never urgent
  a_waiting_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_waiting & ~i_req) == '0)
  else $error("wr_arb: waiting word without a request %b", i_waiting & ~i_req);

  a_early_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req & ~i_waiting & i_urgent) == '0)
  else $error("wr_arb: urgent early request %b", i_req & ~i_waiting & i_urgent);

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req != '0 |-> o_grant != '0)
  else $error("wr_arb: requests left idle");

  for (genvar p = 0; p < PORTS; p++) begin : g_port_checks
    // an urgent request stays urgent until it is granted
    a_urgent_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) urgent[p] && !o_grant[p] |=> urgent[p])
    else $error("wr_arb: port %0d dropped an urgent request", p);

    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r[p]) < PORTS)
    else $error("wr_arb: urgent port %0d waited %0d cycles", p, wait_r[p]);
  end
`endif

endmodule
