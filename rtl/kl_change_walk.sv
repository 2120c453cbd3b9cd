module kl_change_walk
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the change, from its context
    input  logic    i_start,
    input  change_t i_change,
    output logic    o_done,
    output status_e o_status,

    // what the walk found
    output logic           [  LEVEL_SLOTS-1:0][RECORD_W-1:0] o_record,
    output logic           [  LEVEL_SLOTS-1:0]               o_record_new,
    output node_word_t     [  LEVEL_SLOTS-1:0]               o_old,
    output position_word_t [  LEVEL_SLOTS-1:0]               o_header,
    output logic           [              8:0]               o_target_position,
    output logic           [      LEVEL_W-1:0]               o_deepest,
    output logic                                             o_leaf_valid,
    output result_t                                          o_leaf_result,
    output logic           [ROOT_LENGTH_W-1:0]               o_leaf_length,

    // record jobs
    output logic                         o_job_valid,
    output record_op_e                   o_job_op,
    output logic       [   RECORD_W-1:0] o_job_record,
    output logic                         o_job_new,
    output logic       [     BEAT_W-1:0] o_job_beat,
    output logic       [BEAT_DATA_W-1:0] o_job_data,
    output logic       [ BEAT_WORDS-1:0] o_job_strobe,
    output logic                         o_job_use_open,
    output logic                         o_job_keep_open,
    input  logic                         i_job_done,
    input  logic                         i_job_failed,
    input  logic       [BEAT_DATA_W-1:0] i_beat_data,

    // new records, under the mutex shared by all contexts
    output logic              o_mutex_request,
    input  logic              i_mutex_grant,
    input  logic              i_unit_valid,
    input  logic [UNIT_W-1:0] i_unit,
    output logic              o_alloc,
    output logic              o_created_push,

    // a /8 sub-record made by this change, until it is published or unlinked again
    input  logic                 i_settle,
    input  logic                 i_unlink,
    output logic                 o_unlink_done,
    output logic                 o_unlink_ok,
    output logic                 o_sub_pending,
    output logic                 o_top_window,
    output logic [SUB_KEY_W-1:0] o_sub_key,
    input  logic                 i_sub_busy,
    input  logic                 i_window_busy
);

  localparam logic [BEAT_W-1:0] CHILD_RECORD_BEAT = BEAT_W'(192);
  localparam logic [BEAT_W-1:0] CHILD_NODE_BEAT = BEAT_W'(128);
  localparam logic [BEAT_W-1:0] FULL_POSITION_BEAT = BEAT_W'(64);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_TOP,
    ST_TOP_WAIT,
    ST_CREATE_LOCK,
    ST_CREATE_CHECK,
    ST_CREATE_CHECK_WAIT,
    ST_CREATE_ALLOC,
    ST_CREATE_INIT,
    ST_CREATE_INIT_WAIT,
    ST_CREATE_LINK,
    ST_CREATE_LINK_WAIT,
    ST_LEVEL,
    ST_LEVEL_WAIT,
    ST_SEARCH,
    ST_SEARCH_WAIT,
    ST_DECIDE,
    ST_DONE,
    ST_TOP_PAUSE,
    ST_UNLINK_LOCK,
    ST_UNLINK,
    ST_UNLINK_WAIT,
    ST_UNLINK_HOLD,
    ST_UNLINK_DONE
  } state_e;

  // change geometry
  change_t change_r;
  logic is_add;
  logic is_delete;
  logic root_level;
  logic [LEVEL_W-1:0] max_level;
  logic [LENGTH_W-1:0] deep_offset;
  logic [LEVEL_W-1:0] target_level;
  logic [3:0] relative_length;
  logic [STRIDE_BITS-1:0] top_byte;
  logic [RECORD_W-1:0] top_record;

  assign is_add = (change_r.opcode == OP_ROUTE_ADD);
  assign is_delete = (change_r.opcode == OP_ROUTE_DELETE);
  assign root_level = (change_r.length <= LENGTH_W'(ROOT_BITS));
  assign max_level = change_r.family ? LEVEL_W'(MAX_LEVELS) : LEVEL_W'(IPV4_LEVELS);
  assign deep_offset = change_r.length - LENGTH_W'(ROOT_BITS + 1);
  assign target_level = LEVEL_W'(deep_offset >> 3) + 1'b1;
  assign relative_length = root_level ? 4'(change_r.length - LENGTH_W'(STRIDE_BITS)) :
      4'(deep_offset[2:0]) + 1'b1;
  assign top_byte = change_r.address[ADDR_W-1-:STRIDE_BITS];
  assign top_record = RECORD_W'({change_r.vrf, change_r.family}) + RECORD_W'(TOP_RECORD_BASE);

  // registers
  state_e state_r;
  state_e state_nxt;
  status_e status_r;
  status_e status_nxt;
  logic [LEVEL_SLOTS-1:0][RECORD_W-1:0] record_r;
  logic [LEVEL_SLOTS-1:0][RECORD_W-1:0] record_nxt;
  logic [LEVEL_SLOTS-1:0] record_valid_r;
  logic [LEVEL_SLOTS-1:0] record_valid_nxt;
  logic [LEVEL_SLOTS-1:0] record_new_r;
  logic [LEVEL_SLOTS-1:0] record_new_nxt;
  node_word_t [LEVEL_SLOTS-1:0] old_r;
  node_word_t [LEVEL_SLOTS-1:0] old_nxt;
  position_word_t [LEVEL_SLOTS-1:0] header_r;
  position_word_t [LEVEL_SLOTS-1:0] header_nxt;
  position_word_t target_word_r;
  position_word_t target_word_nxt;
  logic [8:0] target_position_r;
  logic [8:0] target_position_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic [LEVEL_W-1:0] deepest_r;
  logic [LEVEL_W-1:0] deepest_nxt;
  logic [3:0] steps_r;
  logic [3:0] steps_nxt;
  logic level_open_r;
  logic level_open_nxt;
  logic [LENGTH_W-1:0] search_length_r;
  logic [LENGTH_W-1:0] search_length_nxt;
  logic leaf_valid_r;
  logic leaf_valid_nxt;
  result_t leaf_result_r;
  result_t leaf_result_nxt;
  logic [ROOT_LENGTH_W-1:0] leaf_length_r;
  logic [ROOT_LENGTH_W-1:0] leaf_length_nxt;
  logic [LEVEL_W-1:0] create_level_r;
  logic [LEVEL_W-1:0] create_level_nxt;
  logic sub_pending_r;
  logic sub_pending_nxt;
  logic unlink_ok_r;
  logic unlink_ok_nxt;

  logic [STRIDE_BITS-1:0] byte_here;
  logic [LEVEL_W-1:0] level_up;

  assign byte_here = level_byte(change_r.address, level_r);
  assign level_up  = level_r + 1'b1;

  // step of a level walk: child node word, child record word, full-length position, target
  localparam int unsigned STEP_NODE = 0;
  localparam int unsigned STEP_RECORD = 1;
  localparam int unsigned STEP_HEADER = 2;
  localparam int unsigned STEP_TARGET = 3;

  logic [3:0] step_now;
  logic [3:0] steps_left;

  assign step_now   = steps_r & (~steps_r + 1'b1);
  assign steps_left = steps_r & ~step_now;

  // words decoded from the last record beat
  logic [BEAT_DATA_W-1:0] beat_data_r;
  record_word_t top_child;
  record_word_t level_child;
  record_word_t parent_word;
  record_word_t sub_word;
  logic [8:0] search_position;
  position_word_t search_word;
  logic level_end;

  assign beat_data_r = i_beat_data;
  assign top_child = record_word_t'(beat_word(beat_data_r, top_byte[1:0]));
  assign level_child = record_word_t'(beat_word(beat_data_r, byte_here[1:0]));
  assign search_position = (search_length_r > LENGTH_W'(STRIDE_BITS)) ? record_position(
      4'(search_length_r - LENGTH_W'(STRIDE_BITS)), level_byte(change_r.address, '0)
  ) : record_position(
      4'(search_length_r), top_byte
  );
  assign search_word = position_word_t'(beat_word(beat_data_r, search_position[1:0]));

  always_comb begin
    parent_word = '0;
    parent_word.present = 1'b1;
    parent_word.record = (create_level_r == '0) ? top_record : record_r[create_level_r-1'b1];
    sub_word = '0;
    sub_word.present = 1'b1;
    sub_word.record = record_r[0];
  end

  // reserved bits of record words
  logic unused_words;

  assign unused_words = ^{
    change_r.tag,
    change_r.staged,
    top_child.reserved,
    level_child.reserved,
    search_position,
    search_word.reserved
  };

  // state machine
  logic job_valid;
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
  logic job_failed;
  logic alloc_now;
  logic created_push;

  assign job_done   = i_job_done;
  assign job_failed = i_job_failed;

  always_comb begin
    state_nxt = state_r;
    status_nxt = status_r;
    record_nxt = record_r;
    record_valid_nxt = record_valid_r;
    record_new_nxt = record_new_r;
    old_nxt = old_r;
    header_nxt = header_r;
    target_word_nxt = target_word_r;
    target_position_nxt = target_position_r;
    level_nxt = level_r;
    deepest_nxt = deepest_r;
    steps_nxt = steps_r;
    level_open_nxt = level_open_r;
    search_length_nxt = search_length_r;
    leaf_valid_nxt = leaf_valid_r;
    leaf_result_nxt = leaf_result_r;
    leaf_length_nxt = leaf_length_r;
    create_level_nxt = create_level_r;
    sub_pending_nxt = sub_pending_r && !i_settle;
    unlink_ok_nxt = unlink_ok_r;
    level_end = 1'b0;

    job_valid = 1'b0;
    job_op = RECORD_READ;
    job_record = record_r[level_r];
    job_new = 1'b0;
    job_beat = '0;
    job_last = '0;
    job_data = '0;
    job_strobe = '0;
    job_use_open = 1'b0;
    job_keep_open = 1'b0;
    alloc_now = 1'b0;
    created_push = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          status_nxt = STATUS_OK;
          record_valid_nxt = '0;
          record_new_nxt = '0;
          old_nxt = '0;
          header_nxt = '0;
          target_word_nxt = '0;
          leaf_valid_nxt = 1'b0;
          leaf_result_nxt = '0;
          leaf_length_nxt = '0;
          deepest_nxt = '0;
          state_nxt = ST_TOP;
        end else if (i_unlink) begin
          state_nxt = ST_UNLINK_LOCK;
        end
      end

      // top record: default, short prefix or the /8 sub-record
      ST_TOP: begin
        job_valid  = 1'b1;
        job_record = top_record;
        if (change_r.length == '0) begin
          job_beat = '0;
          target_position_nxt = 9'(RECORD_DEFAULT_WORD);
        end else if (change_r.length <= LENGTH_W'(STRIDE_BITS)) begin
          job_beat = BEAT_W'(record_position(4'(change_r.length), top_byte) >> 2);
          target_position_nxt = record_position(4'(change_r.length), top_byte);
        end else begin
          job_beat = CHILD_RECORD_BEAT + BEAT_W'(top_byte >> 2);
          if (root_level) begin
            target_position_nxt =
                record_position(relative_length, level_byte(change_r.address, '0));
          end else begin
            target_position_nxt =
                record_position(relative_length, level_byte(change_r.address, target_level));
          end
        end
        job_last  = job_beat;
        state_nxt = ST_TOP_WAIT;
      end
      ST_TOP_WAIT: begin
        if (job_done) begin
          if (job_failed) begin
            status_nxt = STATUS_HOST_MEMORY;
            state_nxt  = ST_DONE;
          end else if (change_r.length <= LENGTH_W'(STRIDE_BITS)) begin
            target_word_nxt = position_word_t'(beat_word(beat_data_r, target_position_r[1:0]));
            state_nxt = ST_DECIDE;
          end else if (i_sub_busy) begin
            state_nxt = ST_TOP_PAUSE;
          end else begin
            record_nxt[0] = top_child.record;
            level_nxt = '0;
            if (top_child.present) begin
              steps_nxt = level_steps('0, root_level, target_level);
              level_open_nxt = 1'b0;
              state_nxt = ST_LEVEL;
            end else if (is_add) begin
              create_level_nxt = '0;
              state_nxt = ST_CREATE_LOCK;
            end else begin
              status_nxt = STATUS_NOT_FOUND;
              state_nxt  = ST_DONE;
            end
          end
        end
      end

      // new records, under the mutex shared by all contexts
      ST_CREATE_LOCK: begin
        if (i_mutex_grant) state_nxt = (create_level_r == '0) ? ST_CREATE_CHECK : ST_CREATE_ALLOC;
      end
      ST_CREATE_CHECK: begin
        job_valid  = 1'b1;
        job_record = top_record;
        job_beat   = CHILD_RECORD_BEAT + BEAT_W'(top_byte >> 2);
        job_last   = job_beat;
        state_nxt  = ST_CREATE_CHECK_WAIT;
      end
      ST_CREATE_CHECK_WAIT: begin
        if (job_done) begin
          if (job_failed) begin
            status_nxt = STATUS_HOST_MEMORY;
            state_nxt  = ST_DONE;
          end else if (top_child.present && i_sub_busy) begin
            state_nxt = ST_TOP_PAUSE;
          end else if (top_child.present) begin
            record_nxt[0] = top_child.record;
            level_nxt = '0;
            steps_nxt = level_steps('0, root_level, target_level);
            level_open_nxt = 1'b0;
            state_nxt = ST_LEVEL;
          end else begin
            state_nxt = ST_CREATE_ALLOC;
          end
        end
      end
      ST_CREATE_ALLOC: begin
        if (i_unit_valid) begin
          alloc_now = 1'b1;
          record_nxt[create_level_r] = RECORD_W'(FIRST_ALLOC_RECORD) + RECORD_W'(i_unit);
          record_new_nxt[create_level_r] = 1'b1;
          record_valid_nxt[create_level_r] = 1'b1;
          // a cluster record stays unlinked until the change is published
          created_push = (create_level_r != '0);
          sub_pending_nxt = sub_pending_r || (create_level_r == '0);
          state_nxt = ST_CREATE_INIT;
        end
      end
      ST_CREATE_INIT: begin
        job_valid = 1'b1;
        job_op = RECORD_WRITE;
        job_record = record_r[create_level_r];
        job_new = 1'b1;
        job_beat = '0;
        job_last = '0;
        job_data = word_data(2'(RECORD_PARENT_WORD), parent_word);
        job_strobe = word_strobe(2'(RECORD_PARENT_WORD));
        state_nxt = ST_CREATE_INIT_WAIT;
      end
      ST_CREATE_INIT_WAIT: begin
        if (job_done) begin
          if (job_failed) begin
            status_nxt = STATUS_FATAL;
            state_nxt  = ST_DONE;
          end else if (create_level_r == '0) begin
            state_nxt = ST_CREATE_LINK;
          end else begin
            level_nxt = create_level_r;
            steps_nxt = level_steps(create_level_r, root_level, target_level);
            level_open_nxt = 1'b0;
            state_nxt = ST_LEVEL;
          end
        end
      end
      // the top record's child record word, written to link a new sub-record or to unlink it
      ST_CREATE_LINK, ST_UNLINK: begin
        job_valid = 1'b1;
        job_op = RECORD_WRITE;
        job_record = top_record;
        job_beat = CHILD_RECORD_BEAT + BEAT_W'(top_byte >> 2);
        job_last = job_beat;
        job_data = (state_r == ST_UNLINK) ? '0 : word_data(top_byte[1:0], sub_word);
        job_strobe = word_strobe(top_byte[1:0]);
        state_nxt = (state_r == ST_UNLINK) ? ST_UNLINK_WAIT : ST_CREATE_LINK_WAIT;
      end
      ST_CREATE_LINK_WAIT: begin
        if (job_done) begin
          if (job_failed) begin
            status_nxt = STATUS_FATAL;
            state_nxt  = ST_DONE;
          end else begin
            level_nxt = '0;
            steps_nxt = level_steps('0, root_level, target_level);
            level_open_nxt = 1'b0;
            state_nxt = ST_LEVEL;
          end
        end
      end

      // one child entry per level on the way down
      ST_LEVEL: begin
        if (record_new_r[level_r] || (steps_r == '0)) begin
          state_nxt = ST_LEVEL_WAIT;
        end else begin
          job_valid = 1'b1;
          job_use_open = level_open_r;
          job_keep_open = (steps_left != '0);
          if (step_now[STEP_NODE]) job_beat = CHILD_NODE_BEAT + BEAT_W'(byte_here >> 2);
          else if (step_now[STEP_RECORD]) job_beat = CHILD_RECORD_BEAT + BEAT_W'(byte_here >> 2);
          else if (step_now[STEP_HEADER]) job_beat = FULL_POSITION_BEAT + BEAT_W'(byte_here >> 2);
          else job_beat = BEAT_W'(target_position_r >> 2);
          job_last = job_beat;
          level_open_nxt = (steps_left != '0);
          state_nxt = ST_LEVEL_WAIT;
        end
      end
      ST_LEVEL_WAIT: begin
        if (record_new_r[level_r] || (steps_r == '0)) begin
          level_end = 1'b1;
        end else if (job_done) begin
          if (job_failed) begin
            status_nxt = STATUS_HOST_MEMORY;
            state_nxt  = ST_DONE;
          end else begin
            if (step_now[STEP_NODE]) begin
              old_nxt[level_up] = node_word_t'(beat_word(beat_data_r, byte_here[1:0]));
            end
            if (step_now[STEP_RECORD]) begin
              record_nxt[level_up] = level_child.record;
              record_valid_nxt[level_up] = level_child.present;
            end
            if (step_now[STEP_HEADER]) begin
              header_nxt[level_up] = position_word_t'(beat_word(beat_data_r, byte_here[1:0]));
            end
            if (step_now[STEP_TARGET]) begin
              target_word_nxt = position_word_t'(beat_word(beat_data_r, target_position_r[1:0]));
            end
            steps_nxt = steps_left;
            if (steps_left == '0) level_end = 1'b1;
            else state_nxt = ST_LEVEL;
          end
        end
        if (level_end) begin
          if (root_level || (level_r == target_level)) begin
            state_nxt = ST_DECIDE;
          end else if (!record_valid_nxt[level_up]) begin
            if (is_add) begin
              create_level_nxt = level_up;
              state_nxt = ST_CREATE_LOCK;
            end else begin
              status_nxt = STATUS_NOT_FOUND;
              state_nxt  = ST_DONE;
            end
          end else begin
            level_nxt = level_up;
            steps_nxt = level_steps(level_up, root_level, target_level);
            level_open_nxt = 1'b0;
            state_nxt = ST_LEVEL;
          end
        end
      end

      // the change against its position word
      ST_DECIDE: begin
        if (is_add && target_word_r.present) begin
          status_nxt = STATUS_EXISTS;
          state_nxt  = ST_DONE;
        end else if (!is_add && !target_word_r.present) begin
          status_nxt = STATUS_NOT_FOUND;
          state_nxt  = ST_DONE;
        end else if (root_level) begin
          leaf_valid_nxt = !is_delete;
          leaf_result_nxt = change_r.result;
          leaf_length_nxt = ROOT_LENGTH_W'(change_r.length);
          search_length_nxt = change_r.length - 1'b1;
          if (is_delete && (change_r.length > LENGTH_W'(1))) state_nxt = ST_SEARCH;
          else state_nxt = ST_DONE;
        end else begin
          if ((relative_length == 4'(STRIDE_BITS)) && (target_level < max_level) &&
              old_r[target_level+1'b1].present) begin
            deepest_nxt = target_level + 1'b1;
          end else begin
            deepest_nxt = target_level;
          end
          state_nxt = ST_DONE;
        end
      end

      // a deleted short prefix hands its range to the longest shorter one
      ST_SEARCH: begin
        job_valid = 1'b1;
        if (search_length_r > LENGTH_W'(STRIDE_BITS)) begin
          job_record = record_r[0];
          job_beat = BEAT_W'(record_position(4'(search_length_r - LENGTH_W'(STRIDE_BITS)),
                                             level_byte(change_r.address, '0)) >> 2);
        end else begin
          job_record = top_record;
          job_beat   = BEAT_W'(record_position(4'(search_length_r), top_byte) >> 2);
        end
        job_last  = job_beat;
        state_nxt = ST_SEARCH_WAIT;
      end
      ST_SEARCH_WAIT: begin
        if (job_done) begin
          if (job_failed) begin
            status_nxt = STATUS_HOST_MEMORY;
            state_nxt  = ST_DONE;
          end else if (search_word.present) begin
            leaf_valid_nxt = 1'b1;
            leaf_result_nxt = search_word.result;
            leaf_length_nxt = ROOT_LENGTH_W'(search_length_r);
            state_nxt = ST_DONE;
          end else if (search_length_r == LENGTH_W'(1)) begin
            state_nxt = ST_DONE;
          end else begin
            search_length_nxt = search_length_r - 1'b1;
            state_nxt = ST_SEARCH;
          end
        end
      end


      ST_DONE: state_nxt = ST_IDLE;

      // another change's new sub-record of this /8 may be unlinked again, so the top record is
      // read once more after that change has settled
      ST_TOP_PAUSE: begin
        if (!i_sub_busy) state_nxt = ST_TOP;
      end

      // A failed change unlinks the sub-record it made. The other changes of the /8 wait in
      // ST_TOP_PAUSE meanwhile, and the sub-record stays pending until no change of the /8 is
      // between its top-record read and its check, so that none enters the unlinked record.
      ST_UNLINK_LOCK: begin
        if (i_mutex_grant && !i_window_busy) state_nxt = ST_UNLINK;
      end
      ST_UNLINK_WAIT: begin
        if (job_done) begin
          unlink_ok_nxt = !job_failed;
          state_nxt = ST_UNLINK_HOLD;
        end
      end
      ST_UNLINK_HOLD: begin
        if (!i_window_busy) begin
          sub_pending_nxt = 1'b0;
          state_nxt = ST_UNLINK_DONE;
        end
      end
      ST_UNLINK_DONE: state_nxt = ST_IDLE;

      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      status_r <= STATUS_OK;
      level_r <= '0;
      sub_pending_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      status_r <= status_nxt;
      level_r <= level_nxt;
      sub_pending_r <= sub_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == ST_IDLE)) change_r <= i_change;
    record_r <= record_nxt;
    record_valid_r <= record_valid_nxt;
    record_new_r <= record_new_nxt;
    old_r <= old_nxt;
    header_r <= header_nxt;
    target_word_r <= target_word_nxt;
    target_position_r <= target_position_nxt;
    deepest_r <= deepest_nxt;
    steps_r <= steps_nxt;
    level_open_r <= level_open_nxt;
    search_length_r <= search_length_nxt;
    leaf_valid_r <= leaf_valid_nxt;
    leaf_result_r <= leaf_result_nxt;
    leaf_length_r <= leaf_length_nxt;
    create_level_r <= create_level_nxt;
    unlink_ok_r <= unlink_ok_nxt;
  end

  // outputs
  assign o_done = (state_r == ST_DONE);
  assign o_status = status_r;
  assign o_record = record_r;
  assign o_record_new = record_new_r;
  assign o_old = old_r;
  assign o_header = header_r;
  assign o_target_position = target_position_r;
  assign o_deepest = deepest_r;
  assign o_leaf_valid = leaf_valid_r;
  assign o_leaf_result = leaf_result_r;
  assign o_leaf_length = leaf_length_r;
  assign o_job_valid = job_valid;
  assign o_job_op = job_op;
  assign o_job_record = job_record;
  assign o_job_new = job_new;
  assign o_job_beat = job_beat;
  assign o_job_data = job_data;
  assign o_job_strobe = job_strobe;
  assign o_job_use_open = job_use_open;
  assign o_job_keep_open = job_keep_open;
  assign o_alloc = alloc_now;
  assign o_created_push = created_push;
  assign o_mutex_request = (state_r == ST_CREATE_LOCK) || (state_r == ST_CREATE_CHECK) ||
      (state_r == ST_CREATE_CHECK_WAIT) || (state_r == ST_CREATE_ALLOC) ||
      (state_r == ST_CREATE_INIT) || (state_r == ST_CREATE_INIT_WAIT) ||
      (state_r == ST_CREATE_LINK) || (state_r == ST_CREATE_LINK_WAIT) ||
      (state_r == ST_UNLINK_LOCK) || (state_r == ST_UNLINK) || (state_r == ST_UNLINK_WAIT) ||
      (state_r == ST_UNLINK_HOLD);

  // sub-record guard, by {vrf, family, first key byte}
  assign o_unlink_done = (state_r == ST_UNLINK_DONE);
  assign o_unlink_ok = unlink_ok_r;
  assign o_sub_pending = sub_pending_r;
  assign o_top_window = ((state_r == ST_TOP) || (state_r == ST_TOP_WAIT)) &&
      (change_r.length > LENGTH_W'(STRIDE_BITS));
  assign o_sub_key = {change_r.vrf, change_r.family, top_byte};

  // assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));

  a_record_alloc_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_now |-> i_mutex_grant && i_unit_valid);

  a_single_beat_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_valid && (job_op == RECORD_READ) |-> (job_last == job_beat));

  a_levels_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != ST_IDLE) && !root_level |-> (target_level <= max_level));

  a_unlink_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unlink |-> (state_r == ST_IDLE));

  a_unlink_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unlink |-> sub_pending_r);

  a_walk_found_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done && (o_status == STATUS_OK) && !root_level |-> (o_deepest >= target_level));
`endif

endmodule
