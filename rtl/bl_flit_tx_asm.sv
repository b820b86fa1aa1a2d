module bl_flit_tx_asm #(
  parameter int unsigned FLITS = 4,
  localparam int unsigned BUF_WIDTH = 2,
  localparam int unsigned OFFSET_WIDTH = 6,
  localparam int unsigned HALF_BYTES = bl_pkg::FLIT_PAYLOAD_BYTES / 2,
  localparam int unsigned HDR_LANE_BYTES = bl_pkg::SEG_HDR_BYTES + bl_pkg::TUNNEL_SEG_BYTES
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_drain,

  input  logic [bl_pkg::SEGBUF_BANKS-1:0]                           i_rd_valid,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][                    63:0] i_rd_data,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0] i_rd_tag,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][                     2:0] i_rd_word,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][                     3:0] i_rd_bytes,
  output logic [               FLITS-1:0][        OFFSET_WIDTH-1:0] o_ret_bytes,

  input logic                        i_hdr_write,
  input logic [       BUF_WIDTH-1:0] i_hdr_buf,
  input logic [    OFFSET_WIDTH-1:0] i_hdr_offset,
  input logic [HDR_LANE_BYTES*8-1:0] i_hdr_bytes,
  input logic [  HDR_LANE_BYTES-1:0] i_hdr_mask,

  input  logic [   BUF_WIDTH-1:0] i_rd_buf,
  input  logic                    i_rd_half,
  input  logic [OFFSET_WIDTH-1:0] i_rd_end,
  input  logic                    i_rd_pad,
  output logic [HALF_BYTES*8-1:0] o_half
);

  import bl_pkg::*;

  localparam int unsigned LANES = SEGBUF_BANKS;
  localparam int unsigned SLOT_BYTES = 8;
  localparam int unsigned FLIT_SLOTS = FLIT_PAYLOAD_BYTES / SLOT_BYTES;
  localparam int unsigned SLOTS = FLITS * FLIT_SLOTS;
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);
  localparam int unsigned POS_WIDTH = OFFSET_WIDTH + 1;
  localparam int unsigned HDR_SPAN = 3;
  localparam logic [7:0] PAD_BYTE = {3'b000, CH_PAD};

  function automatic logic [SLOT_WIDTH-1:0] slot_wrap(input logic [SLOT_WIDTH:0] slot);
    return (slot >= (SLOT_WIDTH + 1)'(SLOTS)) ? SLOT_WIDTH'(slot - (SLOT_WIDTH + 1)'(SLOTS))
                                              : slot[SLOT_WIDTH-1:0];
  endfunction

  function automatic logic [BUF_WIDTH-1:0] buf_step(input logic [BUF_WIDTH-1:0] index,
                                                    input logic step);
    logic [BUF_WIDTH:0] sum;
    sum = {1'b0, index} + (BUF_WIDTH + 1)'(step);
    return (sum >= (BUF_WIDTH + 1)'(FLITS)) ? BUF_WIDTH'(sum - (BUF_WIDTH + 1)'(FLITS)) : sum[BUF_WIDTH-1:0];
  endfunction

  // returned words rotated once by their byte offset, wrapped bytes go to the next slot
  logic [LANES-1:0][SLOT_WIDTH-1:0] lane_slot;
  logic [LANES-1:0][SLOT_WIDTH-1:0] lane_slot_hi;
  logic [LANES-1:0][2*SLOT_BYTES-1:0] lane_mask;
  logic [LANES-1:0][SLOT_BYTES-1:0][7:0] lane_data;
  logic [LANES-1:0][BUF_WIDTH-1:0] lane_buf_lo;
  logic [LANES-1:0][BUF_WIDTH-1:0] lane_buf_hi;
  logic [LANES-1:0][3:0] lane_count_lo;
  logic [LANES-1:0][3:0] lane_count_hi;
  logic [LANES-1:0] lane_valid;

  assign lane_valid = i_rd_valid & ~{LANES{i_drain}};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [BUF_WIDTH-1:0] buf_index;
      logic [POS_WIDTH-1:0] pos;
      logic [3:0] slot_in_flit;
      logic [2:0] shift;
      logic [SLOT_BYTES-1:0] keep;
      buf_index = i_rd_tag[l][RD_TAG_WIDTH-1-:BUF_WIDTH];
      pos = POS_WIDTH'(i_rd_tag[l][OFFSET_WIDTH-1:0]) + {i_rd_word[l], 3'b000};
      slot_in_flit = pos[POS_WIDTH-1:3];
      shift = pos[2:0];
      lane_slot[l] = slot_wrap((SLOT_WIDTH + 1)'(buf_index) * (SLOT_WIDTH + 1)'(FLIT_SLOTS)
                               + (SLOT_WIDTH + 1)'(slot_in_flit));
      lane_slot_hi[l] = slot_wrap({1'b0, lane_slot[l]} + 1'b1);
      keep = SLOT_BYTES'((16'h1 << i_rd_bytes[l]) - 1'b1);
      lane_mask[l] = {8'h00, keep} << shift;
      lane_data[l] = (i_rd_data[l] << {shift, 3'b000}) | (i_rd_data[l] >> (7'd64 - {1'b0, shift, 3'b000}));
      lane_buf_lo[l] = buf_step(buf_index, slot_in_flit >= 4'(FLIT_SLOTS));
      lane_buf_hi[l] = buf_step(buf_index, slot_in_flit >= 4'(FLIT_SLOTS - 1));
      lane_count_lo[l] = '0;
      lane_count_hi[l] = '0;
      for (int j = 0; j < SLOT_BYTES; j++) begin
        lane_count_lo[l] = lane_count_lo[l] + 4'(lane_mask[l][j]);
        lane_count_hi[l] = lane_count_hi[l] + 4'(lane_mask[l][SLOT_BYTES+j]);
      end
    end
  end

  // bytes landed per flit buffer
  always_comb begin
    for (int f = 0; f < FLITS; f++) begin
      o_ret_bytes[f] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (lane_valid[l] && lane_buf_lo[l] == BUF_WIDTH'(f)) begin
          o_ret_bytes[f] = o_ret_bytes[f] + OFFSET_WIDTH'(lane_count_lo[l]);
        end
        if (lane_valid[l] && lane_buf_hi[l] == BUF_WIDTH'(f)) begin
          o_ret_bytes[f] = o_ret_bytes[f] + OFFSET_WIDTH'(lane_count_hi[l]);
        end
      end
    end
  end

  // segment header lane over three slots; the first and third never share a byte position,
  // so they are folded into one source
  logic [SLOT_WIDTH-1:0] hdr_slot[HDR_SPAN];
  logic [HDR_SPAN*SLOT_BYTES-1:0] hdr_mask;
  logic [HDR_SPAN*SLOT_BYTES*8-1:0] hdr_data;
  logic [SLOT_BYTES-1:0][7:0] hdr_outer;
  logic [SLOT_BYTES-1:0][7:0] hdr_middle;

  always_comb begin
    logic [HDR_LANE_BYTES-1:0][7:0] kept;
    hdr_slot[0] = slot_wrap((SLOT_WIDTH + 1)'(i_hdr_buf) * (SLOT_WIDTH + 1)'(FLIT_SLOTS)
                            + (SLOT_WIDTH + 1)'(i_hdr_offset[OFFSET_WIDTH-1:3]));
    for (int k = 1; k < HDR_SPAN; k++) begin
      hdr_slot[k] = slot_wrap({1'b0, hdr_slot[k-1]} + 1'b1);
    end
    for (int i = 0; i < HDR_LANE_BYTES; i++) begin
      kept[i] = i_hdr_mask[i] ? i_hdr_bytes[8*i+:8] : 8'h00;
    end
    hdr_mask   = (HDR_SPAN * SLOT_BYTES)'(i_hdr_mask) << i_hdr_offset[2:0];
    hdr_data   = (HDR_SPAN * SLOT_BYTES * 8)'(kept) << {i_hdr_offset[2:0], 3'b000};
    hdr_outer  = hdr_data[SLOT_BYTES*8-1:0] | hdr_data[2*SLOT_BYTES*8+:SLOT_BYTES*8];
    hdr_middle = hdr_data[SLOT_BYTES*8+:SLOT_BYTES*8];
  end

  // slot decode
  logic [LANES-1:0][SLOTS-1:0] hit_lo;
  logic [LANES-1:0][SLOTS-1:0] hit_hi;
  logic [HDR_SPAN-1:0][SLOTS-1:0] hit_hdr;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < LANES; l++) begin
        hit_lo[l][s] = lane_valid[l] && lane_slot[l] == SLOT_WIDTH'(s);
        hit_hi[l][s] = lane_valid[l] && lane_slot_hi[l] == SLOT_WIDTH'(s);
      end
      for (int k = 0; k < HDR_SPAN; k++) begin
        hit_hdr[k][s] = i_hdr_write && hdr_slot[k] == SLOT_WIDTH'(s);
      end
    end
  end

  // byte write enables and data, six sources per byte
  logic [SLOTS-1:0][SLOT_BYTES-1:0] byte_en;
  logic [SLOTS-1:0][SLOT_BYTES-1:0][7:0] byte_data;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < SLOT_BYTES; j++) begin
        logic outer_sel;
        logic middle_sel;
        byte_data[s][j] = '0;
        byte_en[s][j]   = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          logic lane_sel;
          lane_sel = (hit_lo[l][s] && lane_mask[l][j]) || (hit_hi[l][s] && lane_mask[l][SLOT_BYTES+j]);
          byte_en[s][j] = byte_en[s][j] || lane_sel;
          byte_data[s][j] = byte_data[s][j] | ({8{lane_sel}} & lane_data[l][j]);
        end
        outer_sel = (hit_hdr[0][s] && hdr_mask[j]) || (hit_hdr[2][s] && hdr_mask[2*SLOT_BYTES+j]);
        middle_sel = hit_hdr[1][s] && hdr_mask[SLOT_BYTES+j];
        byte_en[s][j] = byte_en[s][j] || outer_sel || middle_sel;
        byte_data[s][j] = byte_data[s][j] | ({8{outer_sel}} & hdr_outer[j]) | ({8{middle_sel}} & hdr_middle[j]);
      end
    end
  end

  // storage, one clock gate per byte
  logic [SLOTS*SLOT_BYTES-1:0][7:0] ring_bytes;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar j = 0; j < SLOT_BYTES; j++) begin : g_byte
      logic byte_clk;
      logic [7:0] byte_r;

      bl_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (byte_en[s][j]),
        .i_test_en(1'b0),
        .o_gclk   (byte_clk)
      );

      always_ff @(posedge byte_clk) begin
        byte_r <= byte_data[s][j];
      end

      assign ring_bytes[s*SLOT_BYTES+j] = byte_r;
    end
  end

  // half-flit read with padding
  always_comb begin
    for (int i = 0; i < HALF_BYTES; i++) begin
      logic [OFFSET_WIDTH-1:0] pos;
      logic [7:0] value;
      pos   = OFFSET_WIDTH'(i) + (i_rd_half ? OFFSET_WIDTH'(HALF_BYTES) : '0);
      value = '0;
      for (int f = 0; f < FLITS; f++) begin
        if (i_rd_buf == BUF_WIDTH'(f)) begin
          value = i_rd_half ? ring_bytes[f*FLIT_PAYLOAD_BYTES+HALF_BYTES+i]
                            : ring_bytes[f*FLIT_PAYLOAD_BYTES+i];
        end
      end
      if (pos == i_rd_end && i_rd_pad) begin
        value = PAD_BYTE;
      end else if (pos >= i_rd_end) begin
        value = '0;
      end
      o_half[8*i+:8] = value;
    end
  end

`ifndef SYNTHESIS
  logic [SLOTS-1:0][SLOT_BYTES-1:0] byte_writers_over;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < SLOT_BYTES; j++) begin
        int unsigned writers;
        writers = 0;
        for (int l = 0; l < LANES; l++) begin
          writers += int'(hit_lo[l][s] && lane_mask[l][j]);
          writers += int'(hit_hi[l][s] && lane_mask[l][SLOT_BYTES+j]);
        end
        for (int k = 0; k < HDR_SPAN; k++) begin
          writers += int'(hit_hdr[k][s] && hdr_mask[SLOT_BYTES*k+j]);
        end
        byte_writers_over[s][j] = writers > 1;
      end
    end
  end

  one_writer_per_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) byte_writers_over == '0);
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    return_bytes_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[l] |-> i_rd_bytes[l] != '0 && i_rd_bytes[l] <= 4'(SLOT_BYTES));
  end
`endif

endmodule
