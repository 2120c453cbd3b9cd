module kl_record_agent_tb;
  import kl_record_pkg::*;
  import kl_record_agent_tb_pkg::*;

  localparam int unsigned WAIT_LIMIT = 400_000;
  localparam int unsigned QUIET_CYCLES = 200;
  // a cache word is 32 data bits and 7 check bits
  localparam int unsigned CODE_W = 39;
  localparam int unsigned CHURN_BASE = PRIVATE_BASE + 1000;
  localparam int unsigned CHURN_RECORDS = 64;
  // a beat-state line is 32 data bits and 7 check bits, at {slot, group}
  localparam int unsigned STATE_CODE_W = 39;
  localparam int unsigned MEMORY_STATE = 53;
  // a streamed read of cached beats: one beat a cycle after a start of at most this many cycles
  localparam int unsigned STREAM_START = 16;

  logic clk;

  kl_record_agent_if #(
      .CLIENTS (CLIENTS),
      .RECORD_W(TB_RECORD_W)
  ) vif ();

  kl_env env;

  kl_record_agent #(
      .NUM_CLIENTS(CLIENTS),
      .RECORD_W   (TB_RECORD_W)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (vif.rst_n),
      .i_record_base      (vif.record_base),
      .i_request_valid    (vif.request_valid),
      .o_request_ready    (vif.request_ready),
      .i_request_op       (vif.request_op),
      .i_request_record   (vif.request_record),
      .i_request_new      (vif.request_new),
      .i_request_slot     (vif.request_slot),
      .i_request_beat     (vif.request_beat),
      .i_request_last     (vif.request_last),
      .i_request_data     (vif.request_data),
      .i_request_strobe   (vif.request_strobe),
      .o_response_valid   (vif.response_valid),
      .o_response_status  (vif.response_status),
      .o_response_slot    (vif.response_slot),
      .o_response_beat    (vif.response_beat),
      .o_response_data    (vif.response_data),
      .o_response_last    (vif.response_last),
      .o_fatal_host_memory(vif.fatal_host_memory),
      .o_fatal_record     (vif.fatal_record),
      .o_host_error       (vif.host_error),
      .o_ecc              (vif.ecc),
      .o_m_axi_arvalid    (vif.arvalid),
      .i_m_axi_arready    (vif.arready),
      .o_m_axi_arid       (vif.arid),
      .o_m_axi_araddr     (vif.araddr),
      .o_m_axi_arlen      (vif.arlen),
      .o_m_axi_arsize     (vif.arsize),
      .o_m_axi_arburst    (vif.arburst),
      .o_m_axi_arcache    (vif.arcache),
      .o_m_axi_arprot     (vif.arprot),
      .o_m_axi_arqos      (vif.arqos),
      .o_m_axi_arlock     (vif.arlock),
      .i_m_axi_rvalid     (vif.rvalid),
      .o_m_axi_rready     (vif.rready),
      .i_m_axi_rid        (vif.rid),
      .i_m_axi_rdata      (vif.rdata),
      .i_m_axi_rresp      (vif.rresp),
      .i_m_axi_rlast      (vif.rlast),
      .o_m_axi_awvalid    (vif.awvalid),
      .i_m_axi_awready    (vif.awready),
      .o_m_axi_awid       (vif.awid),
      .o_m_axi_awaddr     (vif.awaddr),
      .o_m_axi_awlen      (vif.awlen),
      .o_m_axi_awsize     (vif.awsize),
      .o_m_axi_awburst    (vif.awburst),
      .o_m_axi_awcache    (vif.awcache),
      .o_m_axi_awprot     (vif.awprot),
      .o_m_axi_awqos      (vif.awqos),
      .o_m_axi_awlock     (vif.awlock),
      .o_m_axi_wvalid     (vif.wvalid),
      .i_m_axi_wready     (vif.wready),
      .o_m_axi_wdata      (vif.wdata),
      .o_m_axi_wstrb      (vif.wstrb),
      .o_m_axi_wlast      (vif.wlast),
      .i_m_axi_bvalid     (vif.bvalid),
      .o_m_axi_bready     (vif.bready),
      .i_m_axi_bid        (vif.bid),
      .i_m_axi_bresp      (vif.bresp)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(negedge clk) begin
    if (env != null) env.step();
  end

  // requests
  function automatic kl_op open_op(input int unsigned record, input bit create = 1'b0);
    kl_op op;
    op = new(RECORD_OPEN, record);
    op.create = create;
    return op;
  endfunction

  function automatic kl_op read_op(input int unsigned record, input int unsigned first,
                                   input int unsigned last);
    kl_op op;
    op = new(RECORD_READ, record, first, last);
    return op;
  endfunction

  function automatic kl_op write_op(input int unsigned record, input int unsigned beat,
                                    input bit [BEAT_WORDS-1:0] strobe = '1);
    kl_op op;
    op = new(RECORD_WRITE, record, beat);
    op.strobe = strobe;
    return op;
  endfunction

  function automatic kl_op close_op(input int unsigned record);
    kl_op op;
    op = new(RECORD_CLOSE, record);
    return op;
  endfunction

  function automatic void push(input int unsigned k, input kl_op op);
    env.client[k].script.push_back(op);
  endfunction

  function automatic int unsigned reads_of(input int unsigned record);
    return env.host.read_count.exists(record) ? env.host.read_count[record] : 0;
  endfunction

  // waiting
  task automatic wait_clients(input string what);
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!env.clients_idle() && (waited < WAIT_LIMIT));
    kl_check::check(waited < WAIT_LIMIT, $sformatf("%s: clients finish", what));
  endtask

  task automatic wait_quiet(input string what);
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while ((quiet < QUIET_CYCLES) && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
      quiet = env.host.idle() ? quiet + 1 : 0;
    end
    kl_check::check(waited < WAIT_LIMIT, $sformatf("%s: host memory traffic ends", what));
  endtask

  task automatic stop_random(input string what);
    for (int unsigned k = 0; k < CLIENTS; k++) env.client[k].stopping = 1'b1;
    wait_clients(what);
    for (int unsigned k = 0; k < CLIENTS; k++) begin
      env.client[k].random_mode = 1'b0;
      env.client[k].stopping = 1'b0;
    end
    wait_quiet(what);
  endtask

  task automatic start_random();
    for (int unsigned k = 0; k < CLIENTS; k++) begin
      env.client[k].random_mode = 1'b1;
      env.client[k].stopping = 1'b0;
    end
  endtask

  // reset asserted just after a rising edge, released just after one
  task automatic reset_block(input int unsigned length);
    @(posedge clk);
    #1;
    vif.rst_n = 1'b0;
    env.reset();
    repeat (length) @(posedge clk);
    #1;
    vif.rst_n = 1'b1;
  endtask

  // two flipped data bits in one word of a cache line
  task automatic corrupt(input int unsigned slot, input int unsigned beat, input int unsigned word);
    logic [RECORD_SLOT_W+BEAT_W-1:0] line;
    line = (RECORD_SLOT_W + BEAT_W)'(slot * SPEC_BEATS + beat);
    dut.u_cache_ram.mem_r[line][word*CODE_W] = ~dut.u_cache_ram.mem_r[line][word*CODE_W];
    dut.u_cache_ram.mem_r[line][word*CODE_W+1] = ~dut.u_cache_ram.mem_r[line][word*CODE_W+1];
  endtask

  // two flipped bits in the beat-state word of a slot's group
  task automatic corrupt_state(input int unsigned slot, input int unsigned group);
    int unsigned line;
    line = slot * (SPEC_BEATS / SPEC_BURST) + group;
    dut.u_slots.u_state_ram.mem_r[line][0] = ~dut.u_slots.u_state_ram.mem_r[line][0];
    dut.u_slots.u_state_ram.mem_r[line][1] = ~dut.u_slots.u_state_ram.mem_r[line][1];
  endtask

  // a new record with one beat written, written back and closed
  task automatic written_record(input int unsigned record, input int unsigned beat,
                                input string what);
    push(0, open_op(record, 1'b1));
    push(0, write_op(record, beat));
    push(0, close_op(record));
    wait_clients(what);
    wait_quiet({what, " write-back"});
  endtask

  // reads of whole records that push other beat-state lines out of use
  task automatic touch_lines(input int unsigned k, input string what);
    for (int unsigned i = 0; i < 3; i++) begin
      push(k, open_op(PRIVATE_BASE + 2600 + i, 1'b1));
      push(k, read_op(PRIVATE_BASE + 2600 + i, 0, SPEC_BEATS - 1));
      push(k, close_op(PRIVATE_BASE + 2600 + i));
    end
    wait_clients(what);
  endtask

  // the write-back bursts expected for a record whose dirty beats are given: one burst for
  // every run of groups that hold one
  function automatic void expected_bursts(input bit dirty[int unsigned], ref int unsigned first[$],
                                          ref int unsigned beats[$]);
    bit group_dirty[SPEC_BEATS/SPEC_BURST];
    int unsigned run;
    foreach (group_dirty[g]) group_dirty[g] = 1'b0;
    foreach (dirty[b]) group_dirty[b/SPEC_BURST] = 1'b1;
    first.delete();
    beats.delete();
    run = 0;
    for (int unsigned g = 0; g <= SPEC_BEATS / SPEC_BURST; g++) begin
      if ((g < SPEC_BEATS / SPEC_BURST) && group_dirty[g]) begin
        run++;
      end else if (run != 0) begin
        first.push_back((g - run) * SPEC_BURST);
        beats.push_back(run * SPEC_BURST);
        run = 0;
      end
    end
  endfunction

  // the write bursts of a record logged since mark, in address order
  function automatic void bursts_since(input int unsigned record, input int unsigned mark,
                                       ref int unsigned first[$], ref int unsigned beats[$],
                                       ref int unsigned strobed);
    int unsigned index[$];
    first.delete();
    beats.delete();
    strobed = 0;
    foreach (env.host.burst_record[i]) begin
      if ((i >= mark) && (env.host.burst_record[i] == record)) index.push_back(i);
    end
    index.sort() with (env.host.burst_first[item]);
    foreach (index[i]) begin
      first.push_back(env.host.burst_first[index[i]]);
      beats.push_back(env.host.burst_beats[index[i]]);
      strobed += env.host.burst_strobed[index[i]];
    end
  endfunction

  // tests
  task automatic test_basics();
    int unsigned reads_before;
    int unsigned private_record;
    int unsigned seven_reads;
    int unsigned private_reads;
    $display("test basics");
    private_record = PRIVATE_BASE + 500;

    // an absent top record and a new record start empty, with no read
    reads_before   = env.host.total_reads;
    push(0, open_op(7));
    push(0, read_op(7, 0, SPEC_BEATS - 1));
    push(0, write_op(7, 3));
    push(0, read_op(7, 3, 3));
    push(1, open_op(private_record, 1'b1));
    push(1, read_op(private_record, 10, 20));
    push(1, write_op(private_record, 10, 4'b0101));
    push(1, read_op(private_record, 8, 12));
    wait_clients("empty records");
    kl_check::check(env.host.total_reads == reads_before, "empty records read nothing");
    kl_check::check(env.client[0].read_data.size() == 1, "top record read");

    // a second holder shares the slot and sees the first one's write
    push(2, open_op(7));
    push(2, read_op(7, 0, 15));
    push(2, close_op(7));
    wait_clients("shared open");
    push(0, close_op(7));
    push(1, close_op(private_record));
    wait_clients("close");
    wait_quiet("first write-back");
    env.check_host_copy();

    // enough new records to evict everything, each written back whole
    for (int unsigned i = 0; i < CHURN_RECORDS; i++) begin
      push(2 + i % 3, open_op(CHURN_BASE + i, 1'b1));
      push(2 + i % 3, write_op(CHURN_BASE + i, i % SPEC_BEATS));
      push(2 + i % 3, close_op(CHURN_BASE + i));
    end
    wait_clients("churn");
    wait_quiet("churn write-back");
    env.check_host_copy();

    // evicted records come back from host memory
    seven_reads   = reads_of(7);
    private_reads = reads_of(private_record);
    push(0, open_op(7));
    push(0, read_op(7, 3, 3));
    push(1, open_op(private_record));
    push(1, write_op(private_record, 200, 4'b0011));
    push(1, read_op(private_record, 200, 200));
    push(1, read_op(private_record, 10, 10));
    wait_clients("reopen");
    kl_check::check(reads_of(7) == seven_reads + 1, "evicted top record read from host memory");
    kl_check::check(reads_of(private_record) == private_reads + 2,
                    "partial write to an uncached beat reads the beat first");
    push(0, close_op(7));
    push(1, close_op(private_record));
    wait_clients("close");
    wait_quiet("second write-back");
    env.check_host_copy();
  endtask

  task automatic test_stream();
    int unsigned first_reads;
    int unsigned second_reads;
    longint unsigned started;
    $display("test stream");
    env.host.max_outstanding_reads = 0;
    first_reads = reads_of(CHURN_BASE + 1);
    second_reads = reads_of(CHURN_BASE + 2);
    push(3, open_op(CHURN_BASE + 1));
    push(3, read_op(CHURN_BASE + 1, 0, SPEC_BEATS - 1));
    push(4, open_op(CHURN_BASE + 2));
    push(4, read_op(CHURN_BASE + 2, 0, SPEC_BEATS - 1));
    started = env.cycle;
    wait_clients("stream");
    $display("two whole records streamed from host memory in %0d cycles", env.cycle - started);
    kl_check::check(env.client[3].read_data.size() == int'(SPEC_BEATS), "whole record streamed");
    kl_check::check(env.client[4].read_data.size() == int'(SPEC_BEATS), "whole record streamed");
    kl_check::check(reads_of(CHURN_BASE + 1) == first_reads + SPEC_BEATS / SPEC_BURST,
                    "whole record read in bursts of 16");
    kl_check::check(reads_of(CHURN_BASE + 2) == second_reads + SPEC_BEATS / SPEC_BURST,
                    "whole record read in bursts of 16");
    kl_check::check(env.host.max_outstanding_reads == SPEC_READS, $sformatf(
                    "eight reads outstanding (reached %0d)", env.host.max_outstanding_reads));
    push(3, close_op(CHURN_BASE + 1));
    push(4, close_op(CHURN_BASE + 2));
    wait_clients("close");
  endtask

  // A record's dirty beats go out in one burst per run of dirty groups, with strobes on the
  // dirty beats alone. A new record goes out whole.
  task automatic test_bursts();
    int unsigned record;
    int unsigned mark;
    int unsigned first[$];
    int unsigned beats[$];
    int unsigned seen_first[$];
    int unsigned seen_beats[$];
    int unsigned strobed;
    bit dirty[int unsigned];
    $display("test bursts");
    record = PRIVATE_BASE + 7000;
    mark   = env.host.burst_record.size();
    push(6, open_op(record, 1'b1));
    push(6, close_op(record));
    wait_clients("new record");
    wait_quiet("new record write-back");
    bursts_since(record, mark, seen_first, seen_beats, strobed);
    kl_check::check(
        (seen_first.size() == 1) && (seen_first[0] == 0) && (seen_beats[0] == SPEC_BEATS),
        $sformatf("new record written in one burst (%0d bursts)", seen_first.size()));

    dirty = '{3: 1'b1, 20: 1'b1, 31: 1'b1, 90: 1'b1, 95: 1'b1, 255: 1'b1};
    mark  = env.host.burst_record.size();
    push(6, open_op(record));
    foreach (dirty[b]) push(6, write_op(record, b));
    push(6, close_op(record));
    wait_clients("scattered writes");
    wait_quiet("scattered write-back");
    expected_bursts(dirty, first, beats);
    bursts_since(record, mark, seen_first, seen_beats, strobed);
    kl_check::check((seen_first == first) && (seen_beats == beats), $sformatf(
                    "%0d bursts for %0d runs of dirty groups", seen_first.size(), first.size()));
    kl_check::check(strobed == dirty.size(), $sformatf(
                    "%0d beats written for %0d dirty beats", strobed, dirty.size()));
    env.check_host_copy();
  endtask

  // Cached beats stream at one beat a cycle while other clients read the same way.
  task automatic test_cached_stream();
    int unsigned record;
    longint unsigned took;
    $display("test cached stream");
    record = CHURN_BASE + 1;
    push(3, open_op(record));
    push(3, read_op(record, 0, 191));
    for (int unsigned k = 0; k < 3; k++) push(k, open_op(CHURN_BASE + 2));
    push(0, read_op(CHURN_BASE + 2, 0, 63));
    wait_clients("warm read");
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned i = 0; i < 60; i++)
      push(k, read_op(CHURN_BASE + 2, (i * 7 + k) % 64, (i * 7 + k) % 64));
    end
    push(3, read_op(record, 0, 191));
    wait_clients("cached stream");
    took = env.client[3].finish_cycle - env.client[3].accept_cycle;
    $display("192 cached beats streamed in %0d cycles", took);
    kl_check::check(env.client[3].read_data.size() == 192, "cached span read whole");
    kl_check::check(took <= 192 + STREAM_START, $sformatf(
                    "192 cached beats in %0d cycles, at most %0d", took, 192 + STREAM_START));
    push(3, close_op(record));
    for (int unsigned k = 0; k < 3; k++) push(k, close_op(CHURN_BASE + 2));
    wait_clients("close");
  endtask

  // An uncorrectable beat-state word of a clean group is taken as not cached and read again from
  // host memory. In a dirty group it stops changes.
  task automatic test_state_ecc();
    int unsigned record;
    int unsigned slot;
    int unsigned reads_before;
    int unsigned events_before;
    $display("test state ecc");
    record = PRIVATE_BASE + 2500;
    written_record(record, 5, "state ecc record");

    push(0, open_op(record));
    push(0, read_op(record, 0, 31));
    wait_clients("state ecc open");
    slot = env.client[0].slot_for(record);
    touch_lines(1, "clean group out of use");
    corrupt_state(slot, 0);
    reads_before  = reads_of(record);
    events_before = env.ecc_uncorrectable;
    push(0, read_op(record, 4, 6));
    wait_clients("clean state ecc read");
    kl_check::check(env.client[0].last_status == RECORD_OK, "clean group read");
    kl_check::check(reads_of(record) == reads_before + 1, "clean group read from host memory");
    kl_check::check(env.ecc_uncorrectable == events_before + 1,
                    "uncorrectable state word reported");
    kl_check::check(
        (env.ecc_last_memory == MEMORY_STATE)
                    && (env.ecc_last_line == slot * (SPEC_BEATS / SPEC_BURST)),
        $sformatf(
        "state error reported as memory %0d line %0d", env.ecc_last_memory, env.ecc_last_line));
    kl_check::check(!vif.fatal_record, "clean group state error is not fatal");

    push(0, write_op(record, 20));
    wait_clients("state ecc dirty write");
    touch_lines(1, "dirty group out of use");
    corrupt_state(slot, 1);
    env.fatal_allowed = 1'b1;
    push(0, read_op(record, 20, 20));
    wait_clients("dirty state ecc read");
    kl_check::check(vif.fatal_record, "dirty group state error is fatal");
    push(0, close_op(record));
    wait_clients("close");
    wait_quiet("write-back after state error");
  endtask

  task automatic test_read_error();
    $display("test read error");
    env.host.fail_read_record = CHURN_BASE + 10;
    push(3, open_op(CHURN_BASE + 10));
    push(3, read_op(CHURN_BASE + 10, 40, 40));
    push(4, open_op(CHURN_BASE + 11));
    push(4, read_op(CHURN_BASE + 11, 40, 40));
    push(5, open_op(CHURN_BASE + 12));
    push(5, read_op(CHURN_BASE + 12, 0, 99));
    wait_clients("read errors");
    kl_check::check(env.client[3].last_status == RECORD_HOST_ERROR, "failed read reported");
    kl_check::check(env.client[4].last_status == RECORD_OK, "other client's read unaffected");
    kl_check::check(env.client[5].last_status == RECORD_OK, "other client's stream unaffected");

    env.host.fail_read_record = CHURN_BASE + 12;
    push(5, read_op(CHURN_BASE + 12, 100, SPEC_BEATS - 1));
    push(5, close_op(CHURN_BASE + 12));
    push(5, open_op(CHURN_BASE + 13));
    push(5, read_op(CHURN_BASE + 13, 5, 5));
    wait_clients("stream error");
    kl_check::check(env.client[5].host_failures == 1, "failed stream reported once");
    kl_check::check(env.client[5].last_status == RECORD_OK, "read after a failed stream");

    env.host.fail_read_record = -1;
    push(3, read_op(CHURN_BASE + 10, 40, 40));
    wait_clients("read retry");
    kl_check::check(env.client[3].last_status == RECORD_OK, "read succeeds once host recovers");
    push(3, close_op(CHURN_BASE + 10));
    push(4, close_op(CHURN_BASE + 11));
    push(5, close_op(CHURN_BASE + 13));
    wait_clients("close");
    wait_quiet("read error write-back");
    env.check_host_copy();
  endtask

  // A partial write to a beat not cached reads the beat first. A read error there is retried,
  // because the write may carry a change that is already published, and after eight failed
  // reads the agent stops with a fatal host-memory status.
  task automatic test_write_fetch_error();
    int unsigned record;
    int unsigned reads_before;
    $display("test write fetch error");
    record = PRIVATE_BASE + 6000;
    push(6, open_op(record, 1'b1));
    push(6, write_op(record, 50));
    push(6, close_op(record));
    for (int unsigned i = 0; i < 40; i++) begin
      push(2 + i % 3, open_op(CHURN_BASE + 300 + i, 1'b1));
      push(2 + i % 3, close_op(CHURN_BASE + 300 + i));
    end
    wait_clients("write fetch churn");
    wait_quiet("write fetch churn write-back");

    env.host.fail_next_read_record = int'(record);
    reads_before = reads_of(record);
    push(6, open_op(record));
    push(6, write_op(record, 50, 4'b0110));
    push(6, read_op(record, 50, 50));
    push(6, close_op(record));
    wait_clients("write over a failed fetch");
    kl_check::check(reads_of(record) == reads_before + 2, $sformatf(
                    "failed fetch read again (%0d reads)", reads_of(record) - reads_before));
    kl_check::check(env.client[6].host_failures == 0, "write over a failed fetch completes");
    wait_quiet("write fetch write-back");
    env.check_host_copy();
  endtask

  task automatic test_write_fetch_fatal();
    int unsigned record;
    int unsigned reads_before;
    $display("test write fetch fatal");
    record = PRIVATE_BASE + 6000;
    push(6, open_op(record, 1'b1));
    push(6, write_op(record, 60));
    push(6, close_op(record));
    for (int unsigned i = 0; i < 40; i++) begin
      push(2 + i % 3, open_op(CHURN_BASE + 400 + i, 1'b1));
      push(2 + i % 3, close_op(CHURN_BASE + 400 + i));
    end
    wait_clients("write fetch fatal churn");
    wait_quiet("write fetch fatal churn write-back");

    env.host.fail_read_record = int'(record);
    env.fatal_allowed = 1'b1;
    reads_before = reads_of(record);
    push(6, open_op(record));
    push(6, write_op(record, 60, 4'b0001));
    wait_clients("write over a failing record");
    kl_check::check(vif.fatal_host_memory, "persistent fetch failure is fatal");
    kl_check::check(env.client[6].last_status == RECORD_STOPPED, "write stopped after fatal");
    kl_check::check(reads_of(record) == reads_before + SPEC_ATTEMPTS, $sformatf(
                    "fetch tried %0d times", reads_of(record) - reads_before));
    push(6, close_op(record));
    wait_clients("close");
    env.host.fail_read_record = -1;
  endtask

  task automatic test_random(input string name, input int unsigned length,
                             input int unsigned read_errors, input int unsigned write_errors,
                             input bit full_reads);
    $display("test %s", name);
    env.host.read_error_percent = read_errors;
    env.host.write_error_percent = write_errors;
    env.host.max_outstanding_reads = 0;
    start_random();
    repeat (length) @(negedge clk);
    stop_random(name);
    env.host.read_error_percent  = 0;
    env.host.write_error_percent = 0;
    env.check_host_copy();
    if (full_reads) begin
      kl_check::check(
          env.host.max_outstanding_reads == SPEC_READS, $sformatf(
          "%s: eight reads outstanding (reached %0d)", name, env.host.max_outstanding_reads));
    end
    $display("%s: %0d host reads, %0d host writes, %0d host errors", name, env.host.total_reads,
             env.host.total_writes, env.host.host_errors);
  endtask

  // a fill from host memory never replaces a beat written in the cache meanwhile
  task automatic test_fill_merge();
    int unsigned record;
    int unsigned reads_before;
    int unsigned waited;
    $display("test fill merge");
    record = CHURN_BASE + 30;
    push(7, open_op(record));
    push(7, write_op(record, 3));
    push(7, read_op(record, 0, 15));
    push(8, open_op(record));
    wait_clients("fill merge open");
    reads_before = reads_of(record);
    push(8, read_op(record, 16, 31));
    waited = 0;
    while ((reads_of(
        record
    ) == reads_before) && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    push(7, write_op(record, 20));
    push(7, write_op(record, 21, 4'b0110));
    push(7, read_op(record, 16, 31));
    wait_clients("fill merge");
    kl_check::check(reads_of(record) == reads_before + 1, "writes wait for the fill in flight");
    push(7, close_op(record));
    push(8, close_op(record));
    wait_clients("close");
    wait_quiet("fill merge write-back");
    env.check_host_copy();
  endtask

  // Reads still in flight when their request failed must not land in the record once it has
  // been opened again as new.
  task automatic test_late_fill();
    int unsigned record;
    int unsigned reads_before;
    $display("test late fill");
    record = PRIVATE_BASE + 5000;
    push(5, open_op(record, 1'b1));
    for (int unsigned b = 80; b < 84; b++) push(5, write_op(record, b));
    push(5, close_op(record));
    for (int unsigned i = 0; i < 40; i++) begin
      push(2 + i % 3, open_op(CHURN_BASE + 100 + i, 1'b1));
      push(2 + i % 3, write_op(CHURN_BASE + 100 + i, 1));
      push(2 + i % 3, close_op(CHURN_BASE + 100 + i));
    end
    wait_clients("late fill churn");
    wait_quiet("late fill churn write-back");

    env.host.min_latency = 300;
    env.host.max_latency = 300;
    env.host.fail_next_read_record = int'(record);
    reads_before = reads_of(record);
    push(5, open_op(record));
    push(5, read_op(record, 0, SPEC_BEATS - 1));
    push(5, close_op(record));
    push(5, open_op(record, 1'b1));
    push(5, read_op(record, 64, 95));
    push(5, close_op(record));
    wait_clients("late fill");
    kl_check::check(env.client[5].host_failures != 0, "stream fails on its first burst");
    kl_check::check(reads_of(record) > reads_before + 1, "reads ahead were in flight");
    env.host.min_latency = 50;
    env.host.max_latency = 400;
    wait_quiet("late fill write-back");
    env.check_host_copy();
  endtask

  // every slot held: an open waits for a close, then for the write-back of the closed record
  task automatic test_full();
    int unsigned waited;
    int unsigned freed;
    $display("test full");
    for (int unsigned k = 0; k < SPEC_SLOTS / 4; k++) begin
      for (int unsigned i = 0; i < 4; i++) push(k, open_op(PRIVATE_BASE + 4000 + 4 * k + i, 1'b1));
    end
    wait_clients("fill every slot");
    push(8, open_op(PRIVATE_BASE + 4100, 1'b1));
    repeat (2000) @(negedge clk);
    kl_check::check(env.client[8].busy, "open waits while every slot is held");
    freed = env.client[0].slot_for(PRIVATE_BASE + 4000);
    push(0, write_op(PRIVATE_BASE + 4000, 9));
    push(0, close_op(PRIVATE_BASE + 4000));
    waited = 0;
    while (env.client[8].busy && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    kl_check::check(env.client[8].last_status == RECORD_OK, "open completes after a close");
    kl_check::check(env.client[8].slot_for(PRIVATE_BASE + 4100) == freed,
                    "open takes the freed slot");
    for (int unsigned k = 0; k < SPEC_SLOTS / 4; k++) begin
      for (int unsigned i = (k == 0) ? 1 : 0; i < 4; i++) begin
        push(k, close_op(PRIVATE_BASE + 4000 + 4 * k + i));
      end
    end
    push(8, close_op(PRIVATE_BASE + 4100));
    wait_clients("release every slot");
    wait_quiet("full write-back");
    env.check_host_copy();
  endtask

  // a record reopened during its write-back is reused, and its missing beats wait for the
  // write-back to finish before they are read
  task automatic test_reuse();
    int unsigned record;
    int unsigned offered;
    int unsigned waited;
    int unsigned reads_before;
    $display("test reuse");
    record = CHURN_BASE + 20;
    push(6, open_op(record));
    push(6, write_op(record, 0));
    push(6, close_op(record));
    wait_clients("reuse record");
    waited  = 0;
    offered = 0;
    while ((offered != record) && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
      if (vif.awvalid) offered = env.host.record_of(vif.awaddr);
    end
    kl_check::check(offered == record, "write-back of the closed record starts");
    reads_before = reads_of(record);
    push(6, open_op(record));
    push(6, read_op(record, 0, 0));
    push(6, read_op(record, 100, 130));
    push(6, close_op(record));
    wait_clients("reuse during write-back");
    kl_check::check(reads_of(record) == reads_before + 3, "only the missing beats are read");
    wait_quiet("reuse write-back");
    env.check_host_copy();
  endtask

  task automatic test_reset();
    int unsigned top_reads;
    $display("test reset");

    // top record 9 exists in host memory before the reset
    push(0, open_op(9));
    push(0, write_op(9, 1));
    push(0, close_op(9));
    wait_clients("top record");
    wait_quiet("top record write-back");

    start_random();
    env.host.read_error_percent = 2;
    repeat ($urandom_range(3000, 1500)) @(negedge clk);
    reset_block(3);
    env.host.read_error_percent = 0;

    // in the first cycle after reset, the top record opens empty and is not read
    top_reads = reads_of(9);
    push(0, open_op(9));
    push(0, read_op(9, 0, 3));
    push(0, write_op(9, 2));
    push(0, close_op(9));
    wait_clients("top record after reset");
    kl_check::check(reads_of(9) == top_reads, "absent top record not read after reset");

    start_random();
    repeat (4000) @(negedge clk);
    stop_random("after reset");
    env.check_host_copy();
  endtask

  task automatic test_ecc();
    int unsigned record;
    int unsigned slot;
    int unsigned reads_before;
    int unsigned events_before;
    $display("test ecc");
    record = PRIVATE_BASE + 2000;
    written_record(record, 5, "ecc record");

    // clean beat: dropped and read again
    push(0, open_op(record));
    wait_clients("ecc open");
    slot = env.client[0].slot_for(record);
    corrupt(slot, 5, 0);
    reads_before  = reads_of(record);
    events_before = env.ecc_uncorrectable;
    push(0, read_op(record, 4, 12));
    wait_clients("clean ecc read");
    kl_check::check(env.client[0].last_status == RECORD_OK, "clean beat reread");
    kl_check::check(reads_of(record) == reads_before + 1, "clean beat read from host memory");
    kl_check::check(env.ecc_uncorrectable == events_before + 1, "uncorrectable error reported");
    kl_check::check(!vif.fatal_record, "clean beat error is not fatal");

    // dirty beat: fatal record error, changes stop
    push(0, write_op(record, 7));
    wait_clients("dirty write");
    corrupt(slot, 7, 1);
    env.fatal_allowed = 1'b1;
    env.client[0].ecc_allowed = 1'b1;
    env.host.partial_strobe_allowed = 1'b1;
    push(0, read_op(record, 7, 7));
    push(0, open_op(record + 1, 1'b1));
    wait_clients("dirty ecc read");
    kl_check::check(vif.fatal_record, "dirty beat error is fatal");
    kl_check::check(env.client[0].last_status == RECORD_STOPPED, "open refused after fatal");
    push(0, close_op(record));
    wait_clients("close");
    wait_quiet("write-back after record error");
    kl_check::check(env.host.memory[beat_key(record, 7)][BEAT_WORD_W+:BEAT_WORD_W] == '0,
                    "uncorrectable word not written to host memory");
    env.client[0].ecc_allowed = 1'b0;
    env.host.partial_strobe_allowed = 1'b0;
  endtask

  task automatic test_write_fatal();
    int unsigned record;
    int unsigned waited;
    int unsigned most;
    int unsigned over;
    $display("test write fatal");

    // a record another client holds, not in the cache
    push(1, open_op(PRIVATE_BASE + 3001, 1'b1));
    push(1, write_op(PRIVATE_BASE + 3001, 0));
    push(1, close_op(PRIVATE_BASE + 3001));
    for (int unsigned i = 0; i < 40; i++) begin
      push(2 + i % 3, open_op(CHURN_BASE + 200 + i, 1'b1));
      push(2 + i % 3, close_op(CHURN_BASE + 200 + i));
    end
    wait_clients("fatal churn");
    push(1, open_op(PRIVATE_BASE + 3001));
    push(1, read_op(PRIVATE_BASE + 3001, 0, 0));
    wait_clients("held record");

    record = PRIVATE_BASE + 3000;
    env.host.fail_write_record = int'(record);
    env.fatal_allowed = 1'b1;
    push(0, open_op(record, 1'b1));
    push(0, write_op(record, 0));
    push(0, close_op(record));
    wait_clients("failing record");
    waited = 0;
    while (!vif.fatal_host_memory && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    kl_check::check(vif.fatal_host_memory, "persistent write failure is fatal");
    wait_quiet("failing writes");
    most = 0;
    over = 0;
    foreach (env.host.write_attempts[key]) begin
      if ((key >> BEAT_W) == 64'(record)) begin
        if (env.host.write_attempts[key] > most) most = env.host.write_attempts[key];
        if (env.host.write_attempts[key] > SPEC_ATTEMPTS) over++;
      end
    end
    kl_check::check(most == SPEC_ATTEMPTS, $sformatf("a write tried %0d times", most));
    kl_check::check(over == 0, "no write tried more than eight times");
    kl_check::check(
        env.host_error_pulses == env.host.host_errors, $sformatf(
        "host error pulses %0d, error responses %0d", env.host_error_pulses, env.host.host_errors));
    push(1, read_op(PRIVATE_BASE + 3001, 16, 16));
    wait_clients("read after fatal");
    kl_check::check(env.client[1].last_status == RECORD_STOPPED, "miss refused after fatal");
    push(1, read_op(PRIVATE_BASE + 3001, 0, 0));
    wait_clients("hit after fatal");
    kl_check::check(
        (env.client[1].last_status == RECORD_OK) && (env.client[1].read_data.size() == 1),
        "cached beat read after fatal");
    push(1, open_op(7));
    wait_clients("open after fatal");
    kl_check::check(env.client[1].last_status == RECORD_STOPPED, "open refused after fatal");
    env.host.fail_write_record = -1;
  endtask

  initial begin
    vif.rst_n = 1'b0;
    vif.record_base = RECORD_BASE;
    env = new(vif);
    env.reset();
    repeat (4) @(posedge clk);
    #1;
    vif.rst_n = 1'b1;

    test_basics();
    test_stream();
    test_bursts();
    test_cached_stream();
    test_read_error();
    test_write_fetch_error();
    test_fill_merge();
    test_late_fill();
    test_full();
    test_reuse();
    test_random("random", 100000, 2, 4, 1'b1);
    test_reset();
    reset_block(2);
    test_ecc();
    reset_block(2);
    test_state_ecc();
    reset_block(2);
    kl_check::check(!vif.fatal_record && !vif.fatal_host_memory, "reset clears fatal status");
    test_write_fatal();
    reset_block(2);
    test_write_fetch_fatal();
    reset_block(2);
    test_random("random after fatal", 20000, 0, 2, 1'b0);

    $display("%0d passed, %0d failed", kl_check::passed, kl_check::failed);
    $finish;
  end

endmodule
