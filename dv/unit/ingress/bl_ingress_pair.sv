module bl_ingress_pair #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                i_s_axis_tvalid,
  output logic [NUM_CHANNELS-1:0]                                o_s_axis_tready,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_DATA_WIDTH-1:0]   i_s_axis_tdata,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_KEEP_WIDTH-1:0]   i_s_axis_tkeep,
  input  logic [NUM_CHANNELS-1:0]                                i_s_axis_tlast,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::AXIS_USER_WIDTH-1:0]   i_s_axis_tuser,
  input  logic [7:0]                                             i_hold_cycles,

  output logic [NUM_CHANNELS-1:0]                                o_desc_valid,
  output bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                   o_desc_head,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_desc_word,
  input  logic [NUM_CHANNELS-1:0]                                i_desc_pop,

  input  logic                                                   i_rd_push,
  input  logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                i_rd_push_channel,
  input  logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]         i_rd_push_word,
  input  logic [bl_pkg::SEG_LEN_WIDTH-1:0]                       i_rd_push_len,
  input  logic                                                   i_rd_push_discard,
  input  logic [bl_pkg::RD_TAG_WIDTH-1:0]                        i_rd_push_tag,
  output logic                                                   o_rd_push_ready,
  output logic                                                   o_rd_idle,
  output logic [bl_pkg::SEGBUF_BANKS-1:0]                        o_rd_valid,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][63:0]                  o_rd_data,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0] o_rd_tag,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][2:0]                   o_rd_word,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][3:0]                   o_rd_bytes,
  output logic                                                   o_busy
);

  import bl_pkg::*;

  logic [NUM_CHANNELS-1:0] wr_req;
  logic [NUM_CHANNELS-1:0] wr_urgent;
  logic [NUM_CHANNELS-1:0] wr_early;
  logic [NUM_CHANNELS-1:0] wr_commit;
  logic [NUM_CHANNELS-1:0][SEGBUF_BANKS-1:0] wr_bank;
  logic [NUM_CHANNELS-1:0][$clog2(SEGBUF_REGION_WORDS)-1:0] wr_word;
  logic [NUM_CHANNELS-1:0] wr_grant;
  logic [NUM_CHANNELS-1:0][INGRESS_SLOTS-1:0][AXIS_DATA_WIDTH-1:0] slot_data;
  logic [NUM_CHANNELS-1:0] desc_push;
  seg_desc_t [NUM_CHANNELS-1:0] desc_in;
  logic [NUM_CHANNELS-1:0] desc_done;
  logic [NUM_CHANNELS-1:0][1:0] desc_free;
  logic [NUM_CHANNELS-1:0][$clog2(SEGBUF_REGION_WORDS):0] region_head;
  logic [NUM_CHANNELS-1:0] s_axis_tready;

  // no transfer while in reset, as at the top level
  assign o_s_axis_tready = s_axis_tready & {NUM_CHANNELS{i_rst_n}};

  bl_ingress #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ingress (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_s_axis_tvalid(i_s_axis_tvalid),
    .o_s_axis_tready(s_axis_tready),
    .i_s_axis_tdata (i_s_axis_tdata),
    .i_s_axis_tkeep (i_s_axis_tkeep),
    .i_s_axis_tlast (i_s_axis_tlast),
    .i_s_axis_tuser (i_s_axis_tuser),
    .i_hold_cycles  (i_hold_cycles),
    .o_wr_req       (wr_req),
    .o_wr_urgent    (wr_urgent),
    .o_wr_early     (wr_early),
    .o_wr_commit    (wr_commit),
    .o_wr_bank      (wr_bank),
    .o_wr_word      (wr_word),
    .i_wr_grant     (wr_grant),
    .o_slot_data    (slot_data),
    .o_desc_push    (desc_push),
    .o_desc         (desc_in),
    .o_desc_done    (desc_done),
    .i_desc_free    (desc_free),
    .i_region_head  (region_head),
    .o_busy         (o_busy)
  );

  bl_segbuf #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_segbuf (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_wr_req         (wr_req),
    .i_wr_urgent      (wr_urgent),
    .i_wr_early       (wr_early),
    .i_wr_commit      (wr_commit),
    .i_wr_bank        (wr_bank),
    .i_wr_word        (wr_word),
    .o_wr_grant       (wr_grant),
    .i_slot_data      (slot_data),
    .i_desc_push      (desc_push),
    .i_desc           (desc_in),
    .i_desc_done      (desc_done),
    .o_desc_free      (desc_free),
    .o_region_head    (region_head),
    .o_desc_valid     (o_desc_valid),
    .o_desc_head      (o_desc_head),
    .o_desc_word      (o_desc_word),
    .i_desc_pop       (i_desc_pop),
    .i_rd_push        (i_rd_push),
    .i_rd_push_channel(i_rd_push_channel),
    .i_rd_push_word   (i_rd_push_word),
    .i_rd_push_len    (i_rd_push_len),
    .i_rd_push_discard(i_rd_push_discard),
    .i_rd_push_tag    (i_rd_push_tag),
    .o_rd_push_ready  (o_rd_push_ready),
    .o_rd_idle        (o_rd_idle),
    .o_rd_valid       (o_rd_valid),
    .o_rd_data        (o_rd_data),
    .o_rd_tag         (o_rd_tag),
    .o_rd_word        (o_rd_word),
    .o_rd_bytes       (o_rd_bytes)
  );

endmodule
