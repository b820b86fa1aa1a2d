module bl_tunnel_axil_sub #(
    parameter int unsigned OUTSTANDING = bl_pkg::TUNNEL_OUTSTANDING
) (
    input logic i_clk,
    input logic i_rst_n,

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

    input logic [15:0] i_timeout,
    input logic        i_refuse,
    input logic        i_flush,

    output logic                                o_req_valid,
    output logic [   bl_pkg::SEG_LEN_WIDTH-1:0] o_req_len,
    output logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0] o_req_data,
    input  logic                                i_req_pop,
    output logic                                o_req_credited,
    input  logic                                i_req_sent,
    input  logic                                i_req_dropped,
    output logic                                o_req_stale,

    input logic                                i_rsp_valid,
    input logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0] i_rsp_data,

    output bl_pkg::credit_count_t o_credit_rsp,
    output logic                  o_timeout,
    output logic                  o_stale,
    output logic                  o_busy
);

  import bl_pkg::*;

  localparam int unsigned INDEX_WIDTH = $clog2(OUTSTANDING);
  localparam int unsigned POINTER_WIDTH = INDEX_WIDTH + 1;
  localparam int unsigned TAG_WIDTH = TUNNEL_TAG_WIDTH;
  localparam int unsigned TIMER_WIDTH = 16;
  localparam int unsigned CLOCK_WIDTH = TIMER_WIDTH + 2;
  localparam int unsigned ADDR_WIDTH = AXIL_ADDR_WIDTH;
  localparam int unsigned DATA_WIDTH = AXIL_DATA_WIDTH;
  localparam int unsigned STRB_WIDTH = AXIL_STRB_WIDTH;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [SEG_LEN_WIDTH-1:0] READ_REQ_LEN = SEG_LEN_WIDTH'(6);
  localparam logic [SEG_LEN_WIDTH-1:0] WRITE_REQ_LEN = SEG_LEN_WIDTH'(10);

  // request segment fields
  localparam int unsigned REQ_TAG_LSB = 0;
  localparam int unsigned REQ_WRITE_BIT = 8;
  localparam int unsigned REQ_PROT_LSB = 9;
  localparam int unsigned REQ_STRB_LSB = 12;
  localparam int unsigned REQ_ADDR_LSB = 16;
  localparam int unsigned REQ_DATA_LSB = 48;

  // response segment fields
  localparam int unsigned RSP_TAG_LSB = 0;
  localparam int unsigned RSP_CODE_LSB = 8;
  localparam int unsigned RSP_WRITE_BIT = 10;
  localparam int unsigned RSP_DATA_LSB = 16;

  // write and read holding registers
  logic aw_held_r;
  logic w_held_r;
  logic [ADDR_WIDTH-1:0] aw_addr_r;
  logic [2:0] aw_prot_r;
  logic [DATA_WIDTH-1:0] w_data_r;
  logic [STRB_WIDTH-1:0] w_strb_r;
  logic ar_held_r;
  logic ar_behind_r;
  logic [ADDR_WIDTH-1:0] ar_addr_r;
  logic [2:0] ar_prot_r;

  // handshakes left waiting in the previous cycle
  logic aw_waiting_r;
  logic w_waiting_r;
  logic ar_waiting_r;

  // Access table pointers, head <= match <= send <= tail. Match, send and tail
  // count every queued access in full, so they are also the tags of their
  // entries. Pointers are never more than OUTSTANDING apart, so they are
  // compared on their low bits only.
  logic [POINTER_WIDTH-1:0] head_r;
  logic [TAG_WIDTH-1:0] match_r;
  logic [TAG_WIDTH-1:0] send_r;
  logic [TAG_WIDTH-1:0] tail_r;
  logic [POINTER_WIDTH-1:0] head_nxt;
  logic [TAG_WIDTH-1:0] match_nxt;
  logic [TAG_WIDTH-1:0] send_nxt;
  logic [TAG_WIDTH-1:0] tail_nxt;
  logic [POINTER_WIDTH-1:0] match_low;
  logic [POINTER_WIDTH-1:0] send_low;
  logic [POINTER_WIDTH-1:0] tail_low;
  logic [INDEX_WIDTH-1:0] head_index;
  logic [INDEX_WIDTH-1:0] match_index;
  logic [INDEX_WIDTH-1:0] send_index;
  logic [INDEX_WIDTH-1:0] tail_index;

  // access table entries
  logic [OUTSTANDING-1:0] entry_write;
  logic [OUTSTANDING-1:0][2:0] entry_prot;
  logic [OUTSTANDING-1:0][STRB_WIDTH-1:0] entry_strb;
  logic [OUTSTANDING-1:0][ADDR_WIDTH-1:0] entry_addr;
  logic [OUTSTANDING-1:0][DATA_WIDTH-1:0] entry_data;
  logic [OUTSTANDING-1:0][1:0] entry_resp;
  logic [OUTSTANDING-1:0][CLOCK_WIDTH-1:0] entry_deadline;

  logic [POINTER_WIDTH-1:0] used;
  logic table_full;
  logic [POINTER_WIDTH-1:0] reserved;
  logic [POINTER_WIDTH-1:0] free;
  logic write_held;
  logic write_full;
  logic write_claim;
  logic offer_write;
  logic offer_read;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic aw_held_nxt;
  logic w_held_nxt;
  logic enq_write;
  logic enq_read;
  logic enq;

  logic flush_all;
  logic pending;
  logic outstanding;
  logic rsp_hit;
  logic rsp_stale;
  logic expire;
  logic withdraw;
  logic pop;

  logic head_done;
  logic b_take;
  logic r_take;

  credit_count_t credit_r;
  logic timeout_r;
  logic stale_r;

  // requests handed to the transmitter
  logic [POINTER_WIDTH-1:0] unsent_r;
  logic [POINTER_WIDTH-1:0] held_credit_r;
  logic credited_pop;

  assign head_index = head_r[INDEX_WIDTH-1:0];
  assign match_index = match_r[INDEX_WIDTH-1:0];
  assign send_index = send_r[INDEX_WIDTH-1:0];
  assign tail_index = tail_r[INDEX_WIDTH-1:0];

  // acceptance, a table entry is reserved by the first handshake of an access
  assign match_low = match_r[POINTER_WIDTH-1:0];
  assign send_low = send_r[POINTER_WIDTH-1:0];
  assign tail_low = tail_r[POINTER_WIDTH-1:0];
  assign used = tail_low - head_r;
  assign table_full = used == POINTER_WIDTH'(OUTSTANDING);
  assign write_held = aw_held_r || w_held_r;
  assign write_full = aw_held_r && w_held_r;
  assign reserved = used + POINTER_WIDTH'(write_held) + POINTER_WIDTH'(ar_held_r);
  assign free = POINTER_WIDTH'(OUTSTANDING) - reserved;

  // The readies depend on registers only, as AXI allows no path from an input
  // to an output. The last free entry goes to a write only when AW and W were
  // both left waiting in the previous cycle, because both are then still valid
  // and are taken together. Otherwise it is offered to a read.
  assign write_claim = aw_waiting_r && w_waiting_r && (!ar_waiting_r || ar_held_r);
  assign offer_write = free > POINTER_WIDTH'(1) || (free == POINTER_WIDTH'(1) && write_claim);
  assign offer_read = free > POINTER_WIDTH'(1) || (free == POINTER_WIDTH'(1) && !write_claim);

  assign o_s_axil_awready = i_rst_n && !aw_held_r && (w_held_r || offer_write);
  assign o_s_axil_wready = i_rst_n && !w_held_r && (aw_held_r || offer_write);
  assign o_s_axil_arready = i_rst_n && !ar_held_r && offer_read;

  assign aw_take = i_s_axil_awvalid && o_s_axil_awready;
  assign w_take = i_s_axil_wvalid && o_s_axil_wready;
  assign ar_take = i_s_axil_arvalid && o_s_axil_arready;

  // An older read goes ahead of a write. Nothing is queued in a cycle that
  // completes an access, so the table takes one result word per cycle.
  assign enq_read = ar_held_r && !ar_behind_r && !rsp_hit;
  assign enq_write = write_full && !(ar_held_r && !ar_behind_r) && !rsp_hit;
  assign enq = enq_read || enq_write;

  assign aw_held_nxt = (aw_held_r && !enq_write) || aw_take;
  assign w_held_nxt = (w_held_r && !enq_write) || w_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r    <= 1'b0;
      w_held_r     <= 1'b0;
      ar_held_r    <= 1'b0;
      ar_behind_r  <= 1'b0;
      aw_waiting_r <= 1'b0;
      w_waiting_r  <= 1'b0;
      ar_waiting_r <= 1'b0;
    end else begin
      aw_held_r    <= aw_held_nxt;
      w_held_r     <= w_held_nxt;
      ar_held_r    <= ar_take || (ar_held_r && !enq_read);
      aw_waiting_r <= i_s_axil_awvalid && !o_s_axil_awready;
      w_waiting_r  <= i_s_axil_wvalid && !o_s_axil_wready;
      ar_waiting_r <= i_s_axil_arvalid && !o_s_axil_arready;
      if (ar_take) begin
        ar_behind_r <= aw_held_nxt && w_held_nxt;
      end else if (enq_write) begin
        ar_behind_r <= 1'b0;
      end
    end
  end

  logic aw_gclk;
  logic w_gclk;
  logic ar_gclk;

  bl_clock_gate u_aw_gate (
      .i_clk    (i_clk),
      .i_en     (aw_take),
      .i_test_en(1'b0),
      .o_gclk   (aw_gclk)
  );

  bl_clock_gate u_w_gate (
      .i_clk    (i_clk),
      .i_en     (w_take),
      .i_test_en(1'b0),
      .o_gclk   (w_gclk)
  );

  bl_clock_gate u_ar_gate (
      .i_clk    (i_clk),
      .i_en     (ar_take),
      .i_test_en(1'b0),
      .o_gclk   (ar_gclk)
  );

  always_ff @(posedge aw_gclk) begin
    aw_addr_r <= i_s_axil_awaddr;
    aw_prot_r <= i_s_axil_awprot;
  end

  always_ff @(posedge w_gclk) begin
    w_data_r <= i_s_axil_wdata;
    w_strb_r <= i_s_axil_wstrb;
  end

  always_ff @(posedge ar_gclk) begin
    ar_addr_r <= i_s_axil_araddr;
    ar_prot_r <= i_s_axil_arprot;
  end

  // the result is preset to SLVERR with zero read data, so a timeout or a
  // flush only has to move the match pointer
  logic [RSP_DATA_LSB+DATA_WIDTH-1:0] rsp_fields;
  logic [TAG_WIDTH-1:0] rsp_tag;
  logic [1:0] rsp_code;
  logic rsp_write;
  logic [DATA_WIDTH-1:0] rsp_rdata;

  assign rsp_fields = i_rsp_data[RSP_DATA_LSB+DATA_WIDTH-1:0];
  assign rsp_tag = rsp_fields[RSP_TAG_LSB+:TAG_WIDTH];
  assign rsp_code = rsp_fields[RSP_CODE_LSB+:2];
  assign rsp_write = rsp_fields[RSP_WRITE_BIT];
  assign rsp_rdata = rsp_fields[RSP_DATA_LSB+:DATA_WIDTH];

  // a write response carries no data, and a sent write needs its data no more
  logic [DATA_WIDTH-1:0] result_data;
  logic [1:0] result_resp;

  assign result_data = rsp_hit ? rsp_rdata : (enq_write ? w_data_r : '0);
  assign result_resp = rsp_hit ? rsp_code : RESP_SLVERR;

  // Each entry keeps the count at which its timer would reach zero. The count is
  // two bits wider than the timeout, so an entry that waited behind an older one
  // past its deadline still reads as expired.
  logic [CLOCK_WIDTH-1:0] clock_r;
  logic [CLOCK_WIDTH-1:0] deadline;
  logic [CLOCK_WIDTH-1:0] overdue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clock_r <= '0;
    end else begin
      clock_r <= clock_r + CLOCK_WIDTH'(1);
    end
  end

  assign deadline = clock_r + CLOCK_WIDTH'(i_timeout) + CLOCK_WIDTH'(1);

  for (genvar i = 0; i < OUTSTANDING; i++) begin : g_entry
    logic load;
    logic result;
    logic load_gclk;
    logic result_gclk;
    logic write_r;
    logic [2:0] prot_r;
    logic [STRB_WIDTH-1:0] strb_r;
    logic [ADDR_WIDTH-1:0] addr_r;
    logic [DATA_WIDTH-1:0] data_r;
    logic [1:0] resp_r;
    logic [CLOCK_WIDTH-1:0] deadline_r;

    assign load   = enq && tail_index == INDEX_WIDTH'(i);
    assign result = load || (rsp_hit && match_index == INDEX_WIDTH'(i));

    bl_clock_gate u_load_gate (
        .i_clk    (i_clk),
        .i_en     (load),
        .i_test_en(1'b0),
        .o_gclk   (load_gclk)
    );

    bl_clock_gate u_result_gate (
        .i_clk    (i_clk),
        .i_en     (result),
        .i_test_en(1'b0),
        .o_gclk   (result_gclk)
    );

    always_ff @(posedge load_gclk) begin
      write_r <= enq_write;
      prot_r <= enq_write ? aw_prot_r : ar_prot_r;
      strb_r <= enq_write ? w_strb_r : '0;
      addr_r <= enq_write ? aw_addr_r : ar_addr_r;
      deadline_r <= deadline;
    end

    always_ff @(posedge result_gclk) begin
      data_r <= result_data;
      resp_r <= result_resp;
    end

    assign entry_write[i] = write_r;
    assign entry_prot[i] = prot_r;
    assign entry_strb[i] = strb_r;
    assign entry_addr[i] = addr_r;
    assign entry_data[i] = data_r;
    assign entry_resp[i] = resp_r;
    assign entry_deadline[i] = deadline_r;
  end

  // entries at send, match and head, through one-hot and-or selects
  logic [OUTSTANDING-1:0] send_select;
  logic [OUTSTANDING-1:0] match_select;
  logic [OUTSTANDING-1:0] head_select;

  always_comb begin
    send_select = '0;
    send_select[send_index] = 1'b1;
    match_select = '0;
    match_select[match_index] = 1'b1;
    head_select = '0;
    head_select[head_index] = 1'b1;
  end

  logic send_write;
  logic [2:0] send_prot;
  logic [STRB_WIDTH-1:0] send_strb;
  logic [ADDR_WIDTH-1:0] send_addr;
  logic [DATA_WIDTH-1:0] send_data;
  logic match_write;
  logic [CLOCK_WIDTH-1:0] match_deadline;
  logic head_write;
  logic [1:0] head_resp;
  logic [DATA_WIDTH-1:0] head_data;

  always_comb begin
    send_write = |(entry_write & send_select);
    match_write = |(entry_write & match_select);
    head_write = |(entry_write & head_select);
    send_prot = '0;
    send_strb = '0;
    send_addr = '0;
    send_data = '0;
    match_deadline = '0;
    head_resp = '0;
    head_data = '0;
    for (int i = 0; i < OUTSTANDING; i++) begin
      send_prot = send_prot | (entry_prot[i] & {3{send_select[i]}});
      send_strb = send_strb | (entry_strb[i] & {STRB_WIDTH{send_select[i]}});
      send_addr = send_addr | (entry_addr[i] & {ADDR_WIDTH{send_select[i]}});
      send_data = send_data | (entry_data[i] & {DATA_WIDTH{send_select[i]}});
      match_deadline = match_deadline | (entry_deadline[i] & {CLOCK_WIDTH{match_select[i]}});
      head_resp = head_resp | (entry_resp[i] & {2{head_select[i]}});
      head_data = head_data | (entry_data[i] & {DATA_WIDTH{head_select[i]}});
    end
  end

  // request segment, byte 0 in bits 7:0
  always_comb begin
    o_req_data = '0;
    o_req_data[REQ_TAG_LSB+:TAG_WIDTH] = send_r;
    o_req_data[REQ_WRITE_BIT] = send_write;
    o_req_data[REQ_PROT_LSB+:3] = send_prot;
    o_req_data[REQ_STRB_LSB+:STRB_WIDTH] = send_strb;
    o_req_data[REQ_ADDR_LSB+:ADDR_WIDTH] = send_addr;
    o_req_data[REQ_DATA_LSB+:DATA_WIDTH] = send_data;
  end

  assign o_req_len = send_write ? WRITE_REQ_LEN : READ_REQ_LEN;
  assign o_req_valid = send_low != tail_low && !i_refuse;
  assign pop = i_req_pop && o_req_valid;

  // response match and timeout
  assign flush_all = i_flush || i_refuse;
  assign pending = match_low != send_low;
  assign outstanding = match_low != tail_low;

  assign rsp_hit = i_rsp_valid && pending && !flush_all
      && rsp_tag == match_r && rsp_write == match_write;
  assign rsp_stale = i_rsp_valid && !rsp_hit;

  assign overdue = clock_r - match_deadline;
  assign expire = outstanding && !overdue[CLOCK_WIDTH-1] && !rsp_hit && !flush_all;
  assign withdraw = expire && !pending;

  always_comb begin
    tail_nxt  = tail_r + TAG_WIDTH'(enq);
    match_nxt = match_r;
    send_nxt  = send_r;
    if (i_refuse) begin
      match_nxt = tail_nxt;
      send_nxt  = tail_nxt;
    end else if (i_flush) begin
      match_nxt = tail_r;
      send_nxt  = tail_r;
    end else begin
      if (rsp_hit || expire) begin
        match_nxt = match_r + TAG_WIDTH'(1);
      end
      if (pop || withdraw) begin
        send_nxt = send_r + TAG_WIDTH'(1);
      end
    end
  end

  // Completion in order on B or R. The head entry drives the port directly,
  // because nothing writes it again until head moves on.
  assign head_done = head_r != match_low;
  assign b_take = o_s_axil_bvalid && i_s_axil_bready;
  assign r_take = o_s_axil_rvalid && i_s_axil_rready;
  assign head_nxt = head_r + POINTER_WIDTH'(b_take || r_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      match_r <= '0;
      send_r  <= '0;
      tail_r  <= '0;
    end else begin
      head_r  <= head_nxt;
      match_r <= match_nxt;
      send_r  <= send_nxt;
      tail_r  <= tail_nxt;
    end
  end

  assign o_s_axil_bvalid = head_done && head_write && i_rst_n;
  assign o_s_axil_bresp  = head_resp;
  assign o_s_axil_rvalid = head_done && !head_write && i_rst_n;
  assign o_s_axil_rresp  = head_resp;
  assign o_s_axil_rdata  = head_data;

  // response credits, every received response is consumed at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      credit_r <= '0;
    end else if (i_rsp_valid) begin
      credit_r <= credit_r + CREDIT_COUNT_WIDTH'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_r <= 1'b0;
      stale_r   <= 1'b0;
    end else begin
      timeout_r <= expire;
      stale_r   <= rsp_stale;
    end
  end

  assign o_credit_rsp = credit_r;
  assign o_timeout = timeout_r;
  assign o_stale = stale_r;
  assign o_busy = send_low != tail_low || write_held || ar_held_r;

  // Popped requests wait in the transmitter until their DATA flit is sent.
  // They leave it in pop order, so the oldest of them belongs to an access
  // that has ended when more are waiting than popped accesses are
  // outstanding, and the transmitter then drops it. Its request credit is
  // spent again by the next pop.
  assign credited_pop = pop && held_credit_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      unsent_r      <= '0;
      held_credit_r <= '0;
    end else begin
      unsent_r <= unsent_r + POINTER_WIDTH'(pop) - POINTER_WIDTH'(i_req_sent)
          - POINTER_WIDTH'(i_req_dropped);
      held_credit_r <= held_credit_r + POINTER_WIDTH'(i_req_dropped) - POINTER_WIDTH'(credited_pop);
    end
  end

  assign o_req_stale = unsent_r > send_low - match_low;
  assign o_req_credited = held_credit_r != '0;

  logic unused_rsp;
  assign unused_rsp = ^i_rsp_data[TUNNEL_SEG_WIDTH-1:RSP_DATA_LSB+DATA_WIDTH];

`ifndef SYNTHESIS
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ))
  else $error("bl_tunnel_axil_sub: BVALID or BRESP changed before BREADY");

  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && !i_s_axil_rready
    |=> o_s_axil_rvalid && $stable(
      o_s_axil_rresp
  ) && $stable(
      o_s_axil_rdata
  ))
  else $error("bl_tunnel_axil_sub: RVALID or R payload changed before RREADY");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved <= POINTER_WIDTH'(OUTSTANDING))
  else $error("bl_tunnel_axil_sub: more than %0d accesses outstanding", OUTSTANDING);

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (match_low - head_r) <= used && (send_low - match_low) <= (tail_low - match_low))
  else $error("bl_tunnel_axil_sub: table pointers out of order");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_pop |-> o_req_valid)
  else $error("bl_tunnel_axil_sub: request popped while none is offered");


  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enq && rsp_hit))
  else $error("bl_tunnel_axil_sub: access queued in the cycle a response completes one");

  // an entry reaches match at most one timeout and two cycles past its deadline
  a_deadline_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding |-> overdue[CLOCK_WIDTH-1] || overdue <= CLOCK_WIDTH'((1 << TIMER_WIDTH) + 1))
  else $error("bl_tunnel_axil_sub: access deadline out of the count window");

  a_enq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq |-> !table_full)
  else $error("bl_tunnel_axil_sub: access queued into a full table");

  a_held_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(aw_held_r && o_s_axil_awready) && !(w_held_r && o_s_axil_wready)
    && !(ar_held_r && o_s_axil_arready))
  else $error("bl_tunnel_axil_sub: ready raised while its channel is held");

  a_missing_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_held_r != w_held_r |-> o_s_axil_awready || o_s_axil_wready)
  else $error("bl_tunnel_axil_sub: missing half of a held write not taken");

  a_two_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free > POINTER_WIDTH'(1) |-> o_s_axil_awready == !aw_held_r && o_s_axil_wready == !w_held_r
    && o_s_axil_arready == !ar_held_r)
  else $error("bl_tunnel_axil_sub: ready low with two or more entries free");

  a_last_whole_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free == POINTER_WIDTH'(1) && !write_held && (o_s_axil_awready || o_s_axil_wready)
    |-> o_s_axil_awready && o_s_axil_wready && !o_s_axil_arready
    && $past(i_s_axil_awvalid && !o_s_axil_awready && i_s_axil_wvalid && !o_s_axil_wready))
  else $error("bl_tunnel_axil_sub: last entry offered to a write not seen waiting, or to a read too");

  a_last_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free == POINTER_WIDTH'(1) && !ar_held_r
    && ($past(i_s_axil_arvalid && !o_s_axil_arready)
    || !$past(i_s_axil_awvalid && !o_s_axil_awready && i_s_axil_wvalid && !o_s_axil_wready))
    |-> o_s_axil_arready)
  else $error("bl_tunnel_axil_sub: last entry not offered to a read");

  a_unsent_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_req_sent || i_req_dropped) |-> unsent_r != '0 && !(i_req_sent && i_req_dropped))
  else $error("bl_tunnel_axil_sub: request sent or dropped while none is popped");

  a_sent_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_req_sent |-> !o_req_stale)
  else $error("bl_tunnel_axil_sub: request of an ended access sent");

  a_dropped_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_req_dropped |-> o_req_stale)
  else $error("bl_tunnel_axil_sub: request of an outstanding access dropped");

  a_unsent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unsent_r <= POINTER_WIDTH'(OUTSTANDING) && held_credit_r <= POINTER_WIDTH'(OUTSTANDING))
  else $error("bl_tunnel_axil_sub: more requests in the transmitter than credits allow");

`endif

endmodule
