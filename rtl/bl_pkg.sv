package bl_pkg;

  // build defaults
  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned SEQ_WIDTH = 6;
  localparam int unsigned RX_SLOTS = 128;
  localparam bit TUNNEL_EN = 1'b1;
  localparam bit TIME_EN = 1'b1;
  localparam bit LP_EN = 1'b1;

  // wire-format limits, independent of the build size
  localparam int unsigned MAX_CHANNELS = 16;
  localparam int unsigned WIRE_SEQ_WIDTH = 6;

  // stream ports
  localparam int unsigned AXIS_DATA_WIDTH = 64;
  localparam int unsigned AXIS_KEEP_WIDTH = AXIS_DATA_WIDTH / 8;
  localparam int unsigned AXIS_USER_WIDTH = 4;

  // register ports
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned AXIL_ADDR_WIDTH = 32;
  localparam int unsigned AXIL_DATA_WIDTH = 32;
  localparam int unsigned AXIL_STRB_WIDTH = AXIL_DATA_WIDTH / 8;

  // phy and flit
  localparam int unsigned PHY_WIDTH = 256;
  localparam int unsigned PHY_BYTES = PHY_WIDTH / 8;
  localparam int unsigned FLIT_HDR_BYTES = 4;
  localparam int unsigned FLIT_CRC_BYTES = 4;
  localparam int unsigned FLIT_PAYLOAD_BYTES = 56;
  localparam int unsigned FLIT_PAYLOAD_WIDTH = FLIT_PAYLOAD_BYTES * 8;
  localparam int unsigned BEAT0_PAYLOAD_BYTES = PHY_BYTES - FLIT_HDR_BYTES;
  localparam int unsigned MAX_PIECES_PER_FLIT = 3;

  // segments
  localparam int unsigned SEG_HDR_BYTES = 3;
  localparam int unsigned SEG_MAX_BYTES = 56;
  localparam int unsigned SEG_LEN_WIDTH = 6;
  localparam int unsigned SEG_WORDS_MAX = SEG_MAX_BYTES / 8;
  localparam int unsigned SEG_HDR_LAST_OFFSET = FLIT_PAYLOAD_BYTES - SEG_HDR_BYTES;

  localparam logic [4:0] CH_TUNNEL_REQ = 5'd16;
  localparam logic [4:0] CH_TUNNEL_RSP = 5'd17;
  localparam logic [4:0] CH_PAD = 5'd31;

  // segment buffer
  localparam int unsigned SEGBUF_BANKS = 4;
  localparam int unsigned SEGBUF_BANK_DEPTH = 128;
  localparam int unsigned SEGBUF_REGION_WORDS = 32;
  localparam int unsigned SEGBUF_DESC_DEPTH = 2;
  localparam int unsigned SEGBUF_WINDOW = 4;
  localparam int unsigned INGRESS_SLOTS = 2;
  localparam int unsigned RD_TAG_WIDTH = 8;

  // rx buffer
  localparam int unsigned RXBUF_DATA_BANKS = 7;
  localparam int unsigned EGRESS_LANES = 4;

  // replay buffer, one flit in two rows
  localparam int unsigned REPLAY_ROWS = 64;
  localparam int unsigned REPLAY_ROW_WIDTH = 256;

  // tunnel
  localparam int unsigned TUNNEL_OUTSTANDING = 4;
  localparam int unsigned TUNNEL_FIFO_DEPTH = 4;
  localparam int unsigned TUNNEL_TAG_WIDTH = 8;
  localparam int unsigned TUNNEL_SEG_BYTES = 12;
  localparam int unsigned TUNNEL_SEG_WIDTH = TUNNEL_SEG_BYTES * 8;
  localparam int unsigned TUNNEL_REQ_LEN = 11;
  localparam int unsigned TUNNEL_RSP_LEN = 6;

  // time
  localparam int unsigned TIME_WIDTH = 64;
  localparam int unsigned TIME_SLOT_WAIT = 32;

  // flit kinds
  typedef enum logic [2:0] {
    KIND_DATA = 3'd1,
    KIND_ACK  = 3'd2,
    KIND_TIME = 3'd3,
    KIND_INIT = 3'd4
  } flit_kind_e;

  // flit header, bits 31:0 of beat 0
  typedef struct packed {
    logic [1:0] reserved;
    logic [7:0] credit_count;
    logic [5:0] credit_class;
    logic nak;
    logic [WIRE_SEQ_WIDTH-1:0] ack;
    logic [WIRE_SEQ_WIDTH-1:0] seq;
    logic [2:0] kind;
  } flit_hdr_t;

  // segment header, three bytes, byte 0 in bits 7:0
  typedef struct packed {
    logic [5:0] reserved;
    logic pool;
    logic [AXIS_USER_WIDTH-1:0] tuser;
    logic eop;
    logic sop;
    logic [SEG_LEN_WIDTH-1:0] length;
    logic [4:0] channel;
  } seg_hdr_t;

  // closed segment waiting in the segment buffer
  typedef struct packed {
    logic [AXIS_USER_WIDTH-1:0] tuser;
    logic eop;
    logic sop;
    logic [SEG_LEN_WIDTH-1:0] length;
  } seg_desc_t;

  // credit classes
  localparam int unsigned NUM_CREDIT_CLASSES = 34;
  localparam int unsigned CREDIT_CLASS_WIDTH = 6;
  localparam int unsigned CREDIT_COUNT_WIDTH = 8;
  localparam int unsigned CC_RESERVED_BASE = 0;
  localparam int unsigned CC_POOL_BASE = 16;
  localparam int unsigned CC_TUNNEL_REQ = 32;
  localparam int unsigned CC_TUNNEL_RSP = 33;

  typedef logic [CREDIT_COUNT_WIDTH-1:0] credit_count_t;
  typedef credit_count_t [NUM_CREDIT_CLASSES-1:0] credit_vec_t;

  // receive limits advertised in INIT
  localparam int unsigned RESERVE_WIDTH = 4;
  localparam int unsigned RESERVE_DEFAULT = 4;
  localparam int unsigned POOL_CAP_DEFAULT = 32;

  typedef struct packed {
    logic lp_en;
    logic time_en;
    logic tunnel_en;
    logic [3:0] tunnel_rsp_depth;
    logic [3:0] tunnel_req_depth;
    logic [7:0] pool_cap;
    logic [7:0] pool;
    logic [MAX_CHANNELS-1:0][RESERVE_WIDTH-1:0] reserve;
  } limits_t;

  // INIT payload fields
  typedef struct packed {
    limits_t limits;
    logic [WIRE_SEQ_WIDTH-1:0] expected_seq;
    logic heard;
    logic active;
    logic seen;
    logic fresh;
  } init_msg_t;

  // TIME payload fields
  typedef struct packed {
    logic measure_valid;
    logic [TIME_WIDTH-1:0] measure;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [TIME_WIDTH-1:0] frame_time;
  } time_msg_t;

  // link states
  typedef enum logic [2:0] {
    LINK_DOWN    = 3'd0,
    LINK_TRAIN   = 3'd1,
    LINK_INIT    = 3'd2,
    LINK_ACTIVE  = 3'd3,
    LINK_RETRAIN = 3'd4,
    LINK_LP      = 3'd5
  } link_state_e;

  // rates in bytes per 256 cycles
  localparam int unsigned RATE_WIDTH = 13;
  localparam int unsigned RATE_SUM_WIDTH = 17;
  localparam int unsigned RATE_CAP = 5734;

  // configuration from the register file
  typedef struct packed {
    logic [31:0] asym_correction;
    logic [31:0] pulse_offset;
    logic [31:0] frame_period;
    logic [15:0] tunnel_timeout;
    logic [15:0] lp_entry_delay;
    logic lp_enable;
    logic [15:0] ack_refresh;
    logic [3:0] replay_limit;
    logic [15:0] replay_timeout;
    logic [7:0] hold_cycles;
    logic [7:0] pool_cap;
    logic [7:0] reserve_sum;
    logic [MAX_CHANNELS-1:0][RESERVE_WIDTH-1:0] reserve;
  } cfg_t;

  localparam logic [7:0] HOLD_CYCLES_DEFAULT = 8'd32;
  localparam logic [15:0] REPLAY_TIMEOUT_DEFAULT = 16'd512;
  localparam logic [3:0] REPLAY_LIMIT_DEFAULT = 4'd4;
  localparam logic [15:0] ACK_REFRESH_DEFAULT = 16'd256;
  localparam logic [15:0] LP_ENTRY_DELAY_DEFAULT = 16'd256;
  localparam logic [15:0] TUNNEL_TIMEOUT_DEFAULT = 16'd4096;
  localparam logic [31:0] FRAME_PERIOD_DEFAULT = 32'd4000000;
  localparam int unsigned INIT_PERIOD = 64;

  // one-cycle event pulses collected by the register file
  typedef struct packed {
    logic peer_reset;
    logic retrain;
    logic replay;
    logic seg_drop;
    logic proto_error;
    logic dup_flit;
    logic seq_error;
    logic crc_error;
  } events_t;

  localparam int unsigned NUM_EVENTS = $bits(events_t);

endpackage
