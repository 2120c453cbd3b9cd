package kl_pkg;

  // block geometry
  localparam int unsigned VRF_W = 10;
  localparam int unsigned NUM_VRF = 1 << VRF_W;
  localparam int unsigned NUM_DESCRIPTORS = 2 * NUM_VRF;
  localparam int unsigned ADDR_W = 128;
  localparam int unsigned HASH_W = 16;
  localparam int unsigned NEXT_HOP_W = 16;
  localparam int unsigned NUM_NEXT_HOPS = 1 << NEXT_HOP_W;
  localparam int unsigned ECMP_GROUP_W = 12;
  localparam int unsigned NUM_ECMP_GROUPS = 1 << ECMP_GROUP_W;
  localparam int unsigned ECMP_MEMBERS = 64;
  localparam int unsigned ECMP_BOUNDARIES = ECMP_MEMBERS - 1;
  localparam int unsigned LENGTH_W = 8;
  localparam int unsigned NUM_WALK_STAGES = 8;
  localparam int unsigned NUM_DIRECT_ROOTS = 4;
  localparam int unsigned DIRECT_ENTRIES = 1 << 16;
  localparam int unsigned ROOT_BITS = 16;
  localparam int unsigned STRIDE_BITS = 8;
  localparam int unsigned ENTRIES_PER_LINE = 16;

  // slots, latency and in-flight tracking
  localparam int unsigned SLOT_W = 4;
  localparam logic [SLOT_W-1:0] ADMISSION_BUBBLE = 4'd15;
  localparam int unsigned LOOKUP_LATENCY = 44;
  localparam int unsigned CB_DEPTH = 96;
  localparam int unsigned CB_INDEX_W = 7;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned NUM_EPOCHS = 1 << EPOCH_W;

  // an IPv6 lookup re-enters whole frames after its admission, so its slot is never the write slot
  localparam int unsigned RECIRCULATION_DELAY = 48;
  localparam int unsigned RECIRCULATED_LATENCY = RECIRCULATION_DELAY + LOOKUP_LATENCY;

  // edge after admission at which each memory samples a lookup's read address
  localparam int unsigned OFFSET_DESCRIPTOR = 1;
  localparam int unsigned OFFSET_ROOT_FENCE = 3;
  localparam int unsigned OFFSET_DIRECT = 3;
  localparam int unsigned OFFSET_ROOT_RUN = 5;
  localparam int unsigned OFFSET_ECMP = 39;
  localparam int unsigned OFFSET_NEXT_HOP = 41;
  localparam int unsigned OFFSET_RESPONSE = 43;

  // stage is 1 to 8
  function automatic int unsigned offset_walk_fence(int unsigned stage);
    return 3 + 4 * stage;
  endfunction

  function automatic int unsigned offset_walk_run(int unsigned stage);
    return 5 + 4 * stage;
  endfunction

  // slot counter value in the cycle that presents a memory's write-slot access
  function automatic logic [SLOT_W-1:0] write_slot(int unsigned offset);
    return SLOT_W'((32'(ADMISSION_BUBBLE) + offset) % 16);
  endfunction

  // secded check width, overall parity included
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // results and leaves
  typedef enum logic [1:0] {
    ACTION_FORWARD = 2'd0,
    ACTION_DROP    = 2'd1,
    ACTION_PUNT    = 2'd2,
    ACTION_RSVD    = 2'd3
  } action_e;

  typedef struct packed {
    logic ecmp;
    logic [NEXT_HOP_W-1:0] index;
  } result_t;

  localparam int unsigned RESULT_W = $bits(result_t);

  typedef struct packed {
    result_t result;
    logic [3:0] rel_length;
  } walk_leaf_t;

  // node pointers
  typedef enum logic [1:0] {
    FORMAT_QUARTER = 2'd0,
    FORMAT_HALF    = 2'd1,
    FORMAT_LINE    = 2'd2,
    FORMAT_FENCE   = 2'd3
  } node_format_e;

  localparam int unsigned LINE_W = 17;

  typedef struct packed {
    node_format_e format;
    logic [LINE_W-1:0] line;
    logic [1:0] quarter;
  } node_ptr_t;

  localparam int unsigned NODE_PTR_W = $bits(node_ptr_t);

  // walk stage entries
  typedef enum logic [2:0] {
    ENTRY_EMPTY    = 3'd0,
    ENTRY_NO_MATCH = 3'd1,
    ENTRY_LEAF     = 3'd2,
    ENTRY_CHILD    = 3'd3,
    ENTRY_ATTACHED = 3'd4,
    ENTRY_HEADER   = 3'd5,
    ENTRY_CHILD_LEAF = 3'd6
  } entry_kind_e;

  localparam int unsigned PAYLOAD_W = 21;

  typedef struct packed {
    logic [STRIDE_BITS-1:0] boundary;
    entry_kind_e kind;
    logic [PAYLOAD_W-1:0] payload;
  } walk_entry_t;

  localparam int unsigned WALK_ENTRY_W = $bits(walk_entry_t);
  localparam int unsigned RUN_LINE_W = ENTRIES_PER_LINE * WALK_ENTRY_W;
  localparam int unsigned RUN_QUARTER_W = RUN_LINE_W / 4;

  typedef struct packed {
    logic valid;
    logic [STRIDE_BITS-1:0] boundary;
    logic [LINE_W-1:0] line;
  } walk_fence_entry_t;

  typedef struct packed {
    logic valid;
    walk_leaf_t leaf;
  } walk_header_t;

  // leaf lines beside the leaf-backed run lines, leaf i for entry i
  localparam int unsigned WALK_LEAF_W = $bits(walk_leaf_t);
  localparam int unsigned LEAF_WORD_LEAVES = 4;
  localparam int unsigned LEAF_WORD_W = LEAF_WORD_LEAVES * WALK_LEAF_W;
  localparam int unsigned LEAF_LINE_W = ENTRIES_PER_LINE * WALK_LEAF_W;

  typedef walk_leaf_t [ENTRIES_PER_LINE-1:0] walk_leaf_line_t;

  localparam int unsigned FENCE_LINE_W = 512;
  localparam int unsigned FENCE_QUARTER_W = FENCE_LINE_W / 4;

  localparam int unsigned WALK_FENCE_ENTRY_W = $bits(walk_fence_entry_t);
  localparam int unsigned WALK_HEADER_W = $bits(walk_header_t);
  localparam int unsigned WALK_FENCE_SPARE_W = FENCE_LINE_W
      - ENTRIES_PER_LINE * WALK_FENCE_ENTRY_W - WALK_HEADER_W;

  typedef struct packed {
    logic [WALK_FENCE_SPARE_W-1:0] reserved;
    walk_header_t header;
    walk_fence_entry_t [ENTRIES_PER_LINE-1:0] entry;
  } walk_fence_line_t;

  // root entries, compact roots and overlays
  typedef enum logic [1:0] {
    ROOT_EMPTY    = 2'd0,
    ROOT_PASS     = 2'd1,
    ROOT_OVERRIDE = 2'd2,
    ROOT_RSVD     = 2'd3
  } root_kind_e;

  typedef enum logic [1:0] {
    CHILD_PASS    = 2'd0,
    CHILD_REPLACE = 2'd1,
    CHILD_CLEAR   = 2'd2,
    CHILD_RSVD    = 2'd3
  } child_mode_e;

  localparam int unsigned ROOT_LENGTH_W = 5;

  typedef struct packed {
    logic [10:0] reserved;
    logic [ROOT_BITS-1:0] boundary;
    root_kind_e kind;
    logic [ROOT_LENGTH_W-1:0] scope_length;
    logic leaf_valid;
    result_t leaf_result;
    logic [ROOT_LENGTH_W-1:0] leaf_length;
    child_mode_e child_mode;
    node_ptr_t child;
  } root_entry_t;

  localparam int unsigned ROOT_ENTRY_W = $bits(root_entry_t);
  localparam int unsigned ROOT_RUN_LINE_W = ENTRIES_PER_LINE * ROOT_ENTRY_W;
  localparam int unsigned ROOT_RUN_QUARTER_W = ROOT_RUN_LINE_W / 4;
  localparam int unsigned ROOT_LINE_W = 16;

  // a root fence line covers up to 32 run lines, so a compact root holds up to 512 runs
  localparam int unsigned ROOT_FENCE_ENTRIES = 32;
  localparam int unsigned ROOT_MAX_RUNS = ROOT_FENCE_ENTRIES * ENTRIES_PER_LINE;

  typedef struct packed {
    logic [6:0] reserved;
    logic valid;
    logic [ROOT_BITS-1:0] boundary;
    logic [ROOT_LINE_W-1:0] line;
  } root_fence_entry_t;

  localparam int unsigned ROOT_FENCE_ENTRY_W = $bits(root_fence_entry_t);
  localparam int unsigned ROOT_FENCE_LINE_W = ROOT_FENCE_ENTRIES * ROOT_FENCE_ENTRY_W;
  localparam int unsigned ROOT_FENCE_QUARTER_W = ROOT_FENCE_LINE_W / 4;

  typedef struct packed {root_fence_entry_t [ROOT_FENCE_ENTRIES-1:0] entry;} root_fence_line_t;

  typedef struct packed {
    logic [2:0] reserved;
    logic child_valid;
    node_ptr_t child;
    logic leaf_valid;
    result_t leaf_result;
    logic [ROOT_LENGTH_W-1:0] leaf_length;
  } direct_entry_t;

  localparam int unsigned DIRECT_ENTRY_W = $bits(direct_entry_t);

  // descriptors
  localparam int unsigned GENERATION_W = 18;

  typedef struct packed {
    logic valid;
    logic direct;
    logic [1:0] direct_index;
    logic root_valid;
    node_ptr_t root;
    logic default_valid;
    result_t default_result;
    action_e miss_action;
    logic [GENERATION_W-1:0] generation;
  } descriptor_t;

  localparam int unsigned DESCRIPTOR_W = $bits(descriptor_t);

  // result stage memories
  typedef struct packed {
    logic [1:0] reserved;
    action_e action;
  } next_hop_entry_t;

  localparam int unsigned NEXT_HOP_ENTRY_W = $bits(next_hop_entry_t);

  typedef struct packed {
    logic [ECMP_MEMBERS-1:0][NEXT_HOP_W-1:0] next_hop;
    logic [1:0] reserved;
    logic [5:0] last_member;
    logic [ECMP_BOUNDARIES-1:0][7:0] boundary;
  } ecmp_line_t;

  localparam int unsigned ECMP_LINE_W = $bits(ecmp_line_t);
  localparam int unsigned ECMP_BOUNDARY_WORDS = 8;
  localparam int unsigned ECMP_BOUNDARY_WORD_W = 64;

  // lookup state carried down the pipeline
  typedef struct packed {
    logic valid;
    logic [CB_INDEX_W-1:0] cb_index;
    logic [EPOCH_W-1:0] epoch;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic pass;
    logic [ADDR_W-1:0] key;
    logic [HASH_W-1:0] hash;
  } lookup_t;

  typedef struct packed {
    logic valid;
    result_t result;
    logic [LENGTH_W-1:0] length;
  } best_match_t;

  typedef struct packed {
    lookup_t lookup;
    action_e miss_action;
    best_match_t best;
    logic walk_active;
    node_ptr_t node;
    logic ecc_error;
    logic [GENERATION_W-1:0] generation;
  } walk_token_t;

  // lookup state held while a lookup recirculates
  localparam int unsigned SECOND_KEY_W = ADDR_W - ROOT_BITS - STRIDE_BITS * NUM_WALK_STAGES;

  typedef struct packed {
    logic [CB_INDEX_W-1:0] cb_index;
    logic [EPOCH_W-1:0] epoch;
    logic [HASH_W-1:0] hash;
    logic [SECOND_KEY_W-1:0] key;
    action_e miss_action;
    best_match_t best;
    node_ptr_t node;
  } recirculation_t;

  typedef struct packed {
    action_e action;
    logic [NEXT_HOP_W-1:0] next_hop;
    logic match;
    logic [LENGTH_W-1:0] length;
    logic ecc_error;
  } response_t;

  localparam logic FAMILY_IPV4 = 1'b0;
  localparam logic FAMILY_IPV6 = 1'b1;

  // host commands and completions
  localparam int unsigned COMMAND_WORDS = 8;
  localparam int unsigned COMMAND_W = 32 * COMMAND_WORDS;
  localparam int unsigned COMPLETION_W = 64;

  typedef enum logic [3:0] {
    OP_NOP                 = 4'h0,
    OP_ROUTE_ADD           = 4'h1,
    OP_ROUTE_MODIFY        = 4'h2,
    OP_ROUTE_DELETE        = 4'h3,
    OP_NEXT_HOP_WRITE      = 4'h4,
    OP_ECMP_MEMBER_REPLACE = 4'h5,
    OP_ECMP_WEIGHT_WRITE   = 4'h6,
    OP_VRF_CONFIGURE       = 4'h7,
    OP_TXN_BEGIN           = 4'h8,
    OP_TXN_COMMIT          = 4'h9
  } opcode_e;

  typedef enum logic [3:0] {
    STATUS_OK          = 4'h0,
    STATUS_BAD_COMMAND = 4'h1,
    STATUS_EXISTS      = 4'h2,
    STATUS_NOT_FOUND   = 4'h3,
    STATUS_CAPACITY    = 4'h4,
    STATUS_TXN_ORDER   = 4'h5,
    STATUS_HOST_MEMORY = 4'h6,
    STATUS_BUSY        = 4'h7,
    STATUS_FATAL       = 4'h8,
    STATUS_ECC         = 4'h9,
    // The publisher's answer to a delete's edit that found too few root units. The context sends
    // the edit again, so this status is never posted.
    STATUS_RETRY       = 4'hA
  } status_e;

  // word 0: opcode, prefix length, tag; word 1: vrf, family, result;
  // words 2 and 3: operands; words 4 to 7: address, word 7 most significant
  typedef struct packed {
    logic [ADDR_W-1:0] address;
    logic [31:0] operand_hi;
    logic [31:0] operand_lo;
    logic [2:0] reserved_1;
    result_t result;
    logic [0:0] reserved_0;
    logic family;
    logic [VRF_W-1:0] vrf;
    logic [15:0] tag;
    logic [LENGTH_W-1:0] length;
    logic [3:0] reserved_op;
    opcode_e opcode;
  } command_t;

  typedef struct packed {
    logic [31:0] detail;
    logic [7:0] reserved;
    status_e status;
    opcode_e opcode;
    logic [15:0] tag;
  } completion_t;

  typedef logic [EPOCH_W-1:0] epoch_t;

  // memory numbers reported with ecc events and in ECC_LAST
  typedef enum logic [7:0] {
    MEM_DESCRIPTOR    = 8'd0,
    MEM_ROOT_FENCE    = 8'd1,
    MEM_ROOT_RUN      = 8'd2,
    MEM_DIRECT        = 8'd3,
    MEM_WALK_FENCE_1  = 8'd8,
    MEM_ECMP_MEMBER   = 8'd24,
    MEM_ECMP_BOUNDARY = 8'd25,
    MEM_NEXT_HOP      = 8'd26,
    MEM_COMMAND       = 8'd27,
    MEM_RECORD_CACHE  = 8'd28,
    MEM_WALK_LEAF_1   = 8'd34,
    MEM_FREE_LIST     = 8'd42,
    MEM_CLUSTER_BUILDER = 8'd43,
    MEM_PUBLISHER_COPY = 8'd44,
    MEM_PUBLISHER_LIST = 8'd45,
    MEM_PUBLISHER_CHAIN = 8'd46,
    MEM_CHANGE_LIST = 8'd52,
    MEM_RECORD_STATE = 8'd53,
    MEM_PUBLISHER_DRAIN = 8'd54
  } memory_id_e;

  // walk stage k fence is 8 + 2(k - 1), its run memory 9 + 2(k - 1); direct root i is 3 + i
  function automatic logic [7:0] memory_walk_fence(int unsigned stage);
    return 8'(8 + 2 * (stage - 1));
  endfunction

  function automatic logic [7:0] memory_walk_run(int unsigned stage);
    return 8'(9 + 2 * (stage - 1));
  endfunction

  function automatic logic [7:0] memory_walk_leaf(int unsigned stage);
    return 8'(34 + (stage - 1));
  endfunction

  // lookup is set for a read by a lookup, clear for every other reader
  typedef struct packed {
    logic lookup;
    logic corrected;
    logic uncorrectable;
    logic [7:0] memory;
    logic [23:0] line;
  } ecc_event_t;

  localparam int unsigned INIT_INDEX_W = 17;

endpackage
