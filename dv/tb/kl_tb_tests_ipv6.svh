// IPv6 tables whose matches lie past /80, so lookups recirculate through stages 1 to 6
virtual class kl_tb_test_ipv6_deep extends kl_tb_test;

  localparam bit [ADDR_W-1:0] COVER_48 = 128'h2001_0db8_aaaa_0000_0000_0000_0000_0000;
  localparam bit [ADDR_W-1:0] HEADER_80 = 128'h2001_0db8_aaaa_0001_0002_0000_0000_0000;
  localparam bit [ADDR_W-1:0] UNDER_96 = 128'h2001_0db8_aaaa_0001_0002_0005_0000_0000;
  localparam bit [ADDR_W-1:0] ALONE_80 = 128'h2001_0db8_aaaa_0001_0003_0000_0000_0000;
  localparam bit [ADDR_W-1:0] PAIR_80 = 128'h2001_0db8_aaaa_0001_0004_0000_0000_0000;
  localparam bit [ADDR_W-1:0] PAIR_81 = 128'h2001_0db8_aaaa_0001_0004_8000_0000_0000;
  localparam bit [ADDR_W-1:0] ALONE_81 = 128'h2001_0db8_aaaa_0001_0006_0000_0000_0000;
  localparam bit [ADDR_W-1:0] HOST_120 = 128'h2001_0db8_aaaa_0001_0005_0000_0000_0000;
  localparam bit [ADDR_W-1:0] HOST_127 = 128'h2001_0db8_aaaa_0001_0005_0000_0000_0010;
  localparam bit [ADDR_W-1:0] EDGE_128 = 128'h2001_0db8_aaaa_0001_0007_0000_0000_0000;

  localparam int unsigned DEEP_VRF = 120;
  localparam int unsigned DIRECT_VRF = 121;

  bit [15:0] pool[$];

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  local function void route6(bit [ADDR_W-1:0] prefix, int unsigned length, kl_tb_result_t result);
    route_set(DEEP_VRF).add(FAMILY_IPV6, length, prefix, result);
  endfunction

  // hand-worked answers, to check the route model before it checks the block
  local function void check6(bit [ADDR_W-1:0] address, int unsigned length);
    kl_tb_result_t result;
    int unsigned found_length;
    bit found;
    found = route_set(DEEP_VRF).lookup(FAMILY_IPV6, address, result, found_length);
    if (!found || found_length != length)
      kl_tb_report::fail($sformatf("route model: %032h gives /%0d, not /%0d", address, found_length,
                                   length));
    env.lookup.push(DEEP_VRF, FAMILY_IPV6, address, HASH_W'(kl_tb_random::next()));
  endfunction

  // the special routes, beside random tables of both families
  task deep_tables();
    next_hops(1, 2000);
    random_groups(1, 16, 1, 2000);
    routes.group_high = 16;
    routes.group_percent = 10;
    env.compiler.random_formats = 1;

    configure(DEEP_VRF, 1);
    route6(COVER_48, 48, 201);
    route6(HEADER_80, 80, 202);
    route6(UNDER_96, 96, 203);
    route6(ALONE_80, 80, 204);
    route6(PAIR_80, 80, 205);
    route6(PAIR_81, 81, 206);
    route6(ALONE_81, 81, 207);
    route6(HOST_120, 120, 208);
    route6(HOST_127, 127, 209);
    route6(HOST_127 | 128'h1, 128, 210);
    route6(HOST_127 + 128'h2, 128, 211);
    route6(EDGE_128, 128, 212);
    route6(EDGE_128 | 128'hff, 128, 213);
    kl_tb_route_generator::make_pool(6, pool);
    foreach (pool[i]) if (pool[i] == COVER_48[127:112]) pool[i] = ~pool[i];
    routes.ipv6_deep_routes(route_set(DEEP_VRF), 200, pool);
    routes.ipv6_routes(route_set(DEEP_VRF), 100, pool);
    routes.ipv4_routes(route_set(DEEP_VRF), 200, pool);
    publish(DEEP_VRF);

    configure(DIRECT_VRF, 1, ACTION_PUNT, 1, 2);
    routes.ipv6_deep_routes(route_set(DIRECT_VRF), 100, pool);
    pool.delete();
    routes.ipv4_routes(route_set(DIRECT_VRF), 300, pool);
    publish(DIRECT_VRF, 1);
    env.wait_cycles(10);
  endtask

  // one lookup per special case, each with its hand-worked length
  function void special_lookups();
    check6(COVER_48 | 128'h0000_0000_0000_0009_0000_0000_0000_0001, 48);
    check6(UNDER_96 | 128'h1234_5678, 96);
    check6(HEADER_80 | 128'h0006_0000_0001, 80);
    check6(HEADER_80 | 128'hffff_ffff_ffff, 80);
    check6(ALONE_80 | 128'h0005_0000_0000, 80);
    check6(PAIR_80 | 128'h7fff_0000_0000, 80);
    check6(PAIR_80, 80);
    check6(PAIR_81 | 128'h0001_0000_0000, 81);
    check6(PAIR_81 | 128'h7fff_ffff_ffff, 81);
    check6(ALONE_81 | 128'h0001, 81);
    check6(ALONE_81 | 128'h8000_0000_0001, 48);
    check6(HOST_127, 127);
    check6(HOST_127 | 128'h1, 128);
    check6(HOST_127 + 128'h2, 128);
    check6(HOST_127 + 128'h3, 120);
    check6(HOST_120 | 128'hff, 120);
    check6(HOST_120, 120);
    check6(EDGE_128, 128);
    check6(EDGE_128 | 128'hff, 128);
    check6(EDGE_128 | 128'h1, 48);
    check6(EDGE_128 | 128'hfe, 48);
  endfunction

  // new versions of the deep table under traffic, some in back-to-back write slots
  task deep_versions(int unsigned count);
    kl_tb_route_table working;
    kl_tb_route_key_t keys[$];
    bit [15:0] more[$];
    for (int unsigned version = 0; version < count; version++) begin
      working = route_set(DEEP_VRF);
      keys.delete();
      foreach (working.routes[FAMILY_IPV6][k]) begin
        if (k[ADDR_W+:LENGTH_W] > 80 && k[127:80] != COVER_48[127:80]) keys.push_back(k);
      end
      for (int unsigned c = kl_tb_random::range(1, 4); c > 0 && keys.size() > 0; c--) begin
        working.routes[FAMILY_IPV6].delete(keys[kl_tb_random::below(keys.size())]);
      end
      more = pool;
      routes.ipv6_deep_routes(working, kl_tb_random::range(1, 4), more);
      publish(DEEP_VRF);
      if (version % 3 == 2) env.wait_cycles(kl_tb_random::range(20, 150));
      else env.wait_cycles(8);
    end
  endtask

  // every recirculated response exactly at 92 cycles when the port was always ready
  function void check_ready_latency();
    kl_tb_lookup_agent agent;
    agent = env.lookup;
    kl_tb_report::note($sformatf(
                       "recirculated %0d of %0d lookups, latency max %0d (single pass max %0d)",
                       agent.recirculated_responses,
                       agent.responded,
                       agent.recirculated_latency_max,
                       agent.single_latency_max
                       ));
    if (agent.recirculated_exact != agent.recirculated_responses)
      kl_tb_report::fail($sformatf(
                         "%0d of %0d recirculated responses not at %0d cycles",
                         agent.recirculated_responses - agent.recirculated_exact,
                         agent.recirculated_responses,
                         TB_RECIRCULATED_LATENCY
                         ));
    if (agent.recirculated_latency_max > 96)
      kl_tb_report::fail($sformatf("recirculated latency %0d", agent.recirculated_latency_max));
    if (agent.single_latency_max > TB_RECIRCULATED_LATENCY)
      kl_tb_report::fail($sformatf("single-pass latency %0d with the port ready",
                                   agent.single_latency_max));
  endfunction

endclass

class kl_tb_test_ipv6_recirculation extends kl_tb_test_ipv6_deep;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "lookup.recirculated",
        "walk.pass2.stage1.FORMAT_QUARTER",
        "walk.pass2.stage1.FORMAT_FENCE",
        "walk.pass2.stage6.FORMAT_QUARTER",
        "walk.pass2.stage6.FORMAT_FENCE",
        "walk.header"
    };
  endfunction

  virtual task body();
    deep_tables();
    special_lookups();
    env.wait_lookups_done();

    // mixed families at full rate
    env.lookup.generator.ipv6_percent = 50;
    random_lookups('{DEEP_VRF, DIRECT_VRF, 122}, 20000);
    if (env.lookup.recirculated_responses < 2000)
      kl_tb_report::fail($sformatf("only %0d lookups recirculated",
                                   env.lookup.recirculated_responses));
    if (env.lookup.windows_checked < 15000)
      kl_tb_report::fail("too few admission windows checked");

    // versions while recirculating lookups are in flight, then the special cases again
    start_traffic('{DEEP_VRF, DIRECT_VRF}, 100, 100);
    env.wait_cycles(200);
    deep_versions(40);
    env.wait_cycles(200);
    stop_traffic();
    special_lookups();
    env.wait_lookups_done();
    check_ready_latency();
  endtask

endclass

class kl_tb_test_ipv6_backpressure extends kl_tb_test_ipv6_deep;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"lookup.recirculated", "lookup.reentry_while_full"};
  endfunction

  virtual task body();
    deep_tables();
    env.lookup.generator.ipv6_percent = 60;
    random_lookups('{DEEP_VRF, DIRECT_VRF}, 5000, 100, 50);
    env.lookup.hold_percent = 2;
    env.lookup.hold_max = 300;
    random_lookups('{DEEP_VRF, DIRECT_VRF}, 6000, 100, 95);
    special_lookups();
    start_traffic('{DEEP_VRF, DIRECT_VRF}, 100, 90);
    deep_versions(20);
    stop_traffic();
    env.lookup.hold_percent = 0;
    env.lookup.hold_max = 0;
    random_lookups('{DEEP_VRF, DIRECT_VRF}, 4000, 80, 70);
    if (env.lookup.max_occupancy != CB_DEPTH || env.lookup.full_cycles == 0)
      kl_tb_report::fail(
          $sformatf("completion buffer never full (most in flight %0d)", env.lookup.max_occupancy));
    kl_tb_report::note($sformatf("recirculated %0d of %0d lookups, latency max %0d",
                                 env.lookup.recirculated_responses, env.lookup.responded,
                                 env.lookup.recirculated_latency_max));
  endtask

endclass

// admissions per 16 cycles of continuous requests, with one in k of them recirculating
class kl_tb_test_ipv6_admission extends kl_tb_test_ipv6_deep;

  localparam int unsigned REQUESTS = 4000;
  localparam int unsigned SETTLE = 200;
  localparam int unsigned FRAMES = 150;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"lookup.recirculated"};
  endfunction

  local task measure(int unsigned every);
    kl_tb_lookup_agent agent;
    int unsigned admitted;
    int unsigned reentered;
    int unsigned recirculated;
    real share;
    real expected;
    real measured;
    agent = env.lookup;

    for (int unsigned i = 0; i < REQUESTS; i++) begin
      if (every != 0 && i % every == 0)
        agent.push(DEEP_VRF, FAMILY_IPV6, HOST_120 | 128'(kl_tb_random::below(256)),
                   HASH_W'(kl_tb_random::next()));
      else
        agent.push(DIRECT_VRF, FAMILY_IPV4, kl_tb_random::bits128(), HASH_W'(kl_tb_random::next()));
    end
    agent.valid_percent = 100;
    agent.ready_percent = 100;
    env.wait_cycles(SETTLE);

    admitted = agent.admitted;
    reentered = agent.reentered;
    recirculated = agent.recirculated;
    env.wait_cycles(16 * FRAMES);
    admitted = agent.admitted - admitted;
    reentered = agent.reentered - reentered;
    recirculated = agent.recirculated - recirculated;
    if (agent.directed.size() == 0) kl_tb_report::fail("request stream ended inside the window");

    share = every == 0 ? 0.0 : 1.0 / real'(every);
    expected = 15.0 / (1.0 + share);
    measured = real'(admitted) / real'(FRAMES);
    kl_tb_report::note($sformatf(
                       "recirculating share %0.3f: %0d admitted and %0d re-entries in %0d cycles, %0.3f admitted per 16 cycles, formula %0.3f",
                       share,
                       admitted,
                       reentered,
                       16 * FRAMES,
                       measured,
                       expected
                       ));
    if (admitted + reentered != 15 * FRAMES)
      kl_tb_report::fail($sformatf("%0d admissions and %0d re-entries in %0d frames", admitted,
                                   reentered, FRAMES));
    if ((measured - expected) * real'(FRAMES) > 4.0 || (expected - measured) * real'(FRAMES) > 4.0)
      kl_tb_report::fail($sformatf("%0.3f admitted per 16 cycles, not %0.3f", measured, expected));
    if (every != 0 && (recirculated * every > admitted + every || recirculated * every + every < admitted))
      kl_tb_report::fail($sformatf("%0d of %0d admitted lookups recirculated, not one in %0d",
                                   recirculated, admitted, every));
    env.wait_lookups_done();
  endtask

  virtual task body();
    deep_tables();
    measure(0);
    measure(4);
    measure(3);
    measure(2);
    measure(1);
    check_ready_latency();
  endtask

endclass
