// deletes that need node units while a node memory is full
virtual class kl_tb_full_test extends kl_tb_node_test;

  localparam int unsigned ROOT_CLASS = kl_tb_unit_audit::ROOT_CLASS;
  localparam int unsigned STAGE_CLASSES = kl_tb_unit_audit::STAGE_CLASSES;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  function kl_tb_command again(kl_tb_command command);
    return route_command(command.opcode, command.vrf, command.address, command.length,
                         command.result, command.family);
  endfunction

  // FREE_COUNT and DEFERRED_COUNT of classes first to last
  task note_classes(string point, int unsigned first, int unsigned last);
    int unsigned free;
    int unsigned deferred;
    string counts;
    counts = "";
    for (int unsigned c = first; c <= last; c++) begin
      read_class(c, free, deferred);
      counts = {counts, $sformatf(" [%0d %s] free %0d deferred %0d", c,
                                  kl_tb_unit_audit::class_name(c), free, deferred)};
    end
    kl_tb_report::note($sformatf("%s, FREE_SELECT readings:%s", point, counts));
  endtask

  task note_stage1(string point);
    note_classes(point, 0, STAGE_CLASSES - 1);
  endtask

  // Adds pushed in order until one completes with CAPACITY. The refused adds are then pushed
  // again one at a time, followed by the adds not yet pushed, until a lone add is refused. Gives
  // every add pushed, the number of the first refused one (0 for none), and whether a lone add
  // was refused.
  task fill_to_refusal(kl_tb_command adds[$], int unsigned every, output kl_tb_command filled[$],
                       output int unsigned first_capacity, output bit lone_refused);
    kl_tb_command retry[$];
    kl_tb_command command;
    lone_refused = 0;
    fill_until_capacity(adds, 0, every, filled, first_capacity);
    kl_tb_report::note($sformatf(
                       "first CAPACITY on add %0d of %0d pushed, edge %0d",
                       first_capacity,
                       filled.size(),
                       env.cycle
                       ));
    if (first_capacity == 0) return;

    // one at a time
    foreach (filled[i]) if (filled[i].status == STATUS_CAPACITY) retry.push_back(again(filled[i]));
    for (int unsigned i = filled.size(); i < adds.size(); i++) retry.push_back(adds[i]);
    foreach (retry[i]) begin
      command = retry[i];
      issue(command, 1);
      filled.push_back(command);
      if (command.status == STATUS_CAPACITY) begin
        lone_refused = 1;
        kl_tb_report::note($sformatf(
                           "lone add %0d of %0d refused: %s at edge %0d",
                           i + 1,
                           retry.size(),
                           command.show(),
                           env.cycle
                           ));
        break;
      end
    end
    if (!lone_refused)
      kl_tb_report::note($sformatf("every one of %0d adds pushed alone completed OK", retry.size()));
  endtask

  // A fill by fill_to_refusal that must end in a refusal, then every add probed with no further
  // refusal allowed
  task fill_stage1(kl_tb_command adds[$], int unsigned every, output kl_tb_command filled[$]);
    int unsigned first_capacity;
    bit lone_refused;
    fill_to_refusal(adds, every, filled, first_capacity, lone_refused);
    if (first_capacity == 0)
      kl_tb_report::fail($sformatf("%0d adds fitted, so stage 1 was not filled", filled.size()));
    note_stage1("stage 1 at the refusal");
    env.model.commands.class_capacity_possible = 0;
    probe_all(filled, 1);
    wait_directed();
  endtask

  // pushed back to back, then every one expected OK
  task run_ok(string label, kl_tb_command list[$]);
    issue_all(list);
    kl_tb_report::note($sformatf(
                       "%s: %0d commands pushed by edge %0d", label, list.size(), env.cycle));
    wait_all(list);
    foreach (list[i]) begin
      expect_status(list[i], STATUS_OK);
      kl_tb_report::note($sformatf(
                         "%s: %s pushed at edge %0d, completed at edge %0d",
                         label,
                         list[i].show(),
                         list[i].pushed,
                         list[i].completed
                         ));
    end
  endtask

  // A transaction of the deletes on one VRF, then its commit and a next-hop write, pushed back to
  // back. The begin, the commit and the write must complete with OK, and every delete with OK
  // before the commit. With refusals set a staged delete may instead complete with CAPACITY, which
  // the model takes as no effect, so the commit publishes the others. Gives the refused deletes.
  task run_staged(string label, int unsigned vrf, kl_tb_command deletes[$], bit refusals,
                  output int unsigned refused);
    kl_tb_command list[$];
    kl_tb_command commit;
    int unsigned late;
    list.push_back(transaction_command(OP_TXN_BEGIN, vrf));
    foreach (deletes[j]) list.push_back(deletes[j]);
    commit = transaction_command(OP_TXN_COMMIT, vrf);
    list.push_back(commit);
    list.push_back(next_hop_command(1, ACTION_FORWARD));
    env.model.commands.staged_delete_capacity_possible = refusals;
    issue_all(list);
    env.model.commands.staged_delete_capacity_possible = 0;

    // probed while staged
    probe_all(deletes, 2);
    kl_tb_report::note($sformatf(
                       "%s: %0d commands pushed by edge %0d", label, list.size(), env.cycle));
    wait_all(list);
    refused = 0;
    foreach (list[i]) begin
      if (refusals && list[i].opcode == OP_ROUTE_DELETE && list[i].status == STATUS_CAPACITY)
        refused++;
      else expect_status(list[i], STATUS_OK);
      kl_tb_report::note($sformatf(
                         "%s: %s pushed at edge %0d, completed at edge %0d with %s",
                         label,
                         list[i].show(),
                         list[i].pushed,
                         list[i].completed,
                         kl_tb_command::status_name(
                             list[i].status
                         )
                         ));
    end
    late = 0;
    foreach (deletes[j]) if (deletes[j].completed > commit.completed) late++;
    if (late > 0)
      kl_tb_report::fail($sformatf(
                         "%0d staged deletes completed after their transaction's commit", late));
    kl_tb_report::note($sformatf(
                       "%s: %0d of %0d staged deletes refused with CAPACITY",
                       label,
                       refused,
                       deletes.size()
                       ));
  endtask

