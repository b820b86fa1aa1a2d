module bl_flit_rx #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned SEQ_WIDTH = bl_pkg::SEQ_WIDTH
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic                                                        i_phy_rx_valid,
  input  logic [bl_pkg::PHY_WIDTH-1:0]                                i_phy_rx_data,
  input  logic                                                        i_rx_enable,
  input  logic                                                        i_flush,
  input  logic                                                        i_credit_enable,

  output logic                                                        o_piece_valid,
  output bl_pkg::seg_hdr_t                                            o_piece_hdr,
  output logic                                                        o_piece_first,
  output logic                                                        o_piece_last,
  output logic [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0]                       o_piece_data,
  output logic [bl_pkg::FLIT_PAYLOAD_BYTES-1:0]                       o_piece_mask,
  output logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            o_piece_offset,

  output logic                                                        o_tun_seg_valid,
  output bl_pkg::seg_hdr_t                                            o_tun_seg_hdr,
  output logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         o_tun_seg_data,

  output logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           o_ack_seq,
  output logic                                                        o_nak_pending,
  input  logic                                                        i_nak_sent,
  output logic                                                        o_ack_resend,
  output logic                                                        o_peer_ack_valid,
  output logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           o_peer_ack,
  output logic                                                        o_peer_nak,
  output bl_pkg::credit_vec_t                                         o_peer_credit,

  output logic                                                        o_init_valid,
  output bl_pkg::init_msg_t                                           o_init_msg,

  input  logic [bl_pkg::TIME_WIDTH-1:0]                               i_time,
  output logic                                                        o_time_valid,
  output bl_pkg::time_msg_t                                           o_time_msg,
  output logic [bl_pkg::TIME_WIDTH-1:0]                               o_time_capture,

  output logic                                                        o_crc_error,
  output logic                                                        o_seq_error,
  output logic                                                        o_dup_flit,
  output logic                                                        o_proto_error
);

  import bl_pkg::*;

  localparam int unsigned TIME_MSG_WIDTH = 3 * TIME_WIDTH + 1;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB20E3;
  localparam int unsigned HDR_WIDTH = $bits(flit_hdr_t);
  localparam int unsigned KIND_WIDTH = $bits(flit_kind_e);
  localparam int unsigned PAYLOAD_LO_WIDTH = BEAT0_PAYLOAD_BYTES * 8;
  localparam int unsigned PAYLOAD_HI_WIDTH = FLIT_PAYLOAD_WIDTH - PAYLOAD_LO_WIDTH;
  localparam int unsigned INIT_CREDIT_BYTE = 13;

  typedef logic [SEQ_WIDTH-1:0] seq_t;

  // beat alignment
  logic take;
  logic take_beat0;
  logic take_beat1;
  logic beat1_due_r;
  logic check_valid_r;

  // beat 0 and flit registers
  logic beat0_gclk;
  logic flit_gclk;
  logic time_gclk;
  logic time_load;
  /* verilator lint_off UNUSEDSIGNAL */
  // reserved header bits are ignored on receive
  flit_hdr_t hdr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PAYLOAD_LO_WIDTH-1:0] beat0_payload_r;
  logic [FLIT_PAYLOAD_WIDTH-1:0] flit_r;
  logic [TIME_MSG_WIDTH-1:0] time_msg_r;
  logic [TIME_WIDTH-1:0] time_r;
  logic [31:0] crc_seed;
  logic [31:0] crc_next;
  logic [31:0] crc_r;

  // check
  logic crc_good;
  logic good;
  logic is_data;
  logic is_ack;
  logic is_time;
  logic is_init;
  logic kind_unknown;
  seq_t expected;
  seq_t seq_diff;
  logic data_good;
  logic in_order;
  logic ahead;
  logic duplicate;
  logic nak_raise;
  logic accept;

  // go-back-N state
  seq_t ack_seq_r;
  logic nak_pending_r;
  logic nak_block_r;

  // peer state and time capture
  logic credit_take;
  logic vector_ack;
  logic vector_init;
  logic field_load;
  credit_vec_t peer_credit;
  logic [WIRE_SEQ_WIDTH-1:0] peer_ack_r;
  logic peer_nak_r;
  logic capture_gclk;
  logic capture_load;
  logic [TIME_WIDTH-1:0] capture_r;

  // event pulses
  logic peer_ack_valid_r;
  logic init_valid_r;
  logic time_valid_r;
  logic crc_error_r;
  logic seq_error_r;
  logic dup_flit_r;
  logic [1:0] unpack_proto_errors;
  logic [2:0] proto_events;
  logic [1:0] proto_backlog_r;
  logic proto_error_r;

  assign take = i_rx_enable && i_phy_rx_valid;
  assign take_beat0 = take && !beat1_due_r;
  assign take_beat1 = take && beat1_due_r;

  // a beat 0 without its beat 1 is dropped, and the next valid beat starts a flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat1_due_r <= 1'b0;
      check_valid_r <= 1'b0;
    end else begin
      beat1_due_r <= take_beat0;
      check_valid_r <= take_beat1;
    end
  end

  // beat 0 waits in its own register and joins beat 1 in the flit register,
  // so the flit register changes only once per flit
  bl_clock_gate u_beat0_gate (
    .i_clk    (i_clk),
    .i_en     (take_beat0),
    .i_test_en(1'b0),
    .o_gclk   (beat0_gclk)
  );

  bl_clock_gate u_flit_gate (
    .i_clk    (i_clk),
    .i_en     (take_beat1),
    .i_test_en(1'b0),
    .o_gclk   (flit_gclk)
  );

  always_ff @(posedge beat0_gclk) begin
    hdr_r <= i_phy_rx_data[HDR_WIDTH-1:0];
    beat0_payload_r <= i_phy_rx_data[PHY_WIDTH-1:HDR_WIDTH];
  end

  always_ff @(posedge flit_gclk) begin
    flit_r <= {i_phy_rx_data[PAYLOAD_HI_WIDTH-1:0], beat0_payload_r};
  end

  // arrival time of beats that claim to start a TIME flit
  assign time_load = take_beat0 && i_phy_rx_data[KIND_WIDTH-1:0] == KIND_TIME;

  bl_clock_gate u_time_gate (
    .i_clk    (i_clk),
    .i_en     (time_load),
    .i_test_en(1'b0),
    .o_gclk   (time_gclk)
  );

  always_ff @(posedge time_gclk) begin
    time_r <= i_time;
  end

  // crc over both whole beats, so a good flit leaves the fixed residue
  assign crc_seed = beat1_due_r ? crc_r : '1;

  bl_crc32 #(
    .BYTES(PHY_BYTES)
  ) u_crc (
    .i_crc (crc_seed),
    .i_data(i_phy_rx_data),
    .o_crc (crc_next)
  );

  always_ff @(posedge i_clk) begin
    if (take) begin
      crc_r <= crc_next;
    end
  end

  // flit check
  assign crc_good = crc_r == CRC_RESIDUE;
  assign good = check_valid_r && crc_good;
  assign is_data = hdr_r.kind == KIND_DATA;
  assign is_ack = hdr_r.kind == KIND_ACK;
  assign is_time = hdr_r.kind == KIND_TIME;
  assign is_init = hdr_r.kind == KIND_INIT;
  assign kind_unknown = !(is_data || is_ack || is_time || is_init);

  // sequence check, modulo the window
  assign expected = ack_seq_r + seq_t'(1);
  assign seq_diff = seq_t'(hdr_r.seq) - expected;
  assign data_good = good && is_data;
  assign in_order = data_good && seq_diff == '0;
  assign ahead = data_good && seq_diff != '0 && !seq_diff[SEQ_WIDTH-1];
  assign duplicate = data_good && seq_diff[SEQ_WIDTH-1];
  assign nak_raise = ((check_valid_r && !crc_good) || ahead) && !nak_block_r && !i_flush;
  assign accept = in_order && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ack_seq_r <= '1;
      nak_pending_r <= 1'b0;
      nak_block_r <= 1'b0;
    end else begin
      if (accept) begin
        ack_seq_r <= expected;
      end
      nak_pending_r <= nak_raise || (nak_pending_r && !i_nak_sent);
      nak_block_r   <= !accept && (nak_block_r || nak_raise);
    end
  end

  // credit counts, one gated group per class, with the three sources selected
  // one-hot so that a flush or reset, which selects none, loads zero. A fresh
  // side takes no counts (i_credit_enable low), so it holds the zeros of its
  // fresh start until it is resuming.
  assign credit_take = good && !i_flush && i_rst_n && i_credit_enable;
  assign vector_ack = credit_take && is_ack;
  assign vector_init = credit_take && is_init;
  assign field_load = credit_take && !is_ack && !is_init;

  for (genvar class_index = 0; class_index < NUM_CREDIT_CLASSES; class_index++) begin : g_credit
    logic field_hit;
    logic load;
    logic credit_gclk;
    credit_count_t value;
    credit_count_t count_r;

    assign field_hit = field_load && hdr_r.credit_class == CREDIT_CLASS_WIDTH'(class_index);
    assign load = !i_rst_n || i_flush || vector_ack || vector_init || field_hit;
    assign value = (flit_r[class_index*8+:8] & {8{vector_ack}}) |
        (flit_r[(INIT_CREDIT_BYTE+class_index)*8+:8] & {8{vector_init}}) |
        (hdr_r.credit_count & {8{field_hit}});

    bl_clock_gate u_credit_gate (
      .i_clk    (i_clk),
      .i_en     (load),
      .i_test_en(1'b0),
      .o_gclk   (credit_gclk)
    );

    always_ff @(posedge credit_gclk) begin
      count_r <= value;
    end

    assign peer_credit[class_index] = count_r;
  end

  // peer ack and nak
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_ack_r <= '0;
      peer_nak_r <= 1'b0;
    end else if (good) begin
      peer_ack_r <= hdr_r.ack;
      peer_nak_r <= hdr_r.nak;
    end
  end

  // time capture of a good TIME flit
  assign capture_load = good && is_time;

  bl_clock_gate u_capture_gate (
    .i_clk    (i_clk),
    .i_en     (capture_load),
    .i_test_en(1'b0),
    .o_gclk   (capture_gclk)
  );

  // the message stays for the time unit's steps, while flit_r moves on
  always_ff @(posedge capture_gclk) begin
    capture_r  <= time_r;
    time_msg_r <= flit_r[TIME_MSG_WIDTH-1:0];
  end

  // event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_ack_valid_r <= 1'b0;
      init_valid_r <= 1'b0;
      time_valid_r <= 1'b0;
      crc_error_r <= 1'b0;
      seq_error_r <= 1'b0;
      dup_flit_r <= 1'b0;
    end else begin
      peer_ack_valid_r <= good;
      init_valid_r <= good && is_init;
      time_valid_r <= good && is_time;
      crc_error_r <= check_valid_r && !crc_good;
      seq_error_r <= ahead;
      dup_flit_r <= duplicate;
    end
  end

  // an unknown kind and two malformed headers can meet in one cycle, so the
  // extra pulses are held back rather than lost
  assign proto_events = 3'(good && kind_unknown) + 3'(unpack_proto_errors) + 3'(proto_backlog_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proto_error_r   <= 1'b0;
      proto_backlog_r <= '0;
    end else begin
      proto_error_r <= proto_events != '0;
      if (proto_events == '0) begin
        proto_backlog_r <= '0;
      end else if (proto_events > 3'd4) begin
        proto_backlog_r <= '1;
      end else begin
        proto_backlog_r <= 2'(proto_events - 3'd1);
      end
    end
  end

  // segment unpacking
  bl_flit_rx_unpack #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_unpack (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (i_flush),
    .i_commit       (accept),
    .i_flit_load    (take_beat1),
    .i_flit         (flit_r),
    .o_piece_valid  (o_piece_valid),
    .o_piece_hdr    (o_piece_hdr),
    .o_piece_first  (o_piece_first),
    .o_piece_last   (o_piece_last),
    .o_piece_data   (o_piece_data),
    .o_piece_mask   (o_piece_mask),
    .o_piece_offset (o_piece_offset),
    .o_tun_seg_valid(o_tun_seg_valid),
    .o_tun_seg_hdr  (o_tun_seg_hdr),
    .o_tun_seg_data (o_tun_seg_data),
    .o_proto_errors (unpack_proto_errors)
  );

  // outputs
  assign o_ack_seq = WIRE_SEQ_WIDTH'(ack_seq_r);
  assign o_nak_pending = nak_pending_r;
  assign o_ack_resend = dup_flit_r;
  assign o_peer_ack_valid = peer_ack_valid_r;
  assign o_peer_ack = peer_ack_r;
  assign o_peer_nak = peer_nak_r;
  assign o_peer_credit = peer_credit;

  // the flit register still holds an INIT or TIME flit in the cycle of its
  // pulse, so its fields are read from there and are valid only in that cycle
  always_comb begin
    o_init_msg = '0;
    o_init_msg.fresh = flit_r[0];
    o_init_msg.seen = flit_r[1];
    o_init_msg.active = flit_r[5];
    o_init_msg.heard = flit_r[6];
    o_init_msg.limits.tunnel_en = flit_r[2];
    o_init_msg.limits.time_en = flit_r[3];
    o_init_msg.limits.lp_en = flit_r[4];
    o_init_msg.expected_seq = flit_r[8+:WIRE_SEQ_WIDTH];
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      o_init_msg.limits.reserve[channel] = flit_r[16+channel*RESERVE_WIDTH+:RESERVE_WIDTH];
    end
    o_init_msg.limits.pool = flit_r[80+:8];
    o_init_msg.limits.pool_cap = flit_r[88+:8];
    o_init_msg.limits.tunnel_req_depth = flit_r[96+:4];
    o_init_msg.limits.tunnel_rsp_depth = flit_r[100+:4];
  end
  assign o_init_valid = init_valid_r;

  assign o_time_msg.frame_time = time_msg_r[0+:TIME_WIDTH];
  assign o_time_msg.tx_stamp = time_msg_r[64+:TIME_WIDTH];
  assign o_time_msg.measure = time_msg_r[128+:TIME_WIDTH];
  assign o_time_msg.measure_valid = time_msg_r[192];
  assign o_time_valid = time_valid_r;
  assign o_time_capture = capture_r;

  assign o_crc_error = crc_error_r;
  assign o_seq_error = seq_error_r;
  assign o_dup_flit = dup_flit_r;
  assign o_proto_error = proto_error_r;

`ifndef SYNTHESIS

  a_one_check_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    {in_order, ahead, duplicate, check_valid_r && !crc_good}
  ));

  a_pending_needs_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
    o_nak_pending
  ) |-> $past(
    nak_raise
  ));

  a_accept_rearms_nak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> !nak_block_r);

  a_error_raises_nak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((check_valid_r && !crc_good) || ahead) && !nak_block_r && !i_flush |=> o_nak_pending);

  a_good_or_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_crc_error && o_peer_ack_valid));

  // the message fields are read from the flit register in the pulse cycle
  a_message_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_init_valid || o_time_valid) |-> !$past(
    take_beat1
  ));
`endif

endmodule
