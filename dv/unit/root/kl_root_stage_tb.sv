module kl_root_stage_tb;
  import kl_pkg::*;

  localparam int unsigned ROOT_FENCE_LINES = 64;
  localparam int unsigned ROOT_RUN_LINES = 256;
  localparam int unsigned FENCE_ADDR_W = $clog2(ROOT_FENCE_LINES);
  localparam int unsigned RUN_ADDR_W = $clog2(ROOT_RUN_LINES);
  localparam int unsigned DESCRIPTOR_LINES = 4096;
  localparam int unsigned DESCRIPTOR_ADDR_W = 12;
  localparam int unsigned NODE_WORDS = 4;
  localparam int unsigned ENTRY_W = 80;
  localparam int unsigned FENCE_WORD_W = 320;
  localparam int unsigned RUN_WORD_W = 320;
  localparam int unsigned INIT_LINES = 65536;
  localparam int unsigned RANDOM_LOOKUPS = 6000;
  localparam int unsigned ECC_EVENTS = 7;

  // timing from the sampling offsets, counted from the cycle that presents the lookup
  localparam longint DESCRIPTOR_RETURN = 2;
  localparam longint FENCE_RETURN = 4;
  localparam longint RUN_RETURN = 6;
  localparam longint TOKEN_DUE = 6;
  localparam longint SLOT_RETURN = 2;

  // write-slot cycles, (15 + offset) mod 16
  localparam logic [SLOT_W-1:0] DESCRIPTOR_SLOT = SLOT_W'((15 + 1) % 16);
  localparam logic [SLOT_W-1:0] FENCE_SLOT = SLOT_W'((15 + 3) % 16);
  localparam logic [SLOT_W-1:0] RUN_SLOT = SLOT_W'((15 + 5) % 16);

  // event positions and memory numbers
  localparam int unsigned EVENT_DESCRIPTOR = 0;
  localparam int unsigned EVENT_FENCE = 1;
  localparam int unsigned EVENT_RUN = 2;
  localparam int unsigned EVENT_DIRECT = 3;

  localparam int unsigned WIDE_W = 2048;
  typedef logic [WIDE_W-1:0] wide_t;

  typedef enum int unsigned {
    ERR_NONE,
    ERR_SINGLE,
    ERR_DOUBLE
  } error_e;

  typedef error_e word_errors_t[NODE_WORDS];

  // secded written from the code description: positions 1 to K + r, check bit j at 2^j
  function automatic int unsigned check_width(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned DESCRIPTOR_CODE_W = DESCRIPTOR_W + check_width(DESCRIPTOR_W);
  localparam int unsigned FENCE_CODE_W = FENCE_WORD_W + check_width(FENCE_WORD_W);
  localparam int unsigned RUN_CODE_W = RUN_WORD_W + check_width(RUN_WORD_W);
  localparam int unsigned DIRECT_CODE_W = DIRECT_ENTRY_W + check_width(DIRECT_ENTRY_W);

  function automatic wide_t encode(wide_t data, int unsigned data_w);
    /* verilator no_inline_task */
    int unsigned r;
    int unsigned position;
    logic [15:0] check;
    logic parity;
    wide_t code;
    r = check_width(data_w) - 1;
    check = '0;
    parity = 1'b0;
    position = 0;
    for (int unsigned d = 0; d < data_w; d++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned j = 0; j < r; j++) begin
        if (((position >> j) & 1) == 1) check[j] = check[j] ^ data[d];
      end
      parity = parity ^ data[d];
    end
    for (int unsigned j = 0; j < r; j++) parity = parity ^ check[j];
    check[r] = parity;
    code = '0;
    for (int unsigned d = 0; d < data_w; d++) code[d] = data[d];
    for (int unsigned j = 0; j <= r; j++) code[data_w+j] = check[j];
    return code;
  endfunction

  function automatic wide_t corrupt(wide_t code, int unsigned code_w, error_e error);
    /* verilator no_inline_task */
    int unsigned first;
    int unsigned second;
    first  = $urandom_range(code_w - 1, 0);
    second = (first + 1 + $urandom_range(code_w - 2, 0)) % code_w;
    if (error != ERR_NONE) code[first] = !code[first];
    if (error == ERR_DOUBLE) code[second] = !code[second];
    return code;
  endfunction

  function automatic wide_t code_line(wide_t data, int unsigned words, int unsigned word_w,
                                      word_errors_t errors);
    /* verilator no_inline_task */
    int unsigned code_w;
    wide_t mask;
    wide_t line;
    wide_t word;
    code_w = word_w + check_width(word_w);
    mask   = (wide_t'(1) << word_w) - 1;
    line   = '0;
    for (int unsigned w = 0; w < words; w++) begin
      word = (data >> (w * word_w)) & mask;
      line = line | (corrupt(encode(word, word_w), code_w, errors[w]) << (w * code_w));
    end
    return line;
  endfunction

  // dut
  logic clk;
  logic rst_n;
  longint cycle = 0;
  logic [SLOT_W-1:0] slot;
  logic init_active;
  logic [INIT_INDEX_W-1:0] init_index;
  lookup_t lookup_in;
  walk_token_t token;
  logic flip_valid;
  logic [VRF_W-1:0] flip_vrf;
  logic descriptor_slot_valid;
  logic descriptor_slot_write;
  logic [DESCRIPTOR_ADDR_W-1:0] descriptor_slot_addr;
  descriptor_t descriptor_slot_wdata;
  logic descriptor_slot_poison;
  logic descriptor_slot_rvalid;
  descriptor_t descriptor_slot_rdata;
  logic descriptor_slot_rerror;
  logic fence_slot_valid;
  logic fence_slot_write;
  logic [FENCE_ADDR_W-1:0] fence_slot_addr;
  root_fence_line_t fence_slot_wdata;
  logic [NODE_WORDS-1:0] fence_slot_wmask;
  logic [NODE_WORDS-1:0] fence_slot_poison;
  logic fence_slot_rvalid;
  root_fence_line_t fence_slot_rdata;
  logic [NODE_WORDS-1:0] fence_slot_rerror;
  logic run_slot_valid;
  logic run_slot_write;
  logic [RUN_ADDR_W-1:0] run_slot_addr;
  logic [ROOT_RUN_LINE_W-1:0] run_slot_wdata;
  logic [NODE_WORDS-1:0] run_slot_wmask;
  logic [NODE_WORDS-1:0] run_slot_poison;
  logic run_slot_rvalid;
  logic [ROOT_RUN_LINE_W-1:0] run_slot_rdata;
  logic [NODE_WORDS-1:0] run_slot_rerror;
  logic direct_slot_valid;
  logic [1:0] direct_slot_root;
  logic direct_slot_write;
  logic [ROOT_BITS-1:0] direct_slot_addr;
  direct_entry_t direct_slot_wdata;
  logic direct_slot_poison;
  logic direct_slot_rvalid;
  direct_entry_t direct_slot_rdata;
  logic direct_slot_rerror;
  ecc_event_t [ECC_EVENTS-1:0] ecc;

  kl_root_stage #(
      .ROOT_FENCE_LINES(ROOT_FENCE_LINES),
      .ROOT_RUN_LINES  (ROOT_RUN_LINES)
  ) dut (
      .i_clk                   (clk),
      .i_rst_n                 (rst_n),
      .i_slot                  (slot),
      .i_init_active           (init_active),
      .i_init_index            (init_index),
      .i_lookup                (lookup_in),
      .o_token                 (token),
      .i_flip_valid            (flip_valid),
      .i_flip_vrf              (flip_vrf),
      .i_descriptor_slot_valid (descriptor_slot_valid),
      .i_descriptor_slot_write (descriptor_slot_write),
      .i_descriptor_slot_addr  (descriptor_slot_addr),
      .i_descriptor_slot_wdata (descriptor_slot_wdata),
      .i_descriptor_slot_wmask (1'b1),
      .i_descriptor_slot_poison(descriptor_slot_poison),
      .o_descriptor_slot_rvalid(descriptor_slot_rvalid),
      .o_descriptor_slot_rdata (descriptor_slot_rdata),
      .o_descriptor_slot_rerror(descriptor_slot_rerror),
      .i_root_fence_slot_valid (fence_slot_valid),
      .i_root_fence_slot_write (fence_slot_write),
      .i_root_fence_slot_addr  (fence_slot_addr),
      .i_root_fence_slot_wdata (fence_slot_wdata),
      .i_root_fence_slot_wmask (fence_slot_wmask),
      .i_root_fence_slot_poison(fence_slot_poison),
      .o_root_fence_slot_rvalid(fence_slot_rvalid),
      .o_root_fence_slot_rdata (fence_slot_rdata),
      .o_root_fence_slot_rerror(fence_slot_rerror),
      .i_root_run_slot_valid   (run_slot_valid),
      .i_root_run_slot_write   (run_slot_write),
      .i_root_run_slot_addr    (run_slot_addr),
      .i_root_run_slot_wdata   (run_slot_wdata),
      .i_root_run_slot_wmask   (run_slot_wmask),
      .i_root_run_slot_poison  (run_slot_poison),
      .o_root_run_slot_rvalid  (run_slot_rvalid),
      .o_root_run_slot_rdata   (run_slot_rdata),
      .o_root_run_slot_rerror  (run_slot_rerror),
      .i_direct_slot_valid     (direct_slot_valid),
      .i_direct_slot_root      (direct_slot_root),
      .i_direct_slot_write     (direct_slot_write),
      .i_direct_slot_addr      (direct_slot_addr),
      .i_direct_slot_wdata     (direct_slot_wdata),
      .i_direct_slot_wmask     (1'b1),
      .i_direct_slot_poison    (direct_slot_poison),
      .o_direct_slot_rvalid    (direct_slot_rvalid),
      .o_direct_slot_rdata     (direct_slot_rdata),
      .o_direct_slot_rerror    (direct_slot_rerror),
      .o_ecc                   (ecc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign slot = SLOT_W'(cycle);

  // expectations
  class token_expect;
    longint due;
    walk_token_t expected;
    bit miss_known;
    string label;
  endclass

  class slot_expect;
    longint due;
    wide_t data;
    logic [NODE_WORDS-1:0] rerror;
    string label;
  endclass

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic [23:0] line;
  } event_expect_t;

  localparam int unsigned SLOT_PORTS = 4;
  localparam int unsigned PORT_DESCRIPTOR = 0;
  localparam int unsigned PORT_FENCE = 1;
  localparam int unsigned PORT_RUN = 2;
  localparam int unsigned PORT_DIRECT = 3;

  // reference model and scoreboard
  class root_model;
    descriptor_t descriptor_table[DESCRIPTOR_LINES];
    error_e descriptor_errors[DESCRIPTOR_LINES];
    root_fence_line_t fence_table[ROOT_FENCE_LINES];
    error_e fence_errors[ROOT_FENCE_LINES][NODE_WORDS];
    logic [ROOT_RUN_LINE_W-1:0] run_table[ROOT_RUN_LINES];
    error_e run_errors[ROOT_RUN_LINES][NODE_WORDS];
    direct_entry_t direct_table[NUM_DIRECT_ROOTS][DIRECT_ENTRIES];
    error_e direct_errors[NUM_DIRECT_ROOTS][DIRECT_ENTRIES];
    logic bank[NUM_VRF];
    logic [ROOT_BITS-1:0] interesting[$];

    token_expect token_queue[$];
    slot_expect slot_queue[SLOT_PORTS][$];
    event_expect_t event_table[longint];

    int unsigned passed;
    int unsigned failed;
    longint now;

    function void check(bit condition, string message);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL cycle %0d: %s", now, message);
      end
    endfunction

    // reads as seen by the ecc event outputs, a lookup's run read counting its node's words only
    function void expect_read(longint due, int unsigned event_index, int unsigned line,
                              word_errors_t errors, int unsigned words,
                              logic [NODE_WORDS-1:0] counted = '1);
      event_expect_t value;
      value = '{corrected: 1'b0, uncorrectable: 1'b0, line: 24'(line)};
      for (int unsigned w = 0; w < words; w++) begin
        if (!counted[w]) continue;
        if (errors[w] == ERR_SINGLE) value.corrected = 1'b1;
        if (errors[w] == ERR_DOUBLE) value.uncorrectable = 1'b1;
      end
      if (value.corrected || value.uncorrectable) event_table[due*8+event_index] = value;
    endfunction

    static function word_errors_t one_word(error_e error);
      word_errors_t errors;
      errors = '{ERR_NONE, ERR_NONE, ERR_NONE, ERR_NONE};
      errors[0] = error;
      return errors;
    endfunction

    function root_entry_t run_entry(int unsigned line, int unsigned index);
      return run_table[line][index*ENTRY_W+:ENTRY_W];
    endfunction

    // reference model of the root stage, from the root combine rules
    function token_expect predict(lookup_t lookup, longint presented);
      token_expect e;
      logic [ROOT_BITS-1:0] key;
      int unsigned descriptor_line;
      int unsigned fence_line;
      int unsigned run_line;
      descriptor_t descriptor;
      direct_entry_t direct;
      root_fence_line_t fence;
      root_entry_t selected;
      root_entry_t entry;
      bit run_read;
      bit found;
      bit error;
      logic [NODE_WORDS-1:0] used;
      logic leaf_valid;
      result_t leaf_result;
      logic [ROOT_LENGTH_W-1:0] leaf_length;
      logic child_valid;
      node_ptr_t child;

      e = new;
      e.due = presented + TOKEN_DUE;
      e.expected = '0;
      e.expected.lookup = lookup;
      key = lookup.key[ADDR_W-1-:ROOT_BITS];

      // descriptor
      descriptor_line = {bank[lookup.vrf], lookup.vrf, lookup.family};
      descriptor = descriptor_table[descriptor_line];
      expect_read(presented + DESCRIPTOR_RETURN, EVENT_DESCRIPTOR, descriptor_line, one_word(
                  descriptor_errors[descriptor_line]), 1);
      e.expected.miss_action = descriptor.miss_action;
      e.miss_known = descriptor_errors[descriptor_line] != ERR_DOUBLE;
      if (!e.miss_known) begin
        e.expected.ecc_error = 1'b1;
        return e;
      end
      if (!descriptor.valid) return e;

      // direct entry and root fence, read together
      error  = 1'b0;
      direct = '0;
      if (descriptor.direct) begin
        expect_read(presented + FENCE_RETURN, EVENT_DIRECT + descriptor.direct_index, key, one_word(
                    direct_errors[descriptor.direct_index][key]), 1);
        if (direct_errors[descriptor.direct_index][key] == ERR_DOUBLE) error = 1'b1;
        else direct = direct_table[descriptor.direct_index][key];
      end
      run_read = 1'b0;
      run_line = 0;
      if (descriptor.root_valid) begin
        if (descriptor.root.format == FORMAT_FENCE) begin
          fence_line = descriptor.root.line % ROOT_FENCE_LINES;
          fence = fence_table[fence_line];
          expect_read(presented + FENCE_RETURN, EVENT_FENCE, fence_line, fence_errors[fence_line],
                      NODE_WORDS);
          for (int unsigned w = 0; w < NODE_WORDS; w++) begin
            if (fence_errors[fence_line][w] == ERR_DOUBLE) error = 1'b1;
          end
          for (int unsigned i = 0; i < ROOT_FENCE_ENTRIES; i++) begin
            if (fence.entry[i].valid && (fence.entry[i].boundary <= key)) begin
              run_read = 1'b1;
              run_line = fence.entry[i].line % ROOT_RUN_LINES;
            end
          end
        end else begin
          run_read = 1'b1;
          run_line = descriptor.root.line % ROOT_RUN_LINES;
        end
      end
      if (error) begin
        e.expected.ecc_error = 1'b1;
        return e;
      end

      // root entry
      found = 1'b0;
      selected = '0;
      if (run_read) begin
        for (int unsigned q = 0; q < NODE_WORDS; q++) begin
          case (descriptor.root.format)
            FORMAT_QUARTER: used[q] = q == descriptor.root.quarter;
            FORMAT_HALF:
            used[q] = (q == descriptor.root.quarter) || (q == descriptor.root.quarter + 1);
            default: used[q] = 1'b1;
          endcase
          if (used[q] && (run_errors[run_line][q] == ERR_DOUBLE)) error = 1'b1;
        end
        expect_read(presented + RUN_RETURN, EVENT_RUN, run_line, run_errors[run_line], NODE_WORDS,
                    used);
        if (error) begin
          e.expected.ecc_error = 1'b1;
          return e;
        end
        for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
          entry = run_entry(run_line, i);
          if (used[i/4] && (entry.kind != ROOT_EMPTY) && (entry.boundary <= key)) begin
            found = 1'b1;
            selected = entry;
          end
        end
      end

      // combine
      leaf_valid = direct.leaf_valid;
      leaf_result = direct.leaf_result;
      leaf_length = direct.leaf_length;
      child_valid = direct.child_valid;
      child = direct.child;
      if (found && (selected.kind == ROOT_OVERRIDE)) begin
        if (!direct.leaf_valid || (direct.leaf_length <= selected.scope_length)) begin
          leaf_valid  = selected.leaf_valid;
          leaf_result = selected.leaf_result;
          leaf_length = selected.leaf_length;
        end
        if (selected.child_mode == CHILD_REPLACE) begin
          child_valid = 1'b1;
          child = selected.child;
        end else if (selected.child_mode == CHILD_CLEAR) begin
          child_valid = 1'b0;
        end
      end
      if (leaf_valid) begin
        e.expected.best = '{valid: 1'b1, result: leaf_result, length: LENGTH_W'(leaf_length)};
      end else if (descriptor.default_valid) begin
        e.expected.best = '{valid: 1'b1, result: descriptor.default_result, length: '0};
      end
      e.expected.walk_active = child_valid;
      if (child_valid) e.expected.node = child;
      return e;
    endfunction

    // output checks, once per cycle
    function void check_token(walk_token_t observed);
      token_expect e;
      if (observed.lookup.valid) begin
        if (token_queue.size() == 0) begin
          check(1'b0, $sformatf(
                "token with no lookup outstanding, cb index %0d", observed.lookup.cb_index));
          return;
        end
        e = token_queue.pop_front();
        check(e.due == now, $sformatf("%s: token in cycle %0d, due %0d", e.label, now, e.due));
        check(observed.lookup == e.expected.lookup, $sformatf("%s: lookup not carried", e.label));
        check(observed.ecc_error == e.expected.ecc_error, $sformatf(
              "%s: ecc_error %0d, expected %0d", e.label, observed.ecc_error, e.expected.ecc_error
              ));
        check(observed.walk_active == e.expected.walk_active, $sformatf(
              "%s: walk_active %0d, expected %0d",
              e.label,
              observed.walk_active,
              e.expected.walk_active
              ));
        if (e.miss_known) begin
          check(observed.miss_action == e.expected.miss_action, $sformatf(
                "%s: miss action %0d, expected %0d",
                e.label,
                observed.miss_action,
                e.expected.miss_action
                ));
        end
        if (!e.expected.ecc_error) begin
          check(
              (observed.best.valid == e.expected.best.valid) &&
                  (!e.expected.best.valid || (observed.best == e.expected.best)),
              $sformatf(
              "%s: best %0d/%h/%0d, expected %0d/%h/%0d",
              e.label,
              observed.best.valid,
              observed.best.result,
              observed.best.length,
              e.expected.best.valid,
              e.expected.best.result,
              e.expected.best.length
              ));
        end
        if (e.expected.walk_active) begin
          check(observed.node == e.expected.node, $sformatf(
                "%s: node %h, expected %h", e.label, observed.node, e.expected.node));
        end
      end else if ((token_queue.size() != 0) && (token_queue[0].due <= now)) begin
        e = token_queue.pop_front();
        check(1'b0, $sformatf("%s: no token in cycle %0d", e.label, now));
      end
    endfunction

    function void check_events(ecc_event_t [ECC_EVENTS-1:0] events);
      event_expect_t value;
      longint key;
      for (int unsigned m = 0; m < ECC_EVENTS; m++) begin
        key = now * 8 + m;
        if (event_table.exists(key)) begin
          value = event_table[key];
          event_table.delete(key);
          check(
              (events[m].corrected == value.corrected) &&
                    (events[m].uncorrectable == value.uncorrectable) && (events[m].line == value.line) &&
                    (events[m].memory == 8'(m)),
              $sformatf(
              "ecc event %0d: %0d/%0d line %0d memory %0d, expected %0d/%0d line %0d",
              m,
              events[m].corrected,
              events[m].uncorrectable,
              events[m].line,
              events[m].memory,
              value.corrected,
              value.uncorrectable,
              value.line
              ));
        end else if (events[m].corrected || events[m].uncorrectable) begin
          check(1'b0, $sformatf(
                "unexpected ecc event %0d: %0d/%0d line %0d",
                m,
                events[m].corrected,
                events[m].uncorrectable,
                events[m].line
                ));
        end
      end
    endfunction

    function void check_slot_return(int unsigned port, logic rvalid, wide_t rdata,
                                    logic [NODE_WORDS-1:0] rerror, int unsigned words,
                                    int unsigned word_w);
      slot_expect e;
      wide_t mask;
      bit same;
      if (rvalid) begin
        if (slot_queue[port].size() == 0) begin
          check(1'b0, $sformatf("slot read data on port %0d with no read outstanding", port));
          return;
        end
        e = slot_queue[port].pop_front();
        mask = (wide_t'(1) << word_w) - 1;
        same = 1'b1;
        for (int unsigned w = 0; w < words; w++) begin
          if (!e.rerror[w] && ((rdata >> (w * word_w) & mask) != (e.data >> (w * word_w) & mask)))
            same = 1'b0;
        end
        check(e.due == now, $sformatf("%s: read data in cycle %0d, due %0d", e.label, now, e.due));
        check(same, $sformatf("%s: read data differs", e.label));
        check(rerror == e.rerror, $sformatf("%s: rerror %b, expected %b", e.label, rerror, e.rerror
              ));
      end else if ((slot_queue[port].size() != 0) && (slot_queue[port][0].due <= now)) begin
        e = slot_queue[port].pop_front();
        check(1'b0, $sformatf("%s: no read data in cycle %0d", e.label, now));
      end
    endfunction


    // lookups and write-slot reads issued in the current cycle
    int unsigned tag;

    function lookup_t issue(int unsigned vrf, logic family, logic [ROOT_BITS-1:0] key,
                            string label);
      lookup_t l;
      token_expect e;
      l = '0;
      l.valid = 1'b1;
      l.cb_index = CB_INDEX_W'(tag);
      l.epoch = EPOCH_W'($urandom);
      l.vrf = VRF_W'(vrf);
      l.family = family;
      l.pass = 1'b0;
      l.key = {key, 48'($urandom), 32'($urandom), 32'($urandom)};
      if (family == FAMILY_IPV4) l.key[95:0] = '0;
      l.hash = HASH_W'($urandom);
      tag++;
      e = predict(l, now);
      e.label = $sformatf("%s (vrf %0d key %h)", label, vrf, key);
      token_queue.push_back(e);
      return l;
    endfunction

    function void expect_slot_read(int unsigned port, wide_t data, logic [NODE_WORDS-1:0] rerror,
                                   string label);
      slot_expect e;
      e = new;
      e.due = now + SLOT_RETURN;
      e.data = data;
      e.rerror = rerror;
      e.label = label;
      slot_queue[port].push_back(e);
    endfunction

    static function logic [NODE_WORDS-1:0] double_words(word_errors_t errors);
      logic [NODE_WORDS-1:0] flags;
      for (int unsigned w = 0; w < NODE_WORDS; w++) flags[w] = errors[w] == ERR_DOUBLE;
      return flags;
    endfunction

    function void descriptor_read(int unsigned line);
      expect_slot_read(PORT_DESCRIPTOR, wide_t'(descriptor_table[line]),
                       NODE_WORDS'(descriptor_errors[line] == ERR_DOUBLE), $sformatf(
                       "descriptor slot read %0d", line));
      expect_read(now + SLOT_RETURN, EVENT_DESCRIPTOR, line, one_word(descriptor_errors[line]), 1);
    endfunction

    function void fence_read(int unsigned line);
      expect_slot_read(PORT_FENCE, wide_t'(fence_table[line]), double_words(fence_errors[line]),
                       $sformatf("root fence slot read %0d", line));
      expect_read(now + SLOT_RETURN, EVENT_FENCE, line, fence_errors[line], NODE_WORDS);
    endfunction

    function void run_read(int unsigned line);
      expect_slot_read(PORT_RUN, wide_t'(run_table[line]), double_words(run_errors[line]),
                       $sformatf("root run slot read %0d", line));
      expect_read(now + SLOT_RETURN, EVENT_RUN, line, run_errors[line], NODE_WORDS);
    endfunction

    function void direct_read(int unsigned root, int unsigned index);
      expect_slot_read(PORT_DIRECT, wide_t'(direct_table[root][index]),
                       NODE_WORDS'(direct_errors[root][index] == ERR_DOUBLE), $sformatf(
                       "direct %0d slot read %0d", root, index));
      expect_read(now + SLOT_RETURN, EVENT_DIRECT + root, index, one_word(direct_errors[root][index]
                  ), 1);
    endfunction

    // table contents and their codewords, copied into the ram arrays by flush_tables
    logic [DESCRIPTOR_CODE_W-1:0] descriptor_code[DESCRIPTOR_LINES];
    logic [NODE_WORDS*FENCE_CODE_W-1:0] fence_code[ROOT_FENCE_LINES];
    logic [NODE_WORDS*RUN_CODE_W-1:0] run_code[ROOT_RUN_LINES];
    logic [DIRECT_CODE_W-1:0] direct_code[NUM_DIRECT_ROOTS][DIRECT_ENTRIES];
    int unsigned dirty_memory[$];
    int unsigned dirty_line[$];

    function void store_descriptor(int unsigned line, descriptor_t value, error_e error);
      descriptor_table[line] = value;
      descriptor_errors[line] = error;
      descriptor_code[line] =
          DESCRIPTOR_CODE_W'(code_line(wide_t'(value), 1, DESCRIPTOR_W, one_word(error)));
      dirty_memory.push_back(EVENT_DESCRIPTOR);
      dirty_line.push_back(line);
    endfunction

    function void store_fence(int unsigned line, root_fence_line_t value, word_errors_t errors);
      fence_table[line]  = value;
      fence_errors[line] = errors;
      for (int unsigned i = 0; i < ROOT_FENCE_ENTRIES; i++) begin
        if (value.entry[i].valid) interesting.push_back(value.entry[i].boundary);
      end
      fence_code[line] = (NODE_WORDS * FENCE_CODE_W)
          '(code_line(wide_t'(value), NODE_WORDS, FENCE_WORD_W, errors));
      dirty_memory.push_back(EVENT_FENCE);
      dirty_line.push_back(line);
    endfunction

    function void store_run(int unsigned line, root_entry_t entries[ENTRIES_PER_LINE],
                            word_errors_t errors);
      logic [ROOT_RUN_LINE_W-1:0] value;
      for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
        value[i*ENTRY_W+:ENTRY_W] = entries[i];
        interesting.push_back(entries[i].boundary);
        interesting.push_back(entries[i].boundary - 1'b1);
      end
      run_table[line] = value;
      run_errors[line] = errors;
      run_code[line] = (NODE_WORDS * RUN_CODE_W)
          '(code_line(wide_t'(value), NODE_WORDS, RUN_WORD_W, errors));
      dirty_memory.push_back(EVENT_RUN);
      dirty_line.push_back(line);
    endfunction

    function void store_direct(int unsigned root, int unsigned index, direct_entry_t value,
                               error_e error);
      direct_table[root][index]  = value;
      direct_errors[root][index] = error;
      interesting.push_back(ROOT_BITS'(index));
      direct_code[root][index] =
          DIRECT_CODE_W'(code_line(wide_t'(value), 1, DIRECT_ENTRY_W, one_word(error)));
      dirty_memory.push_back(EVENT_DIRECT + root);
      dirty_line.push_back(index);
    endfunction
  endclass

  root_model model;

  // one cycle: check what this cycle shows, then drive idle inputs
  task automatic tick();
    @(negedge clk);
    model.now = cycle;
    if (rst_n) begin
      model.check_token(token);
      model.check_events(ecc);
      model.check_slot_return(PORT_DESCRIPTOR, descriptor_slot_rvalid,
                              wide_t'(descriptor_slot_rdata), NODE_WORDS'(descriptor_slot_rerror),
                              1, DESCRIPTOR_W);
      model.check_slot_return(PORT_FENCE, fence_slot_rvalid, wide_t'(fence_slot_rdata),
                              fence_slot_rerror, NODE_WORDS, FENCE_WORD_W);
      model.check_slot_return(PORT_RUN, run_slot_rvalid, wide_t'(run_slot_rdata), run_slot_rerror,
                              NODE_WORDS, RUN_WORD_W);
      model.check_slot_return(PORT_DIRECT, direct_slot_rvalid, wide_t'(direct_slot_rdata),
                              NODE_WORDS'(direct_slot_rerror), 1, DIRECT_ENTRY_W);
    end
    lookup_in = '0;
    flip_valid = 1'b0;
    flip_vrf = '0;
    init_active = 1'b0;
    init_index = '0;
    descriptor_slot_valid = 1'b0;
    descriptor_slot_write = 1'b0;
    descriptor_slot_addr = '0;
    descriptor_slot_wdata = '0;
    descriptor_slot_poison = 1'b0;
    fence_slot_valid = 1'b0;
    fence_slot_write = 1'b0;
    fence_slot_addr = '0;
    fence_slot_wdata = '0;
    fence_slot_wmask = '0;
    fence_slot_poison = '0;
    run_slot_valid = 1'b0;
    run_slot_write = 1'b0;
    run_slot_addr = '0;
    run_slot_wdata = '0;
    run_slot_wmask = '0;
    run_slot_poison = '0;
    direct_slot_valid = 1'b0;
    direct_slot_root = '0;
    direct_slot_write = 1'b0;
    direct_slot_addr = '0;
    direct_slot_wdata = '0;
    direct_slot_poison = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_slot(logic [SLOT_W-1:0] target);
    tick();
    while (slot != target) tick();
  endtask

  // drivers for the current cycle
  function automatic void drive_lookup(int unsigned vrf, logic family, logic [ROOT_BITS-1:0] key,
                                       string label);
    lookup_in = model.issue(vrf, family, key, label);
  endfunction

  function automatic void drive_flip(int unsigned vrf);
    flip_valid = 1'b1;
    flip_vrf = VRF_W'(vrf);
    model.bank[vrf] = !model.bank[vrf];
  endfunction

  function automatic void drive_descriptor_read(int unsigned line);
    descriptor_slot_valid = 1'b1;
    descriptor_slot_write = 1'b0;
    descriptor_slot_addr  = DESCRIPTOR_ADDR_W'(line);
    model.descriptor_read(line);
  endfunction

  function automatic void drive_fence_read(int unsigned line);
    fence_slot_valid = 1'b1;
    fence_slot_write = 1'b0;
    fence_slot_addr  = FENCE_ADDR_W'(line);
    model.fence_read(line);
  endfunction

  function automatic void drive_run_read(int unsigned line);
    run_slot_valid = 1'b1;
    run_slot_write = 1'b0;
    run_slot_addr  = RUN_ADDR_W'(line);
    model.run_read(line);
  endfunction

  function automatic void drive_direct_read(int unsigned root, int unsigned index);
    direct_slot_valid = 1'b1;
    direct_slot_root  = 2'(root);
    direct_slot_write = 1'b0;
    direct_slot_addr  = ROOT_BITS'(index);
    model.direct_read(root, index);
  endfunction

  task automatic lookup(int unsigned vrf, logic family, logic [ROOT_BITS-1:0] key, string label);
    tick();
    while (slot == DESCRIPTOR_SLOT) tick();
    drive_lookup(vrf, family, key, label);
  endtask

  task automatic flip(int unsigned vrf);
    wait_slot(DESCRIPTOR_SLOT);
    drive_flip(vrf);
  endtask

  // lookups sent back to back by run_plan
  int unsigned plan_vrf[$];
  logic plan_family[$];
  logic [ROOT_BITS-1:0] plan_key[$];
  string plan_label[$];

  function automatic void plan(int unsigned vrf, logic family, logic [ROOT_BITS-1:0] key,
                               string label);
    plan_vrf.push_back(vrf);
    plan_family.push_back(family);
    plan_key.push_back(key);
    plan_label.push_back(label);
  endfunction

  task automatic run_plan();
    while (plan_vrf.size() != 0) begin
      lookup(plan_vrf.pop_front(), plan_family.pop_front(), plan_key.pop_front(),
             plan_label.pop_front());
    end
  endtask

  // table loading through the ram arrays
  function automatic int unsigned descriptor_line(int unsigned vrf, logic family, logic bank_bit);
    return {bank_bit, VRF_W'(vrf), family};
  endfunction

  // lines stored in the model since the last call go into the ram arrays
  function automatic void flush_tables();
    int unsigned memory;
    int unsigned line;
    while (model.dirty_line.size() != 0) begin
      memory = model.dirty_memory.pop_front();
      line   = model.dirty_line.pop_front();
      case (memory)
        EVENT_DESCRIPTOR: dut.u_descriptor_ram.mem_r[line] = model.descriptor_code[line];
        EVENT_FENCE: dut.u_root_fence_ram.mem_r[line] = model.fence_code[line];
        EVENT_RUN: dut.u_root_run_ram.mem_r[line] = model.run_code[line];
        EVENT_DIRECT: dut.g_direct[0].u_direct_ram.mem_r[line] = model.direct_code[0][line];
        EVENT_DIRECT + 1: dut.g_direct[1].u_direct_ram.mem_r[line] = model.direct_code[1][line];
        EVENT_DIRECT + 2: dut.g_direct[2].u_direct_ram.mem_r[line] = model.direct_code[2][line];
        default: dut.g_direct[3].u_direct_ram.mem_r[line] = model.direct_code[3][line];
      endcase
    end
  endfunction

  // table builders
  class tables;
    static function result_t result(int unsigned index);
      return '{ecmp: index[16], index: NEXT_HOP_W'(index)};
    endfunction

    static function node_ptr_t pointer(node_format_e format, int unsigned line,
                                       int unsigned quarter);
      return '{format: format, line: LINE_W'(line), quarter: 2'(quarter)};
    endfunction

    static function descriptor_t compact(node_format_e format, int unsigned line,
                                         int unsigned quarter, logic default_valid,
                                         int unsigned default_result, action_e miss);
      descriptor_t d;
      d = '0;
      d.valid = 1'b1;
      d.root_valid = 1'b1;
      d.root = pointer(format, line, quarter);
      d.default_valid = default_valid;
      d.default_result = result(default_result);
      d.miss_action = miss;
      d.generation = GENERATION_W'($urandom);
      return d;
    endfunction

    static function descriptor_t direct_root(int unsigned index, logic overlay, int unsigned line,
                                             logic default_valid, int unsigned default_result,
                                             action_e miss);
      descriptor_t d;
      d = compact(FORMAT_LINE, line, 0, default_valid, default_result, miss);
      d.direct = 1'b1;
      d.direct_index = 2'(index);
      d.root_valid = overlay;
      return d;
    endfunction

    static function root_entry_t pass_entry(int unsigned boundary);
      root_entry_t e;
      e = root_entry_t'({$urandom, $urandom, $urandom});
      e.reserved = 11'($urandom);
      e.boundary = ROOT_BITS'(boundary);
      e.kind = ROOT_PASS;
      return e;
    endfunction

    static function root_entry_t empty_entry(int unsigned boundary);
      root_entry_t e;
      e = pass_entry(boundary);
      e.kind = ROOT_EMPTY;
      return e;
    endfunction

    static function root_entry_t override_entry(
        int unsigned boundary, int unsigned scope, logic leaf_valid, int unsigned leaf_result,
        int unsigned leaf_length, child_mode_e mode, node_ptr_t child);
      root_entry_t e;
      e = pass_entry(boundary);
      e.kind = ROOT_OVERRIDE;
      e.scope_length = ROOT_LENGTH_W'(scope);
      e.leaf_valid = leaf_valid;
      e.leaf_result = result(leaf_result);
      e.leaf_length = ROOT_LENGTH_W'(leaf_length);
      e.child_mode = mode;
      e.child = child;
      return e;
    endfunction

    // compact-root run: scope 16, leaf and child defined by the entry
    static function root_entry_t run(int unsigned boundary, logic leaf_valid,
                                     int unsigned leaf_result, int unsigned leaf_length,
                                     logic child_valid, int unsigned child_line);
      return override_entry(
          boundary,
          16,
          leaf_valid,
          leaf_result,
          leaf_length,
          child_valid ? CHILD_REPLACE : CHILD_CLEAR,
          pointer(
              node_format_e'(child_line % 4), child_line, child_line % 4)
      );
    endfunction

    static function direct_entry_t direct_entry(logic leaf_valid, int unsigned leaf_result,
                                                int unsigned leaf_length, logic child_valid,
                                                int unsigned child_line);
      direct_entry_t d;
      d = '0;
      d.reserved = 3'($urandom);
      d.leaf_valid = leaf_valid;
      d.leaf_result = result(leaf_result);
      d.leaf_length = ROOT_LENGTH_W'(leaf_length);
      d.child_valid = child_valid;
      d.child = pointer(node_format_e'(child_line % 4), child_line, (child_line / 4) % 4);
      return d;
    endfunction

    static function root_fence_entry_t fence_entry(logic valid, int unsigned boundary,
                                                   int unsigned line);
      return
      '{
          reserved: 7'($urandom),
          valid: valid,
          boundary: ROOT_BITS'(boundary),
          line: ROOT_LINE_W'(line)
      }
      ;
    endfunction

    // random filler whose boundary 0 would win if the quarter were wrongly used
    static function root_entry_t junk_entry(int unsigned boundary);
      return run(boundary, 1'b1, 17'h1dead, 16, 1'b1, 4095);
    endfunction

    static function word_errors_t word_error(int unsigned word, error_e error);
      word_errors_t errors;
      errors = '{ERR_NONE, ERR_NONE, ERR_NONE, ERR_NONE};
      errors[word] = error;
      return errors;
    endfunction
  endclass

  localparam word_errors_t CLEAN = '{ERR_NONE, ERR_NONE, ERR_NONE, ERR_NONE};

  // vrfs of the directed tests
  localparam int unsigned VRF_QUARTER = 1;
  localparam int unsigned VRF_HALF_HIGH = 2;
  localparam int unsigned VRF_LINE = 3;
  localparam int unsigned VRF_FENCE = 4;
  localparam int unsigned VRF_DIRECT_PLAIN = 5;
  localparam int unsigned VRF_OVERLAY = 6;
  localparam int unsigned VRF_OVERLAY_DEFAULT = 7;
  localparam int unsigned VRF_INVALID = 8;
  localparam int unsigned VRF_DESCRIPTOR_ECC = 9;
  localparam int unsigned VRF_RUN_USED_ECC = 10;
  localparam int unsigned VRF_RUN_UNUSED_ECC = 11;
  localparam int unsigned VRF_FENCE_ECC = 12;
  localparam int unsigned VRF_DIRECT_ECC = 13;
  localparam int unsigned VRF_FLIP = 14;
  localparam int unsigned VRF_DEFAULT_ONLY = 15;
  localparam int unsigned VRF_EMPTY = 16;
  localparam int unsigned VRF_FENCE_GAP = 17;
  localparam int unsigned VRF_HALF_ECC = 18;
  localparam int unsigned VRF_FENCE_WIDE = 19;
  localparam int unsigned VRF_SLOT = 20;
  localparam int unsigned VRF_UNCONFIGURED = 100;

  int unsigned configured[$];

  function automatic void load_tables();
    root_entry_t e[ENTRIES_PER_LINE];
    root_fence_line_t f;

    // quarter node, quarter 1 of line 10
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) e[i] = tables::junk_entry(0);
    e[0] = tables::junk_entry(16'h0000);
    e[1] = tables::junk_entry(16'h1100);
    e[4] = tables::run(16'h0000, 1'b1, 'h100, 8, 1'b0, 0);
    e[5] = tables::run(16'h1000, 1'b1, 'h101, 12, 1'b1, 'h333);
    e[6] = tables::empty_entry(16'h1800);
    e[7] = tables::run(16'h2000, 1'b0, 0, 0, 1'b1, 'h444);
    model.store_run(10, e, CLEAN);
    model.store_descriptor(descriptor_line(VRF_QUARTER, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_QUARTER, 10, 1, 1'b1, 'h777, ACTION_PUNT), ERR_NONE);

    // half nodes: quarters 2 and 3 of line 12, and quarters 0 and 1 of line 11 for IPv6
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) e[i] = tables::junk_entry(16'h8800);
    e[8]  = tables::run(16'h0000, 1'b1, 'h200, 4, 1'b0, 0);
    e[9]  = tables::run(16'h0100, 1'b1, 'h201, 16, 1'b1, 'h20);
    e[10] = tables::empty_entry(16'h0200);
    e[11] = tables::run(16'h0300, 1'b0, 0, 0, 1'b0, 0);
    e[12] = tables::run(16'h8000, 1'b1, 'h1_0202, 9, 1'b1, 'h21);
    e[13] = tables::run(16'h9000, 1'b1, 'h203, 1, 1'b0, 0);
    e[14] = tables::empty_entry(16'h0000);
    e[15] = tables::empty_entry(16'h0000);
    model.store_run(12, e, CLEAN);
    model.store_descriptor(descriptor_line(VRF_HALF_HIGH, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_HALF, 12, 2, 1'b0, 0, ACTION_DROP), ERR_NONE);
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) e[i] = tables::junk_entry(16'h0000);
    e[0] = tables::run(16'h0000, 1'b1, 'h210, 3, 1'b1, 'h30);
    e[1] = tables::run(16'h2001, 1'b1, 'h211, 16, 1'b0, 0);
    e[2] = tables::run(16'h2002, 1'b0, 0, 0, 1'b0, 0);
    e[3] = tables::empty_entry(16'h2003);
    e[4] = tables::run(16'h4000, 1'b1, 'h212, 15, 1'b1, 'h31);
    e[5] = tables::empty_entry(16'h5000);
    e[6] = tables::empty_entry(16'h6000);
    e[7] = tables::run(16'hfffe, 1'b1, 'h213, 7, 1'b0, 0);
    model.store_run(11, e, CLEAN);
    model.store_descriptor(descriptor_line(VRF_QUARTER, FAMILY_IPV6, 1'b0), tables::compact(
                           FORMAT_HALF, 11, 0, 1'b1, 'h1_0001, ACTION_DROP), ERR_NONE);

    // line node
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      e[i] = tables::run(i * 16'h1000, (i % 3) != 2, 'h300 + i, i + 1, (i % 2) == 1, 'h40 + i);
    end
    e[5]  = tables::empty_entry(16'h5000);
    e[11] = tables::empty_entry(16'hb000);
    e[15] = tables::empty_entry(16'hf000);
    model.store_run(13, e, CLEAN);
    model.store_descriptor(descriptor_line(VRF_LINE, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_LINE, 13, 0, 1'b1, 'h3ff, ACTION_DROP), ERR_NONE);

    // fence node over run lines 20 to 24
    f = '0;
    f.entry[0] = tables::fence_entry(1'b1, 16'h0000, 20);
    f.entry[1] = tables::fence_entry(1'b1, 16'h4000, 21);
    f.entry[2] = tables::fence_entry(1'b0, 16'h6000, 22);
    f.entry[3] = tables::fence_entry(1'b1, 16'h8000, 23);
    f.entry[4] = tables::fence_entry(1'b1, 16'hc000, 24);
    f.entry[5] = tables::fence_entry(1'b0, 16'h0000, 25);
    model.store_fence(5, f, CLEAN);
    for (int unsigned line = 20; line <= 25; line++) begin
      int unsigned base;
      case (line)
        21: base = 'h4000;
        22: base = 'h6000;
        23: base = 'h8000;
        24: base = 'hc000;
        default: base = 'h0000;
      endcase
      for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
        e[i] = tables::run(base + i * 'h100, (i % 4) != 3, line * 16 + i, i + 1, (i % 5) == 0,
                           line * 16 + i);
      end
      e[ENTRIES_PER_LINE-1] = tables::empty_entry(16'h0000);
      model.store_run(line, e, CLEAN);
    end
    model.store_descriptor(descriptor_line(VRF_FENCE, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_FENCE, 5, 0, 1'b1, 'h4ff, ACTION_DROP), ERR_NONE);

    // fence line whose first entry lies above some keys
    f = '0;
    f.entry[0] = tables::fence_entry(1'b1, 16'h1000, 26);
    model.store_fence(8, f, CLEAN);
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++)
    e[i] = tables::run(16'h1000 + i, 1'b1, 'h500 + i, 16, 1'b0, 0);
    model.store_run(26, e, CLEAN);
    model.store_descriptor(descriptor_line(VRF_FENCE_GAP, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_FENCE, 8, 0, 1'b1, 'h5ff, ACTION_DROP), ERR_NONE);

    // fence nodes of 32 entries over run lines 200 to 231, entry 13 invalid for IPv4, and
    // entries 24 to 31 invalid for IPv6
    f = '0;
    for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
      f.entry[j] = tables::fence_entry(j != 13, j * 'h800, 200 + j);
    end
    model.store_fence(9, f, CLEAN);
    for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
      f.entry[j] = tables::fence_entry(j < 24, j * 'h800, 231 - j);
    end
    model.store_fence(10, f, tables::word_error(3, ERR_SINGLE));
    for (int unsigned line = 200; line < 200 + ROOT_FENCE_ENTRIES; line++) begin
      for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
        e[i] = tables::run(
            (line - 200) * 'h800 + i * 'h80,
            (i % 3) != 1,
            line * 16 + i,
            16,
            (i % 4) == 2,
            line * 16 + i
        );
      end
      if (line % 5 == 0) e[ENTRIES_PER_LINE-1] = tables::empty_entry(16'h0000);
      model.store_run(line, e, CLEAN);
    end
    model.store_descriptor(descriptor_line(VRF_FENCE_WIDE, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_FENCE, 9, 0, 1'b1, 'h6ff, ACTION_DROP), ERR_NONE);
    model.store_descriptor(descriptor_line(VRF_FENCE_WIDE, FAMILY_IPV6, 1'b0), tables::compact(
                           FORMAT_FENCE, 10, 0, 1'b0, 0, ACTION_PUNT), ERR_NONE);

    // direct root without overlay
    model.store_direct(0, 16'h0a00, tables::direct_entry(1'b1, 'h1a, 8, 1'b1, 'h100), ERR_NONE);
    model.store_direct(0, 16'h0a01, tables::direct_entry(1'b1, 'h1b, 16, 1'b0, 0), ERR_NONE);
    model.store_direct(0, 16'h0a02, tables::direct_entry(1'b0, 0, 0, 1'b1, 'h101), ERR_NONE);
    model.store_direct(0, 16'h0a04, tables::direct_entry(1'b1, 'h1c, 1, 1'b0, 0), ERR_NONE);
    model.store_direct(0, 16'h0a05, tables::direct_entry(1'b0, 0, 0, 1'b0, 0), ERR_SINGLE);
    model.store_descriptor(descriptor_line(VRF_DIRECT_PLAIN, FAMILY_IPV4, 1'b0),
                           tables::direct_root(0, 1'b0, 0, 1'b1, 'h555, ACTION_PUNT), ERR_NONE);

    // overlay of pass and override runs over direct roots 1 and 2
    e[0] = tables::pass_entry(16'h0000);
    e[1] = tables::override_entry(16'h0a00, 8, 1'b1, 'h2a, 8, CHILD_PASS,
                                  tables::pointer(FORMAT_HALF, 'h600, 0));
    e[2] = tables::pass_entry(16'h0b00);
    e[3] = tables::override_entry(16'h0c00, 12, 1'b0, 'h2c, 12, CHILD_CLEAR,
                                  tables::pointer(FORMAT_LINE, 7, 0));
    e[4] = tables::override_entry(16'h0d00, 16, 1'b1, 'h2d, 10, CHILD_REPLACE,
                                  tables::pointer(FORMAT_QUARTER, 'h555, 3));
    e[5] = tables::override_entry(16'h0e00, 4, 1'b1, 'h2e, 4, CHILD_CLEAR,
                                  tables::pointer(FORMAT_LINE, 9, 0));
    e[6] = tables::pass_entry(16'h0f00);
    e[7] = tables::override_entry(16'h1000, 0, 1'b1, 'h30, 0, CHILD_PASS,
                                  tables::pointer(FORMAT_LINE, 9, 0));
    for (int unsigned i = 8; i < ENTRIES_PER_LINE; i++) e[i] = tables::empty_entry(16'h0800);
    model.store_run(30, e, CLEAN);
    for (int unsigned root = 1; root <= 2; root++) begin
      // scope 8: below, at and above the direct leaf length, no leaf
      model.store_direct(root, 16'h0a10, tables::direct_entry(1'b1, 'h110, 4, 1'b1, 'h110),
                         ERR_NONE);
      model.store_direct(root, 16'h0a20, tables::direct_entry(1'b1, 'h120, 8, 1'b1, 'h120),
                         ERR_NONE);
      model.store_direct(root, 16'h0a30, tables::direct_entry(1'b1, 'h130, 12, 1'b1, 'h130),
                         ERR_NONE);
      model.store_direct(root, 16'h0a40, tables::direct_entry(1'b0, 0, 0, 1'b1, 'h140), ERR_NONE);
      model.store_direct(root, 16'h0a50, tables::direct_entry(1'b0, 0, 0, 1'b0, 0), ERR_NONE);
      model.store_direct(root, 16'h0b10, tables::direct_entry(1'b1, 'h150, 9, 1'b1, 'h150),
                         ERR_NONE);
      // invalid replacement leaf with scope 12
      model.store_direct(root, 16'h0c10, tables::direct_entry(1'b1, 'h160, 11, 1'b1, 'h160),
                         ERR_NONE);
      model.store_direct(root, 16'h0c20, tables::direct_entry(1'b1, 'h170, 12, 1'b0, 0), ERR_NONE);
      model.store_direct(root, 16'h0c30, tables::direct_entry(1'b1, 'h180, 13, 1'b1, 'h180),
                         ERR_NONE);
      model.store_direct(root, 16'h0c40, tables::direct_entry(1'b0, 0, 0, 1'b1, 'h190), ERR_NONE);
      // replace with scope 16
      model.store_direct(root, 16'h0d10, tables::direct_entry(1'b1, 'h1a0, 16, 1'b1, 'h1a0),
                         ERR_NONE);
      model.store_direct(root, 16'h0d20, tables::direct_entry(1'b1, 'h1b0, 15, 1'b0, 0), ERR_NONE);
      // scope 4
      model.store_direct(root, 16'h0e10, tables::direct_entry(1'b1, 'h1c0, 3, 1'b1, 'h1c0),
                         ERR_NONE);
      model.store_direct(root, 16'h0e20, tables::direct_entry(1'b1, 'h1d0, 5, 1'b1, 'h1d0),
                         ERR_NONE);
      model.store_direct(root, 16'h0e30, tables::direct_entry(1'b1, 'h1e0, 4, 1'b0, 0), ERR_NONE);
      model.store_direct(root, 16'h0f10, tables::direct_entry(1'b1, 'h1f0, 16, 1'b1, 'h1f0),
                         ERR_NONE);
      // scope 0, the default route's own override
      model.store_direct(root, 16'h1010, tables::direct_entry(1'b1, 'h200, 1, 1'b1, 'h200),
                         ERR_NONE);
      model.store_direct(root, 16'h1020, tables::direct_entry(1'b0, 0, 0, 1'b1, 'h210), ERR_NONE);
    end
    model.store_descriptor(descriptor_line(VRF_OVERLAY, FAMILY_IPV4, 1'b0), tables::direct_root(
                           1, 1'b1, 30, 1'b0, 0, ACTION_DROP), ERR_NONE);
    model.store_descriptor(descriptor_line(VRF_OVERLAY_DEFAULT, FAMILY_IPV4, 1'b0),
                           tables::direct_root(2, 1'b1, 30, 1'b1, 'h999, ACTION_PUNT), ERR_NONE);

    // invalid descriptor pointing at a fence line and a direct root that must not be read
    f = '0;
    f.entry[0] = tables::fence_entry(1'b1, 16'h0000, 20);
    model.store_fence(6, f, tables::word_error(2, ERR_SINGLE));
    begin
      descriptor_t d;
      d = tables::direct_root(3, 1'b1, 6, 1'b1, 'h888, ACTION_PUNT);
      d.root.format = FORMAT_FENCE;
      d.valid = 1'b0;
      model.store_descriptor(descriptor_line(VRF_INVALID, FAMILY_IPV4, 1'b0), d, ERR_NONE);
    end

    // descriptor errors: uncorrectable for IPv4, corrected for IPv6
    model.store_descriptor(descriptor_line(VRF_DESCRIPTOR_ECC, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_FENCE, 6, 0, 1'b1, 'h901, ACTION_DROP), ERR_DOUBLE);
    model.store_descriptor(descriptor_line(VRF_DESCRIPTOR_ECC, FAMILY_IPV6, 1'b0), tables::compact(
                           FORMAT_QUARTER, 10, 1, 1'b1, 'h902, ACTION_PUNT), ERR_SINGLE);

    // run errors in a used and in an unused quarter
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++)
    e[i] = tables::run(i * 16'h1000, 1'b1, 'ha00 + i, 16, 1'b0, 0);
    model.store_run(40, e, tables::word_error(2, ERR_DOUBLE));
    model.store_descriptor(descriptor_line(VRF_RUN_USED_ECC, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_LINE, 40, 0, 1'b1, 'ha0f, ACTION_DROP), ERR_NONE);
    begin
      word_errors_t errors;
      errors = '{ERR_NONE, ERR_SINGLE, ERR_NONE, ERR_DOUBLE};
      model.store_run(41, e, errors);
    end
    model.store_descriptor(descriptor_line(VRF_RUN_UNUSED_ECC, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_QUARTER, 41, 0, 1'b1, 'hb0f, ACTION_DROP), ERR_NONE);
    model.store_descriptor(descriptor_line(VRF_RUN_UNUSED_ECC, FAMILY_IPV6, 1'b0), tables::compact(
                           FORMAT_QUARTER, 41, 3, 1'b1, 'hb1f, ACTION_DROP), ERR_NONE);
    model.store_run(44, e, tables::word_error(1, ERR_DOUBLE));
    model.store_descriptor(descriptor_line(VRF_HALF_ECC, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_HALF, 44, 2, 1'b0, 0, ACTION_DROP), ERR_NONE);
    model.store_descriptor(descriptor_line(VRF_HALF_ECC, FAMILY_IPV6, 1'b0), tables::compact(
                           FORMAT_HALF, 44, 0, 1'b0, 0, ACTION_DROP), ERR_NONE);

    // fence error, with a run line that would report a corrected word if it were read
    f = '0;
    f.entry[0] = tables::fence_entry(1'b1, 16'h0000, 42);
    model.store_fence(7, f, tables::word_error(1, ERR_DOUBLE));
    model.store_run(42, e, tables::word_error(0, ERR_SINGLE));
    model.store_descriptor(descriptor_line(VRF_FENCE_ECC, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_FENCE, 7, 0, 1'b1, 'hc0f, ACTION_DROP), ERR_NONE);

    // direct entry error, with the same overlay line
    model.store_run(43, e, tables::word_error(3, ERR_SINGLE));
    model.store_direct(3, 16'h1234, tables::direct_entry(1'b1, 'h1234, 16, 1'b1, 'h1234),
                       ERR_DOUBLE);
    model.store_direct(3, 16'h1235, tables::direct_entry(1'b1, 'h1235, 16, 1'b1, 'h1235), ERR_NONE);
    model.store_descriptor(descriptor_line(VRF_DIRECT_ECC, FAMILY_IPV4, 1'b0), tables::direct_root(
                           3, 1'b1, 43, 1'b1, 'hd0f, ACTION_DROP), ERR_NONE);

    // flip between a compact root in bank 0 and a direct root in bank 1
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++)
    e[i] = tables::run(i * 16'h0400, 1'b1, 'he00 + i, i, 1'b1, 'he0 + i);
    model.store_run(50, e, CLEAN);
    model.store_descriptor(descriptor_line(VRF_FLIP, FAMILY_IPV4, 1'b0), tables::compact(
                           FORMAT_QUARTER, 50, 0, 1'b1, 'he0f, ACTION_DROP), ERR_NONE);
    model.store_descriptor(descriptor_line(VRF_FLIP, FAMILY_IPV4, 1'b1), tables::direct_root(
                           0, 1'b0, 0, 1'b1, 'he1f, ACTION_PUNT), ERR_NONE);

    // no root node
    begin
      descriptor_t d;
      d = tables::compact(FORMAT_LINE, 0, 0, 1'b1, 'hf0f, ACTION_PUNT);
      d.root_valid = 1'b0;
      model.store_descriptor(descriptor_line(VRF_DEFAULT_ONLY, FAMILY_IPV4, 1'b0), d, ERR_NONE);
      d.default_valid = 1'b0;
      model.store_descriptor(descriptor_line(VRF_EMPTY, FAMILY_IPV4, 1'b0), d, ERR_NONE);
    end

    configured = '{
        VRF_QUARTER,
        VRF_HALF_HIGH,
        VRF_LINE,
        VRF_FENCE,
        VRF_DIRECT_PLAIN,
        VRF_OVERLAY,
        VRF_OVERLAY_DEFAULT,
        VRF_INVALID,
        VRF_DESCRIPTOR_ECC,
        VRF_RUN_USED_ECC,
        VRF_RUN_UNUSED_ECC,
        VRF_FENCE_ECC,
        VRF_DIRECT_ECC,
        VRF_FLIP,
        VRF_DEFAULT_ONLY,
        VRF_EMPTY,
        VRF_FENCE_GAP,
        VRF_HALF_ECC,
        VRF_FENCE_WIDE,
        VRF_UNCONFIGURED
    };
  endfunction

  // tests
  task automatic run_init();
    descriptor_t empty;
    wide_t expected;
    int unsigned bad;
    for (int unsigned i = 0; i < INIT_LINES; i++) begin
      tick();
      init_active = 1'b1;
      init_index  = INIT_INDEX_W'(i);
    end
    idle(4);

    // the reference tables hold the empty values from here on
    empty = '0;
    empty.miss_action = ACTION_DROP;
    for (int unsigned i = 0; i < DESCRIPTOR_LINES; i++) begin
      model.descriptor_table[i]  = empty;
      model.descriptor_errors[i] = ERR_NONE;
    end
    for (int unsigned i = 0; i < ROOT_FENCE_LINES; i++) begin
      model.fence_table[i]  = '0;
      model.fence_errors[i] = CLEAN;
    end
    for (int unsigned i = 0; i < ROOT_RUN_LINES; i++) begin
      model.run_table[i]  = '0;
      model.run_errors[i] = CLEAN;
    end
    for (int unsigned r = 0; r < NUM_DIRECT_ROOTS; r++) begin
      for (int unsigned i = 0; i < DIRECT_ENTRIES; i++) begin
        model.direct_table[r][i]  = '0;
        model.direct_errors[r][i] = ERR_NONE;
      end
    end

    // every line holds the empty value with good check bits
    bad = 0;
    expected = code_line(wide_t'(empty), 1, DESCRIPTOR_W, root_model::one_word(ERR_NONE));
    for (int unsigned i = 0; i < DESCRIPTOR_LINES; i++) begin
      if (dut.u_descriptor_ram.mem_r[i] != DESCRIPTOR_CODE_W'(expected)) bad++;
    end
    model.check(bad == 0, $sformatf("%0d descriptor lines not initialized", bad));
    bad = 0;
    expected = code_line('0, NODE_WORDS, FENCE_WORD_W, CLEAN);
    for (int unsigned i = 0; i < ROOT_FENCE_LINES; i++) begin
      if (dut.u_root_fence_ram.mem_r[i] != (NODE_WORDS * FENCE_CODE_W)'(expected)) bad++;
    end
    model.check(bad == 0, $sformatf("%0d root fence lines not initialized", bad));
    bad = 0;
    expected = code_line('0, NODE_WORDS, RUN_WORD_W, CLEAN);
    for (int unsigned i = 0; i < ROOT_RUN_LINES; i++) begin
      if (dut.u_root_run_ram.mem_r[i] != (NODE_WORDS * RUN_CODE_W)'(expected)) bad++;
    end
    model.check(bad == 0, $sformatf("%0d root run lines not initialized", bad));
    bad = 0;
    expected = code_line('0, 1, DIRECT_ENTRY_W, root_model::one_word(ERR_NONE));
    for (int unsigned i = 0; i < DIRECT_ENTRIES; i++) begin
      if (dut.g_direct[0].u_direct_ram.mem_r[i] != DIRECT_CODE_W'(expected)) bad++;
      if (dut.g_direct[1].u_direct_ram.mem_r[i] != DIRECT_CODE_W'(expected)) bad++;
      if (dut.g_direct[2].u_direct_ram.mem_r[i] != DIRECT_CODE_W'(expected)) bad++;
      if (dut.g_direct[3].u_direct_ram.mem_r[i] != DIRECT_CODE_W'(expected)) bad++;
    end
    model.check(bad == 0, $sformatf("%0d direct entries not initialized", bad));

    // an unconfigured vrf misses with drop
    lookup(VRF_UNCONFIGURED, FAMILY_IPV4, 16'h0a00, "after init");
    lookup(0, FAMILY_IPV6, 16'hffff, "after init");
    lookup(NUM_VRF - 1, FAMILY_IPV4, 16'h0000, "after init");
    idle(8);
  endtask

  task automatic directed_lookups();
    logic [ROOT_BITS-1:0] keys[$];

    // compact roots in the four formats
    keys = '{
        16'h0000,
        16'h0fff,
        16'h1000,
        16'h10ff,
        16'h17ff,
        16'h1800,
        16'h1fff,
        16'h2000,
        16'hffff
    };
    foreach (keys[i]) plan(VRF_QUARTER, FAMILY_IPV4, keys[i], "quarter node");
    keys = '{
        16'h0000,
        16'h00ff,
        16'h0100,
        16'h0200,
        16'h02ff,
        16'h0300,
        16'h7fff,
        16'h8000,
        16'h8800,
        16'h9000,
        16'hffff
    };
    foreach (keys[i]) plan(VRF_HALF_HIGH, FAMILY_IPV4, keys[i], "half node, quarters 2 and 3");
    keys = '{
        16'h0000,
        16'h2000,
        16'h2001,
        16'h2002,
        16'h2003,
        16'h3fff,
        16'h4000,
        16'h7fff,
        16'hfffd,
        16'hfffe,
        16'hffff
    };
    foreach (keys[i]) plan(VRF_QUARTER, FAMILY_IPV6, keys[i], "half node, quarters 0 and 1");
    for (int unsigned k = 0; k < 16; k++) begin
      plan(VRF_LINE, FAMILY_IPV4, 16'(k * 16'h1000), "line node");
      plan(VRF_LINE, FAMILY_IPV4, 16'(k * 16'h1000 + 16'h0fff), "line node");
    end
    keys = '{
        16'h0000,
        16'h0100,
        16'h3fff,
        16'h4000,
        16'h4100,
        16'h5fff,
        16'h6000,
        16'h6100,
        16'h7fff,
        16'h8000,
        16'h8e00,
        16'hbfff,
        16'hc000,
        16'hc0ff,
        16'hc100,
        16'hceff,
        16'hffff
    };
    foreach (keys[i]) plan(VRF_FENCE, FAMILY_IPV4, keys[i], "fence node");
    keys = '{16'h0000, 16'h0fff, 16'h1000, 16'h1005, 16'hffff};
    foreach (keys[i]) plan(VRF_FENCE_GAP, FAMILY_IPV4, keys[i], "fence with no entry below key");

    // 32-entry fences, every entry's boundary, the key below it and the last key of its line
    for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
      for (int unsigned f = 0; f < 2; f++) begin
        plan(VRF_FENCE_WIDE, 1'(f), ROOT_BITS'(j * 'h800), $sformatf("32-entry fence %0d", j));
        plan(VRF_FENCE_WIDE, 1'(f), ROOT_BITS'(j * 'h800 - 1), $sformatf("32-entry fence %0d", j));
        plan(VRF_FENCE_WIDE, 1'(f), ROOT_BITS'(j * 'h800 + 'h7c1), $sformatf("32-entry fence %0d", j
             ));
      end
    end

    // direct roots
    keys = '{16'h0a00, 16'h0a01, 16'h0a02, 16'h0a03, 16'h0a04, 16'h0a05};
    foreach (keys[i]) plan(VRF_DIRECT_PLAIN, FAMILY_IPV4, keys[i], "direct root, no overlay");
    keys = '{
        16'h0000,
        16'h0a10,
        16'h0a20,
        16'h0a30,
        16'h0a40,
        16'h0a50,
        16'h0b10,
        16'h0c10,
        16'h0c20,
        16'h0c30,
        16'h0c40,
        16'h0d10,
        16'h0d20,
        16'h0d30,
        16'h0e10,
        16'h0e20,
        16'h0e30,
        16'h0f10,
        16'h1010,
        16'h1020,
        16'hffff
    };
    foreach (keys[i]) begin
      plan(VRF_OVERLAY, FAMILY_IPV4, keys[i], "overlay");
      plan(VRF_OVERLAY_DEFAULT, FAMILY_IPV4, keys[i], "overlay with default route");
    end

    // no root, invalid descriptor and errors
    plan(VRF_DEFAULT_ONLY, FAMILY_IPV4, 16'h1234, "default route only");
    plan(VRF_EMPTY, FAMILY_IPV4, 16'h1234, "valid vrf without routes");
    plan(VRF_INVALID, FAMILY_IPV4, 16'h0000, "invalid descriptor");
    plan(VRF_DESCRIPTOR_ECC, FAMILY_IPV4, 16'h0000, "uncorrectable descriptor");
    plan(VRF_DESCRIPTOR_ECC, FAMILY_IPV6, 16'h1000, "corrected descriptor");
    plan(VRF_RUN_USED_ECC, FAMILY_IPV4, 16'h0000, "uncorrectable used quarter");
    plan(VRF_RUN_USED_ECC, FAMILY_IPV4, 16'hffff, "uncorrectable used quarter");
    plan(VRF_RUN_UNUSED_ECC, FAMILY_IPV4, 16'h2000, "uncorrectable unused quarter");
    plan(VRF_RUN_UNUSED_ECC, FAMILY_IPV6, 16'hf000, "uncorrectable used quarter 3");
    plan(VRF_HALF_ECC, FAMILY_IPV4, 16'h9000, "uncorrectable unused quarter of half node");
    plan(VRF_HALF_ECC, FAMILY_IPV6, 16'h9000, "uncorrectable used quarter of half node");
    plan(VRF_FENCE_ECC, FAMILY_IPV4, 16'h0000, "uncorrectable fence word");
    plan(VRF_DIRECT_ECC, FAMILY_IPV4, 16'h1234, "uncorrectable direct entry");
    plan(VRF_DIRECT_ECC, FAMILY_IPV4, 16'h1235, "direct entry beside an uncorrectable one");
    run_plan();
    idle(8);

    // flip between lookups, back to back around the write slot
    for (int unsigned round = 0; round < 4; round++) begin
      lookup(VRF_FLIP, FAMILY_IPV4, 16'h0a00, "before flip");
      lookup(VRF_FLIP, FAMILY_IPV4, 16'h0a01, "before flip");
      flip(VRF_FLIP);
      tick();
      drive_lookup(VRF_FLIP, FAMILY_IPV4, 16'h0a00, "first after flip");
      lookup(VRF_FLIP, FAMILY_IPV4, 16'h3c00, "after flip");
    end
    idle(8);
  endtask

  task automatic slot_accesses();
    descriptor_t d;
    root_entry_t e[ENTRIES_PER_LINE];
    logic [ROOT_RUN_LINE_W-1:0] line_data;
    root_fence_line_t f;
    direct_entry_t entry;
    int unsigned line;

    // descriptors of both families written into the pending bank, read back, then published
    line = descriptor_line(VRF_SLOT, FAMILY_IPV4, !model.bank[VRF_SLOT]);
    d = tables::compact(FORMAT_FENCE, 33, 0, 1'b1, 'h1_0abc, ACTION_PUNT);
    wait_slot(DESCRIPTOR_SLOT);
    descriptor_slot_valid = 1'b1;
    descriptor_slot_write = 1'b1;
    descriptor_slot_addr = DESCRIPTOR_ADDR_W'(line);
    descriptor_slot_wdata = d;
    model.descriptor_table[line] = d;
    model.descriptor_errors[line] = ERR_NONE;
    wait_slot(DESCRIPTOR_SLOT);
    drive_descriptor_read(line);
    line = descriptor_line(VRF_SLOT, FAMILY_IPV6, !model.bank[VRF_SLOT]);
    d = tables::compact(FORMAT_QUARTER, 35, 1, 1'b0, 0, ACTION_DROP);
    wait_slot(DESCRIPTOR_SLOT);
    descriptor_slot_valid = 1'b1;
    descriptor_slot_write = 1'b1;
    descriptor_slot_addr = DESCRIPTOR_ADDR_W'(line);
    descriptor_slot_wdata = d;
    model.descriptor_table[line] = d;
    model.descriptor_errors[line] = ERR_NONE;

    // poisoned descriptor write, read back as uncorrectable
    wait_slot(DESCRIPTOR_SLOT);
    descriptor_slot_valid = 1'b1;
    descriptor_slot_write = 1'b1;
    descriptor_slot_addr = DESCRIPTOR_ADDR_W'(descriptor_line(VRF_SLOT + 1, FAMILY_IPV4, 1'b0));
    descriptor_slot_wdata = d;
    descriptor_slot_poison = 1'b1;
    model.descriptor_table[descriptor_line(VRF_SLOT+1, FAMILY_IPV4, 1'b0)] = d;
    model.descriptor_errors[descriptor_line(VRF_SLOT+1, FAMILY_IPV4, 1'b0)] = ERR_DOUBLE;
    wait_slot(DESCRIPTOR_SLOT);
    drive_descriptor_read(descriptor_line(VRF_SLOT + 1, FAMILY_IPV4, 1'b0));

    // fence line with one word written poisoned, read back, then rewritten clean
    f = '0;
    f.entry[0] = tables::fence_entry(1'b1, 16'h0000, 34);
    f.entry[1] = tables::fence_entry(1'b1, 16'h8000, 35);
    wait_slot(FENCE_SLOT);
    fence_slot_valid = 1'b1;
    fence_slot_write = 1'b1;
    fence_slot_addr = 33;
    fence_slot_wdata = f;
    fence_slot_wmask = '1;
    fence_slot_poison = 4'b1000;
    model.fence_table[33] = f;
    model.fence_errors[33] = tables::word_error(3, ERR_DOUBLE);
    wait_slot(FENCE_SLOT);
    drive_fence_read(33);
    wait_slot(FENCE_SLOT);
    fence_slot_valid = 1'b1;
    fence_slot_write = 1'b1;
    fence_slot_addr = 33;
    fence_slot_wdata = f;
    fence_slot_wmask = 4'b1000;
    fence_slot_poison = 4'b0000;
    model.fence_errors[33] = CLEAN;
    wait_slot(FENCE_SLOT);
    drive_fence_read(33);

    // run lines written in two partial writes, one word poisoned, the other masked out
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      e[i] = tables::run(16'h8000 + i * 16'h0100, 1'b1, 'h700 + i, 16 - i, i == 2, 'h70);
      line_data[i*ENTRY_W+:ENTRY_W] = e[i];
    end
    wait_slot(RUN_SLOT);
    run_slot_valid  = 1'b1;
    run_slot_write  = 1'b1;
    run_slot_addr   = 35;
    run_slot_wdata  = line_data;
    run_slot_wmask  = 4'b0011;
    run_slot_poison = 4'b0000;
    wait_slot(RUN_SLOT);
    run_slot_valid = 1'b1;
    run_slot_write = 1'b1;
    run_slot_addr = 35;
    run_slot_wdata = ~line_data;
    run_slot_wmask = 4'b0100;
    run_slot_poison = 4'b0100;
    model.run_table[35][2*RUN_WORD_W-1:0] = line_data[2*RUN_WORD_W-1:0];
    model.run_table[35][3*RUN_WORD_W-1:2*RUN_WORD_W] = ~line_data[3*RUN_WORD_W-1:2*RUN_WORD_W];
    model.run_errors[35][0] = ERR_NONE;
    model.run_errors[35][1] = ERR_NONE;
    model.run_errors[35][2] = ERR_DOUBLE;
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      e[i] = tables::run(i * 16'h0100, 1'b1, 'h800 + i, i, 1'b1, 'h80 + i);
      line_data[i*ENTRY_W+:ENTRY_W] = e[i];
    end
    wait_slot(RUN_SLOT);
    run_slot_valid = 1'b1;
    run_slot_write = 1'b1;
    run_slot_addr = 34;
    run_slot_wdata = line_data;
    run_slot_wmask = '1;
    model.run_table[34] = line_data;
    model.run_errors[34] = CLEAN;
    wait_slot(RUN_SLOT);
    drive_run_read(35);
    wait_slot(RUN_SLOT);
    drive_run_read(34);

    // direct entry in root 2 through the slot port
    entry = tables::direct_entry(1'b1, 'h1_2222, 6, 1'b1, 'h222);
    wait_slot(FENCE_SLOT);
    direct_slot_valid = 1'b1;
    direct_slot_root = 2;
    direct_slot_write = 1'b1;
    direct_slot_addr = 16'h0a30;
    direct_slot_wdata = entry;
    model.direct_table[2][16'h0a30] = entry;
    model.direct_errors[2][16'h0a30] = ERR_NONE;
    wait_slot(FENCE_SLOT);
    drive_direct_read(2, 16'h0a30);
    wait_slot(FENCE_SLOT);
    drive_direct_read(1, 16'h0a30);
    idle(4);

    // publish and look up through the new entries
    flip(VRF_SLOT);
    plan(VRF_SLOT, FAMILY_IPV4, 16'h0000, "slot-written fence and run line");
    plan(VRF_SLOT, FAMILY_IPV4, 16'h0f00, "slot-written fence and run line");
    plan(VRF_SLOT, FAMILY_IPV4, 16'h8000, "slot-written run line with a poisoned word");
    plan(VRF_SLOT, FAMILY_IPV6, 16'h8000, "slot-written quarter beside a poisoned word");
    plan(VRF_SLOT, FAMILY_IPV6, 16'h8300, "slot-written quarter beside a poisoned word");
    plan(VRF_SLOT, FAMILY_IPV6, 16'h8500, "slot-written quarter beside a poisoned word");
    plan(VRF_SLOT, FAMILY_IPV6, 16'h8800, "slot-written quarter beside a poisoned word");
    plan(VRF_SLOT + 1, FAMILY_IPV4, 16'h8000, "poisoned descriptor");
    plan(VRF_OVERLAY_DEFAULT, FAMILY_IPV4, 16'h0a30, "slot-written direct entry");
    plan(VRF_OVERLAY, FAMILY_IPV4, 16'h0a30, "other direct root");
    run_plan();
    idle(8);
  endtask

  task automatic random_traffic();
    int unsigned lookups;
    int unsigned vrf;
    logic family;
    logic [ROOT_BITS-1:0] key;
    lookups = 0;
    while (lookups < RANDOM_LOOKUPS) begin
      tick();
      // write-slot reads of lines that do not change, beside the lookups
      if (slot == DESCRIPTOR_SLOT) begin
        if ($urandom_range(3, 0) == 0) drive_flip(VRF_FLIP);
        else if ($urandom_range(1, 0) == 0)
          drive_descriptor_read($urandom_range(DESCRIPTOR_LINES - 1, 0));
        continue;
      end
      if ((slot == FENCE_SLOT) && ($urandom_range(1, 0) == 0)) begin
        if ($urandom_range(1, 0) == 0) drive_fence_read($urandom_range(ROOT_FENCE_LINES - 1, 0));
        else
          drive_direct_read($urandom_range(3, 0), model.interesting[$urandom_range(
                            model.interesting.size()-1, 0)]);
      end
      if ((slot == RUN_SLOT) && ($urandom_range(1, 0) == 0)) begin
        drive_run_read($urandom_range(ROOT_RUN_LINES - 1, 0));
      end
      if ($urandom_range(7, 0) == 0) continue;
      vrf = configured[$urandom_range(configured.size()-1, 0)];
      family = 1'($urandom);
      if ($urandom_range(3, 0) == 0) key = 16'($urandom);
      else
        key = model.interesting[$urandom_range(
            model.interesting.size()-1, 0
        )] + 16'($urandom_range(
            2, 0
        ));
      drive_lookup(vrf, family, key, "random");
      lookups++;
    end
    idle(8);
  endtask

  task automatic reset_in_traffic();
    // lookups in flight are dropped by the reset, which falls in the cycle of slot 5
    flip(VRF_FLIP);
    lookup(VRF_LINE, FAMILY_IPV4, 16'h1000, "dropped by reset");
    lookup(VRF_FENCE, FAMILY_IPV4, 16'h4000, "dropped by reset");
    lookup(VRF_OVERLAY, FAMILY_IPV4, 16'h0a30, "dropped by reset");
    lookup(VRF_FLIP, FAMILY_IPV4, 16'h0a00, "dropped by reset");
    tick();
    rst_n = 1'b0;
    drive_lookup(VRF_LINE, FAMILY_IPV4, 16'h2000, "during reset");
    model.token_queue.delete();
    model.event_table.delete();
    model.slot_queue[PORT_DESCRIPTOR].delete();
    model.slot_queue[PORT_FENCE].delete();
    model.slot_queue[PORT_RUN].delete();
    model.slot_queue[PORT_DIRECT].delete();
    for (int unsigned v = 0; v < NUM_VRF; v++) model.bank[v] = 1'b0;

    // the first cycle after reset takes a lookup, and the bank selects start at zero
    tick();
    rst_n = 1'b1;
    drive_lookup(VRF_FLIP, FAMILY_IPV4, 16'h0a00, "first cycle after reset");
    lookup(VRF_OVERLAY, FAMILY_IPV4, 16'h0a30, "after reset");
    idle(10);
  endtask

  initial begin
    model = new;
    model.passed = 0;
    model.failed = 0;
    model.tag = 0;
    rst_n = 1'b0;
    for (int unsigned v = 0; v < NUM_VRF; v++) model.bank[v] = 1'b0;
    tick();
    tick();
    tick();
    rst_n = 1'b1;

    run_init();
    load_tables();
    flush_tables();
    directed_lookups();
    slot_accesses();
    random_traffic();
    reset_in_traffic();
    random_traffic();

    model.check(model.token_queue.size() == 0, $sformatf(
                "%0d tokens never seen", model.token_queue.size()));
    model.check(model.event_table.size() == 0, $sformatf(
                "%0d ecc events never seen", model.event_table.size()));
    $display("%0d passed, %0d failed", model.passed, model.failed);
    $finish;
  end

endmodule
