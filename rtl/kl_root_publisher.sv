module kl_root_publisher
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
#(
    parameter int unsigned ROOT_FENCE_LINES = 2048,
    parameter int unsigned ROOT_RUN_LINES = 16384,
    parameter int unsigned CHAIN_DEPTH = 256,
    parameter int unsigned CHAINS = 4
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
    input  logic     i_control_valid,
    output logic     o_control_ready,
    input  control_t i_control,
    output logic     o_control_done,
    output status_e  o_control_status,
    output logic     o_idle,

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
    // verilator lint_off UNUSEDSIGNAL
    input  logic                       i_drain_ready,
    output slot_request_t              o_drain_req,
    input  logic                       i_drain_rsp_valid,
    input  slot_response_t             i_drain_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       o_flip_req_valid,
    input  logic                       i_flip_req_ready,
    output logic           [VRF_W-1:0] o_flip_req_vrf,
    input  logic                       i_flip_valid,
    input  logic           [VRF_W-1:0] i_flip_vrf,

    // grace periods
    // verilator lint_off UNUSEDSIGNAL
    // the drain port and the epochs serve the overlay drain, which is not built yet
    input epoch_t i_epoch,
    input logic   i_drain_epoch_valid,
    input epoch_t i_drain_epoch,
    // verilator lint_on UNUSEDSIGNAL

    // allocator (root classes; shared with the engine through a mux)
    output logic                                  o_reserve_valid,
    input  logic                                  i_reserve_ready,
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

  localparam int unsigned MAX_RUNS = 256;
  localparam int unsigned RUN_COUNT_W = $clog2(MAX_RUNS + 1);
  localparam int unsigned RUN_LINE_COUNT_W = $clog2(ENTRIES_PER_LINE + 1);
  localparam int unsigned WORD_INDEX_W = $clog2(ENTRIES_PER_LINE);
  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / 4;
  localparam int unsigned FAMILIES = 2;
  localparam int unsigned RETIRE_UNITS = ENTRIES_PER_LINE + 1;
  localparam int unsigned RETIRE_W = $clog2(RETIRE_UNITS + 1);
  localparam int unsigned CHAIN_INDEX_W = (CHAINS > 1) ? $clog2(CHAINS) : 1;
  localparam int unsigned CHAIN_LEVEL_W = $clog2(CHAIN_DEPTH + 1);
  localparam int unsigned ROOT_QUARTER_LINES = quarter_lines(ROOT_RUN_LINES, 0);
  localparam int unsigned ROOT_HALF_LINES = half_lines(ROOT_RUN_LINES, 0);
  localparam int unsigned ROOT_WHOLE_BASE = ROOT_QUARTER_LINES + ROOT_HALF_LINES;
  localparam logic [CLASS_W-1:0] CLASS_ROOT_QUARTER = root_class(CLASS_QUARTER);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_HALF = root_class(CLASS_HALF);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_LINE = root_class(CLASS_LINE);
  localparam logic [CLASS_W-1:0] CLASS_ROOT_FENCE = root_class(CLASS_FENCE);
  localparam logic [ROOT_BITS-1:0] FULL_RANGE = '1;
  localparam logic [BEAT_WORDS-1:0] ALL_WORDS = '1;

  // a staged edit leaves room for its own root lines and for the units the engine hands over
  localparam int unsigned CHAIN_ENGINE_UNITS = 64;
  localparam int unsigned CHAIN_EDIT_ROOM = RETIRE_UNITS + CHAIN_ENGINE_UNITS;

  typedef struct packed {
    logic [RUN_COUNT_W-1:0] runs;
    descriptor_t descriptor;
  } copy_entry_t;

  localparam int unsigned COPY_ENTRY_W = $bits(copy_entry_t);

  typedef enum logic [4:0] {
    STATE_IDLE,
    STATE_COPY_READ,
    STATE_COPY_WAIT,
    STATE_DECIDE,
    STATE_OPEN,
    STATE_LOAD,
    STATE_EDIT,
    STATE_RESERVE,
    STATE_RESERVE_WAIT,
    STATE_ALLOC,
    STATE_EMIT,
    STATE_CLOSE,
    STATE_COPY_WRITE,
    STATE_DESCRIPTOR,
    STATE_FLIP,
    STATE_FLIP_WAIT,
    STATE_CHAIN_FREE,
    STATE_REPORT,
    STATE_RETIRE
  } state_e;

  typedef enum logic [1:0] {
    JOB_EDIT,
    JOB_CONFIGURE,
    JOB_BEGIN,
    JOB_COMMIT
  } job_e;

  function automatic copy_entry_t empty_entry();
    copy_entry_t entry;
    entry = '0;
    entry.descriptor.miss_action = ACTION_DROP;
    return entry;
  endfunction

  function automatic root_entry_t empty_run(logic direct);
    root_entry_t run;
    run = '0;
    if (direct) begin
      run.kind = ROOT_PASS;
    end else begin
      run.kind = ROOT_OVERRIDE;
      run.scope_length = ROOT_LENGTH_W'(ROOT_BITS);
      run.child_mode = CHILD_CLEAR;
    end
    return run;
  endfunction

  function automatic logic table_empty(copy_entry_t entry);
    return (entry.runs == '0) && !entry.descriptor.default_valid;
  endfunction

  function automatic logic [RUN_LINE_COUNT_W-1:0] lines_for(logic [RUN_COUNT_W-1:0] runs);
    return RUN_LINE_COUNT_W'((runs + RUN_COUNT_W'(ENTRIES_PER_LINE - 1)) >> WORD_INDEX_W);
  endfunction

  function automatic logic [UNIT_W-1:0] line_unit(logic [LINE_W-1:0] line);
    return UNIT_W'(line - LINE_W'(ROOT_WHOLE_BASE));
  endfunction

  // the unit that holds a root node, the inverse of unit_node
  function automatic logic [UNIT_W-1:0] node_unit(node_ptr_t node);
    case (node.format)
      FORMAT_QUARTER: return UNIT_W'({node.line, node.quarter});
      FORMAT_HALF: return UNIT_W'({line_unit_half(node.line), node.quarter[1]});
      FORMAT_LINE: return line_unit(node.line);
      default: return UNIT_W'(node.line);
    endcase
  endfunction

  function automatic logic [LINE_W-1:0] line_unit_half(logic [LINE_W-1:0] line);
    return line - LINE_W'(ROOT_QUARTER_LINES);
  endfunction

  function automatic logic [CLASS_W-1:0] node_class(node_format_e format);
    case (format)
      FORMAT_QUARTER: return CLASS_ROOT_QUARTER;
      FORMAT_HALF: return CLASS_ROOT_HALF;
      FORMAT_LINE: return CLASS_ROOT_LINE;
      default: return CLASS_ROOT_FENCE;
    endcase
  endfunction

  function automatic int unsigned format_kind(node_format_e format);
    case (format)
      FORMAT_QUARTER: return CLASS_QUARTER;
      FORMAT_HALF: return CLASS_HALF;
      FORMAT_LINE: return CLASS_LINE;
      default: return CLASS_FENCE;
    endcase
  endfunction

  function automatic status_e record_failure(record_status_e status);
    return (status == RECORD_HOST_ERROR) ? STATUS_HOST_MEMORY : STATUS_FATAL;
  endfunction

  logic running_r;
  logic active;
  state_e state_r;
  logic free_valid;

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
  logic edit_take;
  logic control_take;
  logic [ROOT_BITS-1:0] edit_first_r;

  // descriptor copy, both families of a vrf in one line
  logic [NUM_DESCRIPTORS-1:0] copy_valid_r;
  logic [NUM_VRF-1:0] bank_r;
  copy_entry_t current_r[FAMILIES];
  logic [FAMILIES-1:0] current_error_r;
  copy_entry_t updated_r;
  logic [1:0] wait_r;
  logic copy_read;
  logic copy_write;
  logic [FAMILIES*COPY_ENTRY_W-1:0] copy_rdata;
  logic [FAMILIES-1:0] copy_corrected;
  logic [FAMILIES-1:0] copy_uncorrectable;
  copy_entry_t copy_word[FAMILIES];
  logic copy_return;
  logic [FAMILIES-1:0] copy_valid_pair;
  logic kind_change;
  logic both_empty;
  logic direct_taken;
  logic [NUM_DIRECT_ROOTS-1:0] owner_valid_r;
  logic [NUM_DIRECT_ROOTS-1:0][VRF_W:0] owner_key_r;

  // record requests
  logic record_valid_r;
  record_op_e record_op_r;
  logic record_new_r;
  logic [BEAT_W-1:0] record_beat_r;
  logic [BEAT_W-1:0] record_last_r;
  logic [BEAT_DATA_W-1:0] record_data_r;
  logic record_busy_r;
  logic [RECORD_SLOT_W-1:0] record_slot_r;
  logic record_failed_r;
  status_e record_status_r;
  logic record_take;
  logic record_end;
  logic opened_r;

  // builder
  logic cache_valid_r;
  logic [VRF_W:0] cache_key_r;
  logic cached;
  logic retried_r;
  logic load_valid;
  logic load_ready;
  root_entry_t load_entry;
  logic load_last;
  logic load_seen_r;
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
  logic issued_r;

  // new root
  logic [RUN_COUNT_W-1:0] new_runs_r;
  node_format_e new_format_r;
  logic [RUN_LINE_COUNT_W-1:0] new_lines_r;
  node_ptr_t new_root_r;
  logic [ENTRIES_PER_LINE-1:0][ROOT_LINE_W-1:0] new_run_line_r;
  logic new_empty_r;
  logic main_needed_r;
  logic [RUN_LINE_COUNT_W-1:0] lines_left_r;
  logic [WORD_INDEX_W-1:0] line_slot_r;
  logic [CLASS_W-1:0] main_class;
  node_ptr_t main_node;
  logic [NUM_CLASSES-1:0] alloc;

  // current root, with its run lines from the record or kept from the last edit
  logic [RUN_COUNT_W-1:0] old_runs_r;
  node_ptr_t old_root_r;
  logic [ENTRIES_PER_LINE-1:0][ROOT_LINE_W-1:0] old_run_line_r;
  logic allocated_r;
  logic read_issued_r;

  // emission
  logic hold_valid_r;
  logic hold_last_r;
  logic [ROOT_RUN_LINE_W-1:0] hold_data_r;
  logic [WORD_INDEX_W-1:0] hold_line_r;
  logic [RUN_LINE_COUNT_W-1:0] hold_word_r;
  logic hold_records_r;
  logic [WORD_INDEX_W-1:0] emitted_r;
  logic emit_done_r;
  logic hold_done;
  logic [RUN_COUNT_W-1:0] hold_index;
  root_entry_t hold_entry;
  logic [1:0] hold_quarter;
  logic hold_write;
  logic drop_line;
  logic free_now_r;

  // node port
  logic node_valid_r;
  slot_request_t node_req_r;
  logic node_take;
  logic descriptor_family_r;
  logic descriptor_sent_r;
  descriptor_t descriptor_out;
  logic descriptor_poison;

  // flips
  logic flip_valid_r;
  logic flip_seen_r;
  logic flip_mine;

  // retire list
  logic [CLASS_W-1:0] retire_class_r[RETIRE_UNITS];
  logic [UNIT_W-1:0] retire_unit_r[RETIRE_UNITS];
  logic [RETIRE_W-1:0] retire_count_r;
  logic [RETIRE_W-1:0] retire_index_r;
  logic retire_deferred_r;
  logic retire_take;

  // reservation
  logic reserve_valid_r;

  // chains
  logic chain_open;
  logic chain_close;
  logic chain_full;
  logic chain_hit;
  logic [CHAIN_INDEX_W-1:0] chain_index;
  logic [CHAIN_LEVEL_W-1:0] chain_level;
  logic [CHAIN_INDEX_W-1:0] chain_index_r;
  logic chain_push_valid;
  logic chain_push_ready;
  logic chain_drain_start;
  logic chain_unit_valid;
  logic chain_unit_ready;
  logic [CLASS_W-1:0] chain_unit_class;
  logic [UNIT_W-1:0] chain_unit;
  logic chain_unit_error;
  logic chain_drain_done;
  logic chain_ecc_corrected;
  logic chain_ecc_uncorrectable;

  // reports
  logic edit_done_r;
  logic control_done_r;
  ecc_event_t ecc_r;

  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

  // intake, one job at a time
  // Ports are gated with the reset as well, so nothing transfers in the first cycle of a reset
  // before the registers have cleared.
  assign active = running_r && i_rst_n;
  assign o_edit_ready = active && (state_r == STATE_IDLE);
  assign o_control_ready = active && (state_r == STATE_IDLE) && !i_edit_valid;
  assign edit_take = i_edit_valid && o_edit_ready;
  assign control_take = i_control_valid && o_control_ready;
  assign o_idle = running_r && (state_r == STATE_IDLE);

  always_ff @(posedge i_clk) begin
    if (edit_take) begin
      edit_r <= i_edit;
      vrf_r <= i_edit.vrf;
      family_r <= i_edit.family;
      edit_first_r <= i_edit.prefix & ~(FULL_RANGE >> i_edit.length);
    end else if (control_take) begin
      control_r <= i_control;
      vrf_r <= i_control.vrf;
      family_r <= i_control.family;
    end
  end

  // descriptor copy
  assign copy_read  = state_r == STATE_COPY_READ;
  assign copy_write = state_r == STATE_COPY_WRITE;

  kl_ram #(
      .DEPTH (NUM_VRF),
      .WORDS (FAMILIES),
      .WORD_W(COPY_ENTRY_W)
  ) u_copy_ram (
      .i_clk          (i_clk),
      .i_en           (copy_read || copy_write),
      .i_we           (copy_write),
      .i_addr         (vrf_r),
      .i_wdata        ({FAMILIES{updated_r}}),
      .i_wmask        (FAMILIES'(1) << family_r),
      .i_poison       (current_error_r),
      .o_rdata        (copy_rdata),
      .o_corrected    (copy_corrected),
      .o_uncorrectable(copy_uncorrectable)
  );

  // An entry never written since reset reads as the empty descriptor, so the copy needs no
  // initialization pass.
  assign copy_return = (state_r == STATE_COPY_WAIT) && (wait_r == '0);
  assign copy_valid_pair = {copy_valid_r[{vrf_r, 1'b1}], copy_valid_r[{vrf_r, 1'b0}]};

  always_comb begin
    for (int unsigned f = 0; f < FAMILIES; f++) begin
      copy_word[f] = copy_valid_pair[f] ? copy_rdata[f*COPY_ENTRY_W+:COPY_ENTRY_W] : empty_entry();
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_return) begin
      for (int unsigned f = 0; f < FAMILIES; f++) begin
        current_r[f] <= copy_word[f];
        current_error_r[f] <= copy_valid_pair[f] && copy_uncorrectable[f];
      end
    end else if (copy_write) begin
      current_r[family_r] <= updated_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) copy_valid_r <= '0;
    else if (copy_write) copy_valid_r[{vrf_r, family_r}] <= 1'b1;
  end

  // bank select copy, flipped with the root stage's
  assign flip_mine = i_flip_valid && (i_flip_vrf == vrf_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_r <= '0;
    else if (i_flip_valid) bank_r[i_flip_vrf] <= !bank_r[i_flip_vrf];
  end

  // configuration rules
  assign kind_change = (current_r[family_r].descriptor.direct != control_r.direct) ||
      (control_r.direct && (current_r[family_r].descriptor.direct_index != control_r.direct_index));
  assign both_empty = table_empty(current_r[0]) && table_empty(current_r[1]);
  assign direct_taken = control_r.direct && owner_valid_r[control_r.direct_index] &&
      (owner_key_r[control_r.direct_index] != {vrf_r, family_r});

  // Direct-root owners. The entries of a direct root are never written while overlays are not
  // drained, so a root can pass to another table as soon as its owner gives it up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= '0;
    end else if ((state_r == STATE_DECIDE) && (job_r == JOB_CONFIGURE) && !chain_hit &&
                 !direct_taken && !(kind_change && !both_empty)) begin
      if (current_r[family_r].descriptor.direct) begin
        owner_valid_r[current_r[family_r].descriptor.direct_index] <= 1'b0;
      end
      if (control_r.direct) begin
        owner_valid_r[control_r.direct_index] <= 1'b1;
        owner_key_r[control_r.direct_index] <= {vrf_r, family_r};
      end
    end
  end
  assign cached = cache_valid_r && (cache_key_r == {vrf_r, family_r}) &&
      (current_r[family_r].runs != '0);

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
      flip_valid_r <= 1'b0;
      flip_seen_r <= 1'b0;
      retire_count_r <= '0;
      retire_index_r <= '0;
      retire_deferred_r <= 1'b0;
      new_empty_r <= 1'b0;
      allocated_r <= 1'b0;
      edit_done_r <= 1'b0;
      control_done_r <= 1'b0;
      descriptor_family_r <= 1'b0;
    end else begin
      edit_done_r <= 1'b0;
      control_done_r <= 1'b0;
      case (state_r)
        STATE_IDLE: begin
          status_r <= STATUS_OK;
          retried_r <= 1'b0;
          issued_r <= 1'b0;
          flip_seen_r <= 1'b0;
          new_empty_r <= 1'b0;
          retire_count_r <= '0;
          retire_index_r <= '0;
          staged_r <= 1'b0;
          allocated_r <= 1'b0;
          if (edit_take) begin
            job_r   <= JOB_EDIT;
            state_r <= STATE_COPY_READ;
          end else if (control_take) begin
            case (i_control.op)
              CONTROL_BEGIN: job_r <= JOB_BEGIN;
              CONTROL_COMMIT: job_r <= JOB_COMMIT;
              default: job_r <= JOB_CONFIGURE;
            endcase
            state_r <= STATE_COPY_READ;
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
          chain_index_r <= chain_index;
          updated_r <= current_r[family_r];
          old_runs_r <= current_r[family_r].runs;
          old_root_r <= current_r[family_r].descriptor.root;
          case (job_r)
            JOB_CONFIGURE: begin
              if (chain_hit || direct_taken || (kind_change && !both_empty)) begin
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
              if (chain_hit) status_r <= STATUS_TXN_ORDER;
              else if (chain_full) status_r <= STATUS_BUSY;
              state_r <= STATE_REPORT;
            end
            JOB_COMMIT: begin
              if (!chain_hit) begin
                status_r <= STATUS_TXN_ORDER;
                state_r  <= STATE_REPORT;
              end else begin
                descriptor_family_r <= 1'b0;
                state_r <= STATE_DESCRIPTOR;
              end
            end
            default: begin
              staged_r <= edit_r.staged && chain_hit;
              if (edit_r.kind == EDIT_DEFAULT) begin
                updated_r.descriptor.default_valid <= edit_r.leaf_valid;
                updated_r.descriptor.default_result <= edit_r.leaf_valid ? edit_r.leaf_result : '0;
                state_r <= STATE_COPY_WRITE;
              end else if (edit_r.staged && chain_hit &&
                           (32'(chain_level) + CHAIN_EDIT_ROOM > CHAIN_DEPTH)) begin
                status_r <= STATUS_CAPACITY;
                state_r  <= STATE_REPORT;
              end else begin
                state_r <= STATE_OPEN;
              end
            end
          endcase
        end

        STATE_OPEN: begin
          if (record_end) begin
            if (i_record_rsp_status != RECORD_OK) begin
              status_r <= record_failure(i_record_rsp_status);
              state_r  <= STATE_REPORT;
            end else if (cached) begin
              state_r <= STATE_EDIT;
            end else begin
              state_r <= STATE_LOAD;
            end
          end
        end

        STATE_LOAD: begin
          cache_valid_r <= 1'b0;
          if (current_r[family_r].runs == '0) begin
            state_r <= STATE_EDIT;
          end else if (record_end) begin
            if (i_record_rsp_status != RECORD_OK) begin
              status_r <= record_failure(i_record_rsp_status);
              state_r  <= STATE_CLOSE;
            end else begin
              state_r <= STATE_EDIT;
            end
          end
        end

        STATE_EDIT: begin
          issued_r <= 1'b1;
          if (builder_edit_done) begin
            issued_r <= 1'b0;
            if (builder_error) begin
              // the list ram failed, so the list is loaded again from its record once
              cache_valid_r <= 1'b0;
              if (retried_r) begin
                status_r <= STATUS_FATAL;
                state_r  <= STATE_CLOSE;
              end else begin
                retried_r <= 1'b1;
                state_r   <= STATE_LOAD;
              end
            end else if (builder_capacity) begin
              status_r <= STATUS_CAPACITY;
              state_r  <= STATE_CLOSE;
            end else begin
              cache_valid_r <= 1'b0;
              new_runs_r <= builder_edit_runs;
              state_r <= STATE_RESERVE;
            end
          end
        end

        STATE_RESERVE: begin
          new_format_r <= builder_format;
          new_lines_r <= builder_run_lines;
          reserve_valid_r <= 1'b1;
          if (reserve_valid_r && i_reserve_ready) begin
            reserve_valid_r <= 1'b0;
            state_r <= STATE_RESERVE_WAIT;
          end
        end

        STATE_RESERVE_WAIT: begin
          if (i_reserve_granted) begin
            state_r <= STATE_ALLOC;
          end else if (i_reserve_capacity) begin
            status_r <= STATUS_CAPACITY;
            state_r  <= STATE_CLOSE;
          end else if (i_reserve_wait) begin
            state_r <= STATE_RESERVE;
          end
        end

        STATE_ALLOC: begin
          allocated_r <= 1'b1;
          if (!main_needed_r && (lines_left_r == '0)) state_r <= STATE_EMIT;
        end

        STATE_EMIT: begin
          issued_r <= 1'b1;
          if (emit_done_r && !free_now_r) begin
            issued_r <= 1'b0;
            state_r  <= STATE_CLOSE;
          end
          if (line_valid && line_ready && drop_line) new_empty_r <= 1'b1;
        end

        STATE_CLOSE: begin
          if (record_end) begin
            if (status_r == STATUS_OK) begin
              if (record_failed_r) status_r <= record_status_r;
              else if (i_record_rsp_status != RECORD_OK) begin
                status_r <= record_failure(i_record_rsp_status);
              end
            end
            if ((status_r != STATUS_OK) || (i_record_rsp_status != RECORD_OK) ||
                record_failed_r) begin
              cache_valid_r <= 1'b0;
              state_r <= STATE_REPORT;
            end else begin
              updated_r.runs <= new_empty_r ? '0 : new_runs_r;
              updated_r.descriptor.root_valid <= !new_empty_r;
              updated_r.descriptor.root <= new_empty_r ? '0 : new_root_r;
              state_r <= STATE_COPY_WRITE;
            end
          end
        end

        STATE_COPY_WRITE: begin
          descriptor_family_r <= 1'b0;
          state_r <= STATE_DESCRIPTOR;
        end

        STATE_DESCRIPTOR: begin
          if (node_take) begin
            descriptor_family_r <= 1'b1;
            if (descriptor_family_r) begin
              if (staged_r) state_r <= STATE_REPORT;
              else state_r <= STATE_FLIP;
            end
          end
        end

        STATE_FLIP: begin
          flip_valid_r <= 1'b1;
          if (flip_valid_r && i_flip_req_ready) begin
            flip_valid_r <= 1'b0;
            state_r <= STATE_FLIP_WAIT;
          end
        end

        STATE_FLIP_WAIT: begin
          if (flip_mine) begin
            flip_seen_r <= 1'b1;
            if (job_r == JOB_COMMIT) state_r <= STATE_CHAIN_FREE;
            else state_r <= STATE_REPORT;
          end
        end

        STATE_CHAIN_FREE: begin
          issued_r <= 1'b1;
          if (chain_drain_done) begin
            issued_r <= 1'b0;
            state_r  <= STATE_REPORT;
          end
        end

        STATE_REPORT: begin
          if (job_r == JOB_EDIT) edit_done_r <= 1'b1;
          else control_done_r <= 1'b1;
          retire_deferred_r <= !staged_r;
          retire_index_r <= '0;
          retire_count_r <= '0;
          if ((job_r == JOB_EDIT) && (edit_r.kind != EDIT_DEFAULT) && (status_r == STATUS_OK)) begin
            cache_valid_r <= !new_empty_r;
            cache_key_r   <= {vrf_r, family_r};
            if (old_runs_r != '0) begin
              retire_count_r <= RETIRE_W'(1);
              if (old_root_r.format == FORMAT_FENCE) begin
                retire_count_r <= RETIRE_W'(lines_for(old_runs_r)) + RETIRE_W'(1);
              end
            end
          end else if (allocated_r && !new_empty_r) begin
            // a failed record write leaves lines that were written but never published
            retire_deferred_r <= 1'b1;
            retire_count_r <= RETIRE_W'(1);
            if (new_format_r == FORMAT_FENCE) begin
              retire_count_r <= RETIRE_W'(new_lines_r) + RETIRE_W'(1);
            end
          end
          state_r <= STATE_RETIRE;
        end

        STATE_RETIRE: begin
          if (retire_take) retire_index_r <= retire_index_r + RETIRE_W'(1);
          if ((retire_index_r == retire_count_r) ||
              (retire_take && (retire_index_r + RETIRE_W'(1) == retire_count_r))) begin
            state_r <= STATE_IDLE;
          end
        end

        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  // the retire list, old root units or the new ones of a failed edit
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_REPORT) begin
      for (int unsigned i = 0; i < RETIRE_UNITS; i++) begin
        if (status_r == STATUS_OK) begin
          if (i == 0) begin
            retire_class_r[i] <= node_class(old_root_r.format);
            retire_unit_r[i]  <= node_unit(old_root_r);
          end else begin
            retire_class_r[i] <= CLASS_ROOT_LINE;
            retire_unit_r[i]  <= line_unit(LINE_W'(old_run_line_r[i-1]));
          end
        end else begin
          if (i == 0) begin
            retire_class_r[i] <= node_class(new_root_r.format);
            retire_unit_r[i]  <= node_unit(new_root_r);
          end else begin
            retire_class_r[i] <= CLASS_ROOT_LINE;
            retire_unit_r[i]  <= line_unit(LINE_W'(new_run_line_r[i-1]));
          end
        end
      end
    end
  end

  // chains
  assign chain_open = (state_r == STATE_DECIDE) && (job_r == JOB_BEGIN) && !chain_hit &&
      !chain_full;
  assign chain_close = (state_r == STATE_REPORT) && (job_r == JOB_COMMIT) && (status_r == STATUS_OK);
  assign chain_drain_start = (state_r == STATE_CHAIN_FREE) && !issued_r;
  assign chain_push_valid = (state_r == STATE_RETIRE) && !retire_deferred_r &&
      (retire_index_r != retire_count_r);

  kl_root_chain #(
      .CHAIN_DEPTH(CHAIN_DEPTH),
      .CHAINS     (CHAINS)
  ) u_chain (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_open             (chain_open),
      .i_open_vrf         (vrf_r),
      .i_close            (chain_close),
      .i_close_index      (chain_index_r),
      .o_full             (chain_full),
      .i_lookup_vrf       (vrf_r),
      .o_lookup_hit       (chain_hit),
      .o_lookup_index     (chain_index),
      .o_lookup_level     (chain_level),
      .i_chain_valid      (i_chain_valid),
      .o_chain_ready      (o_chain_ready),
      .i_chain            (i_chain),
      .i_push_valid       (chain_push_valid),
      .o_push_ready       (chain_push_ready),
      .i_push_index       (chain_index_r),
      .i_push_class       (retire_class_r[retire_index_r]),
      .i_push_unit        (retire_unit_r[retire_index_r]),
      .i_drain_start      (chain_drain_start),
      .i_drain_index      (chain_index_r),
      .o_unit_valid       (chain_unit_valid),
      .i_unit_ready       (chain_unit_ready),
      .o_unit_class       (chain_unit_class),
      .o_unit             (chain_unit),
      .o_unit_error       (chain_unit_error),
      .o_drain_done       (chain_drain_done),
      .o_ecc_corrected    (chain_ecc_corrected),
      .o_ecc_uncorrectable(chain_ecc_uncorrectable)
  );

  // frees: retired units after the flip, the chain at commit, and an unused new quarter at once
  always_comb begin
    free_valid = 1'b0;
    o_free_class = retire_class_r[retire_index_r];
    o_free_unit = retire_unit_r[retire_index_r];
    o_free_deferred = 1'b1;
    chain_unit_ready = 1'b0;
    if ((state_r == STATE_RETIRE) && retire_deferred_r) begin
      free_valid = retire_index_r != retire_count_r;
    end else if (state_r == STATE_CHAIN_FREE) begin
      // a unit whose chain entry reads uncorrectable is dropped rather than freed blind
      free_valid = chain_unit_valid && !chain_unit_error;
      o_free_class = chain_unit_class;
      o_free_unit = chain_unit;
      chain_unit_ready = chain_unit_valid && (i_free_ready || chain_unit_error);
    end else if (state_r == STATE_EMIT) begin
      free_valid = free_now_r;
      o_free_class = CLASS_ROOT_QUARTER;
      o_free_unit = node_unit(new_root_r);
      o_free_deferred = 1'b0;
    end
  end

  assign o_free_valid = free_valid && i_rst_n;

  assign retire_take = (state_r == STATE_RETIRE) && (retire_index_r != retire_count_r) &&
      (retire_deferred_r ? i_free_ready : chain_push_ready);

  // record requests
  assign o_record_valid = record_valid_r && i_rst_n;
  assign o_record_op = record_op_r;
  assign o_record_number = RECORD_W'(RUN_LIST_RECORD_BASE) + RECORD_W'({vrf_r, family_r});
  assign o_record_new = record_new_r;
  assign o_record_slot = record_slot_r;
  assign o_record_beat = record_beat_r;
  assign o_record_last = record_last_r;
  assign o_record_data = record_data_r;
  assign o_record_strobe = ALL_WORDS;
  assign record_take = record_valid_r && i_record_ready;
  assign record_end = i_record_rsp_valid && i_record_rsp_last;

  // emission of the new list into the record, beat r holding run r and, for a fence root,
  // beats 0 to 15 also the run line numbers in bits 93:80
  assign hold_quarter = (new_format_r == FORMAT_FENCE) || (new_format_r == FORMAT_LINE) ? 2'd0 :
      new_root_r.quarter;
  assign hold_index = RUN_COUNT_W'({hold_line_r, hold_word_r[WORD_INDEX_W-1:0]});
  assign hold_entry = hold_data_r[(32'(hold_quarter)*ENTRIES_PER_QUARTER+
      32'(hold_word_r[WORD_INDEX_W-1:0]))*ROOT_ENTRY_W+:ROOT_ENTRY_W];
  assign hold_write = hold_records_r && (hold_index < new_runs_r) &&
      ((current_r[family_r].runs == '0) || (hold_entry.boundary >= edit_first_r) ||
      ((new_format_r == FORMAT_FENCE) && (hold_index < RUN_COUNT_W'(new_lines_r))));
  assign hold_done = !hold_records_r || (hold_word_r == RUN_LINE_COUNT_W'(ENTRIES_PER_LINE)) ||
      (hold_index >= new_runs_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= 1'b0;
      record_busy_r <= 1'b0;
      record_failed_r <= 1'b0;
      opened_r <= 1'b0;
      read_issued_r <= 1'b0;
      hold_valid_r <= 1'b0;
      hold_word_r <= '0;
      emitted_r <= '0;
      emit_done_r <= 1'b0;
      free_now_r <= 1'b0;
    end else begin
      if (record_take) begin
        record_valid_r <= 1'b0;
        record_busy_r  <= 1'b1;
      end
      if (record_end) record_busy_r <= 1'b0;
      if (state_r != STATE_LOAD) read_issued_r <= 1'b0;
      if (state_r == STATE_IDLE) begin
        record_failed_r <= 1'b0;
        opened_r <= 1'b0;
        emitted_r <= '0;
        emit_done_r <= 1'b0;
      end

      case (state_r)
        STATE_OPEN: begin
          if (!opened_r && !record_busy_r && !record_valid_r) begin
            record_valid_r <= 1'b1;
            record_op_r <= RECORD_OPEN;
            record_new_r <= current_r[family_r].runs == '0;
            opened_r <= 1'b1;
          end
          if (record_end) record_slot_r <= i_record_rsp_slot;
        end
        STATE_LOAD: begin
          if ((current_r[family_r].runs != '0) && !record_busy_r && !record_valid_r &&
              !read_issued_r) begin
            read_issued_r <= 1'b1;
            record_valid_r <= 1'b1;
            record_op_r <= RECORD_READ;
            record_new_r <= 1'b0;
            record_beat_r <= '0;
            record_last_r <= BEAT_W'(current_r[family_r].runs - RUN_COUNT_W'(1));
          end
        end
        STATE_EMIT: begin
          if (line_valid && line_ready) begin
            hold_valid_r <= 1'b1;
            hold_last_r <= line_last;
            hold_data_r <= line_data;
            hold_line_r <= emitted_r;
            hold_word_r <= '0;
            hold_records_r <= !line_fence && !drop_line;
            if (!line_fence) emitted_r <= emitted_r + WORD_INDEX_W'(1);
            if (drop_line) free_now_r <= 1'b1;
          end else if (hold_valid_r && !record_valid_r && !record_busy_r) begin
            if (hold_done) begin
              if (!node_valid_r) begin
                hold_valid_r <= 1'b0;
                if (hold_last_r) emit_done_r <= 1'b1;
              end
            end else begin
              if (hold_write) begin
                record_valid_r <= 1'b1;
                record_op_r <= RECORD_WRITE;
                record_beat_r <= BEAT_W'(hold_index);
                record_data_r <= '0;
                record_data_r[ROOT_ENTRY_W-1:0] <= hold_entry;
                if ((new_format_r == FORMAT_FENCE) && (hold_index < RUN_COUNT_W'(new_lines_r))) begin
                  record_data_r[ROOT_ENTRY_W+:ROOT_LINE_W] <=
                      new_run_line_r[hold_index[WORD_INDEX_W-1:0]];
                end
              end
              hold_word_r <= hold_word_r + RUN_LINE_COUNT_W'(1);
            end
          end
          if (free_now_r && i_free_ready) free_now_r <= 1'b0;
        end
        STATE_CLOSE: begin
          if (opened_r && !record_busy_r && !record_valid_r) begin
            record_valid_r <= 1'b1;
            record_op_r <= RECORD_CLOSE;
            opened_r <= 1'b0;
          end
        end
        default: begin
        end
      endcase

      // failed writes are collected and reported after the close
      if (record_end && (state_r == STATE_EMIT) && (i_record_rsp_status != RECORD_OK)) begin
        record_failed_r <= 1'b1;
        record_status_r <= record_failure(i_record_rsp_status);
      end
    end
  end

  // list load from the record, or the empty list of a new record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != STATE_LOAD)) load_seen_r <= 1'b0;
    else if (load_valid) load_seen_r <= !load_last;
  end

  always_comb begin
    load_valid = 1'b0;
    load_last  = 1'b0;
    load_entry = i_record_rsp_data[ROOT_ENTRY_W-1:0];
    if (state_r == STATE_LOAD) begin
      if (current_r[family_r].runs == '0) begin
        load_valid = 1'b1;
        load_last  = 1'b1;
        load_entry = empty_run(current_r[family_r].descriptor.direct);
      end else if (i_record_rsp_valid && record_busy_r) begin
        load_valid = 1'b1;
        load_last  = i_record_rsp_last;
        // A failed read ends the load with a pass run placed after every boundary so far, which
        // keeps the builder's list well formed, and the edit is then refused.
        if (i_record_rsp_status != RECORD_OK) begin
          load_entry = '0;
          load_entry.kind = ROOT_PASS;
          load_entry.boundary = load_seen_r ? FULL_RANGE : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == STATE_LOAD) && i_record_rsp_valid && record_busy_r &&
        (i_record_rsp_beat < BEAT_W'(ENTRIES_PER_LINE))) begin
      old_run_line_r[i_record_rsp_beat[WORD_INDEX_W-1:0]] <=
          i_record_rsp_data[ROOT_ENTRY_W+:ROOT_LINE_W];
    end else if ((state_r == STATE_REPORT) && (job_r == JOB_EDIT) &&
                 (edit_r.kind != EDIT_DEFAULT) && (status_r == STATUS_OK)) begin
      old_run_line_r <= new_run_line_r;
    end
  end

  // builder
  assign builder_edit_valid = (state_r == STATE_EDIT) && !issued_r;
  assign emit_valid = (state_r == STATE_EMIT) && !issued_r;
  assign line_ready = (state_r == STATE_EMIT) && !hold_valid_r;
  assign drop_line = (new_runs_r == RUN_COUNT_W'(1)) &&
      (line_data[(32'(new_root_r.quarter)*ENTRIES_PER_QUARTER)*ROOT_ENTRY_W+:ROOT_ENTRY_W] ==
      empty_run(
      current_r[family_r].descriptor.direct
  ));

  kl_root_builder u_builder (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_load_valid       (load_valid),
      .o_load_ready       (load_ready),
      .i_load_entry       (load_entry),
      .i_load_last        (load_last),
      .i_edit_valid       (builder_edit_valid),
      .o_edit_ready       (builder_edit_ready),
      .i_edit_prefix      (edit_r.prefix),
      .i_edit_length      (edit_r.length),
      .i_edit_scope       (edit_r.scope),
      .i_edit_leaf_valid  (edit_r.leaf_valid),
      .i_edit_leaf_result (edit_r.leaf_result),
      .i_edit_leaf_length (edit_r.leaf_length),
      .i_edit_child_mode  (edit_r.child_mode),
      .i_edit_child       (edit_r.child),
      .o_edit_done        (builder_edit_done),
      .o_edit_capacity    (builder_capacity),
      .o_edit_error       (builder_error),
      .o_edit_runs        (builder_edit_runs),
      .o_runs             (builder_runs),
      .o_format           (builder_format),
      .o_run_lines        (builder_run_lines),
      .i_emit_valid       (emit_valid),
      .o_emit_ready       (emit_ready),
      .i_emit_quarter     (new_root_r.quarter),
      .i_emit_fence_line  (new_root_r.line[ROOT_LINE_W-1:0]),
      .i_emit_run_line    (new_run_line_r),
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

  // reservation of the exact lines of the new root
  always_comb begin
    o_reserve_count = '0;
    if (builder_format == FORMAT_FENCE) begin
      o_reserve_count[CLASS_ROOT_FENCE] = RESERVE_W'(1);
      o_reserve_count[CLASS_ROOT_LINE]  = RESERVE_W'(builder_run_lines);
    end else begin
      o_reserve_count[node_class(builder_format)] = RESERVE_W'(1);
    end
  end

  assign o_reserve_valid = reserve_valid_r && i_rst_n;
  assign o_return_valid = 1'b0;
  assign o_return_count = '0;

  // allocation
  assign main_class = node_class(new_format_r);

  always_comb begin
    main_node = new_root_r;
    if (new_format_r == FORMAT_FENCE) begin
      main_node = unit_node(ROOT_RUN_LINES, 0, CLASS_FENCE, i_unit[CLASS_ROOT_FENCE]);
    end else begin
      main_node = unit_node(ROOT_RUN_LINES, 0, format_kind(new_format_r), i_unit[main_class]);
    end
  end

  always_comb begin
    alloc = '0;
    if (state_r == STATE_ALLOC) begin
      if (main_needed_r) alloc[main_class] = i_unit_valid[main_class];
      if (lines_left_r != '0) alloc[CLASS_ROOT_LINE] = i_unit_valid[CLASS_ROOT_LINE];
    end
  end

  assign o_alloc = alloc;

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_RESERVE_WAIT) begin
      main_needed_r <= 1'b1;
      lines_left_r  <= (new_format_r == FORMAT_FENCE) ? new_lines_r : '0;
      line_slot_r   <= '0;
    end else if (state_r == STATE_ALLOC) begin
      if (alloc[main_class] && main_needed_r) begin
        main_needed_r <= 1'b0;
        new_root_r <= main_node;
        if (new_format_r != FORMAT_FENCE) new_run_line_r[0] <= main_node.line[ROOT_LINE_W-1:0];
      end
      if ((lines_left_r != '0) && alloc[CLASS_ROOT_LINE]) begin
        lines_left_r <= lines_left_r - RUN_LINE_COUNT_W'(1);
        line_slot_r <= line_slot_r + WORD_INDEX_W'(1);
        new_run_line_r[line_slot_r] <= ROOT_LINE_W'(32'(i_unit[CLASS_ROOT_LINE]) + ROOT_WHOLE_BASE);
      end
    end
  end

  // node port: run and fence lines of the new root, then the two pending descriptors
  assign node_take = node_valid_r && i_node_ready;
  assign o_node_valid = node_valid_r && i_rst_n;
  assign o_node_req = node_req_r;

  always_comb begin
    descriptor_out = current_r[descriptor_family_r].descriptor;
    descriptor_poison = current_error_r[descriptor_family_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_valid_r <= 1'b0;
    end else begin
      if (node_take) node_valid_r <= 1'b0;
      if ((state_r == STATE_EMIT) && line_valid && line_ready && !drop_line) begin
        node_valid_r <= 1'b1;
        node_req_r <= '0;
        node_req_r.memory <= line_fence ? SLOT_MEM_ROOT_FENCE : SLOT_MEM_ROOT_RUN;
        node_req_r.write <= 1'b1;
        node_req_r.addr <= SLOT_ADDR_W'(line_number);
        node_req_r.wmask <= SLOT_WORDS'(line_wmask);
        node_req_r.poison <= SLOT_WORDS'(line_poison);
        node_req_r.wdata <= SLOT_DATA_W'(line_data);
      end else if ((state_r == STATE_DESCRIPTOR) && !node_valid_r && !descriptor_sent_r) begin
        node_valid_r <= 1'b1;
        node_req_r <= '0;
        node_req_r.memory <= SLOT_MEM_DESCRIPTOR;
        node_req_r.write <= 1'b1;
        node_req_r.addr <= SLOT_ADDR_W'({!bank_r[vrf_r], vrf_r, descriptor_family_r});
        node_req_r.wmask <= SLOT_WORDS'(1);
        node_req_r.poison <= SLOT_WORDS'(descriptor_poison);
        node_req_r.wdata <= SLOT_DATA_W'(descriptor_out);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != STATE_DESCRIPTOR)) descriptor_sent_r <= 1'b0;
    else if (node_take) descriptor_sent_r <= 1'b0;
    else if (!node_valid_r) descriptor_sent_r <= 1'b1;
  end

  // flips
  assign o_flip_req_valid = flip_valid_r && i_rst_n;
  assign o_flip_req_vrf = vrf_r;

  // overlays are not drained yet, so the drain port stays idle
  assign o_drain_valid = 1'b0;
  assign o_drain_req = '0;

  // reports
  assign o_edit_done = edit_done_r && i_rst_n;
  assign o_edit_context = edit_r.context_index;
  assign o_edit_status = status_r;
  assign o_control_done = control_done_r && i_rst_n;
  assign o_control_status = status_r;

  // memory errors, one event a cycle with uncorrectable ones first
  always_ff @(posedge i_clk) begin
    ecc_r <= '0;
    if (copy_return && ((copy_valid_pair & (copy_corrected | copy_uncorrectable)) != '0)) begin
      ecc_r.corrected <= (copy_valid_pair & copy_corrected) != '0;
      ecc_r.uncorrectable <= (copy_valid_pair & copy_uncorrectable) != '0;
      ecc_r.memory <= MEM_PUBLISHER_COPY;
      ecc_r.line <= 24'(vrf_r);
    end else if (builder_ecc_corrected || builder_ecc_uncorrectable) begin
      ecc_r.corrected <= builder_ecc_corrected;
      ecc_r.uncorrectable <= builder_ecc_uncorrectable;
      ecc_r.memory <= MEM_PUBLISHER_LIST;
    end else if (chain_ecc_corrected || chain_ecc_uncorrectable) begin
      ecc_r.corrected <= chain_ecc_corrected;
      ecc_r.uncorrectable <= chain_ecc_uncorrectable;
      ecc_r.memory <= MEM_PUBLISHER_CHAIN;
      ecc_r.line <= 24'(chain_index_r);
    end
    if (!i_rst_n) ecc_r <= '0;
  end

  assign o_ecc = ecc_r;

  // assertions
`ifndef SYNTHESIS
  a_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(edit_take && control_take));

  a_node_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_node_valid && !i_node_ready |=> o_node_valid && $stable(
      o_node_req
  ));

  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && !i_record_ready |=> o_record_valid && $stable(
      {o_record_op, o_record_beat, o_record_last, o_record_data, o_record_new}
  ));

  a_record_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(record_valid_r && record_busy_r));

  a_flip_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flip_req_valid && !i_flip_req_ready |=> o_flip_req_valid && $stable(
      o_flip_req_vrf
  ));

  a_flip_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flip_req_valid |-> !o_node_valid && !hold_valid_r);

  a_flip_after_descriptors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flip_req_valid |-> descriptor_family_r);

  a_free_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      {o_free_class, o_free_unit, o_free_deferred}
  ));

  a_free_after_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid && o_free_deferred && (state_r != STATE_EMIT) && (status_r == STATUS_OK) |->
      flip_seen_r);

  a_reserve_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reserve_valid && !i_reserve_ready |=> o_reserve_valid && $stable(
      o_reserve_count
  ));

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alloc & ~i_unit_valid) == '0);

  a_builder_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (builder_edit_valid |-> builder_edit_ready) and (emit_valid |-> emit_ready));

  a_load_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_valid |-> load_ready);

  a_fence_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_EMIT) && (new_format_r == FORMAT_FENCE) |->
      (32'(new_root_r.line) < ROOT_FENCE_LINES));

  a_runs_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_RESERVE) |-> (builder_runs == new_runs_r));

  a_flip_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flip_valid |-> (state_r == STATE_FLIP_WAIT) && (i_flip_vrf == vrf_r));

  a_staged_in_transaction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_DECIDE) && (job_r == JOB_EDIT) && edit_r.staged |-> chain_hit);
`endif

endmodule
