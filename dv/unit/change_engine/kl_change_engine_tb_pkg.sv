package kl_change_engine_tb_pkg;
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;

  // sizes of the testbench build, shared with the top
  localparam int unsigned TB_FENCE_LINES = 512;
  localparam int unsigned TB_RUN_LINES = 4096;
  localparam int unsigned TB_LEAF_LINES = 512;
  localparam int unsigned TB_RECORD_UNITS = 2048;
  localparam int unsigned TB_SLOTS = 32;
  localparam int unsigned TB_HOLDS_PER_CONTEXT = 3;

  typedef bit [511:0] line_t;
  typedef bit [127:0] beat_t;

  // run-line split and unit numbering, written from the specification
  class kl_ce_geometry;
    static function int unsigned quarter_lines();
      return (TB_RUN_LINES - TB_LEAF_LINES) / 8;
    endfunction

    static function int unsigned half_lines();
      return (TB_RUN_LINES - TB_LEAF_LINES) / 4;
    endfunction

    static function int unsigned capacity(int unsigned class_index);
      int unsigned kind;
      if (class_index == CLASS_RECORD) return TB_RECORD_UNITS;
      if (class_index >= STAGE_CLASSES * NUM_WALK_STAGES) return 16;
      kind = class_index % STAGE_CLASSES;
      case (kind)
        0: return 4 * quarter_lines();
        1: return 2 * half_lines();
        2: return TB_RUN_LINES - TB_LEAF_LINES - quarter_lines() - half_lines();
        3: return TB_LEAF_LINES;
        default: return TB_FENCE_LINES;
      endcase
    endfunction

    // A run-line unit is {line, quarter} of its node, zero-extended, and a fence line's unit is
    // its line. The model hands out each class from its own lines, which the pool allows.
    static function int unsigned quarter_base();
      return TB_LEAF_LINES;
    endfunction

    static function int unsigned half_base();
      return quarter_base() + quarter_lines();
    endfunction

    static function int unsigned line_base();
      return half_base() + half_lines();
    endfunction

    // units of each walk class that an add at issue leaves to deletes: one level's worth
    static function int unsigned delete_reserve(int unsigned kind);
      return ((kind == 2) || (kind == 3)) ? 16 : 1;
    endfunction

    // unit number u of a class, in the order the model hands them out
    static function int unsigned nth_unit(int unsigned class_index, int unsigned u);
      if ((class_index == CLASS_RECORD) || (class_index >= STAGE_CLASSES * NUM_WALK_STAGES) ||
          (class_index % STAGE_CLASSES == 4)) begin
        return u;
      end
      case (class_index % STAGE_CLASSES)
        0: return 4 * (quarter_base() + u / 4) + u % 4;
        1: return 4 * (half_base() + u / 2) + 2 * (u % 2);
        2: return 4 * (line_base() + u);
        default: return 4 * u;
      endcase
    endfunction

    // the unit that owns quarter q of run line n
    static function void run_owner(int unsigned line, int unsigned quarter,
                                   output int unsigned kind, output int unsigned unit);
      if (line < quarter_base()) begin
        kind = 3;
        unit = 4 * line;
      end else if (line < half_base()) begin
        kind = 0;
        unit = 4 * line + quarter;
      end else if (line < line_base()) begin
        kind = 1;
        unit = 4 * line + 2 * (quarter / 2);
      end else begin
        kind = 2;
        unit = 4 * line;
      end
    endfunction
  endclass

  // every line of every stage memory the engine reaches
  class kl_ce_image;
    line_t lines[bit [31:0]];

    function bit [31:0] key(int unsigned memory, int unsigned addr);
      return {8'(memory), 24'(addr)};
    endfunction

    function line_t read(int unsigned memory, int unsigned addr);
      if (lines.exists(key(memory, addr))) return lines[key(memory, addr)];
      return '0;
    endfunction

    function void write(int unsigned memory, int unsigned addr, line_t data, bit [3:0] mask,
                        bit leaf);
      line_t line;
      line = read(memory, addr);
      for (int unsigned w = 0; w < 4; w++) begin
        if (!mask[w]) continue;
        if (leaf) line[84*w+:84] = data[84*w+:84];
        else line[128*w+:128] = data[128*w+:128];
      end
      lines[key(memory, addr)] = line;
    endfunction
  endclass

  // longest match of one address from the node formats of the specification
  class kl_ce_walker;
    kl_ce_image image;

    function new(kl_ce_image image);
      this.image = image;
    endfunction

    static function walk_entry_t entry_of(line_t line, int unsigned index);
      return walk_entry_t'(line[32*index+:32]);
    endfunction

    function void take_leaf(walk_leaf_t leaf, int unsigned base, ref best_match_t best);
      best.valid  = 1'b1;
      best.result = leaf.result;
      best.length = LENGTH_W'(base + leaf.rel_length);
    endfunction

    // one stage: returns whether the walk continues, with the child pointer
    function bit stage(int unsigned k, int unsigned base, node_ptr_t node, bit [7:0] key_byte,
                       ref best_match_t best, output node_ptr_t child, ref string errors[$]);
      line_t run;
      int unsigned first;
      int unsigned count;
      int unsigned run_line_number;
      int selected;
      walk_entry_t entry;
      child = '0;
      if (node.format == FORMAT_FENCE) begin
        walk_fence_line_t fence;
        int fence_selected;
        fence = walk_fence_line_t'(image.read(SLOT_MEM_WALK_FENCE_1 + 2 * (k - 1), node.line));
        if (fence.header.valid) take_leaf(fence.header.leaf, base, best);
        fence_selected = -1;
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (fence.entry[j].valid && (fence.entry[j].boundary <= key_byte)) fence_selected = j;
        end
        if (fence_selected < 0) return 1'b0;
        run_line_number = fence.entry[fence_selected].line;
        first = 0;
        count = 16;
      end else begin
        run_line_number = node.line;
        first = 4 * node.quarter;
        count = (node.format == FORMAT_QUARTER) ? 4 : (node.format == FORMAT_HALF) ? 8 : 16;
        if ((node.format == FORMAT_HALF) && node.quarter[0])
          errors.push_back("half node at odd quarter");
      end
      run = image.read(SLOT_MEM_WALK_RUN_1 + 2 * (k - 1), run_line_number);
      if (node.format != FORMAT_FENCE) begin
        entry = entry_of(run, first);
        if (entry.kind == ENTRY_HEADER) take_leaf(walk_leaf_t'(entry.payload), base, best);
      end
      selected = -1;
      for (int unsigned i = first; i < first + count; i++) begin
        entry = entry_of(run, i);
        if ((entry.kind == ENTRY_EMPTY) || (entry.kind == ENTRY_ATTACHED) ||
            (entry.kind == ENTRY_HEADER)) begin
          continue;
        end
        if (entry.boundary <= key_byte) selected = i;
      end
      if (selected < 0) return 1'b0;
      entry = entry_of(run, selected);
      case (entry.kind)
        ENTRY_NO_MATCH: return 1'b0;
        ENTRY_LEAF: begin
          take_leaf(walk_leaf_t'(entry.payload), base, best);
          return 1'b0;
        end
        ENTRY_CHILD: begin
          if (selected > int'(first)) begin
            walk_entry_t below;
            below = entry_of(run, selected - 1);
            if ((below.kind == ENTRY_ATTACHED) && (below.boundary == entry.boundary)) begin
              take_leaf(walk_leaf_t'(below.payload), base, best);
            end
          end
          child = node_ptr_t'(entry.payload);
          return 1'b1;
        end
        ENTRY_CHILD_LEAF: begin
          line_t leaves;
          if (node.format != FORMAT_FENCE) errors.push_back("child with leaf outside a fence node");
          leaves = image.read(SLOT_MEM_WALK_LEAF_1 + (k - 1), run_line_number);
          take_leaf(walk_leaf_t'(leaves[21*selected+:21]), base, best);
          child = node_ptr_t'(entry.payload);
          return 1'b1;
        end
        default: begin
          errors.push_back($sformatf("stage %0d selects entry kind %0d", k, entry.kind));
          return 1'b0;
        end
      endcase
    endfunction

    function void dump(int unsigned k, node_ptr_t node);
      line_t lines[$];
      $display("  stage %0d node format %0d line %0d quarter %0d", k, node.format, node.line,
               node.quarter);
      if (node.format == FORMAT_FENCE) begin
        walk_fence_line_t fence;
        fence = walk_fence_line_t'(image.read(SLOT_MEM_WALK_FENCE_1 + 2 * (k - 1), node.line));
        $display("  header %0d %h", fence.header.valid, fence.header.leaf);
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (!fence.entry[j].valid) continue;
          $display("  fence %0d boundary %h line %0d", j, fence.entry[j].boundary,
                   fence.entry[j].line);
          lines.push_back(image.read(SLOT_MEM_WALK_RUN_1 + 2 * (k - 1), fence.entry[j].line));
        end
      end else begin
        lines.push_back(image.read(SLOT_MEM_WALK_RUN_1 + 2 * (k - 1), node.line));
      end
      foreach (lines[l]) begin
        for (int unsigned i = 0; i < 16; i++) begin
          walk_entry_t entry;
          entry = entry_of(lines[l], i);
          $display("  line %0d entry %0d: boundary %h kind %0d payload %h", l, i, entry.boundary,
                   entry.kind, entry.payload);
        end
      end
    endfunction

    // a whole walk below the root: pass-1 levels on stages 1 to 8, pass-2 levels on stages 1 to 6
    function best_match_t walk(bit family, node_ptr_t node, bit [127:0] address,
                               ref string errors[$]);
      best_match_t best;
      node_ptr_t   child;
      int unsigned last;
      best = '0;
      last = family ? 14 : 2;
      for (int unsigned level = 1; level <= last; level++) begin
        int unsigned k;
        k = (level > 8) ? level - 8 : level;
        if (!stage(
                k, 16 + 8 * (level - 1), node, address[119-8*level-:8], best, child, errors
            )) begin
          return best;
        end
        node = child;
      end
      errors.push_back("a walk continues past its last level");
      return best;
    endfunction

    // units of a node and of every node below it
    function void tree_units(node_ptr_t root, ref int unsigned list[$]);
      node_ptr_t   nodes [$];
      int unsigned levels[$];
      nodes.push_back(root);
      levels.push_back(1);
      while (nodes.size() != 0) begin
        node_ptr_t   node;
        node_ptr_t   below [$];
        int unsigned level;
        int unsigned k;
        node = nodes.pop_front();
        level = levels.pop_front();
        k = (level > 8) ? level - 8 : level;
        node_units(k, node, list);
        children(k, node, below);
        foreach (below[i]) begin
          nodes.push_back(below[i]);
          levels.push_back(level + 1);
        end
      end
    endfunction

    // units of a node, to account for every allocated unit
    function void node_units(int unsigned k, node_ptr_t node, ref int unsigned list[$]);
      int unsigned kind;
      int unsigned unit;
      int unsigned class_base;
      class_base = STAGE_CLASSES * (k - 1);
      if (node.format == FORMAT_FENCE) begin
        walk_fence_line_t fence;
        list.push_back((class_base + 4) << 20 | node.line);
        fence = walk_fence_line_t'(image.read(SLOT_MEM_WALK_FENCE_1 + 2 * (k - 1), node.line));
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (!fence.entry[j].valid) continue;
          kl_ce_geometry::run_owner(fence.entry[j].line, 0, kind, unit);
          list.push_back((class_base + kind) << 20 | unit);
        end
      end else begin
        kl_ce_geometry::run_owner(node.line, node.quarter, kind, unit);
        list.push_back((class_base + kind) << 20 | unit);
      end
    endfunction

    // child pointers of a node, in address order
    function void children(int unsigned k, node_ptr_t node, ref node_ptr_t list[$]);
      line_t lines[$];
      int unsigned first;
      int unsigned count;
      lines.delete();
      if (node.format == FORMAT_FENCE) begin
        walk_fence_line_t fence;
        fence = walk_fence_line_t'(image.read(SLOT_MEM_WALK_FENCE_1 + 2 * (k - 1), node.line));
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (fence.entry[j].valid) begin
            lines.push_back(image.read(SLOT_MEM_WALK_RUN_1 + 2 * (k - 1), fence.entry[j].line));
          end
        end
        first = 0;
        count = 16;
      end else begin
        lines.push_back(image.read(SLOT_MEM_WALK_RUN_1 + 2 * (k - 1), node.line));
        first = 4 * node.quarter;
        count = (node.format == FORMAT_QUARTER) ? 4 : (node.format == FORMAT_HALF) ? 8 : 16;
      end
      foreach (lines[l]) begin
        for (int unsigned i = first; i < first + count; i++) begin
          walk_entry_t entry;
          entry = entry_of(lines[l], i);
          if ((entry.kind == ENTRY_CHILD) || (entry.kind == ENTRY_CHILD_LEAF)) begin
            list.push_back(node_ptr_t'(entry.payload));
          end
        end
      end
    endfunction
  endclass

  // route sets of the change model, both families
  class kl_ce_routes;
    result_t routes[bit [159:0]];

    static function bit [127:0] mask(bit [127:0] address, int unsigned length);
      return address & ~({128{1'b1}} >> length);
    endfunction

    static function bit [159:0] key(bit family, bit [VRF_W-1:0] vrf, bit [7:0] length,
                                    bit [127:0] address);
      return {11'(family), 13'(vrf), 8'(length), address};
    endfunction

    function bit present(bit family, bit [VRF_W-1:0] vrf, bit [7:0] length, bit [127:0] address);
      return routes.exists(key(family, vrf, length, address));
    endfunction

    // longest match of lengths 17 to 32 for every IPv4 address of a /16
    function void expected(bit [VRF_W-1:0] vrf, bit [15:0] slash16, ref best_match_t paint[]);
      paint = new[65536];
      foreach (paint[i]) paint[i] = '0;
      for (int unsigned length = 17; length <= 32; length++) begin
        foreach (routes[k]) begin
          bit [127:0] address;
          int unsigned span;
          int unsigned low;
          if ((k[159:149] != 11'(FAMILY_IPV4)) || (k[148:136] != 13'(vrf)) ||
              (k[135:128] != 8'(length))) begin
            continue;
          end
          address = k[127:0];
          if (address[127:112] != slash16) continue;
          span = 1 << (32 - length);
          low  = address[111:96];
          for (int unsigned a = low; a < low + span; a++) begin
            paint[a].valid  = 1'b1;
            paint[a].result = routes[k];
            paint[a].length = LENGTH_W'(length);
          end
        end
      end
    endfunction

    // longest match of lengths 17 and above for one address
    function best_match_t longest(bit family, bit [VRF_W-1:0] vrf, bit [127:0] address);
      best_match_t best;
      best = '0;
      for (int l = family ? 128 : 32; l >= 17; l--) begin
        if (present(family, vrf, 8'(l), mask(address, l))) begin
          best.valid  = 1'b1;
          best.result = routes[key(family, vrf, 8'(l), mask(address, l))];
          best.length = LENGTH_W'(l);
          return best;
        end
      end
      return best;
    endfunction

    // prefixes of one vrf, family and /16 with lengths above 16
    function void under(bit family, bit [VRF_W-1:0] vrf, bit [15:0] slash16,
                        ref bit [127:0] list[$], ref int unsigned lengths[$]);
      foreach (routes[k]) begin
        if ((k[159:149] == 11'(family)) && (k[148:136] == 13'(vrf)) && (k[135:128] > 16) &&
            (k[127:112] == slash16)) begin
          list.push_back(k[127:0]);
          lengths.push_back(k[135:128]);
        end
      end
    endfunction

    // longest present prefix shorter than the given one that covers it, lengths 1 to 16
    function bit shorter(bit family, bit [VRF_W-1:0] vrf, bit [7:0] length, bit [127:0] address,
                         output result_t result, output int unsigned found);
      for (int l = int'(length) - 1; l >= 1; l--) begin
        if (present(family, vrf, 8'(l), mask(address, l))) begin
          result = routes[key(family, vrf, 8'(l), mask(address, l))];
          found  = l;
          return 1'b1;
        end
      end
      result = '0;
      found  = 0;
      return 1'b0;
    endfunction
  endclass

  // test knobs
  class kl_ce_config;
    int unsigned seed;
    int unsigned changes;
    int unsigned host_error_per_mille;
    int unsigned publisher_capacity_per_mille;
    int unsigned ready_percent;
    int unsigned max_host_latency;
    int unsigned slash16_count;
    int unsigned vrfs;
    int unsigned root_percent;
    int unsigned staged_percent;
    int unsigned ancestor_error_percent;
    longint cut_after;
    int unsigned walk_units;
    int unsigned ipv6_percent;
    int unsigned delete_refuse_percent;
    int unsigned delete_retry_percent;
  endclass

  typedef struct {
    longint due;
    record_status_e status;
    int unsigned slot;
    int unsigned beat;
    beat_t data;
    bit last;
  } record_reply_t;

  typedef struct {
    longint due;
    int unsigned tag;
    line_t data;
    bit [3:0] error;
  } ancestor_reply_t;

  typedef struct {
    longint due;
    int unsigned context_index;
    status_e status;
    root_edit_t edit;
  } edit_reply_t;

  typedef struct {
    longint due;
    int unsigned class_index;
    int unsigned unit;
  } deferred_t;

  // behavioural models of the engine's neighbours, the change source and the checks
  class kl_ce_env;
    virtual kl_change_engine_if vif;
    kl_ce_config knobs;
    kl_ce_image image;
    kl_ce_walker walker;
    kl_ce_routes routes;
    string errors[$];
    longint now;

    // allocator
    int unsigned free_units[NUM_CLASSES][$];
    bit allocated[NUM_CLASSES][int unsigned];
    int unsigned reserved[NUM_CLASSES];
    deferred_t deferred[$];
    int answer;
    int unsigned reserve_waits;
    int unsigned reserve_grants;

    // record agent
    beat_t records[int unsigned][int unsigned];
    bit client_busy[CONTEXTS];
    record_reply_t client_replies[CONTEXTS][$];
    int unsigned slot_record[TB_SLOTS];
    int unsigned slot_holds[TB_SLOTS];
    int unsigned client_holds[CONTEXTS];
    int unsigned max_client_holds;
    int unsigned record_reads;
    int unsigned record_writes;

    // scheduler
    ancestor_reply_t ancestor_replies[$];
    int unsigned node_writes;
    int unsigned ancestor_errors;

    // publisher
    edit_reply_t edits[$];
    node_ptr_t stage1[bit [31:0]];
    bit edit_failed[CONTEXTS];
    bit host_failed[CONTEXTS];
    bit reserve_failed[CONTEXTS];
    int unsigned reserve_refusals;
    int unsigned delete_asks;
    int unsigned edit_retries;
    int unsigned delete_refusals;

    // changes
    change_t running[CONTEXTS];
    bit context_used[CONTEXTS];
    change_t next_change;
    bit next_valid;
    bit next_aside;
    change_t aside[$];
    int unsigned set_aside;
    int unsigned issued;
    int unsigned completed;
    int unsigned status_count[16];
    int unsigned checks;
    longint busy_cycles;
    bit [15:0] slash16s[$];
    change_t script[$];

    function new(virtual kl_change_engine_if vif, kl_ce_config knobs);
      this.vif = vif;
      this.knobs = knobs;
      image = new();
      walker = new(image);
      routes = new();
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        int unsigned count;
        count = kl_ce_geometry::capacity(c);
        // a tight test leaves only some units of every walk class to the engine
        if ((knobs.walk_units != 0) && (c < STAGE_CLASSES * NUM_WALK_STAGES) &&
            (count > knobs.walk_units)) begin
          count = knobs.walk_units;
        end
        for (int unsigned u = 0; u < count; u++) begin
          free_units[c].push_back(kl_ce_geometry::nth_unit(c, u));
        end
        reserved[c] = 0;
      end
      answer = -1;
      foreach (slot_holds[s]) slot_holds[s] = 0;
      foreach (client_holds[k]) client_holds[k] = 0;
      for (int unsigned i = 0; i < knobs.slash16_count; i++) slash16s.push_back(16'($urandom));
    endfunction

    function bit chance(int unsigned percent);
      return $urandom_range(0, 99) < percent;
    endfunction

    function void error(string text);
      if (errors.size() < 20) $display("[%0d] error: %s", now, text);
      errors.push_back(text);
    endfunction

    // ------------------------------------------------------------ change source
    function change_t scripted_add(bit [31:0] address, bit [7:0] length, result_t result);
      change_t change;
      change = '0;
      change.opcode = OP_ROUTE_ADD;
      change.vrf = VRF_W'(1);
      change.family = FAMILY_IPV4;
      change.length = length;
      change.address = {address & ~(32'hffff_ffff >> length), 96'd0};
      change.result = result;
      return change;
    endfunction

    // A /17 under nine /32s makes a stage-1 fence node of one leaf-backed run line. The last add
    // changes one stage-2 cluster, so that run line is copied with its leaf line.
    function void leaf_copy_script();
      bit [15:0] slash16;
      slash16 = slash16s[0];
      script.push_back(scripted_add({slash16, 16'h0000}, 17, result_t'(17'h0a017)));
      for (int unsigned b = 0; b < 9; b++) begin
        script.push_back(scripted_add({slash16, 8'(b), 8'h01}, 32, result_t'(17'h0b000 + b)));
      end
      script.push_back(scripted_add({slash16, 16'h0302}, 32, result_t'(17'h0c302)));
      knobs.changes = script.size();
    endfunction

    function change_t random_change();
      change_t change;
      int unsigned pick;
      bit [31:0] address;
      bit [127:0] wide;
      bit [7:0] length;
      if (script.size() != 0) begin
        change = script.pop_front();
        change.tag = 16'(issued);
        return change;
      end
      change = '0;
      change.tag = 16'(issued);
      change.vrf = VRF_W'($urandom_range(1, knobs.vrfs));
      change.family = FAMILY_IPV4;
      change.staged = chance(knobs.staged_percent);
      address = {slash16s[$urandom_range(0, slash16s.size()-1)], 16'($urandom)};
      // dense third bytes so that stage-2 clusters fill up
      if (chance(60)) address[15:8] = 8'($urandom_range(0, 3));
      pick = $urandom_range(0, 99);
      if (chance(knobs.root_percent)) length = 8'($urandom_range(0, 16));
      else if (pick < 35) length = 24;
      else if (pick < 50) length = 32;
      else length = 8'($urandom_range(17, 32));
      if (length == 0) address = '0;
      else address = address & ~(32'hffff_ffff >> length);
      change.length  = length;
      change.address = {address, 96'd0};
      change.result  = result_t'($urandom_range(0, (1 << RESULT_W) - 1));
      // IPv6 prefixes share a few /24s and /64s below their /16, so deep clusters fill up
      if ((knobs.ipv6_percent != 0) && chance(knobs.ipv6_percent)) begin
        change.family = FAMILY_IPV6;
        wide = {
          slash16s[$urandom_range(0, slash16s.size()-1)],
          16'($urandom),
          32'($urandom),
          32'($urandom),
          32'($urandom)
        };
        if (chance(60)) wide[111:104] = 8'($urandom_range(0, 3));
        if (chance(50)) wide[103:64] = 40'($urandom_range(0, 3));
        pick = $urandom_range(0, 99);
        if (chance(knobs.root_percent)) length = 8'($urandom_range(0, 16));
        else if (pick < 15) length = 48;
        else if (pick < 30) length = 64;
        else if (pick < 40) length = 128;
        else length = 8'($urandom_range(17, 128));
        change.length  = length;
        change.address = kl_ce_routes::mask(wide, length);
      end
      pick = $urandom_range(0, 99);
      if (routes.present(change.family, change.vrf, length, change.address)) begin
        change.opcode = (pick < 50) ? OP_ROUTE_DELETE : (pick < 95) ? OP_ROUTE_MODIFY :
            OP_ROUTE_ADD;
      end else begin
        change.opcode = (pick < 95) ? OP_ROUTE_ADD : (pick < 97) ? OP_ROUTE_MODIFY :
            OP_ROUTE_DELETE;
      end
      return change;
    endfunction

    function bit [31:0] lock_key(change_t change);
      if (change.length <= 16) return {1'b1, change.family, 4'd0, change.vrf, 16'd0};
      return {1'b0, change.family, 4'd0, change.vrf, change.address[127:112]};
    endfunction

    function bit key_busy(change_t change);
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (context_used[c] && (lock_key(running[c]) == lock_key(change))) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int idle_context();
      int candidates[$];
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (!context_used[c] && !vif.context_busy[c]) candidates.push_back(c);
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(0, candidates.size()-1)];
    endfunction

    function status_e model_status(change_t change);
      bit present;
      present = routes.present(change.family, change.vrf, change.length, change.address);
      if ((change.opcode == OP_ROUTE_ADD) && present) return STATUS_EXISTS;
      if ((change.opcode != OP_ROUTE_ADD) && !present) return STATUS_NOT_FOUND;
      return STATUS_OK;
    endfunction

    function void complete(int unsigned c, status_e status);
      change_t change;
      status_e want;
      change = running[c];
      // a delete set aside has had no effect and is issued again
      if (status == STATUS_RETRY) begin
        if (change.opcode != OP_ROUTE_DELETE) error($sformatf("change %0d set aside", change.tag));
        aside.push_back(change);
        set_aside++;
        context_used[c] = 1'b0;
        host_failed[c] = 1'b0;
        edit_failed[c] = 1'b0;
        reserve_failed[c] = 1'b0;
        return;
      end
      want   = model_status(change);
      if (reserve_failed[c]) want = STATUS_CAPACITY;
      else if (host_failed[c]) want = STATUS_HOST_MEMORY;
      else if (edit_failed[c]) want = STATUS_CAPACITY;
      if (status != want) begin
        error($sformatf(
              "change %0d (op %0d len %0d addr %h vrf %0d) status %0d, expected %0d",
              change.tag,
              change.opcode,
              change.length,
              change.address,
              change.vrf,
              status,
              want
              ));
      end
      status_count[status]++;
      if (status == STATUS_OK) begin
        bit [159:0] key;
        key = kl_ce_routes::key(change.family, change.vrf, change.length, change.address);
        if (change.opcode == OP_ROUTE_DELETE) routes.routes.delete(key);
        else routes.routes[key] = change.result;
      end
      if ((change.length > 16) && (change.family == FAMILY_IPV4)) begin
        check_slash16(change.vrf, change.address[127:112]);
      end else if (change.length > 16) begin
        check_sampled(change);
      end
      context_used[c] = 1'b0;
      host_failed[c] = 1'b0;
      edit_failed[c] = 1'b0;
      reserve_failed[c] = 1'b0;
      completed++;
    endfunction

    // IPv6: addresses under the changed prefix and under every prefix of its /16, and random ones
    function void check_sampled(change_t change);
      bit [127:0] list[$];
      int unsigned lengths[$];
      bit [127:0] samples[$];
      bit [31:0] key;
      node_ptr_t node;
      bit rooted;
      key = {5'd0, change.family, change.vrf, change.address[127:112]};
      rooted = stage1.exists(key);
      node = rooted ? stage1[key] : '0;
      checks++;
      routes.under(change.family, change.vrf, change.address[127:112], list, lengths);
      list.push_back(change.address);
      lengths.push_back(change.length);
      foreach (list[i]) begin
        for (int unsigned n = 0; n < 3; n++) begin
          bit [127:0] noise;
          noise = {$urandom, $urandom, $urandom, $urandom};
          samples.push_back(list[i] | (noise & ({128{1'b1}} >> lengths[i])));
        end
        samples.push_back(list[i]);
      end
      for (int unsigned n = 0; n < 16; n++) begin
        samples.push_back(
            {change.address[127:112], 16'($urandom), 32'($urandom), 32'($urandom), 32'($urandom)});
      end
      foreach (samples[i]) begin
        best_match_t got;
        best_match_t want;
        want = routes.longest(change.family, change.vrf, samples[i]);
        got  = rooted ? walker.walk(change.family, node, samples[i], errors) : '0;
        if (got != want) begin
          error($sformatf(
                "vrf %0d family %0d address %h: walk %0d/%h/%0d, model %0d/%h/%0d",
                change.vrf,
                change.family,
                samples[i],
                got.valid,
                got.result,
                got.length,
                want.valid,
                want.result,
                want.length
                ));
          return;
        end
      end
    endfunction

    // every address of the /16 through the published stage-1 node
    function void check_slash16(bit [VRF_W-1:0] vrf, bit [15:0] slash16);
      best_match_t want[];
      bit [31:0] key;
      node_ptr_t node;
      bit rooted;
      routes.expected(vrf, slash16, want);
      key = {5'd0, FAMILY_IPV4, vrf, slash16};
      rooted = stage1.exists(key);
      node = rooted ? stage1[key] : '0;
      checks++;
      for (int unsigned b1 = 0; b1 < 256; b1++) begin
        best_match_t best1;
        node_ptr_t child;
        bit more;
        best1 = '0;
        more  = rooted && walker.stage(1, 16, node, 8'(b1), best1, child, errors);
        for (int unsigned b2 = 0; b2 < 256; b2++) begin
          best_match_t best;
          node_ptr_t   unused;
          best = best1;
          if (more) begin
            if (walker.stage(2, 24, child, 8'(b2), best, unused, errors)) begin
              error("an IPv4 walk continues past stage 2");
            end
          end
          if (best != want[256*b1+b2]) begin
            error($sformatf(
                  "vrf %0d address %h: walk %0d/%h/%0d, model %0d/%h/%0d",
                  vrf,
                  {
                    slash16, 8'(b1), 8'(b2)
                  },
                  best.valid,
                  best.result,
                  best.length,
                  want[256*b1+b2].valid,
                  want[256*b1+b2].result,
                  want[256*b1+b2].length
                  ));
            if (errors.size() < 3) begin
              walker.dump(1, node);
              if (more) walker.dump(2, child);
            end
            return;
          end
        end
      end
    endfunction

    // ------------------------------------------------------------ record agent
    function int find_slot(int unsigned record);
      for (int unsigned s = 0; s < TB_SLOTS; s++) begin
        if ((slot_holds[s] != 0) && (slot_record[s] == record)) return s;
      end
      for (int unsigned s = 0; s < TB_SLOTS; s++) begin
        if (slot_holds[s] == 0) begin
          slot_record[s] = record;
          return s;
        end
      end
      return -1;
    endfunction

    function void stale_record(int unsigned record);
      for (int unsigned b = 0; b < 256; b++) begin
        for (int unsigned w = 0; w < BEAT_WORDS; w++) records[record][b][32*w+:32] = $urandom();
      end
    endfunction

    function beat_t record_beat(int unsigned record, int unsigned beat);
      if (records.exists(record) && records[record].exists(beat)) return records[record][beat];
      return '0;
    endfunction

    function void record_request(int unsigned k);
      record_op_e op;
      int unsigned record;
      longint due;
      record_reply_t reply;
      op = vif.record_op[k];
      record = vif.record_number[k];
      due = now + $urandom_range(2, knobs.max_host_latency);
      reply.status = RECORD_OK;
      reply.data = '0;
      reply.beat = vif.record_beat[k];
      reply.slot = vif.record_slot[k];
      reply.last = 1'b1;
      case (op)
        RECORD_OPEN: begin
          int slot;
          slot = find_slot(record);
          if (slot < 0) begin
            error("the record cache model ran out of slots");
            slot = 0;
          end
          slot_holds[slot]++;
          client_holds[k]++;
          if (client_holds[k] > max_client_holds) max_client_holds = client_holds[k];
          if (client_holds[k] > TB_HOLDS_PER_CONTEXT) begin
            error($sformatf("context %0d holds %0d records", k, client_holds[k]));
          end
          if (vif.record_new[k]) records.delete(record);
          reply.slot = slot;
          reply.due  = due;
          client_replies[k].push_back(reply);
        end
        RECORD_CLOSE: begin
          int unsigned slot;
          slot = vif.record_slot[k];
          if ((slot_holds[slot] == 0) || (client_holds[k] == 0)) error("close of a slot not held");
          else begin
            slot_holds[slot]--;
            client_holds[k]--;
          end
          reply.due = now + 2;
          client_replies[k].push_back(reply);
        end
        RECORD_WRITE: begin
          int unsigned slot;
          beat_t value;
          slot = vif.record_slot[k];
          if (slot_holds[slot] == 0) error("write to a slot not held");
          value = record_beat(slot_record[slot], vif.record_beat[k]);
          for (int unsigned w = 0; w < BEAT_WORDS; w++) begin
            if (vif.record_strobe[k][w]) value[32*w+:32] = vif.record_data[k][32*w+:32];
          end
          records[slot_record[slot]][vif.record_beat[k]] = value;
          record_writes++;
          reply.due = now + 2;
          client_replies[k].push_back(reply);
        end
        default: begin
          int unsigned slot;
          slot = vif.record_slot[k];
          if (slot_holds[slot] == 0) error("read of a slot not held");
          if (vif.record_last[k] < vif.record_beat[k]) error("read span backwards");
          if (chance(1) && ($urandom_range(0, 999) < knobs.host_error_per_mille * 10)) begin
            reply.status = RECORD_HOST_ERROR;
            reply.due = due;
            host_failed[k] = 1'b1;
            client_replies[k].push_back(reply);
          end else begin
            for (int unsigned b = vif.record_beat[k]; b <= vif.record_last[k]; b++) begin
              reply.beat = b;
              reply.data = record_beat(slot_record[slot], b);
              reply.last = (b == vif.record_last[k]);
              reply.due  = due + (b - vif.record_beat[k]);
              client_replies[k].push_back(reply);
              record_reads++;
            end
          end
        end
      endcase
      client_busy[k] = 1'b1;
    endfunction

    // ------------------------------------------------------------ drive and sample
    int unsigned reply_client;
    bit reply_valid;

    task automatic drive();
      // change source
      // deletes set aside go again before new changes, as the dispatcher issues them
      if (!next_valid && (aside.size() != 0)) begin
        next_change = aside.pop_front();
        next_valid  = 1'b1;
        next_aside  = 1'b1;
      end else if (!next_valid && (issued < knobs.changes)) begin
        next_change = random_change();
        next_valid  = 1'b1;
        next_aside  = 1'b0;
      end
      vif.change_valid = 1'b0;
      if (next_valid && !key_busy(next_change)) begin
        int c;
        c = idle_context();
        if (c >= 0) begin
          vif.change_valid = 1'b1;
          vif.change_context = CONTEXT_W'(c);
          vif.change = next_change;
        end
      end
      vif.done_ready = chance(knobs.ready_percent);

      // publisher
      vif.edit_ready = chance(knobs.ready_percent) && (edits.size() < 4);
      vif.edit_done  = 1'b0;
      if ((edits.size() != 0) && (edits[0].due <= now)) begin
        vif.edit_done = 1'b1;
        vif.edit_context = CONTEXT_W'(edits[0].context_index);
        vif.edit_status = edits[0].status;
      end
      vif.chain_ready  = chance(knobs.ready_percent);

      // record agent
      vif.record_ready = '0;
      for (int unsigned k = 0; k < CONTEXTS; k++) begin
        vif.record_ready[k] = !client_busy[k] && chance(knobs.ready_percent);
      end
      vif.record_rsp_valid = '0;
      reply_valid = 1'b0;
      for (int unsigned n = 0; n < CONTEXTS; n++) begin
        int unsigned k;
        k = (n + now) % CONTEXTS;
        if ((client_replies[k].size() != 0) && (client_replies[k][0].due <= now)) begin
          record_reply_t reply;
          reply = client_replies[k][0];
          vif.record_rsp_valid[k] = 1'b1;
          vif.record_rsp_status = reply.status;
          vif.record_rsp_slot = RECORD_SLOT_W'(reply.slot);
          vif.record_rsp_beat = BEAT_W'(reply.beat);
          vif.record_rsp_data = reply.data;
          vif.record_rsp_last = reply.last;
          reply_client = k;
          reply_valid = 1'b1;
          break;
        end
      end

      // scheduler
      vif.node_ready = chance(knobs.ready_percent);
      vif.ancestor_ready = chance(knobs.ready_percent);
      vif.ancestor_rsp_valid = 1'b0;
      if ((ancestor_replies.size() != 0) && (ancestor_replies[0].due <= now)) begin
        vif.ancestor_rsp_valid = 1'b1;
        vif.ancestor_rsp = '0;
        vif.ancestor_rsp.tag = SLOT_TAG_W'(ancestor_replies[0].tag);
        vif.ancestor_rsp.rdata = SLOT_DATA_W'(ancestor_replies[0].data);
        vif.ancestor_rsp.rerror = SLOT_WORDS'(ancestor_replies[0].error);
      end

      // allocator
      vif.reserve_ready = chance(knobs.ready_percent);
      vif.reserve_granted = (answer == 0);
      vif.reserve_wait = (answer == 1);
      vif.reserve_capacity = (answer == 2);
      answer = -1;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        vif.unit_valid[c] = (free_units[c].size() != 0);
        vif.unit[c] = (free_units[c].size() != 0) ? UNIT_W'(free_units[c][0]) : '0;
      end
      vif.free_ready = chance(knobs.ready_percent);
    endtask

    string history[bit [31:0]];

    function void note(int unsigned class_index, int unsigned unit, string text);
      bit [31:0] key;
      key = {6'(class_index), 26'(unit)};
      if (!history.exists(key)) history[key] = "";
      history[key] = {history[key], $sformatf(" %0d:%s", now, text)};
    endfunction

    function void free_unit(int unsigned class_index, int unsigned unit, bit later);
      if (!allocated[class_index].exists(unit)) begin
        bit [31:0] key;
        key = {6'(class_index), 26'(unit)};
        error($sformatf(
              "free of class %0d unit %0d, which is not allocated (%s)",
              class_index,
              unit,
              history.exists(
                  key
              ) ? history[key] : "never allocated"
              ));
        return;
      end
      note(class_index, unit, later ? "deferred" : "freed");
      allocated[class_index].delete(unit);
      if (later) deferred.push_back('{due: now + 80, class_index: class_index, unit: unit});
      else free_units[class_index].push_back(unit);
    endfunction

    function void check_write(slot_request_t request);
      int unsigned memory;
      int unsigned stage;
      int unsigned kind;
      int unsigned unit;
      memory = request.memory;
      if ((memory >= SLOT_MEM_WALK_LEAF_1) && (memory <= SLOT_MEM_WALK_LEAF_8)) begin
        stage = memory - SLOT_MEM_WALK_LEAF_1 + 1;
        if (request.addr >= TB_LEAF_LINES) error("leaf line written beyond the leaf memory");
        if (!allocated[STAGE_CLASSES*(stage-1)+3].exists(4 * request.addr)) begin
          error($sformatf(
                "leaf line %0d of stage %0d written while not allocated", request.addr, stage));
        end
        return;
      end
      if ((memory < SLOT_MEM_WALK_FENCE_1) || (memory > SLOT_MEM_WALK_RUN_8)) begin
        error($sformatf("node write to memory %0d", memory));
        return;
      end
      stage = (memory - SLOT_MEM_WALK_FENCE_1) / 2 + 1;
      if (((memory - SLOT_MEM_WALK_FENCE_1) % 2) == 0) begin
        if (!allocated[STAGE_CLASSES*(stage-1)+4].exists(request.addr)) begin
          error($sformatf(
                "fence line %0d of stage %0d written while not allocated", request.addr, stage));
        end
        return;
      end
      for (int unsigned q = 0; q < 4; q++) begin
        if (!request.wmask[q]) continue;
        kl_ce_geometry::run_owner(request.addr, q, kind, unit);
        if (!allocated[STAGE_CLASSES*(stage-1)+kind].exists(unit)) begin
          error($sformatf(
                "run line %0d quarter %0d of stage %0d written while not allocated",
                request.addr,
                q,
                stage
                ));
        end
      end
    endfunction

    function void check_root_edit(root_edit_t edit);
      change_t change;
      result_t result;
      int unsigned found;
      bit has;
      change = running[edit.context_index];
      if (!context_used[edit.context_index]) begin
        error("edit from an idle context");
        return;
      end
      if (edit.vrf != change.vrf) error("edit of another vrf");
      if (edit.staged != change.staged) error("edit staged flag differs");
      if (edit.removal != (change.opcode == OP_ROUTE_DELETE)) error("edit removal flag differs");
      if (edit.prefix != change.address[127:112]) error("edit prefix differs");
      if (change.length > 16) begin
        if ((edit.kind != EDIT_RUNS) || (edit.length != 16) || (edit.scope != 0) ||
            edit.leaf_valid || ((edit.child_mode != CHILD_REPLACE) &&
                                (edit.child_mode != CHILD_CLEAR))) begin
          error("stage-1 pointer edit fields");
        end
        return;
      end
      if (edit.kind != ((change.length == 0) ? EDIT_DEFAULT : EDIT_RUNS)) error("edit kind");
      if ((edit.length != change.length) || (edit.scope != change.length) ||
          (edit.child_mode != CHILD_PASS)) begin
        error("root-level edit range");
      end
      if (change.opcode == OP_ROUTE_DELETE) begin
        has = (change.length > 0) &&
            routes.shorter(change.family, change.vrf, change.length, change.address, result, found);
        if ((edit.leaf_valid != has) ||
            (has && ((edit.leaf_result != result) || (edit.leaf_length != found)))) begin
          error($sformatf(
                "delete of /%0d: leaf %0d/%h/%0d, expected %0d/%h/%0d",
                change.length,
                edit.leaf_valid,
                edit.leaf_result,
                edit.leaf_length,
                has,
                result,
                found
                ));
        end
      end else if (!edit.leaf_valid || (edit.leaf_result != change.result) ||
                   (edit.leaf_length != change.length)) begin
        error("root-level edit leaf");
      end
    endfunction

    task automatic sample ();
      // changes
      if (vif.change_valid && vif.change_ready) begin
        running[vif.change_context] = vif.change;
        context_used[vif.change_context] = 1'b1;
        host_failed[vif.change_context] = 1'b0;
        edit_failed[vif.change_context] = 1'b0;
        reserve_failed[vif.change_context] = 1'b0;
        if (!next_aside) issued++;
        next_valid = 1'b0;
      end
      if (vif.done_valid && vif.done_ready) begin
        if (!context_used[vif.done_context]) error("done from an idle context");
        else complete(vif.done_context, vif.done_status);
      end

      // publisher
      if (vif.edit_valid && vif.edit_ready) begin
        edit_reply_t reply;
        check_root_edit(vif.edit);
        reply.edit = vif.edit;
        reply.context_index = vif.edit.context_index;
        reply.status = ($urandom_range(0, 999) < knobs.publisher_capacity_per_mille) ?
            STATUS_CAPACITY : STATUS_OK;
        // a delete refused for root units sends its edit again
        if (vif.edit.removal && chance(knobs.delete_retry_percent)) begin
          reply.status = STATUS_RETRY;
          edit_retries++;
        end
        reply.due = now + $urandom_range(10, 120);
        if ((edits.size() != 0) && (reply.due <= edits[$].due)) reply.due = edits[$].due + 1;
        edits.push_back(reply);
      end
      if (vif.edit_done) begin
        edit_reply_t reply;
        reply = edits.pop_front();
        if (reply.status == STATUS_RETRY) begin
          if (running[reply.context_index].opcode != OP_ROUTE_DELETE)
            error("retry of an add's edit");
        end else if (reply.status != STATUS_OK) begin
          edit_failed[reply.context_index] = 1'b1;
        end else if (reply.edit.kind == EDIT_RUNS) begin
          bit [31:0] key;
          key = {5'd0, reply.edit.family, reply.edit.vrf, reply.edit.prefix};
          if (reply.edit.child_mode == CHILD_REPLACE) stage1[key] = reply.edit.child;
          else if (reply.edit.child_mode == CHILD_CLEAR) stage1.delete(key);
        end
      end
      if (vif.chain_valid && vif.chain_ready) begin
        free_unit(vif.chain.unit_class, vif.chain.unit, 1'b1);
      end

      // record agent
      for (int unsigned k = 0; k < CONTEXTS; k++) begin
        if (vif.record_valid[k] && vif.record_ready[k]) record_request(k);
      end
      if (reply_valid) begin
        record_reply_t reply;
        reply = client_replies[reply_client].pop_front();
        if (reply.last) client_busy[reply_client] = 1'b0;
      end

      // scheduler
      if (vif.node_valid && vif.node_ready) begin
        bit leaf;
        check_write(vif.node_req);
        leaf = (vif.node_req.memory >= SLOT_MEM_WALK_LEAF_1);
        image.write(vif.node_req.memory, vif.node_req.addr, vif.node_req.wdata[511:0],
                    vif.node_req.wmask[3:0], leaf);
        node_writes++;
      end
      if (vif.ancestor_valid && vif.ancestor_ready) begin
        ancestor_reply_t reply;
        if (vif.ancestor_req.write) error("write on the ancestor port");
        reply.tag   = vif.ancestor_req.tag;
        reply.data  = image.read(vif.ancestor_req.memory, vif.ancestor_req.addr);
        // uncorrectable words only in run lines: the run lines under a damaged fence line are
        // not known, so they would stay allocated
        reply.error = '0;
        if (((vif.ancestor_req.memory - SLOT_MEM_WALK_FENCE_1) % 2 == 1) &&
            (vif.ancestor_req.memory <= SLOT_MEM_WALK_RUN_8) &&
            chance(
                knobs.ancestor_error_percent
            )) begin
          reply.error = 4'($urandom_range(1, 15));
          ancestor_errors++;
        end
        reply.due = now + $urandom_range(4, 40);
        if ((ancestor_replies.size() != 0) && (reply.due <= ancestor_replies[$].due)) begin
          reply.due = ancestor_replies[$].due + 1;
        end
        ancestor_replies.push_back(reply);
      end
      if (vif.ancestor_rsp_valid) void'(ancestor_replies.pop_front());
      if (vif.unit_leaks != 0) error("units reported leaked with no fence line or list error");

      // allocator
      if (vif.reserve_valid && vif.reserve_ready) begin
        bit fits;
        bit covers;
        if (running[vif.reserve_context].opcode == OP_ROUTE_DELETE) delete_asks++;
        fits   = 1'b1;
        covers = 1'b1;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          int unsigned count;
          int unsigned later;
          int unsigned keep;
          count = vif.reserve_count[c];
          later = 0;
          keep  = 0;
          if (vif.reserve_check && (count != 0) && (c < STAGE_CLASSES * NUM_WALK_STAGES)) begin
            keep = kl_ce_geometry::delete_reserve(c % STAGE_CLASSES);
          end
          foreach (deferred[i]) if (deferred[i].class_index == c) later++;
          // an add or modify at issue leaves each walk class's reserve to deletes
          if (count + reserved[c] + keep > free_units[c].size()) fits = 1'b0;
          if (count + reserved[c] + keep > free_units[c].size() + later) covers = 1'b0;
          if (vif.reserve_check && (running[vif.reserve_context].opcode == OP_ROUTE_DELETE)) begin
            error("a delete's reservation was checked against the reserve");
          end
        end
        // a class short for the moment refuses a delete, which must ask again
        if ((running[vif.reserve_context].opcode == OP_ROUTE_DELETE) && chance(
                knobs.delete_refuse_percent
            )) begin
          covers = 1'b0;
        end
        if (fits && covers) begin
          answer = 0;
          reserve_grants++;
          for (int unsigned c = 0; c < NUM_CLASSES; c++) reserved[c] += vif.reserve_count[c];
        end else begin
          answer = covers ? 1 : 2;
          if (covers) reserve_waits++;
          else begin
            // a delete asks again and is never refused
            reserve_failed[vif.reserve_context] =
                (running[vif.reserve_context].opcode != OP_ROUTE_DELETE);
            if (running[vif.reserve_context].opcode == OP_ROUTE_DELETE) delete_refusals++;
            reserve_refusals++;
          end
        end
      end
      if (vif.return_valid) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (vif.return_count[c] > reserved[c]) error("return of more than was reserved");
          else reserved[c] -= vif.return_count[c];
        end
      end
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (!vif.alloc[c]) continue;
        if (free_units[c].size() == 0) begin
          error("allocation from an empty class");
          continue;
        end
        if (reserved[c] == 0) error($sformatf("allocation of class %0d beyond the reservation", c));
        else reserved[c]--;
        allocated[c][free_units[c][0]] = 1'b1;
        note(c, free_units[c][0], "allocated");
        // host memory still holds the record's earlier use, which a new record must never show
        if (c == CLASS_RECORD) stale_record(FIRST_ALLOC_RECORD + free_units[c][0]);
        void'(free_units[c].pop_front());
      end
      if (vif.free_valid && vif.free_ready) begin
        free_unit(vif.free_class, vif.free_unit, vif.free_deferred);
      end
      while ((deferred.size() != 0) && (deferred[0].due <= now)) begin
        free_units[deferred[0].class_index].push_back(deferred[0].unit);
        void'(deferred.pop_front());
      end
      if (vif.context_busy != '0) busy_cycles++;
    endtask

    // ------------------------------------------------------------ account for every unit
    function void check_units();
      int unsigned reachable[$];
      bit seen[int unsigned];
      foreach (stage1[key]) walker.tree_units(stage1[key], reachable);
      foreach (reachable[i]) begin
        if (seen.exists(reachable[i])) error($sformatf("unit %h reached twice", reachable[i]));
        seen[reachable[i]] = 1'b1;
        if (!allocated[reachable[i]>>20].exists(reachable[i] & 20'hfffff)) begin
          error($sformatf("reachable unit %h is not allocated", reachable[i]));
        end
      end
      for (int unsigned c = 0; c < STAGE_CLASSES * NUM_WALK_STAGES; c++) begin
        foreach (allocated[c][u]) begin
          if (!seen.exists(c << 20 | u)) error($sformatf("class %0d unit %0d leaked", c, u));
        end
        if (reserved[c] != 0) error($sformatf("class %0d still has %0d reserved", c, reserved[c]));
      end
    endfunction

    // stop in mid-traffic, for a reset
    task automatic run_cut();
      while (now < knobs.cut_after) begin
        @(negedge vif.clk);
        now++;
        drive();
        #1;
        sample ();
      end
      $display("cut after %0d cycles with %0d of %0d changes completed", now, completed, issued);
    endtask

    // no port takes or offers a transfer while the reset is low
    task automatic quiet_reset(int unsigned cycles);
      vif.rst_n = 1'b0;
      vif.change_valid = 1'b0;
      vif.edit_done = 1'b0;
      vif.record_rsp_valid = '0;
      vif.ancestor_rsp_valid = 1'b0;
      vif.reserve_granted = 1'b0;
      vif.reserve_wait = 1'b0;
      vif.reserve_capacity = 1'b0;
      repeat (cycles) begin
        @(negedge vif.clk);
        vif.change_valid = chance(50);
        vif.record_ready = '1;
        vif.node_ready = 1'b1;
        vif.ancestor_ready = 1'b1;
        vif.reserve_ready = 1'b1;
        vif.free_ready = 1'b1;
        vif.edit_ready = 1'b1;
        vif.chain_ready = 1'b1;
        vif.done_ready = 1'b1;
        #1;
        if (vif.change_ready || vif.done_valid || vif.edit_valid || vif.chain_valid ||
            (vif.record_valid != '0) || vif.node_valid || vif.ancestor_valid ||
            vif.reserve_valid || vif.return_valid || (vif.alloc != '0) || vif.free_valid) begin
          error("a port is active in reset");
        end
      end
      vif.change_valid = 1'b0;
      vif.rst_n = 1'b1;
    endtask

    task automatic run();
      longint start;
      start = now;
      while ((completed < knobs.changes) && (now - start < 64'd4_000_000)) begin
        @(negedge vif.clk);
        now++;
        drive();
        #1;
        sample ();
      end
      if (completed < knobs.changes)
        error($sformatf("only %0d of %0d changes completed", completed, knobs.changes));
      repeat (200) begin
        @(negedge vif.clk);
        now++;
        drive();
        #1;
        sample ();
      end
      check_units();
      $display("changes %0d: ok %0d exists %0d not_found %0d capacity %0d host_memory %0d",
               completed, status_count[STATUS_OK], status_count[STATUS_EXISTS],
               status_count[STATUS_NOT_FOUND], status_count[STATUS_CAPACITY],
               status_count[STATUS_HOST_MEMORY]);
      $display("cycles %0d, %0d per change; node writes %0d, record reads %0d, writes %0d", now,
               now / ((completed != 0) ? completed : 1), node_writes, record_reads, record_writes);
      $display("slash16 checks %0d, reservation waits %0d, most records held by a context %0d",
               checks, reserve_waits, max_client_holds);
      $display("uncorrectable ancestor reads %0d, reservations refused %0d", ancestor_errors,
               reserve_refusals);
      $display("reservations of deletes %0d, of which refused %0d, root edits answered retry %0d",
               delete_asks, delete_refusals, edit_retries);
      $display("deletes set aside and issued again %0d", set_aside);
    endtask
  endclass

endpackage
