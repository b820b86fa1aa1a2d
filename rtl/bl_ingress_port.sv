module bl_ingress_port #(
  parameter int unsigned CHANNEL   = 0,
  parameter int unsigned PAIR_WAIT = 5
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                               i_tvalid,
  output logic                               o_tready,
  input  logic [bl_pkg::AXIS_DATA_WIDTH-1:0] i_tdata,
  input  logic [bl_pkg::AXIS_KEEP_WIDTH-1:0] i_tkeep,
  input  logic                               i_tlast,
  input  logic [bl_pkg::AXIS_USER_WIDTH-1:0] i_tuser,

  input logic [7:0] i_hold_limit,

  output logic                            o_wr_req,
  output logic [bl_pkg::SEGBUF_BANKS-1:0] o_wr_banks,
  input  logic                            i_wr_grant,

  output logic                                                                        o_op_head,
  output logic                                                                        o_op_both,
  output logic [                                    2:0]                              o_op_byte,
  output logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]                              o_op_word,
  output logic [                                    1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] o_entry_data,
  output logic [                                    1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] o_entry_keep,

  output logic                                                      o_desc_push,
  output bl_pkg::seg_desc_t                                         o_desc,
  input  logic              [                                  1:0] i_desc_free,
  input  logic              [$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] i_region_head,

  output logic o_busy
);

  import bl_pkg::*;

  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned PTR_WIDTH = WORD_WIDTH + 1;
  localparam int unsigned TAIL_WIDTH = PTR_WIDTH + 3;
  localparam int unsigned COUNT_WIDTH = $clog2(AXIS_KEEP_WIDTH) + 1;
  localparam int unsigned OP_BYTES_WIDTH = COUNT_WIDTH + 1;
  localparam int unsigned TOTAL_WIDTH = SEG_LEN_WIDTH + 1;
  localparam logic [1:0] BANK_BASE = 2'(CHANNEL % SEGBUF_BANKS);
  localparam logic [TOTAL_WIDTH-1:0] SEG_FULL = TOTAL_WIDTH'(SEG_MAX_BYTES);
  localparam logic [PTR_WIDTH:0] REGION_LIMIT = (PTR_WIDTH + 1)'(SEGBUF_REGION_WORDS);
  localparam int unsigned WAIT_WIDTH = $clog2(PAIR_WAIT + 1);

  // port state as seen by the planner
  typedef struct packed {
    logic [1:0] valid;
    logic head;
    logic [1:0][COUNT_WIDTH-1:0] count;
    logic [1:0] last;
    logic [TAIL_WIDTH-1:0] tail;
    logic [SEG_LEN_WIDTH-1:0] seg_len;
    logic eop_pending;
    logic [7:0] hold_count;
    logic [WAIT_WIDTH-1:0] wait_count;
    logic [2:0] desc_room;
  } port_state_t;

  // planned action for the next cycle
  typedef struct packed {
    logic req;
    logic local_op;
    logic close_only;
    logic both;
    logic [1:0] pop;
    logic last;
    logic [OP_BYTES_WIDTH-1:0] bytes;
    logic [SEGBUF_BANKS-1:0] banks;
  } plan_t;

  logic tready_r;
  logic accept;

  logic [1:0] valid_r;
  logic head_r;
  logic tail_slot_r;
  logic [1:0] load;
  logic [1:0] entry_clk;
  logic [1:0][AXIS_DATA_WIDTH-1:0] entry_data;
  logic [1:0][AXIS_KEEP_WIDTH-1:0] entry_keep;
  logic [1:0] entry_last;
  logic [1:0][AXIS_USER_WIDTH-1:0] entry_user;
  logic [1:0][COUNT_WIDTH-1:0] entry_count;
  logic [COUNT_WIDTH-1:0] in_count;

  logic [TAIL_WIDTH-1:0] tail_r;
  logic [SEG_LEN_WIDTH-1:0] seg_len_r;
  logic mid_packet_r;
  logic in_packet_r;
  logic eop_pending_r;
  logic [AXIS_USER_WIDTH-1:0] tuser_r;
  logic [7:0] hold_count_r;
  logic [WAIT_WIDTH-1:0] wait_count_r;
  logic [1:0] inflight_r;
  plan_t plan_r;

  logic stage_push_r;
  seg_desc_t stage_desc_r;
  logic desc_push_r;
  seg_desc_t desc_r;

  // skid entries, gated per entry
  assign accept = i_tvalid && tready_r && i_rst_n;

  always_comb begin
    in_count = '0;
    for (int i = 0; i < AXIS_KEEP_WIDTH; i++) begin
      in_count = in_count + COUNT_WIDTH'(i_tkeep[i]);
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_entry
    assign load[e] = accept && (tail_slot_r == 1'(e));

    bl_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     (load[e]),
      .i_test_en(1'b0),
      .o_gclk   (entry_clk[e])
    );

    logic [AXIS_DATA_WIDTH-1:0] entry_data_r;
    logic [AXIS_KEEP_WIDTH-1:0] entry_keep_r;
    logic entry_last_r;
    logic [AXIS_USER_WIDTH-1:0] entry_user_r;
    logic [COUNT_WIDTH-1:0] entry_count_r;

    always_ff @(posedge entry_clk[e]) begin
      entry_data_r  <= i_tdata;
      entry_keep_r  <= i_tkeep;
      entry_last_r  <= i_tlast;
      entry_user_r  <= i_tuser;
      entry_count_r <= in_count;
    end

    assign entry_data[e]  = entry_data_r;
    assign entry_keep[e]  = entry_keep_r;
    assign entry_last[e]  = entry_last_r;
    assign entry_user[e]  = entry_user_r;
    assign entry_count[e] = entry_count_r;
  end

  // execute the planned action
  logic go;
  logic [OP_BYTES_WIDTH-1:0] go_bytes;
  logic [TOTAL_WIDTH-1:0] total;
  logic seg_full;
  logic [TAIL_WIDTH-1:0] tail_add;
  logic [AXIS_USER_WIDTH-1:0] op_user;
  logic decided;
  seg_desc_t new_desc;

  port_state_t next_state;
  logic [1:0] valid_nxt;
  logic head_nxt;
  logic [TAIL_WIDTH-1:0] tail_nxt;
  logic [SEG_LEN_WIDTH-1:0] seg_len_nxt;
  logic mid_packet_nxt;
  logic in_packet_nxt;
  logic eop_pending_nxt;
  logic [AXIS_USER_WIDTH-1:0] tuser_nxt;
  logic [7:0] hold_count_nxt;
  logic [WAIT_WIDTH-1:0] wait_count_nxt;
  logic [1:0] inflight_nxt;

  assign go = plan_r.local_op || (plan_r.req && i_wr_grant);
  assign go_bytes = plan_r.close_only ? '0 : plan_r.bytes;
  assign total = TOTAL_WIDTH'(seg_len_r) + TOTAL_WIDTH'(go_bytes);
  assign seg_full = total >= SEG_FULL;
  assign tail_add = tail_r + TAIL_WIDTH'(go_bytes);
  assign op_user = in_packet_r ? tuser_r : entry_user[head_r];

  always_comb begin
    new_desc = '0;
    new_desc.sop = !mid_packet_r;
    if (plan_r.close_only) begin
      new_desc.length = seg_len_r;
      new_desc.eop = eop_pending_r;
      new_desc.tuser = tuser_r;
    end else begin
      new_desc.length = seg_full ? SEG_LEN_WIDTH'(SEG_MAX_BYTES) : SEG_LEN_WIDTH'(total);
      new_desc.eop = plan_r.last && (total <= SEG_FULL);
      new_desc.tuser = op_user;
    end
  end

  assign decided = go && (plan_r.close_only || plan_r.last || seg_full);

  always_comb begin
    valid_nxt = valid_r;
    head_nxt = head_r;
    tail_nxt = tail_r;
    seg_len_nxt = seg_len_r;
    mid_packet_nxt = mid_packet_r;
    in_packet_nxt = in_packet_r;
    eop_pending_nxt = eop_pending_r;
    tuser_nxt = tuser_r;
    hold_count_nxt = (hold_count_r == 8'hff) ? hold_count_r : hold_count_r + 8'd1;

    if (go) begin
      if (plan_r.close_only) begin
        // hold-timer close, or the eop half of a close at 56 bytes
        tail_nxt = round_up(tail_r);
        seg_len_nxt = '0;
        mid_packet_nxt = !eop_pending_r;
        eop_pending_nxt = 1'b0;
      end else begin
        valid_nxt[head_r] = 1'b0;
        if (plan_r.pop[1]) begin
          valid_nxt[!head_r] = 1'b0;
        end
        head_nxt = head_r ^ plan_r.pop[0];
        tuser_nxt = op_user;
        in_packet_nxt = !plan_r.last;
        tail_nxt = plan_r.last ? round_up(tail_add) : tail_add;

        if (seg_full) begin
          seg_len_nxt = SEG_LEN_WIDTH'(total - SEG_FULL);
          mid_packet_nxt = !(plan_r.last && total == SEG_FULL);
          eop_pending_nxt = plan_r.last && total != SEG_FULL;
          hold_count_nxt = 8'd1;
        end else if (plan_r.last) begin
          seg_len_nxt = '0;
          mid_packet_nxt = 1'b0;
        end else begin
          seg_len_nxt = SEG_LEN_WIDTH'(total);
          // a first byte in the head beat is credited with the cycles it
          // waited at the head, which never exceed its age
          if (seg_len_r == '0) begin
            hold_count_nxt = 8'd1 + ((entry_count[head_r] != '0) ? 8'(wait_count_r) : 8'd0);
          end
        end
      end
    end

    if (accept) begin
      valid_nxt[tail_slot_r] = 1'b1;
    end
  end

  assign inflight_nxt = inflight_r + 2'(decided) - 2'(desc_push_r);

  // age of a head beat that has no partner yet; a hold-timer close leaves the
  // beat in place, so its age carries over to the next segment's timer
  always_comb begin
    if ((go && !plan_r.close_only) || !valid_nxt[head_nxt]) begin
      wait_count_nxt = '0;
    end else if (wait_count_r == WAIT_WIDTH'(PAIR_WAIT)) begin
      wait_count_nxt = wait_count_r;
    end else begin
      wait_count_nxt = wait_count_r + 1'b1;
    end
  end

  // the planner sees the state after this cycle
  always_comb begin
    next_state.valid = valid_nxt;
    next_state.head  = head_nxt;
    next_state.count = entry_count;
    next_state.last  = entry_last;
    if (accept) begin
      next_state.count[tail_slot_r] = in_count;
      next_state.last[tail_slot_r]  = i_tlast;
    end
    next_state.tail = tail_nxt;
    next_state.seg_len = seg_len_nxt;
    next_state.eop_pending = eop_pending_nxt;
    next_state.hold_count = hold_count_nxt;
    next_state.wait_count = wait_count_nxt;
    next_state.desc_room = 3'(i_desc_free) - 3'(inflight_r) - 3'(decided);
  end

  plan_t plan_nxt;

  always_comb begin
    logic [COUNT_WIDTH-1:0] head_count;
    logic [COUNT_WIDTH-1:0] second_count;
    logic head_last;
    logic second_valid;
    logic [2:0] head_end;
    logic both;
    logic last;
    logic [OP_BYTES_WIDTH-1:0] bytes;
    logic [TOTAL_WIDTH-1:0] op_total;
    logic [1:0] closes;
    logic [4:0] op_end;
    logic [1:0] words;
    logic [PTR_WIDTH-1:0] used;
    logic room_ok;
    logic region_ok;
    logic expired;
    logic lone;
    logic [1:0] bank_base;
    logic [SEGBUF_BANKS-1:0] span;

    head_count = next_state.count[next_state.head];
    second_count = next_state.count[!next_state.head];
    head_last = next_state.last[next_state.head];
    second_valid = next_state.valid[!next_state.head];
    head_end = next_state.tail[2:0] + head_count[2:0];

    // a head beat that lands the tail on a word boundary goes alone
    both = second_valid && !head_last && !(head_count != '0 && head_end == 3'd0);
    last = both ? next_state.last[!next_state.head] : head_last;
    bytes = OP_BYTES_WIDTH'(head_count) + (both ? OP_BYTES_WIDTH'(second_count) : '0);
    op_total = TOTAL_WIDTH'(next_state.seg_len) + TOTAL_WIDTH'(bytes);
    closes = 2'(op_total >= SEG_FULL) + 2'(last && op_total != SEG_FULL);
    op_end = 5'(next_state.tail[2:0]) + 5'(bytes);
    words = op_end[4:3] + 2'(op_end[2:0] != 3'd0);
    used = next_state.tail[TAIL_WIDTH-1:3] - i_region_head;
    room_ok = closes == 2'd0 || (!next_state.desc_room[2] && next_state.desc_room[1:0] >= closes);
    region_ok = ({1'b0, used} + (PTR_WIDTH + 1)'(words)) <= REGION_LIMIT;
    expired = next_state.seg_len != '0 && next_state.hold_count >= i_hold_limit;

    // a lone beat that leaves the tail inside a word waits a little for a
    // partner, so sparse sources need about one bank write per two beats
    lone = !second_valid && !head_last && head_count != '0 && head_end != 3'd0
        && next_state.wait_count < WAIT_WIDTH'(PAIR_WAIT);

    case (words)
      2'd1:    span = 4'b0001;
      2'd2:    span = 4'b0011;
      2'd3:    span = 4'b0111;
      default: span = 4'b0000;
    endcase
    bank_base = next_state.tail[4:3] + BANK_BASE;

    plan_nxt = '0;
    plan_nxt.both = both;
    plan_nxt.last = last;
    plan_nxt.bytes = bytes;
    plan_nxt.pop = both ? 2'd2 : 2'd1;
    if (next_state.eop_pending || expired) begin
      plan_nxt.close_only = 1'b1;
      plan_nxt.local_op   = !next_state.desc_room[2] && next_state.desc_room[1:0] != 2'd0;
    end else if (next_state.valid[next_state.head] && room_ok) begin
      if (bytes == '0) begin
        plan_nxt.local_op = 1'b1;
      end else if (region_ok && !lone) begin
        plan_nxt.req   = 1'b1;
        plan_nxt.banks = (SEGBUF_BANKS)'({span, span} >> (SEGBUF_BANKS - 32'(bank_base)));
      end
    end
  end

  // registered ready: room in the skid, the region and the descriptor queue
  logic tready_nxt;

  always_comb begin
    logic [OP_BYTES_WIDTH:0] pending;
    logic [OP_BYTES_WIDTH+1:0] reach;
    logic [PTR_WIDTH:0] need;
    logic [PTR_WIDTH-1:0] used;

    pending = '0;
    for (int e = 0; e < 2; e++) begin
      if (next_state.valid[e]) begin
        pending = pending + (OP_BYTES_WIDTH + 1)'(next_state.count[e]);
      end
    end
    reach = (OP_BYTES_WIDTH + 2)'(next_state.tail[2:0]) + (OP_BYTES_WIDTH + 2)'(pending)
          + (OP_BYTES_WIDTH + 2)'(2 * AXIS_KEEP_WIDTH - 1);
    need = (PTR_WIDTH + 1)'(reach >> 3);
    used = next_state.tail[TAIL_WIDTH-1:3] - i_region_head;
    tready_nxt = !(&valid_nxt) && ({1'b0, used} + need <= REGION_LIMIT);
  end

  // descriptor pipeline, pushed two cycles after the decision to line up
  // with the last bank write of the same operation
  always_ff @(posedge i_clk) begin
    stage_desc_r <= new_desc;
    desc_r <= stage_desc_r;
    tuser_r <= tuser_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b1;
      valid_r <= '0;
      head_r <= 1'b0;
      tail_slot_r <= 1'b0;
      tail_r <= '0;
      seg_len_r <= '0;
      mid_packet_r <= 1'b0;
      in_packet_r <= 1'b0;
      eop_pending_r <= 1'b0;
      hold_count_r <= '0;
      wait_count_r <= '0;
      inflight_r <= '0;
      plan_r <= '0;
      stage_push_r <= 1'b0;
      desc_push_r <= 1'b0;
    end else begin
      tready_r <= tready_nxt;
      valid_r <= valid_nxt;
      head_r <= head_nxt;
      tail_slot_r <= tail_slot_r ^ accept;
      tail_r <= tail_nxt;
      seg_len_r <= seg_len_nxt;
      mid_packet_r <= mid_packet_nxt;
      in_packet_r <= in_packet_nxt;
      eop_pending_r <= eop_pending_nxt;
      hold_count_r <= hold_count_nxt;
      wait_count_r <= wait_count_nxt;
      inflight_r <= inflight_nxt;
      plan_r <= plan_nxt;
      stage_push_r <= decided;
      desc_push_r <= stage_push_r;
    end
  end

  assign o_tready = tready_r && i_rst_n;
  assign o_wr_req = plan_r.req;
  assign o_wr_banks = plan_r.banks;
  assign o_op_head = head_r;
  assign o_op_both = plan_r.both;
  assign o_op_byte = tail_r[2:0];
  assign o_op_word = tail_r[WORD_WIDTH+2:3];
  assign o_entry_data = entry_data;
  assign o_entry_keep = entry_keep;
  assign o_desc_push = desc_push_r;
  assign o_desc = desc_r;
  assign o_busy = (|valid_r) || seg_len_r != '0 || eop_pending_r || stage_push_r || desc_push_r;

  function automatic logic [TAIL_WIDTH-1:0] round_up(input logic [TAIL_WIDTH-1:0] tail);
    round_up = {tail[TAIL_WIDTH-1:3] + PTR_WIDTH'(tail[2:0] != 3'd0), 3'd0};
  endfunction

`ifndef SYNTHESIS
  logic [PTR_WIDTH-1:0] used_now;
  logic [4:0] op_end_now;
  assign used_now   = tail_r[TAIL_WIDTH-1:3] - i_region_head;
  assign op_end_now = 5'(tail_r[2:0]) + 5'(plan_r.bytes);

  a_accept_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !valid_r[tail_slot_r]);

  a_grant_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> plan_r.req);

  a_req_or_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(plan_r.req && plan_r.local_op));

  a_op_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (go && !plan_r.close_only) |-> (valid_r[head_r] && (!plan_r.pop[1] || valid_r[!head_r])));

  a_region_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (plan_r.req && i_wr_grant) |->
      (32'(used_now) + 32'(op_end_now[4:3]) + 32'(op_end_now[2:0] != 3'd0)
       <= SEGBUF_REGION_WORDS));

  a_region_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_now) <= SEGBUF_REGION_WORDS);

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push_r |-> i_desc_free != 2'd0);

  a_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) <= SEGBUF_DESC_DEPTH);

  a_desc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    desc_push_r |-> (32'(desc_r.length) <= SEG_MAX_BYTES && (desc_r.length != '0 || desc_r.eop)));

  a_segment_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (seg_len_r == '0) |-> (tail_r[2:0] == 3'd0));

  a_segment_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !eop_pending_r |-> (seg_len_r[2:0] == tail_r[2:0]));

  a_eop_pending_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eop_pending_r |-> (plan_r.close_only && !plan_r.req));
`endif

endmodule
