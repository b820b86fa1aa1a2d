module bl_flit_tx #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter int unsigned SEQ_WIDTH = bl_pkg::SEQ_WIDTH,
  parameter bit TIME_EN = bl_pkg::TIME_EN
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic                                                        i_grant_valid,
  output logic                                                        o_grant_ready,
  output logic                                                        o_grant_tunnel_ok,
  input  bl_pkg::seg_hdr_t                                            i_grant_hdr,
  input  logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]              i_grant_word,
  input  logic                                                        i_grant_discard,
  input  logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         i_grant_data,

  output logic                                                        o_rd_push,
  output logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                     o_rd_push_channel,
  output logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]              o_rd_push_word,
  output logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            o_rd_push_len,
  output logic                                                        o_rd_push_discard,
  output logic [bl_pkg::RD_TAG_WIDTH-1:0]                             o_rd_push_tag,
  input  logic                                                        i_rd_push_ready,
  input  logic                                                        i_rd_idle,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0]                             i_rd_valid,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][63:0]                       i_rd_data,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0]   i_rd_tag,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][2:0]                        i_rd_word,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][3:0]                        i_rd_bytes,

  input  logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           i_rx_ack_seq,
  input  logic                                                        i_rx_nak_pending,
  output logic                                                        o_rx_nak_sent,
  input  logic                                                        i_rx_ack_resend,
  input  logic                                                        i_peer_ack_valid,
  input  logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           i_peer_ack,
  input  logic                                                        i_peer_nak,

  input  bl_pkg::credit_vec_t                                         i_local_credit,

  input  bl_pkg::link_state_e                                         i_link_state,
  input  logic                                                        i_tx_enable,
  input  logic                                                        i_init_req,
  input  logic                                                        i_init_fresh,
  input  logic                                                        i_init_seen,
  input  bl_pkg::limits_t                                             i_local_limits,
  output logic                                                        o_init_sent,
  input  logic                                                        i_flush,
  input  logic                                                        i_resume,
  input  logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           i_resume_seq,
  output logic                                                        o_replay_limit,
  output logic                                                        o_replay,
  output logic                                                        o_tx_idle,

  input  logic [bl_pkg::TIME_WIDTH-1:0]                               i_time,
  input  logic                                                        i_time_req,
  input  bl_pkg::time_msg_t                                           i_time_msg,
  output logic                                                        o_time_sent,
  output logic [bl_pkg::TIME_WIDTH-1:0]                               o_time_stamp,

  input  logic [15:0]                                                 i_replay_timeout,
  input  logic [3:0]                                                  i_replay_limit,
  input  logic [15:0]                                                 i_ack_refresh,

  output logic                                                        o_phy_tx_valid,
  output logic [bl_pkg::PHY_WIDTH-1:0]                                o_phy_tx_data
);

  import bl_pkg::*;

endmodule
