typedef enum int {
  WALK_DESCRIPTOR,
  WALK_ROOT,
  WALK_ROOT_RUN,
  WALK_FENCE,
  WALK_RUN,
  WALK_PASS_END,
  WALK_ECMP,
  WALK_NEXT_HOP,
  WALK_DONE
} kl_tb_walk_step_e;

// Sampling edges after the admission edge, from the pipeline section of the microarchitecture. The
// second pass adds the recirculation delay to the stage, ECMP and next-hop edges.
localparam int unsigned TB_EDGE_DESCRIPTOR = 1;
localparam int unsigned TB_EDGE_ROOT_FENCE = 3;
localparam int unsigned TB_EDGE_ROOT_RUN = 5;
localparam int unsigned TB_EDGE_HOST = 36;
localparam int unsigned TB_EDGE_PASS_END = 38;
localparam int unsigned TB_EDGE_ECMP = 39;
localparam int unsigned TB_EDGE_NEXT_HOP = 41;

// ECC events of a lookup read are reported two edges after its sampling edge, and those of the
// host-route ways at n + 39, from the interface specification's ECC counters
localparam int unsigned TB_ECC_REPORT_DELAY = 2;
localparam int unsigned TB_EDGE_HOST_REPORT = 39;

// one lookup's walk, taken one sampling edge at a time, and what its reads met
class kl_tb_walk;

  int unsigned vrf;
  bit family;
  bit [ADDR_W-1:0] key;
  bit [HASH_W-1:0] hash;

  kl_tb_walk_step_e step;
  int unsigned next_edge;
  int unsigned level;
  bit host_pending;

  descriptor_t descriptor;
  direct_entry_t direct_entry;
  int unsigned root_line;
  bit root_line_valid;
  node_ptr_t node;
  int unsigned run_line;
  bit child_valid;
  bit best_valid;
  kl_tb_result_t best_result;
  int unsigned best_length;
  bit host_uncorrectable;
  kl_tb_word_ref_t host_bad_word;
  kl_tb_lookup_response response;

  // the first pass is over and the walk holds a child after walk stage 8
  bit pass_ended;
  bit recirculated;
  int unsigned second_pass_first;

  // words used, with the edge of their read
  kl_tb_word_ref_t used[$];
  int unsigned used_edge[$];

  // the first uncorrectable word used and its edge
  bit uncorrectable;
  kl_tb_word_ref_t bad_word;
  int unsigned bad_edge;

  // ECC events, one per RAM and sampling edge: reads with a used word uncorrectable and with a used
  // word corrected, and reads with an error only in words of the line that the lookup does not use
  int unsigned reads_uncorrectable;
  int unsigned reads_corrected;
  int unsigned reads_unused_error;
  int unsigned host_reads_corrected;
  int unsigned host_lookup_corrected;

  // the uncorrectable events and the edge after the admission at which they are reported, which
  // is one edge for a whole walk, because no read after the first uncorrectable one counts
  bit [31:0] bad_events[$];
  int unsigned bad_report_edge;

  // host-route way events, held until the token leaves walk stage 8 without the ECC-error flag
  int unsigned host_uncorrectable_reads;
  int unsigned host_corrected_reads;
  bit [31:0] host_bad_events[$];

  function string show_bad();
    kl_tb_memory_e memory;
    if (!uncorrectable) return "none";
    memory = kl_tb_memory_e'(bad_word.memory);
    return $sformatf(
        "%s %0d line %0d word %0d at edge n+%0d",
        memory.name(),
        bad_word.unit,
        bad_word.line,
        bad_word.word,
        bad_edge
    );
  endfunction

endclass