endclass

// Three stage 1 quarter nodes of a /17 over three /19s with one result (0 to 95 one run, 96 to
// 127 the /17) in VRF 1. Fillers of three /19s (six runs, a half node each) under other /16s of
// four VRFs until a lone add is refused, then the middle /19 of every target deleted back to back,
// each of which splits the run and grows its node, and a next-hop write behind them.
class kl_tb_test_delete_split_when_full extends kl_tb_full_test;

  // Two VRFs' compact roots reach their 512 runs before a stage 1 pool of 1,024 lines is full of
  // half nodes, so the fillers use four.
  localparam int unsigned FIRST_VRF = 940;
  localparam int unsigned VRFS = 4;
  localparam int unsigned FIRST = 12 * 256;
  localparam int unsigned TARGETS = 3;
  localparam int unsigned ROUTES = 3;
  localparam int unsigned GROUP = 8;

  // per VRF, /16s beside each other within the compact root's runs
  localparam int unsigned PER_VRF = (ROOT_MAX_RUNS - 12 - TARGETS) / GROUP * GROUP;
  localparam int unsigned MOST_FILLERS = VRFS * PER_VRF;

  localparam kl_tb_result_t COVER = RESULT_W'(1);
  localparam kl_tb_result_t SIBLING = RESULT_W'(2);

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_ADD.CAPACITY", "cmd.ROUTE_DELETE.OK"};
  endfunction

  function bit [ADDR_W-1:0] target(int unsigned j, int unsigned third);
    return ipv4((FIRST + j) / 256, (FIRST + j) % 256, third, 0);
  endfunction

  // eight fillers in one VRF, the next eight in the next
  function int unsigned filler_vrf(int unsigned k);
    return FIRST_VRF + (k / GROUP) % VRFS;
  endfunction

  function bit [ADDR_W-1:0] filler(int unsigned k, int unsigned route);
    int unsigned node;
    node = FIRST + TARGETS + k / (GROUP * VRFS) * GROUP + k % GROUP;
    return ipv4(node / 256, node % 256, 32 + 64 * route, 0);
  endfunction

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command filled[$];
    kl_tb_command list[$];
    int unsigned vrfs[$];
    env.watchdog = 12000000;
    for (int unsigned v = 0; v < VRFS; v++) begin
      configure_vrf(FIRST_VRF + v, ACTION_PUNT);
      vrfs.push_back(FIRST_VRF + v);
    end
    start_traffic(vrfs, 100, 100);

    // targets: the /19s at 0 to 95 in one run, the /17 from 96, no match from 128
    for (int unsigned j = 0; j < TARGETS; j++) begin
      add(FIRST_VRF, target(j, 0), 17, COVER);
      for (int unsigned third = 0; third < 96; third += 32)
        add(FIRST_VRF, target(j, third), 19, SIBLING);
    end
    env.commands.wait_idle();
    note_stage1("targets built");

    // fillers eight /16s at a time, one route of each in turn
    for (int unsigned g = 0; g < MOST_FILLERS; g += GROUP)
      for (int unsigned r = 0; r < ROUTES; r++)
        for (int unsigned k = g; k < g + GROUP; k++)
          adds.push_back(route_command(OP_ROUTE_ADD, filler_vrf(k), filler(k, r), 19,
                                       routes.result()));
    fill_stage1(adds, 300, filled);

    // the middle /19s out: 32 to 63 takes the cover, so the run splits in three
    for (int unsigned j = 0; j < TARGETS; j++)
      list.push_back(route_command(OP_ROUTE_DELETE, FIRST_VRF, target(j, 32), 19));
    list.push_back(next_hop_command(1, ACTION_FORWARD));
    run_ok("split deletes", list);
    note_stage1("stage 1 after the deletes");

    // every address of the changed clusters against the model
    for (int unsigned j = 0; j < TARGETS; j++) begin
      sweep(FIRST_VRF, target(j, 0), 1);
      probe(FIRST_VRF, target(j, 0), 17, 2);
      for (int unsigned third = 0; third < 96; third += 32)
        probe(FIRST_VRF, target(j, third), 19, 2);
    end
    wait_directed();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

