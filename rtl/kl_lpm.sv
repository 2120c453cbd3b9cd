module kl_lpm
  import kl_pkg::*;
#(
  parameter int unsigned ROOT_FENCE_LINES = 2048,
  parameter int unsigned ROOT_RUN_LINES = 16384,
  parameter int unsigned STAGE_FENCE_LINES[NUM_WALK_STAGES] = '{
      24576, 8192, 4096, 4096, 1024, 1024, 1024, 1024
  },
  parameter int unsigned STAGE_RUN_LINES[NUM_WALK_STAGES] = '{
      98304, 32768, 32768, 32768, 8192, 8192, 8192, 8192
  },
  parameter bit BUILD_B = 1'b0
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

  localparam int unsigned NUM_ECC_SOURCES = 7 + 2 * NUM_WALK_STAGES + 3;

  function automatic int unsigned max_depth();
    int unsigned depth;
    depth = DIRECT_ENTRIES;
    if (NUM_DESCRIPTORS * 2 > depth) depth = NUM_DESCRIPTORS * 2;
    if (ROOT_FENCE_LINES > depth) depth = ROOT_FENCE_LINES;
    if (ROOT_RUN_LINES > depth) depth = ROOT_RUN_LINES;
    for (int unsigned stage = 0; stage < NUM_WALK_STAGES; stage++) begin
      if (STAGE_FENCE_LINES[stage] > depth) depth = STAGE_FENCE_LINES[stage];
      if (STAGE_RUN_LINES[stage] > depth) depth = STAGE_RUN_LINES[stage];
    end
    return depth;
  endfunction

  localparam int unsigned INIT_DEPTH = max_depth();

  // front end and response order
  logic [SLOT_W-1:0] slot;
  logic init_active;
  logic [INIT_INDEX_W-1:0] init_index;
  logic init_done;
  logic cb_free;
  logic [CB_INDEX_W-1:0] cb_alloc_index;
  logic admit;
  epoch_t epoch;
  lookup_t admitted;
  logic cb_write_valid;
  logic [CB_INDEX_W-1:0] cb_write_index;
  response_t cb_write_response;
  response_t response;
  logic release_valid;
  epoch_t release_epoch;

  // lookup pipeline tokens
  walk_token_t root_token;
  walk_token_t walk_token[NUM_WALK_STAGES+1];
  logic recirculate;
  walk_token_t reentry_token;
  walk_token_t result_token;

  // ecc events
  ecc_event_t [6:0] root_ecc;
  ecc_event_t [NUM_WALK_STAGES-1:0][1:0] walk_ecc;
  ecc_event_t [2:0] result_ecc;
  ecc_event_t [NUM_ECC_SOURCES-1:0] ecc_events;

  // update side
  logic flip_valid;
  logic [VRF_W-1:0] flip_vrf;
  logic cmd_valid;
  logic cmd_ready;
  command_t cmd;
  logic cmd_ecc_error;
  logic cpl_valid;
  logic cpl_ready;
  completion_t cpl;
  logic [7:0] free_select;
  logic [63:0] record_base;
  logic scrub_enable;

  kl_front_end #(
    .INIT_DEPTH(INIT_DEPTH)
  ) u_front_end (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_req_valid     (i_req_valid),
    .o_req_ready     (o_req_ready),
    .i_req_vrf       (i_req_vrf),
    .i_req_family    (i_req_family),
    .i_req_addr      (i_req_addr),
    .i_req_hash      (i_req_hash),
    .i_cb_free       (cb_free),
    .i_cb_alloc_index(cb_alloc_index),
    .o_admit         (admit),
    .i_epoch         (epoch),
    .o_lookup        (admitted),
    .i_last_token    (walk_token[NUM_WALK_STAGES]),
    .o_recirculate   (recirculate),
    .o_reentry_token (reentry_token),
    .o_slot          (slot),
    .o_init_active   (init_active),
    .o_init_index    (init_index),
    .o_init_done     (init_done)
  );

  kl_completion_buffer u_completion_buffer (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .o_free          (cb_free),
    .o_alloc_index   (cb_alloc_index),
    .i_alloc         (admit),
    .i_write_valid   (cb_write_valid),
    .i_write_index   (cb_write_index),
    .i_write_response(cb_write_response),
    .o_rsp_valid     (o_rsp_valid),
    .i_rsp_ready     (i_rsp_ready),
    .o_rsp           (response)
  );

  assign o_rsp_action = response.action;
  assign o_rsp_next_hop = response.next_hop;
  assign o_rsp_match = response.match;
  assign o_rsp_length = response.length;
  assign o_rsp_ecc_error = response.ecc_error;

  kl_epoch_tracker u_epoch_tracker (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_epoch        (epoch),
    .i_admit        (admit),
    .i_release      (release_valid),
    .i_release_epoch(release_epoch),
    .i_flip         (flip_valid),
    .o_live         (),
    .o_oldest       (),
    .o_drain_valid  (),
    .o_drain_epoch  ()
  );

  // root stage
  kl_root_stage #(
    .ROOT_FENCE_LINES(ROOT_FENCE_LINES),
    .ROOT_RUN_LINES  (ROOT_RUN_LINES)
  ) u_root_stage (
    .i_clk                  (i_clk),
    .i_rst_n                (i_rst_n),
    .i_slot                 (slot),
    .i_init_active          (init_active),
    .i_init_index           (init_index),
    .i_lookup               (admitted),
    .o_token                (root_token),
    .i_flip_valid           (flip_valid),
    .i_flip_vrf             (flip_vrf),
    .i_descriptor_slot_valid('0),
    .i_descriptor_slot_write('0),
    .i_descriptor_slot_addr ('0),
    .i_descriptor_slot_wdata('0),
    .i_descriptor_slot_wmask('0),
    .i_descriptor_slot_poison('0),
    .o_descriptor_slot_rvalid(),
    .o_descriptor_slot_rdata(),
    .o_descriptor_slot_rerror(),
    .i_root_fence_slot_valid('0),
    .i_root_fence_slot_write('0),
    .i_root_fence_slot_addr ('0),
    .i_root_fence_slot_wdata('0),
    .i_root_fence_slot_wmask('0),
    .i_root_fence_slot_poison('0),
    .o_root_fence_slot_rvalid(),
    .o_root_fence_slot_rdata(),
    .o_root_fence_slot_rerror(),
    .i_root_run_slot_valid  ('0),
    .i_root_run_slot_write  ('0),
    .i_root_run_slot_addr   ('0),
    .i_root_run_slot_wdata  ('0),
    .i_root_run_slot_wmask  ('0),
    .i_root_run_slot_poison ('0),
    .o_root_run_slot_rvalid (),
    .o_root_run_slot_rdata  (),
    .o_root_run_slot_rerror (),
    .i_direct_slot_valid    ('0),
    .i_direct_slot_root     ('0),
    .i_direct_slot_write    ('0),
    .i_direct_slot_addr     ('0),
    .i_direct_slot_wdata    ('0),
    .i_direct_slot_wmask    ('0),
    .i_direct_slot_poison   ('0),
    .o_direct_slot_rvalid   (),
    .o_direct_slot_rdata    (),
    .o_direct_slot_rerror   (),
    .o_ecc                  (root_ecc)
  );

  // walk stages
  assign walk_token[0] = reentry_token.lookup.valid ? reentry_token : root_token;

  for (genvar stage = 0; stage < NUM_WALK_STAGES; stage++) begin : g_walk
    kl_walk_stage #(
      .STAGE      (stage + 1),
      .FENCE_LINES(STAGE_FENCE_LINES[stage]),
      .RUN_LINES  (STAGE_RUN_LINES[stage])
    ) u_walk_stage (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot            (slot),
      .i_init_active     (init_active),
      .i_init_index      (init_index),
      .i_token           (walk_token[stage]),
      .o_token           (walk_token[stage+1]),
      .i_fence_slot_valid('0),
      .i_fence_slot_write('0),
      .i_fence_slot_addr ('0),
      .i_fence_slot_wdata('0),
      .i_fence_slot_wmask('0),
      .i_fence_slot_poison('0),
      .o_fence_slot_rvalid(),
      .o_fence_slot_rdata(),
      .o_fence_slot_rerror(),
      .i_run_slot_valid  ('0),
      .i_run_slot_write  ('0),
      .i_run_slot_addr   ('0),
      .i_run_slot_wdata  ('0),
      .i_run_slot_wmask  ('0),
      .i_run_slot_poison ('0),
      .o_run_slot_rvalid (),
      .o_run_slot_rdata  (),
      .o_run_slot_rerror (),
      .o_ecc             (walk_ecc[stage])
    );
  end

  // result stage, which never sees a lookup that recirculates
  always_comb begin
    result_token = walk_token[NUM_WALK_STAGES];
    result_token.lookup.valid = walk_token[NUM_WALK_STAGES].lookup.valid && !recirculate;
  end

  kl_result_stage u_result_stage (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_slot                (slot),
    .i_init_active         (init_active),
    .i_init_index          (init_index),
    .i_token               (result_token),
    .o_cb_write_valid      (cb_write_valid),
    .o_cb_write_index      (cb_write_index),
    .o_cb_write_response   (cb_write_response),
    .o_release             (release_valid),
    .o_release_epoch       (release_epoch),
    .i_ecmp_slot_valid     ('0),
    .i_ecmp_slot_write     ('0),
    .i_ecmp_slot_addr      ('0),
    .i_ecmp_slot_wdata     ('0),
    .i_ecmp_slot_wmask     ('0),
    .i_ecmp_slot_poison    ('0),
    .o_ecmp_slot_rvalid    (),
    .o_ecmp_slot_rdata     (),
    .o_ecmp_slot_rerror    (),
    .i_next_hop_slot_valid ('0),
    .i_next_hop_slot_write ('0),
    .i_next_hop_slot_addr  ('0),
    .i_next_hop_slot_wdata ('0),
    .i_next_hop_slot_wmask ('0),
    .i_next_hop_slot_poison('0),
    .o_next_hop_slot_rvalid(),
    .o_next_hop_slot_rdata (),
    .o_next_hop_slot_rerror(),
    .o_ecc                 (result_ecc)
  );

  assign ecc_events = {result_ecc, walk_ecc, root_ecc};

  // host control
  kl_csr #(
    .NUM_ECC_SOURCES(NUM_ECC_SOURCES),
    .BUILD_B        (BUILD_B)
  ) u_csr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_s_axil_awvalid   (i_s_axil_awvalid),
    .o_s_axil_awready   (o_s_axil_awready),
    .i_s_axil_awaddr    (i_s_axil_awaddr),
    .i_s_axil_awprot    (i_s_axil_awprot),
    .i_s_axil_wvalid    (i_s_axil_wvalid),
    .o_s_axil_wready    (o_s_axil_wready),
    .i_s_axil_wdata     (i_s_axil_wdata),
    .i_s_axil_wstrb     (i_s_axil_wstrb),
    .o_s_axil_bvalid    (o_s_axil_bvalid),
    .i_s_axil_bready    (i_s_axil_bready),
    .o_s_axil_bresp     (o_s_axil_bresp),
    .i_s_axil_arvalid   (i_s_axil_arvalid),
    .o_s_axil_arready   (o_s_axil_arready),
    .i_s_axil_araddr    (i_s_axil_araddr),
    .i_s_axil_arprot    (i_s_axil_arprot),
    .o_s_axil_rvalid    (o_s_axil_rvalid),
    .i_s_axil_rready    (i_s_axil_rready),
    .o_s_axil_rdata     (o_s_axil_rdata),
    .o_s_axil_rresp     (o_s_axil_rresp),
    .o_irq              (o_irq),
    .i_init_active      (init_active),
    .i_init_index       (init_index),
    .i_init_done        (init_done),
    .o_cmd_valid        (cmd_valid),
    .i_cmd_ready        (cmd_ready),
    .o_cmd              (cmd),
    .o_cmd_ecc_error    (cmd_ecc_error),
    .i_cpl_valid        (cpl_valid),
    .o_cpl_ready        (cpl_ready),
    .i_cpl              (cpl),
    .i_fatal_host_memory(1'b0),
    .i_fatal_free_list  (1'b0),
    .i_fatal_record     (1'b0),
    .i_ecc              (ecc_events),
    .i_host_error       (1'b0),
    .i_flip             (flip_valid),
    .o_free_select      (free_select),
    .i_free_count       ('0),
    .i_deferred_count   ('0),
    .o_record_base      (record_base),
    .o_scrub_enable     (scrub_enable)
  );

  // update path not present: commands stay in the fifo
  assign cmd_ready = 1'b0;
  assign cpl_valid = 1'b0;
  assign cpl = '0;
  assign flip_valid = 1'b0;
  assign flip_vrf = '0;

  // host memory master idle
  assign o_m_axi_arvalid = 1'b0;
  assign o_m_axi_arid = '0;
  assign o_m_axi_araddr = '0;
  assign o_m_axi_arlen = '0;
  assign o_m_axi_arsize = 3'd4;
  assign o_m_axi_arburst = 2'b01;
  assign o_m_axi_arcache = 4'b0011;
  assign o_m_axi_arprot = '0;
  assign o_m_axi_arqos = '0;
  assign o_m_axi_arlock = 1'b0;
  assign o_m_axi_rready = 1'b0;
  assign o_m_axi_awvalid = 1'b0;
  assign o_m_axi_awid = '0;
  assign o_m_axi_awaddr = '0;
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = 3'd4;
  assign o_m_axi_awburst = 2'b01;
  assign o_m_axi_awcache = 4'b0011;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_awqos = '0;
  assign o_m_axi_awlock = 1'b0;
  assign o_m_axi_wvalid = 1'b0;
  assign o_m_axi_wdata = '0;
  assign o_m_axi_wstrb = '0;
  assign o_m_axi_wlast = 1'b0;
  assign o_m_axi_bready = 1'b0;

endmodule
