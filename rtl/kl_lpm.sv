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

  localparam int unsigned HOST_ECC_SOURCES = BUILD_B ? HOST_WAYS + 1 : 0;
  localparam int unsigned NUM_ECC_SOURCES = 7 + 3 * NUM_WALK_STAGES + 3 + SLOT_LANES + 4 +
      HOST_ECC_SOURCES;

  // allocator reserves: levels of a path per stage, pass 2 of IPv6 sharing stages 1 to 6
  typedef int unsigned stage_size_t[NUM_WALK_STAGES];

  localparam int unsigned LEVEL_RUN_LINES = kl_change_pkg::LEVEL_QUARTERS +
      kl_change_pkg::LEVEL_HALVES + kl_change_pkg::LEVEL_LINES + kl_change_pkg::LEVEL_LEAF_LINES;

  function automatic stage_size_t stage_reserves(int unsigned per_level);
    stage_size_t reserve;
    reserve = '{default: 0};
    for (int unsigned level = 1; level <= kl_change_pkg::MAX_LEVELS; level++) begin
      reserve[kl_change_pkg::stage_of(kl_change_pkg::LEVEL_W'(level))-1] += per_level;
    end
    return reserve;
  endfunction

  localparam stage_size_t STAGE_RESERVE = stage_reserves(LEVEL_RUN_LINES);
  // One level's leaf-backed lines only: a delete needs two levels' worth of a stage only when both
  // of its levels there are fence nodes over leaf-backed lines, and then parks until they free.
  localparam stage_size_t STAGE_LEAF_RESERVE = '{default: kl_change_pkg::LEVEL_LEAF_LINES};
  localparam stage_size_t STAGE_FENCE_RESERVE = stage_reserves(kl_change_pkg::LEVEL_FENCES);

  // The root keeps three rebuilds: the job being built and the two flips that may wait. A rebuild
  // takes at most a fence line's runs in lines, a quarter and a half.
  localparam int unsigned ROOT_REBUILDS = 1 + kl_root_pkg::WAITERS;
  localparam int unsigned ROOT_RESERVE = ROOT_REBUILDS * (ROOT_FENCE_ENTRIES + 2);
  localparam int unsigned ROOT_FENCE_RESERVE = ROOT_REBUILDS;

  for (genvar stage = 0; stage < NUM_WALK_STAGES; stage++) begin : g_reserve_check
    if ((STAGE_RESERVE[stage] >= STAGE_RUN_LINES[stage]) ||
        (STAGE_LEAF_RESERVE[stage] >= STAGE_LEAF_LINES[stage]) ||
        (STAGE_FENCE_RESERVE[stage] >= STAGE_FENCE_LINES[stage])) begin : g_bad_reserve
      $error("a walk stage's allocator reserve must be smaller than its memory");
    end
  end

  if ((ROOT_RESERVE >= ROOT_RUN_LINES) || (ROOT_FENCE_RESERVE >= ROOT_FENCE_LINES))
  begin : g_bad_root_reserve
    $error("a root allocator reserve must be smaller than its memory");
  end

  function automatic int unsigned max_depth();
    int unsigned depth;
    depth = DIRECT_ENTRIES;
    if (NUM_DESCRIPTORS * 2 > depth) depth = NUM_DESCRIPTORS * 2;
    if (ROOT_FENCE_LINES > depth) depth = ROOT_FENCE_LINES;
    if (ROOT_RUN_LINES > depth) depth = ROOT_RUN_LINES;
    for (int unsigned stage = 0; stage < NUM_WALK_STAGES; stage++) begin
      if (STAGE_FENCE_LINES[stage] > depth) depth = STAGE_FENCE_LINES[stage];
      if (STAGE_RUN_LINES[stage] > depth) depth = STAGE_RUN_LINES[stage];
      if (STAGE_LEAF_LINES[stage] > depth) depth = STAGE_LEAF_LINES[stage];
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
  logic drain_valid;
  epoch_t drain_epoch;

  // lookup pipeline tokens
  walk_token_t root_token;
  walk_token_t walk_token[NUM_WALK_STAGES+1];
  logic recirculate;
  walk_token_t reentry_token;
  walk_token_t last_token;
  walk_token_t result_token;

  // ecc events
  ecc_event_t [6:0] root_ecc;
  ecc_event_t [NUM_WALK_STAGES-1:0][2:0] walk_ecc;
  ecc_event_t [NUM_WALK_STAGES-1:0][1:0] walk_line_ecc;
  ecc_event_t [NUM_WALK_STAGES-1:0] walk_leaf_ecc;
  ecc_event_t [2:0] result_ecc;
  ecc_event_t [SLOT_LANES-1:0] slot_ecc;
  ecc_event_t record_ecc;
  ecc_event_t engine_ecc;
  logic [kl_change_pkg::LEAK_COUNT_W-1:0] unit_leaks;
  ecc_event_t publisher_ecc;
  ecc_event_t alloc_ecc;
  ecc_event_t [NUM_ECC_SOURCES-HOST_ECC_SOURCES-1:0] common_ecc;
  ecc_event_t [NUM_ECC_SOURCES-1:0] ecc_events;

  // commands and completions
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

  // dispatcher to the units that carry out commands
  logic [CONTEXTS-1:0] context_busy;
  logic change_valid;
  logic change_ready;
  logic [CONTEXT_W-1:0] change_context;
  change_t change;
  logic done_valid;
  logic done_ready;
  logic [CONTEXT_W-1:0] done_context;
  status_e done_status;
  logic control_valid;
  logic control_ready;
  control_t control;
  logic control_done;
  logic [VRF_W-1:0] control_vrf;
  status_e control_status;
  logic publisher_idle;
  logic publisher_draining;
  logic result_valid;
  logic result_ready;
  result_command_t result_command;
  logic result_done;
  status_e result_status;
  logic host_valid;
  logic host_ready;
  host_request_t host_request;
  logic host_done_valid;
  logic host_done_ready;
  status_e host_done_status;
  logic host_step;
  logic publication;
  logic epoch_step;
  logic units_deferred;
  logic aside_waiting;

  // engine to publisher
  logic edit_valid;
  logic edit_ready;
  root_edit_t edit;
  logic edit_done;
  logic [CONTEXT_W-1:0] edit_context;
  status_e edit_status;
  logic chain_valid;
  logic chain_ready;
  chain_entry_t chain;

  // record agent clients: the contexts, then the publisher
  localparam int unsigned RECORD_CLIENTS = CONTEXTS + 1;

  logic [RECORD_CLIENTS-1:0] record_valid;
  logic [RECORD_CLIENTS-1:0] record_ready;
  record_op_e [RECORD_CLIENTS-1:0] record_op;
  logic [RECORD_CLIENTS-1:0][RECORD_W-1:0] record_number;
  logic [RECORD_CLIENTS-1:0] record_new;
  logic [RECORD_CLIENTS-1:0][RECORD_SLOT_W-1:0] record_slot;
  logic [RECORD_CLIENTS-1:0][BEAT_W-1:0] record_beat;
  logic [RECORD_CLIENTS-1:0][BEAT_W-1:0] record_last;
  logic [RECORD_CLIENTS-1:0][BEAT_DATA_W-1:0] record_data;
  logic [RECORD_CLIENTS-1:0][BEAT_WORDS-1:0] record_strobe;
  logic [RECORD_CLIENTS-1:0] record_rsp_valid;
  record_status_e record_rsp_status;
  logic [RECORD_SLOT_W-1:0] record_rsp_slot;
  logic [BEAT_W-1:0] record_rsp_beat;
  logic [BEAT_DATA_W-1:0] record_rsp_data;
  logic record_rsp_last;
  logic fatal_host_memory;
  logic fatal_record;
  logic host_error;

  // write-slot scheduler ports
  logic [SLOT_PORTS-1:0] slot_req_valid;
  logic [SLOT_PORTS-1:0] slot_req_ready;
  slot_request_t [SLOT_PORTS-1:0] slot_req;
  logic [SLOT_PORTS-1:0] slot_rsp_valid;
  slot_response_t [SLOT_PORTS-1:0] slot_rsp;
  logic [1:0] node_valid;
  logic [1:0] node_ready;
  slot_request_t [1:0] node_req;
  logic flip_req_valid;
  logic flip_req_ready;
  logic [VRF_W-1:0] flip_req_vrf;
  logic flip_valid;
  logic [VRF_W-1:0] flip_vrf;

  // write-slot accesses of every memory
  logic descriptor_slot_valid;
  logic descriptor_slot_write;
  logic [$clog2(2 * NUM_DESCRIPTORS)-1:0] descriptor_slot_addr;
  descriptor_t descriptor_slot_wdata;
  logic descriptor_slot_wmask;
  logic descriptor_slot_poison;
  logic descriptor_slot_rvalid;
  descriptor_t descriptor_slot_rdata;
  logic descriptor_slot_rerror;
  logic descriptor_slot_rcorrected;
  logic root_fence_slot_valid;
  logic root_fence_slot_write;
  logic [$clog2(ROOT_FENCE_LINES)-1:0] root_fence_slot_addr;
  root_fence_line_t root_fence_slot_wdata;
  logic [NODE_WORDS-1:0] root_fence_slot_wmask;
  logic [NODE_WORDS-1:0] root_fence_slot_poison;
  logic root_fence_slot_rvalid;
  root_fence_line_t root_fence_slot_rdata;
  logic [NODE_WORDS-1:0] root_fence_slot_rerror;
  logic [NODE_WORDS-1:0] root_fence_slot_rcorrected;
  logic root_run_slot_valid;
  logic root_run_slot_write;
  logic [$clog2(ROOT_RUN_LINES)-1:0] root_run_slot_addr;
  logic [ROOT_RUN_LINE_W-1:0] root_run_slot_wdata;
  logic [NODE_WORDS-1:0] root_run_slot_wmask;
  logic [NODE_WORDS-1:0] root_run_slot_poison;
  logic root_run_slot_rvalid;
  logic [ROOT_RUN_LINE_W-1:0] root_run_slot_rdata;
  logic [NODE_WORDS-1:0] root_run_slot_rerror;
  logic [NODE_WORDS-1:0] root_run_slot_rcorrected;
  logic direct_slot_valid;
  logic [DIRECT_ROOT_W-1:0] direct_slot_root;
  logic direct_slot_write;
  logic [ROOT_BITS-1:0] direct_slot_addr;
  direct_entry_t direct_slot_wdata;
  logic direct_slot_wmask;
  logic direct_slot_poison;
  logic direct_slot_rvalid;
  direct_entry_t direct_slot_rdata;
  logic direct_slot_rerror;
  logic direct_slot_rcorrected;
  logic [NUM_WALK_STAGES-1:0] fence_slot_valid;
  logic [NUM_WALK_STAGES-1:0] fence_slot_write;
  logic [NUM_WALK_STAGES-1:0][LINE_W-1:0] fence_slot_addr;
  logic [NUM_WALK_STAGES-1:0][FENCE_LINE_W-1:0] fence_slot_wdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_slot_wmask;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_slot_poison;
  logic [NUM_WALK_STAGES-1:0] fence_slot_rvalid;
  logic [NUM_WALK_STAGES-1:0][FENCE_LINE_W-1:0] fence_slot_rdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_slot_rerror;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] fence_slot_rcorrected;
  logic [NUM_WALK_STAGES-1:0] run_slot_valid;
  logic [NUM_WALK_STAGES-1:0] run_slot_write;
  logic [NUM_WALK_STAGES-1:0][LINE_W-1:0] run_slot_addr;
  logic [NUM_WALK_STAGES-1:0][RUN_LINE_W-1:0] run_slot_wdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_slot_wmask;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_slot_poison;
  logic [NUM_WALK_STAGES-1:0] run_slot_rvalid;
  logic [NUM_WALK_STAGES-1:0][RUN_LINE_W-1:0] run_slot_rdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_slot_rerror;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] run_slot_rcorrected;
  logic [NUM_WALK_STAGES-1:0] leaf_slot_valid;
  logic [NUM_WALK_STAGES-1:0] leaf_slot_write;
  logic [NUM_WALK_STAGES-1:0][LINE_W-1:0] leaf_slot_addr;
  logic [NUM_WALK_STAGES-1:0][LEAF_LINE_W-1:0] leaf_slot_wdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_slot_wmask;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_slot_poison;
  logic [NUM_WALK_STAGES-1:0] leaf_slot_rvalid;
  logic [NUM_WALK_STAGES-1:0][LEAF_LINE_W-1:0] leaf_slot_rdata;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_slot_rerror;
  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] leaf_slot_rcorrected;
  logic ecmp_slot_valid;
  logic ecmp_slot_write;
  logic [ECMP_GROUP_W-1:0] ecmp_slot_addr;
  ecmp_line_t ecmp_slot_wdata;
  logic [SLOT_WORDS-1:0] ecmp_slot_wmask;
  logic [SLOT_WORDS-1:0] ecmp_slot_poison;
  logic ecmp_slot_rvalid;
  ecmp_line_t ecmp_slot_rdata;
  logic [SLOT_WORDS-1:0] ecmp_slot_rerror;
  logic [SLOT_WORDS-1:0] ecmp_slot_rcorrected;
  logic next_hop_slot_valid;
  logic next_hop_slot_write;
  logic [NEXT_HOP_W-1:0] next_hop_slot_addr;
  next_hop_entry_t next_hop_slot_wdata;
  logic next_hop_slot_wmask;
  logic next_hop_slot_poison;
  logic next_hop_slot_rvalid;
  next_hop_entry_t next_hop_slot_rdata;
  logic next_hop_slot_rerror;
  logic next_hop_slot_rcorrected;

  // node allocator, shared by the engine (index 0) and the publisher (index 1)
  logic [1:0] reserve_valid;
  logic [1:0] reserve_ready;
  logic [1:0][NUM_CLASSES-1:0][RESERVE_W-1:0] reserve_count;
  logic reserve_check;
  logic root_reserve_check;
  logic alloc_reserve_check;
  logic [1:0] reserve_granted;
  logic [1:0] reserve_wait;
  logic [1:0] reserve_capacity;
  logic [1:0] return_valid;
  logic [1:0][NUM_CLASSES-1:0][RESERVE_W-1:0] return_count;
  logic [1:0][NUM_CLASSES-1:0] alloc;
  logic [1:0] free_valid;
  logic [1:0] free_ready;
  logic [1:0][CLASS_W-1:0] free_class;
  logic [1:0][UNIT_W-1:0] free_unit;
  logic [1:0] free_deferred;
  logic alloc_reserve_valid;
  logic alloc_reserve_ready;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] alloc_reserve_count;
  logic alloc_reserve_granted;
  logic alloc_reserve_wait;
  logic alloc_reserve_capacity;
  logic alloc_return_valid;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] alloc_return_count;
  logic [NUM_CLASSES-1:0] unit_valid;
  logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit;
  logic [NUM_CLASSES-1:0] alloc_take;
  logic alloc_free_valid;
  logic alloc_free_ready;
  logic [CLASS_W-1:0] alloc_free_class;
  logic [UNIT_W-1:0] alloc_free_unit;
  logic alloc_free_deferred;
  logic [31:0] free_count;
  logic [31:0] deferred_count;
  logic alloc_corrected;
  logic fatal_free_list;
  logic alloc_advance;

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
    .i_last_token    (last_token),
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

  // A reservation told to wait also closes the epoch, because the deferred units it may be waiting
  // for drain only after their epoch closes, and no further flip may come to close it. A pool
  // whose deferred fifo fills asks for the same, and so does a delete set aside while units are
  // deferred.
  assign epoch_step = publication || alloc_reserve_wait || alloc_advance ||
      (aside_waiting && units_deferred);

  kl_epoch_tracker u_epoch_tracker (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_epoch        (epoch),
    .i_admit        (admit),
    .i_release      (release_valid),
    .i_release_epoch(release_epoch),
    .i_flip         (epoch_step),
    .o_live         (),
    .o_oldest       (),
    .o_drain_valid  (drain_valid),
    .o_drain_epoch  (drain_epoch)
  );

  // root stage
  kl_root_stage #(
    .ROOT_FENCE_LINES(ROOT_FENCE_LINES),
    .ROOT_RUN_LINES  (ROOT_RUN_LINES)
  ) u_root_stage (
    .i_clk                       (i_clk),
    .i_rst_n                     (i_rst_n),
    .i_slot                      (slot),
    .i_init_active               (init_active),
    .i_init_index                (init_index),
    .i_lookup                    (admitted),
    .o_token                     (root_token),
    .i_flip_valid                (flip_valid),
    .i_flip_vrf                  (flip_vrf),
    .i_descriptor_slot_valid     (descriptor_slot_valid),
    .i_descriptor_slot_write     (descriptor_slot_write),
    .i_descriptor_slot_addr      (descriptor_slot_addr),
    .i_descriptor_slot_wdata     (descriptor_slot_wdata),
    .i_descriptor_slot_wmask     (descriptor_slot_wmask),
    .i_descriptor_slot_poison    (descriptor_slot_poison),
    .o_descriptor_slot_rvalid    (descriptor_slot_rvalid),
    .o_descriptor_slot_rdata     (descriptor_slot_rdata),
    .o_descriptor_slot_rerror    (descriptor_slot_rerror),
    .o_descriptor_slot_rcorrected(descriptor_slot_rcorrected),
    .i_root_fence_slot_valid     (root_fence_slot_valid),
    .i_root_fence_slot_write     (root_fence_slot_write),
    .i_root_fence_slot_addr      (root_fence_slot_addr),
    .i_root_fence_slot_wdata     (root_fence_slot_wdata),
    .i_root_fence_slot_wmask     (root_fence_slot_wmask),
    .i_root_fence_slot_poison    (root_fence_slot_poison),
    .o_root_fence_slot_rvalid    (root_fence_slot_rvalid),
    .o_root_fence_slot_rdata     (root_fence_slot_rdata),
    .o_root_fence_slot_rerror    (root_fence_slot_rerror),
    .o_root_fence_slot_rcorrected(root_fence_slot_rcorrected),
    .i_root_run_slot_valid       (root_run_slot_valid),
    .i_root_run_slot_write       (root_run_slot_write),
    .i_root_run_slot_addr        (root_run_slot_addr),
    .i_root_run_slot_wdata       (root_run_slot_wdata),
    .i_root_run_slot_wmask       (root_run_slot_wmask),
    .i_root_run_slot_poison      (root_run_slot_poison),
    .o_root_run_slot_rvalid      (root_run_slot_rvalid),
    .o_root_run_slot_rdata       (root_run_slot_rdata),
    .o_root_run_slot_rerror      (root_run_slot_rerror),
    .o_root_run_slot_rcorrected  (root_run_slot_rcorrected),
    .i_direct_slot_valid         (direct_slot_valid),
    .i_direct_slot_root          (direct_slot_root),
    .i_direct_slot_write         (direct_slot_write),
    .i_direct_slot_addr          (direct_slot_addr),
    .i_direct_slot_wdata         (direct_slot_wdata),
    .i_direct_slot_wmask         (direct_slot_wmask),
    .i_direct_slot_poison        (direct_slot_poison),
    .o_direct_slot_rvalid        (direct_slot_rvalid),
    .o_direct_slot_rdata         (direct_slot_rdata),
    .o_direct_slot_rerror        (direct_slot_rerror),
    .o_direct_slot_rcorrected    (direct_slot_rcorrected),
    .o_ecc                       (root_ecc)
  );

  // walk stages
  assign walk_token[0] = reentry_token.lookup.valid ? reentry_token : root_token;

  for (genvar stage = 0; stage < NUM_WALK_STAGES; stage++) begin : g_walk
    localparam int unsigned FENCE_ADDR_W = (STAGE_FENCE_LINES[stage] > 1) ?
        $clog2(STAGE_FENCE_LINES[stage]) : 1;
    localparam int unsigned RUN_ADDR_W = (STAGE_RUN_LINES[stage] > 1) ?
        $clog2(STAGE_RUN_LINES[stage]) : 1;

    kl_walk_stage #(
      .STAGE      (stage + 1),
      .FENCE_LINES(STAGE_FENCE_LINES[stage]),
      .RUN_LINES  (STAGE_RUN_LINES[stage]),
      .LEAF_LINES (STAGE_LEAF_LINES[stage])
    ) u_walk_stage (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_slot                 (slot),
      .i_init_active          (init_active),
      .i_init_index           (init_index),
      .i_token                (walk_token[stage]),
      .o_token                (walk_token[stage+1]),
      .i_fence_slot_valid     (fence_slot_valid[stage]),
      .i_fence_slot_write     (fence_slot_write[stage]),
      .i_fence_slot_addr      (fence_slot_addr[stage][FENCE_ADDR_W-1:0]),
      .i_fence_slot_wdata     (fence_slot_wdata[stage]),
      .i_fence_slot_wmask     (fence_slot_wmask[stage]),
      .i_fence_slot_poison    (fence_slot_poison[stage]),
      .o_fence_slot_rvalid    (fence_slot_rvalid[stage]),
      .o_fence_slot_rdata     (fence_slot_rdata[stage]),
      .o_fence_slot_rerror    (fence_slot_rerror[stage]),
      .o_fence_slot_rcorrected(fence_slot_rcorrected[stage]),
      .i_run_slot_valid       (run_slot_valid[stage]),
      .i_run_slot_write       (run_slot_write[stage]),
      .i_run_slot_addr        (run_slot_addr[stage][RUN_ADDR_W-1:0]),
      .i_run_slot_wdata       (run_slot_wdata[stage]),
      .i_run_slot_wmask       (run_slot_wmask[stage]),
      .i_run_slot_poison      (run_slot_poison[stage]),
      .o_run_slot_rvalid      (run_slot_rvalid[stage]),
      .o_run_slot_rdata       (run_slot_rdata[stage]),
      .o_run_slot_rerror      (run_slot_rerror[stage]),
      .o_run_slot_rcorrected  (run_slot_rcorrected[stage]),
      .i_leaf_slot_valid      (leaf_slot_valid[stage]),
      .i_leaf_slot_write      (leaf_slot_write[stage]),
      .i_leaf_slot_addr       (leaf_slot_addr[stage]),
      .i_leaf_slot_wdata      (leaf_slot_wdata[stage]),
      .i_leaf_slot_wmask      (leaf_slot_wmask[stage]),
      .i_leaf_slot_poison     (leaf_slot_poison[stage]),
      .o_leaf_slot_rvalid     (leaf_slot_rvalid[stage]),
      .o_leaf_slot_rdata      (leaf_slot_rdata[stage]),
      .o_leaf_slot_rerror     (leaf_slot_rerror[stage]),
      .o_leaf_slot_rcorrected (leaf_slot_rcorrected[stage]),
      .o_ecc                  (walk_ecc[stage])
    );

    assign walk_line_ecc[stage] = walk_ecc[stage][1:0];
    assign walk_leaf_ecc[stage] = walk_ecc[stage][2];
  end

  // host routes, searched beside walk stage 8
  if (BUILD_B) begin : g_host
    localparam int unsigned GENERATION_ENTRIES = 4;

    ecc_event_t [HOST_WAYS:0] host_ecc;
    walk_token_t host_token;
    logic table_valid;
    logic table_ready;
    host_request_t table_request;
    logic table_done_valid;
    logic table_done_ready;
    status_e table_done_status;
    logic [GENERATION_ENTRIES-1:0][VRF_W-1:0] owed_vrf;
    logic [GENERATION_ENTRIES-1:0] table_owed;
    logic generation_valid;
    logic [VRF_W-1:0] generation_vrf;
    logic [GENERATION_W-1:0] generation_value;

    kl_host_generation #(
      .ENTRIES        (GENERATION_ENTRIES),
      .GENERATION_BITS(HOST_GENERATION_BITS)
    ) u_host_generation (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slot              (slot),
      .i_lookup            (admitted),
      .i_token             (walk_token[NUM_WALK_STAGES-1]),
      .o_token             (host_token),
      .i_request_valid     (host_valid),
      .o_request_ready     (host_ready),
      .i_request           (host_request),
      .o_done_valid        (host_done_valid),
      .i_done_ready        (host_done_ready),
      .o_done_status       (host_done_status),
      .o_table_valid       (table_valid),
      .i_table_ready       (table_ready),
      .o_table_request     (table_request),
      .i_table_done_valid  (table_done_valid),
      .o_table_done_ready  (table_done_ready),
      .i_table_done_status (table_done_status),
      .o_owed_vrf          (owed_vrf),
      .i_table_owed        (table_owed),
      .i_flip_valid        (flip_valid),
      .i_flip_vrf          (flip_vrf),
      .o_step              (host_step),
      .o_publish_valid     (generation_valid),
      .o_publish_vrf       (generation_vrf),
      .o_publish_generation(generation_value)
    );

    kl_host_table #(
      .LINES          (HOST_TABLE_LINES),
      .GENERATION_BITS(HOST_GENERATION_BITS),
      .QUERIES        (GENERATION_ENTRIES)
    ) u_host_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slot           (slot),
      .i_init_active    (init_active),
      .i_init_index     (init_index),
      .i_token          (host_token),
      .i_last_token     (walk_token[NUM_WALK_STAGES]),
      .o_last_token     (last_token),
      .i_request_valid  (table_valid),
      .o_request_ready  (table_ready),
      .i_request        (table_request),
      .o_done_valid     (table_done_valid),
      .i_done_ready     (table_done_ready),
      .o_done_tag       (),
      .o_done_status    (table_done_status),
      .i_flip_valid     (generation_valid),
      .i_flip_vrf       (generation_vrf),
      .i_flip_generation(generation_value),
      .i_epoch          (epoch),
      .i_drain_valid    (drain_valid),
      .i_drain_epoch    (drain_epoch),
      .i_owed_vrf       (owed_vrf),
      .o_owed           (table_owed),
      .o_idle           (),
      .o_ecc            (host_ecc)
    );

    assign ecc_events = {host_ecc, common_ecc};
  end else begin : g_no_host
    assign last_token = walk_token[NUM_WALK_STAGES];
    assign host_ready = 1'b0;
    assign host_done_valid = 1'b0;
    assign host_done_status = STATUS_OK;
    assign host_step = 1'b0;

    // build a has no host routes, so the dispatcher never asks
    logic unused_host;
    assign unused_host = ^{host_valid, host_request, host_done_ready};
    assign ecc_events = common_ecc;
  end

  // Lookup sources go in ascending memory number, the host-route ways last, which decides
  // ECC_LOOKUP_LAST between events of one edge.
  assign common_ecc = {
    alloc_ecc,
    publisher_ecc,
    engine_ecc,
    record_ecc,
    slot_ecc,
    walk_leaf_ecc,
    result_ecc,
    walk_line_ecc,
    root_ecc
  };

  // a flip of the descriptor banks, or a step of a host-route generation alone
  assign publication = flip_valid || host_step;

  // result stage, which never sees a lookup that recirculates
  always_comb begin
    result_token = last_token;
    result_token.lookup.valid = last_token.lookup.valid && !recirculate;
  end

  kl_result_stage u_result_stage (
    .i_clk                     (i_clk),
    .i_rst_n                   (i_rst_n),
    .i_slot                    (slot),
    .i_init_active             (init_active),
    .i_init_index              (init_index),
    .i_token                   (result_token),
    .o_cb_write_valid          (cb_write_valid),
    .o_cb_write_index          (cb_write_index),
    .o_cb_write_response       (cb_write_response),
    .o_release                 (release_valid),
    .o_release_epoch           (release_epoch),
    .i_ecmp_slot_valid         (ecmp_slot_valid),
    .i_ecmp_slot_write         (ecmp_slot_write),
    .i_ecmp_slot_addr          (ecmp_slot_addr),
    .i_ecmp_slot_wdata         (ecmp_slot_wdata),
    .i_ecmp_slot_wmask         (ecmp_slot_wmask),
    .i_ecmp_slot_poison        (ecmp_slot_poison),
    .o_ecmp_slot_rvalid        (ecmp_slot_rvalid),
    .o_ecmp_slot_rdata         (ecmp_slot_rdata),
    .o_ecmp_slot_rerror        (ecmp_slot_rerror),
    .o_ecmp_slot_rcorrected    (ecmp_slot_rcorrected),
    .i_next_hop_slot_valid     (next_hop_slot_valid),
    .i_next_hop_slot_write     (next_hop_slot_write),
    .i_next_hop_slot_addr      (next_hop_slot_addr),
    .i_next_hop_slot_wdata     (next_hop_slot_wdata),
    .i_next_hop_slot_wmask     (next_hop_slot_wmask),
    .i_next_hop_slot_poison    (next_hop_slot_poison),
    .o_next_hop_slot_rvalid    (next_hop_slot_rvalid),
    .o_next_hop_slot_rdata     (next_hop_slot_rdata),
    .o_next_hop_slot_rerror    (next_hop_slot_rerror),
    .o_next_hop_slot_rcorrected(next_hop_slot_rcorrected),
    .o_ecc                     (result_ecc)
  );

  // host control
  kl_csr #(
    .NUM_ECC_SOURCES(NUM_ECC_SOURCES),
    .LEAK_W         (kl_change_pkg::LEAK_COUNT_W),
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
    .i_fatal_host_memory(fatal_host_memory),
    .i_fatal_free_list  (fatal_free_list),
    .i_fatal_record     (fatal_record),
    .i_ecc              (ecc_events),
    .i_host_error       (host_error),
    .i_flip             (flip_valid),
    .i_unit_leaks       (unit_leaks),
    .o_free_select      (free_select),
    .i_free_count       (free_count),
    .i_deferred_count   (deferred_count),
    .o_record_base      (record_base),
    .o_scrub_enable     (scrub_enable)
  );

  // command dispatch
  // changes issued and not yet done, for the publisher's direct entry rebuild
  logic [CONTEXTS-1:0] context_held;

  kl_cmd_dispatch #(
    .BUILD_B(BUILD_B)
  ) u_cmd_dispatch (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cmd_valid     (cmd_valid),
    .o_cmd_ready     (cmd_ready),
    .i_cmd           (cmd),
    .i_cmd_ecc_error (cmd_ecc_error),
    .o_cpl_valid     (cpl_valid),
    .i_cpl_ready     (cpl_ready),
    .o_cpl           (cpl),
    .i_context_busy  (context_busy),
    .o_change_valid  (change_valid),
    .i_change_ready  (change_ready),
    .o_change_context(change_context),
    .o_change        (change),
    .i_done_valid    (done_valid),
    .o_done_ready    (done_ready),
    .i_done_context  (done_context),
    .i_done_status   (done_status),
    .o_control_valid (control_valid),
    .i_control_ready (control_ready),
    .o_control       (control),
    .i_control_done  (control_done),
    .i_control_vrf   (control_vrf),
    .i_control_status(control_status),
    .i_publisher_idle(publisher_idle),
    .o_result_valid  (result_valid),
    .i_result_ready  (result_ready),
    .o_result        (result_command),
    .i_result_done   (result_done),
    .i_result_status (result_status),
    .o_host_valid       (host_valid),
    .i_host_ready       (host_ready),
    .o_host             (host_request),
    .i_host_done_valid  (host_done_valid),
    .o_host_done_ready  (host_done_ready),
    .i_host_done_status (host_done_status),
    .i_flip          (publication),
    .i_epoch         (epoch),
    .i_drain_valid   (drain_valid),
    .i_drain_epoch   (drain_epoch),
    .i_units_deferred(units_deferred),
    .i_publisher_draining(publisher_draining),
    .o_aside_waiting (aside_waiting),
    .i_fatal         (fatal_host_memory || fatal_record || fatal_free_list),
    .o_context_held  (context_held)
  );

  // change contexts
  kl_change_engine #(
    .STAGE_FENCE_LINES(STAGE_FENCE_LINES),
    .STAGE_RUN_LINES  (STAGE_RUN_LINES),
    .STAGE_LEAF_LINES (STAGE_LEAF_LINES)
  ) u_change_engine (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .o_context_busy      (context_busy),
    .i_change_valid      (change_valid),
    .o_change_ready      (change_ready),
    .i_change_context    (change_context),
    .i_change            (change),
    .o_done_valid        (done_valid),
    .i_done_ready        (done_ready),
    .o_done_context      (done_context),
    .o_done_status       (done_status),
    .o_edit_valid        (edit_valid),
    .i_edit_ready        (edit_ready),
    .o_edit              (edit),
    .i_edit_done         (edit_done),
    .i_edit_context      (edit_context),
    .i_edit_status       (edit_status),
    .o_chain_valid       (chain_valid),
    .i_chain_ready       (chain_ready),
    .o_chain             (chain),
    .o_record_valid      (record_valid[CONTEXTS-1:0]),
    .i_record_ready      (record_ready[CONTEXTS-1:0]),
    .o_record_op         (record_op[CONTEXTS-1:0]),
    .o_record_number     (record_number[CONTEXTS-1:0]),
    .o_record_new        (record_new[CONTEXTS-1:0]),
    .o_record_slot       (record_slot[CONTEXTS-1:0]),
    .o_record_beat       (record_beat[CONTEXTS-1:0]),
    .o_record_last       (record_last[CONTEXTS-1:0]),
    .o_record_data       (record_data[CONTEXTS-1:0]),
    .o_record_strobe     (record_strobe[CONTEXTS-1:0]),
    .i_record_rsp_valid  (record_rsp_valid[CONTEXTS-1:0]),
    .i_record_rsp_status (record_rsp_status),
    .i_record_rsp_slot   (record_rsp_slot),
    .i_record_rsp_beat   (record_rsp_beat),
    .i_record_rsp_data   (record_rsp_data),
    .i_record_rsp_last   (record_rsp_last),
    .o_node_valid        (node_valid[0]),
    .i_node_ready        (node_ready[0]),
    .o_node_req          (node_req[0]),
    .o_ancestor_valid    (slot_req_valid[SLOT_PORT_ANCESTOR]),
    .i_ancestor_ready    (slot_req_ready[SLOT_PORT_ANCESTOR]),
    .o_ancestor_req      (slot_req[SLOT_PORT_ANCESTOR]),
    .i_ancestor_rsp_valid(slot_rsp_valid[SLOT_PORT_ANCESTOR]),
    .i_ancestor_rsp      (slot_rsp[SLOT_PORT_ANCESTOR]),
    .o_reserve_valid     (reserve_valid[0]),
    .i_reserve_ready     (reserve_ready[0]),
    .o_reserve_count     (reserve_count[0]),
    .o_reserve_check     (reserve_check),
    .i_reserve_granted   (reserve_granted[0]),
    .i_reserve_wait      (reserve_wait[0]),
    .i_reserve_capacity  (reserve_capacity[0]),
    .o_return_valid      (return_valid[0]),
    .o_return_count      (return_count[0]),
    .i_unit_valid        (unit_valid),
    .i_unit              (unit),
    .o_alloc             (alloc[0]),
    .o_free_valid        (free_valid[0]),
    .i_free_ready        (free_ready[0]),
    .o_free_class        (free_class[0]),
    .o_free_unit         (free_unit[0]),
    .o_free_deferred     (free_deferred[0]),
    .o_ecc               (engine_ecc),
    .o_unit_leaks        (unit_leaks)
  );

  // root publisher
  kl_root_publisher #(
    .ROOT_FENCE_LINES(ROOT_FENCE_LINES),
    .ROOT_RUN_LINES  (ROOT_RUN_LINES)
  ) u_root_publisher (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_edit_valid       (edit_valid),
    .o_edit_ready       (edit_ready),
    .i_edit             (edit),
    .o_edit_done        (edit_done),
    .o_edit_context     (edit_context),
    .o_edit_status      (edit_status),
    .i_chain_valid      (chain_valid),
    .o_chain_ready      (chain_ready),
    .i_chain            (chain),
    .i_control_valid    (control_valid),
    .o_control_ready    (control_ready),
    .i_control          (control),
    .o_control_done     (control_done),
    .o_control_vrf      (control_vrf),
    .o_control_status   (control_status),
    .o_idle             (publisher_idle),
    .o_draining         (publisher_draining),
    .o_record_valid     (record_valid[CONTEXTS]),
    .i_record_ready     (record_ready[CONTEXTS]),
    .o_record_op        (record_op[CONTEXTS]),
    .o_record_number    (record_number[CONTEXTS]),
    .o_record_new       (record_new[CONTEXTS]),
    .o_record_slot      (record_slot[CONTEXTS]),
    .o_record_beat      (record_beat[CONTEXTS]),
    .o_record_last      (record_last[CONTEXTS]),
    .o_record_data      (record_data[CONTEXTS]),
    .o_record_strobe    (record_strobe[CONTEXTS]),
    .i_record_rsp_valid (record_rsp_valid[CONTEXTS]),
    .i_record_rsp_status(record_rsp_status),
    .i_record_rsp_slot  (record_rsp_slot),
    .i_record_rsp_beat  (record_rsp_beat),
    .i_record_rsp_data  (record_rsp_data),
    .i_record_rsp_last  (record_rsp_last),
    .o_node_valid       (node_valid[1]),
    .i_node_ready       (node_ready[1]),
    .o_node_req         (node_req[1]),
    .o_drain_valid      (slot_req_valid[SLOT_PORT_DRAIN]),
    .i_drain_ready      (slot_req_ready[SLOT_PORT_DRAIN]),
    .o_drain_req        (slot_req[SLOT_PORT_DRAIN]),
    .i_drain_rsp_valid  (slot_rsp_valid[SLOT_PORT_DRAIN]),
    .i_drain_rsp        (slot_rsp[SLOT_PORT_DRAIN]),
    .o_flip_req_valid   (flip_req_valid),
    .i_flip_req_ready   (flip_req_ready),
    .o_flip_req_vrf     (flip_req_vrf),
    .i_flip_valid       (flip_valid),
    .i_flip_vrf         (flip_vrf),
    .i_context_held     (context_held),
    .i_epoch            (epoch),
    .i_drain_epoch_valid(drain_valid),
    .i_drain_epoch      (drain_epoch),
    .o_reserve_valid    (reserve_valid[1]),
    .i_reserve_ready    (reserve_ready[1]),
    .o_reserve_check    (root_reserve_check),
    .o_reserve_count    (reserve_count[1]),
    .i_reserve_granted  (reserve_granted[1]),
    .i_reserve_wait     (reserve_wait[1]),
    .i_reserve_capacity (reserve_capacity[1]),
    .o_return_valid     (return_valid[1]),
    .o_return_count     (return_count[1]),
    .i_unit_valid       (unit_valid),
    .i_unit             (unit),
    .o_alloc            (alloc[1]),
    .o_free_valid       (free_valid[1]),
    .i_free_ready       (free_ready[1]),
    .o_free_class       (free_class[1]),
    .o_free_unit        (free_unit[1]),
    .o_free_deferred    (free_deferred[1]),
    .o_ecc              (publisher_ecc)
  );

  // next-hop and ecmp writes
  kl_result_writer u_result_writer (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_result_valid  (result_valid),
    .o_result_ready  (result_ready),
    .i_result        (result_command),
    .o_result_done   (result_done),
    .o_result_status (result_status),
    .o_slot_valid    (slot_req_valid[SLOT_PORT_RESULT]),
    .i_slot_ready    (slot_req_ready[SLOT_PORT_RESULT]),
    .o_slot_req      (slot_req[SLOT_PORT_RESULT]),
    .i_slot_rsp_valid(slot_rsp_valid[SLOT_PORT_RESULT]),
    .i_slot_rsp      (slot_rsp[SLOT_PORT_RESULT])
  );

  // shadow records
  kl_record_agent #(
    .NUM_CLIENTS(RECORD_CLIENTS),
    .RECORD_W   (RECORD_W)
  ) u_record_agent (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_record_base      (record_base),
    .i_request_valid    (record_valid),
    .o_request_ready    (record_ready),
    .i_request_op       (record_op),
    .i_request_record   (record_number),
    .i_request_new      (record_new),
    .i_request_slot     (record_slot),
    .i_request_beat     (record_beat),
    .i_request_last     (record_last),
    .i_request_data     (record_data),
    .i_request_strobe   (record_strobe),
    .o_response_valid   (record_rsp_valid),
    .o_response_status  (record_rsp_status),
    .o_response_slot    (record_rsp_slot),
    .o_response_beat    (record_rsp_beat),
    .o_response_data    (record_rsp_data),
    .o_response_last    (record_rsp_last),
    .o_fatal_host_memory(fatal_host_memory),
    .o_fatal_record     (fatal_record),
    .o_host_error       (host_error),
    .o_ecc              (record_ecc),
    .o_m_axi_arvalid    (o_m_axi_arvalid),
    .i_m_axi_arready    (i_m_axi_arready),
    .o_m_axi_arid       (o_m_axi_arid),
    .o_m_axi_araddr     (o_m_axi_araddr),
    .o_m_axi_arlen      (o_m_axi_arlen),
    .o_m_axi_arsize     (o_m_axi_arsize),
    .o_m_axi_arburst    (o_m_axi_arburst),
    .o_m_axi_arcache    (o_m_axi_arcache),
    .o_m_axi_arprot     (o_m_axi_arprot),
    .o_m_axi_arqos      (o_m_axi_arqos),
    .o_m_axi_arlock     (o_m_axi_arlock),
    .i_m_axi_rvalid     (i_m_axi_rvalid),
    .o_m_axi_rready     (o_m_axi_rready),
    .i_m_axi_rid        (i_m_axi_rid),
    .i_m_axi_rdata      (i_m_axi_rdata),
    .i_m_axi_rresp      (i_m_axi_rresp),
    .i_m_axi_rlast      (i_m_axi_rlast),
    .o_m_axi_awvalid    (o_m_axi_awvalid),
    .i_m_axi_awready    (i_m_axi_awready),
    .o_m_axi_awid       (o_m_axi_awid),
    .o_m_axi_awaddr     (o_m_axi_awaddr),
    .o_m_axi_awlen      (o_m_axi_awlen),
    .o_m_axi_awsize     (o_m_axi_awsize),
    .o_m_axi_awburst    (o_m_axi_awburst),
    .o_m_axi_awcache    (o_m_axi_awcache),
    .o_m_axi_awprot     (o_m_axi_awprot),
    .o_m_axi_awqos      (o_m_axi_awqos),
    .o_m_axi_awlock     (o_m_axi_awlock),
    .o_m_axi_wvalid     (o_m_axi_wvalid),
    .i_m_axi_wready     (i_m_axi_wready),
    .o_m_axi_wdata      (o_m_axi_wdata),
    .o_m_axi_wstrb      (o_m_axi_wstrb),
    .o_m_axi_wlast      (o_m_axi_wlast),
    .i_m_axi_bvalid     (i_m_axi_bvalid),
    .o_m_axi_bready     (o_m_axi_bready),
    .i_m_axi_bid        (i_m_axi_bid),
    .i_m_axi_bresp      (i_m_axi_bresp)
  );

  // node port shared by the engine and the publisher
  kl_slot_port_mux #(
    .REQUESTERS(2)
  ) u_node_mux (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(node_valid),
    .o_ready(node_ready),
    .i_req  (node_req),
    .o_valid(slot_req_valid[SLOT_PORT_NODE]),
    .i_ready(slot_req_ready[SLOT_PORT_NODE]),
    .o_req  (slot_req[SLOT_PORT_NODE])
  );

  // scrubber
  kl_scrubber #(
    .ROOT_FENCE_LINES (ROOT_FENCE_LINES),
    .ROOT_RUN_LINES   (ROOT_RUN_LINES),
    .STAGE_FENCE_LINES(STAGE_FENCE_LINES),
    .STAGE_RUN_LINES  (STAGE_RUN_LINES),
    .STAGE_LEAF_LINES (STAGE_LEAF_LINES)
  ) u_scrubber (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_slot     (slot),
    .i_init_done(init_done),
    .i_enable   (scrub_enable),
    .o_req_valid(slot_req_valid[SLOT_PORT_SCRUB]),
    .i_req_ready(slot_req_ready[SLOT_PORT_SCRUB]),
    .o_req      (slot_req[SLOT_PORT_SCRUB]),
    .i_rsp_valid(slot_rsp_valid[SLOT_PORT_SCRUB]),
    .i_rsp      (slot_rsp[SLOT_PORT_SCRUB])
  );

  // write slots
  kl_slot_scheduler #(
    .ROOT_FENCE_LINES (ROOT_FENCE_LINES),
    .ROOT_RUN_LINES   (ROOT_RUN_LINES),
    .STAGE_FENCE_LINES(STAGE_FENCE_LINES),
    .STAGE_RUN_LINES  (STAGE_RUN_LINES),
    .STAGE_LEAF_LINES (STAGE_LEAF_LINES)
  ) u_slot_scheduler (
    .i_clk                       (i_clk),
    .i_rst_n                     (i_rst_n),
    .i_slot                      (slot),
    .i_init_active               (init_active),
    .i_req_valid                 (slot_req_valid),
    .o_req_ready                 (slot_req_ready),
    .i_req                       (slot_req),
    .o_rsp_valid                 (slot_rsp_valid),
    .o_rsp                       (slot_rsp),
    .i_flip_req_valid            (flip_req_valid),
    .o_flip_req_ready            (flip_req_ready),
    .i_flip_req_vrf              (flip_req_vrf),
    .o_flip_valid                (flip_valid),
    .o_flip_vrf                  (flip_vrf),
    .o_descriptor_slot_valid     (descriptor_slot_valid),
    .o_descriptor_slot_write     (descriptor_slot_write),
    .o_descriptor_slot_addr      (descriptor_slot_addr),
    .o_descriptor_slot_wdata     (descriptor_slot_wdata),
    .o_descriptor_slot_wmask     (descriptor_slot_wmask),
    .o_descriptor_slot_poison    (descriptor_slot_poison),
    .i_descriptor_slot_rvalid    (descriptor_slot_rvalid),
    .i_descriptor_slot_rdata     (descriptor_slot_rdata),
    .i_descriptor_slot_rerror    (descriptor_slot_rerror),
    .i_descriptor_slot_rcorrected(descriptor_slot_rcorrected),
    .o_root_fence_slot_valid     (root_fence_slot_valid),
    .o_root_fence_slot_write     (root_fence_slot_write),
    .o_root_fence_slot_addr      (root_fence_slot_addr),
    .o_root_fence_slot_wdata     (root_fence_slot_wdata),
    .o_root_fence_slot_wmask     (root_fence_slot_wmask),
    .o_root_fence_slot_poison    (root_fence_slot_poison),
    .i_root_fence_slot_rvalid    (root_fence_slot_rvalid),
    .i_root_fence_slot_rdata     (root_fence_slot_rdata),
    .i_root_fence_slot_rerror    (root_fence_slot_rerror),
    .i_root_fence_slot_rcorrected(root_fence_slot_rcorrected),
    .o_root_run_slot_valid       (root_run_slot_valid),
    .o_root_run_slot_write       (root_run_slot_write),
    .o_root_run_slot_addr        (root_run_slot_addr),
    .o_root_run_slot_wdata       (root_run_slot_wdata),
    .o_root_run_slot_wmask       (root_run_slot_wmask),
    .o_root_run_slot_poison      (root_run_slot_poison),
    .i_root_run_slot_rvalid      (root_run_slot_rvalid),
    .i_root_run_slot_rdata       (root_run_slot_rdata),
    .i_root_run_slot_rerror      (root_run_slot_rerror),
    .i_root_run_slot_rcorrected  (root_run_slot_rcorrected),
    .o_direct_slot_valid         (direct_slot_valid),
    .o_direct_slot_root          (direct_slot_root),
    .o_direct_slot_write         (direct_slot_write),
    .o_direct_slot_addr          (direct_slot_addr),
    .o_direct_slot_wdata         (direct_slot_wdata),
    .o_direct_slot_wmask         (direct_slot_wmask),
    .o_direct_slot_poison        (direct_slot_poison),
    .i_direct_slot_rvalid        (direct_slot_rvalid),
    .i_direct_slot_rdata         (direct_slot_rdata),
    .i_direct_slot_rerror        (direct_slot_rerror),
    .i_direct_slot_rcorrected    (direct_slot_rcorrected),
    .o_walk_fence_slot_valid     (fence_slot_valid),
    .o_walk_fence_slot_write     (fence_slot_write),
    .o_walk_fence_slot_addr      (fence_slot_addr),
    .o_walk_fence_slot_wdata     (fence_slot_wdata),
    .o_walk_fence_slot_wmask     (fence_slot_wmask),
    .o_walk_fence_slot_poison    (fence_slot_poison),
    .i_walk_fence_slot_rvalid    (fence_slot_rvalid),
    .i_walk_fence_slot_rdata     (fence_slot_rdata),
    .i_walk_fence_slot_rerror    (fence_slot_rerror),
    .i_walk_fence_slot_rcorrected(fence_slot_rcorrected),
    .o_walk_run_slot_valid       (run_slot_valid),
    .o_walk_run_slot_write       (run_slot_write),
    .o_walk_run_slot_addr        (run_slot_addr),
    .o_walk_run_slot_wdata       (run_slot_wdata),
    .o_walk_run_slot_wmask       (run_slot_wmask),
    .o_walk_run_slot_poison      (run_slot_poison),
    .i_walk_run_slot_rvalid      (run_slot_rvalid),
    .i_walk_run_slot_rdata       (run_slot_rdata),
    .i_walk_run_slot_rerror      (run_slot_rerror),
    .i_walk_run_slot_rcorrected  (run_slot_rcorrected),
    .o_walk_leaf_slot_valid      (leaf_slot_valid),
    .o_walk_leaf_slot_write      (leaf_slot_write),
    .o_walk_leaf_slot_addr       (leaf_slot_addr),
    .o_walk_leaf_slot_wdata      (leaf_slot_wdata),
    .o_walk_leaf_slot_wmask      (leaf_slot_wmask),
    .o_walk_leaf_slot_poison     (leaf_slot_poison),
    .i_walk_leaf_slot_rvalid     (leaf_slot_rvalid),
    .i_walk_leaf_slot_rdata      (leaf_slot_rdata),
    .i_walk_leaf_slot_rerror     (leaf_slot_rerror),
    .i_walk_leaf_slot_rcorrected (leaf_slot_rcorrected),
    .o_ecmp_slot_valid           (ecmp_slot_valid),
    .o_ecmp_slot_write           (ecmp_slot_write),
    .o_ecmp_slot_addr            (ecmp_slot_addr),
    .o_ecmp_slot_wdata           (ecmp_slot_wdata),
    .o_ecmp_slot_wmask           (ecmp_slot_wmask),
    .o_ecmp_slot_poison          (ecmp_slot_poison),
    .i_ecmp_slot_rvalid          (ecmp_slot_rvalid),
    .i_ecmp_slot_rdata           (ecmp_slot_rdata),
    .i_ecmp_slot_rerror          (ecmp_slot_rerror),
    .i_ecmp_slot_rcorrected      (ecmp_slot_rcorrected),
    .o_next_hop_slot_valid       (next_hop_slot_valid),
    .o_next_hop_slot_write       (next_hop_slot_write),
    .o_next_hop_slot_addr        (next_hop_slot_addr),
    .o_next_hop_slot_wdata       (next_hop_slot_wdata),
    .o_next_hop_slot_wmask       (next_hop_slot_wmask),
    .o_next_hop_slot_poison      (next_hop_slot_poison),
    .i_next_hop_slot_rvalid      (next_hop_slot_rvalid),
    .i_next_hop_slot_rdata       (next_hop_slot_rdata),
    .i_next_hop_slot_rerror      (next_hop_slot_rerror),
    .i_next_hop_slot_rcorrected  (next_hop_slot_rcorrected),
    .o_ecc                       (slot_ecc)
  );

  // node allocator
  kl_alloc_mux u_alloc_mux (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_reserve_valid   (reserve_valid),
    .o_reserve_ready   (reserve_ready),
    .i_reserve_count   (reserve_count),
    .i_reserve_check   ({root_reserve_check, reserve_check}),
    .o_reserve_granted (reserve_granted),
    .o_reserve_wait    (reserve_wait),
    .o_reserve_capacity(reserve_capacity),
    .i_return_valid    (return_valid),
    .i_return_count    (return_count),
    .i_alloc           (alloc),
    .i_free_valid      (free_valid),
    .o_free_ready      (free_ready),
    .i_free_class      (free_class),
    .i_free_unit       (free_unit),
    .i_free_deferred   (free_deferred),
    .o_reserve_valid   (alloc_reserve_valid),
    .i_reserve_ready   (alloc_reserve_ready),
    .o_reserve_count   (alloc_reserve_count),
    .o_reserve_check   (alloc_reserve_check),
    .i_reserve_granted (alloc_reserve_granted),
    .i_reserve_wait    (alloc_reserve_wait),
    .i_reserve_capacity(alloc_reserve_capacity),
    .o_return_valid    (alloc_return_valid),
    .o_return_count    (alloc_return_count),
    .o_alloc           (alloc_take),
    .o_free_valid      (alloc_free_valid),
    .i_free_ready      (alloc_free_ready),
    .o_free_class      (alloc_free_class),
    .o_free_unit       (alloc_free_unit),
    .o_free_deferred   (alloc_free_deferred)
  );

  kl_node_alloc #(
    .STAGE_RUN_LINES    (STAGE_RUN_LINES),
    .STAGE_LEAF_LINES   (STAGE_LEAF_LINES),
    .STAGE_FENCE_LINES  (STAGE_FENCE_LINES),
    .ROOT_RUN_LINES     (ROOT_RUN_LINES),
    .ROOT_FENCE_LINES   (ROOT_FENCE_LINES),
    .RECORD_UNITS       (RECORD_COUNT - FIRST_ALLOC_RECORD),
    .STAGE_RESERVE      (STAGE_RESERVE),
    .STAGE_LEAF_RESERVE (STAGE_LEAF_RESERVE),
    .STAGE_FENCE_RESERVE(STAGE_FENCE_RESERVE),
    .ROOT_RESERVE       (ROOT_RESERVE),
    .ROOT_FENCE_RESERVE (ROOT_FENCE_RESERVE),
    .UNIT_W             (UNIT_W),
    .RESERVE_W          (RESERVE_W)
  ) u_node_alloc (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_epoch           (epoch),
    .i_drain_valid     (drain_valid),
    .i_drain_epoch     (drain_epoch),
    .o_advance_request (alloc_advance),
    .o_deferred_any    (units_deferred),
    .o_ready           (),
    .i_reserve_valid   (alloc_reserve_valid),
    .o_reserve_ready   (alloc_reserve_ready),
    .i_reserve_count   (alloc_reserve_count),
    .i_reserve_check   (alloc_reserve_check),
    .o_reserve_granted (alloc_reserve_granted),
    .o_reserve_wait    (alloc_reserve_wait),
    .o_reserve_capacity(alloc_reserve_capacity),
    .i_return_valid    (alloc_return_valid),
    .i_return_count    (alloc_return_count),
    .o_unit_valid      (unit_valid),
    .o_unit            (unit),
    .i_alloc           (alloc_take),
    .i_free_valid      (alloc_free_valid),
    .o_free_ready      (alloc_free_ready),
    .i_free_class      (alloc_free_class),
    .i_free_unit       (alloc_free_unit),
    .i_free_deferred   (alloc_free_deferred),
    .i_select          (free_select),
    .o_free_count      (free_count),
    .o_deferred_count  (deferred_count),
    .o_corrected       (alloc_corrected),
    .o_fatal           (fatal_free_list)
  );

  // free-list words corrected on their way out; an uncorrectable one stops changes, counted once
  logic fatal_free_list_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fatal_free_list_r <= 1'b0;
    else fatal_free_list_r <= fatal_free_list;
  end

  assign alloc_ecc = '{
    lookup: 1'b0,
    corrected: alloc_corrected,
    uncorrectable: fatal_free_list && !fatal_free_list_r,
    memory: MEM_FREE_LIST,
    line: '0
  };

endmodule
