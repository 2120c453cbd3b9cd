// common test flow and helpers
virtual class kl_tb_test;

  kl_tb_env env;
  kl_tb_route_generator routes;
  kl_tb_route_table tables[int unsigned];
  string required[$];

  function new(kl_tb_env env);
    this.env = env;
    routes   = new();
  endfunction

  pure virtual task body();

  virtual task run();
    env.start();
    env.reset(8);
    env.wait_init();
    body();
    env.wait_lookups_done();
    finish();
  endtask

  task finish();
    kl_tb_report::note(env.lookup.figures());
    kl_tb_report::note($sformatf(
                       "scoreboard: checked=%0d only older version=%0d only newer version=%0d ecc punts=%0d",
                       env.model.checked,
                       env.model.only_older,
                       env.model.only_newer,
                       env.model.ecc_punts
                       ));
    kl_tb_coverage::report();
    kl_tb_coverage::require(required);
    kl_tb_report::pass();
  endtask

  // working copy of a VRF's next version
  function kl_tb_route_table route_set(int unsigned vrf);
    if (!tables.exists(vrf)) tables[vrf] = env.model.latest(vrf).copy();
    return tables[vrf];
  endfunction

  function void configure(int unsigned vrf, bit enabled, action_e miss_action = ACTION_DROP,
                          bit direct = 0, int unsigned direct_index = 0);
    kl_tb_route_table working;
    working = route_set(vrf);
    working.enabled = enabled;
    working.miss_action = miss_action;
    working.direct = direct;
    working.direct_index = direct_index;
  endfunction

  task publish(int unsigned vrf, bit direct_load = 0);
    env.publish(vrf, route_set(vrf), direct_load);
  endtask

  // actions mostly forward
  function void next_hops(int unsigned low, int unsigned high);
    int unsigned roll;
    for (int unsigned i = low; i <= high; i++) begin
      roll = kl_tb_random::below(10);
      env.write_next_hop(i, roll < 8 ? ACTION_FORWARD : (roll < 9 ? ACTION_DROP : ACTION_PUNT));
    end
  endfunction

  // nondecreasing boundaries, some members of zero weight
  function kl_tb_ecmp_group random_group(int unsigned last_member, int unsigned next_hop_low,
                                         int unsigned next_hop_high);
    kl_tb_ecmp_group group;
    bit [7:0] value;
    group = new();
    group.last_member = 6'(last_member);
    value = 0;
    foreach (group.boundary[i]) begin
      if (i < last_member) begin
        if (!kl_tb_random::chance(15)) value = 8'(kl_tb_random::range(int'(value), 255));
        group.boundary[i] = value;
      end else begin
        group.boundary[i] = 8'(kl_tb_random::next());
      end
    end
    foreach (group.next_hop[m]) begin
      group.next_hop[m] = NEXT_HOP_W'(kl_tb_random::range(int'(next_hop_low), int'(next_hop_high)));
    end
    return group;
  endfunction

  function void random_groups(int unsigned low, int unsigned high, int unsigned next_hop_low,
                              int unsigned next_hop_high);
    for (int unsigned g = low; g <= high; g++) begin
      env.write_group(g, random_group(kl_tb_random::below(64), next_hop_low, next_hop_high));
    end
  endfunction

  task random_lookups(int unsigned vrfs[$], int unsigned count, int unsigned valid_percent = 100,
                      int unsigned ready_percent = 100);
    env.lookup.generator.vrfs = vrfs;
    env.lookup.valid_percent = valid_percent;
    env.lookup.ready_percent = ready_percent;
    env.lookup.random_left = count;
    env.wait_lookups_done();
  endtask

  // Both kinds of ECC counter and the model's tallies, cleared together while no lookup is in
  // flight. ECC_LAST and ECC_LOOKUP_LAST keep their values.
  task clear_ecc_counters();
    env.write_ok(REG_ECC_CORRECTED, 0);
    env.write_ok(REG_ECC_UNCORRECTABLE, 0);
    env.write_ok(REG_ECC_LOOKUP_CORRECTED, 0);
    env.write_ok(REG_ECC_LOOKUP_UNCORRECTABLE, 0);
    env.model.clear_reads();
  endtask

  // The lookup counters and ECC_LOOKUP_LAST equal the events of the walks answered since the
  // counters were cleared, whatever else reads the memories.
  task check_lookup_ecc(string phase);
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    env.wait_cycles(8);
    env.read_ok(REG_ECC_LOOKUP_CORRECTED, corrected);
    env.read_ok(REG_ECC_LOOKUP_UNCORRECTABLE, uncorrectable);
    env.read_ok(REG_ECC_LOOKUP_LAST, last);
    kl_tb_report::note($sformatf(
                       "%s: ECC_LOOKUP_CORRECTED %0d, ECC_LOOKUP_UNCORRECTABLE %0d, ECC_LOOKUP_LAST %08h; the walks' events %0d, %0d, %08h",
                       phase,
                       corrected,
                       uncorrectable,
                       last,
                       env.model.reads_corrected,
                       env.model.reads_uncorrectable,
                       env.model.lookup_last()
                       ));
    if (corrected != env.model.reads_corrected || uncorrectable != env.model.reads_uncorrectable)
      kl_tb_report::fail($sformatf(
                         "%s: ECC_LOOKUP_CORRECTED %0d and ECC_LOOKUP_UNCORRECTABLE %0d, expected %0d and %0d from the walks",
                         phase,
                         corrected,
                         uncorrectable,
                         env.model.reads_corrected,
                         env.model.reads_uncorrectable
                         ));
    if (last != env.model.lookup_last())
      kl_tb_report::fail($sformatf(
                         "%s: ECC_LOOKUP_LAST %08h, expected %08h from the walks",
                         phase,
                         last,
                         env.model.lookup_last()
                         ));
    kl_tb_coverage::hit("ecc.lookup_counts");
  endtask

  // start traffic that runs until stop_traffic
  function void start_traffic(int unsigned vrfs[$], int unsigned valid_percent = 100,
                              int unsigned ready_percent = 100);
    env.lookup.generator.vrfs = vrfs;
    env.lookup.valid_percent = valid_percent;
    env.lookup.ready_percent = ready_percent;
    env.lookup.random_left = 1 << 30;
  endfunction

  task stop_traffic();
    env.lookup.random_left = 0;
    env.wait_lookups_done();
  endtask

  function bit [ADDR_W-1:0] ipv4(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
    return {8'(a), 8'(b), 8'(c), 8'(d), 96'(0)};
  endfunction

  function void route(int unsigned vrf, bit [ADDR_W-1:0] prefix, int unsigned length,
                      kl_tb_result_t result);
    route_set(vrf).add(FAMILY_IPV4, length, prefix, result);
  endfunction

  // every key byte of one stride under a path
  function void sweep(int unsigned vrf, bit [ADDR_W-1:0] path, int unsigned stage);
    bit [ADDR_W-1:0] address;
    int unsigned base;
    base = kl_tb_compiler::stage_base(stage);
    for (int unsigned b = 0; b < 256; b++) begin
      address = path | (ADDR_W'(b) << (ADDR_W - base - STRIDE_BITS))
                | (kl_tb_random::bits128() & ~tb_mask(base + STRIDE_BITS));
      env.lookup.push(vrf, FAMILY_IPV4, address, HASH_W'(kl_tb_random::next()));
    end
  endfunction

endclass
