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
    input logic             [     bl_pkg::SEG_LEN_WIDTH-1:0] i_piece_offset,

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
  localparam int unsigned CHANNEL_WIDTH = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned NUM_BANKS = RXBUF_DATA_BANKS;
  localparam int unsigned NUM_LANES = EGRESS_LANES;
  localparam int unsigned WORD_WIDTH = $clog2(NUM_BANKS);
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned WORD_BYTES = WORD_BITS / 8;
  localparam int unsigned NUM_CLASSES = CC_TUNNEL_REQ;
  localparam int unsigned DROP_DELAY = 3;
  localparam int unsigned MAX_ENDS = 2;
  localparam int unsigned RELEASE_DEPTH = 4;
  localparam int unsigned PENDING_WIDTH = $clog2(RELEASE_DEPTH + 1);

  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [NUM_CLASSES-1:0] class_t;

  // a slot release waiting for the free map and the counters
  typedef struct packed {
    slot_t slot;
    logic pool;
    logic [CHANNEL_WIDTH-1:0] channel;
  } release_t;

  // stored with the segment in the metadata bank
  typedef struct packed {
    logic [SEG_LEN_WIDTH-1:0] offset;
    seg_hdr_t hdr;
  } meta_t;

  localparam int unsigned META_BITS = $bits(meta_t);

  // piece intake
  logic                                            piece_live;
  logic                                            piece_new;
  logic                                            piece_more;
  logic     [CHANNEL_WIDTH-1:0]                    piece_channel;
  logic                                            allowed;
  logic                                            take;
  logic                                            drop;
  logic                                            write_en;
  slot_t                                           write_slot;
  logic                                            link;
  seg_hdr_t                                        link_hdr;
  logic     [SEG_LEN_WIDTH-1:0]                    link_offset;
  logic     [CHANNEL_WIDTH-1:0]                    link_channel;
  logic     [ NUM_CHANNELS-1:0]                    in_packet_nxt;
  logic     [ NUM_CHANNELS-1:0]                    in_packet_r;
  logic                                            open_valid_r;
  logic                                            open_drop_r;
  slot_t                                           open_slot_r;
  seg_hdr_t                                        open_hdr_r;
  logic     [SEG_LEN_WIDTH-1:0]                    open_offset_r;
  logic                                            ready_valid;
  slot_t                                           ready_slot;

  // banks
  logic     [    NUM_BANKS-1:0]                    data_wr_en;
  logic     [    NUM_BANKS-1:0][    WORD_BITS-1:0] data_wr_mask;
  logic     [    NUM_BANKS-1:0]                    data_rd_en;
  slot_t    [    NUM_BANKS-1:0]                    data_rd_addr;
  logic     [    NUM_BANKS-1:0][    WORD_BITS-1:0] data_rd_data;
  logic                                            meta_rd_en;
  slot_t                                           meta_rd_addr;
  logic                                            link_rd_en;
  logic                                            link_wr_en;
  slot_t                                           link_wr_addr;
  // the metadata and link words use only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [    WORD_BITS-1:0]                    meta_rd_data;
  logic     [    WORD_BITS-1:0]                    link_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // segment fetch and load bus
  logic     [ NUM_CHANNELS-1:0]                    fetch_grant;
  logic     [ NUM_CHANNELS-1:0]                    fetch_after_r;
  logic     [ NUM_CHANNELS-1:0]                    turn_r;
  logic     [ NUM_CHANNELS-1:0]                    port_waiting;
  logic                                            fetch_valid_r;
  slot_t                                           fetch_slot_r;
  meta_t                                           fetched;
  // reserved and channel fields are not needed once the segment is linked
  /* verilator lint_off UNUSEDSIGNAL */
  seg_hdr_t                                        load_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [SEG_LEN_WIDTH-1:0]                    load_offset;
  slot_t                                           load_slot;
  logic     [   WORD_WIDTH-1:0]                    load_word;
  logic     [              2:0]                    load_shift;
  logic     [SEG_LEN_WIDTH-1:0]                    load_end;
  logic     [   WORD_WIDTH-1:0]                    load_end_word;
  logic     [   WORD_BYTES-1:0]                    load_end_keep;
  logic                                            load_null;
  logic                                            load_end_two;
  logic                                            load_early_end;

  // ports
  logic     [ NUM_CHANNELS-1:0]                    port_link;
  logic     [ NUM_CHANNELS-1:0]                    port_link_write;
  slot_t    [ NUM_CHANNELS-1:0]                    port_tail;
  logic     [ NUM_CHANNELS-1:0]                    port_fetch_req;
  logic     [ NUM_CHANNELS-1:0]                    port_fetch_urgent;
  logic     [ NUM_CHANNELS-1:0]                    port_keep;
  logic     [ NUM_CHANNELS-1:0]                    port_kept;
  slot_t    [ NUM_CHANNELS-1:0]                    port_head;
  logic     [ NUM_CHANNELS-1:0]                    port_head_linked;
  logic     [ NUM_CHANNELS-1:0]                    port_req;
  logic     [ NUM_CHANNELS-1:0]                    port_early;
  logic     [ NUM_CHANNELS-1:0][   WORD_WIDTH-1:0] port_word;
  logic     [ NUM_CHANNELS-1:0]                    port_two;
  logic     [ NUM_CHANNELS-1:0]                    port_end;
  slot_t    [ NUM_CHANNELS-1:0]                    port_slot;
  logic     [ NUM_CHANNELS-1:0][              2:0] port_shift;
  logic     [ NUM_CHANNELS-1:0]                    port_pool;
  logic     [ NUM_CHANNELS-1:0]                    port_grant;
  logic     [ NUM_CHANNELS-1:0]                    port_held_grant;
  logic     [ NUM_CHANNELS-1:0]                    port_land;

  // lanes
  logic     [    NUM_LANES-1:0][ NUM_CHANNELS-1:0] lane_port;
  logic     [    NUM_LANES-1:0]                    lane_active;
  logic     [    NUM_LANES-1:0][    NUM_BANKS-1:0] lane_second_bank;
  logic     [    NUM_LANES-1:0][   WORD_BYTES-1:0] lane_from_fresh;
  logic     [    NUM_LANES-1:0][   WORD_BYTES-1:0] lane_from_carry;
  logic     [    NUM_LANES-1:0][   WORD_BYTES-1:0] lane_from_second;
  logic     [    NUM_LANES-1:0][              5:0] lane_stage;
  logic     [    NUM_BANKS-1:0]                    fresh_bank;
  logic     [    WORD_BITS-1:0]                    fresh_data;
  logic     [    NUM_LANES-1:0][    WORD_BITS-1:0] lane_data;

  // release and credit return
  logic     [     MAX_ENDS-1:0]                    end_valid;
  logic     [     MAX_ENDS-1:0][ NUM_CHANNELS-1:0] end_port;
  slot_t    [     MAX_ENDS-1:0]                    end_slot;
  logic     [     MAX_ENDS-1:0]                    end_valid_r;
  logic     [     MAX_ENDS-1:0][ NUM_CHANNELS-1:0] end_port_r;
  slot_t    [     MAX_ENDS-1:0]                    end_slot_r;
  logic     [              1:0]                    end_room;
  logic     [PENDING_WIDTH-1:0]                    pending_r;
  logic     [PENDING_WIDTH-1:0]                    pending_kept;
  logic     [     MAX_ENDS-1:0]                    arrival_valid;
  release_t [     MAX_ENDS-1:0]                    arrival;
  logic                                            drop_event;
  logic                                            pop;
  logic     [RELEASE_DEPTH-1:0]                    queue_valid_nxt;
  logic     [RELEASE_DEPTH-1:0]                    queue_valid_r;
  release_t [RELEASE_DEPTH-1:0]                    queue_nxt;
  release_t [RELEASE_DEPTH-1:0]                    queue_r;
  logic                                            release_valid;
  slot_t                                           release_slot;
  logic     [ NUM_CHANNELS-1:0]                    event_port;
  logic                                            event_pool;
  logic     [   DROP_DELAY-1:0]                    drop_valid_r;
  logic     [   DROP_DELAY-1:0]                    drop_pool_r;
  logic     [   DROP_DELAY-1:0][CHANNEL_WIDTH-1:0] drop_channel_r;
  class_t                                          credit_event;

  // credit class of a channel's segment, one-hot
  function automatic class_t class_of(input logic pool, input logic [NUM_CHANNELS-1:0] channel);
    class_t hit;
    hit = '0;
    hit[CC_RESERVED_BASE+:NUM_CHANNELS] = pool ? '0 : channel;
    hit[CC_POOL_BASE+:NUM_CHANNELS] = pool ? channel : '0;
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
  assign drop = piece_new && !(allowed && ready_valid);
  assign write_en = take || (piece_more && !open_drop_r);
  assign write_slot = i_piece_first ? ready_slot : open_slot_r;
  assign link = write_en && i_piece_last;
  assign link_hdr = i_piece_first ? i_piece_hdr : open_hdr_r;
  assign link_offset = i_piece_first ? i_piece_offset : open_offset_r;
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
      open_slot_r   <= ready_slot;
      open_hdr_r    <= i_piece_hdr;
      open_offset_r <= i_piece_offset;
      open_drop_r   <= !take;
    end
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
      in_packet_r  <= '0;
    end else begin
      if (i_flush) begin
        open_valid_r <= 1'b0;
      end else if (piece_new) begin
        open_valid_r <= !i_piece_last;
      end else if (piece_more && i_piece_last) begin
        open_valid_r <= 1'b0;
      end
      in_packet_r <= in_packet_nxt;
    end
  end

  // free list
  bl_rxbuf_free #(
      .RX_SLOTS(RX_SLOTS)
  ) u_free (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_take        (take),
      .o_ready_valid (ready_valid),
      .o_ready_slot  (ready_slot),
      .i_release     (release_valid),
      .i_release_slot(release_slot)
  );

  // data banks, written at the payload positions of the flit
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
      .i_wr_data(WORD_BITS'({i_piece_offset, i_piece_hdr})),
      .i_wr_mask(WORD_BITS'({META_BITS{1'b1}}))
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
  end

  assign link_wr_en   = |port_link_write;
  assign link_wr_addr = port_tail[link_channel];

  // Segment fetch, one port per cycle. The port at the turn goes first. Then
  // a port whose last beat is granted or landing goes before a port with no
  // segment, so a streaming port does not wait behind idle ones. Within each
  // group the order is round robin from the last port served.
  always_comb begin
    logic [NUM_CHANNELS-1:0] urgent_upper;
    logic [NUM_CHANNELS-1:0] plain_upper;
    logic [NUM_CHANNELS-1:0] search;
    logic                    seen;
    urgent_upper = port_fetch_urgent & fetch_after_r;
    plain_upper = port_fetch_req & fetch_after_r;
    search = (plain_upper != '0) ? plain_upper : port_fetch_req;
    if (port_fetch_urgent != '0) begin
      search = (urgent_upper != '0) ? urgent_upper : port_fetch_urgent;
    end
    if ((port_fetch_req & turn_r) != '0) begin
      search = turn_r;
    end
    seen = 1'b0;
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      fetch_grant[p] = search[p] && !seen;
      seen = seen || search[p];
    end
  end

  // The turn passes to the next port in a cycle in which its port neither
  // asks for a fetch nor waits for a lane. A port at the turn has the first
  // fetch and the first new binding, so every ready port with a stored segment
  // is served once the turn has gone round.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= NUM_CHANNELS'(1);
    end else if ((turn_r & (port_fetch_req | port_waiting)) == '0) begin
      turn_r <= {turn_r[NUM_CHANNELS-2:0], turn_r[NUM_CHANNELS-1]};
    end
  end

  always_comb begin
    meta_rd_en   = |fetch_grant;
    meta_rd_addr = '0;
    link_rd_en   = |(fetch_grant & port_head_linked);
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      if (fetch_grant[p]) begin
        meta_rd_addr = meta_rd_addr | port_head[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_slot_r <= meta_rd_addr;
    if (!i_rst_n) begin
      fetch_after_r <= '0;
      fetch_valid_r <= 1'b0;
    end else begin
      if (meta_rd_en) begin
        for (int p = 0; p < NUM_CHANNELS; p++) begin
          fetch_after_r[p] <= (fetch_grant & ((NUM_CHANNELS'(1) << p) - 1'b1)) != '0;
        end
      end
      fetch_valid_r <= meta_rd_en && !i_flush;
    end
  end

  // load bus: the fetched segment, or else the segment linked in this cycle
  // to a port with nothing to read
  assign fetched = meta_rd_data[META_BITS-1:0];
  assign load_hdr = fetch_valid_r ? fetched.hdr : link_hdr;
  assign load_offset = fetch_valid_r ? fetched.offset : link_offset;
  assign load_slot = fetch_valid_r ? fetch_slot_r : write_slot;

  // shape of the segment in its slot: start word and shift, the word and keep
  // of its last beat, and whether its beats need a second word
  assign load_word = load_offset[SEG_LEN_WIDTH-1:3];
  assign load_shift = load_offset[2:0];
  assign load_null = load_hdr.length == '0 && !load_hdr.eop;

  always_comb begin
    logic [SEG_LEN_WIDTH-1:0] beats;
    logic [SEG_LEN_WIDTH-1:0] tail;
    beats = (load_hdr.length == '0) ? '0 : (load_hdr.length - 1'b1) >> 3;
    tail = load_hdr.length - (beats << 3);
    load_end = SEG_LEN_WIDTH'(load_word) + beats;
    if (load_end >= SEG_LEN_WIDTH'(NUM_BANKS)) begin
      load_end = load_end - SEG_LEN_WIDTH'(NUM_BANKS);
    end
    load_end_word = load_end[WORD_WIDTH-1:0];
    for (int k = 0; k < WORD_BYTES; k++) begin
      load_end_keep[k] = SEG_LEN_WIDTH'(k) < tail;
    end
    load_end_two = SEG_LEN_WIDTH'(load_shift) + tail > SEG_LEN_WIDTH'(WORD_BYTES);
  end

  // a segment of one beat ends at its first beat
  assign load_early_end = load_hdr.length <= SEG_LEN_WIDTH'(WORD_BYTES);

  // egress ports
  for (genvar p = 0; p < NUM_CHANNELS; p++) begin : g_port
    logic [NUM_LANES-1:0] lane_sel;

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_sel
      assign lane_sel[l] = lane_port[l][p];
    end

    bl_rxbuf_port #(
        .RX_SLOTS (RX_SLOTS),
        .NUM_LANES(NUM_LANES)
    ) u_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_flush        (i_flush),
        .i_link         (port_link[p]),
        .i_bypass_ok    (!fetch_valid_r),
        .i_link_slot    (write_slot),
        .o_link_write   (port_link_write[p]),
        .o_tail         (port_tail[p]),
        .o_fetch_req    (port_fetch_req[p]),
        .o_fetch_urgent (port_fetch_urgent[p]),
        .o_keep         (port_keep[p]),
        .i_kept         (port_kept[p]),
        .i_fetch        (fetch_grant[p]),
        .o_head         (port_head[p]),
        .o_head_linked  (port_head_linked[p]),
        .i_next_slot    (link_rd_data[SLOT_WIDTH-1:0]),
        .i_load_slot    (load_slot),
        .i_load_word    (load_word),
        .i_load_end_word(load_end_word),
        .i_load_shift   (load_shift),
        .i_load_end_keep(load_end_keep),
        .i_load_null    (load_null),
        .i_load_two     (load_shift != '0),
        .i_load_end_two (load_end_two),
        .i_load_sop     (load_hdr.sop),
        .i_load_eop     (load_hdr.eop),
        .i_load_user    (load_hdr.tuser),
        .i_load_pool    (load_hdr.pool),
        .o_req          (port_req[p]),
        .o_early        (port_early[p]),
        .o_req_word     (port_word[p]),
        .o_req_two      (port_two[p]),
        .o_req_end      (port_end[p]),
        .o_slot         (port_slot[p]),
        .o_shift        (port_shift[p]),
        .o_pool         (port_pool[p]),
        .i_grant        (port_grant[p]),
        .i_held_grant   (port_held_grant[p]),
        .i_lane_sel     (lane_sel),
        .i_lane_data    (lane_data),
        .o_land         (port_land[p]),
        .o_tvalid       (o_m_axis_tvalid[p]),
        .i_tready       (i_m_axis_tready[p]),
        .o_tdata        (o_m_axis_tdata[p]),
        .o_tkeep        (o_m_axis_tkeep[p]),
        .o_tlast        (o_m_axis_tlast[p]),
        .o_tuser        (o_m_axis_tuser[p])
    );
  end

  // lane allocation and bank reads
  bl_rxbuf_alloc #(
      .NUM_PORTS(NUM_CHANNELS),
      .RX_SLOTS (RX_SLOTS)
  ) u_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_req             (port_req),
      .i_word            (port_word),
      .i_two             (port_two),
      .i_end             (port_end),
      .i_slot            (port_slot),
      .i_shift           (port_shift),
      .i_end_room        (end_room),
      .i_keep            (port_keep),
      .i_turn            (turn_r),
      .i_early           (port_early),
      .i_early_word      (load_word),
      .i_early_two       (load_early_end ? load_end_two : load_shift != '0),
      .i_early_end       (load_early_end),
      .i_early_slot      (load_slot),
      .i_early_shift     (load_shift),
      .o_grant           (port_grant),
      .o_held_grant      (port_held_grant),
      .o_waiting         (port_waiting),
      .o_kept            (port_kept),
      .o_bank_rd_en      (data_rd_en),
      .o_bank_rd_addr    (data_rd_addr),
      .o_lane_port       (lane_port),
      .o_lane_active     (lane_active),
      .o_lane_second_bank(lane_second_bank),
      .o_lane_from_fresh (lane_from_fresh),
      .o_lane_from_carry (lane_from_carry),
      .o_lane_from_second(lane_from_second),
      .o_lane_stage      (lane_stage),
      .o_fresh_bank      (fresh_bank),
      .o_end_valid       (end_valid),
      .o_end_port        (end_port),
      .o_end_slot        (end_slot)
  );

  // lanes, with the first word of a new binding read once for all of them
  always_comb begin
    fresh_data = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fresh_data = fresh_data | (data_rd_data[b] & {WORD_BITS{fresh_bank[b]}});
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    bl_rxbuf_lane u_lane (
        .i_clk        (i_clk),
        .i_active     (lane_active[l]),
        .i_second_bank(lane_second_bank[l]),
        .i_from_fresh (lane_from_fresh[l]),
        .i_from_carry (lane_from_carry[l]),
        .i_from_second(lane_from_second[l]),
        .i_stage      (lane_stage[l]),
        .i_fresh_data (fresh_data),
        .i_bank_data  (data_rd_data),
        .o_data       (lane_data[l])
    );
  end

  // slot release and credit return
  // Up to two granted beats end a segment per cycle, and a slot is released
  // when its last beat lands. Releases wait in a short queue for the free map
  // and the counters, which take one per cycle. A dropped segment takes the
  // counters in a fixed cycle and holds the queue for that cycle. The
  // allocator grants an end only when the queue is sure to have room for it,
  // counting the ends granted and the drops seen before.
  always_comb begin
    logic [PENDING_WIDTH-1:0] room;
    pending_kept = (pending_r == '0) ? '0 : pending_r - 1'b1;
    room = PENDING_WIDTH'(RELEASE_DEPTH) - pending_kept - PENDING_WIDTH'(drop_valid_r[0]);
    end_room = (room >= PENDING_WIDTH'(MAX_ENDS)) ? 2'(MAX_ENDS) : 2'(room);
  end

  always_comb begin
    for (int e = 0; e < MAX_ENDS; e++) begin
      arrival_valid[e] = end_valid_r[e] && |(end_port_r[e] & port_land);
      arrival[e].slot = end_slot_r[e];
      arrival[e].pool = |(end_port_r[e] & port_pool);
      arrival[e].channel = '0;
      for (int p = 0; p < NUM_CHANNELS; p++) begin
        if (end_port_r[e][p]) begin
          arrival[e].channel = arrival[e].channel | CHANNEL_WIDTH'(p);
        end
      end
    end
  end

  assign drop_event = drop_valid_r[DROP_DELAY-1];
  assign pop = queue_valid_r[0] && !drop_event;

  // the head leaves unless a drop takes the counters, and arrivals join behind
  always_comb begin
    int fill;
    queue_valid_nxt = queue_valid_r;
    queue_nxt = queue_r;
    if (pop) begin
      queue_valid_nxt = queue_valid_r >> 1;
      for (int i = 0; i < RELEASE_DEPTH - 1; i++) begin
        queue_nxt[i] = queue_r[i+1];
      end
    end
    fill = $countones(queue_valid_nxt);
    for (int e = 0; e < MAX_ENDS; e++) begin
      if (arrival_valid[e] && fill < RELEASE_DEPTH) begin
        queue_valid_nxt[fill] = 1'b1;
        queue_nxt[fill] = arrival[e];
        fill = fill + 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    end_port_r <= end_port;
    end_slot_r <= end_slot;
    queue_r <= queue_nxt;
    drop_pool_r <= {drop_pool_r[DROP_DELAY-2:0], i_piece_hdr.pool};
    drop_channel_r <= {drop_channel_r[DROP_DELAY-2:0], piece_channel};
    if (!i_rst_n || i_flush) begin
      end_valid_r <= '0;
      queue_valid_r <= '0;
      pending_r <= '0;
      drop_valid_r <= '0;
    end else begin
      end_valid_r <= end_valid;
      queue_valid_r <= queue_valid_nxt;
      pending_r <= pending_kept + PENDING_WIDTH'(end_valid[0]) + PENDING_WIDTH'(end_valid[1])
          + PENDING_WIDTH'(drop_valid_r[0]);
      drop_valid_r <= {drop_valid_r[DROP_DELAY-2:0], drop};
    end
  end

  always_comb begin
    logic [CHANNEL_WIDTH-1:0] channel;
    channel = drop_event ? drop_channel_r[DROP_DELAY-1] : queue_r[0].channel;
    event_port = '0;
    event_port[channel] = drop_event || pop;
    event_pool = drop_event ? drop_pool_r[DROP_DELAY-1] : queue_r[0].pool;
    credit_event = class_of(event_pool, event_port);
  end

  assign release_valid = pop;
  assign release_slot  = queue_r[0].slot;
  assign o_seg_drop    = drop_valid_r[0];

  bl_rxbuf_credit #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_event (credit_event),
      .o_credit(o_credit)
  );

`ifndef SYNTHESIS
  logic [RX_SLOTS-1:0] allocated_r;
  int unsigned used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      allocated_r <= '0;
      used_r <= 0;
    end else begin
      allocated_r <= (allocated_r & ~(release_valid ? RX_SLOTS'(1) << release_slot : '0))
          | (take ? RX_SLOTS'(1) << ready_slot : '0);
      used_r <= used_r + 32'(take) - 32'(release_valid);
    end
    if (i_rst_n && piece_new && allowed && !ready_valid) begin
      $warning("bl_rxbuf: segment on channel %0d dropped, no free slot", piece_channel);
    end
  end

  a_alloc_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !allocated_r[ready_slot])
  else $error("bl_rxbuf: slot %0d allocated twice", ready_slot);

  a_release_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_valid && !i_flush |-> allocated_r[release_slot])
  else $error("bl_rxbuf: released slot %0d that was not allocated", release_slot);

  a_slot_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      u_free.free_r
  ) + 32'(ready_valid) + used_r == RX_SLOTS)
  else $error("bl_rxbuf: free plus used slots differ from %0d", RX_SLOTS);

  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      queue_valid_r
  ) - 32'(pop) + $countones(
      arrival_valid
  ) <= RELEASE_DEPTH)
  else $error("bl_rxbuf: release queue overflow");

  a_queue_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (queue_valid_r & (queue_valid_r + 1'b1)) == '0);

  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending_r) <= RELEASE_DEPTH);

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

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    piece_new |-> 32'(i_piece_offset) < FLIT_PAYLOAD_BYTES);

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
`endif

endmodule
