module kl_slot_scheduler
  import kl_pkg::*;
  import kl_slot_pkg::*;
#(
    parameter int unsigned ROOT_FENCE_LINES = 2048,
    parameter int unsigned ROOT_RUN_LINES = 16384,
    parameter int unsigned STAGE_FENCE_LINES[NUM_WALK_STAGES] = '{
        24576,
        8192,
        4096,
        4096,
        1024,
        1024,
        1024,
        1024
    },
    parameter int unsigned STAGE_RUN_LINES[NUM_WALK_STAGES] = '{
        98304,
        32768,
        32768,
        32768,
        8192,
        8192,
        8192,
        8192
    },
    parameter int unsigned STAGE_LEAF_LINES[NUM_WALK_STAGES] = '{
        STAGE_RUN_LINES[0] / 8,
        STAGE_RUN_LINES[1] / 8,
        STAGE_RUN_LINES[2] / 8,
        STAGE_RUN_LINES[3] / 8,
        STAGE_RUN_LINES[4] / 8,
        STAGE_RUN_LINES[5] / 8,
        STAGE_RUN_LINES[6] / 8,
        STAGE_RUN_LINES[7] / 8
    },
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned FLIP_DEPTH = 4,
    localparam int unsigned DESCRIPTOR_ADDR_W = $clog2(2 * NUM_DESCRIPTORS),
    localparam int unsigned ROOT_FENCE_ADDR_W = (ROOT_FENCE_LINES > 1) ? $clog2(
        ROOT_FENCE_LINES
    ) : 1,
    localparam int unsigned ROOT_RUN_ADDR_W = (ROOT_RUN_LINES > 1) ? $clog2(ROOT_RUN_LINES) : 1,
    localparam int unsigned ECMP_WORDS = SLOT_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_init_active,

    // request ports, index 0 highest priority
    input  logic          [SLOT_PORTS-1:0] i_req_valid,
    output logic          [SLOT_PORTS-1:0] o_req_ready,
    input  slot_request_t [SLOT_PORTS-1:0] i_req,

    // read responses, one cycle, not stalled
    output logic           [SLOT_PORTS-1:0] o_rsp_valid,
    output slot_response_t [SLOT_PORTS-1:0] o_rsp,

    // flip requests and flips
    input  logic             i_flip_req_valid,
    output logic             o_flip_req_ready,
    input  logic [VRF_W-1:0] i_flip_req_vrf,
    output logic             o_flip_valid,
    output logic [VRF_W-1:0] o_flip_vrf,

    // descriptors
    output logic                                o_descriptor_slot_valid,
    output logic                                o_descriptor_slot_write,
    output logic        [DESCRIPTOR_ADDR_W-1:0] o_descriptor_slot_addr,
    output descriptor_t                         o_descriptor_slot_wdata,
    output logic                                o_descriptor_slot_wmask,
    output logic                                o_descriptor_slot_poison,
    input  logic                                i_descriptor_slot_rvalid,
    input  descriptor_t                         i_descriptor_slot_rdata,
    input  logic                                i_descriptor_slot_rerror,
    input  logic                                i_descriptor_slot_rcorrected,

    // root fence lines
    output logic                                     o_root_fence_slot_valid,
    output logic                                     o_root_fence_slot_write,
    output logic             [ROOT_FENCE_ADDR_W-1:0] o_root_fence_slot_addr,
    output root_fence_line_t                         o_root_fence_slot_wdata,
    output logic             [       NODE_WORDS-1:0] o_root_fence_slot_wmask,
    output logic             [       NODE_WORDS-1:0] o_root_fence_slot_poison,
    input  logic                                     i_root_fence_slot_rvalid,
    input  root_fence_line_t                         i_root_fence_slot_rdata,
    input  logic             [       NODE_WORDS-1:0] i_root_fence_slot_rerror,
    input  logic             [       NODE_WORDS-1:0] i_root_fence_slot_rcorrected,

    // root run lines
    output logic                       o_root_run_slot_valid,
    output logic                       o_root_run_slot_write,
    output logic [ROOT_RUN_ADDR_W-1:0] o_root_run_slot_addr,
    output logic [ROOT_RUN_LINE_W-1:0] o_root_run_slot_wdata,
    output logic [     NODE_WORDS-1:0] o_root_run_slot_wmask,
    output logic [     NODE_WORDS-1:0] o_root_run_slot_poison,
    input  logic                       i_root_run_slot_rvalid,
    input  logic [ROOT_RUN_LINE_W-1:0] i_root_run_slot_rdata,
    input  logic [     NODE_WORDS-1:0] i_root_run_slot_rerror,
    input  logic [     NODE_WORDS-1:0] i_root_run_slot_rcorrected,

    // direct roots
    output logic                              o_direct_slot_valid,
    output logic          [DIRECT_ROOT_W-1:0] o_direct_slot_root,
    output logic                              o_direct_slot_write,
    output logic          [    ROOT_BITS-1:0] o_direct_slot_addr,
    output direct_entry_t                     o_direct_slot_wdata,
    output logic                              o_direct_slot_wmask,
    output logic                              o_direct_slot_poison,
    input  logic                              i_direct_slot_rvalid,
    input  direct_entry_t                     i_direct_slot_rdata,
    input  logic                              i_direct_slot_rerror,
    input  logic                              i_direct_slot_rcorrected,

    // walk stage fence lines, index k for stage k + 1
    output logic [NUM_WALK_STAGES-1:0]                   o_walk_fence_slot_valid,
    output logic [NUM_WALK_STAGES-1:0]                   o_walk_fence_slot_write,
    output logic [NUM_WALK_STAGES-1:0][      LINE_W-1:0] o_walk_fence_slot_addr,
    output logic [NUM_WALK_STAGES-1:0][FENCE_LINE_W-1:0] o_walk_fence_slot_wdata,
    output logic [NUM_WALK_STAGES-1:0][  NODE_WORDS-1:0] o_walk_fence_slot_wmask,
    output logic [NUM_WALK_STAGES-1:0][  NODE_WORDS-1:0] o_walk_fence_slot_poison,
    input  logic [NUM_WALK_STAGES-1:0]                   i_walk_fence_slot_rvalid,
    input  logic [NUM_WALK_STAGES-1:0][FENCE_LINE_W-1:0] i_walk_fence_slot_rdata,
    input  logic [NUM_WALK_STAGES-1:0][  NODE_WORDS-1:0] i_walk_fence_slot_rerror,
    input  logic [NUM_WALK_STAGES-1:0][  NODE_WORDS-1:0] i_walk_fence_slot_rcorrected,

    // walk stage run lines
    output logic [NUM_WALK_STAGES-1:0]                 o_walk_run_slot_valid,
    output logic [NUM_WALK_STAGES-1:0]                 o_walk_run_slot_write,
    output logic [NUM_WALK_STAGES-1:0][    LINE_W-1:0] o_walk_run_slot_addr,
    output logic [NUM_WALK_STAGES-1:0][RUN_LINE_W-1:0] o_walk_run_slot_wdata,
    output logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] o_walk_run_slot_wmask,
    output logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] o_walk_run_slot_poison,
    input  logic [NUM_WALK_STAGES-1:0]                 i_walk_run_slot_rvalid,
    input  logic [NUM_WALK_STAGES-1:0][RUN_LINE_W-1:0] i_walk_run_slot_rdata,
    input  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] i_walk_run_slot_rerror,
    input  logic [NUM_WALK_STAGES-1:0][NODE_WORDS-1:0] i_walk_run_slot_rcorrected,

    // walk stage leaf lines
    output logic [NUM_WALK_STAGES-1:0]                  o_walk_leaf_slot_valid,
    output logic [NUM_WALK_STAGES-1:0]                  o_walk_leaf_slot_write,
    output logic [NUM_WALK_STAGES-1:0][     LINE_W-1:0] o_walk_leaf_slot_addr,
    output logic [NUM_WALK_STAGES-1:0][LEAF_LINE_W-1:0] o_walk_leaf_slot_wdata,
    output logic [NUM_WALK_STAGES-1:0][ NODE_WORDS-1:0] o_walk_leaf_slot_wmask,
    output logic [NUM_WALK_STAGES-1:0][ NODE_WORDS-1:0] o_walk_leaf_slot_poison,
    input  logic [NUM_WALK_STAGES-1:0]                  i_walk_leaf_slot_rvalid,
    input  logic [NUM_WALK_STAGES-1:0][LEAF_LINE_W-1:0] i_walk_leaf_slot_rdata,
    input  logic [NUM_WALK_STAGES-1:0][ NODE_WORDS-1:0] i_walk_leaf_slot_rerror,
    input  logic [NUM_WALK_STAGES-1:0][ NODE_WORDS-1:0] i_walk_leaf_slot_rcorrected,

    // ecmp groups
    output logic                          o_ecmp_slot_valid,
    output logic                          o_ecmp_slot_write,
    output logic       [ECMP_GROUP_W-1:0] o_ecmp_slot_addr,
    output ecmp_line_t                    o_ecmp_slot_wdata,
    output logic       [  ECMP_WORDS-1:0] o_ecmp_slot_wmask,
    output logic       [  ECMP_WORDS-1:0] o_ecmp_slot_poison,
    input  logic                          i_ecmp_slot_rvalid,
    input  ecmp_line_t                    i_ecmp_slot_rdata,
    input  logic       [  ECMP_WORDS-1:0] i_ecmp_slot_rerror,
    input  logic       [  ECMP_WORDS-1:0] i_ecmp_slot_rcorrected,

    // next hops
    output logic                             o_next_hop_slot_valid,
    output logic                             o_next_hop_slot_write,
    output logic            [NEXT_HOP_W-1:0] o_next_hop_slot_addr,
    output next_hop_entry_t                  o_next_hop_slot_wdata,
    output logic                             o_next_hop_slot_wmask,
    output logic                             o_next_hop_slot_poison,
    input  logic                             i_next_hop_slot_rvalid,
    input  next_hop_entry_t                  i_next_hop_slot_rdata,
    input  logic                             i_next_hop_slot_rerror,
    input  logic                             i_next_hop_slot_rcorrected,

    output ecc_event_t [SLOT_LANES-1:0] o_ecc
);

  localparam int unsigned GROUP_W = $clog2(2 * FLIP_DEPTH);
  localparam int unsigned WRITE_CAPACITY = SLOT_MEMORIES * QUEUE_DEPTH;
  localparam int unsigned PENDING_W = $clog2(WRITE_CAPACITY + 1);
  localparam logic [SLOT_W-1:0] FRAME_LAST_SLOT = '1;
  localparam slot_lane_order_t LANE_BEFORE = slot_lane_order();

  function automatic int unsigned memory_lines(slot_memory_e memory);
    logic [3:0] walk;
    walk = 4'(memory - SLOT_MEM_WALK_FENCE_1);
    if (memory == SLOT_MEM_DESCRIPTOR) return 2 * NUM_DESCRIPTORS;
    if (memory == SLOT_MEM_ROOT_FENCE) return ROOT_FENCE_LINES;
    if (memory == SLOT_MEM_ROOT_RUN) return ROOT_RUN_LINES;
    if (memory == SLOT_MEM_DIRECT) return NUM_DIRECT_ROOTS * DIRECT_ENTRIES;
    if (memory == SLOT_MEM_ECMP) return NUM_ECMP_GROUPS;
    if (memory == SLOT_MEM_NEXT_HOP) return NUM_NEXT_HOPS;
    if (slot_memory_is_leaf(memory)) return STAGE_LEAF_LINES[slot_memory_stage(memory)-1];
    if (!walk[0]) return STAGE_FENCE_LINES[walk[3:1]];
    return STAGE_RUN_LINES[walk[3:1]];
  endfunction

  // lane signals, indexed by lane and member
  logic [SLOT_LANES-1:0][SLOT_MAX_MEMBERS-1:0] lane_full;
  logic [SLOT_LANES-1:0][SLOT_MAX_MEMBERS-1:0] lane_empty;
  logic [SLOT_LANES-1:0] lane_busy;
  logic [SLOT_LANES-1:0][SLOT_MAX_MEMBERS-1:0] lane_push;
  logic [SLOT_LANES-1:0][SLOT_MAX_MEMBERS-1:0][SLOT_PORT_W-1:0] lane_push_port;
  logic [SLOT_LANES-1:0] lane_read_request;
  logic [SLOT_LANES-1:0][SLOT_PORT_W-1:0] lane_read_port;
  logic [SLOT_LANES-1:0] lane_read_grant;
  logic [SLOT_LANES-1:0][SLOT_MAX_MEMBERS-1:0] lane_write_pop;
  logic [SLOT_LANES-1:0][GROUP_W-1:0] lane_write_pop_group;
  logic [SLOT_LANES-1:0] lane_response_valid;
  logic [SLOT_LANES-1:0][SLOT_PORT_W-1:0] lane_response_port;
  slot_response_t [SLOT_LANES-1:0] lane_response;

  // request admission
  logic [SLOT_PORTS-1:0][SLOT_LANE_W-1:0] request_lane;
  logic [SLOT_PORTS-1:0][SLOT_MEMBER_W-1:0] request_member;
  logic [SLOT_PORTS-1:0] request_write;
  logic [SLOT_PORTS-1:0][SLOT_TAG_W-1:0] request_tag;
  logic [SLOT_PORTS-1:0] outranked;
  logic [SLOT_PORTS-1:0] queue_open;
  logic [SLOT_PORTS-1:0] payload_wanted;
  logic [SLOT_PORTS-1:0] payload_won;
  logic [SLOT_PORTS-1:0] accept;
  logic [SLOT_PORTS-1:0] accept_write;

  // flip ordering
  logic [PENDING_W-1:0] accepted_writes;
  logic [GROUP_W-1:0] open_group;
  logic [SLOT_LANES-1:0] lane_popped;

  // read order between lanes
  logic [SLOT_LANES-1:0] rotation_r;
  logic [SLOT_LANES-1:0] rotation_nxt;
  logic [SLOT_LANES-1:0][SLOT_LANES-1:0] lane_before;

  // A queue takes one request per cycle, from the highest-priority port presenting one for it, and
  // a lane's payload ram takes one write per cycle. The scrubber enters only an empty queue, so it
  // uses slots that nothing else wants. Its request is an offer that it may withdraw when refused.
  // A scrubber write-back takes no payload ram cycle and joins no flip group, because it leaves
  // the line's value unchanged, so no flip or other write ever waits for it.
  always_comb begin
    for (int unsigned p = 0; p < SLOT_PORTS; p++) begin
      {request_lane[p], request_member[p]} = slot_place(i_req[p].memory);
      request_write[p] = i_req[p].write;
      request_tag[p] = i_req[p].tag;
    end

    for (int unsigned p = 0; p < SLOT_PORTS; p++) begin
      outranked[p] = 1'b0;
      for (int unsigned q = 0; q < p; q++) begin
        if (i_req_valid[q] && (i_req[q].memory == i_req[p].memory)) outranked[p] = 1'b1;
      end
      queue_open[p] = !lane_full[request_lane[p]][request_member[p]];
      if (p == 32'(SLOT_PORT_SCRUB)) begin
        queue_open[p] = lane_empty[request_lane[p]][request_member[p]];
      end
      payload_wanted[p] = !outranked[p] && queue_open[p] && request_write[p] &&
          (p != 32'(SLOT_PORT_SCRUB)) && !lane_busy[request_lane[p]];
    end

    for (int unsigned p = 0; p < SLOT_PORTS; p++) begin
      payload_won[p] = payload_wanted[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (i_req_valid[q] && payload_wanted[q] && (request_lane[q] == request_lane[p])) begin
          payload_won[p] = 1'b0;
        end
      end
      o_req_ready[p] = i_rst_n && !outranked[p] && queue_open[p] &&
          (!request_write[p] || payload_won[p] || (p == 32'(SLOT_PORT_SCRUB)));
      accept[p] = i_req_valid[p] && o_req_ready[p];
      accept_write[p] = accept[p] && request_write[p] && (p != 32'(SLOT_PORT_SCRUB));
    end

    lane_push = '0;
    lane_push_port = '0;
    for (int unsigned p = 0; p < SLOT_PORTS; p++) begin
      if (accept[p]) begin
        lane_push[request_lane[p]][request_member[p]] = 1'b1;
        lane_push_port[request_lane[p]][request_member[p]] = SLOT_PORT_W'(p);
      end
    end
  end

  // Reads that share a slot cycle return in one cycle, and a port takes one response per cycle,
  // so each port gets one read per slot cycle. The lane that goes first rotates every frame.
  always_comb begin
    for (int unsigned k = 0; k < SLOT_LANES; k++) begin
      for (int unsigned l = 0; l < SLOT_LANES; l++) begin
        lane_before[k][l] = 1'b0;
        for (int unsigned r = 0; r < SLOT_LANES; r++) begin
          if (rotation_r[r] && LANE_BEFORE[r][k][l]) lane_before[k][l] = 1'b1;
        end
      end
    end
    for (int unsigned l = 0; l < SLOT_LANES; l++) begin
      lane_read_grant[l] = 1'b1;
      for (int unsigned k = 0; k < SLOT_LANES; k++) begin
        if (lane_read_request[k] && lane_before[k][l] &&
            (lane_read_port[k] == lane_read_port[l])) begin
          lane_read_grant[l] = 1'b0;
        end
      end
    end
    rotation_nxt = rotation_r;
    if (i_slot == FRAME_LAST_SLOT) begin
      rotation_nxt = {rotation_r[SLOT_LANES-2:0], rotation_r[SLOT_LANES-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotation_r <= SLOT_LANES'(1);
    end else begin
      rotation_r <= rotation_nxt;
    end
  end

  // read responses to their ports
  always_comb begin
    for (int unsigned p = 0; p < SLOT_PORTS; p++) begin
      o_rsp_valid[p] = 1'b0;
      o_rsp[p] = '0;
      for (int unsigned l = 0; l < SLOT_LANES; l++) begin
        if (lane_response_valid[l] && (lane_response_port[l] == SLOT_PORT_W'(p))) begin
          o_rsp_valid[p] = 1'b1;
          o_rsp[p] = o_rsp[p] | lane_response[l];
        end
      end
    end
  end

  // flip ordering
  always_comb begin
    accepted_writes = '0;
    for (int unsigned p = 0; p < SLOT_PORTS; p++) begin
      accepted_writes = accepted_writes + PENDING_W'(accept_write[p]);
    end
    for (int unsigned l = 0; l < SLOT_LANES; l++) lane_popped[l] = |lane_write_pop[l];
  end

  kl_slot_flip_order #(
      .FLIP_DEPTH    (FLIP_DEPTH),
      .WRITE_CAPACITY(WRITE_CAPACITY)
  ) u_flip_order (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slot           (i_slot),
      .i_init_active    (i_init_active),
      .i_flip_req_valid (i_flip_req_valid),
      .o_flip_req_ready (o_flip_req_ready),
      .i_flip_req_vrf   (i_flip_req_vrf),
      .i_accepted_writes(accepted_writes),
      .o_open_group     (open_group),
      .i_write_pop      (lane_popped),
      .i_write_pop_group(lane_write_pop_group),
      .o_flip_valid     (o_flip_valid),
      .o_flip_vrf       (o_flip_vrf)
  );

  // walk fence lanes
  for (genvar h = 0; h < 2; h++) begin : g_fence_lane
    localparam int unsigned LANE = LANE_FENCE + h;

    localparam logic [SLOT_MAX_MEMBERS-1:0][SLOT_W-1:0] MEMBER_SLOT = slot_lane_slots(LANE);
    localparam slot_narrow_map_t MAP = slot_narrow_error_map(LANE);

    logic [FENCE_LANE_MEMBERS-1:0] slot_valid;
    logic slot_write;
    logic [LINE_W-1:0] slot_addr;
    logic [NARROW_PAYLOAD_W-1:0] slot_wdata;
    logic [NODE_WORDS-1:0] slot_wmask;
    logic [NODE_WORDS-1:0] slot_poison;
    logic [FENCE_LANE_MEMBERS-1:0][NARROW_PAYLOAD_W-1:0] rdata;
    logic [FENCE_LANE_MEMBERS-1:0][NODE_WORDS-1:0] rerror;
    logic [FENCE_LANE_MEMBERS-1:0][NODE_WORDS-1:0] rcorrected;
    logic [FENCE_LANE_MEMBERS-1:0] rvalid;
    logic [SLOT_PORTS-1:0][LINE_W-1:0] addr;
    logic [SLOT_PORTS-1:0][NARROW_PAYLOAD_W-1:0] wdata;
    logic [SLOT_PORTS-1:0][NODE_WORDS-1:0] wmask;
    logic [SLOT_PORTS-1:0][NODE_WORDS-1:0] poison;
    logic [NARROW_PAYLOAD_W-1:0] response_rdata;
    logic [NODE_WORDS-1:0] response_rerror;
    logic [NODE_WORDS-1:0] response_rcorrected;

    for (genvar p = 0; p < SLOT_PORTS; p++) begin : g_port
      assign addr[p]   = i_req[p].addr[LINE_W-1:0];
      assign wdata[p]  = i_req[p].wdata[NARROW_PAYLOAD_W-1:0];
      assign wmask[p]  = i_req[p].wmask[NODE_WORDS-1:0];
      assign poison[p] = i_req[p].poison[NODE_WORDS-1:0];
    end

    for (genvar j = 0; j < FENCE_LANE_FENCES; j++) begin : g_member
      localparam int unsigned STAGE = 4 * h + j;

      assign o_walk_fence_slot_valid[STAGE] = slot_valid[j];
      assign o_walk_fence_slot_write[STAGE] = slot_write;
      assign o_walk_fence_slot_addr[STAGE] = slot_addr;
      assign o_walk_fence_slot_wdata[STAGE] = slot_wdata;
      assign o_walk_fence_slot_wmask[STAGE] = slot_wmask;
      assign o_walk_fence_slot_poison[STAGE] = slot_poison;
      assign rvalid[j] = i_walk_fence_slot_rvalid[STAGE];
      assign rdata[j] = i_walk_fence_slot_rdata[STAGE];
      assign rerror[j] = i_walk_fence_slot_rerror[STAGE];
      assign rcorrected[j] = i_walk_fence_slot_rcorrected[STAGE];
    end

    for (genvar j = FENCE_LANE_FENCES; j < FENCE_LANE_MEMBERS; j++) begin : g_leaf_member
      localparam int unsigned STAGE = 4 * h + j - FENCE_LANE_FENCES;

      assign o_walk_leaf_slot_valid[STAGE] = slot_valid[j];
      assign o_walk_leaf_slot_write[STAGE] = slot_write;
      assign o_walk_leaf_slot_addr[STAGE] = slot_addr;
      assign o_walk_leaf_slot_wdata[STAGE] = slot_wdata[LEAF_LINE_W-1:0];
      assign o_walk_leaf_slot_wmask[STAGE] = slot_wmask;
      assign o_walk_leaf_slot_poison[STAGE] = slot_poison;
      assign rvalid[j] = i_walk_leaf_slot_rvalid[STAGE];
      assign rdata[j] = NARROW_PAYLOAD_W'(i_walk_leaf_slot_rdata[STAGE]);
      assign rerror[j] = i_walk_leaf_slot_rerror[STAGE];
      assign rcorrected[j] = i_walk_leaf_slot_rcorrected[STAGE];
    end

    kl_slot_lane #(
        .MEMBERS      (FENCE_LANE_MEMBERS),
        .DEPTH        (QUEUE_DEPTH),
        .WORDS        (NODE_WORDS),
        .WORD_W       (NARROW_PAYLOAD_WORD_W),
        .MASK_W       (NODE_WORDS),
        .LINE_ADDR_W  (LINE_W),
        .GROUP_W      (GROUP_W),
        .MEMORY_NUMBER(MEM_SLOT_QUEUE_0 + 8'(LANE)),
        .MEMBER_SLOT  (MEMBER_SLOT[FENCE_LANE_MEMBERS-1:0]),
        .ERROR_MAP    (MAP[FENCE_LANE_MEMBERS-1:0])
    ) u_lane (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_slot               (i_slot),
        .i_init_active        (i_init_active),
        .i_request_write      (request_write),
        .i_request_addr       (addr),
        .i_request_tag        (request_tag),
        .i_request_wmask      (wmask),
        .i_request_poison     (poison),
        .i_request_wdata      (wdata),
        .i_push               (lane_push[LANE][FENCE_LANE_MEMBERS-1:0]),
        .i_push_port          (lane_push_port[LANE][FENCE_LANE_MEMBERS-1:0]),
        .i_push_group         (open_group),
        .o_full               (lane_full[LANE][FENCE_LANE_MEMBERS-1:0]),
        .o_empty              (lane_empty[LANE][FENCE_LANE_MEMBERS-1:0]),
        .o_payload_busy       (lane_busy[LANE]),
        .o_read_request       (lane_read_request[LANE]),
        .o_read_port          (lane_read_port[LANE]),
        .i_read_grant         (lane_read_grant[LANE]),
        .o_write_pop          (lane_write_pop[LANE][FENCE_LANE_MEMBERS-1:0]),
        .o_write_pop_group    (lane_write_pop_group[LANE]),
        .o_slot_valid         (slot_valid),
        .o_slot_write         (slot_write),
        .o_slot_addr          (slot_addr),
        .o_slot_wdata         (slot_wdata),
        .o_slot_wmask         (slot_wmask),
        .o_slot_poison        (slot_poison),
        .i_slot_rvalid        (rvalid),
        .i_slot_rdata         (rdata),
        .i_slot_rerror        (rerror),
        .i_slot_rcorrected    (rcorrected),
        .o_response_valid     (lane_response_valid[LANE]),
        .o_response_port      (lane_response_port[LANE]),
        .o_response_tag       (lane_response[LANE].tag),
        .o_response_rdata     (response_rdata),
        .o_response_rerror    (response_rerror),
        .o_response_rcorrected(response_rcorrected),
        .o_ecc                (o_ecc[LANE])
    );

    assign lane_response[LANE].rdata = SLOT_DATA_W'(response_rdata);
    assign lane_response[LANE].rerror = SLOT_WORDS'(response_rerror);
    assign lane_response[LANE].rcorrected = SLOT_WORDS'(response_rcorrected);
  end

  // walk run lanes, with the direct roots in the fifth place of the second
  for (genvar h = 0; h < 2; h++) begin : g_run_lane
    localparam int unsigned LANE = LANE_RUN + h;
    localparam int unsigned RUN_ADDR_W = (h == 0) ? LINE_W : SLOT_ADDR_W;
    localparam int unsigned MEMBERS = slot_lane_members(LANE);

    localparam logic [SLOT_MAX_MEMBERS-1:0][SLOT_W-1:0] MEMBER_SLOT = slot_lane_slots(LANE);
    localparam slot_narrow_map_t MAP = slot_narrow_error_map(LANE);

    logic [MEMBERS-1:0] slot_valid;
    logic slot_write;
    logic [RUN_ADDR_W-1:0] slot_addr;
    logic [NARROW_PAYLOAD_W-1:0] slot_wdata;
    logic [NODE_WORDS-1:0] slot_wmask;
    logic [NODE_WORDS-1:0] slot_poison;
    logic [MEMBERS-1:0][NARROW_PAYLOAD_W-1:0] rdata;
    logic [MEMBERS-1:0][NODE_WORDS-1:0] rerror;
    logic [MEMBERS-1:0][NODE_WORDS-1:0] rcorrected;
    logic [MEMBERS-1:0] rvalid;
    logic [SLOT_PORTS-1:0][RUN_ADDR_W-1:0] addr;
    logic [SLOT_PORTS-1:0][NARROW_PAYLOAD_W-1:0] wdata;
    logic [SLOT_PORTS-1:0][NODE_WORDS-1:0] wmask;
    logic [SLOT_PORTS-1:0][NODE_WORDS-1:0] poison;
    logic [NARROW_PAYLOAD_W-1:0] response_rdata;
    logic [NODE_WORDS-1:0] response_rerror;
    logic [NODE_WORDS-1:0] response_rcorrected;

    for (genvar p = 0; p < SLOT_PORTS; p++) begin : g_port
      assign addr[p]   = i_req[p].addr[RUN_ADDR_W-1:0];
      assign wdata[p]  = i_req[p].wdata[NARROW_PAYLOAD_W-1:0];
      assign wmask[p]  = i_req[p].wmask[NODE_WORDS-1:0];
      assign poison[p] = i_req[p].poison[NODE_WORDS-1:0];
    end

    for (genvar j = 0; j < RUN_LANE_MEMBERS - 1; j++) begin : g_member
      localparam int unsigned STAGE = 4 * h + j;

      assign o_walk_run_slot_valid[STAGE] = slot_valid[j];
      assign o_walk_run_slot_write[STAGE] = slot_write;
      assign o_walk_run_slot_addr[STAGE] = slot_addr[LINE_W-1:0];
      assign o_walk_run_slot_wdata[STAGE] = slot_wdata;
      assign o_walk_run_slot_wmask[STAGE] = slot_wmask;
      assign o_walk_run_slot_poison[STAGE] = slot_poison;
      assign rvalid[j] = i_walk_run_slot_rvalid[STAGE];
      assign rdata[j] = i_walk_run_slot_rdata[STAGE];
      assign rerror[j] = i_walk_run_slot_rerror[STAGE];
      assign rcorrected[j] = i_walk_run_slot_rcorrected[STAGE];
    end

    if (h == 1) begin : g_direct
      assign o_direct_slot_valid = slot_valid[MEMBERS-1];
      assign o_direct_slot_root = slot_addr[ROOT_BITS+:DIRECT_ROOT_W];
      assign o_direct_slot_write = slot_write;
      assign o_direct_slot_addr = slot_addr[ROOT_BITS-1:0];
      assign o_direct_slot_wdata = slot_wdata[DIRECT_ENTRY_W-1:0];
      assign o_direct_slot_wmask = slot_wmask[0];
      assign o_direct_slot_poison = slot_poison[0];
      assign rvalid[MEMBERS-1] = i_direct_slot_rvalid;
      assign rdata[MEMBERS-1] = NARROW_PAYLOAD_W'(i_direct_slot_rdata);
      assign rerror[MEMBERS-1] = NODE_WORDS'(i_direct_slot_rerror);
      assign rcorrected[MEMBERS-1] = NODE_WORDS'(i_direct_slot_rcorrected);
    end

    kl_slot_lane #(
        .MEMBERS      (MEMBERS),
        .DEPTH        (QUEUE_DEPTH),
        .WORDS        (NODE_WORDS),
        .WORD_W       (NARROW_PAYLOAD_WORD_W),
        .MASK_W       (NODE_WORDS),
        .LINE_ADDR_W  (RUN_ADDR_W),
        .GROUP_W      (GROUP_W),
        .MEMORY_NUMBER(MEM_SLOT_QUEUE_0 + 8'(LANE)),
        .MEMBER_SLOT  (MEMBER_SLOT[MEMBERS-1:0]),
        .ERROR_MAP    (MAP[MEMBERS-1:0])
    ) u_lane (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_slot               (i_slot),
        .i_init_active        (i_init_active),
        .i_request_write      (request_write),
        .i_request_addr       (addr),
        .i_request_tag        (request_tag),
        .i_request_wmask      (wmask),
        .i_request_poison     (poison),
        .i_request_wdata      (wdata),
        .i_push               (lane_push[LANE][MEMBERS-1:0]),
        .i_push_port          (lane_push_port[LANE][MEMBERS-1:0]),
        .i_push_group         (open_group),
        .o_full               (lane_full[LANE][MEMBERS-1:0]),
        .o_empty              (lane_empty[LANE][MEMBERS-1:0]),
        .o_payload_busy       (lane_busy[LANE]),
        .o_read_request       (lane_read_request[LANE]),
        .o_read_port          (lane_read_port[LANE]),
        .i_read_grant         (lane_read_grant[LANE]),
        .o_write_pop          (lane_write_pop[LANE][MEMBERS-1:0]),
        .o_write_pop_group    (lane_write_pop_group[LANE]),
        .o_slot_valid         (slot_valid),
        .o_slot_write         (slot_write),
        .o_slot_addr          (slot_addr),
        .o_slot_wdata         (slot_wdata),
        .o_slot_wmask         (slot_wmask),
        .o_slot_poison        (slot_poison),
        .i_slot_rvalid        (rvalid),
        .i_slot_rdata         (rdata),
        .i_slot_rerror        (rerror),
        .i_slot_rcorrected    (rcorrected),
        .o_response_valid     (lane_response_valid[LANE]),
        .o_response_port      (lane_response_port[LANE]),
        .o_response_tag       (lane_response[LANE].tag),
        .o_response_rdata     (response_rdata),
        .o_response_rerror    (response_rerror),
        .o_response_rcorrected(response_rcorrected),
        .o_ecc                (o_ecc[LANE])
    );

    assign lane_full[LANE][SLOT_MAX_MEMBERS-1:MEMBERS] = '1;
    assign lane_empty[LANE][SLOT_MAX_MEMBERS-1:MEMBERS] = '0;
    assign lane_write_pop[LANE][SLOT_MAX_MEMBERS-1:MEMBERS] = '0;
    assign lane_response[LANE].rdata = SLOT_DATA_W'(response_rdata);
    assign lane_response[LANE].rerror = SLOT_WORDS'(response_rerror);
    assign lane_response[LANE].rcorrected = SLOT_WORDS'(response_rcorrected);
  end

  // descriptors, root run lines, ecmp groups, next hops and root fence lines
  localparam int unsigned WIDE_ADDR_W =
      (ROOT_RUN_ADDR_W > NEXT_HOP_W) ? ROOT_RUN_ADDR_W : NEXT_HOP_W;
  localparam logic [SLOT_MAX_MEMBERS-1:0][SLOT_W-1:0] WIDE_MEMBER_SLOT = slot_lane_slots(LANE_WIDE);
  localparam slot_wide_map_t WIDE_MAP = slot_wide_error_map();

  logic [WIDE_LANE_MEMBERS-1:0] wide_slot_valid;
  logic wide_slot_write;
  logic [WIDE_ADDR_W-1:0] wide_slot_addr;
  logic [SLOT_DATA_W-1:0] wide_slot_wdata;
  logic [ECMP_WORDS-1:0] wide_slot_wmask;
  logic [ECMP_WORDS-1:0] wide_slot_poison;
  logic [WIDE_LANE_MEMBERS-1:0][SLOT_DATA_W-1:0] wide_rdata;
  logic [WIDE_LANE_MEMBERS-1:0][ECMP_WORDS-1:0] wide_rerror;
  logic [WIDE_LANE_MEMBERS-1:0][ECMP_WORDS-1:0] wide_rcorrected;
  logic [WIDE_LANE_MEMBERS-1:0] wide_rvalid;
  logic [SLOT_PORTS-1:0][WIDE_ADDR_W-1:0] wide_addr;
  logic [SLOT_PORTS-1:0][SLOT_DATA_W-1:0] wide_wdata;
  logic [SLOT_PORTS-1:0][ECMP_WORDS-1:0] wide_wmask;
  logic [SLOT_PORTS-1:0][ECMP_WORDS-1:0] wide_poison;

  for (genvar p = 0; p < SLOT_PORTS; p++) begin : g_wide_port
    assign wide_addr[p]   = i_req[p].addr[WIDE_ADDR_W-1:0];
    assign wide_wdata[p]  = i_req[p].wdata;
    assign wide_wmask[p]  = i_req[p].wmask;
    assign wide_poison[p] = i_req[p].poison;
  end

  assign o_descriptor_slot_valid = wide_slot_valid[0];
  assign o_descriptor_slot_write = wide_slot_write;
  assign o_descriptor_slot_addr = wide_slot_addr[DESCRIPTOR_ADDR_W-1:0];
  assign o_descriptor_slot_wdata = wide_slot_wdata[DESCRIPTOR_W-1:0];
  assign o_descriptor_slot_wmask = wide_slot_wmask[0];
  assign o_descriptor_slot_poison = wide_slot_poison[0];
  assign wide_rvalid[0] = i_descriptor_slot_rvalid;
  assign wide_rdata[0] = SLOT_DATA_W'(i_descriptor_slot_rdata);
  assign wide_rerror[0] = ECMP_WORDS'(i_descriptor_slot_rerror);
  assign wide_rcorrected[0] = ECMP_WORDS'(i_descriptor_slot_rcorrected);

  assign o_root_run_slot_valid = wide_slot_valid[1];
  assign o_root_run_slot_write = wide_slot_write;
  assign o_root_run_slot_addr = wide_slot_addr[ROOT_RUN_ADDR_W-1:0];
  assign o_root_run_slot_wdata = wide_slot_wdata[ROOT_RUN_LINE_W-1:0];
  assign o_root_run_slot_wmask = wide_slot_wmask[NODE_WORDS-1:0];
  assign o_root_run_slot_poison = wide_slot_poison[NODE_WORDS-1:0];
  assign wide_rvalid[1] = i_root_run_slot_rvalid;
  assign wide_rdata[1] = SLOT_DATA_W'(i_root_run_slot_rdata);
  assign wide_rerror[1] = ECMP_WORDS'(i_root_run_slot_rerror);
  assign wide_rcorrected[1] = ECMP_WORDS'(i_root_run_slot_rcorrected);

  assign o_ecmp_slot_valid = wide_slot_valid[2];
  assign o_ecmp_slot_write = wide_slot_write;
  assign o_ecmp_slot_addr = wide_slot_addr[ECMP_GROUP_W-1:0];
  assign o_ecmp_slot_wdata = wide_slot_wdata;
  assign o_ecmp_slot_wmask = wide_slot_wmask;
  assign o_ecmp_slot_poison = wide_slot_poison;
  assign wide_rvalid[2] = i_ecmp_slot_rvalid;
  assign wide_rdata[2] = i_ecmp_slot_rdata;
  assign wide_rerror[2] = i_ecmp_slot_rerror;
  assign wide_rcorrected[2] = i_ecmp_slot_rcorrected;

  assign o_next_hop_slot_valid = wide_slot_valid[3];
  assign o_next_hop_slot_write = wide_slot_write;
  assign o_next_hop_slot_addr = wide_slot_addr[NEXT_HOP_W-1:0];
  assign o_next_hop_slot_wdata = wide_slot_wdata[NEXT_HOP_ENTRY_W-1:0];
  assign o_next_hop_slot_wmask = wide_slot_wmask[0];
  assign o_next_hop_slot_poison = wide_slot_poison[0];
  assign wide_rvalid[3] = i_next_hop_slot_rvalid;
  assign wide_rdata[3] = SLOT_DATA_W'(i_next_hop_slot_rdata);
  assign wide_rerror[3] = ECMP_WORDS'(i_next_hop_slot_rerror);
  assign wide_rcorrected[3] = ECMP_WORDS'(i_next_hop_slot_rcorrected);

  assign o_root_fence_slot_valid = wide_slot_valid[4];
  assign o_root_fence_slot_write = wide_slot_write;
  assign o_root_fence_slot_addr = wide_slot_addr[ROOT_FENCE_ADDR_W-1:0];
  assign o_root_fence_slot_wdata = wide_slot_wdata[ROOT_FENCE_LINE_W-1:0];
  assign o_root_fence_slot_wmask = wide_slot_wmask[NODE_WORDS-1:0];
  assign o_root_fence_slot_poison = wide_slot_poison[NODE_WORDS-1:0];
  assign wide_rvalid[4] = i_root_fence_slot_rvalid;
  assign wide_rdata[4] = SLOT_DATA_W'(i_root_fence_slot_rdata);
  assign wide_rerror[4] = ECMP_WORDS'(i_root_fence_slot_rerror);
  assign wide_rcorrected[4] = ECMP_WORDS'(i_root_fence_slot_rcorrected);

  kl_slot_lane #(
      .MEMBERS      (WIDE_LANE_MEMBERS),
      .DEPTH        (QUEUE_DEPTH),
      .WORDS        (WIDE_PAYLOAD_WORDS),
      .WORD_W       (WIDE_PAYLOAD_WORD_W),
      .MASK_W       (ECMP_WORDS),
      .LINE_ADDR_W  (WIDE_ADDR_W),
      .GROUP_W      (GROUP_W),
      .MEMORY_NUMBER(MEM_SLOT_QUEUE_0 + 8'(LANE_WIDE)),
      .MEMBER_SLOT  (WIDE_MEMBER_SLOT[WIDE_LANE_MEMBERS-1:0]),
      .ERROR_MAP    (WIDE_MAP)
  ) u_wide_lane (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_slot               (i_slot),
      .i_init_active        (i_init_active),
      .i_request_write      (request_write),
      .i_request_addr       (wide_addr),
      .i_request_tag        (request_tag),
      .i_request_wmask      (wide_wmask),
      .i_request_poison     (wide_poison),
      .i_request_wdata      (wide_wdata),
      .i_push               (lane_push[LANE_WIDE][WIDE_LANE_MEMBERS-1:0]),
      .i_push_port          (lane_push_port[LANE_WIDE][WIDE_LANE_MEMBERS-1:0]),
      .i_push_group         (open_group),
      .o_full               (lane_full[LANE_WIDE][WIDE_LANE_MEMBERS-1:0]),
      .o_empty              (lane_empty[LANE_WIDE][WIDE_LANE_MEMBERS-1:0]),
      .o_payload_busy       (lane_busy[LANE_WIDE]),
      .o_read_request       (lane_read_request[LANE_WIDE]),
      .o_read_port          (lane_read_port[LANE_WIDE]),
      .i_read_grant         (lane_read_grant[LANE_WIDE]),
      .o_write_pop          (lane_write_pop[LANE_WIDE][WIDE_LANE_MEMBERS-1:0]),
      .o_write_pop_group    (lane_write_pop_group[LANE_WIDE]),
      .o_slot_valid         (wide_slot_valid),
      .o_slot_write         (wide_slot_write),
      .o_slot_addr          (wide_slot_addr),
      .o_slot_wdata         (wide_slot_wdata),
      .o_slot_wmask         (wide_slot_wmask),
      .o_slot_poison        (wide_slot_poison),
      .i_slot_rvalid        (wide_rvalid),
      .i_slot_rdata         (wide_rdata),
      .i_slot_rerror        (wide_rerror),
      .i_slot_rcorrected    (wide_rcorrected),
      .o_response_valid     (lane_response_valid[LANE_WIDE]),
      .o_response_port      (lane_response_port[LANE_WIDE]),
      .o_response_tag       (lane_response[LANE_WIDE].tag),
      .o_response_rdata     (lane_response[LANE_WIDE].rdata),
      .o_response_rerror    (lane_response[LANE_WIDE].rerror),
      .o_response_rcorrected(lane_response[LANE_WIDE].rcorrected),
      .o_ecc                (o_ecc[LANE_WIDE])
  );

  assign lane_full[LANE_WIDE][SLOT_MAX_MEMBERS-1:WIDE_LANE_MEMBERS] = '1;
  assign lane_empty[LANE_WIDE][SLOT_MAX_MEMBERS-1:WIDE_LANE_MEMBERS] = '0;
  assign lane_write_pop[LANE_WIDE][SLOT_MAX_MEMBERS-1:WIDE_LANE_MEMBERS] = '0;

  // assertions
`ifndef SYNTHESIS
  for (genvar p = 0; p < SLOT_PORTS; p++) begin : g_port_assertions
    a_request_memory :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[p] |-> 32'(i_req[p].memory) < SLOT_MEMORIES);

    a_request_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[p] |-> 32'(i_req[p].addr) < memory_lines(
        i_req[p].memory
    ));

    a_request_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[p] && i_req[p].write |-> (i_req[p].wmask != '0) &&
        ((i_req[p].wmask >> slot_memory_words(
        i_req[p].memory
    )) == '0));

    // the scrubber offers a request for one cycle only
    if (p != SLOT_PORT_SCRUB) begin : g_stable
      a_request_stable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p] && !o_req_ready[p] |=> i_req_valid[p] && $stable(
          i_req[p]
      ));
    end

    a_one_response :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        lane_response_valid & {
        lane_response_port[4] == SLOT_PORT_W'(unsigned'(p)),
        lane_response_port[3] == SLOT_PORT_W'(unsigned'(p)),
        lane_response_port[2] == SLOT_PORT_W'(unsigned'(p)),
        lane_response_port[1] == SLOT_PORT_W'(unsigned'(p)),
        lane_response_port[0] == SLOT_PORT_W'(unsigned'(p))
      }
    ));
  end

  // A write-back's data is taken from the scrubber's port when it issues, so it must be offered
  // in the last cycle from which it goes out in its slot.
  a_scrub_write_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid[SLOT_PORT_SCRUB] && i_req[SLOT_PORT_SCRUB].write |->
      i_slot + SLOT_W'(32'd4) == slot_memory_slot(
      i_req[SLOT_PORT_SCRUB].memory
  ));

  // at most one read of a port per slot cycle
  for (genvar k = 0; k < SLOT_LANES; k++) begin : g_grant_assertions
    for (genvar l = k + 1; l < SLOT_LANES; l++) begin : g_pair
      a_one_grant :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(lane_read_request[k] && lane_read_grant[k] && lane_read_request[l] &&
          lane_read_grant[l] && (lane_read_port[k] == lane_read_port[l])));
    end
  end

  // every memory only in its own write slot, and never while the units initialize
  a_descriptor_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_descriptor_slot_valid |-> (i_slot == write_slot(
      OFFSET_DESCRIPTOR
  )) && !i_init_active);

  a_root_fence_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_root_fence_slot_valid |-> (i_slot == write_slot(
      OFFSET_ROOT_FENCE
  )) && !i_init_active);

  a_root_run_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_root_run_slot_valid |-> (i_slot == write_slot(
      OFFSET_ROOT_RUN
  )) && !i_init_active);

  a_direct_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_direct_slot_valid |-> (i_slot == write_slot(
      OFFSET_DIRECT
  )) && !i_init_active);

  a_ecmp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ecmp_slot_valid |-> (i_slot == write_slot(
      OFFSET_ECMP
  )) && !i_init_active);

  a_next_hop_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_next_hop_slot_valid |-> (i_slot == write_slot(
      OFFSET_NEXT_HOP
  )) && !i_init_active);

  for (genvar k = 0; k < NUM_WALK_STAGES; k++) begin : g_walk_assertions
    a_walk_fence_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_fence_slot_valid[k] |-> (i_slot == write_slot(
        offset_walk_fence(k + 1)
    )) && !i_init_active);

    a_walk_run_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_run_slot_valid[k] |-> (i_slot == write_slot(
        offset_walk_run(k + 1)
    )) && !i_init_active);

    a_walk_leaf_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_leaf_slot_valid[k] |-> (i_slot == write_slot(
        offset_walk_run(k + 1)
    )) && !i_init_active);
  end

  // Each flip keeps how many writes every memory had taken when it was accepted, and may go out
  // only once every memory has retired as many. This count is kept apart from the write groups.
  localparam int unsigned FLIP_INDEX_W = $clog2(FLIP_DEPTH);

  int unsigned taken_r[SLOT_MEMORIES];
  int unsigned retired_r[SLOT_MEMORIES];
  int unsigned snapshot_r[FLIP_DEPTH][SLOT_MEMORIES];
  logic [FLIP_INDEX_W-1:0] snapshot_head_r;
  logic [FLIP_INDEX_W-1:0] snapshot_tail_r;
  int unsigned taken_nxt[SLOT_MEMORIES];
  logic flip_accept;
  logic flip_order_ok;

  assign flip_accept = i_flip_req_valid && o_flip_req_ready;

  always_comb begin
    for (int unsigned m = 0; m < SLOT_MEMORIES; m++) taken_nxt[m] = taken_r[m];
    for (int unsigned p = 0; p < SLOT_PORTS; p++) begin
      if (accept_write[p]) taken_nxt[i_req[p].memory] = taken_nxt[i_req[p].memory] + 1;
    end
    flip_order_ok = 1'b1;
    for (int unsigned m = 0; m < SLOT_MEMORIES; m++) begin
      if (retired_r[m] < snapshot_r[snapshot_head_r][m]) flip_order_ok = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned m = 0; m < SLOT_MEMORIES; m++) begin
        taken_r[m]   <= 0;
        retired_r[m] <= 0;
      end
      snapshot_head_r <= '0;
      snapshot_tail_r <= '0;
    end else begin
      for (int unsigned m = 0; m < SLOT_MEMORIES; m++) begin
        taken_r[m] <= taken_nxt[m];
        if (flip_accept) snapshot_r[snapshot_tail_r][m] <= taken_nxt[m];
      end
      for (int unsigned l = 0; l < SLOT_LANES; l++) begin
        for (int unsigned j = 0; j < slot_lane_members(l); j++) begin
          if (lane_write_pop[l][j]) begin
            retired_r[slot_lane_memory(l, j)] <= retired_r[slot_lane_memory(l, j)] + 1;
          end
        end
      end
      snapshot_head_r <= snapshot_head_r + FLIP_INDEX_W'(o_flip_valid);
      snapshot_tail_r <= snapshot_tail_r + FLIP_INDEX_W'(flip_accept);
    end
  end

  a_flip_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flip_valid |-> flip_order_ok);
`endif

endmodule
