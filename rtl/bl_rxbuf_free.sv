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

    input logic                  i_release,
    input logic [SLOT_WIDTH-1:0] i_release_slot
);

  import bl_pkg::*;

  localparam int unsigned GROUP_SIZE = (RX_SLOTS >= 32) ? 16 : RX_SLOTS / 2;
  localparam int unsigned NUM_GROUPS = RX_SLOTS / GROUP_SIZE;
  localparam int unsigned INDEX_WIDTH = $clog2(GROUP_SIZE);
  localparam int unsigned GROUP_WIDTH = $clog2(NUM_GROUPS);

  // slot 0 sits in the ready register after reset and flush
  localparam logic [RX_SLOTS-1:0] START_MAP = {{(RX_SLOTS - 1) {1'b1}}, 1'b0};

  logic                                  restart;
  logic [  RX_SLOTS-1:0]                 free_nxt;
  logic [  RX_SLOTS-1:0]                 free_r;
  logic [NUM_GROUPS-1:0][GROUP_SIZE-1:0] group_map;
  logic [NUM_GROUPS-1:0]                 group_any;
  logic [NUM_GROUPS-1:0]                 group_pick;
  logic [GROUP_SIZE-1:0]                 index_map;
  logic [GROUP_SIZE-1:0]                 index_pick;
  logic                                  pick_valid;
  logic [SLOT_WIDTH-1:0]                 pick_slot;
  logic                                  load;
  logic [NUM_GROUPS-1:0]                 pick_group;
  logic [NUM_GROUPS-1:0]                 release_group;
  logic [GROUP_SIZE-1:0]                 release_index;
  logic                                  ready_valid_r;
  logic [SLOT_WIDTH-1:0]                 ready_slot_r;

  assign restart = !i_rst_n || i_flush;

  function automatic logic [GROUP_SIZE-1:0] first_index(input logic [GROUP_SIZE-1:0] vector);
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      first_index[i] = vector[i] && !seen;
      seen = seen || vector[i];
    end
  endfunction

  function automatic logic [NUM_GROUPS-1:0] first_group(input logic [NUM_GROUPS-1:0] vector);
    logic seen;
    seen = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      first_group[g] = vector[g] && !seen;
      seen = seen || vector[g];
    end
  endfunction

  // lowest free slot: first group with a free slot, then first slot in it
  assign group_map = free_r;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g] = |group_map[g];
    end
    group_pick = first_group(group_any);
    index_map  = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      index_map = index_map | (group_map[g] & {GROUP_SIZE{group_pick[g]}});
    end
    index_pick = first_index(index_map);
  end

  always_comb begin
    logic [GROUP_WIDTH-1:0] group;
    logic [INDEX_WIDTH-1:0] index;
    group = '0;
    index = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_pick[g]) begin
        group = group | GROUP_WIDTH'(g);
      end
    end
    for (int i = 0; i < GROUP_SIZE; i++) begin
      if (index_pick[i]) begin
        index = index | INDEX_WIDTH'(i);
      end
    end
    pick_slot = {group, index};
  end

  assign pick_valid = |group_any;
  assign load = pick_valid && (!ready_valid_r || i_take);

  // map update through group and index decoders
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      pick_group[g] = load && group_pick[g];
      release_group[g] = i_release && i_release_slot[SLOT_WIDTH-1-:GROUP_WIDTH] == GROUP_WIDTH'(g);
    end
    for (int i = 0; i < GROUP_SIZE; i++) begin
      release_index[i] = i_release_slot[INDEX_WIDTH-1:0] == INDEX_WIDTH'(i);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int i = 0; i < GROUP_SIZE; i++) begin
        free_nxt[g*GROUP_SIZE+i] = (free_r[g*GROUP_SIZE+i] && !(pick_group[g] && index_pick[i]))
            || (release_group[g] && release_index[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (restart) begin
      free_r <= START_MAP;
      ready_valid_r <= 1'b1;
      ready_slot_r <= '0;
    end else begin
      free_r <= free_nxt;
      if (load) begin
        ready_valid_r <= 1'b1;
        ready_slot_r  <= pick_slot;
      end else if (i_take) begin
        ready_valid_r <= 1'b0;
      end
    end
  end

  assign o_ready_valid = ready_valid_r;
  assign o_ready_slot  = ready_slot_r;

`ifndef SYNTHESIS
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> ready_valid_r);

  a_release_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release && !i_flush |-> !free_r[i_release_slot])
  else $error("bl_rxbuf_free: slot %0d released while free", i_release_slot);

  a_release_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release && !i_flush && ready_valid_r |-> i_release_slot != ready_slot_r);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_r
  ) + 32'(ready_valid_r) <= RX_SLOTS);
`endif

endmodule
