package kl_cluster_builder_tb_pkg;
  import kl_pkg::*;

  localparam int unsigned ADDRESSES = 1 << STRIDE_BITS;
  localparam int unsigned LANES = 4;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_ENTRIES = ENTRIES_PER_LINE / QUARTERS;
  localparam int unsigned QUARTER_BITS = RUN_LINE_W / QUARTERS;
  localparam int unsigned POSITION_BEATS = 2 * ADDRESSES / LANES;
  localparam int unsigned CHILD_BEATS = ADDRESSES / LANES;
  localparam int unsigned FENCE_RUN_LINES = 16;
  localparam int unsigned LINE_SPACE = 1 << LINE_W;
  // run lines below this number stand for the leaf-backed class
  localparam int unsigned LEAF_BACKED_LINES = 8192;
  localparam int unsigned LEAF_WORDS = 4;

  typedef bit [RUN_LINE_W-1:0] line_t;
  typedef bit [QUARTERS-1:0] quarter_mask_t;
  typedef int unsigned line_list_t[FENCE_RUN_LINES];

  // what one node does to a lookup whose key byte is k
  typedef struct {
    bit best_set;
    walk_leaf_t best;
    bit next_valid;
    node_ptr_t next;
  } outcome_t;

  typedef struct {
    int unsigned entries;
    node_format_e format;
    int unsigned run_lines;
    bit capacity;
    bit leaf;
    bit [FENCE_RUN_LINES-1:0] leaf_lines;
  } analysis_t;

  typedef struct {
    bit fence;
    bit leaf;
    int unsigned number;
    line_t data;
    quarter_mask_t wmask;
    bit last;
    bit rebuild;
  } line_out_t;

  typedef struct {
    bit fence;
    line_t data;
    quarter_mask_t rerror;
    int unsigned source;
    int unsigned target;
  } copy_source_t;

  // the builder's own memories, reached through the testbench top
  typedef enum {
    MEMORY_RESULT,
    MEMORY_CHILD,
    MEMORY_PACKED,
    MEMORY_FENCE,
    MEMORY_LEAF
  } memory_e;

  virtual class kl_cb_backdoor;
    pure virtual function void flip(memory_e memory, int unsigned line, int unsigned index);
  endclass

  // secded codeword width for k data bits: r check bits with 2^r >= k + r + 1, plus parity
  function automatic int unsigned codeword_bits(int unsigned data_bits);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return data_bits + r + 1;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned w = 0; w < RUN_LINE_W / 32; w++) line[32*w+:32] = $urandom;
    return line;
  endfunction

  function automatic result_t random_result();
    return result_t'($urandom_range(0, (1 << RESULT_W) - 1));
  endfunction

  function automatic node_ptr_t random_pointer();
    node_ptr_t pointer;
    pointer.format = node_format_e'($urandom_range(0, 3));
    pointer.line = LINE_W'($urandom_range(0, LINE_SPACE - 1));
    pointer.quarter = 2'($urandom_range(0, 3));
    if (pointer.format == FORMAT_HALF) pointer.quarter[0] = 1'b0;
    if ((pointer.format == FORMAT_LINE) || (pointer.format == FORMAT_FENCE)) pointer.quarter = '0;
    return pointer;
  endfunction

  // position p = 2^length + value
  function automatic int unsigned position_length(int unsigned position);
    int unsigned length;
    length = 0;
    while ((2 << length) <= position) length++;
    return length;
  endfunction

  function automatic string format_name(node_format_e format);
    case (format)
      FORMAT_QUARTER: return "quarter";
      FORMAT_HALF: return "half";
      FORMAT_LINE: return "line";
      default: return "fence";
    endcase
  endfunction

  // one cluster as its record holds it: prefixes by length and value, children by address
  class kl_cb_cluster;
    string name;
    bit present[STRIDE_BITS+1][ADDRESSES];
    result_t result[STRIDE_BITS+1][ADDRESSES];
    bit child_present[ADDRESSES];
    node_ptr_t child[ADDRESSES];
    bit header_valid;
    result_t header_result;

    function new(string name);
      this.name = name;
      for (int unsigned length = 0; length <= STRIDE_BITS; length++) begin
        for (int unsigned value = 0; value < ADDRESSES; value++) begin
          present[length][value] = 1'b0;
          result[length][value]  = '0;
        end
      end
      for (int unsigned address = 0; address < ADDRESSES; address++) begin
        child_present[address] = 1'b0;
        child[address] = '0;
      end
      header_valid  = 1'b0;
      header_result = '0;
    endfunction

    function void add_prefix(int unsigned length, int unsigned value, result_t leaf_result);
      present[length][value] = 1'b1;
      result[length][value]  = leaf_result;
    endfunction

    function void add_child(int unsigned address, node_ptr_t pointer);
      child_present[address] = 1'b1;
      child[address] = pointer;
    endfunction

    function void set_header(result_t header);
      header_valid  = 1'b1;
      header_result = header;
    endfunction

    function int unsigned child_count();
      int unsigned count;
      count = 0;
      for (int unsigned address = 0; address < ADDRESSES; address++)
      count += child_present[address];
      return count;
    endfunction
  endclass

  // the expansion and node sizing, from the microarchitecture document
  class kl_cb_model;
    // longest prefix of the cluster whose address range holds the key
    static function bit longest(kl_cb_cluster cluster, int unsigned key, output walk_leaf_t leaf);
      bit found;
      found = 1'b0;
      leaf  = '0;
      for (int unsigned length = 1; length <= STRIDE_BITS; length++) begin
        int unsigned span;
        span = ADDRESSES >> length;
        for (int unsigned value = 0; value < (1 << length); value++) begin
          if (cluster.present[length][value] && (key >= value * span) &&
              (key < (value + 1) * span)) begin
            found = 1'b1;
            leaf.result = cluster.result[length][value];
            leaf.rel_length = 4'(length);
          end
        end
      end
      return found;
    endfunction

    static function outcome_t outcome(kl_cb_cluster cluster, int unsigned key);
      outcome_t result;
      walk_leaf_t own;
      bit found;
      result = '{best_set: 1'b0, best: '0, next_valid: 1'b0, next: '0};
      found  = longest(cluster, key, own);
      if (cluster.header_valid) begin
        result.best_set = 1'b1;
        result.best = '{result: cluster.header_result, rel_length: 4'd0};
      end
      if (cluster.child_present[key]) begin
        result.next_valid = 1'b1;
        result.next = cluster.child[key];
        // a full-length match goes into the child's header instead
        if (found && (own.rel_length != 4'(STRIDE_BITS))) begin
          result.best_set = 1'b1;
          result.best = own;
        end
      end else if (found) begin
        result.best_set = 1'b1;
        result.best = own;
      end
      return result;
    endfunction

    // entry items in address order: 1 for a run, 2 for a child with its attached leaf
    static function void items(kl_cb_cluster cluster, ref int unsigned sizes[$]);
      bit previous_child;
      bit previous_found;
      walk_leaf_t previous_leaf;
      sizes.delete();
      previous_child = 1'b0;
      previous_found = 1'b0;
      previous_leaf  = '0;
      for (int unsigned address = 0; address < ADDRESSES; address++) begin
        walk_leaf_t own;
        bit found;
        found = longest(cluster, address, own);
        if (cluster.child_present[address]) begin
          sizes.push_back((found && (own.rel_length != 4'(STRIDE_BITS))) ? 2 : 1);
          previous_child = 1'b1;
        end else begin
          bit new_run;
          new_run = (address == 0) || previous_child || (found != previous_found) ||
              (found && (own != previous_leaf));
          // the leading run without a match is implicit
          if (new_run && (found || (address != 0))) sizes.push_back(1);
          previous_child = 1'b0;
          previous_found = found;
          previous_leaf  = own;
        end
      end
    endfunction

    // packed formats count an attached entry per child with a shorter match, and the header;
    // a fence node takes one entry per run and keeps those leaves in leaf lines
    static function analysis_t analyse(kl_cb_cluster cluster);
      analysis_t result;
      int unsigned sizes[$];
      int unsigned packed_entries;
      int unsigned with_header;
      items(cluster, sizes);
      packed_entries = 0;
      foreach (sizes[i]) packed_entries += sizes[i];
      with_header = packed_entries + cluster.header_valid;
      result.capacity = 1'b0;
      result.run_lines = 0;
      result.leaf_lines = '0;
      if (with_header <= QUARTER_ENTRIES) begin
        result.format  = FORMAT_QUARTER;
        result.entries = with_header;
      end else if (with_header <= 2 * QUARTER_ENTRIES) begin
        result.format  = FORMAT_HALF;
        result.entries = with_header;
      end else if (with_header <= ENTRIES_PER_LINE) begin
        result.format  = FORMAT_LINE;
        result.entries = with_header;
      end else begin
        result.format = FORMAT_FENCE;
        result.entries = sizes.size();
        result.run_lines = (sizes.size() + ENTRIES_PER_LINE - 1) / ENTRIES_PER_LINE;
        foreach (sizes[i]) if (sizes[i] == 2) result.leaf_lines[i/ENTRIES_PER_LINE] = 1'b1;
      end
      result.leaf = (result.leaf_lines != '0);
      return result;
    endfunction
  endclass

  // node memories as a walk stage holds them, lines not yet written read as noise
  class kl_cb_memory;
    line_t fence_line[int unsigned];
    line_t run_line[int unsigned];
    walk_leaf_line_t leaf_line[int unsigned];

    function walk_leaf_line_t read_leaf(int unsigned number);
      if (!leaf_line.exists(number)) leaf_line[number] = walk_leaf_line_t'(random_line());
      return leaf_line[number];
    endfunction

    // a leaf line is four words of four leaves
    function void write_leaf(int unsigned number, walk_leaf_line_t data, quarter_mask_t wmask);
      walk_leaf_line_t line;
      line = read_leaf(number);
      for (int unsigned q = 0; q < LEAF_WORDS; q++) begin
        if (wmask[q]) line[LEAF_WORD_LEAVES*q+:LEAF_WORD_LEAVES] = data[LEAF_WORD_LEAVES*q+:LEAF_WORD_LEAVES];
      end
      leaf_line[number] = line;
    endfunction

    function line_t read(bit fence, int unsigned number);
      if (fence) begin
        if (!fence_line.exists(number)) fence_line[number] = random_line();
        return fence_line[number];
      end
      if (!run_line.exists(number)) run_line[number] = random_line();
      return run_line[number];
    endfunction

    function void write(bit fence, int unsigned number, line_t data, quarter_mask_t wmask);
      line_t line;
      line = read(fence, number);
      for (int unsigned q = 0; q < QUARTERS; q++) begin
        if (wmask[q]) line[QUARTER_BITS*q+:QUARTER_BITS] = data[QUARTER_BITS*q+:QUARTER_BITS];
      end
      if (fence) fence_line[number] = line;
      else run_line[number] = line;
    endfunction
  endclass

  // the stage's select rule, applied to a node image
  class kl_cb_searcher;
    static function walk_entry_t entry_of(line_t line, int unsigned index);
      return walk_entry_t'(line[WALK_ENTRY_W*index+:WALK_ENTRY_W]);
    endfunction

    static function int unsigned node_entries(node_format_e format);
      case (format)
        FORMAT_QUARTER: return QUARTER_ENTRIES;
        FORMAT_HALF: return 2 * QUARTER_ENTRIES;
        default: return ENTRIES_PER_LINE;
      endcase
    endfunction

    static function bit selectable(walk_entry_t entry, bit fence);
      return (entry.kind == ENTRY_NO_MATCH) || (entry.kind == ENTRY_LEAF) ||
          (entry.kind == ENTRY_CHILD) || (fence && (entry.kind == ENTRY_CHILD_LEAF));
    endfunction

    // entries of a quarter, half or line node, entry 0 first
    static function void small_node(kl_cb_memory memory, node_ptr_t node,
                                    ref walk_entry_t entries[$]);
      line_t line;
      int unsigned first;
      entries.delete();
      line  = memory.read(1'b0, node.line);
      first = (node.format == FORMAT_LINE) ? 0 : QUARTER_ENTRIES * node.quarter;
      for (int unsigned i = 0; i < node_entries(node.format); i++) begin
        entries.push_back(entry_of(line, first + i));
      end
    endfunction

    static function outcome_t search(kl_cb_memory memory, node_ptr_t node, int unsigned key);
      outcome_t result;
      walk_entry_t entries[$];
      walk_leaf_line_t leaves;
      int selected;
      result = '{best_set: 1'b0, best: '0, next_valid: 1'b0, next: '0};
      leaves = '0;
      if (node.format == FORMAT_FENCE) begin
        walk_fence_line_t fence;
        line_t line;
        fence = walk_fence_line_t'(memory.read(1'b1, node.line));
        if (fence.header.valid) begin
          result.best_set = 1'b1;
          result.best = fence.header.leaf;
        end
        selected = -1;
        for (int j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (fence.entry[j].valid && (fence.entry[j].boundary <= key)) selected = j;
        end
        if (selected < 0) return result;
        line = memory.read(1'b0, fence.entry[selected].line);
        leaves = memory.read_leaf(fence.entry[selected].line);
        for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) entries.push_back(entry_of(line, i));
      end else begin
        small_node(memory, node, entries);
        if (entries[0].kind == ENTRY_HEADER) begin
          result.best_set = 1'b1;
          result.best = walk_leaf_t'(entries[0].payload);
        end
      end
      selected = -1;
      foreach (entries[i]) begin
        if (selectable(entries[i], node.format == FORMAT_FENCE) && (entries[i].boundary <= key)) begin
          selected = i;
        end
      end
      if (selected < 0) return result;
      if (entries[selected].kind == ENTRY_LEAF) begin
        result.best_set = 1'b1;
        result.best = walk_leaf_t'(entries[selected].payload);
      end else if (entries[selected].kind == ENTRY_CHILD) begin
        if ((selected > 0) && (entries[selected-1].kind == ENTRY_ATTACHED) &&
            (entries[selected-1].boundary == entries[selected].boundary)) begin
          result.best_set = 1'b1;
          result.best = walk_leaf_t'(entries[selected-1].payload);
        end
        result.next_valid = 1'b1;
        result.next = node_ptr_t'(entries[selected].payload);
      end else if (entries[selected].kind == ENTRY_CHILD_LEAF) begin
        result.best_set = 1'b1;
        result.best = leaves[selected];
        result.next_valid = 1'b1;
        result.next = node_ptr_t'(entries[selected].payload);
      end
      return result;
    endfunction

    // layout rules of the document that a search alone does not show
    static function void structure(kl_cb_memory memory, node_ptr_t node, kl_cb_cluster cluster,
                                   analysis_t summary, ref string errors[$]);
      walk_entry_t lines  [$][$];
      int unsigned stored;
      bit fence_node;
      fence_node = (node.format == FORMAT_FENCE);
      if (fence_node) begin
        walk_fence_line_t fence;
        int unsigned valid_count;
        fence = walk_fence_line_t'(memory.read(1'b1, node.line));
        valid_count = 0;
        if (fence.header.valid != cluster.header_valid)
          errors.push_back("fence header valid differs");
        if (fence.header.valid && (fence.header.leaf != '{cluster.header_result, 4'd0})) begin
          errors.push_back("fence header leaf differs");
        end
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (!fence.entry[j].valid) continue;
          if (j != valid_count) errors.push_back($sformatf("fence entry %0d valid after a gap", j));
          valid_count++;
        end
        if (valid_count != summary.run_lines) begin
          errors.push_back(
              $sformatf("fence has %0d run lines, summary said %0d", valid_count, summary.run_lines
              ));
        end
        for (int unsigned j = 0; j < valid_count; j++) begin
          walk_entry_t entries[$];
          line_t line;
          bit holds_leaf;
          line = memory.read(1'b0, fence.entry[j].line);
          holds_leaf = 1'b0;
          for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
            entries.push_back(entry_of(line, i));
            // one entry per run, packed from entry 0 of run line 0
            if ((entries[i].kind != ENTRY_EMPTY) != (ENTRIES_PER_LINE * j + i < summary.entries)) begin
              errors.push_back($sformatf("fence run line %0d entry %0d is not packed", j, i));
            end
            holds_leaf |= (entries[i].kind == ENTRY_CHILD_LEAF);
          end
          if (holds_leaf != summary.leaf_lines[j]) begin
            errors.push_back($sformatf("run line %0d holds a child with leaf: %0d, leaf mask %0d", j,
                                       holds_leaf, summary.leaf_lines[j]));
          end
          if (holds_leaf && (fence.entry[j].line >= LEAF_BACKED_LINES)) begin
            errors.push_back($sformatf("run line %0d with a child with leaf is not leaf-backed", j));
          end
          // leaves of other entries are written as zero
          if (holds_leaf) begin
            walk_leaf_line_t leaves;
            leaves = memory.read_leaf(fence.entry[j].line);
            for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
              if ((entries[i].kind != ENTRY_CHILD_LEAF) && (leaves[i] != '0)) begin
                errors.push_back($sformatf("leaf line %0d: leaf %0d of a %s entry is not zero", j,
                                           i, entries[i].kind.name()));
              end
            end
          end
          if (entries[0].kind == ENTRY_EMPTY) errors.push_back($sformatf("run line %0d empty", j));
          if (fence.entry[j].boundary != entries[0].boundary) begin
            errors.push_back($sformatf(
                             "fence boundary %0d is %0d, first entry %0d",
                             j,
                             fence.entry[j].boundary,
                             entries[0].boundary
                             ));
          end
          if ((j > 0) && (fence.entry[j].boundary <= fence.entry[j-1].boundary)) begin
            errors.push_back($sformatf("fence boundary %0d not ascending", j));
          end
          lines.push_back(entries);
        end
      end else begin
        walk_entry_t entries[$];
        small_node(memory, node, entries);
        if ((entries[0].kind == ENTRY_HEADER) != cluster.header_valid) begin
          errors.push_back("header entry presence differs");
        end
        if (cluster.header_valid && (walk_leaf_t'(entries[0].payload) !=
            '{cluster.header_result, 4'd0}
            )) begin
          errors.push_back("header leaf differs");
        end
        for (int unsigned i = 1; i < entries.size(); i++) begin
          if (entries[i].kind == ENTRY_HEADER)
            errors.push_back($sformatf("header in entry %0d", i));
        end
        lines.push_back(entries);
      end
      stored = 0;
      foreach (lines[j]) begin
        foreach (lines[j][i]) begin
          walk_entry_t entry;
          bit allowed;
          entry = lines[j][i];
          if (entry.kind != ENTRY_EMPTY) stored++;
          // attached entries only in packed nodes, children with leaf only in fence nodes
          case (entry.kind)
            ENTRY_EMPTY, ENTRY_NO_MATCH, ENTRY_LEAF, ENTRY_CHILD: allowed = 1'b1;
            ENTRY_ATTACHED, ENTRY_HEADER: allowed = !fence_node;
            ENTRY_CHILD_LEAF: allowed = fence_node;
            default: allowed = 1'b0;
          endcase
          if (!allowed) errors.push_back($sformatf("bad kind in %0d.%0d", j, i));
          // an attached leaf sits right below its child, in the same run line
          if (entry.kind == ENTRY_ATTACHED) begin
            if ((i + 1 >= lines[j].size()) || (lines[j][i+1].kind != ENTRY_CHILD) ||
                (lines[j][i+1].boundary != entry.boundary)) begin
              errors.push_back($sformatf("attached entry %0d.%0d without its child", j, i));
            end
          end
        end
      end
      if (stored != summary.entries) begin
        errors.push_back($sformatf(
                         "node stores %0d entries, summary said %0d", stored, summary.entries));
      end
    endfunction
  endclass

  // drives the builder's ports at falling edges; ready signals are registered in the builder
  class kl_cb_driver;
    virtual kl_cluster_builder_if vif;
    line_out_t lines[$];
    line_out_t copied[$];
    int unsigned ready_percent;
    int unsigned idle_percent;
    int unsigned stalls;
    int unsigned corrected_events;
    int unsigned uncorrectable_events;
    int unsigned result_cycles_min;
    int unsigned result_cycles_max;

    function new(virtual kl_cluster_builder_if vif);
      this.vif = vif;
      corrected_events = 0;
      uncorrectable_events = 0;
      result_cycles_min = '1;
      result_cycles_max = 0;
      ready_percent = 70;
      idle_percent = 10;
      stalls = 0;
    endfunction

    // waits on a ready that never comes end the test instead of hanging it
    task automatic next_cycle(ref int unsigned waited);
      @(negedge vif.clk);
      waited++;
      if (waited == 5000) stalls++;
    endtask

    function bit chance(int unsigned percent);
      return $urandom_range(0, 99) < percent;
    endfunction

    task automatic quiet_inputs();
      quiet_load();
      vif.start_valid = 1'b0;
      vif.start_header_valid = 1'b0;
      vif.start_header_result = '0;
      vif.emit_valid = 1'b0;
      vif.emit_discard = 1'b0;
      vif.emit_line = '0;
      vif.emit_quarter = '0;
      vif.emit_run_line = '0;
      vif.copy_valid = 1'b0;
      vif.copy_last = 1'b0;
      vif.copy_fence = 1'b0;
      vif.copy_format = FORMAT_QUARTER;
      vif.copy_source_quarter = '0;
      vif.copy_target_quarter = '0;
      vif.copy_address = '0;
      vif.copy_remove = 1'b0;
      vif.copy_child = '0;
      vif.copy_line = '0;
      vif.copy_run_line = '0;
      vif.copy_data = '0;
      vif.copy_rerror = '0;
    endtask

    task automatic quiet_load();
      vif.clear = 1'b0;
      vif.position_valid = 1'b0;
      vif.position_beat = '0;
      vif.position_mask = '0;
      vif.position_present = '0;
      vif.position_result = '0;
      vif.child_valid = 1'b0;
      vif.child_beat = '0;
      vif.child_mask = '0;
      vif.child_present = '0;
      vif.child_node = '0;
    endtask

    // the line streams, with random backpressure; nothing transfers in reset
    task automatic sink();
      bit pending;
      bit copied_pending;
      line_out_t line;
      line_out_t copied_line;
      pending = 1'b0;
      copied_pending = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (pending && vif.rst_n) lines.push_back(line);
        if (copied_pending && vif.rst_n) copied.push_back(copied_line);
        corrected_events += vif.rst_n && vif.ecc_corrected;
        uncorrectable_events += vif.rst_n && vif.ecc_uncorrectable;
        vif.line_ready = chance(ready_percent);
        vif.copied_ready = chance(ready_percent);
        pending = vif.rst_n && vif.line_valid && vif.line_ready;
        copied_pending = vif.rst_n && vif.copied_valid && vif.copied_ready;
        line.fence = vif.line_fence;
        line.leaf = vif.line_leaf;
        line.number = vif.line_number;
        line.data = vif.line_data;
        line.wmask = vif.line_wmask;
        line.last = vif.line_last;
        line.rebuild = vif.line_rebuild;
        copied_line.fence = vif.copied_fence;
        copied_line.leaf = 1'b0;
        copied_line.number = vif.copied_number;
        copied_line.data = vif.copied_data;
        copied_line.wmask = vif.copied_wmask;
        copied_line.last = vif.copied_last;
        copied_line.rebuild = vif.copied_rebuild;
      end
    endtask

    // emitted lines, or with from_copy the lines of the copy path
    task automatic collect(int unsigned count, output line_out_t got[$], output bit timeout,
                           input bit from_copy = 1'b0);
      int unsigned cycles;
      got.delete();
      cycles = 0;
      while (((from_copy ? copied.size() : lines.size()) < count) && (cycles < 2000)) begin
        @(negedge vif.clk);
        cycles++;
      end
      timeout = ((from_copy ? copied.size() : lines.size()) < count);
      if (from_copy) begin
        while ((got.size() < count) && (copied.size() != 0)) got.push_back(copied.pop_front());
      end else begin
        while ((got.size() < count) && (lines.size() != 0)) got.push_back(lines.pop_front());
      end
    endtask

    // present the prefixes and children of a cluster, in random order and pieces, after a clear
    task automatic load(kl_cb_cluster cluster, bit at_once = 1'b0);
      int unsigned position_beats[$];
      int unsigned child_beats[$];
      bit [LANES-1:0] position_masks[$];
      bit [LANES-1:0] child_masks[$];
      bit position_noise[$];
      bit child_noise[$];
      bit noisy_position[POSITION_BEATS];
      bit noisy_child[CHILD_BEATS];
      bit first;
      int unsigned waited;

      // noise first, overwritten later by the real beat
      for (int unsigned beat = 0; beat < POSITION_BEATS; beat++) begin
        noisy_position[beat] = chance(5);
        if (noisy_position[beat]) begin
          position_beats.push_back(beat);
          position_masks.push_back(LANES'($urandom_range(1, 15)));
          position_noise.push_back(1'b1);
        end
      end
      for (int unsigned beat = 0; beat < CHILD_BEATS; beat++) begin
        noisy_child[beat] = chance(5);
        if (noisy_child[beat]) begin
          child_beats.push_back(beat);
          child_masks.push_back(LANES'($urandom_range(1, 15)));
          child_noise.push_back(1'b1);
        end
      end
      for (int unsigned beat = 0; beat < POSITION_BEATS; beat++) begin
        bit used;
        used = noisy_position[beat];
        for (int unsigned k = 0; k < LANES; k++) begin
          int unsigned position;
          int unsigned length;
          position = LANES * beat + k;
          length   = position_length(position);
          if ((position >= 2) && cluster.present[length][position-(1<<length)]) used = 1'b1;
        end
        if (!used && !chance(3)) continue;
        if (chance(20)) begin
          bit [LANES-1:0] part;
          part = LANES'($urandom_range(1, 14));
          position_beats.push_back(beat);
          position_masks.push_back(part);
          position_noise.push_back(1'b0);
          position_beats.push_back(beat);
          position_masks.push_back(~part);
          position_noise.push_back(1'b0);
        end else begin
          position_beats.push_back(beat);
          position_masks.push_back('1);
          position_noise.push_back(1'b0);
        end
      end
      for (int unsigned beat = 0; beat < CHILD_BEATS; beat++) begin
        bit used;
        used = noisy_child[beat];
        for (int unsigned k = 0; k < LANES; k++) used |= cluster.child_present[LANES*beat+k];
        if (!used && !chance(3)) continue;
        child_beats.push_back(beat);
        child_masks.push_back('1);
        child_noise.push_back(1'b0);
      end

      first = 1'b1;
      if (!at_once) @(negedge vif.clk);
      while ((position_beats.size() != 0) || (child_beats.size() != 0) || first) begin
        quiet_load();
        vif.clear = first;
        if (!first && chance(idle_percent)) begin
          @(negedge vif.clk);
          continue;
        end
        if ((position_beats.size() != 0) && !chance(idle_percent)) begin
          int unsigned beat;
          bit noise;
          beat = position_beats.pop_front();
          noise = position_noise.pop_front();
          vif.position_valid = 1'b1;
          vif.position_beat = 7'(beat);
          vif.position_mask = position_masks.pop_front();
          for (int unsigned k = 0; k < LANES; k++) begin
            int unsigned position;
            int unsigned length;
            int unsigned value;
            position = LANES * beat + k;
            length = position_length(position);
            value = position - (1 << length);
            if (noise || (position < 2)) begin
              vif.position_present[k] = 1'($urandom_range(0, 1));
              vif.position_result[k]  = random_result();
            end else begin
              vif.position_present[k] = cluster.present[length][value];
              vif.position_result[k] = cluster.present[length][value] ?
                  cluster.result[length][value] : random_result();
            end
          end
        end
        if ((child_beats.size() != 0) && !chance(idle_percent)) begin
          int unsigned beat;
          bit noise;
          beat = child_beats.pop_front();
          noise = child_noise.pop_front();
          vif.child_valid = 1'b1;
          vif.child_beat = 6'(beat);
          vif.child_mask = child_masks.pop_front();
          for (int unsigned k = 0; k < LANES; k++) begin
            if (noise) begin
              vif.child_present[k] = 1'($urandom_range(0, 1));
              vif.child_node[k] = random_pointer();
            end else begin
              vif.child_present[k] = cluster.child_present[LANES*beat+k];
              vif.child_node[k] = cluster.child_present[LANES*beat+k] ?
                  cluster.child[LANES*beat+k] : random_pointer();
            end
          end
        end
        first  = 1'b0;
        waited = 0;
        while (!vif.load_ready && (waited < 5000)) next_cycle(waited);
        @(negedge vif.clk);
      end
      quiet_load();
    endtask

    task automatic start(kl_cb_cluster cluster, bit at_once = 1'b0);
      int unsigned waited;
      waited = 0;
      if (!at_once) @(negedge vif.clk);
      vif.start_valid = 1'b1;
      vif.start_header_valid = cluster.header_valid;
      vif.start_header_result = cluster.header_valid ? cluster.header_result : random_result();
      while (!vif.start_ready && (waited < 5000)) next_cycle(waited);
      @(negedge vif.clk);
      vif.start_valid = 1'b0;
    endtask

    task automatic wait_result(output analysis_t summary, output bit error, output bit timeout);
      int unsigned cycles;
      cycles = 0;
      while (!vif.result_valid && (cycles < 1000)) begin
        @(negedge vif.clk);
        cycles++;
      end
      timeout = !vif.result_valid;
      if (cycles < result_cycles_min) result_cycles_min = cycles;
      if (cycles > result_cycles_max) result_cycles_max = cycles;
      summary.entries = vif.result_entries;
      summary.format = vif.result_format;
      summary.run_lines = vif.result_run_lines;
      summary.capacity = vif.result_capacity;
      summary.leaf = vif.result_leaf;
      summary.leaf_lines = vif.result_leaf_lines;
      error = vif.result_error;
    endtask

    task automatic emit(bit discard, int unsigned line, int unsigned quarter,
                        line_list_t run_lines);
      int unsigned waited;
      waited = 0;
      @(negedge vif.clk);
      vif.emit_valid = 1'b1;
      vif.emit_discard = discard;
      vif.emit_line = LINE_W'(line);
      vif.emit_quarter = 2'(quarter);
      for (int unsigned j = 0; j < FENCE_RUN_LINES; j++)
        vif.emit_run_line[j] = LINE_W'(run_lines[j]);
      while (!vif.emit_ready && (waited < 5000)) next_cycle(waited);
      @(negedge vif.clk);
      vif.emit_valid = 1'b0;
      vif.emit_line = LINE_W'($urandom);
      vif.emit_run_line = '0;
    endtask

    task automatic copy(copy_source_t sources[$], node_format_e format, int unsigned source_quarter,
                        int unsigned target_quarter, int unsigned address, bit remove,
                        node_ptr_t child, line_list_t run_lines, bit finish = 1'b1);
      int unsigned waited;
      @(negedge vif.clk);
      foreach (sources[i]) begin
        if (chance(idle_percent)) begin
          vif.copy_valid = 1'b0;
          @(negedge vif.clk);
        end
        vif.copy_valid = 1'b1;
        vif.copy_last = finish && (i == sources.size() - 1);
        vif.copy_fence = sources[i].fence;
        vif.copy_format = format;
        vif.copy_source_quarter = 2'(source_quarter);
        vif.copy_target_quarter = 2'(target_quarter);
        vif.copy_address = STRIDE_BITS'(address);
        vif.copy_remove = remove;
        vif.copy_child = child;
        vif.copy_line = LINE_W'(sources[i].target);
        for (int unsigned j = 0; j < FENCE_RUN_LINES; j++)
        vif.copy_run_line[j] = LINE_W'(run_lines[j]);
        vif.copy_data = sources[i].data;
        vif.copy_rerror = sources[i].rerror;
        waited = 0;
        while (!vif.copy_ready && (waited < 5000)) next_cycle(waited);
        @(negedge vif.clk);
      end
      vif.copy_valid = 1'b0;
      vif.copy_data  = '0;
    endtask

    task automatic reset(int unsigned cycles, ref string errors[$]);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      quiet_inputs();
      @(negedge vif.clk);
      for (int unsigned i = 0; i < cycles; i++) begin
        @(negedge vif.clk);
        if (vif.load_ready || vif.start_ready || vif.emit_ready || vif.copy_ready ||
            vif.line_valid || vif.copied_valid || vif.result_valid) begin
          errors.push_back("a port is open in reset");
        end
      end
      lines.delete();
      copied.delete();
      vif.rst_n = 1'b1;
    endtask
  endclass

  class kl_cb_test;
    kl_cb_driver driver;
    kl_cb_memory memory;
    kl_cb_backdoor backdoor;
    int unsigned passed;
    int unsigned failed;
    int unsigned reported;
    string errors[$];
    int unsigned next_line;
    int unsigned format_count[4];
    int unsigned capacity_count;
    int unsigned copy_count;
    int unsigned next_leaf_line;
    int unsigned leaf_node_count;
    int unsigned leaf_line_count;

    function new(virtual kl_cluster_builder_if vif, kl_cb_backdoor backdoor);
      driver = new(vif);
      memory = new();
      this.backdoor = backdoor;
      passed = 0;
      failed = 0;
      reported = 0;
      next_line = $urandom_range(0, 1000);
      capacity_count = 0;
      copy_count = 0;
      next_leaf_line = $urandom_range(0, LEAF_BACKED_LINES - 1);
      leaf_node_count = 0;
      leaf_line_count = 0;
      foreach (format_count[i]) format_count[i] = 0;
    endfunction

    function void check(bit condition, string message);
      if (!condition) errors.push_back(message);
    endfunction

    function void close(string name);
      if (errors.size() == 0) begin
        passed++;
      end else begin
        failed++;
        if (reported < 30) begin
          $display("FAIL %s", name);
          foreach (errors[i]) if (i < 8) $display("  %s", errors[i]);
          reported++;
        end
      end
      errors.delete();
    endfunction

    // fresh line numbers, reused only after thousands of nodes
    function int unsigned new_line();
      next_line += $urandom_range(1, 7);
      return LEAF_BACKED_LINES + (next_line % (LINE_SPACE - LEAF_BACKED_LINES));
    endfunction

    function int unsigned new_leaf_line();
      next_leaf_line += $urandom_range(1, 3);
      return next_leaf_line % LEAF_BACKED_LINES;
    endfunction

    function void check_outcomes(kl_cb_cluster cluster, node_ptr_t node, int changed_address,
                                 node_ptr_t changed_child);
      int unsigned mismatches;
      mismatches = 0;
      for (int unsigned key = 0; key < ADDRESSES; key++) begin
        outcome_t want;
        outcome_t got;
        bit same;
        want = kl_cb_model::outcome(cluster, key);
        if (key == changed_address) want.next = changed_child;
        got = kl_cb_searcher::search(memory, node, key);
        same = (got.best_set == want.best_set) && (got.next_valid == want.next_valid) &&
            (!want.best_set || (got.best == want.best)) &&
            (!want.next_valid || (got.next == want.next));
        if (!same) begin
          if (mismatches < 4) begin
            errors.push_back($sformatf(
                             "key %0d: got best %0d/%h next %0d/%h, want best %0d/%h next %0d/%h",
                             key,
                             got.best_set,
                             got.best,
                             got.next_valid,
                             got.next,
                             want.best_set,
                             want.best,
                             want.next_valid,
                             want.next
                             ));
          end
          mismatches++;
        end
      end
      if (mismatches > 4) errors.push_back($sformatf("%0d keys differ", mismatches));
    endfunction

    function void check_lines(line_out_t got[$], line_out_t want[$], bit timeout,
                              bit check_rebuild);
      check(!timeout, $sformatf("%0d lines arrived, %0d expected", got.size(), want.size()));
      foreach (want[i]) begin
        if (i >= got.size()) break;
        check(got[i].fence == want[i].fence, $sformatf("line %0d: fence flag", i));
        check(got[i].leaf == want[i].leaf, $sformatf(
              "line %0d: leaf flag %0d, want %0d", i, got[i].leaf, want[i].leaf));
        check(!(got[i].leaf && got[i].fence), $sformatf("line %0d: fence and leaf flags", i));
        if (got[i].leaf) begin
          check(got[i].data[RUN_LINE_W-1:LEAF_LINE_W] == '0, $sformatf(
                "line %0d: leaf line data above bit %0d", i, LEAF_LINE_W));
        end
        check(got[i].number == want[i].number, $sformatf(
              "line %0d: number %0d, want %0d", i, got[i].number, want[i].number));
        check(got[i].wmask == want[i].wmask, $sformatf(
              "line %0d: wmask %b, want %b", i, got[i].wmask, want[i].wmask));
        check(got[i].last == want[i].last, $sformatf("line %0d: last flag", i));
        if (check_rebuild || want[i].last) begin
          check(got[i].rebuild == want[i].rebuild, $sformatf(
                "line %0d: rebuild %0d, want %0d", i, got[i].rebuild, want[i].rebuild));
        end
      end
    endfunction

    function void apply(line_out_t got[$]);
      foreach (got[i]) begin
        if (got[i].leaf) begin
          memory.write_leaf(got[i].number, walk_leaf_line_t'(got[i].data[LEAF_LINE_W-1:0]),
                            got[i].wmask);
        end else begin
          memory.write(got[i].fence, got[i].number, got[i].data, got[i].wmask);
        end
      end
    endfunction

    // load, expand and check the result; the cluster may already be loaded
    task automatic analyse(kl_cb_cluster cluster, bit loaded, output analysis_t want,
                           output analysis_t got, output bit usable, input bit at_once = 1'b0);
      bit error;
      bit timeout;
      want = kl_cb_model::analyse(cluster);
      if (!loaded) driver.load(cluster, at_once);
      driver.start(cluster, at_once && loaded);
      driver.wait_result(got, error, timeout);
      check(!timeout, "no summary result");
      check(!error, "memory error reported");
      check(got.format == want.format, $sformatf(
            "format %s, want %s", format_name(got.format), format_name(want.format)));
      check(got.entries == want.entries, $sformatf(
            "entries %0d, want %0d", got.entries, want.entries));
      check(got.capacity == want.capacity, $sformatf(
            "capacity %0d, want %0d", got.capacity, want.capacity));
      check(got.run_lines == want.run_lines, $sformatf(
            "run lines %0d, want %0d", got.run_lines, want.run_lines));
      check(got.leaf == want.leaf, $sformatf("leaf %0d, want %0d", got.leaf, want.leaf));
      check(got.leaf_lines == want.leaf_lines, $sformatf(
            "leaf lines %b, want %b", got.leaf_lines, want.leaf_lines));
      usable = !timeout && !error && !got.capacity && !want.capacity;
      format_count[want.format]++;
      capacity_count += got.capacity;
      leaf_node_count += want.leaf;
      leaf_line_count += $countones(want.leaf_lines);
    endtask

    // emit to fresh lines, then search the image for every key; the expected lines come from the
    // model, and run lines with a child with leaf are taken from the leaf-backed range
    task automatic place(kl_cb_cluster cluster, bit usable,
                         output node_ptr_t node);
      analysis_t model;
      line_list_t run_lines;
      line_out_t want[$];
      line_out_t got[$];
      bit timeout;
      node = '0;
      if (!usable) begin
        driver.emit(1'b1, 0, 0, run_lines);
        return;
      end
      model = kl_cb_model::analyse(cluster);
      node.format = model.format;
      node.line   = LINE_W'(new_line());
      case (model.format)
        FORMAT_QUARTER: node.quarter = 2'($urandom_range(0, 3));
        FORMAT_HALF: node.quarter = 2'(2 * $urandom_range(0, 1));
        default: node.quarter = '0;
      endcase
      for (int unsigned j = 0; j < FENCE_RUN_LINES; j++) begin
        if (j >= model.run_lines) run_lines[j] = $urandom_range(0, LINE_SPACE - 1);
        else if (model.leaf_lines[j]) run_lines[j] = new_leaf_line();
        else run_lines[j] = new_line();
      end
      if (model.format == FORMAT_FENCE) begin
        for (int unsigned j = 0; j < model.run_lines; j++) begin
          want.push_back('{fence: 1'b0, leaf: 1'b0, number: run_lines[j], data: '0, wmask: '1,
                         last: 1'b0, rebuild: 1'b0});
          if (model.leaf_lines[j]) begin
            want.push_back('{fence: 1'b0, leaf: 1'b1, number: run_lines[j], data: '0, wmask: '1,
                           last: 1'b0, rebuild: 1'b0});
          end
        end
        want.push_back('{fence: 1'b1, leaf: 1'b0, number: node.line, data: '0, wmask: '1,
                       last: 1'b1, rebuild: 1'b0});
      end else begin
        quarter_mask_t mask;
        mask = (model.format == FORMAT_QUARTER) ? 4'b0001 :
            (model.format == FORMAT_HALF) ? 4'b0011 : 4'b1111;
        mask = quarter_mask_t'((mask << node.quarter) | (mask >> (QUARTERS - node.quarter)));
        want.push_back('{fence: 1'b0, leaf: 1'b0, number: node.line, data: '0, wmask: mask,
                       last: 1'b1, rebuild: 1'b0});
      end
      driver.emit(1'b0, node.line, node.quarter, run_lines);
      driver.collect(want.size(), got, timeout);
      check_lines(got, want, timeout, 1'b1);
      apply(got);
      kl_cb_searcher::structure(memory, node, cluster, model, errors);
      check_outcomes(cluster, node, -1, '0);
    endtask

    task automatic build(kl_cb_cluster cluster, output node_ptr_t node, output analysis_t summary);
      analysis_t want;
      bit usable;
      analyse(cluster, 1'b0, want, summary, usable);
      place(cluster, usable, node);
    endtask

    // the source lines of a placed node, in the order the copy takes them
    function void node_sources(node_ptr_t node, ref copy_source_t sources[$],
                               output int unsigned run_count);
      sources.delete();
      run_count = 0;
      if (node.format == FORMAT_FENCE) begin
        walk_fence_line_t fence;
        fence = walk_fence_line_t'(memory.read(1'b1, node.line));
        sources.push_back('{fence: 1'b1, data: line_t'(fence), rerror: '0, source: node.line,
                          target: 0});
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
          if (!fence.entry[j].valid) continue;
          sources.push_back('{fence: 1'b0, data: memory.read(1'b0, fence.entry[j].line),
                            rerror: '0, source: fence.entry[j].line, target: 0});
          run_count++;
        end
      end else begin
        sources.push_back('{fence: 1'b0, data: memory.read(1'b0, node.line), rerror: '0,
                          source: node.line, target: 0});
      end
    endfunction

    typedef enum {
      COPY_REPLACE,
      COPY_ERROR_USED,
      COPY_ERROR_UNUSED,
      COPY_REMOVE,
      COPY_MISSING
    } copy_case_e;

    task automatic copy_node(kl_cb_cluster cluster, node_ptr_t node, copy_case_e kind,
                             output bit done);
      copy_source_t sources[$];
      line_list_t run_lines;
      line_out_t want[$];
      line_out_t got[$];
      int unsigned run_count;
      int unsigned address;
      int unsigned candidates[$];
      node_ptr_t child;
      node_ptr_t copy;
      quarter_mask_t used;
      bit expect_rebuild;
      bit timeout;
      done = 1'b0;
      for (int unsigned a = 0; a < ADDRESSES; a++) begin
        if (cluster.child_present[a] != (kind == COPY_MISSING)) candidates.push_back(a);
      end
      if (candidates.size() == 0) return;
      if ((kind == COPY_ERROR_UNUSED) && (node.format != FORMAT_QUARTER) &&
          (node.format != FORMAT_HALF)) begin
        return;
      end
      address = candidates[$urandom_range(0, candidates.size()-1)];
      child   = random_pointer();
      node_sources(node, sources, run_count);

      copy.format = node.format;
      copy.line   = LINE_W'(new_line());
      case (node.format)
        FORMAT_QUARTER: copy.quarter = 2'($urandom_range(0, 3));
        FORMAT_HALF: copy.quarter = 2'(2 * $urandom_range(0, 1));
        default: copy.quarter = '0;
      endcase
      // a leaf-backed run line is copied into a leaf-backed line
      for (int unsigned j = 0; j < FENCE_RUN_LINES; j++) begin
        if (j >= run_count) run_lines[j] = $urandom_range(0, LINE_SPACE - 1);
        else if (sources[j+1].source < LEAF_BACKED_LINES) run_lines[j] = new_leaf_line();
        else run_lines[j] = new_line();
      end
      used = (node.format == FORMAT_QUARTER) ? 4'b0001 :
          (node.format == FORMAT_HALF) ? 4'b0011 : 4'b1111;
      foreach (sources[i]) begin
        if (sources[i].fence) sources[i].target = copy.line;
        else if (node.format == FORMAT_FENCE) sources[i].target = run_lines[i-1];
        else sources[i].target = copy.line;
      end

      expect_rebuild = (kind != COPY_REPLACE) && (kind != COPY_ERROR_UNUSED);
      if (kind == COPY_ERROR_USED) begin
        int unsigned victim;
        victim = $urandom_range(0, sources.size() - 1);
        if (sources[victim].fence || (node.format == FORMAT_LINE) ||
            (node.format == FORMAT_FENCE)) begin
          sources[victim].rerror[$urandom_range(0, 3)] = 1'b1;
        end else begin
          sources[victim].rerror[node.quarter+$urandom_range(0, (node.format==FORMAT_HALF))] = 1'b1;
        end
      end else if (kind == COPY_ERROR_UNUSED) begin
        quarter_mask_t source_used;
        source_used = quarter_mask_t'((used << node.quarter) | (used >> (QUARTERS - node.quarter)));
        sources[0].rerror = ~source_used & quarter_mask_t'($urandom_range(1, 15));
        if (sources[0].rerror == '0) sources[0].rerror = ~source_used;
      end

      foreach (sources[i]) begin
        quarter_mask_t mask;
        mask = 4'b1111;
        if (!sources[i].fence && (node.format != FORMAT_FENCE)) begin
          mask = quarter_mask_t'((used << copy.quarter) | (used >> (QUARTERS - copy.quarter)));
        end
        want.push_back('{fence: sources[i].fence, leaf: 1'b0, number: sources[i].target, data: '0,
                       wmask: mask, last: (i == sources.size() - 1), rebuild: expect_rebuild});
      end

      fork
        driver.copy(sources, node.format, node.quarter, copy.quarter, address, kind == COPY_REMOVE,
                    child, run_lines);
        driver.collect(want.size(), got, timeout, 1'b1);
      join
      check_lines(got, want, timeout, 1'b0);
      if (!expect_rebuild) begin
        apply(got);
        // the leaf lines are copied by the engine, here by the testbench
        foreach (sources[i]) begin
          if (!sources[i].fence && (sources[i].source < LEAF_BACKED_LINES)) begin
            memory.write_leaf(sources[i].target, memory.read_leaf(sources[i].source), '1);
          end
        end
        check_outcomes(cluster, copy, address, child);
      end
      copy_count++;
      done = 1'b1;
    endtask

    // clusters

    function kl_cb_cluster random_cluster(string name);
      kl_cb_cluster cluster;
      int unsigned density[STRIDE_BITS+1];
      int unsigned pool[$];
      int unsigned pool_size;
      int unsigned child_density;
      int unsigned profile;
      cluster = new(name);
      profile = $urandom_range(0, 6);
      for (int unsigned length = 1; length <= STRIDE_BITS; length++) begin
        case (profile)
          0: density[length] = $urandom_range(0, 3);
          1: density[length] = $urandom_range(0, 30);
          2:
          density[length] = (length == STRIDE_BITS) ? $urandom_range(300, 1000) :
              $urandom_range(0, 100);
          3: density[length] = $urandom_range(0, 1000);
          4: density[length] = (length <= 3) ? $urandom_range(0, 1000) : $urandom_range(0, 20);
          5: density[length] = 1000;
          default:
          density[length] = (length == STRIDE_BITS) ? $urandom_range(0, 100) :
              $urandom_range(0, 1000);
        endcase
      end
      case ($urandom_range(
          0, 4
      ))
        0: pool_size = 1;
        1: pool_size = 2;
        2: pool_size = 4;
        3: pool_size = 16;
        default: pool_size = 0;
      endcase
      for (int unsigned i = 0; i < pool_size; i++) pool.push_back(random_result());
      case ($urandom_range(
          0, 6
      ))
        0, 1: child_density = 0;
        2: child_density = 5;
        3: child_density = 30;
        4: child_density = 150;
        5: child_density = 500;
        default: child_density = 1000;
      endcase
      // dense children under covering prefixes, the case that needs leaf lines
      if (profile == 6) child_density = $urandom_range(500, 1000);
      for (int unsigned length = 1; length <= STRIDE_BITS; length++) begin
        for (int unsigned value = 0; value < (1 << length); value++) begin
          if ($urandom_range(0, 999) < density[length]) begin
            cluster.add_prefix(length, value,
                               (pool_size == 0) ? random_result() : result_t'(pool[$urandom_range(
                               0, pool_size-1)]));
          end
        end
      end
      for (int unsigned address = 0; address < ADDRESSES; address++) begin
        if ($urandom_range(0, 999) < child_density) cluster.add_child(address, random_pointer());
      end
      if ($urandom_range(0, 1)) cluster.set_header(random_result());
      return cluster;
    endfunction

    // full-length leaves with distinct results at addresses 0 to count-1
    function kl_cb_cluster leaf_runs(string name, int unsigned count);
      kl_cb_cluster cluster;
      cluster = new(name);
      for (int unsigned address = 0; address < count; address++) begin
        cluster.add_prefix(STRIDE_BITS, address, result_t'(address + 1));
      end
      return cluster;
    endfunction

    // exactly count runs, every one with a leaf: count-1 full-length leaves, then a shared /1 leaf
    function kl_cb_cluster matched_runs(string name, int unsigned count);
      kl_cb_cluster cluster;
      cluster = leaf_runs(name, count - 1);
      cluster.add_prefix(1, 0, result_t'(17'h1f000));
      cluster.add_prefix(1, 1, result_t'(17'h1f000));
      return cluster;
    endfunction

    // pairs children with a shorter match on the last addresses, covered by the fewest aligned
    // prefixes; a covered address without a child and the singles below get distinct /8 leaves
    function kl_cb_cluster tail_pairs(string name, int unsigned pairs, int unsigned singles);
      kl_cb_cluster cluster;
      int unsigned first;
      int unsigned covered;
      int unsigned address;
      cluster = new(name);
      first = ADDRESSES - pairs;
      covered = first & ~1;
      address = covered;
      while (address < ADDRESSES) begin
        int unsigned size;
        size = 2;
        while ((size < ADDRESSES / 2) && (address % (2 * size) == 0) &&
               (address + 2 * size <= ADDRESSES)) begin
          size *= 2;
        end
        cluster.add_prefix(STRIDE_BITS - $clog2(size), address / size, random_result());
        address += size;
      end
      for (int unsigned a = first; a < ADDRESSES; a++) cluster.add_child(a, random_pointer());
      for (int unsigned a = covered - singles; a < first; a++) begin
        cluster.add_prefix(STRIDE_BITS, a, result_t'(a + 1));
      end
      return cluster;
    endfunction

    task automatic directed_case(kl_cb_cluster cluster, node_format_e format, int unsigned entries,
                                 bit [FENCE_RUN_LINES-1:0] leaf_lines, bit copy_too);
      node_ptr_t node;
      analysis_t got;
      analysis_t want;
      want = kl_cb_model::analyse(cluster);
      check(want.format == format, $sformatf(
            "model format %s, case expects %s", format_name(want.format), format_name(format)));
      check(want.entries == entries, $sformatf(
            "model entries %0d, case expects %0d", want.entries, entries));
      check(want.leaf_lines == leaf_lines, $sformatf(
            "model leaf lines %b, case expects %b", want.leaf_lines, leaf_lines));
      build(cluster, node, got);
      close(cluster.name);
      if (copy_too) begin
        bit done;
        copy_node(cluster, node, COPY_REPLACE, done);
        if (done) close({cluster.name, " copy"});
      end
    endtask

    task automatic directed();
      kl_cb_cluster cluster;
      int unsigned runs[$];
      int unsigned entries[$];
      result_t odd;
      result_t even;

      cluster = new("empty cluster");
      directed_case(cluster, FORMAT_QUARTER, 0, '0, 1'b0);
      cluster = new("header only");
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_QUARTER, 1, '0, 1'b0);

      // quarter to half to line to fence and back
      entries = '{1, 4, 5, 8, 9, 16, 17, 16, 9, 8, 5, 4};
      foreach (entries[i]) begin
        node_format_e format;
        format = (entries[i] <= 4) ? FORMAT_QUARTER : (entries[i] <= 8) ? FORMAT_HALF :
            (entries[i] <= 16) ? FORMAT_LINE : FORMAT_FENCE;
        cluster = matched_runs($sformatf("%0d entries", entries[i]), entries[i]);
        directed_case(cluster, format, entries[i], '0, 1'b0);
      end

      // 15, 16, 17 runs and back, without and with a header
      runs = '{15, 16, 17, 16, 15};
      foreach (runs[i]) begin
        cluster = matched_runs($sformatf("%0d runs", runs[i]), runs[i]);
        directed_case(cluster, (runs[i] > 16) ? FORMAT_FENCE : FORMAT_LINE, runs[i], '0, 1'b0);
      end
      foreach (runs[i]) begin
        cluster = matched_runs($sformatf("%0d runs and a header", runs[i]), runs[i]);
        cluster.set_header(random_result());
        directed_case(cluster, (runs[i] >= 16) ? FORMAT_FENCE : FORMAT_LINE,
                      (runs[i] >= 16) ? runs[i] : runs[i] + 1, '0, 1'b0);
      end

      // children with a shorter match around 16 packed entries
      cluster = tail_pairs("7 pairs and 1 leaf run, 15 entries", 7, 0);
      directed_case(cluster, FORMAT_LINE, 15, '0, 1'b1);
      cluster.name = "7 pairs, 1 leaf run and a header, 16 entries";
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_LINE, 16, '0, 1'b1);
      cluster = tail_pairs("7 pairs and 2 leaf runs, 16 entries", 7, 1);
      directed_case(cluster, FORMAT_LINE, 16, '0, 1'b1);
      cluster.name = "7 pairs, 2 leaf runs and a header, 9 runs";
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_FENCE, 9, 16'h0001, 1'b1);
      cluster = tail_pairs("8 pairs, 16 entries", 8, 0);
      directed_case(cluster, FORMAT_LINE, 16, '0, 1'b1);
      cluster.name = "8 pairs and a header, 8 runs";
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_FENCE, 8, 16'h0001, 1'b1);
      cluster = tail_pairs("8 pairs and 1 leaf run, 9 runs", 8, 1);
      directed_case(cluster, FORMAT_FENCE, 9, 16'h0001, 1'b1);
      cluster = tail_pairs("9 pairs and 1 leaf run, 10 runs", 9, 0);
      directed_case(cluster, FORMAT_FENCE, 10, 16'h0001, 1'b1);
      cluster.name = "9 pairs, 1 leaf run and a header, 10 runs";
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_FENCE, 10, 16'h0001, 1'b1);
      cluster = tail_pairs("17 pairs over two run lines", 17, 0);
      directed_case(cluster, FORMAT_FENCE, 18, 16'h0003, 1'b1);

      // 255 and 256 runs, and 256 runs with a header in the fence line
      cluster = matched_runs("255 runs", ADDRESSES - 1);
      directed_case(cluster, FORMAT_FENCE, 255, '0, 1'b0);
      cluster = leaf_runs("256 runs", ADDRESSES);
      directed_case(cluster, FORMAT_FENCE, 256, '0, 1'b0);
      cluster = leaf_runs("256 runs and a header", ADDRESSES);
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_FENCE, 256, '0, 1'b0);

      // 255 distinct /24 runs under a /16 beside one address with a child and a /17 match
      cluster = leaf_runs("255 /24 runs and a child under a /17, 257 packed entries",
                          ADDRESSES - 1);
      cluster.add_prefix(1, 1, random_result());
      cluster.add_child(ADDRESSES - 1, random_pointer());
      directed_case(cluster, FORMAT_FENCE, 256, 16'h8000, 1'b1);

      // 256 /32 runs of alternating next hops under a /24 header
      cluster = new("256 alternating /32 runs under a header");
      odd  = random_result();
      even = odd ^ result_t'(1);
      for (int unsigned a = 0; a < ADDRESSES; a++) cluster.add_prefix(STRIDE_BITS, a, a[0] ? odd : even);
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_FENCE, 256, '0, 1'b0);

      // every address with a child and a covering match, 512 packed entries
      cluster = new("a child and a covering match on every address");
      for (int unsigned a = 0; a < ADDRESSES; a++) cluster.add_child(a, random_pointer());
      for (int unsigned v = 0; v < ADDRESSES / 2; v++) begin
        cluster.add_prefix(STRIDE_BITS - 1, v, random_result());
      end
      cluster.add_prefix(2, 1, random_result());
      directed_case(cluster, FORMAT_FENCE, 256, 16'hffff, 1'b1);
      cluster.name = "a child and a covering match on every address, and a header";
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_FENCE, 256, 16'hffff, 1'b1);

      // leaf lines only where a child with a shorter match lies
      cluster = leaf_runs("children with a shorter match in run lines 2 and 13", ADDRESSES);
      runs = '{40, 215};
      foreach (runs[i]) begin
        cluster.present[STRIDE_BITS][runs[i]] = 1'b0;
        cluster.add_prefix(STRIDE_BITS - 1, runs[i] / 2, random_result());
        cluster.add_child(runs[i], random_pointer());
      end
      directed_case(cluster, FORMAT_FENCE, 256, 16'h2004, 1'b1);

      // a child on every address, with and without shorter matches
      cluster = new("256 children and a header");
      for (int unsigned a = 0; a < ADDRESSES; a++) cluster.add_child(a, random_pointer());
      cluster.set_header(random_result());
      directed_case(cluster, FORMAT_FENCE, 256, '0, 1'b1);
      cluster.name = "256 children under a /1";
      cluster.add_prefix(1, 0, random_result());
      directed_case(cluster, FORMAT_FENCE, 256, 16'h00ff, 1'b1);

      // children with full-length leaves take one entry each
      cluster = new("full-length leaves over children");
      for (int unsigned a = 0; a < 40; a += 2) begin
        cluster.add_prefix(STRIDE_BITS, a, random_result());
        cluster.add_child(a, random_pointer());
      end
      directed_case(cluster, FORMAT_FENCE, 40, '0, 1'b1);

      // 255 and 256 packed entries, one entry per run in the fence node
      cluster = new("126 pairs, 255 packed entries");
      cluster.add_prefix(STRIDE_BITS, 0, result_t'(17'h00001));
      cluster.add_prefix(1, 0, result_t'(17'h00002));
      for (int unsigned a = 1; a <= 126; a++) cluster.add_child(a, random_pointer());
      directed_case(cluster, FORMAT_FENCE, 129, 16'h00ff, 1'b1);
      cluster.name = "127 pairs, 256 packed entries";
      cluster.add_child(127, random_pointer());
      directed_case(cluster, FORMAT_FENCE, 129, 16'h00ff, 1'b1);

      // no-match runs: leading, between children, after a leaf
      cluster = new("no-match runs");
      cluster.add_prefix(4, 3, random_result());
      cluster.add_child(100, random_pointer());
      cluster.add_child(101, random_pointer());
      cluster.add_prefix(STRIDE_BITS, 101, random_result());
      cluster.add_prefix(7, 60, random_result());
      cluster.add_child(121, random_pointer());
      directed_case(cluster, FORMAT_LINE, 9, '0, 1'b1);

      // copies of every format, and the copy errors
      begin
        kl_cb_cluster shapes[$];
        copy_case_e   kinds [$];
        cluster = new("quarter copy");
        cluster.add_child(7, random_pointer());
        cluster.add_prefix(2, 0, random_result());
        shapes.push_back(cluster);
        cluster = new("half copy");
        cluster.add_child(9, random_pointer());
        cluster.add_child(200, random_pointer());
        cluster.add_prefix(3, 1, random_result());
        cluster.set_header(random_result());
        shapes.push_back(cluster);
        cluster = new("line copy");
        for (int unsigned a = 10; a < 16; a++) cluster.add_child(a, random_pointer());
        cluster.add_prefix(4, 0, random_result());
        shapes.push_back(cluster);
        shapes.push_back(leaf_runs("fence copy", 100));
        for (int unsigned a = 120; a < 200; a += 3) shapes[3].add_child(a, random_pointer());
        shapes[3].add_prefix(2, 2, random_result());
        kinds = '{COPY_REPLACE, COPY_ERROR_USED, COPY_ERROR_UNUSED, COPY_REMOVE, COPY_MISSING};
        foreach (shapes[s]) begin
          node_ptr_t node;
          analysis_t got;
          build(shapes[s], node, got);
          close(shapes[s].name);
          foreach (kinds[k]) begin
            bit done;
            copy_node(shapes[s], node, kinds[k], done);
            if (done) close($sformatf("%s, %s", shapes[s].name, kinds[k].name()));
          end
        end
      end
    endtask

    // reset while expanding, emitting and copying, each followed by an access in the first cycle
    // after the reset
    task automatic resets();
      kl_cb_cluster cluster;
      node_ptr_t node;
      analysis_t got;
      analysis_t want;
      bit usable;

      cluster = random_cluster("reset while expanding");
      driver.load(cluster);
      driver.start(cluster);
      repeat ($urandom_range(2, 250)) @(negedge driver.vif.clk);
      driver.reset(3, errors);
      cluster = new("empty after reset");
      analyse(cluster, 1'b1, want, got, usable, 1'b1);
      place(cluster, usable, node);
      close("reset while expanding forgets the cluster");

      cluster = leaf_runs("reset while emitting", 200);
      analyse(cluster, 1'b0, want, got, usable);
      begin
        line_list_t run_lines;
        foreach (run_lines[j]) run_lines[j] = new_line();
        driver.ready_percent = 20;
        driver.emit(1'b0, new_line(), 0, run_lines);
        repeat (4) @(negedge driver.vif.clk);
        driver.ready_percent = 70;
        driver.reset(2, errors);
      end
      cluster = random_cluster("after reset while emitting");
      analyse(cluster, 1'b0, want, got, usable, 1'b1);
      place(cluster, usable, node);
      close("reset while emitting");

      cluster = leaf_runs("reset while copying", 60);
      build(cluster, node, got);
      begin
        copy_source_t sources[$];
        int unsigned run_count;
        line_list_t run_lines;
        node_sources(node, sources, run_count);
        foreach (run_lines[j]) run_lines[j] = new_line();
        driver.copy(sources, node.format, 0, 0, 0, 1'b0, random_pointer(), run_lines, 1'b0);
        driver.reset(1, errors);
      end
      cluster = random_cluster("after reset while copying");
      analyse(cluster, 1'b0, want, got, usable, 1'b1);
      place(cluster, usable, node);
      close("reset while copying");
    endtask

    // single-bit errors are corrected on the fly, double-bit errors make the builder refuse the
    // node: in the result for the prefix and child memories, on the last line for the layouts
    task automatic memory_errors();
      int unsigned result_code;
      int unsigned child_code;
      int unsigned entry_code;
      int unsigned leaf_code;
      result_code = codeword_bits(RESULT_W);
      child_code  = codeword_bits(NODE_PTR_W);
      entry_code  = codeword_bits(WALK_ENTRY_W);
      leaf_code   = codeword_bits(WALK_LEAF_W);
      for (int unsigned flips = 1; flips <= 2; flips++) begin
        memory_e targets[$];
        targets = '{MEMORY_RESULT, MEMORY_CHILD, MEMORY_PACKED, MEMORY_FENCE, MEMORY_LEAF};
        foreach (targets[t]) begin
          kl_cb_cluster cluster;
          analysis_t want;
          analysis_t got;
          bit error;
          bit timeout;
          bit layout;
          int unsigned corrected_before;
          int unsigned uncorrectable_before;
          string name;
          name = $sformatf("%0d-bit error in the %s memory", flips, targets[t].name());
          cluster = new(name);
          layout = (targets[t] == MEMORY_PACKED) || (targets[t] == MEMORY_FENCE) ||
              (targets[t] == MEMORY_LEAF);
          if ((targets[t] == MEMORY_FENCE) || (targets[t] == MEMORY_LEAF)) begin
            // a fence node whose first run is a child with a shorter match
            for (int unsigned a = 0; a < ADDRESSES; a++) cluster.add_child(a, random_pointer());
            cluster.add_prefix(STRIDE_BITS - 1, 0, random_result());
            cluster.add_prefix(1, 1, random_result());
          end else begin
            // prefix 3/5 is position 13: line 3, word 1; the child of address 9: line 2, word 1
            cluster.add_prefix(3, 5, random_result());
            cluster.add_prefix(STRIDE_BITS, 200, random_result());
            cluster.add_child(9, random_pointer());
            cluster.add_child(250, random_pointer());
          end
          want = kl_cb_model::analyse(cluster);
          corrected_before = driver.corrected_events;
          uncorrectable_before = driver.uncorrectable_events;
          driver.load(cluster);
          repeat (2) @(negedge driver.vif.clk);
          for (int unsigned f = 0; f < flips; f++) begin
            if (targets[t] == MEMORY_RESULT) backdoor.flip(targets[t], 3, result_code + 3 * f);
            if (targets[t] == MEMORY_CHILD) backdoor.flip(targets[t], 2, child_code + 5 * f);
          end
          driver.start(cluster);
          driver.wait_result(got, error, timeout);
          check(!timeout, "no summary result");
          // entry 0 of run line 0 is the first run, and its leaf is leaf 0 of leaf line 0
          for (int unsigned f = 0; f < flips; f++) begin
            if (targets[t] == MEMORY_PACKED) backdoor.flip(targets[t], 0, 2 + 7 * f);
            if (targets[t] == MEMORY_FENCE) backdoor.flip(targets[t], 0, 2 + 7 * f);
            if (targets[t] == MEMORY_LEAF) backdoor.flip(targets[t], 0, 1 + 9 * f);
          end
          if ((flips == 2) && !layout) begin
            check(error, "double-bit error not reported in the summary");
            driver.emit(1'b1, 0, 0, '{default: 0});
          end else begin
            node_ptr_t node;
            line_out_t lines[$];
            line_list_t run_lines;
            int unsigned count;
            check(!error, "error reported for a correctable word");
            check((got.format == want.format) && (got.entries == want.entries) &&
                  (got.leaf_lines == want.leaf_lines), "summary differs");
            node = '{format: want.format, line: LINE_W'(new_line()), quarter: '0};
            foreach (run_lines[j]) run_lines[j] = want.leaf_lines[j] ? new_leaf_line() : new_line();
            count = (want.format == FORMAT_FENCE) ?
                want.run_lines + $countones(want.leaf_lines) + 1 : 1;
            driver.emit(1'b0, node.line, 0, run_lines);
            driver.collect(count, lines, timeout);
            check(!timeout && (lines.size() == count), $sformatf("%0d lines expected", count));
            if (lines.size() == count) begin
              check(lines[count-1].last, "last line not marked");
              check(lines[count-1].rebuild == (flips == 2), $sformatf(
                    "rebuild flag %0d", lines[count-1].rebuild));
              if (flips == 1) begin
                apply(lines);
                check_outcomes(cluster, node, -1, '0);
              end
            end
          end
          repeat (4) @(negedge driver.vif.clk);
          if (flips == 1) begin
            check(driver.corrected_events > corrected_before, "no corrected event");
            check(driver.uncorrectable_events == uncorrectable_before, "uncorrectable event");
          end else begin
            check(driver.uncorrectable_events > uncorrectable_before, "no uncorrectable event");
          end
          close(name);
        end
      end

      // a leaf word whose entry is not a child with leaf is neither used nor reported
      begin
        kl_cb_cluster cluster;
        analysis_t want;
        analysis_t got;
        bit error;
        bit timeout;
        node_ptr_t node;
        line_out_t lines[$];
        line_list_t run_lines;
        int unsigned count;
        int unsigned uncorrectable_before;
        cluster = new("2-bit error in an unused leaf word");
        for (int unsigned a = 0; a < ADDRESSES; a++) cluster.add_child(a, random_pointer());
        cluster.add_prefix(STRIDE_BITS - 1, 0, random_result());
        want = kl_cb_model::analyse(cluster);
        uncorrectable_before = driver.uncorrectable_events;
        driver.load(cluster);
        driver.start(cluster);
        driver.wait_result(got, error, timeout);
        // leaf 5 of line 0 belongs to a plain child entry
        backdoor.flip(MEMORY_LEAF, 0, 5 * leaf_code + 1);
        backdoor.flip(MEMORY_LEAF, 0, 5 * leaf_code + 8);
        node = '{format: want.format, line: LINE_W'(new_line()), quarter: '0};
        foreach (run_lines[j]) run_lines[j] = want.leaf_lines[j] ? new_leaf_line() : new_line();
        count = want.run_lines + $countones(want.leaf_lines) + 1;
        driver.emit(1'b0, node.line, 0, run_lines);
        driver.collect(count, lines, timeout);
        check(!timeout && (lines.size() == count), $sformatf("%0d lines expected", count));
        if (lines.size() == count) begin
          check(!lines[count-1].rebuild, "rebuild for an unused leaf word");
          apply(lines);
          kl_cb_searcher::structure(memory, node, cluster, want, errors);
          check_outcomes(cluster, node, -1, '0);
        end
        repeat (4) @(negedge driver.vif.clk);
        check(driver.uncorrectable_events == uncorrectable_before, "uncorrectable event");
        close(cluster.name);
      end
    endtask

    // random clusters, with the next load and a copy beside the current build
    task automatic random_clusters(int unsigned count);
      kl_cb_cluster cluster;
      kl_cb_cluster previous;
      node_ptr_t previous_node;
      bit previous_usable;
      bit loaded;
      previous_usable = 1'b0;
      loaded = 1'b0;
      cluster = random_cluster("random 0");
      for (int unsigned n = 0; n < count; n++) begin
        analysis_t want;
        analysis_t got;
        bit usable;
        bit copy_done;
        node_ptr_t node;
        kl_cb_cluster next;
        bit overlap_load;
        bit overlap_copy;
        bit copy_with_emission;
        string name;

        name = $sformatf("random %0d", n);
        driver.ready_percent = $urandom_range(20, 100);
        overlap_copy = previous_usable && (previous.child_count() != 0) && driver.chance(40);
        copy_with_emission = overlap_copy && driver.chance(50);
        copy_done = 1'b0;
        if (!loaded) driver.load(cluster);
        fork
          analyse(cluster, 1'b1, want, got, usable);
          if (overlap_copy && !copy_with_emission) begin
            copy_node(previous, previous_node, COPY_REPLACE, copy_done);
          end
        join
        next = random_cluster($sformatf("random %0d", n + 1));
        overlap_load = driver.chance(50);
        fork
          place(cluster, usable, node);
          if (overlap_load) driver.load(next);
          if (copy_with_emission) copy_node(previous, previous_node, COPY_REPLACE, copy_done);
        join
        name = $sformatf("%s (%s, %0d entries", name, format_name(want.format), want.entries);
        if (want.capacity) name = {name, ", capacity"};
        if (want.leaf) name = {name, $sformatf(", leaf lines %h", want.leaf_lines)};
        if (cluster.header_valid) name = {name, ", header"};
        if (copy_with_emission) name = {name, ", copy beside the emission"};
        else if (overlap_copy) name = {name, ", copy beside the expansion"};
        close({name, ")"});
        loaded = overlap_load;
        previous = cluster;
        previous_node = node;
        previous_usable = usable;
        cluster = next;
      end
    endtask

    task automatic run(int unsigned count);
      driver.quiet_inputs();
      driver.vif.line_ready = 1'b0;
      driver.vif.copied_ready = 1'b0;
      driver.vif.rst_n = 1'b0;
      fork
        driver.sink();
      join_none
      repeat (3) @(negedge driver.vif.clk);
      driver.vif.rst_n = 1'b1;

      directed();
      resets();
      memory_errors();
      random_clusters(count);

      $display(
          "formats: %0d quarter, %0d half, %0d line, %0d fence, %0d capacity errors, %0d copies",
          format_count[FORMAT_QUARTER], format_count[FORMAT_HALF], format_count[FORMAT_LINE],
          format_count[FORMAT_FENCE], capacity_count, copy_count);
      $display("leaf lines: %0d fence nodes with a child with leaf, %0d leaf lines",
               leaf_node_count, leaf_line_count);
      $display("start edge to result edge: %0d to %0d cycles", driver.result_cycles_min,
               driver.result_cycles_max);
      if (driver.stalls != 0) begin
        $display("FAIL %0d handshakes waited 5000 cycles", driver.stalls);
        failed++;
      end
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
