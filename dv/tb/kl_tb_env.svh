// register offsets
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_VERSION = 12'h004;
localparam bit [11:0] REG_STATUS = 12'h008;
localparam bit [11:0] REG_CONTROL = 12'h00c;
localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
localparam bit [11:0] REG_RECORD_BASE_LO = 12'h018;
localparam bit [11:0] REG_RECORD_BASE_HI = 12'h01c;
localparam bit [11:0] REG_CMD_WORD0 = 12'h020;
localparam bit [11:0] REG_CMD_PUSH = 12'h040;
localparam bit [11:0] REG_CMD_FREE = 12'h044;
localparam bit [11:0] REG_CPL_WORD0 = 12'h048;
localparam bit [11:0] REG_CPL_WORD1 = 12'h04c;
localparam bit [11:0] REG_CPL_POP = 12'h050;
localparam bit [11:0] REG_CPL_COUNT = 12'h054;
localparam bit [11:0] REG_ECC_CORRECTED = 12'h060;
localparam bit [11:0] REG_ECC_UNCORRECTABLE = 12'h064;
localparam bit [11:0] REG_ECC_LAST = 12'h068;
localparam bit [11:0] REG_CMD_ACCEPTED = 12'h070;
localparam bit [11:0] REG_CMD_FAILED = 12'h074;
localparam bit [11:0] REG_CMD_OVERFLOW = 12'h078;
localparam bit [11:0] REG_HOST_ERRORS = 12'h07c;
localparam bit [11:0] REG_FLIPS = 12'h080;
localparam bit [11:0] REG_UNIT_LEAKS = 12'h084;
localparam bit [11:0] REG_FREE_SELECT = 12'h090;
localparam bit [11:0] REG_FREE_COUNT = 12'h094;
localparam bit [11:0] REG_DEFERRED_COUNT = 12'h098;
localparam bit [11:0] REG_ECC_LOOKUP_CORRECTED = 12'h0a0;
localparam bit [11:0] REG_ECC_LOOKUP_UNCORRECTABLE = 12'h0a4;
localparam bit [11:0] REG_ECC_LOOKUP_LAST = 12'h0a8;

localparam bit [1:0] RESP_OKAY = 2'b00;
localparam bit [1:0] RESP_SLVERR = 2'b10;

