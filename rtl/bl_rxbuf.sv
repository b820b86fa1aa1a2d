module bl_rxbuf #(
    parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
    parameter int unsigned RX_SLOTS = bl_pkg::RX_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                              i_piece_valid,
    input bl_pkg::seg_hdr_t                                  i_piece_hdr,
    input logic                                              i_piece_first,
    input logic                                              i_piece_last,
    input logic             [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0] i_piece_data,
    input logic             [bl_pkg::FLIT_PAYLOAD_BYTES-1:0] i_piece_mask,

    output logic [NUM_CHANNELS-1:0]                              o_m_axis_tvalid,
    input  logic [NUM_CHANNELS-1:0]                              i_m_axis_tready,
    output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] o_m_axis_tdata,
    output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] o_m_axis_tkeep,
    output logic [NUM_CHANNELS-1:0]                              o_m_axis_tlast,
    output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_USER_WIDTH-1:0] o_m_axis_tuser,

    output bl_pkg::credit_count_t [bl_pkg::CC_TUNNEL_REQ-1:0] o_credit,
    input  logic                                              i_flush,
    output logic                                              o_seg_drop
);

  import bl_pkg::*;

  localparam int unsigned SLOT_WIDTH = $clog2(RX_SLOTS);
  localparam int unsigned CHANNEL_WIDTH = $clog2(NUM_CHANNELS);
  localparam int unsigned NUM_BANKS = RXBUF_DATA_BANKS;
  localparam int unsigned NUM_LANES = EGRESS_LANES;
  localparam int unsigned WORD_WIDTH = $clog2(NUM_BANKS);
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned WORD_BYTES = WORD_BITS / 8;
  localparam int unsigned NUM_CLASSES = CC_TUNNEL_REQ;
  localparam int unsigned HDR_BITS = $bits(seg_hdr_t);

  typedef logic [SLOT_WIDTH-1:0] slot_t;

  // piece intake
  logic                                                   piece_live;
  logic                                                   piece_new;
  logic                                                   piece_more;
  logic          [CHANNEL_WIDTH-1:0]                      piece_channel;
  logic                                                   allowed;
  logic                                                   take;
  logic                                                   drop_full;
  logic                                                   drop_no_sop;
  logic                                                   write_en;
  slot_t                                                  write_slot;
  logic                                                   link;
  // reserved and channel fields of a stored header are not needed again
  /* verilator lint_off UNUSEDSIGNAL */
  seg_hdr_t                                               link_hdr;
  seg_hdr_t                                               meta_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [CHANNEL_WIDTH-1:0]                      link_channel;

  logic                                                   open_valid_r;
  logic                                                   open_drop_r;
  slot_t                                                  open_slot_r;
  seg_hdr_t                                               open_hdr_r;
  logic          [ NUM_CHANNELS-1:0]                      in_packet_nxt;
  logic          [ NUM_CHANNELS-1:0]                      in_packet_r;
  logic                                                   seg_drop_r;

  logic                                                   ready_valid;
  slot_t                                                  ready_slot;
  logic          [     RX_SLOTS-1:0]                      release_map;
  logic          [     RX_SLOTS-1:0]                      free_map;

  // per-port signals
  logic          [ NUM_CHANNELS-1:0]                      port_link;
  logic          [ NUM_CHANNELS-1:0]                      port_link_write;
  slot_t         [ NUM_CHANNELS-1:0]                      port_tail;
  logic          [ NUM_CHANNELS-1:0]                      port_start_req;
  logic          [ NUM_CHANNELS-1:0]                      port_start;
  slot_t         [ NUM_CHANNELS-1:0]                      port_head;
  logic          [ NUM_CHANNELS-1:0]                      port_next_read;
  logic          [ NUM_CHANNELS-1:0]                      port_commit;
  logic          [ NUM_CHANNELS-1:0]                      port_req;
  logic          [ NUM_CHANNELS-1:0][     WORD_WIDTH-1:0] port_word;
  slot_t         [ NUM_CHANNELS-1:0]                      port_slot;
  logic          [ NUM_CHANNELS-1:0][     WORD_BYTES-1:0] port_keep;
  logic          [ NUM_CHANNELS-1:0]                      port_end;
  logic          [ NUM_CHANNELS-1:0]                      port_last;
  logic          [ NUM_CHANNELS-1:0][AXIS_USER_WIDTH-1:0] port_user;
  logic          [ NUM_CHANNELS-1:0]                      port_pool;
  logic          [ NUM_CHANNELS-1:0]                      port_grant;
  logic          [ NUM_CHANNELS-1:0]                      port_land;
  logic          [ NUM_CHANNELS-1:0][      WORD_BITS-1:0] port_land_data;
  logic          [ NUM_CHANNELS-1:0][     WORD_BYTES-1:0] port_land_keep;
  logic          [ NUM_CHANNELS-1:0]                      port_land_last;
  logic          [ NUM_CHANNELS-1:0][AXIS_USER_WIDTH-1:0] port_land_user;

  // segment shapes
  logic          [   WORD_WIDTH-1:0]                      link_last_word;
  logic          [   WORD_BYTES-1:0]                      link_tail_keep;
  logic                                                   link_skip;
  logic          [   WORD_WIDTH-1:0]                      meta_last_word;
  logic          [   WORD_BYTES-1:0]                      meta_tail_keep;
  logic                                                   meta_skip;

  // banks
  logic          [    NUM_BANKS-1:0]                      data_rd_en;
  slot_t         [    NUM_BANKS-1:0]                      data_rd_addr;
  logic          [    NUM_BANKS-1:0][      WORD_BITS-1:0] data_rd_data;
  logic          [    NUM_BANKS-1:0]                      data_wr_en;
  logic          [    NUM_BANKS-1:0][      WORD_BITS-1:0] data_wr_mask;
  logic                                                   meta_rd_en;
  slot_t                                                  meta_rd_addr;
  logic                                                   link_rd_en;
  // the metadata and link words use only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    WORD_BITS-1:0]                      meta_rd_data;
  logic          [    WORD_BITS-1:0]                      link_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   link_wr_en;
  slot_t                                                  link_wr_addr;
  slot_t                                                  next_slot;
  slot_t                                                  commit_slot;

  // egress allocation and lanes
  logic          [    NUM_BANKS-1:0]                      bank_grant;
  logic          [    NUM_BANKS-1:0][   NUM_CHANNELS-1:0] bank_port;
  logic          [    NUM_LANES-1:0][      NUM_BANKS-1:0] lane_bank;
  logic          [    NUM_LANES-1:0][   NUM_CHANNELS-1:0] lane_port;
  logic          [    NUM_LANES-1:0]                      lane_valid_r;
  logic          [    NUM_LANES-1:0][   NUM_CHANNELS-1:0] lane_port_r;
  logic          [    NUM_LANES-1:0][      NUM_BANKS-1:0] lane_bank_r;
  logic          [    NUM_LANES-1:0][     WORD_BYTES-1:0] lane_keep_r;
  logic          [    NUM_LANES-1:0]                      lane_last_r;
  logic          [    NUM_LANES-1:0]                      lane_end_r;
  logic          [    NUM_LANES-1:0][AXIS_USER_WIDTH-1:0] lane_user_r;
  slot_t         [    NUM_LANES-1:0]                      lane_slot_r;
  logic          [    NUM_LANES-1:0]                      lane_pool_r;
  logic          [    NUM_LANES-1:0][      WORD_BITS-1:0] lane_data;

  // credits
  logic          [  NUM_CLASSES-1:0][                1:0] credit_inc;
  credit_count_t [  NUM_CLASSES-1:0]                      credit_r;

  // last word index and the keep of that word
  function automatic logic [WORD_WIDTH+WORD_BYTES-1:0] shape_of(
      input logic [SEG_LEN_WIDTH-1:0] length);
    logic [SEG_LEN_WIDTH-1:0] last_byte;
    logic [WORD_BYTES-1:0] keep;
    last_byte = length - 1'b1;
    for (int k = 0; k < WORD_BYTES; k++) begin
      keep[k] = 3'(k) <= last_byte[2:0];
    end
    if (length == '0) begin
      return '0;
    end
    return {last_byte[SEG_LEN_WIDTH-1:3], keep};
  endfunction

  function automatic logic [NUM_CLASSES-1:0] class_of(input logic pool,
                                                      input logic [NUM_CHANNELS-1:0] port);
    logic [NUM_CLASSES-1:0] hit;
    hit = '0;
    hit[CC_RESERVED_BASE+:NUM_CHANNELS] = pool ? '0 : port;
    hit[CC_POOL_BASE+:NUM_CHANNELS] = pool ? port : '0;
    return hit;
  endfunction

  // piece intake
  // A piece that comes with the flush belongs to the old stream and is
  // ignored, as is a later piece of a segment cut by the flush.
  assign piece_live = i_piece_valid && !i_flush;
  assign piece_new = piece_live && i_piece_first;
  assign piece_more = piece_live && !i_piece_first && open_valid_r;
  assign piece_channel = i_piece_hdr.channel[CHANNEL_WIDTH-1:0];
  assign allowed = i_piece_hdr.sop || in_packet_r[piece_channel];
  assign take = piece_new && allowed && ready_valid;
  assign drop_full = piece_new && allowed && !ready_valid;
  assign drop_no_sop = piece_new && !allowed;
  assign write_en = take || (piece_more && !open_drop_r);
  assign write_slot = i_piece_first ? ready_slot : open_slot_r;
  assign link = write_en && i_piece_last;
  assign link_hdr = i_piece_first ? i_piece_hdr : open_hdr_r;
  assign link_channel = link_hdr.channel[CHANNEL_WIDTH-1:0];

  always_comb begin
    in_packet_nxt = in_packet_r;
    if (piece_new && allowed) begin
      in_packet_nxt[piece_channel] = !i_piece_hdr.eop;
    end
    if (i_flush) begin
      in_packet_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (piece_new) begin
      open_slot_r <= ready_slot;
      open_hdr_r  <= i_piece_hdr;
      open_drop_r <= !take;
    end
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
      in_packet_r  <= '0;
      seg_drop_r   <= 1'b0;
    end else begin
      if (i_flush) begin
        open_valid_r <= 1'b0;
      end else if (piece_new) begin
        open_valid_r <= !i_piece_last;
      end else if (piece_more && i_piece_last) begin
        open_valid_r <= 1'b0;
      end
      in_packet_r <= in_packet_nxt;
      seg_drop_r  <= drop_full || drop_no_sop;
    end
  end

  assign o_seg_drop = seg_drop_r;

  // free list
  bl_rxbuf_free #(
      .RX_SLOTS(RX_SLOTS)
  ) u_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_take       (take),
      .o_ready_valid(ready_valid),
      .o_ready_slot (ready_slot),
      .i_release    (release_map),
      .o_free_map   (free_map)
  );

  // segment shapes
  assign {link_last_word, link_tail_keep} = shape_of(link_hdr.length);
  assign link_skip = link_hdr.length == '0 && !link_hdr.eop;
  assign meta_hdr = meta_rd_data[HDR_BITS-1:0];
  assign {meta_last_word, meta_tail_keep} = shape_of(meta_hdr.length);
  assign meta_skip = meta_hdr.length == '0 && !meta_hdr.eop;
  assign next_slot = link_rd_data[SLOT_WIDTH-1:0];

  // data banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_data_bank
    logic [WORD_BYTES-1:0] byte_mask;

    assign byte_mask = i_piece_mask[b*WORD_BYTES+:WORD_BYTES];
    assign data_wr_en[b] = write_en && byte_mask != '0;

    for (genvar k = 0; k < WORD_BYTES; k++) begin : g_mask
      assign data_wr_mask[b][k*8+:8] = {8{byte_mask[k]}};
    end

    bl_ram_1r1w #(
        .DEPTH(RX_SLOTS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (data_rd_en[b]),
        .i_rd_addr(data_rd_addr[b]),
        .o_rd_data(data_rd_data[b]),
        .i_wr_en  (data_wr_en[b]),
        .i_wr_addr(write_slot),
        .i_wr_data(i_piece_data[b*WORD_BITS+:WORD_BITS]),
        .i_wr_mask(data_wr_mask[b])
    );
  end

  // metadata bank, written with the first piece
  bl_ram_1r1w #(
      .DEPTH(RX_SLOTS),
      .WIDTH(WORD_BITS)
  ) u_meta_ram (
      .i_clk    (i_clk),
      .i_rd_en  (meta_rd_en),
      .i_rd_addr(meta_rd_addr),
      .o_rd_data(meta_rd_data),
      .i_wr_en  (take),
      .i_wr_addr(ready_slot),
      .i_wr_data(WORD_BITS'(i_piece_hdr)),
      .i_wr_mask(WORD_BITS'({HDR_BITS{1'b1}}))
  );

  // link bank, written when a segment joins a non-empty list
  bl_ram_1r1w #(
      .DEPTH(RX_SLOTS),
      .WIDTH(WORD_BITS)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_rd_en  (link_rd_en),
      .i_rd_addr(meta_rd_addr),
      .o_rd_data(link_rd_data),
      .i_wr_en  (link_wr_en),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(WORD_BITS'(write_slot)),
      .i_wr_mask(WORD_BITS'({SLOT_WIDTH{1'b1}}))
  );

  always_comb begin
    port_link = '0;
    port_link[link_channel] = link;
    link_wr_en = |port_link_write;
    link_wr_addr = port_tail[link_channel];
  end

  // next segment fetch, one port per cycle
  always_comb begin
    meta_rd_en   = |port_start;
    meta_rd_addr = '0;
    link_rd_en   = 1'b0;
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      if (port_start[p]) begin
        meta_rd_addr = meta_rd_addr | port_head[p];
        link_rd_en   = link_rd_en | port_next_read[p];
      end
    end
  end

  always_comb begin
    commit_slot = '0;
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      if (port_commit[p]) begin
        commit_slot = commit_slot | port_head[p];
      end
    end
  end

  // egress allocation
  bl_rxbuf_alloc #(
      .NUM_PORTS(NUM_CHANNELS),
      .NUM_BANKS(NUM_BANKS),
      .NUM_LANES(NUM_LANES)
  ) u_alloc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (port_req & {NUM_CHANNELS{!i_flush}}),
      .i_bank       (port_word),
      .o_grant      (port_grant),
      .o_bank_grant (bank_grant),
      .o_bank_port  (bank_port),
      .o_lane_bank  (lane_bank),
      .i_start_req  (port_start_req & {NUM_CHANNELS{!i_flush}}),
      .o_start_grant(port_start)
  );

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      data_rd_en[b]   = bank_grant[b];
      data_rd_addr[b] = '0;
      for (int p = 0; p < NUM_CHANNELS; p++) begin
        if (bank_port[b][p]) begin
          data_rd_addr[b] = data_rd_addr[b] | port_slot[p];
        end
      end
    end
  end

  // lanes carry the granted words to their ports
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_port[l] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (lane_bank[l][b]) begin
          lane_port[l] = lane_port[l] | bank_port[b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_port_r[l] <= lane_port[l];
      lane_bank_r[l] <= lane_bank[l];
      lane_keep_r[l] <= '0;
      lane_last_r[l] <= 1'b0;
      lane_end_r[l]  <= 1'b0;
      lane_user_r[l] <= '0;
      lane_slot_r[l] <= '0;
      lane_pool_r[l] <= 1'b0;
      for (int p = 0; p < NUM_CHANNELS; p++) begin
        if (lane_port[l][p]) begin
          lane_keep_r[l] <= port_keep[p];
          lane_last_r[l] <= port_last[p];
          lane_end_r[l]  <= port_end[p];
          lane_user_r[l] <= port_user[p];
          lane_slot_r[l] <= port_slot[p];
          lane_pool_r[l] <= port_pool[p];
        end
      end
    end
    if (!i_rst_n) begin
      lane_valid_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_valid_r[l] <= |lane_bank[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_data[l] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (lane_bank_r[l][b]) begin
          lane_data[l] = lane_data[l] | data_rd_data[b];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      port_land[p] = 1'b0;
      port_land_data[p] = '0;
      port_land_keep[p] = '0;
      port_land_last[p] = 1'b0;
      port_land_user[p] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_valid_r[l] && lane_port_r[l][p]) begin
          port_land[p] = 1'b1;
          port_land_data[p] = port_land_data[p] | lane_data[l];
          port_land_keep[p] = port_land_keep[p] | lane_keep_r[l];
          port_land_last[p] = port_land_last[p] | lane_last_r[l];
          port_land_user[p] = port_land_user[p] | lane_user_r[l];
        end
      end
    end
  end

  // egress ports
  for (genvar p = 0; p < NUM_CHANNELS; p++) begin : g_port
    bl_rxbuf_port #(
        .RX_SLOTS(RX_SLOTS)
    ) u_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (i_flush),
        .i_link          (port_link[p]),
        .i_link_slot     (write_slot),
        .i_link_last_word(link_last_word),
        .i_link_tail_keep(link_tail_keep),
        .i_link_sop      (link_hdr.sop),
        .i_link_eop      (link_hdr.eop),
        .i_link_tuser    (link_hdr.tuser),
        .i_link_pool     (link_hdr.pool),
        .i_link_skip     (link_skip),
        .o_link_write    (port_link_write[p]),
        .o_tail          (port_tail[p]),
        .o_start_req     (port_start_req[p]),
        .i_start         (port_start[p]),
        .o_head          (port_head[p]),
        .o_next_read     (port_next_read[p]),
        .o_commit        (port_commit[p]),
        .i_meta_last_word(meta_last_word),
        .i_meta_tail_keep(meta_tail_keep),
        .i_meta_sop      (meta_hdr.sop),
        .i_meta_eop      (meta_hdr.eop),
        .i_meta_tuser    (meta_hdr.tuser),
        .i_meta_pool     (meta_hdr.pool),
        .i_meta_skip     (meta_skip),
        .i_next_slot     (next_slot),
        .o_req           (port_req[p]),
        .o_word          (port_word[p]),
        .o_slot          (port_slot[p]),
        .o_beat_keep     (port_keep[p]),
        .o_beat_end      (port_end[p]),
        .o_beat_last     (port_last[p]),
        .o_beat_user     (port_user[p]),
        .o_pool          (port_pool[p]),
        .i_grant         (port_grant[p]),
        .i_land          (port_land[p]),
        .i_land_data     (port_land_data[p]),
        .i_land_keep     (port_land_keep[p]),
        .i_land_last     (port_land_last[p]),
        .i_land_tuser    (port_land_user[p]),
        .o_tvalid        (o_m_axis_tvalid[p]),
        .i_tready        (i_m_axis_tready[p]),
        .o_tdata         (o_m_axis_tdata[p]),
        .o_tkeep         (o_m_axis_tkeep[p]),
        .o_tlast         (o_m_axis_tlast[p]),
        .o_tuser         (o_m_axis_tuser[p])
    );
  end

  // slot release and credit return
  // A slot is released when its last word lands in the output buffer, or at
  // once for a zero-length segment without eop. The release in the flush
  // cycle is dropped because the flush frees everything.
  always_comb begin
    logic [NUM_CHANNELS-1:0] drop_port;
    logic [ NUM_CLASSES-1:0] hit;
    release_map = '0;
    credit_inc  = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_valid_r[l] && lane_end_r[l] && !i_flush) begin
        release_map[lane_slot_r[l]] = 1'b1;
        hit = class_of(lane_pool_r[l], lane_port_r[l]);
        for (int k = 0; k < NUM_CLASSES; k++) begin
          credit_inc[k] = credit_inc[k] + 2'(hit[k]);
        end
      end
    end
    if (|port_commit && meta_skip) begin
      release_map[commit_slot] = 1'b1;
      hit = class_of(meta_hdr.pool, port_commit);
      for (int k = 0; k < NUM_CLASSES; k++) begin
        credit_inc[k] = credit_inc[k] + 2'(hit[k]);
      end
    end
    drop_port = '0;
    drop_port[piece_channel] = drop_full || drop_no_sop;
    hit = class_of(i_piece_hdr.pool, drop_port);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      credit_inc[k] = credit_inc[k] + 2'(hit[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      credit_r <= '0;
    end else begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        credit_r[k] <= credit_r[k] + CREDIT_COUNT_WIDTH'(credit_inc[k]);
      end
    end
  end

  assign o_credit = credit_r;

