module bl_ram_1r1w #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  i_clk,
  input  logic                  i_rd_en,
  input  logic [ADDR_WIDTH-1:0] i_rd_addr,
  output logic [WIDTH-1:0]      o_rd_data,
  input  logic                  i_wr_en,
  input  logic [ADDR_WIDTH-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]      i_wr_data,
  input  logic [WIDTH-1:0]      i_wr_mask
);

`ifdef BL_ASAP7_MACROS
  if (DEPTH == 128 && WIDTH == 64) begin : g_macro
    fakeregfile_128x64 u_macro (
      .rclk     (i_clk),
      .ren_in   (i_rd_en),
      .raddr_in (i_rd_addr),
      .rdata_out(o_rd_data),
      .wclk     (i_clk),
      .wen_in   (i_wr_en),
      .waddr_in (i_wr_addr),
      .wdata_in (i_wr_data),
      .wmask_in (i_wr_mask)
    );
  end else begin : g_flops
    $error("bl_ram_1r1w: no macro for this size");
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];

  // behavioural model; read data is only defined after a read
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end
    if (i_rd_en) begin
      o_rd_data <= mem_r[i_rd_addr];
    end
  end
`endif

`ifndef SYNTHESIS
  // the wrapper has no reset, so the check starts after the first clock edge,
  // when the enables of a unit held in reset are known
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge i_clk) begin
    checks_on <= 1'b1;
  end

  // a real two-port array does not define read data on a row being written
  a_no_rw_collision: assert property (@(posedge i_clk) disable iff (!checks_on)
    !(i_rd_en && i_wr_en && i_rd_addr == i_wr_addr))
  else $error("bl_ram_1r1w: read and write of row %0d in one cycle", i_rd_addr);
`endif

endmodule
