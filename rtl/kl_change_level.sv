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
    input  logic           [    LEVEL_W-1:0] i_stage,
    input  stage_bases_t                     i_bases,
    input  logic           [STRIDE_BITS-1:0] i_address,
    input  node_word_t                       i_old,
    input  logic                             i_force_rebuild,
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

    // cluster builder, driven while granted
    output logic                                            o_builder_request,
    input  logic                                            i_builder_grant,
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
  localparam logic [BEAT_W-1:0] STREAM_LAST_BEAT = BEAT_W'(191);
  localparam logic [BEAT_W-1:0] POSITION_BEATS = BEAT_W'(128);
  localparam logic [BEAT_W-1:0] CHILD_NODE_BEAT = BEAT_W'(128);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LV_OLD,
    ST_LV_OLD_WAIT,
    ST_LV_UNLINK,
    ST_RB_WARM,
    ST_RB_WARM_WAIT,
    ST_RB_GRANT,
    ST_RB_STREAM,
    ST_RB_STREAM_WAIT,
    ST_RB_START,
    ST_RB_RESULT,
    ST_RB_ALLOC,
    ST_RB_EMIT,
    ST_CP_GRANT,
    ST_CP_ALLOC,
    ST_CP_FEED,
    ST_CP_READ,
    ST_CP_READ_WAIT,
    ST_CP_LEAF,
    ST_CP_LEAF_WAIT,
    ST_CP_LEAF_WRITE,
    ST_LINES,
    ST_LV_UNDO,
    ST_LV_SPARE,
    ST_LV_COMMIT,
    ST_DONE
  } state_e;

  state_e state_r;
  state_e state_nxt;
  status_e status_r;
  status_e status_nxt;
  node_ptr_t node_r;
  node_ptr_t node_nxt;
  logic empty_r;
  logic empty_nxt;
  logic builder_hold_r;
  logic builder_hold_nxt;
  logic rebuild_r;
  logic rebuild_nxt;
  logic copy_bad_r;
  logic copy_bad_nxt;
  logic line_done_r;
  logic line_done_nxt;
  logic line_rebuild_r;
  logic line_rebuild_nxt;
  logic any_present_r;
  logic any_present_nxt;
  logic [RUN_LINE_W-1:0] buffer_r;
  logic [RUN_LINE_W-1:0] buffer_nxt;
  logic [QUARTERS-1:0] buffer_error_r;
  logic [QUARTERS-1:0] buffer_error_nxt;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] old_run_r;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] old_run_nxt;
  logic [ENTRIES_PER_LINE-1:0] old_run_valid_r;
  logic [ENTRIES_PER_LINE-1:0] old_run_valid_nxt;
  logic old_fence_error_r;
  logic old_fence_error_nxt;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] new_run_r;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] new_run_nxt;
  logic [ENTRIES_PER_LINE-1:0] new_run_valid_r;
  logic [ENTRIES_PER_LINE-1:0] new_run_valid_nxt;
  logic [ENTRIES_PER_LINE-1:0] new_run_leaf_r;
  logic [ENTRIES_PER_LINE-1:0] new_run_leaf_nxt;
  logic new_held_r;
  logic new_held_nxt;
  node_format_e new_format_r;
  node_format_e new_format_nxt;
  logic [RUN_COUNT_W-1:0] new_runs_r;
  logic [RUN_COUNT_W-1:0] new_runs_nxt;
  logic [ENTRIES_PER_LINE-1:0] new_leaf_r;
  logic [ENTRIES_PER_LINE-1:0] new_leaf_nxt;
  logic [ITEM_W-1:0] item_r;
  logic [ITEM_W-1:0] item_nxt;
  logic [ITEMS-1:0] spare_valid_r;
  logic [ITEMS-1:0] spare_valid_nxt;
  logic [ITEMS-1:0][KIND_W-1:0] spare_kind_r;
  logic [ITEMS-1:0][KIND_W-1:0] spare_kind_nxt;
  logic [ITEMS-1:0][UNIT_W-1:0] spare_unit_r;
  logic [ITEMS-1:0][UNIT_W-1:0] spare_unit_nxt;

  // items: the node itself, then run lines 0 to 15
  logic old_fence;
  logic [3:0] item_run;
  logic item_run_valid;
  logic [ENTRIES_PER_LINE-1:0] later_runs;
  logic run_more;
  logic old_run_leaf;
  walk_fence_line_t response_fence;

  assign old_fence = (i_old.node.format == FORMAT_FENCE);
  assign item_run = 4'(item_r - 1'b1);
  assign item_run_valid = (item_r != '0) && old_run_valid_r[item_run];
  assign later_runs = old_run_valid_r >> item_r;
  assign run_more = (later_runs != '0);
  assign old_run_leaf = run_leaf_backed(i_bases, old_run_r[item_run]);
  assign response_fence = walk_fence_line_t'(i_ancestor_rsp_data);

  // the spare bits of a fence line
  logic unused_fence;

  assign unused_fence = ^{response_fence.reserved, response_fence.header, i_old.reserved};

  // units of the node built here, node first
  logic [KIND_W-1:0] item_kind;
  logic [CLASS_W-1:0] item_class;
  logic [UNIT_W-1:0] item_unit;
  logic item_present;

  always_comb begin
    if (item_r == '0) begin
      item_kind = KIND_W'(format_kind(new_format_r));
      item_unit = pointer_unit(i_bases, node_r);
      item_present = new_held_r;
    end else begin
      item_kind = KIND_W'(new_run_leaf_r[item_run] ? CLASS_LEAF_LINE : CLASS_LINE);
      item_unit = run_unit(i_bases, new_run_r[item_run]);
      item_present = new_run_valid_r[item_run];
    end
  end

  assign item_class = stage_class(i_stage, 32'(item_kind));

  // A node that must be built again keeps its units as spares, and the rebuild takes a spare of
  // the class it needs before it allocates, so one level never holds more than one node's units
  // of a class. The spares left over are freed at once.
  logic [KIND_W-1:0] need_kind;
  logic [ITEMS-1:0] spare_hit;
  logic spare_any;
  logic [ITEM_W-1:0] spare_pick;
  logic [ITEM_W-1:0] free_pick;
  logic [UNIT_W-1:0] take_unit;
  logic spare_free;

  always_comb begin
    if (item_r == '0) need_kind = KIND_W'(format_kind(new_format_r));
    else need_kind = KIND_W'(new_leaf_r[item_run] ? CLASS_LEAF_LINE : CLASS_LINE);
    for (int unsigned p = 0; p < ITEMS; p++) begin
      spare_hit[p] = spare_valid_r[p] && (spare_kind_r[p] == need_kind);
    end
    spare_pick = '0;
    free_pick  = '0;
    for (int p = ITEMS - 1; p >= 0; p--) begin
      if (spare_hit[p]) spare_pick = ITEM_W'(p);
      if (spare_valid_r[p]) free_pick = ITEM_W'(p);
    end
  end

  assign spare_any = (spare_hit != '0);
  assign spare_free = ((state_r == ST_LINES) || (state_r == ST_LV_SPARE)) && (spare_valid_r != '0);

  // builder load with the changed position and child substituted
  logic stream_position;
  logic stream_child;
  logic [3:0] stream_mask;
  logic [3:0] stream_present;
  result_t [3:0] stream_result;
  node_ptr_t [3:0] stream_node;
  logic stream_any;

  // verilator lint_off UNUSEDSIGNAL
  // the reserved bits of the streamed words are dropped
  always_comb begin
    position_word_t position;
    node_word_t child;
    stream_position = (state_r == ST_RB_STREAM_WAIT) && i_beat_valid && (i_beat < POSITION_BEATS);
    stream_child = (state_r == ST_RB_STREAM_WAIT) && i_beat_valid && (i_beat >= POSITION_BEATS);
    stream_mask = (i_beat == '0) ? 4'b1100 : 4'b1111;
    for (int unsigned k = 0; k < 4; k++) begin
      position = position_word_t'(beat_word(i_beat_data, 2'(k)));
      child = node_word_t'(beat_word(i_beat_data, 2'(k)));
      if (i_position_replace && (i_beat == BEAT_W'(i_position >> 2)) &&
          (i_position[1:0] == 2'(k))) begin
        position = i_position_word;
      end
      if (i_child_replace && (i_beat == CHILD_NODE_BEAT + BEAT_W'(i_address >> 2)) &&
          (i_address[1:0] == 2'(k))) begin
        child.present = i_child_present;
        child.node = i_child;
      end
      stream_present[k] = stream_position ? position.present : child.present;
      stream_result[k] = position.result;
      stream_node[k] = child.node;
    end
    stream_any = (stream_position && ((stream_present & stream_mask) != '0)) ||
        (stream_child && (stream_present != '0));
  end
  // verilator lint_on UNUSEDSIGNAL

  assign o_clear = (state_r == ST_RB_STREAM);
  assign o_position_valid = stream_position;
  assign o_position_beat = 7'(i_beat);
  assign o_position_mask = stream_mask;
  assign o_position_present = stream_present;
  assign o_position_result = stream_result;
  assign o_child_valid = stream_child;
  assign o_child_beat = 6'(i_beat - CHILD_NODE_BEAT);
  assign o_child_mask = '1;
  assign o_child_present = stream_present;
  assign o_child_node = stream_node;

  assign o_start_valid = (state_r == ST_RB_START);
  assign o_start_header_valid = i_header_valid;
  assign o_start_header_result = i_header_result;

  // result verdict
  logic result_discard;
  logic result_retry;

  assign result_retry   = i_result_error;
  assign result_discard = i_result_error || i_result_capacity || !any_present_r;

  always_comb begin
    o_emit_valid   = 1'b0;
    o_emit_discard = 1'b0;
    if ((state_r == ST_RB_RESULT) && i_result_valid && result_discard) begin
      o_emit_valid   = 1'b1;
      o_emit_discard = 1'b1;
    end
    if (state_r == ST_RB_EMIT) o_emit_valid = 1'b1;
  end

  assign o_emit_line = node_r.line;
  assign o_emit_quarter = node_r.quarter;
  assign o_emit_run_line = new_run_r;

  // ancestor copy source
  assign o_copy_valid = (state_r == ST_CP_FEED);
  assign o_copy_fence = (item_r == '0) && old_fence;
  assign o_copy_last = ((item_r == '0) && (!old_fence || (old_run_valid_r == '0))) ||
      ((item_r != '0) && !run_more);
  assign o_copy_format = i_old.node.format;
  assign o_copy_source_quarter = i_old.node.quarter;
  assign o_copy_target_quarter = node_r.quarter;
  assign o_copy_address = i_address;
  assign o_copy_child = i_child;
  assign o_copy_line = (item_r == '0) ? node_r.line : new_run_r[item_run];
  assign o_copy_data = buffer_r;
  assign o_copy_rerror = buffer_error_r;

  // node port: builder lines first, then leaf-line copies
  logic leaf_write;
  logic line_take;

  assign leaf_write = (state_r == ST_CP_LEAF_WRITE) && !i_line_valid;
  assign line_take = builder_hold_r && i_builder_grant && i_line_valid && i_node_ready;
  assign o_line_ready = builder_hold_r && i_builder_grant && i_node_ready;
  assign o_node_valid = builder_hold_r && i_builder_grant && (i_line_valid || leaf_write);

  always_comb begin
    o_node_memory = slot_memory_walk_run(32'(i_stage));
    o_node_addr   = SLOT_ADDR_W'(i_line_number);
    o_node_data   = i_line_data;
    o_node_wmask  = i_line_wmask;
    if (i_line_valid) begin
      if (i_line_fence) o_node_memory = slot_memory_walk_fence(32'(i_stage));
      else if (i_line_leaf) o_node_memory = slot_memory_walk_leaf(32'(i_stage));
    end else begin
      o_node_memory = slot_memory_walk_leaf(32'(i_stage));
      o_node_addr   = SLOT_ADDR_W'(new_run_r[item_run]);
      o_node_data   = RUN_LINE_W'(buffer_r[LEAF_LINE_W-1:0]);
      o_node_wmask  = '1;
    end
  end

  // ancestor reads
  always_comb begin
    o_ancestor_valid  = 1'b0;
    o_ancestor_memory = slot_memory_walk_run(32'(i_stage));
    o_ancestor_addr   = SLOT_ADDR_W'(i_old.node.line);
    case (state_r)
      ST_LV_OLD: begin
        o_ancestor_valid = 1'b1;
        if (old_fence) o_ancestor_memory = slot_memory_walk_fence(32'(i_stage));
      end
      ST_CP_READ: begin
        o_ancestor_valid = 1'b1;
        o_ancestor_addr  = SLOT_ADDR_W'(old_run_r[item_run]);
      end
      ST_CP_LEAF: begin
        o_ancestor_valid  = 1'b1;
        o_ancestor_memory = slot_memory_walk_leaf(32'(i_stage));
        o_ancestor_addr   = SLOT_ADDR_W'(old_run_r[item_run]);
      end
      default: ;
    endcase
  end

  // immediate frees of the spares a rebuild did not take
  assign o_free_valid = spare_free;
  assign o_free_class = stage_class(i_stage, 32'(spare_kind_r[free_pick]));
  assign o_free_unit  = spare_unit_r[free_pick];

  // state machine
  logic alloc_now;
  logic [CLASS_W-1:0] alloc_class;
  logic created_push;
  logic unlinked_push;
  logic [CLASS_W-1:0] unlinked_push_class;
  logic [UNIT_W-1:0] unlinked_push_unit;
  logic job_valid;
  logic [BEAT_W-1:0] job_beat;
  logic [BEAT_W-1:0] job_last;
  logic job_use_open;
  logic job_keep_open;

  always_comb begin
    state_nxt = state_r;
    status_nxt = status_r;
    node_nxt = node_r;
    empty_nxt = empty_r;
    builder_hold_nxt = builder_hold_r;
    rebuild_nxt = rebuild_r;
    copy_bad_nxt = copy_bad_r;
    line_done_nxt = line_done_r;
    line_rebuild_nxt = line_rebuild_r;
    any_present_nxt = any_present_r;
    buffer_nxt = buffer_r;
    buffer_error_nxt = buffer_error_r;
    old_run_nxt = old_run_r;
    old_run_valid_nxt = old_run_valid_r;
    old_fence_error_nxt = old_fence_error_r;
    new_run_nxt = new_run_r;
    new_run_valid_nxt = new_run_valid_r;
    new_run_leaf_nxt = new_run_leaf_r;
    new_held_nxt = new_held_r;
    new_format_nxt = new_format_r;
    new_runs_nxt = new_runs_r;
    new_leaf_nxt = new_leaf_r;
    item_nxt = item_r;
    spare_valid_nxt = spare_valid_r;
    spare_kind_nxt = spare_kind_r;
    spare_unit_nxt = spare_unit_r;

    job_valid = 1'b0;
    job_beat = '0;
    job_last = '0;
    job_use_open = 1'b0;
    job_keep_open = 1'b0;
    alloc_now = 1'b0;
    alloc_class = stage_class(i_stage, CLASS_LINE);
    take_unit = '0;
    created_push = 1'b0;
    unlinked_push = 1'b0;
    unlinked_push_class = stage_class(i_stage, format_kind(i_old.node.format));
    unlinked_push_unit = pointer_unit(i_bases, i_old.node);

    // lines leaving the builder
    if (line_take && i_line_last) begin
      line_done_nxt = 1'b1;
      line_rebuild_nxt = line_rebuild_r || i_line_rebuild;
    end

    case (state_r)
      // unlink the old node, then rebuild or copy it
      ST_IDLE: begin
        if (i_start) begin
          rebuild_nxt = i_force_rebuild || !i_old.present;
          copy_bad_nxt = 1'b0;
          new_held_nxt = 1'b0;
          new_run_valid_nxt = '0;
          new_run_leaf_nxt = '0;
          old_run_valid_nxt = '0;
          old_fence_error_nxt = 1'b0;
          empty_nxt = 1'b0;
          node_nxt = '0;
          item_nxt = '0;
          state_nxt = i_old.present ? ST_LV_OLD : ST_RB_WARM;
        end
      end
      ST_LV_OLD: begin
        if (i_ancestor_ready) state_nxt = ST_LV_OLD_WAIT;
      end
      ST_LV_OLD_WAIT: begin
        if (i_ancestor_rsp_valid) begin
          buffer_nxt = i_ancestor_rsp_data;
          buffer_error_nxt = i_ancestor_rsp_error;
          if (old_fence) begin
            // run lines of a damaged fence line are unknown, so they stay allocated
            old_fence_error_nxt = (i_ancestor_rsp_error != '0);
            if (i_ancestor_rsp_error != '0) rebuild_nxt = 1'b1;
            for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
              old_run_nxt[j] = response_fence.entry[j].line;
              old_run_valid_nxt[j] = response_fence.entry[j].valid && (i_ancestor_rsp_error == '0);
            end
          end
          item_nxt  = '0;
          state_nxt = ST_LV_UNLINK;
        end
      end
      ST_LV_UNLINK: begin
        if (item_r == '0) begin
          unlinked_push = 1'b1;
        end else if (item_run_valid) begin
          unlinked_push = 1'b1;
          unlinked_push_class = stage_class(i_stage, run_leaf_backed(i_bases, old_run_r[item_run]) ?
                                            CLASS_LEAF_LINE : CLASS_LINE);
          unlinked_push_unit = run_unit(i_bases, old_run_r[item_run]);
        end
        item_nxt = item_r + 1'b1;
        if (!old_fence || (item_r == ITEM_W'(ENTRIES_PER_LINE))) begin
          item_nxt  = '0;
          state_nxt = rebuild_r ? ST_RB_WARM : ST_CP_GRANT;
        end
      end

      // rebuild from the record
      ST_RB_WARM: begin
        job_valid = 1'b1;
        job_beat = '0;
        job_last = STREAM_LAST_BEAT;
        job_keep_open = 1'b1;
        state_nxt = ST_RB_WARM_WAIT;
      end
      ST_RB_WARM_WAIT: begin
        if (i_job_done) begin
          if (i_job_failed) begin
            status_nxt = STATUS_HOST_MEMORY;
            state_nxt  = ST_LV_SPARE;
          end else begin
            builder_hold_nxt = 1'b1;
            state_nxt = ST_RB_GRANT;
          end
        end
      end
      ST_RB_GRANT: begin
        line_done_nxt = 1'b0;
        line_rebuild_nxt = 1'b0;
        any_present_nxt = 1'b0;
        if (i_builder_grant) state_nxt = ST_RB_STREAM;
      end
      ST_RB_STREAM: begin
        job_valid = 1'b1;
        job_beat = '0;
        job_last = STREAM_LAST_BEAT;
        job_use_open = 1'b1;
        state_nxt = ST_RB_STREAM_WAIT;
      end
      ST_RB_STREAM_WAIT: begin
        if (stream_any) any_present_nxt = 1'b1;
        if (i_job_done) begin
          if (i_job_failed) begin
            builder_hold_nxt = 1'b0;
            status_nxt = STATUS_HOST_MEMORY;
            state_nxt = ST_LV_SPARE;
          end else begin
            state_nxt = ST_RB_START;
          end
        end
      end
      ST_RB_START: begin
        if (i_start_ready) state_nxt = ST_RB_RESULT;
      end
      ST_RB_RESULT: begin
        if (i_result_valid) begin
          new_format_nxt = i_result_format;
          new_runs_nxt   = (i_result_format == FORMAT_FENCE) ? i_result_run_lines : '0;
          new_leaf_nxt   = i_result_leaf_lines;
          if (!result_discard) begin
            item_nxt  = '0;
            state_nxt = ST_RB_ALLOC;
          end else if (i_emit_ready) begin
            builder_hold_nxt = 1'b0;
            if (result_retry) begin
              state_nxt = ST_RB_WARM;
            end else if (i_result_capacity && any_present_r) begin
              status_nxt = STATUS_CAPACITY;
              state_nxt  = ST_LV_SPARE;
            end else begin
              empty_nxt = 1'b1;
              node_nxt  = '0;
              state_nxt = ST_LV_SPARE;
            end
          end
        end
      end
      ST_RB_ALLOC: begin
        alloc_class = stage_class(i_stage, 32'(need_kind));
        take_unit = spare_any ? spare_unit_r[spare_pick] : i_unit[alloc_class];
        if (RUN_COUNT_W'(item_r) > new_runs_r) begin
          item_nxt  = '0;
          state_nxt = ST_RB_EMIT;
        end else if (spare_any || i_unit_valid[alloc_class]) begin
          alloc_now = !spare_any;
          if (spare_any) spare_valid_nxt[spare_pick] = 1'b0;
          if (item_r == '0) begin
            new_held_nxt = 1'b1;
            node_nxt = unit_pointer(i_bases, new_format_r, take_unit);
          end else begin
            new_run_nxt[item_run] = run_line(i_bases, new_leaf_r[item_run], take_unit);
            new_run_valid_nxt[item_run] = 1'b1;
            new_run_leaf_nxt[item_run] = new_leaf_r[item_run];
          end
          item_nxt = item_r + 1'b1;
        end
      end
      ST_RB_EMIT: begin
        if (i_emit_ready) state_nxt = ST_LINES;
      end

      // copy from node memory with one pointer replaced
      ST_CP_GRANT: begin
        builder_hold_nxt = 1'b1;
        line_done_nxt = 1'b0;
        line_rebuild_nxt = 1'b0;
        new_format_nxt = i_old.node.format;
        if (builder_hold_r && i_builder_grant) begin
          item_nxt  = '0;
          state_nxt = ST_CP_ALLOC;
        end
      end
      ST_CP_ALLOC: begin
        if ((item_r != '0) && (!old_fence || (item_r > ITEM_W'(ENTRIES_PER_LINE)))) begin
          item_nxt  = '0;
          state_nxt = ST_CP_FEED;
        end else if (item_r == '0) begin
          alloc_class = stage_class(i_stage, format_kind(new_format_r));
          if (i_unit_valid[alloc_class]) begin
            alloc_now = 1'b1;
            new_held_nxt = 1'b1;
            node_nxt = unit_pointer(i_bases, new_format_r, i_unit[alloc_class]);
            item_nxt = item_r + 1'b1;
          end
        end else if (item_run_valid) begin
          alloc_class = stage_class(i_stage, old_run_leaf ? CLASS_LEAF_LINE : CLASS_LINE);
          if (i_unit_valid[alloc_class]) begin
            alloc_now = 1'b1;
            new_run_nxt[item_run] = run_line(i_bases, old_run_leaf, i_unit[alloc_class]);
            new_run_valid_nxt[item_run] = 1'b1;
            new_run_leaf_nxt[item_run] = old_run_leaf;
            item_nxt = item_r + 1'b1;
          end
        end else begin
          item_nxt = item_r + 1'b1;
        end
      end
      ST_CP_FEED: begin
        if (i_copy_ready) begin
          // the last run line of the node carries its leaf line too
          if ((item_r != '0) && old_run_leaf) begin
            state_nxt = ST_CP_LEAF;
          end else if (o_copy_last) begin
            state_nxt = ST_LINES;
          end else begin
            item_nxt  = item_r + 1'b1;
            state_nxt = ST_CP_READ;
          end
        end
      end
      ST_CP_READ: begin
        if (i_ancestor_ready) state_nxt = ST_CP_READ_WAIT;
      end
      ST_CP_READ_WAIT: begin
        if (i_ancestor_rsp_valid) begin
          buffer_nxt = i_ancestor_rsp_data;
          buffer_error_nxt = i_ancestor_rsp_error;
          state_nxt = ST_CP_FEED;
        end
      end
      ST_CP_LEAF: begin
        if (i_ancestor_ready) state_nxt = ST_CP_LEAF_WAIT;
      end
      ST_CP_LEAF_WAIT: begin
        if (i_ancestor_rsp_valid) begin
          buffer_nxt = i_ancestor_rsp_data;
          if (i_ancestor_rsp_error != '0) copy_bad_nxt = 1'b1;
          state_nxt = ST_CP_LEAF_WRITE;
        end
      end
      ST_CP_LEAF_WRITE: begin
        if (leaf_write && i_node_ready) begin
          if (!run_more) begin
            state_nxt = ST_LINES;
          end else begin
            item_nxt  = item_r + 1'b1;
            state_nxt = ST_CP_READ;
          end
        end
      end

      // the node's last line has gone to the scheduler
      ST_LINES: begin
        if (spare_free && i_free_ready) spare_valid_nxt[free_pick] = 1'b0;
        if (line_done_r && (spare_valid_r == '0)) begin
          builder_hold_nxt = 1'b0;
          item_nxt = '0;
          if (line_rebuild_r || copy_bad_r) state_nxt = ST_LV_UNDO;
          else state_nxt = ST_LV_COMMIT;
        end
      end

      // a node that must be built again from its record hands its units to the rebuild
      ST_LV_UNDO: begin
        spare_valid_nxt[item_r] = item_present;
        spare_kind_nxt[item_r] = item_kind;
        spare_unit_nxt[item_r] = item_unit;
        item_nxt = item_r + 1'b1;
        if (item_r == ITEM_W'(ENTRIES_PER_LINE)) begin
          item_nxt = '0;
          new_held_nxt = 1'b0;
          new_run_valid_nxt = '0;
          rebuild_nxt = 1'b1;
          state_nxt = ST_RB_WARM;
        end
      end
      ST_LV_SPARE: begin
        if (spare_free && i_free_ready) spare_valid_nxt[free_pick] = 1'b0;
        if (spare_valid_r == '0) state_nxt = ST_DONE;
      end
      ST_LV_COMMIT: begin
        created_push = item_present;
        item_nxt = item_r + 1'b1;
        if (item_r == ITEM_W'(ENTRIES_PER_LINE)) begin
          item_nxt  = '0;
          state_nxt = ST_DONE;
        end
      end

      ST_DONE: state_nxt = ST_IDLE;

      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      status_r <= STATUS_OK;
      builder_hold_r <= 1'b0;
      item_r <= '0;
      line_done_r <= 1'b0;
      line_rebuild_r <= 1'b0;
      spare_valid_r <= '0;
    end else begin
      state_r <= state_nxt;
      status_r <= (state_r == ST_IDLE) ? STATUS_OK : status_nxt;
      builder_hold_r <= builder_hold_nxt;
      item_r <= item_nxt;
      line_done_r <= line_done_nxt;
      line_rebuild_r <= line_rebuild_nxt;
      spare_valid_r <= spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    node_r <= node_nxt;
    empty_r <= empty_nxt;
    rebuild_r <= rebuild_nxt;
    copy_bad_r <= copy_bad_nxt;
    any_present_r <= any_present_nxt;
    buffer_r <= buffer_nxt;
    buffer_error_r <= buffer_error_nxt;
    old_run_r <= old_run_nxt;
    old_run_valid_r <= old_run_valid_nxt;
    old_fence_error_r <= old_fence_error_nxt;
    new_run_r <= new_run_nxt;
    new_run_valid_r <= new_run_valid_nxt;
    new_run_leaf_r <= new_run_leaf_nxt;
    new_held_r <= new_held_nxt;
    new_format_r <= new_format_nxt;
    new_runs_r <= new_runs_nxt;
    new_leaf_r <= new_leaf_nxt;
    spare_kind_r <= spare_kind_nxt;
    spare_unit_r <= spare_unit_nxt;
  end

  // outputs
  assign o_done = (state_r == ST_DONE);
  assign o_status = status_r;
  assign o_empty = empty_r;
  assign o_node = node_r;
  assign o_job_valid = job_valid;
  assign o_job_beat = job_beat;
  assign o_job_last = job_last;
  assign o_job_use_open = job_use_open;
  assign o_job_keep_open = job_keep_open;
  assign o_alloc_valid = alloc_now;
  assign o_alloc_class = alloc_class;
  assign o_created_push = created_push;
  assign o_created_class = item_class;
  assign o_created_unit = item_unit;
  assign o_unlinked_push = unlinked_push;
  assign o_unlinked_class = unlinked_push_class;
  assign o_unlinked_unit = unlinked_push_unit;
  assign o_builder_request = builder_hold_r;

  // assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));

  a_load_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_position_valid || o_child_valid || o_clear) |-> i_builder_grant && i_load_ready);

  a_builder_use_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_start_valid || o_emit_valid || o_copy_valid) |-> i_builder_grant);

  a_alloc_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_now |-> i_builder_grant && i_unit_valid[alloc_class]);

  a_lines_only_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_node_valid |-> builder_hold_r && i_builder_grant);

  a_builder_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !builder_hold_r);

  a_spares_empty_before_undo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_LV_UNDO) && (item_r == '0) |-> (spare_valid_r == '0));

  a_spares_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (spare_valid_r == '0));

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      {o_free_class, o_free_unit}
  ));
`endif

endmodule
