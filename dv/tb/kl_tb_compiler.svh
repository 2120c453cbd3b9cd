class kl_tb_unit;
  kl_tb_memory_e memory;
  int unsigned stage;
  int unsigned line;
  bit [3:0] quarters;
endclass

// a node's level is its stride from the root: walk stage k of the first pass is level k, walk
// stage k of the recirculated pass is level 8 + k
class kl_tb_node;
  int unsigned stage;
  bit [ADDR_W-1:0] path;
  node_ptr_t pointer;
  string signature;
  kl_tb_unit pieces[$];
endclass

// lines of one node memory, taken by quarters
class kl_tb_space;

  bit [3:0] used[];
  bit spread;
  int unsigned first;

  // lines first to first + lines - 1
  function new(int unsigned lines, int unsigned first = 0);
    used = new[lines];
    this.first = first;
    foreach (used[i]) used[i] = '0;
  endfunction

  function bit owns(int unsigned line);
    return line >= first && line < first + used.size();
  endfunction

  function bit take(node_format_e format, output int unsigned line, output int unsigned quarter);
    bit found;
    found = take_local(format, line, quarter);
    line += first;
    return found;
  endfunction

  local function bit take_local(node_format_e format, output int unsigned line,
                                output int unsigned quarter);
    int unsigned start;
    int unsigned l;
    line = 0;
    quarter = 0;
    start = kl_tb_random::below(used.size());
    // partly used lines first, so quarters and halves pack
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned i = 0; i < used.size(); i++) begin
        l = (start + i) % used.size();
        if (pass == 0 && (spread || used[l] == 4'h0 || used[l] == 4'hf)) continue;
        case (format)
          FORMAT_QUARTER: begin
            for (int unsigned q = 0; q < 4; q++) begin
              if (!used[l][q]) begin
                used[l][q] = 1'b1;
                line = l;
                quarter = q;
                return 1;
              end
            end
          end
          FORMAT_HALF: begin
            for (int unsigned q = 0; q < 4; q += 2) begin
              if (used[l][q+:2] == 2'b00) begin
                used[l][q+:2] = 2'b11;
                line = l;
                quarter = q;
                return 1;
              end
            end
          end
          default: begin
            if (used[l] == 4'h0) begin
              used[l] = 4'hf;
              line = l;
              return 1;
            end
          end
        endcase
      end
    end
    return 0;
  endfunction

  function void give(int unsigned line, bit [3:0] quarters);
    used[line-first] &= ~quarters;
  endfunction

  function int unsigned free_lines();
    int unsigned count;
    count = 0;
    foreach (used[i]) if (used[i] == 4'h0) count++;
    return count;
  endfunction

endclass

class kl_tb_cluster;
  int unsigned stage;
  bit [ADDR_W-1:0] path;
  int unsigned children[$];
  int unsigned lengths[$];
  bit [ADDR_W-1:0] prefixes[$];
  kl_tb_result_t results[$];
endclass

class kl_tb_vrf_state;
  kl_tb_node walk_nodes[2][string];
  kl_tb_node root_node[2];
  kl_tb_unit retired[$];
  longint last_flip = -1000;
endclass

// builds descriptors, compact roots or overlays, direct entries and walk nodes from a route
// set, written from the microarchitecture alone; unchanged nodes are carried into the next version
class kl_tb_compiler;

  kl_tb_image image;
  kl_tb_space run_space[NUM_WALK_STAGES+1];
  kl_tb_space fence_space[NUM_WALK_STAGES+1];
  // run lines below TB_STAGE_LEAF_LINES, for run lines that hold a child with leaf
  kl_tb_space leaf_space[NUM_WALK_STAGES+1];
  kl_tb_vrf_state states[int unsigned];
  kl_tb_unit deferred[$];
  longint deferred_at[$];

  bit random_formats;
  bit random_split;
  int force_format = -1;
  // percent of fence nodes with a child and a covering match that take the leaf-line form
  // although attached entries would fit
  int unsigned leaf_form_percent = 30;

  // nodes of the version being built and of the one before
  kl_tb_node fresh[string];
  kl_tb_node old_nodes[string];

  // one value per /16 of the root
  bit leaf_valid[DIRECT_ENTRIES];
  kl_tb_result_t leaf_result[DIRECT_ENTRIES];
  bit [ROOT_LENGTH_W-1:0] leaf_length[DIRECT_ENTRIES];
  bit child_valid[DIRECT_ENTRIES];
  node_ptr_t child[DIRECT_ENTRIES];

  function new(kl_tb_image image);
    this.image = image;
    clear();
  endfunction

  function void clear();
    run_space[0]   = new(TB_ROOT_RUN_LINES);
    fence_space[0] = new(TB_ROOT_FENCE_LINES);
    for (int unsigned s = 1; s <= NUM_WALK_STAGES; s++) begin
      run_space[s]   = new(TB_STAGE_RUN_LINES - TB_STAGE_LEAF_LINES, TB_STAGE_LEAF_LINES);
      leaf_space[s]  = new(TB_STAGE_LEAF_LINES);
      fence_space[s] = new(TB_STAGE_FENCE_LINES);
    end
    states.delete();
    deferred.delete();
    deferred_at.delete();
  endfunction

  function kl_tb_vrf_state state(int unsigned vrf);
    if (!states.exists(vrf)) states[vrf] = new();
    return states[vrf];
  endfunction

  function longint last_flip(int unsigned vrf);
    return state(vrf).last_flip;
  endfunction

  function void flipped(int unsigned vrf, longint at);
    kl_tb_vrf_state vrf_state;
    vrf_state = state(vrf);
    foreach (vrf_state.retired[i]) begin
      deferred.push_back(vrf_state.retired[i]);
      deferred_at.push_back(at + TB_GRACE_CYCLES);
    end
    vrf_state.retired.delete();
    vrf_state.last_flip = at;
  endfunction

  function void release_due(longint now);
    kl_tb_unit unit;
    while (deferred.size() > 0 && deferred_at[0] <= now) begin
      unit = deferred.pop_front();
      void'(deferred_at.pop_front());
      if (unit.memory == TB_WALK_FENCE || unit.memory == TB_ROOT_FENCE)
        fence_space[unit.stage].give(unit.line, unit.quarters);
      else if (unit.memory == TB_WALK_RUN && leaf_space[unit.stage].owns(unit.line))
        leaf_space[unit.stage].give(unit.line, unit.quarters);
      else run_space[unit.stage].give(unit.line, unit.quarters);
    end
  endfunction

  static function string node_name(int unsigned stage, bit [ADDR_W-1:0] path);
    return $sformatf("%0d:%032h", stage, path);
  endfunction

  static function int unsigned stage_base(int unsigned stage);
    return ROOT_BITS + STRIDE_BITS * (stage - 1);
  endfunction

  local function kl_tb_unit make_unit(kl_tb_memory_e memory, int unsigned stage, int unsigned line,
                                      bit [3:0] quarters);
    kl_tb_unit unit;
    unit = new();
    unit.memory = memory;
    unit.stage = stage;
    unit.line = line;
    unit.quarters = quarters;
    return unit;
  endfunction

  local function void retire(kl_tb_vrf_state vrf_state, kl_tb_node node);
    foreach (node.pieces[i]) vrf_state.retired.push_back(node.pieces[i]);
  endfunction

  // compiles both families into free lines and the pending descriptors; the caller flips
  function void compile(int unsigned vrf, kl_tb_route_table route_set, bit direct_load);
    kl_tb_vrf_state vrf_state;
    bit [63:0] descriptors[2];
    int unsigned pending;
    vrf_state = state(vrf);
    for (int f = 0; f < 2; f++) begin
      descriptors[f] = compile_family(vrf, 1'(f), route_set, vrf_state, direct_load);
    end
    pending = image.pending_bank(vrf);
    for (int f = 0; f < 2; f++) begin
      image.write(TB_DESCRIPTOR, 0, kl_tb_image::descriptor_line(pending, vrf, 1'(f)),
                  kl_tb_data_t'(descriptors[f]));
    end
  endfunction

  local function bit [63:0] compile_family(int unsigned vrf, bit family,
                                           kl_tb_route_table route_set, kl_tb_vrf_state vrf_state,
                                           bit direct_load);
    descriptor_t descriptor;
    kl_tb_cluster clusters[string];
    kl_tb_cluster cluster;
    kl_tb_cluster parent;
    string by_stage[TB_LEVELS+1][$];
    kl_tb_node root;
    int unsigned short_lengths[$];
    bit [ADDR_W-1:0] short_prefixes[$];
    kl_tb_result_t short_results[$];
    int unsigned length;
    int unsigned stage;
    int unsigned max_length;
    bit [ADDR_W-1:0] prefix;
    string name;
    bit use_direct;

    descriptor = '0;
    descriptor.miss_action = route_set.miss_for(family);
    root = null;
    use_direct = route_set.direct && family == FAMILY_IPV4;
    fresh.delete();
    old_nodes = vrf_state.walk_nodes[family];

    if (route_set.enabled_for(family)) begin
      max_length = family == FAMILY_IPV4 ? 32 : ADDR_W;

      // sort routes into the default, root lengths and clusters
      foreach (route_set.routes[family][key]) begin
        length = key[ADDR_W+:LENGTH_W];
        prefix = key[ADDR_W-1:0];
        if (length == 0) begin
          descriptor.default_valid  = 1;
          descriptor.default_result = route_set.routes[family][key];
        end else if (length <= ROOT_BITS) begin
          short_lengths.push_back(length);
          short_prefixes.push_back(prefix);
          short_results.push_back(route_set.routes[family][key]);
        end else begin
          if (length > max_length)
            kl_tb_report::fail($sformatf("tb table compiler: /%0d too long", length));
          stage = (length - ROOT_BITS - 1) / STRIDE_BITS + 1;
          for (int unsigned j = 1; j <= stage; j++) begin
            name = node_name(j, prefix & tb_mask(stage_base(j)));
            if (!clusters.exists(name)) begin
              cluster = new();
              cluster.stage = j;
              cluster.path = prefix & tb_mask(stage_base(j));
              clusters[name] = cluster;
              by_stage[j].push_back(name);
              if (j > 1) parent.children.push_back(prefix[ADDR_W-1-stage_base(j-1)-:8]);
            end
            parent = clusters[name];
          end
          cluster = clusters[node_name(stage, prefix&tb_mask(stage_base(stage)))];
          cluster.lengths.push_back(length);
          cluster.prefixes.push_back(prefix);
          cluster.results.push_back(route_set.routes[family][key]);
        end
      end

      // walk nodes, deepest first so child pointers are known
      for (int s = TB_LEVELS; s >= 1; s--) begin
        foreach (by_stage[s][i]) begin
          fresh[by_stage[s][i]] = build_walk(clusters[by_stage[s][i]], route_set, family);
        end
      end

      // root leaves and stage 1 children
      paint_root(short_lengths, short_prefixes, short_results);
      foreach (by_stage[1][i]) begin
        cluster = clusters[by_stage[1][i]];
        child_valid[cluster.path[127:112]] = 1;
        child[cluster.path[127:112]] = fresh[by_stage[1][i]].pointer;
      end

      if (use_direct)
        root = build_overlay(route_set.direct_index, direct_load, vrf_state.root_node[family]);
      else root = build_compact(vrf, vrf_state.root_node[family]);

      descriptor.valid = 1;
      descriptor.direct = use_direct;
      descriptor.direct_index = use_direct ? 2'(route_set.direct_index) : 2'd0;
      if (root != null) begin
        descriptor.root_valid = 1;
        descriptor.root = root.pointer;
      end
    end

    // nodes not carried into this version are freed after the flip and a grace period
    foreach (old_nodes[n]) begin
      if (!fresh.exists(n) || fresh[n] != old_nodes[n]) retire(vrf_state, old_nodes[n]);
    end
    if (vrf_state.root_node[family] != null && vrf_state.root_node[family] != root)
      retire(vrf_state, vrf_state.root_node[family]);
    vrf_state.walk_nodes[family] = fresh;
    vrf_state.root_node[family]  = root;
    return 64'(descriptor);
  endfunction

  local function void paint_root(int unsigned lengths[$], bit [ADDR_W-1:0] prefixes[$],
                                 kl_tb_result_t results[$]);
    int unsigned start;
    int unsigned count;
    foreach (leaf_valid[x]) begin
      leaf_valid[x] = 0;
      leaf_result[x] = '0;
      leaf_length[x] = '0;
      child_valid[x] = 0;
      child[x] = '0;
    end
    for (int unsigned l = 1; l <= ROOT_BITS; l++) begin
      foreach (lengths[i]) begin
        if (lengths[i] != l) continue;
        start = prefixes[i][127:112];
        count = 1 << (ROOT_BITS - l);
        for (int unsigned x = start; x < start + count; x++) begin
          leaf_valid[x]  = 1;
          leaf_result[x] = results[i];
          leaf_length[x] = ROOT_LENGTH_W'(l);
        end
      end
    end
  endfunction

  local function bit same_root_leaf(int unsigned a, int unsigned b);
    return leaf_valid[a] == leaf_valid[b]
           && (!leaf_valid[a] || (leaf_result[a] == leaf_result[b] && leaf_length[a] == leaf_length[b]));
  endfunction

  // one 8-bit cluster: expand, merge runs, move full-length leaves into child headers
  local function kl_tb_node build_walk(kl_tb_cluster cluster, kl_tb_route_table route_set,
                                       bit family);
    bit address_leaf[256];
    kl_tb_result_t address_result[256];
    int unsigned address_rel[256];
    bit address_child[256];
    node_ptr_t address_pointer[256];
    walk_entry_t entries[$];
    walk_entry_t entry;
    walk_leaf_t leaf;
    walk_leaf_t header_leaf;
    bit header_valid;
    kl_tb_route_key_t header_key;
    int unsigned base;
    int unsigned start;
    int unsigned count;
    int unsigned a;
    int unsigned s;
    string name;
    string signature;
    bit [ADDR_W-1:0] child_path;
    kl_tb_node node;

    base = stage_base(cluster.stage);
    name = node_name(cluster.stage, cluster.path);
    for (int unsigned i = 0; i < 256; i++) begin
      address_leaf[i] = 0;
      address_result[i] = '0;
      address_rel[i] = 0;
      address_child[i] = 0;
      address_pointer[i] = '0;
    end

    // expansion, shorter prefixes first
    for (int unsigned rel = 1; rel <= STRIDE_BITS; rel++) begin
      foreach (cluster.lengths[i]) begin
        if (cluster.lengths[i] != base + rel) continue;
        start = cluster.prefixes[i][ADDR_W-1-base-:8];
        count = 1 << (STRIDE_BITS - rel);
        for (int unsigned x = start; x < start + count; x++) begin
          address_leaf[x] = 1;
          address_result[x] = cluster.results[i];
          address_rel[x] = rel;
        end
      end
    end
    foreach (cluster.children[c]) begin
      child_path = cluster.path | (ADDR_W'(cluster.children[c]) << (ADDR_W - base - STRIDE_BITS));
      address_child[cluster.children[c]] = 1;
      address_pointer[cluster.children[c]] = fresh[node_name(cluster.stage+1, child_path)].pointer;
    end

    // header: the parent cluster's full-length prefix over this node
    header_valid = 0;
    header_leaf  = '0;
    if (cluster.stage >= 2) begin
      header_key = tb_route_key(base, cluster.path);
      if (route_set.routes[family].exists(header_key)) begin
        header_valid = 1;
        header_leaf.result = route_set.routes[family][header_key];
        header_leaf.rel_length = '0;
      end
    end

    // runs
    a = 0;
    while (a < 256) begin
      if (address_child[a]) begin
        if (address_leaf[a] && address_rel[a] < STRIDE_BITS) begin
          leaf.result = address_result[a];
          leaf.rel_length = 4'(address_rel[a]);
          entry = {8'(a), ENTRY_ATTACHED, PAYLOAD_W'(leaf)};
          entries.push_back(entry);
          kl_tb_coverage::hit("walk.attached");
        end
        entry = {8'(a), ENTRY_CHILD, PAYLOAD_W'(address_pointer[a])};
        entries.push_back(entry);
        a++;
      end else begin
        s = a;
        a++;
        while (a < 256 && !address_child[a] && address_leaf[a] == address_leaf[s]
               && (!address_leaf[s] || (address_result[a] == address_result[s]
                                        && address_rel[a] == address_rel[s])))
        a++;
        if (address_leaf[s]) begin
          leaf.result = address_result[s];
          leaf.rel_length = 4'(address_rel[s]);
          entry = {8'(s), ENTRY_LEAF, PAYLOAD_W'(leaf)};
          entries.push_back(entry);
        end else if (s != 0) begin
          entry = {8'(s), ENTRY_NO_MATCH, PAYLOAD_W'(0)};
          entries.push_back(entry);
        end
      end
    end

    signature = $sformatf("h%0d:%06h %p", header_valid, header_leaf, entries);
    if (old_nodes.exists(name) && old_nodes[name].signature == signature) return old_nodes[name];

    if (entries.size() > 0 && entries[0].boundary != 0) kl_tb_coverage::hit("walk.leading_gap");
    if (entries.size() > 0 && entries[0].boundary == 0) kl_tb_coverage::hit("walk.boundary_0");
    if (entries.size() > 0 && entries[$].boundary == 255) kl_tb_coverage::hit("walk.boundary_255");
    if (header_valid) kl_tb_coverage::hit("walk.header");
    node = place_walk(cluster.stage, entries, header_valid, header_leaf);
    node.signature = signature;
    node.stage = cluster.stage;
    node.path = cluster.path;
    return node;
  endfunction

  local function node_format_e choose_format(int unsigned inline_count, int unsigned entry_count);
    node_format_e options[$];
    if (inline_count <= 4) options.push_back(FORMAT_QUARTER);
    if (inline_count <= 8) options.push_back(FORMAT_HALF);
    if (inline_count <= ENTRIES_PER_LINE) options.push_back(FORMAT_LINE);
    if (entry_count > 256) kl_tb_report::fail("tb table compiler: node over 256 entries");
    foreach (options[i]) if (int'(options[i]) == force_format) return options[i];
    if (force_format == int'(FORMAT_FENCE)) return FORMAT_FENCE;
    if (!random_formats) return options.size() > 0 ? options[0] : FORMAT_FENCE;
    if (options.size() == 0 || kl_tb_random::chance(20)) return FORMAT_FENCE;
    return options[kl_tb_random::below(options.size())];
  endfunction

  // run lines of a fence node; an attached entry stays with its child
  local function bit split(bit paired[$], ref int unsigned starts[$], ref int unsigned counts[$],
                           input int unsigned max_lines = ENTRIES_PER_LINE);
    int unsigned i;
    int unsigned limit;
    int unsigned count;
    int unsigned item;
    for (int attempt = 0; attempt < 2; attempt++) begin
      starts.delete();
      counts.delete();
      i = 0;
      while (i < paired.size()) begin
        limit = (random_split && attempt == 0) ? kl_tb_random::range(1, ENTRIES_PER_LINE) :
            ENTRIES_PER_LINE;
        count = 0;
        while (i + count < paired.size()) begin
          item = paired[i+count] ? 2 : 1;
          if (count > 0 && count + item > limit) break;
          count += item;
        end
        starts.push_back(i);
        counts.push_back(count);
        i += count;
      end
      if (starts.size() <= max_lines) return 1;
    end
    return 0;
  endfunction

  local function void take(kl_tb_space space, node_format_e format, string what,
                           output int unsigned line, output int unsigned quarter);
    if (!space.take(format, line, quarter))
      kl_tb_report::fail($sformatf("tb table compiler: %s full", what));
  endfunction

  local function kl_tb_node place_walk(int unsigned level, walk_entry_t entries[$],
                                       bit header_valid, walk_leaf_t header_leaf);
    kl_tb_node node;
    node_format_e format;
    kl_tb_data_t data;
    walk_fence_line_t fence;
    walk_entry_t header;
    int unsigned stage;
    bit paired[$];
    int unsigned starts[$];
    int unsigned counts[$];
    int unsigned line;
    int unsigned quarter;
    int unsigned run_line;
    int unsigned index;
    bit [3:0] quarters;
    string what;
    int unsigned runs;
    bit leaf_form;
    bit any_attached;
    walk_entry_t folded[$];
    walk_leaf_t folded_leaf[$];
    bit folded_has_leaf[$];
    kl_tb_data_t leaf_data;
    bit line_has_leaf;
    walk_entry_t entry;

    node   = new();
    stage  = tb_level_stage(level);
    what   = $sformatf("stage %0d", stage);
    runs = 0;
    foreach (entries[i]) if (entries[i].kind != ENTRY_ATTACHED) runs++;
    format = choose_format(entries.size() + 32'(header_valid), runs);
    if (level > NUM_WALK_STAGES)
      kl_tb_coverage::hit($sformatf("walk.pass2.stage%0d.%s", stage, format.name()));
    else kl_tb_coverage::hit($sformatf("walk.stage%0d.%s", stage, format.name()));
    if (format != FORMAT_FENCE) begin
      take(run_space[stage], format, {what, " run lines"}, line, quarter);
      data  = '0;
      index = 4 * quarter;
      if (header_valid) begin
        header = {8'd0, ENTRY_HEADER, PAYLOAD_W'(header_leaf)};
        data[index*WALK_ENTRY_W+:WALK_ENTRY_W] = header;
        index++;
      end
      foreach (entries[i]) begin
        data[index*WALK_ENTRY_W+:WALK_ENTRY_W] = entries[i];
        index++;
      end
      case (format)
        FORMAT_QUARTER: quarters = 4'b0001 << quarter;
        FORMAT_HALF: quarters = 4'b0011 << quarter;
        default: quarters = 4'b1111;
      endcase
      image.write(TB_WALK_RUN, stage, line, data, 64'(quarters));
      node.pointer = {format, LINE_W'(line), 2'(quarter)};
      node.pieces.push_back(make_unit(TB_WALK_RUN, stage, line, quarters));
      return node;
    end

    // Fence node. Attached entries stay beside their children where they fit, and otherwise every
    // child with a covering match becomes a child with leaf in a leaf-backed run line.
    any_attached = 0;
    foreach (entries[i]) any_attached |= entries[i].kind == ENTRY_ATTACHED;
    foreach (entries[i]) paired.push_back(entries[i].kind == ENTRY_ATTACHED);
    leaf_form = any_attached && (entries.size() > 256 || kl_tb_random::chance(leaf_form_percent) ||
                                 !split(paired, starts, counts));
    if (leaf_form) begin
      for (int unsigned i = 0; i < entries.size(); i++) begin
        if (entries[i].kind == ENTRY_ATTACHED) begin
          entry = entries[i+1];
          entry.kind = ENTRY_CHILD_LEAF;
          folded.push_back(entry);
          folded_leaf.push_back(walk_leaf_t'(entries[i].payload));
          folded_has_leaf.push_back(1);
          i++;
        end else begin
          folded.push_back(entries[i]);
          folded_leaf.push_back('0);
          folded_has_leaf.push_back(0);
        end
      end
      entries = folded;
      paired.delete();
      foreach (entries[i]) paired.push_back(0);
      kl_tb_coverage::hit("walk.child_leaf");
    end
    if (!split(paired, starts, counts))
      kl_tb_report::fail("tb table compiler: fence node over 16 run lines");
    kl_tb_coverage::hit($sformatf("walk.fence_lines_%0d", starts.size() > 1 ? 2 : 1));
    if (starts.size() == ENTRIES_PER_LINE) kl_tb_coverage::hit("walk.fence_lines_16");
    if (header_valid) kl_tb_coverage::hit("walk.fence_header");
    take(fence_space[stage], FORMAT_LINE, {what, " fence lines"}, line, quarter);
    fence = '0;
    fence.header.valid = header_valid;
    fence.header.leaf = header_leaf;
    foreach (starts[j]) begin
      line_has_leaf = 0;
      for (int unsigned i = 0; i < counts[j]; i++) begin
        if (leaf_form && folded_has_leaf[starts[j]+i]) line_has_leaf = 1;
      end
      if (line_has_leaf)
        take(leaf_space[stage], FORMAT_LINE, {what, " leaf-backed run lines"}, run_line, quarter);
      else take(run_space[stage], FORMAT_LINE, {what, " run lines"}, run_line, quarter);
      data = '0;
      leaf_data = '0;
      for (int unsigned i = 0; i < counts[j]; i++) begin
        data[i*WALK_ENTRY_W+:WALK_ENTRY_W] = entries[starts[j]+i];
        if (line_has_leaf && folded_has_leaf[starts[j]+i]) begin
          leaf_data[i*WALK_LEAF_W+:WALK_LEAF_W] = folded_leaf[starts[j]+i];
        end
      end
      if (line_has_leaf) image.write(TB_WALK_LEAF, stage, run_line, leaf_data, 64'hf);
      image.write(TB_WALK_RUN, stage, run_line, data, 64'hf);
      node.pieces.push_back(make_unit(TB_WALK_RUN, stage, run_line, 4'hf));
      fence.entry[j].valid = 1;
      fence.entry[j].boundary = entries[starts[j]].boundary;
      fence.entry[j].line = LINE_W'(run_line);
    end
    image.write(TB_WALK_FENCE, stage, line, kl_tb_data_t'(fence), 64'hf);
    node.pieces.push_back(make_unit(TB_WALK_FENCE, stage, line, 4'hf));
    node.pointer = {FORMAT_FENCE, LINE_W'(line), 2'd0};
    return node;
  endfunction

  local function kl_tb_node place_root(root_entry_t entries[$]);
    kl_tb_node node;
    node_format_e format;
    kl_tb_data_t data;
    root_fence_line_t fence;
    bit paired[$];
    int unsigned starts[$];
    int unsigned counts[$];
    int unsigned line;
    int unsigned quarter;
    int unsigned run_line;
    bit [3:0] quarters;

    node   = new();
    format = choose_format(entries.size(), entries.size());
    kl_tb_coverage::hit($sformatf("root.%s", format.name()));
    if (format != FORMAT_FENCE) begin
      take(run_space[0], format, "root run lines", line, quarter);
      data = '0;
      foreach (entries[i]) data[(4*quarter+i)*ROOT_ENTRY_W+:ROOT_ENTRY_W] = entries[i];
      case (format)
        FORMAT_QUARTER: quarters = 4'b0001 << quarter;
        FORMAT_HALF: quarters = 4'b0011 << quarter;
        default: quarters = 4'b1111;
      endcase
      image.write(TB_ROOT_RUN, 0, line, data, 64'(quarters));
      node.pointer = {format, LINE_W'(line), 2'(quarter)};
      node.pieces.push_back(make_unit(TB_ROOT_RUN, 0, line, quarters));
      return node;
    end

    foreach (entries[i]) paired.push_back(1'b0);
    if (!split(paired, starts, counts, ROOT_FENCE_ENTRIES))
      kl_tb_report::fail("tb table compiler: root fence node over 32 run lines");
    take(fence_space[0], FORMAT_LINE, "root fence lines", line, quarter);
    fence = '0;
    foreach (starts[j]) begin
      take(run_space[0], FORMAT_LINE, "root run lines", run_line, quarter);
      data = '0;
      for (int unsigned i = 0; i < counts[j]; i++) begin
        data[i*ROOT_ENTRY_W+:ROOT_ENTRY_W] = entries[starts[j]+i];
      end
      image.write(TB_ROOT_RUN, 0, run_line, data, 64'hf);
      node.pieces.push_back(make_unit(TB_ROOT_RUN, 0, run_line, 4'hf));
      fence.entry[j].valid = 1;
      fence.entry[j].boundary = entries[starts[j]].boundary;
      fence.entry[j].line = ROOT_LINE_W'(run_line);
    end
    image.write(TB_ROOT_FENCE, 0, line, kl_tb_data_t'(fence), 64'hf);
    node.pieces.push_back(make_unit(TB_ROOT_FENCE, 0, line, 4'hf));
    node.pointer = {FORMAT_FENCE, LINE_W'(line), 2'd0};
    return node;
  endfunction

  local function kl_tb_node finish_root(root_entry_t entries[$], kl_tb_node old_root);
    string signature;
    kl_tb_node node;
    if (entries.size() > ROOT_MAX_RUNS)
      kl_tb_report::fail($sformatf("tb table compiler: %0d root runs", entries.size()));
    signature = $sformatf("%p", entries);
    if (old_root != null && old_root.signature == signature) return old_root;
    node = place_root(entries);
    node.signature = signature;
    return node;
  endfunction

  // compact root: override entries of scope 16, one per run
  local function kl_tb_node build_compact(int unsigned vrf, kl_tb_node old_root);
    root_entry_t entries[$];
    root_entry_t entry;
    int unsigned x;
    x = 0;
    while (x < DIRECT_ENTRIES) begin
      entry = '0;
      entry.boundary = ROOT_BITS'(x);
      entry.kind = ROOT_OVERRIDE;
      entry.scope_length = ROOT_LENGTH_W'(ROOT_BITS);
      entry.leaf_valid = leaf_valid[x];
      entry.leaf_result = leaf_result[x];
      entry.leaf_length = leaf_length[x];
      if (child_valid[x]) begin
        entry.child_mode = CHILD_REPLACE;
        entry.child = child[x];
        x++;
      end else begin
        entry.child_mode = (random_formats && kl_tb_random::chance(50)) ? CHILD_CLEAR : CHILD_PASS;
        x++;
        while (x < DIRECT_ENTRIES && !child_valid[x] && same_root_leaf(x, 32'(entry.boundary))) x++;
      end
      entries.push_back(entry);
    end
    if (entries.size() == 1 && !entries[0].leaf_valid && entries[0].child_mode != CHILD_REPLACE
        && !(random_formats && kl_tb_random::chance(
            30
        )))
      return null;
    kl_tb_coverage::hit(entries.size() > 16 ? "root.compact_large" : "root.compact_small");
    return finish_root(entries, old_root);
  endfunction

  // direct root: write the entries when loading, otherwise express the difference as an overlay
  local function kl_tb_node build_overlay(int unsigned index, bit direct_load, kl_tb_node old_root);
    root_entry_t entries[$];
    root_entry_t entry;
    direct_entry_t stored;
    direct_entry_t target;
    child_mode_e need;
    bit leaf_same;
    bit open;
    bit target_is_leaf;
    int unsigned low;
    int unsigned high;
    int unsigned new_low;
    int unsigned new_high;

    if (direct_load) begin
      for (int unsigned x = 0; x < DIRECT_ENTRIES; x++) begin
        target = '0;
        target.leaf_valid = leaf_valid[x];
        target.leaf_result = leaf_result[x];
        target.leaf_length = leaf_length[x];
        target.child_valid = child_valid[x];
        target.child = child[x];
        if (image.direct[index][x] != DIRECT_ENTRY_W'(target))
          image.write(TB_DIRECT, index, x, kl_tb_data_t'(target), 64'h1);
      end
      kl_tb_coverage::hit("direct.load");
    end

    open  = 0;
    entry = '0;
    low   = 0;
    high  = 0;
    for (int unsigned x = 0; x < DIRECT_ENTRIES; x++) begin
      stored = direct_entry_t'(image.direct[index][x]);
      leaf_same = stored.leaf_valid == leaf_valid[x]
                  && (!leaf_valid[x] || (stored.leaf_result == leaf_result[x]
                                         && stored.leaf_length == leaf_length[x]));
      if (stored.child_valid == child_valid[x] && (!child_valid[x] || stored.child == child[x]))
        need = CHILD_PASS;
      else if (!child_valid[x]) need = CHILD_CLEAR;
      else need = CHILD_REPLACE;

      // can x join the open run
      if (open) begin
        if (entry.kind == ROOT_PASS) begin
          if (need == CHILD_PASS && leaf_same) continue;
        end else if (entry.child_mode != CHILD_REPLACE && need == entry.child_mode) begin
          target_is_leaf = entry.leaf_valid == leaf_valid[x]
                           && (!leaf_valid[x] || (entry.leaf_result == leaf_result[x]
                                                  && entry.leaf_length == leaf_length[x]));
          new_low = low;
          new_high = high;
          if (target_is_leaf) begin
            if (!leaf_same && stored.leaf_valid && stored.leaf_length > new_low)
              new_low = stored.leaf_length;
          end else if (leaf_same && stored.leaf_valid) begin
            if (stored.leaf_length - 1 < new_high) new_high = stored.leaf_length - 1;
          end else begin
            new_low  = 1;
            new_high = 0;
          end
          if (new_low <= new_high) begin
            low  = new_low;
            high = new_high;
            continue;
          end
        end
        entries.push_back(close_run(entry, low, high));
      end

      // new run
      open = 1;
      entry = '0;
      entry.boundary = ROOT_BITS'(x);
      if (need == CHILD_PASS && leaf_same) begin
        entry.kind = ROOT_PASS;
      end else begin
        entry.kind = ROOT_OVERRIDE;
        entry.leaf_valid = leaf_valid[x];
        entry.leaf_result = leaf_result[x];
        entry.leaf_length = leaf_length[x];
        entry.child_mode = need;
        if (need == CHILD_REPLACE) entry.child = child[x];
        low  = (!leaf_same && stored.leaf_valid) ? stored.leaf_length : 0;
        high = ROOT_BITS;
      end
    end
    entries.push_back(close_run(entry, low, high));

    if (entries.size() == 1 && entries[0].kind == ROOT_PASS) begin
      if (!(random_formats && kl_tb_random::chance(40))) begin
        kl_tb_coverage::hit("direct.no_overlay");
        return null;
      end
      kl_tb_coverage::hit("direct.pass_overlay");
    end
    return finish_root(entries, old_root);
  endfunction

  local function root_entry_t close_run(root_entry_t entry, int unsigned low, int unsigned high);
    if (entry.kind != ROOT_OVERRIDE) begin
      kl_tb_coverage::hit("overlay.pass");
      return entry;
    end
    entry.scope_length = ROOT_LENGTH_W'(kl_tb_random::range(int'(low), int'(high)));
    kl_tb_coverage::hit("overlay.override");
    if (entry.scope_length < ROOT_BITS) kl_tb_coverage::hit("overlay.scope_below_16");
    if (!entry.leaf_valid) kl_tb_coverage::hit("overlay.leaf_invalid");
    kl_tb_coverage::hit($sformatf("overlay.child_%s", entry.child_mode.name()));
    return entry;
  endfunction

endclass
