// Random single- and double-bit errors in every lookup memory, build B's host-route ways included,
// under full-rate lookups of both families and new table versions. The tables come from the
// testbench's compiler, so the image knows every stored word. The scrubber stays off, because its
// write-back is dropped only after a write through a slot port, and a backdoor write of a new
// version in between would be undone.
class kl_tb_test_ecc_random_deep extends kl_tb_test_ipv6_deep;

  kl_tb_word_ref_t doubles[$];
  bit ever_bad[bit [31:0]];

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
    if (corrected < env.model.reads_corrected)
      kl_tb_report::fail($sformatf(
                         "%s: ECC_CORRECTED %0d below the %0d lookup reads that used a corrected word",
                         phase,
                         corrected,
                         env.model.reads_corrected
                         ));
    if (uncorrectable < env.model.reads_uncorrectable)
      kl_tb_report::fail($sformatf(
                         "%s: ECC_UNCORRECTABLE %0d below the %0d lookup reads that used an uncorrectable word",
                         phase,
                         uncorrectable,
                         env.model.reads_uncorrectable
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

  local task clear_counts();
    env.write_ok(REG_ECC_CORRECTED, 0);
    env.write_ok(REG_ECC_UNCORRECTABLE, 0);
    env.model.clear_reads();
  endtask

  virtual task body();
    int unsigned punts;
    if (host_ways()) required.push_back("ecc.punt.TB_HOST_WAY");
    env.write_ok(REG_CONTROL, 0);
    deep_tables();
    env.lookup.generator.vrfs = '{DEEP_VRF, DIRECT_VRF};
    env.lookup.generator.ipv6_percent = 50;
    clear_counts();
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

    // lookups alone over the errors that are left
    while (doubles.size() > 2) random_repair();
    clear_counts();
    punts = env.model.ecc_punts;
    random_lookups('{DEEP_VRF, DIRECT_VRF}, 3000, 100, 100);
    read_counts("lookups alone", punts);
    if (env.model.ecc_punts > punts) kl_tb_coverage::hit("ecc.random.punt");
  endtask

endclass
