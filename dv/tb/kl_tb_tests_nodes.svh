// route changes ordered per node and the shared run-line pool, through commands
virtual class kl_tb_node_test extends kl_tb_ipv6_command_test;

  bit watching;
  int unsigned peak_busy;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  function bit [ADDR_W-1:0] ipv6(bit [15:0] g0, bit [15:0] g1, bit [15:0] g2 = 0,
                                 bit [15:0] g3 = 0);
    return {g0, g1, g2, g3, 64'd0};
  endfunction

  // push by family, so that an add gives its own family's generator a key
  task issue(kl_tb_command command, bit wait_done = 0);
    if (command.family == FAMILY_IPV6) send6(command, wait_done);
    else send(command, wait_done);
  endtask

  task issue_all(kl_tb_command commands[$]);
    foreach (commands[i]) issue(commands[i]);
  endtask

  task wait_all(kl_tb_command commands[$]);
    foreach (commands[i]) env.commands.wait_done(commands[i]);
  endtask

  function void probe_all(kl_tb_command commands[$], int unsigned count = 4);
    foreach (commands[i]) begin
      if (!commands[i].is_route()) continue;
      if (commands[i].family == FAMILY_IPV6)
        probe6(commands[i].vrf, commands[i].address, commands[i].length, count);
      else probe(commands[i].vrf, commands[i].address, commands[i].length, count);
    end
  endfunction

  function void expect_status(kl_tb_command command, status_e status);
    if (command.status != status)
      kl_tb_report::fail($sformatf(
                         "%s completed with %s, expected %s",
                         command.show(),
                         kl_tb_command::status_name(
                             command.status
                         ),
                         kl_tb_command::status_name(
                             status
                         )
                         ));
  endfunction

  // pushed together, each expected with one status, then probed
  task run_all(string label, kl_tb_command list[$], status_e status);
    issue_all(list);
    wait_all(list);
    foreach (list[i]) expect_status(list[i], status);
    kl_tb_report::note($sformatf(
                       "%s: %0d commands completed with %s at edge %0d",
                       label,
                       list.size(),
                       kl_tb_command::status_name(
                           status
                       ),
                       env.cycle
                       ));
    probe_all(list, 2);
    wait_directed();
  endtask

  task read_class(int unsigned unit_class, output int unsigned free, output int unsigned deferred);
    bit [31:0] value;
    env.write_ok(REG_FREE_SELECT, 32'(unit_class));
    env.read_ok(REG_FREE_COUNT, value);
    free = value;
    env.read_ok(REG_DEFERRED_COUNT, value);
    deferred = value;
  endtask

  // Adds pushed in order until one completes with CAPACITY, which the model allows from the add
  // numbered sure on. Gives the adds pushed and the number of the first refused one (0 for none).
  task fill_until_capacity(kl_tb_command adds[$], int unsigned sure, int unsigned every,
                           output kl_tb_command pushed[$], output int unsigned first_capacity);
    int unsigned refused;
    refused = env.commands.status_count[STATUS_CAPACITY];
    pushed = {};
    foreach (adds[k]) begin
      if (k == sure) begin
        env.commands.wait_idle();
        env.model.commands.class_capacity_possible = 1;
      end
      issue(adds[k]);
      pushed.push_back(adds[k]);
      if (env.commands.status_count[STATUS_CAPACITY] > refused) break;
      if (k % every == every - 1)
        kl_tb_report::note($sformatf("%0d adds pushed at edge %0d", k + 1, env.cycle));
    end
    env.commands.wait_idle();
    first_capacity = 0;
    foreach (pushed[i]) begin
      if (pushed[i].status == STATUS_CAPACITY) begin
        first_capacity = i + 1;
        break;
      end
    end
  endtask

  // Adds pushed one at a time after a fill, until one is refused alone, so that no change in
  // flight held growth when it was refused. Gives the adds pushed.
  task adds_until_lone_refusal(kl_tb_command adds[$], output kl_tb_command pushed[$],
                               output bit refused);
    pushed  = {};
    refused = 0;
    foreach (adds[k]) begin
      issue(adds[k], 1);
      pushed.push_back(adds[k]);
      if (adds[k].status == STATUS_CAPACITY) begin
        refused = 1;
        break;
      end
    end
  endtask

  // whole free lines of a stage's pool (categories F and L) and its free and deferred quarters
  task read_pool(int unsigned stage, output int unsigned whole, output int unsigned quarters,
                 output int unsigned deferred);
    int unsigned lines;
    int unsigned leaf_lines;
    int unsigned ignored;
    read_class(kl_tb_unit_audit::STAGE_CLASSES * (stage - 1) + kl_tb_unit_audit::KIND_LINE, lines,
               ignored);
    read_class(kl_tb_unit_audit::STAGE_CLASSES * (stage - 1) + kl_tb_unit_audit::KIND_LEAF_LINE,
               leaf_lines, ignored);
    whole = lines + leaf_lines;
    read_class(kl_tb_unit_audit::STAGE_CLASSES * (stage - 1) + kl_tb_unit_audit::KIND_QUARTER,
               quarters, deferred);
  endtask

  // the most change contexts busy at once while watching is set
  task watch_contexts();
    int unsigned busy;
    while (watching) begin
      env.wait_cycles(1);
      busy = env.image.backdoor.busy_contexts();
      if (busy > peak_busy) peak_busy = busy;
    end
  endtask

  // mean cycles from push to completion, one change at a time
  task single_latency(kl_tb_command commands[$], output real mean);
    longint total;
    total = 0;
    foreach (commands[i]) begin
      issue(commands[i], 1);
      total += commands[i].completed - commands[i].pushed;
    end
    mean = real'(total) / commands.size();
  endtask

  // A batch pushed at once. The changes in flight at once are taken as the batch size times the
  // single-change latency over the span from the first push to the last completion.
  task batch(string label, kl_tb_command commands[$], real single, output real overlap);
    longint first;
    longint last;
    peak_busy = 0;
    watching  = 1;
    fork
      watch_contexts();
    join_none
    issue_all(commands);
    wait_all(commands);
    watching = 0;
    first = commands[0].pushed;
    last = 0;
    foreach (commands[i]) begin
      if (commands[i].pushed < first) first = commands[i].pushed;
      if (commands[i].completed > last) last = commands[i].completed;
    end
    overlap = commands.size() * single / real'(last - first);
    kl_tb_report::note($sformatf(
                       "overlap %s: %0d changes in %0d cycles, single change %0.0f cycles, changes in flight at once %0.2f, busy contexts at most %0d",
                       label,
                       commands.size(),
                       last - first,
                       single,
                       overlap,
                       peak_busy
                       ));
    env.wait_cycles(2);
  endtask

endclass

class kl_tb_test_node_siblings extends kl_tb_node_test;

  localparam int unsigned VRF = 800;
  localparam int unsigned SIBLINGS = 16;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    kl_tb_command list[$];
    real single4;
    real single6;
    real one16;
    real spread;
    real under32;
    configure_both(VRF, ACTION_PUNT);

    // /24s of the 10.1/16 cluster, one /32 in each of 32 /24s, one /32 under 16 other /16s and a
    // /48 in each of 32 /40s of 2001:db8::/32
    for (int unsigned i = 0; i < 8; i++) add(VRF, ipv4(10, 1, i, 0), 24, routes.result());
    for (int unsigned i = 0; i < 2 * SIBLINGS; i++)
      add(VRF, ipv4(10, 1, 32 + i, 1), 32, routes.result());
    for (int unsigned i = 0; i < SIBLINGS; i++)
      add(VRF, ipv4(10, 100 + i, 5, 1), 32, routes.result());
    for (int unsigned i = 0; i < 2 * SIBLINGS; i++)
      add6(VRF, ipv6(16'h2001, 16'h0db8, {8'(i), 8'h00}), 48, routes.result());
    env.commands.wait_idle();
    env.lookup.generator.ipv6_percent = 40;
    start_traffic('{VRF}, 100, 100);

    list = {};
    for (int unsigned i = 0; i < 4; i++)
      list.push_back(route_command(
                     OP_ROUTE_ADD, VRF, ipv4(10, 1, 32 + SIBLINGS + i, 9), 32, routes.result()));
    single_latency(list, single4);
    list = {};
    for (int unsigned i = 0; i < 4; i++)
      list.push_back(route6_command(
                     OP_ROUTE_ADD,
                     VRF,
                     ipv6(
                         16'h2001, 16'h0db8, {8'(SIBLINGS + i), 8'h01}
                     ),
                     48,
                     routes.result()
                     ));
    single_latency(list, single6);

    // /32s in different /24s of one /16 together with changes of the /16's own cluster
    list = {};
    for (int unsigned i = 0; i < SIBLINGS - 4; i++)
      list.push_back(route_command(OP_ROUTE_ADD, VRF, ipv4(10, 1, 32 + i, 20), 32, routes.result()
                     ));
    for (int unsigned i = 0; i < 4; i++)
      list.insert(3 * i, route_command(OP_ROUTE_MODIFY, VRF, ipv4(10, 1, i, 0), 24, routes.result()
                  ));
    batch("IPv4 under 10.1/16", list, single4, one16);
    probe_all(list);

    list = {};
    for (int unsigned i = 0; i < SIBLINGS; i++)
      list.push_back(route_command(OP_ROUTE_ADD, VRF, ipv4(10, 100 + i, 5, 20), 32, routes.result()
                     ));
    batch("IPv4 under 16 /16s", list, single4, spread);
    probe_all(list);

    list = {};
    for (int unsigned i = 0; i < SIBLINGS; i++)
      list.push_back(
          route6_command(
          OP_ROUTE_ADD, VRF, ipv6(16'h2001, 16'h0db8, {8'(i), 8'h01}), 48, routes.result()));
    batch("IPv6 /48s under 2001:db8::/32", list, single6, under32);
    probe_all(list);

    wait_directed6();
    stop_traffic();
    if (one16 < 2.0)
      kl_tb_report::fail($sformatf(
                         "changes of sibling clusters under one /16 ran %0.2f at once (under 16 /16s %0.2f), so they serialize",
                         one16,
                         spread
                         ));
    if (under32 < 2.0)
      kl_tb_report::fail($sformatf(
                         "IPv6 changes of sibling clusters under one /32 ran %0.2f at once, so they serialize",
                         under32
                         ));
  endtask

endclass

class kl_tb_test_node_header_pair extends kl_tb_node_test;

  localparam int unsigned VRF = 810;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    kl_tb_command list[$];
    kl_tb_command full;
    kl_tb_command below;
    kl_tb_command full6;
    kl_tb_command below6;
    configure_both(VRF, ACTION_DROP);

    // 10.1.2.0/24 over 10.1.2.1/32, and 2001:db8:1::/48 over 2001:db8:1:100::/56, so that the
    // child clusters start with a header leaf
    add(VRF, ipv4(10, 1, 2, 0), 24, routes.result());
    add(VRF, ipv4(10, 1, 2, 1), 32, routes.result());
    add(VRF, ipv4(10, 1, 3, 0), 24, routes.result());
    add6(VRF, ipv6(16'h2001, 16'h0db8, 16'h0001), 48, routes.result());
    add6(VRF, ipv6(16'h2001, 16'h0db8, 16'h0001, 16'h0100), 56, routes.result());
    env.commands.wait_idle();
    env.lookup.generator.ipv6_percent = 40;
    start_traffic('{VRF}, 100, 100);

    for (int unsigned round = 0; round < 6; round++) begin
      full = route_command(OP_ROUTE_MODIFY, VRF, ipv4(10, 1, 2, 0), 24, routes.result());
      below = route_command(OP_ROUTE_ADD, VRF, ipv4(10, 1, 2, 2 + round), 32, routes.result());
      full6 = route6_command(OP_ROUTE_MODIFY, VRF, ipv6(16'h2001, 16'h0db8, 16'h0001), 48,
                             routes.result());
      below6 = route6_command(
          OP_ROUTE_ADD,
          VRF,
          ipv6(
              16'h2001, 16'h0db8, 16'h0001, 16'(16'h0200 + 16'h0100 * round)
          ),
          56,
          routes.result()
      );
      if (round % 2 == 0) list = '{full, below, full6, below6};
      else list = '{below, full, below6, full6};
      issue_all(list);
      for (int unsigned i = 0; i < 8; i++) probe(VRF, ipv4(10, 1, 2, 0), 24, 4);
      wait_all(list);
      kl_tb_report::note($sformatf(
                         "round %0d: full-length change pushed %s, completed %s",
                         round,
                         string'(round % 2 == 0 ? "first" : "second"),
                         string'(full.completed < below.completed ? "first" : "second")
                         ));

      // both changes must show once both have completed
      probe(VRF, ipv4(10, 1, 2, 0), 24, 40);
      probe_all(list, 8);
      wait_directed6();
    end
    stop_traffic();
  endtask

endclass

class kl_tb_test_node_two_creators extends kl_tb_node_test;

  localparam int unsigned VRF = 820;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.OK"};
  endfunction

  // record numbers in use, read with the update side at rest after an audit
  task records_in_use(output int unsigned used);
    bit [31:0] free;
    bit [31:0] deferred;
    env.write_ok(REG_FREE_SELECT, 32'(kl_tb_unit_audit::RECORD_CLASS));
    env.read_ok(REG_FREE_COUNT, free);
    env.read_ok(REG_DEFERRED_COUNT, deferred);
    used = kl_tb_unit_audit::RECORD_UNITS - free - deferred;
  endtask

  virtual task body();
    kl_tb_command list[$];
    int unsigned held_before;
    int unsigned held_after;
    int unsigned created;
    configure_both(VRF, ACTION_PUNT);
    add(VRF, ipv4(10, 2, 1, 0), 24, routes.result());
    add6(VRF, ipv6(16'h2001, 16'h0db8), 32, routes.result());
    env.commands.wait_idle();
    wait_update_idle();
    records_in_use(held_before);
    env.lookup.generator.ipv6_percent = 40;
    start_traffic('{VRF}, 100, 100);

    // each round under /16s with nothing below them
    for (int unsigned round = 0; round < 4; round++) begin
      list = {};
      list.push_back(route_command(
                     OP_ROUTE_ADD, VRF, ipv4(10, 10 + round, 2, 1), 32, routes.result()));
      list.push_back(route_command(
                     OP_ROUTE_ADD, VRF, ipv4(10, 10 + round, 5, 0), 24, routes.result()));
      list.push_back(
          route6_command(
          OP_ROUTE_ADD, VRF, ipv6(16'(16'h2100 + round), 16'h0002, 16'h0001), 48, routes.result()));
      list.push_back(route6_command(
                     OP_ROUTE_ADD, VRF, ipv6(16'(16'h2100 + round), 16'h0500), 24, routes.result()
                     ));
      if (round % 2 == 1) list.reverse();
      issue_all(list);
      wait_all(list);
      probe_all(list, 8);
      wait_directed6();
      audit_units($sformatf("after round %0d", round));

      // one record per new cluster: two IPv4 and four IPv6, and the first round's /8 sub-record
      records_in_use(held_after);
      created = round == 0 ? 7 : 6;
      if (held_after - held_before != created)
        kl_tb_report::fail($sformatf(
                           "round %0d took %0d record numbers for %0d new records",
                           round,
                           held_after - held_before,
                           created
                           ));
      held_before = held_after;
    end
    stop_traffic();
  endtask

endclass

class kl_tb_test_node_txn_fence extends kl_tb_node_test;

  localparam int unsigned VRF = 830;
  localparam int unsigned OTHER = 831;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.TXN_BEGIN.OK", "cmd.TXN_COMMIT.OK"};
  endfunction

  // new clusters of another VRF, so that the record cache writes back and drops older records
  task crowd_cache(int unsigned round);
    for (int unsigned i = 0; i < 40; i++)
      add(OTHER, ipv4(20 + round, i, 1, 1), 32, routes.result());
    env.commands.wait_idle();
  endtask

  virtual task body();
    kl_tb_command list[$];
    kl_tb_command slow;
    kl_tb_command commit;
    int unsigned reads;
    longint waited;
    configure_both(VRF, ACTION_DROP);
    configure_vrf(OTHER, ACTION_DROP);
    add(VRF, ipv4(10, 1, 2, 0), 24, routes.result());
    add(VRF, ipv4(10, 1, 2, 5), 32, routes.result());
    add(VRF, ipv4(10, 1, 3, 0), 24, routes.result());
    add(VRF, ipv4(10, 1, 3, 5), 32, routes.result());
    add6(VRF, ipv6(16'h2001, 16'h0db8, 16'h0001), 48, routes.result());
    env.commands.wait_idle();
    crowd_cache(0);
    env.lookup.generator.ipv6_percent = 20;
    start_traffic('{VRF, OTHER}, 100, 100);

    for (int unsigned round = 0; round < 4; round++) begin
      // a change held by a slow record read, or a deep IPv6 change
      if (round < 2) begin
        env.host.read_latency_min = 4000;
        env.host.read_latency_max = 5000;
        slow = route_command(OP_ROUTE_ADD, VRF, ipv4(10, 1, 2, 10 + round), 32, routes.result());
      end else begin
        slow = route6_command(
            OP_ROUTE_ADD,
            VRF,
            ipv6(
                16'h2001, 16'h0db8, 16'h0001, 16'(round)
            ) | 128'(round),
            128,
            routes.result()
        );
      end
      reads = env.host.read_count;
      issue(slow);
      waited = env.cycle;
      while (env.host.read_count == reads && env.cycle - waited < 400) env.wait_cycles(1);
      env.host.read_latency_min = 50;
      env.host.read_latency_max = 400;
      kl_tb_report::note($sformatf(
                         "round %0d: %s, %0d record reads issued in its first %0d cycles",
                         round,
                         slow.show(),
                         env.host.read_count - reads,
                         env.cycle - waited
                         ));

      // a transaction under the same /16, one change in the slow change's cluster
      list = {};
      list.push_back(transaction_command(OP_TXN_BEGIN, VRF));
      list.push_back(route_command(
                     OP_ROUTE_ADD, VRF, ipv4(10, 1, 3, 10 + round), 32, routes.result()));
      list.push_back(route_command(
                     OP_ROUTE_ADD, VRF, ipv4(10, 1, 2, 20 + round), 32, routes.result()));
      list.push_back(route_command(OP_ROUTE_MODIFY, VRF, ipv4(10, 1, 2, 0), 24, routes.result()));
      list.push_back(route_command(OP_ROUTE_MODIFY, VRF, ipv4(10, 1, 3, 5), 32, routes.result()));
      commit = transaction_command(OP_TXN_COMMIT, VRF);
      list.push_back(commit);
      issue_all(list);
      while (!commit.done) begin
        probe_all(list, 2);
        env.wait_cycles(200);
      end
      list.push_back(slow);
      wait_all(list);
      kl_tb_report::note($sformatf(
                         "round %0d: slow change completed %0d cycles %s the commit",
                         round,
                         slow.completed > commit.completed ? slow.completed - commit.completed
                             : commit.completed - slow.completed,
                         string'(slow.completed > commit.completed ? "after" : "before")
                         ));
      probe_all(list, 8);
      wait_directed6();
      crowd_cache(round + 1);
    end
    stop_traffic();
  endtask

endclass

class kl_tb_test_node_removed_wait extends kl_tb_node_test;

  localparam int unsigned VRF = 840;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    kl_tb_command list[$];
    configure_both(VRF, ACTION_PUNT);

    // clusters that hold a single route: 10.1.(10+r).0/24 with one /32, 10.(20+r)/16 with one
    // /24, and 2001:db8:(r+1)::/48 with one /56
    add(VRF, ipv4(10, 1, 2, 0), 24, routes.result());
    for (int unsigned r = 0; r < 4; r++) begin
      add(VRF, ipv4(10, 1, 10 + r, 5), 32, routes.result());
      add(VRF, ipv4(10, 20 + r, 3, 0), 24, routes.result());
      add6(VRF, ipv6(16'h2001, 16'h0db8, 16'(r + 1), 16'h0100), 56, routes.result());
    end
    env.commands.wait_idle();
    env.lookup.generator.ipv6_percent = 30;
    start_traffic('{VRF}, 100, 100);

    for (int unsigned r = 0; r < 4; r++) begin
      list = {};
      list.push_back(route_command(OP_ROUTE_DELETE, VRF, ipv4(10, 1, 10 + r, 5), 32));
      list.push_back(route_command(OP_ROUTE_ADD, VRF, ipv4(10, 1, 10 + r, 9), 32, routes.result()));
      if (r % 2 == 1)
        list.push_back(route_command(OP_ROUTE_ADD, VRF, ipv4(10, 1, 10 + r, 5), 32, routes.result()
                       ));
      list.push_back(route_command(OP_ROUTE_DELETE, VRF, ipv4(10, 20 + r, 3, 0), 24));
      list.push_back(route_command(OP_ROUTE_ADD, VRF, ipv4(10, 20 + r, 4, 1), 32, routes.result()));
      list.push_back(route_command(OP_ROUTE_ADD, VRF, ipv4(10, 20 + r, 3, 0), 24, routes.result()));
      list.push_back(route6_command(
                     OP_ROUTE_DELETE, VRF, ipv6(16'h2001, 16'h0db8, 16'(r + 1), 16'h0100), 56));
      list.push_back(
          route6_command(
          OP_ROUTE_ADD, VRF, ipv6(16'h2001, 16'h0db8, 16'(r + 1), 16'h0200), 56, routes.result()));
      issue_all(list);
      probe_all(list, 2);
      wait_all(list);
      probe_all(list, 8);
      wait_directed6();
    end
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

class kl_tb_test_node_waiting_full extends kl_tb_node_test;

  localparam int unsigned VRF = 850;
  localparam int unsigned OTHER = 851;
  localparam int unsigned CHANGES = 48;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  // next change of one prefix: add when absent, otherwise modify or delete
  function kl_tb_command cycle_change(bit family, bit [ADDR_W-1:0] address, int unsigned length,
                                      int unsigned i);
    bit present_now;
    opcode_e opcode;
    present_now = env.model.commands.ordered(VRF).present(family, length, address);
    opcode = !present_now ? OP_ROUTE_ADD : (i % 3 == 0 ? OP_ROUTE_DELETE : OP_ROUTE_MODIFY);
    return route_command(opcode, VRF, address, length, routes.result(), family);
  endfunction

  task conflicting(bit family, output kl_tb_command same[$], output kl_tb_command others[$]);
    kl_tb_command command;
    bit [ADDR_W-1:0] address;
    same   = {};
    others = {};
    for (int unsigned i = 0; i < CHANGES; i++) begin
      if (family == FAMILY_IPV6)
        address = ipv6(16'h2001, 16'h0db8, 16'h0001, 16'(16'h0200 + i % 6));
      else address = ipv4(10, 1, 2, 2 + i % 6);
      command = cycle_change(family, address, family == FAMILY_IPV6 ? 64 : 32, i);
      same.push_back(command);
      issue(command);
      if (i % 4 == 3) begin
        command = route_command(
            OP_ROUTE_ADD,
            i % 8 == 3 ? OTHER : VRF,
            ipv4(
                10, 1 + family, 40 + i, 1
            ),
            32,
            routes.result()
        );
        if (!present(command.vrf, command.address, 32)) begin
          others.push_back(command);
          issue(command);
        end
      end
    end
  endtask

  virtual task body();
    kl_tb_command same[$];
    kl_tb_command others[$];
    longint last_same;
    int unsigned passed;
    configure_both(VRF, ACTION_DROP);
    configure_vrf(OTHER, ACTION_PUNT);
    add(VRF, ipv4(10, 1, 2, 0), 24, routes.result());
    add(VRF, ipv4(10, 1, 2, 1), 32, routes.result());
    add(OTHER, ipv4(10, 1, 2, 0), 24, routes.result());
    add6(VRF, ipv6(16'h2001, 16'h0db8, 16'h0001, 16'h0200), 56, routes.result());
    env.commands.wait_idle();
    env.lookup.generator.ipv6_percent = 30;
    start_traffic('{VRF, OTHER}, 100, 100);

    for (int unsigned family = 0; family < 2; family++) begin
      conflicting(family, same, others);
      wait_all(same);
      wait_all(others);
      last_same = 0;
      foreach (same[i]) if (same[i].completed > last_same) last_same = same[i].completed;
      passed = 0;
      foreach (others[i]) if (others[i].completed < last_same) passed++;
      kl_tb_report::note($sformatf(
                         "%s: %0d changes of one cluster and %0d of other clusters, %0d of those completed before the last of the one cluster",
                         string'(family ? "IPv6" : "IPv4"),
                         same.size(),
                         others.size(),
                         passed
                         ));
      probe_all(same, 2);
      probe_all(others, 2);
      wait_directed6();
    end
    stop_traffic();
  endtask

endclass

class kl_tb_test_node_sibling_add_delete extends kl_tb_node_test;

  localparam int unsigned VRF = 860;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    kl_tb_command list[$];
    kl_tb_command pair[$];
    kl_tb_command sibling[$];
    bit [ADDR_W-1:0] address;
    configure_both(VRF, ACTION_PUNT);
    add(VRF, ipv4(10, 1, 2, 0), 24, routes.result());
    add(VRF, ipv4(10, 1, 2, 1), 32, routes.result());
    add6(VRF, ipv6(16'h2001, 16'h0db8, 16'h0001, 16'h0100), 56, routes.result());
    env.commands.wait_idle();
    env.lookup.generator.ipv6_percent = 30;
    start_traffic('{VRF}, 100, 100);

    // a sibling creates its cluster, so it holds the common parent, while one prefix of an
    // existing cluster is added and deleted
    for (int unsigned round = 0; round < 6; round++) begin
      sibling = {};
      sibling.push_back(route_command(
                        OP_ROUTE_ADD, VRF, ipv4(10, 1, 20 + round, 1), 32, routes.result()));
      sibling.push_back(route6_command(
                        OP_ROUTE_ADD,
                        VRF,
                        ipv6(
                            16'h2001, 16'h0db8, 16'(10 + round), 16'h0100
                        ),
                        56,
                        routes.result()
                        ));
      pair = {};
      address = ipv4(10, 1, 2, 50 + round);
      pair.push_back(route_command(OP_ROUTE_ADD, VRF, address, 32, routes.result()));
      if (round % 3 == 2)
        pair.push_back(route_command(OP_ROUTE_MODIFY, VRF, address, 32, routes.result()));
      pair.push_back(route_command(OP_ROUTE_DELETE, VRF, address, 32));
      address = ipv6(16'h2001, 16'h0db8, 16'h0001, 16'(16'h0200 + 16'h0100 * round));
      pair.push_back(route6_command(OP_ROUTE_ADD, VRF, address, 56, routes.result()));
      pair.push_back(route6_command(OP_ROUTE_DELETE, VRF, address, 56));
      if (round % 2 == 0) list = {sibling, pair};
      else list = {pair, sibling};
      issue_all(list);
      probe_all(list, 2);
      wait_all(list);
      probe_all(list, 6);
      wait_directed6();
    end
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

class kl_tb_test_cmd_drain_concurrent extends kl_tb_node_test;

  localparam int unsigned VRF = 870;

  int unsigned drains;
  int unsigned beside;
  longint drain_cycles;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"drain.beside_changes"};
  endfunction

  // drains opened, and command completions while one is open
  task watch_drains();
    bit was_open;
    bit now_open;
    int unsigned completed;
    was_open = 0;
    completed = env.commands.completed;
    while (watching) begin
      env.wait_cycles(1);
      now_open = env.image.backdoor.drain_open();
      if (now_open && !was_open) drains++;
      if (now_open) drain_cycles++;
      if (now_open && was_open && env.commands.completed != completed) begin
        beside += env.commands.completed - completed;
        kl_tb_coverage::hit("drain.beside_changes");
      end
      completed = env.commands.completed;
      was_open = now_open;
    end
  endtask

  virtual task body();
    bit [15:0] pool[$];
    bit [ADDR_W-1:0] address;
    int unsigned vrfs[$];
    configure_vrf(VRF, ACTION_PUNT, 1, 1);
    kl_tb_route_generator::make_pool(16, pool);
    pools[VRF] = pool;
    compact_vrfs(VRF + 1, 3, 8);
    vrfs = '{VRF, VRF + 1, VRF + 2, VRF + 3};
    for (int unsigned i = 0; i < 150; i++) random_change(VRF, 0, 0, 100);
    for (int unsigned i = 0; i < 60; i++) random_change(VRF + 1 + i % 3, 0, 0, 100);
    env.commands.wait_idle();
    start_traffic(vrfs, 100, 100);
    watching = 1;
    fork
      watch_drains();
    join_none

    // a short prefix starts a drain over its direct entries while the VRF and others change
    for (int unsigned round = 0; round < 8; round++) begin
      // in every other round spaced /16s lift the overlay above the drain threshold
      if (round % 2 == 0) begin
        for (int unsigned i = 0; i < 66; i++) begin
          address = ipv4(100 + round, 2 * i, 0, 0);
          if (!present(VRF, address, 16)) add(VRF, address, 16, routes.result());
        end
      end
      address = ipv4(40 + round % 4, 0, 0, 0);
      if (present(VRF, address, 8)) modify(VRF, address, 8, routes.result());
      else add(VRF, address, 8, routes.result());
      if (round % 2 == 1) add(VRF, ipv4(40 + round % 4, 64 + round, 0, 0), 16, routes.result());
      for (int unsigned i = 0; i < 24; i++) begin
        if (i % 4 == 0) random_change(VRF, 0, 0, 50);
        else random_change(VRF + 1 + i % 3, 0, 0, 50);
        if (i % 6 == 0)
          add(VRF, ipv4(40 + round % 4, 16 * (i / 6), round + 1, 0), 24, routes.result());
      end
      for (int unsigned j = 0; j < 32; j++) probe(VRF, ipv4(40 + round % 4, 8 * j, 0, 0), 16, 2);
      env.wait_cycles(kl_tb_random::range(0, 3000));
    end
    env.commands.wait_idle();
    for (int unsigned r = 0; r < 4; r++)
      for (int unsigned j = 0; j < 32; j++) probe(VRF, ipv4(40 + r, 8 * j, 0, 0), 16, 2);
    env.wait_cycles(30000);
    for (int unsigned r = 0; r < 4; r++)
      for (int unsigned j = 0; j < 32; j++) probe(VRF, ipv4(40 + r, 8 * j, 0, 0), 16, 2);
    wait_directed();
    watching = 0;
    kl_tb_report::note(
        $sformatf("changes refused with CAPACITY: %0d", env.commands.status_count[STATUS_CAPACITY]
        ));
    kl_tb_report::note($sformatf(
                       "drains: %0d opened, %0d cycles open, %0d commands completed while one was open",
                       drains,
                       drain_cycles,
                       beside
                       ));
    stop_traffic();
  endtask

endclass

// a direct-root VRF emptied by deletes gives up its root, which another VRF then takes
class kl_tb_test_direct_release extends kl_tb_node_test;

  localparam int unsigned FIRST = 900;
  localparam int unsigned SECOND = 901;
  localparam int unsigned ROOT = 2;
  localparam int unsigned ROUTES = 260;
  localparam int unsigned ATTEMPTS = 40;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.VRF_CONFIGURE.OK", "cmd.ROUTE_DELETE.OK", "direct.released"};
  endfunction

  // every IPv4 route of the VRF, deleted in random order
  task remove_all(int unsigned vrf);
    kl_tb_route_key_t keys[$];
    kl_tb_route_table ordered;
    int unsigned pick;
    ordered = env.model.commands.ordered(vrf);
    foreach (ordered.routes[FAMILY_IPV4][key]) keys.push_back(key);
    while (keys.size() != 0) begin
      pick = kl_tb_random::below(keys.size());
      remove(vrf, keys[pick][ADDR_W-1:0], keys[pick][ADDR_W+:LENGTH_W]);
      keys.delete(pick);
    end
  endtask

  // a configuration that gives the root up is refused until the root's entries are empty
  task give_up(int unsigned vrf, output int unsigned refusals);
    kl_tb_command command;
    refusals = 0;
    for (int unsigned attempt = 0; attempt < ATTEMPTS; attempt++) begin
      command = configure_command(vrf, 1, ACTION_DROP);
      issue(command, 1);
      if (command.status == STATUS_OK) return;
      refusals++;
      kl_tb_report::note($sformatf(
                         "configuration refused: %0d entries of direct root %0d in use, drain %s",
                         env.image.backdoor.direct_used(ROOT),
                         ROOT,
                         env.image.backdoor.drain_open() ? "open" : "closed"
                         ));
      env.wait_cycles(20000);
    end
    kl_tb_report::fail($sformatf(
                       "VRF %0d still holds direct root %0d after %0d refused configurations",
                       vrf,
                       ROOT,
                       ATTEMPTS
                       ));
  endtask

  task fill(int unsigned vrf, int unsigned count);
    bit [ADDR_W-1:0] address;
    int unsigned length;
    for (int unsigned i = 0; i < count; i++) begin
      length = kl_tb_random::chance(40) ? kl_tb_random::range(12, 16) : routes.ipv4_length();
      address = kl_tb_random::bits128() & tb_mask(length);
      if (!present(vrf, address, length)) add(vrf, address, length, routes.result());
    end
  endtask

  virtual task body();
    int unsigned refusals;
    int unsigned vrfs[$];
    kl_tb_command command;
    configure_vrf(FIRST, ACTION_PUNT, 1, ROOT);
    configure_vrf(SECOND, ACTION_DROP);
    vrfs = '{FIRST, SECOND};
    start_traffic(vrfs, 100, 100);

    // enough short prefixes spread over the root that its overlay drains into the entries
    fill(FIRST, ROUTES);
    env.commands.wait_idle();
    env.wait_cycles(kl_tb_random::range(0, 50000));
    remove_all(FIRST);
    env.commands.wait_idle();
    for (int unsigned j = 0; j < 64; j++) probe(FIRST, ipv4(kl_tb_random::below(256), 0, 0, 0), 8, 2);
    wait_directed();

    // the emptied VRF gives the root up, and the other VRF takes it
    give_up(FIRST, refusals);
    kl_tb_report::note($sformatf("direct root %0d given up after %0d refusals", ROOT, refusals));
    command = configure_command(SECOND, 1, ACTION_DROP, 1, ROOT);
    issue(command, 1);
    expect_status(command, STATUS_OK);
    if (command.status == STATUS_OK) kl_tb_coverage::hit("direct.released");

    // no entry of the old table shows through the new one, and the old VRF works compact
    for (int unsigned j = 0; j < 256; j++) probe(SECOND, ipv4(j, kl_tb_random::below(256), 0, 0), 16, 1);
    wait_directed();
    fill(SECOND, ROUTES / 2);
    fill(FIRST, ROUTES / 4);
    env.commands.wait_idle();
    for (int unsigned j = 0; j < 256; j++) probe(SECOND, ipv4(j, kl_tb_random::below(256), 0, 0), 16, 1);
    wait_directed();
    stop_traffic();
  endtask

endclass

class kl_tb_test_pool_quarters_then_lines extends kl_tb_node_test;

  localparam int unsigned FIRST_VRF = 880;
  localparam int unsigned VRFS = 8;
  localparam int unsigned PER_CLUSTER = 14;
  localparam int unsigned GROWING = 4;

  // Quarter nodes pack four to a run line, so every one fits while the lines that are not
  // leaf-backed last, as long as the leaf-backed lines cover the stage's reserve and the growth
  // of the changes in flight. None fits once every run line is carved.
  localparam int unsigned SURE_QUARTERS = 4 * (TB_STAGE_RUN_LINES - TB_STAGE_LEAF_LINES);
  localparam int unsigned MOST_QUARTERS = 4 * TB_STAGE_RUN_LINES;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  // a stage-2 cluster with a single /32: 14 /24s under each /16, so stage 1 stays a line node
  function kl_tb_command quarter(int unsigned k, opcode_e opcode = OP_ROUTE_ADD,
                                 int unsigned host = 7);
    int unsigned n;
    n = k / VRFS;
    return route_command(
        opcode,
        FIRST_VRF + k % VRFS,
        ipv4(
            11 + n / (256 * PER_CLUSTER), (n / PER_CLUSTER) % 256, n % PER_CLUSTER, host
        ),
        32,
        RESULT_W'(1 + k % 2000)
    );
  endfunction

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command fill[$];
    kl_tb_command command;
    kl_tb_command lone[$];
    int unsigned vrfs[$];
    int unsigned first_capacity;
    int unsigned whole_refused;
    int unsigned quarters_before;
    int unsigned deferred_before;
    int unsigned whole;
    int unsigned quarters;
    int unsigned deferred;
    bit refused;
    bit decided;
    env.watchdog = 40000000;
    for (int unsigned v = 0; v < VRFS; v++) begin
      configure_vrf(FIRST_VRF + v, ACTION_DROP);
      vrfs.push_back(FIRST_VRF + v);
    end

    // half nodes of seven adjacent /32s, one /32 short of a line node
    for (int unsigned g = 0; g < GROWING; g++)
      for (int unsigned h = 1; h <= 7; h++)
        add(FIRST_VRF, ipv4(12, g, 1, h), 32, RESULT_W'(100 * g + h));
    env.commands.wait_idle();
    start_traffic(vrfs, 100, 100);

    // quarters until the first refusal
    for (int unsigned k = 0; k < MOST_QUARTERS + 8; k++) adds.push_back(quarter(k));
    fill_until_capacity(adds, SURE_QUARTERS, 500, fill, first_capacity);
    kl_tb_report::note($sformatf(
                       "quarter nodes: first CAPACITY on request %0d (every one up to %0d must fit, none past %0d)",
                       first_capacity,
                       SURE_QUARTERS,
                       MOST_QUARTERS
                       ));
    if (first_capacity == 0)
      kl_tb_report::fail(
          $sformatf(
          "%0d quarter nodes fitted in a stage of %0d run lines", fill.size(), TB_STAGE_RUN_LINES));

    // Growth charged by adds in flight can refuse an add while the pool has room, so quarters go
    // on one at a time until one is refused alone.
    env.model.commands.class_capacity_possible = 1;
    for (int unsigned i = 0; i < fill.size(); i++) void'(adds.pop_front());
    adds_until_lone_refusal(adds, lone, refused);
    foreach (lone[i]) fill.push_back(lone[i]);
    if (!refused)
      kl_tb_report::fail($sformatf("no quarter node was refused alone in a stage of %0d run lines",
                                   TB_STAGE_RUN_LINES));
    env.wait_cycles(2000);
    read_pool(2, whole_refused, quarters_before, deferred_before);

    // Three quarters back: free pieces. The capacity check counts whole lines only, so while the
    // deletes leave no more whole lines than the lone refusal saw, a line node grown from a half
    // and a quarter node grown to a half are refused as well.
    for (int unsigned i = 0; i < 3; i++) begin
      command = quarter(i, OP_ROUTE_DELETE);
      issue(command, 1);
    end
    env.wait_cycles(2000);
    read_pool(2, whole, quarters, deferred);
    kl_tb_report::note($sformatf(
                       "stage 2: %0d whole lines, %0d quarters free and %0d deferred at the lone refusal; %0d, %0d and %0d after three quarter nodes were deleted",
                       whole_refused,
                       quarters_before,
                       deferred_before,
                       whole,
                       quarters,
                       deferred
                       ));
    if (quarters + deferred != quarters_before + deferred_before + 3)
      kl_tb_report::fail($sformatf(
                         "stage 2 reads %0d free and deferred quarters after three quarter nodes were deleted, expected %0d",
                         quarters + deferred,
                         quarters_before + deferred_before + 3
                         ));
    decided = whole <= whole_refused;
    if (!decided)
      kl_tb_report::note("the deletes left a whole line, so the adds below may fit");
    for (int unsigned g = 0; g < GROWING; g++) begin
      command =
          route_command(OP_ROUTE_ADD, FIRST_VRF, ipv4(12, g, 1, 8), 32, RESULT_W'(100 * g + 8));
      issue(command, 1);
      if (decided) expect_status(command, STATUS_CAPACITY);
      fill.push_back(command);
    end
    command = quarter(8, OP_ROUTE_ADD, 9);
    issue(command, 1);
    if (decided) expect_status(command, STATUS_CAPACITY);
    fill.push_back(command);
    probe_all(fill, 1);
    wait_directed();
    stop_traffic();
  endtask

endclass

// Single-route clusters fill stage 1's pool until an add is refused. Every route is then deleted,
// deleted once more with prefixes never added, and some are added back.
class kl_tb_test_delete_after_fill extends kl_tb_node_test;

  localparam int unsigned VRF = 910;
  localparam bit [15:0] FIRST = 16'h0a00;
  localparam int unsigned QUARTER_CLASS = kl_tb_unit_audit::KIND_QUARTER;

  // one root run for each /16 with a child and one on either side, and enough VRFs for a quarter
  // node in every run line of stage 1
  localparam int unsigned PER_VRF = ROOT_MAX_RUNS - 2;
  localparam int unsigned VRFS = (4 * TB_STAGE_RUN_LINES + PER_VRF - 1) / PER_VRF;
  localparam int unsigned MOST_ADDS = VRFS * PER_VRF;
  localparam int unsigned ABSENT = 32;
  localparam int unsigned READDS = 40;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_ADD.CAPACITY",
        "cmd.ROUTE_DELETE.OK",
        "cmd.ROUTE_DELETE.NOT_FOUND"
    };
  endfunction

  function int unsigned vrf_of(int unsigned node);
    return VRF + (node % MOST_ADDS) / PER_VRF;
  endfunction

  // the lower or upper /17 of the /16 numbered node
  function bit [ADDR_W-1:0] slash17(int unsigned node, bit upper = 0);
    return {16'(FIRST + node % MOST_ADDS % PER_VRF), upper, 111'd0};
  endfunction

  function kl_tb_command node_command(opcode_e opcode, int unsigned node, bit upper = 0);
    return route_command(opcode, vrf_of(node), slash17(node, upper), 17,
                         opcode == OP_ROUTE_ADD ? routes.result() : 0);
  endfunction

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command filled[$];
    kl_tb_command added[$];
    kl_tb_command list[$];
    int unsigned vrfs[$];
    int unsigned first_capacity;
    int unsigned free_before;
    int unsigned deferred_before;
    int unsigned free;
    int unsigned deferred;
    int unsigned whole;
    env.watchdog = 80000000;
    for (int unsigned v = 0; v < VRFS; v++) begin
      configure_vrf(VRF + v, ACTION_PUNT);
      vrfs.push_back(VRF + v);
    end
    start_traffic(vrfs, 100, 100);

    // single-route stage 1 clusters under adjacent /16s until the first refusal
    read_class(QUARTER_CLASS, free_before, deferred_before);
    for (int unsigned i = 0; i < MOST_ADDS; i++) adds.push_back(node_command(OP_ROUTE_ADD, i));
    fill_until_capacity(adds, 0, 200, filled, first_capacity);
    env.model.commands.class_capacity_possible = 0;
    read_pool(1, whole, free, deferred);
    foreach (filled[i]) if (filled[i].status == STATUS_OK) added.push_back(filled[i]);
    kl_tb_report::note($sformatf(
                       "first CAPACITY on add %0d, %0d of %0d adds pushed completed OK; stage 1 quarters free %0d, deferred %0d before the fill and %0d, %0d after it, %0d whole lines free",
                       first_capacity,
                       added.size(),
                       filled.size(),
                       free_before,
                       deferred_before,
                       free,
                       deferred,
                       whole
                       ));
    if (first_capacity == 0)
      kl_tb_report::fail($sformatf(
                         "%0d single-route clusters fitted, so stage 1 was not filled within %0d VRFs",
                         filled.size(),
                         VRFS
                         ));
    probe_all(filled, 2);
    wait_directed();
    audit_units("after the fill");

    // every route added, deleted
    list = {};
    foreach (added[i])
      list.push_back(route_command(OP_ROUTE_DELETE, added[i].vrf, added[i].address, 17));
    run_all("deletes", list, STATUS_OK);

    // the same again, the refused adds, and /17s never added
    list = {};
    foreach (filled[i])
      list.push_back(route_command(OP_ROUTE_DELETE, filled[i].vrf, filled[i].address, 17));
    for (int unsigned i = 0; i < ABSENT; i++) begin
      list.push_back(node_command(OP_ROUTE_DELETE, i, 1));
      list.push_back(node_command(OP_ROUTE_DELETE, filled.size() + i));
    end
    run_all("deletes of absent prefixes", list, STATUS_NOT_FOUND);
    audit_units("after the deletes");

    // both halves of some freed /16s
    list = {};
    for (int unsigned i = 0; i < READDS / 2; i++) begin
      list.push_back(node_command(OP_ROUTE_ADD, i));
      list.push_back(node_command(OP_ROUTE_ADD, i, 1));
    end
    run_all("adds after the deletes", list, STATUS_OK);
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

// Stage 1 quarter nodes of a /17 over three /19s with one result, which share a run. Three-route
// clusters (half nodes) and then single-route clusters of other VRFs fill stage 1's pool until an
// add is refused alone, and the middle /19 of every target is deleted, which splits the run and
// needs a half. Deletes that shrink some three-route clusters to quarters give halves back, one
// for each grown delete still outstanding, and every delete must complete with OK in any order.
class kl_tb_test_delete_grows_node_when_full extends kl_tb_node_test;

  localparam int unsigned VRF = 920;
  localparam int unsigned FIRST = 12 * 256;
  localparam int unsigned HALF_CLASS = kl_tb_unit_audit::KIND_HALF;
  localparam int unsigned QUARTER_CLASS = kl_tb_unit_audit::KIND_QUARTER;
  localparam int unsigned ROUTES = 3;
  localparam int unsigned GROUP = 8;

  // more targets than one grown delete
  localparam int unsigned TARGETS = 4;

  // targets and fillers lie in adjacent /16s, one root run each and one on either side
  localparam int unsigned MOST_FILLERS = ROOT_MAX_RUNS - 12;

  // single-route clusters of other VRFs, enough for a quarter node in every run line of stage 1
  localparam int unsigned BULK_VRF = VRF + 1;
  localparam int unsigned PER_BULK_VRF = ROOT_MAX_RUNS - 2;
  localparam int unsigned BULK_VRFS = (4 * TB_STAGE_RUN_LINES + PER_BULK_VRF - 1) / PER_BULK_VRF;
  localparam int unsigned MOST_BULK = BULK_VRFS * PER_BULK_VRF;

  // below the command watchdog's limit, so grown deletes may still be waiting
  localparam int unsigned HELD_CYCLES = 15000;

  localparam kl_tb_result_t COVER = RESULT_W'(301);
  localparam kl_tb_result_t SIBLING = RESULT_W'(302);

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_ADD.CAPACITY", "cmd.ROUTE_DELETE.OK"};
  endfunction

  function bit [ADDR_W-1:0] target(int unsigned j, int unsigned third);
    return ipv4((FIRST + j) / 256, (FIRST + j) % 256, third, 0);
  endfunction

  // /19 number route of filler k, at 32, 96 or 160 with no match between them: six entries
  function bit [ADDR_W-1:0] filler(int unsigned k, int unsigned route);
    int unsigned node;
    node = FIRST + TARGETS + k;
    return ipv4(node / 256, node % 256, 32 + 64 * route, 0);
  endfunction

  function int unsigned bulk_vrf(int unsigned i);
    return BULK_VRF + i / PER_BULK_VRF;
  endfunction

  // the lower /17 of the /16 numbered i in its VRF
  function bit [ADDR_W-1:0] bulk(int unsigned i);
    return ipv4(16 + (i % PER_BULK_VRF) / 256, (i % PER_BULK_VRF) % 256, 0, 0);
  endfunction

  function bit complete(int unsigned k);
    for (int unsigned r = 0; r < ROUTES; r++) if (!present(VRF, filler(k, r), 19)) return 0;
    return 1;
  endfunction

  task note_classes(string point);
    int unsigned halves;
    int unsigned halves_deferred;
    int unsigned quarters;
    int unsigned quarters_deferred;
    read_class(HALF_CLASS, halves, halves_deferred);
    read_class(QUARTER_CLASS, quarters, quarters_deferred);
    kl_tb_report::note($sformatf(
                       "%s: stage 1 halves free %0d, deferred %0d; quarters free %0d, deferred %0d",
                       point,
                       halves,
                       halves_deferred,
                       quarters,
                       quarters_deferred
                       ));
  endtask

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command filled[$];
    kl_tb_command bulk_filled[$];
    kl_tb_command lone[$];
    kl_tb_command command;
    kl_tb_command grown[$];
    kl_tb_command shrinking[$];
    int unsigned donors[$];
    int unsigned first_capacity;
    int unsigned free;
    int unsigned deferred;
    int unsigned fillers;
    int unsigned waiting;
    bit refused;
    env.watchdog = 60000000;
    configure_vrf(VRF, ACTION_PUNT);
    for (int unsigned v = 0; v < BULK_VRFS; v++) configure_vrf(BULK_VRF + v, ACTION_PUNT);
    start_traffic('{VRF}, 100, 100);

    // each target: /19s at 0 to 95 in one run, the /17 cover from 96, no match from 128
    for (int unsigned j = 0; j < TARGETS; j++) begin
      add(VRF, target(j, 0), 17, COVER);
      for (int unsigned third = 0; third < 96; third += 32)
        add(VRF, target(j, third), 19, SIBLING);
    end
    env.commands.wait_idle();
    note_classes("targets built");

    // fillers built eight at a time, one route of each in turn, then single-route clusters of
    // other VRFs until the first refusal
    for (int unsigned g = 0; g < MOST_FILLERS; g += GROUP)
      for (int unsigned r = 0; r < ROUTES; r++)
        for (int unsigned k = g; k < g + GROUP && k < MOST_FILLERS; k++)
          adds.push_back(route_command(OP_ROUTE_ADD, VRF, filler(k, r), 19, routes.result()));
    fill_until_capacity(adds, 0, 300, filled, first_capacity);
    fillers = (filled.size() + ROUTES * GROUP - 1) / (ROUTES * GROUP) * GROUP;
    if (fillers > MOST_FILLERS) fillers = MOST_FILLERS;
    adds = {};
    for (int unsigned i = 0; i < MOST_BULK; i++)
      adds.push_back(route_command(OP_ROUTE_ADD, bulk_vrf(i), bulk(i), 17, routes.result()));
    if (first_capacity == 0) begin
      fill_until_capacity(adds, 0, 300, bulk_filled, first_capacity);
      for (int unsigned i = 0; i < bulk_filled.size(); i++) void'(adds.pop_front());
    end
    if (first_capacity == 0)
      kl_tb_report::fail($sformatf(
                         "%0d filler and %0d single-route adds fitted, so stage 1 was not filled within %0d VRFs",
                         filled.size(),
                         bulk_filled.size(),
                         BULK_VRFS + 1
                         ));
    kl_tb_report::note($sformatf(
                       "first CAPACITY on add %0d of %0d filler and %0d single-route adds pushed, edge %0d",
                       first_capacity,
                       filled.size(),
                       bulk_filled.size(),
                       env.cycle
                       ));
    note_classes("after the fill");

    // Growth charged by adds in flight can refuse an add while the pool has room, so adds go on
    // one at a time until one is refused alone.
    adds_until_lone_refusal(adds, lone, refused);
    foreach (lone[i]) bulk_filled.push_back(lone[i]);
    if (!refused)
      kl_tb_report::fail($sformatf("no single-route add was refused alone within %0d VRFs",
                                   BULK_VRFS + 1));
    env.model.commands.class_capacity_possible = 0;
    for (int unsigned k = 0; k < fillers; k++) if (complete(k)) donors.push_back(k);
    note_classes("before the deletes");
    kl_tb_report::note($sformatf(
                       "%0d fillers, %0d of them complete half nodes",
                       fillers,
                       donors.size()
                       ));
    if (donors.size() < TARGETS)
      kl_tb_report::fail($sformatf("only %0d fillers hold all three routes", donors.size()));
    probe_all(filled, 1);
    wait_directed();
    audit_units("after the fill");

    // the middle /19s out: 0 to 31 and 64 to 95 keep the sibling result, 32 to 63 takes the cover
    for (int unsigned j = 0; j < TARGETS; j++) begin
      command = route_command(OP_ROUTE_DELETE, VRF, target(j, 32), 19);
      issue(command);
      grown.push_back(command);
    end
    env.wait_cycles(HELD_CYCLES);
    waiting = 0;
    foreach (grown[j]) if (!grown[j].done) waiting++;
    kl_tb_report::note($sformatf(
                       "%0d of %0d grown deletes outstanding %0d cycles after the last push",
                       waiting,
                       TARGETS,
                       HELD_CYCLES
                       ));
    note_classes("while grown deletes are outstanding");

    // halves back from fillers that become quarters of two /19s, at least one
    for (int unsigned i = 0; i < waiting || i == 0; i++) begin
      command = route_command(OP_ROUTE_DELETE, VRF, filler(donors[i], ROUTES - 1), 19);
      issue(command);
      shrinking.push_back(command);
    end
    wait_all(grown);
    wait_all(shrinking);
    foreach (grown[j]) begin
      expect_status(grown[j], STATUS_OK);
      kl_tb_report::note($sformatf(
                         "grown delete %0d pushed at edge %0d, completed at edge %0d",
                         j,
                         grown[j].pushed,
                         grown[j].completed
                         ));
    end
    foreach (shrinking[i]) begin
      expect_status(shrinking[i], STATUS_OK);
      kl_tb_report::note($sformatf(
                         "shrinking delete %0d pushed at edge %0d, completed at edge %0d",
                         i,
                         shrinking[i].pushed,
                         shrinking[i].completed
                         ));
    end
    note_classes("after the deletes");

    // every address of the changed clusters against the model
    for (int unsigned j = 0; j < TARGETS; j++) begin
      sweep(VRF, target(j, 0), 1);
      probe(VRF, target(j, 0), 17, 2);
      for (int unsigned third = 0; third < 96; third += 32) probe(VRF, target(j, third), 19, 2);
    end
    foreach (shrinking[i]) sweep(VRF, filler(donors[i], 0) & tb_mask(16), 1);
    wait_directed();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

// Single-route IPv6 stage 1 clusters fill stage 1's pool until an add is refused. Absent prefixes
// of several lengths are deleted while the pool is full, every route is deleted, the absent
// deletes are repeated with the deleted and refused prefixes, and some routes are added back.
class kl_tb_test_delete_absent_when_full_ipv6 extends kl_tb_node_test;

  localparam int unsigned VRF = 930;
  localparam bit [15:0] FIRST = 16'h2400;
  localparam int unsigned LENGTH = 20;
  localparam int unsigned QUARTER_CLASS = kl_tb_unit_audit::KIND_QUARTER;
  // enough VRFs for a quarter node in every run line of stage 1
  localparam int unsigned PER_VRF = ROOT_MAX_RUNS - 2;
  localparam int unsigned VRFS = (4 * TB_STAGE_RUN_LINES + PER_VRF - 1) / PER_VRF;
  localparam int unsigned MOST_ADDS = VRFS * PER_VRF;
  localparam int unsigned SPREAD = 8;
  localparam int unsigned READDS = 40;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_ADD.CAPACITY",
        "cmd.ROUTE_DELETE.OK",
        "cmd.ROUTE_DELETE.NOT_FOUND"
    };
  endfunction

  function int unsigned vrf_of(int unsigned node);
    return VRF + (node % MOST_ADDS) / PER_VRF;
  endfunction

  function bit [15:0] slash16(int unsigned node);
    return FIRST + 16'(node % MOST_ADDS % PER_VRF);
  endfunction

  // the /20 of the /16 numbered node, nibble 3 unless told
  function bit [ADDR_W-1:0] slash20(int unsigned node, int unsigned nibble = 3);
    return {slash16(node), 4'(nibble), 108'd0};
  endfunction

  // a prefix of the given length under the /16 numbered node, other than the /20 added there
  function bit [ADDR_W-1:0] absent(int unsigned node, int unsigned length);
    bit [ADDR_W-1:0] address;
    address = kl_tb_random::bits128();
    address[127:112] = slash16(node);
    if (length == LENGTH && address[111:108] == 4'd3) address[108] = 0;
    return address & tb_mask(length);
  endfunction

  function void absent_deletes(int unsigned nodes, int unsigned beyond, ref kl_tb_command list[$]);
    int unsigned lengths[$] = '{17, 20, 24, 32, 48, 64, 100, 128};
    int unsigned node;
    for (int unsigned i = 0; i < SPREAD; i++) begin
      node = (i * nodes) / SPREAD;
      foreach (lengths[l])
        list.push_back(route6_command(OP_ROUTE_DELETE, vrf_of(node), absent(node, lengths[l]),
                                      lengths[l]));
    end
    foreach (lengths[l])
      list.push_back(route6_command(OP_ROUTE_DELETE, vrf_of(beyond), absent(beyond, lengths[l]),
                                    lengths[l]));
  endfunction

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command filled[$];
    kl_tb_command added[$];
    kl_tb_command list[$];
    int unsigned vrfs[$];
    int unsigned first_capacity;
    int unsigned free_before;
    int unsigned deferred_before;
    int unsigned free;
    int unsigned deferred;
    env.watchdog = 80000000;
    for (int unsigned v = 0; v < VRFS; v++) begin
      configure_vrf(VRF + v, ACTION_PUNT, 0, 0, FAMILY_IPV6);
      vrfs.push_back(VRF + v);
    end
    env.lookup.generator.ipv6_percent = 100;
    start_traffic(vrfs, 100, 100);

    // single-route stage 1 clusters under adjacent /16s until the first refusal
    read_class(QUARTER_CLASS, free_before, deferred_before);
    for (int unsigned i = 0; i < MOST_ADDS; i++)
      adds.push_back(route6_command(OP_ROUTE_ADD, vrf_of(i), slash20(i), LENGTH, routes.result()));
    fill_until_capacity(adds, 0, 200, filled, first_capacity);
    env.model.commands.class_capacity_possible = 0;
    read_class(QUARTER_CLASS, free, deferred);
    foreach (filled[i]) if (filled[i].status == STATUS_OK) added.push_back(filled[i]);
    kl_tb_report::note($sformatf(
                       "first CAPACITY on add %0d, %0d of %0d adds pushed completed OK; stage 1 quarters free %0d, deferred %0d before the fill and %0d, %0d after it",
                       first_capacity,
                       added.size(),
                       filled.size(),
                       free_before,
                       deferred_before,
                       free,
                       deferred
                       ));
    if (first_capacity == 0)
      kl_tb_report::fail($sformatf(
                         "%0d single-route clusters fitted, so stage 1 was not filled within %0d VRFs",
                         filled.size(),
                         VRFS
                         ));
    probe_all(filled, 2);
    wait_directed6();
    audit_units("after the fill");

    // absent prefixes while the pool is full, under filled /16s and one never used
    list = {};
    absent_deletes(added.size(), filled.size() + 1, list);
    run_all("deletes of absent prefixes while full", list, STATUS_NOT_FOUND);

    // every route added, deleted
    list = {};
    foreach (added[i])
      list.push_back(route6_command(OP_ROUTE_DELETE, added[i].vrf, added[i].address, LENGTH));
    run_all("deletes", list, STATUS_OK);

    // the same again, the refused adds, and other absent prefixes
    list = {};
    foreach (filled[i])
      list.push_back(route6_command(OP_ROUTE_DELETE, filled[i].vrf, filled[i].address, LENGTH));
    absent_deletes(added.size(), filled.size() + 1, list);
    run_all("deletes of absent prefixes after the deletes", list, STATUS_NOT_FOUND);
    audit_units("after the deletes");

    // two /20s in each of some freed /16s
    list = {};
    for (int unsigned i = 0; i < READDS / 2; i++) begin
      list.push_back(route6_command(OP_ROUTE_ADD, vrf_of(i), slash20(i), LENGTH, routes.result()));
      list.push_back(route6_command(OP_ROUTE_ADD, vrf_of(i), slash20(i, 11), LENGTH,
                                    routes.result()));
    end
    run_all("adds after the deletes", list, STATUS_OK);
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

class kl_tb_test_root_512_runs extends kl_tb_node_test;

  localparam int unsigned VRF = 890;
  localparam int unsigned RUN_LIMIT = 512;
  localparam bit [15:0] FIRST = 16'h0a01;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    kl_tb_command command;
    int unsigned  runs;
    env.model.commands.root_run_limit = RUN_LIMIT;
    configure_vrf(VRF, ACTION_PUNT);
    start_traffic('{VRF}, 100, 100);

    // adjacent /16s with distinct leaves: a leading run, one run each and a trailing run
    for (int unsigned i = 0; i < RUN_LIMIT - 2; i++) begin
      add(VRF, {16'(FIRST + i), 112'd0}, 16, RESULT_W'(1 + i));
      if (i % 64 == 63) env.commands.wait_idle();
    end
    env.commands.wait_idle();
    runs = env.model.commands.root_runs(env.model.commands.state(VRF));
    kl_tb_report::note($sformatf("compact root built to %0d runs", runs));
    if (runs != RUN_LIMIT)
      kl_tb_report::fail($sformatf("the table holds %0d runs, not %0d", runs, RUN_LIMIT));

    // one run past the limit, a child that adds no run, and a child that adds two
    command = route_command(OP_ROUTE_ADD, VRF, {16'(FIRST + RUN_LIMIT - 2), 112'd0}, 16, 7);
    send(command, 1);
    expect_status(command, STATUS_CAPACITY);
    command = route_command(OP_ROUTE_ADD, VRF, ipv4(10, 5, 9, 0), 24, 8);
    send(command, 1);
    expect_status(command, STATUS_OK);
    command = route_command(OP_ROUTE_ADD, VRF, ipv4(48, 0, 9, 0), 24, 9);
    send(command, 1);
    expect_status(command, STATUS_CAPACITY);
    command = route_command(OP_ROUTE_MODIFY, VRF, {16'(FIRST + 100), 112'd0}, 16, 10);
    send(command, 1);
    expect_status(command, STATUS_OK);
    for (int unsigned i = 0; i < 64; i++) probe(VRF, {16'(FIRST + 8 * i), 112'd0}, 16, 2);
    probe(VRF, ipv4(10, 5, 9, 0), 24, 8);
    wait_directed();
    stop_traffic();
  endtask

endclass

class kl_tb_test_direct_txn_overlay_limit extends kl_tb_node_test;

  localparam int unsigned VRF = 895;
  localparam int unsigned RUN_LIMIT = 512;
  localparam bit [15:0] FIRST = 16'h1000;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    kl_tb_command list[$];
    kl_tb_command command;
    kl_tb_command past;
    kl_tb_command modify_at_limit;
    kl_tb_command commit;
    int unsigned spaced;
    configure_vrf(VRF, ACTION_PUNT, 1, 2);
    start_traffic('{VRF}, 100, 100);
    env.wait_cycles(1000);

    // spaced /16s add two runs each to a pass-through overlay, and one beside the last adds one
    spaced = (RUN_LIMIT - 1) / 2;
    send(transaction_command(OP_TXN_BEGIN, VRF));
    for (int unsigned i = 0; i < spaced; i++) begin
      command =
          route_command(OP_ROUTE_ADD, VRF, {16'(FIRST + 2 * i), 112'd0}, 16, RESULT_W'(1 + i));
      send(command);
      list.push_back(command);
    end
    command = route_command(OP_ROUTE_ADD, VRF, {16'(FIRST + 2 * spaced - 1), 112'd0}, 16, 600);
    send(command);
    list.push_back(command);
    past = route_command(OP_ROUTE_ADD, VRF, {16'h4000, 112'd0}, 16, 601);
    send(past);
    modify_at_limit = route_command(OP_ROUTE_MODIFY, VRF, {FIRST, 112'd0}, 16, 602);
    send(modify_at_limit);
    commit = transaction_command(OP_TXN_COMMIT, VRF);
    send(commit, 1);
    env.commands.wait_idle();
    foreach (list[i]) expect_status(list[i], STATUS_OK);
    expect_status(past, STATUS_CAPACITY);
    expect_status(modify_at_limit, STATUS_OK);
    expect_status(commit, STATUS_OK);
    for (int unsigned i = 0; i < 64; i++) probe(VRF, {16'(FIRST + 8 * i), 112'd0}, 16, 2);
    probe(VRF, {16'h4000, 112'd0}, 16, 4);
    wait_directed();
    stop_traffic();
  endtask

endclass
