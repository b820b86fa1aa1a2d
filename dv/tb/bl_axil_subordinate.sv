module bl_axil_subordinate (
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

  // reads return a fixed function of the address so the far side can check them
  function automatic logic [31:0] read_value(logic [31:0] address);
    return address ^ 32'h5A5A_0000;
  endfunction

  bit write_address_held;
  bit write_data_held;
  longint writes;
  longint reads;

  always @(posedge i_clk) begin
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
    end else begin
      if (o_bvalid && i_bready) o_bvalid <= 1'b0;
      if (o_rvalid && i_rready) o_rvalid <= 1'b0;

      if (i_awvalid && o_awready) write_address_held = 1'b1;
      if (i_wvalid && o_wready) write_data_held = 1'b1;
      if (write_address_held && write_data_held && (!o_bvalid || i_bready)) begin
        o_bvalid <= 1'b1;
        o_bresp <= 2'b00;
        write_address_held = 1'b0;
        write_data_held = 1'b0;
        writes++;
      end
      o_awready <= !write_address_held && !(i_awvalid && o_awready);
      o_wready <= !write_data_held && !(i_wvalid && o_wready);

      if (i_arvalid && o_arready) begin
        o_rvalid <= 1'b1;
        o_rdata <= read_value(i_araddr);
        o_rresp <= 2'b00;
        reads++;
      end
      o_arready <= !(i_arvalid && o_arready) && (!o_rvalid || i_rready);
    end
  end

endmodule
