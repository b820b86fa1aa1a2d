module bl_tunnel_time #(
    parameter int unsigned REMAIN_WIDTH = 34
) (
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

    output logic                          o_remote_frame_pulse,
    output logic [bl_pkg::TIME_WIDTH-1:0] o_time_offset,
    output logic [                  31:0] o_link_delay,
    output logic                          o_time_dropped
);

  import bl_pkg::*;

  localparam int unsigned HALF = TIME_WIDTH / 2;

  // The countdown is loaded five cycles after the local time is sampled in stage 3, so the
  // pulse offset is reduced by five to land the pulse on its target cycle.
  localparam logic [HALF:0] LOAD_DELAY = (HALF + 1)'(5);

  // configuration, registered once
  logic [HALF:0] pulse_offset_r;
  logic [HALF:0] drop_limit_r;
  logic [REMAIN_WIDTH-1:0] period_step_r;

  always_ff @(posedge i_clk) begin
    pulse_offset_r <= {i_pulse_offset[HALF-1], i_pulse_offset} - LOAD_DELAY;
    drop_limit_r   <= {1'b0, i_frame_period} + {2'b0, i_frame_period[HALF-1:1]};
    period_step_r  <= REMAIN_WIDTH'(i_frame_period) - 1'b1;
  end

  // request after every local frame pulse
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

  always_ff @(posedge i_clk) begin
    if (i_frame_pulse) begin
      frame_time_r <= i_time;
    end
  end

  assign o_time_req = req_r;
  assign o_time_msg.measure_valid = measure_valid_r;
  assign o_time_msg.measure = measure_valid_r ? measure_r : '0;
  assign o_time_msg.tx_stamp = '0;
  assign o_time_msg.frame_time = frame_time_r;

  // stage valids
  logic [4:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[3:0], i_time_valid};
    end
  end

  // stage 1: low halves
  logic [HALF:0] in_lo_r;
  logic [HALF:0] out_lo_r;
  logic [HALF:0] frame_lo_r;
  logic [HALF:0] gap_lo_r;
  logic [HALF-1:0] capture_hi_r;
  logic [HALF-1:0] stamp_hi_r;
  logic [HALF-1:0] measure_lo_r;
  logic [HALF-1:0] measure_hi_r;
  logic [HALF-1:0] frame_hi_r;
  logic [HALF-1:0] last_frame_lo_r;
  logic [HALF-1:0] last_frame_hi_r;
  logic [HALF-1:0] gap_from_hi_r;
  logic asym_sign_r;
  logic pulse_sign_r;
  logic out_valid_r;
  logic gap_check_r;
  logic track_r;

  always_ff @(posedge i_clk) begin
    if (i_time_valid) begin
      in_lo_r <= {1'b0, i_time_capture[HALF-1:0]} - {1'b0, i_time_rx_msg.tx_stamp[HALF-1:0]};
      out_lo_r <= {1'b0, i_time_rx_msg.measure[HALF-1:0]} + {1'b0, i_asym_correction};
      frame_lo_r <= {1'b0, i_time_rx_msg.frame_time[HALF-1:0]} + {1'b0, pulse_offset_r[HALF-1:0]};
      gap_lo_r <= {1'b0, i_time_rx_msg.frame_time[HALF-1:0]} - {1'b0, last_frame_lo_r};
      capture_hi_r <= i_time_capture[TIME_WIDTH-1:HALF];
      stamp_hi_r <= i_time_rx_msg.tx_stamp[TIME_WIDTH-1:HALF];
      measure_lo_r <= i_time_rx_msg.measure[HALF-1:0];
      measure_hi_r <= i_time_rx_msg.measure[TIME_WIDTH-1:HALF];
      frame_hi_r <= i_time_rx_msg.frame_time[TIME_WIDTH-1:HALF];
      last_frame_lo_r <= i_time_rx_msg.frame_time[HALF-1:0];
      last_frame_hi_r <= i_time_rx_msg.frame_time[TIME_WIDTH-1:HALF];
      gap_from_hi_r <= last_frame_hi_r;
      asym_sign_r <= i_asym_correction[HALF-1];
      pulse_sign_r <= pulse_offset_r[HALF];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      gap_check_r <= 1'b0;
      track_r <= 1'b0;
    end else begin
      if (i_time_valid) begin
        out_valid_r <= i_time_rx_msg.measure_valid;
        gap_check_r <= track_r && i_link_active;
      end
      if (!i_link_active) begin
        track_r <= 1'b0;
      end else if (i_time_valid) begin
        track_r <= 1'b1;
      end
    end
  end

  // stage 2: own measurement, high halves of the inputs
  logic [HALF-1:0] in_hi;
  logic [HALF-1:0] in_hi_r;
  logic [HALF-1:0] out_hi_r;
  logic [HALF-1:0] frame_hi_sum_r;
  logic [HALF-1:0] gap_hi_r;
  logic [  HALF:0] diff_lo_r;
  logic [  HALF:0] sum_lo_r;

  assign in_hi = capture_hi_r - stamp_hi_r - HALF'(in_lo_r[HALF]);

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      in_hi_r <= in_hi;
      out_hi_r <= measure_hi_r + {HALF{asym_sign_r}} + HALF'(out_lo_r[HALF]);
      frame_hi_sum_r <= frame_hi_r + {HALF{pulse_sign_r}} + HALF'(frame_lo_r[HALF]);
      gap_hi_r <= frame_hi_r - gap_from_hi_r - HALF'(gap_lo_r[HALF]);
      diff_lo_r <= {1'b0, out_lo_r[HALF-1:0]} - {1'b0, in_lo_r[HALF-1:0]};
      sum_lo_r <= {1'b0, measure_lo_r} + {1'b0, in_lo_r[HALF-1:0]};
      measure_r <= {in_hi, in_lo_r[HALF-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measure_valid_r <= 1'b0;
    end else if (stage_r[0]) begin
      measure_valid_r <= 1'b1;
    end
  end

  // stage 3: high half of the difference, low half of the lead
  logic [HALF-1:0] diff_hi_r;
  logic sum_bit_r;
  logic [HALF:0] lead_lo_r;
  logic [HALF-1:0] time_hi_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      diff_hi_r <= out_hi_r - in_hi_r - HALF'(diff_lo_r[HALF]);
      sum_bit_r <= measure_hi_r[0] ^ in_hi_r[0] ^ sum_lo_r[HALF];
      lead_lo_r <= {1'b0, frame_lo_r[HALF-1:0]} - {1'b0, i_time[HALF-1:0]};
      time_hi_r <= i_time[TIME_WIDTH-1:HALF];
    end
  end

  // A jump of the frame time by more than 1.5 periods while the link stayed up means one or
  // more TIME flits were lost on the way. It counts once, however many were lost.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_time_dropped <= 1'b0;
    end else begin
      o_time_dropped <= stage_r[1] && gap_check_r
          && (gap_hi_r != '0 || {1'b0, gap_lo_r[HALF-1:0]} > drop_limit_r);
    end
  end

  // stage 4: offset, link delay and high half of the lead
  logic offset_valid_r;
  logic [HALF-1:0] lead_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_valid_r <= 1'b0;
      o_time_offset  <= '0;
      o_link_delay   <= '0;
    end else if (stage_r[2] && out_valid_r) begin
      offset_valid_r <= 1'b1;
      o_time_offset  <= {diff_hi_r[HALF-1], diff_hi_r, diff_lo_r[HALF-1:1]};
      o_link_delay   <= {sum_bit_r, sum_lo_r[HALF-1:1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      lead_hi_r <= frame_hi_sum_r - time_hi_r - HALF'(lead_lo_r[HALF]);
    end
  end

  // stages 5 and 6: cycles left to the pulse
  logic [HALF:0] part_lo_r;
  logic [HALF-1:0] part_hi_r;
  logic [HALF-1:0] remain_lo_r;
  logic [HALF-1:0] remain_hi_r;
  logic load_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      part_lo_r <= {1'b0, lead_lo_r[HALF-1:0]} - {1'b0, o_time_offset[HALF-1:0]};
      part_hi_r <= lead_hi_r - o_time_offset[TIME_WIDTH-1:HALF];
    end
    if (stage_r[4]) begin
      remain_lo_r <= part_lo_r[HALF-1:0];
      remain_hi_r <= part_hi_r - HALF'(part_lo_r[HALF]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
    end else begin
      load_r <= stage_r[4] && offset_valid_r;
    end
  end

  // a schedule too far away to count down is ignored, and the previous one runs on
  logic [TIME_WIDTH-1:0] remain_full;
  logic remain_fits;

  assign remain_full = {remain_hi_r, remain_lo_r};
  assign remain_fits = remain_full[TIME_WIDTH-1:REMAIN_WIDTH-1] == '0
      || remain_full[TIME_WIDTH-1:REMAIN_WIDTH-1] == '1;

  // countdown, moved on by one period when due or past
  logic armed_r;
  logic [REMAIN_WIDTH-1:0] remain_r;
  logic due_r;
  logic pulse_r;
  logic [REMAIN_WIDTH-1:0] remain_nxt;

  always_comb begin
    if (load_r && remain_fits) begin
      remain_nxt = remain_full[REMAIN_WIDTH-1:0];
    end else if (due_r || remain_r[REMAIN_WIDTH-1]) begin
      remain_nxt = remain_r + period_step_r;
    end else begin
      remain_nxt = remain_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      remain_r <= '0;
      due_r <= 1'b1;
      pulse_r <= 1'b0;
    end else begin
      pulse_r <= o_remote_frame_pulse;
      if (load_r && remain_fits) begin
        armed_r <= 1'b1;
      end
      remain_r <= remain_nxt;
      due_r <= remain_nxt == '0;
    end
  end

  // A new schedule one cycle later than the old one would pulse twice in a row, so the second
  // pulse is suppressed. It is within a cycle of the first.
  assign o_remote_frame_pulse = armed_r && due_r && !pulse_r;

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_time_req && !i_time_sent |=> o_time_req)
  else $error("bl_tunnel_time: time request dropped before it was sent");

  a_sent_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_time_sent |-> o_time_req)
  else $error("bl_tunnel_time: TIME flit sent without a request");

  a_due_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_r == (remain_r == '0))
  else $error("bl_tunnel_time: due flag out of step with the countdown");

  a_pulse_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_remote_frame_pulse |=> !o_remote_frame_pulse)
  else $error("bl_tunnel_time: remote frame pulse wider than one cycle");
`endif

endmodule
