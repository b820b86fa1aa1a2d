module bl_axis_sink (
  input  int          i_die,
  input  int          i_channel,
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_tvalid,
  output logic        o_tready,
  input  logic [63:0] i_tdata,
  input  logic [7:0]  i_tkeep,
  input  logic        i_tlast,
  input  logic [3:0]  i_tuser
);

  import bl_tb_pkg::*;

  // one copy of the code for all 64 ports keeps the C++ build short
  /*verilator no_inline_module*/

  bl_random rng;
  bit pending;
  longint present_cycle;
  axis_beat_t held;
  bit held_valid;

  initial o_tready = 1'b0;

  always @(posedge i_clk) begin
    axis_beat_t beat;
    if (rng == null) rng = new(mix_seed(seed_base, 2000 + i_die * 64 + i_channel));
    beat = '{data: i_tdata, keep: i_tkeep, last: i_tlast, user: i_tuser};

    if (!i_rst_n) begin
      model.sink_reset(1 - i_die, i_channel);
      pending = 1'b0;
      held_valid = 1'b0;
    end else begin
      // a presented beat must hold until taken
      if (held_valid && (!i_tvalid || beat != held))
        error($sformatf("die %s egress channel %0d: beat withdrawn or changed before TREADY",
                        i_die == 0 ? "A" : "B", i_channel));
      held_valid = 1'b0;

      if (i_tvalid && !pending) begin
        pending = 1'b1;
        present_cycle = cycle;
      end
      if (i_tvalid && o_tready) begin
        model.egress(1 - i_die, i_channel, beat, present_cycle);
        pending = 1'b0;
      end else if (i_tvalid) begin
        held = beat;
        held_valid = 1'b1;
      end
    end

    o_tready <= !sink_stall[i_die][i_channel] && rng.chance(sink_ready_percent[i_die][i_channel]);
  end

endmodule
