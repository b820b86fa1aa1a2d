module tb_top #(
  parameter bit TUNNEL_EN = 1'b1,
  parameter bit TIME_EN = 1'b1,
  parameter bit LP_EN = 1'b1,
  parameter bit TUNNEL_EN_A = TUNNEL_EN,
  parameter bit TUNNEL_EN_B = TUNNEL_EN
);

  import bl_tb_pkg::*;

  localparam int N = NUM_PORTS;
  localparam int DIE_A = 0;
  localparam int DIE_B = 1;
  localparam logic [2:0] STATE_ACTIVE = 3'd3;
  localparam logic [2:0] STATE_LP = 3'd5;

  // register addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_LINK_CTRL = 12'h008;
  localparam logic [11:0] REG_LINK_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_RATE_SUM = 12'h018;
  localparam logic [11:0] REG_HOLD_CYCLES = 12'h020;
  localparam logic [11:0] REG_RATE = 12'h080;
  localparam logic [11:0] REG_RESERVE = 12'h0C0;
  localparam logic [11:0] REG_REPLAY_TIMEOUT = 12'h024;
  localparam logic [11:0] REG_REPLAY_LIMIT = 12'h028;
  localparam logic [11:0] REG_LP_CTRL = 12'h034;
  localparam logic [11:0] REG_TUNNEL_TIMEOUT = 12'h038;
  localparam logic [11:0] REG_CNT_CRC_ERROR = 12'h100;
  localparam logic [11:0] REG_CNT_PROTO_ERROR = 12'h10C;
  localparam logic [11:0] REG_CNT_SEG_DROP = 12'h110;
  localparam logic [11:0] REG_CNT_REPLAY = 12'h114;
  localparam logic [11:0] REG_CNT_RETRAIN = 12'h118;
  localparam logic [11:0] REG_CNT_PEER_RESET = 12'h11C;
  localparam logic [11:0] REG_CNT_TUNNEL_TIMEOUT = 12'h120;
  localparam logic [11:0] REG_CNT_TUNNEL_STALE = 12'h124;
  localparam logic [11:0] REG_CNT_LAST = 12'h128;
  localparam logic [31:0] ID_VALUE = 32'h424C_4432;

  logic clk = 1'b0;
  int clock_hold;

  // a test can stretch one low phase by clock_hold time steps to step inputs within a cycle
  always begin
    #1 clk = 1'b1;
    #1 clk = 1'b0;
    while (clock_hold > 0) begin
      #1;
      clock_hold--;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  logic [1:0] rst_n = 2'b00;

  // stream ports per die
  logic [N-1:0] s_tvalid [2];
  logic [N-1:0] s_tready [2];
  logic [N-1:0][63:0] s_tdata [2];
  logic [N-1:0][7:0] s_tkeep [2];
  logic [N-1:0] s_tlast [2];
  logic [N-1:0][3:0] s_tuser [2];
  logic [N-1:0] m_tvalid [2];
  logic [N-1:0] m_tready [2];
  logic [N-1:0][63:0] m_tdata [2];
  logic [N-1:0][7:0] m_tkeep [2];
  logic [N-1:0] m_tlast [2];
  logic [N-1:0][3:0] m_tuser [2];

  // apb
  logic psel [2];
  logic penable [2];
  logic pwrite [2];
  logic [11:0] paddr [2];
  logic [31:0] pwdata [2];
  logic [3:0] pstrb [2];
  logic [2:0] pprot [2];
  logic pready [2];
  logic [31:0] prdata [2];
  logic pslverr [2];

  // axi4-lite, subordinate side of each die
  logic s_awvalid [2], s_awready [2], s_wvalid [2], s_wready [2], s_bvalid [2], s_bready [2];
  logic s_arvalid [2], s_arready [2], s_rvalid [2], s_rready [2];
  logic [31:0] s_awaddr [2], s_wdata [2], s_araddr [2], s_rdata [2];
  logic [2:0] s_awprot [2], s_arprot [2];
  logic [3:0] s_wstrb [2];
  logic [1:0] s_bresp [2], s_rresp [2];

  // axi4-lite, manager side of each die
  logic m_awvalid [2], m_awready [2], m_wvalid [2], m_wready [2], m_bvalid [2], m_bready [2];
  logic m_arvalid [2], m_arready [2], m_rvalid [2], m_rready [2];
  logic [31:0] m_awaddr [2], m_wdata [2], m_araddr [2], m_rdata [2];
  logic [2:0] m_awprot [2], m_arprot [2];
  logic [3:0] m_wstrb [2];
  logic [1:0] m_bresp [2], m_rresp [2];

  // time, phy and status
  logic [63:0] local_time [2];
  logic [1:0] frame_pulse = 2'b00;
  logic remote_frame_pulse [2];
  logic [63:0] time_offset [2];
  logic [1:0] tx_valid;
  logic [255:0] tx_data [2];
  logic [1:0] rx_valid;
  logic [255:0] rx_data [2];
  logic [1:0] train_req;
  logic [1:0] train_done;
  logic [1:0] lp_req;
  logic [1:0] lp_ack;
  logic [2:0] link_state [2];
  logic [15:0] err_count [2];
  logic [15:0] replay_count [2];
  logic irq [2];

  // apb accesses run in one process per die and are checked there
  typedef struct {
    bit write;
    logic [11:0] address;
    logic [31:0] data;
    bit expect_error;
    bit check;
  } apb_op_t;

  apb_op_t apb_queue [2][$];
  int apb_posted [2];
  int apb_done [2];
  logic [31:0] apb_last [2];

  initial begin
    local_time[DIE_A] = 64'h0000_0100_0000_0000;
    local_time[DIE_B] = 64'h0000_0000_1234_5678;
  end

  always @(posedge clk) begin
    local_time[DIE_A] <= local_time[DIE_A] + 64'd1;
    local_time[DIE_B] <= local_time[DIE_B] + 64'd1;
  end

  for (genvar d = 0; d < 2; d++) begin : g_die
    begin : g_rtl
      bl_d2d #(
        .TUNNEL_EN(d == 0 ? TUNNEL_EN_A : TUNNEL_EN_B),
        .TIME_EN(TIME_EN),
        .LP_EN(LP_EN)
      ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n[d]),
        .i_s_axis_tvalid(s_tvalid[d]),
        .o_s_axis_tready(s_tready[d]),
        .i_s_axis_tdata(s_tdata[d]),
        .i_s_axis_tkeep(s_tkeep[d]),
        .i_s_axis_tlast(s_tlast[d]),
        .i_s_axis_tuser(s_tuser[d]),
        .o_m_axis_tvalid(m_tvalid[d]),
        .i_m_axis_tready(m_tready[d]),
        .o_m_axis_tdata(m_tdata[d]),
        .o_m_axis_tkeep(m_tkeep[d]),
        .o_m_axis_tlast(m_tlast[d]),
        .o_m_axis_tuser(m_tuser[d]),
        .i_apb_psel(psel[d]),
        .i_apb_penable(penable[d]),
        .i_apb_pwrite(pwrite[d]),
        .i_apb_paddr(paddr[d]),
        .i_apb_pwdata(pwdata[d]),
        .i_apb_pstrb(pstrb[d]),
        .i_apb_pprot(pprot[d]),
        .o_apb_pready(pready[d]),
        .o_apb_prdata(prdata[d]),
        .o_apb_pslverr(pslverr[d]),
        .i_s_axil_awvalid(s_awvalid[d]),
        .o_s_axil_awready(s_awready[d]),
        .i_s_axil_awaddr(s_awaddr[d]),
        .i_s_axil_awprot(s_awprot[d]),
        .i_s_axil_wvalid(s_wvalid[d]),
        .o_s_axil_wready(s_wready[d]),
        .i_s_axil_wdata(s_wdata[d]),
        .i_s_axil_wstrb(s_wstrb[d]),
        .o_s_axil_bvalid(s_bvalid[d]),
        .i_s_axil_bready(s_bready[d]),
        .o_s_axil_bresp(s_bresp[d]),
        .i_s_axil_arvalid(s_arvalid[d]),
        .o_s_axil_arready(s_arready[d]),
        .i_s_axil_araddr(s_araddr[d]),
        .i_s_axil_arprot(s_arprot[d]),
        .o_s_axil_rvalid(s_rvalid[d]),
        .i_s_axil_rready(s_rready[d]),
        .o_s_axil_rdata(s_rdata[d]),
        .o_s_axil_rresp(s_rresp[d]),
        .o_m_axil_awvalid(m_awvalid[d]),
        .i_m_axil_awready(m_awready[d]),
        .o_m_axil_awaddr(m_awaddr[d]),
        .o_m_axil_awprot(m_awprot[d]),
        .o_m_axil_wvalid(m_wvalid[d]),
        .i_m_axil_wready(m_wready[d]),
        .o_m_axil_wdata(m_wdata[d]),
        .o_m_axil_wstrb(m_wstrb[d]),
        .i_m_axil_bvalid(m_bvalid[d]),
        .o_m_axil_bready(m_bready[d]),
        .i_m_axil_bresp(m_bresp[d]),
        .o_m_axil_arvalid(m_arvalid[d]),
        .i_m_axil_arready(m_arready[d]),
        .o_m_axil_araddr(m_araddr[d]),
        .o_m_axil_arprot(m_arprot[d]),
        .i_m_axil_rvalid(m_rvalid[d]),
        .o_m_axil_rready(m_rready[d]),
        .i_m_axil_rdata(m_rdata[d]),
        .i_m_axil_rresp(m_rresp[d]),
        .i_time(local_time[d]),
        .i_frame_pulse(frame_pulse[d]),
        .o_remote_frame_pulse(remote_frame_pulse[d]),
        .o_time_offset(time_offset[d]),
        .o_phy_tx_valid(tx_valid[d]),
        .o_phy_tx_data(tx_data[d]),
        .i_phy_rx_valid(rx_valid[d]),
        .i_phy_rx_data(rx_data[d]),
        .o_phy_train_req(train_req[d]),
        .i_phy_train_done(train_done[d]),
        .o_phy_lp_req(lp_req[d]),
        .i_phy_lp_ack(lp_ack[d]),
        .o_link_state(link_state[d]),
        .o_err_count(err_count[d]),
        .o_replay_count(replay_count[d]),
        .o_irq(irq[d])
      );
    end

    for (genvar c = 0; c < N; c++) begin : g_port
      bl_axis_source u_source (
        .i_die(d),
        .i_channel(c),
        .i_clk(clk),
        .i_rst_n(rst_n[d]),
        .o_tvalid(s_tvalid[d][c]),
        .i_tready(s_tready[d][c]),
        .o_tdata(s_tdata[d][c]),
        .o_tkeep(s_tkeep[d][c]),
        .o_tlast(s_tlast[d][c]),
        .o_tuser(s_tuser[d][c])
      );

      bl_axis_sink u_sink (
        .i_die(d),
        .i_channel(c),
        .i_clk(clk),
        .i_rst_n(rst_n[d]),
        .i_tvalid(m_tvalid[d][c]),
        .o_tready(m_tready[d][c]),
        .i_tdata(m_tdata[d][c]),
        .i_tkeep(m_tkeep[d][c]),
        .i_tlast(m_tlast[d][c]),
        .i_tuser(m_tuser[d][c])
      );
    end

    bl_apb_master u_apb (
      .i_clk(clk),
      .o_psel(psel[d]),
      .o_penable(penable[d]),
      .o_pwrite(pwrite[d]),
      .o_paddr(paddr[d]),
      .o_pwdata(pwdata[d]),
      .o_pstrb(pstrb[d]),
      .o_pprot(pprot[d]),
      .i_pready(pready[d]),
      .i_prdata(prdata[d]),
      .i_pslverr(pslverr[d])
    );

    initial begin
      logic [31:0] rdata;
      bit slverr;
      bit timed_out;
      forever begin
        apb_op_t op;
        wait (apb_queue[d].size() > 0);
        op = apb_queue[d].pop_front();
        u_apb.access(op.write, op.address, op.data, rdata, slverr, timed_out);
        apb_result(d, op, rdata, slverr, timed_out);
        apb_done[d]++;
      end
    end

    bl_axil_manager u_axil_manager (
      .i_die(d),
      .i_clk(clk),
      .i_rst_n(rst_n[d]),
      .o_awvalid(s_awvalid[d]),
      .i_awready(s_awready[d]),
      .o_awaddr(s_awaddr[d]),
      .o_awprot(s_awprot[d]),
      .o_wvalid(s_wvalid[d]),
      .i_wready(s_wready[d]),
      .o_wdata(s_wdata[d]),
      .o_wstrb(s_wstrb[d]),
      .i_bvalid(s_bvalid[d]),
      .o_bready(s_bready[d]),
      .i_bresp(s_bresp[d]),
      .o_arvalid(s_arvalid[d]),
      .i_arready(s_arready[d]),
      .o_araddr(s_araddr[d]),
      .o_arprot(s_arprot[d]),
      .i_rvalid(s_rvalid[d]),
      .o_rready(s_rready[d]),
      .i_rdata(s_rdata[d]),
      .i_rresp(s_rresp[d])
    );

    bl_axil_subordinate u_axil_subordinate (
      .i_die(d),
      .i_clk(clk),
      .i_rst_n(rst_n[d]),
      .i_awvalid(m_awvalid[d]),
      .o_awready(m_awready[d]),
      .i_awaddr(m_awaddr[d]),
      .i_awprot(m_awprot[d]),
      .i_wvalid(m_wvalid[d]),
      .o_wready(m_wready[d]),
      .i_wdata(m_wdata[d]),
      .i_wstrb(m_wstrb[d]),
      .o_bvalid(m_bvalid[d]),
      .i_bready(m_bready[d]),
      .o_bresp(m_bresp[d]),
      .i_arvalid(m_arvalid[d]),
      .o_arready(m_arready[d]),
      .i_araddr(m_araddr[d]),
      .i_arprot(m_arprot[d]),
      .o_rvalid(m_rvalid[d]),
      .i_rready(m_rready[d]),
      .o_rdata(m_rdata[d]),
      .o_rresp(m_rresp[d])
    );

    // nothing is accepted or offered while the die is in reset
    a_reset_quiet :
    assert property (@(posedge clk)
      !rst_n[d] |-> (s_tready[d] == '0 && m_tvalid[d] == '0 && !pready[d] && !s_awready[d] &&
                     !s_wready[d] && !s_bvalid[d] && !s_arready[d] && !s_rvalid[d] &&
                     !m_awvalid[d] && !m_wvalid[d] && !m_bready[d] && !m_arvalid[d] &&
                     !m_rready[d] && !tx_valid[d] && !train_req[d] && !lp_req[d]))
    else error($sformatf({"die %s: output high during reset: s_axis_tready 0x%04h m_axis_tvalid 0x%04h pready %b ",
                          "s_axil aw/w/b/ar/r %b%b%b%b%b m_axil aw/w/b/ar/r %b%b%b%b%b tx_valid %b train_req %b lp_req %b"},
                         d == 0 ? "A" : "B", $sampled(s_tready[d]), $sampled(m_tvalid[d]), $sampled(pready[d]),
                         $sampled(s_awready[d]), $sampled(s_wready[d]), $sampled(s_bvalid[d]),
                         $sampled(s_arready[d]), $sampled(s_rvalid[d]), $sampled(m_awvalid[d]),
                         $sampled(m_wvalid[d]), $sampled(m_bready[d]), $sampled(m_arvalid[d]),
                         $sampled(m_rready[d]), $sampled(tx_valid[d]), $sampled(train_req[d]),
                         $sampled(lp_req[d])));

    a_low_power_quiet :
    assert property (@(posedge clk) disable iff (!rst_n[d]) lp_ack[d] |-> !tx_valid[d])
    else error($sformatf("die %s: PHY beat sent while lp_ack is high", d == 0 ? "A" : "B"));

    // the PHY model acknowledges low power only with both lines empty
    a_low_power_no_delivery :
    assert property (@(posedge clk) disable iff (!rst_n[d]) lp_ack[d] |-> !rx_valid[d])
    else error($sformatf("die %s: PHY beat delivered while lp_ack is high", d == 0 ? "A" : "B"));

    a_apb_response_known :
    assert property (@(posedge clk) disable iff (!rst_n[d]) psel[d] && penable[d] |-> !$isunknown(pready[d]))
    else error($sformatf("die %s: PREADY unknown in an access phase", d == 0 ? "A" : "B"));
  end

  bl_phy_model u_phy (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_tx_valid(tx_valid),
    .i_tx_data(tx_data),
    .o_rx_valid(rx_valid),
    .o_rx_data(rx_data),
    .i_train_req(train_req),
    .o_train_done(train_done),
    .i_lp_req(lp_req),
    .o_lp_ack(lp_ack)
  );

  bl_tb_cover u_cover (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_psel(psel),
    .i_penable(penable),
    .i_pwrite(pwrite),
    .i_paddr(paddr),
    .i_pready(pready),
    .i_prdata(prdata),
    .i_pslverr(pslverr),
    .i_link_state(link_state)
  );

  // wire monitors on both transmit sides
  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (monitor[d] != null) monitor[d].sample(!rst_n[d], train_done[d], tx_valid[d] === 1'b1, tx_data[d]);
      flit_sent(d);
    end
  end

  // flit corruption, chosen from what the wire monitor decoded on the transmit side
  typedef struct {
    int direction;
    int kind;
    int seq;
    bit nak;
    int eop_channel;
    int pieces;
    bit originals;
    int skip;
    int count;
  } corrupt_rule_t;

  localparam logic [255:0] CRC_FLIP = 256'(1) << 224;

  corrupt_rule_t corrupt_rules [$];
  longint corrupt_pending [2][$];
  int corrupted [2];
  int random_one_in [2];
  int random_flips [2];
  bl_random error_rng;

  // wire timing of DATA and TIME flits and of frame pulses, for the time sweep
  localparam int PULSE_SPACING = 331;
  bit record_flits;
  longint data_flit_cycles [2][$];
  longint time_flit_cycles [2][$];
  longint pulse_cycles [$];

  // the first of two consecutive three-piece DATA flits, chosen once the second is on the wire
  bit debt_armed [2];
  bit debt_previous_valid [2];
  logic [5:0] debt_previous_seq [2];
  longint debt_previous_beat [2];

  // ack delay of one die's DATA flits, seen at the other transmitter
  longint seen_reset_cycle = -1;

  bit track_acks;
  int track_from;
  logic [5:0] ack_wait_seq [$];
  longint ack_wait_cycle [$];
  longint ack_delay_max;

  function automatic void corrupt(int direction, int kind, int count, int skip = 0, int seq = -1,
                                  bit nak = 1'b0, int eop_channel = -1, int pieces = 0,
                                  bit originals = 1'b1);
    corrupt_rules.push_back('{direction: direction, kind: kind, seq: seq, nak: nak,
                              eop_channel: eop_channel, pieces: pieces, originals: originals,
                              skip: skip, count: count});
  endfunction

  function automatic void match_rules(int d);
    bl_flit_monitor flit = monitor[d];
    foreach (corrupt_rules[i]) begin
      if (corrupt_rules[i].direction != d || corrupt_rules[i].count == 0) continue;
      if (corrupt_rules[i].kind != 0 && corrupt_rules[i].kind != int'(flit.flit_kind)) continue;
      if (corrupt_rules[i].seq >= 0 && corrupt_rules[i].seq != int'(flit.flit_seq)) continue;
      if (corrupt_rules[i].nak && !flit.flit_nak) continue;
      if (corrupt_rules[i].eop_channel >= 0 && !flit.flit_eop[corrupt_rules[i].eop_channel]) continue;
      if (corrupt_rules[i].pieces != 0 && corrupt_rules[i].pieces != flit.flit_pieces) continue;
      if (corrupt_rules[i].originals && flit.flit_replay) continue;
      if (corrupt_rules[i].skip > 0) begin
        corrupt_rules[i].skip--;
        return;
      end
      corrupt_rules[i].count--;
      corrupt_pending[d].push_back(flit.flit_beat);
      return;
    end
  endfunction

  function automatic void debt_corrupt(int d);
    bl_flit_monitor flit = monitor[d];
    bit three = !flit.flit_replay && flit.flit_pieces == 3;
    if (three && debt_previous_valid[d] && debt_previous_seq[d] + 6'd1 == flit.flit_seq) begin
      corrupt_pending[d].push_back(debt_previous_beat[d]);
      debt_armed[d] = 1'b0;
      debt_previous_valid[d] = 1'b0;
      return;
    end
    debt_previous_valid[d] = three;
    debt_previous_seq[d] = flit.flit_seq;
    debt_previous_beat[d] = flit.flit_beat;
  endfunction

  // segment header rewrite with the CRC redone
  bit malformed_armed [2];
  int malformed_channel;
  logic [23:0] malformed_set;
  logic [23:0] malformed_keep;
  int malformed_class;
  longint malformed_beat [2][$];
  logic [255:0] malformed_mask [2][$];

  function automatic void malformed_rewrite(int d);
    logic [255:0] first = monitor[d].beat0;
    logic [255:0] second = tx_data[d];
    logic [255:0] changed = first;
    logic [23:0] header = first[55:32];
    logic [31:0] crc;

    if (monitor[d].flit_pieces != 1 || int'(header[4:0]) != malformed_channel || !header[11] || !header[12]) return;
    changed[55:32] = (header & malformed_keep) | malformed_set;
    crc = crc32({second[223:0], changed}, 60);
    malformed_beat[d].push_back(monitor[d].flit_beat - 1);
    malformed_mask[d].push_back(first ^ changed);
    malformed_beat[d].push_back(monitor[d].flit_beat);
    malformed_mask[d].push_back(256'(crc ^ second[255:224]) << 224);
    malformed_class = header[17] ? NUM_PORTS + malformed_channel : malformed_channel;
    malformed_armed[d] = 1'b0;
  endfunction

  always @(negedge clk) begin
    for (int d = 0; d < 2; d++) begin
      while (malformed_beat[d].size() > 0) begin
        if (!u_phy.corrupt_beat(d, malformed_beat[d].pop_front(), malformed_mask[d].pop_front()))
          error("a rewritten beat had already left the PHY line");
      end
    end
  end

  function automatic void clear_rules();
    corrupt_rules.delete();
  endfunction

  function automatic bit seq_covered(logic [5:0] seq, logic [5:0] ack);
    return 6'(ack - seq) < 6'd32;
  endfunction

  function automatic void flit_sent(int d);
    if (monitor[d] == null || !monitor[d].flit_seen) return;
    match_rules(d);
    if (record_flits && monitor[d].flit_kind == 3'd1) data_flit_cycles[d].push_back(cycle);
    if (record_flits && monitor[d].flit_kind == 3'd3) time_flit_cycles[d].push_back(cycle);
    if (debt_armed[d] && monitor[d].flit_kind == 3'd1) debt_corrupt(d);
    if (malformed_armed[d] && monitor[d].flit_kind == 3'd1 && !monitor[d].flit_replay) malformed_rewrite(d);
    if (track_acks && d == track_from && monitor[d].flit_kind == 3'd1 && !monitor[d].flit_replay) begin
      ack_wait_seq.push_back(monitor[d].flit_seq);
      ack_wait_cycle.push_back(cycle);
    end
    if (track_acks && d != track_from) begin
      while (ack_wait_seq.size() > 0 && seq_covered(ack_wait_seq[0], monitor[d].flit_ack)) begin
        longint delay = cycle - ack_wait_cycle[0];
        if (delay > ack_delay_max) ack_delay_max = delay;
        void'(ack_wait_seq.pop_front());
        void'(ack_wait_cycle.pop_front());
      end
    end
  endfunction

  // corrupt the chosen beats half a cycle after they entered the PHY line
  always @(negedge clk) begin
    for (int d = 0; d < 2; d++) begin
      while (corrupt_pending[d].size() > 0) begin
        if (u_phy.corrupt_beat(d, corrupt_pending[d].pop_front(), CRC_FLIP)) corrupted[d]++;
      end
      if (random_one_in[d] > 0 && tx_valid[d]) begin
        if (error_rng.range(1, random_one_in[d]) == 1) begin
          logic [255:0] mask;
          mask = 256'(1) << error_rng.range(0, 255);
          if (error_rng.chance(25)) mask |= 256'(1) << error_rng.range(0, 255);
          u_phy.flip(d, 0, mask);
          random_flips[d]++;
        end
      end
    end
  end

  // test control
  string test_name;
  int unsigned seed;
  longint max_cycles;
  bl_random stimulus;
  bit finishing;

  function automatic string die_name(int die);
    return die == DIE_A ? "A" : "B";
  endfunction

  function automatic void result(string name, real value, string unit);
    $display("RESULT %s %0.2f %s", name, value, unit);
  endfunction

  function automatic void apb_post(int die, bit write, logic [11:0] address, logic [31:0] data,
                                   bit expect_error, bit check);
    apb_queue[die].push_back('{write: write, address: address, data: data, expect_error: expect_error,
                               check: check});
    apb_posted[die]++;
  endfunction

  function automatic void apb_write(int die, logic [11:0] address, logic [31:0] data, bit expect_error = 1'b0);
    apb_post(die, 1'b1, address, data, expect_error, 1'b0);
  endfunction

  function automatic void apb_check(int die, logic [11:0] address, logic [31:0] expected,
                                    bit expect_error = 1'b0);
    apb_post(die, 1'b0, address, expected, expect_error, 1'b1);
  endfunction

  task automatic apb_wait(input int die);
    wait (apb_done[die] == apb_posted[die]);
  endtask

  task automatic apb_read(input int die, input logic [11:0] address, output logic [31:0] data);
    apb_post(die, 1'b0, address, 32'h0, 1'b0, 1'b0);
    apb_wait(die);
    data = apb_last[die];
  endtask

  function automatic void apb_result(int die, apb_op_t op, logic [31:0] rdata, bit slverr, bit timed_out);
    string access = $sformatf("die %s: APB %s 0x%03h", die_name(die), op.write ? "write to" : "read of",
                              op.address);
    apb_last[die] = rdata;
    if (timed_out) error($sformatf("%s got no PREADY", access));
    else if (slverr !== op.expect_error)
      error($sformatf("%s, PSLVERR %b, expected %b", access, slverr, op.expect_error));
    else if (op.check && !op.expect_error && rdata !== op.data)
      error($sformatf("%s returned 0x%08h, expected 0x%08h", access, rdata, op.data));
  endfunction

  task automatic axil_read_after_reset(input int die);
    logic [31:0] data;
    logic [1:0] response;
    bit timed_out;
    logic [31:0] address = 32'h0000_0040 + 32'(die);
    if (die == DIE_A) g_die[0].u_axil_manager.read(address, 6000, data, response, timed_out);
    else g_die[1].u_axil_manager.read(address, 6000, data, response, timed_out);
    if (timed_out)
      error($sformatf("die %s: AXI4-Lite read issued in the first cycle after reset got no response",
                      die_name(die)));
    else if (response == 2'b00 && data !== (address ^ 32'h5A5A_0000))
      error($sformatf("die %s: AXI4-Lite read returned 0x%08h OKAY, expected 0x%08h", die_name(die), data,
                      address ^ 32'h5A5A_0000));
    else if (response == 2'b10 && data !== 32'h0)
      error($sformatf("die %s: AXI4-Lite read SLVERR with data 0x%08h, expected zero", die_name(die), data));
    else if (response != 2'b00 && response != 2'b10)
      error($sformatf("die %s: AXI4-Lite read response %b", die_name(die), response));
  endtask

  task automatic wait_link(input int limit);
    int waited = 0;
    while (!(link_state[DIE_A] == STATE_ACTIVE && link_state[DIE_B] == STATE_ACTIVE) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      error($sformatf("link not ACTIVE on both dies after %0d cycles (A state %0d, B state %0d)", limit,
                      link_state[DIE_A], link_state[DIE_B]));
      finish_test();
    end
  endtask

  // the reset ends with an ID read whose setup phase is the first cycle out of reset
  task automatic release_reset(input int die);
    rst_n[die] <= 1'b1;
    apb_check(die, REG_ID, ID_VALUE);
    apb_wait(die);
  endtask

  task automatic reset_die(input int die, input int cycles, input bit lossy);
    @(posedge clk);
    if (lossy) model.reset_event();
    $display("cycle %0d: die %s reset for %0d cycles", cycle, die_name(die), cycles);
    rst_n[die] <= 1'b0;
    repeat (cycles) @(posedge clk);
    release_reset(die);
  endtask

  task automatic power_on();
    repeat (20) @(posedge clk);
    fork
      release_reset(DIE_A);
      release_reset(DIE_B);
    join
  endtask

  task automatic set_ports(input int source_gap, input int sink_ready);
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < N; c++) begin
        source_gap_percent[d][c] = source_gap;
        sink_ready_percent[d][c] = sink_ready;
        source_pace[d][c] = PACE_RANDOM;
      end
    end
  endtask

  function automatic void add_packet(int die, int channel, int min_length, int max_length, keep_mode_e mode);
    int length = stimulus.range(min_length, max_length);
    push_packet(die, channel, make_packet(stimulus, length, mode, 4'(stimulus.range(0, 15))));
  endfunction

  function automatic void add_sample_packet(int die, int channel, int samples);
    beat_queue_t beats;
    axis_beat_t beat;
    beat.user = 4'(stimulus.range(0, 15));
    for (int i = 0; i < samples; i++) begin
      beat.data = stimulus.next();
      beat.keep = 8'h0F;
      beat.last = (i == samples - 1);
      beats.push_back(beat);
    end
    push_packet(die, channel, beats);
  endfunction

  // keep the chosen ports supplied until the stop cycle
  task automatic keep_backlogged(input longint stop, input logic [N-1:0] channels [2], input int min_length,
                                 input int max_length, input keep_mode_e mode, input int depth);
    while (cycle < stop) begin
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++)
          if (channels[d][c] && queued_beats(d, c) < depth) add_packet(d, c, min_length, max_length, mode);
      @(posedge clk);
    end
  endtask

  task automatic keep_samples(input longint stop, input int samples, input int depth);
    while (cycle < stop) begin
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++)
          if (queued_beats(d, c) < depth) add_sample_packet(d, c, samples);
      @(posedge clk);
    end
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while (model.outstanding() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      error($sformatf("drain watchdog: %0d packets or beats still outstanding after %0d cycles",
                      model.outstanding(), limit));
    // room for late or extra packets and a full credit refresh
    repeat (700) @(posedge clk);
  endtask

  // every cumulative freed count must equal the segments its class carried since the last fresh start
  function automatic void check_credits();
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        int sent = monitor[d].sent_class[k] % 256;
        int freed = monitor[1-d].freed_advertised[k];
        if (sent != freed)
          error($sformatf("credit class %0d: die %s sent %0d segments (mod 256), die %s advertises %0d freed",
                          k, die_name(d), sent, die_name(1 - d), freed));
      end
    end
  endfunction

  // every counter of both dies, printed and seen by the cover points
  task automatic read_counters();
    for (int d = 0; d < 2; d++) begin
      string line = "";
      for (logic [11:0] address = REG_CNT_CRC_ERROR; address <= REG_CNT_LAST; address += 12'h4) begin
        logic [31:0] value;
        apb_read(d, address, value);
        line = {line, $sformatf(" %0d", value)};
      end
      $display("die %s counters 0x100 to 0x128:%s", die_name(d), line);
    end
    // the covers see the last read one edge later
    repeat (2) @(posedge clk);
  endtask

  task automatic finish_test();
    if (finishing) return;
    finishing = 1'b1;
    model.final_check();
    model.report();
    $display("die A tx: %0d flits, %0d DATA, %0d replayed, %0d segments", monitor[0].flits,
             monitor[0].data_flits, monitor[0].replayed_flits, monitor[0].segments);
    $display("die B tx: %0d flits, %0d DATA, %0d replayed, %0d segments", monitor[1].flits,
             monitor[1].data_flits, monitor[1].replayed_flits, monitor[1].segments);
    $display("test %s seed %0d ended at cycle %0d with %0d errors", test_name, seed, cycle, error_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // tests

  task automatic test_traffic(input logic [N-1:0] channels, input int packets, input int min_length,
                              input int max_length, input keep_mode_e mode);
    for (int i = 0; i < packets; i++)
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++)
          if (channels[c]) add_packet(d, c, min_length, max_length, mode);
    drain(60000);
  endtask

  task automatic test_null_packets();
    for (int c = 0; c < N; c++) begin
      // slow sources let the hold timer close a segment before a null tlast beat
      source_gap_percent[DIE_A][c] = c % 4 == 3 ? 95 : 20;
      source_gap_percent[DIE_B][c] = c % 4 == 1 ? 95 : 20;
    end
    for (int i = 0; i < 24; i++) begin
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < N; c++) begin
          case (stimulus.range(0, 4))
            0: add_packet(d, c, 0, 0, KEEP_NULL);
            1: add_packet(d, c, 1, 3, KEEP_NULL);
            2: add_packet(d, c, 1, 24, KEEP_RANDOM);
            3: add_packet(d, c, 50, 130, KEEP_RANDOM);
            default: add_packet(d, c, 1, 64, KEEP_FULL);
          endcase
        end
      end
    end
    drain(80000);
  endtask

  task automatic test_stalled_egress();
    logic [N-1:0] all [2];
    longint start;
    longint stop;
    real total = 0.0;
    real share;
    int stalled_channel = 5;

    all[0] = '1;
    all[1] = '1;
    set_ports(0, 100);
    sink_stall[DIE_B][stalled_channel] = 1'b1;
    start = cycle + 2000;
    stop = cycle + 7000;
    model.window_start = start;
    model.window_end = stop;
    keep_backlogged(stop, all, 16, 512, KEEP_RANDOM_LAST, 40);

    for (int c = 0; c < N; c++)
      if (c != stalled_channel) total += real'(model.window_bytes[DIE_A][c]);
    share = total / real'(N - 1);
    result("stalled_others_throughput", total / real'(stop - start), "bytes/cycle");
    if (total / real'(stop - start) < 20.0)
      error($sformatf("channels beside the stalled one carried %0.2f bytes per cycle in all, expected at least 20",
                      total / real'(stop - start)));
    for (int c = 0; c < N; c++) begin
      if (c == stalled_channel) continue;
      if (real'(model.window_bytes[DIE_A][c]) < 0.7 * share)
        error($sformatf("A to B channel %0d carried %0d bytes in the window, below 70%% of the mean %0.0f",
                        c, model.window_bytes[DIE_A][c], share));
    end
    if (model.window_bytes[DIE_A][stalled_channel] != 0)
      error($sformatf("stalled channel %0d delivered %0d bytes", stalled_channel,
                      model.window_bytes[DIE_A][stalled_channel]));

    sink_stall[DIE_B][stalled_channel] = 1'b0;
    drain(60000);
  endtask

  task automatic test_rates(input logic [N-1:0] rated, input int rate);
    logic [N-1:0] backlog [2];
    longint start;
    longint stop;

    set_ports(0, 100);
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < N; c++) if (rated[c]) apb_write(d, REG_RATE + 12'(4 * c), 32'(rate));
      apb_check(d, REG_RATE_SUM, 32'(rate * $countones(rated)));
      apb_wait(d);
    end

    // a few unrated packets wait behind the rated channels
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++)
        if (!rated[c]) repeat (3) add_packet(d, c, 1, 200, KEEP_FULL);

    backlog[0] = rated;
    backlog[1] = rated;
    start = cycle + 1500;
    stop = cycle + 6500;
    model.window_start = start;
    model.window_end = stop;
    keep_backlogged(stop, backlog, 256, 1024, KEEP_FULL, 64);

    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < N; c++) begin
        real delivered;
        if (!rated[c]) continue;
        delivered = real'(model.window_bytes[d][c]) * 256.0 / real'(stop - start);
        result($sformatf("rate_%s_to_%s_channel_%0d", die_name(d), die_name(1 - d), c), delivered,
               "bytes/256cycles");
        if (delivered < 0.97 * real'(rate))
          error($sformatf("%s to %s channel %0d delivered %0.1f bytes per 256 cycles, programmed %0d",
                          die_name(d), die_name(1 - d), c, delivered, rate));
      end
    end
    drain(60000);
  endtask

  task automatic test_samples(input bit aligned, input bit report, input bit time_sweep = 1'b0);
    longint stop;
    set_ports(0, 100);
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < N; c++) begin
        source_pace[d][c] = PACE_SAMPLES;
        source_phase[d][c] = aligned ? 0 : stimulus.range(0, 9999);
      end
    end
    pacing_start = cycle + 20;
    stop = cycle + 5000;
    model.latency_start = pacing_start + 500;
    model.latency_end = stop;
    if (time_sweep) begin
      // a pulse every PULSE_SPACING cycles moves through every phase of the 16-channel bursts
      record_flits = 1'b1;
      fork
        begin
          repeat (600) @(posedge clk);
          while (cycle < stop - 300) begin
            frame_pulse <= 2'b11;
            pulse_cycles.push_back(cycle);
            @(posedge clk);
            frame_pulse <= 2'b00;
            repeat (PULSE_SPACING - 1) @(posedge clk);
          end
        end
      join_none
    end else if (aligned) begin
      fork
        begin
          repeat (2500) @(posedge clk);
          frame_pulse <= 2'b11;
          @(posedge clk);
          frame_pulse <= 2'b00;
        end
      join_none
    end
    keep_samples(stop, 32, 64);
    drain(20000);
    record_flits = 1'b0;
    if (time_sweep) check_time_in_bursts();

    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < N; c++) begin
        if (source_max_backlog[d][c] > 2 || source_max_stall[d][c] > 8)
          error($sformatf("%s ingress channel %0d: sustained backpressure, backlog %0d samples, TREADY low for %0d cycles",
                          die_name(d), c, source_max_backlog[d][c], source_max_stall[d][c]));
        if (aligned && !time_sweep && source_stall_cycles[d][c] != 0)
          error($sformatf("%s ingress channel %0d: paced source saw TREADY low for %0d cycles", die_name(d), c,
                          source_stall_cycles[d][c]));
      end
    end
    if (model.latency_count == 0) error("no latency samples");
    else begin
      real mean = real'(model.latency_sum) / real'(model.latency_count);
      $display("worst latency: %s", model.latency_worst);
      if (report) begin
        result("latency_max", real'(model.latency_max), "cycles");
        result("latency_mean", mean, "cycles");
      end else begin
        $display("latency max %0d mean %0.2f over %0d beats", model.latency_max, mean, model.latency_count);
      end
      if (model.latency_max > 80)
        error($sformatf("latency %0d cycles exceeds 80", model.latency_max));
    end
  endtask

  task automatic test_efficiency();
    logic [N-1:0] all [2];
    longint start;
    longint stop;
    real ratio [2];
    real flits_total = 0.0;
    real bytes_total = 0.0;

    all[0] = '1;
    all[1] = '1;
    set_ports(0, 100);
    start = cycle + 2000;
    stop = cycle + 7000;
    for (int d = 0; d < 2; d++) begin
      monitor[d].window_start = start;
      monitor[d].window_end = stop;
    end
    keep_backlogged(stop, all, 16, 1024, KEEP_RANDOM_LAST, 160);

    for (int d = 0; d < 2; d++) begin
      flits_total += real'(monitor[d].window_data_flits);
      bytes_total += real'(monitor[d].window_segment_bytes);
      ratio[d] = monitor[d].window_data_flits == 0 ? 0.0 :
        100.0 * real'(monitor[d].window_segment_bytes) / (56.0 * real'(monitor[d].window_data_flits));
      result($sformatf("payload_efficiency_%s_to_%s", die_name(d), die_name(1 - d)), ratio[d], "%");
      result($sformatf("data_flit_share_%s_to_%s", die_name(d), die_name(1 - d)),
             100.0 * 2.0 * real'(monitor[d].window_data_flits) / real'(stop - start), "%");
    end
    result("payload_efficiency", flits_total == 0.0 ? 0.0 : 100.0 * bytes_total / (56.0 * flits_total), "%");
    for (int d = 0; d < 2; d++)
      if (ratio[d] < 90.0)
        error($sformatf("payload efficiency %s to %s is %0.2f%%, target 90%%", die_name(d), die_name(1 - d),
                        ratio[d]));
    drain(60000);
  endtask

  task automatic test_reset_midtraffic(input int die, input bit hard = 1'b0);
    logic [N-1:0] all [2];
    longint stop;
    logic [31:0] value;

    all[0] = '1;
    all[1] = '1;
    set_ports(30, 80);
    fork
      keep_backlogged(cycle + 2000, all, 1, 300, KEEP_RANDOM_LAST, 24);
    join
    if (hard) begin
      // the first INITs each way are lost and the first cycle out of reset carries an access
      corrupt(DIE_A, 4, 2);
      corrupt(DIE_B, 4, 2);
      @(posedge clk);
      model.reset_event();
      $display("cycle %0d: die %s reset for 40 cycles", cycle, die_name(die));
      rst_n[die] <= 1'b0;
      repeat (40) @(posedge clk);
      fork
        release_reset(die);
        axil_read_after_reset(die);
      join
    end else begin
      reset_die(die, 40, 1'b1);
    end
    wait_link(5000);
    if (hard && corrupted[DIE_A] + corrupted[DIE_B] == 0) error("no INIT flit was corrupted");
    model.link_returned();
    $display("cycle %0d: link ACTIVE again", cycle);
    stop = cycle + 3000;
    keep_backlogged(stop, all, 1, 300, KEEP_RANDOM_LAST, 24);
    drain(60000);

    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++)
        if (model.after_link[d][c] == 0)
          error($sformatf("%s to %s channel %0d: no packet sent after the link returned arrived", die_name(d),
                          die_name(1 - d), c));

    apb_read(1 - die, REG_CNT_PEER_RESET, value);
    if (value != 1) error($sformatf("die %s counted %0d peer resets, expected 1", die_name(1 - die), value));
    apb_read(1 - die, REG_IRQ_STATUS, value);
    if (!value[6]) error($sformatf("die %s IRQ_STATUS 0x%03h lacks the peer reset bit", die_name(1 - die), value));
    apb_read(die, REG_CNT_PEER_RESET, value);
    if (value != 0) error($sformatf("die %s, the die that was reset, counted %0d peer resets", die_name(die), value));
  endtask

  task automatic test_reset_first_cycle();
    for (int die = 0; die < 2; die++) begin
      // queue a packet on every port so that the first cycle out of reset offers a beat
      @(posedge clk);
      $display("cycle %0d: die %s reset on a quiet link", cycle, die_name(die));
      rst_n[die] <= 1'b0;
      for (int c = 0; c < N; c++) add_packet(die, c, 1, 100, KEEP_RANDOM_LAST);
      repeat (10) @(posedge clk);
      fork
        release_reset(die);
        axil_read_after_reset(die);
      join
      wait_link(5000);
      for (int c = 0; c < N; c++) add_packet(1 - die, c, 1, 100, KEEP_RANDOM_LAST);
      drain(20000);
    end
  endtask

  task automatic test_apb_registers();
    logic [31:0] build_value = 32'(N) | (32'(TUNNEL_EN) << 8) | (32'(TIME_EN) << 9) | (32'(LP_EN) << 10) |
                               (32'(bl_pkg::SEQ_WIDTH) << 12);
    logic [31:0] status_value = 32'(STATE_ACTIVE) | (32'(TUNNEL_EN) << 4) | (32'(TIME_EN) << 5) |
                                (32'(LP_EN) << 6);
    // address, reset value, writable bits
    logic [11:0] rw_address [13] = '{12'h014, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h038,
                                     12'h040, 12'h044, 12'h048, 12'h080, 12'h0C0};
    logic [31:0] rw_reset [13] = '{32'h0, 32'd32, 32'd512, 32'd4, 32'd256, 32'd32, 32'h0100_0000, 32'd4096,
                                   32'd4000000, 32'h0, 32'h0, 32'h0, 32'd4};
    logic [31:0] rw_mask [13] = '{32'h1FF, 32'hFF, 32'hFFFF, 32'hF, 32'hFFFF, 32'hFF, 32'hFFFF_0001, 32'hFFFF,
                                  32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h1FFF, 32'hF};
    // patterns keep every field legal: nonzero hold, reserve 1 to 8, rate under the cap, lp disabled
    logic [31:0] pattern [2] = '{32'hFFFF_E158, 32'h5A5A_A5A5};
    logic [11:0] undefined [9] = '{12'h01C, 12'h03C, 12'h04C, 12'h07C, 12'h12C, 12'h13C, 12'h14C, 12'h200,
                                   12'hFFC};

    for (int die = 0; die < 2; die++) begin
      build_value[8] = die == DIE_A ? TUNNEL_EN_A : TUNNEL_EN_B;
      status_value[4] = die == DIE_A ? TUNNEL_EN_B : TUNNEL_EN_A;

      // reset values
      apb_check(die, REG_ID, ID_VALUE);
      apb_check(die, REG_BUILD, build_value);
      apb_check(die, REG_LINK_CTRL, 32'h0);
      apb_check(die, REG_LINK_STATUS, status_value);
      apb_check(die, REG_IRQ_STATUS, 32'h0);
      apb_check(die, REG_RATE_SUM, 32'h0);
      foreach (rw_address[i]) apb_check(die, rw_address[i], rw_reset[i]);
      for (int c = 0; c < N; c++) begin
        apb_check(die, REG_RATE + 12'(4 * c), 32'h0);
        apb_check(die, REG_RESERVE + 12'(4 * c), 32'd4);
      end
      for (logic [11:0] address = 12'h100; address <= 12'h128; address += 12'h4) apb_check(die, address, 32'h0);
      for (logic [11:0] address = 12'h140; address <= 12'h148; address += 12'h4) apb_check(die, address, 32'h0);

      // read-back
      foreach (rw_address[i]) begin
        for (int p = 0; p < 2; p++) begin
          logic [31:0] value = pattern[p];
          if (rw_address[i] == 12'h034) value[0] = 1'b0;
          if (rw_address[i] == 12'h0C0) value[3:0] = p == 0 ? 4'd8 : 4'd5;
          apb_write(die, rw_address[i], value);
          apb_check(die, rw_address[i], value & rw_mask[i]);
        end
        apb_write(die, rw_address[i], rw_reset[i]);
        apb_check(die, rw_address[i], rw_reset[i]);
      end

      // refused values leave the register unchanged
      apb_write(die, REG_HOLD_CYCLES, 32'h0, 1'b1);
      apb_check(die, REG_HOLD_CYCLES, 32'd32);
      apb_write(die, REG_RESERVE + 12'h8, 32'h0, 1'b1);
      apb_write(die, REG_RESERVE + 12'h8, 32'h9, 1'b1);
      apb_check(die, REG_RESERVE + 12'h8, 32'd4);

      // undefined addresses
      foreach (undefined[i]) begin
        apb_check(die, undefined[i], 32'h0, 1'b1);
        apb_write(die, undefined[i], 32'hFFFF_FFFF, 1'b1);
      end
      apb_check(die, REG_IRQ_ENABLE, 32'h0);
      apb_check(die, REG_HOLD_CYCLES, 32'd32);

      // counters clear on write
      apb_write(die, 12'h100, 32'hFFFF_FFFF);
      apb_check(die, 12'h100, 32'h0);

      // admission
      apb_write(die, REG_IRQ_ENABLE, 32'h100);
      apb_write(die, REG_RATE + 12'h0, 32'd5000);
      apb_write(die, REG_RATE + 12'h4, 32'd734);
      apb_check(die, REG_RATE_SUM, 32'd5734);
      apb_check(die, REG_IRQ_STATUS, 32'h0);
      apb_write(die, REG_RATE + 12'h8, 32'd1, 1'b1);
      apb_check(die, REG_RATE + 12'h8, 32'h0);
      apb_check(die, REG_RATE_SUM, 32'd5734);
      apb_check(die, REG_IRQ_STATUS, 32'h100);
      apb_wait(die);
      if (irq[die] !== 1'b1) error($sformatf("die %s: o_irq low with IRQ_STATUS bit 8 set and enabled", die_name(die)));
      apb_write(die, REG_IRQ_STATUS, 32'h100);
      apb_check(die, REG_IRQ_STATUS, 32'h0);
      apb_wait(die);
      @(posedge clk);
      if (irq[die] !== 1'b0) error($sformatf("die %s: o_irq high after IRQ_STATUS was cleared", die_name(die)));
      apb_write(die, REG_RATE + 12'h0, 32'd5001, 1'b1);
      apb_check(die, REG_RATE + 12'h0, 32'd5000);
      apb_check(die, REG_IRQ_STATUS, 32'h100);
      apb_write(die, REG_IRQ_STATUS, 32'h100);
      apb_write(die, REG_RATE + 12'h0, 32'd4000);
      apb_check(die, REG_RATE_SUM, 32'd4734);
      apb_write(die, REG_RATE + 12'h4, 32'h0);
      apb_write(die, REG_RATE + 12'h0, 32'h0);
      apb_write(die, REG_RATE + 12'hC, 32'd8191, 1'b1);
      apb_check(die, REG_RATE + 12'hC, 32'h0);
      apb_check(die, REG_RATE_SUM, 32'h0);
      apb_write(die, REG_IRQ_STATUS, 32'h1FF);
      apb_write(die, REG_IRQ_ENABLE, 32'h0);
      apb_check(die, REG_IRQ_STATUS, 32'h0);
      apb_wait(die);
    end

    // the link still carries traffic afterwards
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++) add_packet(d, c, 1, 64, KEEP_FULL);
    drain(20000);
  endtask

  // error recovery, tunnel and low power

  task automatic expect_count(input int die, input logic [11:0] address, input string name, input int low,
                              input int high);
    logic [31:0] value;
    apb_read(die, address, value);
    $display("die %s %s = %0d", die_name(die), name, value);
    if (value > 32'(high) || value < 32'(low)) begin
      if (low == high) error($sformatf("die %s %s reads %0d, expected %0d", die_name(die), name, value, low));
      else error($sformatf("die %s %s reads %0d, expected %0d to %0d", die_name(die), name, value, low, high));
    end
  endtask

  task automatic wait_corrupted(input int direction, input int target, input int limit, input string what);
    int waited = 0;
    while (corrupted[direction] < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (corrupted[direction] < target)
      error($sformatf("only %0d of %0d %s corrupted within %0d cycles", corrupted[direction], target, what, limit));
  endtask

  task automatic no_errors_counted();
    for (int d = 0; d < 2; d++) begin
      expect_count(d, REG_CNT_REPLAY, "CNT_REPLAY", 0, 0);
      expect_count(d, REG_CNT_RETRAIN, "CNT_RETRAIN", 0, 0);
      expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
    end
  endtask

  task automatic test_bit_errors();
    logic [N-1:0] all [2];
    logic [31:0] value;
    int one_in = 200;

    void'($value$plusargs("error_rate=%d", one_in));
    all[0] = '1;
    all[1] = '1;
    random_one_in[0] = one_in;
    random_one_in[1] = one_in;
    keep_backlogged(cycle + 12000, all, 1, 400, KEEP_RANDOM_LAST, 16);
    random_one_in[0] = 0;
    random_one_in[1] = 0;
    drain(80000);

    for (int d = 0; d < 2; d++) begin
      $display("%s to %s: %0d beats flipped, %0d DATA flits replayed", die_name(d), die_name(1 - d),
               random_flips[d], monitor[d].replayed_flits);
      apb_read(1 - d, REG_CNT_CRC_ERROR, value);
      result($sformatf("crc_errors_%s", die_name(1 - d)), real'(value), "flits");
      if (value > 32'(random_flips[d]))
        error($sformatf("die %s counted %0d CRC errors, only %0d beats were flipped", die_name(1 - d), value,
                        random_flips[d]));
      if (random_flips[d] >= 4 && value == 0)
        error($sformatf("die %s counted no CRC error after %0d flipped beats", die_name(1 - d), random_flips[d]));
      if (32'(err_count[1 - d]) != value)
        error($sformatf("die %s o_err_count %0d, CNT_CRC_ERROR %0d", die_name(1 - d), err_count[1 - d], value));
      apb_read(d, REG_CNT_REPLAY, value);
      if (random_flips[d] >= 4 && value == 0)
        error($sformatf("die %s counted no replay after %0d flipped beats toward its peer", die_name(d),
                        random_flips[d]));
    end
  endtask

  task automatic test_crc_eop_stalled();
    int channel = 3;

    sink_stall[DIE_B][channel] = 1'b1;
    for (int c = 0; c < N; c++)
      for (int d = 0; d < 2; d++)
        repeat (c == channel && d == DIE_A ? 6 : 3) add_packet(d, c, 40, 150, KEEP_RANDOM_LAST);
    corrupt(DIE_A, 1, 2, 0, -1, 1'b0, channel);
    wait_corrupted(DIE_A, 2, 6000, "DATA flits carrying an eop segment of the stalled channel");
    repeat (2000) @(posedge clk);
    if (model.received[DIE_A][channel] != 0)
      error($sformatf("stalled channel %0d delivered %0d packets", channel, model.received[DIE_A][channel]));
    sink_stall[DIE_B][channel] = 1'b0;
    drain(40000);
    for (int d = 0; d < 2; d++) expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
  endtask

  task automatic test_crc_ack_flit();
    // die B sends no stream data, so its flits are ACK flits
    for (int i = 0; i < 3; i++) begin
      for (int c = 0; c < N; c++) add_packet(DIE_A, c, 1, 200, KEEP_FULL);
      corrupt(DIE_B, 2, 1, 2);
      wait_corrupted(DIE_B, i + 1, 4000, "ACK flits");
      drain(20000);
    end

    // an ACK refresh on an idle link
    corrupt(DIE_B, 2, 1);
    wait_corrupted(DIE_B, 4, 2000, "ACK flits");
    repeat (1000) @(posedge clk);
    for (int c = 0; c < N; c++) add_packet(DIE_A, c, 1, 200, KEEP_FULL);
    drain(20000);
    expect_count(DIE_A, REG_CNT_CRC_ERROR, "CNT_CRC_ERROR", 4, 4);
    expect_count(DIE_A, REG_CNT_RETRAIN, "CNT_RETRAIN", 0, 0);
  endtask

  task automatic test_proto_kind();
    logic [31:0] value;

    // die B sends no stream data, so its flits are ACK flits, and three of them get an unknown kind
    apb_write(DIE_A, REG_IRQ_ENABLE, 32'h4);
    u_phy.kind_from[DIE_B] = 3'd2;
    u_phy.kind_to[DIE_B] = 3'd7;
    u_phy.kind_rewrites[DIE_B] = 3;
    for (int i = 0; i < 3; i++) begin
      for (int c = 0; c < N; c++) add_packet(DIE_A, c, 1, 200, KEEP_FULL);
      drain(20000);
    end
    if (u_phy.kind_rewrites[DIE_B] != 0)
      error($sformatf("%0d of 3 ACK flits left to rewrite", u_phy.kind_rewrites[DIE_B]));

    expect_count(DIE_A, REG_CNT_PROTO_ERROR, "CNT_PROTO_ERROR", 3, 3);
    expect_count(DIE_B, REG_CNT_PROTO_ERROR, "CNT_PROTO_ERROR", 0, 0);
    expect_count(DIE_A, REG_CNT_CRC_ERROR, "CNT_CRC_ERROR", 0, 0);
    apb_read(DIE_A, REG_IRQ_STATUS, value);
    if (!value[2]) error($sformatf("die A IRQ_STATUS 0x%08h, bit 2 clear after protocol errors", value));
    if (irq[DIE_A] !== 1'b1) error("die A: o_irq low with IRQ_STATUS bit 2 set and enabled");
    no_errors_counted();
  endtask

  // die B is reset once die A has taken its first INIT (A sends seen, not yet ACTIVE), so A meets a
  // fresh INIT with seen clear while it is fresh itself, which is not a peer reset
  task automatic reset_when_seen(input int limit);
    int waited = 0;
    while (!(monitor[DIE_A].init_flits > 0 && monitor[DIE_A].init_flags[1] && !monitor[DIE_A].init_flags[5] &&
             link_state[DIE_A] != STATE_ACTIVE) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      error("die A sent no INIT with seen set before it became ACTIVE");
      return;
    end
    seen_reset_cycle = cycle;
    reset_die(DIE_B, 40, 1'b0);
  endtask

  task automatic test_init_cross_reset();
    if (seen_reset_cycle < 0) error("die B was not reset during the INIT exchange");
    for (int d = 0; d < 2; d++) expect_count(d, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 0, 0);
    test_traffic('1, 4, 1, 400, KEEP_RANDOM_LAST);
    for (int d = 0; d < 2; d++) begin
      expect_count(d, REG_CNT_REPLAY, "CNT_REPLAY", 0, 0);
      expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
    end
  endtask

  task automatic test_seq_wrap_replay();
    logic [N-1:0] all [2];
    int waited = 0;

    all[0] = '1;
    all[1] = '0;
    fork
      keep_backlogged(cycle + 6000, all, 16, 512, KEEP_FULL, 24);
      begin
        while (monitor[DIE_A].data_flits < 80 && waited < 4000) begin
          @(posedge clk);
          waited++;
        end
        corrupt(DIE_A, 1, 1, 0, 62);
        wait_corrupted(DIE_A, 1, 2000, "DATA flits with seq 62");
        // the replay from 62 crosses 63 and 0, which are corrupted as well
        corrupt(DIE_A, 1, 1, 0, 63, 1'b0, -1, 0, 1'b0);
        wait_corrupted(DIE_A, 2, 2000, "DATA flits with seq 63");
        corrupt(DIE_A, 1, 1, 0, 0, 1'b0, -1, 0, 1'b0);
        wait_corrupted(DIE_A, 3, 2000, "DATA flits with seq 0");
      end
    join
    drain(40000);
    if (monitor[DIE_A].replayed_flits == 0) error("no DATA flit was replayed");
  endtask

  task automatic test_crc_three_piece();
    for (int d = 0; d < 2; d++) apb_write(d, REG_HOLD_CYCLES, 32'd6);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    set_ports(50, 80);
    corrupt(DIE_A, 1, 3, 2, -1, 1'b0, -1, 3);
    corrupt(DIE_B, 1, 3, 2, -1, 1'b0, -1, 3);

    // bursts of short segments from every port, with idle time between them to pay off the piece debt
    for (int i = 0; i < 16; i++) begin
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++) add_packet(d, c, 8, 40, KEEP_FULL);
      repeat (400) @(posedge clk);
    end
    if (corrupted[DIE_A] + corrupted[DIE_B] < 4)
      error($sformatf("only %0d three-piece DATA flits corrupted", corrupted[DIE_A] + corrupted[DIE_B]));
    drain(40000);
  endtask

  task automatic test_lost_nak();
    for (int c = 0; c < 4; c++)
      for (int d = 0; d < 2; d++)
        repeat (8) add_packet(d, c, 1, 400, KEEP_FULL);
    corrupt(DIE_A, 1, 1, 20);
    corrupt(DIE_B, 0, 1, 0, -1, 1'b1);
    wait_corrupted(DIE_A, 1, 4000, "DATA flits");
    wait_corrupted(DIE_B, 1, 2000, "flits carrying the NAK");
    drain(40000);
    expect_count(DIE_A, REG_CNT_REPLAY, "CNT_REPLAY", 1, 8);
    expect_count(DIE_A, REG_CNT_RETRAIN, "CNT_RETRAIN", 0, 0);
  endtask

  task automatic test_retrain(input bit during_replay);
    logic [N-1:0] all [2];

    all[0] = '1;
    all[1] = '1;
    fork
      keep_backlogged(cycle + 9000, all, 1, 400, KEEP_RANDOM_LAST, 16);
      begin
        repeat (2000) @(posedge clk);
        if (during_replay) begin
          corrupt(DIE_A, 1, 1);
          wait_corrupted(DIE_A, 1, 1000, "DATA flits");
          // the NAK reaches A after two line delays and a flit, so the replay is under way here
          repeat (2 * phy_latency[0] + 12) @(posedge clk);
        end
        $display("cycle %0d: forced retrain", cycle);
        u_phy.force_retrain(40);
        repeat (3000) @(posedge clk);
        if (during_replay) begin
          corrupt(DIE_B, 1, 1);
          wait_corrupted(DIE_B, 1, 1000, "DATA flits");
          repeat (2 * phy_latency[1] + 12) @(posedge clk);
        end
        $display("cycle %0d: forced retrain", cycle);
        u_phy.force_retrain(300);
      end
    join
    drain(40000);
    for (int d = 0; d < 2; d++) begin
      expect_count(d, REG_CNT_RETRAIN, "CNT_RETRAIN", 2, 2);
      expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
    end
  endtask

  task automatic test_replay_limit();
    logic [N-1:0] all [2];
    int waited = 0;

    apb_write(DIE_A, REG_REPLAY_TIMEOUT, 32'd300);
    apb_wait(DIE_A);
    all[0] = 16'h00FF;
    all[1] = 16'h00FF;
    fork
      keep_backlogged(cycle + 8000, all, 1, 400, KEEP_FULL, 16);
      begin
        repeat (1000) @(posedge clk);
        $display("cycle %0d: corrupting every DATA flit from A", cycle);
        corrupt(DIE_A, 1, 1000000, 0, -1, 1'b0, -1, 0, 1'b0);
        while (link_state[DIE_A] == STATE_ACTIVE && waited < 6000) begin
          @(posedge clk);
          waited++;
        end
        clear_rules();
        $display("cycle %0d: die A link state %0d, %0d flits corrupted", cycle, link_state[DIE_A],
                 corrupted[DIE_A]);
        if (waited >= 6000) error("die A did not leave ACTIVE while every DATA flit it sent was corrupted");
      end
    join
    drain(40000);
    expect_count(DIE_A, REG_CNT_RETRAIN, "CNT_RETRAIN", 1, 1);
    expect_count(DIE_A, REG_CNT_REPLAY, "CNT_REPLAY", 4, 1000);
    for (int d = 0; d < 2; d++) expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
  endtask

  task automatic test_reserve_retrain();
    logic [N-1:0] all [2];

    // 8 slots for channels 0 to 7 and 2 for the rest leave a pool of 48 instead of 64
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++) apb_write(d, REG_RESERVE + 12'(4 * c), c < 8 ? 32'd8 : 32'd2);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    all[0] = '1;
    all[1] = '1;
    set_ports(10, 80);
    for (int c = 0; c < 4; c++) begin
      sink_stall[DIE_A][c] = 1'b1;
      sink_stall[DIE_B][c + 8] = 1'b1;
    end
    fork
      keep_backlogged(cycle + 8000, all, 16, 400, KEEP_FULL, 16);
      begin
        repeat (3000) @(posedge clk);
        $display("cycle %0d: forced retrain", cycle);
        u_phy.force_retrain(60);
        repeat (2000) @(posedge clk);
        for (int c = 0; c < 4; c++) begin
          sink_stall[DIE_A][c] = 1'b0;
          sink_stall[DIE_B][c + 8] = 1'b0;
        end
      end
    join
    drain(60000);
    for (int d = 0; d < 2; d++) expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
  endtask

  task automatic test_error_counters();
    logic [31:0] value;

    for (int d = 0; d < 2; d++) apb_write(d, REG_IRQ_ENABLE, 32'h011);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    for (int i = 0; i < 3; i++) begin
      repeat (4) add_packet(DIE_A, i, 100, 300, KEEP_FULL);
      corrupt(DIE_A, 1, 1, 1);
      wait_corrupted(DIE_A, i + 1, 3000, "DATA flits");
      drain(20000);
    end

    expect_count(DIE_B, REG_CNT_CRC_ERROR, "CNT_CRC_ERROR", 3, 3);
    expect_count(DIE_A, REG_CNT_CRC_ERROR, "CNT_CRC_ERROR", 0, 0);
    expect_count(DIE_A, REG_CNT_REPLAY, "CNT_REPLAY", 3, 3);
    expect_count(DIE_B, REG_CNT_REPLAY, "CNT_REPLAY", 0, 0);
    if (err_count[DIE_B] != 16'd3) error($sformatf("die B o_err_count %0d, expected 3", err_count[DIE_B]));
    if (replay_count[DIE_A] != 16'd3) error($sformatf("die A o_replay_count %0d, expected 3", replay_count[DIE_A]));

    apb_read(DIE_B, REG_IRQ_STATUS, value);
    if (!value[0]) error($sformatf("die B IRQ_STATUS 0x%03h lacks the CRC error bit", value));
    apb_read(DIE_A, REG_IRQ_STATUS, value);
    if (!value[4]) error($sformatf("die A IRQ_STATUS 0x%03h lacks the replay bit", value));
    for (int d = 0; d < 2; d++) if (irq[d] !== 1'b1) error($sformatf("die %s o_irq low with a cause enabled", die_name(d)));

    // clear status and counters
    for (int d = 0; d < 2; d++) begin
      apb_write(d, REG_IRQ_STATUS, 32'h1FF);
      apb_write(d, REG_CNT_CRC_ERROR, 32'h0);
      apb_write(d, REG_CNT_REPLAY, 32'h0);
      apb_wait(d);
    end
    repeat (2) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      if (irq[d] !== 1'b0) error($sformatf("die %s o_irq high after IRQ_STATUS was cleared", die_name(d)));
      if (err_count[d] != 0 || replay_count[d] != 0)
        error($sformatf("die %s o_err_count %0d o_replay_count %0d after the counters were cleared", die_name(d),
                        err_count[d], replay_count[d]));
    end

    // causes disabled
    for (int d = 0; d < 2; d++) apb_write(d, REG_IRQ_ENABLE, 32'h0);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    add_packet(DIE_A, 0, 100, 300, KEEP_FULL);
    corrupt(DIE_A, 1, 1);
    wait_corrupted(DIE_A, 4, 3000, "DATA flits");
    drain(20000);
    for (int d = 0; d < 2; d++) if (irq[d] !== 1'b0) error($sformatf("die %s o_irq high with every cause disabled", die_name(d)));
    expect_count(DIE_B, REG_CNT_CRC_ERROR, "CNT_CRC_ERROR", 1, 1);
  endtask

  function automatic void axil_queue(int die, bit write, logic [31:0] address, logic [31:0] data);
    axil_access_t access;
    access.write = write;
    access.address = address;
    access.data = data;
    access.response = 2'b11;
    axil_requests[die].push_back(access);
  endfunction

  task automatic axil_wait(input int die, input int count, input int limit);
    int waited = 0;
    while (axil_results[die].size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (axil_results[die].size() < count)
      error($sformatf("die %s: %0d of %0d AXI4-Lite accesses completed within %0d cycles", die_name(die),
                      axil_results[die].size(), count, limit));
  endtask

  function automatic string access_name(int die, axil_access_t access);
    return $sformatf("die %s AXI4-Lite %s 0x%08h", die_name(die), access.write ? "write to" : "read of",
                     access.address);
  endfunction

  function automatic void expect_okay(int die, axil_access_t access);
    if (access.response != 2'b00)
      error($sformatf("%s: response %b, expected OKAY", access_name(die, access), access.response));
    else if (!access.write && access.data !== axil_read_value(access.address))
      error($sformatf("%s: data 0x%08h, expected 0x%08h", access_name(die, access), access.data,
                      axil_read_value(access.address)));
  endfunction

  function automatic void expect_slverr(int die, axil_access_t access, int limit);
    longint taken = access.done_cycle - access.queued_cycle;
    if (access.response != 2'b10)
      error($sformatf("%s: response %b, expected SLVERR", access_name(die, access), access.response));
    else if (!access.write && access.data !== 32'h0)
      error($sformatf("%s: SLVERR with data 0x%08h, expected zero", access_name(die, access), access.data));
    if (taken > limit)
      error($sformatf("%s: completed %0d cycles after its request, expected within %0d", access_name(die, access),
                      taken, limit));
  endfunction

  // a write is queued in the cycle its second half is taken, ahead of a read taken in that cycle
  function automatic bit queued_before(axil_access_t x, axil_access_t y);
    return x.queued_cycle < y.queued_cycle || (x.queued_cycle == y.queued_cycle && x.write && !y.write);
  endfunction

  // the far manager port must issue exactly the accesses that completed OKAY here, in arrival order
  function automatic void check_far_order(int die);
    axil_access_t near [$];
    axil_access_t far [$];
    foreach (axil_results[die][i]) if (axil_results[die][i].response == 2'b00) near.push_back(axil_results[die][i]);
    far = axil_served[1 - die];
    if (far.size() != near.size())
      error($sformatf("die %s issued %0d tunnelled accesses, die %s completed %0d with OKAY", die_name(1 - die),
                      far.size(), die_name(die), near.size()));
    for (int i = 0; i < far.size(); i++) begin
      int found = -1;
      foreach (near[k]) if (near[k].address == far[i].address && near[k].write == far[i].write) found = k;
      if (found < 0) begin
        error($sformatf("die %s issued a %s of 0x%08h that die %s never completed", die_name(1 - die),
                        far[i].write ? "write" : "read", far[i].address, die_name(die)));
        continue;
      end
      if (far[i].write && far[i].data !== near[found].data)
        error($sformatf("%s arrived with data 0x%08h, sent 0x%08h", access_name(die, near[found]), far[i].data,
                        near[found].data));
      far[i].address_cycle = near[found].address_cycle;
      far[i].queued_cycle = near[found].queued_cycle;
    end
    for (int i = 0; i < far.size(); i++)
      for (int j = i + 1; j < far.size(); j++)
        if (queued_before(far[j], far[i]))
          error($sformatf("die %s issued 0x%08h before 0x%08h, arrival order was the reverse", die_name(1 - die),
                          far[i].address, far[j].address));
  endfunction

  task automatic test_tunnel_traffic();
    logic [N-1:0] all [2];
    int count = 48;

    all[0] = 16'hF0F0;
    all[1] = 16'h0F0F;
    for (int d = 0; d < 2; d++) begin
      axil_queued[d] = 1'b1;
      axil_ready_percent[d] = 60;
      axil_delay_max[d] = 24;
      for (int i = 0; i < count; i++)
        axil_queue(d, stimulus.chance(50), {4'(d + 1), 16'(i), 12'(stimulus.range(0, 1023) * 4)},
                   32'(stimulus.next()));
    end
    fork
      keep_backlogged(cycle + 3000, all, 1, 300, KEEP_FULL, 16);
      axil_wait(DIE_A, count, 20000);
      axil_wait(DIE_B, count, 20000);
    join
    for (int d = 0; d < 2; d++) begin
      foreach (axil_results[d][i]) expect_okay(d, axil_results[d][i]);
      check_far_order(d);
    end
    drain(40000);
  endtask

  task automatic test_tunnel_retrain();
    int waited = 0;

    axil_queued[DIE_A] = 1'b1;
    axil_hold_next_read[DIE_B] = 300;
    axil_queue(DIE_A, 1'b0, 32'h0001_0100, 32'h0);
    while (axil_served[DIE_B].size() == 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    $display("cycle %0d: forced retrain with a read held at die B", cycle);
    u_phy.force_retrain(100);
    axil_wait(DIE_A, 1, 4096);
    if (axil_results[DIE_A].size() == 1) expect_okay(DIE_A, axil_results[DIE_A][0]);

    // a retrain longer than the timeout
    apb_write(DIE_A, REG_TUNNEL_TIMEOUT, 32'd600);
    apb_write(DIE_A, REG_IRQ_ENABLE, 32'h080);
    apb_wait(DIE_A);
    axil_queue(DIE_A, 1'b1, 32'h0001_0200, 32'hCAFE_0001);
    u_phy.force_retrain(1500);
    axil_wait(DIE_A, 2, 2000);
    if (axil_results[DIE_A].size() == 2) expect_slverr(DIE_A, axil_results[DIE_A][1], 600 + 64);
    if (axil_results[DIE_A].size() == 2 && axil_results[DIE_A][1].done_cycle - axil_results[DIE_A][1].queued_cycle < 600)
      error($sformatf("write ended %0d cycles after it was queued, before the timeout of 600",
                      axil_results[DIE_A][1].done_cycle - axil_results[DIE_A][1].queued_cycle));
    wait_link(5000);
    if (irq[DIE_A] !== 1'b1) error("die A o_irq low after a tunnel timeout with the cause enabled");
    expect_count(DIE_A, REG_CNT_TUNNEL_TIMEOUT, "CNT_TUNNEL_TIMEOUT", 1, 1);

    // accesses after the retrain
    axil_queue(DIE_A, 1'b0, 32'h0001_0300, 32'h0);
    axil_queue(DIE_A, 1'b1, 32'h0001_0304, 32'hCAFE_0002);
    axil_wait(DIE_A, 4, 3000);
    for (int i = 2; i < axil_results[DIE_A].size(); i++) expect_okay(DIE_A, axil_results[DIE_A][i]);
    drain(1000);
  endtask

  task automatic test_tunnel_far_reset();
    int waited = 0;

    axil_queued[DIE_A] = 1'b1;
    axil_hold_next_read[DIE_B] = 3000;
    axil_queue(DIE_A, 1'b0, 32'h0002_0100, 32'h0);
    while (axil_served[DIE_B].size() == 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    reset_die(DIE_B, 40, 1'b0);
    axil_wait(DIE_A, 1, 2500);
    if (axil_results[DIE_A].size() == 1) expect_slverr(DIE_A, axil_results[DIE_A][0], 4096);
    wait_link(5000);
    expect_count(DIE_A, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 1, 1);

    // accesses after the reset
    axil_served[DIE_B].delete();
    axil_queue(DIE_A, 1'b0, 32'h0002_0200, 32'h0);
    axil_queue(DIE_A, 1'b1, 32'h0002_0204, 32'hCAFE_0003);
    axil_queue(DIE_A, 1'b0, 32'h0002_0208, 32'h0);
    axil_wait(DIE_A, 4, 4000);
    for (int i = 1; i < axil_results[DIE_A].size(); i++) expect_okay(DIE_A, axil_results[DIE_A][i]);
    for (int c = 0; c < N; c++) add_packet(DIE_A, c, 1, 100, KEEP_FULL);
    drain(20000);
  endtask

  task automatic test_tunnel_stale();
    axil_queued[DIE_A] = 1'b1;
    apb_write(DIE_A, REG_TUNNEL_TIMEOUT, 32'd800);
    apb_wait(DIE_A);
    axil_hold_next_read[DIE_B] = 1200;
    axil_queue(DIE_A, 1'b0, 32'h0003_0100, 32'h0);
    axil_wait(DIE_A, 1, 1200);
    if (axil_results[DIE_A].size() == 1) begin
      expect_slverr(DIE_A, axil_results[DIE_A][0], 800 + 64);
      if (axil_results[DIE_A][0].done_cycle - axil_results[DIE_A][0].queued_cycle < 800)
        error("read ended with SLVERR before its timeout");
    end

    // newer accesses behind the held read
    axil_queue(DIE_A, 1'b0, 32'h0003_0200, 32'h0);
    axil_queue(DIE_A, 1'b1, 32'h0003_0204, 32'hCAFE_0004);
    axil_queue(DIE_A, 1'b0, 32'h0003_0208, 32'h0);
    axil_wait(DIE_A, 4, 3000);
    for (int i = 1; i < axil_results[DIE_A].size(); i++) expect_okay(DIE_A, axil_results[DIE_A][i]);
    expect_count(DIE_A, REG_CNT_TUNNEL_TIMEOUT, "CNT_TUNNEL_TIMEOUT", 1, 1);
    expect_count(DIE_A, REG_CNT_TUNNEL_STALE, "CNT_TUNNEL_STALE", 1, 1);
    drain(1000);
  endtask

  task automatic test_tunnel_one_sided();
    logic [31:0] value;
    int count = 8;

    apb_read(DIE_A, REG_LINK_STATUS, value);
    if (value[4]) error($sformatf("die A LINK_STATUS 0x%02h shows a peer tunnel", value));
    for (int d = 0; d < 2; d++) begin
      axil_queued[d] = 1'b1;
      for (int i = 0; i < count; i++) axil_queue(d, i % 3 == 1, 32'h0004_0000 + 32'(4 * i), 32'(i));
    end
    axil_wait(DIE_A, count, 2000);
    foreach (axil_results[DIE_A][i]) expect_slverr(DIE_A, axil_results[DIE_A][i], 16);
    if (!TUNNEL_EN_B) begin
      axil_wait(DIE_B, count, 2000);
      foreach (axil_results[DIE_B][i]) expect_slverr(DIE_B, axil_results[DIE_B][i], 16);
    end else begin
      // die B is built with the tunnel and sees one at A, so its accesses may go either way
      axil_wait(DIE_B, count, 6000);
    end
    if (axil_served[DIE_B].size() != 0)
      error($sformatf("die B issued %0d accesses for a die that has no tunnel", axil_served[DIE_B].size()));
    for (int c = 0; c < N; c++)
      for (int d = 0; d < 2; d++) add_packet(d, c, 1, 200, KEEP_FULL);
    drain(20000);
  endtask

  task automatic wait_low_power(input int limit);
    int waited = 0;
    while (!(link_state[DIE_A] == STATE_LP && link_state[DIE_B] == STATE_LP && lp_ack == 2'b11) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      error($sformatf("low power not entered within %0d cycles (states %0d and %0d, lp_req %b, lp_ack %b)", limit,
                      link_state[DIE_A], link_state[DIE_B], lp_req, lp_ack));
    else $display("cycle %0d: both dies in low power", cycle);
  endtask

  task automatic test_lp_idle();
    longint quiet_start;

    for (int d = 0; d < 2; d++) apb_write(d, REG_LP_CTRL, (32'd100 << 16) | 32'd1);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    for (int c = 0; c < N; c++)
      for (int d = 0; d < 2; d++) repeat (2) add_packet(d, c, 1, 300, KEEP_FULL);
    drain(20000);
    wait_low_power(3000);

    // idle link stays in LP
    quiet_start = monitor[DIE_A].flits + monitor[DIE_B].flits;
    repeat (600) @(posedge clk);
    if (link_state[DIE_A] != STATE_LP || link_state[DIE_B] != STATE_LP)
      error("low power left with nothing to do");
    if (monitor[DIE_A].flits + monitor[DIE_B].flits != quiet_start) error("flits sent in low power");

    // wake by ingress
    for (int d = 0; d < 2; d++) begin
      $display("cycle %0d: packet offered at die %s", cycle, die_name(d));
      add_packet(d, 5 + d, 100, 400, KEEP_FULL);
      drain(5000);
      wait_low_power(3000);
    end

    // wake by a tunnel access
    axil_queued[DIE_B] = 1'b1;
    axil_queue(DIE_B, 1'b0, 32'h0005_0000, 32'h0);
    axil_wait(DIE_B, 1, 3000);
    if (axil_results[DIE_B].size() == 1) expect_okay(DIE_B, axil_results[DIE_B][0]);
    wait_low_power(3000);
    no_errors_counted();
  endtask

  task automatic test_lp_outstanding();
    int waited = 0;
    int requested = 0;

    for (int d = 0; d < 2; d++) apb_write(d, REG_LP_CTRL, (32'd50 << 16) | 32'd1);
    apb_write(DIE_A, REG_REPLAY_LIMIT, 32'd15);
    apb_write(DIE_A, REG_REPLAY_TIMEOUT, 32'd4000);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    wait_low_power(3000);

    // every flit from B is lost, so the DATA flit from A stays unacknowledged
    corrupt(DIE_B, 0, 1000000, 0, -1, 1'b0, -1, 0, 1'b0);
    add_packet(DIE_A, 2, 20, 40, KEEP_FULL);
    while (monitor[DIE_A].data_flits == 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    repeat (2500) begin
      @(posedge clk);
      if (lp_req[DIE_A]) requested++;
    end
    if (requested > 0)
      error($sformatf("die A requested low power for %0d cycles with a DATA flit unacknowledged", requested));
    if (link_state[DIE_A] == STATE_LP) error("die A in low power with a DATA flit unacknowledged");
    clear_rules();
    drain(10000);
    wait_low_power(8000);
  endtask

  task automatic test_time_transfer();
    localparam logic [11:0] REG_FRAME_PERIOD = 12'h040;
    localparam logic [11:0] REG_PULSE_OFFSET = 12'h044;
    localparam logic [11:0] REG_ASYM_CORRECTION = 12'h048;
    localparam logic [11:0] REG_CNT_TIME_DROPPED = 12'h128;
    localparam logic [11:0] REG_TIME_OFFSET_LO = 12'h140;
    localparam logic [11:0] REG_TIME_OFFSET_HI = 12'h144;
    localparam logic [11:0] REG_LINK_DELAY = 12'h148;
    localparam longint PERIOD = 10000;
    localparam int FRAMES = 10;
    longint pulse_offset [2];
    longint asym [2];
    longint true_offset [2];
    longint first_pulse [2];
    longint last_recovered [2];
    int pulses [2];
    int recovered [2];
    bit done;
    logic [31:0] low;
    logic [31:0] high;

    // far minus local, and the correction each die needs: delay into it minus delay out of it
    pulse_offset[DIE_A] = -300;
    pulse_offset[DIE_B] = 1000;
    asym[DIE_A] = longint'(phy_latency[DIE_B]) - longint'(phy_latency[DIE_A]);
    asym[DIE_B] = longint'(phy_latency[DIE_A]) - longint'(phy_latency[DIE_B]);
    true_offset[DIE_A] = longint'(local_time[DIE_B] - local_time[DIE_A]);
    true_offset[DIE_B] = longint'(local_time[DIE_A] - local_time[DIE_B]);
    for (int d = 0; d < 2; d++) begin
      apb_write(d, REG_FRAME_PERIOD, 32'(PERIOD));
      apb_write(d, REG_PULSE_OFFSET, 32'(pulse_offset[d]));
      apb_write(d, REG_ASYM_CORRECTION, 32'(asym[d]));
      apb_wait(d);
      pulses[d] = 0;
      recovered[d] = 0;
      last_recovered[d] = -1;
    end

    // traffic keeps DATA flits ahead of the TIME flits for the first frames
    for (int i = 0; i < 6; i++)
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++) add_packet(d, c, 1, 512, KEEP_RANDOM_LAST);

    // the fourth TIME flit from A to B is lost
    corrupt(DIE_A, 3, 1, 3);

    done = 1'b0;
    fork
      for (int d = 0; d < 2; d++) begin
        fork
          automatic int die = d;
          begin
            repeat (100 + die * 3217) @(posedge clk);
            for (int f = 0; f < FRAMES; f++) begin
              frame_pulse[die] <= 1'b1;
              @(posedge clk);
              frame_pulse[die] <= 1'b0;
              repeat (PERIOD - 1) @(posedge clk);
            end
          end
        join_none
      end
      begin
        repeat (100 + 3217 + FRAMES * PERIOD + 2 * PERIOD + PERIOD / 2) @(posedge clk);
        done = 1'b1;
      end
      while (!done) begin
        @(posedge clk);
        for (int d = 0; d < 2; d++) begin
          longint now = longint'(local_time[d]);
          if (frame_pulse[d]) begin
            if (pulses[d] == 0) first_pulse[d] = now;
            pulses[d]++;
          end
          if (!TIME_EN) begin
            if (remote_frame_pulse[d] !== 1'b0 || time_offset[d] !== '0)
              error($sformatf("die %s: time output active in a build without time transfer", die_name(d)));
          end else if (remote_frame_pulse[d] === 1'b1) begin
            longint error_cycles;
            recovered[d]++;
            if (pulses[1-d] == 0) begin
              error($sformatf("die %s: remote frame pulse at %0d before any far pulse", die_name(d), now));
            end else begin
              // distance from the nearest ideal pulse
              error_cycles = (now - pulse_offset[d] + true_offset[d] - first_pulse[1-d]) % PERIOD;
              if (error_cycles < 0) error_cycles += PERIOD;
              if (error_cycles > PERIOD / 2) error_cycles -= PERIOD;
              if (error_cycles > 1 || error_cycles < -1)
                error($sformatf("die %s: remote frame pulse %0d cycles from its ideal time", die_name(d),
                                error_cycles));
            end
            if (last_recovered[d] >= 0 && (now - last_recovered[d] > PERIOD + 1 ||
                                           now - last_recovered[d] < PERIOD - 1))
              error($sformatf("die %s: remote frame pulses %0d cycles apart, period %0d", die_name(d),
                              now - last_recovered[d], PERIOD));
            if (longint'(time_offset[d]) - true_offset[d] > 1 || longint'(time_offset[d]) - true_offset[d] < -1)
              error($sformatf("die %s: o_time_offset %0d, true offset %0d", die_name(d),
                              longint'(time_offset[d]), true_offset[d]));
            last_recovered[d] = now;
          end
        end
      end
    join

    for (int d = 0; d < 2; d++) begin
      $display("die %s: %0d frame pulses, %0d remote frame pulses, offset %0d", die_name(d), pulses[d],
               recovered[d], longint'(time_offset[d]));
      if (TIME_EN && recovered[d] < FRAMES)
        error($sformatf("die %s: %0d remote frame pulses for %0d far frames and two extrapolated", die_name(d),
                        recovered[d], FRAMES));
    end

    if (TIME_EN) begin
      if (corrupted[DIE_A] != 1) error($sformatf("%0d TIME flits corrupted, expected 1", corrupted[DIE_A]));
      expect_count(DIE_A, REG_CNT_TIME_DROPPED, "CNT_TIME_DROPPED", 0, 0);
      expect_count(DIE_B, REG_CNT_TIME_DROPPED, "CNT_TIME_DROPPED", 1, 1);
      for (int d = 0; d < 2; d++) begin
        apb_read(d, REG_TIME_OFFSET_LO, low);
        apb_read(d, REG_TIME_OFFSET_HI, high);
        if ({high, low} !== time_offset[d])
          error($sformatf("die %s: TIME_OFFSET reads 0x%08h_%08h, o_time_offset 0x%016h", die_name(d), high, low,
                          time_offset[d]));
        expect_count(d, REG_LINK_DELAY, "LINK_DELAY", (phy_latency[DIE_A] + phy_latency[DIE_B]) / 2,
                     (phy_latency[DIE_A] + phy_latency[DIE_B] + 1) / 2);
      end
    end
    drain(60000);
  endtask

  task automatic test_lp_one_sided();
    apb_write(DIE_A, REG_LP_CTRL, (32'd50 << 16) | 32'd1);
    apb_wait(DIE_A);
    track_acks = 1'b1;
    track_from = DIE_B;
    repeat (400) @(posedge clk);
    for (int i = 0; i < 10; i++) begin
      add_packet(DIE_B, stimulus.range(0, N - 1), 1, 300, KEEP_FULL);
      if (i % 3 == 2) add_packet(DIE_A, stimulus.range(0, N - 1), 1, 300, KEEP_FULL);
      repeat (stimulus.range(300, 700)) @(posedge clk);
    end
    drain(20000);
    result("ack_delay_max", real'(ack_delay_max), "cycles");
    if (ack_delay_max > 128)
      error($sformatf("die A took %0d cycles to acknowledge a DATA flit from B, expected at most 128", ack_delay_max));
    if (ack_wait_seq.size() != 0) error($sformatf("%0d DATA flits from B never acknowledged", ack_wait_seq.size()));
    if (lp_ack != 2'b00) error("lp_ack high with low power disabled on die B");
    no_errors_counted();
  endtask

  // low power and link bring-up cases

  localparam int CHANNEL_CREDITS = 36;

  function automatic int channel_segments(int die, int channel);
    return monitor[die].sent_class[channel] + monitor[die].sent_class[16 + channel];
  endfunction

  task automatic wait_segments(input int die, input int channel, input int count, input int limit);
    int waited = 0;
    while (channel_segments(die, channel) < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (300) @(posedge clk);
    if (channel_segments(die, channel) != count)
      error($sformatf("die %s sent %0d segments on channel %0d against %0d credits", die_name(die),
                      channel_segments(die, channel), channel, count));
  endtask

  task automatic test_lp_lost_credit(input int freer);
    localparam int CHANNEL = 6;
    localparam int EXTRA = 8;
    localparam int BOUND = 1000;
    int blocked = 1 - freer;
    int waited = 0;
    bit requested = 1'b0;

    for (int d = 0; d < 2; d++) apb_write(d, REG_LP_CTRL, (32'd100 << 16) | 32'd1);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    set_ports(0, 100);

    // the blocked die spends every credit of the channel on a stalled egress port
    sink_stall[freer][CHANNEL] = 1'b1;
    repeat (CHANNEL_CREDITS + EXTRA) add_packet(blocked, CHANNEL, 56, 56, KEEP_FULL);
    wait_segments(blocked, CHANNEL, CHANNEL_CREDITS, 4000);

    // every flit of the freeing die is lost from the release until its next low-power request
    corrupt(freer, 0, 1000000, 0, -1, 1'b0, -1, 0, 1'b0);
    sink_stall[freer][CHANNEL] = 1'b0;
    while (model.received[blocked][CHANNEL] < CHANNEL_CREDITS && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    waited = 0;
    while (!lp_req[freer] && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    clear_rules();
    requested = lp_req[freer];
    $display("cycle %0d: die %s lp_req %b after %0d lost flits, die %s has sent %0d segments on channel %0d",
             cycle, die_name(freer), lp_req[freer], corrupted[freer], die_name(blocked),
             channel_segments(blocked, CHANNEL), CHANNEL);
    if (!requested) error($sformatf("die %s did not request low power after its egress drained", die_name(freer)));
    if (corrupted[freer] == 0) error($sformatf("no flit of die %s carrying the credit return was corrupted",
                                               die_name(freer)));
    if (channel_segments(blocked, CHANNEL) != CHANNEL_CREDITS)
      error($sformatf("die %s was not blocked on the lost credit: %0d segments sent", die_name(blocked),
                      channel_segments(blocked, CHANNEL)));
    if (model.expected[blocked][CHANNEL].size() + queued_beats(blocked, CHANNEL) == 0)
      error($sformatf("die %s had no data waiting on channel %0d", die_name(blocked), CHANNEL));

    waited = 0;
    while (model.outstanding() > 0 && waited < BOUND) begin
      @(posedge clk);
      waited++;
    end
    result("lost_credit_recovery", real'(waited), "cycles");
    if (model.outstanding() > 0)
      error($sformatf("%0d packets or beats still outstanding %0d cycles after the low-power request",
                      model.outstanding(), BOUND));
    drain(3000);
    for (int d = 0; d < 2; d++) begin
      expect_count(d, REG_CNT_RETRAIN, "CNT_RETRAIN", 0, 0);
      expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
    end
  endtask

  task automatic test_lp_short_delay();
    int entries = 0;
    bit done = 1'b0;

    // a DELAY of 0 behaves as 1
    for (int d = 0; d < 2; d++) apb_write(d, REG_LP_CTRL, 32'd1);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    fork
      begin
        bit previous = 1'b0;
        while (!done) begin
          @(posedge clk);
          if (lp_ack[DIE_A] && !previous) entries++;
          previous = lp_ack[DIE_A];
        end
      end
      begin
        for (int i = 0; i < 40; i++) begin
          int side = stimulus.range(0, 2);
          for (int d = 0; d < 2; d++)
            if (side == d || side == 2) repeat (stimulus.range(1, 4)) add_packet(d, stimulus.range(0, N - 1), 1, 200,
                                                                                KEEP_RANDOM_LAST);
          repeat (stimulus.range(60, 400)) @(posedge clk);
        end
        drain(20000);
        done = 1'b1;
      end
    join
    $display("%0d low-power entries, acknowledgement held %0d times for %0d cycles by beats in flight", entries,
             u_phy.lp_held_events, u_phy.lp_held_cycles);
    if (entries < 20) error($sformatf("only %0d low-power entries", entries));
    if (u_phy.lp_held_events == 0) error("low power was never requested by both dies with a beat in flight");
    for (int d = 0; d < 2; d++)
      if (u_phy.dropped_beats[d] != 0)
        error($sformatf("the PHY model dropped %0d beats of die %s", u_phy.dropped_beats[d], die_name(d)));
    no_errors_counted();
  endtask

  int one_active_hits;

  // drop train_done while one die is ACTIVE and the other still waits for the final INIT
  task automatic retrain_when_one_active(input int limit, input int down);
    int waited = 0;
    int leader;
    while (waited < limit && (link_state[DIE_A] == STATE_ACTIVE) == (link_state[DIE_B] == STATE_ACTIVE)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      error($sformatf("no cycle with exactly one die ACTIVE within %0d cycles", limit));
      return;
    end
    leader = link_state[DIE_A] == STATE_ACTIVE ? DIE_A : DIE_B;
    u_phy.force_retrain(down);
    while (train_done != 2'b00) @(posedge clk);
    $display("cycle %0d: train_done dropped with die %s ACTIVE and die %s in state %0d", cycle, die_name(leader),
             die_name(1 - leader), link_state[1-leader]);
    if (link_state[1-leader] == STATE_ACTIVE)
      error($sformatf("die %s reached ACTIVE before train_done fell", die_name(1 - leader)));
    else one_active_hits++;
  endtask

  task automatic test_retrain_one_active();
    logic [N-1:0] all [2];

    all[0] = '1;
    all[1] = '1;
    fork
      keep_backlogged(cycle + 6000, all, 1, 300, KEEP_RANDOM_LAST, 16);
      begin
        repeat (2000) @(posedge clk);
        $display("cycle %0d: forced retrain", cycle);
        u_phy.force_retrain(60);
        while (link_state[DIE_A] == STATE_ACTIVE || link_state[DIE_B] == STATE_ACTIVE) @(posedge clk);
        retrain_when_one_active(3000, 60);
      end
    join
    drain(40000);
    if (one_active_hits != 2)
      error($sformatf("train_done fell %0d times with one die ACTIVE, expected 2", one_active_hits));
    for (int d = 0; d < 2; d++) begin
      expect_count(d, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 0, 0);
      expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
    end
  endtask

  task automatic test_tunnel_rsp_before_reset();
    localparam int HOLD = 250;
    localparam int RESET_AFTER = 50;
    localparam int RESET_CYCLES = 400;
    logic [31:0] held_address = 32'h0006_0100;
    logic [31:0] next_address = 32'h0006_0200;
    logic [31:0] data;
    logic [1:0] response;
    bit timed_out;
    longint release_cycle = -1;
    bit released_in_reset = 1'b0;
    int waited = 0;

    axil_queued[DIE_A] = 1'b1;
    axil_hold_next_read[DIE_B] = HOLD;
    axil_queue(DIE_A, 1'b0, held_address, 32'h0);
    while (axil_served[DIE_B].size() == 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (axil_served[DIE_B].size() == 0) error("die B never issued the read");
    repeat (RESET_AFTER) @(posedge clk);

    fork
      begin
        waited = 0;
        while (release_cycle < 0 && waited < 3000) begin
          @(posedge clk);
          waited++;
          if (m_rvalid[DIE_B] && m_rready[DIE_B]) begin
            release_cycle = cycle;
            released_in_reset = !rst_n[DIE_A];
          end
        end
      end
      begin
        $display("cycle %0d: die A reset for %0d cycles with its read held at die B", cycle, RESET_CYCLES);
        model.reset_event();
        rst_n[DIE_A] <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        axil_queued[DIE_A] = 1'b0;
        fork
          release_reset(DIE_A);
          g_die[0].u_axil_manager.read(next_address, 6000, data, response, timed_out);
        join
      end
    join

    $display("cycle %0d: read from the first cycle after reset ended, response %b data 0x%08h", cycle, response,
             data);
    if (!released_in_reset) error($sformatf("die B's manager port took the held response at cycle %0d, not while die A was in reset",
                                            release_cycle));
    if (timed_out) error("the read issued in the first cycle after reset got no response");
    else if (response != 2'b00) error($sformatf("the read after reset ended with response %b, expected OKAY", response));
    else if (data === axil_read_value(held_address))
      error($sformatf("the read after reset returned 0x%08h, the data of the read held before the reset", data));
    else if (data !== axil_read_value(next_address))
      error($sformatf("the read after reset returned 0x%08h, expected 0x%08h", data, axil_read_value(next_address)));
    wait_link(5000);
    expect_count(DIE_B, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 1, 1);
    if (axil_served[DIE_B].size() != 2 || axil_served[DIE_B][1].address != next_address)
      error($sformatf("die B issued %0d reads, expected the held read and then 0x%08h", axil_served[DIE_B].size(),
                      next_address));
    for (int c = 0; c < N; c++) add_packet(DIE_A, c, 1, 100, KEEP_FULL);
    drain(20000);
  endtask

  // a frame pulse counts when it falls between the first and last DATA flit of a burst of at least
  // eight, where flits of a burst are at most one empty slot apart
  task automatic check_time_in_bursts();
    for (int d = 0; d < 2; d++) begin
      longint burst_start [$];
      longint burst_end [$];
      int pulses_in = 0;
      int time_in = 0;
      int size = 0;
      for (int i = 0; i < data_flit_cycles[d].size(); i++) begin
        if (i == 0 || data_flit_cycles[d][i] - data_flit_cycles[d][i-1] > 4) begin
          if (size >= 8) burst_end.push_back(data_flit_cycles[d][i-1]);
          else if (size > 0) void'(burst_start.pop_back());
          burst_start.push_back(data_flit_cycles[d][i]);
          size = 0;
        end
        size++;
      end
      if (size >= 8) burst_end.push_back(data_flit_cycles[d][data_flit_cycles[d].size()-1]);
      else if (size > 0) void'(burst_start.pop_back());
      foreach (pulse_cycles[p])
        foreach (burst_start[b]) if (pulse_cycles[p] >= burst_start[b] && pulse_cycles[p] <= burst_end[b]) pulses_in++;
      foreach (time_flit_cycles[d][t])
        foreach (burst_start[b]) if (time_flit_cycles[d][t] > burst_start[b] && time_flit_cycles[d][t] < burst_end[b])
          time_in++;
      $display("%s to %s: %0d bursts, %0d TIME flits, %0d frame pulses inside a burst, %0d TIME flits between DATA flits of a burst",
               die_name(d), die_name(1 - d), burst_start.size(), time_flit_cycles[d].size(), pulses_in, time_in);
      result($sformatf("time_flits_inside_bursts_%s_to_%s", die_name(d), die_name(1 - d)), real'(time_in), "flits");
      if (TIME_EN && time_flit_cycles[d].size() < pulse_cycles.size())
        error($sformatf("%0d TIME flits from die %s for %0d frame pulses", time_flit_cycles[d].size(), die_name(d),
                        pulse_cycles.size()));
      if (pulses_in == 0) error($sformatf("no frame pulse fell inside a burst from die %s", die_name(d)));
    end
  endtask

  // wire cases of the area revision

  task automatic test_debt_replay();
    longint stop = cycle + 20000;

    for (int d = 0; d < 2; d++) apb_write(d, REG_HOLD_CYCLES, 32'd6);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    set_ports(0, 100);
    fork
      // three short packets on neighbouring channels every 9 cycles make one three-piece flit with
      // empty slots around it
      while (cycle < stop) begin
        for (int d = 0; d < 2; d++) begin
          int first = stimulus.range(0, N - 1);
          for (int g = 0; g < 3; g++) add_packet(d, (first + g) % N, 1, 10, KEEP_FULL);
        end
        repeat (9) @(posedge clk);
      end
      // one pair at a time, so each replay has finished before the next pair is chosen
      while (cycle < stop - 1000) begin
        for (int d = 0; d < 2; d++) begin
          if (!debt_armed[d]) begin
            debt_previous_valid[d] = 1'b0;
            debt_armed[d] = 1'b1;
          end
        end
        repeat (300) @(posedge clk);
      end
    join
    debt_armed[DIE_A] = 1'b0;
    debt_armed[DIE_B] = 1'b0;
    drain(40000);
    for (int d = 0; d < 2; d++) begin
      $display("%s to %s: %0d pairs corrupted, %0d flits replayed, largest piece debt %0d, %0d new three-piece flits right after a replay with two three-piece flits",
               die_name(d), die_name(1 - d), corrupted[d], monitor[d].replayed_flits, monitor[d].piece_debt_max,
               monitor[d].debt_after_replay);
      $display("%s to %s: new DATA flits with 1, 2 and 3 pieces: %0d %0d %0d", die_name(d), die_name(1 - d),
               monitor[d].piece_flits[1], monitor[d].piece_flits[2], monitor[d].piece_flits[3]);
      if (corrupted[d] < 4)
        error($sformatf("only %0d pairs of three-piece DATA flits from die %s corrupted", corrupted[d], die_name(d)));
    end
    if (monitor[DIE_A].debt_after_replay + monitor[DIE_B].debt_after_replay == 0)
      error("no new three-piece DATA flit came right after a replay holding two three-piece flits");
  endtask

  // the open segment holds 52 bytes and one full beat with TLAST closes it at 56 and again at TLAST,
  // while the segment before it waits on credit
  function automatic beat_queue_t double_close_packet(logic [3:0] user);
    beat_queue_t beats;
    axis_beat_t beat;
    beat.user = user;
    for (int i = 0; i < 8; i++) begin
      beat.data = stimulus.next();
      beat.keep = i == 0 ? 8'h0F : 8'hFF;
      beat.last = i == 7;
      beats.push_back(beat);
    end
    return beats;
  endfunction

  task automatic test_close_two_blocked();
    int channel [2] = '{3, 12};
    int waited = 0;

    // no hold-timer close inside the shaped packets
    for (int d = 0; d < 2; d++) apb_write(d, REG_HOLD_CYCLES, 32'd255);
    apb_wait(DIE_A);
    apb_wait(DIE_B);
    set_ports(0, 100);
    for (int d = 0; d < 2; d++) begin
      sink_stall[1-d][channel[d]] = 1'b1;
      repeat (CHANNEL_CREDITS) add_packet(d, channel[d], 56, 56, KEEP_FULL);
    end
    for (int d = 0; d < 2; d++) wait_segments(d, channel[d], CHANNEL_CREDITS, 4000);

    // one closed segment waits on credit
    for (int d = 0; d < 2; d++) add_packet(d, channel[d], 56, 56, KEEP_FULL);
    repeat (100) @(posedge clk);
    // the packet behind shows a lost eop as two packets merged; its beats may wait for TREADY
    for (int d = 0; d < 2; d++) begin
      push_packet(d, channel[d], double_close_packet(4'(stimulus.range(0, 15))));
      add_packet(d, channel[d], 20, 20, KEEP_FULL);
    end
    while ((queued_beats(DIE_A, channel[0]) > 3 || queued_beats(DIE_B, channel[1]) > 3) && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    for (int d = 0; d < 2; d++) begin
      if (queued_beats(d, channel[d]) > 3)
        error($sformatf("die %s channel %0d: %0d beats of the double-close packet not accepted with one closed segment waiting",
                        die_name(d), channel[d], queued_beats(d, channel[d]) - 3));
      if (channel_segments(d, channel[d]) != CHANNEL_CREDITS)
        error($sformatf("die %s channel %0d sent a segment without credit", die_name(d), channel[d]));
    end
    repeat (300) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      if (model.received[d][channel[d]] != 0)
        error($sformatf("stalled channel %0d delivered %0d packets", channel[d], model.received[d][channel[d]]));
      sink_stall[1-d][channel[d]] = 1'b0;
    end
    drain(20000);
    for (int d = 0; d < 2; d++) expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
  endtask

  // channels 0 to 3 at full rate fill every flit, so fixed lengths fix the header offsets
  task automatic test_shaped_offsets(input int length, input bit offset_53);
    logic [N-1:0] four [2];
    longint count = 0;

    four[0] = 16'h000F;
    four[1] = 16'h000F;
    set_ports(0, 100);
    keep_backlogged(cycle + 4000, four, length, length, KEEP_FULL, 16);
    drain(20000);
    for (int d = 0; d < 2; d++) begin
      longint seen = offset_53 ? monitor[d].empty_first_piece : monitor[d].shared_words;
      $display("%s to %s: %0d headers at offset 53 with no data in their flit, %0d payload words shared by two pieces",
               die_name(d), die_name(1 - d), monitor[d].empty_first_piece, monitor[d].shared_words);
      if (seen == 0)
        error($sformatf("die %s never sent %s", die_name(d), offset_53 ? "a segment header at offset 53 with no data"
                                                                           : "two pieces in one payload word"));
    end
  endtask

  task automatic test_egress_stall_all();
    logic [N-1:0] all [2];
    longint refused [2][N];
    int long_stalls [2][N];
    int stall_left [2][N];
    longint stop = cycle + 8000;

    all[0] = '1;
    all[1] = '1;
    set_ports(0, 100);
    for (int d = 0; d < 2; d++) for (int c = 0; c < N; c++) sink_ready_percent[d][c] = stimulus.range(30, 90);
    fork
      keep_backlogged(stop, all, 16, 512, KEEP_RANDOM_LAST, 24);
      // random ready on every port, and now and then a stall of 20 to 200 cycles
      while (cycle < stop) begin
        @(posedge clk);
        for (int d = 0; d < 2; d++) begin
          for (int c = 0; c < N; c++) begin
            if (m_tvalid[d][c] && !m_tready[d][c]) refused[d][c]++;
            if (stall_left[d][c] > 0) begin
              stall_left[d][c]--;
              if (stall_left[d][c] == 0) sink_stall[d][c] = 1'b0;
            end else if (stimulus.range(1, 300) == 1) begin
              stall_left[d][c] = stimulus.range(20, 200);
              sink_stall[d][c] = 1'b1;
              if (stall_left[d][c] >= 100) long_stalls[d][c]++;
            end
          end
        end
      end
    join
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++) begin
        sink_stall[d][c] = 1'b0;
        sink_ready_percent[d][c] = 100;
        if (refused[d][c] == 0 || long_stalls[d][c] == 0)
          error($sformatf("die %s egress port %0d: %0d beats refused and %0d stalls of 100 cycles or more", die_name(d),
                          c, refused[d][c], long_stalls[d][c]));
      end
    drain(60000);
  endtask

  // one channel at one full beat per cycle. It needs 8 x 59 / 56 = 8.4 of the 28 payload bytes a
  // flit slot carries per cycle, and its credit round trip of about 60 cycles holds about 9 of its
  // 36 slots, so only the ingress and egress ports bound it at one beat per cycle. The threshold
  // leaves 5% for ACK and refresh flits and pipeline bubbles.
  task automatic test_one_channel_rate();
    localparam int CHANNEL = 9;
    localparam real THRESHOLD = 0.95;
    logic [N-1:0] one [2];
    longint start;
    longint stop;

    one[0] = 16'(1 << CHANNEL);
    one[1] = 16'(1 << CHANNEL);
    set_ports(0, 100);
    start = cycle + 1000;
    stop = cycle + 6000;
    model.window_start = start;
    model.window_end = stop;
    keep_backlogged(stop, one, 1024, 1024, KEEP_FULL, 256);
    for (int d = 0; d < 2; d++) begin
      real rate = real'(model.window_bytes[d][CHANNEL]) / 8.0 / real'(stop - start);
      int in_use = (monitor[d].sent_class[CHANNEL] + monitor[d].sent_class[16 + CHANNEL] -
                    monitor[1-d].freed_advertised[CHANNEL] - monitor[1-d].freed_advertised[16 + CHANNEL]) % 256;
      $display("%s to %s channel %0d: TREADY low for %0d cycles with a beat presented, %0d bytes received and not yet at egress, %0d slots advertised as in use",
               die_name(d), die_name(1 - d), CHANNEL, source_stall_cycles[d][CHANNEL],
               monitor[d].channel_bytes[CHANNEL] - model.rx_bytes[d][CHANNEL], in_use < 0 ? in_use + 256 : in_use);
      result($sformatf("egress_beats_per_cycle_%s_to_%s", die_name(d), die_name(1 - d)), rate, "beats/cycle");
      if (rate < THRESHOLD)
        error($sformatf("%s to %s channel %0d delivered %0.3f beats per cycle, expected at least %0.2f", die_name(d),
                        die_name(1 - d), CHANNEL, rate, THRESHOLD));
    end
    drain(20000);
  endtask

  // a peer reset clears the credit state, so one channel regains its full
  // rate from the shared pool afterwards
  task automatic test_rate_after_reset();
    logic [N-1:0] one [2];

    one[0] = 16'(1 << 9);
    one[1] = 16'(1 << 9);
    set_ports(0, 100);
    keep_backlogged(cycle + 3000, one, 1024, 1024, KEEP_FULL, 256);
    reset_die(DIE_B, 40, 1'b1);
    wait_link(5000);
    model.link_returned();
    $display("cycle %0d: link ACTIVE again", cycle);
    test_one_channel_rate();
  endtask

  // last header offset of a tunnel segment that must not straddle: 53 minus its length
  function automatic int tunnel_last_offset(int kind);
    case (kind)
      0: return 47;
      1: return 43;
      2: return 47;
      default: return 51;
    endcase
  endfunction

  task automatic test_tunnel_offsets();
    logic [N-1:0] all [2];
    string kind_name [4] = '{"read request", "write request", "read response", "write response"};
    int count = 3000;

    all[0] = '1;
    all[1] = '1;
    set_ports(60, 100);
    for (int d = 0; d < 2; d++) begin
      axil_queued[d] = 1'b1;
      axil_delay_max[d] = 6;
      for (int i = 0; i < count; i++)
        axil_queue(d, stimulus.chance(50), {4'(d + 7), 16'(i), 12'(stimulus.range(0, 1023) * 4)},
                   32'(stimulus.next()));
    end
    fork
      begin
        while (axil_results[DIE_A].size() < count || axil_results[DIE_B].size() < count) begin
          keep_backlogged(cycle + 200, all, 1, 120, KEEP_RANDOM_LAST, 4);
          if (cycle > 150000) break;
        end
      end
      axil_wait(DIE_A, count, 150000);
      axil_wait(DIE_B, count, 150000);
    join
    for (int d = 0; d < 2; d++) begin
      foreach (axil_results[d][i]) expect_okay(d, axil_results[d][i]);
      check_far_order(d);
    end
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < 4; k++) begin
        string missing = "";
        int found = 0;
        for (int offset = 0; offset <= tunnel_last_offset(k); offset++) begin
          if (monitor[d].tunnel_header_at[k][offset] > 0) found++;
          else missing = {missing, $sformatf(" %0d", offset)};
        end
        for (int offset = tunnel_last_offset(k) + 1; offset < FLIT_PAYLOAD; offset++)
          if (monitor[d].tunnel_header_at[k][offset] > 0)
            error($sformatf("die %s sent a %s header at offset %0d", die_name(d), kind_name[k], offset));
        $display("die %s %s headers at %0d of %0d offsets", die_name(d), kind_name[k], found,
                 tunnel_last_offset(k) + 1);
        if (missing != "")
          error($sformatf("die %s sent no %s header at offsets%s", die_name(d), kind_name[k], missing));
      end
    end
    drain(40000);
  endtask

  task automatic test_link_restart(input int die);
    logic [N-1:0] all [2];
    logic [31:0] value;
    int waited = 0;

    all[0] = '1;
    all[1] = '1;
    set_ports(30, 80);
    keep_backlogged(cycle + 2000, all, 1, 300, KEEP_RANDOM_LAST, 24);

    // a read held at the far manager port when the restart is requested
    axil_queued[die] = 1'b1;
    axil_hold_next_read[1-die] = 3000;
    axil_queue(die, 1'b0, 32'h0005_0100, 32'h0);
    while (axil_served[1-die].size() == 0 && waited < 3000) begin
      keep_backlogged(cycle + 1, all, 1, 300, KEEP_RANDOM_LAST, 24);
      waited++;
    end
    if (axil_served[1-die].size() == 0) error("the held read never reached the far manager port");

    model.reset_event();
    $display("cycle %0d: die %s restarts its link", cycle, die_name(die));
    apb_write(die, REG_LINK_CTRL, 32'h2);
    apb_wait(die);
    waited = 0;
    while (link_state[die] == STATE_ACTIVE && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100) error($sformatf("die %s still ACTIVE 100 cycles after LINK_CTRL.RESTART", die_name(die)));
    axil_wait(die, 1, 2500);
    if (axil_results[die].size() == 1) expect_slverr(die, axil_results[die][0], 2500 + waited);
    wait_link(5000);
    model.link_returned();
    $display("cycle %0d: link ACTIVE again", cycle);

    // traffic and accesses after the restart
    axil_served[1-die].delete();
    axil_queue(die, 1'b0, 32'h0005_0200, 32'h0);
    axil_queue(die, 1'b1, 32'h0005_0204, 32'hCAFE_0005);
    keep_backlogged(cycle + 3000, all, 1, 300, KEEP_RANDOM_LAST, 24);
    axil_wait(die, 3, 4000);
    for (int i = 1; i < axil_results[die].size(); i++) expect_okay(die, axil_results[die][i]);
    drain(60000);

    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++)
        if (model.after_link[d][c] == 0)
          error($sformatf("%s to %s channel %0d: no packet sent after the link returned arrived", die_name(d),
                          die_name(1 - d), c));
    expect_count(1 - die, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 1, 1);
    apb_read(1 - die, REG_IRQ_STATUS, value);
    if (!value[6]) error($sformatf("die %s IRQ_STATUS 0x%03h lacks the peer reset bit", die_name(1 - die), value));
    expect_count(die, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 0, 0);
    expect_count(die, REG_CNT_TUNNEL_TIMEOUT, "CNT_TUNNEL_TIMEOUT", 0, 0);
  endtask

  // a good DATA flit from A whose only segment has a length over 56, then one with an unknown channel
  task automatic test_malformed_segment();
    localparam logic [11:0] REG_CNT_PROTO_ERROR = 12'h10C;
    logic [23:0] keep_field [2] = '{24'hFF_F81F, 24'hFF_FFE0};
    logic [23:0] set_field [2] = '{24'(60) << 5, 24'd20};
    logic [31:0] value;

    malformed_channel = 5;
    for (int round = 0; round < 2; round++) begin
      int waited = 0;
      malformed_keep = keep_field[round];
      malformed_set = set_field[round];
      malformed_armed[DIE_A] = 1'b1;
      push_packet(DIE_A, malformed_channel, make_packet(stimulus, 20, KEEP_FULL, 4'(round + 3)));
      while (malformed_armed[DIE_A] && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (malformed_armed[DIE_A]) begin
        error("no one-piece DATA flit with the packet was sent");
        finish_test();
      end
      // the receiver takes the rewritten segment as padding and never returns its credit
      foreach (model.expected[DIE_A][malformed_channel][i])
        model.expected[DIE_A][malformed_channel][i].may_lose = 1'b1;
      monitor[DIE_A].sent_class[malformed_class]--;
      repeat (200) @(posedge clk);
      expect_count(DIE_B, REG_CNT_PROTO_ERROR, "CNT_PROTO_ERROR", round + 1, round + 1);
    end
    apb_read(DIE_B, REG_IRQ_STATUS, value);
    if (!value[2]) error($sformatf("die B IRQ_STATUS 0x%03h lacks the protocol error bit", value));
    expect_count(DIE_B, REG_CNT_CRC_ERROR, "CNT_CRC_ERROR", 0, 0);
    expect_count(DIE_A, REG_CNT_REPLAY, "CNT_REPLAY", 0, 0);

    // the link carries on
    test_traffic('1, 4, 1, 300, KEEP_RANDOM_LAST);
    if (model.lost[DIE_A][malformed_channel] != 2)
      error($sformatf("%0d packets lost on channel %0d, expected the 2 rewritten ones",
                      model.lost[DIE_A][malformed_channel], malformed_channel));
  endtask

  // both sides resume with seen set after a retrain, and losing the first two INITs of one side
  // leaves the other waiting for the answer to its next INIT
  task automatic test_retrain_lost_init();
    logic [N-1:0] all [2];

    all[0] = '1;
    all[1] = '1;
    fork
      keep_backlogged(cycle + 6000, all, 1, 400, KEEP_RANDOM_LAST, 16);
      for (int round = 0; round < 2; round++) begin
        int die = round == 0 ? DIE_B : DIE_A;
        int corrupted_before = corrupted[die];
        repeat (2000) @(posedge clk);
        corrupt(die, 4, 2);
        $display("cycle %0d: forced retrain, the first two INIT flits from die %s lost", cycle, die_name(die));
        u_phy.force_retrain(40);
        wait_corrupted(die, corrupted_before + 2, 2000, "INIT flits");
        wait_link(1000);
      end
    join
    drain(40000);
    for (int d = 0; d < 2; d++) begin
      expect_count(d, REG_CNT_RETRAIN, "CNT_RETRAIN", 2, 2);
      expect_count(d, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 0, 0);
    end
  endtask

  // segments followed from the wire to the egress port, indexed by source die. A segment is
  // stored from the cycle its last byte is decoded until the beat with its last byte is taken
  typedef struct {
    int left;
    int wire_bytes;
    bit eop;
    longint seen;
  } tracked_segment_t;

  bit track_egress;
  bl_flit_monitor track_source [2];
  tracked_segment_t tracked [2][N][$];
  longint done_cycle [2][N][$];
  int done_wire [2][N][$];
  longint wire_to_egress_max;

  // die B's receive side, decoded only in the tests that count stored segments
  bl_flit_monitor rx_monitor;

  initial begin
    string name;
    if ($value$plusargs("test=%s", name) &&
        (name == "egress_share_15" || name == "egress_share_13" || name == "egress_wait_all" ||
         name == "egress_share_every_port"))
      rx_monitor = new("die B rx");
  end

  function automatic void segment_done(int d, int c, tracked_segment_t segment);
    done_cycle[d][c].push_back(cycle);
    done_wire[d][c].push_back(segment.wire_bytes);
    if (cycle - segment.seen > wire_to_egress_max) wire_to_egress_max = cycle - segment.seen;
  endfunction

  // a zero-length segment with eop ends on a TKEEP-zero TLAST beat, and one without eop has no beat
  function automatic void egress_segments(int d, int c, int bytes, bit null_last);
    bit null_used = 1'b0;
    while (tracked[d][c].size() > 0) begin
      if (tracked[d][c][0].left == 0) begin
        if (tracked[d][c][0].eop && (!null_last || null_used)) break;
        if (tracked[d][c][0].eop) null_used = 1'b1;
      end else begin
        int take;
        if (bytes == 0) break;
        take = bytes < tracked[d][c][0].left ? bytes : tracked[d][c][0].left;
        tracked[d][c][0].left -= take;
        bytes -= take;
        if (tracked[d][c][0].left > 0) break;
      end
      segment_done(d, c, tracked[d][c].pop_front());
    end
    if (bytes > 0 || (null_last && !null_used))
      error($sformatf("%s egress channel %0d: beat beyond the segments decoded from the wire", die_name(1 - d), c));
  endfunction

  // A sends 56-byte segments on one channel and short packets on the other 15. B's port of that
  // channel takes at least 7 beats in 8 cycles while more than two of its segments are stored, the
  // RX buffer's target for a backlogged port beside 15 busy ports (RX buffer, Verification).
  localparam int SHARE_STALL = 2500;
  localparam int SHARE_ROUNDS = 14;
  localparam int SHARE_ROUND_LIMIT = 6000;
  localparam int SHARE_STORED_OVER = 2;
  localparam int SHARE_TARGET_BEATS = 7;
  localparam int SHARE_TARGET_CYCLES = 8;
  localparam int SHARE_OTHER_READY = 60;

  // longest run without a beat on a ready port with a stored segment, interface specification,
  // Stream channels
  localparam int EGRESS_WAIT_BOUND = 128;
  localparam int WAIT_STALL = 3000;
  localparam int WAIT_RUN = 6000;

  // egress share and wait of die B's ports, with stored segments counted from B's receive side
  int share_channel = -1;
  longint share_cycles;
  longint share_beats;
  bit wait_watch;
  int wait_run [N];
  int wait_max;
  int wait_port;
  longint wait_end;

  function automatic void egress_watch();
    if (share_channel >= 0 && m_tready[DIE_B][share_channel] &&
        tracked[DIE_A][share_channel].size() > SHARE_STORED_OVER) begin
      share_cycles++;
      if (m_tvalid[DIE_B][share_channel]) share_beats++;
    end
    if (!wait_watch) return;
    for (int c = 0; c < N; c++) begin
      if (!m_tready[DIE_B][c] || tracked[DIE_A][c].size() == 0 || m_tvalid[DIE_B][c]) wait_run[c] = 0;
      else begin
        wait_run[c]++;
        if (wait_run[c] > wait_max) begin
          wait_max = wait_run[c];
          wait_port = c;
          wait_end = cycle;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rx_monitor != null) rx_monitor.sample(!rst_n[DIE_B], train_done[DIE_B], rx_valid[DIE_B] === 1'b1,
                                              rx_data[DIE_B]);
    if (track_egress) begin
      for (int d = 0; d < 2; d++) begin
        if (track_source[d] == null) continue;
        while (track_source[d].segment_log.size() > 0) begin
          wire_segment_t segment;
          segment = track_source[d].segment_log.pop_front();
          if (segment.channel < N)
            tracked[d][segment.channel].push_back('{left: segment.length, wire_bytes: segment.length + 3,
                                                    eop: segment.eop, seen: segment.cycle});
        end
      end
      egress_watch();
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++)
          if (m_tvalid[1-d][c] && m_tready[1-d][c])
            egress_segments(d, c, popcount8(m_tkeep[1-d][c]), m_tlast[1-d][c] && m_tkeep[1-d][c] == 8'h00);
    end
  end

  // The guarantee of the interface specification, Register map: a channel that stays eligible for
  // n consecutive periods of 256 cycles is granted at least (n - 1) x RATE wire bytes in them.
  // Windows are counted at the egress port, slide by one period and are not aligned with the
  // scheduler's periods, so each spans n + 1 periods, which hold n whole ones. Every segment granted
  // in them reaches the egress port within RATE_EGRESS_DELAY cycles with every port ready, so each
  // window is extended by that much.
  localparam int RATE_PERIOD = 256;
  localparam int RATE_WINDOW_PERIODS = 16;
  localparam int RATE_BOUND_PERIODS = RATE_WINDOW_PERIODS - 1;
  localparam int RATE_EGRESS_DELAY = 128;
  localparam int RATE_WINDOW = (RATE_WINDOW_PERIODS + 1) * RATE_PERIOD + RATE_EGRESS_DELAY;
  localparam int RATE_SETTLE = 4000;
  localparam int RATE_SPAN = 24000;

  function automatic void check_rate_windows(int d, int c, int rate, longint start, longint stop);
    longint bound = longint'(RATE_BOUND_PERIODS) * rate;
    longint worst = -1;
    longint worst_start = 0;
    int first = 0;
    int windows = 0;
    for (longint t = start; t + RATE_WINDOW - RATE_EGRESS_DELAY <= stop; t += RATE_PERIOD) begin
      longint bytes = 0;
      while (first < done_cycle[d][c].size() && done_cycle[d][c][first] < t) first++;
      for (int i = first; i < done_cycle[d][c].size() && done_cycle[d][c][i] < t + RATE_WINDOW; i++)
        bytes += done_wire[d][c][i];
      if (worst < 0 || bytes < worst) begin
        worst = bytes;
        worst_start = t;
      end
      windows++;
    end
    result($sformatf("rate_window_min_%s_to_%s_channel_%0d", die_name(d), die_name(1 - d), c), real'(worst),
           "wire_bytes");
    if (worst < bound)
      error($sformatf("%s to %s channel %0d: %0d wire bytes at egress in cycles %0d to %0d, expected at least %0d (%0d x RATE %0d), worst of %0d windows",
                      die_name(d), die_name(1 - d), c, worst, worst_start, worst_start + RATE_WINDOW, bound,
                      RATE_BOUND_PERIODS, rate, windows));
  endfunction

  // rated channels backlogged past the link rate
  task automatic test_rate_weights(input int channels, input int heavy_count, input int heavy, input int light);
    int rate [N];
    int sum = 0;
    logic [N-1:0] backlog [2];
    longint start;
    longint stop;

    set_ports(0, 100);
    for (int c = 0; c < N; c++) begin
      rate[c] = c < heavy_count ? heavy : c < channels ? light : 0;
      sum += rate[c];
    end
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < N; c++) apb_write(d, REG_RATE + 12'(4 * c), 32'(rate[c]));
      apb_check(d, REG_RATE_SUM, 32'(sum));
      apb_wait(d);
    end

    for (int d = 0; d < 2; d++) begin
      track_source[d] = monitor[d];
      monitor[d].record_segments = 1'b1;
    end
    track_egress = 1'b1;
    for (int c = 0; c < N; c++) begin
      backlog[0][c] = c < channels;
      backlog[1][c] = c < channels;
    end
    // packets of 4 to 60 beats, random TKEEP on the last
    start = cycle + RATE_SETTLE;
    stop = start + RATE_SPAN;
    keep_backlogged(stop, backlog, 25, 480, KEEP_RANDOM_LAST, 64);
    repeat (RATE_EGRESS_DELAY) @(posedge clk);

    $display("longest time from the wire to the egress port: %0d cycles", wire_to_egress_max);
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < channels; c++) check_rate_windows(d, c, rate[c], start, stop);
    drain(60000);
  endtask

  // reserved credit is spent before pool credit: B's port 15 never frees a slot, so the first four
  // segments of channel 15 take its four reserved credits and the next ones take pool credit
  localparam int RESERVED_CHANNEL = 15;
  localparam int RESERVED_DEFAULT = 4;
  int reserved_lengths [6] = '{16, 24, 20, 40, 12, 32};

  task automatic reserved_first_setup();
    sink_stall[DIE_B][RESERVED_CHANNEL] = 1'b1;
    monitor[DIE_A].record_segments = 1'b1;
    foreach (reserved_lengths[i])
      push_packet(DIE_A, RESERVED_CHANNEL, make_packet(stimulus, reserved_lengths[i], KEEP_FULL,
                                                       4'(stimulus.range(0, 15))));
  endtask

  function automatic int pool_count(wire_segment_t seen [$], int limit);
    int count = 0;
    for (int i = 0; i < limit; i++) count += int'(seen[i].pool);
    return count;
  endfunction

  task automatic test_reserved_first();
    wire_segment_t seen [$];
    string bits = "";
    int waited = 0;

    while (seen.size() < $size(reserved_lengths) && waited < 3000) begin
      while (monitor[DIE_A].segment_log.size() > 0) begin
        wire_segment_t segment = monitor[DIE_A].segment_log.pop_front();
        if (segment.channel == RESERVED_CHANNEL) seen.push_back(segment);
      end
      @(posedge clk);
      waited++;
    end
    foreach (seen[i]) bits = {bits, $sformatf(" %0d", seen[i].pool)};
    if (monitor[DIE_B].freed_advertised[RESERVED_CHANNEL] != 0 ||
        monitor[DIE_B].freed_advertised[N + RESERVED_CHANNEL] != 0)
      error($sformatf("die B advertised freed slots of channel %0d with its egress port stalled", RESERVED_CHANNEL));
    $display("die A channel %0d segments, pool bit in wire order:%s", RESERVED_CHANNEL, bits);
    if (seen.size() < $size(reserved_lengths))
      error($sformatf("die A sent %0d segments on channel %0d within 3000 cycles, expected %0d", seen.size(),
                      RESERVED_CHANNEL, $size(reserved_lengths)));
    foreach (seen[i]) begin
      bit expected_pool = i >= RESERVED_DEFAULT;
      if (seen[i].length != reserved_lengths[i])
        error($sformatf("die A channel %0d segment %0d has %0d bytes, expected %0d", RESERVED_CHANNEL, i + 1,
                        seen[i].length, reserved_lengths[i]));
      if (seen[i].pool != expected_pool) begin
        error($sformatf("die A channel %0d segment %0d (%0d bytes) sent with pool bit %0d, expected %0d: %0d of %0d reserved credits were in use and none freed",
                        RESERVED_CHANNEL, i + 1, seen[i].length, seen[i].pool, expected_pool,
                        i - pool_count(seen, i), RESERVED_DEFAULT));
        break;
      end
    end
    monitor[DIE_A].record_segments = 1'b0;
    sink_stall[DIE_B][RESERVED_CHANNEL] = 1'b0;
    drain(20000);
  endtask

  longint feed_stop;

  task automatic share_feed(input int channel, input int min_length, input int max_length);
    while (cycle < feed_stop) begin
      for (int c = 0; c < N; c++) begin
        if (c == channel) begin
          if (queued_beats(DIE_A, c) < 256) add_packet(DIE_A, c, min_length, max_length, KEEP_FULL);
        end else if (queued_beats(DIE_A, c) < 24) begin
          add_packet(DIE_A, c, 1, 96, KEEP_RANDOM_LAST);
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic share_setup();
    set_ports(0, 100);
    track_source[DIE_A] = rx_monitor;
    rx_monitor.record_segments = 1'b1;
    track_egress = 1'b1;
  endtask

  task automatic test_egress_share(input int channel);
    real share;
    real target = real'(SHARE_TARGET_BEATS) / real'(SHARE_TARGET_CYCLES);

    share_setup();
    for (int c = 0; c < N; c++) if (c != channel) sink_ready_percent[DIE_B][c] = SHARE_OTHER_READY;
    feed_stop = 64'h7fff_ffff_ffff_ffff;
    fork
      share_feed(channel, 1008, 1008);
    join_none
    for (int round = 0; round < SHARE_ROUNDS; round++) begin
      int waited = 0;
      sink_stall[DIE_B][channel] = 1'b1;
      repeat (SHARE_STALL) @(posedge clk);
      $display("cycle %0d: round %0d, port %0d ready with %0d segments stored", cycle, round, channel,
               tracked[DIE_A][channel].size());
      sink_stall[DIE_B][channel] = 1'b0;
      share_channel = channel;
      while (tracked[DIE_A][channel].size() > SHARE_STORED_OVER && waited < SHARE_ROUND_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      share_channel = -1;
    end
    feed_stop = cycle;
    for (int c = 0; c < N; c++) sink_ready_percent[DIE_B][c] = 100;

    share = share_cycles == 0 ? 0.0 : real'(share_beats) / real'(share_cycles);
    result($sformatf("egress_share_channel_%0d", channel), share, "beats/cycle");
    if (share_cycles == 0)
      error($sformatf("B egress port %0d never had more than %0d segments stored while ready", channel,
                      SHARE_STORED_OVER));
    else if (share_beats * SHARE_TARGET_CYCLES < share_cycles * SHARE_TARGET_BEATS)
      error($sformatf("B egress port %0d took %0d beats in %0d cycles with more than %0d of its segments stored (%0.3f beats per cycle), expected at least %0.3f (%0d in %0d)",
                      channel, share_beats, share_cycles, SHARE_STORED_OVER, share, target, SHARE_TARGET_BEATS,
                      SHARE_TARGET_CYCLES));
    drain(60000);
  endtask

  // Every port in turn with the rounds of egress_share_15, a fixed ready time and 56 to 64 beat
  // packets. Each port is held to a floor of 0.63 beats per cycle, and the 7-in-8 target stays with
  // egress_share_15 and egress_share_13.
  localparam int SWEEP_READY = 400;
  localparam int SWEEP_MIN_LENGTH = 448;
  localparam int SWEEP_MAX_LENGTH = 512;
  localparam int SWEEP_FLOOR_BEATS = 63;
  localparam int SWEEP_FLOOR_CYCLES = 100;

  task automatic test_egress_share_every_port();
    string below = "";
    real floor = real'(SWEEP_FLOOR_BEATS) / real'(SWEEP_FLOOR_CYCLES);

    share_setup();
    wait_watch = 1'b1;
    for (int channel = 0; channel < N; channel++) begin
      real share;

      share_beats = 0;
      share_cycles = 0;
      for (int c = 0; c < N; c++) if (c != channel) sink_ready_percent[DIE_B][c] = SHARE_OTHER_READY;
      feed_stop = 64'h7fff_ffff_ffff_ffff;
      fork
        share_feed(channel, SWEEP_MIN_LENGTH, SWEEP_MAX_LENGTH);
      join_none

      // stall, then a fixed ready time
      for (int round = 0; round < SHARE_ROUNDS; round++) begin
        sink_stall[DIE_B][channel] = 1'b1;
        repeat (SHARE_STALL) @(posedge clk);
        $display("cycle %0d: port %0d round %0d, ready with %0d segments stored", cycle, channel, round,
                 tracked[DIE_A][channel].size());
        if (tracked[DIE_A][channel].size() <= SHARE_STORED_OVER)
          error($sformatf("B egress port %0d had %0d segments stored after a stall of %0d cycles in round %0d, expected more than %0d",
                          channel, tracked[DIE_A][channel].size(), SHARE_STALL, round, SHARE_STORED_OVER));
        sink_stall[DIE_B][channel] = 1'b0;
        share_channel = channel;
        repeat (SWEEP_READY) @(posedge clk);
        share_channel = -1;
      end
      feed_stop = cycle;
      for (int c = 0; c < N; c++) sink_ready_percent[DIE_B][c] = 100;

      share = share_cycles == 0 ? 0.0 : real'(share_beats) / real'(share_cycles);
      result($sformatf("egress_share_channel_%0d", channel), share, "beats/cycle");
      $display("port %0d: %0d beats in %0d cycles with more than %0d segments stored, %0.3f beats per cycle",
               channel, share_beats, share_cycles, SHARE_STORED_OVER, share);
      if (share_cycles == 0 || share_beats * SWEEP_FLOOR_CYCLES < share_cycles * SWEEP_FLOOR_BEATS) begin
        if (below != "") below = {below, ", "};
        below = {below, $sformatf("port %0d %0d beats in %0d cycles (%0.3f)", channel, share_beats, share_cycles,
                                  share)};
      end
      drain(60000);
    end
    wait_watch = 1'b0;

    result("egress_wait_max", real'(wait_max), "cycles");
    if (below != "")
      error($sformatf("seed %0d, B egress ports under the floor of %0.2f beats per cycle with more than %0d of their segments stored: %s",
                      seed, floor, SHARE_STORED_OVER, below));
    if (wait_max > EGRESS_WAIT_BOUND)
      error($sformatf("B egress port %0d was ready with a stored segment and took no beat for %0d cycles (cycles %0d to %0d), bound %0d",
                      wait_port, wait_max, wait_end - wait_max + 1, wait_end, EGRESS_WAIT_BOUND));
  endtask

  task automatic test_egress_wait_all();
    longint start;
    share_setup();
    feed_stop = cycle + WAIT_STALL + WAIT_RUN;
    fork
      share_feed(15, 1008, 1008);
    join_none
    for (int c = 0; c < N; c++) sink_stall[DIE_B][c] = 1'b1;
    repeat (WAIT_STALL) @(posedge clk);
    for (int c = 0; c < N; c++) sink_stall[DIE_B][c] = 1'b0;
    start = cycle;
    wait_watch = 1'b1;
    drain(60000);
    wait_watch = 1'b0;
    result("egress_wait_max", real'(wait_max), "cycles");
    if (wait_max > EGRESS_WAIT_BOUND)
      error($sformatf("B egress port %0d was ready with a stored segment and took no beat for %0d cycles (cycles %0d to %0d, %0d after the ports became ready), bound %0d",
                      wait_port, wait_max, wait_end - wait_max + 1, wait_end, wait_end - wait_max + 1 - start,
                      EGRESS_WAIT_BOUND));
  endtask

  // subordinate port with W held until the read after it has returned

  localparam int HOLD_W_TIMEOUT = 200;
  localparam int HOLD_W_WATCHDOG = 1000;

  task automatic test_tunnel_hold_w(input int pairs);
    logic [31:0] base = 32'h0008_0000 + 32'(pairs << 12);
    axil_access_t reads [$];
    axil_access_t writes [$];
    axil_access_t far [$];

    apb_write(DIE_A, REG_TUNNEL_TIMEOUT, 32'(HOLD_W_TIMEOUT));
    apb_wait(DIE_A);
    axil_delay_max[DIE_B] = 0;
    axil_served[DIE_B].delete();
    g_die[0].u_axil_manager.hold_w_run(pairs, base);
    $display("cycle %0d: die A raises %0d write addresses, each followed by a read two cycles later, and holds each W until its read has returned",
             cycle, pairs);

    // cycle watchdog: some B or R within every HOLD_W_WATCHDOG cycles
    while (g_die[0].u_axil_manager.hold_active) begin
      @(posedge clk);
      if (cycle - g_die[0].u_axil_manager.hold_progress_cycle > HOLD_W_WATCHDOG) begin
        error($sformatf({"die A AXI4-Lite port stuck with W held: no B or R for %0d cycles since cycle %0d, ",
                         "%0d of %0d write addresses and %0d of %0d read addresses taken, %0d R and %0d B ",
                         "returned, %0d W sent"}, HOLD_W_WATCHDOG, g_die[0].u_axil_manager.hold_progress_cycle,
                        g_die[0].u_axil_manager.hold_aw_taken, pairs, g_die[0].u_axil_manager.hold_ar_taken,
                        pairs, g_die[0].u_axil_manager.hold_r_taken, g_die[0].u_axil_manager.hold_b_taken,
                        g_die[0].u_axil_manager.hold_w_taken));
        finish_test();
      end
    end
    $display("cycle %0d: every access ended, at most %0d write addresses were taken with their data held", cycle,
             g_die[0].u_axil_manager.hold_without_data_max);

    foreach (axil_results[DIE_A][i]) begin
      if (axil_results[DIE_A][i].write) writes.push_back(axil_results[DIE_A][i]);
      else reads.push_back(axil_results[DIE_A][i]);
    end
    if (reads.size() != pairs || writes.size() != pairs)
      error($sformatf("die A: %0d reads and %0d writes ended, expected %0d of each", reads.size(), writes.size(),
                      pairs));

    // the far response or SLVERR after the access's own timeout
    foreach (axil_results[DIE_A][i]) begin
      axil_access_t access = axil_results[DIE_A][i];
      longint taken = access.done_cycle - access.queued_cycle;
      $display("%s: response %b after %0d cycles (address at %0d, queued at %0d, ended at %0d)",
               access_name(DIE_A, access), access.response, taken, access.address_cycle, access.queued_cycle,
               access.done_cycle);
      if (access.response == 2'b00) expect_okay(DIE_A, access);
      else begin
        expect_slverr(DIE_A, access, HOLD_W_TIMEOUT + 64);
        if (taken < HOLD_W_TIMEOUT)
          error($sformatf("%s: SLVERR %0d cycles after it was queued, before its timeout of %0d",
                          access_name(DIE_A, access), taken, HOLD_W_TIMEOUT));
      end
    end

    // the far manager port issues each access that ended OKAY, once, and read k before write k
    far = axil_served[DIE_B];
    foreach (axil_results[DIE_A][i]) begin
      int found = 0;
      foreach (far[k]) begin
        if (far[k].address != axil_results[DIE_A][i].address || far[k].write != axil_results[DIE_A][i].write) continue;
        found++;
        if (far[k].write && far[k].data !== axil_results[DIE_A][i].data)
          error($sformatf("%s arrived with data 0x%08h, sent 0x%08h", access_name(DIE_A, axil_results[DIE_A][i]),
                          far[k].data, axil_results[DIE_A][i].data));
      end
      if (found > 1)
        error($sformatf("%s issued %0d times on die B's manager port", access_name(DIE_A, axil_results[DIE_A][i]),
                        found));
      if (found == 0 && axil_results[DIE_A][i].response == 2'b00)
        error($sformatf("%s ended OKAY but die B never issued it", access_name(DIE_A, axil_results[DIE_A][i])));
    end
    if (far.size() > 2 * pairs) error($sformatf("die B issued %0d accesses for %0d sent", far.size(), 2 * pairs));
    for (int i = 0; i < far.size(); i++)
      for (int j = i + 1; j < far.size(); j++)
        if (far[i].write && !far[j].write && far[j].address == far[i].address + 32'd8)
          error($sformatf("die B issued the write to 0x%08h before the read of 0x%08h whose R released its data",
                          far[i].address, far[j].address));
    drain(2000);
  endtask

  // one-cycle reset of each die in turn under traffic

  task automatic test_reset_one_cycle();
    logic [N-1:0] all [2];
    int first = DIE_A;

    void'($value$plusargs("first_reset_die=%d", first));
    all[0] = '1;
    all[1] = '1;
    set_ports(30, 80);
    for (int phase = 0; phase < 2; phase++) begin
      int die = phase == 0 ? first : 1 - first;
      keep_backlogged(cycle + 2000, all, 1, 300, KEEP_RANDOM_LAST, 24);
      reset_die(die, 1, 1'b1);
      wait_link(5000);
      model.link_returned();
      $display("cycle %0d: link ACTIVE again", cycle);
      keep_backlogged(cycle + 2000, all, 1, 300, KEEP_RANDOM_LAST, 24);
      drain(60000);
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++)
          if (model.after_link[d][c] == 0)
            error($sformatf("%s to %s channel %0d: no packet sent after the link returned arrived", die_name(d),
                            die_name(1 - d), c));
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < N; c++) model.after_link[d][c] = 0;
      expect_count(1 - die, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 1, 1);
      expect_count(die, REG_CNT_PEER_RESET, "CNT_PEER_RESET", 0, 0);
    end
  endtask

  // the close beat of a packet cut by a restart, with the next packet already behind it

  // the rest of a packet cut by a restart is taken and dropped while the link is down

  task automatic test_restart_discard();
    localparam int CHANNEL = 6;
    localparam int DOWN = 1500;
    beat_queue_t packet;
    int waited = 0;
    int blocked = 0;
    longint taken_cycle = -1;
    longint active_cycle = -1;

    set_ports(0, 100);
    sink_stall[DIE_B][CHANNEL] = 1'b1;

    // longer than the reserved and pool credit and the segment buffer region hold
    packet = make_packet(stimulus, 4000, KEEP_FULL, 4'd5);
    push_packet(DIE_A, CHANNEL, packet);
    while (blocked < 200 && waited < 20000) begin
      @(posedge clk);
      waited++;
      blocked = (s_tvalid[DIE_A][CHANNEL] && !s_tready[DIE_A][CHANNEL]) ? blocked + 1 : 0;
    end
    if (blocked < 200)
      error($sformatf("case not reached: die A ingress port %0d never stayed blocked for 200 cycles", CHANNEL));
    $display("cycle %0d: die A ingress port %0d blocked inside the packet with %0d beats left", cycle, CHANNEL,
             queued_beats(DIE_A, CHANNEL));

    model.reset_event();
    $display("cycle %0d: die A restarts its link and the PHY stays untrained for %0d cycles", cycle, DOWN);
    apb_write(DIE_A, REG_LINK_CTRL, 32'h2);
    apb_wait(DIE_A);
    u_phy.force_retrain(DOWN);
    waited = 0;
    while (link_state[DIE_A] == STATE_ACTIVE && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100) error("die A still ACTIVE 100 cycles after LINK_CTRL.RESTART");

    waited = 0;
    while (active_cycle < 0 && waited < DOWN + 5000) begin
      @(posedge clk);
      waited++;
      if (taken_cycle < 0 && queued_beats(DIE_A, CHANNEL) == 0 && !s_tvalid[DIE_A][CHANNEL]) taken_cycle = cycle;
      if (link_state[DIE_A] == STATE_ACTIVE && link_state[DIE_B] == STATE_ACTIVE) active_cycle = cycle;
    end
    if (active_cycle < 0) error("the link did not return after the restart");
    else if (taken_cycle < 0)
      error($sformatf("die A ingress port %0d still held %0d beats of the cut packet when the link returned at cycle %0d",
                      CHANNEL, queued_beats(DIE_A, CHANNEL), active_cycle));
    else $display("cycle %0d: the rest of the cut packet was taken, link ACTIVE at cycle %0d", taken_cycle, active_cycle);
    model.link_returned();

    sink_stall[DIE_B][CHANNEL] = 1'b0;
    push_packet(DIE_A, CHANNEL, make_packet(stimulus, 200, KEEP_FULL, 4'd7));
    drain(20000);
  endtask

  task automatic test_close_beat_tuser();
    localparam int CHANNEL = 11;
    localparam logic [3:0] CUT_USER = 4'd9;
    localparam logic [3:0] NEXT_USER = 4'd3;
    beat_queue_t packet;
    beat_queue_t first;
    beat_queue_t rest;
    longint bytes_before;
    longint close_cycle = -1;
    logic [3:0] close_user;
    int waited = 0;
    bit done = 1'b0;

    set_ports(0, 100);

    // seven full beats of a packet with TUSER 9: one 56-byte segment, with no TLAST yet
    packet = make_packet(stimulus, 72, KEEP_FULL, CUT_USER);
    foreach (packet[i]) begin
      if (i < 7) first.push_back(packet[i]);
      else rest.push_back(packet[i]);
    end
    push_packet(DIE_A, CHANNEL, first);
    while (model.rx_data[DIE_A][CHANNEL].size() < 24 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    sink_stall[DIE_B][CHANNEL] = 1'b1;
    repeat (40) @(posedge clk);
    $display("cycle %0d: die B egress port %0d stalled after %0d bytes of the packet with TUSER %0d, TVALID %b",
             cycle, CHANNEL, model.rx_data[DIE_A][CHANNEL].size(), CUT_USER, m_tvalid[DIE_B][CHANNEL]);
    if (!m_tvalid[DIE_B][CHANNEL] || !model.rx_active[DIE_A][CHANNEL] || model.rx_data[DIE_A][CHANNEL].size() >= 56)
      error($sformatf("case not reached: die B egress port %0d is not holding a beat inside the packet (TVALID %b, %0d bytes delivered)",
                      CHANNEL, m_tvalid[DIE_B][CHANNEL], model.rx_data[DIE_A][CHANNEL].size()));

    fork
      // the first TKEEP-zero TLAST beat taken at the port from here on
      while (!done) begin
        @(posedge clk);
        if (close_cycle < 0 && m_tvalid[DIE_B][CHANNEL] && m_tready[DIE_B][CHANNEL] && m_tlast[DIE_B][CHANNEL] &&
            m_tkeep[DIE_B][CHANNEL] == 8'h00) begin
          close_cycle = cycle;
          close_user = m_tuser[DIE_B][CHANNEL];
        end
      end
      begin
        model.reset_event();
        $display("cycle %0d: die A restarts its link", cycle);
        apb_write(DIE_A, REG_LINK_CTRL, 32'h2);
        apb_wait(DIE_A);
        // the rest of the cut packet ends it at A's ingress
        push_packet(DIE_A, CHANNEL, rest);
        waited = 0;
        while (link_state[DIE_A] == STATE_ACTIVE && waited < 100) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 100) error("die A still ACTIVE 100 cycles after LINK_CTRL.RESTART");
        wait_link(5000);
        model.link_returned();
        $display("cycle %0d: link ACTIVE again", cycle);

        bytes_before = monitor[DIE_A].channel_bytes[CHANNEL];
        push_packet(DIE_A, CHANNEL, make_packet(stimulus, 100, KEEP_FULL, NEXT_USER));
        waited = 0;
        while (monitor[DIE_A].channel_bytes[CHANNEL] == bytes_before && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        if (monitor[DIE_A].channel_bytes[CHANNEL] == bytes_before)
          error($sformatf("die A sent no segment of channel %0d after the restart", CHANNEL));
        repeat (phy_latency[DIE_A] + 40) @(posedge clk);
        $display("cycle %0d: first segment of the packet with TUSER %0d arrived at die B, port %0d released", cycle,
                 NEXT_USER, CHANNEL);
        sink_stall[DIE_B][CHANNEL] = 1'b0;
        drain(20000);
        done = 1'b1;
      end
    join
    if (close_cycle < 0)
      error($sformatf("die B egress port %0d gave no TKEEP-zero TLAST beat for the packet cut by the restart", CHANNEL));
    else if (close_user !== CUT_USER)
      error($sformatf("die B egress port %0d: the TKEEP-zero TLAST beat that closes the cut packet (cycle %0d) has TUSER %0d, expected %0d",
                      CHANNEL, close_cycle, close_user, CUT_USER));
    else $display("cycle %0d: close beat with TUSER %0d", close_cycle, close_user);
  endtask

  // APB read with wait states and PWDATA moving in each

  task automatic test_apb_read_pwdata();
    localparam int CHANNEL = 3;
    logic [31:0] rate [2] = '{32'd1234, 32'd777};

    for (int d = 0; d < 2; d++) begin
      apb_write(d, REG_RATE + 12'(4 * CHANNEL), rate[d]);
      apb_wait(d);
    end
    g_die[0].u_apb.read_pwdata_noise = 1'b1;
    g_die[1].u_apb.read_pwdata_noise = 1'b1;
    for (int d = 0; d < 2; d++) begin
      apb_check(d, REG_RATE + 12'(4 * CHANNEL), rate[d]);
      apb_wait(d);
    end
    g_die[0].u_apb.read_pwdata_noise = 1'b0;
    g_die[1].u_apb.read_pwdata_noise = 1'b0;
    $display("RATE[%0d] reads saw %0d and %0d wait states", CHANNEL, g_die[0].u_apb.noise_wait_states,
             g_die[1].u_apb.noise_wait_states);
    if (g_die[0].u_apb.noise_wait_states == 0 || g_die[1].u_apb.noise_wait_states == 0)
      error("a read of RATE had no wait state, so PWDATA never moved");
    for (int d = 0; d < 2; d++) begin
      apb_write(d, REG_RATE + 12'(4 * CHANNEL), 32'h0);
      apb_check(d, REG_RATE_SUM, 32'h0);
      apb_wait(d);
    end
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++) add_packet(d, c, 1, 100, KEEP_FULL);
    drain(20000);
  endtask

  // tunnel requests on the raw transmit wire of die A, every valid beat included. A request is
  // found by its segment header, flag byte and address.

  localparam int REQUEST_CHANNEL = 16;

  function automatic logic [23:0] request_header(bit write);
    logic [23:0] header = '0;
    header[4:0] = 5'(REQUEST_CHANNEL);
    header[10:5] = write ? 6'd10 : 6'd6;
    header[11] = 1'b1;
    header[12] = 1'b1;
    return header;
  endfunction

  bit wire_watch;
  bit wire_beat0;
  logic [255:0] wire_previous;
  logic [31:0] watch_write_address;
  logic [31:0] watch_read_address;
  longint watch_write_cycle;
  logic [7:0] watch_write_tag;
  longint watch_read_cycle;
  longint watch_tag_cycle;
  longint watch_fall_cycle;
  int watch_down;

  // at the falling edge, the beat shown is the one the PHY samples at the next rising edge
  always @(negedge clk) begin
    if (wire_watch && tx_valid[DIE_A]) begin
      logic [511:0] window;
      bit beat0;
      window = {tx_data[DIE_A], wire_previous};
      beat0 = !wire_beat0;
      for (int p = 0; p + 10 <= 64; p++) begin
        logic [79:0] bytes;
        bytes = window[8*p+:80];
        if (bytes[23:0] == request_header(1'b1) && bytes[39:32] == 8'hF1 && bytes[71:40] == watch_write_address &&
            watch_write_cycle < 0) begin
          watch_write_cycle = cycle + 1;
          watch_write_tag = bytes[31:24];
          $display("cycle %0d: the write's request (tag %0d) is on die A's wire", watch_write_cycle, watch_write_tag);
        end
        if (bytes[23:0] == request_header(1'b0) && bytes[39:32] == 8'h00 && bytes[71:40] == watch_read_address &&
            watch_read_cycle < 0) begin
          watch_read_cycle = cycle + 1;
          $display("cycle %0d: the read's request (tag %0d) is on die A's wire", watch_read_cycle, bytes[31:24]);
          if (watch_fall_cycle >= 0)
            error($sformatf("the read's request, withdrawn at its timeout, is on die A's wire at cycle %0d, train_done fell at cycle %0d",
                            watch_read_cycle, watch_fall_cycle));
        end
        if (bytes[23:0] == request_header(1'b0) && watch_write_cycle >= 0 && bytes[31:24] == watch_write_tag + 8'd1 &&
            bytes[39:32] == 8'h00 && watch_tag_cycle < 0) begin
          watch_tag_cycle = cycle + 1;
          if (watch_fall_cycle >= 0 && watch_tag_cycle != watch_read_cycle)
            error($sformatf("a read request with the withdrawn read's tag %0d is on die A's wire at cycle %0d",
                            bytes[31:24], watch_tag_cycle));
        end
      end
      // train_done falls once the flit that carries the write's request has left
      if (!beat0 && watch_write_cycle >= 0 && watch_fall_cycle < 0) begin
        u_phy.force_retrain(watch_down);
        watch_fall_cycle = cycle + 1;
      end
      wire_beat0 = beat0;
      wire_previous = tx_data[DIE_A];
    end else if (wire_watch) begin
      wire_beat0 = 1'b0;
    end
  end

  task automatic test_tunnel_withdraw();
    localparam int TIMEOUT = 409;
    logic [N-1:0] all [2];
    logic [1:0] write_response;
    logic [1:0] read_response;
    logic [31:0] read_data;
    bit write_timed_out;
    bit read_timed_out;
    longint start;
    longint write_done = -1;
    longint read_done = -1;
    longint active_cycle;

    apb_write(DIE_A, REG_TUNNEL_TIMEOUT, 32'(TIMEOUT));
    apb_wait(DIE_A);
    axil_delay_max[DIE_B] = 20;
    axil_served[DIE_B].delete();
    all[0] = '1;
    all[1] = '1;
    set_ports(50, 80);
    watch_write_address = 32'h0009_0A00;
    watch_read_address = 32'h0009_0A04;
    watch_write_cycle = -1;
    watch_read_cycle = -1;
    watch_tag_cycle = -1;
    watch_fall_cycle = -1;
    watch_down = 860;
    wire_beat0 = 1'b0;

    fork
      keep_backlogged(cycle + 4000, all, 1, 200, KEEP_RANDOM_LAST, 8);
      begin
        repeat (500) @(posedge clk);
        wire_watch = 1'b1;
        start = cycle;
        $display("cycle %0d: die A queues a write and then a read", start);
        fork
          begin
            g_die[0].u_axil_manager.write(watch_write_address, 32'hCAFE_0409, 4000, write_response, write_timed_out);
            write_done = cycle;
          end
          begin
            @(posedge clk);
            g_die[0].u_axil_manager.read(watch_read_address, 4000, read_data, read_response, read_timed_out);
            read_done = cycle;
          end
        join
        wait_link(5000);
        active_cycle = cycle;
        $display("cycle %0d: link ACTIVE again", active_cycle);
        repeat (1500) @(posedge clk);
        wire_watch = 1'b0;
      end
    join
    drain(20000);

    $display("write ended at cycle %0d with %b, read at cycle %0d with %b (from cycle %0d), train_done fell at cycle %0d",
             write_done, write_response, read_done, read_response, start, watch_fall_cycle);
    if (watch_write_cycle < 0 || watch_fall_cycle < 0)
      error("case not reached: the write's request never went on the wire");
    else if (watch_read_cycle >= 0 && watch_read_cycle <= watch_fall_cycle)
      error($sformatf("case not reached: the read's request was on the wire at cycle %0d, before train_done fell at cycle %0d",
                      watch_read_cycle, watch_fall_cycle));
    if (read_timed_out) error("the read got no response");
    else if (read_response != 2'b10 || read_data !== 32'h0)
      error($sformatf("the read ended with response %b data 0x%08h, expected SLVERR and zero after its timeout",
                      read_response, read_data));
    else if (read_done - start < TIMEOUT || read_done - start > TIMEOUT + 64)
      error($sformatf("the read ended with SLVERR %0d cycles after it was issued, expected %0d to %0d", read_done - start,
                      TIMEOUT, TIMEOUT + 64));
    if (write_timed_out) error("the write got no response");
    foreach (axil_served[DIE_B][i])
      if (!axil_served[DIE_B][i].write)
        error($sformatf("die B issued a read of 0x%08h on its manager port at cycle %0d, the withdrawn read",
                        axil_served[DIE_B][i].address, axil_served[DIE_B][i].done_cycle));

    // the tunnel works afterwards
    axil_queued[DIE_A] = 1'b1;
    axil_queue(DIE_A, 1'b0, 32'h0009_0B00, 32'h0);
    axil_queue(DIE_A, 1'b1, 32'h0009_0B04, 32'hCAFE_0410);
    axil_wait(DIE_A, 2, 3000);
    foreach (axil_results[DIE_A][i]) expect_okay(DIE_A, axil_results[DIE_A][i]);
    expect_count(DIE_A, REG_CNT_TUNNEL_TIMEOUT, "CNT_TUNNEL_TIMEOUT", 2, 2);
  endtask

  // tunnel accesses on both dies under training drops placed at a sweep of cycles after an acceptance

  localparam int DROP_TIMEOUT = 305;
  localparam int DROP_DOWN = 1000;
  localparam int DROP_ROUNDS = 64;
  localparam int DROP_SPAN = 16;

  bit drop_issuing;
  longint drop_falls [$];
  bit drop_streams;
  int drop_pushed [2];

  function automatic void drop_top_up(int die);
    if (!drop_issuing || axil_requests[die].size() >= 2) return;
    axil_queue(die, stimulus.chance(50), 32'h00A0_0000 | (32'(die) << 16) | 32'(4 * drop_pushed[die]),
               32'(stimulus.next()));
    drop_pushed[die]++;
  endfunction

  task automatic drop_traffic();
    while (drop_streams || drop_issuing) begin
      for (int d = 0; d < 2; d++) begin
        drop_top_up(d);
        if (drop_streams)
          for (int c = 0; c < N; c++) if (queued_beats(d, c) < 8) add_packet(d, c, 1, 200, KEEP_RANDOM_LAST);
      end
      @(posedge clk);
    end
  endtask

  always @(posedge clk) if (drop_streams && $fell(train_done[DIE_A])) drop_falls.push_back(cycle);

  task automatic drop_wait_accept(input int die);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(s_arvalid[die] && s_arready[die]) && !(s_awvalid[die] && s_awready[die]) &&
               !(s_wvalid[die] && s_wready[die]) && waited < 3000);
    if (waited >= 3000) error($sformatf("die %s accepted no tunnel access in 3000 cycles", die_name(die)));
  endtask

  // every access of one die against its requests on that die's wire and the far manager port
  function automatic void drop_check(int die);
    string near = die_name(die);
    string far_die = die_name(1 - die);
    axil_access_t accepted [$];
    axil_access_t far [$];
    wire_request_t on_wire [logic [31:0]];
    int index_of [logic [31:0]];
    int far_count [logic [31:0]];
    longint far_cycle [logic [31:0]];
    int last_far = -1;
    int tag_base = -1;
    int withdrawn = 0;
    int sent_late = 0;

    accepted = axil_results[die];
    accepted.sort() with (2 * item.queued_cycle + (item.write ? 0 : 1));
    foreach (accepted[i]) index_of[accepted[i].address] = i;

    foreach (monitor[die].request_log[i]) begin
      wire_request_t request = monitor[die].request_log[i];
      if (on_wire.exists(request.address))
        error($sformatf("seed %0d die %s: request for 0x%08h in two new DATA flits, seq %0d at cycle %0d and seq %0d at cycle %0d",
                        seed, near, request.address, on_wire[request.address].seq, on_wire[request.address].cycle,
                        request.seq, request.cycle));
      else if (!index_of.exists(request.address))
        error($sformatf("seed %0d die %s: request tag %0d for 0x%08h on the wire at cycle %0d, no such access accepted",
                        seed, near, request.tag, request.address, request.cycle));
      else begin
        on_wire[request.address] = request;
        if (tag_base < 0) tag_base = int'(request.tag - 8'(index_of[request.address]));
      end
    end

    far = axil_served[1 - die];
    foreach (far[i]) begin
      if (!index_of.exists(far[i].address)) begin
        error($sformatf("seed %0d die %s issued a %s of 0x%08h at cycle %0d that die %s never accepted", seed,
                        far_die, far[i].write ? string'("write") : string'("read"), far[i].address,
                        far[i].done_cycle, near));
        continue;
      end
      if (far_count.exists(far[i].address)) far_count[far[i].address]++;
      else begin
        far_count[far[i].address] = 1;
        far_cycle[far[i].address] = far[i].done_cycle;
      end
      if (index_of[far[i].address] < last_far)
        error($sformatf("seed %0d die %s issued 0x%08h at cycle %0d after an access that die %s accepted later",
                        seed, far_die, far[i].address, far[i].done_cycle, near));
      else last_far = index_of[far[i].address];
    end

    foreach (accepted[i]) begin
      axil_access_t access = accepted[i];
      string name = $sformatf("seed %0d die %s %s 0x%08h tag %0d accepted at cycle %0d", seed, near,
                              access.write ? string'("write") : string'("read"), access.address,
                              (tag_base + i) % 256, access.queued_cycle);
      bit sent = on_wire.exists(access.address);
      longint sent_cycle = sent ? on_wire[access.address].cycle : -1;
      int issued = far_count.exists(access.address) ? far_count[access.address] : 0;
      longint taken = access.done_cycle - access.queued_cycle;

      if (sent) begin
        wire_request_t request = on_wire[access.address];
        if (int'(request.tag) != (tag_base + i) % 256)
          error($sformatf("%s: tag %0d on the wire, expected %0d from the order of acceptance", name, request.tag,
                          (tag_base + i) % 256));
        if (request.write != access.write || (access.write && request.data !== access.data))
          error($sformatf("%s: request on the wire as a %s with data 0x%08h, expected data 0x%08h", name,
                          request.write ? string'("write") : string'("read"), request.data, access.data));
      end
      if (issued > 0) begin
        axil_access_t issued_access;
        foreach (far[k]) if (far[k].address == access.address) issued_access = far[k];
        if (issued_access.write != access.write || (access.write && issued_access.data !== access.data))
          error($sformatf("%s: issued on die %s as a %s with data 0x%08h, expected data 0x%08h", name, far_die,
                          issued_access.write ? string'("write") : string'("read"), issued_access.data, access.data));
      end

      if (access.response == 2'b00) begin
        expect_okay(die, access);
        if (issued != 1)
          error($sformatf("%s: ended OKAY at cycle %0d, expected issued once on die %s, seen %0d times", name,
                          access.done_cycle, far_die, issued));
      end else if (access.response == 2'b10) begin
        expect_slverr(die, access, DROP_TIMEOUT + 64);
        if (taken < DROP_TIMEOUT)
          error($sformatf("%s: SLVERR %0d cycles after it was accepted, before its timeout of %0d", name, taken,
                          DROP_TIMEOUT));
        if (!sent || sent_cycle > access.done_cycle) begin
          longint fall = -1;
          foreach (drop_falls[k]) if (drop_falls[k] <= access.done_cycle) fall = drop_falls[k];
          name = $sformatf("%s, train_done fell at cycle %0d", name, fall);
          withdrawn++;
          if (sent) begin
            sent_late++;
            error($sformatf("%s: ended with SLVERR at cycle %0d before its request was on die %s's wire, expected never sent, seen sent at cycle %0d in seq %0d",
                            name, access.done_cycle, near, sent_cycle, on_wire[access.address].seq));
          end
          if (issued > 0)
            error($sformatf("%s: ended with SLVERR at cycle %0d before its request was on die %s's wire, expected never issued on die %s, seen issued at cycle %0d",
                            name, access.done_cycle, near, far_die, far_cycle[access.address]));
        end else if (issued > 1) begin
          error($sformatf("%s: expected issued at most once on die %s, seen %0d times", name, far_die, issued));
        end
      end else begin
        error($sformatf("%s: response %b, expected OKAY or SLVERR", name, access.response));
      end
    end

    $display("die %s: %0d accesses, %0d on the wire, %0d ended with SLVERR before their request was sent, %0d of those sent later",
             near, accepted.size(), on_wire.size(), withdrawn, sent_late);
    result($sformatf("tunnel_withdrawn_%s", near), real'(withdrawn), "accesses");
    if (withdrawn == 0)
      error($sformatf("case not reached: no access of die %s ended with SLVERR before its request was sent", near));
  endfunction

  task automatic test_tunnel_train_drop();
    for (int d = 0; d < 2; d++) begin
      apb_write(d, REG_TUNNEL_TIMEOUT, 32'(DROP_TIMEOUT));
      apb_wait(d);
      axil_queued[d] = 1'b1;
      axil_delay_max[d] = 20;
      axil_served[d].delete();
      monitor[d].record_requests = 1'b1;
    end
    set_ports(50, 80);
    drop_issuing = 1'b1;
    drop_streams = 1'b1;

    fork
      drop_traffic();
      begin
        repeat (300) @(posedge clk);
        for (int round = 0; round < DROP_ROUNDS; round++) begin
          int die = round % 2;
          int offset = (round / 2 + int'(seed)) % DROP_SPAN;
          int down = DROP_DOWN + stimulus.range(0, 40);
          drop_wait_accept(die);
          repeat (offset) @(posedge clk);
          $display("cycle %0d: train_done held low for %0d cycles, %0d cycles after an access accepted on die %s",
                   cycle, down, offset, die_name(die));
          u_phy.force_retrain(down);
          repeat (down) @(posedge clk);
          wait_link(5000);
          repeat (stimulus.range(150, 400)) @(posedge clk);
        end
        drop_issuing = 1'b0;
        for (int d = 0; d < 2; d++) axil_wait(d, drop_pushed[d], 20000);
        drop_streams = 1'b0;
      end
    join
    drain(60000);
    repeat (1000) @(posedge clk);
    for (int d = 0; d < 2; d++) drop_check(d);
  endtask

  // subordinate port valids stepped through every combination inside one stretched cycle

  localparam int COMB_STEPS = 8;
  localparam string COMB_NAMES [5] = '{"o_s_axil_awready", "o_s_axil_wready", "o_s_axil_arready",
                                       "o_s_axil_bvalid", "o_s_axil_rvalid"};

  task automatic comb_set_valids(input int die, input logic [2:0] valids);
    if (die == DIE_A) g_die[0].u_axil_manager.set_valids(valids[2], valids[1], valids[0]);
    else g_die[1].u_axil_manager.set_valids(valids[2], valids[1], valids[0]);
  endtask

  function automatic logic [4:0] comb_outputs(int die);
    return {s_awready[die], s_wready[die], s_arready[die], s_bvalid[die], s_rvalid[die]};
  endfunction

  task automatic comb_check_cycle(input int die);
    // gray order, so each valid rises and falls alone as well as together
    logic [2:0] order [COMB_STEPS] = '{3'b001, 3'b011, 3'b010, 3'b110, 3'b111, 3'b101, 3'b100, 3'b000};
    logic [4:0] start;
    logic [4:0] changed = '0;
    longint stepped;

    @(posedge clk);
    clock_hold = COMB_STEPS + 4;
    @(negedge clk);
    stepped = cycle;
    start = comb_outputs(die);
    foreach (order[i]) begin
      logic [4:0] now;
      comb_set_valids(die, order[i]);
      #1;
      now = comb_outputs(die);
      for (int k = 0; k < 5; k++) begin
        if (now[4-k] !== start[4-k] && !changed[4-k]) begin
          changed[4-k] = 1'b1;
          error($sformatf("seed %0d die %s: %s changed within cycle %0d, expected %b as with every valid low, seen %b with AWVALID %b WVALID %b ARVALID %b",
                          seed, die_name(die), COMB_NAMES[k], stepped, start[4-k], now[4-k], order[i][2], order[i][1],
                          order[i][0]));
        end
      end
    end
    if (cycle != stepped) error($sformatf("the stepped cycle %0d had a clock edge inside it", stepped));
    @(posedge clk);
  endtask

  task automatic test_tunnel_ready_comb();
    for (int d = 0; d < 2; d++) begin
      logic [31:0] data;
      logic [1:0] response;
      bit timed_out;
      int completions = 0;
      logic [31:0] base = 32'h000C_0000 + (32'(d) << 12);

      axil_served[1 - d].delete();
      repeat (50) @(posedge clk);
      if (comb_outputs(d) & 5'b00011)
        error($sformatf("die %s: subordinate port not idle before the stepped cycle", die_name(d)));
      if (d == DIE_A) g_die[0].u_axil_manager.set_fields(base, base + 32'h4, 32'hCAFE_0C00);
      else g_die[1].u_axil_manager.set_fields(base, base + 32'h4, 32'hCAFE_0C01);
      $display("cycle %0d: die %s valids stepped within one cycle", cycle, die_name(d));
      comb_check_cycle(d);

      // every valid fell before the edge, so nothing was transferred
      repeat (300) begin
        @(posedge clk);
        if (s_bvalid[d] || s_rvalid[d]) completions++;
      end
      if (completions > 0)
        error($sformatf("die %s: B or R valid for %0d cycles after valids that fell before the edge", die_name(d),
                        completions));
      if (axil_served[1 - d].size() != 0)
        error($sformatf("die %s issued %0d accesses after valids of die %s that fell before the edge",
                        die_name(1 - d), axil_served[1 - d].size(), die_name(d)));

      // the port still works, and only these two accesses reach the far die
      if (d == DIE_A) g_die[0].u_axil_manager.read(base + 32'h10, 4000, data, response, timed_out);
      else g_die[1].u_axil_manager.read(base + 32'h10, 4000, data, response, timed_out);
      if (timed_out || response != 2'b00 || data !== axil_read_value(base + 32'h10))
        error($sformatf("die %s: read after the stepped cycle ended with %b data 0x%08h%s", die_name(d), response,
                        data, timed_out ? string'(", timed out") : string'("")));
      if (d == DIE_A) g_die[0].u_axil_manager.write(base + 32'h14, 32'hCAFE_0C10, 4000, response, timed_out);
      else g_die[1].u_axil_manager.write(base + 32'h14, 32'hCAFE_0C10, 4000, response, timed_out);
      if (timed_out || response != 2'b00)
        error($sformatf("die %s: write after the stepped cycle ended with %b%s", die_name(d), response,
                        timed_out ? string'(", timed out") : string'("")));
      repeat (50) @(posedge clk);
      if (axil_served[1 - d].size() != 2 || axil_served[1 - d][0].address != base + 32'h10 ||
          axil_served[1 - d][1].address != base + 32'h14 || axil_served[1 - d][1].data !== 32'hCAFE_0C10)
        error($sformatf("die %s issued %0d accesses, expected the read of 0x%08h and the write to 0x%08h",
                        die_name(1 - d), axil_served[1 - d].size(), base + 32'h10, base + 32'h14));
    end
    for (int c = 0; c < N; c++)
      for (int d = 0; d < 2; d++) add_packet(d, c, 1, 100, KEEP_FULL);
    drain(20000);
  endtask

  // acceptance rules of the subordinate port, followed from its own wires

  localparam int PORT_ACCESSES = 4;
  localparam int PORT_RULE_PRINTED = 10;

  typedef struct {
    bit write;
    logic [31:0] address;
    logic [31:0] data;
    longint accepted;
    longint done;
  } port_access_t;

  bit port_rules [2];
  port_access_t port_log [2][$];
  int port_open [2][$];
  logic [31:0] port_addresses [2][$];
  logic [31:0] port_data [2][$];
  bit port_write_seen [2];
  bit port_read_seen [2];
  longint port_read_cycle [2];
  longint port_write_cycle [2];
  int port_max_held [2];
  int port_max_writes [2];
  int port_rule_errors;
  int port_rule_hidden;

  function automatic void port_rules_reset(int die);
    port_log[die].delete();
    port_open[die].delete();
    port_addresses[die].delete();
    port_data[die].delete();
    port_write_seen[die] = 1'b0;
    port_read_seen[die] = 1'b0;
    port_read_cycle[die] = -10;
    port_write_cycle[die] = -10;
    port_max_held[die] = 0;
    port_max_writes[die] = 0;
  endfunction

  function automatic int port_halves(int die);
    return port_addresses[die].size() > port_data[die].size() ? port_addresses[die].size() : port_data[die].size();
  endfunction

  // AWREADY, WREADY and ARREADY for a number of free accesses, with or without a read waiting to be queued
  function automatic logic [2:0] port_expected(int die, int free, bit read_queue);
    bit address_held = port_addresses[die].size() > 0;
    bit data_held = port_data[die].size() > 0;
    bit write_new;
    bit aw;
    bit w;
    bit ar;

    if (free >= 2) write_new = 1'b1;
    else if (free == 1) write_new = port_write_seen[die] && (!port_read_seen[die] || read_queue);
    else write_new = 1'b0;
    aw = address_held ? 1'b0 : data_held ? 1'b1 : write_new;
    w = data_held ? 1'b0 : address_held ? 1'b1 : write_new;
    if (read_queue) ar = 1'b0;
    else if (free >= 2) ar = 1'b1;
    else if (free == 1) ar = !(port_write_seen[die] && !port_read_seen[die]);
    else ar = 1'b0;
    return {aw, w, ar};
  endfunction

  // each kind of fault is printed once, at its first cycle
  bit port_rule_kinds [string];

  function automatic void port_rule_error(string kind, string message);
    if (!port_rule_kinds.exists(kind) && port_rule_errors < PORT_RULE_PRINTED) begin
      port_rule_kinds[kind] = 1'b1;
      port_rule_errors++;
      error(message);
    end else begin
      port_rule_hidden++;
    end
  endfunction

  function automatic void port_accept(int die, bit write, logic [31:0] address, logic [31:0] data);
    port_open[die].push_back(port_log[die].size());
    port_log[die].push_back('{write: write, address: address, data: data, accepted: cycle, done: -1});
  endfunction

  function automatic string port_name(int die, int index);
    port_access_t access = port_log[die][index];
    return $sformatf("die %s %s 0x%08h", die_name(die), access.write ? string'("write to") : string'("read of"),
                     access.address);
  endfunction

  // the oldest open access ends with this response, or the second oldest when B and R come together
  function automatic void port_complete(int die, bit write, logic [1:0] response, logic [31:0] data, bit pair);
    int index = -1;
    int entry;

    if (port_open[die].size() > 0 && port_log[die][port_open[die][0]].write == write) index = 0;
    else if (pair && port_open[die].size() > 1 && port_log[die][port_open[die][1]].write == write) index = 1;
    if (index < 0) begin
      error($sformatf("seed %0d die %s: %s response at cycle %0d, expected %s", seed, die_name(die),
                      write ? string'("B") : string'("R"), cycle,
                      port_open[die].size() == 0 ? string'("no response") :
                      $sformatf("the response of the oldest access, the %s", port_name(die, port_open[die][0]))));
      return;
    end

    entry = port_open[die][index];
    port_log[die][entry].done = cycle;
    port_open[die].delete(index);
    if (response != 2'b00)
      error($sformatf("seed %0d %s: response %b at cycle %0d, expected OKAY", seed, port_name(die, entry), response,
                      cycle));
    else if (!write && data !== axil_read_value(port_log[die][entry].address))
      error($sformatf("seed %0d %s: data 0x%08h at cycle %0d, expected 0x%08h", seed, port_name(die, entry), data,
                      cycle, axil_read_value(port_log[die][entry].address)));
  endfunction

  function automatic void port_rules_step(int die);
    int held = port_open[die].size() + port_halves(die);
    bit b_done = s_bvalid[die] && s_bready[die];
    bit r_done = s_rvalid[die] && s_rready[die];
    int raised = int'(b_done) + int'(r_done);
    bit read_recent = cycle - port_read_cycle[die] <= 2;
    bit write_recent = cycle - port_write_cycle[die] <= 3;
    logic [2:0] seen = {s_awready[die], s_wready[die], s_arready[die]};
    logic [7:0] allowed = '0;
    string expected = "";
    string state;
    int writes = 0;

    // a response raised in this cycle may already count as free, a read accepted in the last two
    // cycles may still wait to be queued, and a write accepted in the last three cycles may wait
    // behind it with both halves held
    for (int extra = 0; extra <= raised; extra += (raised > 0 ? raised : 1))
      for (int queue = 0; queue <= int'(read_recent); queue++)
        for (int write_queue = 0; write_queue <= int'(write_recent); write_queue++) begin
          logic [2:0] value = port_expected(die, PORT_ACCESSES - held + extra, queue[0]);
          if (write_queue != 0) value[2:1] = 2'b00;
          allowed[value] = 1'b1;
        end
    if ($isunknown(seen) || !allowed[seen]) begin
      for (int v = 0; v < 8; v++)
        if (allowed[v]) expected = {expected, expected == "" ? "" : " or ", $sformatf("%03b", 3'(v))};
      state = $sformatf("%0d free", PORT_ACCESSES - held);
      if (raised > 0) state = {state, ", a response raised"};
      if (port_addresses[die].size() > 0) state = {state, ", write address held"};
      if (port_data[die].size() > 0) state = {state, ", write data held"};
      if (port_write_seen[die]) state = {state, ", write seen waiting"};
      if (port_read_seen[die]) state = {state, ", read seen waiting"};
      if (read_recent) state = {state, ", read accepted in the last two cycles"};
      if (write_recent) state = {state, ", write accepted in the last three cycles"};
      port_rule_error($sformatf("%s %s %03b", state, expected, seen),
                      $sformatf("seed %0d die %s, %s: expected AWREADY WREADY ARREADY %s, seen %03b", seed,
                                die_name(die), state, expected, seen));
    end

    // responses, oldest access first
    if (b_done) port_complete(die, 1'b1, s_bresp[die], 32'h0, r_done);
    if (r_done) port_complete(die, 1'b0, s_rresp[die], s_rdata[die], b_done);

    // acceptance, a write in the cycle its second half is taken and ahead of a read of the same cycle
    if (s_awvalid[die] && s_awready[die]) port_addresses[die].push_back(s_awaddr[die]);
    if (s_wvalid[die] && s_wready[die]) port_data[die].push_back(s_wdata[die]);
    while (port_addresses[die].size() > 0 && port_data[die].size() > 0) begin
      port_accept(die, 1'b1, port_addresses[die].pop_front(), port_data[die].pop_front());
      port_write_cycle[die] = cycle;
    end
    if (s_arvalid[die] && s_arready[die]) begin
      port_accept(die, 1'b0, s_araddr[die], 32'h0);
      port_read_cycle[die] = cycle;
    end

    held = port_open[die].size() + port_halves(die);
    if (held > PORT_ACCESSES)
      error($sformatf("seed %0d die %s: %0d accesses held after cycle %0d, expected at most %0d", seed, die_name(die),
                      held, cycle, PORT_ACCESSES));
    if (held > port_max_held[die]) port_max_held[die] = held;
    foreach (port_open[die][i]) if (port_log[die][port_open[die][i]].write) writes++;
    if (writes > port_max_writes[die]) port_max_writes[die] = writes;

    port_write_seen[die] = s_awvalid[die] && s_wvalid[die] && !s_awready[die] && !s_wready[die];
    port_read_seen[die] = s_arvalid[die] && !s_arready[die];
  endfunction

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) if (port_rules[d] && rst_n[d]) port_rules_step(d);
  end

  function automatic int port_find(int die, logic [31:0] address);
    foreach (port_log[die][i]) if (port_log[die][i].address == address) return i;
    return -1;
  endfunction

  function automatic longint port_shown(int die, bit write, logic [31:0] value);
    if (die == DIE_A) return write ? g_die[0].u_axil_manager.shown_cycle(g_die[0].u_axil_manager.aw_shown, value) :
                                     g_die[0].u_axil_manager.shown_cycle(g_die[0].u_axil_manager.ar_shown, value);
    return write ? g_die[1].u_axil_manager.shown_cycle(g_die[1].u_axil_manager.aw_shown, value) :
                   g_die[1].u_axil_manager.shown_cycle(g_die[1].u_axil_manager.ar_shown, value);
  endfunction

  function automatic void port_aw(int die, logic [31:0] address, int delay);
    if (die == DIE_A) g_die[0].u_axil_manager.push_aw(address, cycle + 1 + delay);
    else g_die[1].u_axil_manager.push_aw(address, cycle + 1 + delay);
  endfunction

  function automatic void port_w(int die, logic [31:0] data, int delay);
    if (die == DIE_A) g_die[0].u_axil_manager.push_w(data, cycle + 1 + delay);
    else g_die[1].u_axil_manager.push_w(data, cycle + 1 + delay);
  endfunction

  function automatic void port_ar(int die, logic [31:0] address, int delay);
    if (die == DIE_A) g_die[0].u_axil_manager.push_ar(address, cycle + 1 + delay);
    else g_die[1].u_axil_manager.push_ar(address, cycle + 1 + delay);
  endfunction

  function automatic int port_pending(int die);
    if (die == DIE_A) return g_die[0].u_axil_manager.channel_pending();
    return g_die[1].u_axil_manager.channel_pending();
  endfunction

  task automatic port_start(input int die);
    axil_served[1 - die].delete();
    axil_delay_max[1 - die] = 0;
    port_rules_reset(die);
    if (die == DIE_A) g_die[0].u_axil_manager.channel_start();
    else g_die[1].u_axil_manager.channel_start();
    port_rules[die] = 1'b1;
  endtask

  task automatic port_wait_accepted(input int die, input int count, input int limit);
    int waited = 0;
    while (port_log[die].size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (port_log[die].size() < count)
      error($sformatf("die %s: %0d of %0d accesses accepted within %0d cycles", die_name(die), port_log[die].size(),
                      count, limit));
  endtask

  task automatic port_wait_done(input int die, input int limit);
    int waited = 0;
    while ((port_pending(die) > 0 || port_open[die].size() > 0 || port_halves(die) > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      error($sformatf("die %s: %0d valids never taken, %0d accesses never completed, %0d halves held after %0d cycles",
                      die_name(die), port_pending(die), port_open[die].size(), port_halves(die), limit));
  endtask

  // the far manager port issues the accepted accesses once each, in the order of acceptance
  task automatic port_finish(input int die);
    axil_access_t far [$];
    repeat (100) @(posedge clk);
    port_rules[die] = 1'b0;
    far = axil_served[1 - die];
    for (int i = 0; i < far.size() || i < port_log[die].size(); i++) begin
      if (i >= far.size()) begin
        error($sformatf("seed %0d %s, accepted at cycle %0d, never issued on die %s", seed, port_name(die, i),
                        port_log[die][i].accepted, die_name(1 - die)));
      end else if (i >= port_log[die].size()) begin
        error($sformatf("seed %0d die %s issued a %s of 0x%08h that die %s never accepted", seed, die_name(1 - die),
                        far[i].write ? string'("write") : string'("read"), far[i].address, die_name(die)));
      end else if (far[i].write != port_log[die][i].write || far[i].address != port_log[die][i].address ||
                   (far[i].write && far[i].data !== port_log[die][i].data)) begin
        error($sformatf("seed %0d die %s issued a %s of 0x%08h data 0x%08h as access %0d, expected the %s, data 0x%08h",
                        seed, die_name(1 - die), far[i].write ? string'("write") : string'("read"), far[i].address,
                        far[i].data, i, port_name(die, i), port_log[die][i].data));
      end
    end
    $display("die %s: %0d accesses, at most %0d held and %0d writes open at once", die_name(die), port_log[die].size(),
             port_max_held[die], port_max_writes[die]);
    if (port_rule_hidden > 0) $display("%0d further cycles with a readiness fault, not printed", port_rule_hidden);
  endtask

  // acceptance order and timing of named accesses
  function automatic void port_expect_before(int die, logic [31:0] first, logic [31:0] second, string why);
    int i = port_find(die, first);
    int k = port_find(die, second);
    if (i < 0 || k < 0) error($sformatf("seed %0d die %s: access 0x%08h or 0x%08h never accepted", seed, die_name(die),
                                        first, second));
    else if (i > k)
      error($sformatf("seed %0d %s accepted at cycle %0d before the %s at cycle %0d, expected after it (%s)", seed,
                      port_name(die, k), port_log[die][k].accepted, port_name(die, i), port_log[die][i].accepted, why));
  endfunction

  function automatic void port_expect_accepted(int die, logic [31:0] address, longint low, longint high, string why);
    int i = port_find(die, address);
    if (i < 0) error($sformatf("seed %0d die %s: access 0x%08h never accepted", seed, die_name(die), address));
    else if (port_log[die][i].accepted < low || port_log[die][i].accepted > high)
      error($sformatf("seed %0d %s accepted at cycle %0d, expected %s (%s)", seed, port_name(die, i),
                      port_log[die][i].accepted, low == high ? $sformatf("at cycle %0d", low) :
                      $sformatf("at cycles %0d to %0d", low, high), why));
  endfunction

  function automatic longint port_done(int die, logic [31:0] address);
    int i = port_find(die, address);
    return i < 0 ? -1 : port_log[die][i].done;
  endfunction

  // a write address taken alone, reads after it, and its data once those reads have returned
  task automatic test_tunnel_aw_first();
    logic [31:0] base = 32'h000D_0000;
    port_start(DIE_A);

    // one address, then four reads, the last beyond the four accesses
    port_aw(DIE_A, base, 0);
    for (int k = 0; k < 4; k++) port_ar(DIE_A, base + 32'h100 + 32'(4 * k), 2);
    port_wait_accepted(DIE_A, 4, 400);
    while (port_done(DIE_A, base + 32'h10C) < 0 && cycle < 2000 + port_log[DIE_A][0].accepted) @(posedge clk);
    repeat (60) @(posedge clk);
    port_w(DIE_A, 32'hCAFE_0D00, 0);
    port_wait_done(DIE_A, 2000);
    for (int k = 0; k < 4; k++)
      port_expect_before(DIE_A, base + 32'h100 + 32'(4 * k), base, "the write is accepted with its data");
    if (port_done(DIE_A, base) >= 0 && port_done(DIE_A, base) <= port_done(DIE_A, base + 32'h10C))
      error($sformatf("seed %0d die A write to 0x%08h completed at cycle %0d, expected after the last read at cycle %0d",
                      seed, base, port_done(DIE_A, base), port_done(DIE_A, base + 32'h10C)));

    // two addresses back to back, a read after them, then the data of each
    port_aw(DIE_A, base + 32'h200, 0);
    port_aw(DIE_A, base + 32'h204, 0);
    port_ar(DIE_A, base + 32'h300, 3);
    port_w(DIE_A, 32'hCAFE_0D01, 40);
    port_w(DIE_A, 32'hCAFE_0D02, 80);
    port_wait_done(DIE_A, 2000);
    port_expect_before(DIE_A, base + 32'h300, base + 32'h200, "a read never waits on W");
    port_expect_before(DIE_A, base + 32'h200, base + 32'h204, "writes in order");
    port_finish(DIE_A);
    drain(2000);
  endtask

  // write data taken before its address
  task automatic test_tunnel_w_first();
    logic [31:0] base = 32'h000E_0000;
    longint shown;
    port_start(DIE_A);

    // data, a read, then the address once the read has returned
    port_w(DIE_A, 32'hCAFE_0E00, 0);
    port_ar(DIE_A, base + 32'h100, 2);
    port_wait_accepted(DIE_A, 1, 400);
    while (port_done(DIE_A, base + 32'h100) < 0 && cycle < 2000 + port_log[DIE_A][0].accepted) @(posedge clk);
    repeat (30) @(posedge clk);
    port_aw(DIE_A, base, 0);
    port_wait_done(DIE_A, 2000);
    port_expect_before(DIE_A, base + 32'h100, base, "the write is accepted with its address");

    // two data beats back to back, a read, then each address
    port_w(DIE_A, 32'hCAFE_0E01, 0);
    port_w(DIE_A, 32'hCAFE_0E02, 0);
    port_ar(DIE_A, base + 32'h104, 5);
    port_aw(DIE_A, base + 32'h200, 30);
    port_aw(DIE_A, base + 32'h204, 60);
    port_wait_done(DIE_A, 2000);
    port_expect_before(DIE_A, base + 32'h104, base + 32'h200, "a read never waits on AW");
    port_expect_before(DIE_A, base + 32'h200, base + 32'h204, "writes in order");

    // address, data and a read in one cycle with every access free
    port_aw(DIE_A, base + 32'h208, 2);
    port_w(DIE_A, 32'hCAFE_0E03, 2);
    port_ar(DIE_A, base + 32'h108, 2);
    port_wait_done(DIE_A, 2000);
    shown = port_shown(DIE_A, 1'b0, base + 32'h108);
    port_expect_accepted(DIE_A, base + 32'h208, shown, shown, "every access free");
    port_expect_accepted(DIE_A, base + 32'h108, shown, shown, "every access free");
    port_expect_before(DIE_A, base + 32'h208, base + 32'h108, "a write is queued before a read of the same cycle");
    port_finish(DIE_A);
    drain(2000);
  endtask

  // four writes open at once while the far die holds the first, the fifth waits for its B
  task automatic test_tunnel_four_writes();
    logic [31:0] base = 32'h000F_0000;
    port_start(DIE_A);
    axil_hold_next_write[DIE_B] = 300;
    for (int k = 0; k < 5; k++) begin
      port_aw(DIE_A, base + 32'(4 * k), 0);
      port_w(DIE_A, 32'hCAFE_0F00 + 32'(k), 0);
    end
    port_wait_done(DIE_A, 3000);
    if (port_max_writes[DIE_A] != PORT_ACCESSES)
      error($sformatf("seed %0d die A: at most %0d writes open at once, expected %0d", seed, port_max_writes[DIE_A],
                      PORT_ACCESSES));
    if (port_done(DIE_A, base) >= 0)
      port_expect_accepted(DIE_A, base + 32'h10, port_done(DIE_A, base), port_done(DIE_A, base) + 1,
                           "the fifth write takes the access freed by the first");
    port_finish(DIE_A);
    drain(2000);
  endtask

  // reads queued behind one that the far die holds for 150 cycles, which leaves one access free or none
  task automatic last_access_hold(input logic [31:0] base, input int reads);
    axil_hold_next_read[DIE_B] = 150;
    for (int k = 0; k < reads; k++) port_ar(DIE_A, base + 32'(4 * k), 0);
    port_wait_accepted(DIE_A, port_log[DIE_A].size() + reads, 400);
    repeat (10) @(posedge clk);
  endtask

  task automatic test_tunnel_last_access();
    logic [31:0] base = 32'h0010_0000;
    longint shown;
    port_start(DIE_A);

    // both seen waiting when the first access frees: the read first, the write at the next one
    last_access_hold(base + 32'h000, 4);
    port_aw(DIE_A, base + 32'h080, 0);
    port_w(DIE_A, 32'hCAFE_1000, 0);
    port_ar(DIE_A, base + 32'h0C0, 0);
    port_wait_done(DIE_A, 2000);
    port_expect_before(DIE_A, base + 32'h0C0, base + 32'h080, "the read goes first when both were seen waiting");
    port_expect_accepted(DIE_A, base + 32'h0C0, port_done(DIE_A, base), port_done(DIE_A, base) + 1,
                         "the read takes the access freed by the first held read");
    port_expect_accepted(DIE_A, base + 32'h080, port_done(DIE_A, base + 32'h004), port_done(DIE_A, base + 32'h004) + 1,
                         "the write takes the access freed next");

    // neither seen waiting: address, data and a read shown together, the read takes the last access
    last_access_hold(base + 32'h100, 3);
    port_aw(DIE_A, base + 32'h180, 1);
    port_w(DIE_A, 32'hCAFE_1001, 1);
    port_ar(DIE_A, base + 32'h1C0, 1);
    port_wait_done(DIE_A, 2000);
    shown = port_shown(DIE_A, 1'b0, base + 32'h1C0);
    port_expect_accepted(DIE_A, base + 32'h1C0, shown, shown, "the last access is offered to a read");
    port_expect_before(DIE_A, base + 32'h1C0, base + 32'h180, "the write waits for a free access");

    // a write alone takes the last access in the cycle after it was first seen waiting
    last_access_hold(base + 32'h200, 3);
    port_aw(DIE_A, base + 32'h280, 1);
    port_w(DIE_A, 32'hCAFE_1002, 1);
    port_wait_done(DIE_A, 2000);
    shown = port_shown(DIE_A, 1'b1, base + 32'h280);
    port_expect_accepted(DIE_A, base + 32'h280, shown + 1, shown + 1, "a write seen waiting takes the last access");

    // an address without data does not hold back a read
    last_access_hold(base + 32'h300, 3);
    port_aw(DIE_A, base + 32'h380, 0);
    port_ar(DIE_A, base + 32'h3C0, 4);
    port_w(DIE_A, 32'hCAFE_1003, 20);
    port_wait_done(DIE_A, 2000);
    shown = port_shown(DIE_A, 1'b0, base + 32'h3C0);
    port_expect_accepted(DIE_A, base + 32'h3C0, shown, shown, "a read never waits on W");
    port_expect_before(DIE_A, base + 32'h3C0, base + 32'h380, "the write waits for a free access");
    port_finish(DIE_A);
    drain(2000);
  endtask

  // a restarted side meets an INIT of its peer's previous epoch

  localparam logic [2:0] STATE_INIT = 3'd2;

  // during bring-up every INIT from B with seen set is lost, so A stays in INIT while B is ACTIVE
  // and sends DATA flits, which A takes and frees. Then B is reset.
  task automatic stale_credit_bringup();
    logic [N-1:0] from_b [2];
    int waited = 0;
    int freed_min = 256;
    int freed_max = 0;
    longint a_init_cycle = -1;
    longint b_init_cycle = -1;
    longint release_cycle;
    bit a_fresh_seen = 1'b0;

    u_phy.corrupt_seen_init[DIE_B] = 1'b1;
    set_ports(0, 100);
    while (!(link_state[DIE_B] == STATE_ACTIVE && link_state[DIE_A] == STATE_INIT && a_fresh_seen) &&
           waited < 3000) begin
      @(negedge clk);
      if (monitor[DIE_A].flit_seen && u_phy.is_init(monitor[DIE_A].beat0))
        a_fresh_seen = u_phy.init_fresh(monitor[DIE_A].beat0) && u_phy.init_seen(monitor[DIE_A].beat0);
      waited++;
    end
    if (waited >= 3000) begin
      error($sformatf("case not reached: B in state %0d and A in state %0d after 3000 cycles, A's last INIT %s",
                      link_state[DIE_B], link_state[DIE_A], a_fresh_seen ? "fresh with seen set" : "not fresh with seen set"));
      finish_test();
    end
    $display("cycle %0d: die B ACTIVE, die A in INIT sending fresh INITs with seen set", cycle);

    from_b[DIE_A] = '0;
    from_b[DIE_B] = '1;
    keep_backlogged(cycle + 1500, from_b, 1, 16, KEEP_FULL, 4);
    if (link_state[DIE_A] != STATE_INIT)
      error($sformatf("case not reached: die A left INIT (state %0d) while B's INITs with seen set were lost",
                      link_state[DIE_A]));
    for (int k = 0; k < NUM_PORTS; k++) begin
      if (monitor[DIE_A].freed_advertised[k] < freed_min) freed_min = monitor[DIE_A].freed_advertised[k];
      if (monitor[DIE_A].freed_advertised[k] > freed_max) freed_max = monitor[DIE_A].freed_advertised[k];
    end
    $display("cycle %0d: die A advertises freed counts of %0d to %0d on the reserved classes, %0d INITs with seen set lost",
             cycle, freed_min, freed_max, u_phy.seen_init_corrupted[DIE_B]);
    if (u_phy.seen_init_corrupted[DIE_B] == 0) error("case not reached: no INIT from B with seen set was corrupted");

    // B restarts from reset while A still holds the counts of B's first epoch
    @(posedge clk);
    u_phy.corrupt_seen_init[DIE_B] = 1'b0;
    fork
      reset_die(DIE_B, 4, 1'b1);
      begin
        wait (!rst_n[DIE_B]);
        wait (rst_n[DIE_B]);
        release_cycle = cycle;
        while (a_init_cycle < 0 || b_init_cycle < 0) begin
          @(negedge clk);
          for (int d = 0; d < 2; d++)
            if (monitor[d].flit_seen && u_phy.is_init(monitor[d].beat0)) begin
              if (d == DIE_A && a_init_cycle < 0 && u_phy.init_seen(monitor[d].beat0)) a_init_cycle = cycle;
              if (d == DIE_B && b_init_cycle < 0 && u_phy.init_fresh(monitor[d].beat0) &&
                  !u_phy.init_seen(monitor[d].beat0))
                b_init_cycle = cycle;
            end
          if (cycle > release_cycle + 3000) break;
        end
      end
    join
    wait (a_init_cycle >= 0 && b_init_cycle >= 0 || cycle > release_cycle + 3000);
    $display("after the reset: A's first INIT with seen set completed on A's wire at cycle %0d, B's fresh INIT at cycle %0d",
             a_init_cycle, b_init_cycle);
    if (a_init_cycle < 0 || b_init_cycle < 0 || a_init_cycle > b_init_cycle + phy_latency[DIE_B])
      error($sformatf("case not reached: A's INIT with seen set (cycle %0d) was not sent before B's fresh INIT (cycle %0d) reached A",
                      a_init_cycle, b_init_cycle));
    else
      $display("A's INIT reaches B at cycle %0d, B's fresh INIT reaches A at cycle %0d",
               a_init_cycle + phy_latency[DIE_A], b_init_cycle + phy_latency[DIE_B]);
  endtask

  task automatic test_init_stale_credit();
    logic [N-1:0] all [2];

    model.link_returned();
    $display("cycle %0d: link ACTIVE after the reset of die B", cycle);
    all[0] = '1;
    all[1] = '1;
    set_ports(20, 80);
    keep_backlogged(cycle + 3000, all, 1, 300, KEEP_RANDOM_LAST, 16);
    drain(60000);
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < N; c++)
        if (model.after_link[d][c] == 0)
          error($sformatf("%s to %s channel %0d: no packet sent after the link returned arrived", die_name(d),
                          die_name(1 - d), c));
    for (int d = 0; d < 2; d++) expect_count(d, REG_CNT_SEG_DROP, "CNT_SEG_DROP", 0, 0);
  endtask

  initial begin
    logic [479:0] check_input = '0;
    logic [N-1:0] all_channels = '1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "one_channel";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    seed_base = seed;
    stimulus = new(mix_seed(seed, 7));
    error_rng = new(mix_seed(seed, 11));
    model = new();
    monitor[DIE_A] = new("die A tx");
    monitor[DIE_B] = new("die B tx");
    set_ports(20, 80);
    $display("test %s seed %0d", test_name, seed);

    // crc-32 check value of "123456789"
    for (int i = 0; i < 9; i++) check_input[8*i+:8] = 8'h31 + 8'(i);
    if (crc32(check_input, 9) != 32'hCBF4_3926) error("testbench CRC-32 function is wrong");

    fork
      begin
        wait (cycle >= max_cycles);
        error($sformatf("cycle watchdog expired at %0d cycles", max_cycles));
        finish_test();
      end
    join_none

    // a die without a tunnel is imitated by hiding the tunnel bit of B's INIT flits from A. The
    // rewrite changes beat 0 while beat 1 enters the line, so it needs a line delay of two or more.
    if (test_name == "tunnel_one_sided" && TUNNEL_EN_B) u_phy.init_clear[DIE_B] = 8'h04;

    // the first bring-up is cut while only one die is ACTIVE, with packets already offered
    if (test_name == "retrain_one_active") begin
      for (int d = 0; d < 2; d++) for (int c = 0; c < N; c++) add_packet(d, c, 1, 300, KEEP_RANDOM_LAST);
      fork
        retrain_when_one_active(5000, 40);
      join_none
    end

    if (test_name == "init_cross_reset") begin
      fork
        reset_when_seen(5000);
      join_none
    end

    if (test_name == "reserved_first") reserved_first_setup();

    power_on();
    if (test_name == "init_stale_credit") stale_credit_bringup();
    if (test_name == "init_cross_reset") wait (seen_reset_cycle >= 0 || cycle > 5000);
    wait_link(5000);
    $display("cycle %0d: link ACTIVE", cycle);

    case (test_name)
      "one_channel": begin
        set_ports(30, 70);
        test_traffic(16'h0001, 60, 1, 300, KEEP_FULL);
      end
      "all_channels": test_traffic(all_channels, 12, 1, 512, KEEP_FULL);
      "random_keep": test_traffic(all_channels, 6, 1, 1024, KEEP_RANDOM);
      "random_last_keep": test_traffic(all_channels, 6, 1, 1024, KEEP_RANDOM_LAST);
      "null_packets": test_null_packets();
      "stalled_egress": test_stalled_egress();
      "rate_quad": test_rates(16'h1111, 1433);
      "rate_five": test_rates(16'h001F, 1100);
      "sparse_samples": test_samples(1'b0, 1'b0);
      "latency": test_samples(1'b1, 1'b1);
      "efficiency": test_efficiency();
      "reset_a": test_reset_midtraffic(DIE_A);
      "reset_b": test_reset_midtraffic(DIE_B);
      "reset_first_cycle": test_reset_first_cycle();
      "apb_registers": test_apb_registers();
      "bit_errors": test_bit_errors();
      "crc_eop_stalled": test_crc_eop_stalled();
      "crc_ack_flit": test_crc_ack_flit();
      "seq_wrap_replay": test_seq_wrap_replay();
      "crc_three_piece": test_crc_three_piece();
      "lost_nak": test_lost_nak();
      "retrain": test_retrain(1'b0);
      "retrain_replay": test_retrain(1'b1);
      "replay_limit": test_replay_limit();
      "reset_a_init": test_reset_midtraffic(DIE_A, 1'b1);
      "reset_b_init": test_reset_midtraffic(DIE_B, 1'b1);
      "reserve_retrain": test_reserve_retrain();
      "error_counters": test_error_counters();
      "tunnel_traffic": test_tunnel_traffic();
      "tunnel_retrain": test_tunnel_retrain();
      "tunnel_far_reset": test_tunnel_far_reset();
      "tunnel_stale": test_tunnel_stale();
      "tunnel_one_sided": begin
        if (TUNNEL_EN_B && phy_latency[DIE_B] < 2) error("tunnel_one_sided needs +phy_latency_ba= of at least 2");
        test_tunnel_one_sided();
      end
      "lp_idle": test_lp_idle();
      "lp_outstanding": test_lp_outstanding();
      "lp_one_sided": test_lp_one_sided();
      "time_transfer": test_time_transfer();
      "lp_lost_credit_ab": test_lp_lost_credit(DIE_A);
      "lp_lost_credit_ba": test_lp_lost_credit(DIE_B);
      "lp_short_delay": test_lp_short_delay();
      "retrain_one_active": test_retrain_one_active();
      "tunnel_rsp_before_reset": test_tunnel_rsp_before_reset();
      "latency_time": test_samples(1'b1, 1'b1, 1'b1);
      "debt_replay": test_debt_replay();
      "close_two_blocked": test_close_two_blocked();
      "shared_word": test_shaped_offsets(9, 1'b0);
      "hdr_offset_53": test_shaped_offsets(50, 1'b1);
      "egress_stall_all": test_egress_stall_all();
      "one_channel_rate": test_one_channel_rate();
      "tunnel_offsets": test_tunnel_offsets();
      "rate_after_reset": test_rate_after_reset();
      "restart_a": test_link_restart(DIE_A);
      "restart_b": test_link_restart(DIE_B);
      "malformed_segment": test_malformed_segment();
      "retrain_lost_init": test_retrain_lost_init();
      "rate_weights": test_rate_weights(16, 2, 1400, 200);
      "rate_weights_eight": test_rate_weights(8, 1, 1433, 500);
      "reserved_first": test_reserved_first();
      "egress_share_15": test_egress_share(15);
      "egress_share_13": test_egress_share(13);
      "egress_wait_all": test_egress_wait_all();
      "egress_share_every_port": test_egress_share_every_port();
      "proto_kind": test_proto_kind();
      "init_cross_reset": test_init_cross_reset();
      "tunnel_hold_w_one": test_tunnel_hold_w(1);
      "tunnel_hold_w_four": test_tunnel_hold_w(4);
      "reset_one_cycle": test_reset_one_cycle();
      "close_beat_tuser": test_close_beat_tuser();
      "restart_discard": test_restart_discard();
      "apb_read_pwdata": test_apb_read_pwdata();
      "tunnel_withdraw": test_tunnel_withdraw();
      "tunnel_train_drop": test_tunnel_train_drop();
      "tunnel_ready_comb": test_tunnel_ready_comb();
      "tunnel_aw_first": test_tunnel_aw_first();
      "tunnel_w_first": test_tunnel_w_first();
      "tunnel_four_writes": test_tunnel_four_writes();
      "tunnel_last_access": test_tunnel_last_access();
      "init_stale_credit": test_init_stale_credit();
      default: error($sformatf("unknown test %s", test_name));
    endcase

    check_credits();
    read_counters();
    finish_test();
  end

endmodule
