module bl_axil_manager (
  input  int          i_die,
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_awvalid,
  input  logic        i_awready,
  output logic [31:0] o_awaddr,
  output logic [2:0]  o_awprot,
  output logic        o_wvalid,
  input  logic        i_wready,
  output logic [31:0] o_wdata,
  output logic [3:0]  o_wstrb,
  input  logic        i_bvalid,
  output logic        o_bready,
  input  logic [1:0]  i_bresp,
  output logic        o_arvalid,
  input  logic        i_arready,
  output logic [31:0] o_araddr,
  output logic [2:0]  o_arprot,
  input  logic        i_rvalid,
  output logic        o_rready,
  input  logic [31:0] i_rdata,
  input  logic [1:0]  i_rresp
);

  import bl_tb_pkg::*;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr = '0;
    o_awprot = '0;
    o_wvalid = 1'b0;
    o_wdata = '0;
    o_wstrb = '0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_araddr = '0;
    o_arprot = '0;
    o_rready = 1'b0;
  end

  // valids and payloads set at once, for a test that steps them within one cycle
  task automatic set_valids(input bit aw, input bit w, input bit ar);
    o_awvalid = aw;
    o_wvalid = w;
    o_arvalid = ar;
  endtask

  task automatic set_fields(input logic [31:0] write_address, input logic [31:0] read_address,
                            input logic [31:0] data);
    o_awaddr = write_address;
    o_araddr = read_address;
    o_wdata = data;
    o_wstrb = 4'hF;
    o_awprot = 3'b000;
    o_arprot = 3'b000;
  endtask

  task automatic read(input logic [31:0] address, input int limit, output logic [31:0] data,
                      output logic [1:0] response, output bit timed_out);
    int waited = 0;
    o_arvalid <= 1'b1;
    o_araddr <= address;
    o_rready <= 1'b1;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_arready && waited < limit);
    o_arvalid <= 1'b0;
    while (!i_rvalid && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    timed_out = !i_rvalid;
    data = i_rdata;
    response = i_rresp;
    o_rready <= 1'b0;
  endtask

  task automatic write(input logic [31:0] address, input logic [31:0] data, input int limit,
                       output logic [1:0] response, output bit timed_out);
    int waited = 0;
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    o_awvalid <= 1'b1;
    o_awaddr <= address;
    o_wvalid <= 1'b1;
    o_wdata <= data;
    o_wstrb <= 4'hF;
    o_bready <= 1'b1;
    while (!(address_done && data_done) && waited < limit) begin
      @(posedge i_clk);
      waited++;
      if (i_awready) begin
        address_done = 1'b1;
        o_awvalid <= 1'b0;
      end
      if (i_wready) begin
        data_done = 1'b1;
        o_wvalid <= 1'b0;
      end
    end
    while (!i_bvalid && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    timed_out = !i_bvalid;
    response = i_bresp;
    o_awvalid <= 1'b0;
    o_wvalid <= 1'b0;
    o_bready <= 1'b0;
  endtask

  // queued mode: accesses from axil_requests are issued in order with random timing, reads and
  // writes overlapping, and every completion goes to axil_results
  bl_random rng;
  axil_access_t read_current;
  axil_access_t write_current;
  axil_access_t read_wait[$];
  axil_access_t write_wait[$];
  bit read_active;
  bit write_active;
  bit address_done;
  bit data_done;
  bit data_shown;

  always @(posedge i_clk) begin
    if (rng == null) rng = new(mix_seed(seed_base, 3000 + i_die));
    if (axil_queued[i_die]) begin
      if (!i_rst_n) begin
        // the die drops its accesses, so nothing will answer them
        read_active = 1'b0;
        write_active = 1'b0;
        read_wait.delete();
        write_wait.delete();
      end else begin
        if (o_arvalid && i_arready) begin
          read_current.address_cycle = cycle;
          read_current.queued_cycle = cycle;
          read_wait.push_back(read_current);
          read_active = 1'b0;
        end
        if (o_awvalid && i_awready) begin
          address_done = 1'b1;
          write_current.address_cycle = cycle;
        end
        if (o_wvalid && i_wready) data_done = 1'b1;
        if (write_active && address_done && data_done) begin
          write_current.queued_cycle = cycle;
          write_wait.push_back(write_current);
          write_active = 1'b0;
        end

        if (i_rvalid && o_rready) begin
          axil_access_t access;
          if (read_wait.size() == 0) begin
            error($sformatf("die %s AXI4-Lite subordinate port: R beat with no read outstanding",
                            i_die == 0 ? "A" : "B"));
          end else begin
            access = read_wait.pop_front();
            access.data = i_rdata;
            access.response = i_rresp;
            access.done_cycle = cycle;
            axil_results[i_die].push_back(access);
          end
        end
        if (i_bvalid && o_bready) begin
          axil_access_t access;
          if (write_wait.size() == 0) begin
            error($sformatf("die %s AXI4-Lite subordinate port: B beat with no write outstanding",
                            i_die == 0 ? "A" : "B"));
          end else begin
            access = write_wait.pop_front();
            access.response = i_bresp;
            access.done_cycle = cycle;
            axil_results[i_die].push_back(access);
          end
        end

        if (axil_requests[i_die].size() > 0 && rng.chance(70)) begin
          axil_access_t next;
          next = axil_requests[i_die][0];
          if (next.write && !write_active) begin
            void'(axil_requests[i_die].pop_front());
            write_current = next;
            write_active = 1'b1;
            address_done = 1'b0;
            data_done = 1'b0;
            data_shown = 1'b0;
          end else if (!next.write && !read_active) begin
            void'(axil_requests[i_die].pop_front());
            read_current = next;
            read_active = 1'b1;
          end
        end
      end

      if (write_active && !data_done && !data_shown) data_shown = rng.chance(60);
      o_arvalid <= read_active;
      o_araddr <= read_current.address;
      o_awvalid <= write_active && !address_done;
      o_awaddr <= write_current.address;
      o_wvalid <= write_active && !data_done && data_shown;
      o_wdata <= write_current.data;
      o_wstrb <= 4'hF;
      o_rready <= rng.chance(axil_ready_percent[i_die]);
      o_bready <= rng.chance(axil_ready_percent[i_die]);
    end
  end

  // hold-W mode: pair k is a write address raised at cycle 4k (or once the previous one is taken),
  // a read address two cycles after it, and the write's data raised only after the R handshake of
  // that read. Every completion goes to axil_results.
  localparam int HOLD_PAIRS_MAX = 4;
  bit hold_active;
  int hold_count;
  longint hold_start;
  logic [31:0] hold_write_address [HOLD_PAIRS_MAX];
  logic [31:0] hold_write_data [HOLD_PAIRS_MAX];
  logic [31:0] hold_read_address [HOLD_PAIRS_MAX];
  longint hold_aw_shown [HOLD_PAIRS_MAX];
  longint hold_aw_cycle [HOLD_PAIRS_MAX];
  longint hold_ar_cycle [HOLD_PAIRS_MAX];
  longint hold_w_cycle [HOLD_PAIRS_MAX];
  bit hold_r_done [HOLD_PAIRS_MAX];
  int hold_aw_taken;
  int hold_ar_taken;
  int hold_w_taken;
  int hold_r_taken;
  int hold_b_taken;
  int hold_without_data_max;
  longint hold_progress_cycle;

  task automatic hold_w_run(input int count, input logic [31:0] base);
    hold_count = count > HOLD_PAIRS_MAX ? HOLD_PAIRS_MAX : count;
    for (int k = 0; k < HOLD_PAIRS_MAX; k++) begin
      hold_write_address[k] = base + 32'(16 * k);
      hold_write_data[k] = 32'hC0DE_0000 | 32'(k) | (base << 8);
      hold_read_address[k] = base + 32'(16 * k + 8);
      hold_aw_shown[k] = -1;
      hold_aw_cycle[k] = -1;
      hold_ar_cycle[k] = -1;
      hold_w_cycle[k] = -1;
      hold_r_done[k] = 1'b0;
    end
    hold_aw_taken = 0;
    hold_ar_taken = 0;
    hold_w_taken = 0;
    hold_r_taken = 0;
    hold_b_taken = 0;
    hold_without_data_max = 0;
    @(posedge i_clk);
    hold_start = cycle;
    hold_progress_cycle = cycle;
    hold_active = 1'b1;
  endtask

  always @(posedge i_clk) begin
    if (hold_active) begin
      if (!i_rst_n) begin
        hold_active = 1'b0;
        o_awvalid <= 1'b0;
        o_wvalid <= 1'b0;
        o_arvalid <= 1'b0;
      end else begin
        bit show_aw;
        bit show_ar;
        bit show_w;

        // handshakes of the cycle that ends at this edge
        if (o_awvalid && i_awready) begin
          hold_aw_cycle[hold_aw_taken] = cycle;
          hold_aw_taken++;
        end
        if (o_arvalid && i_arready) begin
          hold_ar_cycle[hold_ar_taken] = cycle;
          hold_ar_taken++;
        end
        if (o_wvalid && i_wready) begin
          hold_w_cycle[hold_w_taken] = cycle;
          hold_w_taken++;
        end
        if (i_rvalid && o_rready) begin
          if (hold_r_taken >= hold_ar_taken) begin
            error($sformatf("die %s AXI4-Lite subordinate port: R beat with no read outstanding",
                            i_die == 0 ? "A" : "B"));
          end else begin
            axil_access_t access;
            access.write = 1'b0;
            access.address = hold_read_address[hold_r_taken];
            access.data = i_rdata;
            access.response = i_rresp;
            access.address_cycle = hold_ar_cycle[hold_r_taken];
            access.queued_cycle = hold_ar_cycle[hold_r_taken];
            access.done_cycle = cycle;
            axil_results[i_die].push_back(access);
            hold_r_done[hold_r_taken] = 1'b1;
            hold_r_taken++;
            hold_progress_cycle = cycle;
          end
        end
        if (i_bvalid && o_bready) begin
          if (hold_b_taken >= hold_aw_taken || hold_b_taken >= hold_w_taken) begin
            error($sformatf("die %s AXI4-Lite subordinate port: B beat before the write's address and data",
                            i_die == 0 ? "A" : "B"));
          end else begin
            axil_access_t access;
            access.write = 1'b1;
            access.address = hold_write_address[hold_b_taken];
            access.data = hold_write_data[hold_b_taken];
            access.response = i_bresp;
            access.address_cycle = hold_aw_cycle[hold_b_taken];
            access.queued_cycle = hold_aw_cycle[hold_b_taken] > hold_w_cycle[hold_b_taken] ?
                                  hold_aw_cycle[hold_b_taken] : hold_w_cycle[hold_b_taken];
            access.done_cycle = cycle;
            axil_results[i_die].push_back(access);
            hold_b_taken++;
            hold_progress_cycle = cycle;
          end
        end
        if (hold_aw_taken - hold_w_taken > hold_without_data_max) hold_without_data_max = hold_aw_taken - hold_w_taken;

        // what the next cycle shows
        show_aw = hold_aw_taken < hold_count && cycle >= hold_start + 4 * hold_aw_taken;
        if (show_aw && hold_aw_shown[hold_aw_taken] < 0) hold_aw_shown[hold_aw_taken] = cycle;
        show_ar = hold_ar_taken < hold_count && hold_aw_shown[hold_ar_taken] >= 0 &&
                  cycle >= hold_aw_shown[hold_ar_taken] + 2;
        show_w = hold_w_taken < hold_count && hold_r_done[hold_w_taken];
        o_awvalid <= show_aw;
        o_awaddr <= hold_write_address[show_aw ? hold_aw_taken : 0];
        o_awprot <= 3'b000;
        o_arvalid <= show_ar;
        o_araddr <= hold_read_address[show_ar ? hold_ar_taken : 0];
        o_arprot <= 3'b000;
        o_wvalid <= show_w;
        o_wdata <= hold_write_data[show_w ? hold_w_taken : 0];
        o_wstrb <= 4'hF;
        o_rready <= 1'b1;
        o_bready <= 1'b1;
        if (hold_r_taken == hold_count && hold_b_taken == hold_count) begin
          hold_active = 1'b0;
          o_rready <= 1'b0;
          o_bready <= 1'b0;
        end
      end
    end
  end

  // channel mode: AW, W and AR each show their own list of items, an item from its cycle on
  // and until its handshake, so the three valids are independent. BREADY and RREADY stay high.
  typedef struct {
    logic [31:0] value;
    longint not_before;
    longint shown;
  } channel_item_t;

  bit channel_active;
  channel_item_t aw_items [$];
  channel_item_t w_items [$];
  channel_item_t ar_items [$];

  // every item with the cycle it was first shown, in order
  channel_item_t aw_shown [$];
  channel_item_t w_shown [$];
  channel_item_t ar_shown [$];

  task automatic channel_start();
    aw_items.delete();
    w_items.delete();
    ar_items.delete();
    aw_shown.delete();
    w_shown.delete();
    ar_shown.delete();
    @(posedge i_clk);
    channel_active = 1'b1;
  endtask

  function automatic void push_aw(logic [31:0] address, longint not_before);
    aw_items.push_back('{value: address, not_before: not_before, shown: -1});
  endfunction

  function automatic void push_w(logic [31:0] data, longint not_before);
    w_items.push_back('{value: data, not_before: not_before, shown: -1});
  endfunction

  function automatic void push_ar(logic [31:0] address, longint not_before);
    ar_items.push_back('{value: address, not_before: not_before, shown: -1});
  endfunction

  // a write with its address first, its data gap cycles later, and the reverse
  function automatic void write_address_first(logic [31:0] address, logic [31:0] data, int gap);
    push_aw(address, cycle + 1);
    push_w(data, cycle + 1 + gap);
  endfunction

  function automatic void write_data_first(logic [31:0] address, logic [31:0] data, int gap);
    push_w(data, cycle + 1);
    push_aw(address, cycle + 1 + gap);
  endfunction

  function automatic int channel_pending();
    return aw_items.size() + w_items.size() + ar_items.size();
  endfunction

  // whether the next item of a channel is shown in the coming cycle
  function automatic bit channel_show(ref channel_item_t items [$], ref channel_item_t shown [$]);
    if (items.size() == 0 || cycle + 1 < items[0].not_before) return 1'b0;
    if (items[0].shown < 0) begin
      items[0].shown = cycle + 1;
      shown.push_back(items[0]);
    end
    return 1'b1;
  endfunction

  function automatic longint shown_cycle(ref channel_item_t shown [$], input logic [31:0] value);
    foreach (shown[i]) if (shown[i].value == value) return shown[i].shown;
    return -1;
  endfunction

  always @(posedge i_clk) begin
    if (channel_active) begin
      if (!i_rst_n) begin
        channel_active = 1'b0;
        o_awvalid <= 1'b0;
        o_wvalid <= 1'b0;
        o_arvalid <= 1'b0;
      end else begin
        bit show_aw;
        bit show_w;
        bit show_ar;
        if (o_awvalid && i_awready) void'(aw_items.pop_front());
        if (o_wvalid && i_wready) void'(w_items.pop_front());
        if (o_arvalid && i_arready) void'(ar_items.pop_front());
        show_aw = channel_show(aw_items, aw_shown);
        show_w = channel_show(w_items, w_shown);
        show_ar = channel_show(ar_items, ar_shown);
        o_awvalid <= show_aw;
        o_awaddr <= show_aw ? aw_items[0].value : 32'h0;
        o_awprot <= 3'b000;
        o_wvalid <= show_w;
        o_wdata <= show_w ? w_items[0].value : 32'h0;
        o_wstrb <= 4'hF;
        o_arvalid <= show_ar;
        o_araddr <= show_ar ? ar_items[0].value : 32'h0;
        o_arprot <= 3'b000;
        o_bready <= 1'b1;
        o_rready <= 1'b1;
      end
    end
  end

endmodule
