module kl_root_waiters
  import kl_pkg::*;
  import kl_update_pkg::*;
  import kl_root_pkg::*;
#(
    parameter int unsigned CHAINS = 4,
    localparam int unsigned CHAIN_INDEX_W = (CHAINS > 1) ? $clog2(CHAINS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // vrfs whose flips are outstanding
    input  logic [VRF_W-1:0] i_edit_vrf,
    input  logic [VRF_W-1:0] i_control_vrf,
    input  logic [VRF_W-1:0] i_drain_vrf,
    input  logic [VRF_W-1:0] i_job_vrf,
    output logic             o_edit_vrf_busy,
    output logic             o_control_vrf_busy,
    output logic             o_drain_vrf_busy,
    output logic             o_job_vrf_busy,
    output logic             o_free,
    output logic             o_empty,

    // the running job's publication, taken when the scheduler takes its flip
    input logic                                                  i_handoff,
    input logic        [             VRF_W-1:0]                  i_vrf,
    input job_e                                                  i_job,
    input logic        [            FOLD_W-1:0]                  i_group_last,
    input logic        [              FOLD-1:0][  CONTEXT_W-1:0] i_group_context,
    input logic        [              FOLD-1:0]                  i_group_refused,
    input logic        [              FOLD-1:0]                  i_group_removal,
    input logic                                                  i_bank,
    input descriptor_t [          FAMILIES-1:0]                  i_descriptor,
    input logic        [          FAMILIES-1:0]                  i_poison,
    input logic        [          RETIRE_W-1:0]                  i_retire_count,
    input node_ptr_t                                             i_old_root,
    input logic        [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] i_old_run_line,
    input node_ptr_t                                             i_new_root,
    input logic        [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] i_new_run_line,
    input logic        [     CHAIN_INDEX_W-1:0]                  i_chain_index,

    // flips and the rewrite of the oldest waiter's descriptors
    input  logic                       i_flip_valid,
    input  logic        [   VRF_W-1:0] i_flip_vrf,
    output logic        [ WAITERS-1:0] o_flip,
    output logic                       o_rewrite_due,
    input  logic                       i_rewritten,
    output logic                       o_head_bank,
    output logic        [   VRF_W-1:0] o_head_vrf,
    output descriptor_t [FAMILIES-1:0] o_head_descriptor,
    output logic        [FAMILIES-1:0] o_head_poison,

    // reports, the running job's own when it has no waiter
    input  logic                    i_main_post,
    input  status_e                 i_main_status,
    output logic                    o_report_waiting,
    output logic                    o_member_last,
    output logic                    o_edit_done,
    output logic    [CONTEXT_W-1:0] o_edit_context,
    output logic                    o_control_done,
    output logic    [    VRF_W-1:0] o_report_vrf,
    output status_e                 o_status,

    // free port, a waiter's walk ahead of the running job's frees
    input  logic               i_main_free_valid,
    output logic               o_main_free_ready,
    input  logic [CLASS_W-1:0] i_main_free_class,
    input  logic [ UNIT_W-1:0] i_main_free_unit,
    input  logic               i_main_free_deferred,
    output logic               o_free_valid,
    input  logic               i_free_ready,
    output logic [CLASS_W-1:0] o_free_class,
    output logic [ UNIT_W-1:0] o_free_unit,
    output logic               o_free_deferred,
    output logic               o_walking,

    // a commit's chain, freed by its waiter after the flip and then closed
    output logic                     o_chain_drain_start,
    output logic [CHAIN_INDEX_W-1:0] o_chain_index,
    input  logic                     i_chain_unit_valid,
    output logic                     o_chain_unit_ready,
    input  logic [      CLASS_W-1:0] i_chain_unit_class,
    input  logic [       UNIT_W-1:0] i_chain_unit,
    input  logic                     i_chain_unit_error,
    input  logic                     i_chain_drain_done,
    output logic                     o_chain_close
);

  typedef enum logic [1:0] {
    NOTICE_NONE,
    NOTICE_EDIT,
    NOTICE_CONTROL
  } notice_e;

  // publications waiting for their flips, oldest at the head
  logic [WAITERS-1:0] waiter_valid_r;
  logic [WAITERS-1:0][VRF_W-1:0] waiter_vrf_r;
  logic [WAITERS-1:0] waiter_commit_r;
  logic [WAITERS-1:0][CHAIN_INDEX_W-1:0] waiter_chain_r;
  logic [WAITERS-1:0] waiter_done;
  notice_e waiter_notice_r[WAITERS];
  logic [WAITERS-1:0][FOLD_W-1:0] waiter_last_r;
  logic [WAITERS-1:0][FOLD-1:0][CONTEXT_W-1:0] waiter_context_r;
  logic [WAITERS-1:0][FOLD-1:0] waiter_refused_r;
  logic [WAITERS-1:0] waiter_seen_r;
  logic [WAITERS-1:0] waiter_reported_r;
  logic [WAITERS-1:0] waiter_walked_r;
  logic [WAITERS-1:0] waiter_rewritten_r;
  logic [WAITERS-1:0] waiter_bank_r;
  descriptor_t [WAITERS-1:0][FAMILIES-1:0] waiter_descriptor_r;
  logic [WAITERS-1:0][FAMILIES-1:0] waiter_poison_r;
  logic [WAITER_W-1:0] waiter_head_r;
  logic [WAITER_W-1:0] waiter_tail_r;
  logic [WAITER_W-1:0] waiter_next;
  logic [WAITERS-1:0] waiter_flip;
  logic waiter_pop;
  logic waiter_report;
  logic [WAITER_W-1:0] waiter_report_index;
  logic walking_r;
  logic walk_start;
  logic head_commit;
  logic [WAITERS-1:0] waiter_walk_done;
  logic [WAITERS-1:0] waiter_chain_unit_ready;
  logic [WAITERS-1:0] waiter_free_valid;
  logic [WAITERS-1:0][CLASS_W-1:0] waiter_free_class;
  logic [WAITERS-1:0][UNIT_W-1:0] waiter_free_unit;
  logic [WAITERS-1:0] waiter_free_deferred;
  // verilator lint_off UNUSEDSIGNAL
  // a waiter's list is always freed deferred, never pushed on a chain
  logic [WAITERS-1:0] waiter_push_valid;
  logic [WAITERS-1:0][CLASS_W-1:0] waiter_push_class;
  logic [WAITERS-1:0][UNIT_W-1:0] waiter_push_unit;
  // verilator lint_on UNUSEDSIGNAL

  // reports
  logic [FOLD_W-1:0] member_r;
  logic member_last;
  logic report_edit_r;
  logic report_control_r;
  logic [CONTEXT_W-1:0] report_context_r;
  logic [VRF_W-1:0] report_vrf_r;
  status_e report_status_r;

  always_comb begin
    o_edit_vrf_busy = 1'b0;
    o_control_vrf_busy = 1'b0;
    o_drain_vrf_busy = 1'b0;
    o_job_vrf_busy = 1'b0;
    for (int unsigned w = 0; w < WAITERS; w++) begin
      if (waiter_valid_r[w]) begin
        if (waiter_vrf_r[w] == i_edit_vrf) o_edit_vrf_busy = 1'b1;
        if (waiter_vrf_r[w] == i_control_vrf) o_control_vrf_busy = 1'b1;
        if (waiter_vrf_r[w] == i_drain_vrf) o_drain_vrf_busy = 1'b1;
        if (waiter_vrf_r[w] == i_job_vrf) o_job_vrf_busy = 1'b1;
      end
    end
  end

  // A waiter is loaded at the edge that hands its flip to the scheduler, because the flip can
  // come back before the job has left its report step.
  assign o_free = !waiter_valid_r[waiter_tail_r];
  assign o_empty = waiter_valid_r == '0;
  assign o_rewrite_due = waiter_valid_r[waiter_head_r] && waiter_seen_r[waiter_head_r] &&
      !waiter_rewritten_r[waiter_head_r];
  assign waiter_next = waiter_head_r + WAITER_W'(1);
  assign waiter_pop = waiter_valid_r[waiter_head_r] && waiter_seen_r[waiter_head_r] &&
      waiter_reported_r[waiter_head_r] && waiter_walked_r[waiter_head_r] &&
      waiter_rewritten_r[waiter_head_r];
  assign o_report_waiting = (waiter_valid_r & ~waiter_reported_r) != '0;

  // A commit reports only once its chain is freed and closed, so a later begin never finds the
  // chain still open.
  always_comb begin
    for (int unsigned w = 0; w < WAITERS; w++) begin
      waiter_flip[w] = i_flip_valid && waiter_valid_r[w] && !waiter_seen_r[w] &&
          (waiter_vrf_r[w] == i_flip_vrf);
      waiter_done[w] = waiter_seen_r[w] && (!waiter_commit_r[w] || waiter_walked_r[w]);
    end
  end

  // reports in the order of the flips
  always_comb begin
    waiter_report = 1'b0;
    waiter_report_index = waiter_head_r;
    if (waiter_valid_r[waiter_head_r] && !waiter_reported_r[waiter_head_r]) begin
      waiter_report = waiter_done[waiter_head_r];
    end else if (waiter_valid_r[waiter_next] && !waiter_reported_r[waiter_next]) begin
      waiter_report = waiter_done[waiter_next];
      waiter_report_index = waiter_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiter_valid_r <= '0;
      waiter_seen_r <= '0;
      waiter_reported_r <= '0;
      waiter_walked_r <= '0;
      waiter_rewritten_r <= '0;
      waiter_head_r <= '0;
      waiter_tail_r <= '0;
      walking_r <= 1'b0;
    end else begin
      waiter_seen_r <= waiter_seen_r | waiter_flip;
      if (waiter_report && member_last) waiter_reported_r[waiter_report_index] <= 1'b1;

      // the walk takes the free port only between frees of the job
      if (walking_r) begin
        if (head_commit ? i_chain_drain_done : waiter_walk_done[waiter_head_r]) begin
          walking_r <= 1'b0;
          waiter_walked_r[waiter_head_r] <= 1'b1;
        end
      end else if (walk_start) begin
        walking_r <= 1'b1;
      end

      if (i_rewritten) begin
        waiter_rewritten_r[waiter_head_r] <= 1'b1;
      end

      if (waiter_pop) begin
        waiter_valid_r[waiter_head_r] <= 1'b0;
        waiter_head_r <= waiter_next;
      end

      if (i_handoff) begin
        waiter_valid_r[waiter_tail_r] <= 1'b1;
        waiter_seen_r[waiter_tail_r] <= 1'b0;
        waiter_reported_r[waiter_tail_r] <= 1'b0;
        waiter_walked_r[waiter_tail_r] <= 1'b0;
        waiter_rewritten_r[waiter_tail_r] <= 1'b0;
        waiter_tail_r <= waiter_tail_r + WAITER_W'(1);
      end
    end
  end

  assign walk_start = !walking_r && waiter_valid_r[waiter_head_r] &&
      waiter_seen_r[waiter_head_r] && !waiter_walked_r[waiter_head_r] && !i_main_free_valid;

  always_ff @(posedge i_clk) begin
    if (i_handoff) begin
      waiter_vrf_r[waiter_tail_r] <= i_vrf;
      waiter_commit_r[waiter_tail_r] <= i_job == JOB_COMMIT;
      waiter_chain_r[waiter_tail_r] <= i_chain_index;
      waiter_last_r[waiter_tail_r] <= i_group_last;
      waiter_context_r[waiter_tail_r] <= i_group_context;
      waiter_refused_r[waiter_tail_r] <= i_group_refused;
      waiter_bank_r[waiter_tail_r] <= i_bank;
      waiter_descriptor_r[waiter_tail_r] <= i_descriptor;
      waiter_poison_r[waiter_tail_r] <= i_poison;
      case (i_job)
        JOB_EDIT:  waiter_notice_r[waiter_tail_r] <= NOTICE_EDIT;
        JOB_DRAIN: waiter_notice_r[waiter_tail_r] <= NOTICE_NONE;
        default:   waiter_notice_r[waiter_tail_r] <= NOTICE_CONTROL;
      endcase
    end
  end

  for (genvar w = 0; w < WAITERS; w++) begin : g_waiter
    kl_root_retire u_waiter_retire (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_load            (i_handoff && (waiter_tail_r == WAITER_W'(w))),
        .i_count           (i_retire_count),
        .i_deferred        (1'b1),
        .i_published       (1'b1),
        .i_old_root        (i_old_root),
        .i_old_run_line    (i_old_run_line),
        .i_new_root        (i_new_root),
        .i_new_run_line    (i_new_run_line),
        .i_walk            (walking_r && (waiter_head_r == WAITER_W'(w)) && !waiter_commit_r[w]),
        .o_done            (waiter_walk_done[w]),
        .o_push_valid      (waiter_push_valid[w]),
        .i_push_ready      (1'b0),
        .o_push_class      (waiter_push_class[w]),
        .o_push_unit       (waiter_push_unit[w]),
        .i_chain_free      (walking_r && (waiter_head_r == WAITER_W'(w)) && waiter_commit_r[w]),
        .i_chain_unit_valid(i_chain_unit_valid),
        .o_chain_unit_ready(waiter_chain_unit_ready[w]),
        .i_chain_unit_class(i_chain_unit_class),
        .i_chain_unit      (i_chain_unit),
        .i_chain_unit_error(i_chain_unit_error),
        .i_free_now        (1'b0),
        .o_free_valid      (waiter_free_valid[w]),
        .i_free_ready      (i_free_ready && walking_r && (waiter_head_r == WAITER_W'(w))),
        .o_free_class      (waiter_free_class[w]),
        .o_free_unit       (waiter_free_unit[w]),
        .o_free_deferred   (waiter_free_deferred[w])
    );
  end

  // free port, the waiter's walk ahead of the job
  assign o_main_free_ready = i_free_ready && !walking_r;
  assign o_free_valid = walking_r ? waiter_free_valid[waiter_head_r] : i_main_free_valid;
  assign o_free_class = walking_r ? waiter_free_class[waiter_head_r] : i_main_free_class;
  assign o_free_unit = walking_r ? waiter_free_unit[waiter_head_r] : i_main_free_unit;
  assign o_free_deferred = walking_r ? waiter_free_deferred[waiter_head_r] : i_main_free_deferred;
  assign o_walking = walking_r;

  // a commit's walk is the free of its chain
  assign head_commit = waiter_commit_r[waiter_head_r];
  assign o_chain_drain_start = walk_start && head_commit;
  assign o_chain_index = waiter_chain_r[waiter_head_r];
  assign o_chain_unit_ready = walking_r && head_commit && waiter_chain_unit_ready[waiter_head_r];
  assign o_chain_close = walking_r && head_commit && i_chain_drain_done;

  // oldest waiter, for the rewrite of its descriptors
  assign o_head_bank = waiter_bank_r[waiter_head_r];
  assign o_head_vrf = waiter_vrf_r[waiter_head_r];
  assign o_head_descriptor = waiter_descriptor_r[waiter_head_r];
  assign o_head_poison = waiter_poison_r[waiter_head_r];
  assign o_flip = waiter_flip;

  // reports, one member of a group a cycle
  assign member_last = i_main_post ? (member_r == i_group_last) :
      (member_r == waiter_last_r[waiter_report_index]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_edit_r <= 1'b0;
      report_control_r <= 1'b0;
      member_r <= '0;
    end else begin
      report_edit_r <= 1'b0;
      report_control_r <= 1'b0;
      if (i_main_post) begin
        report_edit_r <= i_job == JOB_EDIT;
        report_control_r <= (i_job == JOB_CONFIGURE) || (i_job == JOB_BEGIN) ||
            (i_job == JOB_COMMIT);
      end else if (waiter_report) begin
        report_edit_r <= waiter_notice_r[waiter_report_index] == NOTICE_EDIT;
        report_control_r <= waiter_notice_r[waiter_report_index] == NOTICE_CONTROL;
      end
      if (i_main_post || waiter_report) member_r <= member_last ? '0 : member_r + FOLD_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_main_post) begin
      report_context_r <= i_group_context[member_r];
      report_vrf_r <= i_vrf;
      report_status_r <= i_main_status;
      if (i_group_refused[member_r] ||
          ((i_main_status == STATUS_RETRY) && !i_group_removal[member_r])) begin
        report_status_r <= STATUS_CAPACITY;
      end
    end else if (waiter_report) begin
      report_context_r <= waiter_context_r[waiter_report_index][member_r];
      report_vrf_r <= waiter_vrf_r[waiter_report_index];
      report_status_r  <= waiter_refused_r[waiter_report_index][member_r] ? STATUS_CAPACITY :
          STATUS_OK;
    end
  end

  assign o_edit_done = report_edit_r && i_rst_n;
  assign o_edit_context = report_context_r;
  assign o_report_vrf = report_vrf_r;
  assign o_status = report_status_r;
  assign o_member_last = member_last;
  assign o_control_done = report_control_r && i_rst_n;

  // assertions
`ifndef SYNTHESIS
  a_walk_after_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walking_r |-> waiter_valid_r[waiter_head_r] && waiter_seen_r[waiter_head_r]);

  a_waiter_vrfs_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiter_valid_r == '1) |-> (waiter_vrf_r[0] != waiter_vrf_r[1]));

  a_report_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(waiter_report && i_main_post));

  a_rewrite_of_flipped_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rewritten |-> o_rewrite_due);

  // a posted completion follows its flip, and a commit's follows the close of its chain
  for (genvar w = 0; w < WAITERS; w++) begin : g_waiter_check
    a_report_after_flip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        waiter_valid_r[w] && waiter_reported_r[w] |->
        waiter_seen_r[w] && (!waiter_commit_r[w] || waiter_walked_r[w]));
  end

  a_main_post_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_main_post |-> !o_report_waiting);

  a_member_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_main_post |-> member_r <= i_group_last) and
      (waiter_report |-> member_r <= waiter_last_r[waiter_report_index]));
`endif

endmodule
