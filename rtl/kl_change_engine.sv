module kl_change_engine
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
#(
    parameter int unsigned STAGE_FENCE_LINES[NUM_WALK_STAGES] = '{
        24576,
        8192,
        4096,
        4096,
        1024,
        1024,
        1024,
        1024
    },
    parameter int unsigned STAGE_RUN_LINES[NUM_WALK_STAGES] = '{
        98304,
        32768,
        32768,
        32768,
        8192,
        8192,
        8192,
        8192
    },
    parameter int unsigned STAGE_LEAF_LINES[NUM_WALK_STAGES] = '{
        12288,
        4096,
        4096,
        4096,
        1024,
        1024,
        1024,
        1024
    }
) (
    input logic i_clk,
    input logic i_rst_n,

    // changes from the dispatcher
    output logic    [ CONTEXTS-1:0] o_context_busy,
    input  logic                    i_change_valid,
    output logic                    o_change_ready,
    input  logic    [CONTEXT_W-1:0] i_change_context,
    input  change_t                 i_change,
    output logic                    o_done_valid,
    input  logic                    i_done_ready,
    output logic    [CONTEXT_W-1:0] o_done_context,
    output status_e                 o_done_status,

    // edits to the publisher
    output logic                         o_edit_valid,
    input  logic                         i_edit_ready,
    output root_edit_t                   o_edit,
    input  logic                         i_edit_done,
    input  logic         [CONTEXT_W-1:0] i_edit_context,
    input  status_e                      i_edit_status,
    output logic                         o_chain_valid,
    input  logic                         i_chain_ready,
    output chain_entry_t                 o_chain,

    // record agent clients 0 to CONTEXTS - 1
    output logic           [     CONTEXTS-1:0]                    o_record_valid,
    input  logic           [     CONTEXTS-1:0]                    i_record_ready,
    output record_op_e     [     CONTEXTS-1:0]                    o_record_op,
    output logic           [     CONTEXTS-1:0][     RECORD_W-1:0] o_record_number,
    output logic           [     CONTEXTS-1:0]                    o_record_new,
    output logic           [     CONTEXTS-1:0][RECORD_SLOT_W-1:0] o_record_slot,
    output logic           [     CONTEXTS-1:0][       BEAT_W-1:0] o_record_beat,
    output logic           [     CONTEXTS-1:0][       BEAT_W-1:0] o_record_last,
    output logic           [     CONTEXTS-1:0][  BEAT_DATA_W-1:0] o_record_data,
    output logic           [     CONTEXTS-1:0][   BEAT_WORDS-1:0] o_record_strobe,
    input  logic           [     CONTEXTS-1:0]                    i_record_rsp_valid,
    input  record_status_e                                        i_record_rsp_status,
    input  logic           [RECORD_SLOT_W-1:0]                    i_record_rsp_slot,
    input  logic           [       BEAT_W-1:0]                    i_record_rsp_beat,
    input  logic           [  BEAT_DATA_W-1:0]                    i_record_rsp_data,
    input  logic                                                  i_record_rsp_last,

    // write-slot scheduler: node port (through a mux shared with the publisher), ancestor reads
    output logic           o_node_valid,
    input  logic           i_node_ready,
    output slot_request_t  o_node_req,
    output logic           o_ancestor_valid,
    input  logic           i_ancestor_ready,
    output slot_request_t  o_ancestor_req,
    input  logic           i_ancestor_rsp_valid,
    input  slot_response_t i_ancestor_rsp,

    // allocator (walk classes and record numbers; shared with the publisher through a mux)
    output logic                                  o_reserve_valid,
    input  logic                                  i_reserve_ready,
    output logic [NUM_CLASSES-1:0][RESERVE_W-1:0] o_reserve_count,
    output logic                                  o_reserve_check,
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

    // memory errors in the builder's memories and the unit lists
    output ecc_event_t o_ecc,

    // units left allocated by the contexts, per cycle
    output logic [kl_change_pkg::LEAK_COUNT_W-1:0] o_unit_leaks
);
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned RUN_COUNT_W = $clog2(ENTRIES_PER_LINE + 1);

  for (genvar k = 0; k < NUM_WALK_STAGES; k++) begin : g_geometry_check
    if ((STAGE_FENCE_LINES[k] > (1 << LINE_W)) || (STAGE_RUN_LINES[k] > (1 << LINE_W)) ||
        (STAGE_LEAF_LINES[k] > STAGE_RUN_LINES[k])) begin : g_bad_geometry
      $error("stage memories must fit the node pointer, with the leaf lines among the run lines");
    end
  end

  logic running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) running_r <= 1'b0;
    else running_r <= 1'b1;
  end

  // context signals
  logic [CONTEXTS-1:0] busy;
  logic [CONTEXTS-1:0] start;
  logic [CONTEXTS-1:0] done_valid;
  status_e [CONTEXTS-1:0] done_status;
  logic [CONTEXTS-1:0] edit_valid;
  root_edit_t [CONTEXTS-1:0] edit;
  logic [CONTEXTS-1:0] chain_valid;
  chain_entry_t [CONTEXTS-1:0] chain;
  logic [CONTEXTS-1:0] mutex_request;
  logic [CONTEXTS-1:0] builder_request;
  logic [CONTEXTS-1:0] copy_request;
  logic [CONTEXTS-1:0] alloc_request;
  logic [CONTEXTS-1:0][NUM_CLASSES-1:0] unit_valid;
  logic [CONTEXTS-1:0] ancestor_valid;
  slot_memory_e [CONTEXTS-1:0] ancestor_memory;
  logic [CONTEXTS-1:0][SLOT_ADDR_W-1:0] ancestor_addr;
  logic [CONTEXTS-1:0] reserve_valid;
  logic [CONTEXTS-1:0][NUM_CLASSES-1:0][RESERVE_W-1:0] reserve_count;
  logic [CONTEXTS-1:0] reserve_check;
  logic [CONTEXTS-1:0] return_valid;
  logic [CONTEXTS-1:0][NUM_CLASSES-1:0][RESERVE_W-1:0] return_count;
  logic [CONTEXTS-1:0][NUM_CLASSES-1:0] alloc;
  logic [CONTEXTS-1:0] free_valid;
  logic [CONTEXTS-1:0][CLASS_W-1:0] free_class;
  logic [CONTEXTS-1:0][UNIT_W-1:0] free_unit;
  logic [CONTEXTS-1:0] free_deferred;
  logic [CONTEXTS-1:0] node_valid;
  logic [CONTEXTS-1:0] record_valid;
  slot_memory_e [CONTEXTS-1:0] node_memory;
  logic [CONTEXTS-1:0][SLOT_ADDR_W-1:0] node_addr;
  logic [CONTEXTS-1:0][RUN_LINE_W-1:0] node_data;
  logic [CONTEXTS-1:0][QUARTERS-1:0] node_wmask;

  // builder inputs from each context
  logic [CONTEXTS-1:0] clear;
  logic [CONTEXTS-1:0] position_valid;
  logic [CONTEXTS-1:0][6:0] position_beat;
  logic [CONTEXTS-1:0][3:0] position_mask;
  logic [CONTEXTS-1:0][3:0] position_present;
  result_t [CONTEXTS-1:0][3:0] position_result;
  logic [CONTEXTS-1:0] child_valid;
  logic [CONTEXTS-1:0][5:0] child_beat;
  logic [CONTEXTS-1:0][3:0] child_mask;
  logic [CONTEXTS-1:0][3:0] child_present;
  node_ptr_t [CONTEXTS-1:0][3:0] child_node;
  logic [CONTEXTS-1:0] start_valid;
  logic [CONTEXTS-1:0] start_header_valid;
  result_t [CONTEXTS-1:0] start_header_result;
  logic [CONTEXTS-1:0] emit_valid;
  logic [CONTEXTS-1:0] emit_discard;
  logic [CONTEXTS-1:0][LINE_W-1:0] emit_line;
  logic [CONTEXTS-1:0][1:0] emit_quarter;
  logic [CONTEXTS-1:0][ENTRIES_PER_LINE-1:0][LINE_W-1:0] emit_run_line;
  logic [CONTEXTS-1:0] copy_valid;
  logic [CONTEXTS-1:0] copy_last;
  logic [CONTEXTS-1:0] copy_fence;
  node_format_e [CONTEXTS-1:0] copy_format;
  logic [CONTEXTS-1:0][1:0] copy_source_quarter;
  logic [CONTEXTS-1:0][1:0] copy_target_quarter;
  logic [CONTEXTS-1:0][STRIDE_BITS-1:0] copy_address;
  node_ptr_t [CONTEXTS-1:0] copy_child;
  logic [CONTEXTS-1:0][LINE_W-1:0] copy_line;
  logic [CONTEXTS-1:0][RUN_LINE_W-1:0] copy_data;
  logic [CONTEXTS-1:0][QUARTERS-1:0] copy_rerror;
  logic [CONTEXTS-1:0] line_ready;

  // builder outputs
  logic load_ready;
  logic start_ready;
  logic result_valid;
  logic [$clog2(2 * 256 + 1)-1:0] result_entries;
  node_format_e result_format;
  logic [RUN_COUNT_W-1:0] result_run_lines;
  logic result_capacity;
  logic result_error;
  logic [ENTRIES_PER_LINE-1:0] result_leaf_lines;
  logic emit_ready;
  logic copy_ready;
  logic copied_valid;
  logic copied_fence;
  logic [LINE_W-1:0] copied_number;
  logic [RUN_LINE_W-1:0] copied_data;
  logic [QUARTERS-1:0] copied_wmask;
  logic copied_last;
  logic copied_rebuild;
  logic line_valid;
  logic line_fence;
  logic line_leaf;
  logic [LINE_W-1:0] line_number;
  logic [RUN_LINE_W-1:0] line_data;
  logic [QUARTERS-1:0] line_wmask;
  logic line_last;
  logic line_rebuild;
  logic builder_corrected;
  logic builder_uncorrectable;
  logic [CONTEXTS-1:0] list_ecc_valid;
  logic [CONTEXTS-1:0] list_ecc_grant;
  ecc_event_t [CONTEXTS-1:0] list_ecc;
  logic [CONTEXTS-1:0][RUN_COUNT_W-1:0] leak_count;
  logic [CONTEXTS-1:0] sub_pending;
  logic [CONTEXTS-1:0] top_window;
  logic [CONTEXTS-1:0][kl_change_pkg::SUB_KEY_W-1:0] sub_key;
  logic [CONTEXTS-1:0] sub_busy;
  logic [CONTEXTS-1:0] window_busy;

  // arbitration of the shared resources
  logic builder_owned;
  logic [CONTEXT_W-1:0] builder_owner;
  logic [CONTEXTS-1:0] builder_grant;
  logic copy_owned;
  logic [CONTEXT_W-1:0] copy_owner;
  logic [CONTEXTS-1:0] copy_grant;
  logic alloc_owned;
  logic [CONTEXT_W-1:0] alloc_owner;
  logic [CONTEXTS-1:0] alloc_grant;
  logic node_any;
  logic [CONTEXT_W-1:0] node_index;
  logic [CONTEXTS-1:0] node_grant;
  logic mutex_owned;
  logic [CONTEXT_W-1:0] mutex_owner;
  logic [CONTEXTS-1:0] mutex_grant;
  logic done_any;
  logic [CONTEXT_W-1:0] done_index;
  logic [CONTEXTS-1:0] done_grant;
  logic edit_any;
  logic [CONTEXT_W-1:0] edit_index;
  logic [CONTEXTS-1:0] edit_grant;
  logic chain_any;
  logic [CONTEXT_W-1:0] chain_index;
  logic [CONTEXTS-1:0] chain_grant;
  logic ancestor_any;
  logic [CONTEXT_W-1:0] ancestor_index;
  logic [CONTEXTS-1:0] ancestor_grant;
  logic reserve_any;
  logic [CONTEXT_W-1:0] reserve_index;
  logic [CONTEXTS-1:0] reserve_grant;
  logic return_any;
  logic [CONTEXT_W-1:0] return_index;
  logic [CONTEXTS-1:0] return_grant;
  logic free_any;
  logic [CONTEXT_W-1:0] free_index;
  logic [CONTEXTS-1:0] free_grant;
  logic reserve_pending_r;
  logic [CONTEXT_W-1:0] reserve_context_r;
  logic reserve_answer;
  logic reserve_open;
  logic waiter_valid_r;
  logic [CONTEXT_W-1:0] waiter_r;
  logic [CONTEXTS-1:0] reserve_eligible;

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_builder_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (builder_request),
      .i_transfer(1'b0),
      .o_valid   (builder_owned),
      .o_index   (builder_owner),
      .o_grant   (builder_grant)
  );

  // A copy holds the copy path beside the builder, and either may allocate walk units or write a
  // line, so the allocator and the node port are granted apart.
  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_copy_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (copy_request),
      .i_transfer(1'b0),
      .o_valid   (copy_owned),
      .o_index   (copy_owner),
      .o_grant   (copy_grant)
  );

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_alloc_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (alloc_request),
      .i_transfer(1'b0),
      .o_valid   (alloc_owned),
      .o_index   (alloc_owner),
      .o_grant   (alloc_grant)
  );

  // The node port's writer is picked into a register, so the request to the scheduler is selected
  // by a register and not after two rounds of arbitration. A writer keeps the port until its line
  // is taken.
  kl_change_arbiter #(
      .N         (CONTEXTS),
      .REGISTERED(1'b1)
  ) u_node_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (node_valid),
      .i_transfer(node_any && i_node_ready),
      .o_valid   (node_any),
      .o_index   (node_index),
      .o_grant   (node_grant)
  );

  // walk units go only to the allocation holder, record numbers to the mutex holder
  localparam logic [NUM_CLASSES-1:0] WALK_CLASSES = {
    {(NUM_CLASSES - ROOT_CLASS_BASE) {1'b0}}, {ROOT_CLASS_BASE{1'b1}}
  };

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_unit_valid
    assign unit_valid[c] = alloc_grant[c] ? i_unit_valid : (i_unit_valid & ~WALK_CLASSES);
  end

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_mutex_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (mutex_request),
      .i_transfer(1'b0),
      .o_valid   (mutex_owned),
      .o_index   (mutex_owner),
      .o_grant   (mutex_grant)
  );

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_done_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (done_valid),
      .i_transfer(done_any && i_done_ready),
      .o_valid   (done_any),
      .o_index   (done_index),
      .o_grant   (done_grant)
  );

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_edit_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (edit_valid),
      .i_transfer(edit_any && i_edit_ready),
      .o_valid   (edit_any),
      .o_index   (edit_index),
      .o_grant   (edit_grant)
  );

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_chain_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (chain_valid),
      .i_transfer(chain_any && i_chain_ready),
      .o_valid   (chain_any),
      .o_index   (chain_index),
      .o_grant   (chain_grant)
  );

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_ancestor_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (ancestor_valid),
      .i_transfer(ancestor_any && i_ancestor_ready),
      .o_valid   (ancestor_any),
      .o_index   (ancestor_index),
      .o_grant   (ancestor_grant)
  );

  // one reservation in flight, its answer goes back to the context that asked
  assign reserve_open = !reserve_pending_r;

  // A context told to wait is the only one offered to the allocator until it is granted or
  // refused. Other contexts then cannot take the units it waits for, so it cannot starve.
  always_comb begin
    reserve_eligible = reserve_valid;
    if (waiter_valid_r) reserve_eligible = reserve_valid & (CONTEXTS'(1) << waiter_r);
  end

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_reserve_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (reserve_open ? reserve_eligible : '0),
      .i_transfer(reserve_any && i_reserve_ready),
      .o_valid   (reserve_any),
      .o_index   (reserve_index),
      .o_grant   (reserve_grant)
  );

  assign reserve_answer = reserve_pending_r &&
      (i_reserve_granted || i_reserve_wait || i_reserve_capacity);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_pending_r <= 1'b0;
      reserve_context_r <= '0;
    end else if (reserve_any && i_reserve_ready) begin
      reserve_pending_r <= 1'b1;
      reserve_context_r <= reserve_index;
    end else if (reserve_answer) begin
      reserve_pending_r <= 1'b0;
    end
  end

  // waiting context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiter_valid_r <= 1'b0;
      waiter_r <= '0;
    end else if (reserve_answer) begin
      waiter_valid_r <= i_reserve_wait;
      waiter_r <= reserve_context_r;
    end
  end

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_return_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (return_valid),
      .i_transfer(return_any),
      .o_valid   (return_any),
      .o_index   (return_index),
      .o_grant   (return_grant)
  );

  kl_change_arbiter #(
      .N(CONTEXTS)
  ) u_free_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (free_valid),
      .i_transfer(free_any && i_free_ready),
      .o_valid   (free_any),
      .o_index   (free_index),
      .o_grant   (free_grant)
  );

  // contexts
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    kl_change_context #(
        .STAGE_LEAF_LINES(STAGE_LEAF_LINES),
        .INDEX           (c)
    ) u_context (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start(start[c]),
        .i_change(i_change),
        .o_busy(busy[c]),
        .o_done_valid(done_valid[c]),
        .i_done_ready(done_grant[c] && i_done_ready),
        .o_done_status(done_status[c]),
        .o_edit_valid(edit_valid[c]),
        .i_edit_ready(edit_grant[c] && i_edit_ready),
        .o_edit(edit[c]),
        .i_edit_done(i_edit_done && (i_edit_context == CONTEXT_W'(c))),
        .i_edit_status(i_edit_status),
        .o_chain_valid(chain_valid[c]),
        .i_chain_ready(chain_grant[c] && i_chain_ready),
        .o_chain(chain[c]),
        .o_record_valid(record_valid[c]),
        .i_record_ready(i_record_ready[c]),
        .o_record_op(o_record_op[c]),
        .o_record_number(o_record_number[c]),
        .o_record_new(o_record_new[c]),
        .o_record_slot(o_record_slot[c]),
        .o_record_beat(o_record_beat[c]),
        .o_record_last(o_record_last[c]),
        .o_record_data(o_record_data[c]),
        .o_record_strobe(o_record_strobe[c]),
        .i_record_rsp_valid(i_record_rsp_valid[c]),
        .i_record_rsp_status(i_record_rsp_status),
        .i_record_rsp_slot(i_record_rsp_slot),
        .i_record_rsp_beat(i_record_rsp_beat),
        .i_record_rsp_data(i_record_rsp_data),
        .i_record_rsp_last(i_record_rsp_last),
        .o_mutex_request(mutex_request[c]),
        .i_mutex_grant(mutex_grant[c]),
        .o_builder_request(builder_request[c]),
        .i_builder_grant(builder_grant[c]),
        .o_copy_request(copy_request[c]),
        .i_copy_grant(copy_grant[c]),
        .o_alloc_request(alloc_request[c]),
        .o_sub_pending(sub_pending[c]),
        .o_top_window(top_window[c]),
        .o_sub_key(sub_key[c]),
        .i_sub_busy(sub_busy[c]),
        .i_window_busy(window_busy[c]),
        .o_clear(clear[c]),
        .o_position_valid(position_valid[c]),
        .o_position_beat(position_beat[c]),
        .o_position_mask(position_mask[c]),
        .o_position_present(position_present[c]),
        .o_position_result(position_result[c]),
        .o_child_valid(child_valid[c]),
        .o_child_beat(child_beat[c]),
        .o_child_mask(child_mask[c]),
        .o_child_present(child_present[c]),
        .o_child_node(child_node[c]),
        .i_load_ready(load_ready),
        .o_start_valid(start_valid[c]),
        .i_start_ready(start_ready && builder_grant[c]),
        .o_start_header_valid(start_header_valid[c]),
        .o_start_header_result(start_header_result[c]),
        .i_result_valid(result_valid && builder_grant[c]),
        .i_result_format(result_format),
        .i_result_run_lines(result_run_lines),
        .i_result_capacity(result_capacity),
        .i_result_error(result_error),
        .i_result_leaf_lines(result_leaf_lines),
        .o_emit_valid(emit_valid[c]),
        .i_emit_ready(emit_ready && builder_grant[c]),
        .o_emit_discard(emit_discard[c]),
        .o_emit_line(emit_line[c]),
        .o_emit_quarter(emit_quarter[c]),
        .o_emit_run_line(emit_run_line[c]),
        .o_copy_valid(copy_valid[c]),
        .i_copy_ready(copy_ready && copy_grant[c]),
        .o_copy_last(copy_last[c]),
        .o_copy_fence(copy_fence[c]),
        .o_copy_format(copy_format[c]),
        .o_copy_source_quarter(copy_source_quarter[c]),
        .o_copy_target_quarter(copy_target_quarter[c]),
        .o_copy_address(copy_address[c]),
        .o_copy_child(copy_child[c]),
        .o_copy_line(copy_line[c]),
        .o_copy_data(copy_data[c]),
        .o_copy_rerror(copy_rerror[c]),
        .i_line_valid((line_valid && builder_grant[c]) || (copied_valid && copy_grant[c])),
        .o_line_ready(line_ready[c]),
        .i_line_fence(copy_request[c] ? copied_fence : line_fence),
        .i_line_leaf(line_leaf && !copy_request[c]),
        .i_line_number(copy_request[c] ? copied_number : line_number),
        .i_line_data(copy_request[c] ? copied_data : line_data),
        .i_line_wmask(copy_request[c] ? copied_wmask : line_wmask),
        .i_line_last(copy_request[c] ? copied_last : line_last),
        .i_line_rebuild(copy_request[c] ? copied_rebuild : line_rebuild),
        .o_node_valid(node_valid[c]),
        .i_node_ready(i_node_ready && node_grant[c]),
        .o_node_memory(node_memory[c]),
        .o_node_addr(node_addr[c]),
        .o_node_data(node_data[c]),
        .o_node_wmask(node_wmask[c]),
        .o_ancestor_valid(ancestor_valid[c]),
        .i_ancestor_ready(ancestor_grant[c] && i_ancestor_ready),
        .o_ancestor_memory(ancestor_memory[c]),
        .o_ancestor_addr(ancestor_addr[c]),
        .i_ancestor_rsp_valid (i_ancestor_rsp_valid &&
                               (i_ancestor_rsp.tag[CONTEXT_W-1:0] == CONTEXT_W'(c))),
        .i_ancestor_rsp_data(i_ancestor_rsp.rdata[RUN_LINE_W-1:0]),
        .i_ancestor_rsp_error(i_ancestor_rsp.rerror[QUARTERS-1:0]),
        .o_reserve_valid(reserve_valid[c]),
        .i_reserve_ready(reserve_grant[c] && reserve_open && i_reserve_ready),
        .o_reserve_count(reserve_count[c]),
        .o_reserve_check(reserve_check[c]),
        .i_reserve_granted    (reserve_answer && (reserve_context_r == CONTEXT_W'(c)) &&
                               i_reserve_granted),
        .i_reserve_wait(reserve_answer && (reserve_context_r == CONTEXT_W'(c)) && i_reserve_wait),
        .i_reserve_capacity   (reserve_answer && (reserve_context_r == CONTEXT_W'(c)) &&
                               i_reserve_capacity),
        .o_return_valid(return_valid[c]),
        .i_return_ready(return_grant[c]),
        .o_return_count(return_count[c]),
        .i_unit_valid(unit_valid[c]),
        .i_unit(i_unit),
        .o_alloc(alloc[c]),
        .o_free_valid(free_valid[c]),
        .i_free_ready(free_grant[c] && i_free_ready),
        .o_free_class(free_class[c]),
        .o_free_unit(free_unit[c]),
        .o_free_deferred(free_deferred[c]),
        .o_ecc_valid(list_ecc_valid[c]),
        .i_ecc_ready(list_ecc_grant[c]),
        .o_ecc(list_ecc[c]),
        .o_leak_count(leak_count[c])
    );

    assign start[c] = i_change_valid && o_change_ready && (i_change_context == CONTEXT_W'(c));
  end

  // Every offer and acceptance is gated with the reset, so that nothing transfers in the first
  // cycle of a reset, before the registers have cleared.
  assign o_record_valid = i_rst_n ? record_valid : '0;

  // changes in and out
  assign o_context_busy = busy;
  assign o_change_ready = i_rst_n && running_r && !busy[i_change_context];
  assign o_done_valid = i_rst_n && done_any;
  assign o_done_context = done_index;
  assign o_done_status = done_status[done_index];

  // publisher
  assign o_edit_valid = i_rst_n && edit_any;
  assign o_edit = edit[edit_index];
  assign o_chain_valid = i_rst_n && chain_any;
  assign o_chain = chain[chain_index];

  // allocator
  assign o_reserve_valid = i_rst_n && reserve_any;
  assign o_reserve_count = reserve_count[reserve_index];
  assign o_reserve_check = reserve_check[reserve_index];
  assign o_return_valid = i_rst_n && return_any;
  assign o_return_count = return_count[return_index];
  assign o_free_valid = i_rst_n && free_any;
  assign o_free_class = free_class[free_index];
  assign o_free_unit = free_unit[free_index];
  assign o_free_deferred = free_deferred[free_index];

  always_comb begin
    o_alloc = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) o_alloc = o_alloc | alloc[c];
    if (!i_rst_n) o_alloc = '0;
  end

  // write-slot scheduler
  always_comb begin
    o_node_req = '0;
    o_node_req.memory = node_memory[node_index];
    o_node_req.write = 1'b1;
    o_node_req.addr = node_addr[node_index];
    o_node_req.wmask = SLOT_WORDS'(node_wmask[node_index]);
    o_node_req.wdata = SLOT_DATA_W'(node_data[node_index]);
  end

  assign o_node_valid = i_rst_n && node_any;

  always_comb begin
    o_ancestor_req = '0;
    o_ancestor_req.memory = ancestor_memory[ancestor_index];
    o_ancestor_req.write = 1'b0;
    o_ancestor_req.addr = ancestor_addr[ancestor_index];
    o_ancestor_req.tag = SLOT_TAG_W'(ancestor_index);
  end

  assign o_ancestor_valid = i_rst_n && ancestor_any;

  // cluster builder driven by its owner, and its copy path by the copy owner
  logic owner_clear;
  logic owner_position_valid;
  logic owner_child_valid;
  logic owner_start_valid;
  logic owner_emit_valid;
  logic owner_copy_valid;
  logic owner_line_ready;

  assign owner_clear = builder_owned && clear[builder_owner];
  assign owner_position_valid = builder_owned && position_valid[builder_owner];
  assign owner_child_valid = builder_owned && child_valid[builder_owner];
  assign owner_start_valid = builder_owned && start_valid[builder_owner];
  assign owner_emit_valid = builder_owned && emit_valid[builder_owner];
  assign owner_copy_valid = copy_owned && copy_valid[copy_owner];
  assign owner_line_ready = builder_owned && line_ready[builder_owner];

  kl_cluster_builder u_builder (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_clear              (owner_clear),
      .o_load_ready         (load_ready),
      .i_position_valid     (owner_position_valid),
      .i_position_beat      (position_beat[builder_owner]),
      .i_position_mask      (position_mask[builder_owner]),
      .i_position_present   (position_present[builder_owner]),
      .i_position_result    (position_result[builder_owner]),
      .i_child_valid        (owner_child_valid),
      .i_child_beat         (child_beat[builder_owner]),
      .i_child_mask         (child_mask[builder_owner]),
      .i_child_present      (child_present[builder_owner]),
      .i_child_node         (child_node[builder_owner]),
      .i_start_valid        (owner_start_valid),
      .o_start_ready        (start_ready),
      .i_start_header_valid (start_header_valid[builder_owner]),
      .i_start_header_result(start_header_result[builder_owner]),
      .o_result_valid       (result_valid),
      .o_result_entries     (result_entries),
      .o_result_format      (result_format),
      .o_result_run_lines   (result_run_lines),
      .o_result_capacity    (result_capacity),
      .o_result_error       (result_error),
      .o_result_leaf        (),
      .o_result_leaf_lines  (result_leaf_lines),
      .i_emit_valid         (owner_emit_valid),
      .o_emit_ready         (emit_ready),
      .i_emit_discard       (emit_discard[builder_owner]),
      .i_emit_line          (emit_line[builder_owner]),
      .i_emit_quarter       (emit_quarter[builder_owner]),
      .i_emit_run_line      (emit_run_line[builder_owner]),
      .i_copy_valid         (owner_copy_valid),
      .o_copy_ready         (copy_ready),
      .i_copy_last          (copy_last[copy_owner]),
      .i_copy_fence         (copy_fence[copy_owner]),
      .i_copy_format        (copy_format[copy_owner]),
      .i_copy_source_quarter(copy_source_quarter[copy_owner]),
      .i_copy_target_quarter(copy_target_quarter[copy_owner]),
      .i_copy_address       (copy_address[copy_owner]),
      .i_copy_remove        (1'b0),
      .i_copy_child         (copy_child[copy_owner]),
      .i_copy_line          (copy_line[copy_owner]),
      .i_copy_run_line      (emit_run_line[copy_owner]),
      .i_copy_data          (copy_data[copy_owner]),
      .i_copy_rerror        (copy_rerror[copy_owner]),
      .o_copied_valid       (copied_valid),
      .i_copied_ready       (copy_owned && line_ready[copy_owner]),
      .o_copied_fence       (copied_fence),
      .o_copied_number      (copied_number),
      .o_copied_data        (copied_data),
      .o_copied_wmask       (copied_wmask),
      .o_copied_last        (copied_last),
      .o_copied_rebuild     (copied_rebuild),
      .o_line_valid         (line_valid),
      .i_line_ready         (owner_line_ready),
      .o_line_fence         (line_fence),
      .o_line_leaf          (line_leaf),
      .o_line_number        (line_number),
      .o_line_data          (line_data),
      .o_line_wmask         (line_wmask),
      .o_line_last          (line_last),
      .o_line_rebuild       (line_rebuild),
      .o_ecc_corrected      (builder_corrected),
      .o_ecc_uncorrectable  (builder_uncorrectable)
  );

  // The builder's events cannot wait, so a context's list event waits for a cycle without one.
  logic list_ecc_any;
  logic [CONTEXT_W-1:0] list_ecc_index;

  always_comb begin
    list_ecc_any   = 1'b0;
    list_ecc_index = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (list_ecc_valid[c]) begin
        list_ecc_any   = 1'b1;
        list_ecc_index = CONTEXT_W'(c);
      end
    end
  end

  always_comb begin
    list_ecc_grant = '0;
    o_ecc = '0;
    if (builder_corrected || builder_uncorrectable) begin
      o_ecc.corrected = builder_corrected;
      o_ecc.uncorrectable = builder_uncorrectable;
      o_ecc.memory = MEM_CLUSTER_BUILDER;
    end else if (list_ecc_any) begin
      list_ecc_grant[list_ecc_index] = 1'b1;
      o_ecc = list_ecc[list_ecc_index];
    end
  end

  // a new /8 sub-record holds back the other changes of its /8 until it settles
  always_comb begin
    sub_busy = '0;
    window_busy = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      for (int unsigned d = 0; d < CONTEXTS; d++) begin
        if ((c != d) && (sub_key[c] == sub_key[d])) begin
          if (sub_pending[d]) sub_busy[c] = 1'b1;
          if (top_window[d]) window_busy[c] = 1'b1;
        end
      end
    end
  end

  // leaks of every context, summed for the counter
  localparam int unsigned LEAK_COUNT_W = kl_change_pkg::LEAK_COUNT_W;

  logic [LEAK_COUNT_W-1:0] leak_sum;
  logic [LEAK_COUNT_W-1:0] unit_leaks_r;

  always_comb begin
    leak_sum = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) leak_sum = leak_sum + LEAK_COUNT_W'(leak_count[c]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unit_leaks_r <= '0;
    else unit_leaks_r <= leak_sum;
  end

  assign o_unit_leaks = unit_leaks_r;

  // assertions
`ifndef SYNTHESIS
  a_start_idle_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_change_valid && o_change_ready |-> !busy[i_change_context]);

  // the allocation holder takes walk classes and the mutex holder record numbers, so no class is
  // taken by two contexts at once
  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_alloc_check
    logic [CONTEXTS-1:0] takers;

    for (genvar c = 0; c < CONTEXTS; c++) begin : g_taker
      assign takers[c] = alloc[c][k];
    end

    a_alloc_single_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(takers));
  end

  a_lines_have_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_valid |-> builder_owned);

  a_walk_units_to_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_alloc & WALK_CLASSES) != '0 |-> alloc_owned &&
    ((alloc[alloc_owner] & WALK_CLASSES) == (o_alloc & WALK_CLASSES)));

  a_copied_have_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copied_valid |-> copy_owned);

  a_one_path_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (builder_grant & copy_grant) == '0);

  a_node_writer_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_node_valid |-> (node_grant & (builder_grant | copy_grant)) != '0);

  a_node_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_node_valid && !i_node_ready |=> o_node_valid && $stable(
      o_node_req
  ));

  a_ancestor_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ancestor_valid && !i_ancestor_ready |=> o_ancestor_valid && $stable(
      o_ancestor_req
  ));

  a_reserve_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_reserve_granted || i_reserve_wait || i_reserve_capacity) |-> reserve_pending_r);

  a_waiter_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserve_answer && waiter_valid_r |-> (reserve_context_r == waiter_r));

  a_waiter_reserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiter_valid_r |-> busy[waiter_r]);

  a_mutex_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mutex_owned |-> mutex_grant[mutex_owner]);

  a_small_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid && (result_format != FORMAT_FENCE) |-> 32'(result_entries) <= ENTRIES_PER_LINE);

  a_edit_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_edit_done |-> busy[i_edit_context]);

  a_ancestor_response_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ancestor_rsp_valid |-> busy[i_ancestor_rsp.tag[CONTEXT_W-1:0]]);
`endif

endmodule
