// single-bit errors corrected by the scrubber under full-rate lookups, an uncorrectable word left
// as it is, and the length of a pass
class kl_tb_test_scrub_correct extends kl_tb_test;

  localparam int unsigned FRAME = 16;
  localparam int unsigned CLOCK_MHZ = 360;
  localparam int unsigned FULL_RATE_CYCLES = 200_000;

  kl_tb_word_ref_t singles[$];
  kl_tb_lookup_request single_requests[$];
  kl_tb_word_ref_t double_word;
  kl_tb_lookup_request double_request;
  kl_tb_raw_t double_raw;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  // The scrubber is stopped before the initialization pass ends, so its first pass starts at the
  // first line of every memory once it is enabled.
  virtual task run();
    env.watchdog = 12_000_000;
    env.start();
    env.reset(8);
    env.write_ok(REG_CONTROL, 0);
    env.wait_init();
    body();
    env.wait_lookups_done();
    finish();
  endtask

  // write-slot cycle of each memory, from the slot offsets of the specification
  static function int unsigned slot_of(int unsigned offset);
    return (15 + offset) % FRAME;
  endfunction

  // lines that the slowest write slot serves at the testbench's sizes
  static function int unsigned slowest_slot_lines();
    int unsigned lines[FRAME];
    int unsigned longest;
    foreach (lines[s]) lines[s] = 0;
    lines[slot_of(1)] += 2 * NUM_DESCRIPTORS;
    lines[slot_of(3)] += TB_ROOT_FENCE_LINES + NUM_DIRECT_ROOTS * DIRECT_ENTRIES;
    lines[slot_of(5)] += TB_ROOT_RUN_LINES;
    for (int unsigned k = 1; k <= NUM_WALK_STAGES; k++) begin
      lines[slot_of(3+4*k)] += TB_STAGE_FENCE_LINES;
      lines[slot_of(5+4*k)] += TB_STAGE_RUN_LINES + TB_STAGE_LEAF_LINES;
    end
    lines[slot_of(39)] += NUM_ECMP_GROUPS;
    lines[slot_of(41)] += NUM_NEXT_HOPS;
    longest = 0;
    foreach (lines[s]) if (lines[s] > longest) longest = lines[s];
    return longest;
  endfunction

  // a lookup of the two VRFs whose path uses a word of the memory on a line not yet chosen
  local function bit find(kl_tb_memory_e memory, int unsigned unit,
                          output kl_tb_lookup_request request, output kl_tb_word_ref_t word);
    kl_tb_lookup_generator keys;
    keys = env.lookup.generator;
    keys.vrfs = '{80, 81};
    word = '0;
    for (int unsigned tries = 0; tries < 5000; tries++) begin
      request = keys.next();
      void'(env.walker.lookup(request.vrf, request.family, request.address, request.hash));
      foreach (env.walker.used[i]) begin
        kl_tb_word_ref_t used;
        used = env.walker.used[i];
        if (used.memory == 4'(memory) && used.unit == 4'(unit) && !line_taken(used)) begin
          word = used;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  local function bit line_taken(kl_tb_word_ref_t word);
    foreach (singles[i]) begin
      if (singles[i].memory == word.memory && singles[i].unit == word.unit &&
          singles[i].line == word.line)
        return 1;
    end
    return 0;
  endfunction

  local function kl_tb_raw_t raw(kl_tb_word_ref_t word);
    return env.image.read_raw(int'(word.memory), int'(word.unit), int'(word.line));
  endfunction

  // one stored codeword of a line
  local function kl_tb_raw_t codeword(kl_tb_word_ref_t word);
    int unsigned code_w;
    code_w = kl_tb_image::codeword_w(kl_tb_memory_e'(word.memory));
    return (raw(word) >> (word.word * code_w)) & ~(~kl_tb_raw_t'(0) << code_w);
  endfunction

  // the stored codeword against a fresh encoding of the testbench's copy
  local function bit word_clean(kl_tb_word_ref_t word);
    kl_tb_memory_e memory;
    int unsigned code_w;
    kl_tb_raw_t stored;
    kl_tb_word_t data;
    kl_tb_codeword_t good;
    memory = kl_tb_memory_e'(word.memory);
    code_w = kl_tb_image::codeword_w(memory);
    stored = raw(word) >> (word.word * code_w);
    data   = kl_tb_image::word_of(env.image.get(memory, word.unit, word.line), memory, word.word);
    good   = kl_tb_secded::encode(data, tb_word_w(memory));
    return (stored & ~(~kl_tb_raw_t'(0) << code_w)) == kl_tb_raw_t'(good);
  endfunction

  local function void add_single(kl_tb_word_ref_t word, kl_tb_lookup_request request);
    env.image.inject(word, 1);
    singles.push_back(word);
    single_requests.push_back(request);
  endfunction

  local function void setup_tables();
    bit [15:0] pool[$];
    next_hops(1, 500);
    random_groups(1, 8, 1, 500);
    routes.next_hop_high = 500;
    routes.group_high = 8;
    routes.group_percent = 20;
    env.compiler.random_formats = 1;
    configure(80, 1);
    kl_tb_route_generator::make_pool(24, pool);
    routes.ipv4_routes(route_set(80), 400, pool);
    for (int unsigned i = 0; i < 40; i++) route(80, ipv4(50, 2 * i, 0, 0), 16, routes.result());
    for (int unsigned i = 0; i < 8; i++) route(80, ipv4(60, i, 3, 0), 24, routes.result());
    configure(81, 1, ACTION_DROP, 1, 2);
    pool.delete();
    routes.ipv4_routes(route_set(81), 300, pool);
  endfunction

  virtual task body();
    kl_tb_memory_e kinds[$];
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    kl_tb_lookup_request no_request;
    bit [31:0] value;
    int unsigned passes;
    int unsigned punts;
    int unsigned longest;
    int unsigned limit;

    setup_tables();
    publish(80);
    publish(81, 1);
    env.wait_cycles(10);

    // single-bit errors in words that lookups use, one line each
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
      int unsigned unit;
      unit = kinds[i] == TB_DIRECT ? 2 : (kinds[i] inside {TB_WALK_FENCE, TB_WALK_RUN});
      if (!find(kinds[i], unit, request, word)) begin
        kl_tb_report::fail($sformatf("no lookup uses %s %0d", kinds[i].name(), unit));
      end else begin
        add_single(word, request);
      end
    end

    // an uncorrectable word that lookups use, with a single-bit error in another word of its line
    if (!find(TB_WALK_RUN, 2, double_request, double_word)) begin
      kl_tb_report::fail("no lookup uses a stage 2 run line");
    end
    env.image.inject(double_word, 2);
    word = double_word;
    word.word = 7'((double_word.word + 1) % tb_words(TB_WALK_RUN));
    add_single(word, double_request);
    double_raw = codeword(double_word);

    // and in lines that no lookup reads
    no_request = null;
    add_single(tb_word_ref(TB_WALK_LEAF, 5, TB_STAGE_LEAF_LINES - 1, 3), no_request);
    add_single(tb_word_ref(TB_WALK_FENCE, 8, TB_STAGE_FENCE_LINES - 2, 0), no_request);
    add_single(tb_word_ref(TB_DIRECT, 3, DIRECT_ENTRIES - 1, 0), no_request);
    add_single(tb_word_ref(TB_NEXT_HOP, 0, NUM_NEXT_HOPS - 1, 0), no_request);
    add_single(tb_word_ref(TB_ECMP_MEMBER, 0, NUM_ECMP_GROUPS - 1, 63), no_request);

    env.write_ok(REG_ECC_CORRECTED, 0);
    env.write_ok(REG_ECC_UNCORRECTABLE, 0);
    env.write_ok(REG_IRQ_STATUS, 32'hf);

    // One pass, with full-rate lookups over its first 200,000 cycles and its last ones, and a
    // trickle in between to keep the run short.
    passes = env.image.backdoor.scrub_passes;
    start_traffic('{80, 81}, 100, 100);
    env.write_ok(REG_CONTROL, 1);
    env.wait_cycles(FULL_RATE_CYCLES);
    env.lookup.valid_percent = 1;
    while (env.image.backdoor.scrub_running_cycles < FRAME * slowest_slot_lines() - FULL_RATE_CYCLES &&
           env.image.backdoor.scrub_passes == passes) begin
      env.wait_cycles(4096);
    end
    env.lookup.valid_percent = 100;
    while (env.image.backdoor.scrub_passes == passes) env.wait_cycles(256);
    stop_traffic();

    longest = slowest_slot_lines();
    limit   = FRAME * (longest + singles.size() + 2);
    kl_tb_report::note($sformatf(
                       "scrub pass: %0d cycles (%0d.%03d ms at %0d MHz), %0d lines in the slowest write slot",
                       env.image.backdoor.scrub_pass_cycles,
                       env.image.backdoor.scrub_pass_cycles / (CLOCK_MHZ * 1000),
                       (env.image.backdoor.scrub_pass_cycles % (CLOCK_MHZ * 1000)) / CLOCK_MHZ,
                       CLOCK_MHZ,
                       longest
                       ));
    if (env.image.backdoor.scrub_pass_cycles + FRAME < FRAME * longest ||
        env.image.backdoor.scrub_pass_cycles > limit) begin
      kl_tb_report::fail($sformatf(
                         "scrub pass of %0d cycles, expected %0d to %0d",
                         env.image.backdoor.scrub_pass_cycles,
                         FRAME * longest - FRAME,
                         limit
                         ));
    end

    // every single-bit error corrected in the array, and counted
    foreach (singles[i]) begin
      kl_tb_memory_e memory;
      memory = kl_tb_memory_e'(singles[i].memory);
      if (!word_clean(singles[i])) begin
        kl_tb_report::fail($sformatf(
                           "%s %0d line %0d word %0d not corrected by the pass",
                           memory.name(),
                           singles[i].unit,
                           singles[i].line,
                           singles[i].word
                           ));
      end
      env.image.clear_error(singles[i]);
    end
    env.read_ok(REG_ECC_CORRECTED, value);
    if (value < singles.size()) begin
      kl_tb_report::fail(
          $sformatf("ECC_CORRECTED %0d after a pass over %0d corrected lines", value, singles.size()
          ));
    end
    kl_tb_report::note(
        $sformatf("ECC_CORRECTED %0d for %0d injected single-bit errors", value, singles.size()));

    // the uncorrectable word stays as it was and keeps punting
    if (codeword(double_word) != double_raw) kl_tb_report::fail("uncorrectable word rewritten");
    if (word_clean(double_word)) kl_tb_report::fail("uncorrectable word reads clean");
    env.read_ok(REG_ECC_UNCORRECTABLE, value);
    if (value == 0) kl_tb_report::fail("ECC_UNCORRECTABLE zero with an uncorrectable word");
    env.read_ok(REG_IRQ_STATUS, value);
    if (!value[1]) kl_tb_report::fail("IRQ_STATUS bit 1 clear with an uncorrectable word");

    // Lookups over the corrected words count nothing, the uncorrectable one still punts. The
    // injections are forgotten, so the walks see the words as the pass left them.
    clear_ecc_counters();
    punts = env.model.ecc_punts;
    foreach (single_requests[i]) begin
      if (single_requests[i] == null || single_requests[i] == double_request) continue;
      request = single_requests[i];
      env.lookup.push(request.vrf, request.family, request.address, request.hash);
    end
    for (int unsigned i = 0; i < 3; i++) begin
      env.lookup.push(double_request.vrf, double_request.family, double_request.address,
                      double_request.hash);
    end
    env.wait_lookups_done();
    env.wait_cycles(8);
    env.read_ok(REG_ECC_CORRECTED, value);
    if (value != 0) kl_tb_report::fail($sformatf("ECC_CORRECTED %0d after the pass", value));
    if (env.model.ecc_punts < punts + 3) begin
      kl_tb_report::fail("lookups through the uncorrectable word did not punt");
    end
    random_lookups('{80, 81}, 2000, 100, 100);
    check_lookup_ecc("lookups after the pass");
    kl_tb_coverage::hit("scrub.corrected");
  endtask

endclass
