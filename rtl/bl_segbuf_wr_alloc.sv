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
  localparam int unsigned GROUP_PORTS = 4;
  localparam int unsigned NUM_GROUPS = (NUM_CHANNELS + GROUP_PORTS - 1) / GROUP_PORTS;
  localparam int unsigned GROUPED_PORTS = NUM_GROUPS * GROUP_PORTS;
  localparam int unsigned TAKEN_SETS = 2 ** SEGBUF_BANKS;

  logic [   PORT_WIDTH-1:0]                                    priority_r;
  logic [   PORT_WIDTH-1:0]                                    priority_nxt;

  logic [GROUPED_PORTS-1:0]                                    rotated_req;
  logic [GROUPED_PORTS-1:0][SEGBUF_BANKS-1:0]                  rotated_banks;
  logic [   NUM_GROUPS-1:0][  TAKEN_SETS-1:0][ GROUP_PORTS-1:0] group_grant;
  logic [   NUM_GROUPS-1:0][  TAKEN_SETS-1:0][SEGBUF_BANKS-1:0] group_taken;
  logic [ NUM_CHANNELS-1:0]                                    rotated_grant;

  function automatic int unsigned wrap(input int unsigned index);
    return (index >= NUM_CHANNELS) ? index - NUM_CHANNELS : index;
  endfunction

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

  // rotate so that the pointer port comes first
  always_comb begin
    logic [NUM_CHANNELS-1:0] req_step;
    logic [NUM_CHANNELS-1:0][SEGBUF_BANKS-1:0] banks_step;
    rotated_req   = '0;
    rotated_banks = '0;
    rotated_req[NUM_CHANNELS-1:0]   = i_req;
    rotated_banks[NUM_CHANNELS-1:0] = i_banks;
    for (int unsigned s = 0; s < PORT_WIDTH; s++) begin
      for (int unsigned i = 0; i < NUM_CHANNELS; i++) begin
        req_step[i]   = rotated_req[wrap(i + wrap(1 << s))];
        banks_step[i] = rotated_banks[wrap(i + wrap(1 << s))];
      end
      if (priority_r[s]) begin
        rotated_req[NUM_CHANNELS-1:0]   = req_step;
        rotated_banks[NUM_CHANNELS-1:0] = banks_step;
      end
    end
  end

  // greedy pick of each group for every set of banks taken ahead of it
  always_comb begin
    logic [GROUP_PORTS-1:0][GROUP_PORTS-1:0] overlap;
    logic [GROUP_PORTS-1:0] free;
    logic [SEGBUF_BANKS-1:0] used;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned j = 0; j < GROUP_PORTS; j++) begin
        for (int unsigned k = 0; k < GROUP_PORTS; k++) begin
          overlap[j][k] = (rotated_banks[g*GROUP_PORTS+j] & rotated_banks[g*GROUP_PORTS+k]) != '0;
        end
      end

      for (int unsigned t = 0; t < TAKEN_SETS; t++) begin
        for (int unsigned k = 0; k < GROUP_PORTS; k++) begin
          free[k] = rotated_req[g*GROUP_PORTS+k]
              && (rotated_banks[g*GROUP_PORTS+k] & SEGBUF_BANKS'(t)) == '0;
        end

        for (int unsigned k = 0; k < GROUP_PORTS; k++) begin
          group_grant[g][t][k] = free[k];
          for (int unsigned j = 0; j < k; j++) begin
            if (group_grant[g][t][j] && overlap[j][k]) begin
              group_grant[g][t][k] = 1'b0;
            end
          end
        end

        used = SEGBUF_BANKS'(t);
        for (int unsigned k = 0; k < GROUP_PORTS; k++) begin
          if (group_grant[g][t][k]) begin
            used = used | rotated_banks[g*GROUP_PORTS+k];
          end
        end
        group_taken[g][t] = used;
      end
    end
  end

  // chain the groups through the taken banks
  always_comb begin
    logic [SEGBUF_BANKS-1:0] taken;
    taken = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned k = 0; k < GROUP_PORTS; k++) begin
        if (g * GROUP_PORTS + k < NUM_CHANNELS) begin
          rotated_grant[g*GROUP_PORTS+k] = group_grant[g][taken][k];
        end
      end
      taken = group_taken[g][taken];
    end
  end

  // rotate the grants back
  always_comb begin
    logic [NUM_CHANNELS-1:0] grant;
    logic [NUM_CHANNELS-1:0] grant_step;
    grant = rotated_grant;
    for (int unsigned s = 0; s < PORT_WIDTH; s++) begin
      for (int unsigned p = 0; p < NUM_CHANNELS; p++) begin
        grant_step[p] = grant[wrap(p + NUM_CHANNELS - wrap(1 << s))];
      end
      if (priority_r[s]) begin
        grant = grant_step;
      end
    end
    o_grant = grant;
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

    a_grant_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant[p] |-> i_req[p])
    else $error("wr_alloc: port %0d granted without a request", p);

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
