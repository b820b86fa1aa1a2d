`timescale 1ns/10ps
module tb_gate_reset;
  localparam int N = 16;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // outputs
  wire [N-1:0] o_s_axis_tready, o_m_axis_tvalid, o_m_axis_tlast;
  wire [N*64-1:0] o_m_axis_tdata;
  wire [N*8-1:0] o_m_axis_tkeep;
  wire [N*4-1:0] o_m_axis_tuser;
  wire o_apb_pready, o_apb_pslverr;
  wire [31:0] o_apb_prdata;
  wire o_s_axil_awready, o_s_axil_wready, o_s_axil_bvalid, o_s_axil_arready, o_s_axil_rvalid;
  wire [1:0] o_s_axil_bresp, o_s_axil_rresp;
  wire [31:0] o_s_axil_rdata;
  wire o_m_axil_awvalid, o_m_axil_wvalid, o_m_axil_bready, o_m_axil_arvalid, o_m_axil_rready;
  wire [31:0] o_m_axil_awaddr, o_m_axil_wdata, o_m_axil_araddr;
  wire [2:0] o_m_axil_awprot, o_m_axil_arprot;
  wire [3:0] o_m_axil_wstrb;
  wire o_remote_frame_pulse;
  wire [63:0] o_time_offset;
  wire o_phy_tx_valid, o_phy_train_req, o_phy_lp_req, o_irq;
  wire [255:0] o_phy_tx_data;
  wire [2:0] o_link_state;
  wire [15:0] o_err_count, o_replay_count;

  // phy grants training and low power a cycle later
  logic train_done = 1'b0, lp_ack = 1'b0;
  logic [63:0] time_now = 64'd0;
  always @(posedge clk) begin
    train_done <= o_phy_train_req;
    lp_ack <= o_phy_lp_req;
    time_now <= time_now + 64'd1;
  end

  // with +loopback the die receives its own flits, and zero data while no
  // flit is valid
  logic loopback = 1'b0;
  initial loopback = $test$plusargs("loopback");
  wire rx_valid = loopback ? o_phy_tx_valid : 1'b0;
  wire [255:0] rx_data = (loopback && o_phy_tx_valid === 1'b1) ? o_phy_tx_data : 256'd0;

  bl_d2d u_dut (
    .i_clk(clk), .i_rst_n(rst_n),
    .i_s_axis_tvalid({N{1'b0}}), .o_s_axis_tready(o_s_axis_tready),
    .i_s_axis_tdata({N*64{1'b0}}), .i_s_axis_tkeep({N*8{1'b0}}),
    .i_s_axis_tlast({N{1'b0}}), .i_s_axis_tuser({N*4{1'b0}}),
    .o_m_axis_tvalid(o_m_axis_tvalid), .i_m_axis_tready({N{1'b1}}),
    .o_m_axis_tdata(o_m_axis_tdata), .o_m_axis_tkeep(o_m_axis_tkeep),
    .o_m_axis_tlast(o_m_axis_tlast), .o_m_axis_tuser(o_m_axis_tuser),
    .i_apb_psel(1'b0), .i_apb_penable(1'b0), .i_apb_pwrite(1'b0), .i_apb_paddr(12'd0),
    .i_apb_pwdata(32'd0), .i_apb_pstrb(4'd0), .i_apb_pprot(3'd0),
    .o_apb_pready(o_apb_pready), .o_apb_prdata(o_apb_prdata), .o_apb_pslverr(o_apb_pslverr),
    .i_s_axil_awvalid(1'b0), .o_s_axil_awready(o_s_axil_awready), .i_s_axil_awaddr(32'd0),
    .i_s_axil_awprot(3'd0), .i_s_axil_wvalid(1'b0), .o_s_axil_wready(o_s_axil_wready),
    .i_s_axil_wdata(32'd0), .i_s_axil_wstrb(4'd0), .o_s_axil_bvalid(o_s_axil_bvalid),
    .i_s_axil_bready(1'b1), .o_s_axil_bresp(o_s_axil_bresp), .i_s_axil_arvalid(1'b0),
    .o_s_axil_arready(o_s_axil_arready), .i_s_axil_araddr(32'd0), .i_s_axil_arprot(3'd0),
    .o_s_axil_rvalid(o_s_axil_rvalid), .i_s_axil_rready(1'b1), .o_s_axil_rdata(o_s_axil_rdata),
    .o_s_axil_rresp(o_s_axil_rresp),
    .o_m_axil_awvalid(o_m_axil_awvalid), .i_m_axil_awready(1'b1), .o_m_axil_awaddr(o_m_axil_awaddr),
    .o_m_axil_awprot(o_m_axil_awprot), .o_m_axil_wvalid(o_m_axil_wvalid), .i_m_axil_wready(1'b1),
    .o_m_axil_wdata(o_m_axil_wdata), .o_m_axil_wstrb(o_m_axil_wstrb), .i_m_axil_bvalid(1'b0),
    .o_m_axil_bready(o_m_axil_bready), .i_m_axil_bresp(2'd0), .o_m_axil_arvalid(o_m_axil_arvalid),
    .i_m_axil_arready(1'b1), .o_m_axil_araddr(o_m_axil_araddr), .o_m_axil_arprot(o_m_axil_arprot),
    .i_m_axil_rvalid(1'b0), .o_m_axil_rready(o_m_axil_rready), .i_m_axil_rdata(32'd0),
    .i_m_axil_rresp(2'd0),
    .i_time(time_now), .i_frame_pulse(1'b0), .o_remote_frame_pulse(o_remote_frame_pulse),
    .o_time_offset(o_time_offset),
    .o_phy_tx_valid(o_phy_tx_valid), .o_phy_tx_data(o_phy_tx_data),
    .i_phy_rx_valid(rx_valid), .i_phy_rx_data(rx_data),
    .o_phy_train_req(o_phy_train_req), .i_phy_train_done(train_done),
    .o_phy_lp_req(o_phy_lp_req), .i_phy_lp_ack(lp_ack),
    .o_link_state(o_link_state), .o_err_count(o_err_count), .o_replay_count(o_replay_count),
    .o_irq(o_irq)
  );

  wire [N*2+19-1:0] control = {
    o_s_axis_tready, o_m_axis_tvalid, o_apb_pready,
    o_s_axil_awready, o_s_axil_wready, o_s_axil_bvalid, o_s_axil_arready, o_s_axil_rvalid,
    o_m_axil_awvalid, o_m_axil_wvalid, o_m_axil_bready, o_m_axil_arvalid, o_m_axil_rready,
    o_remote_frame_pulse, o_phy_tx_valid, o_phy_train_req, o_phy_lp_req, o_link_state, o_irq
  };

  task automatic show_unknown(input int cycle);
    $display("ERROR cycle %0d: control outputs not known", cycle);
    $display("  o_s_axis_tready=%b o_m_axis_tvalid=%b o_apb_pready=%b", o_s_axis_tready,
      o_m_axis_tvalid, o_apb_pready);
    $display("  s_axil aw/w/b/ar/r=%b%b%b%b%b m_axil aw/w/b/ar/r=%b%b%b%b%b", o_s_axil_awready,
      o_s_axil_wready, o_s_axil_bvalid, o_s_axil_arready, o_s_axil_rvalid, o_m_axil_awvalid,
      o_m_axil_wvalid, o_m_axil_bready, o_m_axil_arvalid, o_m_axil_rready);
    $display("  frame_pulse=%b tx_valid=%b train_req=%b lp_req=%b link_state=%b irq=%b",
      o_remote_frame_pulse, o_phy_tx_valid, o_phy_train_req, o_phy_lp_req, o_link_state, o_irq);
  endtask

  int errors = 0;
  int unknown_data_bits = 0;
  initial begin
    for (int cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle++) begin
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      @(negedge clk);
      // unknown data outputs show the start from X
      if (cycle == 0) unknown_data_bits = $countbits({o_phy_tx_data, o_m_axis_tdata,
        o_time_offset, o_err_count, o_replay_count}, 1'bx);
      if (cycle >= RESET_CYCLES - 1 && ^control === 1'bx) begin
        if (errors < 5) show_unknown(cycle);
        errors++;
      end
    end
    $display("RESULT unknown_data_bits_at_first_cycle %0d link_state_at_end %b",
      unknown_data_bits, o_link_state);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d cycles with unknown control outputs", errors);
    $finish;
  end
endmodule
