// Tables here are built by the block through commands, so the walker reads the RAM models in live
// mode and decides from their contents which words a lookup reads and which are uncorrectable.
virtual class kl_tb_error_test extends kl_tb_command_test;

  int unsigned injected_doubles[$];
  int unsigned ecc_last_allowed[bit [31:0]];

  function new(kl_tb_env env);
    super.new(env);
    leaks_possible = 1;
  endfunction

  virtual task run();
    env.image.live = 1;
    super.run();
  endtask

  task clear_ecc();
    env.write_ok(REG_ECC_CORRECTED, 0);
    env.write_ok(REG_ECC_UNCORRECTABLE, 0);
    env.write_ok(REG_IRQ_STATUS, 32'h2);
    env.model.clear_reads();
  endtask

  task read_ecc(output bit [31:0] corrected, output bit [31:0] uncorrectable,
                output bit [31:0] last);
    env.wait_cycles(8);
    env.read_ok(REG_ECC_CORRECTED, corrected);
    env.read_ok(REG_ECC_UNCORRECTABLE, uncorrectable);
    env.read_ok(REG_ECC_LAST, last);
  endtask

  // a lookup of the VRFs whose walk uses a word of the memory (any unit when unit is negative)
  function bit find_word(int unsigned vrfs[$], kl_tb_memory_e memory, int unit,
                         output kl_tb_lookup_request request, output kl_tb_word_ref_t word,
                         input int unsigned tries = 4000);
    kl_tb_lookup_generator keys;
    kl_tb_lookup_response walked;
    keys = new();
    foreach (vrfs[i]) begin
      keys.vrfs.push_back(vrfs[i]);
      keys.refresh(vrfs[i], env.model.commands.ordered(vrfs[i]));
    end
    word = '0;
    for (int unsigned t = 0; t < tries; t++) begin
      request = keys.next();
      request.family = FAMILY_IPV4;
      walked = env.walker.lookup(request.vrf, request.family, request.address, request.hash);
      if (walked.ecc_error) continue;
      foreach (env.walker.used[i]) begin
        if (env.walker.used[i].memory == 4'(memory) && (unit < 0 || env.walker.used[i].unit == 4'(unit)))
        begin
          word = env.walker.used[i];
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // reads of one line by one walk
  function int unsigned line_reads(kl_tb_lookup_request request, kl_tb_word_ref_t word);
    bit [3:0] seen[string];
    void'(env.walker.lookup(request.vrf, request.family, request.address, request.hash));
    foreach (env.walker.used[i]) begin
      if (env.walker.used[i].memory == word.memory && env.walker.used[i].unit == word.unit
          && env.walker.used[i].line == word.line)
        seen["line"] = 1;
    end
    return seen.size();
  endfunction

  function void inject(kl_tb_word_ref_t word, int unsigned bits);
    env.image.inject(word, bits);
    if (bits >= 2)
      ecc_last_allowed[{tb_memory_number(kl_tb_memory_e'(word.memory), word.unit), 8'(word.line >> 16),
                        16'(word.line)}] = 1;
  endfunction

  function bit walk_clean(kl_tb_lookup_request request);
    return !env.walker.lookup(request.vrf, request.family, request.address, request.hash).ecc_error;
  endfunction

  function void push_request(kl_tb_lookup_request request, int unsigned count);
    for (int unsigned i = 0; i < count; i++)
      env.lookup.push(request.vrf, request.family, request.address, request.hash);
  endfunction

  // the memory kind and unit that an ECC_LAST memory number names, if the testbench reaches it
  static function bit memory_of(bit [7:0] number, output kl_tb_memory_e memory,
                                output int unsigned unit);
    unit = 0;
    memory = TB_DESCRIPTOR;
    if (number == MEM_DESCRIPTOR) return 1;
    memory = TB_ROOT_FENCE;
    if (number == MEM_ROOT_FENCE) return 1;
    memory = TB_ROOT_RUN;
    if (number == MEM_ROOT_RUN) return 1;
    memory = TB_ECMP_MEMBER;
    if (number == MEM_ECMP_MEMBER) return 1;
    memory = TB_ECMP_BOUNDARY;
    if (number == MEM_ECMP_BOUNDARY) return 1;
    memory = TB_NEXT_HOP;
    if (number == MEM_NEXT_HOP) return 1;
    memory = TB_COMMAND;
    if (number == MEM_COMMAND) return 1;
    for (int unsigned k = 1; k <= NUM_WALK_STAGES; k++) begin
      unit = k;
      memory = TB_WALK_FENCE;
      if (number == memory_walk_fence(k)) return 1;
      memory = TB_WALK_RUN;
      if (number == memory_walk_run(k)) return 1;
      memory = TB_WALK_LEAF;
      if (number == memory_walk_leaf(k)) return 1;
    end
    for (int unsigned d = 0; d < NUM_DIRECT_ROOTS; d++) begin
      unit = d;
      memory = TB_DIRECT;
      if (number == 8'(3 + d)) return 1;
    end
    return 0;
  endfunction

  // ECC_LAST must name a line that held an uncorrectable word: injected, or one that still decodes
  // uncorrectable (written poisoned by the block)
  function string check_last(bit [31:0] last);
    kl_tb_memory_e memory;
    int unsigned unit;
    kl_tb_word_t data;
    if (ecc_last_allowed.exists(last)) return "";
    if (!memory_of(last[31:24], memory, unit))
      return $sformatf("ECC_LAST %08h names memory %0d, where no error was injected", last,
                       last[31:24]);
    for (int unsigned w = 0; w < tb_words(memory); w++) begin
      if (env.image.stored_state(tb_word_ref(memory, unit, last[23:0], w), data) == 2) return "";
    end
    return $sformatf("ECC_LAST %08h names %s %0d line %0d, which never held an uncorrectable word",
                     last, memory.name(), unit, last[23:0]);
  endfunction

  // a route under a /16 of the VRF's pool, added at once
  task load_routes(int unsigned vrf, int unsigned count);
    for (int unsigned i = 0; i < count; i++) random_change(vrf, 0, 0, 90);
    env.commands.wait_idle();
  endtask

endclass

// exact ECC counts for single- and double-bit errors in every memory a lookup reads, then random
// injections under full-rate lookups, route churn and the scrubber
class kl_tb_test_ecc_random extends kl_tb_error_test;

  int unsigned exact_runs;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
    required = '{"ecc.exact.TB_DESCRIPTOR", "ecc.exact.TB_ROOT_RUN", "ecc.exact.TB_WALK_RUN",
                 "ecc.exact.TB_NEXT_HOP", "ecc.random.punt"};
  endfunction

  local task exact(kl_tb_memory_e memory, int unsigned bits, int unsigned vrfs[$]);
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    kl_tb_raw_t saved;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    int unsigned reads;
    int unsigned punts;
    int unsigned count;
    if (!find_word(vrfs, memory, -1, request, word)) begin
      kl_tb_report::note($sformatf("exact count: no lookup reads %s, not checked", memory.name()));
      return;
    end
    count = 3;
    reads = line_reads(request, word);
    saved = env.image.read_raw(int'(word.memory), int'(word.unit), int'(word.line));
    clear_ecc_counters();
    inject(word, bits);
    punts = env.model.ecc_punts;
    push_request(request, count);
    env.wait_lookups_done();
    read_ecc(corrected, uncorrectable, last);
    env.image.write_raw(int'(word.memory), int'(word.unit), int'(word.line), saved);
    env.image.clear_error(word);
    exact_runs++;
    check_lookup_ecc($sformatf("%s with %0d flipped bits", memory.name(), bits));
    if (corrected != env.model.reads_corrected || uncorrectable != env.model.reads_uncorrectable)
      kl_tb_report::fail($sformatf(
                         "%0d lookups through %s %0d line %0d with %0d flipped bits in word %0d: ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, the walks' reads %0d and %0d",
                         count, memory.name(), word.unit, word.line, bits, word.word, corrected,
                         uncorrectable, env.model.reads_corrected, env.model.reads_uncorrectable));
    if (bits == 1 && (corrected != count * reads || uncorrectable != 0))
      kl_tb_report::fail($sformatf(
                         "%0d lookups through %s %0d line %0d with a single-bit error in word %0d: ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, expected %0d and 0",
                         count, memory.name(), word.unit, word.line, word.word, corrected,
                         uncorrectable, count * reads));
    if (bits == 2) begin
      if (uncorrectable != count * reads)
        kl_tb_report::fail($sformatf(
                           "%0d lookups through %s %0d line %0d with an uncorrectable word %0d: ECC_UNCORRECTABLE %0d, expected %0d",
                           count, memory.name(), word.unit, word.line, word.word, uncorrectable,
                           count * reads));
      if (last != {tb_memory_number(memory, word.unit), 24'(word.line)})
        kl_tb_report::fail($sformatf("ECC_LAST %08h after an uncorrectable word in %s %0d line %0d",
                                     last, memory.name(), word.unit, word.line));
      if (env.model.ecc_punts != punts + count)
        kl_tb_report::fail($sformatf("%0d of %0d lookups through %s line %0d punted",
                                     env.model.ecc_punts - punts, count, memory.name(), word.line));
    end
    kl_tb_coverage::hit($sformatf("ecc.exact.%s", memory.name()));
  endtask

  // One random word, one that a lookup reads or any line of any lookup memory. A word that does
  // not decode clean is passed over, because flips added to an error the scrubber has not yet
  // removed make three or more, which SECDED may miscorrect.
  local function void random_injection(int unsigned vrfs[$]);
    kl_tb_memory_e kinds[$];
    kl_tb_memory_e memory;
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    kl_tb_word_t data;
    int unsigned bits;
    int unsigned unit;
    kinds = '{TB_DESCRIPTOR, TB_ROOT_FENCE, TB_ROOT_RUN, TB_DIRECT, TB_WALK_FENCE, TB_WALK_RUN,
              TB_WALK_LEAF, TB_ECMP_MEMBER, TB_ECMP_BOUNDARY, TB_NEXT_HOP};
    for (int unsigned attempt = 0; attempt < 8; attempt++) begin
      memory = kinds[kl_tb_random::below(kinds.size())];
      bits = kl_tb_random::chance(50) ? 2 : 1;
      if (!(kl_tb_random::chance(60) && find_word(vrfs, memory, -1, request, word, 300))) begin
        unit = 0;
        if (memory == TB_DIRECT) unit = kl_tb_random::below(NUM_DIRECT_ROOTS);
        if (memory inside {TB_WALK_FENCE, TB_WALK_RUN, TB_WALK_LEAF})
          unit = kl_tb_random::range(1, 2);
        word = tb_word_ref(memory, unit, kl_tb_random::below(tb_lines(memory)),
                           kl_tb_random::below(tb_words(memory)));
      end
      if (env.image.stored_state(word, data) != 0) begin
        kl_tb_coverage::hit("ecc.random.stacked_skipped");
        continue;
      end
      inject(word, bits);
      return;
    end
  endfunction

  virtual task body();
    int unsigned vrfs[$];
    kl_tb_memory_e kinds[$];
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    int unsigned punts;
    string reason;

    env.write_ok(REG_CONTROL, 0);
    compact_vrfs(500, 2, 6);
    compact_vrfs(502, 1, 40);
    vrfs = '{500, 501, 502};
    foreach (vrfs[i]) load_routes(vrfs[i], vrfs[i] == 502 ? 150 : 200);

    // exact counts, lookups alone
    kinds = '{TB_DESCRIPTOR, TB_ROOT_FENCE, TB_ROOT_RUN, TB_WALK_FENCE, TB_WALK_RUN, TB_WALK_LEAF,
              TB_ECMP_MEMBER, TB_ECMP_BOUNDARY, TB_NEXT_HOP};
    foreach (kinds[i]) begin
      exact(kinds[i], 1, vrfs);
      exact(kinds[i], 2, vrfs);
    end
    kl_tb_report::note($sformatf("exact ECC counts checked in %0d cases", exact_runs));

    // random injections under churn, full-rate lookups and the scrubber
    clear_ecc_counters();
    env.write_ok(REG_CONTROL, 1);
    punts = env.model.ecc_punts;
    start_traffic(vrfs, 100, 100);
    for (int unsigned i = 0; i < 500; i++) begin
      random_change(vrfs[kl_tb_random::below(vrfs.size())], 4, 0, 50);
      if (i % 5 == 0) random_injection(vrfs);
      if (kl_tb_random::chance(5)) env.wait_cycles(kl_tb_random::range(1, 300));
    end
    env.commands.wait_idle();
    env.wait_cycles(200);
    stop_traffic();
    read_ecc(corrected, uncorrectable, last);
    kl_tb_report::note($sformatf(
                       "random injection: %0d lookup punts, ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, ECC_LAST %08h",
                       env.model.ecc_punts - punts, corrected,
                       uncorrectable, last));
    kl_tb_report::note($sformatf(
                       "lookup reads with a corrected word %0d, with an uncorrectable word %0d, with errors only in unused words %0d",
                       env.model.reads_corrected, env.model.reads_uncorrectable,
                       env.model.reads_unused_error));
    if (env.model.ecc_punts > punts) kl_tb_coverage::hit("ecc.random.punt");
    check_lookup_ecc("random injection");
    if (uncorrectable < env.model.reads_uncorrectable)
      kl_tb_report::fail($sformatf("ECC_UNCORRECTABLE %0d below the %0d lookup reads that used an uncorrectable word",
                                   uncorrectable, env.model.reads_uncorrectable));
    if (corrected < env.model.reads_corrected)
      kl_tb_report::fail($sformatf("ECC_CORRECTED %0d below the %0d lookup reads that used a corrected word",
                                   corrected, env.model.reads_corrected));
    if (uncorrectable > 0) begin
      reason = check_last(last);
      if (reason != "") kl_tb_report::fail(reason);
    end
  endtask

endclass

// an uncorrectable word in a stage-1 node that a route change replaces
class kl_tb_test_ecc_replace_line extends kl_tb_error_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
  endfunction

  virtual task body();
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    kl_tb_raw_t bad;
    kl_tb_word_t data;
    bit [ADDR_W-1:0] base;
    int unsigned punts;
    int unsigned changes;
    int unsigned vrfs[$];
    bit reused;

    configure_vrf(520, ACTION_DROP);
    compact_vrfs(521, 2, 24);
    base = ipv4(10, 20, 0, 0);
    for (int unsigned i = 0; i < 6; i++) add(520, base | ipv4(0, 0, 2 * i, 0), 24, 17'(100 + i));
    env.commands.wait_idle();
    if (!find_word('{520}, TB_WALK_RUN, 1, request, word))
      kl_tb_report::fail("no lookup of VRF 520 reads a stage 1 run line");
    kl_tb_report::note($sformatf("stage 1 run line %0d word %0d of %s made uncorrectable",
                                 word.line, word.word, request.show()));
    start_traffic('{520, 521, 522}, 100, 100);
    inject(word, 2);
    bad = env.image.stored_codeword(word);
    punts = env.model.ecc_punts;
    push_request(request, 3);
    wait_directed();
    if (env.model.ecc_punts < punts + 3)
      kl_tb_report::fail($sformatf("%0d of 3 lookups through the uncorrectable word punted",
                                   env.model.ecc_punts - punts));

    // the replacement: a new /24 in the same cluster
    add(520, base | ipv4(0, 0, 40, 0), 24, 17'(120), 1);
    env.wait_cycles(LOOKUP_LATENCY + 100);
    if (!walk_clean(request))
      kl_tb_report::fail($sformatf("%s still reads an uncorrectable word after the replacement",
                                   request.show()));
    punts = env.model.ecc_punts;
    push_request(request, 3);
    probe(520, base, 16, 40);
    wait_directed();
    if (env.model.ecc_punts != punts)
      kl_tb_report::fail($sformatf("%0d lookups of the replaced node punted after its publication",
                                   env.model.ecc_punts - punts));

    // churn until the old line is written again, then its word must read clean
    vrfs = '{521, 522};
    reused = 0;
    for (changes = 0; changes < 3000 && !reused; changes++) begin
      random_change(vrfs[kl_tb_random::below(2)], 0, 0, 60);
      if (changes % 10 == 9 && env.image.stored_codeword(word) != bad) reused = 1;
    end
    env.commands.wait_idle();
    if (!reused && env.image.stored_codeword(word) != bad) reused = 1;
    stop_traffic();
    if (!reused) begin
      kl_tb_report::fail($sformatf(
                         "stage 1 run line %0d word %0d not written again within %0d changes, so its reuse was not checked",
                         word.line, word.word, changes));
    end else begin
      kl_tb_report::note($sformatf("old line written again after %0d changes", changes));
      if (env.image.stored_state(word, data) != 0)
        kl_tb_report::fail($sformatf("stage 1 run line %0d word %0d written again but not clean",
                                     word.line, word.word));
      kl_tb_coverage::hit("ecc.replaced_line_reused");
    end
  endtask

endclass

// an ancestor copy that reads an uncorrectable word must rebuild the node from its record
class kl_tb_test_ecc_ancestor_copy extends kl_tb_error_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
  endfunction

  virtual task body();
    kl_tb_lookup_request request;
    kl_tb_lookup_request probe_request;
    kl_tb_word_ref_t word;
    bit [ADDR_W-1:0] base;
    int unsigned found;

    configure_vrf(530, ACTION_PUNT);
    base = ipv4(10, 30, 0, 0);
    for (int unsigned i = 0; i < 5; i++) add(530, base | ipv4(0, 0, 3 * i, 0), 24, 17'(200 + i));
    add(530, base | ipv4(0, 0, 3, 128), 25, 17'(210));
    add(530, base | ipv4(0, 0, 3, 16), 28, 17'(211));
    env.commands.wait_idle();

    // the stage 1 word of the path to the stage 2 node
    request = new();
    request.vrf = 530;
    request.family = FAMILY_IPV4;
    request.address = base | ipv4(0, 0, 3, 200);
    request.hash = 16'h5a5a;
    void'(env.walker.lookup(request.vrf, request.family, request.address, request.hash));
    found = 0;
    foreach (env.walker.used[i]) begin
      if (env.walker.used[i].memory == 4'(TB_WALK_RUN) && env.walker.used[i].unit == 1) begin
        word = env.walker.used[i];
        found++;
      end
    end
    if (found == 0) kl_tb_report::fail("the walk to 10.30.3.200 reads no stage 1 run line");
    foreach (env.walker.used[i]) begin
      // the word that holds the child entry: the last stage 1 word the walk used
      if (env.walker.used[i].memory == 4'(TB_WALK_RUN) && env.walker.used[i].unit == 1)
        word = env.walker.used[i];
    end
    start_traffic('{530}, 100, 100);
    inject(word, 2);
    push_request(request, 3);
    wait_directed();

    // a change below: stage 2 is rebuilt and stage 1 is copied over the bad word
    add(530, base | ipv4(0, 0, 3, 64), 26, 17'(212), 1);
    env.wait_cycles(LOOKUP_LATENCY + 100);
    for (int unsigned i = 0; i < 64; i++) begin
      probe_request = new();
      probe_request.vrf = 530;
      probe_request.family = FAMILY_IPV4;
      probe_request.address = base | (kl_tb_random::bits128() & ~tb_mask(16));
      probe_request.hash = 0;
      if (!walk_clean(probe_request)) begin
        kl_tb_report::fail($sformatf(
                           "%s reads an uncorrectable word after the ancestor copy: the stage 1 node was not rebuilt from its record",
                           probe_request.show()));
        break;
      end
    end
    probe(530, base, 16, 60);
    push_request(request, 3);
    wait_directed();
    stop_traffic();
    kl_tb_coverage::hit("ecc.ancestor_copy");
  endtask

endclass

// member replacement, and a weight write, over uncorrectable words of the group line
class kl_tb_test_ecc_ecmp_replace extends kl_tb_error_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
  endfunction

  // an eight-member group with equal weights
  local function void even_group(int unsigned group, int unsigned first_next_hop);
    kl_tb_ecmp_group value;
    value = new();
    value.last_member = 7;
    foreach (value.boundary[i]) value.boundary[i] = i < 7 ? 8'(32 * (i + 1)) : 8'hff;
    foreach (value.next_hop[m]) value.next_hop[m] = NEXT_HOP_W'(first_next_hop + m);
    env.write_group(group, value);
  endfunction

  // a hash whose fold picks the member of an even group
  static function bit [HASH_W-1:0] hash_for(int unsigned member);
    return {8'h00, 8'(32 * member + 5)};
  endfunction

  local function void expect_word(kl_tb_memory_e memory, int unsigned line, int unsigned word,
                                  int unsigned state, string what, int value = -1);
    kl_tb_word_t data;
    int unsigned got;
    got = env.image.stored_state(tb_word_ref(memory, 0, line, word), data);
    if (got != state)
      kl_tb_report::fail($sformatf("%s: %s line %0d word %0d decodes %0d, expected %0d", what,
                                   memory.name(), line, word, got, state));
    else if (value >= 0 && data != kl_tb_word_t'(value))
      kl_tb_report::fail($sformatf("%s: %s line %0d word %0d holds %0h, expected %0h", what,
                                   memory.name(), line, word, data, value));
  endfunction

  local task lookups(int unsigned group_route, int unsigned members);
    for (int unsigned m = 0; m < members; m++)
      for (int unsigned i = 0; i < 3; i++)
        env.lookup.push(540, FAMILY_IPV4, ipv4(20, group_route, 1, i), hash_for(m));
    wait_directed();
  endtask

  virtual task body();
    bit [7:0] boundary[63];
    configure_vrf(540, ACTION_DROP);
    next_hops(3000, 3100);
    for (int unsigned g = 100; g < 103; g++) begin
      even_group(g, 3000 + 20 * (g - 100));
      add(540, ipv4(20, g - 100, 0, 0), 16, {1'b1, 16'(g)});
    end
    env.commands.wait_idle();
    start_traffic('{540}, 100, 100);

    // member 2 uncorrectable, member 5 replaced: 2 stays uncorrectable, 5 is clean and new
    inject(tb_word_ref(TB_ECMP_MEMBER, 0, 100, 2), 2);
    send(member_command(100, 5, 3090), 1);
    expect_word(TB_ECMP_MEMBER, 100, 2, 2, "member replace over an uncorrectable member");
    expect_word(TB_ECMP_MEMBER, 100, 5, 0, "replaced member", 3090);
    for (int unsigned m = 0; m < 8; m++)
      if (m != 2 && m != 5) expect_word(TB_ECMP_MEMBER, 100, m, 0, "untouched member", 3000 + m);
    lookups(0, 8);

    // the bad member itself replaced: clean again
    send(member_command(100, 2, 3091), 1);
    expect_word(TB_ECMP_MEMBER, 100, 2, 0, "replaced uncorrectable member", 3091);
    lookups(0, 8);

    // an uncorrectable boundary word under a member replacement stays uncorrectable
    inject(tb_word_ref(TB_ECMP_BOUNDARY, 0, 101, 0), 2);
    send(member_command(101, 1, 3092), 1);
    expect_word(TB_ECMP_BOUNDARY, 101, 0, 2, "member replace over an uncorrectable boundary word");
    expect_word(TB_ECMP_MEMBER, 101, 1, 0, "replaced member", 3092);
    lookups(1, 8);

    // a weight write over an uncorrectable member keeps it uncorrectable, boundaries new
    inject(tb_word_ref(TB_ECMP_MEMBER, 0, 102, 6), 2);
    random_boundaries(7, boundary);
    write_weights(102, 7, boundary, 1);
    expect_word(TB_ECMP_MEMBER, 102, 6, 2, "weight write over an uncorrectable member");
    for (int unsigned w = 0; w < ECMP_BOUNDARY_WORDS; w++)
      expect_word(TB_ECMP_BOUNDARY, 102, w, 0, "boundary word after a weight write");
    lookups(2, 8);
    stop_traffic();
    kl_tb_coverage::hit("ecc.ecmp_replace");
  endtask

endclass

// descriptors are written from the publisher's copy, never from a bad RAM word
class kl_tb_test_ecc_descriptor_rewrite extends kl_tb_error_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
  endfunction

  local function kl_tb_word_ref_t descriptor_word(int unsigned bank_index, bit family);
    return tb_word_ref(TB_DESCRIPTOR, 0, kl_tb_image::descriptor_line(bank_index, 550, family), 0);
  endfunction

  local function void expect_clean(kl_tb_word_ref_t word, string what);
    kl_tb_word_t data;
    if (env.image.stored_state(word, data) != 0)
      kl_tb_report::fail($sformatf("%s: descriptor line %0d still uncorrectable", what, word.line));
  endfunction

  virtual task body();
    kl_tb_word_ref_t active;
    kl_tb_word_ref_t pending;
    kl_tb_lookup_request request;
    int unsigned punts;
    int unsigned bank_index;

    configure_vrf(550, ACTION_DROP);
    add(550, ipv4(30, 0, 0, 0), 8, 17'(300));
    add(550, ipv4(30, 1, 0, 0), 16, 17'(301));
    add(550, ipv4(30, 1, 2, 0), 24, 17'(302));
    env.commands.wait_idle();
    start_traffic('{550}, 100, 100);

    // the active IPv4 descriptor uncorrectable: lookups punt
    bank_index = env.image.backdoor.bank(550);
    active = descriptor_word(bank_index, FAMILY_IPV4);
    pending = descriptor_word(1 - bank_index, FAMILY_IPV4);
    inject(active, 2);
    request = new();
    request.vrf = 550;
    request.family = FAMILY_IPV4;
    request.address = ipv4(30, 1, 2, 3);
    request.hash = 0;
    punts = env.model.ecc_punts;
    push_request(request, 3);
    wait_directed();
    if (env.model.ecc_punts < punts + 3) kl_tb_report::fail("lookups through a bad descriptor did not punt");

    // a root-level change flips to the other bank, written from the copy
    add(550, ipv4(31, 0, 0, 0), 12, 17'(303), 1);
    env.wait_cycles(LOOKUP_LATENCY + 50);
    if (env.image.backdoor.bank(550) == bank_index) kl_tb_report::fail("VRF 550 did not flip");
    expect_clean(pending, "descriptor published after the change");
    punts = env.model.ecc_punts;
    push_request(request, 3);
    probe(550, ipv4(31, 0, 0, 0), 12, 10);
    wait_directed();
    if (env.model.ecc_punts != punts) kl_tb_report::fail("lookups punted after the descriptor was republished");

    // the bad word is now in the pending bank, which the next change writes before its flip
    add(550, ipv4(32, 0, 0, 0), 12, 17'(304), 1);
    env.wait_cycles(LOOKUP_LATENCY + 50);
    expect_clean(active, "old descriptor after the next change");
    expect_clean(descriptor_word(bank_index, FAMILY_IPV6), "IPv6 descriptor after the next change");

    // a bad word in the pending bank is overwritten before the flip
    bank_index = env.image.backdoor.bank(550);
    pending = descriptor_word(1 - bank_index, FAMILY_IPV4);
    inject(pending, 2);
    add(550, ipv4(33, 0, 0, 0), 12, 17'(305), 1);
    env.wait_cycles(LOOKUP_LATENCY + 50);
    expect_clean(pending, "pending descriptor after the change");
    punts = env.model.ecc_punts;
    probe(550, ipv4(30, 1, 0, 0), 16, 20);
    wait_directed();
    if (env.model.ecc_punts != punts) kl_tb_report::fail("lookups punted after the pending descriptor was rewritten");
    stop_traffic();
    kl_tb_coverage::hit("ecc.descriptor_rewrite");
  endtask

endclass

// an uncorrectable command FIFO entry fails its command with ECC and leaves the others alone
class kl_tb_test_ecc_command_fifo extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  local function kl_tb_command route(int unsigned index, bit [ADDR_W-1:0] address,
                                     int unsigned length, int unsigned next_hop);
    kl_tb_command command;
    command = new();
    command.opcode = OP_ROUTE_ADD;
    command.vrf = 560;
    command.family = FAMILY_IPV4;
    command.length = length;
    command.address = address;
    command.result = 17'(next_hop);
    return command;
  endfunction

  // Commands are pushed during the initialization pass, which holds them in the FIFO, so the
  // errors reach the entries before the dispatcher reads them.
  virtual task run();
    kl_tb_command commands[$];
    kl_tb_command command;
    kl_tb_route_table expected;
    bit [31:0] value;
    bit [31:0] word0;
    bit [31:0] word1;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    bit [1:0] response;
    bit [3:0] status;
    int unsigned vrfs[$];

    env.start();
    env.reset(8);
    env.write_ok(REG_RECORD_BASE_LO, 32'h0004_0000);
    env.write_ok(REG_RECORD_BASE_HI, 32'h0000_0021);
    command = new();
    command.opcode = OP_VRF_CONFIGURE;
    command.vrf = 560;
    command.family = FAMILY_IPV4;
    command.operand_lo = {26'd0, 2'(ACTION_DROP), 2'd0, 1'b0, 1'b1};
    commands.push_back(command);
    commands.push_back(route(1, ipv4(10, 0, 0, 0), 8, 5));
    commands.push_back(route(2, ipv4(11, 0, 0, 0), 8, 6));
    commands.push_back(route(3, ipv4(12, 0, 0, 0), 8, 7));
    commands.push_back(route(4, ipv4(13, 1, 0, 0), 16, 8));
    commands.push_back(route(5, ipv4(13, 1, 2, 0), 24, 9));
    foreach (commands[i]) begin
      commands[i].encode();
      commands[i].retag(16'(16'h700 + i));
      foreach (commands[i].words[w]) env.write_ok(REG_CMD_WORD0 + 12'(4 * w), commands[i].words[w]);
      env.write_ok(REG_CMD_PUSH, 0);
    end
    env.read_ok(REG_STATUS, value);
    if (value[0]) kl_tb_report::fail("initialization ended before the errors could be injected");

    // entry 2 uncorrectable in its result word, entry 3 with a single-bit error in word 0
    env.image.inject(tb_word_ref(TB_COMMAND, 0, 2, 1), 2);
    env.image.inject(tb_word_ref(TB_COMMAND, 0, 3, 0), 1);
    env.wait_init();

    do begin
      env.wait_cycles(200);
      env.read_ok(REG_CPL_COUNT, value);
    end while (value < commands.size() && env.cycle < 400000);
    if (value != commands.size())
      kl_tb_report::fail($sformatf("%0d completions for %0d commands", value, commands.size()));
    for (int unsigned i = 0; i < value; i++) begin
      env.read_ok(REG_CPL_WORD0, word0);
      env.read_ok(REG_CPL_WORD1, word1);
      env.csr_write(REG_CPL_POP, 0, response);
      status = word0[23:20];
      if (word0[15:0] == 16'h702 || status == STATUS_ECC) begin
        if (status != STATUS_ECC)
          kl_tb_report::fail($sformatf("completion %08h of the uncorrectable entry, status %0d",
                                       word0, status));
      end else if (status != STATUS_OK) begin
        kl_tb_report::fail($sformatf("completion %08h: status %0d, expected OK", word0, status));
      end
    end
    env.read_ok(REG_CMD_FAILED, value);
    if (value != 1) kl_tb_report::fail($sformatf("CMD_FAILED %0d, expected 1", value));
    read_counters(corrected, uncorrectable, last);
    if (uncorrectable == 0 || last != {8'(MEM_COMMAND), 24'd2})
      kl_tb_report::fail($sformatf("ECC_UNCORRECTABLE %0d, ECC_LAST %08h after an error in command FIFO entry 2",
                                   uncorrectable, last));
    if (corrected == 0) kl_tb_report::fail("ECC_CORRECTED zero after a single-bit error in entry 3");

    // the table holds every command but the failed one
    next_hops(5, 9);
    expected = new();
    expected.enabled = 1;
    expected.miss_action = ACTION_DROP;
    expected.add(FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), 5);
    expected.add(FAMILY_IPV4, 8, ipv4(12, 0, 0, 0), 7);
    expected.add(FAMILY_IPV4, 16, ipv4(13, 1, 0, 0), 8);
    expected.add(FAMILY_IPV4, 24, ipv4(13, 1, 2, 0), 9);
    env.model.publish(560, expected, env.cycle, env.cycle);
    expected.add(FAMILY_IPV4, 8, ipv4(11, 0, 0, 0), 6);
    env.lookup.generator.refresh(560, expected);
    vrfs = '{560};
    random_lookups(vrfs, 2000, 100, 100);
    for (int unsigned i = 0; i < 20; i++)
      env.lookup.push(560, FAMILY_IPV4, ipv4(11, i, i, i), 16'(i));
    env.wait_lookups_done();
    kl_tb_coverage::hit("ecc.command_fifo");
    finish();
  endtask

  local task read_counters(output bit [31:0] corrected, output bit [31:0] uncorrectable,
                           output bit [31:0] last);
    env.read_ok(REG_ECC_CORRECTED, corrected);
    env.read_ok(REG_ECC_UNCORRECTABLE, uncorrectable);
    env.read_ok(REG_ECC_LAST, last);
  endtask

  virtual task body();
  endtask

endclass

// Update traffic loses no write slot to the scrubber: the same changes, lookups and host-memory
// latencies, run once with the scrubber off and once with it on from the same reset state, must
// request, take and use the same write slots and complete at the same edges. Single-bit errors in
// lines of the lanes that IPv4 changes write give the scrubber write-backs to make.
class kl_tb_test_scrub_slots extends kl_tb_command_test;

  localparam int unsigned CHANGES = 150;
  localparam int unsigned SPACING = 1440;
  // the random generator is reseeded this many edges after the reset, past the initialization
  // pass and its STATUS polls, so that both runs start from the same state at the same slot
  localparam longint SETTLE = longint'(TB_INIT_CYCLES) + 4096;

  longint completions[2][$];
  longint traces[2][$];
  int unsigned writebacks;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
  endfunction

  // One bit of word 0 in every line of walk fences 1 and 2, leaves 1 and 4, runs of stage 3 and root
  // fences, and in the first 16K entries of direct root 0, which the scrubber reaches in slot 2
  // throughout the run. A write-back in slot 2 is taken in the cycle that takes a flip ahead of the
  // descriptor slot.
  local function void inject_lines();
    for (int unsigned line = 0; line < TB_ROOT_FENCE_LINES; line++)
      env.image.inject(tb_word_ref(TB_ROOT_FENCE, 0, line, 0), 1);
    for (int unsigned line = 0; line < 16384; line++)
      env.image.inject(tb_word_ref(TB_DIRECT, 0, line, 0), 1);
    for (int unsigned line = 0; line < TB_STAGE_FENCE_LINES; line++) begin
      env.image.inject(tb_word_ref(TB_WALK_FENCE, 1, line, 0), 1);
      env.image.inject(tb_word_ref(TB_WALK_FENCE, 2, line, 0), 1);
    end
    for (int unsigned line = 0; line < TB_STAGE_LEAF_LINES; line++) begin
      env.image.inject(tb_word_ref(TB_WALK_LEAF, 1, line, 0), 1);
      env.image.inject(tb_word_ref(TB_WALK_LEAF, 4, line, 0), 1);
    end
    for (int unsigned line = 0; line < TB_STAGE_RUN_LINES; line++)
      env.image.inject(tb_word_ref(TB_WALK_RUN, 3, line, 0), 1);
  endfunction

  local function string show_entry(longint entry);
    int unsigned kind;
    kind = int'((entry >> 17) & 15);
    if (kind == 2) return $sformatf("flip at cycle %0d", entry >> 21);
    if (kind == 1)
      return $sformatf("slot of port %0d at cycle %0d (lane %0d, members %02h)", entry & 31,
                       entry >> 21, (entry >> 13) & 15, (entry >> 5) & 255);
    return $sformatf("request of port %0d at cycle %0d %s", (entry >> 13) & 15, entry >> 21,
                     (entry & 1) ? "taken" : "refused");
  endfunction

  local task phase(int unsigned index, int unsigned seed);
    longint start;
    kl_tb_command sent[$];
    kl_tb_command command;
    bit [ADDR_W-1:0] address;
    int unsigned length;
    env.reset(8);
    env.write_ok(REG_CONTROL, 32'(index));
    env.wait_init();
    if (env.cycle > env.reset_release + SETTLE)
      kl_tb_report::fail($sformatf("initialization ended %0d edges after the reset, past the %0d allowed",
                                   env.cycle - env.reset_release, SETTLE));
    while (env.cycle < env.reset_release + SETTLE) env.wait_cycles(1);
    kl_tb_random::seed(seed);
    inject_lines();
    start = env.cycle;
    env.image.backdoor.slot_trace.delete();
    env.image.backdoor.slot_trace_cycle = 0;
    env.image.backdoor.slot_trace_on = 1;
    env.image.backdoor.scrub_writebacks = 0;
    pools.delete();
    known.delete();
    env.lookup.generator.keys.delete();
    env.commands.next_tag = 16'h0100;
    env.commands.pushed = 0;
    env.commands.failed = 0;
    env.write_ok(REG_RECORD_BASE_LO, 32'h0010_0000);
    env.write_ok(REG_RECORD_BASE_HI, 32'h0000_0042);
    env.write_ok(REG_IRQ_ENABLE, 32'h1);
    next_hops(1, 2000);
    compact_vrfs(700, 3, 16);
    start_traffic('{700, 701, 702}, 100, 100);
    for (int unsigned i = 0; i < CHANGES; i++) begin
      while (env.cycle < start + longint'(2000 + i * SPACING)) env.wait_cycles(1);
      random_prefix(700 + i % 3, address, length);
      if (length < 17) length = 24;
      address &= tb_mask(length);
      command = route_command(present(700 + i % 3, address, length) ? OP_ROUTE_DELETE : OP_ROUTE_ADD,
                              700 + i % 3, address, length, routes.result());
      send(command);
      sent.push_back(command);
    end
    env.commands.wait_idle();
    stop_traffic();
    env.image.backdoor.slot_trace_on = 0;
    traces[index] = env.image.backdoor.slot_trace;
    if (index == 1) writebacks = env.image.backdoor.scrub_writebacks;
    foreach (sent[i]) completions[index].push_back(sent[i].completed - start);
    kl_tb_report::note($sformatf(
                       "scrubber %s: %0d changes, last completion %0d cycles after the start, %0d update-port events, start %0d edges after the reset",
                       index ? "on" : "off", sent.size(), sent[$].completed - start,
                       traces[index].size(), start - env.reset_release));
  endtask

  virtual task body();
    int unsigned seed;
    int unsigned differ;
    seed = kl_tb_random::next();
    phase(0, seed);
    phase(1, seed);

    // every request of an update port is taken, and every slot used, in the same cycle
    for (int unsigned i = 0; i < traces[0].size() && i < traces[1].size(); i++) begin
      if (traces[0][i] == traces[1][i]) continue;
      kl_tb_report::fail($sformatf("write slots differ from entry %0d: %s with the scrubber off, %s with it on",
                                   i, show_entry(traces[0][i]), show_entry(traces[1][i])));
      break;
    end
    if (traces[0].size() != traces[1].size())
      kl_tb_report::fail($sformatf("%0d update-port events with the scrubber off and %0d with it on",
                                   traces[0].size(), traces[1].size()));
    if (writebacks == 0) kl_tb_report::fail("the scrubber wrote nothing back");
    kl_tb_report::note($sformatf("%0d scrubber write-backs issued with the scrubber on", writebacks));

    differ = 0;
    foreach (completions[0][i]) begin
      if (completions[0][i] == completions[1][i]) continue;
      if (differ == 0)
        kl_tb_report::fail($sformatf(
                           "change %0d completed %0d cycles after the start with the scrubber off and %0d with it on",
                           i, completions[0][i], completions[1][i]));
      differ++;
    end
    kl_tb_report::note($sformatf("%0d of %0d completions moved when the scrubber ran", differ,
                                 completions[0].size()));
    kl_tb_coverage::hit("scrub.slots");
  endtask

endclass

// the length of a scrubber pass with one route change every 1,440 cycles (250,000 per second at
// 360 MHz), against the figure of the specification
class kl_tb_test_scrub_pass_churn extends kl_tb_command_test;

  localparam int unsigned FRAME = 16;
  localparam int unsigned SPACING = 1440;
  localparam int unsigned CLOCK_MHZ = 360;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
  endfunction

  // The scrubber is held off through the initialization pass, so the measured pass starts at line 0
  // of every memory when it is enabled.
  virtual task run();
    env.watchdog = 12_000_000;
    env.start();
    env.reset(8);
    env.write_ok(REG_CONTROL, 0);
    env.wait_init();
    setup();
    body();
    env.commands.wait_idle();
    env.wait_lookups_done();
    closing_checks();
    kl_tb_report::note(env.commands.figures());
    finish();
  endtask

  virtual task body();
    int unsigned passes;
    int unsigned changes;
    int unsigned lines;
    longint next_change;
    longint allowance;
    int unsigned vrfs[$];
    compact_vrfs(710, 4, 24);
    vrfs = '{710, 711, 712, 713};
    for (int unsigned i = 0; i < 200; i++) random_change(vrfs[i % 4], 0, 0, 90);
    env.commands.wait_idle();

    // a trickle of lookups keeps the run short; the scrubber uses write slots only
    start_traffic(vrfs, 2, 100);
    passes = env.image.backdoor.scrub_passes;
    env.write_ok(REG_CONTROL, 1);
    next_change = env.cycle;
    changes = 0;
    while (env.image.backdoor.scrub_passes == passes) begin
      if (env.cycle >= next_change) begin
        random_change(vrfs[changes % 4], 0, 0, 50);
        changes++;
        next_change += SPACING;
      end
      env.wait_cycles(16);
    end
    env.commands.wait_idle();
    stop_traffic();

    // pass in frames against the specification's stretch for u = 2 slots of cycle 2 per change
    lines = kl_tb_test_scrub_correct::slowest_slot_lines();
    allowance = longint'(FRAME) * ((longint'(lines) * 90 + 87) / 88);
    kl_tb_report::note($sformatf(
                       "scrub pass under %0d changes at one per %0d cycles: %0d cycles (%0d.%03d ms at %0d MHz); %0d lines in the slowest slot, %0d cycles with no changes, %0d with the specification's allowance of 2 slots per change",
                       changes, SPACING, env.image.backdoor.scrub_pass_cycles,
                       env.image.backdoor.scrub_pass_cycles / (CLOCK_MHZ * 1000),
                       (env.image.backdoor.scrub_pass_cycles % (CLOCK_MHZ * 1000)) / CLOCK_MHZ,
                       CLOCK_MHZ, lines, FRAME * lines, allowance));
    if (longint'(env.image.backdoor.scrub_pass_cycles) > allowance)
      kl_tb_report::fail($sformatf("scrub pass of %0d cycles, above the %0d of the specification's allowance",
                                   env.image.backdoor.scrub_pass_cycles, allowance));
    kl_tb_coverage::hit("scrub.pass_churn");
  endtask

endclass
