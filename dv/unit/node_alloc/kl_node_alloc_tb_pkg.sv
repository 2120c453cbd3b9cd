package kl_node_alloc_tb_pkg;
  import kl_pkg::*;

  // class numbers
  localparam int unsigned WALK_STAGES = 8;
  localparam int unsigned STAGE_CLASSES = 5;
  localparam int unsigned ROOT_CLASS_BASE = STAGE_CLASSES * WALK_STAGES;
  localparam int unsigned ROOT_FENCE_CLASS = ROOT_CLASS_BASE + 3;
  localparam int unsigned RECORD_CLASS = ROOT_CLASS_BASE + 4;
  localparam int unsigned NUM_CLASSES = ROOT_CLASS_BASE + 5;
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES);
  localparam int unsigned UNIT_W = 20;
  localparam int unsigned RESERVE_W = 6;
  localparam int unsigned RESERVE_MAX = (1 << RESERVE_W) - 1;

  // piece kinds of a pool class
  localparam int unsigned KIND_QUARTER = 0;
  localparam int unsigned KIND_HALF = 1;
  localparam int unsigned KIND_LINE = 2;
  localparam int unsigned KIND_LEAF = 3;

  // memories: pools 0 to 7 for the stages and 8 for the root, lists 0 to 7 for the stage fences,
  // 8 for the root fence lines and 9 for the record numbers
  localparam int unsigned NUM_POOLS = WALK_STAGES + 1;
  localparam int unsigned ROOT_POOL = WALK_STAGES;
  localparam int unsigned NUM_LISTS = WALK_STAGES + 2;

  // geometry and reserves under test
  localparam int unsigned STAGE_RUN_LINES[WALK_STAGES] = '{20, 16, 12, 16, 16, 16, 16, 12};
  localparam int unsigned STAGE_LEAF_LINES[WALK_STAGES] = '{6, 4, 4, 4, 4, 4, 4, 4};
  localparam int unsigned STAGE_FENCE_LINES[WALK_STAGES] = '{8, 6, 6, 6, 6, 6, 6, 6};
  localparam int unsigned ROOT_RUN_LINES = 16;
  localparam int unsigned ROOT_FENCE_LINES = 8;
  localparam int unsigned RECORD_UNITS = 40;
  localparam int unsigned STAGE_RESERVE[WALK_STAGES] = '{4, 2, 0, 0, 0, 0, 0, 1};
  localparam int unsigned STAGE_LEAF_RESERVE[WALK_STAGES] = '{2, 1, 0, 0, 0, 0, 0, 0};
  localparam int unsigned STAGE_FENCE_RESERVE[WALK_STAGES] = '{1, 0, 0, 0, 0, 0, 0, 2};
  localparam int unsigned ROOT_RESERVE = 3;
  localparam int unsigned ROOT_FENCE_RESERVE = 1;
  localparam int unsigned DEFERRED_DEPTH = 32;

  // environment limits
  localparam int unsigned IN_FLIGHT_LIMIT = 96;
  localparam int unsigned LIST_OFFER_LIMIT = 8;
  localparam int unsigned POOL_OFFER_LIMIT = 80;
  localparam int unsigned READY_LIMIT = 400;
  localparam int unsigned ANSWER_LIMIT = 60;
  localparam int unsigned BUDGET_GRACE = 40;
  localparam int unsigned ADVANCE_LAG = 6;
  localparam int unsigned COUNT_HOLD = 7;
  localparam int unsigned VIEW_SPAN = 4;

  // pool pieces settle this long after the last free, return or release of their pool
  localparam int unsigned SETTLE_BASE = 40;
  localparam int unsigned SETTLE_PER_OP = 10;

  typedef enum int {
    ANSWER_CAPACITY = 0,
    ANSWER_WAIT = 1,
    ANSWER_GRANTED = 2,
    ANSWER_NONE = 3
  } answer_e;

  typedef enum int {
    Q_FREE,
    Q_ALLOC,
    Q_DEFERRED,
    Q_RELEASING,
    Q_PENDING,
    Q_BUFFER
  } quarter_e;

  // line categories of the best-fit carving
  typedef enum int {
    CAT_NONE,
    CAT_A,
    CAT_D,
    CAT_B,
    CAT_C,
    CAT_F,
    CAT_L
  } category_e;

  function automatic string answer_name(answer_e answer);
    case (answer)
      ANSWER_GRANTED: return "granted";
      ANSWER_WAIT: return "wait";
      ANSWER_CAPACITY: return "capacity";
      default: return "none";
    endcase
  endfunction

  function automatic int class_pool(int unsigned c);
    if ((c < ROOT_CLASS_BASE) && ((c % STAGE_CLASSES) != 4)) return int'(c / STAGE_CLASSES);
    if ((c >= ROOT_CLASS_BASE) && (c < ROOT_FENCE_CLASS)) return ROOT_POOL;
    return -1;
  endfunction

  function automatic int unsigned class_kind(int unsigned c);
    return (c < ROOT_CLASS_BASE) ? (c % STAGE_CLASSES) : (c - ROOT_CLASS_BASE);
  endfunction

  function automatic int class_list(int unsigned c);
    if ((c < ROOT_CLASS_BASE) && ((c % STAGE_CLASSES) == 4)) return int'(c / STAGE_CLASSES);
    if (c == ROOT_FENCE_CLASS) return WALK_STAGES;
    if (c == RECORD_CLASS) return WALK_STAGES + 1;
    return -1;
  endfunction

  function automatic int unsigned pool_class(int unsigned pool, int unsigned kind);
    return (pool < WALK_STAGES) ? (STAGE_CLASSES * pool + kind) : (ROOT_CLASS_BASE + kind);
  endfunction

  function automatic int unsigned list_class(int unsigned list);
    if (list < WALK_STAGES) return STAGE_CLASSES * list + 4;
    return (list == WALK_STAGES) ? ROOT_FENCE_CLASS : RECORD_CLASS;
  endfunction

  function automatic int unsigned pool_kinds(int unsigned pool);
    return (pool == ROOT_POOL) ? 3 : 4;
  endfunction

  function automatic int unsigned piece_quarters(int unsigned kind);
    case (kind)
      KIND_QUARTER: return 1;
      KIND_HALF: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic category_e mask_category(int unsigned mask, bit leaf_backed);
    case (mask)
      1, 2, 4, 8: return CAT_A;
      5, 10, 9, 6: return CAT_D;
      3, 12: return CAT_B;
      7, 11, 13, 14: return CAT_C;
      15: return leaf_backed ? CAT_L : CAT_F;
      default: return CAT_NONE;
    endcase
  endfunction

  // quarter taken from a line of the given mask, by the carving table
  function automatic int unsigned carve_quarter(int unsigned kind, int unsigned mask);
    if (kind == KIND_QUARTER) begin
      case (mask)
        7: return 2;
        11: return 3;
        13: return 0;
        14: return 1;
        12: return 2;
        default: begin
          for (int unsigned q = 0; q < 4; q++) if (mask[q]) return q;
          return 0;
        end
      endcase
    end
    if (kind == KIND_HALF) return ((mask & 3) == 3) ? 0 : 2;
    return 0;
  endfunction

  // pass and fail tally, per check and per test
  class kl_tally;
    static int unsigned checks = 0;
    static int unsigned errors = 0;

    static function void check(bit condition, string what);
      checks++;
      if (!condition) begin
        errors++;
        if (errors <= 60) $display("FAIL %0t: %s", $time / 10, what);
      end
    endfunction
  endclass

  // one lookup in flight
  class kl_lookup;
    epoch_t epoch;
    longint unsigned admitted;
    longint unsigned due;
  endclass

  // lookup traffic seen by the epoch tracker, one admission and one release per cycle at most
  class kl_lookup_source;
    kl_lookup flight[$];
    int unsigned admit_percent;
    int unsigned life_min;
    int unsigned life_max;

    bit admit;
    bit release_valid;
    epoch_t release_epoch;

    function new();
      admit_percent = 0;
      life_min = 44;
      life_max = 90;
    endfunction

    function void reset();
      flight.delete();
      admit = 1'b0;
      release_valid = 1'b0;
    endfunction

    // releases at this edge leave before the admission at this edge joins
    function void plan(epoch_t epoch, longint unsigned edge_number);
      int best;
      kl_lookup lookup;
      best = -1;
      foreach (flight[i]) begin
        if ((flight[i].due <= edge_number) && ((best < 0) || (flight[i].due < flight[best].due))) begin
          best = i;
        end
      end
      release_valid = best >= 0;
      if (release_valid) begin
        release_epoch = flight[best].epoch;
        flight.delete(best);
      end
      admit = (flight.size() < IN_FLIGHT_LIMIT - 1) && ($urandom_range(99) < admit_percent);
      if (admit) begin
        lookup = new();
        lookup.epoch = epoch;
        lookup.admitted = edge_number;
        lookup.due = edge_number + 64'($urandom_range(life_max, life_min));
        flight.push_back(lookup);
      end
    endfunction

    // edge of the oldest admission still in flight, ignoring one admitted at edge_number
    function longint unsigned oldest_admission(longint unsigned edge_number);
      longint unsigned oldest;
      oldest = edge_number;
      foreach (flight[i]) begin
        if (flight[i].admitted < oldest) oldest = flight[i].admitted;
      end
      return oldest;
    endfunction
  endclass

  // a reservation
  class kl_request;
    int unsigned count[NUM_CLASSES];
    bit check;

    function string describe();
      string text;
      text = check ? "checked" : "unchecked";
      foreach (count[c]) if (count[c] != 0) text = {text, $sformatf(" c%0d=%0d", c, count[c])};
      return text;
    endfunction
  endclass

  // everything presented at one clock edge
  class kl_edge;
    longint unsigned number;
    epoch_t epoch;
    bit drain_valid;
    epoch_t drain_epoch;
    bit reserve;
    kl_request request;
    bit return_valid;
    int unsigned return_count[NUM_CLASSES];
    bit alloc[NUM_CLASSES];
    int unsigned unit[NUM_CLASSES];
    bit free_valid;
    int unsigned free_class;
    int unsigned free_unit;
    bit free_deferred;
  endclass

  // counts of one pool that the answer and the registers depend on, [0] settled pieces only and
  // [1] with every piece in flight back
  class kl_pool_view;
    int hp;
    int hl;
    int up;
    int ul;
    int wf[2];
    int wl[2];
    int dw;
    int dwl;
    int free_quarters[2];
    int halves[2];
    int deferred_quarters[2];
    int fifo_entries[2];
    int buffered_quarters;
    int allocated_quarters;
    bit certain;
  endclass

  class kl_list_view;
    int held;
    int free_units;
    int deferred_units;
    int allocated;
  endclass

  // the state one cycle showed
  class kl_view;
    longint unsigned number;
    kl_pool_view pools[NUM_POOLS];
    kl_list_view lists[NUM_LISTS];
  endclass

  // one pool entry waiting for its grace period
  class kl_deferred_entry;
    int unsigned kind;
    int unsigned unit;
    int unsigned closed_by;
    bit releasing;
  endclass

  // reference model of a pool, quarter by quarter
  class kl_pool_model;
    int unsigned index;
    int unsigned lines;
    int unsigned leaf_lines;
    int unsigned reserve;
    int unsigned leaf_reserve;
    quarter_e state[];
    int unsigned holder[];
    longint unsigned freed_at[int unsigned];
    kl_deferred_entry fifo[$];
    int held[4];
    bit buffer_valid[4];
    int unsigned buffer_unit[4];
    longint unsigned buffer_since[4];
    longint unsigned last_uncertain;
    int unsigned uncertain_ops;
    int unsigned allocated_quarters;

    function new(int unsigned pool_index);
      index = pool_index;
      if (pool_index == ROOT_POOL) begin
        lines = ROOT_RUN_LINES;
        leaf_lines = 0;
        reserve = ROOT_RESERVE;
        leaf_reserve = 0;
      end else begin
        lines = STAGE_RUN_LINES[pool_index];
        leaf_lines = STAGE_LEAF_LINES[pool_index];
        reserve = STAGE_RESERVE[pool_index];
        leaf_reserve = STAGE_LEAF_RESERVE[pool_index];
      end
      reset();
    endfunction

    function void reset();
      state = new[4 * lines];
      holder = new[4 * lines];
      foreach (state[q]) begin
        state[q]  = Q_FREE;
        holder[q] = 0;
      end
      freed_at.delete();
      fifo.delete();
      foreach (held[k]) begin
        held[k] = 0;
        buffer_valid[k] = 1'b0;
        buffer_unit[k] = 0;
        buffer_since[k] = 0;
      end
      last_uncertain = 0;
      uncertain_ops = 0;
      allocated_quarters = 0;
    endfunction

    function int unsigned capacity_quarters();
      return 4 * lines;
    endfunction

    function bit unit_legal(int unsigned kind, int unsigned unit);
      int unsigned line;
      int unsigned q;
      line = unit >> 2;
      q = unit & 3;
      if (line >= lines) return 1'b0;
      case (kind)
        KIND_QUARTER: return 1'b1;
        KIND_HALF: return (q == 0) || (q == 2);
        KIND_LINE: return q == 0;
        default: return (q == 0) && (line < leaf_lines);
      endcase
    endfunction

    function bit quarter_free(int unsigned q, bit in_flight);
      if (state[q] == Q_FREE) return 1'b1;
      return in_flight && ((state[q] == Q_PENDING) || (state[q] == Q_RELEASING));
    endfunction

    function int unsigned line_mask(int unsigned line, bit in_flight);
      int unsigned mask;
      mask = 0;
      for (int unsigned q = 0; q < 4; q++) if (quarter_free(4 * line + q, in_flight)) mask |= 1 << q;
      return mask;
    endfunction

    function bit certain();
      foreach (state[q]) if ((state[q] == Q_PENDING) || (state[q] == Q_RELEASING)) return 1'b0;
      return 1'b1;
    endfunction

    function void uncertain(longint unsigned edge_number);
      last_uncertain = edge_number;
      uncertain_ops++;
    endfunction

    // pieces in flight are taken as back once their pool has been quiet long enough
    function void settle(longint unsigned edge_number);
      if (uncertain_ops == 0) return;
      if (edge_number - last_uncertain <= 64'(SETTLE_BASE + SETTLE_PER_OP * uncertain_ops)) return;
      foreach (state[q]) begin
        if ((state[q] == Q_PENDING) || (state[q] == Q_RELEASING)) state[q] = Q_FREE;
      end
      for (int i = fifo.size() - 1; i >= 0; i--) if (fifo[i].releasing) fifo.delete(i);
      uncertain_ops = 0;
    endfunction

    function int undrained_entries();
      int count;
      count = 0;
      foreach (fifo[i]) if (!fifo[i].releasing) count++;
      return count;
    endfunction

    function kl_pool_view view();
      kl_pool_view v;
      int unsigned mask;
      v = new();
      v.hp = held[KIND_QUARTER] + held[KIND_HALF] + held[KIND_LINE];
      v.hl = held[KIND_LEAF];
      v.up = int'(buffer_valid[KIND_QUARTER]) + int'(buffer_valid[KIND_HALF]) +
          int'(buffer_valid[KIND_LINE]);
      v.ul = int'(buffer_valid[KIND_LEAF]);
      v.buffered_quarters = 0;
      foreach (buffer_valid[k]) if (buffer_valid[k]) v.buffered_quarters += piece_quarters(k);
      v.allocated_quarters = allocated_quarters;
      for (int s = 0; s < 2; s++) begin
        v.wf[s] = 0;
        v.wl[s] = 0;
        v.free_quarters[s] = 0;
        v.halves[s] = 0;
        for (int unsigned line = 0; line < lines; line++) begin
          mask = line_mask(line, s[0]);
          if (mask == 15) begin
            if (line < leaf_lines) v.wl[s]++;
            else v.wf[s]++;
          end else begin
            if ((mask & 3) == 3) v.halves[s]++;
            if ((mask & 12) == 12) v.halves[s]++;
          end
          v.free_quarters[s] += $countones(mask);
        end
      end
      v.dw = 0;
      v.dwl = 0;
      v.deferred_quarters[0] = 0;
      v.deferred_quarters[1] = 0;
      v.fifo_entries[0] = 0;
      v.fifo_entries[1] = fifo.size();
      foreach (fifo[i]) begin
        v.deferred_quarters[1] += piece_quarters(fifo[i].kind);
        if (!fifo[i].releasing) begin
          v.deferred_quarters[0] += piece_quarters(fifo[i].kind);
          v.fifo_entries[0]++;
          if (fifo[i].kind >= KIND_LINE) begin
            v.dw++;
            if ((fifo[i].unit >> 2) < leaf_lines) v.dwl++;
          end
        end
      end
      v.certain = certain();
      return v;
    endfunction

    // piece the carving table takes for a class, from settled free pieces, or -1
    function int best_fit(int unsigned kind, output category_e category);
      category_e order[$];
      int unsigned mask;
      case (kind)
        KIND_QUARTER: order = '{CAT_A, CAT_D, CAT_C, CAT_B, CAT_F, CAT_L};
        KIND_HALF: order = '{CAT_B, CAT_C, CAT_F, CAT_L};
        KIND_LINE: order = '{CAT_F, CAT_L};
        default: order = '{CAT_L};
      endcase
      category = CAT_NONE;
      foreach (order[i]) begin
        for (int unsigned line = 0; line < lines; line++) begin
          mask = line_mask(line, 1'b0);
          if (mask_category(mask, line < leaf_lines) == order[i]) begin
            category = order[i];
            return int'(4 * line + carve_quarter(kind, mask));
          end
        end
      end
      return -1;
    endfunction

    function category_e unit_category(int unsigned unit);
      int unsigned line;
      line = unit >> 2;
      return mask_category(line_mask(line, 1'b0), line < leaf_lines);
    endfunction
  endclass

  // reference model of a FIFO free list
  class kl_list_model;
    int unsigned index;
    int unsigned capacity;
    int unsigned reserve;
    bit free_units[int unsigned];
    bit allocated[int unsigned];
    int unsigned deferred_unit[$];
    int unsigned deferred_instance[$];
    longint unsigned freed_at[int unsigned];
    int held;

    function new(int unsigned list_index);
      index = list_index;
      if (list_index < WALK_STAGES) begin
        capacity = STAGE_FENCE_LINES[list_index];
        reserve  = STAGE_FENCE_RESERVE[list_index];
      end else if (list_index == WALK_STAGES) begin
        capacity = ROOT_FENCE_LINES;
        reserve  = ROOT_FENCE_RESERVE;
      end else begin
        capacity = RECORD_UNITS;
        reserve  = 0;
      end
      reset();
    endfunction

    function void reset();
      free_units.delete();
      allocated.delete();
      deferred_unit.delete();
      deferred_instance.delete();
      freed_at.delete();
      held = 0;
      for (int unsigned u = 0; u < capacity; u++) free_units[u] = 1'b1;
    endfunction

    function kl_list_view view();
      kl_list_view v;
      v = new();
      v.held = held;
      v.free_units = free_units.num();
      v.deferred_units = deferred_unit.size();
      v.allocated = allocated.num();
      return v;
    endfunction
  endclass

  // answers of the allocator rules for one view
  class kl_rules;
    // a request's plain and leaf-backed units in one pool, and the reserves that its check adds
    static function void pool_ask(int unsigned p, kl_request r, output int n_plain,
                                  output int n_leaf, output int res, output int leaf_res);
      bit checked;
      n_plain = int'(r.count[pool_class(p, KIND_QUARTER)]) + int'(r.count[pool_class(
          p, KIND_HALF)]) + int'(r.count[pool_class(p, KIND_LINE)]);
      n_leaf = (p == ROOT_POOL) ? 0 : int'(r.count[pool_class(p, KIND_LEAF)]);
      checked = r.check && ((n_plain + n_leaf) != 0);
      res = checked ? int'((p == ROOT_POOL) ? ROOT_RESERVE : STAGE_RESERVE[p]) : 0;
      leaf_res = (checked && (p != ROOT_POOL)) ? int'(STAGE_LEAF_RESERVE[p]) : 0;
    endfunction

    // the same for a list
    static function void list_ask(int unsigned l, kl_request r, output int n, output int res);
      n = int'(r.count[list_class(l)]);
      res = (r.check && (n != 0)) ? int'((l < WALK_STAGES) ? STAGE_FENCE_RESERVE[l] :
          ((l == WALK_STAGES) ? ROOT_FENCE_RESERVE : 0)) : 0;
    endfunction

    // settled 0 counts only settled pieces, 1 counts pieces in flight as back; every_memory 0
    // leaves out the memories the request asks nothing of
    static function answer_e answer(kl_view v, kl_request r, bit in_flight, bit every_memory);
      bit fits;
      bit covers;
      fits   = 1'b1;
      covers = 1'b1;
      for (int unsigned p = 0; p < NUM_POOLS; p++) begin
        kl_pool_view pv;
        int n_plain;
        int n_leaf;
        int res;
        int leaf_res;
        pv = v.pools[p];
        pool_ask(p, r, n_plain, n_leaf, res, leaf_res);
        if (every_memory || ((n_plain + n_leaf) != 0)) begin
          // the reserves enter the capacity decision only
          if ((pv.hl - pv.ul) + n_leaf > pv.wl[in_flight]) fits = 1'b0;
          if ((pv.hp - pv.up) + (pv.hl - pv.ul) + n_plain + n_leaf >
              pv.wf[in_flight] + pv.wl[in_flight]) begin
            fits = 1'b0;
          end
        end
        if (n_leaf + leaf_res > pv.wl[in_flight] + pv.dwl) covers = 1'b0;
        if (n_plain + n_leaf + res > pv.wf[in_flight] + pv.wl[in_flight] + pv.dw) covers = 1'b0;
      end
      for (int unsigned l = 0; l < NUM_LISTS; l++) begin
        kl_list_view lv;
        int n;
        int res;
        lv = v.lists[l];
        list_ask(l, r, n, res);
        if ((every_memory || (n != 0)) && (lv.held + n > lv.free_units)) fits = 1'b0;
        if (n + res > lv.free_units + lv.deferred_units) covers = 1'b0;
      end
      if (!covers) return ANSWER_CAPACITY;
      return fits ? ANSWER_GRANTED : ANSWER_WAIT;
    endfunction

    // margins of a settled view in lines or units: a fit margin below zero waits and a cover margin
    // below zero is refused, the covers taken over the asked memories only
    static function void margins(kl_view v, kl_request r, output int fit_margin,
                                 output int cover_margin);
      fit_margin   = 1 << 30;
      cover_margin = 1 << 30;
      for (int unsigned p = 0; p < NUM_POOLS; p++) begin
        kl_pool_view pv;
        int n_plain;
        int n_leaf;
        int res;
        int leaf_res;
        pv = v.pools[p];
        pool_ask(p, r, n_plain, n_leaf, res, leaf_res);
        fit_margin = min(fit_margin, pv.wl[0] - (pv.hl - pv.ul) - n_leaf);
        fit_margin = min(fit_margin, pv.wf[0] + pv.wl[0] - (pv.hp - pv.up) - (pv.hl - pv.ul) -
                                     n_plain - n_leaf);
        if ((n_plain + n_leaf) != 0) begin
          cover_margin = min(cover_margin, pv.wl[0] + pv.dwl - n_leaf - leaf_res);
          cover_margin = min(cover_margin,
                             pv.wf[0] + pv.wl[0] + pv.dw - n_plain - n_leaf - res);
        end
      end
      for (int unsigned l = 0; l < NUM_LISTS; l++) begin
        kl_list_view lv;
        int n;
        int res;
        lv = v.lists[l];
        list_ask(l, r, n, res);
        fit_margin = min(fit_margin, lv.free_units - lv.held - n);
        if (n != 0) cover_margin = min(cover_margin, lv.free_units + lv.deferred_units - n - res);
      end
    endfunction

    static function int min(int a, int b);
      return (a < b) ? a : b;
    endfunction

    // register counts for a select, [0] and [1] as in the pool view
    static function void counts(kl_view v, int unsigned select, output int free_low,
                                output int free_high, output int deferred_low,
                                output int deferred_high);
      int p;
      int l;
      int a;
      int b;
      free_low = 0;
      free_high = 0;
      deferred_low = 0;
      deferred_high = 0;
      if (select >= NUM_CLASSES) return;
      p = class_pool(select);
      l = class_list(select);
      if (p >= 0) begin
        case (class_kind(select))
          KIND_QUARTER: begin
            a = v.pools[p].free_quarters[0];
            b = v.pools[p].free_quarters[1];
            deferred_low = v.pools[p].deferred_quarters[0];
            deferred_high = v.pools[p].deferred_quarters[1];
          end
          KIND_HALF: begin
            a = v.pools[p].halves[0];
            b = v.pools[p].halves[1];
          end
          KIND_LINE: begin
            a = v.pools[p].wf[0];
            b = v.pools[p].wf[1];
          end
          default: begin
            a = v.pools[p].wl[0];
            b = v.pools[p].wl[1];
          end
        endcase
        free_low  = (a < b) ? a : b;
        free_high = (a < b) ? b : a;
      end else if (l >= 0) begin
        free_low = v.lists[l].free_units;
        free_high = free_low;
        deferred_low = v.lists[l].deferred_units;
        deferred_high = deferred_low;
      end
    endfunction
  endclass

  // reference model of the allocator
  class kl_alloc_model;
    kl_pool_model pools[NUM_POOLS];
    kl_list_model lists[NUM_LISTS];
    kl_lookup_source source;
    int unsigned instance_number;
    int unsigned closed_instance[$];
    epoch_t closed_epoch[$];
    bit epoch_seen;
    epoch_t last_epoch;

    function new(kl_lookup_source lookup_source);
      source = lookup_source;
      foreach (pools[p]) pools[p] = new(p);
      foreach (lists[l]) lists[l] = new(l);
      reset();
    endfunction

    function void reset();
      foreach (pools[p]) pools[p].reset();
      foreach (lists[l]) lists[l].reset();
      instance_number = 0;
      closed_instance.delete();
      closed_epoch.delete();
      epoch_seen = 1'b0;
    endfunction

    function kl_view view(longint unsigned edge_number);
      kl_view v;
      v = new();
      v.number = edge_number;
      foreach (pools[p]) v.pools[p] = pools[p].view();
      foreach (lists[l]) v.lists[l] = lists[l].view();
      return v;
    endfunction

    function void settle(longint unsigned edge_number);
      foreach (pools[p]) pools[p].settle(edge_number);
    endfunction

    function bit all_certain();
      foreach (pools[p]) if (!pools[p].certain()) return 1'b0;
      return 1'b1;
    endfunction

    function void grant(kl_request r);
      foreach (r.count[c]) begin
        if (class_pool(c) >= 0) pools[class_pool(c)].held[class_kind(c)] += int'(r.count[c]);
        else lists[class_list(c)].held += int'(r.count[c]);
      end
    endfunction

    // the edge: drains, allocations, frees and returns
    function void step(kl_edge e);
      bit list_deferred_empty[NUM_LISTS];
      foreach (lists[l]) list_deferred_empty[l] = lists[l].deferred_unit.size() == 0;

      // an epoch closes when the current epoch moves on
      if (epoch_seen && (e.epoch != last_epoch)) begin
        kl_tally::check(e.epoch == epoch_t'(last_epoch + 2'd1), "epoch advances by one");
        closed_instance.push_back(instance_number);
        closed_epoch.push_back(last_epoch);
        if ($test$plusargs("trace")) begin
          $display("trace %0d: epoch %0d closes as instance %0d", e.number, last_epoch,
                   instance_number);
        end
        instance_number++;
      end
      epoch_seen = 1'b1;
      last_epoch = e.epoch;

      // the oldest closed epoch drained: everything deferred up to its close comes back
      if ($test$plusargs("trace") && e.drain_valid) begin
        $display("trace %0d: drain of epoch %0d, closed %p", e.number, e.drain_epoch,
                 closed_instance);
      end
      if (e.drain_valid) begin
        kl_tally::check(closed_instance.size() != 0, "drain follows a close");
        if (closed_instance.size() != 0) begin
          int unsigned drained;
          drained = closed_instance.pop_front();
          kl_tally::check(closed_epoch.pop_front() == e.drain_epoch, "drains arrive oldest first");
          foreach (lists[l]) begin
            kl_list_model m;
            m = lists[l];
            while ((m.deferred_unit.size() != 0) && (m.deferred_instance[0] <= drained)) begin
              m.free_units[m.deferred_unit[0]] = 1'b1;
              void'(m.deferred_unit.pop_front());
              void'(m.deferred_instance.pop_front());
            end
          end
          foreach (pools[p]) begin
            kl_pool_model m;
            bit any;
            m   = pools[p];
            any = 1'b0;
            foreach (m.fifo[i]) begin
              if (!m.fifo[i].releasing && (m.fifo[i].closed_by <= drained)) begin
                m.fifo[i].releasing = 1'b1;
                for (int unsigned q = 0; q < piece_quarters(m.fifo[i].kind); q++) begin
                  m.state[m.fifo[i].unit+q] = Q_RELEASING;
                end
                m.uncertain(e.number);
                any = 1'b1;
              end
            end
          end
        end
      end

      // allocations of the offered units
      foreach (e.alloc[c]) begin
        if (e.alloc[c]) begin
          int p;
          p = class_pool(c);
          if (p >= 0) take_piece(p, class_kind(c), e.unit[c], e.number, c);
          else take_list_unit(class_list(c), e.unit[c], e.number, c);
        end
      end

      // frees, an immediate list free straight to free only when nothing was deferred before
      if ($test$plusargs("trace") && e.free_valid) begin
        $display("trace %0d: free class %0d unit 0x%0h%s in instance %0d", e.number, e.free_class,
                 e.free_unit, e.free_deferred ? " deferred" : "", instance_number);
      end
      if ($test$plusargs("trace")) begin
        foreach (e.alloc[c]) begin
          if (e.alloc[c]) $display("trace %0d: alloc class %0d unit 0x%0h", e.number, c, e.unit[c]);
        end
      end
      if (e.free_valid) begin
        int p;
        p = class_pool(e.free_class);
        if (p >= 0) begin
          kl_pool_model m;
          int unsigned kind;
          m = pools[p];
          kind = class_kind(e.free_class);
          if (e.free_deferred) begin
            kl_deferred_entry entry;
            kl_tally::check(m.undrained_entries() < int'(DEFERRED_DEPTH), $sformatf(
                            "pool %0d takes a deferred free with %0d entries waiting", p,
                            m.undrained_entries()));
            entry = new();
            entry.kind = kind;
            entry.unit = e.free_unit;
            entry.closed_by = instance_number;
            entry.releasing = 1'b0;
            m.fifo.push_back(entry);
          end else begin
            m.uncertain(e.number);
          end
          for (int unsigned q = 0; q < piece_quarters(kind); q++) begin
            kl_tally::check(m.state[e.free_unit+q] == Q_ALLOC,
                            "testbench frees only allocated pieces");
            m.state[e.free_unit+q] = e.free_deferred ? Q_DEFERRED : Q_PENDING;
            if (e.free_deferred) m.freed_at[e.free_unit+q] = e.number;
          end
          m.allocated_quarters -= piece_quarters(kind);
        end else begin
          kl_list_model m;
          int l;
          l = class_list(e.free_class);
          m = lists[l];
          kl_tally::check(m.allocated.exists(e.free_unit), "testbench frees only allocated units");
          m.allocated.delete(e.free_unit);
          if (!e.free_deferred && list_deferred_empty[l]) begin
            m.free_units[e.free_unit] = 1'b1;
          end else begin
            m.deferred_unit.push_back(e.free_unit);
            m.deferred_instance.push_back(instance_number);
          end
          if (e.free_deferred) m.freed_at[e.free_unit] = e.number;
        end
      end

      // returns of unused budget
      if (e.return_valid) begin
        foreach (e.return_count[c]) begin
          if (class_pool(c) >= 0) begin
            pools[class_pool(c)].held[class_kind(c)] -= int'(e.return_count[c]);
          end else begin
            lists[class_list(c)].held -= int'(e.return_count[c]);
          end
        end
      end
    endfunction

    function void take_piece(int p, int unsigned kind, int unsigned unit, longint unsigned number,
                             int unsigned c);
      kl_pool_model m;
      m = pools[p];
      kl_tally::check(m.buffer_valid[kind] && (m.buffer_unit[kind] == unit), $sformatf(
                      "class %0d takes unit 0x%0h that its buffer does not hold", c, unit));
      for (int unsigned q = 0; q < piece_quarters(kind); q++) begin
        int unsigned qi;
        qi = unit + q;
        if (qi >= m.state.size()) continue;
        kl_tally::check(m.state[qi] == Q_BUFFER, $sformatf(
                        "class %0d unit 0x%0h quarter %0d allocated while not buffered", c, unit, q));
        if (m.freed_at.exists(qi)) begin
          kl_tally::check(source.oldest_admission(number) > m.freed_at[qi], $sformatf(
                          "class %0d unit 0x%0h reused while a lookup that could reach it is in flight",
                          c, unit));
          m.freed_at.delete(qi);
        end
        m.state[qi] = Q_ALLOC;
      end
      m.buffer_valid[kind] = 1'b0;
      m.held[kind]--;
      m.allocated_quarters += piece_quarters(kind);
    endfunction

    function void take_list_unit(int l, int unsigned unit, longint unsigned number, int unsigned c);
      kl_list_model m;
      m = lists[l];
      kl_tally::check(m.free_units.exists(unit), $sformatf(
                      "class %0d unit %0d allocated while not free", c, unit));
      kl_tally::check(!m.allocated.exists(unit), $sformatf(
                      "class %0d unit %0d allocated twice", c, unit));
      if (m.freed_at.exists(unit)) begin
        kl_tally::check(source.oldest_admission(number) > m.freed_at[unit], $sformatf(
                        "class %0d unit %0d reused while a lookup that could reach it is in flight",
                        c, unit));
        m.freed_at.delete(unit);
      end
      m.free_units.delete(unit);
      m.allocated[unit] = 1'b1;
      m.held--;
    endfunction
  endclass

  // a directed free
  class kl_free;
    int unsigned class_index;
    int unsigned unit;
    bit deferred;
  endclass

  // the change side: reservations, allocations, returns and frees, random or directed
  class kl_change_agent;
    int balance[NUM_CLASSES];
    int unsigned held[NUM_CLASSES][$];
    int unsigned allocated_log[NUM_CLASSES][$];
    kl_request directed_requests[$];
    kl_free directed_frees[$];
    int unsigned alloc_wanted[NUM_CLASSES];
    int unsigned return_wanted[NUM_CLASSES];
    answer_e last_answer;
    int unsigned answers;

    // random knobs, percent per cycle
    int unsigned reserve_percent;
    int unsigned alloc_percent;
    int unsigned return_percent;
    int unsigned free_percent;
    int unsigned immediate_percent;
    int unsigned request_max;

    // presented this cycle
    kl_free free_now;
    kl_request reserve_now;

    function new();
      quiet();
      reset();
    endfunction

    function void quiet();
      reserve_percent = 0;
      alloc_percent = 0;
      return_percent = 0;
      free_percent = 0;
      immediate_percent = 0;
      request_max = 4;
    endfunction

    function void reset();
      foreach (balance[c]) begin
        balance[c] = 0;
        held[c].delete();
        allocated_log[c].delete();
        alloc_wanted[c] = 0;
        return_wanted[c] = 0;
      end
      directed_requests.delete();
      directed_frees.delete();
      free_now = null;
      reserve_now = null;
      last_answer = ANSWER_NONE;
      answers = 0;
    endfunction

    virtual function void take_answer(answer_e answer, kl_request request);
      if (answer == ANSWER_GRANTED) begin
        foreach (balance[c]) balance[c] += int'(request.count[c]);
      end
      last_answer = answer;
      answers++;
    endfunction

    function kl_request random_request();
      kl_request request;
      int unsigned classes;
      request = new();
      classes = 1 + $urandom_range(2);
      repeat (classes) begin
        int unsigned c;
        if ($urandom_range(99) < 70) begin
          int unsigned p;
          p = $urandom_range(NUM_POOLS - 1);
          c = pool_class(p, $urandom_range(pool_kinds(p) - 1));
        end else begin
          c = list_class($urandom_range(NUM_LISTS - 1));
        end
        request.count[c] = 1 + $urandom_range(request_max - 1);
      end
      request.check = $urandom_range(1);
      return request;
    endfunction

    // random traffic, which a directed agent may replace
    virtual function kl_request next_request();
      if ($urandom_range(99) < reserve_percent) return random_request();
      return null;
    endfunction

    virtual function void random_returns(kl_edge e);
      if ($urandom_range(99) >= return_percent) return;
      e.return_valid = 1'b1;
      foreach (balance[c]) begin
        if (balance[c] > 0) begin
          e.return_count[c] = $urandom_range(balance[c]);
          if (e.return_count[c] > RESERVE_MAX) e.return_count[c] = RESERVE_MAX;
          balance[c] -= int'(e.return_count[c]);
        end
      end
    endfunction

    virtual function kl_free next_free();
      kl_free f;
      int unsigned class_index;
      int unsigned slot;
      if ($urandom_range(99) >= free_percent) return null;
      class_index = $urandom_range(NUM_CLASSES - 1);
      if (held[class_index].size() == 0) return null;
      slot = $urandom_range(held[class_index].size() - 1);
      f = new();
      f.class_index = class_index;
      f.unit = held[class_index][slot];
      f.deferred = $urandom_range(99) >= immediate_percent;
      held[class_index].delete(slot);
      return f;
    endfunction

    // fill e with this cycle's change-side inputs
    virtual function void plan(kl_edge e, bit reserve_ready, bit free_ready, bit answer_outstanding,
                               logic [NUM_CLASSES-1:0] unit_valid,
                               logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit);
      bit any_balance;

      // reservation, one outstanding at a time, held until taken
      if ((reserve_now == null) && !answer_outstanding) begin
        if (directed_requests.size() != 0) reserve_now = directed_requests.pop_front();
        else reserve_now = next_request();
      end
      e.request = reserve_now;
      e.reserve = (reserve_now != null) && reserve_ready;

      // allocations against the balance
      foreach (e.alloc[c]) begin
        e.alloc[c] = 1'b0;
        e.unit[c]  = 32'(unit[c]);
        if ((balance[c] > 0) && unit_valid[c] && ((alloc_wanted[c] != 0) || ($urandom_range(
                99
            ) < alloc_percent))) begin
          e.alloc[c] = 1'b1;
          balance[c]--;
          if (alloc_wanted[c] != 0) alloc_wanted[c]--;
          allocated_log[c].push_back(32'(unit[c]));
        end
      end

      // returns of unused balance
      e.return_valid = 1'b0;
      any_balance = 1'b0;
      foreach (balance[c]) any_balance |= balance[c] > 0;
      foreach (e.return_count[c]) e.return_count[c] = 0;
      foreach (return_wanted[c]) begin
        if (return_wanted[c] != 0) begin
          e.return_valid = 1'b1;
          e.return_count[c] = return_wanted[c];
          balance[c] -= int'(return_wanted[c]);
          return_wanted[c] = 0;
        end
      end
      if (!e.return_valid && any_balance) random_returns(e);

      // one free, held until accepted
      if (free_now == null) begin
        if (directed_frees.size() != 0) begin
          free_now = directed_frees.pop_front();
        end else begin
          free_now = next_free();
        end
      end
      // units taken at this edge can be freed from the next one on
      foreach (e.alloc[c]) begin
        if (e.alloc[c]) held[c].push_back(e.unit[c]);
      end

      e.free_valid = (free_now != null) && free_ready;
      e.free_class = (free_now != null) ? free_now.class_index : 0;
      e.free_unit = (free_now != null) ? free_now.unit : 0;
      e.free_deferred = (free_now != null) ? free_now.deferred : 1'b0;
    endfunction

    function void accepted(bit reserve_taken, bit free_taken);
      if (reserve_taken) reserve_now = null;
      if (free_taken) free_now = null;
    endfunction

    // directed helpers
    function void request(int unsigned class_index, int unsigned count, bit check);
      kl_request r;
      r = new();
      r.count[class_index] = count;
      r.check = check;
      directed_requests.push_back(r);
    endfunction

    function void free_unit(int unsigned class_index, int unsigned unit, bit deferred);
      kl_free f;
      int found;
      f = new();
      f.class_index = class_index;
      f.unit = unit;
      f.deferred = deferred;
      found = -1;
      for (int i = 0; i < held[class_index].size(); i++) begin
        if (held[class_index][i] == unit) found = i;
      end
      if (found >= 0) held[class_index].delete(found);
      directed_frees.push_back(f);
    endfunction

    function void return_budget(int unsigned class_index, int unsigned count);
      return_wanted[class_index] = count;
    endfunction
  endclass

  // environment: drives the interface at the falling edge and runs the model beside it
  class kl_env;
    virtual kl_node_alloc_if vif;
    kl_lookup_source source;
    kl_alloc_model model;
    kl_change_agent agent;
    longint unsigned edge_number;
    int unsigned flip_percent;
    bit flip_now;
    bit follow_advance;
    bit in_reset;
    int unsigned reset_cycles;
    bit ready_seen;
    int unsigned ready_wait;
    int select_force;
    kl_request first_request;

    // views of the last cycles, newest last
    kl_view views[$];
    kl_view current;

    // the reservation waiting for its answer, and the views since two cycles before it was taken
    bit answer_outstanding;
    kl_request answer_request;
    kl_view answer_views[$];
    longint unsigned answer_since;
    bit answer_late_reported;

    // register counts
    int unsigned count_select;
    int unsigned count_age;

    // watchdogs
    int unsigned list_offer_wait[NUM_LISTS];
    int unsigned pool_offer_wait[NUM_CLASSES];
    int unsigned unbudgeted_offer[NUM_CLASSES];
    int unsigned pool_overbuffered[NUM_POOLS];
    int unsigned advance_needed;
    int unsigned advance_possible_age;
    longint unsigned last_buffer_change;

    // sampled this cycle
    epoch_t epoch;
    bit drain_valid;
    epoch_t drain_epoch;
    logic [NUM_CLASSES-1:0] unit_valid;
    logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit;
    bit free_taken;

    // statistics
    int unsigned answers_exact;
    int unsigned answers_ranged;
    int unsigned counts_exact;
    int unsigned counts_ranged;
    int unsigned best_fit_checked;
    int unsigned buffer_returns;
    int unsigned advance_seen;
    int unsigned answer_seen[answer_e];

    function new(virtual kl_node_alloc_if vif_handle);
      vif = vif_handle;
      source = new();
      model = new(source);
      agent = new();
      edge_number = 0;
      flip_percent = 0;
      flip_now = 1'b0;
      follow_advance = 1'b1;
      in_reset = 1'b0;
      select_force = -1;
      answers_exact = 0;
      answers_ranged = 0;
      counts_exact = 0;
      counts_ranged = 0;
      best_fit_checked = 0;
      buffer_returns = 0;
      advance_seen = 0;
      clear_tracking();
    endfunction

    function void clear_tracking();
      views.delete();
      answer_views.delete();
      answer_outstanding = 1'b0;
      answer_request = null;
      answer_late_reported = 1'b0;
      ready_seen = 1'b0;
      ready_wait = 0;
      count_select = 0;
      count_age = 0;
      foreach (list_offer_wait[l]) list_offer_wait[l] = 0;
      foreach (pool_offer_wait[c]) begin
        pool_offer_wait[c]  = 0;
        unbudgeted_offer[c] = 0;
      end
      foreach (pool_overbuffered[p]) pool_overbuffered[p] = 0;
      advance_needed = 0;
      advance_possible_age = 1000;
      last_buffer_change = edge_number;
    endfunction

    function void idle_inputs();
      vif.admit = 1'b0;
      vif.release_valid = 1'b0;
      vif.release_epoch = '0;
      vif.flip = 1'b0;
      vif.reserve_valid = 1'b0;
      vif.reserve_count = '0;
      vif.reserve_check = 1'b0;
      vif.return_valid = 1'b0;
      vif.return_count = '0;
      vif.alloc = '0;
      vif.free_valid = 1'b0;
      vif.free_class = '0;
      vif.free_unit = '0;
      vif.free_deferred = 1'b0;
      vif.select = '0;
    endfunction

    function string masks(kl_pool_model m);
      string text;
      text = "";
      for (int unsigned line = 0; line < m.lines; line++) begin
        text = {text, $sformatf("%0h", m.line_mask(line, 1'b0))};
        if (m.line_mask(line, 1'b0) != m.line_mask(line, 1'b1)) begin
          text = {text, $sformatf("(%0h)", m.line_mask(line, 1'b1))};
        end
        text = {text, " "};
      end
      return text;
    endfunction

    // offered pool pieces against the model: a returned piece goes back in flight, a new one must
    // be free and, in a settled pool, the piece the carving table names
    function void track_buffers();
      for (int unsigned p = 0; p < NUM_POOLS; p++) begin
        kl_pool_model m;
        int unsigned fresh[$];
        m = model.pools[p];
        for (int unsigned k = 0; k < pool_kinds(p); k++) begin
          int unsigned c;
          c = pool_class(p, k);
          if (m.buffer_valid[k] && (!unit_valid[c] || (32'(unit[c]) != m.buffer_unit[k]))) begin
            for (int unsigned q = 0; q < piece_quarters(k); q++) begin
              if (m.buffer_unit[k] + q < m.state.size()) m.state[m.buffer_unit[k]+q] = Q_PENDING;
            end
            if ($test$plusargs("trace")) begin
              $display("trace %0d: class %0d returns unit 0x%0h", edge_number, c, m.buffer_unit[k]);
            end
            m.buffer_valid[k] = 1'b0;
            m.uncertain(edge_number);
            buffer_returns++;
            last_buffer_change = edge_number;
          end
          if (unit_valid[c] && !m.buffer_valid[k]) fresh.push_back(k);
        end
        foreach (fresh[i]) begin
          int unsigned k;
          int unsigned c;
          int unsigned u;
          bit legal;
          k = fresh[i];
          c = pool_class(p, k);
          u = 32'(unit[c]);
          last_buffer_change = edge_number;
          if ($test$plusargs("trace")) begin
            $display("trace %0d: class %0d offers unit 0x%0h, pool %0d masks %s", edge_number, c, u, p,
                     masks(m));
          end
          legal = m.unit_legal(k, u);
          kl_tally::check(legal, $sformatf("class %0d offers unit 0x%0h, outside its pool or kind",
                                           c, u));
          if (!legal) continue;
          if ((fresh.size() == 1) && m.certain()) begin
            category_e expected_category;
            int expected;
            expected = m.best_fit(k, expected_category);
            best_fit_checked++;
            kl_tally::check(expected == int'(u), $sformatf(
                            "class %0d offers unit 0x%0h (line %0d, category %s), the carving table gives 0x%0h (line %0d, category %s)",
                            c, u, u >> 2, m.unit_category(u).name(), expected, expected >>> 2,
                            expected_category.name()));
          end
          for (int unsigned q = 0; q < piece_quarters(k); q++) begin
            quarter_e s;
            s = m.state[u+q];
            kl_tally::check((s == Q_FREE) || (s == Q_PENDING) || (s == Q_RELEASING), $sformatf(
                            "class %0d offers unit 0x%0h whose quarter %0d is %s", c, u, u + q,
                            s.name()));
            m.state[u+q] = Q_BUFFER;
            m.holder[u+q] = c;
          end
          m.buffer_valid[k] = 1'b1;
          m.buffer_unit[k] = u;
          m.buffer_since[k] = edge_number;
        end
      end
    endfunction

    // budget, liveness and list offers
    function void check_offers();
      for (int unsigned p = 0; p < NUM_POOLS; p++) begin
        kl_pool_model m;
        int buffered;
        int budget;
        m = model.pools[p];
        buffered = 0;
        budget = 0;
        for (int unsigned k = 0; k < pool_kinds(p); k++) begin
          int unsigned c;
          category_e category;
          c = pool_class(p, k);
          buffered += int'(m.buffer_valid[k]);
          budget += m.held[k];
          if (m.buffer_valid[k] && (m.held[k] <= 0)) unbudgeted_offer[c]++;
          else unbudgeted_offer[c] = 0;
          kl_tally::check(unbudgeted_offer[c] != BUDGET_GRACE, $sformatf(
                          "class %0d offers unit 0x%0h with no budget held in the class", c,
                          m.buffer_unit[k]));
          if (!m.buffer_valid[k] && (m.held[k] > 0) && m.certain() && ready_seen &&
              (m.best_fit(k, category) >= 0)) begin
            pool_offer_wait[c]++;
          end else begin
            pool_offer_wait[c] = 0;
          end
          kl_tally::check(pool_offer_wait[c] != POOL_OFFER_LIMIT, $sformatf(
                          "class %0d holds budget %0d and its pool a fitting piece, but offers none",
                          c, m.held[k]));
        end
        if (buffered > budget) pool_overbuffered[p]++;
        else pool_overbuffered[p] = 0;
        kl_tally::check(pool_overbuffered[p] != BUDGET_GRACE, $sformatf(
                        "pool %0d buffers %0d pieces for a held budget of %0d", p, buffered, budget));
      end
      for (int unsigned l = 0; l < NUM_LISTS; l++) begin
        kl_list_model m;
        int unsigned c;
        m = model.lists[l];
        c = list_class(l);
        if (unit_valid[c]) begin
          kl_tally::check(m.free_units.exists(32'(unit[c])), $sformatf(
                          "class %0d offers unit %0d, which is not free", c, unit[c]));
        end
        if (!unit_valid[c] && (m.free_units.num() != 0) && ready_seen) list_offer_wait[l]++;
        else list_offer_wait[l] = 0;
        kl_tally::check(list_offer_wait[l] != LIST_OFFER_LIMIT, $sformatf(
                        "class %0d has free units but offers none", c));
      end
    endfunction

    function string pool_summary(kl_view v, kl_request r);
      string text;
      text = "";
      for (int unsigned p = 0; p < NUM_POOLS; p++) begin
        bit asked;
        asked = 1'b0;
        for (int unsigned k = 0; k < pool_kinds(p); k++) asked |= r.count[pool_class(p, k)] != 0;
        if (asked) begin
          text = {
            text,
            $sformatf(
                " [pool %0d: H_P %0d H_L %0d U_P %0d U_L %0d W_F %0d..%0d W_L %0d..%0d DW %0d DW_L %0d]",
                p,
                v.pools[p].hp,
                v.pools[p].hl,
                v.pools[p].up,
                v.pools[p].ul,
                v.pools[p].wf[0],
                v.pools[p].wf[1],
                v.pools[p].wl[0],
                v.pools[p].wl[1],
                v.pools[p].dw,
                v.pools[p].dwl
            )
          };
        end
      end
      for (int unsigned l = 0; l < NUM_LISTS; l++) begin
        if (r.count[list_class(l)] != 0) begin
          text = {
            text,
            $sformatf(
                " [list %0d: held %0d free %0d deferred %0d]",
                l,
                v.lists[l].held,
                v.lists[l].free_units,
                v.lists[l].deferred_units
            )
          };
        end
      end
      return text;
    endfunction

    // the answer against the rules over the views it may have been formed from
    function void check_answer(answer_e answer);
      answer_e low;
      answer_e high;
      answer_e other_low;
      answer_e other_high;
      low = ANSWER_GRANTED;
      high = ANSWER_CAPACITY;
      other_low = ANSWER_GRANTED;
      other_high = ANSWER_CAPACITY;
      foreach (answer_views[i]) begin
        answer_e a;
        a = kl_rules::answer(answer_views[i], answer_request, 1'b0, 1'b1);
        if (a < low) low = a;
        a = kl_rules::answer(answer_views[i], answer_request, 1'b1, 1'b1);
        if (a > high) high = a;
        a = kl_rules::answer(answer_views[i], answer_request, 1'b0, 1'b0);
        if (a < other_low) other_low = a;
        a = kl_rules::answer(answer_views[i], answer_request, 1'b1, 1'b0);
        if (a > other_high) other_high = a;
      end
      if (low == high) answers_exact++;
      else answers_ranged++;
      kl_tally::check((answer >= low) && (answer <= high), $sformatf(
                      "reservation %s answered %s, expected %s%s%s (asked memories only: %s..%s)%s",
                      answer_request.describe(), answer_name(answer), answer_name(low),
                      (low == high) ? "" : "..", (low == high) ? "" : answer_name(high),
                      answer_name(other_low), answer_name(other_high),
                      pool_summary(answer_views[answer_views.size()-1], answer_request)));
    endfunction

    // counts of the held select against the views of the last cycles
    function void check_counts();
      int free_low;
      int free_high;
      int deferred_low;
      int deferred_high;
      int lo;
      int hi;
      int p;
      bit exact;
      kl_view window[$];
      if ((count_age < 4) || (views.size() < 3)) return;
      window = views[views.size()-3:$];
      window.push_back(current);
      free_low = 1 << 30;
      free_high = -1;
      deferred_low = 1 << 30;
      deferred_high = -1;
      exact = 1'b1;
      p = (count_select < NUM_CLASSES) ? class_pool(count_select) : -1;
      foreach (window[i]) begin
        int a;
        int b;
        int c;
        int d;
        kl_rules::counts(window[i], count_select, a, b, c, d);
        if (a < free_low) free_low = a;
        if (b > free_high) free_high = b;
        if (c < deferred_low) deferred_low = c;
        if (d > deferred_high) deferred_high = d;
        if ((p >= 0) && !window[i].pools[p].certain) exact = 1'b0;
      end
      exact &= (free_low == free_high) && (deferred_low == deferred_high);
      if (exact) counts_exact++;
      else counts_ranged++;
      lo = free_low;
      hi = free_high;
      // Pieces in flight can land in any order, and a free aligned half appears and disappears as
      // they do, so the half count is checked only in a settled pool.
      if ((p >= 0) && !exact && (class_kind(count_select) == KIND_HALF)) begin
        lo = 0;
        hi = 1 << 30;
      end
      kl_tally::check((int'(vif.free_count) >= lo) && (int'(vif.free_count) <= hi), $sformatf(
                      "select %0d free count %0d, expected %0d%s", count_select, vif.free_count,
                      lo, (lo == hi) ? "" : $sformatf("..%0d", hi)));
      kl_tally::check((int'(vif.deferred_count) >= deferred_low) &&
                          (int'(vif.deferred_count) <= deferred_high), $sformatf(
                      "select %0d deferred count %0d, expected %0d%s", count_select,
                      vif.deferred_count, deferred_low,
                      (deferred_low == deferred_high) ? "" : $sformatf("..%0d", deferred_high)));

      // conservation in quarters, from the registers, in a settled pool
      if ((p >= 0) && exact && (class_kind(count_select) == KIND_QUARTER)) begin
        kl_tally::check(
            int'(vif.free_count) + int'(vif.deferred_count) + current.pools[p].buffered_quarters +
                current.pools[p].allocated_quarters == int'(model.pools[p].capacity_quarters()),
            $sformatf(
            "pool %0d: free %0d + deferred %0d + buffered %0d + allocated %0d quarters is not its %0d",
            p, vif.free_count, vif.deferred_count, current.pools[p].buffered_quarters,
            current.pools[p].allocated_quarters, model.pools[p].capacity_quarters()));
      end
    endfunction

    // the deferred FIFO of a pool past half full asks for the epoch to close
    function void check_advance();
      bit needed;
      bit possible;
      needed   = 1'b0;
      possible = 1'b0;
      foreach (current.pools[p]) begin
        if (current.pools[p].fifo_entries[0] > int'(DEFERRED_DEPTH / 2)) needed = 1'b1;
        if (current.pools[p].fifo_entries[1] >= int'(DEFERRED_DEPTH / 2)) possible = 1'b1;
      end
      if (needed) advance_needed++;
      else advance_needed = 0;
      if (possible) advance_possible_age = 0;
      else if (advance_possible_age < 1000) advance_possible_age++;
      if (vif.advance_request) advance_seen++;
      kl_tally::check(!((advance_needed > ADVANCE_LAG) && !vif.advance_request),
                      "a deferred FIFO past half full and no advance request");
      kl_tally::check(!(vif.advance_request && (advance_possible_age > ADVANCE_LAG)),
                      "advance request with no deferred FIFO past half full");
    endfunction

    // one cycle: sample, check, plan, drive, and step the model for the coming edge
    task cycle();
      @(negedge vif.clk);
      cycle_body();
    endtask

    task cycle_body();
      kl_edge  e;
      answer_e answer;
      edge_number++;

      epoch = vif.epoch;
      drain_valid = vif.drain_valid;
      drain_epoch = vif.drain_epoch;
      unit_valid = vif.unit_valid;
      unit = vif.unit;

      if (in_reset) begin
        reset_cycles++;
        if (reset_cycles > 1)
          kl_tally::check(!vif.reserve_ready && !vif.free_ready && (vif.unit_valid == '0) &&
                            !vif.reserve_granted && !vif.reserve_wait && !vif.reserve_capacity,
                        "no port takes a transfer in reset");
        idle_inputs();
        return;
      end

      // nothing is offered or answered before the pools are initialized
      answer = ANSWER_NONE;
      if (vif.reserve_granted) answer = ANSWER_GRANTED;
      if (vif.reserve_wait) answer = ANSWER_WAIT;
      if (vif.reserve_capacity) answer = ANSWER_CAPACITY;
      if (!vif.ready) begin
        kl_tally::check(!ready_seen, "ready stays high once up");
        kl_tally::check((vif.unit_valid == '0) && (answer == ANSWER_NONE),
                        "no unit offered and no reservation answered before ready");
        ready_wait++;
        kl_tally::check(ready_wait != READY_LIMIT, "ready within the initialization time");
      end else begin
        ready_seen = 1'b1;
      end

      track_buffers();
      check_offers();
      current = model.view(edge_number);

      // the answer
      kl_tally::check($onehot0({vif.reserve_granted, vif.reserve_wait, vif.reserve_capacity}),
                      "one answer at a time");
      if (answer != ANSWER_NONE) begin
        kl_tally::check(answer_outstanding, "answer without a reservation");
        if (answer_outstanding) begin
          answer_views.push_back(current);
          check_answer(answer);
          if (!answer_seen.exists(answer)) answer_seen[answer] = 0;
          answer_seen[answer]++;
          if (answer == ANSWER_GRANTED) begin
            model.grant(answer_request);
            last_buffer_change = edge_number;
          end
          agent.take_answer(answer, answer_request);
          answer_outstanding = 1'b0;
          answer_views.delete();
          current = model.view(edge_number);
        end
      end else if (answer_outstanding && !answer_late_reported &&
                   (edge_number - answer_since > ANSWER_LIMIT)) begin
        kl_tally::check(1'b0, $sformatf("reservation %s not answered", answer_request.describe()));
        answer_late_reported = 1'b1;
      end

      check_counts();
      check_advance();
      if ($test$plusargs("trace") && (select_force >= 0)) begin
        int a;
        int b;
        int c;
        int d;
        kl_rules::counts(current, count_select, a, b, c, d);
        $display("trace %0d: select %0d shows free %0d deferred %0d, model %0d..%0d and %0d..%0d",
                 edge_number, count_select, vif.free_count, vif.deferred_count, a, b, c, d);
      end

      views.push_back(current);
      if (views.size() > VIEW_SPAN) void'(views.pop_front());
      if (answer_outstanding) answer_views.push_back(current);

      // inputs for the coming edge
      e = new();
      e.number = edge_number;
      e.epoch = epoch;
      e.drain_valid = drain_valid;
      e.drain_epoch = drain_epoch;
      source.plan(epoch, edge_number);
      agent.plan(e, vif.reserve_ready, vif.free_ready, answer_outstanding, unit_valid, unit);
      if (e.reserve) begin
        answer_outstanding = 1'b1;
        answer_request = e.request;
        answer_since = edge_number;
        answer_late_reported = 1'b0;
        answer_views = views[(views.size() > 3 ? views.size() - 3 : 0):$];
      end

      count_age++;
      if (count_age >= COUNT_HOLD) begin
        count_age = 0;
        if (select_force >= 0) count_select = select_force;
        else if ($urandom_range(99) < 88) count_select = $urandom_range(NUM_CLASSES - 1);
        else count_select = $urandom_range(255, NUM_CLASSES);
      end

      vif.admit = source.admit;
      vif.release_valid = source.release_valid;
      vif.release_epoch = source.release_epoch;
      vif.flip = flip_now || ($urandom_range(99) < flip_percent) ||
          (follow_advance && vif.advance_request && ($urandom_range(99) < 30));
      flip_now = 1'b0;
      vif.reserve_valid = agent.reserve_now != null;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        vif.reserve_count[c] = (agent.reserve_now != null) ?
            RESERVE_W'(agent.reserve_now.count[c]) : '0;
        vif.return_count[c] = RESERVE_W'(e.return_count[c]);
        vif.alloc[c] = e.alloc[c];
      end
      vif.reserve_check = (agent.reserve_now != null) && agent.reserve_now.check;
      vif.return_valid = e.return_valid;
      vif.free_valid = agent.free_now != null;
      vif.free_class = CLASS_W'(e.free_class);
      vif.free_unit = UNIT_W'(e.free_unit);
      vif.free_deferred = e.free_deferred;
      vif.select = 8'(count_select);

      if (e.return_valid) last_buffer_change = edge_number;
      agent.accepted(e.reserve, e.free_valid);
      model.step(e);
      model.settle(edge_number);
    endtask

    task run(int unsigned cycles);
      repeat (cycles) cycle();
    endtask

    // reset of the tracker and the allocator together, then the wait for ready
    task reset(int unsigned cycles);
      in_reset  = 1'b1;
      reset_cycles = 0;
      vif.rst_n = 1'b0;
      idle_inputs();
      repeat (cycles) cycle();

      vif.rst_n = 1'b1;
      in_reset  = 1'b0;
      source.reset();
      model.reset();
      agent.reset();
      clear_tracking();
      if (first_request != null) agent.directed_requests.push_back(first_request);
      first_request = null;
      cycle_body();
    endtask

    task await_ready();
      int unsigned spent;
      spent = 0;
      while (!ready_seen && (spent < READY_LIMIT + 10)) begin
        cycle();
        spent++;
      end
    endtask

    task flip();
      flip_now = 1'b1;
      cycle();
    endtask

    // run until every pool is settled, no free waits and no buffer changed for a while
    task settle();
      int unsigned spent;
      spent = 0;
      while ((!model.all_certain() || (agent.directed_frees.size() != 0) ||
              (agent.free_now != null) || answer_outstanding || (agent.reserve_now != null) ||
              (agent.directed_requests.size() != 0) || (edge_number - last_buffer_change < 30)) &&
             (spent < 2000)) begin
        cycle();
        spent++;
      end
      kl_tally::check(spent < 2000, "the allocator settles");
    endtask

    // flip, wait for the drain of every closed epoch, and settle
    task flip_and_drain();
      int unsigned spent;
      flip();
      run(3);
      kl_tally::check(model.closed_instance.size() != 0 || model.instance_number != 0,
                      "the flip closes an epoch");
      spent = 0;
      while ((model.closed_instance.size() != 0) && (spent < 1000)) begin
        cycle();
        spent++;
      end
      kl_tally::check(model.closed_instance.size() == 0, "closed epochs drain");
      settle();
    endtask

    // one reservation from a settled state, and its answer
    task reserve(kl_request r, answer_e expected, output answer_e seen);
      int unsigned answers_start;
      int unsigned spent;
      settle();
      answers_start = agent.answers;
      agent.directed_requests.push_back(r);
      spent = 0;
      while ((agent.answers == answers_start) && (spent < ANSWER_LIMIT + 20)) begin
        cycle();
        spent++;
      end
      seen = (agent.answers == answers_start) ? ANSWER_NONE : agent.last_answer;
      if (expected != ANSWER_NONE) begin
        kl_tally::check(seen == expected, $sformatf(
                        "reservation %s answered %s, the rules give %s", r.describe(),
                        answer_name(seen), answer_name(expected)));
      end
    endtask

    task reserve_one(int unsigned class_index, int unsigned count, bit check, answer_e expected);
      kl_request r;
      answer_e seen;
      r = new();
      r.count[class_index] = count;
      r.check = check;
      reserve(r, expected, seen);
    endtask

    task allocate(int unsigned class_index, int unsigned count);
      int unsigned spent;
      agent.alloc_wanted[class_index] = count;
      spent = 0;
      while ((agent.alloc_wanted[class_index] != 0) && (spent < 200 + 40 * count)) begin
        cycle();
        spent++;
      end
      kl_tally::check(agent.alloc_wanted[class_index] == 0, $sformatf(
                      "class %0d allocations done", class_index));
      agent.alloc_wanted[class_index] = 0;
    endtask

    // reserve and take count units of a class
    task take(int unsigned class_index, int unsigned count);
      int unsigned left;
      left = count;
      while (left != 0) begin
        int unsigned chunk;
        chunk = (left > RESERVE_MAX) ? RESERVE_MAX : left;
        reserve_one(class_index, chunk, 1'b0, ANSWER_GRANTED);
        left -= chunk;
      end
      allocate(class_index, count);
    endtask

    function int unsigned last_unit(int unsigned class_index);
      return agent.allocated_log[class_index][$];
    endfunction

    task free_now_and_wait(int unsigned class_index, int unsigned unit, bit deferred);
      int unsigned spent;
      agent.free_unit(class_index, unit, deferred);
      spent = 0;
      while (((agent.directed_frees.size() != 0) || (agent.free_now != null)) && (spent < 400)) begin
        cycle();
        spent++;
      end
      kl_tally::check(spent < 400, $sformatf("free of class %0d unit 0x%0h accepted", class_index,
                                             unit));
    endtask

    // the offer of a settled class
    task expect_offer(int unsigned class_index, int unsigned expected);
      settle();
      kl_tally::check(unit_valid[class_index] && (32'(unit[class_index]) == expected), $sformatf(
                      "class %0d offers %s0x%0h, expected 0x%0h", class_index,
                      unit_valid[class_index] ? "" : "nothing, last ", unit[class_index],
                      expected));
    endtask

    // counts of one select as the registers show them, settled
    task read_counts(int unsigned select, output int unsigned free_units,
                     output int unsigned deferred_units);
      settle();
      select_force = select;
      count_age = COUNT_HOLD;
      run(COUNT_HOLD + 2);
      free_units = vif.free_count;
      deferred_units = vif.deferred_count;
      select_force = -1;
    endtask

    task expect_counts(int unsigned select, int unsigned free_expected,
                       int unsigned deferred_expected);
      int unsigned free_units;
      int unsigned deferred_units;
      read_counts(select, free_units, deferred_units);
      kl_tally::check((free_units == free_expected) && (deferred_units == deferred_expected),
                      $sformatf("select %0d counts %0d free and %0d deferred, expected %0d and %0d",
                                select, free_units, deferred_units, free_expected,
                                deferred_expected));
    endtask
  endclass

  // traffic at a memory's reserve, every answer checked against the counts of its request's cycle
  class kl_edge_agent extends kl_change_agent;
    kl_env env;
    int pool;
    int unsigned lists[$];
    bit traffic;
    bit counting;
    int unsigned skip_percent;
    int unsigned checked_percent;
    int unsigned mix_percent;
    int unsigned deferred_limit;

    // the edge of the last plan, the one before it, and the edge before the request's cycle
    bit edge_alloc;
    bit edge_return;
    bit edge_free;
    bit prior_alloc;
    bit prior_return;
    bit prior_free;
    bit request_after_alloc;
    bit request_after_return;
    bit request_after_free;
    bit request_after_grant;
    longint unsigned granted_at;
    longint unsigned granted_taken;

    // exact answers by kind, those one line or unit from the other answer, and checked asks
    // just above, at and just below the reserve
    int unsigned exact[3];
    int unsigned one_line[3];
    int unsigned reserve_side[3];
    int unsigned ranged;
    int unsigned after_alloc;
    int unsigned after_return;
    int unsigned after_alloc_return;
    int unsigned after_grant;
    int unsigned after_free;
    int unsigned latency[int unsigned];
    int unsigned mismatches;
    int unsigned taking_edge_changed;

    function new(kl_env environment);
      super.new();
      env = environment;
      pool = -1;
      traffic = 1'b0;
      counting = 1'b0;
      skip_percent = 25;
      checked_percent = 60;
      mix_percent = 15;
      free_percent = 20;
      deferred_limit = 12;
      granted_at = 0;
      granted_taken = 0;
      edge_alloc = 1'b0;
      edge_return = 1'b0;
      edge_free = 1'b0;
      ranged = 0;
      after_alloc = 0;
      after_return = 0;
      after_alloc_return = 0;
      after_grant = 0;
      after_free = 0;
      mismatches = 0;
      taking_edge_changed = 0;
      foreach (exact[a]) begin
        exact[a] = 0;
        one_line[a] = 0;
        reserve_side[a] = 0;
      end
    endfunction

    // units taken so far stay out of the traffic's frees
    function void forget();
      foreach (held[c]) held[c].delete();
    endfunction

    function bit in_play(int unsigned c);
      if ((pool >= 0) && (class_pool(c) == pool)) return 1'b1;
      foreach (lists[i]) if (class_list(c) == int'(lists[i])) return 1'b1;
      return 1'b0;
    endfunction

    // a count just below, at or just above the largest that covers, or that fits
    function int unsigned near_count(int unsigned c, bit check);
      kl_view v;
      int fit_n;
      int cover_n;
      int n;
      v = env.current;
      if (class_pool(c) >= 0) begin
        kl_pool_view pv;
        int p;
        bit leaf;
        p = class_pool(c);
        pv = v.pools[p];
        leaf = class_kind(c) == KIND_LEAF;
        fit_n = pv.wf[0] + pv.wl[0] - (pv.hp - pv.up) - (pv.hl - pv.ul);
        if (leaf) fit_n = kl_rules::min(fit_n, pv.wl[0] - (pv.hl - pv.ul));
        cover_n = pv.wf[0] + pv.wl[0] + pv.dw - (check ? int'(env.model.pools[p].reserve) : 0);
        if (leaf) begin
          cover_n = kl_rules::min(cover_n, pv.wl[0] + pv.dwl -
                                  (check ? int'(env.model.pools[p].leaf_reserve) : 0));
        end
      end else begin
        kl_list_view lv;
        int l;
        l = class_list(c);
        lv = v.lists[l];
        fit_n = lv.free_units - lv.held;
        cover_n = lv.free_units + lv.deferred_units -
            (check ? int'(env.model.lists[l].reserve) : 0);
      end
      n = ($urandom_range(99) < (check ? 60 : 30)) ? cover_n : fit_n;
      n = n + int'($urandom_range(2)) - 1;
      if (n < 1) n = 1;
      if (n > int'(RESERVE_MAX)) n = RESERVE_MAX;
      return n;
    endfunction

    virtual function kl_request next_request();
      kl_request r;
      int unsigned c;
      if (!traffic || ($urandom_range(99) < skip_percent)) return null;
      r = new();
      r.check = $urandom_range(99) < checked_percent;
      if ((pool >= 0) && ((lists.size() == 0) || ($urandom_range(99) < 80))) begin
        int unsigned weight;
        weight = $urandom_range(99);
        c = pool_class(pool, (weight < 20) ? KIND_QUARTER :
                       ((weight < 35) ? KIND_HALF : ((weight < 70) ? KIND_LINE : KIND_LEAF)));
        r.count[c] = near_count(c, r.check);
        if ((lists.size() != 0) && ($urandom_range(99) < mix_percent)) begin
          c = list_class(lists[$urandom_range(lists.size() - 1)]);
          r.count[c] = near_count(c, r.check);
        end
      end else begin
        c = list_class(lists[$urandom_range(lists.size() - 1)]);
        r.count[c] = near_count(c, r.check);
        if ((lists.size() > 1) && ($urandom_range(99) < mix_percent)) begin
          c = list_class(lists[$urandom_range(lists.size() - 1)]);
          r.count[c] = near_count(c, r.check);
        end
      end
      return r;
    endfunction

    // returns in a grant's cycle and the next are likelier; a pool class keeps one unit of its
    // budget, so no offered piece loses its budget and goes back through the pool in mid-traffic
    virtual function void random_returns(kl_edge e);
      int unsigned chance;
      if (!traffic) return;
      chance = (env.edge_number <= granted_at + 1) ? 50 : 10;
      if ($urandom_range(99) >= chance) return;
      foreach (balance[c]) begin
        int keep;
        keep = (class_pool(c) >= 0) ? 1 : 0;
        if (balance[c] > keep) begin
          e.return_count[c] = $urandom_range(balance[c] - keep, 1);
          balance[c] -= int'(e.return_count[c]);
          e.return_valid = 1'b1;
        end
      end
    endfunction

    // pool units go back deferred, so no piece is in flight in the pool; list units either way
    virtual function kl_free next_free();
      kl_free f;
      int unsigned candidates[$];
      int unsigned c;
      int unsigned slot;
      if (!traffic || ($urandom_range(99) >= free_percent)) return null;
      foreach (held[k]) if ((held[k].size() != 0) && in_play(k)) candidates.push_back(k);
      if (candidates.size() == 0) return null;
      c = candidates[$urandom_range(candidates.size() - 1)];
      if ((class_pool(c) >= 0) &&
          (env.model.pools[class_pool(c)].undrained_entries() >= int'(deferred_limit))) begin
        return null;
      end
      slot = $urandom_range(held[c].size() - 1);
      f = new();
      f.class_index = c;
      f.unit = held[c][slot];
      f.deferred = (class_pool(c) >= 0) || ($urandom_range(1) == 0);
      held[c].delete(slot);
      return f;
    endfunction

    virtual function void plan(kl_edge e, bit reserve_ready, bit free_ready, bit answer_outstanding,
                               logic [NUM_CLASSES-1:0] unit_valid,
                               logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit);
      prior_alloc = edge_alloc;
      prior_return = edge_return;
      prior_free = edge_free;
      super.plan(e, reserve_ready, free_ready, answer_outstanding, unit_valid, unit);
      edge_alloc = 1'b0;
      foreach (e.alloc[c]) edge_alloc |= e.alloc[c];
      edge_return = e.return_valid;
      edge_free = e.free_valid;
      if (e.reserve) begin
        request_after_alloc = prior_alloc;
        request_after_return = prior_return;
        request_after_free = prior_free;
        request_after_grant = (granted_taken + 1 == env.edge_number) && (granted_at != 0);
      end
    endfunction

    virtual function void take_answer(answer_e answer, kl_request request);
      check_edge(answer, request);
      super.take_answer(answer, request);
      if (answer == ANSWER_GRANTED) begin
        granted_at = env.edge_number;
        granted_taken = env.answer_since;
      end
    endfunction

    // what the edge before this cycle changed in the memories a request asks for
    function string edge_changes(kl_view prior, kl_view v, kl_request r);
      string text;
      text = "";
      for (int unsigned p = 0; p < NUM_POOLS; p++) begin
        bit asked;
        asked = 1'b0;
        for (int unsigned k = 0; k < pool_kinds(p); k++) asked |= r.count[pool_class(p, k)] != 0;
        if (!asked) continue;
        if ((v.pools[p].hp != prior.pools[p].hp) || (v.pools[p].hl != prior.pools[p].hl)) begin
          text = {text, $sformatf(" pool %0d held %0d/%0d to %0d/%0d,", p, prior.pools[p].hp,
                                  prior.pools[p].hl, v.pools[p].hp, v.pools[p].hl)};
        end
        if ((v.pools[p].up + v.pools[p].ul) > (prior.pools[p].up + prior.pools[p].ul)) begin
          text = {text, $sformatf(" pool %0d carved a piece into a buffer,", p)};
        end
        if ((v.pools[p].wf[0] != prior.pools[p].wf[0]) ||
            (v.pools[p].wl[0] != prior.pools[p].wl[0]) ||
            (v.pools[p].dw != prior.pools[p].dw)) begin
          text = {text, $sformatf(" pool %0d W_F %0d W_L %0d D %0d to %0d %0d %0d,", p,
                                  prior.pools[p].wf[0], prior.pools[p].wl[0], prior.pools[p].dw,
                                  v.pools[p].wf[0], v.pools[p].wl[0], v.pools[p].dw)};
        end
      end
      for (int unsigned l = 0; l < NUM_LISTS; l++) begin
        kl_list_view a;
        kl_list_view b;
        if (r.count[list_class(l)] == 0) continue;
        a = prior.lists[l];
        b = v.lists[l];
        if ((a.held != b.held) || (a.free_units != b.free_units) ||
            (a.deferred_units != b.deferred_units)) begin
          text = {text, $sformatf(" list %0d held %0d free %0d deferred %0d to %0d %0d %0d,", l,
                                  a.held, a.free_units, a.deferred_units, b.held, b.free_units,
                                  b.deferred_units)};
        end
      end
      return (text == "") ? " nothing" : text;
    endfunction

    // A reservation is decided on the counts of the cycle that presents it, which take in every
    // edge before that cycle. Events of the edge that takes it count from the next answer on. The
    // check is exact where no piece in flight can change the rule's answer.
    function void check_edge(answer_e answer, kl_request r);
      kl_view v;
      kl_view after;
      answer_e expected;
      answer_e expected_after;
      answer_e from_margins;
      int fit_margin;
      int cover_margin;
      int unsigned taken;
      after = env.current;
      taken = int'(env.edge_number - env.answer_since);
      v = ((taken >= 1) && (env.views.size() >= taken)) ? env.views[env.views.size()-taken] : after;
      if (counting) begin
        if (!latency.exists(taken)) latency[taken] = 0;
        latency[taken]++;
      end
      expected = kl_rules::answer(v, r, 1'b0, 1'b1);
      if ((kl_rules::answer(v, r, 1'b1, 1'b1) != expected) ||
          (kl_rules::answer(v, r, 1'b0, 1'b0) != expected) ||
          (kl_rules::answer(v, r, 1'b1, 1'b0) != expected)) begin
        if (counting) ranged++;
        return;
      end
      kl_rules::margins(v, r, fit_margin, cover_margin);
      from_margins = (cover_margin < 0) ? ANSWER_CAPACITY :
          ((fit_margin < 0) ? ANSWER_WAIT : ANSWER_GRANTED);
      kl_tally::check(from_margins == expected, $sformatf(
                      "margins fit %0d and cover %0d disagree with the rule's %s", fit_margin,
                      cover_margin, answer_name(expected)));
      expected_after = kl_rules::answer(after, r, 1'b0, 1'b1);
      if (counting && (expected_after != expected)) taking_edge_changed++;
      if (answer != expected) begin
        mismatches++;
        kl_tally::check(1'b0, $sformatf(
                        "cycle %0d: reservation %s, taken %0d cycles before, answered %s; the rule on the counts of its cycle gives %s (fit margin %0d, cover margin %0d); the edge that took it changed:%s%s",
                        env.edge_number, r.describe(), taken, answer_name(answer),
                        answer_name(expected), fit_margin, cover_margin,
                        edge_changes(v, after, r), env.pool_summary(v, r)));
        return;
      end
      if (!counting) return;
      exact[answer]++;
      if (((answer == ANSWER_GRANTED) &&
           ((fit_margin == 0) || (r.check && (cover_margin == 0)))) ||
          ((answer == ANSWER_WAIT) && (fit_margin == -1)) ||
          ((answer == ANSWER_CAPACITY) && (cover_margin == -1))) begin
        one_line[answer]++;
      end
      if (r.check && (cover_margin >= -1) && (cover_margin <= 1)) reserve_side[cover_margin+1]++;
      if (request_after_alloc) after_alloc++;
      if (request_after_return) after_return++;
      if (request_after_alloc && request_after_return) after_alloc_return++;
      if (request_after_free) after_free++;
      if (request_after_grant) after_grant++;
    endfunction
  endclass

  // directed and random tests, each from reset
  class kl_node_alloc_tests;
    kl_env env;
    int unsigned passed;
    int unsigned failed;
    int unsigned seed_offset;

    function new(kl_env environment, int unsigned seed);
      env = environment;
      passed = 0;
      failed = 0;
      seed_offset = seed;
    endfunction

    function void quiet();
      env.agent.quiet();
      env.source.admit_percent = 0;
      env.flip_percent = 0;
      env.follow_advance = 1'b1;
    endfunction

    task fresh();
      quiet();
      env.reset(3);
      env.await_ready();
      env.settle();
    endtask

    // one unit of a class, reserved alone, with its expected piece
    task take_expect(int unsigned class_index, int unsigned expected);
      env.reserve_one(class_index, 1, 1'b0, ANSWER_GRANTED);
      env.expect_offer(class_index, expected);
      env.allocate(class_index, 1);
    endtask

    // every register count after initialization, from the geometry
    task initial_counts();
      int unsigned selects[$];
      fresh();
      for (int unsigned s = 0; s < NUM_CLASSES; s++) selects.push_back(s);
      selects.push_back(NUM_CLASSES);
      selects.push_back(100);
      selects.push_back(255);
      foreach (selects[i]) begin
        int unsigned s;
        int unsigned expected;
        s = selects[i];
        expected = 0;
        if (s < ROOT_CLASS_BASE) begin
          case (s % STAGE_CLASSES)
            KIND_QUARTER: expected = 4 * STAGE_RUN_LINES[s/STAGE_CLASSES];
            KIND_HALF: expected = 0;
            KIND_LINE:
            expected = STAGE_RUN_LINES[s/STAGE_CLASSES] - STAGE_LEAF_LINES[s/STAGE_CLASSES];
            KIND_LEAF: expected = STAGE_LEAF_LINES[s/STAGE_CLASSES];
            default: expected = STAGE_FENCE_LINES[s/STAGE_CLASSES];
          endcase
        end else if (s == ROOT_CLASS_BASE) begin
          expected = 4 * ROOT_RUN_LINES;
        end else if (s == ROOT_CLASS_BASE + 2) begin
          expected = ROOT_RUN_LINES;
        end else if (s == ROOT_FENCE_CLASS) begin
          expected = ROOT_FENCE_LINES;
        end else if (s == RECORD_CLASS) begin
          expected = RECORD_UNITS;
        end
        env.expect_counts(s, expected, 0);
      end
    endtask

    // pieces carved by the best-fit table in stage 1 (lines 0 to 5 leaf-backed)
    task best_fit();
      fresh();
      take_expect(0, 4 * 6 + 0);
      take_expect(0, 4 * 6 + 1);
      take_expect(1, 4 * 6 + 2);
      take_expect(0, 4 * 7 + 0);
      take_expect(1, 4 * 7 + 2);
      take_expect(0, 4 * 7 + 1);
      take_expect(2, 4 * 8);
      take_expect(3, 4 * 0);
      env.expect_counts(1, 0, 0);

      // line 6 back to 1101: a quarter takes the single of category C
      env.free_now_and_wait(0, 4 * 6 + 0, 1'b0);
      env.free_now_and_wait(1, 4 * 6 + 2, 1'b0);
      env.expect_counts(1, 1, 0);
      take_expect(0, 4 * 6 + 0);

      // lines 6 and 7 both 0011 or 1100: a half from the lowest, then a quarter from the other
      env.free_now_and_wait(0, 4 * 7 + 1, 1'b0);
      env.free_now_and_wait(0, 4 * 7 + 0, 1'b0);
      env.expect_counts(1, 2, 0);
      take_expect(1, 4 * 6 + 2);
      take_expect(0, 4 * 7 + 0);
      env.expect_counts(0, 65, 0);
    endtask

    // quarters of one line merge back to a whole line
    task merge();
      int unsigned units[$];
      fresh();
      for (int unsigned i = 0; i < 4; i++) take_expect(5, 4 * 4 + i);
      env.expect_counts(7, 11, 0);
      env.expect_counts(5, 60, 0);
      env.free_now_and_wait(5, 4 * 4 + 1, 1'b0);
      env.free_now_and_wait(5, 4 * 4 + 3, 1'b0);
      env.expect_counts(6, 0, 0);
      env.free_now_and_wait(5, 4 * 4 + 0, 1'b0);
      env.expect_counts(6, 1, 0);
      env.free_now_and_wait(5, 4 * 4 + 2, 1'b0);
      env.expect_counts(7, 12, 0);
      env.expect_counts(5, 64, 0);
      env.expect_counts(6, 0, 0);
      take_expect(7, 4 * 4);

      // a half and two quarters, freed partly deferred: whole only after the drain
      take_expect(6, 4 * 5 + 0);
      take_expect(5, 4 * 5 + 2);
      take_expect(5, 4 * 5 + 3);
      env.expect_counts(7, 10, 0);
      env.free_now_and_wait(6, 4 * 5 + 0, 1'b1);
      env.free_now_and_wait(5, 4 * 5 + 2, 1'b0);
      env.free_now_and_wait(5, 4 * 5 + 3, 1'b1);
      env.expect_counts(7, 10, 0);
      env.expect_counts(5, 4 * 10 + 16 + 1, 3);
      env.flip_and_drain();
      env.expect_counts(7, 11, 0);
      env.expect_counts(5, 4 * 11 + 16, 0);
    endtask

    // a deferred piece is never offered before its epoch drained
    task deferred_reuse();
      fresh();
      env.source.admit_percent = 100;
      env.run(100);
      env.take(12, 8);
      env.take(13, 4);
      env.expect_counts(10, 0, 0);
      env.free_now_and_wait(12, 4 * 4, 1'b1);
      env.expect_counts(10, 0, 4);
      env.expect_counts(12, 0, 0);
      env.reserve_one(12, 1, 1'b0, ANSWER_WAIT);
      env.reserve_one(12, 2, 1'b0, ANSWER_CAPACITY);
      env.run(60);
      kl_tally::check(!env.unit_valid[12], "a deferred line is not offered before its drain");
      env.flip_and_drain();
      env.expect_counts(12, 1, 0);
      take_expect(12, 4 * 4);

      // a deferred quarter's line, whole again after the drain, serves a quarter
      env.free_now_and_wait(13, 0, 1'b1);
      env.reserve_one(10, 1, 1'b0, ANSWER_WAIT);
      env.flip_and_drain();
      env.expect_counts(13, 1, 0);
      env.reserve_one(10, 1, 1'b0, ANSWER_GRANTED);
      env.expect_offer(10, 0);
      env.allocate(10, 1);
    endtask

    // plain classes lend leaf-backed lines after the others, the leaf-backed class never lends
    task lending();
      answer_e seen;
      fresh();
      env.take(7, 12);
      for (int unsigned i = 0; i < 12; i++) begin
        kl_tally::check(env.agent.allocated_log[7][i] == 4 * (4 + i), $sformatf(
                        "line %0d of stage 2 taken as 0x%0h, expected 0x%0h", i,
                        env.agent.allocated_log[7][i], 4 * (4 + i)));
      end
      take_expect(7, 0);
      env.reserve_one(8, 4, 1'b0, ANSWER_CAPACITY);
      env.reserve_one(8, 3, 1'b0, ANSWER_GRANTED);
      env.allocate(8, 3);
      env.free_now_and_wait(7, 0, 1'b0);
      env.expect_counts(8, 1, 0);
      env.expect_counts(7, 0, 0);
      take_expect(8, 0);
      env.free_now_and_wait(7, 4 * 4, 1'b0);
      env.reserve_one(8, 1, 1'b0, ANSWER_CAPACITY);
      take_expect(5, 4 * 4);

      // budget held for leaf-backed lines keeps plain requests off them
      fresh();
      env.reserve_one(8, 4, 1'b0, ANSWER_GRANTED);
      env.reserve_one(7, 12, 1'b0, ANSWER_GRANTED);
      env.reserve_one(7, 1, 1'b0, ANSWER_WAIT);
      env.allocate(7, 12);
      env.allocate(8, 4);
      foreach (env.agent.allocated_log[7][i]) begin
        kl_tally::check(env.agent.allocated_log[7][i] >= 4 * 4, $sformatf(
                        "plain line 0x%0h lent while leaf-backed budget was held",
                        env.agent.allocated_log[7][i]));
      end
      foreach (env.agent.allocated_log[8][i]) begin
        kl_tally::check(env.agent.allocated_log[8][i] < 4 * 4, $sformatf(
                        "leaf-backed line 0x%0h not leaf-backed", env.agent.allocated_log[8][i]));
      end
    endtask

    // a node that grows from a quarter to a half to a line, each step freeing the last deferred
    task growing_node();
      int unsigned node;
      int unsigned lines[3];
      fresh();
      env.source.admit_percent = 100;
      env.take(2, 11);
      env.take(3, 6);
      env.expect_counts(2, 3, 0);
      lines = '{18, 19, 18};
      node = 0;
      for (int unsigned round = 0; round < 3; round++) begin
        take_expect(0, 4 * 17 + 0);
        take_expect(1, 4 * 17 + 2);
        env.free_now_and_wait(0, 4 * 17 + 0, 1'b1);
        take_expect(2, 4 * lines[round]);
        env.free_now_and_wait(1, 4 * 17 + 2, 1'b1);
        if (round != 0) env.free_now_and_wait(2, node, 1'b1);
        node = 4 * lines[round];
        env.flip_and_drain();
      end
      env.take(2, 2);
      env.expect_counts(2, 0, 0);
      env.reserve_one(0, 1, 1'b0, ANSWER_CAPACITY);
    endtask

    // checked requests against the reserves
    task reserves();
      kl_request r;
      answer_e seen;
      fresh();
      env.reserve_one(3, 5, 1'b1, ANSWER_CAPACITY);
      env.reserve_one(3, 5, 1'b0, ANSWER_GRANTED);
      // a checked request within the reserve is granted while the lines exist, and waits once
      // budgets hold them
      env.reserve_one(3, 1, 1'b1, ANSWER_GRANTED);
      env.reserve_one(3, 1, 1'b1, ANSWER_WAIT);
      env.reserve_one(0, 1, 1'b1, ANSWER_GRANTED);
      env.reserve_one(0, 1, 1'b0, ANSWER_GRANTED);
      env.agent.return_budget(3, 6);
      env.settle();
      env.reserve_one(2, 14, 1'b1, ANSWER_NONE);
      env.reserve_one(2, 1, 1'b1, ANSWER_NONE);
      env.reserve_one(2, 4, 1'b1, ANSWER_NONE);

      env.reserve_one(4, 8, 1'b1, ANSWER_CAPACITY);
      env.reserve_one(4, 7, 1'b1, ANSWER_GRANTED);
      env.reserve_one(4, 1, 1'b0, ANSWER_GRANTED);
      env.reserve_one(4, 1, 1'b1, ANSWER_WAIT);

      env.reserve_one(42, 14, 1'b1, ANSWER_CAPACITY);
      env.reserve_one(42, 13, 1'b1, ANSWER_GRANTED);
      env.reserve_one(42, 4, 1'b0, ANSWER_WAIT);
      env.reserve_one(43, 8, 1'b1, ANSWER_CAPACITY);
      env.reserve_one(43, 7, 1'b1, ANSWER_GRANTED);

      env.reserve_one(44, 40, 1'b1, ANSWER_GRANTED);
      env.reserve_one(44, 1, 1'b1, ANSWER_WAIT);

      // one short memory holds back the whole request
      r = new();
      r.count[5] = 1;
      r.count[4] = 1;
      r.check = 1'b1;
      env.reserve(r, ANSWER_WAIT, seen);
      r = new();
      r.count[5] = 1;
      r.count[39] = 1;
      r.check = 1'b1;
      env.reserve(r, ANSWER_GRANTED, seen);
      r = new();
      r.count[35] = 1;
      r.count[44] = 1;
      r.check = 1'b0;
      env.reserve(r, ANSWER_WAIT, seen);
    endtask

    // a deferred FIFO past half full asks for a flip, and a full one holds the free port
    task deferred_full();
      int unsigned units[$];
      int unsigned free_units;
      int unsigned deferred_units;
      fresh();
      env.follow_advance = 1'b0;
      // every quarter of budget costs a line, so the quarters come in small grants
      repeat (20) env.take(35, 2);
      units = env.agent.allocated_log[35];
      for (int unsigned i = 0; i < DEFERRED_DEPTH / 2; i++) env.free_now_and_wait(35, units[i], 1'b1);
      env.run(10);
      kl_tally::check(!env.vif.advance_request, "no advance request at half full");
      env.free_now_and_wait(35, units[DEFERRED_DEPTH/2], 1'b1);
      env.run(10);
      kl_tally::check(env.vif.advance_request, "advance request past half full");
      for (int unsigned i = DEFERRED_DEPTH / 2 + 1; i < DEFERRED_DEPTH; i++) begin
        env.free_now_and_wait(35, units[i], 1'b1);
      end
      env.agent.free_unit(35, units[DEFERRED_DEPTH], 1'b1);
      env.run(40);
      kl_tally::check(env.agent.free_now != null, "a free to a full deferred FIFO waits");
      env.flip_and_drain();
      kl_tally::check(env.agent.free_now == null, "the waiting free is taken after the drain");
      for (int unsigned i = DEFERRED_DEPTH + 1; i < 40; i++) env.free_now_and_wait(35, units[i], 1'b1);
      env.flip_and_drain();
      env.run(10);
      kl_tally::check(!env.vif.advance_request, "advance request ends with the drain");
      env.expect_counts(35, 48, 0);
      env.expect_counts(37, 8, 0);
      env.expect_counts(38, 4, 0);
    endtask

    // random churn with knobs
    task churn(int unsigned cycles, int unsigned admit, int unsigned flips, int unsigned frees,
               int unsigned request_max);
      env.source.admit_percent = admit;
      env.flip_percent = flips;
      env.agent.reserve_percent = 25;
      env.agent.alloc_percent = 60;
      env.agent.return_percent = 4;
      env.agent.free_percent = frees;
      env.agent.immediate_percent = 30;
      env.agent.request_max = request_max;
      env.run(cycles);
    endtask

    task random_churn(int unsigned admit, int unsigned flips, int unsigned frees,
                      int unsigned request_max);
      int watch;
      fresh();
      if ($value$plusargs("watch=%d", watch)) env.select_force = watch;
      churn(6000, admit, flips, frees, request_max);
      quiet();
      env.settle();
    endtask

    // reset in mid-traffic, then a request in the first cycle after it
    task reset_mid_traffic();
      fresh();
      churn(2000, 80, 3, 30, 4);
      env.first_request = new();
      env.first_request.count[3] = 2;
      env.first_request.count[44] = 1;
      quiet();
      env.reset(1 + $urandom_range(3));
      env.await_ready();
      env.settle();
      kl_tally::check(env.agent.last_answer == ANSWER_GRANTED, "request after reset granted");
      churn(2000, 80, 3, 30, 4);
      quiet();
      env.reset(2);
      env.await_ready();
      take_expect(5, 4 * 4);
    endtask

    // units taken for the burst go back deferred, so they come back together at the drain
    task free_burst_units(kl_edge_agent agent);
      foreach (agent.held[c]) begin
        while (agent.held[c].size() != 0) env.free_now_and_wait(c, agent.held[c][0], 1'b1);
      end
    endtask

    // stage 1's run lines a few lines from the reserve, some deferred, with budgets held
    task edge_pool_start(kl_edge_agent agent);
      int unsigned hold;
      env.take(2, $urandom_range(3, 1));
      if ($urandom_range(1) == 1) env.take(3, 1);
      free_burst_units(agent);
      env.reserve_one(2, $urandom_range(3, 1), 1'b0, ANSWER_NONE);
      hold = $urandom_range(1);
      if (hold != 0) env.reserve_one(3, hold, 1'b0, ANSWER_NONE);
      hold = $urandom_range(1);
      if (hold != 0) env.reserve_one(0, hold, 1'b0, ANSWER_NONE);
      env.settle();
    endtask

    // the fence lists of stages 8 and 1 a unit or two from their reserves
    task edge_list_start(kl_edge_agent agent);
      if ($urandom_range(1) == 1) env.take(39, 1);
      if ($urandom_range(1) == 1) env.take(4, 1);
      free_burst_units(agent);
      env.reserve_one(39, 1, 1'b0, ANSWER_NONE);
      env.reserve_one(4, $urandom_range(2, 1), 1'b0, ANSWER_NONE);
      env.settle();
    endtask

    // back-to-back traffic, then every budget returned, every unit freed and the drain
    task edge_burst(kl_edge_agent agent, int unsigned cycles);
      agent.counting = 1'b1;
      agent.traffic = 1'b1;
      agent.alloc_percent = 20;
      env.run(cycles);
      agent.traffic = 1'b0;
      agent.alloc_percent = 0;
      env.settle();
      agent.counting = 1'b0;
      foreach (agent.balance[c]) begin
        while (agent.balance[c] > 0) begin
          agent.return_budget(c, (agent.balance[c] > int'(RESERVE_MAX)) ? RESERVE_MAX :
                                 agent.balance[c]);
          env.run(1);
        end
      end
      free_burst_units(agent);
      env.flip_and_drain();
    endtask

    // allocations, checked and unchecked reservations and returns in consecutive cycles with one
    // memory at its reserve, each answer checked against the rule on the counts of its request's
    // cycle
    task reserve_edge_traffic();
      kl_edge_agent agent;
      kl_change_agent default_agent;
      kl_request request;
      fresh();
      env.follow_advance = 1'b0;
      default_agent = env.agent;
      agent = new(env);
      env.agent = agent;

      // stage 1: 5 plain lines, a partial line and 4 leaf-backed lines free, 5 fence lines free
      env.take(2, 8);
      env.take(0, 2);
      env.take(3, 2);
      env.take(4, 3);
      agent.forget();
      agent.pool = 0;
      agent.lists = '{0};
      agent.counting = 1'b1;

      // a request at the edge of a return that makes it fit waits, and one in the next cycle fits
      for (int unsigned gap = 0; gap < 2; gap++) begin
        env.reserve_one(2, 9, 1'b0, ANSWER_NONE);
        env.settle();
        request = new();
        request.count[2] = 1;
        agent.return_budget(2, 1);
        if (gap != 0) env.run(gap);
        agent.directed_requests.push_back(request);
        env.run(4);
        agent.return_budget(2, agent.balance[2]);
        env.settle();
      end

      // the same for a checked request and a fence line's deferred free that makes it cover
      for (int unsigned gap = 0; gap < 2; gap++) begin
        env.take(4, 3);
        request = new();
        request.count[4] = 2;
        request.check = 1'b1;
        agent.free_unit(4, agent.held[4][0], 1'b1);
        if (gap != 0) env.run(gap);
        agent.directed_requests.push_back(request);
        env.run(4);
        if (agent.balance[4] > 0) agent.return_budget(4, agent.balance[4]);
        env.run(2);
        free_burst_units(agent);
        env.flip_and_drain();
      end

      // bursts from states a few lines from the reserve
      repeat (5) begin
        edge_pool_start(agent);
        edge_burst(agent, 80);
      end

      // fence lists alone: stage 8 with 4 units free and a reserve of 2, stage 1 with 5 and 1
      env.take(39, 2);
      agent.forget();
      agent.pool = -1;
      agent.lists = '{7, 0};
      repeat (3) begin
        edge_list_start(agent);
        edge_burst(agent, 60);
      end

      $display(
          "reserve_edge_traffic: exact answers granted %0d (%0d one line or unit from the other answer), wait %0d (%0d), capacity %0d (%0d); %0d within a range; %0d that differ from the rule",
          agent.exact[ANSWER_GRANTED], agent.one_line[ANSWER_GRANTED], agent.exact[ANSWER_WAIT],
          agent.one_line[ANSWER_WAIT], agent.exact[ANSWER_CAPACITY],
          agent.one_line[ANSWER_CAPACITY], agent.ranged, agent.mismatches);
      $display(
          "reserve_edge_traffic: %0d exact answers would differ on the counts after the edge that took them",
          agent.taking_edge_changed);
      $display(
          "reserve_edge_traffic: checked asks one over, at and one under the reserve %0d, %0d, %0d; asks in the cycle after an edge with an allocation %0d, a return %0d, both %0d, a free %0d, a grant %0d",
          agent.reserve_side[0], agent.reserve_side[1], agent.reserve_side[2], agent.after_alloc,
          agent.after_return, agent.after_alloc_return, agent.after_free, agent.after_grant);
      foreach (agent.latency[cycles]) begin
        $display("reserve_edge_traffic: %0d answers shown %0d cycle(s) after the edge that took them",
                 agent.latency[cycles], cycles);
      end
      kl_tally::check((agent.exact[ANSWER_GRANTED] != 0) && (agent.exact[ANSWER_WAIT] != 0) &&
                          (agent.exact[ANSWER_CAPACITY] != 0), "every answer seen exactly");
      kl_tally::check((agent.one_line[ANSWER_GRANTED] != 0) &&
                          (agent.one_line[ANSWER_WAIT] != 0) &&
                          (agent.one_line[ANSWER_CAPACITY] != 0),
                      "grants, waits and refusals decided by one line seen");
      kl_tally::check((agent.reserve_side[0] != 0) && (agent.reserve_side[1] != 0) &&
                          (agent.reserve_side[2] != 0),
                      "checked asks over, at and under the reserve");
      kl_tally::check((agent.after_alloc != 0) && (agent.after_return != 0) &&
                          (agent.after_alloc_return != 0) && (agent.after_grant != 0),
                      "answers right after allocations, returns and grants");
      env.agent = default_agent;
    endtask

    task run_test(string name);
      int unsigned errors_before;
      errors_before = kl_tally::errors;
      void'($urandom(seed_offset + name.len() * 7919 + passed + failed));
      case (name)
        "initial_counts": initial_counts();
        "best_fit": best_fit();
        "merge": merge();
        "deferred_reuse": deferred_reuse();
        "lending": lending();
        "growing_node": growing_node();
        "reserves": reserves();
        "deferred_full": deferred_full();
        "reset_mid_traffic": reset_mid_traffic();
        "churn_idle_lookups": random_churn(0, 3, 30, 4);
        "churn_full_rate": random_churn(100, 5, 30, 4);
        "churn_pressure": random_churn(90, 1, 8, 8);
        "churn_fast_flips": random_churn(70, 40, 40, 3);
        "reserve_edge_traffic": reserve_edge_traffic();
        default: kl_tally::check(1'b0, {"unknown test ", name});
      endcase
      if (kl_tally::errors == errors_before) begin
        passed++;
        $display("PASS %s", name);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors)", name, kl_tally::errors - errors_before);
      end
    endtask

    task run_all();
      string only;
      string names[$];
      names = '{
          "initial_counts",
          "best_fit",
          "merge",
          "deferred_reuse",
          "lending",
          "growing_node",
          "reserves",
          "deferred_full",
          "reset_mid_traffic",
          "churn_idle_lookups",
          "churn_full_rate",
          "churn_pressure",
          "churn_fast_flips",
          "reserve_edge_traffic"
      };
      if ($value$plusargs("test=%s", only)) names = '{only};
      foreach (names[i]) run_test(names[i]);
      $display("answers: granted %0d, wait %0d, capacity %0d; %0d exact, %0d within a range",
               env.answer_seen.exists(ANSWER_GRANTED) ? env.answer_seen[ANSWER_GRANTED] : 0,
               env.answer_seen.exists(ANSWER_WAIT) ? env.answer_seen[ANSWER_WAIT] : 0,
               env.answer_seen.exists(ANSWER_CAPACITY) ? env.answer_seen[ANSWER_CAPACITY] : 0,
               env.answers_exact, env.answers_ranged);
      $display("counts: %0d exact, %0d within a range; %0d carvings checked; %0d buffer returns",
               env.counts_exact, env.counts_ranged, env.best_fit_checked, env.buffer_returns);
      $display("%0d checks, %0d failed checks", kl_tally::checks, kl_tally::errors);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
