module bl_axil_subordinate (
  input  int          i_die,
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_awvalid,
  output logic        o_awready,
  input  logic [31:0] i_awaddr,
  input  logic [2:0]  i_awprot,
  input  logic        i_wvalid,
  output logic        o_wready,
  input  logic [31:0] i_wdata,
  input  logic [3:0]  i_wstrb,
  output logic        o_bvalid,
  input  logic        i_bready,
  output logic [1:0]  o_bresp,
  input  logic        i_arvalid,
  output logic        o_arready,
  input  logic [31:0] i_araddr,
  input  logic [2:0]  i_arprot,
  output logic        o_rvalid,
  input  logic        i_rready,
  output logic [31:0] o_rdata,
  output logic [1:0]  o_rresp
);

  import bl_tb_pkg::*;

  bl_random rng;
  bit write_address_held;
  bit write_data_held;
  logic [31:0] held_address;
  logic [31:0] held_data;
  bit write_waiting;
  longint write_release;
  bit read_waiting;
  logic [31:0] read_address;
  longint read_release;
  longint writes;
  longint reads;

  function automatic int response_delay(bit read);
    int delay;
    if (read && axil_hold_next_read[i_die] > 0) begin
      delay = axil_hold_next_read[i_die];
      axil_hold_next_read[i_die] = 0;
      return delay;
    end
    if (!read && axil_hold_next_write[i_die] > 0) begin
      delay = axil_hold_next_write[i_die];
      axil_hold_next_write[i_die] = 0;
      return delay;
    end
    return rng.range(0, axil_delay_max[i_die]);
  endfunction

  function automatic void serve(bit write, logic [31:0] address, logic [31:0] data);
    axil_access_t access;
    access.write = write;
    access.address = address;
    access.data = data;
    access.response = 2'b00;
    access.address_cycle = cycle;
    access.queued_cycle = cycle;
    access.done_cycle = cycle;
    axil_served[i_die].push_back(access);
  endfunction

  always @(posedge i_clk) begin
    if (rng == null) rng = new(mix_seed(seed_base, 4000 + i_die));
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bresp <= 2'b00;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rdata <= '0;
      o_rresp <= 2'b00;
      write_address_held = 1'b0;
      write_data_held = 1'b0;
      write_waiting = 1'b0;
      read_waiting = 1'b0;
    end else begin
      bit bvalid;
      bit rvalid;
      bvalid = o_bvalid;
      rvalid = o_rvalid;
      if (bvalid && i_bready) bvalid = 1'b0;
      if (rvalid && i_rready) rvalid = 1'b0;

      // writes, one at a time
      if (i_awvalid && o_awready) begin
        write_address_held = 1'b1;
        held_address = i_awaddr;
      end
      if (i_wvalid && o_wready) begin
        write_data_held = 1'b1;
        held_data = i_wdata;
      end
      if (write_address_held && write_data_held && !write_waiting) begin
        serve(1'b1, held_address, held_data);
        write_waiting = 1'b1;
        write_release = cycle + response_delay(1'b0);
        write_address_held = 1'b0;
        write_data_held = 1'b0;
        writes++;
      end
      if (write_waiting && cycle >= write_release && !bvalid) begin
        bvalid = 1'b1;
        o_bresp <= 2'b00;
        write_waiting = 1'b0;
      end

      // reads, one at a time; reads return a fixed function of the address
      if (i_arvalid && o_arready) begin
        serve(1'b0, i_araddr, 32'h0);
        read_waiting = 1'b1;
        read_address = i_araddr;
        read_release = cycle + response_delay(1'b1);
        reads++;
      end
      if (read_waiting && cycle >= read_release && !rvalid) begin
        rvalid = 1'b1;
        o_rdata <= axil_read_value(read_address);
        o_rresp <= 2'b00;
        read_waiting = 1'b0;
      end

      o_bvalid <= bvalid;
      o_rvalid <= rvalid;
      o_awready <= !write_address_held && !write_waiting && rng.chance(axil_ready_percent[i_die]);
      o_wready <= !write_data_held && !write_waiting && rng.chance(axil_ready_percent[i_die]);
      o_arready <= !read_waiting && !rvalid && rng.chance(axil_ready_percent[i_die]);
    end
  end

endmodule
