package kl_record_pkg;

  // record cache geometry
  localparam int unsigned RECORD_SLOTS = 32;
  localparam int unsigned RECORD_SLOT_W = 5;
  localparam int unsigned RECORD_BEATS = 256;
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned BEAT_DATA_W = 128;
  localparam int unsigned BEAT_WORDS = 4;
  localparam int unsigned BEAT_WORD_W = BEAT_DATA_W / BEAT_WORDS;
  localparam int unsigned BEAT_OFFSET_W = 4;
  localparam int unsigned RECORD_OFFSET_W = BEAT_W + BEAT_OFFSET_W;
  localparam int unsigned CACHE_LINES = RECORD_SLOTS * RECORD_BEATS;

  // beats move to and from host memory in aligned groups of 16
  localparam int unsigned GROUP_BEATS = 16;
  localparam int unsigned POSITION_W = 4;
  localparam int unsigned POSITION_COUNT_W = POSITION_W + 1;
  localparam int unsigned GROUP_W = BEAT_W - POSITION_W;
  localparam int unsigned GROUP_COUNT_W = GROUP_W + 1;
  localparam int unsigned RECORD_GROUPS = RECORD_BEATS / GROUP_BEATS;

  // beat states of one group, kept in a ram behind a cache of lines
  localparam int unsigned STATE_LINE_W = RECORD_SLOT_W + GROUP_W;
  localparam int unsigned STATE_LINES = RECORD_SLOTS * RECORD_GROUPS;
  localparam int unsigned LINE_ENTRIES = 16;
  localparam int unsigned LINE_ENTRY_W = 4;

  typedef struct packed {
    logic [GROUP_BEATS-1:0] dirty;
    logic [GROUP_BEATS-1:0] valid;
  } group_state_t;

  // a write-back burst covers whole groups, up to the record
  localparam int unsigned BURST_LENGTH_W = BEAT_W + 1;

  // top records are one per vrf and family
  localparam int unsigned TOP_RECORDS = 2048;
  localparam int unsigned TOP_RECORD_W = 11;

  // clients
  localparam int unsigned MAX_RECORD_CLIENTS = 16;
  localparam int unsigned RECORD_CLIENT_W = 4;
  localparam int unsigned HOLD_W = 6;

  // host memory port
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned HOST_ID_W = 3;
  localparam int unsigned HOST_IDS = 8;
  localparam int unsigned HOST_ID_COUNT_W = HOST_ID_W + 1;
  localparam int unsigned BEAT_STROBE_W = BEAT_DATA_W / 8;
  localparam int unsigned WRITE_ATTEMPTS = 8;
  localparam int unsigned ATTEMPT_W = 3;

  localparam logic [2:0] AXI_SIZE_BEAT = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;
  localparam logic [3:0] AXI_QOS_NONE = 4'b0000;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // client requests and responses
  typedef enum logic [1:0] {
    RECORD_OPEN  = 2'd0,
    RECORD_READ  = 2'd1,
    RECORD_WRITE = 2'd2,
    RECORD_CLOSE = 2'd3
  } record_op_e;

  typedef enum logic [1:0] {
    RECORD_OK         = 2'd0,
    RECORD_HOST_ERROR = 2'd1,
    RECORD_ECC_ERROR  = 2'd2,
    RECORD_STOPPED    = 2'd3
  } record_status_e;

  // responses on their way down the cache pipeline
  typedef enum logic [1:0] {
    REPLY_DATA = 2'd0,
    REPLY_ZERO = 2'd1,
    REPLY_ACK  = 2'd2,
    REPLY_FAIL = 2'd3
  } reply_kind_e;

  typedef struct packed {
    logic valid;
    logic [RECORD_CLIENT_W-1:0] client;
    reply_kind_e kind;
    record_status_e status;
    logic [RECORD_SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
    logic last;
  } reply_t;

  // write-back beats on their way to the write data channel
  typedef struct packed {
    logic valid;
    logic send;
    logic zero;
    logic [RECORD_SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
  } flush_beat_t;

endpackage
