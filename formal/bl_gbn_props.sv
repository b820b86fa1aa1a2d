module bl_gbn_props #(
  parameter int unsigned TIMEOUT_MAX = 1,
  parameter int unsigned BOUND = 20
) (
  input logic i_clk,
  input logic i_rst_n,

  // transmitter's slot choice
  input logic       i_link_ready,
  input logic       i_data_start,
  input logic       i_data_beat1,
  input logic       i_replay_start,
  input logic [1:0] i_pieces,
  input logic [bl_pkg::REPLAY_ROW_WIDTH-1:0] i_row,
  input logic       i_resume,
  input logic [15:0] i_replay_timeout,
  input logic [ 3:0] i_replay_limit,

  // faults and delays
  input logic i_faults,
  input logic i_fwd_lose,
  input logic i_fwd_corrupt,
  input logic i_fwd_deliver,
  input logic i_rsp_emit,
  input logic i_rev_lose,
  input logic i_rev_deliver
);

  import bl_pkg::*;

  localparam int unsigned SEQ = 3;
  localparam int unsigned ROW = REPLAY_ROW_WIDTH;
  localparam int unsigned TAG_HIGH = ROW - 33;
  localparam int unsigned TAG_LOW = 32;
  localparam int unsigned NUMBERS = 1 << SEQ;
  localparam logic [SEQ-1:0] WINDOW = SEQ'(NUMBERS / 2);
  localparam int unsigned DEPTH = 2;

  typedef logic [SEQ-1:0] seq_t;

  typedef struct packed {
    seq_t       seq;
    logic [1:0] pieces;
    logic [1:0] even;
    logic [1:0] odd;
    logic       bad;
  } flit_t;

  typedef struct packed {
    seq_t ack;
    logic nak;
  } msg_t;

  logic                          outputs_unused;
  logic                          o_window_full;
  logic                          o_window_empty;
  logic [SEQ-1:0]                o_seq;
  logic                          o_replay_pending;
  logic                          o_replay_ready;
  logic [WIRE_SEQ_WIDTH-1:0]     o_replay_seq;
  logic [1:0]                    o_replay_pieces;
  logic [ROW-1:0]                o_replay_row;
  logic                          o_replay;
  logic                          o_replay_limit;
  logic                          peer_ack_valid;
  logic [WIRE_SEQ_WIDTH-1:0]     peer_ack;
  logic                          peer_nak;
  logic [WIRE_SEQ_WIDTH-1:0]     resume_seq;

  bl_flit_tx_replay #(
    .SEQ_WIDTH(SEQ)
  ) u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_flush         (1'b0),
    .i_link_ready    (i_link_ready),
    .i_data_start    (i_data_start),
    .i_data_beat1    (i_data_beat1),
    .i_pieces        (i_pieces),
    .i_row           (i_row),
    .o_seq           (o_seq),
    .o_window_full   (o_window_full),
    .o_window_empty  (o_window_empty),
    .i_replay_start  (i_replay_start),
    .o_replay_pending(o_replay_pending),
    .o_replay_ready  (o_replay_ready),
    .o_replay_seq    (o_replay_seq),
    .o_replay_pieces (o_replay_pieces),
    .o_replay_row    (o_replay_row),
    .i_peer_ack_valid(peer_ack_valid),
    .i_peer_ack      (peer_ack),
    .i_peer_nak      (peer_nak),
    .i_resume        (i_resume),
    .i_resume_seq    (resume_seq),
    .i_replay_timeout(i_replay_timeout),
    .i_replay_limit  (i_replay_limit),
    .o_replay        (o_replay),
    .o_replay_limit  (o_replay_limit)
  );

  // the first cycle is a reset, and errors once stopped stay stopped
  logic started_r = 1'b0;
  logic quiet_r = 1'b0;
  logic quiet;
  logic [15:0] timeout_r;
  logic [3:0] limit_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    quiet_r <= quiet;
    timeout_r <= i_replay_timeout;
    limit_r <= i_replay_limit;
  end

  assign quiet = started_r && (quiet_r || !i_faults);

  // flit on the wire, completed in its beat 1 cycle
  logic [1:0] half_tag;
  logic [1:0] replay_tag;

  // two payload bits that lie in the payload of both beats
  assign half_tag = {i_row[TAG_HIGH], i_row[TAG_LOW]};
  assign replay_tag = {o_replay_row[TAG_HIGH], o_replay_row[TAG_LOW]};

  logic beat1_r;
  logic replay_beat1_r;
  flit_t flit_r;
  flit_t flit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat1_r <= 1'b0;
      replay_beat1_r <= 1'b0;
    end else begin
      beat1_r <= i_data_start || i_replay_start;
      replay_beat1_r <= i_replay_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_data_start) begin
      flit_r <= '{seq: o_seq, pieces: i_pieces, even: half_tag, odd: '0, bad: 1'b0};
    end else if (i_replay_start) begin
      flit_r <= '{seq: seq_t'(o_replay_seq), pieces: o_replay_pieces, even: replay_tag, odd: '0,
                  bad: 1'b0};
    end
  end

  always_comb begin
    flit = flit_r;
    flit.odd = replay_beat1_r ? replay_tag : half_tag;
    flit.bad = 1'b0;
  end

  // tags of every number written to the replay store
  logic [NUMBERS-1:0][1:0] sent_even_r;
  logic [NUMBERS-1:0][1:0] sent_odd_r;
  logic [NUMBERS-1:0][1:0] sent_pieces_r;
  always_ff @(posedge i_clk) begin
    if (i_data_start) begin
      sent_even_r[o_seq] <= half_tag;
      sent_pieces_r[o_seq] <= i_pieces;
    end
    if (i_data_beat1) begin
      sent_odd_r[flit_r.seq] <= half_tag;
    end
  end

  // forward channel, in order, losing or corrupting flits until quiet
  flit_t [DEPTH-1:0] fwd_r;
  logic [DEPTH-1:0] fwd_valid_r;
  logic fwd_pop;
  logic fwd_push;
  flit_t [DEPTH-1:0] fwd_nxt;
  logic [DEPTH-1:0] fwd_valid_nxt;
  flit_t rx_flit;

  assign fwd_pop = fwd_valid_r[0] && (quiet || i_fwd_deliver);
  assign fwd_push = beat1_r && !(i_fwd_lose && !quiet);

  always_comb begin
    fwd_nxt = fwd_r;
    fwd_valid_nxt = fwd_valid_r;
    if (fwd_pop) begin
      fwd_nxt[0] = fwd_nxt[1];
      fwd_valid_nxt = {1'b0, fwd_valid_nxt[DEPTH-1:1]};
    end
    if (fwd_push) begin
      if (!fwd_valid_nxt[0]) begin
        fwd_nxt[0] = flit;
        fwd_valid_nxt[0] = 1'b1;
      end else if (!fwd_valid_nxt[1]) begin
        fwd_nxt[1] = flit;
        fwd_valid_nxt[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_resume) begin
      fwd_valid_r <= '0;
    end else begin
      fwd_valid_r <= fwd_valid_nxt;
    end
    fwd_r <= fwd_nxt;
  end

  always_comb begin
    rx_flit = fwd_r[0];
    rx_flit.bad = i_fwd_corrupt && !quiet;
  end

  // receiver, as in bl_flit_rx
  seq_t expected_r;
  seq_t last_ack_r;
  logic nak_pending_r;
  logic nak_block_r;
  logic resend_r;
  seq_t seq_diff;
  logic accept;
  logic ahead;
  logic duplicate;
  logic nak_raise;
  logic news;
  logic emit;

  assign seq_diff = rx_flit.seq - expected_r;
  assign accept = fwd_pop && !rx_flit.bad && seq_diff == '0;
  assign ahead = fwd_pop && !rx_flit.bad && seq_diff != '0 && !seq_diff[SEQ-1];
  assign duplicate = fwd_pop && !rx_flit.bad && seq_diff[SEQ-1];
  assign nak_raise = ((fwd_pop && rx_flit.bad) || ahead) && !nak_block_r;
  assign news = (last_ack_r != expected_r - 1'b1) || nak_pending_r || resend_r;
  assign emit = i_rsp_emit || (quiet && news);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= '0;
      last_ack_r <= '1;
      nak_pending_r <= 1'b0;
      nak_block_r <= 1'b0;
      resend_r <= 1'b0;
    end else begin
      expected_r <= expected_r + seq_t'(accept);
      nak_pending_r <= nak_raise || (nak_pending_r && !emit);
      nak_block_r <= !accept && (nak_block_r || nak_raise);
      resend_r <= duplicate || (resend_r && !emit);
      if (emit) begin
        last_ack_r <= expected_r - 1'b1;
      end
    end
  end

  // return channel, in order, losing and delaying acks until quiet
  msg_t [DEPTH-1:0] rev_r;
  logic [DEPTH-1:0] rev_valid_r;
  logic rev_pop;
  logic rev_push;
  msg_t [DEPTH-1:0] rev_nxt;
  logic [DEPTH-1:0] rev_valid_nxt;
  msg_t msg;

  assign msg.ack = expected_r - 1'b1;
  assign msg.nak = nak_pending_r;
  assign rev_pop = rev_valid_r[0] && (quiet || i_rev_deliver);
  assign rev_push = emit && !(i_rev_lose && !quiet);

  always_comb begin
    rev_nxt = rev_r;
    rev_valid_nxt = rev_valid_r;
    if (rev_pop) begin
      rev_nxt[0] = rev_nxt[1];
      rev_valid_nxt = {1'b0, rev_valid_nxt[DEPTH-1:1]};
    end
    if (rev_push) begin
      if (!rev_valid_nxt[0]) begin
        rev_nxt[0] = msg;
        rev_valid_nxt[0] = 1'b1;
      end else if (!rev_valid_nxt[1]) begin
        rev_nxt[1] = msg;
        rev_valid_nxt[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_resume) begin
      rev_valid_r <= '0;
    end else begin
      rev_valid_r <= rev_valid_nxt;
    end
    rev_r <= rev_nxt;
  end

  assign peer_ack_valid = rev_pop;
  assign peer_ack = WIRE_SEQ_WIDTH'(rev_r[0].ack);
  assign peer_nak = rev_r[0].nak;

  // a retrain loses everything in flight and resumes from the receiver's number
  assign resume_seq = WIRE_SEQ_WIDTH'(expected_r);

  // cycles without ack progress once errors have stopped
  logic [5:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !quiet || o_window_empty || u_dut.progress) begin
      stall_r <= '0;
    end else if (stall_r != '1) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  seq_t ptr_offset;
  seq_t rx_offset;

  assign ptr_offset = u_dut.replay_ptr_r - u_dut.base_r;
  assign rx_offset = expected_r - u_dut.base_r;

  assign outputs_unused = ^{o_replay, o_replay_limit};

`ifdef FORMAL
  // slot choice as bl_flit_tx makes it
  always_comb begin
    assume (started_r == i_rst_n);
    if (started_r) begin
      assume (i_replay_timeout == timeout_r);
      assume (i_replay_limit == limit_r);
    end
    assume (i_data_beat1 == (beat1_r && !replay_beat1_r));
    assume (!(i_data_start && i_replay_start));
    if (i_data_start) begin
      assume (i_link_ready && !beat1_r && !i_resume);
      assume (!o_window_full && !o_replay_pending);
      assume (i_pieces != '0);
    end
    if (i_replay_start) begin
      assume (i_link_ready && !beat1_r && !i_resume && o_replay_ready);
    end
`ifdef GBN_PROGRESS
    assume (i_replay_timeout <= 16'(TIMEOUT_MAX));
    assume (i_replay_limit != '0);
`endif
    if (quiet) begin
      assume (i_link_ready && !i_resume);
      assume (i_replay_start == (o_replay_ready && !beat1_r));
    end
  end

  // checks, one expression each
  always_comb begin
    if (started_r && i_rst_n) begin
`ifdef GBN_PROGRESS
      assert (stall_r < 6'(BOUND));
`else
      assert (!accept || rx_flit.even == sent_even_r[rx_flit.seq]);
      assert (!accept || rx_flit.odd == sent_odd_r[rx_flit.seq]);
      assert (!accept || rx_flit.pieces == sent_pieces_r[rx_flit.seq]);
      assert (rx_offset <= u_dut.outstanding);
      assert (u_dut.outstanding <= WINDOW);
      assert (ptr_offset <= u_dut.outstanding);
      assert (!o_replay_ready || o_replay_seq == WIRE_SEQ_WIDTH'(u_dut.replay_ptr_r));
`endif
    end
  end
`else
  beat1_after_data :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_beat1 == (beat1_r && !replay_beat1_r));
  one_start :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !(i_data_start && i_replay_start));
  data_start_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_start |-> i_link_ready && !beat1_r && !i_resume && !o_window_full
      && !o_replay_pending && i_pieces != '0);
  replay_start_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay_start |-> i_link_ready && !beat1_r && !i_resume && o_replay_ready);
  settings_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r |-> i_replay_timeout == timeout_r && i_replay_limit == limit_r);
  quiet_link :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet |-> i_link_ready && !i_resume && i_replay_start == (o_replay_ready && !beat1_r));
  progress_settings :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay_timeout <= 16'(TIMEOUT_MAX) && i_replay_limit != '0);

  accepted_even_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> rx_flit.even == sent_even_r[rx_flit.seq]);
  accepted_odd_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> rx_flit.odd == sent_odd_r[rx_flit.seq]);
  accepted_pieces :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> rx_flit.pieces == sent_pieces_r[rx_flit.seq]);
  receiver_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_offset <= u_dut.outstanding);
  window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.outstanding <= WINDOW);
  replay_ptr_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_offset <= u_dut.outstanding);
  replay_reads_own_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_ready |-> o_replay_seq == WIRE_SEQ_WIDTH'(u_dut.replay_ptr_r));
  ack_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r < 6'(BOUND));
`endif

endmodule
