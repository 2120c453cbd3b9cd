module kl_change_level_sequence
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    localparam int unsigned QUARTERS = 4,
    localparam int unsigned ITEMS = ENTRIES_PER_LINE + 1,
    localparam int unsigned ITEM_W = $clog2(ITEMS),
    localparam int unsigned KIND_W = $clog2(STAGE_CLASSES),
    localparam int unsigned RUN_COUNT_W = $clog2(ENTRIES_PER_LINE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // one node of the change, from its context
    input  logic                                             i_start,
    input  logic                                             i_abort,
    input  logic          [         LEVEL_W-1:0]             i_stage,
    input  logic          [          LINE_W-1:0]             i_leaf_lines,
    input  logic          [     STRIDE_BITS-1:0]             i_address,
    input  node_word_t                                       i_old,
    input  logic                                             i_force_rebuild,
    input  stage_counts_t                                    i_budget,
    output logic                                             o_short,
    output stage_counts_t                                    o_shortfall,
    input  node_ptr_t                                        i_child,
    output logic                                             o_done,
    output status_e                                          o_status,
    output logic                                             o_empty,
    output node_ptr_t                                        o_node,
    output logic          [ENTRIES_PER_LINE-1:0][LINE_W-1:0] o_new_run,
    output logic          [     RUN_COUNT_W-1:0]             o_leak_count,

    // rebuild from the record
    output logic                      o_rebuild_start,
    output node_format_e              o_format,
    input  logic                      i_rebuild_done,
    input  logic                      i_rebuild_lines,
    input  logic                      i_rebuild_fail,
    input  status_e                   i_rebuild_status,
    input  logic                      i_rebuild_empty,
    input  logic                      i_hold_set,
    input  logic                      i_hold_clear,
    input  logic                      i_lines_clear,
    input  logic                      i_format_valid,
    input  node_format_e              i_format,
    input  logic                      i_node_valid,
    input  node_ptr_t                 i_node,
    input  logic                      i_run_valid,
    input  logic         [       3:0] i_run_index,
    input  logic         [LINE_W-1:0] i_run_line,
    input  logic                      i_run_leaf,
    output logic                      o_spare_write,
    output logic         [ITEM_W-1:0] o_spare_item,
    output logic                      o_spare_present,
    output logic         [KIND_W-1:0] o_spare_kind,
    output logic         [UNIT_W-1:0] o_spare_unit,
    output logic                      o_spare_drain,
    input  logic                      i_spare_empty,

    // allocation and unit lists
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

    // cluster builder and its copy path, driven while granted
    output logic                           o_builder_request,
    input  logic                           i_builder_grant,
    output logic                           o_copy_request,
    input  logic                           i_copy_grant,
    output logic                           o_alloc_request,
    output logic                           o_copy_valid,
    input  logic                           i_copy_ready,
    output logic                           o_copy_last,
    output logic                           o_copy_fence,
    output node_format_e                   o_copy_format,
    output logic         [            1:0] o_copy_source_quarter,
    output logic         [            1:0] o_copy_target_quarter,
    output logic         [STRIDE_BITS-1:0] o_copy_address,
    output node_ptr_t                      o_copy_child,
    output logic         [     LINE_W-1:0] o_copy_line,
    output logic         [ RUN_LINE_W-1:0] o_copy_data,
    output logic         [   QUARTERS-1:0] o_copy_rerror,
    input  logic                           i_line_valid,
    output logic                           o_line_ready,
    input  logic                           i_line_fence,
    input  logic                           i_line_leaf,
    input  logic         [     LINE_W-1:0] i_line_number,
    input  logic         [ RUN_LINE_W-1:0] i_line_data,
    input  logic         [   QUARTERS-1:0] i_line_wmask,
    input  logic                           i_line_last,
    input  logic                           i_line_rebuild,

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

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LV_OLD,
    ST_LV_OLD_WAIT,
    ST_LV_UNLINK,
    ST_REBUILD,
    ST_CP_BUDGET,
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
  logic copy_path_r;
  logic copy_path_nxt;
  logic rebuild_r;
  logic rebuild_nxt;
  logic copy_bad_r;
  logic copy_bad_nxt;
  logic line_done_r;
  logic line_done_nxt;
  logic line_rebuild_r;
  logic line_rebuild_nxt;
  logic [RUN_LINE_W-1:0] buffer_r;
  logic [RUN_LINE_W-1:0] buffer_nxt;
  logic [QUARTERS-1:0] buffer_error_r;
  logic [QUARTERS-1:0] buffer_error_nxt;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] old_run_r;
  logic [ENTRIES_PER_LINE-1:0][LINE_W-1:0] old_run_nxt;
  logic [ENTRIES_PER_LINE-1:0] old_run_valid_r;
  logic [ENTRIES_PER_LINE-1:0] old_run_valid_nxt;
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
  logic [ITEM_W-1:0] item_r;
  logic [ITEM_W-1:0] item_nxt;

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
  assign old_run_leaf = run_leaf_backed(i_leaf_lines, old_run_r[item_run]);
  assign response_fence = walk_fence_line_t'(i_ancestor_rsp_data);

  // the spare bits of a fence line
  logic unused_fence;

  assign unused_fence = ^{response_fence.reserved, response_fence.header, i_old.reserved};

  // fence entries that lie in words read uncorrectable
  function automatic logic [QUARTERS-1:0] entry_words(int unsigned entry);
    logic [QUARTERS-1:0] words;
    words = '0;
    words[(entry*WALK_FENCE_ENTRY_W)/FENCE_QUARTER_W] = 1'b1;
    words[(entry*WALK_FENCE_ENTRY_W+WALK_FENCE_ENTRY_W-1)/FENCE_QUARTER_W] = 1'b1;
    return words;
  endfunction

  logic [ENTRIES_PER_LINE-1:0] fence_clean;
  logic [ENTRIES_PER_LINE-1:0] fence_lost;
  logic [RUN_COUNT_W-1:0] lost_count;

  // Run lines fill the entries from entry 0, so an entry after a clean unused one is unused too.
  // Every other entry in a damaged word may name a run line that is not known any more.
  always_comb begin
    logic unused_before;
    unused_before = 1'b0;
    lost_count = '0;
    for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
      fence_clean[j] = (i_ancestor_rsp_error & entry_words(j)) == '0;
      fence_lost[j]  = !fence_clean[j] && !unused_before;
      if (fence_clean[j] && !response_fence.entry[j].valid) unused_before = 1'b1;
      lost_count = lost_count + RUN_COUNT_W'(fence_lost[j]);
    end
  end

  logic [RUN_COUNT_W-1:0] leak_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leak_count_r <= '0;
    end else begin
      leak_count_r <= '0;
      if ((state_r == ST_LV_OLD_WAIT) && i_ancestor_rsp_valid && old_fence) begin
        leak_count_r <= lost_count;
      end
    end
  end

  assign o_leak_count = leak_count_r;

  // A copy takes a unit of the old node's class and one run line of each old run line's kind. It
  // waits for its budget before it asks for the copy path. The count is registered, and the old
  // fence line is read at least a cycle before the check.
  stage_counts_t copy_need;
  stage_counts_t copy_need_r;
  stage_counts_t copy_shortfall;
  logic copy_short;

  always_comb begin
    logic [ENTRIES_PER_LINE-1:0] leaf;
    for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
      leaf[j] = run_leaf_backed(i_leaf_lines, old_run_r[j]);
    end
    copy_need = node_units(i_old.node.format, old_run_valid_r, leaf);
  end

  always_ff @(posedge i_clk) begin
    copy_need_r <= copy_need;
  end

  assign copy_shortfall = shortfall(copy_need_r, i_budget);
  assign copy_short = (copy_shortfall != '0);
  assign o_short = (state_r == ST_CP_BUDGET) && copy_short;
  assign o_shortfall = copy_shortfall;

  // units of the node built here, node first
  logic [KIND_W-1:0] item_kind;
  logic [CLASS_W-1:0] item_class;
  logic [UNIT_W-1:0] item_unit;
  logic item_present;

  always_comb begin
    if (item_r == '0) begin
      item_kind = KIND_W'(format_kind(new_format_r));
      item_unit = node_unit(node_r);
      item_present = new_held_r;
    end else begin
      item_kind = KIND_W'(new_run_leaf_r[item_run] ? CLASS_LEAF_LINE : CLASS_LINE);
      item_unit = line_unit(new_run_r[item_run]);
      item_present = new_run_valid_r[item_run];
    end
  end

  assign item_class = stage_class(i_stage, 32'(item_kind));

  // an undone node hands its units to the rebuild as spares
  assign o_spare_write = (state_r == ST_LV_UNDO);
  assign o_spare_item = item_r;
  assign o_spare_present = item_present;
  assign o_spare_kind = item_kind;
  assign o_spare_unit = item_unit;
  assign o_spare_drain = (state_r == ST_LINES) || (state_r == ST_LV_SPARE);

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

  // a copy holds the copy path and a rebuild the builder
  logic granted;

  assign granted = builder_hold_r && (copy_path_r ? i_copy_grant : i_builder_grant);

  // node port: builder lines first, then leaf-line copies
  logic leaf_write;
  logic line_take;

  assign leaf_write = (state_r == ST_CP_LEAF_WRITE) && !i_line_valid;
  assign line_take = granted && i_line_valid && i_node_ready;
  assign o_line_ready = granted && i_node_ready;
  assign o_node_valid = granted && (i_line_valid || leaf_write);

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

  // state machine
  logic alloc_now;
  logic [CLASS_W-1:0] alloc_class;
  logic created_push;
  logic unlinked_push;
  logic [CLASS_W-1:0] unlinked_push_class;
  logic [UNIT_W-1:0] unlinked_push_unit;

  always_comb begin
    state_nxt = state_r;
    status_nxt = status_r;
    node_nxt = node_r;
    empty_nxt = empty_r;
    builder_hold_nxt = builder_hold_r;
    copy_path_nxt = copy_path_r;
    rebuild_nxt = rebuild_r;
    copy_bad_nxt = copy_bad_r;
    line_done_nxt = line_done_r;
    line_rebuild_nxt = line_rebuild_r;
    buffer_nxt = buffer_r;
    buffer_error_nxt = buffer_error_r;
    old_run_nxt = old_run_r;
    old_run_valid_nxt = old_run_valid_r;
    new_run_nxt = new_run_r;
    new_run_valid_nxt = new_run_valid_r;
    new_run_leaf_nxt = new_run_leaf_r;
    new_held_nxt = new_held_r;
    new_format_nxt = new_format_r;
    item_nxt = item_r;

    alloc_now = 1'b0;
    alloc_class = stage_class(i_stage, CLASS_LINE);
    created_push = 1'b0;
    unlinked_push = 1'b0;
    unlinked_push_class = stage_class(i_stage, format_kind(i_old.node.format));
    unlinked_push_unit = node_unit(i_old.node);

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
          empty_nxt = 1'b0;
          node_nxt = '0;
          item_nxt = '0;
          state_nxt = i_old.present ? ST_LV_OLD : ST_REBUILD;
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
            // a damaged fence line is not copied, and only its clean entries are unlinked
            if (i_ancestor_rsp_error != '0) rebuild_nxt = 1'b1;
            for (int unsigned j = 0; j < ENTRIES_PER_LINE; j++) begin
              old_run_nxt[j] = response_fence.entry[j].line;
              old_run_valid_nxt[j] = response_fence.entry[j].valid && fence_clean[j];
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
          unlinked_push_class = stage_class(
            i_stage,
            run_leaf_backed(
              i_leaf_lines, old_run_r[item_run]) ? CLASS_LEAF_LINE : CLASS_LINE
          );
          unlinked_push_unit = line_unit(old_run_r[item_run]);
        end
        item_nxt = item_r + 1'b1;
        if (!old_fence || (item_r == ITEM_W'(ENTRIES_PER_LINE))) begin
          item_nxt  = '0;
          state_nxt = rebuild_r ? ST_REBUILD : ST_CP_BUDGET;
        end
      end

      // rebuild from the record, with its updates of the node
      ST_REBUILD: begin
        if (i_lines_clear) begin
          line_done_nxt = 1'b0;
          line_rebuild_nxt = 1'b0;
        end
        if (i_hold_set) begin
          builder_hold_nxt = 1'b1;
          copy_path_nxt = 1'b0;
        end
        if (i_hold_clear) builder_hold_nxt = 1'b0;
        if (i_format_valid) new_format_nxt = i_format;
        if (i_node_valid) begin
          new_held_nxt = 1'b1;
          node_nxt = i_node;
        end
        if (i_run_valid) begin
          new_run_nxt[i_run_index] = i_run_line;
          new_run_valid_nxt[i_run_index] = 1'b1;
          new_run_leaf_nxt[i_run_index] = i_run_leaf;
        end
        if (i_rebuild_done) begin
          if (i_rebuild_fail) status_nxt = i_rebuild_status;
          if (i_rebuild_empty) begin
            empty_nxt = 1'b1;
            node_nxt  = '0;
          end
          state_nxt = i_rebuild_lines ? ST_LINES : ST_LV_SPARE;
        end
      end

      // copy from node memory with one pointer replaced
      // a parked copy holds nothing yet, so an abort ends it at once
      ST_CP_BUDGET: begin
        if (i_abort) begin
          status_nxt = STATUS_RETRY;
          state_nxt  = ST_DONE;
        end else if (!copy_short) begin
          state_nxt = ST_CP_GRANT;
        end
      end
      ST_CP_GRANT: begin
        builder_hold_nxt = 1'b1;
        copy_path_nxt = 1'b1;
        line_done_nxt = 1'b0;
        line_rebuild_nxt = 1'b0;
        new_format_nxt = i_old.node.format;
        if (granted) begin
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
            node_nxt = unit_node(new_format_r, i_unit[alloc_class]);
            item_nxt = item_r + 1'b1;
          end
        end else if (item_run_valid) begin
          alloc_class = stage_class(i_stage, old_run_leaf ? CLASS_LEAF_LINE : CLASS_LINE);
          if (i_unit_valid[alloc_class]) begin
            alloc_now = 1'b1;
            new_run_nxt[item_run] = unit_line(i_unit[alloc_class]);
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
        if (line_done_r && i_spare_empty) begin
          builder_hold_nxt = 1'b0;
          item_nxt = '0;
          if (line_rebuild_r || copy_bad_r) state_nxt = ST_LV_UNDO;
          else state_nxt = ST_LV_COMMIT;
        end
      end

      // a node that must be built again from its record hands its units to the rebuild
      ST_LV_UNDO: begin
        item_nxt = item_r + 1'b1;
        if (item_r == ITEM_W'(ENTRIES_PER_LINE)) begin
          item_nxt = '0;
          new_held_nxt = 1'b0;
          new_run_valid_nxt = '0;
          rebuild_nxt = 1'b1;
          copy_bad_nxt = 1'b0;
          state_nxt = ST_REBUILD;
        end
      end
      ST_LV_SPARE: begin
        if (i_spare_empty) state_nxt = ST_DONE;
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
      copy_path_r <= 1'b0;
      item_r <= '0;
      line_done_r <= 1'b0;
      line_rebuild_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      status_r <= (state_r == ST_IDLE) ? STATUS_OK : status_nxt;
      builder_hold_r <= builder_hold_nxt;
      copy_path_r <= copy_path_nxt;
      item_r <= item_nxt;
      line_done_r <= line_done_nxt;
      line_rebuild_r <= line_rebuild_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    node_r <= node_nxt;
    empty_r <= empty_nxt;
    rebuild_r <= rebuild_nxt;
    copy_bad_r <= copy_bad_nxt;
    buffer_r <= buffer_nxt;
    buffer_error_r <= buffer_error_nxt;
    old_run_r <= old_run_nxt;
    old_run_valid_r <= old_run_valid_nxt;
    new_run_r <= new_run_nxt;
    new_run_valid_r <= new_run_valid_nxt;
    new_run_leaf_r <= new_run_leaf_nxt;
    new_held_r <= new_held_nxt;
    new_format_r <= new_format_nxt;
  end

  // outputs
  assign o_done = (state_r == ST_DONE);
  assign o_status = status_r;
  assign o_empty = empty_r;
  assign o_node = node_r;
  assign o_new_run = new_run_r;
  assign o_format = new_format_r;
  assign o_rebuild_start = (state_nxt == ST_REBUILD) && (state_r != ST_REBUILD);
  assign o_alloc_valid = alloc_now;
  assign o_alloc_class = alloc_class;
  assign o_created_push = created_push;
  assign o_created_class = item_class;
  assign o_created_unit = item_unit;
  assign o_unlinked_push = unlinked_push;
  assign o_unlinked_class = unlinked_push_class;
  assign o_unlinked_unit = unlinked_push_unit;
  assign o_builder_request = builder_hold_r && !copy_path_r;
  assign o_copy_request = builder_hold_r && copy_path_r;
  assign o_alloc_request = (state_r == ST_CP_ALLOC);

  // assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));

  a_parked_copy_holds_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_CP_BUDGET) |-> !builder_hold_r);

  a_copy_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_copy_valid |-> copy_path_r && i_copy_grant);

  a_alloc_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_now |-> copy_path_r && i_copy_grant && i_unit_valid[alloc_class]);

  a_lines_only_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_node_valid |-> granted);

  a_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_builder_request && i_copy_grant) && !(o_copy_request && i_builder_grant));

  a_builder_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !builder_hold_r);

  a_rebuild_updates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rebuild_done || i_node_valid || i_run_valid || i_hold_set) |-> (state_r == ST_REBUILD));

  a_spares_empty_before_undo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_LV_UNDO) && (item_r == '0) |-> i_spare_empty);

  a_spares_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> i_spare_empty);
`endif

endmodule
