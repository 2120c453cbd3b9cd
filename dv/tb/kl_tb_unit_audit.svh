// Units held by the tables, counted from the node memories: every unit reachable from a
// descriptor of either bank, through root nodes, direct entries and walk nodes, and every unit on
// an open transaction chain. The run lines of a walk stage, and the root run lines, form one pool
// counted in quarters. Record numbers live in host memory and are not counted.
class kl_tb_unit_audit;

  localparam int unsigned CLASSES = 45;
  localparam int unsigned STAGE_CLASSES = 5;
  localparam int unsigned ROOT_CLASS = STAGE_CLASSES * NUM_WALK_STAGES;
  localparam int unsigned ROOT_FENCE_CLASS = ROOT_CLASS + 3;
  localparam int unsigned RECORD_CLASS = ROOT_CLASS + 4;
  localparam int unsigned KIND_QUARTER = 0;
  localparam int unsigned KIND_HALF = 1;
  localparam int unsigned KIND_LINE = 2;
  localparam int unsigned KIND_LEAF_LINE = 3;
  localparam int unsigned KIND_FENCE = 4;
  localparam int unsigned POOLS = NUM_WALK_STAGES + 1;
  localparam int unsigned ROOT_POOL = NUM_WALK_STAGES;
  localparam int unsigned CHAINS = 4;
  localparam int unsigned CHAIN_DEPTH = 256;
  localparam int unsigned UNIT_W = kl_update_pkg::UNIT_W;

  // record numbers below 6,144 are the fixed top and run-list records
  localparam int unsigned FIXED_RECORDS = 6144;
  localparam int unsigned RECORD_UNITS = TB_RECORD_COUNT - FIXED_RECORDS;

  virtual kl_tb_backdoor_if backdoor;

  // nodes by class (quarter, half and line nodes, fence run lines as lines), list units by class
  int unsigned held[CLASSES];
  int unsigned held_quarters[POOLS];
  int unsigned on_chains;
  bit seen[longint unsigned];
  bit [3:0] occupied[longint unsigned];
  bit direct_used[NUM_DIRECT_ROOTS];
  bit direct_family[NUM_DIRECT_ROOTS];
  string faults[$];

  function new(virtual kl_tb_backdoor_if backdoor);
    this.backdoor = backdoor;
  endfunction

  // pool of a quarter, half, line or leaf-backed line class, -1 for a list class
  static function int pool_of(int unsigned unit_class);
    if (unit_class < ROOT_CLASS)
      return unit_class % STAGE_CLASSES == KIND_FENCE ? -1 : int'(unit_class / STAGE_CLASSES);
    if (unit_class < ROOT_FENCE_CLASS) return int'(ROOT_POOL);
    return -1;
  endfunction

  static function int unsigned kind_of(int unsigned unit_class);
    if (unit_class < ROOT_CLASS) return unit_class % STAGE_CLASSES;
    if (unit_class < ROOT_FENCE_CLASS) return unit_class - ROOT_CLASS;
    return KIND_FENCE;
  endfunction

  // quarters that one unit of a pool class takes
  static function int unsigned kind_quarters(int unsigned unit_class);
    case (kind_of(unit_class))
      KIND_QUARTER: return 1;
      KIND_HALF: return 2;
      KIND_LINE, KIND_LEAF_LINE: return 4;
      default: return 0;
    endcase
  endfunction

  // FREE_SELECT values of a pool, -1 where the pool has none
  static function int pool_class(int unsigned pool, int unsigned kind);
    if (pool < ROOT_POOL) return int'(STAGE_CLASSES * pool + kind);
    if (kind < KIND_LEAF_LINE) return int'(ROOT_CLASS + kind);
    return -1;
  endfunction

  static function int unsigned pool_lines(int unsigned pool);
    return pool < ROOT_POOL ? TB_STAGE_RUN_LINES : TB_ROOT_RUN_LINES;
  endfunction

  static function int unsigned pool_leaf_lines(int unsigned pool);
    return pool < ROOT_POOL ? TB_STAGE_LEAF_LINES : 0;
  endfunction

  static function string pool_name(int unsigned pool);
    if (pool < ROOT_POOL) return $sformatf("stage %0d pool", pool + 1);
    return "root pool";
  endfunction

  // units of a list class
  static function int unsigned list_units(int unsigned unit_class);
    if (unit_class < ROOT_CLASS)
      return unit_class % STAGE_CLASSES == KIND_FENCE ? TB_STAGE_FENCE_LINES : 0;
    if (unit_class == ROOT_FENCE_CLASS) return TB_ROOT_FENCE_LINES;
    if (unit_class == RECORD_CLASS) return RECORD_UNITS;
    return 0;
  endfunction

  // FREE_COUNT after initialization: every pool line whole and free, every list unit free
  static function int unsigned initial_free(int unsigned unit_class);
    int pool;
    pool = pool_of(unit_class);
    if (pool < 0) return list_units(unit_class);
    case (kind_of(unit_class))
      KIND_QUARTER: return 4 * pool_lines(pool);
      KIND_HALF: return 0;
      KIND_LINE: return pool_lines(pool) - pool_leaf_lines(pool);
      default: return pool_leaf_lines(pool);
    endcase
  endfunction

  static function string class_name(int unsigned unit_class);
    string kinds[STAGE_CLASSES] = '{"quarter", "half", "line", "leaf line", "fence"};
    if (unit_class < ROOT_CLASS)
      return $sformatf("stage %0d %s", unit_class / STAGE_CLASSES + 1,
                       kinds[unit_class%STAGE_CLASSES]);
    if (unit_class == ROOT_FENCE_CLASS) return "root fence";
    if (unit_class < RECORD_CLASS)
      return $sformatf("root %s", kinds[unit_class-ROOT_CLASS]);
    if (unit_class == RECORD_CLASS) return "record";
    return "none";
  endfunction

  // data bits of a line, check bits dropped
  function kl_tb_data_t line_data(kl_tb_memory_e memory, int unsigned unit, int unsigned line);
    kl_tb_raw_t raw;
    kl_tb_data_t data;
    int unsigned width;
    int unsigned code_w;
    width = tb_word_w(memory);
    code_w = kl_tb_image::codeword_w(memory);
    raw = backdoor.read_raw(int'(memory), int'(unit), int'(line));
    data = '0;
    for (int unsigned w = 0; w < tb_words(memory); w++) begin
      data |= kl_tb_data_t'((raw >> (w * code_w)) & ~(~kl_tb_raw_t'(0) << width)) << (w * width);
    end
    return data;
  endfunction

  // count a list unit once; returns 1 the first time
  local function bit take_unit(int unsigned unit_class, int unsigned unit, string where);
    longint unsigned key;
    if (unit >= list_units(unit_class)) begin
      faults.push_back($sformatf("%s: unit %0d beyond the %0d of class %0d (%s)", where, unit,
                                 list_units(unit_class), unit_class, class_name(unit_class)));
      return 0;
    end
    key = (longint'(1) << 62) | (longint'(unit_class) << 32) | longint'(unit);
    if (seen.exists(key)) return 0;
    seen[key] = 1;
    held[unit_class]++;
    return 1;
  endfunction

  // Count a node's quarters of a pool line once; returns 1 the first time. A node reached again
  // (shared by both banks) is not counted again, and one that covers a quarter of another node
  // is a fault.
  local function bit take_piece(int unsigned pool, int unsigned line, int unsigned first,
                                int unsigned quarters, int unsigned unit_class, string where);
    longint unsigned key;
    longint unsigned line_key;
    bit [3:0] bits;
    bit [3:0] mask;
    if (line >= pool_lines(pool)) begin
      faults.push_back($sformatf("%s: line %0d beyond the %0d lines of the %s", where, line,
                                 pool_lines(pool), pool_name(pool)));
      return 0;
    end
    bits = 4'(((1 << quarters) - 1) << first);
    key = (longint'(pool) << 40) | (longint'(line) << 8) | longint'(bits);
    if (seen.exists(key)) return 0;
    line_key = (longint'(pool) << 32) | longint'(line);
    mask = occupied.exists(line_key) ? occupied[line_key] : 4'b0000;
    if ((mask & bits) != 0) begin
      faults.push_back($sformatf("%s: quarters %04b of line %0d of the %s overlap quarters %04b of another node",
                                 where, bits, line, pool_name(pool), mask));
      return 0;
    end
    seen[key] = 1;
    occupied[line_key] = mask | bits;
    held_quarters[pool] += quarters;
    held[unit_class]++;
    return 1;
  endfunction

  // a whole run line of a pool, as a line node or under a fence node
  local function bit take_line(int unsigned pool, int unsigned line, string where);
    int unsigned kind;
    kind = line < pool_leaf_lines(pool) ? KIND_LEAF_LINE : KIND_LINE;
    return take_piece(pool, line, 0, 4, pool_class(pool, kind), where);
  endfunction

  // Free quarters, whole free lines of categories F and L and free aligned halves of partial
  // lines that the pool would show if every quarter not held here were free.
  function void free_shape(int unsigned pool, output int unsigned quarters,
                           output int unsigned whole, output int unsigned whole_leaf,
                           output int unsigned halves);
    bit [3:0] free;
    longint unsigned line_key;
    quarters = 0;
    whole = 0;
    whole_leaf = 0;
    halves = 0;
    for (int unsigned line = 0; line < pool_lines(pool); line++) begin
      line_key = (longint'(pool) << 32) | longint'(line);
      free = occupied.exists(line_key) ? ~occupied[line_key] : 4'b1111;
      quarters += $countones(free);
      if (free == 4'b1111) begin
        if (line < pool_leaf_lines(pool)) whole_leaf++;
        else whole++;
      end else begin
        halves += int'(free[1:0] == 2'b11) + int'(free[3:2] == 2'b11);
      end
    end
  endfunction

  local function void walk_node(int unsigned level, node_ptr_t node, bit family, string where);
    int unsigned stage;
    int unsigned pool;
    int unsigned base;
    int unsigned line;
    walk_fence_line_t fence;
    string here;
    stage = tb_level_stage(level);
    pool = stage - 1;
    base = STAGE_CLASSES * pool;
    line = node.line;
    here = $sformatf("%s > level %0d line %0d", where, level, line);
    case (node.format)
      FORMAT_QUARTER: begin
        if (!take_piece(pool, line, node.quarter, 1, base + KIND_QUARTER, here)) return;
        scan_run(level, line, 4 * node.quarter, 4, family, here);
      end
      FORMAT_HALF: begin
        if (node.quarter[0]) begin
          faults.push_back($sformatf("%s: half node at odd quarter %0d", here, node.quarter));
          return;
        end
        if (!take_piece(pool, line, node.quarter, 2, base + KIND_HALF, here)) return;
        scan_run(level, line, 4 * node.quarter, 8, family, here);
      end
      FORMAT_LINE: begin
        if (!take_line(pool, line, here)) return;
        scan_run(level, line, 0, ENTRIES_PER_LINE, family, here);
      end
      default: begin
        if (!take_unit(base + KIND_FENCE, line, here)) return;
        fence = walk_fence_line_t'(line_data(TB_WALK_FENCE, stage, line));
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (!fence.entry[j].valid) continue;
          if (take_line(pool, fence.entry[j].line, $sformatf("%s fence entry %0d", here, j)))
            scan_run(level, fence.entry[j].line, 0, ENTRIES_PER_LINE, family, here);
        end
      end
    endcase
  endfunction

  local function void scan_run(int unsigned level, int unsigned line, int unsigned first,
                               int unsigned count, bit family, string where);
    kl_tb_data_t data;
    walk_entry_t entry;
    data = line_data(TB_WALK_RUN, tb_level_stage(level), line);
    for (int unsigned i = first; i < first + count; i++) begin
      entry = walk_entry_t'(data[i*WALK_ENTRY_W+:WALK_ENTRY_W]);
      if (!(entry.kind inside {ENTRY_CHILD, ENTRY_CHILD_LEAF})) continue;
      if (level >= (family == FAMILY_IPV4 ? 2 : TB_LEVELS)) begin
        faults.push_back($sformatf("%s: child below the last level", where));
        continue;
      end
      walk_node(level + 1, node_ptr_t'(entry.payload), family, where);
    end
  endfunction

  local function void walk_root(node_ptr_t node, bit family, string where);
    int unsigned line;
    root_fence_line_t fence;
    string here;
    line = node.line;
    here = $sformatf("%s > root line %0d", where, line);
    case (node.format)
      FORMAT_QUARTER: begin
        if (!take_piece(ROOT_POOL, line, node.quarter, 1, ROOT_CLASS + KIND_QUARTER, here)) return;
        scan_root_run(line, 4 * node.quarter, 4, family, here);
      end
      FORMAT_HALF: begin
        if (node.quarter[0]) begin
          faults.push_back($sformatf("%s: half root at odd quarter %0d", here, node.quarter));
          return;
        end
        if (!take_piece(ROOT_POOL, line, node.quarter, 2, ROOT_CLASS + KIND_HALF, here)) return;
        scan_root_run(line, 4 * node.quarter, 8, family, here);
      end
      FORMAT_LINE: begin
        if (!take_line(ROOT_POOL, line, here)) return;
        scan_root_run(line, 0, ENTRIES_PER_LINE, family, here);
      end
      default: begin
        if (!take_unit(ROOT_FENCE_CLASS, line, here)) return;
        fence = root_fence_line_t'(line_data(TB_ROOT_FENCE, 0, line));
        for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
          if (!fence.entry[j].valid) continue;
          if (take_line(ROOT_POOL, fence.entry[j].line, $sformatf("%s fence entry %0d", here, j)))
            scan_root_run(fence.entry[j].line, 0, ENTRIES_PER_LINE, family, here);
        end
      end
    endcase
  endfunction

  local function void scan_root_run(int unsigned line, int unsigned first, int unsigned count,
                                    bit family, string where);
    kl_tb_data_t data;
    root_entry_t entry;
    data = line_data(TB_ROOT_RUN, 0, line);
    for (int unsigned i = first; i < first + count; i++) begin
      entry = root_entry_t'(data[i*ROOT_ENTRY_W+:ROOT_ENTRY_W]);
      if (entry.kind != ROOT_EMPTY && entry.child_mode == CHILD_REPLACE)
        walk_node(1, entry.child, family, where);
    end
  endfunction

  // A chain entry is a class and an alloc_unit_t: the node pointer of a piece, line or fence
  // line. A run line is counted by itself. Record numbers never go on a chain.
  // a pool class's unit is {line, quarter} of its node, a list class's unit its number
  local function void take_chain_unit(int unsigned unit_class, int unsigned unit, string where);
    node_ptr_t pointer;
    int pool;
    pointer = '0;
    pointer.line = LINE_W'(unit >> 2);
    pointer.quarter = 2'(unit);
    pool = pool_of(unit_class);
    if (unit_class >= RECORD_CLASS) begin
      faults.push_back($sformatf("%s: class %0d on a chain", where, unit_class));
      return;
    end
    if (pool < 0) begin
      void'(take_unit(unit_class, unit, where));
      return;
    end
    case (kind_of(unit_class))
      KIND_QUARTER:
      void'(take_piece(pool, pointer.line, pointer.quarter, 1, unit_class, where));
      KIND_HALF: begin
        if (pointer.quarter[0])
          faults.push_back($sformatf("%s: half at odd quarter %0d", where, pointer.quarter));
        else void'(take_piece(pool, pointer.line, pointer.quarter, 2, unit_class, where));
      end
      default: void'(take_line(pool, pointer.line, where));
    endcase
  endfunction

  // count every unit held now
  function void count();
    descriptor_t descriptor;
    direct_entry_t entry;
    bit [31:0] link;
    int unsigned head;
    int unsigned level;
    string where;
    foreach (held[c]) held[c] = 0;
    foreach (held_quarters[p]) held_quarters[p] = 0;
    seen.delete();
    occupied.delete();
    faults.delete();
    on_chains = 0;
    foreach (direct_used[i]) direct_used[i] = 0;

    // descriptors of both banks
    for (int unsigned line = 0; line < 2 * NUM_DESCRIPTORS; line++) begin
      descriptor = descriptor_t'(line_data(TB_DESCRIPTOR, 0, line)[DESCRIPTOR_W-1:0]);
      where = $sformatf("bank %0d vrf %0d family %0d", line >> (VRF_W + 1),
                        (line >> 1) % NUM_VRF, line % 2);
      if (descriptor.direct) begin
        direct_used[descriptor.direct_index] = 1;
        direct_family[descriptor.direct_index] = line[0];
      end
      if (descriptor.root_valid) walk_root(descriptor.root, line[0], where);
    end

    // direct roots in use
    foreach (direct_used[r]) begin
      if (!direct_used[r]) continue;
      for (int unsigned e = 0; e < DIRECT_ENTRIES; e++) begin
        entry = direct_entry_t'(line_data(TB_DIRECT, r, e)[DIRECT_ENTRY_W-1:0]);
        if (entry.child_valid)
          walk_node(1, entry.child, direct_family[r], $sformatf("direct root %0d entry %0d", r, e));
      end
    end

    // open transaction chains
    for (int unsigned chain = 0; chain < CHAINS; chain++) begin
      if (!backdoor.chain_open(chain)) continue;
      head = backdoor.chain_head(chain);
      level = backdoor.chain_level(chain);
      for (int unsigned i = 0; i < level; i++) begin
        link = 32'(backdoor.chain_entry(int'(chain * CHAIN_DEPTH + (head + i) % CHAIN_DEPTH)));
        on_chains++;
        take_chain_unit(int'(link >> UNIT_W), int'(link) & ((1 << UNIT_W) - 1),
                        $sformatf("chain %0d entry %0d", chain, i));
      end
    end
  endfunction

endclass