// reads the testbench's own images the way the microarchitecture describes; it tells which
// words a lookup uses and checks the table compiler against the route model
class kl_tb_walker;

  kl_tb_image image;
  kl_tb_word_ref_t used[$];

  // the last lookup still held a child after walk stage 8 and needs the second pass
  bit recirculated;

  // index in used of the first word read by the second pass
  int unsigned second_pass_first;

  // build B reads the host-route ways of every first pass
  bit build_b;

  function new(kl_tb_image image);
    this.image = image;
  endfunction

  // a walk that starts at the admission edge and is advanced by the caller
  function kl_tb_walk start(int unsigned vrf, bit family, bit [ADDR_W-1:0] address,
                            bit [HASH_W-1:0] hash);
    kl_tb_walk walk;
    walk = new();
    walk.vrf = vrf;
    walk.family = family;
    walk.key = family == FAMILY_IPV4 ? {address[127:96], 96'b0} : address;
    walk.hash = hash;
    walk.step = WALK_DESCRIPTOR;
    walk.next_edge = TB_EDGE_DESCRIPTOR;
    walk.host_pending = build_b;
    return walk;
  endfunction

  // the whole walk on the images as they are now
  function kl_tb_lookup_response lookup(int unsigned vrf, bit family, bit [ADDR_W-1:0] address,
                                        bit [HASH_W-1:0] hash);
    kl_tb_walk walk;
    walk = start(vrf, family, address, hash);
    advance(walk, '1);
    used = walk.used;
    recirculated = walk.recirculated;
    second_pass_first = walk.second_pass_first;
    return walk.response;
  endfunction

  // every read of the walk sampled at or before the edge (edges counted from the admission)
  function void advance(kl_tb_walk walk, int unsigned upto);
    while (walk.step != WALK_DONE) begin
      if (walk.host_pending && TB_EDGE_HOST < walk.next_edge && TB_EDGE_HOST <= upto)
        host_read(walk);
      if (walk.next_edge > upto) return;
      do_step(walk);
    end
  endfunction

  // a read of one RAM at one edge: the line is taken as the RAM holds it now
  local function void read(kl_tb_walk walk, kl_tb_memory_e memory, int unsigned unit,
                           int unsigned line, bit [63:0] words);
    int unsigned state;
    bit bad;
    bit corrected;
    bit unused_error;
    kl_tb_word_ref_t target;
    image.fetch(memory, unit, line);
    bad = 0;
    corrected = 0;
    unused_error = 0;
    for (int unsigned w = 0; w < tb_words(memory); w++) begin
      target = tb_word_ref(memory, unit, line, w);
      state  = image.word_state(target);
      if (!words[w]) begin
        if (state != 0) unused_error = 1;
        continue;
      end
      walk.used.push_back(target);
      walk.used_edge.push_back(walk.next_edge);
      if (state == 2) begin
        if (!walk.uncorrectable) begin
          walk.bad_word = target;
          walk.bad_edge = walk.next_edge;
        end
        walk.uncorrectable = 1;
        bad = 1;
      end
      if (state == 1) corrected = 1;
    end
    if (unused_error && !bad && !corrected) walk.reads_unused_error++;
    if (memory == TB_HOST_WAY) begin
      if (corrected) walk.host_corrected_reads++;
      if (bad) begin
        walk.host_uncorrectable_reads++;
        walk.host_bad_events.push_back({tb_memory_number(memory, unit), 24'(line)});
      end
      return;
    end
    if (corrected) walk.reads_corrected++;
    if (bad) begin
      walk.reads_uncorrectable++;
      walk.bad_events.push_back({tb_memory_number(memory, unit), 24'(line)});
      walk.bad_report_edge = walk.next_edge + TB_ECC_REPORT_DELAY;
    end
  endfunction

  local function bit [63:0] node_words(node_ptr_t node);
    case (node.format)
      FORMAT_QUARTER: return 64'(1) << node.quarter;
      FORMAT_HALF: return 64'(3) << node.quarter;
      default: return 64'hf;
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

  // The eight slot words of the four candidate lines, one read per way. An uncorrectable word is
  // held until the token leaves walk stage 8, because the walk goes on meanwhile. A walk that has
  // already met an uncorrectable word reads no way, because the specification leaves open whether
  // the unit reads them for a token that it leaves alone.
  local function void host_read(kl_tb_walk walk);
    int unsigned saved_edge;
    walk.host_pending = 0;
    if (walk.uncorrectable) return;
    saved_edge = walk.next_edge;
    walk.next_edge = TB_EDGE_HOST;
    for (int unsigned way = 0; way < TB_HOST_WAYS; way++) begin
      read(walk, TB_HOST_WAY, way, kl_tb_host_hash::line(way, walk.vrf, walk.family, walk.key),
           64'h3);
    end
    walk.host_uncorrectable = walk.uncorrectable;
    walk.host_bad_word = walk.bad_word;
    walk.uncorrectable = 0;
    walk.next_edge = saved_edge;
  endfunction

  // the next step's reads; uncorrectable words end the walk, as the token's ECC flag does
  local function void do_step(kl_tb_walk walk);
    int unsigned was_uncorrectable;
    was_uncorrectable = walk.uncorrectable;
    case (walk.step)
      WALK_DESCRIPTOR: descriptor_step(walk);
      WALK_ROOT: root_step(walk);
      WALK_ROOT_RUN: root_run_step(walk);
      WALK_FENCE: fence_step(walk);
      WALK_RUN: run_step(walk);
      WALK_PASS_END: pass_end_step(walk);
      WALK_ECMP: ecmp_step(walk);
      WALK_NEXT_HOP: next_hop_step(walk);
      default: ;
    endcase
    if (walk.uncorrectable && !was_uncorrectable && walk.step != WALK_DONE) begin
      walk.child_valid = 0;
      go_pass_end(walk);
    end
  endfunction

  local function void descriptor_step(kl_tb_walk walk);
    int unsigned line;
    image.fetch_bank(walk.vrf);
    line = kl_tb_image::descriptor_line(image.bank[walk.vrf], walk.vrf, walk.family);
    read(walk, TB_DESCRIPTOR, 0, line, 64'h1);
    walk.descriptor = descriptor_t'(image.descriptor[line]);
    walk.direct_entry = '0;
    walk.root_line_valid = 0;
    walk.child_valid = 0;
    walk.best_valid = 0;
    if (walk.uncorrectable) return;
    if (!walk.descriptor.valid) begin
      walk.response = kl_tb_lookup_response::miss(walk.descriptor.miss_action);
      go_pass_end(walk);
      return;
    end
    walk.step = WALK_ROOT;
    walk.next_edge = TB_EDGE_ROOT_FENCE;
  endfunction

  // direct entry and root fence line
  local function void root_step(kl_tb_walk walk);
    root_fence_line_t fence;
    int selected;
    node_ptr_t root;
    root = walk.descriptor.root;
    if (walk.descriptor.direct) begin
      read(walk, TB_DIRECT, walk.descriptor.direct_index, walk.key[127:112], 64'h1);
      walk.direct_entry =
          direct_entry_t'(image.direct[walk.descriptor.direct_index][walk.key[127:112]]);
    end
    walk.root_line_valid = 0;
    if (walk.descriptor.root_valid && root.format == FORMAT_FENCE) begin
      read(walk, TB_ROOT_FENCE, 0, root.line, 64'hf);
      fence = root_fence_line_t'(image.root_fence[root.line]);
      selected = -1;
      for (int j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
        if (fence.entry[j].valid && fence.entry[j].boundary <= walk.key[127:112]) selected = j;
      end
      if (selected >= 0) begin
        walk.root_line = fence.entry[selected].line;
        walk.root_line_valid = 1;
      end
    end else if (walk.descriptor.root_valid) begin
      walk.root_line = root.line;
      walk.root_line_valid = 1;
    end
    walk.step = WALK_ROOT_RUN;
    walk.next_edge = TB_EDGE_ROOT_RUN;
  endfunction

  // root run line and the root combine
  local function void root_run_step(kl_tb_walk walk);
    root_entry_t entry;
    root_entry_t chosen;
    node_ptr_t root;
    int selected;
    int unsigned first;
    int unsigned count;
    bit leaf_valid;
    kl_tb_result_t leaf_result;
    int unsigned leaf_length;
    root = walk.descriptor.root;
    selected = -1;
    chosen = '0;
    if (walk.root_line_valid) begin
      first = root.format == FORMAT_FENCE ? 0 : first_entry(root);
      count = root.format == FORMAT_FENCE ? ENTRIES_PER_LINE : entry_count(root);
      read(walk, TB_ROOT_RUN, 0, walk.root_line, root.format == FORMAT_FENCE ? 64'hf : node_words(
           root));
      if (walk.uncorrectable) return;
      for (int unsigned i = first; i < first + count; i++) begin
        entry = root_entry_t'(image.root_run[walk.root_line][i*ROOT_ENTRY_W+:ROOT_ENTRY_W]);
        if (entry.kind != ROOT_EMPTY && entry.boundary <= walk.key[127:112]) selected = int'(i);
      end
      if (selected >= 0)
        chosen = root_entry_t'(image.root_run[walk.root_line][selected*ROOT_ENTRY_W+:ROOT_ENTRY_W]);
    end
    if (walk.uncorrectable) return;

    leaf_valid = walk.direct_entry.leaf_valid;
    leaf_result = walk.direct_entry.leaf_result;
    leaf_length = walk.direct_entry.leaf_length;
    walk.child_valid = walk.direct_entry.child_valid;
    walk.node = walk.direct_entry.child;
    if (selected >= 0 && chosen.kind == ROOT_OVERRIDE) begin
      if (!walk.direct_entry.leaf_valid || walk.direct_entry.leaf_length <= chosen.scope_length)
      begin
        leaf_valid  = chosen.leaf_valid;
        leaf_result = chosen.leaf_result;
        leaf_length = chosen.leaf_length;
      end
      case (chosen.child_mode)
        CHILD_REPLACE: begin
          walk.child_valid = 1;
          walk.node = chosen.child;
        end
        CHILD_CLEAR: walk.child_valid = 0;
        default: ;
      endcase
    end
    walk.best_valid = leaf_valid || walk.descriptor.default_valid;
    walk.best_result = leaf_valid ? leaf_result : walk.descriptor.default_result;
    walk.best_length = leaf_valid ? leaf_length : 0;
    walk.level = 1;
    go_level(walk);
  endfunction

  local function int unsigned level_edge(int unsigned level, int unsigned fence_edge);
    int unsigned stage;
    stage = tb_level_stage(level);
    return (fence_edge ? 3 : 5) + 4 * stage + (level > NUM_WALK_STAGES ? TB_REENTRY_DELAY : 0);
  endfunction

  // the next level's fence or run read, or the end of the pass
  local function void go_level(kl_tb_walk walk);
    bit last;
    last = walk.level > TB_LEVELS || (walk.family == FAMILY_IPV4 && walk.level > 2)
        || walk.level == NUM_WALK_STAGES + 1 && !walk.pass_ended;
    if (!walk.child_valid || last) begin
      if (walk.pass_ended) go_result(walk);
      else go_pass_end(walk);
      return;
    end
    walk.step = walk.node.format == FORMAT_FENCE ? WALK_FENCE : WALK_RUN;
    walk.next_edge = level_edge(walk.level, walk.node.format == FORMAT_FENCE);
    walk.run_line = walk.node.line;
  endfunction

  local function void go_pass_end(kl_tb_walk walk);
    if (walk.pass_ended) begin
      go_result(walk);
      return;
    end
    walk.step = WALK_PASS_END;
    walk.next_edge = TB_EDGE_PASS_END;
  endfunction

  // The token leaves walk stage 8: host-route errors apply, and a child recirculates. The ways'
  // events count only for a token that reaches this point without the ECC-error flag.
  local function void pass_end_step(kl_tb_walk walk);
    walk.pass_ended = 1;
    if (!walk.uncorrectable) begin
      walk.reads_corrected += walk.host_corrected_reads;
      walk.reads_uncorrectable += walk.host_uncorrectable_reads;
      walk.host_reads_corrected  = walk.host_corrected_reads;
      walk.host_lookup_corrected = walk.host_corrected_reads > 0;
      if (walk.host_uncorrectable_reads > 0) begin
        walk.bad_events = walk.host_bad_events;
        walk.bad_report_edge = TB_EDGE_HOST_REPORT;
      end
    end
    if (!walk.uncorrectable && walk.host_uncorrectable) begin
      walk.uncorrectable = 1;
      walk.bad_word = walk.host_bad_word;
      walk.bad_edge = TB_EDGE_HOST;
    end
    if (!walk.uncorrectable && walk.child_valid && walk.family == FAMILY_IPV6
        && walk.level == NUM_WALK_STAGES + 1) begin
      walk.recirculated = 1;
      walk.second_pass_first = walk.used.size();
      go_level(walk);
      return;
    end
    go_result(walk);
  endfunction

  local function void go_result(kl_tb_walk walk);
    int unsigned delay;
    delay = walk.recirculated ? TB_REENTRY_DELAY : 0;
    if (walk.uncorrectable) begin
      walk.response = kl_tb_lookup_response::ecc_punt();
      walk.step = WALK_DONE;
      return;
    end
    if (!walk.descriptor.valid) begin
      walk.step = WALK_DONE;
      return;
    end
    if (!walk.best_valid) begin
      walk.response = kl_tb_lookup_response::miss(walk.descriptor.miss_action);
      walk.step = WALK_DONE;
      return;
    end
    if (walk.best_result[RESULT_W-1]) begin
      walk.step = WALK_ECMP;
      walk.next_edge = TB_EDGE_ECMP + delay;
    end else begin
      walk.step = WALK_NEXT_HOP;
      walk.next_edge = TB_EDGE_NEXT_HOP + delay;
    end
  endfunction

  local function void fence_step(kl_tb_walk walk);
    walk_fence_line_t fence;
    int selected;
    int unsigned base;
    int unsigned stage;
    bit [7:0] byte_value;
    stage = tb_level_stage(walk.level);
    base = ROOT_BITS + STRIDE_BITS * (walk.level - 1);
    byte_value = walk.key[ADDR_W-1-base-:8];
    read(walk, TB_WALK_FENCE, stage, walk.node.line, 64'hf);
    if (walk.uncorrectable) return;
    fence = walk_fence_line_t'(image.walk_fence[stage][walk.node.line]);
    if (fence.header.valid) begin
      walk.best_valid  = 1;
      walk.best_result = fence.header.leaf.result;
      walk.best_length = base + fence.header.leaf.rel_length;
    end
    selected = -1;
    for (int j = 0; j < ENTRIES_PER_LINE; j++) begin
      if (fence.entry[j].valid && fence.entry[j].boundary <= byte_value) selected = j;
    end
    if (selected < 0) begin
      walk.child_valid = 0;
      go_level(walk);
      return;
    end
    walk.run_line = fence.entry[selected].line;
    walk.step = WALK_RUN;
    walk.next_edge = level_edge(walk.level, 0);
  endfunction

  local function void run_step(kl_tb_walk walk);
    walk_entry_t entries[ENTRIES_PER_LINE];
    walk_entry_t entry;
    walk_leaf_t leaf;
    node_ptr_t node;
    int unsigned base;
    int unsigned line;
    int unsigned first;
    int unsigned count;
    int selected;
    bit [7:0] byte_value;
    int unsigned stage;

    node = walk.node;
    stage = tb_level_stage(walk.level);
    base = ROOT_BITS + STRIDE_BITS * (walk.level - 1);
    byte_value = walk.key[ADDR_W-1-base-:8];
    line = walk.run_line;
    first = first_entry(node);
    count = entry_count(node);
    walk.child_valid = 0;
    read(walk, TB_WALK_RUN, stage, line, node.format == FORMAT_FENCE ? 64'hf : node_words(node));
    if (walk.uncorrectable) return;
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      entries[i] = walk_entry_t'(image.walk_run[stage][line][i*WALK_ENTRY_W+:WALK_ENTRY_W]);
    end
    if (node.format != FORMAT_FENCE && entries[first].kind == ENTRY_HEADER) begin
      leaf = walk_leaf_t'(entries[first].payload);
      walk.best_valid = 1;
      walk.best_result = leaf.result;
      walk.best_length = base + leaf.rel_length;
    end
    selected = -1;
    for (int unsigned i = first; i < first + count; i++) begin
      if (!(entries[i].kind inside {ENTRY_NO_MATCH, ENTRY_LEAF, ENTRY_CHILD, ENTRY_CHILD_LEAF}))
        continue;
      if (entries[i].boundary <= byte_value) selected = int'(i);
    end
    if (selected >= 0) begin
      entry = entries[selected];
      case (entry.kind)
        ENTRY_LEAF: begin
          leaf = walk_leaf_t'(entry.payload);
          walk.best_valid = 1;
          walk.best_result = leaf.result;
          walk.best_length = base + leaf.rel_length;
        end
        ENTRY_CHILD: begin
          if (selected > int'(first) && entries[selected-1].kind == ENTRY_ATTACHED
              && entries[selected-1].boundary == entry.boundary) begin
            leaf = walk_leaf_t'(entries[selected-1].payload);
            walk.best_valid = 1;
            walk.best_result = leaf.result;
            walk.best_length = base + leaf.rel_length;
          end
          walk.child_valid = 1;
          walk.node = node_ptr_t'(entry.payload);
        end
        ENTRY_CHILD_LEAF: begin
          // the leaf line at the run line's address, read at the same edge, only this entry's word
          read(walk, TB_WALK_LEAF, stage, line, 64'(1) << (selected / 4));
          if (walk.uncorrectable) return;
          leaf = walk_leaf_t'(image.walk_leaf[stage][line][selected*WALK_LEAF_W+:WALK_LEAF_W]);
          walk.best_valid = 1;
          walk.best_result = leaf.result;
          walk.best_length = base + leaf.rel_length;
          walk.child_valid = 1;
          walk.node = node_ptr_t'(entry.payload);
        end
        default: ;
      endcase
    end
    walk.level++;
    go_level(walk);
  endfunction

  // all eight boundary words and the chosen member word
  local function void ecmp_step(kl_tb_walk walk);
    bit [5:0] last_member;
    bit [7:0] h;
    int unsigned group;
    int unsigned member;
    group = walk.best_result[ECMP_GROUP_W-1:0];
    h = kl_tb_ecmp_group::fold(walk.hash);
    read(walk, TB_ECMP_BOUNDARY, 0, group, 64'hff);
    if (walk.uncorrectable) return;
    last_member = image.ecmp_boundary[group][509:504];
    member = 0;
    for (int unsigned i = 0; i < ECMP_BOUNDARIES; i++) begin
      if (i < last_member && image.ecmp_boundary[group][8*i+:8] <= h) member++;
    end
    read(walk, TB_ECMP_MEMBER, 0, group, 64'(1) << member);
    if (walk.uncorrectable) return;
    walk.best_result = kl_tb_result_t'(image.ecmp_member[group][NEXT_HOP_W*member+:NEXT_HOP_W]);
    walk.step = WALK_NEXT_HOP;
    walk.next_edge = TB_EDGE_NEXT_HOP + (walk.recirculated ? TB_REENTRY_DELAY : 0);
  endfunction

  local function void next_hop_step(kl_tb_walk walk);
    int unsigned next_hop;
    action_e action;
    next_hop = walk.best_result[NEXT_HOP_W-1:0];
    read(walk, TB_NEXT_HOP, 0, next_hop, 64'h1);
    if (walk.uncorrectable) return;
    action = action_e'(image.next_hop[next_hop][1:0]);
    walk.response = kl_tb_lookup_response::make(action, next_hop, 1, walk.best_length, 0);
    walk.step = WALK_DONE;
  endfunction

endclass
