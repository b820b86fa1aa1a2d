module bl_sched #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
  parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                     i_desc_valid,
  input  bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                        i_desc_head,
  input  logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] i_desc_word,
  output logic [NUM_CHANNELS-1:0]                                     o_desc_pop,

  input  logic                                                        i_tun_req_valid,
  input  logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            i_tun_req_len,
  input  logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         i_tun_req_data,
  output logic                                                        o_tun_req_pop,
  input  logic                                                        i_tun_rsp_valid,
  input  logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            i_tun_rsp_len,
  input  logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         i_tun_rsp_data,
  output logic                                                        o_tun_rsp_pop,

  output logic                                                        o_grant_valid,
  input  logic                                                        i_grant_ready,
  input  logic                                                        i_grant_tunnel_ok,
  output bl_pkg::seg_hdr_t                                            o_grant_hdr,
  output logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]              o_grant_word,
  output logic                                                        o_grant_discard,
  output logic [bl_pkg::TUNNEL_SEG_WIDTH-1:0]                         o_grant_data,

  input  bl_pkg::credit_vec_t                                         i_peer_credit,
  input  bl_pkg::limits_t                                             i_peer_limits,
  input  logic                                                        i_link_active,
  input  logic                                                        i_flush,

  input  logic                                                        i_rate_wr,
  input  logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                     i_rate_wr_channel,
  input  logic [bl_pkg::RATE_WIDTH-1:0]                               i_rate_wr_value,
  output logic                                                        o_rate_wr_done,
  output logic                                                        o_rate_wr_ok,
  output logic [NUM_CHANNELS-1:0][bl_pkg::RATE_WIDTH-1:0]             o_rate,
  output logic [bl_pkg::RATE_SUM_WIDTH-1:0]                           o_rate_sum,

  output logic                                                        o_busy
);

  import bl_pkg::*;

endmodule
