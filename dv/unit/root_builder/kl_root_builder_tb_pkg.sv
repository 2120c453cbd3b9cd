package kl_root_builder_tb_pkg;
  import kl_pkg::*;

  localparam int unsigned KEY_BITS = ROOT_BITS;
  localparam int unsigned VALUES = 1 << KEY_BITS;
  localparam int unsigned POSITIONS = 2 * VALUES;
  localparam int unsigned MAX_LENGTH = KEY_BITS;
  localparam int unsigned RUN_LIMIT = 512;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_ENTRIES = ENTRIES_PER_LINE / QUARTERS;
  localparam int unsigned LINE_SPACE = 1 << ROOT_LINE_W;
  localparam int unsigned LIST_CODE_W = ROOT_ENTRY_W + secded_check_w(ROOT_ENTRY_W);
  localparam int unsigned WAIT_LIMIT = 5000;

  typedef bit [ROOT_RUN_LINE_W-1:0] run_line_t;
  typedef bit [ROOT_FENCE_LINE_W-1:0] fence_line_t;
  typedef bit [QUARTERS-1:0] quarter_mask_t;

  // what a lookup takes from the root for one 16-bit value
  typedef struct {
    bit leaf_valid;
    result_t leaf_result;
    int unsigned leaf_length;
    bit child_valid;
    node_ptr_t child;
  } outcome_t;

  // an edit as the root publisher presents it
  typedef struct {
    bit [KEY_BITS-1:0] prefix;
    int unsigned length;
    int unsigned scope;
    bit leaf_valid;
    result_t leaf_result;
    int unsigned leaf_length;
    child_mode_e child_mode;
    node_ptr_t child;
  } edit_t;

  typedef struct {
    bit capacity;
    bit error;
    int unsigned runs;
    int unsigned cycles;
    bit timeout;
  } edit_result_t;

  typedef struct {
    bit fence;
    int unsigned number;
    run_line_t data;
    quarter_mask_t wmask;
    quarter_mask_t poison;
    bit last;
  } line_out_t;

  // model state ahead of a change, to take the change back when the builder refuses it
  typedef struct {
    bit child_change;
    int unsigned position;
    bit present;
    result_t result;
    int unsigned key;
    bit child_valid;
    node_ptr_t child;
  } undo_t;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic result_t random_result();
    return result_t'($urandom_range(0, (1 << RESULT_W) - 1));
  endfunction

  function automatic node_ptr_t random_pointer();
    node_ptr_t pointer;
    pointer.format = node_format_e'($urandom_range(0, 3));
    pointer.line = LINE_W'($urandom);
    pointer.quarter = 2'($urandom_range(0, 3));
    return pointer;
  endfunction

  function automatic run_line_t random_run_line();
    run_line_t line;
    for (int unsigned w = 0; w < ROOT_RUN_LINE_W / 32; w++) line[32*w+:32] = $urandom;
    return line;
  endfunction

  function automatic bit same_outcome(outcome_t left, outcome_t right);
    if ((left.leaf_valid != right.leaf_valid) || (left.child_valid != right.child_valid)) return 0;
    if (left.leaf_valid && ((left.leaf_result != right.leaf_result) ||
        (left.leaf_length != right.leaf_length))) begin
      return 0;
    end
    if (left.child_valid && (left.child != right.child)) return 0;
    return 1;
  endfunction

  function automatic string outcome_text(outcome_t outcome);
    string text;
    text = outcome.leaf_valid ?
        $sformatf("leaf %05x/%0d", outcome.leaf_result, outcome.leaf_length) : "no leaf";
    if (outcome.child_valid) text = {text, $sformatf(", child %06x", outcome.child)};
    return text;
  endfunction

  function automatic string entry_text(root_entry_t entry);
    string mode;
    case (entry.child_mode)
      CHILD_PASS: mode = "pass";
      CHILD_REPLACE: mode = $sformatf("replace %06x", entry.child);
      CHILD_CLEAR: mode = "clear";
      default: mode = "reserved";
    endcase
    if (entry.kind == ROOT_PASS) return $sformatf("%04x pass", entry.boundary);
    if (entry.kind != ROOT_OVERRIDE) return $sformatf("%04x kind %0d", entry.boundary, entry.kind);
    return $sformatf(
        "%04x override scope %0d, %s, child %s",
        entry.boundary,
        entry.scope_length,
        entry.leaf_valid ? $sformatf(
            "leaf %05x/%0d", entry.leaf_result, entry.leaf_length
        ) : "no leaf",
        mode
    );
  endfunction

  function automatic node_format_e format_for(int unsigned runs);
    if (runs <= QUARTER_ENTRIES) return FORMAT_QUARTER;
    if (runs <= 2 * QUARTER_ENTRIES) return FORMAT_HALF;
    if (runs <= ENTRIES_PER_LINE) return FORMAT_LINE;
    return FORMAT_FENCE;
  endfunction

  function automatic int unsigned lines_for(int unsigned runs);
    if (format_for(runs) != FORMAT_FENCE) return 1;
    return (runs + ENTRIES_PER_LINE - 1) / ENTRIES_PER_LINE;
  endfunction

  function automatic string format_name(node_format_e format);
    case (format)
      FORMAT_QUARTER: return "quarter";
      FORMAT_HALF: return "half";
      FORMAT_LINE: return "line";
      default: return "fence";
    endcase
  endfunction

  // the root combine of the microarchitecture document, for one value
  function automatic outcome_t combine(direct_entry_t direct, bit found, root_entry_t run);
    outcome_t outcome;
    outcome.leaf_valid = direct.leaf_valid;
    outcome.leaf_result = direct.leaf_result;
    outcome.leaf_length = direct.leaf_length;
    outcome.child_valid = direct.child_valid;
    outcome.child = direct.child;
    if (found && (run.kind == ROOT_OVERRIDE)) begin
      if (!direct.leaf_valid || (direct.leaf_length <= run.scope_length)) begin
        outcome.leaf_valid  = run.leaf_valid;
        outcome.leaf_result = run.leaf_result;
        outcome.leaf_length = run.leaf_length;
      end
      if (run.child_mode == CHILD_REPLACE) begin
        outcome.child_valid = 1'b1;
        outcome.child = run.child;
      end else if (run.child_mode == CHILD_CLEAR) begin
        outcome.child_valid = 1'b0;
      end
    end
    return outcome;
  endfunction

  // two runs that no lookup can tell apart, whatever the direct entry under them
  function automatic bit same_effect(root_entry_t left, root_entry_t right);
    if (left.kind != right.kind) return 0;
    if (left.kind != ROOT_OVERRIDE) return 1;
    if ((left.scope_length != right.scope_length) || (left.leaf_valid != right.leaf_valid) ||
        (left.child_mode != right.child_mode)) begin
      return 0;
    end
    if (left.leaf_valid && ((left.leaf_result != right.leaf_result) ||
        (left.leaf_length != right.leaf_length))) begin
      return 0;
    end
    if ((left.child_mode == CHILD_REPLACE) && (left.child != right.child)) return 0;
    return 1;
  endfunction

  function automatic root_entry_t make_run(
      int unsigned boundary, root_kind_e kind, int unsigned scope, bit leaf_valid,
      result_t leaf_result, int unsigned leaf_length, child_mode_e child_mode, node_ptr_t child);
    root_entry_t entry;
    entry = '0;
    entry.boundary = KEY_BITS'(boundary);
    entry.kind = kind;
    entry.scope_length = ROOT_LENGTH_W'(scope);
    entry.leaf_valid = leaf_valid;
    entry.leaf_result = leaf_valid ? leaf_result : '0;
    entry.leaf_length = leaf_valid ? ROOT_LENGTH_W'(leaf_length) : '0;
    entry.child_mode = child_mode;
    entry.child = (child_mode == CHILD_REPLACE) ? child : '0;
    return entry;
  endfunction

  function automatic root_entry_t pass_run(int unsigned boundary);
    return make_run(boundary, ROOT_PASS, 0, 1'b0, '0, 0, CHILD_PASS, '0);
  endfunction

  // the caller's encodings of the operations
  function automatic edit_t prefix_edit(int unsigned length, int unsigned value, bit leaf_valid,
                                        result_t leaf_result, int unsigned leaf_length);
    edit_t edit;
    edit.prefix = KEY_BITS'(value << (KEY_BITS - length));
    edit.length = length;
    edit.scope = length;
    edit.leaf_valid = leaf_valid;
    edit.leaf_result = leaf_valid ? leaf_result : '0;
    edit.leaf_length = leaf_valid ? leaf_length : 0;
    edit.child_mode = CHILD_PASS;
    edit.child = '0;
    return edit;
  endfunction

  function automatic edit_t child_edit(int unsigned key, bit set, node_ptr_t pointer);
    edit_t edit;
    edit.prefix = KEY_BITS'(key);
    edit.length = KEY_BITS;
    edit.scope = 0;
    edit.leaf_valid = 1'b0;
    edit.leaf_result = '0;
    edit.leaf_length = 0;
    edit.child_mode = set ? CHILD_REPLACE : CHILD_CLEAR;
    edit.child = set ? pointer : '0;
    return edit;
  endfunction

  // route set of one table: prefixes of length 1 to 16 and the stage-1 child of every /16
  class kl_rb_routes;
    bit present[POSITIONS];
    result_t result[POSITIONS];
    bit child_valid[VALUES];
    node_ptr_t child[VALUES];
    int unsigned route_positions[$];
    int unsigned child_keys[$];

    function new();
      clear();
    endfunction

    function void clear();
      for (int unsigned p = 0; p < POSITIONS; p++) begin
        present[p] = 1'b0;
        result[p]  = '0;
      end
      for (int unsigned v = 0; v < VALUES; v++) begin
        child_valid[v] = 1'b0;
        child[v] = '0;
      end
      route_positions.delete();
      child_keys.delete();
    endfunction

    // value holds the prefix's own bits, so position 2^length + value names it
    static function int unsigned position(int unsigned length, int unsigned value);
      return (1 << length) + value;
    endfunction

    static function int unsigned position_length(int unsigned position);
      int unsigned length;
      length = 0;
      while ((2 << length) <= position) length++;
      return length;
    endfunction

    function bit has(int unsigned length, int unsigned value);
      return present[position(length, value)];
    endfunction

    function undo_t set_prefix(int unsigned length, int unsigned value, bit keep,
                               result_t leaf_result);
      undo_t undo;
      int unsigned p;
      int found[$];
      p = position(length, value);
      undo = '{
          child_change: 1'b0,
          position: p,
          present: present[p],
          result: result[p],
          key: 0,
          child_valid: 1'b0,
          child: '0
      };
      present[p] = keep;
      result[p] = keep ? leaf_result : '0;
      found = route_positions.find_first_index(x) with (x == p);
      if (keep && (found.size() == 0)) route_positions.push_back(p);
      if (!keep && (found.size() != 0)) route_positions.delete(found[0]);
      return undo;
    endfunction

    function undo_t set_child(int unsigned key, bit valid, node_ptr_t pointer);
      undo_t undo;
      int found[$];
      undo = '{
          child_change: 1'b1,
          position: 0,
          present: 1'b0,
          result: '0,
          key: key,
          child_valid: child_valid[key],
          child: child[key]
      };
      child_valid[key] = valid;
      child[key] = valid ? pointer : '0;
      found = child_keys.find_first_index(x) with (x == key);
      if (valid && (found.size() == 0)) child_keys.push_back(key);
      if (!valid && (found.size() != 0)) child_keys.delete(found[0]);
      return undo;
    endfunction

    function void take_back(undo_t undo);
      undo_t ignored;
      if (undo.child_change) begin
        ignored = set_child(undo.key, undo.child_valid, undo.child);
      end else begin
        ignored = set_prefix(
            position_length(
                undo.position
            ),
            undo.position - (1 << position_length(
                undo.position
            )),
            undo.present,
            undo.result
        );
      end
    endfunction

    // longest present prefix covering the value, and the value's child
    function outcome_t lookup(int unsigned value);
      outcome_t outcome;
      outcome.leaf_valid  = 1'b0;
      outcome.leaf_result = '0;
      outcome.leaf_length = 0;
      for (int length = MAX_LENGTH; length >= 1; length--) begin
        int unsigned p;
        p = position(length, value >> (KEY_BITS - length));
        if (present[p]) begin
          outcome.leaf_valid  = 1'b1;
          outcome.leaf_result = result[p];
          outcome.leaf_length = length;
          break;
        end
      end
      outcome.child_valid = child_valid[value];
      outcome.child = child[value];
      return outcome;
    endfunction

    // next shorter present prefix over a prefix: the leaf a delete leaves behind
    function void covering(int unsigned length, int unsigned value, output bit valid,
                           output result_t leaf_result, output int unsigned leaf_length);
      valid = 1'b0;
      leaf_result = '0;
      leaf_length = 0;
      for (int shorter = int'(length) - 1; shorter >= 1; shorter--) begin
        int unsigned p;
        p = position(shorter, value >> (length - shorter));
        if (present[p]) begin
          valid = 1'b1;
          leaf_result = result[p];
          leaf_length = shorter;
          break;
        end
      end
    endfunction

    function void expand(ref outcome_t outcomes[VALUES]);
      for (int unsigned v = 0; v < VALUES; v++) outcomes[v] = lookup(v);
    endfunction
  endclass

  // a direct root as the last drain left it
  class kl_rb_direct;
    direct_entry_t entry[VALUES];

    function new();
      clear();
    endfunction

    function void clear();
      for (int unsigned v = 0; v < VALUES; v++) entry[v] = '0;
    endfunction

    function void drain(kl_rb_routes routes);
      for (int unsigned v = 0; v < VALUES; v++) begin
        outcome_t outcome;
        outcome = routes.lookup(v);
        entry[v] = '0;
        entry[v].leaf_valid = outcome.leaf_valid;
        entry[v].leaf_result = outcome.leaf_result;
        entry[v].leaf_length = ROOT_LENGTH_W'(outcome.leaf_length);
        entry[v].child_valid = outcome.child_valid;
        entry[v].child = outcome.child;
      end
    endfunction
  endclass

  // root node memory as written through the line port; unwritten lines hold noise
  class kl_rb_memory;
    run_line_t   run_lines[int unsigned];
    fence_line_t fence_lines[int unsigned];

    function run_line_t run_line(int unsigned number);
      if (!run_lines.exists(number)) run_lines[number] = random_run_line();
      return run_lines[number];
    endfunction

    function fence_line_t fence_line(int unsigned number);
      if (!fence_lines.exists(number)) fence_lines[number] = ROOT_FENCE_LINE_W'(random_run_line());
      return fence_lines[number];
    endfunction

    function void write(line_out_t line);
      if (line.fence) begin
        fence_line_t old;
        old = fence_line(line.number);
        for (int unsigned q = 0; q < QUARTERS; q++) begin
          if (line.wmask[q])
            old[q*ROOT_FENCE_QUARTER_W+:ROOT_FENCE_QUARTER_W] =
              line.data[q*ROOT_FENCE_QUARTER_W+:ROOT_FENCE_QUARTER_W];
        end
        fence_lines[line.number] = old;
      end else begin
        run_line_t old;
        old = run_line(line.number);
        for (int unsigned q = 0; q < QUARTERS; q++) begin
          if (line.wmask[q])
            old[q*ROOT_RUN_QUARTER_W+:ROOT_RUN_QUARTER_W] =
              line.data[q*ROOT_RUN_QUARTER_W+:ROOT_RUN_QUARTER_W];
        end
        run_lines[line.number] = old;
      end
    endfunction
  endclass

  // the root stage's select rule over one root node
  class kl_rb_searcher;
    bit is_fence;
    root_fence_line_t fence;
    root_entry_t entries[ROOT_FENCE_ENTRIES][ENTRIES_PER_LINE];
    bit used[ENTRIES_PER_LINE];

    function void open(kl_rb_memory memory, node_ptr_t root);
      run_line_t line;
      is_fence = root.format == FORMAT_FENCE;
      fence = '0;
      if (is_fence) fence = root_fence_line_t'(memory.fence_line(root.line));
      for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
        if (is_fence && fence.entry[j].valid) line = memory.run_line(fence.entry[j].line);
        else if (!is_fence && (j == 0)) line = memory.run_line(root.line);
        else line = '0;
        for (int unsigned k = 0; k < ENTRIES_PER_LINE; k++) begin
          entries[j][k] = root_entry_t'(line[k*ROOT_ENTRY_W+:ROOT_ENTRY_W]);
        end
      end
      for (int unsigned k = 0; k < ENTRIES_PER_LINE; k++) begin
        int unsigned q;
        q = k / QUARTER_ENTRIES;
        case (root.format)
          FORMAT_QUARTER: used[k] = q == root.quarter;
          FORMAT_HALF: used[k] = (q == root.quarter) || (q == root.quarter + 1);
          default: used[k] = 1'b1;
        endcase
      end
    endfunction

    // entry of highest index that is not empty and whose boundary is at or below the key
    function bit search(int unsigned key, output root_entry_t entry);
      int unsigned line;
      bit fence_hit;
      bit found;
      line  = 0;
      entry = '0;
      if (is_fence) begin
        fence_hit = 1'b0;
        for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
          if (fence.entry[j].valid && (fence.entry[j].boundary <= key)) begin
            line = j;
            fence_hit = 1'b1;
          end
        end
        if (!fence_hit) return 0;
      end
      found = 1'b0;
      for (int unsigned k = 0; k < ENTRIES_PER_LINE; k++) begin
        if (used[k] && (entries[line][k].kind != ROOT_EMPTY) &&
            (entries[line][k].boundary <= key)) begin
          entry = entries[line][k];
          found = 1'b1;
        end
      end
      return found;
    endfunction

    // the node's runs in order, and whether its layout keeps the rules of the format
    function bit runs(ref root_entry_t list[$], output string problem);
      int unsigned lines;
      bit ended;
      list.delete();
      problem = "";
      lines   = 1;
      if (is_fence) begin
        lines = 0;
        for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
          if (fence.entry[j].valid) begin
            if (j != lines) begin
              problem = $sformatf("fence entry %0d valid after an invalid one", j);
              return 0;
            end
            lines++;
          end
        end
      end
      ended = 1'b0;
      for (int unsigned j = 0; j < lines; j++) begin
        for (int unsigned k = 0; k < ENTRIES_PER_LINE; k++) begin
          if (!used[k]) continue;
          if (entries[j][k].kind == ROOT_EMPTY) begin
            ended = 1'b1;
            continue;
          end
          if (ended) begin
            problem = $sformatf("entry %0d of line %0d follows an empty entry", k, j);
            return 0;
          end
          if (is_fence && (k == 0) && (entries[j][k].boundary != fence.entry[j].boundary)) begin
            problem = $sformatf(
                "fence boundary %04x of line %0d, first entry %04x",
                fence.entry[j].boundary,
                j,
                entries[j][k].boundary
            );
            return 0;
          end
          list.push_back(entries[j][k]);
        end
      end
      return 1;
    endfunction
  endclass

  // drives the builder at falling edges; the builder's ready signals come from its registers
  class kl_rb_driver;
    virtual kl_root_builder_if vif;
    line_out_t lines[$];
    int unsigned ready_percent;
    int unsigned corrected_events;
    int unsigned uncorrectable_events;
    int unsigned stalls;
    int unsigned line_gaps;
    int unsigned reset_transfers;

    function new(virtual kl_root_builder_if vif);
      this.vif = vif;
      ready_percent = 70;
      corrected_events = 0;
      uncorrectable_events = 0;
      stalls = 0;
      line_gaps = 0;
      reset_transfers = 0;
    endfunction

    task automatic quiet_inputs();
      vif.load_valid = 1'b0;
      vif.load_entry = '0;
      vif.load_last = 1'b0;
      vif.edit_valid = 1'b0;
      vif.edit_prefix = '0;
      vif.edit_length = '0;
      vif.edit_scope = '0;
      vif.edit_leaf_valid = 1'b0;
      vif.edit_leaf_result = '0;
      vif.edit_leaf_length = '0;
      vif.edit_child_mode = CHILD_PASS;
      vif.edit_child = '0;
      vif.emit_valid = 1'b0;
      vif.emit_quarter = '0;
      vif.emit_fence_line = '0;
      vif.emit_run_line = '0;
      vif.inject_valid = 1'b0;
      vif.inject_line = 0;
      vif.inject_flips = 0;
      vif.inject_bit[0] = 0;
      vif.inject_bit[1] = 0;
    endtask

    // line sink with random backpressure, and the error event counters
    task automatic monitor();
      bit pending;
      bit in_reset;
      line_out_t line;
      pending  = 1'b0;
      in_reset = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (pending && vif.rst_n) lines.push_back(line);
        if (vif.rst_n && vif.ecc_corrected) corrected_events++;
        if (vif.rst_n && vif.ecc_uncorrectable) uncorrectable_events++;
        // after a rising edge in reset
        if (in_reset && !vif.rst_n && (vif.load_ready || vif.edit_ready || vif.emit_ready ||
                                       vif.line_valid || vif.edit_done)) begin
          reset_transfers++;
        end
        in_reset = !vif.rst_n;
        vif.line_ready = chance(ready_percent);
        pending = vif.rst_n && vif.line_valid && vif.line_ready;
        line.fence = vif.line_fence;
        line.number = vif.line_number;
        line.data = vif.line_data;
        line.wmask = vif.line_wmask;
        line.poison = vif.line_poison;
        line.last = vif.line_last;
      end
    endtask

    task automatic wait_ready(ref logic ready, output bit timeout);
      int unsigned waited;
      waited = 0;
      while (!ready && (waited < WAIT_LIMIT)) begin
        @(negedge vif.clk);
        waited++;
      end
      timeout = !ready;
      if (timeout) stalls++;
    endtask

    task automatic load(root_entry_t list[$], output bit timeout);
      timeout = 1'b0;
      foreach (list[i]) begin
        while (chance(15)) @(negedge vif.clk);
        vif.load_valid = 1'b1;
        vif.load_entry = list[i];
        vif.load_last  = i == (list.size() - 1);
        wait_ready(vif.load_ready, timeout);
        @(negedge vif.clk);
        vif.load_valid = 1'b0;
        if (timeout) break;
      end
    endtask

    task automatic edit(edit_t edit, output edit_result_t result);
      bit timeout;
      int unsigned cycles;
      vif.edit_valid = 1'b1;
      vif.edit_prefix = edit.prefix;
      vif.edit_length = ROOT_LENGTH_W'(edit.length);
      vif.edit_scope = ROOT_LENGTH_W'(edit.scope);
      vif.edit_leaf_valid = edit.leaf_valid;
      vif.edit_leaf_result = edit.leaf_result;
      vif.edit_leaf_length = ROOT_LENGTH_W'(edit.leaf_length);
      vif.edit_child_mode = edit.child_mode;
      vif.edit_child = edit.child;
      wait_ready(vif.edit_ready, timeout);
      @(negedge vif.clk);
      vif.edit_valid = 1'b0;
      vif.edit_prefix = KEY_BITS'($urandom);
      vif.edit_leaf_result = random_result();
      cycles = 1;
      while (!timeout && !vif.edit_done && (cycles < WAIT_LIMIT)) begin
        @(negedge vif.clk);
        cycles++;
      end
      result.timeout = timeout || !vif.edit_done;
      result.capacity = vif.edit_capacity;
      result.error = vif.edit_error;
      result.runs = vif.edit_runs;
      result.cycles = cycles;
      if (result.timeout) stalls++;
    endtask

    // allocate lines, emit the node and collect its lines
    task automatic emit(int unsigned run_lines, node_format_e format, output node_ptr_t root,
                        output int unsigned numbers[ROOT_FENCE_ENTRIES],
                        output int unsigned fence_number, output line_out_t got[$],
                        output bit timeout);
      int unsigned quarter;
      int unsigned taken[int unsigned];
      int unsigned cycles;
      int unsigned expected;
      for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
        do numbers[j] = $urandom_range(0, LINE_SPACE - 1); while (taken.exists(numbers[j]));
        taken[numbers[j]] = 1;
      end
      fence_number = $urandom_range(0, LINE_SPACE - 1);
      case (format)
        FORMAT_QUARTER: quarter = $urandom_range(0, 3);
        FORMAT_HALF: quarter = 2 * $urandom_range(0, 1);
        default: quarter = 0;
      endcase
      root.format = format;
      root.line = LINE_W'((format == FORMAT_FENCE) ? fence_number : numbers[0]);
      root.quarter = 2'(quarter);
      lines.delete();
      vif.emit_valid = 1'b1;
      vif.emit_quarter = 2'(quarter);
      vif.emit_fence_line = ROOT_LINE_W'(fence_number);
      for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
        vif.emit_run_line[j] = ROOT_LINE_W'(numbers[j]);
      end
      wait_ready(vif.emit_ready, timeout);
      @(negedge vif.clk);
      vif.emit_valid = 1'b0;
      vif.emit_quarter = 2'($urandom);
      vif.emit_fence_line = ROOT_LINE_W'($urandom);
      expected = run_lines + ((format == FORMAT_FENCE) ? 1 : 0);
      cycles = 0;
      while (!timeout && (lines.size() < expected) && (cycles < WAIT_LIMIT)) begin
        @(negedge vif.clk);
        cycles++;
      end
      // one more cycle shows a line beyond the expected count
      @(negedge vif.clk);
      if (!timeout && (lines.size() < expected)) begin
        timeout = 1'b1;
        stalls++;
      end
      got = lines;
      lines.delete();
    endtask

    task automatic inject(int unsigned entry, int unsigned flips);
      vif.inject_line   = entry / ENTRIES_PER_LINE;
      vif.inject_flips  = flips;
      vif.inject_bit[0] = (entry % ENTRIES_PER_LINE) * LIST_CODE_W + $urandom_range(0, 39);
      vif.inject_bit[1] = (entry % ENTRIES_PER_LINE) * LIST_CODE_W + $urandom_range(40, 79);
      vif.inject_valid  = 1'b1;
      @(negedge vif.clk);
      vif.inject_valid = 1'b0;
    endtask
  endclass

  class kl_rb_test;
    kl_rb_driver driver;
    kl_rb_routes routes;
    kl_rb_direct direct;
    kl_rb_memory memory;
    kl_rb_searcher searcher;
    outcome_t expected[VALUES];
    bit overlay;
    bit verbose;
    int unsigned passed;
    int unsigned failed;
    int unsigned format_count[4];
    int unsigned capacity_count;
    int unsigned drain_count;
    int unsigned longest_edit;
    int unsigned longest_edit_runs;
    quarter_mask_t expect_poison[ROOT_FENCE_ENTRIES + 1];

    function new(virtual kl_root_builder_if vif);
      driver = new(vif);
      routes = new();
      direct = new();
      memory = new();
      searcher = new();
      overlay = 1'b0;
      verbose = $test$plusargs("verbose");
      passed = 0;
      failed = 0;
      format_count = '{default: 0};
      capacity_count = 0;
      drain_count = 0;
      longest_edit = 0;
      longest_edit_runs = 0;
      clear_poison();
    endfunction

    function void clear_poison();
      for (int unsigned j = 0; j <= ROOT_FENCE_ENTRIES; j++) expect_poison[j] = '0;
    endfunction

    function void report(bit ok, string name, string detail = "");
      if (ok) begin
        if (verbose) $display("pass %s", name);
        passed++;
      end else begin
        failed++;
        $display("FAIL %s: %s", name, detail);
      end
      // a builder that stopped answering would turn every later step into a long wait
      if (driver.stalls != 0) begin
        $display("FAIL %0d handshakes waited %0d cycles, test stopped", driver.stalls, WAIT_LIMIT);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish(0);
      end
    endfunction

    // minimal run list of the table for a compact root
    function void compact_list(ref root_entry_t list[$]);
      list.delete();
      for (int unsigned v = 0; v < VALUES; v++) begin
        if ((v == 0) || !same_outcome(expected[v], expected[v-1])) begin
          list.push_back(make_run(
                         v,
                         ROOT_OVERRIDE,
                         MAX_LENGTH,
                         expected[v].leaf_valid,
                         expected[v].leaf_result,
                         expected[v].leaf_length,
                         expected[v].child_valid ? CHILD_REPLACE : CHILD_CLEAR,
                         expected[v].child
                         ));
        end
      end
    endfunction

    function int unsigned compact_runs();
      int unsigned runs;
      routes.expand(expected);
      runs = 1;
      for (int unsigned v = 1; v < VALUES; v++) begin
        if (!same_outcome(expected[v], expected[v-1])) runs++;
      end
      return runs;
    endfunction

    task automatic load_list(root_entry_t list[$], string name);
      bit timeout;
      driver.load(list, timeout);
      repeat (2) @(negedge driver.vif.clk);
      report(!timeout && (driver.vif.runs == list.size()), name, $sformatf(
             "load of %0d runs: timeout %0d, runs %0d", list.size(), timeout, driver.vif.runs));
    endtask

    task automatic start_compact(string name);
      root_entry_t list[$];
      routes.clear();
      direct.clear();
      overlay = 1'b0;
      list.push_back(make_run(0, ROOT_OVERRIDE, MAX_LENGTH, 1'b0, '0, 0, CHILD_CLEAR, '0));
      load_list(list, {name, ": load the empty compact root"});
    endtask

    task automatic start_overlay(string name);
      root_entry_t list[$];
      direct.drain(routes);
      overlay = 1'b1;
      list.push_back(pass_run(0));
      load_list(list, {name, ": load the empty overlay"});
    endtask

    task automatic drain(string name);
      drain_count++;
      start_overlay($sformatf("%s, drain %0d", name, drain_count));
    endtask

    // the builder's node against the model, for every 16-bit value
    task automatic check(string name, bit poison_expected = 1'b0);
      node_ptr_t root;
      int unsigned numbers[ROOT_FENCE_ENTRIES];
      int unsigned fence_number;
      line_out_t got[$];
      bit timeout;
      int unsigned runs;
      node_format_e format;
      int unsigned run_lines;
      int unsigned want_lines;
      quarter_mask_t small_mask;
      root_entry_t list[$];
      string problem;
      int unsigned mismatches;
      string first;

      runs = driver.vif.runs;
      format = format_for(runs);
      run_lines = lines_for(runs);
      if ((runs == 0) || (runs > RUN_LIMIT) || (driver.vif.format != format) ||
          (driver.vif.run_lines != run_lines)) begin
        report(0, name, $sformatf(
               "status: %0d runs, format %s, %0d run lines",
               runs,
               format_name(
                   driver.vif.format
               ),
               driver.vif.run_lines
               ));
        return;
      end
      format_count[format]++;
      driver.emit(run_lines, format, root, numbers, fence_number, got, timeout);
      want_lines = run_lines + ((format == FORMAT_FENCE) ? 1 : 0);
      if (timeout || (got.size() != want_lines)) begin
        report(0, name, $sformatf("%0d lines of %0d (timeout %0d)", got.size(), want_lines, timeout
               ));
        return;
      end

      // line stream
      small_mask = (format == FORMAT_QUARTER) ? quarter_mask_t'(1) << root.quarter :
          (format == FORMAT_HALF) ? quarter_mask_t'(3) << root.quarter : '1;
      foreach (got[i]) begin
        bit is_fence;
        int unsigned number;
        quarter_mask_t poison;
        is_fence = (format == FORMAT_FENCE) && (i == run_lines);
        number   = is_fence ? fence_number : numbers[i];
        poison   = poison_expected ? expect_poison[i] : '0;
        if ((got[i].fence != is_fence) || (got[i].number != number) ||
            (got[i].wmask != (is_fence ? quarter_mask_t'('1) : small_mask)) ||
            (got[i].poison != poison) || (got[i].last != (i == want_lines - 1))) begin
          report(0, name, $sformatf(
                 "line %0d: fence %0d number %0d wmask %b poison %b last %0d, expected %0d %0d %b %b %0d",
                 i,
                 got[i].fence,
                 got[i].number,
                 got[i].wmask,
                 got[i].poison,
                 got[i].last,
                 is_fence,
                 number,
                 is_fence ? quarter_mask_t'('1) : small_mask,
                 poison,
                 i == want_lines - 1
                 ));
          return;
        end
        memory.write(got[i]);
      end
      if (poison_expected) begin
        report(1, name);
        return;
      end

      // node layout and run list
      searcher.open(memory, root);
      if (!searcher.runs(list, problem)) begin
        report(0, name, problem);
        return;
      end
      if (list.size() != runs) begin
        report(0, name, $sformatf("%0d runs in the node, %0d reported", list.size(), runs));
        return;
      end
      foreach (list[i]) begin
        if ((i == 0) ? (list[i].boundary != 0) : (list[i].boundary <= list[i-1].boundary)) begin
          report(0, name, $sformatf("run %0d at %04x out of order", i, list[i].boundary));
          return;
        end
        if ((i != 0) && same_effect(list[i], list[i-1])) begin
          report(0, name, $sformatf("runs %0d and %0d not merged: %s", i - 1, i, entry_text(list[i])
                 ));
          return;
        end
        if (list[i].reserved != '0) begin
          report(0, name, $sformatf("run %0d has reserved bits set", i));
          return;
        end
        if (!overlay && ((list[i].kind != ROOT_OVERRIDE) || (list[i].scope_length != MAX_LENGTH) ||
                         !((list[i].child_mode == CHILD_REPLACE) ||
                           (list[i].child_mode == CHILD_CLEAR)))) begin
          report(0, name, $sformatf("compact run %0d is %s", i, entry_text(list[i])));
          return;
        end
      end

      // every value through the root combine
      routes.expand(expected);
      mismatches = 0;
      first = "";
      for (int unsigned v = 0; v < VALUES; v++) begin
        root_entry_t entry;
        bit found;
        outcome_t actual;
        found  = searcher.search(v, entry);
        actual = combine(overlay ? direct.entry[v] : direct_entry_t'('0), found, entry);
        if (!same_outcome(actual, expected[v])) begin
          if (mismatches == 0) begin
            first = $sformatf(
                "value %04x: %s, expected %s (entry %s, direct %s)",
                v,
                outcome_text(
                    actual
                ),
                outcome_text(
                    expected[v]
                ),
                found ? entry_text(
                    entry
                ) : "none",
                overlay ? $sformatf(
                    "%012x", direct.entry[v]
                ) : "none"
            );
          end
          mismatches++;
        end
      end
      if (mismatches != 0) begin
        report(0, name, $sformatf("%0d values differ, first %s", mismatches, first));
        return;
      end
      if (!overlay && (runs != compact_runs())) begin
        report(0, name, $sformatf("%0d runs, the table has %0d", runs, compact_runs()));
        return;
      end
      report(1, name);
    endtask

    // one edit against the model: capacity is predicted for a compact root and never expected
    // for an overlay, whose random sequences stay far below the limit
    task automatic change(edit_t edit, undo_t undo, string name, bit check_after = 1'b1);
      edit_result_t result;
      int unsigned want_runs;
      int unsigned runs_before;
      bit want_capacity;
      runs_before = driver.vif.runs;
      want_runs = overlay ? 0 : compact_runs();
      want_capacity = !overlay && (want_runs > RUN_LIMIT);
      driver.edit(edit, result);
      if (result.cycles > longest_edit) begin
        longest_edit = result.cycles;
        longest_edit_runs = runs_before;
      end
      if (result.timeout || result.error || (result.capacity != want_capacity) ||
          (!overlay && (result.runs != want_runs)) || (result.cycles > runs_before + 14)) begin
        report(0, name, $sformatf(
               "edit: timeout %0d error %0d capacity %0d runs %0d cycles %0d, expected capacity %0d runs %0d within %0d cycles",
               result.timeout,
               result.error,
               result.capacity,
               result.runs,
               result.cycles,
               want_capacity,
               want_runs,
               runs_before + 14
               ));
        if (result.timeout || result.error || result.capacity) routes.take_back(undo);
        if (result.timeout) return;
      end
      if (result.capacity) begin
        capacity_count++;
        routes.take_back(undo);
        if (driver.vif.runs != runs_before) report(0, name, "a refused edit changed the list");
      end
      if (check_after) check(name);
    endtask

    task automatic add(int unsigned length, int unsigned value, result_t leaf_result, string name,
                       bit check_after = 1'b1);
      undo_t undo;
      undo = routes.set_prefix(length, value, 1'b1, leaf_result);
      change(prefix_edit(length, value, 1'b1, leaf_result, length), undo, name, check_after);
    endtask

    task automatic remove(int unsigned length, int unsigned value, string name);
      undo_t undo;
      bit cover_valid;
      result_t cover_result;
      int unsigned cover_length;
      routes.covering(length, value, cover_valid, cover_result, cover_length);
      undo = routes.set_prefix(length, value, 1'b0, '0);
      change(prefix_edit(length, value, cover_valid, cover_result, cover_length), undo, name);
    endtask

    task automatic set_child(int unsigned key, bit set, node_ptr_t pointer, string name,
                             bit check_after = 1'b1);
      undo_t undo;
      undo = routes.set_child(key, set, pointer);
      change(child_edit(key, set, pointer), undo, name, check_after);
    endtask

    // run list of the builder against a list written out by hand
    task automatic expect_list(root_entry_t want[$], string name);
      node_ptr_t root;
      int unsigned numbers[ROOT_FENCE_ENTRIES];
      int unsigned fence_number;
      line_out_t got[$];
      bit timeout;
      root_entry_t list[$];
      string problem;
      int unsigned runs;
      runs = driver.vif.runs;
      if (runs != want.size()) begin
        report(0, name, $sformatf("%0d runs, expected %0d", runs, want.size()));
        return;
      end
      driver.emit(lines_for(runs), format_for(runs), root, numbers, fence_number, got, timeout);
      foreach (got[i]) memory.write(got[i]);
      searcher.open(memory, root);
      if (timeout || !searcher.runs(list, problem) || (list.size() != want.size())) begin
        report(0, name, $sformatf("node unreadable (timeout %0d) %s", timeout, problem));
        return;
      end
      foreach (want[i]) begin
        if (list[i] != want[i]) begin
          report(0, name, $sformatf(
                 "run %0d is %s, expected %s", i, entry_text(list[i]), entry_text(want[i])));
          return;
        end
      end
      report(1, name);
    endtask

    task automatic reset_block(int unsigned cycles);
      driver.vif.rst_n = 1'b0;
      repeat (cycles) @(negedge driver.vif.clk);
      driver.vif.rst_n = 1'b1;
    endtask

    // nested short prefixes 0/4, 10/8 and 10.16/12, deleted inner then outer
    task automatic nested(bit as_overlay, bit drained);
      string   name;
      result_t outer;
      result_t middle;
      result_t inner;
      name = as_overlay ? (drained ? "nested, overlay over drained entries" :
                           "nested, overlay") : "nested, compact";
      outer = random_result();
      middle = random_result();
      inner = random_result();
      if (as_overlay) begin
        routes.clear();
        start_overlay(name);
      end else begin
        start_compact(name);
      end
      add(4, 'h0, outer, {name, ": add 0/4"});
      add(8, 'h0a, middle, {name, ": add 10/8"});
      add(12, 'h0a1, inner, {name, ": add 10.16/12"});
      set_child('h0a10, 1'b1, random_pointer(), {name, ": stage-1 child of 10.16/16"});
      if (drained) drain(name);
      remove(12, 'h0a1, {name, ": delete 10.16/12"});
      set_child('h0a10, 1'b0, '0, {name, ": clear the emptied child of 10.16/16"});
      remove(8, 'h0a, {name, ": delete 10/8"});
      if (drained) begin
        drain(name);
        check({name, ": after the drain"});
      end
      remove(4, 'h0, {name, ": delete 0/4, the last route"});
      if (!as_overlay) begin
        report(driver.vif.runs == 1, {name, ": back to one run"}, $sformatf(
               "%0d runs", driver.vif.runs));
      end
      if (drained) begin
        drain(name);
        check({name, ": empty after the drain"});
      end

      // the middle prefix first, then the inner one
      add(4, 'h0, outer, {name, ": add 0/4 again"});
      add(8, 'h0a, middle, {name, ": add 10/8 again"});
      add(12, 'h0a1, inner, {name, ": add 10.16/12 again"});
      if (drained) drain(name);
      remove(8, 'h0a, {name, ": delete 10/8 under 10.16/12"});
      remove(12, 'h0a1, {name, ": delete 10.16/12 under 0/4"});
      remove(4, 'h0, {name, ": delete 0/4 again"});
    endtask

    // two overriding runs on one range compose into one
    task automatic composition();
      string name;
      result_t first;
      result_t second;
      result_t third;
      node_ptr_t pointer;
      root_entry_t want[$];
      name = "composition";
      first = random_result();
      second = random_result();
      third = random_result();
      pointer = random_pointer();
      routes.clear();
      start_overlay(name);

      add(8, 'h0a, first, {name, ": add 10/8"});
      want = '{
          pass_run(0),
          make_run('h0a00, ROOT_OVERRIDE, 8, 1, first, 8, CHILD_PASS, '0),
          pass_run('h0b00)
      };
      expect_list(want, {name, ": list after add 10/8"});

      add(8, 'h0a, second, {name, ": modify 10/8"});
      want[1].leaf_result = second;
      expect_list(want, {name, ": modify composes on the same range"});

      set_child('h0a05, 1'b1, pointer, {name, ": child of 10.5/16"});
      want = '{
          pass_run(0),
          make_run('h0a00, ROOT_OVERRIDE, 8, 1, second, 8, CHILD_PASS, '0),
          make_run('h0a05, ROOT_OVERRIDE, 8, 1, second, 8, CHILD_REPLACE, pointer),
          make_run('h0a06, ROOT_OVERRIDE, 8, 1, second, 8, CHILD_PASS, '0),
          pass_run('h0b00)
      };
      expect_list(want, {name, ": child over the /8 run"});

      set_child('h0a05, 1'b0, '0, {name, ": clear the child of 10.5/16"});
      want[2].child_mode = CHILD_CLEAR;
      want[2].child = '0;
      expect_list(want, {name, ": clear composes over replace"});

      add(12, 'h0a0, third, {name, ": add 10.0/12"});
      want = '{
          pass_run(0),
          make_run('h0a00, ROOT_OVERRIDE, 12, 1, third, 12, CHILD_PASS, '0),
          make_run('h0a05, ROOT_OVERRIDE, 12, 1, third, 12, CHILD_CLEAR, '0),
          make_run('h0a06, ROOT_OVERRIDE, 12, 1, third, 12, CHILD_PASS, '0),
          make_run('h0a10, ROOT_OVERRIDE, 8, 1, second, 8, CHILD_PASS, '0),
          pass_run('h0b00)
      };
      expect_list(want, {name, ": longer prefix takes the wider scope"});

      remove(8, 'h0a, {name, ": delete 10/8 under 10.0/12"});
      want[4].leaf_valid  = 1'b0;
      want[4].leaf_result = '0;
      want[4].leaf_length = '0;
      expect_list(want, {name, ": the longer leaf survives the shorter scope"});

      remove(12, 'h0a0, {name, ": delete 10.0/12"});
      want = '{
          pass_run(0),
          make_run('h0a00, ROOT_OVERRIDE, 12, 0, '0, 0, CHILD_PASS, '0),
          make_run('h0a05, ROOT_OVERRIDE, 12, 0, '0, 0, CHILD_CLEAR, '0),
          make_run('h0a06, ROOT_OVERRIDE, 12, 0, '0, 0, CHILD_PASS, '0),
          make_run('h0a10, ROOT_OVERRIDE, 8, 0, '0, 0, CHILD_PASS, '0),
          pass_run('h0b00)
      };
      expect_list(want, {name, ": removals keep their scopes"});

      // over entries that hold 10/8, 10.16/12 and 10.21/16 after a drain
      routes.clear();
      void'(routes.set_prefix(8, 'h0a, 1'b1, first));
      void'(routes.set_prefix(12, 'h0a1, 1'b1, second));
      void'(routes.set_prefix(16, 'h0a15, 1'b1, third));
      start_overlay(name);
      check({name, ": drained entries under a pass overlay"});
      remove(8, 'h0a, {name, ": delete 10/8 over drained 10.16/12 and 10.21/16"});
      add(10, 'h028, random_result(), {name, ": add 10.0/10"});
      add(8, 'h0a, random_result(), {name, ": add 10/8 back"});
      remove(12, 'h0a1, {name, ": delete 10.16/12 under the new 10/8"});
      remove(16, 'h0a15, {name, ": delete 10.21/16"});
    endtask

    // ranges that start at 0 or end at ffff leave one split point or none
    task automatic edges(bit as_overlay);
      string name;
      name = as_overlay ? "edges, overlay" : "edges, compact";
      routes.clear();
      if (as_overlay) start_overlay(name);
      else start_compact(name);
      add(16, 'hffff, random_result(), {name, ": add ffff/16"});
      add(1, 1, random_result(), {name, ": add 8000/1"});
      add(16, 0, random_result(), {name, ": add 0000/16"});
      add(1, 0, random_result(), {name, ": add 0000/1"});
      set_child('hffff, 1'b1, random_pointer(), {name, ": child of ffff"});
      set_child(0, 1'b1, random_pointer(), {name, ": child of 0000"});
      add(2, 3, random_result(), {name, ": add c000/2"});
      remove(1, 1, {name, ": delete 8000/1"});
      remove(16, 'hffff, {name, ": delete ffff/16"});
      set_child('hffff, 1'b0, '0, {name, ": clear child of ffff"});
      remove(1, 0, {name, ": delete 0000/1"});
      remove(16, 0, {name, ": delete 0000/16"});
      remove(2, 3, {name, ": delete c000/2"});
      set_child(0, 1'b0, '0, {name, ": clear child of 0000"});
    endtask

    // exactly 512 runs fit, one more is refused and changes nothing
    task automatic capacity_compact();
      string   name;
      result_t results[256];
      name = "capacity, compact";
      start_compact(name);
      for (int unsigned i = 0; i < 256; i++) begin
        results[i] = random_result();
        add(16, 2 * i, results[i], $sformatf("%s: /16 at %0d", name, 2 * i), i % 16 == 15);
      end
      report(driver.vif.runs == RUN_LIMIT, {name, ": 512 runs"}, $sformatf(
             "%0d runs", driver.vif.runs));
      add(16, 511, random_result(), {name, ": 513th run refused"});
      add(16, 2000, random_result(), {name, ": 514th run refused"});
      set_child(1401, 1'b1, random_pointer(), {name, ": child needing two more runs refused"});
      add(16, 2, random_result(), {name, ": modify at 512 runs"});
      add(16, 1, results[0], {name, ": /16 equal to its neighbour merges"});
      remove(16, 510, {name, ": delete the last /16"});
      add(16, 511, random_result(), {name, ": 512 runs again"});
      report(driver.vif.runs == RUN_LIMIT - 1, {name, ": run count"}, $sformatf(
             "%0d runs", driver.vif.runs));
      add(16, 512, random_result(), {name, ": one more /16 after the last"});
      report(driver.vif.runs == RUN_LIMIT, {name, ": full again"}, $sformatf(
             "%0d runs", driver.vif.runs));
      add(16, 'hff00, random_result(), {name, ": refused at the top of the space"});
      add(1, 0, random_result(), {name, ": /1 refused over 512 runs"});
    endtask

    task automatic capacity_overlay();
      string name;
      edit_result_t result;
      name = "capacity, overlay";
      routes.clear();
      start_overlay(name);
      for (int unsigned i = 0; i < 256; i++) begin
        set_child(2 * i, 1'b1, random_pointer(), $sformatf("%s: child at %0d", name, 2 * i),
                  i % 32 == 31);
      end
      report(driver.vif.runs == RUN_LIMIT, {name, ": 512 runs"}, $sformatf(
             "%0d runs", driver.vif.runs));
      driver.edit(child_edit(511, 1'b1, random_pointer()), result);
      report(
          !result.timeout && result.capacity && !result.error && (result.runs == 513) &&
             (driver.vif.runs == RUN_LIMIT),
          {name, ": 513th run refused"}, $sformatf(
          "capacity %0d runs %0d, list %0d", result.capacity, result.runs, driver.vif.runs));
      driver.edit(prefix_edit(12, 'h123, 1'b1, random_result(), 12), result);
      report(
          !result.timeout && result.capacity && (result.runs == 514) &&
             (driver.vif.runs == RUN_LIMIT),
          {name, ": 514th run refused"}, $sformatf(
          "capacity %0d runs %0d, list %0d", result.capacity, result.runs, driver.vif.runs));
      check({name, ": unchanged after the refusals"});
      set_child(0, 1'b0, '0, {name, ": clear at 512 runs"});
      set_child(1, 1'b1, routes.child[2], {name, ": child equal to its neighbour"});
      report(driver.vif.runs == RUN_LIMIT - 1, {name, ": merged"}, $sformatf(
             "%0d runs", driver.vif.runs));
    endtask

    // a list loaded whole, then edited
    task automatic loaded(int unsigned routes_wanted);
      root_entry_t list[$];
      string name;
      name = "loaded list";
      routes.clear();
      direct.clear();
      overlay = 1'b0;
      for (int unsigned i = 0; i < routes_wanted; i++) begin
        int unsigned length;
        length = $urandom_range(1, MAX_LENGTH);
        void'(routes.set_prefix(
            length, $urandom_range(0, (1 << length) - 1), 1'b1, random_result()
        ));
        if (chance(30))
          void'(routes.set_child($urandom_range(0, VALUES - 1), 1'b1, random_pointer()));
      end
      if (compact_runs() > RUN_LIMIT) begin
        start_compact(name);
        return;
      end
      compact_list(list);
      load_list(list, $sformatf("%s: load %0d runs", name, list.size()));
      check({name, ": as loaded"});
      for (int unsigned i = 0; i < 6; i++) random_operation($sformatf("%s: edit %0d", name, i));
    endtask

    // uncorrectable and corrected words in the list memory
    task automatic errors();
      string name;
      root_entry_t list[$];
      edit_result_t result;
      int unsigned entry;
      int unsigned runs_before;
      int unsigned events;
      name = "list memory errors";
      routes.clear();
      direct.clear();
      overlay = 1'b0;
      for (int unsigned i = 0; i < 20; i++) begin
        void'(routes.set_prefix(16, 3 * i + 1, 1'b1, random_result()));
      end
      void'(compact_runs());
      compact_list(list);
      load_list(list, {name, ": load"});

      // a double-bit error fails the edit, which leaves the list alone
      entry = 21;
      runs_before = driver.vif.runs;
      events = driver.uncorrectable_events;
      driver.inject(entry, 2);
      driver.edit(prefix_edit(16, 'h4000, 1'b1, random_result(), 16), result);
      report(
          !result.timeout && result.error && !result.capacity && (driver.vif.runs == runs_before) &&
             (driver.uncorrectable_events > events),
          {name, ": uncorrectable word fails the edit"}, $sformatf(
          "error %0d capacity %0d runs %0d events %0d",
          result.error,
          result.capacity,
          driver.vif.runs,
          driver.uncorrectable_events - events
          ));

      // the emitted node carries the word's quarter poisoned, and the fence line too when the
      // word is the first of its run line
      clear_poison();
      expect_poison[entry/ENTRIES_PER_LINE][(entry%ENTRIES_PER_LINE)/QUARTER_ENTRIES] = 1'b1;
      check({name, ": poisoned quarter"}, 1'b1);
      load_list(list, {name, ": reload"});
      entry = 16;
      driver.inject(entry, 2);
      clear_poison();
      expect_poison[1][0] = 1'b1;
      expect_poison[lines_for(list.size())] = '1;
      check({name, ": poisoned fence line"}, 1'b1);

      // a single-bit error is corrected and counted
      load_list(list, {name, ": reload"});
      events = driver.corrected_events;
      driver.inject(5, 1);
      void'(routes.set_prefix(16, 'h4000, 1'b1, random_result()));
      driver.edit(prefix_edit(16, 'h4000, 1'b1, routes.result[routes.position(16, 'h4000)], 16),
                  result);
      report(!result.timeout && !result.error && (driver.corrected_events > events), {
             name, ": corrected word"}, $sformatf(
             "error %0d events %0d", result.error, driver.corrected_events - events));
      check({name, ": table after the corrected read"});

      // an edit of a list never loaded since reset is refused
      reset_block(2);
      driver.edit(prefix_edit(8, 1, 1'b1, random_result(), 8), result);
      report(!result.timeout && result.error && (driver.vif.runs == 0), {name, ": edit with no list"
             }, $sformatf("error %0d runs %0d", result.error, driver.vif.runs));
    endtask

    // reset during an edit and during an emission, then a load in the first cycle after it
    task automatic resets();
      string name;
      root_entry_t list[$];
      edit_result_t result;
      bit timeout;
      name = "reset";
      start_compact(name);
      for (int unsigned i = 0; i < 40; i++) add(16, 5 * i, random_result(), name, 1'b0);
      check({name, ": runs_before"});

      for (int unsigned round = 0; round < 2; round++) begin
        int unsigned transfers;
        transfers = driver.reset_transfers;
        if (round == 0) begin
          driver.vif.edit_valid = 1'b1;
          driver.vif.edit_prefix = 'h8000;
          driver.vif.edit_length = 1;
          driver.vif.edit_scope = 1;
          driver.vif.edit_leaf_valid = 1'b1;
          driver.vif.edit_leaf_result = random_result();
          driver.vif.edit_leaf_length = 1;
          driver.vif.edit_child_mode = CHILD_PASS;
          @(negedge driver.vif.clk);
          driver.vif.edit_valid = 1'b0;
          repeat ($urandom_range(3, 40)) @(negedge driver.vif.clk);
        end else begin
          driver.ready_percent  = 0;
          driver.vif.emit_valid = 1'b1;
          @(negedge driver.vif.clk);
          driver.vif.emit_valid = 1'b0;
          repeat (6) @(negedge driver.vif.clk);
        end
        driver.vif.rst_n = 1'b0;
        @(negedge driver.vif.clk);
        driver.vif.load_valid = 1'b1;
        driver.vif.load_entry =
            make_run(0, ROOT_OVERRIDE, MAX_LENGTH, 1'b0, '0, 0, CHILD_CLEAR, '0);
        driver.vif.load_last = 1'b1;
        repeat (2) @(negedge driver.vif.clk);
        report((driver.reset_transfers == transfers) && (driver.vif.runs == 0), $sformatf(
               "%s %0d: quiet during reset", name, round), $sformatf(
               "%0d cycles with a port open, %0d runs",
               driver.reset_transfers - transfers,
               driver.vif.runs
               ));
        driver.ready_percent = 70;

        // the load is presented in the first cycle after the reset ends
        driver.vif.rst_n = 1'b1;
        driver.wait_ready(driver.vif.load_ready, timeout);
        @(negedge driver.vif.clk);
        driver.vif.load_valid = 1'b0;
        repeat (2) @(negedge driver.vif.clk);
        report(
            !timeout && (driver.vif.runs == 1) && !driver.vif.line_valid, $sformatf(
            "%s %0d: load after reset", name, round), $sformatf(
            "timeout %0d runs %0d line valid %0d", timeout, driver.vif.runs, driver.vif.line_valid
            ));
        routes.clear();
        overlay = 1'b0;
        check($sformatf("%s %0d: empty compact root", name, round));
        add(8, 'h55, random_result(), $sformatf("%s %0d: add after reset", name, round));
      end
      driver.edit(prefix_edit(8, 'h55, 1'b0, '0, 0), result);
      report(!result.timeout && !result.error, {name, ": delete after reset"});
      void'(routes.set_prefix(8, 'h55, 1'b0, '0));
      check({name, ": table after reset"});
    endtask

    // full-rate line port: lines leave in consecutive cycles when the receiver is always ready
    task automatic line_rate();
      string name;
      node_ptr_t root;
      int unsigned numbers[ROOT_FENCE_ENTRIES];
      int unsigned fence_number;
      line_out_t got[$];
      bit timeout;
      int unsigned first_cycle;
      int unsigned cycle;
      name = "line rate";
      start_compact(name);
      for (int unsigned i = 0; i < 120; i++) add(16, 2 * i, random_result(), name, 1'b0);
      driver.ready_percent = 100;
      fork
        begin
          driver.emit(lines_for(driver.vif.runs), format_for(driver.vif.runs), root, numbers,
                      fence_number, got, timeout);
        end
        begin
          cycle = 0;
          first_cycle = 0;
          driver.line_gaps = 0;
          while (!(driver.vif.line_valid && driver.vif.line_last)) begin
            @(negedge driver.vif.clk);
            cycle++;
            if (driver.vif.line_valid && (first_cycle == 0)) first_cycle = cycle;
            if ((first_cycle != 0) && !driver.vif.line_valid) driver.line_gaps++;
          end
        end
      join
      driver.ready_percent = 70;
      report(!timeout && (got.size() == lines_for(driver.vif.runs) + 1) && (driver.line_gaps == 0),
             {name, ": 16 run lines and a fence line back to back"}, $sformatf(
             "%0d lines, %0d idle cycles between them", got.size(), driver.line_gaps));
      foreach (got[i]) memory.write(got[i]);
    endtask

    // random prefixes nest under a few anchors
    function void random_prefix(ref int unsigned anchors[$], output int unsigned length,
                                output int unsigned value);
      int unsigned key;
      length = chance(30) ? $urandom_range(1, 7) : $urandom_range(8, MAX_LENGTH);
      key = chance(20) ? $urandom_range(0, VALUES - 1) :
          anchors[$urandom_range(0, anchors.size()-1)] ^ $urandom_range(0, 255);
      value = key >> (KEY_BITS - length);
    endfunction

    int unsigned anchors[$];

    task automatic random_operation(string name);
      int unsigned choice;
      int unsigned length;
      int unsigned value;
      int unsigned key;
      if (anchors.size() == 0) begin
        for (int unsigned i = 0; i < 6; i++) anchors.push_back($urandom_range(0, VALUES - 1));
      end
      choice = $urandom_range(0, 99);
      if ((routes.route_positions.size() == 0) && (choice < 60)) choice = 0;
      if (choice < 35) begin
        do random_prefix(anchors, length, value); while (routes.has(length, value));
        add(length, value, random_result(), $sformatf(
            "%s: add %04x/%0d", name, value << (KEY_BITS - length), length));
      end else if ((choice < 50) && (routes.route_positions.size() != 0)) begin
        int unsigned p;
        p = routes.route_positions[$urandom_range(0, routes.route_positions.size()-1)];
        length = routes.position_length(p);
        value = p - (1 << length);
        add(length, value, random_result(), $sformatf(
            "%s: modify %04x/%0d", name, value << (KEY_BITS - length), length));
      end else if ((choice < 82) && (routes.route_positions.size() != 0)) begin
        int unsigned p;
        p = routes.route_positions[$urandom_range(0, routes.route_positions.size()-1)];
        length = routes.position_length(p);
        value = p - (1 << length);
        remove(length, value, $sformatf(
               "%s: delete %04x/%0d", name, value << (KEY_BITS - length), length));
      end else if ((choice < 94) || (routes.child_keys.size() == 0)) begin
        random_prefix(anchors, length, value);
        key = (value << (KEY_BITS - length)) | $urandom_range(0, (1 << (KEY_BITS - length)) - 1);
        set_child(key, 1'b1, random_pointer(), $sformatf("%s: child of %04x", name, key));
      end else begin
        key = routes.child_keys[$urandom_range(0, routes.child_keys.size()-1)];
        set_child(key, 1'b0, '0, $sformatf("%s: clear child of %04x", name, key));
      end
    endtask

    task automatic random_compact(int unsigned operations);
      anchors.delete();
      start_compact("random compact");
      for (int unsigned i = 0; i < operations; i++) begin
        driver.ready_percent = $urandom_range(20, 100);
        random_operation($sformatf("random compact %0d", i));
      end
    endtask

    // drains at random points keep each overlay well below the run limit
    task automatic random_overlay(int unsigned operations);
      int unsigned since_drain;
      anchors.delete();
      routes.clear();
      for (int unsigned i = 0; i < 24; i++) begin
        int unsigned length;
        length = $urandom_range(1, MAX_LENGTH);
        void'(routes.set_prefix(
            length, $urandom_range(0, (1 << length) - 1), 1'b1, random_result()
        ));
      end
      start_overlay("random overlay");
      since_drain = 0;
      for (int unsigned i = 0; i < operations; i++) begin
        driver.ready_percent = $urandom_range(20, 100);
        random_operation($sformatf("random overlay %0d", i));
        since_drain++;
        if ((since_drain >= 60) || chance(4)) begin
          drain("random overlay");
          check($sformatf("random overlay %0d: after the drain", i));
          since_drain = 0;
        end
      end
    endtask

    task automatic run(int unsigned operations);
      driver.quiet_inputs();
      driver.vif.line_ready = 1'b0;
      driver.vif.rst_n = 1'b0;
      fork
        driver.monitor();
      join_none
      repeat (3) @(negedge driver.vif.clk);
      driver.vif.rst_n = 1'b1;
      @(negedge driver.vif.clk);

      nested(1'b0, 1'b0);
      nested(1'b1, 1'b0);
      nested(1'b1, 1'b1);
      composition();
      edges(1'b0);
      edges(1'b1);
      capacity_compact();
      capacity_overlay();
      loaded(30);
      loaded(90);
      errors();
      line_rate();
      resets();
      random_compact(operations);
      random_overlay(operations);

      $display("nodes: %0d quarter, %0d half, %0d line, %0d fence; %0d refused for capacity",
               format_count[FORMAT_QUARTER], format_count[FORMAT_HALF], format_count[FORMAT_LINE],
               format_count[FORMAT_FENCE], capacity_count);
      $display("longest edit %0d cycles over a list of %0d runs", longest_edit, longest_edit_runs);
      if (driver.stalls != 0) begin
        $display("FAIL %0d handshakes waited %0d cycles", driver.stalls, WAIT_LIMIT);
        failed++;
      end
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
