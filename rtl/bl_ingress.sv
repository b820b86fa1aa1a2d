module bl_ingress #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                     i_s_axis_tvalid,
  output logic [NUM_CHANNELS-1:0]                                     o_s_axis_tready,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0]        i_s_axis_tdata,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0]        i_s_axis_tkeep,
  input  logic [NUM_CHANNELS-1:0]                                     i_s_axis_tlast,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_USER_WIDTH-1:0]        i_s_axis_tuser,

  input  logic [7:0]                                                  i_hold_cycles,

  output logic [NUM_CHANNELS-1:0]                                     o_wr_req,
  output logic [NUM_CHANNELS-1:0][bl_pkg::SEGBUF_BANKS-1:0]           o_wr_banks,
  input  logic [NUM_CHANNELS-1:0]                                     i_wr_grant,
  input  logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::INGRESS_LANES)-1:0]  i_wr_lane,

  output logic [bl_pkg::SEGBUF_BANKS-1:0]                             o_bank_wr_en,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][$clog2(bl_pkg::SEGBUF_BANK_DEPTH)-1:0] o_bank_wr_addr,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][63:0]                       o_bank_wr_data,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][7:0]                        o_bank_wr_mask,

  output logic [NUM_CHANNELS-1:0]                                     o_desc_push,
  output bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                        o_desc,
  input  logic [NUM_CHANNELS-1:0][1:0]                                i_desc_free,
  input  logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] i_region_head,

  output logic                                                        o_busy
);

  import bl_pkg::*;

endmodule