// Stage 1 quarter nodes of a /17 and a /18 in VRF 1, and fillers of one /17 each (a quarter node)
// under other /16s of eight VRFs until a lone add is refused. One transaction then deletes the /18
// of every target, and its commit and a next-hop write follow back to back.
class kl_tb_test_txn_delete_when_full extends kl_tb_full_test;

  // a stage 1 pool of 1,024 lines holds about eight VRFs' compact roots' worth of quarter nodes
  localparam int unsigned FIRST_VRF = 960;
  localparam int unsigned VRFS = 8;
  localparam int unsigned FIRST = 20 * 256;
  localparam int unsigned GROUP = 8;

  localparam kl_tb_result_t COVER = RESULT_W'(1);
  localparam kl_tb_result_t STAGED = RESULT_W'(2);

  int unsigned targets = 3;
  bit refusals;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_ADD.CAPACITY",
        "cmd.ROUTE_DELETE.OK",
        "cmd.TXN_COMMIT.OK"
    };
  endfunction

  function int unsigned per_vrf();
    return (ROOT_MAX_RUNS - 12 - targets) / GROUP * GROUP;
  endfunction

  function bit [ADDR_W-1:0] target(int unsigned j, int unsigned third = 0);
    return ipv4((FIRST + j) / 256, (FIRST + j) % 256, third, 0);
  endfunction

  function int unsigned filler_vrf(int unsigned k);
    return FIRST_VRF + (k / GROUP) % VRFS;
  endfunction

  function bit [ADDR_W-1:0] filler(int unsigned k);
    int unsigned node;
    node = FIRST + targets + k / (GROUP * VRFS) * GROUP + k % GROUP;
    return ipv4(node / 256, node % 256, 0, 0);
  endfunction

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command filled[$];
    kl_tb_command deletes[$];
    int unsigned vrfs[$];
    int unsigned refused;
    env.watchdog = 12000000;
    for (int unsigned v = 0; v < VRFS; v++) begin
      configure_vrf(FIRST_VRF + v, ACTION_PUNT);
      vrfs.push_back(FIRST_VRF + v);
    end
    start_traffic(vrfs, 100, 100);

    // targets: the /17 to 127, the /18 from 128 to 191
    for (int unsigned j = 0; j < targets; j++) begin
      add(FIRST_VRF, target(j), 17, COVER);
      add(FIRST_VRF, target(j, 128), 18, STAGED);
    end
    env.commands.wait_idle();
    note_stage1("targets built");

    // fillers eight /16s at a time
    for (int unsigned k = 0; k < VRFS * per_vrf(); k++)
      adds.push_back(route_command(OP_ROUTE_ADD, filler_vrf(k), filler(k), 17, routes.result()));
    fill_stage1(adds, 200, filled);

    // every /18 deleted in one transaction
    for (int unsigned j = 0; j < targets; j++)
      deletes.push_back(route_command(OP_ROUTE_DELETE, FIRST_VRF, target(j, 128), 18));
    run_staged("staged deletes", FIRST_VRF, deletes, refusals, refused);
    note_stage1("stage 1 after the commit");

    // every address of the changed clusters against the model
    for (int unsigned j = 0; j < targets; j++) begin
      sweep(FIRST_VRF, target(j), 1);
      probe(FIRST_VRF, target(j), 17, 2);
      probe(FIRST_VRF, target(j, 128), 18, 2);
    end
    wait_directed();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

