module bl_tunnel_axil_mgr #(
    parameter int unsigned DEPTH = bl_pkg::TUNNEL_FIFO_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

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

    input logic i_flush,

    input logic                                i_req_valid,
    input logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0] i_req_data,

    output logic                                o_rsp_valid,
    output logic [   bl_pkg::SEG_LEN_WIDTH-1:0] o_rsp_len,
    output logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0] o_rsp_data,
    input  logic                                i_rsp_pop,

    output bl_pkg::credit_count_t o_credit_req,
    output logic                  o_busy
);

  import bl_pkg::*;

  localparam int unsigned INDEX_WIDTH = $clog2(DEPTH);
  localparam int unsigned POINTER_WIDTH = INDEX_WIDTH + 1;
  localparam int unsigned TAG_WIDTH = TUNNEL_TAG_WIDTH;
  localparam int unsigned ADDR_WIDTH = AXIL_ADDR_WIDTH;
  localparam int unsigned DATA_WIDTH = AXIL_DATA_WIDTH;
  localparam int unsigned STRB_WIDTH = AXIL_STRB_WIDTH;

  localparam logic [SEG_LEN_WIDTH-1:0] WRITE_RSP_LEN = SEG_LEN_WIDTH'(2);
  localparam logic [SEG_LEN_WIDTH-1:0] READ_RSP_LEN = SEG_LEN_WIDTH'(6);

  // request segment fields
  localparam int unsigned REQ_TAG_LSB = 0;
  localparam int unsigned REQ_WRITE_BIT = 8;
  localparam int unsigned REQ_PROT_LSB = 9;
  localparam int unsigned REQ_STRB_LSB = 12;
  localparam int unsigned REQ_ADDR_LSB = 16;
  localparam int unsigned REQ_DATA_LSB = 48;
  localparam int unsigned REQ_WIDTH = REQ_DATA_LSB + DATA_WIDTH;

  // response segment fields
  localparam int unsigned RSP_TAG_LSB = 0;
  localparam int unsigned RSP_CODE_LSB = 8;
  localparam int unsigned RSP_WRITE_BIT = 10;
  localparam int unsigned RSP_DATA_LSB = 16;

  // request receive queue
  logic [DEPTH-1:0][REQ_WIDTH-1:0] queue;
  logic [POINTER_WIDTH-1:0] queue_rd_r;
  logic [POINTER_WIDTH-1:0] queue_wr_r;
  logic queue_empty;
  logic queue_full;
  logic push;
  logic [REQ_WIDTH-1:0] head_req;
  logic head_write;

  assign queue_empty = queue_rd_r == queue_wr_r;
  assign queue_full = (queue_wr_r - queue_rd_r) == POINTER_WIDTH'(DEPTH);
  assign push = i_req_valid && !i_flush && !queue_full;
  // queue head
  logic [DEPTH-1:0] queue_select;

  always_comb begin
    queue_select = '0;
    queue_select[queue_rd_r[INDEX_WIDTH-1:0]] = 1'b1;
    head_req = '0;
    for (int i = 0; i < DEPTH; i++) begin
      head_req = head_req | (queue[i] & {REQ_WIDTH{queue_select[i]}});
    end
  end

  assign head_write = head_req[REQ_WRITE_BIT];

  for (genvar i = 0; i < DEPTH; i++) begin : g_queue
    logic load;
    logic load_gclk;
    logic [REQ_WIDTH-1:0] request_r;

    assign load = push && queue_wr_r[INDEX_WIDTH-1:0] == INDEX_WIDTH'(i);

    bl_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (load),
        .i_test_en(1'b0),
        .o_gclk   (load_gclk)
    );

    always_ff @(posedge load_gclk) begin
      request_r <= i_req_data[REQ_WIDTH-1:0];
    end

    assign queue[i] = request_r;
  end

  // response slots, allocated in issue order
  logic [DEPTH-1:0] slot_write;
  logic [DEPTH-1:0][TAG_WIDTH-1:0] slot_tag;
  logic [DEPTH-1:0][1:0] slot_resp;
  logic [DEPTH-1:0][DATA_WIDTH-1:0] slot_data;
  logic [DEPTH-1:0] slot_filled_r;
  logic [DEPTH-1:0] slot_discard_r;
  logic [POINTER_WIDTH-1:0] slot_head_r;
  logic [POINTER_WIDTH-1:0] slot_tail_r;
  logic [INDEX_WIDTH-1:0] slot_head_index;
  logic [INDEX_WIDTH-1:0] slot_tail_index;
  logic slot_free;
  logic slot_ready;
  logic slot_drop;
  logic slot_pop;

  // issue stage
  logic awvalid_r;
  logic wvalid_r;
  logic arvalid_r;
  logic [ADDR_WIDTH-1:0] addr_r;
  logic [2:0] prot_r;
  logic [DATA_WIDTH-1:0] wdata_r;
  logic [STRB_WIDTH-1:0] wstrb_r;
  logic aw_busy;
  logic w_busy;
  logic ar_busy;
  logic issue;

  assign aw_busy = awvalid_r && !i_m_axil_awready;
  assign w_busy = wvalid_r && !i_m_axil_wready;
  assign ar_busy = arvalid_r && !i_m_axil_arready;
  assign slot_free = (slot_tail_r - slot_head_r) != POINTER_WIDTH'(DEPTH);
  assign issue = !queue_empty && slot_free && !aw_busy && !w_busy && !ar_busy && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_rd_r <= '0;
      queue_wr_r <= '0;
    end else if (i_flush) begin
      queue_rd_r <= '0;
      queue_wr_r <= '0;
    end else begin
      queue_rd_r <= queue_rd_r + POINTER_WIDTH'(issue);
      queue_wr_r <= queue_wr_r + POINTER_WIDTH'(push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      wvalid_r  <= 1'b0;
      arvalid_r <= 1'b0;
    end else begin
      awvalid_r <= issue ? head_write : aw_busy;
      wvalid_r  <= issue ? head_write : w_busy;
      arvalid_r <= issue ? !head_write : ar_busy;
    end
  end

  logic issue_gclk;

  bl_clock_gate u_issue_gate (
      .i_clk    (i_clk),
      .i_en     (issue),
      .i_test_en(1'b0),
      .o_gclk   (issue_gclk)
  );

  always_ff @(posedge issue_gclk) begin
    addr_r  <= head_req[REQ_ADDR_LSB+:ADDR_WIDTH];
    prot_r  <= head_req[REQ_PROT_LSB+:3];
    wdata_r <= head_req[REQ_DATA_LSB+:DATA_WIDTH];
    wstrb_r <= head_req[REQ_STRB_LSB+:STRB_WIDTH];
  end

  assign o_m_axil_awvalid = awvalid_r && i_rst_n;
  assign o_m_axil_awaddr  = addr_r;
  assign o_m_axil_awprot  = prot_r;
  assign o_m_axil_wvalid  = wvalid_r && i_rst_n;
  assign o_m_axil_wdata   = wdata_r;
  assign o_m_axil_wstrb   = wstrb_r;
  assign o_m_axil_arvalid = arvalid_r && i_rst_n;
  assign o_m_axil_araddr  = addr_r;
  assign o_m_axil_arprot  = prot_r;

  // every issued access owns a slot, so responses are always taken
  assign o_m_axil_bready  = i_rst_n;
  assign o_m_axil_rready  = i_rst_n;

  // slot order of issued writes and reads
  logic [DEPTH-1:0][INDEX_WIDTH-1:0] write_order_r;
  logic [DEPTH-1:0][INDEX_WIDTH-1:0] read_order_r;
  logic [POINTER_WIDTH-1:0] write_order_rd_r;
  logic [POINTER_WIDTH-1:0] write_order_wr_r;
  logic [POINTER_WIDTH-1:0] read_order_rd_r;
  logic [POINTER_WIDTH-1:0] read_order_wr_r;
  logic b_take;
  logic r_take;
  logic [INDEX_WIDTH-1:0] b_slot;
  logic [INDEX_WIDTH-1:0] r_slot;

  assign slot_head_index = slot_head_r[INDEX_WIDTH-1:0];
  assign slot_tail_index = slot_tail_r[INDEX_WIDTH-1:0];
  assign b_take = i_m_axil_bvalid && o_m_axil_bready;
  assign r_take = i_m_axil_rvalid && o_m_axil_rready;
  assign b_slot = write_order_r[write_order_rd_r[INDEX_WIDTH-1:0]];
  assign r_slot = read_order_r[read_order_rd_r[INDEX_WIDTH-1:0]];

  always_ff @(posedge i_clk) begin
    if (issue && head_write) begin
      write_order_r[write_order_wr_r[INDEX_WIDTH-1:0]] <= slot_tail_index;
    end
    if (issue && !head_write) begin
      read_order_r[read_order_wr_r[INDEX_WIDTH-1:0]] <= slot_tail_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_order_rd_r <= '0;
      write_order_wr_r <= '0;
      read_order_rd_r  <= '0;
      read_order_wr_r  <= '0;
    end else begin
      write_order_wr_r <= write_order_wr_r + POINTER_WIDTH'(issue && head_write);
      read_order_wr_r  <= read_order_wr_r + POINTER_WIDTH'(issue && !head_write);
      write_order_rd_r <= write_order_rd_r + POINTER_WIDTH'(b_take);
      read_order_rd_r  <= read_order_rd_r + POINTER_WIDTH'(r_take);
    end
  end

  // slot contents
  logic [DEPTH-1:0] slot_fill;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_fill[i] = (b_take && b_slot == INDEX_WIDTH'(i)) || (r_take && r_slot == INDEX_WIDTH'(i));
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    logic load;
    logic load_gclk;
    logic fill_gclk;
    logic write_r;
    logic [TAG_WIDTH-1:0] tag_r;
    logic [1:0] resp_r;
    logic [DATA_WIDTH-1:0] data_r;

    assign load = issue && slot_tail_index == INDEX_WIDTH'(i);

    bl_clock_gate u_load_gate (
        .i_clk    (i_clk),
        .i_en     (load),
        .i_test_en(1'b0),
        .o_gclk   (load_gclk)
    );

    bl_clock_gate u_fill_gate (
        .i_clk    (i_clk),
        .i_en     (slot_fill[i]),
        .i_test_en(1'b0),
        .o_gclk   (fill_gclk)
    );

    always_ff @(posedge load_gclk) begin
      write_r <= head_write;
      tag_r   <= head_req[REQ_TAG_LSB+:TAG_WIDTH];
    end

    // a write response keeps whatever data it caught, the segment masks it
    always_ff @(posedge fill_gclk) begin
      resp_r <= (b_take && b_slot == INDEX_WIDTH'(i)) ? i_m_axil_bresp : i_m_axil_rresp;
      data_r <= i_m_axil_rdata;
    end

    assign slot_write[i] = write_r;
    assign slot_tag[i]   = tag_r;
    assign slot_resp[i]  = resp_r;
    assign slot_data[i]  = data_r;
  end

  // a flush marks every slot, because an access already issued must still
  // complete on the port and its response belongs to the old peer
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (!i_rst_n) begin
        slot_filled_r[i]  <= 1'b0;
        slot_discard_r[i] <= 1'b0;
      end else begin
        if (issue && slot_tail_index == INDEX_WIDTH'(i)) begin
          slot_filled_r[i] <= 1'b0;
        end else if (slot_fill[i]) begin
          slot_filled_r[i] <= 1'b1;
        end

        if (i_flush) begin
          slot_discard_r[i] <= 1'b1;
        end else if (issue && slot_tail_index == INDEX_WIDTH'(i)) begin
          slot_discard_r[i] <= 1'b0;
        end
      end
    end
  end

  // response segments
  logic [DEPTH-1:0] slot_select;
  logic head_filled;
  logic head_discard;
  logic head_slot_write;
  logic [TAG_WIDTH-1:0] head_tag;
  logic [1:0] head_resp;
  logic [DATA_WIDTH-1:0] head_data;

  always_comb begin
    slot_select = '0;
    slot_select[slot_head_index] = 1'b1;
    head_filled = |(slot_filled_r & slot_select);
    head_discard = |(slot_discard_r & slot_select);
    head_slot_write = |(slot_write & slot_select);
    head_tag = '0;
    head_resp = '0;
    head_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      head_tag  = head_tag | (slot_tag[i] & {TAG_WIDTH{slot_select[i]}});
      head_resp = head_resp | (slot_resp[i] & {2{slot_select[i]}});
      head_data = head_data | (slot_data[i] & {DATA_WIDTH{slot_select[i]}});
    end
  end

  assign slot_ready = slot_head_r != slot_tail_r && head_filled;
  assign slot_drop = slot_ready && head_discard;
  assign o_rsp_valid = slot_ready && !head_discard && !i_flush;
  assign slot_pop = slot_drop || (i_rsp_pop && o_rsp_valid);

  always_comb begin
    o_rsp_data = '0;
    o_rsp_data[RSP_TAG_LSB+:TAG_WIDTH] = head_tag;
    o_rsp_data[RSP_CODE_LSB+:2] = head_resp;
    o_rsp_data[RSP_WRITE_BIT] = head_slot_write;
    o_rsp_data[RSP_DATA_LSB+:DATA_WIDTH] = head_data & {DATA_WIDTH{!head_slot_write}};
  end

  assign o_rsp_len = head_slot_write ? WRITE_RSP_LEN : READ_RSP_LEN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_head_r <= '0;
      slot_tail_r <= '0;
    end else begin
      slot_head_r <= slot_head_r + POINTER_WIDTH'(slot_pop);
      slot_tail_r <= slot_tail_r + POINTER_WIDTH'(issue);
    end
  end

  // request credits, an entry is freed when its access is issued
  credit_count_t credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      credit_r <= '0;
    end else if (issue) begin
      credit_r <= credit_r + CREDIT_COUNT_WIDTH'(1);
    end
  end

  assign o_credit_req = credit_r;
  assign o_busy = o_rsp_valid;

  logic unused_req;
  assign unused_req = ^i_req_data[TUNNEL_SEG_WIDTH-1:REQ_WIDTH];

`ifndef SYNTHESIS
  a_awvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axil_awvalid && !i_m_axil_awready
    |=> o_m_axil_awvalid && $stable(
      o_m_axil_awaddr
  ) && $stable(
      o_m_axil_awprot
  ))
  else $error("bl_tunnel_axil_mgr: AWVALID or AW payload changed before AWREADY");

  a_wvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axil_wvalid && !i_m_axil_wready
    |=> o_m_axil_wvalid && $stable(
      o_m_axil_wdata
  ) && $stable(
      o_m_axil_wstrb
  ))
  else $error("bl_tunnel_axil_mgr: WVALID or W payload changed before WREADY");

  a_arvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axil_arvalid && !i_m_axil_arready
    |=> o_m_axil_arvalid && $stable(
      o_m_axil_araddr
  ) && $stable(
      o_m_axil_arprot
  ))
  else $error("bl_tunnel_axil_mgr: ARVALID or AR payload changed before ARREADY");

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !i_flush |-> !queue_full)
  else $error("bl_tunnel_axil_mgr: request arrived without credit");

  a_queue_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !queue_empty)
  else $error("bl_tunnel_axil_mgr: issue from an empty request queue");

  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_tail_r - slot_head_r) <= POINTER_WIDTH'(DEPTH))
  else $error("bl_tunnel_axil_mgr: response slots overcommitted");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take |-> write_order_rd_r != write_order_wr_r && !slot_filled_r[b_slot])
  else $error("bl_tunnel_axil_mgr: write response without an issued write");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_take |-> read_order_rd_r != read_order_wr_r && !slot_filled_r[r_slot])
  else $error("bl_tunnel_axil_mgr: read response without an issued read");

  a_rsp_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_pop |-> o_rsp_valid)
  else $error("bl_tunnel_axil_mgr: response popped while none is offered");
`endif

endmodule
