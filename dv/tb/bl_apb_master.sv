module bl_apb_master (
  input  logic        i_clk,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [11:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic        i_pready,
  input  logic [31:0] i_prdata,
  input  logic        i_pslverr
);

  localparam int WAIT_LIMIT = 64;

  bit busy;

  // read data noise: PWDATA takes a new value in every wait state of a read
  bit read_pwdata_noise;
  int noise_wait_states;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // drive on the falling edge with blocking writes. Verilator 5.052 kept the older of two
  // nonblocking writes to o_psel when one access ended and the next began in the same time step.
  task automatic access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit slverr, output bit timed_out);
    int waited = 0;
    bit ready;
    while (busy) @(posedge i_clk);
    busy = 1'b1;
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = address;
    o_pwdata = write ? wdata : 32'h0;
    o_pstrb = write ? 4'hF : 4'h0;
    o_pprot = 3'b000;
    @(negedge i_clk);
    o_penable = 1'b1;
    if (!write && read_pwdata_noise) o_pwdata = 32'h9E37_79B9;
    do begin
      @(posedge i_clk);
      waited++;
      ready = i_pready;
      rdata = i_prdata;
      slverr = i_pslverr;
      if (!ready && !write && read_pwdata_noise && waited < WAIT_LIMIT) begin
        noise_wait_states++;
        @(negedge i_clk);
        o_pwdata = {o_pwdata[30:0], ~o_pwdata[31]} ^ 32'h9E37_79B9;
      end
    end while (!ready && waited < WAIT_LIMIT);
    timed_out = !ready;
    @(negedge i_clk);
    o_psel = 1'b0;
    o_penable = 1'b0;
    busy = 1'b0;
  endtask

endmodule
