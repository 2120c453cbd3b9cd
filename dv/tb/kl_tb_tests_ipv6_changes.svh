// IPv6 route changes through the command port, scored by the command model
virtual class kl_tb_ipv6_command_test extends kl_tb_command_test;

  // {level, path} of an 8-bit cluster
  typedef bit [LENGTH_W+ADDR_W-1:0] cluster_key_t;

  kl_tb_route_key_t known6[int unsigned][$];

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  function kl_tb_command route6_command(opcode_e opcode, int unsigned vrf,
                                        bit [ADDR_W-1:0] address, int unsigned length,
                                        kl_tb_result_t result = 0);
    return route_command(opcode, vrf, address, length, result, FAMILY_IPV6);
  endfunction

  // push; an add also gives the lookup generator a new IPv6 key
  task send6(kl_tb_command command, bit wait_done = 0);
    kl_tb_route_key_t key;
    env.commands.push(command);
    if (command.opcode == OP_ROUTE_ADD && command.allows(STATUS_OK)) begin
      key = tb_route_key(command.length, command.address);
      env.lookup.generator.add_key6(command.vrf, key);
      known6[command.vrf].push_back(key);
    end
    if (wait_done) env.commands.wait_done(command);
  endtask

  task add6(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length,
            kl_tb_result_t result, bit wait_done = 0);
    send6(route6_command(OP_ROUTE_ADD, vrf, address, length, result), wait_done);
  endtask

  task modify6(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length,
               kl_tb_result_t result, bit wait_done = 0);
    send6(route6_command(OP_ROUTE_MODIFY, vrf, address, length, result), wait_done);
  endtask

  task remove6(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length,
               bit wait_done = 0);
    send6(route6_command(OP_ROUTE_DELETE, vrf, address, length), wait_done);
  endtask

  function bit present6(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length);
    return env.model.commands.ordered(vrf).present(FAMILY_IPV6, length, address);
  endfunction

  task configure_both(int unsigned vrf, action_e miss_action);
    configure_vrf(vrf, miss_action);
    configure_vrf(vrf, miss_action, 0, 0, FAMILY_IPV6);
  endtask

  // lookups inside a prefix, at both of its edges and just outside it
  function void probe6(int unsigned vrf, bit [ADDR_W-1:0] address, int unsigned length,
                       int unsigned count = 6);
    bit [ADDR_W-1:0] mask;
    bit [ADDR_W-1:0] low;
    bit [ADDR_W-1:0] high;
    mask = tb_mask(length);
    low  = address & mask;
    high = low | ~mask;
    env.lookup.push(vrf, FAMILY_IPV6, low, HASH_W'(kl_tb_random::next()));
    env.lookup.push(vrf, FAMILY_IPV6, high, HASH_W'(kl_tb_random::next()));
    if (length > 0) begin
      env.lookup.push(vrf, FAMILY_IPV6, low - 1, HASH_W'(kl_tb_random::next()));
      env.lookup.push(vrf, FAMILY_IPV6, high + 1, HASH_W'(kl_tb_random::next()));
    end
    for (int unsigned i = 0; i < count; i++) begin
      env.lookup.push(vrf, FAMILY_IPV6, low | (kl_tb_random::bits128() & ~mask),
                      HASH_W'(kl_tb_random::next()));
    end
  endfunction

  // provider lengths: mostly /32 to /48, some /56 and /64, a few longer
  static function int unsigned ipv6_length(int unsigned deep_percent = 8);
    int unsigned roll;
    roll = kl_tb_random::below(100);
    if (roll < deep_percent) return kl_tb_random::chance(40) ? 128 : kl_tb_random::range(81, 127);
    roll = kl_tb_random::below(100);
    if (roll < 20) return 32;
    if (roll < 30) return kl_tb_random::range(33, 47);
    if (roll < 58) return 48;
    if (roll < 70) return 56;
    if (roll < 82) return 64;
    if (roll < 88) return kl_tb_random::range(17, 31);
    if (roll < 96) return kl_tb_random::range(65, 80);
    return kl_tb_random::range(0, 16);
  endfunction

  // an IPv6 prefix under one of the VRF's /16s, with upper bits shared so that nodes hold several
  function void random_prefix6(int unsigned vrf, int unsigned deep_percent,
                               output bit [ADDR_W-1:0] address, output int unsigned length);
    length  = ipv6_length(deep_percent);
    address = kl_tb_random::bits128();
    if (pools.exists(vrf) && pools[vrf].size() > 0)
      address[127:112] = pools[vrf][kl_tb_random::below(pools[vrf].size())];
    address[111:96] = 16'(kl_tb_random::below(8));
    if (length > 64) begin
      address[95:64] = 32'(kl_tb_random::below(4));
      address[63:48] = 16'(kl_tb_random::below(4));
      if (kl_tb_random::chance(50)) address[47:16] = 32'(kl_tb_random::below(4));
    end
    address &= tb_mask(length);
  endfunction

  // one random IPv6 change: mostly adds early, a mix later, some that must fail
  task random_change6(int unsigned vrf, int unsigned fail_percent = 5, int unsigned add_percent = 45,
                      int unsigned deep_percent = 8);
    bit [ADDR_W-1:0] address;
    int unsigned length;
    kl_tb_route_key_t key;
    if (kl_tb_random::below(100) < add_percent || known6[vrf].size() == 0) begin
      random_prefix6(vrf, deep_percent, address, length);
    end else begin
      key = known6[vrf][kl_tb_random::below(known6[vrf].size())];
      length = key[ADDR_W+:LENGTH_W];
      address = key[ADDR_W-1:0];
    end
    if (kl_tb_random::chance(fail_percent)) begin
      if (present6(vrf, address, length)) add6(vrf, address, length, routes.result());
      else if (kl_tb_random::chance(50)) remove6(vrf, address, length);
      else modify6(vrf, address, length, routes.result());
    end else if (!present6(vrf, address, length)) begin
      add6(vrf, address, length, routes.result());
    end else if (kl_tb_random::chance(50)) begin
      modify6(vrf, address, length, routes.result());
    end else begin
      remove6(vrf, address, length);
    end
  endtask

  task wait_directed6();
    while (env.lookup.directed.size() > 0) env.wait_cycles(1);
    env.wait_cycles(TB_RECIRCULATED_LATENCY + 200);
  endtask

  // recirculated responses at most 96 cycles with the port ready, and enough of them
  function void check_recirculated(int unsigned at_least, bit ready_always);
    kl_tb_lookup_agent agent;
    agent = env.lookup;
    kl_tb_report::note($sformatf(
                       "recirculated %0d of %0d responses, latency max %0d (single pass max %0d)",
                       agent.recirculated_responses,
                       agent.responded,
                       agent.recirculated_latency_max,
                       agent.single_latency_max
                       ));
    if (agent.recirculated_responses < at_least)
      kl_tb_report::fail($sformatf("only %0d recirculated responses, fewer than %0d",
                                   agent.recirculated_responses, at_least));
    if (!ready_always) return;
    if (agent.recirculated_latency_max > 96)
      kl_tb_report::fail($sformatf("recirculated latency %0d with the response port ready",
                                   agent.recirculated_latency_max));
    if (agent.recirculated_exact != agent.recirculated_responses)
      kl_tb_report::fail($sformatf("%0d of %0d recirculated responses not at %0d cycles",
                                   agent.recirculated_responses - agent.recirculated_exact,
                                   agent.recirculated_responses, TB_RECIRCULATED_LATENCY));
  endfunction

  // IPv4 and IPv6 tables of several VRFs, built through commands
  // Units per walk-stage class that the command model's tables need, from the node formats of
  // the microarchitecture: quarter, half, line, leaf-backed line and fence.
  function void model_units(int unsigned vrfs[$], output int unsigned units[NUM_WALK_STAGES+1][5]);
    kl_tb_route_table table_set;
    cluster_key_t key;
    int unsigned length;
    int unsigned level;
    int unsigned base;
    bit [ADDR_W-1:0] prefix;
    bit [7:0] value;
    bit present[cluster_key_t];
    bit [255:0] children[cluster_key_t];
    kl_tb_route_key_t members[cluster_key_t][$];
    foreach (units[s, k]) units[s][k] = 0;
    foreach (vrfs[v]) begin
      table_set = env.model.commands.ordered(vrfs[v]);
      present.delete();
      children.delete();
      members.delete();
      foreach (table_set.routes[FAMILY_IPV6][route]) begin
        length = route[ADDR_W+:LENGTH_W];
        prefix = route[ADDR_W-1:0];
        if (length <= ROOT_BITS) continue;
        level = (length - ROOT_BITS + STRIDE_BITS - 1) / STRIDE_BITS;
        for (int unsigned j = 1; j <= level; j++) begin
          base = ROOT_BITS + STRIDE_BITS * (j - 1);
          key = {LENGTH_W'(j), prefix & tb_mask(base)};
          present[key] = 1;
          if (!children.exists(key)) children[key] = '0;
          if (j < level) children[key][prefix[ADDR_W-1-base-:8]] = 1;
          else members[key].push_back(route);
        end
      end
      foreach (present[cluster]) begin
        bit [3:0] rel[256];
        kl_tb_result_t result[256];
        bit header;
        int unsigned entries;
        int unsigned runs;
        int unsigned with_leaf_lines;
        int unsigned a;
        int unsigned s;
        int unsigned stage;
        bit [15:0] leaf_lines_used;
        level = cluster[ADDR_W+:LENGTH_W];
        base = ROOT_BITS + STRIDE_BITS * (level - 1);
        stage = tb_level_stage(level);
        foreach (rel[i]) rel[i] = 0;
        if (members.exists(cluster)) begin
          foreach (members[cluster][m]) begin
            length = members[cluster][m][ADDR_W+:LENGTH_W] - base;
            prefix = members[cluster][m][ADDR_W-1:0];
            value = prefix[ADDR_W-1-base-:8];
            // a full-length leaf over a child becomes that child's header
            if (length == STRIDE_BITS && children[cluster][value]) continue;
            for (int unsigned i = 0; i < (1 << (STRIDE_BITS - length)); i++) begin
              a = (value & ~((1 << (STRIDE_BITS - length)) - 1)) + i;
              if (length >= rel[a]) begin
                rel[a] = 4'(length);
                result[a] = table_set.routes[FAMILY_IPV6][members[cluster][m]];
              end
            end
          end
        end
        header = 0;
        if (level > 1)
          header = table_set.routes[FAMILY_IPV6].exists(tb_route_key(base, cluster[ADDR_W-1:0]));
        entries = header;
        runs = 0;
        leaf_lines_used = '0;
        a = 0;
        while (a < 256) begin
          if (children[cluster][a]) begin
            if (rel[a] != 0) begin
              entries++;
              leaf_lines_used[runs/ENTRIES_PER_LINE] = 1;
            end
            entries++;
            runs++;
            a++;
          end else begin
            s = a;
            a++;
            while (a < 256 && !children[cluster][a] && rel[a] == rel[s]
                   && (rel[s] == 0 || result[a] == result[s]))
              a++;
            if (rel[s] != 0 || s != 0) begin
              entries++;
              runs++;
            end
          end
        end
        if (entries <= 4) units[stage][0]++;
        else if (entries <= 8) units[stage][1]++;
        else if (entries <= ENTRIES_PER_LINE) units[stage][2]++;
        else begin
          units[stage][4]++;
          with_leaf_lines = $countones(leaf_lines_used);
          units[stage][3] += with_leaf_lines;
          units[stage][2] += (runs + ENTRIES_PER_LINE - 1) / ENTRIES_PER_LINE - with_leaf_lines;
        end
      end
    end
  endfunction

  // the model's needs beside the design's counts
  task audit_model(int unsigned vrfs[$], string point);
    int unsigned units[NUM_WALK_STAGES+1][5];
    string text;
    model_units(vrfs, units);
    text = "";
    for (int unsigned stage = 1; stage <= NUM_WALK_STAGES; stage++) begin
      text = {text, $sformatf(" [stage %0d] %0d %0d %0d %0d %0d", stage, units[stage][0],
                              units[stage][1], units[stage][2], units[stage][3], units[stage][4])};
    end
    kl_tb_report::note($sformatf(
                       "model units %s, quarter half line leaf-line fence per stage:%s", point,
                       text));
  endtask

  task build_tables(int unsigned first, int unsigned count, int unsigned changes4,
                    int unsigned changes6, int unsigned deep_percent);
    bit [15:0] pool[$];
    for (int unsigned v = first; v < first + count; v++) begin
      configure_both(v, kl_tb_random::chance(50) ? ACTION_DROP : ACTION_PUNT);
      kl_tb_route_generator::make_pool(6, pool);
      pools[v] = pool;
    end
    for (int unsigned i = 0; i < changes4; i++) random_change(first + i % count, 0, 0, 100);
    for (int unsigned i = 0; i < changes6; i++) random_change6(first + i % count, 0, 100, deep_percent);
    env.commands.wait_idle();
  endtask

endclass

class kl_tb_test_ipv6_cmd_levels extends kl_tb_ipv6_command_test;

  localparam bit [ADDR_W-1:0] BASE = 128'h2001_0db8_85a3_0042_1000_8a2e_0370_7334;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_MODIFY.OK", "cmd.ROUTE_DELETE.OK",
                 "lookup.recirculated", "response.default_route", "scoreboard.command_window"};
  endfunction

  virtual task body();
    bit [ADDR_W-1:0] address[129];
    int unsigned order[$];
    configure_both(500, ACTION_PUNT);
    pools[500] = '{BASE[127:112], 16'h2a02, 16'h3fff};
    for (int unsigned i = 0; i < 60; i++) random_change6(500, 0, 100, 20);
    for (int unsigned i = 0; i < 30; i++) random_change(500, 0, 0, 100);
    env.commands.wait_idle();
    env.lookup.generator.ipv6_percent = 70;
    start_traffic('{500}, 100, 100);

    // every length, added, checked, modified, checked
    for (int unsigned l = 0; l <= 128; l++) begin
      address[l] = BASE & tb_mask(l);
      if (present6(500, address[l], l)) remove6(500, address[l], l, 1);
      add6(500, address[l], l, RESULT_W'(100 + l), 1);
      probe6(500, address[l], l);
    end
    for (int unsigned l = 0; l <= 128; l++) begin
      modify6(500, address[l], l, RESULT_W'(300 + l), 1);
      probe6(500, address[l], l);
    end
    modify6(500, address[96], 96, {1'b1, 16'd3}, 1);
    probe6(500, address[96], 96, 30);

    // deletes, inner first
    for (int l = 128; l >= 0; l--) begin
      remove6(500, address[l], l, 1);
      probe6(500, address[l], l);
    end

    // again, then deletes outer first, so every deeper node keeps its routes while its ancestors
    // are copied
    for (int unsigned l = 0; l <= 128; l++) add6(500, address[l], l, RESULT_W'(600 + l));
    env.commands.wait_idle();
    for (int unsigned l = 0; l <= 128; l++) begin
      remove6(500, address[l], l, 1);
      probe6(500, address[l], l);
      if (l % 8 == 0) probe6(500, address[128], 128, 2);
    end

    // every length again, in random order and without waiting
    for (int unsigned l = 0; l <= 128; l++) order.push_back(l);
    order.shuffle();
    foreach (order[i]) add6(500, address[order[i]], order[i], RESULT_W'(900 + order[i]));
    for (int unsigned i = 0; i < 40; i++) probe6(500, address[kl_tb_random::below(129)], 64, 2);
    env.commands.wait_idle();
    order.shuffle();
    foreach (order[i]) begin
      if (i % 3 == 0) modify6(500, address[order[i]], order[i], RESULT_W'(1200 + order[i]));
      else remove6(500, address[order[i]], order[i]);
      if (i % 10 == 0) probe6(500, address[order[i]], order[i], 2);
    end
    env.commands.wait_idle();
    for (int unsigned l = 0; l <= 128; l += 4) probe6(500, address[l], l, 2);
    wait_directed6();
    stop_traffic();
    check_recirculated(100, 1);
  endtask

endclass

class kl_tb_test_ipv6_cmd_neighbours extends kl_tb_ipv6_command_test;

  localparam bit [ADDR_W-1:0] PAIR = 128'h2001_0db8_0000_0007_0000_0000_0000_1230;
  localparam bit [ADDR_W-1:0] EXACT_80 = 128'h2001_0db8_0000_0007_0001_0000_0000_0000;
  localparam bit [ADDR_W-1:0] UNDER_81 = 128'h2001_0db8_0000_0007_0001_8000_0000_0000;
  localparam bit [ADDR_W-1:0] ALONE_81 = 128'h2001_0db8_0000_0007_0002_0000_0000_0000;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"lookup.recirculated", "cmd.ROUTE_DELETE.OK"};
  endfunction

  // every address from two below to two above the pair's /126
  local function void around_pair();
    for (int i = -2; i < 6; i++)
      for (int unsigned k = 0; k < 2; k++)
        env.lookup.push(600, FAMILY_IPV6, PAIR + ADDR_W'(i), HASH_W'(kl_tb_random::next()));
  endfunction

  local function void around_80();
    probe6(600, EXACT_80, 80, 8);
    probe6(600, UNDER_81, 81, 8);
    probe6(600, EXACT_80, 81, 8);
    probe6(600, ALONE_81, 81, 8);
    probe6(600, ALONE_81 | 128'h8000_0000_0000, 81, 8);
  endfunction

  virtual task body();
    configure_both(600, ACTION_DROP);
    pools[600] = '{16'h2001};
    add6(600, PAIR & tb_mask(64), 64, 10, 1);
    start_traffic('{600}, 100, 100);
    env.lookup.generator.ipv6_percent = 80;

    // a /127 and the /128s inside and beside it, added and deleted in both orders
    add6(600, PAIR, 127, 11, 1);
    around_pair();
    add6(600, PAIR | 128'h1, 128, 12, 1);
    around_pair();
    add6(600, PAIR, 128, 13, 1);
    around_pair();
    add6(600, PAIR + 128'h2, 128, 14, 1);
    around_pair();
    remove6(600, PAIR, 127, 1);
    around_pair();
    modify6(600, PAIR | 128'h1, 128, 15, 1);
    around_pair();
    add6(600, PAIR, 127, 16, 1);
    around_pair();
    remove6(600, PAIR, 128, 1);
    around_pair();
    remove6(600, PAIR | 128'h1, 128, 1);
    around_pair();
    remove6(600, PAIR + 128'h2, 128, 1);
    around_pair();
    remove6(600, PAIR, 127, 1);
    around_pair();
    wait_directed6();

    // a route ending exactly at /80, a /81 under it and a /81 alone
    add6(600, EXACT_80, 80, 20, 1);
    around_80();
    add6(600, UNDER_81, 81, 21, 1);
    around_80();
    add6(600, ALONE_81, 81, 22, 1);
    around_80();
    modify6(600, EXACT_80, 80, 23, 1);
    around_80();
    remove6(600, UNDER_81, 81, 1);
    around_80();
    add6(600, EXACT_80, 81, 24, 1);
    around_80();
    remove6(600, EXACT_80, 80, 1);
    around_80();
    remove6(600, EXACT_80, 81, 1);
    around_80();
    remove6(600, ALONE_81, 81, 1);
    around_80();

    // the same pairs changed back to back under traffic
    for (int unsigned round = 0; round < 6; round++) begin
      add6(600, PAIR, 127, RESULT_W'(30 + round));
      add6(600, PAIR | 128'h1, 128, RESULT_W'(40 + round));
      add6(600, EXACT_80, 80, RESULT_W'(50 + round));
      add6(600, UNDER_81, 81, RESULT_W'(60 + round));
      around_pair();
      around_80();
      remove6(600, PAIR | 128'h1, 128);
      remove6(600, PAIR, 127);
      remove6(600, UNDER_81, 81);
      remove6(600, EXACT_80, 80);
      around_pair();
      around_80();
      env.wait_cycles(kl_tb_random::range(0, 300));
    end
    env.commands.wait_idle();
    around_pair();
    around_80();
    wait_directed6();
    stop_traffic();
    check_recirculated(20, 1);
    audit_units("at the end");
  endtask

endclass

// mixed families at full rate, with and without response back-pressure
class kl_tb_test_ipv6_cmd_traffic extends kl_tb_ipv6_command_test;

  bit backpressure;

  function new(kl_tb_env env, bit backpressure);
    super.new(env);
    this.backpressure = backpressure;
    required = '{"lookup.recirculated"};
    if (backpressure) required.push_back("lookup.reentry_while_full");
  endfunction

  virtual task body();
    int unsigned vrfs[$];
    int unsigned responded;
    int unsigned exact;
    build_tables(620, 4, 200, 600, 40);
    vrfs = '{620, 621, 622, 623};

    // IPv4 alone: every response at 44 cycles
    env.lookup.generator.ipv6_percent = 0;
    responded = env.lookup.responded;
    exact = env.lookup.exact_latency;
    if (!backpressure) begin
      random_lookups(vrfs, 3000, 100, 100);
      if (env.lookup.exact_latency - exact != env.lookup.responded - responded)
        kl_tb_report::fail($sformatf("%0d of %0d IPv4 responses not at %0d cycles",
                                     (env.lookup.responded - responded)
                                     - (env.lookup.exact_latency - exact),
                                     env.lookup.responded - responded, LOOKUP_LATENCY));
    end

    // both families; with back-pressure the completion buffer fills
    env.lookup.generator.ipv6_percent = 50;
    env.lookup.generator.random_percent = 10;
    if (backpressure) begin
      random_lookups(vrfs, 6000, 100, 50);
      env.lookup.hold_percent = 2;
      env.lookup.hold_max = 300;
      random_lookups(vrfs, 6000, 100, 95);
    end else begin
      random_lookups(vrfs, 20000, 100, 100);
    end

    // changes of both families while the traffic runs
    start_traffic(vrfs, 100, backpressure ? 80 : 100);
    for (int unsigned i = 0; i < 300; i++) begin
      if (kl_tb_random::chance(70)) random_change6(vrfs[kl_tb_random::below(4)], 3, 40, 40);
      else random_change(vrfs[kl_tb_random::below(4)], 3, 0, 40);
      if (kl_tb_random::chance(5)) env.wait_cycles(kl_tb_random::range(1, 300));
    end
    env.commands.wait_idle();
    env.lookup.hold_percent = 0;
    env.lookup.hold_max = 0;
    env.wait_cycles(300);
    stop_traffic();
    if (backpressure && env.lookup.max_occupancy != CB_DEPTH)
      kl_tb_report::fail($sformatf("completion buffer never full (most in flight %0d)",
                                   env.lookup.max_occupancy));
    check_recirculated(1000, !backpressure);
    kl_tb_report::note(env.lookup.figures());
  endtask

endclass

class kl_tb_test_ipv6_cmd_churn extends kl_tb_ipv6_command_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_DELETE.OK", "lookup.recirculated",
                 "scoreboard.command_window"};
  endfunction

  virtual task body();
    int unsigned vrfs[$];
    build_tables(640, 4, 60, 150, 30);
    vrfs = '{640, 641, 642, 643};
    env.lookup.generator.ipv6_percent = 60;
    start_traffic(vrfs, 100, 70);
    env.lookup.hold_percent = 1;
    env.lookup.hold_max = 120;
    for (int unsigned i = 0; i < 1500; i++) begin
      if (kl_tb_random::chance(70))
        random_change6(vrfs[kl_tb_random::below(4)], 6, i < 500 ? 70 : 40, 30);
      else random_change(vrfs[kl_tb_random::below(4)], 6, 0, i < 500 ? 70 : 40);
      if (kl_tb_random::chance(3)) env.wait_cycles(kl_tb_random::range(1, 400));
    end
    env.commands.wait_idle();
    env.lookup.hold_percent = 0;
    env.wait_cycles(200);
    stop_traffic();
    check_recirculated(500, 0);
  endtask

endclass

class kl_tb_test_ipv6_cmd_default_delete extends kl_tb_ipv6_command_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"response.default_route", "response.miss_ACTION_PUNT", "lookup.recirculated"};
  endfunction

  virtual task body();
    configure_both(660, ACTION_PUNT);
    pools[660] = '{16'h2001, 16'h2600};
    for (int unsigned i = 0; i < 120; i++) random_change6(660, 0, 100, 40);
    add6(660, '0, 0, 11, 1);
    env.commands.wait_idle();

    env.lookup.generator.random_percent = 40;
    env.lookup.generator.ipv6_percent = 90;
    start_traffic('{660}, 100, 100);
    env.wait_cycles(300);
    for (int unsigned round = 0; round < 6; round++) begin
      remove6(660, '0, 0);
      if (round % 2 == 1) random_change6(660, 0, 50, 40);
      env.wait_cycles(kl_tb_random::range(50, 600));
      add6(660, '0, 0, RESULT_W'(20 + round));
      env.wait_cycles(kl_tb_random::range(50, 600));
      modify6(660, '0, 0, RESULT_W'(30 + round));
      env.wait_cycles(kl_tb_random::range(50, 600));
    end
    remove6(660, '0, 0, 1);
    for (int unsigned i = 0; i < 200; i++)
      env.lookup.push(660, FAMILY_IPV6, kl_tb_random::bits128(), HASH_W'(kl_tb_random::next()));
    wait_directed6();
    stop_traffic();
    check_recirculated(50, 1);
  endtask

endclass

class kl_tb_test_ipv6_cmd_flip_every_slot extends kl_tb_ipv6_command_test;

  bit watching;
  bit bank[int unsigned];
  longint last_flip;
  int unsigned flips;
  int unsigned back_to_back;
  int unsigned recirculating_flips;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"flip.consecutive_write_slots", "flip.while_recirculating", "lookup.recirculated"};
  endfunction

  // bank flips of the test's VRFs, and whether a recirculated lookup was in flight
  local task watch_flips(int unsigned vrfs[$]);
    bit now_bank;
    bit recirculating;
    foreach (vrfs[i]) bank[vrfs[i]] = env.image.backdoor.bank(int'(vrfs[i]));
    while (watching) begin
      env.wait_cycles(1);
      foreach (vrfs[i]) begin
        now_bank = env.image.backdoor.bank(int'(vrfs[i]));
        if (now_bank == bank[vrfs[i]]) continue;
        bank[vrfs[i]] = now_bank;
        flips++;
        recirculating = 0;
        foreach (env.lookup.in_flight[k])
          if (env.lookup.in_flight[k].recirculated) recirculating = 1;
        if (recirculating) begin
          recirculating_flips++;
          kl_tb_coverage::hit("flip.while_recirculating");
        end
        if (env.cycle - last_flip == 16) begin
          back_to_back++;
          kl_tb_coverage::hit("flip.consecutive_write_slots");
        end
        last_flip = env.cycle;
      end
    end
  endtask

  virtual task body();
    int unsigned vrfs[$];
    env.host.read_latency_min = 1;
    env.host.read_latency_max = 8;
    env.host.write_latency_min = 1;
    env.host.write_latency_max = 8;
    env.commands.gap_max = 0;
    env.csr.max_delay = 1;
    build_tables(680, 8, 0, 240, 60);
    for (int unsigned v = 680; v < 688; v++) vrfs.push_back(v);
    env.lookup.generator.ipv6_percent = 90;
    env.lookup.generator.random_percent = 5;
    start_traffic(vrfs, 100, 100);
    watching = 1;
    fork
      watch_flips(vrfs);
    join_none
    for (int unsigned i = 0; i < 800; i++) random_change6(vrfs[i % 8], 0, 40, 60);
    env.commands.wait_idle();
    watching = 0;
    kl_tb_report::note($sformatf(
                       "flips: %0d seen, %0d one write slot after the previous, %0d with a recirculated lookup in flight",
                       flips,
                       back_to_back,
                       recirculating_flips
                       ));
    env.wait_cycles(300);
    stop_traffic();
    check_recirculated(1000, 1);
  endtask

endclass

class kl_tb_test_ipv6_cmd_ecc_second_pass extends kl_tb_ipv6_command_test;

  function new(kl_tb_env env);
    super.new(env);
    leaks_possible = 1;
    required = '{"response.ecc_punt", "lookup.recirculated"};
  endfunction

  // a recirculating lookup, checked against the route model on the mirrored images, and a word
  // that its second pass reads
  local function bit find(kl_tb_memory_e memory, output kl_tb_lookup_request request,
                          output kl_tb_word_ref_t word);
    kl_tb_lookup_response walked;
    kl_tb_route_table table6;
    kl_tb_result_t result;
    int unsigned length;
    kl_tb_route_key_t key;
    int unsigned picks[$];
    table6 = env.model.commands.ordered(700);
    word = '0;
    request = new();
    for (int unsigned tries = 0; tries < 2000; tries++) begin
      key = known6[700][kl_tb_random::below(known6[700].size())];
      if (key[ADDR_W+:LENGTH_W] <= 80 || !table6.present(FAMILY_IPV6, key[ADDR_W+:LENGTH_W], key[ADDR_W-1:0]))
        continue;
      request.vrf = 700;
      request.family = FAMILY_IPV6;
      request.hash = HASH_W'(kl_tb_random::next());
      request.address = key[ADDR_W-1:0] | (kl_tb_random::bits128() & ~tb_mask(key[ADDR_W+:LENGTH_W]));
      walked = env.walker.lookup(700, FAMILY_IPV6, request.address, request.hash);
      if (!table6.lookup(FAMILY_IPV6, request.address, result, length)) length = 0;
      if (!walked.match || walked.length != length || !env.walker.recirculated) begin
        kl_tb_report::note($sformatf("mirrored walk of %s gives %s (recirculated %0d), model /%0d",
                                     request.show(), walked.show(), env.walker.recirculated,
                                     length));
        continue;
      end
      picks.delete();
      for (int unsigned i = env.walker.second_pass_first; i < env.walker.used.size(); i++)
        if (env.walker.used[i].memory == 4'(memory)) picks.push_back(i);
      if (picks.size() == 0) continue;
      word = env.walker.used[picks[kl_tb_random::below(picks.size())]];
      return 1;
    end
    return 0;
  endfunction

  local task try_word(kl_tb_memory_e memory);
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    bit [31:0] value;
    int unsigned punts;
    env.image.mirror_tables();
    if (!find(memory, request, word)) begin
      kl_tb_report::fail($sformatf("no recirculating lookup reads %s in its second pass",
                                   memory.name()));
      return;
    end
    env.write_ok(REG_ECC_UNCORRECTABLE, 0);
    env.write_ok(REG_IRQ_STATUS, 32'hf);
    env.image.inject(word, 2);
    punts = env.model.ecc_punts;
    for (int unsigned i = 0; i < 3; i++)
      env.lookup.push(700, FAMILY_IPV6, request.address, request.hash);
    random_lookups('{700}, 400, 100, 100);
    env.wait_cycles(10);
    if (env.model.ecc_punts < punts + 3)
      kl_tb_report::fail($sformatf("%s did not punt with %s stage %0d line %0d word %0d uncorrectable",
                                   request.show(), memory.name(), word.unit, word.line, word.word));
    env.read_ok(REG_ECC_UNCORRECTABLE, value);
    if (value == 0) kl_tb_report::fail("ECC_UNCORRECTABLE zero after a second-pass error");
    env.read_ok(REG_ECC_LAST, value);
    if (value != {tb_memory_number(memory, word.unit), 24'(word.line)})
      kl_tb_report::fail($sformatf("ECC_LAST %08h after an error in %s stage %0d line %0d", value,
                                   memory.name(), word.unit, word.line));
    env.read_ok(REG_IRQ_STATUS, value);
    if (!value[1]) kl_tb_report::fail("IRQ_STATUS bit 1 clear after an uncorrectable error");
    kl_tb_report::note($sformatf("%s punted with %s stage %0d line %0d word %0d uncorrectable",
                                 request.show(), memory.name(), word.unit, word.line, word.word));
    env.image.repair(word);
    for (int unsigned i = 0; i < 3; i++)
      env.lookup.push(700, FAMILY_IPV6, request.address, request.hash);
    random_lookups('{700}, 200, 100, 100);
  endtask

  // Random deep routes seldom put more than 16 runs into one node past bit 80, so a cluster of
  // /88s under one /80 is added to give the second pass a fence node at stage 1.
  local task fence_cluster();
    bit [ADDR_W-1:0] address;
    address = '0;
    address[127:112] = 16'h2001;
    address[111:96] = 16'h0003;
    address[95:64] = 32'h1;
    address[63:48] = 16'h2;
    for (int unsigned i = 0; i < 24; i++) begin
      address[47:40] = 8'(10 * i + 3);
      add6(700, address, 88, routes.result());
    end
  endtask

  virtual task body();
    configure_both(700, ACTION_PUNT);
    pools[700] = '{16'h2001, 16'h2a00};
    for (int unsigned i = 0; i < 200; i++) random_change6(700, 0, 100, 70);
    fence_cluster();
    env.commands.wait_idle();
    env.wait_cycles(500);
    env.lookup.generator.ipv6_percent = 100;
    try_word(TB_WALK_RUN);
    try_word(TB_WALK_RUN);
    try_word(TB_WALK_FENCE);
    check_recirculated(50, 1);
  endtask

endclass

// both families of one VRF in one transaction, published by one flip
class kl_tb_test_ipv6_cmd_both_families extends kl_tb_ipv6_command_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.TXN_BEGIN.OK", "cmd.TXN_COMMIT.OK", "lookup.recirculated"};
  endfunction

  virtual task body();
    bit [ADDR_W-1:0] address;
    int unsigned length;
    bit start_bank;
    int unsigned flips;
    bit now_bank;
    kl_tb_command begin_command;
    kl_tb_command commit;
    configure_both(720, ACTION_PUNT);
    pools[720] = '{16'h0b01, 16'h2001};
    for (int unsigned i = 0; i < 60; i++) random_change(720, 0, 0, 100);
    for (int unsigned i = 0; i < 100; i++) random_change6(720, 0, 100, 40);
    env.commands.wait_idle();
    env.lookup.generator.ipv6_percent = 50;
    start_traffic('{720}, 100, 100);

    for (int unsigned round = 0; round < 10; round++) begin
      begin_command = transaction_command(OP_TXN_BEGIN, 720);
      send(begin_command, 1);
      start_bank = env.image.backdoor.bank(720);
      flips = 0;
      for (int unsigned i = 0; i < 8; i++) begin
        if (i % 2 == 0) random_change(720, 0, 0, 50);
        else random_change6(720, 0, 50, 40);
      end
      if (round % 2 == 0) begin
        address = {16'h2001, 16'h0000, 16'h0001, 16'(round), 64'h0};
        length = 64;
        if (!present6(720, address, length)) add6(720, address, length, RESULT_W'(1500 + round));
        else remove6(720, address, length);
        address = {16'h0b01, 8'(round), 8'd0, 96'd0};
        length = 24;
        if (!present(720, address, length)) add(720, address, length, RESULT_W'(1600 + round));
        else remove(720, address, length);
      end
      commit = transaction_command(OP_TXN_COMMIT, 720);
      send(commit);
      while (!commit.done) begin
        env.wait_cycles(1);
        now_bank = env.image.backdoor.bank(720);
        if (now_bank != start_bank) begin
          flips++;
          start_bank = now_bank;
        end
      end
      if (flips != 1)
        kl_tb_report::fail($sformatf("%0d bank flips of VRF 720 between begin and commit completion",
                                     flips));
      env.wait_cycles(kl_tb_random::range(0, 300));
    end
    env.commands.wait_idle();
    env.wait_cycles(300);
    stop_traffic();
    check_recirculated(50, 1);
  endtask

endclass

class kl_tb_test_ipv6_cmd_burst extends kl_tb_ipv6_command_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
  endfunction

  virtual task body();
    int unsigned vrfs[$];
    bit [15:0] pool[$];
    longint span;
    int unsigned per_change;
    int unsigned lost;
    int unsigned audit_every;
    audit_every = 250;
    void'($value$plusargs("AUDIT_EVERY=%d", audit_every));
    env.commands.gap_max = 0;
    env.csr.max_delay = 2;
    for (int unsigned v = 740; v < 748; v++) begin
      configure_both(v, ACTION_DROP);
      kl_tb_route_generator::make_pool(32, pool);
      pools[v] = pool;
      vrfs.push_back(v);
    end
    env.lookup.generator.ipv6_percent = 50;
    start_traffic(vrfs, 100, 100);
    env.wait_cycles(100);

    env.lookup.count_lost = 1;
    env.lookup.lost_slots = 0;
    env.commands.first_push = -1;
    span = 0;
    for (int unsigned i = 0; i < 2000; i++) begin
      random_change6(vrfs[kl_tb_random::below(8)], 0, i < 1000 ? 85 : 40, 8);

      // audit while idle, with the idle time left out of the figure
      if ((i + 1) % audit_every == 0 && i + 1 < 2000) begin
        env.commands.wait_idle();
        span += env.commands.last_completion - env.commands.first_push;
        audit_model(vrfs, $sformatf("after change %0d", i + 1));
        audit_units($sformatf("after change %0d", i + 1));
        env.commands.first_push = -1;
      end
    end
    env.commands.wait_idle();
    span += env.commands.last_completion - env.commands.first_push;
    lost = env.lookup.lost_slots;
    env.lookup.count_lost = 0;
    per_change = int'(span / 2000);
    kl_tb_report::note($sformatf(
                       "burst: 2000 IPv6 changes with host-memory latency 50 to 400 cycles took %0d cycles, %0d cycles per change (target at most 1440); lookup slots lost beyond the write slot: %0d (target 0)",
                       span,
                       per_change,
                       lost
                       ));
    env.wait_cycles(200);
    stop_traffic();
    if (per_change > 1440)
      kl_tb_report::fail($sformatf("%0d cycles per change, above the target of 1440", per_change));
    if (lost > 0) kl_tb_report::fail($sformatf("%0d lookup slots lost beyond the write slot", lost));
    audit_model(vrfs, "at the end");
    audit_units("at the end");
  endtask

endclass
