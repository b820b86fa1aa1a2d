module bl_flit_tx_asm #(
  localparam int unsigned FLITS = 3,
  localparam int unsigned BUF_WIDTH = 2,
  localparam int unsigned OFFSET_WIDTH = 6,
  localparam int unsigned RETURN_WIDTH = 3,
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
  output logic [               FLITS-1:0][        RETURN_WIDTH-1:0] o_ret_words,

  input logic                        i_hdr_write,
  input logic                        i_hdr_tunnel,
  input logic [       BUF_WIDTH-1:0] i_hdr_buf,
  input logic [    OFFSET_WIDTH-1:0] i_hdr_offset,
  input logic [HDR_LANE_BYTES*8-1:0] i_hdr_bytes,
  input logic [  HDR_LANE_BYTES-1:0] i_hdr_mask,

  input  logic                         i_rd_enable,
  input  logic [        BUF_WIDTH-1:0] i_rd_buf,
  input  logic                         i_rd_beat1,
  input  logic [     OFFSET_WIDTH-1:0] i_rd_end,
  input  logic                         i_rd_pad,
  output logic [bl_pkg::PHY_WIDTH-1:0] o_beat
);

  import bl_pkg::*;

  localparam int unsigned LANES = SEGBUF_BANKS;
  localparam int unsigned SLOT_BYTES = 8;
  localparam int unsigned FLIT_SLOTS = FLIT_PAYLOAD_BYTES / SLOT_BYTES;
  localparam int unsigned SLOTS = FLITS * FLIT_SLOTS;
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);
  localparam int unsigned POS_WIDTH = OFFSET_WIDTH + 1;
  localparam int unsigned HDR_SPAN = 2;
  localparam int unsigned HDR_WIDTH = SEG_HDR_BYTES * 8;
  localparam int unsigned HALVES = 2 * FLITS;
  localparam logic [7:0] PAD_BYTE = {3'b000, CH_PAD};

  localparam int unsigned CLASSES = 3;

  typedef logic [SLOTS-1:0] slot_map_t;

  // slots by index modulo 3; the ring has a multiple of 3 slots, so the slot
  // after one of class c is of class c + 1 everywhere, wrap included
  function automatic slot_map_t class_slots(input int unsigned slot_class);
    slot_map_t map;
    for (int s = 0; s < SLOTS; s++) begin
      map[s] = (s % CLASSES) == slot_class;
    end
    return map;
  endfunction

  function automatic slot_map_t rotate_up(input slot_map_t map);
    return {map[SLOTS-2:0], map[SLOTS-1]};
  endfunction

  // slot of a payload offset, counted from the start of buffer 0
  function automatic slot_map_t slot_of(input logic [BUF_WIDTH-1:0] buf_index,
                                        input logic [SLOT_WIDTH-1:0] slot_in_flit);
    logic [SLOT_WIDTH:0] slot;
    slot = (SLOT_WIDTH + 1)'(slot_in_flit) + (SLOT_WIDTH + 1)'(buf_index) * (SLOT_WIDTH + 1)'(FLIT_SLOTS);
    if (slot >= (SLOT_WIDTH + 1)'(SLOTS)) begin
      slot = slot - (SLOT_WIDTH + 1)'(SLOTS);
    end
    return slot_map_t'(1) << slot;
  endfunction

  function automatic logic [BUF_WIDTH-1:0] buf_after(input logic [BUF_WIDTH-1:0] index);
    return (index == BUF_WIDTH'(FLITS - 1)) ? '0 : index + 1'b1;
  endfunction

  // byte rotation toward higher bytes, in three mux stages
  function automatic logic [SLOT_BYTES*8-1:0] rotate_bytes(input logic [SLOT_BYTES*8-1:0] data,
                                                           input logic [2:0] shift);
    if (shift[0]) data = {data[55:0], data[63:56]};
    if (shift[1]) data = {data[47:0], data[63:48]};
    if (shift[2]) data = {data[31:0], data[63:32]};
    return data;
  endfunction

  // read lanes: each word is rotated once and lands in two neighbouring slots
  logic [LANES-1:0] lane_valid;
  slot_map_t [LANES-1:0] lane_lo;
  slot_map_t [LANES-1:0] lane_hi;
  logic [LANES-1:0][SLOT_BYTES-1:0] lane_mask_lo;
  logic [LANES-1:0][SLOT_BYTES-1:0] lane_mask_hi;
  slot_map_t [LANES-1:0] lane_hit;
  logic [LANES-1:0][CLASSES-1:0][SLOT_BYTES-1:0] lane_mask;
  logic [LANES-1:0][SLOT_BYTES-1:0][7:0] lane_data;
  logic [LANES-1:0][BUF_WIDTH-1:0] lane_buf;

  assign lane_valid = i_rd_valid & ~{LANES{i_drain}};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [BUF_WIDTH-1:0] tag_buf;
      logic [POS_WIDTH-1:0] pos;
      logic [2:0] shift;
      logic [SLOT_BYTES-1:0] keep;
      logic [2*SLOT_BYTES-1:0] mask;

      tag_buf = i_rd_tag[l][OFFSET_WIDTH+:BUF_WIDTH];
      pos = POS_WIDTH'(i_rd_tag[l][OFFSET_WIDTH-1:0]) + {i_rd_word[l], 3'b000};
      shift = pos[2:0];
      lane_buf[l] = (pos >= POS_WIDTH'(FLIT_PAYLOAD_BYTES)) ? buf_after(tag_buf) : tag_buf;
      lane_lo[l] = slot_of(tag_buf, SLOT_WIDTH'(pos[POS_WIDTH-1:3]));
      lane_hi[l] = rotate_up(lane_lo[l]);
      keep = SLOT_BYTES'((16'h1 << i_rd_bytes[l]) - 1'b1);
      mask = (2 * SLOT_BYTES)'(keep) << shift;
      lane_mask_lo[l] = mask[SLOT_BYTES-1:0];
      lane_mask_hi[l] = mask[2*SLOT_BYTES-1:SLOT_BYTES];
      lane_hit[l] = lane_valid[l] ? (lane_lo[l] | lane_hi[l]) : '0;
      for (int c = 0; c < CLASSES; c++) begin
        logic lo_here;
        logic hi_here;
        lo_here = (lane_lo[l] & class_slots(c)) != '0;
        hi_here = (lane_hi[l] & class_slots(c)) != '0;
        lane_mask[l][c] = ({SLOT_BYTES{lo_here}} & lane_mask_lo[l])
            | ({SLOT_BYTES{hi_here}} & lane_mask_hi[l]);
      end
      lane_data[l] = rotate_bytes(i_rd_data[l], shift);
    end
  end

  // words returned per flit buffer, counted where their first byte lands
  always_comb begin
    for (int f = 0; f < FLITS; f++) begin
      o_ret_words[f] = '0;
      for (int l = 0; l < LANES; l++) begin
        o_ret_words[f] = o_ret_words[f] + RETURN_WIDTH'(lane_valid[l] && lane_buf[l] == BUF_WIDTH'(f));
      end
    end
  end

  // Header lane over two slots. A tunnel segment starts a flit, so only the
  // 3-byte stream header is shifted within a slot. A header never crosses a
  // flit, so its two slots differ in parity: even slots take one bus and odd
  // slots the other, and a buffer byte sees one header source.
  slot_map_t [HDR_SPAN-1:0] hdr_slot;
  logic [HDR_SPAN-1:0][SLOT_BYTES-1:0] hdr_mask;
  logic [SLOT_BYTES-1:0][7:0] hdr_even;
  logic [SLOT_BYTES-1:0][7:0] hdr_odd;
  slot_map_t hdr_hit;
  logic [SLOT_BYTES-1:0] hdr_mask_even;
  logic [SLOT_BYTES-1:0] hdr_mask_odd;

  always_comb begin
    logic [HDR_SPAN*SLOT_BYTES-1:0][7:0] window;
    logic [HDR_SPAN*SLOT_BYTES-1:0] mask;
    slot_map_t first_slot;
    logic first_odd;

    if (i_hdr_tunnel) begin
      mask   = (HDR_SPAN * SLOT_BYTES)'(i_hdr_mask);
      window = (HDR_SPAN * SLOT_BYTES * 8)'(i_hdr_bytes);
    end else begin
      mask   = (HDR_SPAN * SLOT_BYTES)'((1 << SEG_HDR_BYTES) - 1) << i_hdr_offset[2:0];
      window = '0;
      for (int r = 0; r < SLOT_BYTES; r++) begin
        if (i_hdr_offset[2:0] == 3'(r)) begin
          window[r+:SEG_HDR_BYTES] = i_hdr_bytes[HDR_WIDTH-1:0];
        end
      end
    end
    first_slot = i_hdr_write ? slot_of(i_hdr_buf, SLOT_WIDTH'(i_hdr_offset[OFFSET_WIDTH-1:3])) : '0;
    hdr_slot[0] = first_slot;
    hdr_slot[1] = rotate_up(first_slot);
    hdr_mask = mask;
    first_odd = i_hdr_offset[3] ^ i_hdr_buf[0];
    hdr_even = first_odd ? window[SLOT_BYTES+:SLOT_BYTES] : window[0+:SLOT_BYTES];
    hdr_odd = first_odd ? window[0+:SLOT_BYTES] : window[SLOT_BYTES+:SLOT_BYTES];
    // the second slot counts only when used, because past the last flit it
    // wraps to slot 0, which has the parity of slot 20
    hdr_hit = hdr_slot[0] | (hdr_mask[1] != '0 ? hdr_slot[1] : '0);
    hdr_mask_even = first_odd ? hdr_mask[1] : hdr_mask[0];
    hdr_mask_odd = first_odd ? hdr_mask[0] : hdr_mask[1];
  end

  // byte selects, five sources per byte
  logic [SLOTS-1:0][SLOT_BYTES-1:0] byte_en;
  logic [SLOTS-1:0][SLOT_BYTES-1:0][7:0] byte_data;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < SLOT_BYTES; j++) begin
        logic hdr_sel;
        byte_en[s][j]   = 1'b0;
        byte_data[s][j] = '0;
        for (int l = 0; l < LANES; l++) begin
          logic lane_sel;
          lane_sel = lane_hit[l][s] && lane_mask[l][s%CLASSES][j];
          byte_en[s][j] = byte_en[s][j] || lane_sel;
          byte_data[s][j] = byte_data[s][j] | ({8{lane_sel}} & lane_data[l][j]);
        end
        hdr_sel = hdr_hit[s] && ((s % 2 == 0) ? hdr_mask_even[j] : hdr_mask_odd[j]);
        byte_en[s][j] = byte_en[s][j] || hdr_sel;
        byte_data[s][j] = byte_data[s][j] | ({8{hdr_sel}} & ((s % 2 == 0) ? hdr_even[j] : hdr_odd[j]));
      end
    end
  end

  // storage, one clock gate per byte
  logic [SLOTS*SLOT_BYTES-1:0][7:0] buf_bytes;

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

      assign buf_bytes[s*SLOT_BYTES+j] = byte_r;
    end
  end

  // Beat read. Payload bytes 0 to 27 go to beat bytes 4 to 31 and bytes 28 to
  // 55 to beat bytes 0 to 27, so every byte picks one of six half-flits. The
  // selects carry the padding, which keeps each byte a single and-or.
  always_comb begin
    for (int b = 0; b < PHY_BYTES; b++) begin
      logic [OFFSET_WIDTH-1:0] pos;
      logic in_payload;
      logic [HALVES-1:0] select;
      logic [7:0] value;

      pos = i_rd_beat1 ? OFFSET_WIDTH'(HALF_BYTES + b) : OFFSET_WIDTH'(b - FLIT_HDR_BYTES);
      in_payload = i_rd_enable && (i_rd_beat1 ? (b < HALF_BYTES) : (b >= FLIT_HDR_BYTES));
      select = '0;
      for (int h = 0; h < HALVES; h++) begin
        select[h] = in_payload && (i_rd_buf == BUF_WIDTH'(h / 2)) && (i_rd_beat1 == 1'(h % 2))
            && (pos < i_rd_end);
      end
      value = (in_payload && i_rd_pad && pos == i_rd_end) ? PAD_BYTE : 8'h00;
      for (int h = 0; h < HALVES; h += 2) begin
        if (b >= FLIT_HDR_BYTES) begin
          value = value | ({8{select[h]}} & buf_bytes[h*HALF_BYTES+b-FLIT_HDR_BYTES]);
        end
        if (b < HALF_BYTES) begin
          value = value | ({8{select[h+1]}} & buf_bytes[(h+1)*HALF_BYTES+b]);
        end
      end
      o_beat[8*b+:8] = value;
    end
  end

`ifndef SYNTHESIS
  logic [SLOTS-1:0][SLOT_BYTES-1:0] byte_writers_over;
  int unsigned hdr_lane_used;

  assign hdr_lane_used = i_hdr_tunnel ? $countones(i_hdr_mask) : SEG_HDR_BYTES;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < SLOT_BYTES; j++) begin
        int unsigned writers;
        writers = 0;
        for (int l = 0; l < LANES; l++) begin
          writers += int'(lane_valid[l] && lane_lo[l][s] && lane_mask_lo[l][j]);
          writers += int'(lane_valid[l] && lane_hi[l][s] && lane_mask_hi[l][j]);
        end
        for (int k = 0; k < HDR_SPAN; k++) begin
          writers += int'(hdr_slot[k][s] && hdr_mask[k][j]);
        end
        byte_writers_over[s][j] = writers > 1;
      end
    end
  end

  header_in_own_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hdr_hit & ~(slot_map_t'((1 << FLIT_SLOTS) - 1) << (FLIT_SLOTS * i_hdr_buf))) == '0);
  one_writer_per_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) byte_writers_over == '0);
  header_in_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_write |-> 32'(i_hdr_offset) + hdr_lane_used <= FLIT_PAYLOAD_BYTES);
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    return_bytes_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[l] |-> i_rd_bytes[l] != '0 && i_rd_bytes[l] <= 4'(SLOT_BYTES));
  end
`endif

endmodule
