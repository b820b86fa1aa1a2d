module bl_rxbuf_port #(
    parameter  int unsigned RX_SLOTS   = bl_pkg::RX_SLOTS,
    parameter  int unsigned NUM_LANES  = bl_pkg::EGRESS_LANES,
    localparam int unsigned SLOT_WIDTH = $clog2(RX_SLOTS),
    localparam int unsigned WORD_WIDTH = $clog2(bl_pkg::RXBUF_DATA_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                  i_link,
    input  logic                  i_bypass_ok,
    input  logic [SLOT_WIDTH-1:0] i_link_slot,
    output logic                  o_link_write,
    output logic [SLOT_WIDTH-1:0] o_tail,

    output logic                  o_fetch_req,
    output logic                  o_fetch_urgent,
    output logic                  o_keep,
    input  logic                  i_kept,
    input  logic                  i_fetch,
    output logic [SLOT_WIDTH-1:0] o_head,
    output logic                  o_head_linked,
    input  logic [SLOT_WIDTH-1:0] i_next_slot,

    input logic [             SLOT_WIDTH-1:0] i_load_slot,
    input logic [             WORD_WIDTH-1:0] i_load_word,
    input logic [             WORD_WIDTH-1:0] i_load_end_word,
    input logic [                        2:0] i_load_shift,
    input logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_load_end_keep,
    input logic                               i_load_null,
    input logic                               i_load_two,
    input logic                               i_load_end_two,
    input logic                               i_load_sop,
    input logic                               i_load_eop,
    input logic [bl_pkg::AXIS_USER_WIDTH-1:0] i_load_user,
    input logic                               i_load_pool,

    output logic                  o_req,
    output logic                  o_early,
    output logic [WORD_WIDTH-1:0] o_req_word,
    output logic                  o_req_two,
    output logic                  o_req_end,
    output logic [SLOT_WIDTH-1:0] o_slot,
    output logic [           2:0] o_shift,
    output logic                  o_pool,
    input  logic                  i_grant,
    input  logic                  i_held_grant,

    input  logic [NUM_LANES-1:0]                              i_lane_sel,
    input  logic [NUM_LANES-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] i_lane_data,
    output logic                                              o_land,

    output logic                               o_tvalid,
    input  logic                               i_tready,
    output logic [bl_pkg::AXIS_DATA_WIDTH-1:0] o_tdata,
    output logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] o_tkeep,
    output logic                               o_tlast,
    output logic [bl_pkg::AXIS_USER_WIDTH-1:0] o_tuser
);

  import bl_pkg::*;

  localparam logic [WORD_WIDTH-1:0] LAST_WORD = WORD_WIDTH'(RXBUF_DATA_BANKS - 1);

  typedef struct packed {
    logic [AXIS_DATA_WIDTH-1:0] data;
    logic [AXIS_KEEP_WIDTH-1:0] keep;
    logic last;
    logic [AXIS_USER_WIDTH-1:0] user;
  } beat_t;

  // fields of the segment being read that stay fixed while it is read
  typedef struct packed {
    logic [SLOT_WIDTH-1:0] slot;
    logic [WORD_WIDTH-1:0] end_word;
    logic [2:0] shift;
    logic [AXIS_KEEP_WIDTH-1:0] end_keep;
    logic is_null;
    logic two;
    logic end_two;
    logic eop;
    logic pool;
  } segment_t;

  // list of linked segments not yet started
  logic                           list_valid_nxt;
  logic                           list_valid_r;
  logic     [     SLOT_WIDTH-1:0] head_nxt;
  logic     [     SLOT_WIDTH-1:0] head_r;
  logic     [     SLOT_WIDTH-1:0] tail_r;
  logic                           single;
  logic                           head_load;
  logic                           head_clk;
  logic                           tail_clk;
  logic                           fetch_r;
  logic                           fetch_linked_r;
  logic                           bypass;
  logic                           append;
  logic                           commit;
  logic                           load;

  // segment being read
  logic                           cur_valid_nxt;
  logic                           cur_valid_r;
  segment_t                       cur_r;
  logic                           cur_clk;
  logic     [     WORD_WIDTH-1:0] word_nxt;
  logic     [     WORD_WIDTH-1:0] word_r;
  logic     [     WORD_WIDTH-1:0] word_after;
  logic     [AXIS_USER_WIDTH-1:0] user_r;

  // beat request and landing
  logic                           inflight;
  logic                           kill_r;
  logic                           skip_r;
  logic                           land_end;
  logic                           after_end;
  logic                           land_null;
  logic                           land;
  logic                           drop;

  // output register
  logic                           pop;
  logic                           room;
  logic                           out_valid_r;
  logic                           packet_open_nxt;
  logic                           packet_open_r;
  logic                           close_pending_nxt;
  logic                           close_pending_r;
  logic                           close_write;
  logic                           out_write;
  beat_t                          out_nxt;
  beat_t                          out_r;
  logic                           out_clk;

  function automatic logic [WORD_WIDTH-1:0] next_word(input logic [WORD_WIDTH-1:0] word);
    return (word == LAST_WORD) ? '0 : word + 1'b1;
  endfunction

  // list
  assign single = head_r == tail_r;
  assign bypass = i_link && i_bypass_ok && !list_valid_r && !fetch_r && !cur_valid_r;
  assign append = i_link && !bypass;
  assign commit = fetch_r && !i_flush && (!cur_valid_r || (land && land_end));
  assign load = commit || bypass;
  assign o_link_write = append && list_valid_r;
  assign o_tail = tail_r;
  assign o_head = head_r;
  assign o_head_linked = !single;

  // A fetch is issued in the cycle the last beat is granted on a bound lane,
  // so the next segment can load in the cycle that beat lands, or failing that
  // while the beat lands. It is discarded if the beat does not land. A last
  // beat granted by a new binding fetches only when it lands, which keeps the
  // new bindings out of the metadata read address path.
  assign o_fetch_req = list_valid_r && !fetch_r && !i_flush
      && (!cur_valid_r || (i_held_grant && o_req_end) || (inflight && land_end && !kill_r));
  assign o_fetch_urgent = o_fetch_req && (cur_valid_r || i_kept);

  // another segment to read after the current one
  assign o_keep = (fetch_r ? fetch_linked_r : list_valid_r) && !i_flush && !close_pending_r
      && !(skip_r && out_valid_r);

  assign head_load = commit || (append && !list_valid_r);

  always_comb begin
    list_valid_nxt = list_valid_r;
    head_nxt = i_link_slot;
    if (commit) begin
      if (fetch_linked_r) begin
        head_nxt = i_next_slot;
      end else if (!single) begin
        head_nxt = tail_r;
      end else if (!append) begin
        list_valid_nxt = 1'b0;
      end
    end else if (append) begin
      list_valid_nxt = 1'b1;
    end
    if (i_flush) begin
      list_valid_nxt = 1'b0;
    end
  end

  bl_clock_gate u_head_gate (
      .i_clk    (i_clk),
      .i_en     (head_load),
      .i_test_en(1'b0),
      .o_gclk   (head_clk)
  );

  bl_clock_gate u_tail_gate (
      .i_clk    (i_clk),
      .i_en     (append),
      .i_test_en(1'b0),
      .o_gclk   (tail_clk)
  );

  always_ff @(posedge head_clk) begin
    head_r <= head_nxt;
  end

  always_ff @(posedge tail_clk) begin
    tail_r <= i_link_slot;
  end

  // taken every cycle and used only in the cycle after a fetch
  always_ff @(posedge i_clk) begin
    fetch_linked_r <= !single;
    if (!i_rst_n) begin
      list_valid_r <= 1'b0;
      fetch_r <= 1'b0;
    end else begin
      list_valid_r <= list_valid_nxt;
      fetch_r <= i_fetch && !i_flush;
    end
  end

  // segment being read
  bl_clock_gate u_cur_gate (
      .i_clk    (i_clk),
      .i_en     (load),
      .i_test_en(1'b0),
      .o_gclk   (cur_clk)
  );

  always_ff @(posedge cur_clk) begin
    cur_r.slot     <= i_load_slot;
    cur_r.end_word <= i_load_end_word;
    cur_r.shift    <= i_load_shift;
    cur_r.end_keep <= i_load_end_keep;
    cur_r.is_null  <= i_load_null;
    cur_r.two      <= i_load_two;
    cur_r.end_two  <= i_load_end_two;
    cur_r.eop      <= i_load_eop;
    cur_r.pool     <= i_load_pool;
    if (i_load_sop) begin
      user_r <= i_load_user;
    end
  end

  always_comb begin
    cur_valid_nxt = cur_valid_r;
    word_nxt = word_r;
    if (land) begin
      cur_valid_nxt = !land_end;
      word_nxt = word_after;
    end
    if (load) begin
      cur_valid_nxt = 1'b1;
      word_nxt = i_load_word;
    end
    if (i_flush) begin
      cur_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else begin
      cur_valid_r <= cur_valid_nxt;
    end
  end

  // beat request
  // With a beat in flight the request is for the beat after it, so a port
  // that takes every beat is offered one per cycle.
  // The words of a segment are distinct, so its last beat is the one that
  // starts at the end word.
  assign inflight = |i_lane_sel;
  assign word_after = next_word(word_r);
  assign land_end = word_r == cur_r.end_word;
  assign after_end = word_after == cur_r.end_word;

  assign o_req = cur_valid_r && !close_pending_r && (!skip_r || !out_valid_r)
      && !(inflight && land_end) && !i_flush;

  // the first beat of the segment that loads in this cycle, taken from the load bus
  assign o_early = fetch_r && !i_flush && !close_pending_r && (!skip_r || !out_valid_r)
      && (!cur_valid_r || (inflight && land_end && !kill_r));
  assign o_req_word = inflight ? word_after : word_r;
  assign o_req_end = inflight ? after_end : land_end;
  assign o_req_two = o_req_end ? cur_r.end_two : cur_r.two;
  assign o_slot = cur_r.slot;
  assign o_shift = cur_r.shift;
  assign o_pool = cur_r.pool;

  // landing
  // A beat the register cannot take is dropped and read again later. The beat
  // granted in the same cycle is already on its way and is discarded.
  assign land_null = cur_r.is_null;
  assign pop = out_valid_r && i_tready;
  assign room = !out_valid_r || pop;
  assign land = inflight && !kill_r && !i_flush && (room || land_null);
  assign drop = inflight && !kill_r && !i_flush && !room && !land_null;
  assign o_land = land;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_r <= 1'b0;
      skip_r <= 1'b0;
    end else begin
      kill_r <= drop && i_grant;
      skip_r <= drop || (skip_r && out_valid_r);
    end
  end

  // output register
  // After a flush a packet left open is closed by an empty beat with TLAST. Its
  // TUSER is taken from the last beat written, because a new packet can load
  // user_r while the close waits for room.
  assign close_write = close_pending_r && room;
  assign out_write   = (land && !land_null) || close_write;

  always_comb begin
    out_nxt.data = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      out_nxt.data = out_nxt.data | (i_lane_data[l] & {AXIS_DATA_WIDTH{i_lane_sel[l]}});
    end
    out_nxt.keep = close_pending_r ? '0 : (land_end ? cur_r.end_keep : '1);
    out_nxt.last = (land_end && cur_r.eop) || close_pending_r;
    out_nxt.user = close_pending_r ? out_r.user : user_r;
  end

  always_comb begin
    packet_open_nxt = packet_open_r;
    if (out_write) begin
      packet_open_nxt = !out_nxt.last;
    end
    close_pending_nxt = close_pending_r && !close_write;
    if (i_flush) begin
      close_pending_nxt = packet_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      packet_open_r <= 1'b0;
      close_pending_r <= 1'b0;
    end else begin
      out_valid_r <= out_write || (out_valid_r && !i_tready);
      packet_open_r <= packet_open_nxt;
      close_pending_r <= close_pending_nxt;
    end
  end

  bl_clock_gate u_out_gate (
      .i_clk    (i_clk),
      .i_en     (out_write),
      .i_test_en(1'b0),
      .o_gclk   (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_r <= out_nxt;
  end

  assign o_tvalid = out_valid_r;
  assign o_tdata  = out_r.data;
  assign o_tkeep  = out_r.keep;
  assign o_tlast  = out_r.last;
  assign o_tuser  = out_r.user;

`ifndef SYNTHESIS
  a_lane_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_lane_sel));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req || o_early);

  a_inflight_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight |-> cur_valid_r)
  else $error("bl_rxbuf_port: beat arrived with no segment open");

  a_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(land && close_write));

  a_fetch_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch |-> list_valid_r);

  a_load_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit && bypass));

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
