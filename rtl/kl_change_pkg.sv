package kl_change_pkg;
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_update_pkg::*;

  // walk levels: pass 1 uses stages 1 to 8, pass 2 of IPv6 stages 1 to 6 again
  localparam int unsigned MAX_LEVELS = 14;
  localparam int unsigned IPV4_LEVELS = 2;
  localparam int unsigned PASS_LEVELS = NUM_WALK_STAGES;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned LEVEL_SLOTS = MAX_LEVELS + 2;

  // per-level worst case: one node in each class, because a rebuild after a failed copy takes
  // the copy's units before it allocates
  localparam int unsigned LEVEL_QUARTERS = 1;
  localparam int unsigned LEVEL_HALVES = 1;
  localparam int unsigned LEVEL_LINES = ENTRIES_PER_LINE;
  localparam int unsigned LEVEL_LEAF_LINES = ENTRIES_PER_LINE;
  localparam int unsigned LEVEL_FENCES = 1;
  localparam logic [RESERVE_W-1:0] RESERVE_MAX = '1;

  // unit lists of a change: a node and its run lines at every level, and the records an add opens
  localparam int unsigned LEVEL_UNITS = ENTRIES_PER_LINE + 1;
  localparam int unsigned UNLINKED_DEPTH = MAX_LEVELS * LEVEL_UNITS;
  localparam int unsigned CREATED_DEPTH = MAX_LEVELS * LEVEL_UNITS + MAX_LEVELS + 1;

  // a /8 sub-record is named by {vrf, family, first key byte}
  localparam int unsigned SUB_KEY_W = VRF_W + 1 + STRIDE_BITS;

  // units left allocated in one cycle: a fence line's entries and one entry of each list, per context
  localparam int unsigned LEAK_COUNT_W = $clog2(CONTEXTS * (ENTRIES_PER_LINE + 2) + 1);

  // the helpers take whole words and structs and use some of their fields
  // verilator lint_off UNUSEDSIGNAL

  function automatic logic [LEVEL_W-1:0] stage_of(logic [LEVEL_W-1:0] level);
    return (level > LEVEL_W'(PASS_LEVELS)) ? level - LEVEL_W'(PASS_LEVELS) : level;
  endfunction

  function automatic logic [CLASS_W-1:0] stage_class(logic [LEVEL_W-1:0] stage, int unsigned kind);
    return CLASS_W'(STAGE_CLASSES * (32'(stage) - 1) + kind);
  endfunction

  function automatic int unsigned format_kind(node_format_e format);
    case (format)
      FORMAT_QUARTER: return CLASS_QUARTER;
      FORMAT_HALF: return CLASS_HALF;
      FORMAT_LINE: return CLASS_LINE;
      default: return CLASS_FENCE;
    endcase
  endfunction

  // run lines below the stage's leaf-backed count have a leaf line
  function automatic logic run_leaf_backed(logic [LINE_W-1:0] leaf_lines, logic [LINE_W-1:0] line);
    return line < leaf_lines;
  endfunction

  function automatic logic [RESERVE_W-1:0] add_saturate(logic [RESERVE_W-1:0] count,
                                                        int unsigned amount);
    logic [RESERVE_W:0] sum;
    sum = {1'b0, count} + (RESERVE_W + 1)'(amount);
    return sum[RESERVE_W] ? RESERVE_MAX : sum[RESERVE_W-1:0];
  endfunction

  // key byte of a record level: the /8 sub-record is level 0
  function automatic logic [STRIDE_BITS-1:0] level_byte(logic [ADDR_W-1:0] address,
                                                        logic [LEVEL_W-1:0] level);
    return address[7'd119-7'(8*32'(level))-:STRIDE_BITS];
  endfunction

  function automatic logic [BEAT_WORDS-1:0] word_strobe(logic [1:0] lane);
    return BEAT_WORDS'(1) << lane;
  endfunction

  function automatic logic [BEAT_DATA_W-1:0] word_data(logic [1:0] lane,
                                                       logic [BEAT_WORD_W-1:0] word);
    return BEAT_DATA_W'(word) << (BEAT_WORD_W * 32'(lane));
  endfunction

  function automatic logic [BEAT_WORD_W-1:0] beat_word(logic [BEAT_DATA_W-1:0] data,
                                                       logic [1:0] lane);
    return data[BEAT_WORD_W*lane+:BEAT_WORD_W];
  endfunction

  // reads of a level on the way down: child node word, child record word, full-length position
  // over the child, and the changed prefix's own position
  function automatic logic [3:0] level_steps(logic [LEVEL_W-1:0] level, logic root,
                                             logic [LEVEL_W-1:0] target);
    if (root) return 4'b1000;
    if (level == target) return 4'b1011;
    if (level == '0) return 4'b0011;
    return 4'b0111;
  endfunction

  // worst-case reservation of a change
  function automatic logic [NUM_CLASSES-1:0][RESERVE_W-1:0] reservation(change_t change);
    logic [NUM_CLASSES-1:0][RESERVE_W-1:0] counts;
    logic [LENGTH_W-1:0] offset;
    logic [LEVEL_W-1:0] target;
    logic [LEVEL_W-1:0] deepest;
    logic [LEVEL_W-1:0] stage;
    logic [LEVEL_W-1:0] limit;
    counts  = '0;
    limit   = change.family ? LEVEL_W'(MAX_LEVELS) : LEVEL_W'(IPV4_LEVELS);
    offset  = change.length - LENGTH_W'(ROOT_BITS + 1);
    target  = LEVEL_W'(offset >> 3) + 1'b1;
    deepest = ((offset[2:0] == 3'd7) && (target < limit)) ? target + 1'b1 : target;
    if (change.length > LENGTH_W'(ROOT_BITS)) begin
      for (int unsigned level = 1; level <= MAX_LEVELS; level++) begin
        if (LEVEL_W'(level) <= deepest) begin
          stage = stage_of(LEVEL_W'(level));
          counts[stage_class(stage, CLASS_QUARTER)] =
              add_saturate(counts[stage_class(stage, CLASS_QUARTER)], LEVEL_QUARTERS);
          counts[stage_class(stage, CLASS_HALF)] =
              add_saturate(counts[stage_class(stage, CLASS_HALF)], LEVEL_HALVES);
          counts[stage_class(stage, CLASS_LINE)] =
              add_saturate(counts[stage_class(stage, CLASS_LINE)], LEVEL_LINES);
          counts[stage_class(stage, CLASS_LEAF_LINE)] =
              add_saturate(counts[stage_class(stage, CLASS_LEAF_LINE)], LEVEL_LEAF_LINES);
          counts[stage_class(stage, CLASS_FENCE)] =
              add_saturate(counts[stage_class(stage, CLASS_FENCE)], LEVEL_FENCES);
        end
      end
      if (change.opcode == OP_ROUTE_ADD) counts[CLASS_RECORD] = RESERVE_W'(target) + 1'b1;
    end else if ((change.opcode == OP_ROUTE_ADD) && (change.length > LENGTH_W'(STRIDE_BITS))) begin
      counts[CLASS_RECORD] = RESERVE_W'(1);
    end
    return counts;
  endfunction

  // Likely need of a delete once its walk has found the old nodes: one unit of each old node's
  // class, and a fence's run lines of either kind. A level that needs more asks for the rest.
  function automatic logic [NUM_CLASSES-1:0][RESERVE_W-1:0] delete_reservation(
      node_word_t [LEVEL_SLOTS-1:0] old, logic [LEVEL_W-1:0] deepest);
    logic [NUM_CLASSES-1:0][RESERVE_W-1:0] counts;
    logic [LEVEL_W-1:0] stage;
    node_format_e format;
    counts = '0;
    for (int unsigned level = 1; level <= MAX_LEVELS; level++) begin
      if ((LEVEL_W'(level) <= deepest) && old[level].present) begin
        stage = stage_of(LEVEL_W'(level));
        format = old[level].node.format;
        counts[stage_class(stage, format_kind(format))] =
            add_saturate(counts[stage_class(stage, format_kind(format))], 1);
        if (format == FORMAT_FENCE) begin
          counts[stage_class(stage, CLASS_LINE)] =
              add_saturate(counts[stage_class(stage, CLASS_LINE)], LEVEL_LINES);
          counts[stage_class(stage, CLASS_LEAF_LINE)] =
              add_saturate(counts[stage_class(stage, CLASS_LEAF_LINE)], LEVEL_LEAF_LINES);
        end
      end
    end
    return counts;
  endfunction

  // units of one stage's classes, by kind
  typedef logic [STAGE_CLASSES-1:0][RESERVE_W-1:0] stage_counts_t;

  // units of a node: one of its format's class and a run line of each used run's kind
  function automatic stage_counts_t node_units(
      node_format_e format, logic [ENTRIES_PER_LINE-1:0] runs, logic [ENTRIES_PER_LINE-1:0] leaf);
    stage_counts_t counts;
    counts = '0;
    counts[format_kind(format)] = RESERVE_W'(1);
    for (int unsigned r = 0; r < ENTRIES_PER_LINE; r++) begin
      if (runs[r] && leaf[r]) counts[CLASS_LEAF_LINE] = counts[CLASS_LEAF_LINE] + 1'b1;
      if (runs[r] && !leaf[r]) counts[CLASS_LINE] = counts[CLASS_LINE] + 1'b1;
    end
    return counts;
  endfunction

  // what a node takes beyond its budget, zero when the budget covers it
  function automatic stage_counts_t shortfall(stage_counts_t need, stage_counts_t budget);
    stage_counts_t short_counts;
    for (int unsigned k = 0; k < STAGE_CLASSES; k++) begin
      short_counts[k] = (need[k] > budget[k]) ? need[k] - budget[k] : '0;
    end
    return short_counts;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