`ifndef SYNTHESIS
  logic [RX_SLOTS-1:0] allocated_r;
  int unsigned used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      allocated_r <= '0;
      used_r <= 0;
    end else begin
      allocated_r <= (allocated_r & ~release_map) | (take ? RX_SLOTS'(1) << ready_slot : '0);
      used_r <= used_r + 32'(take) - $countones(release_map);
    end
    if (i_rst_n && drop_full) begin
      $warning("bl_rxbuf: segment on channel %0d dropped, no free slot", piece_channel);
    end
  end

  a_alloc_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> !allocated_r[ready_slot] && !free_map[ready_slot])
  else $error("bl_rxbuf: slot %0d allocated twice", ready_slot);

  a_release_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_flush |-> (release_map & ~allocated_r) == '0)
  else $error("bl_rxbuf: released a slot that was not allocated");

  a_slot_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_map
  ) + 32'(ready_valid) + used_r == RX_SLOTS)
  else $error("bl_rxbuf: free plus used slots differ from %0d", RX_SLOTS);

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_piece_valid && i_piece_first |-> 32'(i_piece_hdr.channel) < NUM_CHANNELS);

  a_piece_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_piece_valid && !i_flush && open_valid_r |-> !i_piece_first)
  else $error("bl_rxbuf: new segment before the last piece of the open one");

  a_zero_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    piece_new && i_piece_hdr.length == '0 |-> i_piece_last && i_piece_mask == '0);

  a_meta_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(meta_rd_en && take && meta_rd_addr == ready_slot));

  a_link_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(link_rd_en && link_wr_en && meta_rd_addr == link_wr_addr));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_data_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(data_rd_en[b] && data_wr_en[b] && data_rd_addr[b] == write_slot))
    else $error("bl_rxbuf: bank %0d row %0d read while written", b, write_slot);
  end

  a_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_commit));
`endif

endmodule
