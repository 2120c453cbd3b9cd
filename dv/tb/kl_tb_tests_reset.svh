// Resets in the middle of route changes: commands in the FIFO and in the change contexts,
// host-memory reads and writes outstanding, an open transaction, completions not popped and the
// response port held. Every port is accessed in the first cycle after the reset, the block must
// come back empty, and the host memory fails the test on a read of a beat not written since the
// reset.
class kl_tb_test_reset_churn extends kl_tb_command_test;

  localparam int unsigned CLASSES = kl_tb_unit_audit::CLASSES + 3;

  bit [31:0] free_after_init[CLASSES];
  int unsigned resets;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 0;
    required = '{"reset.host_outstanding", "reset.completions_held", "reset.transaction_open"};
  endfunction

  virtual task run();
    env.host.check_unwritten = 1;
    env.watchdog = 6_000_000;
    env.start();
    env.reset(8);
    env.wait_init();
    read_free_counts(1);
    setup();
    body();
    env.commands.wait_idle();
    env.wait_lookups_done();
    closing_checks();
    kl_tb_report::note(env.commands.figures());
    kl_tb_report::note(env.model.commands.figures());
    finish();
  endtask

  // Every FREE_SELECT value as after initialization, nothing deferred: a pool's quarter class
  // reads four quarters a run line, its half class none, its line and leaf-backed classes the run
  // lines of categories F and L, and a list its units. The first reading is kept, and later
  // readings must equal it.
  local task read_free_counts(bit baseline);
    bit [31:0] free;
    bit [31:0] deferred;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      env.write_ok(REG_FREE_SELECT, 32'(c));
      env.read_ok(REG_FREE_COUNT, free);
      env.read_ok(REG_DEFERRED_COUNT, deferred);
      if (baseline) begin
        free_after_init[c] = free;
        if (free != kl_tb_unit_audit::initial_free(c) || deferred != 0)
          kl_tb_report::fail($sformatf(
                             "class %0d (%s) after the first initialization: FREE_COUNT %0d and DEFERRED_COUNT %0d, expected %0d and 0",
                             c, kl_tb_unit_audit::class_name(c), free, deferred,
                             kl_tb_unit_audit::initial_free(c)));
      end else if (free != free_after_init[c] || deferred != 0) begin
        kl_tb_report::fail($sformatf(
                           "class %0d after reset %0d: FREE_COUNT %0d and DEFERRED_COUNT %0d, after the first initialization %0d and 0",
                           c, resets, free, deferred, free_after_init[c]));
      end
    end
  endtask

  local task session(int unsigned first);
    int unsigned vrfs[$];
    compact_vrfs(first, 3, 10);
    vrfs = '{first, first + 1, first + 2};
    for (int unsigned i = 0; i < 120; i++) random_change(vrfs[i % 3], 3, 0, 80);
    env.commands.wait_idle();
    start_traffic(vrfs, 100, 100);
  endtask

  // changes in flight, then the reset
  local task reset_in_flight(int unsigned first, int unsigned hold);
    kl_tb_axil_item status;
    kl_tb_axil_item base_write;
    bit [31:0] value;
    bit [31:0] base_hi;
    int unsigned waited;

    send(transaction_command(OP_TXN_BEGIN, first + 1), 1);
    for (int unsigned i = 0; i < 4; i++) random_change(first + 1, 0, 0, 80);
    env.commands.hold_completions = 1;
    while (env.commands.collecting) env.wait_cycles(1);
    for (int unsigned i = 0; i < 24; i++) random_change(first + i % 3, 3, 0, 60);

    // response port held until the completion buffer fills, and completions left in the FIFO
    env.lookup.ready_percent = 0;
    env.wait_cycles(150);
    waited = 0;
    value = 0;
    while (value == 0 && waited < 20000) begin
      env.read_ok(REG_CPL_COUNT, value);
      env.wait_cycles(50);
      waited += 50;
    end
    waited = 0;
    while (env.host.reads.size() == 0 && env.host.write_responses.size() == 0
           && env.host.write_addresses.size() == 0 && waited < 4000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.host.reads.size() + env.host.write_responses.size() + env.host.write_addresses.size() > 0)
      kl_tb_coverage::hit("reset.host_outstanding");
    env.read_ok(REG_CPL_COUNT, value);
    if (value > 0) kl_tb_coverage::hit("reset.completions_held");
    kl_tb_coverage::hit("reset.transaction_open");
    kl_tb_report::note($sformatf(
                       "reset %0d for %0d cycles: %0d commands outstanding, %0d completions waiting, %0d host reads and %0d writes open, %0d lookups in flight",
                       resets + 1, hold, env.commands.outstanding.size(), value, env.host.reads.size()
                       + (env.host.read_active != null), env.host.write_addresses.size()
                       + env.host.write_responses.size(), env.lookup.in_flight.size()));

    env.reset_request = 1;
    resets++;
    env.wait_cycles(hold);

    // every port in the first cycle after the reset
    env.csr.max_delay = 0;
    base_hi = 32'(kl_tb_random::range(1, 255));
    status = env.csr.queue_read(REG_STATUS);
    base_write = env.csr.queue_write(REG_RECORD_BASE_HI, base_hi, 4'hf);
    env.lookup.directed.delete();
    env.lookup.random_left = 0;
    env.lookup.push(first, FAMILY_IPV4, ipv4(10, 1, 2, 3), 16'h1234);
    env.lookup.valid_percent = 100;
    env.lookup.ready_percent = 100;
    env.host.ready_percent = 100;
    env.reset_request = 0;
    while (env.in_reset) env.wait_cycles(1);
    if (!env.lookup.vif.req_valid || !env.lookup.vif.rsp_ready || !env.csr.vif.arvalid
        || !env.csr.vif.awvalid || !env.csr.vif.wvalid || !env.host.vif.arready
        || !env.host.vif.awready || !env.sys.rst_n)
      kl_tb_report::fail("not every port presented an access in the first cycle after reset");
    if (env.host.vif.rvalid || env.host.vif.bvalid)
      kl_tb_report::fail("host-memory response presented in the first cycle after reset");
    while (!status.done || !base_write.done) env.wait_cycles(1);
    env.csr.max_delay = 3;
    env.host.ready_percent = 80;
    if (status.response != RESP_OKAY || status.data != 32'h0)
      kl_tb_report::fail($sformatf("STATUS read %08h (response %0d) in the first cycle after reset",
                                   status.data, status.response));
    if (base_write.response != RESP_OKAY)
      kl_tb_report::fail("RECORD_BASE_HI write in the first cycle after reset not OKAY");

    // the block comes back empty
    env.commands.hold_completions = 0;
    env.commands.pushed = 0;
    env.commands.failed = 0;
    env.commands.running = 1;
    pools.delete();
    known.delete();
    tables.delete();
    env.lookup.generator.keys.delete();
    env.wait_init();
    env.wait_lookups_done();
    env.read_ok(REG_RECORD_BASE_HI, value);
    if (value != base_hi) kl_tb_report::fail("RECORD_BASE_HI write of the first cycle lost");
    env.read_ok(REG_CPL_COUNT, value);
    if (value != 0) kl_tb_report::fail($sformatf("CPL_COUNT %0d after reset", value));
    env.read_ok(REG_CMD_FREE, value);
    if (value != 64) kl_tb_report::fail($sformatf("CMD_FREE %0d after reset", value));
    env.read_ok(REG_FLIPS, value);
    if (value != 0) kl_tb_report::fail($sformatf("FLIPS %0d after reset", value));
    read_free_counts(0);
    env.write_ok(REG_RECORD_BASE_LO, 32'(kl_tb_random::next()) & 32'hffff_f000);
    next_hops(1, 2000);
    random_groups(1, 16, 1, 2000);

    // the open transaction is gone, and the old VRFs are disabled
    send(transaction_command(OP_TXN_COMMIT, first + 1), 1);
    for (int unsigned i = 0; i < 40; i++)
      env.lookup.push(first + i % 3, FAMILY_IPV4, kl_tb_random::bits128(), 16'(i));
    wait_directed();
  endtask

  virtual task body();
    int unsigned first;
    for (int unsigned round = 0; round < 3; round++) begin
      first = 600 + 4 * round;
      session(first);
      env.wait_cycles(kl_tb_random::range(100, 2000));
      reset_in_flight(first, round == 1 ? 1 : kl_tb_random::range(2, 12));
    end

    // after the last reset: changes that reread the records written since it
    first = 640;
    session(first);
    for (int unsigned i = 0; i < 300; i++) random_change(first + i % 3, 4, 0, 40);
    env.commands.wait_idle();
    env.wait_cycles(200);
    stop_traffic();
  endtask

endclass

// Resets while a record write burst waits for awready and wready, a record read waits for
// arready, responses wait on both slave ports and completions wait in the FIFO with the interrupt
// enabled. Every valid and ready output that the specification holds low in reset is checked
// between the edges of every reset cycle, the first included. Each reset is followed by accesses
// in the first cycle after it, a new initialization pass and reloaded tables.
class kl_tb_test_reset_master_valids extends kl_tb_command_test;

  localparam int unsigned SETUP_LIMIT = 20000;

  bit watching;
  int unsigned reset_cycles;

  function new(kl_tb_env env);
    super.new(env);
    interrupt_mode = 1;
    required = '{"reset.read_waiting", "reset.write_waiting", "reset.write_data_waiting"};
  endfunction

  // outputs that may be high while i_rst_n is low, by name
  local function string high_in_reset();
    string names;
    names = "";
    if (env.lookup.vif.req_ready) names = {names, " o_req_ready"};
    if (env.lookup.vif.rsp_valid) names = {names, " o_rsp_valid"};
    if (env.csr.vif.awready) names = {names, " o_s_axil_awready"};
    if (env.csr.vif.wready) names = {names, " o_s_axil_wready"};
    if (env.csr.vif.arready) names = {names, " o_s_axil_arready"};
    if (env.csr.vif.bvalid) names = {names, " o_s_axil_bvalid"};
    if (env.csr.vif.rvalid) names = {names, " o_s_axil_rvalid"};
    if (env.csr.vif.irq) names = {names, " o_irq"};
    if (env.host.vif.arvalid) names = {names, " o_m_axi_arvalid"};
    if (env.host.vif.awvalid) names = {names, " o_m_axi_awvalid"};
    if (env.host.vif.wvalid) names = {names, " o_m_axi_wvalid"};
    return names;
  endfunction

  // between the edges, after i_rst_n has been driven for the cycle
  local task watch_reset();
    int unsigned in_reset;
    string names;
    in_reset = 0;
    forever begin
      @(negedge env.sys.i_clk);
      if (env.sys.rst_n || !watching) begin
        in_reset = 0;
        continue;
      end
      in_reset++;
      reset_cycles++;
      names = high_in_reset();
      if (names != "")
        kl_tb_report::fail($sformatf(
                           "reset cycle %0d (i_rst_n driven low after edge %0d), high while i_rst_n is low:%s",
                           in_reset, env.cycle - in_reset + 1, names));
    end
  endtask

  // 0 arvalid, 1 awvalid, 2 wvalid
  local function bit master_valid(int unsigned which);
    case (which)
      0: return env.host.vif.arvalid === 1'b1;
      1: return env.host.vif.awvalid === 1'b1;
      default: return env.host.vif.wvalid === 1'b1;
    endcase
  endfunction

  local task wait_valid(int unsigned which, string what);
    int unsigned waited;
    waited = 0;
    while (!master_valid(which) && waited < SETUP_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!master_valid(which))
      kl_tb_report::fail($sformatf("%s not seen within %0d cycles", what, SETUP_LIMIT));
  endtask

  local task load(int unsigned first);
    int unsigned vrfs[$];
    compact_vrfs(first, 2, 24);
    vrfs = '{first, first + 1};
    for (int unsigned i = 0; i < 80; i++) random_change(vrfs[i % 2], 2, 0, 90);
    env.commands.wait_idle();
    start_traffic(vrfs, 100, 100);
  endtask

  // changes under way, then a write burst and a read each held at their ready
  local task hold_master(int unsigned first);
    int unsigned pushed;
    env.host.hold_writes = 1;
    pushed = 0;
    while (!master_valid(1) && pushed < 60) begin
      random_change(first + pushed % 2, 0, 0, 70);
      pushed++;
      env.wait_cycles(20);
    end
    wait_valid(1, "o_m_axi_awvalid with awready held low");
    env.host.hold_read_address = 1;
    while (!master_valid(0) && pushed < 120) begin
      random_change(first + pushed % 2, 0, 0, 50);
      pushed++;
      env.wait_cycles(20);
    end
    wait_valid(0, "o_m_axi_arvalid with arready held low");
    wait_valid(2, "o_m_axi_wvalid with wready held low");
    kl_tb_coverage::hit("reset.write_waiting");
    kl_tb_coverage::hit("reset.read_waiting");
    kl_tb_coverage::hit("reset.write_data_waiting");
  endtask

  local task reset_held_master(int unsigned first, int unsigned hold);
    kl_tb_axil_item status;
    kl_tb_axil_item held_read;
    kl_tb_axil_item held_write;
    kl_tb_axil_item base_write;
    bit [31:0] value;
    bit [31:0] base_hi;
    int unsigned waited;

    // a completion left in the FIFO raises the interrupt
    env.commands.hold_completions = 1;
    while (env.commands.collecting) env.wait_cycles(1);
    random_change(first, 0, 0, 50);
    waited = 0;
    while (!env.csr.irq && waited < SETUP_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!env.csr.irq) kl_tb_report::fail("o_irq not high with a completion waiting");
    hold_master(first);

    // responses waiting on both slave ports, the interrupt up
    env.lookup.ready_percent = 0;
    env.csr.ready_percent = 0;
    held_read = env.csr.queue_read(REG_CMD_FREE);
    held_write = env.csr.queue_write(REG_IRQ_ENABLE, 32'h1);
    env.wait_cycles(12);
    waited = 0;
    while ((!env.lookup.vif.req_ready || !env.csr.irq) && waited < 64) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!env.lookup.vif.req_ready || !env.csr.irq)
      kl_tb_report::fail("o_req_ready and o_irq not both high before the reset");
    kl_tb_report::note($sformatf(
                       "reset for %0d cycles, in the cycle before it%s high, %0d commands outstanding, %0d lookups in flight",
                       hold, high_in_reset(), env.commands.outstanding.size(),
                       env.lookup.in_flight.size()));
    if (!master_valid(0) || !master_valid(1) || !master_valid(2))
      kl_tb_report::fail("a held master valid dropped before the reset");

    env.reset_request = 1;
    env.wait_cycles(hold);

    // every port in the first cycle after the reset
    env.host.hold_writes = 0;
    env.host.hold_read_address = 0;
    env.csr.ready_percent = 70;
    env.csr.max_delay = 0;
    base_hi = 32'(kl_tb_random::range(1, 255));
    status = env.csr.queue_read(REG_STATUS);
    base_write = env.csr.queue_write(REG_RECORD_BASE_HI, base_hi, 4'hf);
    env.lookup.directed.delete();
    env.lookup.random_left = 0;
    env.lookup.push(first, FAMILY_IPV4, ipv4(10, 1, 2, 3), 16'h1234);
    env.lookup.valid_percent = 100;
    env.lookup.ready_percent = 100;
    env.host.ready_percent = 100;
    env.reset_request = 0;
    while (env.in_reset) env.wait_cycles(1);
    if (!env.lookup.vif.req_valid || !env.lookup.vif.rsp_ready || !env.csr.vif.arvalid
        || !env.csr.vif.awvalid || !env.csr.vif.wvalid || !env.host.vif.arready
        || !env.host.vif.awready || !env.sys.rst_n)
      kl_tb_report::fail("not every port presented an access in the first cycle after reset");
    while (!status.done || !base_write.done) env.wait_cycles(1);
    env.csr.max_delay = 3;
    env.host.ready_percent = 80;
    if (!held_read.aborted || !held_write.aborted)
      kl_tb_report::fail("a CSR access held at its response outlived the reset");
    if (status.response != RESP_OKAY || status.data != 32'h0)
      kl_tb_report::fail($sformatf("STATUS read %08h (response %0d) in the first cycle after reset",
                                   status.data, status.response));
    if (base_write.response != RESP_OKAY)
      kl_tb_report::fail("RECORD_BASE_HI write in the first cycle after reset not OKAY");

    // initialization again, then the tables from scratch
    env.commands.hold_completions = 0;
    env.commands.pushed = 0;
    env.commands.failed = 0;
    env.commands.running = 1;
    pools.delete();
    known.delete();
    tables.delete();
    env.lookup.generator.keys.delete();
    env.wait_init();
    env.wait_lookups_done();
    env.read_ok(REG_RECORD_BASE_HI, value);
    if (value != base_hi) kl_tb_report::fail("RECORD_BASE_HI write of the first cycle lost");
    env.read_ok(REG_CMD_FREE, value);
    if (value != 64) kl_tb_report::fail($sformatf("CMD_FREE %0d after reset", value));
    env.write_ok(REG_RECORD_BASE_LO, 32'(kl_tb_random::next()) & 32'hffff_f000);
    env.write_ok(REG_IRQ_ENABLE, 32'h1);
    next_hops(1, 2000);
    random_groups(1, 16, 1, 2000);
  endtask

  virtual task body();
    int unsigned first;
    env.host.check_unwritten = 1;
    watching = 1;
    fork
      watch_reset();
    join_none
    for (int unsigned round = 0; round < 2; round++) begin
      first = 760 + 4 * round;
      load(first);
      env.wait_cycles(kl_tb_random::range(100, 1000));
      reset_held_master(first, round == 0 ? kl_tb_random::range(4, 10) : 1);
    end

    // reloaded tables after the last reset
    first = 780;
    load(first);
    for (int unsigned i = 0; i < 120; i++) random_change(first + i % 2, 3, 0, 50);
    env.commands.wait_idle();
    for (int unsigned i = 0; i < 200; i++)
      env.lookup.push(first + i % 2, FAMILY_IPV4, kl_tb_random::bits128(), 16'(i));
    wait_directed();
    env.wait_cycles(200);
    stop_traffic();
    kl_tb_report::note($sformatf("%0d reset cycles checked", reset_cycles));
    if (reset_cycles == 0) kl_tb_report::fail("no reset cycle checked");
  endtask

endclass
