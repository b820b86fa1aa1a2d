module bl_ram_1rw #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 256,
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  i_clk,
  input  logic                  i_en,
  input  logic                  i_wr,
  input  logic [ADDR_WIDTH-1:0] i_addr,
  input  logic [WIDTH-1:0]      i_wr_data,
  output logic [WIDTH-1:0]      o_rd_data
);

`ifdef BL_ASAP7_MACROS
  if (DEPTH == 64 && WIDTH == 256) begin : g_macro
    fakeram7_64x256 u_macro (
      .clk   (i_clk),
      .ce_in (i_en),
      .we_in (i_wr),
      .addr_in(i_addr),
      .wd_in (i_wr_data),
      .rd_out(o_rd_data)
    );
  end else begin : g_flops
    $error("bl_ram_1rw: no macro for this size");
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];

  // behavioural model; read data is only defined after a read
  always_ff @(posedge i_clk) begin
    if (i_en && i_wr) begin
      mem_r[i_addr] <= i_wr_data;
    end
    if (i_en && !i_wr) begin
      o_rd_data <= mem_r[i_addr];
    end
  end
`endif

endmodule
