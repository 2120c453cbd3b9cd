package kl_walk_stage_tb_pkg;
  import kl_pkg::*;

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / QUARTERS;
  localparam int unsigned WORD_W = 128;
  localparam int unsigned ADDRESSES = 1 << STRIDE_BITS;
  localparam int unsigned MAX_RUN_LINES = 16;
  localparam int unsigned MAX_ENTRIES = 256;

  // secded geometry, from the code's definition
  function automatic int unsigned hamming_bits(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  localparam int unsigned HAMMING_W = hamming_bits(WORD_W);
  localparam int unsigned CHECK_W = HAMMING_W + 1;
  localparam int unsigned CODE_W = WORD_W + CHECK_W;
  localparam int unsigned IMAGE_W = QUARTERS * CODE_W;

  // leaf lines: 16 leaves of 21 bits, four to a word
  localparam int unsigned LEAF_BITS = 21;
  localparam int unsigned LEAF_WORD_BITS = 4 * LEAF_BITS;
  localparam int unsigned LEAF_CODE_W = LEAF_WORD_BITS + hamming_bits(LEAF_WORD_BITS) + 1;
  localparam int unsigned LEAF_IMAGE_W = QUARTERS * LEAF_CODE_W;
  localparam int unsigned LEAF_DATA_W = ENTRIES_PER_LINE * LEAF_BITS;

  typedef bit [RUN_LINE_W-1:0] line_t;
  typedef bit [IMAGE_W-1:0] image_t;
  typedef bit [QUARTERS-1:0] quarter_mask_t;
  typedef bit [CODE_W-1:0] codeword_t;

  typedef enum bit [1:0] {
    MEMORY_FENCE = 2'd0,
    MEMORY_RUN   = 2'd1,
    MEMORY_LEAF  = 2'd2
  } memory_e;

  localparam int unsigned MEMORIES = 3;

  function automatic int unsigned word_width(memory_e memory);
    return (memory == MEMORY_LEAF) ? LEAF_WORD_BITS : WORD_W;
  endfunction

  function automatic int unsigned code_width(memory_e memory);
    return (memory == MEMORY_LEAF) ? LEAF_CODE_W : CODE_W;
  endfunction

  typedef struct {
    memory_e memory;
    int unsigned line;
    line_t data;
    quarter_mask_t mask;
    quarter_mask_t poison;
  } line_write_t;

  typedef struct {
    bit valid;
    bit write;
    int unsigned addr;
    line_t wdata;
    quarter_mask_t wmask;
    quarter_mask_t poison;
  } slot_op_t;

  // expectations, keyed by the cycle in which they are observed
  typedef enum {
    CHECK_INVALID,
    CHECK_EXACT,
    CHECK_LOOKUP,
    CHECK_ERROR
  } token_check_e;

  typedef struct {
    token_check_e check;
    walk_token_t  token;
  } token_expect_t;

  typedef struct {
    bit lookup;
    bit corrected;
    bit uncorrectable;
    int unsigned line;
  } event_expect_t;

  typedef struct {
    bit write;
    int unsigned addr;
  } port_expect_t;

  typedef struct {
    line_t data;
    quarter_mask_t rerror;
  } slot_read_expect_t;

  function automatic port_expect_t port_access(bit write, int unsigned addr);
    port_expect_t value;
    value.write = write;
    value.addr  = addr;
    return value;
  endfunction

  // ram arrays, reached through the testbench top
  virtual class kl_walk_backdoor;
    pure virtual function void write(memory_e memory, int unsigned line, image_t image);
    pure virtual function image_t read(memory_e memory, int unsigned line);
  endclass

  // reference secded encoder, for words of up to 128 data bits
  class kl_secded_model;
    static function codeword_t encode(bit [WORD_W-1:0] data, int unsigned width, bit poison);
      bit [CHECK_W-1:0] check;
      int unsigned hamming;
      int unsigned index;
      int unsigned position;
      codeword_t word;
      hamming = hamming_bits(width);
      check = '0;
      index = 0;
      position = 0;
      while (index < width) begin
        position++;
        if ((position & (position - 1)) == 0) continue;
        if (data[index]) check ^= CHECK_W'(position);
        index++;
      end
      check[hamming] = ^{data, check};
      if (poison) check[1:0] = ~check[1:0];
      word = '0;
      for (int unsigned b = 0; b < width; b++) word[b] = data[b];
      for (int unsigned b = 0; b <= hamming; b++) word[width+b] = check[b];
      return word;
    endfunction

    static function image_t encode_line(memory_e memory, line_t data, quarter_mask_t poison);
      image_t image;
      int unsigned width;
      int unsigned code;
      image = '0;
      width = word_width(memory);
      code  = code_width(memory);
      for (int unsigned q = 0; q < QUARTERS; q++) begin
        bit [WORD_W-1:0] word;
        codeword_t codeword;
        word = '0;
        for (int unsigned b = 0; b < width; b++) word[b] = data[q*width+b];
        codeword = encode(word, width, poison[q]);
        for (int unsigned b = 0; b < code; b++) image[q*code+b] = codeword[b];
      end
      return image;
    endfunction
  endclass

  // reference cluster: prefixes inside one stride, children and the header leaf
  class kl_walk_cluster;
    int unsigned stage;
    bit second_pass;
    bit prefix_valid[int];
    result_t prefix_result[int];
    bit header_valid;
    result_t header_result;
    bit child_valid[ADDRESSES];
    node_ptr_t child[ADDRESSES];

    function new(int unsigned stage, bit second_pass);
      this.stage = stage;
      this.second_pass = second_pass;
      header_valid = 1'b0;
      for (int unsigned a = 0; a < ADDRESSES; a++) child_valid[a] = 1'b0;
    endfunction

    function int unsigned base();
      return ROOT_BITS + STRIDE_BITS * (stage - 1) +
          (second_pass ? STRIDE_BITS * NUM_WALK_STAGES : 0);
    endfunction

    static function int prefix_key(int unsigned length, int unsigned value);
      return int'(length * ADDRESSES + (value >> (STRIDE_BITS - length)));
    endfunction

    function void add_prefix(int unsigned length, int unsigned value, result_t result);
      prefix_valid[prefix_key(length, value)]  = 1'b1;
      prefix_result[prefix_key(length, value)] = result;
    endfunction

    function void add_child(int unsigned address, node_ptr_t pointer);
      child_valid[address] = 1'b1;
      child[address] = pointer;
    endfunction

    function void set_header(result_t result);
      header_valid  = 1'b1;
      header_result = result;
    endfunction

    // the leaf of a full-length prefix over a child address belongs to the child's header, so
    // this stage reports the longest shorter prefix there.
    function void predict(bit [STRIDE_BITS-1:0] key, best_match_t best_in,
                          output best_match_t best_out, output bit walk_on, output node_ptr_t next);
      int unsigned longest;
      longest  = child_valid[key] ? STRIDE_BITS - 1 : STRIDE_BITS;
      best_out = best_in;
      if (header_valid)
        best_out = '{valid: 1'b1, result: header_result, length: LENGTH_W'(base())};
      for (int unsigned length = longest; length >= 1; length--) begin
        if (prefix_valid.exists(prefix_key(length, key))) begin
          best_out = '{
              valid: 1'b1,
              result: prefix_result[prefix_key(length, key)],
              length: LENGTH_W'(base() + length)
          };
          break;
        end
      end
      walk_on = child_valid[key];
      next = child[key];
    endfunction
  endclass

  // one encoded node and where it lives
  class kl_walk_node;
    kl_walk_cluster cluster;
    node_ptr_t pointer;
    walk_entry_t entries[$];
    int unsigned run_line[$];
    bit [STRIDE_BITS-1:0] run_first[$];
    // entries of each fence run line as stored, 16 per line
    walk_entry_t line_entry[$];

    function quarter_mask_t used_quarters();
      case (pointer.format)
        FORMAT_QUARTER: return quarter_mask_t'(1) << pointer.quarter;
        FORMAT_HALF: return quarter_mask_t'(3) << pointer.quarter;
        default: return '1;
      endcase
    endfunction
  endclass

  function automatic result_t random_result();
    return result_t'($urandom);
  endfunction

  function automatic image_t random_image();
    image_t image;
    for (int unsigned i = 0; i < IMAGE_W; i++) image[i] = 1'($urandom);
    return image;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned i = 0; i < RUN_LINE_W / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic node_ptr_t random_pointer();
    node_ptr_t pointer;
    pointer = node_ptr_t'($urandom);
    if (pointer.format == FORMAT_HALF) pointer.quarter[0] = 1'b0;
    return pointer;
  endfunction

  // model of both memories: data as written and the fault state of every word
  class kl_walk_memory;
    kl_walk_backdoor backdoor;
    line_t data[MEMORIES][int];
    quarter_mask_t corrected[MEMORIES][int];
    quarter_mask_t uncorrectable[MEMORIES][int];

    function new(kl_walk_backdoor backdoor);
      this.backdoor = backdoor;
    endfunction

    function line_t read(memory_e memory, int unsigned line);
      return data[memory].exists(line) ? data[memory][line] : '0;
    endfunction

    function quarter_mask_t corrected_words(memory_e memory, int unsigned line);
      return corrected[memory].exists(line) ? corrected[memory][line] : '0;
    endfunction

    function quarter_mask_t uncorrectable_words(memory_e memory, int unsigned line);
      return uncorrectable[memory].exists(line) ? uncorrectable[memory][line] : '0;
    endfunction

    // a write as the ram sees it, per word
    function void apply(line_write_t write);
      line_t value;
      quarter_mask_t good;
      quarter_mask_t bad;
      value = read(write.memory, write.line);
      good  = corrected_words(write.memory, write.line);
      bad   = uncorrectable_words(write.memory, write.line);
      for (int unsigned q = 0; q < QUARTERS; q++) begin
        if (write.mask[q]) begin
          for (int unsigned b = 0; b < word_width(write.memory); b++) begin
            value[q*word_width(write.memory)+b] = write.data[q*word_width(write.memory)+b];
          end
          good[q] = 1'b0;
          bad[q]  = write.poison[q];
        end
      end
      data[write.memory][write.line] = value;
      corrected[write.memory][write.line] = good;
      uncorrectable[write.memory][write.line] = bad;
    endfunction

    // model and array together, bypassing the ports
    function void load(line_write_t write);
      apply(write);
      backdoor.write(write.memory, write.line, kl_secded_model::encode_line(
                     write.memory,
                     read(
                         write.memory, write.line
                     ),
                     uncorrectable_words(
                         write.memory, write.line)
                     ));
    endfunction

    function void restore(memory_e memory, int unsigned line);
      line_write_t write;
      write = '{memory: memory, line: line, data: read(memory, line), mask: '1, poison: '0};
      load(write);
    endfunction

    // flip one bit (corrected) or two bits (uncorrectable) of a clean word
    function void inject(memory_e memory, int unsigned line, int unsigned quarter,
                         int unsigned bits);
      image_t image;
      int unsigned first;
      int unsigned second;
      image  = backdoor.read(memory, line);
      first  = $urandom_range(code_width(memory) - 1, 0);
      second = (first + $urandom_range(code_width(memory) - 1, 1)) % code_width(memory);
      image[quarter*code_width(memory)+first] ^= 1'b1;
      if (bits > 1) image[quarter*code_width(memory)+second] ^= 1'b1;
      backdoor.write(memory, line, image);
      if (!corrected[memory].exists(line)) corrected[memory][line] = '0;
      if (!uncorrectable[memory].exists(line)) uncorrectable[memory][line] = '0;
      if (bits > 1) uncorrectable[memory][line][quarter] = 1'b1;
      else corrected[memory][line][quarter] = 1'b1;
    endfunction

    // the state an initialization pass leaves
    function void clear();
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        data[m].delete();
        corrected[m].delete();
        uncorrectable[m].delete();
      end
    endfunction
  endclass

  // builds nodes from clusters, places them and returns the line writes
  class kl_walk_encoder;
    int unsigned fence_lines;
    int unsigned run_lines;
    int unsigned next_fence;
    int unsigned next_run;
    int unsigned leaf_lines;
    int unsigned leaf_top;
    // fence nodes keep the match of a child in the leaf line instead of an attached entry
    bit leaf_mode;
    int shared_line;
    quarter_mask_t shared_used;
    // a header kind at the start of each fence run line, which the stage must ignore
    bit stray_headers;
    bit leaf_valid[ADDRESSES];
    walk_leaf_t leaf[ADDRESSES];

    function new(int unsigned fence_lines, int unsigned run_lines, int unsigned leaf_lines);
      this.fence_lines = fence_lines;
      this.run_lines = run_lines;
      this.leaf_lines = leaf_lines;
      leaf_mode = 1'b0;
      restart();
    endfunction

    function void restart();
      next_fence = 0;
      next_run = 0;
      leaf_top = leaf_lines;
      shared_line = -1;
      shared_used = '0;
      stray_headers = 1'b0;
    endfunction

    // Ordinary lines count up from 0 and skip the leaf-backed lines, which count down from the
    // last line with a leaf line.
    function void skip_leaf_backed();
      if (next_run >= leaf_top && next_run < leaf_lines) next_run = leaf_lines;
    endfunction

    function int unsigned free_run_lines();
      skip_leaf_backed();
      return (next_run < run_lines) ? run_lines - next_run : 0;
    endfunction

    function int unsigned free_leaf_lines();
      return (leaf_top > next_run) ? leaf_top - next_run : 0;
    endfunction

    function int unsigned take_run_line();
      skip_leaf_backed();
      next_run++;
      return next_run - 1;
    endfunction

    function int unsigned take_leaf_line();
      leaf_top--;
      return leaf_top;
    endfunction

    function int unsigned free_fence_lines();
      return fence_lines - next_fence;
    endfunction

    static function walk_entry_t make_entry(int unsigned boundary, entry_kind_e kind,
                                            logic [PAYLOAD_W-1:0] payload);
      walk_entry_t entry;
      entry.boundary = STRIDE_BITS'(boundary);
      entry.kind = kind;
      entry.payload = payload;
      return entry;
    endfunction

    static function walk_entry_t filler();
      return make_entry($urandom_range(255, 0), ENTRY_EMPTY, PAYLOAD_W'($urandom));
    endfunction

    // entries that would be wrong to select, for the quarters a node does not own
    static function walk_entry_t decoy();
      entry_kind_e kinds[6];
      int unsigned boundary;
      kinds = '{
          ENTRY_LEAF,
          ENTRY_CHILD,
          ENTRY_NO_MATCH,
          ENTRY_HEADER,
          ENTRY_ATTACHED,
          ENTRY_CHILD_LEAF
      };
      boundary = ($urandom_range(3, 0) == 0) ? $urandom_range(255, 0) : 0;
      return make_entry(boundary, kinds[$urandom_range(5, 0)], PAYLOAD_W'($urandom));
    endfunction

    // expansion over the stride, longer prefixes painted last
    function void expand(kl_walk_cluster cluster);
      for (int unsigned a = 0; a < ADDRESSES; a++) leaf_valid[a] = 1'b0;
      for (int unsigned length = 1; length <= STRIDE_BITS; length++) begin
        for (int unsigned value = 0; value < (1 << length); value++) begin
          int key;
          int unsigned first;
          key = int'(length * ADDRESSES + value);
          if (!cluster.prefix_valid.exists(key)) continue;
          first = value << (STRIDE_BITS - length);
          for (int unsigned a = first; a < first + (1 << (STRIDE_BITS - length)); a++) begin
            if (length == STRIDE_BITS && cluster.child_valid[a]) continue;
            leaf_valid[a] = 1'b1;
            leaf[a] = '{result: cluster.prefix_result[key], rel_length: 4'(length)};
          end
        end
      end
    endfunction

    // merged runs, without the leading run that has no match
    function void build_runs(kl_walk_cluster cluster, ref walk_entry_t entries[$]);
      int unsigned address;
      entries.delete();
      expand(cluster);
      address = 0;
      while (address < ADDRESSES) begin
        int unsigned start;
        start = address;
        address++;
        if (cluster.child_valid[start]) begin
          if (leaf_valid[start]) entries.push_back(make_entry(start, ENTRY_ATTACHED, leaf[start]));
          entries.push_back(make_entry(start, ENTRY_CHILD, cluster.child[start]));
        end else begin
          while (address < ADDRESSES && !cluster.child_valid[address] &&
                 leaf_valid[address] == leaf_valid[start] &&
                 (!leaf_valid[start] || leaf[address] == leaf[start])) begin
            address++;
          end
          if (leaf_valid[start]) begin
            entries.push_back(make_entry(start, ENTRY_LEAF, leaf[start]));
          end else if (start != 0) begin
            entries.push_back(make_entry(start, ENTRY_NO_MATCH, PAYLOAD_W'($urandom)));
          end
        end
      end
    endfunction

    function int unsigned entry_count(kl_walk_cluster cluster);
      walk_entry_t entries[$];
      build_runs(cluster, entries);
      return entries.size();
    endfunction

    // an attached leaf and its child become one child with leaf, the leaf kept aside
    static function void fold_attached(ref walk_entry_t entries[$], ref walk_leaf_t leaves[$],
                                       ref bit has_leaf[$]);
      walk_entry_t folded[$];
      leaves.delete();
      has_leaf.delete();
      for (int unsigned i = 0; i < entries.size(); i++) begin
        if (entries[i].kind == ENTRY_ATTACHED && i + 1 < entries.size()) begin
          walk_entry_t child;
          child = entries[i+1];
          child.kind = ENTRY_CHILD_LEAF;
          folded.push_back(child);
          leaves.push_back(walk_leaf_t'(entries[i].payload));
          has_leaf.push_back(1'b1);
          i++;
        end else begin
          folded.push_back(entries[i]);
          leaves.push_back('0);
          has_leaf.push_back(1'b0);
        end
      end
      entries = folded;
    endfunction

    // run lines of a fence node, never parting an attached leaf from its child
    static function void split(ref walk_entry_t entries[$], input int unsigned per_line,
                               ref int unsigned starts[$]);
      int unsigned index;
      starts.delete();
      index = 0;
      while (index < entries.size()) begin
        int unsigned stop;
        stop = index + per_line;
        if (stop > entries.size()) stop = entries.size();
        if (stop < entries.size() && entries[stop-1].kind == ENTRY_ATTACHED) stop--;
        starts.push_back(index);
        index = stop;
      end
    endfunction

    function bit take_quarters(int unsigned count, ref line_write_t writes[$],
                               output int unsigned line, output int unsigned quarter);
      int unsigned choices[$];
      for (int unsigned q = 0; q < QUARTERS; q += count) begin
        if (shared_line >= 0 && ((shared_used >> q) & ((1 << count) - 1)) == 0)
          choices.push_back(q);
      end
      if (choices.size() == 0) begin
        line_write_t write;
        if (free_run_lines() == 0) return 1'b0;
        shared_line = int'(take_run_line());
        shared_used = '0;
        write = '{memory: MEMORY_RUN, line: shared_line, data: '0, mask: '1, poison: '0};
        // the last entry of a quarter often looks attached to a child at boundary 0 beside it
        for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
          write.data[i*WALK_ENTRY_W+:WALK_ENTRY_W] =
              (i % ENTRIES_PER_QUARTER == ENTRIES_PER_QUARTER - 1 && $urandom_range(1, 0) == 0) ?
              make_entry(0, ENTRY_ATTACHED, PAYLOAD_W'($urandom)) : decoy();
        end
        writes.push_back(write);
        for (int unsigned q = 0; q < QUARTERS; q += count) choices.push_back(q);
      end
      line = int'(shared_line);
      quarter = choices[$urandom_range(choices.size()-1, 0)];
      shared_used |= quarter_mask_t'(((1 << count) - 1) << quarter);
      return 1'b1;
    endfunction

    // null when the cluster does not fit the format or the memories are full
    function kl_walk_node encode(kl_walk_cluster cluster, node_format_e smallest,
                                 int unsigned per_line, ref line_write_t writes[$]);
      kl_walk_node node;
      walk_entry_t runs[$];
      walk_entry_t header;
      int unsigned count;
      node_format_e format;
      node = new;
      node.cluster = cluster;
      build_runs(cluster, runs);
      node.entries = runs;
      count = runs.size() + (cluster.header_valid ? 1 : 0);
      if (count <= 4) format = FORMAT_QUARTER;
      else if (count <= 8) format = FORMAT_HALF;
      else if (count <= ENTRIES_PER_LINE) format = FORMAT_LINE;
      else format = FORMAT_FENCE;
      if (smallest > format) format = smallest;
      node.pointer.format = format;
      node.pointer.quarter = '0;
      header =
          make_entry(0, ENTRY_HEADER, walk_leaf_t'{result: cluster.header_result, rel_length: 0});

      if (format == FORMAT_FENCE) begin
        int unsigned starts[$];
        walk_fence_line_t fence;
        line_write_t write;
        walk_leaf_t run_leaf[$];
        bit run_has_leaf[$];
        if (leaf_mode) fold_attached(runs, run_leaf, run_has_leaf);
        else
          foreach (runs[i]) begin
            run_leaf.push_back('0);
            run_has_leaf.push_back(1'b0);
          end
        node.entries = runs;
        if (runs.size() > MAX_ENTRIES || free_fence_lines() == 0) return null;
        split(runs,
              (stray_headers && per_line >= ENTRIES_PER_LINE) ? ENTRIES_PER_LINE - 1 : per_line,
              starts);
        if (starts.size() > MAX_RUN_LINES) return null;
        // a dry run of the line allocation, undone afterwards
        begin
          int unsigned saved_next;
          int unsigned saved_top;
          bit fits;
          saved_next = next_run;
          saved_top = leaf_top;
          fits = 1'b1;
          for (int unsigned j = 0; j < starts.size(); j++) begin
            int unsigned stop;
            bit any;
            stop = (j + 1 < starts.size()) ? starts[j+1] : runs.size();
            any  = 1'b0;
            for (int unsigned i = starts[j]; i < stop; i++) any |= run_has_leaf[i];
            if (any) begin
              if (free_leaf_lines() == 0) fits = 1'b0;
              else void'(take_leaf_line());
            end else begin
              if (free_run_lines() == 0) fits = 1'b0;
              else void'(take_run_line());
            end
          end
          next_run = saved_next;
          leaf_top = saved_top;
          if (!fits) return null;
        end
        fence = walk_fence_line_t'(random_line());
        fence.reserved = '0;
        fence.header.valid = cluster.header_valid;
        fence.header.leaf = '{result: cluster.header_result, rel_length: 0};
        for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) fence.entry[j].valid = 1'b0;
        node.pointer.line = LINE_W'(next_fence);
        next_fence++;
        for (int unsigned j = 0; j < starts.size(); j++) begin
          int unsigned stop;
          int unsigned shift;
          bit any;
          walk_entry_t slots[ENTRIES_PER_LINE];
          walk_leaf_t leaves[ENTRIES_PER_LINE];
          line_write_t leaf_write;
          stop  = (j + 1 < starts.size()) ? starts[j+1] : runs.size();
          shift = stray_headers ? 1 : 0;
          any   = 1'b0;
          for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
            slots[i]  = filler();
            leaves[i] = walk_leaf_t'($urandom);
          end
          if (stray_headers) begin
            slots[0] = make_entry(runs[starts[j]].boundary, ENTRY_HEADER, PAYLOAD_W'($urandom));
          end
          for (int unsigned i = starts[j]; i < stop; i++) begin
            slots[i-starts[j]+shift] = runs[i];
            if (run_has_leaf[i]) begin
              leaves[i-starts[j]+shift] = run_leaf[i];
              any = 1'b1;
            end
          end
          write = '{memory: MEMORY_RUN, line: 0, data: '0, mask: '1, poison: '0};
          write.line = any ? take_leaf_line() : take_run_line();
          for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
            write.data[i*WALK_ENTRY_W+:WALK_ENTRY_W] = slots[i];
            node.line_entry.push_back(slots[i]);
          end
          writes.push_back(write);
          if (any) begin
            leaf_write = '{
                memory: MEMORY_LEAF,
                line: write.line,
                data: '0,
                mask: '1,
                poison: '0
            };
            for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
              leaf_write.data[i*LEAF_BITS+:LEAF_BITS] = leaves[i];
            end
            writes.push_back(leaf_write);
          end
          node.run_line.push_back(write.line);
          node.run_first.push_back(runs[starts[j]].boundary);
          fence.entry[j] = '{
              valid: 1'b1,
              boundary: runs[starts[j]].boundary,
              line: LINE_W'(write.line)
          };
        end
        write = '{
            memory: MEMORY_FENCE,
            line: node.pointer.line,
            data: '0,
            mask: '1,
            poison: '0
        };
        write.data = line_t'(fence);
        writes.push_back(write);
        return node;
      end

      begin
        walk_entry_t image[$];
        line_write_t write;
        int unsigned line;
        int unsigned quarter;
        int unsigned slots;
        slots = (format == FORMAT_QUARTER) ? 4 : (format == FORMAT_HALF) ? 8 : ENTRIES_PER_LINE;
        if (count > slots) return null;
        if (cluster.header_valid) image.push_back(header);
        foreach (runs[i]) image.push_back(runs[i]);
        while (image.size() < slots) image.push_back(filler());
        if (format == FORMAT_LINE) begin
          if (free_run_lines() == 0) return null;
          line = take_run_line();
          quarter = 0;
        end else if (!take_quarters(slots / ENTRIES_PER_QUARTER, writes, line, quarter)) begin
          return null;
        end
        write = '{memory: MEMORY_RUN, line: line, data: '0, mask: '0, poison: '0};
        for (int unsigned i = 0; i < slots; i++) begin
          write.data[(quarter*ENTRIES_PER_QUARTER+i)*WALK_ENTRY_W+:WALK_ENTRY_W] = image[i];
        end
        write.mask = quarter_mask_t'(((1 << (slots / ENTRIES_PER_QUARTER)) - 1) << quarter);
        writes.push_back(write);
        node.pointer.line = LINE_W'(line);
        node.pointer.quarter = 2'(quarter);
        node.run_line.push_back(line);
        return node;
      end
    endfunction
  endclass

  // cycle-indexed expectations and their comparison with the outputs
  class kl_walk_scoreboard;
    token_expect_t token[longint];
    event_expect_t events[MEMORIES][longint];
    port_expect_t ports[MEMORIES][longint];
    slot_read_expect_t reads[MEMORIES][longint];
    int unsigned memory_number[MEMORIES];
    int unsigned checks;
    int unsigned errors;
    int unsigned lookups;

    function new(int unsigned stage);
      memory_number[MEMORY_FENCE] = 8 + 2 * (stage - 1);
      memory_number[MEMORY_RUN]   = 9 + 2 * (stage - 1);
      memory_number[MEMORY_LEAF]  = 34 + (stage - 1);
    endfunction

    function void fail(longint cycle, string message);
      errors++;
      if (errors <= 20) $display("  mismatch at cycle %0d: %s", cycle, message);
    endfunction

    function void expect_event(longint cycle, memory_e memory, event_expect_t value);
      if (events[memory].exists(cycle)) begin
        fail(cycle, $sformatf("testbench: two %s reads decoded at once", memory.name()));
      end
      events[memory][cycle] = value;
    endfunction

    function void expect_port(longint cycle, memory_e memory, port_expect_t value);
      if (ports[memory].exists(cycle)) begin
        fail(cycle, $sformatf("testbench: two %s accesses in one cycle", memory.name()));
      end
      ports[memory][cycle] = value;
    endfunction

    // a reset drops everything still in flight
    function void drop_after(longint cycle);
      longint keys[$];
      foreach (token[c]) if (c > cycle) keys.push_back(c);
      foreach (keys[i]) token.delete(keys[i]);
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        keys.delete();
        foreach (events[m][c]) if (c > cycle) keys.push_back(c);
        foreach (keys[i]) events[m].delete(keys[i]);
        keys.delete();
        if (m != MEMORY_FENCE) begin
          foreach (ports[m][c]) if (c > cycle) keys.push_back(c);
          foreach (keys[i]) ports[m].delete(keys[i]);
        end
        keys.delete();
        foreach (reads[m][c]) if (c > cycle) keys.push_back(c);
        foreach (keys[i]) reads[m].delete(keys[i]);
      end
    endfunction

    static function string describe(walk_token_t token);
      return $sformatf(
          "valid %0d active %0d ecc %0d best %0d/%h/%0d node %h",
          token.lookup.valid,
          token.walk_active,
          token.ecc_error,
          token.best.valid,
          token.best.result,
          token.best.length,
          token.node
      );
    endfunction

    function void check_token(longint cycle, walk_token_t actual);
      token_expect_t expected;
      walk_token_t want;
      bit same;
      checks++;
      if (!token.exists(cycle)) begin
        if (actual.lookup.valid) fail(cycle, "token valid without a token sent");
        return;
      end
      expected = token[cycle];
      token.delete(cycle);
      want = expected.token;
      case (expected.check)
        CHECK_INVALID: same = !actual.lookup.valid;
        CHECK_EXACT:   same = actual == want;
        CHECK_LOOKUP: begin
          same = actual.lookup == want.lookup && actual.miss_action == want.miss_action &&
              actual.best == want.best && actual.walk_active == want.walk_active &&
              actual.ecc_error == want.ecc_error;
          if (want.walk_active) same &= actual.node == want.node;
          lookups++;
        end
        default: begin
          same = actual.lookup == want.lookup && actual.miss_action == want.miss_action &&
              actual.walk_active == want.walk_active && actual.ecc_error == want.ecc_error;
          lookups++;
        end
      endcase
      if (!same) begin
        fail(cycle, $sformatf(
             "token (%s) got %s, want %s", expected.check.name(), describe(actual), describe(want)
             ));
      end
    endfunction

    function void check_event(longint cycle, memory_e memory, ecc_event_t actual);
      event_expect_t expected;
      bit present;
      checks++;
      present = events[memory].exists(cycle);
      if (present) expected = events[memory][cycle];
      events[memory].delete(cycle);
      if (!present) begin
        if (actual.corrected || actual.uncorrectable)
          fail(cycle, $sformatf("%s ecc event without a read", memory.name()));
        return;
      end
      if (actual.corrected != expected.corrected ||
          actual.uncorrectable != expected.uncorrectable ||
          ((expected.corrected || expected.uncorrectable) &&
           (actual.lookup != expected.lookup || actual.memory != 8'(memory_number[memory]) ||
            actual.line != 24'(expected.line)))) begin
        fail(cycle, $sformatf(
             "%s ecc event got lookup %0d %0d/%0d memory %0d line %0d",
             memory.name(),
             actual.lookup,
             actual.corrected,
             actual.uncorrectable,
             actual.memory,
             actual.line
             ));
        fail(cycle, $sformatf(
             "%s ecc event want lookup %0d %0d/%0d memory %0d line %0d",
             memory.name(),
             expected.lookup,
             expected.corrected,
             expected.uncorrectable,
             memory_number[memory],
             expected.line
             ));
      end
    endfunction

    function void check_slot_read(longint cycle, memory_e memory, bit rvalid, line_t rdata,
                                  quarter_mask_t rerror);
      slot_read_expect_t expected;
      bit present;
      checks++;
      present = reads[memory].exists(cycle);
      if (present) expected = reads[memory][cycle];
      reads[memory].delete(cycle);
      if (rvalid != present) begin
        fail(cycle, $sformatf("%s slot rvalid %0d, want %0d", memory.name(), rvalid, present));
      end else if (present) begin
        if (rerror != expected.rerror) begin
          fail(cycle, $sformatf("%s slot rerror %b, want %b", memory.name(), rerror, expected.rerror
               ));
        end
        for (int unsigned q = 0; q < QUARTERS; q++) begin
          bit differs;
          differs = 1'b0;
          for (int unsigned b = 0; b < word_width(memory); b++) begin
            if (rdata[q*word_width(memory)+b] != expected.data[q*word_width(memory)+b])
              differs = 1'b1;
          end
          if (!expected.rerror[q] && differs) begin
            fail(cycle, $sformatf("%s slot rdata word %0d differs", memory.name(), q));
          end
        end
      end
    endfunction

    function void check_port(longint cycle, memory_e memory, bit en, bit we, int unsigned addr);
      port_expect_t expected;
      bit present;
      checks++;
      present = ports[memory].exists(cycle);
      if (present) expected = ports[memory][cycle];
      ports[memory].delete(cycle);
      if (en != present) begin
        fail(cycle, $sformatf(
             "%s ram enable %0d, want %0d (addr %0d)", memory.name(), en, present, addr));
      end else if (present && (we != expected.write || addr != expected.addr)) begin
        fail(cycle, $sformatf("%s ram access we %0d addr %0d", memory.name(), we, addr));
        fail(cycle, $sformatf(
             "%s ram access want we %0d addr %0d", memory.name(), expected.write, expected.addr));
      end
    endfunction

    // expectations that should have been observed by now
    function int unsigned overdue(longint cycle);
      int unsigned count;
      count = 0;
      foreach (token[c]) if (c <= cycle) count++;
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        foreach (events[m][c]) if (c <= cycle) count++;
        foreach (ports[m][c]) if (c <= cycle) count++;
        foreach (reads[m][c]) if (c <= cycle) count++;
      end
      return count;
    endfunction
  endclass

  // drives one cycle at a time and predicts every observable effect of what it drives
  class kl_walk_env;
    virtual kl_walk_stage_if vif;
    kl_walk_memory memory;
    kl_walk_encoder encoder;
    kl_walk_scoreboard scoreboard;
    int unsigned stage;
    int unsigned fence_lines;
    int unsigned run_lines;
    int unsigned leaf_lines;
    longint cycle;
    int unsigned slot_start;
    bit [SLOT_W-1:0] fence_write_slot;
    bit [SLOT_W-1:0] run_write_slot;
    bit rst_n;
    bit init_active;
    int unsigned init_index;
    kl_walk_node nodes[bit [NODE_PTR_W-1:0]];
    kl_walk_node pool[$];

    function new(virtual kl_walk_stage_if vif, kl_walk_backdoor backdoor, int unsigned stage,
                 int unsigned fence_lines, int unsigned run_lines, int unsigned leaf_lines);
      this.vif = vif;
      this.stage = stage;
      this.fence_lines = fence_lines;
      this.run_lines = run_lines;
      this.leaf_lines = leaf_lines;
      memory = new(backdoor);
      encoder = new(fence_lines, run_lines, leaf_lines);
      scoreboard = new(stage);
      cycle = 0;
      slot_start = $urandom_range(15, 0);
      // write slot of a memory sampled d edges after admission is (15 + d) mod 16
      fence_write_slot = SLOT_W'((15 + 3 + 4 * stage) % 16);
      run_write_slot = SLOT_W'((15 + 5 + 4 * stage) % 16);
      rst_n = 1'b0;
      init_active = 1'b0;
      init_index = 0;
    endfunction

    function bit [SLOT_W-1:0] slot_of(longint at);
      return SLOT_W'(longint'(slot_start) + at);
    endfunction

    function bit fence_slot_next();
      return slot_of(cycle + 1) == fence_write_slot;
    endfunction

    function bit run_slot_next();
      return slot_of(cycle + 1) == run_write_slot;
    endfunction

    static function slot_op_t no_op();
      return '{valid: 1'b0, write: 1'b0, addr: 0, wdata: '0, wmask: '0, poison: '0};
    endfunction

    static function slot_op_t slot_read(int unsigned line);
      slot_op_t op;
      op = no_op();
      op.valid = 1'b1;
      op.addr = line;
      return op;
    endfunction

    static function slot_op_t slot_write(line_write_t write);
      slot_op_t op;
      op = slot_read(write.line);
      op.write = 1'b1;
      op.wdata = write.data;
      op.wmask = write.mask;
      op.poison = write.poison;
      return op;
    endfunction

    static function walk_token_t random_token();
      walk_token_t token;
      token = walk_token_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      token.miss_action = action_e'($urandom_range(2, 0));
      if (token.node.format == FORMAT_HALF) token.node.quarter[0] = 1'b0;
      return token;
    endfunction

    static function walk_token_t bubble();
      walk_token_t token;
      token = random_token();
      token.lookup.valid = 1'b0;
      return token;
    endfunction

    static function int unsigned key_byte(walk_token_t token, int unsigned base);
      return int'((token.lookup.key >> (ADDR_W - STRIDE_BITS - base)) & 8'hff);
    endfunction

    function walk_token_t lookup_token(kl_walk_node node, int unsigned key);
      walk_token_t token;
      int unsigned shift;
      token = random_token();
      shift = ADDR_W - STRIDE_BITS - node.cluster.base();
      token.lookup.valid = 1'b1;
      token.lookup.pass = node.cluster.second_pass;
      token.lookup.key &= ~(ADDR_W'(8'hff) << shift);
      token.lookup.key |= ADDR_W'(key) << shift;
      token.best.valid = $urandom_range(1, 0);
      token.walk_active = 1'b1;
      token.ecc_error = 1'b0;
      token.node = node.pointer;
      return token;
    endfunction

    function void add_node(kl_walk_node node);
      nodes[node.pointer] = node;
      pool.push_back(node);
    endfunction

    function void forget_nodes();
      nodes.delete();
      pool.delete();
      encoder.restart();
    endfunction

    // encode and load through the backdoor
    function kl_walk_node place(kl_walk_cluster cluster, node_format_e smallest,
                                int unsigned per_line);
      line_write_t writes[$];
      kl_walk_node node;
      node = encoder.encode(cluster, smallest, per_line, writes);
      if (node == null) node = encoder.encode(cluster, smallest, ENTRIES_PER_LINE, writes);
      if (node == null) return null;
      foreach (writes[i]) memory.load(writes[i]);
      add_node(node);
      return node;
    endfunction

    // a lookup reports the words it uses, a slot read every word
    function event_expect_t line_event(memory_e which, int unsigned line, bit lookup,
                                       quarter_mask_t words = '1);
      event_expect_t value;
      value.lookup = lookup;
      value.corrected = (memory.corrected_words(which, line) & words) != '0;
      value.uncorrectable = (memory.uncorrectable_words(which, line) & words) != '0;
      value.line = line;
      return value;
    endfunction

    function void predict_token(walk_token_t token);
      token_expect_t expected;
      kl_walk_node node;
      int unsigned key;
      int run_line;
      best_match_t best;
      bit walk_on;
      node_ptr_t next;
      expected.token = token;
      if (!token.lookup.valid) begin
        expected.check = CHECK_INVALID;
        scoreboard.token[cycle+4] = expected;
        return;
      end
      if (!token.walk_active || token.ecc_error) begin
        expected.check = CHECK_EXACT;
        scoreboard.token[cycle+4] = expected;
        return;
      end
      if (!nodes.exists(token.node)) begin
        scoreboard.fail(cycle, "testbench: lookup of a node that was never placed");
        return;
      end
      node = nodes[token.node];
      key = key_byte(token, node.cluster.base());
      expected.check = CHECK_LOOKUP;
      expected.token.walk_active = 1'b0;
      run_line = -1;
      if (node.pointer.format == FORMAT_FENCE) begin
        int unsigned   fence_line;
        event_expect_t fence_event;
        fence_line = node.pointer.line;
        scoreboard.expect_port(cycle, MEMORY_FENCE, port_access(1'b0, fence_line));
        fence_event = line_event(MEMORY_FENCE, fence_line, 1'b1);
        scoreboard.expect_event(cycle + 2, MEMORY_FENCE, fence_event);
        if (memory.uncorrectable_words(MEMORY_FENCE, fence_line) != '0) begin
          expected.check = CHECK_ERROR;
          expected.token.ecc_error = 1'b1;
          scoreboard.token[cycle+4] = expected;
          return;
        end
        foreach (node.run_first[j]) if (node.run_first[j] <= key) run_line = int'(node.run_line[j]);
      end else begin
        run_line = int'(node.pointer.line);
      end
      if (run_line >= 0) begin
        scoreboard.expect_port(cycle + 2, MEMORY_RUN, port_access(1'b0, run_line));
        scoreboard.expect_event(cycle + 4, MEMORY_RUN, line_event(
                                MEMORY_RUN, run_line, 1'b1, node.used_quarters()));
        if (run_line < int'(leaf_lines)) begin
          scoreboard.expect_port(cycle + 2, MEMORY_LEAF, port_access(1'b0, run_line));
        end
        if ((memory.uncorrectable_words(MEMORY_RUN, run_line) & node.used_quarters()) != '0) begin
          expected.check = CHECK_ERROR;
          expected.token.ecc_error = 1'b1;
          scoreboard.token[cycle+4] = expected;
          return;
        end
      end

      // a child with leaf reports and checks only the leaf word it uses
      if (run_line >= 0 && node.pointer.format == FORMAT_FENCE) begin
        int selected;
        int line_index;
        selected   = -1;
        line_index = -1;
        foreach (node.run_line[j]) if (node.run_line[j] == run_line) line_index = j;
        for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
          walk_entry_t entry;
          entry = node.line_entry[line_index*ENTRIES_PER_LINE+i];
          if ((entry.kind == ENTRY_NO_MATCH || entry.kind == ENTRY_LEAF ||
               entry.kind == ENTRY_CHILD || entry.kind == ENTRY_CHILD_LEAF) &&
              entry.boundary <= key) begin
            selected = int'(i);
          end
        end
        if (selected >= 0 &&
            node.line_entry[line_index*ENTRIES_PER_LINE+selected].kind == ENTRY_CHILD_LEAF) begin
          event_expect_t value;
          int unsigned   word;
          word = selected / ENTRIES_PER_QUARTER;
          if (run_line >= int'(leaf_lines)) begin
            scoreboard.fail(cycle, "testbench: child with leaf outside the leaf-backed lines");
          end
          value.lookup = 1'b1;
          value.corrected = memory.corrected_words(MEMORY_LEAF, run_line) [word];
          value.uncorrectable = memory.uncorrectable_words(MEMORY_LEAF, run_line) [word];
          value.line = run_line;
          scoreboard.expect_event(cycle + 4, MEMORY_LEAF, value);
          if (value.uncorrectable) begin
            expected.check = CHECK_ERROR;
            expected.token.ecc_error = 1'b1;
            scoreboard.token[cycle+4] = expected;
            return;
          end
        end
      end
      node.cluster.predict(STRIDE_BITS'(key), token.best, best, walk_on, next);
      if (run_line < 0 && walk_on)
        scoreboard.fail(cycle, "testbench: child below the first run line");
      expected.token.best = best;
      expected.token.walk_active = walk_on;
      if (walk_on) expected.token.node = next;
      scoreboard.token[cycle+4] = expected;
    endfunction

    function void predict_slot(memory_e which, slot_op_t op);
      if (!op.valid) return;
      scoreboard.expect_port(cycle, which, port_access(op.write, op.addr));
      if (op.write) begin
        line_write_t write;
        write = '{
            memory: which,
            line: op.addr,
            data: op.wdata,
            mask: op.wmask,
            poison: op.poison
        };
        memory.apply(write);
      end else begin
        slot_read_expect_t read;
        read.data = memory.read(which, op.addr);
        read.rerror = memory.uncorrectable_words(which, op.addr);
        scoreboard.reads[which][cycle+2] = read;
        scoreboard.expect_event(cycle + 2, which, line_event(which, op.addr, 1'b0));
      end
    endfunction

    function void check_outputs();
      scoreboard.check_token(cycle, vif.token_out);
      scoreboard.check_event(cycle, MEMORY_FENCE, vif.ecc[0]);
      scoreboard.check_event(cycle, MEMORY_RUN, vif.ecc[1]);
      scoreboard.check_event(cycle, MEMORY_LEAF, vif.ecc[2]);
      scoreboard.check_slot_read(cycle, MEMORY_FENCE, vif.fence_slot_rvalid, vif.fence_slot_rdata,
                                 vif.fence_slot_rerror);
      scoreboard.check_slot_read(cycle, MEMORY_RUN, vif.run_slot_rvalid, vif.run_slot_rdata,
                                 vif.run_slot_rerror);
      scoreboard.check_slot_read(cycle, MEMORY_LEAF, vif.leaf_slot_rvalid,
                                 line_t'(vif.leaf_slot_rdata), vif.leaf_slot_rerror);
    endfunction

    function void check_ports();
      scoreboard.check_port(cycle, MEMORY_FENCE, vif.fence_ram_en, vif.fence_ram_we,
                            int'(vif.fence_ram_addr));
      scoreboard.check_port(cycle, MEMORY_RUN, vif.run_ram_en, vif.run_ram_we,
                            int'(vif.run_ram_addr));
      scoreboard.check_port(cycle, MEMORY_LEAF, vif.leaf_ram_en, vif.leaf_ram_we,
                            int'(vif.leaf_ram_addr));
    endfunction

    // one cycle: check what is due, drive, predict, then check the ram ports
    task automatic step(walk_token_t token, slot_op_t fence_op, slot_op_t run_op);
      step_leaf(token, fence_op, run_op, no_op());
    endtask

    task automatic step_leaf(walk_token_t token, slot_op_t fence_op, slot_op_t run_op,
                             slot_op_t leaf_op);
      bit [SLOT_W-1:0] slot;
      @(negedge vif.clk);
      cycle++;
      slot = slot_of(cycle);
      check_outputs();
      if (token.lookup.valid && slot == fence_write_slot) begin
        scoreboard.fail(cycle, "testbench: lookup in the write slot");
      end
      if ((fence_op.valid && slot != fence_write_slot) ||
          ((run_op.valid || leaf_op.valid) && slot != run_write_slot)) begin
        scoreboard.fail(cycle, "testbench: slot access outside the write slot");
      end
      vif.rst_n = rst_n;
      vif.slot = slot;
      vif.init_active = init_active;
      vif.init_index = INIT_INDEX_W'(init_index);
      vif.token_in = token;
      vif.fence_slot_valid = fence_op.valid;
      vif.fence_slot_write = fence_op.write;
      vif.fence_slot_addr = LINE_W'(fence_op.addr);
      vif.fence_slot_wdata = fence_op.wdata;
      vif.fence_slot_wmask = fence_op.wmask;
      vif.fence_slot_poison = fence_op.poison;
      vif.run_slot_valid = run_op.valid;
      vif.run_slot_write = run_op.write;
      vif.run_slot_addr = LINE_W'(run_op.addr);
      vif.run_slot_wdata = run_op.wdata;
      vif.run_slot_wmask = run_op.wmask;
      vif.run_slot_poison = run_op.poison;
      vif.leaf_slot_valid = leaf_op.valid;
      vif.leaf_slot_write = leaf_op.write;
      vif.leaf_slot_addr = LINE_W'(leaf_op.addr);
      vif.leaf_slot_wdata = leaf_op.wdata[LEAF_DATA_W-1:0];
      vif.leaf_slot_wmask = leaf_op.wmask;
      vif.leaf_slot_poison = leaf_op.poison;
      if (init_active) begin
        if (init_index < fence_lines) begin
          scoreboard.expect_port(cycle, MEMORY_FENCE, port_access(1'b1, init_index));
        end
        if (init_index < run_lines) begin
          scoreboard.expect_port(cycle, MEMORY_RUN, port_access(1'b1, init_index));
        end
        if (init_index < leaf_lines) begin
          scoreboard.expect_port(cycle, MEMORY_LEAF, port_access(1'b1, init_index));
        end
      end
      predict_token(token);
      predict_slot(MEMORY_FENCE, fence_op);
      predict_slot(MEMORY_RUN, run_op);
      predict_slot(MEMORY_LEAF, leaf_op);
      #1;
      check_ports();
    endtask

    task automatic idle(int unsigned cycles);
      repeat (cycles) step(bubble(), no_op(), no_op());
    endtask

    // a lookup in the next cycle that may carry one
    task automatic lookup(walk_token_t token);
      while (fence_slot_next()) step(bubble(), no_op(), no_op());
      step(token, no_op(), no_op());
    endtask

    task automatic drain();
      idle(8);
    endtask

    // reset sampled at the end of the next cycles, then the cycle after is a normal one
    task automatic reset(int unsigned cycles);
      rst_n = 1'b0;
      step(bubble(), no_op(), no_op());
      scoreboard.drop_after(cycle);
      if (cycles > 1) idle(cycles - 1);
      rst_n = 1'b1;
    endtask

    task automatic init_pass();
      int unsigned deepest;
      // the block's deepest memory is deeper than both of this stage's
      deepest = ((fence_lines > run_lines) ? fence_lines : run_lines) + 5;
      init_active = 1'b1;
      for (int unsigned index = 0; index < deepest; index++) begin
        init_index = index;
        step(bubble(), no_op(), no_op());
      end
      init_active = 1'b0;
      init_index  = 0;
      step(bubble(), no_op(), no_op());
      memory.clear();
    endtask
  endclass

  // directed and random tests
  class kl_walk_test;
    kl_walk_env env;
    kl_walk_backdoor backdoor;
    int unsigned stage;
    int unsigned passed;
    int unsigned failed;
    string name;
    int unsigned errors_before;
    int unsigned checks_before;
    int unsigned lookups_before;

    function new(virtual kl_walk_stage_if vif, kl_walk_backdoor backdoor, int unsigned stage,
                 int unsigned fence_lines, int unsigned run_lines, int unsigned leaf_lines);
      this.backdoor = backdoor;
      this.stage = stage;
      env = new(vif, backdoor, stage, fence_lines, run_lines, leaf_lines);
      passed = 0;
      failed = 0;
    endfunction

    function void begin_test(string name);
      this.name = name;
      errors_before = env.scoreboard.errors;
      checks_before = env.scoreboard.checks;
      lookups_before = env.scoreboard.lookups;
    endfunction

    task automatic end_test();
      int unsigned errors;
      env.drain();
      if (env.scoreboard.overdue(env.cycle) != 0) begin
        env.scoreboard.fail(env.cycle, $sformatf(
                            "%0d expectations never observed", env.scoreboard.overdue(env.cycle)));
      end
      errors = env.scoreboard.errors - errors_before;
      if (errors == 0) passed++;
      else failed++;
      $display("%s %s: %0d lookups, %0d checks, %0d mismatches", errors == 0 ? "PASS" : "FAIL",
               name, env.scoreboard.lookups - lookups_before,
               env.scoreboard.checks - checks_before, errors);
    endtask

    // clusters
    function kl_walk_cluster random_cluster(int unsigned prefixes, int unsigned children,
                                            bit header, bit second_pass, int unsigned long_share);
      kl_walk_cluster cluster;
      cluster = new(stage, second_pass);
      repeat (prefixes) begin
        int unsigned length;
        length = ($urandom_range(99, 0) < long_share) ? STRIDE_BITS :
            $urandom_range(STRIDE_BITS, 1);
        cluster.add_prefix(length, $urandom_range(255, 0), random_result());
      end
      repeat (children) cluster.add_child($urandom_range(255, 0), random_pointer());
      if (header) cluster.set_header(random_result());
      return cluster;
    endfunction

    // a random cluster whose node has between low and high entries, header included
    function kl_walk_cluster sized_cluster(int unsigned low, int unsigned high, bit header,
                                           bit second_pass);
      kl_walk_cluster cluster;
      forever begin
        int unsigned count;
        int unsigned items;
        items = $urandom_range(high > 1 ? high / 2 + 1 : 1, 0);
        cluster = random_cluster(items, $urandom_range(items / 2 + 1, 0), header, second_pass,
                                 high > 16 ? 60 : 30);
        count = env.encoder.entry_count(cluster) + (header ? 1 : 0);
        if (count >= low && count <= high) return cluster;
      end
    endfunction

    function kl_walk_node place(kl_walk_cluster cluster, node_format_e smallest);
      kl_walk_node node;
      env.encoder.leaf_mode = $urandom_range(1, 0);
      node = env.place(cluster, smallest, $urandom_range(ENTRIES_PER_LINE, 2));
      if (node == null) env.scoreboard.fail(env.cycle, "testbench: node does not fit");
      return node;
    endfunction

    function kl_walk_node random_node(bit second_pass);
      node_format_e smallest;
      int unsigned size;
      bit header;
      kl_walk_node node;
      header = $urandom_range(2, 0) == 0;
      size = $urandom_range(3, 0);
      smallest = node_format_e'($urandom_range(3, 0) == 0 ? $urandom_range(3, 0) : 0);
      case (size)
        0: node = place(sized_cluster(1, 4, header, second_pass), smallest);
        1: node = place(sized_cluster(5, 8, header, second_pass), smallest);
        2: node = place(sized_cluster(9, 16, header, second_pass), smallest);
        default: node = place(sized_cluster(17, 160, header, second_pass), smallest);
      endcase
      return node;
    endfunction

    // every key of a node, with the incoming best match random
    task automatic sweep(kl_walk_node node);
      for (int unsigned key = 0; key < ADDRESSES; key++) env.lookup(env.lookup_token(node, key));
    endtask

    function int unsigned interesting_key(kl_walk_node node);
      int unsigned pick;
      pick = $urandom_range(3, 0);
      if (pick == 0 || node.entries.size() == 0) return $urandom_range(255, 0);
      if (pick == 1) return $urandom_range(1, 0) ? 0 : 255;
      begin
        int unsigned boundary;
        boundary = node.entries[$urandom_range(node.entries.size()-1, 0)].boundary;
        if (pick == 2 && boundary > 0) return boundary - 1;
        return boundary;
      end
    endfunction

    // tests
    task automatic test_init();
      image_t zero;
      int unsigned dirty;
      kl_walk_cluster empty;
      node_ptr_t pointers[$];
      begin_test("initialization");
      env.init_pass();
      zero  = kl_secded_model::encode_line(MEMORY_RUN, '0, '0);
      dirty = 0;
      for (int unsigned line = 0; line < env.fence_lines; line++) begin
        if (backdoor.read(MEMORY_FENCE, line) != zero) begin
          dirty++;
          $display("  fence line %0d not cleared", line);
        end
      end
      for (int unsigned line = 0; line < env.run_lines; line++) begin
        if (backdoor.read(MEMORY_RUN, line) != zero) begin
          dirty++;
          $display("  run line %0d not cleared", line);
        end
      end
      zero = kl_secded_model::encode_line(MEMORY_LEAF, '0, '0);
      for (int unsigned line = 0; line < env.leaf_lines; line++) begin
        if (backdoor.read(MEMORY_LEAF, line) != zero) begin
          dirty++;
          $display("  leaf line %0d not cleared", line);
        end
      end
      env.scoreboard.checks++;
      if (dirty != 0) env.scoreboard.fail(env.cycle, $sformatf("%0d lines not cleared", dirty));

      // an empty memory ends every walk and keeps the best match
      empty = new(stage, 1'b0);
      pointers.push_back('{format: FORMAT_FENCE, line: LINE_W'(env.fence_lines - 1), quarter: 0
                         });
      pointers.push_back('{format: FORMAT_LINE, line: LINE_W'(env.run_lines - 1), quarter: 0});
      pointers.push_back('{format: FORMAT_HALF, line: 0, quarter: 2});
      pointers.push_back('{format: FORMAT_QUARTER, line: 1, quarter: 3});
      foreach (pointers[i]) begin
        kl_walk_node node;
        node = new;
        node.cluster = empty;
        node.pointer = pointers[i];
        if (pointers[i].format != FORMAT_FENCE) node.run_line.push_back(pointers[i].line);
        env.add_node(node);
        repeat (32) env.lookup(env.lookup_token(node, $urandom_range(255, 0)));
      end
      end_test();
      env.forget_nodes();
    endtask

    task automatic test_formats();
      kl_walk_node node;
      bit [QUARTERS-1:0] seen_quarter;
      bit [1:0] seen_half;
      begin_test("formats");
      seen_quarter = '0;
      seen_half = '0;
      while (seen_quarter != '1) begin
        node = place(sized_cluster(1, 4, 1'b0, 1'b0), FORMAT_QUARTER);
        if (node.pointer.format != FORMAT_QUARTER || seen_quarter[node.pointer.quarter]) continue;
        seen_quarter[node.pointer.quarter] = 1'b1;
        sweep(node);
      end
      while (seen_half != '1) begin
        node = place(sized_cluster(5, 8, 1'b0, 1'b0), FORMAT_HALF);
        if (node.pointer.format != FORMAT_HALF || seen_half[node.pointer.quarter[1]]) continue;
        seen_half[node.pointer.quarter[1]] = 1'b1;
        sweep(node);
      end
      sweep(place(sized_cluster(9, 16, 1'b0, 1'b0), FORMAT_LINE));
      sweep(place(sized_cluster(3, 8, 1'b0, 1'b0), FORMAT_LINE));
      sweep(place(sized_cluster(17, 60, 1'b0, 1'b0), FORMAT_FENCE));
      sweep(place(sized_cluster(100, 200, 1'b0, 1'b0), FORMAT_FENCE));
      sweep(place(sized_cluster(2, 6, 1'b0, 1'b0), FORMAT_FENCE));
      end_test();
      env.forget_nodes();
    endtask

    task automatic test_headers();
      kl_walk_cluster cluster;
      begin_test("header entries");
      // header alone, then with runs, in every format
      cluster = new(stage, 1'b0);
      cluster.set_header(random_result());
      sweep(place(cluster, FORMAT_QUARTER));
      sweep(place(cluster, FORMAT_FENCE));
      sweep(place(sized_cluster(2, 4, 1'b1, 1'b0), FORMAT_QUARTER));
      sweep(place(sized_cluster(5, 8, 1'b1, 1'b0), FORMAT_HALF));
      sweep(place(sized_cluster(5, 8, 1'b1, 1'b0), FORMAT_HALF));
      sweep(place(sized_cluster(9, 16, 1'b1, 1'b0), FORMAT_LINE));
      sweep(place(sized_cluster(17, 80, 1'b1, 1'b0), FORMAT_FENCE));
      // a header kind inside a fence run line is not a header
      env.encoder.stray_headers = 1'b1;
      sweep(place(sized_cluster(17, 80, 1'b1, 1'b0), FORMAT_FENCE));
      sweep(place(sized_cluster(17, 80, 1'b0, 1'b0), FORMAT_FENCE));
      env.encoder.stray_headers = 1'b0;
      // the fence header also covers keys below the first fence entry
      cluster = new(stage, 1'b0);
      cluster.set_header(random_result());
      for (int unsigned a = 64; a < 256; a += 6)
        cluster.add_prefix(STRIDE_BITS, a, random_result());
      sweep(place(cluster, FORMAT_FENCE));
      end_test();
      env.forget_nodes();
    endtask

    task automatic test_attached();
      kl_walk_cluster cluster;
      begin_test("attached leaves");
      for (int unsigned format = 0; format < 4; format++) begin
        cluster = new(stage, 1'b0);
        cluster.add_prefix(2, 8'h40, random_result());
        cluster.add_child(8'h44, random_pointer());
        cluster.add_prefix(STRIDE_BITS, 8'h50, random_result());
        cluster.add_child(8'h50, random_pointer());
        if (format >= 1) cluster.add_child(8'h7f, random_pointer());
        if (format >= 2) begin
          cluster.add_prefix(4, 8'hc0, random_result());
          cluster.add_child(8'hc0, random_pointer());
          cluster.add_child(8'hcf, random_pointer());
          cluster.add_child(8'h10, random_pointer());
        end
        if (format == 3) begin
          for (int unsigned a = 8'hd0; a < 8'hf0; a += 3) begin
            cluster.add_child(a, random_pointer());
            if (a % 2 == 0) cluster.add_prefix(STRIDE_BITS, a, random_result());
          end
          cluster.add_prefix(3, 8'he0, random_result());
        end
        sweep(place(cluster, node_format_e'(format)));
      end
      // a child at boundary 0 in a quarter after another node's quarter
      repeat (24) begin
        cluster = new(stage, 1'b0);
        cluster.add_child(0, random_pointer());
        if ($urandom_range(1, 0) == 0) cluster.add_prefix(STRIDE_BITS, 8'h01, random_result());
        sweep(place(cluster, node_format_e'($urandom_range(1, 0))));
      end
      // attached pairs at every position of a fence node's run lines
      repeat (3) begin
        cluster = random_cluster(40, 40, 1'b1, 1'b0, 20);
        cluster.add_prefix(1, 8'h00, random_result());
        cluster.add_prefix(1, 8'h80, random_result());
        sweep(place(cluster, FORMAT_FENCE));
      end
      end_test();
      env.forget_nodes();
    endtask

    task automatic test_edges();
      kl_walk_cluster cluster;
      begin_test("boundaries 0 and 255, keys below the first boundary");
      cluster = new(stage, 1'b0);
      cluster.add_prefix(STRIDE_BITS, 0, random_result());
      cluster.add_prefix(STRIDE_BITS, 255, random_result());
      sweep(place(cluster, FORMAT_QUARTER));
      cluster = new(stage, 1'b0);
      cluster.add_prefix(1, 0, random_result());
      cluster.add_child(0, random_pointer());
      cluster.add_child(255, random_pointer());
      cluster.add_prefix(1, 128, random_result());
      sweep(place(cluster, FORMAT_HALF));
      cluster = new(stage, 1'b0);
      cluster.add_prefix(6, 100, random_result());
      cluster.add_prefix(STRIDE_BITS, 254, random_result());
      sweep(place(cluster, FORMAT_QUARTER));
      sweep(place(cluster, FORMAT_LINE));
      cluster = new(stage, 1'b0);
      cluster.add_child(255, random_pointer());
      sweep(place(cluster, FORMAT_QUARTER));
      cluster = new(stage, 1'b0);
      for (int unsigned a = 90; a < 256; a += 4)
        cluster.add_prefix(STRIDE_BITS, a, random_result());
      cluster.add_child(255, random_pointer());
      sweep(place(cluster, FORMAT_FENCE));
      cluster = new(stage, 1'b0);
      for (int unsigned a = 0; a < 256; a += 2) cluster.add_prefix(STRIDE_BITS, a, random_result());
      sweep(place(cluster, FORMAT_FENCE));
      end_test();
      env.forget_nodes();
    endtask

    task automatic test_second_pass();
      if (stage + 2 > NUM_WALK_STAGES) begin
        $display("NOTE second pass: stage %0d is not walked by a recirculated pass", stage);
        return;
      end
      begin_test("second pass");
      sweep(place(sized_cluster(1, 4, 1'b1, 1'b1), FORMAT_QUARTER));
      sweep(place(sized_cluster(5, 8, 1'b0, 1'b1), FORMAT_HALF));
      sweep(place(sized_cluster(9, 16, 1'b1, 1'b1), FORMAT_LINE));
      sweep(place(sized_cluster(17, 120, 1'b1, 1'b1), FORMAT_FENCE));
      end_test();
      env.forget_nodes();
    endtask

    task automatic test_passthrough();
      kl_walk_node node;
      begin_test("inactive tokens");
      repeat (6) void'(random_node(1'b0));
      repeat (800) begin
        walk_token_t token;
        node  = env.pool[$urandom_range(env.pool.size()-1, 0)];
        token = env.lookup_token(node, $urandom_range(255, 0));
        case ($urandom_range(
            4, 0
        ))
          0: token.lookup.valid = 1'b0;
          1: token.walk_active = 1'b0;
          2: token.ecc_error = 1'b1;
          3: begin
            token.walk_active = 1'b0;
            token.ecc_error   = 1'b1;
          end
          default: ;
        endcase
        env.lookup(token);
      end
      end_test();
      env.forget_nodes();
    endtask

    task automatic test_random(int unsigned tokens);
      int unsigned sent;
      begin_test($sformatf("random traffic, %0d tokens", tokens));
      repeat (48) void'(random_node(stage + 2 <= NUM_WALK_STAGES && $urandom_range(3, 0) == 0));
      begin
        int unsigned formats  [4];
        int unsigned attached;
        formats  = '{0, 0, 0, 0};
        attached = 0;
        foreach (env.pool[i]) begin
          formats[env.pool[i].pointer.format]++;
          foreach (env.pool[i].entries[j])
          attached += env.pool[i].entries[j].kind == ENTRY_ATTACHED;
        end
        $display("  nodes: %0d quarter, %0d half, %0d line, %0d fence, %0d attached leaves",
                 formats[0], formats[1], formats[2], formats[3], attached);
      end
      sent = 0;
      while (sent < tokens) begin
        walk_token_t token;
        kl_walk_node node;
        if (env.fence_slot_next() || $urandom_range(9, 0) == 0) begin
          env.step(env.bubble(), env.no_op(), env.no_op());
          continue;
        end
        node  = env.pool[$urandom_range(env.pool.size()-1, 0)];
        token = env.lookup_token(node, interesting_key(node));
        if ($urandom_range(19, 0) == 0) token.walk_active = 1'b0;
        env.step(token, env.no_op(), env.no_op());
        sent++;
      end
      end_test();
      env.forget_nodes();
    endtask

    task automatic sample (kl_walk_node node, int unsigned count);
      repeat (count) env.lookup(env.lookup_token(node, $urandom_range(255, 0)));
    endtask

    task automatic test_ecc();
      kl_walk_node quarter_node;
      kl_walk_node half_node;
      kl_walk_node line_node;
      kl_walk_node fence_node;
      int unsigned line;
      int unsigned other;
      begin_test("ecc errors");
      quarter_node = place(sized_cluster(2, 4, 1'b1, 1'b0), FORMAT_QUARTER);
      half_node = place(sized_cluster(5, 8, 1'b1, 1'b0), FORMAT_HALF);
      line_node = place(sized_cluster(9, 16, 1'b0, 1'b0), FORMAT_LINE);
      fence_node = place(sized_cluster(40, 120, 1'b1, 1'b0), FORMAT_FENCE);

      // quarter node: corrected and uncorrectable in its quarter, uncorrectable beside it
      line = quarter_node.pointer.line;
      other = (quarter_node.pointer.quarter + 1) % QUARTERS;
      env.memory.inject(MEMORY_RUN, line, quarter_node.pointer.quarter, 1);
      sample (quarter_node, 64);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);
      env.memory.inject(MEMORY_RUN, line, quarter_node.pointer.quarter, 2);
      sample (quarter_node, 64);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);
      env.memory.inject(MEMORY_RUN, line, other, 2);
      sample (quarter_node, 64);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);

      // half node: its second quarter, then a quarter outside it
      line = half_node.pointer.line;
      env.memory.inject(MEMORY_RUN, line, half_node.pointer.quarter + 1, 2);
      sample (half_node, 64);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);
      env.memory.inject(MEMORY_RUN, line, (half_node.pointer.quarter + 2) % QUARTERS, 2);
      env.memory.inject(MEMORY_RUN, line, (half_node.pointer.quarter + 3) % QUARTERS, 1);
      sample (half_node, 64);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);

      // line node
      line = line_node.pointer.line;
      env.memory.inject(MEMORY_RUN, line, $urandom_range(3, 0), 1);
      sample (line_node, 64);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);
      env.memory.inject(MEMORY_RUN, line, $urandom_range(3, 0), 2);
      sample (line_node, 64);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);

      // fence node: fence line corrected and uncorrectable, then one of its run lines
      line = fence_node.pointer.line;
      env.memory.inject(MEMORY_FENCE, line, $urandom_range(3, 0), 1);
      sweep(fence_node);
      env.drain();
      env.memory.restore(MEMORY_FENCE, line);
      env.memory.inject(MEMORY_FENCE, line, $urandom_range(3, 0), 2);
      sample (fence_node, 64);
      env.drain();
      env.memory.restore(MEMORY_FENCE, line);
      line = fence_node.run_line[$urandom_range(fence_node.run_line.size()-1, 0)];
      env.memory.inject(MEMORY_RUN, line, $urandom_range(3, 0), 2);
      sweep(fence_node);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);
      line = fence_node.run_line[$urandom_range(fence_node.run_line.size()-1, 0)];
      env.memory.inject(MEMORY_RUN, line, $urandom_range(3, 0), 1);
      sweep(fence_node);
      env.drain();
      env.memory.restore(MEMORY_RUN, line);
      end_test();
      env.forget_nodes();
    endtask

    // a fence node in leaf mode over whole run lines
    function kl_walk_node place_dense(kl_walk_cluster cluster);
      kl_walk_node node;
      env.encoder.leaf_mode = 1'b1;
      node = env.place(cluster, FORMAT_QUARTER, ENTRIES_PER_LINE);
      if (node == null) env.scoreboard.fail(env.cycle, "testbench: dense node does not fit");
      return node;
    endfunction

    function void expect_entries(kl_walk_node node, node_format_e format, int unsigned count,
                                 int unsigned child_leaves);
      int unsigned seen;
      seen = 0;
      foreach (node.entries[i]) seen += node.entries[i].kind == ENTRY_CHILD_LEAF;
      env.scoreboard.checks++;
      if (node.pointer.format != format || node.entries.size() != count || seen != child_leaves) begin
        env.scoreboard.fail(env.cycle, $sformatf(
                            "testbench: node of format %0d with %0d entries and %0d children with leaf",
                            node.pointer.format,
                            node.entries.size(),
                            seen
                            ));
      end
    endfunction

    // clusters that fill a node: 255 and 256 runs, children with a covering match everywhere,
    // and the packings on both sides of 16 entries
    task automatic test_dense();
      kl_walk_cluster cluster;
      kl_walk_node node;
      int unsigned child;
      begin_test("dense clusters");

      // 255 distinct full-length runs beside one address with a child and a length-1 match
      child   = $urandom_range(255, 0);
      cluster = new(stage, 1'b0);
      cluster.add_prefix(1, child, random_result());
      cluster.add_child(child, random_pointer());
      for (int unsigned a = 0; a < ADDRESSES; a++) begin
        if (a != child) cluster.add_prefix(STRIDE_BITS, a, random_result());
      end
      node = place_dense(cluster);
      expect_entries(node, FORMAT_FENCE, 256, 1);
      sweep(node);
      repeat (3) sweep(node);

      // 256 full-length runs of alternating results under a header
      begin
        result_t even;
        result_t odd;
        even = random_result();
        odd  = random_result();
        if (odd == even) odd = ~even;
        cluster = new(stage, 1'b0);
        cluster.set_header(random_result());
        for (int unsigned a = 0; a < ADDRESSES; a++) begin
          cluster.add_prefix(STRIDE_BITS, a, (a % 2 == 0) ? even : odd);
        end
        node = place_dense(cluster);
        expect_entries(node, FORMAT_FENCE, 256, 0);
        sweep(node);
      end

      // every address a child with a covering match, under a header, with full-length
      // prefixes over some of the children
      cluster = new(stage, 1'b0);
      cluster.set_header(random_result());
      cluster.add_prefix(1, 8'h00, random_result());
      cluster.add_prefix(1, 8'h80, random_result());
      for (int unsigned length = 2; length < STRIDE_BITS; length++) begin
        repeat (4) cluster.add_prefix(length, $urandom_range(255, 0), random_result());
      end
      for (int unsigned a = 0; a < ADDRESSES; a++) begin
        cluster.add_child(a, random_pointer());
        if ($urandom_range(3, 0) == 0) cluster.add_prefix(STRIDE_BITS, a, random_result());
      end
      node = place_dense(cluster);
      expect_entries(node, FORMAT_FENCE, 256, 256);
      sweep(node);

      // 255 runs, one of them a child with a covering match
      cluster = new(stage, 1'b0);
      cluster.add_prefix(2, 8'h40, random_result());
      cluster.add_child(8'h41, random_pointer());
      for (int unsigned a = 1; a < ADDRESSES; a++) begin
        if (a >= 8'h40 && a < 8'h80) continue;
        cluster.add_prefix(STRIDE_BITS, a, random_result());
      end
      for (int unsigned a = 8'h42; a < 8'h80; a++)
        cluster.add_prefix(STRIDE_BITS, a, random_result());
      node = place_dense(cluster);
      expect_entries(node, FORMAT_FENCE, 255, 1);
      sweep(node);

      // 16 runs give a line node, 16 runs and a header or 17 runs a fence node
      for (int unsigned extra = 0; extra < 3; extra++) begin
        cluster = new(stage, 1'b0);
        for (int unsigned block = (extra == 2) ? 1 : 0; block < 16; block++) begin
          cluster.add_prefix(4, 16 * block, random_result());
        end
        if (extra == 2) begin
          cluster.add_prefix(5, 8'h00, random_result());
          cluster.add_prefix(5, 8'h08, random_result());
        end
        if (extra == 1) cluster.set_header(random_result());
        node = place_dense(cluster);
        expect_entries(node, (extra == 0) ? FORMAT_LINE : FORMAT_FENCE, 16 + (extra == 2 ? 1 : 0),
                       0);
        sweep(node);
      end

      // 15 runs of which one has a child and a covering match fill a line node with its attached
      // entry, and one more run makes it a fence node with a child with leaf
      for (int unsigned extra = 0; extra < 2; extra++) begin
        cluster = new(stage, 1'b0);
        cluster.add_child(8'h00, random_pointer());
        // blocks 0 to 12 or 13, then a run without a match up to 255
        for (int unsigned block = 0; block < 13 + extra; block++) begin
          cluster.add_prefix(4, 16 * block, random_result());
        end
        node = place_dense(cluster);
        if (extra == 0) expect_entries(node, FORMAT_LINE, 16, 0);
        else expect_entries(node, FORMAT_FENCE, 16, 1);
        sweep(node);
      end
      end_test();
      env.forget_nodes();
    endtask

    // errors in leaf lines: only the word of the selected child with leaf counts
    task automatic test_leaf_ecc();
      kl_walk_cluster cluster;
      kl_walk_node node;
      int unsigned line;
      int unsigned used;
      int unsigned child;
      begin_test("leaf line ecc errors");
      // one child with leaf in entry 5 of the first run line: leaf word 1
      cluster = new(stage, 1'b0);
      cluster.add_prefix(1, 8'h00, random_result());
      child = 5;
      cluster.add_child(child, random_pointer());
      for (int unsigned a = 0; a < ADDRESSES; a++) begin
        if (a != child) cluster.add_prefix(STRIDE_BITS, a, random_result());
      end
      node = place_dense(cluster);
      line = node.run_line[0];
      used = child / ENTRIES_PER_QUARTER;

      // unused words: uncorrectable and corrected are ignored
      env.memory.inject(MEMORY_LEAF, line, (used + 1) % QUARTERS, 2);
      env.memory.inject(MEMORY_LEAF, line, (used + 2) % QUARTERS, 1);
      env.memory.inject(MEMORY_LEAF, line, (used + 3) % QUARTERS, 2);
      sweep(node);
      env.drain();
      env.memory.restore(MEMORY_LEAF, line);

      // the used word: corrected, then uncorrectable, which ends the walk with the error
      env.memory.inject(MEMORY_LEAF, line, used, 1);
      sweep(node);
      env.drain();
      env.memory.restore(MEMORY_LEAF, line);
      env.memory.inject(MEMORY_LEAF, line, used, 2);
      sweep(node);
      env.drain();
      env.memory.restore(MEMORY_LEAF, line);

      // every address a child with leaf, one word bad at a time
      cluster = new(stage, 1'b0);
      cluster.add_prefix(3, 8'h20, random_result());
      cluster.add_prefix(1, 8'h80, random_result());
      for (int unsigned a = 0; a < ADDRESSES; a++) cluster.add_child(a, random_pointer());
      cluster.add_prefix(2, 8'h00, random_result());
      node = place_dense(cluster);
      for (int unsigned round = 0; round < 4; round++) begin
        line = node.run_line[$urandom_range(node.run_line.size()-1, 0)];
        env.memory.inject(MEMORY_LEAF, line, round, (round % 2 == 0) ? 2 : 1);
        sweep(node);
        env.drain();
        env.memory.restore(MEMORY_LEAF, line);
      end

      // a leaf word poisoned by its writer
      line = node.run_line[0];
      begin
        line_write_t write;
        write = '{
            memory: MEMORY_LEAF,
            line: line,
            data: env.memory.read(MEMORY_LEAF, line),
            mask: 4'b0100,
            poison: 4'b0100
        };
        env.memory.load(write);
      end
      sweep(node);
      env.drain();
      env.memory.restore(MEMORY_LEAF, line);
      end_test();
      env.forget_nodes();
    endtask

    function slot_op_t scratch_op(int unsigned scratch[$], int unsigned lines[$]);
      slot_op_t op;
      op = env.no_op();
      op.valid = 1'b1;
      if ($urandom_range(1, 0) == 0) begin
        op.write  = 1'b1;
        op.addr   = scratch[$urandom_range(scratch.size()-1, 0)];
        op.wdata  = random_line();
        op.wmask  = quarter_mask_t'($urandom_range(15, 1));
        op.poison = ($urandom_range(3, 0) == 0) ? quarter_mask_t'($urandom) : '0;
      end else begin
        op.write = 1'b0;
        op.addr = ($urandom_range(1, 0) == 0 || lines.size() == 0) ?
            scratch[$urandom_range(scratch.size()-1, 0)] : lines[$urandom_range(lines.size()-1, 0)];
      end
      return op;
    endfunction

    task automatic test_slot_traffic(int unsigned frames);
      kl_walk_node pending[$];
      line_write_t fence_queue[$];
      line_write_t run_queue[$];
      line_write_t leaf_queue[$];
      int unsigned owner_fence[$];
      int unsigned owner_run[$];
      int unsigned owner_leaf[$];
      int unsigned leaf_scratch[$];
      int unsigned leaf_used[$];
      int unsigned writes_left[$];
      int unsigned fence_scratch[$];
      int unsigned run_scratch[$];
      int unsigned fence_used[$];
      int unsigned run_used[$];
      int unsigned published;
      int unsigned leaf_writes;
      begin_test("slot accesses under full-rate lookups");
      leaf_writes = 0;
      repeat (12) void'(random_node(1'b0));
      foreach (env.pool[i]) begin
        kl_walk_node node;
        node = env.pool[i];
        if (node.pointer.format == FORMAT_FENCE) fence_used.push_back(node.pointer.line);
        foreach (node.run_line[j]) run_used.push_back(node.run_line[j]);
      end
      env.memory.inject(MEMORY_RUN, run_used[0], 0, 1);

      // new nodes go out through the slot ports and are looked up once written
      repeat (16) begin
        line_write_t writes[$];
        kl_walk_cluster cluster;
        kl_walk_node node;
        int unsigned size;
        size = $urandom_range(3, 0);
        cluster = (size == 3) ? sized_cluster(17, 80, 1'b1, 1'b0) :
            sized_cluster(1, 4 << size, 1'b1, 1'b0);
        env.encoder.leaf_mode = $urandom_range(1, 0);
        if (size == 3 && $urandom_range(1, 0) == 0) begin
          cluster = new(stage, 1'b0);
          cluster.add_prefix(1, 8'h00, random_result());
          for (int unsigned a = 0; a < ADDRESSES; a += $urandom_range(9, 1)) begin
            cluster.add_child(a, random_pointer());
          end
          env.encoder.leaf_mode = 1'b1;
        end
        node = env.encoder.encode(cluster, FORMAT_QUARTER, ENTRIES_PER_LINE, writes);
        if (node == null) break;
        writes_left.push_back(writes.size());
        foreach (writes[i]) begin
          if (writes[i].memory == MEMORY_FENCE) begin
            fence_queue.push_back(writes[i]);
            owner_fence.push_back(pending.size());
          end else if (writes[i].memory == MEMORY_LEAF) begin
            leaf_queue.push_back(writes[i]);
            owner_leaf.push_back(pending.size());
          end else begin
            run_queue.push_back(writes[i]);
            owner_run.push_back(pending.size());
          end
        end
        pending.push_back(node);
      end
      repeat (4) fence_scratch.push_back(env.encoder.next_fence++);
      repeat (8) run_scratch.push_back(env.encoder.take_run_line());
      repeat (4) leaf_scratch.push_back(env.encoder.take_leaf_line());
      foreach (env.pool[i]) begin
        foreach (env.pool[i].run_line[j]) begin
          if (env.pool[i].run_line[j] < env.leaf_lines)
            leaf_used.push_back(env.pool[i].run_line[j]);
        end
      end

      published = 0;
      for (int unsigned c = 0; c < frames * 16; c++) begin
        walk_token_t token;
        slot_op_t fence_op;
        slot_op_t run_op;
        slot_op_t leaf_op;
        int unsigned owner;
        int unsigned leaf_owner;
        bit done;
        bit leaf_done;
        token = env.bubble();
        fence_op = env.no_op();
        run_op = env.no_op();
        leaf_op = env.no_op();
        done = 1'b0;
        leaf_done = 1'b0;
        if (env.fence_slot_next()) begin
          // the fence line goes out only after its run lines
          if (fence_queue.size() != 0 && writes_left[owner_fence[0]] == 1) begin
            line_write_t write;
            write = fence_queue.pop_front();
            owner = owner_fence.pop_front();
            fence_op = env.slot_write(write);
            writes_left[owner]--;
            done = 1'b1;
          end else begin
            fence_op = scratch_op(fence_scratch, fence_used);
          end
        end else begin
          kl_walk_node node;
          node  = env.pool[$urandom_range(env.pool.size()-1, 0)];
          token = env.lookup_token(node, interesting_key(node));
        end
        if (env.run_slot_next()) begin
          if (run_queue.size() != 0 && $urandom_range(3, 0) != 0) begin
            line_write_t write;
            write  = run_queue.pop_front();
            owner  = owner_run.pop_front();
            run_op = env.slot_write(write);
            writes_left[owner]--;
            done = writes_left[owner] == 0;
          end else begin
            run_op = scratch_op(run_scratch, run_used);
          end
          if (leaf_queue.size() != 0 && $urandom_range(3, 0) != 0) begin
            line_write_t write;
            write = leaf_queue.pop_front();
            leaf_owner = owner_leaf.pop_front();
            leaf_op = env.slot_write(write);
            leaf_writes++;
            writes_left[leaf_owner]--;
            leaf_done = writes_left[leaf_owner] == 0;
          end else if ($urandom_range(1, 0) == 0) begin
            leaf_op = scratch_op(leaf_scratch, leaf_used);
            leaf_op.wdata[RUN_LINE_W-1:LEAF_DATA_W] = '0;
          end
        end
        env.step_leaf(token, fence_op, run_op, leaf_op);
        for (int unsigned k = 0; k < 2; k++) begin
          int unsigned which;
          which = (k == 0) ? owner : leaf_owner;
          if (((k == 0) ? done : leaf_done) && writes_left[which] == 0) begin
            kl_walk_node node;
            node = pending[which];
            env.add_node(node);
            published++;
            if (node.pointer.format == FORMAT_FENCE) fence_used.push_back(node.pointer.line);
            foreach (node.run_line[j]) begin
              run_used.push_back(node.run_line[j]);
              if (node.run_line[j] < env.leaf_lines) leaf_used.push_back(node.run_line[j]);
            end
          end
        end
      end
      env.scoreboard.checks++;
      if (published != pending.size()) begin
        env.scoreboard.fail(env.cycle, $sformatf(
                            "only %0d of %0d nodes published", published, pending.size()));
      end
      $display("  %0d of %0d nodes written through the slot ports, %0d leaf lines among them",
               published, pending.size(), leaf_writes);
      env.drain();
      for (int unsigned i = env.pool.size() - published; i < env.pool.size(); i++)
        sweep(env.pool[i]);
      end_test();
      env.memory.restore(MEMORY_RUN, run_used[0]);
      env.forget_nodes();
    endtask

    task automatic test_reset();
      begin_test("reset under traffic");
      repeat (8) void'(random_node(1'b0));
      for (int unsigned round = 0; round < 4; round++) begin
        int unsigned burst;
        burst = $urandom_range(40, 10);
        repeat (burst) begin
          kl_walk_node node;
          slot_op_t fence_op;
          slot_op_t run_op;
          fence_op = env.no_op();
          run_op = env.no_op();
          node = env.pool[$urandom_range(env.pool.size()-1, 0)];
          if (env.fence_slot_next()) begin
            fence_op = env.slot_read(node.pointer.line % env.fence_lines);
            env.step(env.bubble(), fence_op, run_op);
          end else begin
            if (env.run_slot_next()) begin
              run_op = env.slot_read(node.run_line[0]);
            end
            env.step(env.lookup_token(node, $urandom_range(255, 0)), env.no_op(), run_op);
          end
        end
        // odd rounds end the reset just before the fence write slot, so the first access is a
        // slot read
        if (round % 2 == 0) begin
          env.reset($urandom_range(4, 1));
          env.lookup(env.lookup_token(env.pool[0], $urandom_range(255, 0)));
        end else begin
          env.rst_n = 1'b0;
          env.step(env.bubble(), env.no_op(), env.no_op());
          env.scoreboard.drop_after(env.cycle);
          while (!env.fence_slot_next() || $urandom_range(1, 0) == 0) env.idle(1);
          env.rst_n = 1'b1;
          env.step(env.bubble(), env.slot_read(0), env.no_op());
        end
      end
      end_test();
      env.forget_nodes();
    endtask

    task automatic run(int unsigned random_tokens);
      // random contents before the first reset, cleared by the initialization pass
      for (int unsigned line = 0; line < env.fence_lines; line++) begin
        backdoor.write(MEMORY_FENCE, line, random_image());
      end
      for (int unsigned line = 0; line < env.run_lines; line++) begin
        backdoor.write(MEMORY_RUN, line, random_image());
      end
      for (int unsigned line = 0; line < env.leaf_lines; line++) begin
        backdoor.write(MEMORY_LEAF, line, random_image());
      end
      env.vif.rst_n = 1'b0;
      env.vif.slot = '0;
      env.vif.init_active = 1'b0;
      env.vif.init_index = '0;
      env.vif.token_in = env.bubble();
      env.vif.fence_slot_valid = 1'b0;
      env.vif.run_slot_valid = 1'b0;
      env.vif.leaf_slot_valid = 1'b0;
      env.reset(4);

      test_init();
      test_formats();
      test_headers();
      test_attached();
      test_edges();
      test_second_pass();
      test_passthrough();
      test_random(random_tokens);
      test_dense();
      test_ecc();
      test_leaf_ecc();
      test_slot_traffic(300);
      test_reset();
      $display("stage %0d: %0d cycles", stage, env.cycle);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
