module bl_link #(
    parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN,
    parameter bit TIME_EN = bl_pkg::TIME_EN,
    parameter bit LP_EN = bl_pkg::LP_EN
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_phy_train_req,
    input  logic i_phy_train_done,
    output logic o_phy_lp_req,
    input  logic i_phy_lp_ack,

    input logic i_retrain_req,
    input logic i_restart_req,
    input logic i_replay_limit,

    input  logic              i_init_valid,
    input  bl_pkg::init_msg_t i_init_msg,
    output logic              o_init_req,
    output logic              o_init_fresh,
    output logic              o_init_seen,
    output logic              o_init_heard,
    input  logic              i_init_sent,
    output logic              o_credit_enable,

    input  logic            [bl_pkg::MAX_CHANNELS-1:0][bl_pkg::RESERVE_WIDTH-1:0] i_cfg_reserve,
    input  logic            [                     7:0]                            i_cfg_reserve_sum,
    input  logic            [                     7:0]                            i_cfg_pool_cap,
    output bl_pkg::limits_t                                                       o_local_limits,
    output bl_pkg::limits_t                                                       o_peer_limits,

    output bl_pkg::link_state_e                              o_state,
    output logic                                             o_active,
    output logic                                             o_tx_enable,
    output logic                                             o_rx_enable,
    output logic                                             o_flush,
    output logic                                             o_resume,
    output logic                [bl_pkg::WIRE_SEQ_WIDTH-1:0] o_resume_seq,

    input logic        i_lp_enable,
    input logic [15:0] i_lp_entry_delay,
    input logic        i_tx_idle,
    input logic        i_sched_busy,
    input logic        i_ingress_busy,
    input logic        i_tunnel_busy,
    input logic        i_time_req,

    output logic o_retrain,
    output logic o_peer_reset
);

  import bl_pkg::*;

  localparam int unsigned TIMER_WIDTH = 16;
  localparam int unsigned PERIOD_WIDTH = $clog2(INIT_PERIOD);
  localparam int unsigned RETRAIN_CYCLES = 16;
  localparam int unsigned LP_SEND_CYCLES = 4;
  localparam logic [3:0] TUNNEL_DEPTH = TUNNEL_EN ? 4'(TUNNEL_FIFO_DEPTH) : 4'd0;

  link_state_e state_r;
  link_state_e state_nxt;
  logic fresh_r;
  logic fresh_nxt;
  logic seen_r;
  logic seen_nxt;
  logic heard_r;
  logic heard_nxt;
  logic train_req_r;
  logic train_done_r;
  logic init_pending_r;
  logic init_pending_nxt;
  logic init_req_r;
  logic init_req_nxt;
  logic [TIMER_WIDTH-1:0] timer_r;
  logic [TIMER_WIDTH-1:0] timer_nxt;
  logic [TIMER_WIDTH-1:0] timer_less;
  logic timer_low;
  logic timer_zero;
  logic flush_r;
  logic flush_nxt;
  logic peer_reset_r;
  logic peer_reset_nxt;
  logic retrain_r;
  logic retrain_nxt;
  logic resume_r;
  logic resume_nxt;
  logic [WIRE_SEQ_WIDTH-1:0] resume_seq_r;
  logic enable_r;
  logic lp_req_r;
  logic lp_req_nxt;
  logic lp_ack_r;
  logic lp_quiet_r;
  logic lp_quiet_nxt;
  logic lp_send_r;
  logic lp_send_nxt;
  link_state_e state_view;

  // message classification
  logic linked;
  logic msg_valid;
  logic msg_agree;
  logic msg_peer_reset;
  logic msg_refresh;
  logic train_fall;
  logic retrain_cause;
  logic send_now;
  logic init_due;
  logic answer;
  logic latch_peer;
  logic lp_idle;
  logic lp_delay_done;
  logic lp_ack_fall;
  logic lp_stay;
  logic lp_window;

  assign linked = state_r == LINK_INIT || state_r == LINK_ACTIVE || state_r == LINK_LP;
  assign msg_valid = i_init_valid && linked;

  always_comb begin
    // a fresh side with seen clear agrees with seen set only when the sender has
    // heard from it since the sender's last training: a reset or restart of this
    // side retrained both sides, and an INIT without heard may acknowledge this
    // side's previous epoch
    msg_agree = ((fresh_r == i_init_msg.fresh)
      || (!fresh_r && i_init_msg.fresh && i_init_msg.seen)
      || (fresh_r && seen_r && !i_init_msg.fresh))
      && !(fresh_r && !seen_r && i_init_msg.seen && !i_init_msg.heard);
    msg_peer_reset = !fresh_r && i_init_msg.fresh && !i_init_msg.seen;
    // a fresh side that has seen its peer flushes on a fresh INIT without seen, but does
    // not count it. crossed first INITs look the same as a peer reset during the
    // handshake, and in both cases nothing has been sent from this side yet.
    msg_refresh = fresh_r && seen_r && i_init_msg.fresh && !i_init_msg.seen;
  end

  assign train_fall = train_done_r && !i_phy_train_done;
  assign retrain_cause = train_fall || i_replay_limit || i_retrain_req;

  // low-power idle conditions
  assign lp_idle = LP_EN && i_lp_enable && i_tx_idle && !i_sched_busy && !i_ingress_busy
    && !i_tunnel_busy && !i_time_req && !init_pending_r;
  assign lp_delay_done = timer_low;
  assign lp_ack_fall = lp_ack_r && !i_phy_lp_ack;

  // one timer for the INIT period, the retrain wait, the LP windows and, in
  // ACTIVE, the idle count down from the entry delay
  assign timer_less = timer_r - 1'b1;
  assign timer_low = timer_r[TIMER_WIDTH-1:1] == '0;
  assign timer_zero = timer_low && !timer_r[0];

  // state machine
  always_comb begin
    state_nxt = state_r;
    fresh_nxt = fresh_r;
    seen_nxt = seen_r;
    flush_nxt = 1'b0;
    peer_reset_nxt = 1'b0;
    retrain_nxt = 1'b0;
    resume_nxt = 1'b0;
    answer = 1'b0;
    latch_peer = 1'b0;

    unique case (state_r)
      LINK_DOWN: begin
        state_nxt = LINK_TRAIN;
      end

      LINK_TRAIN: begin
        if (i_phy_train_done) begin
          state_nxt = LINK_INIT;
        end
      end

      // some PHYs keep train_done high through a short request drop, so give up waiting
      LINK_RETRAIN: begin
        if (!i_phy_train_done || timer_zero) begin
          state_nxt = LINK_TRAIN;
        end
      end

      // LP takes INITs and retrain causes as ACTIVE does
      LINK_INIT, LINK_ACTIVE, LINK_LP: begin
        if (retrain_cause) begin
          state_nxt   = LINK_RETRAIN;
          retrain_nxt = 1'b1;
        end else if (msg_valid && msg_peer_reset) begin
          state_nxt = LINK_INIT;
          fresh_nxt = 1'b1;
          seen_nxt = 1'b1;
          flush_nxt = 1'b1;
          peer_reset_nxt = 1'b1;
        end else if (msg_valid && msg_refresh) begin
          flush_nxt = 1'b1;
        end else if (msg_valid && msg_agree) begin
          seen_nxt = 1'b1;
          if (i_init_msg.seen) begin
            if (state_r == LINK_INIT) begin
              state_nxt  = LINK_ACTIVE;
              fresh_nxt  = 1'b0;
              latch_peer = fresh_r;
              resume_nxt = !(fresh_r && i_init_msg.fresh);
            end else if (!i_init_msg.active) begin
              // INITs from an active side are never answered, so two active
              // sides cannot keep answering each other
              answer = 1'b1;
            end
          end
        end
      end

      default: begin
        state_nxt = LINK_DOWN;
      end
    endcase

    // low-power entry and exit
    if (state_r == LINK_ACTIVE && state_nxt == LINK_ACTIVE && !msg_valid && lp_idle
        && lp_delay_done) begin
      state_nxt = LINK_LP;
    end
    if (state_r == LINK_LP && state_nxt == LINK_LP && (msg_valid || !lp_idle || lp_ack_fall)) begin
      state_nxt = LINK_ACTIVE;
    end

    // a restart discards own state and trains again from scratch
    if (i_restart_req) begin
      state_nxt = LINK_RETRAIN;
      fresh_nxt = 1'b1;
      seen_nxt = 1'b0;
      flush_nxt = 1'b1;
      peer_reset_nxt = 1'b0;
      retrain_nxt = 1'b0;
      resume_nxt = 1'b0;
      answer = 1'b0;
      latch_peer = 1'b0;
    end

    // heard from the peer since the last training
    heard_nxt = (heard_r || msg_valid)
      && (state_nxt == LINK_INIT || state_nxt == LINK_ACTIVE || state_nxt == LINK_LP);
  end

  // INIT requests
  always_comb begin
    init_pending_nxt = init_pending_r;
    init_req_nxt = 1'b0;
    init_due = timer_zero;
    timer_nxt = timer_r;
    if (i_init_sent) begin
      init_pending_nxt = 1'b0;
    end

    // send at once on entering INIT, on a first agreeing INIT and on a peer reset
    send_now = (state_nxt == LINK_INIT && state_r != LINK_INIT)
      || (seen_nxt && !seen_r) || peer_reset_nxt;

    if (state_nxt == LINK_INIT) begin
      // the timer still holds an idle count on a peer reset from ACTIVE
      init_due = timer_zero || state_r == LINK_ACTIVE;
      if ((send_now || init_due) && !init_pending_nxt) begin
        init_req_nxt = 1'b1;
        timer_nxt = TIMER_WIDTH'(INIT_PERIOD - 1);
      end else if (init_due) begin
        timer_nxt = '0;
      end else begin
        timer_nxt = timer_less;
      end
    end else if (state_nxt == LINK_ACTIVE || state_nxt == LINK_LP) begin
      // one INIT with active set on arrival, and one answer per INIT from a side
      // that is not active yet
      init_req_nxt = (state_r == LINK_INIT || answer) && !init_pending_nxt;
      // idle count in ACTIVE, where a delay of 0 or 1 ends in the first idle
      // cycle, and send windows in LP
      if (state_nxt == LINK_ACTIVE) begin
        if (state_r == LINK_ACTIVE && lp_idle) begin
          timer_nxt = timer_zero ? '0 : timer_less;
        end else begin
          timer_nxt = i_lp_entry_delay;
        end
      end else if (state_r != LINK_LP) begin
        timer_nxt = TIMER_WIDTH'(INIT_PERIOD - 1);
      end else begin
        timer_nxt = TIMER_WIDTH'(timer_less[PERIOD_WIDTH-1:0]);
      end
    end else if (state_nxt == LINK_RETRAIN) begin
      init_pending_nxt = 1'b0;
      if (state_r != LINK_RETRAIN) begin
        timer_nxt = TIMER_WIDTH'(RETRAIN_CYCLES - 1);
      end else if (!timer_zero) begin
        timer_nxt = timer_less;
      end
    end else begin
      init_pending_nxt = 1'b0;
      timer_nxt = '0;
    end

    if (init_req_nxt) begin
      init_pending_nxt = 1'b1;
    end
  end

  // Until the PHY acknowledges, the request is dropped for a few cycles in every
  // INIT_PERIOD so that a due ACK refresh can leave, because a peer whose data
  // waits on a lost credit return never requests. A flit that starts in cycle t
  // drives the PHY in t + 1 and t + 2, and the acknowledge follows a request by
  // one cycle, so the request is low in the send cycle and the one after it.
  assign lp_stay = state_r == LINK_LP && state_nxt == LINK_LP;
  assign lp_quiet_nxt = lp_stay && (lp_quiet_r || (LP_EN && i_phy_lp_ack));
  assign lp_window = !lp_quiet_nxt && PERIOD_WIDTH'(timer_nxt) < PERIOD_WIDTH'(LP_SEND_CYCLES);
  assign lp_send_nxt = lp_stay && lp_window;
  assign lp_req_nxt = lp_stay && !lp_window && !lp_send_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LINK_DOWN;
      fresh_r <= 1'b1;
      seen_r <= 1'b0;
      heard_r <= 1'b0;
      train_req_r <= 1'b0;
      train_done_r <= 1'b0;
      init_pending_r <= 1'b0;
      init_req_r <= 1'b0;
      timer_r <= '0;
      flush_r <= 1'b0;
      peer_reset_r <= 1'b0;
      retrain_r <= 1'b0;
      resume_r <= 1'b0;
      enable_r <= 1'b0;
      lp_req_r <= 1'b0;
      lp_ack_r <= 1'b0;
      lp_quiet_r <= 1'b0;
      lp_send_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      fresh_r <= fresh_nxt;
      seen_r <= seen_nxt;
      heard_r <= heard_nxt;
      train_req_r <= state_nxt != LINK_DOWN && state_nxt != LINK_RETRAIN;
      train_done_r <= i_phy_train_done;
      init_pending_r <= init_pending_nxt;
      init_req_r <= init_req_nxt;
      timer_r <= timer_nxt;
      flush_r <= flush_nxt;
      peer_reset_r <= peer_reset_nxt;
      retrain_r <= retrain_nxt;
      resume_r <= resume_nxt;
      enable_r <= state_nxt == LINK_INIT || state_nxt == LINK_ACTIVE || state_nxt == LINK_LP;
      lp_req_r <= lp_req_nxt;
      lp_ack_r <= i_phy_lp_ack && LP_EN;
      lp_quiet_r <= lp_quiet_nxt;
      lp_send_r <= lp_send_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resume_nxt) begin
      resume_seq_r <= i_init_msg.expected_seq;
    end
  end

  // peer limits
  logic peer_gclk;

  // only the peer build options are reset, the register file shows them before the handshake
  limits_t peer_latched_r;
  logic [2:0] peer_options_r;

  bl_clock_gate u_peer_gate (
      .i_clk    (i_clk),
      .i_en     (latch_peer),
      .i_test_en(1'b0),
      .o_gclk   (peer_gclk)
  );

  always_ff @(posedge peer_gclk) begin
    peer_latched_r <= i_init_msg.limits;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_options_r <= '0;
    end else if (latch_peer) begin
      peer_options_r <= {
        i_init_msg.limits.lp_en, i_init_msg.limits.time_en, i_init_msg.limits.tunnel_en
      };
    end
  end

  always_comb begin
    o_peer_limits = peer_latched_r;
    o_peer_limits.lp_en = peer_options_r[2];
    o_peer_limits.time_en = peer_options_r[1];
    o_peer_limits.tunnel_en = peer_options_r[0];
  end

  always_comb begin
    o_local_limits = '0;
    o_local_limits.lp_en = LP_EN;
    o_local_limits.time_en = TIME_EN;
    o_local_limits.tunnel_en = TUNNEL_EN;
    o_local_limits.tunnel_rsp_depth = TUNNEL_DEPTH;
    o_local_limits.tunnel_req_depth = TUNNEL_DEPTH;
    o_local_limits.pool_cap = i_cfg_pool_cap;
    o_local_limits.pool = 8'(RX_SLOTS) - i_cfg_reserve_sum;
    o_local_limits.reserve = i_cfg_reserve;
  end

  // outputs
  // gated with reset so the request is low in the first reset cycle too
  assign o_phy_train_req = train_req_r && i_rst_n;
  assign o_phy_lp_req = lp_req_r && LP_EN;
  assign o_init_req = init_req_r;
  assign o_init_fresh = fresh_r;
  assign o_init_seen = seen_r;
  assign o_init_heard = heard_r;
  // a fresh side has sent no DATA since its fresh start, so its peer's counts
  // for it are zero; it takes none, and any count from an older epoch stays out
  assign o_credit_enable = !fresh_r;
  // LP is shown once the PHY has acknowledged, so the transmitter keeps its
  // refresh timer running while the request waits
  assign state_view = (state_r == LINK_LP && !lp_quiet_r) ? LINK_ACTIVE : state_r;
  assign o_state = state_view;
  assign o_active = state_view == LINK_ACTIVE;
  // the acknowledge gates the enables directly because it may stay high for a
  // cycle after the request falls
  assign o_tx_enable = enable_r && (state_r != LINK_LP || lp_send_r) && !(LP_EN && i_phy_lp_ack);
  assign o_rx_enable = enable_r && !(LP_EN && i_phy_lp_ack);
  assign o_flush = flush_r;
  assign o_resume = resume_r;
  assign o_resume_seq = resume_seq_r;
  assign o_retrain = retrain_r;
  assign o_peer_reset = peer_reset_r;

`ifndef SYNTHESIS
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
  end

  a_init_req_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_req |-> (state_r == LINK_INIT || state_r == LINK_ACTIVE))
  else $error("bl_link: INIT requested in state %s", state_r.name());

  a_flush_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> o_init_fresh && !o_active)
  else $error("bl_link: flush without a fresh handshake");

  a_resume_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resume |-> o_active && !o_init_fresh)
  else $error("bl_link: resume outside ACTIVE");

  a_one_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_req_nxt |-> !init_pending_r || i_init_sent)
  else $error("bl_link: second INIT requested before the first was sent");

  // only the idle count in ACTIVE may exceed one INIT period
  a_timer_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != LINK_ACTIVE |-> timer_r < TIMER_WIDTH'(INIT_PERIOD))
  else $error("bl_link: timer at %0d in state %s", timer_r, state_r.name());

  a_lp_req_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phy_lp_req |-> state_r == LINK_LP)
  else $error("bl_link: low-power request in state %s", state_r.name());

  // a flit started while enabled drives the PHY in the next two cycles
  a_lp_send_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_enable |-> !o_phy_lp_req ##1 !o_phy_lp_req)
  else $error("bl_link: transmitter enabled with a low-power request in reach");

  a_lp_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    LP_EN || (!o_phy_lp_req && o_state != LINK_LP))
  else $error("bl_link: low power requested without LP_EN");

  a_lp_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_phy_lp_ack |-> !o_tx_enable && !o_rx_enable)
  else $error("bl_link: beats enabled while the PHY is in low power");

  a_lp_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_state == LINK_LP |-> !o_tx_enable)
  else $error("bl_link: transmitter enabled after the low-power acknowledge");

  a_transition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r && state_r != $past(
      state_r
  ) |-> ($past(
      state_r
  ) == LINK_DOWN && state_r inside {LINK_TRAIN, LINK_RETRAIN}) || ($past(
      state_r
  ) == LINK_TRAIN && state_r inside {LINK_INIT, LINK_RETRAIN}) || ($past(
      state_r
  ) == LINK_INIT && state_r inside {LINK_ACTIVE, LINK_RETRAIN}) || ($past(
      state_r
  ) == LINK_ACTIVE && state_r inside {LINK_INIT, LINK_RETRAIN, LINK_LP}) || ($past(
      state_r
  ) == LINK_LP && state_r inside {LINK_ACTIVE, LINK_INIT, LINK_RETRAIN}) || ($past(
      state_r
  ) == LINK_RETRAIN && state_r == LINK_TRAIN))
  else $error("bl_link: illegal transition %0d to %0d", $past(state_r), state_r);

`endif

endmodule
