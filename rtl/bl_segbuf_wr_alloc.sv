module bl_segbuf_wr_alloc #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                    i_req,
  input  logic [NUM_CHANNELS-1:0][         bl_pkg::SEGBUF_BANKS-1:0] i_banks,
  output logic [NUM_CHANNELS-1:0]                                    o_grant,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::INGRESS_LANES)-1:0] o_lane
);

  import bl_pkg::*;

  localparam int unsigned PORT_WIDTH = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned LANE_WIDTH = $clog2(INGRESS_LANES);

  logic [  PORT_WIDTH-1:0]                   priority_r;
  logic [  PORT_WIDTH-1:0]                   priority_nxt;
  logic [NUM_CHANNELS-1:0]                   upper_ports;

  // priority pointer, one step per cycle
  always_comb begin
    if (priority_r == PORT_WIDTH'(NUM_CHANNELS - 1)) begin
      priority_nxt = '0;
    end else begin
      priority_nxt = priority_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_r <= '0;
    end else begin
      priority_r <= priority_nxt;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      upper_ports[p] = PORT_WIDTH'(p) >= priority_r;
    end
  end

  // greedy pick in rotating order: ports at or above the pointer first, then
  // the rest; a port is granted when none of its banks is taken yet, so a
  // port that cannot be served leaves its banks to the ports behind it
  always_comb begin
    logic [SEGBUF_BANKS-1:0] banks_used;
    banks_used = '0;
    o_grant = '0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int p = 0; p < NUM_CHANNELS; p++) begin
        if (i_req[p] && (upper_ports[p] == (pass == 0)) && (i_banks[p] & banks_used) == '0) begin
          o_grant[p] = 1'b1;
          banks_used = banks_used | i_banks[p];
        end
      end
    end
  end

  // granted ports hold disjoint bank sets, so the lowest bank of each set is
  // a lane that no other granted port can have
  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      o_lane[p] = '0;
      for (int b = SEGBUF_BANKS - 1; b >= 0; b--) begin
        if (i_banks[p][b]) begin
          o_lane[p] = LANE_WIDTH'(b);
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_CHANNELS-1:0][PORT_WIDTH:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      if (!i_rst_n || !i_req[p] || o_grant[p]) begin
        wait_r[p] <= '0;
      end else begin
        wait_r[p] <= wait_r[p] + 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NUM_CHANNELS; p++) begin : g_port_checks
    a_bank_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[p] |-> i_banks[p] != '0 && !(&i_banks[p]))
    else $error("wr_alloc: port %0d asks for %b", p, i_banks[p]);

    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_r[p] < (PORT_WIDTH + 1)'(NUM_CHANNELS))
    else $error("wr_alloc: port %0d waited %0d cycles", p, wait_r[p]);

    for (genvar q = p + 1; q < NUM_CHANNELS; q++) begin : g_pair_checks
      a_bank_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(o_grant[p] && o_grant[q] && (i_banks[p] & i_banks[q]) != '0))
      else $error("wr_alloc: ports %0d and %0d share a bank", p, q);

      a_lane_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(o_grant[p] && o_grant[q] && o_lane[p] == o_lane[q]))
      else $error("wr_alloc: ports %0d and %0d share lane %0d", p, q, o_lane[p]);
    end
  end

`endif

endmodule
