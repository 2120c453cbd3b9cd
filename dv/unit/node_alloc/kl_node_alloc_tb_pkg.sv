package kl_node_alloc_tb_pkg;
  import kl_pkg::*;

  // unit configuration under test
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned UNIT_W = 6;
  localparam int unsigned RESERVE_W = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned CAPACITY[NUM_CLASSES] = '{1, 5, 12, 40};
  localparam int unsigned RESERVE[NUM_CLASSES] = '{0, 1, 2, 3};
  localparam int unsigned RESERVE_MAX = (1 << RESERVE_W) - 1;

  // the class whose list ram the testbench corrupts
  localparam int unsigned INJECT_CLASS = 3;

  // environment limits
  localparam int unsigned IN_FLIGHT_LIMIT = 96;
  localparam int unsigned OFFER_LIMIT = 8;

  typedef enum int {
    ANSWER_NONE,
    ANSWER_GRANTED,
    ANSWER_WAIT,
    ANSWER_CAPACITY
  } answer_e;

  function automatic string answer_name(answer_e answer);
    case (answer)
      ANSWER_GRANTED: return "granted";
      ANSWER_WAIT: return "wait";
      ANSWER_CAPACITY: return "capacity";
      default: return "none";
    endcase
  endfunction

  // pass and fail tally, per check and per test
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

  // everything presented at one clock edge
  class kl_edge;
    longint unsigned number;
    epoch_t epoch;
    bit drain_valid;
    epoch_t drain_epoch;
    bit reserve;
    bit reserve_check;
    int unsigned reserve_count[NUM_CLASSES];
    bit return_valid;
    int unsigned return_count[NUM_CLASSES];
    bit alloc[NUM_CLASSES];
    int unsigned unit[NUM_CLASSES];
    bit free_valid;
    int unsigned free_class;
    int unsigned free_unit;
    bit free_deferred;
    int unsigned select;
  endclass

  // reference model of one class, from the allocator rules
  class kl_class_model;
    int unsigned capacity;
    bit free_units[int unsigned];
    bit allocated[int unsigned];
    int unsigned deferred_unit[$];
    int unsigned deferred_instance[$];
    longint unsigned freed_at[int unsigned];
    int unsigned reserved;

    function new(int unsigned capacity_value);
      capacity = capacity_value;
      reset();
    endfunction

    function void reset();
      free_units.delete();
      allocated.delete();
      deferred_unit.delete();
      deferred_instance.delete();
      freed_at.delete();
      reserved = 0;
      for (int unsigned u = 0; u < capacity; u++) free_units[u] = 1'b1;
    endfunction

    function int unsigned free_count();
      return free_units.num();
    endfunction

    function int unsigned deferred_count();
      return deferred_unit.size();
    endfunction

    function int unsigned allocated_count();
      return allocated.num();
    endfunction
  endclass

  // reference model of the allocator
  class kl_alloc_model;
    kl_class_model classes[NUM_CLASSES];
    kl_lookup_source source;
    int unsigned instance_number;
    int unsigned closed_instance[$];
    epoch_t closed_epoch[$];
    bit epoch_seen;
    epoch_t last_epoch;
    answer_e expected_answer;
    bit counts_known;
    int unsigned expected_free;
    int unsigned expected_deferred;
    int unsigned expected_allocated;
    int unsigned expected_capacity;

    function new(kl_lookup_source lookup_source);
      source = lookup_source;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) classes[c] = new(CAPACITY[c]);
      reset();
    endfunction

    function void reset();
      foreach (classes[c]) classes[c].reset();
      instance_number = 0;
      closed_instance.delete();
      closed_epoch.delete();
      epoch_seen = 1'b0;
      expected_answer = ANSWER_NONE;
      counts_known = 1'b0;
    endfunction

    function void step(kl_edge e);
      bit deferred_empty[NUM_CLASSES];
      bit fits;
      bit covers;
      kl_class_model m;

      // counts loaded at this edge come from the state before it
      counts_known = 1'b1;
      expected_free = 0;
      expected_deferred = 0;
      expected_allocated = 0;
      expected_capacity = 0;
      if (e.select < NUM_CLASSES) begin
        expected_free = classes[e.select].free_count();
        expected_deferred = classes[e.select].deferred_count();
        expected_allocated = classes[e.select].allocated_count();
        expected_capacity = classes[e.select].capacity;
      end

      // reservation against the state before the edge
      expected_answer = ANSWER_NONE;
      if (e.reserve) begin
        fits   = 1'b1;
        covers = 1'b1;
        foreach (classes[c]) begin
          m = classes[c];
          if (m.free_count() - m.reserved < e.reserve_count[c]) fits = 1'b0;
          if (e.reserve_check && (e.reserve_count[c] != 0) &&
              (m.free_count() - m.reserved < e.reserve_count[c] + RESERVE[c])) begin
            fits = 1'b0;
          end
          if (m.capacity - m.allocated_count() < e.reserve_count[c]) covers = 1'b0;
          // a checked request leaves the class reserve untouched
          if (e.reserve_check && (e.reserve_count[c] != 0) &&
              (m.capacity - m.allocated_count() < e.reserve_count[c] + RESERVE[c])) begin
            covers = 1'b0;
          end
        end
        expected_answer = !covers ? ANSWER_CAPACITY : (fits ? ANSWER_GRANTED : ANSWER_WAIT);
        if (fits && covers) begin
          foreach (classes[c]) classes[c].reserved += e.reserve_count[c];
        end
      end
      foreach (classes[c]) deferred_empty[c] = classes[c].deferred_count() == 0;

      // an epoch closes when the current epoch moves on
      if (epoch_seen && (e.epoch != last_epoch)) begin
        kl_tally::check(e.epoch == epoch_t'(last_epoch + 2'd1), "epoch advances by one");
        closed_instance.push_back(instance_number);
        closed_epoch.push_back(last_epoch);
        instance_number++;
      end
      epoch_seen = 1'b1;
      last_epoch = e.epoch;

      // the oldest closed epoch drained: everything deferred up to its close is free
      if (e.drain_valid) begin
        kl_tally::check(closed_instance.size() != 0, "drain follows a close");
        if (closed_instance.size() != 0) begin
          int unsigned drained;
          drained = closed_instance.pop_front();
          kl_tally::check(closed_epoch.pop_front() == e.drain_epoch, "drains arrive oldest first");
          foreach (classes[c]) begin
            m = classes[c];
            while ((m.deferred_unit.size() != 0) && (m.deferred_instance[0] <= drained)) begin
              m.free_units[m.deferred_unit[0]] = 1'b1;
              void'(m.deferred_unit.pop_front());
              void'(m.deferred_instance.pop_front());
            end
          end
        end
      end

      // allocations
      foreach (classes[c]) begin
        if (e.alloc[c]) begin
          m = classes[c];
          kl_tally::check(m.free_units.exists(e.unit[c]), $sformatf(
                          "class %0d unit %0d allocated while not free", c, e.unit[c]));
          kl_tally::check(!m.allocated.exists(e.unit[c]), $sformatf(
                          "class %0d unit %0d allocated twice", c, e.unit[c]));
          if (m.freed_at.exists(e.unit[c])) begin
            kl_tally::check(source.oldest_admission(e.number) > m.freed_at[e.unit[c]], $sformatf(
                            "class %0d unit %0d reused while a lookup that could reach it is in flight",
                            c,
                            e.unit[c]
                            ));
            m.freed_at.delete(e.unit[c]);
          end
          m.free_units.delete(e.unit[c]);
          m.allocated[e.unit[c]] = 1'b1;
          m.reserved--;
        end
      end

      // frees, an immediate one straight to free only when nothing was deferred before the edge
      if (e.free_valid) begin
        m = classes[e.free_class];
        kl_tally::check(m.allocated.exists(e.free_unit), "testbench frees only allocated units");
        m.allocated.delete(e.free_unit);
        if (!e.free_deferred && deferred_empty[e.free_class]) begin
          m.free_units[e.free_unit] = 1'b1;
        end else begin
          m.deferred_unit.push_back(e.free_unit);
          m.deferred_instance.push_back(instance_number);
        end
        if (e.free_deferred) m.freed_at[e.free_unit] = e.number;
      end

      // returns
      if (e.return_valid) begin
        foreach (classes[c]) classes[c].reserved -= e.return_count[c];
      end
    endfunction
  endclass

  // a reservation waiting for its answer
  class kl_request;
    int unsigned count[NUM_CLASSES];
    bit check;
  endclass

  // a directed free
  class kl_free;
    int unsigned class_index;
    int unsigned unit;
    bit deferred;
  endclass

  // the change side: reservations, allocations, returns and frees, random or directed
  class kl_change_agent;
    int unsigned balance[NUM_CLASSES];
    int unsigned held[NUM_CLASSES][$];
    int unsigned allocated_log[NUM_CLASSES][$];
    kl_request pending[$];
    kl_request directed_requests[$];
    kl_free directed_frees[$];
    int unsigned alloc_wanted[NUM_CLASSES];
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
    bit reserve_presented;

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
      end
      pending.delete();
      directed_requests.delete();
      directed_frees.delete();
      free_now = null;
      last_answer = ANSWER_NONE;
      answers = 0;
    endfunction

    function void take_answer(answer_e answer);
      kl_request request;
      if (answer == ANSWER_NONE) return;
      kl_tally::check(pending.size() != 0, "answer without a request");
      if (pending.size() == 0) return;
      request = pending.pop_front();
      if (answer == ANSWER_GRANTED) begin
        foreach (balance[c]) balance[c] += request.count[c];
      end
      last_answer = answer;
      answers++;
    endfunction

    function kl_request random_request();
      kl_request request;
      request = new();
      foreach (request.count[c]) begin
        request.count[c] = ($urandom_range(1) == 0) ? 0 : $urandom_range(request_max);
      end
      request.check = ($urandom_range(1) == 0);
      return request;
    endfunction

    // fill e with this cycle's change-side inputs
    function void plan(kl_edge e, bit reserve_ready, bit free_ready,
                       logic [NUM_CLASSES-1:0] unit_valid,
                       logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit);
      kl_request request;
      bit any_balance;
      int unsigned class_index;
      int unsigned slot;

      // reservation
      e.reserve = 1'b0;
      request   = null;
      if (directed_requests.size() != 0) request = directed_requests[0];
      else if ($urandom_range(99) < reserve_percent) request = random_request();
      reserve_presented = request != null;
      if ((request != null) && reserve_ready) begin
        e.reserve = 1'b1;
        foreach (e.reserve_count[c]) e.reserve_count[c] = request.count[c];
        e.reserve_check = request.check;
        pending.push_back(request);
        if (directed_requests.size() != 0) void'(directed_requests.pop_front());
      end else begin
        foreach (e.reserve_count[c]) e.reserve_count[c] = (request != null) ? request.count[c] : 0;
        e.reserve_check = (request != null) && request.check;
        if ((request != null) && (directed_requests.size() == 0))
          directed_requests.push_back(request);
      end

      // allocations against the balance
      foreach (e.alloc[c]) begin
        e.alloc[c] = 1'b0;
        e.unit[c]  = 32'(unit[c]);
        if ((balance[c] != 0) && unit_valid[c] && ((alloc_wanted[c] != 0) || ($urandom_range(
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
      foreach (balance[c]) any_balance |= balance[c] != 0;
      if (any_balance && ($urandom_range(99) < return_percent)) begin
        e.return_valid = 1'b1;
        foreach (balance[c]) begin
          e.return_count[c] = $urandom_range(balance[c]);
          balance[c] -= e.return_count[c];
        end
      end else begin
        foreach (e.return_count[c]) e.return_count[c] = 0;
      end

      // one free, held until accepted
      if (free_now == null) begin
        if (directed_frees.size() != 0) begin
          free_now = directed_frees.pop_front();
        end else if ($urandom_range(99) < free_percent) begin
          class_index = $urandom_range(NUM_CLASSES - 1);
          if (held[class_index].size() != 0) begin
            slot = $urandom_range(held[class_index].size() - 1);
            free_now = new();
            free_now.class_index = class_index;
            free_now.unit = held[class_index][slot];
            free_now.deferred = $urandom_range(99) >= immediate_percent;
            held[class_index].delete(slot);
          end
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

    function void accepted(bit free_taken);
      if (free_taken) free_now = null;
    endfunction

    // directed helpers
    function void request(int unsigned class_index, int unsigned count);
      kl_request r;
      r = new();
      foreach (r.count[c]) r.count[c] = (c == class_index) ? count : 0;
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
    int unsigned offer_wait[NUM_CLASSES];
    bit offer_exempt[NUM_CLASSES];
    int unsigned corrected_pulses;
    bit in_reset;
    bit after_reset;
    bit fatal_expected;
    bit fatal_settling;
    int select_force;
    kl_request first_request;

    // sampled this cycle
    epoch_t epoch;
    bit drain_valid;
    epoch_t drain_epoch;
    logic [NUM_CLASSES-1:0] unit_valid;
    logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit;

    function new(virtual kl_node_alloc_if vif_handle);
      vif = vif_handle;
      source = new();
      model = new(source);
      agent = new();
      edge_number = 0;
      flip_percent = 0;
      flip_now = 1'b0;
      in_reset = 1'b0;
      after_reset = 1'b0;
      fatal_expected = 1'b0;
      fatal_settling = 1'b0;
      select_force = -1;
      corrected_pulses = 0;
      foreach (offer_wait[c]) begin
        offer_wait[c]   = 0;
        offer_exempt[c] = 1'b0;
      end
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
        kl_tally::check(!vif.reserve_ready && !vif.free_ready && (vif.unit_valid == '0),
                        "no port takes a transfer in reset");
        idle_inputs();
        return;
      end

      // outputs against the model
      answer = ANSWER_NONE;
      if (vif.reserve_granted) answer = ANSWER_GRANTED;
      if (vif.reserve_wait) answer = ANSWER_WAIT;
      if (vif.reserve_capacity) answer = ANSWER_CAPACITY;
      kl_tally::check($onehot0({vif.reserve_granted, vif.reserve_wait, vif.reserve_capacity}),
                      "one answer at a time");
      kl_tally::check(answer == model.expected_answer, $sformatf(
                      "reservation answer %s, expected %s",
                      answer_name(
                          answer
                      ),
                      answer_name(
                          model.expected_answer
                      )
                      ));
      agent.take_answer(answer);
      if (model.counts_known) begin
        kl_tally::check(vif.free_count == 32'(model.expected_free), $sformatf(
                        "free count %0d, expected %0d", vif.free_count, model.expected_free));
        kl_tally::check(
            vif.deferred_count == 32'(model.expected_deferred), $sformatf(
            "deferred count %0d, expected %0d", vif.deferred_count, model.expected_deferred));
        kl_tally::check(
            vif.free_count + vif.deferred_count + 32'(model.expected_allocated)
                        == 32'(model.expected_capacity),
            "allocated plus free plus deferred equals capacity");
      end
      if (!fatal_settling) kl_tally::check(vif.fatal == fatal_expected, "fatal status");
      if (vif.corrected) corrected_pulses++;
      foreach (model.classes[c]) begin
        if (unit_valid[c]) begin
          kl_tally::check(model.classes[c].free_units.exists(32'(unit[c])), $sformatf(
                          "class %0d offers unit %0d, which is not free", c, unit[c]));
        end
        if (!unit_valid[c] && (model.classes[c].free_count() != 0) && !after_reset) begin
          offer_wait[c]++;
        end else begin
          offer_wait[c] = 0;
        end
        if (!offer_exempt[c]) begin
          kl_tally::check(offer_wait[c] <= OFFER_LIMIT, $sformatf(
                          "class %0d has free units but offers none", c));
        end
      end
      if (after_reset) begin
        kl_tally::check(!vif.reserve_ready && !vif.free_ready && (vif.unit_valid == '0),
                        "ports open one cycle after reset");
      end

      // inputs for the coming edge
      e = new();
      e.number = edge_number;
      e.epoch = epoch;
      e.drain_valid = drain_valid;
      e.drain_epoch = drain_epoch;
      e.select = (select_force >= 0) ? select_force : $urandom_range(NUM_CLASSES);
      source.plan(epoch, edge_number);
      agent.plan(e, vif.reserve_ready, vif.free_ready, unit_valid, unit);

      vif.admit = source.admit;
      vif.release_valid = source.release_valid;
      vif.release_epoch = source.release_epoch;
      vif.flip = flip_now || ($urandom_range(99) < flip_percent);
      flip_now = 1'b0;
      vif.reserve_valid = agent.reserve_presented;
      foreach (e.reserve_count[c]) vif.reserve_count[c] = RESERVE_W'(e.reserve_count[c]);
      vif.reserve_check = e.reserve_check;
      vif.return_valid = e.return_valid;
      foreach (e.return_count[c]) vif.return_count[c] = RESERVE_W'(e.return_count[c]);
      foreach (e.alloc[c]) vif.alloc[c] = e.alloc[c];
      vif.free_valid = agent.free_now != null;
      vif.free_class = CLASS_W'(e.free_class);
      vif.free_unit = UNIT_W'(e.free_unit);
      vif.free_deferred = e.free_deferred;
      vif.select = 8'(e.select);

      agent.accepted(e.free_valid);
      model.step(e);
      after_reset = 1'b0;
    endtask

    task run(int unsigned cycles);
      repeat (cycles) cycle();
    endtask

    // reset of the tracker and the allocator together
    task reset(int unsigned cycles);
      in_reset  = 1'b1;
      vif.rst_n = 1'b0;
      idle_inputs();
      repeat (cycles) cycle();

      // the first cycle after reset is driven like any other
      vif.rst_n = 1'b1;
      in_reset = 1'b0;
      fatal_expected = 1'b0;
      fatal_settling = 1'b0;
      after_reset = 1'b1;
      source.reset();
      model.reset();
      agent.reset();
      if (first_request != null) agent.directed_requests.push_back(first_request);
      first_request = null;
      foreach (offer_wait[c]) begin
        offer_wait[c]   = 0;
        offer_exempt[c] = 1'b0;
      end
      cycle_body();
    endtask

    task flip();
      flip_now = 1'b1;
      cycle();
    endtask

    // run until the agent has the given number of answers
    task await_answers(int unsigned count, int unsigned limit);
      int unsigned spent;
      spent = 0;
      while ((agent.answers < count) && (spent < limit)) begin
        cycle();
        spent++;
      end
      kl_tally::check(agent.answers >= count, "reservation answered");
    endtask

    task await_allocations(int unsigned class_index, int unsigned limit);
      int unsigned spent;
      spent = 0;
      while ((agent.alloc_wanted[class_index] != 0) && (spent < limit)) begin
        cycle();
        spent++;
      end
      kl_tally::check(agent.alloc_wanted[class_index] == 0, "allocations done");
    endtask

    task await_frees(int unsigned limit);
      int unsigned spent;
      spent = 0;
      while (((agent.directed_frees.size() != 0) || (agent.free_now != null)) && (spent < limit)) begin
        cycle();
        spent++;
      end
      kl_tally::check(agent.directed_frees.size() == 0 && agent.free_now == null, "frees accepted");
    endtask

    // reserve count units of one class and wait for the answer
    task reserve(int unsigned class_index, int unsigned count, answer_e expected);
      int unsigned answers_start;
      answers_start = agent.answers;
      agent.request(class_index, count);
      await_answers(answers_start + 1, 20);
      kl_tally::check(agent.last_answer == expected, $sformatf(
                      "class %0d reserve %0d answered %s, expected %s",
                      class_index,
                      count,
                      answer_name(
                          agent.last_answer
                      ),
                      answer_name(
                          expected
                      )
                      ));
    endtask

    task allocate(int unsigned class_index, int unsigned count);
      agent.alloc_wanted[class_index] = count;
      await_allocations(class_index, 40 + count * 4);
    endtask

    // reserve a whole class in requests the count field can carry
    task reserve_all(int unsigned class_index);
      int unsigned left;
      left = CAPACITY[class_index];
      while (left != 0) begin
        int unsigned chunk;
        chunk = (left > RESERVE_MAX) ? RESERVE_MAX : left;
        reserve(class_index, chunk, ANSWER_GRANTED);
        left -= chunk;
      end
    endtask

    // counts of one class as the register file shows them
    task read_counts(int unsigned class_index, output int unsigned free_units,
                     output int unsigned deferred_units);
      select_force = class_index;
      run(2);
      free_units = vif.free_count;
      deferred_units = vif.deferred_count;
      select_force = -1;
    endtask

    task inject(int unsigned flips);
      vif.inject_flips = flips;
      while (vif.inject_flips != 0) cycle();
    endtask
  endclass

  // directed and random tests, each from reset
  class kl_node_alloc_tests;
    kl_env env;
    int unsigned passed;
    int unsigned failed;
    int unsigned seed_offset;
    int unsigned answer_seen[answer_e];

    function new(kl_env environment, int unsigned seed);
      env = environment;
      passed = 0;
      failed = 0;
      seed_offset = seed;
    endfunction

    function bit same_units(int unsigned a[$], int unsigned b[$]);
      if (a.size() != b.size()) return 1'b0;
      a.sort();
      b.sort();
      foreach (a[i]) if (a[i] != b[i]) return 1'b0;
      return 1'b1;
    endfunction

    function void quiet();
      env.agent.quiet();
      env.source.admit_percent = 0;
      env.flip_percent = 0;
    endfunction

    // every class filled, then answers of capacity and wait, then the drain
    task fill_and_drain();
      int unsigned freed[$];
      int unsigned taken[$];
      int unsigned log_size;
      int unsigned count;
      quiet();
      env.reset(3);
      env.run(2);
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        env.reserve_all(c);
        env.allocate(c, CAPACITY[c]);
        env.reserve(c, 1, ANSWER_CAPACITY);
        count = (CAPACITY[c] < 2) ? CAPACITY[c] : 2;
        freed.delete();
        for (int unsigned i = 0; i < count; i++) begin
          freed.push_back(env.agent.allocated_log[c][i]);
          env.agent.free_unit(c, env.agent.allocated_log[c][i], 1'b1);
        end
        env.await_frees(20);
        env.run(2);
        env.reserve(c, 1, ANSWER_WAIT);
        env.reserve(c, count + 1, ANSWER_CAPACITY);
        env.flip();
        env.run(10);
        env.reserve(c, count, ANSWER_GRANTED);
        log_size = env.agent.allocated_log[c].size();
        env.allocate(c, count);
        taken = env.agent.allocated_log[c][log_size:$];
        kl_tally::check(same_units(freed, taken), $sformatf("class %0d reuses its freed units", c));
      end
    endtask

    // an immediate free is at once allocatable, unless deferred units are ahead of it
    task immediate_free();
      int unsigned first;
      int unsigned held[$];
      int unsigned taken[$];
      int unsigned free_units;
      int unsigned deferred_units;
      int unsigned log_size;
      quiet();
      env.reset(3);
      env.source.admit_percent = 100;
      env.run(100);
      env.reserve_all(2);
      env.allocate(2, CAPACITY[2]);
      first = env.agent.allocated_log[2][0];
      env.agent.free_unit(2, first, 1'b0);
      env.await_frees(20);
      env.run(1);
      env.reserve(2, 1, ANSWER_GRANTED);
      env.allocate(2, 1);
      kl_tally::check(env.agent.allocated_log[2][$] == first, "immediate free reused at once");

      held.push_back(env.agent.allocated_log[2][1]);
      held.push_back(env.agent.allocated_log[2][2]);
      env.agent.free_unit(2, held[0], 1'b1);
      env.agent.free_unit(2, held[1], 1'b0);
      env.await_frees(20);
      env.read_counts(2, free_units, deferred_units);
      kl_tally::check((free_units == 0) && (deferred_units == 2),
                      "immediate free behind a deferred one is held");
      env.reserve(2, 1, ANSWER_WAIT);
      env.flip();
      env.run(120);
      env.read_counts(2, free_units, deferred_units);
      kl_tally::check((free_units == 2) && (deferred_units == 0),
                      "held units free after the drain");
      env.reserve(2, 2, ANSWER_GRANTED);
      log_size = env.agent.allocated_log[2].size();
      env.allocate(2, 2);
      taken = env.agent.allocated_log[2][log_size:$];
      kl_tally::check(same_units(held, taken), "held units reused");
    endtask

    // a unit freed flips ago is allocatable while traffic keeps its tag's epoch busy
    task tag_reuse();
      int unsigned unit;
      epoch_t tag;
      epoch_t previous;
      int unsigned advances;
      int unsigned spent;
      int unsigned busy;
      quiet();
      env.reset(3);
      env.source.admit_percent = 100;
      env.run(100);
      env.reserve_all(1);
      env.allocate(1, CAPACITY[1]);
      unit = env.agent.allocated_log[1][0];
      tag  = env.epoch;
      env.agent.free_unit(1, unit, 1'b1);
      env.await_frees(20);
      kl_tally::check(env.epoch == tag, "no flip while freeing");

      advances = 0;
      spent = 0;
      previous = env.epoch;
      while (((advances < 4) || (env.epoch != tag)) && (spent < 4000)) begin
        if ((spent % 12) == 0) env.flip();
        else env.cycle();
        if (env.epoch != previous) advances++;
        previous = env.epoch;
        spent++;
      end
      kl_tally::check((advances >= 4) && (env.epoch == tag), "epoch number came round again");

      busy = 0;
      foreach (env.source.flight[i]) if (env.source.flight[i].epoch == tag) busy++;
      kl_tally::check(busy != 0, "the reused epoch has lookups in flight");
      env.reserve(1, 1, ANSWER_GRANTED);
      env.allocate(1, 1);
      kl_tally::check(env.agent.allocated_log[1][$] == unit, "the old unit is reused");
      kl_tally::check(env.epoch == tag, "reused while its tag is the current epoch");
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
      env.agent.immediate_percent = 20;
      env.agent.request_max = request_max;
      for (int unsigned i = 0; i < cycles; i++) begin
        env.cycle();
        if (env.agent.last_answer != ANSWER_NONE) begin
          if (!answer_seen.exists(env.agent.last_answer)) answer_seen[env.agent.last_answer] = 0;
          answer_seen[env.agent.last_answer]++;
          env.agent.last_answer = ANSWER_NONE;
        end
      end
    endtask

    task random_churn(int unsigned admit, int unsigned flips, int unsigned frees,
                      int unsigned request_max);
      quiet();
      env.reset(3);
      churn(20000, admit, flips, frees, request_max);
    endtask

    // reset in mid-traffic, then a request in the first cycle after it
    task reset_mid_traffic();
      quiet();
      env.reset(3);
      churn(3000, 80, 3, 30, 4);
      env.first_request = new();
      foreach (env.first_request.count[c]) env.first_request.count[c] = (c == 3) ? 2 : 0;
      env.reset(1 + $urandom_range(3));
      env.agent.quiet();
      env.await_answers(1, 10);
      kl_tally::check(env.agent.last_answer == ANSWER_GRANTED, "request after reset granted");
      churn(3000, 80, 3, 30, 4);
      env.reset(2);
      env.agent.quiet();
      env.agent.request(0, 1);
      env.await_answers(1, 10);
      env.allocate(0, 1);
      kl_tally::check(env.agent.allocated_log[0][0] == 0, "allocation after reset");
    endtask

    // a corrected list entry is reused intact, an uncorrectable one stops the class
    task ecc();
      int unsigned freed[$];
      int unsigned taken[$];
      int unsigned log_size;
      int unsigned free_units;
      int unsigned deferred_units;
      quiet();
      env.reset(3);
      env.run(2);
      env.reserve_all(INJECT_CLASS);
      env.allocate(INJECT_CLASS, CAPACITY[INJECT_CLASS]);
      for (int unsigned i = 0; i < 3; i++) begin
        freed.push_back(env.agent.allocated_log[INJECT_CLASS][i]);
        env.agent.free_unit(INJECT_CLASS, freed[i], 1'b1);
      end
      env.await_frees(20);
      env.inject(1);
      env.corrected_pulses = 0;
      env.flip();
      env.run(10);
      env.reserve(INJECT_CLASS, 3, ANSWER_GRANTED);
      log_size = env.agent.allocated_log[INJECT_CLASS].size();
      env.allocate(INJECT_CLASS, 3);
      taken = env.agent.allocated_log[INJECT_CLASS][log_size:$];
      kl_tally::check(same_units(freed, taken), "corrected entries reused intact");
      kl_tally::check(env.corrected_pulses != 0, "corrections reported");

      env.agent.free_unit(INJECT_CLASS, env.agent.allocated_log[INJECT_CLASS][3], 1'b1);
      env.agent.free_unit(INJECT_CLASS, env.agent.allocated_log[INJECT_CLASS][4], 1'b1);
      env.await_frees(20);
      env.inject(2);
      env.offer_exempt[INJECT_CLASS] = 1'b1;
      env.fatal_settling = 1'b1;
      env.flip();
      env.run(10);
      kl_tally::check(env.vif.fatal, "uncorrectable list entry is fatal");
      env.fatal_expected = 1'b1;
      env.fatal_settling = 1'b0;
      kl_tally::check(!env.unit_valid[INJECT_CLASS], "a damaged entry is never offered");
      env.read_counts(INJECT_CLASS, free_units, deferred_units);
      kl_tally::check((free_units == 2) && (deferred_units == 0), "damaged entries stay counted");
      env.reserve(2, 3, ANSWER_GRANTED);
      env.allocate(2, 3);
    endtask

    task run_test(string name);
      int unsigned errors_before;
      errors_before = kl_tally::errors;
      void'($urandom(seed_offset + name.len() * 7919 + passed + failed));
      case (name)
        "fill_and_drain": fill_and_drain();
        "immediate_free": immediate_free();
        "tag_reuse": tag_reuse();
        "reset_mid_traffic": reset_mid_traffic();
        "ecc": ecc();
        "churn_idle_lookups": random_churn(0, 3, 30, 4);
        "churn_full_rate": random_churn(100, 5, 30, 4);
        "churn_pressure": random_churn(90, 2, 8, 6);
        "churn_fast_flips": random_churn(70, 40, 40, 3);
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
      string names[$];
      names = '{
          "fill_and_drain",
          "immediate_free",
          "tag_reuse",
          "reset_mid_traffic",
          "ecc",
          "churn_idle_lookups",
          "churn_full_rate",
          "churn_pressure",
          "churn_fast_flips"
      };
      foreach (names[i]) run_test(names[i]);
      $display("answers in churn: granted %0d, wait %0d, capacity %0d", answer_seen.exists(
               ANSWER_GRANTED) ? answer_seen[ANSWER_GRANTED] : 0, answer_seen.exists(ANSWER_WAIT
               ) ? answer_seen[ANSWER_WAIT] : 0, answer_seen.exists(ANSWER_CAPACITY
               ) ? answer_seen[ANSWER_CAPACITY] : 0);
      $display("%0d checks, %0d failed checks", kl_tally::checks, kl_tally::errors);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
