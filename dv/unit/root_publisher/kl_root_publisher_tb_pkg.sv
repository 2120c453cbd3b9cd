package kl_root_publisher_tb_pkg;
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;

  localparam int unsigned TB_FENCE_LINES = 64;
  localparam int unsigned TB_RUN_LINES = 1024;
  localparam int unsigned TB_CHAIN_DEPTH = 256;
  localparam int unsigned TB_CHAINS = 4;

  localparam int unsigned QUARTER_LINES = TB_RUN_LINES / 8;
  localparam int unsigned HALF_LINES = TB_RUN_LINES / 4;
  localparam int unsigned WHOLE_BASE = QUARTER_LINES + HALF_LINES;
  localparam int unsigned ROOT_CLASSES = 4;
  localparam int unsigned CLASS_CAPACITY[ROOT_CLASSES] = '{
      4 * QUARTER_LINES,
      2 * HALF_LINES,
      TB_RUN_LINES - WHOLE_BASE,
      TB_FENCE_LINES
  };
  localparam int unsigned VALUES = 1 << ROOT_BITS;
  localparam int unsigned RUN_LIMIT = ROOT_MAX_RUNS;
  localparam int unsigned WAIT_LIMIT = 40000;
  localparam int unsigned RETRY_LIMIT = 64;

  // what a lookup takes from the root for one 16-bit value
  typedef struct packed {
    logic leaf_valid;
    result_t result;
    logic [4:0] length;
    logic child_valid;
    node_ptr_t child;
  } outcome_t;

  typedef struct {
    int unsigned boundary;
    outcome_t outcome;
  } run_t;

  typedef struct {
    record_status_e status;
    int unsigned slot;
    int unsigned beat;
    bit [BEAT_DATA_W-1:0] data;
    bit last;
    longint unsigned due;
  } record_reply_t;

  typedef struct {
    int unsigned vrf;
    longint unsigned due;
  } flip_event_t;

  typedef struct {
    int unsigned tag;
    bit [DIRECT_ENTRY_W-1:0] data;
    bit error;
    longint unsigned due;
  } drain_reply_t;

  typedef struct {
    int unsigned class_index;
    int unsigned unit;
    longint unsigned due;
  } deferred_t;

  typedef struct {
    int unsigned class_index;
    int unsigned unit;
  } unit_ref_t;

  // A root run-line unit is {line, quarter} of its node and a root fence unit is its line. The
  // model hands out each class from its own lines, which the pool allows.
  function automatic int unsigned nth_unit(int unsigned class_index, int unsigned u);
    case (class_index)
      0: return u;
      1: return 4 * (QUARTER_LINES + u / 2) + 2 * (u % 2);
      2: return 4 * (WHOLE_BASE + u);
      default: return u;
    endcase
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic result_t random_result();
    return result_t'($urandom);
  endfunction

  function automatic node_ptr_t random_pointer();
    node_ptr_t pointer;
    pointer = node_ptr_t'($urandom);
    return pointer;
  endfunction

  function automatic string status_name(status_e status);
    return status.name();
  endfunction

  // the expected table of one vrf and family, kept as a route set
  class kl_rp_table;
    bit enabled;
    bit direct;
    action_e miss;
    bit default_valid;
    result_t default_result;
    result_t prefix[ROOT_BITS+1][int unsigned];
    node_ptr_t child[int unsigned];

    function new();
      enabled = 1'b0;
      direct = 1'b0;
      miss = ACTION_DROP;
      default_valid = 1'b0;
      default_result = '0;
    endfunction

    function kl_rp_table copy();
      kl_rp_table other;
      other = new();
      other.enabled = enabled;
      other.direct = direct;
      other.miss = miss;
      other.default_valid = default_valid;
      other.default_result = default_result;
      other.prefix = prefix;
      other.child = child;
      return other;
    endfunction

    function bit empty();
      if (default_valid || (child.num() != 0)) return 0;
      for (int unsigned l = 1; l <= ROOT_BITS; l++) if (prefix[l].num() != 0) return 0;
      return 1;
    endfunction

    // longest present prefix shorter than length that covers value
    function void covering(int unsigned length, int unsigned value, output bit valid,
                           output result_t result, output int unsigned found);
      valid  = 0;
      result = '0;
      found  = 0;
      for (int unsigned l = length - 1; l >= 1; l--) begin
        int unsigned shorter;
        shorter = value >> (length - l);
        if (prefix[l].exists(shorter)) begin
          valid  = 1;
          result = prefix[l][shorter];
          found  = l;
          return;
        end
      end
    endfunction

    // paint every value, shortest prefixes first, and merge equal neighbours
    function void runs(ref run_t list[$]);
      outcome_t value_outcome[];
      outcome_t blank;
      value_outcome = new[VALUES];
      blank = '0;
      foreach (value_outcome[v]) value_outcome[v] = blank;
      for (int unsigned l = 1; l <= ROOT_BITS; l++) begin
        foreach (prefix[l][p]) begin
          int unsigned first;
          first = p << (ROOT_BITS - l);
          for (int unsigned v = first; v < first + (1 << (ROOT_BITS - l)); v++) begin
            value_outcome[v].leaf_valid = 1'b1;
            value_outcome[v].result = prefix[l][p];
            value_outcome[v].length = 5'(l);
          end
        end
      end
      foreach (child[k]) begin
        value_outcome[k].child_valid = 1'b1;
        value_outcome[k].child = child[k];
      end
      list.delete();
      for (int unsigned v = 0; v < VALUES; v++) begin
        if ((v == 0) || (value_outcome[v] != value_outcome[v-1])) begin
          run_t run;
          run.boundary = v;
          run.outcome  = value_outcome[v];
          list.push_back(run);
        end
      end
    endfunction

    function int unsigned run_count();
      run_t list[$];
      runs(list);
      return list.size();
    endfunction
  endclass

  // record memory, write-slot scheduler and allocator models, driven from one loop
  class kl_rp_env;
    virtual kl_root_publisher_if vif;
    longint unsigned now;
    int unsigned errors;

    // record memory
    bit [BEAT_DATA_W-1:0] record_mem[int unsigned][int unsigned];
    bit record_fresh[int unsigned];
    int unsigned reset_checks;
    record_reply_t replies[$];
    int unsigned open_count[int unsigned];
    bit read_error_armed;
    int unsigned record_reads;
    int unsigned record_writes;

    // scheduler
    descriptor_t descriptor_mem[int unsigned];
    bit [ROOT_RUN_LINE_W-1:0] run_mem[int unsigned];
    bit [ROOT_FENCE_LINE_W-1:0] fence_mem[int unsigned];
    bit [3:0] run_written[int unsigned];
    bit fence_written[int unsigned];
    bit bank[int unsigned];
    bit [1:0] descriptor_written[int unsigned];
    int unsigned flips[int unsigned];
    flip_event_t flip_queue[$];
    bit flip_allowed[int unsigned];
    int unsigned node_writes;
    int unsigned vrfs[int unsigned];

    // allocator
    int unsigned free_list[ROOT_CLASSES][$];
    deferred_t deferred[$];
    int unsigned reserved[ROOT_CLASSES];
    bit allocated[ROOT_CLASSES][int unsigned];
    int unsigned engine_owner[int unsigned];
    int unsigned engine_flips[int unsigned];
    bit answer_granted;
    bit answer_wait;
    bit answer_capacity;
    bit bound_refused;
    int unsigned reserve_waits;
    int unsigned wait_percent;
    int unsigned refuse_percent;
    int unsigned exact_refuse_percent;
    int unsigned bounds_refused;
    int unsigned exact_refusals;
    int unsigned refused_members;
    int unsigned returned_units;
    int unsigned deferred_frees;
    int unsigned immediate_frees;

    // stimulus
    bit edit_pending;
    root_edit_t edit_item;
    bit edit_taken;
    bit edit_finished;
    bit edit_refused;
    status_e edit_result;
    root_edit_t edit_queue[$];
    int unsigned queued_vrf[int unsigned];
    bit queued_family[int unsigned];
    bit queued_refused[int unsigned];
    status_e queued_result[int unsigned];
    int unsigned queued_flips[int unsigned];
    int unsigned flip_delay_min;
    int unsigned flip_delay_max;
    int unsigned overlapped_flips;
    bit control_pending;
    control_t control_item;
    bit control_finished;
    status_e control_result;
    control_t control_queue[$];
    control_t control_taken[$];
    status_e queued_control_result[$];
    int unsigned queued_control_flips[$];
    chain_entry_t chain_items[$];

    // direct roots on the drain port, with uncorrectable reads injected by entry
    bit [DIRECT_ENTRY_W-1:0] direct_mem[int unsigned];
    bit direct_poison[int unsigned];
    bit drain_inject[int unsigned];
    bit ecc_expected[int unsigned];
    drain_reply_t drain_replies[$];
    int unsigned drain_reads;
    int unsigned drain_writes;
    bit rebuild_record[int unsigned];
    bit [CONTEXTS-1:0] context_held;
    // readiness percentages
    int unsigned node_ready_percent;
    int unsigned record_ready_percent;

    function new(virtual kl_root_publisher_if vif);
      this.vif = vif;
      now = 0;
      errors = 0;
      node_ready_percent = 60;
      flip_delay_min = 2;
      flip_delay_max = 24;
      record_ready_percent = 70;
      wait_percent = 10;
      refuse_percent = 5;
      exact_refuse_percent = 0;
      clear(0);
    endfunction

    function void fail(string message);
      errors++;
      $display("ERROR at cycle %0d: %s", now, message);
    endfunction

    // host memory keeps its records over a reset, and none may be read before it is rewritten
    function void clear(bit keep_records);
      if (!keep_records) record_mem.delete();
      record_fresh.delete();
      replies.delete();
      drain_replies.delete();
      open_count.delete();
      read_error_armed = 0;
      descriptor_mem.delete();
      run_mem.delete();
      fence_mem.delete();
      run_written.delete();
      fence_written.delete();
      bank.delete();
      descriptor_written.delete();
      flips.delete();
      flip_queue.delete();
      flip_allowed.delete();
      vrfs.delete();
      deferred.delete();
      engine_owner.delete();
      engine_flips.delete();
      answer_granted = 0;
      answer_wait = 0;
      answer_capacity = 0;
      bound_refused = 0;
      edit_pending = 0;
      edit_taken = 0;
      edit_queue.delete();
      queued_vrf.delete();
      queued_family.delete();
      control_pending = 0;
      control_queue.delete();
      control_taken.delete();
      chain_items.delete();
      context_held = '0;
      for (int unsigned c = 0; c < ROOT_CLASSES; c++) begin
        int unsigned unit_list[$];
        free_list[c].delete();
        allocated[c].delete();
        reserved[c] = 0;
        for (int unsigned u = 0; u < CLASS_CAPACITY[c]; u++) unit_list.push_back(nth_unit(c, u));
        unit_list.shuffle();
        free_list[c] = unit_list;
      end
    endfunction

    // vrf bookkeeping
    function bit bank_of(int unsigned vrf);
      return bank.exists(vrf) ? bank[vrf] : 1'b0;
    endfunction

    function int unsigned flips_of(int unsigned vrf);
      return flips.exists(vrf) ? flips[vrf] : 0;
    endfunction

    function bit [1:0] written_of(int unsigned vrf);
      return descriptor_written.exists(vrf) ? descriptor_written[vrf] : 2'b00;
    endfunction

    // a family's pending descriptor is current when written since the last flip or when it
    // equals the active one, which a flip then leaves unchanged
    function bit [1:0] ready_of(int unsigned vrf);
      bit [1:0] ready;
      ready = written_of(vrf);
      for (int unsigned f = 0; f < 2; f++) begin
        int unsigned active;
        int unsigned pending;
        active  = descriptor_address(vrf, f[0], bank_of(vrf));
        pending = descriptor_address(vrf, f[0], !bank_of(vrf));
        if (descriptor_mem.exists(active) != descriptor_mem.exists(pending)) continue;
        if (!descriptor_mem.exists(active) || (descriptor_mem[active] == descriptor_mem[pending]))
          ready[f] = 1'b1;
      end
      return ready;
    endfunction

    function int unsigned descriptor_address(int unsigned vrf, bit family, bit which_bank);
      return (int'(which_bank) << (VRF_W + 1)) | (vrf << 1) | int'(family);
    endfunction

    // lines and unit_list of a root node
    function void node_units(node_ptr_t root, ref unit_ref_t unit_list[$]);
      unit_ref_t unit;
      case (root.format)
        FORMAT_QUARTER: begin
          unit.class_index = 0;
          unit.unit = 4 * root.line + root.quarter;
          unit_list.push_back(unit);
        end
        FORMAT_HALF: begin
          unit.class_index = 1;
          unit.unit = 4 * root.line + root.quarter;
          unit_list.push_back(unit);
        end
        FORMAT_LINE: begin
          unit.class_index = 2;
          unit.unit = 4 * root.line;
          unit_list.push_back(unit);
        end
        default: begin
          root_fence_line_t fence;
          unit.class_index = 3;
          unit.unit = root.line;
          unit_list.push_back(unit);
          fence = fence_mem.exists(root.line) ? root_fence_line_t'(fence_mem[root.line]) : '0;
          for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
            if (fence.entry[j].valid) begin
              unit.class_index = 2;
              unit.unit = 4 * fence.entry[j].line;
              unit_list.push_back(unit);
            end
          end
        end
      endcase
    endfunction

    function bit node_written(node_ptr_t root);
      case (root.format)
        FORMAT_QUARTER:
        return run_written.exists(root.line) && run_written[root.line][root.quarter];
        FORMAT_HALF:
        return run_written.exists(
            root.line
        ) && run_written[root.line][root.quarter] && run_written[root.line][root.quarter+1];
        FORMAT_LINE: return run_written.exists(root.line) && (run_written[root.line] == 4'hf);
        default: begin
          root_fence_line_t fence;
          if (!(fence_written.exists(root.line) && fence_written[root.line])) return 0;
          fence = root_fence_line_t'(fence_mem[root.line]);
          for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
            if (fence.entry[j].valid && !(run_written.exists(
                    fence.entry[j].line
                ) && (run_written[fence.entry[j].line] == 4'hf))) begin
              return 0;
            end
          end
          return 1;
        end
      endcase
    endfunction

    // unit_list reachable from the active bank, and from the pending bank when asked
    function void reachable(bit pending, ref bit reach[ROOT_CLASSES][int unsigned]);
      for (int unsigned c = 0; c < ROOT_CLASSES; c++) reach[c].delete();
      foreach (vrfs[vrf]) begin
        for (int unsigned which = 0; which < (pending ? 2 : 1); which++) begin
          for (int unsigned f = 0; f < 2; f++) begin
            int unsigned address;
            address = descriptor_address(vrf, f[0], bank_of(vrf) ^ which[0]);
            if (descriptor_mem.exists(address) && descriptor_mem[address].root_valid) begin
              unit_ref_t unit_list[$];
              node_units(descriptor_mem[address].root, unit_list);
              foreach (unit_list[i]) reach[unit_list[i].class_index][unit_list[i].unit] = 1;
            end
          end
        end
      end
    endfunction

    // the run list of a root node, as entries in order
    function bit node_runs(node_ptr_t root, ref root_entry_t list[$], output string problem);
      int unsigned first_entry;
      int unsigned entries;
      int unsigned lines[$];
      list.delete();
      problem = "";
      case (root.format)
        FORMAT_QUARTER: begin
          first_entry = 4 * root.quarter;
          entries = 4;
          lines.push_back(root.line);
        end
        FORMAT_HALF: begin
          first_entry = 4 * root.quarter;
          entries = 8;
          lines.push_back(root.line);
        end
        FORMAT_LINE: begin
          first_entry = 0;
          entries = 16;
          lines.push_back(root.line);
        end
        default: begin
          root_fence_line_t fence;
          first_entry = 0;
          entries = 16;
          if (!fence_mem.exists(root.line)) begin
            problem = $sformatf("fence line %0d never written", root.line);
            return 0;
          end
          fence = root_fence_line_t'(fence_mem[root.line]);
          for (int unsigned j = 0; j < ROOT_FENCE_ENTRIES; j++) begin
            if (fence.entry[j].valid) lines.push_back(fence.entry[j].line);
          end
        end
      endcase
      foreach (lines[i]) begin
        if (!run_mem.exists(lines[i])) begin
          problem = $sformatf("run line %0d never written", lines[i]);
          return 0;
        end
        for (int unsigned e = first_entry; e < first_entry + entries; e++) begin
          root_entry_t entry;
          entry = root_entry_t'(run_mem[lines[i]][e*ROOT_ENTRY_W+:ROOT_ENTRY_W]);
          if (entry.kind != ROOT_EMPTY) list.push_back(entry);
        end
      end
      return 1;
    endfunction

    // one cycle: drive at the falling edge, then sample what the next rising edge takes
    task automatic cycle();
      @(negedge vif.clk);
      now++;
      drive();
      #1;
      sample ();
    endtask

    task automatic drive();
      bit running;
      running = vif.rst_n;

      // record replies, one a cycle in order
      vif.record_ready = running && chance(record_ready_percent);
      vif.record_rsp_valid = 1'b0;
      vif.record_rsp_status = RECORD_OK;
      vif.record_rsp_slot = '0;
      vif.record_rsp_beat = '0;
      vif.record_rsp_data = '0;
      vif.record_rsp_last = 1'b0;
      if (running && (replies.size() != 0) && (replies[0].due <= now)) begin
        record_reply_t reply;
        reply = replies.pop_front();
        vif.record_rsp_valid = 1'b1;
        vif.record_rsp_status = reply.status;
        vif.record_rsp_slot = RECORD_SLOT_W'(reply.slot);
        vif.record_rsp_beat = BEAT_W'(reply.beat);
        vif.record_rsp_data = reply.data;
        vif.record_rsp_last = reply.last;
      end

      // scheduler
      vif.node_ready = running && chance(node_ready_percent);
      vif.flip_req_ready = running && chance(50);
      vif.flip_valid = 1'b0;
      vif.flip_vrf = '0;
      if (running && (flip_queue.size() != 0) && (flip_queue[0].due <= now)) begin
        flip_event_t flip;
        flip = flip_queue.pop_front();
        vif.flip_valid = 1'b1;
        vif.flip_vrf = VRF_W'(flip.vrf);
      end
      vif.drain_ready = running;
      vif.drain_rsp_valid = 1'b0;
      vif.drain_rsp = '0;
      if (running && (drain_replies.size() != 0) && (drain_replies[0].due <= now)) begin
        drain_reply_t reply;
        reply = drain_replies.pop_front();
        vif.drain_rsp_valid = 1'b1;
        vif.drain_rsp.tag = SLOT_TAG_W'(reply.tag);
        vif.drain_rsp.rdata = SLOT_DATA_W'(reply.data);
        vif.drain_rsp.rerror = SLOT_WORDS'(reply.error);
      end

      // every epoch drains a few cycles after its flip, without drawing random numbers
      vif.epoch = '0;
      vif.drain_epoch_valid = running && ((now % 16) == 0);
      vif.drain_epoch = '0;

      // allocator
      vif.reserve_ready = running && chance(80);
      vif.reserve_granted = answer_granted;
      vif.reserve_wait = answer_wait;
      vif.reserve_capacity = answer_capacity;
      answer_granted = 0;
      answer_wait = 0;
      answer_capacity = 0;
      vif.unit_valid = '0;
      vif.unit = '0;
      for (int unsigned c = 0; c < ROOT_CLASSES; c++) begin
        if (running && (reserved[c] != 0) && (free_list[c].size() != 0) && chance(80)) begin
          vif.unit_valid[ROOT_CLASS_BASE+c] = 1'b1;
          vif.unit[ROOT_CLASS_BASE+c] = UNIT_W'(free_list[c][0]);
        end
      end
      vif.free_ready = running && chance(80);
      while ((deferred.size() != 0) && (deferred[0].due <= now)) begin
        deferred_t entry;
        entry = deferred.pop_front();
        free_list[entry.class_index].push_back(entry.unit);
      end

      // stimulus
      vif.edit_valid = running && (edit_pending || (edit_queue.size() != 0));
      vif.edit = (!edit_pending && (edit_queue.size() != 0)) ? edit_queue[0] : edit_item;
      vif.control_valid = running && (control_pending || (control_queue.size() != 0));
      vif.control = (!control_pending && (control_queue.size() != 0)) ? control_queue[0] :
          control_item;
      vif.context_held = context_held;
      vif.chain_valid = running && (chain_items.size() != 0);
      vif.chain = (chain_items.size() != 0) ? chain_items[0] : '0;
    endtask

    function void sample ();
      if (!vif.rst_n) begin
        reset_checks++;
        if (vif.edit_ready || vif.control_ready || vif.chain_ready || vif.node_valid ||
            vif.record_valid || vif.flip_req_valid || vif.reserve_valid || vif.free_valid ||
            vif.edit_done || vif.control_done) begin
          fail("a port offers a transfer in reset");
        end
        return;
      end

      // intake and reports
      if (vif.edit_valid && vif.edit_ready) begin
        if (edit_pending) begin
          edit_pending = 0;
          edit_taken   = 1;
        end else begin
          root_edit_t taken;
          taken = edit_queue.pop_front();
          queued_vrf[taken.context_index] = taken.vrf;
          queued_family[taken.context_index] = taken.family;
          queued_refused[taken.context_index] = 0;
        end
      end
      if (vif.control_valid && vif.control_ready) begin
        if (control_pending) control_pending = 0;
        else control_taken.push_back(control_queue.pop_front());
      end
      if (vif.chain_valid && vif.chain_ready) void'(chain_items.pop_front());
      if (vif.edit_done && queued_vrf.exists(vif.edit_context)) begin
        queued_result[vif.edit_context] = vif.edit_status;
        queued_flips[vif.edit_context]  = flips_of(queued_vrf[vif.edit_context]);
        queued_vrf.delete(vif.edit_context);
      end else if (vif.edit_done) begin
        if (vif.edit_context != edit_item.context_index) fail("edit done with the wrong context");
        edit_taken = 0;
        edit_finished = 1;
        edit_result = vif.edit_status;
      end
      if (vif.control_done && (control_taken.size() != 0)) begin
        control_t done_item;
        done_item = control_taken.pop_front();
        if (vif.control_vrf != done_item.vrf) fail("control done names the wrong vrf");
        queued_control_result.push_back(vif.control_status);
        queued_control_flips.push_back(flips_of(done_item.vrf));
      end else if (vif.control_done) begin
        if (vif.control_vrf != control_item.vrf) fail("control done names the wrong vrf");
        control_finished = 1;
        control_result   = vif.control_status;
      end

      sample_record();
      sample_scheduler();
      sample_allocator();
      sample_drain();

      if (vif.ecc.uncorrectable) begin
        if ((vif.ecc.memory == MEM_DIRECT) && ecc_expected.exists(int'(vif.ecc.line))) begin
          ecc_expected.delete(int'(vif.ecc.line));
        end else begin
          fail("uncorrectable error reported without injection");
        end
      end
    endfunction

    function void sample_record();
      int unsigned record;
      if (!(vif.record_valid && vif.record_ready)) return;
      record = vif.record_number;
      if ((record < RUN_LIST_RECORD_BASE) || (record >= FIRST_ALLOC_RECORD)) begin
        if (!rebuild_record.exists(record)) begin
          fail($sformatf("record %0d is not a run-list record", record));
        end else if ((vif.record_op == RECORD_WRITE) ||
                     ((vif.record_op == RECORD_OPEN) && vif.record_new)) begin
          fail($sformatf("%s of route record %0d", vif.record_op.name(), record));
        end
      end
      if (vif.record_op != RECORD_OPEN && !(open_count.exists(
              record
          ) && open_count[record] != 0)) begin
        fail($sformatf("%s of record %0d, which is not open", vif.record_op.name(), record));
      end
      case (vif.record_op)
        RECORD_OPEN: begin
          record_reply_t reply;
          if (vif.record_new) begin
            record_mem.delete(record);
            record_fresh[record] = 1;
          end
          open_count[record] = open_count.exists(record) ? open_count[record] + 1 : 1;
          reply = '{RECORD_OK, $urandom_range(0, 31), 0, '0, 1, now + $urandom_range(2, 8)};
          replies.push_back(reply);
        end
        RECORD_READ: begin
          longint unsigned due;
          int unsigned fail_beat;
          bit inject;
          if (!record_fresh.exists(record)) begin
            fail($sformatf("record %0d read before it was written since reset", record));
          end
          inject = read_error_armed;
          read_error_armed = 0;
          fail_beat = $urandom_range(vif.record_beat, vif.record_last);
          due = now + $urandom_range(3, 20);
          record_reads++;
          for (int unsigned b = vif.record_beat; b <= vif.record_last; b++) begin
            record_reply_t reply;
            reply.status = RECORD_OK;
            reply.slot = 0;
            reply.beat = b;
            reply.data = (record_mem.exists(record) && record_mem[record].exists(b)) ?
                record_mem[record][b] : '0;
            reply.last = b == vif.record_last;
            reply.due = due + (b - vif.record_beat) + (chance(10) ? 2 : 0);
            if (inject && (b == fail_beat)) begin
              reply.status = RECORD_HOST_ERROR;
              reply.last   = 1;
              replies.push_back(reply);
              break;
            end
            replies.push_back(reply);
          end
        end
        RECORD_WRITE: begin
          record_reply_t reply;
          if (vif.record_strobe != '1) fail("record write with a partial strobe");
          record_mem[record][vif.record_beat] = vif.record_data;
          if (!record_fresh.exists(record))
            fail($sformatf("record %0d written before it was opened new", record));
          record_writes++;
          reply = '{RECORD_OK, 0, vif.record_beat, '0, 1, now + $urandom_range(2, 6)};
          replies.push_back(reply);
        end
        default: begin
          record_reply_t reply;
          open_count[record]--;
          bound_refused = 0;
          reply = '{RECORD_OK, 0, 0, '0, 1, now + $urandom_range(2, 6)};
          replies.push_back(reply);
        end
      endcase
    endfunction

    // drain port: reads answered three cycles later, writes applied at once
    function void sample_drain();
      int unsigned key;
      if (!(vif.drain_valid && vif.drain_ready)) return;
      key = int'(vif.drain_req.addr[DIRECT_ROOT_W+ROOT_BITS-1:0]);
      if (vif.drain_req.memory != SLOT_MEM_DIRECT) fail("drain request to another memory");
      if (vif.drain_req.write) begin
        if (vif.drain_req.wmask[0] != 1'b1) fail("drain write without its entry");
        direct_mem[key] = vif.drain_req.wdata[DIRECT_ENTRY_W-1:0];
        direct_poison[key] = vif.drain_req.poison[0];
        drain_writes++;
      end else begin
        drain_reply_t reply;
        reply.tag = int'(vif.drain_req.tag);
        reply.error = drain_inject.exists(key) || (direct_poison.exists(key) && direct_poison[key]);
        reply.data = direct_mem.exists(key) ? direct_mem[key] : '0;
        if (reply.error) begin
          reply.data = '1;
          drain_inject.delete(key);
          ecc_expected[key] = 1;
        end
        reply.due = now + 3;
        drain_replies.push_back(reply);
        drain_reads++;
      end
    endfunction

    function void sample_scheduler();
      // node writes
      if (vif.node_valid && vif.node_ready) begin
        slot_request_t request;
        request = vif.node_req;
        node_writes++;
        if (!request.write) fail("read on the node port");
        case (request.memory)
          SLOT_MEM_DESCRIPTOR: begin
            int unsigned vrf;
            bit family;
            bit which_bank;
            which_bank = request.addr[VRF_W+1];
            vrf = int'(request.addr[VRF_W:1]);
            family = request.addr[0];
            vrfs[vrf] = 1;
            if (which_bank == bank_of(vrf))
              fail($sformatf("descriptor of vrf %0d written into its active bank", vrf));
            if (request.poison[0]) fail("descriptor written poisoned");
            descriptor_mem[int'(request.addr[VRF_W+1:0])] = descriptor_t'(request.wdata[DESCRIPTOR_W-1:0]);
            descriptor_written[vrf] = written_of(vrf) | (2'b01 << family);
          end
          SLOT_MEM_ROOT_RUN: begin
            int unsigned line;
            line = int'(request.addr);
            if (line >= TB_RUN_LINES) fail($sformatf("root run line %0d out of range", line));
            if (!run_mem.exists(line)) run_mem[line] = '0;
            if (!run_written.exists(line)) run_written[line] = '0;
            for (int unsigned q = 0; q < 4; q++) begin
              if (request.wmask[q]) begin
                run_mem[line][q*ROOT_RUN_QUARTER_W+:ROOT_RUN_QUARTER_W] =
                    request.wdata[q*ROOT_RUN_QUARTER_W+:ROOT_RUN_QUARTER_W];
                run_written[line][q] = 1'b1;
              end
            end
            if (request.poison[3:0] != '0) fail("root run line written poisoned");
          end
          SLOT_MEM_ROOT_FENCE: begin
            int unsigned line;
            line = int'(request.addr);
            if (line >= TB_FENCE_LINES) fail($sformatf("root fence line %0d out of range", line));
            if (request.wmask[3:0] != 4'hf) fail("partial root fence write");
            fence_mem[line] = request.wdata[ROOT_FENCE_LINE_W-1:0];
            fence_written[line] = 1'b1;
          end
          default: fail($sformatf("node write to memory %s", request.memory.name()));
        endcase
      end

      // flip requests: every write of the flip was accepted before it
      if (vif.flip_req_valid && vif.flip_req_ready) begin
        int unsigned vrf;
        flip_event_t flip;
        vrf = vif.flip_req_vrf;
        if (!(flip_allowed.exists(vrf) && flip_allowed[vrf])) begin
          fail($sformatf("flip of vrf %0d while it holds a staged transaction", vrf));
        end
        if (ready_of(vrf) != 2'b11) begin
          fail($sformatf("flip of vrf %0d with descriptors %b current", vrf, ready_of(vrf)));
        end
        for (int unsigned f = 0; f < 2; f++) begin
          int unsigned address;
          address = descriptor_address(vrf, f[0], !bank_of(vrf));
          if (descriptor_mem.exists(
                  address
              ) && descriptor_mem[address].root_valid && !node_written(
                  descriptor_mem[address].root
              )) begin
            fail($sformatf("flip of vrf %0d before its family %0d root lines were written", vrf, f
                 ));
          end
        end
        if (flip_queue.size() != 0) overlapped_flips++;
        flip.vrf = vrf;
        flip.due = now + $urandom_range(flip_delay_min, flip_delay_max);
        flip_queue.push_back(flip);
      end

      // flips leave the scheduler
      if (vif.flip_valid) begin
        int unsigned vrf;
        vrf = vif.flip_vrf;
        bank[vrf] = !bank_of(vrf);
        descriptor_written[vrf] = 2'b00;
        flips[vrf] = flips_of(vrf) + 1;
      end
    endfunction

    function void sample_allocator();
      bit reach[ROOT_CLASSES][int unsigned];

      // Reservations, answered in the next cycle. A run-list record is open at a reservation
      // only when the bound was refused for capacity since the last close.
      if (vif.reserve_valid && vif.reserve_ready) begin
        bit fits;
        bit covers;
        bit list_open;
        fits = 1;
        covers = 1;
        list_open = 0;
        foreach (open_count[r]) begin
          if ((open_count[r] != 0) && !rebuild_record.exists(r)) begin
            list_open = 1;
            if (!bound_refused) fail($sformatf("reservation while run-list record %0d is open", r));
          end
        end
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          int unsigned count;
          count = vif.reserve_count[c];
          if ((c < ROOT_CLASS_BASE) || (c >= ROOT_CLASS_BASE + ROOT_CLASSES)) begin
            if (count != 0) fail($sformatf("reservation of class %0d", c));
          end else begin
            int unsigned spare;
            int unsigned later;
            spare = free_list[c-ROOT_CLASS_BASE].size() - reserved[c-ROOT_CLASS_BASE];
            later = 0;
            foreach (deferred[i]) if (deferred[i].class_index == c - ROOT_CLASS_BASE) later++;
            if (count > spare) fits = 0;
            if (count > spare + later) covers = 0;
          end
        end
        // An allocator that serves another requester first answers wait now and then, and a
        // bound is sometimes refused as if one of its classes were exhausted.
        if (fits && chance(wait_percent)) fits = 0;
        if (!list_open && chance(refuse_percent)) begin
          fits   = 0;
          covers = 0;
          bounds_refused++;
        end
        if (list_open && (exact_refuse_percent != 0) && chance(exact_refuse_percent)) begin
          fits   = 0;
          covers = 0;
        end
        if (list_open && !covers) refuse_members();
        if (fits) begin
          for (int unsigned c = 0; c < ROOT_CLASSES; c++) begin
            reserved[c] += vif.reserve_count[ROOT_CLASS_BASE+c];
          end
        end
        answer_granted = fits;
        answer_wait = !fits && covers;
        answer_capacity = !covers;
        if (!covers) bound_refused = 1;
        if (!fits && covers) reserve_waits++;
      end

      // units of a reservation given back
      if (vif.return_valid) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          int unsigned count;
          count = vif.return_count[c];
          if ((c < ROOT_CLASS_BASE) || (c >= ROOT_CLASS_BASE + ROOT_CLASSES)) begin
            if (count != 0) fail($sformatf("return of class %0d", c));
          end else if (count > reserved[c-ROOT_CLASS_BASE]) begin
            fail($sformatf(
                 "return of %0d units of class %0d, %0d reserved",
                 count,
                 c,
                 reserved[c-ROOT_CLASS_BASE]
                 ));
          end else begin
            reserved[c-ROOT_CLASS_BASE] -= count;
            returned_units += count;
          end
        end
      end

      // allocation
      for (int unsigned c = 0; c < ROOT_CLASSES; c++) begin
        if (vif.alloc[ROOT_CLASS_BASE+c]) begin
          int unsigned unit;
          if (!vif.unit_valid[ROOT_CLASS_BASE+c]) fail("allocation without an offer");
          unit = free_list[c].pop_front();
          reserved[c]--;
          if (allocated[c].exists(unit))
            fail($sformatf("class %0d unit %0d allocated twice", c, unit));
          allocated[c][unit] = 1;
          forget_unit(c, unit);
        end
      end
      if ((vif.alloc & ~(((NUM_CLASSES)'(1) << ROOT_CLASS_BASE + ROOT_CLASSES) -
                         ((NUM_CLASSES)'(1) << ROOT_CLASS_BASE))) != '0) begin
        fail("allocation outside the root classes");
      end

      // frees
      if (vif.free_valid && vif.free_ready) begin
        int unsigned c;
        int unsigned unit;
        c = int'(vif.free_class) - ROOT_CLASS_BASE;
        unit = vif.free_unit;
        if (c >= ROOT_CLASSES) begin
          fail($sformatf("free of class %0d", vif.free_class));
          return;
        end
        if (!allocated[c].exists(unit))
          fail($sformatf("free of class %0d unit %0d, not allocated", c, unit));
        allocated[c].delete(unit);
        reachable(!vif.free_deferred, reach);
        if (reach[c].exists(unit)) begin
          fail($sformatf(
               "free of class %0d unit %0d while %s reaches it",
               c,
               unit,
               vif.free_deferred ? "an active root" : "a root"
               ));
        end
        if (engine_owner.exists(c * 65536 + unit)) begin
          int unsigned vrf;
          vrf = engine_owner[c*65536+unit];
          if (flips_of(vrf) == engine_flips[c*65536+unit]) begin
            fail($sformatf("chain unit of vrf %0d freed before the commit flip", vrf));
          end
          if (!vif.free_deferred) fail("chain unit freed without deferral");
          engine_owner.delete(c * 65536 + unit);
        end
        if (vif.free_deferred) begin
          deferred_t entry;
          entry = '{c, unit, now + $urandom_range(8, 60)};
          deferred.push_back(entry);
          deferred_frees++;
        end else begin
          free_list[c].push_back(unit);
          immediate_frees++;
        end
      end
    endfunction

    // An exact reservation refused for capacity ends its job without effect. The job's members
    // are the edits of the open list's table taken and not yet answered, because an edit of a
    // vrf with a flip outstanding is not taken and a folded edit joins only the building job.
    function void refuse_members();
      int unsigned key;
      bit found;
      found = 0;
      foreach (open_count[r]) begin
        if ((open_count[r] != 0) && !rebuild_record.exists(r)) begin
          key   = (r - RUN_LIST_RECORD_BASE) % NUM_DESCRIPTORS;
          found = 1;
        end
      end
      if (!found) return;
      exact_refusals++;
      refused_members = 0;
      if (edit_taken && (edit_item.vrf == VRF_W'(key >> 1)) && (edit_item.family == key[0])) begin
        edit_refused = 1;
        refused_members++;
      end
      foreach (queued_vrf[c]) begin
        if ((queued_vrf[c] == key >> 1) && (queued_family[c] == key[0])) begin
          queued_refused[c] = 1;
          refused_members++;
        end
      end
    endfunction

    // a newly allocated unit's lines hold nothing written for it yet
    function void forget_unit(int unsigned c, int unsigned unit);
      case (c)
        0: if (run_written.exists(unit / 4)) run_written[unit/4][unit%4] = 1'b0;
        1: begin
          if (run_written.exists(unit / 4)) begin
            run_written[unit/4][unit%4]   = 1'b0;
            run_written[unit/4][unit%4+1] = 1'b0;
          end
        end
        2: run_written[unit/4] = '0;
        default: fence_written[unit] = 1'b0;
      endcase
    endfunction

    // a unit taken by the change engine, handed over on a chain later
    function unit_ref_t engine_unit(int unsigned vrf);
      unit_ref_t unit;
      unit.class_index = 2;
      unit.unit = free_list[2].pop_front();
      allocated[2][unit.unit] = 1;
      engine_owner[2*65536+unit.unit] = vrf;
      engine_flips[2*65536+unit.unit] = flips_of(vrf);
      return unit;
    endfunction

    // at rest, every allocated unit is reachable from an active root, and no other
    function void check_conservation();
      bit reach[ROOT_CLASSES][int unsigned];
      reachable(0, reach);
      for (int unsigned c = 0; c < ROOT_CLASSES; c++) begin
        int unsigned total;
        foreach (allocated[c][u]) begin
          if (!reach[c].exists(u))
            fail($sformatf("class %0d unit %0d allocated but unreachable", c, u));
        end
        foreach (reach[c][u]) begin
          if (!allocated[c].exists(u))
            fail($sformatf("class %0d unit %0d reachable but not allocated", c, u));
        end
        total = free_list[c].size() + allocated[c].num();
        foreach (deferred[i]) if (deferred[i].class_index == c) total++;
        if (total != CLASS_CAPACITY[c]) begin
          fail($sformatf("class %0d holds %0d unit_list, capacity %0d", c, total, CLASS_CAPACITY[c]
               ));
        end
        if (reserved[c] != 0)
          fail($sformatf("class %0d keeps %0d reserved unit_list", c, reserved[c]));
      end
    endfunction
  endclass

  // test sequences with the expected tables
  class kl_rp_test;
    virtual kl_root_publisher_if vif;
    kl_rp_env env;
    kl_rp_table pending[int unsigned];
    kl_rp_table published[int unsigned];
    bit txn_open[int unsigned];
    int unsigned checks;
    int unsigned stale_kept;
    int unsigned edits_ok;
    int unsigned capacity_seen;
    bit capacity_past_limit;
    bit boundary_at_limit;
    int unsigned staged_edits;
    int unsigned exact_refuse_percent;
    int unsigned retries_seen;
    int unsigned retried_applied;
    int unsigned refused_capacity;

    function new(virtual kl_root_publisher_if vif);
      this.vif = vif;
      env = new(vif);
    endfunction

    function kl_rp_table table_of(bit latest, int unsigned key);
      if (latest) begin
        if (!pending.exists(key)) pending[key] = new();
        return pending[key];
      end
      if (!published.exists(key)) published[key] = new();
      return published[key];
    endfunction

    task automatic idle_cycles(int unsigned count);
      repeat (count) env.cycle();
    endtask

    task automatic reset();
      vif.rst_n = 1'b0;
      env.clear(1);
      repeat (3) env.cycle();
      vif.rst_n = 1'b1;
      env.cycle();
      pending.delete();
      published.delete();
      txn_open.delete();
    endtask

    // expected content of one family against the descriptor and root in one bank
    function void check_table(int unsigned vrf, bit family, bit which_bank, kl_rp_table expected,
                              string what);
      int unsigned address;
      descriptor_t descriptor;
      run_t want[$];
      root_entry_t got[$];
      string problem;
      checks++;
      address = env.descriptor_address(vrf, family, which_bank);
      if (!env.descriptor_mem.exists(address)) begin
        if (expected.enabled || !expected.empty()) begin
          env.fail($sformatf("%s: vrf %0d family %0d has no descriptor", what, vrf, family));
        end
        return;
      end
      descriptor = env.descriptor_mem[address];
      if ((descriptor.valid != expected.enabled) || (descriptor.miss_action != expected.miss) ||
          (descriptor.default_valid != expected.default_valid) || (expected.default_valid &&
          (descriptor.default_result != expected.default_result)) ||
          (descriptor.direct != expected.direct)) begin
        env.fail($sformatf("%s: vrf %0d family %0d descriptor %p", what, vrf, family, descriptor));
      end
      expected.runs(want);
      if ((want.size() == 1) && (want[0].outcome == '0)) begin
        if (descriptor.root_valid)
          env.fail($sformatf(
                   "%s: vrf %0d family %0d keeps a root for an empty list", what, vrf, family));
        return;
      end
      if (!descriptor.root_valid) begin
        env.fail(
            $sformatf(
            "%s: vrf %0d family %0d has no root, %0d runs expected", what, vrf, family, want.size()
            ));
        return;
      end
      if (!env.node_runs(descriptor.root, got, problem)) begin
        env.fail($sformatf("%s: vrf %0d family %0d: %s", what, vrf, family, problem));
        return;
      end
      if (got.size() != want.size()) begin
        env.fail($sformatf(
                 "%s: vrf %0d family %0d has %0d runs, %0d expected",
                 what,
                 vrf,
                 family,
                 got.size(),
                 want.size()
                 ));
        return;
      end
      foreach (got[i]) begin
        outcome_t outcome;
        outcome = '0;
        if ((got[i].kind != ROOT_OVERRIDE) || (got[i].scope_length != ROOT_LENGTH_W'(ROOT_BITS))) begin
          env.fail($sformatf("%s: run %0d is not an override of scope 16", what, i));
          return;
        end
        outcome.leaf_valid = got[i].leaf_valid;
        if (got[i].leaf_valid) begin
          outcome.result = got[i].leaf_result;
          outcome.length = got[i].leaf_length;
        end
        if (got[i].child_mode == CHILD_REPLACE) begin
          outcome.child_valid = 1'b1;
          outcome.child = got[i].child;
        end else if (got[i].child_mode != CHILD_CLEAR) begin
          env.fail($sformatf("%s: run %0d has child mode %s", what, i, got[i].child_mode.name()));
        end
        if ((got[i].boundary != ROOT_BITS'(want[i].boundary)) || (outcome != want[i].outcome)) begin
          env.fail($sformatf(
                   "%s: vrf %0d family %0d run %0d is %04x %p, expected %04x %p",
                   what,
                   vrf,
                   family,
                   i,
                   got[i].boundary,
                   outcome,
                   want[i].boundary,
                   want[i].outcome
                   ));
          return;
        end
      end
    endfunction

    function void check_active(int unsigned vrf, string what);
      for (int unsigned f = 0; f < 2; f++) begin
        check_table(vrf, f[0], env.bank_of(vrf), table_of(0, vrf * 2 + f), what);
      end
    endfunction

    function void check_pending(int unsigned vrf, string what);
      for (int unsigned f = 0; f < 2; f++) begin
        check_table(vrf, f[0], !env.bank_of(vrf), table_of(1, vrf * 2 + f), what);
      end
    endfunction

    task automatic wait_flag(ref bit flag, input string what);
      int unsigned waited;
      waited = 0;
      while (!flag && (waited < WAIT_LIMIT)) begin
        env.cycle();
        waited++;
      end
      if (!flag) env.fail($sformatf("%s: no completion within %0d cycles", what, WAIT_LIMIT));
    endtask

    // an edit as a change context presents it, checked against the flips it caused
    task automatic edit(root_edit_t item, output status_e status);
      int unsigned flips_before;
      flips_before = env.flips_of(item.vrf);
      env.flip_allowed[item.vrf] = !item.staged;
      env.edit_item = item;
      env.edit_pending = 1;
      env.edit_finished = 0;
      wait_flag(env.edit_finished, "edit");
      status = env.edit_result;
      if (status == STATUS_OK) begin
        if (item.staged) begin
          if (env.flips_of(item.vrf) != flips_before) env.fail("staged edit flipped");
          if (env.ready_of(item.vrf) != 2'b11)
            env.fail("staged edit done before its descriptors were written");
        end else if (env.flips_of(item.vrf) != flips_before + 1) begin
          env.fail($sformatf("edit done after %0d flips", env.flips_of(item.vrf) - flips_before));
        end
      end else if (env.flips_of(item.vrf) != flips_before) begin
        env.fail("failed edit flipped");
      end
    endtask

    task automatic control(control_t item, output status_e status);
      int unsigned flips_before;
      flips_before = env.flips_of(item.vrf);
      env.flip_allowed[item.vrf] = 1;
      env.control_item = item;
      env.control_pending = 1;
      env.control_finished = 0;
      wait_flag(env.control_finished, "control");
      status = env.control_result;
      if ((status == STATUS_OK) && (item.op != CONTROL_BEGIN)) begin
        if (env.flips_of(item.vrf) != flips_before + 1) env.fail("control done without its flip");
      end else if (env.flips_of(item.vrf) != flips_before) begin
        env.fail($sformatf("%s with status %s flipped", item.op.name(), status.name()));
      end
    endtask

    function void expect_status(status_e got, status_e want, string what);
      if (got != want)
        env.fail($sformatf("%s: status %s, expected %s", what, got.name(), want.name()));
    endfunction

    task automatic configure(int unsigned vrf, bit family, bit enable, bit direct, action_e miss,
                             status_e want, int unsigned direct_index = 0);
      control_t item;
      status_e  status;
      item = '0;
      item.op = CONTROL_CONFIGURE;
      item.vrf = VRF_W'(vrf);
      item.family = family;
      item.enable = enable;
      item.direct = direct;
      item.direct_index = DIRECT_ROOT_W'(direct_index);
      item.miss_action = miss;
      control(item, status);
      expect_status(status, want, $sformatf("configure vrf %0d family %0d", vrf, family));
      if (status == STATUS_OK) begin
        kl_rp_table t;
        t = table_of(1, vrf * 2 + family);
        t.enabled = enable;
        t.direct = direct;
        t.miss = miss;
        for (int unsigned f = 0; f < 2; f++) published[vrf*2+f] = table_of(1, vrf * 2 + f).copy();
        check_active(vrf, "configure");
      end
    endtask

    task automatic transaction(control_op_e op, int unsigned vrf, status_e want);
      control_t item;
      status_e  status;
      item = '0;
      item.op = op;
      item.vrf = VRF_W'(vrf);
      control(item, status);
      expect_status(status, want, $sformatf("%s of vrf %0d", op.name(), vrf));
      if ((status == STATUS_OK) && (op == CONTROL_BEGIN)) txn_open[vrf] = 1;
      if ((status == STATUS_OK) && (op == CONTROL_COMMIT)) begin
        txn_open[vrf] = 0;
        for (int unsigned f = 0; f < 2; f++) published[vrf*2+f] = table_of(1, vrf * 2 + f).copy();
        check_active(vrf, "commit");
      end
    endtask

    // one change of a route set, as the change context would encode it
    function root_edit_t prefix_edit(kl_rp_table t, kl_rp_table changed, int unsigned length,
                                     int unsigned value, bit remove, result_t result);
      root_edit_t item;
      item = '0;
      item.kind = EDIT_RUNS;
      item.prefix = ROOT_BITS'(value << (ROOT_BITS - length));
      item.length = ROOT_LENGTH_W'(length);
      item.scope = ROOT_LENGTH_W'(length);
      item.child_mode = CHILD_PASS;
      item.removal = remove;
      if (remove) begin
        bit valid;
        result_t covered;
        int unsigned found;
        t.covering(length, value, valid, covered, found);
        item.leaf_valid  = valid;
        item.leaf_result = valid ? covered : '0;
        item.leaf_length = ROOT_LENGTH_W'(found);
        changed.prefix[length].delete(value);
      end else begin
        item.leaf_valid = 1'b1;
        item.leaf_result = result;
        item.leaf_length = ROOT_LENGTH_W'(length);
        changed.prefix[length][value] = result;
      end
      return item;
    endfunction

    function root_edit_t child_edit(kl_rp_table changed, int unsigned key, bit set,
                                    node_ptr_t pointer, bit remove);
      root_edit_t item;
      item = '0;
      item.kind = EDIT_RUNS;
      item.removal = remove;
      item.prefix = ROOT_BITS'(key);
      item.length = ROOT_LENGTH_W'(ROOT_BITS);
      item.scope = '0;
      item.child_mode = set ? CHILD_REPLACE : CHILD_CLEAR;
      item.child = set ? pointer : '0;
      if (set) changed.child[key] = pointer;
      else changed.child.delete(key);
      return item;
    endfunction

    // apply one edit and check the outcome against the model
    task automatic apply(int unsigned vrf, bit family, root_edit_t item, kl_rp_table changed,
                         string what);
      status_e status;
      status_e want;
      int unsigned runs;
      int unsigned attempts;
      item.vrf = VRF_W'(vrf);
      item.family = family;
      item.context_index = CONTEXT_W'($urandom);
      item.staged = txn_open.exists(vrf) && txn_open[vrf];
      runs = (item.kind == EDIT_RUNS) ? changed.run_count() : 1;
      attempts = 0;
      forever begin
        env.edit_refused = 0;
        edit(item, status);
        want = STATUS_OK;
        if (runs > RUN_LIMIT) want = STATUS_CAPACITY;
        else if (env.edit_refused) want = item.removal ? STATUS_RETRY : STATUS_CAPACITY;
        expect_status(status, want, $sformatf(
                      "%s on vrf %0d family %0d (%0d runs)", what, vrf, family, runs));
        if (status != STATUS_RETRY) break;

        // a delete answered retry changed nothing, and its context sends it again after a pause
        retries_seen++;
        attempts++;
        check_active(vrf, {what, " answered retry"});
        if (item.staged) check_pending(vrf, {what, " answered retry"});
        if (attempts == RETRY_LIMIT) begin
          env.fail($sformatf("%s on vrf %0d answered retry %0d times", what, vrf, attempts));
          return;
        end
        idle_cycles($urandom_range(1, 30));
      end
      if ((attempts != 0) && (status == STATUS_OK)) retried_applied++;
      if (env.edit_refused && (status == STATUS_CAPACITY)) refused_capacity++;
      if (status == STATUS_CAPACITY) begin
        capacity_seen++;
        if (runs == RUN_LIMIT + 1) capacity_past_limit = 1;
      end
      if (status == STATUS_OK) begin
        edits_ok++;
        if (runs == RUN_LIMIT) boundary_at_limit = 1;
        pending[vrf*2+family] = changed;
        if (item.staged) begin
          staged_edits++;
          check_pending(vrf, what);
        end else begin
          for (int unsigned f = 0; f < 2; f++) published[vrf*2+f] = table_of(1, vrf * 2 + f).copy();
        end
      end
      check_active(vrf, what);
    endtask

    // a random change on one table, with prefixes crowded into the low quarter of the space
    task automatic random_edit(int unsigned vrf, bit family);
      kl_rp_table  t;
      kl_rp_table  changed;
      root_edit_t  item;
      int unsigned choice;
      t = table_of(1, vrf * 2 + family);
      changed = t.copy();
      choice = $urandom_range(0, 99);
      if (choice < 8) begin
        item = '0;
        item.kind = EDIT_DEFAULT;
        item.leaf_valid = chance(70);
        item.leaf_result = random_result();
        item.removal = !item.leaf_valid;
        changed.default_valid = item.leaf_valid;
        changed.default_result = item.leaf_result;
        apply(vrf, family, item, changed, "default route");
      end else if (choice < 25) begin
        int unsigned key;
        int unsigned keys[$];
        foreach (t.child[k]) keys.push_back(k);
        if ((keys.size() != 0) && chance(40)) begin
          key  = keys[$urandom_range(0, keys.size()-1)];
          item = child_edit(changed, key, 0, '0, 1);
        end else begin
          node_ptr_t pointer;
          key = $urandom_range(0, 16383);
          pointer = random_pointer();
          // a new pointer under a key that has one comes from an add or a delete below the /16
          item = child_edit(changed, key, 1, pointer, t.child.exists(key) && pointer[0]);
        end
        apply(vrf, family, item, changed, "stage-1 pointer");
      end else begin
        int unsigned length;
        int unsigned value;
        int unsigned present[$];
        length = chance(30) ? $urandom_range(1, 8) : $urandom_range(9, 16);
        foreach (t.prefix[length][p]) present.push_back(p);
        if ((present.size() != 0) && chance(35)) begin
          value = present[$urandom_range(0, present.size()-1)];
          item  = prefix_edit(t, changed, length, value, 1, '0);
          apply(vrf, family, item, changed, "delete");
        end else begin
          value = $urandom_range(0, 16383) >> (ROOT_BITS - length);
          if (length <= 2) value = $urandom_range(0, (1 << length) - 1);
          item = prefix_edit(t, changed, length, value, 0, random_result());
          apply(vrf, family, item, changed, "add");
        end
      end
    endtask

    // drive one table to the run limit and one step past it
    task automatic fill_to_limit(int unsigned vrf);
      kl_rp_table  t;
      int unsigned runs;
      int unsigned value;
      value = 1;
      runs  = 1;
      // isolated /16 routes, each adding two runs, up to one run below the limit
      while (runs + 2 <= RUN_LIMIT - 1) begin
        kl_rp_table changed;
        root_edit_t item;
        t = table_of(1, vrf * 2);
        changed = t.copy();
        item = prefix_edit(t, changed, 16, value, 0, random_result());
        apply(vrf, 0, item, changed, "fill");
        value += 3;
        runs = table_of(1, vrf * 2).run_count();
      end
      // a route beside an existing one adds a single run: the limit, then one past it is refused
      for (int unsigned step = 0; step < 2; step++) begin
        kl_rp_table changed;
        root_edit_t item;
        t = table_of(1, vrf * 2);
        changed = t.copy();
        value = 2 + 3 * step;
        item = prefix_edit(t, changed, 16, value, 0, random_result());
        apply(vrf, 0, item, changed, "edge of the run limit");
      end
      if (!capacity_past_limit) env.fail("the run past the limit was not refused");
      if (!boundary_at_limit) env.fail("the run at the limit was not accepted");
    endtask

    // delete every route of one table, which must leave it without a root
    task automatic clear_table(int unsigned vrf, bit family);
      kl_rp_table t;
      forever begin
        kl_rp_table changed;
        root_edit_t item;
        bit found;
        t = table_of(1, vrf * 2 + family);
        changed = t.copy();
        found = 0;
        for (int unsigned l = ROOT_BITS; l >= 1 && !found; l--) begin
          foreach (t.prefix[l][p]) begin
            item  = prefix_edit(t, changed, l, p, 1, '0);
            found = 1;
            break;
          end
        end
        if (!found) begin
          foreach (t.child[k]) begin
            item  = child_edit(changed, k, 0, '0, 1);
            found = 1;
            break;
          end
        end
        if (!found && t.default_valid) begin
          item = '0;
          item.kind = EDIT_DEFAULT;
          item.removal = 1'b1;
          changed.default_valid = 0;
          changed.default_result = '0;
          found = 1;
        end
        if (!found) break;
        apply(vrf, family, item, changed, "clear");
      end
    endtask

    // edits queued back to back, each with its own context, and their outcomes by context
    task automatic queued_edits(root_edit_t items[$]);
      int unsigned waited;
      foreach (items[i]) begin
        env.flip_allowed[items[i].vrf] = 1;
        env.queued_result.delete(items[i].context_index);
        env.edit_queue.push_back(items[i]);
      end
      waited = 0;
      while (((env.edit_queue.size() != 0) || (env.queued_vrf.num() != 0)) &&
             (waited < WAIT_LIMIT)) begin
        env.cycle();
        waited++;
      end
      foreach (items[i]) begin
        if (!env.queued_result.exists(items[i].context_index))
          env.fail($sformatf("queued edit of context %0d never done", items[i].context_index));
      end
    endtask

    // Three edits of one table queued together are published by one flip, and every one reports
    // after it. An edit of another vrf starts while the first vrf's flip is held in the scheduler.
    task automatic grouped_edits(int unsigned vrf, int unsigned other);
      kl_rp_table t;
      kl_rp_table changed;
      root_edit_t items[$];
      int unsigned flips_before;
      int unsigned overlapped_before;
      configure(vrf, 0, 1, 0, ACTION_DROP, STATUS_OK);
      configure(other, 0, 1, 0, ACTION_DROP, STATUS_OK);
      settle();

      t = table_of(1, vrf * 2);
      changed = t.copy();
      for (int unsigned n = 0; n < 3; n++) begin
        root_edit_t item;
        item = prefix_edit(t, changed, 12 + n, 1 + 5 * n, 0, random_result());
        item.vrf = VRF_W'(vrf);
        item.family = 1'b0;
        item.staged = 1'b0;
        item.context_index = CONTEXT_W'(n);
        items.push_back(item);
      end
      flips_before = env.flips_of(vrf);
      queued_edits(items);
      foreach (items[i]) begin
        expect_status(env.queued_result[items[i].context_index], STATUS_OK, "folded edit");
        if (env.queued_flips[items[i].context_index] != flips_before + 1)
          env.fail($sformatf(
                   "folded edit %0d done after %0d flips",
                   i,
                   env.queued_flips[items[i].context_index] - flips_before
                   ));
      end
      if (env.flips_of(vrf) != flips_before + 1)
        env.fail($sformatf("three folded edits took %0d flips", env.flips_of(vrf) - flips_before));
      pending[vrf*2]   = changed;
      published[vrf*2] = changed.copy();
      check_active(vrf, "folded edits");
      settle();

      // flips held long enough for the second job to reach its own flip request
      env.flip_delay_min = 400;
      env.flip_delay_max = 400;
      overlapped_before  = env.overlapped_flips;
      items.delete();
      for (int unsigned i = 0; i < 2; i++) begin
        root_edit_t  item;
        int unsigned v;
        v = i ? other : vrf;
        t = table_of(1, v * 2);
        changed = t.copy();
        item = prefix_edit(t, changed, 14, 40 + i, 0, random_result());
        item.vrf = VRF_W'(v);
        item.family = 1'b0;
        item.staged = 1'b0;
        item.context_index = CONTEXT_W'(4 + i);
        items.push_back(item);
        pending[v*2] = changed;
      end
      queued_edits(items);
      env.flip_delay_min = 2;
      env.flip_delay_max = 24;
      foreach (items[i]) begin
        expect_status(env.queued_result[items[i].context_index], STATUS_OK, "overlapped edit");
      end
      if (env.overlapped_flips == overlapped_before)
        env.fail("the second vrf's flip was requested only after the first flip");
      for (int unsigned i = 0; i < 2; i++) begin
        int unsigned v;
        v = i ? other : vrf;
        published[v*2] = pending[v*2].copy();
        check_active(v, "overlapped edits");
      end
      settle();
      env.check_conservation();
    endtask

    // Commits of two vrfs queued together, each with staged edits and engine units on its chain.
    // The second commit must reach its flip request while the first flip is held in the
    // scheduler, and both chains must be freed after their own flips.
    task automatic queued_commits(int unsigned vrf, int unsigned other);
      int unsigned vrf_pair[2];
      int unsigned flips_before[2];
      int unsigned overlapped_before;
      int unsigned waited;
      vrf_pair = '{vrf, other};
      foreach (vrf_pair[i]) begin
        configure(vrf_pair[i], 0, 1, 0, ACTION_DROP, STATUS_OK);
        configure(vrf_pair[i], 1, 1, 0, ACTION_PUNT, STATUS_OK);
        transaction(CONTROL_BEGIN, vrf_pair[i], STATUS_OK);
        for (int unsigned n = 0; n < 6; n++) begin
          random_edit(vrf_pair[i], chance(40));
          if (chance(60)) begin
            unit_ref_t unit;
            chain_entry_t entry;
            unit = env.engine_unit(vrf_pair[i]);
            entry.vrf = VRF_W'(vrf_pair[i]);
            entry.unit_class = CLASS_W'(ROOT_CLASS_BASE + unit.class_index);
            entry.unit = UNIT_W'(unit.unit);
            env.chain_items.push_back(entry);
          end
        end
      end
      settle();

      env.flip_delay_min = 400;
      env.flip_delay_max = 400;
      overlapped_before  = env.overlapped_flips;
      env.queued_control_result.delete();
      env.queued_control_flips.delete();
      foreach (vrf_pair[i]) begin
        control_t item;
        item = '0;
        item.op = CONTROL_COMMIT;
        item.vrf = VRF_W'(vrf_pair[i]);
        flips_before[i] = env.flips_of(vrf_pair[i]);
        env.flip_allowed[vrf_pair[i]] = 1;
        env.control_queue.push_back(item);
      end
      waited = 0;
      while ((env.queued_control_result.size() < 2) && (waited < WAIT_LIMIT)) begin
        env.cycle();
        waited++;
      end
      env.flip_delay_min = 2;
      env.flip_delay_max = 24;
      if (env.queued_control_result.size() != 2) begin
        env.fail($sformatf("%0d of two queued commits done", env.queued_control_result.size()));
        return;
      end
      foreach (vrf_pair[i]) begin
        expect_status(env.queued_control_result[i], STATUS_OK, "queued commit");
        if (env.queued_control_flips[i] != flips_before[i] + 1)
          env.fail($sformatf(
                   "queued commit of vrf %0d done after %0d flips",
                   vrf_pair[i],
                   env.queued_control_flips[i] - flips_before[i]
                   ));
        txn_open[vrf_pair[i]] = 0;
        for (int unsigned f = 0; f < 2; f++) begin
          published[vrf_pair[i]*2+f] = table_of(1, vrf_pair[i] * 2 + f).copy();
        end
        check_active(vrf_pair[i], "queued commit");
      end
      if (env.overlapped_flips == overlapped_before)
        env.fail("the second commit's flip was requested only after the first flip");
      settle();
      if (env.engine_owner.num() != 0)
        env.fail($sformatf("%0d chain units never freed", env.engine_owner.num()));
      env.check_conservation();
      foreach (vrf_pair[i]) transaction(CONTROL_BEGIN, vrf_pair[i], STATUS_OK);
      foreach (vrf_pair[i]) transaction(CONTROL_COMMIT, vrf_pair[i], STATUS_OK);
      settle();
      env.check_conservation();
    endtask

    // one word of a route record, laid out as the change contexts write it
    function void record_word(int unsigned record, int unsigned word, bit [31:0] value);
      bit [BEAT_DATA_W-1:0] data;
      int unsigned beat;
      beat = word / 4;
      data = (env.record_mem.exists(record) && env.record_mem[record].exists(beat)) ?
          env.record_mem[record][beat] : '0;
      data[32*(word%4)+:32] = value;
      env.record_mem[record][beat] = data;
      env.record_fresh[record] = 1;
      env.rebuild_record[record] = 1;
    endfunction

    // the top record and /8 sub-records of a table, from the model
    function void write_records(int unsigned vrf, bit family, kl_rp_table m);
      int unsigned top;
      bit used[int unsigned];
      top = TOP_RECORD_BASE + vrf * 2 + family;
      env.record_mem.delete(top);
      for (int unsigned b = 0; b < 256; b++) env.record_mem.delete(FIRST_ALLOC_RECORD + b);
      record_word(top, 0, '0);
      for (int unsigned l = 1; l <= ROOT_BITS; l++) begin
        foreach (m.prefix[l][p]) begin
          position_word_t word;
          word = '0;
          word.present = 1'b1;
          word.result = m.prefix[l][p];
          if (l <= 8) begin
            record_word(top, (1 << l) + p, word);
          end else begin
            int unsigned b0;
            b0 = p >> (l - 8);
            used[b0] = 1;
            record_word(FIRST_ALLOC_RECORD + b0, (1 << (l - 8)) + (p & ((1 << (l - 8)) - 1)), word);
          end
        end
      end
      foreach (m.child[k]) begin
        node_word_t word;
        word = '0;
        word.present = 1'b1;
        word.node = m.child[k];
        used[k>>8] = 1;
        record_word(FIRST_ALLOC_RECORD + (k >> 8), 512 + (k & 255), word);
      end
      foreach (used[b0]) begin
        record_word_t word;
        word = '0;
        word.present = 1'b1;
        word.record = RECORD_W'(FIRST_ALLOC_RECORD + b0);
        record_word(top, 768 + b0, word);
      end
    endfunction

    // the direct entry of one /16: longest prefix of length 1 to 16 and the stage-1 pointer
    function direct_entry_t expected_entry(kl_rp_table m, int unsigned key);
      direct_entry_t entry;
      entry = '0;
      for (int l = ROOT_BITS; l >= 1; l--) begin
        if (m.prefix[l].exists(key >> (ROOT_BITS - l))) begin
          entry.leaf_valid  = 1'b1;
          entry.leaf_result = m.prefix[l][key>>(ROOT_BITS-l)];
          entry.leaf_length = ROOT_LENGTH_W'(l);
          break;
        end
      end
      if (m.child.exists(key)) begin
        entry.child_valid = 1'b1;
        entry.child = m.child[key];
      end
      return entry;
    endfunction

    // A direct overlay grows past the drain threshold with errors injected into seven entries of
    // its drain, among them one under a /8 only and one under a /16 with a stage-1 pointer. All
    // must come back rebuilt from the records and unpoisoned, and every drained entry must match
    // the model.
    task automatic drain_rebuild();
      int unsigned vrf;
      int unsigned root_key;
      int unsigned inject_keys[$];
      kl_rp_table m;
      root_edit_t items[$];
      status_e status;
      bit drained;
      int unsigned key;
      int unsigned rebuilt;
      vrf = 50;
      // more entries than the rebuild list holds, so the drain takes a second pass
      inject_keys = '{16'h2042, 16'h4000, 16'h2001, 16'h20fe, 16'h4005, 16'h2850, 16'h500a};
      configure(vrf, 0, 1, 1, ACTION_DROP, STATUS_OK);
      m = new();
      m.enabled = 1;
      m.direct = 1;
      items.push_back(prefix_edit(m, m, 8, 8'h20, 0, random_result()));
      items.push_back(prefix_edit(m, m, 12, 12'h400, 0, random_result()));
      items.push_back(prefix_edit(m, m, 16, 16'h4000, 0, random_result()));
      items.push_back(child_edit(m, 16'h4000, 1, random_pointer(), 0));
      items.push_back(prefix_edit(m, m, 10, 10'h0a1, 0, random_result()));
      for (int unsigned i = 0; i < 90; i++) begin
        items.push_back(prefix_edit(m, m, 16, 16'h5000 + 2 * i, 0, random_result()));
      end
      // the model now holds every edit, so it is rebuilt one edit at a time below
      m = new();
      m.enabled = 1;
      m.direct = 1;
      foreach (inject_keys[i]) env.drain_inject[inject_keys[i]] = 1;
      drained = 0;
      foreach (items[i]) begin
        root_edit_t item;
        if (drained) break;
        item = items[i];
        item.vrf = VRF_W'(vrf);
        item.family = 1'b0;
        item.context_index = CONTEXT_W'($urandom);
        item.staged = 1'b0;
        edit(item, status);
        expect_status(status, STATUS_OK, $sformatf("direct edit %0d", i));
        if (item.child_mode == CHILD_REPLACE) begin
          m.child[item.prefix] = item.child;
        end else begin
          m.prefix[item.length][item.prefix>>(ROOT_BITS-item.length)] = item.leaf_result;
        end
        write_records(vrf, 0, m);
        idle_cycles(8);
        settle();
        drained = env.drain_reads != 0;
      end
      if (!drained) env.fail("the direct overlay never drained");
      if (env.drain_inject.num() != 0) env.fail("an injected entry was never drained");
      if (env.ecc_expected.num() != 0) env.fail("an injected error was never reported");
      root_key = 0;
      rebuilt  = 0;
      foreach (inject_keys[i]) begin
        key = (root_key << ROOT_BITS) | inject_keys[i];
        if (!env.direct_mem.exists(key) || env.direct_poison[key]) begin
          env.fail($sformatf("direct entry %04x not rebuilt", inject_keys[i]));
        end else begin
          rebuilt++;
        end
      end
      foreach (env.direct_mem[k]) begin
        direct_entry_t want;
        want = expected_entry(m, k & (VALUES - 1));
        checks++;
        if (env.direct_poison[k] || (direct_entry_t'(env.direct_mem[k]) != want)) begin
          env.fail($sformatf(
                   "direct entry %04x is %p poison %0d, expected %p",
                   k,
                   direct_entry_t'(env.direct_mem[k]),
                   env.direct_poison[k],
                   want
                   ));
        end
      end
      if (env.descriptor_mem[env.descriptor_address(vrf, 0, env.bank_of(vrf))].root_valid) begin
        env.fail("the drained overlay is still the active root");
      end
      env.check_conservation();
      $display("root publisher: drain of %0d entries, %0d written, %0d rebuilt from the records",
               env.drain_reads, env.drain_writes, rebuilt);
    endtask

    // /16 edits of one direct table, one at a time, until its overlay drains
    task automatic edit_until_drain(int unsigned vrf, kl_rp_table m, int unsigned first,
                                    ref int unsigned next, input string what);
      int unsigned reads_before;
      status_e status;
      reads_before = env.drain_reads;
      while ((env.drain_reads == reads_before) && (next < first + 400)) begin
        root_edit_t item;
        item = prefix_edit(m, m, 16, next, 0, random_result());
        item.vrf = VRF_W'(vrf);
        item.family = 1'b0;
        item.context_index = CONTEXT_W'(1 + $urandom_range(0, CONTEXTS - 2));
        item.staged = 1'b0;
        edit(item, status);
        expect_status(status, STATUS_OK, what);
        m.prefix[16][next] = item.leaf_result;
        write_records(vrf, 0, m);
        next += 2;
        idle_cycles(8);
        settle();
      end
      if (env.drain_reads == reads_before)
        env.fail($sformatf("%s: the overlay never drained", what));
    endtask

    // A change held in flight across two drains. The first drain empties the overlay while
    // context 0 is held, so the entry that the second drain reads uncorrectable must stay
    // poisoned. Once the context is done, a third drain rebuilds it from the records.
    task automatic drain_stale();
      int unsigned vrf;
      int unsigned key;
      int unsigned next;
      kl_rp_table m;
      root_edit_t item;
      status_e status;
      vrf = 52;
      configure(vrf, 0, 1, 1, ACTION_PUNT, STATUS_OK, 1);
      m = new();
      m.enabled = 1;
      m.direct = 1;
      m.miss = ACTION_PUNT;
      env.context_held = CONTEXTS'(1);
      next = 16'h7000;
      edit_until_drain(vrf, m, 16'h7000, next, "first drain");

      // the second drain meets an injected entry under its runs
      key = next;
      env.drain_inject[(1<<ROOT_BITS)|key] = 1;
      edit_until_drain(vrf, m, 16'h7000, next, "second drain");
      if (env.drain_inject.num() != 0) env.fail("the injected entry was never drained");
      if (!(env.direct_poison.exists(
              (1 << ROOT_BITS) | key
          ) && env.direct_poison[(1<<ROOT_BITS)|key])) begin
        env.fail($sformatf(
                 "entry %04x rebuilt while a change held across a drain was in flight", key));
      end else begin
        stale_kept++;
      end

      // a /8 over the entry puts it under a run of the third drain
      env.context_held = '0;
      item = prefix_edit(m, m, 8, key >> 8, 0, random_result());
      item.vrf = VRF_W'(vrf);
      item.family = 1'b0;
      item.context_index = CONTEXT_W'(1);
      item.staged = 1'b0;
      edit(item, status);
      expect_status(status, STATUS_OK, "/8 over the poisoned entry");
      m.prefix[8][key>>8] = item.leaf_result;
      write_records(vrf, 0, m);
      edit_until_drain(vrf, m, 16'h7000, next, "third drain");
      if (env.direct_poison[(1<<ROOT_BITS)|key]) begin
        env.fail($sformatf("entry %04x still poisoned after the held change was done", key));
      end else if (direct_entry_t'(env.direct_mem[(1<<ROOT_BITS)|key]) != expected_entry(
              m, key
          )) begin
        env.fail($sformatf(
                 "entry %04x rebuilt as %p, expected %p",
                 key,
                 direct_entry_t'(env.direct_mem[(1<<ROOT_BITS)|key]),
                 expected_entry(
                     m, key
                 )
                 ));
      end
      if (env.ecc_expected.num() != 0) env.fail("an injected error was never reported");
      env.check_conservation();
      $display("root publisher: entry %04x kept poisoned across two drains, then rebuilt", key);
    endtask

    // Root-level edits of two vrfs take both flip waiters, and a commit and a begin of two more
    // vrfs are queued behind them. The commit takes the first waiter's place and the begin
    // reports behind it, while the edit of the second vrf at the head still has its rewrite due.
    task automatic commit_then_begin(int unsigned vrf, int unsigned first, int unsigned second,
                                     int unsigned other);
      int unsigned vrf_list[4];
      int unsigned edit_vrfs[2];
      int unsigned flips_before[2];
      root_edit_t items[$];
      control_t item;
      int unsigned waited;
      vrf_list  = '{vrf, first, second, other};
      edit_vrfs = '{first, second};
      foreach (vrf_list[i]) configure(vrf_list[i], 0, 1, 0, ACTION_DROP, STATUS_OK);
      transaction(CONTROL_BEGIN, vrf, STATUS_OK);
      random_edit(vrf, 0);
      settle();

      foreach (edit_vrfs[i]) begin
        kl_rp_table t;
        kl_rp_table changed;
        root_edit_t edit_item;
        t = table_of(1, edit_vrfs[i] * 2);
        changed = t.copy();
        edit_item = prefix_edit(t, changed, 6 + i, 1 + i, 0, random_result());
        edit_item.vrf = VRF_W'(edit_vrfs[i]);
        edit_item.family = 1'b0;
        edit_item.staged = 1'b0;
        edit_item.context_index = CONTEXT_W'(8 + i);
        items.push_back(edit_item);
        pending[edit_vrfs[i]*2] = changed;
      end

      // flips held long enough for every job to be taken before the first flip comes back
      env.flip_delay_min = 400;
      env.flip_delay_max = 400;
      env.queued_control_result.delete();
      env.queued_control_flips.delete();
      foreach (items[i]) begin
        env.flip_allowed[items[i].vrf] = 1;
        env.queued_result.delete(items[i].context_index);
        env.edit_queue.push_back(items[i]);
      end
      flips_before = '{env.flips_of(vrf), env.flips_of(other)};
      env.flip_allowed[vrf] = 1;
      env.flip_allowed[other] = 1;
      item = '0;
      item.op = CONTROL_COMMIT;
      item.vrf = VRF_W'(vrf);
      env.control_queue.push_back(item);
      item.op  = CONTROL_BEGIN;
      item.vrf = VRF_W'(other);
      env.control_queue.push_back(item);
      waited = 0;
      while (((env.edit_queue.size() != 0) || (env.queued_vrf.num() != 0) ||
              (env.queued_control_result.size() < 2)) && (waited < WAIT_LIMIT)) begin
        env.cycle();
        waited++;
      end
      env.flip_delay_min = 2;
      env.flip_delay_max = 24;
      foreach (items[i]) begin
        if (!env.queued_result.exists(items[i].context_index)) begin
          env.fail($sformatf("edit of vrf %0d behind the commit never done", items[i].vrf));
        end else begin
          expect_status(env.queued_result[items[i].context_index], STATUS_OK, "edit before commit");
        end
      end
      if (env.queued_control_result.size() != 2) begin
        env.fail($sformatf(
                 "%0d of a commit and a begin done within %0d cycles",
                 env.queued_control_result.size(),
                 WAIT_LIMIT
                 ));
        return;
      end
      expect_status(env.queued_control_result[0], STATUS_OK, "commit behind two edits");
      expect_status(env.queued_control_result[1], STATUS_OK, "begin behind a commit");
      if (env.queued_control_flips[0] != flips_before[0] + 1)
        env.fail($sformatf(
                 "commit done after %0d flips", env.queued_control_flips[0] - flips_before[0]));
      if (env.queued_control_flips[1] != flips_before[1]) env.fail("begin flipped");
      txn_open[vrf]   = 0;
      txn_open[other] = 1;
      for (int unsigned i = 0; i < 3; i++) begin
        int unsigned v;
        v = (i == 0) ? vrf : edit_vrfs[i-1];
        for (int unsigned f = 0; f < 2; f++) published[v*2+f] = table_of(1, v * 2 + f).copy();
        check_active(v, "commit then begin");
      end
      transaction(CONTROL_COMMIT, other, STATUS_OK);
      settle();
      env.check_conservation();
    endtask

    // one route change of family 0 as a single edit
    task automatic route_change(int unsigned vrf, int unsigned length, int unsigned value,
                                bit remove, result_t result, string what);
      kl_rp_table t;
      kl_rp_table changed;
      t = table_of(1, vrf * 2);
      changed = t.copy();
      apply(vrf, 0, prefix_edit(t, changed, length, value, remove, result), changed, what);
    endtask

    // A group of four edits of a table one run short of the limit, folded into one job whose bound
    // and exact reservation are both refused. The two deletes answer retry. The add, and a delete
    // that splits a run of equal /16 routes under a /8 and was refused by the builder for runs
    // past the limit, answer capacity. The table is unchanged until the deletes are sent again.
    task automatic retry_group(int unsigned vrf);
      kl_rp_table t;
      kl_rp_table scratch;
      root_edit_t items[$];
      root_edit_t again[$];
      bit over_limit[$];
      int unsigned lengths[4];
      int unsigned values[4];
      bit removes[4];
      int unsigned flips_before;
      int unsigned refusals_before;
      int unsigned saved_refuse;
      result_t equal;

      // room for a /8 over three equal /16 routes and an isolated /16, back to 511 runs
      route_change(vrf, 16, 10, 1, '0, "room for the retry group");
      route_change(vrf, 16, 13, 1, '0, "room for the retry group");
      route_change(vrf, 16, 16, 1, '0, "room for the retry group");
      route_change(vrf, 8, 8'hff, 0, random_result(), "cover of the split run");
      equal = random_result();
      for (int unsigned i = 0; i < 3; i++) begin
        route_change(vrf, 16, 16'hff10 + i, 0, equal, "equal /16 under the cover");
      end
      route_change(vrf, 16, 16'h1000, 0, random_result(), "isolated /16");
      settle();
      t = table_of(1, vrf * 2);
      if (t.run_count() != RUN_LIMIT - 1) begin
        env.fail($sformatf("retry group: %0d runs before the group", t.run_count()));
        return;
      end

      // the members as the model sees them, each on the list the group left
      lengths = '{16, 16, 16, 16};
      values  = '{19, 16'h1100, 16'hff11, 22};
      removes = '{1, 0, 1, 1};
      scratch = t.copy();
      for (int unsigned n = 0; n < 4; n++) begin
        kl_rp_table trial;
        root_edit_t item;
        trial = scratch.copy();
        item = prefix_edit(t, trial, lengths[n], values[n], removes[n], random_result());
        item.vrf = VRF_W'(vrf);
        item.family = 1'b0;
        item.staged = 1'b0;
        item.context_index = CONTEXT_W'(n);
        items.push_back(item);
        over_limit.push_back(trial.run_count() > RUN_LIMIT);
        if (!over_limit[n]) scratch = trial;
      end
      if (over_limit[0] || over_limit[1] || !over_limit[2] || over_limit[3])
        env.fail($sformatf("retry group: builder refusals %p", over_limit));

      saved_refuse = env.refuse_percent;
      env.refuse_percent = 100;
      env.exact_refuse_percent = 100;
      flips_before = env.flips_of(vrf);
      refusals_before = env.exact_refusals;
      queued_edits(items);
      env.refuse_percent = saved_refuse;
      env.exact_refuse_percent = 0;
      if ((env.exact_refusals != refusals_before + 1) || (env.refused_members != 4)) begin
        env.fail($sformatf(
                 "retry group: %0d exact refusals, the last of %0d members",
                 env.exact_refusals - refusals_before,
                 env.refused_members
                 ));
      end
      if (env.flips_of(vrf) != flips_before) env.fail("retry group: refused group flipped");
      foreach (items[i]) begin
        int unsigned context_index;
        status_e want;
        context_index = items[i].context_index;
        want = STATUS_OK;
        if (over_limit[i]) want = STATUS_CAPACITY;
        else if (env.queued_refused[context_index])
          want = items[i].removal ? STATUS_RETRY : STATUS_CAPACITY;
        if (!env.queued_result.exists(context_index)) continue;
        expect_status(env.queued_result[context_index], want, $sformatf("retry member %0d", i));
        if (env.queued_result[context_index] == STATUS_RETRY) begin
          retries_seen++;
          again.push_back(items[i]);
        end else if ((env.queued_result[context_index] == STATUS_CAPACITY) && !over_limit[i]) begin
          refused_capacity++;
        end
      end
      check_active(vrf, "retry group refused");

      // the deletes answered retry, sent again after a pause
      idle_cycles($urandom_range(1, 30));
      refusals_before = env.exact_refusals;
      queued_edits(again);
      if (env.exact_refusals != refusals_before) env.fail("retry group: a resent delete refused");
      t = table_of(1, vrf * 2);
      foreach (again[i]) begin
        expect_status(env.queued_result[again[i].context_index], STATUS_OK, $sformatf(
                      "resent delete of context %0d", again[i].context_index));
        if (env.queued_result[again[i].context_index] == STATUS_OK) begin
          retried_applied++;
          t.prefix[16].delete(int'(again[i].prefix));
        end
      end
      published[vrf*2] = t.copy();
      check_active(vrf, "retry group resent");
      $display("root publisher: retry group of %0d members refused, %0d deletes sent again",
               env.refused_members, again.size());
      settle();
      env.check_conservation();
    endtask

    // exact reservations refused in the retry test, with more bounds refused to reach them
    function void refuse_exact(bit on);
      env.exact_refuse_percent = on ? exact_refuse_percent : 0;
      env.refuse_percent = (on && (exact_refuse_percent != 0)) ? 40 : 5;
    endfunction

    task automatic settle();
      int unsigned waited;
      waited = 0;
      while ((!vif.idle || vif.drain_open || (env.deferred.size() != 0) ||
              (env.chain_items.size() != 0)) && (waited < WAIT_LIMIT)) begin
        env.cycle();
        waited++;
      end
      idle_cycles(8);
    endtask

    task automatic run(int unsigned operations);
      status_e status;
      int unsigned engine_units;
      int unsigned vrf_list[4];
      vrf_list = '{1, 2, 3, 700};
      vif.edit_valid = 1'b0;
      vif.control_valid = 1'b0;
      vif.chain_valid = 1'b0;
      reset();

      // configuration of compact vrfs
      foreach (vrf_list[i]) begin
        configure(vrf_list[i], 0, 1, 0, ACTION_DROP, STATUS_OK);
        configure(vrf_list[i], 1, 1, 0, (i % 2) ? ACTION_PUNT : ACTION_DROP, STATUS_OK);
      end

      // random edits on four vrfs and both families
      refuse_exact(1);
      for (int unsigned n = 0; n < operations; n++) begin
        random_edit(vrf_list[$urandom_range(0, 3)], chance(30));
        if (chance(10)) idle_cycles($urandom_range(1, 40));
      end
      settle();
      env.check_conservation();

      // configuration rules: an empty table takes direct root 0, a full one cannot change its kind
      configure(5, 0, 1, 1, ACTION_DROP, STATUS_OK);
      configure(1, 0, 1, 1, ACTION_DROP, STATUS_BUSY);
      configure(1, 0, 0, 0, ACTION_PUNT, STATUS_OK);
      configure(1, 0, 1, 0, ACTION_DROP, STATUS_OK);

      // a transaction with staged edits, chain unit_list from the engine, and a refused configure
      transaction(CONTROL_BEGIN, 2, STATUS_OK);
      transaction(CONTROL_BEGIN, 2, STATUS_TXN_ORDER);
      engine_units = 0;
      for (int unsigned n = 0; n < 30; n++) begin
        random_edit(2, chance(40));
        if (chance(50)) begin
          unit_ref_t unit;
          chain_entry_t entry;
          unit = env.engine_unit(2);
          entry.vrf = VRF_W'(2);
          entry.unit_class = CLASS_W'(ROOT_CLASS_BASE + unit.class_index);
          entry.unit = UNIT_W'(unit.unit);
          env.chain_items.push_back(entry);
          engine_units++;
        end
      end
      configure(2, 0, 1, 0, ACTION_PUNT, STATUS_BUSY);
      idle_cycles(50);
      check_active(2, "open transaction");
      transaction(CONTROL_COMMIT, 2, STATUS_OK);
      transaction(CONTROL_COMMIT, 2, STATUS_TXN_ORDER);
      settle();
      if (env.engine_owner.num() != 0)
        env.fail($sformatf("%0d chain unit_list never freed", env.engine_owner.num()));
      env.check_conservation();

      // four open transactions at most
      transaction(CONTROL_BEGIN, 10, STATUS_OK);
      transaction(CONTROL_BEGIN, 11, STATUS_OK);
      transaction(CONTROL_BEGIN, 12, STATUS_OK);
      transaction(CONTROL_BEGIN, 3, STATUS_OK);
      transaction(CONTROL_BEGIN, 13, STATUS_BUSY);
      random_edit(3, 0);
      random_edit(3, 1);
      transaction(CONTROL_COMMIT, 10, STATUS_OK);
      transaction(CONTROL_BEGIN, 13, STATUS_OK);
      transaction(CONTROL_COMMIT, 11, STATUS_OK);
      transaction(CONTROL_COMMIT, 12, STATUS_OK);
      transaction(CONTROL_COMMIT, 13, STATUS_OK);
      transaction(CONTROL_COMMIT, 3, STATUS_OK);
      settle();
      env.check_conservation();
      refuse_exact(0);

      // a failed record read changes nothing, once the cache holds another list
      random_edit(700, 0);
      begin
        kl_rp_table t;
        kl_rp_table changed;
        root_edit_t item;
        bit reads;
        t = table_of(1, 1 * 2);
        changed = t.copy();
        item = prefix_edit(t, changed, 12, 5, 0, random_result());
        item.vrf = VRF_W'(1);
        item.family = 1'b0;
        item.staged = 1'b0;
        reads = !((t.run_count() == 1) && (t.child.num() == 0) && (t.prefix[1].num() == 0));
        env.read_error_armed = reads;
        edit(item, status);
        env.read_error_armed = 0;
        if (reads) begin
          expect_status(status, STATUS_HOST_MEMORY, "edit after a failed record read");
        end else begin
          expect_status(status, STATUS_OK, "edit of an empty list");
          pending[2]   = changed;
          published[2] = changed.copy();
        end
        check_active(1, "failed record read");
      end

      // the run limit
      configure(20, 0, 1, 0, ACTION_DROP, STATUS_OK);
      fill_to_limit(20);
      settle();
      env.check_conservation();
      if (exact_refuse_percent != 0) retry_group(20);

      // folded and overlapped publications
      grouped_edits(40, 41);
      queued_commits(42, 43);
      commit_then_begin(44, 45, 46, 47);

      // emptied tables drop their roots, and direct root 0 is still held by vrf 5
      clear_table(20, 0);
      clear_table(1, 0);
      clear_table(1, 1);
      configure(1, 0, 1, 1, ACTION_DROP, STATUS_BUSY);
      settle();
      env.check_conservation();

      // resets in the middle of jobs, with a request waiting in the first cycle after each
      for (int unsigned r = 0; r < 3; r++) begin
        kl_rp_table t;
        kl_rp_table changed;
        root_edit_t item;
        t = table_of(1, 20 * 2);
        changed = t.copy();
        item = prefix_edit(t, changed, 10, r, 0, random_result());
        item.vrf = VRF_W'(20 + r);
        env.flip_allowed[20+r] = 1;
        env.edit_item = item;
        env.edit_pending = 1;
        idle_cycles($urandom_range(1, 300));
        vif.rst_n = 1'b0;
        env.clear(1);
        pending.delete();
        published.delete();
        txn_open.delete();
        repeat (r + 1) env.cycle();
        begin
          control_t request;
          status_e status;
          kl_rp_table fresh;
          request = '0;
          request.op = CONTROL_CONFIGURE;
          request.vrf = VRF_W'(30 + r);
          request.enable = 1'b1;
          request.miss_action = ACTION_PUNT;
          env.flip_allowed[30+r] = 1;
          env.control_item = request;
          env.control_pending = 1;
          env.control_finished = 0;
          vif.rst_n = 1'b1;
          vif.control_valid = 1'b1;
          vif.control = request;
          #1;
          env.reset_checks++;
          if (vif.edit_ready || vif.control_ready || vif.chain_ready) begin
            env.fail("a request port is ready in the first cycle after reset");
          end
          wait_flag(env.control_finished, "configure after reset");
          expect_status(env.control_result, STATUS_OK, "configure after reset");
          fresh = table_of(1, (30 + r) * 2);
          fresh.enabled = 1;
          fresh.miss = ACTION_PUNT;
          published[(30+r)*2] = fresh.copy();
          check_active(30 + r, "configure after reset");
        end
        for (int unsigned n = 0; n < 20; n++) random_edit(30 + r, 0);
        settle();
        env.check_conservation();
      end

      // an overlay drain that meets uncorrectable entries, and a change in flight across drains
      drain_rebuild();
      drain_stale();

      $display("root publisher: %0d edits applied, %0d staged, %0d capacity refusals, %0d checks",
               edits_ok, staged_edits, capacity_seen, checks);
      $display("root publisher: %0d cycles checked in and after reset", env.reset_checks);
      $display(
          "root publisher: %0d reservation waits, %0d bounds refused, %0d reserved units given back",
          env.reserve_waits, env.bounds_refused, env.returned_units);
      $display(
          "root publisher: %0d record reads, %0d record writes, %0d node writes, %0d deferred and %0d immediate frees",
          env.record_reads, env.record_writes, env.node_writes, env.deferred_frees,
          env.immediate_frees);
      if (exact_refuse_percent != 0) begin
        $display(
            "root publisher: %0d exact reservations refused, %0d retries, %0d retried deletes applied, %0d other members refused",
            env.exact_refusals, retries_seen, retried_applied, refused_capacity);
        if ((retried_applied == 0) || (refused_capacity == 0))
          env.fail("refused exact reservations never led to both a retry and a capacity answer");
      end
      if (env.errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", env.errors);
    endtask
  endclass

endpackage
