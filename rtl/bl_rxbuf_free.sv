module bl_rxbuf_free #(
    parameter  int unsigned RX_SLOTS   = bl_pkg::RX_SLOTS,
    localparam int unsigned SLOT_WIDTH = $clog2(RX_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                  i_take,
    output logic                  o_ready_valid,
    output logic [SLOT_WIDTH-1:0] o_ready_slot,

    input  logic [RX_SLOTS-1:0] i_release,
    output logic [RX_SLOTS-1:0] o_free_map
);

  import bl_pkg::*;

  localparam int unsigned GROUP_SIZE = (RX_SLOTS >= 32) ? 16 : RX_SLOTS / 2;
  localparam int unsigned NUM_GROUPS = RX_SLOTS / GROUP_SIZE;
  localparam int unsigned INDEX_WIDTH = $clog2(GROUP_SIZE);
  localparam int unsigned GROUP_WIDTH = $clog2(NUM_GROUPS);

  // slot 0 sits in the ready register after reset and flush
  localparam logic [RX_SLOTS-1:0] START_MAP = {{(RX_SLOTS - 1) {1'b1}}, 1'b0};

  logic                                   restart;
  logic [  RX_SLOTS-1:0]                  free_nxt;
  logic [  RX_SLOTS-1:0]                  free_r;
  logic [  RX_SLOTS-1:0]                  search_map;

  logic [NUM_GROUPS-1:0]                  any_nxt;
  logic [NUM_GROUPS-1:0]                  any_r;
  logic [NUM_GROUPS-1:0]                  two_nxt;
  logic [NUM_GROUPS-1:0]                  two_r;
  logic [NUM_GROUPS-1:0][INDEX_WIDTH-1:0] first_nxt;
  logic [NUM_GROUPS-1:0][INDEX_WIDTH-1:0] first_r;
  logic [NUM_GROUPS-1:0][INDEX_WIDTH-1:0] second_nxt;
  logic [NUM_GROUPS-1:0][INDEX_WIDTH-1:0] second_r;

  logic [NUM_GROUPS-1:0]                  candidate_valid;
  logic [NUM_GROUPS-1:0][INDEX_WIDTH-1:0] candidate_index;
  logic                                   pick_valid;
  logic [SLOT_WIDTH-1:0]                  pick_slot;
  logic                                   load;

  logic                                   last_valid_nxt;
  logic                                   last_valid_r;
  logic [SLOT_WIDTH-1:0]                  last_slot_r;
  logic                                   ready_valid_nxt;
  logic                                   ready_valid_r;
  logic [SLOT_WIDTH-1:0]                  ready_slot_nxt;
  logic [SLOT_WIDTH-1:0]                  ready_slot_r;
  logic [  RX_SLOTS-1:0]                  pick_onehot;

  assign restart = !i_rst_n || i_flush;

  // stage 1: first and second free slot of every group
  assign search_map = restart ? START_MAP : free_r;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      any_nxt[g] = 1'b0;
      two_nxt[g] = 1'b0;
      first_nxt[g] = '0;
      second_nxt[g] = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if (search_map[g*GROUP_SIZE+i]) begin
          if (!any_nxt[g]) begin
            any_nxt[g]   = 1'b1;
            first_nxt[g] = INDEX_WIDTH'(i);
          end else if (!two_nxt[g]) begin
            two_nxt[g] = 1'b1;
            second_nxt[g] = INDEX_WIDTH'(i);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    any_r <= any_nxt;
    two_r <= two_nxt;
    first_r <= first_nxt;
    second_r <= second_nxt;
  end

  // stage 2: lowest group with a candidate
  // The group summary is one cycle old, so it can still show the slot picked
  // in the previous cycle. That slot is skipped in favour of the second one.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (last_valid_r && last_slot_r == {GROUP_WIDTH'(g), first_r[g]}) begin
        candidate_valid[g] = two_r[g];
        candidate_index[g] = second_r[g];
      end else begin
        candidate_valid[g] = any_r[g];
        candidate_index[g] = first_r[g];
      end
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (candidate_valid[g]) begin
        pick_valid = 1'b1;
        pick_slot  = {GROUP_WIDTH'(g), candidate_index[g]};
      end
    end
  end

  assign load = pick_valid && (!ready_valid_r || i_take);

  always_comb begin
    pick_onehot = '0;
    pick_onehot[pick_slot] = load;
  end

  // map and ready register
  always_comb begin
    free_nxt = (free_r & ~pick_onehot) | i_release;
    last_valid_nxt = load;
    ready_valid_nxt = ready_valid_r && !i_take;
    ready_slot_nxt = ready_slot_r;
    if (load) begin
      ready_valid_nxt = 1'b1;
      ready_slot_nxt  = pick_slot;
    end
    if (restart) begin
      free_nxt = START_MAP;
      last_valid_nxt = 1'b0;
      ready_valid_nxt = 1'b1;
      ready_slot_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    free_r <= free_nxt;
    last_valid_r <= last_valid_nxt;
    last_slot_r <= pick_slot;
    ready_valid_r <= ready_valid_nxt;
    ready_slot_r <= ready_slot_nxt;
  end

  assign o_ready_valid = ready_valid_r;
  assign o_ready_slot = ready_slot_r;
  assign o_free_map = free_r;

`ifndef SYNTHESIS
  a_pick_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && !i_flush |-> free_r[pick_slot])
  else $error("bl_rxbuf_free: slot %0d picked while not free", pick_slot);

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> ready_valid_r);

  a_release_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush |-> (i_release & free_r) == '0)
  else $error("bl_rxbuf_free: a free slot was released again");

  a_release_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_flush && ready_valid_r |-> !i_release[ready_slot_r]);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_r
  ) + 32'(ready_valid_r) <= RX_SLOTS);
`endif

endmodule
