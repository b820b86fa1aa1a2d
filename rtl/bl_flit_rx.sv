module bl_flit_rx #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned SEQ_WIDTH = bl_pkg::SEQ_WIDTH
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic                                                        i_phy_rx_valid,
  input  logic [bl_pkg::PHY_WIDTH-1:0]                                i_phy_rx_data,
  input  logic                                                        i_rx_enable,
  input  logic                                                        i_flush,

  output logic                                                        o_piece_valid,
  output bl_pkg::seg_hdr_t                                            o_piece_hdr,
  output logic                                                        o_piece_first,
  output logic                                                        o_piece_last,
  output logic [bl_pkg::FLIT_PAYLOAD_WIDTH-1:0]                       o_piece_data,
  output logic [bl_pkg::FLIT_PAYLOAD_BYTES-1:0]                       o_piece_mask,

  output logic                                                        o_tun_seg_valid,
  output bl_pkg::seg_hdr_t                                            o_tun_seg_hdr,
  output logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         o_tun_seg_data,

  output logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           o_ack_seq,
  output logic                                                        o_nak_pending,
  input  logic                                                        i_nak_sent,
  output logic                                                        o_ack_resend,
  output logic                                                        o_peer_ack_valid,
  output logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           o_peer_ack,
  output logic                                                        o_peer_nak,
  output bl_pkg::credit_vec_t                                         o_peer_credit,

  output logic                                                        o_init_valid,
  output bl_pkg::init_msg_t                                           o_init_msg,

  input  logic [bl_pkg::TIME_WIDTH-1:0]                               i_time,
  output logic                                                        o_time_valid,
  output bl_pkg::time_msg_t                                           o_time_msg,
  output logic [bl_pkg::TIME_WIDTH-1:0]                               o_time_capture,

  output logic                                                        o_crc_error,
  output logic                                                        o_seq_error,
  output logic                                                        o_dup_flit,
  output logic                                                        o_proto_error
);

  import bl_pkg::*;

endmodule
