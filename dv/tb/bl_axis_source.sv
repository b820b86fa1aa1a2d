module bl_axis_source (
  input  int          i_die,
  input  int          i_channel,
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_tvalid,
  input  logic        i_tready,
  output logic [63:0] o_tdata,
  output logic [7:0]  o_tkeep,
  output logic        o_tlast,
  output logic [3:0]  o_tuser
);

  import bl_tb_pkg::*;

  // one copy of the code for all 64 ports keeps the C++ build short
  /*verilator no_inline_module*/

  bl_random rng;
  bit in_packet;
  bit presenting;
  int due;
  int accumulator;
  int stall_run;

  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tkeep = '0;
    o_tlast = 1'b0;
    o_tuser = '0;
  end

  function automatic void present_next();
    axis_beat_t beat;
    bit go;

    if (source_queue[i_die][i_channel].size() == 0) begin
      presenting = 1'b0;
      return;
    end
    if (source_pace[i_die][i_channel] == PACE_SAMPLES) go = due > 0;
    else go = !rng.chance(source_gap_percent[i_die][i_channel]);
    if (!go) begin
      presenting = 1'b0;
      return;
    end
    beat = source_queue[i_die][i_channel][0];
    presenting = 1'b1;
    o_tdata <= beat.data;
    o_tkeep <= beat.keep;
    o_tlast <= beat.last;
    o_tuser <= beat.user;
  endfunction

  always @(posedge i_clk) begin
    if (rng == null) rng = new(mix_seed(seed_base, 1000 + i_die * 64 + i_channel));

    // sample pacing
    // a sample is due only while the stimulus has one to give
    if (source_queue[i_die][i_channel].size() == 0) due = 0;
    if (source_pace[i_die][i_channel] == PACE_SAMPLES && cycle >= pacing_start) begin
      if (cycle == pacing_start) accumulator = source_phase[i_die][i_channel];
      accumulator += sample_rate_per_10000;
      if (accumulator >= 10000) begin
        accumulator -= 10000;
        due++;
      end
      if (due > source_max_backlog[i_die][i_channel]) source_max_backlog[i_die][i_channel] = due;
    end

    if (presenting && i_tready && i_rst_n) begin
      axis_beat_t beat;
      beat = source_queue[i_die][i_channel].pop_front();
      model.ingress(i_die, i_channel, beat);
      in_packet = !beat.last;
      if (due > 0) due--;
      stall_run = 0;
      present_next();
    end else if (!i_rst_n && in_packet) begin
      // the die dropped the partial packet, so the rest of it is not sent
      axis_beat_t beat;
      model.abandon(i_die, i_channel);
      do beat = source_queue[i_die][i_channel].pop_front();
      while (!beat.last && source_queue[i_die][i_channel].size() > 0);
      in_packet = 1'b0;
      stall_run = 0;
      present_next();
    end else if (presenting) begin
      if (i_rst_n) begin
        stall_run++;
        source_stall_cycles[i_die][i_channel]++;
        if (stall_run > source_max_stall[i_die][i_channel]) source_max_stall[i_die][i_channel] = stall_run;
      end
    end else begin
      present_next();
    end
    o_tvalid <= presenting;
  end

endmodule
