module bl_link #(
  parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN,
  parameter bit TIME_EN = bl_pkg::TIME_EN,
  parameter bit LP_EN = bl_pkg::LP_EN
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  output logic                                                        o_phy_train_req,
  input  logic                                                        i_phy_train_done,
  output logic                                                        o_phy_lp_req,
  input  logic                                                        i_phy_lp_ack,

  input  logic                                                        i_retrain_req,
  input  logic                                                        i_restart_req,
  input  logic                                                        i_replay_limit,

  input  logic                                                        i_init_valid,
  input  bl_pkg::init_msg_t                                           i_init_msg,
  output logic                                                        o_init_req,
  output logic                                                        o_init_fresh,
  output logic                                                        o_init_seen,
  input  logic                                                        i_init_sent,

  input  logic [bl_pkg::MAX_CHANNELS-1:0][bl_pkg::RESERVE_WIDTH-1:0]  i_cfg_reserve,
  input  logic [7:0]                                                  i_cfg_pool_cap,
  output bl_pkg::limits_t                                             o_local_limits,
  output bl_pkg::limits_t                                             o_peer_limits,

  output bl_pkg::link_state_e                                         o_state,
  output logic                                                        o_active,
  output logic                                                        o_tx_enable,
  output logic                                                        o_rx_enable,
  output logic                                                        o_flush,
  output logic                                                        o_resume,
  output logic [bl_pkg::WIRE_SEQ_WIDTH-1:0]                           o_resume_seq,

  input  logic                                                        i_lp_enable,
  input  logic [15:0]                                                 i_lp_entry_delay,
  input  logic                                                        i_tx_idle,
  input  logic                                                        i_sched_busy,
  input  logic                                                        i_ingress_busy,
  input  logic                                                        i_tunnel_busy,
  input  logic                                                        i_time_req,

  output logic                                                        o_retrain,
  output logic                                                        o_peer_reset
);

  import bl_pkg::*;

endmodule
