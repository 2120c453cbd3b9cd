package kl_cmd_dispatch_tb_pkg;
  import kl_pkg::*;
  import kl_update_pkg::*;

  localparam int unsigned IN_FLIGHT_LIMIT = 90;
  localparam int unsigned DRAIN_LIMIT = 200_000;
  localparam int unsigned KEY_W = VRF_W + 2 + ROOT_BITS;
  // the head, the waiting set and the change offered to the engine
  localparam int unsigned HEAD_AND_WAITING = WAIT_ENTRIES + 2;
  // changes held by contexts and deletes set aside together
  localparam int unsigned IN_PROGRESS_LIMIT = 16;
  // quiet cycles the model may count beyond the design's before a sweep or a give-up, and the
  // latest a directed case accepts one
  localparam int unsigned QUIET_SLACK = 4;
  localparam int unsigned QUIET_LATE = ASIDE_QUIET + 16;
  localparam longint unsigned TICK_CYCLES = 64'(1) << ASIDE_TICK_W;
  localparam int RETRY_FOREVER = -1;

  typedef enum int {
    UNIT_NONE,
    UNIT_ENGINE,
    UNIT_PUBLISHER,
    UNIT_WRITER
  } unit_e;

  typedef enum int {
    CONTEXT_IDLE,
    CONTEXT_RUN,
    CONTEXT_TAIL
  } context_state_e;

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

  // field checks, written from the command table of the interface specification
  function automatic bit spec_bad(command_t c);
    int unsigned max_length;
    if ((c.reserved_op != 0) || (c.reserved_0 != 0) || (c.reserved_1 != 0)) return 1;
    case (c.opcode)
      OP_ROUTE_ADD, OP_ROUTE_MODIFY, OP_ROUTE_DELETE: begin
        max_length = c.family ? 128 : 32;
        if (32'(c.length) > max_length) return 1;
        for (int unsigned i = 0; i < 128 - 32'(c.length); i++) begin
          if (c.address[i]) return 1;
        end
        if ((c.opcode != OP_ROUTE_DELETE) && c.result.ecmp && (c.result.index >= 4096)) return 1;
        return 0;
      end
      OP_NEXT_HOP_WRITE: return (c.operand_lo[31:18] != 0) || (c.operand_lo[17:16] == 2'd3);
      OP_ECMP_MEMBER_REPLACE: return (c.operand_lo[31:18] != 0) || (c.operand_hi[31:16] != 0);
      OP_ECMP_WEIGHT_WRITE: return c.operand_lo[31:21] != 0;
      OP_VRF_CONFIGURE: begin
        if (c.operand_lo[31:6] != 0) return 1;
        if ((c.operand_lo[5:4] != 2'd1) && (c.operand_lo[5:4] != 2'd2)) return 1;
        if (!c.operand_lo[1] && (c.operand_lo[3:2] != 0)) return 1;
        return 0;
      end
      OP_TXN_BEGIN, OP_TXN_COMMIT: return 0;
      default: return 1;
    endcase
  endfunction

  // vrf, family, root flag and /16 of a route change
  function automatic logic [KEY_W-1:0] spec_key(command_t c);
    bit root;
    root = c.length <= 16;
    return {c.vrf, c.family, root, root ? 16'h0 : c.address[127:112]};
  endfunction

  function automatic bit is_route(opcode_e opcode);
    return (opcode == OP_ROUTE_ADD) || (opcode == OP_ROUTE_MODIFY) || (opcode == OP_ROUTE_DELETE);
  endfunction

  function automatic bit is_fence(opcode_e opcode);
    return (opcode == OP_TXN_BEGIN) || (opcode == OP_TXN_COMMIT);
  endfunction

  function automatic bit is_result(opcode_e opcode);
    return (opcode == OP_NEXT_HOP_WRITE) || (opcode == OP_ECMP_MEMBER_REPLACE) ||
        (opcode == OP_ECMP_WEIGHT_WRITE);
  endfunction

  // one command and the outcome the specification gives it
  class kl_item;
    int unsigned seq;
    command_t cmd;
    bit ecc;
    bit bad;
    bit good_route;
    unit_e unit;
    status_e unit_status;
    status_e expected;
    logic [KEY_W-1:0] key;
    bit staged;
    bit issued;
    bit unit_done;
    bit completed;
    bit accepted;
    longint unsigned accepted_edge;

    // RETRY answers before the real status, and a fixed run time
    int retry_left;
    int unsigned run_delay;

    // issues, and the aside set
    int unsigned issue_count;
    longint unsigned first_issue_edge;
    longint unsigned last_issue_edge;
    longint unsigned done_edge;
    int unsigned aside_count;
    longint unsigned first_aside_edge;
    int unsigned aside_index;
    bit due;
    bit wake_while_held;
    bit offered;
    bit given_up;
    int unsigned give_up_quiet_run;
    longint unsigned give_up_edge;
    longint unsigned completed_edge;
    status_e completed_status;
  endclass

  // sequential model of the dispatcher's vrf state
  class kl_spec_model;
    bit enabled[int unsigned];
    bit open[int unsigned];

    function void reset();
      enabled.delete();
      open.delete();
    endfunction

    function bit is_enabled(int unsigned vrf, bit family);
      int unsigned index;
      index = 2 * vrf + 32'(family);
      return enabled.exists(index) && enabled[index];
    endfunction

    function bit is_open(int unsigned vrf);
      return open.exists(vrf) && open[vrf];
    endfunction

    // decide where the command goes and what it completes with, in command order
    function void resolve(kl_item item);
      command_t c;
      c = item.cmd;
      item.unit = UNIT_NONE;
      item.bad = spec_bad(c);
      item.good_route = 0;
      item.key = spec_key(c);
      if (item.ecc) begin
        item.expected = STATUS_ECC;
      end else if (item.bad) begin
        item.expected = STATUS_BAD_COMMAND;
      end else if (is_route(c.opcode)) begin
        if (!is_enabled(32'(c.vrf), c.family)) begin
          item.expected = STATUS_BAD_COMMAND;
        end else begin
          item.good_route = 1;
          item.unit = UNIT_ENGINE;
          item.staged = is_open(32'(c.vrf));
          item.expected = item.unit_status;
        end
      end else if (is_result(c.opcode)) begin
        item.unit = UNIT_WRITER;
        item.expected = item.unit_status;
      end else if ((c.opcode == OP_TXN_BEGIN) && is_open(32'(c.vrf))) begin
        item.expected = STATUS_TXN_ORDER;
      end else if ((c.opcode == OP_TXN_COMMIT) && !is_open(32'(c.vrf))) begin
        item.expected = STATUS_TXN_ORDER;
      end else begin
        item.unit = UNIT_PUBLISHER;
        item.expected = item.unit_status;
        if (item.unit_status == STATUS_OK) begin
          case (c.opcode)
            OP_VRF_CONFIGURE: enabled[2*32'(c.vrf)+32'(c.family)] = c.operand_lo[0];
            OP_TXN_BEGIN: open[32'(c.vrf)] = 1;
            default: open[32'(c.vrf)] = 0;
          endcase
        end
      end
    endfunction
  endclass

  // command mix and generator
  class kl_generator;
    kl_spec_model spec;
    int unsigned seq;
    int unsigned vrf_pool[$];
    logic [15:0] prefix_pool[$];
    int unsigned route_percent;
    int unsigned control_percent;
    int unsigned bad_percent;
    int unsigned ecc_percent;
    int unsigned engine_fail_percent;
    int unsigned publisher_fail_percent;
    int unsigned writer_fail_percent;
    int unsigned disable_percent;

    function new();
      spec = new();
      seq = 0;
      defaults();
    endfunction

    function void defaults();
      vrf_pool = '{0, 1, 5, 1023};
      prefix_pool = '{16'h0a01, 16'h0a02, 16'hc0a8};
      route_percent = 70;
      control_percent = 12;
      bad_percent = 5;
      ecc_percent = 2;
      engine_fail_percent = 25;
      publisher_fail_percent = 10;
      writer_fail_percent = 10;
      disable_percent = 10;
    endfunction

    function int unsigned pick_vrf();
      return vrf_pool[$urandom_range(vrf_pool.size()-1)];
    endfunction

    function command_t route_command();
      command_t c;
      int unsigned max_length;
      int unsigned length;
      logic [127:0] mask;
      c = '0;
      case ($urandom_range(
          2
      ))
        0: c.opcode = OP_ROUTE_ADD;
        1: c.opcode = OP_ROUTE_MODIFY;
        default: c.opcode = OP_ROUTE_DELETE;
      endcase
      c.vrf = VRF_W'(pick_vrf());
      c.family = 1'($urandom_range(1));
      max_length = c.family ? 128 : 32;
      length = ($urandom_range(1) == 0) ? $urandom_range(16) : $urandom_range(max_length, 17);
      c.length = 8'(length);
      c.address = {$urandom(), $urandom(), $urandom(), $urandom()};
      c.address[127:112] = prefix_pool[$urandom_range(prefix_pool.size()-1)];
      mask = (length == 0) ? '0 : ~(128'(0)) << (128 - length);
      c.address = c.address & mask;
      c.result.ecmp = ($urandom_range(4) == 0);
      c.result.index = c.result.ecmp ? 16'($urandom_range(4095)) : 16'($urandom());
      return c;
    endfunction

    function command_t control_command();
      command_t c;
      c = '0;
      c.vrf = VRF_W'(pick_vrf());
      c.family = 1'($urandom_range(1));
      case ($urandom_range(
          3
      ))
        0: begin
          c.opcode = OP_VRF_CONFIGURE;
          c.operand_lo[0] = ($urandom_range(99) >= disable_percent);
          c.operand_lo[1] = 1'($urandom_range(1));
          if (c.operand_lo[1]) c.operand_lo[3:2] = 2'($urandom_range(3));
          c.operand_lo[5:4] = 2'($urandom_range(2, 1));
        end
        1, 2: c.opcode = OP_TXN_BEGIN;
        default: c.opcode = OP_TXN_COMMIT;
      endcase
      return c;
    endfunction

    function command_t result_command();
      command_t c;
      c = '0;
      c.vrf = VRF_W'($urandom());
      case ($urandom_range(
          2
      ))
        0: begin
          c.opcode = OP_NEXT_HOP_WRITE;
          c.operand_lo[15:0] = 16'($urandom());
          c.operand_lo[17:16] = 2'($urandom_range(2));
        end
        1: begin
          c.opcode = OP_ECMP_MEMBER_REPLACE;
          c.operand_lo[17:0] = 18'($urandom());
          c.operand_hi[15:0] = 16'($urandom());
        end
        default: begin
          c.opcode = OP_ECMP_WEIGHT_WRITE;
          c.operand_lo[20:0] = 21'($urandom());
          c.address = {$urandom(), $urandom(), $urandom(), $urandom()};
        end
      endcase
      return c;
    endfunction

    // one field of a good command broken
    function command_t corrupt(command_t c);
      case ($urandom_range(
          9
      ))
        0: c.reserved_op = 4'($urandom_range(15, 1));
        1: c.reserved_0 = 1'b1;
        2: c.reserved_1 = 3'($urandom_range(7, 1));
        3: c.opcode = opcode_e'(($urandom_range(1) == 0) ? 0 : $urandom_range(15, 10));
        4: begin
          if (is_route(c.opcode)) c.length = 8'($urandom_range(255, c.family ? 129 : 33));
          else c.reserved_op = 4'h1;
        end
        5: begin
          if (is_route(c.opcode) && (c.length < (c.family ? 128 : 32))) begin
            c.address[127-$urandom_range(127, 32'(c.length))] = 1'b1;
          end else begin
            c.reserved_1 = 3'h4;
          end
        end
        6: begin
          if (is_route(c.opcode) && (c.opcode != OP_ROUTE_DELETE)) begin
            c.result.ecmp  = 1'b1;
            c.result.index = 16'($urandom_range(65535, 4096));
          end else begin
            c.reserved_0 = 1'b1;
          end
        end
        7: begin
          c.opcode = OP_NEXT_HOP_WRITE;
          c.operand_lo[31:16] = 16'h0003;
        end
        8: begin
          if (c.opcode == OP_VRF_CONFIGURE) begin
            c.operand_lo[5:4] = ($urandom_range(1) == 0) ? 2'd0 : 2'd3;
          end else begin
            c.opcode = OP_ECMP_MEMBER_REPLACE;
            c.operand_hi[31:16] = 16'($urandom_range(65535, 1));
          end
        end
        default: begin
          c.opcode = OP_VRF_CONFIGURE;
          c.operand_lo = 32'h0000_001d;
        end
      endcase
      return c;
    endfunction

    function status_e unit_status(unit_e unit);
      status_e failures[$];
      int unsigned percent;
      case (unit)
        UNIT_ENGINE: begin
          percent  = engine_fail_percent;
          failures = '{STATUS_EXISTS, STATUS_NOT_FOUND, STATUS_CAPACITY, STATUS_HOST_MEMORY};
        end
        UNIT_PUBLISHER: begin
          percent  = publisher_fail_percent;
          failures = '{STATUS_BUSY, STATUS_CAPACITY};
        end
        default: begin
          percent  = writer_fail_percent;
          failures = '{STATUS_BAD_COMMAND};
        end
      endcase
      if ($urandom_range(99) >= percent) return STATUS_OK;
      return failures[$urandom_range(failures.size()-1)];
    endfunction

    function kl_item make(command_t c, bit ecc);
      kl_item item;
      item = new();
      seq++;
      item.seq = seq;
      c.tag = 16'(seq);
      item.cmd = c;
      item.ecc = ecc;
      if (is_route(c.opcode)) item.unit_status = unit_status(UNIT_ENGINE);
      else if (is_result(c.opcode)) item.unit_status = unit_status(UNIT_WRITER);
      else item.unit_status = unit_status(UNIT_PUBLISHER);
      spec.resolve(item);
      return item;
    endfunction

    function kl_item next();
      command_t c;
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < route_percent) c = route_command();
      else if (roll < route_percent + control_percent) c = control_command();
      else c = result_command();
      if ($urandom_range(99) < bad_percent) c = corrupt(c);
      return make(c, $urandom_range(99) < ecc_percent);
    endfunction

    function kl_item configure(int unsigned vrf, bit family, bit enable);
      command_t c;
      kl_item   item;
      c = '0;
      c.opcode = OP_VRF_CONFIGURE;
      c.vrf = VRF_W'(vrf);
      c.family = family;
      c.operand_lo = {26'h0, 2'd1, 2'd0, 1'b0, enable};
      item = make(c, 0);
      return item;
    endfunction
  endclass

  // one lookup in flight
  class kl_lookup;
    longint unsigned admitted;
    longint unsigned due;
    epoch_t epoch;
  endclass

  class kl_env;
    virtual kl_cmd_dispatch_if vif;
    kl_generator gen;
    longint unsigned edge_number;

    // commands
    kl_item source[$];
    kl_item items[int unsigned];
    kl_item engine_expected[$];
    kl_item publisher_expected[$];
    kl_item writer_expected[$];
    int unsigned push_percent;
    int unsigned cpl_ready_percent;
    bit presenting;
    longint unsigned completed;
    int unsigned oldest_open;
    int unsigned last_seq_of_key[logic [KEY_W-1:0]];

    // engine model
    context_state_e context_state[CONTEXTS];
    longint unsigned context_due[CONTEXTS];
    longint unsigned context_tail_end[CONTEXTS];
    longint unsigned context_flip_at[CONTEXTS];
    kl_item context_item[CONTEXTS];
    bit done_presenting;
    int unsigned done_context;
    int unsigned change_ready_percent;
    int unsigned delay_min;
    int unsigned delay_max;
    int unsigned running;
    int unsigned max_running;

    // publisher and result writer models: jobs report in order of acceptance, and fences of
    // different vrfs can be at the publisher together
    kl_item publisher_jobs[$];
    longint unsigned publisher_due[$];
    longint unsigned publisher_flip_at[$];
    longint unsigned publisher_idle_at;
    int unsigned max_fences;
    bit writer_busy;
    longint unsigned writer_due;
    kl_item writer_item;
    int unsigned unit_ready_percent;

    // flips and lookups
    kl_lookup flight[$];
    int release_index;
    int unsigned admit_percent;
    bit flipped_ever;
    longint unsigned last_flip_edge;

    bit release_pending;

    // fatal state
    bit fatal;
    longint unsigned fatal_edge;

    // statistics
    int unsigned barrier_checks;
    int unsigned drain_waits;
    int unsigned fatal_completions;
    int unsigned overtakes;
    int unsigned fence_overtakes;
    int unsigned max_aside;
    int unsigned aside;

    // aside set: deletes reported RETRY and neither issued again nor completed
    kl_item aside_set[$];
    int unsigned quiet_run;
    bit swept;
    int unsigned waiting_mismatch;
    int unsigned last_sweep_quiet_run;
    int unsigned wakes;
    int unsigned drain_reports;
    int unsigned sweeps;
    int unsigned give_ups;
    int unsigned reissues;
    int unsigned max_in_progress;

    // inputs held by the directed cases
    logic [CONTEXTS-1:0] force_busy;
    bit units_deferred;
    bit publisher_draining;
    bit publisher_hold;
    bit flip_request;
    int unsigned flip_percent;
    longint unsigned last_drain_edge;

    function new(virtual kl_cmd_dispatch_if vif_handle);
      vif = vif_handle;
      gen = new();
      edge_number = 0;
      push_percent = 80;
      cpl_ready_percent = 70;
      change_ready_percent = 70;
      unit_ready_percent = 60;
      delay_min = 2;
      delay_max = 60;
      admit_percent = 90;
      barrier_checks = 0;
      drain_waits = 0;
      fatal_completions = 0;
      overtakes = 0;
      fence_overtakes = 0;
      max_aside = 0;
      max_running = 0;
      max_fences = 0;
      release_pending = 0;
      wakes = 0;
      drain_reports = 0;
      sweeps = 0;
      give_ups = 0;
      reissues = 0;
      max_in_progress = 0;
      force_busy = '0;
      units_deferred = 0;
      publisher_draining = 0;
      publisher_hold = 0;
      flip_request = 0;
      flip_percent = 60;
      last_drain_edge = 0;
      clear();
    endfunction

    // model state after a reset
    function void clear();
      source.delete();
      items.delete();
      engine_expected.delete();
      publisher_expected.delete();
      writer_expected.delete();
      last_seq_of_key.delete();
      presenting  = 0;
      completed   = 0;
      oldest_open = gen.seq + 1;
      foreach (context_state[c]) context_state[c] = CONTEXT_IDLE;
      done_presenting = 0;
      running = 0;
      publisher_jobs.delete();
      publisher_due.delete();
      publisher_flip_at.delete();
      publisher_idle_at = 0;
      writer_busy = 0;
      flight.delete();
      release_index = -1;
      flipped_ever = 0;
      fatal = 0;
      aside = 0;
      aside_set.delete();
      quiet_run = 0;
      swept = 0;
      waiting_mismatch = 0;
      gen.spec.reset();
    endfunction

    function void idle_inputs();
      vif.cmd_valid = 0;
      vif.cmd = '0;
      vif.cmd_ecc_error = 0;
      vif.cpl_ready = 0;
      vif.context_busy = '0;
      vif.change_ready = 0;
      vif.done_valid = 0;
      vif.done_context = '0;
      vif.done_status = STATUS_OK;
      vif.control_ready = 0;
      vif.control_done = 0;
      vif.control_status = STATUS_OK;
      vif.publisher_idle = 1;
      vif.result_ready = 0;
      vif.result_done = 0;
      vif.result_status = STATUS_OK;
      vif.flip = 0;
      vif.admit = 0;
      vif.release_valid = 0;
      vif.release_epoch = '0;
      vif.units_deferred = 0;
      vif.publisher_draining = 0;
      vif.fatal = 0;
    endfunction

    function void add(kl_item item);
      source.push_back(item);
      items[item.seq] = item;
      case (item.unit)
        UNIT_ENGINE: engine_expected.push_back(item);
        UNIT_PUBLISHER: publisher_expected.push_back(item);
        UNIT_WRITER: writer_expected.push_back(item);
        default: ;
      endcase
    endfunction

    function bit chance(int unsigned percent);
      return $urandom_range(99) < percent;
    endfunction

    // inputs for the coming edge
    function void drive();
      bit flip;
      longint unsigned best_due;

      // command source, held until taken
      if (!presenting && (source.size() != 0) && chance(push_percent)) presenting = 1;
      vif.cmd_valid = presenting;
      if (presenting) begin
        vif.cmd = source[0].cmd;
        vif.cmd_ecc_error = source[0].ecc;
      end else begin
        vif.cmd = command_t'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        });
        vif.cmd_ecc_error = 1'($urandom_range(1));
      end
      vif.cpl_ready = chance(cpl_ready_percent);

      // engine
      vif.change_ready = chance(change_ready_percent);
      if (!done_presenting) begin
        foreach (context_state[c]) begin
          if ((context_state[c] == CONTEXT_RUN) && (context_due[c] <= edge_number) &&
              (!done_presenting || chance(
                  50
              ))) begin
            done_presenting = 1;
            done_context = c;
          end
        end
      end
      vif.done_valid = done_presenting;
      vif.done_context = CONTEXT_W'(done_context);
      vif.done_status = done_presenting ? engine_status(context_item[done_context]) : STATUS_OK;
      flip = 0;
      foreach (context_state[c]) begin
        vif.context_busy[c] = (context_state[c] != CONTEXT_IDLE) || force_busy[c];
        if ((context_state[c] == CONTEXT_RUN) && (context_flip_at[c] == edge_number)) flip = 1;
      end

      // publisher
      vif.control_ready  = chance(unit_ready_percent);
      vif.control_done = (publisher_jobs.size() != 0) && (publisher_due[0] <= edge_number);
      vif.control_vrf = vif.control_done ? publisher_jobs[0].cmd.vrf : VRF_W'($urandom());
      vif.control_status = vif.control_done ? publisher_jobs[0].unit_status : STATUS_OK;
      vif.publisher_idle = (publisher_jobs.size() == 0) && (edge_number >= publisher_idle_at) &&
          !publisher_hold;
      vif.publisher_draining = publisher_draining;
      vif.units_deferred = units_deferred;
      foreach (publisher_flip_at[i]) if (publisher_flip_at[i] == edge_number) flip = 1;

      // result writer
      vif.result_ready = chance(unit_ready_percent);
      vif.result_done = writer_busy && (writer_due == edge_number);
      vif.result_status = vif.result_done ? writer_item.unit_status : STATUS_OK;

      vif.flip = flip || flip_request;
      flip_request = 0;
      vif.fatal = fatal;

      // lookups: the earliest due one leaves
      release_index = -1;
      best_due = 0;
      foreach (flight[i]) begin
        if ((flight[i].due <= edge_number) && ((release_index < 0) || (flight[i].due < best_due))) begin
          release_index = i;
          best_due = flight[i].due;
        end
      end
      vif.release_valid = (release_index >= 0);
      vif.release_epoch = (release_index >= 0) ? flight[release_index].epoch : '0;
      vif.admit = (flight.size() < IN_FLIGHT_LIMIT) && chance(admit_percent);
    endfunction

    // a context answers RETRY while the case asks for more
    function status_e engine_status(kl_item item);
      return (item.retry_left != 0) ? STATUS_RETRY : item.unit_status;
    endfunction

    function bit is_fence_at_publisher(kl_item item);
      return (item.unit == UNIT_PUBLISHER) && is_fence(item.cmd.opcode);
    endfunction

    // a change goes after the earlier changes of its key and the earlier fences of its vrf
    function void check_issue_order(kl_item item);
      bit passed;
      passed = 0;
      foreach (engine_expected[i]) begin
        if (engine_expected[i].seq < item.seq) begin
          passed = 1;
          kl_tally::check(engine_expected[i].key != item.key, $sformatf(
                          "change %0d issued ahead of change %0d of its key",
                          item.seq,
                          engine_expected[i].seq
                          ));
        end
      end
      foreach (publisher_expected[i]) begin
        if (publisher_expected[i].seq < item.seq) begin
          kl_tally::check(publisher_expected[i].cmd.vrf != item.cmd.vrf, $sformatf(
                          "change %0d issued ahead of control %0d of its vrf",
                          item.seq,
                          publisher_expected[i].seq
                          ));
          if (is_fence(publisher_expected[i].cmd.opcode)) fence_overtakes++;
        end
      end
      foreach (publisher_jobs[i]) begin
        if (is_fence(publisher_jobs[i].cmd.opcode) && (publisher_jobs[i].cmd.vrf != item.cmd.vrf)) begin
          fence_overtakes++;
        end
      end
      foreach (aside_set[i]) begin
        if (aside_set[i].seq < item.seq) begin
          kl_tally::check(aside_set[i].key != item.key, $sformatf(
                          "change %0d issued while change %0d of its key is set aside",
                          item.seq,
                          aside_set[i].seq
                          ));
        end
      end
      kl_tally::check(running + aside_set.size() < IN_PROGRESS_LIMIT, $sformatf(
                      "change %0d issued with %0d changes held and %0d set aside",
                      item.seq,
                      running,
                      aside_set.size()
                      ));
      if (passed) overtakes++;
      if (!fatal) aside--;
    endfunction

    // quiet as the aside set sees it in this cycle
    function bit aside_quiet();
      if (aside_set.size() == 0) return 0;
      foreach (aside_set[i]) if (aside_set[i].due) return 0;
      return (running == 0) && (vif.context_busy == '0) && !vif.change_valid &&
          vif.publisher_idle && !vif.publisher_draining && !vif.units_deferred;
    endfunction

    // a drain report or a done with any status but RETRY
    function void wake();
      foreach (aside_set[i]) aside_set[i].due = 1;
      foreach (context_state[c]) begin
        if (context_state[c] == CONTEXT_RUN) context_item[c].wake_while_held = 1;
      end
      swept = 0;
      wakes++;
    endfunction

    // the specification leaves the choice of a free entry open, so the model takes the lowest, as
    // a priority encoder would
    function void set_aside(kl_item item);
      bit taken[ASIDE_ENTRIES];
      int unsigned index;
      foreach (aside_set[i]) taken[aside_set[i].aside_index] = 1;
      index = 0;
      while ((index < ASIDE_ENTRIES - 1) && taken[index]) index++;
      kl_tally::check(aside_set.size() < ASIDE_ENTRIES, $sformatf(
                      "change %0d set aside with the set full", item.seq));
      kl_tally::check(item.cmd.opcode == OP_ROUTE_DELETE, $sformatf(
                      "change %0d set aside is not a delete", item.seq));
      item.aside_index = index;
      item.due = item.wake_while_held;
      item.offered = 0;
      if (item.aside_count == 0) item.first_aside_edge = edge_number;
      item.aside_count++;
      aside_set.push_back(item);
    endfunction

    // an entry is offered again after a wake, or with every other entry after a quiet spell
    function void check_offer(kl_item item);
      item.offered = 1;
      kl_tally::check(!fatal, $sformatf(
                      "change %0d set aside issued again after the fatal status", item.seq));
      kl_tally::check(edge_number - item.first_issue_edge < 3 * TICK_CYCLES + 2, $sformatf(
                      "change %0d set aside issued again past its age limit", item.seq));
      if (!item.due) begin
        kl_tally::check(quiet_run + QUIET_SLACK >= ASIDE_QUIET, $sformatf(
                        "change %0d set aside issued again after %0d quiet cycles and no wake",
                        item.seq,
                        quiet_run
                        ));
        foreach (aside_set[i]) aside_set[i].due = 1;
        last_sweep_quiet_run = quiet_run;
        swept = 1;
        sweeps++;
      end
    endfunction

    // an entry completes FATAL once no context holds a change, or CAPACITY at its age limit or as
    // the lowest entry after a retry of every entry and a quiet spell
    function void check_give_up(kl_item item);
      longint unsigned age;
      age = edge_number - item.first_issue_edge;
      item.given_up = 1;
      item.give_up_edge = edge_number;
      item.give_up_quiet_run = quiet_run;
      if (fatal) begin
        item.expected = STATUS_FATAL;
        kl_tally::check(running == 0, $sformatf(
                        "change %0d set aside completed while a context holds a change", item.seq));
      end else begin
        item.expected = STATUS_CAPACITY;
        kl_tally::check(age <= 3 * TICK_CYCLES + 256, $sformatf(
                        "change %0d set aside completed %0d cycles after its first issue",
                        item.seq,
                        age
                        ));
        if (age + 2 < 2 * TICK_CYCLES) begin
          kl_tally::check(swept, $sformatf(
                          "change %0d given up before every entry was issued again", item.seq));
          kl_tally::check(quiet_run + QUIET_SLACK >= ASIDE_QUIET, $sformatf(
                          "change %0d given up after %0d quiet cycles", item.seq, quiet_run));
          foreach (aside_set[i]) begin
            if (aside_set[i] == item) continue;
            kl_tally::check(aside_set[i].aside_index > item.aside_index, $sformatf(
                            "change %0d given up at entry %0d ahead of change %0d at entry %0d",
                            item.seq,
                            item.aside_index,
                            aside_set[i].seq,
                            aside_set[i].aside_index
                            ));
          end
        end
        give_ups++;
      end
      quiet_run = 0;
    endfunction

    // offers and completions of the set, and o_aside_waiting, as the design shows them
    function void check_aside_outputs();
      if (vif.change_valid) begin
        foreach (aside_set[i]) begin
          if ((aside_set[i].cmd.tag == vif.change.tag) && !aside_set[i].offered) begin
            check_offer(aside_set[i]);
          end
        end
      end
      if (vif.cpl_valid) begin
        foreach (aside_set[i]) begin
          if (aside_set[i].cmd.tag == vif.cpl.tag) begin
            check_give_up(aside_set[i]);
            aside_set.delete(i);
            break;
          end
        end
      end

      // a few cycles are allowed for the output to follow an insert or a removal
      if (vif.aside_waiting != (aside_set.size() != 0)) waiting_mismatch++;
      else waiting_mismatch = 0;
      kl_tally::check(waiting_mismatch <= 4, $sformatf(
                      "o_aside_waiting %0b with %0d changes set aside",
                      vif.aside_waiting,
                      aside_set.size()
                      ));
    endfunction

    // a fence goes once no context runs a command of its vrf
    function void check_fence(kl_item item);
      foreach (context_state[c]) begin
        if (context_state[c] != CONTEXT_IDLE) begin
          kl_tally::check(context_item[c].cmd.vrf != item.cmd.vrf, $sformatf(
                          "fence %0d handed over while change %0d of its vrf runs",
                          item.seq,
                          context_item[c].seq
                          ));
        end
      end
      foreach (aside_set[i]) begin
        kl_tally::check(aside_set[i].cmd.vrf != item.cmd.vrf, $sformatf(
                        "fence %0d handed over while change %0d of its vrf is set aside",
                        item.seq,
                        aside_set[i].seq
                        ));
      end
      // after a fatal status, earlier changes complete FATAL and leave this queue only when taken
      foreach (engine_expected[i]) begin
        if ((engine_expected[i].seq < item.seq) && !fatal) begin
          kl_tally::check(engine_expected[i].cmd.vrf != item.cmd.vrf, $sformatf(
                          "fence %0d handed over before change %0d of its vrf",
                          item.seq,
                          engine_expected[i].seq
                          ));
        end
      end
    endfunction

    // every earlier command finished, nothing running, for a command run alone
    function void check_alone(kl_item item, string what);
      kl_tally::check(running == 0, $sformatf(
                      "%s %0d handed over with %0d changes running", what, item.seq, running));
      kl_tally::check(vif.context_busy == '0, $sformatf(
                      "%s %0d handed over with a busy context", what, item.seq));
      kl_tally::check(vif.publisher_idle, $sformatf(
                      "%s %0d handed over while the publisher is busy", what, item.seq));
      kl_tally::check((publisher_jobs.size() == 0) && !writer_busy, $sformatf(
                      "%s %0d handed over while another runs alone", what, item.seq));
      kl_tally::check(aside_set.size() == 0, $sformatf(
                      "%s %0d handed over with %0d changes set aside", what, item.seq,
                      aside_set.size()));
      // changes left behind by a fatal status are never issued
      while (fatal && (engine_expected.size() != 0) && (engine_expected[0].seq < item.seq)) begin
        void'(engine_expected.pop_front());
      end
      if (engine_expected.size() != 0) begin
        kl_tally::check(
            engine_expected[0].seq > item.seq, $sformatf(
            "%s %0d handed over before change %0d", what, item.seq, engine_expected[0].seq));
      end
      foreach (publisher_expected[i]) begin
        kl_tally::check(publisher_expected[i].seq > item.seq, $sformatf(
                        "%s %0d handed over before control %0d", what, item.seq,
                        publisher_expected[i].seq));
      end
      barrier_checks++;
    endfunction

    function void check_drained(kl_item item);
      if (!flipped_ever) return;
      foreach (flight[i]) begin
        kl_tally::check(flight[i].admitted > last_flip_edge, $sformatf(
                        "result write %0d handed over while a lookup admitted at edge %0d, before the flip at edge %0d, is in flight",
                        item.seq,
                        flight[i].admitted,
                        last_flip_edge
                        ));
      end
    endfunction

    // handshakes at the coming edge, against the models
    function void sample ();
      kl_item item;
      completion_t cpl;
      int unsigned c;
      kl_lookup lookup;
      longint unsigned due;
      bit quiet;
      bit again;
      bit woken;

      // the aside set before this edge
      quiet = aside_quiet();
      check_aside_outputs();
      woken = 0;

      // command taken
      if (vif.cmd_valid && vif.cmd_ready) begin
        source[0].accepted_edge = edge_number;
        source[0].accepted = 1;
        if (source[0].good_route || is_fence_at_publisher(source[0])) aside++;
        void'(source.pop_front());
        presenting = 0;
      end

      // change issued
      if (vif.change_valid && vif.change_ready) begin
        c = 32'(vif.change_context);
        kl_tally::check(context_state[c] == CONTEXT_IDLE, $sformatf(
                        "change issued to busy context %0d", c));
        kl_tally::check(!writer_busy, "change issued while a command runs alone");
        foreach (publisher_jobs[i]) begin
          kl_tally::check(is_fence(publisher_jobs[i].cmd.opcode),
                          "change issued while a command runs alone");
          kl_tally::check(publisher_jobs[i].cmd.vrf != vif.change.vrf,
                          "change issued while a fence of its vrf is at the publisher");
        end
        item = null;
        again = 0;
        foreach (engine_expected[i]) begin
          if (engine_expected[i].cmd.tag == vif.change.tag) begin
            item = engine_expected[i];
            engine_expected.delete(i);
            break;
          end
        end
        if (item == null) begin
          foreach (aside_set[i]) begin
            if (aside_set[i].cmd.tag == vif.change.tag) begin
              item = aside_set[i];
              aside_set.delete(i);
              again = 1;
              break;
            end
          end
        end
        if (item == null) begin
          kl_tally::check(0, $sformatf("change %0h issued that no command asked for",
                                       vif.change.tag));
        end else begin
          if (again) begin
            kl_tally::check(item.offered, $sformatf(
                            "change %0d set aside issued again unseen", item.seq));
            reissues++;
          end else begin
            check_issue_order(item);
          end
          kl_tally::check(
              (vif.change.opcode == item.cmd.opcode) &&
                              (vif.change.vrf == item.cmd.vrf) &&
                              (vif.change.family == item.cmd.family) &&
                              (vif.change.length == item.cmd.length) &&
                              (vif.change.address == item.cmd.address) &&
                              (vif.change.result == item.cmd.result),
              $sformatf("change %0d fields", item.seq));
          kl_tally::check(
              vif.change.staged == item.staged, $sformatf(
              "change %0d staged %0b, expected %0b", item.seq, vif.change.staged, item.staged));
          if (fatal) begin
            kl_tally::check(item.accepted_edge < fatal_edge, $sformatf(
                            "change %0d issued though taken after the fatal status", item.seq));
          end
          foreach (context_state[d]) begin
            if (context_state[d] == CONTEXT_RUN) begin
              kl_tally::check(
                  context_item[d].key != item.key, $sformatf(
                  "change %0d issued while change %0d holds its key", item.seq, context_item[d].seq
                  ));
            end
          end
          item.issued = 1;
          if (item.issue_count == 0) item.first_issue_edge = edge_number;
          item.last_issue_edge = edge_number;
          item.issue_count++;
          item.due = 0;
          item.offered = 0;
          item.wake_while_held = 0;
          context_state[c] = CONTEXT_RUN;
          context_item[c] = item;
          context_due[c] = edge_number + ((item.run_delay != 0) ? 64'(item.run_delay) :
              64'($urandom_range(delay_max, delay_min)));
          context_flip_at[c] = chance(flip_percent) ?
              context_due[c] - 64'($urandom_range(32'(context_due[c] - edge_number) - 1)) : 0;
          running++;
          if (running > max_running) max_running = running;
        end
      end

      // change done
      if (vif.done_valid && vif.done_ready) begin
        c = done_context;
        item = context_item[c];
        item.unit_done = 1;
        item.done_edge = edge_number;
        context_state[c] = CONTEXT_TAIL;
        context_tail_end[c] = edge_number + 64'($urandom_range(3));
        done_presenting = 0;
        running--;
        if (vif.done_status == STATUS_RETRY) begin
          if (item.retry_left > 0) item.retry_left--;
          set_aside(item);
        end else begin
          woken = 1;
        end
      end
      if (vif.drain_valid) begin
        drain_reports++;
        last_drain_edge = edge_number;
        woken = 1;
      end
      if (woken) wake();
      foreach (context_state[d]) begin
        if ((context_state[d] == CONTEXT_TAIL) && (context_tail_end[d] <= edge_number)) begin
          context_state[d] = CONTEXT_IDLE;
        end
      end

      // control command handed over: the oldest of its vrf, and ahead of older ones only if they
      // are fences of other vrfs
      if (vif.control_valid && vif.control_ready) begin
        item = null;
        foreach (publisher_expected[i]) begin
          if (publisher_expected[i].cmd.vrf == vif.control.vrf) begin
            item = publisher_expected[i];
            for (int unsigned j = 0; j < i; j++) begin
              kl_tally::check(
                  is_fence(item.cmd.opcode) && is_fence(publisher_expected[j].cmd.opcode),
                  $sformatf("control %0d handed over ahead of control %0d", item.seq,
                            publisher_expected[j].seq));
            end
            if (i != 0) fence_overtakes++;
            publisher_expected.delete(i);
            break;
          end
        end
        if (item == null) begin
          kl_tally::check(0, "control command that no command asked for");
        end else begin
          if (is_fence(item.cmd.opcode)) check_fence(item);
          else check_alone(item, "control command");
          case (item.cmd.opcode)
            OP_TXN_BEGIN: kl_tally::check(vif.control.op == CONTROL_BEGIN, "begin op");
            OP_TXN_COMMIT: kl_tally::check(vif.control.op == CONTROL_COMMIT, "commit op");
            default: kl_tally::check(vif.control.op == CONTROL_CONFIGURE, "configure op");
          endcase
          kl_tally::check(
              vif.control.vrf == item.cmd.vrf, $sformatf(
              "control %0d vrf %0d, expected %0d", item.seq, vif.control.vrf, item.cmd.vrf));
          if (item.cmd.opcode == OP_VRF_CONFIGURE) begin
            kl_tally::check(
                (vif.control.family == item.cmd.family) &&
                                (vif.control.enable == item.cmd.operand_lo[0]) &&
                                (vif.control.direct == item.cmd.operand_lo[1]) &&
                                (vif.control.direct_index == item.cmd.operand_lo[3:2]) &&
                                (vif.control.miss_action == action_e'(item.cmd.operand_lo[5:4])),
                $sformatf("configure %0d fields", item.seq));
          end
          item.issued = 1;
          item.last_issue_edge = edge_number;
          due = edge_number + 64'($urandom_range(30, 1));
          if ((publisher_due.size() != 0) && (due <= publisher_due[$])) due = publisher_due[$] + 1;
          publisher_jobs.push_back(item);
          publisher_due.push_back(due);
          publisher_flip_at.push_back(chance(flip_percent) ?
              edge_number + 64'($urandom_range(32'(due - edge_number), 1)) : 0);
          if (publisher_jobs.size() > max_fences) max_fences = publisher_jobs.size();
        end
      end
      if (vif.control_done) begin
        kl_tally::check(vif.control_vrf == publisher_jobs[0].cmd.vrf, "done pulse vrf");
        publisher_jobs[0].unit_done = 1;
        if (is_fence(publisher_jobs[0].cmd.opcode) && !fatal) aside--;
        void'(publisher_jobs.pop_front());
        void'(publisher_due.pop_front());
        void'(publisher_flip_at.pop_front());
        publisher_idle_at = edge_number + 64'($urandom_range(8));
      end

      // result command handed over
      if (vif.result_valid && vif.result_ready) begin
        if (writer_expected.size() == 0) begin
          kl_tally::check(0, "result command that no command asked for");
        end else begin
          item = writer_expected.pop_front();
          check_alone(item, "result write");
          check_drained(item);
          kl_tally::check(
              (vif.result.opcode == item.cmd.opcode) &&
                              (vif.result.operand_lo == item.cmd.operand_lo) &&
                              (vif.result.operand_hi == item.cmd.operand_hi) &&
                              (vif.result.address == item.cmd.address),
              $sformatf("result write %0d fields", item.seq));
          item.issued = 1;
          item.last_issue_edge = edge_number;
          writer_item = item;
          writer_busy = 1;
          writer_due  = edge_number + 64'($urandom_range(40, 1));
        end
      end
      if (vif.result_done) begin
        writer_item.unit_done = 1;
        writer_busy = 0;
      end

      // completion
      if (vif.cpl_valid && vif.cpl_ready) begin
        cpl = vif.cpl;
        if (!items.exists(32'(cpl.tag))) begin
          kl_tally::check(0, $sformatf("completion with unknown tag %0h", cpl.tag));
        end else begin
          item = items[32'(cpl.tag)];
          check_completion(item, cpl);
        end
      end

      // flips and lookups
      if (vif.flip) begin
        flipped_ever   = 1;
        last_flip_edge = edge_number;
      end
      if (vif.admit) begin
        lookup = new();
        lookup.admitted = edge_number;
        lookup.epoch = vif.epoch;
        lookup.due = edge_number + 64'($urandom_range(90, 44));
        flight.push_back(lookup);
      end
      if (release_index >= 0) flight.delete(release_index);

      quiet_run = quiet ? quiet_run + 1 : 0;
      if (running + aside_set.size() > max_in_progress) max_in_progress = running + aside_set.size();

      // commands at the head or waiting aside
      if (!fatal) begin
        kl_tally::check(aside <= HEAD_AND_WAITING, $sformatf(
                        "%0d commands at the head and waiting aside", aside));
        if (aside > max_aside) max_aside = aside;
      end
    endfunction

    function void check_completion(kl_item item, completion_t cpl);
      kl_tally::check(!item.completed, $sformatf("second completion of command %0d", item.seq));
      kl_tally::check(
          cpl.opcode == item.cmd.opcode, $sformatf(
          "completion %0d opcode %0h, expected %0h", item.seq, cpl.opcode, item.cmd.opcode));
      kl_tally::check((cpl.detail == 0) && (cpl.reserved == 0), $sformatf(
                      "completion %0d detail not zero", item.seq));
      if (item.good_route && fatal && !item.issued) begin
        kl_tally::check(
            cpl.status == STATUS_FATAL, $sformatf(
            "change %0d not issued after the fatal status completed with %0h", item.seq, cpl.status
            ));
        fatal_completions++;
        foreach (engine_expected[i]) begin
          if (engine_expected[i] == item) begin
            engine_expected.delete(i);
            break;
          end
        end
      end else begin
        kl_tally::check(cpl.status == item.expected, $sformatf(
                        "command %0d (opcode %0h) completed with status %0h, expected %0h",
                        item.seq,
                        item.cmd.opcode,
                        cpl.status,
                        item.expected
                        ));
      end
      if (item.unit != UNIT_NONE && item.issued) begin
        kl_tally::check(item.unit_done, $sformatf(
                        "command %0d completed before its unit reported", item.seq));
      end
      if (item.good_route) begin
        if (last_seq_of_key.exists(item.key)) begin
          kl_tally::check(last_seq_of_key[item.key] < item.seq, $sformatf(
                          "change %0d completed after a later change %0d of its key",
                          item.seq,
                          last_seq_of_key[item.key]
                          ));
        end
        last_seq_of_key[item.key] = item.seq;
      end
      // a fence completes after every earlier command of its vrf, and a command that fails its
      // checks or runs alone after every earlier one
      if (is_fence(item.cmd.opcode) && !item.bad && !item.ecc) begin
        for (int unsigned s = oldest_open; s < item.seq; s++) begin
          if (items.exists(s) && (items[s].cmd.vrf == item.cmd.vrf)) begin
            kl_tally::check(items[s].completed, $sformatf(
                            "fence %0d completed before command %0d of its vrf", item.seq, s));
          end
        end
      end else if ((item.unit != UNIT_ENGINE) && !(is_route(
              item.cmd.opcode
          ) && !item.bad && !item.ecc)) begin
        kl_tally::check(oldest_open == item.seq, $sformatf(
                        "command %0d completed before command %0d", item.seq, oldest_open));
      end
      item.completed = 1;
      item.completed_edge = edge_number;
      item.completed_status = status_e'(cpl.status);
      completed++;
      while (items.exists(oldest_open) && items[oldest_open].completed) oldest_open++;
    endfunction

    // one cycle: drive for the coming edge, let the design settle, then take its handshakes
    task cycle();
      @(negedge vif.clk);
      edge_number++;
      if (release_pending) begin
        vif.rst_n = 1;
        release_pending = 0;
      end
      drive();
      #1;
      if (!vif.rst_n) begin
        kl_tally::check(
            !vif.cmd_ready && !vif.done_ready && !vif.cpl_valid &&
                            !vif.change_valid && !vif.control_valid && !vif.result_valid,
            "no transfer while in reset");
        return;
      end
      sample ();
    endtask

    task run(int unsigned cycles);
      repeat (cycles) cycle();
    endtask

    // every command pushed has completed
    task drain();
      int unsigned waited;
      waited = 0;
      while (((source.size() != 0) || (completed != items.num())) && (waited < DRAIN_LIMIT)) begin
        cycle();
        waited++;
      end
      kl_tally::check(
          waited < DRAIN_LIMIT, $sformatf(
          "%0d of %0d commands never completed", items.num() - 32'(completed), items.num()));
      if (waited >= DRAIN_LIMIT) begin
        foreach (items[s]) begin
          if (!items[s].completed) begin
            $display("  pending command %0d opcode %0h issued %0b", s, items[s].cmd.opcode,
                     items[s].issued);
            break;
          end
        end
      end
    endtask

    // the reset ends in the drive of the next cycle, so that cycle can already push
    task reset(int unsigned cycles);
      vif.rst_n = 0;
      clear();
      repeat (cycles) cycle();
      release_pending = 1;
    endtask

    // command stream of n commands, kept a few deep in the source
    task traffic(int unsigned count);
      int unsigned made;
      made = 0;
      while (made < count) begin
        while ((source.size() < 4) && (made < count)) begin
          add(gen.next());
          made++;
        end
        cycle();
      end
    endtask

    function void enable_all();
      int unsigned fail_percent;
      fail_percent = gen.publisher_fail_percent;
      gen.publisher_fail_percent = 0;
      foreach (gen.vrf_pool[i]) begin
        for (int f = 0; f < 2; f++) add(gen.configure(gen.vrf_pool[i], 1'(f), 1));
      end
      gen.publisher_fail_percent = fail_percent;
    endfunction
  endclass

  class kl_cmd_dispatch_tests;
    kl_env env;
    int unsigned seed_offset;
    int unsigned passed;
    int unsigned failed;

    function new(kl_env env_handle, int unsigned seed);
      env = env_handle;
      seed_offset = seed;
      passed = 0;
      failed = 0;
    endfunction

    task start();
      env.reset(4);
      env.gen.defaults();
      env.push_percent = 80;
      env.cpl_ready_percent = 70;
      env.change_ready_percent = 70;
      env.unit_ready_percent = 60;
      env.delay_min = 2;
      env.delay_max = 60;
      env.max_running = 0;
      env.admit_percent = 90;
      env.flip_percent = 60;
      env.force_busy = '0;
      env.units_deferred = 0;
      env.publisher_draining = 0;
      env.publisher_hold = 0;
      env.max_in_progress = 0;
    endtask

    // each field check of the command table, transaction order and a disabled vrf
    task bad_commands();
      command_t base;
      command_t c;
      kl_item   item;
      command_t cases[$];
      start();
      env.enable_all();
      base = '0;
      base.opcode = OP_ROUTE_ADD;
      base.vrf = 10'd1;
      base.length = 8'd24;
      base.address[127:96] = 32'h0a01_0200;
      base.result.index = 16'd7;
      c = base;
      c.reserved_op = 4'h8;
      cases.push_back(c);
      c = base;
      c.reserved_0 = 1'b1;
      cases.push_back(c);
      c = base;
      c.reserved_1 = 3'h1;
      cases.push_back(c);
      c = base;
      c.opcode = OP_NOP;
      cases.push_back(c);
      c = base;
      c.opcode = opcode_e'(4'hf);
      cases.push_back(c);
      c = base;
      c.length = 8'd33;
      cases.push_back(c);
      c = base;
      c.family = 1'b1;
      c.length = 8'd129;
      cases.push_back(c);
      c = base;
      c.address[103] = 1'b1;
      cases.push_back(c);
      c = base;
      c.length = 8'd0;
      cases.push_back(c);
      c = base;
      c.result.ecmp = 1'b1;
      c.result.index = 16'd4096;
      cases.push_back(c);
      c = base;
      c.opcode = OP_ROUTE_MODIFY;
      c.result.ecmp = 1'b1;
      c.result.index = 16'hffff;
      cases.push_back(c);
      c = '0;
      c.opcode = OP_NEXT_HOP_WRITE;
      c.operand_lo = 32'h0003_0005;
      cases.push_back(c);
      c.operand_lo = 32'h0004_0005;
      cases.push_back(c);
      c = '0;
      c.opcode = OP_ECMP_MEMBER_REPLACE;
      c.operand_hi = 32'h0001_0000;
      cases.push_back(c);
      c.operand_hi = 32'h0;
      c.operand_lo = 32'h8000_0000;
      cases.push_back(c);
      c = '0;
      c.opcode = OP_ECMP_WEIGHT_WRITE;
      c.operand_lo = 32'h0020_0000;
      cases.push_back(c);
      c = '0;
      c.opcode = OP_VRF_CONFIGURE;
      c.operand_lo = 32'h0000_0001;
      cases.push_back(c);
      c.operand_lo = 32'h0000_0031;
      cases.push_back(c);
      c.operand_lo = 32'h0000_0015;
      cases.push_back(c);
      c.operand_lo = 32'h0000_0051;
      cases.push_back(c);
      foreach (cases[i]) begin
        item = env.gen.make(cases[i], 0);
        kl_tally::check(item.expected == STATUS_BAD_COMMAND, $sformatf(
                        "directed case %0d is a bad command", i));
        env.add(item);
      end

      // good commands that must pass the checks: ipv6 /128, length 32 with the last bit set
      c = base;
      c.family = 1'b1;
      c.length = 8'd128;
      c.address = {$urandom(), $urandom(), $urandom(), $urandom()};
      c.address[127:112] = 16'h0a01;
      item = env.gen.make(c, 0);
      kl_tally::check(item.unit == UNIT_ENGINE, "ipv6 /128 is a good change");
      env.add(item);
      c = base;
      c.length = 8'd32;
      c.address[96] = 1'b1;
      c.result.ecmp = 1'b1;
      c.result.index = 16'd4095;
      item = env.gen.make(c, 0);
      kl_tally::check(item.unit == UNIT_ENGINE, "ipv4 /32 with group 4095 is a good change");
      env.add(item);

      // uncorrectable fifo entries
      env.add(env.gen.make(base, 1));
      c = '0;
      c.opcode = OP_TXN_COMMIT;
      env.add(env.gen.make(c, 1));

      // transaction order
      c = '0;
      c.opcode = OP_TXN_COMMIT;
      c.vrf = 10'd5;
      item = env.gen.make(c, 0);
      kl_tally::check(item.expected == STATUS_TXN_ORDER, "commit without begin");
      env.add(item);
      c.opcode = OP_TXN_BEGIN;
      env.gen.publisher_fail_percent = 0;
      item = env.gen.make(c, 0);
      kl_tally::check(item.unit == UNIT_PUBLISHER, "first begin");
      env.add(item);
      item = env.gen.make(c, 0);
      kl_tally::check(item.expected == STATUS_TXN_ORDER, "second begin");
      env.add(item);

      // a vrf that was never enabled
      c = base;
      c.vrf = 10'd77;
      item = env.gen.make(c, 0);
      kl_tally::check(item.expected == STATUS_BAD_COMMAND, "change of a disabled vrf");
      env.add(item);
      env.drain();
    endtask

    // mixed traffic with back-pressure on every port
    task random_mix(int unsigned count, int unsigned ready_percent);
      start();
      env.cpl_ready_percent = ready_percent;
      env.change_ready_percent = ready_percent;
      env.unit_ready_percent = ready_percent;
      env.enable_all();
      env.traffic(count);
      env.drain();
      kl_tally::check(env.barrier_checks > 0, "some command ran alone");
    endtask

    // good route changes only, pushed back to back to a slow engine
    function void slow_changes(int unsigned delay_min, int unsigned delay_max);
      env.gen.route_percent = 100;
      env.gen.bad_percent = 0;
      env.gen.ecc_percent = 0;
      env.delay_min = delay_min;
      env.delay_max = delay_max;
      env.push_percent = 100;
      env.change_ready_percent = 100;
    endfunction

    // changes only, slow engine: all eight contexts fill, one key stays in order
    task parallel();
      start();
      slow_changes(100, 300);
      env.enable_all();
      env.traffic(600);
      env.drain();
      kl_tally::check(env.max_running == CONTEXTS, $sformatf(
                      "at most %0d changes ran together", env.max_running));
    endtask

    // changes on few keys with a slow engine: the waiting set fills, and later changes of free
    // keys pass the ones waiting aside
    task waiting_aside();
      start();
      env.gen.vrf_pool = '{1};
      env.gen.prefix_pool = '{16'h0a01, 16'h0a02};
      slow_changes(40, 200);
      env.enable_all();
      env.traffic(800);
      env.drain();
      kl_tally::check(env.max_aside == HEAD_AND_WAITING, $sformatf(
                      "at most %0d commands at the head and aside", env.max_aside));
      kl_tally::check(env.overtakes > 0, "no change passed a change waiting aside");
    endtask

    // transactions of two vrfs among their changes: a fence waits for its vrf only
    task fences();
      start();
      env.gen.vrf_pool = '{1, 5};
      env.gen.route_percent = 75;
      env.gen.control_percent = 25;
      env.gen.bad_percent = 0;
      env.gen.ecc_percent = 0;
      env.gen.disable_percent = 0;
      env.delay_min = 20;
      env.delay_max = 120;
      env.push_percent = 100;
      env.enable_all();
      env.traffic(1500);
      env.drain();
      kl_tally::check(env.fence_overtakes > 0, "no command passed a fence of another vrf");
      kl_tally::check(env.max_fences > 1, "no two fences were at the publisher together");
    endtask

    // result writes between changes whose flips precede them
    task barriers();
      start();
      env.gen.route_percent = 50;
      env.gen.control_percent = 5;
      env.delay_min = 5;
      env.delay_max = 30;
      env.enable_all();
      env.traffic(1500);
      env.drain();
    endtask

    // completions held back while failed commands and changes finish together
    task completion_pressure();
      start();
      env.gen.bad_percent = 30;
      env.gen.ecc_percent = 10;
      env.gen.disable_percent = 40;
      env.gen.control_percent = 20;
      env.cpl_ready_percent = 8;
      env.change_ready_percent = 100;
      env.push_percent = 100;
      env.delay_min = 2;
      env.delay_max = 8;
      env.enable_all();
      env.traffic(2000);
      env.drain();
    endtask

    // a fatal status in mid-traffic
    task fatal_stop();
      start();
      env.enable_all();
      env.traffic(400);
      env.fatal = 1;
      env.fatal_edge = env.edge_number + 1;
      env.traffic(400);
      env.drain();
      kl_tally::check(env.fatal_completions > 0, "changes completed with the fatal status");
    endtask

    // reset in mid-traffic, then a push in the first cycle after it
    task reset_mid_traffic();
      start();
      env.enable_all();
      env.traffic(300);
      env.reset(3);
      env.push_percent = 100;
      env.enable_all();
      env.traffic(300);
      env.drain();
    endtask

    // directed cases of the aside set, with no failure but RETRY, no flips and no back-pressure
    task directed_start();
      start();
      env.gen.engine_fail_percent = 0;
      env.gen.publisher_fail_percent = 0;
      env.gen.writer_fail_percent = 0;
      env.flip_percent = 0;
      env.push_percent = 100;
      env.cpl_ready_percent = 100;
      env.change_ready_percent = 100;
      env.unit_ready_percent = 100;
      env.enable_all();
      env.drain();
    endtask

    // a /24 change of one /16, answering RETRY retry times, each run taking delay cycles
    function kl_item route(opcode_e opcode, int unsigned vrf, logic [15:0] prefix, int retry,
                           int unsigned delay);
      command_t c;
      kl_item   item;
      c = '0;
      c.opcode = opcode;
      c.vrf = VRF_W'(vrf);
      c.length = 8'd24;
      c.address[127:104] = {prefix, 8'h01};
      if (opcode != OP_ROUTE_DELETE) c.result.index = 16'd9;
      item = env.gen.make(c, 0);
      kl_tally::check(item.unit == UNIT_ENGINE, $sformatf("directed change %0d is good", item.seq));
      item.retry_left = retry;
      item.run_delay = delay;
      env.add(item);
      return item;
    endfunction

    function kl_item control(opcode_e opcode, int unsigned vrf);
      command_t c;
      kl_item   item;
      c = '0;
      c.opcode = opcode;
      c.vrf = VRF_W'(vrf);
      item = env.gen.make(c, 0);
      kl_tally::check(item.unit == UNIT_PUBLISHER, $sformatf(
                      "directed control %0d goes to the publisher", item.seq));
      env.add(item);
      return item;
    endfunction

    function kl_item next_hop_write();
      command_t c;
      kl_item   item;
      c = '0;
      c.opcode = OP_NEXT_HOP_WRITE;
      c.operand_lo = 32'h0000_0003;
      item = env.gen.make(c, 0);
      env.add(item);
      return item;
    endfunction

    task wait_completed(kl_item item, int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (!item.completed && (waited < limit)) begin
        env.cycle();
        waited++;
      end
      kl_tally::check(item.completed, $sformatf(
                      "command %0d not completed within %0d cycles", item.seq, limit));
    endtask

    task wait_set_aside(kl_item item, int unsigned count, int unsigned limit);
      int unsigned waited;
      waited = 0;
      while ((item.aside_count < count) && (waited < limit)) begin
        env.cycle();
        waited++;
      end
      kl_tally::check(item.aside_count >= count, $sformatf(
                      "change %0d not set aside %0d times within %0d cycles", item.seq, count,
                      limit));
    endtask

    task wait_issued(kl_item item, int unsigned limit);
      int unsigned waited;
      waited = 0;
      while ((item.issue_count == 0) && (waited < limit)) begin
        env.cycle();
        waited++;
      end
      kl_tally::check(item.issue_count != 0, $sformatf(
                      "change %0d not issued within %0d cycles", item.seq, limit));
    endtask

    function void check_quiet_spell(int unsigned quiet, string what);
      kl_tally::check((quiet + QUIET_SLACK >= ASIDE_QUIET) && (quiet <= QUIET_LATE), $sformatf(
                      "%s after %0d quiet cycles, expected %0d", what, quiet, ASIDE_QUIET));
    endfunction

    // a delete set aside is issued again after another context's done, and a later change of its
    // node waits for it; then a wake while a delete is held makes its entry due at once
    task aside_wake();
      kl_item hold, delete_item, later, commit, held_delete, waker;
      int unsigned drains;
      directed_start();
      drains = env.drain_reports;
      void'(control(OP_TXN_BEGIN, 1));
      hold = route(OP_ROUTE_ADD, 5, 16'h0a01, 0, 400);
      delete_item = route(OP_ROUTE_DELETE, 1, 16'h0a01, 1, 10);
      later = route(OP_ROUTE_ADD, 1, 16'h0a01, 0, 10);
      commit = control(OP_TXN_COMMIT, 1);
      kl_tally::check(delete_item.staged && later.staged, "changes inside the transaction staged");
      wait_set_aside(delete_item, 1, 2000);
      kl_tally::check(!hold.unit_done, "delete set aside before the other change is done");
      wait_completed(delete_item, 2000);
      kl_tally::check(delete_item.issue_count == 2, $sformatf(
                      "delete issued %0d times, expected 2", delete_item.issue_count));
      kl_tally::check(
          (delete_item.last_issue_edge > hold.done_edge) &&
                      (delete_item.last_issue_edge <= hold.done_edge + 16), $sformatf(
          "delete issued again at edge %0d, the wake at edge %0d",
          delete_item.last_issue_edge,
          hold.done_edge
          ));
      kl_tally::check(delete_item.completed_status == STATUS_OK, "delete completed OK");
      env.drain();
      kl_tally::check(later.first_issue_edge > delete_item.done_edge, $sformatf(
                      "later change of the node issued at edge %0d, the delete done at edge %0d",
                      later.first_issue_edge,
                      delete_item.done_edge
                      ));
      kl_tally::check(commit.completed_edge > later.completed_edge, "commit after its changes");

      held_delete = route(OP_ROUTE_DELETE, 1, 16'h0a02, 1, 200);
      waker = route(OP_ROUTE_ADD, 5, 16'h0a02, 0, 30);
      wait_completed(held_delete, 3000);
      env.drain();
      kl_tally::check(waker.done_edge < held_delete.first_aside_edge,
                      "the wake came while the delete was held");
      kl_tally::check(held_delete.issue_count == 2, $sformatf(
                      "held delete issued %0d times, expected 2", held_delete.issue_count));
      kl_tally::check(held_delete.last_issue_edge <= held_delete.first_aside_edge + 8, $sformatf(
                      "delete woken while held issued again %0d cycles after it was set aside",
                      held_delete.last_issue_edge - held_delete.first_aside_edge));
      kl_tally::check(env.drain_reports == drains, "no drain report without flips");

      // a drain report wakes the set, while deferred units keep it from being quiet
      env.units_deferred = 1;
      held_delete = route(OP_ROUTE_DELETE, 1, 16'h0a03, 1, 10);
      wait_set_aside(held_delete, 1, 2000);
      env.run(200);
      kl_tally::check(held_delete.issue_count == 1, "delete waits for a wake");
      env.flip_request = 1;
      wait_completed(held_delete, 3000);
      env.units_deferred = 0;
      env.drain();
      kl_tally::check(env.drain_reports > drains, "a drain report followed the flip");
      kl_tally::check(
          (held_delete.last_issue_edge > env.last_drain_edge) &&
                      (held_delete.last_issue_edge <= env.last_drain_edge + 16), $sformatf(
          "delete issued again at edge %0d, the drain report at edge %0d",
          held_delete.last_issue_edge,
          env.last_drain_edge
          ));
      kl_tally::check(held_delete.completed_status == STATUS_OK, "delete woken by a drain OK");
    endtask

    // two staged deletes that never get units, with nothing else running, are issued again once
    // and then given up one per quiet spell, lowest entry first, and their commit and a write wait
    task aside_give_up();
      kl_item first, second, commit, write;
      int unsigned drains;
      int unsigned sweeps;
      directed_start();
      drains = env.drain_reports;
      sweeps = env.sweeps;
      void'(control(OP_TXN_BEGIN, 1));
      first = route(OP_ROUTE_DELETE, 1, 16'h0a01, RETRY_FOREVER, 10);
      second = route(OP_ROUTE_DELETE, 1, 16'h0a02, RETRY_FOREVER, 30);
      commit = control(OP_TXN_COMMIT, 1);
      write = next_hop_write();
      wait_completed(second, 5000);
      env.drain();
      kl_tally::check((first.issue_count == 2) && (second.issue_count == 2), $sformatf(
                      "deletes issued %0d and %0d times, expected 2 each",
                      first.issue_count,
                      second.issue_count
                      ));
      kl_tally::check(env.sweeps == sweeps + 1, $sformatf(
                      "%0d retries of every entry, expected 1", env.sweeps - sweeps));
      check_quiet_spell(env.last_sweep_quiet_run, "entries issued again");
      kl_tally::check(first.given_up && second.given_up, "both deletes given up");
      kl_tally::check(first.completed_status == STATUS_CAPACITY, "first delete CAPACITY");
      kl_tally::check(second.completed_status == STATUS_CAPACITY, "second delete CAPACITY");
      kl_tally::check(first.completed_edge < second.completed_edge,
                      "lower entry given up first");
      check_quiet_spell(first.give_up_quiet_run, "first delete given up");
      check_quiet_spell(second.give_up_quiet_run, "second delete given up");
      kl_tally::check(commit.last_issue_edge > second.give_up_edge - 4, $sformatf(
                      "commit handed over at edge %0d, the last delete given up at edge %0d",
                      commit.last_issue_edge,
                      second.give_up_edge
                      ));
      kl_tally::check(commit.completed_status == STATUS_OK, "commit completed OK");
      kl_tally::check(write.completed_edge > commit.completed_edge, "write after the commit");
      kl_tally::check(write.completed_status == STATUS_OK, "write completed OK");
      kl_tally::check(env.drain_reports == drains, "no drain report without flips");
    endtask

    // deferred units, an overlay drain, a busy context and a busy publisher each keep the set from
    // being quiet, with gaps shorter than a quiet spell between them
    task aside_quiet_broken();
      kl_item delete_item;
      longint unsigned released;
      int unsigned drains;
      directed_start();
      drains = env.drain_reports;
      env.units_deferred = 1;
      delete_item = route(OP_ROUTE_DELETE, 1, 16'h0a01, RETRY_FOREVER, 10);
      wait_set_aside(delete_item, 1, 2000);
      env.run(500);
      env.units_deferred = 0;
      env.run(30);
      env.publisher_draining = 1;
      env.run(500);
      env.publisher_draining = 0;
      env.run(30);
      env.force_busy[CONTEXTS-1] = 1;
      env.run(500);
      env.force_busy = '0;
      env.run(30);
      env.publisher_hold = 1;
      env.run(500);
      kl_tally::check((delete_item.issue_count == 1) && !delete_item.given_up, $sformatf(
                      "delete issued %0d times and given up %0b while the set was not quiet",
                      delete_item.issue_count,
                      delete_item.given_up
                      ));
      env.publisher_hold = 0;
      released = env.edge_number;
      wait_completed(delete_item, 2000);
      env.drain();
      kl_tally::check(delete_item.issue_count == 2, $sformatf(
                      "delete issued %0d times, expected 2", delete_item.issue_count));
      check_quiet_spell(32'(delete_item.last_issue_edge - released), "entry issued again");
      check_quiet_spell(delete_item.give_up_quiet_run, "delete given up");
      kl_tally::check(delete_item.completed_status == STATUS_CAPACITY, "delete CAPACITY");
      kl_tally::check(env.drain_reports == drains, "no drain report without flips");
    endtask

    // changes of another vrf keep the set from being quiet and wake it every few thousand cycles,
    // and the delete still completes CAPACITY at its age limit
    task aside_age();
      kl_item delete_item;
      kl_item background[$];
      kl_item item;
      int unsigned made;
      int unsigned open_count;
      longint unsigned waited;
      longint unsigned age;
      longint unsigned first_run;
      directed_start();
      delete_item = route(OP_ROUTE_DELETE, 1, 16'h0a01, RETRY_FOREVER, 10);
      made = 0;
      waited = 0;
      while (!delete_item.completed && (waited < 3 * TICK_CYCLES + 100_000)) begin
        open_count = 0;
        foreach (background[i]) if (!background[i].completed) open_count++;
        if ((open_count < 2) && (env.source.size() == 0)) begin
          item = route(OP_ROUTE_ADD, 5, 16'h0b00 + 16'(made % 4), 0, $urandom_range(4000, 2000));
          background.push_back(item);
          made++;
        end
        while ((background.size() != 0) && background[0].completed) void'(background.pop_front());
        env.cycle();
        waited++;
      end
      kl_tally::check(delete_item.completed, "delete completed at its age limit");
      env.drain();
      age = delete_item.give_up_edge - delete_item.first_aside_edge;
      first_run = delete_item.first_aside_edge - delete_item.first_issue_edge;
      kl_tally::check(delete_item.completed_status == STATUS_CAPACITY, "delete CAPACITY");
      kl_tally::check((age + first_run + 2 >= 2 * TICK_CYCLES) && (age <= 3 * TICK_CYCLES + 64),
                      $sformatf("delete given up %0d cycles after it was first set aside", age));
      kl_tally::check(delete_item.issue_count > 100, $sformatf(
                      "delete issued %0d times on %0d wakes", delete_item.issue_count, made));
      $display("  age limit: given up %0d cycles after first set aside, %0d issues, %0d changes beside",
               age, delete_item.issue_count, made);
    endtask

    // with deletes set aside and another change held at a fatal status, the entries complete
    // FATAL after the held change is done
    task aside_fatal();
      kl_item hold, first, second, later;
      directed_start();
      hold = route(OP_ROUTE_ADD, 5, 16'h0a01, 0, 600);
      first = route(OP_ROUTE_DELETE, 1, 16'h0a01, RETRY_FOREVER, 10);
      second = route(OP_ROUTE_DELETE, 1, 16'h0a02, RETRY_FOREVER, 10);
      later = route(OP_ROUTE_ADD, 1, 16'h0a01, 0, 10);
      wait_set_aside(first, 1, 2000);
      wait_set_aside(second, 1, 2000);
      env.run(20);
      kl_tally::check(!hold.unit_done, "other change still held at the fatal status");
      env.fatal = 1;
      env.fatal_edge = env.edge_number + 1;
      wait_completed(first, 3000);
      wait_completed(second, 3000);
      env.drain();
      kl_tally::check((first.completed_status == STATUS_FATAL) &&
                          (second.completed_status == STATUS_FATAL),
                      "deletes set aside completed FATAL");
      kl_tally::check((first.give_up_edge > hold.done_edge) && (second.give_up_edge > hold.done_edge),
                      $sformatf(
                      "deletes set aside completed at edges %0d and %0d, the held change done at %0d",
                      first.give_up_edge,
                      second.give_up_edge,
                      hold.done_edge
                      ));
      kl_tally::check((first.issue_count == 1) && (second.issue_count == 1),
                      "no delete issued again after the fatal status");
      kl_tally::check(hold.completed_status == STATUS_OK, "held change completed with its status");
      kl_tally::check(later.completed_edge > first.completed_edge, "later change after the delete");
    endtask

    // with nine deletes set aside and seven changes held, a seventeenth change waits with a
    // context idle until one of them is done
    task aside_limit();
      kl_item deletes[$];
      kl_item holds[$];
      kl_item extra;
      int unsigned waited;
      directed_start();
      env.units_deferred = 1;
      for (int i = 0; i < 9; i++) begin
        deletes.push_back(route(OP_ROUTE_DELETE, 1, 16'h1000 + 16'(i), RETRY_FOREVER, 10));
      end
      waited = 0;
      while ((env.aside_set.size() < 9) && (waited < 3000)) begin
        env.cycle();
        waited++;
      end
      kl_tally::check(env.aside_set.size() == 9, "nine deletes set aside");
      for (int i = 0; i < 7; i++) begin
        holds.push_back(route(OP_ROUTE_ADD, 5, 16'h2000 + 16'(i), 0, 3000 + 100 * i));
      end
      foreach (holds[i]) wait_issued(holds[i], 2000);
      kl_tally::check(env.running + env.aside_set.size() == IN_PROGRESS_LIMIT, $sformatf(
                      "%0d held and %0d set aside", env.running, env.aside_set.size()));
      extra = route(OP_ROUTE_ADD, 5, 16'h3000, 0, 10);
      env.run(1000);
      kl_tally::check(extra.issue_count == 0, "change issued with 16 in progress");
      kl_tally::check(env.vif.context_busy != '1, "a context was idle for it");
      wait_issued(extra, 5000);
      kl_tally::check(extra.first_issue_edge > holds[0].done_edge, $sformatf(
                      "change issued at edge %0d, the first held change done at edge %0d",
                      extra.first_issue_edge,
                      holds[0].done_edge
                      ));
      kl_tally::check(extra.first_issue_edge < holds[0].done_edge + 600, $sformatf(
                      "change issued %0d cycles after one left",
                      extra.first_issue_edge - holds[0].done_edge
                      ));
      kl_tally::check(env.max_in_progress == IN_PROGRESS_LIMIT, $sformatf(
                      "at most %0d in progress", env.max_in_progress));
      env.units_deferred = 0;
      env.drain();
      foreach (deletes[i]) begin
        kl_tally::check(deletes[i].completed_status == STATUS_CAPACITY, $sformatf(
                        "delete %0d CAPACITY", deletes[i].seq));
      end
    endtask

    task run_test(string name);
      int unsigned errors_before;
      errors_before = kl_tally::errors;
      void'($urandom(seed_offset * 7919 + name.len() * 104729 + passed + failed));
      case (name)
        "bad_commands": bad_commands();
        "random_mix": random_mix(3000, 70);
        "random_slow_host": random_mix(1500, 15);
        "parallel": parallel();
        "completion_pressure": completion_pressure();
        "barriers": barriers();
        "fatal": fatal_stop();
        "reset_mid_traffic": reset_mid_traffic();
        "waiting_aside": waiting_aside();
        "fences": fences();
        "aside_wake": aside_wake();
        "aside_give_up": aside_give_up();
        "aside_quiet_broken": aside_quiet_broken();
        "aside_age": aside_age();
        "aside_fatal": aside_fatal();
        "aside_limit": aside_limit();
        default: kl_tally::check(0, {"unknown test ", name});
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
      @(posedge env.vif.clk);
      names = '{
          "bad_commands",
          "random_mix",
          "random_slow_host",
          "parallel",
          "completion_pressure",
          "barriers",
          "fatal",
          "reset_mid_traffic",
          "waiting_aside",
          "fences",
          "aside_wake",
          "aside_give_up",
          "aside_quiet_broken",
          "aside_fatal",
          "aside_limit",
          "aside_age"
      };
      foreach (names[i]) run_test(names[i]);
      $display("%0d barrier checks, %0d changes at most in parallel, %0d fatal completions",
               env.barrier_checks, env.max_running, env.fatal_completions);
      $display("%0d changes passed a waiting one, %0d passed a fence, %0d at most aside",
               env.overtakes, env.fence_overtakes, env.max_aside);
      $display("%0d fences at most at the publisher together", env.max_fences);
      $display("%0d wakes, %0d drain reports, %0d changes issued again, %0d retries of every entry, %0d given up",
               env.wakes, env.drain_reports, env.reissues, env.sweeps, env.give_ups);
      $display("%0d checks, %0d failed checks", kl_tally::checks, kl_tally::errors);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
