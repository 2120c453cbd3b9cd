class kl_tb_change_op;
  bit family;
  int unsigned length;
  bit [ADDR_W-1:0] prefix;
  bit remove;
  kl_tb_result_t result;

  function bit covers(bit key_family, bit [ADDR_W-1:0] address);
    return family == key_family && (address & tb_mask(length)) == prefix;
  endfunction
endclass

// A change that lookups may or may not see yet: one route change, a VRF configuration, or the
// changes of a transaction published by its commit. It opens when its command is queued and is
// certain from the edge at which its completion was read.
class kl_tb_change_unit;
  int unsigned seq;
  int key;
  bit barrier;
  kl_tb_change_op ops[$];
  bit configure;
  bit config_family;
  bit enable;
  action_e miss_action;
  longint opened;
  longint certain = kl_tb_result_tables::NEVER;
  bit failed;
  string seen_by;
  kl_tb_command command;

  // state before a route change, to undo it in the command-order state if it fails
  bit was_present;
  kl_tb_result_t old_result;

  // state before a configuration that gives up a direct root, which may be refused
  bit gives_up_direct;
  int unsigned old_direct_index;
  bit old_enabled;
  action_e old_miss;
endclass

// one VRF changed through commands: the table lookups certainly see, the uncertain changes on top,
// and the state in command order that decides each command's expected status
class kl_tb_command_vrf;
  kl_tb_route_table base;
  bit enabled[2];
  action_e miss_action[2];
  kl_tb_change_unit units[$];
  bit floor[int unsigned];

  kl_tb_route_table ordered;
  bit ordered_enabled[2];
  action_e ordered_miss[2];
  bit direct;
  int unsigned direct_index;
  kl_tb_change_unit txn;
  int unsigned deep[bit [15:0]];
  int unsigned last_seq[2][kl_tb_route_key_t];
  int unsigned staged_host;

  // IPv6 routes past the first pass in the certain table, by their first 80 bits. Index 1 holds
  // build B host routes past /80, which recirculate only when they fell back to the trie.
  int unsigned second_pass[2][bit [79:0]];

  function new();
    base = new();
    ordered = new();
    enabled = '{0, 0};
    ordered_enabled = '{0, 0};
    miss_action = '{ACTION_DROP, ACTION_DROP};
    ordered_miss = '{ACTION_DROP, ACTION_DROP};
  endfunction
endclass