// components, the cycle loop, reset, backdoor publication and CSR access
class kl_tb_env;

  virtual kl_tb_sys_if sys;
  kl_tb_image image;
  kl_tb_walker walker;
  kl_tb_model model;
  kl_tb_compiler compiler;
  kl_tb_lookup_agent lookup;
  kl_tb_axil_agent csr;
  kl_tb_host_memory host;
  kl_tb_command_agent commands;

  longint cycle;
  longint watchdog = 400000;
  bit reset_request;
  bit in_reset;
  longint reset_release;
  int unsigned self_check_keys = 300;

  function new(virtual kl_tb_sys_if sys, virtual kl_tb_lookup_if lookup_vif,
               virtual kl_tb_axil_if axil_vif, virtual kl_tb_axi_if axi_vif,
               virtual kl_tb_backdoor_if backdoor);
    this.sys = sys;
    image = new(backdoor);
    walker = new(image);
    model = new(walker);
    compiler = new(image);
    lookup = new(lookup_vif, model);
    csr = new(axil_vif);
    host = new(axi_vif);
    commands = new(this, model);
    if ($test$plusargs("CMD_LOOPBACK")) commands.loopback = new(this);
    reset_request = 1;
    in_reset = 1;
  endfunction

  task start();
    sys.rst_n = 0;
    lookup.drive(1);
    csr.drive(1);
    host.drive(1, 0);
    fork
      run_cycles();
    join_none
  endtask

  // sample at the falling edge what the next rising edge takes, drive just after the rising edge
  local task run_cycles();
    forever begin
      @(negedge sys.i_clk);
      if (sys.rst_n) begin
        lookup.sample(cycle + 1);
        csr.sample(cycle + 1);
        host.sample(cycle + 1);
      end
      @(posedge sys.i_clk);
      cycle++;
      kl_tb_report::cycle = cycle;
      if (cycle > watchdog) kl_tb_report::fail($sformatf("watchdog after %0d cycles", watchdog));
      commands.watch(cycle);
      #1;
      if (reset_request && !in_reset) begin
        lookup.reset();
        csr.reset();
        host.reset();
        commands.reset();
        if (commands.loopback != null) commands.loopback.reset();
        model.clear();
        image.clear();
        compiler.clear();
      end
      if (!reset_request && in_reset) reset_release = cycle + 1;
      in_reset  = reset_request;
      sys.rst_n = !reset_request;
      lookup.drive(in_reset);
      csr.drive(in_reset);
      host.drive(in_reset, cycle + 1);
      compiler.release_due(cycle);
    end
  endtask

  // test threads resume after the cycle loop has driven, well before the next edge
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge sys.i_clk);
    #2;
  endtask

  task reset(int unsigned cycles);
    reset_request = 1;
    wait_cycles(cycles);
    reset_request = 0;
    wait_cycles(1);
  endtask

  task csr_write(bit [11:0] address, bit [31:0] data, output bit [1:0] response,
                 input bit [3:0] strobe = 4'hf);
    kl_tb_axil_item item;
    item = csr.queue_write(address, data, strobe);
    while (!item.done) wait_cycles(1);
    response = item.response;
    if (item.aborted) response = 2'b01;
  endtask

  task csr_read(bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
    kl_tb_axil_item item;
    item = csr.queue_read(address);
    while (!item.done) wait_cycles(1);
    data = item.data;
    response = item.response;
  endtask

  // a write that must succeed
  task write_ok(bit [11:0] address, bit [31:0] data);
    bit [1:0] response;
    csr_write(address, data, response);
    if (response != RESP_OKAY)
      kl_tb_report::fail($sformatf("write of %08h to 0x%03h answered %0d", data, address, response
                         ));
  endtask

  task read_ok(bit [11:0] address, output bit [31:0] data);
    bit [1:0] response;
    csr_read(address, data, response);
    if (response != RESP_OKAY)
      kl_tb_report::fail($sformatf("read of 0x%03h answered %0d", address, response));
  endtask

  // head of the completion FIFO, then its removal
  task read_completion(output bit [31:0] count, output bit [31:0] word0, output bit [31:0] word1,
                       output bit [1:0] pop_response);
    read_ok(REG_CPL_COUNT, count);
    read_ok(REG_CPL_WORD0, word0);
    read_ok(REG_CPL_WORD1, word1);
    csr_write(REG_CPL_POP, 0, pop_response);
  endtask

  // the initialization pass: poll STATUS, then ready must follow
  task wait_init();
    bit [31:0] status;
    do begin
      wait_cycles(2048);
      read_ok(REG_STATUS, status);
    end while (!status[0]);
    wait_cycles(20);
    if (!lookup.ready_seen) kl_tb_report::fail("o_req_ready low after the initialization pass");
    if (lookup.first_ready < reset_release + TB_INIT_CYCLES)
      kl_tb_report::fail($sformatf(
                         "o_req_ready high at edge %0d, %0d edges after reset",
                         lookup.first_ready,
                         lookup.first_ready - reset_release
                         ));
    kl_tb_report::note($sformatf(
                       "initialization done, o_req_ready first high %0d edges after reset",
                       lookup.first_ready - reset_release
                       ));
  endtask

  // backdoor publication: new lines and the pending descriptors, then the bank flip
  task publish(int unsigned vrf, kl_tb_route_table route_set, bit direct_load = 0);
    longint at;
    publish_images(vrf, route_set, direct_load, at);
    model.publish(vrf, route_set, at, at);
    lookup.generator.refresh(vrf, route_set);
  endtask

  task publish_images(int unsigned vrf, kl_tb_route_table route_set, bit direct_load,
                      output longint at);
    while (cycle < compiler.last_flip(
        vrf
    ) + longint'(direct_load ? TB_GRACE_CYCLES : 4))
      wait_cycles(1);
    compiler.compile(vrf, route_set, direct_load);
    at = cycle + 1;
    image.flip(vrf);
    compiler.flipped(vrf, at);
    self_check(vrf, route_set);
  endtask

  // the compiled images must give the route model's answer
  function void self_check(int unsigned vrf, kl_tb_route_table route_set);
    kl_tb_lookup_generator keys;
    kl_tb_lookup_request   request;
    kl_tb_lookup_response  expected;
    kl_tb_lookup_response  walked;
    keys = new();
    keys.vrfs.push_back(vrf);
    keys.refresh(vrf, route_set);
    if (image.has_uncorrectable()) return;
    for (int unsigned i = 0; i < self_check_keys; i++) begin
      request = keys.next();
      if (i % 8 == 7) request.family = FAMILY_IPV6;
      expected = model.evaluate(route_set, request, model.results.applied_by(cycle + 1));
      walked   = walker.lookup(vrf, request.family, request.address, request.hash);
      if (!walked.same(expected))
        kl_tb_report::fail($sformatf(
                           "tb table compiler self-check: %s walks to %s, model %s",
                           request.show(),
                           walked.show(),
                           expected.show()
                           ));
    end
  endfunction

  function void write_next_hop(int unsigned index, action_e action);
    write_next_hop_image(index, action);
    void'(model.results.set_action(index, action, cycle + 1));
  endfunction

  function void write_next_hop_image(int unsigned index, action_e action);
    image.write(TB_NEXT_HOP, 0, index, kl_tb_data_t'(action), 64'h1);
  endfunction

  function void write_group(int unsigned index, kl_tb_ecmp_group group);
    write_group_image(index, group);
    void'(model.results.set_group(index, group, cycle + 1));
  endfunction

  // one group line, both RAMs between the same two edges
  function void write_group_image(int unsigned index, kl_tb_ecmp_group group);
    kl_tb_data_t members;
    kl_tb_data_t boundaries;
    members = '0;
    boundaries = '0;
    foreach (group.next_hop[m]) members[NEXT_HOP_W*m+:NEXT_HOP_W] = group.next_hop[m];
    foreach (group.boundary[i]) boundaries[8*i+:8] = group.boundary[i];
    boundaries[509:504] = group.last_member;
    image.write(TB_ECMP_MEMBER, 0, index, members, '1);
    image.write(TB_ECMP_BOUNDARY, 0, index, boundaries, '1);
  endfunction

  task wait_lookups_done(longint limit = 200000);
    longint started;
    started = cycle;
    while (!lookup.idle()) begin
      wait_cycles(1);
      if (cycle - started > limit)
        kl_tb_report::fail(
            $sformatf("%0d lookups still in flight after %0d cycles", lookup.in_flight.size(), limit
            ));
    end
  endtask

endclass
