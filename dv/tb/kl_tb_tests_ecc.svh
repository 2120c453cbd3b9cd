// Random single- and double-bit errors in every lookup memory, build B's host-route ways included,
// under full-rate lookups of both families and new table versions. The tables come from the
// testbench's compiler, so the image knows every stored word. The scrubber stays off, because its
// write-back is dropped only after a write through a slot port, and a backdoor write of a new
// version in between would be undone.
class kl_tb_test_ecc_random_deep extends kl_tb_test_ipv6_deep;

  kl_tb_word_ref_t doubles[$];
  bit ever_bad[bit [31:0]];
  kl_tb_lookup_request placed;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "ecc.random.punt",
        "lookup.recirculated",
        "ecc.punt.TB_DESCRIPTOR",
        "ecc.punt.TB_ROOT_FENCE",
        "ecc.punt.TB_ROOT_RUN",
        "ecc.punt.TB_DIRECT",
        "ecc.punt.TB_WALK_FENCE",
        "ecc.punt.TB_WALK_RUN",
        "ecc.punt.TB_WALK_RUN.pass2",
        "ecc.punt.TB_ECMP_BOUNDARY",
        "ecc.punt.TB_ECMP_MEMBER",
        "ecc.punt.TB_NEXT_HOP"
    };
  endfunction

  local function bit host_ways();
    return kl_tb_host_access::installed != null;
  endfunction

  // a word that one lookup reads, in either pass, or any word of any line of the memory
  local function kl_tb_word_ref_t pick(kl_tb_memory_e memory);
    kl_tb_lookup_request request;
    kl_tb_word_ref_t candidates[$];
    int unsigned unit;
    if (kl_tb_random::chance(60)) begin
      for (int unsigned tries = 0; tries < 50 && candidates.size() == 0; tries++) begin
        request = env.lookup.generator.next();
        void'(env.walker.lookup(request.vrf, request.family, request.address, request.hash));
        foreach (env.walker.used[i])
        if (env.walker.used[i].memory == 4'(memory)) candidates.push_back(env.walker.used[i]);
      end
      if (candidates.size() > 0) return candidates[kl_tb_random::below(candidates.size())];
    end
    unit = 0;
    if (memory == TB_DIRECT) unit = kl_tb_random::below(NUM_DIRECT_ROOTS);
    if (memory inside {TB_WALK_FENCE, TB_WALK_RUN, TB_WALK_LEAF})
      unit = kl_tb_random::range(1, NUM_WALK_STAGES);
    if (memory == TB_HOST_WAY) unit = kl_tb_random::below(TB_HOST_WAYS);
    return tb_word_ref(
        memory, unit, kl_tb_random::below(tb_lines(memory)), kl_tb_random::below(tb_words(memory))
    );
  endfunction

  // A word that does not decode clean is passed over, so that no word holds more than two flips.
  local function void random_injection();
    kl_tb_memory_e kinds[$];
    kl_tb_memory_e memory;
    kl_tb_word_ref_t word;
    kl_tb_word_t data;
    int unsigned bits;
    kinds = '{
        TB_DESCRIPTOR,
        TB_ROOT_FENCE,
        TB_ROOT_RUN,
        TB_DIRECT,
        TB_WALK_FENCE,
        TB_WALK_RUN,
        TB_WALK_LEAF,
        TB_ECMP_MEMBER,
        TB_ECMP_BOUNDARY,
        TB_NEXT_HOP
    };
    if (host_ways()) kinds.push_back(TB_HOST_WAY);
    memory = kinds[kl_tb_random::below(kinds.size())];
    bits   = kl_tb_random::chance(50) ? 2 : 1;
    word   = pick(memory);
    if (env.image.stored_state(word, data) != 0) begin
      kl_tb_coverage::hit("ecc.random.stacked_skipped");
      return;
    end
    env.image.inject(word, bits);
    if (bits == 2) doubles.push_back(word);
    kl_tb_coverage::hit($sformatf("ecc.injected.%s.%0d", memory.name(), bits));
  endfunction

  // a double-bit word written clean again, with its data from the image
  local function void random_repair();
    int unsigned index;
    if (doubles.size() == 0) return;
    index = kl_tb_random::below(doubles.size());
    if (env.image.error_bits(doubles[index]) >= 2) env.image.repair(doubles[index]);
    doubles.delete(index);
  endfunction

  // A double-bit error in a word that the walk of one generated lookup uses, with that lookup sent
  // three times, so the lookups alone punt whatever words the random injections left behind.
  local function void place_double();
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    kl_tb_word_t data;
    for (int unsigned tries = 0; tries < 200; tries++) begin
      request = env.lookup.generator.next();
      if (env.walker.lookup(request.vrf, request.family, request.address, request.hash).ecc_error)
        continue;
      word = env.walker.used[kl_tb_random::below(env.walker.used.size())];
      if (env.image.stored_state(word, data) != 0) continue;
      env.image.inject(word, 2);
      doubles.push_back(word);
      note_doubles();
      for (int unsigned i = 0; i < 3; i++)
      env.lookup.push(request.vrf, request.family, request.address, request.hash);
      placed = request;
      return;
    end
    kl_tb_report::fail("no clean word found on the walk of 200 generated lookups");
  endfunction

  local task read_counts(string phase, int unsigned punts);
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    kl_tb_memory_e memory;
    env.wait_cycles(8);
    env.read_ok(REG_ECC_CORRECTED, corrected);
    env.read_ok(REG_ECC_UNCORRECTABLE, uncorrectable);
    env.read_ok(REG_ECC_LAST, last);
    kl_tb_report::note($sformatf(
                       "%s: %0d punts, lookup reads with a corrected word %0d, with an uncorrectable word %0d, with errors only in unused words %0d; ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, ECC_LAST %08h",
                       phase,
                       env.model.ecc_punts - punts,
                       env.model.reads_corrected,
                       env.model.reads_uncorrectable,
                       env.model.reads_unused_error,
                       corrected,
                       uncorrectable,
                       last
                       ));
    kl_tb_report::note($sformatf(
                       "%s: host-way reads with a corrected word %0d, in %0d lookups",
                       phase,
                       env.model.host_reads_corrected,
                       env.model.host_lookups_corrected
                       ));
    check_lookup_ecc(phase);

    // lookups are the only readers, because the scrubber is off and no command is sent
    if (corrected != env.model.reads_corrected || uncorrectable != env.model.reads_uncorrectable)
      kl_tb_report::fail($sformatf(
                         "%s: ECC_CORRECTED %0d and ECC_UNCORRECTABLE %0d with lookups the only readers, expected the walks' %0d and %0d",
                         phase,
                         corrected,
                         uncorrectable,
                         env.model.reads_corrected,
                         env.model.reads_uncorrectable
                         ));
    if (uncorrectable != 0 && !env.model.lookup_last_allows(last))
      kl_tb_report::fail($sformatf(
                         "%s: ECC_LAST %08h is none of the walks' uncorrectable events at the latest edge",
                         phase,
                         last
                         ));
    if (uncorrectable != 0 && !ecc_last_known(last))
      kl_tb_report::fail(
          $sformatf("%s: ECC_LAST %08h names no line that held an uncorrectable word", phase, last
          ));
  endtask

  // a line that holds, or held, an injected uncorrectable word
  local function bit ecc_last_known(bit [31:0] last);
    foreach (doubles[i]) begin
      if (last == {tb_memory_number(
              kl_tb_memory_e'(doubles[i].memory), doubles[i].unit
          ), 24'(doubles[i].line)})
        return 1;
    end
    foreach (env.image.errors[target]) begin
      if (last == {tb_memory_number(kl_tb_memory_e'(target.memory), target.unit), 24'(target.line)})
        return 1;
    end
    return ever_bad.exists(last);
  endfunction

  local function void note_doubles();
    foreach (doubles[i])
    ever_bad[{
      tb_memory_number(kl_tb_memory_e'(doubles[i].memory), doubles[i].unit), 24'(doubles[i].line)
    }] = 1;
  endfunction


  virtual task body();
    int unsigned punts;
    if (host_ways()) required.push_back("ecc.punt.TB_HOST_WAY");
    env.write_ok(REG_CONTROL, 0);
    deep_tables();
    env.lookup.generator.vrfs = '{DEEP_VRF, DIRECT_VRF};
    env.lookup.generator.ipv6_percent = 50;
    clear_ecc_counters();
    punts = env.model.ecc_punts;

    // injections, repairs and new versions under full-rate lookups
    start_traffic('{DEEP_VRF, DIRECT_VRF}, 100, 100);
    for (int unsigned round = 0; round < 1500; round++) begin
      random_injection();
      note_doubles();
      if (kl_tb_random::chance(25) || doubles.size() > 4) random_repair();
      if (kl_tb_random::chance(4)) deep_versions(1);
      env.wait_cycles(kl_tb_random::range(1, 40));
    end
    stop_traffic();
    read_counts("under traffic", punts);

    // lookups alone over the errors that are left and one placed on a known walk
    while (doubles.size() > 1) random_repair();
    clear_ecc_counters();
    punts = env.model.ecc_punts;
    place_double();
    random_lookups('{DEEP_VRF, DIRECT_VRF}, 3000, 100, 100);
    read_counts("lookups alone", punts);
    if (env.model.ecc_punts >= punts + 3) kl_tb_coverage::hit("ecc.random.punt");
    else
      kl_tb_report::fail($sformatf(
                         "%0d punts in the lookups alone, after three lookups of %s through a double-bit word",
                         env.model.ecc_punts - punts,
                         placed == null ? "none" : placed.show()
                         ));
  endtask

endclass

// Errors in build B's host-route ways while host routes change under full-rate lookups, in live
// mode. Single-bit errors go into any slot word at any time. A double-bit error goes either into a
// line that no key of the test hashes to, which only lookups read, or, with no command in flight,
// into a line that keys hash to, where changes of those keys then read it. A route whose own word
// turns uncorrectable is absent for later changes, and its lookups punt for the rest of the test.
class kl_tb_test_ecc_host_churn extends kl_tb_host_test;

  localparam int unsigned ROUNDS = 600;
  localparam int unsigned REACHED_LIMIT = 3;

  int unsigned key_vrf[$];
  bit key_family[$];
  bit [ADDR_W-1:0] key_address[$];
  bit reach[TB_HOST_WAYS][TB_HOST_LINES];
  bit lost[int unsigned];

  // double-bit words now in the ways, with their codewords before and after the injection
  kl_tb_word_ref_t bad[$];
  kl_tb_raw_t clean_codeword[kl_tb_word_ref_t];
  kl_tb_raw_t bad_codeword[kl_tb_word_ref_t];
  bit ever_bad[bit [31:0]];

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_MODIFY.OK",
        "cmd.ROUTE_DELETE.OK",
        "cmd.ROUTE_DELETE.NOT_FOUND",
        "host.placed",
        "host.removed",
        "host.rewrite",
        "host.lookup_hit",
        "ecc.punt.TB_HOST_WAY",
        "ecc.host.unreached_double",
        "ecc.host.reached_double",
        "ecc.host.route_word_double",
        "ecc.host.change_over_double",
        "ecc.host.lost_route_change",
        "ecc.host.repaired",
        "ecc.lookup_counts"
    };
  endfunction

  virtual task run();
    env.image.live = 1;
    super.run();
  endtask

  local function int unsigned line_of(int unsigned way, int unsigned index);
    return kl_tb_host_hash::line(way, key_vrf[index], key_family[index], key_address[index]);
  endfunction

  local function void add_keys(int unsigned vrf);
    foreach (host_pool[vrf][i]) begin
      key_vrf.push_back(vrf);
      key_family.push_back(FAMILY_IPV4);
      key_address.push_back(host4(host_pool[vrf][i]));
    end
    foreach (host6_pool[vrf][i]) begin
      key_vrf.push_back(vrf);
      key_family.push_back(FAMILY_IPV6);
      key_address.push_back(host6_pool[vrf][i]);
    end
  endfunction

  local function bit line_bad(int unsigned way, int unsigned line);
    foreach (bad[i]) if (bad[i].unit == 4'(way) && bad[i].line == 17'(line)) return 1;
    return 0;
  endfunction

  local function bit over_double(int unsigned index);
    for (int unsigned way = 0; way < TB_HOST_WAYS; way++)
    if (line_bad(way, line_of(way, index))) return 1;
    return 0;
  endfunction

  local function void single();
    kl_tb_word_ref_t word;
    kl_tb_word_t data;
    int unsigned way;
    int unsigned line;
    way  = kl_tb_random::below(TB_HOST_WAYS);
    line = kl_tb_random::below(TB_HOST_LINES);
    word = tb_word_ref(TB_HOST_WAY, way, line, kl_tb_random::below(2));
    if (env.image.stored_state(word, data) != 0) begin
      kl_tb_coverage::hit("ecc.random.stacked_skipped");
      return;
    end
    env.image.inject(word, 1);
  endfunction

  local function void inject_double(kl_tb_word_ref_t word);
    clean_codeword[word] = env.image.stored_codeword(word);
    env.image.inject(word, 2);
    bad_codeword[word] = env.image.stored_codeword(word);
    bad.push_back(word);
    ever_bad[{tb_memory_number(TB_HOST_WAY, word.unit), 24'(word.line)}] = 1;
  endfunction

  // a word of a line that no key hashes to
  local function void unreached_double();
    kl_tb_word_ref_t candidates[$];
    kl_tb_word_t data;
    for (int unsigned way = 0; way < TB_HOST_WAYS; way++) begin
      for (int unsigned line = 0; line < TB_HOST_LINES; line++) begin
        if (reach[way][line]) continue;
        for (int unsigned w = 0; w < 2; w++) begin
          if (env.image.stored_state(tb_word_ref(TB_HOST_WAY, way, line, w), data) == 0)
            candidates.push_back(tb_word_ref(TB_HOST_WAY, way, line, w));
        end
      end
    end
    if (candidates.size() == 0) return;
    inject_double(candidates[kl_tb_random::below(candidates.size())]);
    kl_tb_coverage::hit("ecc.host.unreached_double");
  endfunction

  // the key whose route a clean line holds in the word, if any (removed routes excluded)
  local function int route_in(kl_tb_word_ref_t word);
    kl_tb_word_t head;
    kl_tb_word_t tail;
    bit [ADDR_W-1:0] address;
    bit family;
    if (env.image.stored_state(
            tb_word_ref(TB_HOST_WAY, word.unit, word.line, 0), head
        ) != 0 || env.image.stored_state(
            tb_word_ref(TB_HOST_WAY, word.unit, word.line, 1), tail
        ) != 0)
      return -1;
    if (word.word == 1 && head[98:97] != 2) head = tail;
    if (head[98:97] == 1) begin
      family  = FAMILY_IPV4;
      address = host4(head[31:0]);
    end else if (head[98:97] == 2 && tail[98:97] == 3) begin
      family  = FAMILY_IPV6;
      address = {head[31:0], tail[95:0]};
    end else begin
      return -1;
    end
    if (head[85]) return -1;
    foreach (key_vrf[i]) begin
      if (key_vrf[i] == int'(head[96:87]) && key_family[i] == family && key_address[i] == address)
        return i;
    end
    return -1;
  endfunction

  // A word of a line that keys hash to, half of the time one that holds a route. That route is
  // then absent for the command model, as it is for the table.
  local function void reached_double();
    kl_tb_word_ref_t occupied[$];
    kl_tb_word_ref_t empty[$];
    kl_tb_word_ref_t word;
    kl_tb_word_t data;
    int unsigned reached;
    int index;
    reached = 0;
    foreach (bad[i]) if (reach[bad[i].unit][bad[i].line]) reached++;
    if (reached >= REACHED_LIMIT) return;
    for (int unsigned way = 0; way < TB_HOST_WAYS; way++) begin
      for (int unsigned line = 0; line < TB_HOST_LINES; line++) begin
        if (!reach[way][line]) continue;
        for (int unsigned w = 0; w < 2; w++) begin
          word = tb_word_ref(TB_HOST_WAY, way, line, w);
          if (env.image.stored_state(word, data) != 0) continue;
          if (route_in(word) >= 0) occupied.push_back(word);
          else if (data[98:97] == 0) empty.push_back(word);
        end
      end
    end
    if (occupied.size() > 0 && (empty.size() == 0 || kl_tb_random::chance(50))) begin
      word  = occupied[kl_tb_random::below(occupied.size())];
      index = route_in(word);
      inject_double(word);
      lost[index] = 1;
      env.model.commands.forget_host_route(key_vrf[index], key_family[index], key_address[index]);
      kl_tb_coverage::hit("ecc.host.route_word_double");
    end else if (empty.size() > 0) begin
      inject_double(empty[kl_tb_random::below(empty.size())]);
    end
    kl_tb_coverage::hit("ecc.host.reached_double");
  endfunction

  // The table never writes a word that reads uncorrectable, so its stored codeword must be the
  // injected one.
  local function void check_bad();
    foreach (bad[i]) begin
      if (env.image.stored_codeword(bad[i]) != bad_codeword[bad[i]])
        kl_tb_report::fail($sformatf(
                           "host-route way %0d line %0d word %0d was written while it read uncorrectable",
                           bad[i].unit,
                           bad[i].line,
                           bad[i].word
                           ));
    end
  endfunction

  // Only an empty word, or one that no key reaches, is written clean again, because the table
  // treats the word of a route as lost for good.
  local function void repair_one();
    kl_tb_word_ref_t word;
    kl_tb_word_t data;
    kl_tb_raw_t raw;
    int unsigned code_w;
    int unsigned index;
    if (bad.size() == 0) return;
    index = kl_tb_random::below(bad.size());
    word  = bad[index];
    void'(kl_tb_secded::decode(kl_tb_codeword_t'(clean_codeword[word]), TB_HOST_WORD_W, data));
    if (reach[word.unit][word.line] && data[98:97] != 0) return;
    check_bad();
    code_w = kl_tb_image::codeword_w(TB_HOST_WAY);
    raw = env.image.read_raw(int'(TB_HOST_WAY), int'(word.unit), int'(word.line));
    raw &= ~(~(~kl_tb_raw_t'(0) << code_w) << (word.word * code_w));
    raw |= clean_codeword[word] << (word.word * code_w);
    env.image.write_raw(int'(TB_HOST_WAY), int'(word.unit), int'(word.line), raw);
    env.image.clear_error(word);
    bad.delete(index);
    kl_tb_coverage::hit("ecc.host.repaired");
  endfunction

  // Changes read the ways too, so the all-reader counters are only bounded by the lookups'.
  local task check_counts();
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    bit [31:0] irq;
    check_lookup_ecc("host-route churn");
    env.read_ok(REG_ECC_CORRECTED, corrected);
    env.read_ok(REG_ECC_UNCORRECTABLE, uncorrectable);
    env.read_ok(REG_ECC_LAST, last);
    env.read_ok(REG_IRQ_STATUS, irq);
    kl_tb_report::note($sformatf(
                       "%0d punts, %0d routes lost to a double-bit word; ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, ECC_LAST %08h",
                       env.model.ecc_punts,
                       lost.num(),
                       corrected,
                       uncorrectable,
                       last
                       ));
    if (corrected < env.model.reads_corrected || uncorrectable < env.model.reads_uncorrectable)
      kl_tb_report::fail($sformatf(
                         "ECC_CORRECTED %0d and ECC_UNCORRECTABLE %0d below the lookups' %0d and %0d",
                         corrected,
                         uncorrectable,
                         env.model.reads_corrected,
                         env.model.reads_uncorrectable
                         ));
    if (uncorrectable != 0 && !ever_bad.exists(last))
      kl_tb_report::fail($sformatf(
                         "ECC_LAST %08h names no host-way line that held a double-bit word", last));
    if (uncorrectable != 0 && !irq[1])
      kl_tb_report::fail("IRQ_STATUS bit 1 clear after uncorrectable reads");
  endtask

  virtual task body();
    int unsigned index;
    bit wait_done;
    configure_vrf(370, ACTION_DROP, 0, 0, FAMILY_IPV4);
    configure_vrf(370, ACTION_PUNT, 0, 0, FAMILY_IPV6);
    configure_vrf(371, ACTION_DROP);
    make_hosts(370, 24, 2);
    make_hosts6(370, 10);
    make_hosts(371, 14, 1);
    add_keys(370);
    add_keys(371);
    foreach (key_vrf[i])
      for (int unsigned way = 0; way < TB_HOST_WAYS; way++) reach[way][line_of(way, i)] = 1;

    env.write_ok(REG_CONTROL, 1);
    clear_ecc_counters();
    start_traffic('{370, 371}, 100, 100);
    env.lookup.generator.random_percent = 30;
    env.lookup.generator.ipv6_percent   = 30;
    foreach (key_vrf[i]) if (i % 2 == 0) host_change(key_vrf[i], key_family[i], key_address[i], 0);
    env.commands.wait_idle();

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      index = kl_tb_random::below(key_vrf.size());
      if (over_double(index)) kl_tb_coverage::hit("ecc.host.change_over_double");
      if (lost.exists(index)) kl_tb_coverage::hit("ecc.host.lost_route_change");
      wait_done = kl_tb_random::chance(10);
      host_change(key_vrf[index], key_family[index], key_address[index], 5, wait_done);
      if (key_family[index] == FAMILY_IPV4 && kl_tb_random::chance(8)) begin
        if (!present(key_vrf[index], key_address[index] & tb_mask(24), 24))
          add(key_vrf[index], key_address[index] & tb_mask(24), 24, routes.result());
        else remove(key_vrf[index], key_address[index] & tb_mask(24), 24);
      end
      if (round % 3 == 0) begin
        if (kl_tb_random::chance(60)) single();
        else unreached_double();
      end
      if (kl_tb_random::chance(10)) repair_one();
      if (round % 40 == 39) begin
        env.commands.wait_idle();
        reached_double();
      end
      if (kl_tb_random::chance(20))
        probe_host(key_vrf[index], key_family[index], key_address[index]);
    end
    env.commands.wait_idle();

    // every key looked up over the errors left
    foreach (key_vrf[i]) probe_host(key_vrf[i], key_family[i], key_address[i]);
    wait_directed();
    stop_traffic();
    check_bad();
    check_counts();
  endtask

endclass
