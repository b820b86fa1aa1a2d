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

  output logic [NUM_CHANNELS-1:0]                                    o_wr_req,
  output logic [NUM_CHANNELS-1:0][         bl_pkg::SEGBUF_BANKS-1:0] o_wr_banks,
  input  logic [NUM_CHANNELS-1:0]                                    i_wr_grant,
  input  logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::INGRESS_LANES)-1:0] i_wr_lane,

  output logic [bl_pkg::SEGBUF_BANKS-1:0]                                        o_bank_wr_en,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][$clog2(bl_pkg::SEGBUF_BANK_DEPTH)-1:0] o_bank_wr_addr,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][                                 63:0] o_bank_wr_data,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][                                  7:0] o_bank_wr_mask,

  output logic              [NUM_CHANNELS-1:0]                                        o_desc_push,
  output bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                                        o_desc,
  input  logic              [NUM_CHANNELS-1:0][                                  1:0] i_desc_free,
  input  logic              [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] i_region_head,

  output logic o_busy
);

  import bl_pkg::*;

  localparam int unsigned WORD_WIDTH = $clog2(SEGBUF_REGION_WORDS);
  localparam int unsigned ROW_WIDTH = $clog2(SEGBUF_BANK_DEPTH);
  localparam int unsigned PAIR_WAIT = 5;

  // the timer closes a segment this many cycles after the grant of its
  // first byte, which is at least one cycle after that byte was accepted
  logic [7:0] hold_limit;
  assign hold_limit = (i_hold_cycles == 8'd0) ? 8'd0 : i_hold_cycles - 8'd1;

  // ports
  logic [NUM_CHANNELS-1:0] op_head;
  logic [NUM_CHANNELS-1:0] op_both;
  logic [NUM_CHANNELS-1:0][2:0] op_byte;
  logic [NUM_CHANNELS-1:0][WORD_WIDTH-1:0] op_word;
  logic [NUM_CHANNELS-1:0][1:0][AXIS_DATA_WIDTH-1:0] entry_data;
  logic [NUM_CHANNELS-1:0][1:0][AXIS_KEEP_WIDTH-1:0] entry_keep;
  logic [NUM_CHANNELS-1:0] port_busy;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_port
    bl_ingress_port #(
      .CHANNEL  (c),
      .PAIR_WAIT(PAIR_WAIT)
    ) u_port (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tvalid     (i_s_axis_tvalid[c]),
      .o_tready     (o_s_axis_tready[c]),
      .i_tdata      (i_s_axis_tdata[c]),
      .i_tkeep      (i_s_axis_tkeep[c]),
      .i_tlast      (i_s_axis_tlast[c]),
      .i_tuser      (i_s_axis_tuser[c]),
      .i_hold_limit (hold_limit),
      .o_wr_req     (o_wr_req[c]),
      .o_wr_banks   (o_wr_banks[c]),
      .i_wr_grant   (i_wr_grant[c]),
      .o_op_head    (op_head[c]),
      .o_op_both    (op_both[c]),
      .o_op_byte    (op_byte[c]),
      .o_op_word    (op_word[c]),
      .o_entry_data (entry_data[c]),
      .o_entry_keep (entry_keep[c]),
      .o_desc_push  (o_desc_push[c]),
      .o_desc       (o_desc[c]),
      .i_desc_free  (i_desc_free[c]),
      .i_region_head(i_region_head[c]),
      .o_busy       (port_busy[c])
    );
  end

  // lanes
  logic [INGRESS_LANES-1:0][SEGBUF_BANKS-1:0] lane_en;
  logic [INGRESS_LANES-1:0][SEGBUF_BANKS-1:0][ROW_WIDTH-1:0] lane_addr;
  logic [INGRESS_LANES-1:0][SEGBUF_BANKS-1:0][63:0] lane_data;
  logic [INGRESS_LANES-1:0][SEGBUF_BANKS-1:0][7:0] lane_mask;
  logic [INGRESS_LANES-1:0] lane_busy;

  for (genvar l = 0; l < INGRESS_LANES; l++) begin : g_lane
    bl_ingress_lane #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .LANE        (l)
    ) u_lane (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_grant  (i_wr_grant),
      .i_wr_lane   (i_wr_lane),
      .i_op_head   (op_head),
      .i_op_both   (op_both),
      .i_op_byte   (op_byte),
      .i_op_word   (op_word),
      .i_entry_data(entry_data),
      .i_entry_keep(entry_keep),
      .o_bank_en   (lane_en[l]),
      .o_bank_addr (lane_addr[l]),
      .o_bank_data (lane_data[l]),
      .o_bank_mask (lane_mask[l]),
      .o_busy      (lane_busy[l])
    );
  end

  // bank writes; the allocator never gives one bank to two lanes
  logic [SEGBUF_BANKS-1:0] bank_en_nxt;
  logic [SEGBUF_BANKS-1:0][ROW_WIDTH-1:0] bank_addr_nxt;
  logic [SEGBUF_BANKS-1:0][63:0] bank_data_nxt;
  logic [SEGBUF_BANKS-1:0][7:0] bank_mask_nxt;
  logic [SEGBUF_BANKS-1:0] bank_en_r;

  always_comb begin
    bank_en_nxt   = '0;
    bank_addr_nxt = '0;
    bank_data_nxt = '0;
    bank_mask_nxt = '0;
    for (int l = 0; l < INGRESS_LANES; l++) begin
      bank_en_nxt   = bank_en_nxt | lane_en[l];
      bank_addr_nxt = bank_addr_nxt | lane_addr[l];
      bank_data_nxt = bank_data_nxt | lane_data[l];
      bank_mask_nxt = bank_mask_nxt | lane_mask[l];
    end
  end

  always_ff @(posedge i_clk) begin
    o_bank_wr_addr <= bank_addr_nxt;
    o_bank_wr_data <= bank_data_nxt;
    o_bank_wr_mask <= bank_mask_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_en_r <= '0;
    end else begin
      bank_en_r <= bank_en_nxt;
    end
  end

  assign o_bank_wr_en = bank_en_r;
  assign o_busy = (|port_busy) || (|lane_busy) || (|bank_en_r);

`ifndef SYNTHESIS
  // banks requested by each lane's port, one cycle later
  logic [INGRESS_LANES-1:0][SEGBUF_BANKS-1:0] lane_banks_r;
  logic [ NUM_CHANNELS-1:0][SEGBUF_BANKS-1:0] granted_banks;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < INGRESS_LANES; l++) begin
      lane_banks_r[l] <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_rst_n && i_wr_grant[c] && 32'(i_wr_lane[c]) == l) begin
          lane_banks_r[l] <= o_wr_banks[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      granted_banks[c] = i_wr_grant[c] ? o_wr_banks[c] : '0;
    end
  end

  a_grant_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_grant & ~o_wr_req) == '0);

  for (genvar b = 0; b < SEGBUF_BANKS; b++) begin : g_bank_check
    logic [INGRESS_LANES-1:0] writers;
    logic [ NUM_CHANNELS-1:0] claims;
    for (genvar l = 0; l < INGRESS_LANES; l++) begin : g_writer
      assign writers[l] = lane_en[l][b];
    end
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_claim
      assign claims[c] = granted_banks[c][b];
    end

    a_bank_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(writers));

    a_bank_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(claims));
  end

  for (genvar l = 0; l < INGRESS_LANES; l++) begin : g_lane_check
    a_lane_banks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_en[l] == lane_banks_r[l]);
  end
`endif

endmodule
