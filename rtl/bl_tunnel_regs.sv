module bl_tunnel_regs #(
    parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS,
    parameter bit TUNNEL_EN = bl_pkg::TUNNEL_EN,
    parameter bit TIME_EN = bl_pkg::TIME_EN,
    parameter bit LP_EN = bl_pkg::LP_EN
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                i_apb_psel,
    input  logic                                i_apb_penable,
    input  logic                                i_apb_pwrite,
    input  logic [  bl_pkg::APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input  logic [  bl_pkg::APB_DATA_WIDTH-1:0] i_apb_pwdata,
    input  logic [bl_pkg::APB_DATA_WIDTH/8-1:0] i_apb_pstrb,
    output logic                                o_apb_pready,
    output logic [  bl_pkg::APB_DATA_WIDTH-1:0] o_apb_prdata,
    output logic                                o_apb_pslverr,

    output bl_pkg::cfg_t o_cfg,
    output logic o_retrain_req,
    output logic o_restart_req,
    output logic o_rate_wr,
    output logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0] o_rate_wr_channel,
    output logic [bl_pkg::RATE_WIDTH-1:0] o_rate_wr_value,
    output logic [1:0] o_rate_wr_strb,
    input logic i_rate_wr_done,
    input logic i_rate_wr_ok,
    input logic [bl_pkg::RATE_WIDTH-1:0] i_rate_old,
    input logic [bl_pkg::RATE_SUM_WIDTH-1:0] i_rate_sum,

    input bl_pkg::link_state_e                          i_link_state,
    input bl_pkg::limits_t                              i_peer_limits,
    input bl_pkg::events_t                              i_events,
    input logic                                         i_tunnel_timeout,
    input logic                                         i_tunnel_stale,
    input logic                                         i_time_dropped,
    input logic                [bl_pkg::TIME_WIDTH-1:0] i_time_offset,
    input logic                [                  31:0] i_link_delay,

    output logic [15:0] o_err_count,
    output logic [15:0] o_replay_count,
    output logic        o_irq
);

  import bl_pkg::*;

  localparam int unsigned DATA_WIDTH = APB_DATA_WIDTH;
  localparam int unsigned INDEX_WIDTH = APB_ADDR_WIDTH - 2;
  localparam int unsigned CHANNEL_WIDTH = $clog2(MAX_CHANNELS);
  localparam int unsigned NUM_IRQ = 9;
  localparam int unsigned NUM_COUNTERS = 11;
  localparam int unsigned COUNT_WIDTH = 16;
  localparam logic [31:0] ID_VALUE = 32'h424C_4432;

  // word index of each register
  localparam logic [INDEX_WIDTH-1:0] IDX_ID = 10'h000;
  localparam logic [INDEX_WIDTH-1:0] IDX_BUILD = 10'h001;
  localparam logic [INDEX_WIDTH-1:0] IDX_LINK_CTRL = 10'h002;
  localparam logic [INDEX_WIDTH-1:0] IDX_LINK_STATUS = 10'h003;
  localparam logic [INDEX_WIDTH-1:0] IDX_IRQ_STATUS = 10'h004;
  localparam logic [INDEX_WIDTH-1:0] IDX_IRQ_ENABLE = 10'h005;
  localparam logic [INDEX_WIDTH-1:0] IDX_RATE_SUM = 10'h006;
  localparam logic [INDEX_WIDTH-1:0] IDX_HOLD_CYCLES = 10'h008;
  localparam logic [INDEX_WIDTH-1:0] IDX_REPLAY_TIMEOUT = 10'h009;
  localparam logic [INDEX_WIDTH-1:0] IDX_REPLAY_LIMIT = 10'h00A;
  localparam logic [INDEX_WIDTH-1:0] IDX_ACK_REFRESH = 10'h00B;
  localparam logic [INDEX_WIDTH-1:0] IDX_POOL_CAP = 10'h00C;
  localparam logic [INDEX_WIDTH-1:0] IDX_LP_CTRL = 10'h00D;
  localparam logic [INDEX_WIDTH-1:0] IDX_TUNNEL_TIMEOUT = 10'h00E;
  localparam logic [INDEX_WIDTH-1:0] IDX_FRAME_PERIOD = 10'h010;
  localparam logic [INDEX_WIDTH-1:0] IDX_PULSE_OFFSET = 10'h011;
  localparam logic [INDEX_WIDTH-1:0] IDX_ASYM_CORRECTION = 10'h012;
  localparam logic [INDEX_WIDTH-1:0] IDX_RATE = 10'h020;
  localparam logic [INDEX_WIDTH-1:0] IDX_RESERVE = 10'h030;
  localparam logic [INDEX_WIDTH-1:0] IDX_COUNTER = 10'h040;
  localparam logic [INDEX_WIDTH-1:0] IDX_TIME_OFFSET_LO = 10'h050;
  localparam logic [INDEX_WIDTH-1:0] IDX_TIME_OFFSET_HI = 10'h051;
  localparam logic [INDEX_WIDTH-1:0] IDX_LINK_DELAY = 10'h052;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_CRC_ERROR = 0;
  localparam int unsigned IRQ_SEQ_ERROR = 1;
  localparam int unsigned IRQ_PROTO_ERROR = 2;
  localparam int unsigned IRQ_SEG_DROP = 3;
  localparam int unsigned IRQ_REPLAY = 4;
  localparam int unsigned IRQ_RETRAIN = 5;
  localparam int unsigned IRQ_PEER_RESET = 6;
  localparam int unsigned IRQ_TUNNEL_TIMEOUT = 7;
  localparam int unsigned IRQ_ADMISSION = 8;

  // counter order in the map
  localparam int unsigned CNT_CRC_ERROR = 0;
  localparam int unsigned CNT_SEQ_ERROR = 1;
  localparam int unsigned CNT_DUP_FLIT = 2;
  localparam int unsigned CNT_PROTO_ERROR = 3;
  localparam int unsigned CNT_SEG_DROP = 4;
  localparam int unsigned CNT_REPLAY = 5;
  localparam int unsigned CNT_RETRAIN = 6;
  localparam int unsigned CNT_PEER_RESET = 7;
  localparam int unsigned CNT_TUNNEL_TIMEOUT = 8;
  localparam int unsigned CNT_TUNNEL_STALE = 9;
  localparam int unsigned CNT_TIME_DROPPED = 10;

  localparam logic [15:0] LP_CTRL_DELAY_DEFAULT = LP_ENTRY_DELAY_DEFAULT;

  // access phases
  logic setup;
  logic access;
  logic pready_r;
  logic pslverr_r;
  logic [DATA_WIDTH-1:0] prdata_r;
  logic rate_busy_r;
  logic rate_wr_r;
  logic [CHANNEL_WIDTH-1:0] rate_channel_r;
  logic [RATE_WIDTH-1:0] rate_value_r;
  logic [1:0] rate_strb_r;
  logic rate_answer;
  logic commit;

  assign setup  = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable;

  // address decode
  logic [INDEX_WIDTH-1:0] index;
  logic aligned;
  logic [CHANNEL_WIDTH-1:0] channel;
  logic channel_present;
  logic sel_rate;
  logic sel_reserve;
  logic sel_counter;
  logic [3:0] counter_index;
  logic defined;

  assign index = i_apb_paddr[APB_ADDR_WIDTH-1:2];
  assign aligned = i_apb_paddr[1:0] == 2'b00;
  assign channel = index[CHANNEL_WIDTH-1:0];
  assign channel_present = 32'(channel) < NUM_CHANNELS;
  assign sel_rate = index[INDEX_WIDTH-1:CHANNEL_WIDTH] == IDX_RATE[INDEX_WIDTH-1:CHANNEL_WIDTH];
  assign sel_reserve =
      index[INDEX_WIDTH-1:CHANNEL_WIDTH] == IDX_RESERVE[INDEX_WIDTH-1:CHANNEL_WIDTH];
  assign counter_index = index[3:0];
  assign sel_counter = index[INDEX_WIDTH-1:CHANNEL_WIDTH] == IDX_COUNTER[INDEX_WIDTH-1:CHANNEL_WIDTH]
      && 32'(counter_index) < NUM_COUNTERS;

  always_comb begin
    unique case (index)
      IDX_ID, IDX_BUILD, IDX_LINK_CTRL, IDX_LINK_STATUS, IDX_IRQ_STATUS, IDX_IRQ_ENABLE,
      IDX_RATE_SUM, IDX_HOLD_CYCLES, IDX_REPLAY_TIMEOUT, IDX_REPLAY_LIMIT, IDX_ACK_REFRESH,
      IDX_POOL_CAP, IDX_LP_CTRL, IDX_TUNNEL_TIMEOUT, IDX_FRAME_PERIOD, IDX_PULSE_OFFSET,
      IDX_ASYM_CORRECTION, IDX_TIME_OFFSET_LO, IDX_TIME_OFFSET_HI, IDX_LINK_DELAY: begin
        defined = aligned;
      end
      default: begin
        defined = aligned && (sel_rate || sel_reserve || sel_counter);
      end
    endcase
  end

  // register state
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [7:0] hold_cycles;
  logic [15:0] replay_timeout;
  logic [3:0] replay_limit;
  logic [15:0] ack_refresh;
  logic [7:0] pool_cap;
  logic lp_enable;
  logic [15:0] lp_delay;
  logic [15:0] tunnel_timeout;
  logic [31:0] frame_period;
  logic [31:0] pulse_offset;
  logic [31:0] asym_correction;
  logic [MAX_CHANNELS-1:0][RESERVE_WIDTH-1:0] reserve;
  logic [NUM_COUNTERS-1:0][COUNT_WIDTH-1:0] count;
  logic irq_r;

  // write checks
  logic [NUM_IRQ-1:0] strb_mask;
  logic hold_refused;
  logic reserve_refused;
  logic write_refused;
  logic rate_start;

  always_comb begin
    for (int i = 0; i < NUM_IRQ; i++) begin
      strb_mask[i] = i_apb_pstrb[i/8];
    end
  end

  // reservations and counters are read through one-hot and-or selects
  logic [ MAX_CHANNELS-1:0] channel_select;
  logic [ NUM_COUNTERS-1:0] counter_select;
  logic [RESERVE_WIDTH-1:0] reserve_current;
  logic [  COUNT_WIDTH-1:0] count_current;

  always_comb begin
    channel_select = '0;
    channel_select[channel] = 1'b1;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      counter_select[k] = counter_index == 4'(k);
    end
  end

  always_comb begin
    reserve_current = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      reserve_current = reserve_current | (reserve[ch] & {RESERVE_WIDTH{channel_select[ch]}});
    end
    count_current = '0;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_current = count_current | (count[k] & {COUNT_WIDTH{counter_select[k]}});
    end
  end

  assign hold_refused = index == IDX_HOLD_CYCLES && i_apb_pstrb[0] && i_apb_pwdata[7:0] == '0;
  assign reserve_refused = sel_reserve && channel_present && i_apb_pstrb[0]
      && (i_apb_pwdata[3:0] == '0 || i_apb_pwdata[3:0] > 4'd8);
  assign write_refused = hold_refused || reserve_refused || (sel_rate && !channel_present);

  // Reads and writes of RATE go to the scheduler, which holds the registers and
  // their only read select. A read is sent as a write with no strobes.
  assign rate_start = setup && aligned && sel_rate && channel_present;
  assign rate_answer = rate_busy_r && i_rate_wr_done;

  // read data
  logic [DATA_WIDTH-1:0] rdata;

  always_comb begin
    rdata = '0;
    unique case (index)
      IDX_ID: rdata = ID_VALUE;
      IDX_BUILD: begin
        rdata[4:0] = 5'(NUM_CHANNELS);
        rdata[8] = TUNNEL_EN;
        rdata[9] = TIME_EN;
        rdata[10] = LP_EN;
        rdata[15:12] = 4'(SEQ_WIDTH);
      end
      IDX_LINK_STATUS: begin
        rdata[2:0] = i_link_state;
        rdata[4]   = i_peer_limits.tunnel_en;
        rdata[5]   = i_peer_limits.time_en;
        rdata[6]   = i_peer_limits.lp_en;
      end
      IDX_IRQ_STATUS: rdata[NUM_IRQ-1:0] = irq_status_r;
      IDX_IRQ_ENABLE: rdata[NUM_IRQ-1:0] = irq_enable;
      IDX_RATE_SUM: rdata[RATE_SUM_WIDTH-1:0] = i_rate_sum;
      IDX_HOLD_CYCLES: rdata[7:0] = hold_cycles;
      IDX_REPLAY_TIMEOUT: rdata[15:0] = replay_timeout;
      IDX_REPLAY_LIMIT: rdata[3:0] = replay_limit;
      IDX_ACK_REFRESH: rdata[15:0] = ack_refresh;
      IDX_POOL_CAP: rdata[7:0] = pool_cap;
      IDX_LP_CTRL: begin
        rdata[0] = lp_enable;
        rdata[31:16] = lp_delay;
      end
      IDX_TUNNEL_TIMEOUT: rdata[15:0] = tunnel_timeout;
      IDX_FRAME_PERIOD: rdata = frame_period;
      IDX_PULSE_OFFSET: rdata = pulse_offset;
      IDX_ASYM_CORRECTION: rdata = asym_correction;
      IDX_TIME_OFFSET_LO: rdata = i_time_offset[31:0];
      IDX_TIME_OFFSET_HI: rdata = i_time_offset[63:32];
      IDX_LINK_DELAY: rdata = i_link_delay;
      default: begin
        if (sel_reserve) begin
          rdata[RESERVE_WIDTH-1:0] = reserve_current;
        end else if (sel_counter) begin
          rdata[COUNT_WIDTH-1:0] = count_current;
        end
      end
    endcase
  end

  // apb response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      rate_busy_r <= 1'b0;
      rate_wr_r <= 1'b0;
    end else begin
      rate_wr_r <= rate_start;
      if (access && pready_r) begin
        pready_r  <= 1'b0;
        pslverr_r <= 1'b0;
      end else if (rate_busy_r) begin
        if (i_rate_wr_done) begin
          rate_busy_r <= 1'b0;
          pready_r <= 1'b1;
          pslverr_r <= !i_rate_wr_ok;
        end
      end else if (rate_start) begin
        rate_busy_r <= 1'b1;
      end else if (setup) begin
        pready_r  <= 1'b1;
        pslverr_r <= !defined || (i_apb_pwrite && write_refused);
      end
    end
  end

  logic setup_gclk;
  logic rate_gclk;

  bl_clock_gate u_setup_gate (
      .i_clk    (i_clk),
      .i_en     (setup || rate_answer),
      .i_test_en(1'b0),
      .o_gclk   (setup_gclk)
  );

  bl_clock_gate u_rate_gate (
      .i_clk    (i_clk),
      .i_en     (rate_start),
      .i_test_en(1'b0),
      .o_gclk   (rate_gclk)
  );

  always_ff @(posedge setup_gclk) begin
    if (i_apb_pwrite || !defined) begin
      prdata_r <= '0;
    end else if (rate_answer) begin
      prdata_r <= DATA_WIDTH'(i_rate_old);
    end else begin
      prdata_r <= rdata;
    end
  end

  always_ff @(posedge rate_gclk) begin
    rate_channel_r <= channel;
    rate_value_r   <= i_apb_pwdata[RATE_WIDTH-1:0];
    rate_strb_r    <= i_apb_pwrite ? i_apb_pstrb[1:0] : 2'b00;
  end

  // writes take effect when the access completes
  logic [DATA_WIDTH-1:0] wdata;

  assign commit = access && pready_r && i_apb_pwrite && !pslverr_r;
  assign wdata  = i_apb_pwdata;

  bl_tunnel_field #(
      .WIDTH(NUM_IRQ)
  ) u_irq_enable (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_IRQ_ENABLE),
      .i_strb (i_apb_pstrb[1:0]),
      .i_data (wdata[NUM_IRQ-1:0]),
      .o_value(irq_enable)
  );

  bl_tunnel_field #(
      .WIDTH(8),
      .RESET(HOLD_CYCLES_DEFAULT)
  ) u_hold_cycles (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_HOLD_CYCLES),
      .i_strb (i_apb_pstrb[0]),
      .i_data (wdata[7:0]),
      .o_value(hold_cycles)
  );

  bl_tunnel_field #(
      .WIDTH(16),
      .RESET(REPLAY_TIMEOUT_DEFAULT)
  ) u_replay_timeout (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_REPLAY_TIMEOUT),
      .i_strb (i_apb_pstrb[1:0]),
      .i_data (wdata[15:0]),
      .o_value(replay_timeout)
  );

  bl_tunnel_field #(
      .WIDTH(4),
      .RESET(REPLAY_LIMIT_DEFAULT)
  ) u_replay_limit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_REPLAY_LIMIT),
      .i_strb (i_apb_pstrb[0]),
      .i_data (wdata[3:0]),
      .o_value(replay_limit)
  );

  bl_tunnel_field #(
      .WIDTH(16),
      .RESET(ACK_REFRESH_DEFAULT)
  ) u_ack_refresh (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_ACK_REFRESH),
      .i_strb (i_apb_pstrb[1:0]),
      .i_data (wdata[15:0]),
      .o_value(ack_refresh)
  );

  bl_tunnel_field #(
      .WIDTH(8),
      .RESET(8'(POOL_CAP_DEFAULT))
  ) u_pool_cap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_POOL_CAP),
      .i_strb (i_apb_pstrb[0]),
      .i_data (wdata[7:0]),
      .o_value(pool_cap)
  );

  bl_tunnel_field #(
      .WIDTH(1)
  ) u_lp_enable (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_LP_CTRL),
      .i_strb (i_apb_pstrb[0]),
      .i_data (wdata[0]),
      .o_value(lp_enable)
  );

  bl_tunnel_field #(
      .WIDTH(16),
      .RESET(LP_CTRL_DELAY_DEFAULT)
  ) u_lp_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_LP_CTRL),
      .i_strb (i_apb_pstrb[3:2]),
      .i_data (wdata[31:16]),
      .o_value(lp_delay)
  );

  bl_tunnel_field #(
      .WIDTH(16),
      .RESET(TUNNEL_TIMEOUT_DEFAULT)
  ) u_tunnel_timeout (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_TUNNEL_TIMEOUT),
      .i_strb (i_apb_pstrb[1:0]),
      .i_data (wdata[15:0]),
      .o_value(tunnel_timeout)
  );

  bl_tunnel_field #(
      .WIDTH(32),
      .RESET(FRAME_PERIOD_DEFAULT)
  ) u_frame_period (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_FRAME_PERIOD),
      .i_strb (i_apb_pstrb),
      .i_data (wdata),
      .o_value(frame_period)
  );

  bl_tunnel_field #(
      .WIDTH(32)
  ) u_pulse_offset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_PULSE_OFFSET),
      .i_strb (i_apb_pstrb),
      .i_data (wdata),
      .o_value(pulse_offset)
  );

  bl_tunnel_field #(
      .WIDTH(32)
  ) u_asym_correction (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && index == IDX_ASYM_CORRECTION),
      .i_strb (i_apb_pstrb),
      .i_data (wdata),
      .o_value(asym_correction)
  );

  // reservations, absent channels hold zero
  for (genvar ch = 0; ch < MAX_CHANNELS; ch++) begin : g_reserve
    if (ch < NUM_CHANNELS) begin : g_present
      bl_tunnel_field #(
          .WIDTH(RESERVE_WIDTH),
          .RESET(RESERVE_WIDTH'(RESERVE_DEFAULT))
      ) u_reserve (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_write(commit && sel_reserve && channel == CHANNEL_WIDTH'(ch)),
          .i_strb (i_apb_pstrb[0]),
          .i_data (wdata[RESERVE_WIDTH-1:0]),
          .o_value(reserve[ch])
      );
    end else begin : g_absent
      assign reserve[ch] = '0;
    end
  end

  // running sum of the reservations, updated with every accepted write
  localparam logic [7:0] RESERVE_SUM_DEFAULT = 8'(NUM_CHANNELS * RESERVE_DEFAULT);

  logic [7:0] reserve_sum_r;
  logic [RESERVE_WIDTH-1:0] reserve_old;

  // the read select already holds the old value during a RESERVE access
  assign reserve_old = rdata[RESERVE_WIDTH-1:0];

  bl_tunnel_field #(
      .WIDTH(8),
      .RESET(RESERVE_SUM_DEFAULT)
  ) u_reserve_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(commit && sel_reserve && channel_present),
      .i_strb (i_apb_pstrb[0]),
      .i_data (reserve_sum_r - 8'(reserve_old) + 8'(wdata[RESERVE_WIDTH-1:0])),
      .o_value(reserve_sum_r)
  );

  // saturating counters, a write clears and wins over an event
  logic [NUM_COUNTERS-1:0] count_event;

  always_comb begin
    count_event = '0;
    count_event[CNT_CRC_ERROR] = i_events.crc_error;
    count_event[CNT_SEQ_ERROR] = i_events.seq_error;
    count_event[CNT_DUP_FLIT] = i_events.dup_flit;
    count_event[CNT_PROTO_ERROR] = i_events.proto_error;
    count_event[CNT_SEG_DROP] = i_events.seg_drop;
    count_event[CNT_REPLAY] = i_events.replay;
    count_event[CNT_RETRAIN] = i_events.retrain;
    count_event[CNT_PEER_RESET] = i_events.peer_reset;
    count_event[CNT_TUNNEL_TIMEOUT] = i_tunnel_timeout;
    count_event[CNT_TUNNEL_STALE] = i_tunnel_stale;
    count_event[CNT_TIME_DROPPED] = i_time_dropped;
  end

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    logic clear;
    logic step;

    assign clear = commit && sel_counter && counter_index == 4'(k);
    assign step  = count_event[k] && count[k] != '1;

    bl_tunnel_field #(
        .WIDTH(COUNT_WIDTH)
    ) u_count (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_write(clear || step),
        .i_strb ('1),
        .i_data (clear ? '0 : count[k] + 1'b1),
        .o_value(count[k])
    );
  end

  // interrupt status, a set wins over a clear in the same cycle
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CRC_ERROR] = i_events.crc_error;
    irq_set[IRQ_SEQ_ERROR] = i_events.seq_error;
    irq_set[IRQ_PROTO_ERROR] = i_events.proto_error;
    irq_set[IRQ_SEG_DROP] = i_events.seg_drop;
    irq_set[IRQ_REPLAY] = i_events.replay;
    irq_set[IRQ_RETRAIN] = i_events.retrain;
    irq_set[IRQ_PEER_RESET] = i_events.peer_reset;
    irq_set[IRQ_TUNNEL_TIMEOUT] = i_tunnel_timeout;
    irq_set[IRQ_ADMISSION] = rate_answer && !i_rate_wr_ok;
    irq_clear = '0;
    if (commit && index == IDX_IRQ_STATUS) begin
      irq_clear = wdata[NUM_IRQ-1:0] & strb_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
      o_retrain_req <= 1'b0;
      o_restart_req <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r <= |(irq_status_r & irq_enable);
      o_retrain_req <= commit && index == IDX_LINK_CTRL && i_apb_pstrb[0] && wdata[0];
      o_restart_req <= commit && index == IDX_LINK_CTRL && i_apb_pstrb[0] && wdata[1];
    end
  end

  // configuration
  always_comb begin
    o_cfg = '0;
    o_cfg.asym_correction = asym_correction;
    o_cfg.pulse_offset = pulse_offset;
    o_cfg.frame_period = frame_period;
    o_cfg.tunnel_timeout = tunnel_timeout;
    o_cfg.lp_entry_delay = lp_delay;
    o_cfg.lp_enable = lp_enable;
    o_cfg.ack_refresh = ack_refresh;
    o_cfg.replay_limit = replay_limit;
    o_cfg.replay_timeout = replay_timeout;
    o_cfg.hold_cycles = hold_cycles;
    o_cfg.pool_cap = pool_cap;
    o_cfg.reserve = reserve;
    o_cfg.reserve_sum = reserve_sum_r;
  end

  assign o_apb_pready = pready_r && i_rst_n;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r;
  assign o_rate_wr = rate_wr_r;
  assign o_rate_wr_channel = rate_channel_r;
  assign o_rate_wr_value = rate_value_r;
  assign o_rate_wr_strb = rate_strb_r;
  assign o_err_count = count[CNT_CRC_ERROR];
  assign o_replay_count = count[CNT_REPLAY];
  assign o_irq = irq_r;

  // only the peer build options are visible here
  logic unused_peer;
  assign unused_peer = ^{i_peer_limits.tunnel_rsp_depth, i_peer_limits.tunnel_req_depth,
                         i_peer_limits.pool_cap, i_peer_limits.pool, i_peer_limits.reserve};

`ifndef SYNTHESIS
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
  end

  a_apb_penable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r && access && !$past(
      access
  ) |-> $past(
      setup
  ))
  else $error("bl_tunnel_regs: PENABLE without a setup phase");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !o_apb_pready |=> i_apb_psel && i_apb_penable
      && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || $stable(
      i_apb_pwdata
  )) && $stable(
      i_apb_pstrb
  ))
  else $error("bl_tunnel_regs: APB access changed during wait states");

  a_apb_setup_to_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ))
  else $error("bl_tunnel_regs: setup phase not followed by its access phase");

  a_ready_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |-> access)
  else $error("bl_tunnel_regs: PREADY outside an access phase");

  a_rate_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_wr_done |-> rate_busy_r)
  else $error("bl_tunnel_regs: rate answer without a pending write");
`endif

endmodule
