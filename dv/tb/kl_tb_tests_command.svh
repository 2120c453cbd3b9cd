// route changes, next-hop and ECMP writes and transactions through commands
virtual class kl_tb_command_test extends kl_tb_test;

  int interrupt_mode = -1;
  int unsigned host_errors_expected;
  bit fatal_expected;
  bit leaks_possible;
  bit [15:0] pools[int unsigned][$];
  kl_tb_route_key_t known[int unsigned][$];
  int unsigned audits;

  // units a test leaked on purpose, by class, that the audit finds in use but not held
  int unsigned leaked_units[int unsigned];

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    longint status_every;
    env.watchdog = 4000000;
    void'($value$plusargs("WATCHDOG=%d", env.watchdog));
    env.start();
    env.reset(8);
    env.wait_init();
    setup();
    if ($value$plusargs("STATUS_EVERY=%d", status_every))
      fork
        watch_status(status_every);
      join_none
    body();
    env.commands.wait_idle();
    env.wait_lookups_done();
    closing_checks();
    kl_tb_report::note(env.commands.figures());
    kl_tb_report::note(env.model.commands.figures());
    finish();
  endtask

  task setup();
    env.write_ok(REG_RECORD_BASE_LO, 32'(kl_tb_random::next()) & 32'hffff_f000);
    env.write_ok(REG_RECORD_BASE_HI, 32'(kl_tb_random::range(1, 255)));
    env.commands.use_interrupt = interrupt_mode < 0 ? kl_tb_random::chance(50) : interrupt_mode == 1;
    kl_tb_coverage::hit(env.commands.use_interrupt ? "cmd.interrupt" : "cmd.polling");
    next_hops(1, 2000);
    random_groups(1, 16, 1, 2000);
    routes.group_high = 16;
    routes.group_percent = 8;
    env.commands.start();
  endtask

  // Update-side state at a fixed interval, for a run that stalls: the agent's oldest outstanding
  // command and the CSR counts. Classes are listed with their free and deferred counts where these
  // differ from the counts after initialization.
  task watch_status(longint every);
    localparam int unsigned CLASSES = kl_tb_unit_audit::CLASSES;
    bit [31:0] status;
    bit [31:0] cpl_count;
    bit [31:0] cmd_free;
    bit [31:0] accepted;
    bit [31:0] failed;
    bit [31:0] flips;
    bit [31:0] free;
    bit [31:0] deferred;
    string oldest;
    string classes;
    forever begin
      env.wait_cycles(every);
      env.read_ok(REG_STATUS, status);
      env.read_ok(REG_CPL_COUNT, cpl_count);
      env.read_ok(REG_CMD_FREE, cmd_free);
      env.read_ok(REG_CMD_ACCEPTED, accepted);
      env.read_ok(REG_CMD_FAILED, failed);
      env.read_ok(REG_FLIPS, flips);
      classes = "";
      for (int unsigned c = 0; c < CLASSES; c++) begin
        env.write_ok(REG_FREE_SELECT, 32'(c));
        env.read_ok(REG_FREE_COUNT, free);
        env.read_ok(REG_DEFERRED_COUNT, deferred);
        if (free == kl_tb_unit_audit::initial_free(c) && deferred == 0) continue;
        classes = {classes, $sformatf(" [%0d %s] %0d %0d", c, kl_tb_unit_audit::class_name(c),
                                      free, deferred)};
      end
      oldest = "none";
      if (env.commands.outstanding.size() > 0)
        oldest = $sformatf("%s queued at %0d", env.commands.outstanding[0].show(),
                           env.commands.outstanding[0].queued);
      kl_tb_report::note($sformatf(
                         "status: pushed=%0d completed=%0d outstanding=%0d last completion at %0d, oldest %s; STATUS=%08h CPL_COUNT=%0d CMD_FREE=%0d CMD_ACCEPTED=%0d CMD_FAILED=%0d FLIPS=%0d; classes free, deferred:%s",
                         env.commands.pushed,
                         env.commands.completed,
                         env.commands.outstanding.size(),
                         env.commands.last_completion,
                         oldest,
                         status,
                         cpl_count,
                         cmd_free,
                         accepted,
                         failed,
                         flips,
                         classes
                         ));
    end
  endtask

  // counters and FIFO levels once every command has completed
  task closing_checks();
    bit [31:0] value;
    if (env.commands.loopback != null) return;
    env.read_ok(REG_CMD_ACCEPTED, value);
    if (value != env.commands.pushed)
      kl_tb_report::fail($sformatf(
                         "CMD_ACCEPTED reads %0d after %0d commands", value, env.commands.pushed));
    env.read_ok(REG_CMD_FAILED, value);
    if (value != env.commands.failed)
      kl_tb_report::fail($sformatf(
                         "CMD_FAILED reads %0d after %0d failed completions",
                         value,
                         env.commands.failed
                         ));
    env.read_ok(REG_CPL_COUNT, value);
    if (value != 0) kl_tb_report::fail($sformatf("CPL_COUNT reads %0d at the end", value));
    env.read_ok(REG_CMD_FREE, value);
    if (value != 64) kl_tb_report::fail($sformatf("CMD_FREE reads %0d at the end", value));
    env.read_ok(REG_STATUS, value);
    if (value[3:1] != (fatal_expected ? 3'b001 : 3'b000) || value[22:16] != 0 || value[30:24] != 0)
      kl_tb_report::fail($sformatf("STATUS reads %08h at the end", value));
    env.read_ok(REG_IRQ_STATUS, value);
    if (value[0]) kl_tb_report::fail("IRQ_STATUS bit 0 set with the completion FIFO empty");
    env.read_ok(REG_UNIT_LEAKS, value);
    if (!leaks_possible && value != 0)
      kl_tb_report::fail($sformatf("UNIT_LEAKS reads %0d with no memory error injected", value));
    env.read_ok(REG_HOST_ERRORS, value);
    if (host_errors_expected == 0 && value != 0)
      kl_tb_report::fail($sformatf("HOST_ERRORS reads %0d with no error injected", value));
  endtask

  // Units held by the tables against the allocator's counts, with no command outstanding and the
  // update side at rest. A pool is compared in quarters: four per run line less the free and
  // deferred quarters that its quarter class reads. Where nothing of a pool is deferred or leaked,
  // its half, line and leaf-backed classes must read the halves and whole lines that the quarters
  // not held leave. A list is compared in units. Counts are read again after a grace period before
  // a difference is called a leak. Record numbers are not counted, and units in leaked_units are
  // expected in use.
  task audit_units(string point);
    localparam int unsigned CLASSES = kl_tb_unit_audit::CLASSES;
    localparam int unsigned POOLS = kl_tb_unit_audit::POOLS;
    localparam int unsigned GRACE = 2000;
    kl_tb_unit_audit audit;
    bit [31:0] free[CLASSES];
    bit [31:0] deferred[CLASSES];
    int unsigned leaked[POOLS];
    int unsigned used;
    int unsigned total;
    int unsigned quarters;
    int unsigned whole;
    int unsigned whole_leaf;
    int unsigned halves;
    int quarter_class;
    int half_class;
    int line_class;
    int leaf_class;
    int pool;
    string differences;
    string usage;
    env.commands.wait_idle();
    audit = new(env.image.backdoor);
    foreach (leaked[p]) leaked[p] = 0;
    foreach (leaked_units[c]) begin
      pool = kl_tb_unit_audit::pool_of(c);
      if (pool >= 0) leaked[pool] += leaked_units[c] * kl_tb_unit_audit::kind_quarters(c);
    end
    for (int unsigned attempt = 0; attempt < 2; attempt++) begin
      if (attempt > 0) env.wait_cycles(GRACE);
      wait_update_idle();
      for (int unsigned c = 0; c < CLASSES; c++) begin
        env.write_ok(REG_FREE_SELECT, 32'(c));
        env.read_ok(REG_FREE_COUNT, free[c]);
        env.read_ok(REG_DEFERRED_COUNT, deferred[c]);
      end
      audit.count();
      differences = "";
      usage = "";
      total = 0;

      // pools in quarters
      for (int unsigned p = 0; p < POOLS; p++) begin
        quarter_class = kl_tb_unit_audit::pool_class(p, kl_tb_unit_audit::KIND_QUARTER);
        half_class = kl_tb_unit_audit::pool_class(p, kl_tb_unit_audit::KIND_HALF);
        line_class = kl_tb_unit_audit::pool_class(p, kl_tb_unit_audit::KIND_LINE);
        leaf_class = kl_tb_unit_audit::pool_class(p, kl_tb_unit_audit::KIND_LEAF_LINE);
        used = 4 * kl_tb_unit_audit::pool_lines(p) - free[quarter_class] - deferred[quarter_class]
            - leaked[p];
        total += audit.held_quarters[p];
        if (used != 0 || audit.held_quarters[p] != 0)
          usage = {usage, $sformatf(
                   " [%s] %0d quarters (%0d quarter, %0d half, %0d line, %0d leaf-backed line nodes)",
                   kl_tb_unit_audit::pool_name(p), used, audit.held[quarter_class],
                   audit.held[half_class], audit.held[line_class],
                   leaf_class < 0 ? 0 : audit.held[leaf_class])};
        if (used != audit.held_quarters[p])
          differences = {differences, $sformatf(
                         " %s: %0d quarters in use, %0d held (free %0d, deferred %0d, %0d run lines);",
                         kl_tb_unit_audit::pool_name(p), used, audit.held_quarters[p],
                         free[quarter_class], deferred[quarter_class],
                         kl_tb_unit_audit::pool_lines(p))};
        if (deferred[half_class] != 0 || deferred[line_class] != 0
            || (leaf_class >= 0 && deferred[leaf_class] != 0))
          differences = {differences, $sformatf(
                         " %s: DEFERRED_COUNT of the half, line or leaf-backed class is not 0;",
                         kl_tb_unit_audit::pool_name(p))};
        if (used != audit.held_quarters[p] || deferred[quarter_class] != 0 || leaked[p] != 0)
          continue;
        audit.free_shape(p, quarters, whole, whole_leaf, halves);
        if (free[half_class] != halves || free[line_class] != whole
            || (leaf_class >= 0 && free[leaf_class] != whole_leaf))
          differences = {differences, $sformatf(
                         " %s: %0d free halves, %0d whole lines, %0d whole leaf-backed lines, the held nodes leave %0d, %0d and %0d;",
                         kl_tb_unit_audit::pool_name(p), free[half_class], free[line_class],
                         leaf_class < 0 ? 0 : free[leaf_class], halves, whole, whole_leaf)};
      end

      // lists in units
      for (int unsigned c = 0; c < kl_tb_unit_audit::RECORD_CLASS; c++) begin
        if (kl_tb_unit_audit::pool_of(c) >= 0) continue;
        used = kl_tb_unit_audit::list_units(c) - free[c] - deferred[c];
        if (leaked_units.exists(c)) used -= leaked_units[c];
        if (used != 0 || audit.held[c] != 0)
          usage = {usage, $sformatf(" [%0d %s] %0d", c, kl_tb_unit_audit::class_name(c), used)};
        if (used != audit.held[c])
          differences = {differences, $sformatf(
                         " class %0d (%s): %0d in use, %0d held (free %0d, deferred %0d, units %0d);",
                         c, kl_tb_unit_audit::class_name(c), used, audit.held[c], free[c],
                         deferred[c], kl_tb_unit_audit::list_units(c))};
      end
      if (differences == "" && audit.faults.size() == 0) break;
    end
    audits++;
    kl_tb_report::note($sformatf(
                       "unit audit %s: %0d pool quarters held, %0d units on transaction chains, records in use %0d; in use:%s",
                       point,
                       total,
                       audit.on_chains,
                       kl_tb_unit_audit::RECORD_UNITS - free[kl_tb_unit_audit::RECORD_CLASS]
                           - deferred[kl_tb_unit_audit::RECORD_CLASS],
                       usage
                       ));
    foreach (audit.faults[i]) begin
      if (i < 8) kl_tb_report::note($sformatf("unit audit %s: %s", point, audit.faults[i]));
    end
    if (audit.faults.size() > 0)
      kl_tb_report::fail($sformatf("unit audit %s: %0d unreadable or overlapping node pointers",
                                   point, audit.faults.size()));
    if (differences != "")
      kl_tb_report::fail($sformatf("unit audit %s, after the grace period:%s", point, differences));
  endtask

  // no context busy and the publisher idle for eight cycles in a row
  task wait_update_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      env.wait_cycles(1);
      quiet = env.image.backdoor.update_idle() ? quiet + 1 : 0;
    end
  endtask

  // command builders
  function kl_tb_command route_command(opcode_e opcode, int unsigned vrf, bit [ADDR_W-1:0] address,
                                       int unsigned length, kl_tb_result_t result = 0,
                                       bit family = FAMILY_IPV4);
    kl_tb_command command;
    command = new();
    command.opcode = opcode;
    command.vrf = vrf;
    command.family = family;
    command.length = length;
    command.address = address;
    command.result = result;
    return command;
  endfunction

  function kl_tb_command configure_command(int unsigned vrf, bit enable, action_e miss_action,
                                           bit direct = 0, int unsigned direct_index = 0,
                                           bit family = FAMILY_IPV4);
    kl_tb_command command;
    command = new();
    command.opcode = OP_VRF_CONFIGURE;
    command.vrf = vrf;
    command.family = family;
    command.operand_lo = {26'd0, 2'(miss_action), 2'(direct_index), direct, enable};
    return command;
  endfunction

  function kl_tb_command next_hop_command(int unsigned index, action_e action);
    kl_tb_command command;
    command = new();
    command.opcode = OP_NEXT_HOP_WRITE;
    command.operand_lo = {14'd0, 2'(action), 16'(index)};
    return command;
  endfunction

  function kl_tb_command member_command(int unsigned group, int unsigned member,
                                        int unsigned next_hop);
    kl_tb_command command;
    command = new();
    command.opcode = OP_ECMP_MEMBER_REPLACE;
    command.operand_lo = {14'd0, 6'(member), 12'(group)};
    command.operand_hi = {16'd0, 16'(next_hop)};
    return command;
  endfunction

  function kl_tb_command weight_command(int unsigned group, int unsigned last_member,
                                        int unsigned chunk, bit apply, bit [7:0] boundary[63]);
    kl_tb_command command;
    command = new();
    command.opcode = OP_ECMP_WEIGHT_WRITE;
    command.operand_lo = {11'd0, apply, 2'(chunk), 6'(last_member), 12'(group)};
    command.address = '0;
    for (int unsigned i = 0; i < 16; i++) begin
      if (16 * chunk + i < ECMP_BOUNDARIES) command.address[8*i+:8] = boundary[16*chunk+i];
    end
    return command;
  endfunction

  function kl_tb_command transaction_command(opcode_e opcode, int unsigned vrf);
    kl_tb_command command;
    command = new();
    command.opcode = opcode;
    command.vrf = vrf;
    return command;
  endfunction

  // push; an add also gives the lookup generator a new key
  task send(kl_tb_command command, bit wait_done = 0);
    kl_tb_route_key_t key;
    env.commands.push(command);
    if (command.is_route() && command.family == FAMILY_IPV4 && command.allows(STATUS_OK)
        && command.opcode == OP_ROUTE_ADD) begin
      key = tb_route_key(command.length, command.address);
      env.lookup.generator.add_key(command.vrf, key);
      known[command.vrf].push_back(key);
    end
    if (wait_done) env.commands.wait_done(command);
  endtask

  task add(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length, kl_tb_result_t result,
           bit wait_done = 0);
    send(route_command(OP_ROUTE_ADD, vrf, address, length, result), wait_done);
  endtask

  task modify(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length,
              kl_tb_result_t result, bit wait_done = 0);
    send(route_command(OP_ROUTE_MODIFY, vrf, address, length, result), wait_done);
  endtask

  task remove(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length,
              bit wait_done = 0);
    send(route_command(OP_ROUTE_DELETE, vrf, address, length), wait_done);
  endtask

  task configure_vrf(int unsigned vrf, action_e miss_action, bit direct = 0,
                     int unsigned direct_index = 0, bit family = FAMILY_IPV4);
    send(configure_command(vrf, 1, miss_action, direct, direct_index, family), 1);
  endtask

  task write_weights(int unsigned group, int unsigned last_member, bit [7:0] boundary[63],
                     bit wait_done = 0);
    for (int unsigned chunk = 0; chunk < 4; chunk++)
      send(weight_command(group, last_member, chunk, chunk == 3, boundary), wait_done && chunk == 3);
  endtask

  // nondecreasing boundaries below the last member
  function void random_boundaries(int unsigned last_member, output bit [7:0] boundary[63]);
    bit [7:0] value;
    value = 0;
    foreach (boundary[i]) begin
      if (i < last_member) begin
        if (!kl_tb_random::chance(15)) value = 8'(kl_tb_random::range(int'(value), 255));
        boundary[i] = value;
      end else begin
        boundary[i] = 8'(kl_tb_random::next());
      end
    end
  endfunction

  function bit present(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length);
    return env.model.commands.ordered(vrf).present(FAMILY_IPV4, length, address);
  endfunction

  // a command to this prefix has not completed yet
  function bit pending(int unsigned vrf, kl_tb_route_key_t key);
    foreach (env.commands.outstanding[i]) begin
      kl_tb_command command;
      command = env.commands.outstanding[i];
      if (command.is_route() && command.vrf == vrf
          && tb_route_key(command.length, command.address) == key)
        return 1;
    end
    return 0;
  endfunction

  // lookups inside a prefix, at both of its edges and just outside it
  function void probe(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length,
                      int unsigned count = 6);
    bit [ADDR_W-1:0] mask;
    bit [ADDR_W-1:0] low;
    bit [ADDR_W-1:0] high;
    mask = tb_mask(length);
    low  = address & mask;
    high = low | (~mask & {32'hffff_ffff, 96'd0});
    env.lookup.push(vrf, FAMILY_IPV4, low, HASH_W'(kl_tb_random::next()));
    env.lookup.push(vrf, FAMILY_IPV4, high, HASH_W'(kl_tb_random::next()));
    if (length > 0) begin
      env.lookup.push(vrf, FAMILY_IPV4, low - {32'd1, 96'd0}, HASH_W'(kl_tb_random::next()));
      env.lookup.push(vrf, FAMILY_IPV4, high + {32'd1, 96'd0}, HASH_W'(kl_tb_random::next()));
    end
    for (int unsigned i = 0; i < count; i++) begin
      env.lookup.push(vrf, FAMILY_IPV4, low | (kl_tb_random::bits128() & ~mask),
                      HASH_W'(kl_tb_random::next()));
    end
  endfunction

  // directed lookups admitted and answered, while random traffic may go on
  task wait_directed();
    while (env.lookup.directed.size() > 0) env.wait_cycles(1);
    env.wait_cycles(LOOKUP_LATENCY + 200);
  endtask

  // an IPv4 prefix under one of the VRF's /16s
  function void random_prefix(int unsigned vrf, output bit [ADDR_W-1:0] address,
                              output int unsigned length);
    length = routes.ipv4_length();
    if (length < 16 && !kl_tb_random::chance(15)) length = 16;
    address = kl_tb_random::bits128();
    if (pools.exists(vrf) && pools[vrf].size() > 0) address[127:112] = pools[vrf][kl_tb_random::below(pools[vrf].size())];
    address &= tb_mask(length);
  endfunction

  // one random change: mostly adds early, a mix later, some that must fail
  task random_change(int unsigned vrf, int unsigned fail_percent = 5, bit avoid_pending = 0,
                     int unsigned add_percent = 45);
    bit [ADDR_W-1:0] address;
    int unsigned length;
    kl_tb_route_key_t key;
    int unsigned roll;
    for (int unsigned tries = 0; tries < 20; tries++) begin
      roll = kl_tb_random::below(100);
      if (roll < add_percent || known[vrf].size() == 0) begin
        random_prefix(vrf, address, length);
      end else begin
        key = known[vrf][kl_tb_random::below(known[vrf].size())];
        length = key[ADDR_W+:LENGTH_W];
        address = key[ADDR_W-1:0];
      end
      if (avoid_pending && pending(vrf, tb_route_key(length, address))) continue;
      if (kl_tb_random::chance(fail_percent)) begin
        if (present(vrf, address, length)) add(vrf, address, length, routes.result());
        else if (kl_tb_random::chance(50)) remove(vrf, address, length);
        else modify(vrf, address, length, routes.result());
      end else if (!present(vrf, address, length)) begin
        add(vrf, address, length, routes.result());
      end else if (kl_tb_random::chance(50)) begin
        modify(vrf, address, length, routes.result());
      end else begin
        remove(vrf, address, length);
      end
      return;
    end
  endtask

  task compact_vrfs(int unsigned first, int unsigned count, int unsigned pool_size);
    bit [15:0] pool[$];
    for (int unsigned v = first; v < first + count; v++) begin
      configure_vrf(v, kl_tb_random::chance(50) ? ACTION_DROP : ACTION_PUNT);
      kl_tb_route_generator::make_pool(pool_size, pool);
      pools[v] = pool;
    end
  endtask

endclass

class kl_tb_test_cmd_route_basic extends kl_tb_command_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_MODIFY.OK",
        "cmd.ROUTE_DELETE.OK",
        "cmd.ROUTE_ADD.EXISTS",
        "cmd.ROUTE_MODIFY.NOT_FOUND",
        "cmd.ROUTE_DELETE.NOT_FOUND",
        "cmd.ROUTE_ADD.BAD_COMMAND",
        "cmd.ROUTE_ADD.CAPACITY",
        "cmd.VRF_CONFIGURE.OK",
        "scoreboard.command_window"
    };
  endfunction

  virtual task body();
    bit [ADDR_W-1:0] base;
    bit [ADDR_W-1:0] address[33];
    kl_tb_command command;
    bit [31:0] value;

    // a route to a VRF that is not configured
    add(201, ipv4(10, 0, 0, 0), 8, 5, 1);
    configure_vrf(200, ACTION_PUNT);
    start_traffic('{200, 201}, 100, 100);
    env.lookup.generator.random_percent = 25;

    // every length, added, checked, modified, checked
    base = ipv4(10, 77, 200, 129);
    for (int unsigned l = 0; l <= 32; l++) begin
      address[l] = base & tb_mask(l);
      add(200, address[l], l, RESULT_W'(100 + l), 1);
      probe(200, address[l], l);
    end
    for (int unsigned l = 0; l <= 32; l++) begin
      modify(200, address[l], l, RESULT_W'(300 + l), 1);
      probe(200, address[l], l);
    end
    modify(200, address[24], 24, {1'b1, 16'd3}, 1);
    probe(200, address[24], 24, 30);

    // statuses
    add(200, address[20], 20, 9, 1);
    modify(200, ipv4(10, 77, 0, 0), 17, 9, 1);
    remove(200, ipv4(11, 0, 0, 0), 8, 1);
    send(route_command(OP_ROUTE_ADD, 200, ipv4(10, 1, 1, 1), 33, 9), 1);
    send(route_command(OP_ROUTE_ADD, 200, ipv4(10, 1, 1, 1), 24, 9), 1);
    send(route_command(OP_ROUTE_ADD, 200, ipv4(10, 1, 1, 0), 24, {1'b1, 16'd4096}), 1);
    command = route_command(OP_ROUTE_ADD, 200, ipv4(10, 1, 2, 0), 24, 9);
    command.encode();
    command.words[0][7:4] = 4'h1;
    command.raw = 1;
    send(command, 1);
    command = route_command(OP_ROUTE_ADD, 200, ipv4(10, 1, 2, 0), 24, 9);
    command.encode();
    command.words[1][31] = 1'b1;
    command.raw = 1;
    send(command, 1);
    command = new();
    command.opcode = opcode_e'(4'hf);
    command.encode();
    command.raw = 1;
    send(command, 1);
    send(next_hop_command(7, ACTION_RSVD), 1);
    send(configure_command(200, 1, ACTION_RSVD), 1);
    probe(200, ipv4(10, 1, 1, 0), 24);

    // deletes, inner first
    for (int l = 32; l >= 0; l--) begin
      remove(200, address[l], l, 1);
      probe(200, address[l], l);
    end

    // a compact root filled to its run limit: one child /16 in every other /16
    configure_vrf(202, ACTION_DROP);
    start_traffic('{200, 202}, 100, 100);
    for (int unsigned i = 0; i < 258; i++) begin
      if (i == 238) env.commands.wait_idle();
      add(202, ipv4(20 + i / 128, (2 * i + 1) % 256, 5, 0), 24, RESULT_W'(1 + i), i >= 238);
    end
    env.commands.wait_idle();
    remove(202, ipv4(20, 3, 5, 0), 24, 1);
    add(202, ipv4(22, 7, 5, 0), 24, 77, 1);
    probe(202, ipv4(22, 7, 5, 0), 24);
    stop_traffic();

    env.read_ok(REG_FLIPS, value);
    if (value == 0 && env.commands.loopback == null)
      kl_tb_report::fail("FLIPS reads 0 after route changes");
    kl_tb_report::note($sformatf("FLIPS reads %0d", value));
  endtask

endclass

// A commit pushed behind root-level adds of two other VRFs, and a begin of a fourth VRF right
// behind the commit, all without waiting. Every command must complete OK within the command
// watchdog. A random phase follows with begins right after other VRFs' commits.
class kl_tb_test_publisher_commit_then_begin extends kl_tb_command_test;

  localparam int unsigned FIRST = 720;
  localparam int unsigned VRFS = 5;

  bit open[int unsigned];
  kl_tb_command commits[$];

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
    required = '{"cmd.TXN_BEGIN.OK", "cmd.TXN_COMMIT.OK", "cmd.ROUTE_ADD.OK"};
  endfunction

  local task expect_ok(kl_tb_command batch[$], string what);
    foreach (batch[i]) env.commands.wait_done(batch[i]);
    foreach (batch[i]) begin
      if (batch[i].status != STATUS_OK)
        kl_tb_report::fail($sformatf(
                           "%s: %s completed %s", what, batch[i].show(),
                           kl_tb_command::status_name(batch[i].status)));
    end
  endtask

  // begin A, adds of a /6 in B and a /7 in C, commit A, begin D
  local task directed_round(int unsigned round, int unsigned a, int unsigned b, int unsigned c,
                            int unsigned d);
    kl_tb_command batch[$];
    bit [ADDR_W-1:0] wide;
    bit [ADDR_W-1:0] narrow;
    wide = ipv4(4 * (round + 1), 0, 0, 0);
    narrow = ipv4(128 + 2 * round, 0, 0, 0);
    batch.push_back(transaction_command(OP_TXN_BEGIN, a));
    batch.push_back(route_command(OP_ROUTE_ADD, b, wide, 6, routes.result()));
    batch.push_back(route_command(OP_ROUTE_ADD, c, narrow, 7, routes.result()));
    batch.push_back(transaction_command(OP_TXN_COMMIT, a));
    batch.push_back(transaction_command(OP_TXN_BEGIN, d));
    foreach (batch[i]) send(batch[i]);
    expect_ok(batch, $sformatf("round %0d", round));
    kl_tb_report::note($sformatf(
                       "round %0d: begin %0d, adds %0d and %0d, commit %0d, begin %0d completed at edges %0d %0d %0d %0d %0d",
                       round, a, b, c, a, d, batch[0].completed, batch[1].completed,
                       batch[2].completed, batch[3].completed, batch[4].completed));

    // close D's transaction
    batch.delete();
    batch.push_back(transaction_command(OP_TXN_COMMIT, d));
    send(batch[0]);
    expect_ok(batch, $sformatf("round %0d", round));
    probe(b, wide, 6, 20);
    probe(c, narrow, 7, 20);
  endtask

  // a root-level change of one VRF, inside its transaction or not
  local task root_change(int unsigned vrf);
    bit [ADDR_W-1:0] address;
    int unsigned length;
    length = kl_tb_random::range(1, 16);
    address = kl_tb_random::bits128() & tb_mask(length);
    if (!present(vrf, address, length)) add(vrf, address, length, routes.result());
    else if (kl_tb_random::chance(50)) modify(vrf, address, length, routes.result());
    else remove(vrf, address, length);
  endtask

  local function int unsigned open_count();
    int unsigned count;
    count = 0;
    foreach (open[v]) count += open[v];
    return count;
  endfunction

  local function int unsigned pick(bit want_open);
    int unsigned choices[$];
    for (int unsigned v = FIRST; v < FIRST + VRFS; v++) if (open[v] == want_open) choices.push_back(v);
    if (choices.size() == 0) return 0;
    return choices[kl_tb_random::below(choices.size())];
  endfunction

  // a transaction counts as open until its commit completes, so a begin sent before an earlier
  // commit completes would meet up to four open transactions and may be refused with BUSY
  local task commits_done();
    foreach (commits[i]) env.commands.wait_done(commits[i]);
    commits.delete();
  endtask

  local task random_phase(int unsigned steps);
    int unsigned vrf;
    int unsigned next;
    kl_tb_command commit;
    for (int unsigned v = FIRST; v < FIRST + VRFS; v++) open[v] = 0;
    for (int unsigned i = 0; i < steps; i++) begin
      vrf = pick(1);
      if (vrf != 0 && kl_tb_random::chance(35)) begin
        commits_done();
        // root-level changes of two other VRFs, then a commit and at once a begin of another VRF
        for (int unsigned k = 0; k < 2; k++) begin
          next = FIRST + kl_tb_random::below(VRFS);
          while (next == vrf) next = FIRST + kl_tb_random::below(VRFS);
          root_change(next);
        end
        commit = transaction_command(OP_TXN_COMMIT, vrf);
        send(commit);
        commits.push_back(commit);
        open[vrf] = 0;
        next = pick(0);
        while (next == vrf) next = pick(0);
        send(transaction_command(OP_TXN_BEGIN, next));
        open[next] = 1;
      end else if (open_count() < 3 && kl_tb_random::chance(25)) begin
        commits_done();
        vrf = pick(0);
        send(transaction_command(OP_TXN_BEGIN, vrf));
        open[vrf] = 1;
      end else begin
        vrf = FIRST + kl_tb_random::below(VRFS);
        if (kl_tb_random::chance(70)) root_change(vrf);
        else random_change(vrf, 3, 0, 60);
      end
      if (kl_tb_random::chance(10)) env.wait_cycles(kl_tb_random::range(0, 600));
    end
    foreach (open[v]) if (open[v]) send(transaction_command(OP_TXN_COMMIT, v));
    env.commands.wait_idle();
  endtask

  virtual task body();
    int unsigned vrfs[$];
    int unsigned roles[4];
    env.commands.gap_max = 0;
    env.csr.max_delay = 1;
    for (int unsigned v = FIRST; v < FIRST + VRFS; v++) begin
      configure_vrf(v, kl_tb_random::chance(50) ? ACTION_DROP : ACTION_PUNT);
      pools[v] = '{16'(16'h0a00 + v - FIRST), 16'(16'h1400 + v - FIRST)};
      vrfs.push_back(v);
    end
    start_traffic(vrfs, 100, 100);
    env.wait_cycles(200);

    for (int unsigned round = 0; round < 4; round++) begin
      foreach (roles[r]) roles[r] = FIRST + (round + r) % VRFS;
      directed_round(round, roles[0], roles[1], roles[2], roles[3]);
      env.wait_cycles(kl_tb_random::range(100, 500));
    end

    random_phase(120);
    env.wait_cycles(300);
    stop_traffic();
  endtask

endclass
