package kl_pool_tb_pkg;
  import kl_pkg::*;

  // pool under test: two summary groups, a partial last mask word, leaf-backed lines in both groups
  localparam int unsigned LINES = 1100;
  localparam int unsigned LEAF_LINES = 1040;
  localparam int unsigned KINDS = 4;
  localparam int unsigned RESERVE_W = 4;
  localparam int unsigned RESERVE = 12;
  localparam int unsigned LEAF_RESERVE = 5;
  localparam int unsigned DEFERRED_DEPTH = 64;
  localparam int unsigned UNIT_W = $clog2(LINES) + 2;
  localparam int unsigned REQUEST_MAX = (1 << RESERVE_W) - 1;

  typedef enum int {
    QUARTER_FREE,
    QUARTER_BUFFERED,
    QUARTER_ALLOCATED,
    QUARTER_DEFERRED
  } quarter_e;

  typedef enum int {
    CATEGORY_A,
    CATEGORY_D,
    CATEGORY_B,
    CATEGORY_C,
    CATEGORY_F,
    CATEGORY_L,
    CATEGORY_NONE
  } category_e;

  // pass and fail tally
  class kl_tally;
    static int unsigned checks = 0;
    static int unsigned errors = 0;

    static function void check(bit condition, string what);
      checks++;
      if (!condition) begin
        errors++;
        if (errors <= 40) $display("FAIL %0t: %s", $time, what);
      end
    endfunction
  endclass

  class kl_piece;
    int unsigned kind;
    int unsigned unit;
    int unsigned instance_number;
  endclass

  function automatic int unsigned kind_quarters(int unsigned kind);
    return (kind == 0) ? 1 : ((kind == 1) ? 2 : 4);
  endfunction

  // reference model of the pool from the allocation rules, in the state every queued operation
  // reaches once it has run
  class kl_pool_model;
    quarter_e state[LINES*4];
    int unsigned held[KINDS];
    bit buffered[KINDS];
    int unsigned buffer_unit[KINDS];
    kl_piece allocated[$];
    kl_piece deferred[$];
    int unsigned instance_number;
    int unsigned closed_instance[$];
    int unsigned free_quarters;
    int unsigned deferred_quarters;
    int unsigned lends;
    int unsigned merges;
    int unsigned fits_checked;
    int unsigned fits_refused;
    int unsigned covers_refused;
    int unsigned best_fit_checked;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (state[i]) state[i] = QUARTER_FREE;
      foreach (held[k]) begin
        held[k] = 0;
        buffered[k] = 1'b0;
      end
      allocated.delete();
      deferred.delete();
      instance_number = 0;
      closed_instance.delete();
      free_quarters = 4 * LINES;
      deferred_quarters = 0;
    endfunction

    function bit [3:0] free_mask(int unsigned line);
      bit [3:0] mask;
      for (int unsigned q = 0; q < 4; q++) mask[q] = state[4*line+q] == QUARTER_FREE;
      return mask;
    endfunction

    function category_e category(int unsigned line);
      bit [3:0] mask;
      mask = free_mask(line);
      case ($countones(
          mask
      ))
        0: return CATEGORY_NONE;
        1: return CATEGORY_A;
        3: return CATEGORY_C;
        4: return (line < LEAF_LINES) ? CATEGORY_L : CATEGORY_F;
        default: return ((mask == 4'b0011) || (mask == 4'b1100)) ? CATEGORY_B : CATEGORY_D;
      endcase
    endfunction

    function void set_piece(int unsigned kind, int unsigned unit, quarter_e from, quarter_e to,
                            string what);
      int unsigned line;
      int unsigned first;
      bit whole_before;
      line = unit / 4;
      first = unit % 4;
      whole_before = free_mask(line) == 4'b1111;
      for (int unsigned q = first; q < first + kind_quarters(kind); q++) begin
        kl_tally::check(state[4*line+q] == from, $sformatf(
                        "%s: kind %0d unit %0d quarter %0d in state %s",
                        what,
                        kind,
                        unit,
                        q,
                        state[4*line+q].name()
                        ));
        if (from == QUARTER_FREE) free_quarters--;
        if (to == QUARTER_FREE) free_quarters++;
        if (from == QUARTER_DEFERRED) deferred_quarters--;
        if (to == QUARTER_DEFERRED) deferred_quarters++;
        state[4*line+q] = to;
      end
      if ((to == QUARTER_FREE) && (kind_quarters(
              kind
          ) < 4) && !whole_before && (free_mask(
              line
          ) == 4'b1111)) begin
        merges++;
      end
    endfunction

    // the best-fit piece for a kind, or -1
    function int best_fit(int unsigned kind);
      category_e order[$];
      case (kind)
        0: order = '{CATEGORY_A, CATEGORY_D, CATEGORY_C, CATEGORY_B, CATEGORY_F, CATEGORY_L};
        1: order = '{CATEGORY_B, CATEGORY_C, CATEGORY_F, CATEGORY_L};
        2: order = '{CATEGORY_F, CATEGORY_L};
        default: order = '{CATEGORY_L};
      endcase
      foreach (order[o]) begin
        for (int unsigned line = 0; line < LINES; line++) begin
          if (category(line) == order[o]) begin
            bit [3:0] mask;
            int unsigned quarter;
            mask = free_mask(line);
            quarter = 0;
            if (kind == 0) begin
              if (order[o] == CATEGORY_C) begin
                mask = (mask[1:0] == 2'b11) ? (mask & 4'b1100) : (mask & 4'b0011);
              end
              while (!mask[quarter]) quarter++;
            end else if (kind == 1) begin
              quarter = (mask[1:0] == 2'b11) ? 0 : 2;
            end
            return 4 * line + quarter;
          end
        end
      end
      return -1;
    endfunction

    function void scan(output int unsigned whole_plain, output int unsigned whole_leaf,
                       output int unsigned halves);
      whole_plain = 0;
      whole_leaf = 0;
      halves = 0;
      for (int unsigned line = 0; line < LINES; line++) begin
        case (category(
            line
        ))
          CATEGORY_F: whole_plain++;
          CATEGORY_L: whole_leaf++;
          CATEGORY_B, CATEGORY_C: halves++;
          default: ;
        endcase
      end
    endfunction

    function void deferred_lines(output int unsigned plain, output int unsigned leaf);
      plain = 0;
      leaf  = 0;
      foreach (deferred[i]) begin
        if (deferred[i].kind >= 2) begin
          if (deferred[i].unit / 4 < LEAF_LINES) leaf++;
          else plain++;
        end
      end
    endfunction

    // rule of the reservation check, from the counts of a settled pool
    function void expect_answer(int unsigned request[KINDS], bit check, output bit fits,
                                output bit covers);
      int unsigned whole_plain;
      int unsigned whole_leaf;
      int unsigned halves;
      int unsigned deferred_plain;
      int unsigned deferred_leaf;
      int open_plain;
      int open_leaf;
      int need_plain;
      int need_leaf;
      bit checked;
      scan(whole_plain, whole_leaf, halves);
      deferred_lines(deferred_plain, deferred_leaf);
      open_plain = 0;
      for (int unsigned k = 0; k < 3; k++) open_plain += int'(held[k]) - int'(buffered[k]);
      open_leaf = int'(held[3]) - int'(buffered[3]);
      need_plain = int'(request[0] + request[1] + request[2]);
      need_leaf = int'(request[3]);
      checked = check && ((need_plain + need_leaf) != 0);
      // the reserves enter the capacity decision only
      fits = (open_leaf + need_leaf <= whole_leaf) &&
          (open_plain + open_leaf + need_plain + need_leaf <= whole_plain + whole_leaf);
      covers = (need_leaf + (checked ? LEAF_RESERVE : 0) <= whole_leaf + deferred_leaf) &&
          (need_plain + need_leaf + (checked ? RESERVE : 0) <=
           whole_plain + whole_leaf + deferred_plain + deferred_leaf);
    endfunction
  endclass

  // drives the pool one edge at a time and keeps the model beside it
  class kl_pool_env;
    virtual kl_pool_if vif;
    kl_pool_model model;
    longint unsigned edge_number;

    // traffic knobs, percent per cycle
    int unsigned request_percent;
    int unsigned check_percent;
    int unsigned request_max;
    int unsigned return_percent;
    int unsigned alloc_percent;
    int unsigned free_percent;
    int unsigned deferred_percent;
    int unsigned close_percent;
    int unsigned drain_percent;
    int unsigned held_limit;

    // a free waiting for the ready
    bit free_pending;
    kl_piece pending_piece;
    bit pending_deferred;

    int unsigned settled_checks;
    int unsigned lent_seen;

    // A fill may be in flight when returns take its kind's budget to zero. It lands within six
    // edges and goes back, and the checks wait until then.
    longint unsigned doubt_until;

    // A piece that landed while its kind had no budget shows only when budget comes back, and was
    // carved from an older state. Only a piece seen at the edge that it landed is checked for best
    // fit.
    bit budget_seen[KINDS];

    function new(virtual kl_pool_if pool_vif);
      vif   = pool_vif;
      model = new();
      quiet();
    endfunction

    function void quiet();
      request_percent = 0;
      check_percent = 0;
      request_max = 4;
      return_percent = 0;
      alloc_percent = 0;
      free_percent = 0;
      deferred_percent = 0;
      close_percent = 0;
      drain_percent = 0;
      held_limit = 40;
    endfunction

    function void idle_inputs();
      vif.close = 1'b0;
      vif.close_epoch = '0;
      vif.drain = 1'b0;
      vif.drain_epoch = '0;
      vif.request = '0;
      vif.check = 1'b0;
      vif.grant = 1'b0;
      vif.return_valid = 1'b0;
      vif.return_count = '0;
      vif.alloc = '0;
      vif.free = 1'b0;
      vif.free_kind = '0;
      vif.free_unit = '0;
      vif.free_deferred = 1'b0;
    endfunction

    task reset();
      @(negedge vif.clk);
      idle_inputs();
      vif.rst_n = 1'b0;
      repeat (3) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      model.reset();
      free_pending = 1'b0;
      edge_number  = 0;
      while (!vif.ready) @(negedge vif.clk);
    endtask

    // the pool has run every operation that the model has applied
    function bit settled();
      if (edge_number < doubt_until) return 1'b0;
      if (vif.free_count[0] != model.free_quarters) return 1'b0;
      if (vif.deferred_count[0] != model.deferred_quarters) return 1'b0;
      for (int unsigned k = 0; k < KINDS; k++) begin
        if ((model.held[k] != 0) != model.buffered[k]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // new buffer contents seen after an edge
    function void observe_buffers();
      bit quiet_pool;
      quiet_pool = vif.deferred_count[0] == model.deferred_quarters;
      for (int unsigned k = 0; k < KINDS; k++) begin
        if (!vif.unit_valid[k]) begin
          kl_tally::check(!model.buffered[k], $sformatf("kind %0d buffer lost", k));
          continue;
        end
        kl_tally::check(model.held[k] != 0, $sformatf("kind %0d offered without budget", k));
        if (model.buffered[k]) begin
          kl_tally::check(vif.unit[k] == model.buffer_unit[k], $sformatf(
                          "kind %0d buffer changed without an allocation", k));
          continue;
        end
        begin
          int expected;
          int unsigned unit;
          unit = vif.unit[k];
          kl_tally::check(unit / 4 < LINES, $sformatf("kind %0d unit %0d out of range", k, unit));
          kl_tally::check((kind_quarters(k) == 1) || ((unit % kind_quarters(k)) == 0), $sformatf(
                          "kind %0d unit %0d misaligned", k, unit));
          expected = model.best_fit(k);
          // before the fill, the pool's free quarters were the model's when it had caught up
          if (quiet_pool && budget_seen[k] && (vif.free_count[0] + kind_quarters(
                  k
              ) == model.free_quarters)) begin
            model.best_fit_checked++;
            kl_tally::check(int'(unit) == expected, $sformatf(
                            "kind %0d took unit %0d, best fit is %0d", k, unit, expected));
          end
          if ((k < 3) && (unit / 4 < LEAF_LINES) && (model.category(unit / 4) == CATEGORY_L)) begin
            lent_seen++;
          end
          model.set_piece(k, unit, QUARTER_FREE, QUARTER_BUFFERED, "buffer fill");
          model.buffered[k] = 1'b1;
          model.buffer_unit[k] = unit;
        end
      end
      for (int unsigned k = 0; k < KINDS; k++) budget_seen[k] = model.held[k] != 0;
    endfunction

    // one cycle: inputs at the falling edge, model at the rising edge
    task cycle();
      int unsigned request[KINDS];
      int unsigned return_count[KINDS];
      bit alloc[KINDS];
      bit request_valid;
      bit check;
      bit return_valid;
      bit close;
      bit drain;
      bit grant;
      bit free_accept;
      bit was_settled;
      bit expect_fits;
      bit expect_covers;
      epoch_t open_epoch;

      @(negedge vif.clk);
      observe_buffers();
      was_settled = settled();
      open_epoch = epoch_t'(model.instance_number);

      // reservation
      request_valid = $urandom_range(99) < request_percent;
      check = $urandom_range(99) < check_percent;
      foreach (request[k]) begin
        request[k] = 0;
        if (request_valid && ($urandom_range(99) < 40)) begin
          request[k] = ($urandom_range(9) == 0) ? $urandom_range(REQUEST_MAX) :
              $urandom_range(request_max);
        end
        if (model.held[k] + request[k] > held_limit) request[k] = 0;
      end

      // allocations and returns
      return_valid = $urandom_range(99) < return_percent;
      foreach (alloc[k]) begin
        alloc[k] = vif.unit_valid[k] && ($urandom_range(99) < alloc_percent);
        return_count[k] = 0;
        if (return_valid) begin
          int unsigned spare;
          spare = model.held[k] - int'(alloc[k]);
          if (spare > REQUEST_MAX) spare = REQUEST_MAX;
          return_count[k] = $urandom_range(spare);
        end
      end

      // free of an allocated piece
      if (!free_pending && (model.allocated.size() != 0) && ($urandom_range(
              99
          ) < free_percent)) begin
        int unsigned index;
        index = $urandom_range(model.allocated.size() - 1);
        pending_piece = model.allocated[index];
        model.allocated.delete(index);
        pending_deferred = $urandom_range(99) < deferred_percent;
        free_pending = 1'b1;
      end

      // epochs: at most three closed and not drained
      close = (model.closed_instance.size() < 3) && ($urandom_range(99) < close_percent);
      drain = ($urandom_range(99) < drain_percent) &&
          ((model.closed_instance.size() != 0) || close);

      vif.request = '0;
      vif.return_count = '0;
      foreach (request[k]) begin
        vif.request[k] = RESERVE_W'(request[k]);
        vif.return_count[k] = RESERVE_W'(return_count[k]);
        vif.alloc[k] = alloc[k];
      end
      vif.check = check;
      vif.return_valid = return_valid;
      vif.free = free_pending;
      vif.free_kind = free_pending ? 2'(pending_piece.kind) : '0;
      vif.free_unit = free_pending ? UNIT_W'(pending_piece.unit) : '0;
      vif.free_deferred = free_pending && pending_deferred;
      vif.close = close;
      vif.close_epoch = open_epoch;
      vif.drain = drain;
      vif.drain_epoch = (model.closed_instance.size() != 0) ?
          epoch_t'(model.closed_instance[0]) : open_epoch;
      vif.grant = 1'b0;
      #1;
      grant = request_valid && vif.fits && vif.covers;
      vif.grant = grant;
      free_accept = free_pending && vif.free_ready;

      // reservation answer against the model of a settled pool
      if (was_settled) begin
        settled_checks++;
        model.expect_answer(request, check, expect_fits, expect_covers);
        model.fits_checked++;
        if (!expect_fits) model.fits_refused++;
        if (!expect_covers) model.covers_refused++;
        kl_tally::check(
            vif.fits == expect_fits, $sformatf(
            "fits %0b, expected %0b for %p check %0b", vif.fits, expect_fits, request, check));
        kl_tally::check(
            vif.covers == expect_covers, $sformatf(
            "covers %0b, expected %0b for %p check %0b", vif.covers, expect_covers, request, check
            ));
        check_counts();
      end
      kl_tally::check(vif.deferred_count[0] >= model.deferred_quarters,
                      "deferred quarters released before their drain");

      @(posedge vif.clk);
      edge_number++;

      // model at the edge
      foreach (request[k]) begin
        if (grant) model.held[k] += request[k];
        if (alloc[k]) begin
          kl_piece piece;
          kl_tally::check(model.buffered[k] && (vif.unit[k] == model.buffer_unit[k]),
                          "allocation of the offered unit");
          piece = new();
          piece.kind = k;
          piece.unit = model.buffer_unit[k];
          model.set_piece(k, piece.unit, QUARTER_BUFFERED, QUARTER_ALLOCATED, "allocation");
          model.allocated.push_back(piece);
          model.buffered[k] = 1'b0;
          model.held[k]--;
        end
        if (!model.buffered[k] && (model.held[k] != 0) && (model.held[k] == return_count[k])) begin
          doubt_until = edge_number + 8;
        end
        model.held[k] -= return_count[k];
        // a buffered piece beyond the budget goes back
        if ((model.held[k] == 0) && model.buffered[k]) begin
          model.set_piece(k, model.buffer_unit[k], QUARTER_BUFFERED, QUARTER_FREE, "give-back");
          model.buffered[k] = 1'b0;
        end
      end
      if (close) begin
        model.closed_instance.push_back(model.instance_number);
        model.instance_number++;
      end
      if (drain) begin
        int unsigned drained;
        drained = model.closed_instance.pop_front();
        while ((model.deferred.size() != 0) && (model.deferred[0].instance_number <= drained)) begin
          kl_piece piece;
          piece = model.deferred.pop_front();
          model.set_piece(piece.kind, piece.unit, QUARTER_DEFERRED, QUARTER_FREE, "release");
        end
      end
      if (free_accept) begin
        free_pending = 1'b0;
        if (pending_deferred) begin
          pending_piece.instance_number = model.instance_number;
          model.set_piece(pending_piece.kind, pending_piece.unit, QUARTER_ALLOCATED,
                          QUARTER_DEFERRED, "deferred free");
          model.deferred.push_back(pending_piece);
        end else begin
          model.set_piece(pending_piece.kind, pending_piece.unit, QUARTER_ALLOCATED, QUARTER_FREE,
                          "free");
        end
      end
      kl_tally::check(!vif.uncorrectable, "no uncorrectable word");
    endtask

    function void check_counts();
      int unsigned whole_plain;
      int unsigned whole_leaf;
      int unsigned halves;
      model.scan(whole_plain, whole_leaf, halves);
      kl_tally::check(vif.free_count[1] == halves, $sformatf(
                      "free halves %0d, expected %0d", vif.free_count[1], halves));
      kl_tally::check(vif.free_count[2] == whole_plain, $sformatf(
                      "whole plain lines %0d, expected %0d", vif.free_count[2], whole_plain));
      kl_tally::check(vif.free_count[3] == whole_leaf, $sformatf(
                      "whole leaf-backed lines %0d, expected %0d", vif.free_count[3], whole_leaf));
      for (int unsigned k = 1; k < KINDS; k++) begin
        kl_tally::check(vif.deferred_count[k] == 0, "deferred count of a whole kind is zero");
      end
    endfunction

    task run(int unsigned cycles);
      repeat (cycles) cycle();
    endtask

    // traffic stops, every budget goes back, every epoch drains, and the pool settles
    task wind_down(bit free_all);
      quiet();
      if (free_all) begin
        free_percent = 100;
        deferred_percent = 30;
      end
      close_percent  = 20;
      drain_percent  = 30;
      return_percent = 50;
      for (int unsigned i = 0; i < 200000; i++) begin
        cycle();
        if ((!free_all || (model.allocated.size() == 0)) && !free_pending &&
            (model.deferred.size() == 0) && (model.closed_instance.size() == 0) &&
            (model.held.sum() == 0) && settled()) begin
          break;
        end
      end
      quiet();
      run(20);
    endtask
  endclass

  class kl_pool_tests;
    kl_pool_env  env;
    int unsigned seed;
    int unsigned passed;
    int unsigned failed;

    function new(virtual kl_pool_if vif, int unsigned seed_value);
      env = new(vif);
      seed = seed_value;
      passed = 0;
      failed = 0;
    endfunction

    function void traffic(int unsigned alloc, int unsigned free, int unsigned request_max);
      env.request_percent = 30;
      env.check_percent = 50;
      env.request_max = request_max;
      env.return_percent = 3;
      env.alloc_percent = alloc;
      env.free_percent = free;
      env.deferred_percent = 50;
      env.close_percent = 3;
      env.drain_percent = 5;
      env.held_limit = 60;
    endfunction

    // the initial pool: every line whole, in F or L
    task initial_state();
      env.reset();
      env.run(5);
      kl_tally::check(env.settled(), "a fresh pool is settled");
      kl_tally::check(env.vif.free_count[0] == 4 * LINES, "every quarter free");
      kl_tally::check(env.vif.free_count[2] == LINES - LEAF_LINES, "plain lines whole");
      kl_tally::check(env.vif.free_count[3] == LEAF_LINES, "leaf-backed lines whole");
    endtask

    // four quarters come from one line and make it whole again once freed
    task merge();
      int unsigned start_merges;
      env.reset();
      env.quiet();
      start_merges = env.model.merges;
      env.vif.request = '0;
      grant_exact('{4, 0, 0, 0});
      env.alloc_percent = 100;
      while (env.model.held[0] != 0) env.cycle();
      kl_tally::check(env.model.allocated.size() == 4, "four quarters allocated");
      foreach (env.model.allocated[i]) begin
        kl_tally::check(env.model.allocated[i].unit / 4 == LEAF_LINES, "quarters share one line");
      end
      env.wind_down(1'b1);
      kl_tally::check(env.model.merges > start_merges, "freed quarters merged");
      kl_tally::check(env.vif.free_count[2] == LINES - LEAF_LINES, "the line is whole again");
    endtask

    // presents one request until it is granted
    task grant_exact(int unsigned request[KINDS]);
      for (int unsigned tries = 0; tries < 50; tries++) begin
        @(negedge env.vif.clk);
        env.observe_buffers();
        env.idle_inputs();
        foreach (request[k]) env.vif.request[k] = RESERVE_W'(request[k]);
        env.vif.check = 1'b0;
        #1;
        if (env.vif.fits) begin
          env.vif.grant = 1'b1;
          @(posedge env.vif.clk);
          foreach (request[k]) env.model.held[k] += request[k];
          // cleared after the edge's registers have sampled the grant
          env.vif.grant   <= 1'b0;
          env.vif.request <= '0;
          return;
        end
        @(posedge env.vif.clk);
      end
      kl_tally::check(1'b0, "request granted");
    endtask

    // plain lines run out, then plain kinds borrow leaf-backed lines
    task lend();
      int unsigned start_lent;
      env.reset();
      env.quiet();
      start_lent = env.lent_seen;
      env.alloc_percent = 100;
      for (int unsigned i = 0; i < (LINES - LEAF_LINES) / 10 + 2; i++) begin
        grant_exact('{0, 0, 10, 0});
        while (env.model.held[2] != 0) env.cycle();
      end
      grant_exact('{1, 1, 0, 0});
      while ((env.model.held[0] != 0) || (env.model.held[1] != 0)) env.cycle();
      kl_tally::check(env.lent_seen > start_lent, "leaf-backed lines lent");
      env.wind_down(1'b1);
    endtask

    // random traffic up to a full pool, churn, and back to empty
    task random_traffic(int unsigned rounds);
      env.reset();
      for (int unsigned r = 0; r < rounds; r++) begin
        traffic(80, 3, 6);
        env.run(12000);
        traffic(60, 30, 4);
        env.run(4000);
        env.wind_down(1'b0);
        traffic(50, 45, 3);
        env.run(3000);
      end
      env.wind_down(1'b1);
      kl_tally::check(env.vif.free_count[0] == 4 * LINES, "every quarter free at the end");
      kl_tally::check(env.vif.free_count[2] == LINES - LEAF_LINES, "plain lines whole at the end");
      kl_tally::check(env.vif.free_count[3] == LEAF_LINES, "leaf lines whole at the end");
      kl_tally::check(env.vif.free_count[1] == 0, "no partial line at the end");
    endtask

    task run_test(string name);
      int unsigned errors_before;
      errors_before = kl_tally::errors;
      void'($urandom(seed * 7919 + name.len()));
      case (name)
        "initial_state": initial_state();
        "merge": merge();
        "lend": lend();
        "random_traffic": random_traffic(3);
        "coverage": coverage();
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

    // every kind of event that the checks rely on happened
    task coverage();
      $display("settled checks %0d, fits checked %0d, refused %0d, not covered %0d",
               env.settled_checks, env.model.fits_checked, env.model.fits_refused,
               env.model.covers_refused);
      $display("best fits checked %0d, lent lines %0d, merges %0d", env.model.best_fit_checked,
               env.lent_seen, env.model.merges);
      kl_tally::check(env.model.fits_refused != 0, "some request did not fit");
      kl_tally::check(env.model.best_fit_checked != 0, "best fit checked");
      kl_tally::check(env.lent_seen != 0, "leaf-backed lines lent");
      kl_tally::check(env.model.merges != 0, "partial lines merged");
    endtask

    task run_all();
      string names[$];
      names = '{"initial_state", "merge", "lend", "random_traffic", "coverage"};
      foreach (names[i]) run_test(names[i]);
      $display("%0d checks, %0d failed checks", kl_tally::checks, kl_tally::errors);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
