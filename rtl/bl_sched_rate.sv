module bl_sched_rate #(
  parameter  int unsigned NUM_CHANNELS  = bl_pkg::NUM_CHANNELS,
  localparam int unsigned CHANNEL_WIDTH = $clog2(NUM_CHANNELS)
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                                                            i_rate_wr,
  input  logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                         i_rate_wr_channel,
  input  logic [          bl_pkg::RATE_WIDTH-1:0]                         i_rate_wr_value,
  input  logic [                             1:0]                         i_rate_wr_strb,
  output logic                                                            o_rate_wr_done,
  output logic                                                            o_rate_wr_ok,
  output logic [          bl_pkg::RATE_WIDTH-1:0]                         o_rate_old,
  output logic [      bl_pkg::RATE_SUM_WIDTH-1:0]                         o_rate_sum,
  output logic [                NUM_CHANNELS-1:0]                         o_rated,

  output logic                          o_write_wait,
  output logic [     CHANNEL_WIDTH-1:0] o_write_channel,
  input  logic                          i_write_go,
  input  logic [      NUM_CHANNELS-1:0] i_read_onehot,
  output logic [bl_pkg::RATE_WIDTH-1:0] o_read_rate
);

  import bl_pkg::*;

  localparam int unsigned CHECK_WIDTH = RATE_SUM_WIDTH + 1;

  logic wait_r;
  logic done_r;
  logic ok_r;
  logic in_range;
  logic [CHECK_WIDTH-1:0] check_sum;
  logic write_ok;
  logic [RATE_SUM_WIDTH-1:0] sum_r;
  logic [NUM_CHANNELS-1:0][RATE_WIDTH-1:0] rate_r;
  logic [NUM_CHANNELS-1:0] rated_r;
  logic [RATE_WIDTH-1:0] strb_mask;
  logic [RATE_WIDTH-1:0] merged;
  logic [RATE_WIDTH-1:0] write_value;
  logic write_rated;
  logic [RATE_WIDTH-1:0] old_r;
  logic old_clk;

  // a write waits for a free read of the old rate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else if (i_rate_wr) begin
      wait_r <= 1'b1;
    end else if (i_write_go) begin
      wait_r <= 1'b0;
    end
  end

  assign o_write_wait = wait_r;
  assign o_write_channel = CHANNEL_WIDTH'(i_rate_wr_channel);

  always_comb begin
    o_read_rate = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_read_onehot[c]) begin
        o_read_rate = o_read_rate | rate_r[c];
      end
    end
  end

  // Unstrobed bytes keep the old rate. A register read arrives as a write with
  // no strobes, which stores the same value and passes the admission check.
  always_comb begin
    for (int i = 0; i < RATE_WIDTH; i++) begin
      strb_mask[i] = i_rate_wr_strb[i/8];
    end
  end

  assign merged = (i_rate_wr_value & strb_mask) | (o_read_rate & ~strb_mask);

  // admission check against the old sum
  assign in_range = 32'(i_rate_wr_channel) < NUM_CHANNELS;
  assign check_sum = CHECK_WIDTH'(sum_r) - CHECK_WIDTH'(o_read_rate) + CHECK_WIDTH'(merged);
  assign write_ok = in_range && (check_sum <= CHECK_WIDTH'(RATE_CAP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      ok_r   <= 1'b0;
      sum_r  <= '0;
    end else begin
      done_r <= i_write_go;
      if (i_write_go) begin
        ok_r <= write_ok;
      end
      if (i_write_go && write_ok) begin
        sum_r <= RATE_SUM_WIDTH'(check_sum);
      end
    end
  end

  // old rate for the register read
  bl_clock_gate u_old_gate (
    .i_clk    (i_clk),
    .i_en     (i_write_go),
    .i_test_en(1'b0),
    .o_gclk   (old_clk)
  );

  always_ff @(posedge old_clk) begin
    old_r <= o_read_rate;
  end

  // rate registers, one clock gate per channel and the reset on the shared value
  assign write_value = i_rst_n ? merged : '0;
  assign write_rated = i_rst_n && merged != '0;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_rate
    logic gate_clk;
    logic gate_en;
    logic [RATE_WIDTH-1:0] value_r;
    logic rated_bit_r;

    assign gate_en = !i_rst_n || (i_write_go && write_ok && o_write_channel == CHANNEL_WIDTH'(c));

    bl_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     (gate_en),
      .i_test_en(1'b0),
      .o_gclk   (gate_clk)
    );

    always_ff @(posedge gate_clk) begin
      value_r <= write_value;
      rated_bit_r <= write_rated;
    end

    assign rate_r[c]  = value_r;
    assign rated_r[c] = rated_bit_r;
  end

  assign o_rated = rated_r;
  assign o_rate_old = old_r;
  assign o_rate_sum = sum_r;
  assign o_rate_wr_done = done_r;
  assign o_rate_wr_ok = ok_r;

`ifndef SYNTHESIS
  logic [$clog2(MAX_CHANNELS)-1:0] check_channel_r;
  logic [RATE_WIDTH-1:0] check_value_r;
  logic [1:0] check_strb_r;

  always_ff @(posedge i_clk) begin
    if (i_rate_wr) begin
      check_channel_r <= i_rate_wr_channel;
      check_value_r   <= i_rate_wr_value;
      check_strb_r    <= i_rate_wr_strb;
    end
  end

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_wr |-> !wait_r);
  a_go_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_go |-> wait_r);
  a_go_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_go |-> i_read_onehot == (NUM_CHANNELS'(1) << o_write_channel));
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_r |-> i_rate_wr_channel == check_channel_r && i_rate_wr_value == check_value_r
      && i_rate_wr_strb == check_strb_r);
  logic [RATE_SUM_WIDTH-1:0] check_total;

  always_comb begin
    check_total = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check_total = check_total + RATE_SUM_WIDTH'(rate_r[c]);
    end
  end

  a_sum_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_r == check_total);
  a_sum_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_r <= RATE_SUM_WIDTH'(RATE_CAP));
`endif

endmodule
