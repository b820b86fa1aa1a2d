module bl_tb_standin (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [15:0]          i_s_axis_tvalid,
  output logic [15:0]          o_s_axis_tready,
  input  logic [15:0][63:0]    i_s_axis_tdata,
  input  logic [15:0][7:0]     i_s_axis_tkeep,
  input  logic [15:0]          i_s_axis_tlast,
  input  logic [15:0][3:0]     i_s_axis_tuser,
  output logic [15:0]          o_m_axis_tvalid,
  input  logic [15:0]          i_m_axis_tready,
  output logic [15:0][63:0]    o_m_axis_tdata,
  output logic [15:0][7:0]     o_m_axis_tkeep,
  output logic [15:0]          o_m_axis_tlast,
  output logic [15:0][3:0]     o_m_axis_tuser,
  input  logic                 i_apb_psel,
  input  logic                 i_apb_penable,
  input  logic                 i_apb_pwrite,
  input  logic [11:0]          i_apb_paddr,
  input  logic [31:0]          i_apb_pwdata,
  output logic                 o_apb_pready,
  output logic [31:0]          o_apb_prdata,
  output logic                 o_apb_pslverr,
  output logic                 o_phy_tx_valid,
  output logic [255:0]         o_phy_tx_data,
  input  logic                 i_phy_rx_valid,
  input  logic [255:0]         i_phy_rx_data,
  output logic                 o_phy_train_req,
  input  logic                 i_phy_train_done,
  output logic [2:0]           o_link_state,
  output logic                 o_irq
);

  import bl_tb_pkg::*;

  /*verilator no_inline_module*/

  localparam int HOLD = 32;

  typedef struct {
    int channel;
    int length;
    bit sop;
    bit eop;
    logic [3:0] user;
    byte unsigned data[56];
  } segment_t;

  // ingress
  byte unsigned open_data[16][$];
  longint open_start[16];
  bit in_packet[16];
  bit first_segment[16];
  logic [3:0] packet_user[16];
  segment_t closed[16][$];
  bit discard_rest[16];
  logic [15:0] tready_r;

  // transmit
  int round_robin;
  segment_t carry_segment;
  int carry_done;
  int carry_left;
  int debt;
  int idle;
  logic [5:0] seq;
  bit beat1_pending;
  logic [255:0] beat1;
  logic tx_valid_r;
  logic [255:0] tx_data_r;
  int credit_class_next;
  bit tx_started[16];
  longint last_init;
  longint last_ack;
  bit active;
  bit seen;
  bit answer_init;
  int freed[NUM_CLASSES];
  bit freed_news;

  // receive
  bit rx_have_beat0;
  logic [255:0] rx_beat0;
  segment_t rx_segment;
  int rx_filled;
  int rx_left;
  axis_beat_t egress[16][$];
  bit egress_end[16][$];
  bit egress_open[16];
  logic [3:0] egress_user[16];
  bit rx_in_packet[16];
  logic [15:0] m_tvalid_r;

  assign o_s_axis_tready = tready_r & {16{i_rst_n}};
  assign o_m_axis_tvalid = m_tvalid_r & {16{i_rst_n}};
  assign o_phy_tx_valid = tx_valid_r & i_rst_n;
  assign o_phy_tx_data = tx_data_r;
  assign o_phy_train_req = i_rst_n;
  // register file
  logic [31:0] registers[1024];
  logic [31:0] irq_status;
  logic [15:0] peer_resets;
  logic [31:0] read_value;
  bit read_error;
  bit write_error;

  function automatic logic [31:0] write_mask(logic [11:0] address);
    case (address)
      12'h014: return 32'h1FF;
      12'h020: return 32'hFF;
      12'h024, 12'h02C, 12'h038: return 32'hFFFF;
      12'h028: return 32'hF;
      12'h030: return 32'hFF;
      12'h034: return 32'hFFFF_0001;
      12'h040, 12'h044, 12'h048: return 32'hFFFF_FFFF;
      default: begin
        if (address >= 12'h080 && address < 12'h0C0) return 32'h1FFF;
        if (address >= 12'h0C0 && address < 12'h100) return 32'hF;
        return 32'h0;
      end
    endcase
  endfunction

  function automatic int rate_sum();
    int sum = 0;
    for (int c = 0; c < 16; c++) sum += int'(registers[32 + c]);
    return sum;
  endfunction

  always_comb begin
    logic [11:0] address;
    address = i_apb_paddr;
    read_error = 1'b0;
    read_value = '0;
    case (address)
      12'h000: read_value = 32'h424C_4432;
      12'h004: read_value = 32'h0000_6710;
      12'h008: read_value = '0;
      12'h00C: read_value = {25'd0, 3'b111, 1'b0, o_link_state};
      12'h010: read_value = irq_status;
      12'h018: read_value = 32'(rate_sum());
      12'h11C: read_value = {16'd0, peer_resets};
      default: begin
        if (write_mask(address) != 0) read_value = registers[address[11:2]];
        else if (address >= 12'h100 && address <= 12'h128) read_value = '0;
        else if (address >= 12'h140 && address <= 12'h148) read_value = '0;
        else read_error = 1'b1;
      end
    endcase
  end

  assign o_apb_pready = i_rst_n & i_apb_psel & i_apb_penable;
  assign o_apb_prdata = o_apb_pready && !i_apb_pwrite ? read_value : 32'h0;
  assign o_apb_pslverr = o_apb_pready & (i_apb_pwrite ? write_error : read_error);
  assign o_irq = |(irq_status & registers[5]);

  always_comb begin
    logic [11:0] address;
    logic [31:0] value;
    address = i_apb_paddr;
    value = i_apb_pwdata & write_mask(address);
    write_error = 1'b0;
    if (address == 12'h020 && value == 0) write_error = 1'b1;
    else if (address >= 12'h080 && address < 12'h0C0)
      write_error = rate_sum() - int'(registers[address[11:2]]) + int'(value) > 5734;
    else if (address >= 12'h0C0 && address < 12'h100) write_error = value == 0 || value > 8;
    else if (write_mask(address) == 0 && address != 12'h010 && address != 12'h008 &&
             !(address >= 12'h100 && address <= 12'h128))
      write_error = 1'b1;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (registers[i]) registers[i] <= '0;
      registers[12'h020 >> 2] <= 32'd32;
      registers[12'h024 >> 2] <= 32'd512;
      registers[12'h028 >> 2] <= 32'd4;
      registers[12'h02C >> 2] <= 32'd256;
      registers[12'h030 >> 2] <= 32'd32;
      registers[12'h034 >> 2] <= 32'h0100_0000;
      registers[12'h038 >> 2] <= 32'd4096;
      registers[12'h040 >> 2] <= 32'd4000000;
      for (int c = 0; c < 16; c++) registers[48 + c] <= 32'd4;
      irq_status <= '0;
    end else if (o_apb_pready && i_apb_pwrite) begin
      if (i_apb_paddr == 12'h010) irq_status <= irq_status & ~i_apb_pwdata;
      else if (i_apb_paddr >= 12'h080 && i_apb_paddr < 12'h0C0 && write_error) irq_status[8] <= 1'b1;
      else if (!write_error && write_mask(i_apb_paddr) != 0)
        registers[i_apb_paddr[11:2]] <= i_apb_pwdata & write_mask(i_apb_paddr);
    end
  end
  assign o_link_state = !i_rst_n ? 3'd0 : !i_phy_train_done ? 3'd1 : !active ? 3'd2 : 3'd3;

  function automatic void close_segment(int c, bit eop);
    segment_t segment;
    segment.channel = c;
    segment.length = open_data[c].size();
    segment.sop = first_segment[c];
    segment.eop = eop;
    segment.user = packet_user[c];
    foreach (open_data[c][i]) segment.data[i] = open_data[c][i];
    closed[c].push_back(segment);
    open_data[c].delete();
    first_segment[c] = 1'b0;
  endfunction

  function automatic void send_flit(logic [2:0] kind, logic [447:0] payload);
    logic [31:0] header = '0;
    logic [479:0] covered;
    header[2:0] = kind;
    header[8:3] = kind == 3'd1 ? seq : 6'd0;
    header[21:16] = 6'(credit_class_next);
    header[29:22] = 8'(freed[credit_class_next]);
    credit_class_next = (credit_class_next + 1) % NUM_CLASSES;
    covered = {payload, header};
    tx_valid_r <= 1'b1;
    tx_data_r <= covered[255:0];
    beat1 = {crc32(covered, 60), covered[479:256]};
    beat1_pending = 1'b1;
  endfunction

  function automatic bit build_data(output logic [447:0] payload);
    int offset = 0;
    int pieces = 0;
    int limit;
    payload = '0;
    debt -= 2 * (idle / 2);
    if (debt < 0) debt = 0;
    limit = 3 - debt;

    if (carry_left > 0) begin
      int count = carry_left > 56 ? 56 : carry_left;
      for (int i = 0; i < count; i++) payload[8*i+:8] = carry_segment.data[carry_done + i];
      carry_done += count;
      carry_left -= count;
      offset = count;
      pieces++;
    end

    while (offset <= 53 && pieces < limit) begin
      segment_t segment;
      int found = -1;
      int room;
      int count;
      for (int k = 0; k < 16; k++) begin
        if (closed[(round_robin + k) % 16].size() > 0) begin
          found = (round_robin + k) % 16;
          break;
        end
      end
      if (found < 0) break;
      round_robin = (found + 1) % 16;
      segment = closed[found].pop_front();
      if (segment.sop) tx_started[found] = 1'b1;
      if (segment.eop) tx_started[found] = 1'b0;
      payload[8*offset+:24] = {6'd0, 1'b0, segment.user, segment.eop, segment.sop, 6'(segment.length),
                               5'(segment.channel)};
      offset += 3;
      room = 56 - offset;
      count = segment.length > room ? room : segment.length;
      for (int i = 0; i < count; i++) payload[8*(offset+i)+:8] = segment.data[i];
      offset += count;
      if (segment.length > count) begin
        carry_segment = segment;
        carry_done = count;
        carry_left = segment.length - count;
      end
      pieces++;
    end

    if (pieces == 0) return 1'b0;
    if (offset <= 53) payload[8*offset+:5] = 5'd31;
    debt += pieces - 2;
    if (debt < 0) debt = 0;
    idle = 0;
    return 1'b1;
  endfunction

  function automatic void egress_segment(segment_t segment);
    int c = segment.channel;
    axis_beat_t beat;
    int done = 0;
    if (!segment.sop && !rx_in_packet[c]) begin
      freed[c]++;
      return;
    end
    rx_in_packet[c] = !segment.eop;
    beat.user = segment.user;
    if (segment.length == 0) begin
      beat.data = '0;
      beat.keep = 8'h00;
      beat.last = segment.eop;
      egress[c].push_back(beat);
      egress_end[c].push_back(1'b1);
      return;
    end
    while (done < segment.length) begin
      int count = segment.length - done > 8 ? 8 : segment.length - done;
      beat.data = '0;
      for (int i = 0; i < count; i++) beat.data[8*i+:8] = segment.data[done + i];
      beat.keep = 8'((1 << count) - 1);
      done += count;
      beat.last = segment.eop && done == segment.length;
      egress[c].push_back(beat);
      egress_end[c].push_back(done == segment.length);
    end
  endfunction

  function automatic void receive_data(logic [447:0] payload);
    int offset = 0;
    if (rx_left > 0) begin
      int count = rx_left > 56 ? 56 : rx_left;
      for (int i = 0; i < count; i++) rx_segment.data[rx_filled + i] = payload[8*i+:8];
      rx_filled += count;
      rx_left -= count;
      offset = count;
      if (rx_left == 0) egress_segment(rx_segment);
    end
    while (offset <= 53) begin
      logic [23:0] header = payload[8*offset+:24];
      int room;
      int count;
      if (header[4:0] == 5'd31) break;
      rx_segment.channel = int'(header[4:0]);
      rx_segment.length = int'(header[10:5]);
      rx_segment.sop = header[11];
      rx_segment.eop = header[12];
      rx_segment.user = header[16:13];
      offset += 3;
      room = 56 - offset;
      count = rx_segment.length > room ? room : rx_segment.length;
      for (int i = 0; i < count; i++) rx_segment.data[i] = payload[8*(offset+i)+:8];
      offset += count;
      rx_filled = count;
      rx_left = rx_segment.length - count;
      if (rx_left == 0) egress_segment(rx_segment);
    end
  endfunction

  function automatic void peer_reset();
    for (int c = 0; c < 16; c++) begin
      if (tx_started[c]) begin
        while (closed[c].size() > 0) begin
          segment_t segment = closed[c].pop_front();
          if (segment.eop) begin
            tx_started[c] = 1'b0;
            break;
          end
        end
        if (tx_started[c]) begin
          open_data[c].delete();
          discard_rest[c] = in_packet[c];
          tx_started[c] = 1'b0;
        end
      end

      if (m_tvalid_r[c]) begin
        while (egress[c].size() > 1) begin
          void'(egress[c].pop_back());
          void'(egress_end[c].pop_back());
        end
      end else begin
        egress[c].delete();
        egress_end[c].delete();
      end
      if (egress[c].size() > 0 ? !egress[c][0].last : egress_open[c]) begin
        axis_beat_t beat;
        beat.data = '0;
        beat.keep = 8'h00;
        beat.last = 1'b1;
        beat.user = egress[c].size() > 0 ? egress[c][0].user : egress_user[c];
        egress[c].push_back(beat);
        egress_end[c].push_back(1'b0);
      end
      rx_in_packet[c] = 1'b0;
    end
    carry_left = 0;
    rx_left = 0;
    active = 1'b0;
    foreach (freed[k]) freed[k] = 0;
    peer_resets++;
    irq_status[6] <= 1'b1;
  endfunction

  function automatic void receive_flit(logic [255:0] first, logic [255:0] second);
    logic [479:0] covered = {second[223:0], first};
    logic [447:0] payload = covered[479:32];
    if (crc32(covered, 60) != second[255:224]) return;
    case (first[2:0])
      3'd1: if (active || seen) receive_data(payload);
      3'd4: begin
        if (payload[0] && !payload[1] && active) peer_reset();
        if (!seen) seen = 1'b1;
        if (payload[1] && i_phy_train_done) begin
          if (active) answer_init = 1'b1;
          active = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < 16; c++) begin
        open_data[c].delete();
        closed[c].delete();
        egress[c].delete();
        egress_end[c].delete();
        in_packet[c] = 1'b0;
        discard_rest[c] = 1'b0;
        tx_started[c] = 1'b0;
        egress_open[c] = 1'b0;
        rx_in_packet[c] = 1'b0;
      end
      tready_r <= '0;
      m_tvalid_r <= '0;
      tx_valid_r <= 1'b0;
      beat1_pending = 1'b0;
      carry_left = 0;
      rx_left = 0;
      rx_have_beat0 = 1'b0;
      debt = 0;
      idle = 0;
      seq = '0;
      active = 1'b0;
      seen = 1'b0;
      answer_init = 1'b0;
      last_init = 0;
      last_ack = 0;
      freed_news = 1'b0;
      foreach (freed[k]) freed[k] = 0;
      peer_resets = 0;
    end else begin
      // ingress
      for (int c = 0; c < 16; c++) begin
        if (i_s_axis_tvalid[c] && o_s_axis_tready[c]) begin
          if (discard_rest[c]) begin
            if (i_s_axis_tlast[c]) begin
              discard_rest[c] = 1'b0;
              in_packet[c] = 1'b0;
            end
          end else begin
            if (!in_packet[c]) begin
              in_packet[c] = 1'b1;
              first_segment[c] = 1'b1;
              packet_user[c] = i_s_axis_tuser[c];
            end
            for (int k = 0; k < 8; k++) begin
              if (i_s_axis_tkeep[c][k]) begin
                if (open_data[c].size() == 0) open_start[c] = cycle;
                open_data[c].push_back(i_s_axis_tdata[c][8*k+:8]);
                if (open_data[c].size() == 56 && !(i_s_axis_tlast[c] && i_s_axis_tkeep[c] >> (k + 1) == 0))
                  close_segment(c, 1'b0);
              end
            end
            if (i_s_axis_tlast[c]) begin
              close_segment(c, 1'b1);
              in_packet[c] = 1'b0;
            end
          end
        end
        if (open_data[c].size() > 0 && cycle - open_start[c] >= HOLD) close_segment(c, 1'b0);
        tready_r[c] <= closed[c].size() < 4;
      end

      // egress
      for (int c = 0; c < 16; c++) begin
        if (o_m_axis_tvalid[c] && i_m_axis_tready[c]) begin
          egress_open[c] = !egress[c][0].last;
          egress_user[c] = egress[c][0].user;
          void'(egress[c].pop_front());
          if (egress_end[c].pop_front()) begin
            freed[c]++;
            freed_news = 1'b1;
          end
        end
        m_tvalid_r[c] <= egress[c].size() > 0;
        if (egress[c].size() > 0) begin
          o_m_axis_tdata[c] <= egress[c][0].data;
          o_m_axis_tkeep[c] <= egress[c][0].keep;
          o_m_axis_tlast[c] <= egress[c][0].last;
          o_m_axis_tuser[c] <= egress[c][0].user;
        end
      end

      // receive
      if (!i_phy_train_done) rx_have_beat0 = 1'b0;
      else if (rx_have_beat0) begin
        rx_have_beat0 = 1'b0;
        if (i_phy_rx_valid) receive_flit(rx_beat0, i_phy_rx_data);
      end else if (i_phy_rx_valid) begin
        rx_beat0 = i_phy_rx_data;
        rx_have_beat0 = 1'b1;
      end

      // transmit
      tx_valid_r <= 1'b0;
      if (beat1_pending) begin
        tx_valid_r <= 1'b1;
        tx_data_r <= beat1;
        beat1_pending = 1'b0;
      end else if (i_phy_train_done) begin
        logic [447:0] payload;
        payload = '0;
        if (!active || answer_init) begin
          if (answer_init || cycle - last_init >= 64) begin
            payload[0] = !active;
            payload[1] = seen;
            for (int k = 0; k < NUM_CLASSES; k++) payload[8*(13+k)+:8] = 8'(freed[k]);
            send_flit(3'd4, payload);
            last_init = cycle;
            answer_init = 1'b0;
          end else idle++;
        end else if (build_data(payload)) begin
          send_flit(3'd1, payload);
          seq++;
        end else if ((freed_news && cycle - last_ack >= 32) || cycle - last_ack >= 256) begin
          for (int k = 0; k < NUM_CLASSES; k++) payload[8*k+:8] = 8'(freed[k]);
          send_flit(3'd2, payload);
          last_ack = cycle;
          freed_news = 1'b0;
          idle += 2;
        end else idle++;
      end
    end
  end

endmodule
