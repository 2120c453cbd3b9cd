module kl_change_level
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    localparam int unsigned QUARTERS = 4,
    localparam int unsigned RUN_COUNT_W = $clog2(ENTRIES_PER_LINE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // one node of the change, from its context
    input  logic                             i_start,
    input  logic                             i_abort,
    input  logic                             i_record_new,
    input  logic           [    LEVEL_W-1:0] i_stage,
    input  logic           [     LINE_W-1:0] i_leaf_lines,
    input  logic           [STRIDE_BITS-1:0] i_address,
    input  node_word_t                       i_old,
    input  logic                             i_force_rebuild,
    input  stage_counts_t                    i_budget,
    output logic                             o_short,
    output stage_counts_t                    o_shortfall,
    input  logic                             i_child_replace,
    input  logic                             i_child_present,
    input  node_ptr_t                        i_child,
    input  logic                             i_position_replace,
    input  logic           [            8:0] i_position,
    input  position_word_t                   i_position_word,
    input  logic                             i_header_valid,
    input  result_t                          i_header_result,
    output logic                             o_done,
    output status_e                          o_status,
    output logic                             o_empty,
    output node_ptr_t                        o_node,
    output logic           [RUN_COUNT_W-1:0] o_leak_count,

    // reads of the node's record
    output logic                   o_job_valid,
    output logic [     BEAT_W-1:0] o_job_beat,
    output logic [     BEAT_W-1:0] o_job_last,
    output logic                   o_job_use_open,
    output logic                   o_job_keep_open,
    input  logic                   i_job_done,
    input  logic                   i_job_failed,
    input  logic                   i_beat_valid,
    input  logic [     BEAT_W-1:0] i_beat,
    input  logic [BEAT_DATA_W-1:0] i_beat_data,

    // allocation, unit lists and immediate frees
    input  logic [NUM_CLASSES-1:0]             i_unit_valid,
    input  logic [NUM_CLASSES-1:0][UNIT_W-1:0] i_unit,
    output logic                               o_alloc_request,
    output logic                               o_alloc_valid,
    output logic [    CLASS_W-1:0]             o_alloc_class,
    output logic                               o_created_push,
    output logic [    CLASS_W-1:0]             o_created_class,
    output logic [     UNIT_W-1:0]             o_created_unit,
    output logic                               o_unlinked_push,
    output logic [    CLASS_W-1:0]             o_unlinked_class,
    output logic [     UNIT_W-1:0]             o_unlinked_unit,
    output logic                               o_free_valid,
    input  logic                               i_free_ready,
    output logic [    CLASS_W-1:0]             o_free_class,
    output logic [     UNIT_W-1:0]             o_free_unit,

    // cluster builder and its copy path, driven while granted
    output logic                                            o_builder_request,
    input  logic                                            i_builder_grant,
    output logic                                            o_copy_request,
    input  logic                                            i_copy_grant,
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
    input  logic         [   QUARTERS-1:0] i_ancestor_rsp_error
);

  localparam int unsigned ITEMS = ENTRIES_PER_LINE + 1;
  localparam int unsigned ITEM_W = $clog2(ITEMS);
  localparam int unsigned KIND_W = $clog2(STAGE_CLASSES);

  // rebuild handover and node updates
  logic rebuild_start;
  node_format_e format;
  logic rebuild_done;
  logic rebuild_lines;
  logic rebuild_fail;
  status_e rebuild_status;
  logic rebuild_empty;
  logic hold_set;
  logic hold_clear;
  logic lines_clear;
  logic format_valid;
  node_format_e result_format;
  logic node_valid;
  node_ptr_t node;
  logic run_valid;
  logic [3:0] run_index;
  logic [LINE_W-1:0] new_run_line;
  logic run_leaf;
  logic spare_write;
  logic [ITEM_W-1:0] spare_item;
  logic spare_present;
  logic [KIND_W-1:0] spare_kind;
  logic [UNIT_W-1:0] spare_unit;
  logic spare_drain;
  logic spare_empty;
  logic sequence_alloc_valid;
  logic [CLASS_W-1:0] sequence_alloc_class;
  logic rebuild_alloc_valid;
  logic [CLASS_W-1:0] rebuild_alloc_class;
  logic sequence_alloc_request;
  logic rebuild_alloc_request;
  logic sequence_short;
  stage_counts_t sequence_shortfall;
  logic rebuild_short;
  stage_counts_t rebuild_shortfall;

  // old node, unlink, copy and commit
  kl_change_level_sequence u_sequence (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (i_start),
      .i_abort              (i_abort),
      .i_stage              (i_stage),
      .i_leaf_lines         (i_leaf_lines),
      .i_address            (i_address),
      .i_old                (i_old),
      .i_force_rebuild      (i_force_rebuild),
      .i_budget             (i_budget),
      .o_short              (sequence_short),
      .o_shortfall          (sequence_shortfall),
      .i_child              (i_child),
      .o_done               (o_done),
      .o_status             (o_status),
      .o_empty              (o_empty),
      .o_node               (o_node),
      .o_new_run            (o_emit_run_line),
      .o_leak_count         (o_leak_count),
      .o_rebuild_start      (rebuild_start),
      .o_format             (format),
      .i_rebuild_done       (rebuild_done),
      .i_rebuild_lines      (rebuild_lines),
      .i_rebuild_fail       (rebuild_fail),
      .i_rebuild_status     (rebuild_status),
      .i_rebuild_empty      (rebuild_empty),
      .i_hold_set           (hold_set),
      .i_hold_clear         (hold_clear),
      .i_lines_clear        (lines_clear),
      .i_format_valid       (format_valid),
      .i_format             (result_format),
      .i_node_valid         (node_valid),
      .i_node               (node),
      .i_run_valid          (run_valid),
      .i_run_index          (run_index),
      .i_run_line           (new_run_line),
      .i_run_leaf           (run_leaf),
      .o_spare_write        (spare_write),
      .o_spare_item         (spare_item),
      .o_spare_present      (spare_present),
      .o_spare_kind         (spare_kind),
      .o_spare_unit         (spare_unit),
      .o_spare_drain        (spare_drain),
      .i_spare_empty        (spare_empty),
      .i_unit_valid         (i_unit_valid),
      .i_unit               (i_unit),
      .o_alloc_valid        (sequence_alloc_valid),
      .o_alloc_class        (sequence_alloc_class),
      .o_created_push       (o_created_push),
      .o_created_class      (o_created_class),
      .o_created_unit       (o_created_unit),
      .o_unlinked_push      (o_unlinked_push),
      .o_unlinked_class     (o_unlinked_class),
      .o_unlinked_unit      (o_unlinked_unit),
      .o_builder_request    (o_builder_request),
      .i_builder_grant      (i_builder_grant),
      .o_copy_request       (o_copy_request),
      .i_copy_grant         (i_copy_grant),
      .o_alloc_request      (sequence_alloc_request),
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

  // rebuild from the record through the cluster builder
  kl_change_level_rebuild u_rebuild (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (rebuild_start),
      .i_abort              (i_abort),
      .i_record_new         (i_record_new),
      .i_stage              (i_stage),
      .i_address            (i_address),
      .i_child_replace      (i_child_replace),
      .i_child_present      (i_child_present),
      .i_child              (i_child),
      .i_position_replace   (i_position_replace),
      .i_position           (i_position),
      .i_position_word      (i_position_word),
      .i_header_valid       (i_header_valid),
      .i_header_result      (i_header_result),
      .i_format             (format),
      .i_budget             (i_budget),
      .o_short              (rebuild_short),
      .o_shortfall          (rebuild_shortfall),
      .o_done               (rebuild_done),
      .o_lines              (rebuild_lines),
      .o_fail               (rebuild_fail),
      .o_status             (rebuild_status),
      .o_empty              (rebuild_empty),
      .o_hold_set           (hold_set),
      .o_hold_clear         (hold_clear),
      .o_lines_clear        (lines_clear),
      .o_format_valid       (format_valid),
      .o_format             (result_format),
      .o_node_valid         (node_valid),
      .o_node               (node),
      .o_run_valid          (run_valid),
      .o_run_index          (run_index),
      .o_run_line           (new_run_line),
      .o_run_leaf           (run_leaf),
      .i_spare_write        (spare_write),
      .i_spare_item         (spare_item),
      .i_spare_present      (spare_present),
      .i_spare_kind         (spare_kind),
      .i_spare_unit         (spare_unit),
      .i_spare_drain        (spare_drain),
      .o_spare_empty        (spare_empty),
      .o_job_valid          (o_job_valid),
      .o_job_beat           (o_job_beat),
      .o_job_last           (o_job_last),
      .o_job_use_open       (o_job_use_open),
      .o_job_keep_open      (o_job_keep_open),
      .i_job_done           (i_job_done),
      .i_job_failed         (i_job_failed),
      .i_beat_valid         (i_beat_valid),
      .i_beat               (i_beat),
      .i_beat_data          (i_beat_data),
      .i_unit_valid         (i_unit_valid),
      .i_unit               (i_unit),
      .o_alloc_request      (rebuild_alloc_request),
      .o_alloc_valid        (rebuild_alloc_valid),
      .o_alloc_class        (rebuild_alloc_class),
      .o_free_valid         (o_free_valid),
      .i_free_ready         (i_free_ready),
      .o_free_class         (o_free_class),
      .o_free_unit          (o_free_unit),
      .i_builder_grant      (i_builder_grant),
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
      .o_emit_discard       (o_emit_discard)
  );

  // one of the two allocates at a time
  assign o_alloc_request = sequence_alloc_request || rebuild_alloc_request;
  assign o_alloc_valid = sequence_alloc_valid || rebuild_alloc_valid;
  assign o_alloc_class = rebuild_alloc_valid ? rebuild_alloc_class : sequence_alloc_class;

  // a parked copy or rebuild asks for what its budget lacks
  assign o_short = sequence_short || rebuild_short;
  assign o_shortfall = rebuild_short ? rebuild_shortfall : sequence_shortfall;

  assign o_emit_line = o_node.line;
  assign o_emit_quarter = o_node.quarter;

  // assertions
`ifndef SYNTHESIS
  a_load_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_position_valid || o_child_valid || o_clear) |-> i_builder_grant && i_load_ready);

  a_builder_use_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_start_valid || o_emit_valid) |-> i_builder_grant);

  a_copy_use_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_copy_valid |-> i_copy_grant);

  a_alloc_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> o_alloc_request);

  a_one_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sequence_short && rebuild_short));

  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(sequence_alloc_valid && rebuild_alloc_valid));
`endif

endmodule
