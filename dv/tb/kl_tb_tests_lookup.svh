class kl_tb_test_ipv4_smoke extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  // hand-worked answers, to check the route model before it checks the block
  local function void check_model(bit [ADDR_W-1:0] address, int unsigned next_hop,
                                  int unsigned length);
    kl_tb_result_t result;
    int unsigned found_length;
    bit found;
    found = route_set(1).lookup(FAMILY_IPV4, address, result, found_length);
    if (found != (length != 99) || (found && (result != next_hop || found_length != length)))
      kl_tb_report::fail($sformatf(
                         "route model: %h gives %0d/%0d", address[127:96], result, found_length));
    env.lookup.push(1, FAMILY_IPV4, address, HASH_W'(kl_tb_random::next()));
  endfunction

  virtual task body();
    for (int unsigned i = 1; i <= 8; i++) env.write_next_hop(i, ACTION_FORWARD);
    env.write_next_hop(9, ACTION_DROP);
    env.write_next_hop(10, ACTION_PUNT);

    configure(1, 1);
    route(1, ipv4(10, 0, 0, 0), 8, 1);
    route(1, ipv4(10, 1, 0, 0), 16, 2);
    route(1, ipv4(10, 1, 2, 0), 24, 3);
    route(1, ipv4(10, 1, 2, 128), 25, 4);
    route(1, ipv4(10, 1, 2, 129), 32, 5);
    route(1, ipv4(10, 1, 3, 0), 24, 6);
    route(1, ipv4(10, 1, 255, 0), 24, 7);
    route(1, ipv4(10, 2, 0, 0), 23, 8);
    route(1, ipv4(192, 168, 0, 0), 16, 9);
    route(1, ipv4(172, 16, 0, 0), 12, 10);
    publish(1);
    env.wait_cycles(10);

    check_model(ipv4(10, 1, 2, 129), 5, 32);
    check_model(ipv4(10, 1, 2, 130), 4, 25);
    check_model(ipv4(10, 1, 2, 128), 4, 25);
    check_model(ipv4(10, 1, 2, 127), 3, 24);
    check_model(ipv4(10, 1, 2, 0), 3, 24);
    check_model(ipv4(10, 1, 3, 5), 6, 24);
    check_model(ipv4(10, 1, 4, 1), 2, 16);
    check_model(ipv4(10, 1, 255, 255), 7, 24);
    check_model(ipv4(10, 1, 254, 255), 2, 16);
    check_model(ipv4(10, 2, 1, 1), 8, 23);
    check_model(ipv4(10, 2, 2, 1), 1, 8);
    check_model(ipv4(10, 3, 0, 0), 1, 8);
    check_model(ipv4(11, 0, 0, 0), 0, 99);
    check_model(ipv4(9, 255, 255, 255), 0, 99);
    check_model(ipv4(192, 168, 5, 5), 9, 16);
    check_model(ipv4(172, 20, 1, 1), 10, 12);
    check_model(ipv4(172, 32, 0, 0), 0, 99);
    check_model(ipv4(0, 0, 0, 0), 0, 99);
    check_model(ipv4(255, 255, 255, 255), 0, 99);
    env.lookup.valid_percent = 50;
    env.wait_lookups_done();
    random_lookups('{1, 2}, 2000, 70, 100);
  endtask

endclass

class kl_tb_test_ipv4_full_rate extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [15:0] pool[$];
    next_hops(1, 2000);
    random_groups(1, 64, 1, 2000);
    routes.group_high = 64;
    routes.group_percent = 10;
    for (int unsigned v = 10; v <= 11; v++) begin
      configure(v, 1);
      kl_tb_route_generator::make_pool(40, pool);
      routes.ipv4_routes(route_set(v), 700, pool);
      publish(v);
    end
    for (int unsigned v = 12; v <= 13; v++) begin
      configure(v, 1, ACTION_DROP, 1, v - 12);
      pool.delete();
      routes.ipv4_routes(route_set(v), 1200, pool);
      publish(v, 1);
    end
    env.wait_cycles(20);
    random_lookups('{10, 11, 12, 13, 14}, 30000);
    if (env.lookup.exact_latency != env.lookup.responded)
      kl_tb_report::fail($sformatf(
                         "%0d of %0d responses not at 44 cycles",
                         env.lookup.responded - env.lookup.exact_latency,
                         env.lookup.responded
                         ));
    if (env.lookup.windows_checked < 20000) kl_tb_report::fail("too few admission windows checked");
  endtask

endclass

class kl_tb_test_ipv4_backpressure extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [15:0] pool[$];
    next_hops(1, 2000);
    random_groups(1, 16, 1, 2000);
    routes.group_high = 16;
    routes.group_percent = 10;
    configure(20, 1);
    kl_tb_route_generator::make_pool(30, pool);
    routes.ipv4_routes(route_set(20), 400, pool);
    publish(20);
    configure(21, 1, ACTION_PUNT, 1, 3);
    pool.delete();
    routes.ipv4_routes(route_set(21), 800, pool);
    publish(21, 1);
    env.wait_cycles(20);

    random_lookups('{20, 21}, 5000, 60, 50);
    env.lookup.hold_percent = 2;
    env.lookup.hold_max = 300;
    random_lookups('{20, 21}, 6000, 100, 95);
    env.lookup.hold_percent = 0;
    env.lookup.hold_max = 0;
    random_lookups('{20, 21}, 4000, 80, 90);
    if (env.lookup.max_occupancy != CB_DEPTH || env.lookup.full_cycles == 0)
      kl_tb_report::fail(
          $sformatf("completion buffer never full (most in flight %0d)", env.lookup.max_occupancy));
  endtask

endclass

class kl_tb_test_ipv4_formats extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "walk.stage1.FORMAT_QUARTER",
        "walk.stage1.FORMAT_HALF",
        "walk.stage1.FORMAT_LINE",
        "walk.stage1.FORMAT_FENCE",
        "walk.stage2.FORMAT_QUARTER",
        "walk.stage2.FORMAT_HALF",
        "walk.stage2.FORMAT_LINE",
        "walk.stage2.FORMAT_FENCE",
        "walk.header",
        "walk.fence_header",
        "walk.attached",
        "walk.leading_gap",
        "walk.boundary_0",
        "walk.boundary_255",
        "walk.fence_lines_1",
        "walk.fence_lines_2",
        "root.FORMAT_QUARTER",
        "root.FORMAT_HALF",
        "root.FORMAT_LINE",
        "root.FORMAT_FENCE"
    };
  endfunction

  local function void special_clusters(int unsigned vrf);
    // boundaries 0 and 255, an attached leaf, a header, a long run
    route(vrf, ipv4(10, 0, 0, 0), 8, 1);
    route(vrf, ipv4(10, 1, 0, 0), 24, 2);
    route(vrf, ipv4(10, 1, 255, 0), 24, 3);
    route(vrf, ipv4(10, 1, 16, 0), 20, 4);
    route(vrf, ipv4(10, 1, 20, 16), 28, 5);
    route(vrf, ipv4(10, 1, 40, 0), 24, 6);
    route(vrf, ipv4(10, 1, 40, 7), 32, 7);
    route(vrf, ipv4(10, 1, 40, 255), 32, 8);
    route(vrf, ipv4(10, 1, 40, 0), 32, 9);
    route(vrf, ipv4(10, 1, 128, 0), 17, 10);

    // keys below the first boundary
    route(vrf, ipv4(10, 2, 50, 0), 24, 11);
    route(vrf, ipv4(10, 2, 60, 64), 26, 12);

    // a full fence at stage 1 and stage 2
    for (int unsigned b = 0; b < 256; b += 2) begin
      route(vrf, ipv4(10, 3, b, 0), 24, RESULT_W'(20 + b % 7));
    end
    for (int unsigned b = 1; b < 256; b += 4) begin
      route(vrf, ipv4(10, 3, b, 0), 25, RESULT_W'(30 + b % 5));
    end
    for (int unsigned b = 3; b < 256; b += 2) begin
      route(vrf, ipv4(10, 5, 5, b), 32, RESULT_W'(40 + b % 9));
    end
    route(vrf, ipv4(10, 5, 5, 0), 24, 50);
    route(vrf, ipv4(10, 5, 6, 0), 25, 51);
    route(vrf, ipv4(10, 5, 6, 128), 25, 52);
    route(vrf, ipv4(10, 5, 6, 255), 32, 53);
  endfunction

  local function void remove_some(int unsigned vrf, int unsigned percent);
    kl_tb_route_table working;
    kl_tb_route_key_t keys[$];
    working = route_set(vrf);
    foreach (working.routes[FAMILY_IPV4][key]) begin
      if (kl_tb_random::chance(percent)) keys.push_back(key);
    end
    foreach (keys[i]) working.routes[FAMILY_IPV4].delete(keys[i]);
  endfunction

  local function void random_clusters(int unsigned vrf, int unsigned count);
    bit [ADDR_W-1:0] path;
    for (int unsigned c = 0; c < count; c++) begin
      path = ipv4(11 + c / 200, c % 200, 0, 0);
      for (int unsigned r = kl_tb_random::range(1, 24); r > 0; r--) begin
        route(vrf, path | (kl_tb_random::bits128() & ~tb_mask(16)), kl_tb_random::range(17, 32),
              routes.result());
      end
      if (kl_tb_random::chance(30)) route(vrf, path, 16, routes.result());
    end
  endfunction

  virtual task body();
    env.compiler.random_formats = 1;
    env.compiler.random_split   = 1;
    next_hops(1, 2000);
    random_groups(1, 8, 1, 2000);
    routes.group_high = 8;
    routes.group_percent = 10;

    configure(30, 1);
    special_clusters(30);
    publish(30);
    configure(31, 1, ACTION_PUNT);
    random_clusters(31, 60);
    publish(31);
    // small roots in each format
    configure(32, 1);
    route(32, ipv4(20, 0, 0, 0), 8, 60);
    route(32, ipv4(20, 7, 7, 0), 24, 61);
    env.compiler.force_format = FORMAT_LINE;
    publish(32);
    configure(33, 1);
    route(33, ipv4(30, 1, 0, 0), 16, 62);
    route(33, ipv4(30, 3, 0, 0), 16, 63);
    route(33, ipv4(30, 3, 9, 0), 24, 64);
    env.compiler.force_format = FORMAT_HALF;
    publish(33);
    configure(34, 1);
    route(34, ipv4(0, 0, 0, 0), 16, 65);
    route(34, ipv4(0, 1, 0, 0), 24, 66);
    env.compiler.force_format = FORMAT_QUARTER;
    publish(34);
    env.compiler.force_format = -1;
    env.wait_cycles(10);

    sweep(30, ipv4(10, 1, 0, 0), 1);
    sweep(30, ipv4(10, 2, 0, 0), 1);
    sweep(30, ipv4(10, 3, 0, 0), 1);
    sweep(30, ipv4(10, 1, 40, 0), 2);
    sweep(30, ipv4(10, 1, 20, 0), 2);
    sweep(30, ipv4(10, 5, 5, 0), 2);
    sweep(30, ipv4(10, 5, 6, 0), 2);
    env.wait_lookups_done();
    random_lookups('{30, 31, 32, 33, 34}, 6000, 90, 100);

    // more versions, each drawing new formats for the nodes that change
    for (int unsigned round = 0; round < 6; round++) begin
      remove_some(31, 30);
      random_clusters(31, 20);
      publish(31);
      random_lookups('{30, 31, 32, 33, 34}, 1500, 90, 100);
    end
  endtask

endclass

class kl_tb_test_direct_root extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "direct.load",
        "direct.no_overlay",
        "direct.pass_overlay",
        "overlay.pass",
        "overlay.override",
        "overlay.scope_below_16",
        "overlay.leaf_invalid",
        "overlay.child_CHILD_PASS",
        "overlay.child_CHILD_REPLACE",
        "overlay.child_CHILD_CLEAR"
    };
  endfunction

  local function void random_change(int unsigned vrf);
    kl_tb_route_table working;
    kl_tb_route_key_t keys[$];
    kl_tb_route_key_t key;
    int unsigned length;
    working = route_set(vrf);
    foreach (working.routes[FAMILY_IPV4][k]) keys.push_back(k);
    case (kl_tb_random::below(
        4
    ))
      0: begin
        length = kl_tb_random::chance(50) ? kl_tb_random::range(1, 16) : routes.ipv4_length();
        working.add(FAMILY_IPV4, length, kl_tb_random::bits128(), routes.result());
      end
      1:
      if (keys.size() > 0) begin
        key = keys[kl_tb_random::below(keys.size())];
        working.routes[FAMILY_IPV4].delete(key);
        env.lookup.push(vrf, FAMILY_IPV4, key[ADDR_W-1:0], 0);
      end
      default:
      if (keys.size() > 0) begin
        key = keys[kl_tb_random::below(keys.size())];
        working.routes[FAMILY_IPV4][key] = routes.result();
      end
    endcase
  endfunction

  virtual task body();
    bit [15:0] pool[$];
    env.compiler.random_formats = 1;
    next_hops(1, 2000);
    random_groups(1, 8, 1, 2000);
    routes.group_high = 8;
    routes.group_percent = 5;

    // nested short prefixes over a random base table
    configure(40, 1, ACTION_PUNT, 1, 2);
    routes.ipv4_routes(route_set(40), 600, pool);
    route(40, ipv4(0, 0, 0, 0), 4, 101);
    route(40, ipv4(10, 0, 0, 0), 8, 102);
    route(40, ipv4(10, 16, 0, 0), 12, 103);
    route(40, ipv4(10, 16, 5, 0), 24, 104);
    route(40, ipv4(10, 200, 0, 0), 16, 105);
    route(40, ipv4(10, 200, 7, 0), 24, 106);
    route(40, ipv4(10, 201, 7, 0), 24, 107);
    publish(40, 1);
    configure(41, 1, ACTION_DROP, 1, 3);
    routes.ipv4_routes(route_set(41), 400, pool);
    publish(41, 1);
    env.wait_cycles(10);
    start_traffic('{40, 41, 42}, 100, 95);
    env.wait_cycles(300);

    // delete the inner prefix, then the outer one, before and after a drain
    route_set(40).remove(FAMILY_IPV4, 12, ipv4(10, 16, 0, 0));
    publish(40);
    env.wait_cycles(200);
    route_set(40).remove(FAMILY_IPV4, 8, ipv4(10, 0, 0, 0));
    publish(40);
    env.wait_cycles(200);
    publish(40, 1);
    env.wait_cycles(200);
    route(40, ipv4(10, 0, 0, 0), 8, 110);
    route(40, ipv4(10, 128, 0, 0), 9, 111);
    publish(40);
    env.wait_cycles(200);

    // a child appears, the last route under a /16 goes
    route(40, ipv4(10, 77, 1, 0), 24, 112);
    route_set(40).remove(FAMILY_IPV4, 24, ipv4(10, 201, 7, 0));
    route(40, ipv4(10, 200, 7, 128), 25, 113);
    publish(40);
    env.wait_cycles(200);

    // random versions with a drain every fourth
    for (int unsigned version = 0; version < 100; version++) begin
      for (int unsigned c = kl_tb_random::range(1, 6); c > 0; c--) random_change(40);
      for (int unsigned c = kl_tb_random::range(0, 3); c > 0; c--) random_change(41);
      publish(40, version % 4 == 3);
      publish(41, kl_tb_random::chance(50));
      env.wait_cycles(kl_tb_random::range(5, 150));
    end
    stop_traffic();
  endtask

endclass

class kl_tb_test_default_and_miss extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "response.default_route",
        "response.miss_ACTION_DROP",
        "response.miss_ACTION_PUNT",
        "response.ACTION_FORWARD"
    };
  endfunction

  virtual task body();
    bit [15:0] pool[$];
    next_hops(1, 200);
    env.write_next_hop(1, ACTION_FORWARD);
    env.write_next_hop(2, ACTION_PUNT);

    // default only, both families
    configure(50, 1);
    route(50, '0, 0, 1);
    route_set(50).add(FAMILY_IPV6, 0, '0, 2);
    publish(50);

    // default and routes
    configure(51, 1);
    route(51, '0, 0, 3);
    kl_tb_route_generator::make_pool(10, pool);
    routes.next_hop_high = 200;
    routes.ipv4_routes(route_set(51), 100, pool);
    publish(51);

    // routes, misses punt
    configure(52, 1, ACTION_PUNT);
    routes.ipv4_routes(route_set(52), 100, pool);
    publish(52);

    // enabled and empty
    configure(53, 1);
    publish(53);

    // disabled with routes and a punt miss action
    configure(54, 0, ACTION_PUNT);
    routes.ipv4_routes(route_set(54), 50, pool);
    publish(54);

    // direct root with a default
    configure(55, 1, ACTION_PUNT, 1, 0);
    route(55, '0, 0, 4);
    pool.delete();
    routes.ipv4_routes(route_set(55), 200, pool);
    publish(55, 1);
    env.wait_cycles(10);

    env.lookup.generator.ipv6_percent = 15;
    env.lookup.push(60, FAMILY_IPV4, ipv4(1, 2, 3, 4), 0);
    env.lookup.push(50, FAMILY_IPV4, ipv4(0, 0, 0, 0), 0);
    env.lookup.push(50, FAMILY_IPV4, ipv4(255, 255, 255, 255), 0);
    env.lookup.push(50, FAMILY_IPV6, '1, 0);
    env.lookup.push(53, FAMILY_IPV6, '0, 0);
    random_lookups('{50, 51, 52, 53, 54, 55, 60, 1023}, 6000, 90, 100);

    // delete and re-add the default routes under traffic
    start_traffic('{51, 55}, 100, 100);
    env.wait_cycles(100);
    route_set(51).remove(FAMILY_IPV4, 0, '0);
    route_set(55).remove(FAMILY_IPV4, 0, '0);
    publish(51);
    publish(55);
    env.wait_cycles(300);
    route(51, '0, 0, 2);
    publish(51);
    env.wait_cycles(300);
    stop_traffic();
  endtask

endclass

class kl_tb_test_ecmp_weights extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  local function void group(int unsigned index, int unsigned last_member, int unsigned values[$],
                            int unsigned next_hop_base);
    kl_tb_ecmp_group g;
    g = random_group(last_member, 1, 500);
    foreach (values[i]) g.boundary[i] = 8'(values[i]);
    foreach (g.next_hop[m]) g.next_hop[m] = NEXT_HOP_W'(next_hop_base + m);
    env.write_group(index, g);
  endfunction

  local function void sweep_hash(int unsigned vrf, bit [ADDR_W-1:0] address);
    for (int unsigned h = 0; h < 256; h++) begin
      bit [7:0] high;
      high = 8'(kl_tb_random::next());
      env.lookup.push(vrf, FAMILY_IPV4, address, {high, high ^ 8'(h)});
    end
  endfunction

  virtual task body();
    int unsigned spread[$];
    int unsigned ramp  [$];
    next_hops(1, 1000);

    group(1, 0, '{}, 100);
    group(2, 1, '{128}, 200);
    group(3, 1, '{0}, 300);
    for (int unsigned i = 0; i < 63; i++) ramp.push_back(4 * (i + 1));
    group(4, 63, ramp, 400);
    spread = '{0, 0, 3, 3, 3, 9, 40, 40, 41, 90, 90, 90, 90, 200, 201, 254, 255, 255, 255};
    group(5, 19, spread, 500);
    group(6, 2, '{0, 255}, 600);
    group(7, 5, '{255, 255, 255, 255, 255}, 700);
    env.write_group(8, random_group(kl_tb_random::range(1, 63), 1, 1000));
    env.write_group(4095, random_group(63, 1, 1000));

    configure(70, 1);
    route(70, '0, 0, {1'b1, 16'd7});
    for (int unsigned g = 1; g <= 8; g++) begin
      route(70, ipv4(10, g, 0, 0), 16, {1'b1, 16'(g)});
      route(70, ipv4(10, g, 9, 0), 24, {1'b1, 16'(9 - g)});
    end
    route(70, ipv4(10, 9, 0, 0), 16, {1'b1, 16'd4095});
    publish(70);
    env.wait_cycles(10);

    for (int unsigned g = 1; g <= 9; g++) sweep_hash(70, ipv4(10, g, 1, 1));
    sweep_hash(70, ipv4(10, 3, 9, 200));
    sweep_hash(70, ipv4(99, 0, 0, 1));
    env.lookup.valid_percent = 100;
    env.wait_lookups_done();
    random_lookups('{70}, 4000);

    // member replacement and weight changes mid-flow
    start_traffic('{70}, 100, 100);
    for (int unsigned i = 0; i < 30; i++) begin
      env.wait_cycles(kl_tb_random::range(1, 60));
      env.write_group(kl_tb_random::range(1, 8), random_group(kl_tb_random::below(64), 1, 1000));
    end
    stop_traffic();
  endtask

endclass

class kl_tb_test_version_flip extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"scoreboard.open_window"};
  endfunction

  local function void change(int unsigned vrf, bit [15:0] pool[$]);
    kl_tb_route_table working;
    kl_tb_route_key_t keys[$];
    kl_tb_route_key_t key;
    int unsigned length;
    bit [ADDR_W-1:0] address;
    working = route_set(vrf);
    foreach (working.routes[FAMILY_IPV4][k]) keys.push_back(k);
    case (kl_tb_random::below(
        3
    ))
      0: begin
        length = routes.ipv4_length();
        if (pool.size() > 0 && length < 16) length = 16;
        address = kl_tb_random::bits128();
        if (pool.size() > 0) address[127:112] = pool[kl_tb_random::below(pool.size())];
        working.add(FAMILY_IPV4, length, address, routes.result());
        key = tb_route_key(length, address);
      end
      1: begin
        if (keys.size() == 0) return;
        key = keys[kl_tb_random::below(keys.size())];
        working.routes[FAMILY_IPV4].delete(key);
      end
      default: begin
        if (keys.size() == 0) return;
        key = keys[kl_tb_random::below(keys.size())];
        working.routes[FAMILY_IPV4][key] = routes.result();
      end
    endcase
    for (int unsigned i = 0; i < 4; i++) begin
      env.lookup.push(vrf, FAMILY_IPV4, key[ADDR_W-1:0] | (kl_tb_random::bits128() & ~tb_mask(
                      key[ADDR_W+:LENGTH_W])), HASH_W'(kl_tb_random::next()));
    end
  endfunction

  virtual task body();
    bit [15:0] pools[int unsigned][$];
    bit [15:0] pool[$];
    bit [15:0] none[$];
    int unsigned vrf;
    int unsigned direct_versions;
    next_hops(1, 2000);
    random_groups(1, 16, 1, 2000);
    routes.group_high = 16;
    routes.group_percent = 10;
    for (int unsigned v = 90; v <= 91; v++) begin
      configure(v, 1);
      kl_tb_route_generator::make_pool(30, pool);
      pools[v] = pool;
      routes.ipv4_routes(route_set(v), 400, pool);
      publish(v);
    end
    configure(92, 1, ACTION_DROP, 1, 1);
    routes.ipv4_routes(route_set(92), 800, none);
    publish(92, 1);
    env.wait_cycles(10);

    start_traffic('{90, 91, 92}, 100, 95);
    env.wait_cycles(200);

    // random versions of random VRFs at random spacing
    for (int unsigned version = 0; version < 400; version++) begin
      vrf = 90 + kl_tb_random::below(3);
      for (int unsigned c = kl_tb_random::range(1, 8); c > 0; c--) begin
        if (vrf == 92) change(vrf, none);
        else change(vrf, pools[vrf]);
      end
      if (vrf == 92) direct_versions++;
      publish(vrf, vrf == 92 && direct_versions % 3 == 0);
      if (kl_tb_random::chance(80)) env.wait_cycles(kl_tb_random::range(0, 150));
    end

    // a flip in every write slot, the two compact VRFs in turn
    for (int unsigned version = 0; version < 60; version++) begin
      vrf = 90 + version % 2;
      change(vrf, pools[vrf]);
      publish(vrf);
      env.wait_cycles(8);
    end
    env.wait_cycles(200);
    stop_traffic();
  endtask

endclass

class kl_tb_test_ecc_punt extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  // a lookup whose path uses a word of the memory, and that word
  local function bit find(kl_tb_memory_e memory, int unsigned unit, int unsigned vrfs[$],
                          output kl_tb_lookup_request request, output kl_tb_word_ref_t word);
    kl_tb_lookup_generator keys;
    keys = env.lookup.generator;
    keys.vrfs = vrfs;
    word = '0;
    for (int unsigned tries = 0; tries < 5000; tries++) begin
      request = keys.next();
      void'(env.walker.lookup(request.vrf, request.family, request.address, request.hash));
      foreach (env.walker.used[i]) begin
        if (env.walker.used[i].memory == 4'(memory) && env.walker.used[i].unit == 4'(unit)) begin
          word = env.walker.used[i];
          return 1;
        end
      end
    end
    return 0;
  endfunction

  local task clear_status();
    clear_ecc_counters();
    env.write_ok(REG_IRQ_STATUS, 32'hf);
  endtask

  // With the scrubber off and no command sent, the lookups are the only readers, so both kinds of
  // counter equal the walks' events.
  local task exact_counts(string what);
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    check_lookup_ecc(what);
    env.read_ok(REG_ECC_CORRECTED, corrected);
    env.read_ok(REG_ECC_UNCORRECTABLE, uncorrectable);
    if (corrected != env.model.reads_corrected || uncorrectable != env.model.reads_uncorrectable)
      kl_tb_report::fail($sformatf(
                         "%s: ECC_CORRECTED %0d and ECC_UNCORRECTABLE %0d, expected the walks' %0d and %0d",
                         what,
                         corrected,
                         uncorrectable,
                         env.model.reads_corrected,
                         env.model.reads_uncorrectable
                         ));
  endtask

  local task try_word(kl_tb_memory_e memory, int unsigned unit, int unsigned bits);
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    bit [31:0] value;
    int unsigned punts;
    if (!find(memory, unit, '{80, 81}, request, word))
      kl_tb_report::fail($sformatf("no lookup uses %s %0d", memory.name(), unit));
    clear_status();
    env.image.inject(word, bits);
    punts = env.model.ecc_punts;
    for (int unsigned i = 0; i < 3; i++)
      env.lookup.push(request.vrf, request.family, request.address, request.hash);
    random_lookups('{80, 81}, 300, 100, 100);
    env.wait_cycles(10);
    exact_counts($sformatf(
                 "%s %0d line %0d word %0d with %0d flipped bits",
                 memory.name(),
                 unit,
                 word.line,
                 word.word,
                 bits
                 ));
    if (bits >= 2) begin
      if (env.model.ecc_punts < punts + 3)
        kl_tb_report::fail(
            $sformatf(
            "lookups through %s line %0d word %0d did not punt", memory.name(), word.line, word.word
            ));
      env.read_ok(REG_ECC_UNCORRECTABLE, value);
      if (value == 0)
        kl_tb_report::fail($sformatf("ECC_UNCORRECTABLE zero after %s error", memory.name()));
      env.read_ok(REG_ECC_LAST, value);
      if (value != {tb_memory_number(memory, unit), 24'(word.line)})
        kl_tb_report::fail(
            $sformatf("ECC_LAST %08h after an error in %s line %0d", value, memory.name(), word.line
            ));
      env.read_ok(REG_IRQ_STATUS, value);
      if (!value[1]) kl_tb_report::fail("IRQ_STATUS bit 1 clear after an uncorrectable error");
      kl_tb_coverage::hit($sformatf("ecc.uncorrectable.%s", memory.name()));
    end else begin
      env.read_ok(REG_ECC_CORRECTED, value);
      if (value == 0)
        kl_tb_report::fail($sformatf(
                           "ECC_CORRECTED zero after a single-bit error in %s", memory.name()));
      env.read_ok(REG_ECC_UNCORRECTABLE, value);
      if (value != 0)
        kl_tb_report::fail($sformatf("ECC_UNCORRECTABLE %0d after a single-bit error", value));
      kl_tb_coverage::hit($sformatf("ecc.corrected.%s", memory.name()));
    end
    env.image.repair(word);
  endtask

  // the pending bank is not read, so its descriptors may be broken without effect
  local task pending_descriptor();
    kl_tb_word_ref_t word;
    word = tb_word_ref(TB_DESCRIPTOR, 0,
                       kl_tb_image::descriptor_line(env.image.pending_bank(80), 80, FAMILY_IPV4), 0);
    clear_status();
    env.image.inject(word, 2);
    random_lookups('{80}, 300, 100, 100);
    exact_counts("an uncorrectable descriptor in the pending bank");
    if (env.model.reads_uncorrectable != 0)
      kl_tb_report::fail("a walk read a descriptor of the pending bank");
    env.image.repair(word);
    kl_tb_coverage::hit("ecc.pending_descriptor");
  endtask

  // A quarter of a line that no node uses, beside a quarter or half node that lookups read. The
  // quarter is taken from the walks of the lookups, so that none of them uses it.
  local task unused_quarter();
    kl_tb_node nodes[string];
    kl_tb_node node;
    kl_tb_word_ref_t spare;
    kl_tb_vrf_state vrf_state;
    bit [ADDR_W-1:0] addresses[$];
    bit [3:0] used;
    vrf_state = env.compiler.state(80);
    nodes = vrf_state.walk_nodes[FAMILY_IPV4];
    foreach (nodes[name]) begin
      node = nodes[name];
      if (node.stage != 1 || node.pointer.format == FORMAT_FENCE) continue;
      used = env.compiler.run_space[1].used[node.pointer.line-env.compiler.run_space[1].first];
      addresses.delete();
      for (int unsigned i = 0; i < 64; i++) begin
        addresses.push_back(node.path | (kl_tb_random::bits128() & ~tb_mask(16)));
        void'(env.walker.lookup(80, FAMILY_IPV4, addresses[i], 0));
        foreach (env.walker.used[j]) begin
          if (env.walker.used[j].memory == 4'(TB_WALK_RUN) && env.walker.used[j].unit == 1
              && env.walker.used[j].line == 17'(node.pointer.line))
            used[env.walker.used[j].word] = 1'b1;
        end
      end
      if (used == 4'hf) continue;
      spare = tb_word_ref(TB_WALK_RUN, 1, node.pointer.line, 0);
      for (int unsigned q = 0; q < 4; q++) if (!used[q]) spare.word = 7'(q);
      clear_status();
      env.image.inject(spare, 2);
      foreach (addresses[i])
      env.lookup.push(80, FAMILY_IPV4, addresses[i], HASH_W'(kl_tb_random::next()));
      env.wait_lookups_done();
      exact_counts("an uncorrectable quarter beside a quarter or half node");
      if (env.model.reads_uncorrectable != 0)
        kl_tb_report::fail("a walk used a quarter that no node holds");
      env.image.repair(spare);
      kl_tb_coverage::hit("ecc.unused_quarter");
      return;
    end
    kl_tb_report::fail("no quarter or half node beside an unused quarter");
  endtask

  virtual task body();
    kl_tb_memory_e kinds[$];
    bit [15:0] pool[$];
    bit [31:0] value;
    env.write_ok(REG_CONTROL, 0);
    next_hops(1, 500);
    random_groups(1, 8, 1, 500);
    routes.next_hop_high = 500;
    routes.group_high = 8;
    routes.group_percent = 20;

    // the compact VRF gets a fence root and fence, line, half and quarter nodes
    env.compiler.random_formats = 1;
    env.compiler.run_space[1].spread = 1;
    configure(80, 1);
    kl_tb_route_generator::make_pool(24, pool);
    routes.ipv4_routes(route_set(80), 400, pool);
    for (int unsigned i = 0; i < 40; i++) route(80, ipv4(50, 2 * i, 0, 0), 16, routes.result());
    for (int unsigned i = 0; i < 8; i++) route(80, ipv4(60, i, 3, 0), 24, routes.result());
    publish(80);
    configure(81, 1, ACTION_DROP, 1, 2);
    pool.delete();
    routes.ipv4_routes(route_set(81), 300, pool);
    publish(81, 1);
    env.wait_cycles(10);
    env.write_ok(REG_IRQ_ENABLE, 32'h2);

    kinds = '{
        TB_DESCRIPTOR,
        TB_ROOT_FENCE,
        TB_ROOT_RUN,
        TB_DIRECT,
        TB_WALK_FENCE,
        TB_WALK_RUN,
        TB_ECMP_MEMBER,
        TB_ECMP_BOUNDARY,
        TB_NEXT_HOP
    };
    foreach (kinds[i]) begin
      try_word(kinds[i], kinds[i] == TB_DIRECT ? 2 : (kinds[i] inside {TB_WALK_FENCE, TB_WALK_RUN}),
               2);
      if (i == 0) begin
        env.wait_cycles(4);
        if (!env.csr.irq) kl_tb_report::fail("o_irq low with IRQ_STATUS bit 1 enabled");
      end
      try_word(kinds[i], kinds[i] == TB_DIRECT ? 2 : (kinds[i] inside {TB_WALK_FENCE, TB_WALK_RUN}),
               1);
    end
    try_word(TB_WALK_RUN, 2, 2);
    try_word(TB_WALK_RUN, 2, 1);
    unused_quarter();
    pending_descriptor();
    env.write_ok(REG_IRQ_STATUS, 32'h2);
    env.wait_cycles(4);
    env.read_ok(REG_IRQ_STATUS, value);
    if (value[1] || env.csr.irq)
      kl_tb_report::fail("IRQ_STATUS bit 1 or o_irq still set after clearing");
    random_lookups('{80, 81}, 2000, 100, 100);
  endtask

endclass

class kl_tb_test_ipv6_single_pass extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "walk.stage3.FORMAT_QUARTER",
        "walk.stage6.FORMAT_QUARTER",
        "walk.stage8.FORMAT_QUARTER"
    };
  endfunction

  virtual task body();
    bit [15:0] pool[$];
    next_hops(1, 2000);
    random_groups(1, 16, 1, 2000);
    routes.group_high = 16;
    routes.group_percent = 10;
    env.compiler.random_formats = 1;

    // both families in a compact VRF, IPv6 beside a direct IPv4 root
    configure(110, 1);
    kl_tb_route_generator::make_pool(12, pool);
    routes.ipv6_routes(route_set(110), 500, pool);
    routes.ipv4_routes(route_set(110), 200, pool);
    route_set(110).add(FAMILY_IPV6, 0, '0, routes.result());
    publish(110);
    configure(111, 1, ACTION_PUNT, 1, 1);
    routes.ipv6_routes(route_set(111), 300, pool);
    pool.delete();
    routes.ipv4_routes(route_set(111), 300, pool);
    publish(111, 1);
    env.wait_cycles(10);

    env.lookup.generator.ipv6_percent = 70;
    random_lookups('{110, 111, 112}, 12000);

    // versions of the IPv6 tables under traffic
    start_traffic('{110, 111}, 100, 90);
    for (int unsigned version = 0; version < 10; version++) begin
      kl_tb_route_generator::make_pool(2, pool);
      routes.ipv6_routes(route_set(110), 20, pool);
      publish(110);
      env.wait_cycles(kl_tb_random::range(20, 200));
    end
    stop_traffic();
  endtask

endclass

// clusters that fill a node, each address of them looked up at full rate
class kl_tb_test_dense_clusters extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"walk.child_leaf", "walk.fence_header", "walk.fence_lines_16"};
  endfunction

  virtual task body();
    int unsigned child;
    int unsigned picks [$];
    next_hops(1, 2000);
    configure(40, 1);

    // 255 distinct /24 runs beside one address with a child and a /17 match
    child = kl_tb_random::below(128);
    route(40, ipv4(10, 1, 0, 0), 17, 1);
    route(40, ipv4(10, 1, child, 9), 32, 2);
    for (int unsigned b = 0; b < 256; b++) begin
      if (b != child) route(40, ipv4(10, 1, b, 0), 24, RESULT_W'(100 + b));
    end

    // 256 /32 runs of alternating next hops under a /24, whose leaf is the fence header
    route(40, ipv4(10, 2, 5, 0), 24, 3);
    for (int unsigned b = 0; b < 256; b++) route(40, ipv4(10, 2, 5, b), 32, RESULT_W'(4 + b % 2));

    // every address a child with a covering match, some children under a /24 of their own
    route(40, ipv4(10, 3, 0, 0), 17, 6);
    route(40, ipv4(10, 3, 128, 0), 18, 7);
    route(40, ipv4(10, 3, 192, 0), 18, 8);
    for (int unsigned b = 0; b < 256; b++) begin
      route(40, ipv4(10, 3, b, kl_tb_random::below(256)), 32, RESULT_W'(400 + b));
      if (b % 3 == 0) route(40, ipv4(10, 3, b, 0), 24, RESULT_W'(700 + b));
    end

    // 16 runs (a line node) and 17 runs (a fence node)
    for (int unsigned r = 0; r < 16; r++) route(40, ipv4(10, 4, 16 * r, 0), 20, RESULT_W'(900 + r));
    for (int unsigned r = 1; r < 16; r++) route(40, ipv4(10, 6, 16 * r, 0), 20, RESULT_W'(950 + r));
    route(40, ipv4(10, 6, 0, 0), 21, 970);
    route(40, ipv4(10, 6, 8, 0), 21, 971);

    // 14 runs with a match, one of them a child, and a run without a match (16 entries with the
    // attached one), and one run more
    for (int unsigned r = 0; r < 13; r++) route(40, ipv4(10, 7, 16 * r, 0), 20, RESULT_W'(980 + r));
    route(40, ipv4(10, 7, 0, 1), 32, 999);
    for (int unsigned r = 0; r < 14; r++)
      route(40, ipv4(10, 8, 16 * r, 0), 20, RESULT_W'(1000 + r));
    route(40, ipv4(10, 8, 0, 1), 32, 1020);
    publish(40);
    env.wait_cycles(10);

    env.lookup.valid_percent = 100;
    env.lookup.ready_percent = 100;
    for (int unsigned b = 1; b <= 8; b++) begin
      if (b != 5) sweep(40, ipv4(10, b, 0, 0), 1);
    end
    sweep(40, ipv4(10, 2, 5, 0), 2);
    sweep(40, ipv4(10, 1, child, 0), 2);
    for (int unsigned i = 0; i < 12; i++) picks.push_back(kl_tb_random::below(256));
    foreach (picks[i]) sweep(40, ipv4(10, 3, picks[i], 0), 2);
    env.wait_lookups_done();
    random_lookups('{40}, 4000, 100, 100);
  endtask

endclass
