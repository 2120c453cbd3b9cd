// Units held by the tables, counted from the node memories: every unit reachable from a
// descriptor of either bank, through root nodes, direct entries and walk nodes, and every unit on
// an open transaction chain. Record numbers live in host memory and are not counted.
class kl_tb_unit_audit;

  localparam int unsigned CLASSES = 45;
  localparam int unsigned STAGE_CLASSES = 5;
  localparam int unsigned ROOT_CLASS = STAGE_CLASSES * NUM_WALK_STAGES;
  localparam int unsigned RECORD_CLASS = ROOT_CLASS + 4;
  localparam int unsigned KIND_QUARTER = 0;
  localparam int unsigned KIND_HALF = 1;
  localparam int unsigned KIND_LINE = 2;
  localparam int unsigned KIND_LEAF_LINE = 3;
  localparam int unsigned KIND_FENCE = 4;
  localparam int unsigned CHAINS = 4;
  localparam int unsigned CHAIN_DEPTH = 256;
  localparam int unsigned UNIT_W = kl_update_pkg::UNIT_W;

  // record numbers below 6,144 are fixed, the rest of the 524,288 are allocated
  localparam int unsigned RECORD_UNITS = 524288 - 6144;

  virtual kl_tb_backdoor_if backdoor;

  int unsigned held[CLASSES];
  int unsigned on_chains;
  bit seen[longint unsigned];
  bit direct_used[NUM_DIRECT_ROOTS];
  bit direct_family[NUM_DIRECT_ROOTS];
  string faults[$];

  function new(virtual kl_tb_backdoor_if backdoor);
    this.backdoor = backdoor;
  endfunction

  // run lines split as leaf-backed, an eighth of the rest quarters, a quarter halves, then lines
  static function int unsigned quarter_lines(int unsigned run_lines, int unsigned leaf_lines);
    return (run_lines - leaf_lines) / 8;
  endfunction

  static function int unsigned half_lines(int unsigned run_lines, int unsigned leaf_lines);
    return (run_lines - leaf_lines) / 4;
  endfunction

  static function int unsigned split_capacity(int unsigned run_lines, int unsigned leaf_lines,
                                              int unsigned fence_lines, int unsigned kind);
    int unsigned quarters;
    int unsigned halves;
    quarters = quarter_lines(run_lines, leaf_lines);
    halves = half_lines(run_lines, leaf_lines);
    case (kind)
      KIND_QUARTER: return 4 * quarters;
      KIND_HALF: return 2 * halves;
      KIND_LINE: return run_lines - leaf_lines - quarters - halves;
      KIND_LEAF_LINE: return leaf_lines;
      default: return fence_lines;
    endcase
  endfunction

  static function int unsigned capacity(int unsigned unit_class);
    if (unit_class < ROOT_CLASS)
      return split_capacity(TB_STAGE_RUN_LINES, TB_STAGE_LEAF_LINES, TB_STAGE_FENCE_LINES,
                            unit_class % STAGE_CLASSES);
    case (unit_class - ROOT_CLASS)
      0: return split_capacity(TB_ROOT_RUN_LINES, 0, TB_ROOT_FENCE_LINES, KIND_QUARTER);
      1: return split_capacity(TB_ROOT_RUN_LINES, 0, TB_ROOT_FENCE_LINES, KIND_HALF);
      2: return split_capacity(TB_ROOT_RUN_LINES, 0, TB_ROOT_FENCE_LINES, KIND_LINE);
      3: return TB_ROOT_FENCE_LINES;
      default: return 0;
    endcase
  endfunction

  static function string class_name(int unsigned unit_class);
    string kinds[STAGE_CLASSES] = '{"quarter", "half", "line", "leaf line", "fence"};
    if (unit_class < ROOT_CLASS)
      return $sformatf("stage %0d %s", unit_class / STAGE_CLASSES + 1,
                       kinds[unit_class%STAGE_CLASSES]);
    if (unit_class == ROOT_CLASS + 3) return "root fence";
    if (unit_class < RECORD_CLASS)
      return $sformatf("root %s", kinds[unit_class-ROOT_CLASS]);
    return "record";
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

  // count a unit once; returns 1 the first time
  local function bit take(int unsigned unit_class, int unsigned unit, string where);
    longint unsigned key;
    if (unit >= capacity(unit_class)) begin
      faults.push_back($sformatf("%s: unit %0d beyond the %0d of class %0d (%s)", where, unit,
                                 capacity(unit_class), unit_class, class_name(unit_class)));
      return 0;
    end
    key = (longint'(unit_class) << 32) | longint'(unit);
    if (seen.exists(key)) return 0;
    seen[key] = 1;
    held[unit_class]++;
    return 1;
  endfunction

  // a whole run line of a walk stage, leaf-backed or from the line class
  local function bit take_stage_line(int unsigned stage, int unsigned line, string where);
    int unsigned first_line;
    int unsigned base;
    base = STAGE_CLASSES * (stage - 1);
    if (line < TB_STAGE_LEAF_LINES) return take(base + KIND_LEAF_LINE, line, where);
    first_line = TB_STAGE_LEAF_LINES + quarter_lines(TB_STAGE_RUN_LINES, TB_STAGE_LEAF_LINES) +
        half_lines(TB_STAGE_RUN_LINES, TB_STAGE_LEAF_LINES);
    if (line < first_line) begin
      faults.push_back($sformatf("%s: whole run line %0d of stage %0d lies in the quarter or half lines",
                                 where, line, stage));
      return 0;
    end
    return take(base + KIND_LINE, line - first_line, where);
  endfunction

  local function void walk_node(int unsigned level, node_ptr_t node, bit family, string where);
    int unsigned stage;
    int unsigned base;
    int unsigned leaf;
    int unsigned quarters;
    int unsigned halves;
    int unsigned first;
    int unsigned count;
    int unsigned line;
    walk_fence_line_t fence;
    string here;
    stage = tb_level_stage(level);
    base = STAGE_CLASSES * (stage - 1);
    leaf = TB_STAGE_LEAF_LINES;
    quarters = quarter_lines(TB_STAGE_RUN_LINES, leaf);
    halves = half_lines(TB_STAGE_RUN_LINES, leaf);
    line = node.line;
    here = $sformatf("%s > level %0d line %0d", where, level, line);
    if (line >= TB_STAGE_RUN_LINES && node.format != FORMAT_FENCE) begin
      faults.push_back($sformatf("%s: run line beyond the memory", here));
      return;
    end
    case (node.format)
      FORMAT_QUARTER: begin
        if (line < leaf || line >= leaf + quarters) begin
          faults.push_back($sformatf("%s: quarter node outside the quarter lines", here));
          return;
        end
        if (!take(base + KIND_QUARTER, 4 * (line - leaf) + node.quarter, here)) return;
        scan_run(level, line, 4 * node.quarter, 4, family, here);
      end
      FORMAT_HALF: begin
        if (line < leaf + quarters || line >= leaf + quarters + halves || node.quarter[0]) begin
          faults.push_back($sformatf("%s: half node outside the half lines", here));
          return;
        end
        if (!take(base + KIND_HALF, 2 * (line - leaf - quarters) + node.quarter[1], here)) return;
        scan_run(level, line, 4 * node.quarter, 8, family, here);
      end
      FORMAT_LINE: begin
        if (!take_stage_line(stage, line, here)) return;
        scan_run(level, line, 0, ENTRIES_PER_LINE, family, here);
      end
      default: begin
        if (line >= TB_STAGE_FENCE_LINES) begin
          faults.push_back($sformatf("%s: fence line beyond the memory", here));
          return;
        end
        if (!take(base + KIND_FENCE, line, here)) return;
        fence = walk_fence_line_t'(line_data(TB_WALK_FENCE, stage, line));
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (!fence.entry[j].valid) continue;
          if (fence.entry[j].line >= TB_STAGE_RUN_LINES) begin
            faults.push_back($sformatf("%s: fence entry %0d beyond the run lines", here, j));
            continue;
          end
          if (take_stage_line(stage, fence.entry[j].line, here))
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

  // a whole run line of the root node memory
  local function bit take_root_line(int unsigned line, string where);
    int unsigned first_line;
    first_line = quarter_lines(TB_ROOT_RUN_LINES, 0) + half_lines(TB_ROOT_RUN_LINES, 0);
    if (line < first_line || line >= TB_ROOT_RUN_LINES) begin
      faults.push_back($sformatf("%s: root run line %0d outside the whole lines", where, line));
      return 0;
    end
    return take(ROOT_CLASS + KIND_LINE, line - first_line, where);
  endfunction

  local function void walk_root(node_ptr_t node, bit family, string where);
    int unsigned quarters;
    int unsigned halves;
    int unsigned line;
    root_fence_line_t fence;
    string here;
    quarters = quarter_lines(TB_ROOT_RUN_LINES, 0);
    halves = half_lines(TB_ROOT_RUN_LINES, 0);
    line = node.line;
    here = $sformatf("%s > root line %0d", where, line);
    case (node.format)
      FORMAT_QUARTER: begin
        if (line >= quarters) begin
          faults.push_back($sformatf("%s: quarter root outside the quarter lines", here));
          return;
        end
        if (!take(ROOT_CLASS + KIND_QUARTER, 4 * line + node.quarter, here)) return;
        scan_root_run(line, 4 * node.quarter, 4, family, here);
      end
      FORMAT_HALF: begin
        if (line < quarters || line >= quarters + halves || node.quarter[0]) begin
          faults.push_back($sformatf("%s: half root outside the half lines", here));
          return;
        end
        if (!take(ROOT_CLASS + KIND_HALF, 2 * (line - quarters) + node.quarter[1], here)) return;
        scan_root_run(line, 4 * node.quarter, 8, family, here);
      end
      FORMAT_LINE: begin
        if (!take_root_line(line, here)) return;
        scan_root_run(line, 0, ENTRIES_PER_LINE, family, here);
      end
      default: begin
        if (line >= TB_ROOT_FENCE_LINES) begin
          faults.push_back($sformatf("%s: root fence line beyond the memory", here));
          return;
        end
        if (!take(ROOT_CLASS + 3, line, here)) return;
        fence = root_fence_line_t'(line_data(TB_ROOT_FENCE, 0, line));
        for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
          if (!fence.entry[j].valid) continue;
          if (take_root_line(fence.entry[j].line, here))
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

  // count every unit held now
  function void count();
    descriptor_t descriptor;
    direct_entry_t entry;
    bit [31:0] link;
    int unsigned head;
    int unsigned level;
    string where;
    foreach (held[c]) held[c] = 0;
    seen.delete();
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
        void'(take(int'(link >> UNIT_W), int'(link) & ((1 << UNIT_W) - 1),
                   $sformatf("chain %0d entry %0d", chain, i)));
      end
    end
  endfunction

endclass