// reference model of route changes made through commands
class kl_tb_command_model;

  localparam int ROOT_KEY = 32'h0002_0000;
  localparam int unsigned SEARCH_LIMIT = 20000;
  localparam int unsigned STAGED_HOST_CHANGES = 15;
  localparam int unsigned FIRST_PASS_BITS = ROOT_BITS + NUM_WALK_STAGES * STRIDE_BITS;

  kl_tb_model model;
  kl_tb_command_vrf vrfs[int unsigned];
  int unsigned next_seq;

  // a direct root and the VRF that holds it
  int direct_owner[int unsigned];

  // ecmp weight staging line
  bit [7:0] staging[64];

  // build B keeps /32 and /128 routes in its host-route table, outside the trie's root runs
  bit build_b;

  // failures the model cannot foresee
  bit host_memory_possible;
  bit class_capacity_possible;
  bit root_capacity_possible;
  bit staged_delete_capacity_possible;

  // after the fatal stop, route changes may complete FATAL, published or not; each stays open
  // until the test settles it
  bit fatal_possible;
  kl_tb_command fatal_open[$];
  int unsigned unforeseen_failures;

  // runs of a compact root
  int unsigned root_run_limit = ROOT_MAX_RUNS;

  int cluster_keys[bit [LENGTH_W+ADDR_W:0]];

  int unsigned units_folded;
  int unsigned searches;
  int unsigned open_units_seen;
  int unsigned factored;
  int unsigned factor_checks;
  bit factor_check;
  int unsigned search_limit = SEARCH_LIMIT;

  function new(kl_tb_model model);
    this.model = model;
    void'($value$plusargs("SEARCH_LIMIT=%d", search_limit));
    factor_check = $test$plusargs("FACTOR_CHECK");
    clear();
  endfunction

  function void clear();
    vrfs.delete();
    direct_owner.delete();
    next_seq = 1;
    foreach (staging[i]) staging[i] = '0;
  endfunction

  function bit manages(int unsigned vrf);
    return vrfs.exists(vrf);
  endfunction

  function kl_tb_command_vrf state(int unsigned vrf);
    if (!vrfs.exists(vrf)) vrfs[vrf] = new();
    return vrfs[vrf];
  endfunction

  // the route set in command order, as the next command will find it
  function kl_tb_route_table ordered(int unsigned vrf);
    return state(vrf).ordered;
  endfunction

  function bit transaction_open(int unsigned vrf);
    return vrfs.exists(vrf) && vrfs[vrf].txn != null;
  endfunction

  // Lock key of a route change: the VRF's root for lengths 0 to 16, otherwise the cluster that the
  // length ends in, named by the family and the address bits above that cluster's stride.
  function int route_key(bit family, int unsigned length, bit [ADDR_W-1:0] address);
    bit [LENGTH_W+ADDR_W:0] name;
    int unsigned base;
    if (length <= ROOT_BITS) return ROOT_KEY;
    base = ROOT_BITS + STRIDE_BITS * ((length - ROOT_BITS - 1) / STRIDE_BITS);
    name = {family, LENGTH_W'(base), address & tb_mask(base)};
    if (!cluster_keys.exists(name)) cluster_keys[name] = ROOT_KEY + 1 + cluster_keys.num();
    return cluster_keys[name];
  endfunction

  static function bit allows_length(bit family, int unsigned length);
    return length <= kl_tb_route_table::max_length(family);
  endfunction

  function bit host_route(bit family, int unsigned length);
    return build_b && length == kl_tb_route_table::max_length(family);
  endfunction

  // A host route whose word in the table turned uncorrectable is absent for later changes, which
  // treat such a word as holding no route. Every lookup of it reads the word and punts, so the
  // tables that lookups see keep it.
  function void forget_host_route(int unsigned vrf, bit family, bit [ADDR_W-1:0] address);
    state(vrf).ordered.remove(family, kl_tb_route_table::max_length(family), address);
  endfunction

  // host-route changes staged in all open transactions
  function int unsigned staged_host_changes();
    int unsigned count;
    count = 0;
    foreach (vrfs[v]) count += vrfs[v].staged_host;
    return count;
  endfunction

  // compact root runs of an IPv4 table: maximal ranges of /16s with one leaf and no child, and
  // one run for every /16 that holds longer routes
  function int unsigned root_runs(kl_tb_command_vrf vrf_state);
    int unsigned points[$];
    int unsigned start;
    int unsigned stop;
    int unsigned runs;
    bit child;
    bit last_child;
    kl_tb_result_t result;
    kl_tb_result_t last_result;
    int unsigned length;
    int unsigned last_length;
    bit found;
    bit last_found;
    bit [ADDR_W-1:0] address;
    points.push_back(0);
    foreach (vrf_state.ordered.routes[FAMILY_IPV4][key]) begin
      length = key[ADDR_W+:LENGTH_W];
      if (length == 0 || length > ROOT_BITS) continue;
      start = key[ADDR_W-1-:16];
      stop  = start + (1 << (ROOT_BITS - length));
      points.push_back(start);
      if (stop < DIRECT_ENTRIES) points.push_back(stop);
    end
    foreach (vrf_state.deep[x]) begin
      if (vrf_state.deep[x] == 0) continue;
      points.push_back(x);
      if (x + 1 < DIRECT_ENTRIES) points.push_back(x + 1);
    end
    points.sort();
    runs = 0;
    foreach (points[i]) begin
      if (i > 0 && points[i] == points[i-1]) continue;
      address = '0;
      address[127:112] = 16'(points[i]);
      found = 0;
      for (int l = ROOT_BITS; l >= 1; l--) begin
        if (vrf_state.ordered.routes[FAMILY_IPV4].exists(tb_route_key(l, address))) begin
          found  = 1;
          result = vrf_state.ordered.routes[FAMILY_IPV4][tb_route_key(l, address)];
          length = l;
          break;
        end
      end
      child = vrf_state.deep.exists(16'(points[i])) && vrf_state.deep[16'(points[i])] > 0;
      if (runs == 0 || child || last_child || found != last_found
          || (found && (result != last_result || length != last_length)))
        runs++;
      last_child = child;
      last_found = found;
      last_result = result;
      last_length = length;
    end
    return runs;
  endfunction

  local function void set_allowed(kl_tb_command command, status_e expected);
    command.expected = expected;
    command.allowed  = '0;
    command.allowed[expected] = 1;
  endfunction

  local function kl_tb_change_unit new_unit(kl_tb_command command, longint at);
    kl_tb_change_unit unit;
    unit = new();
    unit.seq = command.seq;
    unit.key = command.key;
    unit.opened = at;
    unit.command = command;
    return unit;
  endfunction

  local function void ordered_apply(kl_tb_command_vrf vrf_state, kl_tb_change_op op);
    bit had;
    had = vrf_state.ordered.present(op.family, op.length, op.prefix);
    if (op.remove) vrf_state.ordered.remove(op.family, op.length, op.prefix);
    else vrf_state.ordered.add(op.family, op.length, op.prefix, op.result);
    if (op.family != FAMILY_IPV4 || op.length <= ROOT_BITS || host_route(op.family, op.length))
      return;
    if (op.remove && had) vrf_state.deep[op.prefix[127:112]]--;
    if (!op.remove && !had) begin
      if (vrf_state.deep.exists(op.prefix[127:112])) vrf_state.deep[op.prefix[127:112]]++;
      else vrf_state.deep[op.prefix[127:112]] = 1;
    end
  endfunction

  // a route change: status in command order, then its unit or its place in the transaction
  local function void route_queued(kl_tb_command command, longint at);
    kl_tb_command_vrf vrf_state;
    kl_tb_change_op op;
    kl_tb_change_unit unit;
    bit present;
    bit bad;
    int unsigned runs_before;
    bit capacity_possible;

    vrf_state = state(command.vrf);
    bad = !allows_length(command.family, command.length)
        || (command.address & ~tb_mask(command.length)) != '0
        || (command.opcode != OP_ROUTE_DELETE && command.result[RESULT_W-1]
            && command.result[NEXT_HOP_W-1:0] >= NUM_ECMP_GROUPS)
        || !vrf_state.ordered_enabled[command.family];
    if (bad) begin
      set_allowed(command, STATUS_BAD_COMMAND);
      return;
    end
    command.ordered = 1;
    command.key = route_key(command.family, command.length, command.address);

    // a staged host-route change counts whatever its outcome, and past the limit it is refused
    if (host_route(command.family, command.length) && vrf_state.txn != null) begin
      if (staged_host_changes() >= STAGED_HOST_CHANGES) begin
        set_allowed(command, STATUS_BUSY);
        return;
      end
      vrf_state.staged_host++;
    end

    vrf_state.last_seq[command.family][tb_route_key(command.length, command.address)] = command.seq;
    present = vrf_state.ordered.present(command.family, command.length, command.address);
    if (command.opcode == OP_ROUTE_ADD && present) begin
      set_allowed(command, STATUS_EXISTS);
      return;
    end
    if (command.opcode != OP_ROUTE_ADD && !present) begin
      set_allowed(command, STATUS_NOT_FOUND);
      return;
    end

    op = new();
    op.family = command.family;
    op.length = command.length;
    op.prefix = command.address;
    op.remove = command.opcode == OP_ROUTE_DELETE;
    op.result = command.result;

    unit = new_unit(command, at);
    unit.was_present = present;
    if (present)
      unit.old_result = vrf_state.ordered.routes[command.family][tb_route_key(
          command.length, command.address
      )];

    // a compact IPv4 root over its run limit refuses the change
    capacity_possible = command.family == FAMILY_IPV4 && !vrf_state.direct
        && !host_route(command.family, command.length)
        && (command.length <= ROOT_BITS || !vrf_state.deep.exists(command.address[127:112])
            || vrf_state.deep[command.address[127:112]] <= 1);
    if (capacity_possible) runs_before = root_runs(vrf_state);
    ordered_apply(vrf_state, op);
    if (capacity_possible && runs_before <= root_run_limit
        && root_runs(vrf_state) > root_run_limit) begin
      restore(vrf_state, unit);
      set_allowed(command, STATUS_CAPACITY);
      return;
    end

    set_allowed(command, STATUS_OK);

    // a host route's new copy may find no place in a full table, which depends on its hashes
    if (host_route(command.family, command.length) && command.opcode == OP_ROUTE_MODIFY)
      command.allowed[STATUS_CAPACITY] = 1;

    // the runs of an overlay depend on how far its drain has gone, which the model cannot see
    if (vrf_state.direct && command.family == FAMILY_IPV4) command.allowed[STATUS_CAPACITY] = 1;
    unit.ops.push_back(op);
    command.unit = unit;
    if (vrf_state.txn != null) begin
      vrf_state.txn.ops.push_back(op);
      command.txn = vrf_state.txn;
    end else begin
      vrf_state.units.push_back(unit);
    end
  endfunction

  // undo a route change in the command-order state
  local function void restore(kl_tb_command_vrf vrf_state, kl_tb_change_unit unit);
    kl_tb_change_op op;
    op = new();
    op.family = unit.command.family;
    op.length = unit.command.length;
    op.prefix = unit.command.address;
    op.remove = !unit.was_present;
    op.result = unit.old_result;
    ordered_apply(vrf_state, op);
  endfunction

  local function void configure_queued(kl_tb_command command, longint at);
    kl_tb_command_vrf vrf_state;
    kl_tb_change_unit unit;
    bit enable;
    bit direct;
    int unsigned index;
    action_e miss_action;
    bit owned_elsewhere;
    vrf_state = state(command.vrf);
    enable = command.operand_lo[0];
    direct = command.operand_lo[1];
    index = command.operand_lo[3:2];
    miss_action = action_e'(command.operand_lo[5:4]);
    command.key = ROOT_KEY;
    if (command.operand_lo[31:6] != 0 || !(miss_action inside {ACTION_DROP, ACTION_PUNT})
        || (!direct && index != 0)) begin
      set_allowed(command, STATUS_BAD_COMMAND);
      return;
    end
    command.ordered = 1;
    owned_elsewhere = direct && direct_owner.exists(index) && direct_owner[index] != command.vrf;
    if ((direct != vrf_state.direct || (direct && index != vrf_state.direct_index))
        && (vrf_state.ordered.size(FAMILY_IPV4) + vrf_state.ordered.size(FAMILY_IPV6) > 0
            || owned_elsewhere)) begin
      set_allowed(command, STATUS_BUSY);
      return;
    end
    set_allowed(command, STATUS_OK);
    unit = new_unit(command, at);
    unit.old_direct_index = vrf_state.direct_index;
    unit.old_enabled = vrf_state.ordered_enabled[command.family];
    unit.old_miss = vrf_state.ordered_miss[command.family];
    // An empty table gives up its direct root only once the root's entries are empty and its
    // overlay holds no run, so a refusal is allowed until its drain has published.
    if (vrf_state.direct && (!direct || index != vrf_state.direct_index)) begin
      command.allowed[STATUS_BUSY] = 1;
      unit.gives_up_direct = 1;
      direct_owner.delete(vrf_state.direct_index);
    end
    if (direct) direct_owner[index] = command.vrf;
    vrf_state.direct = direct;
    vrf_state.direct_index = index;
    vrf_state.ordered_enabled[command.family] = enable;
    vrf_state.ordered_miss[command.family] = miss_action;

    unit.configure = 1;
    unit.config_family = command.family;
    unit.enable = enable;
    unit.miss_action = miss_action;
    vrf_state.units.push_back(unit);
    command.unit = unit;
  endfunction

  local function void transaction_queued(kl_tb_command command, longint at);
    kl_tb_command_vrf vrf_state;
    vrf_state = state(command.vrf);
    command.key = ROOT_KEY;
    command.ordered = 1;
    if (command.opcode == OP_TXN_BEGIN) begin
      if (vrf_state.txn != null) begin
        set_allowed(command, STATUS_TXN_ORDER);
        return;
      end
      set_allowed(command, STATUS_OK);
      vrf_state.txn = new_unit(command, at);
      vrf_state.txn.barrier = 1;
    end else begin
      if (vrf_state.txn == null) begin
        set_allowed(command, STATUS_TXN_ORDER);
        return;
      end
      set_allowed(command, STATUS_OK);
      vrf_state.txn.seq = command.seq;
      vrf_state.txn.opened = at;
      vrf_state.txn.command = command;
      vrf_state.units.push_back(vrf_state.txn);
      command.unit = vrf_state.txn;
      vrf_state.txn = null;
      vrf_state.staged_host = 0;
    end
  endfunction

  // next-hop and ecmp writes go to the result log in command order
  local function void result_queued(kl_tb_command command, longint at);
    kl_tb_ecmp_group group;
    int unsigned index;
    int unsigned chunk;
    int unsigned last_member;
    bit decreasing;
    case (command.opcode)
      OP_NEXT_HOP_WRITE: begin
        if (command.operand_lo[31:18] != 0 || command.operand_hi != 0
            || command.operand_lo[17:16] == 2'd3) begin
          set_allowed(command, STATUS_BAD_COMMAND);
          return;
        end
        set_allowed(command, STATUS_OK);
        command.change = model.results.set_action(
            command.operand_lo[15:0],
            action_e'(command.operand_lo[17:16]),
            at,
            kl_tb_result_tables::NEVER,
            command.seq
        );
      end
      OP_ECMP_MEMBER_REPLACE: begin
        if (command.operand_lo[31:18] != 0 || command.operand_hi[31:16] != 0) begin
          set_allowed(command, STATUS_BAD_COMMAND);
          return;
        end
        set_allowed(command, STATUS_OK);
        index = command.operand_lo[11:0];
        group = model.results.current_group(index).copy();
        group.next_hop[command.operand_lo[17:12]] = command.operand_hi[15:0];
        command.change = model.results.set_group(index, group, at, kl_tb_result_tables::NEVER,
                                                 command.seq);
      end
      default: begin
        if (command.operand_lo[31:21] != 0 || command.operand_hi != 0) begin
          set_allowed(command, STATUS_BAD_COMMAND);
          return;
        end
        index = command.operand_lo[11:0];
        last_member = command.operand_lo[17:12];
        chunk = command.operand_lo[19:18];
        for (int unsigned i = 0; i < 16; i++) staging[16*chunk+i] = command.address[8*i+:8];
        decreasing = 0;
        for (int unsigned i = 0; i + 1 < last_member; i++)
          if (staging[i+1] < staging[i]) decreasing = 1;
        if (command.operand_lo[20] && decreasing) begin
          set_allowed(command, STATUS_BAD_COMMAND);
          return;
        end
        set_allowed(command, STATUS_OK);
        if (!command.operand_lo[20]) return;
        group = model.results.current_group(index).copy();
        group.last_member = 6'(last_member);
        foreach (group.boundary[i]) group.boundary[i] = staging[i];
        command.change = model.results.set_group(index, group, at, kl_tb_result_tables::NEVER,
                                                 command.seq);
      end
    endcase
  endfunction

  // called in push order, before the push is written; a result write that will be carried out is
  // a barrier for the completion order
  function void queued(kl_tb_command command, longint at);
    command.seq = next_seq++;
    command.queued = at;
    command.key = 0;
    command.ordered = 0;
    command.barrier = 0;
    command.unit = null;
    command.txn = null;
    command.change = null;
    if (command.raw) begin
      set_allowed(command, STATUS_BAD_COMMAND);
      return;
    end
    case (command.opcode)
      OP_ROUTE_ADD, OP_ROUTE_MODIFY, OP_ROUTE_DELETE: route_queued(command, at);
      OP_VRF_CONFIGURE: configure_queued(command, at);
      OP_TXN_BEGIN, OP_TXN_COMMIT: transaction_queued(command, at);
      OP_NEXT_HOP_WRITE, OP_ECMP_MEMBER_REPLACE, OP_ECMP_WEIGHT_WRITE:
      result_queued(command, at);
      default: set_allowed(command, STATUS_BAD_COMMAND);
    endcase
    if (host_memory_possible && command.is_route() && command.expected != STATUS_BAD_COMMAND)
      command.allowed[STATUS_HOST_MEMORY] = 1;
    if (fatal_possible && command.is_route() && command.expected != STATUS_BAD_COMMAND)
      command.allowed[STATUS_FATAL] = 1;
    if (class_capacity_possible && command.is_route() && command.opcode != OP_ROUTE_DELETE
        && command.length > ROOT_BITS && command.expected == STATUS_OK)
      command.allowed[STATUS_CAPACITY] = 1;
    if (root_capacity_possible && command.is_route() && command.opcode != OP_ROUTE_DELETE
        && command.length <= ROOT_BITS && command.expected == STATUS_OK)
      command.allowed[STATUS_CAPACITY] = 1;
    if (staged_delete_capacity_possible && command.opcode == OP_ROUTE_DELETE
        && command.txn != null && command.expected == STATUS_OK)
      command.allowed[STATUS_CAPACITY] = 1;
    command.barrier = command.is_result() && command.expected == STATUS_OK;
  endfunction

  // "" when the completion is one the model allows
  function string completed(kl_tb_command command);
    kl_tb_change_unit unit;
    if (!command.allows(command.status))
      return $sformatf(
          "%s completed with %s, expected %s",
          command.show(),
          kl_tb_command::status_name(command.status),
          command.allowed_names()
      );
    if (command.change != null) command.change.certain = command.completed;
    unit = command.unit;
    if (unit == null) return "";
    if (command.status == STATUS_OK) begin
      if (unit.command == command) unit.certain = command.completed;
      return "";
    end
    if (command.status == STATUS_FATAL && command.txn == null) begin
      fatal_open.push_back(command);
      return "";
    end
    if (unit.configure) return undo_configure(command);
    return undo(command);
  endfunction

  // A refused configuration that would have given up a direct root leaves the VRF as it was. It
  // runs alone, so no later command was decided on its outcome unless the test queued one early.
  local function string undo_configure(kl_tb_command command);
    kl_tb_change_unit unit;
    kl_tb_command_vrf vrf_state;
    unit = command.unit;
    vrf_state = state(command.vrf);
    unit.failed = 1;
    vrf_state.floor.delete(unit.seq);
    if (vrf_state.direct) direct_owner.delete(vrf_state.direct_index);
    vrf_state.direct = 1;
    vrf_state.direct_index = unit.old_direct_index;
    direct_owner[unit.old_direct_index] = command.vrf;
    vrf_state.ordered_enabled[command.family] = unit.old_enabled;
    vrf_state.ordered_miss[command.family] = unit.old_miss;
    return "";
  endfunction

  // a FATAL change found published or not, from the edge at
  function string settle(kl_tb_command command, bit published, longint at);
    foreach (fatal_open[i]) begin
      if (fatal_open[i] == command) begin
        fatal_open.delete(i);
        break;
      end
    end
    if (published) begin
      command.unit.certain = at;
      return "";
    end
    return undo(command);
  endfunction

  // an unforeseen failure: the change never happened
  local function string undo(kl_tb_command command);
    kl_tb_change_unit unit;
    kl_tb_command_vrf vrf_state;
    unit = command.unit;
    unforeseen_failures++;
    vrf_state = state(command.vrf);
    unit.failed = 1;
    vrf_state.floor.delete(unit.seq);
    if (command.txn != null) begin
      foreach (command.txn.ops[i]) begin
        if (command.txn.ops[i] == unit.ops[0]) begin
          command.txn.ops.delete(i);
          break;
        end
      end
    end
    if (vrf_state.last_seq[command.family][tb_route_key(command.length, command.address)]
        != command.seq)
      return $sformatf(
          "%s failed with %s after a later change of the same prefix was queued, which the model cannot follow",
          command.show(),
          kl_tb_command::status_name(command.status)
      );
    restore(vrf_state, unit);
    if (unit.seen_by != "")
      return $sformatf(
          "%s failed with %s, but lookup %s saw it",
          command.show(),
          kl_tb_command::status_name(command.status),
          unit.seen_by
      );
    return "";
  endfunction

  // before the op reaches the certain table
  local function void count_second_pass(kl_tb_command_vrf vrf_state, kl_tb_change_op op);
    bit [79:0] path;
    bit had;
    bit host;
    if (op.family != FAMILY_IPV6 || op.length <= FIRST_PASS_BITS) return;
    path = op.prefix[127:48];
    had = vrf_state.base.present(op.family, op.length, op.prefix);
    host = host_route(op.family, op.length);
    if (!op.remove && !had) begin
      if (vrf_state.second_pass[host].exists(path)) vrf_state.second_pass[host][path]++;
      else vrf_state.second_pass[host][path] = 1;
    end
    if (op.remove && had) begin
      vrf_state.second_pass[host][path]--;
      if (vrf_state.second_pass[host][path] == 0) vrf_state.second_pass[host].delete(path);
    end
  endfunction

  // Whether an IPv6 lookup recirculates: it does when the version it reads holds a prefix past
  // /80 under the address's first 80 bits. 0 and 1 hold for every version the lookup can read,
  // 2 means that a change not yet folded, or where a build B /128 lives, decides it.
  function int unsigned recirculation(kl_tb_lookup_request request, longint at);
    kl_tb_command_vrf vrf_state;
    kl_tb_change_unit unit;
    bit [79:0] path;
    if (request.family != FAMILY_IPV6) return 0;
    vrf_state = state(request.vrf);
    path = request.address[127:48];
    foreach (vrf_state.units[j]) begin
      unit = vrf_state.units[j];
      if (unit.failed || unit.opened > at) continue;
      if (unit.configure && unit.config_family == FAMILY_IPV6) return 2;
      foreach (unit.ops[i]) begin
        if (unit.ops[i].family == FAMILY_IPV6 && unit.ops[i].length > FIRST_PASS_BITS
            && unit.ops[i].prefix[127:48] == path)
          return 2;
      end
    end
    if (!vrf_state.enabled[FAMILY_IPV6]) return 0;
    if (vrf_state.second_pass[0].exists(path))
      return build_b && vrf_state.base.present(FAMILY_IPV6, 128, request.address) ? 2 : 1;
    return vrf_state.second_pass[1].exists(path) ? 2 : 0;
  endfunction

  local function void fold(kl_tb_command_vrf vrf_state, kl_tb_change_unit unit);
    units_folded++;
    if (unit.configure) begin
      vrf_state.enabled[unit.config_family] = unit.enable;
      vrf_state.miss_action[unit.config_family] = unit.miss_action;
    end
    foreach (unit.ops[i]) begin
      count_second_pass(vrf_state, unit.ops[i]);
      if (unit.ops[i].remove)
        vrf_state.base.remove(unit.ops[i].family, unit.ops[i].length, unit.ops[i].prefix);
      else
        vrf_state.base.add(unit.ops[i].family, unit.ops[i].length, unit.ops[i].prefix,
                           unit.ops[i].result);
    end
    vrf_state.floor.delete(unit.seq);
  endfunction

  // Smallest set of units that holds the chosen ones and everything ordered before them. Units of
  // one lock key are published in command order, and a transaction is ordered against every
  // change of its VRF.
  local function void closure(kl_tb_change_unit list[$], ref bit chosen[]);
    bit key_above[int];
    bit any_above;
    bit barrier_above;
    for (int j = list.size() - 1; j >= 0; j--) begin
      if (!chosen[j]) begin
        if (barrier_above || key_above.exists(list[j].key) || (list[j].barrier && any_above))
          chosen[j] = 1;
      end
      if (chosen[j]) begin
        any_above = 1;
        key_above[list[j].key] = 1;
        if (list[j].barrier) barrier_above = 1;
      end
    end
  endfunction

  // longest match over the certain table and the chosen units, applied in command order
  local function bit view_lookup(kl_tb_command_vrf vrf_state, kl_tb_change_unit list[$], bit chosen[],
                                 bit family, bit [ADDR_W-1:0] address,
                                 output kl_tb_result_t result, output int unsigned length);
    return range_lookup(vrf_state, list, chosen, family, address, 0,
                        kl_tb_route_table::max_length(family), result, length);
  endfunction

  // the same over prefix lengths from shortest to longest
  local function bit range_lookup(kl_tb_command_vrf vrf_state, kl_tb_change_unit list[$],
                                  bit chosen[], bit family, bit [ADDR_W-1:0] address,
                                  int unsigned shortest, int unsigned longest,
                                  output kl_tb_result_t result, output int unsigned length);
    kl_tb_route_key_t key;
    bit decided;
    bit present;
    kl_tb_change_op op;
    result = '0;
    length = 0;
    for (int l = int'(longest); l >= int'(shortest); l--) begin
      decided = 0;
      present = 0;
      for (int j = list.size() - 1; j >= 0 && !decided; j--) begin
        if (!chosen[j]) continue;
        for (int o = list[j].ops.size() - 1; o >= 0; o--) begin
          op = list[j].ops[o];
          if (op.family == family && op.length == l && op.covers(family, address)) begin
            decided = 1;
            present = !op.remove;
            result  = op.result;
            break;
          end
        end
      end
      if (!decided) begin
        key = tb_route_key(l, address);
        present = vrf_state.base.routes[family].exists(key);
        if (present) result = vrf_state.base.routes[family][key];
      end
      if (present) begin
        length = l;
        return 1;
      end
    end
    return 0;
  endfunction

  // the route part of a version: enabled, and the longest match
  local function void route_view(kl_tb_command_vrf vrf_state, kl_tb_change_unit list[$], bit chosen[],
                                 kl_tb_lookup_request request, output bit enabled,
                                 output action_e miss_action, output bit found,
                                 output kl_tb_result_t result, output int unsigned length);
    enabled = vrf_state.enabled[request.family];
    miss_action = vrf_state.miss_action[request.family];
    foreach (list[j]) begin
      if (chosen[j] && list[j].configure && list[j].config_family == request.family) begin
        enabled = list[j].enable;
        miss_action = list[j].miss_action;
      end
    end
    found = enabled && view_lookup(vrf_state, list, chosen, request.family, request.address,
                                   result, length);
  endfunction

  local function bit covers(kl_tb_change_unit unit, kl_tb_lookup_request request);
    if (unit.configure) return unit.config_family == request.family;
    foreach (unit.ops[i]) if (unit.ops[i].covers(request.family, request.address)) return 1;
    return 0;
  endfunction

  local function int unsigned max_seq(kl_tb_change_unit list[$], bit chosen[]);
    int unsigned highest;
    highest = 0;
    foreach (list[j]) if (chosen[j] && list[j].seq > highest) highest = list[j].seq;
    return highest;
  endfunction

  // response of a version
  local function kl_tb_lookup_response view_response(kl_tb_command_vrf vrf_state,
                                                     kl_tb_change_unit list[$], bit chosen[],
                                                     kl_tb_lookup_request request, longint k);
    bit enabled;
    action_e miss_action;
    bit found;
    kl_tb_result_t result;
    int unsigned length;
    route_view(vrf_state, list, chosen, request, enabled, miss_action, found, result, length);
    if (!found) return kl_tb_lookup_response::miss(miss_action);
    return model.resolve(result, length, request, k, k);
  endfunction

  // The window searched key by key, exactly as the search below would search it one version at a
  // time. With no transaction and no result write in the window, the covering changes of one lock
  // key decide the longest match over that key's lengths alone (the root's 0 to 16, or one
  // cluster's eight), so a version's response is the longest of the keys' own matches and the
  // versions are the product of each key's choices. Gives the number of versions, of those that
  // give the response, and the changes that all of them hold; 0 when the window does not factor.
  local function bit factor_window(kl_tb_command_vrf vrf_state, kl_tb_change_unit list[$],
                                   int covering[$], kl_tb_lookup_request request,
                                   kl_tb_lookup_response got, longint k, output longint versions,
                                   output longint matching, ref bit required[]);
    int unsigned ranges;
    int unsigned members[$][$];
    int key[$];
    bit chosen[];
    bit consistent[$][$];
    bit found[$][$];
    bit needed[$][$];
    kl_tb_result_t result[$][$];
    int unsigned length[$][$];
    longint none[$];
    longint options[$];
    longint above;
    longint below;
    longint ways;
    int unsigned low;
    int unsigned high;
    int unsigned range;
    int floor_position;
    bit fits;
    bit hit;
    kl_tb_result_t hit_result;
    int unsigned hit_length;
    bit enabled;
    action_e miss_action;
    versions = 0;
    matching = 0;
    foreach (list[j]) if (list[j].barrier) return 0;
    ranges = 1 + (kl_tb_route_table::max_length(request.family) - ROOT_BITS) / STRIDE_BITS;
    for (int unsigned r = 0; r < ranges; r++) begin
      members.push_back('{});
      key.push_back(r == 0 ? ROOT_KEY : 0);
    end
    foreach (covering[c]) begin
      range = 0;
      if (!list[covering[c]].configure && list[covering[c]].key != ROOT_KEY)
        range = (list[covering[c]].ops[0].length - ROOT_BITS - 1) / STRIDE_BITS + 1;
      members[range].push_back(covering[c]);
      key[range] = list[covering[c]].key;
    end

    // each key's own match for every prefix of its covering changes; a prefix that leaves out a
    // change before one on the floor is not a version
    for (int unsigned r = 0; r < ranges; r++) begin
      low  = r == 0 ? 0 : ROOT_BITS + STRIDE_BITS * (r - 1) + 1;
      high = r == 0 ? ROOT_BITS : low + STRIDE_BITS - 1;
      floor_position = -1;
      foreach (list[j])
        if (list[j].key == key[r] && vrf_state.floor.exists(list[j].seq)) floor_position = j;
      consistent.push_back('{});
      found.push_back('{});
      needed.push_back('{});
      result.push_back('{});
      length.push_back('{});
      none.push_back(0);
      options.push_back(0);
      for (int unsigned count = 0; count <= members[r].size(); count++) begin
        chosen = new[list.size()];
        foreach (chosen[j]) chosen[j] = vrf_state.floor.exists(list[j].seq);
        for (int unsigned m = 0; m < count; m++) chosen[members[r][m]] = 1;
        fits = 1;
        foreach (members[r][m])
          if (int'(members[r][m]) < floor_position && !chosen[members[r][m]]) fits = 0;
        hit = range_lookup(vrf_state, list, chosen, request.family, request.address, low, high,
                           hit_result, hit_length);
        consistent[r].push_back(fits);
        found[r].push_back(hit);
        needed[r].push_back(0);
        result[r].push_back(hit_result);
        length[r].push_back(hit_length);
        if (!fits) continue;
        options[r]++;
        if (!hit) none[r]++;
      end
    end

    // the root's choice also sets the family's enable and miss action; every product of choices
    // that gives the response marks its choices as needed
    for (int unsigned count = 0; count <= members[0].size(); count++) begin
      if (!consistent[0][count]) continue;
      chosen = new[list.size()];
      foreach (chosen[j]) chosen[j] = vrf_state.floor.exists(list[j].seq);
      for (int unsigned m = 0; m < count; m++) chosen[members[0][m]] = 1;
      route_view(vrf_state, list, chosen, request, enabled, miss_action, hit, hit_result,
                 hit_length);
      below = 1;
      for (int unsigned r = 1; r < ranges; r++) below *= options[r];
      versions += below;
      if (!enabled) begin
        if (!kl_tb_lookup_response::miss(miss_action).same(got)) continue;
        matching += below;
        needed[0][count] = 1;
        for (int unsigned r = 1; r < ranges; r++)
          foreach (needed[r][c]) if (consistent[r][c]) needed[r][c] = 1;
        continue;
      end
      above = 1;
      for (int unsigned r = ranges - 1; r >= 1; r--) begin
        below /= options[r];
        foreach (found[r][c]) begin
          if (!consistent[r][c] || !found[r][c]) continue;
          if (!model.resolve(result[r][c], length[r][c], request, k, k).same(got)) continue;
          ways = above * below;
          if (ways == 0) continue;
          matching += ways;
          needed[0][count] = 1;
          needed[r][c] = 1;
          for (int unsigned a = r + 1; a < ranges; a++)
            foreach (needed[a][d]) if (consistent[a][d] && !found[a][d]) needed[a][d] = 1;
          for (int unsigned b = 1; b < r; b++)
            foreach (needed[b][d]) if (consistent[b][d]) needed[b][d] = 1;
        end
        above *= none[r];
      end
      if (above == 0) continue;
      if (found[0][count] ?
          model.resolve(result[0][count], length[0][count], request, k, k).same(got) :
          kl_tb_lookup_response::miss(miss_action).same(got)) begin
        matching += above;
        needed[0][count] = 1;
        for (int unsigned a = 1; a < ranges; a++)
          foreach (needed[a][d]) if (consistent[a][d] && !found[a][d]) needed[a][d] = 1;
      end
    end

    // A change is needed when every version that gives the response holds it. Keys are
    // independent, so that is the closure of each key's shortest needed prefix.
    required = new[list.size()];
    foreach (required[j]) required[j] = vrf_state.floor.exists(list[j].seq);
    if (matching == 0) return 1;
    for (int unsigned r = 0; r < ranges; r++) begin
      foreach (needed[r][c]) begin
        if (!needed[r][c]) continue;
        for (int unsigned m = 0; m < c; m++) required[members[r][m]] = 1;
        break;
      end
    end
    closure(list, required);
    return 1;
  endfunction

  // the window of a lookup the search gave up on: the covering changes in command order, each
  // with the response of the version that holds it and every earlier one, and the next change
  // queued after the response
  local function string window_report(kl_tb_command_vrf vrf_state, kl_tb_change_unit list[$],
                                      int covering[$], kl_tb_lookup_request request,
                                      kl_tb_lookup_response got,
                                      longint responded, longint k_floor, longint k_high);
    bit chosen[];
    bit needed[];
    longint versions;
    longint matching;
    kl_tb_change_unit later[$];
    string text;
    string mark;
    text = $sformatf("; answered at %0d with %s", responded, got.show());
    if (k_floor != k_high)
      text = {text, $sformatf(" (result writes %0d to %0d in the window, versions not counted)",
                              k_floor, k_high)};
    else if (factor_window(vrf_state, list, covering, request, got, k_floor, versions, matching,
                           needed))
      text = {text, $sformatf(" (%0d versions, %0d of them give the response)", versions,
                              matching)};
    else text = {text, " (a transaction is in the window, versions not counted)"};
    chosen = new[list.size()];
    foreach (chosen[j]) chosen[j] = vrf_state.floor.exists(list[j].seq);
    text = {text, $sformatf("\n  certain table and floor: %s",
                            view_response(vrf_state, list, chosen, request, k_floor).show())};
    foreach (covering[c]) begin
      chosen[covering[c]] = 1;
      mark = vrf_state.floor.exists(list[covering[c]].seq) ? " (floor)" : "";
      text = {
        text,
        $sformatf(
            "\n  + %s queued at %0d, certain at %0d%s: %s",
            list[covering[c]].command == null ? "?" : list[covering[c]].command.show(),
            list[covering[c]].opened,
            list[covering[c]].certain,
            mark,
            view_response(vrf_state, list, chosen, request, k_floor).show()
        )
      };
    end
    foreach (vrf_state.units[j]) begin
      if (vrf_state.units[j].opened > responded && covers(vrf_state.units[j], request)) begin
        later.push_back(vrf_state.units[j]);
        break;
      end
    end
    if (later.size() == 0) text = {text, "\n  no covering change queued after the response"};
    else begin
      chosen = new[list.size() + 1];
      foreach (list[j]) chosen[j] = 1;
      chosen[list.size()] = 1;
      list.push_back(later[0]);
      text = {
        text,
        $sformatf(
            "\n  next, outside the window: %s queued at %0d, certain at %0d: %s",
            later[0].command == null ? "?" : later[0].command.show(),
            later[0].opened,
            later[0].certain,
            view_response(vrf_state, list, chosen, request, k_floor).show()
        )
      };
    end
    return text;
  endfunction

  // "" when the response equals the longest match of some version the lookup could have seen
  function string check(kl_tb_lookup_request request, kl_tb_lookup_response got, longint responded);
    kl_tb_command_vrf vrf_state;
    kl_tb_change_unit list[$];
    kl_tb_change_unit keep[$];
    int covering[$];
    int group_of[$];
    int group_size[$];
    int group_key[$];
    int counts[$];
    bit chosen[];
    bit closed[];
    bit required[];
    bit matched;
    bit consistent;
    int unsigned tried;
    longint estimate;
    bit factored_now;
    longint versions;
    longint matching;
    longint k_low;
    longint k_high;
    longint k_floor;
    kl_tb_result_change write;
    kl_tb_lookup_response expected;
    string wanted[$];
    string text;
    int g;
    bit carry;
    bit viewed;
    bit enabled;
    bit found;
    action_e miss_action;
    kl_tb_result_t result;
    int unsigned length;
    int unsigned shown;

    vrf_state = state(request.vrf);

    // fold what every later lookup sees, drop what failed
    foreach (vrf_state.units[j]) begin
      if (vrf_state.units[j].failed) continue;
      if (vrf_state.units[j].certain <= request.admitted) fold(vrf_state, vrf_state.units[j]);
      else keep.push_back(vrf_state.units[j]);
    end
    vrf_state.units = keep;

    foreach (vrf_state.units[j]) if (vrf_state.units[j].opened <= responded) list.push_back(
          vrf_state.units[j]);
    chosen = new[list.size()];
    closed = new[list.size()];
    required = new[list.size()];
    foreach (required[j]) required[j] = 1;

    // covering units, grouped by lock key; each group contributes a prefix in command order
    foreach (list[j]) begin
      if (!covers(list[j], request)) continue;
      covering.push_back(j);
      g = -1;
      foreach (group_key[i]) if (group_key[i] == (list[j].barrier ? -1 : list[j].key)) g = i;
      if (g < 0) begin
        group_key.push_back(list[j].barrier ? -1 : list[j].key);
        group_size.push_back(0);
        g = group_key.size() - 1;
      end
      group_of.push_back(g);
      group_size[g]++;
    end
    foreach (group_size[i]) counts.push_back(0);
    if (covering.size() > 0) open_units_seen++;

    k_floor = model.results.applied_by(request.admitted);
    k_high = model.results.opened_by(responded);
    matched = 0;
    tried = 0;

    // a window too large to search one version at a time is searched key by key where it can be
    estimate = 1;
    foreach (group_size[i]) if (estimate <= search_limit) estimate *= group_size[i] + 1;
    factored_now = 0;
    if (estimate > search_limit && k_floor == k_high)
      factored_now = factor_window(vrf_state, list, covering, request, got, k_floor, versions,
                                   matching, required);
    if (factored_now) begin
      factored++;
      if (matching == 0)
        return $sformatf(
            "%s admitted at %0d: got %s, which no version of the window gives%s",
            request.show(),
            request.admitted,
            got.show(),
            window_report(vrf_state, list, covering, request, got, responded, k_floor, k_high)
        );
      matched = 1;
    end else begin
      do begin
        int seen_in_group[$];
        foreach (chosen[j]) chosen[j] = vrf_state.floor.exists(list[j].seq);
        foreach (counts[i]) seen_in_group.push_back(0);
        foreach (covering[c]) begin
          g = group_of[c];
          if (seen_in_group[g] < counts[g]) chosen[covering[c]] = 1;
          seen_in_group[g]++;
        end
        // the chosen covering set must survive the closure, and so on for every result write
        viewed = 0;
        for (longint k2 = k_floor; k2 <= k_high; k2++) begin
          write = k2 > k_floor ? model.results.entry(k2 - 1) : null;
          closed = chosen;
          if (write != null && write.seq != 0)
            foreach (list[j]) if (list[j].seq < write.seq) closed[j] = 1;
          closure(list, closed);
          consistent = 1;
          foreach (covering[c]) if (closed[covering[c]] != chosen[covering[c]]) consistent = 0;
          if (!consistent) continue;
          k_low = model.results.before_seq(max_seq(list, closed));
          if (k_low < k_floor) k_low = k_floor;
          if (!viewed) begin
            route_view(vrf_state, list, closed, request, enabled, miss_action, found, result,
                       length);
            viewed = 1;
          end
          for (longint k1 = k_low; k1 <= k2; k1++) begin
            // the group read matters only for an ecmp result
            if (k1 > k_low && !(found && result[RESULT_W-1])) break;
            tried++;
            if (tried > search_limit) break;
            if (!found) expected = kl_tb_lookup_response::miss(miss_action);
            else expected = model.resolve(result, length, request, k1, k2);
            if (expected.same(got)) begin
              matched = 1;
              foreach (required[j]) required[j] &= closed[j];
            end else if (shown < 8) begin
              shown++;
              text = expected.show();
              if (!(text inside {wanted})) wanted.push_back(text);
            end
          end
        end
        if (tried > search_limit)
          return $sformatf(
              "%s admitted at %0d: more than %0d candidate versions, beyond the scoreboard's search%s",
              request.show(),
              request.admitted,
              search_limit,
              window_report(vrf_state, list, covering, request, got, responded, k_floor, k_high)
          );

        // next choice
        carry = 1;
        foreach (counts[i]) begin
          if (!carry) break;
          counts[i]++;
          if (counts[i] > group_size[i]) counts[i] = 0;
          else carry = 0;
        end
      end while (!carry);
      searches += tried;

      // +FACTOR_CHECK compares the search by key with the search above wherever both apply
      if (factor_check && k_floor == k_high && covering.size() > 0
          && factor_window(vrf_state, list, covering, request, got, k_floor, versions, matching,
                           closed)) begin
        consistent = 1;
        foreach (closed[j]) if (matched && closed[j] != required[j]) consistent = 0;
        if ((matching > 0) != matched || (matched && !consistent))
          return $sformatf("%s admitted at %0d: the search by key disagrees (%0d matching)%s",
                           request.show(), request.admitted, matching,
                           window_report(vrf_state, list, covering, request, got, responded,
                                         k_floor, k_high));
        factor_checks++;
      end
    end

    if (!matched) begin
      text = "";
      foreach (wanted[i]) text = {text, " ", wanted[i]};
      text = {text, $sformatf(" (%0d uncertain changes cover it", covering.size())};
      foreach (covering[c])
        text = {
          text,
          $sformatf(
              "; %s queued at %0d, certain at %0d",
              list[covering[c]].command == null ? "?" : list[covering[c]].command.show(),
              list[covering[c]].opened,
              list[covering[c]].certain
          )
        };
      text = {text, ")"};
      return $sformatf(
          "%s admitted at %0d: got %s, expected one of%s",
          request.show(),
          request.admitted,
          got.show(),
          text
      );
    end

    // what every explanation needed was published before this lookup's admission ended
    foreach (required[j]) begin
      if (!required[j]) continue;
      vrf_state.floor[list[j].seq] = 1;
      if (list[j].seen_by == "")
        list[j].seen_by = $sformatf("%s admitted at %0d", request.show(), request.admitted);
    end
    if (list.size() > 0 && covering.size() > 0) kl_tb_coverage::hit("scoreboard.command_window");
    return "";
  endfunction

  function string figures();
    return $sformatf(
        "command model: units folded=%0d lookups with open changes=%0d versions tried=%0d windows searched by key=%0d (compared %0d) unforeseen failures=%0d",
        units_folded,
        open_units_seen,
        searches,
        factored,
        factor_checks,
        unforeseen_failures
    );
  endfunction

endclass
