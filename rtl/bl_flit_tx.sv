module bl_flit_tx #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned SEQ_WIDTH = bl_pkg::SEQ_WIDTH,
  parameter bit TIME_EN = bl_pkg::TIME_EN
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                                                       i_grant_valid,
  output logic                                                       o_grant_ready,
  output logic                                                       o_grant_tunnel_ok,
  input  bl_pkg::seg_hdr_t                                           i_grant_hdr,
  input  logic             [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_grant_word,
  input  logic                                                       i_grant_discard,
  input  logic             [           bl_pkg::TUNNEL_SEG_WIDTH-1:0] i_grant_data,
  input  logic                                                       i_tun_req_stale,
  output logic                                                       o_tun_req_sent,
  output logic                                                       o_tun_req_dropped,

  output logic o_rd_push,
  output logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0] o_rd_push_channel,
  output logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_rd_push_word,
  output logic [bl_pkg::SEG_LEN_WIDTH-1:0] o_rd_push_len,
  output logic o_rd_push_discard,
  output logic [bl_pkg::RD_TAG_WIDTH-1:0] o_rd_push_tag,
  input logic i_rd_push_ready,
  input logic i_rd_idle,
  input logic [bl_pkg::SEGBUF_BANKS-1:0] i_rd_valid,
  input logic [bl_pkg::SEGBUF_BANKS-1:0][63:0] i_rd_data,
  input logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0] i_rd_tag,
  input logic [bl_pkg::SEGBUF_BANKS-1:0][2:0] i_rd_word,
  input logic [bl_pkg::SEGBUF_BANKS-1:0][3:0] i_rd_bytes,

  input  logic [bl_pkg::WIRE_SEQ_WIDTH-1:0] i_rx_ack_seq,
  input  logic                              i_rx_nak_pending,
  output logic                              o_rx_nak_sent,
  input  logic                              i_rx_ack_resend,
  input  logic                              i_peer_ack_valid,
  input  logic [bl_pkg::WIRE_SEQ_WIDTH-1:0] i_peer_ack,
  input  logic                              i_peer_nak,

  input bl_pkg::credit_vec_t i_local_credit,

  input  bl_pkg::link_state_e                              i_link_state,
  input  logic                                             i_tx_enable,
  input  logic                                             i_phy_trained,
  input  logic                                             i_init_req,
  input  logic                                             i_init_fresh,
  input  logic                                             i_init_seen,
  input  logic                                             i_init_heard,
  input  bl_pkg::limits_t                                  i_local_limits,
  output logic                                             o_init_sent,
  input  logic                                             i_flush,
  input  logic                                             i_resume,
  input  logic                [bl_pkg::WIRE_SEQ_WIDTH-1:0] i_resume_seq,
  output logic                                             o_replay_limit,
  output logic                                             o_replay,
  output logic                                             o_tx_idle,

  input  logic              [bl_pkg::TIME_WIDTH-1:0] i_time,
  input  logic                                       i_time_req,
  input  bl_pkg::time_msg_t                          i_time_msg,
  output logic                                       o_time_sent,
  output logic              [bl_pkg::TIME_WIDTH-1:0] o_time_stamp,

  input logic [15:0] i_replay_timeout,
  input logic [ 3:0] i_replay_limit,
  input logic [15:0] i_ack_refresh,

  output logic                         o_phy_tx_valid,
  output logic [bl_pkg::PHY_WIDTH-1:0] o_phy_tx_data
);

  import bl_pkg::*;

  localparam int unsigned FLITS = 3;
  localparam int unsigned BUF_WIDTH = 2;
  localparam int unsigned OFFSET_WIDTH = 6;
  localparam int unsigned RETURN_WIDTH = 3;
  localparam int unsigned HALF_BYTES = FLIT_PAYLOAD_BYTES / 2;
  localparam int unsigned HDR_LANE_BYTES = SEG_HDR_BYTES + TUNNEL_SEG_BYTES;
  localparam int unsigned INIT_CREDIT_BYTE = 13;
  localparam int unsigned STAMP_BIT = 8 * (FLIT_HDR_BYTES + 8);

  typedef enum logic [2:0] {
    SRC_DATA,
    SRC_REPLAY,
    SRC_ACK,
    SRC_INIT,
    SRC_TIME
  } source_e;

  if (NUM_CHANNELS == 0 || NUM_CHANNELS > MAX_CHANNELS) begin : g_bad_channels
    $error("bl_flit_tx: NUM_CHANNELS out of range");
  end
  if (SEQ_WIDTH < 2 || SEQ_WIDTH > WIRE_SEQ_WIDTH) begin : g_bad_seq
    $error("bl_flit_tx: SEQ_WIDTH out of range");
  end

  // slot state
  logic beat1_r;
  source_e kind_r;
  logic valid_r;
  logic [PHY_WIDTH-1:0] data_r;
  logic [1:0] debt_r;
  logic [1:0] debt_nxt;
  logic init_pend_r;
  logic resend_r;
  logic [WIRE_SEQ_WIDTH-1:0] ack_sent_r;
  logic [15:0] refresh_count_r;
  logic refresh_due_r;
  logic nak_sent_r;
  logic init_sent_r;

  // slot choice
  logic pick_init;
  logic pick_data;
  logic pick_replay;
  logic pick_time;
  logic pick_ack;
  logic pick;
  logic send_init;
  logic send_data;
  logic send_replay;
  logic send_time;
  logic send_ack;
  logic start;
  source_e source;

  // planner and assembly
  logic drain;
  logic hdr_write;
  logic hdr_tunnel;
  logic [BUF_WIDTH-1:0] hdr_buf;
  logic [OFFSET_WIDTH-1:0] hdr_offset;
  logic [HDR_LANE_BYTES-1:0] hdr_mask;
  logic [FLITS-1:0][RETURN_WIDTH-1:0] ret_words;
  logic tx_busy;
  logic tx_ready;
  logic [BUF_WIDTH-1:0] tx_buf;
  logic [1:0] tx_pieces;
  logic [OFFSET_WIDTH-1:0] tx_end;
  logic tx_pad;
  logic plan_idle;
  logic [PHY_WIDTH-1:0] data_beat;
  logic [BUF_WIDTH-1:0] read_buf_r;
  logic [OFFSET_WIDTH-1:0] read_end_r;
  logic read_pad_r;

  assign tx_busy = beat1_r && (kind_r == SRC_DATA);

  bl_flit_tx_plan u_plan (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (i_flush),
    .i_grant_valid    (i_grant_valid),
    .o_grant_ready    (o_grant_ready),
    .o_grant_tunnel_ok(o_grant_tunnel_ok),
    .i_grant_channel  (i_grant_hdr.channel),
    .i_grant_len      (i_grant_hdr.length),
    .i_grant_word     (i_grant_word),
    .i_grant_discard  (i_grant_discard),
    .o_rd_push        (o_rd_push),
    .o_rd_push_channel(o_rd_push_channel),
    .o_rd_push_word   (o_rd_push_word),
    .o_rd_push_len    (o_rd_push_len),
    .o_rd_push_discard(o_rd_push_discard),
    .o_rd_push_tag    (o_rd_push_tag),
    .i_rd_push_ready  (i_rd_push_ready),
    .i_rd_idle        (i_rd_idle),
    .o_drain          (drain),
    .o_hdr_write      (hdr_write),
    .o_hdr_tunnel     (hdr_tunnel),
    .o_hdr_buf        (hdr_buf),
    .o_hdr_offset     (hdr_offset),
    .i_ret_words      (ret_words),
    .i_debt           (debt_r),
    .i_tx_start       (send_data),
    .o_tx_ready       (tx_ready),
    .o_tx_buf         (tx_buf),
    .o_tx_pieces      (tx_pieces),
    .o_tx_end         (tx_end),
    .o_tx_pad         (tx_pad),
    .o_idle           (plan_idle),
    .i_req_stale      (i_tun_req_stale),
    .o_req_sent       (o_tun_req_sent),
    .o_req_dropped    (o_tun_req_dropped)
  );

  assign hdr_mask = hdr_tunnel ? HDR_LANE_BYTES'((16'h1 << (SEG_HDR_BYTES + 32'(i_grant_hdr.length))) - 1'b1)
                               : HDR_LANE_BYTES'((1 << SEG_HDR_BYTES) - 1);

  bl_flit_tx_asm u_asm (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_drain     (drain),
    .i_rd_valid  (i_rd_valid),
    .i_rd_data   (i_rd_data),
    .i_rd_tag    (i_rd_tag),
    .i_rd_word   (i_rd_word),
    .i_rd_bytes  (i_rd_bytes),
    .o_ret_words (ret_words),
    .i_hdr_write (hdr_write),
    .i_hdr_tunnel(hdr_tunnel),
    .i_hdr_buf   (hdr_buf),
    .i_hdr_offset(hdr_offset),
    .i_hdr_bytes ({i_grant_data, i_grant_hdr}),
    .i_hdr_mask  (hdr_mask),
    .i_rd_enable (source == SRC_DATA),
    .i_rd_buf    (beat1_r ? read_buf_r : tx_buf),
    .i_rd_beat1  (beat1_r),
    .i_rd_end    (beat1_r ? read_end_r : tx_end),
    .i_rd_pad    (beat1_r ? read_pad_r : tx_pad),
    .o_beat      (data_beat)
  );

  // sequence numbers and replay store
  logic [SEQ_WIDTH-1:0] seq;
  logic window_full;
  logic window_empty;
  logic link_ready;
  logic replay_pending;
  logic replay_ready;
  logic [WIRE_SEQ_WIDTH-1:0] replay_seq;
  logic [1:0] replay_pieces;
  logic [PHY_WIDTH-1:0] replay_row;
  logic [PHY_WIDTH-1:0] beat;

  bl_flit_tx_replay #(
    .SEQ_WIDTH(SEQ_WIDTH)
  ) u_replay (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_flush         (i_flush),
    .i_link_ready    (link_ready),
    .i_data_start    (send_data),
    .i_data_beat1    (tx_busy),
    .i_pieces        (tx_pieces),
    .i_row           (beat),
    .o_seq           (seq),
    .o_window_full   (window_full),
    .o_window_empty  (window_empty),
    .i_replay_start  (send_replay),
    .o_replay_pending(replay_pending),
    .o_replay_ready  (replay_ready),
    .o_replay_seq    (replay_seq),
    .o_replay_pieces (replay_pieces),
    .o_replay_row    (replay_row),
    .i_peer_ack_valid(i_peer_ack_valid),
    .i_peer_ack      (i_peer_ack),
    .i_peer_nak      (i_peer_nak),
    .i_resume        (i_resume),
    .i_resume_seq    (i_resume_seq),
    .i_replay_timeout(i_replay_timeout),
    .i_replay_limit  (i_replay_limit),
    .o_replay        (o_replay),
    .o_replay_limit  (o_replay_limit)
  );

  // credit field
  logic [CREDIT_CLASS_WIDTH-1:0] credit_class;
  logic [CREDIT_COUNT_WIDTH-1:0] credit_count;
  logic credit_news;

  bl_flit_tx_credit u_credit (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (i_flush),
    .i_local_credit(i_local_credit),
    .i_sent_one    (send_data || send_replay || send_time),
    .i_sent_all    (send_init || send_ack),
    .o_class       (credit_class),
    .o_count       (credit_count),
    .o_news        (credit_news)
  );

  // slot choice
  logic link_active;
  logic slot_free;
  logic ack_news;
  logic ack_due;
  logic time_due;
  logic time_urgent;
  logic data_debt_ok;
  logic replay_debt_ok;
  logic sequenced_ok;

  assign link_active = i_link_state == LINK_ACTIVE;
  assign link_ready = link_active && i_tx_enable;
  assign slot_free = !beat1_r && i_tx_enable;
  assign ack_news = (i_rx_ack_seq != ack_sent_r) || i_rx_nak_pending || resend_r || credit_news;
  assign ack_due = link_active && (ack_news || refresh_due_r);
  assign data_debt_ok = ({1'b0, debt_r} + {1'b0, tx_pieces}) <= 3'd3;
  assign replay_debt_ok = ({1'b0, debt_r} + {1'b0, replay_pieces}) <= 3'd3;

  // the resume cycle moves the replay pointer, so no DATA flit starts in it
  assign sequenced_ok = slot_free && !init_pend_r && link_active && !i_resume && !time_urgent;
  assign pick_init = slot_free && init_pend_r;
  assign pick_replay = sequenced_ok && replay_ready && replay_debt_ok;
  assign pick_data = sequenced_ok && !replay_pending && tx_ready && !window_full && data_debt_ok;
  assign pick_time = slot_free && !init_pend_r && time_due && (time_urgent || !(pick_replay || pick_data));
  assign pick_ack = slot_free && !init_pend_r && !pick_data && !pick_replay && !pick_time && ack_due;
  assign pick = pick_init || pick_data || pick_replay || pick_time || pick_ack;

  // A flit starts only while i_phy_trained is high, because bl_d2d masks beat 0
  // of a flit started otherwise. The picks alone drive the beat and the CRC,
  // which keeps the raw PHY input off those paths.
  assign send_init = pick_init && i_phy_trained;
  assign send_replay = pick_replay && i_phy_trained;
  assign send_data = pick_data && i_phy_trained;
  assign send_time = pick_time && i_phy_trained;
  assign send_ack = pick_ack && i_phy_trained;
  assign start = pick && i_phy_trained;

  // control payloads
  logic [FLIT_PAYLOAD_BYTES-1:0][7:0] ack_payload;
  logic [FLIT_PAYLOAD_BYTES-1:0][7:0] init_payload;
  logic [SEQ_WIDTH-1:0] expected_seq;

  assign expected_seq = i_rx_ack_seq[SEQ_WIDTH-1:0] + 1'b1;

  always_comb begin
    ack_payload  = '0;
    init_payload = '0;
    for (int n = 0; n < NUM_CREDIT_CLASSES; n++) begin
      ack_payload[n] = i_local_credit[n];
      init_payload[INIT_CREDIT_BYTE+n] = i_local_credit[n];
    end
    init_payload[0] = {
      1'b0,
      i_init_heard,
      link_active,
      i_local_limits.lp_en,
      i_local_limits.time_en,
      i_local_limits.tunnel_en,
      i_init_seen,
      i_init_fresh
    };
    init_payload[1] = 8'(expected_seq);
    for (int i = 0; i < MAX_CHANNELS / 2; i++) begin
      init_payload[2+i] = {i_local_limits.reserve[2*i+1], i_local_limits.reserve[2*i]};
    end
    init_payload[10] = i_local_limits.pool;
    init_payload[11] = i_local_limits.pool_cap;
    init_payload[12] = {i_local_limits.tunnel_rsp_depth, i_local_limits.tunnel_req_depth};
  end

  // time flits
  logic [PHY_WIDTH-1:0] time_beat;

  if (TIME_EN) begin : g_time
    localparam int unsigned WAIT_WIDTH = $clog2(TIME_SLOT_WAIT + 1);

    logic [WAIT_WIDTH-1:0] wait_r;
    logic [TIME_WIDTH-1:0] stamp_ahead_r;
    logic sent_r;
    logic [HALF_BYTES-1:0][7:0] payload;

    // beat 0 leaves one cycle after the slot, and i_time counts every cycle
    always_ff @(posedge i_clk) begin
      stamp_ahead_r <= i_time + TIME_WIDTH'(2);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        wait_r <= '0;
      end else if (!i_time_req || send_time) begin
        wait_r <= '0;
      end else if (slot_free && link_active && wait_r != WAIT_WIDTH'(TIME_SLOT_WAIT)) begin
        wait_r <= wait_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sent_r <= 1'b0;
      end else begin
        sent_r <= send_time;
      end
    end

    always_comb begin
      payload = '0;
      payload[7:0] = i_time_msg.frame_time;
      payload[15:8] = stamp_ahead_r;
      payload[23:16] = i_time_msg.measure;
      payload[24] = {7'd0, i_time_msg.measure_valid};
    end

    assign time_due = link_active && i_time_req;
    assign time_urgent = time_due && (wait_r == WAIT_WIDTH'(TIME_SLOT_WAIT));
    assign time_beat = {payload, 32'h0};
    // the stamp is read back from beat 0 while it is on the port
    assign o_time_sent = sent_r;
    assign o_time_stamp = data_r[STAMP_BIT+:TIME_WIDTH];

    // the transmit stamp is made here, not taken from the message
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TIME_WIDTH-1:0] unused_stamp;
    assign unused_stamp = i_time_msg.tx_stamp;
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_no_time
    assign time_due = 1'b0;
    assign time_urgent = 1'b0;
    assign time_beat = '0;
    assign o_time_sent = 1'b0;
    assign o_time_stamp = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_time;
    assign unused_time = ^{i_time, i_time_req, i_time_msg};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // payload source, each one placed where its beat carries it
  logic [PHY_WIDTH-1:0] init_beat;
  logic [PHY_WIDTH-1:0] ack_beat;
  logic [PHY_WIDTH-1:0] replay_beat;

  always_comb begin
    if (beat1_r) begin
      source = kind_r;
    end else if (pick_init) begin
      source = SRC_INIT;
    end else if (pick_time) begin
      source = SRC_TIME;
    end else if (pick_replay) begin
      source = SRC_REPLAY;
    end else if (pick_data) begin
      source = SRC_DATA;
    end else begin
      source = SRC_ACK;
    end
    if (beat1_r) begin
      init_beat = {32'h0, init_payload[FLIT_PAYLOAD_BYTES-1:HALF_BYTES]};
      ack_beat = {32'h0, ack_payload[FLIT_PAYLOAD_BYTES-1:HALF_BYTES]};
      replay_beat = replay_row;
    end else begin
      init_beat = {init_payload[HALF_BYTES-1:0], 32'h0};
      ack_beat = {ack_payload[HALF_BYTES-1:0], 32'h0};
      replay_beat = {replay_row[PHY_WIDTH-1:32], 32'h0};
    end
  end

  // flit header
  flit_hdr_t header;

  always_comb begin
    header = '0;
    case (source)
      SRC_DATA, SRC_REPLAY: header.kind = KIND_DATA;
      SRC_INIT:             header.kind = KIND_INIT;
      SRC_TIME:             header.kind = KIND_TIME;
      default:              header.kind = KIND_ACK;
    endcase
    if (source == SRC_DATA) begin
      header.seq = WIRE_SEQ_WIDTH'(seq);
    end else if (source == SRC_REPLAY) begin
      header.seq = replay_seq;
    end
    header.ack = i_rx_ack_seq;
    header.nak = i_rx_nak_pending;
    header.credit_class = credit_class;
    header.credit_count = credit_count;
  end

  // crc across the two beats
  logic [PHY_WIDTH-1:0] beat_nxt;
  logic [31:0] crc;

  always_comb begin
    beat = beat1_r ? '0 : PHY_WIDTH'(header);
    beat = beat | data_beat;
    beat = beat | ({PHY_WIDTH{source == SRC_REPLAY}} & replay_beat);
    beat = beat | ({PHY_WIDTH{source == SRC_INIT}} & init_beat);
    beat = beat | ({PHY_WIDTH{source == SRC_ACK}} & ack_beat);
    beat = beat | ({PHY_WIDTH{source == SRC_TIME && !beat1_r}} & time_beat);
  end
  assign beat_nxt = {beat[PHY_WIDTH-1-:32] | (beat1_r ? crc : 32'h0), beat[PHY_WIDTH-33:0]};

  bl_flit_tx_crc u_crc (
    .i_clk       (i_clk),
    .i_beat0_load(pick),
    .i_beat1     (beat1_r),
    .i_beat      (beat),
    .o_crc       (crc)
  );

  // phy register, gated because it loads only while a flit is sent
  logic phy_load;
  logic phy_clk;

  assign phy_load = start || beat1_r;

  bl_clock_gate u_phy_gate (
    .i_clk    (i_clk),
    .i_en     (phy_load),
    .i_test_en(1'b0),
    .o_gclk   (phy_clk)
  );

  always_ff @(posedge phy_clk) begin
    data_r <= beat_nxt;
  end

  // beat 1 reads the flit that beat 0 came from, even across a flush
  always_ff @(posedge i_clk) begin
    if (pick_data) begin
      read_buf_r <= tx_buf;
      read_end_r <= tx_end;
      read_pad_r <= tx_pad;
    end
  end

  // piece debt, one piece drained per idle cycle
  always_comb begin
    logic [2:0] sum;
    sum = {1'b0, debt_r} + {1'b0, send_replay ? replay_pieces : tx_pieces};
    debt_nxt = debt_r;
    if (send_data || send_replay) begin
      debt_nxt = (sum > 3'd2) ? 2'(sum - 3'd2) : 2'd0;
    end else if (start) begin
      debt_nxt = '0;
    end else if (!beat1_r && debt_r != '0) begin
      debt_nxt = debt_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat1_r <= 1'b0;
      kind_r <= SRC_ACK;
      valid_r <= 1'b0;
      init_pend_r <= 1'b0;
      nak_sent_r <= 1'b0;
      init_sent_r <= 1'b0;
    end else begin
      beat1_r <= start;
      if (start) begin
        kind_r <= source;
      end
      valid_r <= phy_load;
      init_pend_r <= i_init_req || (init_pend_r && !send_init);
      nak_sent_r <= start && i_rx_nak_pending;
      init_sent_r <= send_init;
    end
  end

  // header news
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      debt_r <= '0;
      resend_r <= 1'b0;
      ack_sent_r <= '1;
      refresh_count_r <= '0;
      refresh_due_r <= 1'b0;
    end else begin
      debt_r   <= debt_nxt;
      resend_r <= i_rx_ack_resend || (resend_r && !start);
      if (start) begin
        ack_sent_r <= i_rx_ack_seq;
      end
      if (!link_active || send_ack) begin
        refresh_count_r <= '0;
        refresh_due_r   <= 1'b0;
      end else if (refresh_count_r >= i_ack_refresh) begin
        refresh_due_r <= 1'b1;
      end else begin
        refresh_count_r <= refresh_count_r + 1'b1;
      end
    end
  end

  assign o_phy_tx_valid = valid_r && i_rst_n;
  assign o_phy_tx_data = data_r;
  assign o_rx_nak_sent = nak_sent_r;
  assign o_init_sent = init_sent_r;
  assign o_tx_idle = plan_idle && window_empty && i_rd_idle && !beat1_r && !init_pend_r && !ack_news;

`ifndef SYNTHESIS
  logic [2:0] debt_after_data;
  assign debt_after_data = {1'b0, debt_r} + {1'b0, send_replay ? replay_pieces : tx_pieces};

  beats_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |=> o_phy_tx_valid ##1 o_phy_tx_valid);
  no_start_in_beat1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat1_r |-> !start);
  data_pieces_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_data |-> tx_pieces != '0);
  debt_after_data_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_data || send_replay |-> debt_after_data <= 3'd3);
  one_flit_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({send_init, send_data, send_replay, send_time, send_ack}));
  time_only_when_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) TIME_EN || !send_time);
  debt_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) debt_r <= 2'd1);
  debt_after_flit_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      send_data || send_replay |=> debt_r <= 2'd1);
  data_only_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_data || send_replay |-> link_active && i_tx_enable);
`endif

endmodule
