module bl_ingress #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                              i_s_axis_tvalid,
  output logic [NUM_CHANNELS-1:0]                              o_s_axis_tready,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] i_s_axis_tdata,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0] i_s_axis_tkeep,
  input  logic [NUM_CHANNELS-1:0]                              i_s_axis_tlast,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_USER_WIDTH-1:0] i_s_axis_tuser,

  input logic [7:0] i_hold_cycles,

  output logic [NUM_CHANNELS-1:0]                                          o_wr_req,
  output logic [NUM_CHANNELS-1:0]                                          o_wr_urgent,
  output logic [NUM_CHANNELS-1:0]                                          o_wr_early,
  output logic [NUM_CHANNELS-1:0]                                          o_wr_commit,
  output logic [NUM_CHANNELS-1:0][               bl_pkg::SEGBUF_BANKS-1:0] o_wr_bank,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_wr_word,
  input  logic [NUM_CHANNELS-1:0]                                          i_wr_grant,

  output logic [NUM_CHANNELS-1:0][bl_pkg::INGRESS_SLOTS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0] o_slot_data,

  output logic [NUM_CHANNELS-1:0] o_desc_push,
  output bl_pkg::seg_desc_t [NUM_CHANNELS-1:0] o_desc,
  output logic [NUM_CHANNELS-1:0] o_desc_done,
  input logic [NUM_CHANNELS-1:0][1:0] i_desc_free,
  input logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] i_region_head,

  output logic o_busy
);

  // hold timer count and deadline, shared by the ports
  logic [7:0] hold_now_r;
  logic [7:0] hold_deadline;
  logic       hold_one;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_now_r <= '0;
    end else begin
      hold_now_r <= hold_now_r + 8'd1;
    end
  end

  assign hold_deadline = hold_now_r + i_hold_cycles - 8'd1;
  assign hold_one      = i_hold_cycles <= 8'd1;

  logic [NUM_CHANNELS-1:0] port_busy;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_port
    bl_ingress_port #(
      .CHANNEL(c)
    ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tvalid       (i_s_axis_tvalid[c]),
      .o_tready       (o_s_axis_tready[c]),
      .i_tdata        (i_s_axis_tdata[c]),
      .i_tkeep        (i_s_axis_tkeep[c]),
      .i_tlast        (i_s_axis_tlast[c]),
      .i_tuser        (i_s_axis_tuser[c]),
      .i_hold_now     (hold_now_r),
      .i_hold_deadline(hold_deadline),
      .i_hold_one     (hold_one),
      .o_wr_req       (o_wr_req[c]),
      .o_wr_urgent    (o_wr_urgent[c]),
      .o_wr_early     (o_wr_early[c]),
      .o_wr_commit    (o_wr_commit[c]),
      .o_wr_bank      (o_wr_bank[c]),
      .o_wr_word      (o_wr_word[c]),
      .i_wr_grant     (i_wr_grant[c]),
      .o_slot_data    (o_slot_data[c]),
      .o_desc_push    (o_desc_push[c]),
      .o_desc         (o_desc[c]),
      .o_desc_done    (o_desc_done[c]),
      .i_desc_free    (i_desc_free[c]),
      .i_region_head  (i_region_head[c]),
      .o_busy         (port_busy[c])
    );
  end

  assign o_busy = |port_busy;

`ifndef SYNTHESIS
  a_grant_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_grant & ~o_wr_req) == '0)
  else $error("ingress: grant without a request");

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_port_checks
    a_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(o_wr_bank[c]))
    else $error("ingress: port %0d asks for bank set %b", c, o_wr_bank[c]);
  end
`endif

endmodule
