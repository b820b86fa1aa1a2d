module tb_top #(
  parameter bit TUNNEL_EN = 1'b1,
  parameter bit TIME_EN = 1'b1,
  parameter bit LP_EN = 1'b1
);

  import bl_tb_pkg::*;

  localparam int N = NUM_PORTS;
  localparam int DIE_A = 0;
  localparam int DIE_B = 1;
  localparam logic [2:0] STATE_ACTIVE = 3'd3;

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
  localparam logic [11:0] REG_CNT_PEER_RESET = 12'h11C;
  localparam logic [31:0] ID_VALUE = 32'h424C_4432;

  logic clk = 1'b0;
  always #1 clk = ~clk;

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
        .TUNNEL_EN(TUNNEL_EN),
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
      .i_clk(clk),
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

  // wire monitors on both transmit sides
  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (monitor[d] != null) monitor[d].sample(!rst_n[d], train_done[d], tx_valid[d] === 1'b1, tx_data[d]);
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

  task automatic test_samples(input bit aligned, input bit report);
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
    if (aligned) begin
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

    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < N; c++) begin
        if (source_max_backlog[d][c] > 2 || source_max_stall[d][c] > 8)
          error($sformatf("%s ingress channel %0d: sustained backpressure, backlog %0d samples, TREADY low for %0d cycles",
                          die_name(d), c, source_max_backlog[d][c], source_max_stall[d][c]));
        if (aligned && source_stall_cycles[d][c] != 0)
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

  task automatic test_reset_midtraffic(input int die);
    logic [N-1:0] all [2];
    longint stop;
    logic [31:0] value;

    all[0] = '1;
    all[1] = '1;
    set_ports(30, 80);
    fork
      keep_backlogged(cycle + 2000, all, 1, 300, KEEP_RANDOM_LAST, 24);
    join
    reset_die(die, 40, 1'b1);
    wait_link(5000);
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

  initial begin
    logic [479:0] check_input = '0;
    logic [N-1:0] all_channels = '1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "one_channel";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    seed_base = seed;
    stimulus = new(mix_seed(seed, 7));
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

    power_on();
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
      default: error($sformatf("unknown test %s", test_name));
    endcase

    check_credits();
    finish_test();
  end

endmodule
