// host routes of build B: /32 and /128 route changes through commands, checked by the versioned
// model like every other route change
virtual class kl_tb_host_test extends kl_tb_command_test;

  bit [31:0] host_pool[int unsigned][$];
  bit [ADDR_W-1:0] host6_pool[int unsigned][$];

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    if (!env.model.commands.build_b) kl_tb_report::fail("host-route tests need build B");
    super.run();
  endtask

  function bit [ADDR_W-1:0] host4(bit [31:0] address);
    return {address, 96'd0};
  endfunction

  // distinct IPv4 host addresses under a few /16s
  function void make_hosts(int unsigned vrf, int unsigned count, int unsigned slash16s);
    bit [15:0] top[$];
    bit [31:0] address;
    bit seen[bit [31:0]];
    for (int unsigned i = 0; i < slash16s; i++) top.push_back(16'(kl_tb_random::range(256, 65000)));
    while (host_pool[vrf].size() < count) begin
      address = {top[kl_tb_random::below(slash16s)], 16'(kl_tb_random::next())};
      if (seen.exists(address)) continue;
      seen[address] = 1;
      host_pool[vrf].push_back(address);
    end
  endfunction

  function void make_hosts6(int unsigned vrf, int unsigned count);
    bit [ADDR_W-1:0] address;
    bit [ADDR_W-1:0] prefix;
    prefix = kl_tb_random::bits128();
    for (int unsigned i = 0; i < count; i++) begin
      address = kl_tb_random::bits128();
      if (kl_tb_random::chance(50)) address[127:64] = prefix[127:64];
      host6_pool[vrf].push_back(address);
    end
  endfunction

  function bit present_in(int unsigned vrf, bit family, bit [ADDR_W-1:0] address);
    return env.model.commands.ordered(vrf).present(family, family ? 128 : 32, address);
  endfunction

  task host_change(int unsigned vrf, bit family, bit [ADDR_W-1:0] address,
                   int unsigned fail_percent = 5, bit wait_done = 0);
    int unsigned length;
    kl_tb_route_key_t key;
    length = family ? 128 : 32;
    if (kl_tb_random::chance(fail_percent)) begin
      if (present_in(vrf, family, address))
        send(route_command(OP_ROUTE_ADD, vrf, address, length, routes.result(), family), wait_done);
      else if (kl_tb_random::chance(50))
        send(route_command(OP_ROUTE_DELETE, vrf, address, length, 0, family), wait_done);
      else
        send(route_command(OP_ROUTE_MODIFY, vrf, address, length, routes.result(), family),
             wait_done);
    end else if (!present_in(vrf, family, address)) begin
      send(route_command(OP_ROUTE_ADD, vrf, address, length, routes.result(), family), wait_done);
      if (family == FAMILY_IPV6) begin
        key = tb_route_key(length, address);
        env.lookup.generator.add_key6(vrf, key);
      end
    end else if (kl_tb_random::chance(50)) begin
      send(route_command(OP_ROUTE_MODIFY, vrf, address, length, routes.result(), family),
           wait_done);
    end else begin
      send(route_command(OP_ROUTE_DELETE, vrf, address, length, 0, family), wait_done);
    end
  endtask

  // the host address, its neighbours in the same line of words, and the covering /24
  function void probe_host(int unsigned vrf, bit family, bit [ADDR_W-1:0] address);
    bit [ADDR_W-1:0] one;
    one = family ? ADDR_W'(1) : {32'd1, 96'd0};
    env.lookup.push(vrf, family, address, HASH_W'(kl_tb_random::next()));
    env.lookup.push(vrf, family, address + one, HASH_W'(kl_tb_random::next()));
    env.lookup.push(vrf, family, address - one, HASH_W'(kl_tb_random::next()));
    if (family == FAMILY_IPV4)
      env.lookup.push(vrf, family, address ^ {32'h0000_0080, 96'd0}, HASH_W'(kl_tb_random::next()));
  endfunction

endclass

// random host routes with lookups that hit and miss, beside trie routes of the same /16s
class kl_tb_test_host_random extends kl_tb_host_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_MODIFY.OK",
        "cmd.ROUTE_DELETE.OK",
        "cmd.ROUTE_ADD.EXISTS",
        "host.placed",
        "host.removed",
        "host.rewrite",
        "host.own_step",
        "host.release",
        "host.lookup_hit",
        "scoreboard.command_window"
    };
  endfunction

  virtual task body();
    int unsigned vrf;
    bit [31:0] address;
    configure_vrf(300, ACTION_DROP);
    configure_vrf(301, ACTION_PUNT);
    make_hosts(300, 80, 3);
    make_hosts(301, 40, 2);
    start_traffic('{300, 301}, 100, 90);
    env.lookup.generator.random_percent = 20;

    for (int unsigned i = 0; i < 500; i++) begin
      vrf = kl_tb_random::chance(70) ? 300 : 301;
      address = host_pool[vrf][kl_tb_random::below(host_pool[vrf].size())];
      if (kl_tb_random::chance(8)) begin
        // a trie route over the host routes of this /16
        if (!present(vrf, host4(address) & tb_mask(24), 24))
          add(vrf, host4(address) & tb_mask(24), 24, routes.result());
        else remove(vrf, host4(address) & tb_mask(24), 24);
      end else begin
        host_change(vrf, FAMILY_IPV4, host4(address), 6, kl_tb_random::chance(10));
      end
      if (kl_tb_random::chance(20)) probe_host(vrf, FAMILY_IPV4, host4(address));
      if (kl_tb_random::chance(3)) env.commands.wait_idle();
    end
    env.commands.wait_idle();
    foreach (host_pool[v]) begin
      foreach (host_pool[v][i]) probe_host(v, FAMILY_IPV4, host4(host_pool[v][i]));
    end
    wait_directed();
    stop_traffic();
  endtask

endclass

// more host routes than the table holds: relocation chains, then routes taken by the trie,
// all under full-rate lookups
class kl_tb_test_host_full extends kl_tb_host_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_DELETE.OK",
        "cmd.ROUTE_MODIFY.OK",
        "host.relocation",
        "host.relocation_chain",
        "host.to_trie",
        "host.probe",
        "host.lookup_hit"
    };
  endfunction

  virtual task body();
    int unsigned order[$];
    bit [31:0] address;
    configure_vrf(310, ACTION_DROP);
    configure_vrf(311, ACTION_DROP);
    make_hosts(310, 290, 4);
    make_hosts(311, 20, 1);
    start_traffic('{310, 311}, 100, 100);
    env.lookup.generator.random_percent = 10;

    // fill past the table's 256 slots
    foreach (host_pool[311][i]) add(311, host4(host_pool[311][i]), 32, routes.result());
    foreach (host_pool[310][i]) begin
      add(310, host4(host_pool[310][i]), 32, routes.result());
      if (i % 64 == 63) env.commands.wait_idle();
    end
    env.commands.wait_idle();
    foreach (host_pool[310][i]) if (i % 7 == 0) probe_host(310, FAMILY_IPV4, host4(host_pool[310][i]));
    wait_directed();

    // modify every route wherever it lives, then delete two thirds and add some back
    foreach (host_pool[310][i]) if (i % 3 == 0) modify(310, host4(host_pool[310][i]), 32, routes.result());
    env.commands.wait_idle();
    for (int unsigned i = 0; i < host_pool[310].size(); i++) order.push_back(i);
    order.shuffle();
    foreach (order[k]) begin
      if (k % 3 == 2) continue;
      address = host_pool[310][order[k]];
      remove(310, host4(address), 32);
      if (k % 40 == 39) env.commands.wait_idle();
    end
    env.commands.wait_idle();
    foreach (order[k]) begin
      if (k % 3 == 2 || k % 4 != 0) continue;
      address = host_pool[310][order[k]];
      add(310, host4(address), 32, routes.result());
      probe_host(310, FAMILY_IPV4, host4(address));
    end
    env.commands.wait_idle();
    foreach (host_pool[310][i]) if (i % 5 == 0) probe_host(310, FAMILY_IPV4, host4(host_pool[310][i]));
    wait_directed();

    // empty the table and fill part of it again
    foreach (host_pool[310][i]) begin
      if (present_in(310, FAMILY_IPV4, host4(host_pool[310][i])))
        remove(310, host4(host_pool[310][i]), 32);
    end
    env.commands.wait_idle();
    foreach (host_pool[310][i]) if (i < 100) add(310, host4(host_pool[310][i]), 32, routes.result());
    env.commands.wait_idle();
    foreach (host_pool[311][i]) probe_host(311, FAMILY_IPV4, host4(host_pool[311][i]));
    wait_directed();
    stop_traffic();
  endtask

endclass

// delete and add again, and modify, inside one grace period, with lookups on the same address
class kl_tb_test_host_readd extends kl_tb_host_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_DELETE.OK",
        "cmd.ROUTE_MODIFY.OK",
        "host.placed",
        "host.removed",
        "host.rewrite"
    };
  endfunction

  virtual task body();
    bit [31:0] address;
    configure_vrf(320, ACTION_PUNT);
    make_hosts(320, 40, 2);
    start_traffic('{320}, 100, 100);
    env.lookup.generator.random_percent = 5;
    foreach (host_pool[320][i]) add(320, host4(host_pool[320][i]), 32, routes.result());
    env.commands.wait_idle();
    for (int unsigned round = 0; round < 3; round++) begin
      foreach (host_pool[320][i]) begin
        address = host_pool[320][i];
        remove(320, host4(address), 32);
        add(320, host4(address), 32, routes.result());
        if (kl_tb_random::chance(50)) modify(320, host4(address), 32, routes.result());
        remove(320, host4(address), 32);
        add(320, host4(address), 32, routes.result());
        for (int unsigned k = 0; k < 4; k++) probe_host(320, FAMILY_IPV4, host4(address));
        if (i % 8 == 7) env.commands.wait_idle();
      end
      env.commands.wait_idle();
    end
    wait_directed();
    stop_traffic();
  endtask

endclass

// host routes staged in transactions beside trie routes, published by the commit's flip
class kl_tb_test_host_txn extends kl_tb_host_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.TXN_BEGIN.OK",
        "cmd.TXN_COMMIT.OK",
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_DELETE.OK",
        "host.commit_step",
        "host.own_step",
        "host.lookup_hit"
    };
  endfunction

  virtual task body();
    bit [31:0] address;
    configure_vrf(330, ACTION_DROP);
    configure_vrf(331, ACTION_PUNT);
    make_hosts(330, 60, 2);
    make_hosts(331, 30, 1);
    start_traffic('{330, 331}, 100, 100);
    env.lookup.generator.random_percent = 10;

    for (int unsigned round = 0; round < 12; round++) begin
      // a transaction of host routes and trie routes, another of host routes alone
      send(transaction_command(OP_TXN_BEGIN, 330));
      for (int unsigned k = 0; k < 8; k++) begin
        address = host_pool[330][kl_tb_random::below(host_pool[330].size())];
        host_change(330, FAMILY_IPV4, host4(address), 5);
        if (k % 3 == 0) begin
          if (!present(330, host4(address) & tb_mask(24), 24))
            add(330, host4(address) & tb_mask(24), 24, routes.result());
          else remove(330, host4(address) & tb_mask(24), 24);
        end
      end
      if (round % 2 == 1) send(transaction_command(OP_TXN_BEGIN, 331));
      for (int unsigned k = 0; k < 5; k++) begin
        address = host_pool[331][kl_tb_random::below(host_pool[331].size())];
        host_change(331, FAMILY_IPV4, host4(address), 5);
      end
      if (round % 2 == 1) send(transaction_command(OP_TXN_COMMIT, 331));
      env.wait_cycles(kl_tb_random::range(0, 400));
      send(transaction_command(OP_TXN_COMMIT, 330));
      foreach (host_pool[330][i]) if (i % 6 == round % 6) probe_host(330, FAMILY_IPV4, host4(host_pool[330][i]));
      env.commands.wait_idle();
    end
    wait_directed();
    stop_traffic();
  endtask

endclass

// IPv4 and IPv6 host routes in one VRF, a /128 taking two slots of one line
class kl_tb_test_host_dual_family extends kl_tb_host_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_MODIFY.OK",
        "cmd.ROUTE_DELETE.OK",
        "host.placed",
        "host.lookup_hit"
    };
  endfunction

  virtual task body();
    bit [ADDR_W-1:0] address;
    bit family;
    configure_vrf(340, ACTION_DROP, 0, 0, FAMILY_IPV4);
    configure_vrf(340, ACTION_PUNT, 0, 0, FAMILY_IPV6);
    make_hosts(340, 60, 2);
    make_hosts6(340, 40);
    start_traffic('{340}, 100, 100);
    env.lookup.generator.random_percent = 15;
    env.lookup.generator.ipv6_percent = 50;

    for (int unsigned i = 0; i < 300; i++) begin
      family = kl_tb_random::chance(45);
      if (family == FAMILY_IPV6) address = host6_pool[340][kl_tb_random::below(host6_pool[340].size())];
      else address = host4(host_pool[340][kl_tb_random::below(host_pool[340].size())]);
      host_change(340, family, address, 5, kl_tb_random::chance(10));
      if (kl_tb_random::chance(25)) probe_host(340, family, address);
      if (kl_tb_random::chance(4)) env.commands.wait_idle();
    end
    env.commands.wait_idle();
    foreach (host6_pool[340][i]) probe_host(340, FAMILY_IPV6, host6_pool[340][i]);
    foreach (host_pool[340][i]) probe_host(340, FAMILY_IPV4, host4(host_pool[340][i]));
    wait_directed();
    stop_traffic();
  endtask

endclass

// many changes of one VRF back to back: its generation reaches the limit of the testbench
// build's four bits, waits for its routes to settle and starts again from zero
class kl_tb_test_host_generation_wrap extends kl_tb_host_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_MODIFY.OK",
        "host.own_step",
        "host.generation_limit",
        "host.release"
    };
  endfunction

  virtual task body();
    bit [31:0] address;
    configure_vrf(350, ACTION_DROP);
    configure_vrf(351, ACTION_DROP);
    make_hosts(350, 24, 1);
    make_hosts(351, 24, 1);
    start_traffic('{350, 351}, 100, 100);
    env.lookup.generator.random_percent = 5;
    for (int unsigned i = 0; i < 160; i++) begin
      address = host_pool[350][kl_tb_random::below(host_pool[350].size())];
      host_change(350, FAMILY_IPV4, host4(address), 3);
      if (i % 5 == 0) begin
        address = host_pool[351][kl_tb_random::below(host_pool[351].size())];
        host_change(351, FAMILY_IPV4, host4(address), 3);
      end
      if (kl_tb_random::chance(30)) probe_host(350, FAMILY_IPV4, host4(address));
      if (i % 40 == 39) env.commands.wait_idle();
    end
    env.commands.wait_idle();
    foreach (host_pool[350][i]) probe_host(350, FAMILY_IPV4, host4(host_pool[350][i]));
    wait_directed();
    stop_traffic();
  endtask

endclass

// more host-route changes staged than the limit: each modify of a settled route queues two
// rewrites that wait for the commit, the excess is refused with BUSY, and a change outside the
// transaction still finds room ahead of the commit
class kl_tb_test_host_staged_limit extends kl_tb_host_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.TXN_BEGIN.OK",
        "cmd.TXN_COMMIT.OK",
        "cmd.ROUTE_MODIFY.OK",
        "cmd.ROUTE_MODIFY.BUSY",
        "cmd.ROUTE_ADD.BUSY",
        "host.commit_step",
        "host.own_step",
        "host.lookup_hit"
    };
  endfunction

  virtual task body();
    bit [31:0] address;
    configure_vrf(360, ACTION_DROP);
    configure_vrf(361, ACTION_PUNT);
    make_hosts(360, 40, 2);
    make_hosts(361, 8, 1);
    start_traffic('{360, 361}, 100, 100);
    env.lookup.generator.random_percent = 10;

    for (int unsigned i = 0; i < 24; i++) add(360, host4(host_pool[360][i]), 32, routes.result());
    env.commands.wait_idle();
    env.wait_cycles(2000);

    for (int unsigned round = 0; round < 3; round++) begin
      send(transaction_command(OP_TXN_BEGIN, 360), 1);
      for (int unsigned i = 0; i < 20; i++)
        modify(360, host4(host_pool[360][i]), 32, routes.result(), 1);
      for (int unsigned i = 24; i < 27; i++)
        add(360, host4(host_pool[360][i]), 32, routes.result(), 1);
      address = host_pool[361][round];
      add(361, host4(address), 32, routes.result(), 1);
      send(transaction_command(OP_TXN_COMMIT, 360), 1);
      for (int unsigned i = 0; i < 27; i++) probe_host(360, FAMILY_IPV4, host4(host_pool[360][i]));
      probe_host(361, FAMILY_IPV4, host4(address));
      env.commands.wait_idle();
      env.wait_cycles(2000);
    end
    wait_directed();
    stop_traffic();
  endtask

endclass

// With host memory at a fixed latency of 400 cycles, eight adds of lengths 25 to 32 in one /24
// (the /32 a host route) and then a /20 add of another VRF, pushed back to back. The /32 waits
// aside behind the earlier changes of its node, so the other VRF's add must complete before it.
class kl_tb_test_host_route_waits_aside extends kl_tb_host_test;

  localparam int unsigned VRF = 370;
  localparam int unsigned OTHER = 371;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
    required = '{"cmd.ROUTE_ADD.OK", "host.placed"};
  endfunction

  virtual task body();
    kl_tb_command node[$];
    kl_tb_command other;
    bit [ADDR_W-1:0] slash24;
    bit [ADDR_W-1:0] address;
    env.host.read_latency_min = 400;
    env.host.read_latency_max = 400;
    env.host.write_latency_min = 400;
    env.host.write_latency_max = 400;
    env.commands.gap_max = 0;
    env.csr.max_delay = 1;
    configure_vrf(VRF, ACTION_DROP);
    configure_vrf(OTHER, ACTION_PUNT);
    start_traffic('{VRF, OTHER}, 100, 100);
    env.wait_cycles(200);

    for (int unsigned round = 0; round < 3; round++) begin
      slash24 = ipv4(10, 40 + round, kl_tb_random::below(256), 0);
      node.delete();
      for (int unsigned length = 25; length <= 32; length++) begin
        address = (slash24 | {8'd0, 8'd0, 8'd0, 8'(kl_tb_random::next()), 96'd0}) & tb_mask(length);
        node.push_back(route_command(OP_ROUTE_ADD, VRF, address, length, routes.result()));
      end
      other = route_command(OP_ROUTE_ADD, OTHER, ipv4(20, 1 + round, 16 * kl_tb_random::below(16), 0),
                            20, routes.result());
      foreach (node[i]) send(node[i]);
      send(other);
      foreach (node[i]) env.commands.wait_done(node[i]);
      env.commands.wait_done(other);
      foreach (node[i])
        if (node[i].status != STATUS_OK)
          kl_tb_report::fail($sformatf("%s completed %s", node[i].show(),
                                       kl_tb_command::status_name(node[i].status)));
      if (other.status != STATUS_OK)
        kl_tb_report::fail($sformatf("%s completed %s", other.show(),
                                     kl_tb_command::status_name(other.status)));
      kl_tb_report::note($sformatf(
                         "round %0d: the /20 of VRF %0d completed %0d cycles after its push, the /32 of VRF %0d %0d cycles after the /20's push",
                         round, OTHER, other.completed - other.pushed, VRF,
                         node[7].completed - other.pushed));
      if (other.completed > node[7].completed)
        kl_tb_report::fail($sformatf(
                           "round %0d: %s completed at edge %0d, after %s of the busy node at edge %0d",
                           round, other.show(), other.completed, node[7].show(),
                           node[7].completed));
      for (int unsigned i = 0; i < 8; i++) probe_host(VRF, FAMILY_IPV4, node[i].address);
      probe(OTHER, other.address, 20, 8);
      env.wait_cycles(500);
    end
    wait_directed();
    stop_traffic();
  endtask

endclass
