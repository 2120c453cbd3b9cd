package kl_update_pkg;
  import kl_pkg::*;

  // change contexts
  localparam int unsigned CONTEXTS = 8;
  localparam int unsigned CONTEXT_W = 3;

  // record numbers: a top record and two run-list records per vrf and family, then allocated ones
  localparam int unsigned RECORD_W = 20;
  localparam int unsigned TOP_RECORD_BASE = 0;
  localparam int unsigned RUN_LIST_RECORD_BASE = NUM_DESCRIPTORS;
  localparam int unsigned RUN_LIST_SECOND_BASE = 2 * NUM_DESCRIPTORS;
  localparam int unsigned FIRST_ALLOC_RECORD = 3 * NUM_DESCRIPTORS;

  // word offsets inside a record of 1,024 words
  localparam int unsigned RECORD_NODE_WORD = 0;
  localparam int unsigned RECORD_PARENT_WORD = 1;
  localparam int unsigned RECORD_DEFAULT_WORD = 1;
  localparam int unsigned RECORD_CHILD_NODE_WORD = 512;
  localparam int unsigned RECORD_CHILD_RECORD_WORD = 768;

  // position of a prefix of relative length 1 to 8 with value v: word (1 << length) | v
  function automatic logic [8:0] record_position(logic [3:0] length, logic [7:0] value);
    logic [8:0] position;
    position = 9'(1) << length;
    return position | 9'(value >> (4'd8 - length));
  endfunction

  typedef struct packed {
    logic present;
    logic [13:0] reserved;
    result_t result;
  } position_word_t;

  typedef struct packed {
    logic present;
    logic [9:0] reserved;
    node_ptr_t node;
  } node_word_t;

  typedef struct packed {
    logic present;
    logic [10:0] reserved;
    logic [RECORD_W-1:0] record;
  } record_word_t;

  // allocation classes: five per walk stage, four of the root node memory, and record numbers
  localparam int unsigned STAGE_CLASSES = 5;
  localparam int unsigned CLASS_QUARTER = 0;
  localparam int unsigned CLASS_HALF = 1;
  localparam int unsigned CLASS_LINE = 2;
  localparam int unsigned CLASS_LEAF_LINE = 3;
  localparam int unsigned CLASS_FENCE = 4;
  localparam int unsigned ROOT_CLASS_BASE = STAGE_CLASSES * NUM_WALK_STAGES;
  localparam int unsigned CLASS_RECORD = ROOT_CLASS_BASE + 4;
  localparam int unsigned NUM_CLASSES = CLASS_RECORD + 1;
  localparam int unsigned CLASS_W = 6;
  localparam int unsigned UNIT_W = 20;
  localparam int unsigned RESERVE_W = 6;

  // stage is 1 to 8
  function automatic logic [CLASS_W-1:0] walk_class(int unsigned stage, int unsigned kind);
    return CLASS_W'(STAGE_CLASSES * (stage - 1) + kind);
  endfunction

  function automatic logic [CLASS_W-1:0] root_class(int unsigned kind);
    return CLASS_W'(ROOT_CLASS_BASE + ((kind == CLASS_FENCE) ? 3 : kind));
  endfunction

  // A unit of a run-line pool is {line, quarter} of its node, so a whole line and a fence's run
  // line have quarter 0. A fence line's unit is its line.
  function automatic node_ptr_t unit_node(node_format_e format, logic [UNIT_W-1:0] unit);
    node_ptr_t node;
    node = '0;
    node.format = format;
    case (format)
      FORMAT_QUARTER: begin
        node.line = LINE_W'(unit >> 2);
        node.quarter = unit[1:0];
      end
      FORMAT_HALF: begin
        node.line = LINE_W'(unit >> 2);
        node.quarter = {unit[1], 1'b0};
      end
      FORMAT_LINE: node.line = LINE_W'(unit >> 2);
      default: node.line = LINE_W'(unit);
    endcase
    return node;
  endfunction

  function automatic logic [UNIT_W-1:0] node_unit(node_ptr_t node);
    case (node.format)
      FORMAT_QUARTER: return UNIT_W'({node.line, node.quarter});
      FORMAT_HALF: return UNIT_W'({node.line, node.quarter[1], 1'b0});
      FORMAT_LINE: return UNIT_W'({node.line, 2'b00});
      default: return UNIT_W'(node.line);
    endcase
  endfunction

  // unit of a run line of a fence node, and back
  function automatic logic [UNIT_W-1:0] line_unit(logic [LINE_W-1:0] line);
    return UNIT_W'({line, 2'b00});
  endfunction

  function automatic logic [LINE_W-1:0] unit_line(logic [UNIT_W-1:0] unit);
    return LINE_W'(unit >> 2);
  endfunction

  // route change handed to a change context
  typedef struct packed {
    logic [15:0] tag;
    opcode_e opcode;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic staged;
    logic [LENGTH_W-1:0] length;
    logic [ADDR_W-1:0] address;
    result_t result;
  } change_t;

  // Lock key of a route change: the vrf and the /16 above its cluster, one key for the root level
  // of both families of a vrf
  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic family;
    logic root;
    logic [ROOT_BITS-1:0] prefix;
  } lock_key_t;

  localparam int unsigned LOCK_KEY_W = $bits(lock_key_t);

  function automatic lock_key_t lock_key(logic [VRF_W-1:0] vrf, logic family,
                                         logic [LENGTH_W-1:0] length, logic [ROOT_BITS-1:0] prefix);
    lock_key_t key;
    key.vrf = vrf;
    key.root = (length <= LENGTH_W'(ROOT_BITS));
    key.family = key.root ? 1'b0 : family;
    key.prefix = key.root ? '0 : prefix;
    return key;
  endfunction

  // where the dispatcher sends a command, decided as it enters the head
  typedef enum logic [2:0] {
    KIND_ROUTE   = 3'd0,
    KIND_FENCE   = 3'd1,
    KIND_CONTROL = 3'd2,
    KIND_RESULT  = 3'd3,
    KIND_FAULT   = 3'd4
  } command_kind_e;

  // waiting set of the dispatcher
  localparam int unsigned WAIT_ENTRIES = 16;
  localparam int unsigned WAIT_INDEX_W = 4;
  localparam int unsigned SEQUENCE_W = 7;

  // deletes set aside while they wait for units, each holding a row of the lock table after the
  // contexts' rows, and the quiet cycles after which one of them is given up
  localparam int unsigned ASIDE_ENTRIES = 16;
  localparam int unsigned ASIDE_INDEX_W = 4;
  localparam int unsigned ASIDE_QUIET = 64;

  // A delete set aside is given up once ASIDE_AGE_LIMIT ticks of 2^ASIDE_TICK_W cycles have passed
  // since it was first set aside, so it waits at most three ticks whatever runs beside it.
  localparam int unsigned ASIDE_TICK_W = 20;
  localparam int unsigned ASIDE_AGE_W = 2;
  localparam int unsigned ASIDE_AGE_LIMIT = 3;
  localparam int unsigned LOCK_ROWS = CONTEXTS + ASIDE_ENTRIES;
  localparam int unsigned LOCK_ROW_W = 5;

  // a is older than b when b - a, modulo the sequence range, is below half of it
  function automatic logic older(logic [SEQUENCE_W-1:0] a, logic [SEQUENCE_W-1:0] b);
    logic [SEQUENCE_W-1:0] difference;
    difference = b - a;
    return !difference[SEQUENCE_W-1];
  endfunction

  // route change or fence waiting aside
  typedef struct packed {
    logic [15:0] tag;
    opcode_e opcode;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [LENGTH_W-1:0] length;
    logic [ADDR_W-1:0] address;
    result_t result;
    logic fence;
    logic host;
    logic spilled;
    lock_key_t key;
  } waiting_command_t;

  // edits of a compact root, overlay or default route, from a change context to the publisher
  typedef enum logic [1:0] {
    EDIT_RUNS    = 2'd0,
    EDIT_DEFAULT = 2'd1,
    EDIT_RSVD2   = 2'd2,
    EDIT_RSVD3   = 2'd3
  } edit_kind_e;

  typedef struct packed {
    edit_kind_e kind;
    logic [CONTEXT_W-1:0] context_index;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic staged;
    logic removal;
    logic [ROOT_BITS-1:0] prefix;
    logic [ROOT_LENGTH_W-1:0] length;
    logic [ROOT_LENGTH_W-1:0] scope;
    logic leaf_valid;
    result_t leaf_result;
    logic [ROOT_LENGTH_W-1:0] leaf_length;
    child_mode_e child_mode;
    node_ptr_t child;
  } root_edit_t;

  // vrf configuration and transactions, from the dispatcher to the publisher
  typedef enum logic [1:0] {
    CONTROL_CONFIGURE = 2'd0,
    CONTROL_BEGIN     = 2'd1,
    CONTROL_COMMIT    = 2'd2,
    CONTROL_RSVD      = 2'd3
  } control_op_e;

  typedef struct packed {
    control_op_e op;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic enable;
    logic direct;
    logic [1:0] direct_index;
    action_e miss_action;
  } control_t;

  // unit freed when a transaction commits
  typedef struct packed {
    logic [VRF_W-1:0]   vrf;
    logic [CLASS_W-1:0] unit_class;
    logic [UNIT_W-1:0]  unit;
  } chain_entry_t;

  // results, from the dispatcher to the result writer
  typedef struct packed {
    opcode_e opcode;
    logic [31:0] operand_hi;
    logic [31:0] operand_lo;
    logic [ADDR_W-1:0] address;
  } result_command_t;

  // the publisher's copy of a descriptor with the run count of its list
  localparam int unsigned ROOT_RUN_COUNT_W = $clog2(ROOT_MAX_RUNS + 1);

  typedef struct packed {
    logic [ROOT_RUN_COUNT_W-1:0] runs;
    descriptor_t descriptor;
  } root_copy_entry_t;

  // the single run of an empty overlay or compact root
  function automatic root_entry_t root_empty_run(logic direct);
    root_entry_t run;
    run = '0;
    if (direct) begin
      run.kind = ROOT_PASS;
    end else begin
      run.kind = ROOT_OVERRIDE;
      run.scope_length = ROOT_LENGTH_W'(ROOT_BITS);
      run.child_mode = CHILD_CLEAR;
    end
    return run;
  endfunction

endpackage
