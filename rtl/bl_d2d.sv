module bl_d2d #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned SEQ_WIDTH = bl_pkg::SEQ_WIDTH,
  parameter int unsigned RX_SLOTS = bl_pkg::RX_SLOTS,
  parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN,
  parameter bit TIME_EN = bl_pkg::TIME_EN,
  parameter bit LP_EN = bl_pkg::LP_EN
) (
  input  logic                                               i_clk,
  input  logic                                               i_rst_n,

  // ingress stream ports
  input  logic [NUM_CHANNELS-1:0]                            i_s_axis_tvalid,
  output logic [NUM_CHANNELS-1:0]                            o_s_axis_tready,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] i_s_axis_tdata,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] i_s_axis_tkeep,
  input  logic [NUM_CHANNELS-1:0]                            i_s_axis_tlast,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_USER_WIDTH-1:0] i_s_axis_tuser,

  // egress stream ports
  output logic [NUM_CHANNELS-1:0]                            o_m_axis_tvalid,
  input  logic [NUM_CHANNELS-1:0]                            i_m_axis_tready,
  output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] o_m_axis_tdata,
  output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] o_m_axis_tkeep,
  output logic [NUM_CHANNELS-1:0]                            o_m_axis_tlast,
  output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_USER_WIDTH-1:0] o_m_axis_tuser,

  // local configuration
  input  logic                                               i_apb_psel,
  input  logic                                               i_apb_penable,
  input  logic                                               i_apb_pwrite,
  input  logic [bl_pkg::APB_ADDR_WIDTH-1:0]                  i_apb_paddr,
  input  logic [bl_pkg::APB_DATA_WIDTH-1:0]                  i_apb_pwdata,
  input  logic [bl_pkg::APB_DATA_WIDTH/8-1:0]                i_apb_pstrb,
  input  logic [2:0]                                         i_apb_pprot,
  output logic                                               o_apb_pready,
  output logic [bl_pkg::APB_DATA_WIDTH-1:0]                  o_apb_prdata,
  output logic                                               o_apb_pslverr,

  // register tunnel, local subordinate
  input  logic                                               i_s_axil_awvalid,
  output logic                                               o_s_axil_awready,
  input  logic [bl_pkg::AXIL_ADDR_WIDTH-1:0]                 i_s_axil_awaddr,
  input  logic [2:0]                                         i_s_axil_awprot,
  input  logic                                               i_s_axil_wvalid,
  output logic                                               o_s_axil_wready,
  input  logic [bl_pkg::AXIL_DATA_WIDTH-1:0]                 i_s_axil_wdata,
  input  logic [bl_pkg::AXIL_STRB_WIDTH-1:0]                 i_s_axil_wstrb,
  output logic                                               o_s_axil_bvalid,
  input  logic                                               i_s_axil_bready,
  output logic [1:0]                                         o_s_axil_bresp,
  input  logic                                               i_s_axil_arvalid,
  output logic                                               o_s_axil_arready,
  input  logic [bl_pkg::AXIL_ADDR_WIDTH-1:0]                 i_s_axil_araddr,
  input  logic [2:0]                                         i_s_axil_arprot,
  output logic                                               o_s_axil_rvalid,
  input  logic                                               i_s_axil_rready,
  output logic [bl_pkg::AXIL_DATA_WIDTH-1:0]                 o_s_axil_rdata,
  output logic [1:0]                                         o_s_axil_rresp,

  // register tunnel, far accesses
  output logic                                               o_m_axil_awvalid,
  input  logic                                               i_m_axil_awready,
  output logic [bl_pkg::AXIL_ADDR_WIDTH-1:0]                 o_m_axil_awaddr,
  output logic [2:0]                                         o_m_axil_awprot,
  output logic                                               o_m_axil_wvalid,
  input  logic                                               i_m_axil_wready,
  output logic [bl_pkg::AXIL_DATA_WIDTH-1:0]                 o_m_axil_wdata,
  output logic [bl_pkg::AXIL_STRB_WIDTH-1:0]                 o_m_axil_wstrb,
  input  logic                                               i_m_axil_bvalid,
  output logic                                               o_m_axil_bready,
  input  logic [1:0]                                         i_m_axil_bresp,
  output logic                                               o_m_axil_arvalid,
  input  logic                                               i_m_axil_arready,
  output logic [bl_pkg::AXIL_ADDR_WIDTH-1:0]                 o_m_axil_araddr,
  output logic [2:0]                                         o_m_axil_arprot,
  input  logic                                               i_m_axil_rvalid,
  output logic                                               o_m_axil_rready,
  input  logic [bl_pkg::AXIL_DATA_WIDTH-1:0]                 i_m_axil_rdata,
  input  logic [1:0]                                         i_m_axil_rresp,

  // time
  input  logic [bl_pkg::TIME_WIDTH-1:0]                      i_time,
  input  logic                                               i_frame_pulse,
  output logic                                               o_remote_frame_pulse,
  output logic [bl_pkg::TIME_WIDTH-1:0]                      o_time_offset,

  // phy
  output logic                                               o_phy_tx_valid,
  output logic [bl_pkg::PHY_WIDTH-1:0]                       o_phy_tx_data,
  input  logic                                               i_phy_rx_valid,
  input  logic [bl_pkg::PHY_WIDTH-1:0]                       i_phy_rx_data,
  output logic                                               o_phy_train_req,
  input  logic                                               i_phy_train_done,
  output logic                                               o_phy_lp_req,
  input  logic                                               i_phy_lp_ack,

  // status
  output logic [2:0]                                         o_link_state,
  output logic [15:0]                                        o_err_count,
  output logic [15:0]                                        o_replay_count,
  output logic                                               o_irq
);

  import bl_pkg::*;


  // handshake outputs before the reset gate
  logic [NUM_CHANNELS-1:0] s_axis_tready;
  logic [NUM_CHANNELS-1:0] m_axis_tvalid;
  logic apb_pready;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic m_axil_awvalid;
  logic m_axil_wvalid;
  logic m_axil_bready;
  logic m_axil_arvalid;
  logic m_axil_rready;
  logic phy_tx_valid;
  logic phy_trained_r;
  logic phy_train_req;
  logic phy_lp_req;

  // ingress to segment buffer
  logic [NUM_CHANNELS-1:0] wr_req;
  logic [NUM_CHANNELS-1:0] wr_urgent;
  logic [NUM_CHANNELS-1:0] wr_early;
  logic [NUM_CHANNELS-1:0] wr_commit;
  logic [NUM_CHANNELS-1:0][SEGBUF_BANKS-1:0] wr_bank;
  logic [NUM_CHANNELS-1:0][$clog2(SEGBUF_REGION_WORDS)-1:0] wr_word;
  logic [NUM_CHANNELS-1:0] wr_grant;
  logic [NUM_CHANNELS-1:0][INGRESS_SLOTS-1:0][AXIS_DATA_WIDTH-1:0] slot_data;
  logic [NUM_CHANNELS-1:0] desc_push;
  seg_desc_t [NUM_CHANNELS-1:0] desc_in;
  logic [NUM_CHANNELS-1:0] desc_done;
  logic [NUM_CHANNELS-1:0][1:0] desc_free;
  logic [NUM_CHANNELS-1:0][$clog2(SEGBUF_REGION_WORDS):0] region_head;

  // segment buffer to scheduler
  logic [NUM_CHANNELS-1:0] desc_valid;
  seg_desc_t [NUM_CHANNELS-1:0] desc_head;
  logic [NUM_CHANNELS-1:0][$clog2(SEGBUF_REGION_WORDS)-1:0] desc_word;
  logic [NUM_CHANNELS-1:0] desc_pop;

  // scheduler to transmitter
  logic grant_valid;
  logic grant_ready;
  logic grant_tunnel_ok;
  seg_hdr_t grant_hdr;
  logic [$clog2(SEGBUF_REGION_WORDS)-1:0] grant_word;
  logic grant_discard;
  logic [TUNNEL_SEG_WIDTH-1:0] grant_data;

  // transmitter reads of the segment buffer
  logic rd_push;
  logic [$clog2(MAX_CHANNELS)-1:0] rd_push_channel;
  logic [$clog2(SEGBUF_REGION_WORDS)-1:0] rd_push_word;
  logic [SEG_LEN_WIDTH-1:0] rd_push_len;
  logic rd_push_discard;
  logic [RD_TAG_WIDTH-1:0] rd_push_tag;
  logic rd_push_ready;
  logic rd_idle;
  logic [SEGBUF_BANKS-1:0] rd_valid;
  logic [SEGBUF_BANKS-1:0][63:0] rd_data;
  logic [SEGBUF_BANKS-1:0][RD_TAG_WIDTH-1:0] rd_tag;
  logic [SEGBUF_BANKS-1:0][2:0] rd_word;
  logic [SEGBUF_BANKS-1:0][3:0] rd_bytes;

  // tunnel segments
  logic tun_req_valid;
  logic [SEG_LEN_WIDTH-1:0] tun_req_len;
  logic [TUNNEL_SEG_WIDTH-1:0] tun_req_data;
  logic tun_req_pop;
  logic tun_req_credited;
  logic tun_req_sent;
  logic tun_req_dropped;
  logic tun_req_stale;
  logic tun_rsp_valid;
  logic [SEG_LEN_WIDTH-1:0] tun_rsp_len;
  logic [TUNNEL_SEG_WIDTH-1:0] tun_rsp_data;
  logic tun_rsp_pop;
  logic tun_seg_valid;
  seg_hdr_t tun_seg_hdr;
  logic [TUNNEL_SEG_WIDTH-1:0] tun_seg_data;

  // receiver to rx buffer
  logic piece_valid;
  seg_hdr_t piece_hdr;
  logic piece_first;
  logic piece_last;
  logic [FLIT_PAYLOAD_WIDTH-1:0] piece_data;
  logic [FLIT_PAYLOAD_BYTES-1:0] piece_mask;
  logic [SEG_LEN_WIDTH-1:0] piece_offset;

  // go-back-N state between receiver and transmitter
  logic [WIRE_SEQ_WIDTH-1:0] rx_ack_seq;
  logic rx_nak_pending;
  logic rx_nak_sent;
  logic rx_ack_resend;
  logic peer_ack_valid;
  logic [WIRE_SEQ_WIDTH-1:0] peer_ack;
  logic peer_nak;

  // credits
  credit_vec_t peer_credit;
  credit_vec_t local_credit;
  credit_count_t [CC_TUNNEL_REQ-1:0] rxbuf_credit;
  credit_count_t tunnel_credit_req;
  credit_count_t tunnel_credit_rsp;

  // link control
  link_state_e link_state;
  logic link_active;
  logic tx_enable;
  logic rx_enable;
  logic flush;
  logic resume;
  logic [WIRE_SEQ_WIDTH-1:0] resume_seq;
  logic init_req;
  logic init_fresh;
  logic init_seen;
  logic init_heard;
  logic credit_enable;
  logic init_sent;
  logic rx_init_valid;
  init_msg_t rx_init_msg;
  limits_t local_limits;
  limits_t peer_limits;
  logic replay_limit;
  logic tx_idle;
  logic sched_busy;
  logic ingress_busy;
  logic tunnel_busy;

  // time transfer
  logic time_req;
  time_msg_t time_tx_msg;
  logic time_sent;
  logic [TIME_WIDTH-1:0] time_stamp;
  logic time_rx_valid;
  time_msg_t time_rx_msg;
  logic [TIME_WIDTH-1:0] time_capture;

  // configuration and status; the tunnel and time fields are read inside bl_tunnel
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic retrain_req;
  logic restart_req;
  logic rate_wr;
  logic [$clog2(MAX_CHANNELS)-1:0] rate_wr_channel;
  logic [RATE_WIDTH-1:0] rate_wr_value;
  logic [1:0] rate_wr_strb;
  logic rate_wr_done;
  logic rate_wr_ok;
  logic [RATE_WIDTH-1:0] rate_old;
  logic [RATE_SUM_WIDTH-1:0] rate_sum;
  events_t events;
  logic crc_error;
  logic seq_error;
  logic dup_flit;
  logic proto_error;
  logic seg_drop;
  logic replay_event;
  logic retrain_event;
  logic peer_reset_event;

  // credit vector sent to the peer
  always_comb begin
    local_credit = '0;
    for (int cls = 0; cls < CC_TUNNEL_REQ; cls++) begin
      local_credit[cls] = rxbuf_credit[cls];
    end
    local_credit[CC_TUNNEL_REQ] = tunnel_credit_req;
    local_credit[CC_TUNNEL_RSP] = tunnel_credit_rsp;
  end

  always_comb begin
    events = '0;
    events.crc_error = crc_error;
    events.seq_error = seq_error;
    events.dup_flit = dup_flit;
    events.proto_error = proto_error;
    events.seg_drop = seg_drop;
    events.replay = replay_event;
    events.retrain = retrain_event;
    events.peer_reset = peer_reset_event;
  end

  assign o_link_state = link_state;

  // Beats stop one cycle after the PHY drops training, which masks beat 1 of a
  // flit started just before the fall. No flit starts in the cycle of the fall,
  // because bl_flit_tx takes i_phy_train_done itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phy_trained_r <= 1'b0;
    end else begin
      phy_trained_r <= i_phy_train_done;
    end
  end

  // no port takes or offers a transfer while the instance is in reset, which
  // includes the cycle before the first reset edge, when the flops are not yet reset
  assign o_s_axis_tready = s_axis_tready & {NUM_CHANNELS{i_rst_n}};
  assign o_m_axis_tvalid = m_axis_tvalid & {NUM_CHANNELS{i_rst_n}};
  assign o_apb_pready = apb_pready & i_rst_n;
  assign o_s_axil_awready = s_axil_awready & i_rst_n;
  assign o_s_axil_wready = s_axil_wready & i_rst_n;
  assign o_s_axil_bvalid = s_axil_bvalid & i_rst_n;
  assign o_s_axil_arready = s_axil_arready & i_rst_n;
  assign o_s_axil_rvalid = s_axil_rvalid & i_rst_n;
  assign o_m_axil_awvalid = m_axil_awvalid & i_rst_n;
  assign o_m_axil_wvalid = m_axil_wvalid & i_rst_n;
  assign o_m_axil_bready = m_axil_bready & i_rst_n;
  assign o_m_axil_arvalid = m_axil_arvalid & i_rst_n;
  assign o_m_axil_rready = m_axil_rready & i_rst_n;
  assign o_phy_tx_valid = phy_tx_valid & i_rst_n & phy_trained_r;
  assign o_phy_train_req = phy_train_req & i_rst_n;
  assign o_phy_lp_req = phy_lp_req & i_rst_n;

  bl_ingress #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ingress (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_s_axis_tvalid(i_s_axis_tvalid),
    .o_s_axis_tready(s_axis_tready),
    .i_s_axis_tdata (i_s_axis_tdata),
    .i_s_axis_tkeep (i_s_axis_tkeep),
    .i_s_axis_tlast (i_s_axis_tlast),
    .i_s_axis_tuser (i_s_axis_tuser),
    .i_hold_cycles  (cfg.hold_cycles),
    .o_wr_req       (wr_req),
    .o_wr_urgent    (wr_urgent),
    .o_wr_early     (wr_early),
    .o_wr_commit    (wr_commit),
    .o_wr_bank      (wr_bank),
    .o_wr_word      (wr_word),
    .i_wr_grant     (wr_grant),
    .o_slot_data    (slot_data),
    .o_desc_push    (desc_push),
    .o_desc         (desc_in),
    .o_desc_done    (desc_done),
    .i_desc_free    (desc_free),
    .i_region_head  (region_head),
    .o_busy         (ingress_busy)
  );

  bl_segbuf #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_segbuf (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_wr_req         (wr_req),
    .i_wr_urgent      (wr_urgent),
    .i_wr_early       (wr_early),
    .i_wr_commit      (wr_commit),
    .i_wr_bank        (wr_bank),
    .i_wr_word        (wr_word),
    .o_wr_grant       (wr_grant),
    .i_slot_data      (slot_data),
    .i_desc_push      (desc_push),
    .i_desc           (desc_in),
    .i_desc_done      (desc_done),
    .o_desc_free      (desc_free),
    .o_region_head    (region_head),
    .o_desc_valid     (desc_valid),
    .o_desc_head      (desc_head),
    .o_desc_word      (desc_word),
    .i_desc_pop       (desc_pop),
    .i_rd_push        (rd_push),
    .i_rd_push_channel(rd_push_channel),
    .i_rd_push_word   (rd_push_word),
    .i_rd_push_len    (rd_push_len),
    .i_rd_push_discard(rd_push_discard),
    .i_rd_push_tag    (rd_push_tag),
    .o_rd_push_ready  (rd_push_ready),
    .o_rd_idle        (rd_idle),
    .o_rd_valid       (rd_valid),
    .o_rd_data        (rd_data),
    .o_rd_tag         (rd_tag),
    .o_rd_word        (rd_word),
    .o_rd_bytes       (rd_bytes)
  );

  bl_sched #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .TUNNEL_EN   (TUNNEL_EN)
  ) u_sched (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_desc_valid      (desc_valid),
    .i_desc_head       (desc_head),
    .i_desc_word       (desc_word),
    .o_desc_pop        (desc_pop),
    .i_tun_req_valid   (tun_req_valid),
    .i_tun_req_len     (tun_req_len),
    .i_tun_req_data    (tun_req_data),
    .o_tun_req_pop     (tun_req_pop),
    .i_tun_req_credited(tun_req_credited),
    .i_tun_rsp_valid   (tun_rsp_valid),
    .i_tun_rsp_len     (tun_rsp_len),
    .i_tun_rsp_data    (tun_rsp_data),
    .o_tun_rsp_pop     (tun_rsp_pop),
    .o_grant_valid     (grant_valid),
    .i_grant_ready     (grant_ready),
    .i_grant_tunnel_ok (grant_tunnel_ok),
    .o_grant_hdr       (grant_hdr),
    .o_grant_word      (grant_word),
    .o_grant_discard   (grant_discard),
    .o_grant_data      (grant_data),
    .i_peer_credit     (peer_credit),
    .i_peer_limits     (peer_limits),
    .i_link_active     (link_active),
    .i_flush           (flush),
    .i_rate_wr         (rate_wr),
    .i_rate_wr_channel (rate_wr_channel),
    .i_rate_wr_value   (rate_wr_value),
    .i_rate_wr_strb    (rate_wr_strb),
    .o_rate_wr_done    (rate_wr_done),
    .o_rate_wr_ok      (rate_wr_ok),
    .o_rate_old        (rate_old),
    .o_rate_sum        (rate_sum),
    .o_busy            (sched_busy)
  );

  bl_flit_tx #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .SEQ_WIDTH   (SEQ_WIDTH),
    .TIME_EN     (TIME_EN)
  ) u_flit_tx (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_grant_valid     (grant_valid),
    .o_grant_ready     (grant_ready),
    .o_grant_tunnel_ok (grant_tunnel_ok),
    .i_grant_hdr       (grant_hdr),
    .i_grant_word      (grant_word),
    .i_grant_discard   (grant_discard),
    .i_grant_data      (grant_data),
    .i_tun_req_stale   (tun_req_stale),
    .o_tun_req_sent    (tun_req_sent),
    .o_tun_req_dropped (tun_req_dropped),
    .o_rd_push         (rd_push),
    .o_rd_push_channel (rd_push_channel),
    .o_rd_push_word    (rd_push_word),
    .o_rd_push_len     (rd_push_len),
    .o_rd_push_discard (rd_push_discard),
    .o_rd_push_tag     (rd_push_tag),
    .i_rd_push_ready   (rd_push_ready),
    .i_rd_idle         (rd_idle),
    .i_rd_valid        (rd_valid),
    .i_rd_data         (rd_data),
    .i_rd_tag          (rd_tag),
    .i_rd_word         (rd_word),
    .i_rd_bytes        (rd_bytes),
    .i_rx_ack_seq      (rx_ack_seq),
    .i_rx_nak_pending  (rx_nak_pending),
    .o_rx_nak_sent     (rx_nak_sent),
    .i_rx_ack_resend   (rx_ack_resend),
    .i_peer_ack_valid  (peer_ack_valid),
    .i_peer_ack        (peer_ack),
    .i_peer_nak        (peer_nak),
    .i_local_credit    (local_credit),
    .i_link_state      (link_state),
    .i_tx_enable       (tx_enable),
    .i_phy_trained     (i_phy_train_done),
    .i_init_req        (init_req),
    .i_init_fresh      (init_fresh),
    .i_init_seen       (init_seen),
    .i_init_heard      (init_heard),
    .i_local_limits    (local_limits),
    .o_init_sent       (init_sent),
    .i_flush           (flush),
    .i_resume          (resume),
    .i_resume_seq      (resume_seq),
    .o_replay_limit    (replay_limit),
    .o_replay          (replay_event),
    .o_tx_idle         (tx_idle),
    .i_time            (i_time),
    .i_time_req        (time_req),
    .i_time_msg        (time_tx_msg),
    .o_time_sent       (time_sent),
    .o_time_stamp      (time_stamp),
    .i_replay_timeout  (cfg.replay_timeout),
    .i_replay_limit    (cfg.replay_limit),
    .i_ack_refresh     (cfg.ack_refresh),
    .o_phy_tx_valid    (phy_tx_valid),
    .o_phy_tx_data     (o_phy_tx_data)
  );

  bl_flit_rx #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .SEQ_WIDTH   (SEQ_WIDTH)
  ) u_flit_rx (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_phy_rx_valid  (i_phy_rx_valid),
    .i_phy_rx_data   (i_phy_rx_data),
    .i_rx_enable     (rx_enable),
    .i_flush         (flush),
    .i_credit_enable (credit_enable),
    .o_piece_valid   (piece_valid),
    .o_piece_hdr     (piece_hdr),
    .o_piece_first   (piece_first),
    .o_piece_last    (piece_last),
    .o_piece_data    (piece_data),
    .o_piece_mask    (piece_mask),
    .o_piece_offset  (piece_offset),
    .o_tun_seg_valid (tun_seg_valid),
    .o_tun_seg_hdr   (tun_seg_hdr),
    .o_tun_seg_data  (tun_seg_data),
    .o_ack_seq       (rx_ack_seq),
    .o_nak_pending   (rx_nak_pending),
    .i_nak_sent      (rx_nak_sent),
    .o_ack_resend    (rx_ack_resend),
    .o_peer_ack_valid(peer_ack_valid),
    .o_peer_ack      (peer_ack),
    .o_peer_nak      (peer_nak),
    .o_peer_credit   (peer_credit),
    .o_init_valid    (rx_init_valid),
    .o_init_msg      (rx_init_msg),
    .i_time          (i_time),
    .o_time_valid    (time_rx_valid),
    .o_time_msg      (time_rx_msg),
    .o_time_capture  (time_capture),
    .o_crc_error     (crc_error),
    .o_seq_error     (seq_error),
    .o_dup_flit      (dup_flit),
    .o_proto_error   (proto_error)
  );

  bl_rxbuf #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .RX_SLOTS    (RX_SLOTS)
  ) u_rxbuf (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_piece_valid  (piece_valid),
    .i_piece_hdr    (piece_hdr),
    .i_piece_first  (piece_first),
    .i_piece_last   (piece_last),
    .i_piece_data   (piece_data),
    .i_piece_mask   (piece_mask),
    .i_piece_offset (piece_offset),
    .o_m_axis_tvalid(m_axis_tvalid),
    .i_m_axis_tready(i_m_axis_tready),
    .o_m_axis_tdata (o_m_axis_tdata),
    .o_m_axis_tkeep (o_m_axis_tkeep),
    .o_m_axis_tlast (o_m_axis_tlast),
    .o_m_axis_tuser (o_m_axis_tuser),
    .o_credit       (rxbuf_credit),
    .i_flush        (flush),
    .o_seg_drop     (seg_drop)
  );

  bl_link #(
    .TUNNEL_EN(TUNNEL_EN),
    .TIME_EN  (TIME_EN),
    .LP_EN    (LP_EN)
  ) u_link (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .o_phy_train_req  (phy_train_req),
    .i_phy_train_done (i_phy_train_done),
    .o_phy_lp_req     (phy_lp_req),
    .i_phy_lp_ack     (i_phy_lp_ack),
    .i_retrain_req    (retrain_req),
    .i_restart_req    (restart_req),
    .i_replay_limit   (replay_limit),
    .i_init_valid     (rx_init_valid),
    .i_init_msg       (rx_init_msg),
    .o_init_req       (init_req),
    .o_init_fresh     (init_fresh),
    .o_init_seen      (init_seen),
    .o_init_heard     (init_heard),
    .i_init_sent      (init_sent),
    .o_credit_enable  (credit_enable),
    .i_cfg_reserve    (cfg.reserve),
    .i_cfg_reserve_sum(cfg.reserve_sum),
    .i_cfg_pool_cap   (cfg.pool_cap),
    .o_local_limits   (local_limits),
    .o_peer_limits    (peer_limits),
    .o_state          (link_state),
    .o_active         (link_active),
    .o_tx_enable      (tx_enable),
    .o_rx_enable      (rx_enable),
    .o_flush          (flush),
    .o_resume         (resume),
    .o_resume_seq     (resume_seq),
    .i_lp_enable      (cfg.lp_enable),
    .i_lp_entry_delay (cfg.lp_entry_delay),
    .i_tx_idle        (tx_idle),
    .i_sched_busy     (sched_busy),
    .i_ingress_busy   (ingress_busy),
    .i_tunnel_busy    (tunnel_busy),
    .i_time_req       (time_req),
    .o_retrain        (retrain_event),
    .o_peer_reset     (peer_reset_event)
  );

  bl_tunnel #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .TUNNEL_EN   (TUNNEL_EN),
    .TIME_EN     (TIME_EN),
    .LP_EN       (LP_EN)
  ) u_tunnel (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_apb_psel         (i_apb_psel),
    .i_apb_penable      (i_apb_penable),
    .i_apb_pwrite       (i_apb_pwrite),
    .i_apb_paddr        (i_apb_paddr),
    .i_apb_pwdata       (i_apb_pwdata),
    .i_apb_pstrb        (i_apb_pstrb),
    .i_apb_pprot        (i_apb_pprot),
    .o_apb_pready       (apb_pready),
    .o_apb_prdata       (o_apb_prdata),
    .o_apb_pslverr      (o_apb_pslverr),
    .i_s_axil_awvalid   (i_s_axil_awvalid),
    .o_s_axil_awready   (s_axil_awready),
    .i_s_axil_awaddr    (i_s_axil_awaddr),
    .i_s_axil_awprot    (i_s_axil_awprot),
    .i_s_axil_wvalid    (i_s_axil_wvalid),
    .o_s_axil_wready    (s_axil_wready),
    .i_s_axil_wdata     (i_s_axil_wdata),
    .i_s_axil_wstrb     (i_s_axil_wstrb),
    .o_s_axil_bvalid    (s_axil_bvalid),
    .i_s_axil_bready    (i_s_axil_bready),
    .o_s_axil_bresp     (o_s_axil_bresp),
    .i_s_axil_arvalid   (i_s_axil_arvalid),
    .o_s_axil_arready   (s_axil_arready),
    .i_s_axil_araddr    (i_s_axil_araddr),
    .i_s_axil_arprot    (i_s_axil_arprot),
    .o_s_axil_rvalid    (s_axil_rvalid),
    .i_s_axil_rready    (i_s_axil_rready),
    .o_s_axil_rdata     (o_s_axil_rdata),
    .o_s_axil_rresp     (o_s_axil_rresp),
    .o_m_axil_awvalid   (m_axil_awvalid),
    .i_m_axil_awready   (i_m_axil_awready),
    .o_m_axil_awaddr    (o_m_axil_awaddr),
    .o_m_axil_awprot    (o_m_axil_awprot),
    .o_m_axil_wvalid    (m_axil_wvalid),
    .i_m_axil_wready    (i_m_axil_wready),
    .o_m_axil_wdata     (o_m_axil_wdata),
    .o_m_axil_wstrb     (o_m_axil_wstrb),
    .i_m_axil_bvalid    (i_m_axil_bvalid),
    .o_m_axil_bready    (m_axil_bready),
    .i_m_axil_bresp     (i_m_axil_bresp),
    .o_m_axil_arvalid   (m_axil_arvalid),
    .i_m_axil_arready   (i_m_axil_arready),
    .o_m_axil_araddr    (o_m_axil_araddr),
    .o_m_axil_arprot    (o_m_axil_arprot),
    .i_m_axil_rvalid    (i_m_axil_rvalid),
    .o_m_axil_rready    (m_axil_rready),
    .i_m_axil_rdata     (i_m_axil_rdata),
    .i_m_axil_rresp     (i_m_axil_rresp),
    .o_tun_req_valid    (tun_req_valid),
    .o_tun_req_len      (tun_req_len),
    .o_tun_req_data     (tun_req_data),
    .i_tun_req_pop      (tun_req_pop),
    .o_tun_req_credited (tun_req_credited),
    .i_tun_req_sent     (tun_req_sent),
    .i_tun_req_dropped  (tun_req_dropped),
    .o_tun_req_stale    (tun_req_stale),
    .o_tun_rsp_valid    (tun_rsp_valid),
    .o_tun_rsp_len      (tun_rsp_len),
    .o_tun_rsp_data     (tun_rsp_data),
    .i_tun_rsp_pop      (tun_rsp_pop),
    .i_tun_seg_valid    (tun_seg_valid),
    .i_tun_seg_hdr      (tun_seg_hdr),
    .i_tun_seg_data     (tun_seg_data),
    .o_credit_req       (tunnel_credit_req),
    .o_credit_rsp       (tunnel_credit_rsp),
    .o_busy             (tunnel_busy),
    .i_time             (i_time),
    .i_frame_pulse      (i_frame_pulse),
    .o_remote_frame_pulse(o_remote_frame_pulse),
    .o_time_offset      (o_time_offset),
    .o_time_req         (time_req),
    .o_time_msg         (time_tx_msg),
    .i_time_sent        (time_sent),
    .i_time_stamp       (time_stamp),
    .i_time_valid       (time_rx_valid),
    .i_time_rx_msg      (time_rx_msg),
    .i_time_capture     (time_capture),
    .i_init_valid       (rx_init_valid),
    .o_cfg              (cfg),
    .o_retrain_req      (retrain_req),
    .o_restart_req      (restart_req),
    .o_rate_wr          (rate_wr),
    .o_rate_wr_channel  (rate_wr_channel),
    .o_rate_wr_value    (rate_wr_value),
    .o_rate_wr_strb     (rate_wr_strb),
    .i_rate_wr_done     (rate_wr_done),
    .i_rate_wr_ok       (rate_wr_ok),
    .i_rate_old         (rate_old),
    .i_rate_sum         (rate_sum),
    .i_link_state       (link_state),
    .i_link_active      (link_active),
    .i_peer_limits      (peer_limits),
    .i_flush            (flush),
    .i_events           (events),
    .o_err_count        (o_err_count),
    .o_replay_count     (o_replay_count),
    .o_irq              (o_irq)
  );

endmodule
