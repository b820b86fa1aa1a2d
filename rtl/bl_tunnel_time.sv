module bl_tunnel_time (
    input logic i_clk,
    input logic i_rst_n,

    input logic [bl_pkg::TIME_WIDTH-1:0] i_time,
    input logic                          i_frame_pulse,
    input logic                          i_link_active,
    input logic [                  31:0] i_frame_period,
    input logic [                  31:0] i_pulse_offset,
    input logic [                  31:0] i_asym_correction,

    output logic                                       o_time_req,
    output bl_pkg::time_msg_t                          o_time_msg,
    input  logic                                       i_time_sent,
    input  logic                                       i_time_valid,
    input  bl_pkg::time_msg_t                          i_time_rx_msg,
    input  logic              [bl_pkg::TIME_WIDTH-1:0] i_time_capture,
    input  logic                                       i_init_valid,

    output logic                          o_remote_frame_pulse,
    output logic [bl_pkg::TIME_WIDTH-1:0] o_time_offset,
    output logic [                  31:0] o_link_delay,
    output logic                          o_time_dropped
);

  import bl_pkg::*;

  localparam int unsigned HALF = TIME_WIDTH / 2;
  localparam int unsigned REMAIN_WIDTH = 34;
  localparam int unsigned STEP_WIDTH = 5;
  localparam int unsigned LAG_WIDTH = 8;

  // steps of the shared adder, counted from the cycle of i_time_valid
  typedef enum logic [STEP_WIDTH-1:0] {
    STEP_MEASURE_LO = 5'd0,
    STEP_MEASURE_HI = 5'd1,
    STEP_SPLIT_LO   = 5'd2,
    STEP_SPLIT_HI   = 5'd3,
    STEP_OFFSET_LO  = 5'd4,
    STEP_OFFSET_HI  = 5'd5,
    STEP_TARGET_LO  = 5'd6,
    STEP_TARGET_HI  = 5'd7,
    STEP_LOCAL_LO   = 5'd8,
    STEP_LOCAL_HI   = 5'd9,
    STEP_LEAD_LO    = 5'd10,
    STEP_LEAD_HI    = 5'd11,
    STEP_REMAIN_LO  = 5'd12,
    STEP_REMAIN_HI  = 5'd13,
    STEP_DELAY      = 5'd14,
    STEP_GAP_LO     = 5'd15,
    STEP_GAP_HI     = 5'd16,
    STEP_PERIOD     = 5'd17,
    STEP_HALF       = 5'd18
  } step_e;

  // The countdown holds its first value from the cycle after STEP_REMAIN_HI, so
  // that many cycles plus the receiver's capture lag are taken off the target.
  localparam logic [LAG_WIDTH-1:0] LOAD_STEPS = LAG_WIDTH'(STEP_REMAIN_HI) + 1'b1;

  // operand sources
  localparam int unsigned X_SOURCES = 8;
  localparam int unsigned Y_SOURCES = 14;

  typedef enum logic [2:0] {
    X_STAMP_LO,
    X_STAMP_HI,
    X_MEASURE_LO,
    X_MEASURE_HI,
    X_FRAME_LO,
    X_FRAME_HI,
    X_ACC_LO,
    X_ACC_HI
  } x_source_e;

  typedef enum logic [3:0] {
    Y_OWN_LO,
    Y_OWN_HI,
    Y_ASYM,
    Y_PULSE,
    Y_OFFSET_LO,
    Y_OFFSET_HI,
    Y_CAPTURE_LO,
    Y_CAPTURE_HI,
    Y_LAG,
    Y_EXTEND,
    Y_PREVIOUS_LO,
    Y_PREVIOUS_HI,
    Y_PERIOD,
    Y_PERIOD_HALF
  } y_source_e;

  // request after every local frame pulse
  logic busy_r;
  logic req_r;
  logic [TIME_WIDTH-1:0] frame_time_r;
  logic measure_valid_r;
  logic [TIME_WIDTH-1:0] measure_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
    end else if (i_frame_pulse) begin
      req_r <= 1'b1;
    end else if (i_time_sent) begin
      req_r <= 1'b0;
    end
  end

  logic frame_gclk;

  bl_clock_gate u_frame_gate (
      .i_clk    (i_clk),
      .i_en     (i_frame_pulse),
      .i_test_en(1'b0),
      .o_gclk   (frame_gclk)
  );

  always_ff @(posedge frame_gclk) begin
    frame_time_r <= i_time;
  end

  assign o_time_req = req_r;
  assign o_time_msg.measure_valid = measure_valid_r;
  assign o_time_msg.measure = measure_valid_r ? measure_r : '0;
  assign o_time_msg.tx_stamp = '0;
  assign o_time_msg.frame_time = frame_time_r;

  // The received message and its capture time are read from the ports, which
  // hold them until the next good TIME or INIT flit. An INIT flit therefore ends
  // the steps of the flit before it, and the next TIME flit starts afresh.
  logic in_gclk;
  logic [TIME_WIDTH-1:0] previous_r;
  logic [LAG_WIDTH-1:0] lag_r;
  logic gap_check_r;
  logic track_r;
  logic run;
  logic finish;

  bl_clock_gate u_in_gate (
      .i_clk    (i_clk),
      .i_en     (i_time_valid),
      .i_test_en(1'b0),
      .o_gclk   (in_gclk)
  );

  always_ff @(posedge in_gclk) begin
    lag_r <= i_time[LAG_WIDTH-1:0] - i_time_capture[LAG_WIDTH-1:0] + LOAD_STEPS;
  end

  // previous frame time, kept once the gap check of its own flit is done
  logic previous_gclk;

  bl_clock_gate u_previous_gate (
      .i_clk    (i_clk),
      .i_en     (finish),
      .i_test_en(1'b0),
      .o_gclk   (previous_gclk)
  );

  always_ff @(posedge previous_gclk) begin
    previous_r <= i_time_rx_msg.frame_time;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_check_r <= 1'b0;
      track_r <= 1'b0;
    end else begin
      if (i_time_valid) begin
        gap_check_r <= track_r && i_link_active && !busy_r;
      end
      if (!i_link_active || i_init_valid || (i_time_valid && busy_r)) begin
        track_r <= 1'b0;
      end else if (finish) begin
        track_r <= 1'b1;
      end
    end
  end

  // step sequence, restarted by every good TIME flit
  step_e step_r;
  step_e step;

  assign step = i_time_valid ? STEP_MEASURE_LO : step_r;
  assign run = (i_time_valid || busy_r) && !i_init_valid;
  assign finish = run && step == STEP_HALF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_valid) begin
      busy_r <= 1'b0;
      step_r <= STEP_MEASURE_LO;
    end else if (run) begin
      busy_r <= step != STEP_HALF;
      step_r <= step == STEP_HALF ? STEP_MEASURE_LO : step_e'(step + 1'b1);
    end
  end

  // step table
  logic carry_r;
  x_source_e x_source;
  y_source_e y_source;
  logic subtract;
  logic carry_in;
  logic high;

  always_comb begin
    x_source = X_ACC_LO;
    y_source = Y_EXTEND;
    subtract = 1'b1;
    high = 1'b0;
    unique case (step)
      STEP_MEASURE_LO: begin
        x_source = X_STAMP_LO;
        y_source = Y_CAPTURE_LO;
      end
      STEP_MEASURE_HI: begin
        x_source = X_STAMP_HI;
        y_source = Y_CAPTURE_HI;
        high = 1'b1;
      end
      STEP_SPLIT_LO: begin
        x_source = X_MEASURE_LO;
        y_source = Y_OWN_LO;
      end
      STEP_SPLIT_HI: begin
        x_source = X_MEASURE_HI;
        y_source = Y_OWN_HI;
        high = 1'b1;
      end
      STEP_OFFSET_LO: begin
        y_source = Y_ASYM;
        subtract = 1'b0;
      end
      STEP_OFFSET_HI: begin
        x_source = X_ACC_HI;
        subtract = 1'b0;
        high = 1'b1;
      end
      STEP_TARGET_LO: begin
        x_source = X_FRAME_LO;
        y_source = Y_PULSE;
        subtract = 1'b0;
      end
      STEP_TARGET_HI: begin
        x_source = X_FRAME_HI;
        subtract = 1'b0;
        high = 1'b1;
      end
      STEP_LOCAL_LO: begin
        y_source = Y_OFFSET_LO;
      end
      STEP_LOCAL_HI: begin
        x_source = X_ACC_HI;
        y_source = Y_OFFSET_HI;
        high = 1'b1;
      end
      STEP_LEAD_LO: begin
        y_source = Y_CAPTURE_LO;
      end
      STEP_LEAD_HI: begin
        x_source = X_ACC_HI;
        y_source = Y_CAPTURE_HI;
        high = 1'b1;
      end
      STEP_REMAIN_LO: begin
        y_source = Y_LAG;
      end
      STEP_REMAIN_HI: begin
        x_source = X_ACC_HI;
        high = 1'b1;
      end
      STEP_DELAY: begin
        x_source = X_MEASURE_LO;
        y_source = Y_OWN_LO;
        subtract = 1'b0;
      end
      STEP_GAP_LO: begin
        x_source = X_FRAME_LO;
        y_source = Y_PREVIOUS_LO;
      end
      STEP_GAP_HI: begin
        x_source = X_FRAME_HI;
        y_source = Y_PREVIOUS_HI;
        high = 1'b1;
      end
      STEP_PERIOD: begin
        y_source = Y_PERIOD;
      end
      STEP_HALF: begin
        y_source = Y_PERIOD_HALF;
      end
      default: begin
      end
    endcase
  end

  // The stamp minus the capture is taken without the carry in, which gives the
  // complement of the measurement. The half-period step also keeps its borrow,
  // so it tests for strictly greater.
  assign carry_in = high ? carry_r : subtract && step != STEP_MEASURE_LO && step != STEP_HALF;

  // operands
  logic [X_SOURCES-1:0][HALF-1:0] x_leaf;
  logic [Y_SOURCES-1:0][HALF-1:0] y_leaf;
  logic [X_SOURCES-1:0] x_select;
  logic [Y_SOURCES-1:0] y_select;
  logic [HALF-1:0] acc_lo_r;
  logic [HALF-1:0] acc_hi_r;
  logic extend_sign;
  logic [HALF-1:0] x;
  logic [HALF-1:0] y;
  logic [HALF:0] sum;

  always_comb begin
    unique case (step)
      STEP_OFFSET_HI: extend_sign = i_asym_correction[HALF-1];
      STEP_TARGET_HI: extend_sign = i_pulse_offset[HALF-1];
      default: extend_sign = 1'b0;
    endcase
  end

  always_comb begin
    x_leaf[X_STAMP_LO] = i_time_rx_msg.tx_stamp[HALF-1:0];
    x_leaf[X_STAMP_HI] = i_time_rx_msg.tx_stamp[TIME_WIDTH-1:HALF];
    x_leaf[X_MEASURE_LO] = i_time_rx_msg.measure[HALF-1:0];
    x_leaf[X_MEASURE_HI] = i_time_rx_msg.measure[TIME_WIDTH-1:HALF];
    x_leaf[X_FRAME_LO] = i_time_rx_msg.frame_time[HALF-1:0];
    x_leaf[X_FRAME_HI] = i_time_rx_msg.frame_time[TIME_WIDTH-1:HALF];
    x_leaf[X_ACC_LO] = acc_lo_r;
    x_leaf[X_ACC_HI] = acc_hi_r;

    y_leaf[Y_OWN_LO] = measure_r[HALF-1:0];
    y_leaf[Y_OWN_HI] = measure_r[TIME_WIDTH-1:HALF];
    y_leaf[Y_ASYM] = i_asym_correction;
    y_leaf[Y_PULSE] = i_pulse_offset;
    y_leaf[Y_OFFSET_LO] = o_time_offset[HALF-1:0];
    y_leaf[Y_OFFSET_HI] = o_time_offset[TIME_WIDTH-1:HALF];
    y_leaf[Y_CAPTURE_LO] = i_time_capture[HALF-1:0];
    y_leaf[Y_CAPTURE_HI] = i_time_capture[TIME_WIDTH-1:HALF];
    y_leaf[Y_LAG] = HALF'(lag_r);
    y_leaf[Y_EXTEND] = {HALF{extend_sign}};
    y_leaf[Y_PREVIOUS_LO] = previous_r[HALF-1:0];
    y_leaf[Y_PREVIOUS_HI] = previous_r[TIME_WIDTH-1:HALF];
    y_leaf[Y_PERIOD] = i_frame_period;
    y_leaf[Y_PERIOD_HALF] = {1'b0, i_frame_period[HALF-1:1]};
  end

  // one-hot and-or selects map much smaller than binary trees
  always_comb begin
    x_select = '0;
    x_select[x_source] = 1'b1;
    y_select = '0;
    y_select[y_source] = 1'b1;
  end

  always_comb begin
    x = '0;
    for (int k = 0; k < X_SOURCES; k++) begin
      x = x | (x_leaf[k] & {HALF{x_select[k]}});
    end
    y = '0;
    for (int k = 0; k < Y_SOURCES; k++) begin
      y = y | (y_leaf[k] & {HALF{y_select[k]}});
    end
  end

  assign sum = {1'b0, x} + {1'b0, y ^ {HALF{subtract}}} + (HALF + 1)'(carry_in);

  always_ff @(posedge i_clk) begin
    carry_r <= sum[HALF];
  end

  // accumulator halves
  logic acc_lo_load;
  logic acc_hi_load;
  logic acc_lo_gclk;
  logic acc_hi_gclk;

  assign acc_lo_load = run && !high && step != STEP_DELAY && step != STEP_HALF;
  assign acc_hi_load = run
      && (step == STEP_SPLIT_HI || step == STEP_TARGET_HI || step == STEP_LOCAL_HI
          || step == STEP_LEAD_HI);

  bl_clock_gate u_acc_lo_gate (
      .i_clk    (i_clk),
      .i_en     (acc_lo_load),
      .i_test_en(1'b0),
      .o_gclk   (acc_lo_gclk)
  );

  bl_clock_gate u_acc_hi_gate (
      .i_clk    (i_clk),
      .i_en     (acc_hi_load),
      .i_test_en(1'b0),
      .o_gclk   (acc_hi_gclk)
  );

  always_ff @(posedge acc_lo_gclk) begin
    acc_lo_r <= sum[HALF-1:0];
  end

  always_ff @(posedge acc_hi_gclk) begin
    acc_hi_r <= sum[HALF-1:0];
  end

  // results
  logic measure_load;
  logic offset_load;
  logic delay_load;
  logic measure_gclk;
  logic offset_gclk;
  logic delay_gclk;
  logic offset_valid_r;

  assign measure_load = run && step == STEP_MEASURE_HI;
  assign offset_load  = run && step == STEP_OFFSET_HI && i_time_rx_msg.measure_valid;
  assign delay_load   = run && step == STEP_DELAY && i_time_rx_msg.measure_valid;

  bl_clock_gate u_measure_gate (
      .i_clk    (i_clk),
      .i_en     (measure_load),
      .i_test_en(1'b0),
      .o_gclk   (measure_gclk)
  );

  bl_clock_gate u_offset_gate (
      .i_clk    (i_clk),
      .i_en     (!i_rst_n || offset_load),
      .i_test_en(1'b0),
      .o_gclk   (offset_gclk)
  );

  bl_clock_gate u_delay_gate (
      .i_clk    (i_clk),
      .i_en     (!i_rst_n || delay_load),
      .i_test_en(1'b0),
      .o_gclk   (delay_gclk)
  );

  always_ff @(posedge measure_gclk) begin
    measure_r <= ~{sum[HALF-1:0], acc_lo_r};
  end

  // offset and delay read zero until the first result
  always_ff @(posedge offset_gclk) begin
    o_time_offset <= i_rst_n ? {sum[HALF-1], sum[HALF-1:0], acc_lo_r[HALF-1:1]} : '0;
  end

  always_ff @(posedge delay_gclk) begin
    o_link_delay <= i_rst_n ? {i_time_rx_msg.measure[HALF] ^ measure_r[HALF] ^ sum[HALF], sum[HALF-1:1]}
        : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measure_valid_r <= 1'b0;
      offset_valid_r  <= 1'b0;
    end else begin
      if (measure_load) begin
        measure_valid_r <= 1'b1;
      end
      if (offset_load) begin
        offset_valid_r <= 1'b1;
      end
    end
  end

  // A jump of the frame time by more than 1.5 periods while the link stayed up
  // means one or more TIME flits were lost. It counts once, however many.
  logic gap_small_r;

  always_ff @(posedge i_clk) begin
    if (run && step == STEP_GAP_HI) begin
      gap_small_r <= sum[HALF-1:0] == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_time_dropped <= 1'b0;
    end else begin
      o_time_dropped <= finish && gap_check_r && (!gap_small_r || (carry_r && sum[HALF]));
    end
  end

  // a schedule too far away to count down is ignored, and the previous one runs on
  logic load;
  logic [REMAIN_WIDTH-1:0] remain_full;

  assign remain_full = {sum[REMAIN_WIDTH-HALF-1:0], acc_lo_r};
  assign load = run && step == STEP_REMAIN_HI && offset_valid_r
      && (sum[HALF-1:REMAIN_WIDTH-HALF-1] == '0 || sum[HALF-1:REMAIN_WIDTH-HALF-1] == '1);

  // countdown, moved on by one period when due or past
  logic [HALF-1:0] period_step_r;
  logic armed_r;
  logic [REMAIN_WIDTH-1:0] remain_r;
  logic due_r;
  logic pulse_r;
  logic [REMAIN_WIDTH-1:0] remain_nxt;

  always_ff @(posedge i_clk) begin
    period_step_r <= i_frame_period - 1'b1;
  end

  // one adder takes the countdown either one cycle or one period minus a cycle on
  logic [REMAIN_WIDTH-1:0] remain_step;

  assign remain_step = (due_r || remain_r[REMAIN_WIDTH-1]) ? REMAIN_WIDTH'(period_step_r) : '1;
  assign remain_nxt  = load ? remain_full : remain_r + remain_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      remain_r <= '0;
      due_r <= 1'b1;
      pulse_r <= 1'b0;
    end else begin
      pulse_r <= o_remote_frame_pulse;
      if (load) begin
        armed_r <= 1'b1;
      end
      remain_r <= remain_nxt;
      due_r <= remain_nxt == '0;
    end
  end

  // A new schedule one cycle later than the old one would pulse twice in a row, so
  // the second pulse is suppressed. It is within a cycle of the first.
  assign o_remote_frame_pulse = armed_r && due_r && !pulse_r;

`ifndef SYNTHESIS
  logic [TIME_WIDTH-1:0] check_capture_r;
  time_msg_t check_msg_r;

  always_ff @(posedge i_clk) begin
    if (i_time_valid) begin
      check_capture_r <= i_time_capture;
      check_msg_r <= i_time_rx_msg;
    end
  end

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_time_req && !i_time_sent |=> o_time_req)
  else $error("bl_tunnel_time: time request dropped before it was sent");

  a_sent_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_time_sent |-> o_time_req)
  else $error("bl_tunnel_time: TIME flit sent without a request");

  a_capture_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && !i_time_valid && !i_init_valid |-> i_time_capture == check_capture_r
      && i_time_rx_msg == check_msg_r)
  else $error("bl_tunnel_time: TIME message changed while its flit is processed");

  a_due_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_r == (remain_r == '0))
  else $error("bl_tunnel_time: due flag out of step with the countdown");

  a_pulse_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_remote_frame_pulse |=> !o_remote_frame_pulse)
  else $error("bl_tunnel_time: remote frame pulse wider than one cycle");
`endif

endmodule
