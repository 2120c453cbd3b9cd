module kl_lpm
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_host_pkg::*;
#(
  parameter int unsigned ROOT_FENCE_LINES = 2048,
  parameter int unsigned ROOT_RUN_LINES = 16384,
  parameter int unsigned STAGE_FENCE_LINES[NUM_WALK_STAGES] = '{
      24576, 8192, 4096, 4096, 1024, 1024, 1024, 1024
  },
  parameter int unsigned STAGE_RUN_LINES[NUM_WALK_STAGES] = '{
      98304, 32768, 32768, 32768, 12288, 12288, 8192, 8192
  },
  parameter int unsigned STAGE_LEAF_LINES[NUM_WALK_STAGES] = '{
      STAGE_RUN_LINES[0] / 8,
      STAGE_RUN_LINES[1] / 8,
      STAGE_RUN_LINES[2] / 4,
      STAGE_RUN_LINES[3] / 8,
      STAGE_RUN_LINES[4] / 8,
      STAGE_RUN_LINES[5] / 8,
      STAGE_RUN_LINES[6] / 8,
      STAGE_RUN_LINES[7] / 8
  },
  parameter int unsigned RECORD_COUNT = 655360,
  parameter bit BUILD_B = 1'b0,
  parameter int unsigned HOST_TABLE_LINES = HOST_LINES,
  parameter int unsigned HOST_GENERATION_BITS = GENERATION_W
) (
  input logic i_clk,
  input logic i_rst_n,

  // lookup request
  input  logic                  i_req_valid,
  output logic                  o_req_ready,
  input  logic [     VRF_W-1:0] i_req_vrf,
  input  logic                  i_req_family,
  input  logic [    ADDR_W-1:0] i_req_addr,
  input  logic [    HASH_W-1:0] i_req_hash,

  // lookup response
  output logic                  o_rsp_valid,
  input  logic                  i_rsp_ready,
  output logic [           1:0] o_rsp_action,
  output logic [NEXT_HOP_W-1:0] o_rsp_next_hop,
  output logic                  o_rsp_match,
  output logic [  LENGTH_W-1:0] o_rsp_length,
  output logic                  o_rsp_ecc_error,

  // host control
  input  logic        i_s_axil_awvalid,
  output logic        o_s_axil_awready,
  input  logic [11:0] i_s_axil_awaddr,
  input  logic [ 2:0] i_s_axil_awprot,
  input  logic        i_s_axil_wvalid,
  output logic        o_s_axil_wready,
  input  logic [31:0] i_s_axil_wdata,
  input  logic [ 3:0] i_s_axil_wstrb,
  output logic        o_s_axil_bvalid,
  input  logic        i_s_axil_bready,
  output logic [ 1:0] o_s_axil_bresp,
  input  logic        i_s_axil_arvalid,
  output logic        o_s_axil_arready,
  input  logic [11:0] i_s_axil_araddr,
  input  logic [ 2:0] i_s_axil_arprot,
  output logic        o_s_axil_rvalid,
  input  logic        i_s_axil_rready,
  output logic [31:0] o_s_axil_rdata,
  output logic [ 1:0] o_s_axil_rresp,
  output logic        o_irq,

  // host memory
  output logic         o_m_axi_arvalid,
  input  logic         i_m_axi_arready,
  output logic [  2:0] o_m_axi_arid,
  output logic [ 63:0] o_m_axi_araddr,
  output logic [  7:0] o_m_axi_arlen,
  output logic [  2:0] o_m_axi_arsize,
  output logic [  1:0] o_m_axi_arburst,
  output logic [  3:0] o_m_axi_arcache,
  output logic [  2:0] o_m_axi_arprot,
  output logic [  3:0] o_m_axi_arqos,
  output logic         o_m_axi_arlock,
  input  logic         i_m_axi_rvalid,
  output logic         o_m_axi_rready,
  input  logic [  2:0] i_m_axi_rid,
  input  logic [127:0] i_m_axi_rdata,
  input  logic [  1:0] i_m_axi_rresp,
  input  logic         i_m_axi_rlast,
  output logic         o_m_axi_awvalid,
  input  logic         i_m_axi_awready,
  output logic [  2:0] o_m_axi_awid,
  output logic [ 63:0] o_m_axi_awaddr,
  output logic [  7:0] o_m_axi_awlen,
  output logic [  2:0] o_m_axi_awsize,
  output logic [  1:0] o_m_axi_awburst,
  output logic [  3:0] o_m_axi_awcache,
  output logic [  2:0] o_m_axi_awprot,
  output logic [  3:0] o_m_axi_awqos,
  output logic         o_m_axi_awlock,
  output logic         o_m_axi_wvalid,
  input  logic         i_m_axi_wready,
  output logic [127:0] o_m_axi_wdata,
  output logic [ 15:0] o_m_axi_wstrb,
  output logic         o_m_axi_wlast,
  input  logic         i_m_axi_bvalid,
  output logic         o_m_axi_bready,
  input  logic [  2:0] i_m_axi_bid,
  input  logic [  1:0] i_m_axi_bresp
);

  // The netlist was synthesized at the sizes that the make file defines, which must be the sizes
  // that the testbench gives. The host-route parameters only reach build B.
  if (BUILD_B) begin : g_build_b
    $error("the gate-level netlist is build A");
  end

  if (ROOT_FENCE_LINES != `KL_GATE_ROOT_FENCE_LINES || ROOT_RUN_LINES != `KL_GATE_ROOT_RUN_LINES
      || RECORD_COUNT != `KL_GATE_RECORD_COUNT) begin : g_root_size
    $error("root sizes or record count differ from the netlist's");
  end

  for (genvar s = 0; s < NUM_WALK_STAGES; s++) begin : g_stage_size
    if (STAGE_FENCE_LINES[s] != `KL_GATE_STAGE_FENCE_LINES
        || STAGE_RUN_LINES[s] != `KL_GATE_STAGE_RUN_LINES
        || STAGE_LEAF_LINES[s] != `KL_GATE_STAGE_LEAF_LINES) begin : g_differs
      $error("walk stage %0d sizes differ from the netlist's", s + 1);
    end
  end

  kl_lpm_netlist u_netlist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req_vrf       (i_req_vrf),
      .i_req_family    (i_req_family),
      .i_req_addr      (i_req_addr),
      .i_req_hash      (i_req_hash),
      .o_rsp_valid     (o_rsp_valid),
      .i_rsp_ready     (i_rsp_ready),
      .o_rsp_action    (o_rsp_action),
      .o_rsp_next_hop  (o_rsp_next_hop),
      .o_rsp_match     (o_rsp_match),
      .o_rsp_length    (o_rsp_length),
      .o_rsp_ecc_error (o_rsp_ecc_error),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awprot (i_s_axil_awprot),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arprot (i_s_axil_arprot),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_irq           (o_irq),
      .o_m_axi_arvalid (o_m_axi_arvalid),
      .i_m_axi_arready (i_m_axi_arready),
      .o_m_axi_arid    (o_m_axi_arid),
      .o_m_axi_araddr  (o_m_axi_araddr),
      .o_m_axi_arlen   (o_m_axi_arlen),
      .o_m_axi_arsize  (o_m_axi_arsize),
      .o_m_axi_arburst (o_m_axi_arburst),
      .o_m_axi_arcache (o_m_axi_arcache),
      .o_m_axi_arprot  (o_m_axi_arprot),
      .o_m_axi_arqos   (o_m_axi_arqos),
      .o_m_axi_arlock  (o_m_axi_arlock),
      .i_m_axi_rvalid  (i_m_axi_rvalid),
      .o_m_axi_rready  (o_m_axi_rready),
      .i_m_axi_rid     (i_m_axi_rid),
      .i_m_axi_rdata   (i_m_axi_rdata),
      .i_m_axi_rresp   (i_m_axi_rresp),
      .i_m_axi_rlast   (i_m_axi_rlast),
      .o_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .o_m_axi_awid    (o_m_axi_awid),
      .o_m_axi_awaddr  (o_m_axi_awaddr),
      .o_m_axi_awlen   (o_m_axi_awlen),
      .o_m_axi_awsize  (o_m_axi_awsize),
      .o_m_axi_awburst (o_m_axi_awburst),
      .o_m_axi_awcache (o_m_axi_awcache),
      .o_m_axi_awprot  (o_m_axi_awprot),
      .o_m_axi_awqos   (o_m_axi_awqos),
      .o_m_axi_awlock  (o_m_axi_awlock),
      .o_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .o_m_axi_wdata   (o_m_axi_wdata),
      .o_m_axi_wstrb   (o_m_axi_wstrb),
      .o_m_axi_wlast   (o_m_axi_wlast),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .o_m_axi_bready  (o_m_axi_bready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp)
  );

endmodule
