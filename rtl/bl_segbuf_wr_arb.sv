module bl_segbuf_wr_arb #(
  parameter int unsigned PORTS = bl_pkg::NUM_CHANNELS
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [PORTS-1:0] i_req,
  input  logic [PORTS-1:0] i_waiting,
  input  logic [PORTS-1:0] i_urgent,
  input  logic [PORTS-1:0] i_candidate,
  input  logic [PORTS-1:0] i_first,
  output logic [PORTS-1:0] o_grant
);

  // urgent waiting words, then waiting words, then early candidates
  logic [PORTS-1:0] urgent;
  logic [PORTS-1:0] pool;
  logic [PORTS-1:0] upper;
  logic [PORTS-1:0] pick;

  assign urgent = i_waiting & i_urgent;
  assign pool   = (urgent != '0) ? urgent : (i_waiting != '0) ? i_waiting : i_candidate;
  assign upper  = pool & i_first;

  // first member from the rotation on, else the first from port 0
  always_comb begin
    logic upper_before;
    logic pool_before;

    upper_before = 1'b0;
    pool_before  = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      pick[p]      = pool[p] && (i_first[p] ? !upper_before : upper == '0 && !pool_before);
      upper_before = upper_before || upper[p];
      pool_before  = pool_before || pool[p];
    end
  end

  // only the port's own request follows the pick
  assign o_grant = pick & i_req;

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

  a_waiting_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_waiting & ~i_req) == '0)
  else $error("wr_arb: waiting word without a request");

  a_waiting_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_waiting != '0 |-> o_grant != '0)
  else $error("wr_arb: waiting words left idle");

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
