module bl_segbuf #(
  parameter int unsigned NUM_CHANNELS = bl_pkg::NUM_CHANNELS
) (
  input  logic                                                        i_clk,
  input  logic                                                        i_rst_n,

  input  logic [NUM_CHANNELS-1:0]                                     i_wr_req,
  input  logic [NUM_CHANNELS-1:0][bl_pkg::SEGBUF_BANKS-1:0]           i_wr_banks,
  output logic [NUM_CHANNELS-1:0]                                     o_wr_grant,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::INGRESS_LANES)-1:0]  o_wr_lane,

  input  logic [bl_pkg::SEGBUF_BANKS-1:0]                             i_bank_wr_en,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][$clog2(bl_pkg::SEGBUF_BANK_DEPTH)-1:0] i_bank_wr_addr,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][63:0]                       i_bank_wr_data,
  input  logic [bl_pkg::SEGBUF_BANKS-1:0][7:0]                        i_bank_wr_mask,

  input  logic [NUM_CHANNELS-1:0]                                     i_desc_push,
  input  bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                        i_desc,
  output logic [NUM_CHANNELS-1:0][1:0]                                o_desc_free,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS):0] o_region_head,

  output logic [NUM_CHANNELS-1:0]                                     o_desc_valid,
  output bl_pkg::seg_desc_t [NUM_CHANNELS-1:0]                        o_desc_head,
  output logic [NUM_CHANNELS-1:0][$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0] o_desc_word,
  input  logic [NUM_CHANNELS-1:0]                                     i_desc_pop,

  input  logic                                                        i_rd_push,
  input  logic [$clog2(bl_pkg::MAX_CHANNELS)-1:0]                     i_rd_push_channel,
  input  logic [$clog2(bl_pkg::SEGBUF_REGION_WORDS)-1:0]              i_rd_push_word,
  input  logic [bl_pkg::SEG_LEN_WIDTH-1:0]                            i_rd_push_len,
  input  logic                                                        i_rd_push_discard,
  input  logic [bl_pkg::RD_TAG_WIDTH-1:0]                             i_rd_push_tag,
  output logic                                                        o_rd_push_ready,
  output logic                                                        o_rd_idle,
  output logic [bl_pkg::SEGBUF_BANKS-1:0]                             o_rd_valid,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][63:0]                       o_rd_data,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][bl_pkg::RD_TAG_WIDTH-1:0]   o_rd_tag,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][2:0]                        o_rd_word,
  output logic [bl_pkg::SEGBUF_BANKS-1:0][3:0]                        o_rd_bytes
);

  import bl_pkg::*;

endmodule
