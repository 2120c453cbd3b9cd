class kl_tb_test_reset_mid_traffic extends kl_tb_test;

  int unsigned resets;
  bit csr_running;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  local task load();
    bit [15:0] pool[$];
    tables.delete();
    next_hops(1, 500);
    routes.next_hop_high = 500;
    configure(100, 1);
    kl_tb_route_generator::make_pool(20, pool);
    routes.ipv4_routes(route_set(100), 300, pool);
    publish(100);
    configure(101, 1, ACTION_PUNT, 1, 0);
    pool.delete();
    routes.ipv4_routes(route_set(101), 300, pool);
    publish(101, 1);
    env.wait_cycles(10);
  endtask

  // writes and read-backs of RW registers; a reset in between voids the comparison
  local task csr_traffic();
    bit [31:0] value;
    bit [31:0] data;
    bit [1:0] response;
    bit [11:0] address;
    int unsigned earlier;
    while (csr_running) begin
      case (kl_tb_random::below(
          3
      ))
        0: address = REG_RECORD_BASE_HI;
        1: address = REG_CMD_WORD0 + 12'(4 * kl_tb_random::below(8));
        default: address = REG_IRQ_ENABLE;
      endcase
      value = 32'(kl_tb_random::next());
      if (address == REG_IRQ_ENABLE) value = 0;
      earlier = resets;
      env.csr_write(address, value, response);
      env.csr_read(address, data, response);
      if (resets == earlier && !env.in_reset && !env.reset_request && data != value)
        kl_tb_report::fail($sformatf(
                           "register 0x%03h read %08h after writing %08h", address, data, value));
    end
  endtask

  // reset under traffic; a CSR read and a lookup wait for the first cycle after it
  local task reset_under_traffic(int unsigned hold);
    kl_tb_axil_item status;
    kl_tb_route_table first;
    bit [31:0] value;
    kl_tb_report::note($sformatf("reset for %0d cycles under traffic", hold));
    env.reset_request = 1;
    resets++;
    env.wait_cycles(hold);
    env.csr.max_delay = 0;
    status = env.csr.queue_read(REG_STATUS);
    env.lookup.directed.delete();
    env.lookup.random_left = 0;
    first = route_set(100);
    foreach (first.routes[FAMILY_IPV4][key]) begin
      env.lookup.push(100, FAMILY_IPV4, key[ADDR_W-1:0], 16'h1234);
      break;
    end
    tables.delete();
    env.lookup.valid_percent = 100;
    env.reset_request = 0;
    while (env.in_reset) env.wait_cycles(1);
    if (!env.lookup.vif.req_valid || !env.csr.vif.arvalid || !env.sys.rst_n)
      kl_tb_report::fail("request and CSR read not presented in the first cycle after reset");
    while (!status.done) env.wait_cycles(1);
    env.csr.max_delay = 3;
    if (status.response != RESP_OKAY || status.data != 32'h0)
      kl_tb_report::fail($sformatf(
                         "STATUS read %08h (response %0d) in the first cycle after reset",
                         status.data,
                         status.response
                         ));
    env.wait_init();
    env.wait_lookups_done();
    env.read_ok(REG_RECORD_BASE_HI, value);
    if (value != 0) kl_tb_report::fail("RECORD_BASE_HI kept its value through reset");
    env.read_ok(REG_CMD_WORD0, value);
    if (value != 0) kl_tb_report::fail("CMD_WORD0 kept its value through reset");
    env.read_ok(REG_CONTROL, value);
    if (value != 1) kl_tb_report::fail("CONTROL not 1 after reset");
    env.read_ok(REG_CMD_FREE, value);
    if (value != 64) kl_tb_report::fail("CMD_FREE not 64 after reset");
  endtask

  virtual task body();
    env.watchdog = 700000;
    for (int unsigned round = 0; round < 3; round++) begin
      load();
      start_traffic('{100, 101, 102}, 90, 80);
      csr_running = 1;
      fork
        csr_traffic();
      join_none
      env.wait_cycles(kl_tb_random::range(200, 3000));
      csr_running = 0;
      reset_under_traffic(round == 1 ? 1 : kl_tb_random::range(2, 12));
      random_lookups('{100, 101}, 200);
    end
    load();
    random_lookups('{100, 101, 102}, 3000, 90, 80);
  endtask

endclass

class kl_tb_test_csr_map extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  local task expect_read(bit [11:0] address, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    env.read_ok(address, value);
    if ((value & mask) != (expected & mask))
      kl_tb_report::fail($sformatf(
                         "%s at 0x%03h read %08h, expected %08h under mask %08h",
                         what,
                         address,
                         value,
                         expected,
                         mask
                         ));
  endtask

  local task expect_slverr(bit write, bit [11:0] address, bit [3:0] strobe = 4'hf);
    bit [31:0] value;
    bit [ 1:0] response;
    if (write) env.csr_write(address, 32'(kl_tb_random::next()), response, strobe);
    else env.csr_read(address, value, response);
    if (response != RESP_SLVERR)
      kl_tb_report::fail($sformatf(
                         "%s of 0x%03h (strobe %h) answered %0d, not SLVERR",
                         write ? "write" : "read",
                         address,
                         strobe,
                         response
                         ));
    if (!write && value != 0)
      kl_tb_report::fail($sformatf("read of unmapped 0x%03h returned %08h", address, value));
  endtask

  local task reset_values(bit init_done);
    expect_read(REG_ID, '1, 32'h4b4c504d, "ID");
    expect_read(REG_VERSION, 32'h0001_0000, 32'h0, "VERSION build B bit");
    expect_read(REG_STATUS, '1, 32'(init_done), "STATUS");
    expect_read(REG_CONTROL, '1, 32'h1, "CONTROL");
    expect_read(REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS");
    expect_read(REG_IRQ_ENABLE, '1, 32'h0, "IRQ_ENABLE");
    expect_read(REG_RECORD_BASE_LO, '1, 32'h0, "RECORD_BASE_LO");
    expect_read(REG_RECORD_BASE_HI, '1, 32'h0, "RECORD_BASE_HI");
    for (int unsigned w = 0; w < 8; w++)
      expect_read(REG_CMD_WORD0 + 12'(4 * w), '1, 32'h0, "CMD_WORD");
    expect_read(REG_CMD_FREE, '1, 32'd64, "CMD_FREE");
    expect_read(REG_CPL_WORD0, '1, 32'h0, "CPL_WORD0");
    expect_read(REG_CPL_WORD1, '1, 32'h0, "CPL_WORD1");
    expect_read(REG_CPL_COUNT, '1, 32'h0, "CPL_COUNT");
    expect_read(REG_ECC_CORRECTED, '1, 32'h0, "ECC_CORRECTED");
    expect_read(REG_ECC_UNCORRECTABLE, '1, 32'h0, "ECC_UNCORRECTABLE");
    expect_read(REG_ECC_LAST, '1, 32'h0, "ECC_LAST");
    expect_read(REG_CMD_ACCEPTED, '1, 32'h0, "CMD_ACCEPTED");
    expect_read(REG_CMD_FAILED, '1, 32'h0, "CMD_FAILED");
    expect_read(REG_CMD_OVERFLOW, '1, 32'h0, "CMD_OVERFLOW");
    expect_read(REG_HOST_ERRORS, '1, 32'h0, "HOST_ERRORS");
    expect_read(REG_FLIPS, '1, 32'h0, "FLIPS");
    expect_read(REG_UNIT_LEAKS, '1, 32'h0, "UNIT_LEAKS");
    expect_read(REG_FREE_SELECT, '1, 32'h0, "FREE_SELECT");
    expect_read(REG_ECC_LOOKUP_CORRECTED, '1, 32'h0, "ECC_LOOKUP_CORRECTED");
    expect_read(REG_ECC_LOOKUP_UNCORRECTABLE, '1, 32'h0, "ECC_LOOKUP_UNCORRECTABLE");
    expect_read(REG_ECC_LOOKUP_LAST, '1, 32'h0, "ECC_LOOKUP_LAST");
  endtask

  virtual task run();
    env.start();
    env.reset(8);
    env.wait_cycles(20);
    reset_values(0);
    env.wait_init();
    body();
    finish();
  endtask

  virtual task body();
    bit [11:0] unmapped[$];
    bit [11:0] read_only[$];
    bit [3:0] strobes[$];
    bit [31:0] earlier;
    bit [31:0] value;
    bit [1:0] response;
    bit [31:0] count;
    bit [31:0] word0;
    bit [31:0] word1;
    kl_tb_word_ref_t word;

    reset_values(1);

    // unmapped addresses and partial strobes
    strobes = '{4'h1, 4'h3, 4'h7, 4'he, 4'h0, 4'h8};
    unmapped = '{
        12'h058,
        12'h05c,
        12'h06c,
        12'h088,
        12'h08c,
        12'h09c,
        12'h0ac,
        12'h100,
        12'h400,
        12'h800,
        12'hffc
    };
    foreach (unmapped[i]) begin
      expect_slverr(0, unmapped[i]);
      expect_slverr(1, unmapped[i]);
    end
    env.write_ok(REG_CMD_WORD0 + 12'h00c, 32'h1234_5678);
    foreach (strobes[i]) begin
      expect_slverr(1, REG_CMD_WORD0 + 12'h00c, strobes[i]);
      expect_read(REG_CMD_WORD0 + 12'h00c, '1, 32'h1234_5678, "CMD_WORD3 after a partial write");
    end
    expect_slverr(1, REG_CONTROL, 4'h1);
    expect_read(REG_CONTROL, '1, 32'h1, "CONTROL after a partial write");

    // read-write registers
    for (int unsigned i = 0; i < 4; i++) begin
      value = 32'(kl_tb_random::next());
      env.write_ok(REG_RECORD_BASE_LO, value);
      expect_read(REG_RECORD_BASE_LO, '1, value & 32'hffff_f000, "RECORD_BASE_LO");
      value = 32'(kl_tb_random::next());
      env.write_ok(REG_RECORD_BASE_HI, value);
      expect_read(REG_RECORD_BASE_HI, '1, value, "RECORD_BASE_HI");
      for (int unsigned w = 0; w < 8; w++) begin
        value = 32'(kl_tb_random::next());
        env.write_ok(REG_CMD_WORD0 + 12'(4 * w), value);
        expect_read(REG_CMD_WORD0 + 12'(4 * w), '1, value, "CMD_WORD");
      end
      value = 32'(kl_tb_random::next());
      env.write_ok(REG_CONTROL, value);
      expect_read(REG_CONTROL, 32'h1, value, "CONTROL bit 0");
      value = 32'(kl_tb_random::next());
      env.write_ok(REG_IRQ_ENABLE, value);
      expect_read(REG_IRQ_ENABLE, 32'hf, value, "IRQ_ENABLE");
      value = 32'(kl_tb_random::next());
      env.write_ok(REG_FREE_SELECT, value);
      expect_read(REG_FREE_SELECT, 32'hff, value, "FREE_SELECT");
    end
    env.write_ok(REG_IRQ_ENABLE, 0);
    env.write_ok(REG_CONTROL, 1);

    // read-only registers keep their value; the response to such a write is not specified
    read_only = '{
        REG_ID,
        REG_VERSION,
        REG_STATUS,
        REG_CMD_FREE,
        REG_CPL_WORD0,
        REG_CPL_WORD1,
        REG_CPL_COUNT,
        REG_ECC_LAST,
        REG_FREE_COUNT,
        REG_DEFERRED_COUNT,
        REG_ECC_LOOKUP_LAST
    };
    foreach (read_only[i]) begin
      env.read_ok(read_only[i], earlier);
      env.csr_write(read_only[i], ~earlier, response);
      kl_tb_coverage::hit($sformatf("csr.read_only_write_response_%0d", response));
      expect_read(read_only[i], '1, earlier, "read-only register after a write");
    end

    // cleared-by-write counters and write-one-to-clear status
    env.write_ok(REG_ECC_CORRECTED, '1);
    expect_read(REG_ECC_CORRECTED, '1, 0, "ECC_CORRECTED after a write");
    env.write_ok(REG_ECC_LOOKUP_CORRECTED, '1);
    expect_read(REG_ECC_LOOKUP_CORRECTED, '1, 0, "ECC_LOOKUP_CORRECTED after a write");
    env.write_ok(REG_IRQ_STATUS, '1);
    expect_read(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS after a write");

    // an empty completion FIFO reads zero and refuses a pop
    env.read_completion(count, word0, word1, response);
    if (count != 0 || word0 != 0 || word1 != 0 || response != RESP_SLVERR)
      kl_tb_report::fail(
          $sformatf(
          "empty completion FIFO: count %0d words %08h %08h pop %0d", count, word0, word1, response
          ));

    // interrupt from an uncorrectable descriptor word of an unconfigured VRF
    word = tb_word_ref(TB_DESCRIPTOR, 0, kl_tb_image::descriptor_line(env.image.bank[5], 5, 0), 0);
    env.image.inject(word, 2);
    env.lookup.push(5, FAMILY_IPV4, ipv4(1, 1, 1, 1), 0);
    env.wait_lookups_done();
    env.wait_cycles(8);
    expect_read(REG_IRQ_STATUS, 32'hf, 32'h2, "IRQ_STATUS after an uncorrectable error");
    if (env.csr.irq) kl_tb_report::fail("o_irq high with IRQ_ENABLE zero");
    env.write_ok(REG_IRQ_ENABLE, 32'hd);
    env.wait_cycles(4);
    if (env.csr.irq) kl_tb_report::fail("o_irq high with bit 1 not enabled");
    env.write_ok(REG_IRQ_ENABLE, 32'h2);
    env.wait_cycles(4);
    if (!env.csr.irq) kl_tb_report::fail("o_irq low with IRQ_STATUS bit 1 enabled");
    env.write_ok(REG_IRQ_STATUS, 32'hd);
    env.wait_cycles(4);
    if (!env.csr.irq) kl_tb_report::fail("writing zero to IRQ_STATUS bit 1 cleared it");
    env.write_ok(REG_IRQ_STATUS, 32'h2);
    env.wait_cycles(4);
    if (env.csr.irq) kl_tb_report::fail("o_irq high after IRQ_STATUS bit 1 was cleared");
    expect_read(REG_IRQ_STATUS, 32'hf, 32'h0, "IRQ_STATUS after clearing");
    env.read_ok(REG_ECC_UNCORRECTABLE, value);
    if (value == 0) kl_tb_report::fail("ECC_UNCORRECTABLE zero after an uncorrectable error");
    env.write_ok(REG_ECC_UNCORRECTABLE, 32'h5);
    expect_read(REG_ECC_UNCORRECTABLE, '1, 0, "ECC_UNCORRECTABLE after a write");
    expect_read(REG_ECC_LOOKUP_UNCORRECTABLE, '1, 1, "ECC_LOOKUP_UNCORRECTABLE after one lookup");
    expect_read(REG_ECC_LOOKUP_LAST, '1, {tb_memory_number(TB_DESCRIPTOR, 0), 24'(word.line)},
                "ECC_LOOKUP_LAST");
    env.write_ok(REG_ECC_LOOKUP_UNCORRECTABLE, 32'h5);
    expect_read(REG_ECC_LOOKUP_UNCORRECTABLE, '1, 0, "ECC_LOOKUP_UNCORRECTABLE after a write");
    env.image.repair(word);
    env.write_ok(REG_IRQ_ENABLE, 0);
  endtask

endclass

class kl_tb_test_cmd_fifo_init extends kl_tb_test;

  function new(kl_tb_env env);
    super.new(env);
  endfunction

  local task expect_read(bit [11:0] address, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    env.read_ok(address, value);
    if ((value & mask) != (expected & mask))
      kl_tb_report::fail(
          $sformatf("%s read %08h, expected %08h under mask %08h", what, value, expected, mask));
  endtask

  virtual task run();
    env.start();
    env.reset(8);
    env.wait_cycles(20);
    body();
    finish();
  endtask

  virtual task body();
    bit [31:0] staged[8];
    bit [31:0] status;
    bit [1:0] response;

    // fill the FIFO during the initialization pass; opcode 0 is not a command
    expect_read(REG_CMD_FREE, '1, 64, "CMD_FREE");
    foreach (staged[w]) staged[w] = '0;
    for (int unsigned i = 0; i < 65; i++) begin
      foreach (staged[w]) begin
        if (w != 0 && !kl_tb_random::chance(40)) continue;
        staged[w] = w == 0 ? {16'(i), 8'd0, 8'd0} : 32'(kl_tb_random::next());
        env.write_ok(REG_CMD_WORD0 + 12'(4 * w), staged[w]);
      end
      if (i == 64) begin
        env.csr_write(REG_CMD_PUSH, 0, response);
        if (response != RESP_SLVERR) kl_tb_report::fail("push to a full command FIFO not SLVERR");
      end else begin
        env.write_ok(REG_CMD_PUSH, 32'(i));
      end
      expect_read(REG_CMD_FREE, '1, i < 64 ? 63 - i : 0, "CMD_FREE");
      expect_read(REG_STATUS, 32'h007f_0001, {9'd0, 7'(i < 64 ? i + 1 : 64), 16'd0}, "STATUS");
    end

    // staging words keep their value
    foreach (staged[w]) expect_read(REG_CMD_WORD0 + 12'(4 * w), '1, staged[w], "CMD_WORD");

    expect_read(REG_CMD_OVERFLOW, '1, 1, "CMD_OVERFLOW");
    expect_read(REG_IRQ_STATUS, 32'hf, 32'h8, "IRQ_STATUS");
    if (env.csr.irq) kl_tb_report::fail("o_irq high with IRQ_ENABLE zero");
    env.write_ok(REG_IRQ_ENABLE, 32'h8);
    env.wait_cycles(4);
    if (!env.csr.irq) kl_tb_report::fail("o_irq low with the overflow bit enabled");
    env.write_ok(REG_IRQ_STATUS, 32'h8);
    env.wait_cycles(4);
    if (env.csr.irq) kl_tb_report::fail("o_irq high after the overflow bit was cleared");
    expect_read(REG_IRQ_STATUS, 32'hf, 32'h0, "IRQ_STATUS after clearing");
    env.write_ok(REG_CMD_OVERFLOW, 0);
    expect_read(REG_CMD_OVERFLOW, '1, 0, "CMD_OVERFLOW after a write");
    env.write_ok(REG_IRQ_ENABLE, 0);

    // the FIFO holds every command until the pass ends
    env.read_ok(REG_STATUS, status);
    if (status[0]) kl_tb_report::fail("initialization ended earlier the FIFO was filled");
    do begin
      env.read_ok(REG_STATUS, status);
      if (!status[0] && status[22:16] != 64)
        kl_tb_report::fail($sformatf(
                           "command FIFO level %0d during the initialization pass", status[22:16]));
      env.wait_cycles(500);
    end while (!status[0]);
    kl_tb_coverage::hit("cmd.held_through_init");
  endtask

endclass

// test by name
class kl_tb_tests;

  static function kl_tb_test create(string name, kl_tb_env env);
    case (name)
      "host_random": begin
        kl_tb_test_host_random test = new(env);
        return test;
      end
      "host_full": begin
        kl_tb_test_host_full test = new(env);
        return test;
      end
      "host_readd": begin
        kl_tb_test_host_readd test = new(env);
        return test;
      end
      "host_txn": begin
        kl_tb_test_host_txn test = new(env);
        return test;
      end
      "host_staged_limit": begin
        kl_tb_test_host_staged_limit test = new(env);
        return test;
      end
      "host_dual_family": begin
        kl_tb_test_host_dual_family test = new(env);
        return test;
      end
      "host_generation_wrap": begin
        kl_tb_test_host_generation_wrap test = new(env);
        return test;
      end
      "ipv4_smoke": begin
        kl_tb_test_ipv4_smoke test = new(env);
        return test;
      end
      "ipv4_full_rate": begin
        kl_tb_test_ipv4_full_rate test = new(env);
        return test;
      end
      "ipv4_backpressure": begin
        kl_tb_test_ipv4_backpressure test = new(env);
        return test;
      end
      "ipv4_formats": begin
        kl_tb_test_ipv4_formats test = new(env);
        return test;
      end
      "direct_root": begin
        kl_tb_test_direct_root test = new(env);
        return test;
      end
      "default_and_miss": begin
        kl_tb_test_default_and_miss test = new(env);
        return test;
      end
      "ecmp_weights": begin
        kl_tb_test_ecmp_weights test = new(env);
        return test;
      end
      "ecc_punt": begin
        kl_tb_test_ecc_punt test = new(env);
        return test;
      end
      "ipv6_single_pass": begin
        kl_tb_test_ipv6_single_pass test = new(env);
        return test;
      end
      "ipv6_recirculation": begin
        kl_tb_test_ipv6_recirculation test = new(env);
        return test;
      end
      "ipv6_backpressure": begin
        kl_tb_test_ipv6_backpressure test = new(env);
        return test;
      end
      "ipv6_admission": begin
        kl_tb_test_ipv6_admission test = new(env);
        return test;
      end
      "version_flip": begin
        kl_tb_test_version_flip test = new(env);
        return test;
      end
      "reset_mid_traffic": begin
        kl_tb_test_reset_mid_traffic test = new(env);
        return test;
      end
      "csr_map": begin
        kl_tb_test_csr_map test = new(env);
        return test;
      end
      "cmd_fifo_init": begin
        kl_tb_test_cmd_fifo_init test = new(env);
        return test;
      end
      "dense_clusters": begin
        kl_tb_test_dense_clusters test = new(env);
        return test;
      end
      "cmd_route_basic": begin
        kl_tb_test_cmd_route_basic test = new(env);
        return test;
      end
      "cmd_route_churn": begin
        kl_tb_test_cmd_route_churn test = new(env);
        return test;
      end
      "cmd_default_delete": begin
        kl_tb_test_cmd_default_delete test = new(env);
        return test;
      end
      "cmd_grace": begin
        kl_tb_test_cmd_grace test = new(env);
        return test;
      end
      "cmd_cross16": begin
        kl_tb_test_cmd_cross16 test = new(env);
        return test;
      end
      "cmd_dense": begin
        kl_tb_test_cmd_dense test = new(env);
        return test;
      end
      "cmd_last_route": begin
        kl_tb_test_cmd_last_route test = new(env);
        return test;
      end
      "cmd_ecmp_swap": begin
        kl_tb_test_cmd_ecmp_swap test = new(env);
        return test;
      end
      "cmd_nh_barrier": begin
        kl_tb_test_cmd_nh_barrier test = new(env);
        return test;
      end
      "cmd_txn": begin
        kl_tb_test_cmd_txn test = new(env);
        return test;
      end
      "cmd_commit_held": begin
        kl_tb_test_cmd_commit_held test = new(env);
        return test;
      end
      "cmd_flip_every_slot": begin
        kl_tb_test_cmd_flip_every_slot test = new(env);
        return test;
      end
      "cmd_host_error": begin
        kl_tb_test_cmd_host_error test = new(env);
        return test;
      end
      "cmd_direct_nested": begin
        kl_tb_test_cmd_direct_nested test = new(env);
        return test;
      end
      "cmd_burst": begin
        kl_tb_test_cmd_burst test = new(env);
        return test;
      end
      "publisher_commit_then_begin": begin
        kl_tb_test_publisher_commit_then_begin test = new(env);
        return test;
      end
      "reset_master_valids": begin
        kl_tb_test_reset_master_valids test = new(env);
        return test;
      end
      "host_route_waits_aside": begin
        kl_tb_test_host_route_waits_aside test = new(env);
        return test;
      end
      "scrub_correct": begin
        kl_tb_test_scrub_correct test = new(env);
        return test;
      end
      "ipv6_cmd_levels": begin
        kl_tb_test_ipv6_cmd_levels test = new(env);
        return test;
      end
      "ipv6_cmd_neighbours": begin
        kl_tb_test_ipv6_cmd_neighbours test = new(env);
        return test;
      end
      "ipv6_cmd_full_rate": begin
        kl_tb_test_ipv6_cmd_traffic test = new(env, 0);
        return test;
      end
      "ipv6_cmd_backpressure": begin
        kl_tb_test_ipv6_cmd_traffic test = new(env, 1);
        return test;
      end
      "ipv6_cmd_churn": begin
        kl_tb_test_ipv6_cmd_churn test = new(env);
        return test;
      end
      "ipv6_cmd_default_delete": begin
        kl_tb_test_ipv6_cmd_default_delete test = new(env);
        return test;
      end
      "ipv6_cmd_flip_every_slot": begin
        kl_tb_test_ipv6_cmd_flip_every_slot test = new(env);
        return test;
      end
      "ipv6_cmd_ecc_second_pass": begin
        kl_tb_test_ipv6_cmd_ecc_second_pass test = new(env);
        return test;
      end
      "ipv6_cmd_both_families": begin
        kl_tb_test_ipv6_cmd_both_families test = new(env);
        return test;
      end
      "ipv6_cmd_burst": begin
        kl_tb_test_ipv6_cmd_burst test = new(env);
        return test;
      end
      "ecc_random": begin
        kl_tb_test_ecc_random test = new(env);
        return test;
      end
      "ecc_random_deep": begin
        kl_tb_test_ecc_random_deep test = new(env);
        return test;
      end
      "ecc_host_churn": begin
        kl_tb_test_ecc_host_churn test = new(env);
        return test;
      end
      "ecc_replace_line": begin
        kl_tb_test_ecc_replace_line test = new(env);
        return test;
      end
      "ecc_ancestor_copy": begin
        kl_tb_test_ecc_ancestor_copy test = new(env);
        return test;
      end
      "ecc_ecmp_replace": begin
        kl_tb_test_ecc_ecmp_replace test = new(env);
        return test;
      end
      "ecc_descriptor_rewrite": begin
        kl_tb_test_ecc_descriptor_rewrite test = new(env);
        return test;
      end
      "ecc_command_fifo": begin
        kl_tb_test_ecc_command_fifo test = new(env);
        return test;
      end
      "scrub_slots": begin
        kl_tb_test_scrub_slots test = new(env);
        return test;
      end
      "scrub_pass_churn": begin
        kl_tb_test_scrub_pass_churn test = new(env);
        return test;
      end
      "reset_churn": begin
        kl_tb_test_reset_churn test = new(env);
        return test;
      end
      "txn_flip_every_slot": begin
        kl_tb_test_txn_flip_every_slot test = new(env);
        return test;
      end
      "reserve_wait_alone": begin
        kl_tb_test_reserve_wait_alone test = new(env);
        return test;
      end
      "ecc_drain": begin
        kl_tb_test_ecc_drain test = new(env);
        return test;
      end
      "cmd_record_write_fatal": begin
        kl_tb_test_cmd_record_write_fatal test = new(env);
        return test;
      end
      "ecc_change_list": begin
        kl_tb_test_ecc_change_list test = new(env);
        return test;
      end
      "ecc_fence_replace": begin
        kl_tb_test_ecc_fence_replace test = new(env);
        return test;
      end
      "cmd_failed_add_subrecord": begin
        kl_tb_test_cmd_failed_add_subrecord test = new(env);
        return test;
      end
      "node_siblings": begin
        kl_tb_test_node_siblings test = new(env);
        return test;
      end
      "delete_after_fill": begin
        kl_tb_test_delete_after_fill test = new(env);
        return test;
      end
      "delete_grows_node_when_full": begin
        kl_tb_test_delete_grows_node_when_full test = new(env);
        return test;
      end
      "delete_absent_when_full_ipv6": begin
        kl_tb_test_delete_absent_when_full_ipv6 test = new(env);
        return test;
      end
      "node_header_pair": begin
        kl_tb_test_node_header_pair test = new(env);
        return test;
      end
      "node_two_creators": begin
        kl_tb_test_node_two_creators test = new(env);
        return test;
      end
      "node_txn_fence": begin
        kl_tb_test_node_txn_fence test = new(env);
        return test;
      end
      "node_removed_wait": begin
        kl_tb_test_node_removed_wait test = new(env);
        return test;
      end
      "node_waiting_full": begin
        kl_tb_test_node_waiting_full test = new(env);
        return test;
      end
      "node_sibling_add_delete": begin
        kl_tb_test_node_sibling_add_delete test = new(env);
        return test;
      end
      "cmd_drain_concurrent": begin
        kl_tb_test_cmd_drain_concurrent test = new(env);
        return test;
      end
      "direct_release": begin
        kl_tb_test_direct_release test = new(env);
        return test;
      end
      "pool_quarters_then_lines": begin
        kl_tb_test_pool_quarters_then_lines test = new(env);
        return test;
      end
      "root_512_runs": begin
        kl_tb_test_root_512_runs test = new(env);
        return test;
      end
      "direct_txn_overlay_limit": begin
        kl_tb_test_direct_txn_overlay_limit test = new(env);
        return test;
      end
      "cmd_burst_loaded": begin
        kl_tb_test_cmd_burst_loaded test = new(env);
        return test;
      end
      "ipv6_cmd_burst_mix": begin
        kl_tb_test_ipv6_cmd_burst_mix test = new(env);
        return test;
      end
      "cmd_burst_mixed": begin
        kl_tb_test_cmd_burst_mixed test = new(env);
        return test;
      end
      "cmd_burst_one16": begin
        kl_tb_test_cmd_burst_one16 test = new(env);
        return test;
      end
      "delete_split_when_full": begin
        kl_tb_test_delete_split_when_full test = new(env);
        return test;
      end
      "txn_delete_when_full": begin
        kl_tb_test_txn_delete_when_full test = new(env);
        return test;
      end
      "txn_delete_many_when_full": begin
        kl_tb_test_txn_delete_many_when_full test = new(env);
        return test;
      end
      "ipv6_delete_two_levels_when_full": begin
        kl_tb_test_ipv6_delete_two_levels_when_full test = new(env);
        return test;
      end
      "root_delete_when_full": begin
        kl_tb_test_root_delete_when_full test = new(env);
        return test;
      end
      "delete_grow_then_give_when_full": begin
        kl_tb_test_delete_grow_then_give_when_full test = new(env);
        return test;
      end
      "txn_delete_leaf_when_full": begin
        kl_tb_test_txn_delete_leaf_when_full test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endclass
