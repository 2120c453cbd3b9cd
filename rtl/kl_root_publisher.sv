module kl_root_publisher
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_root_pkg::*;
#(
    parameter int unsigned ROOT_FENCE_LINES = 2048,
    parameter int unsigned ROOT_RUN_LINES = 16384,
    parameter int unsigned CHAIN_DEPTH = 256,
    parameter int unsigned CHAINS = 4,
    parameter int unsigned DRAIN_THRESHOLD = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // edits from the change contexts, one at a time, done in order of acceptance
    input  logic                       i_edit_valid,
    output logic                       o_edit_ready,
    input  root_edit_t                 i_edit,
    output logic                       o_edit_done,
    output logic       [CONTEXT_W-1:0] o_edit_context,
    output status_e                    o_edit_status,

    // units unlinked by staged changes, freed after the commit flip
    input  logic         i_chain_valid,
    output logic         o_chain_ready,
    input  chain_entry_t i_chain,

    // vrf configuration and transactions from the dispatcher
    input  logic                 i_control_valid,
    output logic                 o_control_ready,
    input  control_t             i_control,
    output logic                 o_control_done,
    output logic     [VRF_W-1:0] o_control_vrf,
    output status_e              o_control_status,
    output logic                 o_idle,
    output logic                 o_draining,

    // record agent client (run-list records)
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
    // verilator lint_off UNUSEDSIGNAL
    // a beat holds a run and, in its first beats, a run line number
    input  logic           [  BEAT_DATA_W-1:0] i_record_rsp_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               i_record_rsp_last,

    // write-slot scheduler: node port (shared with the engine through a mux), drain port, flips
    output logic                       o_node_valid,
    input  logic                       i_node_ready,
    output slot_request_t              o_node_req,
    output logic                       o_drain_valid,
    input  logic                       i_drain_ready,
    output slot_request_t              o_drain_req,
    input  logic                       i_drain_rsp_valid,
    input  slot_response_t             i_drain_rsp,
    output logic                       o_flip_req_valid,
    input  logic                       i_flip_req_ready,
    output logic           [VRF_W-1:0] o_flip_req_vrf,
    input  logic                       i_flip_valid,
    input  logic           [VRF_W-1:0] i_flip_vrf,

    // contexts holding a change that is not yet done, so its records may lag the table
    input logic [CONTEXTS-1:0] i_context_held,

    // grace periods
    input epoch_t i_epoch,
    input logic   i_drain_epoch_valid,
    input epoch_t i_drain_epoch,

    // allocator (root classes; shared with the engine through a mux)
    output logic                                  o_reserve_valid,
    input  logic                                  i_reserve_ready,
    output logic                                  o_reserve_check,
    output logic [NUM_CLASSES-1:0][RESERVE_W-1:0] o_reserve_count,
    input  logic                                  i_reserve_granted,
    input  logic                                  i_reserve_wait,
    input  logic                                  i_reserve_capacity,
    output logic                                  o_return_valid,
    output logic [NUM_CLASSES-1:0][RESERVE_W-1:0] o_return_count,
    input  logic [NUM_CLASSES-1:0]                i_unit_valid,
    input  logic [NUM_CLASSES-1:0][   UNIT_W-1:0] i_unit,
    output logic [NUM_CLASSES-1:0]                o_alloc,
    output logic                                  o_free_valid,
    input  logic                                  i_free_ready,
    output logic [    CLASS_W-1:0]                o_free_class,
    output logic [     UNIT_W-1:0]                o_free_unit,
    output logic                                  o_free_deferred,

    // memory errors in the publisher's own memories
    output ecc_event_t o_ecc
);

  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / 4;
  localparam int unsigned CHAIN_INDEX_W = (CHAINS > 1) ? $clog2(CHAINS) : 1;
  localparam int unsigned CHAIN_LEVEL_W = $clog2(CHAIN_DEPTH + 1);

  // job
  publisher_state_e state;
  job_e job;
  // verilator lint_off UNUSEDSIGNAL
  // the vrf and family of an edit are taken from vrf and family
  root_edit_t edit;
  // verilator lint_on UNUSEDSIGNAL
  logic [VRF_W-1:0] vrf;
  logic family;
  status_e status;
  logic issued;
  logic [FOLD_W-1:0] group_last;
  logic [FOLD-1:0][CONTEXT_W-1:0] group_context;
  logic [FOLD-1:0] group_refused;
  logic [FOLD-1:0] group_removal;
  logic [ROOT_BITS-1:0] edit_first;
  logic main_post;
  logic report_go;
  logic member_last;

  // descriptor copy, both families of a vrf in one line
  root_copy_entry_t [FAMILIES-1:0] current;
  logic [FAMILIES-1:0] current_error;
  root_copy_entry_t updated;
  logic copy_return;
  logic pending_bank;
  logic copy_ecc_corrected;
  logic copy_ecc_uncorrectable;

  // run-list record
  logic record_end;
  logic record_error;
  status_e record_failure;
  logic write_failed;
  status_e write_failure;
  logic run_line_valid;
  logic [LINE_INDEX_W-1:0] run_line_index;
  logic [ROOT_LINE_W-1:0] run_line;

  // builder
  logic load_valid;
  logic load_ready;
  root_entry_t load_entry;
  logic load_last;
  logic builder_edit_valid;
  logic builder_edit_ready;
  logic builder_edit_done;
  logic builder_capacity;
  logic builder_error;
  logic [RUN_COUNT_W-1:0] builder_edit_runs;
  logic [RUN_COUNT_W-1:0] builder_runs;
  node_format_e builder_format;
  logic [RUN_LINE_COUNT_W-1:0] builder_run_lines;
  logic emit_valid;
  logic emit_ready;
  logic line_valid;
  logic line_ready;
  logic line_fence;
  logic [ROOT_LINE_W-1:0] line_number;
  logic [ROOT_RUN_LINE_W-1:0] line_data;
  logic [3:0] line_wmask;
  logic [3:0] line_poison;
  logic line_last;
  logic builder_ecc_corrected;
  logic builder_ecc_uncorrectable;

  // new and current roots
  logic [RUN_COUNT_W-1:0] new_runs;
  node_format_e new_format;
  logic [RUN_LINE_COUNT_W-1:0] new_lines;
  node_ptr_t new_root;
  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] new_run_line;
  node_ptr_t old_root;
  logic [ROOT_FENCE_ENTRIES-1:0][ROOT_LINE_W-1:0] old_run_line;

  // emission and node port
  logic emit_done;
  logic hold_valid;
  logic drop_line;
  logic free_now;
  logic node_take;
  logic node_busy;
  logic line_write;
  logic alloc_done;
  logic descriptor_family;
  logic descriptor_write;
  logic [VRF_W+1:0] descriptor_addr;
  descriptor_t descriptor_data;
  logic descriptor_poison;

  // flip waiters
  logic [VRF_W-1:0] drain_vrf;
  logic edit_vrf_busy;
  logic control_vrf_busy;
  logic drain_vrf_busy;
  logic job_vrf_busy;
  logic waiter_free;
  logic waiters_empty;
  logic report_waiting;
  logic rewrite_due;
  logic handoff;
  logic [WAITERS-1:0] waiter_flip;
  logic head_bank;
  logic [VRF_W-1:0] head_vrf;
  descriptor_t [FAMILIES-1:0] head_descriptor;
  logic [FAMILIES-1:0] head_poison;
  logic walking;

  // reservation bound
  logic reserve_bound;
  logic [RUN_COUNT_W-1:0] bound_runs;
  logic return_all;

  // retire list and free port
  logic [RETIRE_W-1:0] retire_count;
  logic [RETIRE_W-1:0] main_retire_count;
  logic retire_deferred;
  logic retire_done;
  logic main_free_valid;
  logic main_free_ready;
  logic [CLASS_W-1:0] main_free_class;
  logic [UNIT_W-1:0] main_free_unit;
  logic main_free_deferred;

  // chains
  logic chain_open;
  logic chain_close;
  logic [CHAIN_INDEX_W-1:0] chain_drain_index;
  logic chain_full;
  logic chain_hit;
  logic [CHAIN_INDEX_W-1:0] chain_index;
  logic [CHAIN_LEVEL_W-1:0] chain_level;
  logic [CHAIN_INDEX_W-1:0] job_chain_index;
  logic chain_push_valid;
  logic chain_push_ready;
  logic [CLASS_W-1:0] chain_push_class;
  logic [UNIT_W-1:0] chain_push_unit;
  logic chain_drain_start;
  logic chain_unit_valid;
  logic chain_unit_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the running job's retire list never frees a chain
  logic main_chain_unit_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [CLASS_W-1:0] chain_unit_class;
  logic [UNIT_W-1:0] chain_unit;
  logic chain_unit_error;
  logic chain_drain_done;
  logic chain_ecc_corrected;
  logic chain_ecc_uncorrectable;

  // overlay drain
  logic capture_start;
  logic capture_end;
  logic capture_ok;
  logic capture_valid;
  logic drain_walk_done;
  logic drain_walk_failed;
  logic drain_again;
  logic drain_release;
  logic edit_mark;
  logic edit_settle;
  logic [NUM_DIRECT_ROOTS-1:0] root_clean;
  logic [DIRECT_ROOT_W-1:0] drain_root;
  logic run_ecc_corrected;
  logic run_ecc_uncorrectable;
  logic drain_ecc_corrected;
  logic drain_ecc_uncorrectable;
  logic [ROOT_BITS-1:0] drain_ecc_entry;
  logic drain_valid;
  logic drain_ready;
  slot_request_t drain_req;

  // rebuild of entries read uncorrectable
  logic rebuild_active;
  logic rebuild_push_valid;
  logic [CONTEXTS-1:0] stale_r;
  logic drain_empties;
  logic [ROOT_BITS-1:0] rebuild_push_entry;
  root_entry_t rebuild_push_run;
  logic rebuild_busy;
  logic rebuild_full;
  logic rebuild_overflow;
  logic drain_again_r;
  logic [ROOT_BITS-1:0] resume_r;
  logic [ROOT_BITS-1:0] resume_next_r;
  logic rebuild_drain_valid;
  slot_request_t rebuild_drain_req;

  // record port, the list port's or the rebuild's
  logic list_record_valid;
  record_op_e list_record_op;
  logic [RECORD_W-1:0] list_record_number;
  logic list_record_new;
  logic [RECORD_SLOT_W-1:0] list_record_slot;
  logic [BEAT_W-1:0] list_record_beat;
  logic [BEAT_W-1:0] list_record_last;
  logic [BEAT_DATA_W-1:0] list_record_data;
  logic [BEAT_WORDS-1:0] list_record_strobe;
  logic rebuild_record_valid;
  record_op_e rebuild_record_op;
  logic [RECORD_W-1:0] rebuild_record_number;
  logic rebuild_record_new;
  logic [RECORD_SLOT_W-1:0] rebuild_record_slot;
  logic [BEAT_W-1:0] rebuild_record_beat;
  logic [BEAT_W-1:0] rebuild_record_last;
  logic [BEAT_DATA_W-1:0] rebuild_record_data;
  logic [BEAT_WORDS-1:0] rebuild_record_strobe;

  ecc_event_t ecc_r;

  // job sequencer
  kl_root_sequencer #(
      .CHAIN_DEPTH    (CHAIN_DEPTH),
      .CHAINS         (CHAINS),
      .DRAIN_THRESHOLD(DRAIN_THRESHOLD)
  ) u_sequencer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_edit_valid       (i_edit_valid),
      .o_edit_ready       (o_edit_ready),
      .i_edit             (i_edit),
      .i_control_valid    (i_control_valid),
      .o_control_ready    (o_control_ready),
      .i_control          (i_control),
      .o_idle             (o_idle),
      .o_draining         (o_draining),
      .o_state            (state),
      .o_job              (job),
      .o_edit             (edit),
      .o_vrf              (vrf),
      .o_family           (family),
      .o_status           (status),
      .o_issued           (issued),
      .o_copy_return      (copy_return),
      .o_group_last       (group_last),
      .o_group_context    (group_context),
      .o_group_refused    (group_refused),
      .o_group_removal    (group_removal),
      .o_edit_first       (edit_first),
      .o_main_post        (main_post),
      .o_report_go        (report_go),
      .i_member_last      (member_last),
      .o_drain_vrf        (drain_vrf),
      .i_edit_vrf_busy    (edit_vrf_busy),
      .i_control_vrf_busy (control_vrf_busy),
      .i_drain_vrf_busy   (drain_vrf_busy),
      .i_job_vrf_busy     (job_vrf_busy),
      .i_waiter_free      (waiter_free),
      .i_waiters_empty    (waiters_empty),
      .i_report_waiting   (report_waiting),
      .i_rewrite_due      (rewrite_due),
      .o_handoff          (handoff),
      .i_current          (current),
      .i_current_error    (current_error),
      .o_updated          (updated),
      .o_descriptor_family(descriptor_family),
      .i_node_take        (node_take),
      .i_record_end       (record_end),
      .i_record_error     (record_error),
      .i_record_failure   (record_failure),
      .i_write_failed     (write_failed),
      .i_write_failure    (write_failure),
      .i_builder_edit_done(builder_edit_done),
      .i_builder_capacity (builder_capacity),
      .i_builder_error    (builder_error),
      .i_builder_edit_runs(builder_edit_runs),
      .i_builder_format   (builder_format),
      .i_builder_run_lines(builder_run_lines),
      .i_emit_done        (emit_done),
      .i_free_now         (free_now),
      .i_line_dropped     (line_valid && line_ready && drop_line),
      .i_alloc_done       (alloc_done),
      .i_new_root         (new_root),
      .o_new_runs         (new_runs),
      .o_new_format       (new_format),
      .o_new_lines        (new_lines),
      .i_run_line_valid   (run_line_valid),
      .i_run_line_index   (run_line_index),
      .i_run_line         (run_line),
      .i_new_run_line     (new_run_line),
      .o_old_root         (old_root),
      .o_old_run_line     (old_run_line),
      .o_retire_count     (retire_count),
      .o_main_retire_count(main_retire_count),
      .o_retire_deferred  (retire_deferred),
      .i_retire_done      (retire_done),
      .o_reserve_valid    (o_reserve_valid),
      .i_reserve_ready    (i_reserve_ready),
      .o_reserve_check    (o_reserve_check),
      .i_reserve_granted  (i_reserve_granted),
      .i_reserve_wait     (i_reserve_wait),
      .i_reserve_capacity (i_reserve_capacity),
      .o_reserve_bound    (reserve_bound),
      .o_bound_runs       (bound_runs),
      .o_return_valid     (o_return_valid),
      .o_return_all       (return_all),
      .o_flip_req_valid   (o_flip_req_valid),
      .i_flip_req_ready   (i_flip_req_ready),
      .i_chain_hit        (chain_hit),
      .i_chain_full       (chain_full),
      .i_chain_index      (chain_index),
      .i_chain_level      (chain_level),
      .o_chain_index      (job_chain_index),
      .o_chain_open       (chain_open),
      .o_capture_start    (capture_start),
      .o_capture_end      (capture_end),
      .o_capture_ok       (capture_ok),
      .i_drain_walk_done  (drain_walk_done),
      .i_drain_walk_failed(drain_walk_failed),
      .o_drain_again      (drain_again),
      .o_drain_release    (drain_release),
      .o_edit_mark        (edit_mark),
      .o_edit_settle      (edit_settle),
      .i_root_clean       (root_clean),
      .i_rebuild_busy     (rebuild_busy),
      .i_drain_again      (drain_again_r)
  );

  // flip waiters and reports
  kl_root_waiters #(
      .CHAINS(CHAINS)
  ) u_waiters (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_edit_vrf(i_edit.vrf),
      .i_control_vrf(i_control.vrf),
      .i_drain_vrf(drain_vrf),
      .i_job_vrf(vrf),
      .o_edit_vrf_busy(edit_vrf_busy),
      .o_control_vrf_busy(control_vrf_busy),
      .o_drain_vrf_busy(drain_vrf_busy),
      .o_job_vrf_busy(job_vrf_busy),
      .o_free(waiter_free),
      .o_empty(waiters_empty),
      .i_handoff(handoff),
      .i_vrf(vrf),
      .i_job(job),
      .i_group_last(group_last),
      .i_group_context(group_context),
      .i_group_refused(group_refused),
      .i_group_removal(group_removal),
      .i_bank(!pending_bank),
      .i_descriptor({current[1].descriptor, current[0].descriptor}),
      .i_poison(current_error),
      .i_retire_count(retire_count),
      .i_old_root(old_root),
      .i_old_run_line(old_run_line),
      .i_new_root(new_root),
      .i_new_run_line(new_run_line),
      .i_chain_index(job_chain_index),
      .i_flip_valid(i_flip_valid),
      .i_flip_vrf(i_flip_vrf),
      .o_flip(waiter_flip),
      .o_rewrite_due(rewrite_due),
      .i_rewritten((state == STATE_REWRITE) && node_take && descriptor_family),
      .o_head_bank(head_bank),
      .o_head_vrf(head_vrf),
      .o_head_descriptor(head_descriptor),
      .o_head_poison(head_poison),
      .i_main_post(main_post),
      .i_main_status(status),
      .o_report_waiting(report_waiting),
      .o_member_last(member_last),
      .o_edit_done(o_edit_done),
      .o_edit_context(o_edit_context),
      .o_control_done(o_control_done),
      .o_report_vrf(o_control_vrf),
      .o_status(o_edit_status),
      .i_main_free_valid(main_free_valid),
      .o_main_free_ready(main_free_ready),
      .i_main_free_class(main_free_class),
      .i_main_free_unit(main_free_unit),
      .i_main_free_deferred(main_free_deferred),
      .o_free_valid(o_free_valid),
      .i_free_ready(i_free_ready),
      .o_free_class(o_free_class),
      .o_free_unit(o_free_unit),
      .o_free_deferred(o_free_deferred),
      .o_walking(walking),
      .o_chain_drain_start(chain_drain_start),
      .o_chain_index(chain_drain_index),
      .i_chain_unit_valid(chain_unit_valid),
      .o_chain_unit_ready(chain_unit_ready),
      .i_chain_unit_class(chain_unit_class),
      .i_chain_unit(chain_unit),
      .i_chain_unit_error(chain_unit_error),
      .i_chain_drain_done(chain_drain_done),
      .o_chain_close(chain_close)
  );

  assign o_control_status = o_edit_status;

  // descriptor copy
  kl_root_copy u_copy (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_read             (state == STATE_COPY_READ),
      .i_return           (copy_return),
      .i_write            (state == STATE_COPY_WRITE),
      .i_vrf              (vrf),
      .i_family           (family),
      .i_entry            (updated),
      .o_current          (current),
      .o_current_error    (current_error),
      .i_flip_valid       (i_flip_valid),
      .i_flip_vrf         (i_flip_vrf),
      .o_pending_bank     (pending_bank),
      .o_ecc_corrected    (copy_ecc_corrected),
      .o_ecc_uncorrectable(copy_ecc_uncorrectable)
  );

  // units retired after the report
  kl_root_retire u_retire (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_load            (report_go),
      .i_count           (main_retire_count),
      .i_deferred        (retire_deferred),
      .i_published       (status == STATUS_OK),
      .i_old_root        (old_root),
      .i_old_run_line    (old_run_line),
      .i_new_root        (new_root),
      .i_new_run_line    (new_run_line),
      .i_walk            (state == STATE_RETIRE),
      .o_done            (retire_done),
      .o_push_valid      (chain_push_valid),
      .i_push_ready      (chain_push_ready),
      .o_push_class      (chain_push_class),
      .o_push_unit       (chain_push_unit),
      .i_chain_free      (1'b0),
      .i_chain_unit_valid(1'b0),
      .o_chain_unit_ready(main_chain_unit_ready),
      .i_chain_unit_class('0),
      .i_chain_unit      ('0),
      .i_chain_unit_error(1'b0),
      .i_free_now        ((state == STATE_EMIT) && free_now),
      .o_free_valid      (main_free_valid),
      .i_free_ready      (main_free_ready),
      .o_free_class      (main_free_class),
      .o_free_unit       (main_free_unit),
      .o_free_deferred   (main_free_deferred)
  );

  kl_root_chain #(
      .CHAIN_DEPTH(CHAIN_DEPTH),
      .CHAINS     (CHAINS)
  ) u_chain (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_open             (chain_open),
      .i_open_vrf         (vrf),
      .i_close            (chain_close),
      .i_close_index      (chain_drain_index),
      .o_full             (chain_full),
      .i_lookup_vrf       (vrf),
      .o_lookup_hit       (chain_hit),
      .o_lookup_index     (chain_index),
      .o_lookup_level     (chain_level),
      .i_chain_valid      (i_chain_valid),
      .o_chain_ready      (o_chain_ready),
      .i_chain            (i_chain),
      .i_push_valid       (chain_push_valid),
      .o_push_ready       (chain_push_ready),
      .i_push_index       (job_chain_index),
      .i_push_class       (chain_push_class),
      .i_push_unit        (chain_push_unit),
      .i_drain_start      (chain_drain_start),
      .i_drain_index      (chain_drain_index),
      .o_unit_valid       (chain_unit_valid),
      .i_unit_ready       (chain_unit_ready),
      .o_unit_class       (chain_unit_class),
      .o_unit             (chain_unit),
      .o_unit_error       (chain_unit_error),
      .o_drain_done       (chain_drain_done),
      .o_ecc_corrected    (chain_ecc_corrected),
      .o_ecc_uncorrectable(chain_ecc_uncorrectable)
  );

  // run-list record
  kl_root_list_port u_list_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_idle             ((state == STATE_IDLE) || (state == STATE_REBUILD)),
      .i_open             (state == STATE_OPEN),
      .i_load             (state == STATE_LOAD),
      .i_emit             (state == STATE_EMIT),
      .i_close            (state == STATE_CLOSE),
      .i_vrf              (vrf),
      .i_family           (family),
      .i_runs             (current[family].runs),
      .i_direct           (current[family].descriptor.direct),
      .i_new_format       (new_format),
      .i_new_runs         (new_runs),
      .i_new_lines        (new_lines),
      .i_new_quarter      (new_root.quarter),
      .i_new_run_line     (new_run_line),
      .i_edit_first       (edit_first),
      .i_line_valid       (line_valid),
      .o_line_ready       (line_ready),
      .i_line_fence       (line_fence),
      .i_line_data        (line_data),
      .i_line_last        (line_last),
      .i_drop_line        (drop_line),
      .i_node_busy        (node_busy),
      .o_emit_done        (emit_done),
      .o_hold_valid       (hold_valid),
      .o_free_now         (free_now),
      .i_free_ready       (main_free_ready),
      .o_load_valid       (load_valid),
      .o_load_entry       (load_entry),
      .o_load_last        (load_last),
      .o_run_line_valid   (run_line_valid),
      .o_run_line_index   (run_line_index),
      .o_run_line         (run_line),
      .o_record_end       (record_end),
      .o_record_error     (record_error),
      .o_record_failure   (record_failure),
      .o_write_failed     (write_failed),
      .o_write_failure    (write_failure),
      .o_record_valid     (list_record_valid),
      .i_record_ready     (i_record_ready && !rebuild_active),
      .o_record_op        (list_record_op),
      .o_record_number    (list_record_number),
      .o_record_new       (list_record_new),
      .o_record_slot      (list_record_slot),
      .o_record_beat      (list_record_beat),
      .o_record_last      (list_record_last),
      .o_record_data      (list_record_data),
      .o_record_strobe    (list_record_strobe),
      .i_record_rsp_valid (i_record_rsp_valid && !rebuild_active),
      .i_record_rsp_status(i_record_rsp_status),
      .i_record_rsp_slot  (i_record_rsp_slot),
      .i_record_rsp_beat  (i_record_rsp_beat),
      .i_record_rsp_data  (i_record_rsp_data),
      .i_record_rsp_last  (i_record_rsp_last)
  );

  // builder
  assign builder_edit_valid = (state == STATE_EDIT) && !issued;
  assign emit_valid = (state == STATE_EMIT) && !issued;
  assign drop_line = (new_runs == RUN_COUNT_W'(1)) &&
      (line_data[(32'(new_root.quarter)*ENTRIES_PER_QUARTER)*ROOT_ENTRY_W+:ROOT_ENTRY_W] ==
      root_empty_run(
      current[family].descriptor.direct
  ));

  // a capture's list goes to the drain, not to the builder
  assign capture_valid = load_valid && (job == JOB_CAPTURE);

  kl_root_builder u_builder (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_load_valid       (load_valid && !capture_valid),
      .o_load_ready       (load_ready),
      .i_load_entry       (load_entry),
      .i_load_last        (load_last),
      .i_edit_valid       (builder_edit_valid),
      .o_edit_ready       (builder_edit_ready),
      .i_edit_prefix      (edit.prefix),
      .i_edit_length      (edit.length),
      .i_edit_scope       (edit.scope),
      .i_edit_leaf_valid  (edit.leaf_valid),
      .i_edit_leaf_result (edit.leaf_result),
      .i_edit_leaf_length (edit.leaf_length),
      .i_edit_child_mode  (edit.child_mode),
      .i_edit_child       (edit.child),
      .i_edit_mark        (edit_mark),
      .i_edit_settle      (edit_settle),
      .o_edit_done        (builder_edit_done),
      .o_edit_capacity    (builder_capacity),
      .o_edit_error       (builder_error),
      .o_edit_runs        (builder_edit_runs),
      .o_runs             (builder_runs),
      .o_format           (builder_format),
      .o_run_lines        (builder_run_lines),
      .i_emit_valid       (emit_valid),
      .o_emit_ready       (emit_ready),
      .i_emit_quarter     (new_root.quarter),
      .i_emit_fence_line  (new_root.line[ROOT_LINE_W-1:0]),
      .i_emit_run_line    (new_run_line),
      .o_line_valid       (line_valid),
      .i_line_ready       (line_ready),
      .o_line_fence       (line_fence),
      .o_line_number      (line_number),
      .o_line_data        (line_data),
      .o_line_wmask       (line_wmask),
      .o_line_poison      (line_poison),
      .o_line_last        (line_last),
      .o_ecc_corrected    (builder_ecc_corrected),
      .o_ecc_uncorrectable(builder_ecc_uncorrectable)
  );

  // descriptors, the job's own or a flipped vrf's rewrite
  assign descriptor_write = (state == STATE_DESCRIPTOR) || (state == STATE_REWRITE);

  always_comb begin
    descriptor_addr   = {pending_bank, vrf, descriptor_family};
    descriptor_data   = current[descriptor_family].descriptor;
    descriptor_poison = current_error[descriptor_family];
    if (state == STATE_REWRITE) begin
      descriptor_addr   = {head_bank, head_vrf, descriptor_family};
      descriptor_data   = head_descriptor[descriptor_family];
      descriptor_poison = head_poison[descriptor_family];
    end
  end

  // root lines and node port
  assign line_write = (state == STATE_EMIT) && line_valid && line_ready && !drop_line;

  kl_root_lines #(
      .ROOT_RUN_LINES(ROOT_RUN_LINES)
  ) u_lines (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_reserve_bound    (reserve_bound),
      .i_bound_runs       (bound_runs),
      .i_builder_format   (builder_format),
      .i_builder_run_lines(builder_run_lines),
      .o_reserve_count    (o_reserve_count),
      .i_return_all       (return_all),
      .o_return_count     (o_return_count),
      .i_alloc_start      (state == STATE_RESERVE_WAIT),
      .i_alloc            (state == STATE_ALLOC),
      .i_new_format       (new_format),
      .i_new_lines        (new_lines),
      .o_alloc_done       (alloc_done),
      .o_new_root         (new_root),
      .o_new_run_line     (new_run_line),
      .i_unit_valid       (i_unit_valid),
      .i_unit             (i_unit),
      .o_alloc            (o_alloc),
      .i_line_write       (line_write),
      .i_line_fence       (line_fence),
      .i_line_number      (line_number),
      .i_line_data        (line_data),
      .i_line_wmask       (line_wmask),
      .i_line_poison      (line_poison),
      .i_descriptor       (descriptor_write),
      .i_descriptor_addr  (descriptor_addr),
      .i_descriptor_data  (descriptor_data),
      .i_descriptor_poison(descriptor_poison),
      .o_node_valid       (o_node_valid),
      .i_node_ready       (i_node_ready),
      .o_node_req         (o_node_req),
      .o_node_take        (node_take),
      .o_node_busy        (node_busy)
  );

  // flips
  assign o_flip_req_vrf = vrf;

  // overlay drain
  kl_root_drain u_drain (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_capture_start        (capture_start),
      .i_capture_root         (current[family].descriptor.direct_index),
      .i_capture_runs         (current[family].runs),
      .i_capture_valid        (capture_valid),
      .i_capture_run          (load_entry),
      .i_capture_end          (capture_end),
      .i_capture_ok           (capture_ok),
      .i_flip_valid           (i_flip_valid),
      .i_epoch                (i_epoch),
      .i_drain_epoch_valid    (i_drain_epoch_valid),
      .i_drain_epoch          (i_drain_epoch),
      .i_again                (drain_again),
      .i_resume               (resume_r),
      .i_release              (drain_release),
      .o_walk_done            (drain_walk_done),
      .o_walk_failed          (drain_walk_failed),
      .o_root                 (drain_root),
      .o_root_clean           (root_clean),
      .o_drain_valid          (drain_valid),
      .i_drain_ready          (drain_ready),
      .o_drain_req            (drain_req),
      .i_drain_rsp_valid      (i_drain_rsp_valid),
      .i_drain_rsp            (i_drain_rsp),
      .o_rebuild_valid        (rebuild_push_valid),
      .o_rebuild_entry        (rebuild_push_entry),
      .o_rebuild_run          (rebuild_push_run),
      .o_ecc_corrected        (drain_ecc_corrected),
      .o_ecc_uncorrectable    (drain_ecc_uncorrectable),
      .o_ecc_entry            (drain_ecc_entry),
      .o_run_ecc_corrected    (run_ecc_corrected),
      .o_run_ecc_uncorrectable(run_ecc_uncorrectable)
  );

  // rebuild of entries read uncorrectable, once the run-list record is closed
  assign rebuild_active = state == STATE_REBUILD;

  // A change in flight when a drain empties the overlay is marked stale until its context is done:
  // its records may lag the direct entries, and its run is no longer in the overlay to cover them.
  // While any change is stale, an entry that the drain reads uncorrectable is not listed and stays
  // poisoned, so its lookups punt instead of following a rebuild from older records.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      stale_r <= (stale_r | (drain_empties ? i_context_held : '0)) & i_context_held;
    end
  end

  assign drain_empties = (job == JOB_DRAIN) && (state == STATE_COPY_WRITE);

  // An entry read uncorrectable while the rebuild list is full stays poisoned for now, and the
  // drain runs again from the first such entry once the listed ones are rebuilt. The pass reads
  // its own poisoned writes back uncorrectable, so every entry is listed in some pass.
  assign rebuild_overflow = rebuild_push_valid && (stale_r == '0) && rebuild_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || capture_start) begin
      drain_again_r <= 1'b0;
      resume_r <= '0;
    end else if ((state == STATE_REBUILD) && !rebuild_busy) begin
      drain_again_r <= 1'b0;
      if (drain_again_r) resume_r <= resume_next_r;
    end else if (rebuild_overflow) begin
      drain_again_r <= 1'b1;
      if (!drain_again_r || (rebuild_push_entry < resume_next_r)) begin
        resume_next_r <= rebuild_push_entry;
      end
    end
  end

  kl_root_rebuild u_rebuild (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (capture_start),
      .i_push_valid       (rebuild_push_valid && (stale_r == '0)),
      .i_push_entry       (rebuild_push_entry),
      .i_push_run         (rebuild_push_run),
      .i_start            (rebuild_active),
      .o_busy             (rebuild_busy),
      .o_full             (rebuild_full),
      .i_vrf              (vrf),
      .i_family           (family),
      .i_root             (current[family].descriptor.direct_index),
      .o_record_valid     (rebuild_record_valid),
      .i_record_ready     (i_record_ready && rebuild_active),
      .o_record_op        (rebuild_record_op),
      .o_record_number    (rebuild_record_number),
      .o_record_new       (rebuild_record_new),
      .o_record_slot      (rebuild_record_slot),
      .o_record_beat      (rebuild_record_beat),
      .o_record_last      (rebuild_record_last),
      .o_record_data      (rebuild_record_data),
      .o_record_strobe    (rebuild_record_strobe),
      .i_record_rsp_valid (i_record_rsp_valid && rebuild_active),
      .i_record_rsp_status(i_record_rsp_status),
      .i_record_rsp_slot  (i_record_rsp_slot),
      .i_record_rsp_data  (i_record_rsp_data),
      .i_record_rsp_last  (i_record_rsp_last),
      .o_drain_valid      (rebuild_drain_valid),
      .i_drain_ready      (i_drain_ready && rebuild_active),
      .o_drain_req        (rebuild_drain_req)
  );

  assign drain_ready   = i_drain_ready && !rebuild_active;
  assign o_drain_valid = rebuild_active ? rebuild_drain_valid : drain_valid;
  assign o_drain_req   = rebuild_active ? rebuild_drain_req : drain_req;

  always_comb begin
    o_record_valid  = list_record_valid;
    o_record_op     = list_record_op;
    o_record_number = list_record_number;
    o_record_new    = list_record_new;
    o_record_slot   = list_record_slot;
    o_record_beat   = list_record_beat;
    o_record_last   = list_record_last;
    o_record_data   = list_record_data;
    o_record_strobe = list_record_strobe;
    if (rebuild_active) begin
      o_record_valid  = rebuild_record_valid;
      o_record_op     = rebuild_record_op;
      o_record_number = rebuild_record_number;
      o_record_new    = rebuild_record_new;
      o_record_slot   = rebuild_record_slot;
      o_record_beat   = rebuild_record_beat;
      o_record_last   = rebuild_record_last;
      o_record_data   = rebuild_record_data;
      o_record_strobe = rebuild_record_strobe;
    end
  end

  // memory errors, one event a cycle with uncorrectable ones first
  always_ff @(posedge i_clk) begin
    ecc_r <= '0;
    if (copy_ecc_corrected || copy_ecc_uncorrectable) begin
      ecc_r.corrected <= copy_ecc_corrected;
      ecc_r.uncorrectable <= copy_ecc_uncorrectable;
      ecc_r.memory <= MEM_PUBLISHER_COPY;
      ecc_r.line <= 24'(vrf);
    end else if (builder_ecc_corrected || builder_ecc_uncorrectable) begin
      ecc_r.corrected <= builder_ecc_corrected;
      ecc_r.uncorrectable <= builder_ecc_uncorrectable;
      ecc_r.memory <= MEM_PUBLISHER_LIST;
    end else if (drain_ecc_corrected || drain_ecc_uncorrectable) begin
      ecc_r.corrected <= drain_ecc_corrected;
      ecc_r.uncorrectable <= drain_ecc_uncorrectable;
      ecc_r.memory <= MEM_DIRECT;
      ecc_r.line <= 24'({drain_root, drain_ecc_entry});
    end else if (run_ecc_corrected || run_ecc_uncorrectable) begin
      ecc_r.corrected <= run_ecc_corrected;
      ecc_r.uncorrectable <= run_ecc_uncorrectable;
      ecc_r.memory <= MEM_PUBLISHER_DRAIN;
    end else if (chain_ecc_corrected || chain_ecc_uncorrectable) begin
      ecc_r.corrected <= chain_ecc_corrected;
      ecc_r.uncorrectable <= chain_ecc_uncorrectable;
      ecc_r.memory <= MEM_PUBLISHER_CHAIN;
      ecc_r.line <= 24'(chain_drain_index);
    end
    if (!i_rst_n) ecc_r <= '0;
  end

  assign o_ecc = ecc_r;

  // assertions
`ifndef SYNTHESIS
  a_flip_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flip_req_valid && !i_flip_req_ready |=> o_flip_req_valid && $stable(
      o_flip_req_vrf
  ));

  a_flip_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flip_req_valid |-> !o_node_valid && !hold_valid);

  a_free_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      {o_free_class, o_free_unit, o_free_deferred}
  ));

  a_free_after_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid && o_free_deferred && !walking && (state != STATE_EMIT) |->
      (status != STATUS_OK));

  a_reserve_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reserve_valid && !i_reserve_ready |=> o_reserve_valid && $stable(
      {o_reserve_count, o_reserve_check}
  ));

  a_builder_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (builder_edit_valid |-> builder_edit_ready) and (emit_valid |-> emit_ready));

  a_load_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_valid && !capture_valid |-> load_ready);

  a_fence_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state == STATE_EMIT) && (new_format == FORMAT_FENCE) |->
      (32'(new_root.line) < ROOT_FENCE_LINES));

  a_runs_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state == STATE_RESERVE) && !reserve_bound |-> (builder_runs == new_runs));

  a_flip_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip_valid |-> (waiter_flip != '0));

  a_rebuild_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rebuild_active |-> drain_walk_done && !drain_valid && (job == JOB_DRAIN));

  a_flip_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(waiter_flip));
`endif

endmodule
