module kl_change_context
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    parameter int unsigned STAGE_LEAF_LINES[NUM_WALK_STAGES] = '{default: 1024},
    parameter int unsigned INDEX = 0,
    localparam int unsigned QUARTERS = 4,
    localparam int unsigned RUN_COUNT_W = $clog2(ENTRIES_PER_LINE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // change
    input  logic    i_start,
    input  change_t i_change,
    output logic    o_busy,
    output logic    o_done_valid,
    input  logic    i_done_ready,
    output status_e o_done_status,

    // publisher
    output logic         o_edit_valid,
    input  logic         i_edit_ready,
    output root_edit_t   o_edit,
    input  logic         i_edit_done,
    input  status_e      i_edit_status,
    output logic         o_chain_valid,
    input  logic         i_chain_ready,
    output chain_entry_t o_chain,

    // record agent client
    output logic                               o_record_valid,
    input  logic                               i_record_ready,
    output record_op_e                         o_record_op,
    output logic           [     RECORD_W-1:0] o_record_number,
    output logic                               o_record_new,
    output logic           [RECORD_SLOT_W-1:0] o_record_slot,
    output logic           [       BEAT_W-1:0] o_record_beat,
    output logic           [       BEAT_W-1:0] o_record_last,
    output logic           [  BEAT_DATA_W-1:0] o_record_data,
    output logic           [   BEAT_WORDS-1:0] o_record_strobe,
    input  logic                               i_record_rsp_valid,
    input  record_status_e                     i_record_rsp_status,
    input  logic           [RECORD_SLOT_W-1:0] i_record_rsp_slot,
    input  logic           [       BEAT_W-1:0] i_record_rsp_beat,
    input  logic           [  BEAT_DATA_W-1:0] i_record_rsp_data,
    input  logic                               i_record_rsp_last,

    // shared resources
    output logic o_mutex_request,
    input  logic i_mutex_grant,
    output logic o_builder_request,
    input  logic i_builder_grant,
    output logic o_copy_request,
    input  logic i_copy_grant,
    output logic o_alloc_request,

    // guard of a new /8 sub-record, against the other contexts
    output logic                 o_sub_pending,
    output logic                 o_top_window,
    output logic [SUB_KEY_W-1:0] o_sub_key,
    input  logic                 i_sub_busy,
    input  logic                 i_window_busy,

    // cluster builder, driven while granted
    output logic                                            o_clear,
    output logic                                            o_position_valid,
    output logic         [                 6:0]             o_position_beat,
    output logic         [                 3:0]             o_position_mask,
    output logic         [                 3:0]             o_position_present,
    output result_t      [                 3:0]             o_position_result,
    output logic                                            o_child_valid,
    output logic         [                 5:0]             o_child_beat,
    output logic         [                 3:0]             o_child_mask,
    output logic         [                 3:0]             o_child_present,
    output node_ptr_t    [                 3:0]             o_child_node,
    input  logic                                            i_load_ready,
    output logic                                            o_start_valid,
    input  logic                                            i_start_ready,
    output logic                                            o_start_header_valid,
    output result_t                                         o_start_header_result,
    input  logic                                            i_result_valid,
    input  node_format_e                                    i_result_format,
    input  logic         [     RUN_COUNT_W-1:0]             i_result_run_lines,
    input  logic                                            i_result_capacity,
    input  logic                                            i_result_error,
    input  logic         [ENTRIES_PER_LINE-1:0]             i_result_leaf_lines,
    output logic                                            o_emit_valid,
    input  logic                                            i_emit_ready,
    output logic                                            o_emit_discard,
    output logic         [          LINE_W-1:0]             o_emit_line,
    output logic         [                 1:0]             o_emit_quarter,
    output logic         [ENTRIES_PER_LINE-1:0][LINE_W-1:0] o_emit_run_line,
    output logic                                            o_copy_valid,
    input  logic                                            i_copy_ready,
    output logic                                            o_copy_last,
    output logic                                            o_copy_fence,
    output node_format_e                                    o_copy_format,
    output logic         [                 1:0]             o_copy_source_quarter,
    output logic         [                 1:0]             o_copy_target_quarter,
    output logic         [     STRIDE_BITS-1:0]             o_copy_address,
    output node_ptr_t                                       o_copy_child,
    output logic         [          LINE_W-1:0]             o_copy_line,
    output logic         [      RUN_LINE_W-1:0]             o_copy_data,
    output logic         [        QUARTERS-1:0]             o_copy_rerror,
    input  logic                                            i_line_valid,
    output logic                                            o_line_ready,
    input  logic                                            i_line_fence,
    input  logic                                            i_line_leaf,
    input  logic         [          LINE_W-1:0]             i_line_number,
    input  logic         [      RUN_LINE_W-1:0]             i_line_data,
    input  logic         [        QUARTERS-1:0]             i_line_wmask,
    input  logic                                            i_line_last,
    input  logic                                            i_line_rebuild,

    // node writes, driven while granted
    output logic                           o_node_valid,
    input  logic                           i_node_ready,
    output slot_memory_e                   o_node_memory,
    output logic         [SLOT_ADDR_W-1:0] o_node_addr,
    output logic         [ RUN_LINE_W-1:0] o_node_data,
    output logic         [   QUARTERS-1:0] o_node_wmask,

    // ancestor reads
    output logic                           o_ancestor_valid,
    input  logic                           i_ancestor_ready,
    output slot_memory_e                   o_ancestor_memory,
    output logic         [SLOT_ADDR_W-1:0] o_ancestor_addr,
    input  logic                           i_ancestor_rsp_valid,
    input  logic         [ RUN_LINE_W-1:0] i_ancestor_rsp_data,
    input  logic         [   QUARTERS-1:0] i_ancestor_rsp_error,

    // allocator
    output logic                                  o_reserve_valid,
    input  logic                                  i_reserve_ready,
    output logic [NUM_CLASSES-1:0][RESERVE_W-1:0] o_reserve_count,
    output logic                                  o_reserve_check,
    input  logic                                  i_reserve_granted,
    input  logic                                  i_reserve_wait,
    input  logic                                  i_reserve_capacity,
    output logic                                  o_return_valid,
    input  logic                                  i_return_ready,
    output logic [NUM_CLASSES-1:0][RESERVE_W-1:0] o_return_count,
    input  logic [NUM_CLASSES-1:0]                i_unit_valid,
    input  logic [NUM_CLASSES-1:0][   UNIT_W-1:0] i_unit,
    output logic [NUM_CLASSES-1:0]                o_alloc,
    output logic                                  o_free_valid,
    input  logic                                  i_free_ready,
    output logic [    CLASS_W-1:0]                o_free_class,
    output logic [     UNIT_W-1:0]                o_free_unit,
    output logic                                  o_free_deferred,

    // errors in the unit lists, held until taken
    output logic       o_ecc_valid,
    input  logic       i_ecc_ready,
    output ecc_event_t o_ecc,

    // units left allocated because the word that names them was uncorrectable
    output logic [RUN_COUNT_W-1:0] o_leak_count
);

  // record jobs
  logic job_valid;
  logic job_idle;
  record_op_e job_op;
  logic [RECORD_W-1:0] job_record;
  logic job_new;
  logic [BEAT_W-1:0] job_beat;
  logic [BEAT_W-1:0] job_last;
  logic [BEAT_DATA_W-1:0] job_data;
  logic [BEAT_WORDS-1:0] job_strobe;
  logic job_use_open;
  logic job_keep_open;
  logic job_done;
  record_status_e job_status;
  logic job_failed;
  logic job_stopped;
  logic beat_valid;
  logic [BEAT_W-1:0] beat_number;
  logic [BEAT_DATA_W-1:0] beat_data;

  kl_change_record_job u_job (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_job_valid        (job_valid),
      .o_job_idle         (job_idle),
      .i_job_op           (job_op),
      .i_job_record       (job_record),
      .i_job_new          (job_new),
      .i_job_beat         (job_beat),
      .i_job_last         (job_last),
      .i_job_data         (job_data),
      .i_job_strobe       (job_strobe),
      .i_job_use_open     (job_use_open),
      .i_job_keep_open    (job_keep_open),
      .o_job_done         (job_done),
      .o_job_status       (job_status),
      .o_beat_valid       (beat_valid),
      .o_beat             (beat_number),
      .o_beat_data        (beat_data),
      .o_record_valid     (o_record_valid),
      .i_record_ready     (i_record_ready),
      .o_record_op        (o_record_op),
      .o_record_number    (o_record_number),
      .o_record_new       (o_record_new),
      .o_record_slot      (o_record_slot),
      .o_record_beat      (o_record_beat),
      .o_record_last      (o_record_last),
      .o_record_data      (o_record_data),
      .o_record_strobe    (o_record_strobe),
      .i_record_rsp_valid (i_record_rsp_valid),
      .i_record_rsp_status(i_record_rsp_status),
      .i_record_rsp_slot  (i_record_rsp_slot),
      .i_record_rsp_beat  (i_record_rsp_beat),
      .i_record_rsp_data  (i_record_rsp_data),
      .i_record_rsp_last  (i_record_rsp_last)
  );

  assign job_failed  = (job_status != RECORD_OK);
  assign job_stopped = (job_status == RECORD_STOPPED);

  // level in progress
  logic level_start;
  logic level_abort;
  logic [LEVEL_W-1:0] level_stage;
  logic [LINE_W-1:0] level_leaf_lines;
  logic [STRIDE_BITS-1:0] level_address;
  node_word_t level_old;
  logic level_new;
  logic level_force;
  stage_counts_t level_budget;
  logic level_short;
  stage_counts_t level_shortfall;
  logic level_child_replace;
  logic level_child_present;
  node_ptr_t level_child;
  logic level_position_replace;
  logic [8:0] level_position;
  position_word_t level_position_word;
  logic level_header_valid;
  result_t level_header_result;
  logic level_done;
  status_e level_status;
  logic level_empty;
  node_ptr_t level_node;
  logic [RUN_COUNT_W-1:0] level_leak_count;
  logic level_job_valid;
  logic [BEAT_W-1:0] level_job_beat;
  logic [BEAT_W-1:0] level_job_last;
  logic level_job_use_open;
  logic level_job_keep_open;
  logic level_alloc_valid;
  logic [CLASS_W-1:0] level_alloc_class;
  logic level_created_push;
  logic [CLASS_W-1:0] level_created_class;
  logic [UNIT_W-1:0] level_created_unit;
  logic level_unlinked_push;
  logic [CLASS_W-1:0] level_unlinked_class;
  logic [UNIT_W-1:0] level_unlinked_unit;
  logic level_free_valid;
  logic [CLASS_W-1:0] level_free_class;
  logic [UNIT_W-1:0] level_free_unit;

  // unit lists
  logic lists_clear;
  logic created_push;
  logic [CLASS_W-1:0] created_class;
  logic [UNIT_W-1:0] created_unit;
  logic unlinked_push;
  logic [CLASS_W-1:0] unlinked_class;
  logic [UNIT_W-1:0] unlinked_unit;
  logic created_empty;
  logic unlinked_empty;
  logic [1:0] list_dropped;
  logic free_level;
  logic free_unlinked;
  logic free_records;
  logic free_created;
  logic record_free;
  logic [UNIT_W-1:0] record_unit;
  logic staged;
  logic [VRF_W-1:0] vrf;

  kl_change_control #(
      .STAGE_LEAF_LINES(STAGE_LEAF_LINES),
      .INDEX           (INDEX)
  ) u_control (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_start                 (i_start),
      .i_change                (i_change),
      .o_staged                (staged),
      .o_vrf                   (vrf),
      .o_busy                  (o_busy),
      .o_done_valid            (o_done_valid),
      .i_done_ready            (i_done_ready),
      .o_done_status           (o_done_status),
      .o_edit_valid            (o_edit_valid),
      .i_edit_ready            (i_edit_ready),
      .o_edit                  (o_edit),
      .i_edit_done             (i_edit_done),
      .i_edit_status           (i_edit_status),
      .o_job_valid             (job_valid),
      .i_job_idle              (job_idle),
      .o_job_op                (job_op),
      .o_job_record            (job_record),
      .o_job_new               (job_new),
      .o_job_beat              (job_beat),
      .o_job_last              (job_last),
      .o_job_data              (job_data),
      .o_job_strobe            (job_strobe),
      .o_job_use_open          (job_use_open),
      .o_job_keep_open         (job_keep_open),
      .i_job_done              (job_done),
      .i_job_failed            (job_failed),
      .i_job_stopped           (job_stopped),
      .i_beat_valid            (beat_valid),
      .i_beat_data             (beat_data),
      .o_mutex_request         (o_mutex_request),
      .i_mutex_grant           (i_mutex_grant),
      .i_builder_grant         (i_builder_grant || i_copy_grant),
      .o_sub_pending           (o_sub_pending),
      .o_top_window            (o_top_window),
      .o_sub_key               (o_sub_key),
      .i_sub_busy              (i_sub_busy),
      .i_window_busy           (i_window_busy),
      .o_level_start           (level_start),
      .o_level_abort           (level_abort),
      .o_level_stage           (level_stage),
      .o_level_leaf_lines      (level_leaf_lines),
      .o_level_address         (level_address),
      .o_level_old             (level_old),
      .o_level_new             (level_new),
      .o_level_force           (level_force),
      .o_level_budget          (level_budget),
      .i_level_short           (level_short),
      .i_level_shortfall       (level_shortfall),
      .o_level_child_replace   (level_child_replace),
      .o_level_child_present   (level_child_present),
      .o_level_child           (level_child),
      .o_level_position_replace(level_position_replace),
      .o_level_position        (level_position),
      .o_level_position_word   (level_position_word),
      .o_level_header_valid    (level_header_valid),
      .o_level_header_result   (level_header_result),
      .i_level_done            (level_done),
      .i_level_status          (level_status),
      .i_level_empty           (level_empty),
      .i_level_node            (level_node),
      .i_level_job_valid       (level_job_valid),
      .i_level_job_beat        (level_job_beat),
      .i_level_job_last        (level_job_last),
      .i_level_job_use_open    (level_job_use_open),
      .i_level_job_keep_open   (level_job_keep_open),
      .i_level_alloc_valid     (level_alloc_valid),
      .i_level_alloc_class     (level_alloc_class),
      .i_level_created_push    (level_created_push),
      .i_level_created_class   (level_created_class),
      .i_level_created_unit    (level_created_unit),
      .i_level_unlinked_push   (level_unlinked_push),
      .i_level_unlinked_class  (level_unlinked_class),
      .i_level_unlinked_unit   (level_unlinked_unit),
      .o_reserve_valid         (o_reserve_valid),
      .i_reserve_ready         (i_reserve_ready),
      .o_reserve_count         (o_reserve_count),
      .o_reserve_check         (o_reserve_check),
      .i_reserve_granted       (i_reserve_granted),
      .i_reserve_wait          (i_reserve_wait),
      .i_reserve_capacity      (i_reserve_capacity),
      .o_return_valid          (o_return_valid),
      .i_return_ready          (i_return_ready),
      .o_return_count          (o_return_count),
      .i_unit_valid            (i_unit_valid),
      .i_unit                  (i_unit),
      .o_alloc                 (o_alloc),
      .i_free_ready            (i_free_ready),
      .o_lists_clear           (lists_clear),
      .o_created_push          (created_push),
      .o_created_class         (created_class),
      .o_created_unit          (created_unit),
      .o_unlinked_push         (unlinked_push),
      .o_unlinked_class        (unlinked_class),
      .o_unlinked_unit         (unlinked_unit),
      .i_created_empty         (created_empty),
      .i_unlinked_empty        (unlinked_empty),
      .o_free_level            (free_level),
      .o_free_unlinked         (free_unlinked),
      .o_free_records          (free_records),
      .o_free_created          (free_created),
      .o_record_free           (record_free),
      .o_record_unit           (record_unit)
  );

  kl_change_lists #(
      .INDEX(INDEX)
  ) u_lists (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (lists_clear),
      .i_staged          (staged),
      .i_vrf             (vrf),
      .i_created_push    (created_push),
      .i_created_class   (created_class),
      .i_created_unit    (created_unit),
      .i_unlinked_push   (unlinked_push),
      .i_unlinked_class  (unlinked_class),
      .i_unlinked_unit   (unlinked_unit),
      .o_created_empty   (created_empty),
      .o_unlinked_empty  (unlinked_empty),
      .o_dropped         (list_dropped),
      .i_free_level      (free_level),
      .i_level_free_valid(level_free_valid),
      .i_level_free_class(level_free_class),
      .i_level_free_unit (level_free_unit),
      .i_free_unlinked   (free_unlinked),
      .i_free_records    (free_records),
      .i_record_free     (record_free),
      .i_record_unit     (record_unit),
      .i_free_created    (free_created),
      .o_free_valid      (o_free_valid),
      .i_free_ready      (i_free_ready),
      .o_free_class      (o_free_class),
      .o_free_unit       (o_free_unit),
      .o_free_deferred   (o_free_deferred),
      .o_chain_valid     (o_chain_valid),
      .i_chain_ready     (i_chain_ready),
      .o_chain           (o_chain),
      .o_ecc_valid       (o_ecc_valid),
      .i_ecc_ready       (i_ecc_ready),
      .o_ecc             (o_ecc)
  );

  // one node at a time, from the deepest level up
  kl_change_level u_level (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (level_start),
      .i_abort              (level_abort),
      .i_stage              (level_stage),
      .i_leaf_lines         (level_leaf_lines),
      .i_address            (level_address),
      .i_old                (level_old),
      .i_record_new         (level_new),
      .i_force_rebuild      (level_force),
      .i_budget             (level_budget),
      .o_short              (level_short),
      .o_shortfall          (level_shortfall),
      .i_child_replace      (level_child_replace),
      .i_child_present      (level_child_present),
      .i_child              (level_child),
      .i_position_replace   (level_position_replace),
      .i_position           (level_position),
      .i_position_word      (level_position_word),
      .i_header_valid       (level_header_valid),
      .i_header_result      (level_header_result),
      .o_done               (level_done),
      .o_status             (level_status),
      .o_empty              (level_empty),
      .o_node               (level_node),
      .o_leak_count         (level_leak_count),
      .o_job_valid          (level_job_valid),
      .o_job_beat           (level_job_beat),
      .o_job_last           (level_job_last),
      .o_job_use_open       (level_job_use_open),
      .o_job_keep_open      (level_job_keep_open),
      .i_job_done           (job_done),
      .i_job_failed         (job_failed),
      .i_beat_valid         (beat_valid),
      .i_beat               (beat_number),
      .i_beat_data          (beat_data),
      .i_unit_valid         (i_unit_valid),
      .i_unit               (i_unit),
      .o_alloc_valid        (level_alloc_valid),
      .o_alloc_class        (level_alloc_class),
      .o_created_push       (level_created_push),
      .o_created_class      (level_created_class),
      .o_created_unit       (level_created_unit),
      .o_unlinked_push      (level_unlinked_push),
      .o_unlinked_class     (level_unlinked_class),
      .o_unlinked_unit      (level_unlinked_unit),
      .o_free_valid         (level_free_valid),
      .i_free_ready         (i_free_ready),
      .o_free_class         (level_free_class),
      .o_free_unit          (level_free_unit),
      .o_builder_request    (o_builder_request),
      .i_builder_grant      (i_builder_grant),
      .o_copy_request       (o_copy_request),
      .i_copy_grant         (i_copy_grant),
      .o_alloc_request      (o_alloc_request),
      .o_clear              (o_clear),
      .o_position_valid     (o_position_valid),
      .o_position_beat      (o_position_beat),
      .o_position_mask      (o_position_mask),
      .o_position_present   (o_position_present),
      .o_position_result    (o_position_result),
      .o_child_valid        (o_child_valid),
      .o_child_beat         (o_child_beat),
      .o_child_mask         (o_child_mask),
      .o_child_present      (o_child_present),
      .o_child_node         (o_child_node),
      .i_load_ready         (i_load_ready),
      .o_start_valid        (o_start_valid),
      .i_start_ready        (i_start_ready),
      .o_start_header_valid (o_start_header_valid),
      .o_start_header_result(o_start_header_result),
      .i_result_valid       (i_result_valid),
      .i_result_format      (i_result_format),
      .i_result_run_lines   (i_result_run_lines),
      .i_result_capacity    (i_result_capacity),
      .i_result_error       (i_result_error),
      .i_result_leaf_lines  (i_result_leaf_lines),
      .o_emit_valid         (o_emit_valid),
      .i_emit_ready         (i_emit_ready),
      .o_emit_discard       (o_emit_discard),
      .o_emit_line          (o_emit_line),
      .o_emit_quarter       (o_emit_quarter),
      .o_emit_run_line      (o_emit_run_line),
      .o_copy_valid         (o_copy_valid),
      .i_copy_ready         (i_copy_ready),
      .o_copy_last          (o_copy_last),
      .o_copy_fence         (o_copy_fence),
      .o_copy_format        (o_copy_format),
      .o_copy_source_quarter(o_copy_source_quarter),
      .o_copy_target_quarter(o_copy_target_quarter),
      .o_copy_address       (o_copy_address),
      .o_copy_child         (o_copy_child),
      .o_copy_line          (o_copy_line),
      .o_copy_data          (o_copy_data),
      .o_copy_rerror        (o_copy_rerror),
      .i_line_valid         (i_line_valid),
      .o_line_ready         (o_line_ready),
      .i_line_fence         (i_line_fence),
      .i_line_leaf          (i_line_leaf),
      .i_line_number        (i_line_number),
      .i_line_data          (i_line_data),
      .i_line_wmask         (i_line_wmask),
      .i_line_last          (i_line_last),
      .i_line_rebuild       (i_line_rebuild),
      .o_node_valid         (o_node_valid),
      .i_node_ready         (i_node_ready),
      .o_node_memory        (o_node_memory),
      .o_node_addr          (o_node_addr),
      .o_node_data          (o_node_data),
      .o_node_wmask         (o_node_wmask),
      .o_ancestor_valid     (o_ancestor_valid),
      .i_ancestor_ready     (i_ancestor_ready),
      .o_ancestor_memory    (o_ancestor_memory),
      .o_ancestor_addr      (o_ancestor_addr),
      .i_ancestor_rsp_valid (i_ancestor_rsp_valid),
      .i_ancestor_rsp_data  (i_ancestor_rsp_data),
      .i_ancestor_rsp_error (i_ancestor_rsp_error)
  );

  // units that stay allocated
  assign o_leak_count = level_leak_count + RUN_COUNT_W'(list_dropped[0]) +
      RUN_COUNT_W'(list_dropped[1]);

  // assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_done_not_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> o_busy);
`endif

endmodule
