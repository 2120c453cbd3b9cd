module kl_root_sequencer
  import kl_pkg::*;
  import kl_update_pkg::*;
  import kl_root_pkg::*;
#(
    parameter int unsigned CHAIN_DEPTH = 256,
    parameter int unsigned CHAINS = 4,
    parameter int unsigned DRAIN_THRESHOLD = 128,
    localparam int unsigned CHAIN_INDEX_W = (CHAINS > 1) ? $clog2(CHAINS) : 1,
    localparam int unsigned CHAIN_LEVEL_W = $clog2(CHAIN_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // jobs
    input  logic                         i_edit_valid,
    output logic                         o_edit_ready,
    input  root_edit_t                   i_edit,
    input  logic                         i_control_valid,
    output logic                         o_control_ready,
    input  control_t                     i_control,
    output logic                         o_idle,
    output logic                         o_draining,
    output publisher_state_e             o_state,
    output job_e                         o_job,
    output root_edit_t                   o_edit,
    output logic             [VRF_W-1:0] o_vrf,
    output logic                         o_family,
    output status_e                      o_status,
    output logic                         o_issued,
    output logic                         o_copy_return,

    // groups and reports
    output logic [   FOLD_W-1:0]                o_group_last,
    output logic [     FOLD-1:0][CONTEXT_W-1:0] o_group_context,
    output logic [     FOLD-1:0]                o_group_refused,
    output logic [     FOLD-1:0]                o_group_removal,
    output logic [ROOT_BITS-1:0]                o_edit_first,
    output logic                                o_main_post,
    output logic                                o_report_go,
    input  logic                                i_member_last,

    // flip waiters
    output logic [VRF_W-1:0] o_drain_vrf,
    input  logic             i_edit_vrf_busy,
    input  logic             i_control_vrf_busy,
    input  logic             i_drain_vrf_busy,
    input  logic             i_job_vrf_busy,
    input  logic             i_waiter_free,
    input  logic             i_waiters_empty,
    input  logic             i_report_waiting,
    input  logic             i_rewrite_due,
    output logic             o_handoff,

    // descriptor copy and descriptor writes
    input  root_copy_entry_t [FAMILIES-1:0] i_current,
    input  logic             [FAMILIES-1:0] i_current_error,
    output root_copy_entry_t                o_updated,
    output logic                            o_descriptor_family,
    input  logic                            i_node_take,

    // run-list record
    input logic    i_record_end,
    input logic    i_record_error,
    input status_e i_record_failure,
    input logic    i_write_failed,
    input status_e i_write_failure,

    // builder and emission
    input  logic                                                   i_builder_edit_done,
    input  logic                                                   i_builder_capacity,
    input  logic                                                   i_builder_error,
    input  logic         [       RUN_COUNT_W-1:0]                  i_builder_edit_runs,
    input  node_format_e                                           i_builder_format,
    input  logic         [  RUN_LINE_COUNT_W-1:0]                  i_builder_run_lines,
    input  logic                                                   i_emit_done,
    input  logic                                                   i_free_now,
    input  logic                                                   i_line_dropped,
    input  logic                                                   i_alloc_done,
    input  node_ptr_t                                              i_new_root,
    output logic         [       RUN_COUNT_W-1:0]                  o_new_runs,
    output node_format_e                                           o_new_format,
    output logic         [  RUN_LINE_COUNT_W-1:0]                  o_new_lines,
    input  logic                                                   i_run_line_valid,
    input  logic         [      LINE_INDEX_W-1:0]                  i_run_line_index,
    input  logic         [       ROOT_LINE_W-1:0]                  i_run_line,
    input  logic         [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] i_new_run_line,

    // retire lists
    output node_ptr_t                                           o_old_root,
    output logic      [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] o_old_run_line,
    output logic      [          RETIRE_W-1:0]                  o_retire_count,
    output logic      [          RETIRE_W-1:0]                  o_main_retire_count,
    output logic                                                o_retire_deferred,
    input  logic                                                i_retire_done,

    // allocator
    output logic                   o_reserve_valid,
    input  logic                   i_reserve_ready,
    output logic                   o_reserve_check,
    input  logic                   i_reserve_granted,
    input  logic                   i_reserve_wait,
    input  logic                   i_reserve_capacity,
    output logic                   o_reserve_bound,
    output logic [RUN_COUNT_W-1:0] o_bound_runs,
    output logic                   o_return_valid,
    output logic                   o_return_all,

    // flips
    output logic o_flip_req_valid,
    input  logic i_flip_req_ready,

    // transaction chains
    input  logic                     i_chain_hit,
    input  logic                     i_chain_full,
    input  logic [CHAIN_INDEX_W-1:0] i_chain_index,
    input  logic [CHAIN_LEVEL_W-1:0] i_chain_level,
    output logic [CHAIN_INDEX_W-1:0] o_chain_index,
    output logic                     o_chain_open,

    // overlay drain: the capture job, the walk beside other jobs, and the publication
    output logic                        o_capture_start,
    output logic                        o_capture_end,
    output logic                        o_capture_ok,
    input  logic                        i_drain_walk_done,
    input  logic                        i_drain_walk_failed,
    output logic                        o_drain_again,
    output logic                        o_drain_release,
    output logic                        o_edit_mark,
    output logic                        o_edit_settle,
    input  logic [NUM_DIRECT_ROOTS-1:0] i_root_clean,
    input  logic                        i_rebuild_busy,
    input  logic                        i_drain_again
);

  localparam logic [ROOT_BITS-1:0] FULL_RANGE = '1;

  // a staged edit leaves room for its own root lines and for the units the engine hands over
  localparam int unsigned CHAIN_ENGINE_UNITS = 64;
  localparam int unsigned CHAIN_EDIT_ROOM = RETIRE_UNITS + CHAIN_ENGINE_UNITS;

  function automatic logic table_empty(root_copy_entry_t entry);
    return (entry.runs == '0) && !entry.descriptor.default_valid;
  endfunction

  function automatic logic [RUN_LINE_COUNT_W-1:0] lines_for(logic [RUN_COUNT_W-1:0] runs);
    return RUN_LINE_COUNT_W'((runs + RUN_COUNT_W'(ENTRIES_PER_LINE - 1)) >> WORD_INDEX_W);
  endfunction

  logic running_r;
  logic active;
  publisher_state_e state_r;

  // job
  job_e job_r;
  // verilator lint_off UNUSEDSIGNAL
  // the vrf and family of a request are kept in vrf_r and family_r
  root_edit_t edit_r;
  control_t control_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [VRF_W-1:0] vrf_r;
  logic family_r;
  logic staged_r;
  status_e status_r;
  logic [1:0] wait_r;
  logic edit_take;
  logic control_take;
  logic intake_open;
  logic fold_open;
  logic fold_ready;
  logic fold_take;
  logic [ROOT_BITS-1:0] fold_first;
  logic [ROOT_BITS-1:0] edit_first_r;
  logic [FOLD_W-1:0] group_last_r;
  logic [FOLD-1:0][CONTEXT_W-1:0] group_context_r;
  logic [FOLD-1:0] group_refused_r;
  logic [FOLD-1:0] group_removal_r;
  logic main_post;
  logic report_go;
  logic report_held;
  logic handed_r;
  logic issued_r;
  logic retried_r;

  // configuration
  root_copy_entry_t [FAMILIES-1:0] current;
  logic [FAMILIES-1:0] current_error;
  root_copy_entry_t updated_r;
  logic kind_change;
  logic both_empty;
  logic direct_taken;
  logic [1:0] empty_pair;
  logic [NUM_DIRECT_ROOTS-1:0] owner_valid_r;
  logic [NUM_DIRECT_ROOTS-1:0][VRF_W:0] owner_key_r;

  // builder cache
  logic cache_valid_r;
  logic [VRF_W:0] cache_key_r;
  logic cached;

  // new and current roots
  logic [RUN_COUNT_W-1:0] new_runs_r;
  node_format_e new_format_r;
  logic [RUN_LINE_COUNT_W-1:0] new_lines_r;
  logic new_empty_r;
  logic [RUN_COUNT_W-1:0] old_runs_r;
  node_ptr_t old_root_r;
  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] old_run_line_r;
  logic allocated_r;

  // descriptors and flips
  logic descriptor_family_r;
  logic descriptor_both_r;
  publisher_state_e rewrite_return_r;
  logic reserve_valid_r;
  logic group_grows;
  logic bound_r;
  logic held_r;
  logic [RUN_COUNT_W-1:0] bound_runs_r;
  logic [RUN_COUNT_W+FOLD_W:0] bound_sum;
  logic [RUN_COUNT_W-1:0] bound_runs;
  logic flip_valid_r;

  // retire list
  logic [RETIRE_W-1:0] retire_count;
  logic retire_deferred;

  // chains
  logic [CHAIN_INDEX_W-1:0] chain_index_r;

  // overlay drain
  logic drain_pending_r;
  logic [VRF_W-1:0] drain_vrf_r;
  logic drain_family_r;
  logic drain_other_r;
  logic [FAMILIES-1:0] commit_drain;
  logic drain_open_r;
  logic [VRF_W-1:0] open_vrf_r;
  logic open_family_r;
  logic publish_blocked_r;
  logic capture_ready;
  logic publish_ready;
  logic drain_job_ready;
  logic drain_request;
  logic request_family;
  logic request_other;
  logic [FAMILIES-1:0] family_draining;
  logic [FAMILIES-1:0] overlay_held;
  logic drain_kept_r;
  root_edit_t settle_edit;

  assign current = i_current;
  assign current_error = i_current_error;

  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

  // intake, one job at a time
  // Ports are gated with the reset as well, so nothing transfers in the first cycle of a reset
  // before the registers have cleared. A job of a vrf whose flip is still outstanding waits,
  // because its pending bank is about to become the active one. A job of another vrf goes ahead
  // of a due rewrite, so that its flip request can still join the next descriptor slot.
  assign active = running_r && i_rst_n;
  assign intake_open = active && (state_r == STATE_IDLE) && !drain_job_ready;
  assign o_edit_ready = (intake_open && !i_edit_vrf_busy) || fold_ready;
  assign o_control_ready = intake_open && !i_edit_valid && !i_control_vrf_busy;
  assign edit_take = i_edit_valid && intake_open && !i_edit_vrf_busy;

  // Once an edit of the rebuild is applied, a queued edit of the same table that is neither
  // staged nor a default route is applied on top of it before the reservation.
  assign fold_open = active && (state_r == STATE_EDIT) && (job_r == JOB_EDIT) &&
      i_builder_edit_done && !i_builder_error && !staged_r && (group_last_r != FOLD_W'(FOLD - 1)) &&
      !(i_builder_capacity && (group_last_r == '0));
  assign fold_ready = fold_open && (i_edit.vrf == vrf_r) && (i_edit.family == family_r) &&
      (i_edit.kind != EDIT_DEFAULT) && !i_edit.staged;
  assign fold_take = i_edit_valid && fold_ready;
  assign fold_first = i_edit.prefix & ~(FULL_RANGE >> i_edit.length);
  assign control_take = i_control_valid && o_control_ready;
  assign o_idle = running_r && (state_r == STATE_IDLE) && !drain_job_ready && i_waiters_empty;
  assign o_draining = drain_pending_r || drain_open_r;

  // Drain jobs go ahead of intake: the capture of a queued overlay once no drain is open, and the
  // publication once the walk is done and the vrf has no open transaction.
  assign capture_ready = drain_pending_r && !drain_open_r && !i_drain_vrf_busy;
  assign publish_ready = drain_open_r && i_drain_walk_done && !publish_blocked_r &&
      !i_drain_vrf_busy;
  assign drain_job_ready = active && (capture_ready || publish_ready);

  // the settling pass is an edit over the whole range that changes no run
  always_comb begin
    settle_edit = '0;
    settle_edit.kind = EDIT_RUNS;
    settle_edit.vrf = open_vrf_r;
    settle_edit.family = open_family_r;
    settle_edit.child_mode = CHILD_PASS;
  end

  always_ff @(posedge i_clk) begin
    if (fold_take) begin
      edit_r <= i_edit;
      if (fold_first < edit_first_r) edit_first_r <= fold_first;
    end else if (edit_take) begin
      edit_r <= i_edit;
      vrf_r <= i_edit.vrf;
      family_r <= i_edit.family;
      edit_first_r <= fold_first;
    end else if (control_take) begin
      control_r <= i_control;
      vrf_r <= i_control.vrf;
      family_r <= i_control.family;
    end else if ((state_r == STATE_IDLE) && drain_job_ready) begin
      vrf_r <= drain_open_r ? open_vrf_r : drain_vrf_r;
      family_r <= drain_open_r ? open_family_r : drain_family_r;
      edit_r <= settle_edit;
      edit_first_r <= '0;
    end
  end

  // configuration rules
  assign kind_change = (current[family_r].descriptor.direct != control_r.direct) ||
      (control_r.direct && (current[family_r].descriptor.direct_index != control_r.direct_index));
  // A direct-root family is empty only when its overlay holds no run and no entry of its root
  // holds a leaf or child, and no drain of it is queued or open. A family refused only for the
  // runs of its overlay has a drain queued, so a later configuration can succeed.
  always_comb begin
    for (int unsigned f = 0; f < FAMILIES; f++) begin
      family_draining[f] = (drain_open_r && (open_vrf_r == vrf_r) && (open_family_r == f[0])) ||
          (drain_pending_r && (drain_vrf_r == vrf_r) &&
           ((drain_family_r == f[0]) || drain_other_r));
      empty_pair[f] = table_empty(current[f]) &&
          !(current[f].descriptor.direct &&
            (!i_root_clean[current[f].descriptor.direct_index] || family_draining[f]));
      overlay_held[f] = current[f].descriptor.direct && (current[f].runs != '0) &&
          !family_draining[f];
    end
  end

  assign both_empty = empty_pair == '1;

  // A commit leaves every staged run in its overlays, so an overlay that ends above the threshold
  // is drained before the next job, as after a published edit.
  always_comb begin
    for (int unsigned f = 0; f < FAMILIES; f++) begin
      commit_drain[f] = current[f].descriptor.direct &&
          (current[f].runs > RUN_COUNT_W'(DRAIN_THRESHOLD)) && !family_draining[f];
    end
  end
  assign direct_taken = control_r.direct && owner_valid_r[control_r.direct_index] &&
      (owner_key_r[control_r.direct_index] != {vrf_r, family_r});

  // Direct-root owners. A root is given up only with every entry empty, because the entries are
  // not cleared when the owner gives it up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= '0;
    end else if ((state_r == STATE_DECIDE) && (job_r == JOB_CONFIGURE) && !i_chain_hit &&
                 !direct_taken && !(kind_change && !both_empty)) begin
      if (current[family_r].descriptor.direct) begin
        owner_valid_r[current[family_r].descriptor.direct_index] <= 1'b0;
      end
      if (control_r.direct) begin
        owner_valid_r[control_r.direct_index] <= 1'b1;
        owner_key_r[control_r.direct_index]   <= {vrf_r, family_r};
      end
    end
  end
  assign cached = cache_valid_r && (cache_key_r == {vrf_r, family_r}) &&
      (current[family_r].runs != '0);

  // main control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      wait_r <= '0;
      status_r <= STATUS_OK;
      staged_r <= 1'b0;
      cache_valid_r <= 1'b0;
      retried_r <= 1'b0;
      issued_r <= 1'b0;
      reserve_valid_r <= 1'b0;
      bound_r <= 1'b0;
      held_r <= 1'b0;
      flip_valid_r <= 1'b0;
      new_empty_r <= 1'b0;
      allocated_r <= 1'b0;
      descriptor_family_r <= 1'b0;
      descriptor_both_r <= 1'b0;
      drain_pending_r <= 1'b0;
      drain_other_r <= 1'b0;
      drain_open_r <= 1'b0;
      publish_blocked_r <= 1'b0;
      handed_r <= 1'b0;
      group_last_r <= '0;
      group_refused_r <= '0;
      rewrite_return_r <= STATE_IDLE;
    end else begin
      case (state_r)
        STATE_IDLE: begin
          status_r <= STATUS_OK;
          retried_r <= 1'b0;
          issued_r <= 1'b0;
          new_empty_r <= 1'b0;
          staged_r <= 1'b0;
          allocated_r <= 1'b0;
          handed_r <= 1'b0;
          group_last_r <= '0;
          group_refused_r <= '0;
          group_context_r[0] <= i_edit.context_index;
          group_removal_r[0] <= i_edit.removal;
          if (drain_job_ready) begin
            job_r   <= drain_open_r ? JOB_DRAIN : JOB_CAPTURE;
            state_r <= STATE_COPY_READ;
          end else if (edit_take) begin
            job_r   <= JOB_EDIT;
            state_r <= STATE_COPY_READ;
          end else if (control_take) begin
            case (i_control.op)
              CONTROL_BEGIN: job_r <= JOB_BEGIN;
              CONTROL_COMMIT: job_r <= JOB_COMMIT;
              default: job_r <= JOB_CONFIGURE;
            endcase
            state_r <= STATE_COPY_READ;
          end else if (i_rewrite_due) begin
            rewrite_return_r <= STATE_IDLE;
            descriptor_family_r <= 1'b0;
            state_r <= STATE_REWRITE;
          end
        end

        STATE_COPY_READ: begin
          state_r <= STATE_COPY_WAIT;
          wait_r  <= 2'd1;
        end

        STATE_COPY_WAIT: begin
          if (wait_r == '0) state_r <= STATE_DECIDE;
          else wait_r <= wait_r - 2'd1;
        end

        STATE_DECIDE: begin
          chain_index_r <= i_chain_index;
          updated_r <= current[family_r];
          old_runs_r <= current[family_r].runs;
          old_root_r <= current[family_r].descriptor.root;
          case (job_r)
            JOB_CONFIGURE: begin
              if (i_chain_hit || direct_taken || (kind_change && !both_empty)) begin
                status_r <= STATUS_BUSY;
                state_r  <= STATE_REPORT;
              end else begin
                updated_r.descriptor.valid <= control_r.enable;
                updated_r.descriptor.direct <= control_r.direct;
                updated_r.descriptor.direct_index <= control_r.direct_index;
                updated_r.descriptor.miss_action <= control_r.miss_action;
                state_r <= STATE_COPY_WRITE;
              end
            end
            JOB_BEGIN: begin
              if (i_chain_hit) status_r <= STATUS_TXN_ORDER;
              else if (i_chain_full) status_r <= STATUS_BUSY;
              state_r <= STATE_REPORT;
            end
            // The staged edits wrote the pending descriptors and the last flip's rewrite wrote the
            // rest, so a commit writes them only to poison a word that the copy read uncorrectable.
            JOB_COMMIT: begin
              if (!i_chain_hit) begin
                status_r <= STATUS_TXN_ORDER;
                state_r  <= STATE_REPORT;
              end else if (current_error != '0) begin
                descriptor_family_r <= 1'b0;
                descriptor_both_r <= 1'b1;
                state_r <= STATE_DESCRIPTOR;
              end else begin
                state_r <= STATE_FLIP;
              end
            end
            // The capture copies the overlay for the walk, which runs beside later jobs.
            JOB_CAPTURE: begin
              drain_pending_r <= drain_other_r;
              drain_family_r  <= !family_r;
              drain_other_r   <= 1'b0;
              if (i_chain_hit || !current[family_r].descriptor.direct ||
                  (current[family_r].runs == '0)) begin
                status_r <= STATUS_BUSY;
                state_r  <= STATE_REPORT;
              end else begin
                drain_open_r <= 1'b1;
                open_vrf_r <= vrf_r;
                open_family_r <= family_r;
                publish_blocked_r <= 1'b0;
                state_r <= STATE_OPEN;
              end
            end
            // The publication waits for a commit while the vrf has an open transaction.
            JOB_DRAIN: begin
              if (i_chain_hit) begin
                publish_blocked_r <= 1'b1;
                status_r <= STATUS_BUSY;
                state_r <= STATE_REPORT;
              end else if (i_drain_walk_failed || !current[family_r].descriptor.direct ||
                           (current[family_r].runs == '0)) begin
                status_r <= STATUS_BUSY;
                state_r  <= STATE_REPORT;
              end else begin
                state_r <= STATE_REBUILD;
              end
            end
            default: begin
              staged_r <= edit_r.staged && i_chain_hit;
              if (edit_r.kind == EDIT_DEFAULT) begin
                updated_r.descriptor.default_valid <= edit_r.leaf_valid;
                updated_r.descriptor.default_result <= edit_r.leaf_valid ? edit_r.leaf_result : '0;
                state_r <= STATE_COPY_WRITE;
              end else if (edit_r.staged && i_chain_hit &&
                           (32'(i_chain_level) + CHAIN_EDIT_ROOM > CHAIN_DEPTH)) begin
                status_r <= STATUS_CAPACITY;
                state_r  <= STATE_REPORT;
              end else begin
                bound_r <= 1'b1;
                bound_runs_r <= bound_runs;
                state_r <= STATE_RESERVE;
              end
            end
          endcase
        end

        STATE_OPEN: begin
          if (i_record_end) begin
            if (i_record_error) begin
              status_r <= i_record_failure;
              state_r  <= STATE_REPORT;
            end else if ((job_r != JOB_CAPTURE) && cached) begin
              state_r <= STATE_EDIT;
            end else begin
              state_r <= STATE_LOAD;
            end
          end
        end

        // Entries read uncorrectable are rebuilt from the records before the flip, and a drain
        // with none listed passes through at once. When the list had no room for some of them,
        // the walk runs again and the job ends.
        STATE_REBUILD: begin
          if (!i_rebuild_busy) begin
            if (i_drain_again) begin
              status_r <= STATUS_BUSY;
              state_r  <= STATE_REPORT;
            end else begin
              bound_r <= 1'b1;
              bound_runs_r <= bound_runs;
              state_r <= STATE_RESERVE;
            end
          end
        end

        STATE_LOAD: begin
          if (job_r != JOB_CAPTURE) cache_valid_r <= 1'b0;
          if (current[family_r].runs == '0) begin
            state_r <= STATE_EDIT;
          end else if (i_record_end) begin
            if (i_record_error) status_r <= i_record_failure;
            state_r <= (i_record_error || (job_r == JOB_CAPTURE)) ? STATE_CLOSE : STATE_EDIT;
          end
        end

        STATE_EDIT: begin
          issued_r <= 1'b1;
          if (i_builder_edit_done) begin
            issued_r <= 1'b0;
            if (i_builder_error) begin
              // The list ram failed, so the list is loaded again from its record once. Folded
              // edits cannot be replayed, so a group fails instead.
              cache_valid_r <= 1'b0;
              if (retried_r || (group_last_r != '0)) begin
                status_r <= STATUS_FATAL;
                state_r  <= STATE_CLOSE;
              end else begin
                retried_r <= 1'b1;
                state_r   <= STATE_LOAD;
              end
            end else if (i_builder_capacity && (group_last_r == '0)) begin
              status_r <= STATUS_CAPACITY;
              state_r  <= STATE_CLOSE;
            end else begin
              // a folded edit refused for capacity leaves the list as the group had it
              cache_valid_r <= 1'b0;
              if (i_builder_capacity) group_refused_r[group_last_r] <= 1'b1;
              else new_runs_r <= i_builder_edit_runs;
              if (fold_take) begin
                group_last_r <= group_last_r + FOLD_W'(1);
                group_context_r[group_last_r+FOLD_W'(1)] <= i_edit.context_index;
                group_removal_r[group_last_r+FOLD_W'(1)] <= i_edit.removal;
              end else begin
                state_r <= STATE_RESERVE;
              end
            end
          end
        end

        // Units for the largest node the job can build are reserved before the record is
        // opened, so a wait holds nothing. When that bound is refused for capacity the exact
        // units are reserved once the edit is applied.
        STATE_RESERVE: begin
          new_format_r <= i_builder_format;
          new_lines_r  <= i_builder_run_lines;
          if (held_r) begin
            state_r <= STATE_RESERVE_WAIT;
          end else begin
            reserve_valid_r <= 1'b1;
            if (reserve_valid_r && i_reserve_ready) begin
              reserve_valid_r <= 1'b0;
              state_r <= STATE_RESERVE_WAIT;
            end
          end
        end

        STATE_RESERVE_WAIT: begin
          if (held_r) begin
            held_r  <= 1'b0;
            state_r <= STATE_ALLOC;
          end else if (i_reserve_granted) begin
            bound_r <= 1'b0;
            held_r  <= bound_r;
            state_r <= bound_r ? STATE_OPEN : STATE_ALLOC;
          end else if (i_reserve_capacity) begin
            bound_r <= 1'b0;
            if (bound_r) begin
              state_r <= STATE_OPEN;
            end else begin
              // the deletes of a refused edit job send their edits again
              status_r <= (job_r == JOB_EDIT) ? STATUS_RETRY : STATUS_CAPACITY;
              state_r  <= STATE_CLOSE;
            end
          end else if (i_reserve_wait) begin
            state_r <= STATE_RESERVE;
          end
        end

        STATE_ALLOC: begin
          allocated_r <= 1'b1;
          if (i_alloc_done) state_r <= STATE_EMIT;
        end

        STATE_EMIT: begin
          issued_r <= 1'b1;
          if (i_emit_done && !i_free_now) begin
            issued_r <= 1'b0;
            state_r  <= STATE_CLOSE;
          end
          if (i_line_dropped) new_empty_r <= 1'b1;
        end

        STATE_CLOSE: begin
          if (i_record_end) begin
            if (status_r == STATUS_OK) begin
              if (i_write_failed) status_r <= i_write_failure;
              else if (i_record_error) status_r <= i_record_failure;
            end
            if ((status_r != STATUS_OK) || i_record_error || i_write_failed) begin
              if (job_r != JOB_CAPTURE) cache_valid_r <= 1'b0;
              state_r <= STATE_REPORT;
            end else if (job_r == JOB_CAPTURE) begin
              state_r <= STATE_REPORT;
            end else begin
              updated_r.runs <= new_empty_r ? '0 : new_runs_r;
              updated_r.descriptor.root_valid <= !new_empty_r;
              updated_r.descriptor.root <= new_empty_r ? '0 : i_new_root;
              state_r <= STATE_COPY_WRITE;
            end
          end
        end

        // The other family's pending descriptor already equals its active one, because every
        // flip is followed by a rewrite of both. A word read uncorrectable is written anyway.
        STATE_COPY_WRITE: begin
          descriptor_both_r <= current_error[!family_r];
          descriptor_family_r <= current_error[!family_r] ? 1'b0 : family_r;
          state_r <= STATE_DESCRIPTOR;
        end

        STATE_DESCRIPTOR: begin
          if (i_node_take) begin
            if (descriptor_both_r && !descriptor_family_r) descriptor_family_r <= 1'b1;
            else if (staged_r) state_r <= STATE_REPORT;
            else state_r <= STATE_FLIP;
          end
        end

        // every job hands its flip to a waiter, a commit with its chain
        STATE_FLIP: begin
          if (flip_valid_r) begin
            if (i_flip_req_ready) begin
              flip_valid_r <= 1'b0;
              handed_r <= 1'b1;
              state_r <= STATE_REPORT;
            end
          end else if (i_waiter_free) begin
            flip_valid_r <= 1'b1;
          end else if (i_rewrite_due) begin
            rewrite_return_r <= STATE_FLIP;
            descriptor_family_r <= 1'b0;
            state_r <= STATE_REWRITE;
          end
        end

        // both descriptors of a flipped vrf into its new pending bank
        STATE_REWRITE: begin
          if (i_node_take) begin
            descriptor_family_r <= 1'b1;
            if (descriptor_family_r) state_r <= rewrite_return_r;
          end
        end

        // A job without a waiter reports once every earlier publication has. It makes a due
        // rewrite meanwhile, because the oldest waiter leaves only after its rewrite and the
        // waiter behind it reports only after that.
        STATE_REPORT: begin
          held_r <= 1'b0;
          if (report_held && i_rewrite_due) begin
            rewrite_return_r <= STATE_REPORT;
            descriptor_family_r <= 1'b0;
            state_r <= STATE_REWRITE;
          end else if (report_go) begin
            if (drain_request && !drain_pending_r) begin
              drain_pending_r <= 1'b1;
              drain_vrf_r <= vrf_r;
              drain_family_r <= request_family;
              drain_other_r <= request_other;
            end
            if (o_drain_release) drain_open_r <= 1'b0;
            if ((job_r == JOB_COMMIT) && (status_r == STATUS_OK) && (vrf_r == open_vrf_r)) begin
              publish_blocked_r <= 1'b0;
            end
            if ((((job_r == JOB_EDIT) && (edit_r.kind != EDIT_DEFAULT)) || (job_r == JOB_DRAIN)) &&
                (status_r == STATUS_OK)) begin
              cache_valid_r <= !new_empty_r;
              cache_key_r   <= {vrf_r, family_r};
            end
            state_r <= STATE_RETIRE;
          end
        end

        STATE_RETIRE: begin
          if (i_retire_done) state_r <= STATE_IDLE;
        end

        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  // A published edit or a commit that leaves an overlay above the threshold queues its drain, and
  // so does a configuration refused for the runs of an overlay. A request that finds another one
  // queued is dropped, and the next edit of that table asks again.
  always_comb begin
    drain_request  = 1'b0;
    request_family = family_r;
    request_other  = 1'b0;
    case (job_r)
      JOB_EDIT: begin
        drain_request = (edit_r.kind != EDIT_DEFAULT) && (status_r == STATUS_OK) && !staged_r &&
            !new_empty_r && current[family_r].descriptor.direct &&
            (new_runs_r > RUN_COUNT_W'(DRAIN_THRESHOLD)) && !family_draining[family_r];
      end
      JOB_COMMIT: begin
        drain_request  = (status_r == STATUS_OK) && (commit_drain != '0);
        request_family = !commit_drain[0];
        request_other  = commit_drain == '1;
      end
      JOB_CONFIGURE: begin
        drain_request = (status_r == STATUS_BUSY) && !i_chain_hit && !direct_taken &&
            kind_change && !both_empty && (overlay_held != '0);
        request_family = !overlay_held[0];
        request_other = overlay_held == '1;
      end
      default: ;
    endcase
  end

  // The drain stays open when its publication waits for a commit or its walk runs again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == STATE_IDLE)) drain_kept_r <= 1'b0;
    else if ((state_r == STATE_DECIDE) && (job_r == JOB_DRAIN) && i_chain_hit) drain_kept_r <= 1'b1;
    else if (o_drain_again) drain_kept_r <= 1'b1;
  end

  assign o_capture_start = (state_r == STATE_DECIDE) && (job_r == JOB_CAPTURE) && !i_chain_hit &&
      current[family_r].descriptor.direct && (current[family_r].runs != '0);
  assign o_capture_end = report_go && (job_r == JOB_CAPTURE) && drain_open_r;
  assign o_capture_ok = status_r == STATUS_OK;
  assign o_drain_again = (state_r == STATE_REBUILD) && !i_rebuild_busy && i_drain_again;
  assign o_drain_release = report_go && drain_open_r &&
      (((job_r == JOB_DRAIN) && !drain_kept_r) || ((job_r == JOB_CAPTURE) && (status_r != STATUS_OK)));
  assign o_edit_mark = drain_open_r && (job_r == JOB_EDIT) && (vrf_r == open_vrf_r) &&
      (family_r == open_family_r);
  assign o_edit_settle = job_r == JOB_DRAIN;

  // units retired after the report
  always_comb begin
    retire_deferred = !staged_r;
    retire_count = '0;
    if ((((job_r == JOB_EDIT) && (edit_r.kind != EDIT_DEFAULT)) || (job_r == JOB_DRAIN)) &&
        (status_r == STATUS_OK)) begin
      if (old_runs_r != '0) begin
        retire_count = RETIRE_W'(1);
        if (old_root_r.format == FORMAT_FENCE) begin
          retire_count = RETIRE_W'(lines_for(old_runs_r)) + RETIRE_W'(1);
        end
      end
    end else if (allocated_r && !new_empty_r) begin
      // a failed record write leaves lines that were written but never published
      retire_deferred = 1'b1;
      retire_count = RETIRE_W'(1);
      if (new_format_r == FORMAT_FENCE) retire_count = RETIRE_W'(new_lines_r) + RETIRE_W'(1);
    end
  end

  assign report_held = (state_r == STATE_REPORT) && !handed_r && i_report_waiting;
  assign main_post = (state_r == STATE_REPORT) && !handed_r && !i_report_waiting;
  assign report_go = (state_r == STATE_REPORT) && (handed_r || (main_post && i_member_last));
  assign o_main_retire_count = handed_r ? '0 : retire_count;

  // a capture's run line numbers are not this job's, because the builder may hold another list
  always_ff @(posedge i_clk) begin
    if (i_run_line_valid && (job_r != JOB_CAPTURE)) begin
      old_run_line_r[i_run_line_index] <= i_run_line;
    end else if (report_go && (((job_r == JOB_EDIT) && (edit_r.kind != EDIT_DEFAULT)) ||
                               (job_r == JOB_DRAIN)) && (status_r == STATUS_OK)) begin
      old_run_line_r <= i_new_run_line;
    end
  end

  // chains
  assign o_chain_open = (state_r == STATE_DECIDE) && (job_r == JOB_BEGIN) && !i_chain_hit &&
      !i_chain_full;

  // flips
  assign o_reserve_valid = reserve_valid_r && i_rst_n;

  // An edit job that holds an add or a modify may not enter the root reserve, which is kept for
  // deletes. A refused job answers its deletes RETRY, and they come back without the adds.
  always_comb begin
    group_grows = 1'b0;
    for (int unsigned m = 0; m < FOLD; m++) begin
      if ((FOLD_W'(m) <= group_last_r) && !group_removal_r[m]) group_grows = 1'b1;
    end
  end

  assign o_reserve_check = o_reserve_valid && (job_r == JOB_EDIT) && group_grows;

  // the bound covers every edit of a group, each of which adds at most two runs
  assign bound_sum = (RUN_COUNT_W + FOLD_W + 1)'((current[family_r].runs == '0) ? RUN_COUNT_W'(1) :
      current[family_r].runs) + (RUN_COUNT_W + FOLD_W + 1)'(2 * FOLD);
  assign bound_runs = (bound_sum > (RUN_COUNT_W + FOLD_W + 1)'(MAX_RUNS)) ? RUN_COUNT_W'(MAX_RUNS) :
      RUN_COUNT_W'(bound_sum);
  assign o_reserve_bound = bound_r;
  assign o_bound_runs = bound_runs_r;
  assign o_return_valid = held_r && i_rst_n &&
      ((state_r == STATE_RESERVE_WAIT) || (state_r == STATE_REPORT));
  assign o_return_all = state_r == STATE_REPORT;
  assign o_flip_req_valid = flip_valid_r && i_rst_n;
  assign o_handoff = (state_r == STATE_FLIP) && flip_valid_r && i_flip_req_ready;

  // outputs
  assign o_copy_return = (state_r == STATE_COPY_WAIT) && (wait_r == '0);
  assign o_state = state_r;
  assign o_job = job_r;
  assign o_edit = edit_r;
  assign o_vrf = vrf_r;
  assign o_family = family_r;
  assign o_status = status_r;
  assign o_issued = issued_r;
  assign o_group_last = group_last_r;
  assign o_group_context = group_context_r;
  assign o_group_refused = group_refused_r;
  assign o_group_removal = group_removal_r;
  assign o_edit_first = edit_first_r;
  assign o_main_post = main_post;
  assign o_report_go = report_go;
  assign o_drain_vrf = drain_open_r ? open_vrf_r : drain_vrf_r;
  assign o_updated = updated_r;
  assign o_descriptor_family = descriptor_family_r;
  assign o_new_runs = new_runs_r;
  assign o_new_format = new_format_r;
  assign o_new_lines = new_lines_r;
  assign o_old_root = old_root_r;
  assign o_old_run_line = old_run_line_r;
  assign o_retire_count = retire_count;
  assign o_retire_deferred = retire_deferred;
  assign o_chain_index = chain_index_r;

  // assertions
`ifndef SYNTHESIS
  a_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(edit_take && control_take));

  a_flip_with_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flip_req_valid |-> i_waiter_free);

  a_waiter_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_handoff |-> i_waiter_free);

  // a job that waits on the waiters never holds back the rewrite that the oldest one needs to leave
  a_rewrite_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rewrite_due && (report_held ||
                        ((state_r == STATE_FLIP) && !flip_valid_r && !i_waiter_free)) |=>
      (state_r == STATE_REWRITE));

  a_rewrite_after_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_REWRITE) |-> i_rewrite_due);

  a_job_vrf_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_DECIDE) |-> !i_job_vrf_busy);

  a_reserve_check_adds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reserve_check |-> (job_r == JOB_EDIT) && group_grows);

  a_fold_unstaged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fold_take |-> !staged_r && (job_r == JOB_EDIT) && (i_edit.vrf == vrf_r));

  a_group_single_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (job_r != JOB_EDIT) && (state_r != STATE_IDLE) |-> (group_last_r == '0));

  a_staged_in_transaction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_DECIDE) && (job_r == JOB_EDIT) && edit_r.staged |-> i_chain_hit);
`endif

endmodule
