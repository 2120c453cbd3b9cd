// bursts of route changes timed end to end, host memory at 50 to 400 cycles
virtual class kl_tb_burst_test extends kl_tb_ipv6_command_test;

  localparam int unsigned TARGET = 1440;

  string label;
  bit has_target = 1;
  int unsigned changes = 2000;
  int unsigned vrfs[$];

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
  endfunction

  pure virtual task build();
  pure virtual task change(int unsigned i);

  // a change under one /16 of the VRF: lengths of the paper's mix from 17 to 32
  task change_under(int unsigned vrf, bit [15:0] top, int unsigned add_percent);
    bit [ADDR_W-1:0] address;
    int unsigned length;
    kl_tb_route_key_t key;
    if (kl_tb_random::below(100) < add_percent || known[vrf].size() == 0) begin
      length = kl_tb_route_generator::ipv4_length();
      if (length <= ROOT_BITS) length = 24;
      address = kl_tb_random::bits128();
      address[127:112] = top;
      address &= tb_mask(length);
    end else begin
      key = known[vrf][kl_tb_random::below(known[vrf].size())];
      length = key[ADDR_W+:LENGTH_W];
      address = key[ADDR_W-1:0];
    end
    if (!present(vrf, address, length)) add(vrf, address, length, routes.result());
    else if (kl_tb_random::chance(50)) modify(vrf, address, length, routes.result());
    else remove(vrf, address, length);
  endtask

  virtual task body();
    longint span;
    longint started;
    int unsigned per_change;
    int unsigned lost;
    void'($value$plusargs("BURST_CHANGES=%d", changes));
    env.watchdog = 60000000;
    env.commands.gap_max = 0;
    env.csr.max_delay = 2;
    build();
    env.commands.wait_idle();
    kl_tb_report::note($sformatf("tables built at edge %0d", env.cycle));
    start_traffic(vrfs, 100, 100);
    env.wait_cycles(100);

    env.lookup.count_lost = 1;
    env.lookup.lost_slots = 0;
    env.commands.first_push = -1;
    started = env.cycle;
    for (int unsigned i = 0; i < changes; i++) change(i);
    env.commands.wait_idle();
    span = env.commands.last_completion - env.commands.first_push;
    lost = env.lookup.lost_slots;
    env.lookup.count_lost = 0;
    per_change = int'(span / changes);
    kl_tb_report::note($sformatf(
                       "burst %s: %0d changes in %0d cycles, %0d cycles per change (target %s); lookup slots lost beyond the write slot: %0d (target 0)",
                       label,
                       changes,
                       span,
                       per_change,
                       has_target ? $sformatf(
                           "at most %0d", TARGET
                       ) : "none",
                       lost
                       ));
    env.wait_cycles(200);
    stop_traffic();
    if (has_target && per_change > TARGET)
      kl_tb_report::fail($sformatf(
                         "%0d cycles per change, above the target of %0d", per_change, TARGET));
    if (lost > 0)
      kl_tb_report::fail($sformatf("%0d lookup slots lost beyond the write slot", lost));
    audit_units("at the end");
  endtask

endclass

class kl_tb_test_cmd_burst_loaded extends kl_tb_burst_test;

  localparam int unsigned LOADED = 950;
  int unsigned load = 2000;

  function new(kl_tb_env env);
    super.new(env);
    label = "IPv4 over a loaded table";
  endfunction

  // A direct-root VRF in the paper's length mix under 48 /16s, and compact VRFs beside it. The
  // testbench's stage memories hold a few thousand such routes, not 64K.
  virtual task build();
    bit [15:0] pool[$];
    void'($value$plusargs("LOAD_ROUTES=%d", load));
    configure_vrf(LOADED, ACTION_PUNT, 1, 0);
    kl_tb_route_generator::make_pool(48, pool);
    pools[LOADED] = pool;
    compact_vrfs(LOADED + 1, 4, 12);
    vrfs = '{LOADED, LOADED + 1, LOADED + 2, LOADED + 3, LOADED + 4};
    for (int unsigned i = 0; i < load; i++) random_change(LOADED, 0, 0, 100);
    for (int unsigned i = 0; i < 160; i++) random_change(LOADED + 1 + i % 4, 0, 0, 100);
    env.commands.wait_idle();
    kl_tb_report::note(
        $sformatf(
        "loaded VRF holds %0d IPv4 routes", env.model.commands.ordered(LOADED).size(FAMILY_IPV4)));
  endtask

  virtual task change(int unsigned i);
    if (kl_tb_random::chance(60)) random_change(LOADED, 0, 0, 50);
    else random_change(LOADED + 1 + kl_tb_random::below(4), 0, 0, i < 1000 ? 85 : 40);
  endtask

endclass

class kl_tb_test_ipv6_cmd_burst_mix extends kl_tb_burst_test;

  localparam int unsigned FIRST = 960;

  function new(kl_tb_env env);
    super.new(env);
    label = "IPv6 length mix";
  endfunction

  // eight VRFs of both families; the first keeps every change under one /16
  virtual task build();
    bit [15:0] pool[$];
    for (int unsigned v = FIRST; v < FIRST + 8; v++) begin
      configure_both(v, ACTION_DROP);
      kl_tb_route_generator::make_pool(v == FIRST ? 1 : 16, pool);
      pools[v] = pool;
      vrfs.push_back(v);
    end
    env.lookup.generator.ipv6_percent = 60;
  endtask

  virtual task change(int unsigned i);
    int unsigned vrf;
    vrf = kl_tb_random::chance(40) ? FIRST : FIRST + 1 + kl_tb_random::below(7);
    random_change6(vrf, 0, i < 1000 ? 85 : 40, 4);
  endtask

endclass

class kl_tb_test_cmd_burst_mixed extends kl_tb_burst_test;

  localparam int unsigned FIRST = 970;

  function new(kl_tb_env env);
    super.new(env);
    label = "IPv4 and IPv6";
  endfunction

  virtual task build();
    bit [15:0] pool[$];
    for (int unsigned v = FIRST; v < FIRST + 8; v++) begin
      configure_both(v, ACTION_PUNT);
      kl_tb_route_generator::make_pool(24, pool);
      pools[v] = pool;
      vrfs.push_back(v);
    end
    env.lookup.generator.ipv6_percent = 50;
  endtask

  virtual task change(int unsigned i);
    int unsigned vrf;
    vrf = FIRST + kl_tb_random::below(8);
    if (kl_tb_random::chance(50)) random_change(vrf, 0, 0, i < 1000 ? 85 : 40);
    else random_change6(vrf, 0, i < 1000 ? 85 : 40, 4);
  endtask

endclass

class kl_tb_test_cmd_burst_one16 extends kl_tb_burst_test;

  localparam int unsigned VRF = 980;

  function new(kl_tb_env env);
    super.new(env);
    label = "IPv4 under one /16";
    has_target = 0;
  endfunction

  virtual task build();
    configure_vrf(VRF, ACTION_DROP);
    vrfs = '{VRF};
  endtask

  virtual task change(int unsigned i);
    change_under(VRF, 16'h0a01, i < 1000 ? 85 : 40);
  endtask

endclass
