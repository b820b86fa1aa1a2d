module bl_ingress_lane #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned LANE = 0
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [NUM_CHANNELS-1:0] i_wr_grant,
  input logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::INGRESS_LANES)-1:0] i_wr_lane,
  input logic [NUM_CHANNELS-1:0] i_op_head,
  input logic [NUM_CHANNELS-1:0] i_op_both,
  input logic [NUM_CHANNELS-1:0][2:0] i_op_byte,
  input logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_op_word,
  input logic [NUM_CHANNELS-1:0][1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] i_entry_data,
  input logic [NUM_CHANNELS-1:0][1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] i_entry_keep,

  output logic [bl_pkg::SEGBUF_BANKS-1:0]                                        o_bank_en,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][$clog2(bl_pkg::SEGBUF_BANK_DEPTH)-1:0] o_bank_addr,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][                                 63:0] o_bank_data,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][                                  7:0] o_bank_mask,

  output logic o_busy
);

  import bl_pkg::*;

  localparam int unsigned LANE_WIDTH = $clog2(INGRESS_LANES);
  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned ROW_WIDTH = $clog2(SEGBUF_BANK_DEPTH);
  localparam int unsigned ID_WIDTH = ROW_WIDTH - $clog2(SEGBUF_REGION_WORDS / SEGBUF_BANKS);
  localparam int unsigned BYTES = AXIS_KEEP_WIDTH;
  localparam int unsigned COUNT_WIDTH = $clog2(BYTES) + 1;
  localparam int unsigned SPAN_BYTES = SEGBUF_BANKS * 8;
  localparam int unsigned OFFSET_WIDTH = $clog2(SPAN_BYTES);

  // operation taken over in the grant cycle
  logic valid_r;
  logic [ID_WIDTH-1:0] port_r;
  logic head_r;
  logic both_r;
  logic [2:0] byte_r;
  logic [WORD_WIDTH-1:0] word_r;

  logic valid_nxt;
  logic [ID_WIDTH-1:0] port_nxt;
  logic head_nxt;
  logic both_nxt;
  logic [2:0] byte_nxt;
  logic [WORD_WIDTH-1:0] word_nxt;

  always_comb begin
    valid_nxt = 1'b0;
    port_nxt  = '0;
    head_nxt  = 1'b0;
    both_nxt  = 1'b0;
    byte_nxt  = '0;
    word_nxt  = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_wr_grant[c] && i_wr_lane[c] == LANE_WIDTH'(LANE)) begin
        valid_nxt = 1'b1;
        port_nxt  = port_nxt | ID_WIDTH'(c);
        head_nxt  = head_nxt | i_op_head[c];
        both_nxt  = both_nxt | i_op_both[c];
        byte_nxt  = byte_nxt | i_op_byte[c];
        word_nxt  = word_nxt | i_op_word[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    port_r <= port_nxt;
    head_r <= head_nxt;
    both_r <= both_nxt;
    byte_r <= byte_nxt;
    word_r <= word_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // read the skid entries of the granted port; they are not reloaded before
  // the end of this cycle
  logic [1:0][AXIS_DATA_WIDTH-1:0] data;
  logic [1:0][BYTES-1:0] keep;

  always_comb begin
    data = '0;
    keep = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (port_r == ID_WIDTH'(c)) begin
        data = data | i_entry_data[c];
        keep = keep | i_entry_keep[c];
      end
    end
    if (head_r && !both_r) begin
      keep[0] = '0;
    end
    if (!head_r && !both_r) begin
      keep[1] = '0;
    end
  end

  // compact and rotate each beat to its place in the word span
  logic [1:0][COUNT_WIDTH-1:0] count;
  logic [1:0][OFFSET_WIDTH-1:0] offset;
  logic [1:0][BYTES-1:0][7:0] rotated;
  logic [1:0][SPAN_BYTES-1:0] span_mask;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      count[e] = '0;
      for (int i = 0; i < BYTES; i++) begin
        count[e] = count[e] + COUNT_WIDTH'(keep[e][i]);
      end
    end
    offset[0] = OFFSET_WIDTH'(byte_r) + (head_r ? OFFSET_WIDTH'(count[1]) : '0);
    offset[1] = OFFSET_WIDTH'(byte_r) + (head_r ? '0 : OFFSET_WIDTH'(count[0]));
  end

  for (genvar e = 0; e < 2; e++) begin : g_beat
    logic [BYTES-1:0][2:0] dest;

    always_comb begin
      logic [2:0] kept_below;
      kept_below = '0;
      for (int i = 0; i < BYTES; i++) begin
        dest[i] = offset[e][2:0] + kept_below;
        kept_below = kept_below + 3'(keep[e][i]);
      end
    end

    always_comb begin
      rotated[e] = '0;
      for (int q = 0; q < BYTES; q++) begin
        for (int i = 0; i < BYTES; i++) begin
          if (keep[e][i] && dest[i] == 3'(q)) begin
            rotated[e][q] = rotated[e][q] | data[e][8*i+:8];
          end
        end
      end
    end

    always_comb begin
      for (int p = 0; p < SPAN_BYTES; p++) begin
        span_mask[e][p] = (OFFSET_WIDTH + 1)'(p) >= (OFFSET_WIDTH + 1)'(offset[e])
                       && (OFFSET_WIDTH + 1)'(p) < (OFFSET_WIDTH + 1)'(offset[e]) + (OFFSET_WIDTH + 1)'(count[e]);
      end
    end
  end

  // map span words onto banks; word k of channel c sits in bank (k + c) mod 4
  always_comb begin
    for (int b = 0; b < SEGBUF_BANKS; b++) begin
      logic [1:0] index;
      logic [WORD_WIDTH-3:0] row;
      logic [BYTES-1:0] first_mask;
      logic [BYTES-1:0] second_mask;

      index = 2'(b) - word_r[1:0] - port_r[1:0];
      row = (WORD_WIDTH - 2)'((word_r + WORD_WIDTH'(index)) >> 2);
      first_mask = valid_r ? span_mask[0][8*index+:8] : '0;
      second_mask = valid_r ? span_mask[1][8*index+:8] : '0;
      o_bank_mask[b] = first_mask | second_mask;
      o_bank_en[b] = o_bank_mask[b] != '0;
      o_bank_addr[b] = o_bank_en[b] ? {port_r, row} : '0;
      for (int q = 0; q < BYTES; q++) begin
        o_bank_data[b][8*q+:8] = (first_mask[q] ? rotated[0][q] : 8'h00)
                               | (second_mask[q] ? rotated[1][q] : 8'h00);
      end
    end
  end

  assign o_busy = valid_r;

`ifndef SYNTHESIS
  logic [NUM_CHANNELS-1:0] taken;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      taken[c] = i_wr_grant[c] && i_wr_lane[c] == LANE_WIDTH'(LANE);
    end
  end

  a_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(taken));

  a_span_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> !(|span_mask[0][SPAN_BYTES-1:3*8]) && !(|span_mask[1][SPAN_BYTES-1:3*8]));

  a_span_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> (span_mask[0] & span_mask[1]) == '0);
`endif

endmodule
