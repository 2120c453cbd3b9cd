module kl_change_control
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    parameter int unsigned STAGE_LEAF_LINES[NUM_WALK_STAGES] = '{default: 1024},
    parameter int unsigned INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // change
    input  logic                i_start,
    input  change_t             i_change,
    output logic                o_staged,
    output logic    [VRF_W-1:0] o_vrf,
    output logic                o_busy,
    output logic                o_done_valid,
    input  logic                i_done_ready,
    output status_e             o_done_status,

    // publisher
    output logic       o_edit_valid,
    input  logic       i_edit_ready,
    output root_edit_t o_edit,
    input  logic       i_edit_done,
    input  status_e    i_edit_status,

    // record jobs
    output logic                         o_job_valid,
    input  logic                         i_job_idle,
    output record_op_e                   o_job_op,
    output logic       [   RECORD_W-1:0] o_job_record,
    output logic                         o_job_new,
    output logic       [     BEAT_W-1:0] o_job_beat,
    output logic       [     BEAT_W-1:0] o_job_last,
    output logic       [BEAT_DATA_W-1:0] o_job_data,
    output logic       [ BEAT_WORDS-1:0] o_job_strobe,
    output logic                         o_job_use_open,
    output logic                         o_job_keep_open,
    input  logic                         i_job_done,
    input  logic                         i_job_failed,
    input  logic                         i_job_stopped,
    input  logic                         i_beat_valid,
    input  logic       [BEAT_DATA_W-1:0] i_beat_data,

    // shared resources
    output logic o_mutex_request,
    input  logic i_mutex_grant,
    input  logic i_builder_grant,

    // guard of a new /8 sub-record
    output logic                 o_sub_pending,
    output logic                 o_top_window,
    output logic [SUB_KEY_W-1:0] o_sub_key,
    input  logic                 i_sub_busy,
    input  logic                 i_window_busy,

    // node builder of the current level
    output logic                             o_level_start,
    output logic                             o_level_abort,
    output logic           [    LEVEL_W-1:0] o_level_stage,
    output logic           [     LINE_W-1:0] o_level_leaf_lines,
    output logic           [STRIDE_BITS-1:0] o_level_address,
    output node_word_t                       o_level_old,
    output logic                             o_level_new,
    output logic                             o_level_force,
    output stage_counts_t                    o_level_budget,
    input  logic                             i_level_short,
    input  stage_counts_t                    i_level_shortfall,
    output logic                             o_level_child_replace,
    output logic                             o_level_child_present,
    output node_ptr_t                        o_level_child,
    output logic                             o_level_position_replace,
    output logic           [            8:0] o_level_position,
    output position_word_t                   o_level_position_word,
    output logic                             o_level_header_valid,
    output result_t                          o_level_header_result,
    input  logic                             i_level_done,
    input  status_e                          i_level_status,
    input  logic                             i_level_empty,
    input  node_ptr_t                        i_level_node,
    input  logic                             i_level_job_valid,
    input  logic           [     BEAT_W-1:0] i_level_job_beat,
    input  logic           [     BEAT_W-1:0] i_level_job_last,
    input  logic                             i_level_job_use_open,
    input  logic                             i_level_job_keep_open,
    input  logic                             i_level_alloc_valid,
    input  logic           [    CLASS_W-1:0] i_level_alloc_class,
    input  logic                             i_level_created_push,
    input  logic           [    CLASS_W-1:0] i_level_created_class,
    input  logic           [     UNIT_W-1:0] i_level_created_unit,
    input  logic                             i_level_unlinked_push,
    input  logic           [    CLASS_W-1:0] i_level_unlinked_class,
    input  logic           [     UNIT_W-1:0] i_level_unlinked_unit,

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
    input  logic                                  i_free_ready,

    // unit lists and frees
    output logic               o_lists_clear,
    output logic               o_created_push,
    output logic [CLASS_W-1:0] o_created_class,
    output logic [ UNIT_W-1:0] o_created_unit,
    output logic               o_unlinked_push,
    output logic [CLASS_W-1:0] o_unlinked_class,
    output logic [ UNIT_W-1:0] o_unlinked_unit,
    input  logic               i_created_empty,
    input  logic               i_unlinked_empty,
    output logic               o_free_level,
    output logic               o_free_unlinked,
    output logic               o_free_records,
    output logic               o_free_created,
    output logic               o_record_free,
    output logic [ UNIT_W-1:0] o_record_unit
);

  localparam int unsigned RETRY_W = 4;

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_PREPARE,
    ST_RESERVE,
    ST_RESERVE_ANSWER,
    ST_RESERVE_PAUSE,
    ST_WALK,
    ST_WALK_WAIT,
    ST_LV_START,
    ST_LV_WAIT,
    ST_LV_RETURN,
    ST_EDIT,
    ST_EDIT_WAIT,
    ST_WRITE,
    ST_WRITE_WAIT,
    ST_FREE_UNLINKED,
    ST_FREE_RECORDS,
    ST_FAIL_FREE,
    ST_UNLINK,
    ST_UNLINK_WAIT,
    ST_FAIL_RECORD,
    ST_RETURN,
    ST_DONE
  } state_e;

  // what a reservation asks for: an add's or modify's worst case at issue, a delete's likely
  // need after its walk, or the rest of what a parked level needs
  typedef enum logic [1:0] {
    ASK_ISSUE,
    ASK_DELETE,
    ASK_LEVEL
  } ask_e;

  // change geometry
  state_e state_r;
  state_e state_nxt;
  change_t change_r;
  logic is_delete;
  logic root_level;
  logic [LENGTH_W-1:0] deep_offset;
  logic [LEVEL_W-1:0] target_level;
  position_word_t changed_word;

  assign is_delete = (change_r.opcode == OP_ROUTE_DELETE);
  assign root_level = (change_r.length <= LENGTH_W'(ROOT_BITS));
  assign deep_offset = change_r.length - LENGTH_W'(ROOT_BITS + 1);
  assign target_level = LEVEL_W'(deep_offset >> 3) + 1'b1;

  always_comb begin
    changed_word = '0;
    changed_word.present = !is_delete;
    changed_word.result = change_r.result;
  end

  // registers
  logic [LEVEL_SLOTS-1:0][RECORD_W-1:0] walk_record;
  logic [LEVEL_SLOTS-1:0] walk_record_new;
  node_word_t [LEVEL_SLOTS-1:0] walk_old;
  position_word_t [LEVEL_SLOTS-1:0] walk_header;
  node_ptr_t [LEVEL_SLOTS-1:0] new_node_r;
  node_ptr_t [LEVEL_SLOTS-1:0] new_node_nxt;
  logic [LEVEL_SLOTS-1:0] empty_r;
  logic [LEVEL_SLOTS-1:0] empty_nxt;
  logic [8:0] walk_target_position;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic [LEVEL_W-1:0] walk_deepest;
  logic walk_leaf_valid;
  result_t walk_leaf_result;
  logic [ROOT_LENGTH_W-1:0] walk_leaf_length;
  status_e status_r;
  status_e status_nxt;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] remaining_r;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] remaining_nxt;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] ask_r;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] ask_nxt;
  ask_e ask_kind_r;
  ask_e ask_kind_nxt;
  logic reserved_r;
  logic reserved_nxt;
  logic abort_r;
  logic abort_nxt;
  logic [RETRY_W-1:0] retry_r;
  logic [RETRY_W-1:0] retry_nxt;
  logic [1:0] write_step_r;
  logic [1:0] write_step_nxt;
  logic [BEAT_DATA_W-1:0] beat_data_r;

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) beat_data_r <= i_beat_data;
  end

  // current level
  logic [LEVEL_W-1:0] stage;
  logic [LINE_W-1:0] leaf_lines;
  logic [STRIDE_BITS-1:0] byte_here;
  logic [LEVEL_W-1:0] level_up;
  logic header_case;

  assign stage = stage_of(level_r);

  always_comb begin
    leaf_lines = '0;
    for (int unsigned k = 0; k < NUM_WALK_STAGES; k++) begin
      if (32'(stage) == k + 1) leaf_lines = LINE_W'(STAGE_LEAF_LINES[k]);
    end
  end
  assign byte_here = level_byte(change_r.address, level_r);
  assign level_up = level_r + 1'b1;
  assign header_case = (walk_deepest != target_level);

  // post-publication record writes
  logic write_item;
  logic [RECORD_W-1:0] write_record;
  logic [BEAT_W-1:0] write_beat;
  logic [1:0] write_lane;
  logic [BEAT_WORD_W-1:0] write_word;
  logic write_last;

  kl_change_publish #(
      .INDEX(INDEX)
  ) u_publish (
      .i_vrf            (change_r.vrf),
      .i_family         (change_r.family),
      .i_staged         (change_r.staged),
      .i_length         (change_r.length),
      .i_prefix         (change_r.address[ADDR_W-1-:ROOT_BITS]),
      .i_root_level     (root_level),
      .i_target_level   (target_level),
      .i_changed_word   (changed_word),
      .i_level          (level_r),
      .i_address        (byte_here),
      .i_write_step     (write_step_r),
      .i_record         (walk_record),
      .i_record_new     (walk_record_new),
      .i_target_position(walk_target_position),
      .i_deepest        (walk_deepest),
      .i_leaf_valid     (walk_leaf_valid),
      .i_leaf_result    (walk_leaf_result),
      .i_leaf_length    (walk_leaf_length),
      .i_new_node       (new_node_r),
      .i_empty          (empty_r),
      .o_write_item     (write_item),
      .o_write_record   (write_record),
      .o_write_beat     (write_beat),
      .o_write_lane     (write_lane),
      .o_write_word     (write_word),
      .o_write_last     (write_last),
      .o_edit           (o_edit)
  );

  // down the records, one child entry per level
  logic walk_done;
  status_e walk_status;
  logic walk_job_valid;
  record_op_e walk_job_op;
  logic [RECORD_W-1:0] walk_job_record;
  logic walk_job_new;
  logic [BEAT_W-1:0] walk_job_beat;
  logic [BEAT_DATA_W-1:0] walk_job_data;
  logic [BEAT_WORDS-1:0] walk_job_strobe;
  logic walk_job_use_open;
  logic walk_job_keep_open;
  logic walk_alloc;
  logic walk_created_push;
  logic walk_settle;
  logic walk_unlink_done;
  logic walk_unlink_ok;

  assign walk_settle = (state_r == ST_EDIT_WAIT) && i_edit_done && (i_edit_status == STATUS_OK);

  kl_change_walk u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (state_r == ST_WALK),
      .i_change         (change_r),
      .o_done           (walk_done),
      .o_status         (walk_status),
      .o_record         (walk_record),
      .o_record_new     (walk_record_new),
      .o_old            (walk_old),
      .o_header         (walk_header),
      .o_target_position(walk_target_position),
      .o_deepest        (walk_deepest),
      .o_leaf_valid     (walk_leaf_valid),
      .o_leaf_result    (walk_leaf_result),
      .o_leaf_length    (walk_leaf_length),
      .o_job_valid      (walk_job_valid),
      .o_job_op         (walk_job_op),
      .o_job_record     (walk_job_record),
      .o_job_new        (walk_job_new),
      .o_job_beat       (walk_job_beat),
      .o_job_data       (walk_job_data),
      .o_job_strobe     (walk_job_strobe),
      .o_job_use_open   (walk_job_use_open),
      .o_job_keep_open  (walk_job_keep_open),
      .i_job_done       (i_job_done),
      .i_job_failed     (i_job_failed),
      .i_beat_data      (beat_data_r),
      .o_mutex_request  (o_mutex_request),
      .i_mutex_grant    (i_mutex_grant),
      .i_unit_valid     (i_unit_valid[CLASS_RECORD]),
      .i_unit           (i_unit[CLASS_RECORD]),
      .o_alloc          (walk_alloc),
      .o_created_push   (walk_created_push),
      .i_settle         (walk_settle),
      .i_unlink         (state_r == ST_UNLINK),
      .o_unlink_done    (walk_unlink_done),
      .o_unlink_ok      (walk_unlink_ok),
      .o_sub_pending    (o_sub_pending),
      .o_top_window     (o_top_window),
      .o_sub_key        (o_sub_key),
      .i_sub_busy       (i_sub_busy),
      .i_window_busy    (i_window_busy)
  );

  // one node at a time, from the deepest level up
  assign o_level_start = (state_r == ST_LV_START);
  assign o_level_abort = abort_r && (state_r == ST_LV_WAIT);
  assign o_level_stage = stage;
  assign o_level_leaf_lines = leaf_lines;
  assign o_level_address = byte_here;
  assign o_level_old = walk_old[level_r];
  assign o_level_new = walk_record_new[level_r];

  // A full-length prefix that appears or disappears over a child moves the attached leaf of its
  // own address, so only a modify leaves the target node to a copy then.
  assign o_level_force = (level_r == walk_deepest) || (walk_old[level_up].present == empty_r[level_up]) ||
      ((level_r == target_level) && (change_r.opcode != OP_ROUTE_MODIFY));

  always_comb begin
    for (int unsigned k = 0; k < STAGE_CLASSES; k++) begin
      o_level_budget[k] = remaining_r[stage_class(stage, k)];
    end
  end

  assign o_level_child_replace = (level_r < walk_deepest);
  assign o_level_child_present = !empty_r[level_up];
  assign o_level_child = new_node_r[level_up];
  assign o_level_position_replace = (level_r == target_level);
  assign o_level_position = walk_target_position;
  assign o_level_position_word = changed_word;

  always_comb begin
    o_level_header_valid  = 1'b0;
    o_level_header_result = walk_header[level_r].result;
    if (header_case && (level_r == walk_deepest)) begin
      o_level_header_valid  = changed_word.present;
      o_level_header_result = changed_word.result;
    end else if (level_r > LEVEL_W'(1)) begin
      o_level_header_valid = walk_header[level_r].present;
    end
  end

  // a record access that the stopped agent refused ends the change with the fatal status
  function automatic status_e failure(status_e status, logic stopped);
    return ((status == STATUS_HOST_MEMORY) && stopped) ? STATUS_FATAL : status;
  endfunction

  // state machine
  logic alloc_now;
  logic [CLASS_W-1:0] alloc_class;
  logic record_free;

  always_comb begin
    state_nxt = state_r;
    new_node_nxt = new_node_r;
    empty_nxt = empty_r;
    level_nxt = level_r;
    status_nxt = status_r;
    remaining_nxt = remaining_r;
    ask_nxt = ask_r;
    ask_kind_nxt = ask_kind_r;
    reserved_nxt = reserved_r;
    abort_nxt = abort_r;
    retry_nxt = retry_r;
    write_step_nxt = write_step_r;

    o_job_valid = 1'b0;
    o_job_op = RECORD_READ;
    o_job_record = walk_record[level_r];
    o_job_new = 1'b0;
    o_job_beat = '0;
    o_job_last = '0;
    o_job_data = '0;
    o_job_strobe = '0;
    o_job_use_open = 1'b0;
    o_job_keep_open = 1'b0;

    alloc_now = 1'b0;
    alloc_class = CLASS_W'(CLASS_RECORD);
    o_created_push = 1'b0;
    o_created_class = i_level_created_class;
    o_created_unit = i_level_created_unit;
    o_unlinked_push = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          new_node_nxt = '0;
          empty_nxt = '0;
          status_nxt = STATUS_OK;
          reserved_nxt = 1'b0;
          abort_nxt = 1'b0;
          state_nxt = ST_PREPARE;
        end
      end

      // The worst case is worked out from the registered change, off the dispatcher's path. A
      // delete reserves only after its walk, so a missing prefix ends without asking.
      ST_PREPARE: begin
        remaining_nxt = '0;
        ask_nxt = reservation(change_r);
        ask_kind_nxt = ASK_ISSUE;
        state_nxt = (is_delete || (reservation(change_r) == '0)) ? ST_WALK : ST_RESERVE;
      end

      // reservation, retried while only deferred units can cover it
      ST_RESERVE: begin
        if (i_reserve_ready) state_nxt = ST_RESERVE_ANSWER;
      end
      ST_RESERVE_ANSWER: begin
        if (i_reserve_granted) begin
          reserved_nxt = 1'b1;
          for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
            remaining_nxt[c] = add_saturate(remaining_r[c], 32'(ask_r[c]));
          end
          case (ask_kind_r)
            ASK_ISSUE: state_nxt = ST_WALK;
            ASK_DELETE: state_nxt = ST_LV_START;
            default: state_nxt = ST_LV_WAIT;
          endcase
        end else if (i_reserve_wait) begin
          retry_nxt = '1;
          state_nxt = ST_RESERVE_PAUSE;
        end else if (i_reserve_capacity && (ask_kind_r == ASK_LEVEL)) begin
          // Only later changes can give back what a refused level lacks, so the level is
          // aborted and the delete set aside, holding nothing but its lock.
          abort_nxt = 1'b1;
          state_nxt = ST_LV_WAIT;
        end else if (i_reserve_capacity && (ask_kind_r == ASK_DELETE)) begin
          state_nxt = ST_LV_START;
        end else if (i_reserve_capacity) begin
          status_nxt = STATUS_CAPACITY;
          state_nxt  = ST_DONE;
        end
      end
      ST_RESERVE_PAUSE: begin
        retry_nxt = retry_r - 1'b1;
        if (retry_r == '0) state_nxt = ST_RESERVE;
      end

      // down the records to the target and its position word
      ST_WALK: state_nxt = ST_WALK_WAIT;
      ST_WALK_WAIT: begin
        if (walk_done) begin
          if (walk_status != STATUS_OK) begin
            status_nxt = failure(walk_status, i_job_stopped);
            state_nxt  = ST_FAIL_FREE;
          end else if (root_level) begin
            state_nxt = ST_EDIT;
          end else begin
            level_nxt = walk_deepest;
            state_nxt = ST_LV_START;
            if (is_delete && (delete_reservation(walk_old, walk_deepest) != '0)) begin
              ask_nxt = delete_reservation(walk_old, walk_deepest);
              ask_kind_nxt = ASK_DELETE;
              state_nxt = ST_RESERVE;
            end
          end
        end
      end

      // nodes from the deepest level up
      ST_LV_START: begin
        state_nxt = ST_LV_WAIT;
      end
      // A parked level first gives back the budget left, so that no parked change holds units
      // that another one waits for, and then asks for all that it needs.
      ST_LV_WAIT: begin
        if (i_level_short && !abort_r && (remaining_r != '0)) begin
          state_nxt = ST_LV_RETURN;
        end else if (i_level_short && !abort_r) begin
          ask_nxt = '0;
          for (int unsigned k = 0; k < STAGE_CLASSES; k++) begin
            ask_nxt[stage_class(stage, k)] = i_level_shortfall[k];
          end
          ask_kind_nxt = ASK_LEVEL;
          state_nxt = ST_RESERVE;
        end else if (i_level_done) begin
          new_node_nxt[level_r] = i_level_node;
          empty_nxt[level_r] = i_level_empty;
          level_nxt = level_r - 1'b1;
          if (i_level_status != STATUS_OK) begin
            status_nxt = failure(i_level_status, i_job_stopped);
            state_nxt  = ST_FAIL_FREE;
          end else if (level_r == LEVEL_W'(1)) begin
            state_nxt = ST_EDIT;
          end else begin
            state_nxt = ST_LV_START;
          end
        end
      end

      ST_LV_RETURN: begin
        if (i_return_ready) begin
          remaining_nxt = '0;
          state_nxt = ST_LV_WAIT;
        end
      end

      // publication
      ST_EDIT: begin
        if (i_edit_ready) state_nxt = ST_EDIT_WAIT;
      end
      ST_EDIT_WAIT: begin
        if (i_edit_done) begin
          if (i_edit_status == STATUS_OK) begin
            level_nxt = root_level ? '0 : walk_deepest;
            write_step_nxt = '0;
            state_nxt = ST_WRITE;
          end else if (i_edit_status == STATUS_RETRY) begin
            status_nxt = STATUS_RETRY;
            state_nxt  = ST_FAIL_FREE;
          end else begin
            status_nxt = i_edit_status;
            state_nxt  = ST_FAIL_FREE;
          end
        end
      end
      // records follow the published version
      ST_WRITE: begin
        if (write_item) begin
          o_job_valid = 1'b1;
          o_job_op = RECORD_WRITE;
          o_job_record = write_record;
          o_job_beat = write_beat;
          o_job_last = write_beat;
          o_job_data = word_data(write_lane, write_word);
          o_job_strobe = word_strobe(write_lane);
          state_nxt = ST_WRITE_WAIT;
        end else begin
          write_step_nxt = write_step_r + 1'b1;
          if (write_step_r == 2'd3) level_nxt = level_r - 1'b1;
          if (write_last) begin
            level_nxt = LEVEL_W'(1);
            state_nxt = ST_FREE_UNLINKED;
          end
        end
      end
      ST_WRITE_WAIT: begin
        if (i_job_done && i_job_failed) begin
          // A write fails only once the record agent has stopped, so the change stays published
          // with its records behind it. The writes end here and no record number is freed.
          status_nxt = STATUS_FATAL;
          state_nxt  = ST_FREE_UNLINKED;
        end else if (i_job_done) begin
          write_step_nxt = write_step_r + 1'b1;
          if (write_step_r == 2'd3) level_nxt = level_r - 1'b1;
          if (write_last) begin
            level_nxt = LEVEL_W'(1);
            state_nxt = ST_FREE_UNLINKED;
          end else begin
            state_nxt = ST_WRITE;
          end
        end
      end

      // unlinked units wait for the grace period, or for the commit when staged
      ST_FREE_UNLINKED: begin
        if (i_unlinked_empty) begin
          state_nxt = (root_level || (status_r != STATUS_OK)) ? ST_RETURN : ST_FREE_RECORDS;
        end
      end
      ST_FREE_RECORDS: begin
        if (!record_free || i_free_ready) begin
          level_nxt = level_up;
          if (level_r >= walk_deepest) state_nxt = ST_RETURN;
        end
      end

      // a failed change gives back what it built, which nothing can reach, and a new sub-record
      // once it is unlinked
      ST_FAIL_FREE: begin
        if (i_created_empty) state_nxt = walk_record_new[0] ? ST_UNLINK : ST_RETURN;
      end
      ST_UNLINK: state_nxt = ST_UNLINK_WAIT;
      ST_UNLINK_WAIT: begin
        if (walk_unlink_done) begin
          level_nxt = '0;
          state_nxt = walk_unlink_ok ? ST_FAIL_RECORD : ST_RETURN;
        end
      end
      ST_FAIL_RECORD: begin
        if (i_free_ready) state_nxt = ST_RETURN;
      end

      ST_RETURN: begin
        if (!reserved_r || (remaining_r == '0)) begin
          state_nxt = ST_DONE;
        end else begin
          if (i_return_ready) begin
            reserved_nxt = 1'b0;
            state_nxt = ST_DONE;
          end
        end
      end

      ST_DONE: begin
        if (i_done_ready) state_nxt = ST_IDLE;
      end

      default: state_nxt = ST_IDLE;
    endcase

    // the walk reads records and takes record numbers for missing ones, or unlinks a sub-record
    if ((state_r == ST_WALK_WAIT) || (state_r == ST_UNLINK_WAIT)) begin
      o_job_valid = walk_job_valid;
      o_job_op = walk_job_op;
      o_job_record = walk_job_record;
      o_job_new = walk_job_new;
      o_job_beat = walk_job_beat;
      o_job_last = walk_job_beat;
      o_job_data = walk_job_data;
      o_job_strobe = walk_job_strobe;
      o_job_use_open = walk_job_use_open;
      o_job_keep_open = walk_job_keep_open;
      alloc_now = walk_alloc;
      alloc_class = CLASS_W'(CLASS_RECORD);
      o_created_push = walk_created_push;
      o_created_class = CLASS_W'(CLASS_RECORD);
      o_created_unit = i_unit[CLASS_RECORD];
    end

    // the node in progress reads its record, allocates and lists its units
    if (state_r == ST_LV_WAIT) begin
      o_job_valid = i_level_job_valid;
      o_job_beat = i_level_job_beat;
      o_job_last = i_level_job_last;
      o_job_use_open = i_level_job_use_open;
      o_job_keep_open = i_level_job_keep_open;
      alloc_now = i_level_alloc_valid;
      alloc_class = i_level_alloc_class;
      o_created_push = i_level_created_push;
      o_unlinked_push = i_level_unlinked_push;
    end

    if (alloc_now) remaining_nxt[alloc_class] = remaining_r[alloc_class] - 1'b1;
  end

  assign o_unlinked_class = i_level_unlinked_class;
  assign o_unlinked_unit  = i_level_unlinked_unit;

  always_comb begin
    o_alloc = '0;
    if (alloc_now) o_alloc[alloc_class] = 1'b1;
  end

  assign o_staged = change_r.staged;
  assign o_vrf = change_r.vrf;

  // handshakes to the shared ports depend on the state only
  assign record_free = empty_r[level_r] && (level_r <= walk_deepest);
  assign o_reserve_valid = (state_r == ST_RESERVE);
  assign o_edit_valid = (state_r == ST_EDIT);
  assign o_done_valid = (state_r == ST_DONE);
  assign o_return_valid = ((state_r == ST_RETURN) && reserved_r && (remaining_r != '0)) ||
      (state_r == ST_LV_RETURN);
  assign o_reserve_count = ask_r;
  assign o_reserve_check = (ask_kind_r == ASK_ISSUE);
  assign o_return_count = remaining_r;
  assign o_busy = (state_r != ST_IDLE);
  assign o_done_status = status_r;

  // unit lists
  assign o_lists_clear = (state_r == ST_IDLE);
  assign o_free_level = (state_r == ST_LV_WAIT);
  assign o_free_unlinked = (state_r == ST_FREE_UNLINKED);
  assign o_free_records = (state_r == ST_FREE_RECORDS) || (state_r == ST_FAIL_RECORD);
  assign o_free_created = (state_r == ST_FAIL_FREE);
  assign o_record_free = record_free || (state_r == ST_FAIL_RECORD);
  assign o_record_unit = UNIT_W'(walk_record[level_r] - RECORD_W'(FIRST_ALLOC_RECORD));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      reserved_r <= 1'b0;
      abort_r <= 1'b0;
      retry_r <= '0;
      level_r <= '0;
      write_step_r <= '0;
    end else begin
      state_r <= state_nxt;
      reserved_r <= reserved_nxt;
      abort_r <= abort_nxt;
      retry_r <= retry_nxt;
      level_r <= level_nxt;
      write_step_r <= write_step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == ST_IDLE)) change_r <= i_change;
    new_node_r <= new_node_nxt;
    empty_r <= empty_nxt;
    status_r <= status_nxt;
    remaining_r <= remaining_nxt;
    ask_r <= ask_nxt;
    ask_kind_r <= ask_kind_nxt;
  end

  // assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));

  a_alloc_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_now |-> reserved_r && (remaining_r[alloc_class] != '0));

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_now |-> i_unit_valid[alloc_class]);

  a_record_alloc_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_now && (alloc_class == CLASS_W'(CLASS_RECORD)) |-> i_mutex_grant);

  a_walk_alloc_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_now && (alloc_class != CLASS_W'(CLASS_RECORD)) |-> i_builder_grant);

  a_edit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_edit_valid && !i_edit_ready |=> o_edit_valid && $stable(
      o_edit
  ));

  // a delete waits for units and never fails for them
  a_delete_not_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_RESERVE_ANSWER) && is_delete |-> (status_nxt != STATUS_CAPACITY));

  a_delete_asks_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reserve_valid && is_delete |-> (ask_kind_r != ASK_ISSUE));

  a_short_delete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_LV_WAIT) && i_level_short |-> is_delete && !i_level_done);

  a_retry_delete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_EDIT_WAIT) && i_edit_done && (i_edit_status == STATUS_RETRY) |-> is_delete);

  // a delete set aside reports RETRY, which the dispatcher never posts
  a_retry_delete_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && (status_r == STATUS_RETRY) |-> is_delete);

  a_abort_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_r |-> (state_r == ST_LV_WAIT) || (state_r == ST_FAIL_FREE) || (state_r == ST_RETURN) ||
      (state_r == ST_DONE) || (state_r == ST_IDLE));

  a_job_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> i_job_idle);
`endif

endmodule
