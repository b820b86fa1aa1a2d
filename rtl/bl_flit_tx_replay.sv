module bl_flit_tx_replay #(
  parameter  int unsigned SEQ_WIDTH  = bl_pkg::SEQ_WIDTH,
  localparam int unsigned HALF_WIDTH = bl_pkg::FLIT_PAYLOAD_WIDTH / 2
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  input  logic                  i_data_start,
  input  logic                  i_data_beat1,
  input  logic [           1:0] i_pieces,
  input  logic [HALF_WIDTH-1:0] i_half,
  output logic [ SEQ_WIDTH-1:0] o_seq,
  output logic                  o_window_full,
  output logic                  o_window_empty,

  input logic                              i_peer_ack_valid,
  input logic [bl_pkg::WIRE_SEQ_WIDTH-1:0] i_peer_ack,
  input logic                              i_resume,
  input logic [bl_pkg::WIRE_SEQ_WIDTH-1:0] i_resume_seq
);

  import bl_pkg::*;

  localparam int unsigned ADDR_WIDTH = $clog2(REPLAY_ROWS);
  localparam int unsigned INDEX_WIDTH = SEQ_WIDTH - 1;
  localparam logic [SEQ_WIDTH-1:0] WINDOW = SEQ_WIDTH'(1) << (SEQ_WIDTH - 1);

  // sequence state
  logic [SEQ_WIDTH-1:0] next_seq_r;
  logic [SEQ_WIDTH-1:0] acked_r;
  logic [INDEX_WIDTH-1:0] flit_seq_r;
  logic [SEQ_WIDTH-1:0] outstanding;
  logic [SEQ_WIDTH-1:0] ack_step;
  logic ack_in_window;
  logic resume_clean;

  assign outstanding = next_seq_r - acked_r - 1'b1;
  assign ack_step = i_peer_ack[SEQ_WIDTH-1:0] - acked_r;
  // wire bits above SEQ_WIDTH are zero in a legal ack
  assign ack_in_window = (ack_step != '0) && (ack_step <= outstanding)
      && (i_peer_ack == WIRE_SEQ_WIDTH'(i_peer_ack[SEQ_WIDTH-1:0]));
  assign resume_clean = i_resume_seq == WIRE_SEQ_WIDTH'(next_seq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      next_seq_r <= '0;
      acked_r <= '1;
      flit_seq_r <= '0;
    end else begin
      if (i_data_start) begin
        next_seq_r <= next_seq_r + 1'b1;
        flit_seq_r <= next_seq_r[INDEX_WIDTH-1:0];
      end
      if (i_resume && resume_clean) begin
        acked_r <= next_seq_r - 1'b1;
      end else if (i_peer_ack_valid && ack_in_window) begin
        acked_r <= i_peer_ack[SEQ_WIDTH-1:0];
      end
    end
  end

  assign o_seq = next_seq_r;
  assign o_window_full = outstanding == WINDOW;
  assign o_window_empty = outstanding == '0;

  // two rows per flit, with kind, seq and piece count above the first payload half
  logic ram_en;
  logic [ADDR_WIDTH-1:0] ram_addr;
  logic [REPLAY_ROW_WIDTH-1:0] ram_wr_data;
  logic [REPLAY_ROW_WIDTH-1:0] ram_rd_data;
  logic [INDEX_WIDTH-1:0] row_index;

  assign ram_en = i_data_start || i_data_beat1;
  assign row_index = i_data_start ? next_seq_r[INDEX_WIDTH-1:0] : flit_seq_r;
  assign ram_addr = {(ADDR_WIDTH - 1)'(row_index), i_data_beat1};

  always_comb begin
    ram_wr_data = '0;
    ram_wr_data[HALF_WIDTH-1:0] = i_half;
    if (!i_data_beat1) begin
      ram_wr_data[HALF_WIDTH+:3] = KIND_DATA;
      ram_wr_data[HALF_WIDTH+3+:WIRE_SEQ_WIDTH] = WIRE_SEQ_WIDTH'(next_seq_r);
      ram_wr_data[HALF_WIDTH+3+WIRE_SEQ_WIDTH+:2] = i_pieces;
    end
  end

  bl_ram_1rw #(
    .DEPTH(REPLAY_ROWS),
    .WIDTH(REPLAY_ROW_WIDTH)
  ) u_store (
    .i_clk    (i_clk),
    .i_en     (ram_en),
    .i_wr     (1'b1),
    .i_addr   (ram_addr),
    .i_wr_data(ram_wr_data),
    .o_rd_data(ram_rd_data)
  );

  // read port is unused until replay is built
  /* verilator lint_off UNUSEDSIGNAL */
  logic ram_rd_unused;
  assign ram_rd_unused = ^ram_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding <= WINDOW);
  no_send_on_full_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_start |-> !o_window_full);
  start_and_beat1_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_data_start && i_data_beat1));
`endif

endmodule
