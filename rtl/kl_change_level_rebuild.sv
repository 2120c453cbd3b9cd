module kl_change_level_rebuild
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    localparam int unsigned RUN_COUNT_W = $clog2(ENTRIES_PER_LINE + 1),
    localparam int unsigned ITEMS = ENTRIES_PER_LINE + 1,
    localparam int unsigned ITEM_W = $clog2(ITEMS),
    localparam int unsigned KIND_W = $clog2(STAGE_CLASSES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // node of the level
    input  logic                             i_start,
    input  logic                             i_abort,
    input  logic                             i_record_new,
    input  logic           [    LEVEL_W-1:0] i_stage,
    input  logic           [STRIDE_BITS-1:0] i_address,
    input  logic                             i_child_replace,
    input  logic                             i_child_present,
    input  node_ptr_t                        i_child,
    input  logic                             i_position_replace,
    input  logic           [            8:0] i_position,
    input  position_word_t                   i_position_word,
    input  logic                             i_header_valid,
    input  result_t                          i_header_result,
    input  node_format_e                     i_format,
    input  stage_counts_t                    i_budget,
    output logic                             o_short,
    output stage_counts_t                    o_shortfall,
    output logic                             o_done,
    output logic                             o_lines,
    output logic                             o_fail,
    output status_e                          o_status,
    output logic                             o_empty,

    // updates of the node being built
    output logic                      o_hold_set,
    output logic                      o_hold_clear,
    output logic                      o_lines_clear,
    output logic                      o_format_valid,
    output node_format_e              o_format,
    output logic                      o_node_valid,
    output node_ptr_t                 o_node,
    output logic                      o_run_valid,
    output logic         [       3:0] o_run_index,
    output logic         [LINE_W-1:0] o_run_line,
    output logic                      o_run_leaf,

    // spares handed over by an undone node
    input  logic              i_spare_write,
    input  logic [ITEM_W-1:0] i_spare_item,
    input  logic              i_spare_present,
    input  logic [KIND_W-1:0] i_spare_kind,
    input  logic [UNIT_W-1:0] i_spare_unit,
    input  logic              i_spare_drain,
    output logic              o_spare_empty,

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

    // allocation and immediate frees
    input  logic [NUM_CLASSES-1:0]             i_unit_valid,
    input  logic [NUM_CLASSES-1:0][UNIT_W-1:0] i_unit,
    output logic                               o_alloc_request,
    output logic                               o_alloc_valid,
    output logic [    CLASS_W-1:0]             o_alloc_class,
    output logic                               o_free_valid,
    input  logic                               i_free_ready,
    output logic [    CLASS_W-1:0]             o_free_class,
    output logic [     UNIT_W-1:0]             o_free_unit,

    // cluster builder, driven while granted
    input  logic                                i_builder_grant,
    output logic                                o_clear,
    output logic                                o_position_valid,
    output logic         [                 6:0] o_position_beat,
    output logic         [                 3:0] o_position_mask,
    output logic         [                 3:0] o_position_present,
    output result_t      [                 3:0] o_position_result,
    output logic                                o_child_valid,
    output logic         [                 5:0] o_child_beat,
    output logic         [                 3:0] o_child_mask,
    output logic         [                 3:0] o_child_present,
    output node_ptr_t    [                 3:0] o_child_node,
    output logic                                o_start_valid,
    input  logic                                i_start_ready,
    output logic                                o_start_header_valid,
    output result_t                             o_start_header_result,
    input  logic                                i_result_valid,
    input  node_format_e                        i_result_format,
    input  logic         [     RUN_COUNT_W-1:0] i_result_run_lines,
    input  logic                                i_result_capacity,
    input  logic                                i_result_error,
    input  logic         [ENTRIES_PER_LINE-1:0] i_result_leaf_lines,
    output logic                                o_emit_valid,
    input  logic                                i_emit_ready,
    output logic                                o_emit_discard
);

  localparam logic [BEAT_W-1:0] STREAM_LAST_BEAT = BEAT_W'(191);
  localparam logic [BEAT_W-1:0] POSITION_BEATS = BEAT_W'(128);
  localparam logic [BEAT_W-1:0] CHILD_NODE_BEAT = BEAT_W'(128);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WARM,
    ST_WARM_WAIT,
    ST_GRANT,
    ST_STREAM,
    ST_STREAM_WAIT,
    ST_FILL_POSITION,
    ST_FILL_CHILD,
    ST_START,
    ST_RESULT,
    ST_ALLOC,
    ST_EMIT,
    ST_CHECK,
    ST_DECIDE,
    ST_PARK
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic any_present_r;
  logic any_present_nxt;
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
  logic [3:0] item_run;
  stage_counts_t park_need_r;
  stage_counts_t park_need_nxt;
  logic park_r;
  logic park_nxt;

  assign item_run = 4'(item_r - 1'b1);

  // A node that must be built again keeps its units as spares, and the rebuild takes a spare of
  // the class it needs before it allocates, so one level never holds more than one node's units
  // of a class. The spares left over are freed at once.
  logic [KIND_W-1:0] need_kind;
  logic [CLASS_W-1:0] need_class;
  logic [ITEMS-1:0] spare_hit;
  logic spare_any;
  logic [ITEM_W-1:0] spare_pick;
  logic [ITEM_W-1:0] free_pick;
  logic [UNIT_W-1:0] take_unit;
  logic spare_free;

  always_comb begin
    if (item_r == '0) need_kind = KIND_W'(format_kind(i_format));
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
  assign need_class = stage_class(i_stage, 32'(need_kind));
  assign take_unit = spare_any ? spare_unit_r[spare_pick] : i_unit[need_class];
  assign spare_free = i_spare_drain && (spare_valid_r != '0);
  assign o_spare_empty = (spare_valid_r == '0);

  // immediate frees of the spares a rebuild did not take
  assign o_free_valid = spare_free;
  assign o_free_class = stage_class(i_stage, 32'(spare_kind_r[free_pick]));
  assign o_free_unit = spare_unit_r[free_pick];

  // A new record starts empty, so its load is the clear and the beats of the changed words, and
  // the record is not read.
  logic load_valid;
  logic [BEAT_W-1:0] load_beat;
  logic [BEAT_DATA_W-1:0] load_data;

  always_comb begin
    load_valid = (state_r == ST_STREAM_WAIT) && i_beat_valid;
    load_beat  = i_beat;
    load_data  = i_beat_data;
    if (state_r == ST_FILL_POSITION) begin
      load_valid = i_position_replace;
      load_beat  = BEAT_W'(i_position >> 2);
      load_data  = '0;
    end else if (state_r == ST_FILL_CHILD) begin
      load_valid = i_child_replace;
      load_beat  = CHILD_NODE_BEAT + BEAT_W'(i_address >> 2);
      load_data  = '0;
    end
  end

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
    stream_position = load_valid && (load_beat < POSITION_BEATS);
    stream_child = load_valid && (load_beat >= POSITION_BEATS);
    stream_mask = (load_beat == '0) ? 4'b1100 : 4'b1111;
    for (int unsigned k = 0; k < 4; k++) begin
      position = position_word_t'(beat_word(load_data, 2'(k)));
      child = node_word_t'(beat_word(load_data, 2'(k)));
      if (i_position_replace && (load_beat == BEAT_W'(i_position >> 2)) &&
          (i_position[1:0] == 2'(k))) begin
        position = i_position_word;
      end
      if (i_child_replace && (load_beat == CHILD_NODE_BEAT + BEAT_W'(i_address >> 2)) &&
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

  assign o_clear = (state_r == ST_STREAM);
  assign o_position_valid = stream_position;
  assign o_position_beat = 7'(load_beat);
  assign o_position_mask = stream_mask;
  assign o_position_present = stream_present;
  assign o_position_result = stream_result;
  assign o_child_valid = stream_child;
  assign o_child_beat = 6'(load_beat - CHILD_NODE_BEAT);
  assign o_child_mask = '1;
  assign o_child_present = stream_present;
  assign o_child_node = stream_node;

  assign o_start_valid = (state_r == ST_START);
  assign o_start_header_valid = i_header_valid;
  assign o_start_header_result = i_header_result;

  // Units the new node takes, less the spares of its kinds, are counted in the result cycle and
  // checked against the budget in the next two. A node that its budget does not cover is dropped
  // and the builder released, and the rebuild starts again from the warm read once the change has
  // reserved the rest. Spares settle long before a result, so they are counted over two cycles,
  // in two halves first.
  localparam int unsigned SPARE_HALF = ITEMS / 2;

  stage_counts_t result_taken;
  stage_counts_t result_taken_r;
  stage_counts_t result_taken_nxt;
  stage_counts_t [1:0] spare_half;
  stage_counts_t [1:0] spare_half_r;
  stage_counts_t spare_count_r;

  always_comb begin
    logic [ENTRIES_PER_LINE-1:0] runs;
    for (int unsigned r = 0; r < ENTRIES_PER_LINE; r++) begin
      runs[r] = (i_result_format == FORMAT_FENCE) && (RUN_COUNT_W'(r) < i_result_run_lines);
    end
    result_taken = node_units(i_result_format, runs, i_result_leaf_lines);
  end

  always_comb begin
    spare_half = '0;
    for (int unsigned p = 0; p < ITEMS; p++) begin
      if (spare_valid_r[p]) begin
        spare_half[p >= SPARE_HALF][spare_kind_r[p]] =
            spare_half[p >= SPARE_HALF][spare_kind_r[p]] + 1'b1;
      end
    end
  end

  assign o_short = (state_r == ST_PARK) && (shortfall(park_need_r, i_budget) != '0);
  assign o_shortfall = shortfall(park_need_r, i_budget);

  // result verdict
  logic result_discard;
  logic result_retry;

  assign result_retry   = i_result_error;
  assign result_discard = i_result_error || i_result_capacity || !any_present_r;

  always_comb begin
    o_emit_valid   = 1'b0;
    o_emit_discard = 1'b0;
    if ((state_r == ST_RESULT) && i_result_valid && result_discard) begin
      o_emit_valid   = 1'b1;
      o_emit_discard = 1'b1;
    end
    if ((state_r == ST_DECIDE) && park_r) begin
      o_emit_valid   = 1'b1;
      o_emit_discard = 1'b1;
    end
    if (state_r == ST_EMIT) o_emit_valid = 1'b1;
  end

  // state machine
  always_comb begin
    state_nxt = state_r;
    any_present_nxt = any_present_r;
    new_runs_nxt = new_runs_r;
    new_leaf_nxt = new_leaf_r;
    item_nxt = item_r;
    spare_valid_nxt = spare_valid_r;
    spare_kind_nxt = spare_kind_r;
    spare_unit_nxt = spare_unit_r;
    park_need_nxt = park_need_r;
    park_nxt = park_r;
    result_taken_nxt = result_taken_r;

    o_done = 1'b0;
    o_lines = 1'b0;
    o_fail = 1'b0;
    o_status = STATUS_OK;
    o_empty = 1'b0;
    o_hold_set = 1'b0;
    o_hold_clear = 1'b0;
    o_lines_clear = 1'b0;
    o_format_valid = 1'b0;
    o_node_valid = 1'b0;
    o_run_valid = 1'b0;

    // the warm read keeps the slot open for the streamed read into the builder
    o_job_valid = !i_record_new && ((state_r == ST_WARM) || (state_r == ST_STREAM));
    o_job_beat = '0;
    o_job_last = STREAM_LAST_BEAT;
    o_job_use_open = (state_r == ST_STREAM);
    o_job_keep_open = (state_r == ST_WARM);
    o_alloc_valid = 1'b0;
    o_alloc_class = stage_class(i_stage, CLASS_LINE);

    case (state_r)
      ST_IDLE: begin
        if (i_start) state_nxt = ST_WARM;
      end
      ST_WARM: begin
        o_hold_set = i_record_new;
        state_nxt  = i_record_new ? ST_GRANT : ST_WARM_WAIT;
      end
      ST_WARM_WAIT: begin
        if (i_job_done) begin
          if (i_job_failed) begin
            o_done = 1'b1;
            o_fail = 1'b1;
            o_status = STATUS_HOST_MEMORY;
            state_nxt = ST_IDLE;
          end else begin
            o_hold_set = 1'b1;
            state_nxt  = ST_GRANT;
          end
        end
      end
      ST_GRANT: begin
        o_lines_clear   = 1'b1;
        any_present_nxt = 1'b0;
        if (i_builder_grant) state_nxt = ST_STREAM;
      end
      ST_STREAM: begin
        state_nxt = i_record_new ? ST_FILL_POSITION : ST_STREAM_WAIT;
      end
      ST_FILL_POSITION: begin
        if (stream_any) any_present_nxt = 1'b1;
        state_nxt = ST_FILL_CHILD;
      end
      ST_FILL_CHILD: begin
        if (stream_any) any_present_nxt = 1'b1;
        state_nxt = ST_START;
      end
      ST_STREAM_WAIT: begin
        if (stream_any) any_present_nxt = 1'b1;
        if (i_job_done) begin
          if (i_job_failed) begin
            o_hold_clear = 1'b1;
            o_done = 1'b1;
            o_fail = 1'b1;
            o_status = STATUS_HOST_MEMORY;
            state_nxt = ST_IDLE;
          end else begin
            state_nxt = ST_START;
          end
        end
      end
      ST_START: begin
        if (i_start_ready) state_nxt = ST_RESULT;
      end
      ST_RESULT: begin
        if (i_result_valid) begin
          o_format_valid = 1'b1;
          new_runs_nxt   = (i_result_format == FORMAT_FENCE) ? i_result_run_lines : '0;
          new_leaf_nxt   = i_result_leaf_lines;
          if (!result_discard) begin
            result_taken_nxt = result_taken;
            state_nxt = ST_CHECK;
          end else if (i_emit_ready) begin
            o_hold_clear = 1'b1;
            if (result_retry) begin
              state_nxt = ST_WARM;
            end else if (i_result_capacity && any_present_r) begin
              o_done = 1'b1;
              o_fail = 1'b1;
              o_status = STATUS_CAPACITY;
              state_nxt = ST_IDLE;
            end else begin
              o_done = 1'b1;
              o_empty = 1'b1;
              state_nxt = ST_IDLE;
            end
          end
        end
      end
      ST_CHECK: begin
        park_need_nxt = shortfall(result_taken_r, spare_count_r);
        park_nxt = (shortfall(shortfall(result_taken_r, spare_count_r), i_budget) != '0);
        state_nxt = ST_DECIDE;
      end
      ST_DECIDE: begin
        if (!park_r) begin
          item_nxt  = '0;
          state_nxt = ST_ALLOC;
        end else if (i_emit_ready) begin
          o_hold_clear = 1'b1;
          state_nxt = ST_PARK;
        end
      end
      ST_ALLOC: begin
        o_alloc_class = need_class;
        if (RUN_COUNT_W'(item_r) > new_runs_r) begin
          item_nxt  = '0;
          state_nxt = ST_EMIT;
        end else if (spare_any || i_unit_valid[need_class]) begin
          o_alloc_valid = !spare_any;
          if (spare_any) spare_valid_nxt[spare_pick] = 1'b0;
          if (item_r == '0) o_node_valid = 1'b1;
          else o_run_valid = 1'b1;
          item_nxt = item_r + 1'b1;
        end
      end
      ST_EMIT: begin
        if (i_emit_ready) begin
          o_done = 1'b1;
          o_lines = 1'b1;
          state_nxt = ST_IDLE;
        end
      end
      // an aborted rebuild leaves its spares to the level, which frees them
      ST_PARK: begin
        if (i_abort) begin
          o_done = 1'b1;
          o_fail = 1'b1;
          o_status = STATUS_RETRY;
          state_nxt = ST_IDLE;
        end else if (!o_short) begin
          state_nxt = ST_WARM;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase

    // spares come in from an undone node and leave once the node is settled
    if (spare_free && i_free_ready) spare_valid_nxt[free_pick] = 1'b0;
    if (i_spare_write) begin
      spare_valid_nxt[i_spare_item] = i_spare_present;
      spare_kind_nxt[i_spare_item]  = i_spare_kind;
      spare_unit_nxt[i_spare_item]  = i_spare_unit;
    end
  end

  assign o_alloc_request = (state_r == ST_ALLOC);
  assign o_format = i_result_format;
  assign o_node = unit_node(i_format, take_unit);
  assign o_run_index = item_run;
  assign o_run_line = unit_line(take_unit);
  assign o_run_leaf = new_leaf_r[item_run];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      item_r <= '0;
      spare_valid_r <= '0;
    end else begin
      state_r <= state_nxt;
      item_r <= item_nxt;
      spare_valid_r <= spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    any_present_r <= any_present_nxt;
    new_runs_r <= new_runs_nxt;
    new_leaf_r <= new_leaf_nxt;
    spare_kind_r <= spare_kind_nxt;
    spare_unit_r <= spare_unit_nxt;
    park_need_r <= park_need_nxt;
    park_r <= park_nxt;
    result_taken_r <= result_taken_nxt;
    spare_half_r <= spare_half;
    for (int unsigned k = 0; k < STAGE_CLASSES; k++) begin
      spare_count_r[k] <= spare_half_r[0][k] + spare_half_r[1][k];
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));

  a_alloc_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_ALLOC) |-> (shortfall(
      park_need_r, i_budget
  ) == '0) || (item_r != '0));

  a_spare_count_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_CHECK) |-> $stable(
      spare_valid_r
  ) && $past(
      $stable(spare_valid_r)
  ) && $past(
      $stable(spare_valid_r), 2
  ));

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_CHECK) || (state_r == ST_DECIDE) |-> i_result_valid);

  a_alloc_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> i_builder_grant && i_unit_valid[o_alloc_class]);

  a_new_record_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> !i_record_new);

  a_spare_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_spare_write || i_spare_drain) |-> (state_r == ST_IDLE));

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      {o_free_class, o_free_unit}
  ));
`endif

endmodule
