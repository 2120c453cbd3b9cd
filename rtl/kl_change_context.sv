module kl_change_context
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    parameter int unsigned STAGE_RUN_LINES[NUM_WALK_STAGES] = '{default: 8192},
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
    output ecc_event_t o_ecc
);

  localparam int unsigned RETRY_W = 4;
  localparam logic [BEAT_W-1:0] CHILD_NODE_BEAT = BEAT_W'(128);
  localparam logic [BEAT_W-1:0] CHILD_RECORD_BEAT = BEAT_W'(192);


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
    ST_EDIT,
    ST_EDIT_WAIT,
    ST_WRITE,
    ST_WRITE_WAIT,
    ST_FREE_UNLINKED,
    ST_FREE_RECORDS,
    ST_FAIL_FREE,
    ST_RETURN,
    ST_DONE
  } state_e;

  // change geometry
  state_e state_r;
  state_e state_nxt;
  change_t change_r;
  logic is_delete;
  logic root_level;
  logic [LENGTH_W-1:0] deep_offset;
  logic [LEVEL_W-1:0] target_level;
  logic [RECORD_W-1:0] top_record;
  position_word_t changed_word;

  assign is_delete = (change_r.opcode == OP_ROUTE_DELETE);
  assign root_level = (change_r.length <= LENGTH_W'(ROOT_BITS));
  assign deep_offset = change_r.length - LENGTH_W'(ROOT_BITS + 1);
  assign target_level = LEVEL_W'(deep_offset >> 3) + 1'b1;
  assign top_record = RECORD_W'({change_r.vrf, change_r.family}) + RECORD_W'(TOP_RECORD_BASE);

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
  logic reserved_r;
  logic reserved_nxt;
  logic [RETRY_W-1:0] retry_r;
  logic [RETRY_W-1:0] retry_nxt;
  logic [1:0] write_step_r;
  logic [1:0] write_step_nxt;
  logic [BEAT_DATA_W-1:0] beat_data_r;

  // current level
  logic [LEVEL_W-1:0] stage;
  stage_bases_t bases;
  logic [STRIDE_BITS-1:0] byte_here;
  logic [LEVEL_W-1:0] level_up;
  node_word_t old_here;
  logic header_case;

  assign stage = stage_of(level_r);

  always_comb begin
    bases = '{leaf: '0, half: '0, line: '0};
    for (int unsigned k = 0; k < NUM_WALK_STAGES; k++) begin
      if (32'(stage) == k + 1) bases = stage_bases(STAGE_RUN_LINES[k], STAGE_LEAF_LINES[k]);
    end
  end
  assign byte_here = level_byte(change_r.address, level_r);
  assign level_up = level_r + 1'b1;
  assign old_here = walk_old[level_r];
  assign header_case = (walk_deepest != target_level);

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

  assign job_failed = (job_status != RECORD_OK);

  always_ff @(posedge i_clk) begin
    if (beat_valid) beat_data_r <= beat_data;
  end

  // post-publication record writes
  logic write_item;
  logic [RECORD_W-1:0] write_record;
  logic [BEAT_W-1:0] write_beat;
  logic [1:0] write_lane;
  logic [BEAT_WORD_W-1:0] write_word;
  logic write_last;

  always_comb begin
    node_word_t   node_word;
    record_word_t child_record;
    write_item = 1'b0;
    write_record = walk_record[level_r];
    write_beat = '0;
    write_lane = '0;
    write_word = '0;
    node_word = '0;
    child_record = '0;
    if (root_level) begin
      write_item   = (write_step_r == 2'd1);
      write_record = (change_r.length <= LENGTH_W'(STRIDE_BITS)) ? top_record : walk_record[0];
      write_beat   = BEAT_W'(walk_target_position >> 2);
      write_lane   = walk_target_position[1:0];
      write_word   = changed_word;
    end else begin
      case (write_step_r)
        2'd0: begin
          node_word.present = 1'b1;
          node_word.node = new_node_r[level_r];
          write_item = (level_r != '0) && !empty_r[level_r];
          write_word = node_word;
        end
        2'd1: begin
          write_item = (level_r == target_level) && !empty_r[level_r];
          write_beat = BEAT_W'(walk_target_position >> 2);
          write_lane = walk_target_position[1:0];
          write_word = changed_word;
        end
        2'd2: begin
          node_word.present = !empty_r[level_up];
          node_word.node = empty_r[level_up] ? '0 : new_node_r[level_up];
          write_item = (level_r < walk_deepest) && !empty_r[level_r];
          write_beat = CHILD_NODE_BEAT + BEAT_W'(byte_here >> 2);
          write_lane = byte_here[1:0];
          write_word = node_word;
        end
        default: begin
          child_record.present = !empty_r[level_up];
          child_record.record = empty_r[level_up] ? '0 : walk_record[level_up];
          write_item = (level_r < walk_deepest) && !empty_r[level_r] &&
              (walk_record_new[level_up] || empty_r[level_up]);
          write_beat = CHILD_RECORD_BEAT + BEAT_W'(byte_here >> 2);
          write_lane = byte_here[1:0];
          write_word = child_record;
        end
      endcase
    end
  end

  assign write_last = (write_step_r == 2'd3) && (root_level || (level_r == '0));

  // unit lists
  logic created_push;
  logic [CLASS_W-1:0] created_push_class;
  logic [UNIT_W-1:0] created_push_unit;
  logic created_pop;
  logic created_empty;
  logic created_full;
  logic created_head_valid;
  logic [CLASS_W-1:0] created_class;
  logic [UNIT_W-1:0] created_unit;
  logic created_ecc_valid;
  logic created_ecc_ready;
  logic created_ecc_corrected;
  logic created_ecc_uncorrectable;
  logic [$clog2(CREATED_DEPTH)-1:0] created_ecc_index;
  logic unlinked_push;
  logic [CLASS_W-1:0] unlinked_push_class;
  logic [UNIT_W-1:0] unlinked_push_unit;
  logic unlinked_pop;
  logic unlinked_empty;
  logic unlinked_full;
  logic unlinked_head_valid;
  logic [CLASS_W-1:0] unlinked_class;
  logic [UNIT_W-1:0] unlinked_unit;
  logic unlinked_ecc_valid;
  logic unlinked_ecc_ready;
  logic unlinked_ecc_corrected;
  logic unlinked_ecc_uncorrectable;
  logic [$clog2(UNLINKED_DEPTH)-1:0] unlinked_ecc_index;
  logic lists_clear;

  assign lists_clear = (state_r == ST_IDLE);

  kl_change_unit_list #(
      .DEPTH(CREATED_DEPTH)
  ) u_created (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (lists_clear),
      .i_push             (created_push),
      .i_push_class       (created_push_class),
      .i_push_unit        (created_push_unit),
      .i_fetch            (state_r == ST_FAIL_FREE),
      .i_pop              (created_pop),
      .o_empty            (created_empty),
      .o_full             (created_full),
      .o_head_valid       (created_head_valid),
      .o_head_class       (created_class),
      .o_head_unit        (created_unit),
      .o_ecc_valid        (created_ecc_valid),
      .i_ecc_ready        (created_ecc_ready),
      .o_ecc_corrected    (created_ecc_corrected),
      .o_ecc_uncorrectable(created_ecc_uncorrectable),
      .o_ecc_index        (created_ecc_index)
  );

  kl_change_unit_list #(
      .DEPTH(UNLINKED_DEPTH)
  ) u_unlinked (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (lists_clear),
      .i_push             (unlinked_push),
      .i_push_class       (unlinked_push_class),
      .i_push_unit        (unlinked_push_unit),
      .i_fetch            (state_r == ST_FREE_UNLINKED),
      .i_pop              (unlinked_pop),
      .o_empty            (unlinked_empty),
      .o_full             (unlinked_full),
      .o_head_valid       (unlinked_head_valid),
      .o_head_class       (unlinked_class),
      .o_head_unit        (unlinked_unit),
      .o_ecc_valid        (unlinked_ecc_valid),
      .i_ecc_ready        (unlinked_ecc_ready),
      .o_ecc_corrected    (unlinked_ecc_corrected),
      .o_ecc_uncorrectable(unlinked_ecc_uncorrectable),
      .o_ecc_index        (unlinked_ecc_index)
  );

  // list error events, the unlinked list first
  assign o_ecc_valid = unlinked_ecc_valid || created_ecc_valid;
  assign unlinked_ecc_ready = i_ecc_ready && unlinked_ecc_valid;
  assign created_ecc_ready = i_ecc_ready && !unlinked_ecc_valid;

  always_comb begin
    o_ecc = '0;
    o_ecc.memory = MEM_CHANGE_LIST;
    if (unlinked_ecc_valid) begin
      o_ecc.corrected = unlinked_ecc_corrected;
      o_ecc.uncorrectable = unlinked_ecc_uncorrectable;
      o_ecc.line = {12'(INDEX), 4'd1, 8'(unlinked_ecc_index)};
    end else begin
      o_ecc.corrected = created_ecc_corrected;
      o_ecc.uncorrectable = created_ecc_uncorrectable;
      o_ecc.line = {12'(INDEX), 4'd0, 8'(created_ecc_index)};
    end
  end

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
      .i_job_done       (job_done),
      .i_job_failed     (job_failed),
      .i_beat_data      (beat_data_r),
      .o_mutex_request  (o_mutex_request),
      .i_mutex_grant    (i_mutex_grant),
      .i_unit_valid     (i_unit_valid[CLASS_RECORD]),
      .i_unit           (i_unit[CLASS_RECORD]),
      .o_alloc          (walk_alloc),
      .o_created_push   (walk_created_push)
  );

  // one node at a time, from the deepest level up
  logic level_force;
  logic level_child_replace;
  logic level_header_valid;
  result_t level_header_result;
  logic level_done;
  status_e level_status;
  logic level_empty;
  node_ptr_t level_node;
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

  // A full-length prefix that appears or disappears over a child moves the attached leaf of its
  // own address, so only a modify leaves the target node to a copy then.
  assign level_force = (level_r == walk_deepest) || (walk_old[level_up].present == empty_r[level_up]) ||
      ((level_r == target_level) && (change_r.opcode != OP_ROUTE_MODIFY));
  assign level_child_replace = (level_r < walk_deepest);

  always_comb begin
    level_header_valid  = 1'b0;
    level_header_result = walk_header[level_r].result;
    if (header_case && (level_r == walk_deepest)) begin
      level_header_valid  = changed_word.present;
      level_header_result = changed_word.result;
    end else if (level_r > LEVEL_W'(1)) begin
      level_header_valid = walk_header[level_r].present;
    end
  end

  kl_change_level u_level (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (state_r == ST_LV_START),
      .i_stage              (stage),
      .i_bases              (bases),
      .i_address            (byte_here),
      .i_old                (old_here),
      .i_force_rebuild      (level_force),
      .i_child_replace      (level_child_replace),
      .i_child_present      (!empty_r[level_up]),
      .i_child              (new_node_r[level_up]),
      .i_position_replace   (level_r == target_level),
      .i_position           (walk_target_position),
      .i_position_word      (changed_word),
      .i_header_valid       (level_header_valid),
      .i_header_result      (level_header_result),
      .o_done               (level_done),
      .o_status             (level_status),
      .o_empty              (level_empty),
      .o_node               (level_node),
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
    reserved_nxt = reserved_r;
    retry_nxt = retry_r;
    write_step_nxt = write_step_r;

    job_valid = 1'b0;
    job_op = RECORD_READ;
    job_record = walk_record[level_r];
    job_new = 1'b0;
    job_beat = '0;
    job_last = '0;
    job_data = '0;
    job_strobe = '0;
    job_use_open = 1'b0;
    job_keep_open = 1'b0;

    alloc_now = 1'b0;
    alloc_class = CLASS_W'(CLASS_RECORD);
    created_push = 1'b0;
    created_push_class = level_created_class;
    created_push_unit = level_created_unit;
    created_pop = 1'b0;
    unlinked_push = 1'b0;
    unlinked_push_class = level_unlinked_class;
    unlinked_push_unit = level_unlinked_unit;
    unlinked_pop = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          new_node_nxt = '0;
          empty_nxt = '0;
          status_nxt = STATUS_OK;
          reserved_nxt = 1'b0;
          state_nxt = ST_PREPARE;
        end
      end

      // the worst case is worked out from the registered change, off the dispatcher's path
      ST_PREPARE: begin
        remaining_nxt = reservation(change_r);
        state_nxt = (reservation(change_r) == '0) ? ST_WALK : ST_RESERVE;
      end

      // reservation, retried while only deferred units can cover it
      ST_RESERVE: begin
        if (i_reserve_ready) state_nxt = ST_RESERVE_ANSWER;
      end
      ST_RESERVE_ANSWER: begin
        if (i_reserve_granted) begin
          reserved_nxt = 1'b1;
          state_nxt = ST_WALK;
        end else if (i_reserve_wait) begin
          retry_nxt = '1;
          state_nxt = ST_RESERVE_PAUSE;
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
            status_nxt = walk_status;
            state_nxt  = ST_FAIL_FREE;
          end else if (root_level) begin
            state_nxt = ST_EDIT;
          end else begin
            level_nxt = walk_deepest;
            state_nxt = ST_LV_START;
          end
        end
      end

      // nodes from the deepest level up
      ST_LV_START: begin
        state_nxt = ST_LV_WAIT;
      end
      ST_LV_WAIT: begin
        if (level_done) begin
          new_node_nxt[level_r] = level_node;
          empty_nxt[level_r] = level_empty;
          level_nxt = level_r - 1'b1;
          if (level_status != STATUS_OK) begin
            status_nxt = level_status;
            state_nxt  = ST_FAIL_FREE;
          end else if (level_r == LEVEL_W'(1)) begin
            state_nxt = ST_EDIT;
          end else begin
            state_nxt = ST_LV_START;
          end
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
          end else begin
            status_nxt = i_edit_status;
            state_nxt  = ST_FAIL_FREE;
          end
        end
      end

      // records follow the published version
      ST_WRITE: begin
        if (write_item) begin
          job_valid = 1'b1;
          job_op = RECORD_WRITE;
          job_record = write_record;
          job_beat = write_beat;
          job_last = write_beat;
          job_data = word_data(write_lane, write_word);
          job_strobe = word_strobe(write_lane);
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
        if (job_done) begin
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
        if (unlinked_empty) begin
          state_nxt = root_level ? ST_RETURN : ST_FREE_RECORDS;
        end else if (change_r.staged) begin
          unlinked_pop = unlinked_head_valid && i_chain_ready;
        end else begin
          unlinked_pop = unlinked_head_valid && i_free_ready;
        end
      end
      ST_FREE_RECORDS: begin
        if (!record_free || i_free_ready) begin
          level_nxt = level_up;
          if (level_r >= walk_deepest) state_nxt = ST_RETURN;
        end
      end

      // a failed change gives back what it built, which nothing can reach
      ST_FAIL_FREE: begin
        if (created_empty) begin
          state_nxt = ST_RETURN;
        end else begin
          created_pop = created_head_valid && i_free_ready;
        end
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

    // the walk reads records and takes record numbers for missing ones
    if (state_r == ST_WALK_WAIT) begin
      job_valid = walk_job_valid;
      job_op = walk_job_op;
      job_record = walk_job_record;
      job_new = walk_job_new;
      job_beat = walk_job_beat;
      job_last = walk_job_beat;
      job_data = walk_job_data;
      job_strobe = walk_job_strobe;
      job_use_open = walk_job_use_open;
      job_keep_open = walk_job_keep_open;
      alloc_now = walk_alloc;
      alloc_class = CLASS_W'(CLASS_RECORD);
      created_push = walk_created_push;
      created_push_class = CLASS_W'(CLASS_RECORD);
      created_push_unit = i_unit[CLASS_RECORD];
    end

    // the node in progress reads its record, allocates and lists its units
    if (state_r == ST_LV_WAIT) begin
      job_valid = level_job_valid;
      job_beat = level_job_beat;
      job_last = level_job_last;
      job_use_open = level_job_use_open;
      job_keep_open = level_job_keep_open;
      alloc_now = level_alloc_valid;
      alloc_class = level_alloc_class;
      created_push = level_created_push;
      unlinked_push = level_unlinked_push;
    end

    if (alloc_now) remaining_nxt[alloc_class] = remaining_r[alloc_class] - 1'b1;
  end

  // handshakes to the shared ports depend on the state only
  assign record_free = empty_r[level_r] && (level_r <= walk_deepest);
  assign o_reserve_valid = (state_r == ST_RESERVE);
  assign o_edit_valid = (state_r == ST_EDIT);
  assign o_done_valid = (state_r == ST_DONE);
  assign o_return_valid = (state_r == ST_RETURN) && reserved_r && (remaining_r != '0);
  assign o_chain_valid = (state_r == ST_FREE_UNLINKED) && unlinked_head_valid && change_r.staged;

  always_comb begin
    o_free_valid = 1'b0;
    o_free_class = level_free_class;
    o_free_unit = level_free_unit;
    o_free_deferred = 1'b0;
    case (state_r)
      ST_LV_WAIT: o_free_valid = level_free_valid;
      ST_FREE_UNLINKED: begin
        o_free_valid = unlinked_head_valid && !change_r.staged;
        o_free_class = unlinked_class;
        o_free_unit = unlinked_unit;
        o_free_deferred = 1'b1;
      end
      ST_FREE_RECORDS: begin
        o_free_valid = record_free;
        o_free_class = CLASS_W'(CLASS_RECORD);
        o_free_unit  = UNIT_W'(walk_record[level_r] - RECORD_W'(FIRST_ALLOC_RECORD));
      end
      ST_FAIL_FREE: begin
        o_free_valid = created_head_valid;
        o_free_class = created_class;
        o_free_unit  = created_unit;
      end
      default: ;
    endcase
  end

  always_comb begin
    o_alloc = '0;
    if (alloc_now) o_alloc[alloc_class] = 1'b1;
  end

  assign o_reserve_count = remaining_r;
  assign o_return_count = remaining_r;
  assign o_busy = (state_r != ST_IDLE);
  assign o_done_status = status_r;

  always_comb begin
    o_edit = '0;
    o_edit.context_index = CONTEXT_W'(INDEX);
    o_edit.vrf = change_r.vrf;
    o_edit.family = change_r.family;
    o_edit.staged = change_r.staged;
    o_edit.prefix = change_r.address[ADDR_W-1-:ROOT_BITS];
    if (root_level) begin
      o_edit.kind = (change_r.length == '0) ? EDIT_DEFAULT : EDIT_RUNS;
      o_edit.length = ROOT_LENGTH_W'(change_r.length);
      o_edit.scope = ROOT_LENGTH_W'(change_r.length);
      o_edit.leaf_valid = walk_leaf_valid;
      o_edit.leaf_result = walk_leaf_result;
      o_edit.leaf_length = walk_leaf_length;
      o_edit.child_mode = CHILD_PASS;
    end else begin
      o_edit.kind = EDIT_RUNS;
      o_edit.length = ROOT_LENGTH_W'(ROOT_BITS);
      o_edit.scope = '0;
      o_edit.child_mode = empty_r[1] ? CHILD_CLEAR : CHILD_REPLACE;
      o_edit.child = empty_r[1] ? '0 : new_node_r[1];
    end
  end

  always_comb begin
    o_chain = '0;
    o_chain.vrf = change_r.vrf;
    o_chain.unit_class = unlinked_class;
    o_chain.unit = unlinked_unit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      reserved_r <= 1'b0;
      retry_r <= '0;
      level_r <= '0;
      write_step_r <= '0;
    end else begin
      state_r <= state_nxt;
      reserved_r <= reserved_nxt;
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

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      {o_free_class, o_free_unit, o_free_deferred}
  ));

  a_job_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> job_idle);

  a_created_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) created_push |-> !created_full);

  a_unlinked_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unlinked_push |-> !unlinked_full);

`endif

endmodule