// As txn_delete_when_full with 24 targets in one transaction. A staged delete may complete with
// CAPACITY and no effect, for lack of room on the transaction's chain or because its new nodes do
// not fit beside the live ones, and the commit must then publish the others.
class kl_tb_test_txn_delete_many_when_full extends kl_tb_test_txn_delete_when_full;

  function new(kl_tb_env env);
    super.new(env);
    targets  = 24;
    refusals = 1;
  endfunction

endclass

// Stage 1 holds level 1 and the recirculated pass's level 9 of an IPv6 path. Targets are deep
// clusters at level 13 (a /113 over three /115s of one result) under /16s whose level 1 and
// level 9 nodes are quarters. Stage 1 is filled with /20s under other /16s (level 1) and /84s
// under shared /72s (level 9) until a lone add is refused, and the middle /115 of every target is
// then deleted back to back, a delete that rewrites stage 1 nodes at both levels.
class kl_tb_test_ipv6_delete_two_levels_when_full extends kl_tb_full_test;

  localparam int unsigned VRF = 950;
  localparam int unsigned TARGETS = 6;
  localparam bit [15:0] TARGET_FIRST = 16'h2a00;
  localparam bit [15:0] SHALLOW_FIRST = 16'h2400;
  localparam bit [15:0] DEEP_PREFIX = 16'h2c00;
  localparam int unsigned SHALLOW_MOST = ROOT_MAX_RUNS - 12 - TARGETS;
  localparam int unsigned DEEP_GROUPS = 16;
  localparam int unsigned DEEP_MOST = 256 * DEEP_GROUPS;

  localparam kl_tb_result_t COVER = RESULT_W'(1);
  localparam kl_tb_result_t SIBLING = RESULT_W'(2);

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_ADD.CAPACITY", "cmd.ROUTE_DELETE.OK"};
  endfunction

  // byte 0, 32, 64 or 96 of level 13 (address bits 112 to 119) under the target's all-zero path
  function bit [ADDR_W-1:0] target(int unsigned j, int unsigned byte_value = 0);
    return {TARGET_FIRST + 16'(j), 96'd0, 8'(byte_value), 8'd0};
  endfunction

  // a /20 in the /16 numbered i: one level 1 quarter node
  function bit [ADDR_W-1:0] shallow(int unsigned i);
    return {SHALLOW_FIRST + 16'(i), 4'd3, 108'd0};
  endfunction

  // a /84 under its own /80 and a /72 shared by 256 of them: one level 9 quarter node
  function bit [ADDR_W-1:0] deep(int unsigned i);
    return {DEEP_PREFIX, 48'd0, 8'(i / 256), 8'(i % 256), 4'd5, 44'd0};
  endfunction

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command filled[$];
    kl_tb_command list[$];
    int unsigned first_capacity;
    int unsigned shallow_count;
    int unsigned deep_count;
    bit lone_refused;
    env.watchdog = 20000000;
    configure_vrf(VRF, ACTION_PUNT, 0, 0, FAMILY_IPV6);
    env.lookup.generator.ipv6_percent = 100;
    start_traffic('{VRF}, 100, 100);

    // targets: /115s at 0 to 95 in one run, the /113 from 96, no match from 128
    for (int unsigned j = 0; j < TARGETS; j++) begin
      add6(VRF, target(j), 113, COVER);
      for (int unsigned b = 0; b < 96; b += 32) add6(VRF, target(j, b), 115, SIBLING);
    end
    env.commands.wait_idle();
    note_stage1("targets built");

    // both levels in turn while the root has runs for /16s, then level 9 alone
    shallow_count = 0;
    deep_count = 0;
    while (deep_count < DEEP_MOST) begin
      if (shallow_count < SHALLOW_MOST)
        adds.push_back(route6_command(OP_ROUTE_ADD, VRF, shallow(shallow_count++), 20,
                                      routes.result()));
      adds.push_back(route6_command(OP_ROUTE_ADD, VRF, deep(deep_count++), 84, routes.result()));
    end
    fill_to_refusal(adds, 200, filled, first_capacity, lone_refused);
    if (first_capacity == 0)
      kl_tb_report::fail($sformatf(
                         "%0d adds fitted, so stage 1 was not filled", filled.size()));
    note_stage1("stage 1 at the refusal");
    env.model.commands.class_capacity_possible = 0;
    probe_all(filled, 1);
    wait_directed6();

    // the middle /115s out: 32 to 63 takes the cover, so the run splits in three
    for (int unsigned j = 0; j < TARGETS; j++)
      list.push_back(route6_command(OP_ROUTE_DELETE, VRF, target(j, 32), 115));
    run_ok("deep deletes", list);
    note_stage1("stage 1 after the deletes");

    for (int unsigned j = 0; j < TARGETS; j++) begin
      probe6(VRF, target(j), 113, 4);
      for (int unsigned b = 0; b < 96; b += 32) probe6(VRF, target(j, b), 115, 4);
    end
    wait_directed6();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

// Compact roots of many VRFs fill the root node memory until a lone add is refused. Every VRF's
// table has a /9 over spread /16s, a /12, a /14 and three /16s of one result beside each other
// (one run), so its root is a fence node of three run lines. The middle /16 of the three is then
// deleted in several VRFs back to back, which splits the run and rebuilds the root.
class kl_tb_test_root_delete_when_full extends kl_tb_full_test;

  localparam int unsigned FIRST_VRF = 100;
  localparam int unsigned MOST_VRFS = 400;
  localparam int unsigned SPREAD = 16;
  localparam int unsigned TRIPLE = 120;
  localparam int unsigned DELETES = 6;

  localparam kl_tb_result_t COVER = RESULT_W'(1);
  localparam kl_tb_result_t NEIGHBOUR = RESULT_W'(2);

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_ADD.CAPACITY", "cmd.ROUTE_DELETE.OK"};
  endfunction

  // runs: none, 2 x SPREAD alternating, the cover, the three, the cover, none, /12, none, /14,
  // none
  function void vrf_adds(int unsigned vrf, ref kl_tb_command adds[$]);
    adds.push_back(route_command(OP_ROUTE_ADD, vrf, ipv4(10, 0, 0, 0), 9, COVER));
    for (int unsigned i = 0; i < SPREAD; i++)
      adds.push_back(route_command(OP_ROUTE_ADD, vrf, ipv4(10, 2 * i, 0, 0), 16,
                                   RESULT_W'(3 + i)));
    for (int unsigned i = 0; i < 3; i++)
      adds.push_back(route_command(OP_ROUTE_ADD, vrf, ipv4(10, TRIPLE + i, 0, 0), 16,
                                   NEIGHBOUR));
    adds.push_back(route_command(OP_ROUTE_ADD, vrf, ipv4(10, 128, 0, 0), 12, RESULT_W'(40)));
    adds.push_back(route_command(OP_ROUTE_ADD, vrf, ipv4(10, 160, 0, 0), 14, RESULT_W'(41)));
  endfunction

  function bit complete(int unsigned vrf);
    if (!present(vrf, ipv4(10, 0, 0, 0), 9)) return 0;
    for (int unsigned i = 0; i < 3; i++) if (!present(vrf, ipv4(10, TRIPLE + i, 0, 0), 16)) return 0;
    return 1;
  endfunction

  virtual task body();
    kl_tb_command adds[$];
    kl_tb_command filled[$];
    kl_tb_command list[$];
    int unsigned vrfs[$];
    int unsigned chosen[$];
    int unsigned first_capacity;
    int unsigned built;
    bit lone_refused;
    env.watchdog = 30000000;
    for (int unsigned v = 0; v < MOST_VRFS; v++) begin
      configure_vrf(FIRST_VRF + v, ACTION_PUNT);
      vrfs.push_back(FIRST_VRF + v);
    end
    start_traffic(vrfs, 100, 100);
    note_classes("root classes before the fill", ROOT_CLASS, ROOT_CLASS + 3);

    // a VRF's adds pushed together, VRF after VRF
    for (int unsigned v = 0; v < MOST_VRFS; v++) vrf_adds(FIRST_VRF + v, adds);
    env.model.commands.root_capacity_possible = 1;
    fill_to_refusal(adds, 500, filled, first_capacity, lone_refused);
    env.model.commands.root_capacity_possible = 0;
    env.model.commands.class_capacity_possible = 0;
    built = 0;
    foreach (vrfs[v]) begin
      if (!complete(vrfs[v])) continue;
      built++;
      if (chosen.size() < DELETES) chosen.push_back(vrfs[v]);
    end
    kl_tb_report::note($sformatf(
                       "%0d VRFs hold the cover and all three /16s, the first VRF's root %0d runs",
                       built,
                       env.model.commands.root_runs(env.model.commands.state(FIRST_VRF))
                       ));
    note_classes("root classes at the refusal", ROOT_CLASS, ROOT_CLASS + 3);
    if (first_capacity == 0)
      kl_tb_report::fail($sformatf(
                         "%0d root-level adds over %0d VRFs fitted, so the root node memory was not filled",
                         filled.size(),
                         MOST_VRFS
                         ));
    if (chosen.size() < DELETES)
      kl_tb_report::fail($sformatf("only %0d VRFs hold all three /16s", chosen.size()));
    probe_all(filled, 1);
    wait_directed();

    // the middle /16 out in several VRFs: it takes the /9's result, so the run splits in three
    foreach (chosen[i])
      list.push_back(route_command(OP_ROUTE_DELETE, chosen[i], ipv4(10, TRIPLE + 1, 0, 0), 16));
    run_ok("root deletes", list);
    note_classes("root classes after the deletes", ROOT_CLASS, ROOT_CLASS + 3);

    foreach (chosen[i]) begin
      probe(chosen[i], ipv4(10, 0, 0, 0), 9, 4);
      for (int unsigned t = 0; t < 3; t++) probe(chosen[i], ipv4(10, TRIPLE + t, 0, 0), 16, 4);
    end
    wait_directed();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

// Stage 1 fence nodes of VRFs 1 and 2 over two run lines that each hold a child with leaf, so that
// every filler takes two leaf-backed lines. Host memory answers in 8 to 40 cycles until the fill
// has ended and in 50 to 400 after it.
virtual class kl_tb_leaf_fill_test extends kl_tb_full_test;

  localparam int unsigned VRF = 1;
  localparam int unsigned OTHER_VRF = 2;
  localparam int unsigned TARGET_FIRST = 10 * 256;
  localparam int unsigned FILLER_FIRST = 20 * 256;
  localparam int unsigned GROUP = 8;
  localparam int unsigned LEAF_ROUTES = 11;
  localparam int unsigned MOST_FILLERS = TB_STAGE_LEAF_LINES / 2;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  function bit [ADDR_W-1:0] under(int unsigned node, int unsigned third);
    return ipv4(node / 256, node % 256, third, 0);
  endfunction

  // next hops 1 to 15
  function int unsigned hop(int unsigned k);
    return 1 + k % 13;
  endfunction

  // Route r of a leaf node: a /23 over a /25 at 0 and at 16 with the /24s at 2, 4 and so on up to
  // 14 between them (19 runs), and as route 11 a /24 at 18.
  function kl_tb_command leaf_route(int unsigned vrf, int unsigned node, int unsigned r,
                                    int unsigned next_hop);
    case (r)
      0: return route_command(OP_ROUTE_ADD, vrf, under(node, 0), 23, RESULT_W'(next_hop + 1));
      1: return route_command(OP_ROUTE_ADD, vrf, under(node, 0), 25, RESULT_W'(next_hop + 2));
      9: return route_command(OP_ROUTE_ADD, vrf, under(node, 16), 23, RESULT_W'(next_hop + 1));
      10: return route_command(OP_ROUTE_ADD, vrf, under(node, 16), 25, RESULT_W'(next_hop + 2));
      11: return route_command(OP_ROUTE_ADD, vrf, under(node, 18), 24, RESULT_W'(next_hop));
      default: return route_command(OP_ROUTE_ADD, vrf, under(node, 2 * (r - 1)), 24,
                                    RESULT_W'(next_hop));
    endcase
  endfunction

  // fillers in fresh /16s of the two VRFs in turn, beside each other within each VRF's root
  function int unsigned filler_vrf(int unsigned k);
    return k % 2 == 0 ? VRF : OTHER_VRF;
  endfunction

  function int unsigned filler_node(int unsigned k);
    return FILLER_FIRST + k / 2;
  endfunction

  task start_fill_test();
    env.host.read_latency_min  = 8;
    env.host.read_latency_max  = 40;
    env.host.write_latency_min = 8;
    env.host.write_latency_max = 40;
    configure_vrf(VRF, ACTION_PUNT);
    configure_vrf(OTHER_VRF, ACTION_PUNT);
    start_traffic('{VRF, OTHER_VRF}, 100, 100);
  endtask

  // Fillers eight at a time, one route of each in turn, pushed without a pause until an add is
  // refused, then the refused adds alone until one is refused alone. Host memory is slow from then
  // on.
  task fill_leaf_lines(output kl_tb_command filled[$]);
    kl_tb_command adds[$];
    for (int unsigned g = 0; g < MOST_FILLERS; g += GROUP)
      for (int unsigned r = 0; r < LEAF_ROUTES; r++)
        for (int unsigned k = g; k < g + GROUP; k++)
          adds.push_back(leaf_route(filler_vrf(k), filler_node(k), r, hop(k)));
    fill_stage1(adds, GROUP * LEAF_ROUTES, filled);
    env.host.read_latency_min  = 50;
    env.host.read_latency_max  = 400;
    env.host.write_latency_min = 50;
    env.host.write_latency_max = 400;
  endtask

endclass

// Line nodes of 15 runs that a delete of their /24 at 3 grows to a fence node whose run line 0 is
// leaf-backed, and fence nodes whose delete of the /25 at 0 gives their leaf-backed line back.
// After the fill the growing deletes, which need more leaf-backed lines than are free, are pushed
// ahead of the giving deletes and a next-hop write, back to back.
class kl_tb_test_delete_grow_then_give_when_full extends kl_tb_leaf_fill_test;

  localparam int unsigned GROWS = 40;
  localparam int unsigned GIVES = 16;
  localparam int unsigned GROW_ROUTES = 16;
  localparam int unsigned GIVE_ROUTES = 10;
  localparam int unsigned SPLIT = 3;

  localparam kl_tb_result_t GIVE_RESULT = RESULT_W'(5);

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.OK", "cmd.ROUTE_ADD.CAPACITY", "cmd.ROUTE_DELETE.OK"};
  endfunction

  function int unsigned grow_node(int unsigned j);
    return TARGET_FIRST + j;
  endfunction

  function int unsigned give_node(int unsigned k);
    return TARGET_FIRST + GROWS + k;
  endfunction

  // a /23 over a /25 at 0, /24s from 2 to 15 with results 1, 1, 1, 2, 1, 2 and so on
  function kl_tb_command grow_route(int unsigned j, int unsigned r);
    if (r == 0) return route_command(OP_ROUTE_ADD, VRF, under(grow_node(j), 0), 23, RESULT_W'(3));
    if (r == 1) return route_command(OP_ROUTE_ADD, VRF, under(grow_node(j), 0), 25, RESULT_W'(4));
    return route_command(OP_ROUTE_ADD, VRF, under(grow_node(j), r), 24,
                         RESULT_W'(r < 5 || r % 2 == 0 ? 1 : 2));
  endfunction

  // a /23 over a /25 at 0 and /24s at 2, 4 and so on up to 16, all of one result
  function kl_tb_command give_route(int unsigned k, int unsigned r);
    if (r < 2)
      return route_command(OP_ROUTE_ADD, VRF, under(give_node(k), 0), r == 0 ? 23 : 25,
                           GIVE_RESULT);
    return route_command(OP_ROUTE_ADD, VRF, under(give_node(k), 2 * (r - 1)), 24, GIVE_RESULT);
  endfunction

  virtual task body();
    kl_tb_command filled[$];
    kl_tb_command list[$];
    env.watchdog = 12000000;
    start_fill_test();

    // grow and give nodes, one route of each in turn
    for (int unsigned r = 0; r < GROW_ROUTES; r++)
      for (int unsigned j = 0; j < GROWS; j++) issue(grow_route(j, r));
    for (int unsigned r = 0; r < GIVE_ROUTES; r++)
      for (int unsigned k = 0; k < GIVES; k++) issue(give_route(k, r));
    env.commands.wait_idle();
    note_stage1("grow and give nodes built");

    fill_leaf_lines(filled);

    for (int unsigned j = 0; j < GROWS; j++)
      list.push_back(route_command(OP_ROUTE_DELETE, VRF, under(grow_node(j), SPLIT), 24));
    for (int unsigned k = 0; k < GIVES; k++)
      list.push_back(route_command(OP_ROUTE_DELETE, VRF, under(give_node(k), 0), 25));
    list.push_back(next_hop_command(1, ACTION_FORWARD));
    run_ok("grow then give deletes", list);
    note_stage1("stage 1 after the deletes");

    // every address of the changed clusters against the model
    for (int unsigned j = 0; j < GROWS; j++) begin
      sweep(VRF, under(grow_node(j), 0), 1);
      probe(VRF, under(grow_node(j), SPLIT), 24, 2);
    end
    for (int unsigned k = 0; k < GIVES; k++) begin
      sweep(VRF, under(give_node(k), 0), 1);
      probe(VRF, under(give_node(k), 0), 25, 4);
    end
    wait_directed();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass

// Fence nodes of 20 runs over two leaf-backed run lines in VRF 1. After the fill one transaction
// deletes the /24 at 18 of every target, whose staged copy needs two leaf-backed lines beside the
// live node, and its commit and a next-hop write follow back to back.
class kl_tb_test_txn_delete_leaf_when_full extends kl_tb_leaf_fill_test;

  localparam int unsigned TARGETS = 18;
  localparam int unsigned DELETED = 18;

  function new(kl_tb_env env);
    super.new(env);
    required = '{
        "cmd.ROUTE_ADD.OK",
        "cmd.ROUTE_ADD.CAPACITY",
        "cmd.ROUTE_DELETE.OK",
        "cmd.TXN_COMMIT.OK"
    };
  endfunction

  virtual task body();
    kl_tb_command filled[$];
    kl_tb_command deletes[$];
    int unsigned refused;
    env.watchdog = 12000000;
    start_fill_test();

    // targets: the filler's routes and the /24 at 18, one route of each in turn
    for (int unsigned r = 0; r <= LEAF_ROUTES; r++)
      for (int unsigned j = 0; j < TARGETS; j++)
        issue(leaf_route(VRF, TARGET_FIRST + j, r, hop(j)));
    env.commands.wait_idle();
    note_stage1("targets built");

    fill_leaf_lines(filled);

    for (int unsigned j = 0; j < TARGETS; j++)
      deletes.push_back(route_command(OP_ROUTE_DELETE, VRF, under(TARGET_FIRST + j, DELETED), 24));
    run_staged("staged deletes", VRF, deletes, 1, refused);
    note_stage1("stage 1 after the commit");

    // every address of the changed clusters against the model, each /24 present or not as its
    // delete completed
    for (int unsigned j = 0; j < TARGETS; j++) begin
      sweep(VRF, under(TARGET_FIRST + j, 0), 1);
      probe(VRF, under(TARGET_FIRST + j, DELETED), 24, 4);
    end
    wait_directed();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass
