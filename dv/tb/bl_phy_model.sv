module bl_phy_model #(
  parameter int MAX_LATENCY = 64
) (
  input  logic         i_clk,
  input  logic [1:0]   i_rst_n,
  input  logic [1:0]   i_tx_valid,
  input  logic [255:0] i_tx_data [2],
  output logic [1:0]   o_rx_valid,
  output logic [255:0] o_rx_data [2],
  input  logic [1:0]   i_train_req,
  output logic [1:0]   o_train_done,
  input  logic [1:0]   i_lp_req,
  output logic [1:0]   o_lp_ack
);

  import bl_tb_pkg::*;

  // index 0 carries die A to die B
  int latency[2];
  int train_delay;
  logic [256:0] line[2][MAX_LATENCY];
  longint line_beat[2][MAX_LATENCY];
  longint beat_count[2];

  // INIT flit fields as the interface specification places them (flit header kind in beat 0
  // bits 2:0, INIT payload byte 0 in beat 0 byte 4). Every INIT lookup of the testbench goes
  // through these functions.
  localparam logic [2:0] KIND_INIT = 3'd4;
  localparam int INIT_FLAGS_BYTE = 4;
  localparam int INIT_FRESH_BIT = 0;
  localparam int INIT_SEEN_BIT = 1;

  function automatic bit is_init(logic [255:0] beat0);
    return beat0[2:0] == KIND_INIT;
  endfunction

  function automatic logic [7:0] init_flags(logic [255:0] beat0);
    return beat0[8*INIT_FLAGS_BYTE+:8];
  endfunction

  function automatic bit init_flag(logic [255:0] beat0, int flag);
    logic [7:0] flags = init_flags(beat0);
    return is_init(beat0) && flags[flag];
  endfunction

  function automatic bit init_fresh(logic [255:0] beat0);
    return init_flag(beat0, INIT_FRESH_BIT);
  endfunction

  function automatic bit init_seen(logic [255:0] beat0);
    return init_flag(beat0, INIT_SEEN_BIT);
  endfunction

  // flags cleared in INIT payload byte 0 on the way through, with the CRC redone
  logic [7:0] init_clear[2];

  // INIT flits with seen set get a flipped CRC bit, counted per direction
  bit corrupt_seen_init[2];
  int seen_init_corrupted[2];

  // the next kind_rewrites flits of kind_from get kind_to, with the CRC redone
  int kind_rewrites[2];
  logic [2:0] kind_from[2];
  logic [2:0] kind_to[2];
  bit previous_beat0[2];
  logic [255:0] previous_data[2];

  // pending bit flips, matched by beat number
  longint flip_beat[2][$];
  logic [255:0] flip_mask[2][$];

  bit link_up;
  int train_timer[2];
  int train_skew[2];
  int down_cycles;
  longint dropped_beats[2];

  // low power waits for the lines to empty
  bit lines_busy;
  bit held;
  bit held_previous;
  longint lp_held_cycles;
  longint lp_held_events;

  initial begin
    latency[0] = 8;
    latency[1] = 8;
    train_delay = 16;
    void'($value$plusargs("phy_latency_ab=%d", latency[0]));
    void'($value$plusargs("phy_latency_ba=%d", latency[1]));
    void'($value$plusargs("train_delay=%d", train_delay));
    train_skew[0] = 0;
    train_skew[1] = 0;
    void'($value$plusargs("train_skew_a=%d", train_skew[0]));
    void'($value$plusargs("train_skew_b=%d", train_skew[1]));
    for (int d = 0; d < 2; d++) begin
      if (latency[d] < 1 || latency[d] > MAX_LATENCY) begin
        $display("ERROR phy latency %0d out of range 1 to %0d", latency[d], MAX_LATENCY);
        $finish;
      end
      phy_latency[d] = latency[d];
      init_clear[d] = 8'h00;
      corrupt_seen_init[d] = 1'b0;
      kind_rewrites[d] = 0;
      for (int i = 0; i < MAX_LATENCY; i++) line[d][i] = '0;
    end
    o_train_done = 2'b00;
    o_lp_ack = 2'b00;
  end

  // flip bits of a beat as it enters the line, counted in valid beats from the next one (0)
  task automatic flip(input int direction, input int beats_ahead, input logic [255:0] mask);
    flip_beat[direction].push_back(beat_count[direction] + beats_ahead);
    flip_mask[direction].push_back(mask);
  endtask

  // flip bits of a beat already in the line, found by its beat number
  function automatic bit corrupt_beat(input int direction, input longint beat, input logic [255:0] mask);
    for (int i = 0; i < latency[direction]; i++) begin
      if (line[direction][i][256] && line_beat[direction][i] == beat) begin
        line[direction][i][255:0] ^= mask;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // hold train_done low on both sides for the given cycles, then train again
  task automatic force_retrain(input int cycles);
    down_cycles = cycles;
  endtask

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      o_rx_valid[1-d] = line[d][latency[d]-1][256];
      o_rx_data[1-d] = line[d][latency[d]-1][255:0];
    end
  end

  always @(posedge i_clk) begin
    // training: the link is trained only while both sides request it, so a
    // reset or retrain request of either side takes both down and loses the
    // beats in flight; each side leaves training after its own delay
    link_up = i_rst_n[0] && i_rst_n[1] && i_train_req[0] && i_train_req[1] && down_cycles == 0;
    for (int s = 0; s < 2; s++) begin
      if (!link_up) begin
        train_timer[s] = 0;
        o_train_done[s] <= 1'b0;
      end else begin
        if (train_timer[s] < train_delay + train_skew[s]) train_timer[s]++;
        o_train_done[s] <= train_timer[s] >= train_delay + train_skew[s];
      end
    end
    if (down_cycles > 0) down_cycles--;

    // low power is acknowledged only once every beat in flight has been delivered and
    // neither side is sending. Line position latency-1 is delivered at this edge.
    lines_busy = i_tx_valid[0] || i_tx_valid[1];
    for (int d = 0; d < 2; d++)
      for (int i = 0; i < latency[d] - 1; i++) if (line[d][i][256]) lines_busy = 1'b1;
    if (i_lp_req[0] && i_lp_req[1] && i_rst_n[0] && i_rst_n[1]) begin
      held = lines_busy && o_lp_ack == 2'b00;
      o_lp_ack <= {2{o_lp_ack[0] || !lines_busy}};
      if (held) lp_held_cycles++;
      if (held && !held_previous) lp_held_events++;
      held_previous = held;
    end else begin
      o_lp_ack <= 2'b00;
      held_previous = 1'b0;
    end

    // beats in flight
    for (int d = 0; d < 2; d++) begin
      logic [256:0] entry;
      logic [255:0] rewritten;
      bit beat0;
      bit rewrite;
      entry = {i_tx_valid[d], i_tx_data[d]};
      beat0 = i_tx_valid[d] && !previous_beat0[d];
      if (i_tx_valid[d]) begin
        for (int i = 0; i < flip_beat[d].size(); i++) begin
          if (flip_beat[d][i] == beat_count[d]) begin
            entry[255:0] ^= flip_mask[d][i];
            flip_beat[d].delete(i);
            flip_mask[d].delete(i);
            break;
          end
        end
        beat_count[d]++;
      end
      rewrite = i_tx_valid[d] && !beat0 && is_init(previous_data[d]) &&
                (init_flags(previous_data[d]) & init_clear[d]) != 8'h00 &&
                crc32({entry[223:0], previous_data[d]}, 60) == entry[255:224];
      rewritten = previous_data[d];
      if (rewrite) begin
        rewritten[8*INIT_FLAGS_BYTE+:8] &= ~init_clear[d];
        entry[255:224] = crc32({entry[223:0], rewritten}, 60);
      end
      if (i_tx_valid[d] && !beat0 && kind_rewrites[d] > 0 && previous_data[d][2:0] == kind_from[d] &&
          crc32({entry[223:0], previous_data[d]}, 60) == entry[255:224]) begin
        rewrite = 1'b1;
        rewritten[2:0] = kind_to[d];
        entry[255:224] = crc32({entry[223:0], rewritten}, 60);
        kind_rewrites[d]--;
      end
      if (i_tx_valid[d] && !beat0 && corrupt_seen_init[d] && init_seen(previous_data[d])) begin
        entry[224] = ~entry[224];
        seen_init_corrupted[d]++;
      end
      previous_beat0[d] = beat0 && link_up;
      previous_data[d] = entry[255:0];
      if (i_tx_valid[d] && (!o_train_done[d] || o_lp_ack[d])) begin
        entry[256] = 1'b0;
        dropped_beats[d]++;
      end
      for (int i = MAX_LATENCY - 1; i > 0; i--) begin
        line[d][i] <= line[d][i-1];
        line_beat[d][i] <= line_beat[d][i-1];
      end
      line[d][0] <= entry;
      line_beat[d][0] <= beat_count[d] - 1;
      if (rewrite) line[d][1][255:0] <= rewritten;
      if (!link_up) for (int i = 0; i < MAX_LATENCY; i++) line[d][i] <= '0;
    end
  end

endmodule
