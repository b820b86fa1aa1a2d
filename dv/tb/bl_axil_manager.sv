module bl_axil_manager (
  input  logic        i_clk,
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

endmodule
