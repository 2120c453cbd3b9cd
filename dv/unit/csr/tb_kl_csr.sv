module tb_kl_csr;
  import kl_pkg::*;
  import kl_csr_tb_pkg::*;

  localparam bit BUILD_B = 1'b1;
  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;
  localparam logic [31:0] FREE_COUNT_BASE = 32'h0012_3400;
  localparam logic [31:0] DEFERRED_COUNT_BASE = 32'h0000_5600;

  // counter slots inside kl_csr, used only to preset a counter near saturation
  localparam int unsigned SLOT_ECC_CORRECTED = 0;
  localparam int unsigned SLOT_HOST_ERRORS = 5;

  // command ram array geometry
  localparam int unsigned RAM_LINE_W = $clog2(FIFO_DEPTH);
  localparam int unsigned RAM_BIT_W = $clog2(COMMAND_WORDS * SECDED_CODE_W);

  logic clk;
  int unsigned init_length;
  int unsigned reset_cycle;
  bit reset_quiet;
  bit traffic_stop;

  kl_csr_if vif (.clk(clk));

  kl_axil_master master;
  kl_csr_model model;
  kl_command_sink sink;
  kl_completion_source source;

  kl_csr #(
      .NUM_ECC_SOURCES(ECC_SOURCES),
      .BUILD_B        (BUILD_B)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (vif.rst_n),
      .i_s_axil_awvalid   (vif.awvalid),
      .o_s_axil_awready   (vif.awready),
      .i_s_axil_awaddr    (vif.awaddr),
      .i_s_axil_awprot    (vif.awprot),
      .i_s_axil_wvalid    (vif.wvalid),
      .o_s_axil_wready    (vif.wready),
      .i_s_axil_wdata     (vif.wdata),
      .i_s_axil_wstrb     (vif.wstrb),
      .o_s_axil_bvalid    (vif.bvalid),
      .i_s_axil_bready    (vif.bready),
      .o_s_axil_bresp     (vif.bresp),
      .i_s_axil_arvalid   (vif.arvalid),
      .o_s_axil_arready   (vif.arready),
      .i_s_axil_araddr    (vif.araddr),
      .i_s_axil_arprot    (vif.arprot),
      .o_s_axil_rvalid    (vif.rvalid),
      .i_s_axil_rready    (vif.rready),
      .o_s_axil_rdata     (vif.rdata),
      .o_s_axil_rresp     (vif.rresp),
      .o_irq              (vif.irq),
      .i_init_active      (vif.init_active),
      .i_init_index       (vif.init_index),
      .i_init_done        (vif.init_done),
      .o_cmd_valid        (vif.cmd_valid),
      .i_cmd_ready        (vif.cmd_ready),
      .o_cmd              (vif.cmd),
      .o_cmd_ecc_error    (vif.cmd_ecc_error),
      .i_cpl_valid        (vif.cpl_valid),
      .o_cpl_ready        (vif.cpl_ready),
      .i_cpl              (vif.cpl),
      .i_fatal_host_memory(vif.fatal_host_memory),
      .i_fatal_free_list  (vif.fatal_free_list),
      .i_fatal_record     (vif.fatal_record),
      .i_ecc              (vif.ecc),
      .i_host_error       (vif.host_error),
      .i_flip             (vif.flip),
      .i_unit_leaks       (vif.unit_leaks),
      .o_free_select      (vif.free_select),
      .i_free_count       (vif.free_count),
      .i_deferred_count   (vif.deferred_count),
      .o_record_base      (vif.record_base),
      .o_scrub_enable     (vif.scrub_enable)
  );

  // clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // initialization pass, run the way the front end runs it
  always @(posedge clk) begin
    if (!vif.rst_n) begin
      vif.init_active <= 1'b1;
      vif.init_index  <= '0;
      vif.init_done   <= 1'b0;
    end else if (vif.init_active) begin
      if (vif.init_index == INIT_INDEX_W'(init_length - 1)) begin
        vif.init_active <= 1'b0;
        vif.init_done   <= 1'b1;
      end else begin
        vif.init_index <= vif.init_index + 1'b1;
      end
    end
  end

  // allocator counts follow the selected class
  assign vif.free_count = FREE_COUNT_BASE ^ {24'b0, vif.free_select};
  assign vif.deferred_count = DEFERRED_COUNT_BASE ^ {24'b0, vif.free_select};

  // outputs while in reset; the dispatcher-side ones are registered, so they follow one edge later
  initial begin
    forever begin
      @(negedge clk);
      if (!vif.rst_n) begin
        reset_cycle++;
        if (vif.awready || vif.wready || vif.arready || vif.bvalid || vif.rvalid || vif.irq) begin
          reset_quiet = 1'b0;
        end
        if ((reset_cycle > 1) && (vif.cpl_ready || vif.cmd_valid)) reset_quiet = 1'b0;
      end else begin
        reset_cycle = 0;
      end
      if (model != null) model.init_done = vif.init_done;
    end
  end

  // helpers
  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic void idle_events();
    vif.ecc = '0;
    vif.host_error = 1'b0;
    vif.flip = 1'b0;
    vif.unit_leaks = '0;
  endfunction

  task automatic apply_reset(input int unsigned edges, input int unsigned length);
    @(posedge clk);
    vif.rst_n <= 1'b0;
    reset_quiet = 1'b1;
    vif.fatal_host_memory = 1'b0;
    vif.fatal_free_list = 1'b0;
    vif.fatal_record = 1'b0;
    repeat (edges) @(posedge clk);
    init_length = length;
    vif.rst_n <= 1'b1;
    model.reset();
    kl_check::check(reset_quiet, "handshake outputs low during reset");
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    logic [1:0] expected;
    bit aborted;
    master.write(addr, data, strb, resp, aborted);
    if (aborted) return;
    expected = model.write(addr, data, strb);
    kl_check::equal(64'(resp), 64'(expected), $sformatf(
                    "bresp of write %h to %03h with strobe %b", data, addr, strb));
  endtask

  task automatic read_reg(input logic [11:0] addr);
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] expected_data;
    logic [1:0] expected_resp;
    bit aborted;
    master.read(addr, data, resp, aborted);
    if (aborted) return;
    model.read(addr, expected_data, expected_resp);
    kl_check::equal(64'(resp), 64'(expected_resp), $sformatf("rresp of %03h", addr));
    kl_check::equal(64'(data), 64'(expected_data), $sformatf("rdata of %03h", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    logic [1:0] resp;
    bit aborted;
    master.read(addr, data, resp, aborted);
    kl_check::check(!aborted && (resp == RESP_OKAY) && (data == value), $sformatf(
                    "%s: read %h resp %b, expected %h", what, data, resp, value));
  endtask

  function automatic void check_outputs(input string what);
    kl_check::equal(64'(vif.scrub_enable), 64'(model.scrub_enable), {what, ": o_scrub_enable"});
    kl_check::equal(vif.record_base, {model.record_base_hi, model.record_base_lo, 12'h000}, {
                    what, ": o_record_base"});
    kl_check::equal(64'(vif.free_select), 64'(model.free_select), {what, ": o_free_select"});
    kl_check::equal(64'(vif.irq), 64'(model.irq()), {what, ": o_irq"});
  endfunction

  task automatic push_command(input bit randomize_all);
    for (int unsigned w = 0; w < COMMAND_WORDS; w++) begin
      if (traffic_stop) return;
      if (randomize_all || ($urandom_range(0, 3) == 0)) begin
        write_reg(A_CMD_WORD0 + 12'(4 * w), $urandom);
      end
    end
    if (!traffic_stop) write_reg(A_CMD_PUSH, $urandom);
  endtask

  task automatic wait_drain(input string what);
    int unsigned limit;
    limit = 10_000;
    while (((model.cmd_level != 0) || vif.cmd_valid) && (limit != 0)) begin
      @(negedge clk);
      limit--;
    end
    kl_check::check(limit != 0, {what, ": command fifo drained"});
  endtask

  task automatic wait_init_done();
    while (!vif.init_done) @(negedge clk);
  endtask

  // compare what the dispatcher took with what was pushed, one entry flagged if bad_index is set
  function automatic void compare_commands(input string what, input int bad_index = -1);
    kl_check::equal(64'(sink.received.size()), 64'(model.expected_commands.size()), {
                    what, ": commands taken"});
    foreach (model.expected_commands[i]) begin
      bit error_expected;
      if (i >= sink.received.size()) break;
      error_expected = (i == bad_index);
      kl_check::equal(64'(sink.received_error[i]), 64'(error_expected), $sformatf(
                      "%s: ecc error flag of command %0d", what, i));
      if (!error_expected) begin
        string message;
        message = $sformatf(
            "%s: command %0d is %h, expected %h",
            what,
            i,
            sink.received[i],
            model.expected_commands[i]
        );
        kl_check::check(sink.received[i] === model.expected_commands[i], message);
      end
    end
    sink.clear();
    model.expected_commands.delete();
  endfunction

  function automatic ecc_event_t random_event(input int unsigned percent);
    ecc_event_t event_value;
    event_value = '0;
    event_value.corrected = ($urandom_range(0, 99) < percent);
    event_value.uncorrectable = ($urandom_range(0, 99) < percent / 2);
    event_value.memory = 8'($urandom);
    event_value.line = 24'($urandom);
    return event_value;
  endfunction

  task automatic drive_events(input int unsigned cycles, input int unsigned percent);
    ecc_event_t events[$];
    for (int unsigned c = 0; (c < cycles) && !traffic_stop; c++) begin
      @(negedge clk);
      events.delete();
      for (int unsigned s = 0; s < ECC_SOURCES; s++) begin
        vif.ecc[s] = random_event(percent);
        events.push_back(vif.ecc[s]);
      end
      vif.host_error = ($urandom_range(0, 99) < percent);
      vif.flip = ($urandom_range(0, 99) < percent);
      vif.unit_leaks = ($urandom_range(0, 99) < percent) ? 8'($urandom_range(1, 144)) : '0;
      if (vif.rst_n) begin
        model.ecc_cycle(events);
        if (vif.host_error) model.host_error();
        if (vif.flip) model.flip();
        model.leaks(vif.unit_leaks);
      end
    end
    @(negedge clk);
    idle_events();
  endtask

  // command ram line whose stored codewords match a command
  function automatic int find_command_line(input command_t command);
    int line;
    int match_count;
    line = -1;
    match_count = 0;
    for (int l = 0; l < int'(FIFO_DEPTH); l++) begin
      bit same;
      same = 1'b1;
      for (int unsigned w = 0; w < COMMAND_WORDS; w++) begin
        logic [SECDED_CODE_W-1:0] stored;
        logic [SECDED_CODE_W-1:0] expected;
        stored   = dut.u_command_ram.mem_r[l][w*SECDED_CODE_W+:SECDED_CODE_W];
        expected = secded_encode(command[32*w+:32]);
        if (stored !== expected) same = 1'b0;
      end
      if (same) begin
        line = l;
        match_count++;
      end
    end
    kl_check::check(match_count == 1, $sformatf(
                    "command stored in exactly one line (found %0d)", match_count));
    return line;
  endfunction

  function automatic void flip_bit(input logic [RAM_LINE_W-1:0] line,
                                   input logic [RAM_BIT_W-1:0] position);
    dut.u_command_ram.mem_r[line][position] = ~dut.u_command_ram.mem_r[line][position];
  endfunction

  // tests
  task automatic test_first_cycle_access();
    logic [31:0] data;
    logic [1:0] resp;
    bit aborted;
    $display("test: access in the first cycle after reset");
    apply_reset(3, 300);
    master.max_delay = 0;
    fork
      begin
        master.read(A_ID, data, resp, aborted);
        kl_check::check(!aborted && (resp == RESP_OKAY) && (data == ID_VALUE), $sformatf(
                        "first-cycle read of ID: %h resp %b", data, resp));
      end
      write_reg(A_CONTROL, 32'h0);
    join
    master.max_delay = 4;
    read_expect(A_CONTROL, 32'h0, "CONTROL after first-cycle write");
    wait_cycles(2);
    check_outputs("first-cycle write");
  endtask

  task automatic test_reset_values();
    $display("test: reset values");
    apply_reset($urandom_range(1, 4), 2000);
    foreach (MAPPED[i]) read_reg(MAPPED[i]);
    read_expect(A_ID, ID_VALUE, "ID");
    read_expect(A_VERSION, {15'b0, BUILD_B, 8'd1, 8'd0}, "VERSION");
    read_expect(A_CONTROL, 32'h1, "CONTROL reset value");
    read_expect(A_CMD_FREE, 32'd64, "CMD_FREE reset value");
    read_expect(A_STATUS, 32'h0, "STATUS during initialization");
    check_outputs("reset values");
    wait_init_done();
    wait_cycles(2);
    read_expect(A_STATUS, 32'h1, "STATUS after initialization");
  endtask

  task automatic test_register_access();
    $display("test: random register access");
    sink.ready_percent = 0;
    repeat (600) begin
      logic [11:0] addr;
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 70) addr = MAPPED[$urandom_range(0, NUM_MAPPED-1)];
      else if (pick < 85) addr = 12'($urandom);
      else addr = MAPPED[$urandom_range(0, NUM_MAPPED-1)] + 12'($urandom_range(1, 3));
      if ($urandom_range(0, 1) == 0) begin
        logic [3:0] strb;
        strb = ($urandom_range(0, 99) < 85) ? 4'hF : 4'($urandom);
        write_reg(addr, $urandom, strb);
        wait_cycles(2);
        check_outputs("random write");
      end else begin
        read_reg(addr);
      end
    end
    sink.ready_percent = 100;
    wait_drain("random access");
    compare_commands("random access");
  endtask

  task automatic test_concurrent_channels();
    logic [11:0] stable_registers[7];
    $display("test: read and write channels together");
    stable_registers = '{
        A_ID,
        A_VERSION,
        A_CONTROL,
        A_RECORD_BASE_LO,
        A_RECORD_BASE_HI,
        A_CPL_COUNT,
        A_CMD_FREE
    };
    master.max_delay = 2;
    fork
      repeat (150) begin
        int unsigned pick;
        pick = $urandom_range(0, 9);
        if (pick < 8) write_reg(A_CMD_WORD0 + 12'(4 * pick), $urandom);
        else if (pick == 8) write_reg(A_FREE_SELECT, $urandom);
        else write_reg(A_RECORD_BASE_LO, $urandom, 4'($urandom_range(0, 14)));
      end
      repeat (150) read_reg(stable_registers[$urandom_range(0, 6)]);
    join
    master.max_delay = 4;
    for (int unsigned w = 0; w < COMMAND_WORDS; w++) read_reg(A_CMD_WORD0 + 12'(4 * w));
    read_reg(A_FREE_SELECT);
    read_reg(A_FREE_COUNT);
    read_reg(A_DEFERRED_COUNT);
    wait_cycles(2);
    check_outputs("concurrent channels");
  endtask

  task automatic test_command_stream();
    $display("test: command stream with a random-ready dispatcher");
    sink.ready_percent = 50;
    repeat (200) begin
      while (model.cmd_level >= 56) @(negedge clk);
      push_command(1'b0);
    end
    wait_drain("random ready stream");
    compare_commands("random ready stream");
    read_reg(A_CMD_ACCEPTED);
    read_reg(A_CMD_FREE);
    read_reg(A_STATUS);

    // queued commands leave one per cycle
    sink.ready_percent = 0;
    repeat (40) push_command(1'b0);
    wait_cycles(5);
    read_reg(A_CMD_FREE);
    read_reg(A_STATUS);
    sink.ready_percent = 100;
    wait_drain("full-rate drain");
    for (int i = 1; i < sink.taken_cycle.size(); i++) begin
      kl_check::check(sink.taken_cycle[i] == sink.taken_cycle[i-1] + 1, $sformatf(
                      "full-rate drain: command %0d taken %0d cycles after the previous",
                      i,
                      sink.taken_cycle[i] - sink.taken_cycle[i-1]
                      ));
    end
    compare_commands("full-rate drain");
    read_reg(A_CMD_ACCEPTED);
  endtask

  task automatic test_overflow();
    $display("test: command fifo overflow");
    sink.ready_percent = 0;
    write_reg(A_IRQ_ENABLE, 32'h8);
    for (int unsigned i = 0; i < FIFO_DEPTH; i++) begin
      write_reg(A_CMD_WORD0, 32'h1000 + i);
      write_reg(A_CMD_PUSH, $urandom);
    end
    read_reg(A_CMD_FREE);
    read_reg(A_STATUS);
    read_expect(A_CMD_FREE, 32'd0, "CMD_FREE at 64 commands");
    write_reg(A_CMD_WORD0, 32'hDEAD);
    write_reg(A_CMD_PUSH, $urandom);
    read_expect(A_CMD_OVERFLOW, 32'd1, "CMD_OVERFLOW after a push at full");
    read_reg(A_IRQ_STATUS);
    wait_cycles(2);
    check_outputs("overflow interrupt");
    kl_check::check(vif.irq, "o_irq raised by the overflow");
    write_reg(A_IRQ_STATUS, 32'h8);
    read_reg(A_IRQ_STATUS);
    wait_cycles(2);
    check_outputs("overflow acknowledged");
    write_reg(A_CMD_OVERFLOW, $urandom);
    read_reg(A_CMD_OVERFLOW);
    sink.ready_percent = 60;
    wait_drain("overflow");
    compare_commands("overflow");
    read_reg(A_CMD_FREE);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  function automatic completion_t random_completion();
    completion_t completion;
    completion = completion_t'({$urandom, $urandom});
    completion.status = status_e'(($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 9));
    return completion;
  endfunction

  task automatic pop_completions();
    int unsigned limit;
    limit = 20_000;
    while (((model.completions.size() != 0) || (source.pending.size() != 0)) && (limit != 0)) begin
      if (model.completions.size() == 0) begin
        @(negedge clk);
        limit--;
        continue;
      end
      read_reg(A_CPL_WORD0);
      read_reg(A_CPL_WORD1);
      write_reg(A_CPL_POP, $urandom);
    end
    kl_check::check(limit != 0, "completions drained");
  endtask

  task automatic test_completions();
    $display("test: completion fifo and interrupt");
    write_reg(A_IRQ_ENABLE, 32'h1);
    source.valid_percent = 60;
    repeat (20) source.pending.push_back(random_completion());
    while (source.pending.size() != 0) @(negedge clk);
    wait_cycles(3);
    read_reg(A_CPL_COUNT);
    read_reg(A_STATUS);
    read_reg(A_IRQ_STATUS);
    read_reg(A_CMD_FAILED);
    check_outputs("completions waiting");
    kl_check::check(vif.irq, "o_irq raised by a waiting completion");
    pop_completions();
    read_reg(A_CPL_WORD0);
    read_reg(A_CPL_COUNT);
    write_reg(A_CPL_POP, $urandom);
    wait_cycles(2);
    check_outputs("completions drained");

    // full fifo holds the producer
    source.valid_percent = 100;
    repeat (70) source.pending.push_back(random_completion());
    while (model.completions.size() < FIFO_DEPTH) @(negedge clk);
    wait_cycles(10);
    kl_check::equal(64'(model.completions.size()), 64'(FIFO_DEPTH), "completions taken at full");
    kl_check::check(!vif.cpl_ready && vif.cpl_valid, "o_cpl_ready low at 64 completions");
    read_reg(A_CPL_COUNT);
    read_reg(A_STATUS);
    pop_completions();
    read_reg(A_CPL_COUNT);
    read_reg(A_CMD_FAILED);
    write_reg(A_CMD_FAILED, $urandom);
    read_reg(A_CMD_FAILED);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_counters();
    ecc_event_t events[$];
    logic [31:0] expected_last;
    $display("test: counters and ecc log");
    write_reg(A_IRQ_ENABLE, 32'h2);
    drive_events(300, 20);
    wait_cycles(6);
    foreach (MAPPED[i]) begin
      if (MAPPED[i] >= A_ECC_CORRECTED && MAPPED[i] <= A_UNIT_LEAKS) read_reg(MAPPED[i]);
    end
    read_reg(A_IRQ_STATUS);
    check_outputs("ecc events");

    // lowest source wins within a cycle
    @(negedge clk);
    for (int unsigned s = 0; s < ECC_SOURCES; s++) vif.ecc[s] = random_event(0);
    vif.ecc[0].corrected = 1'b1;
    vif.ecc[1].uncorrectable = 1'b1;
    vif.ecc[1].corrected = 1'b1;
    vif.ecc[3].uncorrectable = 1'b1;
    vif.ecc[4].uncorrectable = 1'b1;
    events.delete();
    for (int unsigned s = 0; s < ECC_SOURCES; s++) events.push_back(vif.ecc[s]);
    model.ecc_cycle(events);
    expected_last = {vif.ecc[1].memory, vif.ecc[1].line};
    @(negedge clk);
    idle_events();
    wait_cycles(5);
    read_expect(A_ECC_LAST, expected_last, "ECC_LAST from the lowest source");
    read_reg(A_ECC_LAST);
    read_reg(A_ECC_CORRECTED);
    read_reg(A_ECC_UNCORRECTABLE);

    // clear by a write of any value, except the log
    foreach (MAPPED[i]) begin
      if ((MAPPED[i] >= A_ECC_CORRECTED) && (MAPPED[i] <= A_UNIT_LEAKS)) begin
        write_reg(MAPPED[i], $urandom);
        read_reg(MAPPED[i]);
      end
    end
    write_reg(A_IRQ_STATUS, 32'h2);
    read_reg(A_IRQ_STATUS);
    wait_cycles(2);
    check_outputs("ecc interrupt acknowledged");

    // saturation, with the counters preset close to the top
    @(negedge clk);
    dut.counter_r[SLOT_ECC_CORRECTED] = 32'hFFFF_FFFE;
    dut.counter_r[SLOT_HOST_ERRORS] = 32'hFFFF_FFFF;
    model.ecc_corrected = 32'hFFFF_FFFE;
    model.host_errors = 32'hFFFF_FFFF;
    for (int unsigned s = 0; s < ECC_SOURCES; s++) vif.ecc[s] = random_event(0);
    vif.ecc[0].corrected = 1'b1;
    vif.ecc[2].corrected = 1'b1;
    vif.ecc[4].corrected = 1'b1;
    vif.host_error = 1'b1;
    events.delete();
    for (int unsigned s = 0; s < ECC_SOURCES; s++) events.push_back(vif.ecc[s]);
    model.ecc_cycle(events);
    model.host_error();
    @(negedge clk);
    idle_events();
    wait_cycles(5);
    read_expect(A_ECC_CORRECTED, 32'hFFFF_FFFF, "ECC_CORRECTED saturates");
    read_expect(A_HOST_ERRORS, 32'hFFFF_FFFF, "HOST_ERRORS saturates");
    write_reg(A_ECC_CORRECTED, 32'h0);
    write_reg(A_HOST_ERRORS, 32'h0);
    read_reg(A_ECC_CORRECTED);
    read_reg(A_HOST_ERRORS);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_fatal();
    $display("test: fatal status");
    write_reg(A_IRQ_ENABLE, 32'h4);
    @(negedge clk);
    vif.fatal_free_list = 1'b1;
    model.fatal_levels(3'b010);
    wait_cycles(3);
    read_reg(A_STATUS);
    read_reg(A_IRQ_STATUS);
    check_outputs("fatal free list");
    write_reg(A_IRQ_STATUS, 32'h4);
    wait_cycles(3);
    read_reg(A_IRQ_STATUS);
    check_outputs("fatal acknowledged while held");
    @(negedge clk);
    vif.fatal_host_memory = 1'b1;
    model.fatal_levels(3'b011);
    @(negedge clk);
    vif.fatal_host_memory = 1'b0;
    wait_cycles(3);
    read_reg(A_STATUS);
    read_reg(A_IRQ_STATUS);
    check_outputs("fatal host memory pulse");
    @(negedge clk);
    vif.fatal_record = 1'b1;
    model.fatal_levels(3'b110);
    wait_cycles(3);
    read_reg(A_STATUS);
    write_reg(A_IRQ_STATUS, 32'hE);
    read_reg(A_IRQ_STATUS);
    wait_cycles(2);
    check_outputs("fatal record");
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_init_gating();
    $display("test: commands held during initialization");
    apply_reset(2, 1500);
    sink.ready_percent = 100;
    master.max_delay   = 0;
    write_reg(A_CMD_WORD0, 32'h0000_0A01);
    write_reg(A_CMD_PUSH, 32'h0);
    master.max_delay = 4;
    repeat (9) push_command(1'b1);
    read_reg(A_CMD_FREE);
    read_expect(A_STATUS, 32'h000A_0000, "STATUS with ten commands during initialization");
    kl_check::check(!vif.init_done && (sink.received.size() == 0),
                    "no command taken before initialization ended");
    wait_init_done();
    wait_drain("initialization");
    compare_commands("initialization");
  endtask

  task automatic test_command_ecc();
    int line[$];
    int corrected_index;
    int bad_index;
    int unsigned word;
    int unsigned first;
    int unsigned second;
    ecc_event_t command_event;
    ecc_event_t events[$];
    $display("test: ecc errors in the command ram");
    apply_reset(2, 1200);
    sink.ready_percent = 100;
    wait_cycles(70);
    repeat (8) push_command(1'b1);
    kl_check::check(!vif.init_done, "commands staged during initialization");
    foreach (model.expected_commands[i])
      line.push_back(find_command_line(model.expected_commands[i]));
    corrected_index = 2;
    bad_index = 5;

    // one flipped bit anywhere in a codeword is corrected
    word = $urandom_range(0, COMMAND_WORDS - 1);
    flip_bit(RAM_LINE_W'(line[corrected_index]), RAM_BIT_W'(word * SECDED_CODE_W + $urandom_range(
             0, SECDED_CODE_W - 1)));

    // two flipped bits in one word are flagged
    word   = $urandom_range(0, COMMAND_WORDS - 1);
    first  = $urandom_range(0, SECDED_CODE_W - 1);
    second = (first + $urandom_range(1, SECDED_CODE_W - 1)) % SECDED_CODE_W;
    flip_bit(RAM_LINE_W'(line[bad_index]), RAM_BIT_W'(word * SECDED_CODE_W + first));
    flip_bit(RAM_LINE_W'(line[bad_index]), RAM_BIT_W'(word * SECDED_CODE_W + second));

    command_event = '0;
    command_event.corrected = 1'b1;
    command_event.memory = MEMORY_COMMAND;
    command_event.line = 24'(line[corrected_index]);
    events = {command_event};
    model.ecc_cycle(events);
    command_event = '0;
    command_event.uncorrectable = 1'b1;
    command_event.memory = MEMORY_COMMAND;
    command_event.line = 24'(line[bad_index]);
    events = {command_event};
    model.ecc_cycle(events);

    write_reg(A_IRQ_ENABLE, 32'h2);
    wait_init_done();
    wait_drain("command ecc");
    compare_commands("command ecc", bad_index);
    wait_cycles(5);
    read_expect(A_ECC_CORRECTED, 32'd1, "ECC_CORRECTED after a corrected command word");
    read_expect(A_ECC_UNCORRECTABLE, 32'd1, "ECC_UNCORRECTABLE after a flagged command word");
    read_expect(A_ECC_LAST, {MEMORY_COMMAND, 24'(line[bad_index])}, "ECC_LAST of the command ram");
    read_reg(A_IRQ_STATUS);
    check_outputs("command ecc");
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic run_traffic();
    logic [11:0] stable_registers[7];
    stable_registers = '{
        A_ID,
        A_VERSION,
        A_CONTROL,
        A_IRQ_ENABLE,
        A_RECORD_BASE_LO,
        A_RECORD_BASE_HI,
        A_FREE_SELECT
    };
    fork
      while (!traffic_stop) begin
        if (model.cmd_level < 56) push_command(1'b0);
        else @(negedge clk);
      end
      while (!traffic_stop) read_reg(stable_registers[$urandom_range(0, 6)]);
      while (!traffic_stop) begin
        if (source.pending.size() < 4) source.pending.push_back(random_completion());
        @(negedge clk);
      end
      while (!traffic_stop) drive_events(10, 10);
    join
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] data;
    logic [1:0] resp;
    bit aborted;
    $display("test: reset in mid-traffic");
    for (int round = 0; round < 8; round++) begin
      wait_init_done();
      sink.ready_percent   = 30;
      source.valid_percent = 50;
      write_reg(A_IRQ_ENABLE, 32'hF);
      write_reg(A_CONTROL, 32'h0);
      traffic_stop = 1'b0;
      fork
        run_traffic();
        begin
          wait_cycles($urandom_range(20, 400));
          traffic_stop = 1'b1;
          apply_reset($urandom_range(1, 4), 200 + $urandom_range(0, 200));
        end
      join
      idle_events();

      // the first cycle after reset
      master.max_delay = 0;
      fork
        begin
          master.read(A_CMD_FREE, data, resp, aborted);
          kl_check::check(!aborted && (resp == RESP_OKAY) && (data == 32'd64), $sformatf(
                          "first-cycle read of CMD_FREE after a reset in traffic: %h", data));
        end
        write_reg(A_CMD_WORD0, 32'h0000_0B01 + round);
      join
      master.max_delay = 4;
      foreach (MAPPED[i]) if (MAPPED[i] != A_STATUS) read_reg(MAPPED[i]);
      check_outputs("after reset in traffic");
      wait_init_done();
      wait_cycles(30);
      kl_check::check(sink.received.size() == 0, "no command from before the reset");
      repeat (5) push_command(1'b0);
      wait_drain("after reset");
      compare_commands("after reset");
      source.pending.push_back(random_completion());
      while (source.pending.size() != 0) @(negedge clk);
      pop_completions();
    end
  endtask

  // sequence
  initial begin
    vif.rst_n = 1'b0;
    vif.fatal_host_memory = 1'b0;
    vif.fatal_free_list = 1'b0;
    vif.fatal_record = 1'b0;
    idle_events();
    traffic_stop = 1'b0;
    init_length = 300;
    model = new(BUILD_B, FREE_COUNT_BASE, DEFERRED_COUNT_BASE);
    master = new(vif);
    sink = new(vif, model);
    source = new(vif, model);
    master.idle_write();
    master.idle_read();
    fork
      sink.run();
      source.run();
    join_none

    test_first_cycle_access();
    test_reset_values();
    test_register_access();
    test_concurrent_channels();
    test_command_stream();
    test_overflow();
    test_completions();
    test_counters();
    test_fatal();
    test_init_gating();
    test_command_ecc();
    test_reset_in_traffic();

    $display("%0d passed, %0d failed", kl_check::passed, kl_check::failed);
    if (kl_check::failed != 0) $fatal(1);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("FAIL timeout after %0d cycles", TIMEOUT_CYCLES);
    $display("%0d passed, %0d failed", kl_check::passed, kl_check::failed + 1);
    $fatal(1);
  end

endmodule
