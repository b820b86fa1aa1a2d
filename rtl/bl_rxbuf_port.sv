module bl_rxbuf_port #(
    parameter  int unsigned RX_SLOTS   = bl_pkg::RX_SLOTS,
    localparam int unsigned SLOT_WIDTH = $clog2(RX_SLOTS),
    localparam int unsigned WORD_WIDTH = $clog2(bl_pkg::RXBUF_DATA_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                               i_link,
    input  logic [             SLOT_WIDTH-1:0] i_link_slot,
    input  logic [             WORD_WIDTH-1:0] i_link_last_word,
    input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_link_tail_keep,
    input  logic                               i_link_sop,
    input  logic                               i_link_eop,
    input  logic [bl_pkg::AXIS_USER_WIDTH-1:0] i_link_tuser,
    input  logic                               i_link_pool,
    input  logic                               i_link_skip,
    output logic                               o_link_write,
    output logic [             SLOT_WIDTH-1:0] o_tail,

    output logic                               o_start_req,
    input  logic                               i_start,
    output logic [             SLOT_WIDTH-1:0] o_head,
    output logic                               o_next_read,
    output logic                               o_commit,
    input  logic [             WORD_WIDTH-1:0] i_meta_last_word,
    input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_meta_tail_keep,
    input  logic                               i_meta_sop,
    input  logic                               i_meta_eop,
    input  logic [bl_pkg::AXIS_USER_WIDTH-1:0] i_meta_tuser,
    input  logic                               i_meta_pool,
    input  logic                               i_meta_skip,
    input  logic [             SLOT_WIDTH-1:0] i_next_slot,

    output logic                               o_req,
    output logic [             WORD_WIDTH-1:0] o_word,
    output logic [             SLOT_WIDTH-1:0] o_slot,
    output logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] o_beat_keep,
    output logic                               o_beat_end,
    output logic                               o_beat_last,
    output logic [bl_pkg::AXIS_USER_WIDTH-1:0] o_beat_user,
    output logic                               o_pool,
    input  logic                               i_grant,

    input logic                               i_land,
    input logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_land_data,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_land_keep,
    input logic                               i_land_last,
    input logic [bl_pkg::AXIS_USER_WIDTH-1:0] i_land_tuser,

    output logic                               o_tvalid,
    input  logic                               i_tready,
    output logic [bl_pkg::AXIS_DATA_WIDTH-1:0] o_tdata,
    output logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] o_tkeep,
    output logic                               o_tlast,
    output logic [bl_pkg::AXIS_USER_WIDTH-1:0] o_tuser
);

  import bl_pkg::*;

  localparam int unsigned COUNT_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned ENTRIES = 2;

  typedef struct packed {
    logic [AXIS_DATA_WIDTH-1:0] data;
    logic [AXIS_KEEP_WIDTH-1:0] keep;
    logic last;
    logic [AXIS_USER_WIDTH-1:0] user;
  } beat_t;

  // list of linked segments not yet started
  logic  [     SLOT_WIDTH-1:0] head_nxt;
  logic  [     SLOT_WIDTH-1:0] head_r;
  logic  [     SLOT_WIDTH-1:0] tail_nxt;
  logic  [     SLOT_WIDTH-1:0] tail_r;
  logic  [    COUNT_WIDTH-1:0] count_nxt;
  logic  [    COUNT_WIDTH-1:0] count_r;

  // segment being read
  logic                        cur_valid_nxt;
  logic                        cur_valid_r;
  logic  [     SLOT_WIDTH-1:0] cur_slot_nxt;
  logic  [     SLOT_WIDTH-1:0] cur_slot_r;
  logic  [     WORD_WIDTH-1:0] cur_word_nxt;
  logic  [     WORD_WIDTH-1:0] cur_word_r;
  logic  [     WORD_WIDTH-1:0] cur_last_nxt;
  logic  [     WORD_WIDTH-1:0] cur_last_r;
  logic  [AXIS_KEEP_WIDTH-1:0] cur_keep_nxt;
  logic  [AXIS_KEEP_WIDTH-1:0] cur_keep_r;
  logic                        cur_eop_nxt;
  logic                        cur_eop_r;
  logic                        cur_pool_nxt;
  logic                        cur_pool_r;
  logic  [AXIS_USER_WIDTH-1:0] packet_user_nxt;
  logic  [AXIS_USER_WIDTH-1:0] packet_user_r;
  logic                        start_pending_r;
  logic                        on_last_word;

  // output buffer
  logic  [                1:0] reserved_nxt;
  logic  [                1:0] reserved_r;
  logic  [        ENTRIES-1:0] entry_valid_nxt;
  logic  [        ENTRIES-1:0] entry_valid_r;
  logic                        write_ptr_r;
  logic                        read_ptr_r;
  logic                        packet_open_nxt;
  logic                        packet_open_r;
  logic                        close_pending_nxt;
  logic                        close_pending_r;
  logic                        pop;
  logic                        room;
  logic                        close_write;
  logic                        buffer_write;
  beat_t                       write_beat;
  beat_t                       head_beat;
  logic  [        ENTRIES-1:0] entry_clk;

  logic                        bypass;
  logic                        append;

  // list and segment state
  assign on_last_word = cur_word_r == cur_last_r;
  assign bypass = i_link && count_r == '0 && !cur_valid_r && !start_pending_r && !i_link_skip;
  assign append = i_link && !bypass;
  assign o_commit = start_pending_r && !cur_valid_r && !i_flush;
  assign o_link_write = append && count_r != '0;
  assign o_tail = tail_r;
  assign o_head = head_r;
  assign o_next_read = count_r >= COUNT_WIDTH'(2);

  // a port on its last word may fetch the next segment early. The fetch is
  // dropped if that word has not gone by the time the metadata returns.
  assign o_start_req = count_r != '0 && !start_pending_r
      && (!cur_valid_r || (on_last_word && reserved_r != 2'd2));

  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r + COUNT_WIDTH'(append) - COUNT_WIDTH'(o_commit);
    if (append) begin
      tail_nxt = i_link_slot;
    end
    if (o_commit) begin
      if (count_r > COUNT_WIDTH'(2)) begin
        head_nxt = i_next_slot;
      end else if (count_r == COUNT_WIDTH'(2)) begin
        head_nxt = tail_r;
      end else begin
        head_nxt = i_link_slot;
      end
    end else if (append && count_r == '0) begin
      head_nxt = i_link_slot;
    end
    if (i_flush) begin
      count_nxt = '0;
    end
  end

  always_comb begin
    cur_valid_nxt = cur_valid_r;
    cur_slot_nxt = cur_slot_r;
    cur_word_nxt = cur_word_r;
    cur_last_nxt = cur_last_r;
    cur_keep_nxt = cur_keep_r;
    cur_eop_nxt = cur_eop_r;
    cur_pool_nxt = cur_pool_r;
    packet_user_nxt = packet_user_r;
    if (i_grant) begin
      cur_word_nxt  = cur_word_r + 1'b1;
      cur_valid_nxt = !on_last_word;
    end
    if (bypass) begin
      cur_valid_nxt = 1'b1;
      cur_slot_nxt  = i_link_slot;
      cur_word_nxt  = '0;
      cur_last_nxt  = i_link_last_word;
      cur_keep_nxt  = i_link_tail_keep;
      cur_eop_nxt   = i_link_eop;
      cur_pool_nxt  = i_link_pool;
      if (i_link_sop) begin
        packet_user_nxt = i_link_tuser;
      end
    end
    if (o_commit) begin
      cur_valid_nxt = !i_meta_skip;
      cur_slot_nxt  = head_r;
      cur_word_nxt  = '0;
      cur_last_nxt  = i_meta_last_word;
      cur_keep_nxt  = i_meta_tail_keep;
      cur_eop_nxt   = i_meta_eop;
      cur_pool_nxt  = i_meta_pool;
      if (i_meta_sop) begin
        packet_user_nxt = i_meta_tuser;
      end
    end
    if (i_flush) begin
      cur_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    tail_r <= tail_nxt;
    cur_slot_r <= cur_slot_nxt;
    cur_word_r <= cur_word_nxt;
    cur_last_r <= cur_last_nxt;
    cur_keep_r <= cur_keep_nxt;
    cur_eop_r <= cur_eop_nxt;
    cur_pool_r <= cur_pool_nxt;
    packet_user_r <= packet_user_nxt;
    if (!i_rst_n) begin
      count_r <= '0;
      cur_valid_r <= 1'b0;
      start_pending_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      cur_valid_r <= cur_valid_nxt;
      start_pending_r <= i_start && !i_flush;
    end
  end

  // word requests
  // Room counts this cycle's pop, so TREADY reaches the allocator in the same
  // cycle. Two entries sustain one beat per cycle only this way.
  assign pop = entry_valid_r[read_ptr_r] && i_tready;
  assign room = reserved_r != 2'd2 || pop;
  assign o_req = cur_valid_r && !close_pending_r && room;
  assign o_word = cur_word_r;
  assign o_slot = cur_slot_r;
  assign o_beat_keep = on_last_word ? cur_keep_r : '1;
  assign o_beat_end = on_last_word;
  assign o_beat_last = on_last_word && cur_eop_r;
  assign o_beat_user = packet_user_r;
  assign o_pool = cur_pool_r;

  // output buffer
  // After a flush a packet left open is closed by an empty beat with TLAST.
  assign close_write = close_pending_r && room;
  assign buffer_write = i_land || close_write;

  always_comb begin
    write_beat.data = i_land_data;
    write_beat.keep = i_land_keep;
    write_beat.last = i_land_last;
    write_beat.user = i_land_tuser;
    if (close_write) begin
      write_beat.keep = '0;
      write_beat.last = 1'b1;
      write_beat.user = packet_user_r;
    end
  end

  always_comb begin
    reserved_nxt = reserved_r + 2'(i_grant) + 2'(close_write) - 2'(pop);
    entry_valid_nxt = entry_valid_r;
    if (pop) begin
      entry_valid_nxt[read_ptr_r] = 1'b0;
    end
    if (buffer_write) begin
      entry_valid_nxt[write_ptr_r] = 1'b1;
    end
    packet_open_nxt = packet_open_r;
    if (i_land) begin
      packet_open_nxt = !i_land_last;
    end
    if (close_write) begin
      packet_open_nxt = 1'b0;
    end
    close_pending_nxt = close_pending_r && !close_write;
    if (i_flush) begin
      close_pending_nxt = packet_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      entry_valid_r <= '0;
      write_ptr_r <= 1'b0;
      read_ptr_r <= 1'b0;
      packet_open_r <= 1'b0;
      close_pending_r <= 1'b0;
    end else begin
      reserved_r <= reserved_nxt;
      entry_valid_r <= entry_valid_nxt;
      write_ptr_r <= write_ptr_r ^ buffer_write;
      read_ptr_r <= read_ptr_r ^ pop;
      packet_open_r <= packet_open_nxt;
      close_pending_r <= close_pending_nxt;
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    beat_t entry_r;

    bl_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (buffer_write && write_ptr_r == 1'(e)),
        .i_test_en(1'b0),
        .o_gclk   (entry_clk[e])
    );

    always_ff @(posedge entry_clk[e]) begin
      entry_r <= write_beat;
    end
  end

  assign head_beat = read_ptr_r ? g_entry[1].entry_r : g_entry[0].entry_r;
  assign o_tvalid  = entry_valid_r[read_ptr_r];
  assign o_tdata   = head_beat.data;
  assign o_tkeep   = head_beat.keep;
  assign o_tlast   = head_beat.last;
  assign o_tuser   = head_beat.user;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buffer_write |-> !entry_valid_r[write_ptr_r] || (pop && read_ptr_r == write_ptr_r))
  else $error("bl_rxbuf_port: output buffer overflow");

  a_reserved_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= 2'd2 && 32'($countones(
      entry_valid_r
  )) <= 32'(reserved_r));

  a_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_land && close_write));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= RX_SLOTS);

  a_commit_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> count_r != '0);

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  ))
  else $error("bl_rxbuf_port: egress beat changed while stalled");
`endif

endmodule
