module bl_flit_tx_replay #(
  parameter  int unsigned SEQ_WIDTH = bl_pkg::SEQ_WIDTH,
  localparam int unsigned ROW_WIDTH = bl_pkg::REPLAY_ROW_WIDTH
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,
  input logic i_link_ready,

  input  logic                 i_data_start,
  input  logic                 i_data_beat1,
  input  logic [          1:0] i_pieces,
  input  logic [ROW_WIDTH-1:0] i_row,
  output logic [SEQ_WIDTH-1:0] o_seq,
  output logic                 o_window_full,
  output logic                 o_window_empty,

  input  logic                              i_replay_start,
  output logic                              o_replay_pending,
  output logic                              o_replay_ready,
  output logic [bl_pkg::WIRE_SEQ_WIDTH-1:0] o_replay_seq,
  output logic [                       1:0] o_replay_pieces,
  output logic [             ROW_WIDTH-1:0] o_replay_row,

  input  logic                              i_peer_ack_valid,
  input  logic [bl_pkg::WIRE_SEQ_WIDTH-1:0] i_peer_ack,
  input  logic                              i_peer_nak,
  input  logic                              i_resume,
  input  logic [bl_pkg::WIRE_SEQ_WIDTH-1:0] i_resume_seq,
  input  logic [                      15:0] i_replay_timeout,
  input  logic [                       3:0] i_replay_limit,
  output logic                              o_replay,
  output logic                              o_replay_limit
);

  import bl_pkg::*;

  localparam int unsigned ADDR_WIDTH = $clog2(REPLAY_ROWS);
  localparam int unsigned INDEX_WIDTH = SEQ_WIDTH - 1;
  localparam logic [SEQ_WIDTH-1:0] WINDOW = SEQ_WIDTH'(1) << (SEQ_WIDTH - 1);
  localparam int unsigned KIND_BIT = 0;
  localparam int unsigned SEQ_BIT = 3;
  localparam int unsigned PIECES_BIT = 30;

  typedef logic [SEQ_WIDTH-1:0] seq_t;

  // sequence state
  seq_t next_seq_r;
  seq_t base_r;
  seq_t replay_ptr_r;
  logic [INDEX_WIDTH-1:0] flit_seq_r;
  logic [3:0] replay_count_r;
  logic [15:0] timer_r;
  seq_t outstanding;

  assign outstanding = next_seq_r - base_r;

  // acknowledgment, cumulative and taken only inside the window
  seq_t ack_base;
  seq_t ack_step;
  logic ack_ok;
  logic progress;

  assign ack_base = seq_t'(i_peer_ack) + seq_t'(1);
  assign ack_step = ack_base - base_r;
  // wire bits above SEQ_WIDTH are zero in a legal ack
  assign ack_ok = i_peer_ack_valid && (ack_step <= outstanding)
      && (i_peer_ack == WIRE_SEQ_WIDTH'(seq_t'(i_peer_ack)));
  assign progress = ack_ok && (ack_step != '0);

  // resume from the peer's expected number when it lies in the window
  seq_t resume_step;
  logic resume_ok;

  assign resume_step = seq_t'(i_resume_seq) - base_r;
  assign resume_ok = i_resume && (resume_step <= outstanding)
      && (i_resume_seq == WIRE_SEQ_WIDTH'(seq_t'(i_resume_seq)));

  // replay triggers
  seq_t next_seq_nxt;
  seq_t base_nxt;
  seq_t outstanding_nxt;
  seq_t ptr_step;
  logic pending;
  logic timer_run;
  logic timer_expired;
  logic nak_trigger;
  logic timer_trigger;
  logic trigger;
  logic [3:0] count_base;
  logic limit_hit;
  logic replay_go;

  assign pending = replay_ptr_r != next_seq_r;
  assign next_seq_nxt = next_seq_r + seq_t'(i_data_start);
  assign base_nxt = ack_ok ? ack_base : base_r;
  assign outstanding_nxt = next_seq_nxt - base_nxt;

  assign timer_run = i_link_ready && (outstanding != '0) && !pending;
  assign timer_expired = timer_run && (timer_r >= i_replay_timeout);
  assign nak_trigger = ack_ok && i_peer_nak && (outstanding_nxt != '0);
  assign timer_trigger = timer_expired;
  assign trigger = (nak_trigger || timer_trigger) && !i_resume;
  assign count_base = progress ? '0 : replay_count_r;
  assign limit_hit = trigger && (count_base >= i_replay_limit);
  assign replay_go = trigger && !limit_hit;

  // replay pointer, moved with the base when an ack passes it
  seq_t ptr_adv;
  seq_t ptr_nxt;

  always_comb begin
    ptr_adv  = replay_ptr_r + seq_t'(i_replay_start || i_data_start);
    ptr_step = ptr_adv - base_nxt;
    ptr_nxt  = ptr_adv;
    if (replay_go || (ptr_step > outstanding_nxt)) begin
      ptr_nxt = base_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      next_seq_r <= '0;
      base_r <= '0;
      replay_ptr_r <= '0;
      flit_seq_r <= '0;
      replay_count_r <= '0;
      timer_r <= '0;
    end else begin
      if (i_data_start) begin
        flit_seq_r <= next_seq_r[INDEX_WIDTH-1:0];
      end
      next_seq_r <= next_seq_nxt;

      if (resume_ok) begin
        base_r <= seq_t'(i_resume_seq);
        replay_ptr_r <= seq_t'(i_resume_seq) + seq_t'(i_data_start);
      end else begin
        base_r <= base_nxt;
        replay_ptr_r <= ptr_nxt;
      end

      if (resume_ok || limit_hit) begin
        replay_count_r <= '0;
      end else if (replay_go) begin
        replay_count_r <= count_base + 1'b1;
      end else begin
        replay_count_r <= count_base;
      end

      if (progress || trigger || resume_ok || !timer_run) begin
        timer_r <= '0;
      end else if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_replay <= 1'b0;
      o_replay_limit <= 1'b0;
    end else begin
      o_replay <= replay_go && !i_flush;
      o_replay_limit <= limit_hit && !i_flush;
    end
  end

  assign o_seq = next_seq_r;
  assign o_window_full = outstanding == WINDOW;
  assign o_window_empty = outstanding == '0;
  assign o_replay_pending = pending;

  // replay store port schedule: new flits write their two rows, a replayed flit reads
  // its odd row in its start cycle, and its even row is read ahead in a free cycle
  logic prefetch;
  logic prefetch_valid_r;
  seq_t prefetch_seq_r;
  logic ram_en;
  logic ram_wr;
  logic [ADDR_WIDTH-1:0] ram_addr;
  logic [REPLAY_ROW_WIDTH-1:0] ram_wr_data;
  logic [REPLAY_ROW_WIDTH-1:0] ram_rd_data;
  logic [INDEX_WIDTH-1:0] row_index;

  assign prefetch = pending && i_link_ready && !i_data_start && !i_data_beat1 && !i_replay_start;
  assign ram_wr   = i_data_start || i_data_beat1;
  assign ram_en   = ram_wr || i_replay_start || prefetch;

  always_comb begin
    if (i_data_start) begin
      row_index = next_seq_r[INDEX_WIDTH-1:0];
    end else if (i_data_beat1) begin
      row_index = flit_seq_r;
    end else begin
      row_index = replay_ptr_r[INDEX_WIDTH-1:0];
    end
  end

  assign ram_addr = {(ADDR_WIDTH - 1)'(row_index), i_data_beat1 || i_replay_start};

  // rows hold the beats as sent, and the even row keeps kind, seq and the
  // piece count in header bits that every transmission writes afresh
  always_comb begin
    ram_wr_data = i_row;
    if (!i_data_beat1) begin
      ram_wr_data[KIND_BIT+:3] = KIND_DATA;
      ram_wr_data[SEQ_BIT+:WIRE_SEQ_WIDTH] = WIRE_SEQ_WIDTH'(next_seq_r);
      ram_wr_data[PIECES_BIT+:2] = i_pieces;
    end
  end

  bl_ram_1rw #(
    .DEPTH(REPLAY_ROWS),
    .WIDTH(REPLAY_ROW_WIDTH)
  ) u_store (
    .i_clk    (i_clk),
    .i_en     (ram_en),
    .i_wr     (ram_wr),
    .i_addr   (ram_addr),
    .i_wr_data(ram_wr_data),
    .o_rd_data(ram_rd_data)
  );

  // read data is used only in the cycle after its read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prefetch_valid_r <= 1'b0;
    end else begin
      prefetch_valid_r <= prefetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prefetch) begin
      prefetch_seq_r <= replay_ptr_r;
    end
  end

  assign o_replay_ready = prefetch_valid_r && pending && (prefetch_seq_r == replay_ptr_r);
  assign o_replay_seq = ram_rd_data[SEQ_BIT+:WIRE_SEQ_WIDTH];
  assign o_replay_pieces = ram_rd_data[PIECES_BIT+:2];
  assign o_replay_row = ram_rd_data;

`ifndef SYNTHESIS
  seq_t ptr_offset;
  assign ptr_offset = replay_ptr_r - base_r;

  window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding <= WINDOW);
  no_send_on_full_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_start |-> !o_window_full);
  start_and_beat1_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_data_start && i_data_beat1));
  replay_ptr_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_offset <= outstanding);
  new_data_only_without_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_start |-> !pending);
  replay_start_needs_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_start |-> o_replay_ready);
  replay_reads_own_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_ready |-> o_replay_seq == WIRE_SEQ_WIDTH'(replay_ptr_r));
  replay_pieces_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_replay_ready |-> o_replay_pieces != '0);
`endif

endmodule
