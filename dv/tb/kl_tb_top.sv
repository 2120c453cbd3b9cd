module kl_tb_top;

  parameter bit BUILD_B = 1'b0;
  import kl_pkg::*;
  import kl_tb_pkg::*;

  localparam int unsigned STAGE_FENCE_LINES[NUM_WALK_STAGES] = '{default: TB_STAGE_FENCE_LINES};
  localparam int unsigned STAGE_RUN_LINES[NUM_WALK_STAGES] = '{default: TB_STAGE_RUN_LINES};
  localparam int unsigned STAGE_LEAF_LINES[NUM_WALK_STAGES] = '{default: TB_STAGE_LEAF_LINES};

  logic clk;
  logic reset_held;

  kl_tb_sys_if u_sys_if (.i_clk(clk));

  kl_tb_lookup_if u_lookup_if (
      .i_clk  (clk),
      .i_rst_n(u_sys_if.rst_n)
  );

  kl_tb_axil_if u_axil_if (
      .i_clk  (clk),
      .i_rst_n(u_sys_if.rst_n)
  );

  kl_tb_axi_if u_axi_if (
      .i_clk  (clk),
      .i_rst_n(u_sys_if.rst_n)
  );

  kl_tb_backdoor_if u_backdoor_if ();

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kl_lpm #(
      .ROOT_FENCE_LINES (TB_ROOT_FENCE_LINES),
      .ROOT_RUN_LINES   (TB_ROOT_RUN_LINES),
      .STAGE_FENCE_LINES(STAGE_FENCE_LINES),
      .STAGE_RUN_LINES  (STAGE_RUN_LINES),
      .STAGE_LEAF_LINES (STAGE_LEAF_LINES),
      .RECORD_COUNT     (TB_RECORD_COUNT),
      .BUILD_B          (BUILD_B),
      .HOST_TABLE_LINES (TB_HOST_LINES),
      .HOST_GENERATION_BITS(TB_HOST_GENERATION_BITS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (u_sys_if.rst_n),
      .i_req_valid     (u_lookup_if.req_valid),
      .o_req_ready     (u_lookup_if.req_ready),
      .i_req_vrf       (u_lookup_if.req_vrf),
      .i_req_family    (u_lookup_if.req_family),
      .i_req_addr      (u_lookup_if.req_addr),
      .i_req_hash      (u_lookup_if.req_hash),
      .o_rsp_valid     (u_lookup_if.rsp_valid),
      .i_rsp_ready     (u_lookup_if.rsp_ready),
      .o_rsp_action    (u_lookup_if.rsp_action),
      .o_rsp_next_hop  (u_lookup_if.rsp_next_hop),
      .o_rsp_match     (u_lookup_if.rsp_match),
      .o_rsp_length    (u_lookup_if.rsp_length),
      .o_rsp_ecc_error (u_lookup_if.rsp_ecc_error),
      .i_s_axil_awvalid(u_axil_if.awvalid),
      .o_s_axil_awready(u_axil_if.awready),
      .i_s_axil_awaddr (u_axil_if.awaddr),
      .i_s_axil_awprot (u_axil_if.awprot),
      .i_s_axil_wvalid (u_axil_if.wvalid),
      .o_s_axil_wready (u_axil_if.wready),
      .i_s_axil_wdata  (u_axil_if.wdata),
      .i_s_axil_wstrb  (u_axil_if.wstrb),
      .o_s_axil_bvalid (u_axil_if.bvalid),
      .i_s_axil_bready (u_axil_if.bready),
      .o_s_axil_bresp  (u_axil_if.bresp),
      .i_s_axil_arvalid(u_axil_if.arvalid),
      .o_s_axil_arready(u_axil_if.arready),
      .i_s_axil_araddr (u_axil_if.araddr),
      .i_s_axil_arprot (u_axil_if.arprot),
      .o_s_axil_rvalid (u_axil_if.rvalid),
      .i_s_axil_rready (u_axil_if.rready),
      .o_s_axil_rdata  (u_axil_if.rdata),
      .o_s_axil_rresp  (u_axil_if.rresp),
      .o_irq           (u_axil_if.irq),
      .o_m_axi_arvalid (u_axi_if.arvalid),
      .i_m_axi_arready (u_axi_if.arready),
      .o_m_axi_arid    (u_axi_if.arid),
      .o_m_axi_araddr  (u_axi_if.araddr),
      .o_m_axi_arlen   (u_axi_if.arlen),
      .o_m_axi_arsize  (u_axi_if.arsize),
      .o_m_axi_arburst (u_axi_if.arburst),
      .o_m_axi_arcache (u_axi_if.arcache),
      .o_m_axi_arprot  (u_axi_if.arprot),
      .o_m_axi_arqos   (u_axi_if.arqos),
      .o_m_axi_arlock  (u_axi_if.arlock),
      .i_m_axi_rvalid  (u_axi_if.rvalid),
      .o_m_axi_rready  (u_axi_if.rready),
      .i_m_axi_rid     (u_axi_if.rid),
      .i_m_axi_rdata   (u_axi_if.rdata),
      .i_m_axi_rresp   (u_axi_if.rresp),
      .i_m_axi_rlast   (u_axi_if.rlast),
      .o_m_axi_awvalid (u_axi_if.awvalid),
      .i_m_axi_awready (u_axi_if.awready),
      .o_m_axi_awid    (u_axi_if.awid),
      .o_m_axi_awaddr  (u_axi_if.awaddr),
      .o_m_axi_awlen   (u_axi_if.awlen),
      .o_m_axi_awsize  (u_axi_if.awsize),
      .o_m_axi_awburst (u_axi_if.awburst),
      .o_m_axi_awcache (u_axi_if.awcache),
      .o_m_axi_awprot  (u_axi_if.awprot),
      .o_m_axi_awqos   (u_axi_if.awqos),
      .o_m_axi_awlock  (u_axi_if.awlock),
      .o_m_axi_wvalid  (u_axi_if.wvalid),
      .i_m_axi_wready  (u_axi_if.wready),
      .o_m_axi_wdata   (u_axi_if.wdata),
      .o_m_axi_wstrb   (u_axi_if.wstrb),
      .o_m_axi_wlast   (u_axi_if.wlast),
      .i_m_axi_bvalid  (u_axi_if.bvalid),
      .o_m_axi_bready  (u_axi_if.bready),
      .i_m_axi_bid     (u_axi_if.bid),
      .i_m_axi_bresp   (u_axi_if.bresp)
  );

  // a test by name, with every random choice fixed by the seed
  initial begin
    string name;
    int unsigned seed;
    kl_tb_env env;
    kl_tb_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "ipv4_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    kl_tb_report::test_name = name;
    kl_tb_report::seed = seed;
    kl_tb_random::seed(seed);
    env  = new(u_sys_if, u_lookup_if, u_axil_if, u_axi_if, u_backdoor_if);
    env.model.commands.build_b = BUILD_B;
    env.walker.build_b = BUILD_B;
    test = kl_tb_tests::create(name, env);
    if (test == null) kl_tb_report::fail("no such test");
    test.run();
  end

  // host-route table events, counted as cover points
  if (BUILD_B) begin : g_host_coverage
    always @(posedge clk) begin
      if (u_sys_if.rst_n) begin
        if (u_dut.g_host.u_host_table.u_update.decide_move) kl_tb_coverage::hit("host.relocation");
        if (u_dut.g_host.u_host_table.u_update.decide_place
            && u_dut.g_host.u_host_table.u_update.moves_r >= 2)
          kl_tb_coverage::hit("host.relocation_chain");
        if (u_dut.g_host.u_host_table.u_update.decide_place) kl_tb_coverage::hit("host.placed");
        if (u_dut.g_host.u_host_table.u_update.decide_delete) kl_tb_coverage::hit("host.removed");
        if (u_dut.g_host.u_host_table.u_update.take_job) kl_tb_coverage::hit("host.rewrite");
        if (u_dut.u_cmd_dispatch.host_spill) kl_tb_coverage::hit("host.to_trie");
        if (u_dut.u_cmd_dispatch.o_host_valid && u_dut.u_cmd_dispatch.i_host_ready
            && u_dut.u_cmd_dispatch.o_host.probe)
          kl_tb_coverage::hit("host.probe");
        if (u_dut.g_host.u_host_generation.own_step) kl_tb_coverage::hit("host.own_step");
        if (u_dut.g_host.u_host_generation.flip_step) kl_tb_coverage::hit("host.commit_step");
        if (u_dut.g_host.u_host_generation.release_one) kl_tb_coverage::hit("host.release");
        if (u_dut.g_host.u_host_generation.request_state_r == 3'd1
            && u_dut.g_host.u_host_generation.armed_hit != 0
            && !u_dut.g_host.u_host_generation.arm_hit_ready)
          kl_tb_coverage::hit("host.generation_limit");
        if (u_dut.g_host.u_host_table.hit_valid_r && u_dut.g_host.u_host_table.hit_r)
          kl_tb_coverage::hit("host.lookup_hit");
      end
    end
  end

  // the host-route ways, for the image and the walker
  if (BUILD_B) begin : g_host_ways
    localparam int unsigned WAY_RAW_W = 2 * (TB_HOST_WORD_W + secded_check_w(TB_HOST_WORD_W));

    class kl_tb_host_ways extends kl_tb_host_access;
      virtual function kl_tb_raw_t read_raw(int unsigned way, int unsigned line);
        case (way)
          0:
          return kl_tb_raw_t'(kl_tb_top.u_dut.g_host.u_host_table.g_way[0].u_way_ram.mem_r[line]);
          1:
          return kl_tb_raw_t'(kl_tb_top.u_dut.g_host.u_host_table.g_way[1].u_way_ram.mem_r[line]);
          2:
          return kl_tb_raw_t'(kl_tb_top.u_dut.g_host.u_host_table.g_way[2].u_way_ram.mem_r[line]);
          default:
          return kl_tb_raw_t'(kl_tb_top.u_dut.g_host.u_host_table.g_way[3].u_way_ram.mem_r[line]);
        endcase
      endfunction

      virtual function void write_raw(int unsigned way, int unsigned line, kl_tb_raw_t value);
        case (way)
          0:
          kl_tb_top.u_dut.g_host.u_host_table.g_way[0].u_way_ram.mem_r[line] = value[WAY_RAW_W-1:0];
          1:
          kl_tb_top.u_dut.g_host.u_host_table.g_way[1].u_way_ram.mem_r[line] = value[WAY_RAW_W-1:0];
          2:
          kl_tb_top.u_dut.g_host.u_host_table.g_way[2].u_way_ram.mem_r[line] = value[WAY_RAW_W-1:0];
          default:
          kl_tb_top.u_dut.g_host.u_host_table.g_way[3].u_way_ram.mem_r[line] = value[WAY_RAW_W-1:0];
        endcase
      endfunction
    endclass

    initial begin
      kl_tb_host_ways ways;
      ways = new();
      kl_tb_host_access::installed = ways;
    end
  end

  // no port accepts a transfer while in reset
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !u_sys_if.rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !u_sys_if.rst_n && reset_held |->
      !u_lookup_if.req_ready && !u_lookup_if.rsp_valid && !u_axil_if.awready && !u_axil_if.wready
      && !u_axil_if.arready && !u_axil_if.bvalid && !u_axil_if.rvalid && !u_axil_if.irq
      && !u_axi_if.arvalid && !u_axi_if.awvalid && !u_axi_if.wvalid)
  else kl_tb_report::fail("a port can transfer while i_rst_n is low");

endmodule
