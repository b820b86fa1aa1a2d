module bl_rxbuf #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned RX_SLOTS = bl_pkg::RX_SLOTS
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic                                                        i_piece_valid,
  input  bl_pkg::seg_hdr_t                                            i_piece_hdr,
  input  logic                                                        i_piece_first,
  input  logic                                                        i_piece_last,
  input  logic [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0]                       i_piece_data,
  input  logic [bl_pkg::FLIT_PAYLOAD_BYTES-1:0]                       i_piece_mask,

  output logic [NUM_CHANNELS-1:0]                                     o_m_axis_tvalid,
  input  logic [NUM_CHANNELS-1:0]                                     i_m_axis_tready,
  output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0]        o_m_axis_tdata,
  output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0]        o_m_axis_tkeep,
  output logic [NUM_CHANNELS-1:0]                                     o_m_axis_tlast,
  output logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_USER_WIDTH-1:0]        o_m_axis_tuser,

  output bl_pkg::credit_count_t [bl_pkg::CC_TUNNEL_REQ-1:0]           o_credit,
  input  logic                                                        i_flush,
  output logic                                                        o_seg_drop
);

  import bl_pkg::*;

endmodule
