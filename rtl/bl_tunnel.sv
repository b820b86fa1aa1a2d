module bl_tunnel #(
    parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
    parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN,
    parameter bit TIME_EN = bl_pkg::TIME_EN,
    parameter bit LP_EN = bl_pkg::LP_EN
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                i_apb_psel,
    input  logic                                i_apb_penable,
    input  logic                                i_apb_pwrite,
    input  logic [  bl_pkg::APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input  logic [  bl_pkg::APB_DATA_WIDTH-1:0] i_apb_pwdata,
    input  logic [bl_pkg::APB_DATA_WIDTH/8-1:0] i_apb_pstrb,
    input  logic [                         2:0] i_apb_pprot,
    output logic                                o_apb_pready,
    output logic [  bl_pkg::APB_DATA_WIDTH-1:0] o_apb_prdata,
    output logic                                o_apb_pslverr,

    input  logic                               i_s_axil_awvalid,
    output logic                               o_s_axil_awready,
    input  logic [bl_pkg::AXIL_ADDR_WIDTH-1:0] i_s_axil_awaddr,
    input  logic [                        2:0] i_s_axil_awprot,
    input  logic                               i_s_axil_wvalid,
    output logic                               o_s_axil_wready,
    input  logic [bl_pkg::AXIL_DATA_WIDTH-1:0] i_s_axil_wdata,
    input  logic [bl_pkg::AXIL_STRB_WIDTH-1:0] i_s_axil_wstrb,
    output logic                               o_s_axil_bvalid,
    input  logic                               i_s_axil_bready,
    output logic [                        1:0] o_s_axil_bresp,
    input  logic                               i_s_axil_arvalid,
    output logic                               o_s_axil_arready,
    input  logic [bl_pkg::AXIL_ADDR_WIDTH-1:0] i_s_axil_araddr,
    input  logic [                        2:0] i_s_axil_arprot,
    output logic                               o_s_axil_rvalid,
    input  logic                               i_s_axil_rready,
    output logic [bl_pkg::AXIL_DATA_WIDTH-1:0] o_s_axil_rdata,
    output logic [                        1:0] o_s_axil_rresp,

    output logic                               o_m_axil_awvalid,
    input  logic                               i_m_axil_awready,
    output logic [bl_pkg::AXIL_ADDR_WIDTH-1:0] o_m_axil_awaddr,
    output logic [                        2:0] o_m_axil_awprot,
    output logic                               o_m_axil_wvalid,
    input  logic                               i_m_axil_wready,
    output logic [bl_pkg::AXIL_DATA_WIDTH-1:0] o_m_axil_wdata,
    output logic [bl_pkg::AXIL_STRB_WIDTH-1:0] o_m_axil_wstrb,
    input  logic                               i_m_axil_bvalid,
    output logic                               o_m_axil_bready,
    input  logic [                        1:0] i_m_axil_bresp,
    output logic                               o_m_axil_arvalid,
    input  logic                               i_m_axil_arready,
    output logic [bl_pkg::AXIL_ADDR_WIDTH-1:0] o_m_axil_araddr,
    output logic [                        2:0] o_m_axil_arprot,
    input  logic                               i_m_axil_rvalid,
    output logic                               o_m_axil_rready,
    input  logic [bl_pkg::AXIL_DATA_WIDTH-1:0] i_m_axil_rdata,
    input  logic [                        1:0] i_m_axil_rresp,

    output logic                                                 o_tun_req_valid,
    output logic                  [   bl_pkg::SEG_LEN_WIDTH-1:0] o_tun_req_len,
    output logic                  [bl_pkg::TUNNEL_SEG_WIDTH-1:0] o_tun_req_data,
    input  logic                                                 i_tun_req_pop,
    output logic                                                 o_tun_req_credited,
    input  logic                                                 i_tun_req_sent,
    input  logic                                                 i_tun_req_dropped,
    output logic                                                 o_tun_req_stale,
    output logic                                                 o_tun_rsp_valid,
    output logic                  [   bl_pkg::SEG_LEN_WIDTH-1:0] o_tun_rsp_len,
    output logic                  [bl_pkg::TUNNEL_SEG_WIDTH-1:0] o_tun_rsp_data,
    input  logic                                                 i_tun_rsp_pop,
    input  logic                                                 i_tun_seg_valid,
    input  bl_pkg::seg_hdr_t                                     i_tun_seg_hdr,
    input  logic                  [bl_pkg::TUNNEL_SEG_WIDTH-1:0] i_tun_seg_data,
    output bl_pkg::credit_count_t                                o_credit_req,
    output bl_pkg::credit_count_t                                o_credit_rsp,
    output logic                                                 o_busy,

    input  logic              [bl_pkg::TIME_WIDTH-1:0] i_time,
    input  logic                                       i_frame_pulse,
    output logic                                       o_remote_frame_pulse,
    output logic              [bl_pkg::TIME_WIDTH-1:0] o_time_offset,
    output logic                                       o_time_req,
    output bl_pkg::time_msg_t                          o_time_msg,
    input  logic                                       i_time_sent,
    input  logic              [bl_pkg::TIME_WIDTH-1:0] i_time_stamp,
    input  logic                                       i_time_valid,
    input  bl_pkg::time_msg_t                          i_time_rx_msg,
    input  logic              [bl_pkg::TIME_WIDTH-1:0] i_time_capture,
    input  logic                                       i_init_valid,

    output bl_pkg::cfg_t o_cfg,
    output logic o_retrain_req,
    output logic o_restart_req,
    output logic o_rate_wr,
    output logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0] o_rate_wr_channel,
    output logic [bl_pkg::RATE_WIDTH-1:0] o_rate_wr_value,
    output logic [1:0] o_rate_wr_strb,
    input logic i_rate_wr_done,
    input logic i_rate_wr_ok,
    input logic [bl_pkg::RATE_WIDTH-1:0] i_rate_old,
    input logic [bl_pkg::RATE_SUM_WIDTH-1:0] i_rate_sum,
    input bl_pkg::link_state_e i_link_state,
    input logic i_link_active,
    input bl_pkg::limits_t i_peer_limits,
    input logic i_flush,
    input bl_pkg::events_t i_events,

    output logic [15:0] o_err_count,
    output logic [15:0] o_replay_count,
    output logic        o_irq
);

  import bl_pkg::*;

  logic tunnel_timeout;
  logic tunnel_stale;
  logic time_dropped;
  logic [31:0] link_delay;

  // register file
  bl_tunnel_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TUNNEL_EN   (TUNNEL_EN),
      .TIME_EN     (TIME_EN),
      .LP_EN       (LP_EN)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_cfg            (o_cfg),
      .o_retrain_req    (o_retrain_req),
      .o_restart_req    (o_restart_req),
      .o_rate_wr        (o_rate_wr),
      .o_rate_wr_channel(o_rate_wr_channel),
      .o_rate_wr_value  (o_rate_wr_value),
      .o_rate_wr_strb   (o_rate_wr_strb),
      .i_rate_wr_done   (i_rate_wr_done),
      .i_rate_wr_ok     (i_rate_wr_ok),
      .i_rate_old       (i_rate_old),
      .i_rate_sum       (i_rate_sum),
      .i_link_state     (i_link_state),
      .i_peer_limits    (i_peer_limits),
      .i_events         (i_events),
      .i_tunnel_timeout (tunnel_timeout),
      .i_tunnel_stale   (tunnel_stale),
      .i_time_dropped   (time_dropped),
      .i_time_offset    (o_time_offset),
      .i_link_delay     (link_delay),
      .o_err_count      (o_err_count),
      .o_replay_count   (o_replay_count),
      .o_irq            (o_irq)
  );

  if (TUNNEL_EN) begin : g_tunnel
    logic peer_up_r;
    logic refuse;
    logic req_in;
    logic rsp_in;
    logic sub_busy;
    logic mgr_busy;

    // peer options are known once the link has been active
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        peer_up_r <= 1'b0;
      end else if (i_link_active) begin
        peer_up_r <= 1'b1;
      end
    end

    assign refuse = peer_up_r && !i_peer_limits.tunnel_en;
    assign req_in = i_tun_seg_valid && i_tun_seg_hdr.channel == CH_TUNNEL_REQ;
    assign rsp_in = i_tun_seg_valid && i_tun_seg_hdr.channel == CH_TUNNEL_RSP;

    bl_tunnel_axil_sub u_sub (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_s_axil_awvalid(i_s_axil_awvalid),
        .o_s_axil_awready(o_s_axil_awready),
        .i_s_axil_awaddr (i_s_axil_awaddr),
        .i_s_axil_awprot (i_s_axil_awprot),
        .i_s_axil_wvalid (i_s_axil_wvalid),
        .o_s_axil_wready (o_s_axil_wready),
        .i_s_axil_wdata  (i_s_axil_wdata),
        .i_s_axil_wstrb  (i_s_axil_wstrb),
        .o_s_axil_bvalid (o_s_axil_bvalid),
        .i_s_axil_bready (i_s_axil_bready),
        .o_s_axil_bresp  (o_s_axil_bresp),
        .i_s_axil_arvalid(i_s_axil_arvalid),
        .o_s_axil_arready(o_s_axil_arready),
        .i_s_axil_araddr (i_s_axil_araddr),
        .i_s_axil_arprot (i_s_axil_arprot),
        .o_s_axil_rvalid (o_s_axil_rvalid),
        .i_s_axil_rready (i_s_axil_rready),
        .o_s_axil_rdata  (o_s_axil_rdata),
        .o_s_axil_rresp  (o_s_axil_rresp),
        .i_timeout       (o_cfg.tunnel_timeout),
        .i_refuse        (refuse),
        .i_flush         (i_flush),
        .o_req_valid     (o_tun_req_valid),
        .o_req_len       (o_tun_req_len),
        .o_req_data      (o_tun_req_data),
        .i_req_pop       (i_tun_req_pop),
        .o_req_credited  (o_tun_req_credited),
        .i_req_sent      (i_tun_req_sent),
        .i_req_dropped   (i_tun_req_dropped),
        .o_req_stale     (o_tun_req_stale),
        .i_rsp_valid     (rsp_in),
        .i_rsp_data      (i_tun_seg_data),
        .o_credit_rsp    (o_credit_rsp),
        .o_timeout       (tunnel_timeout),
        .o_stale         (tunnel_stale),
        .o_busy          (sub_busy)
    );

    bl_tunnel_axil_mgr u_mgr (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .o_m_axil_awvalid(o_m_axil_awvalid),
        .i_m_axil_awready(i_m_axil_awready),
        .o_m_axil_awaddr (o_m_axil_awaddr),
        .o_m_axil_awprot (o_m_axil_awprot),
        .o_m_axil_wvalid (o_m_axil_wvalid),
        .i_m_axil_wready (i_m_axil_wready),
        .o_m_axil_wdata  (o_m_axil_wdata),
        .o_m_axil_wstrb  (o_m_axil_wstrb),
        .i_m_axil_bvalid (i_m_axil_bvalid),
        .o_m_axil_bready (o_m_axil_bready),
        .i_m_axil_bresp  (i_m_axil_bresp),
        .o_m_axil_arvalid(o_m_axil_arvalid),
        .i_m_axil_arready(i_m_axil_arready),
        .o_m_axil_araddr (o_m_axil_araddr),
        .o_m_axil_arprot (o_m_axil_arprot),
        .i_m_axil_rvalid (i_m_axil_rvalid),
        .o_m_axil_rready (o_m_axil_rready),
        .i_m_axil_rdata  (i_m_axil_rdata),
        .i_m_axil_rresp  (i_m_axil_rresp),
        .i_flush         (i_flush),
        .i_req_valid     (req_in),
        .i_req_data      (i_tun_seg_data),
        .o_rsp_valid     (o_tun_rsp_valid),
        .o_rsp_len       (o_tun_rsp_len),
        .o_rsp_data      (o_tun_rsp_data),
        .i_rsp_pop       (i_tun_rsp_pop),
        .o_credit_req    (o_credit_req),
        .o_busy          (mgr_busy)
    );

    assign o_busy = sub_busy || mgr_busy;

    logic unused_hdr;
    assign unused_hdr = ^{i_tun_seg_hdr.reserved, i_tun_seg_hdr.pool, i_tun_seg_hdr.tuser,
                          i_tun_seg_hdr.eop, i_tun_seg_hdr.sop, i_tun_seg_hdr.length};
  end else begin : g_no_tunnel
    localparam logic [1:0] RESP_SLVERR = 2'b10;

    // every access ends with SLVERR, and a write holds both halves until B is taken
    logic aw_held_r;
    logic w_held_r;
    logic write_done;
    logic rvalid_r;

    assign write_done = aw_held_r && w_held_r;
    assign o_s_axil_awready = i_rst_n && !aw_held_r;
    assign o_s_axil_wready  = i_rst_n && !w_held_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        rvalid_r  <= 1'b0;
      end else begin
        if (write_done) begin
          aw_held_r <= !i_s_axil_bready;
          w_held_r  <= !i_s_axil_bready;
        end else begin
          aw_held_r <= aw_held_r || i_s_axil_awvalid;
          w_held_r  <= w_held_r || i_s_axil_wvalid;
        end

        if (rvalid_r) begin
          rvalid_r <= !i_s_axil_rready;
        end else begin
          rvalid_r <= i_s_axil_arvalid;
        end
      end
    end

    assign o_s_axil_bvalid = write_done && i_rst_n;
    assign o_s_axil_bresp = RESP_SLVERR;
    assign o_s_axil_arready = i_rst_n && !rvalid_r;
    assign o_s_axil_rvalid = rvalid_r && i_rst_n;
    assign o_s_axil_rdata = '0;
    assign o_s_axil_rresp = RESP_SLVERR;

    // manager port idle
    assign o_m_axil_awvalid = 1'b0;
    assign o_m_axil_awaddr = '0;
    assign o_m_axil_awprot = '0;
    assign o_m_axil_wvalid = 1'b0;
    assign o_m_axil_wdata = '0;
    assign o_m_axil_wstrb = '0;
    assign o_m_axil_bready = 1'b0;
    assign o_m_axil_arvalid = 1'b0;
    assign o_m_axil_araddr = '0;
    assign o_m_axil_arprot = '0;
    assign o_m_axil_rready = 1'b0;

    assign o_tun_req_valid = 1'b0;
    assign o_tun_req_len = '0;
    assign o_tun_req_data = '0;
    assign o_tun_req_credited = 1'b0;
    assign o_tun_req_stale = 1'b0;
    assign o_tun_rsp_valid = 1'b0;
    assign o_tun_rsp_len = '0;
    assign o_tun_rsp_data = '0;
    assign o_credit_req = '0;
    assign o_credit_rsp = '0;
    assign o_busy = 1'b0;
    assign tunnel_timeout = 1'b0;
    assign tunnel_stale = 1'b0;

    logic unused_tunnel;
    assign unused_tunnel = ^{i_s_axil_awaddr, i_s_axil_awprot, i_s_axil_wdata, i_s_axil_wstrb,
                             i_s_axil_araddr, i_s_axil_arprot, i_m_axil_awready, i_m_axil_wready,
                             i_m_axil_bvalid, i_m_axil_bresp, i_m_axil_arready, i_m_axil_rvalid,
                             i_m_axil_rdata, i_m_axil_rresp, i_tun_req_pop, i_tun_req_sent,
                             i_tun_req_dropped, i_tun_rsp_pop,
                             i_tun_seg_valid, i_tun_seg_hdr, i_tun_seg_data, i_link_active,
                             i_flush};

  end

  // time transfer
  if (TIME_EN) begin : g_time
    bl_tunnel_time u_time (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_time              (i_time),
        .i_frame_pulse       (i_frame_pulse),
        .i_link_active       (i_link_active),
        .i_frame_period      (o_cfg.frame_period),
        .i_pulse_offset      (o_cfg.pulse_offset),
        .i_asym_correction   (o_cfg.asym_correction),
        .o_time_req          (o_time_req),
        .o_time_msg          (o_time_msg),
        .i_time_sent         (i_time_sent),
        .i_time_valid        (i_time_valid),
        .i_time_rx_msg       (i_time_rx_msg),
        .i_time_capture      (i_time_capture),
        .i_init_valid        (i_init_valid),
        .o_remote_frame_pulse(o_remote_frame_pulse),
        .o_time_offset       (o_time_offset),
        .o_link_delay        (link_delay),
        .o_time_dropped      (time_dropped)
    );

    // bl_flit_tx stamps the flit itself
    logic unused_stamp;
    assign unused_stamp = ^i_time_stamp;
  end else begin : g_no_time
    assign o_remote_frame_pulse = 1'b0;
    assign o_time_offset = '0;
    assign o_time_req = 1'b0;
    assign o_time_msg = '0;
    assign link_delay = '0;
    assign time_dropped = 1'b0;

    logic unused_time;
    assign unused_time = ^{i_time, i_frame_pulse, i_time_sent, i_time_stamp, i_time_valid,
                           i_time_rx_msg, i_time_capture, i_init_valid};
  end

  logic unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

`ifndef SYNTHESIS
  if (!TUNNEL_EN) begin : g_check_no_tunnel
    a_bvalid_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
        o_s_axil_bresp
    ))
    else $error("bl_tunnel: BVALID dropped before BREADY");

    a_rvalid_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_rvalid && !i_s_axil_rready
      |=> o_s_axil_rvalid && $stable(
        o_s_axil_rresp
    ) && $stable(
        o_s_axil_rdata
    ))
    else $error("bl_tunnel: RVALID dropped before RREADY");

    a_one_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_bvalid |-> !o_s_axil_awready && !o_s_axil_wready)
    else $error("bl_tunnel: write accepted while a response is pending");

    a_one_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_axil_rvalid |-> !o_s_axil_arready)
    else $error("bl_tunnel: read accepted while a response is pending");

    a_manager_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_m_axil_awvalid && !o_m_axil_wvalid && !o_m_axil_arvalid && !o_tun_req_valid
      && !o_tun_rsp_valid)
    else $error("bl_tunnel: tunnel active in a build without it");
  end
`endif

endmodule
