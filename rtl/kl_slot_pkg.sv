package kl_slot_pkg;
  import kl_pkg::*;

  // memories reached through write slots
  localparam int unsigned SLOT_MEMORIES = 30;
  localparam int unsigned SLOT_MEMORY_W = 5;

  typedef enum logic [SLOT_MEMORY_W-1:0] {
    SLOT_MEM_DESCRIPTOR   = 5'd0,
    SLOT_MEM_ROOT_FENCE   = 5'd1,
    SLOT_MEM_ROOT_RUN     = 5'd2,
    SLOT_MEM_DIRECT       = 5'd3,
    SLOT_MEM_WALK_FENCE_1 = 5'd4,
    SLOT_MEM_WALK_RUN_1   = 5'd5,
    SLOT_MEM_WALK_FENCE_2 = 5'd6,
    SLOT_MEM_WALK_RUN_2   = 5'd7,
    SLOT_MEM_WALK_FENCE_3 = 5'd8,
    SLOT_MEM_WALK_RUN_3   = 5'd9,
    SLOT_MEM_WALK_FENCE_4 = 5'd10,
    SLOT_MEM_WALK_RUN_4   = 5'd11,
    SLOT_MEM_WALK_FENCE_5 = 5'd12,
    SLOT_MEM_WALK_RUN_5   = 5'd13,
    SLOT_MEM_WALK_FENCE_6 = 5'd14,
    SLOT_MEM_WALK_RUN_6   = 5'd15,
    SLOT_MEM_WALK_FENCE_7 = 5'd16,
    SLOT_MEM_WALK_RUN_7   = 5'd17,
    SLOT_MEM_WALK_FENCE_8 = 5'd18,
    SLOT_MEM_WALK_RUN_8   = 5'd19,
    SLOT_MEM_ECMP         = 5'd20,
    SLOT_MEM_NEXT_HOP     = 5'd21,
    SLOT_MEM_WALK_LEAF_1  = 5'd22,
    SLOT_MEM_WALK_LEAF_2  = 5'd23,
    SLOT_MEM_WALK_LEAF_3  = 5'd24,
    SLOT_MEM_WALK_LEAF_4  = 5'd25,
    SLOT_MEM_WALK_LEAF_5  = 5'd26,
    SLOT_MEM_WALK_LEAF_6  = 5'd27,
    SLOT_MEM_WALK_LEAF_7  = 5'd28,
    SLOT_MEM_WALK_LEAF_8  = 5'd29
  } slot_memory_e;

  // stage is 1 to 8
  function automatic slot_memory_e slot_memory_walk_fence(int unsigned stage);
    return slot_memory_e'(SLOT_MEMORY_W'(32'(SLOT_MEM_WALK_FENCE_1) + 2 * (stage - 1)));
  endfunction

  function automatic slot_memory_e slot_memory_walk_run(int unsigned stage);
    return slot_memory_e'(SLOT_MEMORY_W'(32'(SLOT_MEM_WALK_RUN_1) + 2 * (stage - 1)));
  endfunction

  function automatic slot_memory_e slot_memory_walk_leaf(int unsigned stage);
    return slot_memory_e'(SLOT_MEMORY_W'(32'(SLOT_MEM_WALK_LEAF_1) + stage - 1));
  endfunction

  // request ports, highest priority first
  localparam int unsigned SLOT_PORTS = 5;
  localparam int unsigned SLOT_PORT_W = 3;

  typedef enum logic [SLOT_PORT_W-1:0] {
    SLOT_PORT_NODE     = 3'd0,
    SLOT_PORT_ANCESTOR = 3'd1,
    SLOT_PORT_DRAIN    = 3'd2,
    SLOT_PORT_RESULT   = 3'd3,
    SLOT_PORT_SCRUB    = 3'd4
  } slot_port_e;

  // a request is sized for the widest memory, the ecmp line of 72 words
  localparam int unsigned SLOT_DATA_W = ECMP_LINE_W;
  localparam int unsigned SLOT_WORDS = ECMP_MEMBERS + ECMP_BOUNDARY_WORDS;
  localparam int unsigned SLOT_ADDR_W = 18;
  localparam int unsigned SLOT_TAG_W = 8;

  // direct root entries are addressed as {root, entry}
  localparam int unsigned DIRECT_ROOT_W = 2;

  typedef struct packed {
    slot_memory_e memory;
    logic write;
    logic [SLOT_ADDR_W-1:0] addr;
    logic [SLOT_TAG_W-1:0] tag;
    logic [SLOT_WORDS-1:0] wmask;
    logic [SLOT_WORDS-1:0] poison;
    logic [SLOT_DATA_W-1:0] wdata;
  } slot_request_t;

  typedef struct packed {
    logic [SLOT_TAG_W-1:0]  tag;
    logic [SLOT_WORDS-1:0]  rerror;
    logic [SLOT_WORDS-1:0]  rcorrected;
    logic [SLOT_DATA_W-1:0] rdata;
  } slot_response_t;

  // Lanes: memories whose write slots differ share a payload ram and an output register. Walk
  // fences 1 to 4 with leaf memories 1 to 4, and fences 5 to 8 with leaf memories 5 to 8, form
  // lanes 0 and 1, walk runs 1 to 4 and runs 5 to 8 with the direct roots lanes 2 and 3, and the
  // wide lane 4 holds descriptors, root run lines, ecmp groups, next hops and root fence lines, in
  // that member order. A leaf memory has the write slot of its stage's run memory, so it never
  // shares a lane with a run memory.
  localparam int unsigned SLOT_LANES = 5;
  localparam int unsigned SLOT_LANE_W = 3;
  localparam int unsigned SLOT_MEMBER_W = 3;
  localparam int unsigned SLOT_MAX_MEMBERS = 8;
  localparam int unsigned LANE_FENCE = 0;
  localparam int unsigned LANE_RUN = 2;
  localparam int unsigned LANE_WIDE = 4;
  localparam int unsigned FENCE_LANE_MEMBERS = 8;
  localparam int unsigned FENCE_LANE_FENCES = 4;
  localparam int unsigned RUN_LANE_MEMBERS = 5;
  localparam int unsigned WIDE_LANE_MEMBERS = 5;
  localparam int unsigned NODE_WORDS = 4;
  localparam int unsigned NARROW_PAYLOAD_WORD_W = FENCE_QUARTER_W;
  localparam int unsigned NARROW_PAYLOAD_W = NODE_WORDS * NARROW_PAYLOAD_WORD_W;
  localparam int unsigned WIDE_PAYLOAD_WORD_W = 64;
  localparam int unsigned WIDE_PAYLOAD_WORDS = SLOT_DATA_W / WIDE_PAYLOAD_WORD_W;

  // memory numbers of the payload rams, after the command fifo
  localparam logic [7:0] MEM_SLOT_QUEUE_0 = 8'd29;

  typedef logic [SLOT_MAX_MEMBERS-1:0][NODE_WORDS-1:0][NODE_WORDS-1:0] slot_narrow_map_t;
  typedef logic [WIDE_LANE_MEMBERS-1:0][SLOT_WORDS-1:0][WIDE_PAYLOAD_WORDS-1:0] slot_wide_map_t;
  typedef logic [SLOT_LANES-1:0][SLOT_LANES-1:0][SLOT_LANES-1:0] slot_lane_order_t;

  typedef struct packed {
    logic [SLOT_LANE_W-1:0]   lane;
    logic [SLOT_MEMBER_W-1:0] member;
  } slot_place_t;

  function automatic bit slot_memory_is_leaf(slot_memory_e memory);
    return memory >= SLOT_MEM_WALK_LEAF_1;
  endfunction

  // stage 1 to 8 of a walk memory
  function automatic int unsigned slot_memory_stage(slot_memory_e memory);
    if (slot_memory_is_leaf(memory)) return 32'(memory - SLOT_MEM_WALK_LEAF_1) + 1;
    return 32'(memory - SLOT_MEM_WALK_FENCE_1) / 2 + 1;
  endfunction

  function automatic slot_place_t slot_place(slot_memory_e memory);
    logic [3:0] walk;
    walk = 4'(memory - SLOT_MEM_WALK_FENCE_1);
    if (memory == SLOT_MEM_DESCRIPTOR) return '{lane: SLOT_LANE_W'(LANE_WIDE), member: 3'd0};
    if (memory == SLOT_MEM_ROOT_RUN) return '{lane: SLOT_LANE_W'(LANE_WIDE), member: 3'd1};
    if (memory == SLOT_MEM_ECMP) return '{lane: SLOT_LANE_W'(LANE_WIDE), member: 3'd2};
    if (memory == SLOT_MEM_NEXT_HOP) return '{lane: SLOT_LANE_W'(LANE_WIDE), member: 3'd3};
    if (memory == SLOT_MEM_ROOT_FENCE) return '{lane: SLOT_LANE_W'(LANE_WIDE), member: 3'd4};
    if (memory == SLOT_MEM_DIRECT) return '{lane: SLOT_LANE_W'(LANE_RUN + 1), member: 3'd4};
    if (slot_memory_is_leaf(memory)) begin
      walk = 4'(memory - SLOT_MEM_WALK_LEAF_1);
      return '{lane: {2'b00, walk[2]}, member: {1'b1, walk[1:0]}};
    end
    return '{lane: {1'b0, walk[0], walk[3]}, member: {1'b0, walk[2:1]}};
  endfunction

  function automatic int unsigned slot_lane_members(int unsigned lane);
    if (lane == LANE_WIDE) return WIDE_LANE_MEMBERS;
    if (lane < LANE_RUN) return FENCE_LANE_MEMBERS;
    if (lane == LANE_RUN) return RUN_LANE_MEMBERS - 1;
    return RUN_LANE_MEMBERS;
  endfunction

  function automatic slot_memory_e slot_lane_memory(int unsigned lane, int unsigned member);
    if (lane == LANE_WIDE) begin
      if (member == 0) return SLOT_MEM_DESCRIPTOR;
      if (member == 1) return SLOT_MEM_ROOT_RUN;
      if (member == 2) return SLOT_MEM_ECMP;
      if (member == 3) return SLOT_MEM_NEXT_HOP;
      return SLOT_MEM_ROOT_FENCE;
    end
    if (lane < LANE_RUN) begin
      if (member >= FENCE_LANE_FENCES) begin
        return slot_memory_walk_leaf(4 * lane + member - FENCE_LANE_FENCES + 1);
      end
      return slot_memory_walk_fence(4 * lane + member + 1);
    end
    if (member == 4) return SLOT_MEM_DIRECT;
    return slot_memory_walk_run(4 * (lane - LANE_RUN) + member + 1);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_memory_slot(slot_memory_e memory);
    logic [3:0] walk;
    walk = 4'(memory - SLOT_MEM_WALK_FENCE_1);
    if (memory == SLOT_MEM_DESCRIPTOR) return write_slot(OFFSET_DESCRIPTOR);
    if (memory == SLOT_MEM_ROOT_FENCE) return write_slot(OFFSET_ROOT_FENCE);
    if (memory == SLOT_MEM_ROOT_RUN) return write_slot(OFFSET_ROOT_RUN);
    if (memory == SLOT_MEM_DIRECT) return write_slot(OFFSET_DIRECT);
    if (memory == SLOT_MEM_ECMP) return write_slot(OFFSET_ECMP);
    if (memory == SLOT_MEM_NEXT_HOP) return write_slot(OFFSET_NEXT_HOP);
    if (slot_memory_is_leaf(memory)) return write_slot(offset_walk_run(slot_memory_stage(memory)));
    if (!walk[0]) return write_slot(offset_walk_fence(32'(walk[3:1]) + 1));
    return write_slot(offset_walk_run(32'(walk[3:1]) + 1));
  endfunction

  // members past a lane's own count repeat its first member's slot
  function automatic logic [SLOT_MAX_MEMBERS-1:0][SLOT_W-1:0] slot_lane_slots(int unsigned lane);
    logic [SLOT_MAX_MEMBERS-1:0][SLOT_W-1:0] value;
    for (int unsigned j = 0; j < SLOT_MAX_MEMBERS; j++) begin
      value[j] = slot_memory_slot(slot_lane_memory(lane, (j < slot_lane_members(lane)) ? j : 0));
    end
    return value;
  endfunction

  function automatic int unsigned slot_memory_words(slot_memory_e memory);
    if (memory == SLOT_MEM_ECMP) return SLOT_WORDS;
    if (slot_memory_is_leaf(memory)) return NODE_WORDS;
    if ((memory == SLOT_MEM_DESCRIPTOR) || (memory == SLOT_MEM_DIRECT) ||
        (memory == SLOT_MEM_NEXT_HOP)) begin
      return 1;
    end
    return NODE_WORDS;
  endfunction

  // bit range of a memory word inside the request data
  function automatic int unsigned slot_word_lsb(slot_memory_e memory, int unsigned word);
    if (memory == SLOT_MEM_ROOT_RUN) return word * ROOT_RUN_QUARTER_W;
    if (memory == SLOT_MEM_ROOT_FENCE) return word * ROOT_FENCE_QUARTER_W;
    if (slot_memory_is_leaf(memory)) return word * LEAF_WORD_W;
    if (memory == SLOT_MEM_ECMP) begin
      if (word < ECMP_MEMBERS)
        return ECMP_BOUNDARY_WORDS * ECMP_BOUNDARY_WORD_W + word * NEXT_HOP_W;
      return (word - ECMP_MEMBERS) * ECMP_BOUNDARY_WORD_W;
    end
    return word * FENCE_QUARTER_W;
  endfunction

  function automatic int unsigned slot_word_width(slot_memory_e memory, int unsigned word);
    if (memory == SLOT_MEM_DESCRIPTOR) return DESCRIPTOR_W;
    if (memory == SLOT_MEM_DIRECT) return DIRECT_ENTRY_W;
    if (memory == SLOT_MEM_NEXT_HOP) return NEXT_HOP_ENTRY_W;
    if (memory == SLOT_MEM_ROOT_RUN) return ROOT_RUN_QUARTER_W;
    if (memory == SLOT_MEM_ROOT_FENCE) return ROOT_FENCE_QUARTER_W;
    if (slot_memory_is_leaf(memory)) return LEAF_WORD_W;
    if (memory == SLOT_MEM_ECMP) return (word < ECMP_MEMBERS) ? NEXT_HOP_W : ECMP_BOUNDARY_WORD_W;
    return FENCE_QUARTER_W;
  endfunction

  // payload words that each memory word overlaps, to poison it when they read uncorrectable
  function automatic slot_wide_map_t slot_wide_error_map();
    slot_wide_map_t map;
    slot_memory_e memory;
    int unsigned lsb;
    int unsigned msb;
    map = slot_wide_map_t'(0);
    for (int unsigned j = 0; j < WIDE_LANE_MEMBERS; j++) begin
      memory = slot_lane_memory(LANE_WIDE, j);
      for (int unsigned w = 0; w < slot_memory_words(memory); w++) begin
        lsb = slot_word_lsb(memory, w);
        msb = lsb + slot_word_width(memory, w) - 1;
        for (int unsigned v = 0; v < WIDE_PAYLOAD_WORDS; v++) begin
          map[j][w][v] = (lsb < (v + 1) * WIDE_PAYLOAD_WORD_W) && (msb >= v * WIDE_PAYLOAD_WORD_W);
        end
      end
    end
    return map;
  endfunction

  // node quarters, and the single word of a direct entry, line up with the narrow payload words,
  // while a leaf word can straddle two of them
  function automatic slot_narrow_map_t slot_narrow_error_map(int unsigned lane);
    slot_narrow_map_t map;
    slot_memory_e memory;
    int unsigned lsb;
    int unsigned msb;
    map = '0;
    for (int unsigned j = 0; j < slot_lane_members(lane); j++) begin
      memory = slot_lane_memory(lane, j);
      for (int unsigned w = 0; w < NODE_WORDS; w++) begin
        if (!slot_memory_is_leaf(memory)) begin
          map[j][w][w] = 1'b1;
        end else begin
          lsb = slot_word_lsb(memory, w);
          msb = lsb + slot_word_width(memory, w) - 1;
          for (int unsigned v = 0; v < NODE_WORDS; v++) begin
            map[j][w][v] = (lsb < (v + 1) * NARROW_PAYLOAD_WORD_W) &&
                (msb >= v * NARROW_PAYLOAD_WORD_W);
          end
        end
      end
    end
    return map;
  endfunction

  // whether lane k reads before lane l when rotation r is current
  function automatic slot_lane_order_t slot_lane_order();
    slot_lane_order_t order;
    int unsigned place_k;
    int unsigned place_l;
    for (int unsigned r = 0; r < SLOT_LANES; r++) begin
      for (int unsigned k = 0; k < SLOT_LANES; k++) begin
        for (int unsigned l = 0; l < SLOT_LANES; l++) begin
          place_k = (k + SLOT_LANES - r) % SLOT_LANES;
          place_l = (l + SLOT_LANES - r) % SLOT_LANES;
          order[r][k][l] = place_k < place_l;
        end
      end
    end
    return order;
  endfunction

endpackage
