// reads the testbench's own images the way the microarchitecture describes; it tells which
// words a lookup uses and checks the table compiler against the route model
class kl_tb_walker;

  kl_tb_image image;
  kl_tb_word_ref_t used[$];

  // the last lookup still held a child after walk stage 8 and needs the second pass
  bit recirculated;

  // index in used of the first word read by the second pass
  int unsigned second_pass_first;

  function new(kl_tb_image image);
    this.image = image;
  endfunction

  local function void use_word(kl_tb_memory_e memory, int unsigned unit, int unsigned line,
                               int unsigned word);
    used.push_back(tb_word_ref(memory, unit, line, word));
  endfunction

  local function void use_node(kl_tb_memory_e memory, int unsigned unit, node_ptr_t node);
    case (node.format)
      FORMAT_QUARTER: use_word(memory, unit, node.line, node.quarter);
      FORMAT_HALF: begin
        use_word(memory, unit, node.line, node.quarter);
        use_word(memory, unit, node.line, node.quarter + 1);
      end
      default: for (int unsigned w = 0; w < 4; w++) use_word(memory, unit, node.line, w);
    endcase
  endfunction

  static function int unsigned first_entry(node_ptr_t node);
    return node.format == FORMAT_QUARTER || node.format == FORMAT_HALF ? 4 * node.quarter : 0;
  endfunction

  static function int unsigned entry_count(node_ptr_t node);
    case (node.format)
      FORMAT_QUARTER: return 4;
      FORMAT_HALF: return 8;
      default: return 16;
    endcase
  endfunction

  // root node: entry of highest index, not empty, boundary at or below the key
  local function bit root_select(node_ptr_t node, bit [ROOT_BITS-1:0] x,
                                 output root_entry_t chosen);
    root_fence_line_t fence;
    root_entry_t entry;
    int unsigned line;
    int selected;
    chosen = '0;
    line   = node.line;
    if (node.format == FORMAT_FENCE) begin
      image.fetch(TB_ROOT_FENCE, 0, line);
      fence = root_fence_line_t'(image.root_fence[line]);
      for (int unsigned w = 0; w < 4; w++) use_word(TB_ROOT_FENCE, 0, line, w);
      selected = -1;
      for (int j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
        if (fence.entry[j].valid && fence.entry[j].boundary <= x) selected = j;
      end
      if (selected < 0) return 0;
      line = fence.entry[selected].line;
      for (int unsigned w = 0; w < 4; w++) use_word(TB_ROOT_RUN, 0, line, w);
    end else begin
      use_node(TB_ROOT_RUN, 0, node);
    end
    image.fetch(TB_ROOT_RUN, 0, line);
    selected = -1;
    for (int unsigned i = first_entry(node); i < first_entry(node) + entry_count(node); i++) begin
      entry = root_entry_t'(image.root_run[line][i*ROOT_ENTRY_W+:ROOT_ENTRY_W]);
      if (entry.kind != ROOT_EMPTY && entry.boundary <= x) selected = int'(i);
    end
    if (selected < 0) return 0;
    chosen = root_entry_t'(image.root_run[line][selected*ROOT_ENTRY_W+:ROOT_ENTRY_W]);
    return 1;
  endfunction

  function kl_tb_lookup_response lookup(int unsigned vrf, bit family, bit [ADDR_W-1:0] address,
                                        bit [HASH_W-1:0] hash);
    bit [ADDR_W-1:0] key;
    descriptor_t descriptor;
    direct_entry_t direct_entry;
    root_entry_t root;
    bit root_found;
    bit leaf_valid;
    kl_tb_result_t leaf_result;
    int unsigned leaf_length;
    bit child_valid;
    node_ptr_t child;
    bit best_valid;
    kl_tb_result_t best_result;
    int unsigned best_length;
    int unsigned next_hop;
    action_e action;
    kl_tb_lookup_response response;

    used.delete();
    recirculated = 0;
    second_pass_first = 0;
    key = family == FAMILY_IPV4 ? {address[127:96], 96'b0} : address;

    // descriptor
    image.fetch_bank(vrf);
    image.fetch(TB_DESCRIPTOR, 0, kl_tb_image::descriptor_line(image.bank[vrf], vrf, family));
    descriptor = image.active_descriptor(vrf, family);
    use_word(TB_DESCRIPTOR, 0, kl_tb_image::descriptor_line(image.bank[vrf], vrf, family), 0);
    if (!descriptor.valid) return finish(kl_tb_lookup_response::miss(descriptor.miss_action));

    // direct entry and root node
    direct_entry = '0;
    if (descriptor.direct) begin
      image.fetch(TB_DIRECT, descriptor.direct_index, key[127:112]);
      direct_entry = direct_entry_t'(image.direct[descriptor.direct_index][key[127:112]]);
      use_word(TB_DIRECT, descriptor.direct_index, key[127:112], 0);
    end
    root_found = 0;
    if (descriptor.root_valid) root_found = root_select(descriptor.root, key[127:112], root);

    // root combine
    leaf_valid = direct_entry.leaf_valid;
    leaf_result = direct_entry.leaf_result;
    leaf_length = direct_entry.leaf_length;
    child_valid = direct_entry.child_valid;
    child = direct_entry.child;
    if (root_found && root.kind == ROOT_OVERRIDE) begin
      if (!direct_entry.leaf_valid || direct_entry.leaf_length <= root.scope_length) begin
        leaf_valid  = root.leaf_valid;
        leaf_result = root.leaf_result;
        leaf_length = root.leaf_length;
      end
      case (root.child_mode)
        CHILD_REPLACE: begin
          child_valid = 1;
          child = root.child;
        end
        CHILD_CLEAR: child_valid = 0;
        default: ;
      endcase
    end
    best_valid  = leaf_valid || descriptor.default_valid;
    best_result = leaf_valid ? leaf_result : descriptor.default_result;
    best_length = leaf_valid ? leaf_length : 0;

    // walk stages, then the second pass of an IPv6 lookup through stages 1 to 6
    for (int unsigned level = 1; level <= TB_LEVELS && child_valid; level++) begin
      if (family == FAMILY_IPV4 && level > 2) break;
      if (level == NUM_WALK_STAGES + 1) begin
        if (path_error()) break;
        recirculated = 1;
        second_pass_first = used.size();
      end
      walk_stage(level, child, key, child_valid, best_valid, best_result, best_length);
    end
    if (!best_valid) return finish(kl_tb_lookup_response::miss(descriptor.miss_action));

    // ecmp member and next hop
    next_hop = best_result[NEXT_HOP_W-1:0];
    if (best_result[RESULT_W-1]) begin
      next_hop = group_member(best_result[ECMP_GROUP_W-1:0], hash);
    end
    image.fetch(TB_NEXT_HOP, 0, next_hop);
    action = action_e'(image.next_hop[next_hop][1:0]);
    use_word(TB_NEXT_HOP, 0, next_hop, 0);
    response = kl_tb_lookup_response::make(action, next_hop, 1, best_length, 0);
    return finish(response);
  endfunction

  local function int unsigned group_member(int unsigned group, bit [HASH_W-1:0] hash);
    bit [5:0] last_member;
    bit [7:0] h;
    int unsigned member;
    h = kl_tb_ecmp_group::fold(hash);
    image.fetch(TB_ECMP_BOUNDARY, 0, group);
    image.fetch(TB_ECMP_MEMBER, 0, group);
    last_member = image.ecmp_boundary[group][509:504];
    member = 0;
    for (int unsigned i = 0; i < ECMP_BOUNDARIES; i++) begin
      if (i < last_member && image.ecmp_boundary[group][8*i+:8] <= h) member++;
    end
    for (int unsigned w = 0; w < ECMP_BOUNDARY_WORDS; w++) use_word(TB_ECMP_BOUNDARY, 0, group, w);
    use_word(TB_ECMP_MEMBER, 0, group, member);
    return image.ecmp_member[group][NEXT_HOP_W*member+:NEXT_HOP_W];
  endfunction

  local function void walk_stage(
      int unsigned level, inout node_ptr_t node, input bit [ADDR_W-1:0] key, output bit child_valid,
      inout bit best_valid, inout kl_tb_result_t best_result, inout int unsigned best_length);
    walk_fence_line_t fence;
    walk_entry_t entries[ENTRIES_PER_LINE];
    walk_entry_t entry;
    walk_leaf_t leaf;
    int unsigned base;
    int unsigned line;
    int unsigned first;
    int unsigned count;
    int selected;
    bit [7:0] byte_value;
    int unsigned stage;

    child_valid = 0;
    stage = tb_level_stage(level);
    base = ROOT_BITS + STRIDE_BITS * (level - 1);
    byte_value = key[ADDR_W-1-base-:8];
    line = node.line;
    first = first_entry(node);
    count = entry_count(node);

    // fence read
    if (node.format == FORMAT_FENCE) begin
      image.fetch(TB_WALK_FENCE, stage, line);
      fence = walk_fence_line_t'(image.walk_fence[stage][line]);
      for (int unsigned w = 0; w < 4; w++) use_word(TB_WALK_FENCE, stage, line, w);
      if (fence.header.valid) begin
        best_valid  = 1;
        best_result = fence.header.leaf.result;
        best_length = base + fence.header.leaf.rel_length;
      end
      selected = -1;
      for (int j = 0; j < ENTRIES_PER_LINE; j++) begin
        if (fence.entry[j].valid && fence.entry[j].boundary <= byte_value) selected = j;
      end
      if (selected < 0) return;
      line = fence.entry[selected].line;
      for (int unsigned w = 0; w < 4; w++) use_word(TB_WALK_RUN, stage, line, w);
    end else begin
      use_node(TB_WALK_RUN, stage, node);
    end

    // run read
    image.fetch(TB_WALK_RUN, stage, line);
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      entries[i] = walk_entry_t'(image.walk_run[stage][line][i*WALK_ENTRY_W+:WALK_ENTRY_W]);
    end
    if (node.format != FORMAT_FENCE && entries[first].kind == ENTRY_HEADER) begin
      leaf = walk_leaf_t'(entries[first].payload);
      best_valid = 1;
      best_result = leaf.result;
      best_length = base + leaf.rel_length;
    end
    selected = -1;
    for (int unsigned i = first; i < first + count; i++) begin
      if (!(entries[i].kind inside {ENTRY_NO_MATCH, ENTRY_LEAF, ENTRY_CHILD, ENTRY_CHILD_LEAF}))
        continue;
      if (entries[i].boundary <= byte_value) selected = int'(i);
    end
    if (selected < 0) return;
    entry = entries[selected];
    case (entry.kind)
      ENTRY_LEAF: begin
        leaf = walk_leaf_t'(entry.payload);
        best_valid = 1;
        best_result = leaf.result;
        best_length = base + leaf.rel_length;
      end
      ENTRY_CHILD: begin
        if (selected > int'(first) && entries[selected-1].kind == ENTRY_ATTACHED
            && entries[selected-1].boundary == entry.boundary) begin
          leaf = walk_leaf_t'(entries[selected-1].payload);
          best_valid = 1;
          best_result = leaf.result;
          best_length = base + leaf.rel_length;
        end
        child_valid = 1;
        node = node_ptr_t'(entry.payload);
      end
      ENTRY_CHILD_LEAF: begin
        // the leaf line at the run line's address, only the word of this entry
        image.fetch(TB_WALK_LEAF, stage, line);
        leaf = walk_leaf_t'(image.walk_leaf[stage][line][selected*WALK_LEAF_W+:WALK_LEAF_W]);
        use_word(TB_WALK_LEAF, stage, line, selected / 4);
        best_valid = 1;
        best_result = leaf.result;
        best_length = base + leaf.rel_length;
        child_valid = 1;
        node = node_ptr_t'(entry.payload);
      end
      default: ;
    endcase
  endfunction

  // an uncorrectable word on the path turns the answer into a punt
  local function bit path_error();
    foreach (used[i]) if (image.word_state(used[i]) == 2) return 1;
    return 0;
  endfunction

  local function kl_tb_lookup_response finish(kl_tb_lookup_response response);
    if (path_error()) return kl_tb_lookup_response::ecc_punt();
    return response;
  endfunction

endclass
