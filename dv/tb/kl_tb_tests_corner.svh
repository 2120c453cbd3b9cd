// commits of several VRFs queued back to back, so their flips can meet in consecutive write slots
class kl_tb_test_txn_flip_every_slot extends kl_tb_ipv6_command_test;

  localparam int unsigned FIRST_VRF = 730;
  localparam int unsigned VRFS = 8;
  localparam int unsigned OPEN_MAX = 4;
  localparam int unsigned ROUNDS = 16;

  bit watching;
  bit bank[int unsigned];
  int unsigned flips_of[int unsigned];
  longint last_flip;
  longint shortest;
  int unsigned flips;
  int unsigned back_to_back;
  int unsigned recirculating_flips;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.TXN_BEGIN.OK",
        "cmd.TXN_COMMIT.OK",
        "flip.consecutive_write_slots",
        "flip.while_recirculating",
        "lookup.recirculated"
    };
  endfunction

  // bank-select flops of the test's VRFs
  local task watch_flips(int unsigned vrfs[$]);
    bit now_bank;
    bit recirculating;
    foreach (vrfs[i]) begin
      bank[vrfs[i]] = env.image.backdoor.bank(int'(vrfs[i]));
      flips_of[vrfs[i]] = 0;
    end
    last_flip = -1000;
    shortest  = -1;
    while (watching) begin
      env.wait_cycles(1);
      foreach (vrfs[i]) begin
        now_bank = env.image.backdoor.bank(int'(vrfs[i]));
        if (now_bank == bank[vrfs[i]]) continue;
        bank[vrfs[i]] = now_bank;
        flips++;
        flips_of[vrfs[i]]++;
        recirculating = 0;
        foreach (env.lookup.in_flight[k])
        if (env.lookup.in_flight[k].recirculated) recirculating = 1;
        if (recirculating) begin
          recirculating_flips++;
          kl_tb_coverage::hit("flip.while_recirculating");
        end
        if (shortest < 0 || env.cycle - last_flip < shortest) shortest = env.cycle - last_flip;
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
    int unsigned group[$];
    int unsigned flips_before[int unsigned];
    kl_tb_command commits[$];
    longint first_push;

    env.host.read_latency_min = 1;
    env.host.read_latency_max = 8;
    env.host.write_latency_min = 1;
    env.host.write_latency_max = 8;
    env.commands.gap_max = 0;
    env.csr.max_delay = 1;
    build_tables(FIRST_VRF, VRFS, 160, 32, 30);
    for (int unsigned v = FIRST_VRF; v < FIRST_VRF + VRFS; v++) vrfs.push_back(v);
    env.lookup.generator.ipv6_percent = 50;
    start_traffic(vrfs, 100, 100);
    watching = 1;
    fork
      watch_flips(vrfs);
    join_none

    // the interface allows four open transactions, so the VRFs take turns in two groups
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      group.delete();
      for (int unsigned i = 0; i < OPEN_MAX; i++) group.push_back(vrfs[(round%2)*OPEN_MAX+i]);
      foreach (group[i]) flips_before[group[i]] = flips_of[group[i]];

      // open the transactions and stage changes of both families
      foreach (group[i]) send(transaction_command(OP_TXN_BEGIN, group[i]));
      foreach (group[i]) begin
        random_change(group[i], 0, 0, 50);
        random_change(group[i], 0, 0, 50);
        random_change6(group[i], 0, 50, 0);
      end
      env.commands.wait_idle();
      foreach (group[i])
      if (flips_of[group[i]] != flips_before[group[i]])
        kl_tb_report::fail($sformatf(
                           "VRF %0d flipped while its transaction held staged changes", group[i]));

      // commits back to back
      commits.delete();
      first_push = env.cycle;
      foreach (group[i]) begin
        commits.push_back(transaction_command(OP_TXN_COMMIT, group[i]));
        send(commits[i]);
      end
      env.commands.wait_idle();
      kl_tb_report::note($sformatf(
                         "round %0d: %0d commits pushed in %0d cycles, the last completed %0d cycles after the first push",
                         round,
                         OPEN_MAX,
                         commits[OPEN_MAX-1].pushed - first_push,
                         commits[OPEN_MAX-1].completed - first_push
                         ));
      foreach (group[i])
      if (flips_of[group[i]] - flips_before[group[i]] != 1)
        kl_tb_report::fail($sformatf(
                           "VRF %0d flipped %0d times for one commit",
                           group[i],
                           flips_of[group[i]] - flips_before[group[i]]
                           ));
      env.wait_cycles(kl_tb_random::range(0, 200));
    end
    watching = 0;
    kl_tb_report::note($sformatf(
                       "flips: %0d seen, %0d one write slot after the previous, shortest spacing %0d cycles, %0d with a recirculated lookup in flight",
                       flips,
                       back_to_back,
                       shortest,
                       recirculating_flips
                       ));
    env.wait_cycles(300);
    stop_traffic();
    check_recirculated(50, 1);
  endtask

endclass

// a reservation that only the drain of the open epoch can grant, with no other command queued
class kl_tb_test_reserve_wait_alone extends kl_tb_command_test;

  localparam int unsigned VRF_A = 740;
  localparam int unsigned VRF_B = 741;

  // stage 1 quarters: an eighth of the run lines past the leaf-backed ones, four units a line
  localparam int unsigned QUARTER_CLASS = 0;
  localparam int unsigned QUARTER_UNITS = (TB_STAGE_RUN_LINES - TB_STAGE_LEAF_LINES) / 8 * 4;
  // quarters that adds leave to deletes
  localparam int unsigned QUARTER_RESERVE = 1;
  localparam int unsigned ADD_UNITS = QUARTER_UNITS - QUARTER_RESERVE;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_DELETE.OK", "cmd.ROUTE_ADD.CAPACITY"};
  endfunction

  task read_class(output int unsigned free, output int unsigned deferred);
    bit [31:0] value;
    env.write_ok(REG_FREE_SELECT, QUARTER_CLASS);
    env.read_ok(REG_FREE_COUNT, value);
    free = value;
    env.read_ok(REG_DEFERRED_COUNT, value);
    deferred = value;
  endtask

  // a /20 under a /16 of its own takes one stage 1 quarter and reserves one per change
  function bit [ADDR_W-1:0] slash20(int unsigned node);
    int unsigned first;
    int unsigned second;
    first  = node < QUARTER_UNITS / 2 ? 20 : 30;
    second = node < QUARTER_UNITS / 2 ? node : node - QUARTER_UNITS / 2;
    return ipv4(first, second, 16 * kl_tb_random::below(16), 0);
  endfunction

  virtual task body();
    int unsigned free;
    int unsigned deferred;
    bit [ADDR_W-1:0] second_route;
    bit [ADDR_W-1:0] address;
    kl_tb_command removal;
    kl_tb_command waiting;
    kl_tb_command refused;

    env.host.read_latency_min = 1;
    env.host.read_latency_max = 8;
    env.host.write_latency_min = 1;
    env.host.write_latency_max = 8;
    env.commands.gap_max = 0;
    configure_vrf(VRF_A, kl_tb_random::chance(50) ? ACTION_DROP : ACTION_PUNT);
    configure_vrf(VRF_B, kl_tb_random::chance(50) ? ACTION_DROP : ACTION_PUNT);
    read_class(free, deferred);
    kl_tb_report::note(
        $sformatf("stage 1 quarter class: %0d free, %0d deferred at the start", free, deferred));
    if (free != QUARTER_UNITS || deferred != 0)
      kl_tb_report::fail($sformatf(
                         "stage 1 quarter class reads %0d free and %0d deferred, expected %0d and 0",
                         free,
                         deferred,
                         QUARTER_UNITS
                         ));

    // one quarter node short of the reserve: node 0 holds two /20s, every other node one
    add(VRF_A, ipv4(20, 0, 0, 0), 20, routes.result(), 1);
    second_route = ipv4(20, 0, 32, 0);
    add(VRF_A, second_route, 20, routes.result(), 1);
    for (int unsigned node = 1; node < ADD_UNITS - 1; node++) begin
      if (node == QUARTER_UNITS / 2) env.commands.wait_idle();
      add(node < QUARTER_UNITS / 2 ? VRF_A : VRF_B, slash20(node), 20, routes.result());
    end
    env.commands.wait_idle();
    start_traffic('{VRF_A, VRF_B}, 100, 100);
    env.wait_cycles(500);
    read_class(free, deferred);
    kl_tb_report::note(
        $sformatf(
        "filled with %0d quarter nodes: %0d free, %0d deferred", ADD_UNITS - 1, free, deferred
        ));
    if (free + deferred != QUARTER_RESERVE + 1)
      kl_tb_report::fail($sformatf(
                         "%0d free and %0d deferred quarters with %0d of %0d in use",
                         free,
                         deferred,
                         ADD_UNITS - 1,
                         QUARTER_UNITS
                         ));

    // the delete replaces node 0 by another quarter and frees the old one deferred
    removal = route_command(OP_ROUTE_DELETE, VRF_A, second_route, 20);
    send(removal, 1);
    read_class(free, deferred);
    kl_tb_report::note($sformatf("after the delete: %0d free, %0d deferred", free, deferred));
    if (free != QUARTER_RESERVE || deferred != 1)
      kl_tb_report::fail($sformatf(
                         "after the delete %0d free and %0d deferred quarters, so the add cannot meet a reservation wait",
                         free,
                         deferred
                         ));

    // the add alone: only the open epoch's drain can grant its reservation
    address = slash20(ADD_UNITS - 1);
    waiting = route_command(OP_ROUTE_ADD, VRF_B, address, 20, routes.result());
    send(waiting, 1);
    kl_tb_report::note($sformatf(
                       "delete completed %0d cycles after its push, the waiting add %0d cycles after its push",
                       removal.completed - removal.pushed,
                       waiting.completed - waiting.pushed
                       ));
    probe(VRF_B, address, 20);
    probe(VRF_A, second_route, 20);
    wait_directed();
    read_class(free, deferred);
    if (free + deferred != QUARTER_RESERVE)
      kl_tb_report::fail($sformatf(
                         "%0d free and %0d deferred quarters with every unit outside the reserve in use",
                         free,
                         deferred
                         ));

    // nothing left to wait for outside the reserve: the next new node is refused
    env.model.commands.class_capacity_possible = 1;
    address = ipv4(30, QUARTER_UNITS / 2, 16 * kl_tb_random::below(16), 0);
    refused = route_command(OP_ROUTE_ADD, VRF_B, address, 20, routes.result());
    send(refused, 1);
    env.model.commands.class_capacity_possible = 0;
    if (refused.status != STATUS_CAPACITY)
      kl_tb_report::fail($sformatf(
                         "%s completed with %s with only the reserve left, expected CAPACITY",
                         refused.show(),
                         kl_tb_command::status_name(
                             refused.status
                         )
                         ));
    probe(VRF_B, address, 20);
    wait_directed();
    stop_traffic();
  endtask

endclass

// an uncorrectable direct entry under an override run when the overlay drain reads it
class kl_tb_test_ecc_drain extends kl_tb_error_test;

  localparam int unsigned VRF = 750;
  localparam int unsigned DIRECT_INDEX = 1;
  localparam int unsigned FIRST_NODES = 100;
  localparam int unsigned MOST_NODES = 160;
  localparam int unsigned DRAIN_NEAR = 120;
  localparam int unsigned TARGET = 50;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
  endfunction

  bit watching;
  longint written_at = -1;
  longint drain_flip = -1;

  // the first write of the entry after the injection, then the VRF's next flip
  local task watch_drain(kl_tb_word_ref_t word, kl_tb_raw_t bad);
    bit bank;
    bank = env.image.backdoor.bank(VRF);
    while (watching) begin
      env.wait_cycles(1);
      if (written_at < 0 && env.image.stored_codeword(word) != bad) written_at = env.cycle;
      if (env.image.backdoor.bank(VRF) != bank) begin
        bank = env.image.backdoor.bank(VRF);
        if (written_at >= 0 && drain_flip < 0) drain_flip = env.cycle;
      end
    end
  endtask

  local function kl_tb_lookup_request target_request(bit [ADDR_W-1:0] route);
    kl_tb_lookup_request request;
    request = new();
    request.vrf = VRF;
    request.family = FAMILY_IPV4;
    request.address = route | {32'(kl_tb_random::below(256)), 96'd0};
    request.hash = HASH_W'(kl_tb_random::next());
    return request;
  endfunction

  virtual task body();
    bit [ADDR_W-1:0] route[int unsigned];
    kl_tb_lookup_request request;
    kl_tb_word_ref_t word;
    kl_tb_word_t data;
    kl_tb_raw_t bad;
    int unsigned punts;
    int unsigned nodes;
    int unsigned state;
    bit found;
    bit clean;
    longint since;

    // one override run with a stage 1 child per /16, below the drain threshold
    configure_vrf(VRF, ACTION_DROP, 1, DIRECT_INDEX);
    for (int unsigned b = 0; b < FIRST_NODES; b++) begin
      route[b] = ipv4(40, b, kl_tb_random::below(256), 0);
      add(VRF, route[b], 24, routes.result());
    end
    env.commands.wait_idle();

    request = target_request(route[TARGET]);
    if (!walk_clean(request))
      kl_tb_report::fail($sformatf("%s meets an error before any injection", request.show()));
    found = 0;
    foreach (env.walker.used[i]) begin
      if (env.walker.used[i].memory == 4'(TB_DIRECT)) begin
        word  = env.walker.used[i];
        found = 1;
      end
    end
    if (!found)
      kl_tb_report::fail($sformatf("the walk of %s reads no direct entry", request.show()));
    kl_tb_report::note($sformatf(
                       "direct root %0d entry %0d word %0d made uncorrectable for %s",
                       word.unit,
                       word.line,
                       word.word,
                       request.show()
                       ));

    start_traffic('{VRF}, 100, 100);
    inject(word, 2);
    bad   = env.image.stored_codeword(word);
    punts = env.model.ecc_punts;
    push_request(request, 3);
    wait_directed();
    if (env.model.ecc_punts < punts + 3)
      kl_tb_report::fail(
          $sformatf(
          "%0d of 3 lookups through the uncorrectable entry punted", env.model.ecc_punts - punts));

    // more override runs until the overlay passes the threshold and the drain writes the entry
    watching = 1;
    fork
      watch_drain(word, bad);
    join_none
    nodes = FIRST_NODES;
    while (nodes < MOST_NODES && written_at < 0) begin
      route[nodes] = ipv4(40, nodes, kl_tb_random::below(256), 0);
      add(VRF, route[nodes], 24, routes.result(), 1);
      nodes++;
      for (int unsigned t = 0; t < (nodes < DRAIN_NEAR ? 1 : 40) && written_at < 0; t++) begin
        push_request(request, 1);
        env.wait_cycles(100);
      end
    end
    if (written_at < 0) begin
      watching = 0;
      kl_tb_report::fail(
          $sformatf(
          "the drain did not write direct entry %0d after %0d override runs", word.line, nodes));
      return;
    end
    kl_tb_report::note($sformatf(
                       "direct entry %0d written by the drain at edge %0d after %0d override runs",
                       word.line,
                       written_at,
                       nodes
                       ));

    // the drain ends with a flip of the VRF
    env.commands.wait_idle();
    since = env.cycle;
    while (drain_flip < 0 && env.cycle - since < 200000) begin
      if ((env.cycle - since) % 100 == 0) push_request(request, 1);
      env.wait_cycles(1);
    end
    watching = 0;
    if (drain_flip < 0) begin
      kl_tb_report::fail("no flip of the drained VRF within 200,000 cycles of the entry's write");
      return;
    end
    kl_tb_report::note($sformatf("drain published by the flip at edge %0d", drain_flip));
    env.wait_cycles(TB_GRACE_CYCLES + 100);

    // the requirement: the entry forwards by the model once the drain has rewritten it
    state = env.image.stored_state(word, data);
    clean = walk_clean(request);
    punts = env.model.ecc_punts;
    push_request(request, 3);
    probe(VRF, route[TARGET], 24, 20);
    probe(VRF, route[TARGET], 16, 20);
    for (int unsigned b = 0; b < nodes; b += 7) probe(VRF, route[b], 24, 2);
    wait_directed();
    kl_tb_report::note($sformatf(
                       "after the drain: direct entry %0d word %0d decodes %s, %0d lookups punted with the ECC flag",
                       word.line,
                       word.word,
                       state == 0 ? "clean" : (state == 1 ? "corrected" : "uncorrectable"),
                       env.model.ecc_punts - punts
                       ));
    if (state == 2 || !clean)
      kl_tb_report::fail($sformatf(
                         "direct entry %0d is still uncorrectable after the drain, so %s punts where the model forwards",
                         word.line,
                         request.show()
                         ));
    if (env.model.ecc_punts != punts)
      kl_tb_report::fail(
          $sformatf(
          "%0d lookups of the drained entry punted after the drain", env.model.ecc_punts - punts));
    stop_traffic();
  endtask

endclass
