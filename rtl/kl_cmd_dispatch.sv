module kl_cmd_dispatch
  import kl_pkg::*;
  import kl_update_pkg::*;
  import kl_host_pkg::*;
#(
    parameter bit BUILD_B = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // command fifo (kl_csr)
    input  logic     i_cmd_valid,
    output logic     o_cmd_ready,
    input  command_t i_cmd,
    input  logic     i_cmd_ecc_error,

    // completions (kl_csr)
    output logic        o_cpl_valid,
    input  logic        i_cpl_ready,
    output completion_t o_cpl,

    // change contexts (kl_change_engine): o_change_valid transfers when i_change_ready; the
    // engine starts context o_change_context, which must be idle (i_context_busy low)
    input  logic    [ CONTEXTS-1:0] i_context_busy,
    output logic                    o_change_valid,
    input  logic                    i_change_ready,
    output logic    [CONTEXT_W-1:0] o_change_context,
    output change_t                 o_change,
    input  logic                    i_done_valid,
    output logic                    o_done_ready,
    input  logic    [CONTEXT_W-1:0] i_done_context,
    input  status_e                 i_done_status,

    // vrf configuration and transactions (kl_root_publisher): a configuration alone, fences of
    // different vrfs at once, each done pulse naming its vrf
    output logic                 o_control_valid,
    input  logic                 i_control_ready,
    output control_t             o_control,
    input  logic                 i_control_done,
    input  logic     [VRF_W-1:0] i_control_vrf,
    input  status_e              i_control_status,
    input  logic                 i_publisher_idle,

    // next-hop and ecmp writes (kl_result_writer), one at a time
    output logic            o_result_valid,
    input  logic            i_result_ready,
    output result_command_t o_result,
    input  logic            i_result_done,
    input  status_e         i_result_status,

    // host routes of build b (kl_host_generation), one at a time
    output logic          o_host_valid,
    input  logic          i_host_ready,
    output host_request_t o_host,
    input  logic          i_host_done_valid,
    output logic          o_host_done_ready,
    input  status_e       i_host_done_status,

    // flips and grace periods
    input logic   i_flip,
    input epoch_t i_epoch,
    input logic   i_drain_valid,
    input epoch_t i_drain_epoch,

    // deletes set aside, and whether any unit waits for its grace period
    input  logic i_units_deferred,
    input  logic i_publisher_draining,
    output logic o_aside_waiting,

    // route changes stopped
    input logic i_fatal,

    // contexts holding a change that is issued and not yet done (its records may still lag)
    output logic [CONTEXTS-1:0] o_context_held
);

  localparam int unsigned CPL_DEPTH = 8;
  localparam int unsigned CPL_INDEX_W = 3;
  localparam int unsigned CPL_COUNT_W = 4;
  localparam logic [CPL_COUNT_W-1:0] CPL_FULL = CPL_COUNT_W'(CPL_DEPTH);
  localparam int unsigned SPILL_W = 17;

  typedef enum logic [2:0] {
    HEAD_EMPTY        = 3'd0,
    HEAD_DECIDE       = 3'd1,
    HEAD_CONTROL      = 3'd2,
    HEAD_CONTROL_WAIT = 3'd3,
    HEAD_RESULT       = 3'd4,
    HEAD_RESULT_WAIT  = 3'd5
  } head_state_e;

  typedef enum logic [1:0] {
    HOST_IDLE  = 2'd0,
    HOST_SEND  = 2'd1,
    HOST_WAIT  = 2'd2,
    HOST_ISSUE = 2'd3
  } host_state_e;

  // command fields kept at the head, the reserved ones checked on entry
  typedef struct packed {
    logic [ADDR_W-1:0] address;
    logic [31:0] operand_hi;
    logic [31:0] operand_lo;
    result_t result;
    logic family;
    logic [VRF_W-1:0] vrf;
    logic [15:0] tag;
    logic [LENGTH_W-1:0] length;
    opcode_e opcode;
  } head_command_t;

  // head command
  head_state_e head_state_r;
  head_state_e head_state_nxt;
  head_command_t head_command_r;
  command_kind_e head_kind_r;
  status_e head_fault_status_r;
  lock_key_t head_key_r;
  logic [SEQUENCE_W-1:0] head_sequence_r;
  logic [SEQUENCE_W-1:0] sequence_r;
  waiting_command_t head_waiting;
  logic load;
  logic retire;
  command_kind_e entry_kind;
  logic entry_host;

  // vrf state
  logic [NUM_DESCRIPTORS-1:0] enable_r;
  logic [NUM_DESCRIPTORS-1:0] enable_nxt;
  logic [NUM_VRF-1:0] open_r;
  logic [NUM_VRF-1:0] open_nxt;
  logic head_enabled;

  // waiting set
  logic head_behind;
  logic head_insert;
  logic waiting_full;
  logic waiting_empty;
  logic candidate_valid;
  waiting_command_t candidate;
  logic [SEQUENCE_W-1:0] candidate_sequence;
  logic candidate_later;
  logic candidate_remove;
  logic candidate_run;
  logic candidate_block;
  logic candidate_change;
  logic candidate_open;
  logic candidate_order_fault;
  logic candidate_vrf_busy;
  logic unblock;
  logic running_valid;
  logic [WAIT_INDEX_W:0] running_count;
  logic [15:0] running_tag;
  opcode_e running_opcode;
  logic wait_push;
  completion_t wait_cpl;

  // fences
  logic fence_send_r;
  logic fence_free;
  control_op_e fence_op_r;
  logic [VRF_W-1:0] fence_vrf_r;
  logic fence_done;
  completion_t fence_cpl;

  // change contexts and their locks
  logic [LOCK_ROWS-1:0] lock_held;
  logic [CONTEXTS-1:0] held;
  logic head_lock_held;
  logic wait_lock_held;
  logic [LOCK_ROWS-1:0] lock_release;
  logic lock_move;
  logic [LOCK_ROW_W-1:0] lock_move_from;
  logic [LOCK_ROW_W-1:0] lock_move_to;
  change_t context_change_r[CONTEXTS];
  logic [CONTEXTS-1:0] context_woken_r;
  logic [CONTEXTS-1:0][ASIDE_AGE_W-1:0] context_age_r;
  logic [CONTEXTS-1:0] context_free;
  logic [CONTEXTS-1:0] context_active;
  logic [CONTEXTS-1:0] context_busy_r;
  logic [CONTEXT_W-1:0] free_index;
  logic any_free;
  logic open_issue;
  logic issue_free;
  logic head_issue;
  logic wait_issue;
  logic issue_take;
  logic issue_load;
  change_t issue_next;
  logic issue_next_spilled;
  waiting_command_t issue_source;
  logic unused_fence;
  logic unused_host;
  logic issue_staged;
  logic issue_valid_r;
  logic [CONTEXT_W-1:0] issue_context_r;
  change_t issue_change_r;
  logic done_take;

  // host routes: the route at the table, and routes the trie took instead
  logic head_host_r;
  host_state_e host_state_r;
  host_state_e host_state_nxt;
  waiting_command_t host_command_r;
  logic [SEQUENCE_W-1:0] host_sequence_r;
  logic host_busy;
  logic host_hold;
  logic head_host_load;
  logic wait_host_load;
  logic host_load;
  logic host_release;
  logic host_issue;
  logic host_push;
  status_e host_status;
  logic host_done;
  logic host_spill;
  logic [CONTEXTS-1:0] context_spilled_r;
  logic [SPILL_W-1:0] spill_count_r;

  // deletes set aside
  logic set_aside;
  logic wake;
  logic aside_room;
  logic [ASIDE_INDEX_W-1:0] aside_free_index;
  logic [ASIDE_INDEX_W:0] aside_count;
  logic aside_due_valid;
  logic [ASIDE_INDEX_W-1:0] aside_due_index;
  change_t aside_due_change;
  logic aside_due_spilled;
  logic [ASIDE_AGE_W-1:0] aside_due_age;
  logic [ASIDE_TICK_W-1:0] tick_count_r;
  logic aside_tick;
  logic aside_expired;
  logic aside_issue;
  logic aside_first_valid;
  logic [ASIDE_INDEX_W-1:0] aside_first_index;
  logic [15:0] aside_first_tag;
  opcode_e aside_first_opcode;
  logic aside_vrf_busy;
  logic aside_quiet;
  logic [$clog2(ASIDE_QUIET)-1:0] quiet_count_r;
  logic aside_give_up;
  logic aside_sweep;
  logic sweep_done_r;
  logic aside_push;
  completion_t aside_cpl;

  // barriers
  logic changes_quiet;
  logic all_quiet;
  logic alone_quiet;
  logic drained_r;
  logic drained_nxt;
  epoch_t drain_target_r;
  logic control_done;
  logic result_done;

  // completion queue
  completion_t cpl_entry_r[CPL_DEPTH];
  logic [CPL_INDEX_W-1:0] cpl_write_r;
  logic [CPL_INDEX_W-1:0] cpl_read_r;
  logic [CPL_COUNT_W-1:0] cpl_count_r;
  logic [CPL_COUNT_W-1:0] cpl_kept;
  logic [WAIT_INDEX_W:0] kept_wide;
  logic [CPL_COUNT_W-1:0] cpl_pushes;
  logic [CPL_INDEX_W-1:0] fence_slot;
  logic [CPL_INDEX_W-1:0] wait_slot;
  logic [CPL_INDEX_W-1:0] head_slot;
  logic [CPL_INDEX_W-1:0] aside_slot;
  logic cpl_room_done;
  logic cpl_room_push;
  logic cpl_pop;
  logic head_push;
  completion_t head_cpl;
  completion_t done_cpl;

  // checks on entry to the head
  kl_cmd_check #(
      .BUILD_B(BUILD_B)
  ) u_check (
      .i_cmd      (i_cmd),
      .i_ecc_error(i_cmd_ecc_error),
      .o_kind     (entry_kind),
      .o_host     (entry_host)
  );

  // head state lookups
  assign head_enabled = enable_r[{head_command_r.vrf, head_command_r.family}];

  always_comb begin
    head_waiting = '0;
    head_waiting.tag = head_command_r.tag;
    head_waiting.opcode = head_command_r.opcode;
    head_waiting.vrf = head_command_r.vrf;
    head_waiting.family = head_command_r.family;
    head_waiting.length = head_command_r.length;
    head_waiting.address = head_command_r.address;
    head_waiting.result = head_command_r.result;
    head_waiting.fence = (head_kind_r == KIND_FENCE);
    head_waiting.host = head_host_r;
    head_waiting.key = head_key_r;
  end

  // waiting set
  kl_cmd_waiting u_waiting (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_head              (head_waiting),
      .i_head_sequence     (head_sequence_r),
      .o_head_behind       (head_behind),
      .i_insert            (head_insert),
      .o_full              (waiting_full),
      .o_empty             (waiting_empty),
      .o_candidate_valid   (candidate_valid),
      .o_candidate         (candidate),
      .o_candidate_sequence(candidate_sequence),
      .i_candidate_remove  (candidate_remove),
      .i_candidate_run     (candidate_run),
      .i_candidate_block   (candidate_block),
      .i_unblock           (unblock),
      .o_running_valid     (running_valid),
      .o_running_count     (running_count),
      .o_running_tag       (running_tag),
      .o_running_opcode    (running_opcode),
      .i_running_done      (fence_done),
      .i_running_done_vrf  (i_control_vrf)
  );

  // lock table
  assign done_take = i_done_valid && o_done_ready;

  // A delete set aside keeps its lock in a row of its own, and takes it back to the context's row
  // when issued again, so later changes of its node stay behind it throughout.
  assign set_aside = done_take && (i_done_status == STATUS_RETRY);

  always_comb begin
    lock_release = '0;
    if (done_take && !set_aside) lock_release[LOCK_ROW_W'(i_done_context)] = 1'b1;
    if (aside_push) lock_release[LOCK_ROW_W'(CONTEXTS)+LOCK_ROW_W'(aside_first_index)] = 1'b1;
    lock_move = set_aside || aside_issue;
    lock_move_from = LOCK_ROW_W'(CONTEXTS + aside_due_index);
    lock_move_to = LOCK_ROW_W'(free_index);
    if (set_aside) begin
      lock_move_from = LOCK_ROW_W'(i_done_context);
      lock_move_to   = LOCK_ROW_W'(CONTEXTS + aside_free_index);
    end
  end

  kl_node_locks #(
      .ROWS (LOCK_ROWS),
      .ROW_W(LOCK_ROW_W)
  ) u_locks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take_valid(issue_take),
      .i_take_row  (LOCK_ROW_W'(free_index)),
      .i_take_key  (issue_source.key),
      .i_release   (lock_release),
      .i_move_valid(lock_move),
      .i_move_from (lock_move_from),
      .i_move_to   (lock_move_to),
      .i_head_key  (head_key_r),
      .o_head_held (head_lock_held),
      .i_wait_key  (candidate.key),
      .o_wait_held (wait_lock_held),
      .o_held      (lock_held)
  );

  assign held = lock_held[CONTEXTS-1:0];

  // deletes waiting for units
  assign wake = i_drain_valid || (done_take && !set_aside);

  kl_cmd_aside u_aside (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_insert        (set_aside),
      .i_insert_change (context_change_r[i_done_context]),
      .i_insert_spilled(context_spilled_r[i_done_context]),
      .i_insert_due    (context_woken_r[i_done_context]),
      .i_insert_age    (context_age_r[i_done_context]),
      .o_free_index    (aside_free_index),
      .o_count         (aside_count),
      .i_wake          (wake || aside_sweep),
      .i_tick          (aside_tick),
      .o_expired       (aside_expired),
      .o_due_valid     (aside_due_valid),
      .o_due_index     (aside_due_index),
      .o_due_change    (aside_due_change),
      .o_due_spilled   (aside_due_spilled),
      .o_due_age       (aside_due_age),
      .i_due_take      (aside_issue),
      .o_first_valid   (aside_first_valid),
      .o_first_index   (aside_first_index),
      .o_first_tag     (aside_first_tag),
      .o_first_opcode  (aside_first_opcode),
      .i_first_remove  (aside_push),
      .i_vrf           (candidate.vrf),
      .o_vrf_busy      (aside_vrf_busy)
  );

  assign o_aside_waiting = aside_first_valid;

  // Every busy context may still set its change aside, so a new change needs a free entry for
  // each held context besides its own.
  assign aside_room = (32'($countones(held)) + 32'(aside_count)) < ASIDE_ENTRIES;

  // A due entry goes before every other change. Its lock moves, so it waits for a cycle without
  // a done report, which may move a lock too.
  assign aside_issue = aside_due_valid && any_free && issue_free && !i_done_valid && !i_fatal;
  assign open_issue = any_free && aside_room && !aside_due_valid;

  // Nothing can give units back once no change runs or can start, no publication is pending and
  // nothing is deferred, so one entry is given up after ASIDE_QUIET such cycles.
  assign aside_quiet = aside_first_valid && !aside_due_valid && (held == '0) &&
      (i_context_busy == '0) && !issue_valid_r &&
      ((host_state_r == HOST_IDLE) || (host_state_r == HOST_ISSUE)) && i_publisher_idle &&
      !i_publisher_draining && !i_units_deferred;

  // A change set aside frees what it built without waking the others, so every entry is tried
  // once more before the first give-up after a wake.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_count_r <= '0;
      sweep_done_r  <= 1'b0;
    end else begin
      if (!aside_quiet || aside_push || aside_sweep) begin
        quiet_count_r <= '0;
      end else if (quiet_count_r != '1) begin
        quiet_count_r <= quiet_count_r + 1'b1;
      end
      if (wake) sweep_done_r <= 1'b0;
      else if (aside_sweep) sweep_done_r <= 1'b1;
    end
  end

  assign aside_sweep = aside_quiet && (quiet_count_r == '1) && !sweep_done_r;
  assign aside_give_up = aside_quiet && (quiet_count_r == '1) && sweep_done_r;

  // A fatal status ends the entries once no context holds a change, after every earlier change.
  assign aside_push = aside_first_valid &&
      (aside_give_up || aside_expired || (i_fatal && (held == '0))) && cpl_room_push &&
      !wait_push && !head_push;

  // age ticks, counted for a change in a context too, so that retries do not make it young
  assign aside_tick = (tick_count_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (issue_load && (free_index == CONTEXT_W'(c))) begin
        context_age_r[c] <= aside_issue ? aside_due_age : '0;
      end else if (aside_tick && (context_age_r[c] != ASIDE_AGE_W'(ASIDE_AGE_LIMIT))) begin
        context_age_r[c] <= context_age_r[c] + 1'b1;
      end
    end
  end

  always_comb begin
    aside_cpl = '0;
    aside_cpl.tag = aside_first_tag;
    aside_cpl.opcode = aside_first_opcode;
    aside_cpl.status = i_fatal ? STATUS_FATAL : STATUS_CAPACITY;
  end

  // contexts
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      context_free[c] = !held[c] && !i_context_busy[c];
      context_active[c] = (held[c] || i_context_busy[c]) &&
          (context_change_r[c].vrf == candidate.vrf);
    end
    any_free   = |context_free;
    free_index = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (context_free[c]) free_index = CONTEXT_W'(c);
    end
  end

  assign changes_quiet = (lock_held == '0);
  assign o_context_held = held;
  assign all_quiet = changes_quiet && (i_context_busy == '0) && i_publisher_idle;
  assign alone_quiet = all_quiet && waiting_empty;
  assign issue_free = !issue_valid_r || i_change_ready;

  // completion room: one entry kept for the done pulse of each fence or a command run alone
  // A fence is sent only with room for three pushes besides the kept entries, so at most six run.
  assign kept_wide = running_count + (WAIT_INDEX_W + 1)'((head_state_r == HEAD_CONTROL) ||
                                                          (head_state_r == HEAD_CONTROL_WAIT) ||
                                                          (head_state_r == HEAD_RESULT) ||
                                                          (head_state_r == HEAD_RESULT_WAIT));
  assign cpl_kept = CPL_COUNT_W'(kept_wide);
  assign cpl_room_done = (cpl_count_r + cpl_kept) < CPL_FULL;
  assign cpl_room_push = (cpl_count_r + cpl_kept) <= (CPL_FULL - CPL_COUNT_W'(3));

  // examination of the waiting candidate, which goes before the head
  assign candidate_change = candidate_valid && !candidate.fence;
  assign candidate_vrf_busy = (context_active != '0) || aside_vrf_busy;
  assign candidate_open = open_r[candidate.vrf];
  assign candidate_order_fault = ((candidate.opcode == OP_TXN_BEGIN) && candidate_open) ||
      ((candidate.opcode == OP_TXN_COMMIT) && !candidate_open);

  // no later command is examined while a host route is at the table or waits for its context
  assign candidate_later = host_busy && older(host_sequence_r, candidate_sequence);

  always_comb begin
    candidate_remove = 1'b0;
    candidate_run = 1'b0;
    candidate_block = 1'b0;
    wait_issue = 1'b0;
    wait_host_load = 1'b0;
    wait_push = 1'b0;
    wait_cpl = '0;
    wait_cpl.tag = candidate.tag;
    wait_cpl.opcode = candidate.opcode;
    wait_cpl.status = STATUS_OK;
    if (candidate_valid && candidate_later) begin
      candidate_block = 1'b1;
    end else if (candidate_change) begin
      if (wait_lock_held) begin
        candidate_block = 1'b1;
      end else if (i_fatal) begin
        if (cpl_room_push) begin
          candidate_remove = 1'b1;
          wait_push = 1'b1;
          wait_cpl.status = STATUS_FATAL;
        end
      end else if (candidate.host) begin
        if (host_busy) begin
          candidate_block = 1'b1;
        end else begin
          candidate_remove = 1'b1;
          wait_host_load   = 1'b1;
        end
      end else if (!open_issue) begin
        candidate_block = 1'b1;
      end else if (issue_free) begin
        candidate_remove = 1'b1;
        wait_issue = 1'b1;
      end
    end
    // a fence that finds the request register taken is examined again, not blocked
    if (candidate_valid && !candidate_later && candidate.fence) begin
      if (candidate_vrf_busy) begin
        candidate_block = 1'b1;
      end else if (fence_free && cpl_room_push) begin
        if (candidate_order_fault) begin
          candidate_remove = 1'b1;
          wait_push = 1'b1;
          wait_cpl.status = STATUS_TXN_ORDER;
        end else begin
          candidate_run = 1'b1;
        end
      end
    end
  end

  // Any release, fence completion, context that falls idle or host route that leaves the table
  // clears every blocked bit, so the waiting entries are examined again oldest first.
  assign unblock = done_take || fence_done || host_release || aside_push || aside_issue ||
      ((context_busy_r & ~i_context_busy) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      context_busy_r <= '0;
    end else begin
      context_busy_r <= i_context_busy;
    end
  end

  // head progress
  assign control_done = ((head_state_r == HEAD_CONTROL_WAIT) ||
                         ((head_state_r == HEAD_CONTROL) && i_control_ready)) && i_control_done;
  assign result_done = ((head_state_r == HEAD_RESULT_WAIT) ||
                        ((head_state_r == HEAD_RESULT) && i_result_ready)) && i_result_done;

  always_comb begin
    head_state_nxt = head_state_r;
    head_push = 1'b0;
    head_insert = 1'b0;
    head_issue = 1'b0;
    head_host_load = 1'b0;
    head_cpl = '0;
    head_cpl.tag = head_command_r.tag;
    head_cpl.opcode = head_command_r.opcode;
    head_cpl.status = STATUS_OK;
    retire = 1'b0;

    case (head_state_r)
      HEAD_DECIDE: begin
        if (!host_hold) begin
          case (head_kind_r)
            // A failed command waits for every earlier command to complete, so its completion
            // keeps command order whatever its fields name.
            KIND_FAULT: begin
              if (changes_quiet && waiting_empty && cpl_room_push) begin
                head_push = 1'b1;
                head_cpl.status = head_fault_status_r;
                retire = 1'b1;
              end
            end
            KIND_ROUTE: begin
              if (!head_enabled) begin
                if (cpl_room_push) begin
                  head_push = 1'b1;
                  head_cpl.status = STATUS_BAD_COMMAND;
                  retire = 1'b1;
                end
              end else if (head_behind || head_lock_held) begin
                if (!waiting_full) begin
                  head_insert = 1'b1;
                  retire = 1'b1;
                end
              end else if (i_fatal) begin
                if (cpl_room_push) begin
                  head_push = 1'b1;
                  head_cpl.status = STATUS_FATAL;
                  retire = 1'b1;
                end
              end else if (head_host_r) begin
                head_host_load = 1'b1;
                retire = 1'b1;
              end else if (open_issue && issue_free && !candidate_change) begin
                head_issue = 1'b1;
                retire = 1'b1;
              end
            end
            KIND_FENCE: begin
              if (!waiting_full) begin
                head_insert = 1'b1;
                retire = 1'b1;
              end
            end
            KIND_CONTROL: begin
              if (alone_quiet && cpl_room_push) head_state_nxt = HEAD_CONTROL;
            end
            default: begin
              if (alone_quiet && drained_r && cpl_room_push) head_state_nxt = HEAD_RESULT;
            end
          endcase
        end
      end
      HEAD_CONTROL: if (i_control_ready) head_state_nxt = HEAD_CONTROL_WAIT;
      HEAD_RESULT: if (i_result_ready) head_state_nxt = HEAD_RESULT_WAIT;
      default: ;
    endcase

    // the head is never deciding while a host route posts, so they share its completion slot
    if (host_push) begin
      head_push = 1'b1;
      head_cpl.tag = host_command_r.tag;
      head_cpl.opcode = host_command_r.opcode;
      head_cpl.status = host_status;
    end

    if (control_done) begin
      head_push = 1'b1;
      head_cpl.status = i_control_status;
      retire = 1'b1;
    end
    if (result_done) begin
      head_push = 1'b1;
      head_cpl.status = i_result_status;
      retire = 1'b1;
    end

    if (retire) head_state_nxt = HEAD_EMPTY;
    if (load) head_state_nxt = HEAD_DECIDE;
  end

  assign o_cmd_ready = i_rst_n && !host_hold && !head_host_load &&
      ((head_state_r == HEAD_EMPTY) || retire);
  assign load = i_cmd_valid && o_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_state_r <= HEAD_EMPTY;
      sequence_r   <= '0;
    end else begin
      head_state_r <= head_state_nxt;
      if (load) sequence_r <= sequence_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      head_command_r <= '{
          address: i_cmd.address,
          operand_hi: i_cmd.operand_hi,
          operand_lo: i_cmd.operand_lo,
          result: i_cmd.result,
          family: i_cmd.family,
          vrf: i_cmd.vrf,
          tag: i_cmd.tag,
          length: i_cmd.length,
          opcode: i_cmd.opcode
      };
      head_kind_r <= entry_kind;
      head_host_r <= entry_host;
      head_sequence_r <= sequence_r;
      head_fault_status_r <= i_cmd_ecc_error ? STATUS_ECC : STATUS_BAD_COMMAND;
      head_key_r <= lock_key(
          i_cmd.vrf, i_cmd.family, i_cmd.length, i_cmd.address[ADDR_W-1-:ROOT_BITS]
      );
    end
  end

  // issue register, held until the engine takes the change
  assign issue_take = head_issue || wait_issue || host_issue;
  assign issue_load = issue_take || aside_issue;

  always_comb begin
    if (wait_issue) issue_source = candidate;
    else if (host_issue) issue_source = host_command_r;
    else issue_source = head_waiting;
  end

  // A change at the head is not behind a fence that completes in the same cycle, so it takes the
  // open bit that the fence leaves.
  assign issue_staged = (fence_done && (i_control_status == STATUS_OK) &&
                         (i_control_vrf == issue_source.vrf)) ? (running_opcode == OP_TXN_BEGIN) :
      open_r[issue_source.vrf];
  assign unused_fence = issue_source.fence;
  assign unused_host = issue_source.host;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else if (issue_load) begin
      issue_valid_r <= 1'b1;
    end else if (i_change_ready) begin
      issue_valid_r <= 1'b0;
    end
  end

  // a due aside entry keeps the staged flag it was issued with
  always_comb begin
    issue_next = '{
        tag: issue_source.tag,
        opcode: issue_source.opcode,
        vrf: issue_source.vrf,
        family: issue_source.family,
        staged: issue_staged,
        length: issue_source.length,
        address: issue_source.address,
        result: issue_source.result
    };
    issue_next_spilled = issue_source.spilled;
    if (aside_issue) begin
      issue_next = aside_due_change;
      issue_next_spilled = aside_due_spilled;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load) begin
      issue_context_r <= free_index;
      issue_change_r <= issue_next;
      context_change_r[free_index] <= issue_next;
      context_spilled_r[free_index] <= issue_next_spilled;
    end
  end

  // a wake while a context holds its change makes the change due if it is set aside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      context_woken_r <= '0;
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (issue_load && (free_index == CONTEXT_W'(c))) context_woken_r[c] <= 1'b0;
        else if (wake) context_woken_r[c] <= 1'b1;
      end
    end
  end

  // Host routes held by the trie. While there are any, an add only asks the table whether the
  // route is there and then goes to the trie, so no route is ever held in both.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_count_r <= '0;
    end else if (done_take && context_spilled_r[i_done_context] && (i_done_status == STATUS_OK)) begin
      if (context_change_r[i_done_context].opcode == OP_ROUTE_ADD)
        spill_count_r <= spill_count_r + 1'b1;
      else if (context_change_r[i_done_context].opcode == OP_ROUTE_DELETE) begin
        spill_count_r <= spill_count_r - 1'b1;
      end
    end
  end

  // Fences, sent from the waiting set through one request register. Fences of different vrfs can
  // be at the publisher together, and a configuration never meets one, because it waits for an
  // empty waiting set.
  assign fence_done = i_control_done && running_valid;
  assign fence_free = !fence_send_r || i_control_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_send_r <= 1'b0;
    end else if (candidate_run) begin
      fence_send_r <= 1'b1;
    end else if (i_control_ready) begin
      fence_send_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (candidate_run) begin
      fence_op_r  <= (candidate.opcode == OP_TXN_BEGIN) ? CONTROL_BEGIN : CONTROL_COMMIT;
      fence_vrf_r <= candidate.vrf;
    end
  end

  always_comb begin
    fence_cpl = '0;
    fence_cpl.tag = running_tag;
    fence_cpl.opcode = running_opcode;
    fence_cpl.status = i_control_status;
  end

  // enable and open-transaction bits, changed only by successful control commands
  always_comb begin
    enable_nxt = enable_r;
    open_nxt   = open_r;
    if (control_done && (i_control_status == STATUS_OK)) begin
      enable_nxt[{head_command_r.vrf, head_command_r.family}] = head_command_r.operand_lo[0];
    end
    if (fence_done && (i_control_status == STATUS_OK)) begin
      open_nxt[i_control_vrf] = (running_opcode == OP_TXN_BEGIN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      open_r   <= '0;
    end else begin
      enable_r <= enable_nxt;
      open_r   <= open_nxt;
    end
  end

  // The drained flag follows the drain report of the epoch that was current at the last flip.
  // Epoch numbers wrap every four epochs, so a later compare against the current epoch is unsafe.
  always_comb begin
    drained_nxt = drained_r;
    if (i_flip) begin
      drained_nxt = 1'b0;
    end else if (i_drain_valid && (i_drain_epoch == drain_target_r)) begin
      drained_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_r <= 1'b1;
      drain_target_r <= '0;
    end else begin
      drained_r <= drained_nxt;
      if (i_flip) drain_target_r <= i_epoch;
    end
  end

  // Completion queue. The engine, a fence, the waiting set and the head can each post in one
  // cycle, and they are written in that order so that changes of one key keep command order. A
  // delete set aside posts nothing, and the aside set posts only when the waiting set and the
  // head do not.
  assign o_done_ready = i_rst_n && cpl_room_done;
  assign cpl_pop = o_cpl_valid && i_cpl_ready;
  assign cpl_pushes = CPL_COUNT_W'(done_take && !set_aside) + CPL_COUNT_W'(fence_done) +
      CPL_COUNT_W'(wait_push) + CPL_COUNT_W'(head_push) + CPL_COUNT_W'(aside_push);

  always_comb begin
    done_cpl = '0;
    done_cpl.tag = context_change_r[i_done_context].tag;
    done_cpl.opcode = context_change_r[i_done_context].opcode;
    done_cpl.status = i_done_status;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_write_r <= '0;
      cpl_read_r  <= '0;
      cpl_count_r <= '0;
    end else begin
      cpl_write_r <= cpl_write_r + CPL_INDEX_W'(cpl_pushes);
      cpl_read_r  <= cpl_read_r + CPL_INDEX_W'(cpl_pop);
      cpl_count_r <= cpl_count_r + cpl_pushes - CPL_COUNT_W'(cpl_pop);
    end
  end

  assign fence_slot = cpl_write_r + CPL_INDEX_W'(done_take && !set_aside);
  assign wait_slot  = fence_slot + CPL_INDEX_W'(fence_done);
  assign head_slot  = wait_slot + CPL_INDEX_W'(wait_push);
  assign aside_slot = head_slot + CPL_INDEX_W'(head_push);

  always_ff @(posedge i_clk) begin
    if (done_take && !set_aside) cpl_entry_r[cpl_write_r] <= done_cpl;
    if (fence_done) cpl_entry_r[fence_slot] <= fence_cpl;
    if (wait_push) cpl_entry_r[wait_slot] <= wait_cpl;
    if (head_push) cpl_entry_r[head_slot] <= head_cpl;
    if (aside_push) cpl_entry_r[aside_slot] <= aside_cpl;
  end

  assign o_cpl_valid = i_rst_n && (cpl_count_r != '0);
  assign o_cpl = cpl_entry_r[cpl_read_r];

  // requests
  assign o_change_valid = i_rst_n && issue_valid_r;
  assign o_change_context = issue_context_r;
  assign o_change = issue_change_r;

  assign o_control_valid = i_rst_n && ((head_state_r == HEAD_CONTROL) || fence_send_r);

  always_comb begin
    o_control = '0;
    if (fence_send_r) begin
      o_control.op  = fence_op_r;
      o_control.vrf = fence_vrf_r;
    end else begin
      o_control.op = CONTROL_CONFIGURE;
      o_control.vrf = head_command_r.vrf;
      o_control.family = head_command_r.family;
      o_control.enable = head_command_r.operand_lo[0];
      o_control.direct = head_command_r.operand_lo[1];
      o_control.direct_index = head_command_r.operand_lo[3:2];
      o_control.miss_action = action_e'(head_command_r.operand_lo[5:4]);
    end
  end

  // Host routes, one at a time, from the head or from the waiting set once first of their key.
  // A route the table does not take is issued to a context as an ordinary change, and until then
  // no later command is decided or examined.
  assign host_busy = (host_state_r != HOST_IDLE);
  assign host_hold = host_busy || wait_host_load;
  assign host_load = head_host_load || wait_host_load;
  assign host_release = host_busy && (host_state_nxt == HOST_IDLE);

  always_comb begin
    host_state_nxt = host_state_r;
    host_issue = 1'b0;
    host_push = 1'b0;
    host_status = i_host_done_status;
    case (host_state_r)
      HOST_IDLE: if (host_load) host_state_nxt = HOST_SEND;
      HOST_SEND: if (i_host_ready) host_state_nxt = HOST_WAIT;
      HOST_WAIT: begin
        if (host_spill) begin
          host_state_nxt = HOST_ISSUE;
        end else if (host_done) begin
          host_push = 1'b1;
          host_state_nxt = HOST_IDLE;
        end
      end
      default: begin
        if (i_fatal) begin
          if (cpl_room_push) begin
            host_push = 1'b1;
            host_status = STATUS_FATAL;
            host_state_nxt = HOST_IDLE;
          end
        end else if (open_issue && issue_free && !wait_issue) begin
          host_issue = 1'b1;
          host_state_nxt = HOST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_state_r <= HOST_IDLE;
    end else begin
      host_state_r <= host_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_load) begin
      host_command_r  <= wait_host_load ? candidate : head_waiting;
      host_sequence_r <= wait_host_load ? candidate_sequence : head_sequence_r;
    end
    if (host_spill) begin
      host_command_r.host <= 1'b0;
      host_command_r.spilled <= 1'b1;
    end
  end

  assign o_host_valid = i_rst_n && (host_state_r == HOST_SEND);
  assign o_host_done_ready = i_rst_n && (host_state_r == HOST_WAIT) && cpl_room_push;
  assign host_done = i_host_done_valid && o_host_done_ready;
  assign host_spill = host_done && (((host_command_r.opcode == OP_ROUTE_ADD) &&
                                     (i_host_done_status == STATUS_CAPACITY)) ||
                                    ((host_command_r.opcode != OP_ROUTE_ADD) &&
                                     (i_host_done_status == STATUS_NOT_FOUND)));

  always_comb begin
    o_host = '0;
    case (host_command_r.opcode)
      OP_ROUTE_ADD: o_host.op = HOST_INSERT;
      OP_ROUTE_MODIFY: o_host.op = HOST_MODIFY;
      default: o_host.op = HOST_DELETE;
    endcase
    o_host.vrf = host_command_r.vrf;
    o_host.family = host_command_r.family;
    o_host.staged = open_r[host_command_r.vrf];
    o_host.probe = (host_command_r.opcode == OP_ROUTE_ADD) && (spill_count_r != '0);
    o_host.address = host_command_r.address;
    o_host.result = host_command_r.result;
  end

  assign o_result_valid = i_rst_n && (head_state_r == HEAD_RESULT);

  always_comb begin
    o_result = '0;
    o_result.opcode = head_command_r.opcode;
    o_result.operand_hi = head_command_r.operand_hi;
    o_result.operand_lo = head_command_r.operand_lo;
    o_result.address = head_command_r.address;
  end

  // assertions
`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_control_valid, o_result_valid, o_host_valid}
  ));

  a_host_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_host_valid && !i_host_ready) |=> (o_host_valid && $stable(
      o_host
  )));

  a_host_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host_done_valid |-> (host_state_r == HOST_WAIT));

  a_host_first_of_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_host_load |-> (!head_lock_held && !head_behind)) and
      (wait_host_load |-> !wait_lock_held));

  a_host_push_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    host_push |-> ((head_state_r != HEAD_CONTROL_WAIT) && (head_state_r != HEAD_RESULT_WAIT) &&
                   !control_done && !result_done));

  a_change_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_change_valid && !i_change_ready) |=>
      (o_change_valid && $stable(
      o_change
  ) && $stable(
      o_change_context
  )));

  a_control_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_control_valid && !i_control_ready) |=> (o_control_valid && $stable(
      o_control
  )));

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_result_valid && !i_result_ready) |=> (o_result_valid && $stable(
      o_result
  )));

  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cpl_valid && !i_cpl_ready) |=> (o_cpl_valid && $stable(
      o_cpl
  )));

  a_issue_to_idle_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_take |-> (!held[free_index] && !i_context_busy[free_index]));

  a_change_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_change_valid |-> held[o_change_context]);

  a_issue_key_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_issue |-> (!head_lock_held && !head_behind)) and (wait_issue |-> !wait_lock_held));

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {head_issue, wait_issue, host_issue, aside_issue}
  ));

  a_aside_issue_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aside_issue |-> (!held[free_index] && !i_context_busy[free_index]));

  // every held context can still set its change aside
  a_aside_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'($countones(
      held
  )) + 32'(aside_count)) <= ASIDE_ENTRIES);

  a_set_aside_delete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    set_aside |-> (context_change_r[i_done_context].opcode == OP_ROUTE_DELETE));

  a_aside_push_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aside_push |-> !wait_push && !head_push);

  a_done_from_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> held[i_done_context]);

  a_control_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_control_done |-> (running_valid || (head_state_r == HEAD_CONTROL_WAIT) ||
                        ((head_state_r == HEAD_CONTROL) && i_control_ready)));

  a_configure_without_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_state_r == HEAD_CONTROL) || (head_state_r == HEAD_CONTROL_WAIT) |->
      !running_valid && !fence_send_r);

  a_result_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_done |-> ((head_state_r == HEAD_RESULT_WAIT) ||
                       ((head_state_r == HEAD_RESULT) && i_result_ready)));

  a_alone_with_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((head_state_r == HEAD_CONTROL) || (head_state_r == HEAD_CONTROL_WAIT) ||
     (head_state_r == HEAD_RESULT) || (head_state_r == HEAD_RESULT_WAIT)) |->
      (changes_quiet && waiting_empty && !host_busy));

  a_fence_send_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate_run |-> !candidate_vrf_busy);

  // changes of the vrf wait behind the fence, so none can start while it runs
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_fence_assertions
    for (genvar e = 0; e < WAIT_ENTRIES; e++) begin : g_entry
      a_fence_vrf_quiet :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (u_waiting.running_r[e] && held[c]) |-> (context_change_r[c].vrf != u_waiting.entry_r[e].vrf));
    end
  end

  a_fence_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_send_r |-> running_valid);

  a_result_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((head_state_r == HEAD_DECIDE) && (head_state_nxt == HEAD_RESULT)) |-> drained_r);

  a_cpl_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cpl_count_r + cpl_pushes) <= CPL_FULL);

  a_cpl_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(cpl_count_r) + 32'(kept_wide)) <= 32'(CPL_FULL));

  a_cpl_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cpl_write_r - cpl_read_r) == CPL_INDEX_W'(cpl_count_r));

  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> ((head_state_r == HEAD_EMPTY) || retire));
`endif

endmodule
