// error paths of the change contexts: record writes that fail for good, errors in the unit lists,
// a damaged fence line of a replaced node, and a failed add under a new /8
virtual class kl_tb_update_error_test extends kl_tb_error_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  // a /16 of the VRF that no pool route uses, so that only the test's own routes lie under it
  function bit [15:0] spare_slash16(int unsigned vrf, bit [15:0] taken[$]);
    bit [15:0] value;
    do begin
      value = 16'(kl_tb_random::range(256, 65535));
    end while ((pools.exists(
        vrf
    ) && (value inside {pools[vrf]})) || (value inside {taken}));
    return value;
  endfunction

  // the walker's view of one address: matched length, 0 for a miss
  function int unsigned matched_length(int unsigned vrf, bit [ADDR_W-1:0] address);
    kl_tb_lookup_response walked;
    walked = env.walker.lookup(vrf, FAMILY_IPV4, address, 0);
    return walked.match ? int'(walked.length) : 0;
  endfunction

endclass

// Host writes fail for good from some burst on. The record agent stops after eight attempts, and
// a change whose record write then fails completes FATAL with its change published.
class kl_tb_test_cmd_record_write_fatal extends kl_tb_update_error_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
    required = '{"cmd.ROUTE_ADD.FATAL", "change.fatal_published", "change.fatal_unpublished"};
  endfunction

  virtual task body();
    bit [15:0] spare[$];
    kl_tb_command command;
    kl_tb_command settled[$];
    bit [ADDR_W-1:0] address;
    bit [31:0] value;
    int unsigned published;
    int unsigned length;
    string reason;

    compact_vrfs(340, 2, 10);
    for (int unsigned i = 0; i < 100; i++) random_change(340 + i % 2, 0, 1, 100);
    env.commands.wait_idle();
    for (int unsigned i = 0; i < 8; i++) spare.push_back(spare_slash16(340 + i % 2, spare));
    start_traffic('{340, 341}, 100, 90);

    // fresh /24s under spare /16s, so that a FATAL add can be told published or not by one walk
    env.model.commands.fatal_possible = 1;
    host_errors_expected = 8;
    fatal_expected = 1;
    // the writes start failing while changes are being published and written
    for (int unsigned i = 0; i < 240; i++) begin
      address = {spare[i%8], 8'(i / 8 + 1), 8'd0, 96'd0};
      add(340 + i % 2, address, 24, 17'(400 + i));
      if (i == 80) begin
        while (env.commands.completed < env.commands.pushed - 40) env.wait_cycles(1);
        env.host.write_fail_from = env.host.write_count;
      end
    end
    env.commands.wait_idle();
    wait_update_idle();

    env.read_ok(REG_STATUS, value);
    if (!value[1])
      kl_tb_report::fail($sformatf("STATUS reads %08h after persistent write errors", value));
    env.read_ok(REG_IRQ_STATUS, value);
    if (!value[2]) kl_tb_report::fail("IRQ_STATUS bit 2 clear after the fatal stop");
    if (env.commands.status_count[STATUS_HOST_MEMORY] != 0)
      kl_tb_report::fail("a change completed HOST_MEMORY, though no read failed");

    // every FATAL add is in effect or not, as one walk of its /24 shows
    settled   = env.model.commands.fatal_open;
    published = 0;
    foreach (settled[i]) begin
      command = settled[i];
      length  = matched_length(command.vrf, command.address | {24'd0, 8'h5a, 96'd0});
      if (length != 0 && length != 24)
        kl_tb_report::fail($sformatf("%s: the walk matches a /%0d", command.show(), length));
      if (length == 24) published++;
      reason = env.model.commands.settle(command, length == 24, env.cycle);
      if (reason != "") kl_tb_report::fail(reason);
      probe(command.vrf, command.address, 24, 4);
    end
    kl_tb_report::note($sformatf(
                       "%0d adds completed FATAL, %0d of them published; OK %0d",
                       settled.size(),
                       published,
                       env.commands.status_count[STATUS_OK]
                       ));
    if (published > 0) kl_tb_coverage::hit("change.fatal_published");
    if (published < settled.size()) kl_tb_coverage::hit("change.fatal_unpublished");

    // later changes are refused at once, and lookups go on
    for (int unsigned i = 0; i < 8; i++)
      add(340, {spare[0], 8'd250, 8'(i), 96'd0}, 32, 17'(700 + i));
    env.commands.wait_idle();
    settled = env.model.commands.fatal_open;
    foreach (settled[i]) begin
      if (matched_length(settled[i].vrf, settled[i].address) == 32)
        kl_tb_report::fail(
            $sformatf("%s completed FATAL after the stop but is published", settled[i].show()));
      reason = env.model.commands.settle(settled[i], 0, env.cycle);
      if (reason != "") kl_tb_report::fail(reason);
    end
    wait_directed();
    stop_traffic();
    audit_units("after the fatal stop");
  endtask

endclass

// Entries of a context's unlinked list made uncorrectable, and then corrected, between the build
// of a change and its free. The bad entry is skipped and its unit stays allocated.
class kl_tb_test_ecc_change_list extends kl_tb_update_error_test;

  // control state of a context whose records are being written after publication
  localparam int unsigned STATE_WRITE = 11;
  localparam int unsigned STATE_WRITE_WAIT = 12;
  localparam int unsigned LIST_ENTRY_W = kl_update_pkg::CLASS_W + kl_update_pkg::UNIT_W;
  localparam int unsigned LIST_RAW_W = LIST_ENTRY_W + secded_check_w(LIST_ENTRY_W);

  int unsigned hit_context;
  int unsigned hit_class;
  bit watching;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
    required = '{"ecc.change_list_skipped", "ecc.change_list_corrected"};
  endfunction

  // flip bits of entry 0 of the unlinked list of the first context seen writing its records
  task inject_when_written(int unsigned bits);
    logic [LIST_RAW_W-1:0] raw;
    int unsigned state;
    watching = 1;
    for (int unsigned cycle = 0; cycle < 100000; cycle++) begin
      for (int unsigned c = 0; c < kl_update_pkg::CONTEXTS; c++) begin
        state = env.image.backdoor.change_state(c);
        if ((state == STATE_WRITE || state == STATE_WRITE_WAIT) && env.image.backdoor.list_count(
                c, 1
            ) > 0) begin
          raw = env.image.backdoor.list_raw(c, 1, 0);
          hit_context = c;
          hit_class = int'(raw[LIST_ENTRY_W-1:kl_update_pkg::UNIT_W]);
          raw ^= (bits == 2) ? 3 : 1 << kl_tb_random::below(LIST_ENTRY_W);
          env.image.backdoor.list_write_raw(c, 1, 0, raw);
          watching = 0;
          return;
        end
      end
      env.wait_cycles(1);
    end
    watching = 0;
    kl_tb_report::fail("no context reached its record writes with a unit to free");
  endtask

  virtual task body();
    bit [ADDR_W-1:0] base;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    bit [31:0] leaks;
    bit [31:0] expected_last;

    configure_vrf(540, ACTION_PUNT);
    env.write_ok(REG_CONTROL, 0);
    base = ipv4(10, 40, 0, 0);
    for (int unsigned i = 0; i < 6; i++) add(540, base | ipv4(0, 0, 2 * i, 0), 24, 17'(300 + i));
    env.commands.wait_idle();
    audit_units("before the injections");
    start_traffic('{540}, 100, 100);
    clear_ecc();

    // an uncorrectable entry: its unit is skipped
    watching = 1;
    fork
      inject_when_written(2);
    join_none
    modify(540, base | ipv4(0, 0, 4, 0), 24, 17'(320), 1);
    wait (!watching);
    read_ecc(corrected, uncorrectable, last);
    env.read_ok(REG_UNIT_LEAKS, leaks);
    expected_last = {8'(MEM_CHANGE_LIST), 12'(hit_context), 4'd1, 8'd0};
    kl_tb_report::note($sformatf(
                       "context %0d unlinked entry 0 (class %0d) uncorrectable: ECC_UNCORRECTABLE %0d, ECC_LAST %08h, UNIT_LEAKS %0d",
                       hit_context,
                       hit_class,
                       uncorrectable,
                       last,
                       leaks
                       ));
    if (uncorrectable != 1 || corrected != 0)
      kl_tb_report::fail(
          $sformatf(
          "ECC counts %0d corrected, %0d uncorrectable, expected 0 and 1", corrected, uncorrectable
          ));
    if (last != expected_last)
      kl_tb_report::fail($sformatf("ECC_LAST reads %08h, expected %08h", last, expected_last));
    if (leaks != 1) kl_tb_report::fail($sformatf("UNIT_LEAKS reads %0d, expected 1", leaks));
    env.read_ok(REG_IRQ_STATUS, last);
    if (!last[1]) kl_tb_report::fail("IRQ_STATUS bit 1 clear after an uncorrectable list entry");
    leaked_units[hit_class] = 1;
    audit_units("after the skipped entry");
    kl_tb_coverage::hit("ecc.change_list_skipped");

    // a corrected entry: its unit is freed
    clear_ecc();
    watching = 1;
    fork
      inject_when_written(1);
    join_none
    modify(540, base | ipv4(0, 0, 6, 0), 24, 17'(321), 1);
    wait (!watching);
    read_ecc(corrected, uncorrectable, last);
    env.read_ok(REG_UNIT_LEAKS, leaks);
    if (corrected != 1 || uncorrectable != 0)
      kl_tb_report::fail(
          $sformatf(
          "ECC counts %0d corrected, %0d uncorrectable, expected 1 and 0", corrected, uncorrectable
          ));
    if (leaks != 1)
      kl_tb_report::fail($sformatf("UNIT_LEAKS reads %0d after a corrected entry", leaks));
    audit_units("after the corrected entry");
    kl_tb_coverage::hit("ecc.change_list_corrected");
    probe(540, base, 16, 40);
    wait_directed();
    stop_traffic();
  endtask

endclass

// The fence line of a node being replaced reads with an uncorrectable word. The run lines named
// by clean entries are freed, and those in the damaged word stay allocated and are counted.
class kl_tb_test_ecc_fence_replace extends kl_tb_update_error_test;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
    required = '{"ecc.fence_leak"};
  endfunction

  virtual task body();
    bit [ADDR_W-1:0] base;
    kl_tb_unit_audit reader;
    kl_tb_lookup_request request;
    walk_fence_line_t fence;
    int unsigned fence_line;
    int found;
    int unsigned expected;
    int unsigned stage_class;
    int unsigned first_bit;
    int unsigned last_bit;
    bit unused_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last;
    bit [31:0] leaks;
    int unsigned lost[int unsigned];

    configure_vrf(550, ACTION_PUNT);
    env.write_ok(REG_CONTROL, 0);
    base = ipv4(10, 50, 0, 0);
    for (int unsigned i = 0; i < 60; i++) add(550, base | ipv4(0, 0, 2 * i, 0), 24, 17'(500 + i));
    env.commands.wait_idle();

    // the stage 1 fence line of the /16
    void'(env.walker.lookup(550, FAMILY_IPV4, base | ipv4(0, 0, 2, 7), 0));
    found = -1;
    foreach (env.walker.used[i]) begin
      if (env.walker.used[i].memory == 4'(TB_WALK_FENCE) && env.walker.used[i].unit == 1)
        found = int'(env.walker.used[i].line);
    end
    if (found < 0) begin
      kl_tb_report::fail("the stage 1 node of 10.50/16 is not a fence node");
      return;
    end
    fence_line = found;
    reader = new(env.image.backdoor);
    fence = walk_fence_line_t'(reader.line_data(TB_WALK_FENCE, 1, fence_line));

    // entries that touch word 0, unless a clean unused entry comes before them
    expected = 0;
    unused_before = 0;
    for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
      first_bit = j * WALK_FENCE_ENTRY_W;
      last_bit  = first_bit + WALK_FENCE_ENTRY_W - 1;
      if (first_bit / FENCE_QUARTER_W == 0 || last_bit / FENCE_QUARTER_W == 0) begin
        if (!unused_before) begin
          expected++;
          if (fence.entry[j].valid) begin
            stage_class = kl_tb_unit_audit::STAGE_CLASSES * 0 +
                ((fence.entry[j].line < TB_STAGE_LEAF_LINES) ? kl_tb_unit_audit::KIND_LEAF_LINE
                                                             : kl_tb_unit_audit::KIND_LINE);
            if (lost.exists(stage_class)) lost[stage_class]++;
            else lost[stage_class] = 1;
          end
        end
      end else if (!fence.entry[j].valid) begin
        unused_before = 1;
      end
    end
    kl_tb_report::note(
        $sformatf("stage 1 fence line %0d, %0d entries in word 0 counted", fence_line, expected));
    audit_units("before the injection");

    // a change that rebuilds the node reads the damaged line once
    clear_ecc();
    env.write_ok(REG_UNIT_LEAKS, 0);
    inject(tb_word_ref(TB_WALK_FENCE, 1, fence_line, 0), 2);
    modify(550, base | ipv4(0, 0, 10, 0), 24, 17'(599), 1);
    read_ecc(corrected, uncorrectable, last);
    env.read_ok(REG_UNIT_LEAKS, leaks);
    kl_tb_report::note($sformatf(
                       "after the change: ECC_UNCORRECTABLE %0d, ECC_LAST %08h, UNIT_LEAKS %0d",
                       uncorrectable,
                       last,
                       leaks
                       ));
    if (uncorrectable != 1)
      kl_tb_report::fail($sformatf("ECC_UNCORRECTABLE reads %0d, expected 1", uncorrectable));
    if (last != {memory_walk_fence(1), 24'(fence_line)})
      kl_tb_report::fail($sformatf(
                         "ECC_LAST reads %08h, expected stage 1 fence line %0d", last, fence_line));
    if (leaks != expected)
      kl_tb_report::fail($sformatf("UNIT_LEAKS reads %0d, expected %0d", leaks, expected));
    if (leaks > 0) kl_tb_coverage::hit("ecc.fence_leak");

    // the replaced node reads clean, and the run lines of the clean entries were freed
    for (int unsigned i = 0; i < 60; i++) begin
      request = new();
      request.vrf = 550;
      request.family = FAMILY_IPV4;
      request.address = base | ipv4(0, 0, i, 9);
      if (!walk_clean(request))
        kl_tb_report::fail($sformatf(
                           "%s reads an uncorrectable word after the rebuild", request.show()));
    end
    probe(550, base, 16, 60);
    wait_directed();
    leaked_units = lost;
    audit_units("after the damaged fence line");
  endtask

endclass

// Adds under a new /8 that fail with CAPACITY at a full compact root, one at a time and several at
// once. Each unlinks and frees the /8 sub-record it made, so records in use return to their count
// and the top record's child word reads absent in host memory once the cache has written it back.
class kl_tb_test_cmd_failed_add_subrecord extends kl_tb_command_test;

  function new(kl_tb_env env);
    super.new(env);
    required = '{"cmd.ROUTE_ADD.CAPACITY", "change.subrecord_shared"};
  endfunction

  task records_in_use(output int unsigned count);
    bit [31:0] free;
    bit [31:0] deferred;
    wait_update_idle();
    env.write_ok(REG_FREE_SELECT, kl_tb_unit_audit::RECORD_CLASS);
    env.read_ok(REG_FREE_COUNT, free);
    env.read_ok(REG_DEFERRED_COUNT, deferred);
    count = kl_tb_unit_audit::RECORD_UNITS - free - deferred;
  endtask

  // the child record word of a /8 in the VRF's IPv4 top record, as host memory holds it
  task top_child_word(int unsigned vrf, int unsigned slash8, output bit [31:0] word);
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] address;
    env.read_ok(REG_RECORD_BASE_LO, low);
    env.read_ok(REG_RECORD_BASE_HI, high);
    address = {high, low} + 64'(2 * vrf) * 4096 + 64'(768 + slash8) * 4;
    word = 32'(env.host.memory.exists(address[63:4]) ?
               env.host.memory[address[63:4]] >> (32 * address[3:2]) : 0);
  endtask

  virtual task body();
    int unsigned held_first;
    int unsigned held_then;
    bit [31:0] word;

    configure_vrf(560, ACTION_DROP);
    start_traffic('{560}, 100, 100);
    // A /24 in every other /16 adds two runs each, so 256 of them fill the compact root. The last
    // goes alone, because adds of different /16s can publish out of command order and the full
    // root refuses whichever comes last.
    for (int unsigned i = 0; i < 256; i++) begin
      if (i == 255) env.commands.wait_idle();
      add(560, ipv4(20 + i / 128, 2 * (i % 128) + 1, 5, 0), 24, 17'(1 + i));
    end
    env.commands.wait_idle();
    records_in_use(held_first);

    // one at a time, below the root and at it, then four under one /8 at once
    add(560, ipv4(99, 1, 5, 0), 24, 17'(200), 1);
    add(560, ipv4(98, 0, 0, 0), 12, 17'(201), 1);
    for (int unsigned i = 0; i < 4; i++) add(560, ipv4(97, i + 1, 5, 0), 24, 17'(202 + i));
    env.commands.wait_idle();
    records_in_use(held_then);
    kl_tb_report::note(
        $sformatf("records in use: %0d before the failed adds, %0d after", held_first, held_then));
    if (held_then != held_first)
      kl_tb_report::fail(
          $sformatf("%0d records in use after failed adds, %0d before", held_then, held_first));

    // the record agent writes its dirty beats back once its clients have been idle
    env.wait_cycles(5000);
    for (int unsigned b = 97; b <= 99; b++) begin
      top_child_word(560, b, word);
      if (word[31])
        kl_tb_report::fail(
            $sformatf(
            "the top record links /8 %0d to record %0d after the failed adds", b, word[19:0]));
    end

    // with room, four adds under a new /8 at once share one sub-record
    for (int unsigned i = 0; i < 4; i++) remove(560, ipv4(20, 2 * i + 1, 5, 0), 24, 1);
    records_in_use(held_first);
    for (int unsigned i = 0; i < 4; i++) add(560, ipv4(96, i + 1, 5, 0), 24, 17'(210 + i));
    env.commands.wait_idle();
    records_in_use(held_then);
    kl_tb_report::note(
        $sformatf(
        "records in use: %0d before four adds under 96/8, %0d after", held_first, held_then));
    if (held_then != held_first + 5)
      kl_tb_report::fail($sformatf(
                         "%0d records in use after four adds under a new /8, expected %0d",
                         held_then,
                         held_first + 5
                         ));
    else kl_tb_coverage::hit("change.subrecord_shared");
    for (int unsigned i = 0; i < 4; i++) probe(560, ipv4(96, i + 1, 5, 0), 24);
    probe(560, ipv4(97, 0, 0, 0), 8, 20);
    wait_directed();
    stop_traffic();
    audit_units("at the end");
  endtask

endclass
